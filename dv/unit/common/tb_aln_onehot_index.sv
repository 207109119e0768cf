// One-hot to index encoder testbench over several widths
module tb_aln_onehot_index;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = !clk;

  logic [0:0] onehot_1;
  logic [0:0] index_1;
  logic [4:0] onehot_5;
  logic [2:0] index_5;
  logic [15:0] onehot_16;
  logic [3:0] index_16;
  logic [63:0] onehot_64;
  logic [5:0] index_64;

  aln_onehot_index #(
      .Width(1)
  ) u_width_1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .onehot_i(onehot_1),
      .index_o (index_1)
  );

  aln_onehot_index #(
      .Width(5)
  ) u_width_5 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .onehot_i(onehot_5),
      .index_o (index_5)
  );

  aln_onehot_index #(
      .Width(16)
  ) u_width_16 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .onehot_i(onehot_16),
      .index_o (index_16)
  );

  aln_onehot_index #(
      .Width(64)
  ) u_width_64 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .onehot_i(onehot_64),
      .index_o (index_64)
  );

  task automatic check(string name, int got, int expected);
    if (got != expected) begin
      $error("%s: index %0d, expected %0d", name, got, expected);
      errors++;
    end
  endtask

  initial begin
    onehot_1  = '0;
    onehot_5  = '0;
    onehot_16 = '0;
    onehot_64 = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // All zero gives index 0
    @(negedge clk);
    check("width 1 zero", index_1, 0);
    check("width 5 zero", index_5, 0);
    check("width 16 zero", index_16, 0);
    check("width 64 zero", index_64, 0);

    // Every position of every width
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      onehot_1  = (bit_index < 1) ? 1'(1) << bit_index : '0;
      onehot_5  = (bit_index < 5) ? 5'(1) << bit_index : '0;
      onehot_16 = (bit_index < 16) ? 16'(1) << bit_index : '0;
      onehot_64 = 64'(1) << bit_index;
      @(negedge clk);
      if (bit_index < 1) check("width 1", index_1, bit_index);
      if (bit_index < 5) check("width 5", index_5, bit_index);
      if (bit_index < 16) check("width 16", index_16, bit_index);
      check("width 64", index_64, bit_index);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
