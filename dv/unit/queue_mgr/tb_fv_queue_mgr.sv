// Runs the queue manager proof harness, ring and list, on random inputs so its properties are
// also checked in simulation
module tb_fv_queue_mgr;
  import aln_pkg::*;

  localparam int unsigned Cycles = 200000;

  logic clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic [31:0] start_index;
  logic [3:0][63:0] initial_buffers;
  logic [1:0] issue;
  logic [1:0][1:0] choice;
  logic [1:0][63:0] value;
  logic [1:0][1:0] held_pick;

  fv_queue_mgr #(
    .List(1'b0)
  ) u_ring (
    .clk_i          (clk_i),
    .start_index    (start_index),
    .initial_buffers(initial_buffers),
    .issue          (issue[0]),
    .choice         (choice[0]),
    .value          (value[0]),
    .held_pick      (held_pick[0])
  );

  fv_queue_mgr #(
    .List(1'b1)
  ) u_list (
    .clk_i          (clk_i),
    .start_index    (start_index),
    .initial_buffers(initial_buffers),
    .issue          (issue[1]),
    .choice         (choice[1]),
    .value          (value[1]),
    .held_pick      (held_pick[1])
  );

  // Operations seen by each harness, by opcode and status
  int unsigned list_deq_ok = 0, list_full = 0, ring_deq_ok = 0;

  always @(posedge clk_i) begin
    if (u_list.done_valid && u_list.done.complete && u_list.opcode_q[u_list.done.entry] == OP_DEQ_PTR
        && u_list.done.status == ST_OK) begin
      list_deq_ok++;
    end
    if (u_list.done_valid && u_list.done.park && u_list.done.status == ST_FULL) list_full++;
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
    force u_ring.mem_rsp_valid = 1'b0;
    force u_list.mem_rsp_valid = 1'b0;
    #2;
    release u_ring.rst_ni;
    release u_list.rst_ni;
    #5;
    release u_ring.mem_rsp_valid;
    release u_list.mem_rsp_valid;
  end

  initial begin
    // The ring starts near the wrap of its indices, and the buffers are distinct on tile 0
    start_index = 32'hffff_fffd;
    for (int i = 0; i < 4; i++) initial_buffers[i] = 64'h1000 + 64'(i) * 64'h800;
    issue = '0;
    choice = '0;
    value = '0;
    held_pick = '0;
    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk_i);
      for (int h = 0; h < 2; h++) begin
        issue[h] = $urandom_range(0, 3) != 0;
        choice[h] = 2'($urandom_range(0, 3));
        value[h] = {$urandom, $urandom};
        held_pick[h] = 2'($urandom_range(0, 3));
      end
    end
    $display("ring dequeues %0d, list dequeues %0d, list enqueues refused FULL %0d", ring_deq_ok,
             list_deq_ok, list_full);
    if (ring_deq_ok == 0 || list_deq_ok == 0 || list_full == 0) begin
      $error("the harnesses did not reach dequeues and a full list");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
