// Queue manager unit testbench
//
// The testbench stands in for the ordering table and descriptor cache: it keeps each handle's
// line, dispatches one operation per handle at a time and loops every written line back into the
// next dispatch. The completion tracker sits between the queue manager and memory as in the
// ordering table. Memory, payload mover and maintenance unit are models with random latency. Every
// completion, and every result that leaves the tracker, is checked against a reference model of
// the rings and pools kept here.
module tb_queue_mgr;
  import aln_pkg::*;

  localparam int unsigned Handles = 7;
  localparam int unsigned HotHandle = 1;
  localparam int unsigned BadHandle = 4;
  localparam int unsigned ListPayloadHandle = 5;
  localparam int unsigned ListPointerHandle = 6;
  localparam int unsigned ListNodes = 48;
  localparam int unsigned MaxPool = 16;
  localparam aln_tile_t HomeTile = 7'd1;
  localparam longint unsigned Watchdog = 400000;

  typedef enum int {
    KIND_PAYLOAD,
    KIND_POINTER,
    KIND_POOL,
    KIND_BAD,
    KIND_LIST_PAYLOAD,
    KIND_LIST_POINTER
  } handle_kind_e;

  // Expected outcome of one phase of an operation
  typedef struct {
    bit            valid;
    int            handle;
    aln_cmd_t      cmd;
    aln_phase_e    phase;
    aln_status_e   status;
    bit            check_result0;
    logic [63:0]   result0;
    bit            check_result1;
    logic [63:0]   result1;
    bit            parkable;
    bit            expect_move;
    aln_move_t     move;
    bit            expect_maint;
    aln_maint_req_t maint;
    bit            await_seen;
    bit            move_seen;
    bit            xfer_error;
    bit            expect_fault;
    aln_wait_e     expect_list;
    longint        expires_at;
    logic [LengthWidth-1:0] xfer_bytes;
    longint        dispatched_at;
    bit            link_read;
    bit            link_failed;
    aln_gaddr_t    element;
    bit            faulted_at_dispatch;
    logic [63:0]   saved_head;
    logic [3:0]    saved_armed;
    aln_wait_e     parked_list;
  } pending_t;

  logic clk_i = 1'b0;
  logic rst_ni;
  always #1 clk_i = ~clk_i;

  logic            exec_valid;
  aln_exec_t       exec;
  logic            exec_ready;
  logic            done_valid;
  aln_done_t       done;
  logic            move_valid;
  aln_move_t       move;
  logic            move_ready;
  logic            maint_valid;
  aln_maint_req_t  maint;
  logic            maint_ready;
  logic            maint_done;
  logic            wm_valid;
  logic [CoreIdxWidth-1:0] wm_core;
  aln_gaddr_t      wm_handle;
  logic            mem_req_valid;
  aln_mem_req_t    mem_req;
  logic            mem_req_ready;
  logic            mem_wdata_valid;
  aln_mem_wdata_t  mem_wdata;
  logic            mem_wdata_ready;
  logic            mem_rsp_valid;
  aln_mem_rsp_t    mem_rsp;
  logic            mem_rsp_ready;
  logic            err_valid;
  aln_err_t        err;
  aln_cfg_t        cfg;

  // Tracker side, as the ordering table connects it
  logic             qm_req_valid;
  aln_mem_req_t     qm_req;
  logic             qm_req_ready;
  logic             qm_room;
  logic             room_hide;
  aln_gaddr_t       watch_handle;
  aln_track_watch_t watch;
  aln_track_dep_t   take_dep;
  logic             take_valid;
  aln_result_t      take_result;
  aln_domain_t      take_domain;
  aln_gaddr_t       take_handle;
  logic             track_room;
  logic             track_ready;
  logic             track_pick;
  logic             pick_enable;
  aln_result_t      track_result;
  logic             track_fault_valid;
  aln_gaddr_t       track_fault_handle;
  logic             track_err_valid;
  aln_err_t         track_err;
  logic [OtEntries-1:0] track_exec;
  aln_gaddr_t       mark_handle;
  logic [OtEntries-1:0] mark_holders;
  logic             side_rsp_valid;
  aln_mem_rsp_t     side_rsp;
  logic             side_rsp_ready;

  aln_queue_mgr dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg),
    .exec_valid_i      (exec_valid),
    .exec_i            (exec),
    .exec_ready_o      (exec_ready),
    .done_valid_o      (done_valid),
    .done_o            (done),
    .track_room_i      (qm_room),
    .watch_handle_o    (watch_handle),
    .watch_i           (watch),
    .take_dep_o        (take_dep),
    .entry_deps_o      (),
    .move_valid_o      (move_valid),
    .move_o            (move),
    .move_ready_i      (move_ready),
    .maint_valid_o     (maint_valid),
    .maint_o           (maint),
    .maint_ready_i     (maint_ready),
    .maint_done_i      (maint_done),
    .wm_valid_o        (wm_valid),
    .wm_core_o         (wm_core),
    .wm_handle_o       (wm_handle),
    .mem_req_valid_o   (qm_req_valid),
    .mem_req_o         (qm_req),
    .mem_req_ready_i   (qm_req_ready),
    .mem_wdata_valid_o (mem_wdata_valid),
    .mem_wdata_o       (mem_wdata),
    .mem_wdata_ready_i (mem_wdata_ready),
    .mem_rsp_valid_i   (mem_rsp_valid),
    .mem_rsp_i         (mem_rsp),
    .mem_rsp_ready_o   (mem_rsp_ready),
    .err_valid_o       (err_valid),
    .err_o             (err)
  );

  assign qm_room = track_room && !room_hide;

  aln_order_track u_track (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .take_valid_i  (take_valid),
    .take_result_i (take_result),
    .take_domain_i (take_domain),
    .take_handle_i (take_handle),
    .room_o        (track_room),
    .watch_handle_i(watch_handle),
    .watch_o       (watch),
    .take_dep_i    (take_dep),
    .drop_valid_i  (1'b0),
    .drop_handle_i ('0),
    .hold_handle_i ('0),
    .hold_hit_o    (),
    .req_valid_i   (qm_req_valid),
    .req_i         (qm_req),
    .req_ready_o   (qm_req_ready),
    .req_valid_o   (mem_req_valid),
    .req_o         (mem_req),
    .req_ready_i   (mem_req_ready),
    .rsp_valid_i   (side_rsp_valid),
    .rsp_i         (side_rsp),
    .rsp_ready_o   (side_rsp_ready),
    .rsp_valid_o   (mem_rsp_valid),
    .rsp_o         (mem_rsp),
    .rsp_ready_i   (mem_rsp_ready),
    .ready_o       (track_ready),
    .ready_domain_o(),
    .ready_handle_o(),
    .pick_i        (track_pick),
    .result_o      (track_result),
    .probe_handle_i('0),
    .probe_hit_o   (),
    .exec_i        (track_exec),
    .mark_handle_o (mark_handle),
    .mark_holders_i(mark_holders),
    .fault_valid_o (track_fault_valid),
    .fault_handle_o(track_fault_handle),
    .err_valid_o   (track_err_valid),
    .err_o         (track_err),
    .busy_count_o  ()
  );

  // Test knobs
  int unsigned ops_total = 3000;
  int unsigned xfer_err_pct = 10;
  int unsigned loop_delay = 1;
  int unsigned hot_only = 0;
  int unsigned denied_mode = 0;
  int unsigned list_mode = 0;
  int unsigned link_err_pct = 0;
  int unsigned wait_mode = 0;
  real hot_target = 8.0;

  longint cycle = 0;
  int errors = 0;

  // Handle state seen by the dispatcher
  handle_kind_e kind_of[Handles];
  aln_gaddr_t handle_addr[Handles];
  aln_line_t line_of[Handles];
  bit faulted_of[Handles];
  bit poisoned[Handles];
  int token_holder[Handles];
  longint ready_at[Handles];
  int second_queue[Handles][$];

  // Wait lists and woken entries, as the ordering table keeps them
  int wait_lists[Handles][5][$];
  int wake_queue[Handles][$];
  int unsigned woken_ok = 0, woken_total = 0, expired = 0, pointer_faults = 0;

  // Reference model
  int unsigned ref_head[Handles], ref_tail[Handles], ref_pending[Handles], ref_top[Handles];
  int unsigned ref_slots_log2[Handles], ref_pool_cap[Handles];
  logic [63:0] ref_ring[Handles][int unsigned];
  logic [63:0] ref_pool[Handles][MaxPool];
  logic [3:0] ref_armed[Handles];
  int unsigned ref_pool_low[Handles], ref_pool_high[Handles], ref_queue_high[Handles];
  int unsigned wm_expected[Handles], wm_seen[Handles];
  aln_gaddr_t ring_base[Handles], pool_base[Handles];

  // List queues: published elements as link words, the capacity, and the nodes the cores own
  logic [63:0] ref_list[Handles][$];
  int unsigned ref_list_cap[Handles];
  logic [63:0] free_nodes[$];
  int unsigned link_reads = 0, link_read_errors = 0, list_published = 0, list_taken = 0;
  int unsigned link_write_errors = 0;
  bit link_write_fail_planned = 1'b0;
  int unsigned cache_hits = 0;
  logic [LengthWidth-1:0] elem_bytes[Handles];

  pending_t entries[OtEntries];
  int free_entries[$];
  int unsigned ops_issued = 0, ops_done = 0;
  int unsigned status_count[16];
  logic [63:0] owned_buffers[Handles][$];

  // Hot queue measurement
  longint last_hot_dispatch = -1;
  longint hot_gap_sum = 0;
  int unsigned hot_gaps = 0;
  longint hot_gap_max = 0;

  // A write request can wait in the tracker's buffer after the queue manager has raised its data
  // beat. We hold the beat until the model has taken the request, as the memory port does, which
  // readies the data of a requester only after granting its write.
  logic model_wdata_valid, model_wdata_ready, wdata_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_owed_q <= 1'b0;
    end else if (mem_req_valid && mem_req_ready && mem_req.write) begin
      wdata_owed_q <= 1'b1;
    end else if (model_wdata_valid && model_wdata_ready) begin
      wdata_owed_q <= 1'b0;
    end
  end

  assign model_wdata_valid = mem_wdata_valid && wdata_owed_q;
  assign mem_wdata_ready   = model_wdata_ready && wdata_owed_q;

  // Memory model
  aln_unit_mem_model #(
    .Fill     (64'hdead_beef_0000_0000),
    .WordBeats(1'b1)
  ) u_mem (
    .req_valid_i  (mem_req_valid),
    .req_i        (mem_req),
    .req_ready_o  (mem_req_ready),
    .wdata_valid_i(model_wdata_valid),
    .wdata_i      (mem_wdata),
    .wdata_ready_o(model_wdata_ready),
    .rsp_valid_o  (side_rsp_valid),
    .rsp_o        (side_rsp),
    .rsp_ready_i  (side_rsp_ready)
  );

  // Results that wait in the tracker, by the identifier that the testbench puts in dst and slot
  typedef struct {
    int          handle;
    int          entry;
    aln_opcode_e opcode;
    aln_status_e status;
    logic [63:0] result0;
    logic [63:0] result1;
    bit          write_failed;
  } tracked_t;
  tracked_t tracked[int];
  int unsigned entry_gen[OtEntries];
  aln_opcode_e entry_opcode[OtEntries];
  aln_domain_t entry_domain[OtEntries];
  aln_gaddr_t entry_handle[OtEntries];
  int slot_id[TrackEntries];
  int unsigned room_gap = 0;
  int unsigned refill_pct = 0;
  int unsigned refill_count = 0;
  int unsigned failed_full_enqs = 0;
  int unsigned failed_full_list_enqs = 0;
  int unsigned tracked_results = 0, tracked_failed = 0, tracked_doomed = 0, tracked_bare = 0;
  int unsigned held_wake_waits = 0;
  int unsigned quiet_errors = 0;
  bit pick_seen = 1'b0;
  bit debug_track = 1'b0;

  localparam int unsigned IdBits = $bits(aln_core_id_t) + SlotWidth;

  function automatic int track_id(int e);
    return int'((entry_gen[e] * OtEntries + e) % (1 << IdBits));
  endfunction

  // The table hands a tracked completion over in the cycle of its done
  always_comb begin
    int e;
    e = int'(done.entry);
    take_valid = done_valid && done.complete && done.track;
    take_result = '0;
    {take_result.dst, take_result.slot} = IdBits'(track_id(e));
    take_result.opcode = entry_opcode[e];
    take_result.status = done.status;
    take_result.result0 = done.result0;
    take_result.result1 = done.result1;
    take_domain = entry_domain[e];
    take_handle = entry_handle[e];
  end

  // Token holders as the table keeps them, from the testbench's state after each edge
  always_comb begin
    for (int i = 0; i < OtEntries; i++) begin
      mark_holders[i] = track_exec[i] && entry_handle[i] == mark_handle;
    end
  end

  task automatic drive_holders();
    logic [OtEntries-1:0] holders;
    holders = '0;
    for (int h = 0; h < Handles; h++) begin
      if (token_holder[h] >= 0) holders[token_holder[h]] = 1'b1;
    end
    track_exec <= holders;
  endtask

  assign track_pick = track_ready && pick_enable;

  bit injected[OtEntries];
  int unsigned held_write_faults = 0;
  // Accesses whose response has not completed yet. Such an access holds the wakes of its decision
  // until then.
  bit access_out[OtEntries];

  // Mover and maintenance models
  typedef struct {
    aln_move_t move;
    longint due;
  } move_pending_t;
  move_pending_t move_queue[$];
  int maint_count = 0;
  int maint_entry = 0;
  bit maint_finished[OtEntries];
  longint maint_due = 0;

  function automatic logic [63:0] mem_read(aln_maddr_t addr);
    return u_mem.read(addr);
  endfunction

  function automatic void mem_write(aln_maddr_t addr, logic [63:0] value);
    u_mem.write(addr, value);
  endfunction

  function automatic aln_gaddr_t global_addr(logic [35:0] offset);
    return {5'd0, HomeTile, offset};
  endfunction

  // Window rule of the specification, written out independently of the design
  function automatic bit window_ok(aln_domain_t domain, logic [63:0] first, longint unsigned bytes,
                                   aln_rights_t needed);
    longint unsigned last;
    if (first[63:48] != 0) return 1'b0;
    if (bytes == 0) bytes = 1;
    last = longint'(first) + bytes - 1;
    for (int w = 0; w < WindowsPerDomain; w++) begin
      aln_window_t win;
      win = cfg.window[domain][w];
      if ((win.rights & needed) == needed && longint'(win.base) <= longint'(first)
          && last <= longint'(win.limit)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic aln_window_t make_window(logic [35:0] first, logic [35:0] last,
                                              logic [6:0] rights);
    return '{base: global_addr(first), limit: global_addr(last), rights: rights};
  endfunction

  // Every domain reaches the whole home tile. The denied modes narrow domain 1 to the arrays
  // (produce only, or produce and consume) and the buffers (produce only).
  function automatic void setup_windows();
    cfg = '0;
    for (int d = 0; d < Domains; d++) begin
      cfg.window[d][0] = make_window(36'h0, 36'hf_ffff_ffff, 7'h7f);
    end
    if (denied_mode == 1) begin
      cfg.window[1][0] = make_window(36'h10000, 36'h2ffff, 7'h02);
      cfg.window[1][1] = make_window(36'h100000, 36'h1fffff, 7'h06);
    end else if (denied_mode == 2) begin
      cfg.window[1][0] = make_window(36'h10000, 36'h2ffff, 7'h06);
      cfg.window[1][1] = make_window(36'h100000, 36'h1fffff, 7'h02);
    end
  endfunction

  function automatic bit is_list(int h);
    return kind_of[h] inside {KIND_LIST_PAYLOAD, KIND_LIST_POINTER};
  endfunction

  function automatic bit list_full(int h);
    return ref_list_cap[h] != 0 && ref_list[h].size() + ref_pending[h] >= ref_list_cap[h];
  endfunction

  function automatic int unsigned ring_capacity(int h);
    return 1 << ref_slots_log2[h];
  endfunction

  // Descriptor setup
  function automatic void setup_handle(int h, handle_kind_e kind, int slots_log2, int buffers,
                                       int pool_cap, int low, int high, int queue_high);
    aln_ring_desc_t ring;
    aln_pool_desc_t pool;
    kind_of[h] = kind;
    handle_addr[h] = global_addr(36'h1000 + 36'(h) * 64);
    ring_base[h] = global_addr(36'h10000 + 36'(h) * 36'h1000);
    pool_base[h] = global_addr(36'h20000 + 36'(h) * 36'h1000);
    if (kind == KIND_BAD) begin
      ring_base[h][HomeTileLsb+:TileWidth] = HomeTile + 7'd1;
    end
    // A list element keeps its link word in the first 8 bytes of the buffer
    elem_bytes[h] = (kind inside {KIND_LIST_PAYLOAD, KIND_LIST_POINTER}) ? 13'd2040 : 13'd2048;
    ref_slots_log2[h] = slots_log2;
    ref_pool_cap[h] = pool_cap;
    ref_head[h] = 32'hffff_fffe;
    ref_tail[h] = 32'hffff_fffe;
    ref_pending[h] = 0;
    ref_top[h] = buffers;
    ref_armed[h] = 4'b0111;
    ref_pool_low[h] = low;
    ref_pool_high[h] = high;
    ref_queue_high[h] = queue_high;
    for (int i = 0; i < MaxPool; i++) begin
      ref_pool[h][i] = (i < buffers) ? 64'(global_addr(36'h100000 + 36'(h) * 36'h10000
                                                 + 36'(i) * 36'h800)) : 64'h0;
      mem_write(pool_base[h][35:0] + 36'(i) * 8, ref_pool[h][i]);
    end
    for (int i = 0; i < (1 << slots_log2); i++) begin
      ref_ring[h][i] = 64'h0;
      mem_write(ring_base[h][35:0] + 36'(i) * 8, 64'h0);
    end
    ref_list[h].delete();
    ref_list_cap[h] = 0;
    if (kind inside {KIND_LIST_PAYLOAD, KIND_LIST_POINTER}) begin
      aln_list_desc_t list;
      // The capacity sits below the pool so that both FULL and an empty pool are reached
      ref_list_cap[h] = (kind == KIND_LIST_PAYLOAD) ? 4 : 6;
      list = '0;
      list.kind = DESC_LIST;
      list.flags[RingFlagPayload] = kind == KIND_LIST_PAYLOAD;
      list.elem_bytes = elem_bytes[h];
      list.capacity = ref_list_cap[h];
      list.pool_base = pool_base[h];
      list.pool_top = buffers;
      list.pool_capacity = pool_cap;
      list.pool_low = 16'(low);
      list.pool_high = 16'(high);
      list.queue_high = 16'(queue_high);
      list.armed = ref_armed[h];
      list.event_core = 4'(h);
      list.wait_bound = 8'(h + 3);
      line_of[h] = aln_line_t'(list);
    end else if (kind == KIND_POOL) begin
      pool = '0;
      pool.kind = DESC_POOL;
      pool.base = pool_base[h];
      pool.top = buffers;
      pool.capacity = pool_cap;
      pool.buffer_bytes = elem_bytes[h];
      pool.pool_low = 16'(low);
      pool.pool_high = 16'(high);
      pool.armed = ref_armed[h];
      pool.event_core = 4'(h);
      pool.wait_bound = 8'(h + 3);
      line_of[h] = aln_line_t'(pool);
    end else begin
      ring = '0;
      ring.kind = DESC_RING;
      ring.flags[RingFlagPayload] = kind == KIND_PAYLOAD;
      ring.slots_log2 = 5'(slots_log2);
      ring.elem_bytes = elem_bytes[h];
      ring.ring_base = ring_base[h];
      ring.head = ref_head[h];
      ring.tail = ref_tail[h];
      ring.pool_base = pool_base[h];
      ring.pool_top = buffers;
      ring.pool_capacity = pool_cap;
      ring.pool_low = 16'(low);
      ring.pool_high = 16'(high);
      ring.queue_high = 16'(queue_high);
      ring.armed = ref_armed[h];
      ring.event_core = 4'(h);
      ring.wait_bound = 8'(h + 3);
      line_of[h] = aln_line_t'(ring);
    end
  endfunction

  // Reference watermark rules
  function automatic void ref_pool_level(int h, bit down);
    if (down) begin
      if (ref_top[h] < ref_pool_low[h]) begin
        if (ref_armed[h][0]) wm_expected[h]++;
        ref_armed[h][0] = 1'b0;
      end else begin
        ref_armed[h][0] = 1'b1;
      end
      if (ref_top[h] <= ref_pool_high[h]) ref_armed[h][1] = 1'b1;
    end else begin
      if (ref_pool_high[h] != 0 && ref_top[h] > ref_pool_high[h]) begin
        if (ref_armed[h][1]) wm_expected[h]++;
        ref_armed[h][1] = 1'b0;
      end else begin
        ref_armed[h][1] = 1'b1;
      end
      if (ref_top[h] >= ref_pool_low[h]) ref_armed[h][0] = 1'b1;
    end
  endfunction

  function automatic void ref_queue_level(int h, bit down);
    int unsigned level;
    level = is_list(h) ? ref_list[h].size() : ref_tail[h] - ref_head[h];
    if (down) begin
      if (level <= ref_queue_high[h]) ref_armed[h][2] = 1'b1;
    end else if (ref_queue_high[h] != 0 && level > ref_queue_high[h]) begin
      if (ref_armed[h][2]) wm_expected[h]++;
      ref_armed[h][2] = 1'b0;
    end else begin
      ref_armed[h][2] = 1'b1;
    end
  endfunction

  function automatic logic [63:0] slot_value(logic [63:0] buffer, logic [LengthWidth-1:0] len);
    logic [63:0] value;
    value = {16'd0, buffer[47:0]};
    value[SlotLengthLsb+:LengthWidth] = len;
    return value;
  endfunction

  // Arrays and operand buffer of a first phase against the windows; engine commands skip it
  function automatic bit arrays_allowed(int e);
    int h;
    aln_rights_t needed;
    bit ring_in, pool_in;
    h = entries[e].handle;
    if (entries[e].phase == PHASE_SECOND || entries[e].cmd.src.core == 4'(EngineSlot)) return 1'b1;
    needed = rights_needed(entries[e].cmd.opcode);
    ring_in = window_ok(entries[e].cmd.domain, 64'(ring_base[h]),
                        longint'(ring_capacity(h)) * 8, needed);
    pool_in = window_ok(entries[e].cmd.domain, 64'(pool_base[h]), longint'(ref_pool_cap[h]) * 8,
                        needed);
    if (is_list(h)) begin
      bit head_in;
      head_in = ref_list[h].size() == 0 || window_ok(entries[e].cmd.domain,
          {16'd0, ref_list[h][0][47:0]}, 8 + longint'(ref_list[h][0][SlotLengthLsb+:LengthWidth]),
          needed);
      unique case (entries[e].cmd.opcode)
        OP_ENQ: return pool_in;
        OP_DEQ: return pool_in && head_in;
        OP_ENQ_PTR: return window_ok(entries[e].cmd.domain, entries[e].cmd.operand0, 8, needed);
        OP_DEQ_PTR: return head_in;
        default: ;
      endcase
    end
    unique case (entries[e].cmd.opcode)
      OP_ENQ, OP_DEQ: return ring_in && pool_in;
      OP_ENQ_PTR, OP_DEQ_PTR: return ring_in;
      OP_POOL_POP: return pool_in;
      OP_POOL_PUSH:
      return pool_in && window_ok(entries[e].cmd.domain, entries[e].cmd.operand0,
                                  longint'(elem_bytes[h]), needed);
      default: return 1'b1;
    endcase
  endfunction

  // A buffer read from memory outside the windows consumes its slot and faults the handle
  function automatic bit pointer_allowed(int e, logic [63:0] pointer, longint unsigned bytes);
    if (entries[e].cmd.src.core == 4'(EngineSlot)
        || window_ok(entries[e].cmd.domain, pointer, bytes, rights_needed(entries[e].cmd.opcode))) begin
      return 1'b1;
    end
    entries[e].status = ST_MEM_ERROR;
    entries[e].expect_fault = 1'b1;
    return 1'b0;
  endfunction

  // List queue phases by the list rules of the specification
  function automatic void ref_execute_list(int e);
    int h;
    logic [63:0] head, link;
    logic [LengthWidth-1:0] length;
    aln_opcode_e opcode;
    h = entries[e].handle;
    opcode = entries[e].cmd.opcode;
    entries[e].link_read = 1'b0;
    entries[e].link_failed = 1'b0;
    if (opcode == OP_ENQ && entries[e].phase == PHASE_SECOND) begin
      ref_pending[h]--;
      if (!entries[e].xfer_error) begin
        link = slot_value(64'(entries[e].element), entries[e].cmd.length);
        ref_list[h].push_back(link);
        ref_queue_level(h, 1'b0);
        list_published++;
        entries[e].check_result0 = 1'b1;
        entries[e].result0 = 64'(entries[e].element);
      end else if (ref_top[h] >= ref_pool_cap[h]) begin
        entries[e].status = ST_BAD_DESC;
        failed_full_list_enqs++;
      end else begin
        ref_pool[h][ref_top[h]] = 64'(entries[e].element);
        ref_top[h]++;
        ref_pool_level(h, 1'b0);
        entries[e].status = ST_MEM_ERROR;
      end
      return;
    end
    if (opcode == OP_DEQ && entries[e].phase == PHASE_SECOND) begin
      if (ref_top[h] >= ref_pool_cap[h]) begin
        entries[e].status = ST_BAD_DESC;
        return;
      end
      ref_pool[h][ref_top[h]] = 64'(entries[e].element);
      ref_top[h]++;
      ref_pool_level(h, 1'b0);
      entries[e].status = entries[e].xfer_error ? ST_MEM_ERROR : ST_OK;
      entries[e].check_result0 = 1'b1;
      entries[e].result0 = 64'(entries[e].element);
      entries[e].check_result1 = 1'b1;
      entries[e].result1 = 64'(entries[e].xfer_bytes);
      return;
    end
    unique case (opcode)
      OP_ENQ: begin
        if (list_full(h) || ref_top[h] == 0) begin
          entries[e].status = list_full(h) ? ST_FULL : ST_EMPTY;
          entries[e].expect_list = list_full(h) ? WAIT_ENQ : WAIT_POOL_POP;
          entries[e].parkable = 1'b1;
          return;
        end
        ref_top[h]--;
        ref_pending[h]++;
        ref_pool_level(h, 1'b1);
        entries[e].element = ref_pool[h][ref_top[h]][47:0];
        if (!pointer_allowed(e, ref_pool[h][ref_top[h]], 8 + longint'(entries[e].cmd.length))) begin
          return;
        end
        entries[e].expect_move = 1'b1;
        entries[e].move = '{kind: MOVE_RECV, entry: aln_ot_idx_t'(e),
                            domain: entries[e].cmd.domain, initiator: entries[e].cmd.src,
                            slot: entries[e].cmd.slot, src_addr: entries[e].cmd.operand0[47:0],
                            dst_addr: entries[e].element + 48'd8, length: entries[e].cmd.length,
                            xfer_kind: XFER_ENQ};
      end
      OP_ENQ_PTR: begin
        if (list_full(h)) begin
          entries[e].status = ST_FULL;
          entries[e].expect_list = WAIT_ENQ;
          entries[e].parkable = 1'b1;
          return;
        end
        ref_list[h].push_back({16'd0, entries[e].cmd.operand0[47:0]});
        ref_queue_level(h, 1'b0);
        list_published++;
      end
      default: begin
        // DEQ first phase and DEQ_PTR
        if (ref_list[h].size() == 0) begin
          entries[e].status = ST_EMPTY;
          entries[e].expect_list = WAIT_DEQ;
          entries[e].parkable = 1'b1;
          return;
        end
        head = ref_list[h][0];
        entries[e].saved_head = head;
        entries[e].saved_armed = ref_armed[h];
        if (ref_list[h].size() > 1) begin
          entries[e].link_read = 1'b1;
          link = ref_list[h][1];
          link_reads++;
          // A link outside the windows fails the dequeue and leaves the list as it was
          if (!window_ok(entries[e].cmd.domain, {16'd0, link[47:0]},
                         8 + longint'(link[SlotLengthLsb+:LengthWidth]),
                         rights_needed(opcode))) begin
            entries[e].status = ST_MEM_ERROR;
            entries[e].link_failed = 1'b1;
            return;
          end
        end
        void'(ref_list[h].pop_front());
        ref_queue_level(h, 1'b1);
        list_taken++;
        entries[e].element = head[47:0];
        if (opcode == OP_DEQ_PTR) begin
          entries[e].check_result0 = 1'b1;
          entries[e].result0 = {16'd0, head[47:0]};
          return;
        end
        length = head[SlotLengthLsb+:LengthWidth];
        if (length > entries[e].cmd.length) length = entries[e].cmd.length;
        entries[e].expect_move = 1'b1;
        entries[e].move = '{kind: MOVE_PUSH, entry: aln_ot_idx_t'(e),
                            domain: entries[e].cmd.domain, initiator: entries[e].cmd.src,
                            slot: entries[e].cmd.slot, src_addr: head[47:0] + 48'd8,
                            dst_addr: entries[e].cmd.operand0[47:0], length: length,
                            xfer_kind: XFER_DEQ};
      end
    endcase
  endfunction

  // Apply one phase to the reference model and record what the unit must answer
  function automatic void ref_execute(int e);
    int h;
    int unsigned used, cap;
    logic [63:0] value;
    logic [LengthWidth-1:0] length;
    h = entries[e].handle;
    cap = ring_capacity(h);
    used = (ref_tail[h] - ref_head[h]) + ref_pending[h];
    entries[e].check_result0 = 1'b0;
    entries[e].check_result1 = 1'b0;
    entries[e].parkable = 1'b0;
    entries[e].expect_move = 1'b0;
    entries[e].expect_maint = 1'b0;
    entries[e].await_seen = 1'b0;
    entries[e].move_seen = 1'b0;
    entries[e].status = ST_OK;
    entries[e].expect_fault = 1'b0;
    // A fault marked after the dispatch reaches the unit only with the next line
    if (entries[e].faulted_at_dispatch) begin
      entries[e].status = ST_MEM_ERROR;
      return;
    end
    if (unit_of(entries[e].cmd.opcode) != UNIT_QUEUE) begin
      entries[e].status = ST_BAD_OP;
      return;
    end
    if (kind_of[h] == KIND_BAD || (entries[e].cmd.opcode == OP_POOL_PUSH
        && (entries[e].cmd.operand0[63:48] != 0
        || entries[e].cmd.operand0[HomeTileLsb+:TileWidth] != HomeTile))) begin
      entries[e].status = ST_BAD_DESC;
      return;
    end
    if (entries[e].cmd.opcode == OP_ENQ && entries[e].phase != PHASE_SECOND
        && (entries[e].cmd.length < 4 || entries[e].cmd.length > elem_bytes[h])) begin
      entries[e].status = ST_BAD_DESC;
      return;
    end
    if (is_list(h) && entries[e].cmd.opcode inside {OP_ENQ, OP_DEQ}
        && kind_of[h] != KIND_LIST_PAYLOAD) begin
      entries[e].status = ST_BAD_DESC;
      return;
    end
    if (is_list(h) && entries[e].cmd.opcode == OP_ENQ_PTR && (entries[e].cmd.operand0[63:48] != 0
        || entries[e].cmd.operand0[2:0] != 0
        || entries[e].cmd.operand0[HomeTileLsb+:TileWidth] != HomeTile)) begin
      entries[e].status = ST_BAD_DESC;
      return;
    end
    if (!arrays_allowed(e)) begin
      entries[e].status = ST_DENIED;
      return;
    end
    if (is_list(h) && entries[e].cmd.opcode inside {OP_ENQ, OP_DEQ, OP_ENQ_PTR, OP_DEQ_PTR}) begin
      ref_execute_list(e);
      return;
    end
    unique case (entries[e].cmd.opcode)
      OP_ENQ: begin
        if (entries[e].phase != PHASE_SECOND) begin
          if (used >= cap || ref_top[h] == 0) begin
            entries[e].status = (used >= cap) ? ST_FULL : ST_EMPTY;
            entries[e].expect_list = (used >= cap) ? WAIT_ENQ : WAIT_POOL_POP;
            entries[e].parkable = 1'b1;
          end else begin
            ref_top[h]--;
            ref_pending[h]++;
            ref_pool_level(h, 1'b1);
            if (!pointer_allowed(e, ref_pool[h][ref_top[h]], entries[e].cmd.length)) return;
            entries[e].expect_move = 1'b1;
            entries[e].move = '{kind: MOVE_RECV, entry: aln_ot_idx_t'(e),
                                domain: entries[e].cmd.domain, initiator: entries[e].cmd.src,
                                slot: entries[e].cmd.slot,
                                src_addr: entries[e].cmd.operand0[47:0],
                                dst_addr: ref_pool[h][ref_top[h]][47:0],
                                length: entries[e].cmd.length, xfer_kind: XFER_ENQ};
          end
        end else begin
          value = 64'(entries[e].move.dst_addr);
          ref_pending[h]--;
          if (!entries[e].xfer_error) begin
            ref_ring[h][ref_tail[h] % cap] = slot_value(value, entries[e].cmd.length);
            ref_tail[h]++;
            ref_queue_level(h, 1'b0);
            entries[e].check_result0 = 1'b1;
            entries[e].result0 = value;
          end else if (ref_top[h] >= ref_pool_cap[h]) begin
            entries[e].status = ST_BAD_DESC;
            failed_full_enqs++;
          end else begin
            ref_pool[h][ref_top[h]] = value;
            ref_top[h]++;
            ref_pool_level(h, 1'b0);
            entries[e].status = ST_MEM_ERROR;
          end
        end
      end
      OP_DEQ: begin
        if (entries[e].phase != PHASE_SECOND) begin
          if (ref_tail[h] == ref_head[h]) begin
            entries[e].status = ST_EMPTY;
            entries[e].expect_list = WAIT_DEQ;
            entries[e].parkable = 1'b1;
          end else begin
            value = ref_ring[h][ref_head[h] % cap];
            ref_head[h]++;
            ref_queue_level(h, 1'b1);
            length = value[SlotLengthLsb+:LengthWidth];
            if (!pointer_allowed(e, {16'd0, value[47:0]}, longint'(length))) return;
            if (length > entries[e].cmd.length) length = entries[e].cmd.length;
            entries[e].expect_move = 1'b1;
            entries[e].move = '{kind: MOVE_PUSH, entry: aln_ot_idx_t'(e),
                                domain: entries[e].cmd.domain, initiator: entries[e].cmd.src,
                                slot: entries[e].cmd.slot, src_addr: value[47:0],
                                dst_addr: entries[e].cmd.operand0[47:0], length: length,
                                xfer_kind: XFER_DEQ};
          end
        end else begin
          value = 64'(entries[e].move.src_addr);
          if (ref_top[h] >= ref_pool_cap[h]) begin
            entries[e].status = ST_BAD_DESC;
            return;
          end
          ref_pool[h][ref_top[h]] = value;
          ref_top[h]++;
          ref_pool_level(h, 1'b0);
          entries[e].status = entries[e].xfer_error ? ST_MEM_ERROR : ST_OK;
          entries[e].check_result0 = 1'b1;
          entries[e].result0 = value;
          entries[e].check_result1 = 1'b1;
          entries[e].result1 = 64'(entries[e].xfer_bytes);
        end
      end
      OP_ENQ_PTR: begin
        if (used >= cap) begin
          entries[e].status = ST_FULL;
          entries[e].expect_list = WAIT_ENQ;
          entries[e].parkable = 1'b1;
        end else begin
          ref_ring[h][ref_tail[h] % cap] = entries[e].cmd.operand0;
          ref_tail[h]++;
          ref_queue_level(h, 1'b0);
        end
      end
      OP_DEQ_PTR: begin
        if (ref_tail[h] == ref_head[h]) begin
          entries[e].status = ST_EMPTY;
          entries[e].expect_list = WAIT_DEQ;
          entries[e].parkable = 1'b1;
        end else begin
          entries[e].check_result0 = 1'b1;
          entries[e].result0 = ref_ring[h][ref_head[h] % cap];
          ref_head[h]++;
          ref_queue_level(h, 1'b1);
        end
      end
      OP_POOL_POP: begin
        if (ref_top[h] == 0) begin
          entries[e].status = ST_EMPTY;
          entries[e].expect_list = WAIT_POOL_POP;
          entries[e].parkable = 1'b1;
        end else begin
          ref_top[h]--;
          ref_pool_level(h, 1'b1);
          if (!pointer_allowed(e, ref_pool[h][ref_top[h]], longint'(elem_bytes[h]))) return;
          entries[e].check_result0 = 1'b1;
          entries[e].result0 = ref_pool[h][ref_top[h]];
        end
      end
      OP_POOL_PUSH: begin
        if (ref_top[h] >= ref_pool_cap[h]) begin
          entries[e].status = ST_FULL;
          entries[e].expect_list = WAIT_POOL_PUSH;
          entries[e].parkable = 1'b1;
        end else begin
          ref_pool[h][ref_top[h]] = entries[e].cmd.operand0;
          ref_top[h]++;
          ref_pool_level(h, 1'b0);
        end
      end
      OP_GRAPH_RECV: begin
        if (entries[e].phase != PHASE_SECOND) begin
          if (ref_top[h] == 0) begin
            entries[e].status = ST_EMPTY;
          end else begin
            ref_top[h]--;
            ref_pool_level(h, 1'b1);
            value = ref_pool[h][ref_top[h]];
            entries[e].expect_maint = 1'b1;
            entries[e].maint = '{op: L2_INVALIDATE, addr: value[35:0],
                                 bytes: 32'(elem_bytes[h]), entry: OtIdxWidth'(e)};
            entries[e].expect_move = 1'b1;
            entries[e].move = '{kind: MOVE_RECV, entry: aln_ot_idx_t'(e),
                                domain: entries[e].cmd.domain, initiator: entries[e].cmd.src,
                                slot: entries[e].cmd.slot,
                                src_addr: entries[e].cmd.operand0[47:0], dst_addr: value[47:0],
                                length: elem_bytes[h], xfer_kind: XFER_GRAPH};
          end
        end else begin
          value = 64'(entries[e].move.dst_addr);
          entries[e].check_result0 = 1'b1;
          entries[e].result0 = value;
          if (entries[e].xfer_error && ref_top[h] >= ref_pool_cap[h]) begin
            entries[e].status = ST_BAD_DESC;
            entries[e].check_result0 = 1'b0;
          end else if (entries[e].xfer_error) begin
            ref_pool[h][ref_top[h]] = value;
            ref_top[h]++;
            ref_pool_level(h, 1'b0);
            entries[e].status = ST_MEM_ERROR;
          end else begin
            entries[e].check_result1 = 1'b1;
            entries[e].result1 = 64'(entries[e].xfer_bytes);
          end
        end
      end
      default: entries[e].status = ST_BAD_OP;
    endcase
  endfunction

  // Random operation for a handle
  function automatic aln_cmd_t random_cmd(int h);
    aln_cmd_t cmd;
    int pick;
    cmd = '0;
    cmd.handle = handle_addr[h];
    cmd.src = '{tile: 7'($urandom_range(0, 3)), core: 4'($urandom_range(0, 7))};
    cmd.slot = 4'($urandom_range(0, 8));
    cmd.domain = 4'($urandom_range(0, Domains - 1));
    cmd.wait_budget = 16'($urandom_range(wait_mode != 0 ? 1 : 0, 2));
    // Pointer-only pools take any buffer on the home tile, and now and then one elsewhere
    cmd.operand0 = ($urandom_range(0, 9) == 0) ? {$urandom, $urandom}
        : 64'(global_addr(36'($urandom_range(0, 32'h3fff_ffff)) << 3));
    pick = $urandom_range(0, 99);
    unique case (kind_of[h])
      KIND_PAYLOAD: begin
        if (pick < 35) begin
          cmd.opcode = OP_ENQ;
          cmd.length = 13'($urandom_range(1, 2100));
          cmd.operand0 = 64'(global_addr(36'($urandom) << 3));
        end else if (pick < 65) begin
          cmd.opcode = OP_DEQ;
          cmd.length = 13'($urandom_range(1, 4096));
          cmd.operand0 = 64'(global_addr(36'($urandom) << 3));
        end else if (pick < 80) begin
          cmd.opcode = OP_DEQ_PTR;
        end else if (pick < 94) begin
          cmd.opcode = OP_POOL_PUSH;
        end else begin
          // A graph receive pops the queue's own pool too
          cmd.opcode = OP_GRAPH_RECV;
          cmd.src.core = 4'(EngineSlot);
        end
      end
      KIND_POINTER: begin
        if (hot_only != 0 || pick < 50) cmd.opcode = OP_ENQ_PTR;
        else if (pick < 90) cmd.opcode = OP_DEQ_PTR;
        else if (pick < 95) cmd.opcode = OP_POOL_POP;
        else cmd.opcode = OP_POOL_PUSH;
      end
      KIND_POOL: begin
        if (pick < 40) cmd.opcode = OP_POOL_POP;
        else if (pick < 75) cmd.opcode = OP_POOL_PUSH;
        else begin
          cmd.opcode = OP_GRAPH_RECV;
          cmd.src.core = 4'(EngineSlot);
        end
      end
      KIND_LIST_PAYLOAD: begin
        cmd.length = 13'($urandom_range(1, 2100));
        cmd.operand0 = 64'(global_addr(36'($urandom) << 3));
        if (pick < 40) cmd.opcode = OP_ENQ;
        else if (pick < 80) cmd.opcode = OP_DEQ;
        else if (pick < 88) cmd.opcode = OP_DEQ_PTR;
        else if (pick < 94 && refill_pct == 0) cmd.opcode = OP_POOL_POP;
        else cmd.opcode = OP_POOL_PUSH;
      end
      KIND_LIST_POINTER: begin
        // Nodes go round between the cores and the list; now and then an operand is no node
        if (pick < 50 && free_nodes.size() > 0) begin
          cmd.opcode = OP_ENQ_PTR;
          cmd.operand0 = ($urandom_range(0, 19) == 0) ? cmd.operand0 | 64'(pick % 8)
              : free_nodes.pop_front();
        end else if (pick < 92) begin
          cmd.opcode = OP_DEQ_PTR;
        end else if (pick < 96) begin
          cmd.opcode = OP_POOL_POP;
        end else begin
          cmd.opcode = OP_POOL_PUSH;
        end
      end
      default: cmd.opcode = (pick < 50) ? OP_ENQ_PTR : OP_FETCH_ADD;
    endcase
    return cmd;
  endfunction

  function automatic void check_line(int h);
    aln_ring_desc_t ring;
    aln_pool_desc_t pool;
    if (faulted_of[h] || poisoned[h] || kind_of[h] == KIND_BAD) return;
    ring = aln_ring_desc_t'(line_of[h]);
    pool = aln_pool_desc_t'(line_of[h]);
    if (is_list(h)) begin
      aln_list_desc_t list;
      logic [63:0] head;
      aln_gaddr_t tail;
      list = aln_list_desc_t'(line_of[h]);
      head = (ref_list[h].size() > 0) ? ref_list[h][0] : 64'd0;
      tail = (ref_list[h].size() > 0) ? ref_list[h][$][47:0] : '0;
      if (list.head_link != head || list.tail != tail || list.count != ref_list[h].size()
          || list.pending != ref_pending[h] || list.pool_top != ref_top[h]
          || list.armed != ref_armed[h]) begin
        $error("handle %0d list line head %h tail %h count %0d pending %0d top %0d armed %b, model %h %h %0d %0d %0d %b",
               h, list.head_link, list.tail, list.count, list.pending, list.pool_top, list.armed,
               head, tail, ref_list[h].size(), ref_pending[h], ref_top[h], ref_armed[h]);
        errors++;
      end
    end else if (kind_of[h] == KIND_POOL) begin
      if (pool.top != ref_top[h] || pool.armed != ref_armed[h]) begin
        $error("handle %0d pool line top %0d armed %b, model %0d %b", h, pool.top, pool.armed,
               ref_top[h], ref_armed[h]);
        errors++;
      end
    end else if (ring.engine_word[63] && (ref_top[h] == 0
        || ring.engine_word != {1'b1, 15'd0, ref_pool[h][ref_top[h]-1][47:0]})) begin
      // A valid pool top cache must name the buffer on top of the pool
      $error("handle %0d pool top cache %h, model top %0d", h, ring.engine_word, ref_top[h]);
      errors++;
    end else if (ring.head != ref_head[h] || ring.tail != ref_tail[h]
        || ring.pending != ref_pending[h] || ring.pool_top != ref_top[h]
        || ring.armed != ref_armed[h]) begin
      $error("handle %0d ring line h/t/p/top %0d/%0d/%0d/%0d armed %b, model %0d/%0d/%0d/%0d %b",
             h, ring.head, ring.tail, ring.pending, ring.pool_top, ring.armed, ref_head[h],
             ref_tail[h], ref_pending[h], ref_top[h], ref_armed[h]);
      errors++;
    end
  endfunction

  // Dispatcher: pick a handle whose token is free, second phases first
  int pick_handle;
  int pick_entry;
  bit pick_new;
  bit pick_wake;

  task automatic choose_dispatch();
    int start;
    pick_handle = -1;
    start = $urandom_range(0, Handles - 1);
    for (int k = 0; k < Handles; k++) begin
      int h;
      h = (start + k) % Handles;
      if (hot_only != 0 && h != HotHandle) continue;
      if (list_mode == 0 && is_list(h)) continue;
      if (list_mode == 2 && !is_list(h)) continue;
      if (token_holder[h] >= 0 || cycle < ready_at[h]) continue;
      if (second_queue[h].size() > 0) begin
        pick_handle = h;
        pick_entry = second_queue[h][0];
        pick_new = 1'b0;
        pick_wake = 1'b0;
        return;
      end
      if (wake_queue[h].size() > 0) begin
        pick_handle = h;
        pick_entry = wake_queue[h][0];
        pick_new = 1'b0;
        pick_wake = 1'b1;
        return;
      end
      if (ops_issued < ops_total && free_entries.size() > 0) begin
        pick_handle = h;
        pick_entry = free_entries[0];
        pick_new = 1'b1;
        return;
      end
    end
  endtask

  task automatic drive_dispatch();
    int e;
    choose_dispatch();
    if (pick_handle < 0) begin
      exec_valid <= 1'b0;
      return;
    end
    e = pick_entry;
    if (pick_new) begin
      void'(free_entries.pop_front());
      ops_issued++;
      entries[e] = '{default: '0};
      entries[e].valid = 1'b1;
      entries[e].handle = pick_handle;
      entries[e].cmd = random_cmd(pick_handle);
      entries[e].phase = PHASE_FIRST;
      entry_gen[e] <= entry_gen[e] + 1;
      // Buffers of payload rings and pools are conserved, so only owned ones are pushed
      if (entries[e].cmd.opcode == OP_POOL_PUSH && kind_of[pick_handle] != KIND_POINTER
          && kind_of[pick_handle] != KIND_LIST_POINTER) begin
        if (refill_pct != 0 && $urandom_range(0, 99) < refill_pct) begin
          // A new buffer from the upper half of the handle's region, so pools fill up
          entries[e].cmd.operand0 = 64'(global_addr(36'h100000 + 36'(pick_handle) * 36'h10000
                                                    + 36'(MaxPool + refill_count % MaxPool)
                                                    * 36'h800));
          refill_count++;
        end else if (owned_buffers[pick_handle].size() > 0) begin
          entries[e].cmd.operand0 = owned_buffers[pick_handle].pop_front();
        end else begin
          entries[e].cmd.opcode = OP_POOL_POP;
        end
      end
    end else if (pick_wake) begin
      void'(wake_queue[pick_handle].pop_front());
      entries[e].phase = PHASE_WAKE;
      woken_total++;
    end else begin
      void'(second_queue[pick_handle].pop_front());
      entries[e].phase = PHASE_SECOND;
    end
    // The hand-over reads these in the next cycle, so they change only after this edge
    entry_opcode[e] <= entries[e].cmd.opcode;
    entry_domain[e] <= entries[e].cmd.domain;
    entry_handle[e] <= entries[e].cmd.handle;
    exec_valid <= 1'b1;
    exec.op <= '{entry: aln_ot_idx_t'(e), phase: entries[e].phase,
                 xfer_error: entries[e].xfer_error, xfer_bytes: entries[e].xfer_bytes,
                 cmd: entries[e].cmd};
    exec.line_valid <= 1'b1;
    exec.faulted <= faulted_of[pick_handle];
    entries[e].faulted_at_dispatch = faulted_of[pick_handle];
    exec.line <= line_of[pick_handle];
    token_holder[pick_handle] = e;
  endtask

  // On the cycle the dispatch is taken, the reference model runs the phase
  task automatic dispatch_taken();
    int e, h;
    bit late_link_write;
    aln_ring_desc_t ring_view;
    e = int'(exec.op.entry);
    h = entries[e].handle;
    check_line(h);
    entries[e].dispatched_at = cycle;
    ring_view = aln_ring_desc_t'(line_of[h]);
    if (kind_of[h] == KIND_PAYLOAD && entries[e].cmd.opcode == OP_ENQ
        && entries[e].phase != PHASE_SECOND && ring_view.engine_word[63]) begin
      cache_hits++;
    end
    if (h == HotHandle && entries[e].cmd.opcode == OP_ENQ_PTR) begin
      if (last_hot_dispatch >= 0) begin
        hot_gap_sum += cycle - last_hot_dispatch;
        hot_gaps++;
        if (cycle - last_hot_dispatch > hot_gap_max) hot_gap_max = cycle - last_hot_dispatch;
      end
      last_hot_dispatch = cycle;
    end
    begin
      bit met_before[5];
      for (int list = 0; list < 5; list++) met_before[list] = need_met(h, list);
      ref_execute(e);
      note_need_sources(h, e, met_before);
    end
    // Link writes fail only late in the run, because a failed one faults its handle. The first late
    // link write always fails, so that a run meets a failed one whatever its random numbers.
    late_link_write = link_write(e) && entries[e].status == ST_OK && ref_list[h].size() > 1
        && ops_issued > ops_total * 9 / 10;
    if (late_link_write && link_err_pct != 0 && !link_write_fail_planned) begin
      u_mem.fail_tag[e] = 1'b1;
      link_write_fail_planned = 1'b1;
    end else if ((entries[e].link_read || late_link_write)
                 && $urandom_range(0, 99) < link_err_pct) begin
      u_mem.fail_tag[e] = 1'b1;
    end
  endtask

  function automatic void finish_entry(int e);
    entries[e].valid = 1'b0;
    free_entries.push_back(e);
    ops_done++;
  endfunction

  // Each wake bit moves the head of that list to the front of the handle's chain
  function automatic void apply_wakes(int h);
    for (int list = 0; list < 5; list++) begin
      if (done.wake[list] && wait_lists[h][list].size() > 0) begin
        wake_queue[h].push_back(wait_lists[h][list].pop_front());
      end
    end
  endfunction

  // Whether the model would let the waiter at the head of a list proceed
  function automatic bit need_met(int h, int list);
    int unsigned used;
    used = (ref_tail[h] - ref_head[h]) + ref_pending[h];
    if (is_list(h) && list == WAIT_ENQ) return !list_full(h);
    if (is_list(h) && list == WAIT_DEQ) return ref_list[h].size() != 0;
    unique case (aln_wait_e'(list))
      WAIT_ENQ:       return used < ring_capacity(h);
      WAIT_DEQ:       return ref_tail[h] != ref_head[h];
      WAIT_POOL_POP:  return ref_top[h] != 0;
      WAIT_POOL_PUSH: return ref_top[h] < ref_pool_cap[h];
      default:        return 1'b0;
    endcase
  endfunction

  // The entry whose dispatch last made the need of a list met, by the model. An access answered by
  // the queue manager holds the wakes of its decision until its response, so only a list whose need
  // was met by such an access still out may wait for its wake.
  int need_source[Handles][5];

  function automatic bit wake_held(int h, int list);
    int e;
    e = need_source[h][list];
    return e >= 0 && access_out[e] && entries[e].valid && entries[e].handle == h;
  endfunction

  function automatic void note_need_sources(int h, int e, bit met_before[5]);
    for (int list = 0; list < 5; list++) begin
      if (!need_met(h, list)) need_source[h][list] = -1;
      else if (!met_before[list]) need_source[h][list] = e;
    end
  endfunction

  // The table times waiters out. A head whose need is met while the handle is idle and no access of
  // the handle holds a wake for its list was never woken, which is a lost wake.
  task automatic expire_waiters();
    for (int h = 0; h < Handles; h++) begin
      for (int list = 0; list < 5; list++) begin
        if (wait_lists[h][list].size() == 0) continue;
        if (!poisoned[h] && !faulted_of[h] && token_holder[h] < 0 && wake_queue[h].size() == 0
            && second_queue[h].size() == 0 && need_met(h, list) && wake_held(h, list)) begin
          held_wake_waits++;
        end
        if (!poisoned[h] && !faulted_of[h] && token_holder[h] < 0 && wake_queue[h].size() == 0
            && second_queue[h].size() == 0 && need_met(h, list) && !wake_held(h, list)) begin
          $error("handle %0d list %0d: head entry %0d (%s) was never woken", h, list,
                 wait_lists[h][list][0], entries[wait_lists[h][list][0]].cmd.opcode.name());
          errors++;
          finish_entry(wait_lists[h][list].pop_front());
          continue;
        end
        for (int i = 0; i < wait_lists[h][list].size(); i++) begin
          int e;
          e = wait_lists[h][list][i];
          if (cycle >= entries[e].expires_at) begin
            wait_lists[h][list].delete(i);
            status_count[ST_TIMEOUT]++;
            expired++;
            finish_entry(e);
            break;
          end
        end
      end
    end
  endtask

  // Done from the unit
  task automatic handle_done();
    int e, h;
    bit was_holder, had_access;
    e = int'(done.entry);
    h = entries[e].handle;
    was_holder = token_holder[h] == e;
    had_access = access_out[e];
    if (!entries[e].valid) begin
      $error("done for idle entry %0d", e);
      errors++;
      return;
    end
    if (done.complete || done.await_second) begin
      access_out[e] = 1'b0;
    end else if (done.release_token && !done.park) begin
      // Released ahead of its response, which will carry the decision's wakes
      access_out[e] = 1'b1;
    end
    if (done.line_write) begin
      line_of[h] = done.line;
    end
    if (done.faulted) faulted_of[h] = 1'b1;
    if ((done.release_token || done.complete || done.park) && token_holder[h] == e) begin
      if (done.line_write == 1'b0 && done.complete == 1'b0 && done.park == 1'b0) begin
        $error("token released without a line, entry %0d", e);
        errors++;
      end
      token_holder[h] = -1;
      ready_at[h] = cycle + loop_delay;
    end
    if (done.park) begin
      if (poisoned[h]) begin
        // Outcomes after an injected error on the same handle are not predicted
      end else if (!entries[e].parkable || done.status != entries[e].status) begin
        $error("entry %0d %s parked with %s, model %s parkable %0d", e,
               entries[e].cmd.opcode.name(), done.status.name(), entries[e].status.name(),
               entries[e].parkable);
        errors++;
      end
      if (done.result1[7:0] != 8'(h + 3)) begin
        $error("entry %0d wait bound %0d", e, done.result1[7:0]);
        errors++;
      end
      if (!poisoned[h] && done.wait_list != entries[e].expect_list) begin
        $error("entry %0d %s parked on %s, model %s", e, entries[e].cmd.opcode.name(),
               done.wait_list.name(), entries[e].expect_list.name());
        errors++;
      end
      apply_wakes(h);
      entries[e].parked_list = done.wait_list;
      // A woken entry goes back to the head of its list, a new one joins the tail if it may wait
      if (entries[e].phase == PHASE_WAKE) begin
        wait_lists[h][done.wait_list].push_front(e);
      end else if (entries[e].cmd.wait_budget != 0
          && wait_lists[h][done.wait_list].size() < int'(done.result1[7:0])) begin
        wait_lists[h][done.wait_list].push_back(e);
        entries[e].expires_at = cycle + 400 * longint'(entries[e].cmd.wait_budget);
      end else begin
        status_count[done.status]++;
        finish_entry(e);
      end
      return;
    end
    // The queue manager names the lists whose need is still met, and the table retries no other
    apply_wakes(h);
    if (done.await_second) begin
      entries[e].await_seen = 1'b1;
      if (!entries[e].expect_move && !poisoned[h]) begin
        $error("entry %0d awaits a second phase without a move", e);
        errors++;
      end
    end
    if (done.complete && !done.track && !had_access
        && entries[e].cmd.src.core != 4'(EngineSlot)) begin
      check_completion_order(e, h);
    end
    if (done.complete) begin
      status_count[done.status]++;
      // Only a failure of memory or of the windows is logged. A completion doomed by an earlier
      // failed write of its handle logs nothing.
      if (done.status == ST_MEM_ERROR && err_valid && !injected[e] && !entries[e].expect_fault
          && err.code != ERR_DENIED) begin
        $error("entry %0d %s logged %s although memory answered it", e,
               entries[e].cmd.opcode.name(), err.code.name());
        errors++;
      end
      if (done.status == ST_MEM_ERROR && !injected[e] && poisoned[h]) quiet_errors++;
      if (entries[e].expect_fault && !injected[e]) begin
        pointer_faults++;
        if (done.status != ST_MEM_ERROR || !done.faulted || done.line_write) begin
          $error("entry %0d: pointer outside the windows completed %s faulted %0d", e,
                 done.status.name(), done.faulted);
          errors++;
        end
      end else if (injected[e] && entries[e].link_read) begin
        // The list is left as it was, and the handle is not faulted
        link_read_errors++;
        if (done.status != ST_MEM_ERROR || done.faulted || done.line_write) begin
          $error("entry %0d: failed link read completed %s faulted %0d line %0d", e,
                 done.status.name(), done.faulted, done.line_write);
          errors++;
        end
        injected[e] = 1'b0;
        entries[e].expect_move = 1'b0;
        if (!poisoned[h]) begin
          ref_list[h].push_front(entries[e].saved_head);
          ref_armed[h] = entries[e].saved_armed;
          list_taken--;
        end
      end else if (injected[e]) begin
        // A write that kept its token writes its line with the fault
        if (done.status != ST_MEM_ERROR || !done.faulted || (done.line_write && !was_holder)) begin
          $error("entry %0d: failed access completed %s faulted %0d", e, done.status.name(),
                 done.faulted);
          errors++;
        end
        check_held_write_fault(e, was_holder, done);
        injected[e] = 1'b0;
      end else if (poisoned[h]) begin
        // Results after an injected error on the same handle are not predicted
      end else if (done.status != entries[e].status
          || (entries[e].check_result0 && done.result0 != entries[e].result0)
          || (entries[e].check_result1 && done.result1 != entries[e].result1)) begin
        $error("entry %0d %s phase %0d: %s r0 %h r1 %h, model %s r0 %h r1 %h", e,
               entries[e].cmd.opcode.name(), entries[e].phase, done.status.name(), done.result0,
               done.result1, entries[e].status.name(), entries[e].result0, entries[e].result1);
        errors++;
      end
      if (done.status == ST_OK && (entries[e].cmd.opcode == OP_POOL_POP
          || entries[e].cmd.opcode == OP_DEQ_PTR) && kind_of[h] != KIND_POINTER
          && !(kind_of[h] == KIND_LIST_POINTER && entries[e].cmd.opcode == OP_DEQ_PTR)) begin
        owned_buffers[h].push_back({16'd0, done.result0[47:0]});
      end
      // A node that left the list, or that an enqueue did not take, is free again
      if (kind_of[h] == KIND_LIST_POINTER && !poisoned[h]) begin
        if (entries[e].cmd.opcode == OP_DEQ_PTR && done.status == ST_OK) begin
          free_nodes.push_back({16'd0, done.result0[47:0]});
        end else if (entries[e].cmd.opcode == OP_ENQ_PTR && done.status != ST_OK
            && entries[e].cmd.operand0[2:0] == 0) begin
          free_nodes.push_back(entries[e].cmd.operand0);
        end
      end
      if (entries[e].link_failed && done.line_write) begin
        $error("entry %0d: a failed link read changed the list", e);
        errors++;
      end
      if (entries[e].phase == PHASE_WAKE && done.status == ST_OK) woken_ok++;
      if (entries[e].expect_move && entries[e].phase != PHASE_SECOND && !poisoned[h]) begin
        $error("entry %0d completed before its second phase", e);
        errors++;
      end
      finish_entry(e);
    end
  endtask

  // A tracked link write, whose entry may be in use again by the time its write fails
  function automatic bit link_write_kind(int h, aln_opcode_e opcode);
    return is_list(h) && opcode inside {OP_ENQ_PTR, OP_ENQ};
  endfunction

  // The only write of an ENQ_PTR or a publishing ENQ on a list is its link write
  function automatic bit link_write(int e);
    return entries[e].valid && is_list(entries[e].handle)
        && ((entries[e].cmd.opcode == OP_ENQ_PTR && entries[e].phase != PHASE_SECOND)
        || (entries[e].cmd.opcode == OP_ENQ && entries[e].phase == PHASE_SECOND));
  endfunction

  // Tracked writes that are out, by tracker slot: the handle (-1 for none) and the cycle of the
  // take. A completion of a core command made at its decision must not leave ahead of a write of
  // its handle that was out then, so it goes through the tracker. Writes taken in the last few
  // cycles are left out, because the decision may have come before their take.
  localparam int unsigned OrderMargin = 3;
  int open_write_handle[TrackEntries];
  longint open_write_taken[TrackEntries];
  int unsigned ordered_checks = 0;

  function automatic void check_completion_order(int e, int h);
    ordered_checks++;
    for (int s = 0; s < TrackEntries; s++) begin
      if (open_write_handle[s] == h && open_write_taken[s] + OrderMargin <= cycle) begin
        $error("entry %0d completed ahead of the tracked write of slot %0d on handle %0d", e, s, h);
        errors++;
        break;
      end
    end
  endfunction

  // A failed write whose entry still holds the token owes its line, which no later decision on
  // the handle can have changed
  bit failed_write[OtEntries];

  function automatic void check_held_write_fault(int e, bit was_holder, aln_done_t done);
    if (!was_holder || !failed_write[e]) return;
    held_write_faults++;
    if (!done.line_write) begin
      $error("entry %0d: failed write that kept its token completed without its line", e);
      errors++;
    end
  endfunction

  // Memory step, then the handles of dropped writes and of failed responses
  task automatic memory_cycle();
    if (qm_req_valid && qm_req_ready && !qm_req.tag[TrackTagBit]) begin
      access_out[int'(aln_ot_idx_t'(qm_req.tag))] = 1'b1;
    end
    u_mem.step();
    // A failed write leaves memory stale at once, so later reads on the handle are unpredicted.
    // A tracked write names its tracker slot, whose result must then leave as MEM_ERROR.
    while (u_mem.dropped_writes.size() > 0) begin
      int tag;
      tag = u_mem.dropped_writes.pop_front();
      if (tag >= (1 << TrackTagBit)) begin
        int id;
        id = slot_id[tag % TrackEntries];
        if (!tracked.exists(id)) begin
          $error("failed tracked write of slot %0d has no waiting result", tag % TrackEntries);
          errors++;
        end else begin
          tracked[id].write_failed = 1'b1;
          poisoned[tracked[id].handle] = 1'b1;
          if (link_write_kind(tracked[id].handle, tracked[id].opcode)) link_write_errors++;
        end
      end else begin
        if (link_write(tag)) link_write_errors++;
        poisoned[entries[tag].handle] = 1'b1;
      end
    end
    // A failed link read leaves the list as it was, so its handle stays predicted
    if (mem_rsp_valid && mem_rsp_ready && mem_rsp.error) begin
      injected[int'(mem_rsp.tag)] = 1'b1;
      failed_write[int'(mem_rsp.tag)] = mem_rsp.write;
      if (!entries[int'(mem_rsp.tag)].link_read || mem_rsp.write) begin
        poisoned[entries[int'(mem_rsp.tag)].handle] = 1'b1;
      end
    end
  endtask

  // Tracker side: hand-over of tracked completions, results that leave, faults and records
  task automatic tracker_cycle();
    if (side_rsp_valid && side_rsp_ready && side_rsp.tag[TrackTagBit]) begin
      open_write_handle[side_rsp.tag % TrackEntries] = -1;
    end
    if (pick_seen) begin
      int id;
      id = int'({track_result.dst, track_result.slot});
      if (!tracked.exists(id)) begin
        $error("tracker result %0d that no completion handed over", id);
        errors++;
      end else begin
        tracked_results++;
        if (tracked[id].write_failed) begin
          tracked_failed++;
          if (track_result.status != ST_MEM_ERROR) begin
            $error("tracked result %0d of a failed write left %s", id, track_result.status.name());
            errors++;
          end
        end else if (track_result.status == ST_MEM_ERROR && tracked[id].status != ST_MEM_ERROR)
        begin
          tracked_doomed++;
          if (!poisoned[tracked[id].handle]) begin
            $error("tracked result %0d left MEM_ERROR with no failed write on handle %0d", id,
                   tracked[id].handle);
            errors++;
          end
        end else if (track_result.status != tracked[id].status
            || (track_result.status != ST_MEM_ERROR
            && (track_result.result0 != tracked[id].result0
            || track_result.result1 != tracked[id].result1))) begin
          $error("tracked result %0d left %s %h %h, handed over %s %h %h", id,
                 track_result.status.name(), track_result.result0, track_result.result1,
                 tracked[id].status.name(), tracked[id].result0, tracked[id].result1);
          errors++;
        end
        tracked.delete(id);
      end
    end
    pick_seen = track_pick;
    if (take_valid) begin
      int e, id;
      e = int'(done.entry);
      id = track_id(e);
      if (tracked.exists(id)) begin
        $error("tracker identifier %0d taken twice", id);
        errors++;
      end
      if (debug_track) $display("%0d take id %0d e %0d %s st %s r0 %h tr %h bare %0d slot %0d dv %0d", cycle, id, e, entry_opcode[e].name(), done.status.name(), done.result0, take_result.result0, take_dep.no_write, watch.take_slot, done_valid);
      tracked[id] = '{handle: entries[e].handle, entry: e, opcode: entry_opcode[e],
                      status: done.status,
                      result0: done.result0, result1: done.result1, write_failed: 1'b0};
      if (take_dep.no_write) begin
        tracked_bare++;
      end else begin
        slot_id[watch.take_slot] = id;
        open_write_handle[watch.take_slot] = entries[e].handle;
        open_write_taken[watch.take_slot] = cycle;
        // A failure planned for the entry's write follows it to the slot's tag
        if (u_mem.fail_tag.exists(e)) begin
          u_mem.fail_tag.delete(e);
          u_mem.fail_tag[(1 << TrackTagBit) | int'(watch.take_slot)] = 1'b1;
        end
      end
    end
    if (track_fault_valid) begin
      for (int h = 0; h < Handles; h++) begin
        if (handle_addr[h] == track_fault_handle) faulted_of[h] = 1'b1;
      end
    end
    if (track_err_valid && track_err.code != ERR_MEM_WRITE) begin
      $error("tracker error record with code %s", track_err.code.name());
      errors++;
    end
    pick_enable <= $urandom_range(0, 3) != 0;
    room_hide <= $urandom_range(0, 99) < room_gap;
  endtask

  // Payload mover and maintenance models
  task automatic mover_cycle();
    move_ready <= $urandom_range(0, 2) != 0;
    if (move_valid && move_ready) begin
      int e;
      e = int'(move.entry);
      if (!entries[e].valid || (!poisoned[entries[e].handle]
          && (!entries[e].expect_move || move != entries[e].move))) begin
        $error("unexpected move for entry %0d: %p, model %p", e, move, entries[e].move);
        errors++;
      end
      if (entries[e].expect_maint && !maint_finished[e]) begin
        $error("move of entry %0d before its invalidate finished", e);
        errors++;
      end
      move_queue.push_back('{move: move, due: cycle + $urandom_range(2, 60)});
    end
    foreach (move_queue[i]) begin
      int e;
      e = int'(move_queue[i].move.entry);
      if (move_queue[i].due <= cycle && entries[e].await_seen) begin
        entries[e].xfer_error = $urandom_range(0, 99) < xfer_err_pct;
        entries[e].xfer_bytes = entries[e].xfer_error ? '0 :
            (move_queue[i].move.xfer_kind == XFER_GRAPH ? 13'($urandom_range(1, 2048)) :
             move_queue[i].move.length);
        second_queue[entries[e].handle].push_back(e);
        move_queue.delete(i);
        break;
      end
    end
    maint_ready <= $urandom_range(0, 1);
    maint_done <= 1'b0;
    if (maint_valid && maint_ready) begin
      int e;
      e = int'(maint.entry);
      if (maint_count != 0 || (!poisoned[entries[e].handle]
          && (!entries[e].expect_maint || maint != entries[e].maint))) begin
        $error("unexpected invalidate %p", maint);
        errors++;
      end
      maint_count = 1;
      maint_entry = e;
      maint_finished[e] = 1'b0;
      maint_due = cycle + $urandom_range(3, 30);
    end else if (maint_count != 0 && cycle >= maint_due) begin
      maint_done <= 1'b1;
      maint_count = 0;
      maint_finished[maint_entry] = 1'b1;
    end
  endtask

  always @(posedge clk_i) begin
    if (wm_valid) begin
      int h;
      h = -1;
      for (int i = 0; i < Handles; i++) if (handle_addr[i] == wm_handle) h = i;
      if (h < 0 || wm_core != 4'(h)) begin
        $error("watermark event for %h core %0d", wm_handle, wm_core);
        errors++;
      end else begin
        wm_seen[h]++;
      end
    end
    if (err_valid && err.code == ERR_NONE) begin
      $error("error record without a code");
      errors++;
    end
  end

  // Final memory image against the model
  task automatic check_memory();
    for (int h = 0; h < Handles; h++) begin
      if (poisoned[h] || faulted_of[h] || kind_of[h] == KIND_BAD) continue;
      check_line(h);
      for (int i = 0; i < int'(ref_top[h]); i++) begin
        if (mem_read(pool_base[h][35:0] + 36'(i) * 8) != ref_pool[h][i]) begin
          $error("handle %0d pool[%0d] %h, model %h", h, i,
                 mem_read(pool_base[h][35:0] + 36'(i) * 8), ref_pool[h][i]);
          errors++;
        end
      end
      if (is_list(h)) begin
        // Each link word names the element after it
        for (int i = 0; i + 1 < ref_list[h].size(); i++) begin
          if (mem_read(ref_list[h][i][35:0]) != ref_list[h][i+1]) begin
            $error("handle %0d element %0d link %h, model %h", h, i,
                   mem_read(ref_list[h][i][35:0]), ref_list[h][i+1]);
            errors++;
          end
        end
      end else if (kind_of[h] != KIND_POOL) begin
        for (int unsigned i = ref_head[h]; i != ref_tail[h]; i++) begin
          int slot;
          slot = int'(i % ring_capacity(h));
          if (mem_read(ring_base[h][35:0] + 36'(slot) * 8) != ref_ring[h][slot]) begin
            $error("handle %0d slot %0d differs", h, slot);
            errors++;
          end
        end
      end
      if (u_mem.error_percent == 0 && wm_seen[h] != wm_expected[h]) begin
        $error("handle %0d: %0d watermark events, model %0d", h, wm_seen[h], wm_expected[h]);
        errors++;
      end
    end
  endtask

  initial begin
    void'($value$plusargs("ops=%d", ops_total));
    void'($value$plusargs("xfer_err=%d", xfer_err_pct));
    void'($value$plusargs("loop_delay=%d", loop_delay));
    void'($value$plusargs("hot=%d", hot_only));
    void'($value$plusargs("denied=%d", denied_mode));
    void'($value$plusargs("list=%d", list_mode));
    void'($value$plusargs("link_err=%d", link_err_pct));
    void'($value$plusargs("wait=%d", wait_mode));
    void'($value$plusargs("room_gap=%d", room_gap));
    void'($value$plusargs("refill=%d", refill_pct));
    debug_track = $test$plusargs("debug_track");

    // Reset falls at time zero, so that a queue manager started from random values sees its edge
    rst_ni = 1'b1;
    #0 rst_ni = 1'b0;
    setup_windows();
    exec_valid = 1'b0;
    exec = '0;
    pick_enable = 1'b0;
    room_hide = 1'b0;
    track_exec = '0;
    move_ready = 1'b0;
    maint_ready = 1'b0;
    maint_done = 1'b0;
    rst_ni = 1'b0;

    setup_handle(0, KIND_PAYLOAD, 2, 6, 8, 2, 5, 2);
    setup_handle(1, KIND_POINTER, hot_only != 0 ? 12 : 3, 3, 8, 1, 3, 5);
    setup_handle(2, KIND_POOL, 0, 4, 6, 2, 4, 0);
    setup_handle(3, KIND_PAYLOAD, 4, 12, 16, 3, 10, 6);
    setup_handle(BadHandle, KIND_BAD, 2, 2, 4, 0, 0, 0);
    setup_handle(ListPayloadHandle, KIND_LIST_PAYLOAD, 0, 6, 8, 2, 5, 2);
    setup_handle(ListPointerHandle, KIND_LIST_POINTER, 0, 3, 8, 1, 3, 3);
    for (int i = 0; i < ListNodes; i++) begin
      free_nodes.push_back(64'(global_addr(36'h1c0000 + 36'(i) * 36'h40)));
    end
    for (int h = 0; h < Handles; h++) begin
      for (int list = 0; list < 5; list++) need_source[h][list] = -1;
      token_holder[h] = -1;
      ready_at[h] = 0;
      faulted_of[h] = 1'b0;
      poisoned[h] = 1'b0;
      wm_expected[h] = 0;
      wm_seen[h] = 0;
    end
    for (int s = 0; s < TrackEntries; s++) begin
      open_write_handle[s] = -1;
    end
    for (int e = 0; e < OtEntries; e++) begin
      free_entries.push_back(e);
      injected[e] = 1'b0;
      entries[e].valid = 1'b0;
    end

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    while (ops_done < ops_total) begin
      @(posedge clk_i);
      cycle++;
      if (exec_valid && exec_ready) dispatch_taken();
      tracker_cycle();
      if (done_valid) handle_done();
      memory_cycle();
      mover_cycle();
      expire_waiters();
      if (!exec_valid || exec_ready) drive_dispatch();
      drive_holders();
      if (cycle > Watchdog) begin
        $fatal(1, "watchdog: %0d of %0d operations done", ops_done, ops_total);
      end
    end
    exec_valid <= 1'b0;
    for (int i = 0; i < 1000 && tracked.size() > 0; i++) begin
      @(posedge clk_i);
      cycle++;
      tracker_cycle();
      memory_cycle();
    end
    if (tracked.size() != 0) begin
      $error("%0d tracked results never left", tracked.size());
      errors++;
    end
    repeat (200) @(posedge clk_i);
    check_memory();
    $display("tracked results %0d, of a failed write %0d, behind a failed write %0d, without a write %0d",
             tracked_results, tracked_failed, tracked_doomed, tracked_bare);
    $display("cycles in which a met waiter waited for the wake held by an access %0d",
             held_wake_waits);
    $display("MEM_ERROR completions behind a failed write, without a failure of their own %0d",
             quiet_errors);
    $display("failed writes that kept the token %0d", held_write_faults);
    $display("core completions at their decision checked against the tracked writes %0d",
             ordered_checks);

    $display("operations %0d, OK %0d, EMPTY %0d, FULL %0d, BAD_DESC %0d, BAD_OP %0d, MEM_ERROR %0d",
             ops_done, status_count[ST_OK], status_count[ST_EMPTY], status_count[ST_FULL],
             status_count[ST_BAD_DESC], status_count[ST_BAD_OP], status_count[ST_MEM_ERROR]);
    $display("DENIED %0d, buffers outside the windows %0d, woken %0d of which OK %0d, timed out %0d",
             status_count[ST_DENIED], pointer_faults, woken_total, woken_ok, expired);
    $display("enqueues that found the pool top cache valid %0d", cache_hits);
    if (list_mode != 0) begin
      $display("list elements published %0d, taken %0d, link reads %0d, failed link reads %0d",
               list_published, list_taken, link_reads, link_read_errors);
      $display("failed link writes %0d", link_write_errors);
      if (list_published == 0 || list_taken == 0 || link_reads == 0) begin
        $error("list queues were not exercised");
        errors++;
      end
      if (link_err_pct != 0 && (link_read_errors == 0 || link_write_errors == 0)) begin
        $error("no link read or no link write failed");
        errors++;
      end
    end
    if (refill_pct != 0) begin
      $display("failed enqueues whose pool was full again %0d on rings, %0d on lists",
               failed_full_enqs, failed_full_list_enqs);
      if (failed_full_enqs == 0 || (list_mode != 0 && failed_full_list_enqs == 0)) begin
        $error("no failed enqueue found its pool full");
        errors++;
      end
    end
    if (wait_mode != 0 && woken_ok == 0) begin
      $error("no parked operation was woken and completed");
      errors++;
    end
    if (denied_mode == 1 && status_count[ST_DENIED] == 0) begin
      $error("no operation was denied");
      errors++;
    end
    if (denied_mode == 2 && pointer_faults == 0) begin
      $error("no buffer read from memory failed the windows");
      errors++;
    end
    if (hot_gaps > 0) begin
      $display("hot handle: %0d dependent ENQ_PTR dispatches, mean gap %.2f cycles, max %0d",
               hot_gaps + 1, real'(hot_gap_sum) / hot_gaps, hot_gap_max);
      if (hot_only != 0 && real'(hot_gap_sum) / hot_gaps > hot_target) begin
        $error("hot queue enqueues every %.2f cycles, target %.1f",
               real'(hot_gap_sum) / hot_gaps, hot_target);
        errors++;
      end
    end
    errors += u_mem.errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
