// Weighted round-robin arbiter with per-requester credits
//
// A round starts by loading every credit counter with its weight (0 counts as 1). Requesters with
// credit left share the grants in round-robin order, and each advance spends one credit of the
// granted requester. When no requester with credit remains, the credits are reloaded in the same
// cycle, so a requester with weight w gets w grants per round while all of them request.
module aln_wrr_arb #(
    parameter int unsigned Width = 4,
    localparam int unsigned WeightWidth = 4
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [Width-1:0]                  req_i,
    input  logic [Width-1:0][WeightWidth-1:0] weight_i,
    output logic [Width-1:0]                  grant_o,
    input  logic                              advance_i
);

  `include "aln_assert.svh"

  logic [Width-1:0][WeightWidth-1:0] credit_q, credit_d, weight;
  logic [Width-1:0] has_credit;
  logic [Width-1:0] eligible;
  logic reload;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      weight[i] = (weight_i[i] == '0) ? WeightWidth'(1) : weight_i[i];
      has_credit[i] = (credit_q[i] != '0);
    end
  end

  // New round when every requester has spent its credit
  assign reload   = ((req_i & has_credit) == '0);
  assign eligible = reload ? req_i : (req_i & has_credit);

  aln_rr_arb #(
      .Width(Width)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .grant_o  (grant_o),
      .advance_i(advance_i)
  );

  always_comb begin
    credit_d = reload ? weight : credit_q;
    for (int i = 0; i < Width; i++) begin
      if (grant_o[i]) begin
        credit_d[i] = credit_d[i] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (advance_i && (req_i != '0)) begin
      credit_q <= credit_d;
    end
  end

  `ALN_ASSERT(GrantOneHot_A, $onehot0(grant_o))
  `ALN_ASSERT(GrantRequested_A, (grant_o & ~req_i) == '0)
  `ALN_ASSERT(GrantWhenRequest_A, (req_i != '0) |-> (grant_o != '0))
  `ALN_ASSERT(GrantHasCredit_A, (grant_o & ~(has_credit |{Width{reload}})) == '0)
  `ALN_ASSERT_KNOWN(GrantKnown_A, grant_o)

endmodule
