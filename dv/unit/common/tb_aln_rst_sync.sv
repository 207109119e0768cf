// Reset synchronizer testbench with reset edges at random phases
module tb_aln_rst_sync;

  localparam int unsigned Pulses = 500;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic rst_sync_n;
  int   errors = 0;

  always #5 clk = !clk;

  initial begin
    #(Pulses * 400);
    $fatal(1, "watchdog expired");
  end

  aln_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  initial begin
    int edges;

    for (int pulse = 0; pulse < Pulses; pulse++) begin
      // Assertion takes effect at once, without a clock edge
      #($urandom_range(9) + 1);
      rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) begin
        $error("output still released after the input reset");
        errors++;
      end

      // Release follows the second rising edge after the input is released
      repeat ($urandom_range(3)) @(posedge clk);
      @(negedge clk);
      #2 rst_n = 1'b1;
      edges = 0;
      while (edges < 2) begin
        @(posedge clk);
        edges++;
        #1;
        if ((edges < 2) && (rst_sync_n !== 1'b0)) begin
          $error("output released after %0d edges", edges);
          errors++;
        end
      end
      if (rst_sync_n !== 1'b1) begin
        $error("output not released after two edges");
        errors++;
      end
      repeat ($urandom_range(5)) @(posedge clk);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
