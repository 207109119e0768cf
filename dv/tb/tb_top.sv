// Top-level testbench: real engines on every tile with mesh, memory, L2 and core models
`include "aln_assert.svh"
module tb_top
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
#(
  parameter int unsigned NumTiles = 2,
  parameter int unsigned WatchdogCycles = 3000000
);

  logic clk;

  initial clk = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) g_cycle <= g_cycle + 1;

  aln_tile_array #(
    .NumTiles(NumTiles),
    .Checks  (1'b1)
  ) u_tiles (
    .clk_i      (clk),
    .tile_rst_no(),
    .tx_valid_o (),
    .tx_flit_o  (),
    .rx_valid_o (),
    .rx_flit_o  ()
  );

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

  initial begin
    string name;
    mesh_reset_n = 1'b0;
    for (int t = 0; t < NumTiles; t++) begin
      tile_reset_n[t] = 1'b0;
      aln_tests_pkg::router_up[t] = 1'b0;
    end
    g_num_tiles = NumTiles;
    g_verbose = $test$plusargs("verbose");
    if (!$value$plusargs("TEST=%s", name)) name = "remote_sync";
    @(posedge clk);
    run(name);
    cycles(100);
    board.report();
    if (g_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", g_errors);
    $finish;
  end

endmodule
