// Admission unit testbench with a reference rights check and a flat round-robin monitor
module tb_admission;
  import aln_pkg::*;

  localparam int unsigned TileId = 5;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned UsedDomains = 4;
  localparam longint unsigned RegionBytes = 64'h10_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Device under test
  aln_cfg_t cfg;
  logic cmd_valid;
  aln_cmd_t cmd;
  logic credit_valid, credit_ready;
  aln_core_id_t credit;
  logic result_valid, result_ready;
  aln_result_t result;
  logic alloc_valid, alloc_ready;
  aln_cmd_t alloc;
  logic free_valid, free_engine, free_take;
  aln_domain_t free_domain;
  logic park_valid, unpark_valid;
  aln_domain_t park_domain, unpark_domain;
  logic graph_room;
  aln_dom_evt_t dom_evt;
  logic err_valid;
  aln_err_t err;

  aln_admission u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tile_id_i      (aln_tile_t'(TileId)),
      .cfg_i          (cfg),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .credit_valid_o (credit_valid),
      .credit_o       (credit),
      .credit_ready_i (credit_ready),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_ready_i (result_ready),
      .alloc_valid_o  (alloc_valid),
      .alloc_o        (alloc),
      .alloc_ready_i  (alloc_ready),
      .free_valid_i   (free_valid),
      .free_domain_i  (free_domain),
      .free_engine_i  (free_engine),
      .free_tracked_i (1'b0),
      .free_take_i    (free_take),
      .vacate_i       (1'b0),
      .vacate_take_i  (1'b0),
      .park_valid_i   (park_valid),
      .park_first_i   (park_valid),
      .park_domain_i  (park_domain),
      .unpark_valid_i (unpark_valid),
      .unpark_domain_i(unpark_domain),
      .graph_room_i   (graph_room),
      .dom_evt_o      (dom_evt),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  // Address helpers
  function automatic aln_gaddr_t region_base(int unsigned domain);
    return {aln_tile_t'(TileId), 36'(64'h100_0000 + domain * RegionBytes)};
  endfunction

  function automatic int unsigned index_of(aln_core_id_t id);
    return int'(id.tile) * CoreSlots + int'(id.core);
  endfunction

  // Reference rights check, written from the window rules
  function automatic bit ref_allowed(aln_cmd_t c);
    longint unsigned low, high, len;
    aln_rights_t need;
    bit engine;
    engine = (c.src.core == EngineSlot);
    if (unit_of(c.opcode) == UNIT_NONE) return 1'b0;
    if (engine) return 1'b1;
    if (c.opcode == OP_GRAPH_RECV) return 1'b0;
    if (c.domain >= Domains) return 1'b0;
    // Other opcodes need the whole line of the handle
    low = {c.handle[47:6], 6'h00};
    len = 64;
    if (c.opcode == OP_RANGE_WRITEBACK || c.opcode == OP_RANGE_INVALIDATE) begin
      if (c.operand0[63:48] != 0) return 1'b0;
      low = c.handle;
      len = (c.operand0 == 0) ? 1 : c.operand0;
    end
    high = low + len - 1;
    if (high >= 64'h1_0000_0000_0000) return 1'b0;
    if (low[42:36] != TileId || high[42:36] != TileId) return 1'b0;
    need = rights_needed(c.opcode);
    for (int w = 0; w < WindowsPerDomain; w++) begin
      aln_window_t win;
      win = cfg.window[c.domain][w];
      if (win.base <= win.limit && win.base <= low && high <= win.limit
          && (win.rights & need) == need) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Sources and their outstanding commands
  typedef struct {
    aln_cmd_t cmd;
    bit       allowed;
    int       sent;
    bit       outcome;
    bit       credit;
  } outstanding_t;

  outstanding_t outstanding[int];
  int last_grant[int];
  int granted_count[int];
  int grants_total;
  int denied_total;
  int err_total;
  int errors;
  int cycle;

  // Ordering table model
  typedef struct {
    aln_domain_t domain;
    bit          engine;
    bit          graph;
    bit          take;
    int          free_at;
    bit          parked;
  } table_entry_t;

  // Commands that take a buffer or a ring slot hold at most half the table
  localparam int unsigned TakeLimit = OtEntries / 2;

  function automatic bit is_take(aln_cmd_t c);
    return (c.opcode inside {OP_ENQ, OP_ENQ_PTR, OP_POOL_POP}) && 32'(c.src.core) != EngineSlot;
  endfunction

  table_entry_t table_q[$];
  int hold_min = 1;
  int hold_max = 4;
  int domain_hold[int];
  int alloc_ready_pct = 100;
  int out_ready_pct = 100;
  int occ[int];
  int engine_occ;
  int take_occ;
  int take_peak;
  int take_full_cycle = -1000;
  int evt_grants[int];
  bit graph_room_low_since_valid;
  int graph_room_low_since;

  int park_todo = 0;
  aln_domain_t unpark_all[$];
  aln_domain_t park_todo_domain;

  function automatic int held_by(int d);
    int count;
    count = 0;
    foreach (table_q[i]) if (!table_q[i].engine && table_q[i].domain == d) count++;
    return count;
  endfunction

  // Parts against their formula, from the weights and the active set of four cycles before. A
  // domain counts as active for 2,048 cycles after its last command, and a domain outside the
  // active set is divided by the sum plus its own weight.
  localparam int unsigned PartDelay = 4;

  logic [Domains-1:0][WeightWidth-1:0] part_weight_hist[PartDelay];
  logic [Domains-1:0] part_counted_hist[PartDelay];
  int part_hold[Domains];
  int part_hist_count;
  int part_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_hist_count = 0;
      foreach (part_hold[d]) part_hold[d] = 0;
    end else begin
      logic [Domains-1:0] counted;
      // Until the first division after reset is through, every part is at its minimum of 1
      if (part_hist_count < PartDelay) begin
        for (int d = 0; d < Domains; d++) begin
          if (u_dut.part[d] !== 1) begin
            $error("part of domain %0d is %0d in cycle %0d after reset, expected 1", d,
                   u_dut.part[d], part_hist_count);
            errors++;
          end
        end
      end else begin
        int sum;
        sum = 0;
        for (int d = 0; d < Domains; d++) begin
          if (part_counted_hist[PartDelay-1][d]) begin
            sum += (part_weight_hist[PartDelay-1][d] == 0) ? 1 : part_weight_hist[PartDelay-1][d];
          end
        end
        for (int d = 0; d < Domains; d++) begin
          int w, expected;
          w = (part_weight_hist[PartDelay-1][d] == 0) ? 1 : part_weight_hist[PartDelay-1][d];
          expected = ((OtEntries - 1) * w) / (part_counted_hist[PartDelay-1][d] ? sum : sum + w);
          if (expected < 1) expected = 1;
          if (u_dut.part[d] != expected) begin
            $error("part of domain %0d is %0d, expected %0d", d, u_dut.part[d], expected);
            errors++;
          end
          part_checks++;
        end
      end
      for (int d = 0; d < Domains; d++) begin
        counted[d] = u_dut.part_active[d] || part_hold[d] != 0;
        part_hold[d] = u_dut.part_active[d] ? 2047 : (part_hold[d] != 0) ? part_hold[d] - 1 : 0;
      end
      for (int i = PartDelay - 1; i > 0; i--) begin
        part_weight_hist[i]  = part_weight_hist[i-1];
        part_counted_hist[i] = part_counted_hist[i-1];
      end
      part_weight_hist[0]  = cfg.weight;
      part_counted_hist[0] = counted;
      part_hist_count++;
    end
  end

  // Command queue for the driver, one command per cycle
  aln_cmd_t send_q[$];

  function automatic aln_cmd_t make_cmd(aln_core_id_t src, aln_domain_t domain, aln_opcode_e op,
                                        aln_gaddr_t handle, logic [63:0] op0);
    aln_cmd_t c;
    c = '0;
    c.opcode = op;
    c.handle = handle;
    c.operand0 = op0;
    c.operand1 = 64'(cycle);
    c.length = 13'd64;
    c.domain = domain;
    c.src = src;
    c.slot = 4'(SyncSlot);
    return c;
  endfunction

  function automatic bit source_free(aln_core_id_t src);
    return !outstanding.exists(index_of(src));
  endfunction

  // Monitor and drivers, sampled between clock edges
  always @(negedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      free_valid <= 1'b0;
      park_valid <= 1'b0;
      unpark_valid <= 1'b0;
    end else begin
      cycle++;
      alloc_ready  = ($urandom_range(99) < alloc_ready_pct);
      result_ready = ($urandom_range(99) < out_ready_pct);
      credit_ready = ($urandom_range(99) < out_ready_pct);

      // Allocations into the table model
      if (alloc_valid && alloc_ready) begin
        int k;
        table_entry_t e;
        k = index_of(alloc.src);
        grants_total++;
        if (!outstanding.exists(k) || outstanding[k].outcome) begin
          $error("alloc for source %0d without an outstanding command", k);
          errors++;
        end else begin
          if (outstanding[k].cmd !== alloc) begin
            $error("alloc payload differs for source %0d", k);
            errors++;
          end
          if (!outstanding[k].allowed) begin
            $error("source %0d allocated although its command must be denied", k);
            errors++;
          end
          outstanding[k].outcome = 1'b1;
          check_round_robin(k);
          if (outstanding[k].credit) outstanding.delete(k);
        end
        e.domain  = alloc.domain;
        e.engine  = (alloc.src.core == EngineSlot);
        e.graph   = (unit_of(alloc.opcode) == UNIT_GRAPH);
        e.take    = is_take(alloc);
        e.free_at = cycle + $urandom_range(hold_max, hold_min);
        if (domain_hold.exists(e.domain) && !e.engine) begin
          e.free_at = cycle + $urandom_range(domain_hold[e.domain] * 5 / 4,
                                             domain_hold[e.domain] * 3 / 4);
        end
        e.parked  = 1'b0;
        if (e.graph && graph_room_low_since_valid && cycle - graph_room_low_since > 12) begin
          $error("graph command granted while the graph unit had no room");
          errors++;
        end
        table_q.push_back(e);
        if (e.take) begin
          take_occ++;
          if (take_occ > take_peak) take_peak = take_occ;
          if (take_occ > TakeLimit) begin
            $error("%0d entries take a buffer or slot, over the limit of %0d", take_occ,
                   TakeLimit);
            errors++;
          end
        end
        if (e.engine) begin
          engine_occ++;
        end else begin
          occ[e.domain] = occ.exists(e.domain) ? occ[e.domain] + 1 : 1;
          granted_count[e.domain] = granted_count.exists(e.domain) ? granted_count[e.domain] + 1 :
              1;
          if (cfg.quota[e.domain] != 0 && occ[e.domain] > cfg.quota[e.domain]) begin
            $error("domain %0d holds %0d entries over its quota %0d", e.domain, occ[e.domain],
                   cfg.quota[e.domain]);
            errors++;
          end
        end
        if (table_q.size() > OtEntries) begin
          $error("table overflow: %0d entries", table_q.size());
          errors++;
        end
      end

      // Results of refused commands
      if (result_valid && result_ready) begin
        int k;
        k = index_of(result.dst);
        denied_total++;
        if (!outstanding.exists(k) || outstanding[k].outcome) begin
          $error("result for source %0d without an outstanding command", k);
          errors++;
        end else begin
          aln_status_e expect_status;
          // Status codes: an unknown opcode and a GRAPH_RECV from a core are BAD_OP
          expect_status = (unit_of(outstanding[k].cmd.opcode) == UNIT_NONE
                           || (outstanding[k].cmd.opcode == OP_GRAPH_RECV
                               && 32'(outstanding[k].cmd.src.core) != EngineSlot))
                          ? ST_BAD_OP : ST_DENIED;
          if (outstanding[k].allowed) begin
            $error("source %0d refused although its command is allowed", k);
            errors++;
          end
          if (result.status !== expect_status || result.slot !== outstanding[k].cmd.slot
              || result.opcode !== outstanding[k].cmd.opcode || result.result0 !== '0) begin
            $error("bad refusal result for source %0d", k);
            errors++;
          end
          outstanding[k].outcome = 1'b1;
          if (outstanding[k].credit) outstanding.delete(k);
        end
      end

      if (err_valid) begin
        err_total++;
        if (err.code != ERR_DENIED && err.code != ERR_BAD_OP) begin
          $error("unexpected error code %0d", err.code);
          errors++;
        end
      end

      // Credits
      if (credit_valid && credit_ready) begin
        int k;
        k = index_of(credit);
        if (!outstanding.exists(k) || outstanding[k].credit) begin
          $error("credit for source %0d not owed", k);
          errors++;
        end else begin
          outstanding[k].credit = 1'b1;
          if (outstanding[k].outcome) outstanding.delete(k);
        end
      end

      // Domain events
      for (int d = 0; d < Domains; d++) begin
        if (dom_evt.grant[d]) evt_grants[d] = evt_grants.exists(d) ? evt_grants[d] + 1 : 1;
      end

      // Frees from the table model, one per cycle
      free_valid   <= 1'b0;
      park_valid   <= 1'b0;
      unpark_valid <= 1'b0;
      // Parks asked for by a test, one a cycle, of entries that are not due to leave
      if (park_todo > 0) begin
        foreach (table_q[i]) begin
          if (!table_q[i].parked && !table_q[i].engine && table_q[i].domain == park_todo_domain
              && table_q[i].free_at > cycle + 100) begin
            table_q[i].parked = 1'b1;
            park_valid  <= 1'b1;
            park_domain <= table_q[i].domain;
            park_todo--;
            break;
          end
        end
      end

      // Grants, the alloc queue and the arbiter's two stages can be up to six ahead of this count
      if (take_occ + 6 >= TakeLimit) take_full_cycle = cycle;
      foreach (table_q[i]) begin
        if (table_q[i].free_at <= cycle && !table_q[i].parked) begin
          free_valid  <= 1'b1;
          free_domain <= table_q[i].domain;
          free_engine <= table_q[i].engine;
          free_take   <= table_q[i].take;
          if (table_q[i].take) take_occ--;
          if (table_q[i].engine) engine_occ--;
          else occ[table_q[i].domain]--;
          table_q.delete(i);
          break;
        end
      end

      // Command driver
      cmd_valid <= 1'b0;
      if (send_q.size() != 0) begin
        aln_cmd_t c;
        int k;
        c = send_q[0];
        k = index_of(c.src);
        if (!outstanding.exists(k)) begin
          void'(send_q.pop_front());
          outstanding[k] = '{
              cmd: c,
              allowed: ref_allowed(c),
              sent: cycle,
              outcome: 0,
              credit: 0
          };
          cmd_valid <= 1'b1;
          cmd <= c;
        end
      end
    end
  end

  // The granted source must be the first source of its domain, after the domain's previous grant,
  // that has been pending long enough to be seen by the arbiter. A take is checked against the
  // previous take only, since the takes resume from there after a hold, and a take that waits is
  // passed over while the takes are at or near their limit.
  localparam int unsigned SeenAfter = 16;

  task automatic check_round_robin(int k);
    int d, last, j;
    bit kind;
    if (outstanding[k].cmd.src.core == EngineSlot) return;
    d = outstanding[k].cmd.domain;
    kind = is_take(outstanding[k].cmd);
    if (!last_grant.exists(2 * d + kind)) begin
      last_grant[2*d+kind] = k;
      last_grant[2*d] = k;
      return;
    end
    last = last_grant[2*d+kind];
    j = (last + 1) % AdmEntries;
    while (j != k) begin
      if (outstanding.exists(
              j
          ) && !outstanding[j].outcome && outstanding[j].allowed &&
              outstanding[j].cmd.domain == d && outstanding[j].cmd.src.core != EngineSlot &&
              cycle - outstanding[j].sent > SeenAfter && alloc_ready_pct == 100 &&
              (is_take(outstanding[j].cmd) ? (kind || cycle - take_full_cycle > SeenAfter) : !kind))
          begin
        $error("round robin: source %0d granted prior %0d in domain %0d", k, j, d);
        errors++;
        break;
      end
      j = (j + 1) % AdmEntries;
    end
    last_grant[2*d+kind] = k;
    last_grant[2*d] = k;
  endtask

  // Configuration
  task automatic set_window(int d, int w, aln_gaddr_t base, aln_gaddr_t limit, aln_rights_t r);
    cfg.window[d][w].base   = base;
    cfg.window[d][w].limit  = limit;
    cfg.window[d][w].rights = r;
  endtask

  task automatic default_config();
    cfg = '0;
    for (int d = 0; d < Domains; d++) begin
      set_window(d, 0, region_base(d), region_base(d) + RegionBytes - 1, 7'h7f);
      set_window(d, 1, region_base(d) + RegionBytes, region_base(d) + 2 * RegionBytes - 1,
                 7'b0000100);
      cfg.weight[d] = 4'd1;
    end
  endtask

  function automatic aln_core_id_t source(int tile, int core);
    aln_core_id_t id;
    id.tile = aln_tile_t'(tile);
    id.core = CoreIdxWidth'(core);
    return id;
  endfunction

  task automatic wait_idle(int limit);
    int start;
    start = cycle;
    while ((send_q.size() != 0 || outstanding.size() != 0) && cycle - start < limit) begin
      @(negedge clk);
    end
    if (outstanding.size() != 0) begin
      $error("%0d commands still outstanding", outstanding.size());
      errors++;
      foreach (outstanding[k]) begin
        $display("  source %0d opcode %0d allowed %0d outcome %0d credit %0d", k,
                 outstanding[k].cmd.opcode, outstanding[k].allowed, outstanding[k].outcome,
                 outstanding[k].credit);
      end
      outstanding.delete();
    end
  endtask

  // Tests
  task automatic test_rights();
    aln_gaddr_t base;
    int n;
    $display("rights check");
    base = region_base(1);
    n = 0;
    for (int i = 0; i < 400; i++) begin
      aln_opcode_e op;
      aln_gaddr_t handle;
      logic [63:0] op0;
      int d, pick;
      d = $urandom_range(UsedDomains - 1);
      pick = $urandom_range(11);
      case ($urandom_range(
          7
      ))
        0: op = OP_FETCH_ADD;
        1: op = OP_ENQ;
        2: op = OP_DEQ_PTR;
        3: op = OP_RANGE_WRITEBACK;
        4: op = OP_GRAPH_COPY;
        5: op = OP_DESC_FLUSH;
        6: op = aln_opcode_e'(6'h3f);
        default: op = OP_GRAPH_RECV;
      endcase
      handle = region_base(d) + 64 * $urandom_range(3000);
      op0 = $urandom_range(200);
      case (pick)
        0: handle = region_base((d + 1) % UsedDomains) + 128;
        1: handle = region_base(d) + RegionBytes + 64 * $urandom_range(100);
        2: handle = region_base(d) + RegionBytes - 64;
        3: handle = {aln_tile_t'(TileId + 1), handle[35:0]};
        4: op0 = 64'h1_0000_0000_0000;
        5: op0 = RegionBytes;
        default: ;
      endcase
      send_q.push_back(make_cmd(source(i % 40, i % 8), aln_domain_t'(d), op, handle, op0));
      n++;
    end
    wait_idle(20000);
  endtask

  // Ranges and handles at the top of the address space. Domain 2 gets a window up to the last
  // byte below bit 47, so a range that reaches bit 47 only through its length must be denied.
  // Domain 3 gets a window in the upper half.
  task automatic test_high_addr();
    aln_gaddr_t high_base;
    $display("high addresses");
    high_base = region_base(3) | 48'h8000_0000_0000;
    set_window(2, 2, region_base(2), 48'h7fff_ffff_ffff, 7'h7f);
    set_window(3, 2, high_base, 48'hffff_ffff_ffff, 7'h7f);

    // Fixed cases
    send_q.push_back(make_cmd(source(0, 0), 2, OP_RANGE_WRITEBACK, region_base(2) + 64,
                              64'h8000_0100_0000));
    send_q.push_back(make_cmd(source(0, 1), 2, OP_RANGE_INVALIDATE, region_base(2) + 64,
                              64'h8000_0000_0001));
    send_q.push_back(make_cmd(source(0, 2), 2, OP_RANGE_WRITEBACK, region_base(2) + 64,
                              64'h0000_0100_0000));
    send_q.push_back(make_cmd(source(0, 3), 3, OP_RANGE_WRITEBACK, high_base + 64, 64'h100_0000));
    send_q.push_back(make_cmd(source(0, 4), 3, OP_FETCH_ADD, high_base + 128, 64'd1));
    send_q.push_back(make_cmd(source(0, 5), 2, OP_FETCH_ADD, high_base + 128, 64'd1));

    // Random lengths that carry out of the low half
    for (int i = 0; i < 300; i++) begin
      aln_gaddr_t handle;
      logic [63:0] op0;
      int d;
      d = 2 + $urandom_range(1);
      handle = ((d == 3) ? high_base : region_base(2)) + 64 * $urandom_range(4000);
      op0 = {$urandom, $urandom} & 64'h0000_ffff_ffff_ffff;
      case ($urandom_range(3))
        0: op0[47] = 1'b1;
        1: op0 = (64'h1 << 24) * $urandom_range(64) + 64'h00ff_ffc0;
        2: op0[47:36] = '0;
        default: ;
      endcase
      if ($urandom_range(4) == 0) handle[47] = !handle[47];
      send_q.push_back(make_cmd(source(i % 40, i % 8), aln_domain_t'(d),
                                $urandom_range(1) ? OP_RANGE_WRITEBACK : OP_RANGE_INVALIDATE,
                                handle, op0));
    end
    wait_idle(20000);
  endtask

  // Windows that hold the handle but not its whole line. Domain 1 gets a single window with every
  // right, and a FETCH_ADD on the line must be denied unless the window holds all 64 bytes. A range
  // opcode keeps its own span, so a one-byte range at the handle passes the narrow windows.
  task automatic test_line_window();
    aln_gaddr_t h;
    aln_window_t saved[WindowsPerDomain];
    aln_gaddr_t low[7], high[7];
    bit expect_ok[7];
    int prior_denied, prior_grants;
    $display("whole line of the handle in one window");
    h = region_base(1) + 64'h2000;
    for (int w = 0; w < WindowsPerDomain; w++) saved[w] = cfg.window[1][w];
    low  = '{h, h, h - 64, h, h - 4096, h, h - 4096};
    high = '{h + 62, h, h + 31, h + 32, h + 1, h + 63, h + 64};
    expect_ok = '{0, 0, 0, 0, 0, 1, 1};
    for (int i = 0; i < 7; i++) begin
      for (int w = 0; w < WindowsPerDomain; w++) set_window(1, w, 48'h1, 48'h0, '0);
      set_window(1, 0, low[i], high[i], 7'h7f);
      repeat (4) @(negedge clk);
      prior_denied = denied_total;
      prior_grants = granted_count.exists(1) ? granted_count[1] : 0;
      send_q.push_back(make_cmd(source(50, 0), 1, OP_FETCH_ADD, h, 64'd1));
      send_q.push_back(make_cmd(source(51, 0), 1, OP_CAS, h, 64'd0));
      send_q.push_back(make_cmd(source(52, 0), 1, OP_ENQ_PTR, h, 64'd0));
      send_q.push_back(make_cmd(source(53, 0), 1, OP_RANGE_WRITEBACK, h, 64'd1));
      wait_idle(2000);
      if (denied_total - prior_denied != (expect_ok[i] ? 0 : 3)
          || (granted_count.exists(1) ? granted_count[1] : 0) - prior_grants
             != (expect_ok[i] ? 4 : 1)) begin
        $error("window [%h, %h]: %0d denied and %0d granted of 4", low[i], high[i],
               denied_total - prior_denied,
               (granted_count.exists(1) ? granted_count[1] : 0) - prior_grants);
        errors++;
      end
    end
    for (int w = 0; w < WindowsPerDomain; w++) cfg.window[1][w] = saved[w];
    repeat (4) @(negedge clk);
  endtask

  task automatic test_fairness();
    $display("flat round robin in one domain");
    alloc_ready_pct = 100;
    for (int round = 0; round < 60; round++) begin
      for (int t = 0; t < 24; t++) begin
        aln_core_id_t src;
        src = source(t * 5 % 128, (t * 3) % 8);
        if (source_free(src) && send_q.size() < 16) begin
          send_q.push_back(make_cmd(src, 0, OP_FETCH_ADD, region_base(0) + 64 * t, 0));
        end
      end
      repeat (20) @(negedge clk);
    end
    wait_idle(20000);
  endtask

  task automatic saturate(int grants_wanted, int sources_per_domain);
    int start;
    start = grants_total;
    while (grants_total - start < grants_wanted) begin
      for (int d = 0; d < UsedDomains; d++) begin
        for (int s = 0; s < sources_per_domain; s++) begin
          aln_core_id_t src;
          src = source(20 + s * UsedDomains + d, d % 8);
          if (source_free(src) && send_q.size() < 4) begin
            bit queued;
            queued = 1'b0;
            foreach (send_q[i]) if (send_q[i].src == src) queued = 1'b1;
            if (!queued) begin
              send_q.push_back(make_cmd(src, aln_domain_t'(d), OP_ENQ_PTR, region_base(d), 0));
            end
          end
        end
      end
      @(negedge clk);
    end
  endtask

  task automatic test_weights();
    int base_count[int];
    int total;
    real share, target;
    $display("weighted shares 1:2:4:8");
    for (int d = 0; d < UsedDomains; d++) cfg.weight[d] = 4'(1 << d);
    saturate(300, 6);
    for (int d = 0; d < UsedDomains; d++)
      base_count[d] = granted_count.exists(d) ? granted_count[d] : 0;
    saturate(4000, 6);
    total = 0;
    for (int d = 0; d < UsedDomains; d++) total += granted_count[d] - base_count[d];
    for (int d = 0; d < UsedDomains; d++) begin
      share  = real'(granted_count[d] - base_count[d]) / real'(total);
      target = real'(1 << d) / 15.0;
      $display("  domain %0d share %0.4f target %0.4f", d, share, target);
      if (share < target * 0.95 || share > target * 1.05) begin
        $error("domain %0d share %0.4f outside 5%% of %0.4f", d, share, target);
        errors++;
      end
    end
    wait_idle(20000);
    for (int d = 0; d < Domains; d++) cfg.weight[d] = 4'd1;
  endtask

  task automatic test_quotas();
    $display("quotas, reservations and the engine entry");
    cfg.quota[0] = 0;
    cfg.quota[1] = 2;
    cfg.quota[2] = 1;
    cfg.quota[3] = 3;
    hold_min = 40;
    hold_max = 120;
    alloc_ready_pct = 70;
    saturate(600, 8);
    // Engine commands pass while every domain is saturated
    for (int t = 0; t < 6; t++) begin
      send_q.push_back(make_cmd(source(t, EngineSlot), 0, OP_GRAPH_RECV, region_base(0), 0));
    end
    saturate(300, 8);
    wait_idle(40000);
    cfg.quota = '0;
    hold_min = 1;
    hold_max = 4;
    alloc_ready_pct = 100;
  endtask

  task automatic test_reservation();
    int prior;
    $display("one entry kept for an idle domain");
    hold_min = 3000;
    hold_max = 3000;
    // Domain 0 fills every entry it may take and holds them
    for (int s = 0; s < 2 * OtEntries; s++) begin
      send_q.push_back(make_cmd(source(60 + s, 0), 0, OP_FETCH_ADD, region_base(0), 0));
    end
    repeat (400) @(negedge clk);
    prior = granted_count.exists(1) ? granted_count[1] : 0;
    send_q.push_back(make_cmd(source(100, 1), 1, OP_FETCH_ADD, region_base(1), 0));
    send_q.push_back(make_cmd(source(101, EngineSlot), 0, OP_GRAPH_RECV, region_base(0), 0));
    repeat (100) @(negedge clk);
    if ((granted_count.exists(1) ? granted_count[1] : 0) != prior + 1) begin
      $error("idle domain did not get its kept entry");
      errors++;
    end
    if (outstanding.exists(
            101 * CoreSlots + EngineSlot
        ) && !outstanding[101*CoreSlots+EngineSlot].outcome) begin
      $error("engine command did not get its kept entry");
      errors++;
    end
    foreach (table_q[i]) table_q[i].free_at = cycle;
    hold_min = 1;
    hold_max = 4;
    wait_idle(20000);
  endtask

  // Producers hold every take entry for a long time while consumers of the same domain keep
  // arriving, and every consumer must pass.
  task automatic test_take_room();
    int start, prior, consumer_grants;
    $display("room kept for commands that give buffers back");
    // The takes of the earlier tests leave their domains active for 2,048 cycles, and an active
    // domain without a take keeps one take entry from the producers of domain 0
    repeat (2100) @(negedge clk);
    hold_min = 2000;
    hold_max = 2000;
    take_peak = 0;
    for (int s = 0; s < 2 * OtEntries; s++) begin
      send_q.push_back(make_cmd(source((40 + s) % 128, 1), 0, OP_ENQ, region_base(0) + 64, 0));
    end
    repeat (300) @(negedge clk);
    if (take_occ != TakeLimit) begin
      $error("%0d take entries after the producers arrived, expected %0d", take_occ, TakeLimit);
      errors++;
    end
    // Short consumers: all of them pass while the producers wait
    hold_min = 10;
    hold_max = 30;
    prior = grants_total;
    start = cycle;
    for (int i = 0; i < 3 * OtEntries; i++) begin
      aln_core_id_t src;
      src = source(90 + i % 4, 2);
      while (!source_free(src)) @(negedge clk);
      send_q.push_back(make_cmd(src, 0, (i % 2 == 0) ? OP_DEQ_PTR : OP_POOL_PUSH,
                                region_base(0) + 64, 0));
      @(negedge clk);
    end
    while (send_q.size() != 0 && cycle - start < 5000) @(negedge clk);
    repeat (100) @(negedge clk);
    consumer_grants = grants_total - prior;
    if (consumer_grants != 3 * OtEntries) begin
      $error("%0d of %0d consumer commands granted while the producers held the take entries",
             consumer_grants, 3 * OtEntries);
      errors++;
    end
    if (take_occ != TakeLimit) begin
      $error("take entries changed to %0d while the producers were held", take_occ);
      errors++;
    end
    foreach (table_q[i]) table_q[i].free_at = cycle;
    hold_min = 1;
    hold_max = 4;
    wait_idle(20000);
    if (take_peak != TakeLimit) begin
      $error("take entries peaked at %0d, expected %0d", take_peak, TakeLimit);
      errors++;
    end
  endtask

  // Per-domain take limit without quotas. The victim's domain has had a take within 2,048
  // cycles and holds none, so the aggressor's producers may hold one take entry less than the limit,
  // and the victim's next enqueue is admitted at once while they hold theirs.
  task automatic test_take_isolation();
    int prior;
    $display("take entry kept for a victim domain without a quota");
    cfg.quota = '0;
    repeat (2100) @(negedge clk);
    hold_min = 1;
    hold_max = 4;
    send_q.push_back(make_cmd(source(110, 0), 1, OP_ENQ, region_base(1) + 64, 0));
    wait_idle(2000);
    hold_min = 3000;
    hold_max = 3000;
    for (int s = 0; s < 2 * OtEntries; s++) begin
      send_q.push_back(make_cmd(source((40 + s) % 128, 3), 0, OP_ENQ, region_base(0) + 64, 0));
    end
    repeat (300) @(negedge clk);
    if (take_occ != TakeLimit - 1) begin
      $error("aggressor holds %0d take entries, expected %0d", take_occ, TakeLimit - 1);
      errors++;
    end
    prior = granted_count.exists(1) ? granted_count[1] : 0;
    send_q.push_back(make_cmd(source(111, 0), 1, OP_ENQ, region_base(1) + 64, 0));
    repeat (60) @(negedge clk);
    if ((granted_count.exists(1) ? granted_count[1] : 0) != prior + 1) begin
      $error("victim enqueue not admitted while the aggressor held the take entries");
      errors++;
    end
    // A return of the aggressor's domain passes its take limit
    prior = granted_count[0];
    send_q.push_back(make_cmd(source(112, 6), 0, OP_DEQ_PTR, region_base(0) + 64, 0));
    repeat (60) @(negedge clk);
    if (granted_count[0] != prior + 1) begin
      $error("return of a domain at its take limit not admitted");
      errors++;
    end
    foreach (table_q[i]) table_q[i].free_at = cycle;
    hold_min = 1;
    hold_max = 4;
    wait_idle(20000);
  endtask

  // Weighted parts and quotas. Domain 1 has quota 2 and a third command waiting, so it keeps no
  // part beyond its quota, and domain 0 fills the table up to the kept entries of the idle domains
  // and of engine commands.
  task automatic test_part_quota();
    int expected;
    $display("table parts capped by a quota");
    repeat (2100) @(negedge clk);
    cfg.quota = '0;
    cfg.quota[1] = 2;
    hold_min = 3000;
    hold_max = 3000;
    for (int s = 0; s < 3; s++) begin
      send_q.push_back(make_cmd(source(100 + s, 1), 1, OP_FETCH_ADD, region_base(1), 0));
    end
    repeat (50) @(negedge clk);
    for (int s = 0; s < 2 * OtEntries; s++) begin
      send_q.push_back(make_cmd(source((20 + s) % 100, 4), 0, OP_FETCH_ADD, region_base(0), 0));
    end
    repeat (400) @(negedge clk);
    expected = OtEntries - 2 - (Domains - 2) - 1;
    if (held_by(0) != expected || held_by(1) != 2) begin
      $error("domains 0 and 1 hold %0d and %0d entries, expected %0d and 2", held_by(0),
             held_by(1), expected);
      errors++;
    end
    foreach (table_q[i]) table_q[i].free_at = cycle;
    hold_min = 1;
    hold_max = 4;
    wait_idle(20000);
    cfg.quota = '0;
  endtask

  // Parts hold a domain over its part. Domain 0 fills the table while domain 1 holds two entries,
  // then five commands of domain 1 wait for room, and each entry that domain 0 gives back goes to
  // domain 1 until it reaches its part, although domain 0 keeps asking.
  task automatic test_part_hold();
    int part, freed, over;
    $display("a domain over its part leaves freed entries to a domain below its part");
    repeat (2100) @(negedge clk);
    cfg.quota = '0;
    hold_min = 5000;
    hold_max = 5000;
    send_q.push_back(make_cmd(source(100, 1), 1, OP_FETCH_ADD, region_base(1), 0));
    send_q.push_back(make_cmd(source(101, 1), 1, OP_FETCH_ADD, region_base(1), 0));
    repeat (50) @(negedge clk);
    for (int s = 0; s < 2 * OtEntries; s++) begin
      send_q.push_back(make_cmd(source((20 + s) % 100, 4), 0, OP_FETCH_ADD, region_base(0), 0));
    end
    repeat (400) @(negedge clk);
    // Two active domains of equal weight share the table less the engine entry
    part = (OtEntries - 1) / 2;
    for (int s = 0; s < part; s++) begin
      send_q.push_back(make_cmd(source(s, 2), 1, OP_FETCH_ADD, region_base(1), 0));
    end
    repeat (100) @(negedge clk);
    // Each entry that domain 0 gives back while it stays at or over its part goes to domain 1
    over = held_by(0) - part;
    for (freed = 0; freed < over; freed++) begin
      foreach (table_q[i]) begin
        if (table_q[i].domain == 0 && !table_q[i].engine && table_q[i].free_at > cycle) begin
          table_q[i].free_at = cycle;
          break;
        end
      end
      repeat (40) @(negedge clk);
    end
    if (held_by(0) != part || held_by(1) != 2 + over) begin
      $error("domains 0 and 1 hold %0d and %0d entries after %0d left, expected %0d and %0d",
             held_by(0), held_by(1), over, part, 2 + over);
      errors++;
    end
    foreach (table_q[i]) table_q[i].free_at = cycle;
    hold_min = 1;
    hold_max = 4;
    wait_idle(20000);
  endtask

  // A domain over its part whose entries are all parked but one, with its producer waiting at
  // admission behind another domain's part: once the running entry leaves, the domain has no
  // running entry and its producer is admitted.
  task automatic test_part_parked();
    int prior, running;
    $display("a domain over its part admits its producer once its entries are all parked");
    repeat (2100) @(negedge clk);
    hold_min = 3000;
    hold_max = 3000;
    for (int s = 0; s < 2 * OtEntries; s++) begin
      send_q.push_back(make_cmd(source((20 + s) % 100, 5), 3, OP_DEQ_PTR, region_base(3), 0));
    end
    repeat (400) @(negedge clk);
    park_todo_domain = 3;
    park_todo = held_by(3) - 1;
    while (park_todo > 0) @(negedge clk);
    // Domain 2 becomes active and keeps its part
    send_q.push_back(make_cmd(source(110, 1), 2, OP_FETCH_ADD, region_base(2), 0));
    repeat (50) @(negedge clk);
    prior = granted_count.exists(3) ? granted_count[3] : 0;
    send_q.push_back(make_cmd(source(111, 6), 3, OP_ENQ_PTR, region_base(3), 0));
    repeat (100) @(negedge clk);
    if ((granted_count.exists(3) ? granted_count[3] : 0) != prior) begin
      $error("producer of a domain over its part admitted while it had a running entry");
      errors++;
    end
    running = -1;
    foreach (table_q[i]) if (table_q[i].domain == 3 && !table_q[i].parked) running = i;
    if (running >= 0) table_q[running].free_at = cycle;
    repeat (60) @(negedge clk);
    if ((granted_count.exists(3) ? granted_count[3] : 0) != prior + 1) begin
      $error("producer not admitted after its domain's last running entry left");
      errors++;
    end
    foreach (table_q[i]) begin
      if (table_q[i].parked) begin
        table_q[i].parked = 1'b0;
        unpark_all.push_back(table_q[i].domain);
      end
      table_q[i].free_at = cycle;
    end
    while (unpark_all.size() != 0) begin
      @(negedge clk);
      unpark_valid  <= 1'b1;
      unpark_domain <= unpark_all.pop_front();
      @(negedge clk);
      unpark_valid <= 1'b0;
    end
    hold_min = 1;
    hold_max = 4;
    wait_idle(20000);
  endtask

  // Parts under steady load. Domains 1, 2 and 3 with weights 1, 2 and 4 keep CASes waiting at
  // admission from eight sources each, and an entry stays for about 1,600 cycles divided by its
  // domain's weight, so once the entries admitted while the table had room have left, every
  // domain waits for room. From then
  // on no domain may hold more than its part, max(1, floor((entries - 1) * w / W)).
  task automatic test_part_steady();
    int part[4], peak[4], total_peak, start, capacity;
    $display("no domain over its part while the others wait for room");
    repeat (2100) @(negedge clk);
    cfg.quota = '0;
    for (int d = 1; d < 4; d++) cfg.weight[d] = 4'(1 << (d - 1));
    for (int d = 1; d < 4; d++) part[d] = ((OtEntries - 1) * (1 << (d - 1))) / 7;
    for (int d = 1; d < 4; d++) if (part[d] < 1) part[d] = 1;
    // Every idle domain and the engine class keep one entry
    capacity = OtEntries - (Domains - 3) - 1;
    // Lighter domains hold their entries longer, so that each would fill as much of the table
    for (int d = 1; d < 4; d++) domain_hold[d] = 1600 >> (d - 1);
    start = cycle;
    total_peak = 0;
    for (int d = 1; d < 4; d++) peak[d] = 0;
    while (cycle - start < 8000) begin
      for (int d = 1; d < 4; d++) begin
        for (int s = 0; s < 8; s++) begin
          aln_core_id_t src;
          bit queued;
          src = source(64 + 8 * d + s, d);
          queued = 1'b0;
          foreach (send_q[i]) if (send_q[i].src == src) queued = 1'b1;
          if (source_free(src) && !queued) begin
            send_q.push_back(make_cmd(src, aln_domain_t'(d), OP_CAS, region_base(d) + 64 * s, 0));
          end
        end
      end
      if (cycle - start > 2500) begin
        int total;
        total = 0;
        for (int d = 1; d < 4; d++) begin
          if (held_by(d) > peak[d]) peak[d] = held_by(d);
          total += held_by(d);
        end
        if (total > total_peak) total_peak = total;
      end
      @(negedge clk);
    end
    for (int d = 1; d < 4; d++) begin
      $display("  domain %0d weight %0d held at most %0d, part %0d", d, 1 << (d - 1), peak[d],
               part[d]);
      if (peak[d] > part[d]) begin
        $error("domain %0d held %0d entries over its part of %0d", d, peak[d], part[d]);
        errors++;
      end
    end
    if (total_peak < capacity) begin
      $error("domains 1 to 3 held at most %0d entries together, the table leaves them %0d",
             total_peak, capacity);
      errors++;
    end
    send_q.delete();
    domain_hold.delete();
    foreach (table_q[i]) table_q[i].free_at = cycle;
    wait_idle(20000);
    for (int d = 0; d < Domains; d++) cfg.weight[d] = 4'd1;
  endtask

  // Random weights, including 0, while commands of random domains come and go
  task automatic test_part_values();
    int prior;
    $display("parts of random weights and active sets");
    prior = part_checks;
    for (int i = 0; i < 200; i++) begin
      for (int d = 0; d < Domains; d++) cfg.weight[d] = 4'($urandom_range(15));
      if (send_q.size() < 4) begin
        int d;
        d = $urandom_range(UsedDomains - 1);
        send_q.push_back(make_cmd(source(120 + i % 8, d % 8), aln_domain_t'(d), OP_SEM_POST,
                                  region_base(d), 0));
      end
      repeat ($urandom_range(12, 1)) @(negedge clk);
    end
    wait_idle(20000);
    for (int d = 0; d < Domains; d++) cfg.weight[d] = 4'd1;
    if (part_checks == prior) begin
      $error("no part was checked");
      errors++;
    end
  endtask

  task automatic test_graph_room();
    $display("graph commands wait for room");
    graph_room = 1'b0;
    graph_room_low_since = cycle;
    graph_room_low_since_valid = 1'b1;
    for (int s = 0; s < 6; s++) begin
      send_q.push_back(make_cmd(source(30 + s, 2), 2, OP_GRAPH_COPY, region_base(2) + 64 * s, 0));
      send_q.push_back(make_cmd(source(30 + s, 3), 2, OP_FETCH_ADD, region_base(2) + 64 * s, 0));
    end
    repeat (300) @(negedge clk);
    graph_room_low_since_valid = 1'b0;
    graph_room = 1'b1;
    wait_idle(20000);
  endtask

  task automatic test_backpressure();
    $display("random backpressure on every output");
    out_ready_pct   = 30;
    alloc_ready_pct = 40;
    for (int i = 0; i < 300; i++) begin
      aln_core_id_t src;
      src = source($urandom_range(127), $urandom_range(8));
      if (source_free(src)) begin
        send_q.push_back(make_cmd(
                         src,
                         aln_domain_t'($urandom_range(
                             UsedDomains - 1
                         )),
                         ($urandom_range(
                             3
                         ) == 0) ? OP_DEQ : OP_SEM_POST,
                         region_base(
                             $urandom_range(UsedDomains - 1)
                         ),
                         0
                         ));
      end
      @(negedge clk);
    end
    wait_idle(40000);
    out_ready_pct   = 100;
    alloc_ready_pct = 100;
  endtask

  task automatic test_reset();
    int k, release_cycle;
    $display("reset in mid-traffic, then a command in the first cycle");
    alloc_ready_pct = 50;
    fork
      saturate(200, 4);
    join_none
    repeat (150) @(negedge clk);
    disable fork;
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (credit_valid || alloc_valid || result_valid || err_valid) begin
        $error("output active during reset");
        errors++;
      end
    end
    send_q.delete();
    outstanding.delete();
    table_q.delete();
    occ.delete();
    last_grant.delete();
    engine_occ = 0;
    take_occ = 0;
    send_q.push_back(make_cmd(source(77, 2), 1, OP_CAS, region_base(1) + 64, 0));
    k = 77 * CoreSlots + 2;
    @(posedge clk);
    #2 rst_n = 1'b1;
    release_cycle = cycle;
    @(negedge clk);
    #1;
    if (!outstanding.exists(k) || outstanding[k].sent != release_cycle + 1) begin
      $error("first command after reset not sent in the first cycle");
      errors++;
    end
    alloc_ready_pct = 100;
    wait_idle(2000);
  endtask

  initial begin
    #1 rst_n = 1'b0;
    default_config();
    cmd_valid = 1'b0;
    cmd = '0;
    free_valid = 1'b0;
    free_domain = '0;
    free_engine = 1'b0;
    free_take = 1'b0;
    park_valid = 1'b0;
    park_domain = '0;
    unpark_valid = 1'b0;
    unpark_domain = '0;
    graph_room = 1'b1;
    alloc_ready = 1'b1;
    result_ready = 1'b1;
    credit_ready = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if ($test$plusargs("high_addr")) begin
      test_high_addr();
      repeat (20) @(negedge clk);
      check_events();
    end else begin
      test_rights();
      test_line_window();
      test_fairness();
      test_weights();
      test_quotas();
      test_reservation();
      test_take_room();
      test_take_isolation();
      test_part_quota();
      test_part_hold();
      test_part_parked();
      test_part_steady();
      test_part_values();
      test_graph_room();
      test_backpressure();
      repeat (20) @(negedge clk);
      check_events();
      test_reset();
    end
    repeat (20) @(negedge clk);
    $display("grants %0d, refusals %0d", grants_total, denied_total);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  task automatic check_events();
    for (int d = 0; d < UsedDomains; d++) begin
      int a, b;
      a = granted_count.exists(d) ? granted_count[d] : 0;
      b = evt_grants.exists(d) ? evt_grants[d] : 0;
      if (a != b) begin
        $error("domain %0d: %0d allocations but %0d grant events", d, a, b);
        errors++;
      end
    end
    if (err_total != denied_total) begin
      $error("%0d refusals but %0d error records", denied_total, err_total);
      errors++;
    end
  endtask

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
