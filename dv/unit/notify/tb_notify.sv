// Completion queue testbench with a memory model, consumers and interrupt checks
module tb_notify;
  import aln_pkg::*;

  localparam int unsigned Watchdog = 300000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  aln_cfg_t cfg;
  logic cpl_valid, cpl_ready;
  aln_result_t cpl;
  logic wm_valid;
  logic [CoreIdxWidth-1:0] wm_core;
  aln_gaddr_t wm_handle;
  logic [LocalCores-1:0][31:0] cq_head, cq_tail;
  logic err_pending;
  logic req_valid, req_ready, wdata_valid, wdata_ready, rsp_valid, rsp_ready;
  aln_mem_req_t req;
  aln_mem_wdata_t wdata;
  aln_mem_rsp_t rsp;
  logic [LocalCores-1:0] irq;

  aln_notify u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .cpl_valid_i      (cpl_valid),
      .cpl_i            (cpl),
      .cpl_ready_o      (cpl_ready),
      .wm_valid_i       (wm_valid),
      .wm_core_i        (wm_core),
      .wm_handle_i      (wm_handle),
      .cq_head_i        (cq_head),
      .cq_tail_o        (cq_tail),
      .err_pending_i    (err_pending),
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

  // Memory model: byte array, random latency, responses out of order, optional write errors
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
          fail = ($urandom_range(99) < error_pct);
          if (!fail) begin
            for (int b = 0; b < DataBytes; b++) begin
              if (writes[pick].beat.strb[b]) begin
                mem[longint'(writes[pick].req.addr)-writes[pick].req.addr[$clog2(DataBytes)-1:0]+
                    b] = writes[pick].beat.data[8*b+:8];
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

  // Expected entries per core, in acceptance order
  aln_cq_entry_t expected[LocalCores][$];
  int consumed[LocalCores];

  function automatic aln_cq_entry_t read_entry(int c, int index);
    aln_cq_entry_t e;
    longint addr;
    int slot;
    slot = index & ((1 << cfg.cq[c].size_log2) - 1);
    addr = longint'(cfg.cq[c].base) + 16 * slot;
    for (int b = 0; b < 16; b++) begin
      e[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'hxx;
    end
    return e;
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
        expected[c].push_back(e);
      end
      for (int c = 0; c < LocalCores; c++) begin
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

  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < LocalCores; c++) begin
        if (consume_en[c] && cq_tail[c] != cq_head[c] && $urandom_range(99) < consume_pct) begin
          aln_cq_entry_t got, want;
          int index;
          index = cq_head[c];
          got   = read_entry(c, index);
          if (expected[c].size() == 0) begin
            $error("core %0d: entry %0d written without a completion", c, index);
            errors++;
          end else begin
            want = expected[c].pop_front();
            want.phase = !index[cfg.cq[c].size_log2];
            if (got !== want) begin
              $error("core %0d entry %0d: got %h want %h", c, index, got, want);
              errors++;
            end
          end
          cq_head[c] = cq_head[c] + 1;
          consumed[c]++;
        end
      end
    end
  end

  // Completion driver
  aln_result_t send_q[$];
  int sent_total;

  always @(negedge clk) begin
    if (rst_n) begin
      if (cpl_taken) begin
        cpl_taken = 1'b0;
        cpl_valid = 1'b0;
        void'(send_q.pop_front());
        sent_total++;
      end
      if (!cpl_valid && send_q.size() != 0 && $urandom_range(3) != 0) begin
        cpl = send_q[0];
        cpl_valid = 1'b1;
      end
    end
  end

  function automatic aln_result_t make_cpl(int c);
    aln_result_t r;
    r.dst.tile = 7'd3;
    r.dst.core = CoreIdxWidth'(c);
    r.slot = 4'($urandom_range(7));
    r.opcode = aln_opcode_e'(6'($urandom_range(13)));
    r.status = aln_status_e'(4'($urandom_range(13)));
    r.result0 = {$urandom(), $urandom()};
    r.result1 = {$urandom(), $urandom()};
    return r;
  endfunction

  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((send_q.size() != 0 || cpl_valid || writes.size() != 0
            || expected_pending() != 0) && cycle - start < limit) begin
      @(negedge clk);
    end
    if (send_q.size() != 0 || expected_pending() != 0) begin
      $error("completions not delivered: %0d queued, %0d unread", send_q.size(),
             expected_pending());
      errors++;
    end
  endtask

  function automatic int expected_pending();
    int n;
    n = 0;
    for (int c = 0; c < LocalCores; c++) n += expected[c].size();
    return n;
  endfunction

  task automatic configure(int c, int size_log2, int count, int timeout);
    cfg.cq[c].base = 36'(36'h4_0000 + c * 36'h1000);
    cfg.cq[c].size_log2 = 5'(size_log2);
    cfg.cq[c].coal_count = 8'(count);
    cfg.cq[c].coal_timeout = 16'(timeout);
    cfg.cq[c].enable = 1'b1;
  endtask

  // Tests
  task automatic test_traffic();
    $display("random completions, backpressure and write errors");
    for (int c = 0; c < LocalCores; c++) begin
      configure(c, 2 + c % 3, 1, 0);
      consume_en[c] = 1'b1;
    end
    ready_pct = 60;
    error_pct = 5;
    for (int i = 0; i < 1500; i++) send_q.push_back(make_cpl($urandom_range(LocalCores - 1)));
    drain(100000);
    ready_pct = 100;
    error_pct = 0;
    if (writes_failed == 0) begin
      $error("no write error was injected");
      errors++;
    end
  endtask

  task automatic test_full_queue();
    int prior;
    $display("full queue holds its completions");
    configure(5, 2, 1, 0);
    consume_en[5] = 1'b0;
    for (int i = 0; i < 10; i++) send_q.push_back(make_cpl(5));
    repeat (400) @(negedge clk);
    if (cq_tail[5] - cq_head[5] != 4) begin
      $error("full queue: tail %0d head %0d", cq_tail[5], cq_head[5]);
      errors++;
    end
    if (send_q.size() != 6) begin
      $error("full queue accepted %0d completions", 10 - send_q.size());
      errors++;
    end
    prior = consumed[5];
    consume_en[5] = 1'b1;
    drain(20000);
    if (consumed[5] - prior != 10) begin
      $error("full queue: %0d of 10 entries delivered", consumed[5] - prior);
      errors++;
    end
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

  task automatic test_coalescing();
    int t0;
    $display("coalescing by count and by timeout");
    // Count of four
    configure(1, 4, 4, 0);
    consume_en[1] = 1'b0;
    for (int i = 0; i < 3; i++) send_q.push_back(make_cpl(1));
    wait_tail(1, cq_head[1] + 3);
    repeat (200) @(negedge clk);
    expect_irq(1, 0, "three entries under a count of four");
    send_q.push_back(make_cpl(1));
    wait_tail(1, cq_head[1] + 4);
    repeat (4) @(negedge clk);
    expect_irq(1, 1, "count of four reached");
    consume_en[1] = 1'b1;
    consume_pct   = 100;
    @(negedge clk);
    consume_en[1] = 1'b0;
    repeat (2) @(negedge clk);
    expect_irq(1, 0, "head moved");
    repeat (100) @(negedge clk);
    expect_irq(1, 0, "three left under a count of four");
    consume_en[1] = 1'b1;
    repeat (10) @(negedge clk);
    consume_pct = 20;

    // Timeout of 60 cycles
    configure(2, 4, 16, 60);
    consume_en[2] = 1'b0;
    send_q.push_back(make_cpl(2));
    wait_tail(2, cq_head[2] + 1);
    t0 = cycle;
    repeat (50) @(negedge clk);
    expect_irq(2, 0, "prior the timeout");
    repeat (15) @(negedge clk);
    expect_irq(2, 1, "after the timeout");
    consume_en[2] = 1'b1;
    drain(2000);
    repeat (3) @(negedge clk);
    expect_irq(2, 0, "queue emptied");

    // Every completion
    configure(3, 4, 0, 0);
    consume_en[3] = 1'b0;
    send_q.push_back(make_cpl(3));
    wait_tail(3, cq_head[3] + 1);
    repeat (4) @(negedge clk);
    expect_irq(3, 1, "count zero");
    consume_en[3] = 1'b1;
    drain(2000);

    // Error log interrupt
    cfg.error_irq_core = 8'h10;
    err_pending = 1'b1;
    @(negedge clk);
    expect_irq(4, 1, "error pending");
    expect_irq(5, 0, "error pending on another core");
    err_pending = 1'b0;
    @(negedge clk);
    expect_irq(4, 0, "error cleared");
  endtask

  task automatic test_watermark();
    aln_cq_entry_t e;
    $display("watermark events");
    configure(6, 3, 1, 0);
    consume_en[6] = 1'b1;
    @(negedge clk);
    wm_valid = 1'b1;
    wm_core = 4'd6;
    wm_handle = 48'h0123_4567_89c0;
    e = '0;
    e.opcode = aln_opcode_e'(WatermarkEventOpcode);
    e.status = ST_OK;
    e.result0 = 64'h0123_4567_89c0;
    expected[6].push_back(e);
    @(negedge clk);
    wm_valid = 1'b0;
    drain(2000);
  endtask

  task automatic test_reset();
    int release_cycle, sent_prior;
    $display("reset in mid-traffic, then a completion in the first cycle");
    for (int i = 0; i < 200; i++) send_q.push_back(make_cpl($urandom_range(LocalCores - 1)));
    repeat (120) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (req_valid || wdata_valid || cpl_ready || irq != '0) begin
        $error("notify active during reset");
        errors++;
      end
    end
    // The memory port and the cores' heads are reset with the engine
    send_q.delete();
    cpl_valid = 1'b0;
    cpl_taken = 1'b0;
    writes.delete();
    req_q.delete();
    beat_q.delete();
    rsp_valid = 1'b0;
    cq_head   = '0;
    for (int c = 0; c < LocalCores; c++) expected[c].delete();
    sent_prior = sent_total;
    cpl = make_cpl(0);
    send_q.push_back(cpl);
    cpl_valid = 1'b1;
    @(posedge clk);
    #2 rst_n = 1'b1;
    release_cycle = cycle;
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
    test_coalescing();
    test_watermark();
    test_reset();
    $display("completions %0d, failed writes retried %0d", sent_total, writes_failed);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
