// Top-level tests of held-back port models, dropped events, the full error log and waiting holds
package aln_cover_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_notify_tests_pkg::*;
  import aln_error_tests_pkg::*;

  localparam logic [3:0] CodeDenied = 4'd3;
  localparam logic [3:0] CodeEventDropped = 4'd13;
  localparam logic [3:0] CodeWriteError = 4'd6;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned HoldCycles = 3000;

  // Commands of one core on structures of its own at the home and on one shared counter
  task automatic hold_stream(int tile, int core, int home, aln_gaddr_t counter, int rounds);
    aln_gaddr_t ring;
    aln_gaddr_t payload;
    aln_gaddr_t line;
    aln_gaddr_t source;
    aln_cmd_rec rec;
    ring = make_ring(home, 3, 1'b0, 8, 0);
    payload = make_ring(home, 3, 1'b1, 2048, 4);
    line = make_line(home);
    source = alloc(tile, 2048 + 64) + aln_gaddr_t'(core);
    poke_random(source, 2048);
    for (int i = 0; i < rounds; i++) begin
      launch_async(cmd(tile, core, OP_FETCH_ADD, counter, 64'(i + 1)));
      launch_async(cmd(tile, core, OP_ENQ_PTR, ring, 64'(tile * 4096 + core * 256 + i + 1)));
      launch_async(cmd(tile, core, OP_FETCH_ADD, line, 64'd1, 64'(i % 8)));
      launch_async(cmd(tile, core, OP_ENQ, payload, 64'(source), '0, '0, i % 2 ? 128 : 2048));
      launch_async(cmd(tile, core, OP_DEQ_PTR, ring));
      launch_async(cmd(tile, core, OP_DEQ, payload, 64'(alloc(tile, 2048 + 64) + 5), '0, '0,
                       2048));
    end
  endtask

  task automatic all_cores_stream(int home, aln_gaddr_t counter, int rounds, int tiles = 2);
    for (int t = 0; t < tiles; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          hold_stream(tile, core, home, counter, rounds);
        join_none
      end
    end
  endtask

  // The home's memory takes nothing for a while, then answers no write for a while
  task automatic test_mem_hold();
    aln_gaddr_t counter;
    counter = make_line(1);
    g_mem_hold[1] = 1'b1;
    all_cores_stream(1, counter, 2);
    cycles(HoldCycles);
    g_mem_hold[1] = 1'b0;
    wait fork;
    wait_all_done(400000);
    check_end("mem_hold");

    // Tile 0's completion entries must not wait for the held responses, so only its cores run
    g_bresp_hold[1] = 1'b1;
    all_cores_stream(1, counter, 3, 1);
    cycles(HoldCycles);
    g_bresp_hold[1] = 1'b0;
    wait fork;
    wait_all_done(400000);
    check_end("mem_hold write responses");

    // The initiators' memory is held, so the home's grants wait for their source reads
    g_mem_hold[0] = 1'b1;
    all_cores_stream(1, counter, 2, 1);
    cycles(HoldCycles);
    g_mem_hold[0] = 1'b0;
    wait fork;
    wait_all_done(400000);
    check_end("mem_hold initiator");
  endtask

  // Both tiles' links deliver nothing for a while, so every class of both senders stalls
  task automatic test_mesh_hold();
    aln_gaddr_t counter[2];
    for (int t = 0; t < 2; t++) counter[t] = make_line(t);
    g_mesh_hold[0] = 1'b1;
    g_mesh_hold[1] = 1'b1;
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          hold_stream(tile, core, 1 - tile, counter[1 - tile], 2);
        join_none
      end
    end
    cycles(HoldCycles);
    g_mesh_hold[0] = 1'b0;
    g_mesh_hold[1] = 1'b0;
    wait fork;
    wait_all_done(400000);
    check_end("mesh_hold");
    check_link_credits("mesh_hold");
  endtask

  // Sync commands of every core of tile 0 complete while the cores take no read data
  task automatic test_core_hold();
    aln_gaddr_t counter;
    aln_cmd_rec recs[LocalCores];
    logic [1:0] resp;
    counter = make_line(1);
    for (int c = 0; c < LocalCores; c++) begin
      recs[c] = cmd(0, c, OP_FETCH_ADD, counter, 64'(c + 1));
      recs[c].async = 1'b0;
      drivers[0].launch(recs[c], resp);
      if (resp != RESP_OKAY) tb_error($sformatf("core_hold: launch answered %0d", resp));
      board.add(recs[c]);
    end
    g_core_hold[0] = 1'b1;
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        drivers[0].sync_wait(recs[core]);
      join_none
    end
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        begin
          logic [63:0] value;
          page_rd(0, core, PG_SLOT_BUSY, value);
        end
      join_none
    end
    cycles(1500);
    for (int c = 0; c < LocalCores; c++) begin
      if (recs[c].done) tb_error($sformatf("core_hold: %s done while reads were held",
                                           recs[c].describe()));
    end
    g_core_hold[0] = 1'b0;
    wait fork;
    foreach (recs[c]) expect_status(recs[c], ST_OK, "core_hold");
    check_end("core_hold");
  endtask

  // A writeback of many lines while the L2 holds its acknowledgements
  task automatic test_l2_hold();
    aln_gaddr_t region;
    region = alloc(0, 8192, 4096);
    fork
      range_case("l2_hold", 0, 3, OP_RANGE_WRITEBACK, region + 24, 8000, ST_OK);
      begin
        cycles(20);
        g_l2_hold[0] = 1'b1;
        cycles(1500);
        g_l2_hold[0] = 1'b0;
      end
    join
    check_end("l2_hold");
  endtask

  // A watermark event for a core above 7 is dropped, counted and logged
  task automatic test_watermark_drop();
    aln_gaddr_t pool;
    aln_pool_desc_t desc;
    aln_cmd_rec rec;
    logic [63:0] drops;
    log_count[1] = 0;
    pool = make_pool(1, 8, 4, 64);
    desc = aln_pool_desc_t'(model.rd_line(pool));
    desc.event_core = 4'd9;
    desc.pool_low = 16'd3;
    desc.armed = 4'b0111;
    poke_line(pool, aln_line_t'(desc));

    // The pop that leaves two buffers crosses the low watermark
    for (int i = 0; i < 2; i++) begin
      rec = cmd(0, 2, OP_POOL_POP, pool);
      run_sync(rec);
      expect_status(rec, ST_OK, "watermark_drop");
    end
    expect_record(1, "watermark_drop", CodeEventDropped, 64'(pool), 0, 1, 9, 6'h0, 1'b0);
    priv_rd(1, PRIV_EVENT_DROPS, drops);
    if (drops[31:0] != 32'd1) begin
      tb_error($sformatf("watermark_drop: EVENT_DROPS is %0d, expected 1", drops[31:0]));
    end

    // No second event until the level is back inside the band
    rec = cmd(0, 2, OP_POOL_POP, pool);
    run_sync(rec);
    expect_no_record(1, "watermark_drop disarmed");
    priv_wr(1, PRIV_ERR_CLEAR, 64'd1);
    log_count[1] = 0;
    priv_rd(1, PRIV_EVENT_DROPS, drops);
    if (drops[31:0] != 32'd0) begin
      tb_error($sformatf("watermark_drop: EVENT_DROPS is %0d after ERR_CLEAR", drops[31:0]));
    end
    check_end("watermark_drop");
  endtask

  // Denied commands of four cores at once, more than the log keeps
  task automatic test_log_wrap();
    aln_gaddr_t foreign;
    aln_gaddr_t counter;
    aln_log_rec_t rec;
    int count;
    int extra;
    longint unsigned overflow;
    logic [63:0] handles[$];
    set_domain_one(4, aln_rights_t'(AllRights), gaddr(1, 64'h0_f000_0000),
                   gaddr(1, 64'h0_f000_ffff));
    foreign = make_line(1);
    counter = make_line(1);
    extra = 7;
    log_count[1] = 0;

    // Granted commands of domain 0 run beside the denied ones
    for (int c = 0; c < 4; c++) begin
      automatic int core = c;
      fork
        for (int i = 0; i < 8; i++) launch_async(cmd(core % 2, core, OP_FETCH_ADD, counter, 64'd1));
      join_none
    end
    for (int c = 4; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        for (int i = 0; i < (LogDepth + extra + 3) / 4; i++) begin
          aln_cmd_rec denied;
          denied = cmd(core % 2, core, OP_FETCH_ADD, foreign + aln_gaddr_t'(64 * 0), 64'd1);
          run_sync(denied);
          expect_status(denied, ST_DENIED, "log_wrap");
        end
      join_none
    end
    wait fork;
    wait_all_done();
    cycles(300);
    read_status(1, count, overflow);
    extra = 4 * ((LogDepth + extra + 3) / 4) - LogDepth;
    if (count != LogDepth || overflow != longint'(extra)) begin
      tb_error($sformatf("log_wrap: %0d records and %0d lost, expected %0d and %0d", count,
                         overflow, LogDepth, extra));
    end
    for (int i = 0; i < count && i < LogDepth; i++) begin
      read_record(1, i, rec);
      if (rec.code != CodeDenied || rec.address != 64'(foreign) || rec.core < 4
          || rec.opcode != 6'(OP_FETCH_ADD)) begin
        tb_error($sformatf("log_wrap: record %0d code %0d core %0d opcode %h address %h", i,
                           rec.code, rec.core, rec.opcode, rec.address));
      end
    end
    priv_wr(1, PRIV_ERR_CLEAR, 64'd1);
    read_status(1, count, overflow);
    if (count != 0 || overflow != 0) begin
      tb_error($sformatf("log_wrap: %0d records and %0d lost after ERR_CLEAR", count, overflow));
    end
    log_count[1] = 0;
    check_end("log_wrap");
  endtask

  // Waiting places held for refused sources, the example of the specification
  task automatic test_wait_holds();
    int limit;
    aln_gaddr_t ring;
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    aln_cmd_rec retry;
    aln_cmd_rec late;
    aln_ring_desc_t desc;
    int value;
    bit seen[logic [63:0]];
    limit = OtEntries - Domains - 1;
    ring = make_ring(1, 6, 1'b0, 8, 0, 255);
    for (int i = 0; i < limit; i++) begin
      rec = cmd(i % 2, (i / 2) % 6, OP_DEQ_PTR, ring, '0, '0, '0, 0, 60000);
      waiters.push_back(rec);
      launch_async(rec);
      cycles(20);
    end
    cycles(1000);

    // A and then B are refused by the limit
    rec = cmd(1, 6, OP_DEQ_PTR, ring, '0, '0, '0, 0, 60000);
    run_sync(rec);
    expect_status(rec, ST_EMPTY, "wait_holds A refused");
    rec = cmd(1, 7, OP_DEQ_PTR, ring, '0, '0, '0, 0, 60000);
    run_sync(rec);
    expect_status(rec, ST_EMPTY, "wait_holds B refused");

    // The place a woken waiter frees is held for A, not for B or a new source C
    value = 1;
    rec = cmd(0, 6, OP_ENQ_PTR, ring, 64'(value++));
    run_sync(rec);
    expect_status(rec, ST_OK, "wait_holds");
    rec = cmd(0, 7, OP_DEQ_PTR, ring, '0, '0, '0, 0, 60000);
    run_sync(rec);
    expect_status(rec, ST_EMPTY, "wait_holds C held off");
    rec = cmd(1, 7, OP_DEQ_PTR, ring, '0, '0, '0, 0, 60000);
    run_sync(rec);
    expect_status(rec, ST_EMPTY, "wait_holds B held off");
    retry = cmd(1, 6, OP_DEQ_PTR, ring, '0, '0, '0, 0, 60000);
    launch_async(retry);
    cycles(600);
    if (retry.done) begin
      tb_error($sformatf("wait_holds: A's retry completed %s instead of waiting",
                         retry.status.name()));
    end

    // The next place is held for B, whose hold runs out after 2,048 cycles with a place free
    rec = cmd(0, 6, OP_ENQ_PTR, ring, 64'(value++));
    run_sync(rec);
    expect_status(rec, ST_OK, "wait_holds");
    cycles(2600);
    late = cmd(0, 7, OP_DEQ_PTR, ring, '0, '0, '0, 0, 60000);
    launch_async(late);
    cycles(600);
    if (late.done) begin
      tb_error($sformatf("wait_holds: C completed %s after B's hold ran out", late.status.name()));
    end

    // Release every waiter
    waiters.push_back(retry);
    waiters.push_back(late);
    for (int i = 0; i < limit; i++) begin
      rec = cmd(0, 6, OP_ENQ_PTR, ring, 64'(value++));
      run_sync(rec);
      expect_status(rec, ST_OK, "wait_holds release");
    end
    wait_all_done(100000);
    foreach (waiters[i]) begin
      if (!waiters[i].done) continue;
      expect_status(waiters[i], ST_OK, "wait_holds woken");
      if (seen.exists(waiters[i].result0)) begin
        tb_error($sformatf("wait_holds: %h taken twice", waiters[i].result0));
      end
      seen[waiters[i].result0] = 1'b1;
    end
    board.drop_handle(ring);
    model.ring_values.delete(ring);
    model.mask(ring, LineBytes);
    desc = aln_ring_desc_t'(mem_line(ring));
    model.mask(desc.ring_base, 8 << 6);
    check_end("wait_holds");
  endtask

  task automatic expect_cq_tail(int tile, int core, int tail, string label);
    logic [63:0] value;
    page_rd(tile, core, PG_CQ_TAIL, value);
    if (value[31:0] != 32'(tail)) begin
      tb_error($sformatf("%s: core %0d CQ_TAIL is %0d, expected %0d", label, core, value[31:0],
                         tail));
    end
  endtask

  // Completions wait for room in their own core's queue only, and a queue disabled while they
  // wait drops them
  task automatic test_cq_full();
    aln_gaddr_t counter;
    aln_gaddr_t lost_counter;
    aln_cmd_rec held[$];
    aln_cmd_rec others[$];
    aln_cmd_rec rec;
    aln_log_rec_t record;
    logic [1:0] resp;
    logic [63:0] value;
    int count;
    int waited;
    longint unsigned overflow;
    counter = make_line(1);
    lost_counter = raw_line(1);
    take_over(0);
    set_queue(0, 5, 1, 1, 64, DRAIN_HELD);
    set_queue(0, 4, 1, 1, 64, DRAIN_HELD);

    // Two entries fill core 5's queue and three completions wait in their tags
    for (int i = 0; i < 5; i++) begin
      rec = cmd(0, 5, OP_FETCH_ADD, counter, 64'(i + 1));
      held.push_back(rec);
      launch_async(rec);
    end
    cycles(600);
    expect_cq_tail(0, 5, 2, "cq_full");
    page_rd(0, 5, PG_SLOT_BUSY, value);
    if ($countones(value[7:0]) != 3) begin
      tb_error($sformatf("cq_full: core 5 SLOT_BUSY %h, expected three tags", value[8:0]));
    end

    // Core 6's completions are written meanwhile
    for (int i = 0; i < 3; i++) begin
      rec = cmd(0, 6, OP_FETCH_ADD, counter, 64'(100 + i));
      others.push_back(rec);
      launch_async(rec);
    end
    wait_records_done(others, 4000);
    expect_cq_tail(0, 5, 2, "cq_full while core 6 ran");

    // Room in core 5's queue lets the rest through
    drain_to(0, 5, 5);
    wait_records_done(held, 4000);

    // Core 4's queue is disabled while two completions wait for room
    for (int i = 0; i < 4; i++) begin
      rec = cmd(0, 4, OP_FETCH_ADD, lost_counter, 64'd1);
      launch_raw(rec, 1'b1, i, resp);
      if (resp != RESP_OKAY) tb_error($sformatf("cq_full: launch answered %0d", resp));
    end
    cycles(600);
    expect_cq_tail(0, 4, 2, "cq_full core 4");
    log_count[0] = 0;
    disable_queue(0, 4, 1, 1, 64);
    waited = 0;
    do begin
      cycles(16);
      waited += 16;
      read_status(0, count, overflow);
    end while (count < 2 && waited < 2000);
    cycles(200);
    read_status(0, count, overflow);
    if (count != 2) begin
      tb_error($sformatf("cq_full: %0d records for two dropped completions", count));
    end
    for (int i = 0; i < count && i < 2; i++) begin
      read_record(0, i, record);
      if (record.code != 4'd12 || record.address != '0 || record.tile != 0 || record.core != 4
          || record.opcode != 6'(OP_FETCH_ADD)) begin
        tb_error($sformatf("cq_full: record code %0d t%0d.c%0d opcode %h address %h",
                           record.code, record.tile, record.core, record.opcode,
                           record.address));
      end
    end
    expect_cq_tail(0, 4, 2, "cq_full core 4 disabled");
    expect_slot_busy(0, 4, '0, "cq_full core 4 disabled");
    for (int i = 0; i < 4; i++) forget_tag(0, 4, i);
    priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
    log_count[0] = 0;
    check_end("cq_full");
  endtask

  // A RESULT whose header promises a flit more than arrive is dropped whole and logged, and the
  // link carries traffic afterwards
  task automatic test_cut_packets();
    aln_route_hdr_t hdr;
    aln_log_rec_t record;
    aln_gaddr_t counter[2];
    aln_cmd_rec rec;
    bit found;
    for (int t = 0; t < 2; t++) counter[t] = make_line(t, 64'd100);
    for (int dst = 0; dst < 2; dst++) begin
      log_count[dst] = 0;
      hdr = '0;
      hdr.msg = MSG_RESULT;
      inject(dst, 1 - dst, hdr, 1, result_body(dst, 2, 3, 6'(OP_FETCH_ADD)), ResultBodyBits, 1);
      next_record(dst, "cut_packets", record, found, 1'b0);
      if (found && (record.code != CodeBadPacket || record.address != '0
                    || record.tile != 1 - dst)) begin
        tb_error($sformatf("cut_packets: record code %0d tile %0d address %h at tile %0d, %s",
                           record.code, record.tile, record.address, dst,
                           "expected code 4 from the other tile with address 0"));
      end
      for (int c = 0; c < LocalCores; c++) begin
        rec = cmd(dst, c, OP_FETCH_ADD, counter[1 - dst], 64'd1);
        run_sync(rec);
        expect_status(rec, ST_OK, "cut_packets after the cut packet");
      end
    end
    cycles(500);
    check_link_credits("cut_packets");
    check_end("cut_packets");
    for (int t = 0; t < 2; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
  endtask

  // Payload enqueues of four domains with weights 1:2:4:8 into one home with a small budget
  task automatic test_domain_shares();
    logic [63:0] domains;
    aln_gaddr_t rings[LocalCores];
    aln_gaddr_t source;
    aln_cmd_rec rec;
    domains = '0;
    for (int c = 0; c < LocalCores; c++) domains[4*c+:4] = 4'(c % 4);
    for (int d = 1; d < 4; d++) model.add_window(d, '0, 48'hffff_ffff_ffff, aln_rights_t'(AllRights));
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) model.core_domain[t * CoreSlots + c] = c % 4;
      drivers[t].priv_write(PrivPage, PRIV_CORE_DOMAIN, domains);
      drivers[t].priv_write(PrivPage, PRIV_DOM_WEIGHT, 64'h8421);
      for (int d = 1; d < 4; d++) begin
        drivers[t].priv_write(WindowPage, 12'(d * WindowsPerDomain * WindowStride), 64'h0);
        drivers[t].priv_write(WindowPage, 12'(d * WindowsPerDomain * WindowStride + 8),
                              64'h0000_ffff_ffff_ffff);
        drivers[t].priv_write(WindowPage, 12'(d * WindowsPerDomain * WindowStride + 16),
                              AllRights);
      end
    end
    drivers[1].priv_write(PrivPage, PRIV_GRANT_BUDGET, 64'd1024);
    source = alloc(0, 4096 + 64) + 3;
    poke_random(source, 4096);
    for (int c = 0; c < LocalCores; c++) rings[c] = make_ring(1, 3, 1'b1, 4096, 4);
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        for (int i = 0; i < 3; i++) begin
          aln_cmd_rec enq;
          enq = cmd(0, core, OP_ENQ, rings[core], 64'(source + aln_gaddr_t'(core)), '0, '0,
                    i == 1 ? 700 : 4000);
          launch_async(enq);
        end
      join_none
    end
    wait fork;
    wait_all_done(400000);
    for (int c = 0; c < LocalCores; c++) begin
      rec = cmd(1, c, OP_DEQ, rings[c], 64'(alloc(1, 4096 + 64) + 1), '0, '0, 4096);
      run_sync(rec);
      expect_status(rec, ST_OK, "domain_shares");
    end
    check_end("domain_shares");
  endtask

  // DEQs of every core of tile 0 whose destinations refuse every write
  task automatic test_sink_errors();
    aln_gaddr_t rings[LocalCores];
    aln_gaddr_t destinations[LocalCores];
    aln_gaddr_t source;
    aln_cmd_rec deqs[LocalCores];
    aln_cmd_rec rec;
    aln_log_rec_t record;
    int count[2];
    longint unsigned overflow[2];
    int home_of_record;
    int total;
    source = alloc(1, 2048 + 64) + 5;
    poke_random(source, 2048);
    for (int c = 0; c < LocalCores; c++) begin
      rings[c] = make_ring(1, 2, 1'b1, 2048, 2);
      rec = cmd(1, c, OP_ENQ, rings[c], 64'(source), '0, '0, 2048);
      run_sync(rec);
      expect_status(rec, ST_OK, "sink_errors");
      destinations[c] = alloc(0, 2048 + 64) + aln_gaddr_t'(c);
      for (int b = 0; b < 2048 + 64; b += 64) g_write_err[line_of(destinations[c] + b)] = 1'b1;
    end
    for (int t = 0; t < 2; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
    for (int c = 0; c < LocalCores; c++) begin
      deqs[c] = cmd(0, c, OP_DEQ, rings[c], 64'(destinations[c]), '0, '0, 2048);
    end
    for (int c = 0; c < LocalCores; c++) launch_async(deqs[c]);
    wait_all_done(100000);
    g_write_err.delete();
    foreach (deqs[c]) expect_status(deqs[c], ST_MEM_ERROR, "sink_errors");

    // Every record names a failed packet inside the destination of the core it names
    cycles(500);
    total = 0;
    for (int t = 0; t < 2; t++) begin
      read_status(t, count[t], overflow[t]);
      total += count[t] + int'(overflow[t]);
      for (int i = 0; i < count[t] && i < LogDepth; i++) begin
        read_record(t, i, record);
        if (record.code != CodeWriteError || record.tile != 0 || record.core >= LocalCores
            || record.opcode != 6'(OP_DEQ) || record.address < 64'(destinations[record.core % 8])
            || record.address >= 64'(destinations[record.core % 8]) + 2048) begin
          tb_error($sformatf("sink_errors: tile %0d record %0d code %0d t%0d.c%0d %h at %h", t, i,
                             record.code, record.tile, record.core, record.opcode,
                             record.address));
        end
      end
    end
    if (total < LocalCores) begin
      tb_error($sformatf("sink_errors: %0d records for %0d failed dequeues", total, LocalCores));
    end
    $display("sink_errors: %0d and %0d records, %0d and %0d lost", count[0], count[1], overflow[0],
             overflow[1]);
    for (int t = 0; t < 2; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
    for (int c = 0; c < LocalCores; c++) begin
      rec = cmd(0, c, OP_DEQ_PTR, rings[c]);
      run_sync(rec);
      expect_status(rec, ST_EMPTY, "sink_errors element gone");
    end
    check_end("sink_errors");
  endtask

  // Register writes and reads in flight together read back only written values
  task automatic test_reg_both();
    bit written[logic [63:0]];
    logic [63:0] last;
    written[ScratchBytes] = 1'b1;
    for (int i = 0; i < 64; i++) written[64'h1000 * (i + 1)] = 1'b1;
    fork
      for (int i = 0; i < 64; i++) begin
        drivers[0].priv_write(PrivPage, PRIV_SCRATCH_SIZE, 64'h1000 * (i + 1));
      end
      for (int i = 0; i < 96; i++) begin
        logic [63:0] value;
        drivers[0].priv_read(PrivPage, PRIV_SCRATCH_SIZE, value);
        if (!written.exists(value)) begin
          tb_error($sformatf("reg_both: SCRATCH_SIZE read %h, never written", value));
        end
      end
    join
    drivers[0].priv_read(PrivPage, PRIV_SCRATCH_SIZE, last);
    if (last != 64'h40000) begin
      tb_error($sformatf("reg_both: SCRATCH_SIZE is %h after the last write of 40000", last));
    end
    drivers[0].priv_write(PrivPage, PRIV_SCRATCH_SIZE, ScratchBytes);
  endtask

  // A DATA packet of a 2,048-byte remote DEQ moved 1 MB past the destination is dropped whole,
  // logged with the address it named, and the DEQ fails after the element left the queue
  task automatic test_data_range();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_gaddr_t buffers[$];
    aln_cmd_rec rec;
    ring = raw_payload_ring(1, 2048, 2, buffers);
    source = alloc(1, 2048 + 64) + 3;
    poke_random(source, 2048);
    rec = cmd(1, 2, OP_ENQ, ring, 64'(source), '0, '0, 2048);
    run_direct(rec);
    expect_status(rec, ST_OK, "data_range enqueue");
    destination = alloc(0, 2048 + 64) + 9;
    fill(destination, 2048, 8'h6b);
    fill(destination + 64'h10_0000, 2048, 8'h6b);
    log_count[0] = 0;
    g_data_rewritten.delete();
    g_data_rewrite_tile = 1;
    g_data_shift = 64'h10_0000;
    g_data_rewrites = 1;
    rec = cmd(0, 3, OP_DEQ, ring, 64'(destination), '0, '0, 2048);
    run_direct(rec);
    g_data_rewrites = 0;
    expect_status(rec, ST_MEM_ERROR, "data_range dequeue");
    if (g_data_rewritten.size() != 1) begin
      tb_error($sformatf("data_range: %0d DATA heads moved, expected 1", g_data_rewritten.size()));
    end else begin
      expect_record(0, "data_range", CodeDataRange, 64'(g_data_rewritten[0]), 0, 0, 3,
                    6'(OP_DEQ));
    end
    if (!all_bytes(destination + 64'h10_0000, 2048, 8'h6b)) begin
      tb_error("data_range: the dropped packet was written where it pointed");
    end
    rec = cmd(0, 3, OP_DEQ_PTR, ring);
    run_direct(rec);
    expect_status(rec, ST_EMPTY, "data_range element gone");
    priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
    log_count[0] = 0;
    board.records.delete();
  endtask

  // The router side of tile 0's link resets while a CMD toward tile 1 waits for the credit of its
  // next flit, so the home receives the head and a zero flit marked last
  task automatic test_cmd_cut();
    aln_gaddr_t counters[LocalCores];
    aln_cmd_rec cmds[$];
    aln_cmd_rec cut;
    aln_cmd_rec rec;
    aln_log_rec_t record;
    logic [63:0] busy;
    bit found;
    clear_log_count(0);
    clear_log_count(1);
    for (int c = 0; c < LocalCores; c++) counters[c] = make_line(1, 64'd10);
    g_hop_max = 1;
    cycles(200);

    // No request credit comes back to tile 0 until one CMD is left open
    g_request_cap_tile = 0;
    g_request_credit_cap = 0;
    cut = null;
    for (int round = 0; round < 2 && cut == null; round++) begin
      if (round == 1) begin
        wait_all_done(20000);
        g_request_credit_cap = 1;
      end
      for (int c = 0; c < LocalCores && cut == null; c++) begin
        rec = cmd(0, c, OP_FETCH_ADD, counters[c], 64'd1);
        launch_async(rec);
        cmds.push_back(rec);
        cycles(100);
        if (g_cmd_open[0]) cut = rec;
      end
    end
    if (cut == null) begin
      tb_error("cmd_cut: no CMD was left open by the held credits");
      g_request_credit_cap = -1;
      return;
    end
    router_up[0] = 1'b0;
    cycles(20);
    g_request_credit_cap = -1;
    router_up[0] = 1'b1;
    g_hop_max = 12;

    // The handle and opcode travel in flits that never arrived
    next_record(1, "cmd_cut", record, found);
    if (found && (record.code != CodeBadPacket || record.tile != 0 || record.core != cut.core
                  || record.opcode != '0 || record.address != '0)) begin
      tb_error($sformatf("cmd_cut: record code %0d t%0d.c%0d opcode %h address %h, %s",
                         record.code, record.tile, record.core, record.opcode, record.address,
                         $sformatf("expected code 4 from t0.c%0d with opcode and address 0",
                                   cut.core)));
    end
    expect_no_record(0, "cmd_cut sender");

    // Whether the sender sends a cut CMD again is not stated. A command that completes must do
    // so once and OK, and a lost one keeps its tag busy.
    cycles(3000);
    if (cut.done) begin
      expect_status(cut, ST_OK, "cmd_cut sent again");
    end else begin
      page_rd(0, cut.core, PG_SLOT_BUSY, busy);
      if (!busy[cut.tag]) begin
        tb_error($sformatf("cmd_cut: tag %0d of t0.c%0d was freed without a completion", cut.tag,
                           cut.core));
      end
      forget_tag(0, cut.core, cut.tag);
      foreach (board.records[i]) begin
        if (board.records[i] == cut) begin
          board.records.delete(i);
          break;
        end
      end
    end
    $display("cmd_cut: t0.c%0d cut, %s", cut.core, cut.done ? "sent again" : "lost");
    foreach (cmds[i]) if (cmds[i] != cut) expect_status(cmds[i], ST_OK, "cmd_cut before the cut");

    // Every other core still reaches the home
    for (int c = 0; c < LocalCores; c++) begin
      if (c == cut.core) continue;
      rec = cmd(0, c, OP_FETCH_ADD, counters[c], 64'd1);
      run_sync(rec);
      expect_status(rec, ST_OK, "cmd_cut after the cut");
    end
    check_link_credits("cmd_cut");
    check_end("cmd_cut");
    for (int t = 0; t < 2; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
  endtask

  // Tile 0 as a failing sink, a failing source and the target of moved DATA packets at once, so
  // that its mover raises records of all three kinds in the same cycles
  task automatic test_sink_burst();
    localparam int Bytes = 2048;
    localparam int Half = LocalCores / 2;
    aln_gaddr_t rings[LocalCores];
    aln_gaddr_t buffers[$];
    aln_gaddr_t peer_source;
    aln_gaddr_t sources[LocalCores];
    aln_gaddr_t targets[LocalCores];
    aln_cmd_rec cmds[LocalCores];
    aln_cmd_rec rec;
    aln_log_rec_t record;
    int count[2];
    longint unsigned overflow[2];
    int total;
    bit bad;

    // Cores 0 to 3 dequeue into refused destinations, cores 4 to 7 enqueue refused sources
    peer_source = alloc(1, Bytes + 64) + 7;
    poke_random(peer_source, Bytes);
    for (int c = 0; c < LocalCores; c++) begin
      rings[c] = raw_payload_ring(1, Bytes, 2, buffers);
      if (c < Half) begin
        rec = cmd(1, c, OP_ENQ, rings[c], 64'(peer_source), '0, '0, Bytes);
        run_direct(rec);
        expect_status(rec, ST_OK, "sink_burst fill");
        targets[c] = alloc(0, Bytes + 64) + aln_gaddr_t'(c);
        for (int b = 0; b < Bytes + 64; b += 64) g_write_err[line_of(targets[c] + b)] = 1'b1;
      end else begin
        sources[c] = alloc(0, Bytes + 64) + aln_gaddr_t'(c);
        poke_random(sources[c], Bytes);
        for (int b = 0; b < Bytes + 64; b += 64) g_read_err[line_of(sources[c] + b)] = 1'b1;
      end
    end
    for (int t = 0; t < 2; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);

    // Every DATA packet toward the dequeues lands 1 MB past its place
    g_data_rewritten.delete();
    g_data_rewrite_tile = 1;
    g_data_shift = 64'h10_0000;
    g_data_rewrites = 2 * Half;
    for (int c = 0; c < LocalCores; c++) begin
      if (c < Half) cmds[c] = cmd(0, c, OP_DEQ, rings[c], 64'(targets[c]), '0, '0, Bytes);
      else cmds[c] = cmd(0, c, OP_ENQ, rings[c], 64'(sources[c]), '0, '0, Bytes);
    end
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        run_direct(cmds[core]);
      join_none
    end
    wait fork;
    g_data_rewrites = 0;
    g_write_err.delete();
    g_read_err.delete();
    foreach (cmds[c]) expect_status(cmds[c], ST_MEM_ERROR, "sink_burst");

    // Records of tile 0 name the failing core with its opcode and a kind that fits it
    cycles(500);
    total = 0;
    for (int t = 0; t < 2; t++) begin
      read_status(t, count[t], overflow[t]);
      total += count[t] + int'(overflow[t]);
      for (int i = 0; i < count[t] && i < LogDepth; i++) begin
        read_record(t, i, record);
        if (record.tile != 0 || record.core >= LocalCores) bad = 1'b1;
        else if (record.core < Half) bad = record.opcode != 6'(OP_DEQ)
            || !(record.code inside {CodeWriteError, CodeDataRange});
        else bad = record.opcode != 6'(OP_ENQ) || record.code != 4'd5;
        if (bad) begin
          tb_error($sformatf("sink_burst: tile %0d record %0d code %0d t%0d.c%0d opcode %h", t, i,
                             record.code, record.tile, record.core, record.opcode));
        end
      end
    end
    if (total < LocalCores) begin
      tb_error($sformatf("sink_burst: %0d records for %0d failed commands", total, LocalCores));
    end
    $display("sink_burst: %0d and %0d records, %0d and %0d lost, %0d packets moved", count[0],
             count[1], overflow[0], overflow[1], g_data_rewritten.size());
    for (int t = 0; t < 2; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
    for (int c = 0; c < Half; c++) begin
      rec = cmd(0, c, OP_DEQ_PTR, rings[c]);
      run_direct(rec);
      expect_status(rec, ST_EMPTY, "sink_burst element gone");
    end
    log_count[0] = 0;
    log_count[1] = 0;
  endtask

  // Length notices of graph transfers that tile 1 never asked for are dropped and logged, and
  // payload traffic goes on
  task automatic test_stray_notice();
    localparam int NoticeBodyBits = 90;
    aln_route_hdr_t hdr;
    aln_data_hdr_t notice;
    aln_log_rec_t record;
    aln_gaddr_t ring;
    aln_gaddr_t buffers[$];
    aln_gaddr_t source;
    aln_gaddr_t target;
    aln_cmd_rec rec;
    bit found;
    clear_log_count(0);
    clear_log_count(1);
    target = alloc(1, 4096);
    fill(target, 256, 8'h3c);
    for (int id = 0; id < 4; id++) begin
      notice = '0;
      notice.kind = XFER_GRAPH;
      notice.xfer_id = XferIdWidth'(id);
      notice.dst_addr = target;
      notice.last = 1'b1;
      notice.total = XferLenWidth'(256);
      hdr = '0;
      hdr.msg = MSG_DATA;
      inject(1, 0, hdr, int'(VC_BULK), 512'(notice), NoticeBodyBits);
      next_record(1, $sformatf("stray_notice %0d", id), record, found);
      // No live transfer is named, so a code-10 record carries tile 0 core 0 and GRAPH_RECV
      if (found && !(record.code == CodeBadPacket
                     || (record.code == CodeDataRange && record.tile == 0 && record.core == 0
                         && record.opcode == 6'(OP_GRAPH_RECV) && record.address == 64'(target))))
      begin
        tb_error($sformatf("stray_notice %0d: record code %0d t%0d.c%0d opcode %h address %h", id,
                           record.code, record.tile, record.core, record.opcode,
                           record.address));
      end
    end
    expect_no_record(0, "stray_notice sender");
    if (!all_bytes(target, 256, 8'h3c)) tb_error("stray_notice: bytes written at the notice");

    // A remote ENQ and DEQ through tile 1 afterwards
    ring = raw_payload_ring(1, 512, 2, buffers);
    source = alloc(0, 512 + 64) + 5;
    poke_random(source, 512);
    rec = cmd(0, 1, OP_ENQ, ring, 64'(source), '0, '0, 512);
    run_direct(rec);
    expect_status(rec, ST_OK, "stray_notice enqueue");
    rec = cmd(0, 2, OP_DEQ, ring, 64'(alloc(0, 512 + 64) + 1), '0, '0, 512);
    run_direct(rec);
    expect_status(rec, ST_OK, "stray_notice dequeue");
    check_link_credits("stray_notice");
    for (int t = 0; t < 2; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
    log_count[0] = 0;
    log_count[1] = 0;
  endtask

  // A second length notice for a graph copy whose first one has been taken. The copy is a chain
  // of 64 objects, long enough that its chunks are still being granted when the notice arrives.
  task automatic test_duplicate_notice();
    localparam int Objects = 64;
    localparam int NoticeBodyBits = 90;
    aln_gaddr_t types;
    aln_gaddr_t objects[$];
    aln_gaddr_t pool;
    aln_route_hdr_t hdr;
    aln_data_hdr_t notice;
    aln_log_rec_t record;
    aln_cmd_rec rec;
    bit found;
    clear_log_count(0);
    clear_log_count(1);
    types = alloc(0, TypeEntryBytes, 128);
    for (int w = 0; w < 16; w++) mem_write64(types + aln_gaddr_t'(8 * w), '0);
    mem_write64(types, 64'd64);
    mem_write64(types + 64, 64'b10);
    for (int i = 0; i < Objects; i++) objects.push_back(alloc(0, 64, 64));
    foreach (objects[i]) begin
      mem_write64(objects[i], '0);
      mem_write64(objects[i] + 8, i + 1 < Objects ? 64'(objects[i+1]) : '0);
      for (int w = 2; w < 8; w++) mem_write64(objects[i] + aln_gaddr_t'(8 * w), 64'(i * 8 + w));
    end
    pool = make_pool(1, 4, 2, 8192);
    g_buffer_grant_tile.delete();
    g_buffer_grant_xfer.delete();
    g_empty_data_seen = 0;
    rec = cmd(0, 0, OP_GRAPH_COPY, objects[0], 64'(pool), 64'(types), 64'd0);
    fork
      run_direct(rec);
    join_none

    // The home names the transfer in its buffer grant, and the copy's own notice goes first
    while (g_buffer_grant_xfer.size() == 0 && !rec.done) cycles(1);
    if (g_buffer_grant_xfer.size() == 0) begin
      tb_error("duplicate_notice: the copy ended without a buffer grant");
    end else begin
      if (g_buffer_grant_tile[0] != 1) begin
        tb_error($sformatf("duplicate_notice: buffer grant from tile %0d", g_buffer_grant_tile[0]));
      end
      while (g_empty_data_seen == 0 && !rec.done) cycles(1);
      cycles(20);
      notice = '0;
      notice.kind = XFER_GRAPH;
      notice.xfer_id = XferIdWidth'(g_buffer_grant_xfer[0]);
      notice.dst_addr = pool;
      notice.last = 1'b1;
      notice.total = XferLenWidth'(Objects * 64);
      hdr = '0;
      hdr.msg = MSG_DATA;
      inject(1, 0, hdr, int'(VC_BULK), 512'(notice), NoticeBodyBits);
      $display("duplicate_notice: notice for transfer %0d sent %s the copy ended",
               g_buffer_grant_xfer[0], rec.done ? "after" : "before");
    end
    wait fork;

    // The extra notice is dropped and logged, and the copy is whole
    next_record(1, "duplicate_notice", record, found, 1'b0);
    if (found && !(record.code inside {CodeBadPacket, CodeDataRange})) begin
      tb_error($sformatf("duplicate_notice: record code %0d, expected 4 or 10", record.code));
    end
    expect_status(rec, ST_OK, "duplicate_notice copy");
    if (rec.status == ST_OK) begin
      check_graph(objects[0], rec.result0[47:0], int'(rec.result1), types, objects[0],
                  objects[$] + 64);
    end
    for (int t = 0; t < 2; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
    log_count[0] = 0;
    log_count[1] = 0;
  endtask

  // Every core of both tiles pushes to pools and rings of its own at tile 1 while tile 1's write
  // responses are held, so that tracked writes pile up behind the memory
  task automatic test_tracker_fill();
    aln_gaddr_t pools[2][LocalCores];
    aln_gaddr_t rings[2][LocalCores];
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        pools[t][c] = make_pool(1, 16, 0, 64);
        rings[t][c] = make_ring(1, 4, 1'b0, 8, 0);
      end
    end
    g_bresp_hold[1] = 1'b1;
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          for (int i = 0; i < 4; i++) begin
            launch_async(cmd(tile, core, OP_POOL_PUSH, pools[tile][core], 64'(alloc(1, 64))));
            launch_async(cmd(tile, core, OP_ENQ_PTR, rings[tile][core],
                             64'(tile * 4096 + core * 64 + i + 1)));
          end
        join_none
      end
    end
    cycles(HoldCycles);
    g_bresp_hold[1] = 1'b0;
    wait fork;
    wait_all_done(400000);
    check_end("tracker_fill");
  endtask

  // Tile 0 enqueues to two homes with the largest budget while its own memory answers nothing,
  // so grants from both homes wait at its receive side for stream contexts
  task automatic test_grant_pile();
    aln_gaddr_t rings[2][LocalCores];
    aln_gaddr_t source;
    if (g_num_tiles < 3) begin
      tb_error("grant_pile: needs three tiles");
      return;
    end
    source = alloc(0, 2048 + 64) + 3;
    poke_random(source, 2048);
    for (int h = 0; h < 2; h++) begin
      priv_wr(h + 1, PRIV_GRANT_BUDGET, 64'hffff);
      for (int c = 0; c < LocalCores; c++) rings[h][c] = make_ring(h + 1, 4, 1'b1, 2048, 8);
    end
    g_mem_hold[0] = 1'b1;
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        for (int i = 0; i < 4; i++) begin
          launch_async(cmd(0, core, OP_ENQ, rings[i % 2][core], 64'(source + aln_gaddr_t'(i)),
                           '0, '0, 2048));
        end
      join_none
    end
    cycles(HoldCycles);
    g_mem_hold[0] = 1'b0;
    wait fork;
    wait_all_done(400000);
    check_end("grant_pile");
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_cover_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"mem_hold", "mesh_hold", "core_hold", "l2_hold", "watermark_drop",
                          "log_wrap", "wait_holds", "cq_full", "cut_packets", "domain_shares",
                          "sink_errors", "reg_both", "data_range", "cmd_cut",
                          "sink_burst", "stray_notice",
                          "duplicate_notice", "tracker_fill", "grant_pile"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "mem_hold": test_mem_hold();
        "mesh_hold": test_mesh_hold();
        "core_hold": test_core_hold();
        "l2_hold": test_l2_hold();
        "watermark_drop": test_watermark_drop();
        "log_wrap": test_log_wrap();
        "wait_holds": test_wait_holds();
        "cq_full": test_cq_full();
        "cut_packets": test_cut_packets();
        "domain_shares": test_domain_shares();
        "sink_errors": test_sink_errors();
        "reg_both": test_reg_both();
        "data_range": test_data_range();
        "cmd_cut": test_cmd_cut();
        "sink_burst": test_sink_burst();
        "stray_notice": test_stray_notice();
        "duplicate_notice": test_duplicate_notice();
        "tracker_fill": test_tracker_fill();
        "grant_pile": test_grant_pile();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_cover_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
