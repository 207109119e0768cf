// Proof harness for the ordering table at the tiny size, with an execute model that may do anything
//
// Two commands of one handle are picked by free mark inputs as they arrive (A, then a later B), so
// the order check needs no arrival numbers and holds for runs of any length.
module aln_order_table_fv
  import aln_pkg::*;
(
    input logic              clk_i,
    input logic              alloc_valid_i,
    input logic              alloc_handle_i,
    input logic        [2:0] alloc_kind_i,
    input logic        [1:0] alloc_budget_i,
    input logic              disp_ready_i,
    input logic              hold_valid_i,
    input logic              hold_set_i,
    input logic              done_valid_i,
    input aln_ot_idx_t       done_entry_i,
    input logic              done_release_i,
    input logic              done_complete_i,
    input logic              done_await_i,
    input logic              done_park_i,
    input logic        [4:0] done_wake_i,
    input logic              done_list_i,
    input logic        [1:0] done_bound_i,
    input logic              move_valid_i,
    input aln_ot_idx_t       move_entry_i,
    input logic              result_ready_i,
    input logic        [1:0] mark_i
);

  localparam int unsigned Entries = OtEntries;

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Marks of the two watched commands, in operand0 and the slot
  logic a_seen_q, b_seen_q, a_handle_q;
  logic mark_a, mark_b;
  aln_cmd_t alloc_cmd;
  logic alloc_ready;

  assign mark_a = mark_i == 2'b01 && !a_seen_q;
  assign mark_b = mark_i == 2'b10 && a_seen_q && !b_seen_q && alloc_handle_i == a_handle_q;

  always_comb begin
    alloc_cmd = '0;
    unique case (alloc_kind_i)
      3'd0: alloc_cmd.opcode = OP_FETCH_ADD;
      3'd1: alloc_cmd.opcode = OP_ENQ;
      3'd2: alloc_cmd.opcode = OP_ENQ_PTR;
      3'd3: alloc_cmd.opcode = OP_DESC_INVALIDATE;
      default: alloc_cmd.opcode = OP_SEM_WAIT;
    endcase
    alloc_cmd.handle = alloc_handle_i ? aln_gaddr_t'(64) : '0;
    alloc_cmd.wait_budget = WaitBudgetWidth'(alloc_budget_i);
    alloc_cmd.operand0 = {62'd0, mark_b, mark_a};
    alloc_cmd.slot = {2'd0, mark_b, mark_a};
  end

  logic disp_valid, result_valid, idle_valid;
  aln_op_t disp;
  aln_result_t result;
  aln_done_t done;
  aln_move_done_t move_done;

  always_comb begin
    done = '0;
    done.entry = done_entry_i;
    done.release_token = done_release_i;
    done.complete = done_complete_i;
    done.await_second = done_await_i;
    done.park = done_park_i;
    done.wake = done_wake_i;
    done.wait_list = done_list_i ? WAIT_SEM : WAIT_DEQ;
    done.status = ST_EMPTY;
    done.result1 = 64'(done_bound_i);
    move_done = '0;
    move_done.entry = move_entry_i;
  end

  aln_order_table u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .quota_i            ('0),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_i            (alloc_cmd),
      .alloc_ready_o      (alloc_ready),
      .free_valid_o       (),
      .free_domain_o      (),
      .free_engine_o      (),
      .free_tracked_o     (),
      .free_take_o        (),
      .vacate_o           (),
      .vacate_take_o      (),
      .park_valid_o       (),
      .park_domain_o      (),
      .unpark_valid_o     (),
      .unpark_domain_o    (),
      .occupancy_o        (),
      .disp_valid_o       (disp_valid),
      .disp_o             (disp),
      .disp_ready_i       (disp_ready_i),
      .idle_valid_o       (idle_valid),
      .idle_handle_o      (),
      .hold_valid_i       (hold_valid_i),
      .hold_set_i         (hold_set_i),
      .atomic_done_valid_i(1'b0),
      .atomic_done_i      ('0),
      .queue_done_valid_i (done_valid_i),
      .queue_done_i       (done),
      .graph_done_valid_i (1'b0),
      .graph_done_i       ('0),
      .maint_done_valid_i (1'b0),
      .maint_done_i       ('0),
      .desc_done_valid_i  (1'b0),
      .desc_done_i        ('0),
      .move_done_valid_i  (move_valid_i),
      .move_done_i        (move_done),
      .result_valid_o     (result_valid),
      .result_o           (result),
      .result_ready_i     (result_ready_i),
      .track_room_o       (),
      .watch_handle_i     ('0),
      .watch_o            (),
      .take_dep_i         ('0),
      .entry_deps_i       ('0),
      .queue_req_valid_i  (1'b0),
      .queue_req_i        ('0),
      .queue_req_ready_o  (),
      .mem_req_valid_o    (),
      .mem_req_o          (),
      .mem_req_ready_i    (1'b0),
      .mem_rsp_valid_i    (1'b0),
      .mem_rsp_i          ('0),
      .mem_rsp_ready_o    (),
      .queue_rsp_valid_o  (),
      .queue_rsp_o        (),
      .queue_rsp_ready_i  (1'b0),
      .fault_valid_o      (),
      .fault_handle_o     (),
      .err_valid_o        (),
      .err_o              ()
  );

  // What the execute side has seen
  logic [Entries-1:0] holding_q, out_q, awaiting_q, entry_handle_q;
  logic a_live_q, a_first_q, b_desc_q;
  logic disp_a, disp_b, result_a;
  logic disp_fire, result_fire, alloc_fire;

  assign disp_fire = disp_valid && disp_ready_i;
  assign result_fire = result_valid && result_ready_i;
  assign alloc_fire = alloc_valid_i && alloc_ready;
  assign disp_a = disp_fire && disp.cmd.operand0[0];
  assign disp_b = disp_fire && disp.cmd.operand0[1];
  assign result_a = result_fire && result.slot[0];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      a_seen_q       <= 1'b0;
      b_seen_q       <= 1'b0;
      a_handle_q     <= 1'b0;
      a_live_q       <= 1'b0;
      a_first_q      <= 1'b0;
      b_desc_q       <= 1'b0;
      holding_q      <= '0;
      out_q          <= '0;
      awaiting_q     <= '0;
      entry_handle_q <= '0;
    end else begin
      if (alloc_fire && mark_a) begin
        a_seen_q   <= 1'b1;
        a_handle_q <= alloc_handle_i;
        a_live_q   <= 1'b1;
      end
      if (alloc_fire && mark_b) begin
        b_seen_q <= 1'b1;
        b_desc_q <= (alloc_kind_i == 3'd3);
      end
      if (result_a) begin
        a_live_q <= 1'b0;
      end
      if (disp_a && disp.phase == PHASE_FIRST) begin
        a_first_q <= 1'b1;
      end
      if (done_valid_i) begin
        if (done_complete_i || done_park_i || done_await_i) begin
          out_q[done_entry_i] <= 1'b0;
        end
        holding_q[done_entry_i] <= 1'b0;
        if (done_await_i && !done_complete_i && !done_park_i) begin
          awaiting_q[done_entry_i] <= 1'b1;
        end
      end
      if (move_valid_i) begin
        awaiting_q[move_entry_i] <= 1'b0;
      end
      if (disp_fire) begin
        holding_q[disp.entry]      <= 1'b1;
        out_q[disp.entry]          <= 1'b1;
        entry_handle_q[disp.entry] <= disp.cmd.handle[6];
      end
    end
  end

  // The execute side answers only operations it holds
  always_comb begin
    if (rst_n) begin
      assume (!done_valid_i || out_q[done_entry_i]);
      assume (!done_valid_i || !done_park_i || holding_q[done_entry_i]);
      assume (!done_valid_i || !(done_release_i || done_await_i) || holding_q[done_entry_i]);
      assume (!(done_valid_i && disp_fire && disp.entry == done_entry_i));
      assume (!move_valid_i || awaiting_q[move_entry_i]);
      assume (!(move_valid_i && done_valid_i && move_entry_i == done_entry_i));
    end
  end

  // Properties
  logic token_clash, order_break;

  always_comb begin
    token_clash = 1'b0;
    for (int a = 0; a < Entries; a++) begin
      for (int b = a + 1; b < Entries; b++) begin
        token_clash |= holding_q[a] && holding_q[b] && entry_handle_q[a] == entry_handle_q[b];
      end
    end
    order_break = disp_b && disp.phase == PHASE_FIRST && !b_desc_q && a_live_q && !a_first_q;
  end

  // Reachability within the proof's bound: a handle passes its token on, and a second phase is
  // dispatched
  logic [1:0] firsts_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      firsts_q <= '0;
    end else if (disp_fire && disp.phase == PHASE_FIRST && !disp.cmd.handle[6]
                 && firsts_q != 2'd3) begin
      firsts_q <= firsts_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      handle_passes_token : cover (firsts_q == 2'd2);
      second_dispatched : cover (disp_fire && disp.phase == PHASE_SECOND);
    end
  end

`ifdef FV_WAKE_COVER
  // A parked entry woken and dispatched again lies past the proof's bound, so only the hand-run
  // measurement in measure/ covers it
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      wake_dispatched : cover (disp_fire && disp.phase == PHASE_WAKE);
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      one_token_per_handle : assert (!token_clash);
      first_phases_in_order : assert (!order_break);
      no_dispatch_while_held : assert (!(disp_fire && holding_q[disp.entry]));
    end
  end

endmodule
