// Response stage of the queue manager
//
// Each memory response is matched to its entry's record, kept in a RAM since the access was
// queued, and becomes a completion, a payload move with a wait for the second phase, or for a
// graph receive an L2 invalidate of the buffer followed by the move. A buffer pointer read from
// memory is first checked against the domain's windows over three stages (range end, compares,
// decision). One invalidate is in flight at a time because the maintenance unit answers with an
// untagged pulse. A list dequeue that held its token gets its new head from the link word here, and
// the decision stage can inject an element that needs no read, which enters ahead of memory.
module aln_queue_rsp
  import aln_pkg::*;
  import aln_queue_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input aln_window_t [Domains-1:0][WindowsPerDomain-1:0] window_i,

    input  logic               ctx_we_i,
    input  aln_ot_idx_t        ctx_entry_i,
    input  qm_ctx_t            ctx_i,
    output logic               busy_o,
    input  logic               inject_i,
    input  aln_ot_idx_t        inject_entry_i,
    input  logic        [63:0] inject_word_i,
    output logic               inject_busy_o,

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

  // Response stage records after the memory response
  typedef struct packed {
    logic        error;
    logic        write;
    aln_ot_idx_t entry;
    logic [63:0] word;
    qm_ctx_t     ctx;
    logic        check;
    aln_rights_t needed;
    qm_last_t    last;
    aln_gaddr_t  payload;
  } rsp_stage_t;

  logic           [   OtEntries-1:0] outstanding_q;
  logic                              rsp_accept;
  logic                              r_free;
  logic                              r_take;
  logic                              inject_valid_q;
  aln_ot_idx_t                       inject_entry_q;
  logic           [            63:0] inject_word_q;
  logic                              ram_re;
  aln_ot_idx_t                       ram_raddr;
  qm_ctx_t                           r_ctx;

  // Only the entry bits of the tag and the one beat of an 8-byte read are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              r_valid_q;
  aln_mem_rsp_t                      r_rsp_q;
  rsp_stage_t                        r_stage;
  logic                              v_valid_q;
  rsp_stage_t                        v_q;
  logic                              s_valid_q;
  rsp_stage_t                        s_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              v_ready;
  logic                              s_ready;
  qm_hits_t                          s_hits_q;
  // The lane of the record was used when the word was picked
  /* verilator lint_off UNUSEDSIGNAL */
  qm_ctx_t                           s_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  aln_ot_idx_t                       s_entry;
  logic           [            63:0] s_word;
  logic                              s_denied;
  logic                              s_failed;
  logic                              need_move;
  logic                              need_maint;
  logic                              s_go;
  aln_move_t                         s_move;
  logic           [XferLenWidth-1:0] s_element_bytes;
  logic                              s_list_take;
  aln_list_desc_t                    s_list_line;

  maint_state_e                      maint_state_q;
  aln_maint_req_t                    maint_q;
  aln_move_t                         maint_move_q;
  logic                              maint_move_fire;

  logic                              move_valid_q;
  aln_move_t                         move_q;

  // Entry records
  assign rsp_accept = mem_rsp_valid_i && mem_rsp_ready_o;
  assign r_take = r_free && inject_valid_q;
  assign ram_re = rsp_accept || r_take || (r_valid_q && !v_ready);
  always_comb begin
    if (r_take) begin
      ram_raddr = inject_entry_q;
    end else if (rsp_accept) begin
      ram_raddr = aln_ot_idx_t'(mem_rsp_i.tag);
    end else begin
      ram_raddr = r_stage.entry;
    end
  end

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
      .rdata_o(r_ctx)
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
      if (r_take) begin
        outstanding_q[inject_entry_q] <= 1'b0;
      end
    end
  end

  // Injected element, taken ahead of memory responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_valid_q <= 1'b0;
      inject_entry_q <= '0;
      inject_word_q  <= '0;
    end else if (inject_i) begin
      inject_valid_q <= 1'b1;
      inject_entry_q <= inject_entry_i;
      inject_word_q  <= inject_word_i;
    end else if (r_take) begin
      inject_valid_q <= 1'b0;
    end
  end

  assign inject_busy_o = inject_valid_q;

  // Stage valids
  assign s_ready = !s_valid_q || s_go;
  assign v_ready = !v_valid_q || s_ready;
  assign r_free = !r_valid_q || v_ready;
  assign mem_rsp_ready_o = r_free && !inject_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      v_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
    end else begin
      if (r_free) begin
        r_valid_q <= mem_rsp_valid_i || inject_valid_q;
      end
      if (v_ready) begin
        v_valid_q <= r_valid_q;
      end
      if (s_ready) begin
        s_valid_q <= v_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_rsp_q <= '{
          write: 1'b0,
          tag: MemTagWidth'(inject_entry_q),
          data: {(DataWidth / 64) {inject_word_q}},
          last: 1'b1,
          error: 1'b0
      };
    end else if (rsp_accept) begin
      r_rsp_q <= mem_rsp_i;
    end
    if (v_ready) begin
      v_q <= r_stage;
    end
    if (s_ready) begin
      s_q <= v_q;
      s_hits_q <= window_hits(
          window_i[v_q.ctx.domain], v_q.word[GlobalAddrWidth-1:0], v_q.last, v_q.needed
      );
    end
  end

  // Range end of a pointer read from memory. Pool pops, payload enqueue buffers and dequeued
  // elements are checked, and engine commands are not.
  always_comb begin
    logic [63:0] word;
    logic [XferLenWidth-1:0] bytes;
    aln_gaddr_t base;
    word = r_rsp_q.data[r_ctx.lane*64+:64];
    unique case (r_ctx.kind)
      CTX_DEQ_SLOT, CTX_LIST_NEXT: bytes = XferLenWidth'(word[SlotLengthLsb+:LengthWidth]);
      default:                     bytes = r_ctx.length;
    endcase
    r_stage.error = r_rsp_q.error;
    r_stage.write = r_rsp_q.write;
    r_stage.entry = aln_ot_idx_t'(r_rsp_q.tag);
    r_stage.word = word;
    r_stage.ctx = r_ctx;
    r_stage.check = r_ctx.src.core != CoreIdxWidth'(EngineSlot)
        && (r_ctx.kind inside {CTX_ENQ_BUFFER, CTX_DEQ_SLOT, CTX_LIST_NEXT}
        || (r_ctx.kind == CTX_READ_RESULT && r_ctx.opcode == OP_POOL_POP));
    r_stage.needed = rights_needed(r_ctx.opcode);
    if (r_ctx.list && r_ctx.kind inside {CTX_ENQ_BUFFER, CTX_LIST_NEXT}) begin
      r_stage.last = element_last(word[GlobalAddrWidth-1:0], LengthWidth'(bytes));
    end else begin
      r_stage.last = buffer_last(word[GlobalAddrWidth-1:0], bytes);
    end

    // Payload of a list element starts after its link word
    base = (r_ctx.kind == CTX_ENQ_BUFFER) ? word[GlobalAddrWidth-1:0] : r_ctx.element;
    r_stage.payload = base + GlobalAddrWidth'(LinkHeaderBytes);
  end

  // Decision stage
  assign s_entry = s_q.entry;
  assign s_ctx = s_q.ctx;
  assign s_word = s_q.word;
  assign s_element_bytes = XferLenWidth'(s_ctx.list ? s_ctx.element_bytes
      : s_word[SlotLengthLsb+:LengthWidth]);
  assign s_list_take = s_ctx.kind == CTX_LIST_TAKE
      || (s_ctx.kind == CTX_LIST_NEXT && s_ctx.opcode == OP_DEQ);
  // Slot and link words carry the element length above the pointer
  assign s_denied = s_q.check && !s_q.error && (s_hits_q == '0
      || (!(s_ctx.kind inside {CTX_DEQ_SLOT, CTX_LIST_NEXT}) && s_word[63:GlobalAddrWidth] != '0));
  assign s_failed = s_q.error || s_denied;

  assign need_move = !s_failed && (s_ctx.kind == CTX_ENQ_BUFFER || s_ctx.kind == CTX_DEQ_SLOT
      || s_list_take);
  assign need_maint = !s_failed && s_ctx.kind == CTX_RECV_BUFFER;
  assign s_go = s_valid_q && maint_state_q != MAINT_MOVE && !(need_move && move_valid_q)
      && !(need_maint && maint_state_q != MAINT_IDLE);
  assign busy_o = s_valid_q || maint_state_q == MAINT_MOVE;

  // Move for a payload enqueue or dequeue
  always_comb begin
    s_move = '0;
    s_move.entry = s_entry;
    s_move.domain = s_ctx.domain;
    s_move.initiator = s_ctx.src;
    s_move.slot = s_ctx.slot;
    if (s_ctx.kind == CTX_DEQ_SLOT || s_list_take) begin
      s_move.kind = MOVE_PUSH;
      s_move.src_addr = s_ctx.list ? s_q.payload : s_word[GlobalAddrWidth-1:0];
      s_move.dst_addr = s_ctx.addr;
      s_move.length = (s_element_bytes < s_ctx.length) ? s_element_bytes : s_ctx.length;
      s_move.xfer_kind = XFER_DEQ;
    end else begin
      s_move.kind = MOVE_RECV;
      s_move.src_addr = s_ctx.addr;
      s_move.dst_addr = s_ctx.list ? s_q.payload : s_word[GlobalAddrWidth-1:0];
      s_move.length = XferLenWidth'(s_ctx.length);
      s_move.xfer_kind = (s_ctx.kind == CTX_RECV_BUFFER) ? XFER_GRAPH : XFER_ENQ;
    end
  end

  // New line of a held list dequeue: the link word read becomes the head
  always_comb begin
    s_list_line = aln_list_desc_t'(s_ctx.line);
    s_list_line.head_link = s_word;
  end

  // Done of a response or of a finished invalidate
  always_comb begin
    done_o = '0;
    err_valid_o = 1'b0;
    err_o = '{code: ERR_MEM_READ, src: s_ctx.src, opcode: s_ctx.opcode, addr: s_ctx.handle};
    if (maint_move_fire) begin
      done_o.entry = maint_move_q.entry;
      done_o.await_second = 1'b1;
    end else begin
      done_o.entry = s_entry;
      if (s_failed && s_ctx.kind == CTX_LIST_NEXT) begin
        // The dequeue still held its token, so the list is left as it was. Its element is still
        // there for the next waiting dequeue.
        done_o.complete = 1'b1;
        done_o.status = ST_MEM_ERROR;
        done_o.wake = wake_bit(WAIT_DEQ);
        err_valid_o = 1'b1;
        if (s_denied) begin
          err_o.code = ERR_DENIED;
        end
      end else if (s_failed) begin
        // The decision already wrote its line, and a later decision on the handle may have
        // changed it since, so we only mark the handle faulted and write no line. A write that
        // kept the token still owes its line, which no one has changed since.
        done_o.complete = 1'b1;
        done_o.status   = ST_MEM_ERROR;
        done_o.faulted  = 1'b1;
        if (s_ctx.kind == CTX_WRITE && s_ctx.hold) begin
          done_o.line_write = 1'b1;
          done_o.line = s_ctx.line;
        end
        err_valid_o = 1'b1;
        if (s_denied) begin
          err_o.code = ERR_DENIED;
        end else if (s_q.write) begin
          err_o.code = ERR_MEM_WRITE;
        end
      end else begin
        unique case (s_ctx.kind)
          CTX_WRITE: begin
            done_o.complete = 1'b1;
            done_o.status   = s_ctx.status;
            done_o.result0  = 64'(s_ctx.addr);
            done_o.result1  = 64'(s_ctx.length);
            if (s_ctx.hold) begin
              done_o.line_write = 1'b1;
              done_o.release_token = 1'b1;
              done_o.line = s_ctx.line;
            end
          end
          CTX_READ_RESULT: begin
            done_o.complete = 1'b1;
            done_o.status   = ST_OK;
            done_o.result0  = s_word;
          end
          CTX_LIST_NEXT: begin
            done_o.line_write = 1'b1;
            done_o.release_token = 1'b1;
            done_o.line = aln_line_t'(s_list_line);
            // The list kept an element, so the next waiting dequeue may take it
            done_o.wake = wake_bit(WAIT_ENQ) | wake_bit(WAIT_DEQ);
            if (s_list_take) begin
              done_o.await_second = 1'b1;
            end else begin
              done_o.complete = 1'b1;
              done_o.status   = ST_OK;
              done_o.result0  = 64'(s_ctx.element);
            end
          end
          default: begin
            done_o.await_second = 1'b1;
          end
        endcase
      end
    end
  end

  assign done_valid_o = maint_move_fire || (s_go && !need_maint);

  // Buffer kept for the second phase
  assign buffer_we_o = s_go && !s_failed && (s_ctx.kind inside {CTX_ENQ_BUFFER, CTX_DEQ_SLOT,
      CTX_RECV_BUFFER} || s_list_take);
  assign buffer_entry_o = s_entry;
  assign buffer_o = s_list_take ? s_ctx.element : s_word[GlobalAddrWidth-1:0];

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
          if (s_go && need_maint) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_q      <= '0;
      maint_move_q <= '0;
    end else if (s_go && need_maint) begin
      maint_q <= '{
          op: L2_INVALIDATE,
          addr: s_word[MemAddrWidth-1:0],
          bytes: 32'(s_ctx.length),
          entry: s_entry
      };
      maint_move_q <= s_move;
    end
  end

  // Move output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
    end else if (maint_move_fire || (s_go && need_move)) begin
      move_valid_q <= 1'b1;
    end else if (move_ready_i) begin
      move_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q <= '0;
    end else if (maint_move_fire) begin
      move_q <= maint_move_q;
    end else if (s_go && need_move) begin
      move_q <= s_move;
    end
  end

  assign move_valid_o = move_valid_q;
  assign move_o = move_q;

  // Assertions
  `ALN_ASSERT(RspForOutstanding_A, rsp_accept |-> outstanding_q[aln_ot_idx_t'(mem_rsp_i.tag)])
  `ALN_ASSERT(InjectForOutstanding_A, r_take |-> outstanding_q[inject_entry_q])
  `ALN_ASSERT(InjectWhenFree_A, inject_i |-> !inject_valid_q)
  `ALN_ASSERT(OneAccessPerEntry_A, ctx_we_i |-> !outstanding_q[ctx_entry_i])
  `ALN_ASSERT(SingleBeatRsp_A, rsp_accept |-> mem_rsp_i.last)
  `ALN_ASSERT(MoveLoadWhenFree_A, (maint_move_fire || (s_go && need_move)) |-> !move_valid_q)
  `ALN_ASSERT_STABLE(MoveStable_A, move_valid_o, move_ready_i, move_o)
  `ALN_ASSERT_STABLE(MaintStable_A, maint_valid_o, maint_ready_i, maint_o)
  `ALN_ASSERT(MaintDoneExpected_A, maint_done_i |-> maint_state_q == MAINT_WAIT)
  `ALN_ASSERT_KNOWN(RspValidKnown_A, mem_rsp_valid_i)
  `ALN_COVER(MaintMoveWaits_C, maint_state_q == MAINT_MOVE && move_valid_q)

endmodule
