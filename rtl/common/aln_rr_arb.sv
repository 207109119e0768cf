// Round-robin arbiter, one-hot grant in the same cycle
//
// The grant goes to the first requester after the last one granted, wrapping around. The pointer
// moves past the grant only on a cycle with advance_i, so a grant that the consumer does not take
// is offered again.
module aln_rr_arb #(
    parameter int unsigned Width = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    output logic [Width-1:0] grant_o,
    input  logic             advance_i
);

  `include "aln_assert.svh"

  // after_q[i] is set for every requester above the last one granted
  logic [Width-1:0] after_d, after_q;
  logic [Width-1:0] req_after;
  logic [Width-1:0] first_after, first_any;

  assign req_after = req_i & after_q;

  always_comb begin
    first_after = '0;
    first_any   = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (req_after[i]) begin
        first_after = '0;
        first_after[i] = 1'b1;
      end
      if (req_i[i]) begin
        first_any = '0;
        first_any[i] = 1'b1;
      end
    end
  end

  assign grant_o = (req_after != '0) ? first_after : first_any;

  always_comb begin
    after_d = '0;
    for (int i = 1; i < Width; i++) begin
      after_d[i] = after_d[i-1] | grant_o[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '0;
    end else if (advance_i && (req_i != '0)) begin
      after_q <= after_d;
    end
  end

  `ALN_ASSERT(GrantOneHot_A, $onehot0(grant_o))
  `ALN_ASSERT(GrantRequested_A, (grant_o & ~req_i) == '0)
  `ALN_ASSERT(GrantWhenRequest_A, (req_i != '0) |-> (grant_o != '0))
  `ALN_ASSERT_KNOWN(GrantKnown_A, grant_o)

endmodule
