// Ordering table: operations in flight, per-handle token, second phases and completions
//
// Every admitted command takes an entry. A same-handle matrix and an age matrix, written as the
// entry joins, decide which entry of a handle may take its token (a ready second phase, then a woken
// waiter, then the oldest first phase), and the scheduler dispatches one of them per cycle. Wait
// lists live in aln_order_wait. Completed entries stay allocated until their result is queued, so
// the result queue never overflows.
module aln_order_table
  import aln_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          alloc_valid_i,
    input  aln_cmd_t                                      alloc_i,
    output logic                                          alloc_ready_o,
    output logic                                          free_valid_o,
    output aln_domain_t                                   free_domain_o,
    output logic                                          free_engine_o,
    output logic                                          park_valid_o,
    output aln_domain_t                                   park_domain_o,
    output logic                                          unpark_valid_o,
    output aln_domain_t                                   unpark_domain_o,
    output aln_dom_occ_t                                  occupancy_o,
    output logic                                          disp_valid_o,
    output aln_op_t                                       disp_o,
    input  logic                                          disp_ready_i,
    output logic                                          idle_valid_o,
    output aln_gaddr_t                                    idle_handle_o,
    input  logic           [MissRegs-1:0]                 hold_valid_i,
    input  logic           [MissRegs-1:0][DcSetWidth-1:0] hold_set_i,
    input  logic                                          atomic_done_valid_i,
    input  aln_done_t                                     atomic_done_i,
    input  logic                                          queue_done_valid_i,
    input  aln_done_t                                     queue_done_i,
    input  logic                                          graph_done_valid_i,
    input  aln_done_t                                     graph_done_i,
    input  logic                                          maint_done_valid_i,
    input  aln_done_t                                     maint_done_i,
    input  logic                                          desc_done_valid_i,
    input  aln_done_t                                     desc_done_i,
    input  logic                                          move_done_valid_i,
    input  aln_move_done_t                                move_done_i,
    output logic                                          result_valid_o,
    output aln_result_t                                   result_o,
    input  logic                                          result_ready_i
);

  `include "aln_assert.svh"

  localparam int unsigned Entries = OtEntries;
  localparam int unsigned DoneSources = 5;
  localparam int unsigned ResultRams = 3;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned ResultWords = 128;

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
    EntComplete = 4'd11
  } ent_state_e;

  // Where a completion's result words are kept
  typedef enum logic [1:0] {
    ResNone   = 2'd0,
    ResAtomic = 2'd1,
    ResQueue  = 2'd2,
    ResGraph  = 2'd3
  } res_source_e;

  typedef logic [Entries-1:0] vec_t;

  // Entry state
  ent_state_e [Entries-1:0] state_d, state_q;
  aln_gaddr_t [Entries-1:0] handle_q;
  logic [Entries-1:0][DcSetWidth-1:0] set_q;
  aln_domain_t [Entries-1:0] domain_q;
  aln_core_id_t [Entries-1:0] src_q;
  logic [Entries-1:0][SlotWidth-1:0] slot_q;
  aln_opcode_e [Entries-1:0] opcode_q;
  aln_phase_e [Entries-1:0] phase_d, phase_q;
  logic [Entries-1:0] xfer_seen_d, xfer_seen_q;
  logic [Entries-1:0] xfer_error_d, xfer_error_q;
  logic [Entries-1:0][XferLenWidth-1:0] xfer_bytes_d, xfer_bytes_q;
  aln_status_e [Entries-1:0] status_d, status_q;
  res_source_e [Entries-1:0] res_src_d, res_src_q;
  logic [Entries-1:0] from_park_d, from_park_q;
  aln_wait_e [Entries-1:0] list_d, list_q;
  logic [Entries-1:0][7:0] bound_d, bound_q;

  // same_q[i][j]: i and j hold one handle; older_q[i][j]: i arrived before j
  vec_t [Entries-1:0] same_q, older_q;
  vec_t [Entries-1:0] older_col;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        older_col[i][j] = older_q[j][i];
      end
    end
  end

  // State classes
  vec_t is_free, is_join, is_held, is_chain, is_exec, is_flight, is_await, is_second;
  vec_t is_park_req, is_parked, is_woken, is_complete;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      is_free[i]     = (state_q[i] == EntFree);
      is_join[i]     = (state_q[i] == EntJoin);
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
    end
  end

  // Allocation

  logic free_any_q;
  aln_ot_idx_t free_idx_q;
  logic alloc;
  vec_t alloc_onehot;
  vec_t free_after_alloc;

  assign alloc_ready_o = free_any_q;
  assign alloc = alloc_valid_i && alloc_ready_o;

  always_comb begin
    alloc_onehot = '0;
    alloc_onehot[free_idx_q] = alloc;
  end

  assign free_after_alloc = is_free & ~alloc_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_any_q <= 1'b0;
      free_idx_q <= '0;
    end else begin
      free_any_q <= (free_after_alloc != '0);
      free_idx_q <= '0;
      for (int i = Entries - 1; i >= 0; i--) begin
        if (free_after_alloc[i]) begin
          free_idx_q <= aln_ot_idx_t'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      handle_q[free_idx_q] <= alloc_i.handle;
      set_q[free_idx_q]    <= dc_set_of(alloc_i.handle);
      domain_q[free_idx_q] <= alloc_i.domain;
      src_q[free_idx_q]    <= alloc_i.src;
      slot_q[free_idx_q]   <= alloc_i.slot;
      opcode_q[free_idx_q] <= alloc_i.opcode;
    end
  end

  // Join: compare the new handle in one stage, write the matrices in the next
  logic compare_valid_q, write_valid_q;
  aln_ot_idx_t compare_idx_q, write_idx_q;
  vec_t match_d, match_q;

  always_comb begin
    for (int j = 0; j < Entries; j++) begin
      match_d[j] = !is_free[j] && (aln_ot_idx_t'(j) != compare_idx_q)
                   && (handle_q[j] == handle_q[compare_idx_q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_idx_q   <= '0;
      write_valid_q   <= 1'b0;
      write_idx_q     <= '0;
      match_q         <= '0;
    end else begin
      compare_valid_q <= alloc;
      compare_idx_q   <= free_idx_q;
      write_valid_q   <= compare_valid_q;
      write_idx_q     <= compare_idx_q;
      match_q         <= match_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_q  <= '0;
      older_q <= '0;
    end else begin
      if (write_valid_q) begin
        same_q[write_idx_q] <= match_q;
        for (int j = 0; j < Entries; j++) begin
          same_q[j][write_idx_q] <= match_q[j];
        end
      end
      if (alloc) begin
        older_q[free_idx_q] <= '0;
        for (int j = 0; j < Entries; j++) begin
          older_q[j][free_idx_q] <= !is_free[j];
        end
      end
    end
  end

  // Hold while the cache waits for a pinned set
  vec_t held_by_cache;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      held_by_cache[i] = 1'b0;
      for (int m = 0; m < MissRegs; m++) begin
        held_by_cache[i] |= hold_valid_i[m] && (hold_set_i[m] == set_q[i]);
      end
      held_by_cache[i] &= (unit_of(opcode_q[i]) != UNIT_DESC);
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

  aln_order_sched #(
      .Entries(Entries)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .same_i        (same_q),
      .older_col_i   (older_col),
      .chain_i       (is_chain),
      .exec_i        (is_exec),
      .await_i       (is_await),
      .second_i      (is_second),
      .woken_i       (is_woken),
      .wake_pending_i((is_parked | is_park_req) & wake_flag),
      .waiting_i     (is_parked | is_park_req | is_woken),
      .release_i     (token_release),
      .strict_i      (strict),
      .xfer_error_i  (xfer_error_q),
      .xfer_bytes_i  (xfer_bytes_q),
      .alloc_i       (alloc),
      .alloc_idx_i   (free_idx_q),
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

  function automatic res_source_e res_source_of(int source);
    unique case (source)
      0: return ResAtomic;
      1: return ResQueue;
      2: return ResGraph;
      default: return ResNone;
    endcase
  endfunction

  // A done counts only in a state that can produce it. Others are dropped, and an assertion flags them.
  logic [DoneSources-1:0] done_ok, done_wake_recheck;
  logic [ResultRams-1:0] done_complete;

  always_comb begin
    for (int s = 0; s < DoneSources; s++) begin
      ent_state_e st;
      st = state_q[done[s].entry];
      done_ok[s] = done_valid[s] && (st == EntExec || st == EntFlight || st == EntAwait);
      done_wake_recheck[s] = done_ok[s] && (st == EntExec) && !done[s].park
                             && (phase_q[done[s].entry] == PHASE_WAKE);
    end
  end

  always_comb begin
    for (int r = 0; r < ResultRams; r++) begin
      done_complete[r] = done_ok[r] && done[r].complete;
    end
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

  // Result words, one RAM per source that returns them
  logic [ResultRams-1:0][ResultWords-1:0] res_rdata;
  logic res_read;
  aln_ot_idx_t res_read_idx;

  for (genvar r = 0; r < ResultRams; r++) begin : gen_result_ram
    aln_ram_1r1w #(
        .Width(ResultWords),
        .Depth(Entries)
    ) u_result_ram (
        .clk_i  (clk_i),
        .we_i   (done_complete[r]),
        .waddr_i(done[r].entry),
        .wdata_i({done[r].result0, done[r].result1}),
        .re_i   (res_read),
        .raddr_i(res_read_idx),
        .rdata_o(res_rdata[r])
    );
  end

  // Wait lists, wakes and timeouts
  logic park_commit, park_accept, park_cancel;
  aln_ot_idx_t park_idx;
  logic engine_valid;
  aln_ot_idx_t engine_idx;
  aln_status_e engine_status;
  logic engine_wake;
  vec_t cancel_req;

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

  // Completion pick
  vec_t complete_grant;
  logic complete_pick, result_full, result_empty;
  logic [$clog2(ResultDepth+1)-1:0] result_count;
  aln_ot_idx_t complete_idx;
  logic stage_valid_q;
  aln_result_t stage_result_q, result_push;
  res_source_e stage_source_q;

  assign complete_pick = (is_complete != '0) && !park_commit
                         && (32'(result_count) + 32'(stage_valid_q) < ResultDepth);

  aln_rr_arb #(
      .Width(Entries)
  ) u_complete_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (complete_pick ? is_complete : '0),
      .grant_o  (complete_grant),
      .advance_i(complete_pick)
  );

  always_comb begin
    complete_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      if (complete_grant[i]) begin
        complete_idx |= aln_ot_idx_t'(i);
      end
    end
  end

  assign res_read = complete_pick;
  assign res_read_idx = complete_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_result_q <= '0;
      stage_source_q <= ResNone;
    end else begin
      stage_valid_q <= complete_pick;
      if (complete_pick) begin
        stage_result_q.dst    <= src_q[complete_idx];
        stage_result_q.slot   <= slot_q[complete_idx];
        stage_result_q.opcode <= opcode_q[complete_idx];
        stage_result_q.status <= status_q[complete_idx];
        stage_source_q        <= res_src_q[complete_idx];
      end
    end
  end

  always_comb begin
    result_push = stage_result_q;
    result_push.result0 = '0;
    result_push.result1 = '0;
    unique case (stage_source_q)
      ResAtomic: {result_push.result0, result_push.result1} = res_rdata[0];
      ResQueue:  {result_push.result0, result_push.result1} = res_rdata[1];
      ResGraph:  {result_push.result0, result_push.result1} = res_rdata[2];
      default:   ;
    endcase
  end

  aln_fifo #(
      .Width($bits(aln_result_t)),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stage_valid_q),
      .data_i (result_push),
      .full_o (result_full),
      .pop_i  (result_valid_o && result_ready_i),
      .data_o (result_o),
      .empty_o(result_empty),
      .count_o(result_count)
  );

  assign result_valid_o = !result_empty;

  // Idle check when an entry leaves the chain for good. It runs a cycle after the entry left, from
  // registered index, and any entry of the handle still joining counts as busy.
  logic idle_check, idle_check_q, idle_d;
  aln_ot_idx_t idle_idx, idle_idx_q;
  aln_gaddr_t idle_handle;
  vec_t busy;

  assign busy = ~(is_free | is_parked | is_join);
  assign idle_check = (complete_pick && !from_park_q[complete_idx]) || (park_commit && park_accept);
  assign idle_idx = park_commit ? park_idx : complete_idx;
  assign idle_handle = handle_q[idle_idx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_check_q <= 1'b0;
      idle_idx_q   <= '0;
    end else begin
      idle_check_q <= idle_check;
      idle_idx_q   <= idle_idx;
    end
  end

  always_comb begin
    idle_d = idle_check_q && ((same_q[idle_idx_q] & busy) == '0);
    if (compare_valid_q && (handle_q[compare_idx_q] == idle_handle)) begin
      idle_d = 1'b0;
    end
    if (write_valid_q && (handle_q[write_idx_q] == idle_handle)) begin
      idle_d = 1'b0;
    end
    if (alloc && (alloc_i.handle == idle_handle)) begin
      idle_d = 1'b0;
    end
  end

  // Event outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_o    <= 1'b0;
      free_domain_o   <= '0;
      free_engine_o   <= 1'b0;
      park_valid_o    <= 1'b0;
      park_domain_o   <= '0;
      unpark_valid_o  <= 1'b0;
      unpark_domain_o <= '0;
      idle_valid_o    <= 1'b0;
      idle_handle_o   <= '0;
    end else begin
      free_valid_o    <= complete_pick;
      free_domain_o   <= domain_q[complete_idx];
      free_engine_o   <= (32'(src_q[complete_idx].core) == EngineSlot);
      park_valid_o    <= park_commit && park_accept;
      park_domain_o   <= domain_q[park_idx];
      unpark_valid_o  <= engine_valid;
      unpark_domain_o <= domain_q[engine_idx];
      idle_valid_o    <= idle_d;
      idle_handle_o   <= idle_handle;
    end
  end

  // Occupancy per domain
  aln_dom_occ_t occupancy_d, occupancy_q;

  always_comb begin
    occupancy_d = occupancy_q;
    for (int d = 0; d < Domains; d++) begin
      if (alloc && alloc_i.domain == aln_domain_t'(d)) begin
        occupancy_d[d] = occupancy_d[d] + 1'b1;
      end
      if (complete_pick && domain_q[complete_idx] == aln_domain_t'(d)) begin
        occupancy_d[d] = occupancy_d[d] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_d;
    end
  end

  assign occupancy_o = occupancy_q;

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
    if (write_valid_q) begin
      state_d[write_idx_q] = held_by_cache[write_idx_q] ? EntHeld : EntChain;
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

    // dones, the lowest source first when two name one entry
    for (int s = DoneSources - 1; s >= 0; s--) begin
      if (done_ok[s]) begin
        if (done[s].complete) begin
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
        state_d[park_idx]   = EntComplete;
        res_src_d[park_idx] = ResNone;
        if (park_cancel) begin
          status_d[park_idx] = ST_CANCELLED;
        end
        from_park_d[park_idx] = 1'b0;
      end
    end
    if (engine_valid) begin
      if (engine_wake) begin
        state_d[engine_idx] = EntWoken;
      end else begin
        state_d[engine_idx]     = EntComplete;
        status_d[engine_idx]    = engine_status;
        res_src_d[engine_idx]   = ResNone;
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
      state_d[free_idx_q]     = EntJoin;
      xfer_seen_d[free_idx_q] = 1'b0;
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
      occupancy_sum += 32'(occupancy_q[d]);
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
        arrivals_q               <= arrivals_q + 1'b1;
        arrival_q[free_idx_q]    <= arrivals_q;
        first_sent_q[free_idx_q] <= 1'b0;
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
  `ALN_ASSERT(FreeCountMatches_A, 32'($countones(is_free)) + occupancy_sum == Entries)
  `ALN_ASSERT(ResultNeverDropped_A, stage_valid_q |-> !result_full)
  `ALN_ASSERT(AllocOnlyWhenFree_A, alloc |-> is_free[free_idx_q])
  `ALN_ASSERT(DoneForLiveEntry_A, (done_valid & ~done_ok) == '0)
  `ALN_ASSERT(MoveDoneForLiveEntry_A, move_done_valid_i |-> move_target_live)
  `ALN_ASSERT_STABLE(DispStable_A, disp_valid_o, disp_ready_i, disp_o)
  `ALN_ASSERT_STABLE(ResultStable_A, result_valid_o, result_ready_i, result_o)
  `ALN_ASSERT_KNOWN(ControlKnown_A, {alloc_ready_o, disp_valid_o, result_valid_o, free_valid_o,
                                     park_valid_o, unpark_valid_o, idle_valid_o})
  `ALN_COVER(SecondPhase_C, pick && pick_phase == PHASE_SECOND)
  `ALN_COVER(WakePhase_C, pick && pick_phase == PHASE_WAKE)
  `ALN_ASSERT(FireOnlyFromChain_A, fire |-> is_chain[fire_idx])
`endif

endmodule
