// Token scheduler of the ordering table: eligibility, pick and dispatch
//
// Eligibility is computed from the entry states one cycle ahead of the pick, so the pick masks the
// handle it chose in the previous cycle, whose token is not yet visible. The picked entry's command
// is read from the command RAM and queued for the descriptor cache. For a busy handle the next first
// phase is read ahead into a standby register, and the holder's release sends it out in the next
// cycle. A release that misses the standby still lets the successor be picked one cycle later.
module aln_order_sched
  import aln_pkg::*;
#(
    parameter int unsigned Entries = OtEntries
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic        [Entries-1:0][     Entries-1:0] same_i,
    input  logic        [Entries-1:0][     Entries-1:0] older_col_i,
    input  logic        [Entries-1:0]                   chain_i,
    input  logic        [Entries-1:0]                   exec_i,
    input  logic        [Entries-1:0][   WaitLists-1:0] flight_wake_i,
    input  aln_wait_e   [Entries-1:0]                   wait_list_i,
    input  logic        [Entries-1:0]                   await_i,
    input  logic        [Entries-1:0]                   second_i,
    input  logic        [Entries-1:0]                   woken_i,
    input  logic        [Entries-1:0]                   wake_pending_i,
    input  logic        [Entries-1:0]                   wake_arrive_i,
    input  logic        [Entries-1:0]                   waiting_i,
    input  logic        [Entries-1:0]                   release_i,
    input  logic        [Entries-1:0]                   strict_i,
    input  logic        [Entries-1:0]                   hold_i,
    input  logic        [Entries-1:0]                   block_i,
    input  logic        [Entries-1:0]                   no_standby_i,
    input  logic        [Entries-1:0]                   xfer_error_i,
    input  logic        [Entries-1:0][XferLenWidth-1:0] xfer_bytes_i,
    input  logic                                        alloc_i,
    input  aln_ot_idx_t                                 alloc_idx_i,
    input  aln_cmd_t                                    alloc_cmd_i,
    output logic                                        pick_o,
    output aln_ot_idx_t                                 pick_idx_o,
    output aln_phase_e                                  pick_phase_o,
    output logic                                        fire_o,
    output aln_ot_idx_t                                 fire_idx_o,
    output logic                                        disp_valid_o,
    output aln_op_t                                     disp_o,
    input  logic                                        disp_ready_i
);

  `include "aln_assert.svh"

  localparam int unsigned DispDepth = 4;
  localparam int unsigned StandbyDepth = 2;

  typedef logic [Entries-1:0] vec_t;

  // Eligibility for the token, one entry per handle at most
  vec_t sec_pending, sec_ok, elig_d, ready_q, next_d, next_q;
  aln_phase_e [Entries-1:0] elig_phase_d, ready_phase_q;

  assign sec_pending = await_i | second_i;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      sec_ok[i] = second_i[i] && ((same_i[i] & older_col_i[i] & sec_pending) == '0);
    end
  end

  // Entries by the list their response may wake, and waiters by their list
  vec_t [WaitLists-1:0] held_by_list, waiting_by_list;

  always_comb begin
    for (int l = 0; l < WaitLists; l++) begin
      for (int j = 0; j < Entries; j++) begin
        held_by_list[l][j] = flight_wake_i[j][l];
        waiting_by_list[l][j] = waiting_i[j] && wait_list_i[j] == aln_wait_e'(l);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic holder, token_busy, quiet, sec_ready, older_chain, older_woken, any_woken, strict;
      logic wake_in_flight;
      // A handle with waiters keeps the full cycle, because the release may wake one of them
      quiet          = (same_i[i] & waiting_i) == '0;
      // An access that released the token early brings its wakes with the response. New first
      // phases wait for it while one of those lists has waiters, so a waiter it wakes goes first.
      wake_in_flight = 1'b0;
      for (int l = 0; l < WaitLists; l++) begin
        wake_in_flight |= ((same_i[i] & held_by_list[l]) != '0)
            && ((same_i[i] & waiting_by_list[l]) != '0);
      end
      holder          = (same_i[i] & exec_i) != '0;
      token_busy      = (same_i[i] & exec_i & ~(quiet ? release_i : '0)) != '0;
      sec_ready       = (same_i[i] & sec_ok) != '0;
      older_chain     = (same_i[i] & older_col_i[i] & chain_i) != '0;
      // An older waiter whose wake is still on its way to the table goes first as well, since the
      // operation that woke it may have made ready what a younger woken entry would take
      older_woken     = (same_i[i] & older_col_i[i] & (woken_i | wake_pending_i)) != '0;
      any_woken       = (same_i[i] & (woken_i | wake_pending_i)) != '0;
      strict          = strict_i[i];
      elig_d[i]       = 1'b0;
      elig_phase_d[i] = PHASE_FIRST;
      if (!token_busy) begin
        if (sec_ok[i]) begin
          elig_d[i] = 1'b1;
          elig_phase_d[i] = PHASE_SECOND;
        end else if (woken_i[i] && !older_woken && !sec_ready) begin
          elig_d[i] = 1'b1;
          elig_phase_d[i] = PHASE_WAKE;
        end else if (chain_i[i] && !older_chain && !any_woken && !sec_ready && !hold_i[i]
                     && !wake_in_flight && !(strict && ((same_i[i] & sec_pending) != '0))) begin
          elig_d[i] = 1'b1;
        end
      end
      // Next first phase of a handle whose holder still runs
      next_d[i] = holder && quiet && chain_i[i] && !older_chain && !sec_ready && !hold_i[i]
                  && !no_standby_i[i] && !(strict && ((same_i[i] & sec_pending) != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= '0;
      ready_phase_q <= '0;
      next_q        <= '0;
    end else begin
      ready_q       <= elig_d;
      ready_phase_q <= elig_phase_d;
      next_q        <= next_d;
    end
  end

  // Dispatch pick, command read in the same cycle
  logic pick, read_valid_q, last_valid_q, direct, disp_full, disp_empty;
  vec_t pick_candidates, pick_grant, pick_requests, last_same_q;
  aln_ot_idx_t pick_idx;
  aln_op_t read_op_q, read_op, fifo_op;
  aln_cmd_t cmd_rdata;
  logic [$clog2(DispDepth+1)-1:0] disp_count;

  // Only entries that kept their state since ready_q was computed. The previous pick's handle is
  // masked because its token shows in ready_q one cycle late. A woken entry also skips the cycle
  // after a done with wakes on its handle, because ready_q was computed before the wake reached
  // its list and the head it woke may be older.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      unique case (ready_phase_q[i])
        PHASE_SECOND: pick_candidates[i] = ready_q[i] && second_i[i];
        PHASE_WAKE:   pick_candidates[i] = ready_q[i] && woken_i[i] && !wake_arrive_i[i];
        default:      pick_candidates[i] = ready_q[i] && chain_i[i] && !block_i[i];
      endcase
    end
  end

  assign pick_requests = pick_candidates & ~(last_valid_q ? last_same_q : '0);
  assign pick = (pick_requests != '0) && (32'(disp_count) + 32'(read_valid_q) < DispDepth);

  aln_rr_arb #(
      .Width(Entries)
  ) u_pick_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pick ? pick_requests : '0),
      .grant_o  (pick_grant),
      .advance_i(pick)
  );

  aln_onehot_index #(
      .Width(Entries)
  ) u_pick_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(pick_grant),
      .index_o (pick_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_op_q    <= '0;
      last_valid_q <= 1'b0;
      last_same_q  <= '0;
    end else begin
      read_valid_q <= pick;
      last_valid_q <= pick;
      if (pick) begin
        read_op_q            <= '0;
        read_op_q.entry      <= pick_idx;
        read_op_q.phase      <= ready_phase_q[pick_idx];
        read_op_q.xfer_error <= xfer_error_i[pick_idx];
        read_op_q.xfer_bytes <= xfer_bytes_i[pick_idx];
        last_same_q          <= same_i[pick_idx] | pick_grant;
      end
    end
  end

  // Standby fill: the read port is free whenever nothing is picked
  logic standby_valid_q, standby_read_q, standby_fill, fire, standby_full, standby_empty;
  aln_ot_idx_t standby_idx_q, standby_fill_idx;
  vec_t standby_same;
  aln_op_t standby_op_q, standby_out;
  logic standby_keep;

  // Lowest chained successor
  vec_t standby_next, standby_first;

  assign standby_next  = next_q & chain_i;
  assign standby_first = standby_next & ~(standby_next - vec_t'(1));

  aln_onehot_index #(
      .Width(Entries)
  ) u_standby_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(standby_first),
      .index_o (standby_fill_idx)
  );

  assign standby_fill = !standby_valid_q && !pick && ((next_q & chain_i) != '0);

  // The row is read live, because an entry freed since the fill may hold another handle now
  assign standby_same = same_i[standby_idx_q];

  // The standby stays while its entry is still next in line. It leaves when it fires, when the
  // normal pick takes it, or when the handle gains a second phase or a waiter.
  assign standby_keep = next_q[standby_idx_q] && chain_i[standby_idx_q]
                        && ((standby_same & (second_i | waiting_i)) == '0);
  assign fire = standby_valid_q && !standby_read_q && standby_keep && !standby_full
                && ((release_i & exec_i & standby_same) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      standby_valid_q <= 1'b0;
      standby_read_q  <= 1'b0;
      standby_idx_q   <= '0;
    end else begin
      standby_read_q <= standby_fill;
      if (standby_fill) begin
        standby_valid_q <= 1'b1;
        standby_idx_q   <= standby_fill_idx;
      end else if (fire || !standby_keep || (pick && pick_idx == standby_idx_q)) begin
        standby_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (standby_fill) begin
      standby_op_q            <= '0;
      standby_op_q.entry      <= standby_fill_idx;
      standby_op_q.phase      <= PHASE_FIRST;
      standby_op_q.xfer_error <= xfer_error_i[standby_fill_idx];
      standby_op_q.xfer_bytes <= xfer_bytes_i[standby_fill_idx];
    end
    if (standby_read_q) begin
      standby_op_q.cmd <= cmd_rdata;
    end
  end

  aln_ram_1r1w #(
      .Width($bits(aln_cmd_t)),
      .Depth(Entries)
  ) u_cmd_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_i),
      .waddr_i(alloc_idx_i),
      .wdata_i(alloc_cmd_i),
      .re_i   (pick || standby_fill),
      .raddr_i(pick ? pick_idx : standby_fill_idx),
      .rdata_o(cmd_rdata)
  );

  always_comb begin
    read_op = read_op_q;
    read_op.cmd = cmd_rdata;
  end

  // Fired standbys queue apart from the picks and go out first, unless a pick already waits at
  // the output, which must stay stable until taken
  logic main_valid, main_accept, standby_sel, main_wait_q;
  aln_op_t main_op;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(StandbyDepth+1)-1:0] standby_count;
  /* verilator lint_on UNUSEDSIGNAL */

  aln_fifo #(
      .Width($bits(aln_op_t)),
      .Depth(StandbyDepth)
  ) u_standby_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fire),
      .data_i (standby_op_q),
      .full_o (standby_full),
      .pop_i  (standby_sel && disp_ready_i),
      .data_o (standby_out),
      .empty_o(standby_empty),
      .count_o(standby_count)
  );

  assign main_valid = !disp_empty || read_valid_q;
  assign main_op = disp_empty ? read_op : fifo_op;
  assign standby_sel = !standby_empty && !main_wait_q;
  assign main_accept = main_valid && !standby_sel && disp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_wait_q <= 1'b0;
    end else begin
      main_wait_q <= main_valid && !standby_sel && !disp_ready_i;
    end
  end

  // The read goes straight out when nothing is queued ahead of it
  assign direct = read_valid_q && disp_empty;

  aln_fifo #(
      .Width($bits(aln_op_t)),
      .Depth(DispDepth)
  ) u_disp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_valid_q && !(direct && main_accept)),
      .data_i (read_op),
      .full_o (disp_full),
      .pop_i  (!disp_empty && main_accept),
      .data_o (fifo_op),
      .empty_o(disp_empty),
      .count_o(disp_count)
  );

  assign disp_valid_o = main_valid || !standby_empty;
  assign disp_o = standby_sel ? standby_out : main_op;

  logic elig_clash;

  always_comb begin
    elig_clash = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      elig_clash |= elig_d[i] && ((same_i[i] & elig_d) != '0);
    end
  end

  assign pick_o = pick;
  assign pick_idx_o = pick_idx;
  assign pick_phase_o = ready_phase_q[pick_idx];
  assign fire_o = fire;
  assign fire_idx_o = standby_idx_q;

  `ALN_ASSERT(DispNeverOverflows_A, read_valid_q |-> !disp_full)
  `ALN_ASSERT(NoReadOfNewEntry_A, !(pick && alloc_i && pick_idx == alloc_idx_i))
  `ALN_ASSERT(NoFillOfNewEntry_A, !(standby_fill && alloc_i && standby_fill_idx == alloc_idx_i))
  `ALN_ASSERT(OneEligiblePerHandle_A, !elig_clash)
  `ALN_ASSERT(PickOneHot_A, $onehot0(pick_grant))
  `ALN_ASSERT(FireNotPicked_A, !(fire && pick && pick_idx == standby_idx_q))
  `ALN_COVER(StandbyFire_C, fire)

endmodule
