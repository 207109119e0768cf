// Register testbench with 10-bit counters, so that every counter wraps in a short run
module tb_regs_wrap;
  tb_regs #(.CounterBits(10)) u_tb ();
endmodule
