// Sixteen tiles for the hot-queue rate
module tb_hot;
  tb_top #(
    .NumTiles(16),
    .WatchdogCycles(4000000)
  ) u_top ();
endmodule
