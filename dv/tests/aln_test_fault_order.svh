  // Operations decided right behind a failing write on their handle, without waiting, complete
  // MEM_ERROR: a second ENQ_PTR whose own slot write passes, a DEQ_PTR that reads the failed slot,
  // and a POOL_POP that reads the word a failed POOL_PUSH was writing
  task automatic test_fault_order();
    aln_gaddr_t ring;
    aln_gaddr_t pool;
    aln_ring_desc_t desc;
    aln_pool_desc_t pool_desc;
    aln_cmd_rec first;
    aln_cmd_rec second;
    int split;

    // Two ENQ_PTRs of one core, the first on the last slot of a failing line
    ring = make_ring(1, 4, 1'b0, 8, 0);
    desc = aln_ring_desc_t'(model.rd_line(ring));
    split = 0;
    while (line_of(desc.ring_base + aln_gaddr_t'(8 * split))
           == line_of(desc.ring_base + aln_gaddr_t'(8 * (split + 1)))) begin
      split++;
    end
    for (int i = 0; i < split; i++) begin
      run_sync(cmd(0, 1, OP_ENQ_PTR, ring, 64'(i + 1)));
      run_sync(cmd(0, 1, OP_DEQ_PTR, ring));
    end
    g_write_err[line_of(desc.ring_base + aln_gaddr_t'(8 * split))] = 1'b1;
    first = cmd(0, 2, OP_ENQ_PTR, ring, 64'h51);
    second = cmd(0, 2, OP_ENQ_PTR, ring, 64'h52);
    launch_async(first);
    launch_async(second);
    wait_all_done();
    expect_status(first, ST_MEM_ERROR, "fault_order failed slot write");
    expect_status(second, ST_MEM_ERROR, "fault_order enqueue behind the failed write");
    g_write_err.delete();
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));

    // A DEQ_PTR right behind the ENQ_PTR that filled an empty ring reads the failed slot
    ring = make_ring(1, 2, 1'b0, 8, 0);
    desc = aln_ring_desc_t'(model.rd_line(ring));
    g_write_err[line_of(desc.ring_base)] = 1'b1;
    first = cmd(0, 4, OP_ENQ_PTR, ring, 64'h61);
    second = cmd(0, 4, OP_DEQ_PTR, ring);
    launch_async(first);
    launch_async(second);
    wait_all_done();
    expect_status(first, ST_MEM_ERROR, "fault_order slot write before a dequeue");
    expect_status(second, ST_MEM_ERROR, "fault_order dequeue of the failed slot");
    g_write_err.delete();
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));

    // A POOL_POP right behind a POOL_PUSH whose array write fails pops that word
    pool = make_pool(1, 4, 1, 64);
    pool_desc = aln_pool_desc_t'(model.rd_line(pool));
    g_write_err[line_of(pool_desc.base)] = 1'b1;
    first = cmd(0, 5, OP_POOL_PUSH, pool, 64'(gaddr(1, 64'h7100_0000)));
    second = cmd(0, 5, OP_POOL_POP, pool);
    launch_async(first);
    launch_async(second);
    wait_all_done();
    expect_status(first, ST_MEM_ERROR, "fault_order failed push");
    expect_status(second, ST_MEM_ERROR, "fault_order pop of the failed push");
    g_write_err.delete();
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, pool));

    void'(board.check_all("fault_order"));
    board.records.delete();
  endtask

  // DESC_INVALIDATE waits for a slot write of its handle that is still out. The write fails, so
  // the invalidate finds the ring faulted and drops it, and the refilled ring works.
  task automatic test_invalidate_waits();
    aln_gaddr_t ring;
    aln_ring_desc_t desc;
    aln_cmd_rec put;
    aln_cmd_rec drop;
    aln_cmd_rec again;
    aln_cmd_rec take;
    int split;

    ring = make_ring(1, 4, 1'b0, 8, 0);
    desc = aln_ring_desc_t'(model.rd_line(ring));
    split = 0;
    while (line_of(desc.ring_base + aln_gaddr_t'(8 * split))
           == line_of(desc.ring_base + aln_gaddr_t'(8 * (split + 1)))) begin
      split++;
    end
    for (int i = 0; i < split; i++) begin
      run_sync(cmd(0, 1, OP_ENQ_PTR, ring, 64'(i + 1)));
      run_sync(cmd(0, 1, OP_DEQ_PTR, ring));
    end

    // A slow failing slot write, then the invalidate from another core right behind it. Both
    // wait synchronously, because a completion queue write would be as slow.
    g_write_err[line_of(desc.ring_base + aln_gaddr_t'(8 * split))] = 1'b1;
    g_mem_fixed_latency = 400;
    put = cmd(0, 2, OP_ENQ_PTR, ring, 64'h71);
    drop = cmd(0, 4, OP_DESC_INVALIDATE, ring);
    fork
      run_sync(put);
      begin
        cycles(20);
        run_sync(drop);
      end
    join
    g_mem_fixed_latency = 0;
    g_write_err.delete();
    expect_status(put, ST_MEM_ERROR, "invalidate_waits failed slot write");
    expect_status(drop, ST_MEM_ERROR, "invalidate_waits invalidate of the faulted ring");
    if (drop.complete_time + 100 < put.complete_time) begin
      tb_error($sformatf("invalidate_waits: the invalidate completed at %0d, the write at %0d",
                         drop.complete_time, put.complete_time));
    end

    // The ring is read again from memory and is not faulted by the late error. Its first slot is
    // the one that the failed write consumed.
    again = cmd(0, 3, OP_ENQ_PTR, ring, 64'h72);
    run_sync(again);
    expect_status(again, ST_OK, "invalidate_waits enqueue on the refilled ring");
    take = cmd(0, 3, OP_DEQ_PTR, ring);
    run_sync(take);
    expect_status(take, ST_OK, "invalidate_waits dequeue of the consumed slot");
    take = cmd(0, 3, OP_DEQ_PTR, ring);
    run_sync(take);
    expect_status(take, ST_OK, "invalidate_waits dequeue on the refilled ring");
    if (take.result0 != 64'h72) begin
      tb_error($sformatf("invalidate_waits: dequeued %h, expected 72", take.result0));
    end
    run_sync(cmd(1, 3, OP_DESC_INVALIDATE, ring));
    void'(board.check_all("invalidate_waits"));
    board.records.delete();
  endtask

  // A POOL_POP whose array read fails, and a POOL_PUSH on the same pool launched a few cycles
  // later. Whichever order they take, a push that completes OK keeps its top change, so the top
  // in memory ends at the start value less one plus one for an OK push.
  task automatic test_fault_pool_push();
    localparam int Capacity = 8;
    localparam int Filled = 5;
    int delays[$] = '{0, 2, 4, 8, 12, 16, 24, 32, 48, 64, 96, 128};
    aln_gaddr_t pool;
    aln_pool_desc_t pool_desc;
    aln_cmd_rec pop;
    aln_cmd_rec push;
    aln_cmd_rec drop;
    int pushed_ok;
    int expected_top;

    pushed_ok = 0;
    foreach (delays[i]) begin
      pool = make_pool(1, Capacity, Filled, 64);
      pool_desc = aln_pool_desc_t'(model.rd_line(pool));
      g_read_err[line_of(pool_desc.base)] = 1'b1;
      pop  = cmd(0, 5, OP_POOL_POP, pool);
      push = cmd(1, 7, OP_POOL_PUSH, pool, 64'(gaddr(1, 64'h7200_0000 + 64'(256 * i))));
      launch_async(pop);
      cycles(delays[i]);
      launch_async(push);
      wait_all_done();
      expect_status(pop, ST_MEM_ERROR, "fault_pool_push failed pop");
      if (push.status != ST_OK && push.status != ST_MEM_ERROR) begin
        tb_error($sformatf("fault_pool_push: %s completed %s, expected OK or MEM_ERROR",
                           push.describe(), push.status.name()));
      end
      g_read_err.delete();

      drop = cmd(1, 3, OP_DESC_INVALIDATE, pool);
      run_sync(drop);
      expect_status(drop, ST_MEM_ERROR, "fault_pool_push invalidate of the faulted pool");
      pool_desc = aln_pool_desc_t'(mem_line(pool));
      expected_top = Filled - 1 + int'(push.status == ST_OK);
      if (pool_desc.top != 32'(expected_top)) begin
        tb_error($sformatf("fault_pool_push: push %0d cycles after the pop, %s, top %0d, expected %0d",
                           delays[i], push.status.name(), pool_desc.top, expected_top));
      end
      if (push.status == ST_OK) pushed_ok++;
    end
    $display("fault_pool_push: %0d of %0d pushes completed OK", pushed_ok, delays.size());

    void'(board.check_all("fault_pool_push"));
    board.records.delete();
  endtask
