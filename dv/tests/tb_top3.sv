// Three tiles for the random test over every command
module tb_top3;
  tb_top #(
    .NumTiles(3),
    .WatchdogCycles(600000)
  ) u_top ();
endmodule
