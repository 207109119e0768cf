// Queue manager: ring and list queues, embedded and standalone pools, and the receive side of a
// graph copy
//
// A dispatched operation runs through three stages (index arithmetic and range ends, sums and
// window compares, decision) and leaves the last one with its new line, the token released and at
// most one memory access queued, so the next operation on a hot handle can follow a few cycles
// later. Accesses are tagged with the ordering table entry and the operation's record waits in a
// RAM until the response, which aln_queue_rsp checks and turns into a completion, a payload move or
// an L2 invalidate.
module aln_queue_mgr
  import aln_pkg::*;
  import aln_queue_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the domain windows are used
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      exec_valid_i,
    input  aln_exec_t exec_i,
    output logic      exec_ready_o,
    output logic      done_valid_o,
    output aln_done_t done_o,
    input  logic      track_room_i,

    output aln_gaddr_t       watch_handle_o,
    input  aln_track_watch_t watch_i,
    output aln_track_dep_t   take_dep_o,
    output aln_entry_deps_t  entry_deps_o,

    output logic           move_valid_o,
    output aln_move_t      move_o,
    input  logic           move_ready_i,
    output logic           maint_valid_o,
    output aln_maint_req_t maint_o,
    input  logic           maint_ready_i,
    input  logic           maint_done_i,

    output logic                          wm_valid_o,
    output logic       [CoreIdxWidth-1:0] wm_core_o,
    output aln_gaddr_t                    wm_handle_o,

    output logic           mem_req_valid_o,
    output aln_mem_req_t   mem_req_o,
    input  logic           mem_req_ready_i,
    output logic           mem_wdata_valid_o,
    output aln_mem_wdata_t mem_wdata_o,
    input  logic           mem_wdata_ready_i,
    input  logic           mem_rsp_valid_i,
    input  aln_mem_rsp_t   mem_rsp_i,
    output logic           mem_rsp_ready_o,
    output logic           err_valid_o,
    output aln_err_t       err_o
);

  `include "aln_assert.svh"

  localparam int unsigned SlotSplit = MemAddrWidth / 2;

  // Stage registers carry whole records and synthesis trims the fields a stage does not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic a_valid_q, b_valid_q;
  qm_stage_a_t a_d, a_q;
  qm_stage_b_t b_d, b_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           stall;
  logic                                           advance;

  // Buffer held by each entry between its phases
  aln_gaddr_t     [           OtEntries-1:0]      buffer_q;
  logic                                           buffer_we;
  aln_ot_idx_t                                    buffer_entry;
  aln_gaddr_t                                     buffer_value;

  // Decision stage outputs
  aln_done_t                                      c_done;
  logic                                           c_issue;
  logic                                           c_inject;
  logic                                           c_action;
  logic           [                    63:0]      c_inject_word;
  logic                                           c_write;
  aln_maddr_t                                     c_addr;
  logic           [                    63:0]      c_wdata;
  qm_ctx_t                                        c_ctx;
  logic                                           c_wm;
  logic                                           c_err_valid;
  aln_err_t                                       c_err;
  logic                                           c_fire;

  // Response side
  logic                                           rsp_done_valid;
  aln_done_t                                      rsp_done;
  logic                                           rsp_err_valid;
  aln_err_t                                       rsp_err;
  logic                                           rsp_busy;
  logic                                           inject_busy;
  aln_mem_rsp_t                                   rsp_in;

  // Order behind tracked writes, and wakes held until a read has answered
  aln_track_dep_t                                 snapshot;
  logic                                           take_now;
  logic                                           rsp_doomed;
  aln_gaddr_t                                     decided_handle_q;
  aln_track_dep_t                                 take_dep_q;
  aln_track_dep_t                                 take_dep_d;
  logic                                           hold_wake;
  logic           [           OtEntries-1:0][4:0] held_wake_q;
  logic                                           c_core;
  logic                                           c_answered_here;
  logic                                           c_bare;
  logic                                           c_reserve;
  logic                                           rsp_track;
  aln_track_dep_t                                 rsp_dep;
  logic           [           OtEntries-1:0]      reserved_q;
  logic           [           OtEntries-1:0]      quiet_q;
  aln_done_t                                      c_done_out;
  aln_done_t                                      rsp_done_out;

  // Memory issue queue
  logic                                           issue_full;
  logic                                           issue_empty;
  qm_issue_t                                      issue_in;
  qm_issue_t                                      issue_head;
  logic                                           issue_pop;
  logic                                           wdata_owed_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(IssueDepth+1)-1:0]      issue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                           done_valid_q;
  aln_done_t                                      done_q;
  logic                                           err_valid_q;
  aln_err_t                                       err_q;
  logic                                           wm_valid_q;
  logic           [        CoreIdxWidth-1:0]      wm_core_q;
  aln_gaddr_t                                     wm_handle_q;

  // Pipeline control
  assign stall = b_valid_q && !c_fire;
  assign advance = !stall;
  assign exec_ready_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= exec_valid_i;
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      a_q <= a_d;
      b_q <= b_d;
    end
  end

  // Stage A: indices, views and range ends
  //
  // The line comes late from the cache's exec buffer, so we leave every count, pointer and top
  // increment to stage B, which takes them from the registered line.
  always_comb begin
    // Descriptor views are read field by field
    /* verilator lint_off UNUSEDSIGNAL */
    aln_ring_desc_t ring;
    aln_list_desc_t list;
    qm_pool_view_t pool;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [31:0] mask;
    logic [LengthWidth-1:0] head_bytes;

    ring = aln_ring_desc_t'(exec_i.line);
    list = aln_list_desc_t'(exec_i.line);
    pool = pool_view(exec_i.line);
    mask = ~(32'hffff_ffff << ring.slots_log2);

    a_d = '0;
    a_d.op = exec_i.op;
    a_d.line_valid = exec_i.line_valid;
    a_d.faulted = exec_i.faulted;
    a_d.line = exec_i.line;
    a_d.op_class = class_of(exec_i.op.cmd.opcode);
    a_d.second = exec_i.op.phase == PHASE_SECOND;
    a_d.ring_desc = ring.kind == DESC_RING;
    a_d.pool_desc = ring.kind == DESC_POOL;
    a_d.list_desc = ring.kind == DESC_LIST;
    a_d.count_one = list.count == 32'd1;
    if (!a_d.list_desc) begin
      a_d.capacity = 33'd1 << ring.slots_log2;
    end else if (list.capacity == '0) begin
      a_d.capacity = 33'h1_0000_0000;
    end else begin
      a_d.capacity = {1'b0, list.capacity};
    end
    a_d.top_zero = pool.top == '0;
    a_d.buffer   = buffer_q[exec_i.op.entry];

    unique case (a_d.op_class)
      QM_DEQ, QM_DEQ_PTR: a_d.ring_index = ring.head & mask;
      default:            a_d.ring_index = ring.tail & mask;
    endcase

    // A list dequeue reads the head's link word, and a publish writes the tail's
    unique case (a_d.op_class)
      QM_DEQ, QM_DEQ_PTR: a_d.link_addr = list.head_link[MemAddrWidth-1:0];
      default:            a_d.link_addr = list.tail[MemAddrWidth-1:0];
    endcase

    // Every address the operation touches must be on the handle's own tile
    unique case (a_d.op_class)
      QM_ENQ, QM_DEQ: begin
        a_d.home_ok = (a_d.ring_desc && ring.flags[RingFlagPayload] &&
                       home_of(ring.ring_base) == home_of(exec_i.op.cmd.handle) &&
                       home_of(ring.pool_base) == home_of(exec_i.op.cmd.handle)) ||
            (a_d.list_desc && list.flags[RingFlagPayload] &&
             home_of(list.pool_base) == home_of(exec_i.op.cmd.handle));
      end
      QM_ENQ_PTR: begin
        a_d.home_ok = (a_d.ring_desc && home_of(ring.ring_base) == home_of(exec_i.op.cmd.handle)) ||
            (a_d.list_desc && exec_i.op.cmd.operand0[63:GlobalAddrWidth] == '0 &&
             exec_i.op.cmd.operand0[2:0] == '0 &&
             home_of(exec_i.op.cmd.operand0[GlobalAddrWidth-1:0]) == home_of(exec_i.op.cmd.handle));
      end
      QM_DEQ_PTR: begin
        a_d.home_ok = (a_d.ring_desc && home_of(ring.ring_base) == home_of(exec_i.op.cmd.handle)) ||
            a_d.list_desc;
      end
      QM_POOL_POP, QM_POOL_PUSH, QM_RECV: begin
        a_d.home_ok = (a_d.ring_desc || a_d.pool_desc || a_d.list_desc) &&
            home_of(pool.base) == home_of(exec_i.op.cmd.handle);
      end
      default: a_d.home_ok = 1'b0;
    endcase

    // A pushed buffer is an address too
    if (a_d.op_class == QM_POOL_PUSH) begin
      a_d.home_ok = a_d.home_ok && exec_i.op.cmd.operand0[63:GlobalAddrWidth] == '0 &&
          home_of(exec_i.op.cmd.operand0[GlobalAddrWidth-1:0]) == home_of(exec_i.op.cmd.handle);
    end

    a_d.length_ok = exec_i.op.cmd.length >= LengthWidth'(MinElementBytes)
        && exec_i.op.cmd.length <= ring.elem_bytes;

    // Ends of the ranges that the windows must hold. Second phases and engine commands skip the
    // check, because their first phase or the engine already vouched for the addresses.
    a_d.checked = !a_d.second && exec_i.op.cmd.src.core != CoreIdxWidth'(EngineSlot);
    a_d.ring_last = {1'b0, ring.ring_base} + qm_last_t'({mask, 3'b111});
    a_d.pool_last = {1'b0, pool.base} + qm_last_t'({pool.capacity, 3'b000}) - qm_last_t'(1);

    // The operand range is a pushed buffer, an enqueued node, or the head element of a list
    head_bytes = list.head_link[LinkLengthLsb+:LengthWidth];
    if (a_d.list_desc && a_d.op_class inside {QM_DEQ, QM_DEQ_PTR}) begin
      a_d.operand_first = list.head_link[GlobalAddrWidth-1:0];
      a_d.operand_last  = element_last(list.head_link[GlobalAddrWidth-1:0], head_bytes);
    end else if (a_d.list_desc && a_d.op_class == QM_ENQ_PTR) begin
      a_d.operand_first = exec_i.op.cmd.operand0[GlobalAddrWidth-1:0];
      a_d.operand_last  = element_last(exec_i.op.cmd.operand0[GlobalAddrWidth-1:0], '0);
    end else begin
      a_d.operand_first = exec_i.op.cmd.operand0[GlobalAddrWidth-1:0];
      a_d.operand_last =
          buffer_last(exec_i.op.cmd.operand0[GlobalAddrWidth-1:0], pool.buffer_bytes);
    end
  end

  // A ring's used count (tail - head, modulo 2^32) against a level plus a constant, as one
  // three-input sum. The sign of the sum decides, read over one more bit when tail is below head.
  function automatic logic ring_at_least(logic [31:0] tail, logic [31:0] head, logic [15:0] level,
                                         logic [1:0] offset);
    // Only the two top bits of the sum are read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [33:0] rest;
    /* verilator lint_on UNUSEDSIGNAL */
    rest = {2'b00, tail} - {2'b00, head} - {18'd0, level} - {32'd0, offset};
    return (tail < head) ? (rest[33:32] != 2'b10) : !rest[33];
  endfunction

  // Stage B: counts, sums, addresses and watermark comparisons
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    aln_ring_desc_t ring;
    aln_list_desc_t list;
    qm_pool_view_t pool;
    /* verilator lint_on UNUSEDSIGNAL */
    qm_stage_a_t a;
    aln_maddr_t pool_step;
    logic [16:0] queue_high_next;
    logic [32:0] ring_sum;
    aln_maddr_t slot_offset;
    logic [SlotSplit-1:0] slot_low;
    logic [MemAddrWidth-SlotSplit-1:0] slot_high, slot_high_carry;
    logic slot_carry;
    aln_window_t [WindowsPerDomain-1:0] windows;
    aln_rights_t needed;

    ring = aln_ring_desc_t'(a_q.line);
    windows = cfg_i.window[a_q.op.cmd.domain];
    needed = rights_needed(a_q.op.cmd.opcode);
    list = aln_list_desc_t'(a_q.line);
    pool = pool_view(a_q.line);
    queue_high_next = {1'b0, ring.queue_high} + 17'd1;
    slot_offset = MemAddrWidth'({a_q.ring_index, 3'b000});

    // Counts and pointers
    a = a_q;
    a.occupancy = a_q.list_desc ? list.count : ring.tail - ring.head;
    a.count_up = list.count + 32'd1;
    a.count_down = list.count - 32'd1;
    a.tail_next = ring.tail + 32'd1;
    a.head_next = ring.head + 32'd1;
    a.pending_up = ring.pending + 32'd1;
    a.pending_down = ring.pending - 32'd1;
    a.top_down = pool.top - 32'd1;
    a.top_up = pool.top + 32'd1;
    a.top_full = pool.top >= pool.capacity;

    unique case (a_q.op_class)
      QM_ENQ, QM_POOL_POP, QM_RECV: begin
        if (a_q.second) begin
          pool_step = '0;
        end else begin
          pool_step = a_q.top_zero ? 36'h7_ffff_fff8 : 36'hf_ffff_fff8;
        end
      end
      default: pool_step = '0;
    endcase

    b_d = '0;
    b_d.a = a;
    // A ring's used count is one three-input sum rather than a difference followed by a sum, to
    // meet the clock. Bit 32 is corrected when tail is below head, where the difference wraps.
    ring_sum = {1'b0, ring.tail} + {1'b0, ring.pending} - {1'b0, ring.head};
    b_d.used = a_q.list_desc ? {1'b0, list.count} + {1'b0, ring.pending}
             : {ring_sum[32] ^ (ring.tail < ring.head), ring_sum[31:0]};
    // The slot address is summed in two halves, the upper one both ways, so the carry of the
    // lower half only selects. A plain sum of this width missed the clock in the Small netlist.
    {slot_carry, slot_low} = {1'b0, ring.ring_base[SlotSplit-1:0]}
        + {1'b0, slot_offset[SlotSplit-1:0]};
    slot_high = ring.ring_base[MemAddrWidth-1:SlotSplit] + slot_offset[MemAddrWidth-1:SlotSplit];
    slot_high_carry = ring.ring_base[MemAddrWidth-1:SlotSplit]
        + slot_offset[MemAddrWidth-1:SlotSplit] + (MemAddrWidth - SlotSplit)'(1);
    b_d.slot_addr = a_q.list_desc ? a_q.link_addr :
        {slot_carry ? slot_high_carry : slot_high, slot_low};
    // The slot below the top is base + 8 * top - 8, one three-input sum rather than a decrement
    // followed by a sum. An empty pool gives the address of slot 2^32 - 1, as the decrement would.
    b_d.pool_addr = pool.base[MemAddrWidth-1:0] + {1'b0, pool.top, 3'b000} + pool_step;
    b_d.occupancy_zero = a_q.list_desc ? list.count == '0 : ring.tail == ring.head;
    b_d.low_hit_pop = a.top_down < {16'd0, pool.low};
    b_d.high_ok_pop = a.top_down <= {16'd0, pool.high};
    b_d.high_hit_push = pool.high != '0 && a.top_up > {16'd0, pool.high};
    b_d.low_ok_push = a.top_up >= {16'd0, pool.low};
    // The level compares take the ring's count from tail and head directly, to keep a subtract
    // and a compare out of one path
    b_d.queue_hit_publish = ring.queue_high != '0 && (a_q.list_desc ?
        list.count >= {16'd0, ring.queue_high} : ring_at_least(ring.tail, ring.head,
                                                               ring.queue_high, 2'd0));
    b_d.queue_ok_consume = a_q.list_desc ? list.count <= {15'd0, queue_high_next} :
        !ring_at_least(ring.tail, ring.head, ring.queue_high, 2'd2);

    b_d.ring_hits = window_hits(windows, ring.ring_base, a_q.ring_last, needed);
    b_d.pool_hits = window_hits(windows, pool.base, a_q.pool_last, needed);
    b_d.operand_hits = window_hits(windows, a_q.operand_first, a_q.operand_last, needed);
  end

  // Stage C: decision, new line, access and record
  aln_queue_decide u_decide (
      .stage_i      (b_q),
      .track_room_i (track_room_i),
      .done_o       (c_done),
      .issue_o      (c_issue),
      .inject_o     (c_inject),
      .inject_word_o(c_inject_word),
      .write_o      (c_write),
      .addr_o       (c_addr),
      .wdata_o      (c_wdata),
      .ctx_o        (c_ctx),
      .wm_o         (c_wm),
      .err_valid_o  (c_err_valid),
      .err_o        (c_err)
  );

  // The decision stage waits while a response or the invalidate slot holds the done port, and
  // while the tracker has no room for a completion that must wait there
  assign c_core = b_q.a.op.cmd.src.core != CoreIdxWidth'(EngineSlot);
  assign c_fire = b_valid_q && !rsp_busy && !(c_issue && issue_full) && !(c_inject && inject_busy)
      && (track_room_i || !(c_bare || c_reserve));

  // A list dequeue that keeps its token answers only from the response side
  assign c_action = c_done.complete || c_done.park || c_done.await_second || c_done.line_write
      || c_done.release_token;

  // Tracked writes of the handle that are still out. The tracked done of the previous decision is
  // being taken into the tracker in this cycle. A park records its set as well, because the table
  // holds the completion of a refused park until that set has been answered.
  assign watch_handle_o = b_q.a.op.cmd.handle;
  assign take_now = done_valid_q && done_q.complete && done_q.track && !take_dep_q.no_write
      && decided_handle_q == b_q.a.op.cmd.handle;

  aln_queue_mgr_watch u_watch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .watch_i       (watch_i),
      .take_now_i    (take_now),
      .snapshot_o    (snapshot),
      .record_i      (c_fire && (c_answered_here || c_done.park)),
      .record_entry_i(b_q.a.op.entry),
      .rsp_entry_i   (aln_ot_idx_t'(mem_rsp_i.tag)),
      .rsp_doomed_o  (rsp_doomed),
      .done_entry_i  (rsp_done.entry),
      .done_dep_o    (rsp_dep),
      .entry_deps_o  (entry_deps_o)
  );

  // Completions behind open writes of their handle. One made at the decision takes a slot without
  // a write. An access answered here reserves a slot for its completion, which takes it only when
  // writes of the set are still out by then.
  assign c_answered_here = (c_issue && !c_done.track) || c_inject;
  assign c_bare = c_core && c_done.complete && !c_done.track
      && (snapshot.open != '0 || snapshot.doomed);
  assign c_reserve = c_core && c_answered_here && snapshot.open != '0;
  assign rsp_track = rsp_done.complete && reserved_q[rsp_done.entry]
      && (rsp_dep.open != '0 || rsp_dep.doomed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      if (rsp_done_valid) begin
        reserved_q[rsp_done.entry] <= 1'b0;
      end
      if (c_fire && c_answered_here) begin
        reserved_q[b_q.a.op.entry] <= c_reserve;
      end
    end
  end

  // A response behind a failed write of its handle counts as failed. It logs nothing, because
  // memory answered it and the failed write has logged its own error.
  always_comb begin
    rsp_in = mem_rsp_i;
    if (rsp_doomed) begin
      rsp_in.error = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else begin
      if (rsp_done_valid) begin
        quiet_q[rsp_done.entry] <= 1'b0;
      end
      if (mem_rsp_valid_i && mem_rsp_ready_o) begin
        quiet_q[aln_ot_idx_t'(mem_rsp_i.tag)] <= rsp_doomed && !mem_rsp_i.error;
      end
    end
  end

  // An access answered here sends its wakes with its response, so that a woken operation runs on
  // the line as the access left it
  assign hold_wake = c_issue && !c_done.track;

  always_comb begin
    c_done_out = c_done;
    if (hold_wake) begin
      c_done_out.wake = '0;
    end
    if (c_bare) begin
      c_done_out.track = 1'b1;
    end
    rsp_done_out = rsp_done;
    rsp_done_out.wake = rsp_done.wake | held_wake_q[rsp_done.entry];
    if (rsp_track) begin
      rsp_done_out.track = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_wake_q <= '0;
    end else begin
      if (rsp_done_valid) begin
        held_wake_q[rsp_done.entry] <= '0;
      end
      if (c_fire && (c_issue || c_inject)) begin
        held_wake_q[b_q.a.op.entry] <= hold_wake ? c_done.wake : '0;
      end
    end
  end

  // Entry records for the response side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
    end else if (buffer_we) begin
      buffer_q[buffer_entry] <= buffer_value;
    end
  end

  // Memory issue queue
  assign issue_in = '{
          write: c_write,
          addr: c_addr,
          tag: MemTagWidth'(b_q.a.op.entry) | (MemTagWidth'(c_done.track) << TrackTagBit),
          data: c_wdata
      };

  // The head is kept in flops, because mem_req_o faces the ordering table's pass-through
  aln_fifo #(
      .Width($bits(qm_issue_t)),
      .Depth(IssueDepth),
      .HeadFlop(1'b1)
  ) u_issue_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (c_fire && c_issue),
      .data_i (issue_in),
      .full_o (issue_full),
      .pop_i  (issue_pop),
      .data_o (issue_head),
      .empty_o(issue_empty),
      .count_o(issue_count)
  );

  // A write's data beat follows its request before the next request goes out
  assign mem_req_valid_o = !issue_empty && !wdata_owed_q;
  assign mem_req_o = issue_empty ? '0 : '{
          write: issue_head.write,
          addr: issue_head.addr,
          bytes: MemLenWidth'(8),
          tag: issue_head.tag
      };
  assign mem_wdata_valid_o = wdata_owed_q;
  assign mem_wdata_o = '{
          data: {(DataWidth / 64) {issue_head.data}},
          strb: DataBytes'(8'hff) << {issue_head.addr[LaneLsb+:LaneWidth], 3'b000},
          last: 1'b1
      };
  assign issue_pop = (mem_req_valid_o && mem_req_ready_i && !issue_head.write)
      || (mem_wdata_valid_o && mem_wdata_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_owed_q <= 1'b0;
    end else if (mem_req_valid_o && mem_req_ready_i && issue_head.write) begin
      wdata_owed_q <= 1'b1;
    end else if (mem_wdata_valid_o && mem_wdata_ready_i) begin
      wdata_owed_q <= 1'b0;
    end
  end

  // Responses, moves and invalidates
  aln_queue_rsp u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .window_i       (cfg_i.window),
      .ctx_we_i       (c_fire && ((c_issue && !c_done.track) || c_inject)),
      .ctx_entry_i    (b_q.a.op.entry),
      .ctx_i          (c_ctx),
      .busy_o         (rsp_busy),
      .inject_i       (c_fire && c_inject),
      .inject_entry_i (b_q.a.op.entry),
      .inject_word_i  (c_inject_word),
      .inject_busy_o  (inject_busy),
      .done_valid_o   (rsp_done_valid),
      .done_o         (rsp_done),
      .err_valid_o    (rsp_err_valid),
      .err_o          (rsp_err),
      .buffer_we_o    (buffer_we),
      .buffer_entry_o (buffer_entry),
      .buffer_o       (buffer_value),
      .move_valid_o   (move_valid_o),
      .move_o         (move_o),
      .move_ready_i   (move_ready_i),
      .maint_valid_o  (maint_valid_o),
      .maint_o        (maint_o),
      .maint_ready_i  (maint_ready_i),
      .maint_done_i   (maint_done_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (rsp_in),
      .mem_rsp_ready_o(mem_rsp_ready_o)
  );

  // Snapshot for the take in the next cycle, and the reservations
  always_comb begin
    take_dep_d = take_dep_q;
    if (rsp_done_valid) begin
      take_dep_d = rsp_dep;
    end else if (c_fire) begin
      take_dep_d = snapshot;
      take_dep_d.no_write = c_bare;
    end
    take_dep_d.reserve   = c_fire && c_reserve;
    take_dep_d.unreserve = rsp_done_valid && reserved_q[rsp_done.entry];
  end

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q     <= 1'b0;
      err_valid_q      <= 1'b0;
      wm_valid_q       <= 1'b0;
      done_q           <= '0;
      err_q            <= '0;
      wm_core_q        <= '0;
      wm_handle_q      <= '0;
      decided_handle_q <= '0;
      take_dep_q       <= '0;
    end else begin
      done_valid_q <= rsp_done_valid || (c_fire && c_action);
      err_valid_q  <= rsp_done_valid ? rsp_err_valid && !quiet_q[rsp_done.entry]
          : c_fire && c_err_valid;
      wm_valid_q <= c_fire && c_wm;
      if (rsp_done_valid || c_fire) begin
        done_q <= rsp_done_valid ? rsp_done_out : c_done_out;
        err_q  <= rsp_done_valid ? rsp_err : c_err;
      end
      take_dep_q <= take_dep_d;
      if (c_fire) begin
        decided_handle_q <= b_q.a.op.cmd.handle;
        wm_core_q <= pool_view(b_q.a.line).event_core;
        wm_handle_q <= b_q.a.op.cmd.handle;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign take_dep_o = take_dep_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign wm_valid_o = wm_valid_q;
  assign wm_core_o = wm_core_q;
  assign wm_handle_o = wm_handle_q;

  // Assertions
  `ALN_ASSERT(NoDoneCollision_A, !(rsp_done_valid && c_fire))
  `ALN_ASSERT(NoWakeWithTrack_A, c_fire && c_done.track |-> !hold_wake)
  `ALN_ASSERT(WriteTrackedOrHeld_A,
              c_fire && c_issue && c_write |-> c_done.track || !c_done.release_token)
  `ALN_ASSERT(BareWithoutAccess_A, c_fire && c_bare |-> !c_issue && !c_inject)
  `ALN_ASSERT(ReserveOncePerEntry_A, c_fire && c_answered_here |-> !reserved_q[b_q.a.op.entry])
  `ALN_COVER(BareCompletion_C, c_fire && c_bare)
  `ALN_COVER(ResponseTracked_C, rsp_done_valid && rsp_track)
  `ALN_COVER(DoomedResponseQuiet_C, rsp_done_valid && quiet_q[rsp_done.entry] && rsp_err_valid)
  `ALN_COVER(WaitForRoom_C, b_valid_q && (c_bare || c_reserve) && !track_room_i)
  `ALN_COVER(WriteKeepsToken_C, c_fire && c_issue && c_write && !c_done.track)
  `ALN_COVER(WakeHeld_C, c_fire && hold_wake && c_done.wake != '0)
  `ALN_COVER(DoomedResponse_C, mem_rsp_valid_i && rsp_doomed && !mem_rsp_i.error)
  `ALN_ASSERT(OneAccessOrInject_A, c_fire |-> !(c_issue && c_inject))
  `ALN_ASSERT(QuietDecisionHasAccess_A, c_fire && !c_action |-> c_issue)
  `ALN_ASSERT(LineWithRelease_A,
              done_valid_o && done_o.line_write && !done_o.faulted |-> done_o.release_token)
  `ALN_ASSERT(
      DoneOneAction_A,
      done_valid_o |-> !(done_o.park && (done_o.complete || done_o.await_second || done_o.line_write)))
  `ALN_ASSERT_STABLE(MemReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_STABLE(MemWdataStable_A, mem_wdata_valid_o, mem_wdata_ready_i, mem_wdata_o)
  `ALN_ASSERT(ExecStableWhileStalled_A, exec_valid_i && !exec_ready_o |=> exec_valid_i)
  `ALN_ASSERT_KNOWN(ExecValidKnown_A, exec_valid_i)
  `ALN_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)
  `ALN_ASSERT_KNOWN(MemReqValidKnown_A, {mem_req_valid_o, mem_wdata_valid_o, mem_rsp_ready_o})
  `ALN_COVER(StallCover_C, stall)
  `ALN_COVER(WatermarkCover_C, wm_valid_o)

endmodule
