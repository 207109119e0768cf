// Round-robin arbiter testbench against a flat pointer model
module tb_aln_rr_arb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Width = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   errors = 0;

  logic [Width-1:0] req, grant, expected;
  logic advance;
  int   last;

  always #5 clk = !clk;

  initial begin
    #(10 * (Cycles + 1000));
    $fatal(1, "watchdog expired");
  end

  aln_rr_arb #(
      .Width(Width)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .grant_o  (grant),
      .advance_i(advance)
  );

  function automatic logic [Width-1:0] model_grant(logic [Width-1:0] requests, int after);
    for (int k = 1; k <= Width; k++) begin
      int index = (after + k) % Width;
      if (requests[index]) begin
        return Width'(1) << index;
      end
    end
    return '0;
  endfunction

  initial begin
    int density;

    req = '0;
    advance = 1'b0;
    last = Width - 1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      density = (cycle / 2000) % 3;
      @(negedge clk);
      for (int i = 0; i < Width; i++) begin
        req[i] = ($urandom_range(3) < density + 1);
      end
      advance = ($urandom_range(3) != 0);
      #1;
      expected = model_grant(req, last);
      if (grant !== expected) begin
        $error("req %b after %0d: grant %b, model %b", req, last, grant, expected);
        errors++;
      end

      @(posedge clk);
      if (advance && (expected != '0)) begin
        last = $clog2(expected);
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
