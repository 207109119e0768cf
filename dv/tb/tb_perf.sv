// Top for the target measurements: real engines on every tile, home tile 0
`include "aln_assert.svh"
module tb_perf
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_perf_pkg::*;
#(
  parameter int unsigned NumTiles = 16,
  parameter int unsigned WatchdogCycles = 3000000
);

  localparam int unsigned PacketBits = 4 * FlitWidth;

  logic clk;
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

  initial begin
    clk = 1'b0;
    mesh_rst_n = 1'b0;
    for (int t = 0; t < NumTiles; t++) begin
      tile_rst_n[t] = 1'b0;
      router_on[t] = 1'b0;
    end
  end

  always #1 clk = ~clk;

  always @(posedge clk) g_cycle <= g_cycle + 1;

  // Reset and link levels from the test, changed away from the rising edge
  always @(negedge clk) begin
    mesh_rst_n <= mesh_reset_n;
    for (int t = 0; t < NumTiles; t++) begin
      tile_rst_n[t] <= tile_reset_n[t];
      router_on[t] <= aln_tests_pkg::router_up[t];
    end
  end

  aln_mesh_model #(
    .NumTiles(NumTiles)
  ) u_mesh (
    .clk_i       (clk),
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

    aln_core_if u_core_if (.clk_i(clk));
    assign u_core_if.rst_ni = rst_n;

    aln_nma u_nma (
      .clk_i            (clk),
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
      .clk_i     (clk),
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
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (l2_req_valid),
      .req_i       (l2_req),
      .req_ready_o (l2_req_ready),
      .ack_valid_o (l2_ack_valid)
    );

    initial begin
      aln_core_driver drv;
      u_core_if.awvalid = 1'b0;
      u_core_if.wvalid = 1'b0;
      u_core_if.arvalid = 1'b0;
      u_core_if.bready = 1'b0;
      u_core_if.rready = 1'b0;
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

  // Packets leaving the home: RESULTs mark completions of remote commands
  aln_route_hdr_t        tx_route [VcCount];
  logic [PacketBits-1:0] tx_body  [VcCount];
  int unsigned           tx_count [VcCount];

  always @(posedge clk) begin : home_tx_monitor
    int v;
    if (!tile_rst_n[HomeTile]) begin
      for (int c = 0; c < VcCount; c++) tx_count[c] = 0;
    end else if (tx_valid[HomeTile]) begin
      v = int'(tx_flit[HomeTile].vc);
      if (tx_count[v] == 0) begin
        tx_route[v] = aln_route_hdr_t'(tx_flit[HomeTile].data[RouteHdrWidth-1:0]);
        tx_body[v] = PacketBits'(tx_flit[HomeTile].data >> MsgBodyLsb);
      end else begin
        tx_body[v] |= PacketBits'(tx_flit[HomeTile].data)
            << (FlitWidth - MsgBodyLsb + (tx_count[v] - 1) * FlitWidth);
      end
      tx_count[v]++;
      if (tx_flit[HomeTile].last) begin
        if (tx_route[v].msg == MSG_RESULT) begin
          home_result(aln_result_t'(tx_body[v][$bits(aln_result_t)-1:0]));
        end
        tx_count[v] = 0;
      end
    end
  end

  // Packets entering the home: DATA headers give the payload bytes on the bulk class
  int unsigned rx_count [VcCount];

  always @(posedge clk) begin : home_rx_monitor
    int v;
    aln_route_hdr_t route;
    if (!tile_rst_n[HomeTile]) begin
      for (int c = 0; c < VcCount; c++) rx_count[c] = 0;
    end else if (rx_valid[HomeTile]) begin
      v = int'(rx_flit[HomeTile].vc);
      if (rx_count[v] == 0) begin
        route = aln_route_hdr_t'(rx_flit[HomeTile].data[RouteHdrWidth-1:0]);
        if (route.msg == MSG_DATA) begin
          home_data(int'(route.src_tile),
                    aln_data_hdr_t'(rx_flit[HomeTile].data[MsgBodyLsb+:$bits(aln_data_hdr_t)]));
        end
      end
      if (v == int'(VC_BULK)) home_bulk_flit();
      rx_count[v] = rx_flit[HomeTile].last ? 0 : rx_count[v] + 1;
    end
  end

  // Progress lines with +progress
  initial begin
    if ($test$plusargs("progress")) begin
      forever begin
        repeat (10000) @(posedge clk);
        $display("cycle %0d: %0d results and %0d data packets at the home", g_cycle,
                 results.size(), arrivals.size());
      end
    end
  end

  // Watchdog, +watchdog=N overrides
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = WatchdogCycles;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: workload not finished after %0d cycles", limit);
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
    if (!$value$plusargs("TEST=%s", name)) name = "hot_queue";
    @(posedge clk);
    run_perf(name);
    cycles(100);
    if (g_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", g_errors);
    $finish;
  end

endmodule

// Tile counts used by the tests: one, four and fifteen remote tiles
module tb_perf2;
  tb_perf #(.NumTiles(2)) u_top ();
endmodule

module tb_perf5;
  tb_perf #(.NumTiles(5)) u_top ();
endmodule

module tb_perf16;
  tb_perf #(.NumTiles(16)) u_top ();
endmodule
