// Directed cases for the order of completions behind a failing write, with the completion tracker
//
// The testbench plays the ordering table for one handle at a time: it keeps the line, dispatches
// an operation when the token is free and hands tracked dones to the real tracker. Memory answers
// reads at once and the next write to a marked word late, with SLVERR when so marked, so a read of
// a woken operation returns before the write that woke it has answered.
module tb_queue_fence;
  import aln_pkg::*;

  localparam aln_tile_t HomeTile = 7'd1;
  localparam longint unsigned Watchdog = 20000;
  localparam int unsigned SlowCycles = 60;
  localparam int unsigned FastCycles = 4;

  logic clk_i = 1'b0;
  logic rst_ni;
  always #1 clk_i = ~clk_i;

  // Queue manager
  logic exec_valid;
  aln_exec_t exec;
  logic exec_ready;
  logic done_valid;
  aln_done_t done;
  logic track_room;
  aln_fence_t fence_state;
  aln_outcome_t fence_outcome;
  logic qm_req_valid;
  aln_mem_req_t qm_req;
  logic qm_req_ready;
  logic mem_wdata_valid;
  aln_mem_wdata_t mem_wdata;
  logic qm_rsp_valid;
  aln_mem_rsp_t qm_rsp;
  logic qm_rsp_ready;
  logic err_valid;
  aln_err_t err;
  aln_cfg_t cfg;

  // Tracker
  logic take_valid;
  aln_result_t take_result;
  logic mem_req_valid;
  aln_mem_req_t mem_req;
  logic mem_req_ready;
  logic mem_rsp_valid = 1'b0;
  aln_mem_rsp_t mem_rsp;
  logic mem_rsp_ready;
  logic track_ready;
  aln_result_t track_result;
  logic fault_valid;
  aln_gaddr_t fault_handle;
  logic track_err_valid;
  aln_err_t track_err;

  aln_queue_mgr dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .exec_valid_i     (exec_valid),
      .exec_i           (exec),
      .exec_ready_o     (exec_ready),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .track_room_i     (track_room),
      .fence_i          (fence_outcome),
      .fence_o          (fence_state),
      .move_valid_o     (),
      .move_o           (),
      .move_ready_i     (1'b1),
      .maint_valid_o    (),
      .maint_o          (),
      .maint_ready_i    (1'b1),
      .maint_done_i     (1'b0),
      .wm_valid_o       (),
      .wm_core_o        (),
      .wm_handle_o      (),
      .mem_req_valid_o  (qm_req_valid),
      .mem_req_o        (qm_req),
      .mem_req_ready_i  (qm_req_ready),
      .mem_wdata_valid_o(mem_wdata_valid),
      .mem_wdata_o      (mem_wdata),
      .mem_wdata_ready_i(1'b1),
      .mem_rsp_valid_i  (qm_rsp_valid),
      .mem_rsp_i        (qm_rsp),
      .mem_rsp_ready_o  (qm_rsp_ready),
      .err_valid_o      (err_valid),
      .err_o            (err)
  );

  aln_order_track u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_valid_i  (take_valid),
      .take_result_i (take_result),
      .take_domain_i ('0),
      .take_handle_i (exec.op.cmd.handle),
      .room_o        (track_room),
      .req_valid_i   (qm_req_valid),
      .req_i         (qm_req),
      .req_ready_o   (qm_req_ready),
      .req_valid_o   (mem_req_valid),
      .req_o         (mem_req),
      .req_ready_i   (mem_req_ready),
      .rsp_valid_i   (mem_rsp_valid),
      .rsp_i         (mem_rsp),
      .rsp_ready_o   (mem_rsp_ready),
      .rsp_valid_o   (qm_rsp_valid),
      .rsp_o         (qm_rsp),
      .rsp_ready_i   (qm_rsp_ready),
      .ready_o       (track_ready),
      .ready_domain_o(),
      .ready_handle_o(),
      .pick_i        (track_ready),
      .result_o      (track_result),
      .probe_handle_i('0),
      .probe_hit_o   (),
      .fault_valid_o (fault_valid),
      .fault_handle_o(fault_handle),
      .err_valid_o   (track_err_valid),
      .err_o         (track_err),
      .fence_i       (fence_state),
      .fence_o       (fence_outcome),
      .busy_count_o  ()
  );

  aln_opcode_e opcode_of[OtEntries];

  // Tracked dones leave the table for the tracker in the cycle they arrive
  assign take_valid = done_valid && done.complete && done.track;
  always_comb begin
    take_result = '0;
    take_result.dst = '{tile: HomeTile, core: '0};
    take_result.slot = SlotWidth'(done.entry);
    take_result.opcode = opcode_of[done.entry];
    take_result.status = done.status;
    take_result.result0 = done.result0;
    take_result.result1 = done.result1;
  end

  // Every domain reaches all memory
  always_comb begin
    cfg = '0;
    for (int d = 0; d < Domains; d++) begin
      cfg.window[d][0] = '{base: '0, limit: '1, rights: '1};
    end
  end

  // Memory: per-word contents, a latency and an error flag per address
  typedef struct {
    longint due;
    aln_mem_rsp_t rsp;
  } pending_rsp_t;

  logic [63:0] words[aln_maddr_t];
  bit slow_write[aln_maddr_t];
  bit fail_write[aln_maddr_t];
  pending_rsp_t pending[$];
  logic write_owed;
  aln_mem_req_t write_req;
  longint cycle;

  assign mem_req_ready = !write_owed;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      write_owed <= 1'b0;
      mem_rsp_valid <= 1'b0;
      pending.delete();
    end else begin
      pending_rsp_t entry;
      int unsigned latency;
      latency = FastCycles;
      if (mem_rsp_valid && mem_rsp_ready) begin
        mem_rsp_valid <= 1'b0;
      end
      if (mem_req_valid && mem_req_ready) begin
        if (mem_req.write) begin
          write_owed <= 1'b1;
          write_req  <= mem_req;
        end else begin
          entry.due = cycle + longint'(FastCycles);
          entry.rsp = '0;
          entry.rsp.tag = mem_req.tag;
          entry.rsp.last = 1'b1;
          entry.rsp.data = {(DataWidth / 64) {
              words.exists(mem_req.addr) ? words[mem_req.addr] : 64'(global_addr(36'h9000))}};
          pending.push_back(entry);
        end
      end
      if (write_owed) begin
        latency = slow_write.exists(write_req.addr) ? SlowCycles : FastCycles;
        write_owed <= 1'b0;
        entry.due = cycle + longint'(latency);
        entry.rsp = '0;
        entry.rsp.write = 1'b1;
        entry.rsp.tag = write_req.tag;
        entry.rsp.last = 1'b1;
        entry.rsp.error = fail_write.exists(write_req.addr);
        slow_write.delete(write_req.addr);
        fail_write.delete(write_req.addr);
        if (!entry.rsp.error) begin
          words[write_req.addr] = mem_wdata.data[63:0];
        end
        pending.push_back(entry);
      end
      if (!mem_rsp_valid || mem_rsp_ready) begin
        for (int i = 0; i < pending.size(); i++) begin
          if (pending[i].due <= cycle) begin
            mem_rsp_valid <= 1'b1;
            mem_rsp <= pending[i].rsp;
            pending.delete(i);
            break;
          end
        end
      end
    end
  end

  // Completions by entry, from the queue manager and the tracker
  bit completed[OtEntries];
  aln_status_e status_of[OtEntries];
  logic [63:0] result0_of[OtEntries];
  longint completed_at[OtEntries];
  bit parked[OtEntries];
  logic [4:0] wakes;
  aln_line_t line;
  bit token_free;
  int errors;
  logic track_out_q;
  bit faults_seen;
  longint write_answered_at;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    track_out_q <= track_ready;
    if (rst_ni && done_valid) begin
      if (done.line_write) line = done.line;
      if (done.release_token || done.park || (done.complete && !done.track)) token_free = 1'b1;
      if (done.track) token_free = 1'b1;
      wakes |= done.wake;
      if (done.park) parked[done.entry] = 1'b1;
      if (done.complete && !done.track) begin
        completed[done.entry] = 1'b1;
        status_of[done.entry] = done.status;
        result0_of[done.entry] = done.result0;
        completed_at[done.entry] = cycle;
      end
    end
    if (rst_ni && track_out_q) begin
      completed[track_result.slot] = 1'b1;
      status_of[track_result.slot] = track_result.status;
      result0_of[track_result.slot] = track_result.result0;
      completed_at[track_result.slot] = cycle;
    end
    if (rst_ni && fault_valid) faults_seen = 1'b1;
    if (rst_ni && mem_rsp_valid && mem_rsp_ready && mem_rsp.write) write_answered_at = cycle;
    if (cycle > Watchdog) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  function automatic aln_gaddr_t global_addr(logic [35:0] offset);
    return {5'd0, HomeTile, offset};
  endfunction

  task automatic dispatch(int entry, aln_opcode_e opcode, aln_gaddr_t handle, logic [63:0] operand,
                          aln_phase_e phase);
    bit accepted;
    @(posedge clk_i);
    while (!token_free) @(posedge clk_i);
    token_free = 1'b0;
    opcode_of[entry] = opcode;
    exec_valid <= 1'b1;
    exec <= '0;
    exec.op.entry <= aln_ot_idx_t'(entry);
    exec.op.phase <= phase;
    exec.op.cmd.opcode <= opcode;
    exec.op.cmd.handle <= handle;
    exec.op.cmd.operand0 <= operand;
    exec.op.cmd.wait_budget <= 16'd100;
    exec.op.cmd.src <= '{tile: HomeTile, core: '0};
    exec.op.cmd.slot <= SlotWidth'(entry);
    exec.line_valid <= 1'b1;
    exec.line <= line;
    do begin
      @(negedge clk_i);
      accepted = exec_ready;
      @(posedge clk_i);
    end while (!accepted);
    exec_valid <= 1'b0;
  endtask

  task automatic wait_done(int entry, string what);
    repeat (2000) begin
      if (completed[entry]) return;
      @(posedge clk_i);
    end
    $error("%s: entry %0d never completed", what, entry);
    errors++;
  endtask

  task automatic expect_status(int entry, aln_status_e status, string what);
    wait_done(entry, what);
    if (completed[entry] && status_of[entry] != status) begin
      $error("%s: entry %0d %s completed %s, expected %s", what, entry, opcode_of[entry].name(),
             status_of[entry].name(), status.name());
      errors++;
    end
  endtask

  task automatic clear_state();
    for (int i = 0; i < OtEntries; i++) begin
      completed[i] = 1'b0;
      parked[i] = 1'b0;
    end
    wakes = '0;
    faults_seen = 1'b0;
    write_answered_at = 0;
    words.delete();
    slow_write.delete();
    fail_write.delete();
  endtask

  function automatic aln_line_t ring_line(logic [35:0] ring_offset);
    aln_ring_desc_t ring;
    ring = '0;
    ring.kind = DESC_RING;
    ring.slots_log2 = 5'd2;
    ring.ring_base = global_addr(ring_offset);
    ring.pool_base = global_addr(ring_offset + 36'h100);
    ring.wait_bound = 8'd4;
    return aln_line_t'(ring);
  endfunction

  function automatic aln_line_t pool_line(logic [35:0] base_offset);
    aln_pool_desc_t pool;
    pool = '0;
    pool.kind = DESC_POOL;
    pool.base = global_addr(base_offset);
    pool.capacity = 32'd4;
    pool.buffer_bytes = XferLenWidth'(64);
    pool.wait_bound = 8'd4;
    return aln_line_t'(pool);
  endfunction

  // A DEQ_PTR parked on an empty ring is woken by an ENQ_PTR whose slot write answers late. The
  // woken read returns first, so the dequeue must wait for the write and follow its outcome.
  task automatic case_ring_wake(bit fail);
    aln_gaddr_t handle;
    string label;
    label = fail ? "ring wake, failing slot write" : "ring wake, slot write OK";
    clear_state();
    handle = global_addr(36'h1000);
    line = ring_line(36'h2000);
    slow_write[36'h2000] = 1'b1;
    if (fail) fail_write[36'h2000] = 1'b1;
    words[36'h2000] = 64'h5555;

    dispatch(1, OP_DEQ_PTR, handle, '0, PHASE_FIRST);
    repeat (10) @(posedge clk_i);
    if (!parked[1]) begin
      $error("%s: the dequeue did not park", label);
      errors++;
    end
    dispatch(2, OP_ENQ_PTR, handle, 64'h1234, PHASE_FIRST);
    repeat (4) @(posedge clk_i);
    if (!wakes[WAIT_DEQ]) begin
      $error("%s: the enqueue woke no dequeue", label);
      errors++;
    end
    dispatch(1, OP_DEQ_PTR, handle, '0, PHASE_WAKE);
    expect_status(2, fail ? ST_MEM_ERROR : ST_OK, label);
    expect_status(1, fail ? ST_MEM_ERROR : ST_OK, label);
    if (completed_at[1] < write_answered_at) begin
      $error("%s: the woken dequeue completed at %0d, before the slot write answered at %0d",
             label, completed_at[1], write_answered_at);
      errors++;
    end
    if (fail != faults_seen) begin
      $error("%s: handle fault %0d, expected %0d", label, faults_seen, fail);
      errors++;
    end
    repeat (100) @(posedge clk_i);
  endtask

  // A POOL_POP parked on an empty pool is woken by a POOL_PUSH whose array write fails. The pop
  // and a second push that follows it (its own write answering OK and early) complete MEM_ERROR.
  task automatic case_pool_wake(bit fail);
    aln_gaddr_t handle;
    string label;
    label = fail ? "pool wake, failing push" : "pool wake, push OK";
    clear_state();
    handle = global_addr(36'h3000);
    line = pool_line(36'h4000);
    slow_write[36'h4000] = 1'b1;
    if (fail) fail_write[36'h4000] = 1'b1;

    dispatch(3, OP_POOL_POP, handle, '0, PHASE_FIRST);
    repeat (10) @(posedge clk_i);
    if (!parked[3]) begin
      $error("%s: the pop did not park", label);
      errors++;
    end
    dispatch(4, OP_POOL_PUSH, handle, 64'(global_addr(36'h8000)), PHASE_FIRST);
    repeat (4) @(posedge clk_i);
    if (!wakes[WAIT_POOL_POP]) begin
      $error("%s: the push woke no pop", label);
      errors++;
    end
    dispatch(3, OP_POOL_POP, handle, '0, PHASE_WAKE);
    dispatch(5, OP_POOL_PUSH, handle, 64'(global_addr(36'h8040)), PHASE_FIRST);
    expect_status(4, fail ? ST_MEM_ERROR : ST_OK, label);
    expect_status(3, fail ? ST_MEM_ERROR : ST_OK, label);
    expect_status(5, fail ? ST_MEM_ERROR : ST_OK, label);
    if (completed_at[3] < write_answered_at || completed_at[5] < write_answered_at) begin
      $error("%s: a completion left before the failing push answered", label);
      errors++;
    end
    repeat (100) @(posedge clk_i);
  endtask

  initial begin
    rst_ni = 1'b0;
    errors = 0;
    cycle = 0;
    token_free = 1'b1;
    exec_valid = 1'b0;
    exec = '0;
    rst_ni = 1'b0;
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(posedge clk_i);

    case_ring_wake(1'b0);
    case_ring_wake(1'b1);
    case_pool_wake(1'b0);
    case_pool_wake(1'b1);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
