// Two-flop synchronizer for a level that can change anywhere in the clock period
module aln_sync #(
    parameter bit ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  `include "aln_assert.svh"

  // Only meta_q samples the input, so it alone can go metastable, and it has a whole cycle to
  // settle before sync_q takes it
  logic meta_q, sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  `ALN_ASSERT(TwoCyclesLate_A, $past(rst_ni) && $past(rst_ni, 2) |-> q_o == $past(d_i, 2))

endmodule
