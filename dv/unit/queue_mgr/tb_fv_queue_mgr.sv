// Runs the queue manager proof harness, ring and list, on random inputs so its properties are
// also checked in simulation
module tb_fv_queue_mgr;
  import aln_pkg::*;

  localparam int unsigned Cycles = 200000;

  logic clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic [31:0] start_index;
  logic [3:0][63:0] initial_buffers;
  logic [2:0] initial_count, pool_count;
  logic [3:0][63:0] initial_ring;
  logic [3:0] issue;
  logic [3:0][1:0] choice;
  logic [3:0][63:0] value;
  logic [3:0][1:0] held_pick;
  logic [3:0] mem_error;
  logic [3:0] mem_wait;

  fv_queue_mgr #(
    .List(1'b0),
    .Track(1'b1)
  ) u_ring (
    .clk_i          (clk_i),
    .start_index    (start_index),
    .initial_buffers(initial_buffers),
    .initial_count  (initial_count),
    .initial_ring   (initial_ring),
    .pool_count     (pool_count),
    .issue          (issue[0]),
    .choice         (choice[0]),
    .value          (value[0]),
    .held_pick      (held_pick[0]),
    .mem_error      (mem_error[0]),
    .mem_wait       (mem_wait[0])
  );

  fv_queue_mgr #(
    .List(1'b1),
    .Track(1'b1)
  ) u_list (
    .clk_i          (clk_i),
    .start_index    (start_index),
    .initial_buffers(initial_buffers),
    .initial_count  (3'd0),
    .initial_ring   (initial_ring),
    .pool_count     (pool_count),
    .issue          (issue[1]),
    .choice         (choice[1]),
    .value          (value[1]),
    .held_pick      (held_pick[1]),
    .mem_error      (mem_error[1]),
    .mem_wait       (mem_wait[1])
  );

  // The same with memory errors
  fv_queue_mgr #(
    .List(1'b0),
    .Track(1'b1)
  ) u_ring_err (
    .clk_i          (clk_i),
    .start_index    (start_index),
    .initial_buffers(initial_buffers),
    .initial_count  (initial_count),
    .initial_ring   (initial_ring),
    .pool_count     (pool_count),
    .issue          (issue[2]),
    .choice         (choice[2]),
    .value          (value[2]),
    .held_pick      (held_pick[2]),
    .mem_error      (mem_error[2]),
    .mem_wait       (mem_wait[2])
  );

  fv_queue_mgr #(
    .List(1'b1),
    .Track(1'b1)
  ) u_list_err (
    .clk_i          (clk_i),
    .start_index    (start_index),
    .initial_buffers(initial_buffers),
    .initial_count  (3'd2),
    .initial_ring   (initial_ring),
    .pool_count     (pool_count),
    .issue          (issue[3]),
    .choice         (choice[3]),
    .value          (value[3]),
    .held_pick      (held_pick[3]),
    .mem_error      (mem_error[3]),
    .mem_wait       (mem_wait[3])
  );

  // Operations seen by each harness, by opcode and status
  int unsigned list_deq_ok = 0, list_full = 0, ring_deq_ok = 0;
  int unsigned ring_err_done = 0, list_err_done = 0;
  int unsigned tracked = 0, behind_open = 0, doomed = 0;

  // Completions handed to the tracker, decisions behind its open writes, and completions doomed
  // by a tracked write that failed
  always @(posedge clk_i) begin
    tracked += u_ring.track_take + u_list.track_take + u_ring_err.track_take
        + u_list_err.track_take;
    behind_open += (u_ring.dut.c_fire && u_ring.dut.snapshot.open != '0)
        + (u_list.dut.c_fire && u_list.dut.snapshot.open != '0);
    doomed += u_ring_err.done_valid && u_ring_err.done.complete && !u_ring_err.done.track
        && u_ring_err.entry_doomed_q[u_ring_err.done.entry];
  end

  always @(posedge clk_i) begin
    if (u_list.done_valid && u_list.done.complete && u_list.opcode_q[u_list.done.entry] == OP_DEQ_PTR
        && u_list.done.status == ST_OK) begin
      list_deq_ok++;
    end
    if (u_list.done_valid && u_list.done.park && u_list.done.status == ST_FULL) list_full++;
    if (u_ring_err.done_valid && u_ring_err.done.status == ST_MEM_ERROR) ring_err_done++;
    if (u_list_err.done_valid && u_list_err.done.status == ST_MEM_ERROR
        && !u_list_err.done.faulted) begin
      if (!u_list_err.faulted_q) list_err_done++;
    end
    if (u_ring.done_valid && u_ring.done.complete && u_ring.opcode_q[u_ring.done.entry] == OP_DEQ_PTR
        && u_ring.done.status == ST_OK) begin
      ring_deq_ok++;
    end
  end

  // The harness resets on its first edges. A pulse ahead of the first edge resets the flops
  // before any assertion samples them.
  initial begin
    force u_ring.rst_ni = 1'b1;
    force u_list.rst_ni = 1'b1;
    force u_ring_err.rst_ni = 1'b1;
    force u_list_err.rst_ni = 1'b1;
    force u_ring.rsp_valid_q = 1'b0;
    force u_list.rsp_valid_q = 1'b0;
    force u_ring_err.rsp_valid_q = 1'b0;
    force u_list_err.rsp_valid_q = 1'b0;
    #2;
    release u_ring.rst_ni;
    release u_list.rst_ni;
    release u_ring_err.rst_ni;
    release u_list_err.rst_ni;
    #5;
    release u_ring.rsp_valid_q;
    release u_list.rsp_valid_q;
    release u_ring_err.rsp_valid_q;
    release u_list_err.rsp_valid_q;
  end

  initial begin
    // The ring starts near the wrap of its indices, and the buffers are distinct on tile 0
    start_index = 32'hffff_fffd;
    initial_count = 3'd2;
    pool_count = 3'd3;
    initial_ring = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    for (int i = 0; i < 4; i++) initial_buffers[i] = 64'h1000 + 64'(i) * 64'h800;
    issue = '0;
    choice = '0;
    value = '0;
    held_pick = '0;
    mem_error = '0;
    mem_wait = '0;
    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk_i);
      for (int h = 0; h < 4; h++) begin
        issue[h] = $urandom_range(0, 3) != 0;
        choice[h] = 2'($urandom_range(0, 3));
        value[h] = {$urandom, $urandom};
        held_pick[h] = 2'($urandom_range(0, 3));
      end

      // The ring faults late in the run, and the list sees errors on its link reads, which leave
      // the list as it was
      mem_error[2] = c > Cycles / 2 && $urandom_range(0, 999) == 0;
      mem_error[3] = !u_list_err.write_owed_q && !u_list_err.mem_req.write
          && u_list_err.mem_req.addr[35:8] == 28'h3 && $urandom_range(0, 99) == 0;

      for (int h = 0; h < 4; h++) mem_wait[h] = $urandom_range(0, 2) == 0;
    end
    $display("ring dequeues %0d, list dequeues %0d, list enqueues refused FULL %0d", ring_deq_ok,
             list_deq_ok, list_full);
    $display("errors seen: ring %0d, list %0d; faulted: ring %0d, list %0d", ring_err_done,
             list_err_done, u_ring_err.faulted_q, u_list_err.faulted_q);
    $display("tracked completions %0d, decisions behind an open write %0d, doomed completions %0d",
             tracked, behind_open, doomed);
    if (ring_deq_ok == 0 || list_deq_ok == 0 || list_full == 0) begin
      $error("the harnesses did not reach dequeues and a full list");
    end else if (!u_ring_err.faulted_q || list_err_done == 0) begin
      $error("the error harnesses did not reach a fault and a failed list access");
    end else if (tracked == 0 || behind_open == 0) begin
      $error("the harnesses did not hand completions to the tracker or decide behind its writes");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
