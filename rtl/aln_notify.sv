// Completion queues and interrupt coalescing for the local cores
//
// Async completions and watermark events are written as 16-byte entries into each core's queue in
// memory, several writes in flight at once. A reorder buffer keeps the writes in issue order, so a
// core's tail moves only past entries whose write came back OKAY, and a failed write is sent again
// from the copy kept in the buffer. A core's interrupt rises on a count or a timeout and falls
// when the core moves its head.
module aln_notify
  import aln_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Only the completion queue and interrupt settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_cfg_t                                cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    cpl_valid_i,
    input  aln_result_t                             cpl_i,
    output logic                                    cpl_ready_o,
    input  logic                                    wm_valid_i,
    input  logic           [CoreIdxWidth-1:0]       wm_core_i,
    input  aln_gaddr_t                              wm_handle_i,
    input  logic           [  LocalCores-1:0][31:0] cq_head_i,
    output logic           [  LocalCores-1:0][31:0] cq_tail_o,
    input  logic                                    err_pending_i,
    output logic                                    mem_req_valid_o,
    output aln_mem_req_t                            mem_req_o,
    input  logic                                    mem_req_ready_i,
    output logic                                    mem_wdata_valid_o,
    output aln_mem_wdata_t                          mem_wdata_o,
    input  logic                                    mem_wdata_ready_i,
    input  logic                                    mem_rsp_valid_i,
    // Only write responses come back, so the data bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_mem_rsp_t                            mem_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    mem_rsp_ready_o,
    output logic           [  LocalCores-1:0]       irq_o
);

  `include "aln_assert.svh"

  localparam int unsigned RobDepth = 8;
  localparam int unsigned RobIdxWidth = $clog2(RobDepth);
  localparam int unsigned CoreWidth = $clog2(LocalCores);
  localparam int unsigned EntryBytes = 16;
  localparam int unsigned LaneWidth = $clog2(DataBytes);
  localparam int unsigned WmDepth = 4;
  localparam int unsigned TimerWidth = 16;

  typedef logic [CoreWidth-1:0] core_t;

  typedef struct packed {
    core_t      core;
    aln_gaddr_t handle;
  } wm_t;

  // Ports open the cycle after reset ends
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Watermark events wait in a small queue and are dropped when it is full
  logic wm_push, wm_full, wm_empty, wm_pop;
  wm_t wm_in, wm_head;
  logic [$clog2(WmDepth+1)-1:0] wm_count;

  assign wm_in.core = wm_core_i[CoreWidth-1:0];
  assign wm_in.handle = wm_handle_i;
  assign wm_push = active_q && wm_valid_i && wm_core_i < CoreIdxWidth'(LocalCores) && !wm_full;

  aln_fifo #(
      .Width($bits(wm_t)),
      .Depth(WmDepth)
  ) u_wm_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wm_push),
      .data_i (wm_in),
      .full_o (wm_full),
      .pop_i  (wm_pop),
      .data_o (wm_head),
      .empty_o(wm_empty),
      .count_o(wm_count)
  );

  // Queue pointers
  logic [LocalCores-1:0][31:0] issued_q, tail_q;

  // Stage A: choose a completion or a watermark event and reserve its slot
  logic prefer_wm_q;
  logic use_wm, candidate_valid, issue;
  core_t cand_core;
  logic [31:0] cand_used, cand_size;
  logic room;
  logic rob_free;
  logic b_valid_q, b_free;
  aln_cq_entry_t cand_entry;

  always_comb begin
    use_wm = !wm_empty && (prefer_wm_q || !cpl_valid_i);
    candidate_valid = !wm_empty || cpl_valid_i;
    cand_core = use_wm ? wm_head.core : cpl_i.dst.core[CoreWidth-1:0];
    cand_used = issued_q[cand_core] - cq_head_i[cand_core];
    cand_size = 32'h1 << cfg_i.cq[cand_core].size_log2;
    room = cfg_i.cq[cand_core].enable && (cand_used < cand_size);
    issue = active_q && candidate_valid && room && rob_free && b_free;

    cand_entry = '0;
    cand_entry.phase = !issued_q[cand_core][cfg_i.cq[cand_core].size_log2];
    if (use_wm) begin
      cand_entry.opcode  = aln_opcode_e'(WatermarkEventOpcode);
      cand_entry.status  = ST_OK;
      cand_entry.result0 = 64'(wm_head.handle);
    end else begin
      cand_entry.tag = cpl_i.slot[2:0];
      cand_entry.opcode = cpl_i.opcode;
      cand_entry.status = cpl_i.status;
      cand_entry.result1 = cpl_i.result1[39:0];
      cand_entry.result0 = cpl_i.result0;
    end
  end

  assign cpl_ready_o = issue && !use_wm;
  assign wm_pop = issue && use_wm;

  // Stage B: entry address
  core_t b_core_q;
  logic [31:0] b_slot_q;
  logic [MemAddrWidth-1:4] b_base_q;
  aln_cq_entry_t b_entry_q;
  aln_maddr_t b_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_wm_q <= 1'b0;
      b_valid_q   <= 1'b0;
      b_core_q    <= '0;
      b_slot_q    <= '0;
      b_base_q    <= '0;
      b_entry_q   <= '0;
    end else begin
      if (issue) prefer_wm_q <= !use_wm;
      if (b_free) b_valid_q <= issue;
      if (issue) begin
        b_core_q  <= cand_core;
        b_slot_q  <= issued_q[cand_core] & (cand_size - 1'b1);
        b_base_q  <= cfg_i.cq[cand_core].base[MemAddrWidth-1:4];
        b_entry_q <= cand_entry;
      end
    end
  end

  assign b_addr = {b_base_q + b_slot_q[MemAddrWidth-5:0], 4'b0000};

  // Reorder buffer, one slot per write in flight
  logic [RobDepth-1:0] rob_busy_q, rob_done_q, rob_retry_q;
  core_t [RobDepth-1:0] rob_core_q;
  aln_maddr_t [RobDepth-1:0] rob_addr_q;
  aln_cq_entry_t [RobDepth-1:0] rob_entry_q;
  logic [RobIdxWidth-1:0] rob_alloc_q, rob_retire_q;
  logic [RobIdxWidth:0] rob_count_q;
  logic retire;
  core_t retire_core;

  // Stage C: request and data beat towards the memory port
  logic c_valid_q, c_req_sent_q, c_data_sent_q, c_done, c_free;
  logic [RobIdxWidth-1:0] c_tag_q;
  aln_maddr_t c_addr_q;
  aln_cq_entry_t c_entry_q;
  logic retry_any;
  logic [RobIdxWidth-1:0] retry_idx;
  logic c_load_new, c_load_retry;

  always_comb begin
    retry_any = |rob_retry_q;
    retry_idx = '0;
    for (int i = RobDepth - 1; i >= 0; i--) begin
      if (rob_retry_q[i]) retry_idx = RobIdxWidth'(i);
    end
    c_done = c_valid_q && (c_req_sent_q || mem_req_ready_i) && (c_data_sent_q || mem_wdata_ready_i);
    c_free = !c_valid_q || c_done;
    c_load_retry = c_free && retry_any;
    c_load_new = c_free && !retry_any && b_valid_q;
    b_free = !b_valid_q || c_load_new;
  end

  // One slot stays free for every entry in stages B and C
  assign rob_free = (32'(rob_count_q) + 32'(b_valid_q) < RobDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q     <= 1'b0;
      c_req_sent_q  <= 1'b0;
      c_data_sent_q <= 1'b0;
      c_tag_q       <= '0;
      c_addr_q      <= '0;
      c_entry_q     <= '0;
    end else begin
      if (c_load_retry) begin
        c_valid_q     <= 1'b1;
        c_req_sent_q  <= 1'b0;
        c_data_sent_q <= 1'b0;
        c_tag_q       <= retry_idx;
        c_addr_q      <= rob_addr_q[retry_idx];
        c_entry_q     <= rob_entry_q[retry_idx];
      end else if (c_load_new) begin
        c_valid_q     <= 1'b1;
        c_req_sent_q  <= 1'b0;
        c_data_sent_q <= 1'b0;
        c_tag_q       <= rob_alloc_q;
        c_addr_q      <= b_addr;
        c_entry_q     <= b_entry_q;
      end else if (c_done) begin
        c_valid_q <= 1'b0;
      end else if (c_valid_q) begin
        if (mem_req_ready_i) c_req_sent_q <= 1'b1;
        if (mem_wdata_ready_i) c_data_sent_q <= 1'b1;
      end
    end
  end

  always_comb begin
    mem_req_valid_o = c_valid_q && !c_req_sent_q;
    mem_req_o.write = 1'b1;
    mem_req_o.addr = c_addr_q;
    mem_req_o.bytes = MemLenWidth'(EntryBytes);
    mem_req_o.tag = MemTagWidth'(c_tag_q);
    mem_wdata_valid_o = c_valid_q && !c_data_sent_q;
    mem_wdata_o.data = DataWidth'(c_entry_q) << (8 * c_addr_q[LaneWidth-1:0]);
    mem_wdata_o.strb = DataBytes'({EntryBytes{1'b1}}) << c_addr_q[LaneWidth-1:0];
    mem_wdata_o.last = 1'b1;
  end

  assign mem_rsp_ready_o = active_q;

  // Reorder buffer bookkeeping
  logic [RobIdxWidth-1:0] rsp_tag;

  assign rsp_tag = mem_rsp_i.tag[RobIdxWidth-1:0];
  assign retire = rob_busy_q[rob_retire_q] && rob_done_q[rob_retire_q];
  assign retire_core = rob_core_q[rob_retire_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_busy_q   <= '0;
      rob_done_q   <= '0;
      rob_retry_q  <= '0;
      rob_core_q   <= '0;
      rob_alloc_q  <= '0;
      rob_retire_q <= '0;
      rob_count_q  <= '0;
    end else begin
      if (c_load_new) begin
        rob_busy_q[rob_alloc_q] <= 1'b1;
        rob_done_q[rob_alloc_q] <= 1'b0;
        rob_core_q[rob_alloc_q] <= b_core_q;
        rob_alloc_q <= rob_alloc_q + 1'b1;
      end
      if (c_load_retry) rob_retry_q[retry_idx] <= 1'b0;
      if (mem_rsp_valid_i && mem_rsp_i.write) begin
        if (mem_rsp_i.error) rob_retry_q[rsp_tag] <= 1'b1;
        else rob_done_q[rsp_tag] <= 1'b1;
      end
      if (retire) begin
        rob_busy_q[rob_retire_q] <= 1'b0;
        rob_retire_q <= rob_retire_q + 1'b1;
      end
      rob_count_q <= rob_count_q + (RobIdxWidth + 1)'(c_load_new) - (RobIdxWidth + 1)'(retire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load_new) begin
      rob_addr_q[rob_alloc_q]  <= b_addr;
      rob_entry_q[rob_alloc_q] <= b_entry_q;
    end
  end

  // Issued and tail pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      tail_q   <= '0;
    end else begin
      if (issue) issued_q[cand_core] <= issued_q[cand_core] + 1'b1;
      if (retire) tail_q[retire_core] <= tail_q[retire_core] + 1'b1;
    end
  end

  assign cq_tail_o = tail_q;

  // Interrupt coalescing
  logic [LocalCores-1:0][31:0] head_q, pending_q;
  logic [LocalCores-1:0][TimerWidth-1:0] timer_q;
  logic [LocalCores-1:0] head_moved, head_moved_q, irq_q, empty;

  always_comb begin
    for (int unsigned c = 0; c < LocalCores; c++) begin
      head_moved[c] = (cq_head_i[c] != head_q[c]);
      empty[c] = (tail_q[c] == cq_head_i[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      pending_q    <= '0;
      timer_q      <= '0;
      head_moved_q <= '0;
      irq_q        <= '0;
    end else begin
      head_q       <= cq_head_i;
      head_moved_q <= head_moved;
      for (int unsigned c = 0; c < LocalCores; c++) begin
        pending_q[c] <= tail_q[c] - cq_head_i[c];
        if (empty[c] || head_moved[c]) begin
          timer_q[c] <= '0;
        end else if (timer_q[c] != '1) begin
          timer_q[c] <= timer_q[c] + 1'b1;
        end

        // The count is one cycle old, so it is ignored right after a head move
        if (empty[c] || head_moved[c]) begin
          irq_q[c] <= 1'b0;
        end else if (!head_moved_q[c]
                     && (cfg_i.cq[c].coal_count <= 8'd1
                         || pending_q[c] >= 32'(cfg_i.cq[c].coal_count)
                         || (cfg_i.cq[c].coal_timeout != '0
                             && timer_q[c] >= cfg_i.cq[c].coal_timeout))) begin
          irq_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < LocalCores; c++) begin
      irq_o[c] = irq_q[c] || (err_pending_i && cfg_i.error_irq_core[c]);
    end
  end

  `ALN_ASSERT(WmCount, wm_count <= ($bits(wm_count))'(WmDepth))
  `ALN_ASSERT(RobCount, rob_count_q <= (RobIdxWidth + 1)'(RobDepth))
  `ALN_ASSERT(RspOwned,
              mem_rsp_valid_i |-> mem_rsp_i.write && rob_busy_q[rsp_tag] && !rob_done_q[rsp_tag])
  `ALN_ASSERT(CplCore, cpl_valid_i |-> cpl_i.dst.core < CoreIdxWidth'(LocalCores))
  `ALN_ASSERT_STABLE(ReqStable, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_STABLE(WdataStable, mem_wdata_valid_o, mem_wdata_ready_i, mem_wdata_o)
  `ALN_ASSERT(TailBehindIssue, (issued_q[0] - tail_q[0]) <= 32'(RobDepth))
  `ALN_ASSERT_KNOWN(IrqKnown, irq_o)
  `ALN_COVER(WatermarkDropped, wm_valid_i && wm_full)
  `ALN_COVER(WriteRetried, c_load_retry)

endmodule
