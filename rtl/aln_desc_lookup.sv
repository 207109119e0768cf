// Lookup pipeline of the descriptor cache
//
// A dispatch reads the tag row and matches the forwarding entries and the spare line in the first
// stage, and decides in the second. A line held in a forwarding entry or in the spare line leaves
// for the execute units from the second stage, a bank hit reads its bank and leaves from the third,
// and a miss goes to the miss registers. Replays of filled misses share the output buffer.
module aln_desc_lookup
  import aln_pkg::*;
  import aln_desc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    disp_valid_i,
    input  aln_op_t disp_i,
    output logic    disp_ready_o,
    input  logic    victim_block_i,

    input logic      [DcSets-1:0][DcWays-1:0] tag_valid_i,
    input logic      [DcSets-1:0][DcWays-1:0] tag_faulted_i,
    input tag_t      [DcSets-1:0][DcWays-1:0] tag_handle_i,
    input logic                               ex_valid_i,
    input logic                               ex_faulted_i,
    input tag_t                               ex_handle_i,
    input aln_line_t                          ex_line_i,

    input logic      [ForwardEntries-1:0] fwd_valid_i,
    input logic      [ForwardEntries-1:0] fwd_pend_i,
    input loc_t      [ForwardEntries-1:0] fwd_loc_i,
    input tag_t      [ForwardEntries-1:0] fwd_handle_i,
    input logic      [ForwardEntries-1:0] fwd_new_i,
    input aln_line_t [ForwardEntries-1:0] fwd_line_i,
    input logic                           write_credit_i,

    output logic                           s1_valid_o,
    output logic      [    DcSetWidth-1:0] s1_set_o,
    output logic                           s2_valid_o,
    output aln_op_t                        s2_op_o,
    output logic      [    DcSetWidth-1:0] s2_set_o,
    output logic      [ForwardEntries-1:0] s2_fwd_o,
    output logic                           s2_cached_o,
    output loc_t                           s2_loc_o,
    output logic                           s2_miss_o,
    input  logic                           miss_room_i,
    input  logic                           desc_idle_i,
    output logic                           s2_desc_ok_o,
    output logic                           read_req_o,
    input  logic      [        DcWays-1:0] drain_way_i,
    input  logic                           install_any_i,
    input  logic                           snap_pend_i,
    input  loc_t                           snap_loc_i,
    input  aln_line_t [        DcWays-1:0] bank_rdata_i,

    output logic pin_valid_o,
    output loc_t pin_loc_o,
    output loc_t [OtEntries-1:0] ent_loc_o,
    input logic install_go_i,
    input aln_ot_idx_t install_entry_i,
    input loc_t install_loc_i,

    input  logic      replay_valid_i,
    input  aln_op_t   replay_op_i,
    input  aln_line_t replay_line_i,
    output logic      replay_push_o,

    output logic        exec_push_o,
    output logic        exec_line_o,
    output aln_ot_idx_t exec_entry_o,
    output logic        exec_valid_o,
    output aln_exec_t   exec_o,
    input  logic        exec_ready_i
);

  `include "aln_assert.svh"

  logic s1_valid_q;
  aln_op_t s1_op_q;
  logic [DcSetWidth-1:0] s1_set_q;
  logic s2_valid_q;
  aln_op_t s2_op_q;
  logic [DcSetWidth-1:0] s2_set_q;
  logic [DcWays-1:0] s2_row_valid_q;
  tag_t [DcWays-1:0] s2_row_handle_q;
  logic [ForwardEntries-1:0] s2_fwd_q;
  logic [ForwardEntries-1:0] s2_fwd;
  logic s2_ex_hit_q;
  logic s3_valid_q;
  aln_op_t s3_op_q;
  logic [WayWidth-1:0] s3_way_q;
  logic s3_faulted_q;
  logic s3_have_q;
  aln_line_t s3_line_q;
  loc_t [OtEntries-1:0] ent_loc_q;
  logic s1_adv;
  logic s1_load;
  logic s2_adv;
  logic s3_push;
  logic [ForwardEntries-1:0] s1_fwd_match;
  logic s1_ex_match;
  logic [DcWays-1:0] s2_hit_way;
  logic s2_hit;
  logic s2_cached;
  logic s2_faulted;
  logic s2_fwd_hit;
  logic [WayWidth-1:0] s2_way;
  loc_t s2_loc;
  logic s2_is_desc;
  logic s2_is_line;
  logic s2_push_req;
  logic s2_push_ok;
  logic s2_read_ok;
  logic s2_read_go;
  logic s2_miss;
  logic s2_miss_ok;
  logic s2_desc_ok;
  logic read_room;
  aln_line_t s2_line;
  logic replay_push;
  logic exec_push;
  logic exec_full;
  logic exec_empty;
  aln_exec_t exec_in;
  logic exec_in_faulted;
  aln_line_t exec_in_line;
  logic [1:0] exec_count;
  logic exec_count_unused;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: tag row and forwarding match

  assign s1_adv = s1_valid_q && (!s2_valid_q || s2_adv);
  assign disp_ready_o = (!s1_valid_q || s1_adv) && !victim_block_i;
  assign s1_load = (!s1_valid_q || s1_adv) && disp_valid_i && !victim_block_i;

  always_comb begin
    for (int i = 0; i < ForwardEntries; i++) begin
      s1_fwd_match[i] = fwd_valid_i[i] && fwd_handle_i[i] == tag_of(s1_op_q.cmd.handle);
    end
  end

  assign s1_ex_match = ex_valid_i && ex_handle_i == tag_of(s1_op_q.cmd.handle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q    <= '0;
      s1_set_q   <= '0;
    end else begin
      if (s1_load) begin
        s1_valid_q <= 1'b1;
        s1_op_q    <= disp_i;
        s1_set_q   <= dc_set_of(disp_i.cmd.handle);
      end else if (s1_adv) begin
        s1_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: hit decision

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q      <= 1'b0;
      s2_op_q         <= '0;
      s2_set_q        <= '0;
      s2_row_valid_q  <= '0;
      s2_row_handle_q <= '0;
      s2_fwd_q        <= '0;
      s2_ex_hit_q     <= 1'b0;
    end else begin
      if (s1_adv) begin
        s2_valid_q      <= 1'b1;
        s2_op_q         <= s1_op_q;
        s2_set_q        <= s1_set_q;
        s2_row_valid_q  <= tag_valid_i[s1_set_q];
        s2_row_handle_q <= tag_handle_i[s1_set_q];
        s2_fwd_q        <= s1_fwd_match;
        s2_ex_hit_q     <= s1_ex_match;
      end else begin
        s2_fwd_q <= s2_fwd;
        if (s2_adv) begin
          s2_valid_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      s2_hit_way[w] = s2_row_valid_q[w] && s2_row_handle_q[w] == tag_of(s2_op_q.cmd.handle);
    end
    s2_way = '0;
    for (int w = DcWays - 1; w >= 0; w--) begin
      if (s2_hit_way[w]) begin
        s2_way = WayWidth'(w);
      end
    end
  end

  // A forwarding entry that was replaced in the cycle of the stage 1 match no longer matches,
  // and the op reads its line from the bank, where the old line has drained
  assign s2_fwd = s2_fwd_q & ~fwd_new_i;

  assign s2_hit = |s2_hit_way;
  assign s2_cached = s2_hit || s2_ex_hit_q;
  assign s2_fwd_hit = |s2_fwd;
  assign s2_loc = '{extra: s2_ex_hit_q, set: s2_set_q, way: s2_way};
  assign s2_faulted = s2_ex_hit_q ? ex_faulted_i : tag_faulted_i[s2_set_q][s2_way];
  assign s2_is_desc = is_desc_op(s2_op_q.cmd.opcode);
  assign s2_is_line = uses_line(s2_op_q.cmd.opcode) && !s2_is_desc;

  always_comb begin
    s2_line = s2_ex_hit_q ? ex_line_i : '0;
    for (int i = 0; i < ForwardEntries; i++) begin
      if (s2_fwd[i]) begin
        s2_line = fwd_line_i[i];
      end
    end
  end

  // The bank path owns the output buffer for the cycle when stage 3 holds an operation
  assign s2_push_req = s2_valid_q && (!s2_is_line || (s2_cached && (s2_fwd_hit || s2_ex_hit_q)))
                       && !s2_is_desc;
  assign s2_push_ok = s2_push_req && !s3_valid_q && !replay_valid_i && !exec_full
                      && (!s2_is_line || write_credit_i);
  // The bank read is asked for by every line op outside the spare line, a miss or a forward hit
  // included, so that the request leaves ahead of the tag compare. A granted read is taken only
  // on a bank hit without a forward hit and with room in stage 3, and an untaken read has no
  // effect. The grant is worked out here from the same requests that the banks see, rather
  // than taken from the banks.
  assign read_req_o = s2_valid_q && s2_is_line && !s2_ex_hit_q;
  assign s2_read_ok = read_req_o && read_free_of(
      drain_way_i,
      install_any_i,
      install_loc_i.extra,
      install_loc_i.way,
      snap_pend_i,
      snap_loc_i,
      fwd_valid_i,
      fwd_pend_i,
      fwd_loc_i,
      s2_way
  );
  assign s2_read_go = s2_read_ok && s2_hit && read_room && !s2_fwd_hit;
  // A miss that finds every miss register busy moves to the miss queue instead of stalling
  // stage 2. Hits behind it must keep flowing, because their chains may be what pins the set
  // that a waiting miss needs.
  assign s2_miss = s2_valid_q && s2_is_line && !s2_cached;
  assign s2_miss_ok = s2_miss && miss_room_i;
  assign s2_desc_ok = s2_valid_q && s2_is_desc && desc_idle_i;
  assign s2_adv = s2_push_ok || s2_read_go || s2_miss_ok || s2_desc_ok;

  // Pin the line from its first dispatch
  assign pin_valid_o = s2_adv && s2_cached && (s2_is_line || s2_is_desc)
                       && s2_op_q.cmd.opcode != OP_FLUSH_ALL;
  assign pin_loc_o = s2_loc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_loc_q <= '0;
    end else begin
      if (pin_valid_o) begin
        ent_loc_q[s2_op_q.entry] <= s2_loc;
      end
      if (install_go_i) begin
        ent_loc_q[install_entry_i] <= install_loc_i;
      end
    end
  end

  assign ent_loc_o = ent_loc_q;
  assign s1_valid_o = s1_valid_q;
  assign s1_set_o = s1_set_q;
  assign s2_valid_o = s2_valid_q;
  assign s2_op_o = s2_op_q;
  assign s2_set_o = s2_set_q;
  // Forward locks the registered match, without the drop of an entry replaced as the match was
  // made. That entry is pending in this cycle, which already keeps it from replacement.
  assign s2_fwd_o = s2_fwd_q;
  assign s2_miss_o = s2_miss;
  assign s2_cached_o = s2_cached;
  assign s2_loc_o = s2_loc;
  assign s2_desc_ok_o = s2_desc_ok;

  // ---------------------------------------------------------------------------------------------
  // Stage 3: bank read data

  assign s3_push = s3_valid_q && !exec_full && write_credit_i;
  assign read_room = !s3_valid_q || s3_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      s3_op_q      <= '0;
      s3_way_q     <= '0;
      s3_faulted_q <= 1'b0;
      s3_have_q    <= 1'b0;
    end else begin
      if (s2_read_go) begin
        s3_valid_q   <= 1'b1;
        s3_op_q      <= s2_op_q;
        s3_way_q     <= s2_way;
        s3_faulted_q <= s2_faulted;
        s3_have_q    <= 1'b0;
      end else if (s3_push) begin
        s3_valid_q <= 1'b0;
      end else if (s3_valid_q) begin
        s3_have_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && !s3_have_q) begin
      s3_line_q <= bank_rdata_i[s3_way_q];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Exec output buffer

  // The line and the fault flag have selects of their own, so the bank read data and the fault
  // flags reach only the buffer and not the entry and line flag that forward takes
  always_comb begin
    exec_in = '0;
    if (s3_valid_q) begin
      exec_in.op         = s3_op_q;
      exec_in.line_valid = 1'b1;
    end else if (replay_valid_i) begin
      exec_in.op         = replay_op_i;
      exec_in.line_valid = 1'b1;
    end else begin
      exec_in.op         = s2_op_q;
      exec_in.line_valid = s2_is_line;
    end
    exec_in.faulted = exec_in_faulted;
    exec_in.line    = exec_in_line;
  end

  always_comb begin
    if (s3_valid_q) begin
      exec_in_faulted = s3_faulted_q;
      exec_in_line    = s3_have_q ? s3_line_q : bank_rdata_i[s3_way_q];
    end else if (replay_valid_i) begin
      exec_in_faulted = 1'b0;
      exec_in_line    = replay_line_i;
    end else begin
      exec_in_faulted = s2_is_line && s2_faulted;
      exec_in_line    = s2_is_line ? s2_line : '0;
    end
  end

  assign replay_push = replay_valid_i && !s3_valid_q && !exec_full && write_credit_i;
  assign exec_push   = s3_push || replay_push || s2_push_ok;

  // The head sits in fixed flops, because the line fans out to every execute unit and the queue
  // manager's first stage adds on it in the same cycle
  aln_fifo #(
      .Width($bits(aln_exec_t)),
      .Depth(2),
      .HeadFlop(1'b1)
  ) u_exec_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (exec_push),
      .data_i (exec_in),
      .full_o (exec_full),
      .pop_i  (exec_valid_o && exec_ready_i),
      .data_o (exec_o),
      .empty_o(exec_empty),
      .count_o(exec_count)
  );

  assign exec_valid_o = !exec_empty;
  assign exec_count_unused = ^exec_count;
  assign replay_push_o = replay_push;
  assign exec_push_o = exec_push;
  assign exec_line_o = exec_in.line_valid;
  assign exec_entry_o = exec_in.op.entry;

  // ---------------------------------------------------------------------------------------------
  // Assertions

  `ALN_ASSERT_STABLE(ExecStable_A, exec_valid_o, exec_ready_i, exec_o)
  `ALN_ASSERT(OnePathToExec_A, $onehot0({s3_push, replay_push, s2_push_ok}))
  `ALN_ASSERT_KNOWN(DispReadyKnown_A, disp_ready_o)
  `ALN_ASSERT_KNOWN(ExecValidKnown_A, exec_valid_o)

  `ALN_COVER(ForwardHit_C, s2_push_ok && s2_is_line && s2_fwd_hit)
  `ALN_COVER(BankHit_C, s2_read_go)
  `ALN_COVER(ReadNotTaken_C, s2_read_ok && !s2_read_go)

endmodule
