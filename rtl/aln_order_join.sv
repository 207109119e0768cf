// Allocation and join of the ordering table
//
// A new command takes the lowest free entry, found a cycle ahead. Its handle is compared with every
// live entry in the next cycle, and the cycle after that the match is written into the same-handle
// matrix as a row and a column. The age matrix is written as the entry is taken.
module aln_order_join
  import aln_pkg::*;
#(
    parameter int unsigned Entries = OtEntries
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   alloc_valid_i,
    output logic                                   alloc_ready_o,
    input  logic        [Entries-1:0]              free_i,
    input  aln_gaddr_t  [Entries-1:0]              handle_i,
    output logic                                   alloc_o,
    output aln_ot_idx_t                            alloc_idx_o,
    output logic        [Entries-1:0]              alloc_onehot_o,
    output logic                                   write_valid_o,
    output aln_ot_idx_t                            write_idx_o,
    output logic        [Entries-1:0][Entries-1:0] same_o,
    output logic        [Entries-1:0][Entries-1:0] older_col_o
);

  `include "aln_assert.svh"

  typedef logic [Entries-1:0] vec_t;

  // same_q[i][j]: i and j hold one handle; older_q[i][j]: i arrived before j
  vec_t [Entries-1:0] same_q, older_q;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        older_col_o[i][j] = older_q[j][i];
      end
    end
  end

  assign same_o = same_q;

  // Free entry, one cycle ahead
  logic free_any_q;
  aln_ot_idx_t free_idx_q;
  logic alloc;
  vec_t alloc_onehot;
  vec_t free_after_alloc;

  assign alloc_ready_o = free_any_q;
  assign alloc = alloc_valid_i && free_any_q;

  always_comb begin
    alloc_onehot = '0;
    alloc_onehot[free_idx_q] = alloc;
  end

  assign free_after_alloc = free_i & ~alloc_onehot;

  // Lowest free entry
  vec_t free_first;
  aln_ot_idx_t free_first_idx;

  assign free_first = free_after_alloc & ~(free_after_alloc - vec_t'(1));

  aln_onehot_index #(
      .Width(Entries)
  ) u_free_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(free_first),
      .index_o (free_first_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_any_q <= 1'b0;
      free_idx_q <= '0;
    end else begin
      free_any_q <= (free_after_alloc != '0);
      free_idx_q <= free_first_idx;
    end
  end

  assign alloc_o = alloc;
  assign alloc_idx_o = free_idx_q;
  assign alloc_onehot_o = alloc_onehot;

  // Compare the new handle in one stage, write the matrices in the next
  logic compare_valid_q, write_valid_q;
  aln_ot_idx_t compare_idx_q, write_idx_q;
  vec_t match_d, match_q;

  always_comb begin
    for (int j = 0; j < Entries; j++) begin
      match_d[j] = !free_i[j] && (aln_ot_idx_t'(j) != compare_idx_q)
                   && (handle_i[j] == handle_i[compare_idx_q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_idx_q   <= '0;
      write_valid_q   <= 1'b0;
      write_idx_q     <= '0;
      match_q         <= '0;
    end else begin
      compare_valid_q <= alloc;
      compare_idx_q   <= free_idx_q;
      write_valid_q   <= compare_valid_q;
      write_idx_q     <= compare_idx_q;
      match_q         <= match_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_q  <= '0;
      older_q <= '0;
    end else begin
      if (write_valid_q) begin
        same_q[write_idx_q] <= match_q;
        for (int j = 0; j < Entries; j++) begin
          same_q[j][write_idx_q] <= match_q[j];
        end
      end
      if (alloc) begin
        older_q[free_idx_q] <= '0;
        for (int j = 0; j < Entries; j++) begin
          older_q[j][free_idx_q] <= !free_i[j];
        end
      end
    end
  end

  assign write_valid_o = write_valid_q;
  assign write_idx_o   = write_idx_q;

  `ALN_ASSERT(AllocOnlyWhenFree_A, alloc |-> free_i[free_idx_q])
  `ALN_ASSERT(FreeIdxIsFree_A, free_any_q |-> free_i[free_idx_q])
  `ALN_ASSERT_KNOWN(AllocReadyKnown_A, alloc_ready_o)

endmodule
