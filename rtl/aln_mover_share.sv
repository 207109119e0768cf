// Grant budget shares of the active domains at a home
//
// Each active domain gets max(512, floor(B * w / W)) bytes of the grant budget B, where W sums
// the weights of the domains active within the last 2,048 cycles. We avoid a divider with a
// constant table of 2^16 / W, so a share is (B * table(W)) >> 16 times w. The four stages follow
// any change of the active set, a weight or the budget, and the shares are current four cycles
// after it.
module aln_mover_share
  import aln_pkg::*;
  import aln_mover_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [Domains-1:0][WeightWidth-1:0] weight_i,
    input logic [       15:0]                  budget_i,
    input logic [Domains-1:0]                  active_i,

    output logic [Domains-1:0][BudgetWidth-1:0] share_o
);

  `include "aln_assert.svh"

  localparam int unsigned MaxWeight = 2 ** WeightWidth - 1;
  localparam int unsigned MaxSum = Domains * MaxWeight;
  localparam int unsigned SumWidth = $clog2(MaxSum + 1);
  localparam int unsigned RecipWidth = 17;
  localparam int unsigned FracBits = 16;
  localparam int unsigned UnitWidth = 16;
  localparam int unsigned ScaledWidth = UnitWidth + WeightWidth;
  localparam int unsigned HoldWidth = 11;

  typedef logic [MaxSum:0][RecipWidth-1:0] recip_table_t;

  // Reciprocal table, entry 0 unused
  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    table_value[0] = '0;
    for (int unsigned w = 1; w <= MaxSum; w++) begin
      table_value[w] = RecipWidth'((2 ** FracBits) / w);
    end
    return table_value;
  endfunction

  localparam recip_table_t RecipTable = recip_table();

  // A weight of 0 counts as 1
  function automatic logic [WeightWidth-1:0] weight_of(logic [WeightWidth-1:0] weight);
    return (weight == '0) ? WeightWidth'(1) : weight;
  endfunction

  // A domain counts as active for a while after its last transfer, so that a domain with short
  // gaps between transfers keeps its share instead of leaving the whole budget to the others.
  logic [Domains-1:0][HoldWidth-1:0] hold_q;
  logic [Domains-1:0] counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      for (int d = 0; d < Domains; d++) begin
        if (active_i[d]) begin
          hold_q[d] <= {HoldWidth{1'b1}};
        end else if (hold_q[d] != '0) begin
          hold_q[d] <= hold_q[d] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      counted[d] = active_i[d] || (hold_q[d] != '0);
    end
  end

  // Stage 1: weight sum and budget
  logic [SumWidth-1:0] sum_d, sum_q;
  logic [UnitWidth-1:0] budget_d, budget_q;
  logic [Domains-1:0][WeightWidth-1:0] weight_q;

  always_comb begin
    sum_d = '0;
    for (int d = 0; d < Domains; d++) begin
      if (counted[d]) begin
        sum_d = sum_d + SumWidth'(weight_of(weight_i[d]));
      end
    end
    budget_d = (budget_i == '0) ? UnitWidth'(DefaultGrantBudget) : budget_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q    <= '0;
      budget_q <= UnitWidth'(DefaultGrantBudget);
      weight_q <= '0;
    end else begin
      sum_q    <= sum_d;
      budget_q <= budget_d;
      for (int d = 0; d < Domains; d++) begin
        weight_q[d] <= weight_of(weight_i[d]);
      end
    end
  end

  // Stage 2: reciprocal
  logic [RecipWidth-1:0] recip_q;
  logic [UnitWidth-1:0] budget2_q;
  logic [Domains-1:0][WeightWidth-1:0] weight2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_q   <= '0;
      budget2_q <= '0;
      weight2_q <= '0;
    end else begin
      recip_q   <= RecipTable[sum_q];
      budget2_q <= budget_q;
      weight2_q <= weight_q;
    end
  end

  // Stage 3: bytes per unit of weight
  // The fraction bits of the product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [UnitWidth+RecipWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [UnitWidth-1:0] unit_q;
  logic [Domains-1:0][WeightWidth-1:0] weight3_q;

  assign product = (UnitWidth + RecipWidth)'(budget2_q) * (UnitWidth + RecipWidth)'(recip_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q    <= '0;
      weight3_q <= '0;
    end else begin
      // A lone domain of weight 1 reads 2^16 from the table, so the product can reach B * 2^16
      unit_q    <= (product[UnitWidth+RecipWidth-1:FracBits] > (UnitWidth + RecipWidth - FracBits)'(
          {UnitWidth{1'b1}}
      )) ? {UnitWidth{1'b1}} : product[FracBits+:UnitWidth];
      weight3_q <= weight2_q;
    end
  end

  // Stage 4: shares, at least one chunk
  logic [Domains-1:0][ScaledWidth-1:0] scaled;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      scaled[d] = ScaledWidth'(unit_q) * ScaledWidth'(weight3_q[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_o <= {Domains{BudgetWidth'(MaxChunkBytes)}};
    end else begin
      for (int d = 0; d < Domains; d++) begin
        if (scaled[d] < ScaledWidth'(MaxChunkBytes)) begin
          share_o[d] <= BudgetWidth'(MaxChunkBytes);
        end else if (scaled[d] > ScaledWidth'({BudgetWidth{1'b1}})) begin
          share_o[d] <= {BudgetWidth{1'b1}};
        end else begin
          share_o[d] <= BudgetWidth'(scaled[d]);
        end
      end
    end
  end

  // Assertions
  `ALN_ASSERT(ShareAtLeastChunk_A, share_o[0] >= BudgetWidth'(MaxChunkBytes))
  `ALN_ASSERT(SumInTable_A, sum_q <= SumWidth'(MaxSum))
  `ALN_COVER(ManyActive_C, $countones(active_i) > 2)

endmodule
