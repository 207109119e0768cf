// Admission arbiter: weighted round-robin over domains, then flat round-robin over sources
//
// Each checked entry sets its ready bit with its class (the domain, or the engine class for engine
// commands). Stage 0 picks a class by weighted round-robin among classes with a pending entry and
// room in their quota and in the table. Stage 1 picks the group holding the first pending source
// after the class's last grant, using per-class group counters kept up to date on every set and
// grant, and stage 2 picks the source inside that group and commits the grant. A class is not
// picked while it sits in stage 1, so one class is granted at most every other cycle and several
// classes can be granted back to back.
//
// Grant bound. Let A be the number of classes (domains plus the engine class), W the sum of their
// weights (0 counts as 1, the engine class has weight 1), w the weight of the source's domain and
// S the number of sources in that domain. While the domain has a pending entry and room, at most
// W - w + A - 1 grants go to other classes between two grants of the domain, and a pending source
// is overtaken by at most S - 1 grants of its own domain. A pending source is therefore granted
// within S * (W - w + A) grants. Only grants made while its domain has a pending entry and room,
// and for a take while takes have room, count, and a graph command held back for lack of graph
// room counts as one of the domain's grants.
//
// Takes. Commands that take a buffer or a ring slot (ENQ, ENQ_PTR, POOL_POP) may hold at most
// TakeLimit table entries, and the ready sources of each class are counted apart by kind. At the
// limit, stage 0 offers only a class's other commands and stages 1 and 2 mask the takes, so
// producers that wait for a buffer never fill the table that the consumers returning it need.
// Those grants move the class's last grant over the waiting takes, so the class then resumes the
// takes after the last take it granted, and goes on in the flat order from there.
module aln_admission_arb
  import aln_pkg::*;
#(
    parameter int unsigned Sources = AdmEntries,
    parameter int unsigned NumDomains = Domains,
    parameter int unsigned TableEntries = OtEntries,
    parameter int unsigned GroupSize = 32,
    localparam int unsigned Classes = NumDomains + 1,
    localparam int unsigned ClassWidth = $clog2(Classes),
    localparam int unsigned Groups = (Sources + GroupSize - 1) / GroupSize,
    localparam int unsigned Padded = Groups * GroupSize,
    localparam int unsigned IdxWidth = (Padded > 1) ? $clog2(Padded) : 1,
    localparam int unsigned OccWidth = $clog2(TableEntries + 1),
    // Half the table may hold commands that take a buffer or a ring slot
    parameter int unsigned TakeLimit = (TableEntries > 1) ? TableEntries / 2 : 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic        [NumDomains-1:0][WeightWidth-1:0] weight_i,
    input  logic        [NumDomains-1:0][ QuotaWidth-1:0] quota_i,
    input  logic                                          set_valid_i,
    input  logic        [  IdxWidth-1:0]                  set_index_i,
    input  logic        [ClassWidth-1:0]                  set_class_i,
    input  logic                                          set_graph_i,
    input  logic                                          set_take_i,
    input  logic                                          graph_room_i,
    input  logic                                          start_allow_i,
    input  logic                                          free_valid_i,
    input  aln_domain_t                                   free_domain_i,
    input  logic                                          free_engine_i,
    input  logic                                          free_tracked_i,
    input  logic                                          free_take_i,
    input  logic                                          vacate_i,
    input  logic                                          vacate_take_i,
    input  aln_domain_t                                   vacate_domain_i,
    input  logic        [NumDomains-1:0][   OccWidth-1:0] part_i,
    input  logic                                          park_valid_i,
    input  aln_domain_t                                   park_domain_i,
    input  logic                                          unpark_valid_i,
    input  aln_domain_t                                   unpark_domain_i,
    output logic        [           1:0]                  inflight_o,
    output logic                                          commit_stage_o,
    output logic                                          grant_valid_o,
    output logic        [  IdxWidth-1:0]                  grant_index_o,
    output logic        [NumDomains-1:0]                  grant_evt_o,
    output logic        [NumDomains-1:0]                  waiting_o,
    output logic        [NumDomains-1:0]                  active_o
);

  `include "aln_assert.svh"

  localparam int unsigned GroupBits = $clog2(GroupSize);
  localparam int unsigned GroupIdxWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned GroupCntWidth = $clog2(GroupSize + 1);
  localparam int unsigned PendWidth = $clog2(Sources + 1);
  localparam int unsigned EngineClass = NumDomains;
  localparam int unsigned AvailWidth = OccWidth + ClassWidth + 2;
  localparam int unsigned Kinds = 2;
  localparam int unsigned KindReturn = 0;
  localparam int unsigned KindTake = 1;
  localparam int unsigned HoldWidth = 11;
  localparam int unsigned DomCountWidth = $clog2(NumDomains + 1);
  localparam int unsigned DomIdxWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1;

  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [GroupIdxWidth-1:0] group_t;
  typedef logic [GroupBits-1:0] offset_t;
  typedef logic [IdxWidth-1:0] index_t;
  typedef logic [Kinds-1:0] kinds_t;

  // Per-source state
  logic [Padded-1:0] ready_d, ready_q;
  class_t [Padded-1:0] class_q;
  logic   [Padded-1:0] graph_q;
  logic   [Padded-1:0] take_q;

  // Per-class state, counted apart for the two kinds
  logic [Classes-1:0][Kinds-1:0][Groups-1:0][GroupCntWidth-1:0] group_cnt_d, group_cnt_q;
  logic [Classes-1:0][Kinds-1:0][Groups-1:0] group_any_q;
  logic [Classes-1:0][Kinds-1:0][PendWidth-1:0] pend_d, pend_q;
  index_t [Classes-1:0] last_q, take_last_q;
  logic [Classes-1:0] resume_q;
  logic [Classes-1:0][WeightWidth-1:0] budget_d, budget_q;
  logic [Classes-1:0] graph_block_d, graph_block_q;
  class_t rr_q;

  // Table occupancy
  logic [NumDomains-1:0][OccWidth-1:0] occ_d, occ_q;
  logic [NumDomains-1:0][OccWidth-1:0] parked_d, parked_q;
  logic [OccWidth-1:0] engine_occ_d, engine_occ_q;
  logic [OccWidth-1:0] used_d, used_q;
  logic [OccWidth-1:0] take_used_d, take_used_q;
  logic [NumDomains-1:0][OccWidth-1:0] take_dom_d, take_dom_q;
  logic [NumDomains-1:0][HoldWidth-1:0] take_hold_q;

  // Pipeline
  logic s1_valid_q, s2_valid_q;
  class_t s1_class_q, s2_class_q;
  kinds_t s1_mask_q, s2_mask_q;
  logic s1_resume_q, s2_resume_q;
  group_t s2_group_q;
  logic [GroupSize-1:0] s2_lower_q;
  logic [Padded-1:0] s1_match, s2_match_d, s2_match_q;

  logic commit;
  index_t commit_index;
  class_t grant_class_q;
  logic [Classes-1:0] requesting;

  function automatic group_t group_of(index_t index);
    return group_t'(32'(index) >> GroupBits);
  endfunction

  function automatic index_t index_of(group_t group, offset_t offset);
    return index_t'((Padded)'(group) << GroupBits) | index_t'(offset);
  endfunction

  // Pending sources of one group
  function automatic logic [GroupSize-1:0] group_bits(logic [Padded-1:0] pending, group_t group);
    logic [GroupSize-1:0] bits;
    bits = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_t'(g) == group) bits = pending[g*GroupSize+:GroupSize];
    end
    return bits;
  endfunction

  function automatic offset_t first_offset(logic [GroupSize-1:0] bits);
    offset_t offset;
    offset = '0;
    for (int k = GroupSize - 1; k >= 0; k--) begin
      if (bits[k]) offset = offset_t'(k);
    end
    return offset;
  endfunction

  function automatic group_t first_group(logic [Groups-1:0] bits);
    group_t group;
    group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (bits[g]) group = group_t'(g);
    end
    return group;
  endfunction

  // Stage 0: class choice
  logic [Classes-1:0][WeightWidth-1:0] weight_eff;
  logic [Classes-1:0] pend_eff, room, eligible, has_budget, candidates, rotated;
  logic [NumDomains-1:0] table_room;
  logic [Classes-1:0][Kinds-1:0] kind_pend, kind_one;
  logic [Classes-1:0] lone_in_s2;
  logic [NumDomains-1:0] reserved;
  logic [ClassWidth:0] reserved_count;
  logic signed [AvailWidth-1:0] avail;
  logic [OccWidth+1:0] take_ahead;
  kinds_t open;
  kinds_t [Classes-1:0] class_open;
  kinds_t [Classes-1:0] class_mask;
  logic [NumDomains-1:0] part_room, take_cap_room;
  logic [Classes-1:0] class_resume;
  kinds_t pick_mask;
  logic pick_resume;
  logic refill, pick;
  class_t pick_class;

  // Only takes have a limit of their own. A pick in stage 1 or 2 that may grant a take counts as one.
  always_comb begin
    take_ahead = (OccWidth + 2)'(take_used_q) + (OccWidth + 2)'(s1_valid_q && s1_mask_q[KindTake])
        + (OccWidth + 2)'(s2_valid_q && s2_mask_q[KindTake]);
    open[KindTake] = take_ahead < (OccWidth + 2)'(TakeLimit);
    open[KindReturn] = 1'b1;
  end

  // Per-domain take limit. A domain is active for takes while it has a take waiting or in the
  // table, and for 2,048 cycles after, so a domain whose enqueues come with gaps stays counted. A
  // domain may hold at most the take limit less one entry while another active domain holds no
  // take, so one domain without a quota never holds every take entry. One entry for each such
  // domain was tried first: it stopped the domain of weight 8 in perf_isolation_weights_small at
  // 5 or 6 entries, and the early refills of the round-robin gave domain 0 a share 7.5% too high.
  //
  // Both this limit and the table parts below are registered a cycle ahead, from registered
  // counts only, to keep their adders off the pick. Each estimate errs towards holding back: the
  // grants in stages 1 and 2 count as made, and a free of this cycle is left out where it would
  // loosen the limit. A class in stage 1 is not picked in the next cycle, so the pick of this cycle
  // never matters for its own count.
  logic [NumDomains-1:0][OccWidth+1:0] take_dom_next, take_cap_next;
  logic [NumDomains-1:0] take_active, take_none_next, take_cap_room_q;
  logic [DomCountWidth-1:0] take_none_count;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      logic [OccWidth-1:0] left;
      take_dom_next[d] = (OccWidth + 2)'(take_dom_q[d])
          + (OccWidth + 2)'(s1_valid_q && s1_class_q == class_t'(d) && s1_mask_q[KindTake])
          + (OccWidth + 2)'(s2_valid_q && s2_class_q == class_t'(d) && s2_mask_q[KindTake]);
      take_active[d] = (pend_q[d][KindTake] != '0) || (take_dom_q[d] != '0)
          || (take_hold_q[d] != '0);
      // Another domain counts as holding none once its last take leaves, and until a take of it
      // is in the table, so its kept entry is never missed for a cycle
      left = take_dom_q[d]
          - OccWidth'(free_valid_i && !free_tracked_i && free_take_i
                      && free_domain_i == aln_domain_t'(d))
          - OccWidth'(vacate_i && vacate_take_i && vacate_domain_i == aln_domain_t'(d));
      take_none_next[d] = take_active[d] && (left == '0);
    end
    take_none_count = DomCountWidth'($countones(take_none_next));
    for (int unsigned d = 0; d < NumDomains; d++) begin
      take_cap_next[d] = take_dom_next[d]
          + (OccWidth + 2)'(take_none_count != DomCountWidth'(take_none_next[d]));
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_hold_q     <= '0;
      take_cap_room_q <= '1;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        take_cap_room_q[d] <= take_cap_next[d] < (OccWidth + 2)'(TakeLimit);
        if ((pend_q[d][KindTake] != '0) || (take_dom_q[d] != '0)) begin
          take_hold_q[d] <= {HoldWidth{1'b1}};
        end else if (take_hold_q[d] != '0) begin
          take_hold_q[d] <= take_hold_q[d] - 1'b1;
        end
      end
    end
  end

  assign take_cap_room = take_cap_room_q;

  // Weighted parts of the table. A domain whose command waits for room in the table keeps the
  // entries it lacks to its part free of the commands of domains at or over their part, so a
  // domain whose entries wait long (parked dequeues, payload enqueues) cannot fill the table that
  // another domain's commands need. Only a domain that waits for room keeps its shortfall: while
  // the take limit holds every domain's takes, the table has room and the parts must not turn
  // into per-domain caps that would set the weighted shares. A domain below its part is limited
  // only by the rules below, and the kept entry of a domain without a running entry stays exact,
  // so the parts never stop a producer that its domain's waiters need.
  logic [NumDomains-1:0][OccWidth-1:0] occ_next, part_cap, shortfall, kept;
  logic [OccWidth+ClassWidth:0] shortfall_sum;
  logic signed [AvailWidth+1:0] part_avail;
  logic [NumDomains-1:0] part_short_q, table_wait_q;
  logic part_free_q, part_spare_q;

  // A free leaves one entry more and may add one to its domain's shortfall, so leaving it out
  // never loosens the test
  always_comb begin
    shortfall_sum = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      occ_next[d] = occ_q[d] + OccWidth'(s1_valid_q && s1_class_q == class_t'(d))
          + OccWidth'(s2_valid_q && s2_class_q == class_t'(d));
      // A quota below the part caps what the domain may use of it
      part_cap[d] = (quota_i[d] != '0 && OccWidth'(quota_i[d]) < part_i[d]) ? OccWidth'(quota_i[d])
                                                                             : part_i[d];
      shortfall[d] = (table_wait_q[d] && part_cap[d] > occ_next[d]) ? part_cap[d] - occ_next[d]
                                                                      : '0;
      // The entry kept for a domain without a running entry counts here as in avail, and it is
      // one of the entries that the domain lacks to its part
      kept[d] = (shortfall[d] != '0) ? shortfall[d] : OccWidth'(reserved[d]);
      shortfall_sum = shortfall_sum + (OccWidth + ClassWidth + 1)'(kept[d]);
    end
    part_avail = (AvailWidth + 2)'(TableEntries) - (AvailWidth + 2)'(used_q)
        - (AvailWidth + 2)'(s1_valid_q) - (AvailWidth + 2)'(s2_valid_q)
        - (AvailWidth + 2)'(engine_occ_q == '0) - (AvailWidth + 2)'(shortfall_sum);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_short_q <= '0;
      table_wait_q <= '0;
      part_free_q  <= 1'b1;
      part_spare_q <= 1'b1;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        part_short_q[d] <= (shortfall[d] != '0);
        // A domain that found no room waits for it until its last waiting command is granted,
        // so its shortfall still counts in the cycle when a freed entry is handed out
        table_wait_q[d] <= (|kind_pend[d]) && (!table_room[d] || table_wait_q[d]);
      end
      part_free_q  <= part_avail >= 1;
      part_spare_q <= part_avail >= 2;
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      part_room[d] = part_short_q[d] || (s1_valid_q ? part_spare_q : part_free_q);
    end
  end

  always_comb begin
    reserved_count = (ClassWidth + 1)'(engine_occ_q == '0);
    for (int unsigned d = 0; d < NumDomains; d++) begin
      reserved[d] = (occ_q[d] == parked_q[d]);
      reserved_count = reserved_count + (ClassWidth + 1)'(reserved[d]);
    end
    avail = AvailWidth'(TableEntries) - AvailWidth'(used_q) - AvailWidth'(s1_valid_q)
        - AvailWidth'(s2_valid_q) - AvailWidth'(reserved_count);

    for (int unsigned c = 0; c < Classes; c++) begin
      // The engine class is outside the kind limits
      class_open[c] = '1;
      if (c != EngineClass) begin
        class_open[c][KindTake] = open[KindTake] && take_cap_room[c];
      end
      for (int unsigned k = 0; k < Kinds; k++) begin
        kind_pend[c][k] = (pend_q[c][k] != '0) && class_open[c][k];
        kind_one[c][k]  = (pend_q[c][k] == PendWidth'(1)) && class_open[c][k];
      end
      // A lone pending source that stage 2 may be granting now does not count
      lone_in_s2[c] = s2_valid_q && s2_class_q == class_t'(c)
          && ((kind_one[c][KindTake] && !kind_pend[c][KindReturn] && s2_mask_q[KindTake])
              || (kind_one[c][KindReturn] && !kind_pend[c][KindTake] && s2_mask_q[KindReturn]));
      pend_eff[c] = |kind_pend[c] && !lone_in_s2[c];
      // Resume the takes after a hold, else both kinds in the flat order, or only the others. A
      // grant in stage 2 that passes over held takes counts already, because it moves the last
      // grant that the new pick would start from.
      class_resume[c] = kind_pend[c][KindTake] && (resume_q[c] || (s2_valid_q
          && s2_class_q == class_t'(c) && !s2_mask_q[KindTake]));
      class_mask[c] = class_resume[c] ? kinds_t'(1 << KindTake)
                    : class_open[c][KindTake] ? '1 : kinds_t'(1 << KindReturn);
      if (c == EngineClass) begin
        weight_eff[c] = WeightWidth'(1);
        room[c] = (engine_occ_q == '0) ? (avail >= 0) : (avail >= 1);
      end else begin
        weight_eff[c] = (weight_i[c] == '0) ? WeightWidth'(1) : weight_i[c];
        table_room[c] = reserved[c] ? (avail >= 0) : (avail >= 1);
        room[c] = table_room[c] && (reserved[c] || part_room[c])
                   && (quota_i[c] == '0
                       || (OccWidth + 1)'(occ_q[c]) + (OccWidth + 1)'(s2_valid_q
                           && s2_class_q == class_t'(c)) < (OccWidth + 1)'(quota_i[c]));
      end
      requesting[c] = pend_eff[c] && room[c] && !graph_block_q[c];
      eligible[c]   = requesting[c] && !(s1_valid_q && s1_class_q == class_t'(c));
      has_budget[c] = (budget_q[c] != '0);
    end

    // Refill only when some class asks and none of those asking has budget left. With the table
    // full nobody asks, and refilling then would hand every freed entry out in plain round-robin.
    refill = |requesting && ~|(requesting & has_budget);
    candidates = refill ? eligible : (eligible & has_budget);
    pick = start_allow_i && |candidates;

    // First candidate after the last picked class, else the first one
    pick_class = '0;
    for (int c = Classes - 1; c >= 0; c--) begin
      rotated[c] = candidates[c] && (class_t'(c) > rr_q);
      if (candidates[c]) pick_class = class_t'(c);
    end
    for (int c = Classes - 1; c >= 0; c--) begin
      if (rotated[c]) pick_class = class_t'(c);
    end
    pick_mask   = class_mask[pick_class];
    pick_resume = class_resume[pick_class];

    for (int unsigned c = 0; c < Classes; c++) begin
      budget_d[c] = refill ? weight_eff[c] : budget_q[c];
      if (pick && pick_class == class_t'(c)) budget_d[c] = budget_d[c] - 1'b1;
    end
  end

  // Stage 1: group choice
  logic [GroupSize-1:0] s1_bits, s1_after;
  logic [Groups-1:0] s1_row, s1_row_after;
  group_t s1_last_group, s1_group;
  offset_t s1_last_offset;
  logic [GroupSize-1:0] s1_lower;

  index_t s1_last;

  always_comb begin
    s1_last = '0;
    s1_row  = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      if (s1_class_q == class_t'(c)) begin
        s1_last = s1_resume_q ? take_last_q[c] : last_q[c];
        for (int unsigned k = 0; k < Kinds; k++) begin
          if (s1_mask_q[k]) s1_row = s1_row | group_any_q[c][k];
        end
      end
    end
    s1_last_group = group_of(s1_last);
    s1_last_offset = s1_last[GroupBits-1:0];
    s1_bits = group_bits(ready_q & s1_match, s1_last_group);
    for (int unsigned k = 0; k < GroupSize; k++) begin
      s1_after[k] = s1_bits[k] && (offset_t'(k) > s1_last_offset);
    end
    for (int unsigned g = 0; g < Groups; g++) begin
      s1_row_after[g] = s1_row[g] && (group_t'(g) > s1_last_group);
    end
    if (|s1_after) begin
      s1_group = s1_last_group;
      for (int unsigned k = 0; k < GroupSize; k++) begin
        s1_lower[k] = offset_t'(k) > s1_last_offset;
      end
    end else begin
      s1_group = (|s1_row_after) ? first_group(s1_row_after) : first_group(s1_row);
      s1_lower = '1;
    end
  end

  // Sources of the stage 1 class and mask, registered for stage 2 so that its pick starts from
  // flops rather than from 1,152 class compares. A source set in this cycle takes its new tags.
  always_comb begin
    for (int unsigned s = 0; s < Padded; s++) begin
      s1_match[s]   = (class_q[s] == s1_class_q) && s1_mask_q[take_q[s]];
      s2_match_d[s] = s1_match[s];
    end
    if (set_valid_i) begin
      s2_match_d[set_index_i] = (set_class_i == s1_class_q) && s1_mask_q[set_take_i];
    end
  end

  // Stage 2: source choice and commit
  logic [GroupSize-1:0] s2_bits, s2_first, s2_graph_bits, s2_take_bits;
  logic s2_found, s2_blocked, s2_take;
  offset_t s2_offset;

  always_comb begin
    s2_bits = group_bits(ready_q & s2_match_q, s2_group_q) & s2_lower_q;
    s2_found = s2_valid_q && |s2_bits;
    s2_offset = first_offset(s2_bits);
    s2_first = s2_bits & ~(s2_bits - 1'b1);
    commit_index = index_of(s2_group_q, s2_offset);
    s2_graph_bits = '0;
    s2_take_bits = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (s2_group_q == group_t'(g)) begin
        s2_graph_bits = graph_q[g*GroupSize+:GroupSize];
        s2_take_bits  = take_q[g*GroupSize+:GroupSize];
      end
    end
    s2_blocked = s2_found && |(s2_first & s2_graph_bits) && !graph_room_i;
    s2_take = |(s2_first & s2_take_bits);
    commit = s2_found && !s2_blocked;
  end

  // Source and class bookkeeping. The counter and summary bit that a grant decrements are chosen
  // between two values prepared from early signals, because the grant itself arrives late.
  logic [Classes-1:0][Kinds-1:0][Groups-1:0] group_any_d;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      for (int unsigned k = 0; k < Kinds; k++) begin
        for (int unsigned g = 0; g < Groups; g++) begin
          logic [GroupCntWidth-1:0] after_set;
          logic dec_target;
          after_set = group_cnt_q[c][k][g]
              + GroupCntWidth'(set_valid_i && set_class_i == class_t'(c)
                               && group_of(set_index_i) == group_t'(g) && set_take_i == k[0]);
          dec_target = s2_valid_q && s2_class_q == class_t'(c) && s2_group_q == group_t'(g)
              && s2_take == k[0];
          group_cnt_d[c][k][g] = (dec_target && commit) ? after_set - 1'b1 : after_set;
          group_any_d[c][k][g] = (dec_target && commit) ? (after_set != GroupCntWidth'(1))
                                                        : (after_set != '0);
        end
      end
    end
  end

  always_comb begin
    ready_d = ready_q;
    if (set_valid_i) ready_d[set_index_i] = 1'b1;
    if (commit) ready_d[commit_index] = 1'b0;
    graph_block_d = graph_room_i ? '0 : graph_block_q;
    for (int unsigned c = 0; c < Classes; c++) begin
      for (int unsigned k = 0; k < Kinds; k++) begin
        logic [PendWidth-1:0] pend_after_set;
        pend_after_set = pend_q[c][k]
            + PendWidth'(set_valid_i && set_class_i == class_t'(c) && set_take_i == k[0]);
        pend_d[c][k] = (commit && s2_class_q == class_t'(c) && s2_take == k[0]) ?
            pend_after_set - 1'b1 : pend_after_set;
      end
      if (!graph_room_i && s2_blocked && s2_class_q == class_t'(c)) graph_block_d[c] = 1'b1;
    end
  end

  // Table occupancy
  always_comb begin
    occ_d = occ_q;
    parked_d = parked_q;
    engine_occ_d = engine_occ_q;
    used_d = used_q;
    take_used_d = take_used_q;
    take_dom_d = take_dom_q;
    if (commit) used_d = used_d + 1'b1;
    if (commit && s2_take) take_used_d = take_used_d + 1'b1;
    if (free_valid_i && !free_tracked_i && free_take_i) take_used_d = take_used_d - 1'b1;
    if (vacate_i && vacate_take_i) take_used_d = take_used_d - 1'b1;
    // A tracked result gave its table entry back when it left the table
    if (free_valid_i && !free_tracked_i) used_d = used_d - 1'b1;
    if (vacate_i) used_d = used_d - 1'b1;
    if (commit && s2_class_q == class_t'(EngineClass)) engine_occ_d = engine_occ_d + 1'b1;
    if (free_valid_i && free_engine_i) engine_occ_d = engine_occ_d - 1'b1;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (commit && s2_class_q == class_t'(d)) occ_d[d] = occ_d[d] + 1'b1;
      if (commit && s2_take && s2_class_q == class_t'(d)) take_dom_d[d] = take_dom_d[d] + 1'b1;
      if (free_valid_i && !free_tracked_i && free_take_i && free_domain_i == aln_domain_t'(d)) begin
        take_dom_d[d] = take_dom_d[d] - 1'b1;
      end
      if (vacate_i && vacate_take_i && vacate_domain_i == aln_domain_t'(d)) begin
        take_dom_d[d] = take_dom_d[d] - 1'b1;
      end
      if (free_valid_i && !free_engine_i && free_domain_i == aln_domain_t'(d)) begin
        occ_d[d] = occ_d[d] - 1'b1;
      end
      if (park_valid_i && park_domain_i == aln_domain_t'(d)) parked_d[d] = parked_d[d] + 1'b1;
      if (unpark_valid_i && unpark_domain_i == aln_domain_t'(d)) parked_d[d] = parked_d[d] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= '0;
      group_cnt_q   <= '0;
      group_any_q   <= '0;
      pend_q        <= '0;
      last_q        <= '0;
      take_last_q   <= '0;
      resume_q      <= '0;
      budget_q      <= '0;
      graph_block_q <= '0;
      rr_q          <= '0;
      occ_q         <= '0;
      parked_q      <= '0;
      engine_occ_q  <= '0;
      used_q        <= '0;
      take_used_q   <= '0;
      take_dom_q    <= '0;
      s1_valid_q    <= 1'b0;
      s1_class_q    <= '0;
      s1_mask_q     <= '0;
      s1_resume_q   <= 1'b0;
      s2_valid_q    <= 1'b0;
      s2_class_q    <= '0;
      s2_mask_q     <= '0;
      s2_resume_q   <= 1'b0;
      s2_group_q    <= '0;
      s2_lower_q    <= '0;
      s2_match_q    <= '0;
      grant_valid_o <= 1'b0;
      grant_index_o <= '0;
      grant_class_q <= '0;
    end else begin
      ready_q       <= ready_d;
      group_cnt_q   <= group_cnt_d;
      group_any_q   <= group_any_d;
      pend_q        <= pend_d;
      budget_q      <= budget_d;
      graph_block_q <= graph_block_d;
      occ_q         <= occ_d;
      parked_q      <= parked_d;
      engine_occ_q  <= engine_occ_d;
      used_q        <= used_d;
      take_used_q   <= take_used_d;
      take_dom_q    <= take_dom_d;
      if (pick) rr_q <= pick_class;
      for (int unsigned c = 0; c < Classes; c++) begin
        if (commit && s2_class_q == class_t'(c)) begin
          last_q[c] <= commit_index;
          if (s2_take) take_last_q[c] <= commit_index;
          // A grant that passed over held takes of the class
          resume_q[c] <= !s2_take && (resume_q[c] || (!s2_mask_q[KindTake] && pend_q[c][KindTake] != '0));
        end
      end
      s1_valid_q    <= pick;
      s1_class_q    <= pick_class;
      s1_mask_q     <= pick_mask;
      s1_resume_q   <= pick_resume;
      s2_valid_q    <= s1_valid_q;
      s2_class_q    <= s1_class_q;
      s2_mask_q     <= s1_mask_q;
      s2_resume_q   <= s1_resume_q;
      s2_group_q    <= s1_group;
      s2_lower_q    <= s1_lower;
      s2_match_q    <= s2_match_d;
      grant_valid_o <= commit;
      grant_index_o <= commit_index;
      grant_class_q <= s2_class_q;
    end
  end

  // Class, graph and kind tags need no reset, because a tag is read only while its ready bit is set
  always_ff @(posedge clk_i) begin
    if (set_valid_i) begin
      class_q[set_index_i] <= set_class_i;
      graph_q[set_index_i] <= set_graph_i;
      take_q[set_index_i]  <= set_take_i;
    end
  end

  assign inflight_o = 2'(s1_valid_q) + 2'(s2_valid_q);
  assign commit_stage_o = s2_valid_q;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      grant_evt_o[d] = grant_valid_o && grant_class_q == class_t'(d);
      waiting_o[d]   = (pend_q[d] != '0);
      active_o[d]    = (pend_q[d] != '0) || (occ_q[d] != '0);
    end
  end

  // Interface rules
  `ALN_ASSERT(SetFree, set_valid_i |-> !ready_q[set_index_i])
  `ALN_ASSERT(SetInRange, set_valid_i |-> set_index_i < IdxWidth'(Sources))
  `ALN_ASSERT(SetClassInRange, set_valid_i |-> set_class_i <= class_t'(EngineClass))
  `ALN_ASSERT(FreeOwned,
              free_valid_i |-> (free_engine_i ? engine_occ_q != '0 : occ_q[free_domain_i] != '0))
  `ALN_ASSERT(TrackedNotEngine, free_valid_i && free_tracked_i |-> !free_engine_i)
  `ALN_ASSERT(VacateOwned, vacate_i |-> used_q != '0)
  `ALN_ASSERT(ParkOwned, park_valid_i |-> parked_q[park_domain_i] < occ_q[park_domain_i])
  `ALN_ASSERT(UnparkOwned, unpark_valid_i |-> parked_q[unpark_domain_i] != '0)

  // Table and quota limits
  `ALN_ASSERT(TableLimit, used_q <= OccWidth'(TableEntries))
  `ALN_ASSERT(TakeLimit_A, 32'(take_used_q) <= TakeLimit)
`ifndef SYNTHESIS
  int unsigned take_dom_sum;

  always_comb begin
    take_dom_sum = 0;
    for (int unsigned d = 0; d < NumDomains; d++) take_dom_sum += 32'(take_dom_q[d]);
  end

  `ALN_ASSERT(TakeCountsAgree_A, 32'(take_used_q) == take_dom_sum)
`endif
  `ALN_ASSERT(TakeDomainOwned_A,
              vacate_i && vacate_take_i |-> take_dom_q[DomIdxWidth'(vacate_domain_i)] != '0)
  `ALN_ASSERT(
      FreeTakeDomainOwned_A,
      free_valid_i && !free_tracked_i && free_take_i |-> take_dom_q[DomIdxWidth'(free_domain_i)] != '0)
  `ALN_COVER(TakeCapHeld_C, open[KindTake] && pend_q[0][KindTake] != '0 && !take_cap_room[0])
  `ALN_COVER(PartHeld_C, pend_eff[0] && !part_room[0] && (avail >= 1))
  `ALN_ASSERT(PartWithinAvail_A, part_avail <= (AvailWidth + 2)'(avail))
  `ALN_ASSERT(SetTakeNotEngine, set_valid_i && set_take_i |-> set_class_i != class_t'(EngineClass))
  `ALN_ASSERT(FreeTakeOwned, free_valid_i && !free_tracked_i && free_take_i |-> take_used_q != '0)
  `ALN_ASSERT(VacateTakeOwned, vacate_i && vacate_take_i |-> take_used_q != '0)
  `ALN_COVER(TakeHeld, pend_q[0][KindTake] != '0 && !open[KindTake] && commit)
  `ALN_COVER(TakesResumed, commit && s2_resume_q)
  `ALN_ASSERT(
      QuotaAtGrant,
      commit && s2_class_q != class_t'(EngineClass) |-> quota_i[s2_class_q] == '0 || (OccWidth + 1)'(occ_q[s2_class_q]) < (OccWidth + 1)'(quota_i[s2_class_q]))
  `ALN_ASSERT(CommitPending, commit |-> ready_q[commit_index])
  `ALN_COVER(BackToBack, grant_valid_o && commit)

  // Grant bound monitors, kept in simulation and in the proof
`ifdef SYNTHESIS
`ifdef FORMAL
  `define ALN_ARB_MONITORS
`endif
`else
  `define ALN_ARB_MONITORS
`endif

`ifdef ALN_ARB_MONITORS
`ifdef FORMAL
  localparam int unsigned MonWidth = 8;
`else
  localparam int unsigned MonWidth = 32;
`endif
  logic [Padded-1:0][MonWidth-1:0] overtaken_q, waited_q;
  logic [Classes-1:0][MonWidth-1:0] gap_q;
  logic [MonWidth-1:0] weight_sum;
  logic [Classes-1:0][MonWidth-1:0] gap_bound;
  logic [Padded-1:0][MonWidth-1:0] wait_bound;

  always_comb begin
    weight_sum = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      weight_sum = weight_sum + MonWidth'(weight_eff[c]);
    end
    for (int unsigned c = 0; c < Classes; c++) begin
      gap_bound[c] = weight_sum - MonWidth'(weight_eff[c]) + MonWidth'(Classes - 1);
    end
    for (int unsigned s = 0; s < Padded; s++) begin
      wait_bound[s] = MonWidth'(Sources) * (gap_bound[class_q[s]] + 1'b1);
    end
  end

  // Flat round-robin order: no source of a kind in the pick's mask that was pending when stage 1
  // looked lies between the last grant that the pick started from and the new one
  logic [Padded-1:0] ready_prev_q, rr_skip, rr_restart, kind_open;
  index_t rr_last;

  function automatic int unsigned rr_dist(index_t from, index_t to);
    return (int'(to) + Padded - int'(from) - 1) % Padded;
  endfunction

  always_comb begin
    rr_last = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      if (s2_class_q == class_t'(c)) rr_last = s2_resume_q ? take_last_q[c] : last_q[c];
    end
    for (int unsigned s = 0; s < Padded; s++) begin
      rr_skip[s] = commit && ready_prev_q[s] && ready_q[s] && class_q[s] == s2_class_q
          && s2_mask_q[take_q[s]] && commit_index != index_t'(s)
          && rr_dist(rr_last, index_t'(s)) < rr_dist(rr_last, commit_index);
      // Passed over while held, or the takes resumed from an older grant: the wait starts again
      rr_restart[s] = commit && ready_q[s] && class_q[s] == s2_class_q && commit_index != index_t'(s)
          && ((!s2_mask_q[take_q[s]] && rr_dist(rr_last, index_t'(s)) <
          rr_dist(rr_last, commit_index)) || (s2_resume_q && take_q[s]));
      kind_open[s] = class_open[class_q[s]][take_q[s]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_prev_q <= '0;
    end else begin
      ready_prev_q <= ready_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Padded; s++) begin
        overtaken_q[s] <= '0;
        waited_q[s] <= '0;
      end
      gap_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Padded; s++) begin
        if (!ready_q[s] || (commit && commit_index == index_t'(s)) || rr_restart[s]) begin
          overtaken_q[s] <= '0;
          waited_q[s] <= '0;
        end else if (commit) begin
          if (s2_class_q == class_q[s] && s2_mask_q[take_q[s]]) begin
            overtaken_q[s] <= overtaken_q[s] + 1'b1;
          end
          if (requesting[class_q[s]] && kind_open[s]) waited_q[s] <= waited_q[s] + 1'b1;
        end
      end
      for (int unsigned c = 0; c < Classes; c++) begin
        // A graph command held back for lack of room also takes its domain's turn
        if ((commit || s2_blocked) && s2_class_q == class_t'(c)) begin
          gap_q[c] <= '0;
        end else if (commit && requesting[c]) begin
          gap_q[c] <= gap_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < Padded; s++) begin : gen_source_bound
    `ALN_ASSERT(FlatRoundRobin, !rr_skip[s])
    `ALN_ASSERT(OvertakenBound, overtaken_q[s] <= MonWidth'(Sources - 1))
    `ALN_ASSERT(WaitBound, ready_q[s] |-> waited_q[s] < wait_bound[s])
  end
  for (genvar c = 0; c < Classes; c++) begin : gen_class_bound
    `ALN_ASSERT(GapBound, gap_q[c] <= gap_bound[c])
  end

`ifdef FORMAL
  // Immediate forms of the same properties for the proof, in groups that it can take one by one
`ifdef ALN_FV_LIMITS
  always_comb begin
    if (rst_ni) begin
      assert (used_q <= OccWidth'(TableEntries));
      assert (32'(take_used_q) <= TakeLimit);
      // The parts' test never finds a free entry that avail keeps
      assert (part_avail <= (AvailWidth + 2)'(avail));
      for (int unsigned d = 0; d < NumDomains; d++) begin
        assert (quota_i[d] == '0 || occ_q[d] <= (OccWidth)'(quota_i[d]));
      end
    end
  end
`endif
`ifdef ALN_FV_LEMMAS
  // Helper invariants: the class counters match the ready bits, and one class holds one stage
  always_comb begin
    if (rst_ni) begin
      for (int unsigned c = 0; c < Classes; c++) begin
        for (int unsigned t = 0; t < Kinds; t++) begin
          int unsigned in_class;
          in_class = 0;
          for (int unsigned g = 0; g < Groups; g++) begin
            int unsigned in_group;
            in_group = 0;
            for (int unsigned k = 0; k < GroupSize; k++) begin
              if (ready_q[g*GroupSize+k] && class_q[g*GroupSize+k] == class_t'(c)
                  && take_q[g*GroupSize+k] == t[0]) begin
                in_group++;
              end
            end
            assert (32'(group_cnt_q[c][t][g]) == in_group);
            assert (group_any_q[c][t][g] == (in_group != 0));
            in_class += in_group;
          end
          assert (32'(pend_q[c][t]) == in_class);
        end
      end
      for (int unsigned s = 0; s < Padded; s++) begin
        assert (!(ready_q[s] && take_q[s] && class_q[s] == class_t'(EngineClass)));
      end
      for (int unsigned s = Sources; s < Padded; s++) assert (!ready_q[s]);
      for (int unsigned s = 0; s < Padded; s++) begin
        assert (s2_match_q[s] == ((class_q[s] == s2_class_q) && s2_mask_q[take_q[s]]));
      end
      assert (!(s1_valid_q && s2_valid_q && s1_class_q == s2_class_q));
    end
  end
`endif
`ifdef ALN_FV_ORDER
  always_comb begin
    if (rst_ni) begin
      for (int unsigned s = 0; s < Padded; s++) begin
        assert (!rr_skip[s]);
      end
    end
  end
`endif
`ifdef ALN_FV_GAP
  // The total wait follows from this bound and the order above, so only simulation checks it
  always_comb begin
    if (rst_ni) begin
      for (int unsigned c = 0; c < Classes; c++) begin
        assert (gap_q[c] <= gap_bound[c]);
      end
    end
  end
`endif
`endif
  `undef ALN_ARB_MONITORS
`endif

endmodule
