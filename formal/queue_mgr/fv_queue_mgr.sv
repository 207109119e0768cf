// Proof harness: one 4-slot ring, or with FV_LIST one list queue of capacity 3, with an embedded
// 4-buffer pool around the queue manager. The queue and the pool may start partly or fully filled,
// so a short bounded run reaches every fill level.
//
// The harness plays the ordering table and descriptor cache for a single handle (one operation
// holds the token, written lines loop back) and the memory as eight words answering in order.
// Shadow models of the ring (a FIFO) and the pool (a stack) are updated when an operation releases
// the token, in token order, and every completion must return the shadow's value. Buffers only
// leave the pool to the harness and come back from it, so the pool conserves them. The list holds
// four nodes that the harness owns and enqueues, and the nodes are conserved the same way.
//
// Memory may answer any access with an error. With Track the harness also plays the completion
// tracker. A completion handed over with a write takes a slot, its write takes the slot's tag, and the slot
// shows open until memory answers it, so later decisions run behind open writes of the handle. An
// access that fails faults the handle, and the harness then dispatches with the faulted flag as the
// descriptor cache does. The shadow checks hold while the handle is not faulted and no tracked
// write has failed. A faulted handle must complete every operation MEM_ERROR without touching its
// line or memory, and an operation dispatched behind a tracked write that fails must complete
// MEM_ERROR.
module fv_queue_mgr
  import aln_pkg::*;
#(
`ifdef FV_LIST
  parameter bit List = 1'b1,
`else
  parameter bit List = 1'b0,
`endif
`ifdef FV_TRACK
  parameter bit Track = 1'b1
`else
  parameter bit Track = 1'b0
`endif
) (
  input logic                      clk_i,
  input logic [31:0]               start_index,
  input logic [3:0][63:0]          initial_buffers,
  input logic [2:0]                initial_count,
  input logic [3:0][63:0]          initial_ring,
  input logic [2:0]                pool_count,
  input logic                      issue,
  input logic [1:0]                choice,
  input logic [63:0]               value,
  input logic [1:0]                held_pick,
  input logic                      mem_error,
  input logic                      mem_wait
);

  localparam int unsigned Slots = 4;
  localparam int unsigned Buffers = 4;
  localparam logic [35:0] RingOffset = 36'h100;
  localparam logic [35:0] PoolOffset = 36'h200;
  localparam logic [35:0] NodeOffset = 36'h300;
  localparam int unsigned Nodes = 4;
  localparam int unsigned ListCapacity = 3;

  // The proof resets for one cycle only, to keep its bound short. The simulation resets for three,
  // because its X checks sample the edge at which reset ends.
`ifdef FORMAL
  localparam logic [1:0] ResetCycles = 2'd1;
`else
  localparam logic [1:0] ResetCycles = 2'd3;
`endif
  logic [1:0] init_q = 2'd0;
  logic rst_ni;
  assign rst_ni = init_q == ResetCycles;
  always_ff @(posedge clk_i) begin
    if (init_q != ResetCycles) init_q <= init_q + 2'd1;
  end

  logic            exec_valid;
  aln_exec_t       exec;
  logic            exec_ready;
  logic            done_valid;
  aln_done_t       done;
  logic            mem_req_valid;
  aln_mem_req_t    mem_req;
  logic            mem_req_ready;
  logic            mem_wdata_valid;
  aln_mem_wdata_t  mem_wdata;
  logic            mem_wdata_ready;
  logic            mem_rsp_valid;
  aln_mem_rsp_t    mem_rsp;
  logic            mem_rsp_ready;
  logic            move_valid;
  aln_move_t       move;
  logic            maint_valid;
  aln_maint_req_t  maint;
  logic            wm_valid;
  logic [CoreIdxWidth-1:0] wm_core;
  aln_gaddr_t      wm_handle;
  logic            err_valid;
  aln_err_t        err;
  aln_track_watch_t watch;
  aln_track_dep_t  take_dep;
  logic            room;

  // Memory response, and the tracker's answer when it is for a tracked write
  logic            rsp_valid_q;
  aln_mem_rsp_t    rsp_q;
  logic            answer;
  logic [TrackEntries-1:0] answer_vec;

  // Every domain reaches all memory, so the proof covers the queue and not the window check
  aln_cfg_t cfg;

  always_comb begin
    cfg = '0;
    for (int d = 0; d < Domains; d++) begin
      cfg.window[d][0] = '{base: '0, limit: '1, rights: '1};
    end
  end

  aln_queue_mgr dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg),
    .exec_valid_i      (exec_valid),
    .exec_i            (exec),
    .exec_ready_o      (exec_ready),
    .done_valid_o      (done_valid),
    .done_o            (done),
    .track_room_i      (room),
    .watch_handle_o    (),
    .watch_i           (watch),
    .take_dep_o        (take_dep),
    .entry_deps_o      (),
    .move_valid_o      (move_valid),
    .move_o            (move),
    .move_ready_i      (1'b1),
    .maint_valid_o     (maint_valid),
    .maint_o           (maint),
    .maint_ready_i     (1'b1),
    .maint_done_i      (1'b0),
    .wm_valid_o        (wm_valid),
    .wm_core_o         (wm_core),
    .wm_handle_o       (wm_handle),
    .mem_req_valid_o   (mem_req_valid),
    .mem_req_o         (mem_req),
    .mem_req_ready_i   (mem_req_ready),
    .mem_wdata_valid_o (mem_wdata_valid),
    .mem_wdata_o       (mem_wdata),
    .mem_wdata_ready_i (mem_wdata_ready),
    .mem_rsp_valid_i   (mem_rsp_valid),
    .mem_rsp_i         (mem_rsp),
    .mem_rsp_ready_o   (mem_rsp_ready),
    .err_valid_o       (err_valid),
    .err_o             (err)
  );

  // Handle line and token
  aln_line_t line_q;
  logic token_busy_q;
  aln_ot_idx_t token_entry_q;
  logic [OtEntries-1:0] entry_busy_q;
  aln_ot_idx_t free_entry;
  logic entry_free;

  always_comb begin
    entry_free = 1'b0;
    free_entry = '0;
    for (int i = OtEntries - 1; i >= 0; i--) begin
      if (!entry_busy_q[i]) begin
        entry_free = 1'b1;
        free_entry = aln_ot_idx_t'(i);
      end
    end
  end

  function automatic aln_line_t initial_line(logic [31:0] index, logic [2:0] count,
                                            logic [2:0] pool);
    aln_ring_desc_t ring;
    aln_list_desc_t list;
    if (List) begin
      list = '0;
      list.kind = DESC_LIST;
      list.capacity = ListCapacity;
      list.pool_base = {12'd0, PoolOffset};
      list.pool_top = 32'(pool);
      // Nodes 0 to count-1 in order, each linking to the next
      list.count = 32'(count);
      if (count != '0) begin
        list.head_link = 64'({NodeOffset[35:5], 2'd0, 3'b000});
        list.tail = aln_gaddr_t'({NodeOffset[35:5], 2'(count - 3'd1), 3'b000});
      end
      list.pool_capacity = Buffers;
      return aln_line_t'(list);
    end
    ring = '0;
    ring.kind = DESC_RING;
    ring.slots_log2 = 5'd2;
    ring.ring_base = {12'd0, RingOffset};
    ring.head = index;
    ring.tail = index + 32'(count);
    ring.pool_base = {12'd0, PoolOffset};
    ring.pool_top = 32'(pool);
    ring.pool_capacity = Buffers;
    return aln_line_t'(ring);
  endfunction

  // Shadow ring, pool and buffers held by the harness
  logic [Slots-1:0][63:0] fifo_q;
  logic [2:0] fifo_count_q;
  logic [Buffers-1:0][63:0] stack_q;
  logic [2:0] stack_count_q;
  logic [Buffers-1:0][63:0] held_q;
  logic [Buffers-1:0] held_valid_q;
  logic [OtEntries-1:0][63:0] expect_q;
  logic [OtEntries-1:0] expect_valid_q;
  aln_opcode_e [OtEntries-1:0] opcode_q;
  logic [2:0] in_flight_pops;
  logic [Nodes-1:0] node_held_q;
  logic [OtEntries-1:0] node_taken_q;
  logic faulted_q;
  logic [OtEntries-1:0] entry_faulted_q, entry_error_q;
  logic write_failed_q;

  // The descriptor cache marks the fault of a failed tracked write this many cycles after it
  localparam int unsigned MarkDelay = 3;
  logic [MarkDelay-1:0] mark_q;

  // Tracked writes that each operation was dispatched behind, and whether one of them failed
  logic [OtEntries-1:0][TrackEntries-1:0] entry_behind_q;
  logic [OtEntries-1:0] entry_doomed_q;

  // First free place for a buffer handed to the harness
  logic [1:0] held_slot;
  always_comb begin
    held_slot = '0;
    for (int i = Buffers - 1; i >= 0; i--) begin
      if (!held_valid_q[i]) held_slot = 2'(i);
    end
  end

  function automatic logic [63:0] node_addr(logic [1:0] index);
    return 64'({NodeOffset[35:5], index, 3'b000});
  endfunction

  aln_opcode_e next_opcode;
  always_comb begin
    unique case (choice)
      2'd0: next_opcode = OP_ENQ_PTR;
      2'd1: next_opcode = OP_DEQ_PTR;
      2'd2: next_opcode = OP_POOL_POP;
      default: next_opcode = OP_POOL_PUSH;
    endcase
  end

  logic dispatch;
  assign dispatch = rst_ni && !exec_valid && !token_busy_q && entry_free && issue
      && !(next_opcode == OP_POOL_PUSH && !held_valid_q[held_pick])
      && !(List && next_opcode == OP_ENQ_PTR && !node_held_q[held_pick]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      exec_valid <= 1'b0;
      exec <= '0;
      token_busy_q <= 1'b0;
      entry_busy_q <= '0;
      line_q <= initial_line(start_index, initial_count, pool_count);
      fifo_count_q <= initial_count;
      for (int i = 0; i < Slots; i++) begin
        fifo_q[i] <= List ? node_addr(2'(i)) : initial_ring[2'(start_index) + 2'(i)];
      end
      stack_q <= initial_buffers;
      stack_count_q <= pool_count;
      held_q <= initial_buffers;
      for (int i = 0; i < Buffers; i++) held_valid_q[i] <= 3'(i) >= pool_count;
      expect_valid_q <= '0;
      for (int i = 0; i < Nodes; i++) node_held_q[i] <= 3'(i) >= initial_count;
      faulted_q <= 1'b0;
      entry_faulted_q <= '0;
      entry_error_q <= '0;
      entry_behind_q <= '0;
      entry_doomed_q <= '0;
    end else begin
      if (done_valid && done.faulted) faulted_q <= 1'b1;
      if (mark_q[MarkDelay-1]) faulted_q <= 1'b1;
      for (int i = 0; i < OtEntries; i++) begin
        entry_behind_q[i] <= entry_behind_q[i] & ~answer_vec;
        if (answer && rsp_q.error && entry_behind_q[i][rsp_q.tag[TrackIdxWidth-1:0]]) begin
          entry_doomed_q[i] <= 1'b1;
        end
      end
      if (mem_rsp_valid && mem_rsp_ready && mem_rsp.error) begin
        entry_error_q[aln_ot_idx_t'(mem_rsp.tag)] <= 1'b1;
      end
      if (exec_valid && exec_ready) begin
        exec_valid <= 1'b0;
      end
      if (done_valid) begin
        if (done.line_write) line_q <= done.line;
        if ((done.release_token || done.complete || done.park) && done.entry == token_entry_q) begin
          token_busy_q <= 1'b0;
        end
        if (done.complete || done.park) entry_busy_q[done.entry] <= 1'b0;

        // Shadow models move in token order, on the done that hands the line on
        if (done.line_write && done.release_token) begin
          unique case (opcode_q[done.entry])
            OP_ENQ_PTR: begin
              fifo_q[fifo_count_q[1:0]] <= exec.op.cmd.operand0;
              fifo_count_q <= fifo_count_q + 3'd1;
            end
            OP_DEQ_PTR: begin
              for (int i = 0; i < Slots - 1; i++) fifo_q[i] <= fifo_q[i+1];
              fifo_count_q <= fifo_count_q - 3'd1;
              expect_q[done.entry] <= fifo_q[0];
              expect_valid_q[done.entry] <= 1'b1;
            end
            OP_POOL_POP: begin
              stack_count_q <= stack_count_q - 3'd1;
              expect_q[done.entry] <= stack_q[stack_count_q[1:0]-2'd1];
              expect_valid_q[done.entry] <= 1'b1;
            end
            default: begin
              stack_q[stack_count_q[1:0]] <= exec.op.cmd.operand0;
              stack_count_q <= stack_count_q + 3'd1;
            end
          endcase
        end

        // A popped buffer goes to the harness
        if (done.complete && opcode_q[done.entry] == OP_POOL_POP && done.status == ST_OK) begin
          held_valid_q[held_slot] <= 1'b1;
          held_q[held_slot] <= done.result0;
        end
        if (done.complete) expect_valid_q[done.entry] <= 1'b0;

        // Nodes come back from a dequeue, and from an enqueue that did not take them
        if (List && done.complete && opcode_q[done.entry] == OP_DEQ_PTR && done.status == ST_OK)
        begin
          node_held_q[done.result0[4:3]] <= 1'b1;
        end
        if (List && opcode_q[done.entry] == OP_ENQ_PTR && done.line_write && done.release_token)
        begin
          node_taken_q[done.entry] <= 1'b1;
        end
        if (List && opcode_q[done.entry] == OP_ENQ_PTR && (done.park || done.complete)
            && !node_taken_q[done.entry] && !(done.line_write && done.release_token)) begin
          node_held_q[exec.op.cmd.operand0[4:3]] <= 1'b1;
        end
      end
      if (dispatch) begin
        exec_valid <= 1'b1;
        exec <= '0;
        exec.op.entry <= free_entry;
        exec.op.phase <= PHASE_FIRST;
        exec.op.cmd.opcode <= next_opcode;
        exec.op.cmd.handle <= 48'h1000;
        if (next_opcode == OP_POOL_PUSH) begin
          exec.op.cmd.operand0 <= held_q[held_pick];
        end else if (List && next_opcode == OP_ENQ_PTR) begin
          exec.op.cmd.operand0 <= node_addr(held_pick);
        end else begin
          exec.op.cmd.operand0 <= value;
        end
        exec.line_valid <= 1'b1;
        exec.faulted <= faulted_q;
        exec.line <= line_q;
        entry_faulted_q[free_entry] <= faulted_q;
        entry_error_q[free_entry] <= 1'b0;
        entry_behind_q[free_entry] <= watch.open;
        entry_doomed_q[free_entry] <= watch.failed;
        token_busy_q <= 1'b1;
        token_entry_q <= free_entry;
        entry_busy_q[free_entry] <= 1'b1;
        opcode_q[free_entry] <= next_opcode;
        if (next_opcode == OP_POOL_PUSH) held_valid_q[held_pick] <= 1'b0;
        if (List && next_opcode == OP_ENQ_PTR) node_held_q[held_pick] <= 1'b0;
        node_taken_q[free_entry] <= 1'b0;
      end

    end
  end

  // Memory: eight words, in order, one access at a time. A tracked write may wait up to 3 cycles
  // for its data beat to be taken, so that later decisions run while it is out. Other accesses and
  // longer waits made the bound too slow for make formal.
  logic [Slots-1:0][63:0] ring_mem_q;
  logic [Buffers-1:0][63:0] pool_mem_q;
  logic [Nodes-1:0][63:0] node_mem_q;
  logic write_owed_q;
  aln_mem_req_t write_req_q;
  logic [1:0] word_index;
  logic req_tracked, rsp_tracked;

  // Order of the tracker slots whose writes have not left the queue manager yet
  logic [TrackEntries-1:0][TrackIdxWidth-1:0] order_q;
  logic [TrackIdxWidth:0] order_count_q;

  // A tracked write waits until its slot is taken, and its response ends in the tracker
  assign req_tracked = mem_req.write && mem_req.tag[TrackTagBit];
  assign rsp_tracked = rsp_q.write && rsp_q.tag[TrackTagBit];
  assign mem_rsp_valid = rsp_valid_q && !rsp_tracked;
  assign mem_rsp = rsp_q;

  assign word_index = mem_req.addr[4:3];
  assign mem_req_ready = !rsp_valid_q && !write_owed_q && !(req_tracked && order_count_q == '0);
  logic [1:0] waited_q;
  assign mem_wdata_ready = write_owed_q
      && !(mem_wait && write_req_q.tag[TrackTagBit] && waited_q != 2'd3);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pool_mem_q <= initial_buffers;
      ring_mem_q <= initial_ring;
      for (int i = 0; i < Nodes; i++) node_mem_q[i] <= node_addr(2'(i + 1));
      write_owed_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      waited_q <= '0;
    end else begin
      if (write_owed_q && !mem_wdata_ready) waited_q <= waited_q + 2'd1;
      if (mem_wdata_valid && mem_wdata_ready) waited_q <= '0;
      if (rsp_valid_q && (rsp_tracked || mem_rsp_ready)) rsp_valid_q <= 1'b0;
      if (mem_req_valid && mem_req_ready) begin
        if (mem_req.write) begin
          write_owed_q <= 1'b1;
          write_req_q <= mem_req;
          if (req_tracked) begin
            write_req_q.tag <= '0;
            write_req_q.tag[TrackTagBit] <= 1'b1;
            write_req_q.tag[TrackIdxWidth-1:0] <= order_q[0];
          end
        end else begin
          rsp_valid_q <= 1'b1;
          rsp_q <= '0;
          rsp_q.tag <= mem_req.tag;
          rsp_q.last <= 1'b1;
          rsp_q.error <= mem_error;
          if (mem_req.addr[35:8] == PoolOffset[35:8]) begin
            rsp_q.data <= {(DataWidth / 64) {pool_mem_q[word_index]}};
          end else if (mem_req.addr[35:8] == NodeOffset[35:8]) begin
            rsp_q.data <= {(DataWidth / 64) {node_mem_q[word_index]}};
          end else begin
            rsp_q.data <= {(DataWidth / 64) {ring_mem_q[word_index]}};
          end
        end
      end
      if (mem_wdata_valid && mem_wdata_ready) begin
        write_owed_q <= 1'b0;
        rsp_valid_q <= 1'b1;
        rsp_q <= '0;
        rsp_q.write <= 1'b1;
        rsp_q.tag <= write_req_q.tag;
        rsp_q.last <= 1'b1;
        rsp_q.error <= mem_error;
        if (mem_error) begin
          // A failed write leaves the word as it was
        end else if (write_req_q.addr[35:8] == PoolOffset[35:8]) begin
          pool_mem_q[write_req_q.addr[4:3]] <= mem_wdata.data[63:0];
        end else if (write_req_q.addr[35:8] == NodeOffset[35:8]) begin
          node_mem_q[write_req_q.addr[4:3]] <= mem_wdata.data[63:0];
        end else begin
          ring_mem_q[write_req_q.addr[4:3]] <= mem_wdata.data[63:0];
        end
      end
    end
  end

  // Completion tracker. A slot is taken by a completion handed over, and one with a write stays
  // open until memory answers that write. An answered slot frees in the next cycle, as when its
  // result is picked at once. A failed one lingers until the descriptor cache has marked the fault
  // and the operation that held the token at the mark has given it up. Room and the mark follow
  // the tracker exactly, because free choices there made the bound too slow for make formal.
  // Without Track the tracker never has room, so no completion is handed over and every write
  // keeps its token until it is answered. One ring proof runs so, to 23 cycles, and a second one
  // runs with Track to 17, because with the tracker each cycle of the bound takes about twice as
  // long as the one before.
  localparam int unsigned RoomMargin = 2;
  logic [TrackEntries-1:0] slot_busy_q, slot_answered_q, slot_error_q;
  logic [TrackEntries-1:0] free_vec;
  logic [TrackIdxWidth-1:0] take_slot;
  logic track_take, linger_over;
  logic [$clog2(OtEntries + 1)-1:0] reserved_q;

  assign track_take = rst_ni && done_valid && done.complete && done.track;
  assign answer = rsp_valid_q && rsp_tracked;
  assign answer_vec = answer ? (TrackEntries'(1) << rsp_q.tag[TrackIdxWidth-1:0]) : '0;
  assign linger_over = faulted_q && !(token_busy_q && !entry_faulted_q[token_entry_q]);
  assign free_vec = slot_busy_q & slot_answered_q & (linger_over ? '1 : ~slot_error_q);
  assign room = Track && 32'($countones(~slot_busy_q)) >= RoomMargin + 32'(reserved_q);

  always_comb begin
    take_slot = '0;
    for (int k = TrackEntries - 1; k >= 0; k--) begin
      if (!slot_busy_q[k]) take_slot = TrackIdxWidth'(k);
    end
  end

  always_comb begin
    watch = '0;
    for (int k = 0; k < TrackEntries; k++) begin
      watch.open[k] = slot_busy_q[k] && !slot_answered_q[k] && !answer_vec[k];
      if (slot_busy_q[k] && (slot_error_q[k] || (answer_vec[k] && rsp_q.error))) begin
        watch.failed = 1'b1;
      end
    end
    watch.answer = answer;
    watch.answer_slot = rsp_q.tag[TrackIdxWidth-1:0];
    watch.answer_error = rsp_q.error;
    watch.take_slot = take_slot;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_answered_q <= '0;
      slot_error_q <= '0;
      order_count_q <= '0;
      reserved_q <= '0;
      mark_q <= '0;
      write_failed_q <= 1'b0;
    end else begin
      logic [TrackEntries-1:0][TrackIdxWidth-1:0] order_next;
      logic [TrackIdxWidth:0] count_next;

      slot_busy_q <= slot_busy_q & ~free_vec;
      slot_answered_q <= slot_answered_q | answer_vec;
      mark_q <= {mark_q[MarkDelay-2:0], answer && rsp_q.error};
      if (answer && rsp_q.error) begin
        slot_error_q[rsp_q.tag[TrackIdxWidth-1:0]] <= 1'b1;
        write_failed_q <= 1'b1;
      end
      if (track_take) begin
        slot_busy_q[take_slot] <= 1'b1;
        slot_answered_q[take_slot] <= take_dep.no_write;
        slot_error_q[take_slot] <= 1'b0;
      end

      // Slots in the order their writes leave
      order_next = order_q;
      count_next = order_count_q;
      if (mem_req_valid && mem_req_ready && req_tracked) begin
        for (int i = 0; i < TrackEntries - 1; i++) order_next[i] = order_q[i+1];
        count_next = count_next - 1'b1;
      end
      if (track_take && !take_dep.no_write) begin
        order_next[count_next[TrackIdxWidth-1:0]] = take_slot;
        count_next = count_next + 1'b1;
      end
      order_q <= order_next;
      order_count_q <= count_next;

      if (take_dep.reserve && !take_dep.unreserve) reserved_q <= reserved_q + 1'b1;
      if (take_dep.unreserve && !take_dep.reserve) reserved_q <= reserved_q - 1'b1;
    end
  end


  // Environment: the pool starts with distinct buffers on the home tile (tile 0), taken while
  // reset is asserted
  logic distinct_buffers;
  always_comb begin
    distinct_buffers = 1'b1;
    for (int i = 0; i < Buffers; i++) begin
      if (initial_buffers[i][63:MemAddrWidth] != '0) distinct_buffers = 1'b0;
      for (int j = i + 1; j < Buffers; j++) begin
        if (initial_buffers[i] == initial_buffers[j]) distinct_buffers = 1'b0;
      end
    end
  end

  DistinctBuffers_M: assume property (@(posedge clk_i) rst_ni || distinct_buffers);

  // The ring may start with up to four elements, the list with up to three nodes, and the pool with
  // any number of its buffers
  InitialCount_M: assume property (@(posedge clk_i)
      rst_ni || (initial_count <= (List ? 3'(ListCapacity) : 3'(Slots))
      && pool_count <= 3'(Buffers)));

  always_comb begin
    in_flight_pops = '0;
    for (int i = 0; i < OtEntries; i++) begin
      if (entry_busy_q[i] && opcode_q[i] == OP_POOL_POP && expect_valid_q[i]) begin
        in_flight_pops = in_flight_pops + 3'd1;
      end
    end
  end

  // Properties, the shadow checks while the handle is not faulted
  logic check;
  assign check = rst_ni && !faulted_q && !write_failed_q && !(done_valid && done.faulted);

  aln_ring_desc_t ring_view;
  assign ring_view = aln_ring_desc_t'(line_q);

  logic result_check;
  assign result_check = done_valid && done.complete && expect_valid_q[done.entry];

  aln_list_desc_t list_view;
  assign list_view = aln_list_desc_t'(line_q);

  // No pointer lost or duplicated and FIFO order: every dequeue returns the oldest enqueued value
  DequeueOrder_A: assert property (@(posedge clk_i)
      !(check && !List && result_check && opcode_q[done.entry] == OP_DEQ_PTR)
      || (done.status == ST_OK && done.result0 == expect_q[done.entry]));

  // The ring holds exactly the values the shadow holds
  RingCount_A: assert property (@(posedge clk_i)
      !check || List || token_busy_q || ring_view.tail - ring_view.head == 32'(fifo_count_q));

  // A list dequeue completes with the line that takes its element off, and returns the oldest node
  ListDequeueOrder_A: assert property (@(posedge clk_i)
      !(check && List && done_valid && done.complete && opcode_q[done.entry] == OP_DEQ_PTR)
      || (done.status == ST_OK && done.line_write && done.release_token && fifo_count_q != '0
      && done.result0 == fifo_q[0]) || (done.status == ST_EMPTY && fifo_count_q == '0)
      || (done.status == ST_MEM_ERROR && !done.line_write));

  // The list holds exactly the nodes the shadow holds, and no node is lost or held twice
  ListCount_A: assert property (@(posedge clk_i)
      !check || !List || token_busy_q || list_view.count == 32'(fifo_count_q));

  NodesConserved_A: assert property (@(posedge clk_i)
      !check || !List || token_busy_q || 32'(fifo_count_q) + 32'($countones(node_held_q))
      == Nodes);

  ListEnds_A: assert property (@(posedge clk_i)
      !check || !List || token_busy_q || fifo_count_q == '0
      || (list_view.head_link == fifo_q[0]
      && 64'(list_view.tail) == fifo_q[fifo_count_q[1:0]-2'd1]));

  // Nothing refused for room below the capacity
  ListFull_A: assert property (@(posedge clk_i)
      !(check && List && done_valid && done.park && done.status == ST_FULL
      && opcode_q[done.entry] == OP_ENQ_PTR) || fifo_count_q == 3'(ListCapacity));

  // A pool pop returns the buffer on top of the shadow stack
  PoolPopValue_A: assert property (@(posedge clk_i)
      !(check && result_check && opcode_q[done.entry] == OP_POOL_POP)
      || (done.status == ST_OK && done.result0 == expect_q[done.entry]));

  // Buffers are conserved between the pool, operations in flight and the harness
  PoolConserved_A: assert property (@(posedge clk_i)
      !check || token_busy_q || 32'(stack_count_q) + 32'(in_flight_pops)
      + 32'($countones(held_valid_q)) == Buffers);

  PoolTop_A: assert property (@(posedge clk_i)
      !check || token_busy_q || ring_view.pool_top == 32'(stack_count_q));

  // Nothing refused for space that the shadow says is there
  NoSpuriousFull_A: assert property (@(posedge clk_i)
      !(check && !List && done_valid && done.park) || (done.status == ST_FULL ? fifo_count_q == 3'(Slots)
      || stack_count_q == 3'(Buffers) : fifo_count_q == 3'd0 || stack_count_q == 3'd0));

  OneDonePerCycle_A: assert property (@(posedge clk_i)
      !(rst_ni && done_valid) || entry_busy_q[done.entry]);

  NoMoves_A: assert property (@(posedge clk_i) !(rst_ni && (move_valid || maint_valid)));

  // A failed access completes its operation MEM_ERROR, and on a ring it faults the handle
  ErrorCompletes_A: assert property (@(posedge clk_i)
      !(rst_ni && done_valid && done.complete && entry_error_q[done.entry])
      || (done.status == ST_MEM_ERROR && (List || done.faulted)));

  // A faulted handle completes every operation MEM_ERROR, with no line write and no access
  FaultedCompletes_A: assert property (@(posedge clk_i)
      !(rst_ni && done_valid && entry_faulted_q[done.entry])
      || (done.complete && done.status == ST_MEM_ERROR && !done.line_write));

  FaultedNoAccess_A: assert property (@(posedge clk_i)
      !(rst_ni && mem_req_valid && !req_tracked && entry_busy_q[aln_ot_idx_t'(mem_req.tag)])
      || !entry_faulted_q[aln_ot_idx_t'(mem_req.tag)]);

  // A tracked write is checked when its completion takes the slot, because its entry is free by the
  // time the write leaves
  FaultedNoTrackedWrite_A: assert property (@(posedge clk_i)
      !(track_take && !take_dep.no_write) || !entry_faulted_q[done.entry]);

  // A completion handed over finds a free slot
  TrackTakeFree_A: assert property (@(posedge clk_i) !track_take || slot_busy_q != '1);

  // Order after a failing write: an operation dispatched behind a tracked write that fails
  // completes MEM_ERROR, here or through the tracker
  DoomedCompletes_A: assert property (@(posedge clk_i)
      !(rst_ni && done_valid && done.complete && !done.track && (entry_doomed_q[done.entry]
      || (answer && rsp_q.error && entry_behind_q[done.entry][rsp_q.tag[TrackIdxWidth-1:0]])))
      || done.status == ST_MEM_ERROR);

  // Deepest shadow states: a full ring or list, an empty pool, and a pop after a push back
  logic pushed_back_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushed_back_q <= 1'b0;
    end else if (done_valid && done.complete && opcode_q[done.entry] == OP_POOL_PUSH
                 && done.status == ST_OK) begin
      pushed_back_q <= 1'b1;
    end
  end

  // A dequeue that takes an element enqueued after reset, the longest sequence the bound must reach
  logic started_empty_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) started_empty_q <= initial_count == '0;
  end

  EnqueueDequeue_C: cover property (@(posedge clk_i)
      check && started_empty_q && done_valid && done.complete && opcode_q[done.entry] == OP_DEQ_PTR
      && done.status == ST_OK);
  // A list enqueue that links its node behind an older one, then the dequeue of that node. Only
  // the list covers it, because a ring needs no link and is measured by the cover above.
  logic linked_valid_q;
  logic [63:0] linked_node_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      linked_valid_q <= 1'b0;
    end else if (done_valid && done.line_write && done.release_token && !linked_valid_q
                 && opcode_q[done.entry] == OP_ENQ_PTR && fifo_count_q != '0) begin
      linked_valid_q <= 1'b1;
      linked_node_q  <= exec.op.cmd.operand0;
    end
  end

  if (List) begin : gen_linked_cover
    LinkedDequeue_C: cover property (@(posedge clk_i)
        check && linked_valid_q && done_valid && done.complete
        && opcode_q[done.entry] == OP_DEQ_PTR && done.status == ST_OK
        && done.result0 == linked_node_q);
  end
  QueueFull_C: cover property (@(posedge clk_i)
      check && !token_busy_q && fifo_count_q == (List ? 3'(ListCapacity) : 3'(Slots)));
  PoolEmpty_C: cover property (@(posedge clk_i) check && !token_busy_q && stack_count_q == '0);
  FullDequeue_C: cover property (@(posedge clk_i)
      check && done_valid && done.complete && opcode_q[done.entry] == OP_DEQ_PTR
      && done.status == ST_OK && fifo_count_q == (List ? 3'(ListCapacity - 1) : 3'(Slots - 1)));
  PopAfterPush_C: cover property (@(posedge clk_i)
      check && pushed_back_q && result_check && opcode_q[done.entry] == OP_POOL_POP);

  // Decisions behind an open tracked write, and one behind a write that then fails
  OpenWriteDecision_C: cover property (@(posedge clk_i)
      check && done_valid && done.complete && watch.open != '0);
  DoomedDecision_C: cover property (@(posedge clk_i)
      rst_ni && done_valid && done.complete && !done.track && entry_doomed_q[done.entry]);

  // A dequeue that returns the element of an enqueue whose completion went to the tracker
  logic tracked_valid_q;
  logic [63:0] tracked_value_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked_valid_q <= 1'b0;
    end else if (track_take && !take_dep.no_write && !tracked_valid_q
                 && opcode_q[done.entry] == OP_ENQ_PTR) begin
      tracked_valid_q <= 1'b1;
      tracked_value_q <= exec.op.cmd.operand0;
    end
  end

  TrackedDequeue_C: cover property (@(posedge clk_i)
      check && started_empty_q && tracked_valid_q && done_valid && done.complete
      && opcode_q[done.entry] == OP_DEQ_PTR && done.status == ST_OK
      && done.result0 == tracked_value_q);

  // A write that keeps its token for want of room, and a completion without a write that waits in
  // the tracker behind open writes
  TokenKept_C: cover property (@(posedge clk_i)
      check && done_valid && done.complete && !done.track && opcode_q[done.entry] == OP_ENQ_PTR
      && done.status == ST_OK);
  CompletionWaits_C: cover property (@(posedge clk_i) check && track_take && take_dep.no_write);

endmodule
