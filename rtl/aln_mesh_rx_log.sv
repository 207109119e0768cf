// Bad packet records of the mesh receive side
//
// Each class can find at most one bad packet per cycle, and the link input and the duplicate
// CREDITs found by the transmit side add their own records. We keep one waiting record per class
// and one for the link input, and a round-robin hands them one at a time to the register toward
// the error log. A class whose record still waits is told so and must pop nothing more.
module aln_mesh_rx_log
  import aln_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,

    // Request class
    input logic     req_bad_i,
    input aln_err_t req_rec_i,

    // Response class
    input logic                         grant_idle_i,
    input logic      [CoreIdxWidth-1:0] grant_core_i,
    input logic                         rsp_bad_i,
    input aln_tile_t                    rsp_bad_tile_i,
    input logic                         rsp_cut_i,
    input aln_tile_t                    rsp_cut_tile_i,

    // Bulk class
    input logic      bulk_bad_i,
    input aln_tile_t bulk_bad_tile_i,
    input logic      bulk_cut_i,
    input aln_tile_t bulk_cut_tile_i,

    // Link input
    input logic      intake_bad_i,
    input aln_tile_t intake_tile_i,

    // Duplicate CREDITs
    input logic      dup_i,
    input aln_tile_t dup_tile_i,

    output logic [VcCount-1:0] class_waiting_o,
    output logic               dup_waiting_o,

    output logic     err_valid_o,
    output aln_err_t err_o,
    input  logic     err_ready_i
);

  `include "aln_assert.svh"

  localparam int unsigned RecReq = 32'(VC_REQ);
  localparam int unsigned RecRsp = 32'(VC_RSP);
  localparam int unsigned RecBulk = 32'(VC_BULK);
  localparam int unsigned RecIntake = VcCount;
  localparam int unsigned RecDup = VcCount + 1;
  localparam int unsigned RecSources = VcCount + 2;
  localparam int unsigned DupDepth = 2;

  logic [RecSources-1:0] rec_new, rec_req, rec_pick;
  aln_err_t [RecDup-1:0] rec_new_err;
  logic [RecDup-1:0] rec_valid_d, rec_valid_q, rec_taken;
  aln_err_t [RecDup-1:0] rec_q;
  logic dup_full, dup_empty;
  // The duplicate FIFO's fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DupDepth+1)-1:0] dup_count;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_tile_t dup_tile;
  aln_err_t dup_rec;
  logic out_load, out_valid_d, out_valid_q;
  aln_err_t out_d, out_q;

  // Records of this cycle, at most one per class
  always_comb begin
    rec_new     = '0;
    rec_new_err = '0;
    for (int r = 0; r < RecDup; r++) begin
      rec_new_err[r].code = ERR_BAD_PACKET;
    end

    if (req_bad_i) begin
      rec_new[RecReq]     = 1'b1;
      rec_new_err[RecReq] = req_rec_i;
    end

    if (grant_idle_i) begin
      rec_new[RecRsp] = 1'b1;
      rec_new_err[RecRsp].src = '{tile: tile_id_i, core: grant_core_i};
      rec_new_err[RecRsp].opcode = (32'(grant_core_i) == EngineSlot) ? OP_GRAPH_RECV : OP_ENQ;
    end else if (rsp_bad_i) begin
      rec_new[RecRsp]              = 1'b1;
      rec_new_err[RecRsp].src.tile = rsp_bad_tile_i;
    end else if (rsp_cut_i) begin
      rec_new[RecRsp]              = 1'b1;
      rec_new_err[RecRsp].src.tile = rsp_cut_tile_i;
    end

    if (bulk_bad_i) begin
      rec_new[RecBulk]              = 1'b1;
      rec_new_err[RecBulk].src.tile = bulk_bad_tile_i;
    end else if (bulk_cut_i) begin
      rec_new[RecBulk]              = 1'b1;
      rec_new_err[RecBulk].src.tile = bulk_cut_tile_i;
    end

    if (intake_bad_i) begin
      rec_new[RecIntake]              = 1'b1;
      rec_new_err[RecIntake].src.tile = intake_tile_i;
    end

    rec_new[RecDup] = dup_i;
  end

  // Duplicate CREDITs can come in two cycles running before the first one stops the class, so
  // they wait in a FIFO of two
  aln_fifo #(
      .Width(TileWidth),
      .Depth(DupDepth)
  ) u_dup_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dup_i),
      .data_i (dup_tile_i),
      .full_o (dup_full),
      .pop_i  (out_load && rec_pick[RecDup]),
      .data_o (dup_tile),
      .empty_o(dup_empty),
      .count_o(dup_count)
  );

  // A flit refused at the link input while its record still waits is not logged, because the
  // input cannot be stopped
  assign rec_req  = {!dup_empty, rec_valid_q};
  assign out_load = (rec_req != '0) && (!out_valid_q || err_ready_i);

  aln_rr_arb #(
      .Width(RecSources)
  ) u_rec_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rec_req),
      .grant_o  (rec_pick),
      .advance_i(out_load)
  );

  assign rec_taken = out_load ? rec_pick[RecDup-1:0] : '0;

  always_comb begin
    for (int r = 0; r < RecDup; r++) begin
      rec_valid_d[r] = (rec_valid_q[r] && !rec_taken[r]) || rec_new[r];
    end
  end

  always_comb begin
    dup_rec          = '0;
    dup_rec.code     = ERR_BAD_PACKET;
    dup_rec.src.tile = dup_tile;
  end

  always_comb begin
    out_d = dup_rec;
    for (int r = 0; r < RecDup; r++) begin
      if (rec_pick[r]) begin
        out_d = rec_q[r];
      end
    end
  end

  assign out_valid_d = out_load || (out_valid_q && !err_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid_d;
      out_valid_q <= out_valid_d;
    end
  end

  // Record payloads are not reset
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < RecDup; r++) begin
      if (rec_new[r] && (!rec_valid_q[r] || rec_taken[r])) begin
        rec_q[r] <= rec_new_err[r];
      end
    end
    if (out_load) begin
      out_q <= out_d;
    end
  end

  assign class_waiting_o = rec_valid_q[VcCount-1:0];
  assign dup_waiting_o   = !dup_empty;
  assign err_valid_o     = out_valid_q && err_ready_i;
  assign err_o           = out_q;

  // Assertions
  for (genvar c = 0; c < VcCount; c++) begin : gen_record_assert
    `ALN_ASSERT(ClassRecordKept_A, rec_new[c] |-> !rec_valid_q[c])
  end
  `ALN_ASSERT(DupRecordKept_A, dup_i |-> !dup_full)
  `ALN_COVER(BadPacket_C, err_valid_o)
  `ALN_COVER(RecordsSameCycle_C, $countones(rec_new) > 1)
  `ALN_COVER(RecordWaitsForLog_C, out_valid_q && !err_ready_i)

endmodule
