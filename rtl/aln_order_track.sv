// Completion tracker of the ordering table
//
// An operation whose only remaining work is the write it has just queued leaves the ordering table
// and takes a slot here with its finished result. We give its write the slot number as memory tag
// when the queue manager issues it, and the slot's result goes out once the write response is back,
// in the order the responses arrive. A write error turns the result into MEM_ERROR and faults the
// handle in the descriptor cache, whose line stays pinned while the slot is busy. A result also waits
// for the earlier tracked writes of its handle that the queue manager saw open at its decision, and
// leaves as MEM_ERROR when one of them failed. A completion without a write of its own can take a
// slot too, only to wait for those writes.
module aln_order_track
  import aln_pkg::*;
#(
    parameter int unsigned Entries = OtEntries
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        take_valid_i,
    input  aln_result_t take_result_i,
    input  aln_domain_t take_domain_i,
    input  aln_gaddr_t  take_handle_i,
    output logic        room_o,

    input  aln_gaddr_t       watch_handle_i,
    output aln_track_watch_t watch_o,
    input  aln_track_dep_t   take_dep_i,
    input  logic             drop_valid_i,
    input  aln_gaddr_t       drop_handle_i,
    input  aln_gaddr_t       hold_handle_i,
    output logic             hold_hit_o,

    input  logic         req_valid_i,
    input  aln_mem_req_t req_i,
    output logic         req_ready_o,
    output logic         req_valid_o,
    output aln_mem_req_t req_o,
    input  logic         req_ready_i,
    input  logic         rsp_valid_i,
    input  aln_mem_rsp_t rsp_i,
    output logic         rsp_ready_o,
    output logic         rsp_valid_o,
    output aln_mem_rsp_t rsp_o,
    input  logic         rsp_ready_i,

    output logic        ready_o,
    output aln_domain_t ready_domain_o,
    output aln_gaddr_t  ready_handle_o,
    input  logic        pick_i,
    output aln_result_t result_o,

    input  aln_gaddr_t probe_handle_i,
    output logic       probe_hit_o,

    input  logic       [Entries-1:0] exec_i,
    output aln_gaddr_t               mark_handle_o,
    input  logic       [Entries-1:0] mark_holders_i,

    output logic       fault_valid_o,
    output aln_gaddr_t fault_handle_o,
    output logic       err_valid_o,
    output aln_err_t   err_o,

    output logic [TrackIdxWidth:0] busy_count_o
);

  `include "aln_assert.svh"

  localparam int unsigned Slots = TrackEntries;
  localparam int unsigned CountWidth = TrackIdxWidth + 1;
  // Slots that the decision in flight and the one being decided can take, by a done or a
  // reservation, before room_o shows them
  localparam int unsigned RoomMargin = 2;
  localparam int unsigned EntryIdxWidth = $clog2(Entries);
  localparam int unsigned ReserveWidth = $clog2(Entries + 1);
  // The descriptor cache marks a fault in its tags this many cycles after the failed response
  localparam int unsigned MarkDelay = 3;

  typedef logic [TrackIdxWidth-1:0] slot_idx_t;

  // No FIFO fill level is needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // Slot state
  logic [Slots-1:0] busy_q, busy_d;
  logic [Slots-1:0] error_q;
  logic [Slots-1:0] answered_q;
  logic [Slots-1:0] doomed_q;
  logic [Slots-1:0] waiting;
  logic [Slots-1:0][Slots-1:0] dep_q;
  logic [Slots-1:0] no_write_q;
  logic [Slots-1:0] linger_q;
  logic [Slots-1:0] marked_q;
  logic [Slots-1:0] holder_valid_q;
  logic [Slots-1:0][EntryIdxWidth-1:0] holder_idx_q;
  logic [ReserveWidth-1:0] reserved_q, reserved_d;
  logic [Slots-1:0] answer_vec;
  logic [Slots-1:0] linger_done;
  logic [Slots-1:0] linger_d;
  logic [CountWidth-1:0] result_count_q;
  aln_gaddr_t [Slots-1:0] handle_q;
  aln_domain_t [Slots-1:0] domain_q;
  logic free_any_q;
  slot_idx_t free_idx_q;
  logic room_q;

  logic take, rsp_track, rsp_take, req_track, req_take;
  aln_mem_req_t req_tagged;
  slot_idx_t rsp_slot;

  // Slots in the order their writes will leave the queue manager
  logic order_full, order_empty;
  slot_idx_t order_head;

  // Slots whose write response is back, in response order
  logic ready_full, ready_empty;
  slot_idx_t ready_head;

  // Slot whose result leaves next: the head of the response order or a slot without a write
  logic head_ready, bare_any, pick_bare;
  logic [Slots-1:0] bare_ready, bare_first;
  slot_idx_t bare_slot, pick_slot;

  assign take = take_valid_i;

  // A failed slot lingers after its pick instead of freeing, until the descriptor cache has
  // marked the fault and the operation that held the handle's token at the mark has given it up.
  // Every later holder reads the line after the mark, so nothing here counts cycles.
  // DESC_INVALIDATE of its handle ends the linger, so that operations on the refilled line are not
  // taken for late ones.
  logic [Slots-1:0] drop_match_q;
  logic [MarkDelay-1:0] mark_valid_q;
  slot_idx_t [MarkDelay-1:0] mark_slot_q;
  logic [EntryIdxWidth-1:0] mark_holder_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= '0;
      mark_slot_q  <= '0;
    end else begin
      mark_valid_q <= {mark_valid_q[MarkDelay-2:0], rsp_take && rsp_i.error};
      mark_slot_q  <= {mark_slot_q[MarkDelay-2:0], rsp_slot};
    end
  end

  assign mark_handle_o = handle_q[mark_slot_q[MarkDelay-1]];

  aln_onehot_index #(
      .Width(Entries)
  ) u_mark_holder (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(mark_holders_i),
      .index_o (mark_holder_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q       <= '0;
      holder_valid_q <= '0;
      holder_idx_q   <= '0;
    end else begin
      for (int k = 0; k < Slots; k++) begin
        if (holder_valid_q[k] && !exec_i[holder_idx_q[k]]) begin
          holder_valid_q[k] <= 1'b0;
        end
      end
      // A slot that DESC_INVALIDATE freed and a new write took before the mark keeps its own
      if (mark_valid_q[MarkDelay-1] && error_q[mark_slot_q[MarkDelay-1]]) begin
        marked_q[mark_slot_q[MarkDelay-1]]       <= 1'b1;
        holder_valid_q[mark_slot_q[MarkDelay-1]] <= mark_holders_i != '0;
        holder_idx_q[mark_slot_q[MarkDelay-1]]   <= mark_holder_idx;
      end
      if (take) begin
        marked_q[free_idx_q] <= 1'b0;
        holder_valid_q[free_idx_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_match_q <= '0;
    end else begin
      for (int k = 0; k < Slots; k++) begin
        drop_match_q[k] <= drop_valid_i && handle_q[k] == drop_handle_i;
      end
    end
  end

  assign linger_done = linger_q & ((marked_q & ~holder_valid_q) | drop_match_q);

  always_comb begin
    linger_d = linger_q & ~linger_done;
    if (pick_i && error_q[pick_slot]) begin
      linger_d[pick_slot] = 1'b1;
    end
  end

  // The take arrives late from the done ports, so the counts and the next free slot are formed
  // from the slots that stay busy without it, for both outcomes, and the take only selects. The
  // slot it takes is free in busy_q and never the pick.
  logic [Slots-1:0] busy_kept, busy_taken;

  always_comb begin
    busy_kept = busy_q & ~linger_done;
    if (pick_i && !error_q[pick_slot]) begin
      busy_kept[pick_slot] = 1'b0;
    end
  end

  assign busy_taken = busy_kept | (Slots'(1) << free_idx_q);
  assign busy_d = take ? busy_taken : busy_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linger_q       <= '0;
      result_count_q <= '0;
    end else begin
      linger_q <= linger_d;
      result_count_q <= take ? CountWidth'($countones(
          busy_kept & ~linger_d
      )) + 1'b1 : CountWidth'($countones(
          busy_kept & ~linger_d
      ));
    end
  end

  // Slots held back for completions of the queue manager's response side, which cannot wait for
  // room because the write responses they wait for come in behind them
  always_comb begin
    reserved_d = reserved_q;
    if (take_dep_i.reserve && !take_dep_i.unreserve) begin
      reserved_d = reserved_q + 1'b1;
    end else if (take_dep_i.unreserve && !take_dep_i.reserve) begin
      reserved_d = reserved_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_d;
    end
  end

  // Lowest free slot after this cycle
  logic [Slots-1:0] free_first;
  slot_idx_t free_first_idx;

  assign free_first = take ? ~busy_taken & (busy_taken + Slots'(1))
      : ~busy_kept & (busy_kept + Slots'(1));

  aln_onehot_index #(
      .Width(Slots)
  ) u_free_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(free_first),
      .index_o (free_first_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      error_q    <= '0;
      free_any_q <= 1'b1;
      free_idx_q <= '0;
      room_q     <= 1'b0;
    end else begin
      int unsigned free_kept, room_need;
      busy_q <= busy_d;
      if (take) begin
        error_q[free_idx_q] <= 1'b0;
      end
      if (rsp_take && rsp_i.error) begin
        error_q[rsp_slot] <= 1'b1;
      end
      free_kept = 32'($countones(~busy_kept));
      room_need = RoomMargin + 32'(reserved_d);
      room_q <= take ? free_kept >= room_need + 1 : free_kept >= room_need;
      free_any_q <= take ? busy_taken != '1 : busy_kept != '1;
      free_idx_q <= free_first_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      handle_q[free_idx_q] <= take_handle_i;
      domain_q[free_idx_q] <= take_domain_i;
    end
  end

  logic [Slots-1:0] no_write_d;

  always_comb begin
    no_write_d = no_write_q;
    if (pick_i) begin
      no_write_d[pick_slot] = 1'b0;
    end
    if (take) begin
      no_write_d[free_idx_q] = take_dep_i.no_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_write_q <= '0;
    end else begin
      no_write_q <= no_write_d;
    end
  end

  // Write outcomes and the earlier writes each result waits for
  logic [Slots-1:0][Slots-1:0] dep_d;

  assign answer_vec = rsp_take ? (Slots'(1) << rsp_slot) : '0;

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      dep_d[k] = dep_q[k] & ~answer_vec;
    end
    if (take) begin
      dep_d[free_idx_q] = take_dep_i.open & ~answer_vec;
    end
  end

  // A slot waits while an earlier write of its set is out. The flag is kept in a register of its
  // own, because the pick of a slot without a write reaches ready_handle_o behind it.
  logic [Slots-1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
      doomed_q   <= '0;
      dep_q      <= '0;
      waiting_q  <= '0;
    end else begin
      for (int k = 0; k < Slots; k++) begin
        if (rsp_take && rsp_i.error && dep_q[k][rsp_slot]) begin
          doomed_q[k] <= 1'b1;
        end
        waiting_q[k] <= dep_d[k] != '0;
      end
      dep_q <= dep_d;
      answered_q <= answered_q | answer_vec;
      if (take) begin
        answered_q[free_idx_q] <= take_dep_i.no_write;
        doomed_q[free_idx_q] <= take_dep_i.doomed
            || (rsp_take && rsp_i.error && take_dep_i.open[rsp_slot]);
      end
    end
  end

  assign waiting = waiting_q;

  // Unanswered writes of a handle that a DESC_INVALIDATE or DESC_FLUSH waits for
  always_comb begin
    hold_hit_o = 1'b0;
    for (int k = 0; k < Slots; k++) begin
      hold_hit_o |= busy_q[k] && !answered_q[k] && handle_q[k] == hold_handle_i;
    end
  end

  // Open writes of the handle in the queue manager's decision stage
  always_comb begin
    watch_o = '0;
    for (int k = 0; k < Slots; k++) begin
      if (busy_q[k] && handle_q[k] == watch_handle_i) begin
        watch_o.open[k] = !answered_q[k] && !answer_vec[k];
        if (error_q[k] || (answer_vec[k] && rsp_i.error)) begin
          watch_o.failed = 1'b1;
        end
      end
    end
    watch_o.answer = rsp_take;
    watch_o.answer_slot = rsp_slot;
    watch_o.answer_error = rsp_i.error;
    watch_o.take_slot = free_idx_q;
  end

  assign room_o = room_q;
  // Lingering slots hold no result and count against no quota
  assign busy_count_o = result_count_q;

  // Result words, read when the slot's result leaves
  aln_result_t ram_rdata;

  aln_ram_1r1w #(
      .Width($bits(aln_result_t)),
      .Depth(Slots)
  ) u_result_ram (
      .clk_i  (clk_i),
      .we_i   (take),
      .waddr_i(free_idx_q),
      .wdata_i(take_result_i),
      .re_i   (pick_i),
      .raddr_i(pick_slot),
      .rdata_o(ram_rdata)
  );

  // Write requests: a tracked write takes the tag of its slot
  aln_fifo #(
      .Width(TrackIdxWidth),
      .Depth(Slots)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (take && !take_dep_i.no_write),
      .data_i (free_idx_q),
      .full_o (order_full),
      .pop_i  (req_take),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o()
  );

  assign req_track = req_i.write && req_i.tag[TrackTagBit];

  always_comb begin
    req_tagged = req_i;
    if (req_track) begin
      req_tagged.tag = '0;
      req_tagged.tag[TrackTagBit] = 1'b1;
      req_tagged.tag[TrackIdxWidth-1:0] = order_head;
    end
  end

  // Requests leave from a two-entry buffer, so the memory port sees flops and its grant reaches
  // only the buffer. A tracked write takes its tag as it enters, and the buffer keeps the order.
  localparam int unsigned ReqBufEntries = 2;

  aln_mem_req_t [ReqBufEntries-1:0] req_buf_q;
  logic [1:0] req_count_q;
  logic req_push, req_pop;

  assign req_ready_o = (req_count_q != 2'(ReqBufEntries)) && !(req_track && order_empty);
  assign req_push = req_valid_i && req_ready_o;
  assign req_pop = req_valid_o && req_ready_i;
  assign req_take = req_push && req_track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
    end else begin
      req_count_q <= req_count_q + 2'(req_push) - 2'(req_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_pop) begin
      req_buf_q[0] <= req_buf_q[1];
    end
    if (req_push) begin
      req_buf_q[1'(req_count_q-2'(req_pop))] <= req_tagged;
    end
  end

  assign req_valid_o = req_count_q != '0;
  assign req_o = req_buf_q[0];

  // Responses: tracked ones end here, the rest pass to the queue manager
  assign rsp_track = rsp_i.write && rsp_i.tag[TrackTagBit];
  assign rsp_slot = rsp_i.tag[TrackIdxWidth-1:0];
  assign rsp_take = rsp_valid_i && rsp_track;
  assign rsp_valid_o = rsp_valid_i && !rsp_track;
  assign rsp_o = rsp_i;
  assign rsp_ready_o = rsp_track || rsp_ready_i;

  aln_fifo #(
      .Width(TrackIdxWidth),
      .Depth(Slots),
      .HeadFlop(1'b1)
  ) u_ready_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_take),
      .data_i (rsp_slot),
      .full_o (ready_full),
      .pop_i  (pick_i && !pick_bare),
      .data_o (ready_head),
      .empty_o(ready_empty),
      .count_o()
  );

  // Slots without a write leave as soon as their earlier writes are answered, ahead of the head
  // of the response order. The choice does not wait for the head's own check, which keeps the
  // path from the ready FIFO to ready_handle_o short. A run of them can hold back the head only
  // until the decisions that make them wait for room.
  //
  // The lowest such slot is chosen from the next state and registered, so ready_handle_o sees
  // no priority chain.
  logic [Slots-1:0] bare_ready_d, bare_first_q;
  logic bare_any_q;

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      bare_ready_d[k] = no_write_d[k] && dep_d[k] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bare_any_q   <= 1'b0;
      bare_first_q <= '0;
    end else begin
      bare_any_q   <= bare_ready_d != '0;
      bare_first_q <= bare_ready_d & ~(bare_ready_d - Slots'(1));
    end
  end

  assign head_ready = !ready_empty && !waiting[ready_head];
  assign bare_ready = no_write_q & ~waiting;
  assign bare_any   = bare_any_q;
  assign bare_first = bare_first_q;

  aln_onehot_index #(
      .Width(Slots)
  ) u_bare_slot (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(bare_first),
      .index_o (bare_slot)
  );

  assign pick_bare = bare_any;
  assign pick_slot = pick_bare ? bare_slot : ready_head;

  assign ready_o   = head_ready || bare_any;

  // The handle and domain go out through an AND-OR of the one-hot pick, which keeps the index
  // encoder off the path to the outputs
  logic [Slots-1:0] pick_vec;

  assign pick_vec = bare_any ? bare_first : (Slots'(1) << ready_head);

  always_comb begin
    ready_domain_o = '0;
    ready_handle_o = '0;
    for (int k = 0; k < Slots; k++) begin
      ready_domain_o |= pick_vec[k] ? domain_q[k] : '0;
      ready_handle_o |= pick_vec[k] ? handle_q[k] : '0;
    end
  end

  // Result stage. An error clears the result words, as for every MEM_ERROR.
  logic out_error_q;
  logic out_doomed_q;
  aln_gaddr_t out_handle_q;
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_error_q  <= 1'b0;
      out_doomed_q <= 1'b0;
      out_handle_q <= '0;
    end else begin
      out_valid_q <= pick_i;
      if (pick_i) begin
        out_error_q  <= error_q[pick_slot];
        out_doomed_q <= doomed_q[pick_slot];
        out_handle_q <= handle_q[pick_slot];
      end
    end
  end

  always_comb begin
    result_o = ram_rdata;
    if (out_error_q || out_doomed_q) begin
      result_o.status  = ST_MEM_ERROR;
      result_o.result0 = '0;
      result_o.result1 = '0;
    end
  end

  assign err_valid_o = out_valid_q && out_error_q;
  assign err_o = '{
          code: ERR_MEM_WRITE,
          src: ram_rdata.dst,
          opcode: ram_rdata.opcode,
          addr: out_handle_q
      };

  // Fault of the handle, as soon as the error is seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o  <= 1'b0;
      fault_handle_o <= '0;
    end else begin
      fault_valid_o  <= rsp_take && rsp_i.error;
      fault_handle_o <= handle_q[rsp_slot];
    end
  end

  // Busy slots of one handle
  always_comb begin
    probe_hit_o = 1'b0;
    for (int k = 0; k < Slots; k++) begin
      probe_hit_o |= busy_q[k] && (handle_q[k] == probe_handle_i);
    end
  end

  // Assertions
  `ALN_ASSERT(TakeIntoFreeSlot_A, take |-> free_any_q && !busy_q[free_idx_q])
  `ALN_ASSERT(RspForBusySlot_A, rsp_take |-> busy_q[rsp_slot] && !answered_q[rsp_slot])
  `ALN_ASSERT(SingleBeatRsp_A, rsp_take |-> rsp_i.last)
  `ALN_ASSERT(PickReady_A,
              pick_i |-> busy_q[pick_slot] && answered_q[pick_slot] && !waiting[pick_slot])
  `ALN_ASSERT(BareHasNoError_A, (no_write_q & error_q) == '0)
  `ALN_ASSERT(BareNotInOrder_A, !ready_empty |-> !no_write_q[ready_head])
  `ALN_ASSERT(ReservedWithinEntries_A, reserved_q <= ReserveWidth'(Entries))
  `ALN_ASSERT(UnreserveHeld_A, take_dep_i.unreserve && !take_dep_i.reserve |-> reserved_q != '0)
  `ALN_ASSERT(OneTokenHolder_A, $onehot0(mark_holders_i))
  `ALN_ASSERT(LingerUntilMarked_A, (linger_done & ~marked_q & ~drop_match_q) == '0)
  `ALN_ASSERT(DepOnEarlierOpen_A, take |-> (take_dep_i.open & ~busy_q) == '0)
  `ALN_ASSERT(DepNotSelf_A, take |-> !take_dep_i.open[free_idx_q])
  `ALN_ASSERT(LingerOnlyFailed_A, (linger_q & ~error_q) == '0)
  `ALN_ASSERT(LingerNotReady_A, pick_i |-> !linger_q[pick_slot])
  `ALN_ASSERT(OrderNeverFull_A, take |-> !order_full)
  `ALN_ASSERT(ReadyNeverFull_A, rsp_take |-> !ready_full)
  `ALN_ASSERT(TrackedReqIsWrite_A, req_valid_i && req_i.tag[TrackTagBit] |-> req_i.write)
  `ALN_ASSERT(ReqBufWithinEntries_A, req_count_q <= 2'(ReqBufEntries))
  `ALN_ASSERT_STABLE(ReqStable_A, req_valid_o, req_ready_i, req_o)
  `ALN_ASSERT_KNOWN(ControlKnown_A, {req_valid_o, rsp_valid_o, ready_o, fault_valid_o, room_o})
`ifndef SYNTHESIS
  logic [Slots-1:0] waiting_check;

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      waiting_check[k] = dep_q[k] != '0;
    end
  end

  `ALN_ASSERT(WaitingMatchesDeps_A, waiting_q == waiting_check)
  `ALN_ASSERT(BareFirstMatches_A, bare_first_q == (bare_ready & ~(bare_ready - Slots'(1))))
`endif
  `ALN_COVER(TrackedWriteError_C, rsp_take && rsp_i.error)
  `ALN_COVER(TrackerFull_C, busy_q == '1)
  `ALN_COVER(ResultWaitsForEarlier_C, !ready_empty && waiting[ready_head])
  `ALN_COVER(DoomedResult_C, out_valid_q && out_doomed_q && !out_error_q)
  `ALN_COVER(LingerDropped_C, (linger_q & drop_match_q) != '0)
  `ALN_COVER(LingerForHolder_C, (linger_q & marked_q & holder_valid_q) != '0)
  `ALN_COVER(BareWaits_C, (no_write_q & waiting) != '0)
  `ALN_COVER(BareAndHeadReady_C, head_ready && bare_any)
  `ALN_COVER(RoomHeldByReserve_C, !room_q && reserved_q != '0)
  `ALN_COVER(RequestWaitsForSlot_C, req_valid_i && req_track && order_empty)
  `ALN_COVER(ReqBufFull_C, req_count_q == 2'(ReqBufEntries))

endmodule
