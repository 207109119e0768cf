// Graph copy, writeback and invalidate
//
// Graph operations wait in a four-entry queue and release their handle's token as soon as they are
// taken. We run one traversal at a time. A copy sends GRAPH_RECV to the destination pool, walks
// the graph once to number the objects while the destination answers, and rewrites them into the
// scratch region once the buffer grant names the buffer. The length notice then tells the
// destination how much to grant, and each chunk grant goes on to the payload mover as it comes.
// A grant outside the copy's phase, such as one left over from before a reset, is dropped and
// logged.
module aln_graph_copy
  import aln_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_cfg_t  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      exec_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_exec_t exec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      exec_ready_o,
    output logic      done_valid_o,
    output aln_done_t done_o,
    output logic      room_o,

    output logic        eng_cmd_valid_o,
    output aln_cmd_t    eng_cmd_o,
    input  logic        eng_cmd_ready_i,
    input  logic        eng_result_valid_i,
    input  aln_result_t eng_result_i,

    input  logic       grant_valid_i,
    input  aln_grant_t grant_i,
    output logic       grant_ready_o,

    output logic           move_valid_o,
    output aln_graph_job_t move_o,
    input  logic           move_ready_i,
    input  logic           move_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_move_done_t move_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           maint_valid_o,
    output aln_maint_req_t maint_o,
    input  logic           maint_ready_i,
    input  logic           maint_done_i,

    output logic           mem_req_valid_o,
    output aln_mem_req_t   mem_req_o,
    input  logic           mem_req_ready_i,
    output logic           mem_wdata_valid_o,
    output aln_mem_wdata_t mem_wdata_o,
    input  logic           mem_wdata_ready_i,
    input  logic           mem_rsp_valid_i,
    input  aln_mem_rsp_t   mem_rsp_i,
    output logic           mem_rsp_ready_o,

    output logic     err_valid_o,
    output aln_err_t err_o
);

  `include "aln_assert.svh"

  localparam int unsigned QueueDepth = EngineCmds;
  localparam int unsigned QueueIdxWidth = $clog2(QueueDepth);
  localparam int unsigned DomIdxWidth = (Domains > 1) ? $clog2(Domains) : 1;
  localparam int unsigned ChunkDepth = 2;

  typedef logic [QueueIdxWidth-1:0] queue_idx_t;

  typedef enum logic [3:0] {
    C_IDLE        = 4'd0,
    C_DISCOVER    = 4'd1,
    C_WAIT_GRANT  = 4'd2,
    C_REWRITE     = 4'd3,
    C_MOVE        = 4'd4,
    C_MOVE_WAIT   = 4'd5,
    C_WAIT_RESULT = 4'd6,
    C_FINISH      = 4'd7
  } copy_state_e;

  // Operation queue
  aln_op_t [QueueDepth-1:0] queue_q;
  queue_idx_t write_idx_q, read_idx_q;
  logic [QueueIdxWidth:0] queue_count_q;
  logic accept, retire;
  logic release_q;
  aln_ot_idx_t release_entry_q;

  assign room_o = (queue_count_q != (QueueIdxWidth + 1)'(QueueDepth));
  assign exec_ready_o = room_o && !release_q;
  assign accept = exec_valid_i && exec_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      write_idx_q <= '0;
      read_idx_q <= '0;
      queue_count_q <= '0;
      release_q <= 1'b0;
      release_entry_q <= '0;
    end else begin
      if (accept) begin
        queue_q[write_idx_q] <= exec_i.op;
        write_idx_q <= write_idx_q + 1'b1;
      end
      if (retire) begin
        read_idx_q <= read_idx_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QueueIdxWidth + 1)'(accept) - (QueueIdxWidth + 1)'(retire);
      release_q <= accept;
      release_entry_q <= exec_i.op.entry;
    end
  end

  // Current operation, of which only some fields are read
  copy_state_e state_q, state_d;
  /* verilator lint_off UNUSEDSIGNAL */
  aln_op_t op_q;
  logic is_copy_q;
  logic cmd_pending_q;
  logic grant_seen_q, result_seen_q;
  aln_grant_t grant_q;
  aln_result_t result_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic abort_q;
  aln_status_e status_q;
  logic remote_q;
  logic [31:0] used_q, lines_q;
  aln_gaddr_t fault_addr_q;

  logic buffer_grant, notice_go;

  // Walk
  logic walk_start, walk_rewrite, walk_busy, walk_done;
  aln_status_e walk_status;
  logic [31:0] walk_used, walk_lines;
  aln_gaddr_t walk_fault_addr;
  logic walk_write_error, write_error_q;
  aln_window_t [WindowsPerDomain-1:0] windows;
  aln_op_t head_op;
  logic oversize;

  assign oversize = (walk_used > 32'(grant_q.total));

  assign head_op  = queue_q[read_idx_q];
  assign windows  = cfg_i.window[DomIdxWidth'(op_q.cmd.domain)];
  logic launch, rewrite_start;

  assign launch = (state_q == C_IDLE) && (queue_count_q != '0) && !walk_busy;
  assign rewrite_start = (state_q == C_WAIT_GRANT) && grant_seen_q && (status_q == ST_OK)
                         && !oversize;
  assign walk_start = launch || rewrite_start;
  assign walk_rewrite = (state_q == C_WAIT_GRANT);

  aln_graph_walk u_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tile_id_i(tile_id_i),
      .scratch_base_i(cfg_i.scratch_base),
      .scratch_bytes_i(cfg_i.scratch_bytes),
      .windows_i(windows),
      .start_i(walk_start),
      .rewrite_i(walk_rewrite),
      .root_i(head_op.cmd.handle),
      .table_i(head_op.cmd.operand1[GlobalAddrWidth-1:0]),
      .dst_base_i(grant_q.dst_addr),
      .writeback_first_i(head_op.cmd.opcode == OP_GRAPH_COPY && head_op.cmd.operand2[0]),
      .maint_each_i(head_op.cmd.opcode != OP_GRAPH_COPY),
      .maint_op_i((head_op.cmd.opcode == OP_GRAPH_INVALIDATE) ? L2_INVALIDATE : L2_WRITEBACK),
      .entry_i(head_op.entry),
      .busy_o(walk_busy),
      .done_o(walk_done),
      .status_o(walk_status),
      .used_o(walk_used),
      .lines_o(walk_lines),
      .fault_addr_o(walk_fault_addr),
      .write_error_o(walk_write_error),
      .maint_valid_o(maint_valid_o),
      .maint_o(maint_o),
      .maint_ready_i(maint_ready_i),
      .maint_done_i(maint_done_i),
      .mem_req_valid_o(mem_req_valid_o),
      .mem_req_o(mem_req_o),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_wdata_valid_o(mem_wdata_valid_o),
      .mem_wdata_o(mem_wdata_o),
      .mem_wdata_ready_i(mem_wdata_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i(mem_rsp_i),
      .mem_rsp_ready_o(mem_rsp_ready_o)
  );

  // Sequencing

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      C_IDLE: begin
        if (launch) begin
          state_d = C_DISCOVER;
        end
      end
      C_DISCOVER: begin
        if (walk_done) begin
          state_d = is_copy_q ? C_WAIT_GRANT : C_FINISH;
        end
      end
      C_WAIT_GRANT: begin
        if (grant_seen_q) begin
          state_d = (status_q != ST_OK || oversize) ? C_MOVE : C_REWRITE;
        end else if (result_seen_q) begin
          state_d = C_FINISH;
        end
      end
      C_REWRITE: begin
        if (walk_done) begin
          state_d = C_MOVE;
        end
      end
      C_MOVE: begin
        if (notice_go) begin
          state_d = C_MOVE_WAIT;
        end
      end
      C_MOVE_WAIT: begin
        if (move_done_valid_i) begin
          state_d = C_WAIT_RESULT;
        end
      end
      C_WAIT_RESULT: begin
        if (result_seen_q) begin
          state_d = C_FINISH;
        end
      end
      C_FINISH: begin
        if (!release_q) begin
          state_d = C_IDLE;
        end
      end
      default: state_d = C_IDLE;
    endcase
  end

  assign retire = (state_q == C_FINISH) && !release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= C_IDLE;
      op_q <= '0;
      is_copy_q <= 1'b0;
      cmd_pending_q <= 1'b0;
      grant_seen_q <= 1'b0;
      result_seen_q <= 1'b0;
      grant_q <= '0;
      result_q <= '0;
      abort_q <= 1'b0;
      status_q <= ST_OK;
      remote_q <= 1'b0;
      used_q <= '0;
      lines_q <= '0;
      fault_addr_q <= '0;
      write_error_q <= 1'b0;
    end else begin
      state_q <= state_d;

      if (launch) begin
        op_q <= head_op;
        is_copy_q <= (head_op.cmd.opcode == OP_GRAPH_COPY);
        cmd_pending_q <= (head_op.cmd.opcode == OP_GRAPH_COPY);
        grant_seen_q <= 1'b0;
        result_seen_q <= 1'b0;
        abort_q <= 1'b0;
        status_q <= ST_OK;
        remote_q <= 1'b0;
        write_error_q <= 1'b0;
      end else if (cmd_pending_q && eng_cmd_ready_i) begin
        cmd_pending_q <= 1'b0;
      end

      if (buffer_grant && state_q != C_IDLE) begin
        grant_seen_q <= 1'b1;
        grant_q <= grant_i;
      end
      if (eng_result_valid_i && state_q != C_IDLE) begin
        result_seen_q <= 1'b1;
        result_q <= eng_result_i;
      end

      if (state_q == C_DISCOVER && walk_done) begin
        status_q <= walk_status;
        used_q <= walk_used;
        lines_q <= walk_lines;
        fault_addr_q <= walk_fault_addr;
        write_error_q <= walk_write_error;
      end

      // A failed walk still sends an empty last packet, so the destination returns its buffer
      if (state_q == C_WAIT_GRANT && grant_seen_q) begin
        abort_q <= (status_q != ST_OK) || oversize;
        if (status_q == ST_OK && oversize) begin
          status_q <= ST_GRAPH_SIZE;
        end
      end
      if (state_q == C_WAIT_GRANT && !grant_seen_q && result_seen_q && status_q == ST_OK) begin
        status_q <= result_q.status;
      end
      if (state_q == C_REWRITE && walk_done && walk_status != ST_OK) begin
        abort_q <= 1'b1;
        status_q <= walk_status;
        fault_addr_q <= walk_fault_addr;
        write_error_q <= walk_write_error;
      end
      if (state_q == C_MOVE_WAIT && move_done_valid_i && move_done_i.error
          && status_q == ST_OK) begin
        status_q <= ST_MEM_ERROR;
      end
      // A failure after the chunks left was logged where it happened, by the stream that read the
      // chunk or by the destination that wrote it, so we take its status without a record of our own
      if (state_q == C_WAIT_RESULT && result_seen_q && status_q == ST_OK) begin
        status_q <= result_q.status;
        remote_q <= 1'b1;
      end
    end
  end

  // Engine command to the destination pool
  assign eng_cmd_valid_o = cmd_pending_q;

  always_comb begin
    eng_cmd_o = '0;
    eng_cmd_o.opcode = OP_GRAPH_RECV;
    eng_cmd_o.handle = op_q.cmd.operand0[GlobalAddrWidth-1:0];
    eng_cmd_o.operand0 = 64'(cfg_i.scratch_base);
    eng_cmd_o.domain = op_q.cmd.domain;
    eng_cmd_o.src = '{tile: tile_id_i, core: CoreIdxWidth'(EngineSlot)};
    eng_cmd_o.slot = SlotWidth'(read_idx_q);
  end

  // Chunk grants wait here for a stream context. They come only after the length notice has
  // left, so the notice never waits behind one.
  logic chunk_grant, chunk_full, chunk_empty, chunk_pop;
  logic buffer_fits, chunk_fits, grant_drop;
  aln_grant_t chunk_head;
  // The chunk queue's fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ChunkDepth+1)-1:0] chunk_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Grants that fit the running copy's phase. The engine slot takes a grant whenever its GRAPH_RECV
  // is out, so a chunk grant left over from a copy before a reset can meet a new copy here.
  assign buffer_fits = (state_q != C_IDLE) && is_copy_q && !grant_seen_q
                       && (grant_i.slot == SlotWidth'(read_idx_q));
  assign chunk_fits = (state_q == C_MOVE_WAIT || state_q == C_WAIT_RESULT) && is_copy_q && !abort_q
                      && (grant_i.xfer_id == grant_q.xfer_id)
                      && (grant_i.slot == SlotWidth'(read_idx_q));

  assign buffer_grant = grant_valid_i && (grant_i.bytes == '0) && buffer_fits;
  assign chunk_grant = grant_valid_i && (grant_i.bytes != '0) && chunk_fits && !chunk_full;
  assign grant_drop = grant_valid_i && ((grant_i.bytes == '0) ? !buffer_fits : !chunk_fits);
  assign grant_ready_o = (grant_i.bytes == '0) || !chunk_fits || !chunk_full;
  assign chunk_pop = !chunk_empty && move_ready_i;

  aln_fifo #(
      .Width($bits(aln_grant_t)),
      .Depth(ChunkDepth)
  ) u_chunks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (chunk_grant),
      .data_i (grant_i),
      .full_o (chunk_full),
      .pop_i  (chunk_pop),
      .data_o (chunk_head),
      .empty_o(chunk_empty),
      .count_o(chunk_count)
  );

  // Jobs to the mover: chunk grants as they are, else the answer to the buffer grant
  assign notice_go = (state_q == C_MOVE) && chunk_empty && move_ready_i;
  assign move_valid_o = !chunk_empty || (state_q == C_MOVE);

  always_comb begin
    move_o = '0;
    move_o.domain = op_q.cmd.domain;
    if (!chunk_empty) begin
      move_o.grant = chunk_head;
      move_o.grant.dst = op_q.cmd.src;
    end else begin
      move_o.grant.dst = op_q.cmd.src;
      move_o.grant.slot = SlotWidth'(read_idx_q);
      move_o.grant.dst_addr = grant_q.dst_addr;
      move_o.grant.total = abort_q ? '0 : used_q[XferLenWidth-1:0];
      move_o.grant.last = abort_q;
      move_o.grant.xfer_id = grant_q.xfer_id;
    end
  end

  // Token release on accept, completion at the end
  logic finish;

  assign finish = (state_q == C_FINISH) && !release_q;
  assign done_valid_o = release_q || finish;

  always_comb begin
    done_o = '0;
    done_o.status = ST_OK;
    done_o.wait_list = WAIT_ENQ;
    if (release_q) begin
      done_o.entry = release_entry_q;
      done_o.release_token = 1'b1;
    end else begin
      done_o.entry = op_q.entry;
      done_o.complete = 1'b1;
      done_o.status = status_q;
      if (is_copy_q) begin
        done_o.result0 = (status_q == ST_OK) ? 64'(grant_q.dst_addr) : '0;
        done_o.result1 = (status_q == ST_OK) ? 64'(used_q) : '0;
      end else begin
        done_o.result0 = 64'(lines_q);
      end
    end
  end

  // Error log. A dropped grant is logged as a bad packet to the engine slot, and waits for a
  // cycle in which no copy reports its failure.
  logic finish_err;
  logic [1:0] drops_waiting_q;

  assign finish_err = finish && status_q != ST_OK && status_q != ST_EMPTY && !remote_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o <= '0;
      drops_waiting_q <= '0;
    end else begin
      err_valid_o <= finish_err || grant_drop || (drops_waiting_q != '0);
      if (finish_err) begin
        err_o.code <= (status_q != ST_MEM_ERROR) ? ERR_GRAPH
                      : write_error_q ? ERR_MEM_WRITE : ERR_MEM_READ;
        err_o.src <= op_q.cmd.src;
        err_o.opcode <= op_q.cmd.opcode;
        err_o.addr <= fault_addr_q;
        drops_waiting_q <= drops_waiting_q + 2'(grant_drop);
      end else begin
        err_o.code <= ERR_BAD_PACKET;
        err_o.src <= '{tile: tile_id_i, core: CoreIdxWidth'(EngineSlot)};
        err_o.opcode <= OP_GRAPH_RECV;
        err_o.addr <= '0;
        if (!grant_drop && drops_waiting_q != '0) begin
          drops_waiting_q <= drops_waiting_q - 1'b1;
        end
      end
    end
  end

  // Checks
  `ALN_ASSERT(ExecGraphOnly_A, exec_valid_i |-> unit_of(exec_i.op.cmd.opcode) == UNIT_GRAPH)
  `ALN_ASSERT(ChunkAfterNotice_A, chunk_grant |-> chunk_fits)
  `ALN_ASSERT(DropsBounded_A, drops_waiting_q != 2'b11)
  `ALN_ASSERT(ChunksDrained_A, state_q == C_FINISH |-> chunk_empty)
  `ALN_ASSERT(
      ResultOurs_A,
      eng_result_valid_i |-> state_q != C_IDLE && is_copy_q && !result_seen_q && eng_result_i.slot == SlotWidth'(read_idx_q))
  `ALN_ASSERT(MoveDoneExpected_A, move_done_valid_i |-> state_q == C_MOVE_WAIT)
  `ALN_ASSERT(QueueBound_A, queue_count_q <= (QueueIdxWidth + 1)'(QueueDepth))
  `ALN_ASSERT(ReleaseBeforeFinish_A, done_valid_o && done_o.complete |-> !release_q)
  `ALN_ASSERT_STABLE(CmdStable_A, eng_cmd_valid_o, eng_cmd_ready_i, eng_cmd_o)
  `ALN_ASSERT_STABLE(MoveStable_A, move_valid_o, move_ready_i, move_o)
  `ALN_ASSERT_STABLE(GrantStable_A, grant_valid_i, grant_ready_o, grant_i)
  `ALN_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)
  `ALN_ASSERT_KNOWN(ExecReadyKnown_A, exec_ready_o)
  `ALN_COVER(QueueFull_C, !room_o)
  `ALN_COVER(Aborted_C, notice_go && abort_q)
  `ALN_COVER(ChunksWait_C, grant_valid_i && !grant_ready_o)
  `ALN_COVER(LeftoverChunkDropped_C, grant_drop && grant_i.bytes != '0)
  `ALN_COVER(LeftoverBufferGrantDropped_C, grant_drop && grant_i.bytes == '0)
  `ALN_COVER(DropWaitsForFinish_C, grant_drop && finish_err)

endmodule
