// Memory port testbench: six random requesters against an out-of-order AXI memory model
module tb_aln_mem_port;
  import aln_pkg::*;

  localparam int unsigned Requesters = MemRequesters;
  localparam int unsigned MaxOutstanding = 16;
  localparam longint unsigned PoisonBase = 64'h3000;
  localparam longint unsigned PoisonBytes = 64'h100;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Reset falls before the first clock edge, so every flop is defined at that edge
  initial #2 rst_n = 1'b0;

  aln_cfg_t                        cfg;

  logic           [Requesters-1:0] req_valid;
  aln_mem_req_t   [Requesters-1:0] req;
  logic           [Requesters-1:0] req_ready;
  logic           [Requesters-1:0] wdata_valid;
  aln_mem_wdata_t [Requesters-1:0] wdata;
  logic           [Requesters-1:0] wdata_ready;
  logic           [Requesters-1:0] rsp_valid;
  aln_mem_rsp_t   [Requesters-1:0] rsp;
  logic           [Requesters-1:0] rsp_ready;

  logic [ManIdWidth-1:0] awid, arid, bid, rid;
  aln_maddr_t awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [DataWidth-1:0] wdata_bus, rdata;
  logic [DataBytes-1:0] wstrb;

  aln_mem_port u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .wdata_valid_i  (wdata_valid),
      .wdata_i        (wdata),
      .wdata_ready_o  (wdata_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata_bus),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  // Memory contents, model and reference
  byte unsigned model_mem[longint unsigned];
  byte unsigned ref_mem  [longint unsigned];

  function automatic byte unsigned init_byte(longint unsigned a);
    return 8'(a ^ (a >> 8) ^ 8'h5a);
  endfunction

  function automatic byte unsigned model_read(longint unsigned a);
    return model_mem.exists(a) ? model_mem[a] : init_byte(a);
  endfunction

  function automatic byte unsigned ref_read(longint unsigned a);
    return ref_mem.exists(a) ? ref_mem[a] : init_byte(a);
  endfunction

  function automatic bit poisoned(longint unsigned a, int unsigned n);
    return (a < PoisonBase + PoisonBytes) && (a + n > PoisonBase);
  endfunction

  int fails = 0;

  function automatic void fail(string message);
    fails++;
    $error("%s", message);
  endfunction

  // Knobs
  int unsigned lat_min = 1;
  int unsigned lat_max = 80;
  int unsigned ready_pct = 80;
  bit w_hold = 1'b0;
  bit random_on = 1'b0;
  bit order_on = 1'b0;
  int unsigned read_extra = 0;
  longint unsigned cycle = 0;
  int errors_seen = 0;

  // AXI memory model
  class write_rec;
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    logic [DataWidth-1:0] data[$];
    logic [DataBytes-1:0] strb[$];
    longint unsigned due;
    bit error;
  endclass

  class read_rec;
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    bit performed;
    logic [DataWidth-1:0] data[$];
    bit error;
  endclass

  write_rec aw_wait[$];
  logic [DataWidth-1:0] w_data_q[$];
  logic [DataBytes-1:0] w_strb_q[$];
  logic w_last_q[$];
  write_rec w_pending[$];
  write_rec b_queue[$];
  read_rec r_pending[$];

  typedef struct {
    longint unsigned t;
    int unsigned id;
    longint unsigned addr;
  } event_t;

  event_t aw_log[$];
  event_t ar_log[$];
  event_t b_log[$];
  event_t rlast_log[$];

  // Address ranges with a latency of their own, ahead of lat_min and lat_max
  typedef struct {
    longint unsigned base;
    longint unsigned limit;
    int unsigned min;
    int unsigned max;
  } region_t;

  region_t regions[$];

  function automatic longint unsigned pick_due(longint unsigned addr);
    foreach (regions[i]) begin
      if (addr >= regions[i].base && addr < regions[i].limit) begin
        return cycle + regions[i].min + ($urandom % (regions[i].max - regions[i].min + 1));
      end
    end
    return cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      aw_wait.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      w_pending.delete();
      b_queue.delete();
      r_pending.delete();
    end else begin
      // Address and data handshakes
      if (awvalid && awready) begin
        automatic write_rec w = new();
        w.id = awid;
        w.addr = awaddr;
        w.beats = awlen + 1;
        w.error = poisoned(awaddr, (awlen + 1) * DataBytes);
        aw_wait.push_back(w);
        aw_log.push_back('{cycle, awid, awaddr});
        if (awsize != 3'($clog2(DataBytes)) || awburst != 2'b01) begin
          fail($sformatf("bad AW size or burst"));
        end
      end
      if (wvalid && wready) begin
        w_data_q.push_back(wdata_bus);
        w_strb_q.push_back(wstrb);
        w_last_q.push_back(wlast);
      end
      if (aw_wait.size() != 0 && w_data_q.size() >= aw_wait[0].beats) begin
        automatic write_rec w = aw_wait.pop_front();
        for (int i = 0; i < w.beats; i++) begin
          w.data.push_back(w_data_q.pop_front());
          w.strb.push_back(w_strb_q.pop_front());
          if (w_last_q.pop_front() != (i == w.beats - 1)) begin
            fail($sformatf("WLAST mismatch"));
          end
        end
        w.due = pick_due(w.addr);
        w_pending.push_back(w);
      end
      if (arvalid && arready) begin
        automatic read_rec r = new();
        r.id = arid;
        r.addr = araddr;
        r.beats = arlen + 1;
        r.sent = 0;
        r.due = pick_due(r.addr) + read_extra;
        r.performed = 1'b0;
        r.error = poisoned(araddr, (arlen + 1) * DataBytes);
        foreach (r_pending[i]) begin
          if (r_pending[i].id == arid) begin
            fail($sformatf("read ID %0d reused while outstanding", arid));
          end
        end
        r_pending.push_back(r);
        ar_log.push_back('{cycle, arid, araddr});
      end

      // Writes take effect in order per ID at a random time
      for (int i = 0; i < w_pending.size(); i++) begin
        automatic bit older_same_id = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (w_pending[j].id == w_pending[i].id) begin
            older_same_id = 1'b1;
          end
        end
        if (!older_same_id && w_pending[i].due <= cycle) begin
          automatic write_rec w = w_pending[i];
          for (int b = 0; b < w.beats; b++) begin
            for (int l = 0; l < DataBytes; l++) begin
              if (w.strb[b][l] && !w.error) begin
                model_mem[w.addr+b*DataBytes+l] = w.data[b][8*l+:8];
              end
            end
          end
          b_queue.push_back(w);
          w_pending.delete(i);
          break;
        end
      end

      // Reads sample memory when they are performed
      foreach (r_pending[i]) begin
        if (!r_pending[i].performed && r_pending[i].due <= cycle) begin
          r_pending[i].performed = 1'b1;
          for (int b = 0; b < r_pending[i].beats; b++) begin
            automatic logic [DataWidth-1:0] d;
            for (int l = 0; l < DataBytes; l++) begin
              d[8*l+:8] = model_read(r_pending[i].addr + b * DataBytes + l);
            end
            r_pending[i].data.push_back(d);
          end
        end
      end

      // Write responses
      if (bvalid && bready) begin
        b_log.push_back('{cycle, bid, 0});
        void'(b_queue.pop_front());
      end
      if (!bvalid || bready) begin
        if (b_queue.size() != 0 && ($urandom % 100) < ready_pct) begin
          bvalid <= 1'b1;
          bid    <= ManIdWidth'(b_queue[0].id);
          bresp  <= b_queue[0].error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Read data, beats of different IDs interleaved
      if (rvalid && rready) begin
        foreach (r_pending[i]) begin
          if (r_pending[i].id == rid && r_pending[i].performed) begin
            r_pending[i].sent++;
            if (r_pending[i].sent == r_pending[i].beats) begin
              rlast_log.push_back('{cycle, rid, r_pending[i].addr});
              r_pending.delete(i);
            end
            break;
          end
        end
      end
      if (!rvalid || rready) begin
        automatic int candidates[$];
        rvalid <= 1'b0;
        foreach (r_pending[i]) begin
          if (r_pending[i].performed) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0 && ($urandom % 100) < ready_pct) begin
          automatic read_rec r = r_pending[candidates[$urandom%candidates.size()]];
          rvalid <= 1'b1;
          rid    <= ManIdWidth'(r.id);
          rdata  <= r.data[r.sent];
          rresp  <= r.error ? RESP_SLVERR : RESP_OKAY;
          rlast  <= (r.sent + 1 == r.beats);
        end
      end

      awready <= ($urandom % 100) < ready_pct;
      wready  <= !w_hold && ($urandom % 100) < ready_pct;
      arready <= ($urandom % 100) < ready_pct;
    end
  end

  // Requesters
  class expect_rec;
    bit write;
    longint unsigned addr;
    int unsigned bytes;
    byte unsigned data[$];
    int unsigned beats;
    int unsigned seen;
    bit error;
  endclass

  typedef struct {
    bit write;
    longint unsigned addr;
    int unsigned bytes;
  } script_t;

  script_t script[Requesters][$];
  expect_rec pending[Requesters][int];
  aln_mem_wdata_t wq[Requesters][$];
  int unsigned next_tag[Requesters];
  int unsigned done_count[Requesters];
  int unsigned issued_count[Requesters];
  int unsigned rsp_ready_pct = 85;
  bit first_after_reset = 1'b0;

  // Background flows: a requester may keep sending 8-byte accesses of one kind to new lines of
  // its own region, with more of them open than the usual limit
  typedef enum int {
    FlowIdle,
    FlowReads,
    FlowWrites
  } flow_t;

  localparam longint unsigned FlowBase = 64'h100000;
  localparam longint unsigned FlowSpan = 64'h100000;

  flow_t flow[Requesters];
  int unsigned flow_count[Requesters];
  int unsigned open_max[Requesters];

  function automatic int unsigned beat_count(longint unsigned addr, int unsigned bytes);
    return ((addr % DataBytes) + bytes + DataBytes - 1) / DataBytes;
  endfunction

  function automatic script_t random_request();
    script_t s;
    int unsigned pick = $urandom % 100;
    s.write = $urandom % 2;
    if (pick < 10) begin
      s.addr = PoisonBase + ($urandom % PoisonBytes);
    end else if (pick < 20) begin
      s.addr = 64'h1ff0 - ($urandom % 64) + ($urandom % 16);
    end else begin
      s.addr = 64'h1000 + ($urandom % 64'h400);
    end
    s.bytes = (($urandom % 2) == 0) ? 1 + ($urandom % 16) : 1 + ($urandom % MaxBurstBytes);
    if ((s.addr % PageBytes) + s.bytes > PageBytes) begin
      s.bytes = PageBytes - (s.addr % PageBytes);
    end
    return s;
  endfunction

  // Small accesses to a few words, so most of them overlap an older one. Requester 0 mostly
  // reads, so its reads sit in its first read slot while the others write the same words.
  function automatic script_t order_request(int r);
    script_t s;
    s.write = ($urandom % 100) < ((r == 0) ? 25 : 60);
    s.addr  = 64'h60000 + ($urandom % 40);
    s.bytes = 1 + ($urandom % 16);
    return s;
  endfunction

  function automatic script_t flow_request(int r);
    script_t s;
    s.write = (flow[r] == FlowWrites);
    s.addr  = FlowBase + FlowSpan * r + 64 * (flow_count[r] % 1024);
    s.bytes = 8;
    flow_count[r]++;
    return s;
  endfunction

  task automatic load_request(int r, script_t s);
    req_valid[r] <= 1'b1;
    req[r].write <= s.write;
    req[r].addr  <= MemAddrWidth'(s.addr);
    req[r].bytes <= MemLenWidth'(s.bytes);
    req[r].tag   <= MemTagWidth'(next_tag[r]);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid   <= '0;
      wdata_valid <= '0;
      rsp_ready   <= '0;
      req         <= '0;
      wdata       <= '0;
      for (int r = 0; r < Requesters; r++) begin
        pending[r].delete();
        wq[r].delete();
      end
      first_after_reset <= 1'b1;
    end else begin
      // Nothing may be taken in the first cycle after reset
      first_after_reset <= 1'b0;
      if (first_after_reset && (req_ready != '0 || rready || bready || wdata_ready != '0)) begin
        fail("a port accepted in the first cycle after reset");
      end
      cycle <= cycle + 1;
      for (int r = 0; r < Requesters; r++) begin
        // Accepted request: reference update or snapshot
        if (req_valid[r] && req_ready[r]) begin
          automatic expect_rec e = new();
          e.write = req[r].write;
          e.addr  = req[r].addr;
          e.bytes = req[r].bytes;
          e.beats = beat_count(e.addr, e.bytes);
          e.seen  = 0;
          e.error = poisoned(e.addr, e.bytes);
          if (pending[r].exists(int'(req[r].tag))) begin
            fail($sformatf("requester %0d: tag %0d reused in testbench", r, req[r].tag));
          end
          if (e.write) begin
            automatic int unsigned lane0 = e.addr % DataBytes;
            automatic aln_mem_wdata_t beat;
            for (int b = 0; b < e.beats; b++) begin
              beat = '0;
              for (int l = 0; l < DataBytes; l++) begin
                automatic int k = b * DataBytes + l - lane0;
                if (k >= 0 && k < e.bytes) begin
                  automatic byte unsigned v = 8'($urandom);
                  beat.data[8*l+:8] = v;
                  beat.strb[l] = 1'b1;
                  if (!e.error) begin
                    ref_mem[e.addr+k] = v;
                  end
                end
              end
              beat.last = (b == e.beats - 1);
              wq[r].push_back(beat);
            end
          end else begin
            for (int k = 0; k < e.bytes; k++) begin
              e.data.push_back(ref_read(e.addr + k));
            end
          end
          pending[r][int'(req[r].tag)] = e;
          next_tag[r] = (next_tag[r] + 1) % 256;
          issued_count[r]++;
          req_valid[r] <= 1'b0;
        end

        // Next request
        if (!req_valid[r] || req_ready[r]) begin
          if (pending[r].size() < open_max[r]) begin
            if (script[r].size() != 0) begin
              load_request(r, script[r].pop_front());
            end else if (random_on && ($urandom % 100) < 30) begin
              load_request(r, random_request());
            end else if (order_on && ($urandom % 100) < 50) begin
              load_request(r, order_request(r));
            end else if (flow[r] != FlowIdle) begin
              load_request(r, flow_request(r));
            end
          end
        end

        // Write data
        if (wdata_valid[r] && wdata_ready[r]) begin
          void'(wq[r].pop_front());
        end
        if (!wdata_valid[r] || wdata_ready[r]) begin
          if (wq[r].size() != 0 && ($urandom % 100) < 90) begin
            wdata_valid[r] <= 1'b1;
            wdata[r] <= wq[r][0];
          end else begin
            wdata_valid[r] <= 1'b0;
          end
        end

        // Responses
        if (rsp_valid[r] && rsp_ready[r]) begin
          automatic int t = int'(rsp[r].tag);
          if (!pending[r].exists(t)) begin
            fail($sformatf("requester %0d: response for unknown tag %0d", r, t));
          end else begin
            automatic expect_rec e = pending[r][t];
            if (rsp[r].write != e.write) begin
              fail($sformatf("requester %0d tag %0d: write flag %0b", r, t, rsp[r].write));
            end
            if (rsp[r].error != e.error) begin
              fail($sformatf(
                   "requester %0d tag %0d: error %0b, expected %0b", r, t, rsp[r].error, e.error));
            end
            if (rsp[r].error) begin
              errors_seen++;
            end
            if (e.write) begin
              void'(pending[r].delete(t));
              done_count[r]++;
            end else begin
              automatic
              longint unsigned
              base = (e.addr / DataBytes) * DataBytes + e.seen * DataBytes;
              for (int l = 0; l < DataBytes; l++) begin
                automatic longint unsigned a = base + l;
                if (!e.error && a >= e.addr && a < e.addr + e.bytes
                    && rsp[r].data[8*l+:8] != e.data[a-e.addr]) begin
                  fail($sformatf(
                       "requester %0d tag %0d: byte %0h is %0h, expected %0h",
                       r,
                       t,
                       a,
                       rsp[r].data[8*l+:8],
                       e.data[a-e.addr]
                       ));
                end
              end
              e.seen++;
              if (rsp[r].last != (e.seen == e.beats)) begin
                fail($sformatf(
                     "requester %0d tag %0d: last on beat %0d of %0d", r, t, e.seen, e.beats));
              end
              if (e.seen == e.beats) begin
                void'(pending[r].delete(t));
                done_count[r]++;
              end
            end
          end
        end
        rsp_ready[r] <= ($urandom % 100) < rsp_ready_pct;
      end
    end
  end

  function automatic bit all_idle();
    for (int r = 0; r < Requesters; r++) begin
      if (req_valid[r] || pending[r].size() != 0 || script[r].size() != 0 || wq[r].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_idle();
    do begin
      @(posedge clk);
    end while (!all_idle());
    repeat (5) @(posedge clk);
  endtask

  function automatic event_t find_event(event_t log[$], longint unsigned after, int n);
    int seen = 0;
    foreach (log[i]) begin
      if (log[i].t >= after) begin
        if (seen == n) begin
          return log[i];
        end
        seen++;
      end
    end
    fail($sformatf("expected event %0d after cycle %0d is missing", n, after));
    return '{0, 0, 0};
  endfunction

  // Directed ordering cases
  task automatic run_directed();
    longint unsigned start;
    event_t write_aw, write_b, read_ar, other_ar, read_rlast, aw_second;

    lat_min = 60;
    lat_max = 60;
    ready_pct = 100;
    rsp_ready_pct = 100;

    // Same-line different-word writes stream at one per cycle
    start = cycle;
    for (int i = 0; i < WordsPerLine; i++) begin
      script[0].push_back('{1'b1, 64'h8000 + 8 * i, 8});
    end
    wait_idle();
    for (int i = 0; i < WordsPerLine; i++) begin
      event_t e = find_event(aw_log, start, i);
      event_t first = find_event(aw_log, start, 0);
      if (e.t != first.t + i) begin
        fail($sformatf("same-line write %0d issued at cycle %0d, expected %0d", i, e.t, first.t + i
             ));
      end
    end
    if (find_event(b_log, start, 0).t < find_event(aw_log, start, WordsPerLine - 1).t) begin
      fail($sformatf("same-line writes did not all issue before the first response"));
    end
    $display("same-line stream: %0d writes on consecutive cycles", WordsPerLine);

    // Read after write: the other word passes, the same word waits for the response
    start = cycle;
    script[1].push_back('{1'b1, 64'h9000, 8});
    script[1].push_back('{1'b0, 64'h9008, 8});
    script[1].push_back('{1'b0, 64'h9000, 8});
    wait_idle();
    write_b  = find_event(b_log, start, 0);
    other_ar = find_event(ar_log, start, 0);
    read_ar  = find_event(ar_log, start, 1);
    if (other_ar.t >= write_b.t) begin
      fail($sformatf("read of another word waited for the write"));
    end
    if (read_ar.t <= write_b.t) begin
      fail($sformatf(
           "read after write issued at %0d before the write response at %0d", read_ar.t, write_b.t
           ));
    end

    // Write after read: same word waits for the read data, other word passes
    start = cycle;
    script[2].push_back('{1'b0, 64'h9100, 8});
    script[2].push_back('{1'b1, 64'h9108, 8});
    script[2].push_back('{1'b1, 64'h9100, 8});
    wait_idle();
    read_rlast = find_event(rlast_log, start, 0);
    other_ar   = find_event(aw_log, start, 0);
    write_aw   = find_event(aw_log, start, 1);
    if (other_ar.t >= read_rlast.t) begin
      fail($sformatf("write of another word waited for the read"));
    end
    if (write_aw.t <= read_rlast.t) begin
      fail($sformatf(
           "write after read issued at %0d before the read data at %0d", write_aw.t, read_rlast.t));
    end

    // Write after write: same AWID, no wait, and a later read sees the second write
    start = cycle;
    script[3].push_back('{1'b1, 64'h9200, 16});
    script[3].push_back('{1'b1, 64'h9208, 16});
    script[3].push_back('{1'b0, 64'h9200, 24});
    wait_idle();
    write_aw  = find_event(aw_log, start, 0);
    aw_second = find_event(aw_log, start, 1);
    write_b   = find_event(b_log, start, 0);
    if (aw_second.id != write_aw.id) begin
      fail($sformatf("overlapping write went out on AWID %0d, not %0d", aw_second.id, write_aw.id));
    end
    if (aw_second.t >= write_b.t) begin
      fail($sformatf("overlapping write waited for the older write's response"));
    end

    // A write over two older writes of different IDs waits, then the read sees it
    script[4].push_back('{1'b1, 64'h9300, 8});
    script[4].push_back('{1'b1, 64'h9340, 8});
    script[4].push_back('{1'b1, 64'h9300, 72});
    script[4].push_back('{1'b0, 64'h9300, 72});
    wait_idle();
  endtask

  // Every write slot in use: WriteMax writes to separate lines against a slow memory must all
  // reach AW before the first write response
  task automatic run_write_fill();
    longint unsigned start;
    event_t first_b;
    int issued;

    lat_min = 400;
    lat_max = 400;
    ready_pct = 100;
    rsp_ready_pct = 100;

    start = cycle;
    for (int i = 0; i < WriteMax; i++) begin
      script[i % Requesters].push_back('{1'b1, 64'h10000 + 64 * i, 8});
    end
    wait_idle();

    first_b = find_event(b_log, start, 0);
    issued = 0;
    foreach (aw_log[i]) begin
      if (aw_log[i].t >= start && aw_log[i].t < first_b.t) issued++;
    end
    if (issued != WriteMax) begin
      fail($sformatf("%0d of %0d writes issued before the first write response", issued, WriteMax));
    end
    $display("write fill: %0d writes outstanding at once", issued);
  endtask

  // Every write slot in use by burst writes whose data is held on W: all WriteMax writes wait in
  // the write order at once, and the data then leaves in AW order
  task automatic run_write_order_fill();
    longint unsigned start;
    int issued;

    lat_min = 40;
    lat_max = 40;
    ready_pct = 100;
    rsp_ready_pct = 100;
    w_hold = 1'b1;

    start = cycle;
    for (int i = 0; i < WriteMax; i++) begin
      script[i % Requesters].push_back('{1'b1, 64'h10000 + 256 * i, 256});
    end
    do begin
      @(posedge clk);
      issued = 0;
      foreach (aw_log[i]) if (aw_log[i].t >= start) issued++;
    end while (issued < WriteMax && cycle < start + 4000);
    repeat (20) @(posedge clk);
    if (issued != WriteMax) begin
      fail($sformatf("%0d of %0d burst writes issued while W was held", issued, WriteMax));
    end
    w_hold = 1'b0;
    wait_idle();
    $display("write order fill: %0d burst writes issued while W was held", issued);
  endtask

  // A read never waits for an unrelated write: not for writes that wait for a write entry, not
  // for a waiting write of its own requester, and not while more than four accesses of other
  // requesters wait for an overlapping write
  task automatic run_read_past_write();
    longint unsigned start;
    event_t first_b, read_ar;

    lat_min = 400;
    lat_max = 400;
    ready_pct = 100;
    rsp_ready_pct = 100;

    // Every write entry taken, then more writes that must wait for one
    start = cycle;
    for (int i = 0; i < WriteMax + 4; i++) begin
      script[i % Requesters].push_back('{1'b1, 64'h10000 + 64 * i, 8});
    end
    // Reads of the same word as the first write, from five requesters
    for (int r = 1; r < Requesters; r++) begin
      script[r].push_back('{1'b0, 64'h10000, 8});
    end
    // Unrelated reads, one from a requester whose own write still waits for an entry
    script[(WriteMax + 1) % Requesters].push_back('{1'b0, 64'h20000, 64});
    script[2].push_back('{1'b0, 64'h20100, 8});
    wait_idle();

    first_b = find_event(b_log, start, 0);
    for (int n = 0; n < 2; n++) begin
      read_ar = find_event(ar_log, start, n);
      if (read_ar.addr < 64'h20000) begin
        fail($sformatf("read %0h issued before the unrelated reads", read_ar.addr));
      end
      if (read_ar.t >= first_b.t) begin
        fail($sformatf("unrelated read %0h issued at %0d, after the first write response at %0d",
                       read_ar.addr, read_ar.t, first_b.t));
      end
    end
    read_ar = find_event(ar_log, start, 2);
    if (read_ar.t <= first_b.t) begin
      fail($sformatf("read of a written word issued at %0d before its write response at %0d",
                     read_ar.t, first_b.t));
    end
    $display("read past write: unrelated reads at %0d and %0d, first write response at %0d",
             find_event(ar_log, start, 0).t, find_event(ar_log, start, 1).t, first_b.t);
  endtask

  // Reads that wait for overlapping writes leave room for independent reads. Requester 1 has
  // three, then four, reads waiting for its own writes to a slow memory. Its next five reads
  // overlap nothing and must issue at the pace of a requester with no waiting read (at most two
  // cycles apart), and its three later writes overlap nothing either. All of them must issue
  // before the first write response comes back. The testbench keeps at most 16 accesses of a
  // requester open, which these cases fit.
  task automatic run_read_hol();
    localparam int unsigned Unrelated = 5;
    localparam int unsigned LaterWrites = 3;
    longint unsigned start;
    event_t first_b;

    lat_min = 400;
    lat_max = 400;
    ready_pct = 100;
    rsp_ready_pct = 100;

    for (int waiting = 3; waiting <= 4; waiting++) begin
      int unsigned unrelated_reads = 0;
      int unsigned later_writes = 0;
      longint unsigned first_unrelated = 0;
      longint unsigned last_unrelated = 0;
      start = cycle;
      for (int i = 0; i < waiting; i++) begin
        script[1].push_back('{1'b1, 64'h30000 + 64 * i, 8});
      end
      for (int i = 0; i < waiting; i++) begin
        script[1].push_back('{1'b0, 64'h30000 + 64 * i, 8});
      end
      for (int i = 0; i < Unrelated; i++) begin
        script[1].push_back('{1'b0, 64'h40000 + 64 * i, 8});
      end
      for (int i = 0; i < LaterWrites; i++) begin
        script[1].push_back('{1'b1, 64'h50000 + 64 * i, 8});
      end
      wait_idle();

      first_b = find_event(b_log, start, 0);
      foreach (ar_log[i]) begin
        if (ar_log[i].t >= start) begin
          if (ar_log[i].addr >= 64'h40000 && ar_log[i].addr < 64'h50000) begin
            if (unrelated_reads == 0) first_unrelated = ar_log[i].t;
            unrelated_reads++;
            if (ar_log[i].t >= first_b.t) begin
              fail($sformatf("%0d waiting: unrelated read %0h issued at %0d, after the first write response at %0d",
                             waiting, ar_log[i].addr, ar_log[i].t, first_b.t));
            end
            if (ar_log[i].t > last_unrelated + 2 && unrelated_reads > 1) begin
              fail($sformatf("%0d waiting: unrelated read %0h issued %0d cycles after the one before",
                             waiting, ar_log[i].addr, ar_log[i].t - last_unrelated));
            end
            last_unrelated = ar_log[i].t;
          end else if (ar_log[i].t < first_b.t) begin
            fail($sformatf("%0d waiting: read %0h issued at %0d before the write it overlaps",
                           waiting, ar_log[i].addr, ar_log[i].t));
          end
        end
      end
      foreach (aw_log[i]) begin
        if (aw_log[i].t >= start && aw_log[i].addr >= 64'h50000) begin
          later_writes++;
          if (aw_log[i].t >= first_b.t) begin
            fail($sformatf("%0d waiting: later write %0h issued at %0d, after the first write response at %0d",
                           waiting, aw_log[i].addr, aw_log[i].t, first_b.t));
          end
        end
      end
      if (unrelated_reads != Unrelated || later_writes != LaterWrites) begin
        fail($sformatf("%0d waiting: %0d unrelated reads and %0d later writes seen", waiting,
                       unrelated_reads, later_writes));
      end
      $display("read hol: %0d waiting reads, unrelated reads from cycle %0d to %0d, first write response at %0d",
               waiting, first_unrelated - start, last_unrelated - start, first_b.t - start);
    end
  endtask

  // Requests taken from requester 1, for the read room case
  longint unsigned taken_at[$];

  always @(posedge clk) begin
    if (rst_n && req_valid[1] && req_ready[1]) begin
      taken_at.push_back(cycle);
    end
  end

  // A read is taken while fewer than four reads of its requester in places can issue, and a read
  // that only waits for a read ID can issue. Requesters 2 and 3 take every read ID against a slow
  // memory, then requester 1 asks for three reads, a write and a fourth read. All five must be
  // taken on consecutive cycles, whatever the write did to the count.
  task automatic run_read_room();
    localparam int unsigned Requests = 5;
    longint unsigned start, first;
    event_t first_rlast;
    int unsigned issued;
    longint unsigned stream[$];

    lat_min = 400;
    lat_max = 400;
    ready_pct = 100;
    rsp_ready_pct = 100;

    start = cycle;
    for (int i = 0; i < ReadIds; i++) begin
      script[2 + i % 2].push_back('{1'b0, 64'h70000 + 64 * i, 8});
    end
    do begin
      issued = 0;
      @(posedge clk);
      foreach (ar_log[i]) begin
        if (ar_log[i].t >= start) issued++;
      end
    end while (issued < ReadIds);
    repeat (4) @(posedge clk);

    first = cycle;
    for (int i = 0; i < 3; i++) begin
      script[1].push_back('{1'b0, 64'h78000 + 64 * i, 8});
    end
    script[1].push_back('{1'b1, 64'h79000, 8});
    script[1].push_back('{1'b0, 64'h78100, 8});
    wait_idle();

    first_rlast = find_event(rlast_log, start, 0);
    foreach (taken_at[i]) begin
      if (taken_at[i] >= first) stream.push_back(taken_at[i] - first);
    end
    if (stream.size() != Requests) begin
      fail($sformatf("read room: %0d of %0d requests taken", stream.size(), Requests));
    end else begin
      if (stream[Requests-1] != stream[0] + Requests - 1) begin
        fail($sformatf("read room: requests taken from cycle %0d to %0d, not on consecutive cycles",
                       stream[0], stream[Requests-1]));
      end
      if (stream[Requests-1] + first >= first_rlast.t) begin
        fail($sformatf("read room: a read ID came back at %0d, before the requests were taken",
                       first_rlast.t - first));
      end
      $display("read room: requests taken from cycle %0d to %0d, read IDs back from %0d",
               stream[0], stream[Requests-1], first_rlast.t - first);
    end
  endtask

  // Memory against the last accepted write of every byte
  function automatic void check_memory();
    int unsigned wrong = 0;
    foreach (ref_mem[a]) begin
      if (model_read(a) != ref_mem[a]) begin
        if (wrong < 10) begin
          fail($sformatf("memory byte %0h is %0h, expected %0h", a, model_read(a), ref_mem[a]));
        end
        wrong++;
      end
    end
    foreach (model_mem[a]) begin
      if (!ref_mem.exists(a) && model_mem[a] != init_byte(a)) begin
        if (wrong < 10) begin
          fail($sformatf("memory byte %0h was written to %0h, expected no write", a, model_mem[a]));
        end
        wrong++;
      end
    end
    if (wrong != 0) begin
      fail($sformatf("%0d memory bytes differ from the last write", wrong));
    end
  endfunction

  // Every requester reads and writes the same few words at random latencies. A read issued
  // ahead of an older overlapping write sees stale data, and one issued behind a younger write
  // sees that write's data. Reads are slowed in two phases so a younger write often lands first.
  task automatic run_order();
    localparam int unsigned PhaseCycles = 4000;

    ready_pct = 100;
    rsp_ready_pct = 100;
    for (int r = 0; r < Requesters; r++) begin
      cfg.mem_share[r] = WeightWidth'(1);
    end

    for (int phase = 0; phase < 4; phase++) begin
      lat_min = (phase % 2 == 0) ? 1 : 10;
      lat_max = (phase % 2 == 0) ? 30 : 80;
      read_extra = (phase < 2) ? 0 : 40;
      order_on = 1'b1;
      repeat (PhaseCycles) @(posedge clk);
      order_on = 1'b0;
      wait_idle();
      check_memory();
    end

    for (int r = 0; r < Requesters; r++) begin
      $display("order: requester %0d made %0d accesses", r, done_count[r]);
      if (done_count[r] < 100) begin
        fail($sformatf("requester %0d made too little progress", r));
      end
    end
  endtask

  // Shares per burst: with equal shares a waiting access sees at most one burst of every other
  // requester before its own, and with shares 1 to 6 the bursts follow the shares
  task automatic run_shares();
    int unsigned count[Requesters];
    int unsigned total;
    longint unsigned start;
    int n;

    lat_min = 40;
    lat_max = 40;
    ready_pct = 100;
    rsp_ready_pct = 100;

    for (int phase = 0; phase < 2; phase++) begin
      for (int r = 0; r < Requesters; r++) begin
        cfg.mem_share[r] = (phase == 0) ? WeightWidth'(1) : WeightWidth'(r + 1);
        count[r] = 0;
      end
      start = cycle;
      for (int k = 0; k < 200; k++) begin
        for (int r = 0; r < Requesters; r++) begin
          script[r].push_back('{1'b0, 64'h40000 + 64'h1000 * r + 64'(k % 16) * 256, 256});
        end
      end
      wait_idle();

      // Bursts in issue order, while every requester still had work
      total = 0;
      n = 0;
      foreach (ar_log[i]) begin
        if (ar_log[i].t >= start) begin
          automatic int r = int'((ar_log[i].addr - 64'h40000) / 64'h1000);
          n++;
          if (n > 40 && n <= 600) begin
            count[r]++;
            total++;
          end
        end
      end
      if (phase == 0) begin
        // Between two bursts of one requester every other requester has at most one
        automatic int since[Requesters][Requesters];
        n = 0;
        foreach (since[a, b]) since[a][b] = 0;
        foreach (ar_log[i]) begin
          if (ar_log[i].t >= start) begin
            automatic int r = int'((ar_log[i].addr - 64'h40000) / 64'h1000);
            n++;
            if (n > 40 && n <= 600) begin
              for (int q = 0; q < Requesters; q++) begin
                if (q != r) begin
                  since[q][r]++;
                  if (since[q][r] > 1) begin
                    fail($sformatf("requester %0d waited for two bursts of requester %0d", q, r));
                  end
                end
              end
              for (int q = 0; q < Requesters; q++) begin
                since[r][q] = 0;
              end
            end
          end
        end
      end else begin
        for (int r = 0; r < Requesters; r++) begin
          automatic real share = real'(count[r]) / real'(total);
          automatic real expect_share = real'(r + 1) / 21.0;
          $display("share of requester %0d: %0.3f, expected %0.3f", r, share, expect_share);
          if (share < expect_share * 0.95 || share > expect_share * 1.05) begin
            fail($sformatf("requester %0d share %0.3f, expected %0.3f", r, share, expect_share));
          end
        end
      end
    end
  endtask

  // Latest event of a word at or after a cycle
  function automatic bit find_access(ref event_t log[$], input longint unsigned after,
                                     input longint unsigned addr, output event_t found);
    for (int i = log.size() - 1; i >= 0 && log[i].t >= after; i--) begin
      if (log[i].addr == addr) begin
        found = log[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An access that waits for an overlapping one must issue soon after that access is answered,
  // also when its write entry or read ID has meanwhile gone to an unrelated access that memory
  // holds for hundreds of cycles. Requester 3 keeps every write entry (or every read ID) busy with
  // such accesses, and requesters 0, 4 and 5 keep the pick busy with fast accesses of the other
  // kind. In each trial requester 1 writes (or reads) a new word, memory answers it after 100
  // cycles, and requester 2 reads (or writes) the same word once the first access is out.
  int unsigned stale_late = 0;

  task automatic run_stale_hazard(bit write_waits);
    localparam int unsigned Trials = 100;
    localparam int unsigned Stream = 3;
    localparam longint unsigned HotBase = 64'h900000;
    // The port's own stages from a response to the address channel, then one burst of every
    // other requester
    localparam int unsigned Few = 10;
    localparam int unsigned Limit = Few + Requesters - 1;
    localparam int unsigned GiveUp = 4000;
    string kind;
    int unsigned late = 0;
    longint unsigned worst = 0;

    kind = write_waits ? "write after read" : "read after write";
    lat_min = 1;
    lat_max = 4;
    ready_pct = 100;
    rsp_ready_pct = 100;
    regions.delete();
    regions.push_back('{FlowBase + FlowSpan * Stream, FlowBase + FlowSpan * (Stream + 1), 300, 600});
    regions.push_back('{HotBase, HotBase + 2 * 64 * Trials, 100, 100});
    for (int r = 0; r < Requesters; r++) begin
      cfg.mem_share[r] = WeightWidth'(1);
    end
    // Requester 3 keeps one read more open than there are read IDs, and the others four accesses.
    // The pick takes a requester's lowest ready read slot, so a read with two ready reads below it
    // can be passed for good, and its tag would come round again.
    flow[Stream] = write_waits ? FlowReads : FlowWrites;
    open_max[Stream] = write_waits ? ReadIds + 1 : WriteMax + 8;
    foreach (flow[r]) begin
      if (r == 0 || r == 4 || r == 5) begin
        flow[r] = write_waits ? FlowWrites : FlowReads;
        open_max[r] = 4;
      end
    end
    repeat (1000) @(posedge clk);

    for (int trial = 0; trial < Trials; trial++) begin
      automatic longint unsigned hot = HotBase + 64 * (write_waits ? Trials + trial : trial);
      automatic longint unsigned start = cycle;
      automatic event_t first, done, waiter;
      automatic bit first_seen = 1'b0;
      automatic bit done_seen = 1'b0;
      automatic bit waiter_seen = 1'b0;

      // The first access, then the one that overlaps it
      script[1].push_back('{write_waits ? 1'b0 : 1'b1, hot, 8});
      while (!first_seen && cycle < start + GiveUp) begin
        @(posedge clk);
        first_seen = write_waits ? find_access(ar_log, start, hot, first)
                                 : find_access(aw_log, start, hot, first);
      end
      if (!first_seen) begin
        fail($sformatf("%s trial %0d: the first access did not issue", kind, trial));
        break;
      end
      script[2].push_back('{write_waits ? 1'b1 : 1'b0, hot, 8});
      while (!waiter_seen && cycle < first.t + GiveUp) begin
        @(posedge clk);
        waiter_seen = write_waits ? find_access(aw_log, first.t, hot, waiter)
                                  : find_access(ar_log, first.t, hot, waiter);
      end
      if (!waiter_seen) begin
        fail($sformatf("%s trial %0d: the waiting access did not issue", kind, trial));
        break;
      end

      // When the first access was answered: its last read beat, or the first response on its AWID
      if (write_waits) begin
        done_seen = find_access(rlast_log, first.t, hot, done);
      end else begin
        foreach (b_log[i]) begin
          if (!done_seen && b_log[i].t >= first.t && b_log[i].id == first.id) begin
            done = b_log[i];
            done_seen = 1'b1;
          end
        end
      end
      if (!done_seen || done.t >= waiter.t) begin
        fail($sformatf("%s trial %0d: issued at %0d before the access it overlaps was answered",
                       kind, trial, waiter.t));
        break;
      end
      if (waiter.t - done.t > worst) begin
        worst = waiter.t - done.t;
      end
      if (waiter.t - done.t > Limit) begin
        late++;
        $display("%s trial %0d: issued %0d cycles after the answer at %0d", kind, trial,
                 waiter.t - done.t, done.t);
      end
    end

    foreach (flow[r]) begin
      flow[r] = FlowIdle;
    end
    wait_idle();
    check_memory();
    $display("stale hazard, %s: %0d trials, worst %0d cycles after the answer, %0d over %0d",
             kind, Trials, worst, late, Limit);
    stale_late += late;
  endtask

  initial begin
    cfg = '0;
    for (int r = 0; r < Requesters; r++) begin
      cfg.mem_share[r] = WeightWidth'(r % 3);
      next_tag[r] = 0;
      flow[r] = FlowIdle;
      flow_count[r] = 0;
      open_max[r] = MaxOutstanding;
      done_count[r] = 0;
      issued_count[r] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if ($test$plusargs("write_fill")) begin
      run_write_fill();
      if (fails == 0) $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("write_order_fill")) begin
      run_write_order_fill();
      if (fails == 0) $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("read_past_write")) begin
      run_read_past_write();
      if (fails == 0) $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("read_hol")) begin
      run_read_hol();
      run_read_room();
      if (fails == 0) $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("order")) begin
      run_order();
      if (fails == 0) $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("stale_hazard")) begin
      run_stale_hazard(1'b0);
      run_stale_hazard(1'b1);
      if (stale_late != 0) begin
        fail($sformatf("%0d waiting accesses issued late", stale_late));
      end
      if (fails == 0) $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("shares")) begin
      run_shares();
      if (fails == 0) $display("TEST PASSED");
      $finish;
    end

    run_directed();

    // Random traffic from every requester
    lat_min = 1;
    lat_max = 80;
    ready_pct = 80;
    rsp_ready_pct = 85;
    random_on = 1'b1;
    repeat (RandomCycles) @(posedge clk);

    // Reset in mid-traffic: what was in flight is lost, memory keeps what was written
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    ref_mem = model_mem;
    for (int r = 0; r < Requesters; r++) begin
      if (req_valid[r] || pending[r].size() != 0) begin
        fail("requester state survived reset");
      end
    end
    if (u_dut.u_tables.rd_busy_q != '0 || u_dut.u_tables.wr_busy_q != '0) begin
      fail("outstanding accesses survived reset");
    end
    rst_n <= 1'b1;
    repeat (RandomCycles / 4) @(posedge clk);
    random_on = 1'b0;
    wait_idle();

    for (int r = 0; r < Requesters; r++) begin
      $display("requester %0d: %0d accesses", r, done_count[r]);
      if (done_count[r] < 100) begin
        fail($sformatf("requester %0d made too little progress", r));
      end
    end
    if (errors_seen == 0) begin
      fail($sformatf("no injected error was seen"));
    end
    if (fails == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #(10 * Watchdog);
    $fatal(1, "watchdog: cycle limit reached");
  end

endmodule
