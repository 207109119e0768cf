// Unit testbench of the descriptor cache
module tb_desc_cache;
  import aln_pkg::*;

  localparam int unsigned Beats = LineBits / DataWidth;
  localparam int unsigned MaxHandles = 64;
  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  // Reset falls at time 0, so the asynchronous reset acts before the first clock edge
  logic rst_n = 1'b1;
  always #1 clk = !clk;

  // DUT ports
  logic disp_valid, disp_ready;
  aln_op_t disp;
  logic idle_valid;
  aln_gaddr_t idle_handle;
  logic [MissRegs-1:0] hold_valid;
  logic [MissRegs-1:0][DcSetWidth-1:0] hold_set;
  logic exec_valid, exec_ready;
  aln_exec_t exec;
  logic atomic_done_valid, queue_done_valid, done_valid;
  aln_done_t atomic_done, queue_done, done;
  logic mem_req_valid, mem_req_ready, mem_wdata_valid, mem_wdata_ready;
  logic mem_rsp_valid, mem_rsp_ready;
  aln_mem_req_t mem_req;
  aln_mem_wdata_t mem_wdata;
  aln_mem_rsp_t mem_rsp;
  logic err_valid;
  aln_err_t err;

  aln_desc_cache u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tile_id_i          (aln_tile_t'(0)),
      .disp_valid_i       (disp_valid),
      .disp_i             (disp),
      .disp_ready_o       (disp_ready),
      .idle_valid_i       (idle_valid),
      .idle_handle_i      (idle_handle),
      .track_fault_valid_i(1'b0),
      .track_fault_handle_i('0),
      .hold_valid_o       (hold_valid),
      .hold_set_o         (hold_set),
      .exec_valid_o       (exec_valid),
      .exec_o             (exec),
      .exec_ready_i       (exec_ready),
      .atomic_done_valid_i(atomic_done_valid),
      .atomic_done_i      (atomic_done),
      .queue_done_valid_i (queue_done_valid),
      .queue_done_i       (queue_done),
      .done_valid_o       (done_valid),
      .done_o             (done),
      .mem_req_valid_o    (mem_req_valid),
      .mem_req_o          (mem_req),
      .mem_req_ready_i    (mem_req_ready),
      .mem_wdata_valid_o  (mem_wdata_valid),
      .mem_wdata_o        (mem_wdata),
      .mem_wdata_ready_i  (mem_wdata_ready),
      .mem_rsp_valid_i    (mem_rsp_valid),
      .mem_rsp_i          (mem_rsp),
      .mem_rsp_ready_o    (mem_rsp_ready),
      .err_valid_o        (err_valid),
      .err_o              (err)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference memory image and logical line values

  aln_line_t mem_image[aln_maddr_t];
  aln_line_t ref_line[aln_maddr_t];
  bit read_error[aln_maddr_t];
  bit write_error[aln_maddr_t];
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned mem_latency_max = 20;

  function automatic aln_line_t random_line();
    aln_line_t line;
    for (int i = 0; i < LineBits / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic aln_line_t mem_read(aln_maddr_t addr);
    if (!mem_image.exists(addr)) mem_image[addr] = random_line();
    return mem_image[addr];
  endfunction

  function automatic aln_line_t ref_read(aln_maddr_t addr);
    if (!ref_line.exists(addr)) ref_line[addr] = mem_read(addr);
    return ref_line[addr];
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // Memory model: in-order service with random latency and injected SLVERR

  typedef struct {
    aln_mem_req_t req;
    aln_line_t    data;
    bit           has_data;
    int unsigned  due;
  } mem_job_t;

  mem_job_t mem_jobs[$];
  aln_line_t wbuf;
  int unsigned wbeat = 0;
  int unsigned rsp_beat = 0;
  int unsigned writes_seen = 0, reads_seen = 0;

  // Reset drops every access in flight, so a write that has not answered never lands
  always @(posedge clk) begin
    if (!rst_n) begin
      mem_jobs.delete();
      wbeat = 0;
      rsp_beat = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_req_ready   <= 1'b0;
      mem_wdata_ready <= 1'b0;
    end else begin
      mem_req_ready   <= ($urandom_range(3) != 0);
      mem_wdata_ready <= ($urandom_range(3) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && mem_req_valid && mem_req_ready) begin
      mem_job_t job;
      job.req = mem_req;
      job.due = cycle + $urandom_range(mem_latency_max, 2);
      job.has_data = !mem_req.write;
      if (mem_req.bytes != LineBytes || mem_req.addr[5:0] != 0) begin
        $error("bad descriptor request addr %h bytes %0d", mem_req.addr, mem_req.bytes);
      end
      if (mem_req.write) writes_seen++;
      else reads_seen++;
      mem_jobs.push_back(job);
    end
    if (rst_n && mem_wdata_valid && mem_wdata_ready) begin
      if (mem_wdata.strb != '1) $error("partial write strobe");
      wbuf[wbeat*DataWidth+:DataWidth] = mem_wdata.data;
      if (mem_wdata.last != (wbeat == Beats - 1)) $error("write last misplaced");
      if (wbeat == Beats - 1) begin
        int found;
        found = -1;
        foreach (mem_jobs[j]) begin
          if (found < 0 && mem_jobs[j].req.write && !mem_jobs[j].has_data) found = j;
        end
        if (found < 0) $error("write data ahead of its request");
        else begin
          mem_jobs[found].data = wbuf;
          mem_jobs[found].has_data = 1'b1;
        end
        wbeat = 0;
      end else begin
        wbeat++;
      end
    end
  end

  // Responses in order; a write lands in the image when it answers OKAY
  always @(posedge clk) begin
    mem_rsp_valid <= 1'b0;
    if (rst_n && mem_jobs.size() != 0 && mem_jobs[0].due <= cycle && mem_jobs[0].has_data) begin
      mem_job_t job;
      job = mem_jobs[0];
      mem_rsp_valid <= 1'b1;
      mem_rsp.tag   <= job.req.tag;
      mem_rsp.write <= job.req.write;
      if (job.req.write) begin
        mem_rsp.error <= write_error.exists(job.req.addr);
        mem_rsp.last  <= 1'b1;
        mem_rsp.data  <= '0;
        if (!write_error.exists(job.req.addr)) mem_image[job.req.addr] = job.data;
        void'(mem_jobs.pop_front());
      end else begin
        aln_line_t line;
        line = mem_read(job.req.addr);
        mem_rsp.data  <= line[rsp_beat*DataWidth+:DataWidth];
        mem_rsp.error <= read_error.exists(job.req.addr) && rsp_beat == 1;
        mem_rsp.last  <= (rsp_beat == Beats - 1);
        if (rsp_beat == Beats - 1) begin
          rsp_beat = 0;
          void'(mem_jobs.pop_front());
        end else begin
          rsp_beat++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scripted ordering table: one operation per handle, idle pulses, holds

  typedef struct {
    aln_opcode_e opcode;
    aln_status_e expect_status;
    bit          check_status;
    bit          expect_faulted;
    bit          inject_fault;
  } step_t;

  aln_gaddr_t handles[MaxHandles];
  int unsigned handle_count = 0;
  step_t script[MaxHandles][$];
  bit busy[MaxHandles];
  int unsigned busy_entry[MaxHandles];
  bit entry_used[OtEntries];
  int unsigned entry_handle[OtEntries];
  aln_opcode_e entry_opcode[OtEntries];
  step_t entry_step[OtEntries];
  int unsigned entry_disp_cycle[OtEntries];
  int unsigned idle_due[MaxHandles];
  bit idle_pending[MaxHandles];
  bit in_chain[MaxHandles];
  // A sticky handle keeps its chain until its script ends
  bit sticky[MaxHandles];
  int unsigned start_cycle[MaxHandles];
  bit release_dispatch = 1'b0;
  bit burst_mode = 1'b0;
  // Rate mode dispatches whenever it can, keeps exec_ready high and holds every done
  bit rate_mode = 1'b0;
  int unsigned burst_period = 24;
  int unsigned completed = 0, issued = 0;
  int unsigned fast_execs = 0, line_execs = 0, max_latency = 0;
  int unsigned hold_cycles = 0;
  // Memory is compared only when no other operation can write a line during the sweep
  bit quiet_flush_all = 1'b0;

  function automatic bit set_held(aln_gaddr_t handle);
    for (int m = 0; m < MissRegs; m++) begin
      if (hold_valid[m] && hold_set[m] == dc_set_of(handle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int find_free_entry();
    for (int e = 0; e < OtEntries; e++) if (!entry_used[e]) return e;
    return -1;
  endfunction

  int unsigned rr = 0;
  int unsigned disp_handle;
  bit disp_pending = 1'b0;

  always @(posedge clk) begin
    if (|hold_valid) hold_cycles++;
    if (!rst_n && !release_dispatch) begin
      disp_valid <= 1'b0;
      disp_pending = 1'b0;
    end else begin
      if (disp_valid && disp_ready) begin
        entry_disp_cycle[disp.entry] = cycle;
        disp_pending = 1'b0;
        disp_valid <= 1'b0;
      end
      if (!disp_pending) begin
        for (int k = 0; k < handle_count; k++) begin
          int h;
          h = (rr + k) % handle_count;
          if (!busy[h] && !idle_pending[h] && script[h].size() != 0 && cycle >= start_cycle[h]
              && (release_dispatch || rate_mode || $urandom_range(
                  3
              ) != 0)) begin
            step_t step;
            int e;
            step = script[h][0];
            e = in_chain[h] ? int'(busy_entry[h]) : find_free_entry();
            if (e >= 0 && (in_chain[h] || !set_held(
                    handles[h]
                ) || step.opcode inside {OP_DESC_FLUSH, OP_DESC_INVALIDATE, OP_FLUSH_ALL})) begin
              aln_op_t op;
              void'(script[h].pop_front());
              op = '0;
              op.entry = aln_ot_idx_t'(e);
              op.phase = PHASE_FIRST;
              op.cmd.opcode = step.opcode;
              op.cmd.handle = handles[h];
              entry_used[e] = 1'b1;
              entry_handle[e] = h;
              entry_opcode[e] = step.opcode;
              entry_step[e] = step;
              busy[h] = 1'b1;
              in_chain[h] = 1'b1;
              busy_entry[h] = e;
              disp <= op;
              disp_valid <= 1'b1;
              disp_pending = 1'b1;
              issued++;
              rr = h + 1;
              break;
            end
          end
        end
      end
    end
  end

  // Idle pulses after a handle's chain empties
  always @(posedge clk) begin
    idle_valid <= 1'b0;
    if (rst_n) begin
      for (int h = 0; h < handle_count; h++) begin
        if (idle_pending[h] && idle_due[h] <= cycle) begin
          idle_valid  <= 1'b1;
          idle_handle <= handles[h];
          idle_pending[h] = 1'b0;
          in_chain[h] = 1'b0;
          break;
        end
      end
    end
  end

  function automatic void finish_op(int unsigned e);
    int unsigned h;
    h = entry_handle[e];
    busy[h] = 1'b0;
    completed++;
    // A handle that stays in its chain keeps its entry for the next operation
    if (script[h].size() == 0 || (!sticky[h] && $urandom_range(2) == 0)) begin
      entry_used[e] = 1'b0;
      idle_pending[h] = 1'b1;
      idle_due[h] = cycle + $urandom_range(4, 1);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Execute unit model: checks the delivered line and writes a new one

  typedef struct {
    aln_done_t   done;
    int unsigned due;
  } unit_done_t;

  unit_done_t atomic_q[$], queue_q[$];
  int unsigned exec_hold = 0;

  always @(posedge clk) begin
    if (!rst_n) exec_ready <= 1'b0;
    else exec_ready <= rate_mode || ($urandom_range(7) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && exec_valid && exec_ready) begin
      int unsigned e, h, latency;
      aln_maddr_t addr;
      unit_done_t item;
      e = exec.op.entry;
      if (!entry_used[e]) $error("exec for an entry not in flight: %0d", e);
      h = entry_handle[e];
      addr = handles[h][MemAddrWidth-1:0];
      if (exec.op.cmd.handle != handles[h]) $error("exec handle mismatch");
      if (!exec.line_valid) $error("line missing for %h", handles[h]);
      latency = cycle - entry_disp_cycle[e];
      if (latency > max_latency) max_latency = latency;
      line_execs++;
      if (latency <= 3) fast_execs++;
      if (exec.faulted != entry_step[e].expect_faulted) begin
        $error("handle %h faulted=%0b, expected %0b", handles[h], exec.faulted,
               entry_step[e].expect_faulted);
      end
      if (!exec.faulted && exec.line != ref_read(addr)) begin
        $error("handle %h: line differs from reference (got %h, expected %h)", handles[h],
               exec.line[63:0], ref_line[addr][63:0]);
      end
      item.done = '0;
      item.done.entry = exec.op.entry;
      item.done.release_token = 1'b1;
      item.done.complete = 1'b1;
      if (exec.faulted) begin
        item.done.status = ST_MEM_ERROR;
      end else if (entry_step[e].inject_fault) begin
        // A write error after the line moved on: new line and faulted in one done
        item.done.line_write = 1'b1;
        item.done.faulted = 1'b1;
        item.done.line = exec.line;
        item.done.line[63:0] = exec.line[63:0] + 1;
        ref_line[addr] = item.done.line;
        item.done.status = ST_MEM_ERROR;
      end else begin
        item.done.line_write = 1'b1;
        item.done.line = exec.line;
        item.done.line[63:0] = exec.line[63:0] + 1;
        item.done.line[127:64] = {$urandom, $urandom};
        ref_line[addr] = item.done.line;
        item.done.status = ST_OK;
      end
      item.due = cycle + $urandom_range(3, 1);
      // Burst mode holds every done until the next period boundary, so both units then
      // write a line every cycle
      if (burst_mode) item.due = (cycle / burst_period + 1) * burst_period;
      if (rate_mode) item.due = '1;
      if (unit_of(exec.op.cmd.opcode) == UNIT_ATOMIC) atomic_q.push_back(item);
      else queue_q.push_back(item);
    end
  end

  always @(posedge clk) begin
    atomic_done_valid <= 1'b0;
    queue_done_valid  <= 1'b0;
    if (rst_n && atomic_q.size() != 0 && atomic_q[0].due <= cycle) begin
      unit_done_t item;
      item = atomic_q.pop_front();
      atomic_done_valid <= 1'b1;
      atomic_done       <= item.done;
      finish_op(item.done.entry);
    end
    if (rst_n && queue_q.size() != 0 && queue_q[0].due <= cycle) begin
      unit_done_t item;
      item = queue_q.pop_front();
      queue_done_valid <= 1'b1;
      queue_done       <= item.done;
      finish_op(item.done.entry);
    end
  end

  // Completions made by the cache itself
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      int unsigned e, h;
      aln_maddr_t addr;
      e = done.entry;
      h = entry_handle[e];
      addr = handles[h][MemAddrWidth-1:0];
      if (!entry_used[e]) $error("cache done for an entry not in flight: %0d", e);
      if (!done.complete || !done.release_token || done.line_write) $error("bad cache done");
      if (entry_step[e].check_status && done.status != entry_step[e].expect_status) begin
        $error("handle %h op %s: status %s, expected %s", handles[h], entry_opcode[e].name(),
               done.status.name(), entry_step[e].expect_status.name());
      end
      if (done.status == ST_OK && entry_opcode[e] inside {OP_DESC_FLUSH, OP_DESC_INVALIDATE}) begin
        if (mem_read(addr) != ref_read(addr))
          $error("handle %h: flush left memory stale", handles[h]);
      end
      if (done.status == ST_OK && entry_opcode[e] == OP_FLUSH_ALL && quiet_flush_all) begin
        foreach (ref_line[a]) begin
          if (mem_read(a) != ref_line[a]) $error("flush all left line %h stale", a);
        end
      end
      if (entry_opcode[e] == OP_DESC_INVALIDATE && done.status == ST_MEM_ERROR
          && entry_step[e].expect_faulted) begin
        // The faulted line was dropped, so memory is the value from now on
        if (!write_error.exists(addr) && mem_read(addr) != ref_read(addr))
          $error("handle %h: faulted invalidate lost its writeback", handles[h]);
        ref_line[addr] = mem_read(addr);
      end
      finish_op(e);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scenarios

  function automatic step_t op_step(aln_opcode_e opcode, bit faulted = 1'b0);
    step_t step;
    step.opcode = opcode;
    step.expect_status = ST_OK;
    step.check_status = 1'b0;
    step.expect_faulted = faulted;
    step.inject_fault = 1'b0;
    return step;
  endfunction

  function automatic step_t fault_step(aln_opcode_e opcode);
    step_t step;
    step = op_step(opcode);
    step.inject_fault = 1'b1;
    return step;
  endfunction

  function automatic step_t desc_step(aln_opcode_e opcode, aln_status_e status, bit faulted = 1'b0);
    step_t step;
    step.opcode = opcode;
    step.expect_status = status;
    step.check_status = 1'b1;
    step.expect_faulted = faulted;
    step.inject_fault = 1'b0;
    return step;
  endfunction

  function automatic aln_gaddr_t set_handle(int unsigned set, int unsigned k);
    aln_gaddr_t  handle;
    int unsigned upper;
    upper = k + 1;
    handle = '0;
    handle[LineOffsetWidth+DcSetWidth+:16] = 16'(upper);
    handle[LineOffsetWidth+:DcSetWidth] = DcSetWidth'(set) ^ DcSetWidth'(upper);
    return handle;
  endfunction

  function automatic void add_handle(aln_gaddr_t handle);
    handles[handle_count] = handle;
    busy[handle_count] = 1'b0;
    idle_pending[handle_count] = 1'b0;
    in_chain[handle_count] = 1'b0;
    sticky[handle_count] = 1'b0;
    start_cycle[handle_count] = 0;
    handle_count++;
  endfunction

  function automatic aln_opcode_e random_line_op();
    return ($urandom_range(1) == 0) ? OP_FETCH_ADD : OP_ENQ_PTR;
  endfunction

  task automatic wait_drained();
    int unsigned start;
    start = cycle;
    forever begin
      bit left;
      @(posedge clk);
      left = 1'b0;
      for (int h = 0; h < handle_count; h++) begin
        if (busy[h] || script[h].size() != 0 || idle_pending[h]) left = 1'b1;
      end
      if (!left) break;
      if (cycle - start > Watchdog) $fatal(1, "watchdog: operations did not drain");
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic flush_all_check();
    quiet_flush_all = 1'b1;
    script[0].push_back(desc_step(OP_FLUSH_ALL, ST_OK));
    wait_drained();
    quiet_flush_all = 1'b0;
  endtask

  // Two hot handles interleaved with background handles
  task automatic case_hot();
    add_handle(set_handle(1, 0));
    add_handle(set_handle(2, 0));
    for (int k = 0; k < 6; k++) add_handle(set_handle(k % DcSets, k + 3));
    for (int i = 0; i < 200; i++) begin
      script[0].push_back(op_step(random_line_op()));
      script[1].push_back(op_step(random_line_op()));
    end
    for (int h = 2; h < handle_count; h++) begin
      for (int i = 0; i < 20; i++) script[h].push_back(op_step(random_line_op()));
    end
    wait_drained();
    flush_all_check();
    $display("hot: %0d line ops, %0d within 3 cycles, max latency %0d", line_execs, fast_execs,
             max_latency);
    if (fast_execs * 2 < line_execs) $error("forwarding served too few dependent operations");
  endtask

  // Five busy handles on one set, more than its ways
  task automatic case_one_set();
    for (int k = 0; k < 5; k++) add_handle(set_handle(3 % DcSets, k));
    for (int h = 0; h < 5; h++) begin
      for (int i = 0; i < 60; i++) script[h].push_back(op_step(random_line_op()));
    end
    wait_drained();
    flush_all_check();
    $display("one set: %0d ops, %0d cycles with a hold", completed, hold_cycles);
  endtask

  // Writeback error, faulted delivery, then invalidate
  task automatic case_wb_error();
    aln_maddr_t addr;
    add_handle(set_handle(5 % DcSets, 0));
    add_handle(set_handle(5 % DcSets, 1));
    addr = handles[0][MemAddrWidth-1:0];
    script[0].push_back(op_step(OP_FETCH_ADD));
    script[0].push_back(op_step(OP_FETCH_ADD));
    wait_drained();
    write_error[addr] = 1'b1;
    script[0].push_back(desc_step(OP_DESC_FLUSH, ST_MEM_ERROR));
    wait_drained();
    script[0].push_back(op_step(OP_FETCH_ADD, 1'b1));
    script[0].push_back(desc_step(OP_DESC_INVALIDATE, ST_MEM_ERROR, 1'b1));
    wait_drained();
    // Dropped: the next operation reads memory again
    script[0].push_back(op_step(OP_FETCH_ADD));
    wait_drained();
    write_error.delete(addr);
    script[0].push_back(desc_step(OP_DESC_INVALIDATE, ST_OK));
    script[0].push_back(desc_step(OP_DESC_INVALIDATE, ST_OK));
    script[1].push_back(desc_step(OP_DESC_FLUSH, ST_OK));
    wait_drained();
    // Fill read error completes at once and installs nothing
    read_error[handles[1][MemAddrWidth-1:0]] = 1'b1;
    script[1].push_back(desc_step(OP_FETCH_ADD, ST_MEM_ERROR));
    wait_drained();
    read_error.delete(handles[1][MemAddrWidth-1:0]);
    script[1].push_back(op_step(OP_FETCH_ADD));
    wait_drained();
    flush_all_check();
  endtask

  // Random traffic over more handles than the cache holds, with flushes
  task automatic case_flush();
    int unsigned count;
    count = (DcLines + 8 < MaxHandles) ? DcLines + 8 : MaxHandles;
    for (int k = 0; k < count; k++) add_handle(set_handle(k % DcSets, k / DcSets + 7));
    for (int h = 0; h < handle_count; h++) begin
      for (int i = 0; i < 12; i++) begin
        int unsigned r;
        r = $urandom_range(15);
        if (r == 0) script[h].push_back(desc_step(OP_DESC_FLUSH, ST_OK));
        else if (r == 1) script[h].push_back(desc_step(OP_DESC_INVALIDATE, ST_OK));
        else script[h].push_back(op_step(random_line_op()));
      end
    end
    script[0].push_back(desc_step(OP_FLUSH_ALL, ST_OK));
    wait_drained();
    flush_all_check();
  endtask

  // Uncached maintenance completes at once
  task automatic case_uncached();
    add_handle(set_handle(0, 40));
    script[0].push_back(desc_step(OP_DESC_FLUSH, ST_OK));
    script[0].push_back(desc_step(OP_DESC_INVALIDATE, ST_OK));
    wait_drained();
  endtask

  // Every miss register waits for a set pinned by sticky chains, then misses to another set
  // arrive. Hits of the chains must keep flowing past those misses, or nothing drains.
  task automatic case_pinned();
    int unsigned sets, per_set;
    sets = (MissRegs < DcSets) ? MissRegs : DcSets - 1;
    per_set = (sets * (DcWays + 1) + 2 <= OtEntries) ? DcWays + 1 : DcWays;
    for (int set = 0; set < sets; set++) begin
      for (int k = 0; k < per_set; k++) begin
        add_handle(set_handle(set, k + 20));
        sticky[handle_count-1] = 1'b1;
        for (int i = 0; i < 150; i++) script[handle_count-1].push_back(op_step(random_line_op()));
      end
    end
    for (int k = 0; k < 2; k++) begin
      add_handle(set_handle(sets, k + 20));
      start_cycle[handle_count-1] = cycle + 400;
      for (int i = 0; i < 5; i++) script[handle_count-1].push_back(op_step(random_line_op()));
    end
    wait_drained();
    flush_all_check();
    $display("pinned: %0d ops, %0d cycles with a hold", completed, hold_cycles);
    if (per_set > DcWays && hold_cycles == 0) $error("no miss waited on a pinned set");
  endtask

  // Faulted dones on every way of one set, then two more handles on that set use the spare
  // line buffer in turn, and invalidates bring the faulted handles back
  task automatic case_spare();
    int unsigned set;
    set = 6 % DcSets;
    for (int k = 0; k < DcWays + 2; k++) add_handle(set_handle(set, k + 30));
    for (int h = 0; h < DcWays; h++) begin
      script[h].push_back(op_step(OP_FETCH_ADD));
      script[h].push_back(fault_step(OP_ENQ_PTR));
      script[h].push_back(op_step(OP_FETCH_ADD, 1'b1));
    end
    wait_drained();
    for (int i = 0; i < 4; i++) script[DcWays].push_back(op_step(random_line_op()));
    wait_drained();
    for (int i = 0; i < 4; i++) script[DcWays+1].push_back(op_step(random_line_op()));
    script[DcWays+1].push_back(desc_step(OP_DESC_FLUSH, ST_OK));
    wait_drained();
    // A flush of a faulted handle fails, first with its dirty line written back, then clean
    for (int h = 0; h < DcWays; h++) begin
      script[h].push_back(desc_step(OP_DESC_FLUSH, ST_MEM_ERROR));
      script[h].push_back(desc_step(OP_DESC_FLUSH, ST_MEM_ERROR));
      script[h].push_back(desc_step(OP_DESC_INVALIDATE, ST_MEM_ERROR, 1'b1));
      script[h].push_back(op_step(OP_FETCH_ADD));
    end
    script[DcWays].push_back(op_step(OP_FETCH_ADD));
    wait_drained();
    flush_all_check();
    if (reads_seen < DcWays * 2 + 2) $error("faulted lines were not refilled");
  endtask

  // Reset in mid-traffic drops the cache without writeback, and a dispatch in the first
  // cycle after reset is served normally
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int h = 0; h < handle_count; h++) begin
      if (busy[h]) issued--;
      busy[h] = 1'b0;
      in_chain[h] = 1'b0;
      idle_pending[h] = 1'b0;
    end
    for (int e = 0; e < OtEntries; e++) entry_used[e] = 1'b0;
    atomic_q.delete();
    queue_q.delete();
    repeat (4) begin
      @(negedge clk);
      if (exec_valid || done_valid || mem_req_valid || mem_wdata_valid || err_valid
          || (|hold_valid)) begin
        $error("an output is active in reset");
      end
    end
    // Memory now holds every line: writes not answered before reset never land
    ref_line.delete();
    release_dispatch = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    release_dispatch = 1'b0;
    if (!disp_valid) $error("no dispatch in the first cycle after reset");
    @(posedge clk);
    if (!disp_ready) $error("dispatch refused in the first cycle after reset");
  endtask

  task automatic case_reset();
    int unsigned count;
    count = (DcLines + 8 < MaxHandles) ? DcLines + 8 : MaxHandles;
    for (int k = 0; k < count; k++) add_handle(set_handle(k % DcSets, k / DcSets + 50));
    for (int h = 0; h < handle_count; h++) begin
      for (int i = 0; i < 30; i++) begin
        if ($urandom_range(15) == 0) script[h].push_back(desc_step(OP_DESC_FLUSH, ST_OK));
        else script[h].push_back(op_step(random_line_op()));
      end
    end
    for (int r = 0; r < 3; r++) begin
      repeat ($urandom_range(1500, 200)) @(posedge clk);
      apply_reset();
    end
    wait_drained();
    flush_all_check();
  endtask

  // Dones are released in bursts, so both units write a line every cycle, mostly into way 0
  // of many sets
  task automatic case_forward_burst();
    int unsigned count;
    count = (OtEntries < 24) ? OtEntries : 24;
    if (count > DcLines) count = DcLines;
    for (int k = 0; k < count; k++) add_handle(set_handle(k % DcSets, k / DcSets + 60));
    for (int h = 0; h < handle_count; h++) begin
      for (int i = 0; i < 40; i++) begin
        script[h].push_back(op_step((h % 2 == 0) ? OP_FETCH_ADD : OP_ENQ_PTR));
      end
    end
    burst_mode = 1'b1;
    wait_drained();
    burst_mode = 1'b0;
    flush_all_check();
    $display("forward burst: %0d ops", completed);
  endtask

  // Lookup rate monitor
  int unsigned rate_disp = 0, rate_disp_first = 0, rate_disp_last = 0;
  int unsigned rate_exec = 0, rate_exec_first = 0, rate_exec_last = 0;

  always @(posedge clk) begin
    if (rst_n && rate_mode && disp_valid && disp_ready) begin
      if (rate_disp == 0) rate_disp_first = cycle;
      rate_disp_last = cycle;
      rate_disp++;
    end
    if (rst_n && rate_mode && exec_valid && exec_ready) begin
      if (rate_exec == 0) rate_exec_first = cycle;
      rate_exec_last = cycle;
      rate_exec++;
    end
  end

  // Resident lines of distinct handles on distinct sets are dispatched back to back. The ordering
  // table dispatches distinct handles one per cycle (Alnilam-NMA microarchitecture, Ordering
  // table), and the tag stage and the hit decision each take one cycle (same document, the loop
  // of a hot queue), so the cache must accept and deliver one lookup per cycle.
  // The window is three lookups because the cache sends out at most ForwardEntries - 1 line
  // operations whose line write is still to come, and the dones are held here.
  task automatic case_rate();
    int unsigned lookups, fillers;
    lookups = ForwardEntries - 1;
    fillers = ForwardEntries;
    for (int k = 0; k < lookups + fillers; k++) add_handle(set_handle(k, 90));

    // Warm up, then push the window's lines out of the forwarding entries
    for (int round = 0; round < 4; round++) begin
      for (int h = 0; h < lookups; h++) script[h].push_back(op_step(random_line_op()));
      wait_drained();
      for (int h = lookups; h < lookups + fillers; h++) begin
        script[h].push_back(op_step(random_line_op()));
      end
      wait_drained();

      rate_disp = 0;
      rate_exec = 0;
      rate_mode = 1'b1;
      for (int h = 0; h < lookups; h++) script[h].push_back(op_step(random_line_op()));
      repeat (lookups + 40) @(posedge clk);
      rate_mode = 1'b0;
      foreach (atomic_q[i]) atomic_q[i].due = cycle;
      foreach (queue_q[i]) queue_q[i].due = cycle;
      wait_drained();

      $display("rate: %0d lookups accepted in %0d cycles, delivered in %0d cycles", rate_disp,
               rate_disp_last - rate_disp_first + 1, rate_exec_last - rate_exec_first + 1);
      if (rate_disp != lookups || rate_disp_last - rate_disp_first + 1 != lookups) begin
        $error("%0d back-to-back lookups were accepted over %0d cycles, expected one per cycle",
               rate_disp, rate_disp_last - rate_disp_first + 1);
      end
      if (rate_exec != lookups || rate_exec_last - rate_exec_first + 1 != lookups) begin
        $error("%0d back-to-back hits were delivered over %0d cycles, expected one per cycle",
               rate_exec, rate_exec_last - rate_exec_first + 1);
      end
    end
    flush_all_check();
  endtask

  // Sweep rate monitor. The sweep steps to the next line in every cycle except while the line
  // under it is dirty and not yet taken for writeback, so a sweep lasts DcLines + 1 cycles (the
  // spare line last) plus those stalls.
  bit sweep_monitor = 1'b0;
  bit in_sweep = 1'b0;
  int unsigned sweep_cycles = 0, sweep_stalls = 0, sweep_taken = 0;
  int unsigned sweeps_seen = 0, sweeps_taken_total = 0, spare_sweeps = 0;

  always @(posedge clk) begin
    if (!rst_n || !sweep_monitor) begin
      in_sweep = 1'b0;
      sweep_cycles = 0;
      sweep_stalls = 0;
      sweep_taken = 0;
    end else if (u_dut.u_ops.desc_state_q == aln_desc_pkg::DESC_SWEEP) begin
      in_sweep = 1'b1;
      sweep_cycles++;
      if (u_dut.u_ops.sweep_line_dirty && !u_dut.u_ops.sweep_take) sweep_stalls++;
      if (u_dut.u_ops.sweep_take) sweep_taken++;
      if (u_dut.u_ops.sweep_take && u_dut.u_ops.sweep_at_end) spare_sweeps++;
    end else if (in_sweep) begin
      if (sweep_cycles != DcLines + 1 + sweep_stalls) begin
        $error("sweep took %0d cycles with %0d stalls and %0d writebacks, expected %0d",
               sweep_cycles, sweep_stalls, sweep_taken, DcLines + 1 + sweep_stalls);
      end
      sweeps_seen++;
      sweeps_taken_total += sweep_taken;
      in_sweep = 1'b0;
      sweep_cycles = 0;
      sweep_stalls = 0;
      sweep_taken = 0;
    end
  end

  // Dirty lines spread over every other set, then FLUSH_ALL while the same handles keep writing
  task automatic case_sweep_rate();
    for (int k = 0; k < DcSets / 2; k++) add_handle(set_handle(2 * k, 70));
    for (int h = 0; h < handle_count; h++) begin
      for (int i = 0; i < 3; i++) script[h].push_back(op_step(random_line_op()));
    end
    wait_drained();
    sweep_monitor = 1'b1;
    script[0].push_back(desc_step(OP_FLUSH_ALL, ST_OK));
    for (int h = 1; h < handle_count; h++) begin
      for (int i = 0; i < 6; i++) script[h].push_back(op_step(random_line_op()));
    end
    wait_drained();
    for (int h = 0; h < handle_count; h++) script[h].push_back(op_step(random_line_op()));
    wait_drained();
    flush_all_check();
    sweep_monitor = 1'b0;
    $display("sweep rate: %0d sweeps, %0d writebacks", sweeps_seen, sweeps_taken_total);
    if (sweeps_seen != 2 || sweeps_taken_total == 0) $error("sweeps were not exercised");
  endtask

  // Faulted lines fill one set, so a sticky chain lives in the spare line and keeps it pinned
  // and dirty while FLUSH_ALL runs from a handle of another set
  task automatic case_sweep_spare();
    int unsigned set;
    set = 6 % DcSets;
    for (int k = 0; k < DcWays + 1; k++) add_handle(set_handle(set, k + 80));
    add_handle(set_handle(set + 1, 80));
    for (int h = 0; h < DcWays; h++) begin
      script[h].push_back(op_step(OP_FETCH_ADD));
      script[h].push_back(fault_step(OP_ENQ_PTR));
      script[h].push_back(op_step(OP_FETCH_ADD, 1'b1));
    end
    wait_drained();
    sweep_monitor = 1'b1;
    sticky[DcWays] = 1'b1;
    for (int i = 0; i < 300; i++) script[DcWays].push_back(op_step(random_line_op()));
    for (int i = 0; i < 8; i++) begin
      script[DcWays+1].push_back(op_step(OP_FLUSH_ALL));
      script[DcWays+1].push_back(op_step(random_line_op()));
    end
    wait_drained();
    sweep_monitor = 1'b0;
    $display("sweep spare: %0d sweeps, %0d spare line writebacks", sweeps_seen, spare_sweeps);
    if (sweeps_seen != 8 || spare_sweeps == 0) $error("spare line sweeps were not exercised");
  endtask

  string test_case;
  initial begin
    disp_valid = 1'b0;
    idle_valid = 1'b0;
    atomic_done_valid = 1'b0;
    queue_done_valid = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    atomic_done = '0;
    queue_done = '0;
    idle_handle = '0;
    disp = '0;
    for (int e = 0; e < OtEntries; e++) entry_used[e] = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "all";
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    if (test_case == "hot" || test_case == "all") case_hot();
    if (test_case == "one_set" || test_case == "all") begin
      handle_count = 0;
      case_one_set();
    end
    if (test_case == "wb_error" || test_case == "all") begin
      handle_count = 0;
      case_wb_error();
    end
    if (test_case == "pinned" || test_case == "all") begin
      handle_count = 0;
      case_pinned();
    end
    if (test_case == "spare" || test_case == "all") begin
      handle_count = 0;
      case_spare();
    end
    if (test_case == "reset" || test_case == "all") begin
      handle_count = 0;
      case_reset();
    end
    if (test_case == "forward_burst" || test_case == "all") begin
      handle_count = 0;
      case_forward_burst();
    end
    if (test_case == "rate") begin
      handle_count = 0;
      case_rate();
    end
    if (test_case == "sweep_rate") begin
      handle_count = 0;
      case_sweep_rate();
    end
    if (test_case == "sweep_spare") begin
      handle_count = 0;
      case_sweep_spare();
    end
    if (test_case == "flush" || test_case == "all") begin
      handle_count = 0;
      case_flush();
      handle_count = 0;
      case_uncached();
    end

    $display("issued %0d completed %0d reads %0d writes %0d", issued, completed, reads_seen,
             writes_seen);
    if (issued != completed)
      $error("operations lost: %0d issued, %0d completed", issued, completed);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(Watchdog * 20);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
