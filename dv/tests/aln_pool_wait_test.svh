// Waiting places and the take limit at one home, included by aln_tests_pkg

  // Counters of domain 0 at the home tile
  task automatic home_counters(int tile, output longint unsigned parked, output int current,
                               output longint unsigned wait_cycles);
    logic [63:0] value;
    drivers[tile].priv_read(PrivPage, PRIV_COUNTERS + 12'd8, value);
    parked = longint'(value);
    drivers[tile].priv_read(PrivPage, PRIV_COUNTERS + 12'd16, value);
    wait_cycles = longint'(value);
    drivers[tile].priv_read(PrivPage, PRIV_COUNTERS + 12'd32, value);
    current = int'(value[7:0]);
  endtask

  // Waits until the home counts the given number of parked operations
  task automatic wait_parked(int tile, int expected, string label);
    longint unsigned parked;
    longint unsigned wait_cycles;
    int current;
    int waited;
    waited = 0;
    do begin
      cycles(64);
      waited += 64;
      home_counters(tile, parked, current, wait_cycles);
    end while (parked < longint'(expected) && waited < 8000);
    cycles(200);
    home_counters(tile, parked, current, wait_cycles);
    if (parked != longint'(expected)) begin
      tb_error($sformatf("%s: %0d operations parked, expected %0d", label, parked, expected));
    end
  endtask

  task automatic expect_current(int tile, int expected, string label);
    longint unsigned parked;
    longint unsigned wait_cycles;
    int current;
    home_counters(tile, parked, current, wait_cycles);
    if (current != expected) begin
      tb_error($sformatf("%s: domain 0 holds %0d ordering table entries, expected %0d", label,
                         current, expected));
    end
  endtask

  function automatic int count_done(ref aln_cmd_rec recs[$]);
    int done;
    done = 0;
    foreach (recs[i]) if (recs[i].done) done++;
    return done;
  endfunction

  task automatic wait_all_of(ref aln_cmd_rec recs[$], input string label);
    int waited;
    waited = 0;
    while (count_done(recs) < recs.size() && waited < 40000) begin
      cycles(16);
      waited += 16;
    end
    foreach (recs[i]) begin
      if (!recs[i].done) tb_error($sformatf("%s: %s never completed", label, recs[i].describe()));
    end
  endtask

  // Sources of the parked operations, every local core of both tiles but the four kept apart
  function automatic void park_source(int index, output int tile, output int core);
    int sources[$];
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < 6; c++) sources.push_back(t * LocalCores + c);
    end
    tile = sources[index % sources.size()] / LocalCores;
    core = sources[index % sources.size()] % LocalCores;
  endfunction

  // The home's waiting places are filled with payload enqueues that wait for a pool buffer
  // (takes, up to the take limit) and with dequeues that wait on empty rings. Takes past the take
  // limit wait at admission, and operations past the waiting limit complete EMPTY or FULL. So
  // many waiters on a few handles are beyond the scoreboard's search, so the test scores every
  // outcome itself and keeps the reference model out of these lines.
  task automatic test_pool_wait_limit();
    int home;
    int bytes;
    int budget;
    string label;
    int take_limit;
    int limit;
    int pointer_waiters;
    int payload_waiters;
    longint unsigned first_byte[2];
    aln_gaddr_t ring;
    aln_gaddr_t pointer_ring;
    aln_gaddr_t payload_ring;
    aln_gaddr_t spare_pool;
    aln_gaddr_t full_pool;
    aln_gaddr_t open_ring;
    aln_gaddr_t semaphore;
    aln_gaddr_t counter;
    aln_gaddr_t handles[$];
    aln_pool_desc_t pool_desc;
    logic [63:0] spare_top;
    aln_cmd_rec pops[$];
    aln_cmd_rec enqs[$];
    aln_cmd_rec held[$];
    aln_cmd_rec takers[$];
    aln_cmd_rec readers[$];
    aln_cmd_rec late[$];
    aln_cmd_rec rec;
    logic [63:0] sent[$][$];
    logic [63:0] put[$][$];
    aln_gaddr_t destinations[$];
    int buffer_rank[logic [63:0]];
    bit taken[int];
    longint unsigned parked;
    longint unsigned wait_before;
    longint unsigned wait_after;
    longint unsigned read_before;
    longint unsigned parked_released[2];
    int current;

    home = 1;
    bytes = 64;
    budget = 60000;
    label = "pool_wait_limit";
    take_limit = OtEntries / 2;
    limit = OtEntries - Domains - 1;
    pointer_waiters = (limit - take_limit + 1) / 2;
    payload_waiters = limit - take_limit - pointer_waiters;
    for (int t = 0; t < 2; t++) first_byte[t] = next_free.exists(t) ? next_free[t] : HeapBase;

    // Structures at the home
    ring = make_ring(home, 7, 1'b1, bytes, take_limit + 4, 255);
    pointer_ring = make_ring(home, 5, 1'b0, 8, 0, 255);
    payload_ring = make_ring(home, 5, 1'b1, bytes, 8, 255);
    spare_pool = make_pool(home, 8, 8, bytes);
    full_pool = make_pool(home, 4, 4, bytes, 255);
    open_ring = make_ring(home, 4, 1'b0, 8, 0);
    semaphore = make_line(home, 64'd0, 64'd4);
    counter = make_line(home);
    handles = {ring, pointer_ring, payload_ring, spare_pool, full_pool, open_ring, semaphore,
               counter};
    pool_desc = aln_pool_desc_t'(mem_line(spare_pool));
    spare_top = mem_read64(pool_desc.base + 8 * 7);
    drivers[home].priv_write(PrivPage, PRIV_CTRL, 64'h100);

    // Empty the enqueue ring's pool
    for (int i = 0; i < take_limit + 4; i++) begin
      rec = cmd(home, 0, OP_POOL_POP, ring);
      run_sync(rec);
      expect_status(rec, ST_OK, label);
      pops.push_back(rec);
    end

    // Takes up to the take limit wait for a buffer
    for (int i = 0; i < take_limit; i++) begin
      int tile;
      int core;
      aln_gaddr_t source;
      logic [63:0] words[$];
      park_source(i, tile, core);
      source = alloc(tile, bytes + 64) + aln_gaddr_t'(8 * (i % 4));
      poke_random(source, bytes);
      for (int w = 0; w < bytes / 8; w++) words.push_back(mem_read64(source + aln_gaddr_t'(8 * w)));
      sent.push_back(words);
      rec = cmd(tile, core, OP_ENQ, ring, 64'(source), '0, '0, bytes, budget);
      enqs.push_back(rec);
      launch_async(rec);
      cycles(20);
    end
    wait_parked(home, take_limit, {label, " takes"});
    expect_current(home, take_limit, {label, " takes"});

    // Takes past the take limit wait at admission, other commands of the domain get past them
    rec = cmd(0, 7, OP_POOL_POP, spare_pool, '0, '0, '0, 0, budget);
    held.push_back(rec);
    launch_async(rec);
    rec = cmd(1, 7, OP_ENQ_PTR, open_ring, 64'h5eed_0001, '0, '0, 0, budget);
    held.push_back(rec);
    launch_async(rec);
    cycles(300);
    home_counters(home, parked, current, wait_before);
    read_before = g_cycle;
    rec = cmd(0, 6, OP_FETCH_ADD, counter, 64'd3);
    run_sync(rec);
    expect_status(rec, ST_OK, {label, " past held takes"});
    if (rec.result0 != 64'd0) begin
      tb_error($sformatf("%s: FETCH_ADD returned %h, expected 0", label, rec.result0));
    end
    if (rec.complete_time - rec.launch_time > 2000) begin
      tb_error($sformatf("%s: FETCH_ADD behind the held takes took %0d cycles", label,
                         rec.complete_time - rec.launch_time));
    end
    cycles(2000);
    home_counters(home, parked, current, wait_after);
    if (count_done(held) != 0) begin
      tb_error($sformatf("%s: a take past the take limit completed while %0d takes waited",
                         label, take_limit));
    end
    if (current != take_limit || parked != longint'(take_limit)) begin
      tb_error($sformatf("%s: with the takes held, %0d entries held and %0d parked, expected %0d",
                         label, current, parked, take_limit));
    end
    // Both held takes wait for their grant all along, less the counter reads themselves
    if (wait_after - wait_before + 200 < g_cycle - read_before) begin
      tb_error($sformatf("%s: %0d admission wait cycles counted over %0d cycles", label,
                         wait_after - wait_before, g_cycle - read_before));
    end

    // Dequeues fill the rest of the waiting places
    for (int i = 0; i < pointer_waiters + payload_waiters; i++) begin
      int tile;
      int core;
      aln_gaddr_t destination;
      park_source(take_limit + i, tile, core);
      if (i % 2 == 0) begin
        rec = cmd(tile, core, OP_DEQ_PTR, pointer_ring, '0, '0, '0, 0, budget);
        takers.push_back(rec);
      end else begin
        destination = alloc(tile, bytes + 64) + aln_gaddr_t'(i % 8);
        destinations.push_back(destination);
        rec = cmd(tile, core, OP_DEQ, payload_ring, 64'(destination), '0, '0, bytes, budget);
        readers.push_back(rec);
      end
      launch_async(rec);
      cycles(20);
    end
    wait_parked(home, limit, {label, " dequeues"});
    expect_current(home, limit, {label, " dequeues"});

    // Past the waiting limit: EMPTY or FULL at once
    rec = cmd(1, 6, OP_DEQ_PTR, pointer_ring, '0, '0, '0, 0, budget);
    late.push_back(rec);
    rec = cmd(1, 6, OP_DEQ, payload_ring, 64'(alloc(1, bytes + 64)), '0, '0, bytes, budget);
    late.push_back(rec);
    rec = cmd(1, 6, OP_POOL_PUSH, full_pool, 64'(alloc(home, bytes)), '0, '0, 0, budget);
    late.push_back(rec);
    rec = cmd(1, 6, OP_SEM_WAIT, semaphore, '0, '0, '0, 0, budget);
    late.push_back(rec);
    foreach (late[i]) begin
      run_sync(late[i]);
      expect_status(late[i], late[i].opcode == OP_POOL_PUSH ? ST_FULL : ST_EMPTY,
                    {label, " past the limit"});
      if (late[i].complete_time - late[i].launch_time > 2000) begin
        tb_error($sformatf("%s: %s past the limit took %0d cycles", label, late[i].describe(),
                           late[i].complete_time - late[i].launch_time));
      end
    end
    cycles(300);
    home_counters(home, parked, current, wait_after);
    if (current != limit || parked != longint'(limit)) begin
      tb_error($sformatf("%s: past the limit, %0d entries held and %0d parked, expected %0d",
                         label, current, parked, limit));
    end
    if (count_done(enqs) + count_done(takers) + count_done(readers) + count_done(held) != 0) begin
      tb_error($sformatf("%s: a waiter completed before anything was released", label));
    end

    // Each pushed buffer wakes the oldest waiting enqueue, and the held takes follow
    for (int i = 0; i < take_limit; i++) begin
      buffer_rank[pops[i].result0] = i;
      rec = cmd(home, 6, OP_POOL_PUSH, ring, pops[i].result0);
      run_sync(rec);
      expect_status(rec, ST_OK, {label, " release"});
    end
    wait_all_of(enqs, label);
    wait_all_of(held, label);
    foreach (enqs[i]) begin
      expect_status(enqs[i], ST_OK, {label, " woken ENQ"});
      if (!buffer_rank.exists(enqs[i].result0)) begin
        tb_error($sformatf("%s: %s holds %h, not a pushed buffer", label, enqs[i].describe(),
                           enqs[i].result0));
      end
    end
    expect_status(held[0], ST_OK, {label, " held POOL_POP"});
    if (held[0].result0 != spare_top) begin
      tb_error($sformatf("%s: held POOL_POP returned %h, expected %h", label, held[0].result0,
                         spare_top));
    end
    expect_status(held[1], ST_OK, {label, " held ENQ_PTR"});
    home_counters(home, parked_released[0], current, wait_after);

    // Waiters of one core are served in its launch order
    foreach (enqs[i]) begin
      foreach (enqs[j]) begin
        if (j <= i || enqs[j].tile != enqs[i].tile || enqs[j].core != enqs[i].core) continue;
        if (!buffer_rank.exists(enqs[i].result0) || !buffer_rank.exists(enqs[j].result0)) continue;
        if (buffer_rank[enqs[j].result0] < buffer_rank[enqs[i].result0]) begin
          tb_error($sformatf("%s: %s got a buffer pushed before that of the earlier %s", label,
                             enqs[j].describe(), enqs[i].describe()));
        end
      end
    end

    // Pointer enqueues wake the parked DEQ_PTRs
    for (int i = 0; i < takers.size(); i++) begin
      rec = cmd(home, 6, OP_ENQ_PTR, pointer_ring, 64'h7a11_0000 + 64'(i));
      run_sync(rec);
      expect_status(rec, ST_OK, {label, " release"});
    end
    wait_all_of(takers, label);
    foreach (takers[i]) begin
      expect_status(takers[i], ST_OK, {label, " woken DEQ_PTR"});
      if (takers[i].result0 - 64'h7a11_0000 >= 64'(takers.size())) begin
        tb_error($sformatf("%s: %s returned %h, never enqueued", label, takers[i].describe(),
                           takers[i].result0));
      end
      foreach (takers[j]) begin
        if (j == i) continue;
        if (takers[j].result0 == takers[i].result0) begin
          tb_error($sformatf("%s: %s and %s both returned %h", label, takers[i].describe(),
                             takers[j].describe(), takers[i].result0));
        end
        if (j > i && takers[j].tile == takers[i].tile && takers[j].core == takers[i].core
            && takers[j].result0 < takers[i].result0) begin
          tb_error($sformatf("%s: %s overtook the earlier %s of its core", label,
                             takers[j].describe(), takers[i].describe()));
        end
      end
    end

    home_counters(home, parked_released[1], current, wait_after);

    // Payload enqueues wake the parked DEQs, which deliver the bytes
    for (int i = 0; i < readers.size(); i++) begin
      aln_gaddr_t source;
      logic [63:0] words[$];
      source = alloc(0, bytes + 64) + aln_gaddr_t'(3 + i);
      poke_random(source, bytes);
      for (int w = 0; w < bytes / 8; w++) words.push_back(mem_read64(source + aln_gaddr_t'(8 * w)));
      put.push_back(words);
      rec = cmd(0, 6, OP_ENQ, payload_ring, 64'(source), '0, '0, bytes);
      run_sync(rec);
      expect_status(rec, ST_OK, {label, " release"});
    end
    wait_all_of(readers, label);
    foreach (readers[i]) begin
      int match;
      expect_status(readers[i], ST_OK, {label, " woken DEQ"});
      if (readers[i].result1[39:0] != 40'(bytes)) begin
        tb_error($sformatf("%s: %s delivered %0d bytes", label, readers[i].describe(),
                           readers[i].result1[39:0]));
      end
      match = -1;
      foreach (put[p]) begin
        bit same;
        if (taken.exists(p)) continue;
        same = 1'b1;
        for (int w = 0; w < bytes / 8; w++) begin
          same &= mem_read64(destinations[i] + aln_gaddr_t'(8 * w)) == put[p][w];
        end
        if (same) begin
          match = p;
          break;
        end
      end
      if (match < 0) begin
        tb_error($sformatf("%s: %s wrote bytes of no enqueue", label, readers[i].describe()));
      end else begin
        taken[match] = 1'b1;
      end
    end
    taken.delete();

    // Every woken enqueue is in the ring once with its bytes
    for (int i = 0; i < take_limit; i++) begin
      aln_gaddr_t buffer;
      int match;
      rec = cmd(home, 6, OP_DEQ_PTR, ring);
      run_sync(rec);
      expect_status(rec, ST_OK, {label, " drain"});
      if (rec.status != ST_OK) break;
      buffer = rec.result0[GlobalAddrWidth-1:0];
      if (rec.result0[60:SlotLengthLsb] != 13'(bytes)) begin
        tb_error($sformatf("%s: slot %h names %0d bytes", label, rec.result0,
                           rec.result0[60:SlotLengthLsb]));
      end
      match = -1;
      foreach (enqs[e]) begin
        bit same;
        if (enqs[e].result0 != 64'(buffer) || taken.exists(e)) continue;
        same = 1'b1;
        for (int w = 0; w < bytes / 8; w++) begin
          same &= mem_read64(buffer + aln_gaddr_t'(8 * w)) == sent[e][w];
        end
        if (same) match = e;
      end
      if (match < 0) begin
        tb_error($sformatf("%s: element %0d at %h matches no enqueue", label, i, buffer));
      end else begin
        taken[match] = 1'b1;
      end
    end
    if (taken.size() != take_limit) begin
      tb_error($sformatf("%s: %0d of %0d woken enqueues came out of the ring", label,
                         taken.size(), take_limit));
    end
    foreach (late[i]) begin
      if (late[i].opcode != OP_DEQ_PTR && late[i].opcode != OP_DEQ) continue;
      rec = cmd(home, 6, late[i].opcode, late[i].handle, late[i].operand0, '0, '0, bytes);
      run_sync(rec);
      expect_status(rec, ST_EMPTY, {label, " drained"});
    end

    $display("%s: %0d takes and %0d dequeues waited, take limit %0d, waiting limit %0d", label,
             take_limit, takers.size() + readers.size(), take_limit, limit);
    foreach (handles[i]) begin
      board.drop_handle(handles[i]);
      model.pool_values.delete(handles[i]);
      model.ring_values.delete(handles[i]);
    end
    for (int t = 0; t < 2; t++) begin
      model.mask(gaddr(t, first_byte[t]), int'(next_free[t] - first_byte[t]));
    end
    check_end(label);

    // Nothing waits any more, and nothing waited twice
    home_counters(home, parked, current, wait_after);
    // Retried waiters park again only when their need is not met, which no release here causes
    if (parked_released[0] != longint'(limit)) begin
      tb_error($sformatf("%s: %0d operations parked once the buffers were pushed, expected %0d",
                         label, parked_released[0], limit));
    end
    if (parked_released[1] != longint'(limit)) begin
      tb_error($sformatf("%s: %0d operations parked once the pointers were enqueued, expected %0d",
                         label, parked_released[1], limit));
    end
    if (current != 0 || parked != longint'(limit)) begin
      tb_error($sformatf("%s: at the end, %0d entries held and %0d parked, expected 0 and %0d",
                         label, current, parked, limit));
    end
  endtask
