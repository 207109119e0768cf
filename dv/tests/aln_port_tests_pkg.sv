// Top-level tests of the home's memory port hazards under a payload stream
package aln_port_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_notify_tests_pkg::priv_wr;
  import aln_completion_tests_pkg::start_async;
  import aln_completion_tests_pkg::wait_done;
  import aln_completion_tests_pkg::expect_empty_log;

  localparam int unsigned Home = 1;
  localparam int unsigned Remote = 0;
  localparam int unsigned PayloadBytes = 2048;
  localparam int unsigned PoolBuffers = 64;
  localparam int unsigned PayloadSlotsLog2 = 12;
  localparam int unsigned PointerSlotsLog2 = 4;
  localparam int unsigned ListBound = 32;
  localparam int unsigned WaitBudget = 'h1000;
  localparam int unsigned Consumers = 6;
  localparam int unsigned WriterCore = 6;
  localparam int unsigned ReaderCore = 7;
  localparam int unsigned WarmElements = 8;
  localparam int unsigned HoldCycles = 400;
  localparam int unsigned Producers = 3;
  localparam int unsigned Drains = 3;
  localparam int unsigned MemLatency = 100;
  localparam int unsigned GrantBudget = 'hffff;

  // Payload writes answered after 300 to 900 cycles keep every write entry of the home busy, so
  // that an entry freed by a write answer is taken again within a few cycles
  localparam int unsigned PayloadWriteLatency = 600;
  localparam int unsigned PayloadWriteSpread = 300;

  // A hazard wait may see a few cycles of the port plus one burst of every other requester
  localparam int unsigned WaitLimit = 64;
  // Longest wait still measured before a trial gives up on the access
  localparam int unsigned GiveUp = 6000;
  localparam int unsigned OpenLimit = 20000;

  bit stream_on;
  int stream_live;
  int consumed;
  int empties;

  // Raw structures, outside the reference model

  function automatic void write_desc(aln_gaddr_t handle, aln_ring_desc_t desc);
    aln_line_t line;
    line = aln_line_t'(desc);
    for (int w = 0; w < WordsPerLine; w++) begin
      mem_write64(handle + aln_gaddr_t'(8 * w), line[64*w+:64]);
    end
  endfunction

  function automatic aln_gaddr_t raw_ring(int tile, int slots_log2, bit payload, int elem_bytes,
                                          int buffers);
    aln_ring_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagPayload] = payload;
    desc.flags[RingFlagInline] = !payload;
    desc.elem_bytes = LengthWidth'(elem_bytes);
    desc.slots_log2 = 5'(slots_log2);
    desc.ring_base = alloc(tile, 8 << slots_log2);
    for (int i = 0; i < (1 << slots_log2); i++) mem_write64(desc.ring_base + aln_gaddr_t'(8 * i), '0);
    desc.wait_bound = 8'(ListBound);
    desc.pool_high = 16'hffff;
    desc.queue_high = 16'hffff;
    if (buffers > 0) begin
      desc.pool_base = alloc(tile, 8 * buffers);
      desc.pool_capacity = 32'(buffers);
      desc.pool_top = 32'(buffers);
      for (int i = 0; i < buffers; i++) begin
        mem_write64(desc.pool_base + aln_gaddr_t'(8 * i), 64'(alloc(tile, elem_bytes)));
      end
    end
    write_desc(handle, desc);
    return handle;
  endfunction

  function automatic aln_gaddr_t raw_pool(int tile, int capacity, int filled);
    aln_pool_desc_t desc;
    aln_line_t line;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_POOL;
    desc.buffer_bytes = XferLenWidth'(LineBytes);
    desc.base = alloc(tile, 8 * capacity);
    desc.capacity = 32'(capacity);
    desc.top = 32'(filled);
    desc.pool_high = 16'hffff;
    for (int i = 0; i < capacity; i++) begin
      mem_write64(desc.base + aln_gaddr_t'(8 * i), i < filled ? 64'(alloc(tile, LineBytes)) : '0);
    end
    line = aln_line_t'(desc);
    for (int w = 0; w < WordsPerLine; w++) mem_write64(handle + aln_gaddr_t'(8 * w), line[64*w+:64]);
    return handle;
  endfunction

  // Payload writes answered late keep the home's write entries busy
  function automatic void slow_buffers(aln_gaddr_t ring, int latency, int spread);
    aln_ring_desc_t desc;
    aln_gaddr_t buffer;
    desc = aln_ring_desc_t'(mem_line(ring));
    for (int i = 0; i < int'(desc.pool_capacity); i++) begin
      buffer = aln_gaddr_t'(mem_read64(desc.pool_base + aln_gaddr_t'(8 * i)));
      for (int b = 0; b < int'(desc.elem_bytes); b += LineBytes) begin
        g_write_line_latency[line_of(buffer + aln_gaddr_t'(b))] = latency
            + $urandom_range(2 * spread) - spread;
      end
    end
  endfunction

  // Port log searches

  function automatic bit covers(aln_gaddr_t addr, int beats, aln_gaddr_t word);
    aln_gaddr_t first;
    first = addr & ~aln_gaddr_t'(DataBytes - 1);
    return word >= first && word < first + aln_gaddr_t'(beats * DataBytes);
  endfunction

  function automatic longint first_ar(aln_gaddr_t word, longint unsigned after);
    foreach (g_ar_log[i]) begin
      if (g_ar_log[i].cycle >= after && covers(g_ar_log[i].addr, g_ar_log[i].beats, word)) begin
        return longint'(g_ar_log[i].cycle);
      end
    end
    return -1;
  endfunction

  function automatic longint first_aw(aln_gaddr_t word, longint unsigned after);
    foreach (g_aw_log[i]) begin
      if (g_aw_log[i].cycle >= after && covers(g_aw_log[i].addr, g_aw_log[i].beats, word)) begin
        return longint'(g_aw_log[i].cycle);
      end
    end
    return -1;
  endfunction

  function automatic longint first_answer(aln_gaddr_t word, longint unsigned after);
    foreach (g_write_answers[i]) begin
      if (g_write_answers[i].cycle >= after
          && covers(g_write_answers[i].addr, g_write_answers[i].beats, word)) begin
        return longint'(g_write_answers[i].cycle);
      end
    end
    return -1;
  endfunction

  function automatic longint first_read_answer(aln_gaddr_t word, longint unsigned after);
    foreach (g_r_log[i]) begin
      if (g_r_log[i].cycle >= after && covers(g_r_log[i].addr, g_r_log[i].beats, word)) begin
        return longint'(g_r_log[i].cycle);
      end
    end
    return -1;
  endfunction

  function automatic void clear_port_logs();
    g_r_log.delete();
    g_ar_log.delete();
    g_aw_log.delete();
    g_write_answers.delete();
  endfunction

  // Payload stream

  // Async 2,048-byte ENQs of one remote core on every tag it has free, each with a wait budget
  task automatic produce(int core, aln_gaddr_t ring);
    aln_gaddr_t source;
    stream_live++;
    source = alloc(Remote, PayloadBytes + 64) + aln_gaddr_t'(8 * core);
    for (int i = 0; i < PayloadBytes; i += 8) begin
      mem_write64(source + aln_gaddr_t'(i), {$urandom, $urandom});
    end
    while (stream_on) begin
      aln_cmd_rec rec;
      rec = cmd(Remote, core, OP_ENQ, ring, 64'(source), '0, '0, PayloadBytes, WaitBudget);
      start_async(rec);
      fork
        begin
          automatic aln_cmd_rec enq = rec;
          bit done;
          wait_done(enq, OpenLimit, "port stream", done);
          if (done && enq.status != ST_OK) begin
            tb_error($sformatf("port stream: %s completed %s", enq.describe(), enq.status.name()));
          end
        end
      join_none
    end
    stream_live--;
  endtask

  // Local DEQ_PTRs of the payload ring, each buffer pushed back to the ring's pool
  task automatic consume(int core, aln_gaddr_t ring);
    stream_live++;
    while (stream_on) begin
      aln_cmd_rec take;
      aln_cmd_rec push;
      take = cmd(Home, core, OP_DEQ_PTR, ring);
      run_direct(take);
      if (take.status == ST_EMPTY) begin
        cycles(20);
        continue;
      end
      if (take.status != ST_OK) begin
        tb_error($sformatf("port stream: %s completed %s", take.describe(), take.status.name()));
        break;
      end
      push = cmd(Home, core, OP_POOL_PUSH, ring, 64'(take.result0[47:0]));
      run_direct(push);
      if (push.status != ST_OK) begin
        tb_error($sformatf("port stream: %s completed %s", push.describe(), push.status.name()));
        break;
      end
      consumed++;
    end
    stream_live--;
  endtask

  // Remote DEQs of the payload ring, whose pushes add reads of the buffers at the home
  task automatic drain(int core, aln_gaddr_t ring);
    aln_gaddr_t destination;
    stream_live++;
    destination = alloc(Remote, PayloadBytes, 256);
    while (stream_on) begin
      aln_cmd_rec take;
      take = cmd(Remote, core, OP_DEQ, ring, 64'(destination), '0, '0, PayloadBytes);
      run_direct(take);
      if (take.status == ST_EMPTY) begin
        cycles(20);
        continue;
      end
      if (take.status != ST_OK) begin
        tb_error($sformatf("port stream: %s completed %s", take.describe(), take.status.name()));
        break;
      end
      consumed++;
    end
    stream_live--;
  endtask

  task automatic start_stream(aln_gaddr_t ring);
    stream_on = 1'b1;
    stream_live = 0;
    consumed = 0;
    for (int c = 0; c < Producers; c++) begin
      automatic int core = c;
      fork
        produce(core, ring);
      join_none
    end
    for (int c = 0; c < Consumers; c++) begin
      automatic int core = c;
      fork
        consume(core, ring);
      join_none
    end
    #0;
  endtask

  task automatic stop_stream(string label);
    int waited;
    stream_on = 1'b0;
    waited = 0;
    while (stream_live > 0 && waited < 4 * OpenLimit) begin
      cycles(16);
      waited += 16;
    end
    if (stream_live > 0) tb_error($sformatf("%s: %0d stream loops never ended", label, stream_live));
  endtask

  // Read released by a write answer

  // One trial: the ENQ_PTR's slot write is held at memory while a DEQ_PTR of the same slot waits
  // for it, then answered. Returns the cycles from the answer to the slot read on AR, or -1.
  task automatic read_trial(aln_gaddr_t ring, aln_gaddr_t slot, logic [63:0] value, string label,
                            output longint wait_cycles);
    aln_cmd_rec put;
    aln_cmd_rec take;
    longint unsigned start;
    longint write_issued;
    longint read_issued;
    longint answered;
    longint unsigned launched;
    bit done;
    wait_cycles = -1;
    clear_port_logs();
    start = g_cycle;
    g_bresp_hold_word[slot >> 3] = 1'b1;
    put = cmd(Home, WriterCore, OP_ENQ_PTR, ring, value);
    start_async(put);
    take = cmd(Home, ReaderCore, OP_DEQ_PTR, ring, '0, '0, '0, 0, WaitBudget);
    start_async(take);
    write_issued = -1;
    for (int i = 0; i < OpenLimit && write_issued < 0; i++) begin
      cycles(1);
      write_issued = first_aw(slot, start);
    end
    if (write_issued < 0) begin
      tb_error($sformatf("%s: the slot write at %h was not issued", label, slot));
      g_bresp_hold_word.delete();
      return;
    end

    // A DEQ_PTR decided ahead of the ENQ_PTR completes EMPTY when the home has no room for one
    // more waiter, so it is sent again until one reads the held slot
    launched = g_cycle;
    while (g_cycle < launched + HoldCycles) begin
      cycles(1);
      if (take.done && take.status == ST_EMPTY) begin
        take = cmd(Home, ReaderCore, OP_DEQ_PTR, ring, '0, '0, '0, 0, WaitBudget);
        start_async(take);
        launched = g_cycle;
        empties++;
      end
    end
    read_issued = first_ar(slot, start);
    if (read_issued >= 0) begin
      tb_error($sformatf("%s: slot read at %h issued at %0d, its overlapping write is unanswered",
                         label, slot, read_issued));
    end
    g_bresp_hold_word.delete();

    answered = -1;
    for (int i = 0; i < OpenLimit && answered < 0; i++) begin
      cycles(1);
      answered = first_answer(slot, start);
    end
    if (answered < 0) begin
      tb_error($sformatf("%s: the slot write at %h was never answered", label, slot));
      return;
    end
    while (read_issued < 0 && g_cycle < longint'(answered) + GiveUp) begin
      cycles(1);
      read_issued = first_ar(slot, longint'(answered));
    end
    if (read_issued < 0) begin
      tb_error($sformatf("%s: no slot read within %0d cycles of the write answer at %0d (%s %s)",
                         label, GiveUp, answered, take.done ? "DEQ_PTR" : "DEQ_PTR open",
                         take.done ? take.status.name() : ""));
    end else begin
      wait_cycles = read_issued - answered;
    end

    wait_done(put, OpenLimit, label, done);
    if (done) expect_status(put, ST_OK, {label, " ENQ_PTR"});
    wait_done(take, OpenLimit, label, done);
    if (done) begin
      expect_status(take, ST_OK, {label, " DEQ_PTR"});
      if (take.status == ST_OK && take.result0 != value) begin
        tb_error($sformatf("%s: %s read %h, expected %h", label, take.describe(), take.result0,
                           value));
      end
    end
  endtask

  // Write released by a read answer

  // One trial on a fresh pool: the POOL_POP's read of base[top - 1] is held at memory while a
  // POOL_PUSH writes the same word, then answered. Returns the cycles from the last read beat to
  // the push's write on AW, or -1.
  task automatic write_trial(string label, output longint wait_cycles, output bit reached);
    localparam int Filled = 8;
    aln_gaddr_t pool;
    aln_pool_desc_t desc;
    aln_gaddr_t word;
    logic [63:0] old_value;
    aln_cmd_rec pop;
    aln_cmd_rec push;
    longint unsigned start;
    longint read_issued;
    longint write_issued;
    longint answered;
    bit done;
    wait_cycles = -1;
    reached = 1'b0;
    pool = raw_pool(Home, 2 * Filled, Filled);
    desc = aln_pool_desc_t'(mem_line(pool));
    word = desc.base + aln_gaddr_t'(8 * (Filled - 1));
    old_value = mem_read64(word);
    clear_port_logs();
    start = g_cycle;
    g_rdata_hold_word[word >> 3] = 1'b1;
    pop = cmd(Home, WriterCore, OP_POOL_POP, pool);
    start_async(pop);
    read_issued = -1;
    for (int i = 0; i < OpenLimit && read_issued < 0 && !pop.done; i++) begin
      cycles(1);
      read_issued = first_ar(word, start);
    end
    if (read_issued < 0) begin
      g_rdata_hold_word.delete();
      $display("%s: POOL_POP made no read of %h (%s)", label, word,
               pop.done ? pop.status.name() : "open");
      wait_done(pop, OpenLimit, label, done);
      return;
    end

    push = cmd(Home, ReaderCore, OP_POOL_PUSH, pool, 64'(alloc(Home, LineBytes)));
    start_async(push);
    cycles(HoldCycles);
    write_issued = first_aw(word, start);
    if (write_issued >= 0) begin
      tb_error($sformatf("%s: write of %h issued at %0d, its overlapping read is unanswered",
                         label, word, write_issued));
    end
    g_rdata_hold_word.delete();

    answered = -1;
    for (int i = 0; i < OpenLimit && answered < 0; i++) begin
      cycles(1);
      answered = first_read_answer(word, start);
    end
    if (answered < 0) begin
      tb_error($sformatf("%s: the read of %h was never answered", label, word));
      return;
    end
    while (write_issued < 0 && g_cycle < longint'(answered) + GiveUp && !push.done) begin
      cycles(1);
      write_issued = first_aw(word, longint'(answered));
    end
    if (write_issued < 0) write_issued = first_aw(word, longint'(answered));
    if (write_issued >= 0) begin
      reached = 1'b1;
      wait_cycles = write_issued - answered;
    end else begin
      $display("%s: POOL_PUSH wrote %h without a write on AW after the read answer (%s)", label,
               word, push.done ? push.status.name() : "open");
    end

    wait_done(pop, OpenLimit, label, done);
    if (done) begin
      expect_status(pop, ST_OK, {label, " POOL_POP"});
      if (pop.status == ST_OK && pop.result0[47:0] != old_value[47:0]) begin
        tb_error($sformatf("%s: %s returned %h, the word held %h", label, pop.describe(),
                           pop.result0, old_value));
      end
    end
    wait_done(push, OpenLimit, label, done);
    if (done) expect_status(push, ST_OK, {label, " POOL_PUSH"});
  endtask

  task automatic test_port_hazard_release();
    localparam int ReadTrials = 40;
    localparam int WriteTrials = 20;
    aln_gaddr_t payload;
    aln_gaddr_t pointers;
    aln_ring_desc_t desc;
    longint worst;
    int late;
    int read_late;
    int waited;
    string text;
    string label;
    label = "port_hazard_release";
    payload = raw_ring(Home, PayloadSlotsLog2, 1'b1, PayloadBytes, PoolBuffers);
    pointers = raw_ring(Home, PointerSlotsLog2, 1'b0, 8, 0);
    desc = aln_ring_desc_t'(mem_line(pointers));
    g_mem_fixed_latency = MemLatency;
    priv_wr(Home, PRIV_GRANT_BUDGET, 64'(GrantBudget));
    slow_buffers(payload, PayloadWriteLatency, PayloadWriteSpread);
    for (int t = 0; t < g_num_tiles; t++) drivers[t].coal_timeout = 400;
    g_log_port = 1'b1;
    g_log_write_answers = 1'b1;

    start_stream(payload);
    waited = 0;
    while (consumed < WarmElements && waited < 4 * OpenLimit) begin
      cycles(16);
      waited += 16;
    end
    if (consumed < WarmElements) begin
      tb_error($sformatf("%s: %0d elements of the stream consumed in %0d cycles", label,
                         consumed, waited));
    end

    worst = 0;
    late = 0;
    empties = 0;
    text = "";
    for (int k = 0; k < ReadTrials; k++) begin
      longint wait_cycles;
      aln_gaddr_t slot;
      slot = desc.ring_base + aln_gaddr_t'(8 * (k % (1 << PointerSlotsLog2)));
      read_trial(pointers, slot, 64'h7000 + 64'(k), $sformatf("%s trial %0d", label, k),
                 wait_cycles);
      text = {text, $sformatf(" %0d", wait_cycles)};
      if (wait_cycles > worst) worst = wait_cycles;
      if (wait_cycles > WaitLimit) late++;
    end
    $display("%s: slot read after the write answer, cycles per trial:%s", label, text);
    $display("%s: worst %0d, %0d of %0d trials over %0d, %0d stream elements by cycle %0d, %0d %s",
             label, worst, late, ReadTrials, WaitLimit, consumed, g_cycle, empties,
             "DEQ_PTRs sent again");
    read_late = late;

    // A write held behind an overlapping read. Payload writes are answered at the usual latency
    // again, so that the pool write never waits for a free write entry, and remote DEQs join the
    // stream to keep read IDs in use.
    g_write_line_latency.delete();
    for (int c = Producers; c < Producers + Drains; c++) begin
      automatic int core = c;
      fork
        drain(core, payload);
      join_none
    end
    cycles(2000);
    worst = 0;
    late = 0;
    text = "";
    for (int k = 0; k < WriteTrials; k++) begin
      longint wait_cycles;
      bit reached;
      write_trial($sformatf("%s write trial %0d", label, k), wait_cycles, reached);
      if (!reached) begin
        text = {text, " -"};
        continue;
      end
      text = {text, $sformatf(" %0d", wait_cycles)};
      if (wait_cycles > worst) worst = wait_cycles;
      if (wait_cycles > WaitLimit) late++;
    end
    $display("%s: pool write after the read answer, cycles per trial:%s", label, text);
    if (read_late > 0) begin
      tb_error($sformatf("%s: in %0d of %0d trials the slot read waited more than %0d cycles %s",
                         label, read_late, ReadTrials, WaitLimit,
                         "after its only overlapping write was answered"));
    end
    if (late > 0) begin
      tb_error($sformatf("%s: in %0d of %0d trials the pool write waited more than %0d cycles %s",
                         label, late, WriteTrials, WaitLimit,
                         "after its only overlapping read was answered"));
    end

    stop_stream(label);
    cycles(2000);
    g_log_port = 1'b0;
    g_log_write_answers = 1'b0;
    clear_port_logs();
    g_mem_fixed_latency = 0;
    g_write_line_latency.delete();
    priv_wr(Home, PRIV_GRANT_BUDGET, 64'd4096);
    for (int t = 0; t < g_num_tiles; t++) drivers[t].coal_timeout = 64;
    expect_empty_log(Remote, label);
    expect_empty_log(Home, label);
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_port_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"port_hazard_release"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "port_hazard_release": test_port_hazard_release();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_port_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
