// Scratch layout of the graph unit
//
// The output area takes the lower half of the scratch region, the worklist the next quarter and the
// hash the top quarter, each quarter rounded down to a multiple of 1 KB. The hash has the largest
// power-of-two number of 8-byte slots that fits its quarter, at most 2^20. We register the layout
// from the configuration continuously, so it is settled long before a traversal starts.
module aln_graph_layout
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_gaddr_t               scratch_base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [31:0] scratch_bytes_i,
    output aln_graph_layout_t        layout_o
);

  `include "aln_assert.svh"

aln_graph_layout_t layout_q;
  logic [31:0] quarter_q, three_quarters_q;
  logic [HashBitsWidth-1:0] log_kb_q;
  logic base_aligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarter_q <= '0;
      three_quarters_q <= '0;
      log_kb_q <= '0;
      base_aligned_q <= 1'b0;
      layout_q <= '0;
    end else begin
      quarter_q <= 32'({scratch_bytes_i[31:12], 10'b0});
      three_quarters_q <= 32'({scratch_bytes_i[31:12], 10'b0}) + 32'({scratch_bytes_i[31:12], 11'b0});
      log_kb_q <= '0;
      for (int b = 12; b < 32; b++) begin
        if (scratch_bytes_i[b]) begin
          log_kb_q <= HashBitsWidth'(b - 12);
        end
      end
      base_aligned_q <= (scratch_base_i[7:0] == '0);

      layout_q.out_limit <= {quarter_q, 1'b0};
      layout_q.list_base <= scratch_base_i[MemAddrWidth-1:0] + MemAddrWidth'({quarter_q, 1'b0});
      layout_q.list_records <= quarter_q >> 3;
      layout_q.hash_base <= scratch_base_i[MemAddrWidth-1:0] + MemAddrWidth'(three_quarters_q);
      layout_q.hash_bits <= (log_kb_q + HashBitsWidth'(HashMinBits) > HashBitsWidth'(HashMaxBits))
                            ? HashBitsWidth'(HashMaxBits) : log_kb_q + HashBitsWidth'(HashMinBits);
      layout_q.spill_ok <= base_aligned_q && (quarter_q != '0);
    end
  end

  assign layout_o = layout_q;

  // Checks
  `ALN_ASSERT(HashFits_A,
              layout_q.spill_ok |-> (33'(1) << layout_q.hash_bits) <= 33'(layout_q.list_records))

endmodule
