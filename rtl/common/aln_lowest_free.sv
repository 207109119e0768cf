// Lowest free entry of a busy vector, and whether a second one is free
//
// We merge neighbouring entries in a balanced binary tree. Each node keeps the lowest free index
// below it and whether two or more are free, so the depth grows with the log of the width rather
// than linearly as a priority loop written bit by bit would.
module aln_lowest_free #(
    parameter int unsigned Width = 32,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    // The clock and reset only time the assertions
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] busy_i,
    output logic                  found_o,
    output logic [IndexWidth-1:0] index_o,
    output logic                  spare_o
);

  `include "aln_assert.svh"

  localparam int unsigned Levels = IndexWidth;
  localparam int unsigned Leaves = 1 << Levels;

  typedef struct packed {
    logic                  found;
    logic                  spare;
    logic [IndexWidth-1:0] index;
  } node_t;

  // Leaves past the width count as busy
  node_t [2*Leaves-1:1] node;

  always_comb begin
    for (int i = 0; i < Leaves; i++) begin
      node[Leaves+i].found = (i < Width) ? !busy_i[i] : 1'b0;
      node[Leaves+i].spare = 1'b0;
      node[Leaves+i].index = IndexWidth'(i);
    end
    for (int n = Leaves - 1; n >= 1; n--) begin
      node[n].found = node[2*n].found || node[2*n+1].found;
      node[n].spare = node[2*n].spare || node[2*n+1].spare
                      || (node[2*n].found && node[2*n+1].found);
      node[n].index = node[2*n].found ? node[2*n].index : node[2*n+1].index;
    end
  end

  assign found_o = node[1].found;
  assign index_o = node[1].found ? node[1].index : '0;
  assign spare_o = node[1].spare;

  `ALN_ASSERT(IndexFree_A, found_o |-> !busy_i[index_o])
  `ALN_ASSERT(SpareHasFound_A, spare_o |-> found_o)

endmodule
