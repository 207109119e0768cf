// Top-level tests of the retry order of parked enqueues around a DEQ's second phase
package aln_retry_order_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_review_tests_pkg::*;
  import aln_closure_queue_tests_pkg::*;

  localparam int unsigned Home = 1;
  localparam int unsigned ElementBytes = 64;
  localparam int unsigned EnqBytes = 16;
  localparam int DeqLengths[3] = '{64, 4, 0};
  localparam int unsigned RetryWaitBound = 4;
  localparam int unsigned ParkGap = 300;
  localparam int unsigned InvalidateGap = 600;
  localparam int unsigned DoneLimit = 20000;
  localparam int Latencies[5] = '{8, 16, 24, 36, 52};

  function automatic string outcome(aln_cmd_rec rec, longint unsigned since);
    if (!rec.done) return "still open";
    return $sformatf("%s r0 %h at +%0d", rec.status.name(), rec.result0[47:0],
                     longint'(rec.complete_time) - longint'(since));
  endfunction

  // A full queue whose embedded pool of two is empty: one node on a list of capacity 1, or one
  // element on a payload ring of one slot
  task automatic full_queue(bit ring, string label, output aln_gaddr_t handle,
                            output aln_gaddr_t element);
    aln_cmd_rec rec;
    aln_cmd_rec pops[$];
    if (ring) begin
      aln_gaddr_t source;
      handle = make_ring(Home, 0, 1'b1, ElementBytes, 2, RetryWaitBound);
      source = alloc(Home, LineBytes);
      poke_random(source, ElementBytes);
      rec = cmd(Home, 0, OP_ENQ, handle, 64'(source), '0, '0, ElementBytes);
      run_sync(rec);
      element = rec.result0[47:0];
    end else begin
      handle = make_list(Home, 1'b1, ElementBytes, 2, 1, RetryWaitBound);
      element = make_node(Home);
      pops.push_back(cmd(Home, 0, OP_POOL_POP, handle));
      run_sync(pops[$]);
      rec = cmd(Home, 0, OP_ENQ_PTR, handle, 64'(element));
      run_sync(rec);
    end
    check_status(rec, ST_OK, {label, " setup, the element"});
    pops.push_back(cmd(Home, 0, OP_POOL_POP, handle));
    run_sync(pops[$]);
    foreach (pops[i]) check_status(pops[i], ST_OK, {label, " setup, POOL_POP"});
  endtask

  // Two enqueues park on the full queue 300 cycles apart, a DEQ frees the slot 300 cycles later
  // and returns the element to the pool in its second phase, and an invalidate follows
  task automatic retry_case(bit ring, bit remote, int latency, int deq_bytes);
    string label;
    int initiator;
    aln_gaddr_t handle;
    aln_gaddr_t element;
    aln_gaddr_t destination;
    aln_cmd_rec enq[2];
    aln_cmd_rec deq;
    aln_cmd_rec invalidate;
    bit younger_open;
    label = $sformatf("%s, %s, %0d-cycle memory, %0d-byte DEQ", ring ? "ring" : "list",
                      remote ? "remote" : "local", latency, deq_bytes);
    initiator = remote ? 0 : Home;
    g_mem_fixed_latency = latency;
    full_queue(ring, label, handle, element);

    // A, then B
    for (int k = 0; k < 2; k++) begin
      aln_gaddr_t source;
      source = alloc(initiator, LineBytes);
      poke_random(source, EnqBytes);
      enq[k] = cmd(initiator, 1 + k, OP_ENQ, handle, 64'(source), '0, '0, EnqBytes, ParkBudget);
      launch_async(enq[k]);
      cycles(ParkGap);
      note_case($sformatf("%s, ENQ %s parks", label, k == 0 ? "A" : "B"), !enq[k].done,
                enq[k].done ? $sformatf("completed %s at once", enq[k].status.name())
                            : "waiting");
    end

    // DEQ, then the invalidate
    destination = alloc(initiator, LineBytes);
    deq = cmd(initiator, 3, OP_DEQ, handle, 64'(destination), '0, '0, deq_bytes);
    launch_async(deq);
    cycles(InvalidateGap);
    younger_open = !enq[1].done;

    invalidate = cmd(Home, 4, OP_DESC_INVALIDATE, handle);
    run_sync(invalidate);
    foreach (enq[k]) wait_until_done(enq[k], DoneLimit);
    wait_until_done(deq, DoneLimit);

    // Outcome
    $display("%s: DEQ %s, A %s, B %s, invalidate %s", label, outcome(deq, deq.launch_time),
             outcome(enq[0], deq.launch_time), outcome(enq[1], deq.launch_time),
             outcome(invalidate, deq.launch_time));
    check_status(deq, ST_OK, {label, ", DEQ"});
    check_value({label, ", DEQ"}, "result 0", 64'(deq.result0[47:0]), 64'(element));
    check_value({label, ", DEQ"}, "result 1", 64'(deq.result1[39:0]),
                ring ? 64'(deq_bytes < ElementBytes ? deq_bytes : ElementBytes) : 64'd0);
    check_status(enq[0], ST_OK, {label, ", older ENQ A"});
    check_value({label, ", older ENQ A"}, "result 0", 64'(enq[0].result0[47:0]), 64'(element));
    note_case({label, ", younger ENQ B before the invalidate"}, younger_open,
              younger_open ? "waiting"
                           : $sformatf("completed %s with result 0 %h", enq[1].status.name(),
                                       enq[1].result0[47:0]));
    check_status(enq[1], ST_CANCELLED, {label, ", younger ENQ B"});
    check_status(invalidate, ST_OK, {label, ", DESC_INVALIDATE"});
    g_mem_fixed_latency = 0;
    cycles(200);
  endtask

  // A node on a list moves no bytes whatever the DEQ's length, so the list runs the 64-byte DEQ
  // alone
  task automatic test_retry_order(bit ring, string name);
    failures.delete();
    for (int remote = 0; remote < 2; remote++) begin
      foreach (Latencies[i]) begin
        foreach (DeqLengths[j]) begin
          if (ring || DeqLengths[j] == ElementBytes) begin
            retry_case(ring, remote[0], Latencies[i], DeqLengths[j]);
          end
        end
      end
    end
    check_end(name);
    report_cases(name);
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_retry_order_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"retry_order_second", "retry_order_ring"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "retry_order_second": test_retry_order(1'b0, name);
        "retry_order_ring": test_retry_order(1'b1, name);
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_retry_order_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
