// Index of the set bit of a one-hot vector
//
// Each index bit is the OR of the vector bits whose position has that bit set, so the encoder is
// one OR level per index bit and needs no priority chain. An all-zero vector gives index 0, and the
// caller qualifies the index with its own valid.
module aln_onehot_index #(
    parameter int unsigned Width = 16,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    // The clock and reset only time the assertion
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] onehot_i,
    output logic [IndexWidth-1:0] index_o
);

  `include "aln_assert.svh"

  always_comb begin
    index_o = '0;
    for (int i = 0; i < Width; i++) begin
      index_o |= onehot_i[i] ? IndexWidth'(i) : '0;
    end
  end

  `ALN_ASSERT(OneHotInput_A, $onehot0(onehot_i))

endmodule
