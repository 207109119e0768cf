// Top-level tests of transfers between units while the far side of each boundary holds back
package aln_retime_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_notify_tests_pkg::*;

  localparam logic [5:0] BadOpcode = 6'h0e;
  localparam logic [3:0] CodeBadOp = 4'd8;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned GraphObjects = 96;
  localparam int unsigned CopiesPerCore = 3;

  // Background threads stop when these fall
  bit bursts_on;
  bit busy_on;
  bit release_on;
  bit mem_bursts_on;
  int streams_live;
  // Held grants released together and one at a time by the last release thread
  int grant_bunches;
  int grant_singles;

  // FETCH_ADDs of one core on its own counter, for the launch order check
  aln_cmd_rec ordered[int][$];

  // Shared helpers

  // Async launch outside the scoreboard; the core model still takes its completion
  task automatic launch_direct_async(aln_cmd_rec rec);
    logic [1:0] resp;
    int tag;
    rec.async = 1'b1;
    tag = drivers[rec.tile].free_tag(rec.core);
    while (tag < 0) begin
      cycles(1);
      tag = drivers[rec.tile].free_tag(rec.core);
    end
    drivers[rec.tile].tag_busy[rec.core][tag] = 1'b1;
    rec.tag = tag;
    drivers[rec.tile].launch(rec, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
  endtask

  function automatic int order_key(int tile, int core);
    return tile * 16 + core;
  endfunction

  // The k-th FETCH_ADD of 1 that a core launched on its own counter must find k
  function automatic void check_launch_order(string label);
    int checked;
    checked = 0;
    foreach (ordered[key]) begin
      aln_cmd_rec recs[$];
      recs = ordered[key];
      recs.sort() with (item.launch_time);
      foreach (recs[i]) begin
        checked++;
        if (!recs[i].done) continue;
        if (recs[i].status != ST_OK || recs[i].result0 != 64'(i)) begin
          tb_error($sformatf("%s: %s launched %0d-th by its core completed %s with %0d", label,
                             recs[i].describe(), i, recs[i].status.name(), recs[i].result0));
          break;
        end
      end
    end
    $display("%s: %0d counter results checked in launch order", label, checked);
    ordered.delete();
  endfunction

  // Nothing may be logged on any tile
  task automatic expect_clean_logs(string label);
    int count;
    longint unsigned overflow;
    for (int t = 0; t < g_num_tiles; t++) begin
      read_status(t, count, overflow);
      if (count != 0 || overflow != 0) begin
        tb_error($sformatf("%s: tile %0d logged %0d records and lost %0d", label, t, count,
                           overflow));
      end
    end
  endtask

  // Link credit returns to one tile held in bursts, a random set of classes each time
  task automatic credit_bursts(int tile);
    while (bursts_on) begin
      g_credit_hold[tile] = 3'($urandom_range(7, 1));
      cycles($urandom_range(300, 20));
      g_credit_hold[tile] = '0;
      cycles($urandom_range(100, 1));
    end
    g_credit_hold[tile] = '0;
  endtask

  // One core's own counter at a home, kept busy on every async tag
  task automatic busy_async(int tile, int core, aln_gaddr_t counter);
    while (busy_on) begin
      aln_cmd_rec rec;
      rec = cmd(tile, core, OP_FETCH_ADD, counter, 64'd1);
      ordered[order_key(tile, core)].push_back(rec);
      launch_async(rec);
    end
  endtask

  // The same core's sync slot on the same counter
  task automatic busy_sync(int tile, int core, aln_gaddr_t counter);
    while (busy_on) begin
      aln_cmd_rec rec;
      rec = cmd(tile, core, OP_FETCH_ADD, counter, 64'd1);
      ordered[order_key(tile, core)].push_back(rec);
      run_sync(rec);
    end
  endtask

  task automatic start_busy(int tile, int first_core, int home);
    for (int c = first_core; c < LocalCores; c++) begin
      automatic int core = c;
      automatic aln_gaddr_t counter = make_line(home);
      fork
        busy_async(tile, core, counter);
        busy_sync(tile, core, counter);
      join_none
    end
  endtask

  // Standalone pool outside the reference model, because graph receives pop it
  function automatic aln_gaddr_t graph_pool(int tile, int buffers, int bytes);
    aln_pool_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_POOL;
    desc.buffer_bytes = XferLenWidth'(bytes);
    desc.base = alloc(tile, 8 * buffers);
    desc.capacity = 32'(buffers);
    desc.top = 32'(buffers);
    desc.pool_high = 16'hffff;
    for (int i = 0; i < buffers; i++) begin
      mem_write64(desc.base + aln_gaddr_t'(8 * i), 64'(alloc(tile, bytes)));
    end
    for (int w = 0; w < WordsPerLine; w++) begin
      mem_write64(handle + aln_gaddr_t'(8 * w), aln_line_t'(desc) >> (64 * w));
    end
    return handle;
  endfunction

  function automatic aln_pool_desc_t pool_desc(aln_gaddr_t handle);
    aln_line_t line;
    for (int w = 0; w < WordsPerLine; w++) begin
      line[64*w+:64] = mem_read64(handle + aln_gaddr_t'(8 * w));
    end
    return aln_pool_desc_t'(line);
  endfunction

  // Held chunk grants

  // Flits of the whole packets at the front of the diverted grants, to the tile's receive link
  function automatic int move_grants(int tile, int packets);
    int moved;
    int last_end;
    moved = 0;
    last_end = -1;
    foreach (g_grant_diverted[i]) begin
      if (g_grant_diverted[i].last) begin
        last_end = i;
        moved++;
        if (moved == packets) break;
      end
    end
    for (int i = 0; i <= last_end; i++) begin
      g_inject_flits[tile].push_back(g_grant_diverted.pop_front());
    end
    return moved;
  endfunction

  function automatic int diverted_packets();
    int packets;
    packets = 0;
    foreach (g_grant_diverted[i]) if (g_grant_diverted[i].last) packets++;
    return packets;
  endfunction

  // Held grants leave either together after a pause or one at a time with one idle cycle on
  // the link between them, in turns
  task automatic grant_releaser(int tile);
    bit bunch;
    bunch = 1'b1;
    grant_bunches = 0;
    grant_singles = 0;
    while (release_on || g_grant_diverted.size() > 0) begin
      if (bunch) begin
        for (int waited = 0; release_on && diverted_packets() < 2 && waited < 2000; waited++) begin
          cycles(1);
        end
        cycles($urandom_range(300, 40));
        if (move_grants(tile, 1000) > 1) grant_bunches++;
      end else begin
        int rounds;
        rounds = $urandom_range(12, 4);
        for (int k = 0; k < rounds; k++) begin
          for (int waited = 0; release_on && diverted_packets() == 0 && waited < 2000;
               waited++) begin
            cycles(1);
          end
          if (move_grants(tile, 1) == 0) break;
          grant_singles++;
          while (g_inject_flits[tile].size() > 0) cycles(1);
          cycles(FlitWidth == 256 ? 2 : 3);
        end
      end
      bunch = !bunch;
    end
  endtask

  // Graph copies to the other tile under link credit bursts

  task automatic test_graph_credit_bursts();
    aln_gaddr_t roots[2];
    aln_gaddr_t types[2];
    aln_gaddr_t lows[2];
    aln_gaddr_t highs[2];
    aln_gaddr_t pools[2];
    aln_gaddr_t buffers[2][$];
    aln_cmd_rec copies[2][2][$];
    int capacity;
    int bytes;
    string label;
    label = "graph_credit_bursts";
    bytes = 32 * GraphObjects;
    capacity = 2 * CopiesPerCore + 2;
    for (int t = 0; t < 2; t++) begin
      aln_pool_desc_t desc;
      roots[t] = make_large_graph(t, GraphObjects, types[t], lows[t], highs[t]);
      pools[t] = graph_pool(1 - t, capacity, bytes + 64);
      desc = pool_desc(pools[t]);
      for (int i = 0; i < capacity; i++) begin
        buffers[t].push_back(aln_gaddr_t'(mem_read64(desc.base + aln_gaddr_t'(8 * i))));
      end
    end

    // Every async tag and the sync slot of cores 2 to 7 on both tiles busy toward the other tile,
    // and the chunk grants of tile 0's copies held and released as in grant_bunching
    busy_on = 1'b1;
    bursts_on = 1'b1;
    g_grant_diverted.delete();
    g_grant_divert_tile = 0;
    g_grant_divert = 1'b1;
    release_on = 1'b1;
    fork
      grant_releaser(0);
    join_none
    for (int t = 0; t < 2; t++) start_busy(t, 2, 1 - t);
    for (int t = 0; t < 2; t++) begin
      automatic int tile = t;
      fork
        credit_bursts(tile);
      join_none
    end
    cycles(200);

    // Core 0 copies one at a time, core 1 launches its copies together
    for (int t = 0; t < 2; t++) begin
      automatic int tile = t;
      fork
        for (int i = 0; i < CopiesPerCore; i++) begin
          aln_cmd_rec rec;
          rec = cmd(tile, 0, OP_GRAPH_COPY, roots[tile], 64'(pools[tile]), 64'(types[tile]),
                    64'd0);
          copies[tile][0].push_back(rec);
          run_direct(rec);
        end
        for (int i = 0; i < CopiesPerCore; i++) begin
          aln_cmd_rec rec;
          rec = cmd(tile, 1, OP_GRAPH_COPY, roots[tile], 64'(pools[tile]), 64'(types[tile]),
                    64'd0);
          copies[tile][1].push_back(rec);
          launch_direct_async(rec);
        end
      join_none
    end
    for (int waited = 0; waited < 600000; waited += 64) begin
      bit pending;
      pending = 1'b0;
      for (int t = 0; t < 2; t++) begin
        for (int c = 0; c < 2; c++) begin
          if (copies[t][c].size() < CopiesPerCore) pending = 1'b1;
          for (int i = 0; i < copies[t][c].size(); i++) if (!copies[t][c][i].done) pending = 1'b1;
        end
      end
      if (!pending) break;
      cycles(64);
    end
    busy_on = 1'b0;
    bursts_on = 1'b0;
    release_on = 1'b0;
    g_grant_divert = 1'b0;
    wait fork;
    wait_all_done();
    $display("%s: chunk grants to tile 0 released in %0d bunches and %0d single ones", label,
             grant_bunches, grant_singles);

    // Each copy: OK, its own buffer of the pool, the graph's bytes, isomorphic
    for (int t = 0; t < 2; t++) begin
      bit taken[aln_gaddr_t];
      int index_of[aln_gaddr_t];
      aln_pool_desc_t desc;
      for (int i = 0; i < buffers[t].size(); i++) index_of[buffers[t][i]] = i;
      for (int c = 0; c < 2; c++) begin
        int last_index;
        last_index = capacity;
        for (int i = 0; i < copies[t][c].size(); i++) begin
          aln_cmd_rec rec;
          aln_gaddr_t buffer;
          rec = copies[t][c][i];
          if (!rec.done) begin
            tb_error($sformatf("%s: %s never completed", label, rec.describe()));
            continue;
          end
          expect_status(rec, ST_OK, label);
          if (rec.status != ST_OK) continue;
          buffer = rec.result0[47:0];
          if (!index_of.exists(buffer) || taken.exists(buffer)) begin
            tb_error($sformatf("%s: %s got buffer %h, %s", label, rec.describe(), buffer,
                               index_of.exists(buffer) ? "already taken" : "not in its pool"));
            continue;
          end
          taken[buffer] = 1'b1;

          // One core's copies of one root pop the pool in launch order
          if (index_of[buffer] >= last_index) begin
            tb_error($sformatf("%s: copy %0d of t%0d.c%0d took pool entry %0d after entry %0d",
                               label, i, t, c, index_of[buffer], last_index));
          end
          last_index = index_of[buffer];
          if (rec.result1 != 64'(bytes)) begin
            tb_error($sformatf("%s: %s used %0d bytes, the graph has %0d", label, rec.describe(),
                               rec.result1, bytes));
          end
          check_graph(roots[t], buffer, int'(rec.result1), types[t], lows[t], highs[t]);
        end
      end

      // The pool lost exactly one buffer per copy, the top ones
      run_direct(cmd(1 - t, 0, OP_DESC_FLUSH, pools[t]));
      desc = pool_desc(pools[t]);
      if (desc.top != 32'(capacity - 2 * CopiesPerCore)) begin
        tb_error($sformatf("%s: pool of tile %0d copies has top %0d, expected %0d", label, t,
                           desc.top, capacity - 2 * CopiesPerCore));
      end
      foreach (taken[buffer]) begin
        if (index_of[buffer] < capacity - 2 * CopiesPerCore) begin
          tb_error($sformatf("%s: buffer %h below the pool's final top was taken", label,
                             buffer));
        end
      end
    end
    check_launch_order(label);
    expect_clean_logs(label);
    check_end(label);
    check_link_credits(label);
  endtask

  // Remote payload with chunk grants held and released in bunches or one by one

  task automatic payload_stream(int tile, int core, aln_gaddr_t ring, int rounds);
    streams_live++;
    for (int i = 0; i < rounds; i++) begin
      int sizes[4];
      sizes = '{4 + core, 300 + 8 * i, 1024 + core, 2048};
      for (int k = 0; k < 2; k++) begin
        aln_gaddr_t source;
        int size;
        size = sizes[(core + i + k) % 4];
        source = alloc(tile, size + 64) + aln_gaddr_t'((core * 7 + i) % 64);
        poke_random(source, size);
        launch_async(cmd(tile, core, OP_ENQ, ring, 64'(source), '0, '0, size));
      end
      begin
        aln_gaddr_t destination;
        int length;
        length = (i % 2 == 0) ? 2048 : 700;
        destination = alloc(tile, length + 64) + aln_gaddr_t'((core * 5 + i) % 64);
        poke_random(destination, length);
        launch_async(cmd(tile, core, OP_DEQ, ring, 64'(destination), '0, '0, length));
      end
    end
    streams_live--;
  endtask

  task automatic test_grant_bunching();
    aln_gaddr_t rings[2][LocalCores];
    string label;
    label = "grant_bunching";
    g_ready_percent = 90;
    for (int t = 0; t < 2; t++) begin
      drivers[t].priv_write(PrivPage, PRIV_GRANT_BUDGET, 64'hffff);
      for (int r = 0; r < LocalCores; r++) rings[t][r] = make_ring(t, 3, 1'b1, 2048, 8);
    end
    for (int initiator = 0; initiator < 2; initiator++) begin
      int home;
      home = 1 - initiator;
      g_grant_diverted.delete();
      g_grant_divert_tile = initiator;
      g_grant_divert = 1'b1;
      release_on = 1'b1;
      fork
        grant_releaser(initiator);
      join_none

      // The initiator's cores move payload to and from the other tile, each on a ring of its
      // own, because the scoreboard cannot order payload rings shared by several busy cores.
      // Two cores of the home send the other way, whose grants are not held.
      for (int c = 0; c < LocalCores; c++) begin
        automatic int core = c;
        automatic int tile = initiator;
        automatic aln_gaddr_t ring = rings[home][c];
        fork
          payload_stream(tile, core, ring, 3);
        join_none
      end
      for (int c = 0; c < 2; c++) begin
        automatic int core = c;
        automatic int tile = home;
        automatic aln_gaddr_t ring = rings[initiator][c];
        fork
          payload_stream(tile, core, ring, 2);
        join_none
      end
      cycles(1);
      while (streams_live > 0) cycles(16);
      wait_all_done(400000);
      release_on = 1'b0;
      g_grant_divert = 1'b0;
      wait fork;
      wait_all_done();
      $display("%s: grants to tile %0d released in %0d bunches and %0d single ones", label,
               initiator, grant_bunches, grant_singles);
      if (grant_bunches == 0 || grant_singles == 0) begin
        tb_error($sformatf("%s: grants to tile %0d came only %s", label, initiator,
                           grant_bunches == 0 ? "one by one" : "in bunches"));
      end
      expect_clean_logs(label);
      check_end($sformatf("%s initiator %0d", label, initiator));
    end
    check_link_credits(label);
    g_ready_percent = 80;
  endtask

  // A hot queue and every other requester on a slow, stalling memory port. Payload moves
  // run on a ring of each core's own, because the scoreboard cannot order payload rings shared
  // by several busy cores.

  task automatic mem_bursts(int tile);
    while (mem_bursts_on) begin
      cycles($urandom_range(600, 100));
      g_mem_hold[tile] = 1'b1;
      cycles($urandom_range(150, 1));
      g_mem_hold[tile] = 1'b0;
    end
    g_mem_hold[tile] = 1'b0;
  endtask

  // A fresh node on the home tile. Its link word is left out of the memory compare, because
  // a push or enqueue that overlaps a pop of the last node may link behind it or not, and the
  // results of the pops are the same either way.
  function automatic aln_gaddr_t node();
    aln_gaddr_t address;
    address = make_line(0, 64'hdead);
    model.mask(address, 8);
    return address;
  endfunction

  task automatic hot_stream(int tile, int core, int round, int ops, aln_gaddr_t ring,
                            aln_gaddr_t payload, aln_gaddr_t stack, aln_gaddr_t list,
                            aln_gaddr_t counters[$]);
    streams_live++;
    for (int i = 0; i < ops; i++) begin
      aln_cmd_rec rec;
      int pick;
      pick = $urandom_range(9);
      case (pick)
        0, 1: rec = cmd(tile, core, OP_ENQ_PTR, ring,
                        64'(round * 1048576 + tile * 65536 + core * 4096 + i + 1));
        2, 3: rec = cmd(tile, core, OP_DEQ_PTR, ring);
        4: begin
          aln_gaddr_t source;
          int size;
          size = $urandom_range(256, 4);
          source = alloc(tile, size + 64) + aln_gaddr_t'($urandom_range(63));
          poke_random(source, size);
          rec = cmd(tile, core, OP_ENQ, payload, 64'(source), '0, '0, size);
        end
        5: begin
          aln_gaddr_t destination;
          destination = alloc(tile, 256 + 64) + aln_gaddr_t'($urandom_range(63));
          poke_random(destination, 256);
          rec = cmd(tile, core, OP_DEQ, payload, 64'(destination), '0, '0, 256);
        end
        6: rec = ($urandom_range(1) == 1) ? cmd(tile, core, OP_STACK_PUSH, stack, 64'(node()))
                                           : cmd(tile, core, OP_STACK_POP, stack);
        7: rec = ($urandom_range(1) == 1) ? cmd(tile, core, OP_LIST_ENQ, list, 64'(node()))
                                           : cmd(tile, core, OP_LIST_DEQ, list);
        default: rec = cmd(tile, core, OP_FETCH_ADD, counters[$urandom_range(counters.size() - 1)],
                           64'($urandom_range(9, 1)), 64'($urandom_range(7)));
      endcase
      if ($urandom_range(2) == 0) run_sync(rec);
      else launch_async(rec);
      cycles($urandom_range(8));
    end
    streams_live--;
  endtask

  task automatic test_hot_memory_port();
    aln_gaddr_t ring;
    aln_gaddr_t payloads[$];
    aln_gaddr_t stack;
    aln_gaddr_t list;
    aln_gaddr_t counters[$];
    aln_opcode_e drains[3] = '{OP_DEQ_PTR, OP_STACK_POP, OP_LIST_DEQ};
    string label;
    label = "hot_memory_port";
    ring = make_ring(0, 6, 1'b0, 8, 0);
    for (int i = 0; i < 2 * LocalCores; i++) payloads.push_back(make_ring(0, 2, 1'b1, 256, 4));
    stack = make_line(0);
    list = make_line(0);

    // Twice as many counter lines as the descriptor cache holds, so fills and writebacks run
    for (int i = 0; i < 2 * DcLines; i++) counters.push_back(make_line(0, 64'(i)));
    begin
      aln_ring_desc_t desc;
      desc = aln_ring_desc_t'(model.rd_line(ring));
      model.mask(desc.ring_base, 8 << desc.slots_log2);
    end

    // Completion entries land long before their write responses on this memory, so the core
    // model's interrupt check may not hold them to the usual limit
    for (int t = 0; t < 2; t++) drivers[t].coal_timeout = 400000;
    g_mem_min_latency = 1;
    g_mem_max_latency = 200;
    g_ready_percent = 40;
    for (int round = 0; round < 2; round++) begin
      mem_bursts_on = 1'b1;
      fork
        mem_bursts(0);
      join_none
      for (int t = 0; t < 2; t++) begin
        for (int c = 0; c < LocalCores; c++) begin
          automatic int tile = t;
          automatic int core = c;
          automatic int r = round;
          fork
            hot_stream(tile, core, r, 14, ring, payloads[tile * LocalCores + core], stack, list,
                       counters);
          join_none
        end
      end
      cycles(1);
      while (streams_live > 0) cycles(16);
      wait_all_done(400000);
      mem_bursts_on = 1'b0;
      wait fork;

      // Drain the hot ring, the stack and the list, so that their order is seen in results
      foreach (drains[i]) begin
        for (int k = 0; k < 200; k++) begin
          aln_cmd_rec rec;
          rec = cmd(1, k % LocalCores, drains[i], i == 0 ? ring : i == 1 ? stack : list);
          run_sync(rec);
          if (rec.status == ST_EMPTY) break;
        end
      end
      check_end($sformatf("%s round %0d", label, round));
    end
    g_mem_min_latency = 2;
    g_mem_max_latency = 40;
    g_ready_percent = 80;
    for (int t = 0; t < 2; t++) drivers[t].coal_timeout = 64;
    expect_clean_logs(label);
  endtask

  // Admission with the ordering table full and credits trickling back

  task automatic test_admission_trickle();
    aln_counters_t start;
    aln_counters_t after;
    aln_gaddr_t own[2][LocalCores];
    int sent;
    string label;
    label = "admission_trickle";
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) own[t][c] = make_line(1);
    end
    clear_counters(1);
    read_counters(1, 0, start);

    // Tile 1's memory answers nothing, so descriptor fills hold their entries
    g_mem_hold[1] = 1'b1;
    sent = 0;
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        automatic aln_gaddr_t counter = own[t][c];
        fork
          for (int i = 0; i < 2 * AsyncTags; i++) begin
            aln_cmd_rec rec;
            if (i % 3 == 2) begin
              rec = cmd(tile, core, OP_FETCH_ADD, make_line(1, 64'(i)), 64'd3);
            end else begin
              rec = cmd(tile, core, OP_FETCH_ADD, counter, 64'd1);
              ordered[order_key(tile, core)].push_back(rec);
            end
            launch_async(rec);
            sent++;
          end
          for (int i = 0; i < 2; i++) begin
            aln_cmd_rec rec;
            rec = cmd(tile, core, OP_FETCH_ADD, counter, 64'd1);
            ordered[order_key(tile, core)].push_back(rec);
            run_sync(rec);
            sent++;
          end
        join_none
      end
    end
    cycles(3000);
    begin
      logic [63:0] value;
      priv_rd(1, PRIV_COUNTERS + 12'd32, value);
      $display("%s: domain 0 holds %0d entries with memory held, peak %0d", label, value[7:0],
               value[15:8]);
      if (int'(value[15:8]) < int'(OtEntries) - int'(Domains)) begin
        tb_error($sformatf("%s: domain 0 held at most %0d entries, the table takes %0d", label,
                           value[15:8], int'(OtEntries) - int'(Domains)));
      end
    end

    // Entries free one at a time: slow memory ready and link credits returned rarely
    g_ready_percent = 8;
    g_credit_percent = 10;
    g_mem_hold[1] = 1'b0;
    wait fork;
    wait_all_done(800000);
    g_ready_percent = 80;
    g_credit_percent = 100;
    cycles(200);

    // Every command granted exactly once at the home
    read_counters(1, 0, after);
    $display("%s: %0d commands sent, %0d grants counted", label, sent,
             after.grants - start.grants);
    if (after.grants - start.grants != longint'(sent)) begin
      tb_error($sformatf("%s: %0d commands sent to tile 1, its arbiter counted %0d grants", label,
                         sent, after.grants - start.grants));
    end
    if (after.current != 0) begin
      tb_error($sformatf("%s: %0d entries counted with nothing in flight", label, after.current));
    end
    check_launch_order(label);
    expect_clean_logs(label);
    check_end(label);
    check_link_credits(label);
  endtask

  // Overflow of the error log, read right after drops and after a clear racing a drop

  aln_gaddr_t logged[$];
  int log_lags;

  function automatic aln_cmd_rec bad_op(int tile, int core);
    aln_cmd_rec rec;
    aln_gaddr_t handle;
    handle = raw_line(0);
    rec = cmd(tile, core, aln_opcode_e'(BadOpcode), handle);
    return rec;
  endfunction

  task automatic run_bad_op(int tile, int core, string label);
    aln_cmd_rec rec;
    rec = bad_op(tile, core);
    logged.push_back(rec.handle);
    run_direct(rec);
    expect_status(rec, ST_BAD_OP, label);
  endtask

  // Status read at once, then until it settles; it must never pass what was made
  task automatic expect_log(string label, int count, longint unsigned overflow);
    int seen_count;
    longint unsigned seen_overflow;
    int waited;
    read_status(0, seen_count, seen_overflow);
    if (seen_count != count || seen_overflow != overflow) log_lags++;
    waited = 0;
    while ((seen_count != count || seen_overflow != overflow) && waited < 1000) begin
      if (seen_count > count || seen_overflow > overflow) break;
      cycles(8);
      waited += 8;
      read_status(0, seen_count, seen_overflow);
    end
    if (seen_count != count || seen_overflow != overflow) begin
      tb_error($sformatf("%s: log holds %0d records and counts %0d lost, expected %0d and %0d",
                         label, seen_count, seen_overflow, count, overflow));
    end
  endtask

  // The kept records are the oldest ones made since the last clear, in order
  task automatic expect_kept(string label, aln_gaddr_t made[$]);
    aln_log_rec_t rec;
    for (int i = 0; i < LogDepth && i < made.size(); i++) begin
      read_record(0, i, rec);
      if (rec.code != CodeBadOp || rec.address != 64'(made[i]) || rec.opcode != BadOpcode) begin
        tb_error($sformatf("%s: record %0d code %0d opcode %h address %h, expected code %0d %h",
                           label, i, rec.code, rec.opcode, rec.address, CodeBadOp, made[i]));
        break;
      end
    end
  endtask

  task automatic test_log_overflow_race();
    int emptied;
    int kept;
    string label;
    label = "log_overflow_race";
    log_lags = 0;
    priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
    logged.delete();

    // Fill the log from local and remote cores, then drops one at a time
    for (int i = 0; i < LogDepth; i++) run_bad_op(i % 2, i % LocalCores, label);
    expect_log(label, LogDepth, 0);
    for (int k = 1; k <= 6; k++) begin
      run_bad_op(k % 2, 7, label);
      expect_log($sformatf("%s drop %0d", label, k), LogDepth, longint'(k));
    end

    // Drops from every core of both tiles at once
    begin
      aln_cmd_rec burst[$];
      for (int t = 0; t < 2; t++) begin
        for (int c = 0; c < LocalCores; c++) begin
          aln_cmd_rec rec;
          rec = bad_op(t, c);
          burst.push_back(rec);
          fork
            launch_direct_async(rec);
          join_none
        end
      end
      wait fork;
      wait_records_done(burst);
      foreach (burst[i]) expect_status(burst[i], ST_BAD_OP, label);
      expect_log($sformatf("%s burst", label), LogDepth, 6 + 2 * LocalCores);
    end
    expect_kept(label, logged);

    // A clear that races one drop: the drop is counted and then cleared, or kept after the clear
    emptied = 0;
    kept = 0;
    for (int offset = 0; offset < 48; offset++) begin
      aln_cmd_rec racer;
      int count;
      longint unsigned overflow;
      aln_gaddr_t made[$];
      racer = bad_op(0, 3);
      fork
        launch_direct_async(racer);
        begin
          while (racer.launch_time == 0) cycles(1);
          cycles(offset);
          priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
        end
      join
      wait_one(racer);
      cycles(100);
      read_status(0, count, overflow);
      if (overflow != 0 || count > 1) begin
        tb_error($sformatf("%s offset %0d: %0d records and %0d lost after the clear, %s", label,
                           offset, count, overflow, "expected 0 or 1 records and none lost"));
      end
      if (count == 1) begin
        kept++;
        made.push_back(racer.handle);
      end else begin
        emptied++;
      end

      // Refill past full: the count starts from the clear
      for (int i = count; i < LogDepth + 2; i++) begin
        aln_cmd_rec rec;
        rec = bad_op(offset % 2, 5);
        made.push_back(rec.handle);
        run_direct(rec);
      end
      expect_log($sformatf("%s offset %0d refill", label, offset), LogDepth,
                 longint'(made.size() - LogDepth));
      expect_kept($sformatf("%s offset %0d", label, offset), made);
    end
    $display("%s: the racing drop was cleared %0d times and kept %0d times, %0d %s", label,
             emptied, kept, log_lags, "status reads lagged");
    if (emptied == 0 || kept == 0) begin
      tb_error($sformatf("%s: the clear never crossed the drop (cleared %0d, kept %0d)", label,
                         emptied, kept));
    end

    priv_wr(0, PRIV_ERR_CLEAR, 64'd1);
    expect_log($sformatf("%s final clear", label), 0, 0);
    check_end(label);
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_retime_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"graph_credit_bursts", "grant_bunching", "hot_memory_port",
                          "admission_trickle", "log_overflow_race"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "graph_credit_bursts": test_graph_credit_bursts();
        "grant_bunching": test_grant_bunching();
        "hot_memory_port": test_hot_memory_port();
        "admission_trickle": test_admission_trickle();
        "log_overflow_race": test_log_overflow_race();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_retime_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
