// Completion tracker bench: results behind earlier tracked writes of their handle
//
// The bench plays the queue manager (a tracked write per decision on one of a few handles, the
// snapshot of the handle's open writes taken from its own records, the take one cycle later and
// the write in take order) and a memory that answers out of order with SLVERR on a share of the
// writes. Some decisions are completions without a write, and some reserve a slot that a later
// completion takes without room, as the response side does. The ordering table's token holders
// come and go at random. Every result is checked against the records: it leaves after its own
// write and after every write of its handle that was open at its decision, and it is MEM_ERROR
// exactly when one of those failed or a failed write of the handle was still held when it was
// decided. A failed write is held until its result has left and the token holder of its handle at
// the fault mark has let go.
module tb_order_track;
  import aln_pkg::*;

  localparam int unsigned Handles = 3;
  localparam int unsigned MaxOps = 8192;
  localparam int unsigned IdBits = $bits(aln_core_id_t) + SlotWidth;
  localparam int unsigned EntriesPerHandle = 4;
  // Cycles from a failed response to the capture of the token holder
  localparam int unsigned MarkDelay = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  // The steps after a falling edge take up to five 1-unit delays. With a half period of 5 the last
  // one ended on the rising edge, and Verilator then dropped that edge in the tracker, so the half
  // period is kept longer than the steps.
  always #10 clk = !clk;

  // DUT ports
  logic take_valid;
  aln_result_t take_result;
  aln_domain_t take_domain;
  aln_gaddr_t take_handle;
  logic room;
  aln_gaddr_t watch_handle;
  aln_track_watch_t watch;
  aln_track_dep_t take_dep;
  logic req_valid_in, req_ready_out, req_valid_out, req_ready_in;
  aln_mem_req_t req_in, req_out;
  logic rsp_valid_in, rsp_ready_out, rsp_valid_out;
  aln_mem_rsp_t rsp_in, rsp_out;
  logic ready, pick;
  aln_domain_t ready_domain;
  aln_gaddr_t ready_handle;
  aln_result_t result;
  logic probe_hit;
  logic fault_valid;
  aln_gaddr_t fault_handle;
  logic err_valid;
  aln_err_t err;
  logic [TrackIdxWidth:0] busy_count;
  logic drop_valid;
  aln_gaddr_t drop_handle;
  aln_gaddr_t hold_handle;
  logic hold_hit;
  logic [OtEntries-1:0] exec;
  aln_gaddr_t mark_handle;
  logic [OtEntries-1:0] mark_holders;

  aln_order_track u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .take_valid_i  (take_valid),
      .take_result_i (take_result),
      .take_domain_i (take_domain),
      .take_handle_i (take_handle),
      .room_o        (room),
      .watch_handle_i(watch_handle),
      .watch_o       (watch),
      .take_dep_i    (take_dep),
      .drop_valid_i  (drop_valid),
      .drop_handle_i (drop_handle),
      .hold_handle_i (hold_handle),
      .hold_hit_o    (hold_hit),
      .req_valid_i   (req_valid_in),
      .req_i         (req_in),
      .req_ready_o   (req_ready_out),
      .req_valid_o   (req_valid_out),
      .req_o         (req_out),
      .req_ready_i   (req_ready_in),
      .rsp_valid_i   (rsp_valid_in),
      .rsp_i         (rsp_in),
      .rsp_ready_o   (rsp_ready_out),
      .rsp_valid_o   (rsp_valid_out),
      .rsp_o         (rsp_out),
      .rsp_ready_i   (1'b1),
      .ready_o       (ready),
      .ready_domain_o(ready_domain),
      .ready_handle_o(ready_handle),
      .pick_i        (pick),
      .result_o      (result),
      .probe_handle_i('0),
      .probe_hit_o   (probe_hit),
      .exec_i        (exec),
      .mark_handle_o (mark_handle),
      .mark_holders_i(mark_holders),
      .fault_valid_o (fault_valid),
      .fault_handle_o(fault_handle),
      .err_valid_o   (err_valid),
      .err_o         (err),
      .busy_count_o  (busy_count)
  );

  // Records of the operations
  int op_handle[MaxOps];
  int op_slot[MaxOps];
  bit op_taken[MaxOps];
  bit op_answered[MaxOps];
  bit op_failed[MaxOps];
  bit op_done[MaxOps];
  bit op_doomed[MaxOps];
  bit op_dropped[MaxOps];
  longint op_picked_at[MaxOps];
  int op_deps[MaxOps][$];
  bit op_bare[MaxOps];
  longint op_failed_at[MaxOps];
  int op_holder[MaxOps];
  longint op_hold_end[MaxOps];

  // Token holders of the handles, as ordering table entries
  int holder_of[Handles];
  int reserved = 0;
  int reserve_uses = 0;
  int bare_ops = 0;
  int holder_waits = 0;

  int slot_owner[TrackEntries];
  int write_queue[$];
  int ops = 0;
  int total_ops = 2000;
  int error_pct = 10;
  int lat_min = 5;
  int lat_max = 60;
  int finished = 0;
  int waited = 0;
  int doomed = 0;
  int faults_seen = 0;
  int faults_expected = 0;
  int drop_pending = -1;
  bit check_hold = 1'b0;
  int drop_every = 200;
  int hold_checks = 0;

  // Fill windows: writes held until every slot waits for its write, then picks held until every
  // write is answered
  int fill_every = 0;
  int fill_phase = 0;
  longint fill_start = 0;
  int order_fills = 0;
  int ready_fills = 0;

  typedef struct {
    int     slot;
    longint due;
  } mem_pending_t;
  mem_pending_t mem_queue[$];

  function automatic aln_gaddr_t handle_addr(int h);
    return aln_gaddr_t'(48'h0010_0000_0040 + 48'(h) * 48'h40);
  endfunction

  function automatic int id_of(aln_result_t res);
    return int'({res.dst, res.slot});
  endfunction

  // A failed write stays visible until its result has left and the holder of its handle's token
  // at the mark has let go, or until its handle is invalidated. The slot frees in the second cycle
  // after the later of the two.
  function automatic bit held_failure(int op);
    longint last;
    if (op_dropped[op] || !op_failed[op]) return 1'b0;
    if (!op_done[op] || op_hold_end[op] < 0) return 1'b1;
    last = (op_hold_end[op] > op_picked_at[op]) ? op_hold_end[op] : op_picked_at[op];
    return cycle < last + 2;
  endfunction

  function automatic int holder_handle(int entry);
    return entry / EntriesPerHandle;
  endfunction

  // Token holders change at random, with a cycle between two holders of one entry
  task automatic drive_tokens();
    for (int h = 0; h < Handles; h++) begin
      if (holder_of[h] >= 0) begin
        if ($urandom_range(7) == 0) holder_of[h] = -1;
      end else if ($urandom_range(5) == 0) begin
        holder_of[h] = h * EntriesPerHandle + $urandom_range(EntriesPerHandle - 1);
      end
    end
    exec = '0;
    for (int h = 0; h < Handles; h++) begin
      if (holder_of[h] >= 0) exec[holder_of[h]] = 1'b1;
    end
    mark_holders = '0;
    for (int h = 0; h < Handles; h++) begin
      if (holder_of[h] >= 0 && mark_handle == handle_addr(h)) mark_holders[holder_of[h]] = 1'b1;
    end
    // The capture of the holder, and the holders letting go
    for (int k = 0; k < ops; k++) begin
      if (!op_failed[k] || op_hold_end[k] >= 0) continue;
      if (cycle == op_failed_at[k] + MarkDelay) begin
        op_holder[k] = holder_of[op_handle[k]];
        if (op_holder[k] < 0) op_hold_end[k] = cycle;
        else holder_waits++;
      end else if (cycle > op_failed_at[k] + MarkDelay && !exec[op_holder[k]]) begin
        op_hold_end[k] = cycle;
      end
    end
  endtask

  // Decision of the modelled queue manager, one cycle ahead of its take
  bit decide_q = 1'b0;
  int decided_op;
  aln_track_dep_t decided_dep;
  bit pick_q = 1'b0;
  bit reserve_q = 1'b0;
  bit unreserve_q = 1'b0;

  task automatic decide(int op);
    int h;
    aln_track_dep_t expected;
    h = $urandom_range(Handles - 1);
    op_handle[op] = h;
    watch_handle = handle_addr(h);
    #1;
    expected = '0;
    for (int k = 0; k < op; k++) begin
      if (op_handle[k] != h || !op_taken[k]) continue;
      if (take_valid && k == decided_op && !op_bare[k]) begin
        expected.open[watch.take_slot] = 1'b1;
        op_deps[op].push_back(k);
      end else if (!op_answered[k]) begin
        expected.open[op_slot[k]] = 1'b1;
        op_deps[op].push_back(k);
      end
      if (held_failure(k)) expected.doomed = 1'b1;
    end
    begin
      logic [TrackEntries-1:0] seen;
      seen = watch.open;
      if (take_valid && op_handle[decided_op] == h && !op_bare[decided_op]) begin
        seen[watch.take_slot] = 1'b1;
      end
      if (seen != expected.open || watch.failed != expected.doomed) begin
        $error("op %0d handle %0d: watch open %h failed %0d, expected %h %0d", op, h, seen,
               watch.failed, expected.open, expected.doomed);
        errors++;
      end
    end
    op_doomed[op] = expected.doomed;
    decided_dep = expected;
  endtask

  initial begin
    void'($value$plusargs("OPS=%d", total_ops));
    void'($value$plusargs("ERRORS=%d", error_pct));
    void'($value$plusargs("MEM_MIN=%d", lat_min));
    void'($value$plusargs("MEM_MAX=%d", lat_max));
    void'($value$plusargs("DROP_EVERY=%d", drop_every));
    void'($value$plusargs("FILL_EVERY=%d", fill_every));
    check_hold = $test$plusargs("HOLD");
    if (total_ops > MaxOps) total_ops = MaxOps;
    take_valid = 1'b0;
    take_result = '0;
    take_domain = '0;
    take_handle = '0;
    watch_handle = '0;
    take_dep = '0;
    req_valid_in = 1'b0;
    req_in = '0;
    req_ready_in = 1'b0;
    rsp_valid_in = 1'b0;
    rsp_in = '0;
    pick = 1'b0;
    drop_valid = 1'b0;
    drop_handle = '0;
    hold_handle = '0;
    exec = '0;
    mark_holders = '0;
    foreach (holder_of[h]) holder_of[h] = -1;
    foreach (op_hold_end[k]) op_hold_end[k] = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while ((finished < total_ops || mem_queue.size() > 0) && cycle < 400000) begin
      bit room_seen;
      @(negedge clk);
      cycle++;
      drive_tokens();

      // Fill window steps
      if (fill_every > 0) begin
        if (fill_phase == 0 && cycle % fill_every == 0 && ops + TrackEntries < total_ops) begin
          fill_phase = 1;
          fill_start = cycle;
        end else if (fill_phase == 1 && write_queue.size() == TrackEntries) begin
          fill_phase = 2;
          order_fills++;
        end else if (fill_phase == 2 && write_queue.size() == 0 && mem_queue.size() == 0) begin
          fill_phase = 3;
          ready_fills++;
        end else if (fill_phase == 3 || cycle > fill_start + 4 * fill_every) begin
          fill_phase = 0;
        end
      end

      // Hold of a DESC_INVALIDATE: the handle has a write that was taken and is not answered
      if (check_hold) begin
        int h;
        bit expect_hit;
        h = $urandom_range(Handles - 1);
        hold_handle = handle_addr(h);
        expect_hit = 1'b0;
        for (int k = 0; k < ops; k++) begin
          if (op_handle[k] == h && op_taken[k] && !op_answered[k]) expect_hit = 1'b1;
        end
        #1;
        if (hold_hit != expect_hit) begin
          $error("handle %0d hold hit %0d, expected %0d", h, hold_hit, expect_hit);
          errors++;
        end
        if (expect_hit) hold_checks++;
      end

      // Result of the previous cycle's pick
      if (pick_q) begin
        int op;
        bit expect_error;
        op = id_of(result);
        expect_error = op_failed[op] || op_doomed[op];
        if (!op_taken[op] || op_done[op]) begin
          $error("result for op %0d that is not waiting", op);
          errors++;
        end
        if (!op_answered[op]) begin
          $error("op %0d left before its write was answered", op);
          errors++;
        end
        for (int i = 0; i < op_deps[op].size(); i++) begin
          if (!op_answered[op_deps[op][i]]) begin
            $error("op %0d left before the earlier write of op %0d", op, op_deps[op][i]);
            errors++;
          end
          if (op_failed[op_deps[op][i]]) expect_error = 1'b1;
        end
        if (expect_error != (result.status == ST_MEM_ERROR)) begin
          $error("op %0d completed %s, expected error %0d", op, result.status.name(),
                 expect_error);
          errors++;
        end
        if (!expect_error && result.result0 != 64'(op)) begin
          $error("op %0d completed with result %h", op, result.result0);
          errors++;
        end
        if (op_bare[op] && op_failed[op]) begin
          $error("op %0d without a write has a write error", op);
          errors++;
        end
        if (err_valid != op_failed[op]) begin
          $error("op %0d logged %0d, own error %0d", op, err_valid, op_failed[op]);
          errors++;
        end
        if (op_deps[op].size() > 0) waited++;
        if (expect_error && !op_failed[op]) doomed++;
        op_done[op] = 1'b1;
        op_picked_at[op] = cycle - 1;
        finished++;
      end
      if (fault_valid) faults_seen++;

      // Responses in any order once due
      rsp_valid_in = 1'b0;
      rsp_in = '0;
      foreach (mem_queue[i]) begin
        if (mem_queue[i].due <= cycle && $urandom_range(1) == 0) begin
          int op;
          op = slot_owner[mem_queue[i].slot];
          rsp_valid_in = 1'b1;
          rsp_in.write = 1'b1;
          rsp_in.last = 1'b1;
          rsp_in.tag = (MemTagWidth'(1) << TrackTagBit) | MemTagWidth'(mem_queue[i].slot);
          rsp_in.error = $urandom_range(99) < error_pct;
          op_answered[op] = 1'b1;
          op_failed[op] = rsp_in.error;
          op_failed_at[op] = cycle;
          if (rsp_in.error) faults_expected++;
          mem_queue.delete(i);
          break;
        end
      end

      // Take of the previous decision
      room_seen = room;
      take_valid = 1'b0;
      if (decide_q) begin
        take_valid = 1'b1;
        take_handle = handle_addr(op_handle[decided_op]);
        take_domain = '0;
        take_result = '0;
        {take_result.dst, take_result.slot} = IdBits'(decided_op);
        take_result.opcode = OP_ENQ_PTR;
        take_result.status = ST_OK;
        take_result.result0 = 64'(decided_op);
        take_dep = decided_dep;
        take_dep.no_write = op_bare[decided_op];
      end else begin
        take_dep = '0;
      end
      take_dep.reserve = reserve_q;
      take_dep.unreserve = unreserve_q;
      if (reserve_q) reserved++;
      if (unreserve_q) reserved--;
      #1;
      if (take_valid) begin
        op_slot[decided_op] = int'(watch.take_slot);
        op_taken[decided_op] = 1'b1;
        slot_owner[watch.take_slot] = decided_op;
        if (op_bare[decided_op]) op_answered[decided_op] = 1'b1;
        else write_queue.push_back(decided_op);
      end

      // Next decision, while the tracker showed room: a tracked write, a completion without a
      // write, or an access answered elsewhere that reserves a slot. A completion that uses a
      // reservation needs no room, and a reservation can also end without its slot.
      decide_q = 1'b0;
      reserve_q = 1'b0;
      unreserve_q = 1'b0;
      if (fill_phase != 0) begin
        if (reserved > 0) begin
          unreserve_q = 1'b1;
        end else if (fill_phase == 1 && ops < total_ops && room_seen) begin
          op_bare[ops] = 1'b0;
          decide(ops);
          decided_op = ops;
          decide_q = 1'b1;
          ops++;
        end
      end else if (ops < total_ops && reserved > 0 && $urandom_range(99) < 8) begin
        op_bare[ops] = 1'b1;
        decide(ops);
        decided_op = ops;
        decide_q = 1'b1;
        unreserve_q = 1'b1;
        reserve_uses++;
        bare_ops++;
        ops++;
      end else if (reserved > 0 && (ops >= total_ops || $urandom_range(99) < 3)) begin
        unreserve_q = 1'b1;
      end else if (ops < total_ops && room_seen && $urandom_range(99) < 60) begin
        if ($urandom_range(99) < 10) begin
          reserve_q = 1'b1;
        end else begin
          op_bare[ops] = $urandom_range(99) < 20;
          if (op_bare[ops]) bare_ops++;
          decide(ops);
          decided_op = ops;
          decide_q = 1'b1;
          ops++;
        end
      end

      // Invalidate of a handle now and then, which ends the linger of its failed writes from the
      // decision after next
      if (drop_pending >= 0) begin
        for (int k = 0; k < ops; k++) begin
          if (op_handle[k] == drop_pending && op_done[k]) op_dropped[k] = 1'b1;
        end
      end
      drop_pending = -1;
      drop_valid = $urandom_range(drop_every - 1) == 0;
      drop_handle = '0;
      if (drop_valid) begin
        drop_pending = $urandom_range(Handles - 1);
        drop_handle = handle_addr(drop_pending);
      end

      // Writes in take order
      req_valid_in = fill_phase != 1 && write_queue.size() > 0 && $urandom_range(3) != 0;
      req_in = '0;
      if (req_valid_in) begin
        req_in.write = 1'b1;
        req_in.bytes = MemLenWidth'(8);
        req_in.tag = MemTagWidth'(1) << TrackTagBit;
      end
      req_ready_in = $urandom_range(4) != 0;
      #1;
      if (req_valid_out && req_ready_in) begin
        if (!req_out.tag[TrackTagBit] || int'(req_out.tag[TrackIdxWidth-1:0])
            != op_slot[write_queue[0]]) begin
          $error("write of op %0d went out with tag %h", write_queue[0], req_out.tag);
          errors++;
        end
        mem_queue.push_back('{slot: op_slot[write_queue[0]],
                              due: cycle + longint'($urandom_range(lat_max, lat_min))});
        void'(write_queue.pop_front());
      end

      // Picks
      pick = 1'b0;
      #1;
      if (ready && fill_phase != 2 && $urandom_range(2) != 0) pick = 1'b1;
      pick_q = pick;
    end

    // Token holders let go, so that every linger ends, and the reservations left are given back
    foreach (holder_of[h]) holder_of[h] = -1;
    exec = '0;
    mark_holders = '0;
    take_valid = 1'b0;
    pick = 1'b0;
    rsp_valid_in = 1'b0;
    req_valid_in = 1'b0;
    while (reserved > 0) begin
      @(negedge clk);
      take_dep = '0;
      take_dep.unreserve = 1'b1;
      reserved--;
    end
    @(negedge clk);
    take_dep = '0;
    repeat (10) @(negedge clk);
    if (fault_valid) faults_seen++;
    if (finished != total_ops) begin
      $error("%0d of %0d results came out", finished, total_ops);
      errors++;
    end
    if (faults_seen != faults_expected) begin
      $error("%0d faults sent for %0d failed writes", faults_seen, faults_expected);
      errors++;
    end
    if (busy_count != '0 || room !== 1'b1) begin
      $error("tracker not idle at the end: busy count %0d room %0d", busy_count, room);
      errors++;
    end
    $display("ops %0d, %0d waited for earlier writes, %0d doomed, %0d failed writes", total_ops,
             waited, doomed, faults_expected);
    $display("%0d without a write, %0d on a reservation, %0d failed writes held for a holder",
             bare_ops, reserve_uses, holder_waits);
    if (bare_ops == 0 || reserve_uses == 0 || (error_pct > 0 && holder_waits == 0)) begin
      $error("a kind of operation did not occur");
      errors++;
    end
    if (check_hold) $display("%0d cycles with an open write of the held handle", hold_checks);
    if (fill_every > 0) begin
      $display("%0d fills of the write order, %0d of the answered writes", order_fills,
               ready_fills);
      if (order_fills == 0 || ready_fills == 0) begin
        $error("no fill window completed");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
