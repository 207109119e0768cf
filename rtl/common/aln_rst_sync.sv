// Reset synchronizer, asynchronous assertion and synchronous deassertion
module aln_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "aln_assert.svh"

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // Checked with a constant enable because the input reset is the subject
  `ALN_ASSERT(ResetFollowsInput_A, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `ALN_ASSERT(ReleaseTakesTwoEdges_A, $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2), clk_i,
              1'b1)

endmodule
