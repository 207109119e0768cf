// Atomic sequencer, decision half: word select, low half and comparisons, then the high half
//
// Three stages take an operation from its line to a decision: the new line, a completion or park,
// and the node accesses it needs with the record that its responses will use. An operation that
// issues accesses keeps the token, and its line waits in the record. The last stage holds until
// the response half takes the decision.
module aln_atomic_decide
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

    output logic              dec_valid_o,
    input  logic              dec_fire_i,
    output aln_ot_idx_t       dec_entry_o,
    output aln_done_t         dec_done_o,
    output logic              dec_issue_o,
    output at_issue_t         dec_access_o,
    output logic        [1:0] dec_accesses_o,
    output at_ctx_t           dec_ctx_o,
    output logic              dec_err_valid_o,
    output aln_err_t          dec_err_o
);

  `include "aln_assert.svh"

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

  typedef struct packed {
    aln_op_t                            op;
    logic                               line_valid;
    logic                               faulted;
    aln_line_t                          line;
    at_class_e                          op_class;
    logic [2:0]                         index;
    logic [63:0]                        word;
    logic [63:0]                        addend;
    aln_window_t [WindowsPerDomain-1:0] windows;
  } stage_a_t;

  typedef struct packed {
    stage_a_t    a;
    logic [31:0] sum_low;
    logic        carry;
    logic        equal;
    logic        first_zero;
    logic        first_one;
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
  logic            advance;

  // Decision
  aln_done_t       c_done;
  logic            c_issue;
  at_issue_t       c_access;
  logic      [1:0] c_accesses;
  at_ctx_t         c_ctx;
  logic            c_err_valid;
  aln_err_t        c_err;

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

  // Pipeline control
  assign advance = !(b_valid_q && !dec_fire_i);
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
    // The domain's windows are registered here, a stage ahead of their compare, because the
    // configuration port arrives too late for the select and the compare in one cycle.
    a_d.windows = cfg_i.window[cmd.domain];
  end

  // Stage B: low half and comparisons
  // The low half is a carry-select of two 16-bit sums, because a plain 32-bit ripple from the
  // stage register missed the clock by the layout estimate.
  always_comb begin
    logic [63:0] first;
    logic [63:0] second;
    logic [16:0] quarter_low;
    logic [16:0] quarter_up;
    logic [16:0] quarter_up_carry;
    first = line_word(a_q.line, 3'd0);
    second = line_word(a_q.line, 3'd1);
    quarter_low = {1'b0, a_q.word[15:0]} + {1'b0, a_q.addend[15:0]};
    quarter_up = {1'b0, a_q.word[31:16]} + {1'b0, a_q.addend[31:16]};
    quarter_up_carry = {1'b0, a_q.word[31:16]} + {1'b0, a_q.addend[31:16]} + 17'd1;
    b_d = '0;
    b_d.a = a_q;
    b_d.sum_low[15:0] = quarter_low[15:0];
    {b_d.carry, b_d.sum_low[31:16]} = quarter_low[16] ? quarter_up_carry : quarter_up;
    b_d.equal = a_q.word == a_q.op.cmd.operand0;
    b_d.first_zero = first == '0;
    b_d.first_one = first == 64'd1;
    b_d.second_zero = second == '0;
    b_d.at_bound = first == second;
    b_d.node_ok = node_valid(a_q.op.cmd.operand0, a_q.op.cmd.handle);
    b_d.node_hits = window_hits(
      a_q.windows,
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
    logic [4:0] sem_wake;

    cmd = b_q.a.op.cmd;
    engine = cmd.src.core == CoreIdxWidth'(EngineSlot);
    sum = {b_q.a.word[63:32] + b_q.a.addend[63:32] + 32'(b_q.carry), b_q.sum_low};
    first = line_word(b_q.a.line, 3'd0);
    second = line_word(b_q.a.line, 3'd1);
    line = b_q.a.line;
    change = 1'b0;

    // A SEM_WAIT that takes no count leaves the next waiter's need as it found it
    sem_wake = (b_q.a.op_class == AT_SEM_WAIT && !b_q.first_zero) ? 5'd1 << WAIT_SEM : '0;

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
      c_done.wake     = sem_wake;
    end else if (b_q.a.op_class == AT_BAD) begin
      c_done.complete = 1'b1;
      c_done.status = ST_BAD_OP;
      c_err_valid = 1'b1;
      c_err.code = ERR_BAD_OP;
    end else if (!b_q.a.line_valid) begin
      c_done.complete = 1'b1;
      c_done.status = ST_BAD_DESC;
      c_done.wake = sem_wake;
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
            c_done.wake = b_q.first_one ? '0 : 5'd1 << WAIT_SEM;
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

    // A node write keeps the token and leaves its line in the record until every write is
    // answered, so no later atomic of the handle is decided behind a write that may fail.
    if (change && !c_issue) begin
      c_done.line_write = 1'b1;
      c_done.release_token = 1'b1;
      c_done.line = line;
    end

    c_ctx.lane = c_access.addr0[LaneLsb+:LaneWidth];
    c_ctx.node = (b_q.a.op_class == AT_STACK_POP || b_q.a.op_class == AT_LIST_DEQ)
        ? first[GlobalAddrWidth-1:0] : cmd.operand0[GlobalAddrWidth-1:0];
    c_ctx.line = line;
  end

  assign dec_valid_o = b_valid_q;
  assign dec_entry_o = b_q.a.op.entry;
  assign dec_done_o = c_done;
  assign dec_issue_o = c_issue;
  assign dec_access_o = c_access;
  assign dec_accesses_o = c_accesses;
  assign dec_ctx_o = c_ctx;
  assign dec_err_valid_o = c_err_valid;
  assign dec_err_o = c_err;

  `ALN_ASSERT(FireWhenValid_A, dec_fire_i |-> b_valid_q)
  `ALN_ASSERT(AccessesWithIssue_A, b_valid_q |-> (c_issue == (c_accesses != 2'd0)))
  `ALN_ASSERT(IssueKeepsToken_A,
              b_valid_q && c_issue |-> !c_done.release_token && !c_done.complete && !c_done.park)
  `ALN_ASSERT(ExecStableWhileStalled_A, exec_valid_i && !exec_ready_o |=> exec_valid_i)
  `ALN_ASSERT_KNOWN(ExecValidKnown_A, exec_valid_i)

endmodule
