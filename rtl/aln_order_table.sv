// Ordering table: operations in flight, per-handle token, second phases and completions
//
// Every admitted command takes an entry. A same-handle matrix and an age matrix, written as the
// entry joins, decide which entry of a handle may take its token (a ready second phase, then a woken
// waiter, then the oldest first phase), and the scheduler dispatches one of them per cycle. Wait
// lists live in aln_order_wait. Completed entries stay allocated until aln_order_result queues their
// result, so the result queue never overflows.
module aln_order_table
  import aln_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic             [ Domains-1:0][QuotaWidth-1:0] quota_i,
    input  logic                                            alloc_valid_i,
    input  aln_cmd_t                                        alloc_i,
    output logic                                            alloc_ready_o,
    output logic                                            free_valid_o,
    output aln_domain_t                                     free_domain_o,
    output logic                                            free_engine_o,
    output logic                                            free_tracked_o,
    output logic                                            free_take_o,
    output logic                                            vacate_o,
    output logic                                            vacate_take_o,
    output aln_domain_t                                     vacate_domain_o,
    output logic                                            park_valid_o,
    output logic                                            park_first_o,
    output aln_domain_t                                     park_domain_o,
    output logic                                            unpark_valid_o,
    output aln_domain_t                                     unpark_domain_o,
    output aln_dom_occ_t                                    occupancy_o,
    output logic                                            disp_valid_o,
    output aln_op_t                                         disp_o,
    input  logic                                            disp_ready_i,
    output logic                                            idle_valid_o,
    output aln_gaddr_t                                      idle_handle_o,
    input  logic             [MissRegs-1:0]                 hold_valid_i,
    input  logic             [MissRegs-1:0][DcSetWidth-1:0] hold_set_i,
    input  logic                                            atomic_done_valid_i,
    input  aln_done_t                                       atomic_done_i,
    input  logic                                            queue_done_valid_i,
    input  aln_done_t                                       queue_done_i,
    input  logic                                            graph_done_valid_i,
    input  aln_done_t                                       graph_done_i,
    input  logic                                            maint_done_valid_i,
    input  aln_done_t                                       maint_done_i,
    input  logic                                            desc_done_valid_i,
    input  aln_done_t                                       desc_done_i,
    input  logic                                            move_done_valid_i,
    input  aln_move_done_t                                  move_done_i,
    output logic                                            result_valid_o,
    output aln_result_t                                     result_o,
    input  logic                                            result_ready_i,
    output logic                                            track_room_o,
    input  aln_gaddr_t                                      watch_handle_i,
    output aln_track_watch_t                                watch_o,
    input  aln_track_dep_t                                  take_dep_i,
    input  aln_entry_deps_t                                 entry_deps_i,
    input  logic                                            queue_req_valid_i,
    input  aln_mem_req_t                                    queue_req_i,
    output logic                                            queue_req_ready_o,
    output logic                                            mem_req_valid_o,
    output aln_mem_req_t                                    mem_req_o,
    input  logic                                            mem_req_ready_i,
    input  logic                                            mem_rsp_valid_i,
    input  aln_mem_rsp_t                                    mem_rsp_i,
    output logic                                            mem_rsp_ready_o,
    output logic                                            queue_rsp_valid_o,
    output aln_mem_rsp_t                                    queue_rsp_o,
    input  logic                                            queue_rsp_ready_i,
    output logic                                            fault_valid_o,
    output aln_gaddr_t                                      fault_handle_o,
    output logic                                            err_valid_o,
    output aln_err_t                                        err_o
);

  `include "aln_assert.svh"

  localparam int unsigned Entries = OtEntries;
  localparam int unsigned DoneSources = 5;
  localparam int unsigned ResultRams = 3;

  typedef enum logic [3:0] {
    EntFree     = 4'd0,
    EntJoin     = 4'd1,
    EntHeld     = 4'd2,
    EntChain    = 4'd3,
    EntExec     = 4'd4,
    EntFlight   = 4'd5,
    EntAwait    = 4'd6,
    EntSecond   = 4'd7,
    EntParkReq  = 4'd8,
    EntParked   = 4'd9,
    EntWoken    = 4'd10,
    EntComplete = 4'd11,
    EntRefused  = 4'd12
  } ent_state_e;


  typedef logic [Entries-1:0] vec_t;

  function automatic logic [WaitLists-1:0] held_wake_of(aln_opcode_e opcode);
    unique case (opcode)
      OP_DEQ, OP_DEQ_PTR:                 return WaitLists'(1) << WAIT_ENQ;
      OP_ENQ, OP_POOL_POP, OP_GRAPH_RECV: return WaitLists'(1) << WAIT_POOL_PUSH;
      default:                            return '0;
    endcase
  endfunction

  // Entry state
  ent_state_e [Entries-1:0] state_d, state_q;
  aln_gaddr_t [Entries-1:0] handle_q;
  logic [Entries-1:0][DcSetWidth-1:0] set_q;
  aln_domain_t [Entries-1:0] domain_q;
  aln_core_id_t [Entries-1:0] src_q;
  logic [Entries-1:0][SlotWidth-1:0] slot_q;
  aln_opcode_e [Entries-1:0] opcode_q;
  logic [Entries-1:0][WaitLists-1:0] held_wake_q;
  aln_phase_e [Entries-1:0] phase_d, phase_q;
  logic [Entries-1:0] xfer_seen_d, xfer_seen_q;
  logic [Entries-1:0] xfer_error_d, xfer_error_q;
  logic [Entries-1:0][XferLenWidth-1:0] xfer_bytes_d, xfer_bytes_q;
  aln_status_e [Entries-1:0] status_d, status_q;
  aln_res_source_e [Entries-1:0] res_src_d, res_src_q;
  logic [Entries-1:0] from_park_d, from_park_q;
  aln_wait_e [Entries-1:0] list_d, list_q;
  logic [Entries-1:0][7:0] bound_d, bound_q;

  // State classes
  vec_t is_free, is_held, is_chain, is_exec, is_flight, is_await, is_second;
  vec_t is_park_req, is_parked, is_woken, is_complete, is_refused;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      is_free[i]     = (state_q[i] == EntFree);
      is_held[i]     = (state_q[i] == EntHeld);
      is_chain[i]    = (state_q[i] == EntChain);
      is_exec[i]     = (state_q[i] == EntExec);
      is_flight[i]   = (state_q[i] == EntFlight);
      is_await[i]    = (state_q[i] == EntAwait);
      is_second[i]   = (state_q[i] == EntSecond);
      is_park_req[i] = (state_q[i] == EntParkReq);
      is_parked[i]   = (state_q[i] == EntParked);
      is_woken[i]    = (state_q[i] == EntWoken);
      is_complete[i] = (state_q[i] == EntComplete);
      is_refused[i]  = (state_q[i] == EntRefused);
    end
  end

  // Allocation and join
  logic alloc, write_valid;
  aln_ot_idx_t free_idx, write_idx;
  vec_t alloc_onehot;
  vec_t [Entries-1:0] same_q, older_col;

  aln_order_join #(
      .Entries(Entries)
  ) u_join (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_ready_o (alloc_ready_o),
      .free_i        (is_free),
      .handle_i      (handle_q),
      .alloc_o       (alloc),
      .alloc_idx_o   (free_idx),
      .alloc_onehot_o(alloc_onehot),
      .write_valid_o (write_valid),
      .write_idx_o   (write_idx),
      .same_o        (same_q),
      .older_col_o   (older_col)
  );

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      handle_q[free_idx]    <= alloc_i.handle;
      set_q[free_idx]       <= dc_set_of(alloc_i.handle);
      domain_q[free_idx]    <= alloc_i.domain;
      src_q[free_idx]       <= alloc_i.src;
      slot_q[free_idx]      <= alloc_i.slot;
      opcode_q[free_idx]    <= alloc_i.opcode;
      held_wake_q[free_idx] <= held_wake_of(alloc_i.opcode);
    end
  end

  // Token eligibility and dispatch
  vec_t wake_flag, strict, token_release;
  logic pick, fire;
  aln_ot_idx_t pick_idx, fire_idx;
  aln_phase_e pick_phase;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      strict[i] = (opcode_q[i] == OP_ENQ_PTR) || (opcode_q[i] == OP_DESC_INVALIDATE);
    end
  end

  // Holds of the cache, the tracker and the graph unit
  vec_t held_by_cache, track_hold, graph_entry, graph_block;
  logic alloc_held, hold_hit;
  aln_gaddr_t hold_probe_handle;

  aln_order_hold #(
      .Entries(Entries)
  ) u_hold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hold_valid_i  (hold_valid_i),
      .hold_set_i    (hold_set_i),
      .opcode_i      (opcode_q),
      .handle_i      (handle_q),
      .set_i         (set_q),
      .free_i        (is_free),
      .chain_i       (is_chain),
      .exec_i        (is_exec),
      .flight_i      (is_flight),
      .parked_i      (is_parked),
      .complete_i    (is_complete),
      .same_i        (same_q),
      .older_col_i   (older_col),
      .alloc_i       (alloc),
      .alloc_idx_i   (free_idx),
      .alloc_set_i   (dc_set_of(alloc_i.handle)),
      .alloc_opcode_i(alloc_i.opcode),
      .pick_i        (pick),
      .pick_idx_i    (pick_idx),
      .cache_held_o  (held_by_cache),
      .alloc_held_o  (alloc_held),
      .track_hold_o  (track_hold),
      .probe_handle_o(hold_probe_handle),
      .probe_hit_i   (hold_hit),
      .graph_entry_o (graph_entry),
      .graph_block_o (graph_block)
  );

  // Lists that a queue manager access out after an early release may wake with its response,
  // decoded at allocation to keep the opcode out of the eligibility path
  logic [Entries-1:0][WaitLists-1:0] flight_wake;
  vec_t wake_arrive_q;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      flight_wake[i] = is_flight[i] ? held_wake_q[i] : '0;
    end
  end

  aln_order_sched #(
      .Entries(Entries)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .same_i        (same_q),
      .older_col_i   (older_col),
      .chain_i       (is_chain),
      .exec_i        (is_exec),
      .flight_wake_i (flight_wake),
      .wait_list_i   (list_q),
      .await_i       (is_await),
      .second_i      (is_second),
      .woken_i       (is_woken),
      .wake_pending_i((is_parked | is_park_req) & wake_flag),
      .wake_arrive_i (wake_arrive_q),
      .waiting_i     (is_parked | is_park_req | is_woken),
      .release_i     (token_release),
      .strict_i      (strict),
      .hold_i        (track_hold),
      .block_i       (graph_block),
      .no_standby_i  (graph_entry),
      .xfer_error_i  (xfer_error_q),
      .xfer_bytes_i  (xfer_bytes_q),
      .alloc_i       (alloc),
      .alloc_idx_i   (free_idx),
      .alloc_cmd_i   (alloc_i),
      .pick_o        (pick),
      .pick_idx_o    (pick_idx),
      .pick_phase_o  (pick_phase),
      .fire_o        (fire),
      .fire_idx_o    (fire_idx),
      .disp_valid_o  (disp_valid_o),
      .disp_o        (disp_o),
      .disp_ready_i  (disp_ready_i)
  );

  // Done inputs
  logic [DoneSources-1:0] done_valid;
  aln_done_t [DoneSources-1:0] done;

  assign done_valid = {
    desc_done_valid_i,
    maint_done_valid_i,
    graph_done_valid_i,
    queue_done_valid_i,
    atomic_done_valid_i
  };
  assign done = {desc_done_i, maint_done_i, graph_done_i, queue_done_i, atomic_done_i};

  function automatic aln_res_source_e res_source_of(int source);
    unique case (source)
      0: return RES_ATOMIC;
      1: return RES_QUEUE;
      2: return RES_GRAPH;
      default: return RES_NONE;
    endcase
  endfunction

  // A done counts only in a state that can produce it. Others are dropped, and an assertion flags them.
  // The atomic sequencer and the queue manager name in their wakes the lists whose need is met
  // after a woken operation. A woken operation that another source ends has taken nothing, so it
  // hands its wake on to the next head of its list.
  logic [DoneSources-1:0] done_ok, done_wake_recheck;
  logic [ResultRams-1:0] done_complete;

  always_comb begin
    for (int s = 0; s < DoneSources; s++) begin
      ent_state_e st;
      st = state_q[done[s].entry];
      done_ok[s] = done_valid[s] && (st == EntExec || st == EntFlight || st == EntAwait);
      done_wake_recheck[s] = done_ok[s] && (s >= 2) && (st == EntExec) && !done[s].park
                             && (phase_q[done[s].entry] == PHASE_WAKE);
    end
  end

  // Handles that a done wakes in this cycle, registered for the scheduler's pick
  vec_t wake_arrive_d;

  always_comb begin
    wake_arrive_d = '0;
    for (int s = 0; s < DoneSources; s++) begin
      if (done_ok[s] && (done[s].wake != '0 || done_wake_recheck[s])) begin
        wake_arrive_d = wake_arrive_d | same_q[done[s].entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_arrive_q <= '0;
    end else begin
      wake_arrive_q <= wake_arrive_d;
    end
  end

  always_comb begin
    for (int r = 0; r < ResultRams; r++) begin
      done_complete[r] = done_ok[r] && done[r].complete && !done[r].track;
    end
  end

  // Operations that leave for the completion tracker. Only the queue manager hands them over.
  logic track_take;
  aln_ot_idx_t track_entry;
  aln_result_t track_result;

  assign track_take  = done_ok[1] && done[1].complete && done[1].track;
  assign track_entry = done[1].entry;

  // DEQs in their second phase have pushed their element, whatever status they end with
  vec_t pushed;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      pushed[i] = opcode_q[i] == OP_DEQ && phase_q[i] == PHASE_SECOND;
    end
  end

  always_comb begin
    track_result         = '0;
    track_result.pushed  = pushed[track_entry];
    track_result.dst     = src_q[track_entry];
    track_result.slot    = slot_q[track_entry];
    track_result.opcode  = opcode_q[track_entry];
    track_result.status  = done[1].status;
    track_result.result0 = done[1].result0;
    track_result.result1 = done[1].result1;
  end

  // Token holders that pass the token on in this cycle and stay out of the second phase and wait
  // paths. Only the atomic sequencer and the queue manager count. Their new line is in a forwarding
  // entry from the next cycle, a cycle before the successor's tag lookup, while the other sources
  // change no line or change the cache's own state.
  always_comb begin
    token_release = '0;
    for (int s = 0; s < 2; s++) begin
      if (done_ok[s] && !done[s].park && !done[s].await_second
          && (done[s].release_token || done[s].complete)) begin
        token_release[done[s].entry] = 1'b1;
      end
    end
  end

  // Wait lists, wakes and timeouts
  logic park_commit, park_accept, park_cancel;
  aln_ot_idx_t park_idx;
  logic engine_valid;
  aln_ot_idx_t engine_idx;
  aln_status_e engine_status;
  logic engine_wake;
  vec_t cancel_req;

  // Invalidated handles for the tracker
  logic track_drop_q;
  aln_gaddr_t track_drop_handle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_drop_q        <= 1'b0;
      track_drop_handle_q <= '0;
    end else begin
      track_drop_q <= done_ok[4] && done[4].complete
          && (opcode_q[done[4].entry] == OP_DESC_INVALIDATE);
      track_drop_handle_q <= handle_q[done[4].entry];
    end
  end

  always_comb begin
    cancel_req = '0;
    if (done_ok[4] && done[4].complete && (opcode_q[done[4].entry] == OP_DESC_INVALIDATE)) begin
      cancel_req = same_q[done[4].entry];
    end
  end

  aln_order_wait #(
      .Entries(Entries),
      .Sources(DoneSources)
  ) u_wait (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .handle_i       (handle_q),
      .domain_i       (domain_q),
      .src_i          (src_q),
      .quota_i        (quota_i),
      .same_i         (same_q),
      .older_col_i    (older_col),
      .parked_i       (is_parked),
      .park_req_i     (is_park_req),
      .woken_i        (is_woken),
      .alloc_i        (alloc_onehot),
      .alloc_budget_i (alloc_i.wait_budget),
      .list_i         (list_q),
      .bound_i        (bound_q),
      .done_valid_i   (done_ok),
      .done_i         (done),
      .recheck_i      (done_wake_recheck),
      .cancel_i       (cancel_req),
      .park_commit_o  (park_commit),
      .park_accept_o  (park_accept),
      .park_cancel_o  (park_cancel),
      .park_idx_o     (park_idx),
      .engine_valid_o (engine_valid),
      .engine_idx_o   (engine_idx),
      .engine_wake_o  (engine_wake),
      .engine_status_o(engine_status),
      .wake_flag_o    (wake_flag)
  );

  // Token holder of a handle whose tracked write failed, for the linger of the failed slot
  aln_gaddr_t mark_handle;
  vec_t mark_holders;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      mark_holders[i] = is_exec[i] && handle_q[i] == mark_handle;
    end
  end

  // Completions, the tracker and the result queue
  logic complete_pick, track_pick, track_probe_hit;
  aln_ot_idx_t complete_idx;
  aln_domain_t track_ready_domain;
  aln_gaddr_t track_ready_handle, idle_handle_q;
  logic [TrackIdxWidth:0] track_busy_count;
  aln_order_result #(
      .Entries   (Entries),
      .ResultRams(ResultRams)
  ) u_result (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .complete_i        (is_complete),
      .hold_i            (park_commit),
      .src_i             (src_q),
      .slot_i            (slot_q),
      .opcode_i          (opcode_q),
      .status_i          (status_q),
      .pushed_i          (pushed),
      .res_src_i         (res_src_q),
      .done_write_i      (done_complete),
      .done_i            (done[ResultRams-1:0]),
      .complete_pick_o   (complete_pick),
      .complete_idx_o    (complete_idx),
      .take_valid_i      (track_take),
      .take_result_i     (track_result),
      .take_domain_i     (domain_q[track_entry]),
      .take_handle_i     (handle_q[track_entry]),
      .track_room_o      (track_room_o),
      .watch_handle_i    (watch_handle_i),
      .watch_o           (watch_o),
      .take_dep_i        (take_dep_i),
      .drop_valid_i      (track_drop_q),
      .drop_handle_i     (track_drop_handle_q),
      .hold_handle_i     (hold_probe_handle),
      .hold_hit_o        (hold_hit),
      .track_pick_o      (track_pick),
      .track_domain_o    (track_ready_domain),
      .track_handle_o    (track_ready_handle),
      .track_busy_count_o(track_busy_count),
      .probe_handle_i    (idle_handle_q),
      .probe_hit_o       (track_probe_hit),
      .exec_i            (is_exec),
      .mark_handle_o     (mark_handle),
      .mark_holders_i    (mark_holders),
      .queue_req_valid_i (queue_req_valid_i),
      .queue_req_i       (queue_req_i),
      .queue_req_ready_o (queue_req_ready_o),
      .mem_req_valid_o   (mem_req_valid_o),
      .mem_req_o         (mem_req_o),
      .mem_req_ready_i   (mem_req_ready_i),
      .mem_rsp_valid_i   (mem_rsp_valid_i),
      .mem_rsp_i         (mem_rsp_i),
      .mem_rsp_ready_o   (mem_rsp_ready_o),
      .queue_rsp_valid_o (queue_rsp_valid_o),
      .queue_rsp_o       (queue_rsp_o),
      .queue_rsp_ready_i (queue_rsp_ready_i),
      .fault_valid_o     (fault_valid_o),
      .fault_handle_o    (fault_handle_o),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o),
      .result_valid_o    (result_valid_o),
      .result_o          (result_o),
      .result_ready_i    (result_ready_i)
  );

  // Events toward admission, the counters and the descriptor cache
  aln_order_events #(
      .Entries(Entries)
  ) u_events (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .handle_i       (handle_q),
      .domain_i       (domain_q),
      .src_i          (src_q),
      .opcode_i       (opcode_q),
      .live_i         (~(is_free | is_parked | is_held)),
      .from_park_i    (from_park_q),
      .alloc_i        (alloc),
      .alloc_domain_i (alloc_i.domain),
      .alloc_handle_i (alloc_i.handle),
      .alloc_held_i   (alloc_held),
      .complete_pick_i(complete_pick),
      .complete_idx_i (complete_idx),
      .handover_i     (track_take),
      .handover_idx_i (track_entry),
      .track_pick_i   (track_pick),
      .track_domain_i (track_ready_domain),
      .track_handle_i (track_ready_handle),
      .park_commit_i  (park_commit),
      .park_accept_i  (park_accept),
      .park_idx_i     (park_idx),
      .park_again_i   (phase_q[park_idx] == PHASE_WAKE),
      .unpark_i       (engine_valid),
      .unpark_idx_i   (engine_idx),
      .probe_handle_o (idle_handle_q),
      .probe_hit_i    (track_probe_hit),
      .free_valid_o   (free_valid_o),
      .free_domain_o  (free_domain_o),
      .free_engine_o  (free_engine_o),
      .free_tracked_o (free_tracked_o),
      .free_take_o    (free_take_o),
      .vacate_o       (vacate_o),
      .vacate_take_o  (vacate_take_o),
      .vacate_domain_o(vacate_domain_o),
      .park_valid_o   (park_valid_o),
      .park_first_o   (park_first_o),
      .park_domain_o  (park_domain_o),
      .unpark_valid_o (unpark_valid_o),
      .unpark_domain_o(unpark_domain_o),
      .occupancy_o    (occupancy_o),
      .idle_valid_o   (idle_valid_o),
      .idle_handle_o  (idle_handle_o)
  );

  // Writes of its handle that the queue manager saw still out at a park decision, and whether one
  // of them failed. Only queue operations have such a record.
  vec_t queue_entry, park_open, park_doomed;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      queue_entry[i] = unit_of(opcode_q[i]) == UNIT_QUEUE;
    end
  end

  assign park_open   = entry_deps_i.open & queue_entry;
  assign park_doomed = entry_deps_i.doomed & queue_entry;

  // Entry state update
  always_comb begin
    state_d      = state_q;
    phase_d      = phase_q;
    xfer_seen_d  = xfer_seen_q;
    xfer_error_d = xfer_error_q;
    xfer_bytes_d = xfer_bytes_q;
    status_d     = status_q;
    res_src_d    = res_src_q;
    from_park_d  = from_park_q;
    list_d       = list_q;
    bound_d      = bound_q;

    // join and hold
    for (int i = 0; i < Entries; i++) begin
      if (is_held[i] && !held_by_cache[i]) begin
        state_d[i] = EntChain;
      end
    end
    if (write_valid) begin
      state_d[write_idx] = held_by_cache[write_idx] ? EntHeld : EntChain;
    end

    // transfers finishing
    if (move_done_valid_i) begin
      if (is_await[move_done_i.entry]) begin
        state_d[move_done_i.entry] = EntSecond;
      end
      xfer_seen_d[move_done_i.entry]  = 1'b1;
      xfer_error_d[move_done_i.entry] = move_done_i.error;
      xfer_bytes_d[move_done_i.entry] = move_done_i.bytes;
    end

    // A refused park or a waiter that leaves without a wake was decided behind the writes in its
    // record. Its result waits here until they are answered, and is MEM_ERROR when one failed,
    // whatever the reason for the refusal. No done names such an entry, so this goes ahead of the
    // dones to keep it off their path.
    for (int i = 0; i < Entries; i++) begin
      if (is_refused[i] && !park_open[i]) begin
        state_d[i] = EntComplete;
        if (park_doomed[i]) begin
          status_d[i] = ST_MEM_ERROR;
        end
      end
    end

    // dones, the lowest source first when two name one entry
    for (int s = DoneSources - 1; s >= 0; s--) begin
      if (done_ok[s]) begin
        if (done[s].complete && done[s].track) begin
          state_d[done[s].entry]     = EntFree;
          from_park_d[done[s].entry] = 1'b0;
        end else if (done[s].complete) begin
          state_d[done[s].entry]     = EntComplete;
          status_d[done[s].entry]    = done[s].status;
          res_src_d[done[s].entry]   = res_source_of(s);
          from_park_d[done[s].entry] = 1'b0;
        end else if (done[s].park && !is_await[done[s].entry]) begin
          state_d[done[s].entry]  = EntParkReq;
          list_d[done[s].entry]   = done[s].wait_list;
          bound_d[done[s].entry]  = done[s].result1[7:0];
          status_d[done[s].entry] = done[s].status;
        end else if (done[s].await_second && !is_await[done[s].entry]) begin
          state_d[done[s].entry] = (xfer_seen_q[done[s].entry]
                                    || (move_done_valid_i && move_done_i.entry == done[s].entry))
                                   ? EntSecond : EntAwait;
        end else if (done[s].release_token && is_exec[done[s].entry]) begin
          state_d[done[s].entry] = EntFlight;
        end
      end
    end

    // wait engine
    if (park_commit) begin
      if (park_accept) begin
        state_d[park_idx] = EntParked;
      end else begin
        state_d[park_idx]   = park_open[park_idx] ? EntRefused : EntComplete;
        res_src_d[park_idx] = RES_NONE;
        if (park_doomed[park_idx]) begin
          status_d[park_idx] = ST_MEM_ERROR;
        end else if (park_cancel) begin
          status_d[park_idx] = ST_CANCELLED;
        end
        from_park_d[park_idx] = 1'b0;
      end
    end
    if (engine_valid) begin
      if (engine_wake) begin
        state_d[engine_idx] = EntWoken;
      end else begin
        state_d[engine_idx]     = park_open[engine_idx] ? EntRefused : EntComplete;
        status_d[engine_idx]    = park_doomed[engine_idx] ? ST_MEM_ERROR : engine_status;
        res_src_d[engine_idx]   = RES_NONE;
        from_park_d[engine_idx] = 1'b1;
      end
    end

    // dispatch and completion
    if (pick) begin
      state_d[pick_idx]     = EntExec;
      phase_d[pick_idx]     = pick_phase;
      xfer_seen_d[pick_idx] = 1'b0;
    end
    if (fire) begin
      state_d[fire_idx]     = EntExec;
      phase_d[fire_idx]     = PHASE_FIRST;
      xfer_seen_d[fire_idx] = 1'b0;
    end
    if (complete_pick) begin
      state_d[complete_idx] = EntFree;
    end
    if (alloc) begin
      state_d[free_idx]     = EntJoin;
      xfer_seen_d[free_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {Entries{EntFree}};
      phase_q      <= '0;
      xfer_seen_q  <= '0;
      xfer_error_q <= '0;
      xfer_bytes_q <= '0;
      status_q     <= '0;
      res_src_q    <= '0;
      from_park_q  <= '0;
      list_q       <= '0;
      bound_q      <= '0;
    end else begin
      state_q      <= state_d;
      phase_q      <= phase_d;
      xfer_seen_q  <= xfer_seen_d;
      xfer_error_q <= xfer_error_d;
      xfer_bytes_q <= xfer_bytes_d;
      status_q     <= status_d;
      res_src_q    <= res_src_d;
      from_park_q  <= from_park_d;
      list_q       <= list_d;
      bound_q      <= bound_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic token_clash;
  int unsigned occupancy_sum;

  always_comb begin
    occupancy_sum = 0;
    for (int d = 0; d < Domains; d++) begin
      occupancy_sum += 32'(occupancy_o[d]);
    end
  end

  always_comb begin
    token_clash = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      for (int j = i + 1; j < Entries; j++) begin
        token_clash |= is_exec[i] && is_exec[j] && (handle_q[i] == handle_q[j]);
      end
    end
  end

  // Arrival order of first phases, kept apart from the matrices it checks
  logic [31:0] arrivals_q;
  logic [Entries-1:0][31:0] arrival_q;
  vec_t first_sent_q;
  logic order_break;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrivals_q   <= '0;
      arrival_q    <= '0;
      first_sent_q <= '0;
    end else begin
      if (pick && pick_phase == PHASE_FIRST) begin
        first_sent_q[pick_idx] <= 1'b1;
      end
      if (fire) begin
        first_sent_q[fire_idx] <= 1'b1;
      end
      if (alloc) begin
        arrivals_q             <= arrivals_q + 1'b1;
        arrival_q[free_idx]    <= arrivals_q;
        first_sent_q[free_idx] <= 1'b0;
      end
    end
  end

  always_comb begin
    order_break = 1'b0;
    for (int j = 0; j < Entries; j++) begin
      order_break |= pick && pick_phase == PHASE_FIRST && unit_of(
          opcode_q[pick_idx]
      ) != UNIT_DESC && !is_free[j] && !first_sent_q[j] && aln_ot_idx_t'(j) != pick_idx &&
          handle_q[j] == handle_q[pick_idx] && arrival_q[j] < arrival_q[pick_idx];
      order_break |= fire && unit_of(
          opcode_q[fire_idx]
      ) != UNIT_DESC && !is_free[j] && !first_sent_q[j] && aln_ot_idx_t'(j) != fire_idx &&
          handle_q[j] == handle_q[fire_idx] && arrival_q[j] < arrival_q[fire_idx];
    end
  end

  logic move_target_live;

  assign move_target_live = is_exec[move_done_i.entry] || is_flight[move_done_i.entry]
                            || is_await[move_done_i.entry];

  `ALN_ASSERT(OneTokenPerHandle_A, !token_clash)
  `ALN_ASSERT(FirstPhaseInArrivalOrder_A, !order_break)
  // The occupancy counts run one cycle behind the table's state
  `ALN_ASSERT(FreeCountMatches_A, 32'($past($countones(is_free))
              ) + occupancy_sum == Entries + 32'($past(track_busy_count)))
  `ALN_ASSERT(
      TrackOnlyFromQueue_A,
      !(done_valid[0] && done[0].track) && !(done_valid[2] && done[2].track) && !(done_valid[3] && done[3].track) && !(done_valid[4] && done[4].track))
  // The response side hands an entry over after its token has moved on
  `ALN_ASSERT(TrackTakesLive_A, track_take |-> is_exec[track_entry] || is_flight[track_entry])
  `ALN_ASSERT(DoneForLiveEntry_A, (done_valid & ~done_ok) == '0)
  `ALN_ASSERT(MoveDoneForLiveEntry_A, move_done_valid_i |-> move_target_live)
  `ALN_ASSERT_STABLE(DispStable_A, disp_valid_o, disp_ready_i, disp_o)
  `ALN_ASSERT_KNOWN(ControlKnown_A, {alloc_ready_o, disp_valid_o, result_valid_o, free_valid_o,
                                     park_valid_o, unpark_valid_o, idle_valid_o})
  `ALN_COVER(SecondPhase_C, pick && pick_phase == PHASE_SECOND)
  `ALN_COVER(WakePhase_C, pick && pick_phase == PHASE_WAKE)
  `ALN_ASSERT(FireOnlyFromChain_A, fire |-> is_chain[fire_idx])
  `ALN_ASSERT(RefusedOnlyQueue_A, (is_refused & ~queue_entry) == '0)
  `ALN_COVER(RefusedHeld_C, is_refused != '0)
  `ALN_COVER(RefusedDoomed_C, (is_refused & ~park_open & park_doomed) != '0)
`endif

endmodule
