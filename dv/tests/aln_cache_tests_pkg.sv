// Top-level tests of the descriptor cache's miss handling under load
package aln_cache_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;

  // Lines 4,096 lines apart share a set in every build
  localparam longint unsigned SetStride = 64'h4_0000;
  localparam longint unsigned SetBase = 64'h0_4000_0000;

  // Pointer ring whose handle sits at a chosen address, one element already published
  task automatic make_ring_at(int tile, longint unsigned offset, logic [63:0] element,
                              output aln_gaddr_t ring);
    next_free[tile] = offset;
    ring = make_ring(tile, 2, 1'b0, 8, 0);
    run_sync(cmd(tile, 0, OP_ENQ_PTR, ring, element));
  endtask

  // Every way of one set is pinned by a DEQ_PTR whose slot read is slow when a miss on a fifth
  // handle of the set arrives, and each of the four handles then gets one more command. The
  // miss must still be served once the slow reads return.
  task automatic test_desc_hold_pinned();
    localparam int Home = 1;
    localparam int Ways = DcWays;
    localparam int SlowLatency = 1500;
    aln_gaddr_t rings[Ways + 1];
    aln_cmd_rec first[$];
    aln_cmd_rec later[$];
    aln_cmd_rec miss;

    // The fifth ring is filled and dropped first, so that the other four take the whole set
    make_ring_at(Home, SetBase + longint'(Ways) * SetStride, 64'h100 + 64'(Ways), rings[Ways]);
    run_sync(cmd(Home, 0, OP_DESC_INVALIDATE, rings[Ways]));
    for (int k = 0; k < Ways; k++) begin
      make_ring_at(Home, SetBase + longint'(k) * SetStride, 64'h100 + 64'(k), rings[k]);
    end
    for (int k = 1; k <= Ways; k++) begin
      if (dc_set_of(rings[k]) != dc_set_of(rings[0])) begin
        tb_error($sformatf("desc_hold_pinned: ring %h is not in the set of %h", rings[k],
                           rings[0]));
      end
    end

    // Slow slot reads pin the four lines. A completion entry's interrupt follows the entry's
    // write response, which the slow memory holds back too, so the check waits longer.
    for (int t = 0; t < g_num_tiles; t++) drivers[t].coal_timeout = 2 * SlowLatency;
    g_mem_fixed_latency = SlowLatency;
    for (int k = 0; k < Ways; k++) begin
      first.push_back(cmd(Home, k, OP_DEQ_PTR, rings[k]));
      launch_async(first[k]);
    end
    cycles(200);
    miss = cmd(Home, Ways, OP_ENQ_PTR, rings[Ways], 64'h200);
    launch_async(miss);
    cycles(200);
    for (int k = 0; k < Ways; k++) begin
      later.push_back(cmd(Home, k, OP_ENQ_PTR, rings[k], 64'h300 + 64'(k)));
      launch_async(later[k]);
    end

    wait_all_done(20000);
    foreach (first[k]) expect_status(first[k], ST_OK, "desc_hold_pinned first DEQ_PTR");
    foreach (later[k]) expect_status(later[k], ST_OK, "desc_hold_pinned later ENQ_PTR");
    expect_status(miss, ST_OK, "desc_hold_pinned ENQ_PTR of the missing ring");
    g_mem_fixed_latency = 0;
    cycles(2 * SlowLatency);
    for (int t = 0; t < g_num_tiles; t++) drivers[t].coal_timeout = 64;
    check_end("desc_hold_pinned");
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_cache_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"desc_hold_pinned"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "desc_hold_pinned": test_desc_hold_pinned();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_cache_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
