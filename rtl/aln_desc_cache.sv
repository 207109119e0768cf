// Descriptor cache: 4-way write-back cache of handle lines
//
// The lookup pipeline decides hit or miss for each dispatch, a hit leaves for the execute units
// with its line, and a miss moves to a miss register that evicts, fills and replays it. Line
// writes from the execute units land in the forwarding entries and drain to their bank ahead of
// every read of that bank. Descriptor operations and every writeback run beside the lookup.
module aln_desc_cache
  import aln_pkg::*;
  import aln_desc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_tile_t tile_id_i,

    input  logic    disp_valid_i,
    input  aln_op_t disp_i,
    output logic    disp_ready_o,

    input logic       idle_valid_i,
    input aln_gaddr_t idle_handle_i,
    input logic       track_fault_valid_i,
    input aln_gaddr_t track_fault_handle_i,

    output logic [MissRegs-1:0]                 hold_valid_o,
    output logic [MissRegs-1:0][DcSetWidth-1:0] hold_set_o,

    output logic      exec_valid_o,
    output aln_exec_t exec_o,
    input  logic      exec_ready_i,

    input logic      atomic_done_valid_i,
    input aln_done_t atomic_done_i,
    input logic      queue_done_valid_i,
    input aln_done_t queue_done_i,

    output logic      done_valid_o,
    output aln_done_t done_o,

    output logic           mem_req_valid_o,
    output aln_mem_req_t   mem_req_o,
    input  logic           mem_req_ready_i,
    output logic           mem_wdata_valid_o,
    output aln_mem_wdata_t mem_wdata_o,
    input  logic           mem_wdata_ready_i,
    input  logic           mem_rsp_valid_i,
    input  aln_mem_rsp_t   mem_rsp_i,
    output logic           mem_rsp_ready_o,

    output logic     err_valid_o,
    output aln_err_t err_o
);

  `include "aln_assert.svh"

  logic replay_valid;
  logic replay_push;
  logic [DcSets-1:0][DcWays-1:0] tag_valid_q;
  logic [DcSets-1:0][DcWays-1:0] tag_dirty_q;
  logic [DcSets-1:0][DcWays-1:0] tag_faulted_q;
  logic [DcSets-1:0][DcWays-1:0] tag_wb_q;
  tag_t [DcSets-1:0][DcWays-1:0] tag_handle_q;
  logic ex_valid_q;
  logic ex_dirty_q;
  logic ex_faulted_q;
  logic ex_pinned_q;
  logic ex_wb_q;
  tag_t ex_handle_q;
  aln_line_t ex_line_q;
  loc_t [OtEntries-1:0] ent_loc_q;
  logic [ForwardEntries-1:0] fwd_valid_q;
  logic [ForwardEntries-1:0] fwd_pend_q;
  tag_t [ForwardEntries-1:0] fwd_handle_q;
  loc_t [ForwardEntries-1:0] fwd_loc_q;
  aln_line_t [ForwardEntries-1:0] fwd_line_q;
  logic s1_valid_q;
  logic [DcSetWidth-1:0] s1_set_q;
  logic s2_valid_q;
  aln_op_t s2_op_q;
  logic [DcSetWidth-1:0] s2_set_q;
  logic [ForwardEntries-1:0] s2_fwd_q;
  miss_state_e [MissRegs-1:0] miss_state_q;
  aln_op_t [MissRegs-1:0] miss_op_q;
  logic [MissRegs-1:0][DcSetWidth-1:0] miss_set_q;
  loc_t [MissRegs-1:0] miss_loc_q;
  logic victim_block_q;
  desc_state_e desc_state_q;
  snap_state_e snap_state_q;
  wb_ctx_t snap_ctx_q;
  aln_maddr_t snap_addr_q;
  aln_line_t snap_line_q;
  logic s2_cached;
  loc_t s2_loc;
  logic s2_read_req;
  logic miss_room;
  logic s2_desc_ok;
  logic s2_miss;
  logic write_credit;
  logic exec_push;
  logic exec_line;
  aln_ot_idx_t exec_entry;
  aln_line_t [DcWays-1:0] bank_rdata;
  logic [DcWays-1:0] drain_way;
  logic [DcWays-1:0][FwdIdxWidth-1:0] drain_idx;
  logic drain_extra;
  logic [FwdIdxWidth-1:0] drain_extra_idx;
  logic [DoneSources-1:0] write_valid;
  logic [DoneSources-1:0] fault_valid;
  loc_t [DoneSources-1:0] write_loc;
  logic [ForwardEntries-1:0] fwd_new;
  logic [MissIdxWidth-1:0] victim_miss;
  logic victim_wb_done;
  logic [DcSetWidth-1:0] victim_set;
  logic victim_reserve;
  logic victim_writeback;
  logic victim_extra;
  logic victim_hold;
  logic [WayWidth-1:0] victim_way;
  logic install_any;
  logic install_go;
  logic [MissIdxWidth-1:0] install_idx;
  loc_t install_loc;
  logic [MissIdxWidth-1:0] replay_idx;
  logic error_any;
  logic [MissIdxWidth-1:0] error_idx;
  logic error_grant;
  logic fill_req_valid;
  logic fill_req_ready;
  logic [MissIdxWidth-1:0] fill_req_idx;
  logic fill_done_valid;
  logic fill_done_error;
  logic [MissIdxWidth-1:0] fill_done_idx;
  aln_line_t [MissRegs-1:0] fill_line;
  logic wb_req_valid;
  logic wb_req_ready;
  logic wb_rsp_valid;
  logic wb_rsp_error;
  logic [CtxWidth-1:0] wb_rsp_ctx_bits;
  wb_ctx_t wb_rsp_ctx;
  aln_maddr_t wb_rsp_addr;
  logic job_take;
  logic victim_room;
  loc_t job_loc;
  logic snap_pend;
  logic snap_read_go;
  logic pin_valid;
  loc_t pin_loc;
  logic drop_valid;
  loc_t drop_loc;
  logic unresv_valid;
  loc_t unresv_loc;
  logic ex_free;

  // ---------------------------------------------------------------------------------------------
  // Lookup pipeline

  aln_desc_lookup u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .disp_valid_i   (disp_valid_i),
      .disp_i         (disp_i),
      .disp_ready_o   (disp_ready_o),
      .victim_block_i (victim_block_q),
      .tag_valid_i    (tag_valid_q),
      .tag_faulted_i  (tag_faulted_q),
      .tag_handle_i   (tag_handle_q),
      .ex_valid_i     (ex_valid_q),
      .ex_faulted_i   (ex_faulted_q),
      .ex_handle_i    (ex_handle_q),
      .ex_line_i      (ex_line_q),
      .fwd_valid_i    (fwd_valid_q),
      .fwd_pend_i     (fwd_pend_q),
      .fwd_loc_i      (fwd_loc_q),
      .fwd_handle_i   (fwd_handle_q),
      .fwd_new_i      (fwd_new),
      .fwd_line_i     (fwd_line_q),
      .write_credit_i (write_credit),
      .s1_valid_o     (s1_valid_q),
      .s1_set_o       (s1_set_q),
      .s2_valid_o     (s2_valid_q),
      .s2_op_o        (s2_op_q),
      .s2_set_o       (s2_set_q),
      .s2_fwd_o       (s2_fwd_q),
      .s2_cached_o    (s2_cached),
      .s2_loc_o       (s2_loc),
      .s2_miss_o      (s2_miss),
      .miss_room_i    (miss_room),
      .desc_idle_i    (desc_state_q == DESC_IDLE),
      .s2_desc_ok_o   (s2_desc_ok),
      .read_req_o     (s2_read_req),
      .drain_way_i    (drain_way),
      .install_any_i  (install_any),
      .snap_pend_i    (snap_pend),
      .snap_loc_i     (snap_ctx_q.loc),
      .bank_rdata_i   (bank_rdata),
      .pin_valid_o    (pin_valid),
      .pin_loc_o      (pin_loc),
      .ent_loc_o      (ent_loc_q),
      .install_go_i   (install_go),
      .install_entry_i(miss_op_q[install_idx].entry),
      .install_loc_i  (install_loc),
      .replay_valid_i (replay_valid),
      .replay_op_i    (miss_op_q[replay_idx]),
      .replay_line_i  (fill_line[replay_idx]),
      .replay_push_o  (replay_push),
      .exec_push_o    (exec_push),
      .exec_line_o    (exec_line),
      .exec_entry_o   (exec_entry),
      .exec_valid_o   (exec_valid_o),
      .exec_o         (exec_o),
      .exec_ready_i   (exec_ready_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Banks: drain, then install, then writeback snapshot, then dispatch read

  assign install_loc = miss_loc_q[install_idx];
  assign snap_pend   = snap_state_q == SNAP_READ;

  aln_desc_banks u_banks (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .drain_way_i      (drain_way),
      .drain_idx_i      (drain_idx),
      .drain_extra_i    (drain_extra),
      .drain_extra_idx_i(drain_extra_idx),
      .fwd_valid_i      (fwd_valid_q),
      .fwd_pend_i       (fwd_pend_q),
      .fwd_loc_i        (fwd_loc_q),
      .fwd_line_i       (fwd_line_q),
      .install_any_i    (install_any),
      .install_loc_i    (install_loc),
      .install_line_i   (fill_line[install_idx]),
      .install_go_o     (install_go),
      .snap_pend_i      (snap_pend),
      .snap_loc_i       (snap_ctx_q.loc),
      .snap_read_go_o   (snap_read_go),
      .read_req_i       (s2_read_req),
      .read_set_i       (s2_set_q),
      .read_way_i       (s2_loc.way),
      .bank_rdata_o     (bank_rdata),
      .ex_line_o        (ex_line_q)
  );

  // ---------------------------------------------------------------------------------------------
  // Memory side

  aln_desc_miss #(
      .CtxWidth(CtxWidth),
      .WbSlots (WbSlots)
  ) u_miss (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fill_req_valid_i (fill_req_valid),
      .fill_req_idx_i   (fill_req_idx),
      .fill_req_addr_i  (miss_op_q[fill_req_idx].cmd.handle[MemAddrWidth-1:0]),
      .fill_req_ready_o (fill_req_ready),
      .fill_done_valid_o(fill_done_valid),
      .fill_done_idx_o  (fill_done_idx),
      .fill_done_error_o(fill_done_error),
      .fill_line_o      (fill_line),
      .wb_req_valid_i   (wb_req_valid),
      .wb_req_addr_i    (snap_addr_q),
      .wb_req_line_i    (snap_line_q),
      .wb_req_ctx_i     (CtxWidth'(snap_ctx_q)),
      .wb_req_ready_o   (wb_req_ready),
      .wb_rsp_valid_o   (wb_rsp_valid),
      .wb_rsp_ctx_o     (wb_rsp_ctx_bits),
      .wb_rsp_addr_o    (wb_rsp_addr),
      .wb_rsp_error_o   (wb_rsp_error),
      .mem_req_valid_o  (mem_req_valid_o),
      .mem_req_o        (mem_req_o),
      .mem_req_ready_i  (mem_req_ready_i),
      .mem_wdata_valid_o(mem_wdata_valid_o),
      .mem_wdata_o      (mem_wdata_o),
      .mem_wdata_ready_i(mem_wdata_ready_i),
      .mem_rsp_valid_i  (mem_rsp_valid_i),
      .mem_rsp_i        (mem_rsp_i),
      .mem_rsp_ready_o  (mem_rsp_ready_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Miss registers

  assign victim_wb_done = wb_rsp_valid && wb_rsp_ctx.kind == WB_VICTIM;
  assign unresv_valid = error_grant;
  assign unresv_loc = miss_loc_q[error_idx];

  aln_desc_miss_regs u_miss_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .miss_valid_i      (s2_miss),
      .miss_op_i         (s2_op_q),
      .miss_room_o       (miss_room),
      .victim_reserve_i  (victim_reserve),
      .victim_writeback_i(victim_writeback),
      .victim_room_i     (victim_room),
      .victim_hold_i     (victim_hold),
      .victim_miss_i     (victim_miss),
      .victim_extra_i    (victim_extra),
      .victim_set_i      (victim_set),
      .victim_way_i      (victim_way),
      .victim_wb_done_i  (victim_wb_done),
      .victim_wb_miss_i  (wb_rsp_ctx.miss),
      .fill_req_valid_o  (fill_req_valid),
      .fill_req_idx_o    (fill_req_idx),
      .fill_req_ready_i  (fill_req_ready),
      .fill_done_valid_i (fill_done_valid),
      .fill_done_idx_i   (fill_done_idx),
      .fill_done_error_i (fill_done_error),
      .install_any_o     (install_any),
      .install_idx_o     (install_idx),
      .install_go_i      (install_go),
      .replay_valid_o    (replay_valid),
      .replay_idx_o      (replay_idx),
      .replay_push_i     (replay_push),
      .error_any_o       (error_any),
      .error_idx_o       (error_idx),
      .error_grant_i     (error_grant),
      .miss_state_o      (miss_state_q),
      .miss_op_o         (miss_op_q),
      .miss_set_o        (miss_set_q),
      .miss_loc_o        (miss_loc_q),
      .hold_valid_o      (hold_valid_o),
      .hold_set_o        (hold_set_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Tags, pins and victim choice

  aln_desc_tags u_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .drop_loc_i(drop_loc),
      .drop_valid_i(drop_valid),
      .fault_valid_i(fault_valid),
      .fwd_loc_i(fwd_loc_q),
      .fwd_pend_i(fwd_pend_q),
      .fwd_valid_i(fwd_valid_q),
      .idle_handle_i(idle_handle_i),
      .idle_valid_i(idle_valid_i),
      .track_fault_handle_i(track_fault_handle_i),
      .track_fault_valid_i(track_fault_valid_i),
      .install_go_i(install_go),
      .install_idx_i(install_idx),
      .install_loc_i(install_loc),
      .job_loc_i(job_loc),
      .job_take_i(job_take),
      .victim_room_i(victim_room),
      .miss_op_i(miss_op_q),
      .miss_set_i(miss_set_q),
      .miss_state_i(miss_state_q),
      .pin_loc_i(pin_loc),
      .pin_valid_i(pin_valid),
      .s1_set_i(s1_set_q),
      .s1_valid_i(s1_valid_q),
      .s2_set_i(s2_set_q),
      .s2_valid_i(s2_valid_q),
      .snap_clear_i(snap_read_go),
      .snap_loc_i(snap_ctx_q.loc),
      .unresv_loc_i(unresv_loc),
      .unresv_valid_i(unresv_valid),
      .wb_rsp_loc_i(wb_rsp_ctx.loc),
      .wb_rsp_error_i(wb_rsp_error),
      .wb_rsp_valid_i(wb_rsp_valid),
      .write_loc_i(write_loc),
      .write_valid_i(write_valid),
      .ex_dirty_o(ex_dirty_q),
      .ex_faulted_o(ex_faulted_q),
      .ex_free_o(ex_free),
      .ex_handle_o(ex_handle_q),
      .ex_pinned_o(ex_pinned_q),
      .ex_valid_o(ex_valid_q),
      .ex_wb_o(ex_wb_q),
      .tag_dirty_o(tag_dirty_q),
      .tag_faulted_o(tag_faulted_q),
      .tag_handle_o(tag_handle_q),
      .tag_valid_o(tag_valid_q),
      .tag_wb_o(tag_wb_q),
      .victim_block_o(victim_block_q),
      .victim_extra_o(victim_extra),
      .victim_hold_o(victim_hold),
      .victim_miss_o(victim_miss),
      .victim_reserve_o(victim_reserve),
      .victim_set_o(victim_set),
      .victim_way_o(victim_way),
      .victim_writeback_o(victim_writeback)
  );

  // ---------------------------------------------------------------------------------------------
  // Forwarding entries and line write credits

  aln_desc_forward u_fwd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .atomic_done_i(atomic_done_i),
      .atomic_done_valid_i(atomic_done_valid_i),
      .drop_loc_i(drop_loc),
      .drop_valid_i(drop_valid),
      .ent_loc_i(ent_loc_q),
      .ex_free_i(ex_free),
      .ex_handle_i(ex_handle_q),
      .exec_line_i(exec_line),
      .exec_entry_i(exec_entry),
      .exec_push_i(exec_push),
      .queue_done_i(queue_done_i),
      .queue_done_valid_i(queue_done_valid_i),
      .s2_fwd_i(s2_fwd_q),
      .s2_valid_i(s2_valid_q),
      .tag_handle_i(tag_handle_q),
      .victim_extra_i(victim_extra),
      .victim_reserve_i(victim_reserve),
      .victim_set_i(victim_set),
      .victim_way_i(victim_way),
      .drain_extra_o(drain_extra),
      .drain_extra_idx_o(drain_extra_idx),
      .drain_idx_o(drain_idx),
      .drain_way_o(drain_way),
      .fault_valid_o(fault_valid),
      .fwd_handle_o(fwd_handle_q),
      .fwd_line_o(fwd_line_q),
      .fwd_loc_o(fwd_loc_q),
      .fwd_new_o(fwd_new),
      .fwd_pend_o(fwd_pend_q),
      .fwd_valid_o(fwd_valid_q),
      .write_credit_o(write_credit),
      .write_loc_o(write_loc),
      .write_valid_o(write_valid)
  );

  // ---------------------------------------------------------------------------------------------
  // Descriptor operations, writebacks and completions

  aln_desc_ops u_ops (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tile_id_i(tile_id_i),
      .bank_rdata_i(bank_rdata),
      .error_any_i(error_any),
      .error_idx_i(error_idx),
      .ex_dirty_i(ex_dirty_q),
      .ex_faulted_i(ex_faulted_q),
      .ex_handle_i(ex_handle_q),
      .ex_line_i(ex_line_q),
      .ex_pinned_i(ex_pinned_q),
      .ex_valid_i(ex_valid_q),
      .ex_wb_i(ex_wb_q),
      .fill_done_error_i(fill_done_error),
      .fill_done_idx_i(fill_done_idx),
      .fill_done_valid_i(fill_done_valid),
      .miss_op_i(miss_op_q),
      .s2_cached_i(s2_cached),
      .s2_desc_ok_i(s2_desc_ok),
      .s2_loc_i(s2_loc),
      .s2_entry_i(s2_op_q.entry),
      .s2_opcode_i(s2_op_q.cmd.opcode),
      .s2_src_i(s2_op_q.cmd.src),
      .snap_read_go_i(snap_read_go),
      .tag_dirty_i(tag_dirty_q),
      .tag_faulted_i(tag_faulted_q),
      .tag_handle_i(tag_handle_q),
      .tag_valid_i(tag_valid_q),
      .tag_wb_i(tag_wb_q),
      .victim_miss_i(victim_miss),
      .victim_set_i(victim_set),
      .victim_way_i(victim_way),
      .victim_writeback_i(victim_writeback),
      .wb_req_ready_i(wb_req_ready),
      .wb_rsp_addr_i(wb_rsp_addr),
      .wb_rsp_ctx_bits_i(wb_rsp_ctx_bits),
      .wb_rsp_error_i(wb_rsp_error),
      .wb_rsp_valid_i(wb_rsp_valid),
      .desc_state_o(desc_state_q),
      .done_o(done_o),
      .done_valid_o(done_valid_o),
      .drop_loc_o(drop_loc),
      .drop_valid_o(drop_valid),
      .err_o(err_o),
      .err_valid_o(err_valid_o),
      .error_grant_o(error_grant),
      .job_loc_o(job_loc),
      .job_take_o(job_take),
      .victim_room_o(victim_room),
      .snap_addr_o(snap_addr_q),
      .snap_ctx_o(snap_ctx_q),
      .snap_line_o(snap_line_q),
      .snap_state_o(snap_state_q),
      .wb_req_valid_o(wb_req_valid),
      .wb_rsp_ctx_o(wb_rsp_ctx)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions

  `ALN_ASSERT(
      WriteHasLine_A,
      write_valid[0] |-> (write_loc[0].extra ? ex_valid_q : tag_valid_q[write_loc[0].set][write_loc[0].way]))
  `ALN_ASSERT(
      WriteHasLineQueue_A,
      write_valid[1] |-> (write_loc[1].extra ? ex_valid_q : tag_valid_q[write_loc[1].set][write_loc[1].way]))
  `ALN_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)

`ifndef SYNTHESIS
  // A forwarded line equals the bank contents for its location
  logic s2_read_ok;
  logic check_valid_q;
  loc_t check_loc_q;

  // Every dispatch read that the banks grant, taken or not
  assign s2_read_ok = s2_read_req && read_free_of(
      drain_way,
      install_any,
      install_loc.extra,
      install_loc.way,
      snap_pend,
      snap_ctx_q.loc,
      fwd_valid_q,
      fwd_pend_q,
      fwd_loc_q,
      s2_loc.way
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_loc_q   <= '0;
    end else begin
      check_valid_q <= s2_read_ok;
      check_loc_q   <= s2_loc;
    end
  end

  for (genvar i = 0; i < ForwardEntries; i++) begin : gen_forward_check
    `ALN_ASSERT(ForwardMatchesBank_A,
                check_valid_q && fwd_valid_q[i] && !fwd_pend_q[i] && fwd_loc_q[i] == check_loc_q
                |-> fwd_line_q[i] == bank_rdata[check_loc_q.way])
    `ALN_ASSERT(NoStaleRead_A,
                s2_read_ok |-> !(fwd_valid_q[i] && fwd_pend_q[i] && fwd_loc_q[i] == s2_loc))
  end

`endif

endmodule
