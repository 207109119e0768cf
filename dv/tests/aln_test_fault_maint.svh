// Failing structure writes against descriptor maintenance and later atomics, included in
// aln_tests_pkg

  typedef enum int {
    FM_ATOMIC,
    FM_RING,
    FM_LIST,
    FM_POOL
  } fm_kind_e;

  // Bytes of a descriptor line that the engine keeps for itself and may write back either way
  function automatic bit fm_engine_byte(aln_line_t line, int index);
    unique case (line[7:4])
      DESC_RING: return index == 49 || index >= 56;
      DESC_LIST: return index == 49;
      DESC_POOL: return index == 27;
      default: return 1'b0;
    endcase
  endfunction

  // The line in memory against the model's, and each word of words against the model
  function automatic void fm_compare(string label, aln_gaddr_t handle, aln_gaddr_t words[$]);
    aln_line_t expected;
    aln_line_t seen;
    expected = model.rd_line(handle);
    seen = mem_line(handle);
    for (int i = 0; i < LineBytes; i++) begin
      if (fm_engine_byte(expected, i)) continue;
      if (seen[8*i+:8] != expected[8*i+:8]) begin
        tb_error($sformatf("%s: line %h word %0d is %h in memory, model %h", label, handle, i / 8,
                           seen[64*(i/8)+:64], expected[64*(i/8)+:64]));
        break;
      end
    end
    foreach (words[i]) begin
      if (mem_read64(words[i]) != model.rd64(words[i])) begin
        tb_error($sformatf("%s: word %h is %h in memory, model %h", label, words[i],
                           mem_read64(words[i]), model.rd64(words[i])));
      end
    end
  endfunction

  // A structure of the kind on tile 1 with one write of its next operation armed to fail. The
  // operation comes back in failing, and words lists the memory words it touches.
  function automatic void fm_prepare(fm_kind_e kind, int tile, int core, output aln_gaddr_t handle,
                                     output aln_cmd_rec failing, output aln_gaddr_t words[$]);
    aln_gaddr_t node;
    words.delete();
    unique case (kind)
      FM_ATOMIC: begin
        aln_gaddr_t older;
        older = make_line(1);
        node = make_line(1, 64'h5eed);
        handle = make_line(1, 64'(older));
        g_write_err[line_of(node)] = 1'b1;
        failing = cmd(tile, core, OP_STACK_PUSH, handle, 64'(node));
        words.push_back(node);
        words.push_back(older);
      end
      FM_RING: begin
        aln_ring_desc_t desc;
        handle = make_ring(1, 2, 1'b0, 8, 0);
        desc = aln_ring_desc_t'(model.rd_line(handle));
        g_write_err[line_of(desc.ring_base)] = 1'b1;
        failing = cmd(tile, core, OP_ENQ_PTR, handle, 64'h0bad_51a7);
        for (int i = 0; i < 4; i++) words.push_back(desc.ring_base + aln_gaddr_t'(8 * i));
      end
      FM_LIST: begin
        aln_gaddr_t first;
        handle = make_list(1, 1'b0, 8, 0);
        first = make_node(1);
        node = make_node(1);
        // The first node goes in through the model alone, as an ENQ_PTR onto an empty list
        // writes nothing, so that the next one must write the first node's link word
        model.wr64(handle + 8, 64'(first));
        model.wr64(handle + 16, 64'(first));
        model.wr64(handle + 24, {32'd1, 32'd0});
        for (int w = 1; w < 4; w++) begin
          mem_write64(handle + aln_gaddr_t'(8 * w), model.rd64(handle + aln_gaddr_t'(8 * w)));
        end
        g_write_err[line_of(first)] = 1'b1;
        failing = cmd(tile, core, OP_ENQ_PTR, handle, 64'(node));
        words.push_back(first);
        words.push_back(node);
      end
      default: begin
        aln_pool_desc_t desc;
        handle = make_pool(1, 4, 1, 64);
        desc = aln_pool_desc_t'(model.rd_line(handle));
        g_write_err[line_of(desc.base)] = 1'b1;
        failing = cmd(tile, core, OP_POOL_PUSH, handle, 64'(gaddr(1, 64'h7400_0000)));
        for (int i = 0; i < 4; i++) words.push_back(desc.base + aln_gaddr_t'(8 * i));
      end
    endcase
  endfunction

  // Software rewrites the line after the invalidate, and the next operation must find the new
  // line and complete OK
  task automatic fm_rewrite(fm_kind_e kind, aln_gaddr_t handle, string label);
    aln_line_t line;
    aln_cmd_rec rec;
    aln_gaddr_t node;
    line = model.rd_line(handle);
    unique case (kind)
      FM_ATOMIC: begin
        node = make_line(1, 64'h0);
        line[63:0] = 64'(node);
        poke_line(handle, line);
        rec = cmd(0, 6, OP_STACK_POP, handle);
      end
      FM_RING: begin
        aln_ring_desc_t desc;
        desc = aln_ring_desc_t'(line);
        desc.head = 32'd9;
        desc.tail = 32'd10;
        desc.pending = '0;
        desc.engine_word = '0;
        poke64(model.slot_addr(desc, 32'd9), 64'h0f1e_2d3c);
        poke_line(handle, aln_line_t'(desc));
        rec = cmd(0, 6, OP_DEQ_PTR, handle);
      end
      FM_LIST: begin
        node = make_node(1);
        line[127:64] = 64'(node);
        line[128+:64] = 64'(node);
        line[192+:64] = {32'd1, 32'd0};
        poke_line(handle, line);
        rec = cmd(0, 6, OP_DEQ_PTR, handle);
      end
      default: begin
        aln_pool_desc_t desc;
        desc = aln_pool_desc_t'(line);
        desc.top = 32'd3;
        for (int i = 0; i < 3; i++) begin
          poke64(desc.base + aln_gaddr_t'(8 * i), 64'(gaddr(1, 64'h7500_0000 + 64'(64 * i))));
        end
        model.track_pool(handle);
        poke_line(handle, aln_line_t'(desc));
        rec = cmd(0, 6, OP_POOL_POP, handle);
      end
    endcase
    model.adopt_handle(handle);
    run_sync(rec);
    expect_status(rec, ST_OK, {label, " on the rewritten line"});
    run_sync(cmd(1, 6, OP_DESC_FLUSH, handle));
  endtask

  // One failing write with a DESC_FLUSH and a DESC_INVALIDATE of its handle. In pattern 0 one
  // core launches all three in that order, so both find the handle faulted. In pattern 1 they
  // come from three cores, in an order that admission chooses, and a last invalidate drops the
  // line. Pattern 2 is pattern 1 with the invalidate launched first. With held set the home
  // answers no write until 300 cycles after the last launch, so the failing write is still out
  // when the other two are admitted. Only tile 0 launches then, because a completion entry
  // written to a held memory would raise its interrupt late.
  task automatic fm_case(fm_kind_e kind, int pattern, int gap, bit held);
    aln_gaddr_t handle;
    aln_gaddr_t words[$];
    aln_cmd_rec failing;
    aln_cmd_rec flush;
    aln_cmd_rec drop;
    aln_cmd_rec last;
    longint unsigned answered;
    string label;
    label = $sformatf("fault_maint %s pattern %0d gap %0d%s", kind.name(), pattern, gap,
                      held ? " held" : "");
    fm_prepare(kind, 0, 1, handle, failing, words);
    if (pattern == 0) begin
      flush = cmd(0, 1, OP_DESC_FLUSH, handle);
      drop = cmd(0, 1, OP_DESC_INVALIDATE, handle);
    end else begin
      flush = cmd(held ? 0 : 1, 2, OP_DESC_FLUSH, handle);
      drop = cmd(0, 3, OP_DESC_INVALIDATE, handle);
    end
    g_bresp_hold[1] = held;
    if (pattern == 2) begin
      launch_async(drop);
      cycles(gap);
    end
    launch_async(failing);
    cycles(gap);
    launch_async(flush);
    if (pattern != 2) begin
      cycles(gap);
      launch_async(drop);
    end
    if (held) cycles(300);
    answered = g_cycle;
    g_bresp_hold[1] = 1'b0;
    wait_all_done();

    expect_status(failing, ST_MEM_ERROR, {label, " failing write"});
    if (pattern == 0) begin
      expect_status(flush, ST_MEM_ERROR, {label, " flush behind the failing write"});
      expect_status(drop, ST_MEM_ERROR, {label, " invalidate behind the failing write"});
    end else begin
      last = cmd(1, 4, OP_DESC_INVALIDATE, handle);
      run_sync(last);
    end

    // One that found the handle faulted must have waited for the failing write
    if (held && flush.status == ST_MEM_ERROR && flush.complete_time < answered) begin
      tb_error($sformatf("%s: flush done at %0d, the failing write answered at %0d", label,
                         flush.complete_time, answered));
    end
    if (held && drop.status == ST_MEM_ERROR && drop.complete_time < answered) begin
      tb_error($sformatf("%s: invalidate done at %0d, the failing write answered at %0d", label,
                         drop.complete_time, answered));
    end
    g_write_err.delete();
    void'(board.check_all(label));

    // The line written back keeps the failing operation's change, and its words are as decided
    fm_compare(label, handle, words);
    fm_rewrite(kind, handle, label);
    void'(board.check_all(label));
    void'(model.compare_memory(label));
  endtask

  task automatic test_fault_maint();
    fm_kind_e kinds[4] = '{FM_ATOMIC, FM_RING, FM_LIST, FM_POOL};
    int gaps[3] = '{0, 3, 12};
    foreach (kinds[k]) begin
      for (int pattern = 0; pattern < 3; pattern++) begin
        foreach (gaps[g]) fm_case(kinds[k], pattern, gaps[g], 1'b0);
        fm_case(kinds[k], pattern, 2, 1'b1);
      end
    end
    board.records.delete();
  endtask

  // A stack push whose node write fails, followed within a few cycles by FETCH_ADD, CAS, another
  // push, FETCH_ADD and a pop on the same line from the same core. Each later atomic is decided
  // behind the failing write, or after the handle shows as faulted, so it completes MEM_ERROR
  // with zero result words. Those decided before the fault showed keep their changes, in launch
  // order, so the line that DESC_INVALIDATE writes back holds the failing push followed by some
  // first k of them. With held set the home answers no write until 200 cycles after the last
  // launch, which keeps the failing write out while the later atomics arrive.
  task automatic fa_case(int gap, bit held, bit spread);
    aln_gaddr_t stack;
    aln_gaddr_t older;
    aln_gaddr_t failed_node;
    aln_gaddr_t next_node;
    aln_gaddr_t words[$];
    aln_cmd_rec recs[$];
    aln_cmd_rec drop;
    aln_line_t candidates[$];
    logic [63:0] candidate_words[$][$];
    int mark;
    int matched;
    string label;
    label = $sformatf("fault_atomic gap %0d%s%s", gap, held ? " held" : "",
                      spread ? " spread" : "");

    older = make_line(1, 64'h0);
    failed_node = make_line(1, 64'h0);
    next_node = make_line(1, 64'h0);
    stack = make_line(1, 64'(older));
    poke64(stack + 16, 64'd100);
    poke64(stack + 24, 64'd77);
    words = '{older, failed_node, next_node};
    g_write_err[line_of(failed_node)] = 1'b1;
    recs.push_back(cmd(0, 2, OP_STACK_PUSH, stack, 64'(failed_node)));
    recs.push_back(cmd(0, 2, OP_FETCH_ADD, stack, 64'd5, 64'd2));
    recs.push_back(cmd(0, 2, OP_CAS, stack, 64'd77, 64'd99, 64'd3));
    recs.push_back(cmd(0, 2, OP_STACK_PUSH, stack, 64'(next_node)));
    recs.push_back(cmd(0, 2, OP_FETCH_ADD, stack, 64'd1000, 64'd2));
    recs.push_back(cmd(0, 2, OP_STACK_POP, stack));

    // Line and words after the failing push and each first k of the later atomics
    mark = model.undo_mark();
    foreach (recs[i]) begin
      aln_status_e status;
      logic [63:0] result0;
      logic [63:0] result1;
      bit check_results;
      logic [63:0] values[$];
      model.decide_unfaulted = i > 0;
      void'(model.first_phase(recs[i], 1'b0, 1'b0, status, result0, result1, check_results));
      model.decide_unfaulted = 1'b0;
      candidates.push_back(model.rd_line(stack));
      foreach (words[w]) values.push_back(model.rd64(words[w]));
      candidate_words.push_back(values);
    end
    model.undo_to(mark);

    g_bresp_hold[1] = held;
    foreach (recs[i]) begin
      if (i > 0) cycles(spread ? $urandom_range(gap) : gap);
      launch_async(recs[i]);
    end
    if (held) cycles(200);
    g_bresp_hold[1] = 1'b0;
    wait_all_done();
    drop = cmd(1, 3, OP_DESC_INVALIDATE, stack);
    run_sync(drop);
    g_write_err.delete();

    expect_status(recs[0], ST_MEM_ERROR, {label, " failing push"});
    for (int i = 1; i < recs.size(); i++) begin
      expect_status(recs[i], ST_MEM_ERROR, {label, " atomic behind the failing push"});
      if (recs[i].result0 != 0 || recs[i].result1 != 0) begin
        tb_error($sformatf("%s: %s gave results %h %h, expected zero", label, recs[i].describe(),
                           recs[i].result0, recs[i].result1));
      end
    end
    expect_status(drop, ST_MEM_ERROR, {label, " invalidate of the faulted stack"});

    // The earliest candidate that memory matches. Any prefix is allowed, because an atomic decided
    // while the failing write is out keeps its change, and one decided on the faulted line makes
    // none, and the specification (Errors) leaves open when the later atomics are decided.
    matched = -1;
    foreach (candidates[k]) begin
      bit same;
      same = mem_line(stack) == candidates[k];
      foreach (words[w]) same &= mem_read64(words[w]) == candidate_words[k][w];
      if (same && matched < 0) matched = k;
    end
    if (matched < 0) begin
      $display("  %s: memory, then the line after the failing push and k later atomics", label);
      $display("    memory: %h", mem_line(stack));
      foreach (candidates[k]) $display("    k=%0d:  %h", k, candidates[k]);
      foreach (words[w]) begin
        $display("    word %h: memory %h, k=0 %h, k=%0d %h", words[w], mem_read64(words[w]),
                 candidate_words[0][w], candidates.size() - 1,
                 candidate_words[candidates.size() - 1][w]);
      end
      tb_error($sformatf("%s: the written-back stack matches no prefix of the later atomics",
                         label));
    end
    void'(board.check_all(label));

    // From memory on, the stack works again
    model.adopt_handle(stack);
    foreach (words[w]) model.wr64(words[w], mem_read64(words[w]));
    for (int i = 0; i < 3; i++) run_sync(cmd(1, 5, OP_STACK_POP, stack));
    run_sync(cmd(1, 5, OP_FETCH_ADD, stack, 64'd1, 64'd2));
    run_sync(cmd(1, 5, OP_DESC_FLUSH, stack));
    void'(board.check_all(label));
    void'(model.compare_memory(label));
  endtask

  task automatic test_fault_atomic();
    int gaps[5] = '{0, 1, 2, 4, 8};
    foreach (gaps[i]) fa_case(gaps[i], 1'b1, 1'b0);
    foreach (gaps[i]) fa_case(gaps[i], 1'b0, 1'b0);
    for (int i = 0; i < 6; i++) fa_case(6, 1'b0, 1'b1);
    board.records.delete();
  endtask
