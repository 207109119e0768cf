// Near-cache maintenance: ranges of lines to L2 commands
//
// Three requesters (range opcodes from dispatch, the graph unit and the queue manager) each own
// one range at a time. We walk every active range one line per cycle onto the L2 port, sharing it
// round-robin, and remember which requester issued each command. The L2 acknowledges in order, so
// a FIFO of requester numbers attributes every acknowledgement, and a range is done once all of its
// lines are issued and acknowledged.
module aln_cache_maint
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Range opcodes from dispatch
    input  logic      exec_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_exec_t exec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      exec_ready_o,
    output logic      done_valid_o,
    output aln_done_t done_o,

    // Graph unit
    input  logic           graph_valid_i,
    input  aln_maint_req_t graph_i,
    output logic           graph_ready_o,
    output logic           graph_done_o,

    // Queue manager
    input  logic           queue_valid_i,
    input  aln_maint_req_t queue_i,
    output logic           queue_ready_o,
    output logic           queue_done_o,

    // L2 port
    output logic        l2_req_valid_o,
    output aln_l2_req_t l2_req_o,
    input  logic        l2_req_ready_i,
    input  logic        l2_ack_valid_i
);

  `include "aln_assert.svh"

  localparam int unsigned Sources = 3;
  localparam int unsigned SourceWidth = $clog2(Sources);
  localparam int unsigned SrcExec = 0;
  localparam int unsigned SrcGraph = 1;
  localparam int unsigned SrcQueue = 2;
  localparam int unsigned MaxOutstanding = 32;
  localparam int unsigned LineWidth = MemAddrWidth - LineOffsetWidth;
  localparam int unsigned OutstandingWidth = $clog2(MaxOutstanding + 1);

  typedef logic [LineWidth-1:0] line_t;

  typedef enum logic [1:0] {
    RANGE_IDLE,
    RANGE_PREP,
    RANGE_WALK,
    RANGE_DRAIN
  } range_state_e;

  // Per-requester range state
  range_state_e [Sources-1:0] state_q, state_d;
  aln_l2_op_e [Sources-1:0] op_q, op_d;
  line_t [Sources-1:0] next_line_q, next_line_d;
  line_t [Sources-1:0] last_line_q, last_line_d;
  logic [Sources-1:0][MemAddrWidth-1:0] end_addr_q, end_addr_d;
  logic [Sources-1:0][OutstandingWidth-1:0] outstanding_q, outstanding_d;
  logic [Sources-1:0][31:0] issued_q, issued_d;
  logic [Sources-1:0] empty_q, empty_d;

  // Dispatch bookkeeping for the range opcodes
  aln_ot_idx_t exec_entry_q, exec_entry_d;
  logic exec_bad_q, exec_bad_d;

  logic [Sources-1:0] accept;
  aln_maint_req_t [Sources-1:0] request;
  logic [Sources-1:0] issue_req;
  logic [Sources-1:0] issue_grant;
  logic [Sources-1:0] finished;
  logic issue;
  logic [SourceWidth-1:0] issue_source;

  logic ack_source_empty;
  logic ack_source_full;
  logic [SourceWidth-1:0] ack_source;
  logic [$clog2(MaxOutstanding+1)-1:0] ack_count;

  // Range opcode decode
  aln_maint_req_t exec_request;
  logic exec_bad;

  always_comb begin
    exec_request = '0;
    exec_request.op = (exec_i.op.cmd.opcode == OP_RANGE_INVALIDATE) ? L2_INVALIDATE : L2_WRITEBACK;
    exec_request.addr = exec_i.op.cmd.handle[MemAddrWidth-1:0];
    exec_request.bytes = exec_i.op.cmd.operand0[31:0];
    exec_request.entry = exec_i.op.entry;
    exec_bad = (exec_i.op.cmd.operand0[63:32] != '0)
        || (exec_i.op.cmd.opcode != OP_RANGE_WRITEBACK
            && exec_i.op.cmd.opcode != OP_RANGE_INVALIDATE);
  end

  assign request[SrcExec] = exec_request;
  assign request[SrcGraph] = graph_i;
  assign request[SrcQueue] = queue_i;

  assign exec_ready_o = (state_q[SrcExec] == RANGE_IDLE);
  assign graph_ready_o = (state_q[SrcGraph] == RANGE_IDLE);
  assign queue_ready_o = (state_q[SrcQueue] == RANGE_IDLE);

  assign accept[SrcExec] = exec_valid_i && exec_ready_o;
  assign accept[SrcGraph] = graph_valid_i && graph_ready_o;
  assign accept[SrcQueue] = queue_valid_i && queue_ready_o;

  // Line issue arbitration
  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      issue_req[s] = (state_q[s] == RANGE_WALK) && !ack_source_full;
    end
  end

  aln_rr_arb #(
      .Width(Sources)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (issue_req),
      .grant_o  (issue_grant),
      .advance_i(issue)
  );

  aln_onehot_index #(
      .Width(Sources)
  ) u_issue_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(issue_grant),
      .index_o (issue_source)
  );

  // Output register keeps the L2 request stable while it waits
  logic        l2_valid_q;
  aln_l2_req_t l2_req_q;

  assign issue = (|issue_grant) && (!l2_valid_q || l2_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q <= 1'b0;
      l2_req_q   <= '0;
    end else if (issue) begin
      l2_valid_q <= 1'b1;
      l2_req_q.op <= op_q[issue_source];
      l2_req_q.line <= next_line_q[issue_source];
    end else if (l2_req_ready_i) begin
      l2_valid_q <= 1'b0;
    end
  end

  assign l2_req_valid_o = l2_valid_q;
  assign l2_req_o = l2_req_q;

  // Requester of every command in flight
  aln_fifo #(
      .Width(SourceWidth),
      .Depth(MaxOutstanding)
  ) u_ack_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue),
      .data_i (issue_source),
      .full_o (ack_source_full),
      .pop_i  (l2_ack_valid_i),
      .data_o (ack_source),
      .empty_o(ack_source_empty),
      .count_o(ack_count)
  );

  // Range walk
  always_comb begin
    state_d = state_q;
    op_d = op_q;
    next_line_d = next_line_q;
    last_line_d = last_line_q;
    end_addr_d = end_addr_q;
    outstanding_d = outstanding_q;
    issued_d = issued_q;
    empty_d = empty_q;
    finished = '0;

    for (int s = 0; s < Sources; s++) begin
      if (issue && issue_source == SourceWidth'(s)) begin
        outstanding_d[s] = outstanding_d[s] + 1'b1;
        issued_d[s] = issued_q[s] + 1'b1;
      end
      if (l2_ack_valid_i && !ack_source_empty && ack_source == SourceWidth'(s)) begin
        outstanding_d[s] = outstanding_d[s] - 1'b1;
      end

      unique case (state_q[s])
        RANGE_IDLE: begin
          if (accept[s]) begin
            state_d[s] = RANGE_PREP;
            op_d[s] = request[s].op;
            next_line_d[s] = request[s].addr[MemAddrWidth-1:LineOffsetWidth];
            end_addr_d[s] = request[s].addr + MemAddrWidth'(request[s].bytes) - 1'b1;
            empty_d[s] = (request[s].bytes == '0) || (s == SrcExec && exec_bad);
            issued_d[s] = '0;
          end
        end

        // The end address is registered a cycle before the walk, because the 36-bit add does
        // not fit in the same stage as the compare.
        RANGE_PREP: begin
          last_line_d[s] = end_addr_q[s][MemAddrWidth-1:LineOffsetWidth];
          state_d[s] = empty_q[s] ? RANGE_DRAIN : RANGE_WALK;
        end

        RANGE_WALK: begin
          if (issue && issue_source == SourceWidth'(s)) begin
            next_line_d[s] = next_line_q[s] + 1'b1;
            if (next_line_q[s] == last_line_q[s]) begin
              state_d[s] = RANGE_DRAIN;
            end
          end
        end

        RANGE_DRAIN: begin
          if (outstanding_q[s] == '0) begin
            state_d[s]  = RANGE_IDLE;
            finished[s] = 1'b1;
          end
        end

        default: state_d[s] = RANGE_IDLE;
      endcase
    end
  end

  // Range opcode bookkeeping
  always_comb begin
    exec_entry_d = exec_entry_q;
    exec_bad_d   = exec_bad_q;
    if (accept[SrcExec]) begin
      exec_entry_d = exec_i.op.entry;
      exec_bad_d   = exec_bad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Sources{RANGE_IDLE}};
      op_q <= {Sources{L2_WRITEBACK}};
      next_line_q <= '0;
      last_line_q <= '0;
      end_addr_q <= '0;
      outstanding_q <= '0;
      issued_q <= '0;
      empty_q <= '0;
      exec_entry_q <= '0;
      exec_bad_q <= 1'b0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      next_line_q <= next_line_d;
      last_line_q <= last_line_d;
      end_addr_q <= end_addr_d;
      outstanding_q <= outstanding_d;
      issued_q <= issued_d;
      empty_q <= empty_d;
      exec_entry_q <= exec_entry_d;
      exec_bad_q <= exec_bad_d;
    end
  end

  // A bad range opcode walks no line, so it still completes through the drain state.
  always_comb begin
    done_o = '0;
    done_o.entry = exec_entry_q;
    done_o.release_token = 1'b1;
    done_o.complete = 1'b1;
    done_o.status = exec_bad_q ? ST_BAD_DESC : ST_OK;
    done_o.result0 = 64'(issued_q[SrcExec]);
  end

  assign done_valid_o = finished[SrcExec];
  assign graph_done_o = finished[SrcGraph];
  assign queue_done_o = finished[SrcQueue];

  // Assertions
  `ALN_ASSERT(AckHasCommand, l2_ack_valid_i |-> !ack_source_empty)
  `ALN_ASSERT_STABLE(L2ReqStable, l2_req_valid_o, l2_req_ready_i, l2_req_o)
  `ALN_ASSERT(OutstandingBound, ack_count <= ($bits(ack_count))'(MaxOutstanding))
  `ALN_ASSERT(ExecRangeOnly, exec_valid_i |-> unit_of(exec_i.op.cmd.opcode) == UNIT_MAINT)

endmodule
