// Queue manager: ring queues, embedded and standalone pools, and the receive side of a graph copy
//
// A dispatched operation runs through three stages (index arithmetic, sums and addresses, decision)
// and leaves the last one with its new line, the token released and at most one memory access
// queued, so the next operation on a hot handle can follow a few cycles later. Accesses are tagged
// with the ordering table entry and the operation's record waits in a RAM until the response, which
// aln_queue_rsp turns into a completion, a payload move or an L2 invalidate.
module aln_queue_mgr
  import aln_pkg::*;
  import aln_queue_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Configuration is not used by the queue manager
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      exec_valid_i,
    input  aln_exec_t exec_i,
    output logic      exec_ready_o,
    output logic      done_valid_o,
    output aln_done_t done_o,

    output logic           move_valid_o,
    output aln_move_t      move_o,
    input  logic           move_ready_i,
    output logic           maint_valid_o,
    output aln_maint_req_t maint_o,
    input  logic           maint_ready_i,
    input  logic           maint_done_i,

    output logic                          wm_valid_o,
    output logic       [CoreIdxWidth-1:0] wm_core_o,
    output aln_gaddr_t                    wm_handle_o,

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

  // Stage records
  typedef struct packed {
    aln_op_t     op;
    logic        line_valid;
    logic        faulted;
    aln_line_t   line;
    qm_class_e   op_class;
    logic        second;
    logic        ring_desc;
    logic        pool_desc;
    logic [31:0] occupancy;
    logic [31:0] tail_next;
    logic [31:0] head_next;
    logic [31:0] pending_up;
    logic [31:0] pending_down;
    logic [31:0] top_down;
    logic [31:0] top_up;
    logic [32:0] capacity;
    logic [31:0] ring_index;
    logic        top_zero;
    logic        top_full;
    logic        home_ok;
    logic        length_ok;
    aln_gaddr_t  buffer;
  } stage_a_t;

  typedef struct packed {
    stage_a_t    a;
    logic [32:0] used;
    aln_maddr_t  slot_addr;
    aln_maddr_t  pool_addr;
    logic        occupancy_zero;
    logic        low_hit_pop;
    logic        high_ok_pop;
    logic        high_hit_push;
    logic        low_ok_push;
    logic        queue_hit_publish;
    logic        queue_ok_consume;
  } stage_b_t;

  // Stage registers carry whole records and synthesis trims the fields a stage does not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic a_valid_q, b_valid_q;
  stage_a_t a_d, a_q;
  stage_b_t b_d, b_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   stall;
  logic                                   advance;

  // Buffer held by each entry between its phases
  aln_gaddr_t  [           OtEntries-1:0] buffer_q;
  logic                                   buffer_we;
  aln_ot_idx_t                            buffer_entry;
  aln_gaddr_t                             buffer_value;

  // Decision stage outputs
  aln_done_t                              c_done;
  logic                                   c_issue;
  logic                                   c_write;
  aln_maddr_t                             c_addr;
  logic        [                    63:0] c_wdata;
  qm_ctx_t                                c_ctx;
  logic                                   c_wm;
  logic                                   c_err_valid;
  aln_err_t                               c_err;
  logic                                   c_fire;

  // Response side
  logic                                   rsp_done_valid;
  aln_done_t                              rsp_done;
  logic                                   rsp_err_valid;
  aln_err_t                               rsp_err;
  logic                                   rsp_busy;

  // Memory issue queue
  logic                                   issue_full;
  logic                                   issue_empty;
  qm_issue_t                              issue_in;
  qm_issue_t                              issue_head;
  logic                                   issue_pop;
  logic                                   wdata_owed_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(IssueDepth+1)-1:0] issue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                   done_valid_q;
  aln_done_t                              done_q;
  logic                                   err_valid_q;
  aln_err_t                               err_q;
  logic                                   wm_valid_q;
  logic        [        CoreIdxWidth-1:0] wm_core_q;
  aln_gaddr_t                             wm_handle_q;

  // Pipeline control
  assign stall = b_valid_q && !c_fire;
  assign advance = !stall;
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

  // Stage A: indices and increments
  always_comb begin
    // Descriptor views are read field by field
    /* verilator lint_off UNUSEDSIGNAL */
    aln_ring_desc_t ring;
    qm_pool_view_t pool;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [31:0] mask;

    ring = aln_ring_desc_t'(exec_i.line);
    pool = pool_view(exec_i.line);
    mask = ~(32'hffff_ffff << ring.slots_log2);

    a_d = '0;
    a_d.op = exec_i.op;
    a_d.line_valid = exec_i.line_valid;
    a_d.faulted = exec_i.faulted;
    a_d.line = exec_i.line;
    a_d.op_class = class_of(exec_i.op.cmd.opcode);
    a_d.second = exec_i.op.phase == PHASE_SECOND;
    a_d.ring_desc = ring.kind == DESC_RING;
    a_d.pool_desc = ring.kind == DESC_POOL;
    a_d.occupancy = ring.tail - ring.head;
    a_d.tail_next = ring.tail + 32'd1;
    a_d.head_next = ring.head + 32'd1;
    a_d.pending_up = ring.pending + 32'd1;
    a_d.pending_down = ring.pending - 32'd1;
    a_d.top_down = pool.top - 32'd1;
    a_d.top_up = pool.top + 32'd1;
    a_d.capacity = 33'd1 << ring.slots_log2;
    a_d.top_zero = pool.top == '0;
    a_d.top_full = pool.top >= pool.capacity;
    a_d.buffer = buffer_q[exec_i.op.entry];

    unique case (a_d.op_class)
      QM_DEQ, QM_DEQ_PTR: a_d.ring_index = ring.head & mask;
      default:            a_d.ring_index = ring.tail & mask;
    endcase

    // Every address the operation touches must be on the handle's own tile
    unique case (a_d.op_class)
      QM_ENQ, QM_DEQ: begin
        a_d.home_ok = a_d.ring_desc && ring.flags[RingFlagPayload] &&
            home_of(ring.ring_base) == home_of(exec_i.op.cmd.handle) &&
            home_of(ring.pool_base) == home_of(exec_i.op.cmd.handle);
      end
      QM_ENQ_PTR, QM_DEQ_PTR: begin
        a_d.home_ok = a_d.ring_desc && home_of(ring.ring_base) == home_of(exec_i.op.cmd.handle);
      end
      QM_POOL_POP, QM_POOL_PUSH, QM_RECV: begin
        a_d.home_ok = (a_d.ring_desc || a_d.pool_desc) &&
            home_of(pool.base) == home_of(exec_i.op.cmd.handle);
      end
      default: a_d.home_ok = 1'b0;
    endcase

    a_d.length_ok = exec_i.op.cmd.length >= LengthWidth'(MinElementBytes)
        && exec_i.op.cmd.length <= ring.elem_bytes;
  end

  // Stage B: sums, addresses and watermark comparisons
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    aln_ring_desc_t ring;
    qm_pool_view_t pool;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [31:0] pool_index;
    logic [16:0] queue_high_next;

    ring = aln_ring_desc_t'(a_q.line);
    pool = pool_view(a_q.line);
    queue_high_next = {1'b0, ring.queue_high} + 17'd1;

    unique case (a_q.op_class)
      QM_ENQ, QM_POOL_POP, QM_RECV: pool_index = a_q.second ? pool.top : a_q.top_down;
      default:                      pool_index = pool.top;
    endcase

    b_d = '0;
    b_d.a = a_q;
    b_d.used = {1'b0, a_q.occupancy} + {1'b0, ring.pending};
    b_d.slot_addr = ring.ring_base[MemAddrWidth-1:0] + MemAddrWidth'({a_q.ring_index, 3'b000});
    b_d.pool_addr = pool.base[MemAddrWidth-1:0] + MemAddrWidth'({pool_index, 3'b000});
    b_d.occupancy_zero = a_q.occupancy == '0;
    b_d.low_hit_pop = a_q.top_down < {16'd0, pool.low};
    b_d.high_ok_pop = a_q.top_down <= {16'd0, pool.high};
    b_d.high_hit_push = pool.high != '0 && a_q.top_up > {16'd0, pool.high};
    b_d.low_ok_push = a_q.top_up >= {16'd0, pool.low};
    b_d.queue_hit_publish = ring.queue_high != '0 && a_q.occupancy >= {16'd0, ring.queue_high};
    b_d.queue_ok_consume = a_q.occupancy <= {15'd0, queue_high_next};
  end

  // Stage C: decision, new line, access and record
  always_comb begin
    aln_ring_desc_t ring;
    aln_pool_desc_t pool_line;
    /* verilator lint_off UNUSEDSIGNAL */
    qm_pool_view_t pool;
    aln_cmd_t cmd;
    /* verilator lint_on UNUSEDSIGNAL */
    logic full;
    logic change;
    logic [31:0] top_new;
    logic [31:0] tail_new;
    logic [31:0] head_new;
    logic [31:0] pending_new;
    logic [3:0] armed;
    qm_level_e pool_move;
    qm_level_e queue_move;

    ring = aln_ring_desc_t'(b_q.a.line);
    pool_line = aln_pool_desc_t'(b_q.a.line);
    pool = pool_view(b_q.a.line);
    cmd = b_q.a.op.cmd;
    full = b_q.used >= b_q.a.capacity;

    change = 1'b0;
    top_new = pool.top;
    tail_new = ring.tail;
    head_new = ring.head;
    pending_new = ring.pending;
    pool_move = LEVEL_SAME;
    queue_move = LEVEL_SAME;

    c_done = '0;
    c_done.entry = b_q.a.op.entry;
    c_done.result1 = 64'(pool.wait_bound);
    c_issue = 1'b0;
    c_write = 1'b0;
    c_addr = '0;
    c_wdata = '0;
    c_wm = 1'b0;
    c_err_valid = 1'b0;
    c_err = '{code: ERR_BAD_DESC, src: cmd.src, opcode: cmd.opcode, addr: cmd.handle};

    c_ctx = '0;
    c_ctx.status = ST_OK;
    c_ctx.opcode = cmd.opcode;
    c_ctx.handle = cmd.handle;
    c_ctx.src = cmd.src;
    c_ctx.slot = cmd.slot;
    c_ctx.domain = cmd.domain;

    if (b_q.a.faulted) begin
      c_done.complete = 1'b1;
      c_done.status   = ST_MEM_ERROR;
    end else if (b_q.a.op_class == QM_BAD) begin
      c_done.complete = 1'b1;
      c_done.status = ST_BAD_OP;
      c_err_valid = 1'b1;
      c_err.code = ERR_BAD_OP;
    end else if (!b_q.a.line_valid || !b_q.a.home_ok
        || (b_q.a.op_class == QM_ENQ && !b_q.a.second && !b_q.a.length_ok)) begin
      c_done.complete = 1'b1;
      c_done.status = ST_BAD_DESC;
      c_err_valid = 1'b1;
    end else begin
      unique case (b_q.a.op_class)
        QM_ENQ: begin
          if (!b_q.a.second) begin
            if (full || b_q.a.top_zero) begin
              c_done.park = 1'b1;
              c_done.wait_list = WAIT_ENQ;
              c_done.status = full ? ST_FULL : ST_EMPTY;
            end else begin
              change = 1'b1;
              top_new = b_q.a.top_down;
              pending_new = b_q.a.pending_up;
              pool_move = LEVEL_DOWN;
              c_done.wake = wake_bit(WAIT_POOL_PUSH);
              c_issue = 1'b1;
              c_addr = b_q.pool_addr;
              c_ctx.kind = CTX_ENQ_BUFFER;
              c_ctx.addr = cmd.operand0[GlobalAddrWidth-1:0];
              c_ctx.length = cmd.length;
            end
          end else if (!b_q.a.op.xfer_error) begin
            change = 1'b1;
            tail_new = b_q.a.tail_next;
            pending_new = b_q.a.pending_down;
            queue_move = LEVEL_UP;
            c_done.wake = wake_bit(WAIT_DEQ);
            c_issue = 1'b1;
            c_write = 1'b1;
            c_addr = b_q.slot_addr;
            c_wdata = slot_word(b_q.a.buffer, cmd.length);
            c_ctx.kind = CTX_WRITE;
            c_ctx.addr = b_q.a.buffer;
          end else if (b_q.a.top_full) begin
            c_done.complete = 1'b1;
            c_done.status = ST_BAD_DESC;
            c_err_valid = 1'b1;
          end else begin
            // Payload failed: nothing is published and the buffer goes back to the pool
            change = 1'b1;
            top_new = b_q.a.top_up;
            pending_new = b_q.a.pending_down;
            pool_move = LEVEL_UP;
            c_done.wake = wake_bit(WAIT_POOL_POP) | wake_bit(WAIT_ENQ);
            c_issue = 1'b1;
            c_write = 1'b1;
            c_addr = b_q.pool_addr;
            c_wdata = 64'(b_q.a.buffer);
            c_ctx.kind = CTX_WRITE;
            c_ctx.status = ST_MEM_ERROR;
            c_ctx.addr = b_q.a.buffer;
          end
        end

        QM_DEQ: begin
          if (!b_q.a.second) begin
            if (b_q.occupancy_zero) begin
              c_done.park = 1'b1;
              c_done.wait_list = WAIT_DEQ;
              c_done.status = ST_EMPTY;
            end else begin
              change = 1'b1;
              head_new = b_q.a.head_next;
              queue_move = LEVEL_DOWN;
              c_done.wake = wake_bit(WAIT_ENQ);
              c_issue = 1'b1;
              c_addr = b_q.slot_addr;
              c_ctx.kind = CTX_DEQ_SLOT;
              c_ctx.addr = cmd.operand0[GlobalAddrWidth-1:0];
              c_ctx.length = cmd.length;
            end
          end else if (b_q.a.top_full) begin
            // A pool that is full cannot take its buffer back, so the descriptor is inconsistent
            c_done.complete = 1'b1;
            c_done.status = ST_BAD_DESC;
            c_err_valid = 1'b1;
          end else begin
            change = 1'b1;
            top_new = b_q.a.top_up;
            pool_move = LEVEL_UP;
            c_done.wake = wake_bit(WAIT_POOL_POP) | wake_bit(WAIT_ENQ);
            c_issue = 1'b1;
            c_write = 1'b1;
            c_addr = b_q.pool_addr;
            c_wdata = 64'(b_q.a.buffer);
            c_ctx.kind = CTX_WRITE;
            c_ctx.status = b_q.a.op.xfer_error ? ST_MEM_ERROR : ST_OK;
            c_ctx.addr = b_q.a.buffer;
            c_ctx.length = b_q.a.op.xfer_bytes;
          end
        end

        QM_ENQ_PTR: begin
          if (full) begin
            c_done.park = 1'b1;
            c_done.wait_list = WAIT_ENQ;
            c_done.status = ST_FULL;
          end else begin
            change = 1'b1;
            tail_new = b_q.a.tail_next;
            queue_move = LEVEL_UP;
            c_done.wake = wake_bit(WAIT_DEQ);
            c_issue = 1'b1;
            c_write = 1'b1;
            c_addr = b_q.slot_addr;
            c_wdata = cmd.operand0;
            c_ctx.kind = CTX_WRITE;
          end
        end

        QM_DEQ_PTR: begin
          if (b_q.occupancy_zero) begin
            c_done.park = 1'b1;
            c_done.wait_list = WAIT_DEQ;
            c_done.status = ST_EMPTY;
          end else begin
            change = 1'b1;
            head_new = b_q.a.head_next;
            queue_move = LEVEL_DOWN;
            c_done.wake = wake_bit(WAIT_ENQ);
            c_issue = 1'b1;
            c_addr = b_q.slot_addr;
            c_ctx.kind = CTX_READ_RESULT;
          end
        end

        QM_POOL_POP: begin
          if (b_q.a.top_zero) begin
            c_done.park = 1'b1;
            c_done.wait_list = WAIT_POOL_POP;
            c_done.status = ST_EMPTY;
          end else begin
            change = 1'b1;
            top_new = b_q.a.top_down;
            pool_move = LEVEL_DOWN;
            c_done.wake = wake_bit(WAIT_POOL_PUSH);
            c_issue = 1'b1;
            c_addr = b_q.pool_addr;
            c_ctx.kind = CTX_READ_RESULT;
          end
        end

        QM_POOL_PUSH: begin
          if (b_q.a.top_full) begin
            c_done.park = 1'b1;
            c_done.wait_list = WAIT_POOL_PUSH;
            c_done.status = ST_FULL;
          end else begin
            change = 1'b1;
            top_new = b_q.a.top_up;
            pool_move = LEVEL_UP;
            c_done.wake = wake_bit(WAIT_POOL_POP) | wake_bit(WAIT_ENQ);
            c_issue = 1'b1;
            c_write = 1'b1;
            c_addr = b_q.pool_addr;
            c_wdata = cmd.operand0;
            c_ctx.kind = CTX_WRITE;
          end
        end

        QM_RECV: begin
          if (!b_q.a.second) begin
            // Engine commands never park
            if (b_q.a.top_zero) begin
              c_done.complete = 1'b1;
              c_done.status   = ST_EMPTY;
            end else begin
              change = 1'b1;
              top_new = b_q.a.top_down;
              pool_move = LEVEL_DOWN;
              c_done.wake = wake_bit(WAIT_POOL_PUSH);
              c_issue = 1'b1;
              c_addr = b_q.pool_addr;
              c_ctx.kind = CTX_RECV_BUFFER;
              c_ctx.addr = cmd.operand0[GlobalAddrWidth-1:0];
              c_ctx.length = pool.buffer_bytes;
            end
          end else if (!b_q.a.op.xfer_error) begin
            c_done.complete = 1'b1;
            c_done.status   = ST_OK;
            c_done.result0  = 64'(b_q.a.buffer);
            c_done.result1  = 64'(b_q.a.op.xfer_bytes);
          end else if (b_q.a.top_full) begin
            c_done.complete = 1'b1;
            c_done.status = ST_BAD_DESC;
            c_err_valid = 1'b1;
          end else begin
            change = 1'b1;
            top_new = b_q.a.top_up;
            pool_move = LEVEL_UP;
            c_done.wake = wake_bit(WAIT_POOL_POP) | wake_bit(WAIT_ENQ);
            c_issue = 1'b1;
            c_write = 1'b1;
            c_addr = b_q.pool_addr;
            c_wdata = 64'(b_q.a.buffer);
            c_ctx.kind = CTX_WRITE;
            c_ctx.status = ST_MEM_ERROR;
            c_ctx.addr = b_q.a.buffer;
          end
        end

        default: begin
          c_done.complete = 1'b1;
          c_done.status   = ST_BAD_OP;
        end
      endcase
    end

    // Watermarks fire once per crossing and re-arm inside the band
    armed = pool.armed;
    unique case (pool_move)
      LEVEL_DOWN: begin
        if (b_q.low_hit_pop) begin
          c_wm = armed[ArmPoolLow];
          armed[ArmPoolLow] = 1'b0;
        end else begin
          armed[ArmPoolLow] = 1'b1;
        end
        if (b_q.high_ok_pop) begin
          armed[ArmPoolHigh] = 1'b1;
        end
      end
      LEVEL_UP: begin
        if (b_q.high_hit_push) begin
          c_wm = armed[ArmPoolHigh];
          armed[ArmPoolHigh] = 1'b0;
        end else begin
          armed[ArmPoolHigh] = 1'b1;
        end
        if (b_q.low_ok_push) begin
          armed[ArmPoolLow] = 1'b1;
        end
      end
      default: ;
    endcase
    unique case (queue_move)
      LEVEL_UP: begin
        if (b_q.queue_hit_publish) begin
          c_wm = armed[ArmQueueHigh];
          armed[ArmQueueHigh] = 1'b0;
        end else begin
          armed[ArmQueueHigh] = 1'b1;
        end
      end
      LEVEL_DOWN: begin
        if (b_q.queue_ok_consume) begin
          armed[ArmQueueHigh] = 1'b1;
        end
      end
      default: ;
    endcase

    // New line in the layout of its descriptor
    ring.tail = tail_new;
    ring.head = head_new;
    ring.pending = pending_new;
    ring.pool_top = top_new;
    ring.armed = armed;
    pool_line.top = top_new;
    pool_line.armed = armed;

    if (change) begin
      c_done.line_write = 1'b1;
      c_done.release_token = 1'b1;
      c_done.line = b_q.a.pool_desc ? aln_line_t'(pool_line) : aln_line_t'(ring);
    end

    c_ctx.lane = c_addr[LaneLsb+:LaneWidth];
    c_ctx.line = c_done.line;
  end

  // The decision stage waits while a response or the invalidate slot holds the done port
  assign c_fire = b_valid_q && !rsp_busy && !(c_issue && issue_full);

  // Entry records for the response side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
    end else if (buffer_we) begin
      buffer_q[buffer_entry] <= buffer_value;
    end
  end

  // Memory issue queue
  assign issue_in = '{
          write: c_write,
          addr: c_addr,
          tag: MemTagWidth'(b_q.a.op.entry),
          data: c_wdata
      };

  aln_fifo #(
      .Width($bits(qm_issue_t)),
      .Depth(IssueDepth)
  ) u_issue_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (c_fire && c_issue),
      .data_i (issue_in),
      .full_o (issue_full),
      .pop_i  (issue_pop),
      .data_o (issue_head),
      .empty_o(issue_empty),
      .count_o(issue_count)
  );

  // A write's data beat follows its request before the next request goes out
  assign mem_req_valid_o = !issue_empty && !wdata_owed_q;
  assign mem_req_o = '{
          write: issue_head.write,
          addr: issue_head.addr,
          bytes: MemLenWidth'(8),
          tag: issue_head.tag
      };
  assign mem_wdata_valid_o = wdata_owed_q;
  assign mem_wdata_o = '{
          data: {(DataWidth / 64) {issue_head.data}},
          strb: DataBytes'(8'hff) << {issue_head.addr[LaneLsb+:LaneWidth], 3'b000},
          last: 1'b1
      };
  assign issue_pop = (mem_req_valid_o && mem_req_ready_i && !issue_head.write)
      || (mem_wdata_valid_o && mem_wdata_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_owed_q <= 1'b0;
    end else if (mem_req_valid_o && mem_req_ready_i && issue_head.write) begin
      wdata_owed_q <= 1'b1;
    end else if (mem_wdata_valid_o && mem_wdata_ready_i) begin
      wdata_owed_q <= 1'b0;
    end
  end

  // Responses, moves and invalidates
  aln_queue_rsp u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_we_i       (c_fire && c_issue),
      .ctx_entry_i    (b_q.a.op.entry),
      .ctx_i          (c_ctx),
      .busy_o         (rsp_busy),
      .done_valid_o   (rsp_done_valid),
      .done_o         (rsp_done),
      .err_valid_o    (rsp_err_valid),
      .err_o          (rsp_err),
      .buffer_we_o    (buffer_we),
      .buffer_entry_o (buffer_entry),
      .buffer_o       (buffer_value),
      .move_valid_o   (move_valid_o),
      .move_o         (move_o),
      .move_ready_i   (move_ready_i),
      .maint_valid_o  (maint_valid_o),
      .maint_o        (maint_o),
      .maint_ready_i  (maint_ready_i),
      .maint_done_i   (maint_done_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i),
      .mem_rsp_ready_o(mem_rsp_ready_o)
  );

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      err_valid_q  <= 1'b0;
      wm_valid_q   <= 1'b0;
    end else begin
      done_valid_q <= rsp_done_valid || c_fire;
      err_valid_q  <= rsp_done_valid ? rsp_err_valid : c_fire && c_err_valid;
      wm_valid_q   <= c_fire && c_wm;
    end
  end

  always_ff @(posedge clk_i) begin
    done_q <= rsp_done_valid ? rsp_done : c_done;
    err_q <= rsp_done_valid ? rsp_err : c_err;
    wm_core_q <= pool_view(b_q.a.line).event_core;
    wm_handle_q <= b_q.a.op.cmd.handle;
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign wm_valid_o = wm_valid_q;
  assign wm_core_o = wm_core_q;
  assign wm_handle_o = wm_handle_q;

  // Assertions
  `ALN_ASSERT(NoDoneCollision_A, !(rsp_done_valid && c_fire))
  `ALN_ASSERT(LineWithRelease_A,
              done_valid_o && done_o.line_write && !done_o.faulted |-> done_o.release_token)
  `ALN_ASSERT(
      DoneOneAction_A,
      done_valid_o |-> !(done_o.park && (done_o.complete || done_o.await_second || done_o.line_write)))
  `ALN_ASSERT_STABLE(MemReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_STABLE(MemWdataStable_A, mem_wdata_valid_o, mem_wdata_ready_i, mem_wdata_o)
  `ALN_ASSERT(ExecStableWhileStalled_A, exec_valid_i && !exec_ready_o |=> exec_valid_i)
  `ALN_ASSERT_KNOWN(ExecValidKnown_A, exec_valid_i)
  `ALN_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)
  `ALN_ASSERT_KNOWN(MemReqValidKnown_A, {mem_req_valid_o, mem_wdata_valid_o, mem_rsp_ready_o})
  `ALN_COVER(StallCover_C, stall)
  `ALN_COVER(WatermarkCover_C, wm_valid_o)

endmodule
