// Memory port: requester arbitration, AXI4 manager and access ordering
//
// Requests are picked by weighted round-robin over the requesters (cfg.mem_share) and pass an
// in-order pipeline: arbitration, a compare stage that matches the request against every
// outstanding access, and an issue stage that decides from the registered match. A read waits
// behind an overlapping older write, a write behind an overlapping older read, and a write that
// overlaps older writes of one AWID is issued on that AWID, because AXI keeps writes of one ID in
// order. An access that waits for an older one is set aside in one of a few park slots so that
// later accesses keep flowing. Read data and write responses are routed back by ID through a small
// buffer per requester.
module aln_mem_port
  import aln_pkg::*;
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

  // Only the shares are read from cfg, and only resp[1] tells OKAY from an error
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cfg_t unused_cfg;
  logic [1:0] unused_resp;
  assign unused_cfg  = cfg_i;
  assign unused_resp = {m_axi_bresp_i[0], m_axi_rresp_i[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // No FIFO fill level is needed here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned ReqIdxWidth = $clog2(MemRequesters);
  localparam int unsigned PageLsb = 12;
  localparam int unsigned PageWidth = MemAddrWidth - PageLsb;
  localparam int unsigned WordIdxWidth = PageLsb - 3;
  localparam int unsigned BeatOffsetWidth = $clog2(DataBytes);
  localparam int unsigned RdIdxWidth = (ReadIds > 1) ? $clog2(ReadIds) : 1;
  localparam int unsigned WrIdxWidth = (WriteMax > 1) ? $clog2(WriteMax) : 1;
  localparam int unsigned WriteIds = WriteMax;
  localparam int unsigned RspDepth = 2;
  localparam logic [2:0] AxiSize = 3'($clog2(DataBytes));
  localparam logic [1:0] AxiIncr = 2'b01;

  typedef logic [ReqIdxWidth-1:0] req_idx_t;
  typedef logic [RdIdxWidth-1:0] rd_idx_t;
  typedef logic [WrIdxWidth-1:0] wr_idx_t;

  // Words touched by an access. Requests stay inside one 4 KB page, so the 8-byte words form
  // one interval of the page and two accesses overlap exactly when their intervals intersect.
  // This is the line range with partial word masks at both ends, kept as two word indices.
  typedef struct packed {
    logic [PageWidth-1:0]    page;
    logic [WordIdxWidth-1:0] first;
    logic [WordIdxWidth-1:0] last;
  } span_t;

  typedef struct packed {
    logic                   write;
    req_idx_t               requester;
    logic [MemTagWidth-1:0] tag;
    aln_maddr_t             addr;
    logic [7:0]             len;
    span_t                  span;
  } access_t;

  typedef struct packed {
    logic [ManIdWidth-1:0] id;
    aln_maddr_t            addr;
    logic [7:0]            len;
  } axi_addr_t;

  typedef struct packed {
    logic [MemTagWidth-1:0] tag;
    logic [DataWidth-1:0]   data;
    logic                   last;
    logic                   error;
  } rbeat_t;

  typedef struct packed {
    logic [MemTagWidth-1:0] tag;
    logic                   error;
  } bresp_t;

  function automatic logic spans_overlap(span_t a, span_t b);
    return (a.page == b.page) && (a.first <= b.last) && (b.first <= a.last);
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

  // Arbitration
  logic [MemRequesters-1:0] grant;
  logic cmp_valid_q, cmp_advance;
  access_t cmp_q;
  access_t granted;

  aln_wrr_arb #(
      .Width(MemRequesters)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_valid),
      .weight_i (cfg_i.mem_share),
      .grant_o  (grant),
      .advance_i(cmp_advance)
  );

  always_comb begin
    granted = '0;
    for (int r = 0; r < MemRequesters; r++) begin
      if (grant[r]) begin
        granted = shaped[r];
      end
    end
  end

  assign req_ready_o = cmp_advance ? grant : '0;

  // Outstanding reads, indexed by ARID
  logic    [ReadIds-1:0]  rd_busy_q;
  span_t   [ReadIds-1:0]  rd_span_q;
  req_idx_t [ReadIds-1:0] rd_requester_q;
  logic [ReadIds-1:0][MemTagWidth-1:0] rd_tag_q;

  // Outstanding writes, by table entry, with their AWID and the next write on that AWID
  logic    [WriteMax-1:0]  wr_busy_q;
  span_t   [WriteMax-1:0]  wr_span_q;
  req_idx_t [WriteMax-1:0] wr_requester_q;
  logic [WriteMax-1:0][MemTagWidth-1:0] wr_tag_q;
  logic [WriteMax-1:0][ManIdWidth-1:0]  wr_id_q;
  wr_idx_t [WriteMax-1:0]  wr_next_q;

  // Order of writes on each AWID
  logic    [WriteIds-1:0]  id_busy_q;
  wr_idx_t [WriteIds-1:0]  id_head_q;
  wr_idx_t [WriteIds-1:0]  id_tail_q;

  // Compare stage
  logic iss_valid_q, iss_fire;
  access_t iss_q;
  logic [ReadIds-1:0] cmp_rd_hit;
  logic [WriteMax-1:0] cmp_wr_hit;

  always_comb begin
    for (int i = 0; i < ReadIds; i++) begin
      cmp_rd_hit[i] = rd_busy_q[i] && spans_overlap(rd_span_q[i], cmp_q.span);
    end
    for (int i = 0; i < WriteMax; i++) begin
      cmp_wr_hit[i] = wr_busy_q[i] && spans_overlap(wr_span_q[i], cmp_q.span);
    end
  end

  logic cmp_move, iss_leave;
  assign cmp_move = cmp_valid_q && (!iss_valid_q || iss_leave);
  assign cmp_advance = !cmp_valid_q || cmp_move;

  // Issue stage state
  logic [ReadIds-1:0] iss_rd_hit_q, iss_rd_hit_d;
  logic [WriteMax-1:0] iss_wr_hit_q, iss_wr_hit_d;
  rd_idx_t iss_rd_id;
  wr_idx_t iss_wr_entry;
  logic [ManIdWidth-1:0] iss_awid;

  // Parked accesses
  localparam int unsigned ParkSlots = 4;
  localparam int unsigned ParkIdxWidth = $clog2(ParkSlots);

  typedef logic [ParkIdxWidth-1:0] park_idx_t;

  logic [ParkSlots-1:0] park_valid_q;
  access_t [ParkSlots-1:0] park_q;
  logic [ParkSlots-1:0][ReadIds-1:0] park_rd_hit_q;
  logic [ParkSlots-1:0][WriteMax-1:0] park_wr_hit_q;
  logic park_fire, park_take, iss_behind_park;
  park_idx_t park_fire_idx, park_take_idx;

  // The access that issues this cycle, from a park slot or the issue stage. Its overlap with the
  // younger accesses is compared per source and then selected, to keep the compare off the mux.
  logic sel_fire;
  access_t sel_q;
  logic [WriteMax-1:0] sel_live_wr_hit;
  logic [ParkSlots-1:0] park_cmp_overlap, park_iss_overlap;
  logic sel_cmp_overlap, sel_iss_overlap;

  always_comb begin
    iss_rd_hit_d = cmp_rd_hit;
    iss_wr_hit_d = cmp_wr_hit;
    if (sel_fire && sel_cmp_overlap) begin
      if (sel_q.write) begin
        iss_wr_hit_d[iss_wr_entry] = 1'b1;
      end else begin
        iss_rd_hit_d[iss_rd_id] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q  <= 1'b0;
      cmp_q        <= '0;
      iss_valid_q  <= 1'b0;
      iss_q        <= '0;
      iss_rd_hit_q <= '0;
      iss_wr_hit_q <= '0;
    end else begin
      if (cmp_advance) begin
        cmp_valid_q <= (req_valid != '0);
        cmp_q       <= granted;
      end
      if (cmp_move) begin
        iss_valid_q  <= 1'b1;
        iss_q        <= cmp_q;
        iss_rd_hit_q <= iss_rd_hit_d;
        iss_wr_hit_q <= iss_wr_hit_d;
      end else if (iss_leave) begin
        iss_valid_q <= 1'b0;
      end else if (park_fire && sel_iss_overlap) begin
        if (sel_q.write) begin
          iss_wr_hit_q[iss_wr_entry] <= 1'b1;
        end else begin
          iss_rd_hit_q[iss_rd_id] <= 1'b1;
        end
      end
    end
  end

  // Issue decision
  logic [ ReadIds-1:0] live_rd_hit;
  logic [WriteMax-1:0] live_wr_hit;
  logic [ManIdWidth-1:0] hit_id_or, hit_id_and;
  logic wr_hits_one_id;
  logic rd_id_ready_q, wr_entry_ready_q, wr_id_ready_q;
  rd_idx_t rd_free_id_q;
  wr_idx_t wr_free_entry_q;
  logic [ManIdWidth-1:0] wr_free_id_q;
  logic ar_full, aw_full, worder_full;
  logic iss_blocked;

  assign live_rd_hit = iss_rd_hit_q & rd_busy_q;
  assign live_wr_hit = iss_wr_hit_q & wr_busy_q;

  always_comb begin
    hit_id_or  = '0;
    hit_id_and = '1;
    for (int i = 0; i < WriteMax; i++) begin
      if (live_wr_hit[i]) begin
        hit_id_or  = hit_id_or | wr_id_q[i];
        hit_id_and = hit_id_and & wr_id_q[i];
      end
    end
  end

  assign wr_hits_one_id = (live_wr_hit == '0) || (hit_id_or == hit_id_and);

  always_comb begin
    if (iss_q.write) begin
      iss_blocked = (live_rd_hit != '0) || !wr_hits_one_id || !wr_entry_ready_q
                    || !wr_id_ready_q || aw_full || worder_full;
    end else begin
      iss_blocked = (live_wr_hit != '0) || !rd_id_ready_q || ar_full;
    end
  end

  // An access that waits for an older one moves to a free park slot, and the next access goes
  // ahead unless it conflicts with a parked one (overlap with a write on either side). A write
  // also waits behind a parked write of its own requester, because write data follows each
  // requester's request order. Parked accesses never conflict with each other, and they have
  // priority for the one issue slot.
  logic iss_hazard;
  logic [ParkSlots-1:0] park_ready, park_conflict;
  logic [ParkSlots-1:0][WriteMax-1:0] park_live_wr_hit;
  logic [ParkSlots-1:0][ManIdWidth-1:0] park_awid;
  logic [ManIdWidth-1:0] iss_own_awid;

  always_comb begin
    park_fire_idx = '0;
    park_take_idx = '0;
    for (int i = ParkSlots - 1; i >= 0; i--) begin
      logic [ManIdWidth-1:0] id_or, id_and;
      logic one_id;
      park_live_wr_hit[i] = park_wr_hit_q[i] & wr_busy_q;
      id_or = '0;
      id_and = '1;
      for (int w = 0; w < WriteMax; w++) begin
        if (park_live_wr_hit[i][w]) begin
          id_or  = id_or | wr_id_q[w];
          id_and = id_and & wr_id_q[w];
        end
      end
      one_id = (park_live_wr_hit[i] == '0) || (id_or == id_and);
      park_awid[i] = (park_live_wr_hit[i] != '0) ? id_or : wr_free_id_q;
      if (park_q[i].write) begin
        park_ready[i] = park_valid_q[i] && ((park_rd_hit_q[i] & rd_busy_q) == '0) && one_id
                        && wr_entry_ready_q && wr_id_ready_q && !aw_full && !worder_full;
      end else begin
        park_ready[i] = park_valid_q[i] && (park_live_wr_hit[i] == '0) && rd_id_ready_q && !ar_full;
      end
      park_cmp_overlap[i] = spans_overlap(park_q[i].span, cmp_q.span);
      park_iss_overlap[i] = spans_overlap(park_q[i].span, iss_q.span);
      park_conflict[i] = park_valid_q[i] && (park_q[i].write || iss_q.write) &&
          (park_iss_overlap[i] || (park_q[i].write && park_q[i].requester == iss_q.requester));
      if (park_ready[i]) begin
        park_fire_idx = park_idx_t'(i);
      end
      if (!park_valid_q[i]) begin
        park_take_idx = park_idx_t'(i);
      end
    end
  end

  assign iss_hazard = iss_q.write ? ((live_rd_hit != '0) || !wr_hits_one_id) : (live_wr_hit != '0);
  assign park_fire = (park_ready != '0);
  assign iss_behind_park = (park_conflict != '0);
  assign park_take = iss_valid_q && iss_hazard && !iss_behind_park && !(&park_valid_q);
  assign iss_fire = iss_valid_q && !iss_blocked && !park_fire && !iss_behind_park;
  assign iss_leave = iss_fire || park_take;
  assign iss_own_awid = (live_wr_hit != '0) ? hit_id_or : wr_free_id_q;

  assign sel_fire = park_fire || iss_fire;
  assign sel_q = park_fire ? park_q[park_fire_idx] : iss_q;
  assign sel_live_wr_hit = park_fire ? park_live_wr_hit[park_fire_idx] : live_wr_hit;
  assign sel_cmp_overlap = park_fire ? park_cmp_overlap[park_fire_idx] : spans_overlap(
      iss_q.span, cmp_q.span
  );
  assign sel_iss_overlap = park_iss_overlap[park_fire_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q  <= '0;
      park_q        <= '0;
      park_rd_hit_q <= '0;
      park_wr_hit_q <= '0;
    end else begin
      if (park_take) begin
        park_valid_q[park_take_idx]  <= 1'b1;
        park_q[park_take_idx]        <= iss_q;
        park_rd_hit_q[park_take_idx] <= live_rd_hit;
        park_wr_hit_q[park_take_idx] <= live_wr_hit;
      end
      if (park_fire) begin
        park_valid_q[park_fire_idx] <= 1'b0;
      end
    end
  end

  assign iss_rd_id = rd_free_id_q;
  assign iss_wr_entry = wr_free_entry_q;
  assign iss_awid = park_fire ? park_awid[park_fire_idx] : iss_own_awid;

  logic iss_read, iss_write, iss_chain;
  assign iss_read  = sel_fire && !sel_q.write;
  assign iss_write = sel_fire && sel_q.write;
  assign iss_chain = iss_write && (sel_live_wr_hit != '0);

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
      .data_i ({ManIdWidth'(iss_rd_id), sel_q.addr, sel_q.len}),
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
      .data_i ({iss_awid, sel_q.addr, sel_q.len}),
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
      .data_i (sel_q.requester),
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

  // Read data stage
  logic r_valid_q;
  logic [ManIdWidth-1:0] r_id_q;
  logic [DataWidth-1:0] r_data_q;
  logic r_error_q, r_last_q;
  req_idx_t r_requester;
  logic [MemRequesters-1:0] rbuf_full, rbuf_empty;
  logic r_push, r_retire;
  rd_idx_t r_entry;

  assign r_entry = rd_idx_t'(r_id_q);
  assign r_requester = rd_requester_q[r_entry];
  assign r_push = r_valid_q && !rbuf_full[r_requester];
  assign r_retire = r_push && r_last_q;
  assign m_axi_rready_o = active_q && (!r_valid_q || r_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_data_q  <= '0;
      r_error_q <= 1'b0;
      r_last_q  <= 1'b0;
    end else if (m_axi_rready_o) begin
      r_valid_q <= m_axi_rvalid_i && active_q;
      if (m_axi_rvalid_i) begin
        r_id_q    <= m_axi_rid_i;
        r_data_q  <= m_axi_rdata_i;
        r_error_q <= m_axi_rresp_i[1];
        r_last_q  <= m_axi_rlast_i;
      end
    end
  end

  // Write response stage
  logic b_valid_q;
  logic [ManIdWidth-1:0] b_id_q;
  logic b_error_q;
  wr_idx_t b_entry;
  req_idx_t b_requester;
  logic [MemRequesters-1:0] bbuf_full, bbuf_empty;
  logic b_push;

  assign b_entry = id_head_q[b_id_q[WrIdxWidth-1:0]];
  assign b_requester = wr_requester_q[b_entry];
  assign b_push = b_valid_q && !bbuf_full[b_requester];
  assign m_axi_bready_o = active_q && (!b_valid_q || b_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else if (m_axi_bready_o) begin
      b_valid_q <= m_axi_bvalid_i && active_q;
      if (m_axi_bvalid_i) begin
        b_id_q    <= m_axi_bid_i;
        b_error_q <= m_axi_bresp_i[1];
      end
    end
  end

  // Read table
  logic [ReadIds-1:0] rd_busy_d;
  logic rd_id_ready_d;
  rd_idx_t rd_free_id_d;

  always_comb begin
    rd_busy_d = rd_busy_q;
    if (iss_read) begin
      rd_busy_d[iss_rd_id] = 1'b1;
    end
    if (r_retire) begin
      rd_busy_d[r_entry] = 1'b0;
    end
    rd_id_ready_d = 1'b0;
    rd_free_id_d  = '0;
    for (int i = ReadIds - 1; i >= 0; i--) begin
      if (!rd_busy_d[i]) begin
        rd_id_ready_d = 1'b1;
        rd_free_id_d  = rd_idx_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q     <= '0;
      rd_id_ready_q <= 1'b0;
      rd_free_id_q  <= '0;
    end else begin
      rd_busy_q     <= rd_busy_d;
      rd_id_ready_q <= rd_id_ready_d;
      rd_free_id_q  <= rd_free_id_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_read) begin
      rd_span_q[iss_rd_id]      <= sel_q.span;
      rd_requester_q[iss_rd_id] <= sel_q.requester;
      rd_tag_q[iss_rd_id]       <= sel_q.tag;
    end
  end

  // Write table and AWID order
  logic b_retire;
  wr_idx_t b_id_idx, iss_id_idx;
  logic [WriteMax-1:0] wr_busy_d;
  logic [WriteIds-1:0] id_busy_d;
  wr_idx_t [WriteIds-1:0] id_head_d, id_tail_d;
  logic wr_entry_ready_d, wr_id_ready_d;
  wr_idx_t wr_free_entry_d;
  logic [ManIdWidth-1:0] wr_free_id_d;
  logic link_write;
  wr_idx_t link_entry;

  assign b_retire   = b_push;
  assign b_id_idx   = wr_idx_t'(b_id_q);
  assign iss_id_idx = wr_idx_t'(iss_awid);

  always_comb begin
    wr_busy_d  = wr_busy_q;
    id_busy_d  = id_busy_q;
    id_head_d  = id_head_q;
    id_tail_d  = id_tail_q;
    link_write = 1'b0;
    link_entry = '0;

    if (b_retire) begin
      wr_busy_d[b_entry] = 1'b0;
      if (id_tail_q[b_id_idx] == b_entry) begin
        id_busy_d[b_id_idx] = 1'b0;
      end else begin
        id_head_d[b_id_idx] = wr_next_q[b_entry];
      end
    end

    if (iss_write) begin
      wr_busy_d[iss_wr_entry] = 1'b1;
      id_tail_d[iss_id_idx]   = iss_wr_entry;
      id_busy_d[iss_id_idx]   = 1'b1;
      if (!id_busy_q[iss_id_idx] || (b_retire && b_id_idx == iss_id_idx
                                     && id_tail_q[iss_id_idx] == b_entry)) begin
        id_head_d[iss_id_idx] = iss_wr_entry;
      end else begin
        link_write = 1'b1;
        link_entry = id_tail_q[iss_id_idx];
      end
    end

    wr_entry_ready_d = 1'b0;
    wr_free_entry_d  = '0;
    for (int i = WriteMax - 1; i >= 0; i--) begin
      if (!wr_busy_d[i]) begin
        wr_entry_ready_d = 1'b1;
        wr_free_entry_d  = wr_idx_t'(i);
      end
    end
    wr_id_ready_d = 1'b0;
    wr_free_id_d  = '0;
    for (int i = WriteIds - 1; i >= 0; i--) begin
      if (!id_busy_d[i]) begin
        wr_id_ready_d = 1'b1;
        wr_free_id_d  = ManIdWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q        <= '0;
      id_busy_q        <= '0;
      id_head_q        <= '0;
      id_tail_q        <= '0;
      wr_entry_ready_q <= 1'b0;
      wr_free_entry_q  <= '0;
      wr_id_ready_q    <= 1'b0;
      wr_free_id_q     <= '0;
    end else begin
      wr_busy_q        <= wr_busy_d;
      id_busy_q        <= id_busy_d;
      id_head_q        <= id_head_d;
      id_tail_q        <= id_tail_d;
      wr_entry_ready_q <= wr_entry_ready_d;
      wr_free_entry_q  <= wr_free_entry_d;
      wr_id_ready_q    <= wr_id_ready_d;
      wr_free_id_q     <= wr_free_id_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_write) begin
      wr_span_q[iss_wr_entry]      <= sel_q.span;
      wr_requester_q[iss_wr_entry] <= sel_q.requester;
      wr_tag_q[iss_wr_entry]       <= sel_q.tag;
      wr_id_q[iss_wr_entry]        <= iss_awid;
    end
    if (link_write) begin
      wr_next_q[link_entry] <= iss_wr_entry;
    end
  end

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
        .data_i ({rd_tag_q[r_entry], r_data_q, r_last_q, r_error_q}),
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
        .data_i ({wr_tag_q[b_entry], b_error_q}),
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
  `ALN_ASSERT(RidKnown_A, r_valid_q |-> (r_id_q < ManIdWidth'(ReadIds)) && rd_busy_q[r_entry])
  `ALN_ASSERT(
      BidKnown_A,
      b_valid_q |-> (b_id_q < ManIdWidth'(WriteIds)) && id_busy_q[b_id_idx] && wr_busy_q[b_entry] && wr_id_q[b_entry] == b_id_q)
  `ALN_ASSERT(ReadNeverAfterWrite_A, iss_read |-> sel_live_wr_hit == '0)
  `ALN_ASSERT(OneIssuePerCycle_A, !(park_fire && iss_fire))
  `ALN_ASSERT(NothingPassesParkedOverlap_A, iss_fire |-> !iss_behind_park)
  `ALN_ASSERT(WriteNeverAfterRead_A, iss_fire && iss_q.write |-> live_rd_hit == '0)
  `ALN_ASSERT(ParkedWriteNeverAfterRead_A,
              park_fire && sel_q.write |-> (park_rd_hit_q[park_fire_idx] & rd_busy_q) == '0)
  `ALN_ASSERT(ChainOnBusyId_A, iss_chain |-> id_busy_q[iss_id_idx])
  `ALN_ASSERT(FreeIdIsFree_A, rd_id_ready_q |-> !rd_busy_q[rd_free_id_q])
  `ALN_ASSERT(FreeEntryIsFree_A, wr_entry_ready_q |-> !wr_busy_q[wr_free_entry_q])
  `ALN_ASSERT(WriteIdsCover_A, $countones(id_busy_q) <= $countones(wr_busy_q))
  `ALN_ASSERT_KNOWN(AxiValidKnown_A, {m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o,
                                      m_axi_rready_o, m_axi_bready_o})
  `ALN_ASSERT_KNOWN(ReqReadyKnown_A, req_ready_o)
  `ALN_ASSERT(
      IdleInReset_A,
      !rst_ni |-> req_ready_o == '0 && !m_axi_rready_o && !m_axi_bready_o && wdata_ready_o == '0,
      clk_i, 1'b1)
  `ALN_COVER(ChainedWrite_C, iss_chain)
  `ALN_COVER(ReadWaitsForWrite_C, iss_valid_q && !iss_q.write && live_wr_hit != '0)
  `ALN_COVER(AccessPassesParked_C, park_valid_q != '0 && iss_fire)
  `ALN_COVER(WriteParked_C, park_take && iss_q.write)
  `ALN_COVER(ParkFull_C, &park_valid_q)
  `ALN_COVER(WriteWaitsForRead_C, iss_valid_q && iss_q.write && live_rd_hit != '0)

endmodule
