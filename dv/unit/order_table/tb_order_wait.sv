// Directed cases of the wait engine alone, chosen by +CASE=w1 to w7
module tb_order_wait;
  import aln_pkg::*;

  localparam int unsigned Entries = OtEntries;
  localparam int unsigned Sources = 5;
  localparam int unsigned ParkLimit = Entries - Domains - 1;
  localparam int unsigned ReserveDepth = Entries;
  localparam int unsigned ReserveHold = 2048;
  localparam int unsigned Watchdog = 400000;
  localparam aln_gaddr_t Handle = 48'h0123_4560_1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Table model: one handle, one list, entries in allocation order
  typedef enum int {
    EntFree,
    EntRun,
    EntParkReq,
    EntParked
  } ent_state_e;

  ent_state_e state[Entries];
  int age[Entries];
  aln_domain_t domain[Entries];
  aln_core_id_t src[Entries];
  int next_age = 0;

  logic [Domains-1:0][QuotaWidth-1:0] quota;
  aln_gaddr_t [Entries-1:0] handle;
  aln_domain_t [Entries-1:0] domain_vec;
  aln_core_id_t [Entries-1:0] src_vec;
  logic [Entries-1:0][Entries-1:0] same, older_col;
  logic [Entries-1:0] parked, park_req, woken, alloc, cancel;
  aln_wait_e [Entries-1:0] list;
  logic [Entries-1:0][7:0] bound;
  logic [Sources-1:0] done_valid, recheck;
  aln_done_t [Sources-1:0] done;

  logic park_commit, park_accept, park_cancel;
  aln_ot_idx_t park_idx;
  logic engine_valid, engine_wake;
  aln_ot_idx_t engine_idx;
  aln_status_e engine_status;
  logic [Entries-1:0] wake_flag;
  logic [WaitBudgetWidth-1:0] budget;

  aln_order_wait #(
      .Entries(Entries),
      .Sources(Sources)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .handle_i       (handle),
      .domain_i       (domain_vec),
      .src_i          (src_vec),
      .quota_i        (quota),
      .same_i         (same),
      .older_col_i    (older_col),
      .parked_i       (parked),
      .park_req_i     (park_req),
      .woken_i        (woken),
      .alloc_i        (alloc),
      .alloc_budget_i (budget),
      .list_i         (list),
      .bound_i        (bound),
      .done_valid_i   (done_valid),
      .done_i         (done),
      .recheck_i      (recheck),
      .cancel_i       (cancel),
      .park_commit_o  (park_commit),
      .park_accept_o  (park_accept),
      .park_cancel_o  (park_cancel),
      .park_idx_o     (park_idx),
      .engine_valid_o (engine_valid),
      .engine_idx_o   (engine_idx),
      .engine_wake_o  (engine_wake),
      .engine_status_o(engine_status),
      .wake_flag_o    (wake_flag)
  );

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      handle[i]     = Handle;
      domain_vec[i] = domain[i];
      src_vec[i]    = src[i];
      list[i]       = WAIT_DEQ;
      bound[i]      = 8'd255;
      parked[i]     = (state[i] == EntParked);
      park_req[i]   = (state[i] == EntParkReq);
      woken[i]      = 1'b0;
      for (int j = 0; j < Entries; j++) begin
        same[i][j] = (state[i] != EntFree) && (state[j] != EntFree);
        older_col[i][j] = same[i][j] && (age[j] < age[i]);
      end
    end
  end

  assign recheck = '0;

  // Outcomes of the park decisions and of the engine, applied at the clock edge
  int errors = 0;
  int cycle = 0;
  bit decided[Entries];
  bit accepted[Entries];
  bit left_woken[Entries];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (park_commit) begin
        decided[park_idx] <= 1'b1;
        accepted[park_idx] <= park_accept;
        state[park_idx] <= park_accept ? EntParked : EntFree;
      end
      if (engine_valid) begin
        state[engine_idx] <= EntFree;
        left_woken[engine_idx] <= engine_wake;
      end
    end
  end

  function automatic aln_core_id_t core(int number);
    aln_core_id_t id;
    id.tile = aln_tile_t'(1 + number / 8);
    id.core = CoreIdxWidth'(number % 8);
    return id;
  endfunction

  function automatic int free_entry();
    for (int i = 0; i < Entries; i++) if (state[i] == EntFree && !alloc[i]) return i;
    return -1;
  endfunction

  // A first wait of a new operation from a source: allocate, ask to park, wait for the decision
  task automatic first_wait_start(int number, aln_domain_t dom, output int entry);
    entry = free_entry();
    if (entry < 0) $fatal(1, "no free table entry");
    @(negedge clk);
    alloc = '0;
    alloc[entry] = 1'b1;
    state[entry] = EntRun;
    age[entry] = next_age++;
    domain[entry] = dom;
    src[entry] = core(number);
    decided[entry] = 1'b0;
    @(negedge clk);
    alloc = '0;
    state[entry] = EntParkReq;
  endtask

  task automatic first_wait_end(int entry, output bit ok);
    while (!decided[entry]) @(negedge clk);
    ok = accepted[entry];
  endtask

  task automatic first_wait(int number, aln_domain_t dom, output bit ok, output int entry);
    first_wait_start(number, dom, entry);
    first_wait_end(entry, ok);
  endtask

  task automatic expect_wait(string what, int number, aln_domain_t dom, bit want,
                             output int entry);
    bit ok;
    first_wait(number, dom, ok, entry);
    if (ok != want) begin
      $error("%s: source %0d of domain %0d %s, expected %s", what, number, dom,
             ok ? "waits" : "is refused", want ? "to wait" : "a refusal");
      errors++;
    end
  endtask

  // A waiter leaves, as by a wake or a cancel
  task automatic leave(int entry);
    @(negedge clk);
    cancel = '0;
    cancel[entry] = 1'b1;
    @(negedge clk);
    cancel = '0;
    while (state[entry] != EntFree) @(negedge clk);
  endtask

  // Waiters of the given domains until the home's limit is reached
  int waiter[$];

  task automatic fill(int count, aln_domain_t dom, int first_number);
    int entry;
    for (int k = 0; k < count; k++) begin
      expect_wait("fill", first_number + k, dom, 1'b1, entry);
      waiter.push_back(entry);
    end
  endtask

  function automatic int waiter_of(aln_domain_t dom);
    foreach (waiter[k]) begin
      if (domain[waiter[k]] == dom) begin
        int entry;
        entry = waiter[k];
        waiter.delete(k);
        return entry;
      end
    end
    return -1;
  endfunction

  // W1: a refused source whose domain is held by its own quota holds no place against another
  // domain. Domain 1 has quota 4 and three waiters (Q - 1), domain 0 has no quota and the rest.
  // Once domain 1 is down to Q - 2 waiters, A holds a place again.
  task automatic case_w1();
    int entry, a;
    quota = '0;
    quota[1] = QuotaWidth'(4);
    fill(3, 1, 0);
    fill(ParkLimit - 3, 0, 10);
    expect_wait("W1 A at the limit", 100, 1, 1'b0, a);
    leave(waiter_of(0));
    repeat (4) @(negedge clk);
    expect_wait("W1 domain 0 beside quota-held A", 101, 0, 1'b1, entry);
    expect_wait("W1 A held by its quota", 100, 1, 1'b0, a);
    // With Q - 2 of its domain waiting, A holds the next free place again
    leave(waiter_of(1));
    repeat (4) @(negedge clk);
    expect_wait("W1 domain 0 while A holds", 102, 0, 1'b0, entry);
    expect_wait("W1 A at Q - 2 waiting", 100, 1, 1'b1, a);
  endtask

  // W2: refusals by the domain's own quota are not served in order. A and then B of domain 1 are
  // refused by the quota, a waiter of domain 1 leaves, and B retries first and waits.
  task automatic case_w2();
    int entry, b;
    quota = '0;
    quota[1] = QuotaWidth'(4);
    fill(3, 1, 0);
    fill(4, 0, 10);
    expect_wait("W2 A at its quota", 100, 1, 1'b0, entry);
    expect_wait("W2 B at its quota", 101, 1, 1'b0, entry);
    leave(waiter_of(1));
    repeat (4) @(negedge clk);
    expect_wait("W2 B first", 101, 1, 1'b1, b);
    expect_wait("W2 A after B", 100, 1, 1'b0, entry);
  endtask

  // W3: a full record of sources that never retry. Once the waiters have left, every recorded
  // source stops holding after ReserveHold cycles with a free place, all at once.
  task automatic case_w3();
    int entry;
    int start;
    quota = '0;
    fill(ParkLimit, 0, 0);
    for (int k = 0; k < ReserveDepth; k++) begin
      expect_wait("W3 record", 200 + k, 0, 1'b0, entry);
    end
    start = cycle;
    while (waiter.size() != 0) leave(waiter.pop_front());
    expect_wait("W3 new source while held", 400, 0, 1'b0, entry);
    while (cycle - start < ReserveHold - 60) @(negedge clk);
    expect_wait("W3 new source before the hold ends", 402, 0, 1'b0, entry);
    while (cycle - start < ReserveHold + 20) @(negedge clk);
    expect_wait("W3 new source after the hold", 401, 0, 1'b1, entry);
    if (cycle - start > ReserveHold + 80) begin
      $error("W3: the first wait after the hold took until %0d cycles", cycle - start);
      errors++;
    end
  endtask

  // W4: A, B, C and D are recorded, B and C wait while free places outnumber the records, a new
  // source E takes one more, then A waits with two places free, and D's first wait follows at once.
  task automatic case_w4();
    int entry, d;
    bit ok;
    quota = '0;
    fill(ParkLimit, 0, 0);
    expect_wait("W4 A", 100, 0, 1'b0, entry);
    expect_wait("W4 B", 101, 0, 1'b0, entry);
    expect_wait("W4 C", 102, 0, 1'b0, entry);
    expect_wait("W4 D", 103, 0, 1'b0, entry);
    for (int k = 0; k < 5; k++) leave(waiter.pop_front());
    expect_wait("W4 B outnumbered", 101, 0, 1'b1, entry);
    expect_wait("W4 C outnumbered", 102, 0, 1'b1, entry);
    expect_wait("W4 E outnumbered", 104, 0, 1'b1, entry);
    first_wait_start(100, 0, entry);
    first_wait_start(103, 0, d);
    first_wait_end(entry, ok);
    if (!ok) begin
      $error("W4: A refused although it is the oldest recorded source");
      errors++;
    end
    first_wait_end(d, ok);
    if (!ok) begin
      $error("W4: D refused right after A, although it is now the oldest recorded source");
      errors++;
    end
  endtask

  // W5: a full record of sources whose domain is held by its own quota holds no place. Domain 1
  // has quota 4 and three waiters, every record is of domain 1, and once the waiters of domain 0
  // have left, as many new sources of domain 0 wait as there are free places.
  task automatic case_w5();
    int entry;
    int places;
    quota = '0;
    quota[1] = QuotaWidth'(4);
    fill(3, 1, 0);
    fill(ParkLimit - 3, 0, 10);
    for (int k = 0; k < ReserveDepth; k++) begin
      expect_wait("W5 record", 200 + k, 1, 1'b0, entry);
    end
    places = 0;
    while (waiter.size() != 3) begin
      leave(waiter_of(0));
      places++;
    end
    repeat (4) @(negedge clk);
    for (int k = 0; k < places; k++) begin
      expect_wait("W5 domain 0 beside quota-held records", 500 + k, 0, 1'b1, entry);
    end
  endtask

  // W6: a recorded source behind an older record that its quota holds. A of domain 1 (quota 4,
  // three waiters) and then B of domain 0 are refused at the limit and recorded in that order. A
  // waiter of domain 0 leaves, and B, the oldest record that holds a place, waits at once.
  task automatic case_w6();
    int entry, b;
    quota = '0;
    quota[1] = QuotaWidth'(4);
    fill(3, 1, 0);
    fill(ParkLimit - 3, 0, 10);
    expect_wait("W6 A at the limit", 100, 1, 1'b0, entry);
    expect_wait("W6 B at the limit", 101, 0, 1'b0, entry);
    leave(waiter_of(0));
    repeat (4) @(negedge clk);
    expect_wait("W6 B behind quota-held A", 101, 0, 1'b1, b);
    expect_wait("W6 A still held by its quota", 100, 1, 1'b0, entry);
  endtask

  // W7: a head that times out hands on only a wake that reaches it as it leaves. A first head
  // with a short budget times out with no wake, and the waiter behind it stays parked. A second
  // one times out in the cycle a producer's wake reaches it, and the waiter behind it is woken. A
  // third leaves woken while a second wake reaches it, which stays with it.
  task automatic wait_gone(string what, int entry, int limit);
    for (int k = 0; k < limit && state[entry] != EntFree; k++) @(negedge clk);
    if (state[entry] != EntFree) begin
      $error("W7: %s still waits after %0d cycles", what, limit);
      errors++;
    end
  endtask

  task automatic case_w7();
    int first, second, third, fourth, producer;
    bit ok;
    quota  = '0;
    budget = WaitBudgetWidth'(2);
    first_wait(0, 0, ok, first);
    budget = '1;
    first_wait(1, 0, ok, second);
    wait_gone("the short head", first, 200);
    if (left_woken[first]) begin
      $error("W7: the short head left woken, expected a timeout");
      errors++;
    end
    repeat (60) @(negedge clk);
    if (state[second] != EntParked) begin
      $error("W7: the waiter behind a head that timed out without a wake was %s",
             left_woken[second] ? "woken" : "removed");
      errors++;
    end
    leave(second);

    // The producer is a running entry of the handle
    producer = free_entry();
    @(negedge clk);
    alloc[producer] = 1'b1;
    state[producer] = EntRun;
    age[producer]   = next_age++;
    @(negedge clk);
    alloc  = '0;
    budget = WaitBudgetWidth'(2);
    first_wait(2, 0, ok, third);
    budget = '1;
    first_wait(3, 0, ok, fourth);
    for (int k = 0; k < 200 && !(engine_valid && engine_idx == aln_ot_idx_t'(third)); k++) begin
      @(negedge clk);
    end
    if (!engine_valid || engine_idx != aln_ot_idx_t'(third) || engine_wake) begin
      $error("W7: the second short head did not time out");
      errors++;
    end
    done_valid[1] = 1'b1;
    done[1].entry = aln_ot_idx_t'(producer);
    done[1].wake  = 5'd1 << WAIT_DEQ;
    @(negedge clk);
    done_valid = '0;
    done = '0;
    wait_gone("the waiter behind a head that timed out as a wake reached it", fourth, 20);
    if (!left_woken[fourth]) begin
      $error("W7: the waiter behind the second short head left without the wake");
      errors++;
    end

    // A second wake that reaches a head as it leaves woken stays with it
    budget = '1;
    first_wait(4, 0, ok, first);
    first_wait(5, 0, ok, second);
    done_valid[1] = 1'b1;
    done[1].entry = aln_ot_idx_t'(producer);
    done[1].wake = 5'd1 << WAIT_DEQ;
    @(negedge clk);
    done_valid = '0;
    for (int k = 0; k < 20 && !(engine_valid && engine_idx == aln_ot_idx_t'(first)); k++) begin
      @(negedge clk);
    end
    done_valid[1] = 1'b1;
    @(negedge clk);
    done_valid = '0;
    done = '0;
    repeat (40) @(negedge clk);
    if (state[first] != EntFree || !left_woken[first]) begin
      $error("W7: the head with a wake did not leave woken");
      errors++;
    end
    if (state[second] != EntParked) begin
      $error("W7: a second wake on a head that left woken went on to the waiter behind it");
      errors++;
    end
    leave(second);
    state[producer] = EntFree;
  endtask

  initial begin
    string name;
    for (int i = 0; i < Entries; i++) begin
      state[i] = EntFree;
      age[i] = 0;
      domain[i] = '0;
      src[i] = '0;
    end
    alloc = '0;
    cancel = '0;
    quota = '0;
    budget = '1;
    done_valid = '0;
    done = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (!$value$plusargs("CASE=%s", name)) name = "w1";
    case (name)
      "w1": case_w1();
      "w2": case_w2();
      "w3": case_w3();
      "w4": case_w4();
      "w5": case_w5();
      "w6": case_w6();
      "w7": case_w7();
      default: $fatal(1, "unknown case %s", name);
    endcase
    repeat (10) @(negedge clk);
    $display("case %s: %0d errors", name, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
