// Atomic sequencer: counters, semaphores, linked stacks and linked-list queues held in a line
//
// Operations run through three decision stages (word select, low half, high half and decision).
// Counter and semaphore operations finish there with the new line. Pushes, list enqueues and pops
// keep the token until every node access is answered and then write their line from the record,
// so no later atomic of the handle is decided behind an open node write. Here we issue the node
// accesses and finish operations from their responses.
module aln_atomic_seq
  import aln_pkg::*;
  import aln_atomic_pkg::*;
  import aln_queue_pkg::qm_hits_t;
  import aln_queue_pkg::window_hits;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the domain windows are used
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      exec_valid_i,
    input  aln_exec_t exec_i,
    output logic      exec_ready_o,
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
    output logic           err_valid_o,
    output aln_err_t       err_o
);

  `include "aln_assert.svh"

  localparam int unsigned IssueDepth = 4;

  // Decision stage outputs
  logic                                         c_valid;
  aln_ot_idx_t                                  c_entry;
  aln_done_t                                    c_done;
  logic                                         c_issue;
  at_issue_t                                    c_access;
  logic         [                     1:0]      c_accesses;
  at_ctx_t                                      c_ctx;
  logic                                         c_err_valid;
  aln_err_t                                     c_err;
  logic                                         c_fire;

  // Response side
  logic         [           OtEntries-1:0][1:0] remaining_q;
  logic         [           OtEntries-1:0]      failed_q;
  logic                                         rsp_accept;
  logic                                         ram_re;
  aln_ot_idx_t                                  ram_raddr;
  at_ctx_t                                      ctx;
  logic                                         r_valid_q;
  logic                                         t_valid_q;
  // The lane and the line's upper words of the record are not needed after the word is picked
  /* verilator lint_off UNUSEDSIGNAL */
  at_ctx_t                                      t_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [                    63:0]      t_word;
  logic                                         t_next_ok;
  qm_hits_t                                     t_hits;
  aln_window_t  [    WindowsPerDomain-1:0]      t_windows_q;
  logic                                         t_next_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  aln_mem_rsp_t                                 r_rsp_q;
  aln_mem_rsp_t                                 t_rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_ot_idx_t                                  r_entry;
  logic         [                    63:0]      word;
  logic                                         r_last;
  logic                                         r_failed;
  logic                                         r_done_valid;
  aln_done_t                                    r_done;
  logic                                         r_err_valid;
  aln_err_t                                     r_err;

  // Memory issue
  logic                                         issue_full;
  logic                                         issue_empty;
  // Only the head's first access is read, the second moves into its place
  /* verilator lint_off UNUSEDSIGNAL */
  at_issue_t                                    issue_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         issue_pop;
  logic                                         issue_push;
  logic                                         pair_step;
  at_issue_t    [          IssueDepth-1:0]      queue_q;
  logic         [$clog2(IssueDepth+1)-1:0]      queue_count_q;
  logic                                         wdata_owed_q;
  logic                                         req_fire;
  logic                                         wdata_fire;
  logic                                         last_access;

  logic                                         done_valid_q;
  aln_done_t                                    done_q;
  logic                                         err_valid_q;
  aln_err_t                                     err_q;

  // Decision stages
  aln_atomic_decide u_decide (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .exec_valid_i   (exec_valid_i),
      .exec_i         (exec_i),
      .exec_ready_o   (exec_ready_o),
      .dec_valid_o    (c_valid),
      .dec_fire_i     (c_fire),
      .dec_entry_o    (c_entry),
      .dec_done_o     (c_done),
      .dec_issue_o    (c_issue),
      .dec_access_o   (c_access),
      .dec_accesses_o (c_accesses),
      .dec_ctx_o      (c_ctx),
      .dec_err_valid_o(c_err_valid),
      .dec_err_o      (c_err)
  );

  // Responses take the done port first
  assign c_fire = c_valid && !t_valid_q && !(c_issue && issue_full);

  // Memory issue queue. Entries shift towards a fixed head, and once the first write of a pair has
  // sent its data the second takes its place in the head. The request then leaves straight from
  // flops, because the memory port decides its ready from the request and leaves it little time.
  assign issue_push = c_fire && c_issue;
  assign issue_full = (32'(queue_count_q) == IssueDepth);
  assign issue_empty = (queue_count_q == '0);
  assign issue_head = queue_q[0];
  assign last_access = !issue_head.pair;
  assign pair_step = wdata_fire && !last_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
    end else if (issue_push && !issue_pop) begin
      queue_count_q <= queue_count_q + 1'b1;
    end else if (issue_pop && !issue_push) begin
      queue_count_q <= queue_count_q - 1'b1;
    end
  end

  // Entries are not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < IssueDepth; i++) begin
      if (issue_push && 32'(queue_count_q) - 32'(issue_pop) == i) begin
        queue_q[i] <= c_access;
      end else if (issue_pop && i + 1 < IssueDepth) begin
        queue_q[i] <= queue_q[i+1];
      end
    end
    if (pair_step) begin
      queue_q[0].pair  <= 1'b0;
      queue_q[0].addr0 <= queue_q[0].addr1;
      queue_q[0].data0 <= queue_q[0].data1;
    end
  end

  assign mem_req_valid_o = !issue_empty && !wdata_owed_q;
  assign mem_req_o = '{
          write: issue_head.write,
          addr: issue_head.addr0,
          bytes: MemLenWidth'(8),
          tag: issue_head.tag
      };
  assign mem_wdata_valid_o = wdata_owed_q;
  assign mem_wdata_o = '{
          data: {(DataWidth / 64) {issue_head.data0}},
          strb: DataBytes'(8'hff) << {issue_head.addr0[LaneLsb+:LaneWidth], 3'b000},
          last: 1'b1
      };
  assign req_fire = mem_req_valid_o && mem_req_ready_i;
  assign wdata_fire = mem_wdata_valid_o && mem_wdata_ready_i;
  assign issue_pop = ((req_fire && !issue_head.write) || wdata_fire) && last_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_owed_q <= 1'b0;
    end else if (req_fire && issue_head.write) begin
      wdata_owed_q <= 1'b1;
    end else if (wdata_fire) begin
      wdata_owed_q <= 1'b0;
    end
  end

  // Entry records
  assign rsp_accept = mem_rsp_valid_i && mem_rsp_ready_o;
  assign ram_re = rsp_accept;
  assign ram_raddr = aln_ot_idx_t'(mem_rsp_i.tag);

  aln_ram_1r1w #(
      .Width($bits(at_ctx_t)),
      .Depth(OtEntries)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .we_i   (c_fire && c_issue),
      .waddr_i(c_entry),
      .wdata_i(c_ctx),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ctx)
  );

  // The response stage finishes in one cycle, so a response is taken every cycle
  assign mem_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= rsp_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_accept) begin
      r_rsp_q <= mem_rsp_i;
    end
  end

  // Next pointer check. The domain's windows are registered beside the word and compared with it
  // in the next cycle, because the configuration port arrives too late for the select and the
  // compare in one cycle.
  assign word = r_rsp_q.data[ctx.lane*64+:64];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
    end else begin
      t_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      t_rsp_q <= r_rsp_q;
      t_ctx <= ctx;
      t_word <= word;
      t_next_ok <= node_valid(word, ctx.handle);
      t_windows_q <= cfg_i.window[ctx.domain];
    end
  end

  assign t_hits = window_hits(
      t_windows_q, t_word[GlobalAddrWidth-1:0], node_last(t_word), rights_needed(t_ctx.opcode)
  );

  // A next pointer of 0 ends the list. Any other must be a node the domain may reach, or the
  // pop fails with the structure unchanged.
  assign t_next_bad = t_word != '0 && (!t_next_ok || (t_ctx.src.core != CoreIdxWidth'(EngineSlot)
      && t_hits == '0));

  assign r_entry = aln_ot_idx_t'(t_rsp_q.tag);
  assign r_last = remaining_q[r_entry] == 2'd1;
  assign r_failed = failed_q[r_entry] || t_rsp_q.error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      failed_q <= '0;
    end else begin
      if (t_valid_q) begin
        remaining_q[r_entry] <= remaining_q[r_entry] - 2'd1;
        failed_q[r_entry] <= r_failed && !r_last;
      end
      if (c_fire && c_issue) begin
        remaining_q[c_entry] <= c_accesses;
        failed_q[c_entry] <= 1'b0;
      end
    end
  end

  always_comb begin
    aln_line_t line;
    line = t_ctx.line;
    r_done = '0;
    r_done.entry = r_entry;
    r_done.result0 = 64'(t_ctx.node);
    r_err_valid = 1'b0;
    r_err = '{code: ERR_MEM_WRITE, src: t_ctx.src, opcode: t_ctx.opcode, addr: t_ctx.handle};
    r_done_valid = t_valid_q && r_last;

    unique case (t_ctx.kind)
      CTX_WRITES: begin
        r_done.complete = 1'b1;
        r_done.line_write = 1'b1;
        r_done.line = t_ctx.line;
        if (r_failed) begin
          // The decided line goes out with the fault, as a failing queue write that kept its
          // token does. Every later operation of the handle then completes MEM_ERROR on it.
          r_done.status  = ST_MEM_ERROR;
          r_done.faulted = 1'b1;
          r_done.result0 = '0;
          r_err_valid    = 1'b1;
        end else begin
          r_done.status = ST_OK;
          r_done.release_token = 1'b1;
        end
      end
      default: begin
        r_done.complete = 1'b1;
        if (t_rsp_q.error) begin
          r_done.status = ST_MEM_ERROR;
          r_err_valid = 1'b1;
          r_err.code = ERR_MEM_READ;
        end else if (t_next_bad) begin
          r_done.status = ST_MEM_ERROR;
          r_err_valid = 1'b1;
          r_err.code = ERR_DENIED;
        end else begin
          line[63:0] = t_word;
          if (t_ctx.kind == CTX_DEQ_NEXT && t_word == '0) begin
            line[127:64] = '0;
          end
          r_done.status = ST_OK;
          r_done.line_write = 1'b1;
          r_done.release_token = 1'b1;
          r_done.line = line;
        end
      end
    endcase
  end

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      err_valid_q  <= 1'b0;
    end else begin
      done_valid_q <= r_done_valid || (c_fire && (c_done.complete || c_done.park
          || c_done.release_token));
      err_valid_q <= r_done_valid ? r_err_valid : c_fire && c_err_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    done_q <= r_done_valid ? r_done : c_done;
    err_q  <= r_done_valid ? r_err : c_err;
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Assertions
  `ALN_ASSERT(NoDoneCollision_A, !(r_done_valid && c_fire))
  `ALN_ASSERT(RspForOutstanding_A, rsp_accept |-> remaining_q[aln_ot_idx_t'(mem_rsp_i.tag)] != '0)
  `ALN_ASSERT(OneSequencePerEntry_A, c_fire && c_issue |-> remaining_q[c_entry] == '0)
  `ALN_ASSERT(SingleBeatRsp_A, rsp_accept |-> mem_rsp_i.last)
  `ALN_ASSERT(LineWithRelease_A,
              done_valid_o && done_o.line_write && !done_o.faulted |-> done_o.release_token)
  `ALN_ASSERT_STABLE(MemReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_STABLE(MemWdataStable_A, mem_wdata_valid_o, mem_wdata_ready_i, mem_wdata_o)
  `ALN_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)
  `ALN_ASSERT_KNOWN(MemValidKnown_A, {mem_req_valid_o, mem_wdata_valid_o, mem_rsp_valid_i})
  `ALN_ASSERT(
      TokenKeptWhileAccessOut_A,
      done_valid_o && (done_o.complete || done_o.release_token) |-> !(|remaining_q[done_o.entry]))
  `ALN_ASSERT(FailedWriteFaults_A,
              r_done_valid && t_ctx.kind == CTX_WRITES && r_failed |-> r_done.faulted)
  `ALN_ASSERT(IssueQueueRoom_A, issue_push |-> !issue_full)
  `ALN_ASSERT(IssueQueuePop_A, issue_pop |-> !issue_empty)
  `ALN_COVER(PairedWrites_C, req_fire && issue_head.pair)
  `ALN_COVER(FailedNodeWrite_C, r_done_valid && t_ctx.kind == CTX_WRITES && r_failed)

endmodule
