// Payload enqueues on an empty pool past the home's waiting limit, included by aln_tests_pkg

  // The first entries - domains - 1 enqueues wait for a buffer, and every later one, async or
  // sync, completes EMPTY at once. The pushed buffers then wake the waiters. So many waiters on
  // one handle are beyond the scoreboard's search, so the test scores the ring itself: every
  // enqueue that completed OK must come out of the ring exactly once with its bytes.
  task automatic test_pool_wait_limit();
    int limit;
    int extra;
    int bytes;
    longint unsigned first_byte;
    aln_gaddr_t ring;
    aln_cmd_rec late;
    aln_cmd_rec pops[$];
    aln_cmd_rec enqs[$];
    logic [63:0] sent[$][$];
    bit taken[int];
    int parked;
    int empty;
    int waited;

    limit = OtEntries - Domains - 1;
    extra = 4;
    bytes = 64;
    first_byte = next_free.exists(1) ? next_free[1] : HeapBase;
    ring = make_ring(1, 7, 1'b1, bytes, limit, 255);
    model.mask(gaddr(1, first_byte), int'(next_free[1] - first_byte));
    for (int i = 0; i < limit; i++) begin
      aln_cmd_rec pop;
      pop = cmd(1, 0, OP_POOL_POP, ring);
      run_sync(pop);
      expect_status(pop, ST_OK, "pool_wait_limit");
      pops.push_back(pop);
    end

    // Async enqueues from both tiles while the pool is empty
    for (int i = 0; i < limit + extra; i++) begin
      aln_cmd_rec rec;
      aln_gaddr_t source;
      logic [63:0] words[$];
      source = alloc(i % 2, bytes + 64) + aln_gaddr_t'(8 * (i % 4));
      poke_random(source, bytes);
      for (int w = 0; w < bytes / 8; w++) words.push_back(mem_read64(source + aln_gaddr_t'(8 * w)));
      sent.push_back(words);
      rec = cmd(i % 2, (i / 2) % LocalCores, OP_ENQ, ring, 64'(source), '0, '0, bytes, 60000);
      enqs.push_back(rec);
      launch_async(rec);
      cycles(40);
    end

    // The surplus completes EMPTY while the rest stays parked
    waited = 0;
    do begin
      cycles(16);
      waited += 16;
      empty = 0;
      foreach (enqs[i]) if (enqs[i].done) empty++;
    end while (empty < extra && waited < 20000);
    cycles(500);
    parked = 0;
    empty = 0;
    foreach (enqs[i]) begin
      if (!enqs[i].done) begin
        parked++;
      end else if (enqs[i].status == ST_EMPTY) begin
        empty++;
      end else begin
        tb_error($sformatf("pool_wait_limit: %s completed %s before any buffer was pushed",
                           enqs[i].describe(), enqs[i].status.name()));
      end
    end
    if (parked != limit || empty != extra) begin
      tb_error($sformatf("pool_wait_limit: %0d parked and %0d EMPTY, expected %0d and %0d",
                         parked, empty, limit, extra));
    end

    // A synchronous enqueue past the limit is answered at once
    late = cmd(0, 7, OP_ENQ, ring, 64'(alloc(0, bytes + 64)), '0, '0, bytes, 60000);
    run_sync(late);
    expect_status(late, ST_EMPTY, "pool_wait_limit sync");
    if (late.complete_time - late.launch_time > 2000) begin
      tb_error($sformatf("pool_wait_limit: the sync ENQ past the limit took %0d cycles",
                         late.complete_time - late.launch_time));
    end

    // Every pushed buffer wakes one waiter
    foreach (pops[i]) run_sync(cmd(1, 1, OP_POOL_PUSH, ring, pops[i].result0));
    wait_all_done();
    foreach (enqs[i]) begin
      if (enqs[i].done && !(enqs[i].status inside {ST_OK, ST_EMPTY})) begin
        tb_error($sformatf("pool_wait_limit: %s completed %s after the pushes",
                           enqs[i].describe(), enqs[i].status.name()));
      end
    end

    // Each element carries the bytes of one enqueue that completed OK, and none is left out
    for (int i = 0; i < parked; i++) begin
      aln_cmd_rec take;
      aln_gaddr_t buffer;
      int match;
      take = cmd(1, 2, OP_DEQ_PTR, ring);
      run_sync(take);
      expect_status(take, ST_OK, "pool_wait_limit drain");
      if (take.status != ST_OK) break;
      buffer = take.result0[GlobalAddrWidth-1:0];
      match = -1;
      foreach (enqs[e]) begin
        bit same;
        if (enqs[e].status != ST_OK || taken.exists(e)) continue;
        same = 1'b1;
        for (int w = 0; w < sent[e].size(); w++) begin
          same &= mem_read64(buffer + aln_gaddr_t'(8 * w)) == sent[e][w];
        end
        if (same) begin
          match = e;
          break;
        end
      end
      if (match < 0) begin
        tb_error($sformatf("pool_wait_limit: element %0d at %h matches no enqueue", i, buffer));
      end else begin
        taken[match] = 1'b1;
      end
      run_sync(cmd(1, 2, OP_POOL_PUSH, ring, 64'(buffer)));
    end
    if (taken.size() != parked) begin
      tb_error($sformatf("pool_wait_limit: %0d of %0d waiters came out of the ring", taken.size(),
                         parked));
    end
    $display("pool_wait_limit: %0d waited, %0d EMPTY at a limit of %0d", parked, empty + 1, limit);
    board.drop_handle(ring);
    model.pool_values.delete(ring);
    check_end("pool_wait_limit");
  endtask
