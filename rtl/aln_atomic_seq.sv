// Atomic sequencer: counters, semaphores, linked stacks and linked-list queues held in a line
//
// Operations run through three stages (word select, low half, high half and decision). Counter
// and semaphore operations finish there with the new line. Pushes and list enqueues release the
// token with the new line and complete when their node writes are acknowledged, while pops keep
// the token until the next pointer has been read, so the line they write back is still current.
module aln_atomic_seq
  import aln_pkg::*;
  import aln_queue_pkg::qm_hits_t;
  import aln_queue_pkg::qm_last_t;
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

  localparam int unsigned LaneLsb = 3;
  localparam int unsigned LaneWidth = (DataBytes / 8 > 1) ? $clog2(DataBytes / 8) : 1;
  localparam int unsigned IssueDepth = 4;
  // Semaphores carry no wait bound of their own, so parking is limited by the budget alone
  localparam logic [7:0] SemWaitBound = 8'hff;

  typedef enum logic [3:0] {
    AT_FETCH_ADD  = 4'd0,
    AT_CAS        = 4'd1,
    AT_SEM_WAIT   = 4'd2,
    AT_SEM_POST   = 4'd3,
    AT_STACK_PUSH = 4'd4,
    AT_STACK_POP  = 4'd5,
    AT_LIST_ENQ   = 4'd6,
    AT_LIST_DEQ   = 4'd7,
    AT_BAD        = 4'd8
  } at_class_e;

  typedef enum logic [1:0] {
    CTX_WRITES   = 2'd0,
    CTX_POP_NEXT = 2'd1,
    CTX_DEQ_NEXT = 2'd2
  } at_ctx_kind_e;

  typedef struct packed {
    at_ctx_kind_e         kind;
    logic [LaneWidth-1:0] lane;
    aln_gaddr_t           node;
    aln_opcode_e          opcode;
    aln_gaddr_t           handle;
    aln_core_id_t         src;
    aln_domain_t          domain;
    aln_line_t            line;
  } at_ctx_t;

  typedef struct packed {
    logic                   write;
    logic                   pair;
    aln_maddr_t             addr0;
    logic [63:0]            data0;
    aln_maddr_t             addr1;
    logic [63:0]            data1;
    logic [MemTagWidth-1:0] tag;
  } at_issue_t;

  typedef struct packed {
    aln_op_t     op;
    logic        line_valid;
    logic        faulted;
    aln_line_t   line;
    at_class_e   op_class;
    logic [2:0]  index;
    logic [63:0] word;
    logic [63:0] addend;
  } stage_a_t;

  typedef struct packed {
    stage_a_t    a;
    logic [31:0] sum_low;
    logic        carry;
    logic        equal;
    logic        first_zero;
    logic        second_zero;
    logic        at_bound;
    logic        node_ok;
    logic        head_ok;
    qm_hits_t    node_hits;
  } stage_b_t;

  // Stage registers carry whole records and synthesis trims the fields a stage does not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic a_valid_q, b_valid_q;
  stage_a_t a_d, a_q;
  stage_b_t b_d, b_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         advance;

  // Decision stage outputs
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
  qm_hits_t                                     t_hits_q;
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
  at_issue_t                                    issue_head;
  logic                                         issue_pop;
  logic                                         second_q;
  logic                                         wdata_owed_q;
  aln_maddr_t                                   issue_addr;
  logic         [                    63:0]      issue_data;
  logic                                         req_fire;
  logic                                         wdata_fire;
  logic                                         last_access;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(IssueDepth+1)-1:0]      issue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                         done_valid_q;
  aln_done_t                                    done_q;
  logic                                         err_valid_q;
  aln_err_t                                     err_q;

  function automatic at_class_e class_of(aln_opcode_e opcode);
    unique case (opcode)
      OP_FETCH_ADD:  return AT_FETCH_ADD;
      OP_CAS:        return AT_CAS;
      OP_SEM_WAIT:   return AT_SEM_WAIT;
      OP_SEM_POST:   return AT_SEM_POST;
      OP_STACK_PUSH: return AT_STACK_PUSH;
      OP_STACK_POP:  return AT_STACK_POP;
      OP_LIST_ENQ:   return AT_LIST_ENQ;
      OP_LIST_DEQ:   return AT_LIST_DEQ;
      default:       return AT_BAD;
    endcase
  endfunction

  function automatic logic [63:0] line_word(aln_line_t line, logic [2:0] index);
    return line[index*64+:64];
  endfunction

  // A node must be an aligned, non-null address on the handle's own tile
  function automatic logic node_valid(logic [63:0] node, aln_gaddr_t handle);
    return node[GlobalAddrWidth-1:0] != '0 && node[2:0] == 3'd0
        && node[63:GlobalAddrWidth] == '0 && home_of(node[GlobalAddrWidth-1:0]) == home_of(handle);
  endfunction

  // Nodes are 8-byte aligned where they are checked, so the last byte needs no adder
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic qm_last_t node_last(logic [63:0] node);
    return {1'b0, node[GlobalAddrWidth-1:3], 3'b111};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pipeline control
  assign advance = !(b_valid_q && !c_fire);
  assign exec_ready_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= exec_valid_i;
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      a_q <= a_d;
      b_q <= b_d;
    end
  end

  // Stage A: word select
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    aln_cmd_t cmd;
    /* verilator lint_on UNUSEDSIGNAL */
    cmd = exec_i.op.cmd;
    a_d = '0;
    a_d.op = exec_i.op;
    a_d.line_valid = exec_i.line_valid;
    a_d.faulted = exec_i.faulted;
    a_d.line = exec_i.line;
    a_d.op_class = class_of(cmd.opcode);
    unique case (a_d.op_class)
      AT_FETCH_ADD: a_d.index = cmd.operand1[2:0];
      AT_CAS:       a_d.index = cmd.operand2[2:0];
      default:      a_d.index = 3'd0;
    endcase
    a_d.word = line_word(exec_i.line, a_d.index);
    unique case (a_d.op_class)
      AT_FETCH_ADD: a_d.addend = cmd.operand0;
      AT_SEM_WAIT:  a_d.addend = '1;
      AT_SEM_POST:  a_d.addend = 64'd1;
      default:      a_d.addend = '0;
    endcase
  end

  // Stage B: low half and comparisons
  always_comb begin
    logic [63:0] first;
    logic [63:0] second;
    first = line_word(a_q.line, 3'd0);
    second = line_word(a_q.line, 3'd1);
    b_d = '0;
    b_d.a = a_q;
    {b_d.carry, b_d.sum_low} = {1'b0, a_q.word[31:0]} + {1'b0, a_q.addend[31:0]};
    b_d.equal = a_q.word == a_q.op.cmd.operand0;
    b_d.first_zero = first == '0;
    b_d.second_zero = second == '0;
    b_d.at_bound = first == second;
    b_d.node_ok = node_valid(a_q.op.cmd.operand0, a_q.op.cmd.handle);
    b_d.node_hits = window_hits(
      cfg_i.window[a_q.op.cmd.domain],
      a_q.op.cmd.operand0[GlobalAddrWidth-1:0],
      node_last(
        a_q.op.cmd.operand0
      ),
      rights_needed(
        a_q.op.cmd.opcode)
    );
    b_d.head_ok = node_valid(first, a_q.op.cmd.handle);
  end

  // Stage C: high half and decision
  always_comb begin
    logic [63:0] sum;
    logic [63:0] first;
    // Only the local part of the tail pointer is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [63:0] second;
    /* verilator lint_on UNUSEDSIGNAL */
    aln_line_t line;
    /* verilator lint_off UNUSEDSIGNAL */
    aln_cmd_t cmd;
    /* verilator lint_on UNUSEDSIGNAL */
    logic change;
    logic engine;

    cmd = b_q.a.op.cmd;
    engine = cmd.src.core == CoreIdxWidth'(EngineSlot);
    sum = {b_q.a.word[63:32] + b_q.a.addend[63:32] + 32'(b_q.carry), b_q.sum_low};
    first = line_word(b_q.a.line, 3'd0);
    second = line_word(b_q.a.line, 3'd1);
    line = b_q.a.line;
    change = 1'b0;

    c_done = '0;
    c_done.entry = b_q.a.op.entry;
    c_issue = 1'b0;
    c_access = '0;
    c_access.tag = MemTagWidth'(b_q.a.op.entry);
    c_accesses = 2'd0;
    c_err_valid = 1'b0;
    c_err = '{code: ERR_BAD_DESC, src: cmd.src, opcode: cmd.opcode, addr: cmd.handle};

    c_ctx = '0;
    c_ctx.opcode = cmd.opcode;
    c_ctx.handle = cmd.handle;
    c_ctx.src = cmd.src;
    c_ctx.domain = cmd.domain;

    if (b_q.a.faulted) begin
      c_done.complete = 1'b1;
      c_done.status   = ST_MEM_ERROR;
    end else if (b_q.a.op_class == AT_BAD) begin
      c_done.complete = 1'b1;
      c_done.status = ST_BAD_OP;
      c_err_valid = 1'b1;
      c_err.code = ERR_BAD_OP;
    end else if (!b_q.a.line_valid) begin
      c_done.complete = 1'b1;
      c_done.status = ST_BAD_DESC;
      c_err_valid = 1'b1;
    end else begin
      unique case (b_q.a.op_class)
        AT_FETCH_ADD: begin
          change = 1'b1;
          line[b_q.a.index*64+:64] = sum;
          c_done.complete = 1'b1;
          c_done.status = ST_OK;
          c_done.result0 = b_q.a.word;
        end

        AT_CAS: begin
          c_done.complete = 1'b1;
          c_done.result0  = b_q.a.word;
          if (b_q.equal) begin
            change = 1'b1;
            line[b_q.a.index*64+:64] = cmd.operand1;
            c_done.status = ST_OK;
          end else begin
            c_done.status = ST_CAS_FAIL;
          end
        end

        AT_SEM_WAIT: begin
          if (b_q.first_zero) begin
            c_done.park = 1'b1;
            c_done.wait_list = WAIT_SEM;
            c_done.status = ST_EMPTY;
            c_done.result1 = 64'(SemWaitBound);
          end else begin
            change = 1'b1;
            line[63:0] = sum;
            c_done.complete = 1'b1;
            c_done.status = ST_OK;
            c_done.result0 = sum;
          end
        end

        AT_SEM_POST: begin
          c_done.complete = 1'b1;
          if (b_q.at_bound) begin
            c_done.status  = ST_FULL;
            c_done.result0 = first;
          end else begin
            change = 1'b1;
            line[63:0] = sum;
            c_done.status = ST_OK;
            c_done.result0 = sum;
            c_done.wake = 5'd1 << WAIT_SEM;
          end
        end

        AT_STACK_PUSH: begin
          if (!b_q.node_ok) begin
            c_done.complete = 1'b1;
            c_done.status = ST_BAD_DESC;
            c_err_valid = 1'b1;
          end else if (!engine && b_q.node_hits == '0) begin
            c_done.complete = 1'b1;
            c_done.status = ST_DENIED;
            c_err_valid = 1'b1;
            c_err.code = ERR_DENIED;
          end else begin
            change = 1'b1;
            line[63:0] = cmd.operand0;
            c_issue = 1'b1;
            c_accesses = 2'd1;
            c_access.write = 1'b1;
            c_access.addr0 = cmd.operand0[MemAddrWidth-1:0];
            c_access.data0 = first;
            c_ctx.kind = CTX_WRITES;
          end
        end

        AT_LIST_ENQ: begin
          if (!b_q.node_ok) begin
            c_done.complete = 1'b1;
            c_done.status = ST_BAD_DESC;
            c_err_valid = 1'b1;
          end else if (!engine && b_q.node_hits == '0) begin
            c_done.complete = 1'b1;
            c_done.status = ST_DENIED;
            c_err_valid = 1'b1;
            c_err.code = ERR_DENIED;
          end else begin
            change = 1'b1;
            line[127:64] = cmd.operand0;
            if (b_q.second_zero) begin
              line[63:0] = cmd.operand0;
            end
            c_issue = 1'b1;
            c_accesses = b_q.second_zero ? 2'd1 : 2'd2;
            c_access.write = 1'b1;
            c_access.pair = !b_q.second_zero;
            c_access.addr0 = cmd.operand0[MemAddrWidth-1:0];
            c_access.data0 = '0;
            c_access.addr1 = second[MemAddrWidth-1:0];
            c_access.data1 = cmd.operand0;
            c_ctx.kind = CTX_WRITES;
          end
        end

        AT_STACK_POP, AT_LIST_DEQ: begin
          if (b_q.first_zero) begin
            c_done.complete = 1'b1;
            c_done.status   = ST_EMPTY;
          end else if (!b_q.head_ok) begin
            c_done.complete = 1'b1;
            c_done.status = ST_BAD_DESC;
            c_err_valid = 1'b1;
          end else begin
            // The token stays with the operation until the next pointer is back
            c_issue = 1'b1;
            c_accesses = 2'd1;
            c_access.addr0 = first[MemAddrWidth-1:0];
            c_ctx.kind = (b_q.a.op_class == AT_STACK_POP) ? CTX_POP_NEXT : CTX_DEQ_NEXT;
          end
        end

        default: begin
          c_done.complete = 1'b1;
          c_done.status   = ST_BAD_OP;
        end
      endcase
    end

    if (change) begin
      c_done.line_write = 1'b1;
      c_done.release_token = 1'b1;
      c_done.line = line;
    end

    c_ctx.lane = c_access.addr0[LaneLsb+:LaneWidth];
    c_ctx.node = (b_q.a.op_class == AT_STACK_POP || b_q.a.op_class == AT_LIST_DEQ)
        ? first[GlobalAddrWidth-1:0] : cmd.operand0[GlobalAddrWidth-1:0];
    c_ctx.line = line;
  end

  // Responses take the done port first
  assign c_fire = b_valid_q && !t_valid_q && !(c_issue && issue_full);

  // Memory issue queue
  aln_fifo #(
      .Width($bits(at_issue_t)),
      .Depth(IssueDepth)
  ) u_issue_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (c_fire && c_issue),
      .data_i (c_access),
      .full_o (issue_full),
      .pop_i  (issue_pop),
      .data_o (issue_head),
      .empty_o(issue_empty),
      .count_o(issue_count)
  );

  assign issue_addr = second_q ? issue_head.addr1 : issue_head.addr0;
  assign issue_data = second_q ? issue_head.data1 : issue_head.data0;
  assign last_access = !issue_head.pair || second_q;

  assign mem_req_valid_o = !issue_empty && !wdata_owed_q;
  assign mem_req_o = '{
          write: issue_head.write,
          addr: issue_addr,
          bytes: MemLenWidth'(8),
          tag: issue_head.tag
      };
  assign mem_wdata_valid_o = wdata_owed_q;
  assign mem_wdata_o = '{
          data: {(DataWidth / 64) {issue_data}},
          strb: DataBytes'(8'hff) << {issue_addr[LaneLsb+:LaneWidth], 3'b000},
          last: 1'b1
      };
  assign req_fire = mem_req_valid_o && mem_req_ready_i;
  assign wdata_fire = mem_wdata_valid_o && mem_wdata_ready_i;
  assign issue_pop = ((req_fire && !issue_head.write) || wdata_fire) && last_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_owed_q <= 1'b0;
      second_q <= 1'b0;
    end else begin
      if (req_fire && issue_head.write) begin
        wdata_owed_q <= 1'b1;
      end else if (wdata_fire) begin
        wdata_owed_q <= 1'b0;
      end
      if (issue_pop) begin
        second_q <= 1'b0;
      end else if (wdata_fire) begin
        second_q <= 1'b1;
      end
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
      .waddr_i(b_q.a.op.entry),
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

  // Next pointer check. The word is compared with the windows in the response register, and
  // the hits are used a cycle later together with the rest of the response.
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
      t_hits_q <= window_hits(
          cfg_i.window[ctx.domain],
          word[GlobalAddrWidth-1:0],
          node_last(
              word
          ),
          rights_needed(
              ctx.opcode)
      );
    end
  end

  // A next pointer of 0 ends the list. Any other must be a node the domain may reach, or the
  // pop fails with the structure unchanged.
  assign t_next_bad = t_word != '0 && (!t_next_ok || (t_ctx.src.core != CoreIdxWidth'(EngineSlot)
      && t_hits_q == '0));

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
        remaining_q[b_q.a.op.entry] <= c_accesses;
        failed_q[b_q.a.op.entry] <= 1'b0;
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
        if (r_failed) begin
          // The new line was already handed on, so the handle is left faulted
          r_done.status = ST_MEM_ERROR;
          r_done.line_write = 1'b1;
          r_done.faulted = 1'b1;
          r_done.line = t_ctx.line;
          r_err_valid = 1'b1;
        end else begin
          r_done.status = ST_OK;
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
  `ALN_ASSERT(OneSequencePerEntry_A, c_fire && c_issue |-> remaining_q[b_q.a.op.entry] == '0)
  `ALN_ASSERT(SingleBeatRsp_A, rsp_accept |-> mem_rsp_i.last)
  `ALN_ASSERT(LineWithRelease_A,
              done_valid_o && done_o.line_write && !done_o.faulted |-> done_o.release_token)
  `ALN_ASSERT_STABLE(MemReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_STABLE(MemWdataStable_A, mem_wdata_valid_o, mem_wdata_ready_i, mem_wdata_o)
  `ALN_ASSERT(ExecStableWhileStalled_A, exec_valid_i && !exec_ready_o |=> exec_valid_i)
  `ALN_ASSERT_KNOWN(ExecValidKnown_A, exec_valid_i)
  `ALN_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)
  `ALN_ASSERT_KNOWN(MemValidKnown_A, {mem_req_valid_o, mem_wdata_valid_o, mem_rsp_valid_i})
  `ALN_COVER(PairedWrites_C, req_fire && issue_head.pair)

endmodule
