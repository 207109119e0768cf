// Top-level tests of queue corner cases and the parts of the ordering table
package aln_closure_queue_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_notify_tests_pkg::*;
  import aln_review_tests_pkg::*;

  localparam logic [3:0] CodeDenied = 4'd3;
  // Wait budget of the parked operations, in units of 16 cycles
  localparam int unsigned ParkBudget = 'h2000;
  // Read latency of the source line of a failing ENQ and of the lines behind held entries
  localparam int unsigned SlowSource = 400;
  localparam int unsigned SlowFill = 1500;
  localparam int unsigned BufferBytes = 64;

  // Case outcomes, printed as they come and failed together at the end, because the first
  // error stops the simulator
  string failures[$];

  function automatic void note_case(string label, bit pass, string detail);
    $display("%s %s: %s", pass ? "case ok  " : "CASE FAIL", label, detail);
    if (!pass) failures.push_back({label, ": ", detail});
  endfunction

  function automatic void report_cases(string test);
    string text;
    if (failures.size() == 0) return;
    text = $sformatf("%s: %0d cases failed", test, failures.size());
    foreach (failures[i]) text = {text, "\n  ", failures[i]};
    tb_error(text);
  endfunction

  function automatic void check_status(aln_cmd_rec rec, aln_status_e status, string label);
    if (!rec.done) begin
      note_case(label, 1'b0, $sformatf("%s expected %s, still running", rec.describe(),
                                       status.name()));
    end else begin
      note_case(label, rec.status == status, $sformatf("%s expected %s, saw %s", rec.describe(),
                                                       status.name(), rec.status.name()));
    end
  endfunction

  function automatic void check_value(string label, string field, logic [63:0] seen,
                                      logic [63:0] expected);
    note_case(label, seen == expected, $sformatf("%s expected %h, saw %h", field, expected, seen));
  endfunction

  task automatic flushed_line(aln_gaddr_t handle, output aln_line_t line);
    aln_cmd_rec rec;
    rec = cmd(int'(home_of(handle)), 6, OP_DESC_FLUSH, handle);
    run_sync(rec);
    line = mem_line(handle);
  endtask

  // Domain of every core on one tile, as written to CORE_DOMAIN
  task automatic set_core_domains(int tile, int domains[LocalCores]);
    logic [63:0] value;
    value = '0;
    for (int c = 0; c < LocalCores; c++) begin
      value[4*c+:4] = 4'(domains[c]);
      model.core_domain[tile * CoreSlots + c] = domains[c];
    end
    drivers[tile].priv_write(PrivPage, PRIV_CORE_DOMAIN, value);
  endtask

  // Window 0 of a domain on every tile, the model's windows of that domain replaced
  task automatic set_window(int domain, aln_gaddr_t base, aln_gaddr_t limit, aln_rights_t rights);
    logic [11:0] offset;
    offset = 12'(domain * WindowsPerDomain * WindowStride);
    model.windows.delete(domain);
    model.add_window(domain, base, limit, rights);
    for (int t = 0; t < g_num_tiles; t++) begin
      drivers[t].priv_write(WindowPage, offset, 64'(base));
      drivers[t].priv_write(WindowPage, offset + 12'd8, 64'(limit));
      drivers[t].priv_write(WindowPage, offset + 12'd16, 64'(rights));
    end
  endtask

  // Failed ENQ whose pool is refilled by a parked POOL_PUSH

  task automatic failed_enq_case(string label, bit list, int initiator);
    aln_gaddr_t handle;
    aln_gaddr_t source;
    aln_gaddr_t spare;
    aln_gaddr_t node;
    aln_cmd_rec push;
    aln_cmd_rec enq;
    aln_cmd_rec rec;
    aln_line_t line;
    logic [63:0] value;
    handle = list ? make_list(1, 1'b1, BufferBytes, 1, 4, 4)
                  : make_ring(1, 2, 1'b1, BufferBytes, 1, 4);
    spare = alloc(1, BufferBytes + 8);
    source = alloc(initiator, LineBytes);
    poke_random(source, 32);

    // Pool full, so the push parks
    push = cmd(1, 0, OP_POOL_PUSH, handle, 64'(spare), '0, '0, 0, ParkBudget);
    launch_async(push);
    cycles(300);
    note_case({label, " push parks"}, !push.done,
              push.done ? $sformatf("POOL_PUSH completed %s at once", push.status.name())
                        : "POOL_PUSH waiting");

    // The pop wakes the push well before the failing source read is answered
    g_read_err[line_of(source)] = 1'b1;
    g_line_latency[line_of(source)] = SlowSource;
    enq = cmd(initiator, 1, OP_ENQ, handle, 64'(source), '0, '0, 32);
    run_sync(enq);
    wait_until_done(push, 4000);
    g_read_err.delete(line_of(source));
    g_line_latency.delete(line_of(source));
    check_status(enq, ST_BAD_DESC, {label, " ENQ with a full pool"});
    check_status(push, ST_OK, {label, " woken POOL_PUSH"});

    for (int i = 0; i < 4; i++) begin
      if (list) begin
        node = make_node(1);
        value = 64'(node);
      end else begin
        value = 64'h5a00 + 64'(i);
      end
      rec = cmd(1, 2, OP_ENQ_PTR, handle, value);
      run_sync(rec);
      check_status(rec, ST_OK, $sformatf("%s ENQ_PTR %0d of 4", label, i + 1));
    end
    flushed_line(handle, line);
    check_value({label, " flushed"}, "pending", 64'(line[192+:32]), 64'd0);

    for (int i = 0; i < 4; i++) begin
      rec = cmd(1, 3, OP_DEQ_PTR, handle);
      run_sync(rec);
    end
  endtask

  task automatic test_failed_enq_pending();
    failures.delete();
    failed_enq_case("ring", 1'b0, 1);
    failed_enq_case("list", 1'b1, 1);
    failed_enq_case("remote ring", 1'b0, 0);
    failed_enq_case("remote list", 1'b1, 0);
    check_end("failed_enq_pending");
    report_cases("failed_enq_pending");
  endtask

  // DEQ that delivers no bytes

  task automatic deq_node_case(string label, int initiator);
    aln_gaddr_t list;
    aln_gaddr_t node;
    aln_gaddr_t base;
    aln_cmd_rec rec;
    aln_line_t line;
    logic [31:0] top;
    logic [31:0] capacity;
    bit ok;
    list = make_list(1, 1'b1, BufferBytes, 2);
    base = pool_array(list);
    node = make_node(1);
    run_sync(cmd(1, 0, OP_POOL_POP, list));
    rec = cmd(1, 1, OP_ENQ_PTR, list, 64'(node));
    run_sync(rec);
    check_status(rec, ST_OK, {label, " ENQ_PTR of a node"});
    rec = cmd(initiator, 2, OP_DEQ, list, 64'(alloc(initiator, LineBytes)), '0, '0, 32);
    run_sync(rec);
    check_status(rec, ST_OK, {label, " DEQ of 32 bytes"});
    check_value({label, " DEQ"}, "result 0", rec.result0, 64'(node));
    check_value({label, " DEQ"}, "result 1", 64'(rec.result1[39:0]), 64'd0);
    flushed_line(list, line);
    model.pool_fields(line, base, top, capacity, ok);
    check_value({label, " flushed"}, "pool top", 64'(top), 64'd2);
    check_value({label, " flushed"}, "pool word 1", mem_read64(base + 8), 64'(node));
    check_value({label, " flushed"}, "count", 64'(line[224+:32]), 64'd0);
  endtask

  task automatic deq_empty_case(string label, int initiator);
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t buffer;
    aln_cmd_rec rec;
    aln_ring_desc_t desc;
    ring = make_ring(1, 2, 1'b1, BufferBytes, 2);
    source = alloc(1, LineBytes);
    poke_random(source, 40);
    rec = cmd(1, 0, OP_ENQ, ring, 64'(source), '0, '0, 40);
    run_sync(rec);
    check_status(rec, ST_OK, {label, " ENQ of 40 bytes"});
    buffer = rec.result0[47:0];
    rec = cmd(initiator, 1, OP_DEQ, ring, 64'(alloc(initiator, LineBytes)), '0, '0, 0);
    run_sync(rec);
    check_status(rec, ST_OK, {label, " DEQ of 0 bytes"});
    check_value({label, " DEQ"}, "result 0", rec.result0, 64'(buffer));
    check_value({label, " DEQ"}, "result 1", 64'(rec.result1[39:0]), 64'd0);
    flushed_line(ring, desc);
    check_value({label, " flushed"}, "pool top", 64'(desc.pool_top), 64'd2);
    check_value({label, " flushed"}, "pool word 1", mem_read64(desc.pool_base + 8), 64'(buffer));
    check_value({label, " flushed"}, "published", 64'(desc.tail - desc.head), 64'd0);
  endtask

  task automatic test_deq_zero_bytes();
    failures.delete();
    deq_node_case("node on a payload list", 1);
    deq_empty_case("payload ring", 1);
    deq_node_case("remote, node on a payload list", 0);
    deq_empty_case("remote, payload ring", 0);
    check_end("deq_zero_bytes");
    report_cases("deq_zero_bytes");
  endtask

  // Windows that hold part of the handle's line

  function automatic string offset_text(aln_gaddr_t address, aln_gaddr_t handle);
    if (address == handle) return "h";
    if (address > handle) return $sformatf("h+%0d", address - handle);
    return $sformatf("h-%0d", handle - address);
  endfunction

  task automatic test_window_line();
    aln_gaddr_t handle;
    aln_gaddr_t low[7];
    aln_gaddr_t high[7];
    aln_rights_t rights;
    aln_cmd_rec rec;
    aln_log_rec_t entry;
    logic [63:0] word;
    int count;
    int first_l2;
    longint unsigned overflow;
    int scored;
    failures.delete();
    scored = 0;
    handle = alloc(1, 2 * LineBytes, 8192) + LineBytes;
    word = 64'h7700;
    poke_line(handle, '0);
    poke64(handle + 56, word);
    rights = aln_rights_t'(AllRights);
    low = '{handle, handle, handle - 64, handle, handle - 4096, handle, handle - 64};
    high = '{handle + 62, handle, handle + 31, handle + 32, handle + 1, handle + 63, handle + 127};
    set_core_domains(0, '{0, 0, 0, 0, 0, 0, 0, 1});
    set_core_domains(1, '{0, 0, 0, 0, 0, 0, 0, 1});
    clear_logs();

    // Five windows short of the line, then two that hold it
    for (int i = 0; i < 7; i++) begin
      for (int t = 1; t >= 0; t--) begin
        string label;
        bit denied;
        denied = i < 5;
        label = $sformatf("window [%s, %s] from tile %0d", offset_text(low[i], handle),
                          offset_text(high[i], handle), t);
        set_window(1, low[i], high[i], rights);
        cycles(8);
        if (denied) begin
          g_read_err[line_of(handle)] = 1'b1;
          g_write_err[line_of(handle)] = 1'b1;
        end
        first_l2 = l2_next;
        rec = cmd(t, 7, OP_FETCH_ADD, handle, 64'd1, 64'd7);
        run_sync(rec);
        g_read_err.delete(line_of(handle));
        g_write_err.delete(line_of(handle));
        check_status(rec, denied ? ST_DENIED : ST_OK, {label, " FETCH_ADD word 7"});
        if (!denied) begin
          check_value(label, "result 0", rec.result0, word);
          word++;
        end
        note_case({label, " L2"}, l2_next == first_l2,
                  $sformatf("expected no line command, saw %0d", l2_next - first_l2));
        for (int k = 0; k < 2; k++) begin
          read_status(k, count, overflow);
          if (k == 1 && denied) begin
            if (count > 0) read_record(1, 0, entry);
            note_case({label, " log"}, count == 1 && entry.code == CodeDenied
                      && entry.address == 64'(handle) && entry.tile == t && entry.core == 7
                      && entry.opcode == 6'(OP_FETCH_ADD),
                      count == 0 ? "expected one denied record, saw none"
                      : $sformatf({"expected one record code 3 at %h t%0d.c7 FETCH_ADD, saw %0d, ",
                                   "the first code %0d at %h t%0d.c%0d opcode %h"}, handle, t,
                                  count, entry.code, entry.address, entry.tile, entry.core,
                                  entry.opcode));
          end else begin
            note_case($sformatf("%s log of tile %0d", label, k), count == 0,
                      $sformatf("expected no record, saw %0d", count));
          end
        end
        clear_logs();

        // Scored while the model's windows are the ones the command met
        if (failures.size() == scored) void'(board.check_all(label));
        else board.records.delete();
        scored = failures.size();
      end

      // The line as domain 0 sees it, before the windows that hold it
      if (i == 4) begin
        rec = cmd(1, 0, OP_FETCH_ADD, handle, 64'd0, 64'd7);
        run_sync(rec);
        check_status(rec, ST_OK, "domain 0 read of word 7");
        check_value("domain 0 read of word 7", "result 0", rec.result0, word);
        check_value("memory word 7", "value", mem_read64(handle + 56), 64'h7700);
      end
    end
    report_cases("window_line");

    // Each case's records were scored and dropped, so check_end finds no handle to flush
    rec = cmd(int'(home_of(handle)), 0, OP_DESC_FLUSH, handle);
    run_sync(rec);
    check_end("window_line");
  endtask

  // A parked POOL_PUSH against a later one after a POOL_POP

  task automatic test_wake_order();
    aln_gaddr_t pool;
    aln_cmd_rec parked;
    aln_cmd_rec pop;
    aln_cmd_rec late;
    aln_cmd_rec rec;
    logic [1:0] resp[3];
    int tags[3];
    int overtaken;
    failures.delete();
    overtaken = 0;
    pool = make_pool(1, 2, 2, BufferBytes, 4);
    for (int spacing = 2; spacing <= 200; spacing++) begin
      string label;
      label = $sformatf("spacing %0d", spacing);
      parked = cmd(1, 0, OP_POOL_PUSH, pool, 64'(alloc(1, BufferBytes)), '0, '0, 0, ParkBudget);
      pop = cmd(1, 1, OP_POOL_POP, pool);
      late = cmd(1, 2, OP_POOL_PUSH, pool, 64'(alloc(1, BufferBytes)));
      stage_fields(parked);
      stage_fields(pop);
      stage_fields(late);
      tags = '{drivers[1].free_tag(0), drivers[1].free_tag(1), drivers[1].free_tag(2)};
      board.add(parked);
      board.add(pop);
      board.add(late);

      // Launch words at 0, 100 and 100 + spacing cycles
      fork
        launch_word(parked, tags[0], resp[0]);
        begin
          cycles(100);
          launch_word(pop, tags[1], resp[1]);
        end
        begin
          cycles(100 + spacing);
          launch_word(late, tags[2], resp[2]);
        end
      join
      foreach (resp[i]) if (resp[i] != RESP_OKAY) tb_error({label, ": launch refused"});
      wait_until_done(pop);
      wait_until_done(late);
      wait_until_done(parked, 2000);
      $display("%s: launches %0d and %0d cycles apart, push %s, pop %s, new push %s", label,
               pop.launch_time - parked.launch_time, late.launch_time - pop.launch_time,
               parked.done ? parked.status.name() : "still parked", pop.status.name(),
               late.status.name());
      if (!parked.done || parked.status != ST_OK || late.status != ST_FULL) begin
        overtaken++;
        failures.push_back($sformatf({"%s: expected the parked push OK and the new push FULL, ",
                                      "saw %s and %s"}, label,
                                     parked.done ? parked.status.name() : "still parked",
                                     late.status.name()));
      end
      if (!parked.done) begin
        rec = cmd(1, 3, OP_DESC_INVALIDATE, pool);
        run_sync(rec);
        wait_until_done(parked);
      end
    end
    $display("wake_order: the new push overtook the parked one at %0d of 199 spacings",
             overtaken);
    check_end("wake_order");
    report_cases("wake_order");
  endtask

  // Parts of the ordering table under long-held entries

  bit parts_traffic = 1'b0;

  task automatic failing_cas_loop(int tile, int core);
    aln_gaddr_t line;
    while (parts_traffic) begin
      line = make_line(1, 64'd1);
      g_line_latency[line_of(line)] = SlowFill;
      launch_async(cmd(tile, core, OP_CAS, line, 64'd0, 64'd2, 64'd0));
    end
  endtask

  task automatic test_table_parts();
    int active[$];
    int weight[int];
    int part[int];
    int current[int];
    int most[int];
    logic [63:0] value;
    logic [63:0] weights;
    longint unsigned since[int];
    longint unsigned longest[int];
    longint unsigned start;
    longint unsigned waited;
    int total;
    int samples;
    int pair;
    int held;
    int fewest;
    int held_then[int];
    // A domain above its part while another waits below its own, longer than a grant takes
    localparam int unsigned Persist = 64;
    localparam int unsigned WarmCycles = 9000;
    localparam int unsigned WindowCycles = 30000;
    failures.delete();
    if (OtEntries == 16) begin
      active = '{1, 2, 3};
      weight[1] = 1;
      weight[2] = 2;
      weight[3] = 4;
      set_core_domains(0, '{0, 0, 0, 0, 0, 0, 0, 0});
      set_core_domains(1, '{1, 1, 2, 2, 3, 3, 0, 0});
    end else begin
      active = '{1, 2, 3, 4};
      weight[1] = 1;
      weight[2] = 1;
      weight[3] = 2;
      weight[4] = 4;
      set_core_domains(0, '{3, 3, 4, 4, 4, 4, 4, 4});
      set_core_domains(1, '{1, 1, 2, 2, 3, 3, 4, 4});
    end
    total = 0;
    weights = '0;
    foreach (active[i]) begin
      total += weight[active[i]];
      weights[4*active[i]+:4] = 4'(weight[active[i]]);
      set_window(active[i], '0, 48'hffff_ffff_ffff, aln_rights_t'(AllRights));
    end
    for (int t = 0; t < g_num_tiles; t++) priv_wr(t, PRIV_DOM_WEIGHT, weights);
    foreach (active[i]) begin
      int d;
      d = active[i];
      part[d] = (OtEntries - 1) * weight[d] / total;
      if (part[d] < 1) part[d] = 1;
      most[d] = 0;
      $display("table_parts: domain %0d weight %0d part %0d of %0d entries", d, weight[d],
               part[d], OtEntries);
    end

    // Eight failing CASes in flight on every core of an active domain
    parts_traffic = 1'b1;
    for (int t = 0; t < g_num_tiles; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        if (model.domain_of(tile, core) == 0) continue;
        fork
          failing_cas_loop(tile, core);
        join_none
      end
    end
    cycles(WarmCycles);
    priv_wr(1, PRIV_CTRL, 64'h100);
    start = g_cycle;

    // Snapshots of every domain's current count
    samples = 0;
    fewest = OtEntries;
    while (g_cycle - start < WindowCycles) begin
      held = 0;
      foreach (active[i]) begin
        priv_rd(1, PRIV_COUNTERS + 12'(64 * active[i] + 32), value);
        current[active[i]] = int'(value[7:0]);
        held += current[active[i]];
        if (current[active[i]] > most[active[i]]) most[active[i]] = current[active[i]];
      end
      if (held < fewest) fewest = held;
      samples++;
      foreach (active[i]) begin
        foreach (active[k]) begin
          int above;
          int below;
          above = active[i];
          below = active[k];
          if (above == below) continue;
          pair = above * 32 + below;
          if (current[above] > part[above] && current[below] < part[below]) begin
            if (!since.exists(pair)) since[pair] = g_cycle;
            if (!longest.exists(pair) || g_cycle - since[pair] > longest[pair]) begin
              longest[pair] = g_cycle - since[pair];
              held_then[pair] = held;
            end
          end else begin
            since.delete(pair);
          end
        end
      end
    end

    // Peaks, and the waits that make the parts apply
    foreach (active[i]) begin
      int d;
      d = active[i];
      priv_rd(1, PRIV_COUNTERS + 12'(64 * d + 32), value);
      priv_rd(1, PRIV_COUNTERS + 12'(64 * d + 16), waited);
      $display("table_parts: domain %0d part %0d, peak %0d, most seen %0d, waited %0d of %0d cycles",
               d, part[d], value[15:8], most[d], waited, g_cycle - start);
      if (waited < (g_cycle - start) * 9 / 10) begin
        failures.push_back($sformatf({"domain %0d waited for admission %0d of %0d cycles, ",
                                      "so the parts were not in force"}, d, waited,
                                     g_cycle - start));
      end
    end
    $display("table_parts: %0d snapshots, at least %0d entries held in each", samples, fewest);
    foreach (longest[key]) begin
      note_case($sformatf("domain %0d above its part %0d while domain %0d is below its part %0d",
                          key / 32, part[key / 32], key % 32, part[key % 32]),
                longest[key] < Persist,
                $sformatf("expected at most %0d cycles, held %0d cycles, %0d entries in use",
                          Persist - 1, longest[key], held_then[key]));
    end

    parts_traffic = 1'b0;
    g_line_latency.delete();
    wait_all_done();
    void'(board.check_all("table_parts"));
    void'(model.compare_memory("table_parts"));
    report_cases("table_parts");
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_closure_queue_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"failed_enq_pending", "deq_zero_bytes", "window_line", "wake_order",
                          "table_parts"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "failed_enq_pending": test_failed_enq_pending();
        "deq_zero_bytes": test_deq_zero_bytes();
        "window_line": test_window_line();
        "wake_order": test_wake_order();
        "table_parts": test_table_parts();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_closure_queue_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
