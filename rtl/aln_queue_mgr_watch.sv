// Watch of the queue manager's untracked accesses on the tracked writes of their handle
//
// An access decided while a tracked write of its handle is still out records that write's tracker
// slot here, by ordering table entry. When the write fails, the entry is marked doomed, and its
// response is then treated as failed, so the operation completes MEM_ERROR like one that ran after
// the fault. The same snapshot goes to the tracker for a tracked write, whose result waits there.
// When the response side completes an entry whose writes are still partly out, what is left of
// the set goes to the tracker with the completion. A park records its set too, and the ordering
// table holds a refused park's completion until that set has been answered.
module aln_queue_mgr_watch
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  aln_track_watch_t watch_i,
    input  logic             take_now_i,
    output aln_track_dep_t   snapshot_o,

    input logic        record_i,
    input aln_ot_idx_t record_entry_i,

    input  aln_ot_idx_t rsp_entry_i,
    output logic        rsp_doomed_o,

    input  aln_ot_idx_t    done_entry_i,
    output aln_track_dep_t done_dep_o,

    output aln_entry_deps_t entry_deps_o
);

  `include "aln_assert.svh"

  localparam int unsigned Slots = TrackEntries;

  logic [OtEntries-1:0][Slots-1:0] open_q;
  logic [OtEntries-1:0] doomed_q;
  logic [Slots-1:0] answer_vec;

  assign answer_vec = watch_i.answer ? (Slots'(1) << watch_i.answer_slot) : '0;

  // Snapshot at the decision. The write taken into the tracker in this cycle is not in the
  // tracker's view yet, so the decision stage names it.
  always_comb begin
    snapshot_o = '0;
    snapshot_o.open = watch_i.open;
    if (take_now_i) begin
      snapshot_o.open[watch_i.take_slot] = 1'b1;
    end
    snapshot_o.doomed = watch_i.failed;
  end

  // What is left of an entry's set when the response side completes it
  always_comb begin
    done_dep_o = '0;
    done_dep_o.open = open_q[done_entry_i] & ~answer_vec;
    done_dep_o.doomed = doomed_q[done_entry_i] || (watch_i.answer && watch_i.answer_error
        && open_q[done_entry_i][watch_i.answer_slot]);
    done_dep_o.no_write = 1'b1;
  end

  // Outcomes of the watched writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      doomed_q <= '0;
    end else begin
      for (int e = 0; e < OtEntries; e++) begin
        open_q[e] <= open_q[e] & ~answer_vec;
        if (watch_i.answer && watch_i.answer_error && open_q[e][watch_i.answer_slot]) begin
          doomed_q[e] <= 1'b1;
        end
      end
      if (record_i) begin
        open_q[record_entry_i]   <= snapshot_o.open;
        doomed_q[record_entry_i] <= snapshot_o.doomed;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < OtEntries; e++) begin
      entry_deps_o.open[e] = open_q[e] != '0;
    end
    entry_deps_o.doomed = doomed_q;
  end

  assign rsp_doomed_o = doomed_q[rsp_entry_i] || (watch_i.answer && watch_i.answer_error
      && open_q[rsp_entry_i][watch_i.answer_slot]);

  // Assertions
  `ALN_ASSERT(TakeSlotNotOpen_A, take_now_i |-> !watch_i.open[watch_i.take_slot])
  `ALN_ASSERT(AnswerNotInView_A, watch_i.answer |-> !watch_i.open[watch_i.answer_slot])
  `ALN_ASSERT_KNOWN(DoomedKnown_A, doomed_q)
  `ALN_COVER(RecordWithOpenWrite_C, record_i && snapshot_o.open != '0)
  `ALN_COVER(DoomedEntry_C, watch_i.answer && watch_i.answer_error && open_q[rsp_entry_i] != '0)

endmodule
