// List queue tests, included in aln_tests_pkg

  // List queue descriptor (kind 2) with an embedded pool whose buffers hold a link word and
  // elem_bytes of payload
  function automatic aln_gaddr_t make_list(int tile, bit payload, int elem_bytes, int buffers,
                                           int capacity = 0, int wait_bound = 0);
    aln_gaddr_t handle;
    aln_gaddr_t base;
    aln_line_t line;
    handle = alloc(tile, LineBytes);
    line = '0;
    line[7:4] = DESC_LIST;
    line[16] = payload;
    line[24+:LengthWidth] = LengthWidth'(elem_bytes);
    if (buffers > 0) begin
      base = alloc(tile, 8 * buffers);
      line[256+:48] = base;
      line[320+:32] = 32'(buffers);
      line[352+:32] = 32'(buffers);
      for (int i = 0; i < buffers; i++) begin
        aln_gaddr_t buffer;
        buffer = alloc(tile, elem_bytes + 8);
        poke64(base + aln_gaddr_t'(8 * i), 64'(buffer));
        poke_random(buffer, elem_bytes + 8);
      end
    end
    line[384+:8] = 8'(wait_bound);
    line[400+:16] = 16'h0;
    line[416+:16] = 16'hffff;
    line[432+:16] = 16'hffff;
    line[448+:32] = 32'(capacity);
    poke_line(handle, line);
    model.mask(handle + 49, 1);
    if (buffers > 0) model.track_pool(handle);
    model.ring_values[handle][64'h0] = 1'b1;
    return handle;
  endfunction

  // Nodes of pointer-only lists, one line each so that an error can hit exactly one
  function automatic aln_gaddr_t make_node(int tile);
    aln_gaddr_t node;
    node = alloc(tile, LineBytes);
    poke64(node, 64'hdead_0000 + 64'(node[15:0]));
    return node;
  endfunction

  task automatic test_list_queue();
    aln_gaddr_t plist;
    aln_gaddr_t nlist;
    aln_gaddr_t elist;
    aln_gaddr_t nodes[$];
    int sizes[4] = '{4, 100, 2048, 4096};
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    plist = make_list(1, 1'b1, 4096, 6, 0, 4);
    nlist = make_list(1, 1'b0, 8, 0, 4, 4);
    for (int i = 0; i < 12; i++) nodes.push_back(make_node(1));

    // Payload, local and remote, sync and async
    foreach (sizes[i]) begin
      for (int initiator = 0; initiator < 2; initiator++) begin
        aln_gaddr_t source;
        aln_gaddr_t destination;
        bit async;
        async = (i + initiator) % 2;
        source = alloc(initiator, sizes[i] + 64) + aln_gaddr_t'(1 + i);
        poke_random(source, sizes[i]);
        destination = alloc(initiator, sizes[i] + 64) + aln_gaddr_t'(3 + i);
        poke_random(destination, sizes[i]);
        rec = cmd(initiator, i, OP_ENQ, plist, 64'(source), '0, '0, sizes[i]);
        if (async) begin
          launch_async(rec);
          wait_all_done();
        end else run_sync(rec);
        rec = cmd(initiator, 4 + i, OP_DEQ, plist, 64'(destination), '0, '0, sizes[i] - 1);
        if (async) begin
          launch_async(rec);
          wait_all_done();
        end else run_sync(rec);
      end
    end

    // Several payload enqueues in flight from both tiles, then dequeues
    for (int k = 0; k < 8; k++) begin
      aln_gaddr_t source;
      source = alloc(k % 2, 600 + 64) + aln_gaddr_t'(k);
      poke_random(source, 600);
      launch_async(cmd(k % 2, k, OP_ENQ, plist, 64'(source), '0, '0, 600, 300));
    end
    wait_all_done();
    for (int k = 0; k < 9; k++) begin
      launch_async(cmd(1 - k % 2, k % 8, OP_DEQ, plist, 64'(alloc(1 - k % 2, 700) + 5), '0, '0,
                       700));
    end
    wait_all_done();
    void'(board.check_all("list_queue payload"));

    // Pointer-only: fill to the capacity, FULL, then drain past EMPTY
    for (int i = 0; i < 5; i++) run_sync(cmd(i % 2, i, OP_ENQ_PTR, nlist, 64'(nodes[i])));
    for (int i = 0; i < 5; i++) run_sync(cmd(1 - i % 2, 7 - i, OP_DEQ_PTR, nlist));
    void'(board.check_all("list_queue pointer"));

    // A node popped, pushed back and popped again by another core, the second pop swept
    run_sync(cmd(1, 0, OP_ENQ_PTR, nlist, 64'(nodes[5])));
    run_sync(cmd(1, 0, OP_ENQ_PTR, nlist, 64'(nodes[6])));
    for (int offset = 0; offset < 6; offset++) begin
      fork
        begin
          aln_cmd_rec pop;
          pop = cmd(0, 1, OP_DEQ_PTR, nlist);
          run_sync(pop);
          if (pop.status == ST_OK) run_sync(cmd(0, 1, OP_ENQ_PTR, nlist, pop.result0));
        end
        begin
          aln_cmd_rec pop;
          cycles(offset);
          pop = cmd(1, 2, OP_DEQ_PTR, nlist);
          run_sync(pop);
          if (pop.status == ST_OK) run_sync(cmd(1, 2, OP_ENQ_PTR, nlist, pop.result0));
        end
      join
    end
    void'(board.check_all("list_queue aba"));
    for (int i = 0; i < 3; i++) run_sync(cmd(0, 3, OP_DEQ_PTR, nlist));

    // A waiter woken by an enqueue, and an enqueue on a full list woken by a dequeue
    rec = cmd(0, 4, OP_DEQ_PTR, nlist, '0, '0, '0, 0, 500);
    launch_async(rec);
    cycles(300);
    run_sync(cmd(1, 5, OP_ENQ_PTR, nlist, 64'(nodes[7])));
    wait_all_done();
    expect_status(rec, ST_OK, "list_queue woken dequeue");
    for (int i = 0; i < 4; i++) run_sync(cmd(1, 5, OP_ENQ_PTR, nlist, 64'(nodes[8 + i])));
    rec = cmd(0, 6, OP_ENQ_PTR, nlist, 64'(nodes[7]), '0, '0, 0, 500);
    launch_async(rec);
    cycles(300);
    run_sync(cmd(1, 7, OP_DEQ_PTR, nlist));
    wait_all_done();
    expect_status(rec, ST_OK, "list_queue woken enqueue");
    void'(board.check_all("list_queue wake"));

    // SLVERR on the link read of a dequeue: MEM_ERROR and the list unchanged
    begin
      logic [63:0] head_link;
      head_link = model.rd64(nlist + 8);
      g_read_err[line_of(aln_gaddr_t'(head_link[47:0]))] = 1'b1;
      rec = cmd(0, 0, OP_DEQ_PTR, nlist);
      run_sync(rec);
      expect_status(rec, ST_MEM_ERROR, "list_queue link read error");
      g_read_err.delete();
      rec = cmd(0, 0, OP_DEQ_PTR, nlist);
      run_sync(rec);
      expect_status(rec, ST_OK, "list_queue after the link read error");
      if (rec.result0 != 64'(head_link[47:0])) begin
        tb_error($sformatf("list_queue: the head after a link read error is %h, expected %h",
                           rec.result0, head_link[47:0]));
      end
    end
    for (int i = 0; i < 3; i++) run_sync(cmd(1, 1, OP_DEQ_PTR, nlist));

    // DESC_INVALIDATE with waiters parked
    waiters.delete();
    for (int i = 0; i < 3; i++) begin
      waiters.push_back(cmd(i % 2, 2 + i, OP_DEQ_PTR, nlist, '0, '0, '0, 0, 2000));
      launch_async(waiters[i]);
    end
    cycles(400);
    rec = cmd(1, 6, OP_DESC_INVALIDATE, nlist);
    run_sync(rec);
    expect_status(rec, ST_OK, "list_queue invalidate");
    wait_all_done();
    foreach (waiters[i]) expect_status(waiters[i], ST_CANCELLED, "list_queue invalidate");
    void'(board.check_all("list_queue invalidate"));

    // SLVERR on the link write of an enqueue faults the handle
    elist = make_list(1, 1'b0, 8, 0);
    run_sync(cmd(0, 0, OP_ENQ_PTR, elist, 64'(nodes[0])));
    g_write_err[line_of(nodes[0])] = 1'b1;
    rec = cmd(0, 0, OP_ENQ_PTR, elist, 64'(nodes[1]));
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "list_queue link write error");
    rec = cmd(1, 1, OP_DEQ_PTR, elist);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "list_queue faulted list");
    rec = cmd(1, 1, OP_DESC_INVALIDATE, elist);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "list_queue invalidate of a faulted list");
    g_write_err.delete();
    void'(board.check_all("list_queue link write"));
    model.mask(elist, LineBytes);
    run_sync(cmd(1, 0, OP_DESC_FLUSH, plist));
    run_sync(cmd(1, 0, OP_DESC_FLUSH, nlist));
    check_end("list_queue");
  endtask
