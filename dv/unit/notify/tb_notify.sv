// Completion queue testbench with a memory model, consumers, tag tracking and interrupt checks
module tb_notify;
  import aln_pkg::*;

  localparam int unsigned Watchdog = 1000000;
  localparam int unsigned WriteRetries = 3;
  localparam logic [6:0] Tile = 7'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  aln_cfg_t cfg;
  logic cpl_valid, cpl_ready;
  aln_result_t cpl;
  logic [LocalCores-1:0][AsyncTags-1:0] cpl_free;
  logic wm_valid, wm_drop;
  logic [CoreIdxWidth-1:0] wm_core;
  aln_gaddr_t wm_handle;
  logic [LocalCores-1:0][31:0] cq_head, cq_tail;
  logic err_pending;
  logic err_valid, evt_err_valid;
  aln_err_t err, evt_err;
  logic req_valid, req_ready, wdata_valid, wdata_ready, rsp_valid, rsp_ready;
  aln_mem_req_t req;
  aln_mem_wdata_t wdata;
  aln_mem_rsp_t rsp;
  logic [LocalCores-1:0] irq;

  aln_notify u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tile_id_i        (Tile),
      .cfg_i            (cfg),
      .cpl_valid_i      (cpl_valid),
      .cpl_i            (cpl),
      .cpl_ready_o      (cpl_ready),
      .cpl_free_o       (cpl_free),
      .wm_valid_i       (wm_valid),
      .wm_core_i        (wm_core),
      .wm_handle_i      (wm_handle),
      .wm_drop_o        (wm_drop),
      .cq_head_i        (cq_head),
      .cq_tail_o        (cq_tail),
      .err_pending_i    (err_pending),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .evt_err_valid_o  (evt_err_valid),
      .evt_err_o        (evt_err),
      .mem_req_valid_o  (req_valid),
      .mem_req_o        (req),
      .mem_req_ready_i  (req_ready),
      .mem_wdata_valid_o(wdata_valid),
      .mem_wdata_o      (wdata),
      .mem_wdata_ready_i(wdata_ready),
      .mem_rsp_valid_i  (rsp_valid),
      .mem_rsp_i        (rsp),
      .mem_rsp_ready_o  (rsp_ready),
      .irq_o            (irq)
  );

  int errors;
  int cycle;

  // Memory model: byte array, random latency, responses out of order. Random errors never fail
  // one address more than twice in a row, so only the directed failures reach the retry bound.
  logic [7:0] mem[longint];
  aln_mem_req_t req_q[$];
  aln_mem_wdata_t beat_q[$];
  typedef struct {
    int             due;
    aln_mem_req_t   req;
    aln_mem_wdata_t beat;
  } pending_write_t;
  pending_write_t writes[$];
  int ready_pct = 100;
  int error_pct = 0;
  int latency_max = 30;
  int writes_failed;
  int fail_run[longint];
  int forced_fails[longint];  // remaining forced failures of an address, -1 for every write
  int attempts[longint];

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      req_ready   = ($urandom_range(99) < ready_pct);
      wdata_ready = ($urandom_range(99) < ready_pct);
      if (req_q.size() != 0 && beat_q.size() != 0) begin
        pending_write_t w;
        w.req  = req_q.pop_front();
        w.beat = beat_q.pop_front();
        w.due  = cycle + $urandom_range(latency_max, 2);
        if (!w.req.write || w.req.bytes != 16 || w.req.addr[3:0] != 0 || !w.beat.last) begin
          $error("bad completion write: write %0d bytes %0d addr %h", w.req.write, w.req.bytes,
                 w.req.addr);
          errors++;
        end
        if (w.beat.strb != (DataBytes'(16'hffff) << w.req.addr[$clog2(DataBytes)-1:0])) begin
          $error("strobes %h do not match address %h", w.beat.strb, w.req.addr);
          errors++;
        end
        writes.push_back(w);
      end
      rsp_valid <= 1'b0;
      if (writes.size() != 0) begin
        int pick;
        pick = $urandom_range(writes.size() - 1);
        if (writes[pick].due <= cycle) begin
          bit fail;
          longint addr;
          addr = longint'(writes[pick].req.addr);
          attempts[addr] = attempts.exists(addr) ? attempts[addr] + 1 : 1;
          if (forced_fails.exists(addr) && forced_fails[addr] != 0) begin
            fail = 1'b1;
            if (forced_fails[addr] > 0) forced_fails[addr]--;
          end else begin
            fail = ($urandom_range(99) < error_pct)
                   && !(fail_run.exists(addr) && fail_run[addr] >= 2);
          end
          fail_run[addr] = fail ? (fail_run.exists(addr) ? fail_run[addr] + 1 : 1) : 0;
          if (!fail) begin
            for (int b = 0; b < DataBytes; b++) begin
              if (writes[pick].beat.strb[b]) begin
                mem[addr-writes[pick].req.addr[$clog2(DataBytes)-1:0]+b] =
                    writes[pick].beat.data[8*b+:8];
              end
            end
          end else begin
            writes_failed++;
          end
          rsp_valid <= 1'b1;
          rsp.write <= 1'b1;
          rsp.tag   <= writes[pick].req.tag;
          rsp.data  <= '0;
          rsp.last  <= 1'b1;
          rsp.error <= fail;
          writes.delete(pick);
        end
      end
    end
  end

  // Expected entries per core: completions and events, each in their own arrival order
  aln_cq_entry_t exp_cpl[LocalCores][$];
  aln_gaddr_t exp_evt[LocalCores][$];
  longint skipped[longint];  // slots given up, keyed by address
  int consumed[LocalCores];
  int events_seen, events_dropped, cpl_dropped, cpl_given_up;
  aln_err_t records[$];

  function automatic longint slot_addr(int c, int index);
    return longint'(cfg.cq[c].base) + 16 * (index & ((1 << cfg.cq[c].size_log2) - 1));
  endfunction

  function automatic aln_cq_entry_t read_entry(int c, int index);
    aln_cq_entry_t e;
    longint addr;
    addr = slot_addr(c, index);
    for (int b = 0; b < 16; b++) begin
      e[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'hxx;
    end
    return e;
  endfunction

  // Tags in use per core, as the core front end keeps them
  bit tag_busy[LocalCores][AsyncTags];

  function automatic int free_tags(int c);
    int n;
    n = 0;
    for (int t = 0; t < AsyncTags; t++) n += !tag_busy[c][t];
    return n;
  endfunction

  function automatic int busy_tags();
    int n;
    n = 0;
    for (int c = 0; c < LocalCores; c++) n += AsyncTags - free_tags(c);
    return n;
  endfunction

  // Handshakes are sampled at the clock edge, because the ready of the completion port depends on
  // state that changes at that edge
  bit cpl_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) req_q.push_back(req);
      if (wdata_valid && wdata_ready) beat_q.push_back(wdata);
      if (cpl_valid && cpl_ready) begin
        aln_cq_entry_t e;
        int c;
        cpl_taken = 1'b1;
        c = cpl.dst.core;
        e = '0;
        e.tag = cpl.slot[2:0];
        e.opcode = cpl.opcode;
        e.status = cpl.status;
        e.result1 = cpl.result1[39:0];
        e.result0 = cpl.result0;
        exp_cpl[c].push_back(e);
      end

      // A dropped completion is the one whose tag is freed with the record
      if (err_valid) begin
        int c, found;
        records.push_back(err);
        c = err.src.core;
        found = -1;
        for (int i = 0; i < exp_cpl[c].size(); i++) begin
          if (cpl_free[c][exp_cpl[c][i].tag] && exp_cpl[c][i].opcode == err.opcode) found = i;
        end
        if (err.src.tile != Tile || found < 0
            || !(err.code inside {ERR_MEM_WRITE, ERR_CPL_DROP})) begin
          $error("error record %p names no completion that was dropped", err);
          errors++;
        end else begin
          exp_cpl[c].delete(found);
        end
        if (err.code == ERR_MEM_WRITE) begin
          skipped[longint'(err.addr[MemAddrWidth-1:0])] = 1;
          if (err.addr[42:36] != Tile) begin
            $error("given-up write logged at %h, not on tile %0d", err.addr, Tile);
            errors++;
          end
          cpl_given_up++;
        end else begin
          cpl_dropped++;
        end
      end

      if (evt_err_valid != wm_drop) begin
        $error("event drop count and record disagree");
        errors++;
      end
      if (evt_err_valid) begin
        int c, found;
        c = evt_err.src.core;
        found = -1;
        if (c < LocalCores) begin
          for (int i = 0; i < exp_evt[c].size(); i++) if (exp_evt[c][i] == evt_err.addr) found = i;
        end else begin
          found = LocalCores;
        end
        if (evt_err.code != ERR_EVENT_DROP || found < 0 || evt_err.src.tile != Tile) begin
          $error("event drop record %p names no event sent", evt_err);
          errors++;
        end else begin
          if (c < LocalCores) exp_evt[c].delete(found);
          events_dropped++;
        end
      end

      for (int c = 0; c < LocalCores; c++) begin
        for (int t = 0; t < AsyncTags; t++) begin
          if (cpl_free[c][t]) begin
            if (!tag_busy[c][t]) begin
              $error("core %0d tag %0d freed while not in use", c, t);
              errors++;
            end
            tag_busy[c][t] = 1'b0;
          end
        end
        if (cq_tail[c] - cq_head[c] > (32'h1 << cfg.cq[c].size_log2)) begin
          $error("core %0d queue over its size: tail %0d head %0d", c, cq_tail[c], cq_head[c]);
          errors++;
        end
      end
    end
  end

  // Consumer: checks every entry between head and tail, then moves the head
  bit consume_en[LocalCores];
  int consume_pct = 20;

  task automatic consume_one(int c);
    aln_cq_entry_t got, want;
    int index;
    longint addr;
    index = cq_head[c];
    addr  = slot_addr(c, index);
    got   = read_entry(c, index);
    if (skipped.exists(addr)) begin
      // The write was given up, so the slot keeps the phase of its previous pass
      if (got.phase === !index[cfg.cq[c].size_log2]) begin
        $error("core %0d entry %0d was given up but holds a current entry", c, index);
        errors++;
      end
      skipped.delete(addr);
    end else if (got.opcode == aln_opcode_e'(WatermarkEventOpcode)) begin
      if (exp_evt[c].size() == 0 || got.result0 != 64'(exp_evt[c][0]) || got.status != ST_OK
          || got.tag != 0 || got.result1 != 0 || got.phase !== !index[cfg.cq[c].size_log2]) begin
        $error("core %0d entry %0d: unexpected event %h", c, index, got);
        errors++;
      end else begin
        void'(exp_evt[c].pop_front());
        events_seen++;
      end
    end else if (exp_cpl[c].size() == 0) begin
      $error("core %0d: entry %0d written without a completion", c, index);
      errors++;
    end else begin
      want = exp_cpl[c].pop_front();
      want.phase = !index[cfg.cq[c].size_log2];
      if (got !== want) begin
        $error("core %0d entry %0d: got %h want %h", c, index, got, want);
        errors++;
      end
    end
    cq_head[c] = cq_head[c] + 1;
    consumed[c]++;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < LocalCores; c++) begin
        if (consume_en[c] && cq_tail[c] != cq_head[c] && $urandom_range(99) < consume_pct) begin
          consume_one(c);
        end
      end
    end
  end

  // Completion driver: a completion takes a free tag of its core when it is sent
  int send_q[$];  // cores of the completions still to send
  int sent_total;

  function automatic aln_result_t make_cpl(int c);
    aln_result_t r;
    int tag;
    do tag = $urandom_range(AsyncTags - 1); while (tag_busy[c][tag]);
    tag_busy[c][tag] = 1'b1;
    r.dst.tile = Tile;
    r.dst.core = CoreIdxWidth'(c);
    r.slot = 4'(tag);
    r.opcode = aln_opcode_e'(6'($urandom_range(13)));
    r.status = aln_status_e'(4'($urandom_range(13)));
    r.result0 = {$urandom(), $urandom()};
    r.result1 = {$urandom(), $urandom()};
    return r;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (cpl_taken) begin
        cpl_taken = 1'b0;
        cpl_valid = 1'b0;
        sent_total++;
      end
      if (!cpl_valid && $urandom_range(3) != 0) begin
        // The first completion in the list whose core has a free tag goes next
        for (int i = 0; i < send_q.size(); i++) begin
          if (free_tags(send_q[i]) != 0) begin
            cpl = make_cpl(send_q[i]);
            cpl_valid = 1'b1;
            send_q.delete(i);
            break;
          end
        end
      end
    end
  end

  // Watermark event driver
  typedef struct {
    int         core;
    aln_gaddr_t handle;
  } event_t;
  event_t evt_q[$];
  int evt_pct = 50;
  longint handle_count = 0;

  function automatic aln_gaddr_t new_handle();
    handle_count++;
    return 48'h0100_0000_0000 + 48'(handle_count * 64);
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      wm_valid = 1'b0;
      if (evt_q.size() != 0 && $urandom_range(99) < evt_pct) begin
        event_t e;
        e = evt_q.pop_front();
        wm_valid = 1'b1;
        wm_core = CoreIdxWidth'(e.core);
        wm_handle = e.handle;
        if (e.core < LocalCores) exp_evt[e.core].push_back(e.handle);
      end
    end
  end

  function automatic int expected_pending();
    int n;
    n = 0;
    for (int c = 0; c < LocalCores; c++) n += exp_cpl[c].size() + exp_evt[c].size();
    return n;
  endfunction

  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((send_q.size() != 0 || cpl_valid || evt_q.size() != 0 || writes.size() != 0
            || expected_pending() != 0 || skipped.size() != 0) && cycle - start < limit) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    if (send_q.size() != 0 || expected_pending() != 0 || skipped.size() != 0) begin
      $error("completions not delivered: %0d to send, %0d unread, %0d skipped slots",
             send_q.size(), expected_pending(), skipped.size());
      errors++;
    end
    if (busy_tags() != 0) begin
      $error("%0d tags still in use after the queues drained", busy_tags());
      errors++;
    end
  endtask

  task automatic configure(int c, int size_log2, int count, int timeout);
    cfg.cq[c].base = 36'(36'h4_0000 + c * 36'h1000);
    cfg.cq[c].size_log2 = 5'(size_log2);
    cfg.cq[c].coal_count = 8'(count);
    cfg.cq[c].coal_timeout = 16'(timeout);
    cfg.cq[c].enable = 1'b1;
  endtask

  task automatic wait_tail(int c, int value);
    int start;
    start = cycle;
    while (cq_tail[c] != value && cycle - start < 2000) @(negedge clk);
  endtask

  task automatic expect_irq(int c, bit value, string what);
    if (irq[c] !== value) begin
      $error("core %0d interrupt %0d, expected %0d: %s", c, irq[c], value, what);
      errors++;
    end
  endtask

  // Cycles counted at the rising edge, and the cycle each entry first showed below CQ_TAIL
  longint tick;
  longint passed_at[LocalCores][int];
  int seen_tail[LocalCores];

  always @(posedge clk) tick <= tick + 1;

  always @(negedge clk) begin
    for (int c = 0; c < LocalCores; c++) begin
      if (!rst_n || cq_tail[c] < seen_tail[c]) begin
        seen_tail[c] = 0;
        passed_at[c].delete();
      end
      while (seen_tail[c] < cq_tail[c]) begin
        passed_at[c][seen_tail[c]] = tick;
        seen_tail[c]++;
      end
    end
  end

  task automatic wait_level(int c, bit value, int limit, output longint at);
    longint start;
    start = tick;
    while (irq[c] !== value && tick - start < limit) @(negedge clk);
    at = tick;
    if (irq[c] !== value) begin
      $error("core %0d interrupt not %0d within %0d cycles", c, value, limit);
      errors++;
    end
  endtask

  // The level rises the timeout plus one cycle after CQ_TAIL passed the head entry
  task automatic expect_timeout_rise(int c, int index, string what);
    longint rose, waited;
    wait_level(c, 1'b1, int'(cfg.cq[c].coal_timeout) + 1000, rose);
    waited = rose - passed_at[c][index];
    $display("%s: level up %0d cycles after CQ_TAIL passed entry %0d", what, waited, index);
    if (waited != longint'(cfg.cq[c].coal_timeout) + 1) begin
      $error("core %0d %s: level up %0d cycles after its head entry, timeout %0d", c, what, waited,
             cfg.cq[c].coal_timeout);
      errors++;
    end
  endtask

  task automatic expect_records(int count, aln_err_code_e code, string what);
    int n;
    n = 0;
    foreach (records[i]) n += (records[i].code == code);
    if (n != count) begin
      $error("%s: %0d records of code %0d, expected %0d", what, n, code, count);
      errors++;
    end
    records.delete();
  endtask

  // Tests
  task automatic test_traffic();
    $display("random completions and events, backpressure and write errors");
    for (int c = 0; c < LocalCores; c++) begin
      configure(c, 2 + c % 3, 1, 0);
      consume_en[c] = 1'b1;
    end
    ready_pct = 60;
    error_pct = 5;
    evt_pct = 5;
    for (int i = 0; i < 1500; i++) send_q.push_back($urandom_range(LocalCores - 1));
    for (int i = 0; i < 100; i++) evt_q.push_back('{$urandom_range(LocalCores - 1), new_handle()});
    drain(100000);
    ready_pct = 100;
    error_pct = 0;
    evt_pct = 50;
    if (writes_failed == 0) begin
      $error("no write error was injected");
      errors++;
    end
    expect_records(0, ERR_MEM_WRITE, "retried writes");
  endtask

  task automatic test_full_queue();
    int prior, others_prior, others, dropped_prior;
    $display("a full queue holds only its own completions");
    configure(5, 2, 1, 0);
    consume_en[5] = 1'b0;
    prior = consumed[5];
    dropped_prior = events_dropped;
    others_prior = 0;
    for (int c = 0; c < LocalCores; c++) if (c != 5) others_prior += consumed[c];
    for (int i = 0; i < AsyncTags; i++) send_q.push_back(5);
    repeat (100) @(negedge clk);
    for (int i = 0; i < 400; i++) send_q.push_back((5 + 1 + $urandom_range(LocalCores - 2)) % 8);
    for (int i = 0; i < 60; i++) evt_q.push_back('{(5 + 1 + i % 7) % 8, new_handle()});
    begin
      int start;
      bit left;
      start = cycle;
      do begin
        @(negedge clk);
        left = send_q.size() != 0 || evt_q.size() != 0;
        for (int c = 0; c < LocalCores; c++) begin
          if (c != 5 && (exp_cpl[c].size() != 0 || exp_evt[c].size() != 0)) left = 1'b1;
        end
      end while (left && cycle - start < 20000);
    end
    others = 0;
    for (int c = 0; c < LocalCores; c++) if (c != 5) others += consumed[c];
    if (cq_tail[5] - cq_head[5] != 4) begin
      $error("full queue: tail %0d head %0d", cq_tail[5], cq_head[5]);
      errors++;
    end
    if (free_tags(5) != 4) begin
      $error("full queue: %0d tags free, expected the four written", free_tags(5));
      errors++;
    end
    if (others - others_prior != 400 + 60 - (events_dropped - dropped_prior)) begin
      $error("other cores read %0d entries while one queue was full", others - others_prior);
      errors++;
    end
    consume_en[5] = 1'b1;
    drain(20000);
    if (consumed[5] - prior != AsyncTags) begin
      $error("full queue: %0d of %0d entries delivered", consumed[5] - prior, AsyncTags);
      errors++;
    end
  endtask

  task automatic test_disabled_queue();
    int dropped_prior;
    $display("completions for a disabled queue are dropped and free their tags");
    records.delete();
    dropped_prior = cpl_dropped;
    // Waiting behind a full queue when the queue is disabled
    configure(4, 1, 1, 0);
    consume_en[4] = 1'b0;
    for (int i = 0; i < 5; i++) send_q.push_back(4);
    for (int i = 0; i < 50; i++) send_q.push_back(i % 2 == 0 ? 2 : 6);
    while (send_q.size() != 0) @(negedge clk);
    repeat (100) @(negedge clk);
    if (free_tags(4) != AsyncTags - 3) begin
      $error("disabled queue: %0d tags free before the disable", free_tags(4));
      errors++;
    end
    cfg.cq[4].enable = 1'b0;
    // Arriving while disabled
    for (int i = 0; i < 6; i++) send_q.push_back(4);
    while (send_q.size() != 0) @(negedge clk);
    repeat (100) @(negedge clk);
    if (cpl_dropped - dropped_prior != 9 || free_tags(4) != AsyncTags) begin
      $error("disabled queue: %0d dropped, %0d tags free", cpl_dropped - dropped_prior,
             free_tags(4));
      errors++;
    end
    expect_records(9, ERR_CPL_DROP, "disabled queue");
    // An event for a disabled queue is dropped and counted
    evt_q.push_back('{4, new_handle()});
    evt_q.push_back('{LocalCores + 1, new_handle()});
    while (evt_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    cfg.cq[4].enable = 1'b1;
    consume_en[4] = 1'b1;
    drain(5000);
  endtask

  task automatic test_write_errors();
    longint addr;
    int index;
    $display("a completion write that fails once, then one that keeps failing");
    records.delete();
    configure(7, 3, 1, 0);
    cfg.error_irq_core = 8'h81;
    consume_en[7] = 1'b1;
    drain(2000);

    // Once: retried and written, nothing logged
    index = cq_tail[7];
    addr = slot_addr(7, index);
    attempts.delete(addr);
    forced_fails[addr] = 1;
    send_q.push_back(7);
    drain(2000);
    if (attempts[addr] != 2) begin
      $error("write that failed once took %0d attempts", attempts[addr]);
      errors++;
    end
    expect_records(0, ERR_MEM_WRITE, "write failed once");

    // Every time: given up after the retries, logged, tag freed, the tail moves on
    index = cq_tail[7];
    addr = slot_addr(7, index);
    for (int b = 0; b < 16; b++) mem[addr+b] = 8'h00;
    if (index[cfg.cq[7].size_log2]) mem[addr+15] = 8'h80;
    attempts.delete(addr);
    forced_fails[addr] = -1;
    send_q.push_back(7);
    for (int c = 0; c < LocalCores; c++) if (c != 7) send_q.push_back(c);
    send_q.push_back(7);
    drain(4000);
    if (attempts[addr] != 1 + WriteRetries) begin
      $error("write that kept failing took %0d attempts, expected %0d", attempts[addr],
             1 + WriteRetries);
      errors++;
    end
    if (cpl_given_up != 1) begin
      $error("%0d completions given up, expected one", cpl_given_up);
      errors++;
    end
    foreach (records[i]) begin
      if (records[i].code == ERR_MEM_WRITE
          && (records[i].src.core != 7 || longint'(records[i].addr[35:0]) != addr)) begin
        $error("given-up write logged for core %0d at %h", records[i].src.core, records[i].addr);
        errors++;
      end
    end
    expect_records(1, ERR_MEM_WRITE, "write failed every time");
    forced_fails.delete(addr);

    // The registers raise the error level, and it goes to the cores selected in CTRL
    err_pending = 1'b1;
    @(negedge clk);
    expect_irq(0, 1, "error pending");
    expect_irq(7, 1, "error pending");
    expect_irq(3, 0, "error pending on a core not selected");
    err_pending = 1'b0;
    @(negedge clk);
    expect_irq(0, 0, "error cleared");
    cfg.error_irq_core = '0;
  endtask

  task automatic test_coalescing();
    $display("coalescing by count and by timeout on several cores at once");
    consume_pct = 100;
    // Count of four on core 1, timeout of 60 on core 2, every entry on core 3
    configure(1, 4, 4, 0);
    configure(2, 4, 16, 150);
    configure(3, 4, 1, 0);
    for (int c = 1; c <= 3; c++) consume_en[c] = 1'b0;
    for (int i = 0; i < 3; i++) send_q.push_back(1);
    send_q.push_back(2);
    send_q.push_back(3);
    wait_tail(1, cq_head[1] + 3);
    wait_tail(2, cq_head[2] + 1);
    wait_tail(3, cq_head[3] + 1);
    repeat (4) @(negedge clk);
    expect_irq(1, 0, "three entries under a count of four");
    expect_irq(2, 0, "one entry before its timeout");
    expect_irq(3, 1, "count of one");
    repeat (160) @(negedge clk);
    expect_irq(2, 1, "one entry after its timeout");
    expect_irq(1, 0, "count of four without a timeout");
    send_q.push_back(1);
    wait_tail(1, cq_head[1] + 4);
    repeat (4) @(negedge clk);
    expect_irq(1, 1, "count of four reached");

    // The level falls when the head moves below the count
    consume_one(1);
    repeat (2) @(negedge clk);
    expect_irq(1, 0, "head moved");
    repeat (100) @(negedge clk);
    expect_irq(1, 0, "three left under a count of four");
    for (int c = 1; c <= 3; c++) consume_en[c] = 1'b1;
    drain(2000);
    repeat (3) @(negedge clk);
    for (int c = 1; c <= 3; c++) expect_irq(c, 0, "queue emptied");

    // Count of zero
    configure(3, 4, 0, 0);
    consume_en[3] = 1'b0;
    send_q.push_back(3);
    wait_tail(3, cq_head[3] + 1);
    repeat (4) @(negedge clk);
    expect_irq(3, 1, "count zero");
    consume_en[3] = 1'b1;
    drain(2000);
    consume_pct = 20;
  endtask

  task automatic test_timeout_oldest();
    int base;
    $display("the timeout times the oldest entry after a head move");
    consume_pct = 100;
    configure(1, 4, 8, 400);
    consume_en[1] = 1'b0;

    // Two entries about 100 cycles apart, the head moved past the first before its timeout
    base = cq_head[1];
    send_q.push_back(1);
    wait_tail(1, base + 1);
    repeat (100) @(negedge clk);
    send_q.push_back(1);
    wait_tail(1, base + 2);
    if (tick > passed_at[1][base] + 300) begin
      $error("second entry passed %0d cycles after the first", tick - passed_at[1][base]);
      errors++;
    end
    while (tick < passed_at[1][base] + 308) @(negedge clk);
    expect_irq(1, 0, "two entries before the first one's timeout");
    consume_one(1);
    expect_timeout_rise(1, base + 1, "head moved past one entry");
    consume_en[1] = 1'b1;
    drain(2000);

    // Six entries, the head moved past four at once
    base = cq_head[1];
    consume_en[1] = 1'b0;
    for (int k = 0; k < 6; k++) begin
      send_q.push_back(1);
      wait_tail(1, base + k + 1);
      repeat (30) @(negedge clk);
    end
    if (tick > passed_at[1][base] + 390) begin
      $error("six entries took %0d cycles", tick - passed_at[1][base]);
      errors++;
    end
    expect_irq(1, 0, "six entries under a count of eight");
    repeat (4) consume_one(1);
    expect_timeout_rise(1, base + 4, "head moved past four entries");
    consume_en[1] = 1'b1;
    drain(2000);

    // The shortest timeouts on a lone entry
    for (int timeout = 1; timeout <= 3; timeout++) begin
      configure(1, 4, 8, timeout);
      consume_en[1] = 1'b0;
      base = cq_head[1];
      send_q.push_back(1);
      wait_tail(1, base + 1);
      expect_timeout_rise(1, base, $sformatf("lone entry under a timeout of %0d", timeout));
      consume_en[1] = 1'b1;
      drain(2000);
    end
    consume_pct = 20;
  endtask

  task automatic test_timeout_stamp_ring();
    int base, n;
    $display("head moves across the wrap of the stamp ring and at its far end");
    consume_pct = 100;
    configure(1, 4, 8, 400);
    consume_en[1] = 1'b1;

    // Over 256 entries go through, leaving the tail three short of a multiple of 256
    n = 256 + ((253 - cq_tail[1]) & 255);
    for (int i = 0; i < n; i++) send_q.push_back(1);
    drain(20000);
    base = cq_head[1];
    if ((base & 255) != 253) begin
      $error("ring position %0d, expected 253", base & 255);
      errors++;
    end
    consume_en[1] = 1'b0;
    for (int k = 0; k < 6; k++) begin
      send_q.push_back(1);
      wait_tail(1, base + k + 1);
      repeat (30) @(negedge clk);
    end
    expect_irq(1, 0, "six entries across the ring wrap");
    repeat (4) consume_one(1);
    expect_timeout_rise(1, base + 4, "head moved across the ring wrap");
    consume_en[1] = 1'b1;
    drain(2000);

    // 254 entries under a count of 255, the head moved to the second and then the hundredth
    configure(1, 8, 255, 3000);
    consume_en[1] = 1'b0;
    base = cq_head[1];
    for (int i = 0; i < 254; i++) send_q.push_back(1);
    for (int k = 1; k <= 254; k++) wait_tail(1, base + k);
    if (cq_tail[1] != base + 254 || tick > passed_at[1][base] + 2900) begin
      $error("254 entries: tail %0d after %0d cycles", cq_tail[1] - base,
             tick - passed_at[1][base]);
      errors++;
    end
    expect_irq(1, 0, "254 entries under a count of 255");
    consume_one(1);
    expect_timeout_rise(1, base + 1, "head at the far end of the ring");
    repeat (99) consume_one(1);
    repeat (2) @(negedge clk);
    expect_irq(1, 0, "head moved to an entry that has not waited the timeout");
    expect_timeout_rise(1, base + 100, "head in the middle of the ring");
    consume_en[1] = 1'b1;
    drain(2000);
    consume_pct = 20;
  endtask

  // An entry that waits behind an older one for longer than a stamp can count
  task automatic long_wait(int c, longint age);
    int base;
    longint moved, fell, rose;
    configure(c, 4, 8, 40000);
    consume_en[c] = 1'b0;
    base = cq_head[c];
    send_q.push_back(c);
    wait_tail(c, base + 1);
    repeat (50) @(negedge clk);
    send_q.push_back(c);
    wait_tail(c, base + 2);
    expect_timeout_rise(c, base, "first of two entries");
    while (tick < passed_at[c][base+1] + age) @(negedge clk);
    expect_irq(c, 1, "first entry past its timeout");
    consume_one(c);
    moved = tick;
    wait_level(c, 1'b0, 4, fell);
    wait_level(c, 1'b1, 8, rose);
    $display("core %0d: head moved to an entry %0d cycles old, level down %0d and up %0d later", c,
             age, fell - moved, rose - moved);
    if (fell - moved != 1 || rose - moved != 3) begin
      $error("core %0d: level down %0d and up %0d cycles after the head move, not 1 and 3", c,
             fell - moved, rose - moved);
      errors++;
    end
    repeat (200) begin
      @(negedge clk);
      if (irq[c] !== 1'b1) begin
        $error("core %0d level fell with a head entry older than 2^16 cycles", c);
        errors++;
        break;
      end
    end
    consume_one(c);
    repeat (3) @(negedge clk);
    expect_irq(c, 0, "queue emptied");
    consume_en[c] = 1'b1;
  endtask

  task automatic test_timeout_long();
    $display("the longest timeout, and head entries that waited over 2^16 cycles");
    fork
      begin
        int base;
        configure(2, 2, 8, 65535);
        consume_en[2] = 1'b0;
        base = cq_head[2];
        // The entry is the first to pass in its epoch of the unit's cycle count
        while (u_dut.now_q[15:0] != '0) @(negedge clk);
        send_q.push_back(2);
        wait_tail(2, base + 1);
        expect_timeout_rise(2, base, "lone entry under the longest timeout");
        repeat (70000) begin
          @(negedge clk);
          if (irq[2] !== 1'b1) begin
            $error("core 2 level fell while its lone entry waited");
            errors++;
            break;
          end
        end
        consume_one(2);
        consume_en[2] = 1'b1;
      end
      long_wait(3, 65536 + 10);
      long_wait(4, 131072 + 10);
    join
    drain(2000);
  endtask

  task automatic test_events_under_load();
    int sent, seen_prior, dropped_prior;
    $display("watermark events under load");
    for (int c = 0; c < LocalCores; c++) begin
      configure(c, 3, 2, 20);
      consume_en[c] = 1'b1;
    end
    seen_prior = events_seen;
    dropped_prior = events_dropped;
    evt_pct = 100;
    consume_pct = 10;
    sent = 0;
    // Back-to-back events, most of them for two cores, among completions for every core
    for (int i = 0; i < 300; i++) begin
      evt_q.push_back('{(i % 3 == 0) ? $urandom_range(LocalCores - 1) : (i % 2), new_handle()});
      sent++;
    end
    for (int i = 0; i < 600; i++) send_q.push_back($urandom_range(LocalCores - 1));
    drain(50000);
    if ((events_seen - seen_prior) + (events_dropped - dropped_prior) != sent) begin
      $error("events: %0d written and %0d dropped of %0d", events_seen - seen_prior,
             events_dropped - dropped_prior, sent);
      errors++;
    end
    if (events_dropped == dropped_prior) begin
      $error("no event was dropped under load");
      errors++;
    end
    $display("events: %0d written, %0d dropped and logged", events_seen - seen_prior,
             events_dropped - dropped_prior);
    consume_pct = 20;
    evt_pct = 50;
  endtask

  task automatic test_reset();
    int sent_prior;
    $display("reset in mid-traffic, then a completion in the first cycle");
    for (int i = 0; i < 200; i++) send_q.push_back($urandom_range(LocalCores - 1));
    repeat (120) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (req_valid || wdata_valid || cpl_ready || irq != '0 || err_valid || cpl_free != '0) begin
        $error("notify active during reset");
        errors++;
      end
    end
    // The memory port, the core front end and the cores' heads are reset with the engine
    send_q.delete();
    cpl_valid = 1'b0;
    cpl_taken = 1'b0;
    writes.delete();
    req_q.delete();
    beat_q.delete();
    skipped.delete();
    rsp_valid = 1'b0;
    cq_head   = '0;
    for (int c = 0; c < LocalCores; c++) begin
      exp_cpl[c].delete();
      exp_evt[c].delete();
      for (int t = 0; t < AsyncTags; t++) tag_busy[c][t] = 1'b0;
    end
    sent_prior = sent_total;
    cpl = make_cpl(0);
    cpl_valid = 1'b1;
    @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    if (sent_total == sent_prior && !cpl_taken) begin
      $error("completion not taken in the first cycles after reset");
      errors++;
    end
    drain(5000);
    if (cq_tail[0] != 1) begin
      $error("tail %0d after the first completion following reset", cq_tail[0]);
      errors++;
    end
  endtask

  initial begin
    cfg = '0;
    cpl_valid = 1'b0;
    cpl = '0;
    wm_valid = 1'b0;
    wm_core = '0;
    wm_handle = '0;
    cq_head = '0;
    err_pending = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    req_ready = 1'b1;
    wdata_ready = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    test_traffic();
    test_full_queue();
    test_disabled_queue();
    test_write_errors();
    test_coalescing();
    test_timeout_oldest();
    test_timeout_stamp_ring();
    test_timeout_long();
    test_events_under_load();
    test_reset();
    $display("completions %0d, failed writes %0d, events %0d written and %0d dropped", sent_total,
             writes_failed, events_seen, events_dropped);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
