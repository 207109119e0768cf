// Descriptor cache tags, line state and victim choice
//
// The tags and the per-line flags (valid, dirty, faulted, pinned, writeback in flight, reserved)
// live in flops, as does the state of the spare line buffer. We pick a victim for one waiting miss
// register per cycle in turn: an empty way first, then a clean unpinned way, then a dirty one to
// write back. When every way of the set is faulted the miss takes the spare line instead.
module aln_desc_tags
  import aln_pkg::*;
  import aln_desc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input loc_t drop_loc_i,
    input logic drop_valid_i,
    input logic [DoneSources-1:0] fault_valid_i,
    input loc_t [ForwardEntries-1:0] fwd_loc_i,
    input logic [ForwardEntries-1:0] fwd_pend_i,
    input logic [ForwardEntries-1:0] fwd_valid_i,
    input aln_gaddr_t idle_handle_i,
    input logic idle_valid_i,
    input aln_gaddr_t track_fault_handle_i,
    input logic track_fault_valid_i,
    input logic install_go_i,
    input logic [MissIdxWidth-1:0] install_idx_i,
    input loc_t install_loc_i,
    input loc_t job_loc_i,
    input logic job_take_i,
    input logic victim_room_i,
    input aln_op_t [MissRegs-1:0] miss_op_i,
    input logic [MissRegs-1:0][DcSetWidth-1:0] miss_set_i,
    input miss_state_e [MissRegs-1:0] miss_state_i,
    input loc_t pin_loc_i,
    input logic pin_valid_i,
    input logic [DcSetWidth-1:0] s1_set_i,
    input logic s1_valid_i,
    input logic [DcSetWidth-1:0] s2_set_i,
    input logic s2_valid_i,
    input logic snap_clear_i,
    input loc_t snap_loc_i,
    input loc_t unresv_loc_i,
    input logic unresv_valid_i,
    input loc_t wb_rsp_loc_i,
    input logic wb_rsp_error_i,
    input logic wb_rsp_valid_i,
    input loc_t [DoneSources-1:0] write_loc_i,
    input logic [DoneSources-1:0] write_valid_i,
    output logic ex_dirty_o,
    output logic ex_faulted_o,
    output logic ex_free_o,
    output tag_t ex_handle_o,
    output logic ex_pinned_o,
    output logic ex_valid_o,
    output logic ex_wb_o,
    output logic [DcSets-1:0][DcWays-1:0] tag_dirty_o,
    output logic [DcSets-1:0][DcWays-1:0] tag_faulted_o,
    output tag_t [DcSets-1:0][DcWays-1:0] tag_handle_o,
    output logic [DcSets-1:0][DcWays-1:0] tag_valid_o,
    output logic [DcSets-1:0][DcWays-1:0] tag_wb_o,
    output logic victim_block_o,
    output logic victim_extra_o,
    output logic victim_hold_o,
    output logic [MissIdxWidth-1:0] victim_miss_o,
    output logic victim_reserve_o,
    output logic [DcSetWidth-1:0] victim_set_o,
    output logic [WayWidth-1:0] victim_way_o,
    output logic victim_writeback_o
);

  `include "aln_assert.svh"

  logic all_faulted;
  logic ex_resv_q;
  tag_t idle_handle_q;
  logic [DcSetWidth-1:0] idle_set_q;
  logic idle_valid_q;
  tag_t track_fault_handle_q;
  logic [DcSetWidth-1:0] track_fault_set_q;
  logic track_fault_valid_q;
  logic [DcSets-1:0][DcWays-1:0] tag_pinned_q;
  logic [DcSets-1:0][DcWays-1:0] tag_resv_q;
  logic victim_active;
  logic victim_blocked;
  logic [MissIdxWidth-1:0] victim_sel_q;
  logic victim_stall;
  logic [DcWays-1:0] way_clean;
  logic [DcWays-1:0] way_dirty;
  logic [DcWays-1:0] way_invalid;
  logic [DcWays-1:0] way_pend;
  logic ex_dirty_q;
  logic ex_faulted_q;
  logic ex_free;
  tag_t ex_handle_q;
  logic ex_pinned_q;
  logic ex_valid_q;
  logic ex_wb_q;
  logic [DcSets-1:0][DcWays-1:0] tag_dirty_q;
  logic [DcSets-1:0][DcWays-1:0] tag_faulted_q;
  tag_t [DcSets-1:0][DcWays-1:0] tag_handle_q;
  logic [DcSets-1:0][DcWays-1:0] tag_valid_q;
  logic [DcSets-1:0][DcWays-1:0] tag_wb_q;
  logic victim_block_q;
  logic victim_extra;
  logic victim_hold;
  logic [MissIdxWidth-1:0] victim_miss;
  logic victim_reserve;
  logic [DcSetWidth-1:0] victim_set;
  logic [WayWidth-1:0] victim_way;
  logic victim_writeback;

  // ---------------------------------------------------------------------------------------------
  // Idle handles unpin their line

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_valid_q  <= 1'b0;
      idle_handle_q <= '0;
      idle_set_q    <= '0;
    end else begin
      idle_valid_q  <= idle_valid_i;
      idle_handle_q <= tag_of(idle_handle_i);
      idle_set_q    <= dc_set_of(idle_handle_i);
    end
  end

  // Write errors of operations that have left the ordering table find their line by handle. The
  // line is still pinned, because the ordering table keeps the handle busy until their result leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_fault_valid_q  <= 1'b0;
      track_fault_handle_q <= '0;
      track_fault_set_q    <= '0;
    end else begin
      track_fault_valid_q  <= track_fault_valid_i;
      track_fault_handle_q <= tag_of(track_fault_handle_i);
      track_fault_set_q    <= dc_set_of(track_fault_handle_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Victim choice, one miss register per cycle in turn

  assign victim_miss = victim_sel_q;
  assign victim_set = miss_set_i[victim_miss];
  assign victim_active = miss_state_i[victim_miss] == MISS_VICTIM;
  assign victim_blocked = (s1_valid_i && s1_set_i == victim_set)
                          || (s2_valid_i && s2_set_i == victim_set);

  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      way_pend[w] = 1'b0;
      for (int i = 0; i < ForwardEntries; i++) begin
        way_pend[w] |= fwd_valid_i[i] && fwd_pend_i[i] && !fwd_loc_i[i].extra
                       && fwd_loc_i[i].set == victim_set && fwd_loc_i[i].way == WayWidth'(w);
      end
      way_invalid[w] = !tag_valid_q[victim_set][w] && !tag_resv_q[victim_set][w];
      way_clean[w] = tag_valid_q[victim_set][w] && !tag_pinned_q[victim_set][w]
                     && !tag_wb_q[victim_set][w] && !tag_faulted_q[victim_set][w]
                     && !tag_dirty_q[victim_set][w] && !way_pend[w];
      way_dirty[w] = tag_valid_q[victim_set][w] && !tag_pinned_q[victim_set][w]
                     && !tag_wb_q[victim_set][w] && !tag_faulted_q[victim_set][w]
                     && tag_dirty_q[victim_set][w];
    end
    all_faulted = &(tag_valid_q[victim_set] & tag_faulted_q[victim_set]);
  end

  always_comb begin
    victim_reserve   = 1'b0;
    victim_writeback = 1'b0;
    victim_extra     = 1'b0;
    victim_hold      = 1'b0;
    victim_way       = '0;
    if (victim_active) begin
      if (|way_invalid) begin
        victim_reserve = 1'b1;
        for (int w = DcWays - 1; w >= 0; w--) begin
          if (way_invalid[w]) victim_way = WayWidth'(w);
        end
      end else if (|way_clean) begin
        victim_reserve = !victim_blocked;
        for (int w = DcWays - 1; w >= 0; w--) begin
          if (way_clean[w]) victim_way = WayWidth'(w);
        end
      end else if (|way_dirty) begin
        victim_writeback = 1'b1;
        for (int w = DcWays - 1; w >= 0; w--) begin
          if (way_dirty[w]) victim_way = WayWidth'(w);
        end
      end else if (all_faulted && !ex_valid_q && !ex_resv_q) begin
        victim_reserve = 1'b1;
        victim_extra   = 1'b1;
      end else begin
        victim_hold = 1'b1;
      end
    end
  end

  // Evicting a valid line waits until no lookup in flight has read its set, and new dispatches
  // wait meanwhile so the eviction cannot starve.
  assign victim_stall = victim_active && !(|way_invalid) && (|way_clean) && victim_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_sel_q   <= '0;
      victim_block_q <= 1'b0;
    end else begin
      if (!victim_stall) begin
        victim_sel_q <= (victim_sel_q == MissIdxWidth'(MissRegs - 1)) ? '0 : victim_sel_q + 1'b1;
      end
      victim_block_q <= victim_stall;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tag state updates

  assign ex_free = ex_valid_q && !ex_pinned_q && !ex_dirty_q && !ex_wb_q && !ex_faulted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q   <= '0;
      tag_dirty_q   <= '0;
      tag_faulted_q <= '0;
      tag_pinned_q  <= '0;
      tag_wb_q      <= '0;
      tag_resv_q    <= '0;
      for (int set = 0; set < DcSets; set++) begin
        tag_handle_q[set] <= '0;
      end
      ex_valid_q   <= 1'b0;
      ex_dirty_q   <= 1'b0;
      ex_faulted_q <= 1'b0;
      ex_pinned_q  <= 1'b0;
      ex_wb_q      <= 1'b0;
      ex_resv_q    <= 1'b0;
      ex_handle_q  <= '0;
    end else begin
      // Eviction and fill
      if (victim_reserve) begin
        if (victim_extra) begin
          ex_resv_q <= 1'b1;
        end else begin
          tag_valid_q[victim_set][victim_way] <= 1'b0;
          tag_resv_q[victim_set][victim_way]  <= 1'b1;
        end
      end
      if (unresv_valid_i) begin
        if (unresv_loc_i.extra) begin
          ex_resv_q <= 1'b0;
        end else begin
          tag_resv_q[unresv_loc_i.set][unresv_loc_i.way] <= 1'b0;
        end
      end
      if (install_go_i) begin
        if (install_loc_i.extra) begin
          ex_valid_q   <= 1'b1;
          ex_resv_q    <= 1'b0;
          ex_dirty_q   <= 1'b0;
          ex_faulted_q <= 1'b0;
          ex_pinned_q  <= 1'b1;
          ex_handle_q  <= tag_of(miss_op_i[install_idx_i].cmd.handle);
        end else begin
          tag_valid_q[install_loc_i.set][install_loc_i.way] <= 1'b1;
          tag_resv_q[install_loc_i.set][install_loc_i.way] <= 1'b0;
          tag_dirty_q[install_loc_i.set][install_loc_i.way] <= 1'b0;
          tag_faulted_q[install_loc_i.set][install_loc_i.way] <= 1'b0;
          tag_pinned_q[install_loc_i.set][install_loc_i.way] <= 1'b1;
          tag_handle_q[install_loc_i.set][install_loc_i.way] <= tag_of(
              miss_op_i[install_idx_i].cmd.handle
          );
        end
      end
      if (drop_valid_i) begin
        if (drop_loc_i.extra) begin
          ex_valid_q   <= 1'b0;
          ex_dirty_q   <= 1'b0;
          ex_faulted_q <= 1'b0;
          ex_pinned_q  <= 1'b0;
        end else begin
          tag_valid_q[drop_loc_i.set][drop_loc_i.way]   <= 1'b0;
          tag_dirty_q[drop_loc_i.set][drop_loc_i.way]   <= 1'b0;
          tag_faulted_q[drop_loc_i.set][drop_loc_i.way] <= 1'b0;
          tag_pinned_q[drop_loc_i.set][drop_loc_i.way]  <= 1'b0;
        end
      end
      if (ex_free) begin
        ex_valid_q <= 1'b0;
      end

      // Unpin on idle, then pin on dispatch so a newer dispatch wins
      if (idle_valid_q) begin
        for (int w = 0; w < DcWays; w++) begin
          if (tag_valid_q[idle_set_q][w] && tag_handle_q[idle_set_q][w] == idle_handle_q) begin
            tag_pinned_q[idle_set_q][w] <= 1'b0;
          end
        end
        if (ex_valid_q && ex_handle_q == idle_handle_q) begin
          ex_pinned_q <= 1'b0;
        end
      end
      if (pin_valid_i) begin
        if (pin_loc_i.extra) begin
          ex_pinned_q <= 1'b1;
        end else begin
          tag_pinned_q[pin_loc_i.set][pin_loc_i.way] <= 1'b1;
        end
      end

      // Writeback in flight: busy from the job, clean from the snapshot
      if (job_take_i) begin
        if (job_loc_i.extra) begin
          ex_wb_q <= 1'b1;
        end else begin
          tag_wb_q[job_loc_i.set][job_loc_i.way] <= 1'b1;
        end
      end else if (victim_writeback && victim_room_i) begin
        tag_wb_q[victim_set][victim_way] <= 1'b1;
      end
      if (snap_clear_i) begin
        if (snap_loc_i.extra) begin
          ex_dirty_q <= 1'b0;
        end else begin
          tag_dirty_q[snap_loc_i.set][snap_loc_i.way] <= 1'b0;
        end
      end

      // Line writes dirty their line and faults stick
      for (int d = 0; d < DoneSources; d++) begin
        if (write_valid_i[d]) begin
          if (write_loc_i[d].extra) begin
            ex_dirty_q <= 1'b1;
          end else begin
            tag_dirty_q[write_loc_i[d].set][write_loc_i[d].way] <= 1'b1;
          end
        end
        if (fault_valid_i[d]) begin
          if (write_loc_i[d].extra) begin
            ex_faulted_q <= 1'b1;
          end else begin
            tag_faulted_q[write_loc_i[d].set][write_loc_i[d].way] <= 1'b1;
          end
        end
      end

      if (track_fault_valid_q) begin
        for (int w = 0; w < DcWays; w++) begin
          if (tag_valid_q[track_fault_set_q][w]
              && tag_handle_q[track_fault_set_q][w] == track_fault_handle_q) begin
            tag_faulted_q[track_fault_set_q][w] <= 1'b1;
          end
        end
        if (ex_valid_q && ex_handle_q == track_fault_handle_q) begin
          ex_faulted_q <= 1'b1;
        end
      end

      // A failed writeback keeps the data, dirty and faulted
      if (wb_rsp_valid_i) begin
        if (wb_rsp_loc_i.extra) begin
          ex_wb_q <= 1'b0;
        end else begin
          tag_wb_q[wb_rsp_loc_i.set][wb_rsp_loc_i.way] <= 1'b0;
        end
        if (wb_rsp_error_i && !(drop_valid_i && drop_loc_i == wb_rsp_loc_i)) begin
          if (wb_rsp_loc_i.extra) begin
            ex_dirty_q   <= 1'b1;
            ex_faulted_q <= 1'b1;
          end else begin
            tag_dirty_q[wb_rsp_loc_i.set][wb_rsp_loc_i.way]   <= 1'b1;
            tag_faulted_q[wb_rsp_loc_i.set][wb_rsp_loc_i.way] <= 1'b1;
          end
        end
      end
    end
  end


  assign ex_dirty_o = ex_dirty_q;
  assign ex_faulted_o = ex_faulted_q;
  assign ex_free_o = ex_free;
  assign ex_handle_o = ex_handle_q;
  assign ex_pinned_o = ex_pinned_q;
  assign ex_valid_o = ex_valid_q;
  assign ex_wb_o = ex_wb_q;
  assign tag_dirty_o = tag_dirty_q;
  assign tag_faulted_o = tag_faulted_q;
  assign tag_handle_o = tag_handle_q;
  assign tag_valid_o = tag_valid_q;
  assign tag_wb_o = tag_wb_q;
  assign victim_block_o = victim_block_q;
  assign victim_extra_o = victim_extra;
  assign victim_hold_o = victim_hold;
  assign victim_miss_o = victim_miss;
  assign victim_reserve_o = victim_reserve;
  assign victim_set_o = victim_set;
  assign victim_way_o = victim_way;
  assign victim_writeback_o = victim_writeback;

  // ---------------------------------------------------------------------------------------------
  // Assertions

  `ALN_ASSERT(
      NoEvictPinned_A,
      victim_reserve && !victim_extra |-> !tag_pinned_q[victim_set][victim_way] && !tag_wb_q[victim_set][victim_way])
  `ALN_ASSERT(NoEvictDirty_A,
              victim_reserve && !victim_extra |-> !tag_dirty_q[victim_set][victim_way])
  `ALN_COVER(SpareLine_C, victim_reserve && victim_extra)

endmodule
