// Forwarding entries of the descriptor cache
//
// Line writes from the atomic and queue units land in four entries that hold the most recently
// written lines, so the next op on a hot handle skips the SRAM. An entry stays pending until it
// drains to its bank, one entry per way per cycle. A credit count of line ops still to write keeps
// a burst of writes from finding every entry pending.
module aln_desc_forward
  import aln_pkg::*;
  import aln_desc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_done_t atomic_done_i,
    input logic atomic_done_valid_i,
    input loc_t drop_loc_i,
    input logic drop_valid_i,
    input loc_t [OtEntries-1:0] ent_loc_i,
    input logic ex_free_i,
    input tag_t ex_handle_i,
    input logic exec_line_i,
    input aln_ot_idx_t exec_entry_i,
    input logic exec_push_i,
    input aln_done_t queue_done_i,
    input logic queue_done_valid_i,
    input logic [ForwardEntries-1:0] s2_fwd_i,
    input logic s2_valid_i,
    input tag_t [DcSets-1:0][DcWays-1:0] tag_handle_i,
    input logic victim_extra_i,
    input logic victim_reserve_i,
    input logic [DcSetWidth-1:0] victim_set_i,
    input logic [WayWidth-1:0] victim_way_i,
    output logic drain_extra_o,
    output logic [FwdIdxWidth-1:0] drain_extra_idx_o,
    output logic [DcWays-1:0][FwdIdxWidth-1:0] drain_idx_o,
    output logic [DcWays-1:0] drain_way_o,
    output logic [DoneSources-1:0] fault_valid_o,
    output tag_t [ForwardEntries-1:0] fwd_handle_o,
    output aln_line_t [ForwardEntries-1:0] fwd_line_o,
    output loc_t [ForwardEntries-1:0] fwd_loc_o,
    output logic [ForwardEntries-1:0] fwd_new_o,
    output logic [ForwardEntries-1:0] fwd_pend_o,
    output logic [ForwardEntries-1:0] fwd_valid_o,
    output logic write_credit_o,
    output loc_t [DoneSources-1:0] write_loc_o,
    output logic [DoneSources-1:0] write_valid_o
);

  `include "aln_assert.svh"

aln_done_t [DoneSources-1:0] done_in;
  logic [DoneSources-1:0] done_in_valid;
  logic exec_open;
  logic [OtEntries-1:0][ForwardEntries-1:0] ent_hit;
  logic [ForwardEntries-1:0] fwd_free;
  logic [ForwardEntries-1:0] fwd_kill;
  logic [ForwardEntries-1:0] fwd_lock;
  logic [ForwardEntries-1:0][ForwardEntries-1:0] fwd_newer_d;
  logic [ForwardEntries-1:0][ForwardEntries-1:0] fwd_newer_q;
  logic [ForwardEntries-1:0][FwdIdxWidth-1:0] fwd_older_free;
  logic [OpenCountWidth-1:0] open_count_q;
  logic [PendCountWidth-1:0] pend_count;
  logic [DoneSources-1:0][ForwardEntries-1:0] write_alloc;
  logic [DoneSources-1:0][FwdIdxWidth-1:0] write_before;
  logic [DoneSources-1:0] write_need;
  logic [DoneSources-1:0][ForwardEntries-1:0] pick_alloc_q;
  tag_t [DoneSources-1:0] pick_handle;
  loc_t [DoneSources-1:0] pick_loc_q;
  logic [DoneSources-1:0] write_close;
  logic [DoneSources-1:0] write_lost;
  logic [DoneSources-1:0][ForwardEntries-1:0] write_match;
  logic [OtEntries-1:0] write_open_q;
  logic drain_extra;
  logic [FwdIdxWidth-1:0] drain_extra_idx;
  logic [DcWays-1:0][FwdIdxWidth-1:0] drain_idx;
  logic [DcWays-1:0] drain_way;
  logic [DoneSources-1:0] fault_valid;
  tag_t [ForwardEntries-1:0] fwd_handle;
  tag_t [ForwardEntries-1:0] fwd_handle_q;
  aln_line_t [ForwardEntries-1:0] fwd_line_q;
  loc_t [ForwardEntries-1:0] fwd_loc_q;
  logic [ForwardEntries-1:0] fwd_new;
  logic [ForwardEntries-1:0] fwd_new_q;
  logic [ForwardEntries-1:0] fwd_pend_q;
  logic [ForwardEntries-1:0] fwd_valid_q;
  logic write_credit;
  loc_t [DoneSources-1:0] write_loc;
  logic [DoneSources-1:0] write_valid;

  // ---------------------------------------------------------------------------------------------
  // Line write credits

  // Both execute units can write a line in the same cycle while a bank drains one line per
  // cycle, so a burst of writes to one way would overrun the forwarding entries. We count the
  // line ops sent out whose write is still to come, and send a new one only while every such
  // write and every undrained entry can have its own entry, with one spare for the stage 2 lock.
  assign pend_count = PendCountWidth'($countones(fwd_valid_q & fwd_pend_q));

  assign write_credit = (OpenCountWidth + 1)'(open_count_q) + (OpenCountWidth + 1)'(pend_count)
                        < (OpenCountWidth + 1)'(ForwardEntries - 1);
  assign exec_open = exec_push_i && exec_line_i;

  // The write window of an op closes with its token
  for (genvar d = 0; d < DoneSources; d++) begin : gen_close
    assign write_close[d] = done_in_valid[d] && write_open_q[done_in[d].entry]
        && (done_in[d].release_token || done_in[d].complete || done_in[d].park
            || done_in[d].await_second);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_open_q <= '0;
      open_count_q <= '0;
    end else begin
      for (int d = 0; d < DoneSources; d++) begin
        if (write_close[d]) begin
          write_open_q[done_in[d].entry] <= 1'b0;
        end
      end
      if (exec_open) begin
        write_open_q[exec_entry_i] <= 1'b1;
      end
      open_count_q <= open_count_q + OpenCountWidth'(exec_open)
                      - OpenCountWidth'(write_close[0]) - OpenCountWidth'(write_close[1]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line writes into the forwarding entries

  assign done_in = {queue_done_i, atomic_done_i};
  assign done_in_valid = {queue_done_valid_i, atomic_done_valid_i};

  // The line of every ordering entry is compared with the forwarding entries ahead of its done,
  // so a done only selects its row. This keeps the location lookup and the compare off the path
  // from the execute units' done registers.
  for (genvar e = 0; e < OtEntries; e++) begin : gen_hit
    for (genvar i = 0; i < ForwardEntries; i++) begin : gen_fwd
      assign ent_hit[e][i] = fwd_valid_q[i] && fwd_loc_q[i] == ent_loc_i[e];
    end
  end

  for (genvar d = 0; d < DoneSources; d++) begin : gen_write
    assign write_valid[d] = done_in_valid[d] && done_in[d].line_write;
    assign fault_valid[d] = done_in_valid[d] && done_in[d].faulted;
    assign write_loc[d]   = ent_loc_i[done_in[d].entry];
    assign write_match[d] = ent_hit[done_in[d].entry];
    assign write_need[d]  = write_valid[d] && !(|write_match[d]);
  end

  // Replacement takes the least recently written entry that is neither pending nor held by
  // stage 2, so a held forward hit and every undrained write survive. fwd_newer_q[i][j] is set
  // when entry i was written after entry j. A write that needs a new entry takes the free entry
  // with as many older free entries as there are earlier sources that also need one.
  assign fwd_lock = s2_valid_i ? s2_fwd_i : '0;

  always_comb begin
    logic [ForwardEntries-1:0] taken;
    taken = '0;
    for (int d = 0; d < DoneSources; d++) begin
      if (write_valid[d]) begin
        taken |= write_match[d];
      end
    end
    for (int i = 0; i < ForwardEntries; i++) begin
      fwd_free[i] = (!fwd_valid_q[i] || (!fwd_pend_q[i] && !fwd_lock[i])) && !taken[i];
    end
  end

  always_comb begin
    for (int i = 0; i < ForwardEntries; i++) begin
      fwd_older_free[i] =
          FwdIdxWidth'($countones(fwd_free & fwd_newer_q[i] & ~(ForwardEntries'(1) << i)));
    end
  end

  always_comb begin
    logic [FwdIdxWidth-1:0] count;
    count = '0;
    for (int d = 0; d < DoneSources; d++) begin
      write_before[d] = count;
      count += FwdIdxWidth'(write_need[d]);
    end
  end

  always_comb begin
    write_alloc = '0;
    write_lost  = '0;
    for (int d = 0; d < DoneSources; d++) begin
      if (write_valid[d]) begin
        if (|write_match[d]) begin
          write_alloc[d] = write_match[d];
        end else begin
          for (int i = 0; i < ForwardEntries; i++) begin
            write_alloc[d][i] = fwd_free[i] && fwd_older_free[i] == write_before[d];
          end
          write_lost[d] = !(|write_alloc[d]);
        end
      end
    end
  end

  always_comb begin
    fwd_new = '0;
    for (int d = 0; d < DoneSources; d++) begin
      if (!(|write_match[d])) begin
        fwd_new |= write_alloc[d];
      end
    end
  end

  // Written entries become the most recent, a later source after an earlier one
  always_comb begin
    fwd_newer_d = fwd_newer_q;
    for (int d = 0; d < DoneSources; d++) begin
      for (int i = 0; i < ForwardEntries; i++) begin
        if (write_alloc[d][i]) begin
          for (int j = 0; j < ForwardEntries; j++) begin
            if (j != i) begin
              fwd_newer_d[i][j] = 1'b1;
              fwd_newer_d[j][i] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Drain one pending entry per way, writes ahead of every read
  always_comb begin
    drain_way       = '0;
    drain_idx       = '0;
    drain_extra     = 1'b0;
    drain_extra_idx = '0;
    for (int i = ForwardEntries - 1; i >= 0; i--) begin
      if (fwd_valid_q[i] && fwd_pend_q[i]) begin
        if (fwd_loc_q[i].extra) begin
          drain_extra     = 1'b1;
          drain_extra_idx = FwdIdxWidth'(i);
        end else begin
          drain_way[fwd_loc_q[i].way] = 1'b1;
          drain_idx[fwd_loc_q[i].way] = FwdIdxWidth'(i);
        end
      end
    end
  end

  // Entries whose line is evicted or dropped
  always_comb begin
    for (int i = 0; i < ForwardEntries; i++) begin
      fwd_kill[i] = fwd_valid_q[i]
          && ((victim_reserve_i && !victim_extra_i && !fwd_loc_q[i].extra
               && fwd_loc_q[i].set == victim_set_i && fwd_loc_q[i].way == victim_way_i)
              || (drop_valid_i && fwd_loc_q[i] == drop_loc_i)
              || (ex_free_i && fwd_loc_q[i].extra));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= '0;
      fwd_pend_q  <= '0;
      fwd_loc_q   <= '0;
      for (int i = 0; i < ForwardEntries; i++) begin
        for (int j = 0; j < ForwardEntries; j++) begin
          fwd_newer_q[i][j] <= i > j;
        end
      end
    end else begin
      fwd_newer_q <= fwd_newer_d;
      for (int w = 0; w < DcWays; w++) begin
        if (drain_way[w]) begin
          fwd_pend_q[drain_idx[w]] <= 1'b0;
        end
      end
      if (drain_extra) begin
        fwd_pend_q[drain_extra_idx] <= 1'b0;
      end
      for (int i = 0; i < ForwardEntries; i++) begin
        if (fwd_kill[i]) begin
          fwd_valid_q[i] <= 1'b0;
        end
      end
      for (int d = 0; d < DoneSources; d++) begin
        for (int i = 0; i < ForwardEntries; i++) begin
          if (write_alloc[d][i]) begin
            fwd_valid_q[i] <= 1'b1;
            fwd_pend_q[i]  <= 1'b1;
            fwd_loc_q[i]   <= write_loc[d];
          end
        end
      end
    end
  end

  // Handles of written entries
  //
  // The handle of a written line is picked from the tag array a cycle after its done, from the
  // registered location, because the done's entry selects the location late in the cycle and the
  // pick covers the whole array. In that cycle the entry reads the picked handle directly. The
  // entries newly taken by a write are also told a cycle late, so the lookup drops a stage 2
  // match of an entry that was replaced as the match was made.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_alloc_q <= '0;
      pick_loc_q   <= '0;
      fwd_handle_q <= '0;
      fwd_new_q    <= '0;
    end else begin
      pick_alloc_q <= write_alloc;
      pick_loc_q   <= write_loc;
      fwd_handle_q <= fwd_handle;
      fwd_new_q    <= fwd_new;
    end
  end

  for (genvar d = 0; d < DoneSources; d++) begin : gen_pick
    assign pick_handle[d] = pick_loc_q[d].extra ? ex_handle_i :
        tag_handle_i[pick_loc_q[d].set][pick_loc_q[d].way];
  end

  always_comb begin
    fwd_handle = fwd_handle_q;
    for (int d = 0; d < DoneSources; d++) begin
      for (int i = 0; i < ForwardEntries; i++) begin
        if (pick_alloc_q[d][i]) begin
          fwd_handle[i] = pick_handle[d];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < DoneSources; d++) begin
      for (int i = 0; i < ForwardEntries; i++) begin
        if (write_alloc[d][i]) begin
          fwd_line_q[i] <= done_in[d].line;
        end
      end
    end
  end


  assign drain_extra_o = drain_extra;
  assign drain_extra_idx_o = drain_extra_idx;
  assign drain_idx_o = drain_idx;
  assign drain_way_o = drain_way;
  assign fault_valid_o = fault_valid;
  assign fwd_handle_o = fwd_handle;
  assign fwd_line_o = fwd_line_q;
  assign fwd_loc_o = fwd_loc_q;
  assign fwd_new_o = fwd_new_q;
  assign fwd_pend_o = fwd_pend_q;
  assign fwd_valid_o = fwd_valid_q;
  assign write_credit_o = write_credit;
  assign write_loc_o = write_loc;
  assign write_valid_o = write_valid;

  // ---------------------------------------------------------------------------------------------
  // Assertions

  `ALN_ASSERT(NoWriteLost_A, !(|write_lost))
  `ALN_ASSERT(OpenCountMatches_A, 32'(open_count_q) == $countones(write_open_q))
  `ALN_ASSERT(NoKillPending_A, !(|(fwd_kill & fwd_pend_q)))
  for (genvar i = 0; i < ForwardEntries; i++) begin : gen_age_check
    for (genvar j = 0; j < ForwardEntries; j++) begin : gen_pair
      if (i != j) begin : gen_other
        `ALN_ASSERT(AgeOrderTotal_A, fwd_newer_q[i][j] != fwd_newer_q[j][i])
      end
    end
  end

endmodule
