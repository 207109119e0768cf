// Quota property of the admission proof, bound into the unit bench
module aln_admission_props #(
  parameter int unsigned NumDomains = 2,
  parameter int unsigned OccWidth = 3,
  parameter int unsigned QuotaBits = 8
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic [NumDomains-1:0][QuotaBits-1:0] quota_i,
  input logic [NumDomains-1:0][ OccWidth-1:0] occ
);

  `include "aln_assert.svh"

  // A domain with a quota never holds more entries than the quota
  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain
    `ALN_ASSERT(QuotaHeld_A, quota_i[d] == '0 || 32'(occ[d]) <= 32'(quota_i[d]))
  end

endmodule

bind aln_admission_arb aln_admission_props #(
  .NumDomains(NumDomains),
  .OccWidth  (OccWidth),
  .QuotaBits ($bits(quota_i[0]))
) u_props (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .quota_i(quota_i),
  .occ    (occ_q)
);
