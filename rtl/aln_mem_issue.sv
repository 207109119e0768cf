// Memory port issue stage: access slots, hazards and the pick
//
// A granted access is compared in the next cycle with the outstanding accesses, with the one that
// issues and with the older accesses in slots, and then takes a slot of its requester and kind:
// one of four write slots, or one of eight read slots of which reads waiting for writes may hold
// the four beyond those that independent reads need. One ready slot is picked per cycle, its
// requester chosen by the shares, and
// the picked access issues in the next cycle. We count the room for each pick with the access that
// issues now, so an issue never lacks an ID, a table entry or a FIFO place. A picked write enters
// the write order at once, so its data can be taken while its address issues.
module aln_mem_issue
  import aln_pkg::*;
  import aln_mem_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic [MemRequesters-1:0][WeightWidth-1:0] share_i,

    input  logic    [MemRequesters-1:0]      grant_i,
    input  logic    [MemRequesters-1:0]      grant_write_i,
    input  access_t                          granted_i,
    output logic    [MemRequesters-1:0][1:0] open_o,

    input logic    [ ReadIds-1:0]                 rd_busy_i,
    input span_t   [ ReadIds-1:0]                 rd_span_i,
    input logic    [WriteMax-1:0]                 wr_busy_i,
    input span_t   [WriteMax-1:0]                 wr_span_i,
    input logic    [WriteMax-1:0][ManIdWidth-1:0] wr_id_i,
    input logic                                   rd_id_ready_i,
    input logic                                   rd_id_spare_i,
    input rd_idx_t                                rd_free_id_i,
    input logic                                   wr_entry_ready_i,
    input logic                                   wr_entry_spare_i,
    input wr_idx_t                                wr_free_entry_i,
    input logic                                   wr_id_ready_i,

    input logic [  AddrCountWidth-1:0] ar_count_i,
    input logic [  AddrCountWidth-1:0] aw_count_i,
    input logic [WorderCountWidth-1:0] worder_count_i,

    output logic                      order_push_o,
    output req_idx_t                  order_requester_o,
    output logic                      issue_read_o,
    output logic                      issue_write_o,
    output access_t                   issue_o,
    output logic                      issue_chain_o,
    output logic     [ManIdWidth-1:0] issue_chain_id_o,

    // Slot contents, kept beside the issue stage
    output logic                            slot_load_o,
    output logic    [IssueSlotIdxWidth-1:0] slot_load_idx_o,
    output access_t                         slot_access_o,
    input  logic    [       IssueSlots-1:0] slot_overlap_i,
    input  logic    [       IssueSlots-1:0] slot_write_i,
    output logic    [IssueSlotIdxWidth-1:0] slot_read_idx_o,
    input  access_t                         slot_read_i
);

  `include "aln_assert.svh"

  localparam int unsigned UsedWidth = $clog2(ReadSlots + 2);
  localparam int unsigned Slots = IssueSlots;
  localparam int unsigned SlotIdxWidth = IssueSlotIdxWidth;

  typedef logic [SlotIdxWidth-1:0] slot_idx_t;
  typedef logic [Slots-1:0] slot_vec_t;

  // A requester's read slots come first, then its write slots
  function automatic int unsigned slot_base(req_idx_t requester, logic write);
    return 32'(requester) * ReqSlots + (write ? ReadSlots : 0);
  endfunction

  function automatic logic slot_is_write(int unsigned slot);
    return (slot % ReqSlots) >= ReadSlots;
  endfunction

  // Slots
  slot_vec_t slot_valid_q, slot_valid_d;
  slot_vec_t slot_write;
  logic [Slots-1:0][ReadIds-1:0] slot_rd_hit_q;
  logic [Slots-1:0][WriteMax-1:0] slot_wr_hit_q;
  slot_vec_t [Slots-1:0] slot_after_q;
  // Older writes of the same requester, by its write slot. They only order the issue.
  logic [Slots-1:0][KindSlots-1:0] slot_order_q;
  slot_vec_t pick_grant_q;

  // Room per requester and kind, registered to keep the request ports off the slot logic. A slot
  // counts from the grant, and frees in the cycle after its access issues. A read counts against
  // the four slots of independent reads unless it was seen waiting for a write in this cycle, so a
  // read that has just taken its slot counts there.
  logic [MemRequesters-1:0][1:0] open_d, open_q;
  slot_vec_t slot_waits;

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      logic [ReadSlots-1:0] reads, reads_free;
      logic [KindSlots-1:0] writes;
      logic [UsedWidth-1:0] read_used, read_issuable, write_used;
      reads = slot_valid_d[slot_base(req_idx_t'(r), 1'b0)+:ReadSlots];
      reads_free = reads & ~(slot_valid_q[slot_base(req_idx_t'(r), 1'b0)+:ReadSlots] &
                             slot_waits[slot_base(req_idx_t'(r), 1'b0)+:ReadSlots]);
      writes = slot_valid_d[slot_base(req_idx_t'(r), 1'b1)+:KindSlots];
      read_used = UsedWidth'($countones(reads)) + UsedWidth'(grant_i[r] && !grant_write_i[r]);
      read_issuable = UsedWidth'($countones(reads_free)) +
          UsedWidth'(grant_i[r] && !grant_write_i[r]);
      write_used = UsedWidth'($countones(writes)) + UsedWidth'(grant_i[r] && grant_write_i[r]);
      open_d[r][0] = (32'(read_used) < ReadSlots) && (32'(read_issuable) < KindSlots);
      open_d[r][1] = (32'(write_used) < KindSlots);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_d;
    end
  end

  assign open_o = open_q;

  // Compare register
  logic cmp_valid_q;
  access_t cmp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_q       <= '0;
    end else begin
      cmp_valid_q <= (grant_i != '0);
      cmp_q       <= granted_i;
    end
  end

  // Pick stage. A slot's hazards are registered a cycle ahead of its pick and two ahead of its
  // issue. The lag only errs on the safe side, because outstanding accesses only retire, and a slot
  // whose hazards were just added is held back for the cycle in which they are evaluated.
  slot_vec_t slot_ready;
  slot_vec_t slot_clear_d, slot_clear_q, slot_chain_d, slot_chain_q, slot_fresh_d;
  logic [Slots-1:0][ManIdWidth-1:0] slot_chain_id_d, slot_chain_id_q;
  logic pick_valid_q, pick_write_q, pick_chain_q;
  slot_idx_t pick_idx_q;
  logic [ManIdWidth-1:0] pick_chain_id_q;
  logic iss_read, iss_write, iss_chain;
  logic rd_room, wr_room;

  assign iss_read = pick_valid_q && !pick_write_q;
  assign iss_write = pick_valid_q && pick_write_q;

  // Room for one more access of a kind after the one that issues now. Pops are not counted, which
  // only errs on the safe side. The write order has taken the issuing write already.
  assign rd_room = (iss_read ? rd_id_spare_i : rd_id_ready_i)
                   && (32'(ar_count_i) + 32'(iss_read) < AddrDepth);
  assign wr_room = (iss_write ? wr_entry_spare_i : wr_entry_ready_i)
                   && (32'(aw_count_i) + 32'(iss_write) < AddrDepth)
                   && (32'(worder_count_i) < WriteMax);

  // Recorded hazards whose access is still outstanding
  logic [Slots-1:0][ ReadIds-1:0] slot_rd_live;
  logic [Slots-1:0][WriteMax-1:0] slot_wr_live;

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      logic [ManIdWidth-1:0] id_or, id_and;
      slot_rd_live[k] = slot_rd_hit_q[k] & rd_busy_i;
      slot_wr_live[k] = slot_wr_hit_q[k] & wr_busy_i;
      id_or = '0;
      id_and = '1;
      for (int w = 0; w < WriteMax; w++) begin
        if (slot_wr_live[k][w]) begin
          id_or  = id_or | wr_id_i[w];
          id_and = id_and & wr_id_i[w];
        end
      end
      slot_chain_d[k] = (slot_wr_live[k] != '0);
      slot_chain_id_d[k] = id_or;
      if (slot_is_write(k)) begin
        slot_clear_d[k] = (slot_rd_live[k] == '0) && ((slot_wr_live[k] == '0) || (id_or == id_and));
      end else begin
        slot_clear_d[k] = (slot_wr_live[k] == '0);
      end
    end
  end

  // A write may be picked while the older write that it follows issues
  logic [MemRequesters-1:0][KindSlots-1:0] issuing_write;

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      issuing_write[r] = pick_grant_q[slot_base(req_idx_t'(r), 1'b1)+:KindSlots];
      for (int i = 0; i < ReqSlots; i++) begin
        int unsigned k;
        k = slot_base(req_idx_t'(r), 1'b0) + i;
        slot_ready[k] = slot_valid_q[k] && !pick_grant_q[k] && (slot_after_q[k] == '0)
                        && ((slot_order_q[k] & ~issuing_write[r]) == '0) && slot_clear_q[k]
                        && ((i < ReadSlots) ? rd_room : wr_room);
      end
    end
  end

  // Reads held by a hazard, for the room count
  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      slot_waits[k] = !slot_is_write(k) && (!slot_clear_q[k] || (slot_after_q[k] != '0));
    end
  end

  // The requester is chosen by its share again, so the shares hold also when every slot is full,
  // and within the requester its reads go first
  logic [MemRequesters-1:0] req_ready_any, pick_req;
  logic [MemRequesters-1:0][ReqSlots-1:0] req_first;

  always_comb begin
    for (int r = 0; r < MemRequesters; r++) begin
      req_ready_any[r] = 1'b0;
      req_first[r] = '0;
      for (int i = ReqSlots - 1; i >= 0; i--) begin
        if (slot_ready[slot_base(req_idx_t'(r), 1'b0)+i]) begin
          req_ready_any[r] = 1'b1;
          req_first[r] = '0;
          req_first[r][i] = 1'b1;
        end
      end
    end
  end

  aln_wrr_arb #(
      .Width(MemRequesters)
  ) u_fire_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_ready_any),
      .weight_i (share_i),
      .grant_o  (pick_req),
      .advance_i(1'b1)
  );

  slot_vec_t pick_grant;
  slot_idx_t pick_idx;
  req_idx_t  pick_requester;
  logic pick_write, pick_chain;
  logic [ManIdWidth-1:0] pick_chain_id;

  always_comb begin
    pick_grant = '0;
    pick_write = 1'b0;
    pick_requester = '0;
    for (int r = 0; r < MemRequesters; r++) begin
      if (pick_req[r]) begin
        pick_grant[slot_base(req_idx_t'(r), 1'b0)+:ReqSlots] = req_first[r];
        pick_write = (req_first[r][ReqSlots-1:ReadSlots] != '0);
        pick_requester = req_idx_t'(r);
      end
    end
    pick_chain = 1'b0;
    pick_chain_id = '0;
    for (int k = 0; k < Slots; k++) begin
      if (pick_grant[k]) begin
        pick_chain    = pick_chain | slot_chain_q[k];
        pick_chain_id = pick_chain_id | slot_chain_id_q[k];
      end
    end
  end

  aln_onehot_index #(
      .Width(Slots)
  ) u_pick_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(pick_grant),
      .index_o (pick_idx)
  );

  // The AWID that a chained write takes comes from the same evaluation as its hazards
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q    <= 1'b0;
      pick_grant_q    <= '0;
      pick_idx_q      <= '0;
      pick_write_q    <= 1'b0;
      pick_chain_q    <= 1'b0;
      pick_chain_id_q <= '0;
    end else begin
      pick_valid_q    <= (req_ready_any != '0);
      pick_grant_q    <= pick_grant;
      pick_idx_q      <= pick_idx;
      pick_write_q    <= pick_write;
      pick_chain_q    <= pick_chain;
      pick_chain_id_q <= pick_chain_id;
    end
  end

  // Issue stage
  logic fire;
  slot_idx_t fire_idx;
  access_t sel;

  assign fire      = pick_valid_q;
  assign fire_idx  = pick_idx_q;
  assign iss_chain = iss_write && pick_chain_q;

  // Compare stage: overlaps with the outstanding accesses, the access issuing now and the older
  // accesses still in their slots, which must issue first
  logic [ReadIds-1:0] cmp_rd_hit, cmp_rd_load;
  logic [WriteMax-1:0] cmp_wr_hit, cmp_wr_load;
  slot_vec_t cmp_overlap, cmp_after;
  logic [KindSlots-1:0] cmp_order;
  logic cmp_meets_fire;

  always_comb begin
    for (int i = 0; i < ReadIds; i++) begin
      cmp_rd_hit[i] = rd_busy_i[i] && spans_overlap(rd_span_i[i], cmp_q.span);
    end
    for (int i = 0; i < WriteMax; i++) begin
      cmp_wr_hit[i] = wr_busy_i[i] && spans_overlap(wr_span_i[i], cmp_q.span);
    end
    for (int k = 0; k < Slots; k++) begin
      cmp_after[k] = slot_valid_q[k] && !pick_grant_q[k] && (slot_write[k] || cmp_q.write)
                     && cmp_overlap[k];
    end
    cmp_meets_fire = ((cmp_overlap & pick_grant_q) != '0);
    cmp_rd_load = cmp_rd_hit;
    cmp_wr_load = cmp_wr_hit;
    if (cmp_meets_fire) begin
      if (pick_write_q) begin
        cmp_wr_load[wr_free_entry_i] = 1'b1;
      end else begin
        cmp_rd_load[rd_free_id_i] = 1'b1;
      end
    end
    cmp_order = '0;
    for (int r = 0; r < MemRequesters; r++) begin
      if (cmp_q.write && cmp_q.requester == req_idx_t'(r)) begin
        cmp_order = slot_valid_q[slot_base(req_idx_t'(r), 1'b1)+:KindSlots] & ~issuing_write[r];
      end
    end
  end

  // Hazards of the compared access as it takes its slot. One that meets the access issuing now is
  // evaluated again in the next cycle, when that access is in the tables, so the chain here leaves
  // that access out.
  logic cmp_clear, cmp_chain;
  logic [ManIdWidth-1:0] cmp_chain_id;

  always_comb begin
    logic [ManIdWidth-1:0] id_and;
    cmp_chain_id = '0;
    id_and = '1;
    for (int w = 0; w < WriteMax; w++) begin
      if (cmp_wr_hit[w]) begin
        cmp_chain_id = cmp_chain_id | wr_id_i[w];
        id_and = id_and & wr_id_i[w];
      end
    end
    cmp_chain = (cmp_wr_hit != '0);
    if (cmp_q.write) begin
      cmp_clear = !cmp_meets_fire && (cmp_rd_hit == '0) && (!cmp_chain || cmp_chain_id == id_and);
    end else begin
      cmp_clear = !cmp_meets_fire && !cmp_chain;
    end
  end

  // Free slot of the compared access's requester and kind
  slot_idx_t load_idx;
  logic load_found;

  always_comb begin
    load_idx   = '0;
    load_found = 1'b0;
    if (cmp_q.write) begin
      for (int i = KindSlots - 1; i >= 0; i--) begin
        if (!slot_valid_q[slot_base(cmp_q.requester, 1'b1)+i]) begin
          load_idx   = slot_idx_t'(slot_base(cmp_q.requester, 1'b1) + i);
          load_found = 1'b1;
        end
      end
    end else begin
      for (int i = ReadSlots - 1; i >= 0; i--) begin
        if (!slot_valid_q[slot_base(cmp_q.requester, 1'b0)+i]) begin
          load_idx   = slot_idx_t'(slot_base(cmp_q.requester, 1'b0) + i);
          load_found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    slot_valid_d = slot_valid_q & ~pick_grant_q;
    if (cmp_valid_q) begin
      slot_valid_d[load_idx] = 1'b1;
    end
  end

  // Slots that gain hazards from the access issuing now are evaluated again first
  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      slot_fresh_d[k] = ((slot_after_q[k] & pick_grant_q) != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_clear_q    <= '0;
      slot_chain_q    <= '0;
      slot_chain_id_q <= '0;
    end else begin
      slot_clear_q    <= slot_clear_d & ~slot_fresh_d;
      slot_chain_q    <= slot_chain_d;
      slot_chain_id_q <= slot_chain_id_d;
      if (cmp_valid_q) begin
        slot_clear_q[load_idx]    <= cmp_clear;
        slot_chain_q[load_idx]    <= cmp_chain;
        slot_chain_id_q[load_idx] <= cmp_chain_id;
      end
    end
  end

  // Slot contents: the compared access loads its slot, and the issuing access is read out
  assign slot_load_o     = cmp_valid_q;
  assign slot_load_idx_o = load_idx;
  assign slot_access_o   = cmp_q;
  assign cmp_overlap     = slot_overlap_i;
  assign slot_write      = slot_write_i;
  assign slot_read_idx_o = fire_idx;
  assign sel             = slot_read_i;

  // Slot update. The issuing access becomes a hazard of every slot that overlaps it and waited for
  // it, and releases the later writes of its requester.
  //
  // A hazard bit is dropped in the first cycle its entry or ID shows free. Otherwise it would stand
  // for whatever unrelated access takes that entry next. The bit set for the access issuing now
  // survives, because its entry shows busy from the next cycle on. The tables hand out only entries
  // that show free in the cycle they are taken (TakesFreeId_A, TakesFreeEntry_A), so no bit can
  // skip that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_rd_hit_q <= '0;
      slot_wr_hit_q <= '0;
      slot_after_q  <= '0;
      slot_order_q  <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      for (int k = 0; k < Slots; k++) begin
        slot_after_q[k]  <= slot_after_q[k] & ~pick_grant_q;
        slot_rd_hit_q[k] <= slot_rd_live[k];
        slot_wr_hit_q[k] <= slot_wr_live[k];
        if (slot_fresh_d[k]) begin
          if (pick_write_q) begin
            slot_wr_hit_q[k][wr_free_entry_i] <= 1'b1;
          end else begin
            slot_rd_hit_q[k][rd_free_id_i] <= 1'b1;
          end
        end
      end
      for (int r = 0; r < MemRequesters; r++) begin
        for (int i = 0; i < KindSlots; i++) begin
          slot_order_q[slot_base(req_idx_t'(r), 1'b1)+i] <=
              slot_order_q[slot_base(req_idx_t'(r), 1'b1)+i] & ~issuing_write[r];
        end
      end
      if (cmp_valid_q) begin
        slot_rd_hit_q[load_idx] <= cmp_rd_load;
        slot_wr_hit_q[load_idx] <= cmp_wr_load;
        slot_after_q[load_idx]  <= cmp_after;
        slot_order_q[load_idx]  <= cmp_order;
      end
    end
  end

  assign order_push_o      = pick_write && (req_ready_any != '0);
  assign order_requester_o = pick_requester;
  assign issue_read_o      = iss_read;
  assign issue_write_o     = iss_write;
  assign issue_o           = sel;
  assign issue_chain_o     = pick_chain_q;
  assign issue_chain_id_o  = pick_chain_id_q;

  // Assertions
`ifndef SYNTHESIS
  // The hazards of an issuing access were evaluated two cycles before it issues. An ID that retired
  // and was given to a new access since then does not count.
  logic [1:0][ ReadIds-1:0] rd_busy_prev_q;
  logic [1:0][WriteMax-1:0] wr_busy_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_prev_q <= '0;
      wr_busy_prev_q <= '0;
    end else begin
      rd_busy_prev_q <= {rd_busy_prev_q[0], rd_busy_i};
      wr_busy_prev_q <= {wr_busy_prev_q[0], wr_busy_i};
    end
  end

  `ALN_ASSERT(
      ReadNeverAfterWrite_A,
      iss_read |-> (slot_wr_hit_q[fire_idx] & wr_busy_i & wr_busy_prev_q[0] & wr_busy_prev_q[1]) == '0)
  `ALN_ASSERT(
      WriteNeverAfterRead_A,
      iss_write |-> (slot_rd_hit_q[fire_idx] & rd_busy_i & rd_busy_prev_q[0] & rd_busy_prev_q[1]) == '0)
`endif
  `ALN_ASSERT(TakesFreeId_A, iss_read |-> !rd_busy_i[rd_free_id_i])
  `ALN_ASSERT(TakesFreeEntry_A, iss_write |-> !wr_busy_i[wr_free_entry_i])
  `ALN_ASSERT(FireAfterOlder_A,
              fire |-> slot_after_q[fire_idx] == '0 && slot_order_q[fire_idx] == '0)
  `ALN_ASSERT(FireFromSlot_A, fire |-> slot_valid_q[fire_idx] && sel.write == pick_write_q)
  `ALN_ASSERT(ReadHasRoom_A, iss_read |-> rd_id_ready_i && 32'(ar_count_i) < AddrDepth)
  `ALN_ASSERT(WriteHasRoom_A,
              iss_write |-> wr_entry_ready_i && wr_id_ready_i && 32'(aw_count_i) < AddrDepth)
  `ALN_ASSERT(OrderHasRoom_A, order_push_o |-> 32'(worder_count_i) < WriteMax)
  `ALN_ASSERT(SlotLoadWhenFree_A, cmp_valid_q |-> load_found)
  `ALN_ASSERT(PickOneHot_A, $onehot0(pick_grant) && (pick_grant != '0) == (req_ready_any != '0))
  `ALN_COVER(ChainedWrite_C, iss_chain)
  `ALN_COVER(ReadPassesWaitingWrite_C, iss_read && (slot_valid_q & ~slot_ready) != '0)
  `ALN_COVER(ReadWaitsForWrite_C, cmp_valid_q && !cmp_q.write && cmp_wr_hit != '0)
  `ALN_COVER(SixSlotsWaiting_C, $countones(slot_valid_q & ~slot_ready) >= 6)
  `ALN_COVER(FiveReadsWaiting_C, $countones(slot_valid_q & slot_waits) >= 5)
  `ALN_ASSERT(LoadKindMatches_A, cmp_valid_q |-> slot_is_write(32'(load_idx)) == cmp_q.write)
  `ALN_COVER(WaitsForOlderSlot_C, cmp_valid_q && cmp_after != '0)
  `ALN_COVER(WriteFollowsIssuingWrite_C,
             pick_write && req_ready_any != '0 && slot_order_q[pick_idx] != '0)

endmodule
