// Reset from unknown state: every control output of the engine must be known after reset
//
// The engine starts with every register unknown, its inputs idle, and reset held for a few
// cycles. From the first edge after reset is released, each valid, ready, credit, link and
// interrupt output is checked for X or Z on every cycle. The bench runs on the RTL as well as on
// a netlist, since both have the same ports.
module tb_gate_reset
  import aln_pkg::*;
#(
    parameter int unsigned ResetCycles = 8,
    parameter int unsigned CheckCycles = 200
);

  logic clk;
  logic rst_n;
  int errors;

  // Control outputs
  logic s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid;
  logic m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  logic mesh_tx_valid, mesh_link_up, l2_req_valid;
  logic [VcCount-1:0] mesh_rx_credit;
  logic [LocalCores-1:0] irq;

  // Data outputs, not checked
  logic [SubIdWidth-1:0] s_axi_bid, s_axi_rid;
  logic [1:0] s_axi_bresp, s_axi_rresp;
  logic [63:0] s_axi_rdata;
  logic s_axi_rlast;
  logic [ManIdWidth-1:0] m_axi_awid, m_axi_arid;
  aln_maddr_t m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize;
  logic [1:0] m_axi_awburst, m_axi_arburst;
  logic [DataWidth-1:0] m_axi_wdata;
  logic [DataBytes-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  aln_flit_t mesh_tx_flit;
  aln_l2_req_t l2_req;

  initial clk = 1'b0;

  always #1 clk = ~clk;

  aln_nma u_nma (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tile_id_i        (aln_tile_t'(1)),
      .s_axi_awid_i     ('0),
      .s_axi_awaddr_i   ('0),
      .s_axi_awlen_i    ('0),
      .s_axi_awsize_i   ('0),
      .s_axi_awburst_i  ('0),
      .s_axi_awprot_i   ('0),
      .s_axi_awvalid_i  (1'b0),
      .s_axi_awready_o  (s_axi_awready),
      .s_axi_wdata_i    ('0),
      .s_axi_wstrb_i    ('0),
      .s_axi_wlast_i    (1'b0),
      .s_axi_wvalid_i   (1'b0),
      .s_axi_wready_o   (s_axi_wready),
      .s_axi_bid_o      (s_axi_bid),
      .s_axi_bresp_o    (s_axi_bresp),
      .s_axi_bvalid_o   (s_axi_bvalid),
      .s_axi_bready_i   (1'b1),
      .s_axi_arid_i     ('0),
      .s_axi_araddr_i   ('0),
      .s_axi_arlen_i    ('0),
      .s_axi_arsize_i   ('0),
      .s_axi_arburst_i  ('0),
      .s_axi_arprot_i   ('0),
      .s_axi_arvalid_i  (1'b0),
      .s_axi_arready_o  (s_axi_arready),
      .s_axi_rid_o      (s_axi_rid),
      .s_axi_rdata_o    (s_axi_rdata),
      .s_axi_rresp_o    (s_axi_rresp),
      .s_axi_rlast_o    (s_axi_rlast),
      .s_axi_rvalid_o   (s_axi_rvalid),
      .s_axi_rready_i   (1'b1),
      .m_axi_awid_o     (m_axi_awid),
      .m_axi_awaddr_o   (m_axi_awaddr),
      .m_axi_awlen_o    (m_axi_awlen),
      .m_axi_awsize_o   (m_axi_awsize),
      .m_axi_awburst_o  (m_axi_awburst),
      .m_axi_awvalid_o  (m_axi_awvalid),
      .m_axi_awready_i  (1'b1),
      .m_axi_wdata_o    (m_axi_wdata),
      .m_axi_wstrb_o    (m_axi_wstrb),
      .m_axi_wlast_o    (m_axi_wlast),
      .m_axi_wvalid_o   (m_axi_wvalid),
      .m_axi_wready_i   (1'b1),
      .m_axi_bid_i      ('0),
      .m_axi_bresp_i    ('0),
      .m_axi_bvalid_i   (1'b0),
      .m_axi_bready_o   (m_axi_bready),
      .m_axi_arid_o     (m_axi_arid),
      .m_axi_araddr_o   (m_axi_araddr),
      .m_axi_arlen_o    (m_axi_arlen),
      .m_axi_arsize_o   (m_axi_arsize),
      .m_axi_arburst_o  (m_axi_arburst),
      .m_axi_arvalid_o  (m_axi_arvalid),
      .m_axi_arready_i  (1'b1),
      .m_axi_rid_i      ('0),
      .m_axi_rdata_i    ('0),
      .m_axi_rresp_i    ('0),
      .m_axi_rlast_i    (1'b0),
      .m_axi_rvalid_i   (1'b0),
      .m_axi_rready_o   (m_axi_rready),
      .mesh_tx_valid_o  (mesh_tx_valid),
      .mesh_tx_flit_o   (mesh_tx_flit),
      .mesh_tx_credit_i ('0),
      .mesh_rx_valid_i  (1'b0),
      .mesh_rx_flit_i   ('0),
      .mesh_rx_credit_o (mesh_rx_credit),
      .mesh_link_up_o   (mesh_link_up),
      .mesh_link_up_i   (1'b0),
      .l2_req_valid_o   (l2_req_valid),
      .l2_req_o         (l2_req),
      .l2_req_ready_i   (1'b1),
      .l2_ack_valid_i   (1'b0),
      .irq_o            (irq)
  );

  // One error per unknown control output and cycle; the cast widens with zeros
  task automatic check_known(input string name, input logic [63:0] value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $error("%s is unknown after reset: %b", name, value);
    end
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (CheckCycles) begin
      @(posedge clk);
      #0.5;
      check_known("s_axi_awready_o", 64'(s_axi_awready));
      check_known("s_axi_wready_o", 64'(s_axi_wready));
      check_known("s_axi_bvalid_o", 64'(s_axi_bvalid));
      check_known("s_axi_arready_o", 64'(s_axi_arready));
      check_known("s_axi_rvalid_o", 64'(s_axi_rvalid));
      check_known("m_axi_awvalid_o", 64'(m_axi_awvalid));
      check_known("m_axi_wvalid_o", 64'(m_axi_wvalid));
      check_known("m_axi_bready_o", 64'(m_axi_bready));
      check_known("m_axi_arvalid_o", 64'(m_axi_arvalid));
      check_known("m_axi_rready_o", 64'(m_axi_rready));
      check_known("mesh_tx_valid_o", 64'(mesh_tx_valid));
      check_known("mesh_rx_credit_o", 64'(mesh_rx_credit));
      check_known("mesh_link_up_o", 64'(mesh_link_up));
      check_known("l2_req_valid_o", 64'(l2_req_valid));
      check_known("irq_o", 64'(irq));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d unknown control outputs", errors);
    $finish;
  end

endmodule
