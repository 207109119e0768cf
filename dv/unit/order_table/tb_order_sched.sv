// Directed cases of the token scheduler alone, chosen by +CASE=
module tb_order_sched;
  import aln_pkg::*;

  localparam int unsigned Entries = 4;
  localparam int unsigned Watchdog = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Entry states as the table shows them, one handle for every entry
  typedef enum int {
    StFree,
    StChain,
    StExec,
    StFlight,
    StParked,
    StWoken
  } st_e;

  st_e state[Entries];
  aln_wait_e list[Entries];

  logic [Entries-1:0][Entries-1:0] same, older_col;
  logic [Entries-1:0] chain, exec, woken, waiting, zero;
  logic [Entries-1:0][4:0] flight_wake;
  aln_wait_e [Entries-1:0] wait_list;
  logic [Entries-1:0][XferLenWidth-1:0] xfer_bytes;
  logic pick, fire, disp_valid;
  aln_ot_idx_t pick_idx, fire_idx;
  aln_phase_e pick_phase;
  aln_op_t disp;

  aln_order_sched #(
      .Entries(Entries)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .same_i        (same),
      .older_col_i   (older_col),
      .chain_i       (chain),
      .exec_i        (exec),
      .flight_wake_i (flight_wake),
      .wait_list_i   (wait_list),
      .await_i       (zero),
      .second_i      (zero),
      .woken_i       (woken),
      .wake_pending_i(zero),
      .wake_arrive_i (zero),
      .waiting_i     (waiting),
      .release_i     (zero),
      .strict_i      (zero),
      .hold_i        (zero),
      .block_i       (zero),
      .no_standby_i  (zero),
      .xfer_error_i  (zero),
      .xfer_bytes_i  (xfer_bytes),
      .alloc_i       (1'b0),
      .alloc_idx_i   ('0),
      .alloc_cmd_i   ('0),
      .pick_o        (pick),
      .pick_idx_o    (pick_idx),
      .pick_phase_o  (pick_phase),
      .fire_o        (fire),
      .fire_idx_o    (fire_idx),
      .disp_valid_o  (disp_valid),
      .disp_o        (disp),
      .disp_ready_i  (1'b1)
  );

  // Entries arrive in index order, and an entry is not in its own row of same
  always_comb begin
    zero = '0;
    xfer_bytes = '0;
    for (int i = 0; i < Entries; i++) begin
      chain[i]   = state[i] == StChain;
      exec[i]    = state[i] == StExec;
      // A read in flight holds the wake of the list that its own list of waiters names
      flight_wake[i] = (state[i] == StFlight) ? 5'd1 << list[i] : '0;
      wait_list[i] = list[i];
      woken[i]   = state[i] == StWoken;
      waiting[i] = state[i] inside {StParked, StWoken};
      for (int j = 0; j < Entries; j++) begin
        same[i][j] = i != j && state[i] != StFree && state[j] != StFree;
        older_col[i][j] = j < i && state[j] != StFree;
      end
    end
  end

  int errors = 0;
  int picked[$];
  aln_phase_e picked_phase[$];

  // One cycle: the pick is read before the edge and taken into the states after it
  task automatic step();
    bit took;
    int index;
    @(negedge clk);
    took = pick;
    index = int'(pick_idx);
    if (took) begin
      picked.push_back(index);
      picked_phase.push_back(pick_phase);
    end
    @(posedge clk);
    #1;
    if (took) state[index] = StExec;
  endtask

  task automatic restart();
    rst_n = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      state[i] = StFree;
      list[i]  = WAIT_POOL_PUSH;
    end
    picked.delete();
    picked_phase.delete();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // A read that released the token early, and a new operation behind it. Without waiters, or with
  // waiters only on a list that the read does not wake, the new operation goes at once.
  task automatic case_flight_quiet(bit other_waiter);
    restart();
    if (other_waiter) begin
      state[1] = StParked;
      list[1]  = WAIT_DEQ;
    end
    state[0] = StFlight;
    state[2] = StChain;
    repeat (6) step();
    if (picked.size() != 1 || picked[0] != 2) begin
      $error("the new operation was not picked beside a read in flight, waiter on another list %0b",
             other_waiter);
      errors++;
    end
  endtask

  // A POOL_POP in flight whose response wakes a parked POOL_PUSH. The new POOL_PUSH behind it
  // waits for the response, and the woken push goes first.
  task automatic case_flight_wake();
    restart();
    state[1] = StParked;
    state[0] = StFlight;
    state[2] = StChain;
    repeat (30) step();
    if (picked.size() != 0) begin
      $error("entry %0d was picked while the read that may wake entry 1 was out", picked[0]);
      errors++;
    end

    // Response with the wake
    state[0] = StFree;
    state[1] = StWoken;
    repeat (6) step();
    if (picked.size() == 0 || picked[0] != 1 || picked_phase[0] != PHASE_WAKE) begin
      $error("the woken waiter was not picked first after the response");
      errors++;
    end

    // The woken push completes, then the new one runs
    state[1] = StFree;
    repeat (6) step();
    if (picked.size() != 2 || picked[1] != 2) begin
      $error("the new operation was not picked after the woken waiter");
      errors++;
    end
  endtask

  initial begin
    string name;
    for (int i = 0; i < Entries; i++) begin
      state[i] = StFree;
      list[i]  = WAIT_POOL_PUSH;
    end
    if (!$value$plusargs("CASE=%s", name)) name = "flight_wake";
    case (name)
      "flight_wake": begin
        case_flight_quiet(1'b0);
        case_flight_quiet(1'b1);
        case_flight_wake();
      end
      default: $fatal(1, "unknown case %s", name);
    endcase
    repeat (5) @(negedge clk);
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
