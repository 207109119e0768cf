// Register map testbench: reset values, read back, unknown offsets, error log and counters
module tb_regs
  import aln_pkg::*;
#(
    parameter int unsigned CounterBits = CounterWidth
);

  localparam int unsigned Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  logic req_valid, req_write, req_ready;
  logic [15:0] req_addr;
  logic [63:0] req_wdata;
  logic rsp_valid, rsp_error;
  logic [63:0] rsp_rdata;
  aln_cfg_t cfg;
  logic [LocalCores-1:0][31:0] cq_head, cq_tail;
  logic [ErrSources-1:0] err_valid;
  aln_err_t [ErrSources-1:0] err;
  logic err_pending;
  aln_dom_evt_t dom_evt;
  aln_dom_occ_t occupancy;
  logic wm_drop;

  aln_regs #(
      .CounterBits(CounterBits)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_write_i  (req_write),
      .req_addr_i   (req_addr),
      .req_wdata_i  (req_wdata),
      .req_ready_o  (req_ready),
      .rsp_valid_o  (rsp_valid),
      .rsp_rdata_o  (rsp_rdata),
      .rsp_error_o  (rsp_error),
      .cfg_o        (cfg),
      .cq_head_o    (cq_head),
      .cq_tail_i    (cq_tail),
      .err_valid_i  (err_valid),
      .err_i        (err),
      .err_lost_i   (2'b00),
      .err_pending_o(err_pending),
      .wm_drop_i    (wm_drop),
      .dom_evt_i    (dom_evt),
      .occupancy_i  (occupancy)
  );

  int errors;

  function automatic logic [15:0] priv(logic [11:0] offset);
    return {4'(PrivPage), offset};
  endfunction

  function automatic logic [15:0] win(int d, int w, int field);
    return {4'(WindowPage), 12'((d * WindowsPerDomain + w) * WindowStride + field * 8)};
  endfunction

  task automatic access (input bit write, input logic [15:0] addr, input logic [63:0] wdata,
                         output logic [63:0] rdata);
    @(negedge clk);
    req_valid = 1'b1;
    req_write = write;
    req_addr  = addr;
    req_wdata = wdata;
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) @(negedge clk);
    rdata = rsp_rdata;
    if (rsp_error) begin
      $error("error response at %h", addr);
      errors++;
    end
  endtask

  task automatic write(logic [15:0] addr, logic [63:0] wdata);
    logic [63:0] unused;
    access (1'b1, addr, wdata, unused);
  endtask

  task automatic check(logic [15:0] addr, logic [63:0] expected, string what);
    logic [63:0] rdata;
    access (1'b0, addr, '0, rdata);
    if (rdata !== expected) begin
      $error("%s at %h: read %h, expected %h", what, addr, rdata, expected);
      errors++;
    end
  endtask

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // Expected contents of every register, from the register map
  typedef struct {
    logic [15:0] addr;
    logic [63:0] mask;
  } reg_t;

  reg_t regs[$];

  task automatic build_map();
    logic [63:0] quota_mask;
    regs.push_back('{priv(PRIV_CORE_DOMAIN), 64'hffff_ffff});
    regs.push_back('{priv(PRIV_DOM_WEIGHT), (Domains == 16) ? '1 : (64'h1 << (4 * Domains)) - 1});
    quota_mask = (Domains >= 8) ? '1 : (64'h1 << (8 * Domains)) - 1;
    regs.push_back('{priv(PRIV_DOM_QUOTA), quota_mask});
    regs.push_back('{priv(PRIV_DOM_QUOTA + 12'h008),
                   (Domains == 16) ? '1 : (Domains > 8) ? (64'h1 << (8 * (Domains - 8))) - 1 : '0});
    regs.push_back('{priv(PRIV_MEM_SHARE), 64'hff_ffff});
    regs.push_back('{priv(PRIV_GRANT_BUDGET), 64'hffff});
    regs.push_back('{priv(PRIV_SCRATCH_BASE), 64'hffff_ffff_ffff});
    regs.push_back('{priv(PRIV_SCRATCH_SIZE), 64'hffff_ffff});
    regs.push_back('{priv(PRIV_CTRL), 64'hff});
    for (int c = 0; c < LocalCores; c++) begin
      regs.push_back('{priv(PRIV_CQ_BASE + 12'(8 * c)), 64'hf_ffff_fff0});
      regs.push_back('{priv(PRIV_CQ_CFG + 12'(8 * c)), 64'h1_ffff_ff1f});
      regs.push_back('{{4'(c), PG_CQ_HEAD}, 64'hffff_ffff});
    end
    for (int d = 0; d < Domains; d++) begin
      for (int w = 0; w < WindowsPerDomain; w++) begin
        regs.push_back('{win(d, w, 0), 64'hffff_ffff_ffff});
        regs.push_back('{win(d, w, 1), 64'hffff_ffff_ffff});
        regs.push_back('{win(d, w, 2), 64'h7f});
      end
    end
  endtask

  task automatic test_map();
    logic [63:0] values[$];
    $display("reset values and read back");
    foreach (regs[i]) check(regs[i].addr, '0, "reset value");
    foreach (regs[i]) begin
      values.push_back(rand64());
      write(regs[i].addr, values[i]);
    end
    foreach (regs[i]) check(regs[i].addr, values[i] & regs[i].mask, "read back");

    // Distribution into the configuration
    for (int d = 0; d < Domains; d++) begin
      logic [7:0] q;
      logic [QuotaWidth-1:0] expect_quota;
      q = (d < 8) ? values[2][8*d+:8] : values[3][8*(d-8)+:8];
      expect_quota = (q > (1 << QuotaWidth) - 1) ? '1 : q[QuotaWidth-1:0];
      if (cfg.weight[d] !== values[1][4*d+:4] || cfg.quota[d] !== expect_quota) begin
        $error("domain %0d weight or quota not distributed", d);
        errors++;
      end
    end
    for (int c = 0; c < LocalCores; c++) begin
      logic [63:0] cq_cfg;
      cq_cfg = values[9+3*c+1];
      if (cfg.core_domain[c] !== values[0][4*c+:4]
          || cfg.cq[c].base !== (values[9 + 3 * c][35:0] & 36'hf_ffff_fff0)
          || cfg.cq[c].enable !== cq_cfg[32] || cfg.cq[c].coal_timeout !== cq_cfg[31:16]
          || cfg.cq[c].coal_count !== cq_cfg[15:8] || cfg.cq[c].size_log2 !== cq_cfg[4:0]
          || cq_head[c] !== values[9 + 3 * c + 2][31:0]) begin
        $error("core %0d settings not distributed", c);
        errors++;
      end
    end
    if (cfg.grant_budget !== values[5][15:0] || cfg.scratch_base !== values[6][47:0]
        || cfg.scratch_bytes !== values[7][31:0] || cfg.error_irq_core !== values[8][7:0]
        || cfg.mem_share !== values[4][23:0]) begin
      $error("global settings not distributed");
      errors++;
    end
    for (int d = 0; d < Domains; d++) begin
      for (int w = 0; w < WindowsPerDomain; w++) begin
        int i;
        i = 9 + 3 * LocalCores + 3 * (d * WindowsPerDomain + w);
        if (cfg.window[d][w].base !== values[i][47:0] || cfg.window[d][w].limit !== values[i+1][47:0]
            || cfg.window[d][w].rights !== values[i+2][6:0]) begin
          $error("window %0d of domain %0d not distributed", w, d);
          errors++;
        end
      end
    end

    // Unknown offsets read zero and write nothing
    write(16'h8058, '1);
    write(16'h80f8, '1);
    write(16'h8180, '1);
    write(16'ha000, '1);
    write(16'h0000, '1);
    write(16'h9000 | 16'(WindowStride - 8), '1);
    check(16'h8058, '0, "unknown offset");
    check(16'h80f8, '0, "unknown offset");
    check(16'h8180, '0, "unknown offset");
    check(16'ha000, '0, "other page");
    check(16'h0000, '0, "command page staging");
    check(16'h8048, '0, "error clear");
    foreach (regs[i]) check(regs[i].addr, values[i] & regs[i].mask, "after unknown writes");

    for (int c = 0; c < LocalCores; c++) cq_tail[c] = $urandom();
    for (int c = 0; c < LocalCores; c++) check({4'(c), PG_CQ_TAIL}, 64'(cq_tail[c]), "tail");
  endtask

  // Error log
  aln_err_t logged[$];
  int pulses;

  function automatic aln_err_t rand_err();
    aln_err_t e;
    e.code = aln_err_code_e'(4'($urandom_range(10, 1)));
    e.src = aln_core_id_t'($urandom());
    e.opcode = aln_opcode_e'(6'($urandom_range(13)));
    e.addr = 48'({$urandom(), $urandom()});
    return e;
  endfunction

  task automatic check_record(int i, aln_err_t e);
    check(priv(PRIV_ERR_LOG + 12'(16 * i)), 64'(e.addr), "log address");
    check(priv(PRIV_ERR_LOG + 12'(16 * i + 8)), {e.code, 1'b0, e.src, 2'b00, e.opcode, 40'h0},
          "log record");
  endtask

  task automatic test_log();
    aln_err_t sent[$];
    logic [63:0] status;
    $display("error log");
    check(priv(PRIV_ERR_STATUS), '0, "empty log");
    if (err_pending) begin
      $error("error pending on an empty log");
      errors++;
    end

    // One pulse per cycle keeps its order, and the oldest 16 are kept
    for (int i = 0; i < 20; i++) begin
      aln_err_t e;
      e = rand_err();
      @(negedge clk);
      err_valid = '0;
      err[i%ErrSources] = e;
      err_valid[i%ErrSources] = 1'b1;
      sent.push_back(e);
      @(negedge clk);
      err_valid = '0;
    end
    repeat (4) @(negedge clk);
    if (!err_pending) begin
      $error("no error pending");
      errors++;
    end
    check(priv(PRIV_ERR_STATUS), {16'h0, 32'd4, 11'h0, 5'd16}, "status after 20 errors");
    for (int i = 0; i < 16; i++) check_record(i, sent[i]);

    // Pulses from every source in one cycle are all kept or counted
    write(priv(PRIV_ERR_CLEAR), '0);
    check(priv(PRIV_ERR_STATUS), '0, "cleared log");
    @(negedge clk);
    for (int s = 0; s < ErrSources; s++) begin
      err[s] = rand_err();
      err_valid[s] = 1'b1;
    end
    @(negedge clk);
    err_valid = '0;
    repeat (12) @(negedge clk);
    check(priv(PRIV_ERR_STATUS), {16'h0, 32'd0, 11'h0, 5'(ErrSources)}, "burst of errors");

    // Repeated bursts: every pulse is either logged or counted as an overflow
    write(priv(PRIV_ERR_CLEAR), '0);
    pulses = 0;
    for (int cyc = 0; cyc < 6; cyc++) begin
      @(negedge clk);
      for (int s = 0; s < ErrSources; s++) begin
        err[s] = rand_err();
        err_valid[s] = ($urandom_range(1) == 1);
        pulses += err_valid[s];
      end
    end
    @(negedge clk);
    err_valid = '0;
    repeat (20) @(negedge clk);
    begin
      logic [63:0] st;
      access (1'b0, priv(PRIV_ERR_STATUS), '0, st);
      if (int'(st[4:0]) + int'(st[47:16]) != pulses) begin
        $error("log %0d plus overflow %0d differs from %0d pulses", st[4:0], st[47:16], pulses);
        errors++;
      end
    end
    write(priv(PRIV_ERR_CLEAR), '0);
    repeat (2) @(negedge clk);
    if (err_pending) begin
      $error("error still pending after clear");
      errors++;
    end
  endtask

  // Counters
  longint grants[Domains], parks[Domains], waits[Domains], sums[Domains];
  int peak[Domains];

  function automatic logic [63:0] wrapped(longint value);
    return (CounterBits >= 64) ? 64'(value) : 64'(value) & ((64'h1 << CounterBits) - 1);
  endfunction

  task automatic count_events(int cycles, int park_pct);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      for (int d = 0; d < Domains; d++) begin
        dom_evt.grant[d] = $urandom_range(1);
        dom_evt.park[d] = ($urandom_range(99) < park_pct);
        dom_evt.waiting[d] = $urandom_range(1);
        occupancy[d] = (OtIdxWidth + 1)'($urandom_range(OtEntries));
        grants[d] += dom_evt.grant[d];
        parks[d] += dom_evt.park[d];
        waits[d] += dom_evt.waiting[d];
        sums[d] += occupancy[d];
        if (occupancy[d] > peak[d]) peak[d] = occupancy[d];
      end
    end
    @(negedge clk);
    dom_evt   = '0;
    occupancy = '0;
    repeat (4) @(negedge clk);
  endtask

  task automatic check_counters(string what);
    for (int d = 0; d < Domains; d++) begin
      logic [11:0] base;
      base = PRIV_COUNTERS + 12'(CounterStride * d);
      check(priv(base), wrapped(grants[d]), {what, ": grants"});
      check(priv(base + 12'd8), wrapped(parks[d]), {what, ": parked waits"});
      check(priv(base + 12'd16), wrapped(waits[d]), {what, ": admission wait cycles"});
      check(priv(base + 12'd24), wrapped(sums[d]), {what, ": occupancy sum"});
      check(priv(base + 12'd32), {48'h0, 8'(peak[d]), 8'h00}, {what, ": peak and current"});
    end
  endtask

  task automatic clear_model();
    for (int d = 0; d < Domains; d++) begin
      grants[d] = 0;
      parks[d]  = 0;
      waits[d]  = 0;
      sums[d]   = 0;
      peak[d]   = 0;
    end
  endtask

  task automatic test_counters();
    bit wrapped_any;
    $display("per-domain counters, %0d bits", CounterBits);
    clear_model();
    count_events(3000, 12);
    check_counters("after traffic");

    for (int d = 0; d < Domains; d++) occupancy[d] = (OtIdxWidth + 1)'(d % (OtEntries + 1));
    repeat (3) @(negedge clk);
    for (int d = 0; d < Domains; d++) begin
      check(priv(PRIV_COUNTERS + 12'(CounterStride * d + 32)), {
            48'h0, 8'(peak[d]), 8'(d % (OtEntries + 1))}, "peak and current");
    end
    occupancy = '0;
    repeat (3) @(negedge clk);

    // Clear, then count again from zero
    write(priv(PRIV_CTRL), 64'h100);
    repeat (4) @(negedge clk);
    clear_model();
    check_counters("after clear");
    check(priv(PRIV_CTRL), '0, "control after clear");
    count_events(200, 50);
    check_counters("counting after clear");

    // Wrap, reached only with narrow counters
    write(priv(PRIV_CTRL), 64'h100);
    repeat (4) @(negedge clk);
    clear_model();
    count_events((CounterBits < 16) ? (4 << CounterBits) : 500, 60);
    check_counters("long run");
    wrapped_any = 1'b0;
    for (int d = 0; d < Domains; d++) begin
      if (CounterBits < 64 && (parks[d] >> CounterBits) != 0 && (grants[d] >> CounterBits) != 0
          && (waits[d] >> CounterBits) != 0 && (sums[d] >> CounterBits) != 0) begin
        wrapped_any = 1'b1;
      end
    end
    if (CounterBits < 16 && !wrapped_any) begin
      $error("no domain wrapped every counter");
      errors++;
    end
    write(priv(PRIV_CTRL), 64'h100);
    repeat (4) @(negedge clk);
  endtask

  // Peak against current in one read. The occupancy of one domain climbs by one entry a cycle while
  // its counters word is read, so the word takes a new current in the same cycle as it becomes the
  // peak.
  task automatic test_peak_current();
    logic [63:0] rdata;
    $display("peak at least current while the occupancy climbs");
    for (int d = 0; d < Domains; d++) begin
      occupancy = '0;
      write(priv(PRIV_CTRL), 64'h100);
      repeat (4) @(negedge clk);
      fork
        for (int i = 1; i <= OtEntries; i++) begin
          occupancy[d] = (OtIdxWidth + 1)'(i);
          @(negedge clk);
        end
      join_none
      access (1'b0, priv(PRIV_COUNTERS + 12'(CounterStride * d + 32)), '0, rdata);
      wait fork;
      if (rdata[7:0] == '0 || rdata[15:8] < rdata[7:0] || rdata[63:16] != '0) begin
        $error("domain %0d: counters word %h has current %0d and peak %0d", d, rdata, rdata[7:0],
               rdata[15:8]);
        errors++;
      end
    end
    occupancy = '0;
    write(priv(PRIV_CTRL), 64'h100);
    repeat (4) @(negedge clk);
  endtask

  // Watermark event drops
  task automatic test_event_drops();
    int drops;
    $display("watermark event drop count");
    check(priv(PRIV_EVENT_DROPS), '0, "event drops at start");
    drops = 0;
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      wm_drop = ($urandom_range(2) == 0);
      drops += wm_drop;
    end
    @(negedge clk);
    wm_drop = 1'b0;
    repeat (2) @(negedge clk);
    check(priv(PRIV_EVENT_DROPS), 64'(drops), "event drops counted");
    write(priv(PRIV_ERR_CLEAR), '0);
    repeat (2) @(negedge clk);
    check(priv(PRIV_EVENT_DROPS), '0, "event drops after ERR_CLEAR");
  endtask

  task automatic test_reset();
    $display("reset in mid-access, then an access in the first cycle");
    write(priv(PRIV_DOM_WEIGHT), '1);
    write(win(0, 0, 1), '1);
    @(negedge clk);
    req_valid = 1'b1;
    req_write = 1'b1;
    req_addr  = priv(PRIV_GRANT_BUDGET);
    req_wdata = '1;
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = 1'b0;
    repeat (2) begin
      @(negedge clk);
      if (req_ready || rsp_valid || cfg != '0 || cq_head != '0 || err_pending) begin
        $error("registers not idle and cleared during reset");
        errors++;
      end
    end
    @(posedge clk);
    #2 rst_n = 1'b1;
    check(priv(PRIV_DOM_WEIGHT), '0, "weight after reset");
    check(win(0, 0, 1), '0, "window after reset");
    check(priv(PRIV_GRANT_BUDGET), '0, "grant budget after reset");
  endtask

  initial begin
    req_valid = 1'b0;
    req_write = 1'b0;
    req_addr = '0;
    req_wdata = '0;
    cq_tail = '0;
    err_valid = '0;
    err = '0;
    dom_evt = '0;
    occupancy = '0;
    wm_drop = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    build_map();
    test_map();
    test_log();
    test_counters();
    test_peak_current();
    test_event_drops();
    test_reset();
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
