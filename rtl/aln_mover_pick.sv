// Two-level round-robin over stream contexts: first a domain, then a context of that domain
//
// A domain with a ready context is picked in turn with the others, so a context waits for at most
// one pick of each other domain however many contexts those domains hold.
module aln_mover_pick
  import aln_pkg::*;
#(
    parameter int unsigned Width = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [Width-1:0] req_i,
    input  aln_domain_t [Width-1:0] domain_i,
    output logic        [Width-1:0] grant_o,
    input  logic                    advance_i
);

  `include "aln_assert.svh"

  logic [Width-1:0][Domains-1:0] member;
  logic [Domains-1:0] domain_req, domain_grant;
  logic [Width-1:0] in_domain;

  always_comb begin
    domain_req = '0;
    for (int c = 0; c < Width; c++) begin
      for (int d = 0; d < Domains; d++) begin
        member[c][d] = (domain_i[c] == aln_domain_t'(d));
      end
      domain_req = domain_req | (member[c] & {Domains{req_i[c]}});
    end
  end

  aln_rr_arb #(
      .Width(Domains)
  ) u_domain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (domain_req),
      .grant_o  (domain_grant),
      .advance_i(advance_i)
  );

  always_comb begin
    for (int c = 0; c < Width; c++) begin
      in_domain[c] = req_i[c] && ((member[c] & domain_grant) != '0);
    end
  end

  aln_rr_arb #(
      .Width(Width)
  ) u_context_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (in_domain),
      .grant_o  (grant_o),
      .advance_i(advance_i)
  );

  // Assertions
  `ALN_ASSERT(DomainKnown_A, (req_i != '0) |-> (domain_req != '0))
  `ALN_ASSERT(GrantInDomain_A, (req_i != '0) |-> (grant_o != '0))

endmodule
