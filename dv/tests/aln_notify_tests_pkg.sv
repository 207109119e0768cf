// Top-level tests of notification, interrupts, the error log and the per-domain counters
package aln_notify_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_irq_pkg::*;
  import aln_tests_pkg::*;

  // Software's view of a tile's completion queues, for tiles whose queues the test serves itself
  typedef enum int {
    DRAIN_ON_IRQ,
    DRAIN_HELD
  } aln_drain_e;

  typedef struct {
    int tile;
    int core;
    aln_gaddr_t handle;
    longint unsigned cycle;
  } aln_event_t;

  typedef struct {
    logic [63:0] address;
    logic [3:0] code;
    int tile;
    int core;
    logic [5:0] opcode;
  } aln_log_rec_t;

  aln_irq_model irq_models[int];
  aln_drain_e drain_mode[int][LocalCores];
  aln_event_t events_seen[$];
  int log_count[int];

  localparam logic [5:0] UnusedOpcode = 6'h0e;
  // A completion entry write is attempted once and retried three times
  localparam int unsigned CqWriteAttempts = 4;
  // Cycles between a level that the timeout calls for and the level at the port
  localparam longint unsigned TimeoutSlack = 8;

  // Registers

  task automatic priv_rd(int tile, logic [11:0] offset, output logic [63:0] value);
    drivers[tile].priv_read(PrivPage, offset, value);
  endtask

  task automatic priv_wr(int tile, logic [11:0] offset, logic [63:0] value);
    drivers[tile].priv_write(PrivPage, offset, value);
  endtask

  task automatic page_rd(int tile, int core, logic [11:0] offset, output logic [63:0] value);
    logic [63:0] data[$];
    logic [1:0] resp;
    drivers[tile].read(core * 16 + 5, drivers[tile].page_addr(core, offset), 1, 1'b0, data, resp);
    value = data[0];
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("tile %0d core %0d: read of %h answered %0d", tile, core, offset, resp));
    end
  endtask

  task automatic write_head(int tile, int core, int head);
    logic [1:0] resp;
    if (irq_models.exists(tile)) irq_models[tile].head_write_started(core);
    drivers[tile].write(core * 16 + 3, drivers[tile].page_addr(core, PG_CQ_HEAD), 64'(head),
                        1'b0, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("tile %0d core %0d: CQ_HEAD write answered %0d",
                                              tile, core, resp));
    if (irq_models.exists(tile)) irq_models[tile].set_head(core, head);
  endtask

  function automatic logic [63:0] cq_cfg(bit enable, int timeout, int count, int log2);
    return (64'(enable) << 32) | (64'(timeout) << 16) | (64'(count) << 8) | 64'(log2);
  endfunction

  // Queue settings of one core; only before the core's first completion or with head = tail
  task automatic set_queue(int tile, int core, int log2, int count, int timeout,
                           aln_drain_e mode = DRAIN_ON_IRQ);
    aln_core_driver drv;
    drv = drivers[tile];
    for (int i = 0; i < (1 << log2) * 16; i += 8) begin
      mem_write64(drv.cq_base(core) + aln_gaddr_t'(i), '0);
    end
    priv_wr(tile, PRIV_CQ_CFG + 12'(8 * core), cq_cfg(1'b1, timeout, count, log2));
    drain_mode[tile][core] = mode;
    irq_models[tile].configure(core, drv.cq_base(core), log2, count, timeout);
  endtask

  task automatic disable_queue(int tile, int core, int log2, int count, int timeout);
    irq_models[tile].checked[core] = 1'b0;
    priv_wr(tile, PRIV_CQ_CFG + 12'(8 * core), cq_cfg(1'b0, timeout, count, log2));
  endtask

  // Entries up to the model's tail are handed to the core model; events are kept aside
  function automatic void take_entry(int tile, int core, aln_cq_entry_t entry);
    aln_event_t event_rec;
    if (entry.opcode == aln_opcode_e'(WatermarkEventOpcode)) begin
      event_rec.tile = tile;
      event_rec.core = core;
      event_rec.handle = entry.result0[GlobalAddrWidth-1:0];
      event_rec.cycle = g_cycle;
      events_seen.push_back(event_rec);
      note($sformatf("event t%0d.c%0d handle %h", tile, core, event_rec.handle));
      if (entry.tag != 3'd0 || entry.status != ST_OK || entry.result1 != '0) begin
        tb_error($sformatf("tile %0d core %0d: event entry tag %0d status %0d r1 %h", tile, core,
                           entry.tag, entry.status, entry.result1));
      end
      return;
    end
    if (drivers[tile].async_recs[core][entry.tag] == null) begin
      tb_error($sformatf("tile %0d core %0d: entry for idle tag %0d", tile, core, entry.tag));
      return;
    end
    drivers[tile].consume(core, entry);
  endfunction

  // Entries below CQ_TAIL must be in memory, so software takes those and moves its head there
  task automatic drain(int tile, int core);
    aln_irq_model m;
    logic [63:0] value;
    int tail;
    m = irq_models[tile];
    page_rd(tile, core, PG_CQ_TAIL, value);
    tail = int'(value[31:0]);
    cycles(2);
    if (tail - m.head[core] > (1 << m.size_log2[core]) || tail < m.head[core]) begin
      tb_error($sformatf("tile %0d core %0d: CQ_TAIL %0d with head %0d", tile, core, tail,
                         m.head[core]));
      return;
    end
    if (tail == m.head[core]) return;
    if (m.checked[core] && m.seen_tail[core] < tail) begin
      tb_error($sformatf("tile %0d core %0d: CQ_TAIL %0d covers entries not in memory (%0d seen)",
                         tile, core, tail, m.seen_tail[core]));
    end
    for (int i = m.head[core]; i < tail; i++) take_entry(tile, core, m.entry(core, i));
    write_head(tile, core, tail);
  endtask

  task automatic drain_to(int tile, int core, int target);
    int waited;
    waited = 0;
    while (irq_models[tile].head[core] < target && waited < 20000) begin
      drain(tile, core);
      cycles(16);
      waited += 16;
    end
    if (irq_models[tile].head[core] < target) begin
      tb_error($sformatf("tile %0d core %0d: head %0d never reached %0d", tile, core,
                         irq_models[tile].head[core], target));
    end
  endtask

  // Interrupt-driven software of one core
  task automatic serve(int tile, int core);
    forever begin
      drivers[tile].cycles(1);
      if (drain_mode[tile][core] == DRAIN_ON_IRQ && irq_models[tile].checked[core]
          && drivers[tile].vif.irq[core] && irq_models[tile].pending(core) > 0) begin
        drivers[tile].cycles($urandom_range(8));
        drain(tile, core);
      end
    end
  endtask

  // The test serves this tile's queues itself, with the interrupt model watching every level
  task automatic take_over(int tile);
    drivers[tile].running = 1'b0;
    irq_models[tile] = new(drivers[tile].vif, tile);
    irq_models[tile].start();
    log_count[tile] = 0;
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      set_queue(tile, core, drivers[tile].cq_log2, 1, drivers[tile].coal_timeout);
      fork
        serve(tile, core);
      join_none
    end
  endtask

  // Error log

  task automatic read_record(int tile, int index, output aln_log_rec_t rec);
    logic [63:0] word1;
    priv_rd(tile, PRIV_ERR_LOG + 12'(16 * index), rec.address);
    priv_rd(tile, PRIV_ERR_LOG + 12'(16 * index + 8), word1);
    rec.code = word1[63:60];
    rec.tile = int'(word1[58:52]);
    rec.core = int'(word1[51:48]);
    rec.opcode = word1[45:40];
  endtask

  task automatic read_status(int tile, output int count, output longint unsigned overflow);
    logic [63:0] status;
    priv_rd(tile, PRIV_ERR_STATUS, status);
    count = int'(status[4:0]);
    overflow = longint'(status[47:16]);
  endtask

  // Waits for the next record and checks it. Address modes: 0 exact (or the alternative), 1 the
  // same line, 2 not checked, 3 the first byte of a DATA packet that covers part of the line.
  task automatic expect_record(int tile, string label, logic [3:0] code, logic [63:0] address,
                               int address_mode, int rec_tile, int rec_core, logic [5:0] opcode,
                               bit check_opcode = 1'b1, logic [63:0] alternative = '1);
    int count;
    longint unsigned overflow;
    int waited;
    aln_log_rec_t rec;
    waited = 0;
    do begin
      read_status(tile, count, overflow);
      if (count > log_count[tile]) break;
      cycles(16);
      waited += 16;
    end while (waited < 2000);
    if (count != log_count[tile] + 1) begin
      tb_error($sformatf("%s: tile %0d log holds %0d records, expected %0d", label, tile, count,
                         log_count[tile] + 1));
      if (count <= log_count[tile]) return;
    end
    read_record(tile, log_count[tile], rec);
    log_count[tile] = count;
    $display("%s: record code %0d tile %0d core %0d opcode %h address %h", label, rec.code,
             rec.tile, rec.core, rec.opcode, rec.address);
    if (rec.code != code || rec.tile != rec_tile || rec.core != rec_core
        || (check_opcode && rec.opcode != opcode)) begin
      tb_error($sformatf("%s: record code %0d t%0d.c%0d opcode %h, expected %0d t%0d.c%0d %h",
                         label, rec.code, rec.tile, rec.core, rec.opcode, code, rec_tile,
                         rec_core, opcode));
    end
    if ((address_mode == 0 && rec.address != address && rec.address != alternative)
        || (address_mode == 1 && rec.address[47:6] != address[47:6])
        || (address_mode == 3 && (rec.address > address + 63 || rec.address + 512 <= address)))
    begin
      tb_error($sformatf("%s: record address %h, expected %h", label, rec.address, address));
    end
  endtask

  // No record may be added by what just ran
  task automatic expect_no_record(int tile, string label, int settle = 400);
    int count;
    longint unsigned overflow;
    cycles(settle);
    read_status(tile, count, overflow);
    if (count != log_count[tile]) begin
      tb_error($sformatf("%s: tile %0d log holds %0d records, expected %0d", label, tile, count,
                         log_count[tile]));
      log_count[tile] = count;
    end
  endtask

  // Structures that the reference model does not see, for commands whose completion is dropped

  function automatic aln_gaddr_t raw_ring(int tile, int slots_log2, int wait_bound);
    aln_ring_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagInline] = 1'b1;
    desc.elem_bytes = LengthWidth'(8);
    desc.slots_log2 = 5'(slots_log2);
    desc.ring_base = alloc(tile, 8 << slots_log2);
    desc.wait_bound = 8'(wait_bound);
    desc.pool_high = 16'hffff;
    desc.queue_high = 16'hffff;
    for (int i = 0; i < (1 << slots_log2); i++) begin
      mem_write64(desc.ring_base + aln_gaddr_t'(8 * i), '0);
    end
    for (int w = 0; w < WordsPerLine; w++) begin
      mem_write64(handle + aln_gaddr_t'(8 * w), desc[64*w+:64]);
    end
    return handle;
  endfunction

  function automatic aln_gaddr_t raw_line(int tile);
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    for (int w = 0; w < WordsPerLine; w++) mem_write64(handle + aln_gaddr_t'(8 * w), '0);
    return handle;
  endfunction

  // Launch outside the scoreboard; returns the launch write's response
  task automatic launch_raw(aln_cmd_rec rec, bit async, int tag, output logic [1:0] resp);
    rec.async = async;
    rec.tag = tag;
    drivers[rec.tile].launch(rec, resp);
  endtask

  // A tag whose completion the engine dropped is free again in the core model
  function automatic void forget_tag(int tile, int core, int tag);
    drivers[tile].tag_busy[core][tag] = 1'b0;
    drivers[tile].async_recs[core][tag] = null;
  endfunction

  task automatic expect_slot_busy(int tile, int core, logic [8:0] busy, string label);
    logic [63:0] value;
    page_rd(tile, core, PG_SLOT_BUSY, value);
    if (value[8:0] != busy) begin
      tb_error($sformatf("%s: t%0d.c%0d SLOT_BUSY %h, expected %h", label, tile, core, value[8:0],
                         busy));
    end
  endtask

  function automatic int count_events(aln_gaddr_t handle);
    int n;
    n = 0;
    foreach (events_seen[i]) if (events_seen[i].handle == handle) n++;
    return n;
  endfunction

  task automatic wait_records_done(aln_cmd_rec recs[$], int limit = 100000);
    int waited;
    bit busy;
    waited = 0;
    do begin
      busy = 1'b0;
      foreach (recs[i]) if (recs[i].launched && !recs[i].done) busy = 1'b1;
      if (busy) cycles(16);
      waited += 16;
    end while (busy && waited < limit);
    if (busy) tb_error("commands still in flight at the end of the wait");
  endtask

  task automatic wait_one(aln_cmd_rec rec);
    aln_cmd_rec recs[$];
    recs.push_back(rec);
    wait_records_done(recs);
  endtask

  // Coalescing by count and timeout on every core of tile 0 at once

  task automatic coalesce_stream(int core, int commands, aln_gaddr_t counters[2],
                                 ref aln_cmd_rec recs[$]);
    aln_cmd_rec rec;
    for (int i = 0; i < commands; i++) begin
      rec = cmd(0, core, OP_FETCH_ADD, counters[i % 2], 64'(core * 1000 + i));
      recs.push_back(rec);
      launch_async(rec);
      cycles($urandom_range(60));
    end
  endtask

  task automatic test_coalesce();
    aln_gaddr_t counters[2];
    aln_cmd_rec stream_recs[$];
    aln_cmd_rec held_recs[$];
    aln_cmd_rec rec;
    aln_irq_model m;
    logic [63:0] busy;
    longint unsigned arrived;
    longint unsigned rose;
    longint unsigned earliest;
    longint unsigned latest;
    logic [63:0] tail_value;
    counters[0] = make_line(0);
    counters[1] = make_line(1);
    take_over(0);
    m = irq_models[0];

    // Count 1, count 0 and mixed count and timeout, each drained on its interrupt
    set_queue(0, 0, 6, 1, 2000);
    set_queue(0, 3, 6, 0, 5000);
    set_queue(0, 5, 6, 3, 400);
    set_queue(0, 6, 6, 1, 100);
    set_queue(0, 7, 6, 5, 200);
    // Held queues: count 4, a lone entry past its timeout, and a core that never drains
    set_queue(0, 1, 6, 4, 5000, DRAIN_HELD);
    set_queue(0, 2, 6, 8, 300, DRAIN_HELD);
    set_queue(0, 4, 2, 2, 5000, DRAIN_HELD);

    // Core 4 fills its four slots, and four more completions wait in their tags
    for (int i = 0; i < 8; i++) begin
      rec = cmd(0, 4, OP_FETCH_ADD, counters[i % 2], 64'(400 + i));
      held_recs.push_back(rec);
      launch_async(rec);
    end

    fork
      begin
        fork
          coalesce_stream(0, 24, counters, stream_recs);
          coalesce_stream(3, 24, counters, stream_recs);
          coalesce_stream(5, 24, counters, stream_recs);
          coalesce_stream(6, 24, counters, stream_recs);
          coalesce_stream(7, 24, counters, stream_recs);
        join
      end
      begin
        // Three entries stay below the count of 4
        for (int i = 0; i < 3; i++) begin
          rec = cmd(0, 1, OP_FETCH_ADD, counters[i % 2], 64'(100 + i));
          stream_recs.push_back(rec);
          launch_async(rec);
        end
        while (m.pending(1) < 3) cycles(1);
        cycles(600);
        if (m.rises[1] != 0) tb_error("coalesce: core 1 interrupted below its count");
        rec = cmd(0, 1, OP_FETCH_ADD, counters[1], 64'(103));
        stream_recs.push_back(rec);
        launch_async(rec);
        while (m.pending(1) < 4) cycles(1);
        cycles(m.lag);
        if (!drivers[0].vif.irq[1]) tb_error("coalesce: core 1 not interrupted at its count");

        // One entry taken leaves three, so the level falls
        take_entry(0, 1, m.entry(1, 0));
        write_head(0, 1, 1);
        cycles(8);
        if (drivers[0].vif.irq[1]) tb_error("coalesce: core 1 level held after its head moved");
        drain(0, 1);
        if (m.rises[1] != 1 || m.falls[1] != 1) begin
          tb_error($sformatf("coalesce: core 1 level rose %0d and fell %0d times, expected 1",
                             m.rises[1], m.falls[1]));
        end
      end
      begin
        // A lone entry under a count of 8 interrupts after the timeout of 300
        for (int k = 0; k < 2; k++) begin
          rec = cmd(0, 2, OP_FETCH_ADD, counters[k], 64'(200 + k));
          stream_recs.push_back(rec);
          launch_async(rec);
          // CQ_TAIL is polled, so its advance is known within one read
          tail_value = 64'(k);
          earliest = g_cycle;
          latest = g_cycle;
          while (tail_value == 64'(k)) begin
            earliest = latest;
            latest = g_cycle;
            page_rd(0, 2, PG_CQ_TAIL, tail_value);
          end
          latest = g_cycle;
          arrived = m.arrival[2][m.head[2]];
          while (!drivers[0].vif.irq[2]) cycles(1);
          rose = g_cycle;
          $display({"coalesce: core 2 lone entry %0d: level up %0d cycles after it reached ",
                    "memory, %0d to %0d after CQ_TAIL moved"}, k, rose - arrived, rose - latest,
                   rose - earliest);
          if (rose < earliest + 300 || rose > latest + 300 + TimeoutSlack) begin
            tb_error($sformatf("coalesce: core 2 level up %0d to %0d cycles after CQ_TAIL, not 300",
                               rose - latest, rose - earliest));
          end
          cycles(50);
          drain_to(0, 2, k + 1);
        end
      end
    join

    // The other cores finished while core 4 still holds four completions in its tags
    wait_records_done(stream_recs);
    cycles(200);
    page_rd(0, 4, PG_SLOT_BUSY, busy);
    if (m.pending(4) != 4 || $countones(busy[7:0]) != 4 || !drivers[0].vif.irq[4]) begin
      tb_error($sformatf("coalesce: core 4 shows %0d entries, %0d tags busy, level %0d",
                         m.pending(4), $countones(busy[7:0]), drivers[0].vif.irq[4]));
    end
    drain_to(0, 4, 8);
    wait_records_done(held_recs);
    foreach (held_recs[i]) expect_status(held_recs[i], ST_OK, "coalesce");
    for (int c = 0; c < LocalCores; c++) begin
      $display("coalesce: core %0d level rose %0d times over %0d entries", c, m.rises[c],
               m.head[c]);
    end
    check_end("notify_coalesce");
  endtask

  // The timeout times the oldest entry left after the head moves past an older one

  task automatic test_timeout_oldest();
    aln_gaddr_t counter;
    aln_cmd_rec recs[$];
    aln_cmd_rec rec;
    aln_irq_model m;
    longint unsigned earliest[2];
    longint unsigned latest[2];
    longint unsigned rose;
    logic [63:0] tail_value;
    counter = make_line(0);
    take_over(0);
    m = irq_models[0];
    set_queue(0, 2, 4, 8, 400, DRAIN_HELD);

    // Two entries about 100 cycles apart, each found by polling CQ_TAIL
    for (int k = 0; k < 2; k++) begin
      if (k == 1) cycles(100);
      rec = cmd(0, 2, OP_FETCH_ADD, counter, 64'(10 + k));
      recs.push_back(rec);
      launch_async(rec);
      tail_value  = 64'(k);
      earliest[k] = g_cycle;
      latest[k]   = g_cycle;
      while (tail_value == 64'(k)) begin
        earliest[k] = latest[k];
        latest[k]   = g_cycle;
        page_rd(0, 2, PG_CQ_TAIL, tail_value);
      end
      latest[k] = g_cycle;
    end
    $display("timeout_oldest: second entry passed %0d to %0d cycles after the first",
             earliest[1] - latest[0], latest[1] - earliest[0]);

    // The head moves past the first entry before its timeout
    while (g_cycle < latest[0] + 308) cycles(1);
    if (latest[1] > earliest[0] + 300) begin
      tb_error("timeout_oldest: the second entry came too late for the head write");
    end
    if (drivers[0].vif.irq[2]) tb_error("timeout_oldest: level up before the first timeout");
    take_entry(0, 2, m.entry(2, 0));
    write_head(0, 2, 1);
    while (!drivers[0].vif.irq[2] && g_cycle < latest[1] + 2000) cycles(1);
    rose = g_cycle;
    $display("timeout_oldest: level up %0d to %0d cycles after CQ_TAIL passed the second entry",
             rose - latest[1], rose - earliest[1]);
    if (rose < earliest[1] + 400 || rose > latest[1] + 400 + TimeoutSlack) begin
      tb_error($sformatf("timeout_oldest: level up %0d to %0d cycles after the second entry",
                         rose - latest[1], rose - earliest[1]));
    end
    drain_to(0, 2, 2);
    wait_records_done(recs);
    foreach (recs[i]) expect_status(recs[i], ST_OK, "timeout_oldest");
    check_end("notify_timeout_oldest");
  endtask

  // Completion write errors: once, then on every attempt

  task automatic test_cq_slverr();
    aln_gaddr_t counter;
    aln_gaddr_t lost_counter;
    aln_gaddr_t local_counter;
    aln_gaddr_t ring;
    aln_gaddr_t line;
    aln_gaddr_t slot;
    aln_cmd_rec rec;
    aln_cmd_rec lost;
    aln_cmd_rec behind;
    aln_irq_model m;
    logic [1:0] resp;
    logic [63:0] value;
    logic [127:0] old_slot;
    int hits;
    counter = make_line(1);
    local_counter = make_line(0);
    lost_counter = raw_line(1);
    take_over(0);
    m = irq_models[0];
    priv_wr(0, PRIV_CTRL, 64'h20);
    m.err_cores = 8'h20;
    set_queue(0, 5, 3, 1, 500, DRAIN_HELD);
    line = line_of(drivers[0].cq_base(5));

    // One failed attempt: the retry writes the entry and nothing is logged
    g_write_err[line] = 1'b1;
    rec = cmd(0, 5, OP_FETCH_ADD, counter, 64'd5);
    launch_async(rec);
    while (!(g_write_err_hits.exists(line) && g_write_err_hits[line] >= 1)) cycles(1);
    g_write_err.delete();
    drain_to(0, 5, 1);
    wait_one(rec);
    expect_status(rec, ST_OK, "cq_slverr once");
    if (g_write_err_hits[line] != 1) begin
      tb_error($sformatf("cq_slverr once: %0d failed attempts", g_write_err_hits[line]));
    end
    expect_no_record(0, "cq_slverr once");

    // Two more entries, so the next one takes the last slot of the line
    for (int i = 0; i < 2; i++) begin
      rec = cmd(0, 5, OP_FETCH_ADD, counter, 64'd6);
      launch_async(rec);
      drain_to(0, 5, 2 + i);
    end

    // Every attempt fails: four attempts, a record with the entry's address, the slot skipped,
    // and the entry behind it written meanwhile
    run_sync(cmd(0, 0, OP_FETCH_ADD, local_counter, 64'd1));
    m.checked[5] = 1'b0;
    m.err_state = ERR_IRQ_UNKNOWN;
    g_mem_fixed_latency = 100;
    g_write_err_hits.delete();
    g_write_err[line] = 1'b1;
    slot = drivers[0].cq_base(5) + aln_gaddr_t'(3 * 16);
    old_slot = {mem_read64(slot + 8), mem_read64(slot)};
    lost = cmd(0, 5, OP_FETCH_ADD, lost_counter, 64'd7);
    launch_raw(lost, 1'b1, 6, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("cq_slverr: launch answered %0d", resp));
    while (!(g_write_err_hits.exists(line) && g_write_err_hits[line] >= 1)) cycles(1);
    behind = cmd(0, 5, OP_FETCH_ADD, local_counter, 64'd8);
    launch_async(behind);
    while (m.entry(5, 4).phase != 1'b1) cycles(1);
    $display("cq_slverr persistent: entry behind written after %0d failed attempts",
             g_write_err_hits[line]);
    if (g_write_err_hits[line] >= CqWriteAttempts) begin
      tb_error("cq_slverr persistent: the entry behind waited for every failed attempt");
    end
    expect_record(0, "cq_slverr persistent", ERR_MEM_WRITE, 64'(slot), 0, 0, 5, OP_FETCH_ADD);
    cycles(400);
    hits = g_write_err_hits[line];
    if (hits != CqWriteAttempts) begin
      tb_error($sformatf("cq_slverr persistent: %0d attempts, expected %0d", hits,
                         CqWriteAttempts));
    end
    g_write_err.delete();
    g_mem_fixed_latency = 0;
    page_rd(0, 5, PG_CQ_TAIL, value);
    if (value != 64'd5) tb_error($sformatf("cq_slverr persistent: CQ_TAIL %0d, expected 5", value));
    if ({mem_read64(slot + 8), mem_read64(slot)} != old_slot) begin
      tb_error("cq_slverr persistent: the skipped slot changed");
    end
    forget_tag(0, 5, 6);
    expect_slot_busy(0, 5, 9'h0, "cq_slverr persistent");
    run_direct(cmd(1, 0, OP_DESC_FLUSH, lost_counter));
    if (mem_read64(lost_counter) != 64'd7) tb_error("cq_slverr persistent: the command never ran");

    // The error interrupt reaches core 5 and ERR_CLEAR lowers it
    if (!drivers[0].vif.irq[5]) tb_error("cq_slverr persistent: no error interrupt on core 5");
    take_entry(0, 5, m.entry(5, 4));
    write_head(0, 5, 5);
    cycles(20);
    if (!drivers[0].vif.irq[5]) tb_error("cq_slverr persistent: error interrupt fell early");
    priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
    log_count[0] = 0;
    cycles(20);
    m.err_state = ERR_IRQ_LOW;
    if (drivers[0].vif.irq[5]) tb_error("cq_slverr persistent: error interrupt after ERR_CLEAR");
    wait_one(behind);
    expect_status(behind, ST_OK, "cq_slverr behind");

    // The queue keeps working past the skipped slot
    m.head[5] = 5;
    m.seen_tail[5] = 5;
    m.checked[5] = 1'b1;
    for (int i = 0; i < 5; i++) begin
      rec = cmd(0, 5, OP_FETCH_ADD, counter, 64'd9);
      launch_async(rec);
      drain_to(0, 5, 6 + i);
      wait_one(rec);
    end

    // The skipped slot still holds the phase of its first pass, which is the phase the second pass
    // expects, so from here only CQ_TAIL tells a new entry in that slot from the old one
    m.checked[5] = 1'b0;

    // A completion waiting for room when its queue is disabled is dropped and logged
    set_queue(0, 7, 1, 1, 100, DRAIN_HELD);
    ring = raw_ring(0, 2, 0);
    for (int i = 0; i < 3; i++) begin
      rec = cmd(0, 7, OP_ENQ_PTR, ring, 64'(70 + i));
      launch_raw(rec, 1'b1, i, resp);
    end
    cycles(400);
    page_rd(0, 7, PG_SLOT_BUSY, value);
    if ($countones(value[8:0]) != 1) begin
      tb_error($sformatf("cq_slverr full: t0.c7 SLOT_BUSY %h, expected one tag waiting for room",
                         value[8:0]));
    end
    m.err_state = ERR_IRQ_UNKNOWN;
    disable_queue(0, 7, 1, 1, 100);
    expect_record(0, "cq_slverr drop", ERR_CPL_DROP, 64'h0, 0, 0, 7, OP_ENQ_PTR);
    expect_slot_busy(0, 7, 9'h000, "cq_slverr drop");
    for (int i = 0; i < 3; i++) forget_tag(0, 7, i);
    check_end("notify_cq_slverr");
  endtask

  // One record for each logged class, the overflow past 16, ERR_CLEAR and the error interrupt

  task automatic test_error_log();
    aln_gaddr_t counter;
    aln_gaddr_t foreign;
    aln_gaddr_t region;
    aln_gaddr_t wait_ring;
    aln_gaddr_t bad_desc;
    aln_gaddr_t read_ring;
    aln_gaddr_t write_ring;
    aln_gaddr_t drop_ring;
    aln_gaddr_t pool;
    aln_gaddr_t source;
    aln_gaddr_t cq_slot;
    aln_ring_desc_t desc;
    aln_pool_desc_t pool_desc;
    aln_cmd_rec rec;
    aln_cmd_rec parked;
    aln_irq_model m;
    aln_log_rec_t kept[16];
    aln_log_rec_t again;
    logic [1:0] resp;
    logic [63:0] value;
    int count;
    int records;
    longint unsigned overflow;

    take_over(0);
    m = irq_models[0];
    priv_wr(0, PRIV_CTRL, 64'h24);
    m.err_cores = 8'h24;
    m.err_state = ERR_IRQ_UNKNOWN;
    region = alloc(0, 4096, 4096);
    set_domain_one(6, aln_rights_t'(AllRights), region, region + 4095);
    counter = make_line(0);
    foreign = make_line(0);

    // 1: a sync launch while the sync slot waits
    wait_ring = make_ring(0, 2, 1'b0, 8, 0, 4);
    parked = cmd(0, 1, OP_DEQ_PTR, wait_ring, '0, '0, '0, 0, 4000);
    parked.async = 1'b0;
    board.add(parked);
    drivers[0].launch(parked, resp);
    cycles(200);
    rec = cmd(0, 1, OP_FETCH_ADD, counter, 64'd1);
    launch_raw(rec, 1'b0, 0, resp);
    if (resp != RESP_SLVERR) tb_error($sformatf("error_log busy: launch answered %0d", resp));
    expect_record(0, "error_log busy", ERR_LAUNCH_BUSY, 64'(counter), 0, 0, 1, OP_FETCH_ADD);
    run_sync(cmd(0, 0, OP_ENQ_PTR, wait_ring, 64'h51));
    drivers[0].sync_wait(parked);
    expect_status(parked, ST_OK, "error_log busy");

    // The error interrupt is up on cores 2 and 5 only
    m.err_state = ERR_IRQ_HIGH;
    cycles(m.lag);
    if (drivers[0].vif.irq != 8'h24) begin
      tb_error($sformatf("error_log: levels %b with one record, expected 00100100",
                         drivers[0].vif.irq));
    end

    // 2: an ENQ source outside the domain's windows
    source = alloc(0, 256);
    rec = cmd(0, 6, OP_ENQ, counter, 64'(source), '0, '0, 64);
    run_sync(rec);
    expect_record(0, "error_log rights", ERR_LAUNCH_RIGHTS, 64'(source), 0, 0, 6, OP_ENQ);

    // 3: DENIED from a local core and from a core of the other tile
    rec = cmd(0, 6, OP_FETCH_ADD, foreign, 64'd1);
    run_sync(rec);
    expect_status(rec, ST_DENIED, "error_log denied");
    expect_record(0, "error_log denied", ERR_DENIED, 64'(foreign), 0, 0, 6, OP_FETCH_ADD);
    rec = cmd(1, 7, OP_FETCH_ADD, foreign, 64'd1);
    run_sync(rec);
    expect_status(rec, ST_DENIED, "error_log remote denied");
    expect_record(0, "error_log remote denied", ERR_DENIED, 64'(foreign), 0, 1, 7, OP_FETCH_ADD);

    // 7: a descriptor of an unknown kind
    bad_desc = make_line(0, 64'h0000_0000_0000_00f0);
    rec = cmd(0, 0, OP_ENQ_PTR, bad_desc, 64'd1);
    run_sync(rec);
    expect_status(rec, ST_BAD_DESC, "error_log bad descriptor");
    expect_record(0, "error_log bad descriptor", ERR_BAD_DESC, 64'(bad_desc), 0, 0, 0, OP_ENQ_PTR);

    // 8: an opcode no command uses
    rec = cmd(0, 0, aln_opcode_e'(UnusedOpcode), counter);
    run_sync(rec);
    expect_status(rec, ST_BAD_OP, "error_log bad opcode");
    expect_record(0, "error_log bad opcode", ERR_BAD_OP, 64'(counter), 0, 0, 0, UnusedOpcode);

    // 5: a read error on a descriptor fill
    read_ring = make_ring(0, 2, 1'b0, 8, 0);
    g_read_err[line_of(read_ring)] = 1'b1;
    rec = cmd(1, 2, OP_ENQ_PTR, read_ring, 64'h77);
    run_sync(rec);
    g_read_err.delete();
    expect_status(rec, ST_MEM_ERROR, "error_log read");
    expect_record(0, "error_log read", ERR_MEM_READ, 64'(read_ring), 0, 1, 2, OP_ENQ_PTR);

    // 6: a write error on a ring slot
    write_ring = make_ring(0, 2, 1'b0, 8, 0);
    desc = aln_ring_desc_t'(model.rd_line(write_ring));
    g_write_err[line_of(desc.ring_base)] = 1'b1;
    rec = cmd(0, 3, OP_ENQ_PTR, write_ring, 64'h78);
    run_sync(rec);
    g_write_err.delete();
    expect_status(rec, ST_MEM_ERROR, "error_log write");
    expect_record(0, "error_log write", ERR_MEM_WRITE, 64'(write_ring), 0, 0, 3, OP_ENQ_PTR);
    rec = cmd(0, 3, OP_DESC_INVALIDATE, write_ring);
    run_sync(rec);
    cycles(200);
    read_status(0, count, overflow);
    if (count != log_count[0]) begin
      $display("error_log: the invalidate of the faulted ring added %0d records",
               count - log_count[0]);
      log_count[0] = count;
    end

    // 11: an async launch with the queue disabled, also ahead of a rights failure
    disable_queue(0, 3, 6, 1, 64);
    rec = cmd(0, 3, OP_FETCH_ADD, counter, 64'd1);
    launch_raw(rec, 1'b1, 2, resp);
    if (resp != RESP_SLVERR) tb_error($sformatf("error_log queue off: launch answered %0d", resp));
    expect_record(0, "error_log queue off", ERR_CQ_OFF, 64'(counter), 0, 0, 3, OP_FETCH_ADD);
    expect_slot_busy(0, 3, 9'h0, "error_log queue off");
    disable_queue(0, 6, 6, 1, 64);
    rec = cmd(0, 6, OP_ENQ, counter, 64'(source), '0, '0, 64);
    launch_raw(rec, 1'b1, 0, resp);
    if (resp != RESP_SLVERR) tb_error($sformatf("error_log order: launch answered %0d", resp));
    expect_record(0, "error_log order", ERR_CQ_OFF, 64'(counter), 0, 0, 6, OP_ENQ);
    set_queue(0, 3, 6, 1, 64);
    set_queue(0, 6, 6, 1, 64);

    // 12: a parked async command whose queue is disabled before it completes
    drop_ring = raw_ring(0, 2, 4);
    rec = cmd(0, 4, OP_DEQ_PTR, drop_ring, '0, '0, '0, 0, 4000);
    launch_raw(rec, 1'b1, 5, resp);
    cycles(200);
    disable_queue(0, 4, 6, 1, 64);
    run_direct(cmd(0, 0, OP_ENQ_PTR, drop_ring, 64'h99));
    expect_record(0, "error_log dropped", ERR_CPL_DROP, 64'h0, 0, 0, 4, OP_DEQ_PTR);
    expect_slot_busy(0, 4, 9'h0, "error_log dropped");
    forget_tag(0, 4, 5);
    set_queue(0, 4, 6, 1, 64);

    // 6 on a completion entry: every attempt fails
    cq_slot = drivers[0].cq_base(5);
    g_write_err[line_of(cq_slot)] = 1'b1;
    rec = cmd(0, 5, OP_FETCH_ADD, raw_line(0), 64'd1);
    launch_raw(rec, 1'b1, 1, resp);
    m.checked[5] = 1'b0;
    expect_record(0, "error_log entry write", ERR_MEM_WRITE, 64'(cq_slot), 0, 0, 5, OP_FETCH_ADD);
    g_write_err.delete();
    forget_tag(0, 5, 1);
    write_head(0, 5, 1);
    m.head[5] = 1;
    m.seen_tail[5] = 1;
    m.checked[5] = 1'b1;

    // 13: watermark events for a core above 7 and for a disabled queue
    pool = make_pool(0, 16, 8, 64);
    pool_desc = aln_pool_desc_t'(model.rd_line(pool));
    pool_desc.event_core = 4'd9;
    pool_desc.pool_low = 16'd4;
    pool_desc.pool_high = 16'hffff;
    poke_line(pool, aln_line_t'(pool_desc));
    for (int i = 0; i < 6; i++) run_sync(cmd(0, 0, OP_POOL_POP, pool));
    expect_record(0, "error_log event core 9", ERR_EVENT_DROP, 64'(pool), 0, 0, 9, '0, 1'b0);
    pool = make_pool(0, 16, 8, 64);
    pool_desc = aln_pool_desc_t'(model.rd_line(pool));
    pool_desc.event_core = 4'd4;
    pool_desc.pool_low = 16'd4;
    pool_desc.pool_high = 16'hffff;
    poke_line(pool, aln_line_t'(pool_desc));
    disable_queue(0, 4, 6, 1, 64);
    for (int i = 0; i < 6; i++) run_sync(cmd(0, 0, OP_POOL_POP, pool));
    expect_record(0, "error_log event queue off", ERR_EVENT_DROP, 64'(pool), 0, 0, 4, '0, 1'b0);
    set_queue(0, 4, 6, 1, 64);
    priv_rd(0, PRIV_EVENT_DROPS, value);
    if (value != 64'd2) tb_error($sformatf("error_log: EVENT_DROPS %0d, expected 2", value));

    // Overflow: the log keeps the 16 oldest and counts the rest
    records = log_count[0];
    for (int i = 0; i < 16 - records + 5; i++) begin
      rec = cmd(0, i % 2, aln_opcode_e'(UnusedOpcode), counter);
      run_sync(rec);
      expect_status(rec, ST_BAD_OP, "error_log overflow");
    end
    for (int i = 0; i < 16; i++) read_record(0, i, kept[i]);
    cycles(100);
    read_status(0, count, overflow);
    if (count != 16 || overflow != 5) begin
      tb_error($sformatf("error_log: %0d records and %0d lost, expected 16 and 5", count,
                         overflow));
    end
    for (int i = 0; i < 3; i++) begin
      rec = cmd(0, 0, aln_opcode_e'(UnusedOpcode), counter);
      run_sync(rec);
    end
    cycles(100);
    read_status(0, count, overflow);
    if (count != 16 || overflow != 8) begin
      tb_error($sformatf("error_log: %0d records and %0d lost after three more, expected 16 and 8",
                         count, overflow));
    end
    for (int i = 0; i < 16; i++) begin
      read_record(0, i, again);
      if (again != kept[i]) tb_error($sformatf("error_log: record %0d changed after overflow", i));
    end

    // ERR_CLEAR empties the log, the overflow count and EVENT_DROPS, and lowers the interrupt
    m.err_state = ERR_IRQ_UNKNOWN;
    priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
    cycles(16);
    m.err_state = ERR_IRQ_LOW;
    read_status(0, count, overflow);
    if (count != 0 || overflow != 0) begin
      tb_error($sformatf("error_log: %0d records and %0d lost after ERR_CLEAR", count, overflow));
    end
    priv_rd(0, PRIV_EVENT_DROPS, value);
    if (value != 0) tb_error($sformatf("error_log: EVENT_DROPS %0d after ERR_CLEAR", value));
    log_count[0] = 0;
    cycles(m.lag);
    if ((drivers[0].vif.irq & 8'h24) != 0) tb_error("error_log: error interrupt after ERR_CLEAR");

    // CTRL moves the error interrupt to other cores
    m.err_state = ERR_IRQ_UNKNOWN;
    priv_wr(0, PRIV_CTRL, 64'h81);
    m.err_cores = 8'h81;
    rec = cmd(0, 0, aln_opcode_e'(UnusedOpcode), counter);
    run_sync(rec);
    expect_record(0, "error_log ctrl", ERR_BAD_OP, 64'(counter), 0, 0, 0, UnusedOpcode);
    m.err_state = ERR_IRQ_HIGH;
    cycles(m.lag);
    if (drivers[0].vif.irq != 8'h81) begin
      tb_error($sformatf("error_log: levels %b after CTRL, expected 10000001", drivers[0].vif.irq));
    end
    m.err_state = ERR_IRQ_UNKNOWN;
    priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
    cycles(16);
    m.err_state = ERR_IRQ_LOW;
    log_count[0] = 0;
    check_end("notify_error_log");
  endtask

  // Watermarks: each crossing posted once, re-armed inside the band

  task automatic expect_events(aln_gaddr_t handle, int expected, string label);
    cycles(300);
    if (count_events(handle) != expected) begin
      tb_error($sformatf("watermarks %s: %0d events for %h, expected %0d", label,
                         count_events(handle), handle, expected));
    end
  endtask

  task automatic test_watermarks();
    aln_gaddr_t pool;
    aln_gaddr_t ring;
    aln_gaddr_t extra[3];
    aln_gaddr_t payload_ring;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_pool_desc_t pool_desc;
    aln_ring_desc_t ring_desc;
    aln_cmd_rec rec;
    aln_cmd_rec held[$];
    logic [63:0] buffers[$];
    logic [63:0] value;
    logic [63:0] tail_value;
    int events;
    int turns;
    take_over(0);

    // Standalone pool of 16 at 8, low 4, high 12, events to core 6
    pool = make_pool(0, 16, 8, 64);
    pool_desc = aln_pool_desc_t'(model.rd_line(pool));
    pool_desc.event_core = 4'd6;
    pool_desc.pool_low = 16'd4;
    pool_desc.pool_high = 16'd12;
    poke_line(pool, aln_line_t'(pool_desc));
    for (int i = 8; i < 16; i++) buffers.push_back(64'(alloc(0, 64)));

    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 7; i++) begin
        rec = cmd(0, 0, OP_POOL_POP, pool);
        run_sync(rec);
        buffers.push_back(rec.result0);
      end
      expect_events(pool, 1 + pass, $sformatf("pool low, pass %0d", pass));
      for (int i = 0; i < 7; i++) run_sync(cmd(0, 0, OP_POOL_PUSH, pool, buffers.pop_back()));
      expect_events(pool, 1 + pass, $sformatf("pool back inside, pass %0d", pass));
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 7; i++) run_sync(cmd(0, 0, OP_POOL_PUSH, pool, buffers.pop_front()));
      expect_events(pool, 3 + pass, $sformatf("pool high, pass %0d", pass));
      for (int i = 0; i < 7; i++) begin
        rec = cmd(0, 0, OP_POOL_POP, pool);
        run_sync(rec);
        buffers.push_front(rec.result0);
      end
      expect_events(pool, 3 + pass, $sformatf("pool back inside from high, pass %0d", pass));
    end

    // Ring of 16 with queue high 8, from both tiles
    ring = make_ring(0, 4, 1'b0, 8, 0);
    ring_desc = aln_ring_desc_t'(model.rd_line(ring));
    ring_desc.event_core = 4'd6;
    ring_desc.queue_high = 16'd8;
    poke_line(ring, aln_line_t'(ring_desc));
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < (pass == 0 ? 12 : 10); i++) begin
        run_sync(cmd(i % 2, 1, OP_ENQ_PTR, ring, 64'(pass * 100 + i + 1)));
      end
      expect_events(ring, 1 + pass, $sformatf("queue high, pass %0d", pass));
      for (int i = 0; i < 10; i++) run_sync(cmd(i % 2, 2, OP_DEQ_PTR, ring));
      expect_events(ring, 1 + pass, $sformatf("queue back inside, pass %0d", pass));
    end
    for (int i = 0; i < 2; i++) run_sync(cmd(0, 2, OP_DEQ_PTR, ring));

    // Embedded pool of a payload ring, moved by ENQ and DEQ from the other tile
    payload_ring = make_ring(0, 4, 1'b1, 64, 8);
    ring_desc = aln_ring_desc_t'(model.rd_line(payload_ring));
    ring_desc.event_core = 4'd6;
    ring_desc.pool_low = 16'd3;
    poke_line(payload_ring, aln_line_t'(ring_desc));
    source = alloc(1, 128);
    poke_random(source, 64);
    destination = alloc(1, 128);
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 6; i++) begin
        run_sync(cmd(1, 3, OP_ENQ, payload_ring, 64'(source), '0, '0, 64));
      end
      expect_events(payload_ring, 1 + pass, $sformatf("embedded pool low, pass %0d", pass));
      for (int i = 0; i < 6; i++) begin
        run_sync(cmd(1, 4, OP_DEQ, payload_ring, 64'(destination), '0, '0, 64));
      end
      expect_events(payload_ring, 1 + pass, $sformatf("embedded pool back inside, pass %0d", pass));
    end

    // Two events and a completion wait for a full queue, a third event is dropped and logged
    set_queue(0, 7, 1, 1, 100, DRAIN_HELD);
    for (int i = 0; i < 3; i++) begin
      rec = cmd(0, 7, OP_FETCH_ADD, make_line(1), 64'd1);
      held.push_back(rec);
      launch_async(rec);
    end
    while (irq_models[0].pending(7) < 2) cycles(1);
    cycles(400);
    foreach (extra[k]) begin
      extra[k] = make_pool(0, 8, 6, 64);
      pool_desc = aln_pool_desc_t'(model.rd_line(extra[k]));
      pool_desc.event_core = 4'd7;
      pool_desc.pool_low = 16'd3;
      pool_desc.pool_high = 16'hffff;
      poke_line(extra[k], aln_line_t'(pool_desc));
      for (int i = 0; i < 5; i++) run_sync(cmd(0, 0, OP_POOL_POP, extra[k]));
    end
    expect_record(0, "watermarks third event", ERR_EVENT_DROP, 64'(extra[2]), 0, 0, 7, '0, 1'b0);
    priv_rd(0, PRIV_EVENT_DROPS, value);
    if (value != 64'd1) tb_error($sformatf("watermarks: EVENT_DROPS %0d, expected 1", value));

    // The waiting completion and the events take turns for the two slots freed
    drain_to(0, 7, 2);
    tail_value = 64'd2;
    while (tail_value < 64'd4) begin
      cycles(16);
      page_rd(0, 7, PG_CQ_TAIL, tail_value);
    end
    turns = 0;
    for (int i = 2; i < 4; i++) begin
      if (irq_models[0].entry(7, i).opcode == aln_opcode_e'(WatermarkEventOpcode)) turns++;
    end
    if (turns != 1) begin
      tb_error($sformatf("watermarks: %0d of the two entries after the drain are events, not 1",
                         turns));
    end
    drain_to(0, 7, 5);
    wait_records_done(held);
    events = count_events(extra[0]) + count_events(extra[1]) + count_events(extra[2]);
    if (count_events(extra[0]) != 1 || count_events(extra[1]) != 1 || count_events(extra[2]) != 0)
    begin
      tb_error($sformatf("watermarks: events %0d %0d %0d for the three pools, expected 1 1 0",
                         count_events(extra[0]), count_events(extra[1]), count_events(extra[2])));
    end
    priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
    log_count[0] = 0;
    check_end("notify_watermarks");
  endtask

  // Per-domain counters against the testbench's own counts

  typedef struct {
    longint unsigned grants;
    longint unsigned parked;
    longint unsigned wait_cycles;
    longint unsigned occupancy_sum;
    int current;
    int peak;
    longint unsigned read_cycle;
  } aln_counters_t;

  task automatic read_counters(int tile, int domain, output aln_counters_t counters);
    logic [63:0] value;
    logic [11:0] base;
    base = PRIV_COUNTERS + 12'(64 * domain);
    counters.read_cycle = g_cycle;
    priv_rd(tile, base, value);
    counters.grants = longint'(value);
    priv_rd(tile, base + 12'd8, value);
    counters.parked = longint'(value);
    priv_rd(tile, base + 12'd16, value);
    counters.wait_cycles = longint'(value);
    priv_rd(tile, base + 12'd24, value);
    counters.occupancy_sum = longint'(value);
    priv_rd(tile, base + 12'd32, value);
    counters.current = int'(value[7:0]);
    counters.peak = int'(value[15:8]);
  endtask

  function automatic void expect_count(string label, string what, longint unsigned seen,
                                       longint unsigned low, longint unsigned high);
    if (seen < low || seen > high) begin
      tb_error($sformatf("counters %s: %s is %0d, expected %0d to %0d", label, what, seen, low,
                         high));
    end
  endfunction

  task automatic clear_counters(int tile);
    priv_wr(tile, PRIV_CTRL, 64'h100);
  endtask

  task automatic test_counters();
    aln_gaddr_t counters_at[2];
    aln_gaddr_t rings[2];
    aln_gaddr_t park_ring;
    aln_cmd_rec recs[$];
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    aln_counters_t seen;
    aln_counters_t first;
    aln_counters_t second;
    longint unsigned grants[2][Domains];
    longint unsigned cleared_at[2];
    longint unsigned window;
    int domain;
    set_domain_one(4, aln_rights_t'(AllRights), '0, 48'hffff_ffff_ffff);
    for (int t = 0; t < 2; t++) begin
      counters_at[t] = make_line(t);
      rings[t] = make_ring(t, 4, 1'b0, 8, 0);
    end
    park_ring = make_ring(0, 2, 1'b0, 8, 0, 8);

    // Cleared in a quiet state, every counter reads zero
    for (int t = 0; t < 2; t++) begin
      clear_counters(t);
      cleared_at[t] = g_cycle;
    end
    for (int t = 0; t < 2; t++) begin
      for (int d = 0; d < Domains; d++) begin
        read_counters(t, d, seen);
        if (seen.grants != 0 || seen.parked != 0 || seen.wait_cycles != 0
            || seen.occupancy_sum != 0 || seen.current != 0 || seen.peak != 0) begin
          tb_error($sformatf("counters: tile %0d domain %0d not zero after the clear", t, d));
        end
      end
    end

    // Every core of both tiles, domains 0 and 1, on counters and rings of both tiles
    foreach (grants[t, d]) grants[t][d] = 0;
    fork
      begin
        for (int t = 0; t < 2; t++) begin
          for (int c = 0; c < LocalCores; c++) begin
            automatic int tile = t;
            automatic int core = c;
            fork
              begin
                aln_cmd_rec mine;
                for (int i = 0; i < 12; i++) begin
                  int home;
                  home = (core + i) % 2;
                  case (i % 3)
                    0: mine = cmd(tile, core, OP_FETCH_ADD, counters_at[home], 64'(i + 1));
                    1: mine = cmd(tile, core, OP_ENQ_PTR, rings[home],
                                  64'(tile * 1000 + core * 16 + i));
                    default: mine = cmd(tile, core, OP_DEQ_PTR, rings[home]);
                  endcase
                  recs.push_back(mine);
                  if ($urandom_range(1) == 1) run_sync(mine);
                  else launch_async(mine);
                  cycles($urandom_range(10));
                end
              end
            join_none
          end
        end
        wait fork;
      end
    join
    wait_records_done(recs);
    foreach (recs[i]) begin
      domain = model.domain_of(recs[i].tile, recs[i].core);
      grants[int'(home_of(recs[i].handle))][domain]++;
    end
    for (int t = 0; t < 2; t++) begin
      for (int d = 0; d < Domains; d++) begin
        string label;
        label = $sformatf("workload tile %0d domain %0d", t, d);
        read_counters(t, d, seen);
        window = seen.read_cycle - cleared_at[t];
        $display("counters %s: grants %0d parked %0d wait %0d sum %0d current %0d peak %0d",
                 label, seen.grants, seen.parked, seen.wait_cycles, seen.occupancy_sum,
                 seen.current, seen.peak);
        expect_count(label, "grants", seen.grants, grants[t][d], grants[t][d]);
        expect_count(label, "parked waits", seen.parked, 0, 0);
        expect_count(label, "admission wait cycles", seen.wait_cycles, 0,
                     grants[t][d] == 0 ? 0 : window);
        expect_count(label, "occupancy sum", seen.occupancy_sum, grants[t][d],
                     window * OtEntries);
        expect_count(label, "current", seen.current, 0, 0);
        expect_count(label, "peak", seen.peak, grants[t][d] == 0 ? 0 : 1,
                     grants[t][d] < OtEntries ? grants[t][d] : OtEntries);
      end
    end

    // Three parked waiters of domain 1: occupancy and parked waits, nothing waiting at admission
    clear_counters(0);
    for (int i = 0; i < 3; i++) begin
      rec = cmd(i == 2 ? 1 : 0, 4 + i, OP_DEQ_PTR, park_ring, '0, '0, '0, 0, 8000);
      waiters.push_back(rec);
      launch_async(rec);
    end
    cycles(400);
    read_counters(0, 1, first);
    cycles(1000);
    read_counters(0, 1, second);
    expect_count("parked", "grants", second.grants, 3, 3);
    expect_count("parked", "parked waits", second.parked, 3, 3);
    expect_count("parked", "current", second.current, 3, 3);
    expect_count("parked", "peak", second.peak, 3, 3);
    expect_count("parked", "grants while parked", second.grants - first.grants, 0, 0);
    expect_count("parked", "wait cycles while parked", second.wait_cycles - first.wait_cycles, 0,
                 0);
    window = second.read_cycle - first.read_cycle;
    $display("counters parked: occupancy sum grew %0d over %0d cycles with three parked",
             second.occupancy_sum - first.occupancy_sum, window);
    expect_count("parked", "occupancy sum while parked", second.occupancy_sum
                 - first.occupancy_sum, 3 * (window - 16), 3 * (window + 16));

    // A clear while they wait restarts the counts but keeps the live occupancy
    clear_counters(0);
    cycles(50);
    read_counters(0, 1, seen);
    expect_count("clear while parked", "grants", seen.grants, 0, 0);
    expect_count("clear while parked", "parked waits", seen.parked, 0, 0);
    expect_count("clear while parked", "current", seen.current, 3, 3);
    expect_count("clear while parked", "peak", seen.peak, 3, 3);
    expect_count("clear while parked", "occupancy sum", seen.occupancy_sum, 3 * 40, 3 * 120);
    for (int i = 0; i < 3; i++) run_sync(cmd(0, 0, OP_ENQ_PTR, park_ring, 64'(500 + i)));
    wait_records_done(waiters);
    foreach (waiters[i]) expect_status(waiters[i], ST_OK, "counters parked");
    cycles(50);
    read_counters(0, 1, seen);
    expect_count("woken", "grants", seen.grants, 0, 0);
    expect_count("woken", "current", seen.current, 0, 0);
    expect_count("woken", "peak", seen.peak, 3, 3);
    read_counters(0, 0, seen);
    expect_count("woken", "domain 0 grants", seen.grants, 3, 3);
    expect_count("woken", "domain 0 parked waits", seen.parked, 0, 0);

    // Quota of one: a command behind a long range writeback of its domain waits at admission
    // every cycle. A parked operation cannot hold the last quota entry, so a range of 16,384 lines
    // holds it instead.
    priv_wr(0, PRIV_DOM_QUOTA, 64'h0100);
    clear_counters(0);
    waiters.delete();
    rec = cmd(0, 4, OP_RANGE_WRITEBACK, gaddr(0, 64'h4000_0000), 64'h10_0000);
    waiters.push_back(rec);
    launch_async(rec);
    cycles(300);
    rec = cmd(0, 5, OP_FETCH_ADD, counters_at[0], 64'd3);
    waiters.push_back(rec);
    launch_async(rec);
    cycles(300);
    read_counters(0, 1, first);
    cycles(1000);
    read_counters(0, 1, second);
    window = second.read_cycle - first.read_cycle;
    $display("counters quota: %0d wait cycles over %0d cycles, current %0d", second.wait_cycles
             - first.wait_cycles, window, second.current);
    expect_count("quota", "grants", second.grants, 1, 1);
    expect_count("quota", "current", second.current, 1, 1);
    expect_count("quota", "wait cycles while blocked", second.wait_cycles - first.wait_cycles,
                 window - 16, window + 16);
    wait_records_done(waiters);
    foreach (waiters[i]) expect_status(waiters[i], ST_OK, "counters quota");
    cycles(50);
    read_counters(0, 1, seen);
    expect_count("quota released", "grants", seen.grants, 2, 2);
    expect_count("quota released", "parked waits", seen.parked, 0, 0);
    expect_count("quota released", "current", seen.current, 0, 0);
    expect_count("quota released", "peak", seen.peak, 1, 1);
    priv_wr(0, PRIV_DOM_QUOTA, 64'h0);
    check_end("notify_counters");
  endtask

  // Rows of the Errors table that no other top-level test reaches

  // With records set, the log record of each error is checked too
  task automatic test_error_table(bit records);
    aln_gaddr_t ring;
    aln_gaddr_t payload_ring;
    aln_gaddr_t pool;
    aln_gaddr_t raw;
    aln_gaddr_t source;
    aln_gaddr_t buffer;
    aln_gaddr_t root;
    aln_gaddr_t types;
    aln_gaddr_t high;
    aln_gaddr_t graph_pool;
    aln_gaddr_t cq_slot_address;
    aln_ring_desc_t desc;
    aln_pool_desc_t pool_desc;
    aln_cmd_rec rec;
    logic [1:0] resp;

    log_count[0] = 0;
    log_count[1] = 0;

    // Wait budget spent
    ring = make_ring(1, 2, 1'b0, 8, 0, 4);
    rec = cmd(0, 0, OP_DEQ_PTR, ring, '0, '0, '0, 0, 2);
    run_sync(rec);
    expect_status(rec, ST_TIMEOUT, "error_table timeout");

    // Payload write error at the home: nothing published, the buffer back in the pool
    payload_ring = make_ring(1, 2, 1'b1, 2048, 2);
    desc = aln_ring_desc_t'(model.rd_line(payload_ring));
    buffer = model.rd64(desc.pool_base + 8);
    source = alloc(0, 2048 + 64) + 5;
    poke_random(source, 2048);
    g_write_err[line_of(buffer + 1024)] = 1'b1;
    rec = cmd(0, 1, OP_ENQ, payload_ring, 64'(source), '0, '0, 2048);
    run_sync(rec);
    g_write_err.delete();
    expect_status(rec, ST_MEM_ERROR, "error_table payload write");
    if (records) begin
      expect_record(1, "error_table payload write", ERR_MEM_WRITE, 64'(line_of(buffer + 1024) << 6),
                    3, 0, 1, OP_ENQ);
    end
    rec = cmd(0, 2, OP_DEQ_PTR, payload_ring);
    run_sync(rec);
    expect_status(rec, ST_EMPTY, "error_table payload write");
    for (int i = 0; i < 2; i++) begin
      rec = cmd(0, 1, OP_ENQ, payload_ring, 64'(source), '0, '0, 2048);
      run_sync(rec);
      expect_status(rec, ST_OK, "error_table payload write");
    end

    // Read error on a ring slot after the head moved on: the slot is consumed, the handle faulted
    ring = make_ring(1, 2, 1'b0, 8, 0);
    run_sync(cmd(0, 3, OP_ENQ_PTR, ring, 64'h11));
    run_sync(cmd(0, 3, OP_ENQ_PTR, ring, 64'h22));
    desc = aln_ring_desc_t'(model.rd_line(ring));
    g_read_err[line_of(desc.ring_base)] = 1'b1;
    rec = cmd(0, 4, OP_DEQ_PTR, ring);
    run_sync(rec);
    g_read_err.delete();
    expect_status(rec, ST_MEM_ERROR, "error_table slot read");
    if (records) begin
      expect_record(1, "error_table slot read", ERR_MEM_READ, 64'(ring), 0, 0, 4, OP_DEQ_PTR);
    end
    rec = cmd(0, 4, OP_DEQ_PTR, ring);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "error_table faulted ring");
    rec = cmd(0, 4, OP_DESC_INVALIDATE, ring);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "error_table faulted ring invalidate");
    rec = cmd(0, 4, OP_DEQ_PTR, ring);
    run_sync(rec);
    expect_status(rec, ST_OK, "error_table ring after invalidate");

    // Read error on a pool entry after the top moved
    pool = make_pool(1, 4, 3, 64);
    pool_desc = aln_pool_desc_t'(model.rd_line(pool));
    g_read_err[line_of(pool_desc.base)] = 1'b1;
    rec = cmd(1, 5, OP_POOL_POP, pool);
    run_sync(rec);
    g_read_err.delete();
    expect_status(rec, ST_MEM_ERROR, "error_table pool read");
    if (records) begin
      expect_record(1, "error_table pool read", ERR_MEM_READ, 64'(pool), 0, 1, 5, OP_POOL_POP);
    end
    rec = cmd(1, 5, OP_POOL_POP, pool);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "error_table faulted pool");
    rec = cmd(1, 5, OP_DESC_INVALIDATE, pool);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "error_table faulted pool invalidate");
    rec = cmd(1, 5, OP_POOL_POP, pool);
    run_sync(rec);
    expect_status(rec, ST_OK, "error_table pool after invalidate");

    // Descriptor writeback error, which the reference model does not cover
    raw = raw_ring(1, 2, 0);
    rec = cmd(0, 6, OP_ENQ_PTR, raw, 64'h33);
    run_direct(rec);
    expect_status(rec, ST_OK, "error_table writeback");
    g_write_err[line_of(raw)] = 1'b1;
    rec = cmd(0, 6, OP_DESC_FLUSH, raw);
    run_direct(rec);
    expect_status(rec, ST_MEM_ERROR, "error_table writeback flush");
    if (records) begin
      expect_record(1, "error_table writeback flush", ERR_MEM_WRITE, 64'(raw), 0, 0, 6,
                    OP_DESC_FLUSH);
    end
    rec = cmd(0, 6, OP_ENQ_PTR, raw, 64'h44);
    run_direct(rec);
    expect_status(rec, ST_MEM_ERROR, "error_table faulted descriptor");
    rec = cmd(0, 6, OP_DESC_INVALIDATE, raw);
    run_direct(rec);
    expect_status(rec, ST_MEM_ERROR, "error_table invalidate with a failing writeback");
    if (records) begin
      expect_record(1, "error_table invalidate writeback", ERR_MEM_WRITE, 64'(raw), 0, 0, 6,
                    OP_DESC_INVALIDATE);
    end
    g_write_err.delete();
    rec = cmd(0, 6, OP_ENQ_PTR, raw, 64'h55);
    run_direct(rec);
    expect_status(rec, ST_OK, "error_table descriptor after invalidate");

    // Graph error: a type of size 0, the output buffer back in the destination pool
    root = make_small_graph(0, types, high);
    mem_write64(types, 64'd0);
    graph_pool = make_pool(1, 4, 2, 4096);
    rec = cmd(0, 7, OP_GRAPH_COPY, root, 64'(graph_pool), 64'(types), 64'd0);
    run_direct(rec);
    expect_status(rec, ST_GRAPH_TYPE, "error_table graph");
    if (records) begin
      expect_record(0, "error_table graph", ERR_GRAPH, 64'(types), 0, 0, 7, OP_GRAPH_COPY, 1'b1,
                    64'(root));
    end
    run_direct(cmd(1, 0, OP_DESC_FLUSH, graph_pool));
    pool_desc = aln_pool_desc_t'(mem_line(graph_pool));
    if (pool_desc.top != 32'd2) begin
      tb_error($sformatf("error_table graph: destination pool top %0d, expected 2", pool_desc.top));
    end

    // A completion entry of tile 1 names its global address
    if (records) begin
      cq_slot_address = drivers[1].cq_base(3);
      g_write_err[line_of(cq_slot_address)] = 1'b1;
      rec = cmd(1, 3, OP_FETCH_ADD, raw_line(1), 64'd1);
      launch_raw(rec, 1'b1, 7, resp);
      expect_record(1, "error_table entry write", ERR_MEM_WRITE, 64'(cq_slot_address), 0, 1, 3,
                    OP_FETCH_ADD);
      g_write_err.delete();
      forget_tag(1, 3, 7);
    end
    check_end("error_table");
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_notify_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"notify_coalesce", "notify_timeout_oldest", "notify_cq_slverr",
                          "notify_error_log", "notify_watermarks", "notify_counters", "error_table",
                          "error_records"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "notify_coalesce": test_coalesce();
        "notify_timeout_oldest": test_timeout_oldest();
        "notify_cq_slverr": test_cq_slverr();
        "notify_error_log": test_error_log();
        "notify_watermarks": test_watermarks();
        "notify_counters": test_counters();
        "error_table": test_error_table(1'b0);
        "error_records": test_error_table(1'b1);
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_notify_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
