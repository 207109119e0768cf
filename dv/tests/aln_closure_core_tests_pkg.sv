// Top-level tests of read ordering on one AXI ID, full-pool dequeues, sync results across reset
// and the domain counters under held write responses
package aln_closure_core_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_notify_tests_pkg::*;

  localparam logic [3:0] CodeDataRange = 4'd10;
  localparam int unsigned LogKept = 16;
  localparam int unsigned QuietCores = 4;
  localparam logic [11:0] CommandRegs[4] = '{PG_HANDLE, PG_OPERAND0, PG_OPERAND1, PG_OPERAND2};
  localparam logic [11:0] PageRegs[10] = '{PG_HANDLE, PG_OPERAND0, PG_OPERAND1, PG_OPERAND2,
                                           PG_SYNC_STATUS, PG_SYNC_RESULT0, PG_SYNC_RESULT1,
                                           PG_SLOT_BUSY, PG_CQ_HEAD, PG_CQ_TAIL};
  localparam logic [63:0] ClearCounters = 64'h100;

  function automatic string reg_name(logic [11:0] offset);
    case (offset)
      PG_HANDLE: return "HANDLE";
      PG_OPERAND0: return "OPERAND0";
      PG_OPERAND1: return "OPERAND1";
      PG_OPERAND2: return "OPERAND2";
      PG_SYNC_STATUS: return "SYNC_STATUS";
      PG_SYNC_RESULT0: return "SYNC_RESULT0";
      PG_SYNC_RESULT1: return "SYNC_RESULT1";
      PG_SLOT_BUSY: return "SLOT_BUSY";
      PG_CQ_HEAD: return "CQ_HEAD";
      PG_CQ_TAIL: return "CQ_TAIL";
      default: return $sformatf("offset %h", offset);
    endcase
  endfunction

  task automatic page_wr(int tile, int core, logic [11:0] offset, logic [63:0] value);
    logic [1:0] resp;
    drivers[tile].write(core * 16 + 6, drivers[tile].page_addr(core, offset), value, 1'b0, resp);
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("tile %0d core %0d: write of %s answered %0d, expected OKAY", tile, core,
                         reg_name(offset), resp));
    end
  endtask

  task automatic page_read(int tile, int core, logic [11:0] offset, output logic [63:0] value);
    logic [63:0] data[$];
    logic [1:0] resp;
    drivers[tile].read(core * 16 + 7, drivers[tile].page_addr(core, offset), 1, 1'b0, data, resp);
    value = data[0];
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("tile %0d core %0d: read of %s answered %0d, expected OKAY", tile, core,
                         reg_name(offset), resp));
    end
  endtask

  // Records of one code in a tile's log; a log that lost records cannot be judged
  task automatic count_records(int tile, logic [3:0] code, string label, output int found,
                               output aln_log_rec_t first);
    int count;
    longint unsigned overflow;
    aln_log_rec_t rec;
    read_status(tile, count, overflow);
    found = 0;
    first = '{default: '0};
    if (overflow != 0) begin
      tb_error($sformatf("%s: tile %0d log overflowed (%0d records not kept), so records of %s",
                         label, tile, overflow, "code 10 may have been lost"));
      return;
    end
    for (int i = 0; i < count && i < LogKept; i++) begin
      read_record(tile, i, rec);
      if (rec.code != code) continue;
      if (found == 0) first = rec;
      found++;
    end
  endtask

  task automatic empty_logs();
    for (int t = 0; t < g_num_tiles; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
  endtask

  // Several reads on one ID

  bit noise_on;
  logic [63:0] quiet_regs[QuietCores][4];

  function automatic logic [SubAddrWidth-1:0] reg_addr(int core, int reg_index);
    return drivers[0].page_addr(core, CommandRegs[reg_index]);
  endfunction

  // Reads on IDs of their own, single beats and bursts over the four command registers
  task automatic noise_reads(int id, string label);
    while (noise_on) begin
      int core;
      int first;
      int beats;
      logic [63:0] data[$];
      logic [1:0] resp;
      cycles($urandom_range(12));
      core = $urandom_range(QuietCores - 1);
      first = $urandom_range(3);
      beats = $urandom_range(4 - first, 1);
      drivers[0].read(id, reg_addr(core, first), beats, 1'b0, data, resp);
      if (resp != RESP_OKAY) tb_error($sformatf("%s: read on ID %h answered %0d", label, id, resp));
      foreach (data[i]) begin
        if (data[i] != quiet_regs[core][first + i]) begin
          tb_error($sformatf("%s: read on ID %h of core %0d %s: expected %h, seen %h", label, id,
                             core, reg_name(CommandRegs[first + i]),
                             quiet_regs[core][first + i], data[i]));
        end
      end
    end
  endtask

  // Sync FETCH_ADDs whose held status reads come and go on their cores' IDs
  task automatic noise_commands(int core, aln_gaddr_t counters[2]);
    while (noise_on) begin
      aln_cmd_rec rec;
      rec = cmd(0, core, OP_FETCH_ADD, counters[$urandom_range(1)], 64'(core + 1));
      run_sync(rec);
      expect_status(rec, ST_OK, "same_id_reads noise");
      cycles($urandom_range(20));
    end
  endtask

  task automatic test_same_id_reads();
    string label;
    aln_gaddr_t counters[2];
    int train_ids[4] = '{8'h20, 8'h33, 8'h0a, 8'h9c};
    int ready_percent[3] = '{100, 60, 25};
    int rounds;
    int deadline;
    label = "same_id_reads";
    rounds = 60;
    deadline = 20000;

    for (int c = 0; c < QuietCores; c++) begin
      quiet_regs[c][0] = 64'(gaddr(0, 64'h2000_0000 + 64'(c) * 64'h1000));
      for (int r = 1; r < 4; r++) quiet_regs[c][r] = {$urandom, $urandom};
      for (int r = 0; r < 4; r++) page_wr(0, c, CommandRegs[r], quiet_regs[c][r]);
    end
    counters[0] = make_line(0, 64'd100);
    counters[1] = make_line(1, 64'd200);

    noise_on = 1'b1;
    for (int c = QuietCores; c < LocalCores; c++) begin
      automatic int core = c;
      fork
        noise_commands(core, counters);
      join_none
    end
    for (int i = 0; i < 3; i++) begin
      automatic int id = 8'h90 + i;
      fork
        noise_reads(id, label);
      join_none
    end

    for (int round = 0; round < rounds; round++) begin
      aln_read_train train;
      int train_id;
      int length;
      int expected_core[$];
      int expected_reg[$];
      int waited;
      train = new();
      train_id = train_ids[round % 4];
      length = 5 + $urandom_range(3);
      g_ready_percent = ready_percent[(round / 4) % 3];

      // Train on one ID, with reads on other IDs between them from the fifth round on
      for (int i = 0; i < length; i++) begin
        int core;
        int reg_index;
        int gap;
        if (round >= 4 && i > 0 && $urandom_range(2) == 0) begin
          core = $urandom_range(QuietCores - 1);
          reg_index = $urandom_range(3);
          train.add(8'ha0 + $urandom_range(3), reg_addr(core, reg_index));
          expected_core.push_back(core);
          expected_reg.push_back(reg_index);
        end
        core = $urandom_range(QuietCores - 1);
        reg_index = $urandom_range(3);
        gap = (round % 3 == 0) ? 0 : $urandom_range(6);
        train.add(train_id, reg_addr(core, reg_index), gap);
        expected_core.push_back(core);
        expected_reg.push_back(reg_index);
      end
      drivers[0].read_train(train);

      waited = 0;
      while (!train.all_answered() && waited < deadline) begin
        cycles(1);
        waited++;
      end
      if (!train.all_answered()) begin
        foreach (train.ids[i]) begin
          $display("%s round %0d: read %0d on ID %h of core %0d %s issued at cycle %0d %s", label,
                   round, i, train.ids[i], expected_core[i],
                   reg_name(CommandRegs[expected_reg[i]]), train.issued[i],
                   train.answered[i] ? "answered" : "never answered");
        end
        $display("%s round %0d: %0d beats of ID %h arrived and wait for no read", label, round,
                 drivers[0].beats_waiting(train_id), train_id);
        foreach (train.ids[i]) begin
          if (!train.answered[i]) begin
            tb_error($sformatf({"%s round %0d: read %0d of %0d (ID %h, core %0d %s) expected an ",
                                "answer, saw none in %0d cycles"}, label, round, i,
                               train.ids.size(), train.ids[i], expected_core[i],
                               reg_name(CommandRegs[expected_reg[i]]), deadline));
            break;
          end
        end
        noise_on = 1'b0;
        return;
      end
      foreach (train.ids[i]) begin
        logic [63:0] expected;
        expected = quiet_regs[expected_core[i]][expected_reg[i]];
        if (train.resps[i] != RESP_OKAY || train.data[i] != expected) begin
          tb_error($sformatf({"%s round %0d: read %0d on ID %h of core %0d %s: expected %h ",
                              "OKAY, seen %h resp %0d"}, label, round, i, train.ids[i],
                             expected_core[i], reg_name(CommandRegs[expected_reg[i]]), expected,
                             train.data[i], train.resps[i]));
        end
      end
      cycles($urandom_range(30));
    end

    noise_on = 1'b0;
    wait fork;
    g_ready_percent = 80;
    $display("%s: %0d trains answered in order", label, rounds);
    check_end(label);
  endtask

  // DEQ that completes BAD_DESC on a full pool

  bit traffic_running;
  int traffic_loops;

  // Payload ENQ and DEQ pairs of one core on a ring of its own
  task automatic payload_pairs(int tile, int core, aln_gaddr_t ring);
    aln_gaddr_t source;
    aln_gaddr_t destination;
    source = alloc(tile, 1024 + 64) + aln_gaddr_t'(core);
    destination = alloc(tile, 1024 + 64) + aln_gaddr_t'(core + 2);
    traffic_loops++;
    while (traffic_running) begin
      aln_cmd_rec rec;
      int bytes;
      bytes = $urandom_range(1024, 4);
      poke_random(source, bytes);
      rec = cmd(tile, core, OP_ENQ, ring, 64'(source), '0, '0, bytes);
      run_sync(rec);
      expect_status(rec, ST_OK, "deq_bad_desc_bytes traffic ENQ");
      rec = cmd(tile, core, OP_DEQ, ring, 64'(destination), '0, '0, 1024);
      run_sync(rec);
      expect_status(rec, ST_OK, "deq_bad_desc_bytes traffic DEQ");
    end
    traffic_loops--;
  endtask

  // One ENQ, one POOL_PUSH too many, then the DEQ, whose bytes must be at the destination by the
  // time it completes
  task automatic full_pool_deq(int tile, int core, aln_gaddr_t ring, bit async, string label);
    int home_tile;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_gaddr_t extra;
    aln_cmd_rec rec;
    int bytes;
    int length;
    int delivered;
    int wrong;
    int first_wrong;
    byte unsigned expected[$];

    home_tile = int'(home_of(ring));
    bytes = $urandom_range(1024, 4);
    length = ($urandom_range(3) == 0) ? $urandom_range(bytes, 4) : 1024;
    delivered = (bytes < length) ? bytes : length;
    source = alloc(tile, 1024 + 64) + aln_gaddr_t'(8 * $urandom_range(7));
    destination = alloc(tile, 1024 + 64) + aln_gaddr_t'($urandom_range(63));
    extra = alloc(home_tile, 1024);
    poke_random(source, bytes);
    poke_random(destination, length);
    for (int i = 0; i < delivered; i++) expected.push_back(mem_byte(source + aln_gaddr_t'(i)));

    rec = cmd(tile, core, OP_ENQ, ring, 64'(source), '0, '0, bytes);
    run_sync(rec);
    expect_status(rec, ST_OK, {label, " ENQ"});
    rec = cmd(tile, core, OP_POOL_PUSH, ring, 64'(extra));
    run_sync(rec);
    expect_status(rec, ST_OK, {label, " POOL_PUSH of one buffer too many"});

    rec = cmd(tile, core, OP_DEQ, ring, 64'(destination), '0, '0, length);
    if (async) begin
      launch_async(rec);
      while (rec.launched && !rec.done) cycles(1);
    end else begin
      run_sync(rec);
    end

    // Destination as it stands at the completion
    wrong = 0;
    first_wrong = -1;
    for (int i = 0; i < delivered; i++) begin
      if (mem_byte(destination + aln_gaddr_t'(i)) != expected[i]) begin
        if (first_wrong < 0) first_wrong = i;
        wrong++;
      end
    end
    expect_status(rec, ST_BAD_DESC, label);
    if (wrong > 0) begin
      int late;
      int found;
      aln_log_rec_t first;

      // Whether the bytes come later, and what the initiator's log says, for the case notes
      cycles(2000);
      late = 0;
      for (int i = 0; i < delivered; i++) begin
        if (mem_byte(destination + aln_gaddr_t'(i)) != expected[i]) late++;
      end
      count_records(tile, CodeDataRange, label, found, first);
      tb_error($sformatf({"%s: %s (home tile %0d, hop latency up to %0d) completed %s at cycle ",
                          "%0d with %0d of its %0d bytes missing at the destination; byte %0d ",
                          "expected %h, seen %h. 2,000 cycles later %0d are still missing and ",
                          "the initiator's log holds %0d code-10 records, the first at %h"},
                         label, rec.describe(), home_tile, g_hop_max, rec.status.name(),
                         rec.complete_time, wrong, delivered, first_wrong, expected[first_wrong],
                         mem_byte(destination + aln_gaddr_t'(first_wrong)), late, found,
                         first.address));
    end
  endtask

  task automatic test_deq_bad_desc_bytes();
    string label;
    int hops[4] = '{1, 12, 60, 200};
    aln_gaddr_t traffic_ring[2][LocalCores];
    aln_gaddr_t target_ring[2][4];
    int rounds;
    label = "deq_bad_desc_bytes";
    rounds = 8;
    g_mem_max_latency = 200;
    for (int t = 0; t < 2; t++) drivers[t].coal_timeout = 64 + 2 * 200;

    // Cores 0 and 1 dequeue from their own tile, 2 and 3 from the other one
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < 4; c++) target_ring[t][c] = make_ring(c < 2 ? t : 1 - t, 2, 1'b1, 1024, 2);
      for (int c = 4; c < LocalCores; c++) begin
        traffic_ring[t][c] = make_ring((t + c) % 2, 3, 1'b1, 1024, 4);
      end
    end

    traffic_running = 1'b1;
    traffic_loops = 0;
    for (int t = 0; t < 2; t++) begin
      for (int c = 4; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          payload_pairs(tile, core, traffic_ring[tile][core]);
        join_none
      end
    end

    for (int round = 0; round < rounds; round++) begin
      string round_label;
      g_hop_max = hops[round % 4];
      round_label = $sformatf("%s round %0d", label, round);
      empty_logs();
      fork
        begin
          for (int t = 0; t < 2; t++) begin
            for (int c = 0; c < 4; c++) begin
              automatic int tile = t;
              automatic int core = c;
              automatic bit async = (round / 4) % 2 == 1;
              fork
                begin
                  cycles($urandom_range(100));
                  full_pool_deq(tile, core, target_ring[tile][core], async,
                                $sformatf("%s t%0d.c%0d", round_label, tile, core));
                end
              join_none
            end
          end
          wait fork;
        end
      join
      cycles(400);

      // No stray DATA from the full-pool DEQs
      for (int t = 0; t < 2; t++) begin
        int found;
        aln_log_rec_t first;
        count_records(t, CodeDataRange, round_label, found, first);
        if (found > 0) begin
          tb_error($sformatf({"%s: tile %0d log expected no data-out-of-range record (code 10), ",
                              "seen %0d, the first at %h from t%0d.c%0d opcode %h"}, round_label,
                             t, found, first.address, first.tile, first.core, first.opcode));
        end
      end
    end

    traffic_running = 1'b0;
    while (traffic_loops > 0) cycles(16);
    wait_all_done();
    g_hop_max = 12;
    g_mem_max_latency = 40;
    for (int t = 0; t < 2; t++) drivers[t].coal_timeout = 64;
    check_end(label);
  endtask

  // Sync results across a reset

  // Every core's last sync command leaves known nonzero result words: a FETCH_ADD on the even
  // cores (0x1234 on core 0 of tile 0) and a payload DEQ, whose result 1 is its bytes, on the odd
  task automatic known_sync_results(string label);
    aln_gaddr_t handles[2][LocalCores];
    logic [63:0] values[2][LocalCores];
    aln_cmd_rec recs[2][LocalCores];
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        if (c % 2 == 0) begin
          values[t][c] = (t == 0 && c == 0) ? 64'h1234 : {$urandom, $urandom} | 64'h1;
          handles[t][c] = make_line((t + c) % 2, values[t][c]);
        end else begin
          values[t][c] = 64'(8 + 4 * c + 32 * t);
          handles[t][c] = make_ring((t + c) % 2, 2, 1'b1, 256, 2);
        end
      end
    end
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          if (core % 2 == 0) begin
            recs[tile][core] = cmd(tile, core, OP_FETCH_ADD, handles[tile][core], 64'd1);
            run_sync(recs[tile][core]);
          end else begin
            aln_gaddr_t source;
            aln_gaddr_t destination;
            aln_cmd_rec enq;
            source = alloc(tile, 256);
            destination = alloc(tile, 256);
            poke_random(source, int'(values[tile][core]));
            enq = cmd(tile, core, OP_ENQ, handles[tile][core], 64'(source), '0, '0,
                      int'(values[tile][core]));
            run_sync(enq);
            expect_status(enq, ST_OK, label);
            recs[tile][core] = cmd(tile, core, OP_DEQ, handles[tile][core], 64'(destination), '0,
                                   '0, 256);
            run_sync(recs[tile][core]);
          end
        join_none
      end
    end
    wait fork;
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        logic [63:0] seen[2];
        logic [63:0] expected[2];
        expect_status(recs[t][c], ST_OK, label);
        expected[0] = (c % 2 == 0) ? values[t][c] : recs[t][c].result0;
        expected[1] = (c % 2 == 0) ? '0 : values[t][c];
        if (recs[t][c].result0 != expected[0] || recs[t][c].result1 != expected[1]) begin
          tb_error($sformatf("%s: %s returned %h %h, expected %h %h", label,
                             recs[t][c].describe(), recs[t][c].result0, recs[t][c].result1,
                             expected[0], expected[1]));
        end
        page_read(t, c, PG_SYNC_RESULT0, seen[0]);
        page_read(t, c, PG_SYNC_RESULT1, seen[1]);
        if (seen[0] != expected[0] || seen[1] != expected[1]) begin
          tb_error($sformatf({"%s: tile %0d core %0d SYNC_RESULT0 and SYNC_RESULT1 before the ",
                              "reset: expected %h %h, seen %h %h"}, label, t, c, expected[0],
                             expected[1], seen[0], seen[1]));
        end
      end
    end
    void'(board.check_all(label));
  endtask

  // In the first cycle after the reset ends: a status burst on core 0 and a write on core 1. The
  // two are separate tasks without a fork, because Verilator shares the locals of a task that
  // holds a fork between concurrent calls, and these are started once per tile.
  task automatic first_cycle_burst(int tile, string label);
    logic [63:0] data[$];
    logic [1:0] resp;
    drivers[tile].reset_release();
    drivers[tile].read(8'h03, drivers[tile].page_addr(0, PG_SYNC_STATUS), 3, 1'b0, data, resp);
    if (resp != RESP_OKAY || data.size() != 3 || data[0] != '0 || data[1] != '0
        || data[2] != '0) begin
      tb_error($sformatf({"%s: tile %0d status burst in the first cycle after reset: expected ",
                          "OKAY and zeros, seen resp %0d %h %h %h"}, label, tile, resp, data[0],
                         data[1], data[2]));
    end
  endtask

  task automatic first_cycle_write(int tile, logic [63:0] pattern, string label);
    logic [1:0] resp;
    drivers[tile].reset_release();
    drivers[tile].write(8'h13, drivers[tile].page_addr(1, PG_OPERAND0), pattern, 1'b0, resp);
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("%s: tile %0d write in the first cycle after reset answered %0d", label,
                         tile, resp));
    end
  endtask

  task automatic check_pages_zero(int tile, logic [63:0] pattern, string label);
    for (int c = 0; c < LocalCores; c++) begin
      foreach (PageRegs[r]) begin
        logic [63:0] seen;
        logic [63:0] expected;
        expected = (c == 1 && PageRegs[r] == PG_OPERAND0) ? pattern : '0;
        page_read(tile, c, PageRegs[r], seen);
        if (seen != expected) begin
          tb_error($sformatf("%s: tile %0d core %0d %s after reset: expected %h, seen %h", label,
                             tile, c, reg_name(PageRegs[r]), expected, seen));
        end
      end
    end
  endtask

  task automatic fresh_model();
    model = new();
    board = new(model);
    model.add_window(0, '0, 48'hffff_ffff_ffff, aln_rights_t'(AllRights));
  endtask

  task automatic working_after_reset(string label);
    aln_gaddr_t counter;
    counter = make_line(0, 64'd7);
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          run_sync(cmd(tile, core, OP_FETCH_ADD, counter, 64'd1));
        join_none
      end
    end
    wait fork;
    check_end(label);
  endtask

  task automatic test_sync_result_reset();
    string label;
    logic [63:0] pattern;

    // Engine of tile 0 reset alone, tile 1 and the mesh running
    label = "sync_result_reset engine 0";
    pattern = {$urandom, $urandom};
    known_sync_results(label);
    drivers[0].running = 1'b0;
    tile_reset_n[0] = 1'b0;
    cycles(1);
    drivers[0].clear();
    clear_cq(0);
    fresh_model();
    cycles(11);
    tile_reset_n[0] = 1'b1;
    fork
      first_cycle_burst(0, label);
      first_cycle_write(0, pattern, label);
    join
    check_pages_zero(0, pattern, label);
    reconfigure(0);
    working_after_reset(label);

    // Every tile and the mesh together
    label = "sync_result_reset everything";
    pattern = {$urandom, $urandom};
    known_sync_results(label);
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
    fresh_model();
    cycles(11);
    mesh_reset_n = 1'b1;
    for (int t = 0; t < g_num_tiles; t++) begin
      tile_reset_n[t] = 1'b1;
      router_up[t] = 1'b1;
    end
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        first_cycle_burst(tile, label);
        first_cycle_write(tile, pattern, label);
      join_none
    end
    wait fork;
    for (int t = 0; t < g_num_tiles; t++) check_pages_zero(t, pattern, label);
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        reconfigure(tile);
      join_none
    end
    wait fork;
    working_after_reset(label);
  endtask

  // Peak against current in the counters word

  bit counters_reading;
  bit counters_clear_request;
  int counters_reads;
  int counters_top_current;

  // Reads COUNTERS +32 of domain 0 back to back; the clear is made here so that no read
  // straddles it
  task automatic watch_counters(int tile, string label);
    int largest;
    int last_peak;
    largest = 0;
    last_peak = 0;
    while (counters_reading) begin
      logic [63:0] value;
      longint unsigned issued;
      int current;
      int peak;
      if (counters_clear_request) begin
        priv_wr(tile, PRIV_CTRL, ClearCounters);
        counters_clear_request = 1'b0;
        largest = 0;
        last_peak = 0;
      end
      issued = g_cycle;
      priv_rd(tile, PRIV_COUNTERS + 12'd32, value);
      counters_reads++;
      current = int'(value[7:0]);
      peak = int'(value[15:8]);
      if (current > counters_top_current) counters_top_current = current;
      if (peak < current) begin
        tb_error($sformatf({"%s: COUNTERS +32 of domain 0 read at cycle %0d (word %h): peak ",
                            "expected at least current %0d, seen %0d"}, label, issued, value,
                           current, peak));
      end else if (peak < largest) begin
        tb_error($sformatf({"%s: COUNTERS +32 of domain 0 read at cycle %0d (word %h): peak ",
                            "expected at least %0d, the largest current read since the clear, ",
                            "seen %0d"}, label, issued, value, largest, peak));
      end else if (peak < last_peak) begin
        tb_error($sformatf("%s: peak fell from %0d to %0d at cycle %0d without a clear", label,
                           last_peak, peak, issued));
      end
      if (current > largest) largest = current;
      last_peak = peak;
    end
  endtask

  task automatic launch_ptr_burst(aln_gaddr_t rings[2][LocalCores][$], int round);
    fork
      begin
        for (int t = 0; t < 2; t++) begin
          for (int c = 0; c < LocalCores; c++) begin
            automatic int tile = t;
            automatic int core = c;
            fork
              for (int k = 0; k < rings[tile][core].size(); k++) begin
                launch_async(cmd(tile, core, OP_ENQ_PTR, rings[tile][core][k],
                                 {16'(round + 1), 8'(tile), 8'(core), 32'(k)}));
              end
            join_none
          end
        end
        wait fork;
      end
    join
  endtask

  task automatic test_counters_peak();
    string label;
    aln_gaddr_t rings[2][LocalCores][$];
    int local_rings;
    int remote_rings;
    label = "counters_peak";
    local_rings = (OtEntries >= 64) ? 8 : 4;
    remote_rings = local_rings / 2;

    // Distinct rings on tile 0 for every core of both tiles
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        for (int k = 0; k < (t == 0 ? local_rings : remote_rings); k++) begin
          rings[t][c].push_back(make_ring(0, 3, 1'b0, 8, 0));
        end
      end
    end

    counters_reading = 1'b1;
    counters_clear_request = 1'b0;
    counters_reads = 0;
    counters_top_current = 0;
    fork
      watch_counters(0, label);
    join_none

    // Completion entries land in memory long before their write responses, so the interrupt
    // check of the core model waits for as long as the responses are held. Round 1 trickles the
    // responses of both tiles, so tile 1's levels can lag their entries by more than the usual
    // limit as well.
    for (int t = 0; t < 2; t++) drivers[t].coal_timeout = 400000;
    for (int round = 0; round < 3; round++) begin
      g_bresp_percent = (round == 1) ? 5 : 100;
      g_bresp_hold[0] = (round != 1);
      launch_ptr_burst(rings, round);
      cycles(1500);

      // Clear while entries are held, then let the writes answer
      if (round == 2) begin
        counters_clear_request = 1'b1;
        while (counters_clear_request) cycles(1);
        cycles(500);
      end
      g_bresp_hold[0] = 1'b0;
      g_bresp_percent = 100;
      wait_all_done(400000);
      cycles(200);
      $display("%s round %0d: %0d reads so far, largest current %0d", label, round,
               counters_reads, counters_top_current);
    end

    counters_reading = 1'b0;
    wait fork;
    for (int t = 0; t < 2; t++) drivers[t].coal_timeout = 64;
    begin
      logic [63:0] value;
      priv_rd(0, PRIV_COUNTERS + 12'd32, value);
      if (value[7:0] != 0) begin
        tb_error($sformatf("%s: current of domain 0 with nothing in flight: expected 0, seen %0d",
                           label, value[7:0]));
      end
    end
    if (counters_top_current < 2) begin
      tb_error($sformatf("%s: the reads saw at most %0d entries held, expected a build-up", label,
                         counters_top_current));
    end
    check_end(label);
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_closure_core_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"same_id_reads", "deq_bad_desc_bytes", "sync_result_reset",
                          "counters_peak"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "same_id_reads": test_same_id_reads();
        "deq_bad_desc_bytes": test_deq_bad_desc_bytes();
        "sync_result_reset": test_sync_result_reset();
        "counters_peak": test_counters_peak();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_closure_core_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
