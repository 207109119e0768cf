// Descriptor operations and line writebacks
//
// DESC_FLUSH, DESC_INVALIDATE and FLUSH_ALL run here one at a time, FLUSH_ALL sweeping the lines
// one per cycle with a few writebacks in flight. Every writeback (victim, descriptor op, sweep or
// spare line) takes a snapshot of its line and hands it to the memory side. The completions of
// these ops and of failed fills leave on the done port.
module aln_desc_ops
  import aln_pkg::*;
  import aln_desc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_tile_t tile_id_i,
    input aln_line_t [DcWays-1:0] bank_rdata_i,
    input logic error_any_i,
    input logic [MissIdxWidth-1:0] error_idx_i,
    input logic ex_dirty_i,
    input logic ex_faulted_i,
    input tag_t ex_handle_i,
    input aln_line_t ex_line_i,
    input logic ex_pinned_i,
    input logic ex_valid_i,
    input logic ex_wb_i,
    input logic fill_done_error_i,
    input logic [MissIdxWidth-1:0] fill_done_idx_i,
    input logic fill_done_valid_i,
    input aln_op_t [MissRegs-1:0] miss_op_i,
    input logic s2_cached_i,
    input logic s2_desc_ok_i,
    input loc_t s2_loc_i,
    input aln_ot_idx_t s2_entry_i,
    input aln_opcode_e s2_opcode_i,
    input aln_core_id_t s2_src_i,
    input logic snap_read_go_i,
    input logic [DcSets-1:0][DcWays-1:0] tag_dirty_i,
    input logic [DcSets-1:0][DcWays-1:0] tag_faulted_i,
    input tag_t [DcSets-1:0][DcWays-1:0] tag_handle_i,
    input logic [DcSets-1:0][DcWays-1:0] tag_valid_i,
    input logic [DcSets-1:0][DcWays-1:0] tag_wb_i,
    input logic [MissIdxWidth-1:0] victim_miss_i,
    input logic [DcSetWidth-1:0] victim_set_i,
    input logic [WayWidth-1:0] victim_way_i,
    input logic victim_writeback_i,
    input logic wb_req_ready_i,
    input aln_maddr_t wb_rsp_addr_i,
    input logic [CtxWidth-1:0] wb_rsp_ctx_bits_i,
    input logic wb_rsp_error_i,
    input logic wb_rsp_valid_i,
    output desc_state_e desc_state_o,
    output aln_done_t done_o,
    output logic done_valid_o,
    output loc_t drop_loc_o,
    output logic drop_valid_o,
    output aln_err_t err_o,
    output logic err_valid_o,
    output logic error_grant_o,
    output loc_t job_loc_o,
    output logic job_take_o,
    output logic victim_room_o,
    output aln_maddr_t snap_addr_o,
    output wb_ctx_t snap_ctx_o,
    output aln_line_t snap_line_o,
    output snap_state_e snap_state_o,
    output logic wb_req_valid_o,
    output wb_ctx_t wb_rsp_ctx_o
);

  `include "aln_assert.svh"

  logic desc_cached_q;
  logic desc_done_req;
  aln_ot_idx_t desc_entry_q;
  logic desc_error_q;
  logic desc_faulted_q;
  logic desc_grant;
  logic desc_line_dirty;
  logic desc_line_faulted;
  logic desc_line_wb;
  loc_t desc_loc_q;
  aln_opcode_e desc_opcode_q;
  aln_core_id_t desc_src_q;
  aln_status_e desc_status_q;
  aln_done_t done_q;
  logic done_valid_q;
  aln_err_t err_q;
  logic err_valid_q;
  tag_t snap_handle;
  logic sweep_at_end;
  logic [SweepCountWidth-1:0] sweep_count_q;
  logic [SweepWidth-1:0] sweep_idx_q;
  logic sweep_line_dirty;
  logic sweep_rsp;
  logic [DcSetWidth-1:0] sweep_set;
  logic sweep_take;
  logic [WayWidth-1:0] sweep_way;
  desc_state_e desc_state_q;
  loc_t drop_loc;
  logic drop_valid;
  logic error_grant;
  wb_ctx_t job_ctx;
  wb_ctx_t other_ctx;
  logic job_desc;
  logic job_extra;
  logic job_sweep;
  logic job_other;
  logic job_take;
  logic job_victim;
  logic victim_room;
  aln_maddr_t snap_addr_q;
  wb_ctx_t snap_ctx_q;
  aln_line_t snap_line_q;
  snap_state_e snap_state_q;
  logic wb_req_valid;
  wb_ctx_t wb_rsp_ctx;

  // ---------------------------------------------------------------------------------------------
  // Writeback jobs and line snapshots

  always_comb begin
    sweep_at_end = sweep_idx_q == SweepWidth'(DcLines);
    sweep_set = DcSetWidth'(sweep_idx_q >> WayWidth);
    sweep_way = WayWidth'(sweep_idx_q);
    sweep_line_dirty = sweep_at_end ?
        (ex_valid_i && ex_dirty_i && !ex_wb_i) :
        (tag_valid_i[sweep_set][sweep_way] && tag_dirty_i[sweep_set][sweep_way]
         && !tag_wb_i[sweep_set][sweep_way]);
  end

  assign job_desc = desc_state_q == DESC_WB;
  assign job_sweep = desc_state_q == DESC_SWEEP && sweep_line_dirty
                     && sweep_count_q < SweepCountWidth'(WbSlots);
  assign job_extra = ex_valid_i && !ex_pinned_i && ex_dirty_i && !ex_wb_i && !ex_faulted_i;
  assign job_other = job_desc || job_sweep || job_extra;
  assign job_victim = victim_writeback_i;
  assign job_take = snap_state_q == SNAP_IDLE && (job_other || job_victim);
  assign victim_room = snap_state_q == SNAP_IDLE && !job_other;

  always_comb begin
    other_ctx = '{kind: WB_EXTRA, miss: '0, loc: '{extra: 1'b1, set: '0, way: '0}};
    if (job_desc) begin
      other_ctx = '{kind: WB_DESC, miss: '0, loc: desc_loc_q};
    end else if (job_sweep) begin
      other_ctx = '{
          kind: WB_SWEEP,
          miss: '0,
          loc: '{
              extra: sweep_at_end,
              set: sweep_at_end ? '0 : sweep_set,
              way: sweep_at_end ? '0 : sweep_way
          }
      };
    end
  end

  always_comb begin
    job_ctx = other_ctx;
    if (!job_other) begin
      job_ctx = '{
          kind: WB_VICTIM,
          miss: victim_miss_i,
          loc: '{extra: 1'b0, set: victim_set_i, way: victim_way_i}
      };
    end
  end

  // The address is taken from the registered location while the snapshot waits for its read,
  // because the handle cannot change once the job has marked its line busy, and the memory side
  // needs it two cycles later
  assign snap_handle = snap_ctx_q.loc.extra ? ex_handle_i :
      tag_handle_i[snap_ctx_q.loc.set][snap_ctx_q.loc.way];

  assign sweep_take = job_take && !job_desc && job_sweep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_state_q <= SNAP_IDLE;
      snap_ctx_q   <= '0;
      snap_addr_q  <= '0;
    end else begin
      unique case (snap_state_q)
        SNAP_IDLE: begin
          if (job_take) begin
            snap_state_q <= SNAP_READ;
            snap_ctx_q   <= job_ctx;
          end
        end
        SNAP_READ: begin
          snap_addr_q <= MemAddrWidth'({snap_handle, {LineOffsetWidth{1'b0}}});
          if (snap_read_go_i) begin
            snap_state_q <= SNAP_CAPTURE;
          end
        end
        SNAP_CAPTURE: snap_state_q <= SNAP_SEND;
        SNAP_SEND: begin
          if (wb_req_ready_i) begin
            snap_state_q <= SNAP_IDLE;
          end
        end
        default: snap_state_q <= SNAP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap_read_go_i && snap_ctx_q.loc.extra) begin
      snap_line_q <= ex_line_i;
    end else if (snap_state_q == SNAP_CAPTURE && !snap_ctx_q.loc.extra) begin
      snap_line_q <= bank_rdata_i[snap_ctx_q.loc.way];
    end
  end

  assign wb_req_valid = snap_state_q == SNAP_SEND;
  assign wb_rsp_ctx = wb_ctx_t'(wb_rsp_ctx_bits_i);

  // ---------------------------------------------------------------------------------------------
  // Descriptor operations

  assign desc_line_wb = desc_loc_q.extra ? ex_wb_i : tag_wb_i[desc_loc_q.set][desc_loc_q.way];
  assign desc_line_dirty = desc_loc_q.extra ? ex_dirty_i :
      tag_dirty_i[desc_loc_q.set][desc_loc_q.way];
  assign desc_line_faulted = desc_loc_q.extra ? ex_faulted_i :
      tag_faulted_i[desc_loc_q.set][desc_loc_q.way];
  assign sweep_rsp = wb_rsp_valid_i && wb_rsp_ctx.kind == WB_SWEEP;

  // An invalidate drops the line unless a writeback of a healthy line has just failed
  always_comb begin
    drop_valid = 1'b0;
    drop_loc   = desc_loc_q;
    if (desc_state_q == DESC_CHECK && desc_cached_q && !desc_line_wb && !desc_line_dirty
        && desc_opcode_q == OP_DESC_INVALIDATE) begin
      drop_valid = 1'b1;
    end
    if (desc_state_q == DESC_WB_WAIT && wb_rsp_valid_i && wb_rsp_ctx.kind == WB_DESC
        && desc_opcode_q == OP_DESC_INVALIDATE && (!wb_rsp_error_i || desc_faulted_q)) begin
      drop_valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_state_q   <= DESC_IDLE;
      desc_entry_q   <= '0;
      desc_opcode_q  <= OP_DESC_FLUSH;
      desc_src_q     <= '0;
      desc_cached_q  <= 1'b0;
      desc_loc_q     <= '0;
      desc_error_q   <= 1'b0;
      desc_faulted_q <= 1'b0;
      desc_status_q  <= ST_OK;
      sweep_idx_q    <= '0;
      sweep_count_q  <= '0;
    end else begin
      if (sweep_take && !sweep_rsp) begin
        sweep_count_q <= sweep_count_q + 1'b1;
      end else if (sweep_rsp && !sweep_take) begin
        sweep_count_q <= sweep_count_q - 1'b1;
      end
      if (sweep_rsp && wb_rsp_error_i) begin
        desc_error_q <= 1'b1;
      end

      unique case (desc_state_q)
        DESC_IDLE: begin
          if (s2_desc_ok_i) begin
            desc_entry_q  <= s2_entry_i;
            desc_opcode_q <= s2_opcode_i;
            desc_src_q    <= s2_src_i;
            desc_cached_q <= s2_cached_i;
            desc_loc_q    <= s2_loc_i;
            desc_error_q  <= 1'b0;
            sweep_idx_q   <= '0;
            desc_state_q  <= (s2_opcode_i == OP_FLUSH_ALL) ? DESC_SWEEP : DESC_CHECK;
          end
        end
        DESC_CHECK: begin
          desc_faulted_q <= desc_line_faulted;
          if (!desc_cached_q) begin
            desc_status_q <= ST_OK;
            desc_state_q  <= DESC_DONE;
          end else if (!desc_line_wb) begin
            if (desc_line_dirty) begin
              desc_state_q <= DESC_WB;
            end else begin
              desc_status_q <= desc_line_faulted ? ST_MEM_ERROR : ST_OK;
              desc_state_q  <= DESC_DONE;
            end
          end
        end
        DESC_WB: begin
          if (job_take) begin
            desc_state_q <= DESC_WB_WAIT;
          end
        end
        DESC_WB_WAIT: begin
          if (wb_rsp_valid_i && wb_rsp_ctx.kind == WB_DESC) begin
            // A faulted handle reports the fault even when its writeback passes
            desc_status_q <= (wb_rsp_error_i || desc_faulted_q) ? ST_MEM_ERROR : ST_OK;
            desc_state_q  <= DESC_DONE;
          end
        end
        DESC_SWEEP: begin
          if (sweep_at_end) begin
            if (!sweep_line_dirty || sweep_take) begin
              desc_state_q <= DESC_DRAIN;
            end
          end else if (!sweep_line_dirty || sweep_take) begin
            sweep_idx_q <= sweep_idx_q + 1'b1;
          end
        end
        DESC_DRAIN: begin
          if (sweep_count_q == '0 && !sweep_take) begin
            desc_status_q <= (desc_error_q || (sweep_rsp && wb_rsp_error_i)) ? ST_MEM_ERROR : ST_OK;
            desc_state_q <= DESC_DONE;
          end
        end
        DESC_DONE: begin
          if (desc_grant) begin
            desc_state_q <= DESC_IDLE;
          end
        end
        default: desc_state_q <= DESC_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completions and errors

  assign desc_done_req = desc_state_q == DESC_DONE;
  assign desc_grant = desc_done_req;
  assign error_grant = error_any_i && !desc_done_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= desc_grant || error_grant;
      done_q       <= '0;
      if (desc_grant) begin
        done_q.entry         <= desc_entry_q;
        done_q.release_token <= 1'b1;
        done_q.complete      <= 1'b1;
        done_q.status        <= desc_status_q;
      end else if (error_grant) begin
        done_q.entry         <= miss_op_i[error_idx_i].entry;
        done_q.release_token <= 1'b1;
        done_q.complete      <= 1'b1;
        done_q.status        <= ST_MEM_ERROR;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= (wb_rsp_valid_i && wb_rsp_error_i) || (fill_done_valid_i && fill_done_error_i);
      // A writeback names the command that caused it. The spare line drains on its own, so its
      // writeback is logged as an engine flush.
      if (wb_rsp_valid_i && wb_rsp_error_i) begin
        err_q.code <= ERR_MEM_WRITE;
        err_q.addr <= GlobalAddrWidth'({tile_id_i, wb_rsp_addr_i});
        unique case (wb_rsp_ctx.kind)
          WB_VICTIM: begin
            err_q.src    <= miss_op_i[wb_rsp_ctx.miss].cmd.src;
            err_q.opcode <= miss_op_i[wb_rsp_ctx.miss].cmd.opcode;
          end
          WB_DESC, WB_SWEEP: begin
            err_q.src    <= desc_src_q;
            err_q.opcode <= desc_opcode_q;
          end
          default: begin
            err_q.src    <= '{tile: tile_id_i, core: CoreIdxWidth'(EngineSlot)};
            err_q.opcode <= OP_DESC_FLUSH;
          end
        endcase
      end else begin
        err_q.code   <= ERR_MEM_READ;
        err_q.src    <= miss_op_i[fill_done_idx_i].cmd.src;
        err_q.opcode <= miss_op_i[fill_done_idx_i].cmd.opcode;
        err_q.addr   <= miss_op_i[fill_done_idx_i].cmd.handle;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;


  assign desc_state_o = desc_state_q;
  assign drop_loc_o = drop_loc;
  assign drop_valid_o = drop_valid;
  assign error_grant_o = error_grant;
  // The victim writeback stays off these outputs. The tags and the miss registers take it
  // from their own victim choice and victim_room_o, so no path runs from the victim choice
  // through the ops.
  assign job_loc_o = other_ctx.loc;
  assign job_take_o = snap_state_q == SNAP_IDLE && job_other;
  assign victim_room_o = victim_room;
  assign snap_addr_o = snap_addr_q;
  assign snap_ctx_o = snap_ctx_q;
  assign snap_line_o = snap_line_q;
  assign snap_state_o = snap_state_q;
  assign wb_req_valid_o = wb_req_valid;
  assign wb_rsp_ctx_o = wb_rsp_ctx;

  // ---------------------------------------------------------------------------------------------
  // Assertions

  `ALN_ASSERT(DropNotPinnedByOthers_A, drop_valid |-> desc_state_q != DESC_IDLE)

endmodule
