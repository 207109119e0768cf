// Wait lists of the ordering table: parking, wakes, cancels and timeouts
//
// A list is the set of parked entries of one handle and one awaited resource, kept in arrival order
// by the table's age matrix, so its head is the oldest parked entry of that list. Park requests are
// decided one at a time (pick, slot match and count, commit). Wakes, cancels and timeouts set flags
// on parked entries, and one flagged entry per cycle, the oldest, leaves its list. Sources whose park
// is refused for want of a waiting place are recorded in order, and freed places are held for them
// for a bounded time, so producers that retry are given places in turn.
module aln_order_wait
  import aln_pkg::*;
#(
    parameter int unsigned Entries = OtEntries,
    parameter int unsigned Sources = 5
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  aln_gaddr_t   [        Entries-1:0]                 handle_i,
    input  aln_domain_t  [        Entries-1:0]                 domain_i,
    input  aln_core_id_t [        Entries-1:0]                 src_i,
    input  logic         [        Domains-1:0][QuotaWidth-1:0] quota_i,
    input  logic         [        Entries-1:0][   Entries-1:0] same_i,
    input  logic         [        Entries-1:0][   Entries-1:0] older_col_i,
    input  logic         [        Entries-1:0]                 parked_i,
    input  logic         [        Entries-1:0]                 park_req_i,
    input  logic         [        Entries-1:0]                 woken_i,
    input  logic         [        Entries-1:0]                 alloc_i,
    input  logic         [WaitBudgetWidth-1:0]                 alloc_budget_i,
    input  aln_wait_e    [        Entries-1:0]                 list_i,
    input  logic         [        Entries-1:0][           7:0] bound_i,
    input  logic         [        Sources-1:0]                 done_valid_i,
    input  aln_done_t    [        Sources-1:0]                 done_i,
    input  logic         [        Sources-1:0]                 recheck_i,
    input  logic         [        Entries-1:0]                 cancel_i,
    output logic                                               park_commit_o,
    output logic                                               park_accept_o,
    output logic                                               park_cancel_o,
    output aln_ot_idx_t                                        park_idx_o,
    output logic                                               engine_valid_o,
    output aln_ot_idx_t                                        engine_idx_o,
    output logic                                               engine_wake_o,
    output aln_status_e                                        engine_status_o,
    output logic         [        Entries-1:0]                 wake_flag_o
);

  `include "aln_assert.svh"

  localparam int unsigned Lists = 2 ** $bits(aln_wait_e);
  localparam int unsigned SlotIdxWidth = (WaitHandles > 1) ? $clog2(WaitHandles) : 1;
  localparam int unsigned TickWidth = WaitBudgetWidth + 1;
  localparam int unsigned TickShift = 4;
  localparam int unsigned CountWidth = OtIdxWidth + 1;
  // Once every running entry has finished, the table must still hold one entry for each domain and
  // one for engine commands, so at most this many entries wait at once
  localparam int unsigned ParkLimit = (Entries > Domains + 1) ? Entries - Domains - 1 : 0;
  localparam int unsigned ReserveDepth = Entries;
  localparam int unsigned ReserveCountWidth = $clog2(ReserveDepth + 1);
  localparam int unsigned ReserveHold = 2048;
  localparam int unsigned ReserveAgeWidth = $clog2(ReserveHold);
  localparam int unsigned DomIdxWidth = (Domains > 1) ? $clog2(Domains) : 1;

  typedef logic [Entries-1:0] vec_t;

  typedef enum logic [1:0] {
    ParkIdle   = 2'd0,
    ParkMatch  = 2'd1,
    ParkCommit = 2'd2
  } park_state_e;

  function automatic vec_t oldest_of(vec_t req, vec_t [Entries-1:0] older_col);
    vec_t sel;
    for (int i = 0; i < Entries; i++) begin
      sel[i] = req[i] && ((req & older_col[i]) == '0);
    end
    return sel;
  endfunction

  // Entry under park decision
  park_state_e park_state_q;
  aln_ot_idx_t park_idx_q;

  // Time base in units of 16 cycles
  logic [TickWidth+TickShift-1:0] cycles_q;
  logic [TickWidth-1:0] tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  assign tick = cycles_q[TickShift+:TickWidth];

  // List heads. An entry whose park is still being decided already counts as a member, so a wake
  // that comes before the commit is kept on it instead of being lost.
  vec_t member;
  vec_t [Lists-1:0] in_list;
  vec_t head;

  assign member = parked_i | park_req_i;

  always_comb begin
    for (int l = 0; l < Lists; l++) begin
      for (int i = 0; i < Entries; i++) begin
        in_list[l][i] = member[i] && (list_i[i] == aln_wait_e'(l));
      end
    end
    for (int i = 0; i < Entries; i++) begin
      head[i] = member[i] && ((same_i[i] & older_col_i[i] & in_list[list_i[i]]) == '0);
    end
  end

  // Wake requests
  logic recheck_q, hand_on;
  vec_t recheck_row_q, lost_q;
  aln_wait_e recheck_list_q;
  vec_t wake_set;

  assign hand_on = recheck_q || (lost_q != '0);

  always_comb begin
    wake_set = '0;
    for (int s = 0; s < Sources; s++) begin
      for (int i = 0; i < Entries; i++) begin
        if (done_valid_i[s] && same_i[done_i[s].entry][i] && head[i]) begin
          if (((Lists'(done_i[s].wake) >> list_i[i]) & Lists'(1)) != '0) begin
            wake_set[i] = 1'b1;
          end
          if (recheck_i[s] && list_i[i] == list_i[done_i[s].entry]) begin
            wake_set[i] = 1'b1;
          end
        end
      end
    end
    for (int i = 0; i < Entries; i++) begin
      if (hand_on && recheck_row_q[i] && head[i] && list_i[i] == recheck_list_q) begin
        wake_set[i] = 1'b1;
      end
    end
  end

  // Timeout sweep, one entry per cycle
  logic [Entries-1:0][TickWidth-1:0] deadline_q;
  vec_t armed_q;
  aln_ot_idx_t sweep_q;
  logic sweep_expired;
  logic [TickWidth-1:0] sweep_left;

  assign sweep_left = tick - deadline_q[sweep_q];
  assign sweep_expired = parked_i[sweep_q] && armed_q[sweep_q] && !sweep_left[TickWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else if (32'(sweep_q) == Entries - 1) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

  // Flags on parked entries
  vec_t wake_q, cancel_q, timeout_q;
  vec_t engine_cand, engine_sel;

  assign engine_cand = parked_i & (wake_q | cancel_q | timeout_q);
  assign engine_sel = oldest_of(engine_cand, older_col_i);
  assign engine_valid_o = (engine_cand != '0);

  aln_onehot_index #(
      .Width(Entries)
  ) u_engine_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(engine_sel),
      .index_o (engine_idx_o)
  );

  // The flags are read through the one-hot pick, not its index, to keep the encoder off the path
  // into the table
  logic engine_cancel;

  assign engine_wake_o = ((engine_sel & wake_q & ~cancel_q) != '0);
  assign engine_cancel = ((engine_sel & cancel_q) != '0);
  assign engine_status_o = engine_cancel ? ST_CANCELLED : ST_TIMEOUT;
  assign wake_flag_o = wake_q;

  // A head that times out, or an entry refused its park, would drop a wake that reaches it in its
  // last cycle, so the wake goes on to the next head. The wakes of that cycle are kept in lost_q
  // and tested a cycle later, to keep the done inputs off the path into the row and list
  // registers. An earlier wake makes a timed-out head leave as woken instead.
  logic timeout_leave, refuse_leave;
  vec_t leave_sel;

  assign timeout_leave = engine_valid_o && !engine_wake_o && !engine_cancel
                         && ((engine_sel & head) != '0);
  assign refuse_leave = park_commit_o && !park_accept_o;
  assign leave_sel = timeout_leave ? engine_sel : vec_t'(1) << park_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q         <= '0;
      cancel_q       <= '0;
      timeout_q      <= '0;
      recheck_q      <= 1'b0;
      lost_q         <= '0;
      recheck_row_q  <= '0;
      recheck_list_q <= WAIT_ENQ;
    end else begin
      wake_q    <= (wake_q | wake_set) & member;
      cancel_q  <= (cancel_q | cancel_i) & member;
      timeout_q <= timeout_q & parked_i;
      if (sweep_expired) begin
        timeout_q[sweep_q] <= 1'b1;
      end
      if (park_commit_o && !park_accept_o) begin
        wake_q[park_idx_q]   <= 1'b0;
        cancel_q[park_idx_q] <= 1'b0;
      end
      if (engine_valid_o) begin
        wake_q[engine_idx_o]    <= 1'b0;
        cancel_q[engine_idx_o]  <= 1'b0;
        timeout_q[engine_idx_o] <= 1'b0;
      end

      // Wakes handed on to the next head of the list
      lost_q <= (timeout_leave || refuse_leave) ? (leave_sel & wake_set) : '0;
      if (timeout_leave) begin
        recheck_q      <= 1'b0;
        recheck_row_q  <= same_i[engine_idx_o];
        recheck_list_q <= list_i[engine_idx_o];
      end else begin
        recheck_q      <= refuse_leave && wake_q[park_idx_q];
        recheck_row_q  <= same_i[park_idx_q];
        recheck_list_q <= list_i[park_idx_q];
      end
    end
  end

  // Wait table slots, one per handle with waiters
  logic [WaitHandles-1:0] slot_valid_q, slot_used;
  aln_gaddr_t [WaitHandles-1:0] slot_handle_q;
  logic [Entries-1:0][SlotIdxWidth-1:0] wslot_q;

  // Park processor
  vec_t park_sel;
  logic [WaitHandles-1:0] slot_hit;
  logic slot_hit_any, slot_free_any;
  logic [SlotIdxWidth-1:0] slot_hit_idx, slot_free_idx;
  logic match_hit_q, match_free_q;
  logic [SlotIdxWidth-1:0] match_slot_q;
  logic [CountWidth-1:0] list_count, list_count_q;
  logic [CountWidth-1:0] parked_count_q;
  logic [Domains-1:0][CountWidth-1:0] dom_parked_q;
  logic park_ok, park_wants, park_place, park_room, dom_room, dom_room_q;

  // Fields of the parking entry, taken at the match for the commit. They hold still in between,
  // because only a commit or an allocation of the entry changes them.
  aln_core_id_t park_src_q;
  aln_domain_t  park_domain_q;
  logic park_armed_q, park_live_q;
  logic [7:0] park_bound_q;

  // Refused sources, oldest in slot 0 and packed without holes
  aln_core_id_t [ReserveDepth-1:0] reserve_src_q;
  aln_domain_t [ReserveDepth-1:0] reserve_domain_q;
  logic [ReserveDepth-1:0][ReserveAgeWidth-1:0] reserve_age_q;
  logic [ReserveDepth-1:0] reserve_valid_q, reserve_expired, reserve_holds, reserve_ahead;
  logic [ReserveDepth-1:0] reserve_hit, commit_hit, reserve_remove, reserve_shift;
  logic [ReserveDepth-1:0] reserve_slot_free;
  logic [ReserveCountWidth-1:0] reserve_live;
  logic [Domains-1:0] dom_free_q;
  logic reserve_known, reserve_first, reserve_first_q, reserve_held, reserve_held_q;
  logic reserve_block, reserve_push, reserve_take, reserve_expire;
  aln_ot_idx_t park_pick_idx;

  assign park_sel = oldest_of(park_req_i, older_col_i);

  aln_onehot_index #(
      .Width(Entries)
  ) u_park_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(park_sel),
      .index_o (park_pick_idx)
  );

  aln_onehot_index #(
      .Width(WaitHandles)
  ) u_slot_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(slot_hit),
      .index_o (slot_hit_idx)
  );

  always_comb begin
    slot_hit = '0;
    slot_free_any = 1'b0;
    slot_free_idx = '0;
    for (int s = WaitHandles - 1; s >= 0; s--) begin
      slot_hit[s] = slot_valid_q[s] && (slot_handle_q[s] == handle_i[park_idx_q]);
      if (!slot_valid_q[s]) begin
        slot_free_any = 1'b1;
        slot_free_idx = SlotIdxWidth'(s);
      end
    end
    slot_hit_any = (slot_hit != '0);
    list_count   = CountWidth'($countones(same_i[park_idx_q] & in_list[list_i[park_idx_q]]));
  end

  // Parked entries, counted as they commit and as the wait engine takes them out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_count_q <= '0;
    end else begin
      parked_count_q <= parked_count_q + CountWidth'(park_commit_o && park_accept_o)
                        - CountWidth'(engine_valid_o);
    end
  end

  assign park_room = (parked_count_q < CountWidth'(ParkLimit));

  // The domain counts follow a park or an unpark a cycle late, to keep the wait engine's pick off
  // their adders. The entries keep their domain that long, and the next park decision reads the
  // counts two cycles after a commit at the earliest. A late unpark only refuses a park early.
  logic park_done_q, unpark_done_q;
  aln_ot_idx_t unpark_idx_q;
  logic [Domains-1:0][CountWidth-1:0] dom_parked_d;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      dom_parked_d[d] = dom_parked_q[d]
          + CountWidth'(park_done_q && domain_i[park_idx_q] == aln_domain_t'(d))
          - CountWidth'(unpark_done_q && domain_i[unpark_idx_q] == aln_domain_t'(d));
    end
  end

  // A domain keeps quota for one running entry, so its own producer can still be admitted to wake
  // its waiters. A quota of 0 leaves only the table limit. The compare is registered with the new
  // counts, because the reserve count below sums it over every recorded source, so a quota write
  // reaches the wait engine a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_done_q   <= 1'b0;
      unpark_done_q <= 1'b0;
      unpark_idx_q  <= '0;
      dom_parked_q  <= '0;
      dom_free_q    <= '1;
    end else begin
      park_done_q   <= park_commit_o && park_accept_o;
      unpark_done_q <= engine_valid_o;
      unpark_idx_q  <= engine_idx_o;
      dom_parked_q  <= dom_parked_d;
      for (int d = 0; d < Domains; d++) begin
        dom_free_q[d] <= (quota_i[d] == '0)
            || ((CountWidth + 1)'(dom_parked_d[d]) + (CountWidth + 1)'(1)
                < (CountWidth + 1)'(quota_i[d]));
      end
    end
  end

  assign dom_room = dom_free_q[DomIdxWidth'(domain_i[park_idx_q])];

  assign park_wants = park_live_q && (match_hit_q || match_free_q)
                      && (list_count_q < CountWidth'(park_bound_q));
  assign park_place = park_room && dom_room_q && !reserve_block;
  assign park_ok = park_wants && park_place;

  assign park_commit_o = (park_state_q == ParkCommit) && park_req_i[park_idx_q];
  assign park_cancel_o = cancel_q[park_idx_q];
  assign park_accept_o = park_ok && !park_cancel_o;
  assign park_idx_o = park_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_state_q <= ParkIdle;
      park_idx_q <= '0;
      match_hit_q <= 1'b0;
      match_free_q <= 1'b0;
      match_slot_q <= '0;
      list_count_q <= '0;
      dom_room_q <= 1'b0;
      reserve_first_q <= 1'b0;
      reserve_held_q <= 1'b0;
      park_src_q <= '0;
      park_domain_q <= '0;
      park_armed_q <= 1'b0;
      park_live_q <= 1'b0;
      park_bound_q <= '0;
    end else begin
      unique case (park_state_q)
        ParkIdle: begin
          if (park_req_i != '0) begin
            park_idx_q   <= park_pick_idx;
            park_state_q <= ParkMatch;
          end
        end
        ParkMatch: begin
          match_hit_q <= slot_hit_any;
          match_free_q <= slot_free_any;
          match_slot_q <= slot_hit_any ? slot_hit_idx : slot_free_idx;
          list_count_q <= list_count;
          dom_room_q <= dom_room;
          reserve_first_q <= reserve_first;
          reserve_held_q <= reserve_held;
          park_src_q <= src_i[park_idx_q];
          park_domain_q <= domain_i[park_idx_q];
          park_armed_q <= armed_q[park_idx_q];
          park_live_q <= armed_q[park_idx_q] || deadline_q[park_idx_q] != '0;
          park_bound_q <= bound_i[park_idx_q];
          park_state_q <= ParkCommit;
        end
        default: begin
          park_state_q <= ParkIdle;
        end
      endcase
    end
  end

  // Place reservations. A first park from a source other than the oldest holding source is refused
  // while every free place is held for a recorded source. A woken entry that parks again is exempt,
  // because it is not a newcomer.
  //
  // A recorded source holds a place only while its hold has not run out and its domain has quota
  // room to wait, so a source that its own quota refuses keeps no place from other domains. Every
  // recorded source ages in the cycles with a free place, so all of them are dropped within
  // ReserveHold such cycles. Ages only grow towards slot 0, so the expired sources are always the
  // oldest ones and leave from slot 0, one per cycle, holding nothing in the meantime.
  always_comb begin
    logic ahead;
    for (int k = 0; k < ReserveDepth; k++) begin
      reserve_hit[k] = reserve_valid_q[k] && (reserve_src_q[k] == src_i[park_idx_q]);
      commit_hit[k] = reserve_valid_q[k] && (reserve_src_q[k] == park_src_q);
      reserve_expired[k] = reserve_valid_q[k]
          && (reserve_age_q[k] == ReserveAgeWidth'(ReserveHold - 1));
      reserve_holds[k] = reserve_valid_q[k] && !reserve_expired[k] && dom_free_q[DomIdxWidth'(reserve_domain_q[k])];
    end
    ahead = 1'b0;
    for (int k = 0; k < ReserveDepth; k++) begin
      reserve_ahead[k] = ahead;
      ahead = ahead || reserve_holds[k];
    end
    reserve_live = ReserveCountWidth'($countones(reserve_holds));
  end

  assign reserve_known = (commit_hit != '0);
  assign reserve_first = ((reserve_hit & reserve_holds & ~reserve_ahead) != '0);
  assign reserve_held = ((CountWidth + 1)'(reserve_live) + (CountWidth + 1)'(parked_count_q))
                        >= (CountWidth + 1)'(ParkLimit);
  assign reserve_block = !park_armed_q && reserve_held_q && !reserve_first_q;

  // Record on a refusal for want of a place, drop on the source's park or on expiry. The list is
  // read again at the commit, because an expiry may have moved it since the match. The match finds
  // the source's first place from src_i, and the commit finds its slot from the registered source.
  assign reserve_push = park_commit_o && !park_cancel_o && park_wants && !park_place
                        && !reserve_known && !reserve_valid_q[ReserveDepth-1];
  assign reserve_take = park_commit_o && park_accept_o && reserve_known;
  assign reserve_expire = !reserve_push && !reserve_take && reserve_expired[0];

  always_comb begin
    logic shifting;
    reserve_remove = '0;
    if (reserve_take) begin
      reserve_remove = commit_hit;
    end else if (reserve_expire) begin
      reserve_remove[0] = 1'b1;
    end
    shifting = 1'b0;
    for (int k = 0; k < ReserveDepth; k++) begin
      shifting = shifting || reserve_remove[k];
      reserve_shift[k] = shifting;
    end
    for (int k = 0; k < ReserveDepth; k++) begin
      reserve_slot_free[k] = !reserve_valid_q[k] && (k == 0 || reserve_valid_q[k-1]);
    end
  end

  // Each slot takes the next one's contents at or after a removed slot, and the last slot empties
  aln_core_id_t [ReserveDepth-1:0] reserve_src_d;
  aln_domain_t [ReserveDepth-1:0] reserve_domain_d;
  logic [ReserveDepth-1:0][ReserveAgeWidth-1:0] reserve_age_d;
  logic [ReserveDepth-1:0] reserve_valid_d;

  always_comb begin
    reserve_src_d    = reserve_src_q;
    reserve_domain_d = reserve_domain_q;
    reserve_age_d    = reserve_age_q;
    reserve_valid_d  = reserve_valid_q;
    for (int k = 0; k < ReserveDepth - 1; k++) begin
      if (reserve_shift[k]) begin
        reserve_src_d[k]    = reserve_src_q[k+1];
        reserve_domain_d[k] = reserve_domain_q[k+1];
        reserve_age_d[k]    = reserve_age_q[k+1];
        reserve_valid_d[k]  = reserve_valid_q[k+1];
      end
    end
    if (reserve_shift[ReserveDepth-1]) begin
      reserve_valid_d[ReserveDepth-1] = 1'b0;
    end
    for (int k = 0; k < ReserveDepth; k++) begin
      if (reserve_valid_d[k] && park_room
          && reserve_age_d[k] != ReserveAgeWidth'(ReserveHold - 1)) begin
        reserve_age_d[k] = reserve_age_d[k] + 1'b1;
      end
      if (reserve_push && reserve_slot_free[k]) begin
        reserve_src_d[k]    = park_src_q;
        reserve_domain_d[k] = park_domain_q;
        reserve_age_d[k]    = '0;
        reserve_valid_d[k]  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_src_q    <= '0;
      reserve_domain_q <= '0;
      reserve_age_q    <= '0;
      reserve_valid_q  <= '0;
    end else begin
      reserve_src_q    <= reserve_src_d;
      reserve_domain_q <= reserve_domain_d;
      reserve_age_q    <= reserve_age_d;
      reserve_valid_q  <= reserve_valid_d;
    end
  end

  // Slots stay while any parked or woken entry names them
  always_comb begin
    slot_used = '0;
    for (int i = 0; i < Entries; i++) begin
      if (parked_i[i] || woken_i[i]) begin
        slot_used[wslot_q[i]] = 1'b1;
      end
    end
    if (park_state_q == ParkMatch && slot_hit_any) begin
      slot_used[slot_hit_idx] = 1'b1;
    end
    if (park_state_q == ParkCommit && match_hit_q) begin
      slot_used[match_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_handle_q <= '0;
      wslot_q       <= '0;
      armed_q       <= '0;
      deadline_q    <= '0;
    end else begin
      slot_valid_q <= slot_valid_q & slot_used;
      if (park_commit_o && park_accept_o) begin
        wslot_q[park_idx_q] <= match_slot_q;
        slot_valid_q[match_slot_q] <= 1'b1;
        slot_handle_q[match_slot_q] <= handle_i[park_idx_q];
        if (!armed_q[park_idx_q]) begin
          armed_q[park_idx_q]    <= 1'b1;
          deadline_q[park_idx_q] <= tick + TickWidth'(deadline_q[park_idx_q]);
        end
      end

      // Before its first park an entry keeps its wait budget where the deadline will go
      for (int i = 0; i < Entries; i++) begin
        if (alloc_i[i]) begin
          armed_q[i]    <= 1'b0;
          deadline_q[i] <= TickWidth'(alloc_budget_i);
        end
      end
    end
  end

  `ALN_ASSERT(EngineOneHot_A, $onehot0(engine_sel))
  `ALN_ASSERT(ParkPickOneHot_A, $onehot0(park_sel))
  `ALN_ASSERT(FlagsOnMembers_A, ((wake_q | cancel_q) & ~member) == '0)
  `ALN_ASSERT(TimeoutOnParked_A, (timeout_q & ~parked_i) == '0)
  `ALN_ASSERT(ParkedHasSlot_A, (parked_i != '0) |-> (slot_valid_q != '0))
  `ALN_ASSERT(CommitOnRequest_A, park_commit_o |-> park_req_i[park_idx_o])
  `ALN_ASSERT(ParkedCount_A, 32'(parked_count_q) == 32'($countones(parked_i)))

`ifndef SYNTHESIS
  int unsigned dom_parked_sum;

  always_comb begin
    dom_parked_sum = 0;
    for (int d = 0; d < Domains; d++) begin
      dom_parked_sum += 32'(dom_parked_q[d]);
    end
  end

  `ALN_ASSERT(DomainParkedCount_A,
              dom_parked_sum + 32'(park_done_q) == 32'(parked_count_q) + 32'(unpark_done_q))
  `ALN_ASSERT(ParkCountsSettled_A, park_state_q == ParkMatch |-> !park_done_q)
`endif
  `ALN_ASSERT(ParkLimit_A, 32'(parked_count_q) <= ParkLimit)
  `ALN_ASSERT(ReserveHitOneHot_A, $onehot0(reserve_hit))
  `ALN_ASSERT(CommitHitOneHot_A, $onehot0(commit_hit))
  `ALN_ASSERT(CommitSourceHeld_A, park_commit_o |-> park_src_q == src_i[park_idx_q])
  `ALN_ASSERT(CommitDomainHeld_A, park_commit_o |-> park_domain_q == domain_i[park_idx_q])
  `ALN_ASSERT(CommitArmHeld_A, park_commit_o |-> park_armed_q == armed_q[park_idx_q])
  `ALN_ASSERT(CommitBoundHeld_A, park_commit_o |-> park_bound_q == bound_i[park_idx_q])
  `ALN_ASSERT(ReservePacked_A, ((reserve_valid_q + 1'b1) & reserve_valid_q) == '0)
  `ALN_ASSERT(ReserveExpiredFirst_A, ((reserve_expired >> 1) & ~reserve_expired) == '0)
  `ALN_ASSERT(ReserveOneChange_A, 32'(reserve_push) + 32'(reserve_take) + 32'(reserve_expire) <= 1)
  `ALN_COVER(ReserveBlock_C, park_commit_o && park_room && dom_room_q && reserve_block)
  `ALN_COVER(ReserveTaken_C, reserve_take && reserve_first_q)
  `ALN_COVER(ReserveExpired_C, reserve_expire)
  `ALN_COVER(ReserveQuotaHeld_C, (reserve_valid_q & ~reserve_expired & ~reserve_holds) != '0)
  `ALN_COVER(ReserveFirstBehind_C,
             park_commit_o && park_accept_o && reserve_first_q && !commit_hit[0])
  `ALN_COVER(ParkRefusedFull_C, park_commit_o && !park_room)
  `ALN_COVER(ParkRefusedQuota_C, park_commit_o && park_room && !dom_room_q)
  `ALN_ASSERT_KNOWN(EngineKnown_A, {engine_valid_o, park_commit_o})

endmodule
