// Memory requester of the graph unit
//
// The walk's reads, the output writes, the visited-table hash and the worklist share the unit's
// memory port. We pick a source round-robin and keep the pick while the port waits. A write takes
// the beat channel from its acceptance to its last beat, and no other write is picked meanwhile.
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

  localparam int unsigned SourceWidth = (Sources > 1) ? $clog2(Sources) : 1;

  // Eligible sources
  logic [Sources-1:0] eligible, grant, pick;
  logic hold_q;
  logic [Sources-1:0] hold_pick_q;
  logic write_active_q;
  logic [SourceWidth-1:0] write_owner_q;
  logic accept;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      eligible[s] = req_valid_i[s] && (!req_i[s].write || !write_active_q);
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

  assign pick = hold_q ? hold_pick_q : grant;

  always_comb begin
    mem_req_valid_o = 1'b0;
    mem_req_o = '0;
    for (int s = 0; s < Sources; s++) begin
      if (pick[s]) begin
        mem_req_valid_o = 1'b1;
        mem_req_o = req_i[s];
      end
      req_ready_o[s] = pick[s] && mem_req_ready_i;
    end
  end

  assign accept = mem_req_valid_o && mem_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_pick_q <= '0;
    end else begin
      hold_q <= mem_req_valid_o && !mem_req_ready_i;
      hold_pick_q <= pick;
    end
  end

  // Beat channel owner
  logic [SourceWidth-1:0] pick_index;

  aln_onehot_index #(
      .Width(Sources)
  ) u_pick_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(pick),
      .index_o (pick_index)
  );

  assign mem_wdata_valid_o = write_active_q && wdata_valid_i[write_owner_q];
  assign mem_wdata_o = wdata_i[write_owner_q];

  always_comb begin
    wdata_ready_o = '0;
    wdata_ready_o[write_owner_q] = write_active_q && mem_wdata_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_active_q <= 1'b0;
      write_owner_q  <= '0;
    end else begin
      if (accept && mem_req_o.write) begin
        write_active_q <= 1'b1;
        write_owner_q  <= pick_index;
      end else if (mem_wdata_valid_o && mem_wdata_ready_i && mem_wdata_o.last) begin
        write_active_q <= 1'b0;
      end
    end
  end

  // Checks
  `ALN_ASSERT(PickOneHot_A, $onehot0(pick))
  `ALN_ASSERT(WriteAfterBeats_A, accept && mem_req_o.write |-> !write_active_q)
  `ALN_ASSERT_STABLE(ReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_KNOWN(ReqValidKnown_A, mem_req_valid_o)

endmodule
