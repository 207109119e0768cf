// Random traffic over every command, included in aln_tests_pkg. Per handle the scoreboard may
// order the commands of different cores freely, but keeps each core's launch order, puts a command
// launched after another completed behind it, publishes enqueues in admission order and lets
// results leave in any order. A failing write faults the handle until DESC_INVALIDATE.

  // Structures of each home tile
  aln_gaddr_t ra_counter[int];
  aln_gaddr_t ra_sem[int];
  aln_gaddr_t ra_stack[int];
  aln_gaddr_t ra_list[int];
  aln_gaddr_t ra_ptr_ring[int];
  aln_gaddr_t ra_pay_ring[int];
  aln_gaddr_t ra_pool[int];
  aln_gaddr_t ra_handles[int][$];
  // List queues of the queue manager join the mix with +lists
  bit ra_lists;
  aln_gaddr_t ra_pay_list[int];
  aln_gaddr_t ra_node_list[int];
  aln_gaddr_t ra_node_free[int][$];
  aln_gaddr_t ra_stack_free[int][$];
  aln_gaddr_t ra_list_free[int][$];
  // Every node or buffer of a linked structure by handle, with the link word it started with
  bit ra_members[aln_gaddr_t][aln_gaddr_t];
  logic [63:0] ra_first_link[aln_gaddr_t];
  logic [63:0] ra_last_word[aln_gaddr_t];

  // Graph copy destinations, not in the model: pool handle and its buffers
  aln_gaddr_t ra_copy_pool[int];
  bit ra_copy_buffers[int][aln_gaddr_t];
  bit ra_copy_used[aln_gaddr_t];
  localparam int unsigned RaCopyBuffers = 48;
  localparam int unsigned RaCopyBufferBytes = 2048;

  // Graphs of each home: 0 is copied and maintained clean, 1 is maintained with dirty lines
  typedef struct {
    aln_gaddr_t root;
    aln_gaddr_t types;
    aln_gaddr_t low;
    aln_gaddr_t high;
    int objects;
    int bytes;
    int line_commands;
    bit lines[aln_gaddr_t];
  } ra_graph_t;

  ra_graph_t ra_graph[int][2];
  semaphore ra_graph_lock[int];

  // Core state: a range command in flight, and its private regions by home
  bit ra_range_busy[int];
  aln_gaddr_t ra_region[int];

  // Commands picked but not finished, in total and by the tiles they involve
  int ra_live;
  int ra_involving[int];
  int ra_blocked = -1;
  int ra_seq;

  // Reach: commands by class, sync or async, outcome and payload length, by core, and the
  // errors injected
  int ra_issued[string];
  int ra_async[string];
  int ra_outcomes[string][aln_status_e];
  int ra_lengths[string][int];
  int ra_core_ops[int];
  int ra_injected[string];
  bit ra_reset_seen;

  // Commands of the test in flight by id. A command open longer than ra_stall_cycles ends the
  // run, with every open command listed.
  aln_cmd_rec ra_watch[int];
  bit ra_watching;
  int ra_stall_cycles = 40000;
  // Rounds with errors on shared structures leave out DESC_INVALIDATE, whose place among
  // failing operations would leave the end state open, and DESC_FLUSH, whose outcome on a
  // faulted handle is tested on its own
  bit ra_error_round;

  function automatic int ra_key(int tile, int core);
    return tile * CoreSlots + core;
  endfunction

  function automatic bit ra_on_list(aln_gaddr_t handle);
    foreach (ra_pay_list[home]) if (ra_pay_list[home] == handle) return 1'b1;
    foreach (ra_node_list[home]) if (ra_node_list[home] == handle) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string ra_class(aln_cmd_rec rec);
    if (rec.opcode inside {OP_ENQ, OP_DEQ, OP_ENQ_PTR, OP_DEQ_PTR}) begin
      return {rec.opcode.name(), ra_on_list(rec.handle) ? " list" : " ring"};
    end
    if (rec.opcode == OP_GRAPH_COPY && rec.operand2[0]) return "OP_GRAPH_COPY flushing";
    if (rec.opcode inside {OP_FETCH_ADD, OP_CAS, OP_SEM_WAIT, OP_SEM_POST, OP_STACK_PUSH,
                           OP_STACK_POP, OP_LIST_ENQ, OP_LIST_DEQ, OP_POOL_POP, OP_POOL_PUSH,
                           OP_GRAPH_COPY, OP_GRAPH_WRITEBACK, OP_GRAPH_INVALIDATE,
                           OP_RANGE_WRITEBACK, OP_RANGE_INVALIDATE, OP_DESC_FLUSH,
                           OP_DESC_INVALIDATE, OP_FLUSH_ALL}) begin
      return rec.opcode.name();
    end
    return "unknown opcode";
  endfunction

  // One command issued under a class name, counted once it has completed or been refused
  function automatic void ra_count(string name, aln_cmd_rec rec);
    ra_issued[name]++;
    if (rec.async) ra_async[name]++;
    if (rec.opcode inside {OP_ENQ, OP_DEQ}) ra_lengths[name][rec.length] = 1;
    if (rec.done) ra_outcomes[name][rec.status]++;
  endfunction

  task automatic ra_watch_stalls();
    aln_cmd_rec open[$];
    while (ra_watching) begin
      cycles(256);
      open.delete();
      // A launch refused with SLVERR is never launched and leaves after the bound. A launch
      // that hangs is left to the bench's watchdog.
      foreach (ra_watch[id]) begin
        if (ra_watch[id].done) continue;
        if (!ra_watch[id].launched
            && g_cycle - ra_watch[id].launch_time > longint'(ra_stall_cycles)) continue;
        open.push_back(ra_watch[id]);
      end
      ra_watch.delete();
      foreach (open[i]) ra_watch[open[i].id] = open[i];
      foreach (open[i]) begin
        if (open[i].launched && g_cycle - open[i].launch_time > longint'(ra_stall_cycles)) begin
          aln_cmd_rec stuck;
          stuck = open[i];
          open.sort() with (item.launch_time);
          foreach (open[k]) begin
            $display("  open since %0d: %s", open[k].launch_time, open[k].describe());
          end
          tb_error($sformatf("random_all seed %0d: %s launched at cycle %0d still open at %0d",
                             g_seed, stuck.describe(), stuck.launch_time, g_cycle));
          $fatal(1, "random_all: a command made no progress in %0d cycles", ra_stall_cycles);
        end
      end
    end
  endtask

  task automatic ra_watched(aln_cmd_rec rec);
    rec.launch_time = g_cycle;
    ra_watch[rec.id] = rec;
  endtask

  function automatic void ra_set_watermarks(aln_gaddr_t handle, bit ring, int low, int high,
                                            int queue_high, int core);
    aln_line_t line;
    line = model.rd_line(handle);
    if (ring) begin
      aln_ring_desc_t desc;
      desc = aln_ring_desc_t'(line);
      desc.pool_low = 16'(low);
      desc.pool_high = 16'(high);
      desc.queue_high = 16'(queue_high);
      desc.event_core = 4'(core);
      line = aln_line_t'(desc);
    end else begin
      aln_pool_desc_t desc;
      desc = aln_pool_desc_t'(line);
      desc.pool_low = 16'(low);
      desc.pool_high = 16'(high);
      desc.event_core = 4'(core);
      line = aln_line_t'(desc);
    end
    poke_line(handle, line);
  endfunction

  // Type table of three types and a random graph of objects on one tile, with cycles and shared
  // children. Objects straddle lines so that a line can hold parts of two objects.
  function automatic void ra_make_graph(int tile, int count, output ra_graph_t graph);
    int sizes[3] = '{16, 40, 88};
    logic [63:0] maps[3] = '{64'b10, 64'b11010, 64'b1001_0110};
    aln_gaddr_t objects[$];
    aln_gaddr_t block;
    aln_gaddr_t work[$];
    bit seen[aln_gaddr_t];
    int offset;
    graph.types = alloc(tile, 3 * TypeEntryBytes, 128);
    for (int k = 0; k < 3; k++) begin
      aln_gaddr_t entry;
      entry = graph.types + aln_gaddr_t'(k * TypeEntryBytes);
      for (int w = 0; w < 16; w++) mem_write64(entry + aln_gaddr_t'(8 * w), '0);
      mem_write64(entry, 64'(sizes[k]));
      mem_write64(entry + 64, maps[k]);
    end
    block = alloc(tile, count * 96 + 64, 64);
    offset = 8;
    for (int i = 0; i < count; i++) begin
      int kind;
      kind = (i == 0) ? 2 : $urandom_range(2);
      objects.push_back(block + aln_gaddr_t'(offset));
      mem_write64(objects[i], 64'(kind));
      for (int w = 1; w < sizes[kind] / 8; w++) begin
        mem_write64(objects[i] + aln_gaddr_t'(8 * w), {$urandom, $urandom});
      end
      offset += sizes[kind] + 8 * $urandom_range(1);
    end
    graph.low = block;
    graph.high = block + aln_gaddr_t'(offset + 64);

    // Pointers: a spanning chain keeps every object reachable, the rest are random or null
    foreach (objects[i]) begin
      logic [63:0] type_word;
      logic [63:0] map;
      int kind;
      bit first;
      type_word = mem_read64(objects[i]);
      kind = int'(type_word[15:0]);
      map = maps[kind];
      first = 1'b1;
      for (int w = 1; w < sizes[kind] / 8; w++) begin
        logic [63:0] target;
        if (!map[w]) continue;
        if (first && i + 1 < count) target = 64'(objects[i + 1]);
        else if ($urandom_range(3) == 0) target = 64'h0;
        else target = 64'(objects[$urandom_range(count - 1)]);
        first = 1'b0;
        mem_write64(objects[i] + aln_gaddr_t'(8 * w), target);
      end
    end

    // Reachable objects, their bytes and their line commands
    graph.root = objects[0];
    graph.objects = 0;
    graph.bytes = 0;
    graph.line_commands = 0;
    work.push_back(graph.root);
    seen[graph.root] = 1'b1;
    while (work.size() > 0) begin
      aln_gaddr_t object;
      logic [63:0] type_word;
      int kind;
      object = work.pop_front();
      type_word = mem_read64(object);
      kind = int'(type_word[15:0]);
      graph.objects++;
      graph.bytes += sizes[kind];
      graph.line_commands += int'(line_of(object + aln_gaddr_t'(sizes[kind] - 1))
                                  - line_of(object)) + 1;
      add_lines(graph.lines, object, sizes[kind]);
      for (int w = 1; w < sizes[kind] / 8; w++) begin
        logic [63:0] target;
        if (!maps[kind][w]) continue;
        target = mem_read64(object + aln_gaddr_t'(8 * w));
        if (target != 0 && !seen.exists(target[47:0])) begin
          seen[target[47:0]] = 1'b1;
          work.push_back(target[47:0]);
        end
      end
    end
  endfunction

  // Destination pool of graph copies, kept out of the model because GRAPH_RECV pops it
  function automatic aln_gaddr_t ra_make_copy_pool(int tile);
    aln_pool_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_POOL;
    desc.buffer_bytes = LengthWidth'(RaCopyBufferBytes);
    desc.base = alloc(tile, 8 * RaCopyBuffers);
    desc.capacity = 32'(RaCopyBuffers);
    desc.top = 32'(RaCopyBuffers);
    desc.pool_high = 16'hffff;
    for (int i = 0; i < RaCopyBuffers; i++) begin
      aln_gaddr_t buffer;
      buffer = alloc(tile, RaCopyBufferBytes);
      mem_write64(desc.base + aln_gaddr_t'(8 * i), 64'(buffer));
      ra_copy_buffers[tile][buffer] = 1'b1;
    end
    for (int w = 0; w < WordsPerLine; w++) begin
      mem_write64(handle + aln_gaddr_t'(8 * w), aln_line_t'(desc) >> (64 * w));
    end
    return handle;
  endfunction

  task automatic ra_build(int home);
    ra_counter[home] = make_line(home, {$urandom, $urandom}, 64'd1000);
    ra_sem[home] = make_line(home, 64'd2, 64'd4);
    ra_stack[home] = make_line(home);
    ra_list[home] = make_line(home);
    for (int i = 0; i < 12; i++) begin
      ra_stack_free[home].push_back(make_line(home, 64'hdead));
      ra_list_free[home].push_back(make_line(home, 64'hbeef));
    end
    ra_ptr_ring[home] = make_ring(home, 4, 1'b0, 8, 0, 4);
    ra_pay_ring[home] = make_ring(home, 3, 1'b1, 2048, 8, 4);
    ra_pool[home] = make_pool(home, 8, 4, 128, 4);
    ra_set_watermarks(ra_pay_ring[home], 1'b1, 3, 7, 4, $urandom_range(LocalCores - 1));
    ra_set_watermarks(ra_pool[home], 1'b0, 2, 6, 0, $urandom_range(LocalCores - 1));
    for (int i = 0; i < 12; i++) begin
      ra_members[ra_stack[home]][ra_stack_free[home][i]] = 1'b1;
      ra_members[ra_list[home]][ra_list_free[home][i]] = 1'b1;
    end
    ra_handles[home] = '{ra_counter[home], ra_sem[home], ra_stack[home], ra_list[home],
                         ra_ptr_ring[home], ra_pay_ring[home], ra_pool[home]};
    if (ra_lists) begin
      ra_pay_list[home] = make_list(home, 1'b1, 2048, 8, 0, 4);
      ra_node_list[home] = make_list(home, 1'b0, 8, 0, 8, 4);
      for (int i = 0; i < 12; i++) ra_node_free[home].push_back(make_node(home));
      for (int i = 0; i < 12; i++) ra_members[ra_node_list[home]][ra_node_free[home][i]] = 1'b1;
      begin
        bit values[logic [63:0]];
        values = model.pool_values[ra_pay_list[home]];
        foreach (values[value]) if (value != 0) ra_members[ra_pay_list[home]][value[47:0]] = 1'b1;
      end
      ra_handles[home].push_back(ra_pay_list[home]);
      ra_handles[home].push_back(ra_node_list[home]);
    end
    ra_copy_pool[home] = ra_make_copy_pool(home);
    ra_make_graph(home, 12, ra_graph[home][0]);
    ra_make_graph(home, 8, ra_graph[home][1]);
    ra_graph_lock[home] = new(1);
  endtask

  // Errors that stay for a round on shared structures: a ring slot line, a pool array line and
  // a payload buffer
  task automatic ra_round_errors(int home);
    aln_ring_desc_t desc;
    aln_pool_desc_t pool;
    if (!ra_error_round) return;
    desc = aln_ring_desc_t'(model.rd_line(ra_ptr_ring[home]));
    unique case ($urandom_range(3))
      0: begin
        g_read_err[line_of(desc.ring_base) + aln_gaddr_t'($urandom_range(1))] = 1'b1;
        ra_injected["read error on a ring slot line"]++;
      end
      1: begin
        g_write_err[line_of(desc.ring_base) + aln_gaddr_t'($urandom_range(1))] = 1'b1;
        ra_injected["write error on a ring slot line"]++;
      end
      default: ;
    endcase
    if ($urandom_range(2) == 0) begin
      pool = aln_pool_desc_t'(model.rd_line(ra_pool[home]));
      g_read_err[line_of(pool.base)] = 1'b1;
      ra_injected["read error on a pool array"]++;
    end
    if ($urandom_range(2) == 0) begin
      ra_injected["write error on a payload buffer"]++;
      desc = aln_ring_desc_t'(model.rd_line(ra_pay_ring[home]));
      g_write_err[line_of(aln_gaddr_t'(model.rd64(desc.pool_base
                                                 + aln_gaddr_t'(8 * $urandom_range(7)))))
                  + aln_gaddr_t'($urandom_range(3))] = 1'b1;
    end
  endtask

  // Launch a command that the scoreboard does not score, sync or async, and wait for it
  task automatic ra_run_side(aln_cmd_rec rec, bit async);
    logic [1:0] resp;
    int tag;
    ra_watched(rec);
    if (!async) begin
      run_direct(rec);
      return;
    end
    rec.async = 1'b1;
    tag = drivers[rec.tile].free_tag(rec.core);
    while (tag < 0) begin
      cycles(1);
      tag = drivers[rec.tile].free_tag(rec.core);
    end
    drivers[rec.tile].tag_busy[rec.core][tag] = 1'b1;
    rec.tag = tag;
    drivers[rec.tile].launch(rec, resp);
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
      return;
    end
    while (!rec.done) cycles(4);
  endtask

  // Scored command, sync or async, waited for
  task automatic ra_run(aln_cmd_rec rec, bit async);
    ra_watched(rec);
    if (!async) begin
      run_sync(rec);
      return;
    end
    launch_async(rec);
    if (!rec.launched) return;
    while (!rec.done) cycles(4);
  endtask

  // Every line command to tile's L2 of op for each of lines, accepted after the launch and
  // acknowledged before the completion was seen
  function automatic void ra_check_l2(string label, aln_cmd_rec rec, int first_id, int tile,
                                      aln_l2_op_e op, bit lines[aln_gaddr_t]);
    bit found[aln_gaddr_t];
    foreach (l2_log[id]) begin
      if (id < first_id) continue;
      if (l2_log[id].tile != tile || !lines.exists(l2_log[id].line)) continue;
      if (l2_log[id].op != op && l2_log[id].op != L2_WB_INV) continue;
      if (l2_log[id].done && l2_log[id].acked <= rec.complete_time) found[l2_log[id].line] = 1'b1;
    end
    foreach (lines[line]) begin
      if (!found.exists(line)) begin
        tb_error($sformatf("%s: %s sent no acknowledged %s for line %h", label, rec.describe(),
                           op.name(), line << LineOffsetWidth));
      end
    end
  endfunction

  // GRAPH_COPY of graph 0, or a flushing copy of graph 1 with every line dirty in the L2,
  // whose dirty data equals memory so that the copy is the same either way. The memory model
  // fails a read of a dirty line, so every line must be written back before the walk reads it.
  task automatic ra_graph_copy(int tile, int core, int home, int which, bit flush, bit async);
    aln_cmd_rec rec;
    int destination;
    string label;
    do destination = $urandom_range(g_num_tiles - 1); while (destination == ra_blocked);
    if (which == 1) begin
      ra_graph_lock[home].get(1);
      foreach (ra_graph[home][1].lines[line]) g_l2_dirty[line] = mem_line(line << LineOffsetWidth);
    end
    rec = cmd(tile, core, OP_GRAPH_COPY, ra_graph[home][which].root,
              64'(ra_copy_pool[destination]), 64'(ra_graph[home][which].types), 64'(flush));
    label = $sformatf("random_all copy of graph %0d.%0d to %0d", home, which, destination);
    ra_involving[destination]++;
    ra_run_side(rec, async);
    ra_count(ra_class(rec), rec);
    ra_involving[destination]--;
    if (which == 1) begin
      foreach (ra_graph[home][1].lines[line]) begin
        if (g_l2_dirty.exists(line)) begin
          tb_error($sformatf("%s: source line %h still dirty after the copy", label,
                             line << LineOffsetWidth));
          g_l2_dirty.delete(line);
        end
      end
      ra_graph_lock[home].put(1);
    end
    if (!rec.done) return;
    expect_status(rec, ST_OK, label);
    if (rec.status != ST_OK) return;
    if (!ra_copy_buffers[destination].exists(rec.result0[47:0])) begin
      tb_error($sformatf("%s: output %h is not a buffer of the destination pool", label,
                         rec.result0));
      return;
    end
    if (ra_copy_used.exists(rec.result0[47:0])) begin
      tb_error($sformatf("%s: output buffer %h handed out twice", label, rec.result0));
    end
    ra_copy_used[rec.result0[47:0]] = 1'b1;
    if (rec.result1 != 64'(ra_graph[home][which].bytes)) begin
      tb_error($sformatf("%s: %0d bytes used, the graph has %0d", label, rec.result1,
                         ra_graph[home][which].bytes));
    end
    check_graph(ra_graph[home][which].root, rec.result0[47:0], int'(rec.result1),
                ra_graph[home][which].types, ra_graph[home][which].low,
                ra_graph[home][which].high);
  endtask

  // GRAPH_WRITEBACK or GRAPH_INVALIDATE of graph 0
  task automatic ra_graph_maint(int tile, int core, int home, aln_opcode_e opcode, bit async);
    aln_cmd_rec rec;
    aln_l2_op_e op;
    int first_id;
    string label;
    op = (opcode == OP_GRAPH_WRITEBACK) ? L2_WRITEBACK : L2_INVALIDATE;
    label = $sformatf("random_all %s of graph %0d.0", opcode.name(), home);
    first_id = l2_next;
    rec = cmd(tile, core, opcode, ra_graph[home][0].root, '0, 64'(ra_graph[home][0].types));
    ra_run_side(rec, async);
    ra_count(ra_class(rec), rec);
    if (!rec.done) return;
    expect_status(rec, ST_OK, label);
    if (rec.status != ST_OK) return;
    if (rec.result0 != 64'(ra_graph[home][0].line_commands)) begin
      tb_error($sformatf("%s: result 0 is %0d, expected %0d", label, rec.result0,
                         ra_graph[home][0].line_commands));
    end
    ra_check_l2(label, rec, first_id, home, op, ra_graph[home][0].lines);
  endtask

  // A range of the core's own region on the home, with one line either side also dirty
  task automatic ra_range(int tile, int core, int home, aln_opcode_e opcode, bit async);
    int sizes[8] = '{0, 1, 8, 63, 64, 200, 1000, 3000};
    aln_cmd_rec rec;
    aln_l2_op_e op;
    aln_gaddr_t region;
    aln_gaddr_t start;
    longint unsigned bytes;
    bit lines[aln_gaddr_t];
    bit held[aln_gaddr_t];
    logic [LineBits-1:0] dirty[aln_gaddr_t];
    logic [LineBits-1:0] old[aln_gaddr_t];
    int first_id;
    string label;
    if (!ra_region.exists(ra_key(tile, core) * 128 + home)) begin
      ra_region[ra_key(tile, core) * 128 + home] = alloc(home, 4096 + 128, 64) + 64;
    end
    region = ra_region[ra_key(tile, core) * 128 + home];
    bytes = longint'(sizes[$urandom_range(7)]);
    start = region + aln_gaddr_t'($urandom_range(4096 - int'(bytes)));
    op = (opcode == OP_RANGE_WRITEBACK) ? L2_WRITEBACK : L2_INVALIDATE;
    label = $sformatf("random_all %s %0d bytes", opcode.name(), bytes);
    add_lines(lines, start, bytes);
    for (aln_gaddr_t line = line_of(start) - 1;
         line <= line_of(start + aln_gaddr_t'(bytes == 0 ? 0 : bytes - 1)) + 1; line++) begin
      held[line] = 1'b1;
      dirty[line] = random_line();
      old[line] = mem_line(line << LineOffsetWidth);
      g_l2_dirty[line] = dirty[line];
    end
    first_id = l2_next;
    rec = cmd(tile, core, opcode, start, 64'(bytes));
    ra_run_side(rec, async);
    ra_count(ra_class(rec), rec);
    if (rec.done) begin
      expect_status(rec, ST_OK, label);
      ra_check_l2(label, rec, first_id, home, op, lines);
    end
    foreach (held[line]) begin
      logic [LineBits-1:0] want;
      bit still;
      still = !lines.exists(line);
      want = (lines.exists(line) && op == L2_WRITEBACK) ? dirty[line] : old[line];
      if (g_l2_dirty.exists(line) != still) begin
        tb_error($sformatf("%s: line %h %s dirty in the L2", label, line << LineOffsetWidth,
                           still ? "no longer" : "still"));
      end
      if (aln_line_t'(mem_line(line << LineOffsetWidth)) != aln_line_t'(want)) begin
        tb_error($sformatf("%s: line %h in memory is %s", label, line << LineOffsetWidth,
                           want == old[line] ? "changed" : "not written back"));
      end
      g_l2_dirty.delete(line);
    end
  endtask

  // Sync or async: forced while a variant has not been issued both ways, random after that. A
  // command that runs beside the core's next ones is async.
  bit ra_tried[string];

  function automatic bit ra_choose_async(string key, bit concurrent);
    if (concurrent) return 1'b1;
    if (!ra_tried.exists({key, " sync"})) return 1'b0;
    if (!ra_tried.exists({key, " async"})) return 1'b1;
    return 1'($urandom_range(1));
  endfunction

  function automatic int ra_wait_budget();
    return ($urandom_range(1) == 0) ? 0 : $urandom_range(150, 20);
  endfunction

  // One operation of a core on one home, with its follow-up where a core owns a buffer or node.
  // A core has one sync slot, so an operation that runs beside the core's next ones is async
  // throughout.
  task automatic ra_operation(int tile, int core, int home, bit concurrent, int forced = -1,
                              int forced_variant = 0);
    int lengths[7] = '{4, 5, 64, 100, 512, 1000, 2048};
    int weights[28] = '{5, 4, 3, 3, 3, 3, 3, 3, 6, 5, 5, 5, 3, 3, 3, 3, 2, 2, 1, 2, 2, 1, 1, 1,
                        4, 4, 3, 3};
    int total;
    int pick;
    int variant;
    string key;
    bit async;
    aln_cmd_rec rec;
    aln_gaddr_t node;
    aln_gaddr_t buffer;
    int length;
    if (!ra_lists) for (int i = 24; i < 28; i++) weights[i] = 0;
    total = 0;
    foreach (weights[i]) total += weights[i];
    if (forced >= 0) begin
      pick = forced;
    end else begin
      pick = $urandom_range(total - 1);
      foreach (weights[i]) begin
        if (pick < weights[i]) begin
          pick = i;
          break;
        end
        pick -= weights[i];
      end
    end
    // Variants of a pick, so that each class is issued both sync and async
    if (forced >= 0) begin
      variant = forced_variant;
    end else begin
      unique case (pick)
        16, 17, 19: variant = $urandom_range(1);
        23: variant = ra_tried.exists("23.2 sync") && ra_tried.exists("23.2 async")
                      ? $urandom_range(2) : 2;
        default: variant = 0;
      endcase
    end
    key = $sformatf("%0d.%0d", pick, variant);
    async = (forced >= 0) ? concurrent : ra_choose_async(key, concurrent);
    key = {key, async ? " async" : " sync"};
    unique case (pick)
      0: rec = cmd(tile, core, OP_FETCH_ADD, ra_counter[home], 64'($urandom_range(9, 1)),
                   64'($urandom_range(3)));
      1: begin
        int word;
        word = $urandom_range(3);
        rec = cmd(tile, core, OP_CAS, ra_counter[home],
                  ra_last_word.exists(ra_counter[home] + aln_gaddr_t'(8 * word))
                  && $urandom_range(3) != 0
                  ? ra_last_word[ra_counter[home] + aln_gaddr_t'(8 * word)] : 64'($urandom),
                  {$urandom, $urandom}, 64'(word));
      end
      2: rec = cmd(tile, core, OP_SEM_WAIT, ra_sem[home], '0, '0, '0, 0, ra_wait_budget());
      3: rec = cmd(tile, core, OP_SEM_POST, ra_sem[home]);
      4: begin
        if (ra_stack_free[home].size() == 0) return;
        ra_stack_free[home].shuffle();
        node = ra_stack_free[home].pop_front();
        rec = cmd(tile, core, OP_STACK_PUSH, ra_stack[home], 64'(node));
      end
      5: rec = cmd(tile, core, OP_STACK_POP, ra_stack[home], '0, '0, '0, 0, ra_wait_budget());
      6: begin
        if (ra_list_free[home].size() == 0) return;
        ra_list_free[home].shuffle();
        node = ra_list_free[home].pop_front();
        rec = cmd(tile, core, OP_LIST_ENQ, ra_list[home], 64'(node));
      end
      7: rec = cmd(tile, core, OP_LIST_DEQ, ra_list[home], '0, '0, '0, 0, ra_wait_budget());
      8: begin
        aln_gaddr_t source;
        length = lengths[$urandom_range(6)];
        source = alloc(tile, length + 64) + aln_gaddr_t'($urandom_range(31));
        poke_random(source, length);
        if ($urandom_range(9) == 0) begin
          g_read_err[line_of(source + aln_gaddr_t'($urandom_range(length - 1)))] = 1'b1;
          ra_injected["read error on an ENQ source"]++;
        end
        rec = cmd(tile, core, OP_ENQ, ra_pay_ring[home], 64'(source), '0, '0, length,
                  ra_wait_budget());
      end
      9: begin
        aln_gaddr_t destination;
        length = lengths[$urandom_range(6)];
        destination = alloc(tile, length + 64) + aln_gaddr_t'($urandom_range(31));
        poke_random(destination, length);
        if ($urandom_range(9) == 0) begin
          g_write_err[line_of(destination + aln_gaddr_t'($urandom_range(length - 1)))] = 1'b1;
          ra_injected["write error on a DEQ destination"]++;
        end
        rec = cmd(tile, core, OP_DEQ, ra_pay_ring[home], 64'(destination), '0, '0, length,
                  ra_wait_budget());
      end
      10: rec = cmd(tile, core, OP_ENQ_PTR, ra_ptr_ring[home],
                    64'(home * 64'h100_0000 + ra_key(tile, core) * 64'h1_0000 + ra_seq++),
                    '0, '0, 0, ra_wait_budget());
      11: rec = cmd(tile, core, OP_DEQ_PTR, ra_ptr_ring[home], '0, '0, '0, 0, ra_wait_budget());
      12: rec = cmd(tile, core, OP_POOL_POP, ra_pool[home], '0, '0, '0, 0, ra_wait_budget());
      13: rec = cmd(tile, core, OP_POOL_PUSH, ra_pool[home],
                    64'(gaddr(home, 64'h6000_0000 + 64'(ra_seq++) * 128)), '0, '0, 0,
                    ra_wait_budget());
      14: rec = cmd(tile, core, OP_POOL_POP, ra_pay_ring[home]);
      15: rec = cmd(tile, core, OP_DEQ_PTR, ra_pay_ring[home], '0, '0, '0, 0, ra_wait_budget());
      16, 18: begin
        ra_tried[key] = 1'b1;
        ra_graph_copy(tile, core, home, pick == 18, pick == 18 || variant == 1, async);
        return;
      end
      17: begin
        ra_tried[key] = 1'b1;
        ra_graph_maint(tile, core, home, variant ? OP_GRAPH_WRITEBACK : OP_GRAPH_INVALIDATE,
                       async);
        return;
      end
      19: begin
        if (ra_range_busy.exists(ra_key(tile, core)) && ra_range_busy[ra_key(tile, core)]) return;
        ra_range_busy[ra_key(tile, core)] = 1'b1;
        ra_tried[key] = 1'b1;
        ra_range(tile, core, home, variant ? OP_RANGE_WRITEBACK : OP_RANGE_INVALIDATE, async);
        ra_range_busy[ra_key(tile, core)] = 1'b0;
        return;
      end
      20: begin
        if (ra_error_round) return;
        rec = cmd(tile, core, OP_DESC_FLUSH,
                  ra_handles[home][$urandom_range(ra_handles[home].size() - 1)]);
      end
      21: begin
        if (ra_error_round) return;
        rec = cmd(tile, core, OP_DESC_INVALIDATE,
                  ra_handles[home][$urandom_range(ra_handles[home].size() - 1)]);
      end
      22: rec = cmd(tile, core, OP_FLUSH_ALL,
                    ra_handles[home][$urandom_range(ra_handles[home].size() - 1)]);
      24: begin
        aln_gaddr_t source;
        length = lengths[$urandom_range(6)];
        source = alloc(tile, length + 64) + aln_gaddr_t'($urandom_range(31));
        poke_random(source, length);
        if ($urandom_range(9) == 0) begin
          g_read_err[line_of(source + aln_gaddr_t'($urandom_range(length - 1)))] = 1'b1;
          ra_injected["read error on an ENQ source"]++;
        end
        rec = cmd(tile, core, OP_ENQ, ra_pay_list[home], 64'(source), '0, '0, length,
                  ra_wait_budget());
      end
      25: begin
        aln_gaddr_t destination;
        length = lengths[$urandom_range(6)];
        destination = alloc(tile, length + 64) + aln_gaddr_t'($urandom_range(31));
        poke_random(destination, length);
        rec = cmd(tile, core, OP_DEQ, ra_pay_list[home], 64'(destination), '0, '0, length,
                  ra_wait_budget());
      end
      26: begin
        if (ra_node_free[home].size() == 0) return;
        ra_node_free[home].shuffle();
        node = ra_node_free[home].pop_front();
        rec = cmd(tile, core, OP_ENQ_PTR, ra_node_list[home], 64'(node), '0, '0, 0,
                  ra_wait_budget());
      end
      27: rec = cmd(tile, core, OP_DEQ_PTR, ra_node_list[home], '0, '0, '0, 0, ra_wait_budget());
      default: begin
        unique case (variant)
          0: begin
            aln_gaddr_t source;
            length = $urandom_range(1) ? 2 : 3000;
            source = alloc(tile, length + 64);
            poke_random(source, length);
            rec = cmd(tile, core, OP_ENQ, ra_pay_ring[home], 64'(source), '0, '0, length);
          end
          1: rec = cmd(tile, core, OP_DEQ, ra_ptr_ring[home], 64'(alloc(tile, 64)), '0, '0, 8);
          default: rec = cmd(tile, core, aln_opcode_e'(6'h0e), ra_counter[home]);
        endcase
      end
    endcase
    ra_tried[key] = 1'b1;
    ra_run(rec, async);
    ra_count(pick == 14 ? "OP_POOL_POP of a queue buffer"
             : pick == 15 ? "OP_DEQ_PTR ring taking a buffer" : ra_class(rec), rec);
    if (!rec.done) return;

    // Follow-ups of the core that owns what it took
    unique case (pick)
      0, 1: begin
        aln_gaddr_t word;
        word = ra_counter[home] + aln_gaddr_t'(8 * (pick == 0 ? rec.operand1[2:0]
                                                            : rec.operand2[2:0]));
        if (rec.status == ST_OK && pick == 0) ra_last_word[word] = rec.result0 + rec.operand0;
        else if (rec.status == ST_OK) ra_last_word[word] = rec.operand1;
        else if (rec.status == ST_CAS_FAIL) ra_last_word[word] = rec.result0;
      end
      26: if (rec.status != ST_OK) ra_node_free[home].push_back(node);
      27: if (rec.status == ST_OK) ra_node_free[home].push_back(rec.result0[47:0]);
      4: if (rec.status != ST_OK) ra_stack_free[home].push_back(node);
      5: if (rec.status == ST_OK) ra_stack_free[home].push_back(rec.result0[47:0]);
      6: if (rec.status != ST_OK) ra_list_free[home].push_back(node);
      7: if (rec.status == ST_OK) ra_list_free[home].push_back(rec.result0[47:0]);
      14: begin
        // A popped buffer is published by pointer, or returned when the ring is full
        if (rec.status == ST_OK) begin
          aln_cmd_rec publish;
          buffer = rec.result0[47:0];
          length = lengths[$urandom_range(6)];
          publish = cmd(tile, core, OP_ENQ_PTR, ra_pay_ring[home],
                        (64'(length) << SlotLengthLsb) | 64'(buffer));
          ra_run(publish, concurrent);
          ra_count("OP_ENQ_PTR ring publishing a popped buffer", publish);
          if (publish.done && publish.status != ST_OK) begin
            aln_cmd_rec back;
            back = cmd(tile, core, OP_POOL_PUSH, ra_pay_ring[home], 64'(buffer));
            ra_run(back, concurrent);
            ra_count("OP_POOL_PUSH returning a buffer", back);
          end
        end
      end
      15: begin
        if (rec.status == ST_OK) begin
          aln_cmd_rec back;
          back = cmd(tile, core, OP_POOL_PUSH, ra_pay_ring[home], 64'(rec.result0[47:0]));
          ra_run(back, concurrent);
          ra_count("OP_POOL_PUSH returning a buffer", back);
        end
      end
      12: begin
        if (rec.status == ST_OK && $urandom_range(1) == 0) begin
          aln_cmd_rec back;
          back = cmd(tile, core, OP_POOL_PUSH, ra_pool[home], rec.result0);
          ra_run(back, concurrent);
          ra_count(ra_class(back), back);
        end
      end
      default: ;
    endcase
  endtask

  function automatic int ra_pick_home();
    int home;
    do home = $urandom_range(g_num_tiles - 1); while (home == ra_blocked);
    return home;
  endfunction

  int ra_cores_running;
  bit ra_reset_running;

  task automatic ra_wait_cores();
    while (ra_cores_running > 0 || ra_reset_running) cycles(8);
  endtask

  // Loop of one core. It runs as a method of an object of its own, because Verilator keeps one
  // set of locals for all concurrent calls of a task outside a class that contains a fork, and
  // every core would then run with the tile, core and loop count of the last one. The caller
  // counts the core in ra_cores_running before it forks the loop.
  class ra_core_loop;
    int tile;
    int core;

    function new(int tile, int core);
      this.tile = tile;
      this.core = core;
    endfunction

    task run(int operations);
      for (int i = 0; i < operations; i++) begin
        automatic int home;
        while (ra_blocked == tile) cycles(8);
        home = ra_pick_home();
        ra_core_ops[ra_key(tile, core)]++;
        ra_live++;
        ra_involving[tile]++;
        ra_involving[home]++;
        if ($urandom_range(2) == 0) begin
          // Leave it running and go on, as an async launch does
          fork
            begin
              ra_operation(tile, core, home, 1'b1);
              ra_involving[tile]--;
              ra_involving[home]--;
              ra_live--;
            end
          join_none
        end else begin
          ra_operation(tile, core, home, 1'b0);
          ra_involving[tile]--;
          ra_involving[home]--;
          ra_live--;
        end
        cycles($urandom_range(12));
      end
      ra_cores_running--;
    endtask
  endclass

  // One tile's engine reset alone while the others keep working among themselves
  task automatic ra_lone_reset(int which, string label);
    int waited;
    cycles($urandom_range(400, 100));
    ra_blocked = which;
    waited = 0;
    while (ra_involving[which] > 0 && waited < 200000) begin
      cycles(8);
      waited += 8;
    end
    if (ra_involving[which] > 0) begin
      tb_error($sformatf("%s: tile %0d never went quiet", label, which));
      ra_blocked = -1;
      ra_reset_running = 1'b0;
      return;
    end

    // Its lines back in memory and out of the cache, then the reset
    for (int i = 0; i < ra_handles[which].size(); i++) begin
      aln_cmd_rec rec;
      rec = cmd(which, 0, OP_DESC_INVALIDATE, ra_handles[which][i]);
      ra_watched(rec);
      run_sync(rec);
    end
    begin
      aln_cmd_rec rec;
      rec = cmd(which, 0, OP_DESC_INVALIDATE, ra_copy_pool[which]);
      ra_watched(rec);
      run_direct(rec);
      expect_status(rec, ST_OK, label);
    end
    cycles(50);
    $display("%s: engine of tile %0d reset alone at cycle %0d", label, which, g_cycle);
    ra_reset_seen = 1'b1;
    drivers[which].running = 1'b0;
    tile_reset_n[which] = 1'b0;
    cycles(1);
    drivers[which].clear();
    cycles(11);
    fork
      first_cycle_status(which, label);
    join_none
    tile_reset_n[which] = 1'b1;
    wait fork;
    reconfigure(which);
    ra_blocked = -1;
    ra_reset_running = 1'b0;
  endtask

  // The link word of a node or buffer that has left its chain keeps what the order of the round
  // left there, and the chain of a list queue takes an order that no result may show. Each link
  // must be 0 or name a member of the same structure, the chain of a list queue must hold the
  // model's elements, and the words are then taken from memory.
  function automatic int ra_adopt_links(string label, aln_gaddr_t handle);
    int failures;
    int count[aln_gaddr_t];
    bit members[aln_gaddr_t];
    aln_line_t line;
    failures = 0;
    line = model.rd_line(handle);
    if (line[7:4] == DESC_LIST && line[3:0] == 4'h0) begin
      aln_gaddr_t element;
      element = line[111:64];
      for (int i = 0; i < int'(line[224+:32]) && i < 64; i++) begin
        count[element]++;
        element = model.rd64(element);
      end
      element = mem_read64(handle + 8);
      for (int i = 0; i < int'(mem_read64(handle + 24) >> 32) && i < 64; i++) begin
        count[element]--;
        element = mem_read64(element);
      end
      foreach (count[value]) begin
        if (count[value] != 0) begin
          tb_error($sformatf("%s: list %h holds %h %0d times less than the model", label, handle,
                             value, count[value]));
          failures++;
        end
      end
    end
    members = ra_members[handle];
    foreach (members[member]) begin
      logic [63:0] link;
      link = mem_read64(member);
      if (link[47:0] != 0 && !members.exists(link[47:0]) && link != ra_first_link[member]) begin
        tb_error($sformatf("%s: node %h of %h links to %h, not a member", label, member, handle,
                           link));
        failures++;
      end
    end
    if (failures != 0) return failures;
    foreach (members[member]) model.wr64(member, mem_read64(member));

    // The head link and tail of a list queue follow the order of its last publishes
    if (line[7:4] == DESC_LIST && line[3:0] == 4'h0) begin
      aln_gaddr_t tail;
      tail = mem_read64(handle + 16);
      if (tail != 0 && !members.exists(tail)) begin
        tb_error($sformatf("%s: list %h has tail %h, not a member", label, handle, tail));
        return 1;
      end
      model.wr64(handle + 8, mem_read64(handle + 8));
      model.wr64(handle + 16, 64'(tail));
    end
    return 0;
  endfunction

  // Commands of the round, kept for the report of a memory difference, and every payload ENQ
  // of the run with the round it ran in
  aln_cmd_rec ra_round_records[$];
  aln_cmd_rec ra_all_enqs[$];
  int ra_enq_round[int];
  int ra_round;

  // The first byte that differs outside the pool and ring arrays, and the commands of the round
  // that named its line as handle, operand or result. It is printed ahead of the compare because
  // the simulator may stop at the first error.
  function automatic void ra_show_difference(string label);
    aln_gaddr_t first;
    aln_gaddr_t line;
    bit found;
    bit skip[aln_gaddr_t];
    found = 1'b0;
    g_quiet = 1'b1;
    void'(model.compare_pools(label, skip));
    void'(model.compare_rings(label, skip));
    g_quiet = 1'b0;
    foreach (model.image[addr]) begin
      if (addr[47] || model.no_compare.exists(addr) || skip.exists(addr)) continue;
      if (mem_byte(addr) == model.image[addr]) continue;
      first = addr;
      found = 1'b1;
      break;
    end
    if (!found) return;
    // A pool entry or ring slot stands for its handle
    line = line_of(first);
    foreach (model.pool_values[handle]) begin
      aln_gaddr_t base;
      logic [31:0] top;
      logic [31:0] capacity;
      bit ok;
      model.pool_fields(model.rd_line(handle), base, top, capacity, ok);
      if (ok && first >= base && first < base + aln_gaddr_t'(8 * capacity)) line = line_of(handle);
    end
    foreach (model.pool_values[handle]) begin
      bit values[logic [63:0]];
      values = model.pool_values[handle];
      foreach (values[value]) begin
        if (value == 0 || value[63:48] != 0) continue;
        if (first >= value[47:0] && first < value[47:0] + 64'd2112) line = line_of(value[47:0]);
      end
    end
    foreach (model.ring_values[handle]) begin
      aln_ring_desc_t ring;
      ring = aln_ring_desc_t'(model.rd_line(handle));
      if (model.ring_ok(ring) && first >= ring.ring_base
          && first < ring.ring_base + (aln_gaddr_t'(8) << ring.slots_log2)) begin
        line = line_of(handle);
      end
    end
    $display("%s: first difference at %h (memory %h, model %h), commands on line %h:", label,
             first, mem_byte(first), model.image[first], line << LineOffsetWidth);
    foreach (ra_round_records[i]) begin
      aln_cmd_rec rec;
      rec = ra_round_records[i];
      if (line_of(rec.handle) == line || line_of(rec.operand0[47:0]) == line
          || line_of(rec.result0[47:0]) == line
          || rec.opcode inside {OP_ENQ, OP_DEQ} && rec.length > 0
             && line_of(rec.operand0[47:0]) <= line
             && line_of(rec.operand0[47:0] + aln_gaddr_t'(rec.length - 1)) >= line) begin
        $display("  %s -> %s r0=%h r1=%h launch=%0d done=%0d", rec.describe(),
                 rec.done ? rec.status.name() : "open", rec.result0, rec.result1,
                 rec.launch_time, rec.complete_time);

        // Whether memory holds this ENQ's source bytes there, also past its length
        if (rec.opcode == OP_ENQ && first >= rec.result0[47:0]
            && first < rec.result0[47:0] + 64'd2112) begin
          aln_gaddr_t offset;
          string text;
          offset = first - rec.result0[47:0] - (ra_on_list(rec.handle) ? 8 : 0);
          text = "";
          for (int b = 0; b < 8; b++) begin
            text = {text, $sformatf(" %h/%h", mem_byte(first + aln_gaddr_t'(b)),
                                    model.rd8(rec.operand0[47:0] + offset + aln_gaddr_t'(b)))};
          end
          $display("    memory/source at offset %0d:%s", offset, text);
        end
      end
    end
    // The ENQ of the run whose source holds the eight bytes that memory shows there
    foreach (ra_all_enqs[i]) begin
      aln_cmd_rec rec;
      rec = ra_all_enqs[i];
      if (rec.length < 8) continue;
      for (int offset = 0; offset <= rec.length - 8; offset++) begin
        bit same;
        same = 1'b1;
        for (int b = 0; b < 8 && same; b++) begin
          same = mem_byte(first + aln_gaddr_t'(b))
              == model.rd8(rec.operand0[47:0] + aln_gaddr_t'(offset + b));
        end
        if (same) begin
          $display("  memory there holds the source bytes of %s at offset %0d, round %0d",
                   rec.describe(), offset, ra_enq_round[rec.id]);
          $display("    -> %s r0=%h", rec.done ? rec.status.name() : "open", rec.result0);
          $display("    launch=%0d done=%0d", rec.launch_time, rec.complete_time);
          break;
        end
      end
    end
    // Anywhere else in the model's image that holds those eight bytes
    begin
      int shown;
      shown = 0;
      foreach (model.image[addr]) begin
        bit same;
        if (addr[47] || shown >= 4 || (addr >= first - 64 && addr <= first + 64)) continue;
        same = 1'b1;
        for (int b = 0; b < 8 && same; b++) begin
          same = model.rd8(addr + aln_gaddr_t'(b)) == mem_byte(first + aln_gaddr_t'(b));
        end
        if (same) begin
          $display("  the model holds those bytes at %h", addr);
          shown++;
        end
      end
      shown = 0;
      foreach (g_mem[addr]) begin
        bit same;
        if (shown >= 4 || (addr >= first - 64 && addr <= first + 64)) continue;
        same = 1'b1;
        for (int b = 0; b < 8 && same; b++) begin
          same = mem_byte(addr + aln_gaddr_t'(b)) == mem_byte(first + aln_gaddr_t'(b));
        end
        if (same) begin
          $display("  memory holds those bytes also at %h", addr);
          shown++;
        end
      end
    end
    $display("  payload ENQs of the round on tile %0d that did not complete OK:",
             home_of(first));
    foreach (ra_round_records[i]) begin
      aln_cmd_rec rec;
      rec = ra_round_records[i];
      if (rec.opcode != OP_ENQ || home_of(rec.handle) != home_of(first)) continue;
      if (rec.done && rec.status == ST_OK) continue;
      $display("  %s -> %s r0=%h launch=%0d done=%0d", rec.describe(),
               rec.done ? rec.status.name() : "open", rec.result0, rec.launch_time,
               rec.complete_time);
    end
  endfunction

  // Progress by cycle, and with +wall the time of day, to see where a run spends its time
  function automatic void ra_stamp(string label);
    $display("%s done at cycle %0d, search moves %0d", label, g_cycle, board.total_steps);
    if ($test$plusargs("wall")) void'($system("date '+  wall clock %T'"));
  endfunction

  task automatic ra_settle(string label);
    int waited;
    waited = 0;
    while (ra_live > 0 && waited < ra_stall_cycles) begin
      cycles(16);
      waited += 16;
    end
    if (ra_live > 0) tb_error($sformatf("%s: %0d operations never finished", label, ra_live));
    wait_all_done();
    g_read_err.delete();
    g_write_err.delete();
    ra_round_records = board.records;
    foreach (board.records[i]) begin
      if (board.records[i].opcode != OP_ENQ) continue;
      ra_all_enqs.push_back(board.records[i]);
      ra_enq_round[board.records[i].id] = ra_round;
    end
    void'(board.check_all(label));

    // Every handle invalidated, so that faulted ones work again in the next round. Orders
    // that the results left open are then taken from memory, and so is the state of every
    // handle, so that one failing check does not spread into the following rounds.
    for (int home = 0; home < g_num_tiles; home++) begin
      for (int i = 0; i < ra_handles[home].size(); i++) begin
        run_sync(cmd(home, 0, OP_DESC_INVALIDATE, ra_handles[home][i]));
      end
    end
    void'(board.check_all(label));
    for (int home = 0; home < g_num_tiles; home++) begin
      void'(model.adopt_chain(label, ra_stack[home]));
      void'(model.adopt_chain(label, ra_list[home]));
    end
    foreach (ra_members[handle]) void'(ra_adopt_links(label, handle));

    // A failing ENQ's partial payload may have landed after a copy that the model placed
    // earlier, so its buffer is masked again once the round is over, and so is every DEQ
    // destination of the round that was filled from that buffer
    begin
      bit failed[aln_gaddr_t];
      foreach (ra_round_records[i]) begin
        aln_cmd_rec rec;
        rec = ra_round_records[i];
        if (rec.opcode != OP_ENQ || !rec.done || rec.status != ST_MEM_ERROR) continue;
        if (!model.pool_values.exists(rec.handle)) continue;
        if (!model.pool_values[rec.handle].exists(rec.result0)) continue;
        model.mask(rec.result0[47:0] + (ra_on_list(rec.handle) ? 8 : 0), rec.length);
        failed[rec.result0[47:0]] = 1'b1;
      end
      foreach (ra_round_records[i]) begin
        aln_cmd_rec rec;
        rec = ra_round_records[i];
        if (rec.opcode != OP_DEQ || !rec.done || rec.status != ST_OK) continue;
        if (!failed.exists(rec.result0[47:0])) continue;
        model.mask(rec.operand0[47:0], int'(rec.result1[31:0]));
      end
    end

    // Memory compared in every round, so that a difference names the round that made it
    ra_show_difference(label);
    void'(model.adopt_orders(label));
    void'(model.compare_memory(label));
    for (int home = 0; home < g_num_tiles; home++) begin
      for (int i = 0; i < ra_handles[home].size(); i++) model.adopt_handle(ra_handles[home][i]);
    end
  endtask

  // Classes that every run must issue both sync and async
  function automatic void ra_required(output string required[$]);
    required = '{"OP_FETCH_ADD", "OP_CAS", "OP_SEM_WAIT", "OP_SEM_POST", "OP_STACK_PUSH",
                 "OP_STACK_POP", "OP_LIST_ENQ", "OP_LIST_DEQ", "OP_ENQ ring", "OP_DEQ ring",
                 "OP_ENQ_PTR ring", "OP_DEQ_PTR ring", "OP_POOL_POP", "OP_POOL_PUSH",
                 "OP_POOL_POP of a queue buffer", "OP_ENQ_PTR ring publishing a popped buffer",
                 "OP_DEQ_PTR ring taking a buffer", "OP_POOL_PUSH returning a buffer",
                 "OP_GRAPH_COPY", "OP_GRAPH_COPY flushing", "OP_GRAPH_WRITEBACK",
                 "OP_GRAPH_INVALIDATE", "OP_RANGE_WRITEBACK", "OP_RANGE_INVALIDATE",
                 "OP_DESC_FLUSH", "OP_DESC_INVALIDATE", "OP_FLUSH_ALL", "unknown opcode"};
    if (ra_lists) begin
      required.push_back("OP_ENQ list");
      required.push_back("OP_DEQ list");
      required.push_back("OP_ENQ_PTR list");
      required.push_back("OP_DEQ_PTR list");
    end
  endfunction

  function automatic int ra_issued_way(string name, bit async);
    int async_count;
    if (!ra_issued.exists(name)) return 0;
    async_count = ra_async.exists(name) ? ra_async[name] : 0;
    return async ? async_count : ra_issued[name] - async_count;
  endfunction

  // Picks and variants that issue a class. A buffer is first put in the ring before one is taken
  // to be returned, and one is first returned to the ring's pool before one is popped to be
  // published.
  function automatic void ra_picks_of(string name, output int picks[$], output int variants[$]);
    picks = '{};
    variants = '{};
    case (name)
      "OP_FETCH_ADD": picks = '{0};
      "OP_CAS": picks = '{1};
      "OP_SEM_WAIT": picks = '{2};
      "OP_SEM_POST": picks = '{3};
      "OP_STACK_PUSH": picks = '{4};
      "OP_STACK_POP": picks = '{5};
      "OP_LIST_ENQ": picks = '{6};
      "OP_LIST_DEQ": picks = '{7};
      "OP_ENQ ring": picks = '{8};
      "OP_DEQ ring": picks = '{9};
      "OP_ENQ_PTR ring": picks = '{10};
      "OP_DEQ_PTR ring": picks = '{11};
      "OP_POOL_POP": picks = '{12};
      "OP_POOL_PUSH": picks = '{13};
      "OP_POOL_POP of a queue buffer": picks = '{14};
      "OP_ENQ_PTR ring publishing a popped buffer": picks = '{15, 14};
      "OP_DEQ_PTR ring taking a buffer": picks = '{15};
      "OP_POOL_PUSH returning a buffer": picks = '{14, 15};
      "OP_GRAPH_COPY": picks = '{16};
      "OP_GRAPH_COPY flushing": begin
        picks = '{16};
        variants = '{1};
      end
      "OP_GRAPH_WRITEBACK": begin
        picks = '{17};
        variants = '{1};
      end
      "OP_GRAPH_INVALIDATE": picks = '{17};
      "OP_RANGE_WRITEBACK": begin
        picks = '{19};
        variants = '{1};
      end
      "OP_RANGE_INVALIDATE": picks = '{19};
      "OP_DESC_FLUSH": picks = '{20};
      "OP_DESC_INVALIDATE": picks = '{21};
      "OP_FLUSH_ALL": picks = '{22};
      "unknown opcode": begin
        picks = '{23};
        variants = '{2};
      end
      "OP_ENQ list": picks = '{24};
      "OP_DEQ list": picks = '{25};
      "OP_ENQ_PTR list": picks = '{26};
      "OP_DEQ_PTR list": picks = '{27};
      default: ;
    endcase
    while (variants.size() < picks.size()) variants.push_back(0);
  endfunction

  // A last round, only where the draws left a class without a sync or an async issue. Each such
  // class is issued that way from a random core, up to eight times until it counts, with no
  // errors injected on shared structures.
  task automatic ra_fill_reach(int round);
    string required[$];
    string label;
    bit any;
    label = $sformatf("random_all round %0d", round);
    ra_required(required);
    ra_error_round = 1'b0;
    ra_round = round;
    any = 1'b0;
    foreach (required[i]) begin
      int picks[$];
      int variants[$];
      ra_picks_of(required[i], picks, variants);
      if (picks.size() == 0) tb_error($sformatf("random_all: no pick issues %s", required[i]));
      for (int way = 0; way < 2; way++) begin
        for (int attempt = 0; attempt < 8 && picks.size() > 0
             && ra_issued_way(required[i], way) == 0; attempt++) begin
          int tile;
          int core;
          int home;
          if (!any) $display("%s issues what the draws left out", label);
          any = 1'b1;
          tile = $urandom_range(g_num_tiles - 1);
          core = $urandom_range(LocalCores - 1);
          foreach (picks[p]) begin
            home = ra_pick_home();
            ra_core_ops[ra_key(tile, core)]++;
            ra_live++;
            ra_involving[tile]++;
            ra_involving[home]++;
            ra_operation(tile, core, home, way == 1, picks[p], variants[p]);
            ra_involving[tile]--;
            ra_involving[home]--;
            ra_live--;
          end
        end
      end
    end
    if (!any) return;
    ra_stamp($sformatf("%s traffic", label));
    ra_settle(label);
    ra_stamp($sformatf("%s checked", label));
  endtask

  // Every class with its sync and async counts, outcomes and payload lengths, then the reach
  // checks: each class issued both ways, payloads of several lengths, every core busy, errors
  // injected on reads and writes and the lone reset made
  function automatic void ra_report();
    string required[$];
    ra_required(required);
    $display("random_all reach, seed %0d:", g_seed);
    foreach (ra_issued[name]) begin
      string line;
      int counts[aln_status_e];
      line = $sformatf("  %s: %0d issued, %0d async", name, ra_issued[name],
                       ra_async.exists(name) ? ra_async[name] : 0);
      if (ra_lengths.exists(name)) begin
        line = {line, $sformatf(", %0d lengths", ra_lengths[name].size())};
      end
      if (ra_outcomes.exists(name)) counts = ra_outcomes[name];
      foreach (counts[status]) line = {line, $sformatf(", %s %0d", status.name(), counts[status])};
      $display("%s", line);
    end
    foreach (ra_injected[name]) $display("  injected %s: %0d", name, ra_injected[name]);

    foreach (required[i]) begin
      string name;
      int async_count;
      name = required[i];
      if (!ra_issued.exists(name)) begin
        tb_error($sformatf("random_all: %s was never issued", name));
        continue;
      end
      async_count = ra_async.exists(name) ? ra_async[name] : 0;
      if (async_count == 0 || async_count == ra_issued[name]) begin
        tb_error($sformatf("random_all: %s was issued only %s", name,
                           async_count == 0 ? "sync" : "async"));
      end
    end
    foreach (ra_lengths[name]) begin
      if (name.substr(name.len() - 4, name.len() - 1) inside {"ring", "list"}
          && ra_lengths[name].size() < 3) begin
        tb_error($sformatf("random_all: %s ran with %0d payload lengths", name,
                           ra_lengths[name].size()));
      end
    end
    for (int t = 0; t < g_num_tiles; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        if (!ra_core_ops.exists(ra_key(t, c))) begin
          tb_error($sformatf("random_all: core %0d of tile %0d issued nothing", c, t));
        end
      end
    end
    if (!ra_reset_seen) tb_error("random_all: the lone engine reset was not made");
    begin
      int reads;
      int writes;
      reads = 0;
      writes = 0;
      foreach (ra_injected[name]) begin
        if (name.substr(0, 3) == "read") reads += ra_injected[name];
        else writes += ra_injected[name];
      end
      if (reads == 0 || writes == 0) begin
        tb_error($sformatf("random_all: %0d read and %0d write errors injected", reads, writes));
      end
    end
  endfunction

  task automatic test_random_all(int rounds, int operations);
    int seed;
    int reset_round;
    if ($value$plusargs("seed=%d", seed)) begin
      g_seed = seed;
      process::self().srandom(seed);
    end
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("ops=%d", operations));
    ra_lists = $test$plusargs("lists");
    model.open_faulted_pools = 1'b1;
    board.check_destinations = 1'b1;
    $display("random_all: seed %0d, %0d rounds of %0d operations per core", g_seed, rounds,
             operations);
    void'($value$plusargs("stall_cycles=%d", ra_stall_cycles));
    if (g_num_tiles < 3) tb_error("random_all needs at least three tiles");
    for (int home = 0; home < g_num_tiles; home++) ra_build(home);
    foreach (ra_members[handle]) begin
      bit members[aln_gaddr_t];
      members = ra_members[handle];
      foreach (members[member]) ra_first_link[member] = model.rd64(member);
    end
    ra_watching = 1'b1;
    fork
      ra_watch_stalls();
    join_none
    g_ready_percent = 60;
    g_credit_percent = 50;
    g_bresp_percent = 60;
    g_valid_delay_max = 3;
    g_mem_max_latency = 60;
    // The lone reset comes in a round without faults, because its invalidations would place
    // themselves among failing operations
    reset_round = 2 * $urandom_range((rounds - 1) / 2, 1);
    for (int round = 0; round < rounds; round++) begin
      string label;
      label = $sformatf("random_all round %0d", round);
      ra_error_round = round % 2 == 1;
      ra_round = round;
      for (int home = 0; home < g_num_tiles; home++) ra_round_errors(home);
      for (int t = 0; t < g_num_tiles; t++) begin
        for (int c = 0; c < LocalCores; c++) begin
          automatic ra_core_loop loop;
          automatic string state;
          // The new object draws its seed from this thread, so the thread's state is put back
          // to keep the stimulus of the seed
          state = process::self().get_randstate();
          loop = new(t, c);
          process::self().set_randstate(state);
          ra_cores_running++;
          fork
            loop.run(operations);
          join_none
        end
      end
      if (round == reset_round) begin
        automatic int which = $urandom_range(g_num_tiles - 1);
        ra_reset_running = 1'b1;
        fork
          ra_lone_reset(which, label);
        join_none
      end
      ra_wait_cores();
      ra_stamp($sformatf("%s traffic", label));
      ra_settle(label);
      ra_stamp($sformatf("%s checked", label));
    end
    ra_fill_reach(rounds);
    ra_watching = 1'b0;

    // Every line back in memory, then the image compared
    for (int home = 0; home < g_num_tiles; home++) begin
      for (int i = 0; i < ra_handles[home].size(); i++) begin
        run_sync(cmd(home, 0, OP_DESC_FLUSH, ra_handles[home][i]));
      end
    end
    void'(board.check_all("random_all end"));
    void'(model.compare_memory("random_all end"));
    ra_report();
    for (int t = 0; t < g_num_tiles; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        if (drivers[t].events[c] > 0) begin
          $display("  tile %0d core %0d: %0d watermark events", t, c, drivers[t].events[c]);
        end
      end
    end
    g_ready_percent = 80;
    g_credit_percent = 100;
    g_bresp_percent = 100;
    g_valid_delay_max = 0;
    g_mem_max_latency = 40;
    board.check_destinations = 1'b0;
  endtask

  // Outcomes on a faulted handle and of commands that no core may send, one case each
  task automatic test_fault_cases();
    aln_gaddr_t ring;
    aln_gaddr_t pool;
    aln_gaddr_t counter;
    aln_ring_desc_t desc;
    aln_pool_desc_t pool_desc;
    aln_cmd_rec waiter;
    aln_cmd_rec rec;
    counter = make_line(1, 64'd7);

    // A dequeue parked on an empty ring, then an ENQ_PTR whose slot write fails: the waiter
    // is later than the fault, so it completes MEM_ERROR (or TIMEOUT), never OK
    ring = make_ring(1, 2, 1'b0, 8, 0, 4);
    desc = aln_ring_desc_t'(model.rd_line(ring));
    g_write_err[line_of(desc.ring_base)] = 1'b1;
    waiter = cmd(0, 1, OP_DEQ_PTR, ring, '0, '0, '0, 0, 200);
    launch_async(waiter);
    cycles(300);
    rec = cmd(0, 2, OP_ENQ_PTR, ring, 64'h1234);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "fault_cases slot write");
    wait_all_done();
    if (waiter.status == ST_OK) begin
      tb_error($sformatf("fault_cases: %s woken on a faulted ring completed OK with %h",
                         waiter.describe(), waiter.result0));
    end

    // DESC_FLUSH of the faulted handle is a later operation too
    rec = cmd(1, 3, OP_DESC_FLUSH, ring);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "fault_cases flush of a faulted ring");
    rec = cmd(1, 3, OP_DESC_INVALIDATE, ring);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "fault_cases invalidate of a faulted ring");
    g_write_err.delete();

    // A push parked on a full pool, then a pop whose array read fails
    pool = make_pool(1, 4, 4, 64, 4);
    pool_desc = aln_pool_desc_t'(model.rd_line(pool));
    waiter = cmd(0, 4, OP_POOL_PUSH, pool, 64'(gaddr(1, 64'h7000_0000)), '0, '0, 0, 200);
    launch_async(waiter);
    cycles(300);
    g_read_err[line_of(pool_desc.base)] = 1'b1;
    rec = cmd(0, 5, OP_POOL_POP, pool);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "fault_cases pool array read");
    wait_all_done();
    if (waiter.status == ST_OK) begin
      tb_error($sformatf("fault_cases: %s woken on a faulted pool completed OK",
                         waiter.describe()));
    end
    g_read_err.delete();
    rec = cmd(1, 3, OP_DESC_INVALIDATE, pool);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "fault_cases invalidate of a faulted pool");

    // Commands that a core may not send
    rec = cmd(0, 6, OP_GRAPH_RECV, counter);
    run_sync(rec);
    expect_status(rec, ST_BAD_OP, "fault_cases GRAPH_RECV from a core");
    rec = cmd(0, 6, aln_opcode_e'(6'h0e), counter);
    run_sync(rec);
    expect_status(rec, ST_BAD_OP, "fault_cases unknown opcode");
    void'(board.check_all("fault_cases"));
    board.records.delete();
  endtask

  // A domain with quota Q parks at most Q - 1 dequeues on an empty ring; the next one completes
  // EMPTY at once, and the domain's own enqueue runs at once and wakes the oldest waiter
  task automatic test_park_quota();
    localparam int Quota = 4;
    aln_gaddr_t ring;
    aln_cmd_rec waiters[$];
    aln_cmd_rec extra;
    aln_cmd_rec put;
    for (int t = 0; t < g_num_tiles; t++) begin
      drivers[t].priv_write(PrivPage, PRIV_DOM_QUOTA, 64'(Quota));
    end
    ring = make_ring(1, 3, 1'b0, 8, 0, 8);
    for (int i = 0; i < Quota - 1; i++) begin
      waiters.push_back(cmd(0, i, OP_DEQ_PTR, ring, '0, '0, '0, 0, 4000));
      launch_async(waiters[i]);
      cycles(40);
    end
    cycles(200);
    foreach (waiters[i]) begin
      if (waiters[i].done) begin
        tb_error($sformatf("park_quota: %s completed %s instead of waiting", waiters[i].describe(),
                           waiters[i].status.name()));
      end
    end

    // One more would leave the domain no quota for a running operation
    extra = cmd(1, 4, OP_DEQ_PTR, ring, '0, '0, '0, 0, 4000);
    run_sync(extra);
    expect_status(extra, ST_EMPTY, "park_quota fourth dequeue");
    if (extra.complete_time - extra.launch_time > 1000) begin
      tb_error($sformatf("park_quota: the fourth dequeue took %0d cycles",
                         extra.complete_time - extra.launch_time));
    end

    // The producer of the same domain is admitted at once and wakes the oldest
    put = cmd(1, 5, OP_ENQ_PTR, ring, 64'h5150);
    run_sync(put);
    expect_status(put, ST_OK, "park_quota enqueue");
    if (put.complete_time - put.launch_time > 1000) begin
      tb_error($sformatf("park_quota: the enqueue took %0d cycles behind the parked dequeues",
                         put.complete_time - put.launch_time));
    end
    cycles(500);
    if (!waiters[0].done || waiters[0].status != ST_OK || waiters[0].result0 != 64'h5150) begin
      tb_error($sformatf("park_quota: the oldest waiter %s was not woken with the element",
                         waiters[0].describe()));
    end
    for (int i = 1; i < Quota - 1; i++) run_sync(cmd(1, 5, OP_ENQ_PTR, ring, 64'h5150 + 64'(i)));
    wait_all_done();
    foreach (waiters[i]) expect_status(waiters[i], ST_OK, "park_quota waiter");
    check_end("park_quota");
  endtask
