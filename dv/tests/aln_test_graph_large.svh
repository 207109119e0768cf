// Graph copy past the visited table, included in aln_tests_pkg

  // Objects of 32 bytes: the type word, a pointer to the next object, a pointer to a random
  // earlier or later object (shared children and cycles) and a data word
  function automatic aln_gaddr_t make_large_graph(int tile, int count, output aln_gaddr_t types,
                                                  output aln_gaddr_t low,
                                                  output aln_gaddr_t high);
    aln_gaddr_t objects[$];
    types = alloc(tile, TypeEntryBytes, 128);
    for (int w = 0; w < 16; w++) mem_write64(types + aln_gaddr_t'(8 * w), '0);
    mem_write64(types, 64'd32);
    mem_write64(types + 64, 64'b0110);
    low = alloc(tile, 32 * count, 64);
    for (int i = 0; i < count; i++) objects.push_back(low + aln_gaddr_t'(32 * i));
    high = low + aln_gaddr_t'(32 * count);
    foreach (objects[i]) begin
      mem_write64(objects[i], 64'h0);
      mem_write64(objects[i] + 8, (i + 1 < count) ? 64'(objects[i + 1]) : 64'(objects[0]));
      mem_write64(objects[i] + 16, ($urandom_range(7) == 0) ? 64'h0
                                   : 64'(objects[$urandom_range(count - 1)]));
      mem_write64(objects[i] + 24, {$urandom, $urandom});
    end
    return objects[0];
  endfunction

  task automatic test_graph_large();
    aln_gaddr_t root;
    aln_gaddr_t types;
    aln_gaddr_t low;
    aln_gaddr_t high;
    aln_gaddr_t pool;
    aln_gaddr_t ring;
    bit lines[aln_gaddr_t];
    aln_cmd_rec rec;
    aln_cmd_rec copy;
    int count;
    int bytes;
    int first_id;
    int issued;
    bit streaming;
    longint unsigned worst;
    count = int'(VisitedEntries) + 600;
    bytes = 32 * count;
    root = make_large_graph(0, count, types, low, high);
    add_lines(lines, low, longint'(bytes));
    // Destination pool outside the model, because graph receives pop it
    begin
      aln_pool_desc_t desc;
      pool = alloc(1, LineBytes);
      desc = '0;
      desc.kind = DESC_POOL;
      desc.buffer_bytes = XferLenWidth'(bytes + 64);
      desc.base = alloc(1, 64);
      desc.capacity = 32'd4;
      desc.top = 32'd4;
      desc.pool_high = 16'hffff;
      for (int i = 0; i < 4; i++) mem_write64(desc.base + aln_gaddr_t'(8 * i),
                                              64'(alloc(1, bytes + 64)));
      for (int w = 0; w < WordsPerLine; w++) begin
        mem_write64(pool + aln_gaddr_t'(8 * w), aln_line_t'(desc) >> (64 * w));
      end
    end
    $display("graph_large: %0d objects, %0d bytes", count, bytes);

    // The copy to the other tile's pool: isomorphic, nothing left pointing into the source
    rec = cmd(0, 0, OP_GRAPH_COPY, root, 64'(pool), 64'(types), 64'd0);
    run_direct(rec);
    expect_status(rec, ST_OK, "graph_large copy");
    if (rec.status == ST_OK) begin
      if (rec.result1 != 64'(bytes)) begin
        tb_error($sformatf("graph_large: %0d bytes used, the graph has %0d", rec.result1, bytes));
      end
      check_graph(root, rec.result0[47:0], int'(rec.result1), types, low, high);
    end
    $display("graph_large: copy took %0d cycles, done at cycle %0d",
             rec.complete_time - rec.launch_time, g_cycle);

    // +first_copy ends the test here, for runs on a slow simulator
    if ($test$plusargs("first_copy")) begin
      check_end("graph_large");
      return;
    end

    // Writeback and invalidate of every line of every object
    for (int k = 0; k < 2; k++) begin
      aln_opcode_e opcode;
      aln_l2_op_e op;
      opcode = k == 0 ? OP_GRAPH_WRITEBACK : OP_GRAPH_INVALIDATE;
      op = k == 0 ? L2_WRITEBACK : L2_INVALIDATE;
      first_id = l2_next;
      rec = cmd(1, 1 + k, opcode, root, '0, 64'(types));
      run_direct(rec);
      expect_status(rec, ST_OK, $sformatf("graph_large %s", opcode.name()));
      issued = check_l2_lines($sformatf("graph_large %s", opcode.name()), rec, first_id, op,
                              lines, 1'b0);
      if (rec.status == ST_OK && rec.result0 != 64'(issued)) begin
        tb_error($sformatf("graph_large: %s result 0 is %0d, %0d lines were issued",
                           opcode.name(), rec.result0, issued));
      end
      $display("graph_large: %s took %0d cycles, done at cycle %0d", opcode.name(),
               rec.complete_time - rec.launch_time, g_cycle);
    end

    // A flushing copy with every line dirty: each line is written back before the walk reads it
    foreach (lines[line]) g_l2_dirty[line] = mem_line(line << LineOffsetWidth);
    rec = cmd(0, 3, OP_GRAPH_COPY, root, 64'(pool), 64'(types), 64'd1);
    run_direct(rec);
    expect_status(rec, ST_OK, "graph_large flushing copy");
    foreach (lines[line]) begin
      if (g_l2_dirty.exists(line)) begin
        tb_error($sformatf("graph_large: line %h still dirty after the flushing copy",
                           line << LineOffsetWidth));
        g_l2_dirty.delete(line);
      end
    end
    if (rec.status == ST_OK) check_graph(root, rec.result0[47:0], int'(rec.result1), types, low,
                                         high);
    $display("graph_large: flushing copy took %0d cycles, done at cycle %0d",
             rec.complete_time - rec.launch_time, g_cycle);

    // A copy paced against a payload stream into the same destination tile
    ring = make_ring(1, 4, 1'b1, 2048, 16);
    streaming = 1'b1;
    worst = 0;
    for (int c = 4; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        while (streaming) begin
          aln_gaddr_t source;
          aln_cmd_rec enq;
          aln_cmd_rec deq;
          source = alloc(0, 2048 + 64);
          poke_random(source, 2048);
          enq = cmd(0, core, OP_ENQ, ring, 64'(source), '0, '0, 2048);
          run_sync(enq);
          expect_status(enq, ST_OK, "graph_large stream");
          if (enq.complete_time - enq.launch_time > worst) worst = enq.complete_time
                                                                   - enq.launch_time;
          deq = cmd(0, core, OP_DEQ_PTR, ring);
          run_sync(deq);
          if (deq.status == ST_OK) run_sync(cmd(0, core, OP_POOL_PUSH, ring, deq.result0[47:0]));
        end
      join_none
    end
    cycles(500);
    copy = cmd(0, 2, OP_GRAPH_COPY, root, 64'(pool), 64'(types), 64'd0);
    run_direct(copy);
    streaming = 1'b0;
    wait fork;
    expect_status(copy, ST_OK, "graph_large paced copy");
    if (copy.status == ST_OK) check_graph(root, copy.result0[47:0], int'(copy.result1), types,
                                          low, high);
    $display("graph_large: paced copy took %0d cycles, slowest 2,048-byte enqueue beside it %0d",
             copy.complete_time - copy.launch_time, worst);
    $display("graph_large: done at cycle %0d", g_cycle);
    check_end("graph_large");
  endtask
