// Test programs of the top-level testbench, chosen by +TEST=<name>
package aln_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;

  aln_core_driver drivers[int];
  aln_ref_model model;
  aln_scoreboard board;

  // Reset and link controls sampled by the top
  bit tile_reset_n[128];
  bit router_up[128];
  bit mesh_reset_n;

  // Bump allocator of test memory per tile
  longint unsigned next_free[int];

  localparam longint unsigned HeapBase = 64'h0_1000_0000;
  localparam logic [63:0] AllRights = 64'h7f;
  localparam longint unsigned ScratchBase = 64'h0_e000_0000;
  localparam logic [63:0] ScratchBytes = 64'h10_0000;

  // Line commands that the L2 models accepted, keyed by acceptance order
  typedef struct {
    int tile;
    aln_l2_op_e op;
    aln_gaddr_t line;
    longint unsigned accepted;
    longint unsigned acked;
    bit done;
  } l2_entry_t;

  l2_entry_t l2_log[int];
  int l2_next = 0;

  function automatic int l2_accept(int tile, aln_l2_op_e op, aln_gaddr_t line);
    l2_entry_t entry;
    entry.tile = tile;
    entry.op = op;
    entry.line = line;
    entry.accepted = g_cycle;
    entry.acked = 0;
    entry.done = 1'b0;
    l2_log[l2_next] = entry;
    return l2_next++;
  endfunction

  function automatic void l2_ack(int id);
    if (!l2_log.exists(id)) return;
    l2_log[id].acked = g_cycle;
    l2_log[id].done = 1'b1;
  endfunction

  // Environment

  task automatic cycles(int count);
    drivers[0].cycles(count);
  endtask

  function automatic aln_gaddr_t alloc(int tile, longint unsigned bytes, int align = 64);
    longint unsigned base;
    if (!next_free.exists(tile)) next_free[tile] = HeapBase;
    base = (next_free[tile] + longint'(align) - 1) / longint'(align) * longint'(align);
    next_free[tile] = base + bytes;
    return gaddr(tile, base);
  endfunction

  function automatic void poke64(aln_gaddr_t addr, logic [63:0] value);
    mem_write64(addr, value);
    model.preload64(addr, value);
  endfunction

  function automatic void poke_line(aln_gaddr_t addr, aln_line_t line);
    for (int w = 0; w < WordsPerLine; w++) poke64(addr + aln_gaddr_t'(8 * w), line[64*w+:64]);
  endfunction

  function automatic void poke_random(aln_gaddr_t addr, int bytes);
    byte unsigned value;
    for (int i = 0; i < bytes; i++) begin
      value = 8'($urandom);
      g_mem[addr + aln_gaddr_t'(i)] = value;
      model.preload_byte(addr + aln_gaddr_t'(i), value);
    end
  endfunction

  // Resets released in random order, link partners in random order
  task automatic reset_all();
    int order[$];
    for (int t = 0; t < g_num_tiles; t++) begin
      tile_reset_n[t] = 1'b0;
      router_up[t] = 1'b0;
    end
    mesh_reset_n = 1'b0;
    cycles(5);
    mesh_reset_n = 1'b1;
    for (int t = 0; t < 2 * g_num_tiles; t++) order.push_back(t);
    order.shuffle();
    foreach (order[i]) begin
      cycles($urandom_range(3));
      if (order[i] < g_num_tiles) tile_reset_n[order[i]] = 1'b1;
      else router_up[order[i] - g_num_tiles] = 1'b1;
    end
    cycles(2);
  endtask

  task automatic configure_tile(int tile);
    aln_core_driver drv;
    drv = drivers[tile];
    drv.priv_write(PrivPage, PRIV_CORE_DOMAIN, '0);
    drv.priv_write(PrivPage, PRIV_MEM_SHARE, 64'h11_1111);
    drv.priv_write(PrivPage, PRIV_GRANT_BUDGET, 64'd4096);
    drv.priv_write(PrivPage, PRIV_SCRATCH_BASE, 64'(gaddr(tile, ScratchBase)));
    drv.priv_write(PrivPage, PRIV_SCRATCH_SIZE, ScratchBytes);
    drv.priv_write(WindowPage, 12'h000, 64'h0);
    drv.priv_write(WindowPage, 12'h008, 64'h0000_ffff_ffff_ffff);
    drv.priv_write(WindowPage, 12'h010, AllRights);
    for (int c = 0; c < LocalCores; c++) begin
      drv.priv_write(PrivPage, PRIV_CQ_BASE + 12'(8 * c), 64'(drv.cq_base(c)) & 64'hf_ffff_ffff);
      drv.priv_write(PrivPage, PRIV_CQ_CFG + 12'(8 * c),
                     (64'd1 << 32) | (64'(drv.coal_timeout) << 16) | (64'd1 << 8)
                     | 64'(drv.cq_log2));
    end
  endtask

  task automatic env_start();
    model = new();
    board = new(model);
    void'($value$plusargs("search_budget=%d", board.search_budget));
    model.add_window(0, '0, 48'hffff_ffff_ffff, aln_rights_t'(AllRights));
    for (int t = 0; t < g_num_tiles; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        for (int i = 0; i < (1 << CqBytesLog2) * 16; i += 8) begin
          mem_write64(drivers[t].cq_base(c) + aln_gaddr_t'(i), 64'h0);
        end
      end
    end
    reset_all();
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        configure_tile(tile);
      join_none
    end
    wait fork;
    for (int t = 0; t < g_num_tiles; t++) drivers[t].running = 1'b1;
  endtask

  // Structures

  function automatic aln_gaddr_t make_ring(int tile, int slots_log2, bit payload, int elem_bytes,
                                           int buffers, int wait_bound = 0);
    aln_ring_desc_t desc;
    aln_gaddr_t handle;
    aln_gaddr_t buffer;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagPayload] = payload;
    desc.flags[RingFlagInline] = !payload;
    desc.elem_bytes = LengthWidth'(elem_bytes);
    desc.slots_log2 = 5'(slots_log2);
    desc.ring_base = alloc(tile, 8 << slots_log2);
    for (int i = 0; i < (1 << slots_log2); i++) poke64(desc.ring_base + aln_gaddr_t'(8 * i), '0);
    desc.wait_bound = 8'(wait_bound);
    desc.pool_low = 16'h0;
    desc.pool_high = 16'hffff;
    desc.queue_high = 16'hffff;
    if (buffers > 0) begin
      desc.pool_base = alloc(tile, 8 * buffers);
      desc.pool_capacity = 32'(buffers);
      desc.pool_top = 32'(buffers);
      for (int i = 0; i < buffers; i++) begin
        buffer = alloc(tile, elem_bytes);
        poke64(desc.pool_base + aln_gaddr_t'(8 * i), 64'(buffer));
        poke_random(buffer, elem_bytes);
      end
    end
    poke_line(handle, aln_line_t'(desc));
    model.mask(handle + 56, 8);
    model.mask(handle + 48 + 1, 1);
    if (buffers > 0) model.track_pool(handle);
    model.track_ring(handle);
    return handle;
  endfunction

  function automatic aln_gaddr_t make_pool(int tile, int capacity, int filled, int buffer_bytes,
                                           int wait_bound = 0);
    aln_pool_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_POOL;
    desc.buffer_bytes = XferLenWidth'(buffer_bytes);
    desc.base = alloc(tile, 8 * capacity);
    desc.capacity = 32'(capacity);
    desc.top = 32'(filled);
    desc.wait_bound = 8'(wait_bound);
    desc.pool_low = 16'h0;
    desc.pool_high = 16'hffff;
    for (int i = 0; i < capacity; i++) begin
      poke64(desc.base + aln_gaddr_t'(8 * i), i < filled ? 64'(alloc(tile, buffer_bytes)) : '0);
    end
    poke_line(handle, aln_line_t'(desc));
    model.mask(handle + 24 + 3, 1);
    model.track_pool(handle);
    return handle;
  endfunction

  function automatic aln_gaddr_t make_line(int tile, logic [63:0] word0 = '0,
                                           logic [63:0] word1 = '0);
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    poke64(handle, word0);
    poke64(handle + 8, word1);
    for (int w = 2; w < WordsPerLine; w++) poke64(handle + aln_gaddr_t'(8 * w), '0);
    return handle;
  endfunction

  // Commands

  function automatic aln_cmd_rec cmd(int tile, int core, aln_opcode_e opcode, aln_gaddr_t handle,
                                     logic [63:0] operand0 = '0, logic [63:0] operand1 = '0,
                                     logic [63:0] operand2 = '0, int length = 0,
                                     int wait_budget = 0);
    aln_cmd_rec rec;
    rec = board.create();
    rec.tile = tile;
    rec.core = core;
    rec.opcode = opcode;
    rec.handle = handle;
    rec.operand0 = operand0;
    rec.operand1 = operand1;
    rec.operand2 = operand2;
    rec.length = length;
    rec.wait_budget = wait_budget;
    return rec;
  endfunction

  task automatic run_sync(aln_cmd_rec rec);
    logic [1:0] resp;
    bit refuse;
    rec.async = 1'b0;
    refuse = model.launch_refused(rec);
    drivers[rec.tile].launch(rec, resp);
    if (refuse) begin
      if (resp != RESP_SLVERR) begin
        tb_error($sformatf("%s: launch answered %0d, expected SLVERR", rec.describe(), resp));
      end
      return;
    end
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
      return;
    end
    board.add(rec);
    drivers[rec.tile].sync_wait(rec);
  endtask

  // Launch with a free tag, waiting for one if needed; the completion arrives by itself
  task automatic launch_async(aln_cmd_rec rec);
    logic [1:0] resp;
    int tag;
    int waited;
    rec.async = 1'b1;
    tag = drivers[rec.tile].free_tag(rec.core);
    waited = 0;
    while (tag < 0) begin
      cycles(1);
      tag = drivers[rec.tile].free_tag(rec.core);
    end
    // Claimed at once, so that another thread of the same core picks another tag
    drivers[rec.tile].tag_busy[rec.core][tag] = 1'b1;
    rec.tag = tag;
    drivers[rec.tile].launch(rec, resp);
    if (model.launch_refused(rec)) begin
      if (resp != RESP_SLVERR) begin
        tb_error($sformatf("%s: launch answered %0d, expected SLVERR", rec.describe(), resp));
      end
      return;
    end
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
      return;
    end
    board.add(rec);
  endtask

  task automatic wait_all_done(int limit = 200000);
    int waited;
    bit busy;
    waited = 0;
    do begin
      busy = 1'b0;
      foreach (board.records[i]) begin
        if (board.records[i].launched && !board.records[i].done) busy = 1'b1;
      end
      if (busy) cycles(16);
      waited += 16;
    end while (busy && waited < limit);
    if (busy) tb_error("commands still in flight at the end of the wait");
  endtask

  // Flush every handle the test touched, then score and compare memory
  task automatic check_end(string label);
    aln_gaddr_t handles[$];
    bit seen[aln_gaddr_t];
    aln_cmd_rec rec;
    wait_all_done();
    foreach (board.records[i]) begin
      if (!seen.exists(board.records[i].handle)) begin
        seen[board.records[i].handle] = 1'b1;
        handles.push_back(board.records[i].handle);
      end
    end
    foreach (handles[i]) begin
      rec = cmd(int'(home_of(handles[i])), 0, OP_DESC_FLUSH, handles[i]);
      run_sync(rec);
    end
    void'(board.check_all(label));
    void'(model.compare_memory(label));
  endtask

  // Error log of every tile, printed for the case notes of a failing run
  task automatic show_error_logs();
    logic [63:0] status;
    logic [63:0] address;
    logic [63:0] record;
    int count;
    for (int t = 0; t < g_num_tiles; t++) begin
      drivers[t].priv_read(PrivPage, PRIV_ERR_STATUS, status);
      count = int'(status[4:0]);
      if (count == 0) continue;
      $display("tile %0d error log: %0d records, %0d lost", t, count, status[47:16]);
      for (int i = 0; i < count && i < 16; i++) begin
        drivers[t].priv_read(PrivPage, PRIV_ERR_LOG + 12'(16 * i), address);
        drivers[t].priv_read(PrivPage, PRIV_ERR_LOG + 12'(16 * i + 8), record);
        $display("  code %0d core %0h opcode %h address %h", record[63:60], record[58:48],
                 record[45:40], address);
      end
    end
  endtask

  function automatic int round_up(int value, int step);
    return (value + step - 1) / step * step;
  endfunction

  // (1) and (2): payload ENQ and DEQ between two tiles
  task automatic test_remote_payload(bit async);
    int sizes[4] = '{4, 128, 2048, 4096};
    aln_gaddr_t ring[2];
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_cmd_rec rec;
    for (int home = 0; home < 2; home++) ring[home] = make_ring(home, 3, 1'b1, 4096, 8);
    foreach (sizes[i]) begin
      for (int home = 0; home < 2; home++) begin
        int initiator;
        initiator = 1 - home;
        source = alloc(initiator, sizes[i] + 64) + aln_gaddr_t'(1 + 2 * i);
        destination = alloc(initiator, sizes[i] + 64) + aln_gaddr_t'(5 + 3 * i);
        poke_random(source, sizes[i]);
        poke_random(destination, sizes[i]);
        rec = cmd(initiator, i, OP_ENQ, ring[home], 64'(source), '0, '0, sizes[i]);
        if (async) launch_async(rec);
        else run_sync(rec);
        if (async) wait_all_done();
        rec = cmd(initiator, i + 4, OP_DEQ, ring[home], 64'(destination), '0, '0, sizes[i]);
        if (async) launch_async(rec);
        else run_sync(rec);
      end
    end

    // Several in flight at once from both tiles
    for (int k = 0; k < 6; k++) begin
      for (int initiator = 0; initiator < 2; initiator++) begin
        int bytes;
        bytes = sizes[k % 4];
        source = alloc(initiator, bytes + 64) + aln_gaddr_t'(k);
        poke_random(source, bytes);
        rec = cmd(initiator, k, OP_ENQ, ring[1 - initiator], 64'(source), '0, '0, bytes);
        if (async) launch_async(rec);
        else fork
          automatic aln_cmd_rec r = rec;
          run_sync(r);
        join_none
      end
    end
    wait fork;
    wait_all_done();
    for (int k = 0; k < 6; k++) begin
      for (int initiator = 0; initiator < 2; initiator++) begin
        destination = alloc(initiator, 4096 + 64) + aln_gaddr_t'(7 + k);
        poke_random(destination, 4096);
        rec = cmd(initiator, k, OP_DEQ, ring[1 - initiator], 64'(destination), '0, '0, 4096);
        if (async) launch_async(rec);
        else fork
          automatic aln_cmd_rec r = rec;
          run_sync(r);
        join_none
      end
    end
    wait fork;
    check_end(async ? "remote_async" : "remote_sync");
  endtask

  // (3) local pointer and pool operations
  task automatic test_local_ptr();
    aln_gaddr_t ring;
    aln_gaddr_t pool;
    aln_cmd_rec rec;
    ring = make_ring(0, 2, 1'b0, 8, 0);
    pool = make_pool(0, 4, 2, 256);

    run_sync(cmd(0, 0, OP_DEQ_PTR, ring));
    for (int i = 0; i < 5; i++) run_sync(cmd(0, i % 2, OP_ENQ_PTR, ring, 64'h1000 + 64'(i)));
    for (int i = 0; i < 5; i++) run_sync(cmd(0, 2 + i % 2, OP_DEQ_PTR, ring));
    for (int i = 0; i < 3; i++) run_sync(cmd(0, 4, OP_POOL_POP, pool));
    for (int i = 0; i < 5; i++) run_sync(cmd(0, 5, OP_POOL_PUSH, pool, 64'(gaddr(0, 64'h2_0000
                                                                                  + 64'(i) * 64))));
    run_sync(cmd(0, 6, OP_POOL_POP, pool));

    // Concurrent producers and consumers on one ring and one pool
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        for (int i = 0; i < 12; i++) begin
          if (core < 4) run_sync(cmd(0, core, OP_ENQ_PTR, ring, 64'(core * 256 + i)));
          else run_sync(cmd(0, core, OP_DEQ_PTR, ring));
          if (core % 2 == 0) run_sync(cmd(0, core, OP_POOL_POP, pool));
          else run_sync(cmd(0, core, OP_POOL_PUSH, pool, 64'(gaddr(0, 64'h3_0000
                                                                      + 64'(core * 64 + i) * 64))));
        end
      join_none
    end
    wait fork;

    // The same from the remote tile
    for (int i = 0; i < 4; i++) run_sync(cmd(1, i, OP_ENQ_PTR, ring, 64'hbeef_0000 + 64'(i)));
    for (int i = 0; i < 4; i++) run_sync(cmd(1, 7 - i, OP_DEQ_PTR, ring));
    check_end("local_ptr");
  endtask

  // (4) atomics and the ABA case
  task automatic test_atomics();
    aln_gaddr_t counter;
    aln_gaddr_t sem;
    aln_gaddr_t stack;
    aln_gaddr_t list;
    aln_gaddr_t nodes[8];
    aln_cmd_rec waiter;
    counter = make_line(1, 64'd100, 64'd7);
    sem = make_line(1, 64'd1, 64'd2);
    stack = make_line(1);
    list = make_line(1);
    foreach (nodes[i]) nodes[i] = make_line(1, 64'hdead);

    run_sync(cmd(0, 0, OP_FETCH_ADD, counter, 64'd5, 64'd0));
    run_sync(cmd(0, 1, OP_FETCH_ADD, counter, 64'd3, 64'd1));
    run_sync(cmd(0, 2, OP_CAS, counter, 64'd105, 64'd200, 64'd0));
    run_sync(cmd(0, 2, OP_CAS, counter, 64'd105, 64'd300, 64'd0));
    for (int c = 0; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        for (int i = 0; i < 8; i++) run_sync(cmd(core % 2, core, OP_FETCH_ADD, counter,
                                                 64'(core + 1), 64'd2));
      join_none
    end
    wait fork;

    // Semaphore: bound, empty, and a waiter released by a post
    run_sync(cmd(0, 0, OP_SEM_POST, sem));
    run_sync(cmd(0, 0, OP_SEM_POST, sem));
    run_sync(cmd(0, 1, OP_SEM_WAIT, sem));
    run_sync(cmd(0, 1, OP_SEM_WAIT, sem));
    run_sync(cmd(0, 1, OP_SEM_WAIT, sem));
    waiter = cmd(0, 2, OP_SEM_WAIT, sem, '0, '0, '0, 0, 1000);
    fork
      run_sync(waiter);
    join_none
    cycles(300);
    run_sync(cmd(1, 3, OP_SEM_POST, sem));
    wait fork;

    // Stack and list
    run_sync(cmd(0, 4, OP_STACK_POP, stack));
    for (int i = 0; i < 4; i++) run_sync(cmd(i % 2, 4, OP_STACK_PUSH, stack, 64'(nodes[i])));
    for (int i = 0; i < 2; i++) run_sync(cmd(0, 5, OP_STACK_POP, stack));
    run_sync(cmd(0, 6, OP_LIST_DEQ, list));
    for (int i = 4; i < 8; i++) run_sync(cmd(1, 6, OP_LIST_ENQ, list, 64'(nodes[i])));
    for (int i = 0; i < 5; i++) run_sync(cmd(0, 7, OP_LIST_DEQ, list));

    // ABA: pop, push back and pop again from another core within a few cycles
    fork
      begin
        aln_cmd_rec pop;
        pop = cmd(0, 0, OP_STACK_POP, stack);
        run_sync(pop);
        run_sync(cmd(0, 0, OP_STACK_PUSH, stack, pop.result0));
      end
      begin
        cycles($urandom_range(6));
        run_sync(cmd(0, 1, OP_STACK_POP, stack));
      end
      begin
        cycles($urandom_range(6));
        run_sync(cmd(1, 1, OP_STACK_POP, stack));
      end
    join
    check_end("atomics");
  endtask

  // (5) a domain without rights, also on a line cached for another domain
  task automatic test_denied();
    aln_gaddr_t counter;
    aln_gaddr_t ring;
    aln_gaddr_t open_region;
    aln_rights_t rights;
    counter = make_line(1, 64'd1);
    ring = make_ring(1, 2, 1'b0, 8, 0);
    open_region = alloc(1, 4096, 4096);

    // Core 7 of every tile runs in domain 1 with atomic, read and write rights on one page
    rights = '0;
    rights.atomic = 1'b1;
    rights.read = 1'b1;
    rights.write = 1'b1;
    model.add_window(1, open_region, open_region + 4095, rights);
    for (int t = 0; t < g_num_tiles; t++) begin
      model.core_domain[t * CoreSlots + 7] = 1;
      drivers[t].priv_write(PrivPage, PRIV_CORE_DOMAIN, 64'h1000_0000);
      drivers[t].priv_write(WindowPage, 12'(WindowsPerDomain * WindowStride), 64'(open_region));
      drivers[t].priv_write(WindowPage, 12'(WindowsPerDomain * WindowStride + 8),
                            64'(open_region + 4095));
      drivers[t].priv_write(WindowPage, 12'(WindowsPerDomain * WindowStride + 16), 64'(rights));
    end

    // Cache the lines for domain 0, then hit them from domain 1
    run_sync(cmd(0, 0, OP_FETCH_ADD, counter, 64'd1, 64'd0));
    run_sync(cmd(0, 0, OP_ENQ_PTR, ring, 64'h55));
    for (int t = 0; t < 2; t++) begin
      run_sync(cmd(t, 7, OP_FETCH_ADD, counter, 64'd100, 64'd0));
      run_sync(cmd(t, 7, OP_DEQ_PTR, ring));
      run_sync(cmd(t, 7, OP_DESC_INVALIDATE, counter));
    end
    run_sync(cmd(0, 1, OP_FETCH_ADD, counter, 64'd1, 64'd0));
    run_sync(cmd(1, 1, OP_DEQ_PTR, ring));

    // Inside the window the atomic works, a queue operation does not
    begin
      aln_gaddr_t in_window;
      in_window = open_region;
      poke64(in_window, 64'd9);
      for (int w = 1; w < WordsPerLine; w++) poke64(in_window + aln_gaddr_t'(8 * w), '0);
      run_sync(cmd(0, 7, OP_FETCH_ADD, in_window, 64'd1, 64'd0));
      run_sync(cmd(0, 7, OP_POOL_POP, in_window));
    end

    // Launch-time refusal of a source buffer outside the domain's read windows
    run_sync(cmd(0, 7, OP_ENQ, ring, 64'(gaddr(0, 64'h2000_0000)), '0, '0, 64));
    check_end("denied");
  endtask

  // (6) random traffic from many cores with backpressure everywhere
  task automatic test_random(int operations);
    aln_gaddr_t counters[$];
    aln_gaddr_t rings[$];
    aln_gaddr_t pools[$];
    g_ready_percent = 50;
    for (int t = 0; t < g_num_tiles; t++) begin
      counters.push_back(make_line(t, 64'(t * 1000)));
      rings.push_back(make_ring(t, 4, 1'b0, 8, 0));
      pools.push_back(make_pool(t, 8, 4, 128));
    end

    // Two overlapping ENQ_PTRs whose dequeues also overlap can take either order, and the
    // scoreboard keeps only one of them. The rings are drained below, so every value is checked
    // by its DEQ_PTR result and the dead slots are left out of the memory compare.
    foreach (rings[i]) begin
      aln_ring_desc_t desc;
      desc = aln_ring_desc_t'(model.rd_line(rings[i]));
      model.mask(desc.ring_base, 8 << desc.slots_log2);
    end
    for (int t = 0; t < g_num_tiles; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          for (int i = 0; i < operations; i++) begin
            aln_cmd_rec rec;
            int pick;
            int home;
            home = $urandom_range(g_num_tiles - 1);
            pick = $urandom_range(4);
            unique case (pick)
              0: rec = cmd(tile, core, OP_FETCH_ADD, counters[home], 64'($urandom_range(9, 1)),
                           64'd0);
              1: rec = cmd(tile, core, OP_ENQ_PTR, rings[home],
                           64'(tile * 65536 + core * 4096 + i));
              2: rec = cmd(tile, core, OP_DEQ_PTR, rings[home]);
              3: rec = cmd(tile, core, OP_POOL_POP, pools[home]);
              default: rec = cmd(tile, core, OP_POOL_PUSH, pools[home],
                                 64'(gaddr(home, 64'h4000_0000 + 64'(tile * 4096 + core * 256
                                                                      + i) * 64)));
            endcase
            if ($urandom_range(1) == 1) run_sync(rec);
            else launch_async(rec);
            cycles($urandom_range(20));
          end
        join_none
      end
    end
    wait fork;
    wait_all_done();

    // Drain the rings so that their order is observed
    foreach (rings[i]) for (int k = 0; k < 17; k++) run_sync(cmd(i, 0, OP_DEQ_PTR, rings[i]));
    check_end("random");
    g_ready_percent = 80;
  endtask

  // (7) injected SLVERR on reads and writes
  task automatic test_slverr();
    aln_gaddr_t ring;
    aln_gaddr_t ptr_ring;
    aln_gaddr_t bad_line;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_ring_desc_t desc;
    ring = make_ring(1, 2, 1'b1, 2048, 2);
    source = alloc(0, 2048 + 64) + 3;
    poke_random(source, 2048);

    // Read error mid-payload at the initiator: nothing published, buffer back in the pool
    g_read_err[line_of(source + 1000)] = 1'b1;
    run_sync(cmd(0, 0, OP_ENQ, ring, 64'(source), '0, '0, 2048));
    run_sync(cmd(0, 1, OP_DEQ_PTR, ring));
    g_read_err.delete();
    run_sync(cmd(0, 0, OP_ENQ, ring, 64'(source), '0, '0, 2048));
    destination = alloc(0, 2048 + 64) + 1;
    run_sync(cmd(0, 2, OP_DEQ, ring, 64'(destination), '0, '0, 2048));

    // Read error on a descriptor fill leaves the structure alone
    ptr_ring = make_ring(1, 2, 1'b0, 8, 0);
    g_read_err[line_of(ptr_ring)] = 1'b1;
    run_sync(cmd(0, 3, OP_ENQ_PTR, ptr_ring, 64'h77));
    g_read_err.delete();

    // Write error on a ring slot faults the handle until DESC_INVALIDATE
    bad_line = make_ring(1, 2, 1'b0, 8, 0);
    desc = aln_ring_desc_t'(model.rd_line(bad_line));
    g_write_err[line_of(desc.ring_base)] = 1'b1;
    run_sync(cmd(0, 4, OP_ENQ_PTR, bad_line, 64'h1));
    run_sync(cmd(0, 4, OP_ENQ_PTR, bad_line, 64'h2));
    run_sync(cmd(0, 4, OP_DESC_INVALIDATE, bad_line));
    g_write_err.delete();
    check_end("slverr");
  endtask

  // (8) reset in mid-traffic, then an access in the first cycle after reset
  task automatic test_reset_mid_traffic();
    aln_gaddr_t ring;
    logic [63:0] data[$];
    logic [1:0] resp;
    ring = make_ring(1, 3, 1'b1, 2048, 8);
    fork
      begin
        for (int c = 0; c < LocalCores; c++) begin
          automatic int core = c;
          fork
            forever begin
              aln_gaddr_t source;
              source = alloc(0, 2048 + 64) + aln_gaddr_t'(core);
              poke_random(source, 2048);
              run_sync(cmd(0, core, OP_ENQ, ring, 64'(source), '0, '0, 2048));
              run_sync(cmd(0, core, OP_DEQ_PTR, ring));
            end
          join_none
        end
        cycles(800 + $urandom_range(400));
        disable fork;
      end
    join
    for (int t = 0; t < g_num_tiles; t++) begin
      tile_reset_n[t] = 1'b0;
      drivers[t].running = 1'b0;
      drivers[t].clear();
    end
    mesh_reset_n = 1'b0;
    for (int t = 0; t < g_num_tiles; t++) router_up[t] = 1'b0;
    board.flush_epoch();
    model = new();
    board = new(model);
    model.add_window(0, '0, 48'hffff_ffff_ffff, aln_rights_t'(AllRights));
    cycles(10);
    mesh_reset_n = 1'b1;
    for (int t = 0; t < g_num_tiles; t++) router_up[t] = 1'b1;
    for (int t = g_num_tiles - 1; t >= 0; t--) tile_reset_n[t] = 1'b1;

    // First cycle after reset: nothing in flight, so the status read answers valid=0
    drivers[0].read(8'h01, drivers[0].page_addr(0, PG_SYNC_STATUS), 1, 1'b0, data, resp);
    if (resp != RESP_OKAY || data[0][63]) begin
      tb_error($sformatf("status read after reset answered resp %0d valid %0d", resp,
                         data[0][63]));
    end
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        configure_tile(tile);
      join_none
    end
    wait fork;
    for (int t = 0; t < g_num_tiles; t++) drivers[t].running = 1'b1;
    test_remote_payload(1'b0);
  endtask

  // (9) graph copy: acyclic, cyclic and shared children
  task automatic test_graph();
    aln_gaddr_t types;
    aln_gaddr_t objects[$];
    aln_gaddr_t pool;
    aln_cmd_rec rec;
    int sizes[3] = '{16, 32, 64};
    types = alloc(0, 3 * TypeEntryBytes, 128);
    for (int k = 0; k < 3; k++) begin
      aln_gaddr_t entry;
      entry = types + aln_gaddr_t'(k * TypeEntryBytes);
      for (int w = 0; w < 16; w++) mem_write64(entry + aln_gaddr_t'(8 * w), '0);
      mem_write64(entry, 64'(sizes[k]));
      // Word 0 is the type word; words 1 and up to 2 more hold pointers
      mem_write64(entry + 64, (k == 0) ? 64'b010 : (k == 1) ? 64'b0110 : 64'b1110);
    end

    // Twelve objects: a tree, a cycle back to the root and a shared child
    for (int i = 0; i < 12; i++) objects.push_back(alloc(0, 64, 64));
    foreach (objects[i]) begin
      int kind;
      kind = i % 3;
      mem_write64(objects[i], 64'(kind));
      for (int w = 1; w < sizes[kind] / 8; w++) begin
        mem_write64(objects[i] + aln_gaddr_t'(8 * w), 64'h1234_0000 + 64'(i * 16 + w));
      end
    end
    mem_write64(objects[0] + 8, 64'(objects[1]));
    mem_write64(objects[1] + 8, 64'(objects[2]));
    mem_write64(objects[1] + 16, 64'(objects[3]));
    mem_write64(objects[2] + 8, 64'(objects[4]));
    mem_write64(objects[2] + 16, 64'(objects[4]));
    mem_write64(objects[2] + 24, 64'(objects[0]));
    mem_write64(objects[3] + 8, 64'(objects[5]));
    mem_write64(objects[4] + 8, 64'(objects[5]));
    mem_write64(objects[4] + 16, 64'(objects[4]));
    mem_write64(objects[5] + 8, 64'(objects[5]));
    mem_write64(objects[5] + 16, 64'h0);
    mem_write64(objects[5] + 24, 64'(objects[1]));

    // The root and one child are still dirty in the L2 when the copy starts
    for (int k = 0; k < 2; k++) begin
      aln_gaddr_t line;
      line = line_of(objects[k]);
      for (int i = 0; i < LineBytes; i++) g_l2_dirty[line][8*i+:8] = mem_byte(objects[k]
                                                                        + aln_gaddr_t'(i));
      for (int i = 0; i < LineBytes; i++) g_mem[objects[k] + aln_gaddr_t'(i)] = 8'hcc;
    end
    pool = make_pool(1, 4, 2, 4096);
    rec = cmd(0, 0, OP_GRAPH_COPY, objects[0], 64'(pool), 64'(types), 64'd1);
    run_sync(rec);

    // With the flush bit set, the dirty source lines are written back before completion
    if (rec.status == ST_OK) foreach (g_l2_dirty[line]) begin
      tb_error($sformatf("graph: source line %h still dirty in the L2 after the copy",
                         line << LineOffsetWidth));
    end
    if (rec.status != ST_OK) begin
      tb_error($sformatf("graph copy completed %s", rec.status.name()));
    end else begin
      check_graph(objects[0], rec.result0[47:0], int'(rec.result1), types,
                  objects[0], objects[$] + 64);
    end
    board.records.delete();
  endtask

  // Walks source and copy together: same shape, same data, no pointer into the source
  task automatic check_graph(aln_gaddr_t root, aln_gaddr_t copy, int used, aln_gaddr_t types,
                             aln_gaddr_t source_low, aln_gaddr_t source_high);
    aln_gaddr_t to_copy[aln_gaddr_t];
    aln_gaddr_t from_copy[aln_gaddr_t];
    aln_gaddr_t work[$];
    int objects;
    to_copy[root] = copy;
    from_copy[copy] = root;
    work.push_back(root);
    objects = 0;
    while (work.size() > 0) begin
      aln_gaddr_t source;
      aln_gaddr_t target;
      logic [63:0] type_word;
      logic [63:0] map;
      int size;
      source = work.pop_front();
      target = to_copy[source];
      objects++;
      type_word = mem_read64(source);
      size = int'(mem_read64(types + aln_gaddr_t'(type_word[15:0] * TypeEntryBytes)) & 64'h1fff);
      map = mem_read64(types + aln_gaddr_t'(type_word[15:0] * TypeEntryBytes + 64));
      if (mem_read64(target) != type_word) begin
        tb_error($sformatf("graph: copy of %h has type %h", source, mem_read64(target)));
      end
      for (int w = 1; w < size / 8; w++) begin
        logic [63:0] original;
        logic [63:0] copied;
        original = mem_read64(source + aln_gaddr_t'(8 * w));
        copied = mem_read64(target + aln_gaddr_t'(8 * w));
        if (!map[w]) begin
          if (copied != original) begin
            tb_error($sformatf("graph: word %0d of %h copied as %h, expected %h", w, source,
                               copied, original));
          end
          continue;
        end
        if (original == 0) begin
          if (copied != 0) tb_error($sformatf("graph: null pointer of %h copied as %h", source,
                                              copied));
          continue;
        end
        if (copied >= 64'(source_low) && copied < 64'(source_high)) begin
          tb_error($sformatf("graph: copy of %h points into the source at %h", source, copied));
        end
        if (copied < 64'(copy) || copied >= 64'(copy) + 64'(used)) begin
          tb_error($sformatf("graph: pointer %h of %h leaves the output", copied, source));
        end
        if (to_copy.exists(original[47:0])) begin
          if (to_copy[original[47:0]] != copied[47:0]) begin
            tb_error($sformatf("graph: %h copied twice (%h and %h)", original,
                               to_copy[original[47:0]], copied));
          end
        end else begin
          if (from_copy.exists(copied[47:0])) begin
            tb_error($sformatf("graph: two objects share copy %h", copied));
          end
          to_copy[original[47:0]] = copied[47:0];
          from_copy[copied[47:0]] = original[47:0];
          work.push_back(original[47:0]);
        end
      end
    end
    $display("graph: %0d objects checked, %0d bytes used", objects, used);
  endtask

  // (10) hot queue: producers on every other tile, ENQ_PTR on one resident ring
  task automatic test_hot_queue(int per_core);
    aln_gaddr_t ring;
    aln_ring_desc_t desc;
    longint unsigned first_done;
    longint unsigned last_done;
    int completions;
    int producers;
    int next_seq[int];
    g_mem_fixed_latency = 100;
    ring = make_ring(0, 12, 1'b0, 8, 0);
    run_sync(cmd(0, 0, OP_DEQ_PTR, ring));
    producers = 0;
    first_done = 0;
    last_done = 0;
    completions = 0;
    for (int t = 1; t < g_num_tiles; t++) begin
      for (int c = 0; c < 4; c++) begin
        automatic int tile = t;
        automatic int core = c;
        producers++;
        fork
          for (int i = 0; i < per_core; i++) begin
            aln_cmd_rec rec;
            rec = cmd(tile, core, OP_ENQ_PTR, ring, 64'(tile * 65536 + core * 4096 + i));
            launch_async(rec);
          end
        join_none
      end
    end
    wait fork;
    wait_all_done();
    foreach (board.records[i]) begin
      if (board.records[i].opcode != OP_ENQ_PTR) continue;
      if (board.records[i].status != ST_OK) begin
        tb_error($sformatf("hot queue: %s completed %s", board.records[i].describe(),
                           board.records[i].status.name()));
      end
      completions++;
      if (first_done == 0 || board.records[i].complete_time < first_done) begin
        first_done = board.records[i].complete_time;
      end
      if (board.records[i].complete_time > last_done) last_done = board.records[i].complete_time;
    end
    $display("hot queue: %0d producers, %0d enqueues in %0d cycles, %0.2f cycles each",
             producers, completions, last_done - first_done,
             real'(last_done - first_done) / real'(completions - 1));
    if (real'(last_done - first_done) / real'(completions - 1) > 8.0) begin
      tb_error("hot queue: slower than one enqueue per 8 cycles");
    end

    // The ring must hold every value once, in order per producer
    board.records.delete();
    run_sync(cmd(0, 0, OP_DESC_FLUSH, ring));
    board.records.delete();
    desc = aln_ring_desc_t'({mem_read64(ring + 56), mem_read64(ring + 48), mem_read64(ring + 40),
                             mem_read64(ring + 32), mem_read64(ring + 24), mem_read64(ring + 16),
                             mem_read64(ring + 8), mem_read64(ring)});
    if (desc.tail - desc.head != 32'(completions)) begin
      tb_error($sformatf("hot queue: ring holds %0d, expected %0d", desc.tail - desc.head,
                         completions));
    end
    for (logic [31:0] i = desc.head; i != desc.tail; i++) begin
      logic [63:0] value;
      int producer;
      value = mem_read64(desc.ring_base + aln_gaddr_t'({i[11:0], 3'b000}));
      producer = int'(value >> 12);
      if (!next_seq.exists(producer)) next_seq[producer] = 0;
      if (int'(value & 64'hfff) != next_seq[producer]) begin
        tb_error($sformatf("hot queue: producer %0h value %0d out of order (expected %0d)",
                           producer, value & 64'hfff, next_seq[producer]));
      end
      next_seq[producer] = int'(value & 64'hfff) + 1;
    end
    g_mem_fixed_latency = 0;
  endtask

  // Shared helpers of the corner-case tests

  task automatic set_domain_one(int first_core, aln_rights_t rights, aln_gaddr_t base,
                                aln_gaddr_t limit);
    logic [63:0] domains;
    domains = '0;
    for (int c = first_core; c < LocalCores; c++) domains[4*c+:4] = 4'd1;
    model.add_window(1, base, limit, rights);
    for (int t = 0; t < g_num_tiles; t++) begin
      for (int c = first_core; c < LocalCores; c++) model.core_domain[t * CoreSlots + c] = 1;
      drivers[t].priv_write(PrivPage, PRIV_CORE_DOMAIN, domains);
      drivers[t].priv_write(WindowPage, 12'(WindowsPerDomain * WindowStride), 64'(base));
      drivers[t].priv_write(WindowPage, 12'(WindowsPerDomain * WindowStride + 8), 64'(limit));
      drivers[t].priv_write(WindowPage, 12'(WindowsPerDomain * WindowStride + 16), 64'(rights));
    end
  endtask

  function automatic aln_line_t mem_line(aln_gaddr_t handle);
    aln_line_t line;
    for (int w = 0; w < WordsPerLine; w++) line[64*w+:64] = mem_read64(handle + aln_gaddr_t'(8 * w));
    return line;
  endfunction

  function automatic void expect_status(aln_cmd_rec rec, aln_status_e status, string label);
    if (rec.status != status) begin
      tb_error($sformatf("%s: %s completed %s, expected %s", label, rec.describe(),
                         rec.status.name(), status.name()));
    end
  endfunction

  // ABA on a linked stack and on a pool, with the second pop swept 0 to 5 cycles later
  task automatic test_aba();
    aln_gaddr_t stack;
    aln_gaddr_t pool;
    aln_gaddr_t nodes[4];
    stack = make_line(1);
    pool = make_pool(1, 4, 3, 256);
    foreach (nodes[i]) nodes[i] = make_line(1, 64'hdead);
    foreach (nodes[i]) run_sync(cmd(1, 0, OP_STACK_PUSH, stack, 64'(nodes[i])));
    for (int offset = 0; offset < 6; offset++) begin
      fork
        begin
          aln_cmd_rec pop;
          pop = cmd(0, 0, OP_STACK_POP, stack);
          run_sync(pop);
          run_sync(cmd(0, 0, OP_STACK_PUSH, stack, pop.result0));
        end
        begin
          cycles(offset);
          run_sync(cmd(1, 1, OP_STACK_POP, stack));
        end
        begin
          aln_cmd_rec pop;
          pop = cmd(1, 2, OP_POOL_POP, pool);
          run_sync(pop);
          run_sync(cmd(1, 2, OP_POOL_PUSH, pool, pop.result0));
        end
        begin
          cycles(offset);
          run_sync(cmd(0, 3, OP_POOL_POP, pool));
        end
      join
      run_sync(cmd(1, 4, OP_STACK_PUSH, stack, 64'(nodes[offset % 4])));
      run_sync(cmd(1, 4, OP_POOL_PUSH, pool, 64'(gaddr(1, 64'h5000_0000 + 64'(offset) * 256))));
      void'(board.check_all("aba"));
    end
    for (int i = 0; i < 6; i++) run_sync(cmd(0, 5, OP_STACK_POP, stack));
    for (int i = 0; i < 5; i++) run_sync(cmd(0, 6, OP_POOL_POP, pool));
    check_end("aba");
  endtask

  // Waiters parked across DESC_FLUSH stay parked; DESC_INVALIDATE completes them CANCELLED
  task automatic test_park_flush();
    aln_gaddr_t ring;
    aln_gaddr_t pool;
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    ring = make_ring(1, 2, 1'b0, 8, 0, 4);
    pool = make_pool(1, 4, 0, 128, 4);
    run_sync(cmd(1, 0, OP_DEQ_PTR, ring));
    run_sync(cmd(1, 0, OP_POOL_POP, pool));

    // Flush keeps them
    waiters.push_back(cmd(0, 1, OP_DEQ_PTR, ring, '0, '0, '0, 0, 2000));
    waiters.push_back(cmd(1, 2, OP_DEQ_PTR, ring, '0, '0, '0, 0, 2000));
    waiters.push_back(cmd(0, 3, OP_POOL_POP, pool, '0, '0, '0, 0, 2000));
    foreach (waiters[i]) launch_async(waiters[i]);
    cycles(400);
    run_sync(cmd(1, 4, OP_DESC_FLUSH, ring));
    run_sync(cmd(0, 4, OP_DESC_FLUSH, pool));
    run_sync(cmd(1, 4, OP_FLUSH_ALL, ring));
    cycles(200);
    foreach (waiters[i]) begin
      if (waiters[i].done) begin
        tb_error($sformatf("park_flush: %s completed %s across a flush", waiters[i].describe(),
                           waiters[i].status.name()));
      end
    end
    run_sync(cmd(0, 5, OP_ENQ_PTR, ring, 64'h111));
    run_sync(cmd(0, 5, OP_ENQ_PTR, ring, 64'h222));
    run_sync(cmd(1, 5, OP_POOL_PUSH, pool, 64'(gaddr(1, 64'h5100_0000))));
    wait_all_done();
    foreach (waiters[i]) expect_status(waiters[i], ST_OK, "park_flush");
    void'(board.check_all("park_flush"));

    // Invalidate cancels them
    waiters.delete();
    waiters.push_back(cmd(0, 1, OP_DEQ_PTR, ring, '0, '0, '0, 0, 2000));
    waiters.push_back(cmd(1, 2, OP_DEQ_PTR, ring, '0, '0, '0, 0, 2000));
    waiters.push_back(cmd(0, 3, OP_POOL_POP, pool, '0, '0, '0, 0, 2000));
    foreach (waiters[i]) launch_async(waiters[i]);
    cycles(400);
    rec = cmd(1, 4, OP_DESC_INVALIDATE, ring);
    run_sync(rec);
    expect_status(rec, ST_OK, "park_flush");
    rec = cmd(1, 4, OP_DESC_INVALIDATE, pool);
    run_sync(rec);
    expect_status(rec, ST_OK, "park_flush");
    wait_all_done();
    foreach (waiters[i]) expect_status(waiters[i], ST_CANCELLED, "park_flush");
    run_sync(cmd(0, 5, OP_ENQ_PTR, ring, 64'h333));
    run_sync(cmd(1, 6, OP_DEQ_PTR, ring));
    check_end("park_flush");
  endtask

  // Read error in the middle of a 2,048-byte sync remote ENQ source
  task automatic test_enq_read_error();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_ring_desc_t desc;
    aln_cmd_rec rec;
    ring = make_ring(1, 2, 1'b1, 2048, 2);
    source = alloc(0, 2048 + 64) + 5;
    poke_random(source, 2048);
    g_read_err[line_of(source + 1024)] = 1'b1;
    rec = cmd(0, 0, OP_ENQ, ring, 64'(source), '0, '0, 2048);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "enq_read_error");
    g_read_err.delete();

    // The pool is full again and nothing was published
    run_sync(cmd(1, 1, OP_DESC_FLUSH, ring));
    desc = aln_ring_desc_t'(mem_line(ring));
    if (desc.pool_top != 2 || desc.pending != 0 || desc.tail != desc.head) begin
      tb_error($sformatf("enq_read_error: pool top %0d pending %0d published %0d after the error",
                         desc.pool_top, desc.pending, desc.tail - desc.head));
    end
    rec = cmd(0, 2, OP_DEQ, ring, 64'(alloc(0, 2048)), '0, '0, 2048);
    run_sync(rec);
    expect_status(rec, ST_EMPTY, "enq_read_error");

    // Both buffers still serve
    for (int i = 0; i < 2; i++) run_sync(cmd(0, 3, OP_ENQ, ring, 64'(source), '0, '0, 2048));
    for (int i = 0; i < 2; i++) begin
      destination = alloc(0, 2048 + 64) + 3;
      rec = cmd(0, 4, OP_DEQ, ring, 64'(destination), '0, '0, 2048);
      run_sync(rec);
      expect_status(rec, ST_OK, "enq_read_error");
    end
    check_end("enq_read_error");
  endtask

  // A denied domain on lines cached for domain 0: DENIED, and domain 0 sees them unchanged
  task automatic test_denied_cached();
    aln_gaddr_t counter;
    aln_gaddr_t ring;
    aln_gaddr_t pool;
    aln_gaddr_t open_region;
    aln_rights_t rights;
    aln_line_t saved[3];
    aln_gaddr_t lines[3];
    aln_cmd_rec rec;
    counter = make_line(1, 64'd40);
    ring = make_ring(1, 2, 1'b0, 8, 0);
    pool = make_pool(1, 4, 2, 64);
    open_region = alloc(1, 4096, 4096);
    rights = '1;
    set_domain_one(7, rights, open_region, open_region + 4095);

    run_sync(cmd(0, 0, OP_FETCH_ADD, counter, 64'd2, 64'd0));
    run_sync(cmd(0, 0, OP_ENQ_PTR, ring, 64'h55));
    run_sync(cmd(0, 0, OP_POOL_POP, pool));
    lines = '{counter, ring, pool};
    foreach (lines[i]) saved[i] = mem_line(lines[i]);
    for (int t = 0; t < 2; t++) begin
      aln_opcode_e ops[7] = '{OP_FETCH_ADD, OP_CAS, OP_DEQ_PTR, OP_ENQ_PTR, OP_POOL_PUSH,
                              OP_DESC_FLUSH, OP_DESC_INVALIDATE};
      foreach (ops[k]) begin
        rec = cmd(t, 7, ops[k], k < 2 ? counter : k < 4 ? ring : k == 4 ? pool : lines[t + 1],
                  64'(open_region), 64'd1);
        run_sync(rec);
        expect_status(rec, ST_DENIED, "denied_cached");
      end
    end
    foreach (lines[i]) begin
      if (mem_line(lines[i]) != saved[i]) begin
        tb_error($sformatf("denied_cached: line %h changed in memory", lines[i]));
      end
    end
    rec = cmd(1, 1, OP_FETCH_ADD, counter, 64'd1, 64'd0);
    run_sync(rec);
    if (rec.result0 != 64'd42) tb_error($sformatf("denied_cached: counter read %0d", rec.result0));
    rec = cmd(1, 1, OP_DEQ_PTR, ring);
    run_sync(rec);
    if (rec.result0 != 64'h55) tb_error($sformatf("denied_cached: ring gave %h", rec.result0));
    rec = cmd(0, 1, OP_POOL_POP, pool);
    run_sync(rec);
    expect_status(rec, ST_OK, "denied_cached");
    check_end("denied_cached");
  endtask

  // Second review S1: a parked payload ENQ must not hold back an ENQ_PTR of the popped buffer
  task automatic test_wait_buffer();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_cmd_rec pop;
    aln_cmd_rec waiter;
    aln_cmd_rec publish;
    aln_cmd_rec take;
    ring = make_ring(1, 2, 1'b1, 256, 1, 4);
    source = alloc(0, 256 + 64) + 1;
    poke_random(source, 256);
    pop = cmd(1, 0, OP_POOL_POP, ring);
    run_sync(pop);
    expect_status(pop, ST_OK, "wait_buffer");
    waiter = cmd(0, 1, OP_ENQ, ring, 64'(source), '0, '0, 256, 3000);
    launch_async(waiter);
    cycles(300);
    publish = cmd(1, 0, OP_ENQ_PTR, ring, (64'd256 << SlotLengthLsb) | pop.result0);
    run_sync(publish);
    expect_status(publish, ST_OK, "wait_buffer");
    if (publish.complete_time - publish.launch_time > 2000) begin
      tb_error($sformatf("wait_buffer: ENQ_PTR took %0d cycles behind the parked ENQ",
                         publish.complete_time - publish.launch_time));
    end
    if (waiter.done) tb_error("wait_buffer: the parked ENQ completed without a buffer");
    take = cmd(0, 2, OP_DEQ_PTR, ring);
    run_sync(take);
    expect_status(take, ST_OK, "wait_buffer");
    if (take.result0 != publish.operand0) begin
      tb_error($sformatf("wait_buffer: DEQ_PTR gave %h, expected %h", take.result0,
                         publish.operand0));
    end

    // Returning the buffer wakes the parked ENQ
    run_sync(cmd(1, 3, OP_POOL_PUSH, ring, pop.result0));
    wait_all_done();
    expect_status(waiter, ST_OK, "wait_buffer");
    run_sync(cmd(0, 4, OP_DEQ, ring, 64'(alloc(0, 256 + 64) + 2), '0, '0, 256));
    check_end("wait_buffer");
  endtask

  // Second review S2: a descriptor of domain 1 whose ring lies in domain 0's memory
  task automatic test_window_pointer();
    aln_gaddr_t open_region;
    aln_gaddr_t ring;
    aln_gaddr_t pool;
    aln_gaddr_t foreign;
    aln_ring_desc_t desc;
    aln_pool_desc_t pool_desc;
    aln_rights_t rights;
    aln_cmd_rec rec;
    open_region = alloc(1, 4096, 4096);
    rights = '1;
    set_domain_one(6, rights, open_region, open_region + 4095);
    foreign = alloc(1, 256, 64);
    for (int i = 0; i < 32; i++) poke64(foreign + aln_gaddr_t'(8 * i), 64'hf00d_0000 + 64'(i));

    // Ring and pool descriptors in domain 1's window, arrays in domain 0's memory
    ring = open_region;
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagInline] = 1'b1;
    desc.elem_bytes = LengthWidth'(8);
    desc.slots_log2 = 5'd2;
    desc.ring_base = foreign;
    desc.tail = 32'd2;
    desc.pool_high = 16'hffff;
    desc.queue_high = 16'hffff;
    poke_line(ring, aln_line_t'(desc));
    model.mask(ring + 56, 8);
    pool = open_region + 64;
    pool_desc = '0;
    pool_desc.kind = DESC_POOL;
    pool_desc.buffer_bytes = LengthWidth'(64);
    pool_desc.base = foreign + 128;
    pool_desc.capacity = 32'd8;
    pool_desc.top = 32'd4;
    pool_desc.pool_high = 16'hffff;
    poke_line(pool, aln_line_t'(pool_desc));
    model.mask(pool + 24 + 3, 1);
    for (int t = 0; t < 2; t++) begin
      aln_opcode_e ops[4] = '{OP_ENQ_PTR, OP_DEQ_PTR, OP_POOL_PUSH, OP_POOL_POP};
      foreach (ops[k]) begin
        // The pushed buffer is a legal one of domain 1, so only the array is at fault
        rec = cmd(t, 6, ops[k], k < 2 ? ring : pool,
                  k == 2 ? 64'(open_region + 1024) : 64'h0bad_0bad);
        run_sync(rec);
        expect_status(rec, ST_DENIED, "window_pointer");
      end
    end
    check_end("window_pointer");
    for (int i = 0; i < 32; i++) begin
      if (mem_read64(foreign + aln_gaddr_t'(8 * i)) != 64'hf00d_0000 + 64'(i)) begin
        tb_error($sformatf("window_pointer: domain 0 word %0d changed", i));
      end
    end
  endtask

  // Second review S4: parked dequeues of two domains fill the table; enqueues still get in
  task automatic test_parked_full();
    aln_gaddr_t rings[4];
    aln_cmd_rec waiters[$];
    aln_cmd_rec rec;
    int woken;
    set_domain_one(4, aln_rights_t'(AllRights), '0, 48'hffff_ffff_ffff);
    for (int t = 0; t < g_num_tiles; t++) drivers[t].priv_write(PrivPage, PRIV_DOM_QUOTA, 64'h0a0a);
    foreach (rings[i]) rings[i] = make_ring(1, 4, 1'b0, 8, 0, 16);
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        rec = cmd(t, c, OP_DEQ_PTR, rings[(c / 4) * 2 + t], '0, '0, '0, 0, 4000);
        waiters.push_back(rec);
        launch_async(rec);
      end
    end
    cycles(1500);
    for (int c = 0; c < LocalCores; c++) begin
      for (int t = 0; t < 2; t++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          begin
            aln_cmd_rec put;
            put = cmd(tile, core, OP_ENQ_PTR, rings[(core / 4) * 2 + tile],
                      64'(tile * 256 + core));
            run_sync(put);
            expect_status(put, ST_OK, "parked_full");
          end
        join_none
      end
    end
    wait fork;
    wait_all_done();
    woken = 0;
    foreach (waiters[i]) begin
      if (waiters[i].status == ST_TIMEOUT) begin
        tb_error($sformatf("parked_full: %s timed out", waiters[i].describe()));
      end
      if (waiters[i].status == ST_OK) woken++;
    end
    $display("parked_full: %0d of %0d dequeues got an element", woken, waiters.size());
    foreach (rings[i]) for (int k = 0; k < 4; k++) run_sync(cmd(1, 0, OP_DEQ_PTR, rings[i]));
    check_end("parked_full");
  endtask

  // Second review S5: a remote DEQ completes only with its bytes in memory; a write error
  task automatic test_deq_write_ack();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_cmd_rec rec;
    int sizes[3] = '{128, 2048, 4096};
    ring = make_ring(1, 3, 1'b1, 4096, 4);
    g_mem_fixed_latency = 100;
    foreach (sizes[i]) begin
      source = alloc(0, sizes[i] + 64) + aln_gaddr_t'(i);
      poke_random(source, sizes[i]);
      run_sync(cmd(0, 0, OP_ENQ, ring, 64'(source), '0, '0, sizes[i]));
      destination = alloc(0, sizes[i] + 64) + aln_gaddr_t'(3 + i);
      poke_random(destination, sizes[i]);
      rec = cmd(0, 1, OP_DEQ, ring, 64'(destination), '0, '0, sizes[i]);
      run_sync(rec);
      expect_status(rec, ST_OK, "deq_write_ack");
      // Read at completion, before anything else runs
      for (int b = 0; b < sizes[i]; b++) begin
        if (mem_byte(destination + aln_gaddr_t'(b)) != mem_byte(source + aln_gaddr_t'(b))) begin
          tb_error($sformatf("deq_write_ack: byte %0d of %0d not in memory at completion", b,
                             sizes[i]));
          break;
        end
      end
    end
    g_mem_fixed_latency = 0;

    // Write error at the destination
    source = alloc(0, 2048 + 64) + 7;
    poke_random(source, 2048);
    run_sync(cmd(0, 0, OP_ENQ, ring, 64'(source), '0, '0, 2048));
    destination = alloc(0, 2048 + 64) + 9;
    g_write_err[line_of(destination + 700)] = 1'b1;
    rec = cmd(0, 2, OP_DEQ, ring, 64'(destination), '0, '0, 2048);
    run_sync(rec);
    expect_status(rec, ST_MEM_ERROR, "deq_write_ack");
    g_write_err.delete();
    rec = cmd(0, 3, OP_DEQ, ring, 64'(destination), '0, '0, 2048);
    run_sync(rec);
    expect_status(rec, ST_EMPTY, "deq_write_ack");
    check_end("deq_write_ack");
  endtask

  // Payload traffic both ways, then every link credit must be back at the mesh
  task automatic link_traffic_and_credits(string label);
    aln_gaddr_t ring[2];
    for (int home = 0; home < 2; home++) ring[home] = make_ring(home, 3, 1'b1, 2048, 8);
    for (int k = 0; k < 4; k++) begin
      for (int initiator = 0; initiator < 2; initiator++) begin
        automatic int tile = initiator;
        automatic int index = k;
        fork
          begin
            aln_gaddr_t source;
            aln_gaddr_t destination;
            source = alloc(tile, 2048 + 64) + aln_gaddr_t'(index);
            poke_random(source, 2048);
            run_sync(cmd(tile, index, OP_ENQ, ring[1 - tile], 64'(source), '0, '0, 2048));
            destination = alloc(tile, 2048 + 64) + aln_gaddr_t'(index + 1);
            run_sync(cmd(tile, index + 4, OP_DEQ, ring[1 - tile], 64'(destination), '0, '0,
                         2048));
          end
        join_none
      end
    end
    wait fork;
    check_end(label);
    cycles(200);
    for (int t = 0; t < g_num_tiles; t++) begin
      for (int c = 0; c < VcCount; c++) begin
        if (!g_link_credits.exists(t * 4 + c) || g_link_credits[t * 4 + c] != RxBufferFlits) begin
          tb_error($sformatf("%s: tile %0d holds back %0d class %0d credits", label, t,
                             RxBufferFlits - (g_link_credits.exists(t * 4 + c)
                                              ? g_link_credits[t * 4 + c] : 0), c));
        end
      end
    end
  endtask

  // Engines and mesh partners released apart, in both orders
  task automatic restart_apart(bit engine_first);
    for (int t = 0; t < g_num_tiles; t++) begin
      tile_reset_n[t] = 1'b0;
      router_up[t] = 1'b0;
      drivers[t].running = 1'b0;
      drivers[t].clear();
    end
    mesh_reset_n = 1'b0;
    board.flush_epoch();
    cycles(5);
    mesh_reset_n = 1'b1;
    cycles(2);
    // Tile 0 in the chosen order, tile 1 in the other
    if (engine_first) tile_reset_n[0] = 1'b1;
    else router_up[0] = 1'b1;
    if (engine_first) router_up[1] = 1'b1;
    else tile_reset_n[1] = 1'b1;
    cycles(9);
    tile_reset_n[0] = 1'b1;
    router_up[0] = 1'b1;
    tile_reset_n[1] = 1'b1;
    router_up[1] = 1'b1;
    cycles(2);
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        configure_tile(tile);
      join_none
    end
    wait fork;
    for (int t = 0; t < g_num_tiles; t++) drivers[t].running = 1'b1;
  endtask

  task automatic test_link_reset();
    restart_apart(1'b1);
    link_traffic_and_credits("link_reset engine first");
    restart_apart(1'b0);
    link_traffic_and_credits("link_reset partner first");
  endtask

  // Three-object graph of one type on a tile: a root, a child and a cycle back to the root
  function automatic aln_gaddr_t make_small_graph(int tile, output aln_gaddr_t types,
                                                  output aln_gaddr_t high);
    aln_gaddr_t objects[3];
    types = alloc(tile, TypeEntryBytes, 128);
    for (int w = 0; w < 16; w++) mem_write64(types + aln_gaddr_t'(8 * w), '0);
    mem_write64(types, 64'd32);
    mem_write64(types + 64, 64'b0110);
    foreach (objects[i]) objects[i] = alloc(tile, 64, 64);
    foreach (objects[i]) begin
      mem_write64(objects[i], 64'h0);
      mem_write64(objects[i] + 24, 64'h5eed_0000 + 64'(i));
    end
    mem_write64(objects[0] + 8, 64'(objects[1]));
    mem_write64(objects[0] + 16, 64'(objects[2]));
    mem_write64(objects[1] + 8, 64'(objects[2]));
    mem_write64(objects[1] + 16, 64'h0);
    mem_write64(objects[2] + 8, 64'(objects[0]));
    mem_write64(objects[2] + 16, 64'(objects[2]));
    high = objects[2] + 64;
    return objects[0];
  endfunction

  // Counterexamples of the protocol and pipeline models
  task automatic test_model_cases();
    aln_gaddr_t ring;
    aln_gaddr_t roots[2];
    aln_gaddr_t types[2];
    aln_gaddr_t highs[2];
    aln_gaddr_t pools[2];
    aln_cmd_rec copies[2];
    aln_ring_desc_t desc;
    aln_gaddr_t new_base;
    aln_cmd_rec rec;
    ring = make_ring(1, 5, 1'b0, 8, 0);

    // Two sources allocate on one ring back to back, then pairs swept by 0 to 5 cycles
    for (int offset = 0; offset < 6; offset++) begin
      for (int pair = 0; pair < 2; pair++) begin
        automatic int delay = offset;
        automatic int first = pair;
        fork
          run_sync(cmd(first, 0, OP_ENQ_PTR, ring, 64'(16'ha000 + offset * 16 + pair * 2)));
          begin
            cycles(delay);
            run_sync(cmd(1 - first, 1, OP_ENQ_PTR, ring,
                         64'(16'ha000 + offset * 16 + pair * 2 + 1)));
          end
        join
      end
      for (int k = 0; k < 4; k++) run_sync(cmd(1, 2, OP_DEQ_PTR, ring));
    end
    void'(board.check_all("model_cases"));

    // Invalidate, rewrite in memory, then ENQ_PTR lands at the rewritten tail
    run_sync(cmd(1, 3, OP_ENQ_PTR, ring, 64'h1111));
    rec = cmd(1, 3, OP_DESC_INVALIDATE, ring);
    run_sync(rec);
    void'(board.check_all("model_cases"));
    desc = aln_ring_desc_t'(model.rd_line(ring));
    new_base = alloc(1, 8 << desc.slots_log2, 64);
    for (int i = 0; i < (1 << desc.slots_log2); i++) poke64(new_base + aln_gaddr_t'(8 * i), '0);
    desc.ring_base = new_base;
    desc.head = 32'd7;
    desc.tail = 32'd7;
    desc.pending = '0;
    poke_line(ring, aln_line_t'(desc));
    rec = cmd(1, 3, OP_ENQ_PTR, ring, 64'h2222);
    run_sync(rec);
    run_sync(cmd(1, 4, OP_DESC_FLUSH, ring));
    if (mem_read64(new_base + 8 * 7) != 64'h2222) begin
      tb_error($sformatf("model_cases: rewritten slot 7 holds %h", mem_read64(new_base + 8 * 7)));
    end
    check_end("model_cases");

    // Graph copies crossing between the tiles at once, with both tables busy
    for (int t = 0; t < 2; t++) begin
      roots[t] = make_small_graph(t, types[t], highs[t]);
      pools[t] = make_pool(t, 2, 1, 1024);
    end
    for (int t = 0; t < 2; t++) begin
      automatic int tile = t;
      for (int c = 2; c < LocalCores; c++) begin
        automatic int core = c;
        fork
          for (int i = 0; i < 6; i++) run_sync(cmd(tile, core, OP_FETCH_ADD, make_line(tile),
                                                   64'd1, 64'd0));
        join_none
      end
      copies[t] = cmd(t, 0, OP_GRAPH_COPY, roots[t], 64'(pools[1 - t]), 64'(types[t]), 64'd0);
      fork
        run_sync(copies[tile]);
      join_none
    end
    wait fork;
    for (int t = 0; t < 2; t++) begin
      expect_status(copies[t], ST_OK, "model_cases");
      if (copies[t].status == ST_OK) begin
        check_graph(roots[t], copies[t].result0[47:0], int'(copies[t].result1), types[t],
                    roots[t], highs[t]);
      end
    end
    board.records.delete();
  endtask

  // Traffic of the reset tests, stopped by group
  bit traffic_on[string];
  int traffic_live[string];
  string traffic_groups[$];

  // A loop names its group by index, because Verilator shares the string arguments of tasks
  // started by fork-join_none, and every loop would then see the group of the last one
  function automatic int traffic_group_index(string group);
    foreach (traffic_groups[i]) if (traffic_groups[i] == group) return i;
    traffic_groups.push_back(group);
    return traffic_groups.size() - 1;
  endfunction

  // Payload ENQ, DEQ_PTR of whatever is at the head, and the buffer pushed back to the pool
  task automatic payload_loop(int group, int tile, int core, aln_gaddr_t ring, int bytes);
    traffic_live[traffic_groups[group]]++;
    while (traffic_on[traffic_groups[group]]) begin
      aln_gaddr_t source;
      aln_cmd_rec deq;
      source = alloc(tile, bytes + 64) + aln_gaddr_t'(core);
      poke_random(source, bytes);
      run_sync(cmd(tile, core, OP_ENQ, ring, 64'(source), '0, '0, bytes));
      deq = cmd(tile, core, OP_DEQ_PTR, ring);
      run_sync(deq);
      if (deq.done && deq.status == ST_OK) begin
        run_sync(cmd(tile, core, OP_POOL_PUSH, ring, 64'(deq.result0[47:0])));
      end
    end
    traffic_live[traffic_groups[group]]--;
  endtask

  task automatic start_traffic(string group, int tile, int first_core, int cores,
                               aln_gaddr_t ring);
    int index;
    index = traffic_group_index(group);
    traffic_on[group] = 1'b1;
    if (!traffic_live.exists(group)) traffic_live[group] = 0;
    for (int c = first_core; c < first_core + cores; c++) begin
      automatic int core = c;
      fork
        payload_loop(index, tile, core, ring, 1024);
      join_none
    end
  endtask

  task automatic stop_traffic(string group);
    int waited;
    traffic_on[group] = 1'b0;
    waited = 0;
    while (traffic_live[group] > 0 && waited < 200000) begin
      cycles(16);
      waited += 16;
    end
    if (traffic_live[group] > 0) begin
      tb_error($sformatf("%s: %0d traffic loops never finished", group, traffic_live[group]));
    end
  endtask

  // Completion queues zeroed so that entries from before a reset never look new
  task automatic clear_cq(int tile);
    for (int c = 0; c < LocalCores; c++) begin
      for (int i = 0; i < (1 << CqBytesLog2) * 16; i += 8) begin
        mem_write64(drivers[tile].cq_base(c) + aln_gaddr_t'(i), 64'h0);
      end
    end
  endtask

  task automatic check_link_credits(string label);
    for (int t = 0; t < g_num_tiles; t++) begin
      for (int c = 0; c < VcCount; c++) begin
        if (!g_link_credits.exists(t * 4 + c) || g_link_credits[t * 4 + c] != RxBufferFlits) begin
          tb_error($sformatf("%s: tile %0d holds back %0d class %0d credits", label, t,
                             RxBufferFlits - (g_link_credits.exists(t * 4 + c)
                                              ? g_link_credits[t * 4 + c] : 0), c));
        end
      end
    end
  endtask

  // SYNC_STATUS read on the first clock edge after the tile's reset is released. Nothing is in
  // flight, so it must answer at once with valid=0.
  task automatic first_cycle_status(int tile, string label);
    logic [63:0] data[$];
    logic [1:0] resp;
    drivers[tile].reset_release();
    drivers[tile].read(8'h02, drivers[tile].page_addr(0, PG_SYNC_STATUS), 1, 1'b0, data, resp);
    if (resp != RESP_OKAY || data[0][63]) begin
      tb_error($sformatf("%s: status read after reset answered resp %0d valid %0d", label, resp,
                         data[0][63]));
    end
  endtask

  task automatic reconfigure(int tile);
    clear_cq(tile);
    configure_tile(tile);
    drivers[tile].running = 1'b1;
  endtask

  // One tile's engine reset alone. Traffic to and from it is quiesced and its descriptors are
  // flushed first, while the other tile keeps its own local traffic running through the reset.
  task automatic engine_reset_alone(int which);
    string label;
    string local_group[2];
    aln_gaddr_t local_ring[2];
    label = $sformatf("reset_first_cycle engine %0d", which);
    for (int t = 0; t < 2; t++) begin
      local_ring[t] = make_ring(t, 3, 1'b1, 1024, 8);
      local_group[t] = $sformatf("local %0d", t);
    end
    for (int t = 0; t < 2; t++) begin
      start_traffic(local_group[t], t, 0, 2, local_ring[t]);
      start_traffic($sformatf("cross %0d", t), t, 2, 2, local_ring[1 - t]);
    end
    cycles(300 + $urandom_range(300));

    // Quiesce the tile, flush its lines, then reset it alone
    stop_traffic("cross 0");
    stop_traffic("cross 1");
    stop_traffic(local_group[which]);
    run_sync(cmd(which, 0, OP_DESC_FLUSH, local_ring[which]));
    cycles(100);
    drivers[which].running = 1'b0;
    tile_reset_n[which] = 1'b0;
    cycles(1);
    drivers[which].clear();
    cycles(11);
    tile_reset_n[which] = 1'b1;
    first_cycle_status(which, label);
    reconfigure(which);

    // Traffic both ways again while the other tile's local loop still runs
    start_traffic("cross 0", 0, 2, 2, local_ring[1]);
    start_traffic("cross 1", 1, 2, 2, local_ring[0]);
    start_traffic(local_group[which], which, 0, 2, local_ring[which]);
    cycles(600);
    stop_traffic("cross 0");
    stop_traffic("cross 1");
    stop_traffic(local_group[0]);
    stop_traffic(local_group[1]);
    $display("%s: %0d commands to score", label, board.records.size());
    check_end(label);
    cycles(200);
    check_link_credits(label);
  endtask

  // The router side of tile 0's link reset alone while both tiles run local traffic. Payload
  // traffic across the link is drained before the reset and started again after it, because an
  // ENQ that loses a packet to the reset never ends at its home and can hold up the local ENQs of
  // that home too.
  task automatic router_reset_alone();
    string label;
    aln_gaddr_t local_ring[2];
    aln_gaddr_t cross_ring[2];
    aln_gaddr_t counter[2];
    label = "reset_first_cycle router side 0";
    for (int t = 0; t < 2; t++) begin
      local_ring[t] = make_ring(t, 3, 1'b1, 1024, 8);
      cross_ring[t] = make_ring(t, 3, 1'b1, 1024, 8);
      counter[t] = make_line(t, 64'd100 * (t + 1));
    end
    start_traffic("local 0", 0, 0, 2, local_ring[0]);
    start_traffic("local 1", 1, 0, 2, local_ring[1]);
    start_traffic("cross 0", 0, 2, 2, cross_ring[1]);
    start_traffic("cross 1", 1, 2, 2, cross_ring[0]);
    cycles(300 + $urandom_range(300));

    // Quiesce the link, then reset its router side
    stop_traffic("cross 0");
    stop_traffic("cross 1");
    router_up[0] = 1'b0;
    cycles(12);
    router_up[0] = 1'b1;

    // Commands across the link from its first cycle back up
    fork
      begin
        aln_cmd_rec rec;
        rec = cmd(0, 7, OP_FETCH_ADD, counter[1], 64'd1);
        run_sync(rec);
        expect_status(rec, ST_OK, label);
      end
      begin
        aln_cmd_rec rec;
        rec = cmd(1, 7, OP_FETCH_ADD, counter[0], 64'd1);
        run_sync(rec);
        expect_status(rec, ST_OK, label);
      end
    join
    start_traffic("cross 0", 0, 2, 2, cross_ring[1]);
    start_traffic("cross 1", 1, 2, 2, cross_ring[0]);
    cycles(300);
    stop_traffic("cross 0");
    stop_traffic("cross 1");
    stop_traffic("local 0");
    stop_traffic("local 1");
    $display("%s: %0d commands to score", label, board.records.size());
    check_end(label);
    cycles(200);
    check_link_credits(label);

    // Full reset, then the link again
    for (int t = 0; t < g_num_tiles; t++) begin
      drivers[t].running = 1'b0;
      drivers[t].clear();
      clear_cq(t);
    end
    model = new();
    board = new(model);
    model.add_window(0, '0, 48'hffff_ffff_ffff, aln_rights_t'(AllRights));
    reset_all();
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        reconfigure(tile);
      join_none
    end
    wait fork;
    link_traffic_and_credits({label, ", after a full reset"});
  endtask

  // Every tile and the mesh reset together in mid-traffic
  task automatic full_reset_mid_traffic();
    string label;
    aln_gaddr_t ring[2];
    label = "reset_first_cycle everything";
    for (int t = 0; t < 2; t++) ring[t] = make_ring(t, 3, 1'b1, 1024, 8);
    fork
      begin
        start_traffic("local 0", 0, 0, 2, ring[0]);
        start_traffic("local 1", 1, 0, 2, ring[1]);
        start_traffic("cross 0", 0, 2, 2, ring[1]);
        start_traffic("cross 1", 1, 2, 2, ring[0]);
        cycles(300 + $urandom_range(300));
        disable fork;
      end
    join
    foreach (traffic_on[group]) begin
      traffic_on[group] = 1'b0;
      traffic_live[group] = 0;
    end
    board.flush_epoch();
    mesh_reset_n = 1'b0;
    for (int t = 0; t < g_num_tiles; t++) begin
      tile_reset_n[t] = 1'b0;
      router_up[t] = 1'b0;
      drivers[t].running = 1'b0;
    end
    cycles(1);
    for (int t = 0; t < g_num_tiles; t++) begin
      drivers[t].clear();
      clear_cq(t);
    end
    model = new();
    board = new(model);
    model.add_window(0, '0, 48'hffff_ffff_ffff, aln_rights_t'(AllRights));
    cycles(11);
    mesh_reset_n = 1'b1;
    for (int t = 0; t < g_num_tiles; t++) begin
      tile_reset_n[t] = 1'b1;
      router_up[t] = 1'b1;
    end
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        first_cycle_status(tile, label);
      join_none
    end
    wait fork;
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        reconfigure(tile);
      join_none
    end
    wait fork;
    link_traffic_and_credits(label);
  endtask

  task automatic test_reset_first_cycle();
    engine_reset_alone(0);
    engine_reset_alone(1);
    router_reset_alone();
    full_reset_mid_traffic();
  endtask

  // Maintenance commands

  // Sync launch checked by the test itself, because the reference model does not score it
  task automatic run_direct(aln_cmd_rec rec);
    logic [1:0] resp;
    rec.async = 1'b0;
    drivers[rec.tile].launch(rec, resp);
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
      return;
    end
    drivers[rec.tile].sync_wait(rec);
  endtask

  function automatic void add_lines(ref bit lines[aln_gaddr_t], input aln_gaddr_t start,
                                    input longint unsigned bytes);
    if (bytes == 0) return;
    for (aln_gaddr_t line = line_of(start); line <= line_of(start + aln_gaddr_t'(bytes - 1));
         line++) begin
      lines[line] = 1'b1;
    end
  endfunction

  // Commands logged since first_id: only the given lines, only op, acknowledged before the command
  // completed, and every line at least once (exactly once when exact is set). Returns the count.
  function automatic int check_l2_lines(string label, aln_cmd_rec rec, int first_id,
                                        aln_l2_op_e op, bit lines[aln_gaddr_t], bit exact);
    int seen[aln_gaddr_t];
    int home;
    int count;
    home = int'(home_of(rec.handle));
    count = 0;
    foreach (l2_log[id]) begin
      l2_entry_t entry;
      if (id < first_id) continue;
      entry = l2_log[id];
      if (entry.tile != home) begin
        tb_error($sformatf("%s: %s sent line %h to the L2 of tile %0d", label, rec.describe(),
                           entry.line << LineOffsetWidth, entry.tile));
        continue;
      end
      count++;
      if (entry.op != op) begin
        tb_error($sformatf("%s: %s sent %s for line %h, expected %s", label, rec.describe(),
                           entry.op.name(), entry.line << LineOffsetWidth, op.name()));
      end
      if (!lines.exists(entry.line)) begin
        tb_error($sformatf("%s: %s sent a command for line %h outside its lines", label,
                           rec.describe(), entry.line << LineOffsetWidth));
      end
      if (!entry.done || entry.acked >= rec.complete_time) begin
        tb_error($sformatf("%s: %s completed at %0d before the ack of line %h", label,
                           rec.describe(), rec.complete_time, entry.line << LineOffsetWidth));
      end
      seen[entry.line] = seen.exists(entry.line) ? seen[entry.line] + 1 : 1;
    end
    foreach (lines[line]) begin
      if (!seen.exists(line)) begin
        tb_error($sformatf("%s: %s sent no command for line %h", label, rec.describe(),
                           line << LineOffsetWidth));
      end else if (exact && seen[line] != 1) begin
        tb_error($sformatf("%s: %s sent %0d commands for line %h", label, rec.describe(),
                           seen[line], line << LineOffsetWidth));
      end
    end
    return count;
  endfunction

  function automatic logic [LineBits-1:0] random_line();
    logic [LineBits-1:0] data;
    for (int w = 0; w < WordsPerLine; w++) data[64*w+:64] = {$urandom, $urandom};
    return data;
  endfunction

  // Cores hold every line of the range and one line either side dirty in the L2
  task automatic range_case(string label, int tile, int core, aln_opcode_e opcode,
                            aln_gaddr_t start, longint unsigned bytes, aln_status_e expected);
    bit lines[aln_gaddr_t];
    bit held[aln_gaddr_t];
    logic [LineBits-1:0] dirty[aln_gaddr_t];
    logic [LineBits-1:0] old[aln_gaddr_t];
    aln_cmd_rec rec;
    aln_l2_op_e op;
    aln_gaddr_t first;
    aln_gaddr_t last;
    int first_id;
    string name;
    add_lines(lines, start, bytes);
    first = line_of(start);
    last = (bytes == 0) ? first : line_of(start + aln_gaddr_t'(bytes - 1));
    for (aln_gaddr_t line = first - 1; line <= last + 1; line++) held[line] = 1'b1;
    foreach (held[line]) begin
      dirty[line] = random_line();
      old[line] = mem_line(line << LineOffsetWidth);
      g_l2_dirty[line] = dirty[line];
    end
    op = (opcode == OP_RANGE_WRITEBACK) ? L2_WRITEBACK : L2_INVALIDATE;
    name = $sformatf("%s %0d bytes at +%0h from t%0d.c%0d", label, bytes,
                     start[11:0], tile, core);

    first_id = l2_next;
    rec = cmd(tile, core, opcode, start, 64'(bytes));
    run_direct(rec);
    expect_status(rec, expected, name);
    if (expected != ST_OK) lines.delete();
    void'(check_l2_lines(name, rec, first_id, op, lines, 1'b1));

    // Written back, dropped or left alone
    foreach (held[line]) begin
      logic [LineBits-1:0] want;
      bit still;
      still = !lines.exists(line);
      want = (lines.exists(line) && op == L2_WRITEBACK) ? dirty[line] : old[line];
      if (g_l2_dirty.exists(line) != still) begin
        tb_error($sformatf("%s: line %h %s dirty in the L2", name, line << LineOffsetWidth,
                           still ? "no longer" : "still"));
      end
      if (aln_line_t'(mem_line(line << LineOffsetWidth)) != aln_line_t'(want)) begin
        tb_error($sformatf("%s: line %h in memory is %s", name, line << LineOffsetWidth,
                           want == old[line] ? "changed" : "not written back"));
      end
      g_l2_dirty.delete(line);
    end
  endtask

  // FLUSH_ALL leaves every cached descriptor and structure line in memory
  task automatic test_flush_all();
    aln_gaddr_t ring;
    aln_gaddr_t counter;
    aln_gaddr_t pool;
    aln_ring_desc_t ring_desc;
    aln_pool_desc_t pool_desc;
    aln_cmd_rec rec;
    ring = make_ring(0, 3, 1'b0, 8, 0);
    counter = make_line(0, 64'd5);
    pool = make_pool(0, 4, 3, 256);
    for (int i = 0; i < 3; i++) run_sync(cmd(0, 1, OP_ENQ_PTR, ring, 64'h100 + 64'(i)));
    run_sync(cmd(0, 1, OP_DEQ_PTR, ring));
    run_sync(cmd(1, 2, OP_FETCH_ADD, counter, 64'd7));
    run_sync(cmd(0, 2, OP_FETCH_ADD, counter, 64'd3));
    run_sync(cmd(1, 3, OP_POOL_POP, pool));
    rec = cmd(0, 0, OP_FLUSH_ALL, counter);
    run_sync(rec);
    expect_status(rec, ST_OK, "flush_all");

    ring_desc = aln_ring_desc_t'(mem_line(ring));
    pool_desc = aln_pool_desc_t'(mem_line(pool));
    if (ring_desc.head != 32'd1 || ring_desc.tail != 32'd3) begin
      tb_error($sformatf("flush_all: ring in memory has head %0d tail %0d, expected 1 and 3",
                         ring_desc.head, ring_desc.tail));
    end
    if (mem_read64(counter) != 64'd15) begin
      tb_error($sformatf("flush_all: counter in memory is %0d, expected 15",
                         mem_read64(counter)));
    end
    if (pool_desc.top != 32'd2) begin
      tb_error($sformatf("flush_all: pool top in memory is %0d, expected 2", pool_desc.top));
    end
    check_end("flush_all");
    board.records.delete();
  endtask

  // One range of a maintenance test, relative to its region
  typedef struct {
    int offset;
    int bytes;
  } maint_range_t;

  // RANGE_WRITEBACK and RANGE_INVALIDATE from both tiles on tile 0, then window rights
  task automatic test_range_maint();
    maint_range_t ranges[$];
    aln_gaddr_t region;
    aln_opcode_e opcodes[2] = '{OP_RANGE_WRITEBACK, OP_RANGE_INVALIDATE};
    aln_rights_t no_write;
    aln_rights_t write_only;

    test_flush_all();

    region = alloc(0, 5 * 4096, 4096) + 4096;
    for (int i = 0; i < 4 * 4096; i += 8) begin
      mem_write64(region - 4096 + aln_gaddr_t'(i), {$urandom, $urandom});
    end
    ranges = '{'{0, 1}, '{63, 1}, '{63, 2}, '{0, 64}, '{30, 100}, '{0, 4096}, '{17, 5000},
               '{4000, 200}, '{128, 0}};
    foreach (ranges[i]) begin
      foreach (opcodes[k]) begin
        range_case("range", 0, 0, opcodes[k], region + aln_gaddr_t'(ranges[i].offset),
                   ranges[i].bytes, ST_OK);
        range_case("range", 1, 1, opcodes[k], region + aln_gaddr_t'(ranges[i].offset),
                   ranges[i].bytes, ST_OK);
      end
    end

    // Cores 4 to 7 in domain 1, first without the write right, then with it alone
    no_write = aln_rights_t'(AllRights);
    no_write.write = 1'b0;
    write_only = '0;
    write_only.write = 1'b1;
    set_domain_one(4, no_write, region - 4096, region + 3 * 4096 - 1);
    foreach (opcodes[k]) begin
      range_case("range no write", 0, 4, opcodes[k], region + 17, 5000, ST_DENIED);
      range_case("range no write", 1, 5, opcodes[k], region + 17, 5000, ST_DENIED);
    end
    set_domain_one(4, write_only, region - 4096, region + 3 * 4096 - 1);
    foreach (opcodes[k]) begin
      range_case("range write", 0, 4, opcodes[k], region + 17, 5000, ST_OK);
      range_case("range write", 1, 5, opcodes[k], region + 17, 5000, ST_OK);
    end

    // The window ends inside the range
    set_domain_one(4, write_only, region, region + 2047);
    foreach (opcodes[k]) begin
      range_case("range past window", 0, 6, opcodes[k], region + 64, 4096, ST_DENIED);
      range_case("range past window", 1, 7, opcodes[k], region + 64, 4096, ST_DENIED);
    end
    $display("range_maint: %0d line commands logged", l2_next);
    board.records.delete();
  endtask


  // GRAPH_WRITEBACK and GRAPH_INVALIDATE over a graph with a cycle and a shared child, then a
  // flushing GRAPH_COPY of the same graph with all of its lines dirty
  task automatic test_graph_maint();
    aln_gaddr_t types;
    aln_gaddr_t block;
    aln_gaddr_t objects[4];
    aln_gaddr_t unreachable;
    int sizes[4] = '{24, 136, 24, 24};
    bit lines[aln_gaddr_t];
    bit outside[aln_gaddr_t];
    aln_opcode_e opcodes[2] = '{OP_GRAPH_WRITEBACK, OP_GRAPH_INVALIDATE};
    aln_gaddr_t pool;
    aln_cmd_rec rec;

    // Type 0 is 24 bytes with two pointers, type 1 is 136 bytes with pointers in words 1 and 16
    types = alloc(0, 2 * TypeEntryBytes, 128);
    for (int w = 0; w < 32; w++) mem_write64(types + aln_gaddr_t'(8 * w), '0);
    mem_write64(types, 64'd24);
    mem_write64(types + 64, 64'b110);
    mem_write64(types + TypeEntryBytes, 64'd136);
    mem_write64(types + TypeEntryBytes + 64, (64'd1 << 16) | 64'b10);

    // Root in line 0, the large object across lines 2 to 4, two objects sharing line 5
    block = alloc(0, 8 * LineBytes, 64);
    for (int w = 0; w < 64; w++) mem_write64(block + aln_gaddr_t'(8 * w), 64'h6a00_0000 + 64'(w));
    objects[0] = block + 8;
    objects[1] = block + 168;
    objects[2] = block + 320;
    objects[3] = block + 352;
    unreachable = block + 64;
    foreach (objects[i]) begin
      mem_write64(objects[i], (i == 1) ? 64'd1 : 64'd0);
      add_lines(lines, objects[i], sizes[i]);
    end
    mem_write64(objects[0] + 8, 64'(objects[1]));
    mem_write64(objects[0] + 16, 64'(objects[2]));
    mem_write64(objects[1] + 8, 64'(objects[2]));
    mem_write64(objects[1] + 128, 64'(objects[0]));
    mem_write64(objects[2] + 8, 64'(objects[3]));
    mem_write64(objects[2] + 16, 64'h0);
    mem_write64(objects[3] + 8, 64'(objects[3]));
    mem_write64(objects[3] + 16, 64'(objects[1]));
    mem_write64(unreachable, 64'd0);
    mem_write64(unreachable + 8, 64'(objects[0]));
    mem_write64(unreachable + 16, 64'h0);

    // Lines outside the graph stay dirty throughout
    outside[line_of(unreachable)] = 1'b1;
    outside[line_of(block) + 6] = 1'b1;
    foreach (outside[line]) g_l2_dirty[line] = random_line();

    foreach (opcodes[k]) begin
      for (int tile = 0; tile < 2; tile++) begin
        aln_l2_op_e op;
        int first_id;
        int count;
        string name;
        op = (opcodes[k] == OP_GRAPH_WRITEBACK) ? L2_WRITEBACK : L2_INVALIDATE;
        name = $sformatf("graph_maint %s from tile %0d", opcodes[k].name(), tile);
        first_id = l2_next;
        rec = cmd(tile, 1 + tile, opcodes[k], objects[0], '0, 64'(types));
        run_direct(rec);
        expect_status(rec, ST_OK, name);
        count = check_l2_lines(name, rec, first_id, op, lines, 1'b0);
        if (rec.status == ST_OK && rec.result0 != 64'(count)) begin
          tb_error($sformatf("%s: result 0 is %0d, %0d lines were issued", name, rec.result0,
                             count));
        end
        foreach (outside[line]) begin
          if (!g_l2_dirty.exists(line)) begin
            tb_error($sformatf("%s: line %h outside the graph lost its dirty data", name,
                               line << LineOffsetWidth));
          end
        end
      end
    end

    // Every graph line dirty, memory holding stale bytes
    foreach (lines[line]) begin
      aln_gaddr_t addr;
      addr = line << LineOffsetWidth;
      g_l2_dirty[line] = mem_line(addr);
      for (int i = 0; i < LineBytes; i++) g_mem[addr + aln_gaddr_t'(i)] = 8'hcc;
    end
    pool = make_pool(1, 4, 2, 4096);
    rec = cmd(0, 2, OP_GRAPH_COPY, objects[0], 64'(pool), 64'(types), 64'd1);
    run_direct(rec);
    expect_status(rec, ST_OK, "graph_maint copy");
    foreach (lines[line]) begin
      if (g_l2_dirty.exists(line)) begin
        tb_error($sformatf("graph_maint copy: source line %h still dirty in the L2",
                           line << LineOffsetWidth));
        g_l2_dirty.delete(line);
      end
    end
    if (rec.status == ST_OK) begin
      check_graph(objects[0], rec.result0[47:0], int'(rec.result1), types, block,
                  block + 8 * LineBytes);
    end
    foreach (outside[line]) g_l2_dirty.delete(line);
    $display("graph_maint: %0d line commands logged", l2_next);
    board.records.delete();
  endtask

  `include "dv/tests/aln_test_list_queue.svh"
  `include "dv/tests/aln_test_random_all.svh"
  `include "dv/tests/aln_test_fault_order.svh"
  `include "dv/tests/aln_test_graph_large.svh"
  `include "dv/tests/aln_pool_wait_test.svh"
  `include "dv/tests/aln_test_fault_maint.svh"

  // Tests kept in other packages, which register here before the dispatch
  virtual class aln_test_group;
    pure virtual function bit owns(string name);
    pure virtual task run_test(string name);
  endclass

  aln_test_group test_groups[$];

  task automatic run(string name);
    env_start();
    $display("test %s on %0d tiles", name, g_num_tiles);
    unique case (name)
      "remote_sync": test_remote_payload(1'b0);
      "remote_async": test_remote_payload(1'b1);
      "local_ptr": test_local_ptr();
      "atomics": test_atomics();
      "denied": test_denied();
      "random": test_random(40);
      "slverr": test_slverr();
      "reset": test_reset_mid_traffic();
      "graph": test_graph();
      "hot_queue": test_hot_queue(16);
      "aba": test_aba();
      "park_flush": test_park_flush();
      "enq_read_error": test_enq_read_error();
      "denied_cached": test_denied_cached();
      "wait_buffer": test_wait_buffer();
      "window_pointer": test_window_pointer();
      "parked_full": test_parked_full();
      "deq_write_ack": test_deq_write_ack();
      "link_reset": test_link_reset();
      "model_cases": test_model_cases();
      "reset_first_cycle": test_reset_first_cycle();
      "range_maint": test_range_maint();
      "graph_maint": test_graph_maint();
      "random_all": test_random_all(6, 6);
      "fault_cases": test_fault_cases();
      "fault_order": test_fault_order();
      "fault_pool_push": test_fault_pool_push();
      "invalidate_waits": test_invalidate_waits();
      "park_quota": test_park_quota();
      "list_queue": test_list_queue();
      "graph_large": test_graph_large();
      "pool_wait_limit": test_pool_wait_limit();
      "fault_maint": test_fault_maint();
      "fault_atomic": test_fault_atomic();
      default: begin
        bit found;
        found = 1'b0;
        foreach (test_groups[i]) begin
          if (!found && test_groups[i].owns(name)) begin
            test_groups[i].run_test(name);
            found = 1'b1;
          end
        end
        if (!found) tb_error($sformatf("unknown test %s", name));
      end
    endcase
    show_error_logs();
  endtask

endpackage
