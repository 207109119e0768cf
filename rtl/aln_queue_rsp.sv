// Response stage of the queue manager
//
// Each memory response is matched to its entry's record, kept in a RAM since the access was
// queued, and becomes a completion, a payload move with a wait for the second phase, or for a
// graph receive an L2 invalidate of the buffer followed by the move. One invalidate is in flight
// at a time because the maintenance unit answers with an untagged pulse.
module aln_queue_rsp
  import aln_pkg::*;
  import aln_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        ctx_we_i,
    input  aln_ot_idx_t ctx_entry_i,
    input  qm_ctx_t     ctx_i,
    output logic        busy_o,

    output logic        done_valid_o,
    output aln_done_t   done_o,
    output logic        err_valid_o,
    output aln_err_t    err_o,
    output logic        buffer_we_o,
    output aln_ot_idx_t buffer_entry_o,
    output aln_gaddr_t  buffer_o,

    output logic           move_valid_o,
    output aln_move_t      move_o,
    input  logic           move_ready_i,
    output logic           maint_valid_o,
    output aln_maint_req_t maint_o,
    input  logic           maint_ready_i,
    input  logic           maint_done_i,

    input  logic         mem_rsp_valid_i,
    input  aln_mem_rsp_t mem_rsp_i,
    output logic         mem_rsp_ready_o
);

  `include "aln_assert.svh"

  typedef enum logic [1:0] {
    MAINT_IDLE = 2'd0,
    MAINT_REQ  = 2'd1,
    MAINT_WAIT = 2'd2,
    MAINT_MOVE = 2'd3
  } maint_state_e;

  logic           [  OtEntries-1:0] outstanding_q;
  logic                             rsp_accept;
  logic                             ram_re;
  aln_ot_idx_t                      ram_raddr;
  qm_ctx_t                          ctx;

  logic                             r_valid_q;
  // Only the entry bits of the tag and the one beat of an 8-byte read are used
  /* verilator lint_off UNUSEDSIGNAL */
  aln_mem_rsp_t                     r_rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_ot_idx_t                      r_entry;
  logic           [           63:0] word;
  logic                             need_move;
  logic                             need_maint;
  logic                             r_go;
  aln_move_t                        r_move;
  logic           [LengthWidth-1:0] element_bytes;

  maint_state_e                     maint_state_q;
  aln_maint_req_t                   maint_q;
  aln_move_t                        maint_move_q;
  logic                             maint_move_fire;

  logic                             move_valid_q;
  aln_move_t                        move_q;

  // Entry records
  assign rsp_accept = mem_rsp_valid_i && mem_rsp_ready_o;
  assign ram_re = rsp_accept || (r_valid_q && !r_go);
  assign ram_raddr = rsp_accept ? aln_ot_idx_t'(mem_rsp_i.tag) : r_entry;

  aln_ram_1r1w #(
      .Width($bits(qm_ctx_t)),
      .Depth(OtEntries)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .we_i   (ctx_we_i),
      .waddr_i(ctx_entry_i),
      .wdata_i(ctx_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ctx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (ctx_we_i) begin
        outstanding_q[ctx_entry_i] <= 1'b1;
      end
      if (rsp_accept) begin
        outstanding_q[aln_ot_idx_t'(mem_rsp_i.tag)] <= 1'b0;
      end
    end
  end

  // Response register
  assign mem_rsp_ready_o = !r_valid_q || r_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (mem_rsp_ready_o) begin
      r_valid_q <= mem_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_accept) begin
      r_rsp_q <= mem_rsp_i;
    end
  end

  assign r_entry = aln_ot_idx_t'(r_rsp_q.tag);
  assign word = r_rsp_q.data[ctx.lane*64+:64];
  assign element_bytes = word[SlotLengthLsb+:LengthWidth];

  assign need_move = !r_rsp_q.error && (ctx.kind == CTX_ENQ_BUFFER || ctx.kind == CTX_DEQ_SLOT);
  assign need_maint = !r_rsp_q.error && ctx.kind == CTX_RECV_BUFFER;
  assign r_go = r_valid_q && maint_state_q != MAINT_MOVE && !(need_move && move_valid_q)
      && !(need_maint && maint_state_q != MAINT_IDLE);
  assign busy_o = r_valid_q || maint_state_q == MAINT_MOVE;

  // Move for a payload enqueue or dequeue
  always_comb begin
    r_move = '0;
    r_move.entry = r_entry;
    r_move.domain = ctx.domain;
    r_move.initiator = ctx.src;
    r_move.slot = ctx.slot;
    if (ctx.kind == CTX_DEQ_SLOT) begin
      r_move.kind = MOVE_PUSH;
      r_move.src_addr = word[GlobalAddrWidth-1:0];
      r_move.dst_addr = ctx.addr;
      r_move.length = (element_bytes < ctx.length) ? element_bytes : ctx.length;
      r_move.xfer_kind = XFER_DEQ;
    end else begin
      r_move.kind = MOVE_RECV;
      r_move.src_addr = ctx.addr;
      r_move.dst_addr = word[GlobalAddrWidth-1:0];
      r_move.length = ctx.length;
      r_move.xfer_kind = (ctx.kind == CTX_RECV_BUFFER) ? XFER_GRAPH : XFER_ENQ;
    end
  end

  // Done of a response or of a finished invalidate
  always_comb begin
    done_o = '0;
    err_valid_o = 1'b0;
    err_o = '{code: ERR_MEM_READ, src: ctx.src, opcode: ctx.opcode, addr: ctx.handle};
    if (maint_move_fire) begin
      done_o.entry = maint_move_q.entry;
      done_o.await_second = 1'b1;
    end else begin
      done_o.entry = r_entry;
      if (r_rsp_q.error) begin
        // The line already moved on, so the handle is left faulted
        done_o.complete = 1'b1;
        done_o.status = ST_MEM_ERROR;
        done_o.line_write = 1'b1;
        done_o.faulted = 1'b1;
        done_o.line = ctx.line;
        err_valid_o = 1'b1;
        err_o.code = r_rsp_q.write ? ERR_MEM_WRITE : ERR_MEM_READ;
      end else begin
        unique case (ctx.kind)
          CTX_WRITE: begin
            done_o.complete = 1'b1;
            done_o.status   = ctx.status;
            done_o.result0  = 64'(ctx.addr);
            done_o.result1  = 64'(ctx.length);
          end
          CTX_READ_RESULT: begin
            done_o.complete = 1'b1;
            done_o.status   = ST_OK;
            done_o.result0  = word;
          end
          default: begin
            done_o.await_second = 1'b1;
          end
        endcase
      end
    end
  end

  assign done_valid_o = maint_move_fire || (r_go && !need_maint);

  // Buffer kept for the second phase
  assign buffer_we_o = r_go && !r_rsp_q.error && ctx.kind inside {CTX_ENQ_BUFFER, CTX_DEQ_SLOT,
      CTX_RECV_BUFFER};
  assign buffer_entry_o = r_entry;
  assign buffer_o = word[GlobalAddrWidth-1:0];

  // Invalidate slot
  assign maint_move_fire = maint_state_q == MAINT_MOVE && !move_valid_q;
  assign maint_valid_o = maint_state_q == MAINT_REQ;
  assign maint_o = maint_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_state_q <= MAINT_IDLE;
    end else begin
      unique case (maint_state_q)
        MAINT_IDLE: begin
          if (r_go && need_maint) begin
            maint_state_q <= MAINT_REQ;
          end
        end
        MAINT_REQ: begin
          if (maint_ready_i) begin
            maint_state_q <= MAINT_WAIT;
          end
        end
        MAINT_WAIT: begin
          if (maint_done_i) begin
            maint_state_q <= MAINT_MOVE;
          end
        end
        MAINT_MOVE: begin
          if (!move_valid_q) begin
            maint_state_q <= MAINT_IDLE;
          end
        end
        default: maint_state_q <= MAINT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_go && need_maint) begin
      maint_q <= '{
          op: L2_INVALIDATE,
          addr: word[MemAddrWidth-1:0],
          bytes: 32'(ctx.length),
          entry: r_entry
      };
      maint_move_q <= r_move;
    end
  end

  // Move output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
    end else if (maint_move_fire || (r_go && need_move)) begin
      move_valid_q <= 1'b1;
    end else if (move_ready_i) begin
      move_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (maint_move_fire) begin
      move_q <= maint_move_q;
    end else if (r_go && need_move) begin
      move_q <= r_move;
    end
  end

  assign move_valid_o = move_valid_q;
  assign move_o = move_q;

  // Assertions
  `ALN_ASSERT(RspForOutstanding_A, rsp_accept |-> outstanding_q[aln_ot_idx_t'(mem_rsp_i.tag)])
  `ALN_ASSERT(OneAccessPerEntry_A, ctx_we_i |-> !outstanding_q[ctx_entry_i])
  `ALN_ASSERT(SingleBeatRsp_A, rsp_accept |-> mem_rsp_i.last)
  `ALN_ASSERT(MoveLoadWhenFree_A, (maint_move_fire || (r_go && need_move)) |-> !move_valid_q)
  `ALN_ASSERT_STABLE(MoveStable_A, move_valid_o, move_ready_i, move_o)
  `ALN_ASSERT_STABLE(MaintStable_A, maint_valid_o, maint_ready_i, maint_o)
  `ALN_ASSERT(MaintDoneExpected_A, maint_done_i |-> maint_state_q == MAINT_WAIT)
  `ALN_ASSERT_KNOWN(RspValidKnown_A, mem_rsp_valid_i)
  `ALN_COVER(MaintMoveWaits_C, maint_state_q == MAINT_MOVE && move_valid_q)

endmodule
