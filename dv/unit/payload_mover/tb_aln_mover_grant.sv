// Grant scheduler testbench: receives of four domains, grants checked and answered by arrivals
module tb_aln_mover_grant;
  import aln_pkg::*;
  import aln_mover_pkg::*;

  localparam int unsigned TestDomains = 4;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned PerDomain = OtEntries / TestDomains;
  localparam longint unsigned SrcBase = 64'h0000_0100_0000;
  localparam longint unsigned DstBase = 64'h0000_0200_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  initial #2 rst_n = 1'b0;

  aln_cfg_t cfg;
  logic recv_valid, recv_ready;
  aln_move_t recv;
  logic arrival_valid, end_valid, notice_valid;
  aln_ot_idx_t arrival_entry, end_entry, notice_entry;
  logic [XferLenWidth-1:0] notice_bytes;
  logic [ChunkLenWidth-1:0] arrival_bytes;
  logic grant_valid, grant_ready;
  aln_grant_t grant;

  aln_mover_grant u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .recv_valid_i   (recv_valid),
      .recv_i         (recv),
      .recv_ready_o   (recv_ready),
      .arrival_valid_i(arrival_valid),
      .arrival_entry_i(arrival_entry),
      .arrival_bytes_i(arrival_bytes),
      .end_valid_i    (end_valid),
      .end_entry_i    (end_entry),
      .notice_valid_i (notice_valid),
      .notice_entry_i (notice_entry),
      .notice_bytes_i (notice_bytes),
      .grant_valid_o  (grant_valid),
      .grant_o        (grant),
      .grant_ready_i  (grant_ready)
  );

  // Scoreboard of the transfers
  // A graph receive is granted its buffer first and its copy of copy_bytes after the notice
  typedef struct {
    bit          live;
    int unsigned domain;
    int unsigned length;
    int unsigned granted;
    int unsigned arrived;
    bit          ended;
    bit          graph;
    bit          buffer_granted;
    int unsigned copy_bytes;
  } xfer_t;

  xfer_t xfer[OtEntries];
  longint unsigned out_bytes[TestDomains];
  longint unsigned granted_bytes[TestDomains];
  longint unsigned peak_out[TestDomains];
  longint unsigned cycle = 0;
  longint unsigned grants_seen = 0;
  int unsigned fails = 0;
  int unsigned arrival_latency = 1;
  int unsigned ready_percent = 100;
  int unsigned lengths[TestDomains] = '{2048, 2048, 2048, 2048};
  int unsigned notice_delay = 40;
  longint unsigned buffer_grant_cycle[OtEntries];
  bit backlog = 1'b0;
  bit check_shares = 1'b1;
  bit checking = 1'b0;

  typedef struct {
    longint unsigned due;
    int unsigned     entry;
    int unsigned     bytes;
  } arrival_t;

  arrival_t arrivals[$];
  int unsigned end_queue[$];
  int unsigned free_entries[TestDomains][$];

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic fail(string msg);
    fails++;
    $error("%s", msg);
  endtask

  function automatic int unsigned weight_of(int unsigned d);
    return (cfg.weight[d] == '0) ? 1 : int'(cfg.weight[d]);
  endfunction

  function automatic int unsigned budget_of();
    return (cfg.grant_budget == '0) ? 4096 : int'(cfg.grant_budget);
  endfunction

  function automatic bit active_of(int unsigned d);
    if (out_bytes[d] != 0) return 1'b1;
    for (int unsigned e = 0; e < OtEntries; e++) if (xfer[e].live && xfer[e].domain == d) return 1'b1;
    return 1'b0;
  endfunction

  // Share of a domain among the active domains, from the specification's formula
  function automatic longint unsigned share_of(int unsigned d);
    longint unsigned sum;
    longint unsigned share;
    sum = 0;
    for (int unsigned o = 0; o < TestDomains; o++) if (active_of(o) || o == d) sum += weight_of(o);
    share = longint'(budget_of()) * weight_of(d) / sum;
    return (share < MaxChunkBytes) ? MaxChunkBytes : share;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Shares as the scheduler may have seen them at a pick. A receive reaches the scheduler a cycle
  // after the bench lists it and the shares follow within four more cycles, so a pick is allowed
  // the largest share of the current and the last five cycles. Its grant may then wait in the
  // output FIFO for as long as the link holds it back, so the share is queued at the pick and
  // checked when the grant comes out.
  localparam int unsigned ShareLag = 5;
  longint unsigned share_history[ShareLag][TestDomains];
  longint unsigned pick_share[$];

  function automatic longint unsigned recent_share(int unsigned d);
    longint unsigned most;
    most = share_of(d);
    for (int unsigned k = 0; k < ShareLag; k++) begin
      if (share_history[k][d] > most) most = share_history[k][d];
    end
    return most;
  endfunction

  task automatic track_shares();
    if (u_dut.s1_valid_q) pick_share.push_back(recent_share(xfer[u_dut.s1_entry_q].domain));
    for (int unsigned k = ShareLag - 1; k > 0; k--) share_history[k] = share_history[k-1];
    for (int unsigned d = 0; d < TestDomains; d++) share_history[0][d] = share_of(d);
  endtask

  typedef struct {
    longint unsigned due;
    int unsigned     entry;
    int unsigned     bytes;
    bit              repeated;
  } notice_t;

  notice_t notices[$];

  // Grants: checked against the transfer, counted, and answered by an arrival later
  always @(posedge clk) begin
    automatic longint unsigned share = 0;
    if (rst_n && grant_valid && grant_ready) begin
      if (pick_share.size() == 0) fail("a grant came out that was never picked");
      else share = pick_share.pop_front();
    end
    if (rst_n) track_shares();
    if (rst_n && grant_valid && grant_ready) begin
      automatic int unsigned e = int'(grant.xfer_id);
      automatic int unsigned d = xfer[e].domain;
      automatic int unsigned length = xfer[e].graph ? xfer[e].copy_bytes : xfer[e].length;
      automatic int unsigned left = length - xfer[e].granted;
      automatic int unsigned want = (left > MaxChunkBytes) ? MaxChunkBytes : left;
      grants_seen++;
      if (e >= OtEntries || !xfer[e].live) begin
        fail($sformatf("grant for idle entry %0d", e));
      end else if (xfer[e].graph && !xfer[e].buffer_granted) begin
        // The buffer grant names the buffer and its size, moves nothing and counts nothing
        if (grant.bytes != '0 || int'(grant.total) != xfer[e].length || grant.last
            || grant.dst_addr != aln_gaddr_t'(DstBase + 64'(e) * 64'h10000)
            || grant.slot != SlotWidth'(e % 16)) begin
          fail($sformatf("buffer grant entry %0d: %0d bytes last %0b total %0d", e, grant.bytes,
                         grant.last, grant.total));
        end
        xfer[e].buffer_granted = 1'b1;
        buffer_grant_cycle[e] = cycle;
        notices.push_back('{
            due: cycle + notice_delay,
            entry: e,
            bytes: xfer[e].copy_bytes,
            repeated: 1'b0
        });
      end else if (xfer[e].graph && xfer[e].granted >= xfer[e].copy_bytes) begin
        fail($sformatf("graph entry %0d granted past its notice of %0d bytes", e,
                       xfer[e].copy_bytes));
      end else begin
        if (int'(grant.bytes) > want || (int'(grant.bytes) < want && grant.bytes < 256)
            || grant.last != (int'(grant.bytes) == left)
            || int'(grant.total) != length
            || grant.src_addr != aln_gaddr_t'(SrcBase + 64'(e) * 64'h10000 + 64'(xfer[e].granted))
            || grant.dst_addr != aln_gaddr_t'(DstBase + 64'(e) * 64'h10000 + 64'(xfer[e].granted))
            || grant.slot != SlotWidth'(e % 16)) begin
          fail($sformatf("grant entry %0d: %0d bytes last %0b total %0d, expected %0d of %0d at %0d",
                         e, grant.bytes, grant.last, grant.total, want, length, xfer[e].granted));
        end
        if (checking && check_shares && out_bytes[d] != 0 && out_bytes[d] + grant.bytes > share)
        begin
          fail($sformatf("domain %0d granted %0d bytes with %0d out, share %0d when picked", d,
                         grant.bytes, out_bytes[d], share));
        end
        xfer[e].granted += grant.bytes;
        out_bytes[d] += grant.bytes;
        if (out_bytes[d] > peak_out[d]) peak_out[d] = out_bytes[d];
        granted_bytes[d] += grant.bytes;
        arrivals.push_back('{due: cycle + arrival_latency, entry: e, bytes: grant.bytes});
      end
    end
  end

  // Notices of graph receives. Each is sent twice in a row, and the repeat must not list the
  // receive a second time. With late_notice set, each is sent a third time a few cycles later,
  // when the receive is no longer parked, and that copy must be ignored as well.
  int unsigned repeats = 0;
  int unsigned late_repeats = 0;
  bit late_notice = 1'b0;

  always @(posedge clk) begin
    notice_valid <= 1'b0;
    if (rst_n && notices.size() != 0 && notices[0].due <= cycle) begin
      automatic notice_t n = notices.pop_front();
      notice_valid <= 1'b1;
      notice_entry <= aln_ot_idx_t'(n.entry);
      notice_bytes <= XferLenWidth'(n.bytes);
      if (!n.repeated) begin
        notices.push_front('{due: cycle + 1, entry: n.entry, bytes: n.bytes, repeated: 1'b1});
        repeats++;
        if (late_notice) begin
          notices.push_back('{due: cycle + 6, entry: n.entry, bytes: n.bytes, repeated: 1'b1});
          late_repeats++;
        end
      end
    end
  end

  // Arrivals in grant order, one a cycle, then the end of every finished transfer
  always @(posedge clk) begin
    arrival_valid <= 1'b0;
    end_valid     <= 1'b0;
    if (rst_n && arrivals.size() != 0 && arrivals[0].due <= cycle) begin
      automatic arrival_t a = arrivals.pop_front();
      automatic int unsigned length;
      arrival_valid <= 1'b1;
      arrival_entry <= aln_ot_idx_t'(a.entry);
      arrival_bytes <= ChunkLenWidth'(a.bytes);
      xfer[a.entry].arrived += a.bytes;
      out_bytes[xfer[a.entry].domain] -= a.bytes;
      length = xfer[a.entry].graph ? xfer[a.entry].copy_bytes : xfer[a.entry].length;
      if (xfer[a.entry].arrived == length) end_queue.push_back(a.entry);
    end
    if (rst_n && end_queue.size() != 0) begin
      automatic int unsigned e = end_queue.pop_front();
      end_valid <= 1'b1;
      end_entry <= aln_ot_idx_t'(e);
      xfer[e].live = 1'b0;
      xfer[e].ended = 1'b1;
      // The ordering table takes some cycles to hand a finished entry to a new receive
      fork
        begin
          wait_cycles(4);
          free_entries[xfer[e].domain].push_back(e);
        end
      join_none
    end
    grant_ready <= ($urandom_range(99) < ready_percent);
  end

  // Receives: every domain keeps its entries listed while backlog is set, one receive a cycle
  int unsigned next_domain = 0;

  bit graph_domain[TestDomains] = '{0, 0, 0, 0};

  function automatic aln_move_t recv_of(int unsigned e, int unsigned d, int unsigned length,
                                        int unsigned copy_bytes = 0);
    aln_move_t m;
    xfer[e] = '{
        live: 1'b1,
        domain: d,
        length: length,
        granted: 0,
        arrived: 0,
        ended: 1'b0,
        graph: 1'b0,
        buffer_granted: 1'b0,
        copy_bytes: copy_bytes
    };
    m = '0;
    m.kind = MOVE_RECV;
    m.entry = aln_ot_idx_t'(e);
    m.domain = aln_domain_t'(d);
    m.initiator.tile = 7'd3;
    m.initiator.core = 4'(e % 8);
    m.slot = SlotWidth'(e % 16);
    m.src_addr = aln_gaddr_t'(SrcBase + 64'(e) * 64'h10000);
    m.dst_addr = aln_gaddr_t'(DstBase + 64'(e) * 64'h10000);
    m.length = XferLenWidth'(length);
    m.xfer_kind = XFER_ENQ;
    if (copy_bytes != 0) begin
      xfer[e].graph = 1'b1;
      m.xfer_kind = XFER_GRAPH;
    end
    return m;
  endfunction

  int unsigned direct_entry[$];
  int unsigned direct_domain[$];
  int unsigned direct_length[$];
  int unsigned direct_copy[$];

  // A receive that is not taken stays on the port
  int unsigned recv_waits = 0;

  always @(posedge clk) begin
    if (recv_valid && !recv_ready) begin
      recv_waits++;
    end else begin
      recv_valid <= 1'b0;
      drive_recv();
    end
  end

  task automatic drive_recv();
    if (rst_n && direct_entry.size() != 0) begin
      recv_valid <= 1'b1;
      recv <= recv_of(direct_entry.pop_front(), direct_domain.pop_front(),
                      direct_length.pop_front(), direct_copy.pop_front());
    end else if (rst_n && backlog) begin
      for (int unsigned k = 0; k < TestDomains; k++) begin
        automatic int unsigned d = (next_domain + k) % TestDomains;
        if (free_entries[d].size() != 0) begin
          automatic int unsigned length = lengths[d];
          if (length == 0) length = $urandom_range(1, 2100);
          next_domain = d + 1;
          recv_valid <= 1'b1;
          if (graph_domain[d]) begin
            recv <= recv_of(free_entries[d].pop_front(), d, 65536, 8 * $urandom_range(1, 4000));
          end else begin
            recv <= recv_of(free_entries[d].pop_front(), d, length);
          end
          break;
        end
      end
    end
  endtask

  task automatic post(int unsigned d, int unsigned length, int unsigned copy_bytes = 0);
    direct_entry.push_back(free_entries[d].pop_front());
    direct_domain.push_back(d);
    direct_length.push_back(length);
    direct_copy.push_back(copy_bytes);
    @(posedge clk);
  endtask


  function automatic bit any_live();
    for (int unsigned e = 0; e < OtEntries; e++) if (xfer[e].live) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drain();
    longint unsigned start;
    backlog = 1'b0;
    arrival_latency = 1;
    foreach (arrivals[i]) arrivals[i].due = cycle;
    start = cycle;
    while (any_live() && cycle < start + 20000) @(posedge clk);
    wait_cycles(20);
    for (int unsigned e = 0; e < OtEntries; e++) begin
      if (xfer[e].live) fail($sformatf("entry %0d still live: %0d of %0d granted", e,
                                       xfer[e].granted, xfer[e].length));
    end
    for (int unsigned d = 0; d < Domains; d++) begin
      if (u_dut.out_domain_q[d] != '0) begin
        fail($sformatf("domain %0d still counts %0d bytes out", d, u_dut.out_domain_q[d]));
      end
    end
  endtask

  task automatic reset_counts();
    for (int unsigned d = 0; d < TestDomains; d++) begin
      granted_bytes[d] = 0;
      peak_out[d] = 0;
    end
  endtask

  // Long-run shares of the granted bytes against the weights
  task automatic check_weights(string label);
    longint unsigned total;
    int unsigned wsum;
    total = 0;
    wsum  = 0;
    for (int unsigned d = 0; d < TestDomains; d++) begin
      total += granted_bytes[d];
      wsum  += weight_of(d);
    end
    for (int unsigned d = 0; d < TestDomains; d++) begin
      real share, expected, deviation;
      share = real'(granted_bytes[d]) / real'(total);
      expected = real'(weight_of(d)) / real'(wsum);
      deviation = (share - expected) / expected;
      if (deviation < 0.0) deviation = -deviation;
      $display("%s: domain %0d weight %0d got %0d bytes, %0.4f of %0.4f (deviation %0.3f)", label,
               d, weight_of(d), granted_bytes[d], share, expected, deviation);
      if (deviation > 0.05) begin
        fail($sformatf("%s: domain %0d share %0.4f against %0.4f", label, d, share, expected));
      end
    end
  endtask

  // Cases
  task automatic case_shares();
    // No arrivals come back, so every domain fills its share and stops. The domains listed
    // first fill a larger share while alone, so their bytes are returned once and refilled.
    cfg.grant_budget = 16'd8000;
    arrival_latency = 1000000;
    backlog = 1'b1;
    wait_cycles(400);
    checking = 1'b1;
    foreach (arrivals[i]) arrivals[i].due = cycle;
    wait_cycles(600);
    // A domain stops once less than 256 bytes of its share are left, because a chunk shrinks to
    // the space left but not below 256 bytes. The hardware's share may be up to 16 bytes below
    // the exact one.
    for (int unsigned d = 0; d < TestDomains; d++) begin
      $display("shares: domain %0d weight %0d has %0d bytes out, share %0d", d, weight_of(d),
               out_bytes[d], share_of(d));
      if (out_bytes[d] > share_of(d) || share_of(d) - out_bytes[d] >= 256 + 16) begin
        fail($sformatf("domain %0d stopped at %0d bytes out, share %0d", d, out_bytes[d],
                       share_of(d)));
      end
    end
    // A budget whose shares leave more than 256 bytes past the whole chunks
    cfg.grant_budget = 16'd12500;
    foreach (arrivals[i]) arrivals[i].due = cycle;
    wait_cycles(600);
    for (int unsigned d = 0; d < TestDomains; d++) begin
      $display("shares: domain %0d weight %0d has %0d bytes out, share %0d", d, weight_of(d),
               out_bytes[d], share_of(d));
      if (out_bytes[d] > share_of(d) || share_of(d) - out_bytes[d] >= 256 + 16) begin
        fail($sformatf("domain %0d stopped at %0d bytes out, share %0d", d, out_bytes[d],
                       share_of(d)));
      end
    end
    drain();
  endtask

  task automatic case_fit_past_waiting();
    longint unsigned start;
    // Domain 0 alone fills the whole budget of 1,024 bytes. Once domain 1 is active, domain 0 is
    // over its share of 512 and waits, and domain 1 must still be granted at once.
    for (int unsigned d = 0; d < TestDomains; d++) cfg.weight[d] = 4'd1;
    cfg.grant_budget = 16'd1024;
    arrival_latency = 1000000;
    checking = 1'b1;
    post(0, 2048);
    wait_cycles(30);
    if (out_bytes[0] != 1024) fail($sformatf("domain 0 has %0d bytes out, not 1024", out_bytes[0]));
    start = cycle;
    post(1, 128);
    while (out_bytes[1] == 0 && cycle < start + 50) @(posedge clk);
    $display("fit past waiting: domain 1 granted %0d cycles after its receive, domain 0 waits with %0d out",
             cycle - start, out_bytes[0]);
    if (out_bytes[1] != 128) fail("domain 1 was not granted while domain 0 waited");
    wait_cycles(30);
    if (out_bytes[0] != 1024) fail("domain 0 was granted past its share");
    // Arrivals return the budget: domain 0 is granted again once its bytes out fit
    start = cycle;
    foreach (arrivals[i]) arrivals[i].due = cycle;
    while (granted_bytes[0] <= 1024 && cycle < start + 50) @(posedge clk);
    $display("arrival return: domain 0 granted again %0d cycles after its arrivals were sent",
             cycle - start);
    if (granted_bytes[0] <= 1024) fail("the arrivals did not return domain 0's budget");
    drain();
  endtask

  task automatic case_weights();
    longint unsigned start;
    // Grants are the bottleneck and chunk sizes differ between the domains. The link takes a
    // grant in one cycle of four, so that every domain keeps a transfer listed.
    cfg.grant_budget = 16'hffff;
    arrival_latency = 2;
    ready_percent = 25;
    lengths = '{128, 2048, 700, 0};
    backlog = 1'b1;
    wait_cycles(500);
    reset_counts();
    wait_cycles(20000);
    check_weights("weights 1:2:4:8");
    // Weights change at run time, and the new ones hold
    cfg.weight[0] = 4'd2;
    cfg.weight[1] = 4'd1;
    cfg.weight[2] = 4'd8;
    cfg.weight[3] = 4'd4;
    wait_cycles(500);
    reset_counts();
    wait_cycles(20000);
    check_weights("weights 2:1:8:4");
    // A budget change with bytes out: shares apply from then on, nothing is lost
    check_shares = 1'b1;
    ready_percent = 100;
    arrival_latency = 300;
    cfg.grant_budget = 16'd3000;
    wait_cycles(400);
    reset_counts();
    checking = 1'b1;
    start = cycle;
    wait_cycles(5000);
    for (int unsigned d = 0; d < TestDomains; d++) begin
      $display("budget 3000: domain %0d peak %0d bytes out, share %0d", d, peak_out[d],
               share_of(d));
    end
    drain();
  endtask

  task automatic case_rate();
    longint unsigned start, grants;
    // Every cycle can carry a grant when the link takes them
    cfg.grant_budget = 16'hffff;
    arrival_latency = 2;
    ready_percent = 100;
    check_shares = 1'b0;
    lengths = '{2048, 2048, 2048, 2048};
    backlog = 1'b1;
    wait_cycles(300);
    start  = cycle;
    grants = grants_seen;
    wait_cycles(4000);
    $display("rate: %0d grants in %0d cycles, four domains", grants_seen - grants, cycle - start);
    if (real'(grants_seen - grants) < 0.95 * real'(cycle - start)) begin
      fail("fewer than 0.95 grants per cycle under load");
    end
    drain();
    // One domain alone: its chunks go back to back, with a cycle to load the next transfer
    backlog = 1'b1;
    lengths = '{2048, 0, 0, 0};
    for (int unsigned d = 1; d < TestDomains; d++) free_entries[d].delete();
    wait_cycles(300);
    start  = cycle;
    grants = grants_seen;
    wait_cycles(4000);
    $display("rate: %0d grants in %0d cycles, one domain", grants_seen - grants, cycle - start);
    if (real'(grants_seen - grants) < 0.75 * real'(cycle - start)) begin
      fail("fewer than 0.75 grants per cycle for one domain");
    end
    drain();
  endtask

  task automatic case_graph();
    longint unsigned start;
    int unsigned graph_entry;
    // Domain 0 sends a graph copy of 20,004 bytes and nothing arrives yet, so its chunks fill the
    // whole budget while it is alone.
    for (int unsigned d = 0; d < TestDomains; d++) cfg.weight[d] = 4'd1;
    cfg.grant_budget = 16'd4096;
    arrival_latency = 1000000;
    checking = 1'b1;
    graph_entry = free_entries[0][0];
    post(0, 65536, 20004);
    start = cycle;
    while (!xfer[graph_entry].buffer_granted && cycle < start + 50) @(posedge clk);
    if (!xfer[graph_entry].buffer_granted) fail("no buffer grant for the graph receive");
    wait_cycles(5);
    if (u_dut.out_domain_q[0] != '0) begin
      fail($sformatf("the buffer grant counts %0d bytes out", u_dut.out_domain_q[0]));
    end
    while (xfer[graph_entry].granted == 0 && cycle < start + 200) @(posedge clk);
    $display("graph: buffer granted %0d cycles after the receive, first chunk %0d cycles after the notice",
             buffer_grant_cycle[graph_entry] - start,
             cycle - buffer_grant_cycle[graph_entry] - notice_delay);
    wait_cycles(40);
    $display("graph: domain 0 alone has %0d bytes out, share %0d", out_bytes[0], share_of(0));
    if (out_bytes[0] != 4096) fail($sformatf("graph copy has %0d bytes out, not 4096", out_bytes[0]));
    // A payload of domain 1 is granted at once while the copy's next chunk waits for its share
    start = cycle;
    post(1, 2048);
    while (out_bytes[1] < 2048 && cycle < start + 60) @(posedge clk);
    $display("graph: domain 1 granted 2048 bytes in %0d cycles, the copy waits with %0d out",
             cycle - start, out_bytes[0]);
    if (out_bytes[1] != 2048) fail("domain 1 was not granted while the graph copy waited");
    if (out_bytes[0] != 4096) fail("the graph copy was granted past its share");
    // Arrivals return the bytes and the copy is granted to its end
    arrival_latency = 3;
    foreach (arrivals[i]) arrivals[i].due = cycle;
    start = cycle;
    while (xfer[graph_entry].live && cycle < start + 5000) @(posedge clk);
    if (xfer[graph_entry].live) fail("the graph copy did not finish");
    $display("graph: %0d chunk grants, %0d repeated notices ignored", (20004 + 511) / 512, repeats);
    drain();
    // Graph receives of random length in two domains beside payloads, with the shares checked
    // once the new weights have reached the shares
    checking = 1'b0;
    cfg.weight[0] = 4'd1;
    cfg.weight[1] = 4'd2;
    cfg.weight[2] = 4'd4;
    cfg.weight[3] = 4'd8;
    graph_domain = '{1, 0, 1, 0};
    lengths = '{0, 2048, 0, 128};
    arrival_latency = 40;
    notice_delay = 25;
    ready_percent = 70;
    backlog = 1'b1;
    reset_counts();
    wait_cycles(10);
    checking = 1'b1;
    wait_cycles(30000);
    for (int unsigned d = 0; d < TestDomains; d++) begin
      $display("graph mix: domain %0d granted %0d bytes, peak %0d out", d, granted_bytes[d],
               peak_out[d]);
    end
    $display("graph mix: %0d receives held for a notice's cycle", recv_waits);
    if (recv_waits == 0) fail("no receive met a notice in the same cycle");
    drain();
  endtask

  // A graph copy whose notice comes after another domain filled the whole budget, then weight
  // changes while its chunks are out
  task automatic case_graph_late();
    longint unsigned start;
    int unsigned graph_entry, granted_before;
    for (int unsigned d = 0; d < TestDomains; d++) cfg.weight[d] = 4'd1;
    cfg.grant_budget = 16'd4096;
    arrival_latency = 1000000;
    checking = 1'b1;
    post(1, 65536);
    start = cycle;
    while (out_bytes[1] < 4096 && cycle < start + 100) @(posedge clk);
    if (out_bytes[1] != 4096) fail($sformatf("domain 1 alone has %0d bytes out", out_bytes[1]));

    // The copy's chunks fill its own share at once, and domain 1 gets nothing more
    graph_entry = free_entries[0][0];
    post(0, 65536, 20004);
    start = cycle;
    while (xfer[graph_entry].granted < 2048 && cycle < start + 200) @(posedge clk);
    wait_cycles(20);
    $display("graph late: copy granted %0d bytes %0d cycles after the receive, domain 1 has %0d out",
             xfer[graph_entry].granted, cycle - start, out_bytes[1]);
    if (out_bytes[0] != 2048) fail($sformatf("the late copy has %0d bytes out, not 2048",
                                             out_bytes[0]));
    if (out_bytes[1] != 4096) fail("domain 1 was granted past its share");

    // A larger weight lets the copy fill its new share of 3,072 bytes
    cfg.weight[0] = 4'd3;
    wait_cycles(40);
    if (out_bytes[0] != 3072) fail($sformatf("after weight 3 the copy has %0d bytes out",
                                             out_bytes[0]));
    if (u_dut.out_domain_q[0] != 3072) fail("the scheduler's count of the copy is off");

    // A smaller one grants nothing until arrivals bring it back within its share
    cfg.weight[0] = 4'd1;
    cfg.weight[1] = 4'd3;
    granted_before = xfer[graph_entry].granted;
    wait_cycles(60);
    if (xfer[graph_entry].granted != granted_before) fail("the copy was granted past its new share");
    if (u_dut.out_domain_q[0] != 3072 || u_dut.out_domain_q[1] != 4096) begin
      fail($sformatf("a weight change moved the counts to %0d and %0d", u_dut.out_domain_q[0],
                     u_dut.out_domain_q[1]));
    end
    $display("graph late: after weights 1:3 the copy keeps %0d bytes out and waits",
             u_dut.out_domain_q[0]);

    arrival_latency = 3;
    foreach (arrivals[i]) arrivals[i].due = cycle;
    start = cycle;
    while (xfer[graph_entry].live && cycle < start + 5000) @(posedge clk);
    if (xfer[graph_entry].live) fail("the late graph copy did not finish");
    drain();
  endtask

  initial begin
    string test_case;
    cfg = '0;
    recv_valid = 1'b0;
    recv = '0;
    grant_ready = 1'b0;
    notice_valid = 1'b0;
    cfg.weight[0] = 4'd1;
    cfg.weight[1] = 4'd2;
    cfg.weight[2] = 4'd4;
    cfg.weight[3] = 4'd8;
    for (int unsigned d = 0; d < TestDomains; d++) begin
      for (int unsigned k = 0; k < PerDomain; k++) free_entries[d].push_back(d * PerDomain + k);
      out_bytes[d] = 0;
    end
    if (!$value$plusargs("case=%s", test_case)) test_case = "shares";
    late_notice = $test$plusargs("late_notice");
    wait_cycles(3);
    #1 rst_n = 1'b1;
    wait_cycles(5);
    case (test_case)
      "shares": case_shares();
      "fit": case_fit_past_waiting();
      "weights": case_weights();
      "rate": case_rate();
      "graph": case_graph();
      "graph_late": case_graph_late();
      default: fail($sformatf("unknown case %s", test_case));
    endcase
    if (late_notice) begin
      $display("%0d late notices sent", late_repeats);
      if (late_repeats == 0) fail("no late notice was sent");
    end
    if (fails == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", fails);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
