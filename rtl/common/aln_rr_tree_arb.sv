// Pipelined round-robin arbiter for wide request vectors
//
// The grant is exactly that of one flat round-robin (aln_rr_arb) after the last granted requester.
// The first level splits the requests into groups and finds, per group, the first request after
// the pointer and the first request at all, and registers both. The second level picks the first
// group with a request after the pointer, else the first group with any request. The grant
// therefore answers the requests of the previous cycle, and the cycle after an advance shows no
// grant because its first level still used the old pointer. A requester must hold its request
// until it is granted, so a grant is taken at most every other cycle.
module aln_rr_tree_arb #(
    parameter int unsigned Width = 1152,
    parameter int unsigned GroupSize = 32,
    localparam int unsigned IdxWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [   Width-1:0] req_i,
    output logic                grant_valid_o,
    output logic [IdxWidth-1:0] grant_idx_o,
    input  logic                advance_i
);

  `include "aln_assert.svh"

  localparam int unsigned Groups = (Width + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupBits = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned GroupIdxWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned PaddedWidth = Groups * GroupSize;

  logic [IdxWidth-1:0] last_q;
  logic [GroupIdxWidth-1:0] last_group;
  logic [GroupBits-1:0] last_low;
  logic [GroupSize-1:0] low_after;
  logic [PaddedWidth-1:0] req_padded;

  // First level, per group
  logic [Groups-1:0] after_found_d, after_found_q;
  logic [Groups-1:0] any_found_d, any_found_q;
  logic [Groups-1:0][GroupBits-1:0] after_idx_d, after_idx_q;
  logic [Groups-1:0][GroupBits-1:0] any_idx_d, any_idx_q;
  logic stale_q;

  assign req_padded = PaddedWidth'(req_i);
  assign last_group = GroupIdxWidth'(last_q >> GroupBits);
  assign last_low   = GroupBits'(last_q);

  always_comb begin
    for (int j = 0; j < GroupSize; j++) begin
      low_after[j] = (GroupBits'(j) > last_low);
    end
  end

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      logic [GroupSize-1:0] group_req;
      logic [GroupSize-1:0] group_after;

      group_req = req_padded[g*GroupSize+:GroupSize];
      if (GroupIdxWidth'(g) > last_group) begin
        group_after = group_req;
      end else if (GroupIdxWidth'(g) == last_group) begin
        group_after = group_req & low_after;
      end else begin
        group_after = '0;
      end

      after_found_d[g] = (group_after != '0);
      any_found_d[g] = (group_req != '0);
      after_idx_d[g] = '0;
      any_idx_d[g] = '0;
      for (int j = GroupSize - 1; j >= 0; j--) begin
        if (group_after[j]) begin
          after_idx_d[g] = GroupBits'(j);
        end
        if (group_req[j]) begin
          any_idx_d[g] = GroupBits'(j);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_found_q <= '0;
      any_found_q   <= '0;
      after_idx_q   <= '0;
      any_idx_q     <= '0;
      stale_q       <= 1'b0;
    end else begin
      after_found_q <= after_found_d;
      any_found_q   <= any_found_d;
      after_idx_q   <= after_idx_d;
      any_idx_q     <= any_idx_d;
      stale_q       <= advance_i && grant_valid_o;
    end
  end

  // Second level, across groups
  logic [GroupIdxWidth-1:0] pick_group;
  logic [GroupBits-1:0] pick_idx;
  logic wrap;

  assign wrap = (after_found_q == '0);

  always_comb begin
    pick_group = '0;
    pick_idx   = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (wrap ? any_found_q[g] : after_found_q[g]) begin
        pick_group = GroupIdxWidth'(g);
        pick_idx   = wrap ? any_idx_q[g] : after_idx_q[g];
      end
    end
  end

  assign grant_valid_o = (any_found_q != '0) && !stale_q;
  assign grant_idx_o   = IdxWidth'({pick_group, pick_idx});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IdxWidth'(Width - 1);
    end else if (advance_i && grant_valid_o) begin
      last_q <= grant_idx_o;
    end
  end

  `ALN_ASSERT(GrantInRange_A, grant_valid_o |-> 32'(grant_idx_o) < Width)
  `ALN_ASSERT(GrantWasRequested_A, grant_valid_o |-> (($past(req_i)
                                   >> grant_idx_o) & Width'(1)) != '0)
  `ALN_ASSERT(AdvanceOnGrant_A, advance_i |-> grant_valid_o)
  `ALN_ASSERT(NoBackToBack_A, advance_i |=> !grant_valid_o)
  `ALN_ASSERT_KNOWN(GrantKnown_A, {grant_valid_o, grant_idx_o})

endmodule
