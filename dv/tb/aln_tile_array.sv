// Tile array of the top-level benches: engines, memory, L2 and core models around one mesh model
`include "aln_assert.svh"
module aln_tile_array
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
#(
  parameter int unsigned NumTiles = 2,
  parameter bit Checks = 1'b1
) (
  input  logic      clk_i,
  output logic      tile_rst_no [NumTiles],
  output logic      tx_valid_o  [NumTiles],
  output aln_flit_t tx_flit_o   [NumTiles],
  output logic      rx_valid_o  [NumTiles],
  output aln_flit_t rx_flit_o   [NumTiles]
);

  logic mesh_rst_n;
  logic tile_rst_n [NumTiles];
  logic router_on  [NumTiles];

  logic                tx_valid  [NumTiles];
  aln_flit_t           tx_flit   [NumTiles];
  logic [VcCount-1:0]  tx_credit [NumTiles];
  logic                rx_valid  [NumTiles];
  aln_flit_t           rx_flit   [NumTiles];
  logic [VcCount-1:0]  rx_credit [NumTiles];
  logic                link_up_o [NumTiles];
  logic                link_up_i [NumTiles];

  assign tile_rst_no = tile_rst_n;
  assign tx_valid_o = tx_valid;
  assign tx_flit_o = tx_flit;
  assign rx_valid_o = rx_valid;
  assign rx_flit_o = rx_flit;

  // Resets fall at time zero, so that an engine started from random two-state values sees the
  // edge of its asynchronous reset
  initial begin
    mesh_rst_n = 1'b1;
    for (int t = 0; t < NumTiles; t++) begin
      tile_rst_n[t] = 1'b1;
      router_on[t] = 1'b0;
    end
    #0;
    mesh_rst_n = 1'b0;
    for (int t = 0; t < NumTiles; t++) tile_rst_n[t] = 1'b0;
  end

  // Checks start after the first clock edge. An engine started from random values whose reset
  // synchronizer already reads asserted sees no reset edge, and only that clock edge clears it.
  initial begin
    $assertoff;
    @(posedge clk_i);
    @(negedge clk_i);
    $asserton;
  end

  // Reset and link levels from the test, changed away from the rising edge
  always @(negedge clk_i) begin
    mesh_rst_n <= mesh_reset_n;
    for (int t = 0; t < NumTiles; t++) begin
      tile_rst_n[t] <= tile_reset_n[t];
      router_on[t] <= aln_tests_pkg::router_up[t];
    end
  end

  aln_mesh_model #(
    .NumTiles(NumTiles)
  ) u_mesh (
    .clk_i       (clk_i),
    .rst_ni      (mesh_rst_n),
    .router_up_i (router_on),
    .tx_valid_i  (tx_valid),
    .tx_flit_i   (tx_flit),
    .tx_credit_o (tx_credit),
    .rx_valid_o  (rx_valid),
    .rx_flit_o   (rx_flit),
    .rx_credit_i (rx_credit),
    .link_up_i   (link_up_o),
    .link_up_o   (link_up_i)
  );

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    logic [ManIdWidth-1:0]  awid;
    aln_maddr_t             awaddr;
    logic [7:0]             awlen;
    logic [2:0]             awsize;
    logic [1:0]             awburst;
    logic                   awvalid;
    logic                   awready;
    logic [DataWidth-1:0]   wdata;
    logic [DataBytes-1:0]   wstrb;
    logic                   wlast;
    logic                   wvalid;
    logic                   wready;
    logic [ManIdWidth-1:0]  bid;
    logic [1:0]             bresp;
    logic                   bvalid;
    logic                   bready;
    logic [ManIdWidth-1:0]  arid;
    aln_maddr_t             araddr;
    logic [7:0]             arlen;
    logic [2:0]             arsize;
    logic [1:0]             arburst;
    logic                   arvalid;
    logic                   arready;
    logic [ManIdWidth-1:0]  rid;
    logic [DataWidth-1:0]   rdata;
    logic [1:0]             rresp;
    logic                   rlast;
    logic                   rvalid;
    logic                   rready;
    logic                   l2_req_valid;
    aln_l2_req_t            l2_req;
    logic                   l2_req_ready;
    logic                   l2_ack_valid;
    logic                   rst_n;

    assign rst_n = tile_rst_n[t];

    aln_core_if u_core_if (.clk_i(clk_i));
    assign u_core_if.rst_ni = rst_n;

    aln_nma u_nma (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .tile_id_i        (aln_tile_t'(t)),
      .s_axi_awid_i     (u_core_if.awid),
      .s_axi_awaddr_i   (u_core_if.awaddr),
      .s_axi_awlen_i    (u_core_if.awlen),
      .s_axi_awsize_i   (u_core_if.awsize),
      .s_axi_awburst_i  (u_core_if.awburst),
      .s_axi_awprot_i   (u_core_if.awprot),
      .s_axi_awvalid_i  (u_core_if.awvalid),
      .s_axi_awready_o  (u_core_if.awready),
      .s_axi_wdata_i    (u_core_if.wdata),
      .s_axi_wstrb_i    (u_core_if.wstrb),
      .s_axi_wlast_i    (u_core_if.wlast),
      .s_axi_wvalid_i   (u_core_if.wvalid),
      .s_axi_wready_o   (u_core_if.wready),
      .s_axi_bid_o      (u_core_if.bid),
      .s_axi_bresp_o    (u_core_if.bresp),
      .s_axi_bvalid_o   (u_core_if.bvalid),
      .s_axi_bready_i   (u_core_if.bready),
      .s_axi_arid_i     (u_core_if.arid),
      .s_axi_araddr_i   (u_core_if.araddr),
      .s_axi_arlen_i    (u_core_if.arlen),
      .s_axi_arsize_i   (u_core_if.arsize),
      .s_axi_arburst_i  (u_core_if.arburst),
      .s_axi_arprot_i   (u_core_if.arprot),
      .s_axi_arvalid_i  (u_core_if.arvalid),
      .s_axi_arready_o  (u_core_if.arready),
      .s_axi_rid_o      (u_core_if.rid),
      .s_axi_rdata_o    (u_core_if.rdata),
      .s_axi_rresp_o    (u_core_if.rresp),
      .s_axi_rlast_o    (u_core_if.rlast),
      .s_axi_rvalid_o   (u_core_if.rvalid),
      .s_axi_rready_i   (u_core_if.rready),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_bid_i      (bid),
      .m_axi_bresp_i    (bresp),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .mesh_tx_valid_o  (tx_valid[t]),
      .mesh_tx_flit_o   (tx_flit[t]),
      .mesh_tx_credit_i (tx_credit[t]),
      .mesh_rx_valid_i  (rx_valid[t]),
      .mesh_rx_flit_i   (rx_flit[t]),
      .mesh_rx_credit_o (rx_credit[t]),
      .mesh_link_up_o   (link_up_o[t]),
      .mesh_link_up_i   (link_up_i[t]),
      .l2_req_valid_o   (l2_req_valid),
      .l2_req_o         (l2_req),
      .l2_req_ready_i   (l2_req_ready),
      .l2_ack_valid_i   (l2_ack_valid),
      .irq_o            (u_core_if.irq)
    );

    aln_axi_mem_model #(
      .Tile(t)
    ) u_mem (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .awid_i    (awid),
      .awaddr_i  (awaddr),
      .awlen_i   (awlen),
      .awsize_i  (awsize),
      .awburst_i (awburst),
      .awvalid_i (awvalid),
      .awready_o (awready),
      .wdata_i   (wdata),
      .wstrb_i   (wstrb),
      .wlast_i   (wlast),
      .wvalid_i  (wvalid),
      .wready_o  (wready),
      .bid_o     (bid),
      .bresp_o   (bresp),
      .bvalid_o  (bvalid),
      .bready_i  (bready),
      .arid_i    (arid),
      .araddr_i  (araddr),
      .arlen_i   (arlen),
      .arsize_i  (arsize),
      .arburst_i (arburst),
      .arvalid_i (arvalid),
      .arready_o (arready),
      .rid_o     (rid),
      .rdata_o   (rdata),
      .rresp_o   (rresp),
      .rlast_o   (rlast),
      .rvalid_o  (rvalid),
      .rready_i  (rready)
    );

    aln_l2_model #(
      .Tile(t)
    ) u_l2 (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_valid_i (l2_req_valid),
      .req_i       (l2_req),
      .req_ready_o (l2_req_ready),
      .ack_valid_o (l2_ack_valid)
    );

    // Idle outputs in reset
    if (Checks) begin : g_checks
      TileResetIdle_A: assert property (@(posedge clk_i) !rst_n |-> !tx_valid[t]
          && rx_credit[t] == '0 && !link_up_o[t] && !l2_req_valid && !bready && !rready)
        else $error("tile %0d: output active in reset", t);
      `ALN_ASSERT_KNOWN(L2ValidKnown_A, l2_req_valid, clk_i, rst_n)
      `ALN_ASSERT_KNOWN(MeshValidKnown_A, {tx_valid[t], rx_credit[t], link_up_o[t]}, clk_i, rst_n)
      // Every engine input is known out of reset, so an X inside the engine is its own
      `ALN_ASSERT_KNOWN(TbInputsKnown_A, {awready, wready, bid, bresp, bvalid, arready, rid, rdata,
          rresp, rlast, rvalid, l2_req_ready, l2_ack_valid, tx_credit[t], rx_valid[t], rx_flit[t],
          link_up_i[t], u_core_if.awid, u_core_if.awaddr, u_core_if.awlen, u_core_if.awsize,
          u_core_if.awburst, u_core_if.awprot, u_core_if.awvalid, u_core_if.wdata,
          u_core_if.wstrb, u_core_if.wlast, u_core_if.wvalid, u_core_if.bready, u_core_if.arid,
          u_core_if.araddr, u_core_if.arlen, u_core_if.arsize, u_core_if.arburst,
          u_core_if.arprot, u_core_if.arvalid, u_core_if.rready}, clk_i, rst_n)
      `ALN_COVER(IrqSeen_C, u_core_if.irq != '0, clk_i, rst_n)
      `ALN_COVER(BulkFlit_C, tx_valid[t] && tx_flit[t].vc == VC_BULK, clk_i, rst_n)
    end

    initial begin
      aln_core_driver drv;
      u_core_if.awvalid = 1'b0;
      u_core_if.wvalid = 1'b0;
      u_core_if.arvalid = 1'b0;
      u_core_if.bready = 1'b0;
      u_core_if.rready = 1'b0;

      // Idle channels carry zeros, not X
      u_core_if.awid = '0;
      u_core_if.awaddr = '0;
      u_core_if.awlen = '0;
      u_core_if.awsize = '0;
      u_core_if.awburst = '0;
      u_core_if.awprot = '0;
      u_core_if.wdata = '0;
      u_core_if.wstrb = '0;
      u_core_if.wlast = 1'b0;
      u_core_if.arid = '0;
      u_core_if.araddr = '0;
      u_core_if.arlen = '0;
      u_core_if.arsize = '0;
      u_core_if.arburst = '0;
      u_core_if.arprot = '0;
      drv = new(u_core_if, t);
      drivers[t] = drv;
      drv.start();
    end
  end

endmodule
