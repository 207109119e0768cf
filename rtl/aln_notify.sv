// Completion queues and interrupt coalescing for the local cores
//
// Async completions and watermark events wait per core, completions in a shared store with eight
// entries a core (one per async tag) and events in a two-entry queue a core. Every cycle we pick a
// core that has something waiting and room in its queue, reserve its slot and write the 16-byte
// entry, with up to eight writes in flight. A core's tail moves in slot order past entries whose
// write came back or was given up, so one core's full, disabled or failing queue holds up only its
// own entries. A core's interrupt rises on a count or when its head entry has waited the timeout
// since CQ_TAIL passed it, and falls when the core moves its head.
module aln_notify
  import aln_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  aln_tile_t                                        tile_id_i,
    // Only the completion queue and interrupt settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_cfg_t                                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             cpl_valid_i,
    input  aln_result_t                                      cpl_i,
    output logic                                             cpl_ready_o,
    output logic           [  LocalCores-1:0][AsyncTags-1:0] cpl_free_o,
    input  logic                                             wm_valid_i,
    input  logic           [CoreIdxWidth-1:0]                wm_core_i,
    input  aln_gaddr_t                                       wm_handle_i,
    output logic                                             wm_drop_o,
    input  logic           [  LocalCores-1:0][         31:0] cq_head_i,
    output logic           [  LocalCores-1:0][         31:0] cq_tail_o,
    input  logic                                             err_pending_i,
    output logic                                             err_valid_o,
    output aln_err_t                                         err_o,
    output logic                                             evt_err_valid_o,
    output aln_err_t                                         evt_err_o,
    output logic                                             mem_req_valid_o,
    output aln_mem_req_t                                     mem_req_o,
    input  logic                                             mem_req_ready_i,
    output logic                                             mem_wdata_valid_o,
    output aln_mem_wdata_t                                   mem_wdata_o,
    input  logic                                             mem_wdata_ready_i,
    input  logic                                             mem_rsp_valid_i,
    // Only write responses come back, so the data bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_mem_rsp_t                                     mem_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             mem_rsp_ready_o,
    output logic           [  LocalCores-1:0]                irq_o
);

  `include "aln_assert.svh"

  localparam int unsigned CoreWidth = $clog2(LocalCores);
  localparam int unsigned TagWidth = $clog2(AsyncTags);
  localparam int unsigned StoreDepth = LocalCores * AsyncTags;
  localparam int unsigned EventDepth = 2;
  localparam int unsigned InFlight = 8;
  localparam int unsigned FlightIdxWidth = $clog2(InFlight);
  localparam int unsigned SeqWidth = $clog2(InFlight);
  localparam int unsigned WriteRetries = 3;
  localparam int unsigned TriesWidth = $clog2(WriteRetries + 1);
  localparam int unsigned EntryBytes = 16;
  localparam int unsigned LaneWidth = $clog2(DataBytes);
  localparam int unsigned TimerWidth = 16;

  typedef logic [CoreWidth-1:0] core_t;
  typedef logic [TagWidth-1:0] tag_t;

  typedef struct packed {
    tag_t        tag;
    aln_opcode_e opcode;
    aln_status_e status;
    logic [39:0] result1;
    logic [63:0] result0;
  } stored_cpl_t;

  typedef enum logic [1:0] {
    KIND_CPL,
    KIND_EVENT,
    KIND_DROP
  } kind_e;

  // Ports open the cycle after reset ends
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Queue pointers and per-core state
  logic [LocalCores-1:0][31:0] issued_q, tail_q;
  logic [LocalCores-1:0][InFlight-1:0] done_q;
  logic [LocalCores-1:0] room_q, off_q, picked_q, picked2_q;
  logic [LocalCores-1:0][31:0] used_q, high_mask_q;
  logic [LocalCores-1:0] flight_ok_q;

  // Completion store, one FIFO of eight a core
  logic [LocalCores-1:0][TagWidth-1:0] cpl_rd_q, cpl_wr_q;
  logic [LocalCores-1:0][TagWidth:0] cpl_count_q;
  logic [LocalCores-1:0] cpl_push, cpl_pop;
  logic store_re;
  logic [$clog2(StoreDepth)-1:0] store_raddr;
  stored_cpl_t store_wdata, store_rdata;
  core_t arrive_core;

  assign arrive_core = cpl_i.dst.core[CoreWidth-1:0];
  assign cpl_ready_o = active_q && cpl_count_q[arrive_core] != (TagWidth + 1)'(AsyncTags);
  assign store_wdata = '{
          tag: cpl_i.slot[TagWidth-1:0],
          opcode: cpl_i.opcode,
          status: cpl_i.status,
          result1: cpl_i.result1[39:0],
          result0: cpl_i.result0
      };

  always_comb begin
    cpl_push = '0;
    if (cpl_valid_i && cpl_ready_o) cpl_push[arrive_core] = 1'b1;
  end

  aln_ram_1r1w #(
      .Width($bits(stored_cpl_t)),
      .Depth(StoreDepth)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (cpl_valid_i && cpl_ready_o),
      .waddr_i({arrive_core, cpl_wr_q[arrive_core]}),
      .wdata_i(store_wdata),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_rd_q    <= '0;
      cpl_wr_q    <= '0;
      cpl_count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < LocalCores; c++) begin
        if (cpl_push[c]) cpl_wr_q[c] <= cpl_wr_q[c] + 1'b1;
        if (cpl_pop[c]) cpl_rd_q[c] <= cpl_rd_q[c] + 1'b1;
        cpl_count_q[c] <= cpl_count_q[c] + (TagWidth + 1)'(cpl_push[c])
                          - (TagWidth + 1)'(cpl_pop[c]);
      end
    end
  end

  // Watermark events, two a core. An event that finds no place is dropped, counted and logged.
  logic [LocalCores-1:0][EventDepth-1:0] evt_valid_q;
  aln_gaddr_t [LocalCores-1:0][EventDepth-1:0] evt_handle_q;
  logic [LocalCores-1:0] evt_pop;
  logic wm_in_range, wm_accept, wm_drop;
  core_t wm_core;

  assign wm_core = wm_core_i[CoreWidth-1:0];
  assign wm_in_range = wm_core_i < CoreIdxWidth'(LocalCores);
  assign wm_accept = active_q && wm_valid_i && wm_in_range && cfg_i.cq[wm_core].enable
                     && !(evt_valid_q[wm_core][EventDepth-1] && !evt_pop[wm_core]);
  assign wm_drop = active_q && wm_valid_i && !wm_accept;

  logic [LocalCores-1:0][EventDepth-1:0] evt_valid_d;
  aln_gaddr_t [LocalCores-1:0][EventDepth-1:0] evt_handle_d;

  always_comb begin
    evt_valid_d  = evt_valid_q;
    evt_handle_d = evt_handle_q;
    for (int unsigned c = 0; c < LocalCores; c++) begin
      if (evt_pop[c]) begin
        evt_valid_d[c][0]  = evt_valid_q[c][1];
        evt_handle_d[c][0] = evt_handle_q[c][1];
        evt_valid_d[c][1]  = 1'b0;
      end
      if (wm_accept && wm_core == core_t'(c)) begin
        if (!evt_valid_d[c][0]) begin
          evt_valid_d[c][0]  = 1'b1;
          evt_handle_d[c][0] = wm_handle_i;
        end else begin
          evt_valid_d[c][1]  = 1'b1;
          evt_handle_d[c][1] = wm_handle_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q  <= '0;
      evt_handle_q <= '0;
    end else begin
      evt_valid_q  <= evt_valid_d;
      evt_handle_q <= evt_handle_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_err_valid_o <= 1'b0;
    end else begin
      evt_err_valid_o <= wm_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    evt_err_o <= '{
        code: ERR_EVENT_DROP,
        src: '{tile: tile_id_i, core: wm_core_i},
        opcode: aln_opcode_e'(WatermarkEventOpcode),
        addr: wm_handle_i
    };
  end

  assign wm_drop_o = evt_err_valid_o;

  // Room, from pointers two cycles old. The queue fill is subtracted in one stage and compared in
  // the next, so a core picked in either of the last two cycles waits for its new count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      high_mask_q <= '0;
      flight_ok_q <= '0;
      room_q      <= '0;
      off_q       <= '0;
    end else begin
      for (int unsigned c = 0; c < LocalCores; c++) begin
        used_q[c] <= issued_q[c] - cq_head_i[c];
        high_mask_q[c] <= 32'hffff_ffff << cfg_i.cq[c].size_log2;
        flight_ok_q[c] <= (SeqWidth + 1)'(issued_q[c][SeqWidth:0] - tail_q[c][SeqWidth:0])
                          < (SeqWidth + 1)'(InFlight);
        room_q[c] <= cfg_i.cq[c].enable && (used_q[c] & high_mask_q[c]) == '0 && flight_ok_q[c];
        off_q[c] <= !cfg_i.cq[c].enable;
      end
    end
  end

  // Stage A: pick a core, reserve its slot and read its entry
  logic [LocalCores-1:0] want_write, want_drop, want, grant;
  logic [  LocalCores-1:0] prefer_evt_q;
  logic [FlightIdxWidth:0] reserved_q;
  logic room_in_flight, a_fire, a_write, a_event;
  logic  b_free;
  core_t a_core;
  logic [31:0] a_issued, a_size;

  assign room_in_flight = reserved_q != (FlightIdxWidth + 1)'(InFlight);

  always_comb begin
    for (int unsigned c = 0; c < LocalCores; c++) begin
      want_write[c] = room_q[c] && !picked_q[c] && !picked2_q[c] && room_in_flight
                      && (cpl_count_q[c] != '0 || evt_valid_q[c][0]);
      want_drop[c] = off_q[c] && cpl_count_q[c] != '0;
      want[c] = want_write[c] || want_drop[c];
    end
  end

  aln_rr_arb #(
      .Width(LocalCores)
  ) u_core_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want),
      .grant_o  (grant),
      .advance_i(b_free)
  );

  aln_onehot_index #(
      .Width(LocalCores)
  ) u_grant_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(grant),
      .index_o (a_core)
  );

  always_comb begin
    a_fire = active_q && b_free && want != '0;
    a_write = want_write[a_core];
    a_event = a_write && evt_valid_q[a_core][0]
              && (prefer_evt_q[a_core] || cpl_count_q[a_core] == '0);
    a_issued = issued_q[a_core];
    a_size = 32'h1 << cfg_i.cq[a_core].size_log2;

    cpl_pop = '0;
    evt_pop = '0;
    if (a_fire && a_event) evt_pop[a_core] = 1'b1;
    if (a_fire && !a_event) cpl_pop[a_core] = 1'b1;
    store_re = a_fire && !a_event;
    store_raddr = {a_core, cpl_rd_q[a_core]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q     <= '0;
      picked_q     <= '0;
      picked2_q    <= '0;
      prefer_evt_q <= '0;
    end else begin
      picked_q  <= '0;
      picked2_q <= picked_q;
      if (a_fire && a_write) begin
        issued_q[a_core] <= a_issued + 1'b1;
        picked_q[a_core] <= 1'b1;
        prefer_evt_q[a_core] <= !a_event;
      end
    end
  end

  // Stage B: entry and address
  logic b_valid_q, b_advance, b_to_write, drop_blocked;
  kind_e b_kind_q;
  core_t b_core_q;
  logic [31:0] b_slot_q;
  logic [SeqWidth-1:0] b_seq_q;
  logic b_phase_q;
  logic [MemAddrWidth-1:4] b_base_q;
  aln_gaddr_t b_handle_q;
  aln_cq_entry_t b_entry;
  aln_maddr_t b_addr;
  logic c_load_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q  <= 1'b0;
      b_kind_q   <= KIND_CPL;
      b_core_q   <= '0;
      b_slot_q   <= '0;
      b_seq_q    <= '0;
      b_phase_q  <= 1'b0;
      b_base_q   <= '0;
      b_handle_q <= '0;
    end else begin
      if (b_free) b_valid_q <= a_fire;
      if (a_fire) begin
        b_kind_q   <= !a_write ? KIND_DROP : (a_event ? KIND_EVENT : KIND_CPL);
        b_core_q   <= a_core;
        b_slot_q   <= a_issued & (a_size - 1'b1);
        b_seq_q    <= a_issued[SeqWidth-1:0];
        b_phase_q  <= !a_issued[cfg_i.cq[a_core].size_log2];
        b_base_q   <= cfg_i.cq[a_core].base[MemAddrWidth-1:4];
        b_handle_q <= evt_handle_q[a_core][0];
      end
    end
  end

  always_comb begin
    b_entry = '0;
    b_entry.phase = b_phase_q;
    if (b_kind_q == KIND_EVENT) begin
      b_entry.opcode  = aln_opcode_e'(WatermarkEventOpcode);
      b_entry.status  = ST_OK;
      b_entry.result0 = 64'(b_handle_q);
    end else begin
      b_entry.tag     = store_rdata.tag;
      b_entry.opcode  = store_rdata.opcode;
      b_entry.status  = store_rdata.status;
      b_entry.result1 = store_rdata.result1;
      b_entry.result0 = store_rdata.result0;
    end
  end

  assign b_addr = {b_base_q + b_slot_q[MemAddrWidth-5:0], 4'b0000};
  assign b_to_write = b_valid_q && b_kind_q != KIND_DROP;
  assign b_advance = b_valid_q && (b_kind_q == KIND_DROP ? !drop_blocked : c_load_new);
  assign b_free = !b_valid_q || b_advance;

  // Writes in flight, tagged by their table index
  logic [InFlight-1:0] fl_busy_q, fl_retry_q;
  core_t [InFlight-1:0] fl_core_q;
  logic [InFlight-1:0] fl_event_q;
  logic [InFlight-1:0][SeqWidth-1:0] fl_seq_q;
  logic [InFlight-1:0][TriesWidth-1:0] fl_tries_q;
  aln_maddr_t [InFlight-1:0] fl_addr_q;
  aln_cq_entry_t [InFlight-1:0] fl_entry_q;
  logic [FlightIdxWidth-1:0] fl_alloc, retry_idx;

  always_comb begin
    fl_alloc  = '0;
    retry_idx = '0;
    for (int i = InFlight - 1; i >= 0; i--) begin
      if (!fl_busy_q[i]) fl_alloc = FlightIdxWidth'(i);
      if (fl_retry_q[i]) retry_idx = FlightIdxWidth'(i);
    end
  end

  // Stage C: request and data beat towards the memory port, retries first
  logic c_valid_q, c_req_sent_q, c_data_sent_q, c_done, c_free, c_load_retry;
  logic [FlightIdxWidth-1:0] c_idx_q;
  aln_maddr_t c_addr_q;
  aln_cq_entry_t c_entry_q;

  always_comb begin
    c_done = c_valid_q && (c_req_sent_q || mem_req_ready_i) && (c_data_sent_q || mem_wdata_ready_i);
    c_free = !c_valid_q || c_done;
    c_load_retry = c_free && fl_retry_q != '0;
    c_load_new = c_free && fl_retry_q == '0 && b_to_write;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q     <= 1'b0;
      c_req_sent_q  <= 1'b0;
      c_data_sent_q <= 1'b0;
      c_idx_q       <= '0;
      c_addr_q      <= '0;
      c_entry_q     <= '0;
    end else begin
      if (c_load_retry) begin
        c_valid_q     <= 1'b1;
        c_req_sent_q  <= 1'b0;
        c_data_sent_q <= 1'b0;
        c_idx_q       <= retry_idx;
        c_addr_q      <= fl_addr_q[retry_idx];
        c_entry_q     <= fl_entry_q[retry_idx];
      end else if (c_load_new) begin
        c_valid_q     <= 1'b1;
        c_req_sent_q  <= 1'b0;
        c_data_sent_q <= 1'b0;
        c_idx_q       <= fl_alloc;
        c_addr_q      <= b_addr;
        c_entry_q     <= b_entry;
      end else if (c_done) begin
        c_valid_q <= 1'b0;
      end else if (c_valid_q) begin
        if (mem_req_ready_i) c_req_sent_q <= 1'b1;
        if (mem_wdata_ready_i) c_data_sent_q <= 1'b1;
      end
    end
  end

  always_comb begin
    mem_req_valid_o = c_valid_q && !c_req_sent_q;
    mem_req_o.write = 1'b1;
    mem_req_o.addr = c_addr_q;
    mem_req_o.bytes = MemLenWidth'(EntryBytes);
    mem_req_o.tag = MemTagWidth'(c_idx_q);
    mem_wdata_valid_o = c_valid_q && !c_data_sent_q;
    mem_wdata_o.data = DataWidth'(c_entry_q) << (8 * c_addr_q[LaneWidth-1:0]);
    mem_wdata_o.strb = DataBytes'({EntryBytes{1'b1}}) << c_addr_q[LaneWidth-1:0];
    mem_wdata_o.last = 1'b1;
  end

  // Responses are registered before they act
  logic rsp_valid_q, rsp_error_q, rsp_final, rsp_give_up;
  logic [FlightIdxWidth-1:0] rsp_idx_q;

  assign mem_rsp_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_idx_q   <= '0;
    end else begin
      rsp_valid_q <= mem_rsp_valid_i && mem_rsp_ready_o && mem_rsp_i.write;
      rsp_error_q <= mem_rsp_i.error;
      rsp_idx_q   <= mem_rsp_i.tag[FlightIdxWidth-1:0];
    end
  end

  assign rsp_give_up = rsp_valid_q && rsp_error_q
                       && fl_tries_q[rsp_idx_q] == TriesWidth'(WriteRetries);
  assign rsp_final = rsp_valid_q && (!rsp_error_q || rsp_give_up);
  assign drop_blocked = rsp_give_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_busy_q  <= '0;
      fl_retry_q <= '0;
      fl_core_q  <= '0;
      fl_event_q <= '0;
      fl_seq_q   <= '0;
      fl_tries_q <= '0;
      reserved_q <= '0;
    end else begin
      if (c_load_new) begin
        fl_busy_q[fl_alloc]  <= 1'b1;
        fl_core_q[fl_alloc]  <= b_core_q;
        fl_event_q[fl_alloc] <= b_kind_q == KIND_EVENT;
        fl_seq_q[fl_alloc]   <= b_seq_q;
        fl_tries_q[fl_alloc] <= '0;
      end
      if (c_load_retry) begin
        fl_retry_q[retry_idx] <= 1'b0;
        fl_tries_q[retry_idx] <= fl_tries_q[retry_idx] + 1'b1;
      end
      if (rsp_final) begin
        fl_busy_q[rsp_idx_q] <= 1'b0;
      end else if (rsp_valid_q) begin
        fl_retry_q[rsp_idx_q] <= 1'b1;
      end
      reserved_q <= reserved_q + (FlightIdxWidth + 1)'(a_fire && a_write)
                    - (FlightIdxWidth + 1)'(rsp_final);
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load_new) begin
      fl_addr_q[fl_alloc]  <= b_addr;
      fl_entry_q[fl_alloc] <= b_entry;
    end
  end

  // Tails move in slot order past entries written or given up
  logic [LocalCores-1:0] tail_step;

  always_comb begin
    for (int unsigned c = 0; c < LocalCores; c++) begin
      tail_step[c] = done_q[c][tail_q[c][SeqWidth-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      done_q <= '0;
    end else begin
      for (int unsigned c = 0; c < LocalCores; c++) begin
        if (tail_step[c]) begin
          done_q[c][tail_q[c][SeqWidth-1:0]] <= 1'b0;
          tail_q[c] <= tail_q[c] + 1'b1;
        end
      end
      if (rsp_final) done_q[fl_core_q[rsp_idx_q]][fl_seq_q[rsp_idx_q]] <= 1'b1;
    end
  end

  assign cq_tail_o = tail_q;

  // Tags are freed once their entry is written, given up or dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_free_o <= '0;
    end else begin
      cpl_free_o <= '0;
      if (rsp_final && !fl_event_q[rsp_idx_q]) begin
        cpl_free_o[fl_core_q[rsp_idx_q]][fl_entry_q[rsp_idx_q].tag] <= 1'b1;
      end
      if (b_valid_q && b_kind_q == KIND_DROP && !drop_blocked) begin
        cpl_free_o[b_core_q][store_rdata.tag] <= 1'b1;
      end
    end
  end

  // Error records of given-up writes and of completions for a disabled queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= rsp_give_up || (b_valid_q && b_kind_q == KIND_DROP);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_give_up) begin
      err_o <= '{
          code: ERR_MEM_WRITE,
          src: '{tile: tile_id_i, core: CoreIdxWidth'(fl_core_q[rsp_idx_q])},
          opcode: fl_entry_q[rsp_idx_q].opcode,
          addr: GlobalAddrWidth'({tile_id_i, fl_addr_q[rsp_idx_q]})
      };
    end else begin
      err_o <= '{
          code: ERR_CPL_DROP,
          src: '{tile: tile_id_i, core: CoreIdxWidth'(b_core_q)},
          opcode: store_rdata.opcode,
          addr: '0
      };
    end
  end

  // Interrupt coalescing
  //
  // The timeout ages the head entry from a stamp taken as CQ_TAIL passed it, kept in a RAM of each
  // core's newest 256 stamps. That is enough, because the timeout only matters while tail - head is
  // below the count. Stamps have 17 bits and we count the entries passed since each of the last two
  // epoch starts (every 2^16 cycles), so an entry passed before the previous epoch is known to be
  // older than any timeout and every other age is exact. The RAM holds a pair of stamps a word, so
  // that each core needs a single macro.
  localparam int unsigned StampDepth = 256;
  localparam int unsigned StampIdxWidth = $clog2(StampDepth);
  localparam int unsigned StampWidth = TimerWidth + 1;
  localparam int unsigned LagWidth = StampIdxWidth + 1;

  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [LagWidth-1:0] lag_t;

  logic [LocalCores-1:0][31:0] head_q, pending_q, pending;
  logic [LocalCores-1:0] head_moved, head_moved_q, irq_q, empty;
  logic [LocalCores-1:0] stamp_valid, head_old, age_high, timed, timed_q;
  logic [LocalCores-1:0] pair_write, pair_read, pair_open, head_odd_q, from_even_q;
  stamp_t now_q;
  stamp_t [LocalCores-1:0] even_stamp_q, head_stamp, head_age;
  logic [LocalCores-1:0][2*StampWidth-1:0] pair_stamps;
  lag_t [LocalCores-1:0][1:0] epoch_lag_q;
  lag_t [LocalCores-1:0] head_lag_q;
  logic epoch_end;

  assign epoch_end = &now_q[TimerWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // CQ_HEAD comes straight from a register of the registers unit. Behind it we allow equality
  // tests and the subtract into pending_q, but no compare of the difference, which waits for the
  // next cycle. An even head one below the tail has the tail's upper 31 bits.
  always_comb begin
    for (int unsigned c = 0; c < LocalCores; c++) begin
      pending[c] = tail_q[c] - cq_head_i[c];
      head_moved[c] = (cq_head_i[c] != head_q[c]);
      empty[c] = (cq_head_i[c] == tail_q[c]);
      pair_open[c] = cq_head_i[c][31:1] == tail_q[c][31:1] && tail_q[c][0] && !cq_head_i[c][0];
      pair_write[c] = tail_step[c] && tail_q[c][0];
      pair_read[c] = !(pair_write[c]
                       && cq_head_i[c][StampIdxWidth-1:1] == tail_q[c][StampIdxWidth-1:1]);
    end
  end

  // Head flags of the previous cycle
  always_comb begin
    for (int unsigned c = 0; c < LocalCores; c++) begin
      stamp_valid[c] = pending_q[c] != '0 && pending_q[c] < StampDepth;
      head_old[c] = pending_q[c] > 32'(head_lag_q[c]);
    end
  end

  // An even entry's stamp waits in a register until its odd neighbour passes and the pair is
  // written. A head entry whose pair is still open is taken from that register, so the word being
  // written is never needed and is not read.
  for (genvar c = 0; c < LocalCores; c++) begin : gen_stamps
    aln_ram_1r1w #(
        .Width(2 * StampWidth),
        .Depth(StampDepth / 2)
    ) u_stamps (
        .clk_i(clk_i),
        .we_i(pair_write[c]),
        .waddr_i(tail_q[c][StampIdxWidth-1:1]),
        .wdata_i({now_q, even_stamp_q[c]}),
        .re_i(pair_read[c]),
        .raddr_i(cq_head_i[c][StampIdxWidth-1:1]),
        .rdata_o(pair_stamps[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_stamp_q <= '0;
    end else begin
      for (int unsigned c = 0; c < LocalCores; c++) begin
        if (tail_step[c] && !tail_q[c][0]) even_stamp_q[c] <= now_q;
      end
    end
  end

  // Entries passed since the last two epoch starts, saturating at the ring depth
  function automatic lag_t lag_step(lag_t lag, logic step);
    return (lag == LagWidth'(StampDepth)) ? lag : lag + LagWidth'(step);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_lag_q <= '0;
    end else begin
      for (int unsigned c = 0; c < LocalCores; c++) begin
        if (epoch_end) begin
          epoch_lag_q[c][0] <= '0;
          epoch_lag_q[c][1] <= lag_step(epoch_lag_q[c][0], tail_step[c]);
        end else begin
          epoch_lag_q[c][0] <= lag_step(epoch_lag_q[c][0], tail_step[c]);
          epoch_lag_q[c][1] <= lag_step(epoch_lag_q[c][1], tail_step[c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_lag_q <= '0;
    end else begin
      for (int unsigned c = 0; c < LocalCores; c++) begin
        head_lag_q[c] <= epoch_end ? epoch_lag_q[c][0] : epoch_lag_q[c][1];
      end
    end
  end

  // The stamp read back and the epoch test belong to the head of the previous cycle. A timeout of
  // 1 is met by any entry below the tail, before its stamp can be read back.
  always_comb begin
    for (int unsigned c = 0; c < LocalCores; c++) begin
      if (from_even_q[c]) begin
        head_stamp[c] = even_stamp_q[c];
      end else if (head_odd_q[c]) begin
        head_stamp[c] = pair_stamps[c][2*StampWidth-1:StampWidth];
      end else begin
        head_stamp[c] = pair_stamps[c][StampWidth-1:0];
      end
      head_age[c] = now_q - head_stamp[c];
      age_high[c] = head_age[c][StampWidth-1];
      timed[c] = (!empty[c] && cfg_i.cq[c].coal_timeout == 16'd1)
                 || (stamp_valid[c]
                     && (head_old[c] || head_age[c] >= StampWidth'(cfg_i.cq[c].coal_timeout)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      pending_q    <= '0;
      head_odd_q   <= '0;
      from_even_q  <= '0;
      timed_q      <= '0;
      head_moved_q <= '0;
      irq_q        <= '0;
    end else begin
      head_q       <= cq_head_i;
      head_moved_q <= head_moved;
      pending_q    <= pending;
      from_even_q  <= pair_open;
      timed_q      <= timed;
      for (int unsigned c = 0; c < LocalCores; c++) begin
        head_odd_q[c] <= cq_head_i[c][0];

        // The count and the age lag the head, so they are ignored right after a head move
        if (empty[c] || head_moved[c]) begin
          irq_q[c] <= 1'b0;
        end else if (!head_moved_q[c]
                     && (cfg_i.cq[c].coal_count <= 8'd1
                         || pending_q[c] >= 32'(cfg_i.cq[c].coal_count)
                         || (cfg_i.cq[c].coal_timeout != '0 && timed_q[c]))) begin
          irq_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < LocalCores; c++) begin
      irq_o[c] = irq_q[c] || (err_pending_i && cfg_i.error_irq_core[c]);
    end
  end

  // The pushed bit matters only to the front end
  logic unused_pushed;
  assign unused_pushed = cpl_i.pushed;

  `ALN_ASSERT(CplCore, cpl_valid_i |-> cpl_i.dst.core < CoreIdxWidth'(LocalCores))
  `ALN_ASSERT(CplSlot, cpl_valid_i |-> 32'(cpl_i.slot) < AsyncTags)
  `ALN_ASSERT(CplStoreRoom, cpl_valid_i && active_q |-> cpl_ready_o)
  `ALN_ASSERT(Reserved, reserved_q <= (FlightIdxWidth + 1)'(InFlight))
  `ALN_ASSERT(AllocFree, c_load_new |-> !fl_busy_q[fl_alloc])
  `ALN_ASSERT(RspOwned, rsp_valid_q |-> fl_busy_q[rsp_idx_q] && !fl_retry_q[rsp_idx_q])
  `ALN_ASSERT(DoneOnce, rsp_final |-> !done_q[fl_core_q[rsp_idx_q]][fl_seq_q[rsp_idx_q]])
  `ALN_ASSERT(TailBehindIssue, (issued_q[0] - tail_q[0]) <= 32'(InFlight))
  `ALN_ASSERT_STABLE(ReqStable, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_STABLE(WdataStable, mem_wdata_valid_o, mem_wdata_ready_i, mem_wdata_o)
  `ALN_ASSERT_KNOWN(IrqKnown, irq_o)
  `ALN_COVER(WatermarkDropped, wm_drop)
  `ALN_COVER(WriteRetried, c_load_retry)
  `ALN_COVER(WriteGivenUp, rsp_give_up)
  `ALN_COVER(CompletionDropped, b_valid_q && b_kind_q == KIND_DROP && !drop_blocked)
  `ALN_COVER(OtherCoreServed, a_fire && cpl_count_q != '0 && room_q != '1)
  `ALN_COVER(HeadAgeOver16Bits, (stamp_valid & ~head_old & age_high) != '0)
  `ALN_COVER(HeadBeforeLastEpoch, (stamp_valid & head_old) != '0)
  `ALN_COVER(TimedOutOnHeadMove, (head_moved_q & timed_q) != '0)

endmodule
