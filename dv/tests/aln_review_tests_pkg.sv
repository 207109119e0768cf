// Top-level tests of the design review cases: order after a failing write, graph grants, stray
// DATA, the error log under load, tracked writes, memory port places and waiting places
package aln_review_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_notify_tests_pkg::*;
  import aln_error_tests_pkg::*;

  localparam logic [3:0] CodeReadError = 4'd5;
  localparam logic [3:0] CodeWriteError = 4'd6;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned DataBodyBits = 90;
  localparam int unsigned EngineSlot = 8;
  // Wait budget of the waiting operations, in units of 16 cycles
  localparam int unsigned LongBudget = 60000;
  // Hold of a refused source, in cycles during which a place is free
  localparam int unsigned HoldCycles = 2048;
  localparam int unsigned BurstBeats = 256 / DataBytes;
  localparam longint unsigned TopAddress = 64'h0000_ffff_ffff_ffff;

  // Environment

  task automatic memory_latency(int latency);
    g_mem_fixed_latency = latency;
    for (int t = 0; t < g_num_tiles; t++) drivers[t].coal_timeout = 64 + 2 * latency;
  endtask

  task automatic set_quota(int domain, int quota);
    for (int t = 0; t < g_num_tiles; t++) priv_wr(t, PRIV_DOM_QUOTA, 64'(quota) << (8 * domain));
  endtask

  task automatic clear_logs();
    for (int t = 0; t < g_num_tiles; t++) begin
      priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
      log_count[t] = 0;
    end
  endtask

  function automatic int waiting_limit();
    return OtEntries - Domains - 1;
  endfunction

  function automatic aln_gaddr_t slot_of(aln_gaddr_t ring, int index);
    return model.slot_addr(aln_ring_desc_t'(model.rd_line(ring)), 32'(index));
  endfunction

  function automatic aln_gaddr_t pool_array(aln_gaddr_t handle);
    aln_gaddr_t base;
    logic [31:0] top;
    logic [31:0] capacity;
    bit ok;
    model.pool_fields(model.rd_line(handle), base, top, capacity, ok);
    return base;
  endfunction

  task automatic wait_until_done(aln_cmd_rec rec, int limit = 40000);
    int waited;
    waited = 0;
    while (!rec.done && waited < limit) begin
      cycles(8);
      waited += 8;
    end
  endtask

  function automatic void expect_waiting(aln_cmd_rec rec, string label);
    if (rec.done) begin
      tb_error($sformatf("%s: %s completed %s instead of waiting", label, rec.describe(),
                         rec.status.name()));
    end
  endfunction

  function automatic void expect_zero_results(aln_cmd_rec rec, string label);
    if (rec.result0 != '0 || rec.result1[39:0] != '0) begin
      tb_error($sformatf("%s: %s completed with results %h %h, expected zero", label,
                         rec.describe(), rec.result0, rec.result1));
    end
  endfunction

  // Status of a command the test launched itself, MEM_ERROR with zero results
  function automatic void expect_doomed(aln_cmd_rec rec, string label);
    if (!rec.done) begin
      tb_error($sformatf("%s: %s never completed", label, rec.describe()));
      return;
    end
    expect_status(rec, ST_MEM_ERROR, label);
    if (rec.status == ST_MEM_ERROR) expect_zero_results(rec, label);
  endfunction

  // Launch word alone, for a command whose other registers were written before
  task automatic launch_word(aln_cmd_rec rec, int tag, output logic [1:0] resp);
    aln_launch_t word;
    aln_core_driver drv;
    drv = drivers[rec.tile];
    rec.async = 1'b1;
    rec.tag = tag;
    word = '0;
    word.opcode = rec.opcode;
    word.async = 1'b1;
    word.tag = 3'(tag);
    word.length = LengthWidth'(rec.length);
    word.wait_budget = WaitBudgetWidth'(rec.wait_budget);
    drv.async_recs[rec.core][tag] = rec;
    drv.tag_busy[rec.core][tag] = 1'b1;
    rec.launch_time = g_cycle;
    drv.write(rec.core * 16 + 2, drv.page_addr(rec.core, PG_LAUNCH), word, 1'b0, resp);
    rec.launched = (resp == RESP_OKAY);
  endtask

  task automatic stage_fields(aln_cmd_rec rec);
    logic [1:0] resp;
    aln_core_driver drv;
    drv = drivers[rec.tile];
    drv.write(rec.core * 16 + 2, drv.page_addr(rec.core, PG_HANDLE), 64'(rec.handle), 1'b0, resp);
    drv.write(rec.core * 16 + 2, drv.page_addr(rec.core, PG_OPERAND0), rec.operand0, 1'b0, resp);
    drv.write(rec.core * 16 + 2, drv.page_addr(rec.core, PG_OPERAND1), rec.operand1, 1'b0, resp);
    drv.write(rec.core * 16 + 2, drv.page_addr(rec.core, PG_OPERAND2), rec.operand2, 1'b0, resp);
  endtask

  // Counts the records of one code on a tile, all of them read from the log
  task automatic records_of(int tile, logic [3:0] code, output int found,
                            ref aln_log_rec_t recs[$]);
    int count;
    longint unsigned overflow;
    aln_log_rec_t rec;
    read_status(tile, count, overflow);
    found = 0;
    recs.delete();
    for (int i = 0; i < count && i < LogDepth; i++) begin
      read_record(tile, i, rec);
      if (rec.code == code) begin
        found++;
        recs.push_back(rec);
      end
    end
  endtask

  task automatic show_log(int tile, string label);
    int count;
    longint unsigned overflow;
    aln_log_rec_t rec;
    read_status(tile, count, overflow);
    $display("%s: tile %0d log %0d records, %0d not kept", label, tile, count, overflow);
    for (int i = 0; i < count && i < LogDepth; i++) begin
      read_record(tile, i, rec);
      $display("  code %0d t%0d.c%0d opcode %h address %h", rec.code, rec.tile, rec.core,
               rec.opcode, rec.address);
    end
  endtask

  // The record log of a tile holds exactly the given records, in any order
  task automatic expect_exact_log(int tile, string label, aln_log_rec_t expected[$]);
    int count;
    longint unsigned overflow;
    aln_log_rec_t rec;
    bit used[int];
    cycles(300);
    read_status(tile, count, overflow);
    if (count != expected.size() || overflow != 0) begin
      tb_error($sformatf("%s: tile %0d log holds %0d records and %0d not kept, expected %0d",
                         label, tile, count, overflow, expected.size()));
      show_log(tile, label);
      return;
    end
    for (int i = 0; i < count; i++) begin
      bit matched;
      read_record(tile, i, rec);
      matched = 1'b0;
      foreach (expected[k]) begin
        if (!matched && !used.exists(k) && expected[k].code == rec.code
            && expected[k].tile == rec.tile && expected[k].core == rec.core
            && expected[k].opcode == rec.opcode && expected[k].address == rec.address) begin
          used[k] = 1'b1;
          matched = 1'b1;
        end
      end
      if (!matched) begin
        tb_error($sformatf("%s: tile %0d record code %0d t%0d.c%0d opcode %h address %h is none %s",
                           label, tile, rec.code, rec.tile, rec.core, rec.opcode, rec.address,
                           "of the expected"));
        foreach (expected[k]) begin
          $display("  expected code %0d t%0d.c%0d opcode %h address %h", expected[k].code,
                   expected[k].tile, expected[k].core, expected[k].opcode, expected[k].address);
        end
      end
    end
  endtask

  function automatic aln_log_rec_t log_rec(logic [3:0] code, aln_gaddr_t address, int tile,
                                           int core, aln_opcode_e opcode);
    aln_log_rec_t rec;
    rec.code = code;
    rec.address = 64'(address);
    rec.tile = tile;
    rec.core = core;
    rec.opcode = 6'(opcode);
    return rec;
  endfunction

  // Order after a failing write

  // A failing slot write, then a dequeue decided long after its result, and the second phase of a
  // payload enqueue whose first phase went before a failing pool write and whose publish is
  // decided more than 64 cycles after that write's result left
  task automatic test_fault_late_decision();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_cmd_rec put;
    aln_cmd_rec take;
    aln_cmd_rec enq;
    aln_cmd_rec push;
    int routed;
    board.write_fault_strict = 1'b1;

    // Pointer ring, decision 300 cycles after the failed result
    ring = make_ring(1, 2, 1'b0, 8, 0);
    g_write_err[line_of(slot_of(ring, 0))] = 1'b1;
    put = cmd(0, 1, OP_ENQ_PTR, ring, 64'h4101);
    run_sync(put);
    g_write_err.delete();
    expect_doomed(put, "fault_late_decision failed slot write");
    cycles(300);
    take = cmd(0, 2, OP_DEQ_PTR, ring);
    run_sync(take);
    expect_doomed(take, "fault_late_decision dequeue 300 cycles later");
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));

    // Payload ENQ from tile 0 at 400-cycle memory. Its first phase has run once its first packet
    // reaches the home, and the POOL_PUSH whose array write fails goes then.
    ring = make_ring(1, 3, 1'b1, 2048, 4);
    source = alloc(0, 2048 + 64) + 8;
    poke_random(source, 2048);
    memory_latency(400);
    routed = g_bulk_routed.exists(1) ? g_bulk_routed[1] : 0;
    enq = cmd(0, 4, OP_ENQ, ring, 64'(source), '0, '0, 2048);
    launch_async(enq);
    while ((g_bulk_routed.exists(1) ? g_bulk_routed[1] : 0) == routed && !enq.done) cycles(1);

    // The rest of the payload waits in the mesh until 200 cycles after the push's result
    g_mesh_hold[1] = 1'b1;
    g_write_err[line_of(pool_array(ring))] = 1'b1;
    push = cmd(1, 5, OP_POOL_PUSH, ring, 64'(alloc(1, 2048)));
    run_sync(push);
    expect_doomed(push, "fault_late_decision failed pool write");
    cycles(200);
    routed = g_bulk_routed[1] - routed;
    g_mesh_hold[1] = 1'b0;
    wait_until_done(enq);
    g_write_err.delete();
    memory_latency(0);
    $display("fault_late_decision: %0d of 4 packets at the home by the push's result, %s %0d %s",
             routed, "enqueue completed", enq.complete_time - push.complete_time,
             "cycles after the push");
    if (enq.complete_time < push.complete_time + 200 + 400) begin
      tb_error("fault_late_decision: the enqueue ended too early to be decided after the push");
    end
    expect_doomed(enq, "fault_late_decision publish decided after the failed pool write");
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
    model.mask(enq.model_buffer, 2048);
    void'(board.check_all("fault_late_decision"));
    board.records.delete();
    board.write_fault_strict = 1'b0;
  endtask

  // Completions made at the decision behind a failing write: EMPTY, FULL, a list enqueue onto an
  // empty list and DENIED complete MEM_ERROR. A POOL_PUSH on a full pool right after a POOL_POP
  // whose read fails completes as decided, OK.
  task automatic test_fault_no_access();
    aln_gaddr_t ring;
    aln_gaddr_t list;
    aln_gaddr_t pool;
    aln_gaddr_t node;
    aln_gaddr_t region;
    aln_gaddr_t limit;
    aln_gaddr_t pushed;
    aln_pool_desc_t pool_desc;
    aln_cmd_rec first;
    aln_cmd_rec second;
    aln_cmd_rec third;
    board.write_fault_strict = 1'b1;
    memory_latency(400);

    // EMPTY: one core's ENQ_PTR, DEQ_PTR and DEQ_PTR on an empty ring
    ring = make_ring(1, 2, 1'b0, 8, 0);
    g_write_err[line_of(slot_of(ring, 0))] = 1'b1;
    first = cmd(1, 0, OP_ENQ_PTR, ring, 64'h5101);
    second = cmd(1, 0, OP_DEQ_PTR, ring);
    third = cmd(1, 0, OP_DEQ_PTR, ring);
    launch_async(first);
    launch_async(second);
    launch_async(third);
    wait_all_done();
    g_write_err.delete();
    expect_doomed(first, "fault_no_access failed slot write");
    expect_doomed(second, "fault_no_access dequeue of the failed slot");
    expect_doomed(third, "fault_no_access EMPTY behind the failed write");
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));

    // FULL: a ring of two slots, the second one's write fails and one more enqueue follows
    ring = make_ring(1, 1, 1'b0, 8, 0);
    run_sync(cmd(1, 1, OP_ENQ_PTR, ring, 64'h5201));
    g_write_err[line_of(slot_of(ring, 1))] = 1'b1;
    first = cmd(1, 1, OP_ENQ_PTR, ring, 64'h5202);
    second = cmd(1, 1, OP_ENQ_PTR, ring, 64'h5203);
    launch_async(first);
    launch_async(second);
    wait_all_done();
    g_write_err.delete();
    expect_doomed(first, "fault_no_access failed slot write of a full ring");
    expect_doomed(second, "fault_no_access FULL behind the failed write");
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));

    // A list enqueue onto an empty list behind a POOL_PUSH whose array write fails
    list = make_list(1, 1'b0, 8, 2);
    run_sync(cmd(1, 2, OP_POOL_POP, list));
    node = make_node(1);
    g_write_err[line_of(pool_array(list))] = 1'b1;
    first = cmd(1, 2, OP_POOL_PUSH, list, 64'(alloc(1, 64)));
    second = cmd(1, 2, OP_ENQ_PTR, list, 64'(node));
    launch_async(first);
    launch_async(second);
    wait_all_done();
    g_write_err.delete();
    expect_doomed(first, "fault_no_access failed pool write of a list");
    expect_doomed(second, "fault_no_access list enqueue onto the empty list behind it");
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, list));

    // A failing read decides nothing for the push behind it
    pool = make_pool(1, 4, 4, 64);
    g_read_err[line_of(pool_array(pool))] = 1'b1;
    first = cmd(1, 4, OP_POOL_POP, pool);
    second = cmd(1, 4, OP_POOL_PUSH, pool, 64'(alloc(1, 64)));
    launch_async(first);
    launch_async(second);
    wait_all_done();
    g_read_err.delete();
    expect_doomed(first, "fault_no_access failed pop");
    expect_status(second, ST_OK, "fault_no_access push on the full pool behind the failed pop");
    third = cmd(1, 3, OP_DESC_INVALIDATE, pool);
    run_sync(third);
    expect_status(third, ST_MEM_ERROR, "fault_no_access invalidate of the faulted pool");
    pool_desc = aln_pool_desc_t'(mem_line(pool));
    if (pool_desc.top != 32'd4) begin
      tb_error($sformatf("fault_no_access: pool top %0d after the pop and the push, expected 4",
                         pool_desc.top));
    end

    // DENIED: a node outside the windows of domain 1, behind a failing pool write of its list
    region = alloc(1, 64, 4096);
    list = make_list(1, 1'b0, 8, 2);
    pushed = alloc(1, 64);
    limit = aln_gaddr_t'(64'(gaddr(1, next_free[1])) - 1);
    node = alloc(1, LineBytes, 4096);
    poke64(node, 64'h5301);
    set_domain_one(5, aln_rights_t'(AllRights), region, limit);
    run_sync(cmd(1, 5, OP_POOL_POP, list));
    g_write_err[line_of(pool_array(list))] = 1'b1;
    first = cmd(1, 5, OP_POOL_PUSH, list, 64'(pushed));
    second = cmd(1, 5, OP_ENQ_PTR, list, 64'(node));
    launch_async(first);
    launch_async(second);
    wait_all_done();
    g_write_err.delete();
    expect_doomed(first, "fault_no_access failed pool write of a domain 1 list");
    expect_doomed(second, "fault_no_access DENIED behind the failed write");
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, list));
    memory_latency(0);
    void'(board.check_all("fault_no_access"));
    board.records.delete();
    board.write_fault_strict = 1'b0;
  endtask

  // Waiters behind a failing slot write at 400-cycle memory. The first DEQ_PTR that may wait parks
  // and runs out of its budget while the write is out, and the second is refused a place by the
  // ring's wait bound of one. Both complete MEM_ERROR once the write has failed, and so does a
  // DEQ_PTR decided later on the faulted line. Each of them has zero result words.
  task automatic test_fault_refused_wait();
    aln_gaddr_t ring;
    aln_cmd_rec put;
    aln_cmd_rec take;
    aln_cmd_rec waiter;
    aln_cmd_rec refused;
    aln_cmd_rec late;
    board.write_fault_strict = 1'b1;
    memory_latency(400);

    ring = make_ring(1, 2, 1'b0, 8, 0, 1);
    g_write_err[line_of(slot_of(ring, 0))] = 1'b1;
    put = cmd(1, 0, OP_ENQ_PTR, ring, 64'h5401);
    take = cmd(1, 0, OP_DEQ_PTR, ring);
    waiter = cmd(1, 1, OP_DEQ_PTR, ring, '0, '0, '0, 0, 8);
    refused = cmd(1, 2, OP_DEQ_PTR, ring, '0, '0, '0, 0, 8);
    launch_async(put);
    launch_async(take);
    launch_async(waiter);
    launch_async(refused);
    wait_all_done();
    g_write_err.delete();
    expect_doomed(put, "fault_refused_wait failed slot write");
    expect_doomed(take, "fault_refused_wait dequeue of the failed slot");
    expect_doomed(waiter, "fault_refused_wait waiter out of budget behind the failed write");
    expect_doomed(refused, "fault_refused_wait park refused by the wait bound");

    // Decided on the faulted line, whose wait bound must not show in the result words
    late = cmd(1, 4, OP_DEQ_PTR, ring);
    run_sync(late);
    expect_doomed(late, "fault_refused_wait dequeue on the faulted line");
    $display("fault_refused_wait: waiter %0d and refused park %0d cycles after the failed write",
             longint'(waiter.complete_time) - longint'(put.complete_time),
             longint'(refused.complete_time) - longint'(put.complete_time));
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
    memory_latency(0);
    void'(board.check_all("fault_refused_wait"));
    board.records.delete();
    board.write_fault_strict = 1'b0;
  endtask

  // Refused parks behind a failing slot write

  // A ring of two slots at home tile 1 with its line cached. Its next ENQ_PTR writes slot 1. A
  // dequeue ring is empty, so a park follows the DEQ_PTR that takes that slot. An enqueue ring
  // holds one element, so an ENQ_PTR parks on it once slot 1 is taken.
  task automatic park_ring(bit dequeue, output aln_gaddr_t ring);
    ring = make_ring(1, 1, 1'b0, 8, 0, 255);
    run_sync(cmd(1, 0, OP_ENQ_PTR, ring, 64'h0a01));
    if (dequeue) run_sync(cmd(1, 0, OP_DEQ_PTR, ring));
  endtask

  // The ENQ_PTR of slot 1 from tile 1 core 0, the DEQ_PTR of that core that takes it on a
  // dequeue ring, and the operation that would park, from another source right behind them
  task automatic park_behind(aln_gaddr_t ring, bit dequeue, bit failing, int tile, int core,
                             int budget, output aln_cmd_rec put, output aln_cmd_rec take,
                             output aln_cmd_rec parker);
    if (failing) g_write_err[line_of(slot_of(ring, 1))] = 1'b1;
    put = cmd(1, 0, OP_ENQ_PTR, ring, 64'h0b01);
    take = dequeue ? cmd(1, 0, OP_DEQ_PTR, ring) : null;
    parker = cmd(tile, core, dequeue ? OP_DEQ_PTR : OP_ENQ_PTR, ring, dequeue ? '0 : 64'h0c01,
                 '0, '0, 0, budget);
    launch_async(put);
    if (dequeue) launch_async(take);
    launch_async(parker);
  endtask

  task automatic wait_behind(aln_cmd_rec put, aln_cmd_rec take, aln_cmd_rec parker);
    wait_until_done(put);
    if (take != null) wait_until_done(take);
    wait_until_done(parker);
    g_write_err.delete();
    if (!put.done || (take != null && !take.done) || !parker.done) begin
      tb_error($sformatf("fault_refused_causes: %s still open after 40,000 cycles",
                         !parker.done ? parker.describe() : !put.done ? put.describe()
                         : take.describe()));
    end
  endtask

  // Admission wait cycles of domain 1, whose only commands at admission here are the parks
  task automatic admission_waits(output logic [63:0] waited);
    priv_rd(1, PRIV_COUNTERS + 12'd64 + 12'd16, waited);
  endtask

  // A park launched right behind the failing ENQ_PTR must be granted well within the slot
  // write's latency, so that it is decided while the write is out. Its result then waits for the
  // write, as every result behind an open write of its handle does.
  task automatic expect_early_grant(aln_cmd_rec put, aln_cmd_rec parker, logic [63:0] earlier,
                                    int latency, string name);
    logic [63:0] after;
    longint unsigned granted_by;
    admission_waits(after);
    granted_by = (parker.launch_time - put.launch_time) + (after - earlier);
    $display("%s: park launched %0d cycles after the failing ENQ_PTR, %0d cycles at %s %0d", name,
             parker.launch_time - put.launch_time, after - earlier, "admission, completed after it",
             longint'(parker.complete_time) - longint'(put.complete_time));
    if (granted_by + 50 > longint'(latency)) begin
      tb_error($sformatf("%s: the park was granted %0d cycles after the ENQ_PTR's launch, %s %0d",
                         name, granted_by, "too late for a write latency of", latency));
    end
  endtask

  // One refusal, first without the failing write and then with it. Without it, the park must
  // complete EMPTY or FULL, which shows that it was refused. With it, every operation from the
  // slot write on is doomed. The rings are made at 0-cycle memory, so that a hold loses few of
  // its cycles to them.
  task automatic refused_behind(string label, bit dequeue, int tile, int core, int latency);
    aln_gaddr_t ring;
    aln_cmd_rec put;
    aln_cmd_rec take;
    aln_cmd_rec parker;
    logic [63:0] earlier;
    string name;
    name = $sformatf("fault_refused_causes %s, %s", label, dequeue ? "DEQ_PTR" : "ENQ_PTR");

    park_ring(dequeue, ring);
    admission_waits(earlier);
    memory_latency(latency);
    park_behind(ring, dequeue, 1'b0, tile, core, LongBudget, put, take, parker);
    wait_behind(put, take, parker);
    memory_latency(0);
    expect_status(put, ST_OK, {name, " without the failing write"});
    if (take != null) expect_status(take, ST_OK, {name, " take without the failing write"});
    expect_status(parker, dequeue ? ST_EMPTY : ST_FULL,
                  {name, " refused without the failing write"});
    expect_early_grant(put, parker, earlier, latency, {name, " without the failing write"});

    park_ring(dequeue, ring);
    admission_waits(earlier);
    memory_latency(latency);
    park_behind(ring, dequeue, 1'b1, tile, core, LongBudget, put, take, parker);
    wait_behind(put, take, parker);
    memory_latency(0);
    expect_early_grant(put, parker, earlier, latency, name);
    expect_doomed(put, {name, " failed slot write"});
    if (take != null) expect_doomed(take, {name, " dequeue of the failed slot"});
    expect_doomed(parker, {name, " park refused behind the failed write"});
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
  endtask

  // The home's waiting places are taken by DEQ_PTRs of domain 0 on one ring
  task automatic fill_places(aln_gaddr_t ring, int count, ref aln_cmd_rec waiters[$]);
    aln_cmd_rec rec;
    for (int i = 0; i < count; i++) begin
      rec = cmd(i % 2, 1 + (i / 2) % 4, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget);
      waiters.push_back(rec);
      launch_async(rec);
      cycles(10);
    end
    cycles(1000);
    foreach (waiters[i]) expect_waiting(waiters[i], "fault_refused_causes waiter");
  endtask

  task automatic retry_waits(int tile, int core, aln_gaddr_t ring, ref aln_cmd_rec waiters[$],
                             input string label);
    aln_cmd_rec rec;
    rec = cmd(tile, core, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget);
    launch_async(rec);
    waiters.push_back(rec);
    cycles(300);
    expect_waiting(rec, label);
  endtask

  // Cancel of a parked waiter behind the failing write, with the DESC_INVALIDATE launched while
  // the write is out (early) or after its MEM_ERROR (late). Without the failing write the waiter
  // completes CANCELLED.
  task automatic cancelled_behind(bit dequeue, bit failing, bit early);
    aln_gaddr_t ring;
    aln_cmd_rec put;
    aln_cmd_rec take;
    aln_cmd_rec parker;
    aln_cmd_rec drop;
    string name;
    name = $sformatf("fault_refused_causes cancel %s, %s", !failing ? "without the failing write"
                     : early ? "while the write is out" : "after the failed write",
                     dequeue ? "DEQ_PTR" : "ENQ_PTR");
    park_ring(dequeue, ring);
    memory_latency(400);
    park_behind(ring, dequeue, failing, 1, 2, LongBudget, put, take, parker);
    drop = cmd(1, 3, OP_DESC_INVALIDATE, ring);
    cycles(60);
    expect_waiting(parker, {name, " waiter"});
    if (early) begin
      if (put.done) tb_error({name, ": the slot write was answered before the invalidate"});
      launch_async(drop);
      wait_until_done(drop);
    end else begin
      wait_until_done(put);
      cycles(300);
      expect_waiting(parker, {name, " waiter after the failed write"});
      run_sync(drop);
    end
    wait_behind(put, take, parker);
    if (failing) begin
      expect_doomed(put, {name, " failed slot write"});
      if (take != null) expect_doomed(take, {name, " dequeue of the failed slot"});
      expect_doomed(parker, {name, " cancelled waiter"});
      expect_status(drop, ST_MEM_ERROR, {name, " invalidate of the faulted ring"});
    end else begin
      expect_status(put, ST_OK, name);
      if (take != null) expect_status(take, ST_OK, {name, " take"});
      expect_status(parker, ST_CANCELLED, {name, " waiter"});
      expect_status(drop, ST_OK, {name, " invalidate"});
    end
    memory_latency(0);
  endtask

  // The failing write's result, and the park decided around it, swept by one cycle. A park
  // decided after that result reads the line before the fault is marked (row O6 of the design
  // review) or after it, and both must complete MEM_ERROR. The park has no wait budget.
  task automatic linger_sweep();
    aln_gaddr_t ring;
    aln_cmd_rec put;
    aln_cmd_rec parker;
    logic [1:0] resp;
    longint unsigned write_time;
    longint unsigned refuse_time;
    longint unsigned target;
    longint gap;
    longint first_gap;
    longint last_gap;
    int tag;
    int doomed;

    // Latency of the failing ENQ_PTR alone and of a refused park alone
    park_ring(1'b0, ring);
    memory_latency(400);
    g_write_err[line_of(slot_of(ring, 1))] = 1'b1;
    put = cmd(1, 0, OP_ENQ_PTR, ring, 64'h0b01);
    run_sync(put);
    g_write_err.delete();
    expect_doomed(put, "fault_refused_causes linger calibration");
    write_time = put.complete_time - put.launch_time;
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
    memory_latency(0);
    park_ring(1'b0, ring);
    run_sync(cmd(1, 0, OP_ENQ_PTR, ring, 64'h0b01));
    memory_latency(400);
    parker = cmd(1, 2, OP_ENQ_PTR, ring, 64'h0c01);
    run_sync(parker);
    expect_status(parker, ST_FULL, "fault_refused_causes linger calibration park");
    refuse_time = parker.complete_time - parker.launch_time;

    doomed = 0;
    for (int offset = -24; offset <= 24; offset++) begin
      string name;
      name = $sformatf("fault_refused_causes linger offset %0d", offset);
      memory_latency(0);
      park_ring(1'b0, ring);
      memory_latency(400);
      g_write_err[line_of(slot_of(ring, 1))] = 1'b1;
      put = cmd(1, 0, OP_ENQ_PTR, ring, 64'h0b01);
      parker = cmd(1, 2, OP_ENQ_PTR, ring, 64'h0c01);
      stage_fields(parker);
      tag = drivers[1].free_tag(2);
      board.add(parker);
      launch_async(put);
      target = put.launch_time + write_time - refuse_time + longint'(offset);
      while (g_cycle < target) cycles(1);
      launch_word(parker, tag, resp);
      if (resp != RESP_OKAY) tb_error({name, ": launch refused"});
      wait_behind(put, null, parker);
      expect_doomed(put, {name, " failed slot write"});
      expect_doomed(parker, {name, " park"});
      if (parker.status == ST_MEM_ERROR) doomed++;
      gap = longint'(parker.complete_time) - longint'(put.complete_time);
      if (offset == -24 || gap < first_gap) first_gap = gap;
      if (offset == -24 || gap > last_gap) last_gap = gap;
      run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
    end
    $display("fault_refused_causes: failing ENQ_PTR %0d cycles, refused park %0d cycles, %0d of %s",
             write_time, refuse_time, doomed, "49 parks around the failed result doomed");
    $display("fault_refused_causes: the parks completed %0d to %0d cycles after the %s", first_gap,
             last_gap, "failing ENQ_PTR");
  endtask

  // Parks behind a failing slot write that the wait engine refuses by the home's limit, by the
  // domain's quota and by a hold, a waiter cancelled behind it, and parks swept across the failed
  // result. Every one of them completes MEM_ERROR with zero result
  // words. Cores 5 to 7 are in domain 1.
  task automatic test_fault_refused_causes();
    int limit;
    int value;
    aln_gaddr_t ring0;
    aln_gaddr_t rings[$];
    aln_cmd_rec waiters[$];
    board.write_fault_strict = 1'b1;
    limit = waiting_limit();
    set_domain_one(5, aln_rights_t'(AllRights), '0, aln_gaddr_t'(TopAddress));
    value = 1;

    // Home's limit: every waiting place is taken, and tile 1 core 5 is refused
    ring0 = make_ring(1, 6, 1'b0, 8, 0, 255);
    rings.push_back(ring0);
    fill_places(ring0, limit, waiters);
    for (int dequeue = 1; dequeue >= 0; dequeue--) refused_behind("limit", dequeue, 1, 5, 400);
    release_waiters(ring0, 1, 0, limit, value);
    score_waiters(waiters, rings, "fault_refused_causes limit");
    void'(board.check_all("fault_refused_causes limit"));
    board.records.delete();
    cycles(HoldCycles + 500);

    // Hold: core 5 is refused by the limit, and the place that frees next is held for it, so the
    // first wait of core 6 is refused by the hold. Core 5 then waits on its place. A hold runs
    // out 2,048 free cycles after the refusal, so memory is fast here and each round starts
    // without a recorded source.
    for (int dequeue = 0; dequeue < 2; dequeue++) begin
      waiters.delete();
      rings.delete();
      ring0 = make_ring(1, 6, 1'b0, 8, 0, 255);
      rings.push_back(ring0);
      fill_places(ring0, limit, waiters);
      first_wait(1, 5, ring0, ST_EMPTY, "fault_refused_causes core 5 refused by the limit");
      release_waiters(ring0, 1, 0, 1, value);
      refused_behind("hold", dequeue, 1, 6, 150);
      retry_waits(1, 5, ring0, waiters, "fault_refused_causes core 5 on its held place");
      release_waiters(ring0, 1, 0, limit, value);
      score_waiters(waiters, rings, "fault_refused_causes hold");
      void'(board.check_all("fault_refused_causes hold"));
      board.records.delete();
      cycles(HoldCycles + 500);
    end

    // Quota: domain 1 has quota 4 and three DEQ_PTRs waiting, so its next park is refused
    waiters.delete();
    rings.delete();
    set_quota(1, 4);
    ring0 = make_ring(1, 3, 1'b0, 8, 0, 255);
    rings.push_back(ring0);
    for (int c = 5; c < LocalCores; c++) begin
      waiters.push_back(cmd(0, c, OP_DEQ_PTR, ring0, '0, '0, '0, 0, LongBudget));
      launch_async(waiters[$]);
      cycles(20);
    end
    cycles(1000);
    foreach (waiters[i]) expect_waiting(waiters[i], "fault_refused_causes domain 1 waiter");
    for (int dequeue = 1; dequeue >= 0; dequeue--) refused_behind("quota", dequeue, 1, 5, 400);
    release_waiters(ring0, 1, 0, LocalCores - 5, value);
    score_waiters(waiters, rings, "fault_refused_causes quota");
    set_quota(1, 0);
    void'(board.check_all("fault_refused_causes quota"));
    board.records.delete();
    cycles(HoldCycles + 500);

    // Cancel
    for (int dequeue = 1; dequeue >= 0; dequeue--) begin
      cancelled_behind(dequeue, 1'b0, 1'b1);
      cancelled_behind(dequeue, 1'b1, 1'b1);
      cancelled_behind(dequeue, 1'b1, 1'b0);
    end
    void'(board.check_all("fault_refused_causes cancel"));
    board.records.delete();

    // Parks around the failed result
    value = g_ready_percent;
    g_ready_percent = 100;
    linger_sweep();
    g_ready_percent = value;
    memory_latency(0);
    void'(board.check_all("fault_refused_causes linger"));
    board.records.delete();
  endtask

  // Payload parks behind a failing write

  typedef enum int {PARK_EMPTY_RING, PARK_FULL_RING, PARK_EMPTY_POOL} payload_park_e;
  typedef enum int {PARK_REFUSED, PARK_TIMEOUT, PARK_CANCEL} park_end_e;

  localparam int unsigned PayloadBytes = 256;
  // 128 cycles, well within the 400-cycle write
  localparam int unsigned ShortBudget = 8;

  function automatic string park_name(payload_park_e kind, park_end_e ending, bit failing);
    string what;
    string how;
    case (kind)
      PARK_EMPTY_RING: what = "DEQ on an empty ring behind a POOL_PUSH";
      PARK_FULL_RING: what = "ENQ on a full ring behind a POOL_PUSH";
      default: what = "ENQ on an empty pool behind an ENQ_PTR";
    endcase
    case (ending)
      PARK_REFUSED: how = "without a wait budget";
      PARK_TIMEOUT: how = "out of its budget";
      default: how = "cancelled";
    endcase
    return $sformatf("fault_payload_park %s, %s%s", what, how,
                     failing ? "" : ", without the failing write");
  endfunction

  // A payload ring at tile 1 with 256-byte elements and a wait bound of 255, brought to the state
  // in which the next operation of the kind parks, at 0-cycle memory. The failing write is then a
  // POOL_PUSH of the ring's pool (empty and full ring) or an ENQ_PTR of slot 2 (empty pool).
  task automatic payload_park_ring(payload_park_e kind, output aln_gaddr_t ring,
                                   output aln_gaddr_t fail_line, output aln_cmd_rec put);
    aln_cmd_rec pop;
    aln_gaddr_t source;
    ring = make_ring(1, kind == PARK_EMPTY_POOL ? 2 : 1, 1'b1, PayloadBytes, 2, 255);
    if (kind == PARK_EMPTY_RING) begin
      pop = cmd(1, 0, OP_POOL_POP, ring);
      run_sync(pop);
      expect_status(pop, ST_OK, "fault_payload_park pop before the push");
      put = cmd(1, 0, OP_POOL_PUSH, ring, pop.result0);
      fail_line = line_of(pool_array(ring));
      return;
    end

    // Both buffers enqueued, so the pool is empty and a ring of two slots is full
    for (int i = 0; i < 2; i++) begin
      aln_cmd_rec enq;
      source = alloc(0, PayloadBytes + 64) + 5;
      poke_random(source, PayloadBytes);
      enq = cmd(0, 1, OP_ENQ, ring, 64'(source), '0, '0, PayloadBytes);
      run_sync(enq);
      expect_status(enq, ST_OK, "fault_payload_park enqueue before the park");
    end
    if (kind == PARK_FULL_RING) begin
      put = cmd(1, 0, OP_POOL_PUSH, ring, 64'(alloc(1, PayloadBytes)));
      fail_line = line_of(pool_array(ring));
    end else begin
      put = cmd(1, 0, OP_ENQ_PTR, ring,
                (64'(PayloadBytes) << SlotLengthLsb) | 64'(alloc(1, PayloadBytes)));
      fail_line = line_of(slot_of(ring, 2));
    end
  endtask

  // One park of a remote payload ENQ or DEQ right behind the write of tile 1 core 0, at 400-cycle
  // memory. Without the failing write the park must end EMPTY or FULL, TIMEOUT or CANCELLED, which
  // shows that it parked or was refused. With it, the park and everything after the write must
  // complete MEM_ERROR with zero result words, and a DEQ must leave its destination alone.
  task automatic payload_park_case(payload_park_e kind, park_end_e ending, bit failing);
    aln_gaddr_t ring;
    aln_gaddr_t fail_line;
    aln_gaddr_t buffer;
    aln_cmd_rec put;
    aln_cmd_rec parker;
    aln_cmd_rec drop;
    aln_status_e refusal;
    string name;
    int budget;
    name = park_name(kind, ending, failing);
    refusal = kind == PARK_FULL_RING ? ST_FULL : ST_EMPTY;
    budget = ending == PARK_REFUSED ? 0 : ending == PARK_TIMEOUT ? ShortBudget : LongBudget;

    memory_latency(0);
    payload_park_ring(kind, ring, fail_line, put);
    if (kind == PARK_EMPTY_RING) begin
      buffer = alloc(0, PayloadBytes + 64);
      for (int i = 0; i < PayloadBytes + 8; i += 8) begin
        poke64(buffer + aln_gaddr_t'(i), 64'h5a5a_0000 + 64'(i));
      end
      parker = cmd(0, 2, OP_DEQ, ring, 64'(buffer), '0, '0, PayloadBytes, budget);
    end else begin
      buffer = alloc(0, PayloadBytes + 64) + 3;
      poke_random(buffer, PayloadBytes);
      parker = cmd(0, 2, OP_ENQ, ring, 64'(buffer), '0, '0, PayloadBytes, budget);
    end

    // The scoreboard takes a command's failing lines from its record
    memory_latency(400);
    if (failing) begin
      g_write_err[fail_line] = 1'b1;
      put.write_err = g_write_err;
      parker.write_err = g_write_err;
    end
    launch_async(put);
    launch_async(parker);
    if (parker.launch_time > put.launch_time + 100) begin
      tb_error($sformatf("%s: park launched %0d cycles after the write", name,
                         parker.launch_time - put.launch_time));
    end

    // A waiter that is cancelled must still wait once the write has been answered
    if (ending == PARK_CANCEL) begin
      wait_until_done(put);
      cycles(300);
      expect_waiting(parker, {name, " waiter"});
      drop = cmd(1, 3, OP_DESC_INVALIDATE, ring);
      run_sync(drop);
    end
    wait_until_done(put);
    wait_until_done(parker);
    g_write_err.delete();
    memory_latency(0);
    if (!put.done || !parker.done) begin
      tb_error($sformatf("%s: %s still open after 40,000 cycles", name,
                         !parker.done ? parker.describe() : put.describe()));
    end
    if (failing && put.complete_time - put.launch_time < 400) begin
      tb_error($sformatf("%s: the failing write completed after %0d cycles", name,
                         put.complete_time - put.launch_time));
    end

    if (failing) begin
      expect_doomed(put, {name, " failing write"});
      expect_doomed(parker, {name, " park"});
    end else begin
      expect_status(put, ST_OK, {name, " write"});
      expect_status(parker, ending == PARK_REFUSED ? refusal : ending == PARK_TIMEOUT ? ST_TIMEOUT
                    : ST_CANCELLED, {name, " park"});
    end
    $display("%s: park launched %0d cycles after the write, completed %0d cycles after it, %s",
             name, parker.launch_time - put.launch_time,
             longint'(parker.complete_time) - longint'(put.complete_time), parker.status.name());

    if (kind == PARK_EMPTY_RING) begin
      for (int i = 0; i < PayloadBytes + 8; i += 8) begin
        if (mem_read64(buffer + aln_gaddr_t'(i)) != 64'h5a5a_0000 + 64'(i)) begin
          tb_error($sformatf("%s: destination word %0d written by a DEQ that took nothing", name,
                             i / 8));
          break;
        end
      end
    end

    if (ending == PARK_CANCEL) begin
      expect_status(drop, failing ? ST_MEM_ERROR : ST_OK, {name, " invalidate"});
    end else begin
      drop = cmd(1, 3, OP_DESC_INVALIDATE, ring);
      run_sync(drop);
      expect_status(drop, failing ? ST_MEM_ERROR : ST_OK, {name, " invalidate"});
    end
  endtask

  // A payload park woken by the failing write itself: a DEQ waiting on an empty ring woken by an
  // ENQ_PTR whose slot write fails, and an ENQ waiting on an empty pool woken by a POOL_PUSH whose
  // array write fails. The woken park is decided after that write, so it must complete MEM_ERROR
  // with zero result words. Without the failing write it completes OK.
  task automatic payload_woken_case(payload_park_e kind, bit failing);
    aln_gaddr_t ring;
    aln_gaddr_t fail_line;
    aln_gaddr_t buffer;
    aln_gaddr_t element;
    aln_cmd_rec pop;
    aln_cmd_rec put;
    aln_cmd_rec parker;
    aln_cmd_rec drop;
    string name;
    name = $sformatf("fault_payload_park %s woken by the write%s", kind == PARK_EMPTY_RING
                     ? "DEQ on an empty ring" : "ENQ on an empty pool",
                     failing ? "" : ", without the failing write");

    memory_latency(0);
    if (kind == PARK_EMPTY_RING) begin
      // The element is a buffer of the ring's own pool, so that the DEQ's return finds room
      ring = make_ring(1, 1, 1'b1, PayloadBytes, 2, 255);
      pop = cmd(1, 0, OP_POOL_POP, ring);
      run_sync(pop);
      expect_status(pop, ST_OK, {name, " pop of the element"});
      element = aln_gaddr_t'(pop.result0);
      buffer = alloc(0, PayloadBytes + 64);
      parker = cmd(0, 2, OP_DEQ, ring, 64'(buffer), '0, '0, PayloadBytes, LongBudget);
      put = cmd(1, 0, OP_ENQ_PTR, ring, (64'(PayloadBytes) << SlotLengthLsb) | 64'(element));
      fail_line = line_of(slot_of(ring, 0));
    end else begin
      payload_park_ring(PARK_EMPTY_POOL, ring, fail_line, put);
      buffer = alloc(0, PayloadBytes + 64) + 3;
      poke_random(buffer, PayloadBytes);
      parker = cmd(0, 2, OP_ENQ, ring, 64'(buffer), '0, '0, PayloadBytes, LongBudget);
      put = cmd(1, 0, OP_POOL_PUSH, ring, 64'(alloc(1, PayloadBytes)));
      fail_line = line_of(pool_array(ring));
    end
    launch_async(parker);
    cycles(300);
    expect_waiting(parker, {name, " waiter"});

    memory_latency(400);
    if (failing) begin
      g_write_err[fail_line] = 1'b1;
      put.write_err = g_write_err;
      parker.write_err = g_write_err;
    end
    launch_async(put);
    wait_until_done(put);
    wait_until_done(parker);
    g_write_err.delete();
    memory_latency(0);
    if (!put.done || !parker.done) begin
      tb_error($sformatf("%s: %s still open after 40,000 cycles", name,
                         !parker.done ? parker.describe() : put.describe()));
    end
    if (failing) begin
      expect_doomed(put, {name, " failing write"});
      expect_doomed(parker, {name, " woken park"});
    end else begin
      expect_status(put, ST_OK, {name, " write"});
      expect_status(parker, ST_OK, {name, " woken park"});
    end
    $display("%s: woken park completed %0d cycles after the write, %s", name,
             longint'(parker.complete_time) - longint'(put.complete_time), parker.status.name());
    drop = cmd(1, 3, OP_DESC_INVALIDATE, ring);
    run_sync(drop);
    expect_status(drop, failing ? ST_MEM_ERROR : ST_OK, {name, " invalidate"});
  endtask

  // Payload ENQs and DEQs from tile 0 that park on a ring of tile 1 right behind a write of that
  // ring which fails: a DEQ on an empty ring and an ENQ on a full ring behind a POOL_PUSH of the
  // ring's pool, and an ENQ on an empty pool behind an ENQ_PTR. Each is refused, runs out of its
  // budget, or is cancelled by DESC_INVALIDATE after the write has failed, first without the
  // failing write and then with it. Then parks on an empty ring and an empty pool that the
  // failing write itself wakes.
  task automatic test_fault_payload_park();
    board.write_fault_strict = 1'b1;
    for (int kind = PARK_EMPTY_RING; kind <= PARK_EMPTY_POOL; kind++) begin
      for (int ending = PARK_REFUSED; ending <= PARK_CANCEL; ending++) begin
        payload_park_case(payload_park_e'(kind), park_end_e'(ending), 1'b0);
        payload_park_case(payload_park_e'(kind), park_end_e'(ending), 1'b1);
      end
      if (kind != PARK_FULL_RING) begin
        payload_woken_case(payload_park_e'(kind), 1'b0);
        payload_woken_case(payload_park_e'(kind), 1'b1);
      end
      void'(board.check_all("fault_payload_park"));
      board.records.delete();
    end
    board.write_fault_strict = 1'b0;
  endtask

  // Tracked writes fill the tracker at 400-cycle memory. An ENQ_PTR whose slot write fails is then
  // answered by the queue manager, and a DEQ_PTR of the same core reads that slot without waiting.
  task automatic test_fault_tracker_full();
    localparam int FillCores = 6;
    aln_gaddr_t pools[2][FillCores];
    aln_gaddr_t rings[2][FillCores];
    aln_gaddr_t ring;
    aln_cmd_rec put;
    aln_cmd_rec take;
    int out;
    board.write_fault_strict = 1'b1;
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < FillCores; c++) begin
        pools[t][c] = make_pool(1, 16, 0, 64);
        rings[t][c] = make_ring(1, 4, 1'b0, 8, 0);
      end
    end
    ring = make_ring(1, 2, 1'b0, 8, 0);
    memory_latency(400);
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < FillCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          for (int i = 0; i < 8; i++) begin
            launch_async(cmd(tile, core, OP_POOL_PUSH, pools[tile][core], 64'(alloc(1, 64))));
            launch_async(cmd(tile, core, OP_ENQ_PTR, rings[tile][core],
                             64'(tile * 4096 + core * 64 + i + 1)));
          end
        join_none
      end
    end

    // Write responses are held while the filler goes out, so every filler write is still open
    // when the failing ENQ_PTR and its DEQ_PTR are decided
    g_bresp_hold[1] = 1'b1;
    cycles(1500);
    g_write_err[line_of(slot_of(ring, 0))] = 1'b1;
    put = cmd(1, 7, OP_ENQ_PTR, ring, 64'h6101);
    take = cmd(1, 7, OP_DEQ_PTR, ring);
    launch_async(put);
    launch_async(take);
    out = 0;
    foreach (board.records[i]) begin
      if (board.records[i] != put && board.records[i] != take && !board.records[i].done) out++;
    end
    cycles(300);
    g_bresp_hold[1] = 1'b0;
    wait fork;
    wait_all_done(400000);
    g_write_err.delete();
    memory_latency(0);
    $display("fault_tracker_full: %0d writes out when the failing ENQ_PTR was launched (%0d slots)",
             out, TrackEntries);
    if (out < TrackEntries + 3) begin
      tb_error($sformatf("fault_tracker_full: only %0d writes out, the tracker may not be full",
                         out));
    end
    expect_doomed(put, "fault_tracker_full failed slot write");
    expect_doomed(take, "fault_tracker_full dequeue of the failed slot");
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
    check_end("fault_tracker_full");
    board.write_fault_strict = 1'b0;
  endtask

  // The failing write logs one memory write error. A doomed read behind it and a waiter woken by
  // it add no record.
  task automatic test_fault_records();
    aln_gaddr_t ring;
    aln_cmd_rec put;
    aln_cmd_rec take;
    aln_cmd_rec waiter;
    aln_log_rec_t expected[$];
    board.write_fault_strict = 1'b1;
    clear_logs();
    memory_latency(400);

    // A DEQ_PTR right behind the failing ENQ_PTR reads its slot
    ring = make_ring(1, 2, 1'b0, 8, 0);
    g_write_err[line_of(slot_of(ring, 0))] = 1'b1;
    put = cmd(0, 2, OP_ENQ_PTR, ring, 64'h7101);
    take = cmd(0, 2, OP_DEQ_PTR, ring);
    launch_async(put);
    launch_async(take);
    wait_all_done();
    g_write_err.delete();
    expect_doomed(put, "fault_records failed slot write");
    expect_doomed(take, "fault_records doomed read");
    expected.delete();
    expected.push_back(log_rec(CodeWriteError, ring, 0, 2, OP_ENQ_PTR));
    expect_exact_log(1, "fault_records doomed read", expected);
    expect_no_record(0, "fault_records doomed read, initiator");
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
    clear_logs();

    // A waiter woken by the failing ENQ_PTR
    ring = make_ring(1, 2, 1'b0, 8, 0, 4);
    waiter = cmd(0, 3, OP_DEQ_PTR, ring, '0, '0, '0, 0, 4000);
    launch_async(waiter);
    cycles(1200);
    expect_waiting(waiter, "fault_records waiter");
    g_write_err[line_of(slot_of(ring, 0))] = 1'b1;
    put = cmd(0, 4, OP_ENQ_PTR, ring, 64'h7201);
    launch_async(put);
    wait_all_done();
    g_write_err.delete();
    expect_doomed(put, "fault_records failed slot write with a waiter");
    expect_doomed(waiter, "fault_records woken waiter");
    expected.delete();
    expected.push_back(log_rec(CodeWriteError, ring, 0, 4, OP_ENQ_PTR));
    expect_exact_log(1, "fault_records woken waiter", expected);
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
    memory_latency(0);
    clear_logs();
    void'(board.check_all("fault_records"));
    board.records.delete();
    board.write_fault_strict = 1'b0;
  endtask

  // A STACK_PUSH whose node write fails, with a FETCH_ADD and a second STACK_PUSH of the same
  // line decided while that write is out. The failing write never writes the line again, so the
  // line written back by the invalidate keeps every change decided after it.
  task automatic test_fault_atomic_line();
    aln_gaddr_t stack;
    aln_gaddr_t node;
    aln_gaddr_t second;
    aln_cmd_rec push;
    aln_cmd_rec add;
    aln_cmd_rec push_again;
    aln_cmd_rec drop;
    aln_line_t line;
    aln_log_rec_t expected[$];
    clear_logs();
    stack = make_line(1, 64'h0, 64'h0);
    poke64(stack + 16, 64'd100);
    node = alloc(1, LineBytes);
    second = alloc(1, LineBytes);
    poke64(node, 64'h1);
    poke64(second, 64'h2);
    memory_latency(400);
    g_write_err[line_of(node)] = 1'b1;
    push = cmd(1, 2, OP_STACK_PUSH, stack, 64'(node));
    add = cmd(1, 2, OP_FETCH_ADD, stack, 64'd5, 64'd2);
    push_again = cmd(1, 2, OP_STACK_PUSH, stack, 64'(second));
    launch_async(push);
    launch_async(add);
    launch_async(push_again);
    wait_all_done();
    g_write_err.delete();
    memory_latency(0);
    expect_status(push, ST_MEM_ERROR, "fault_atomic_line failed node write");
    if (!(add.status inside {ST_OK, ST_MEM_ERROR})) begin
      tb_error($sformatf("fault_atomic_line: %s completed %s", add.describe(), add.status.name()));
    end
    if (!(push_again.status inside {ST_OK, ST_MEM_ERROR})) begin
      tb_error($sformatf("fault_atomic_line: %s completed %s", push_again.describe(),
                         push_again.status.name()));
    end
    expected.push_back(log_rec(CodeWriteError, stack, 1, 2, OP_STACK_PUSH));
    expect_exact_log(1, "fault_atomic_line", expected);
    drop = cmd(1, 3, OP_DESC_INVALIDATE, stack);
    run_direct(drop);
    expect_status(drop, ST_MEM_ERROR, "fault_atomic_line invalidate of the faulted line");
    line = mem_line(stack);
    $display("fault_atomic_line: add %s, second push %s, line words %h %h %h", add.status.name(),
             push_again.status.name(), line[63:0], line[127:64], line[191:128]);
    // An atomic that completed OK keeps its change. One that completed MEM_ERROR was decided
    // either while the failing write was out, and keeps its change, or on the faulted line,
    // and changed nothing, so both lines are allowed for it.
    if (!(line[191:128] == 64'd105 || (add.status == ST_MEM_ERROR && line[191:128] == 64'd100)))
        begin
      tb_error($sformatf("fault_atomic_line: word 2 is %0d after the FETCH_ADD of 5 to 100 (%s)",
                         line[191:128], add.status.name()));
    end
    if (!(line[63:0] == 64'(second)
          || (push_again.status == ST_MEM_ERROR && line[63:0] == 64'(node)))) begin
      tb_error($sformatf("fault_atomic_line: the head is %h, the pushes were of %h and %h (%s)",
                         line[63:0], node, second, push_again.status.name()));
    end
    expect_no_record(0, "fault_atomic_line initiator");
    clear_logs();
    board.records.delete();
  endtask

  // Graph copies

  // A chain of objects of 64 bytes on a tile, each pointing at the next
  function automatic aln_gaddr_t chain(int tile, int count, output aln_gaddr_t types,
                                       ref aln_gaddr_t objects[$], input int seed = 0);
    types = alloc(tile, TypeEntryBytes, 128);
    for (int w = 0; w < 16; w++) mem_write64(types + aln_gaddr_t'(8 * w), '0);
    mem_write64(types, 64'd64);
    mem_write64(types + 64, 64'b10);
    objects.delete();
    for (int i = 0; i < count; i++) objects.push_back(alloc(tile, 64, 64));
    foreach (objects[i]) begin
      mem_write64(objects[i], '0);
      mem_write64(objects[i] + 8, i + 1 < count ? 64'(objects[i+1]) : '0);
      for (int w = 2; w < 8; w++) begin
        mem_write64(objects[i] + aln_gaddr_t'(8 * w), 64'(seed * 65536 + i * 8 + w));
      end
    end
    return objects[0];
  endfunction

  // The tile that runs a copy resets alone with chunk grants of the copy unanswered. A leftover
  // chunk grant then meets the engine slot's next copy and must be dropped and logged.
  task automatic test_graph_leftover_grant();
    localparam int Objects = 64;
    aln_gaddr_t types;
    aln_gaddr_t objects[$];
    aln_gaddr_t new_types;
    aln_gaddr_t new_objects[$];
    aln_gaddr_t old_pool;
    aln_gaddr_t new_pool;
    aln_gaddr_t old_buffer;
    aln_cmd_rec old_copy;
    aln_cmd_rec new_copy;
    aln_flit_t leftover[$];
    aln_data_hdr_t unused_hdr;
    byte unsigned old_bytes[$];
    process old_process;
    int old_xfer;
    logic [63:0] grant_bits;
    aln_log_rec_t expected[$];
    bit changed;
    clear_logs();
    set_domain_one(4, aln_rights_t'(AllRights), '0, aln_gaddr_t'(TopAddress));
    void'(chain(0, Objects, types, objects, 1));
    old_pool = make_pool(1, 4, 2, 8192);
    new_pool = make_pool(1, 4, 2, 8192);
    old_buffer = aln_gaddr_t'(mem_read64(pool_array(old_pool) + 8));

    // The old copy's chunk grants toward tile 0 are held in the mesh
    g_grant_diverted.delete();
    g_grant_divert_tile = 0;
    g_grant_divert = 1'b1;
    g_buffer_grant_xfer.delete();
    g_buffer_grant_tile.delete();
    old_copy = cmd(0, 0, OP_GRAPH_COPY, objects[0], 64'(old_pool), 64'(types), 64'd0);
    fork
      begin
        old_process = process::self();
        run_direct(old_copy);
      end
    join_none
    for (int waited = 0; waited < 20000 && g_grant_diverted.size() < 8; waited += 16) cycles(16);
    cycles(200);
    if (g_grant_diverted.size() == 0 || g_buffer_grant_xfer.size() == 0) begin
      tb_error("graph_leftover_grant: no chunk grant of the first copy was seen");
      g_grant_divert = 1'b0;
      return;
    end
    old_xfer = g_buffer_grant_xfer[0];
    for (int i = 0; i < g_grant_diverted.size(); i++) begin
      leftover.push_back(g_grant_diverted[i]);
      if (g_grant_diverted[i].last) break;
    end

    // Tile 0 alone resets; the first copy is lost with it
    drivers[0].running = 1'b0;
    tile_reset_n[0] = 1'b0;
    cycles(1);
    if (old_process != null) old_process.kill();
    drivers[0].clear();
    cycles(11);
    g_grant_divert = 1'b0;
    tile_reset_n[0] = 1'b1;
    first_cycle_status(0, "graph_leftover_grant");
    reconfigure(0);
    set_domain_one(4, aln_rights_t'(AllRights), '0, aln_gaddr_t'(TopAddress));
    clear_logs();
    for (int i = 0; i < 8192; i++) old_bytes.push_back(mem_byte(old_buffer + aln_gaddr_t'(i)));

    // A copy of domain 1 from the same engine slot; the old grant arrives after its notice left
    void'(chain(0, Objects, new_types, new_objects, 2));
    g_buffer_grant_xfer.delete();
    g_empty_data_seen = 0;
    new_copy = cmd(0, 5, OP_GRAPH_COPY, new_objects[0], 64'(new_pool), 64'(new_types), 64'd0);
    fork
      run_direct(new_copy);
    join_none
    while (g_empty_data_seen == 0 && !new_copy.done) cycles(1);
    if (g_buffer_grant_xfer.size() > 0 && g_buffer_grant_xfer[0] == old_xfer) begin
      tb_error($sformatf("graph_leftover_grant: the new receive has the old transfer number %0d",
                         old_xfer));
    end
    foreach (leftover[i]) g_inject_flits[0].push_back(leftover[i]);
    grant_bits = leftover[0].data[32+:64];
    $display("graph_leftover_grant: old transfer %0d, leftover grant of %0d bytes to %h, %s",
             old_xfer, grant_bits[38:29], leftover[0].data[32+39+:48],
             new_copy.done ? "after the new copy ended" : "while the new copy runs");
    wait fork;
    expect_status(new_copy, ST_OK, "graph_leftover_grant new copy");
    if (new_copy.status == ST_OK) begin
      check_graph(new_objects[0], new_copy.result0[47:0], int'(new_copy.result1), new_types,
                  new_objects[0], new_objects[$] + 64);
    end
    changed = 1'b0;
    foreach (old_bytes[i]) begin
      if (mem_byte(old_buffer + aln_gaddr_t'(i)) != old_bytes[i]) changed = 1'b1;
    end
    if (changed) tb_error("graph_leftover_grant: bytes were written into the old buffer");
    expected.push_back(log_rec(CodeBadPacket, '0, 0, EngineSlot, OP_GRAPH_RECV));
    expect_exact_log(0, "graph_leftover_grant", expected);
    clear_logs();
    check_link_credits("graph_leftover_grant");
    board.records.delete();
  endtask

  // A chunk write at the destination answers SLVERR: the copy completes MEM_ERROR, the buffer
  // goes back to its pool, one record at the destination and none at the sending tile
  task automatic test_graph_chunk_slverr();
    localparam int Objects = 64;
    aln_gaddr_t types;
    aln_gaddr_t objects[$];
    aln_gaddr_t pool;
    aln_gaddr_t buffer;
    aln_gaddr_t bad_line;
    aln_cmd_rec copy;
    aln_log_rec_t recs[$];
    int found;
    clear_logs();
    void'(chain(0, Objects, types, objects, 3));
    pool = make_pool(1, 4, 2, 8192);
    buffer = aln_gaddr_t'(mem_read64(pool_array(pool) + 8));
    bad_line = buffer + aln_gaddr_t'(1536 + 128);
    g_write_err[line_of(bad_line)] = 1'b1;
    copy = cmd(0, 1, OP_GRAPH_COPY, objects[0], 64'(pool), 64'(types), 64'd0);
    run_direct(copy);
    g_write_err.delete();
    expect_status(copy, ST_MEM_ERROR, "graph_chunk_slverr copy");
    expect_pool_top(pool, 2, "graph_chunk_slverr buffer back in its pool");
    cycles(300);
    records_of(1, CodeWriteError, found, recs);
    if (found != 1) begin
      tb_error($sformatf("graph_chunk_slverr: %0d write error records at the destination", found));
      show_log(1, "graph_chunk_slverr");
    end else if (recs[0].tile != 0 || recs[0].core != EngineSlot
                 || recs[0].opcode != 6'(OP_GRAPH_RECV) || recs[0].address > 64'(bad_line)
                 || recs[0].address + 512 <= 64'(bad_line)) begin
      tb_error($sformatf("graph_chunk_slverr: record t%0d.c%0d opcode %h address %h, %s %h",
                         recs[0].tile, recs[0].core, recs[0].opcode, recs[0].address,
                         "expected t0.c8 GRAPH_RECV and a packet covering", bad_line));
    end
    log_count[0] = 0;
    expect_no_record(0, "graph_chunk_slverr sending tile");
    clear_logs();
    board.records.delete();
  endtask

  // Stray DATA packets

  function automatic aln_data_hdr_t data_head(aln_flit_t flit);
    return aln_data_hdr_t'(flit.data[32+:$bits(aln_data_hdr_t)]);
  endfunction

  // Head of the first DATA packet toward a tile, from the given index of the log of heads on
  task automatic next_data_head(int from, int dst, output int index, output aln_data_hdr_t hdr);
    index = -1;
    for (int waited = 0; waited < 20000 && index < 0; waited++) begin
      for (int i = from; i < g_data_heads.size() && index < 0; i++) begin
        aln_route_hdr_t route;
        route = aln_route_hdr_t'(g_data_heads[i].data[RouteHdrWidth-1:0]);
        if (int'(route.dst_tile) == dst && data_head(g_data_heads[i]).bytes != 0) index = i;
      end
      if (index < 0) cycles(1);
    end
    if (index >= 0) hdr = data_head(g_data_heads[index]);
  endtask

  // A DATA packet with a pattern in every byte, sent on tile dst's receive link as from src
  task automatic inject_data(int dst, int src, aln_data_hdr_t hdr, byte unsigned pattern);
    aln_flit_t flit;
    aln_route_hdr_t route;
    int beats;
    beats = (int'(hdr.dst_addr % DataBytes) + int'(hdr.bytes) + DataBytes - 1) / DataBytes;
    route = '0;
    route.msg = MSG_DATA;
    route.dst_tile = aln_tile_t'(dst);
    route.src_tile = aln_tile_t'(src);
    route.flits = 9'(1 + beats);
    flit = '0;
    flit.vc = VC_BULK;
    flit.data[RouteHdrWidth-1:0] = route;
    flit.data[32+:$bits(aln_data_hdr_t)] = hdr;
    flit.last = (beats == 0);
    g_inject_flits[dst].push_back(flit);
    for (int b = 0; b < beats; b++) begin
      flit = '0;
      flit.vc = VC_BULK;
      for (int i = 0; i < DataBytes; i++) flit.data[8*i+:8] = pattern;
      flit.last = (b == beats - 1);
      g_inject_flits[dst].push_back(flit);
    end
    while (g_inject_flits[dst].size() > 0) cycles(1);
  endtask

  // Strays that name a live ENQ receive or a live DEQ: a last packet with a small total and packets
  // from the wrong tile are dropped and logged, and the transfer completes with its own data. A
  // packet of the ENQ that runs past its length is dropped and logged and fails the ENQ.
  task automatic test_stray_data();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_gaddr_t buffer;
    aln_gaddr_t deq_ring;
    aln_data_hdr_t real_hdr;
    aln_data_hdr_t second_hdr;
    aln_data_hdr_t stray;
    aln_cmd_rec enq;
    aln_cmd_rec deq;
    aln_log_rec_t expected[$];
    int index;
    int from;
    string label;
    clear_logs();
    g_log_data_heads = 1'b1;
    ring = make_ring(1, 3, 1'b1, 2048, 4);
    memory_latency(300);
    for (int round = 0; round < 3; round++) begin
      label = $sformatf("stray_data enqueue round %0d", round);
      source = alloc(0, 2048 + 64) + aln_gaddr_t'(8 * round);
      poke_random(source, 1024);
      from = g_data_heads.size();
      enq = cmd(0, 2 + round, OP_ENQ, ring, 64'(source), '0, '0, 1024);
      launch_async(enq);
      next_data_head(from, 1, index, real_hdr);
      if (index < 0) begin
        tb_error({label, ": no DATA packet of the enqueue"});
        continue;
      end

      // The buffer starts at the lower address of the enqueue's two packets
      buffer = real_hdr.dst_addr;
      next_data_head(index + 1, 1, index, second_hdr);
      if (index >= 0 && second_hdr.dst_addr < buffer) buffer = second_hdr.dst_addr;
      real_hdr.dst_addr = buffer;
      stray = real_hdr;
      case (round)
        0: begin
          stray.last = 1'b1;
          stray.bytes = 10'd256;
          stray.total = XferLenWidth'(256);
          inject_data(1, 0, stray, 8'hc3);
        end
        1: begin
          stray.dst_addr = buffer + 512;
          stray.bytes = 10'd512;
          stray.last = 1'b1;
          inject_data(1, 1, stray, 8'hc4);
        end
        default: begin
          stray.dst_addr = buffer + 896;
          stray.bytes = 10'd256;
          stray.last = 1'b0;
          inject_data(1, 0, stray, 8'hc5);
        end
      endcase
      $display("%s: stray for transfer %0d at %h, %0d bytes, total %0d, sent %s", label,
               stray.xfer_id, stray.dst_addr, stray.bytes, stray.total,
               enq.done ? "after the enqueue ended" : "while it ran");
      wait_until_done(enq);

      // A packet of the transfer that runs past the ENQ's length lies outside what the ENQ may
      // write, so it fails the ENQ as a failed payload write does
      if (round == 2) begin
        expect_status(enq, ST_MEM_ERROR, label);
        for (int b = 0; b < 1024; b += 64) enq.write_err[line_of(buffer + aln_gaddr_t'(b))] = 1'b1;
      end else begin
        expect_status(enq, ST_OK, label);
      end
      expected.delete();
      expected.push_back(log_rec(CodeDataRange, stray.dst_addr, 0, 2 + round, OP_ENQ));
      expect_exact_log(1, label, expected);
      clear_logs();
    end

    // A DEQ whose stray comes from tile 0 instead of the ring's home
    memory_latency(0);
    deq_ring = make_ring(1, 3, 1'b1, 2048, 4);
    for (int round = 0; round < 2; round++) begin
      source = alloc(1, 1024 + 64) + aln_gaddr_t'(8 * round);
      poke_random(source, 1024);
      run_sync(cmd(1, 1, OP_ENQ, deq_ring, 64'(source), '0, '0, 1024));
    end
    memory_latency(300);
    for (int round = 0; round < 2; round++) begin
      label = $sformatf("stray_data dequeue round %0d", round);
      destination = alloc(0, 2048 + 64) + aln_gaddr_t'(16 * round);
      poke_random(destination, 1024);
      from = g_data_heads.size();
      deq = cmd(0, 6, OP_DEQ, deq_ring, 64'(destination), '0, '0, 1024);
      launch_async(deq);
      next_data_head(from, 0, index, real_hdr);
      if (index < 0) begin
        tb_error({label, ": no DATA packet of the dequeue"});
        continue;
      end
      cycles(round * 40);
      stray = real_hdr;
      inject_data(0, 0, stray, 8'hc6);
      wait_until_done(deq);
      expect_status(deq, ST_OK, label);
      expected.delete();
      expected.push_back(log_rec(CodeDataRange, stray.dst_addr, 0, 6, OP_DEQ));
      expect_exact_log(0, label, expected);
      clear_logs();
    end
    memory_latency(0);
    g_log_data_heads = 1'b0;
    check_end("stray_data");
  endtask

  // A stray must leave the bytes at its address as they were
  function automatic void expect_unwritten(aln_gaddr_t addr, int bytes, byte unsigned pattern,
                                           string label);
    if (all_bytes(addr, bytes, pattern)) tb_error({label, ": the stray packet was written"});
  endfunction

  // A transfer of tile 0's core to the ring at tile 1, then a copy of its first DATA packet sent
  // again once it has completed: an ENQ's copy goes to the home, a DEQ's back to tile 0
  task automatic resend_first_packet(aln_gaddr_t ring, aln_opcode_e opcode, int core,
                                     int offset, byte unsigned pattern, string what);
    aln_gaddr_t buffer;
    aln_data_hdr_t real_hdr;
    aln_cmd_rec rec;
    aln_log_rec_t expected[$];
    int receiver;
    int index;
    int from;
    receiver = (opcode == OP_ENQ) ? 1 : 0;
    buffer = alloc(0, 1024 + 64) + aln_gaddr_t'(offset);
    poke_random(buffer, 1024);
    from = g_data_heads.size();
    rec = cmd(0, core, opcode, ring, 64'(buffer), '0, '0, 1024);
    launch_async(rec);
    next_data_head(from, receiver, index, real_hdr);
    wait_until_done(rec);
    expect_status(rec, ST_OK, {"stray_data_ended ", what});
    if (index < 0) begin
      tb_error({"stray_data_ended: no DATA packet of the ", what});
    end else begin
      inject_data(receiver, 1 - receiver, real_hdr, pattern);
      expected.push_back(log_rec(CodeDataRange, real_hdr.dst_addr, 0, core, opcode));
      expect_exact_log(receiver, {"stray_data_ended ", what, " sent again"}, expected);
      clear_logs();
      expect_unwritten(real_hdr.dst_addr, int'(real_hdr.bytes), pattern,
                       {"stray_data_ended ", what, " sent again"});
    end
  endtask

  // Strays that name no live transfer, or break a live DEQ's total. An ENQ packet on an ordering
  // table entry that has held no receive since reset, copies of an ENQ's and of a DEQ's own first
  // packet sent again after the transfer has ended, and a packet from the home with half the
  // total of a live DEQ. Each is dropped and logged as code 10 under the name that the Error log
  // section gives, nothing is written, and the transfers keep their own data.
  task automatic test_stray_data_ended();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_gaddr_t landing;
    aln_data_hdr_t real_hdr;
    aln_data_hdr_t stray;
    aln_cmd_rec deq;
    aln_log_rec_t expected[$];
    int index;
    int from;
    clear_logs();
    g_log_data_heads = 1'b1;
    ring = make_ring(1, 3, 1'b1, 2048, 4);

    // An entry that has held no receive: tile 0, core 0
    landing = alloc(1, 512);
    for (int i = 0; i < 512; i += 8) poke64(landing + aln_gaddr_t'(i), '0);
    stray = '0;
    stray.kind = XFER_ENQ;
    stray.xfer_id = XferIdWidth'(OtEntries - 1);
    stray.dst_addr = landing;
    stray.bytes = 10'd256;
    stray.last = 1'b1;
    stray.total = XferLenWidth'(256);
    inject_data(1, 0, stray, 8'hb1);
    expected.delete();
    expected.push_back(log_rec(CodeDataRange, landing, 0, 0, OP_ENQ));
    expect_exact_log(1, "stray_data_ended entry without a receive", expected);
    clear_logs();
    expect_unwritten(landing, 256, 8'hb1, "stray_data_ended entry without a receive");

    // The first packet of an ENQ, and of a DEQ, sent again once the transfer has completed
    resend_first_packet(ring, OP_ENQ, 3, 8, 8'hb2, "enqueue");
    resend_first_packet(ring, OP_DEQ, 6, 16, 8'hb3, "dequeue");

    // A DEQ at 300-cycle memory whose packets have all been sent, and a packet from the home with
    // half its total, which lies inside the DEQ's buffer
    source = alloc(1, 1024 + 64) + 8;
    poke_random(source, 1024);
    run_sync(cmd(1, 1, OP_ENQ, ring, 64'(source), '0, '0, 1024));
    memory_latency(300);
    destination = alloc(0, 1024 + 64) + 24;
    poke_random(destination, 1024);
    from = g_data_heads.size();
    deq = cmd(0, 5, OP_DEQ, ring, 64'(destination), '0, '0, 1024);
    launch_async(deq);
    real_hdr = '0;
    index = from - 1;
    do begin
      next_data_head(index + 1, 0, index, real_hdr);
    end while (index >= 0 && !real_hdr.last);
    if (index < 0) begin
      tb_error("stray_data_ended: no last DATA packet of the second dequeue");
    end else begin
      cycles(100);
      stray = real_hdr;
      stray.dst_addr = destination;
      stray.bytes = 10'd256;
      stray.last = 1'b0;
      stray.total = real_hdr.total / 2;
      $display("stray_data_ended: stray of total %0d sent while the dequeue %s", stray.total,
               deq.done ? "had completed" : "was live");
      inject_data(0, 1, stray, 8'hb4);
    end
    wait_until_done(deq);
    expect_status(deq, ST_OK, "stray_data_ended dequeue beside a stray of another total");
    if (index >= 0) begin
      expected.delete();
      expected.push_back(log_rec(CodeDataRange, destination, 0, 5, OP_DEQ));
      expect_exact_log(0, "stray_data_ended stray of another total", expected);
      expect_unwritten(destination, 256, 8'hb4, "stray_data_ended stray of another total");
    end
    clear_logs();
    memory_latency(0);
    g_log_data_heads = 1'b0;
    check_end("stray_data_ended");
  endtask

  // Error log under load

  // Mean and largest latency of synchronous DEQ_PTRs on a ring that holds enough elements
  task automatic deq_latency(int tile, int core, aln_gaddr_t ring, int samples,
                             output longint unsigned largest, output longint unsigned total);
    aln_cmd_rec rec;
    largest = 0;
    total = 0;
    for (int i = 0; i < samples; i++) begin
      rec = cmd(tile, core, OP_DEQ_PTR, ring);
      run_sync(rec);
      expect_status(rec, ST_OK, "log_storm dequeue");
      total += rec.complete_time - rec.launch_time;
      if (rec.complete_time - rec.launch_time > largest) begin
        largest = rec.complete_time - rec.launch_time;
      end
    end
  endtask

  // Payload writes into a region that answers SLVERR make a storm of write error records at the
  // home while a local core's DEQ_PTRs on a healthy ring are timed
  task automatic test_log_storm();
    localparam int Samples = 16;
    localparam int Failing = 24;
    localparam int Latency = 40;
    aln_gaddr_t ring;
    aln_gaddr_t rings[LocalCores];
    aln_gaddr_t buffers[$];
    aln_gaddr_t source;
    aln_cmd_rec enqs[$];
    longint unsigned solo_max;
    longint unsigned solo_total;
    longint unsigned busy_max;
    longint unsigned busy_total;
    longint unsigned bound;
    int count;
    longint unsigned overflow;
    int ready;
    clear_logs();
    ready = g_ready_percent;
    g_ready_percent = 100;
    memory_latency(Latency);
    ring = make_ring(1, 6, 1'b0, 8, 0);
    for (int i = 0; i < 2 * Samples + 8; i++) begin
      run_sync(cmd(1, 1, OP_ENQ_PTR, ring, 64'h8000 + 64'(i)));
    end
    deq_latency(1, 0, ring, Samples, solo_max, solo_total);

    // Buffers of the failing rings lie in lines that answer SLVERR
    for (int c = 0; c < LocalCores; c++) begin
      rings[c] = make_ring(1, 3, 1'b1, 2048, 4);
      buffers.delete();
      for (int i = 0; i < 4; i++) begin
        aln_gaddr_t buffer;
        buffer = aln_gaddr_t'(model.rd64(pool_array(rings[c]) + aln_gaddr_t'(8 * i)));
        for (int b = 0; b < 2048; b += 64) g_write_err[line_of(buffer + aln_gaddr_t'(b))] = 1'b1;
      end
    end
    source = alloc(0, 2048 + 64) + 8;
    poke_random(source, 2048);
    for (int i = 0; i < Failing; i++) begin
      enqs.push_back(cmd(0, i % LocalCores, OP_ENQ, rings[i % LocalCores], 64'(source), '0, '0,
                         2048));
    end
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        for (int i = core; i < Failing; i += LocalCores) launch_async(enqs[i]);
      join_none
    end
    cycles(100);
    deq_latency(1, 0, ring, Samples, busy_max, busy_total);
    wait fork;
    wait_all_done();
    g_write_err.delete();
    foreach (enqs[i]) expect_status(enqs[i], ST_MEM_ERROR, "log_storm failing enqueue");

    // At most one 256-byte burst of each of the other five requesters per waiting access, and a
    // grant of one domain every other cycle among the nine sources of the home
    bound = solo_max + 5 * BurstBeats + 2 * 8;
    $display("log_storm: DEQ_PTR alone mean %0d largest %0d, %s mean %0d largest %0d %s %0d",
             solo_total / Samples, solo_max, "in the storm", busy_total / Samples, busy_max,
             "bound", bound);
    if (busy_max > bound) begin
      tb_error($sformatf("log_storm: a DEQ_PTR took %0d cycles during the storm, bound %0d",
                         busy_max, bound));
    end
    cycles(500);
    read_status(1, count, overflow);
    $display("log_storm: home log %0d records, %0d not kept", count, overflow);
    if (count != LogDepth) begin
      tb_error($sformatf("log_storm: the home log holds %0d records, expected %0d", count,
                         LogDepth));
    end
    if (longint'(count) + overflow < longint'(Failing) || overflow == 0) begin
      tb_error($sformatf("log_storm: %0d kept and %0d counted for %0d failed enqueues", count,
                         overflow, Failing));
    end
    clear_logs();
    read_status(1, count, overflow);
    if (count != 0 || overflow != 0) begin
      tb_error($sformatf("log_storm: ERR_CLEAR left %0d records and %0d counted", count,
                         overflow));
    end
    memory_latency(0);
    g_ready_percent = ready;
    check_end("log_storm");
  endtask

  // Tracked writes and quotas

  // The engine of home tile 1 resets alone while 20 tracked slot writes of tile 0's cores are out
  // at its 400-cycle memory. Those commands are lost, and the tile works again after the reset.
  task automatic test_home_reset_tracked();
    localparam int Cores = 4;
    localparam int PerCore = 5;
    aln_gaddr_t old_rings[Cores];
    aln_gaddr_t rings[2];
    aln_cmd_rec lost[$];
    aln_cmd_rec rec;
    aln_ring_desc_t desc;
    for (int c = 0; c < Cores; c++) old_rings[c] = make_ring(1, 4, 1'b0, 8, 0);
    memory_latency(400);
    for (int c = 0; c < Cores; c++) begin
      for (int i = 0; i < PerCore; i++) begin
        rec = cmd(0, c, OP_ENQ_PTR, old_rings[c], 64'(c * 256 + i + 1));
        launch_async(rec);
        lost.push_back(rec);
      end
    end
    cycles(100);
    foreach (lost[i]) begin
      if (lost[i].done) begin
        tb_error($sformatf("home_reset_tracked: %s completed before the reset",
                           lost[i].describe()));
      end
    end

    // Tile 1 alone, with its memory and L2
    drivers[1].running = 1'b0;
    tile_reset_n[1] = 1'b0;
    cycles(1);
    drivers[1].clear();
    cycles(11);
    tile_reset_n[1] = 1'b1;
    first_cycle_status(1, "home_reset_tracked");
    reconfigure(1);
    memory_latency(0);
    cycles(3000);
    foreach (lost[i]) begin
      if (lost[i].done) begin
        tb_error($sformatf("home_reset_tracked: %s completed %s after the home reset",
                           lost[i].describe(), lost[i].status.name()));
      end
      forget_tag(0, lost[i].core, lost[i].tag);
    end
    board.records.delete();
    foreach (old_rings[c]) begin
      desc = aln_ring_desc_t'(model.rd_line(old_rings[c]));
      model.mask(old_rings[c], LineBytes);
      model.mask(desc.ring_base, 8 << 4);
      model.ring_values.delete(old_rings[c]);
    end

    // New rings at the reset home, from its own cores and from tile 0's other cores
    for (int t = 0; t < 2; t++) rings[t] = make_ring(1, 4, 1'b0, 8, 0);
    for (int k = 0; k < 2; k++) begin
      for (int c = Cores; c < LocalCores; c++) begin
        run_sync(cmd(0, c, OP_ENQ_PTR, rings[0], 64'(16'h900 + c * 4 + k)));
        run_sync(cmd(1, c, OP_ENQ_PTR, rings[1], 64'(16'ha00 + c * 4 + k)));
      end
    end
    for (int k = 0; k < 2 * (LocalCores - Cores); k++) begin
      run_sync(cmd(1, k % LocalCores, OP_DEQ_PTR, rings[0]));
      run_sync(cmd(0, Cores + k % Cores, OP_DEQ_PTR, rings[1]));
    end
    check_end("home_reset_tracked");
    cycles(200);
    check_link_credits("home_reset_tracked");
  endtask

  // Domain 1 has quota 4 and three DEQ_PTRs waiting on R2. A tracked ENQ_PTR on R1 of the domain
  // is out at 400-cycle memory when another core of the domain sends the ENQ_PTR that wakes R2's
  // oldest waiter.
  task automatic test_quota_tracked();
    localparam int Quota = 4;
    localparam int Latency = 400;
    aln_gaddr_t first_ring;
    aln_gaddr_t second_ring;
    aln_cmd_rec waiters[$];
    aln_cmd_rec tracked;
    aln_cmd_rec wake;
    logic [63:0] value;
    set_domain_one(4, aln_rights_t'(AllRights), '0, aln_gaddr_t'(TopAddress));
    set_quota(1, Quota);
    first_ring = make_ring(1, 3, 1'b0, 8, 0);
    second_ring = make_ring(1, 3, 1'b0, 8, 0, 8);
    priv_wr(1, PRIV_CTRL, 64'h100);
    memory_latency(Latency);
    for (int i = 0; i < Quota - 1; i++) begin
      waiters.push_back(cmd(0, 4 + i, OP_DEQ_PTR, second_ring, '0, '0, '0, 0, 4000));
      launch_async(waiters[i]);
      cycles(40);
    end
    cycles(600);
    foreach (waiters[i]) expect_waiting(waiters[i], "quota_tracked waiter");

    tracked = cmd(1, 7, OP_ENQ_PTR, first_ring, 64'h9101);
    wake = cmd(1, 6, OP_ENQ_PTR, second_ring, 64'h9201);
    fork
      run_sync(tracked);
      begin
        cycles(4);
        run_sync(wake);
      end
    join
    expect_status(tracked, ST_OK, "quota_tracked tracked enqueue");
    expect_status(wake, ST_OK, "quota_tracked waking enqueue");
    $display("quota_tracked: tracked ENQ_PTR %0d cycles, waking ENQ_PTR %0d cycles",
             tracked.complete_time - tracked.launch_time, wake.complete_time - wake.launch_time);
    if (wake.complete_time - wake.launch_time > 4 * Latency) begin
      tb_error($sformatf("quota_tracked: the waking ENQ_PTR took %0d cycles",
                         wake.complete_time - wake.launch_time));
    end
    wait_until_done(waiters[0], 4 * Latency + 2000);
    if (!waiters[0].done || waiters[0].status != ST_OK || waiters[0].result0 != 64'h9201) begin
      tb_error($sformatf("quota_tracked: the oldest waiter %s was not woken with the element",
                         waiters[0].describe()));
    end
    priv_rd(1, PRIV_COUNTERS + 12'd64 + 12'd32, value);
    $display("quota_tracked: domain 1 peak %0d entries", value[15:8]);
    if (value[15:8] > Quota) begin
      tb_error($sformatf("quota_tracked: domain 1 held %0d entries, quota %0d", value[15:8],
                         Quota));
    end
    for (int i = 1; i < Quota - 1; i++) run_sync(cmd(1, 6, OP_ENQ_PTR, second_ring, 64'h9201 + i));
    wait_all_done();
    foreach (waiters[i]) expect_status(waiters[i], ST_OK, "quota_tracked waiter");
    memory_latency(0);
    set_quota(1, 0);
    check_end("quota_tracked");
  endtask

  // Memory port places

  // Three DEQ_PTRs read slots whose ENQ_PTR writes are still out at 100-cycle memory. A fourth
  // DEQ_PTR of a slot written long before, and the slot writes of a hot ring, must not wait a
  // memory latency behind them.
  task automatic test_read_places();
    localparam int Latency = 100;
    localparam int Samples = 8;
    aln_gaddr_t fresh[3];
    aln_gaddr_t old_ring;
    aln_gaddr_t hot;
    aln_cmd_rec puts[3];
    aln_cmd_rec takes[3];
    aln_gaddr_t held_rings[4];
    aln_cmd_rec held_puts[4];
    aln_cmd_rec held_takes[4];
    aln_cmd_rec rec;
    aln_cmd_rec fourth;
    aln_cmd_rec hot_puts[$];
    longint unsigned read_solo;
    longint unsigned write_solo;
    longint unsigned hot_max;
    longint unsigned held_until;
    int ready;
    ready = g_ready_percent;
    g_ready_percent = 100;
    old_ring = make_ring(1, 5, 1'b0, 8, 0);
    hot = make_ring(1, 5, 1'b0, 8, 0);
    for (int i = 0; i < Samples + 2; i++) run_sync(cmd(1, 6, OP_ENQ_PTR, old_ring, 64'hb000 + i));
    memory_latency(Latency);

    // Latency alone of a DEQ_PTR of an old slot and of an ENQ_PTR on the hot ring, both lines
    // cached first
    run_sync(cmd(1, 7, OP_ENQ_PTR, hot, 64'hbf00));
    run_sync(cmd(1, 7, OP_DEQ_PTR, hot));
    read_solo = 0;
    write_solo = 0;
    for (int i = 0; i < Samples; i++) begin
      rec = cmd(1, 6, OP_DEQ_PTR, old_ring);
      run_sync(rec);
      if (rec.complete_time - rec.launch_time > read_solo) begin
        read_solo = rec.complete_time - rec.launch_time;
      end
      rec = cmd(1, 7, OP_ENQ_PTR, hot, 64'hc000 + i);
      run_sync(rec);
      if (rec.complete_time - rec.launch_time > write_solo) begin
        write_solo = rec.complete_time - rec.launch_time;
      end
      run_sync(cmd(1, 7, OP_DEQ_PTR, hot));
    end

    // Three enqueue and dequeue pairs on empty rings, then the fourth read and the hot writes
    for (int k = 0; k < 3; k++) fresh[k] = make_ring(1, 3, 1'b0, 8, 0);
    for (int k = 0; k < 3; k++) begin
      puts[k] = cmd(1, k, OP_ENQ_PTR, fresh[k], 64'hd000 + k);
      takes[k] = cmd(1, 3 + k, OP_DEQ_PTR, fresh[k]);
    end
    for (int k = 0; k < 3; k++) launch_async(puts[k]);
    for (int k = 0; k < 3; k++) launch_async(takes[k]);
    fourth = cmd(1, 6, OP_DEQ_PTR, old_ring);
    fork
      run_sync(fourth);
      for (int i = 0; i < 3; i++) begin
        rec = cmd(1, 7, OP_ENQ_PTR, hot, 64'he000 + i);
        hot_puts.push_back(rec);
        run_sync(rec);
      end
    join
    wait_all_done();
    expect_status(fourth, ST_OK, "read_places fourth dequeue");
    foreach (takes[k]) begin
      expect_status(takes[k], ST_OK, "read_places dequeue of a slot being written");
      if (takes[k].done && takes[k].status == ST_OK && takes[k].result0 != 64'hd000 + k) begin
        tb_error($sformatf("read_places: %s read %h", takes[k].describe(), takes[k].result0));
      end
      if (takes[k].launch_time > puts[k].complete_time) begin
        tb_error($sformatf("read_places: %s was launched after its slot write was answered",
                           takes[k].describe()));
      end
    end
    hot_max = 0;
    foreach (hot_puts[i]) begin
      if (hot_puts[i].complete_time - hot_puts[i].launch_time > hot_max) begin
        hot_max = hot_puts[i].complete_time - hot_puts[i].launch_time;
      end
    end

    // A read that overlaps nothing sees at most one burst of each other requester
    $display("read_places: DEQ_PTR alone %0d, beside waiting reads %0d; ENQ_PTR alone %0d, %s %0d",
             read_solo, fourth.complete_time - fourth.launch_time, write_solo, "beside them",
             hot_max);
    if (fourth.complete_time - fourth.launch_time > read_solo + 5 * BurstBeats) begin
      tb_error($sformatf("read_places: the fourth DEQ_PTR took %0d cycles, alone %0d",
                         fourth.complete_time - fourth.launch_time, read_solo));
    end
    if (hot_max > write_solo + 5 * BurstBeats) begin
      tb_error($sformatf("read_places: a hot ring ENQ_PTR took %0d cycles, alone %0d", hot_max,
                         write_solo));
    end

    // The same with the write responses held, so that the reads certainly wait while the next one
    // is made, and with four of them, the most that leave an independent read its pace
    for (int k = 0; k < 4; k++) held_rings[k] = make_ring(1, 3, 1'b0, 8, 0);
    g_bresp_hold[1] = 1'b1;
    for (int k = 0; k < 4; k++) begin
      held_puts[k] = cmd(0, k, OP_ENQ_PTR, held_rings[k], 64'hf000 + k);
      launch_async(held_puts[k]);
    end
    cycles(200);
    for (int k = 0; k < 4; k++) begin
      held_takes[k] = cmd(1, k, OP_DEQ_PTR, held_rings[k]);
      launch_async(held_takes[k]);
    end
    cycles(300);
    fourth = cmd(1, 6, OP_DEQ_PTR, old_ring);
    fork
      run_sync(fourth);
      begin
        cycles(1000);
        held_until = g_cycle;
        g_bresp_hold[1] = 1'b0;
      end
    join
    wait_all_done();
    expect_status(fourth, ST_OK, "read_places fifth dequeue with write responses held");
    foreach (held_takes[k]) begin
      expect_status(held_takes[k], ST_OK, "read_places held dequeue");
      if (held_takes[k].result0 != 64'hf000 + k || held_takes[k].complete_time < held_until) begin
        tb_error($sformatf("read_places: %s read %h at %0d, write responses held until %0d",
                           held_takes[k].describe(), held_takes[k].result0,
                           held_takes[k].complete_time, held_until));
      end
    end
    $display("read_places: with write responses held, the fifth DEQ_PTR took %0d cycles%s",
             fourth.complete_time - fourth.launch_time,
             fourth.complete_time > held_until ? ", until they were released" : "");
    if (fourth.complete_time - fourth.launch_time > read_solo + 5 * BurstBeats) begin
      tb_error($sformatf("read_places: with write responses held the fifth DEQ_PTR took %0d %s %0d",
                         fourth.complete_time - fourth.launch_time, "cycles, alone", read_solo));
    end
    memory_latency(0);
    g_ready_percent = ready;
    check_end("read_places");
  endtask

  // Bulk sink

  // Payload rings whose buffers start 64 bytes into a 256-byte block, so that each 512-byte packet
  // is written in three pieces. ENQs of 2,048 bytes from tile 0 at 400-cycle memory with a large
  // budget keep the home's write limit full of sink writes.
  task automatic test_sink_offset();
    localparam int Rings = 4;
    localparam int PerRing = 4;
    localparam int Bytes = 2048;
    aln_gaddr_t rings[Rings];
    aln_gaddr_t base;
    aln_gaddr_t source;
    aln_cmd_rec rec;
    priv_wr(1, PRIV_GRANT_BUDGET, 64'hffff);
    for (int r = 0; r < Rings; r++) begin
      rings[r] = make_ring(1, 3, 1'b1, Bytes, PerRing);
      base = pool_array(rings[r]);
      for (int i = 0; i < PerRing; i++) begin
        aln_gaddr_t buffer;
        buffer = alloc(1, Bytes + 256, 256) + 64;
        poke64(base + aln_gaddr_t'(8 * i), 64'(buffer));
        poke_random(buffer, Bytes);
      end
      model.track_pool(rings[r]);
    end
    memory_latency(400);
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        for (int i = 0; i < 2; i++) begin
          aln_gaddr_t src;
          src = alloc(0, Bytes + 64) + aln_gaddr_t'(8 * core + i);
          poke_random(src, Bytes);
          launch_async(cmd(0, core, OP_ENQ, rings[(core + i) % Rings], 64'(src), '0, '0, Bytes));
        end
      join_none
    end
    wait fork;
    wait_all_done(400000);
    foreach (board.records[i]) expect_status(board.records[i], ST_OK, "sink_offset enqueue");
    memory_latency(0);
    for (int r = 0; r < Rings; r++) begin
      for (int i = 0; i < PerRing; i++) begin
        aln_gaddr_t dst;
        dst = alloc(0, Bytes + 64) + aln_gaddr_t'(r * 8 + i);
        poke_random(dst, Bytes);
        rec = cmd(0, r, OP_DEQ, rings[r], 64'(dst), '0, '0, Bytes);
        run_sync(rec);
      end
    end
    priv_wr(1, PRIV_GRANT_BUDGET, 64'd4096);
    check_end("sink_offset");
  endtask

  // An ENQ of 1,024 bytes whose last piece answers SLVERR, and a packet that names it and lies
  // outside its buffer, arriving near that write's response. Swept over the arrival time.
  task automatic test_sink_error_stray();
    localparam int Bytes = 1024;
    localparam int Latency = 40;
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t buffer;
    aln_gaddr_t landing;
    aln_data_hdr_t real_hdr;
    aln_data_hdr_t stray;
    aln_cmd_rec enq;
    aln_log_rec_t expected[$];
    int index;
    int from;
    int routed;
    string label;
    clear_logs();
    g_log_data_heads = 1'b1;
    ring = make_ring(1, 3, 1'b1, Bytes, 2);
    memory_latency(Latency);
    for (int round = 0; round < 24; round++) begin
      label = $sformatf("sink_error_stray delay %0d", 4 * round);
      buffer = aln_gaddr_t'(model.rd64(pool_array(ring) + 8));
      g_write_err[line_of(buffer + Bytes - 8)] = 1'b1;
      landing = alloc(1, 256);
      for (int i = 0; i < 256; i += 8) poke64(landing + aln_gaddr_t'(i), '0);
      source = alloc(0, Bytes + 64) + aln_gaddr_t'(round);
      poke_random(source, Bytes);
      from = g_data_heads.size();
      routed = g_bulk_routed.exists(1) ? g_bulk_routed[1] : 0;
      enq = cmd(0, round % LocalCores, OP_ENQ, ring, 64'(source), '0, '0, Bytes);
      launch_async(enq);
      next_data_head(from, 1, index, real_hdr);
      if (index < 0) begin
        tb_error({label, ": no DATA packet of the enqueue"});
        break;
      end
      while ((g_bulk_routed.exists(1) ? g_bulk_routed[1] : 0) < routed + 2 && !enq.done) cycles(1);
      cycles(Latency - 16 + 4 * round);
      stray = real_hdr;
      stray.dst_addr = landing;
      stray.bytes = 10'd256;
      stray.last = 1'b0;
      inject_data(1, 0, stray, 8'hd7);
      wait_until_done(enq);
      g_write_err.delete();
      expect_status(enq, ST_MEM_ERROR, label);
      if (real_hdr.dst_addr != buffer && real_hdr.dst_addr != buffer + 512) begin
        tb_error($sformatf("%s: the payload went to %h, the pool's top buffer is %h", label,
                           real_hdr.dst_addr, buffer));
      end
      expected.delete();
      expected.push_back(log_rec(CodeDataRange, stray.dst_addr, 0, round % LocalCores, OP_ENQ));
      expected.push_back(log_rec(CodeWriteError, buffer + 512, 0, round % LocalCores, OP_ENQ));
      expect_exact_log(1, label, expected);
      clear_logs();
      if (!all_bytes(landing, 256, 8'h00)) tb_error({label, ": the stray packet was written"});
      model.mask(buffer, Bytes);
    end
    memory_latency(0);
    g_log_data_heads = 1'b0;
    check_end("sink_error_stray");
  endtask

  // Waiting places

  // A ring at the home whose waiters are released by ENQ_PTRs of one core
  task automatic release_waiters(aln_gaddr_t ring, int tile, int core, int count, ref int value);
    for (int i = 0; i < count; i++) begin
      aln_cmd_rec rec;
      rec = cmd(tile, core, OP_ENQ_PTR, ring, 64'(value++));
      run_sync(rec);
      expect_status(rec, ST_OK, "release of the waiters");
    end
  endtask

  // Waiters of every test here are scored by the test, because so many waiters on one ring are
  // beyond the scoreboard's search
  task automatic score_waiters(aln_cmd_rec waiters[$], aln_gaddr_t rings[$], string label);
    bit seen[logic [63:0]];
    aln_ring_desc_t desc;
    wait_all_done(200000);
    foreach (waiters[i]) begin
      if (!waiters[i].done) continue;
      expect_status(waiters[i], ST_OK, {label, " woken"});
      if (seen.exists(waiters[i].result0)) begin
        tb_error($sformatf("%s: %h taken twice", label, waiters[i].result0));
      end
      seen[waiters[i].result0] = 1'b1;
    end
    foreach (rings[i]) begin
      board.drop_handle(rings[i]);
      model.ring_values.delete(rings[i]);
      model.mask(rings[i], LineBytes);
      desc = aln_ring_desc_t'(mem_line(rings[i]));
      model.mask(desc.ring_base, 8 << desc.slots_log2);
    end
  endtask

  task automatic first_wait(int tile, int core, aln_gaddr_t ring, aln_status_e status,
                            string label);
    aln_cmd_rec rec;
    rec = cmd(tile, core, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget);
    run_sync(rec);
    expect_status(rec, status, label);
  endtask

  // Small shape: 11 waiters, three of domain 1 with quota 4. Core A of domain 1 is refused first,
  // then a waiter of domain 0 is woken. A's domain cannot let it wait, so A holds no place and the
  // freed place goes to the first domain 0 operation that asks for it.
  task automatic test_hold_quota();
    int limit;
    int value;
    aln_gaddr_t ring0;
    aln_gaddr_t ring1;
    aln_gaddr_t rings[$];
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    aln_cmd_rec taker;
    limit = waiting_limit();
    set_domain_one(6, aln_rights_t'(AllRights), '0, aln_gaddr_t'(TopAddress));
    set_quota(1, 4);
    ring0 = make_ring(1, 6, 1'b0, 8, 0, 255);
    ring1 = make_ring(1, 3, 1'b0, 8, 0, 255);
    rings.push_back(ring0);
    rings.push_back(ring1);
    for (int i = 0; i < 3; i++) begin
      rec = cmd(i / 2, 6 + i % 2, OP_DEQ_PTR, ring1, '0, '0, '0, 0, LongBudget);
      waiters.push_back(rec);
      launch_async(rec);
      cycles(20);
    end
    for (int i = 0; i < limit - 3; i++) begin
      rec = cmd(i % 2, (i / 2) % 6, OP_DEQ_PTR, ring0, '0, '0, '0, 0, LongBudget);
      waiters.push_back(rec);
      launch_async(rec);
      cycles(20);
    end
    cycles(1000);
    foreach (waiters[i]) expect_waiting(waiters[i], "hold_quota waiter");

    // A (tile 1 core 7, domain 1) is refused and recorded
    first_wait(1, 7, ring1, ST_EMPTY, "hold_quota A refused");
    value = 1;
    release_waiters(ring0, 1, 5, 1, value);
    taker = cmd(1, 5, OP_DEQ_PTR, ring0, '0, '0, '0, 0, LongBudget);
    launch_async(taker);
    cycles(600);
    expect_waiting(taker, "hold_quota domain 0 first wait beside A");
    waiters.push_back(taker);
    first_wait(0, 4, ring0, ST_EMPTY, "hold_quota no place left");
    first_wait(1, 7, ring1, ST_EMPTY, "hold_quota A refused by its quota");
    release_waiters(ring0, 1, 5, limit - 3, value);
    release_waiters(ring1, 1, 7, 3, value);
    score_waiters(waiters, rings, "hold_quota");
    set_quota(1, 0);
    check_end("hold_quota");
  endtask

  // Domain 1 has quota 4 and three waiters, and four operations of domain 0 wait. Cores A and then
  // B of domain 1 are refused by the quota. A waiter of domain 1 leaves, and B retries before A:
  // the free places outnumber the recorded sources, so B waits and A's retry completes EMPTY.
  task automatic test_quota_order();
    int value;
    aln_gaddr_t ring0;
    aln_gaddr_t ring1;
    aln_gaddr_t rings[$];
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    aln_cmd_rec retry_b;
    set_domain_one(5, aln_rights_t'(AllRights), '0, aln_gaddr_t'(TopAddress));
    set_quota(1, 4);
    ring0 = make_ring(1, 3, 1'b0, 8, 0, 255);
    ring1 = make_ring(1, 3, 1'b0, 8, 0, 255);
    rings.push_back(ring0);
    rings.push_back(ring1);
    for (int i = 0; i < 3; i++) begin
      rec = cmd(0, 5 + i, OP_DEQ_PTR, ring1, '0, '0, '0, 0, LongBudget);
      waiters.push_back(rec);
      launch_async(rec);
      cycles(20);
    end
    for (int i = 0; i < 4; i++) begin
      rec = cmd(0, i, OP_DEQ_PTR, ring0, '0, '0, '0, 0, LongBudget);
      waiters.push_back(rec);
      launch_async(rec);
      cycles(20);
    end
    cycles(1000);
    foreach (waiters[i]) expect_waiting(waiters[i], "quota_order waiter");
    first_wait(1, 5, ring1, ST_EMPTY, "quota_order A refused by the quota");
    first_wait(1, 6, ring1, ST_EMPTY, "quota_order B refused by the quota");

    // One waiter of domain 1 leaves; B, then A
    value = 1;
    release_waiters(ring1, 1, 7, 1, value);
    cycles(200);
    retry_b = cmd(1, 6, OP_DEQ_PTR, ring1, '0, '0, '0, 0, LongBudget);
    launch_async(retry_b);
    cycles(600);
    expect_waiting(retry_b, "quota_order B's retry");
    waiters.push_back(retry_b);
    first_wait(1, 5, ring1, ST_EMPTY, "quota_order A's retry behind B");
    release_waiters(ring1, 1, 7, 3, value);
    release_waiters(ring0, 1, 7, 4, value);
    score_waiters(waiters, rings, "quota_order");
    set_quota(1, 0);
    check_end("quota_order");
  endtask

  // Three tiles, home tile 0. Every core of tiles 1 and 2 has a DEQ_PTR refused while the waiting
  // places are full and never retries. The waiters are then served, and a new consumer of tile 0
  // retries its first wait until it is given a place, which must be within one hold of the first
  // place freed.
  task automatic test_stale_sources();
    localparam int Retry = 256;
    int limit;
    int value;
    int stale;
    int records;
    aln_gaddr_t ring0;
    aln_gaddr_t ring2;
    aln_gaddr_t rings[$];
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    longint unsigned freed;
    longint unsigned placed;
    longint unsigned earliest;
    longint unsigned latest;
    if (g_num_tiles < 3) begin
      tb_error("stale_sources: needs three tiles");
      return;
    end
    limit = waiting_limit();
    ring0 = make_ring(0, 6, 1'b0, 8, 0, 255);
    ring2 = make_ring(0, 3, 1'b0, 8, 0, 255);
    rings.push_back(ring0);
    rings.push_back(ring2);
    for (int i = 0; i < limit; i++) begin
      rec = cmd(0, i % 6, OP_DEQ_PTR, ring0, '0, '0, '0, 0, LongBudget);
      waiters.push_back(rec);
      launch_async(rec);
      cycles(10);
    end
    cycles(1000);
    foreach (waiters[i]) expect_waiting(waiters[i], "stale_sources waiter");
    stale = 0;
    for (int t = 1; t < 3; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        first_wait(t, c, ring0, ST_EMPTY, "stale_sources refused");
        stale++;
      end
    end
    // The record of refused sources has one place per ordering table entry
    records = stale < OtEntries ? stale : OtEntries;

    // Serve the waiters; places are free from the first one on
    value = 1;
    freed = 0;
    for (int i = 0; i < limit; i++) begin
      rec = cmd(0, 7, OP_ENQ_PTR, ring0, 64'(value++));
      run_sync(rec);
      if (i == 0) freed = rec.launch_time;
    end

    // Every recorded source's hold counts the cycles with a place free from its refusal, all at
    // once, so the stale sources hold no place 2,048 such cycles after the first place was freed.
    // Until then the consumer waits only if the free places outnumber them.
    if (records < limit) begin
      earliest = freed;
      latest = g_cycle + 2 * Retry;
    end else begin
      earliest = freed + HoldCycles;
      latest = freed + HoldCycles + 2 * Retry + 200;
      if (latest < g_cycle + 2 * Retry) latest = g_cycle + 2 * Retry;
    end
    placed = 0;
    while (placed == 0 && g_cycle < latest + OtEntries * HoldCycles) begin
      rec = cmd(0, 6, OP_DEQ_PTR, ring2, '0, '0, '0, 0, LongBudget);
      launch_async(rec);
      cycles(Retry);
      if (!rec.done) begin
        placed = rec.launch_time;
        waiters.push_back(rec);
      end else begin
        expect_status(rec, ST_EMPTY, "stale_sources consumer refused");
      end
    end
    if (placed != 0) begin
      $display("stale_sources: %0d stale sources, %0d recorded, consumer placed %0d cycles %s",
               stale, records, placed - freed, "after the first place was freed");
    end
    if (placed == 0) begin
      tb_error("stale_sources: the consumer was never given a place");
    end else if (placed < earliest || placed > latest) begin
      tb_error($sformatf("stale_sources: the consumer was placed %0d cycles after %s %0d to %0d",
                         placed - freed, "the places freed, expected", earliest - freed,
                         latest - freed));
    end
    release_waiters(ring2, 0, 7, 1, value);
    score_waiters(waiters, rings, "stale_sources");
    check_end("stale_sources");
  endtask

  // Sources A, B, C and D are refused by the limit. B and C are placed while the free places
  // outnumber the recorded sources, which leaves two holes in the record. With one place free
  // after A waits, D's first wait one to six cycles later must be placed too.
  task automatic test_hold_holes();
    int limit;
    int value;
    aln_gaddr_t ring;
    aln_gaddr_t rings[$];
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    aln_cmd_rec placed[$];
    aln_cmd_rec wait_a;
    aln_cmd_rec wait_d;
    logic [1:0] resp_a;
    logic [1:0] resp_d;
    int tag_a;
    int tag_d;
    limit = waiting_limit();
    ring = make_ring(1, 6, 1'b0, 8, 0, 255);
    rings.push_back(ring);
    value = 1;
    for (int delay = 1; delay <= 6; delay++) begin
      string label;
      label = $sformatf("hold_holes D %0d cycles after A", delay);
      for (int i = 0; i < limit; i++) begin
        rec = cmd(i % 2, (i / 2) % 4, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget);
        waiters.push_back(rec);
        launch_async(rec);
        cycles(10);
      end
      cycles(800);

      // Recorded in the order A, B, C, D
      for (int c = 4; c < 8; c++) first_wait(0, c, ring, ST_EMPTY, {label, " refused"});
      release_waiters(ring, 1, 7, 5, value);
      placed.delete();
      placed.push_back(cmd(0, 5, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget));
      placed.push_back(cmd(0, 6, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget));
      placed.push_back(cmd(1, 4, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget));
      foreach (placed[i]) begin
        launch_async(placed[i]);
        waiters.push_back(placed[i]);
        cycles(200);
      end
      cycles(200);
      foreach (placed[i]) expect_waiting(placed[i], {label, " B, C and a new source"});

      // A, then D right behind it
      wait_a = cmd(0, 4, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget);
      wait_d = cmd(0, 7, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget);
      stage_fields(wait_a);
      stage_fields(wait_d);
      tag_a = drivers[0].free_tag(4);
      tag_d = drivers[0].free_tag(7);
      board.add(wait_a);
      board.add(wait_d);
      fork
        launch_word(wait_a, tag_a, resp_a);
        begin
          cycles(delay);
          launch_word(wait_d, tag_d, resp_d);
        end
      join
      if (resp_a != RESP_OKAY || resp_d != RESP_OKAY) tb_error({label, ": launch refused"});
      $display("%s: launch words %0d cycles apart", label, wait_d.launch_time - wait_a.launch_time);
      cycles(600);
      expect_waiting(wait_a, {label, " A"});
      expect_waiting(wait_d, {label, " D"});
      waiters.push_back(wait_a);
      waiters.push_back(wait_d);

      // Everyone leaves before the next round
      release_waiters(ring, 1, 7, limit, value);
      wait_all_done(100000);
    end
    score_waiters(waiters, rings, "hold_holes");
    check_end("hold_holes");
  endtask

  // Two waiters of one list and a producer whose structure write fails

  typedef enum int {SECOND_RING, SECOND_POOL, SECOND_EMBEDDED} second_waiter_e;

  // The producer readies one element, which the first waiter takes, so the second one must not be
  // retried behind the failing write. It stays parked and the invalidate cancels it.
  task automatic second_waiter_case(second_waiter_e kind);
    aln_gaddr_t handle;
    aln_gaddr_t fail_line;
    aln_cmd_rec first;
    aln_cmd_rec second;
    aln_cmd_rec put;
    aln_cmd_rec drop;
    aln_cmd_rec enq;
    aln_gaddr_t source[2];
    string name;

    memory_latency(0);
    case (kind)
      SECOND_RING: begin
        name = "fault_waiter pointer ring";
        handle = make_ring(1, 2, 1'b0, 8, 0, 2);
        fail_line = line_of(slot_of(handle, 0));
      end
      SECOND_POOL: begin
        name = "fault_waiter pool";
        handle = make_pool(1, 4, 0, 64, 2);
        fail_line = line_of(pool_array(handle));
      end
      default: begin
        name = "fault_waiter embedded pool";
        handle = make_ring(1, 2, 1'b1, PayloadBytes, 2, 2);
        for (int i = 0; i < 2; i++) begin
          source[0] = alloc(0, PayloadBytes + 64) + 5;
          poke_random(source[0], PayloadBytes);
          enq = cmd(0, 1, OP_ENQ, handle, 64'(source[0]), '0, '0, PayloadBytes);
          run_sync(enq);
          expect_status(enq, ST_OK, {name, " enqueue that empties the pool"});
        end
        fail_line = line_of(pool_array(handle));
      end
    endcase

    // Both waiters of one core, 600 cycles apart
    memory_latency(400);
    for (int i = 0; i < 2; i++) begin
      aln_cmd_rec waiter;
      case (kind)
        SECOND_RING: waiter = cmd(1, 1, OP_DEQ_PTR, handle, '0, '0, '0, 0, LongBudget);
        SECOND_POOL: waiter = cmd(1, 1, OP_POOL_POP, handle, '0, '0, '0, 0, LongBudget);
        default: begin
          source[i] = alloc(0, PayloadBytes + 64) + 3;
          poke_random(source[i], PayloadBytes);
          waiter = cmd(0, 2, OP_ENQ, handle, 64'(source[i]), '0, '0, PayloadBytes, LongBudget);
        end
      endcase
      launch_async(waiter);
      if (i == 0) begin
        first = waiter;
        cycles(600);
      end else begin
        second = waiter;
        cycles(300);
      end
    end
    expect_waiting(first, {name, " first waiter"});
    expect_waiting(second, {name, " second waiter"});

    g_write_err[fail_line] = 1'b1;
    case (kind)
      SECOND_RING: put = cmd(1, 0, OP_ENQ_PTR, handle, 64'h5501);
      default: put = cmd(1, 0, OP_POOL_PUSH, handle, 64'(alloc(1, PayloadBytes)));
    endcase
    launch_async(put);
    wait_until_done(put);
    g_write_err.delete();
    expect_doomed(put, {name, " failing write"});
    cycles(100);
    expect_waiting(second, {name, " second waiter after the failing write"});

    drop = cmd(1, 3, OP_DESC_INVALIDATE, handle);
    run_sync(drop);
    wait_until_done(first);
    wait_until_done(second);
    expect_doomed(first, {name, " first waiter, woken behind the failing write"});
    expect_status(drop, ST_MEM_ERROR, {name, " invalidate of the faulted handle"});
    if (!second.done) tb_error({name, ": second waiter never completed"});
    expect_status(second, ST_CANCELLED, {name, " second waiter, parked before the failing write"});
    memory_latency(0);
  endtask

  task automatic test_fault_waiter(second_waiter_e kind);
    board.write_fault_strict = 1'b1;
    second_waiter_case(kind);
    void'(board.check_all("fault_waiter"));
    board.records.delete();
  endtask

  // Two producers back to back on an empty ring with two waiters, so each waiter takes one element,
  // at 0-cycle and at 400-cycle memory
  task automatic test_wait_two_producers();
    aln_gaddr_t ring;
    aln_cmd_rec waiter[2];
    aln_cmd_rec put[2];
    string name;
    foreach (put[round]) begin
      name = $sformatf("wait_two_producers at %0d-cycle memory", 400 * round);
      memory_latency(0);
      ring = make_ring(1, 2, 1'b0, 8, 0, 2);
      memory_latency(400 * round);
      foreach (waiter[i]) begin
        waiter[i] = cmd(1, 1, OP_DEQ_PTR, ring, '0, '0, '0, 0, LongBudget);
        launch_async(waiter[i]);
        cycles(200);
      end
      foreach (waiter[i]) expect_waiting(waiter[i], {name, " waiter"});
      put[0] = cmd(1, 0, OP_ENQ_PTR, ring, 64'h5601);
      put[1] = cmd(1, 2, OP_ENQ_PTR, ring, 64'h5602);
      fork
        launch_async(put[0]);
        launch_async(put[1]);
      join
      wait_all_done();
      foreach (put[i]) expect_status(put[i], ST_OK, {name, " producer"});
      foreach (waiter[i]) begin
        if (!waiter[i].done) begin
          tb_error($sformatf("%s: waiter %0d never completed", name, i));
          continue;
        end
        expect_status(waiter[i], ST_OK, {name, " waiter"});
      end
      if (waiter[0].done && waiter[1].done && waiter[0].result0 == waiter[1].result0) begin
        tb_error($sformatf("%s: both waiters took %h", name, waiter[0].result0));
      end
    end
    memory_latency(0);
    void'(board.check_all("wait_two_producers"));
    board.records.delete();
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_review_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"fault_late_decision", "fault_no_access", "fault_refused_wait",
                          "fault_waiter_ring", "fault_waiter_pool",
                          "fault_waiter_embedded", "wait_two_producers",
                          "fault_refused_causes", "fault_payload_park", "fault_tracker_full",
                          "fault_records", "fault_atomic_line", "graph_leftover_grant",
                          "graph_chunk_slverr",
                          "stray_data", "stray_data_ended", "log_storm", "home_reset_tracked", "quota_tracked",
                          "read_places", "sink_offset", "sink_error_stray", "hold_quota",
                          "quota_order", "stale_sources", "hold_holes"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "fault_late_decision": test_fault_late_decision();
        "fault_no_access": test_fault_no_access();
        "fault_refused_wait": test_fault_refused_wait();
        "fault_waiter_ring": test_fault_waiter(SECOND_RING);
        "fault_waiter_pool": test_fault_waiter(SECOND_POOL);
        "fault_waiter_embedded": test_fault_waiter(SECOND_EMBEDDED);
        "wait_two_producers": test_wait_two_producers();
        "fault_refused_causes": test_fault_refused_causes();
        "fault_payload_park": test_fault_payload_park();
        "fault_tracker_full": test_fault_tracker_full();
        "fault_records": test_fault_records();
        "fault_atomic_line": test_fault_atomic_line();
        "graph_leftover_grant": test_graph_leftover_grant();
        "graph_chunk_slverr": test_graph_chunk_slverr();
        "stray_data": test_stray_data();
        "stray_data_ended": test_stray_data_ended();
        "log_storm": test_log_storm();
        "home_reset_tracked": test_home_reset_tracked();
        "quota_tracked": test_quota_tracked();
        "read_places": test_read_places();
        "sink_offset": test_sink_offset();
        "sink_error_stray": test_sink_error_stray();
        "hold_quota": test_hold_quota();
        "quota_order": test_quota_order();
        "stale_sources": test_stale_sources();
        "hold_holes": test_hold_holes();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_review_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
