// Memory requester of the graph unit
//
// The walk's reads, the output writes, the visited-table hash and the worklist share the unit's
// memory port. We pick a source round-robin into a two-entry request buffer. A write takes the beat
// channel from its acceptance by the port to its last beat, and no other write is picked from its
// pick until then.
module aln_graph_port
  import aln_pkg::*;
#(
    parameter int unsigned Sources = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           [Sources-1:0] req_valid_i,
    input  aln_mem_req_t   [Sources-1:0] req_i,
    output logic           [Sources-1:0] req_ready_o,
    input  logic           [Sources-1:0] wdata_valid_i,
    input  aln_mem_wdata_t [Sources-1:0] wdata_i,
    output logic           [Sources-1:0] wdata_ready_o,

    output logic           mem_req_valid_o,
    output aln_mem_req_t   mem_req_o,
    input  logic           mem_req_ready_i,
    output logic           mem_wdata_valid_o,
    output aln_mem_wdata_t mem_wdata_o,
    input  logic           mem_wdata_ready_i
);

  `include "aln_assert.svh"

  // The request buffer's fill level is not read
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned SourceWidth = (Sources > 1) ? $clog2(Sources) : 1;

  // Eligible sources
  logic [Sources-1:0] eligible, grant;
  logic write_queued_q, write_active_q;
  logic [SourceWidth-1:0] write_owner_q;
  logic accept;
  logic out_full, out_empty;
  aln_mem_req_t pick_req;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      eligible[s] = req_valid_i[s] && (!req_i[s].write || !(write_queued_q || write_active_q));
    end
  end

  aln_rr_arb #(
      .Width(Sources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .grant_o  (grant),
      .advance_i(accept)
  );

  always_comb begin
    pick_req = '0;
    for (int s = 0; s < Sources; s++) begin
      if (grant[s]) begin
        pick_req = req_i[s];
      end
      req_ready_o[s] = grant[s] && !out_full;
    end
  end

  assign accept = (grant != '0) && !out_full;

  // The picked request waits in a two-entry buffer, so the port's request comes from flops and
  // its ready only pops the buffer. This costs every request one cycle.
  aln_fifo #(
      .Width($bits(aln_mem_req_t)),
      .Depth(2),
      .HeadFlop(1'b1)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (accept),
      .data_i (pick_req),
      .full_o (out_full),
      .pop_i  (mem_req_valid_o && mem_req_ready_i),
      .data_o (mem_req_o),
      .empty_o(out_empty),
      .count_o()
  );

  assign mem_req_valid_o = !out_empty;

  // Beat channel owner
  logic [SourceWidth-1:0] pick_index;

  aln_onehot_index #(
      .Width(Sources)
  ) u_pick_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(grant),
      .index_o (pick_index)
  );

  assign mem_wdata_valid_o = write_active_q && wdata_valid_i[write_owner_q];
  assign mem_wdata_o = wdata_i[write_owner_q];

  always_comb begin
    wdata_ready_o = '0;
    wdata_ready_o[write_owner_q] = write_active_q && mem_wdata_ready_i;
  end

  // Beats may only follow a write that the port has taken, so the channel opens as the write
  // leaves the buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_queued_q <= 1'b0;
      write_active_q <= 1'b0;
      write_owner_q  <= '0;
    end else begin
      if (accept && pick_req.write) begin
        write_queued_q <= 1'b1;
        write_owner_q  <= pick_index;
      end
      if (mem_req_valid_o && mem_req_ready_i && mem_req_o.write) begin
        write_queued_q <= 1'b0;
        write_active_q <= 1'b1;
      end else if (mem_wdata_valid_o && mem_wdata_ready_i && mem_wdata_o.last) begin
        write_active_q <= 1'b0;
      end
    end
  end

  // Checks
  `ALN_ASSERT(PickOneHot_A, $onehot0(grant))
  `ALN_ASSERT(WriteAfterBeats_A, accept && pick_req.write |-> !write_active_q && !write_queued_q)
  `ALN_ASSERT(
      OneWriteQueued_A,
      mem_req_valid_o && mem_req_ready_i && mem_req_o.write |-> write_queued_q && !write_active_q)
  `ALN_ASSERT_STABLE(ReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_KNOWN(ReqValidKnown_A, mem_req_valid_o)

endmodule
