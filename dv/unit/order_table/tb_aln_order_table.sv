// Ordering table testbench with a behavioural model of the execute units
module tb_aln_order_table;
  import aln_pkg::*;

  localparam int unsigned Handles = 6;
  localparam int unsigned MaxOps = 32768;
  localparam int unsigned Sources = 5;
  localparam int unsigned SemBound = 3;
  localparam int unsigned DeqBound = 4;
  localparam int unsigned HotInterval = 5;
  localparam int unsigned ParkLimit = OtEntries - Domains - 1;
  localparam int unsigned FloodDeqs = OtEntries + 8;
  localparam int unsigned FloodBudget = 2000;
  localparam int unsigned FloodBound = 255;
  localparam int unsigned ReserveHold = 2048;
  localparam int unsigned ReserveQuiet = 60;

  // Operation states in the model
  typedef enum int {
    OpNone,
    OpQueued,
    OpHolding,
    OpFlight,
    OpAwait,
    OpMoved,
    OpParkSent,
    OpTracked,
    OpFinished
  } op_state_e;

  // A done waiting for its turn on one source
  typedef struct {
    int         id;
    aln_phase_e phase;
    longint     due;
    int         step;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;
  int total_ops;

  always #5 clk = !clk;

  // DUT
  logic [Domains-1:0][QuotaWidth-1:0] quota;
  logic alloc_valid, alloc_ready;
  aln_cmd_t alloc_cmd;
  logic free_valid, free_engine, park_valid, unpark_valid;
  aln_domain_t free_domain, park_domain, unpark_domain;
  aln_dom_occ_t occupancy;
  logic disp_valid, disp_ready;
  aln_op_t disp;
  logic idle_valid;
  aln_gaddr_t idle_handle;
  logic [MissRegs-1:0] hold_valid;
  logic [MissRegs-1:0][DcSetWidth-1:0] hold_set;
  logic [Sources-1:0] done_valid;
  aln_done_t [Sources-1:0] done;
  logic move_done_valid;
  aln_move_done_t move_done;
  logic result_valid, result_ready;
  aln_result_t result;
  logic free_tracked, free_take, vacate, vacate_take, track_room;
  logic queue_req_valid, queue_req_ready, mem_req_valid, mem_req_ready;
  aln_mem_req_t queue_req, mem_req;
  logic mem_rsp_valid, mem_rsp_ready, queue_rsp_valid, queue_rsp_ready;
  aln_mem_rsp_t mem_rsp, queue_rsp;
  logic fault_valid, err_valid;
  aln_gaddr_t fault_handle;
  aln_err_t err;

  // Entries that take a buffer or a ring slot, counted the way admission counts them: from the
  // allocation until they leave the table, by a free or by the handover to the tracker
  int take_live = 0;
  int take_seen = 0;

  function automatic bit takes(aln_cmd_t c);
    return (c.opcode inside {OP_ENQ, OP_ENQ_PTR, OP_POOL_POP}) && 32'(c.src.core) != EngineSlot;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      take_live = 0;
    end else begin
      if (alloc_valid && alloc_ready && takes(alloc_cmd)) begin
        take_live++;
        take_seen++;
      end
      if (free_valid && !free_tracked && free_take) take_live--;
      if (vacate && vacate_take) take_live--;
      if (take_live < 0) begin
        $error("an entry left as a take that was not allocated as one");
        errors++;
        take_live = 0;
      end
    end
  end

  aln_order_table u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .quota_i            (quota),
      .alloc_valid_i      (alloc_valid),
      .alloc_i            (alloc_cmd),
      .alloc_ready_o      (alloc_ready),
      .free_valid_o       (free_valid),
      .free_domain_o      (free_domain),
      .free_engine_o      (free_engine),
      .free_tracked_o     (free_tracked),
      .free_take_o        (free_take),
      .vacate_o           (vacate),
      .vacate_take_o      (vacate_take),
      .park_valid_o       (park_valid),
      .park_domain_o      (park_domain),
      .unpark_valid_o     (unpark_valid),
      .unpark_domain_o    (unpark_domain),
      .occupancy_o        (occupancy),
      .disp_valid_o       (disp_valid),
      .disp_o             (disp),
      .disp_ready_i       (disp_ready),
      .idle_valid_o       (idle_valid),
      .idle_handle_o      (idle_handle),
      .hold_valid_i       (hold_valid),
      .hold_set_i         (hold_set),
      .atomic_done_valid_i(done_valid[0]),
      .atomic_done_i      (done[0]),
      .queue_done_valid_i (done_valid[1]),
      .queue_done_i       (done[1]),
      .graph_done_valid_i (done_valid[2]),
      .graph_done_i       (done[2]),
      .maint_done_valid_i (done_valid[3]),
      .maint_done_i       (done[3]),
      .desc_done_valid_i  (done_valid[4]),
      .desc_done_i        (done[4]),
      .move_done_valid_i  (move_done_valid),
      .move_done_i        (move_done),
      .result_valid_o     (result_valid),
      .result_o           (result),
      .result_ready_i     (result_ready),
      .track_room_o       (track_room),
      .watch_handle_i     ('0),
      .watch_o            (),
      .take_dep_i         ('0),
      .entry_deps_i       ('0),
      .queue_req_valid_i  (queue_req_valid),
      .queue_req_i        (queue_req),
      .queue_req_ready_o  (queue_req_ready),
      .mem_req_valid_o    (mem_req_valid),
      .mem_req_o          (mem_req),
      .mem_req_ready_i    (mem_req_ready),
      .mem_rsp_valid_i    (mem_rsp_valid),
      .mem_rsp_i          (mem_rsp),
      .mem_rsp_ready_o    (mem_rsp_ready),
      .queue_rsp_valid_o  (queue_rsp_valid),
      .queue_rsp_o        (queue_rsp),
      .queue_rsp_ready_i  (queue_rsp_ready),
      .fault_valid_o      (fault_valid),
      .fault_handle_o     (fault_handle),
      .err_valid_o        (err_valid),
      .err_o              (err)
  );

  initial begin
    #(10 * 400000);
    $fatal(1, "watchdog expired");
  end

  // Model state per operation
  op_state_e op_state[MaxOps];
  int op_handle[MaxOps];
  aln_opcode_e op_opcode[MaxOps];
  aln_ot_idx_t op_entry[MaxOps];
  longint op_alloc_cycle[MaxOps];
  longint op_park_cycle[MaxOps];
  int op_budget[MaxOps];
  bit op_first_sent[MaxOps];
  bit op_parked_once[MaxOps];
  aln_wait_e op_list[MaxOps];
  int op_inval_seen[MaxOps];
  aln_status_e exp_status[MaxOps];
  bit op_pushed[MaxOps];
  logic [63:0] exp_result0[MaxOps];
  logic [63:0] exp_result1[MaxOps];
  aln_domain_t op_domain[MaxOps];

  int arrivals[Handles][$];
  int awaiting[Handles][$];
  int holder[Handles];
  int resource[Handles];
  int invalidations[Handles];
  job_t jobs[Sources][$];
  int moves[$];
  longint move_due[$];

  int allocated = 0;
  int completed = 0;
  int frees = 0;
  int parks = 0;
  int unparks = 0;
  int timeouts = 0;
  int cancels = 0;
  int refusals = 0;
  int dropped = 0;
  int idles = 0;
  longint reset_at = 0;
  int wakes = 0;
  int seconds = 0;
  bit hot;
  bit flood;
  bit graph_mode;
  int graph_out = 0;
  int graph_peak = 0;
  int parked_now = 0;
  int parked_peak = 0;
  int dequeued = 0;
  int first_dequeue = -1;

  // Completion tracker: tracked writes queued at the unit, out at the memory, and the order in
  // which their responses came back
  bit track;
  int track_error_pct = 0;
  int tracked = 0;
  int track_errors = 0;
  int deq_errors = 0;
  int vacates = 0;
  int tracked_frees[Domains];
  int responded[Domains];
  int track_req_q[$];
  int track_mem_min = 5;
  int track_mem_max = 120;
  int track_full_cycles = 0;
  int mem_id[$];
  logic [MemTagWidth-1:0] mem_tag[$];
  longint mem_due[$];
  bit mem_error[$];
  bit mem_plain[$];
  logic mem_write[$];
  int response_order[$];

  // Untracked accesses mixed in with the tracked writes: writes of operations that were not handed
  // over and reads, both tagged by their entry, and read responses that carry tag bit 7. Each one
  // is numbered, and its number rides in the response data.
  typedef enum int {
    PlainWrite,
    PlainRead,
    PlainReadBit7,
    PlainKinds
  } plain_kind_e;

  typedef struct {
    logic                   write;
    logic [MemTagWidth-1:0] tag;
    int                     number;
  } plain_req_t;

  localparam logic [31:0] PlainMark = 32'hc0de_0000;

  bit mixed;
  plain_req_t plain_req_q[$];
  int plain_count = 0;
  int plain_open = 0;
  int plain_lost = 0;
  int plain_passed[PlainKinds];
  int plain_beside_tracked[PlainKinds];
  bit req_open = 1'b0;
  bit req_plain = 1'b0;
  bit rsp_plain = 1'b0;
  bit rsp_hold = 1'b0;
  aln_mem_rsp_t held_rsp;
  aln_gaddr_t fault_expect[$];
  int park_quota = 0;
  int flood_limit;
  int hot_dispatches = 0;
  longint hot_first, hot_last;
  int full_cycles = 0;
  int hold_cycles = 0;
  // Allocations of handle 2 while its set is held, presented in the cycle of its idle check
  bit idle_held = 1'b0;
  bit idle_held_try = 1'b0;
  longint idle_held_due = -1;
  int idle_held_cases = 0;
  int live_per_domain[Domains];
  longint hold_start;
  longint hold_last = -100;

  // An op that has not been dispatched and was allocated around a hold on its set may sit held,
  // and a held op does not keep its handle from going idle
  function automatic bit maybe_held(int id);
    return !op_first_sent[id] && unit_of(op_opcode[id]) != UNIT_DESC
        && dc_set_of(handle_addr(op_handle[id])) == hold_set[0] && cycle - hold_last <= 3
        && op_alloc_cycle[id] + 3 >= hold_start;
  endfunction

  // Place reservations: a scripted sequence of dequeues and enqueues on one handle, each issued
  // once the table has been quiet for a while, with the status the reservation rule gives
  typedef struct {
    aln_opcode_e opcode;
    int          source;
    int          quiet;
    aln_status_e status;
  } reserve_step_t;

  bit reserve;
  reserve_step_t reserve_script[$];
  int reserve_id[32768];
  aln_status_e seen_status[MaxOps];
  int quiet_cycles = 0;
  int enq_count = 0;

  function automatic void reserve_add(aln_opcode_e opcode, int source, int quiet,
                                      aln_status_e status);
    reserve_step_t step;
    step.opcode = opcode;
    step.source = source;
    step.quiet = quiet;
    step.status = status;
    reserve_script.push_back(step);
  endfunction

  // Waiters from sources 1 to the limit fill every place. Sources A, B and C are refused in that
  // order, and each freed place is held for the oldest of them. Every recorded source ages in the
  // cycles with a free place, so while B stays away the holds of B and C both run out, B's retry
  // takes the free place and C is refused by the limit.
  function automatic void reserve_build();
    int a, b, c;
    a = 100;
    b = 101;
    c = 102;
    for (int k = 1; k <= int'(ParkLimit); k++) begin
      reserve_add(OP_DEQ_PTR, k, 0, ST_OK);
    end
    reserve_add(OP_DEQ_PTR, a, ReserveQuiet, ST_EMPTY);
    reserve_add(OP_DEQ_PTR, b, ReserveQuiet, ST_EMPTY);
    reserve_add(OP_ENQ_PTR, 0, ReserveQuiet, ST_OK);
    reserve_add(OP_DEQ_PTR, c, ReserveQuiet, ST_EMPTY);
    reserve_add(OP_DEQ_PTR, b, ReserveQuiet, ST_EMPTY);
    reserve_add(OP_DEQ_PTR, a, ReserveQuiet, ST_OK);
    reserve_add(OP_ENQ_PTR, 0, ReserveQuiet, ST_OK);
    reserve_add(OP_DEQ_PTR, c, ReserveQuiet, ST_EMPTY);
    reserve_add(OP_DEQ_PTR, b, ReserveHold + 200, ST_OK);
    reserve_add(OP_DEQ_PTR, c, ReserveQuiet, ST_EMPTY);
    for (int k = 0; k < int'(ParkLimit); k++) begin
      reserve_add(OP_ENQ_PTR, 0, ReserveQuiet, ST_OK);
    end
  endfunction

  function automatic aln_gaddr_t handle_addr(int h);
    return aln_gaddr_t'(48'h0123_4560_0000 + 48'(h) * 48'h1040);
  endfunction

  function automatic int handle_index(aln_gaddr_t addr);
    for (int h = 0; h < Handles; h++) begin
      if (handle_addr(h) == addr) begin
        return h;
      end
    end
    return -1;
  endfunction

  // Handles 0 and 1 are semaphores, 2 to 5 queues
  function automatic aln_opcode_e random_opcode(int h);
    int pick;
    pick = $urandom_range(99);
    if (graph_mode && h >= 2 && pick < 25) return OP_GRAPH_WRITEBACK;
    if (h < 2) begin
      if (pick < 40) return OP_SEM_WAIT;
      if (pick < 70) return OP_SEM_POST;
      if (pick < 95) return OP_FETCH_ADD;
      return OP_DESC_INVALIDATE;
    end
    if (pick < 20) return OP_ENQ;
    if (pick < 30) return OP_DEQ;
    if (pick < 55) return OP_DEQ_PTR;
    if (pick < 75) return OP_ENQ_PTR;
    if (pick < 85) return OP_FETCH_ADD;
    if (pick < 92) return OP_RANGE_WRITEBACK;
    return OP_DESC_INVALIDATE;
  endfunction

  function automatic int source_of(aln_opcode_e opcode);
    unique case (unit_of(
        opcode
    ))
      UNIT_ATOMIC: return 0;
      UNIT_QUEUE: return 1;
      UNIT_MAINT: return 3;
      UNIT_DESC: return 4;
      default: return 2;
    endcase
  endfunction

  function automatic longint later(int low, int high);
    return cycle + longint'($urandom_range(high, low));
  endfunction

  function automatic plain_kind_e plain_kind(logic write, logic [MemTagWidth-1:0] tag);
    if (write) return PlainWrite;
    return tag[TrackTagBit] ? PlainReadBit7 : PlainRead;
  endfunction

  function automatic void plain_request(logic write, aln_ot_idx_t entry);
    plain_req_t r;
    r.write = write;
    r.tag = MemTagWidth'(entry);
    r.number = plain_count++;
    plain_req_q.push_back(r);
    plain_open++;
  endfunction

  // The memory's queue of accesses it will answer, tracked writes and untracked accesses alike
  function automatic void memory_accept(int id, logic [MemTagWidth-1:0] tag, bit plain,
                                        logic write);
    mem_id.push_back(id);
    mem_tag.push_back(tag);
    mem_due.push_back(later(track_mem_min, track_mem_max));
    mem_error.push_back($urandom_range(99) < track_error_pct);
    mem_plain.push_back(plain);
    mem_write.push_back(write);
  endfunction

  function automatic int tracked_out();
    int n = 0;
    foreach (mem_plain[k]) n += int'(!mem_plain[k]);
    return n;
  endfunction

  // Token and order checks at dispatch
  task automatic on_dispatch(aln_op_t op);
    int id, h, oldest;
    job_t job;
    id = int'(op.cmd.operand0);
    h  = handle_index(op.cmd.handle);
    if (id >= allocated || h < 0 || op_state[id] == OpNone || op_state[id] == OpFinished) begin
      $error("dispatch of unknown operation %0d", id);
      errors++;
      return;
    end
    if (holder[h] >= 0) begin
      $error("handle %0d dispatched op %0d while op %0d holds its token", h, id, holder[h]);
      errors++;
    end
    holder[h] = id;
    if (hot && op.phase == PHASE_FIRST) begin
      if (hot_dispatches == 0) begin
        hot_first = cycle;
      end
      hot_last = cycle;
      hot_dispatches++;
    end
    op_entry[id] = op.entry;
    unique case (op.phase)
      PHASE_FIRST: begin
        if (op_state[id] != OpQueued || op_first_sent[id]) begin
          $error("first phase of op %0d in state %0d", id, op_state[id]);
          errors++;
        end
        oldest = -1;
        for (int k = 0; k < arrivals[h].size(); k++) begin
          if (!op_first_sent[arrivals[h][k]] && op_state[arrivals[h][k]] != OpFinished) begin
            oldest = arrivals[h][k];
            break;
          end
        end
        if (oldest != id && unit_of(op_opcode[id]) != UNIT_DESC) begin
          $error("handle %0d dispatched op %0d ahead of op %0d", h, id, oldest);
          errors++;
        end
        if (hold_valid[0] && op_alloc_cycle[id] >= hold_start && unit_of(
                op_opcode[id]
            ) != UNIT_DESC && dc_set_of(
                op.cmd.handle
            ) == hold_set[0]) begin
          $error("op %0d dispatched while its set is held", id);
          errors++;
        end
        if ((op_opcode[id] == OP_ENQ_PTR || op_opcode[id] == OP_DESC_INVALIDATE)
            && awaiting[h].size() != 0) begin
          $error("op %0d overtook a pending second phase", id);
          errors++;
        end
        op_first_sent[id] = 1'b1;
        if (unit_of(op_opcode[id]) == UNIT_GRAPH) begin
          graph_out++;
          graph_peak = (graph_out > graph_peak) ? graph_out : graph_peak;
          if (graph_out > int'(EngineCmds)) begin
            $error("%0d graph commands out, the graph unit takes %0d", graph_out, EngineCmds);
            errors++;
          end
        end
      end
      PHASE_SECOND: begin
        if (op_state[id] != OpMoved) begin
          $error("second phase of op %0d in state %0d", id, op_state[id]);
          errors++;
        end
        if (awaiting[h].size() == 0 || awaiting[h][0] != id) begin
          $error("second phase of op %0d out of order on handle %0d", id, h);
          errors++;
        end else begin
          void'(awaiting[h].pop_front());
        end
        if (op.xfer_bytes != LengthWidth'(id)) begin
          $error("second phase of op %0d carries %0d bytes", id, op.xfer_bytes);
          errors++;
        end
        op_pushed[id] = op_opcode[id] == OP_DEQ;
        seconds++;
      end
      default: begin
        if (op_state[id] != OpParkSent || op_budget[id] == 0) begin
          $error("wake of op %0d that was not parked", id);
          errors++;
        end
        wakes++;
      end
    endcase
    op_state[id] = OpHolding;
    job.id = id;
    job.phase = op.phase;
    job.due = hot ? cycle + 1 : later(1, 8);
    job.step = 0;
    jobs[source_of(op_opcode[id])].push_back(job);
  endtask

  function automatic aln_done_t blank_done(int id);
    aln_done_t d;
    d = '0;
    d.entry = op_entry[id];
    return d;
  endfunction

  function automatic void finish(ref aln_done_t d, input int id, input aln_status_e status,
                                 input logic [63:0] result0, input logic [63:0] result1);
    d.complete = 1'b1;
    d.release_token = 1'b1;
    d.status = status;
    d.result0 = result0;
    d.result1 = result1;
    exp_status[id] = status;
    exp_result0[id] = result0;
    exp_result1[id] = result1;
    op_state[id] = OpFinished;
  endfunction

  // The execute unit's decision for one operation
  task automatic run_job(job_t job, output aln_done_t d, output bit requeue, output job_t next);
    int id, h;
    id = job.id;
    h = op_handle[id];
    d = blank_done(id);
    requeue = 1'b0;
    next = job;
    if (job.phase == PHASE_SECOND) begin
      finish(d, id, ST_OK, 64'(id), 64'(h));
      if (track && op_opcode[id] == OP_DEQ && track_room && $urandom_range(1) == 0) begin
        d.track = 1'b1;
        op_state[id] = OpTracked;
        track_req_q.push_back(id);
        tracked++;
      end
      resource[h]++;
      d.wake[WAIT_DEQ] = 1'b1;
      holder[h] = -1;
      return;
    end
    unique case (op_opcode[id])
      OP_GRAPH_WRITEBACK: begin
        if (job.step == 0) begin
          d.release_token = 1'b1;
          op_state[id] = OpFlight;
          holder[h] = -1;
          requeue = 1'b1;
          next.step = 1;
          next.due = later(20, 60);
        end else begin
          finish(d, id, ST_OK, '0, '0);
          graph_out--;
        end
      end
      OP_FETCH_ADD, OP_RANGE_WRITEBACK: begin
        if (job.step == 0 && !hot && $urandom_range(1) == 0) begin
          d.release_token = 1'b1;
          op_state[id] = OpFlight;
          holder[h] = -1;
          requeue = 1'b1;
          next.step = 1;
          next.due = later(1, 12);
        end else begin
          if (op_opcode[id] == OP_RANGE_WRITEBACK) begin
            finish(d, id, ST_OK, '0, '0);
          end else begin
            finish(d, id, ST_OK, 64'(id) ^ 64'h5a5a, 64'(cycle));
          end
          if (job.step == 0) begin
            holder[h] = -1;
          end
        end
      end
      OP_SEM_POST, OP_ENQ_PTR: begin
        finish(d, id, ST_OK, 64'(id), '0);
        if (track && op_opcode[id] == OP_ENQ_PTR && track_room && $urandom_range(3) != 0) begin
          d.track = 1'b1;
          op_state[id] = OpTracked;
          track_req_q.push_back(id);
          tracked++;
        end else if (mixed && op_opcode[id] == OP_ENQ_PTR) begin
          plain_request(1'b1, op_entry[id]);
        end
        resource[h]++;
        d.wake[(h<2)?WAIT_SEM : WAIT_DEQ] = 1'b1;
        holder[h] = -1;
      end
      OP_SEM_WAIT, OP_DEQ_PTR: begin
        if (resource[h] > 0) begin
          resource[h]--;
          finish(d, id, ST_OK, 64'(id), 64'(resource[h]));
          if (mixed) begin
            plain_request(1'b0, op_entry[id]);
          end
        end else begin
          d.park = 1'b1;
          d.release_token = 1'b1;
          d.wait_list = (h < 2) ? WAIT_SEM : WAIT_DEQ;
          d.result1 = 64'((flood || reserve) ? FloodBound : (h < 2) ? SemBound : DeqBound);
          d.status = ST_EMPTY;
          op_list[id] = d.wait_list;
          op_state[id] = OpParkSent;
          if (!op_parked_once[id]) begin
            op_park_cycle[id]  = cycle;
            op_parked_once[id] = 1'b1;
          end
          op_inval_seen[id] = invalidations[h];
        end
        holder[h] = -1;
      end
      OP_ENQ, OP_DEQ: begin
        if (op_opcode[id] == OP_DEQ && $urandom_range(3) == 0) begin
          finish(d, id, ST_EMPTY, '0, '0);
        end else begin
          d.release_token = 1'b1;
          d.await_second = 1'b1;
          op_state[id] = OpAwait;
          awaiting[h].push_back(id);
          moves.push_back(id);
          move_due.push_back(later(2, 40));
        end
        holder[h] = -1;
      end
      OP_DESC_INVALIDATE: begin
        finish(d, id, ST_OK, '0, '0);
        invalidations[h]++;
        holder[h] = -1;
      end
      default: begin
        $error("no model for opcode %s", op_opcode[id].name());
        errors++;
      end
    endcase
  endtask

  task automatic check_result(aln_result_t r);
    int id;
    id = int'({r.dst.tile, r.dst.core, r.slot});
    if (reserve) begin
      id = reserve_id[id];
      seen_status[id] = r.status;
    end
    if (id >= allocated || op_state[id] == OpNone) begin
      $error("result for unknown operation %p", r);
      errors++;
      return;
    end
    if (r.opcode != op_opcode[id]) begin
      $error("op %0d result opcode %s", id, r.opcode.name());
      errors++;
    end
    if (op_state[id] == OpTracked) begin
      $error("tracked op %0d completed before its write response", id);
      errors++;
    end
    if (track && op_opcode[id] inside {OP_ENQ_PTR, OP_DEQ} && response_order.size() != 0
        && response_order.find_first_index(x) with (x == id) .size() != 0) begin
      if (response_order[0] != id) begin
        $error("tracked op %0d completed ahead of op %0d, whose response came first", id,
               response_order[0]);
        errors++;
      end
      void'(response_order.pop_front());
    end
    if (op_state[id] == OpParkSent) begin
      unique case (r.status)
        ST_TIMEOUT: begin
          timeouts++;
          if (cycle - op_park_cycle[id] < longint'(op_budget[id] - 1) * 16) begin
            $error("op %0d timed out after %0d cycles with budget %0d", id,
                   cycle - op_park_cycle[id], op_budget[id]);
            errors++;
          end
        end
        ST_CANCELLED: begin
          cancels++;
          if (invalidations[op_handle[id]] == op_inval_seen[id]) begin
            $error("op %0d cancelled with no invalidate", id);
            errors++;
          end
        end
        ST_EMPTY: begin
          refusals++;
        end
        default: begin
          $error("parked op %0d completed with %s", id, r.status.name());
          errors++;
        end
      endcase
      if (r.result0 != '0 || r.result1 != '0) begin
        $error("op %0d table completion carries result words", id);
        errors++;
      end
    end else if (op_state[id] != OpFinished) begin
      $error("op %0d completed in state %0d", id, op_state[id]);
      errors++;
    end else if (r.status != exp_status[id] || r.result0 != exp_result0[id]
                 || r.result1 != exp_result1[id]) begin
      $error("op %0d result %p", id, r);
      errors++;
    end
    if (r.pushed != op_pushed[id]) begin
      $error("op %0d %s result with pushed %0b", id, r.opcode.name(), r.pushed);
      errors++;
    end
    if (r.opcode == OP_DEQ && r.status == ST_MEM_ERROR) deq_errors++;
    if (op_budget[id] == 0 && r.status == ST_TIMEOUT) begin
      $error("op %0d with no budget timed out", id);
      errors++;
    end
    if (op_state[id] == OpFinished && r.opcode == OP_DEQ_PTR && r.status == ST_OK) begin
      if (dequeued == 0) begin
        first_dequeue = id;
      end
      dequeued++;
    end
    op_state[id] = OpNone;
    for (int k = 0; k < arrivals[op_handle[id]].size(); k++) begin
      if (arrivals[op_handle[id]][k] == id) begin
        arrivals[op_handle[id]].delete(k);
        break;
      end
    end
    live_per_domain[op_domain[id]]--;
    completed++;
  endtask

  // Reset in mid-traffic: every operation in flight is lost, and a command waits at the port as the
  // reset ends
  task automatic apply_reset();
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    done_valid = '0;
    move_done_valid = 1'b0;
    for (int k = 0; k < allocated; k++) begin
      if (op_state[k] != OpNone) begin
        op_state[k] = OpNone;
        dropped++;
      end
    end
    graph_out = 0;
    for (int k = 0; k < Handles; k++) begin
      arrivals[k].delete();
      awaiting[k].delete();
      holder[k]   = -1;
      resource[k] = 0;
    end
    for (int k = 0; k < Sources; k++) begin
      jobs[k].delete();
    end
    moves.delete();
    move_due.delete();
    for (int k = 0; k < Domains; k++) begin
      live_per_domain[k] = 0;
    end
    parked_now = 0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (alloc_ready || disp_valid || result_valid || free_valid || park_valid || unpark_valid
          || idle_valid) begin
        $error("output active in reset");
        errors++;
      end
    end
    rst_n = 1'b1;
  endtask

  // Stimulus and model, evaluated between clock edges
  int alloc_rate, hold_rate, ready_rate;

  initial begin
    aln_cmd_t cmd;
    int h;
    bit requeue;
    bit alloc_taken;
    job_t next;
    aln_done_t d;

    if (!$value$plusargs("OPS=%d", total_ops)) begin
      total_ops = 2000;
    end
    hot   = $test$plusargs("HOT");
    graph_mode = $test$plusargs("GRAPH");
    flood = $test$plusargs("FLOOD");
    reserve = $test$plusargs("RESERVE");
    void'($value$plusargs("RESET_AT=%d", reset_at));
    void'($value$plusargs("PARK_QUOTA=%d", park_quota));
    track = $test$plusargs("TRACK");
    void'($value$plusargs("TRACK_ERRORS=%d", track_error_pct));
    void'($value$plusargs("TRACK_MEM_MIN=%d", track_mem_min));
    void'($value$plusargs("TRACK_MEM_MAX=%d", track_mem_max));
    mixed = track && $test$plusargs("TRACK_MIXED");
    idle_held = $test$plusargs("IDLE_HELD");
    for (int k = 0; k < Domains; k++) begin
      tracked_frees[k] = 0;
      responded[k] = 0;
    end
    for (int k = 0; k < PlainKinds; k++) begin
      plain_passed[k] = 0;
      plain_beside_tracked[k] = 0;
    end
    // With a quota the flood runs in domain 0 on one handle, and a domain keeps quota for one
    // running entry, so at most quota - 1 of its dequeues wait
    quota = '0;
    quota[0] = QuotaWidth'(park_quota);
    flood_limit = int'(ParkLimit);
    if (park_quota > 0 && park_quota - 1 < flood_limit) begin
      flood_limit = park_quota - 1;
    end
    if (flood) begin
      total_ops = 2 * FloodDeqs;
    end
    if (reserve) begin
      reserve_build();
      total_ops = reserve_script.size();
    end
    if (total_ops > MaxOps) begin
      $fatal(1, "at most %0d operations", MaxOps);
    end
    for (int k = 0; k < Handles; k++) begin
      holder[k] = -1;
      resource[k] = 0;
      invalidations[k] = 0;
    end
    alloc_valid = 1'b0;
    alloc_cmd = '0;
    disp_ready = 1'b0;
    hold_valid = '0;
    hold_set = '0;
    done_valid = '0;
    done = '0;
    move_done_valid = 1'b0;
    move_done = '0;
    result_ready = 1'b0;
    queue_req_valid = 1'b0;
    queue_req = '0;
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    queue_rsp_ready = 1'b1;
    hold_start = 0;
    alloc_taken = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (completed + dropped < total_ops || allocated < total_ops || plain_open != 0) begin
      @(negedge clk);
      cycle++;
      if (cycle == reset_at) begin
        apply_reset();
      end
      alloc_rate = hot ? 100 : ((cycle / 3000) % 3 == 0) ? 90 : 40;
      hold_rate  = ((cycle / 5000) % 2 == 1) ? 1 : 0;
      ready_rate = hot ? 100 : ((cycle / 2000) % 4 == 3) ? 30 : 85;
      hold_rate  = hot ? 0 : hold_rate;
      hold_rate  = idle_held ? 20 : hold_rate;

      // A held entry does not count as work of its handle, so its allocation must not cancel the
      // idle report of the check it meets
      if (idle_held_due == cycle) begin
        if (!(idle_valid && handle_index(idle_handle) == 2)) begin
          $error("handle 2 not reported idle after its last running op left, with a held op behind");
          errors++;
        end
        idle_held_cases++;
      end

      // outputs seen this cycle
      if (free_valid) begin
        frees++;
      end
      if (!alloc_ready) begin
        full_cycles++;
      end
      if (hold_valid[0]) begin
        hold_cycles++;
        hold_last = cycle;
      end
      if (park_valid) begin
        parks++;
      end
      if (unpark_valid) begin
        unparks++;
      end
      parked_now += int'(park_valid) - int'(unpark_valid);
      if (parked_now > parked_peak) begin
        parked_peak = parked_now;
      end
      if (parked_now > int'(ParkLimit)) begin
        $error("%0d entries parked, more than %0d", parked_now, ParkLimit);
        errors++;
      end
      if (idle_valid) begin
        h = handle_index(idle_handle);
        if (h < 0) begin
          $error("idle for unknown handle");
          errors++;
        end else begin
          for (int k = 0; k < arrivals[h].size(); k++) begin
            if (op_state[arrivals[h][k]] inside {OpQueued, OpHolding, OpFlight, OpAwait, OpMoved,
                                                 OpTracked}
                && !(op_state[arrivals[h][k]] == OpQueued && maybe_held(arrivals[h][k]))) begin
              $error("handle %0d idle while op %0d is in state %0d", h, arrivals[h][k],
                     op_state[arrivals[h][k]]);
              errors++;
            end
          end
          idles++;
        end
      end

      if (vacate) begin
        vacates++;
      end
      if (free_valid && free_tracked) begin
        tracked_frees[free_domain]++;
        if (tracked_frees[free_domain] > responded[free_domain]) begin
          $error("domain %0d quota of a tracked op released before its write response",
                 free_domain);
          errors++;
        end
      end
      if (fault_valid) begin
        if (fault_expect.size() == 0 || fault_expect[0] !== fault_handle) begin
          $error("unexpected fault of handle %h", fault_handle);
          errors++;
        end else begin
          void'(fault_expect.pop_front());
        end
      end
      if (err_valid && (err.code != ERR_MEM_WRITE || handle_index(err.addr) < 0)) begin
        $error("tracker error record %p", err);
        errors++;
      end

      done_valid = '0;
      move_done_valid = 1'b0;
      mem_rsp_valid = 1'b0;

      // Tracked writes leave the unit in order, the memory answers them in any order. An untracked
      // access can go ahead of a tracked write, and a request holds until it is taken.
      if (!req_open) begin
        req_plain = plain_req_q.size() != 0 && (track_req_q.size() == 0 || $urandom_range(1) == 0);
        req_open  = req_plain || track_req_q.size() != 0;
      end
      queue_req_valid = req_open;
      if (req_open && req_plain) begin
        queue_req = '0;
        queue_req.write = plain_req_q[0].write;
        queue_req.addr = aln_maddr_t'(36'h4000 + 36'(plain_req_q[0].number) * 36'h8);
        queue_req.bytes = MemLenWidth'(8);
        queue_req.tag = plain_req_q[0].tag;
      end else if (req_open) begin
        queue_req = '0;
        queue_req.write = 1'b1;
        queue_req.addr = aln_maddr_t'(handle_addr(op_handle[track_req_q[0]])) + 36'h800;
        queue_req.bytes = MemLenWidth'(8);
        queue_req.tag = MemTagWidth'(op_entry[track_req_q[0]]);
        queue_req.tag[TrackTagBit] = 1'b1;
      end
      mem_req_ready = ($urandom_range(99) < 70);

      // Stray read responses with tag bit 7, which no request of the unit carries
      if (mixed && allocated < total_ops && $urandom_range(99) < 2) begin
        memory_accept(plain_count++, MemTagWidth'(1 << TrackTagBit)
                      | MemTagWidth'($urandom_range(OtEntries - 1)), 1'b1, 1'b0);
        plain_open++;
      end

      // An untracked response that was not taken is offered again
      rsp_plain = rsp_hold;
      if (rsp_hold) begin
        mem_rsp_valid = 1'b1;
        mem_rsp = held_rsp;
      end
      for (int k = 0; k < mem_due.size() && !rsp_hold; k++) begin
        if (mem_due[k] <= cycle && $urandom_range(2) == 0) begin
          mem_rsp_valid = 1'b1;
          mem_rsp = '0;
          mem_rsp.write = mem_write[k];
          mem_rsp.tag = mem_tag[k];
          mem_rsp.last = 1'b1;
          mem_rsp.error = mem_error[k];
          rsp_plain = mem_plain[k];
          if (mem_plain[k]) begin
            mem_rsp.data = DataWidth'(PlainMark | 32'(mem_id[k]));
          end else begin
            response_order.push_back(mem_id[k]);
            responded[op_domain[mem_id[k]]]++;
            if (mem_error[k]) begin
              exp_status[mem_id[k]] = ST_MEM_ERROR;
              exp_result0[mem_id[k]] = '0;
              exp_result1[mem_id[k]] = '0;
              fault_expect.push_back(handle_addr(op_handle[mem_id[k]]));
              track_errors++;
            end
            op_state[mem_id[k]] = OpFinished;
          end
          mem_id.delete(k);
          mem_tag.delete(k);
          mem_due.delete(k);
          mem_error.delete(k);
          mem_plain.delete(k);
          mem_write.delete(k);
          break;
        end
      end


      // Quiet: nothing in flight but parked entries
      if (completed + parked_now == allocated && !alloc_valid && !park_valid && !unpark_valid
          && !disp_valid && !result_valid) begin
        quiet_cycles++;
      end else begin
        quiet_cycles = 0;
      end

      // new command, held while it waits
      if (alloc_valid && !alloc_taken) begin
        alloc_valid = 1'b1;
      end else if (reserve && allocated < total_ops) begin
        if (quiet_cycles >= reserve_script[allocated].quiet) begin
          cmd = '0;
          cmd.opcode = reserve_script[allocated].opcode;
          cmd.handle = handle_addr(2);
          cmd.operand0 = 64'(allocated);
          cmd.wait_budget = WaitBudgetWidth'(FloodBudget);
          cmd.domain = aln_domain_t'(allocated % Domains);
          if (cmd.opcode == OP_ENQ_PTR) begin
            cmd.src.tile = 7'd110;
            cmd.src.core = 4'(enq_count);
            cmd.slot = 4'(enq_count >> 4);
            enq_count++;
          end else begin
            cmd.src.tile = 7'(reserve_script[allocated].source);
            cmd.slot = 4'(allocated);
          end
          reserve_id[int'({cmd.src.tile, cmd.src.core, cmd.slot})] = allocated;
          op_handle[allocated] = 2;
          op_opcode[allocated] = cmd.opcode;
          op_budget[allocated] = int'(cmd.wait_budget);
          op_domain[allocated] = cmd.domain;
          op_first_sent[allocated] = 1'b0;
          op_parked_once[allocated] = 1'b0;
          alloc_cmd = cmd;
          alloc_valid = 1'b1;
          quiet_cycles = 0;
        end else begin
          alloc_valid = 1'b0;
        end
      end else if (flood && allocated < total_ops) begin
        // Dequeues on empty queues first. The first enqueue waits until every dequeue has parked
        // or been refused, so the refusals are exactly the dequeues past the limit.
        if (allocated != int'(FloodDeqs) || refusals + parked_now == int'(FloodDeqs)) begin
          h = (park_quota > 0) ? 2 : 2 + allocated % 4;
          cmd = '0;
          cmd.opcode = (allocated < int'(FloodDeqs)) ? OP_DEQ_PTR : OP_ENQ_PTR;
          cmd.handle = handle_addr(h);
          cmd.operand0 = 64'(allocated);
          cmd.wait_budget = WaitBudgetWidth'(FloodBudget);
          cmd.domain = (park_quota > 0) ? '0 : aln_domain_t'(allocated % Domains);
          cmd.src.tile = 7'(allocated >> 8);
          cmd.src.core = 4'(allocated >> 4);
          cmd.slot = 4'(allocated);
          op_handle[allocated] = h;
          op_opcode[allocated] = cmd.opcode;
          op_budget[allocated] = int'(cmd.wait_budget);
          op_domain[allocated] = cmd.domain;
          op_first_sent[allocated] = 1'b0;
          op_parked_once[allocated] = 1'b0;
          alloc_cmd = cmd;
          alloc_valid = 1'b1;
        end else begin
          alloc_valid = 1'b0;
        end
      end else if (idle_held && allocated < total_ops && hold_valid[0]
                   && u_dut.u_events.idle_check_q
                   && handle_index(u_dut.u_events.idle_handle_q) == 2) begin
        // Timed on the check register, since the test needs the allocation in exactly that cycle
        idle_held_try = 1'b1;
        for (int k = 0; k < arrivals[2].size(); k++) begin
          if (!(op_state[arrivals[2][k]] inside {OpNone, OpFinished})) begin
            idle_held_try = 1'b0;
          end
        end
        // A finished op keeps its entry until its result is queued, and results of one handle can
        // be queued out of order. The model cannot see when that happens, so we also wait until
        // no completed entry of the handle is left in the table.
        for (int i = 0; i < OtEntries; i++) begin
          if (u_dut.is_complete[i] && handle_index(u_dut.handle_q[i]) == 2) begin
            idle_held_try = 1'b0;
          end
        end
        cmd = '0;
        cmd.opcode = OP_FETCH_ADD;
        cmd.handle = handle_addr(2);
        cmd.operand0 = 64'(allocated);
        cmd.length = LengthWidth'(allocated);
        cmd.domain = aln_domain_t'($urandom_range(Domains - 1));
        cmd.src.tile = 7'(allocated >> 8);
        cmd.src.core = 4'(allocated >> 4);
        cmd.slot = 4'(allocated);
        op_handle[allocated] = 2;
        op_opcode[allocated] = cmd.opcode;
        op_budget[allocated] = int'(cmd.wait_budget);
        op_domain[allocated] = cmd.domain;
        op_first_sent[allocated] = 1'b0;
        op_parked_once[allocated] = 1'b0;
        alloc_cmd = cmd;
        alloc_valid = 1'b1;
      end else if (!flood && allocated < total_ops && $urandom_range(99) < alloc_rate) begin
        h = hot ? 2 : $urandom_range(Handles - 1);
        // keep handle 2 clear of held ops so that it can drain during a hold
        if (idle_held && hold_valid[0] && h == 2) h = 1;
        cmd = '0;
        cmd.opcode = hot ? OP_FETCH_ADD : random_opcode(h);
        cmd.handle = handle_addr(h);
        cmd.operand0 = 64'(allocated);
        cmd.length = LengthWidth'(allocated);
        cmd.wait_budget = ($urandom_range(3) == 0) ? '0 : WaitBudgetWidth'($urandom_range(40, 1));
        cmd.domain = aln_domain_t'($urandom_range(Domains - 1));
        cmd.src.tile = 7'(allocated >> 8);
        cmd.src.core = 4'(allocated >> 4);
        cmd.slot = 4'(allocated);
        op_handle[allocated] = h;
        op_opcode[allocated] = cmd.opcode;
        op_budget[allocated] = int'(cmd.wait_budget);
        op_domain[allocated] = cmd.domain;
        op_first_sent[allocated] = 1'b0;
        op_parked_once[allocated] = 1'b0;
        alloc_cmd = cmd;
        alloc_valid = 1'b1;
      end else begin
        alloc_valid = 1'b0;
      end

      // cache hold on the set of handle 2
      if (!hold_valid[0] && $urandom_range(999) < hold_rate * 5) begin
        hold_valid[0] = 1'b1;
        hold_set[0] = dc_set_of(handle_addr(2));
        hold_start = cycle + 1;
      end else if (hold_valid[0] && !idle_held_try && $urandom_range(99) < 3) begin
        hold_valid[0] = 1'b0;
      end

      // execute units answer
      for (int s = 0; s < Sources; s++) begin
        for (int k = 0; k < jobs[s].size(); k++) begin
          if (jobs[s][k].due <= cycle) begin
            run_job(jobs[s][k], d, requeue, next);
            jobs[s].delete(k);
            if (requeue) begin
              jobs[s].push_back(next);
            end
            done[s] = d;
            done_valid[s] = 1'b1;
            break;
          end
        end
      end

      // transfers finish in any order
      for (int k = 0; k < moves.size(); k++) begin
        if (move_due[k] <= cycle) begin
          move_done_valid = 1'b1;
          move_done.entry = op_entry[moves[k]];
          move_done.error = 1'b0;
          move_done.bytes = LengthWidth'(moves[k]);
          if (op_state[moves[k]] == OpAwait) begin
            op_state[moves[k]] = OpMoved;
          end
          moves.delete(k);
          move_due.delete(k);
          break;
        end
      end

      disp_ready   = ($urandom_range(99) < ready_rate);
      result_ready = ($urandom_range(99) < ready_rate);
      if (mixed) begin
        queue_rsp_ready = ($urandom_range(99) < 75);
      end

      // handshakes at the coming edge
      #1;
      alloc_taken = alloc_valid && alloc_ready;
      if (idle_held_try && alloc_taken) begin
        idle_held_due = cycle + 1;
      end
      idle_held_try = 1'b0;
      if (track && !track_room) track_full_cycles++;
      if (mem_rsp_valid && !rsp_plain && !mem_rsp_ready) begin
        $error("tracked write response not taken");
        errors++;
      end
      if (queue_rsp_valid && !(mem_rsp_valid && rsp_plain)) begin
        $error("a response the memory sent as tracked reached the queue manager side: %p",
               queue_rsp);
        errors++;
      end

      // An untracked response passes when the queue manager side takes it, and only then
      if (mem_rsp_valid && rsp_plain) begin
        plain_kind_e kind;
        kind = plain_kind(mem_rsp.write, mem_rsp.tag);
        if (!queue_rsp_valid || queue_rsp !== mem_rsp) begin
          $error("untracked %s response %0d (tag %h) not passed to the queue manager side as sent",
                 kind.name(), mem_rsp.data[31:0] & ~PlainMark, mem_rsp.tag);
          errors++;
        end
        if (mem_rsp_ready != queue_rsp_ready) begin
          $error("untracked %s response %0d (tag %h): memory ready %0b, queue ready %0b",
                 kind.name(), mem_rsp.data[31:0] & ~PlainMark, mem_rsp.tag, mem_rsp_ready,
                 queue_rsp_ready);
          errors++;
        end
        if (mem_rsp_ready) begin
          rsp_hold = 1'b0;
          plain_open--;
          if (queue_rsp_valid && queue_rsp_ready) begin
            plain_passed[kind]++;
            if (tracked_out() != 0) plain_beside_tracked[kind]++;
          end else begin
            plain_lost++;
          end
        end else begin
          rsp_hold = 1'b1;
          held_rsp = mem_rsp;
        end
      end

      if (queue_req_valid && queue_req_ready) begin
        req_open = 1'b0;
        if (req_plain) begin
          if (!mem_req_valid || !mem_req_ready || mem_req !== queue_req) begin
            $error("untracked request %p not passed on unchanged", queue_req);
            errors++;
          end
          memory_accept(plain_req_q[0].number, mem_req.tag, 1'b1, mem_req.write);
          void'(plain_req_q.pop_front());
        end else begin
          if (!mem_req_valid || !mem_req_ready || !mem_req.tag[TrackTagBit]) begin
            $error("tracked write accepted but not passed on");
            errors++;
          end
          memory_accept(track_req_q.pop_front(), mem_req.tag, 1'b0, 1'b1);
        end
      end
      if (result_valid && result_ready) begin
        check_result(result);
      end
      if (disp_valid && disp_ready) begin
        on_dispatch(disp);
      end
      if (alloc_taken) begin
        op_state[allocated] = OpQueued;
        op_alloc_cycle[allocated] = cycle;
        arrivals[op_handle[allocated]].push_back(allocated);
        live_per_domain[op_domain[allocated]]++;
        allocated++;
      end
    end

    // drain the pulses
    repeat (20)
    @(negedge clk) begin
      frees += int'(free_valid);
      parks += int'(park_valid);
      unparks += int'(unpark_valid);
    end
    if (frees < completed || frees > completed + dropped) begin
      $error("%0d frees for %0d results and %0d operations lost to reset", frees, completed,
             dropped);
      errors++;
    end
    if (reset_at == 0 && parks != unparks) begin
      $error("%0d parks but %0d unparks", parks, unparks);
      errors++;
    end
    for (int k = 0; k < Domains; k++) begin
      if (occupancy[k] != '0) begin
        $error("domain %0d occupancy %0d at the end", k, occupancy[k]);
        errors++;
      end
    end
    $display("entries %0d full cycles %0d hold cycles %0d idle pulses %0d", OtEntries, full_cycles,
             hold_cycles, idles);
    if (idle_held) begin
      $display("%0d held allocations met the idle check of their handle", idle_held_cases);
      if (idle_held_cases == 0) begin
        $error("no held allocation met an idle check");
        errors++;
      end
    end
    $display(
        "ops %0d lost to reset %0d seconds %0d parks %0d wakes %0d timeouts %0d cancels %0d refusals %0d",
        total_ops, dropped, seconds, parks, wakes, timeouts, cancels, refusals);
    if (hot) begin
      // One handle, execute answering in one cycle: the table's own share of the loop
      $display("hot handle: %0d dispatches, %0.2f cycles apart", hot_dispatches,
               real'(hot_last - hot_first) / real'(hot_dispatches - 1));
      if (hot_last - hot_first > longint'(hot_dispatches - 1) * HotInterval) begin
        $error("hot handle dispatches more than %0d cycles apart", HotInterval);
        errors++;
      end
    end else if (flood) begin
      // The table holds exactly the limit of waiters, refuses the rest and wakes every waiter
      $display("flood: peak %0d parked, limit %0d, quota %0d", parked_peak, flood_limit,
               park_quota);
      if (parked_peak != flood_limit || refusals != int'(FloodDeqs) - flood_limit
          || dequeued != flood_limit || timeouts != 0) begin
        $error("flood: peak %0d refusals %0d dequeued %0d timeouts %0d", parked_peak, refusals,
               dequeued, timeouts);
        errors++;
      end
      if (park_quota > 1 && first_dequeue != 0) begin
        $error("flood: the first enqueue woke op %0d, not the oldest waiter", first_dequeue);
        errors++;
      end
    end else if (reserve) begin
      for (int k = 0; k < int'(reserve_script.size()); k++) begin
        if (seen_status[k] != reserve_script[k].status) begin
          $error("reserve: op %0d of source %0d completed %s, expected %s", k,
                 reserve_script[k].source, seen_status[k].name(), reserve_script[k].status.name());
          errors++;
        end
      end
      $display("reserve: %0d ops, peak %0d parked, %0d refusals", reserve_script.size(),
               parked_peak, refusals);
    end else if (track) begin
      $display("tracker: %0d tracked, %0d write errors (%0d of DEQs), %0d vacated, %0d cycles full",
               tracked, track_errors, deq_errors, vacates, track_full_cycles);
      if (mixed) begin
        // Every kind of untracked access must have passed while a tracked write was out
        for (int k = 0; k < PlainKinds; k++) begin
          plain_kind_e kind;
          kind = plain_kind_e'(k);
          $display("untracked %s: %0d passed, %0d while a tracked write was out", kind.name(),
                   plain_passed[k], plain_beside_tracked[k]);
          if (plain_beside_tracked[k] == 0) begin
            $error("untracked %s never passed while a tracked write was out", kind.name());
            errors++;
          end
        end
        if (plain_lost != 0 || plain_open != 0 || plain_req_q.size() != 0) begin
          $error("untracked: %0d of %0d responses lost, %0d open", plain_lost, plain_count,
                 plain_open);
          errors++;
        end
      end
      if ($test$plusargs("TRACK_FULL") && track_full_cycles == 0) begin
        $error("tracker: never full, so its last slot was not used");
        errors++;
      end
      for (int k = 0; k < Domains; k++) begin
        if (tracked_frees[k] != responded[k]) begin
          $error("domain %0d: %0d tracked results released, %0d responses", k, tracked_frees[k],
                 responded[k]);
          errors++;
        end
      end
      if (tracked == 0 || vacates != tracked || fault_expect.size() != 0
          || (track_error_pct > 0 && track_errors == 0)) begin
        $error("tracker: %0d vacated, %0d faults missing", vacates, fault_expect.size());
        errors++;
      end
      if (track_error_pct > 0 && deq_errors == 0) begin
        $error("tracker: no DEQ second phase ended MEM_ERROR");
        errors++;
      end
    end
    if (take_live != 0 || (take_seen == 0 && !hot)) begin
      $error("%0d entries that take a buffer or slot left without their flag, %0d seen", take_live,
             take_seen);
      errors++;
    end
    if (!hot && !flood && !reserve && (parks == 0 || wakes == 0 || timeouts == 0 || seconds == 0)) begin
      $error("a feature was not exercised");
      errors++;
    end
    if (graph_mode) begin
      $display("graph commands out at once: at most %0d", graph_peak);
      if (graph_peak < int'(EngineCmds)) begin
        $error("the graph unit never filled (%0d of %0d)", graph_peak, EngineCmds);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
