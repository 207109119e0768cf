// Memory port: requester arbitration, AXI4 manager and access ordering
//
// Requests are picked by weighted round-robin over the requesters (cfg.mem_share), one burst per
// grant, and handed to the issue stage (aln_mem_issue), which holds each access in a slot until its
// hazards allow it to issue. The accesses in the slots are kept beside it (aln_mem_slots). Issued
// accesses enter the outstanding tables (aln_mem_tables) and the AXI address FIFOs, write data
// follows in issue order, and responses are routed back through one buffer per requester.
module aln_mem_port
  import aln_pkg::*;
  import aln_mem_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input aln_cfg_t cfg_i,

    input  logic           [MemRequesters-1:0] req_valid_i,
    input  aln_mem_req_t   [MemRequesters-1:0] req_i,
    output logic           [MemRequesters-1:0] req_ready_o,
    input  logic           [MemRequesters-1:0] wdata_valid_i,
    input  aln_mem_wdata_t [MemRequesters-1:0] wdata_i,
    output logic           [MemRequesters-1:0] wdata_ready_o,
    output logic           [MemRequesters-1:0] rsp_valid_o,
    output aln_mem_rsp_t   [MemRequesters-1:0] rsp_o,
    input  logic           [MemRequesters-1:0] rsp_ready_i,

    output logic       [ManIdWidth-1:0] m_axi_awid_o,
    output aln_maddr_t                  m_axi_awaddr_o,
    output logic       [           7:0] m_axi_awlen_o,
    output logic       [           2:0] m_axi_awsize_o,
    output logic       [           1:0] m_axi_awburst_o,
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic       [ DataWidth-1:0] m_axi_wdata_o,
    output logic       [ DataBytes-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    input  logic       [ManIdWidth-1:0] m_axi_bid_i,
    input  logic       [           1:0] m_axi_bresp_i,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    output logic       [ManIdWidth-1:0] m_axi_arid_o,
    output aln_maddr_t                  m_axi_araddr_o,
    output logic       [           7:0] m_axi_arlen_o,
    output logic       [           2:0] m_axi_arsize_o,
    output logic       [           1:0] m_axi_arburst_o,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    input  logic       [ManIdWidth-1:0] m_axi_rid_i,
    input  logic       [ DataWidth-1:0] m_axi_rdata_i,
    input  logic       [           1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o
);


  `include "aln_assert.svh"

  // Only the shares are read from cfg
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cfg_t unused_cfg;
  assign unused_cfg = cfg_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // The issue stage counts the room in the FIFOs, so their full flags are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned BeatOffsetWidth = $clog2(DataBytes);
  localparam int unsigned RspDepth = 2;
  localparam logic [2:0] AxiSize = 3'($clog2(DataBytes));
  localparam logic [1:0] AxiIncr = 2'b01;

  typedef struct packed {
    logic [ManIdWidth-1:0] id;
    aln_maddr_t            addr;
    logic [7:0]            len;
  } axi_addr_t;

  // Nothing is taken in the first cycle after reset, so no port accepts while in reset
  logic active_q;
  logic [MemRequesters-1:0] req_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign req_valid = active_q ? req_valid_i : '0;

  // Request shaping per requester, ahead of the arbiter mux
  access_t [MemRequesters-1:0] shaped;

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [  PageLsb-1:0] end_offset;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [MemLenWidth:0] beat_span;
      end_offset = req_i[r].addr[PageLsb-1:0] + PageLsb'(req_i[r].bytes) - 1'b1;
      beat_span = (MemLenWidth+1)'(req_i[r].addr[BeatOffsetWidth-1:0])
                  + (MemLenWidth+1)'(req_i[r].bytes) - 1'b1;
      shaped[r].write = req_i[r].write;
      shaped[r].requester = req_idx_t'(r);
      shaped[r].tag = req_i[r].tag;
      shaped[r].addr = {req_i[r].addr[MemAddrWidth-1:BeatOffsetWidth], {BeatOffsetWidth{1'b0}}};
      shaped[r].len = 8'(beat_span >> BeatOffsetWidth);
      shaped[r].span.page = req_i[r].addr[MemAddrWidth-1:PageLsb];
      shaped[r].span.first = req_i[r].addr[PageLsb-1:3];
      shaped[r].span.last = end_offset[PageLsb-1:3];
    end
  end

  // Outstanding tables
  logic [ReadIds-1:0] rd_busy;
  span_t [ReadIds-1:0] rd_span;
  logic [WriteMax-1:0] wr_busy;
  span_t [WriteMax-1:0] wr_span;
  logic [WriteMax-1:0][ManIdWidth-1:0] wr_id;
  logic rd_id_ready, rd_id_spare, wr_entry_ready, wr_entry_spare, wr_id_ready;
  rd_idx_t rd_free_id;
  wr_idx_t wr_free_entry;
  logic [ManIdWidth-1:0] wr_free_id;

  // Arbitration among requesters whose slot for the kind of their next access is free
  logic [MemRequesters-1:0] grant, grant_write, slot_open;
  logic [MemRequesters-1:0][1:0] open_q;
  access_t granted;

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      grant_write[r] = req_i[r].write;
      slot_open[r]   = open_q[r][req_i[r].write];
    end
  end

  aln_wrr_arb #(
      .Width(MemRequesters)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid & slot_open),
      .weight_i (cfg_i.mem_share),
      .grant_o  (grant),
      .advance_i(1'b1)
  );

  always_comb begin
    granted = '0;
    for (int r = 0; r < MemRequesters; r++) begin
      if (grant[r]) begin
        granted = shaped[r];
      end
    end
  end

  assign req_ready_o = grant;

  // Issue stage
  logic iss_read, iss_write, order_push;
  req_idx_t order_requester;
  access_t sel;
  logic iss_chain;
  logic [ManIdWidth-1:0] iss_chain_id, iss_awid;
  logic [AddrCountWidth-1:0] ar_count, aw_count;
  logic [WorderCountWidth-1:0] worder_count;
  logic slot_load;
  logic [IssueSlotIdxWidth-1:0] slot_load_idx, slot_read_idx;
  access_t slot_access, slot_read;
  logic [IssueSlots-1:0] slot_overlap, slot_write;

  aln_mem_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .share_i          (cfg_i.mem_share),
      .grant_i          (grant),
      .grant_write_i    (grant_write),
      .granted_i        (granted),
      .open_o           (open_q),
      .rd_busy_i        (rd_busy),
      .rd_span_i        (rd_span),
      .wr_busy_i        (wr_busy),
      .wr_span_i        (wr_span),
      .wr_id_i          (wr_id),
      .rd_id_ready_i    (rd_id_ready),
      .rd_id_spare_i    (rd_id_spare),
      .rd_free_id_i     (rd_free_id),
      .wr_entry_ready_i (wr_entry_ready),
      .wr_entry_spare_i (wr_entry_spare),
      .wr_free_entry_i  (wr_free_entry),
      .wr_id_ready_i    (wr_id_ready),
      .ar_count_i       (ar_count),
      .aw_count_i       (aw_count),
      .worder_count_i   (worder_count),
      .order_push_o     (order_push),
      .order_requester_o(order_requester),
      .issue_read_o     (iss_read),
      .issue_write_o    (iss_write),
      .issue_o          (sel),
      .issue_chain_o    (iss_chain),
      .issue_chain_id_o (iss_chain_id),
      .slot_load_o      (slot_load),
      .slot_load_idx_o  (slot_load_idx),
      .slot_access_o    (slot_access),
      .slot_overlap_i   (slot_overlap),
      .slot_write_i     (slot_write),
      .slot_read_idx_o  (slot_read_idx),
      .slot_read_i      (slot_read)
  );

  aln_mem_slots u_slots (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (slot_load),
      .load_idx_i(slot_load_idx),
      .access_i  (slot_access),
      .overlap_o (slot_overlap),
      .write_o   (slot_write),
      .read_idx_i(slot_read_idx),
      .read_o    (slot_read)
  );

  // A write that follows an outstanding write keeps its AWID, any other takes the free one
  assign iss_awid = iss_chain ? iss_chain_id : wr_free_id;

  // Address channels
  logic ar_empty, aw_empty;
  axi_addr_t ar_head, aw_head;

  aln_fifo #(
      .Width($bits(axi_addr_t)),
      .Depth(AddrDepth)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (iss_read),
      .data_i ({ManIdWidth'(rd_free_id), sel.addr, sel.len}),
      .full_o (),
      .pop_i  (m_axi_arvalid_o && m_axi_arready_i),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .count_o(ar_count)
  );

  aln_fifo #(
      .Width($bits(axi_addr_t)),
      .Depth(AddrDepth)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (iss_write),
      .data_i ({iss_awid, sel.addr, sel.len}),
      .full_o (),
      .pop_i  (m_axi_awvalid_o && m_axi_awready_i),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .count_o(aw_count)
  );

  assign m_axi_arvalid_o = !ar_empty;
  assign m_axi_arid_o    = ar_head.id;
  assign m_axi_araddr_o  = ar_head.addr;
  assign m_axi_arlen_o   = ar_head.len;
  assign m_axi_arsize_o  = AxiSize;
  assign m_axi_arburst_o = AxiIncr;
  assign m_axi_awvalid_o = !aw_empty;
  assign m_axi_awid_o    = aw_head.id;
  assign m_axi_awaddr_o  = aw_head.addr;
  assign m_axi_awlen_o   = aw_head.len;
  assign m_axi_awsize_o  = AxiSize;
  assign m_axi_awburst_o = AxiIncr;

  // Write data in issue order, which a write joins when it is picked
  logic worder_empty;
  req_idx_t worder_head;
  logic wout_full, wout_empty;
  aln_mem_wdata_t wout_head, wsel;
  logic wsel_valid, wsel_take;

  aln_fifo #(
      .Width(ReqIdxWidth),
      .Depth(WriteMax)
  ) u_worder_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (order_push),
      .data_i (order_requester),
      .full_o (),
      .pop_i  (wsel_take && wsel.last),
      .data_o (worder_head),
      .empty_o(worder_empty),
      .count_o(worder_count)
  );

  always_comb begin
    wsel = wdata_i[worder_head];
    wsel_valid = !worder_empty && wdata_valid_i[worder_head];
  end

  assign wsel_take = wsel_valid && !wout_full;

  always_comb begin
    wdata_ready_o = '0;
    if (!worder_empty && !wout_full) begin
      wdata_ready_o[worder_head] = 1'b1;
    end
  end

  // The write data leaves from the head flops, with the output budget of the port
  aln_fifo #(
      .Width($bits(aln_mem_wdata_t)),
      .Depth(2),
      .HeadFlop(1'b1)
  ) u_wout_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wsel_take),
      .data_i (wsel),
      .full_o (wout_full),
      .pop_i  (m_axi_wvalid_o && m_axi_wready_i),
      .data_o (wout_head),
      .empty_o(wout_empty),
      .count_o()
  );

  assign m_axi_wvalid_o = !wout_empty;
  assign m_axi_wdata_o  = wout_head.data;
  assign m_axi_wstrb_o  = wout_head.strb;
  assign m_axi_wlast_o  = wout_head.last;

  // Outstanding tables and the response stages
  logic [MemRequesters-1:0] rbuf_full, rbuf_empty, bbuf_full, bbuf_empty;
  logic r_push, b_push;
  req_idx_t r_requester, b_requester;
  rbeat_t r_beat;
  bresp_t b_resp;

  aln_mem_tables u_tables (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_q),
      .issue_read_i    (iss_read),
      .issue_write_i   (iss_write),
      .issue_i         (sel),
      .issue_chain_i   (iss_chain),
      .issue_chain_id_i(iss_chain_id),
      .rd_busy_o       (rd_busy),
      .rd_span_o       (rd_span),
      .wr_busy_o       (wr_busy),
      .wr_span_o       (wr_span),
      .wr_id_o         (wr_id),
      .rd_id_ready_o   (rd_id_ready),
      .rd_id_spare_o   (rd_id_spare),
      .rd_free_id_o    (rd_free_id),
      .wr_entry_ready_o(wr_entry_ready),
      .wr_entry_spare_o(wr_entry_spare),
      .wr_free_entry_o (wr_free_entry),
      .wr_id_ready_o   (wr_id_ready),
      .wr_free_id_o    (wr_free_id),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .rbuf_full_i     (rbuf_full),
      .bbuf_full_i     (bbuf_full),
      .r_push_o        (r_push),
      .r_requester_o   (r_requester),
      .r_beat_o        (r_beat),
      .b_push_o        (b_push),
      .b_requester_o   (b_requester),
      .b_resp_o        (b_resp)
  );

  // Response buffers, one per requester
  for (genvar r = 0; r < MemRequesters; r++) begin : gen_rsp
    rbeat_t rbuf_head;
    bresp_t bbuf_head;
    logic take_b, take_r;

    aln_fifo #(
        .Width($bits(rbeat_t)),
        .Depth(RspDepth)
    ) u_rbuf (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (r_push && r_requester == req_idx_t'(r)),
        .data_i (r_beat),
        .full_o (rbuf_full[r]),
        .pop_i  (take_r),
        .data_o (rbuf_head),
        .empty_o(rbuf_empty[r]),
        .count_o()
    );

    aln_fifo #(
        .Width($bits(bresp_t)),
        .Depth(RspDepth)
    ) u_bbuf (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (b_push && b_requester == req_idx_t'(r)),
        .data_i (b_resp),
        .full_o (bbuf_full[r]),
        .pop_i  (take_b),
        .data_o (bbuf_head),
        .empty_o(bbuf_empty[r]),
        .count_o()
    );

    // Write responses go first, they are a single beat
    assign take_b = rsp_ready_i[r] && !bbuf_empty[r];
    assign take_r = rsp_ready_i[r] && bbuf_empty[r] && !rbuf_empty[r];

    assign rsp_valid_o[r] = !bbuf_empty[r] || !rbuf_empty[r];

    always_comb begin
      rsp_o[r] = '0;
      if (!bbuf_empty[r]) begin
        rsp_o[r].write = 1'b1;
        rsp_o[r].tag   = bbuf_head.tag;
        rsp_o[r].last  = 1'b1;
        rsp_o[r].error = bbuf_head.error;
      end else begin
        rsp_o[r].tag   = rbuf_head.tag;
        rsp_o[r].data  = rbuf_head.data;
        rsp_o[r].last  = rbuf_head.last;
        rsp_o[r].error = rbuf_head.error;
      end
    end

  end

  // Assertions
  logic [MemRequesters-1:0] req_bad;

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      req_bad[r] = req_valid_i[r]
                   && ((13'(req_i[r].addr[PageLsb-1:0]) + 13'(req_i[r].bytes) > 13'(PageBytes))
                       || (req_i[r].bytes == '0)
                       || (req_i[r].bytes > MemLenWidth'(MaxBurstBytes)));
    end
  end

  `ALN_ASSERT(ReqShape_A, req_bad == '0)
  `ALN_ASSERT(ArStable_A, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                          ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `ALN_ASSERT(AwStable_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                          ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}))
  `ALN_ASSERT(WStable_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                         ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
  `ALN_ASSERT_KNOWN(AxiValidKnown_A, {m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o,
                                      m_axi_rready_o, m_axi_bready_o})
  `ALN_ASSERT_KNOWN(ReqReadyKnown_A, req_ready_o)
  `ALN_ASSERT(
      IdleInReset_A,
      !rst_ni |-> req_ready_o == '0 && !m_axi_rready_o && !m_axi_bready_o && wdata_ready_o == '0,
      clk_i, 1'b1)

endmodule
