// Decision stage of the queue manager
//
// Takes the sums and window hits of the earlier stages and decides what one operation does: its
// new line, its done (complete, park, wait for a second phase, wakes) and at most one memory access
// with the record the response stage needs. It is combinational and sits before the done register.
// A list dequeue that must read a link word keeps the token and leaves its new line, but for the
// head, in the record. A payload dequeue of the last element skips memory and hands its element to
// the response stage directly, so that the payload move starts there as for every other dequeue.
module aln_queue_decide
  import aln_pkg::*;
  import aln_queue_pkg::*;
(
    input qm_stage_b_t stage_i,
    input logic        track_room_i,

    output aln_done_t         done_o,
    output logic              issue_o,
    output logic              inject_o,
    output logic       [63:0] inject_word_o,
    output logic              write_o,
    output aln_maddr_t        addr_o,
    output logic       [63:0] wdata_o,
    output qm_ctx_t           ctx_o,
    output logic              wm_o,
    output logic              err_valid_o,
    output aln_err_t          err_o
);

  always_comb begin
    aln_ring_desc_t ring;
    aln_list_desc_t list;
    aln_pool_desc_t pool_line;
    /* verilator lint_off UNUSEDSIGNAL */
    qm_pool_view_t pool;
    aln_cmd_t cmd;
    /* verilator lint_on UNUSEDSIGNAL */
    logic full;
    logic [4:0] own_lists;
    logic [4:0] need_met;
    logic room_after;
    logic element_after;
    logic buffer_after;
    logic space_after;
    logic ring_ok;
    logic pool_ok;
    logic operand_ok;
    logic allowed;
    logic change;
    logic [31:0] top_new;
    logic [31:0] tail_new;
    logic [31:0] head_new;
    logic [31:0] pending_new;
    logic [31:0] count_new;
    logic [63:0] head_link_new;
    aln_gaddr_t list_tail_new;
    logic list_hold;
    logic cache_valid;
    logic list_op;
    aln_gaddr_t element;
    logic [63:0] link;
    aln_line_t new_line;
    logic [3:0] armed;
    qm_level_e pool_move;
    qm_level_e queue_move;

    ring = aln_ring_desc_t'(stage_i.a.line);
    list = aln_list_desc_t'(stage_i.a.line);
    cache_valid = stage_i.a.ring_desc && ring.engine_word[PoolCacheValid];
    pool_line = aln_pool_desc_t'(stage_i.a.line);
    pool = pool_view(stage_i.a.line);
    cmd = stage_i.a.op.cmd;
    full = stage_i.used >= stage_i.a.capacity;

    // Lists the operation can wait on, and their needs as found and after it takes one. A woken
    // operation hands its wake to the next head of its list only while that need is still met.
    unique case (stage_i.a.op_class)
      QM_ENQ:             own_lists = wake_bit(WAIT_ENQ) | wake_bit(WAIT_POOL_POP);
      QM_DEQ, QM_DEQ_PTR: own_lists = wake_bit(WAIT_DEQ);
      QM_ENQ_PTR:         own_lists = wake_bit(WAIT_ENQ);
      QM_POOL_POP:        own_lists = wake_bit(WAIT_POOL_POP);
      QM_POOL_PUSH:       own_lists = wake_bit(WAIT_POOL_PUSH);
      default:            own_lists = '0;
    endcase
    if (stage_i.a.second) begin
      own_lists = '0;
    end
    need_met = '0;
    need_met[WAIT_ENQ] = !full;
    need_met[WAIT_DEQ] = !stage_i.occupancy_zero;
    need_met[WAIT_POOL_POP] = !stage_i.a.top_zero;
    need_met[WAIT_POOL_PUSH] = !stage_i.a.top_full;
    room_after = stage_i.used + 33'd1 < stage_i.a.capacity;
    element_after = stage_i.a.occupancy != 32'd1;
    buffer_after = stage_i.a.top_down != '0;
    space_after = stage_i.a.top_up < pool.capacity;

    // Window hits of the arrays and the operand buffer
    ring_ok = |stage_i.ring_hits;
    pool_ok = |stage_i.pool_hits;
    operand_ok = |stage_i.operand_hits;
    unique case (stage_i.a.op_class)
      QM_ENQ, QM_DEQ:         allowed = ring_ok && pool_ok;
      QM_ENQ_PTR, QM_DEQ_PTR: allowed = ring_ok;
      QM_POOL_POP:            allowed = pool_ok;
      QM_POOL_PUSH:           allowed = pool_ok && operand_ok;
      default:                allowed = 1'b1;
    endcase

    // A list has no array. Its head element is checked only when there is one.
    if (stage_i.a.list_desc) begin
      unique case (stage_i.a.op_class)
        QM_ENQ:       allowed = pool_ok;
        QM_DEQ:       allowed = pool_ok && (operand_ok || stage_i.occupancy_zero);
        QM_ENQ_PTR:   allowed = operand_ok;
        QM_DEQ_PTR:   allowed = operand_ok || stage_i.occupancy_zero;
        QM_POOL_PUSH: allowed = pool_ok && operand_ok;
        QM_POOL_POP:  allowed = pool_ok;
        default:      allowed = 1'b1;
      endcase
    end
    allowed = allowed || !stage_i.a.checked;

    change = 1'b0;
    top_new = pool.top;
    tail_new = ring.tail;
    head_new = ring.head;
    pending_new = ring.pending;
    count_new = list.count;
    head_link_new = list.head_link;
    list_tail_new = list.tail;
    list_hold = 1'b0;
    pool_move = LEVEL_SAME;
    queue_move = LEVEL_SAME;

    done_o = '0;
    done_o.entry = stage_i.a.op.entry;
    done_o.result1 = 64'(pool.wait_bound);
    issue_o = 1'b0;
    inject_o = 1'b0;
    write_o = 1'b0;
    addr_o = '0;
    wdata_o = '0;
    wm_o = 1'b0;
    err_valid_o = 1'b0;
    err_o = '{code: ERR_BAD_DESC, src: cmd.src, opcode: cmd.opcode, addr: cmd.handle};

    ctx_o = '0;
    ctx_o.status = ST_OK;
    ctx_o.opcode = cmd.opcode;
    ctx_o.handle = cmd.handle;
    ctx_o.src = cmd.src;
    ctx_o.slot = cmd.slot;
    ctx_o.domain = cmd.domain;
    ctx_o.list = stage_i.a.list_desc
        && stage_i.a.op_class inside {QM_ENQ, QM_DEQ, QM_ENQ_PTR, QM_DEQ_PTR};

    // List operations of their own: publishing and taking elements
    list_op = stage_i.a.list_desc && (stage_i.a.op_class inside {QM_ENQ_PTR, QM_DEQ_PTR}
        || (stage_i.a.op_class == QM_DEQ && !stage_i.a.second)
        || (stage_i.a.op_class == QM_ENQ && stage_i.a.second && !stage_i.a.op.xfer_error));
    if (stage_i.a.op_class == QM_ENQ) begin
      element = stage_i.a.buffer;
      link = slot_word(stage_i.a.buffer, cmd.length);
    end else begin
      element = cmd.operand0[GlobalAddrWidth-1:0];
      link = slot_word(cmd.operand0[GlobalAddrWidth-1:0], '0);
    end

    // Result 1 carries the wait bound for a park and must not leak into a MEM_ERROR
    // An operation that ends here has taken nothing, so the needs stay as they were
    if (stage_i.a.faulted) begin
      done_o.complete = 1'b1;
      done_o.status   = ST_MEM_ERROR;
      done_o.result1  = '0;
      done_o.wake     = own_lists & need_met;
    end else if (stage_i.a.op_class == QM_BAD) begin
      done_o.complete = 1'b1;
      done_o.status = ST_BAD_OP;
      err_valid_o = 1'b1;
      err_o.code = ERR_BAD_OP;
    end else if (!stage_i.a.line_valid || !stage_i.a.home_ok
        || (stage_i.a.op_class == QM_ENQ && !stage_i.a.second && !stage_i.a.length_ok)) begin
      done_o.complete = 1'b1;
      done_o.status = ST_BAD_DESC;
      done_o.result1 = '0;
      done_o.wake = own_lists & need_met;
      err_valid_o = 1'b1;
    end else if (!allowed) begin
      done_o.complete = 1'b1;
      done_o.status = ST_DENIED;
      done_o.wake = own_lists & need_met;
      err_valid_o = 1'b1;
      err_o.code = ERR_DENIED;
    end else if (list_op) begin
      unique case (stage_i.a.op_class)
        QM_ENQ, QM_ENQ_PTR: begin
          // The ENQ here is a second phase, which already counted against the capacity
          if (stage_i.a.op_class == QM_ENQ_PTR && full) begin
            done_o.park = 1'b1;
            done_o.wait_list = WAIT_ENQ;
            done_o.status = ST_FULL;
          end else begin
            change = 1'b1;
            count_new = stage_i.a.count_up;
            list_tail_new = element;
            queue_move = LEVEL_UP;
            done_o.wake = wake_bit(WAIT_DEQ) | (room_after ? own_lists : '0);
            if (stage_i.a.op_class == QM_ENQ) begin
              pending_new = stage_i.a.pending_down;
              ctx_o.addr  = element;
            end
            if (stage_i.occupancy_zero) begin
              head_link_new   = link;
              done_o.complete = 1'b1;
              done_o.status   = ST_OK;
              done_o.result0  = 64'(ctx_o.addr);
              done_o.result1  = '0;
            end else begin
              issue_o = 1'b1;
              write_o = 1'b1;
              addr_o = stage_i.slot_addr;
              wdata_o = link;
              ctx_o.kind = CTX_WRITE;
            end
          end
        end

        default: begin
          // DEQ first phase and DEQ_PTR take the head
          if (stage_i.occupancy_zero) begin
            done_o.park = 1'b1;
            done_o.wait_list = WAIT_DEQ;
            done_o.status = ST_EMPTY;
          end else begin
            count_new = stage_i.a.count_down;
            queue_move = LEVEL_DOWN;
            ctx_o.element = list.head_link[GlobalAddrWidth-1:0];
            ctx_o.element_bytes = list.head_link[LinkLengthLsb+:LengthWidth];
            ctx_o.addr = cmd.operand0[GlobalAddrWidth-1:0];
            ctx_o.length = XferLenWidth'(cmd.length);
            if (stage_i.a.count_one) begin
              change = 1'b1;
              head_link_new = '0;
              list_tail_new = '0;
              done_o.wake = wake_bit(WAIT_ENQ);
              if (stage_i.a.op_class == QM_DEQ) begin
                inject_o   = 1'b1;
                ctx_o.kind = CTX_LIST_TAKE;
              end else begin
                done_o.complete = 1'b1;
                done_o.status   = ST_OK;
                done_o.result0  = 64'(list.head_link[GlobalAddrWidth-1:0]);
                done_o.result1  = '0;
              end
            end else begin
              list_hold = 1'b1;
              issue_o = 1'b1;
              addr_o = stage_i.slot_addr;
              ctx_o.kind = CTX_LIST_NEXT;
            end
          end
        end
      endcase
    end else begin
      unique case (stage_i.a.op_class)
        QM_ENQ: begin
          if (!stage_i.a.second) begin
            // A ring with room but no buffer waits on the buffer list, so that a later ENQ_PTR
            // with room is not held behind it on the slot list. A woken enqueue that parks for
            // the other resource passes its wake on, or the next head of its old list would be
            // left waiting for a resource that is already there.
            if (full) begin
              done_o.park = 1'b1;
              done_o.wait_list = WAIT_ENQ;
              done_o.status = ST_FULL;
              done_o.wake = own_lists & need_met;
            end else if (stage_i.a.top_zero) begin
              done_o.park = 1'b1;
              done_o.wait_list = WAIT_POOL_POP;
              done_o.status = ST_EMPTY;
              done_o.wake = own_lists & need_met;
            end else begin
              change = 1'b1;
              top_new = stage_i.a.top_down;
              pending_new = stage_i.a.pending_up;
              pool_move = LEVEL_DOWN;
              done_o.wake = wake_bit(WAIT_POOL_PUSH) | (room_after ? wake_bit(WAIT_ENQ) : '0) |
                  (buffer_after ? wake_bit(WAIT_POOL_POP) : '0);
              // A valid pool top cache saves the read of the buffer
              if (cache_valid) begin
                inject_o = 1'b1;
              end else begin
                issue_o = 1'b1;
                addr_o  = stage_i.pool_addr;
              end
              ctx_o.kind   = CTX_ENQ_BUFFER;
              ctx_o.addr   = cmd.operand0[GlobalAddrWidth-1:0];
              ctx_o.length = XferLenWidth'(cmd.length);
            end
          end else if (!stage_i.a.op.xfer_error) begin
            change = 1'b1;
            tail_new = stage_i.a.tail_next;
            pending_new = stage_i.a.pending_down;
            queue_move = LEVEL_UP;
            done_o.wake = wake_bit(WAIT_DEQ);
            issue_o = 1'b1;
            write_o = 1'b1;
            addr_o = stage_i.slot_addr;
            wdata_o = slot_word(stage_i.a.buffer, cmd.length);
            ctx_o.kind = CTX_WRITE;
            ctx_o.addr = stage_i.a.buffer;
          end else if (stage_i.a.top_full) begin
            // The buffer has nowhere to go, but the enqueue has ended and gives its slot back
            change = 1'b1;
            pending_new = stage_i.a.pending_down;
            done_o.wake = wake_bit(WAIT_ENQ);
            done_o.complete = 1'b1;
            done_o.status = ST_BAD_DESC;
            err_valid_o = 1'b1;
          end else begin
            // Payload failed: nothing is published and the buffer goes back to the pool. Both the
            // slot and the buffer lists may now proceed.
            change = 1'b1;
            top_new = stage_i.a.top_up;
            pending_new = stage_i.a.pending_down;
            pool_move = LEVEL_UP;
            done_o.wake = wake_bit(WAIT_POOL_POP) | wake_bit(WAIT_ENQ);
            issue_o = 1'b1;
            write_o = 1'b1;
            addr_o = stage_i.pool_addr;
            wdata_o = 64'(stage_i.a.buffer);
            ctx_o.kind = CTX_WRITE;
            ctx_o.status = ST_MEM_ERROR;
            ctx_o.addr = stage_i.a.buffer;
          end
        end

        QM_DEQ: begin
          if (!stage_i.a.second) begin
            if (stage_i.occupancy_zero) begin
              done_o.park = 1'b1;
              done_o.wait_list = WAIT_DEQ;
              done_o.status = ST_EMPTY;
            end else begin
              change = 1'b1;
              head_new = stage_i.a.head_next;
              queue_move = LEVEL_DOWN;
              done_o.wake = wake_bit(WAIT_ENQ) | (element_after ? own_lists : '0);
              issue_o = 1'b1;
              addr_o = stage_i.slot_addr;
              ctx_o.kind = CTX_DEQ_SLOT;
              ctx_o.addr = cmd.operand0[GlobalAddrWidth-1:0];
              ctx_o.length = XferLenWidth'(cmd.length);
            end
          end else if (stage_i.a.top_full) begin
            // A pool that is full cannot take its buffer back, so the descriptor is inconsistent.
            // The bytes are pushed by now, and result 1 gives their count.
            done_o.complete = 1'b1;
            done_o.status = ST_BAD_DESC;
            done_o.result1 = 64'(stage_i.a.op.xfer_bytes);
            err_valid_o = 1'b1;
          end else begin
            change = 1'b1;
            top_new = stage_i.a.top_up;
            pool_move = LEVEL_UP;
            done_o.wake = wake_bit(WAIT_POOL_POP);
            issue_o = 1'b1;
            write_o = 1'b1;
            addr_o = stage_i.pool_addr;
            wdata_o = 64'(stage_i.a.buffer);
            ctx_o.kind = CTX_WRITE;
            ctx_o.status = stage_i.a.op.xfer_error ? ST_MEM_ERROR : ST_OK;
            ctx_o.addr = stage_i.a.buffer;
            ctx_o.length = XferLenWidth'(stage_i.a.op.xfer_bytes);
          end
        end

        QM_ENQ_PTR: begin
          if (full) begin
            done_o.park = 1'b1;
            done_o.wait_list = WAIT_ENQ;
            done_o.status = ST_FULL;
          end else begin
            change = 1'b1;
            tail_new = stage_i.a.tail_next;
            queue_move = LEVEL_UP;
            done_o.wake = wake_bit(WAIT_DEQ) | (room_after ? own_lists : '0);
            issue_o = 1'b1;
            write_o = 1'b1;
            addr_o = stage_i.slot_addr;
            wdata_o = cmd.operand0;
            ctx_o.kind = CTX_WRITE;
          end
        end

        QM_DEQ_PTR: begin
          if (stage_i.occupancy_zero) begin
            done_o.park = 1'b1;
            done_o.wait_list = WAIT_DEQ;
            done_o.status = ST_EMPTY;
          end else begin
            change = 1'b1;
            head_new = stage_i.a.head_next;
            queue_move = LEVEL_DOWN;
            done_o.wake = wake_bit(WAIT_ENQ) | (element_after ? own_lists : '0);
            issue_o = 1'b1;
            addr_o = stage_i.slot_addr;
            ctx_o.kind = CTX_READ_RESULT;
          end
        end

        QM_POOL_POP: begin
          if (stage_i.a.top_zero) begin
            done_o.park = 1'b1;
            done_o.wait_list = WAIT_POOL_POP;
            done_o.status = ST_EMPTY;
          end else begin
            change = 1'b1;
            top_new = stage_i.a.top_down;
            pool_move = LEVEL_DOWN;
            done_o.wake = wake_bit(WAIT_POOL_PUSH) | (buffer_after ? own_lists : '0);
            issue_o = 1'b1;
            addr_o = stage_i.pool_addr;
            ctx_o.kind = CTX_READ_RESULT;
            ctx_o.length = $bits(ctx_o.length)'(pool.buffer_bytes);
          end
        end

        QM_POOL_PUSH: begin
          if (stage_i.a.top_full) begin
            done_o.park = 1'b1;
            done_o.wait_list = WAIT_POOL_PUSH;
            done_o.status = ST_FULL;
          end else begin
            change = 1'b1;
            top_new = stage_i.a.top_up;
            pool_move = LEVEL_UP;
            done_o.wake = wake_bit(WAIT_POOL_POP) | (space_after ? own_lists : '0);
            issue_o = 1'b1;
            write_o = 1'b1;
            addr_o = stage_i.pool_addr;
            wdata_o = cmd.operand0;
            ctx_o.kind = CTX_WRITE;
          end
        end

        QM_RECV: begin
          if (!stage_i.a.second) begin
            // Engine commands never park
            if (stage_i.a.top_zero) begin
              done_o.complete = 1'b1;
              done_o.status   = ST_EMPTY;
            end else begin
              change = 1'b1;
              top_new = stage_i.a.top_down;
              pool_move = LEVEL_DOWN;
              done_o.wake = wake_bit(WAIT_POOL_PUSH);
              issue_o = 1'b1;
              addr_o = stage_i.pool_addr;
              ctx_o.kind = CTX_RECV_BUFFER;
              ctx_o.addr = cmd.operand0[GlobalAddrWidth-1:0];
              ctx_o.length = $bits(ctx_o.length)'(pool.buffer_bytes);
            end
          end else if (!stage_i.a.op.xfer_error) begin
            done_o.complete = 1'b1;
            done_o.status   = ST_OK;
            done_o.result0  = 64'(stage_i.a.buffer);
            done_o.result1  = 64'(stage_i.a.op.xfer_bytes);
          end else if (stage_i.a.top_full) begin
            done_o.complete = 1'b1;
            done_o.status = ST_BAD_DESC;
            err_valid_o = 1'b1;
          end else begin
            change = 1'b1;
            top_new = stage_i.a.top_up;
            pool_move = LEVEL_UP;
            done_o.wake = wake_bit(WAIT_POOL_POP);
            issue_o = 1'b1;
            write_o = 1'b1;
            addr_o = stage_i.pool_addr;
            wdata_o = 64'(stage_i.a.buffer);
            ctx_o.kind = CTX_WRITE;
            ctx_o.status = ST_MEM_ERROR;
            ctx_o.addr = stage_i.a.buffer;
          end
        end

        default: begin
          done_o.complete = 1'b1;
          done_o.status   = ST_BAD_OP;
        end
      endcase
    end

    // Watermarks fire once per crossing and re-arm inside the band
    armed = pool.armed;
    unique case (pool_move)
      LEVEL_DOWN: begin
        if (stage_i.low_hit_pop) begin
          wm_o = armed[ArmPoolLow];
          armed[ArmPoolLow] = 1'b0;
        end else begin
          armed[ArmPoolLow] = 1'b1;
        end
        if (stage_i.high_ok_pop) begin
          armed[ArmPoolHigh] = 1'b1;
        end
      end
      LEVEL_UP: begin
        if (stage_i.high_hit_push) begin
          wm_o = armed[ArmPoolHigh];
          armed[ArmPoolHigh] = 1'b0;
        end else begin
          armed[ArmPoolHigh] = 1'b1;
        end
        if (stage_i.low_ok_push) begin
          armed[ArmPoolLow] = 1'b1;
        end
      end
      default: ;
    endcase
    unique case (queue_move)
      LEVEL_UP: begin
        if (stage_i.queue_hit_publish) begin
          wm_o = armed[ArmQueueHigh];
          armed[ArmQueueHigh] = 1'b0;
        end else begin
          armed[ArmQueueHigh] = 1'b1;
        end
      end
      LEVEL_DOWN: begin
        if (stage_i.queue_ok_consume) begin
          armed[ArmQueueHigh] = 1'b1;
        end
      end
      default: ;
    endcase

    // Element or cached buffer handed to the response side
    inject_word_o = stage_i.a.list_desc ? list.head_link
        : 64'(ring.engine_word[GlobalAddrWidth-1:0]);

    // A ring's pool top cache follows every push and is cleared by every pop
    if (stage_i.a.ring_desc) begin
      unique case (pool_move)
        LEVEL_DOWN: ring.engine_word = '0;
        LEVEL_UP: begin
          ring.engine_word = 64'(wdata_o[GlobalAddrWidth-1:0]);
          ring.engine_word[PoolCacheValid] = 1'b1;
        end
        default: ;
      endcase
    end

    // New line in the layout of its descriptor
    ring.tail = tail_new;
    ring.head = head_new;
    ring.pending = pending_new;
    ring.pool_top = top_new;
    ring.armed = armed;
    pool_line.top = top_new;
    pool_line.armed = armed;
    list = aln_list_desc_t'(ring);
    list.head_link = head_link_new;
    list.tail = list_tail_new;
    list.count = count_new;

    if (stage_i.a.pool_desc) begin
      new_line = aln_line_t'(pool_line);
    end else if (stage_i.a.list_desc) begin
      new_line = aln_line_t'(list);
    end else begin
      new_line = aln_line_t'(ring);
    end

    if (change) begin
      done_o.line_write = 1'b1;
      done_o.release_token = 1'b1;
      done_o.line = new_line;
    end

    // A write that is the last work of a core's operation completes through the tracker, and the
    // operation leaves the ordering table now. Without room, and for the engine's own operations,
    // the write keeps the token and leaves its line in the record until the response, so that no
    // later decision on the handle runs ahead of a write that nothing watches.
    if (issue_o && write_o && ctx_o.kind == CTX_WRITE) begin
      if (track_room_i && cmd.src.core != CoreIdxWidth'(EngineSlot)) begin
        done_o.complete = 1'b1;
        done_o.track    = 1'b1;
        done_o.status   = ctx_o.status;
        done_o.result0  = 64'(ctx_o.addr);
        done_o.result1  = 64'(ctx_o.length);
      end else begin
        done_o.line_write = 1'b0;
        done_o.release_token = 1'b0;
        done_o.line = '0;
        ctx_o.hold = change;
      end
    end

    // A held list dequeue takes its line, but for the head, from the record
    ctx_o.lane = addr_o[LaneLsb+:LaneWidth];
    ctx_o.line = (change || list_hold) ? new_line : '0;
  end

endmodule
