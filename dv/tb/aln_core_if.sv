// Core side of one tile: the AXI4 subordinate port and the interrupt levels
`include "aln_assert.svh"
interface aln_core_if
  import aln_pkg::*;
(
  input logic clk_i
);
  logic                     rst_ni;
  logic [SubIdWidth-1:0]    awid;
  logic [SubAddrWidth-1:0]  awaddr;
  logic [7:0]               awlen;
  logic [2:0]               awsize;
  logic [1:0]               awburst;
  logic [2:0]               awprot;
  logic                     awvalid;
  logic                     awready;
  logic [63:0]              wdata;
  logic [7:0]               wstrb;
  logic                     wlast;
  logic                     wvalid;
  logic                     wready;
  logic [SubIdWidth-1:0]    bid;
  logic [1:0]               bresp;
  logic                     bvalid;
  logic                     bready;
  logic [SubIdWidth-1:0]    arid;
  logic [SubAddrWidth-1:0]  araddr;
  logic [7:0]               arlen;
  logic [2:0]               arsize;
  logic [1:0]               arburst;
  logic [2:0]               arprot;
  logic                     arvalid;
  logic                     arready;
  logic [SubIdWidth-1:0]    rid;
  logic [63:0]              rdata;
  logic [1:0]               rresp;
  logic                     rlast;
  logic                     rvalid;
  logic                     rready;
  logic [LocalCores-1:0]    irq;

  // Manager-side rules
  `ALN_ASSERT_STABLE(AwStable_A, awvalid, awready, {awid, awaddr, awlen, awprot}, clk_i, rst_ni)
  `ALN_ASSERT_STABLE(WStable_A, wvalid, wready, {wdata, wstrb, wlast}, clk_i, rst_ni)
  `ALN_ASSERT_STABLE(ArStable_A, arvalid, arready, {arid, araddr, arlen, arprot}, clk_i, rst_ni)

  // Subordinate-side rules
  `ALN_ASSERT_STABLE(BStable_A, bvalid, bready, {bid, bresp}, clk_i, rst_ni)
  `ALN_ASSERT_STABLE(RStable_A, rvalid, rready, {rid, rdata, rresp, rlast}, clk_i, rst_ni)
  `ALN_ASSERT_KNOWN(BValidKnown_A, bvalid, clk_i, rst_ni)
  `ALN_ASSERT_KNOWN(RValidKnown_A, rvalid, clk_i, rst_ni)
  `ALN_ASSERT_KNOWN(IrqKnown_A, irq, clk_i, rst_ni)

  // Nothing is accepted and every output is idle in reset
  ResetIdle_A: assert property (@(posedge clk_i) !rst_ni |-> !(awvalid && awready)
      && !(arvalid && arready) && !(wvalid && wready) && !bvalid && !rvalid && irq == '0)
    else $error("core port not idle in reset");
endinterface
