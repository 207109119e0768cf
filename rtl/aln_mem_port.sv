// Memory port: requester arbitration, AXI4 manager and access ordering
//
// Requests are picked by weighted round-robin over the requesters (cfg.mem_share), one burst per
// grant, and compared with every outstanding access in the next cycle. The access then waits in
// one of three slots that its requester has for each kind until it may issue: a read waits for
// overlapping older writes, a write for overlapping older reads and for the older writes of its
// requester, and a write over older writes of one AWID goes out on that AWID. A waiting access holds
// up only the accesses that overlap it and its requester's later writes, never an unrelated read or
// write. One ready slot issues per cycle, its requester again chosen by weighted round-robin.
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

  // No FIFO fill level is needed here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned BeatOffsetWidth = $clog2(DataBytes);
  // Three slots of a kind let one requester stream an access per cycle, because a slot is counted
  // busy from the grant until the cycle after its access issues
  localparam int unsigned KindSlots = 3;
  localparam int unsigned Slots = 2 * MemRequesters * KindSlots;
  localparam int unsigned SlotIdxWidth = $clog2(Slots);
  localparam int unsigned RspDepth = 2;
  localparam logic [2:0] AxiSize = 3'($clog2(DataBytes));
  localparam logic [1:0] AxiIncr = 2'b01;

  typedef logic [SlotIdxWidth-1:0] slot_idx_t;
  typedef logic [Slots-1:0] slot_vec_t;

  typedef struct packed {
    logic [ManIdWidth-1:0] id;
    aln_maddr_t            addr;
    logic [7:0]            len;
  } axi_addr_t;

  function automatic int unsigned slot_base(req_idx_t requester, logic write);
    return (2 * 32'(requester) + 32'(write)) * KindSlots;
  endfunction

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

  // Slots and the outstanding tables
  slot_vec_t slot_valid_q;
  access_t [Slots-1:0] slot_q;
  logic [Slots-1:0][ReadIds-1:0] slot_rd_hit_q;
  logic [Slots-1:0][WriteMax-1:0] slot_wr_hit_q;
  slot_vec_t [Slots-1:0] slot_after_q;

  logic [ReadIds-1:0] rd_busy;
  span_t [ReadIds-1:0] rd_span;
  logic [WriteMax-1:0] wr_busy;
  span_t [WriteMax-1:0] wr_span;
  logic [WriteMax-1:0][ManIdWidth-1:0] wr_id;
  logic rd_id_ready, wr_entry_ready, wr_id_ready;
  rd_idx_t rd_free_id;
  wr_idx_t wr_free_entry;
  logic [ManIdWidth-1:0] wr_free_id;

  // Arbitration among requesters whose slot for the kind of their next access is free
  logic [MemRequesters-1:0] grant, slot_open;
  logic cmp_valid_q;
  access_t cmp_q;
  access_t granted;

  // Room per requester and kind, registered to keep the request ports off the slot logic. A slot
  // counts from the grant, and frees in the cycle after its access issues.
  logic [MemRequesters-1:0][1:0] open_d, open_q;
  slot_vec_t slot_valid_d;

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      slot_open[r] = open_q[r][req_i[r].write];
    end
  end

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      for (int k = 0; k < 2; k++) begin
        logic [1:0] used;
        used = 2'(grant[r] && (32'(req_i[r].write) == k));
        for (int i = 0; i < KindSlots; i++) begin
          used += 2'(slot_valid_d[slot_base(req_idx_t'(r), k[0])+i]);
        end
        open_d[r][k] = (32'(used) < KindSlots);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_d;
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

  // Issue choice: one ready slot per cycle. Whether a slot's hazards are clear, and the AWID it
  // chains on, are registered a cycle ahead to keep the table compares off the issue path. The
  // lag only errs on the safe side, because outstanding accesses only retire, and a slot whose
  // hazards were just added is held back for the cycle in which they are evaluated.
  slot_vec_t slot_ready, fire_grant;
  logic fire;
  slot_idx_t fire_idx;
  access_t sel;
  slot_vec_t slot_clear_d, slot_clear_q, slot_chain_d, slot_chain_q, slot_fresh_d;
  logic [Slots-1:0][ManIdWidth-1:0] slot_chain_id_d, slot_chain_id_q;
  logic ar_full, aw_full, worder_full;

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      logic [ManIdWidth-1:0] id_or, id_and;
      logic [ ReadIds-1:0] live_rd;
      logic [WriteMax-1:0] live_wr;
      live_rd = slot_rd_hit_q[k] & rd_busy;
      live_wr = slot_wr_hit_q[k] & wr_busy;
      id_or   = '0;
      id_and  = '1;
      for (int w = 0; w < WriteMax; w++) begin
        if (live_wr[w]) begin
          id_or  = id_or | wr_id[w];
          id_and = id_and & wr_id[w];
        end
      end
      slot_chain_d[k] = (live_wr != '0);
      slot_chain_id_d[k] = id_or;
      if (slot_q[k].write) begin
        slot_clear_d[k] = (live_rd == '0) && ((live_wr == '0) || (id_or == id_and));
      end else begin
        slot_clear_d[k] = (live_wr == '0);
      end
      if (slot_q[k].write) begin
        slot_ready[k] = slot_valid_q[k] && (slot_after_q[k] == '0) && slot_clear_q[k]
                        && wr_entry_ready && wr_id_ready && !aw_full && !worder_full;
      end else begin
        slot_ready[k] = slot_valid_q[k] && (slot_after_q[k] == '0) && slot_clear_q[k]
                        && rd_id_ready && !ar_full;
      end
    end
  end

  // The requester is chosen by its share again, so the shares hold also when every slot is full,
  // and within the requester its reads go first
  logic [MemRequesters-1:0] req_ready_any, fire_req;

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      req_ready_any[r] = 1'b0;
      for (int i = 0; i < 2 * KindSlots; i++) begin
        req_ready_any[r] |= slot_ready[slot_base(req_idx_t'(r), 1'b0)+i];
      end
    end
  end

  aln_wrr_arb #(
      .Width(MemRequesters)
  ) u_fire_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_ready_any),
      .weight_i (cfg_i.mem_share),
      .grant_o  (fire_req),
      .advance_i(1'b1)
  );

  always_comb begin
    fire_grant = '0;
    fire_idx   = '0;
    for (int r = 0; r < MemRequesters; r++) begin
      if (fire_req[r]) begin
        for (int i = 2 * KindSlots - 1; i >= 0; i--) begin
          if (slot_ready[slot_base(req_idx_t'(r), 1'b0)+i]) begin
            fire_idx = slot_idx_t'(slot_base(req_idx_t'(r), 1'b0) + i);
          end
        end
      end
    end
    fire_grant[fire_idx] = fire;
  end

  assign fire = (slot_ready != '0);
  assign sel  = slot_q[fire_idx];

  logic iss_read, iss_write, iss_chain;
  logic [ManIdWidth-1:0] iss_awid;
  assign iss_read  = fire && !sel.write;
  assign iss_write = fire && sel.write;
  assign iss_awid  = slot_chain_q[fire_idx] ? slot_chain_id_q[fire_idx] : wr_free_id;
  assign iss_chain = iss_write && slot_chain_q[fire_idx];

  // Compare stage: overlaps with the outstanding accesses, the access issuing now and the older
  // accesses still in their slots, which must issue first
  logic [ReadIds-1:0] cmp_rd_hit;
  logic [WriteMax-1:0] cmp_wr_hit;
  slot_vec_t cmp_after;
  logic cmp_meets_fire;

  always_comb begin
    for (int i = 0; i < ReadIds; i++) begin
      cmp_rd_hit[i] = rd_busy[i] && spans_overlap(rd_span[i], cmp_q.span);
    end
    for (int i = 0; i < WriteMax; i++) begin
      cmp_wr_hit[i] = wr_busy[i] && spans_overlap(wr_span[i], cmp_q.span);
    end
    cmp_meets_fire = fire && spans_overlap(sel.span, cmp_q.span);
    if (cmp_meets_fire) begin
      if (sel.write) begin
        cmp_wr_hit[wr_free_entry] = 1'b1;
      end else begin
        cmp_rd_hit[rd_free_id] = 1'b1;
      end
    end
    for (int k = 0; k < Slots; k++) begin
      cmp_after[k] = slot_valid_q[k] && !(fire && fire_idx == slot_idx_t'(k))
          && (((slot_q[k].write || cmp_q.write) && spans_overlap(slot_q[k].span, cmp_q.span)) ||
          (slot_q[k].write && cmp_q.write && slot_q[k].requester == cmp_q.requester));
    end
  end

  // Hazards of the compared access as it takes its slot. One that meets the access issuing now is
  // evaluated again in the next cycle, when that access is in the tables.
  logic cmp_clear, cmp_chain;
  logic [ManIdWidth-1:0] cmp_chain_id;

  always_comb begin
    logic [ManIdWidth-1:0] id_and;
    cmp_chain_id = '0;
    id_and = '1;
    for (int w = 0; w < WriteMax; w++) begin
      if (cmp_wr_hit[w]) begin
        cmp_chain_id = cmp_chain_id | wr_id[w];
        id_and = id_and & wr_id[w];
      end
    end
    cmp_chain = (cmp_wr_hit != '0);
    if (cmp_q.write) begin
      cmp_clear = !cmp_meets_fire && (cmp_rd_hit == '0) && (!cmp_chain || cmp_chain_id == id_and);
    end else begin
      cmp_clear = !cmp_meets_fire && !cmp_chain;
    end
  end

  // Free slot of the compared access's requester and kind
  slot_idx_t load_idx;
  logic load_found;

  always_comb begin
    load_idx   = '0;
    load_found = 1'b0;
    for (int i = KindSlots - 1; i >= 0; i--) begin
      if (!slot_valid_q[slot_base(cmp_q.requester, cmp_q.write)+i]) begin
        load_idx   = slot_idx_t'(slot_base(cmp_q.requester, cmp_q.write) + i);
        load_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_q       <= '0;
    end else begin
      cmp_valid_q <= (grant != '0);
      cmp_q       <= granted;
    end
  end

  always_comb begin
    slot_valid_d = slot_valid_q;
    if (fire) begin
      slot_valid_d[fire_idx] = 1'b0;
    end
    if (cmp_valid_q) begin
      slot_valid_d[load_idx] = 1'b1;
    end
  end

  // Slots that gain hazards from the access issuing now are evaluated again first
  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      slot_fresh_d[k] = fire && slot_after_q[k][fire_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_clear_q    <= '0;
      slot_chain_q    <= '0;
      slot_chain_id_q <= '0;
    end else begin
      slot_clear_q    <= slot_clear_d & ~slot_fresh_d;
      slot_chain_q    <= slot_chain_d;
      slot_chain_id_q <= slot_chain_id_d;
      if (cmp_valid_q) begin
        slot_clear_q[load_idx]    <= cmp_clear;
        slot_chain_q[load_idx]    <= cmp_chain;
        slot_chain_id_q[load_idx] <= cmp_chain_id;
      end
    end
  end

  // Slot update. The issuing access becomes a hazard of every slot that waited for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_q        <= '0;
      slot_rd_hit_q <= '0;
      slot_wr_hit_q <= '0;
      slot_after_q  <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      if (fire) begin
        for (int k = 0; k < Slots; k++) begin
          if (slot_after_q[k][fire_idx]) begin
            slot_after_q[k][fire_idx] <= 1'b0;
            if (sel.write) begin
              slot_wr_hit_q[k][wr_free_entry] <= 1'b1;
            end else begin
              slot_rd_hit_q[k][rd_free_id] <= 1'b1;
            end
          end
        end
      end
      if (cmp_valid_q) begin
        slot_q[load_idx]        <= cmp_q;
        slot_rd_hit_q[load_idx] <= cmp_rd_hit;
        slot_wr_hit_q[load_idx] <= cmp_wr_hit;
        slot_after_q[load_idx]  <= cmp_after;
      end
    end
  end

  // Address channels
  logic ar_empty, aw_empty;
  axi_addr_t ar_head, aw_head;

  aln_fifo #(
      .Width($bits(axi_addr_t)),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (iss_read),
      .data_i ({ManIdWidth'(rd_free_id), sel.addr, sel.len}),
      .full_o (ar_full),
      .pop_i  (m_axi_arvalid_o && m_axi_arready_i),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .count_o()
  );

  aln_fifo #(
      .Width($bits(axi_addr_t)),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (iss_write),
      .data_i ({iss_awid, sel.addr, sel.len}),
      .full_o (aw_full),
      .pop_i  (m_axi_awvalid_o && m_axi_awready_i),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .count_o()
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

  // Write data in issue order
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
      .push_i (iss_write),
      .data_i (sel.requester),
      .full_o (worder_full),
      .pop_i  (wsel_take && wsel.last),
      .data_o (worder_head),
      .empty_o(worder_empty),
      .count_o()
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

  aln_fifo #(
      .Width($bits(aln_mem_wdata_t)),
      .Depth(2)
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
      .issue_awid_i    (iss_awid),
      .rd_busy_o       (rd_busy),
      .rd_span_o       (rd_span),
      .wr_busy_o       (wr_busy),
      .wr_span_o       (wr_span),
      .wr_id_o         (wr_id),
      .rd_id_ready_o   (rd_id_ready),
      .rd_free_id_o    (rd_free_id),
      .wr_entry_ready_o(wr_entry_ready),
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
`ifndef SYNTHESIS
  // Outstanding accesses that were outstanding in the cycle before too, so an ID that retired and
  // was given to a new access since does not count
  logic [ ReadIds-1:0] rd_busy_prev_q;
  logic [WriteMax-1:0] wr_busy_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_prev_q <= '0;
      wr_busy_prev_q <= '0;
    end else begin
      rd_busy_prev_q <= rd_busy;
      wr_busy_prev_q <= wr_busy;
    end
  end

  `ALN_ASSERT(ReadNeverAfterWrite_A,
              iss_read |-> (slot_wr_hit_q[fire_idx] & wr_busy & wr_busy_prev_q) == '0)
  `ALN_ASSERT(WriteNeverAfterRead_A,
              iss_write |-> (slot_rd_hit_q[fire_idx] & rd_busy & rd_busy_prev_q) == '0)
`endif
  `ALN_ASSERT(FireAfterOlder_A, fire |-> slot_after_q[fire_idx] == '0)
  `ALN_ASSERT(SlotLoadWhenFree_A, cmp_valid_q |-> load_found)
  `ALN_ASSERT(FireOneHot_A, $onehot0(fire_grant))
  `ALN_ASSERT_KNOWN(AxiValidKnown_A, {m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o,
                                      m_axi_rready_o, m_axi_bready_o})
  `ALN_ASSERT_KNOWN(ReqReadyKnown_A, req_ready_o)
  `ALN_ASSERT(
      IdleInReset_A,
      !rst_ni |-> req_ready_o == '0 && !m_axi_rready_o && !m_axi_bready_o && wdata_ready_o == '0,
      clk_i, 1'b1)
  `ALN_COVER(ChainedWrite_C, iss_chain)
  `ALN_COVER(ReadPassesWaitingWrite_C, iss_read && (slot_valid_q & ~slot_ready) != '0)
  `ALN_COVER(ReadWaitsForWrite_C, cmp_valid_q && !cmp_q.write && cmp_wr_hit != '0)
  `ALN_COVER(SixSlotsWaiting_C, $countones(slot_valid_q & ~slot_ready) >= 6)
  `ALN_COVER(WaitsForOlderSlot_C, cmp_valid_q && cmp_after != '0)

endmodule
