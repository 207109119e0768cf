// Fence of the queue manager: per-handle order of the accesses whose outcome is still open
//
// An operation that leaves the decision stage with an access, or with a completion while an
// earlier access of its handle is still out, takes a slot linked behind the newest slot of its
// handle. A slot settles once its own outcome is in and its predecessor has settled, and it is
// doomed when an access before it on the handle failed. We hold completions here, and the tracker
// holds tracked results, until their slot settles, so a result never rests on a line that a late
// error is about to fault.
module aln_queue_fence
  import aln_pkg::*;
  import aln_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       load_i,
    input aln_gaddr_t load_handle_i,
    input logic       load_same_i,

    output logic           room_o,
    output logic           pred_open_o,
    output logic           pred_doomed_o,
    input  logic           alloc_i,
    input  aln_gaddr_t     alloc_handle_i,
    input  aln_ot_idx_t    alloc_entry_i,
    input  logic           alloc_response_i,
    input  logic           alloc_track_i,
    input  logic           alloc_hold_i,
    input  qm_held_t       alloc_held_i,
    output aln_fence_idx_t alloc_idx_o,

    input  aln_ot_idx_t rsp_entry_i,
    output logic        rsp_open_o,
    output logic        rsp_doomed_o,
    input  logic        rsp_resolve_i,
    input  logic        rsp_fail_i,
    input  logic        rsp_hold_i,
    input  qm_held_t    rsp_held_i,

    input  aln_outcome_t track_i,
    output aln_fence_t   state_o,

    output logic      release_valid_o,
    output aln_done_t release_done_o,
    input  logic      release_ready_i
);

  `include "aln_assert.svh"

  localparam int unsigned Slots = FenceSlots;
  // A failed slot stays this long, so that an operation that read the line just before the fault
  // was marked in the descriptor cache still finds it
  localparam int unsigned GraceCycles = 64;
  localparam int unsigned GraceWidth = $clog2(GraceCycles + 1);

  typedef logic [Slots-1:0] slot_vec_t;
  typedef logic [GraceWidth-1:0] grace_t;

  function automatic aln_fence_idx_t first_of(slot_vec_t vec);
    aln_fence_idx_t idx;
    idx = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (vec[k]) begin
        idx = aln_fence_idx_t'(k);
      end
    end
    return idx;
  endfunction

  // Slot state
  slot_vec_t alive_q, tail_q, own_q, settled_q, doomed_q, held_q, track_q;
  slot_vec_t pred_valid_q, pred_clear_q;
  aln_fence_idx_t [Slots-1:0] pred_q;
  aln_gaddr_t [Slots-1:0] handle_q;
  grace_t [Slots-1:0] grace_q;
  aln_fence_idx_t [OtEntries-1:0] slot_of_entry_q;
  slot_vec_t match_q;
  aln_fence_idx_t free_idx_q;
  logic room_q;

  slot_vec_t free_now;
  slot_vec_t alive_next;
  slot_vec_t same_handle;
  slot_vec_t candidates;
  slot_vec_t tail_open;
  aln_fence_idx_t rsp_slot;

  // Release of held completions
  slot_vec_t release_ready;
  logic release_pick;
  aln_fence_idx_t release_idx;
  logic release_valid_q;
  logic release_doomed_q;
  qm_held_t release_rdata;
  logic release_take;

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      free_now[k] = alive_q[k] && settled_q[k] && !held_q[k] && !track_q[k] && grace_q[k] == '0;
    end
  end

  assign alive_next = (alive_q & ~free_now) | (alloc_i ? slot_vec_t'(1) << free_idx_q : '0);

  // Lookup of the operation entering the decision stage
  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      same_handle[k] = alive_q[k] && handle_q[k] == load_handle_i;
    end
    if (load_same_i && alloc_i) begin
      same_handle[free_idx_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else if (load_i) begin
      match_q <= same_handle;
    end
  end

  // Decision stage view
  assign candidates = match_q & alive_q;
  assign tail_open = candidates & tail_q & ~settled_q;
  assign pred_open_o = |tail_open;
  assign pred_doomed_o = |(candidates & doomed_q);
  assign room_o = room_q;
  assign alloc_idx_o = free_idx_q;

  // Response side view
  assign rsp_slot = slot_of_entry_q[rsp_entry_i];
  assign rsp_open_o = !pred_clear_q[rsp_slot];
  assign rsp_doomed_o = doomed_q[rsp_slot];

  // Slot updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q         <= '0;
      tail_q          <= '0;
      own_q           <= '0;
      settled_q       <= '0;
      doomed_q        <= '0;
      held_q          <= '0;
      track_q         <= '0;
      pred_valid_q    <= '0;
      pred_clear_q    <= '0;
      pred_q          <= '0;
      handle_q        <= '0;
      grace_q         <= '0;
      slot_of_entry_q <= '0;
      free_idx_q      <= '0;
      room_q          <= 1'b1;
    end else begin
      // Settling and doom follow the predecessor one cycle later
      for (int k = 0; k < Slots; k++) begin
        aln_fence_idx_t pred;
        pred = pred_q[k];
        settled_q[k] <= alive_q[k] && own_q[k] && (!pred_valid_q[k] || settled_q[pred]);
        doomed_q[k] <= doomed_q[k] || (pred_valid_q[k] && doomed_q[pred]);
        pred_clear_q[k] <= !pred_valid_q[k] || settled_q[pred];
        if (pred_valid_q[k] && free_now[pred]) begin
          pred_valid_q[k] <= 1'b0;
        end
        if (grace_q[k] != '0) begin
          grace_q[k] <= grace_q[k] - 1'b1;
        end
        if (free_now[k]) begin
          alive_q[k]      <= 1'b0;
          tail_q[k]       <= 1'b0;
          own_q[k]        <= 1'b0;
          settled_q[k]    <= 1'b0;
          doomed_q[k]     <= 1'b0;
          pred_valid_q[k] <= 1'b0;
        end
      end

      // Outcomes of accesses
      if (rsp_resolve_i) begin
        own_q[rsp_slot] <= 1'b1;
        if (rsp_fail_i) begin
          doomed_q[rsp_slot] <= 1'b1;
          grace_q[rsp_slot]  <= grace_t'(GraceCycles);
        end
      end
      if (track_i.answer) begin
        own_q[track_i.answer_idx] <= 1'b1;
        if (track_i.failed) begin
          doomed_q[track_i.answer_idx] <= 1'b1;
          grace_q[track_i.answer_idx]  <= grace_t'(GraceCycles);
        end
      end
      if (track_i.retire) begin
        track_q[track_i.retire_idx] <= 1'b0;
      end
      if (rsp_hold_i) begin
        held_q[rsp_slot] <= 1'b1;
      end
      if (release_pick) begin
        held_q[release_idx] <= 1'b0;
      end

      // New slot behind the newest open slot of its handle
      if (alloc_i) begin
        tail_q <= (tail_q & ~candidates & ~free_now) | (slot_vec_t'(1) << free_idx_q);
        alive_q[free_idx_q] <= 1'b1;
        handle_q[free_idx_q] <= alloc_handle_i;
        own_q[free_idx_q] <= !alloc_response_i && !alloc_track_i;
        settled_q[free_idx_q] <= 1'b0;
        doomed_q[free_idx_q] <= pred_doomed_o;
        held_q[free_idx_q] <= alloc_hold_i;
        track_q[free_idx_q] <= alloc_track_i;
        pred_valid_q[free_idx_q] <= pred_open_o;
        pred_clear_q[free_idx_q] <= !pred_open_o;
        pred_q[free_idx_q] <= first_of(tail_open);
        grace_q[free_idx_q] <= '0;
        if (alloc_response_i) begin
          slot_of_entry_q[alloc_entry_i] <= free_idx_q;
        end
      end else begin
        tail_q <= tail_q & ~free_now;
      end

      free_idx_q <= first_of(~alive_next);
      room_q <= alive_next != '1;
    end
  end

  // Held completions wait in a RAM by slot
  aln_ram_1r1w #(
      .Width($bits(qm_held_t)),
      .Depth(Slots)
  ) u_held_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_hold_i || rsp_hold_i),
      .waddr_i(rsp_hold_i ? rsp_slot : free_idx_q),
      .wdata_i(rsp_hold_i ? rsp_held_i : alloc_held_i),
      .re_i   (release_pick),
      .raddr_i(release_idx),
      .rdata_o(release_rdata)
  );

  assign release_ready = alive_q & held_q & settled_q;
  assign release_take  = release_valid_q && release_ready_i;
  assign release_pick  = (release_ready != '0) && (!release_valid_q || release_take);
  assign release_idx   = first_of(release_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q  <= 1'b0;
      release_doomed_q <= 1'b0;
    end else begin
      if (release_pick) begin
        release_valid_q  <= 1'b1;
        release_doomed_q <= doomed_q[release_idx];
      end else if (release_take) begin
        release_valid_q <= 1'b0;
      end
    end
  end

  // A doomed completion reports MEM_ERROR without result words
  always_comb begin
    release_done_o          = '0;
    release_done_o.entry    = release_rdata.entry;
    release_done_o.complete = 1'b1;
    release_done_o.status   = release_doomed_q ? ST_MEM_ERROR : release_rdata.status;
    release_done_o.result0  = release_doomed_q ? '0 : release_rdata.result0;
    release_done_o.result1  = release_doomed_q ? '0 : release_rdata.result1;
  end

  assign release_valid_o = release_valid_q;
  assign state_o = '{settled: settled_q, doomed: doomed_q};

  // Assertions
  `ALN_ASSERT(AllocWithRoom_A, alloc_i |-> room_q && !alive_q[free_idx_q])
  `ALN_ASSERT(OneHoldWrite_A, !(alloc_hold_i && rsp_hold_i))
  `ALN_ASSERT(HoldOnAlloc_A, alloc_hold_i |-> alloc_i && !alloc_response_i && !alloc_track_i)
  `ALN_ASSERT(RspResolveOpen_A, rsp_resolve_i |-> alive_q[rsp_slot] && !own_q[rsp_slot])
  `ALN_ASSERT(RspHoldOwnSlot_A, rsp_hold_i |-> rsp_resolve_i && !held_q[rsp_slot])
  `ALN_ASSERT(
      TrackResolveOpen_A,
      track_i.answer |-> alive_q[track_i.answer_idx] && track_q[track_i.answer_idx] && !own_q[track_i.answer_idx])
  `ALN_ASSERT(TrackReleaseSettled_A,
              track_i.retire |-> track_q[track_i.retire_idx] && settled_q[track_i.retire_idx])
  `ALN_ASSERT(OneTailPerLoad_A, $onehot0(same_handle & tail_q & alive_q))
  `ALN_ASSERT(ResolveDistinct_A, rsp_resolve_i && track_i.answer |-> rsp_slot != track_i.answer_idx)
  `ALN_ASSERT_STABLE(ReleaseStable_A, release_valid_o, release_ready_i, release_done_o)
  `ALN_ASSERT_KNOWN(ControlKnown_A, {alive_q, room_q, release_valid_q})
  `ALN_COVER(HeldRelease_C, release_take)
  `ALN_COVER(DoomedRelease_C, release_take && release_doomed_q)
  `ALN_COVER(Full_C, !room_q)

endmodule
