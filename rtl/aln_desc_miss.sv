// Memory side of the descriptor cache: line fills and line writebacks
//
// Each miss register owns a line buffer that collects the beats of its fill read. A writeback
// hands over a snapshot of the line, which is sent as one 64-byte write while a slot keeps its
// context until the write response returns. Read and write tags are kept apart by the top tag
// bit, so responses of both kinds may interleave freely.
module aln_desc_miss
  import aln_pkg::*;
#(
    parameter int unsigned CtxWidth = 8,
    parameter int unsigned WbSlots = 4,
    localparam int unsigned MissIdxWidth = (MissRegs > 1) ? $clog2(MissRegs) : 1,
    localparam int unsigned SlotIdxWidth = (WbSlots > 1) ? $clog2(WbSlots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Fill reads
    input  logic                          fill_req_valid_i,
    input  logic       [MissIdxWidth-1:0] fill_req_idx_i,
    input  aln_maddr_t                    fill_req_addr_i,
    output logic                          fill_req_ready_o,
    output logic                          fill_done_valid_o,
    output logic       [MissIdxWidth-1:0] fill_done_idx_o,
    output logic                          fill_done_error_o,
    output aln_line_t  [    MissRegs-1:0] fill_line_o,

    // Writebacks
    input  logic                      wb_req_valid_i,
    input  aln_maddr_t                wb_req_addr_i,
    input  aln_line_t                 wb_req_line_i,
    input  logic       [CtxWidth-1:0] wb_req_ctx_i,
    output logic                      wb_req_ready_o,
    output logic                      wb_rsp_valid_o,
    output logic       [CtxWidth-1:0] wb_rsp_ctx_o,
    output aln_maddr_t                wb_rsp_addr_o,
    output logic                      wb_rsp_error_o,

    // Memory port
    output logic           mem_req_valid_o,
    output aln_mem_req_t   mem_req_o,
    input  logic           mem_req_ready_i,
    output logic           mem_wdata_valid_o,
    output aln_mem_wdata_t mem_wdata_o,
    input  logic           mem_wdata_ready_i,
    input  logic           mem_rsp_valid_i,
    input  aln_mem_rsp_t   mem_rsp_i,
    output logic           mem_rsp_ready_o
);

  `include "aln_assert.svh"

  localparam int unsigned BeatsPerLine = LineBits / DataWidth;
  localparam int unsigned BeatWidth = (BeatsPerLine > 1) ? $clog2(BeatsPerLine) : 1;
  localparam int unsigned TagFillBit = MemTagWidth - 1;

  // Request register
  logic         req_valid_q;
  aln_mem_req_t req_q;
  logic         req_free;
  logic take_wb, take_fill;

  // Writeback slots and the data sender
  logic       [     WbSlots-1:0]                slot_busy_q;
  logic       [     WbSlots-1:0][ CtxWidth-1:0] slot_ctx_q;
  aln_maddr_t [     WbSlots-1:0]                slot_addr_q;
  logic                                         slot_free_any;
  logic       [SlotIdxWidth-1:0]                slot_free_idx;
  logic                                         send_active_q;
  logic                                         send_go_q;
  aln_line_t                                    send_line_q;
  logic       [   BeatWidth-1:0]                send_beat_q;

  // Fill buffers
  aln_line_t  [    MissRegs-1:0]                fill_line_q;
  logic       [    MissRegs-1:0][BeatWidth-1:0] fill_beat_q;
  logic       [    MissRegs-1:0]                fill_error_q;

  // Response decode
  logic                                         rsp_fill;
  logic       [MissIdxWidth-1:0]                rsp_miss;
  logic       [SlotIdxWidth-1:0]                rsp_slot;

  logic                                         fill_done_valid_q;
  logic       [MissIdxWidth-1:0]                fill_done_idx_q;
  logic                                         fill_done_error_q;
  logic                                         wb_rsp_valid_q;
  logic       [    CtxWidth-1:0]                wb_rsp_ctx_q;
  aln_maddr_t                                   wb_rsp_addr_q;
  logic                                         wb_rsp_error_q;

  // Free slot search
  always_comb begin
    slot_free_any = 1'b0;
    slot_free_idx = '0;
    for (int i = WbSlots - 1; i >= 0; i--) begin
      if (!slot_busy_q[i]) begin
        slot_free_any = 1'b1;
        slot_free_idx = SlotIdxWidth'(i);
      end
    end
  end

  // Request arbitration, writebacks first
  assign req_free = !req_valid_q || mem_req_ready_i;
  assign take_wb = req_free && wb_req_valid_i && slot_free_any && !send_active_q;
  assign take_fill = req_free && !take_wb && fill_req_valid_i;
  assign wb_req_ready_o = take_wb;
  assign fill_req_ready_o = take_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (req_free) begin
      req_valid_q <= take_wb || take_fill;
      if (take_wb) begin
        req_q.write <= 1'b1;
        req_q.addr  <= wb_req_addr_i;
        req_q.bytes <= MemLenWidth'(LineBytes);
        req_q.tag   <= MemTagWidth'(slot_free_idx);
      end else if (take_fill) begin
        req_q.write <= 1'b0;
        req_q.addr  <= fill_req_addr_i;
        req_q.bytes <= MemLenWidth'(LineBytes);
        req_q.tag   <= MemTagWidth'(fill_req_idx_i) | (MemTagWidth'(1) << TagFillBit);
      end
    end
  end

  assign mem_req_valid_o = req_valid_q;
  assign mem_req_o = req_q;

  // Write data beats
  // Beats follow their request on the request channel
  assign mem_wdata_valid_o = send_active_q && send_go_q;
  assign mem_wdata_o.data = send_line_q[send_beat_q*DataWidth+:DataWidth];
  assign mem_wdata_o.strb = '1;
  assign mem_wdata_o.last = (send_beat_q == BeatWidth'(BeatsPerLine - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_active_q <= 1'b0;
      send_go_q     <= 1'b0;
      send_beat_q   <= '0;
    end else if (take_wb) begin
      send_active_q <= 1'b1;
      send_go_q     <= 1'b0;
      send_beat_q   <= '0;
    end else begin
      if (req_valid_q && req_q.write && mem_req_ready_i) begin
        send_go_q <= 1'b1;
      end
      if (mem_wdata_valid_o && mem_wdata_ready_i) begin
        send_beat_q <= send_beat_q + 1'b1;
        if (mem_wdata_o.last) begin
          send_active_q <= 1'b0;
          send_go_q     <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_wb) begin
      send_line_q <= wb_req_line_i;
    end
  end

  // Responses
  assign mem_rsp_ready_o = 1'b1;
  assign rsp_fill = mem_rsp_i.tag[TagFillBit];
  assign rsp_miss = MissIdxWidth'(mem_rsp_i.tag);
  assign rsp_slot = SlotIdxWidth'(mem_rsp_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q       <= '0;
      slot_ctx_q        <= '0;
      slot_addr_q       <= '0;
      fill_beat_q       <= '0;
      fill_error_q      <= '0;
      fill_done_valid_q <= 1'b0;
      fill_done_idx_q   <= '0;
      fill_done_error_q <= 1'b0;
      wb_rsp_valid_q    <= 1'b0;
      wb_rsp_ctx_q      <= '0;
      wb_rsp_addr_q     <= '0;
      wb_rsp_error_q    <= 1'b0;
    end else begin
      fill_done_valid_q <= 1'b0;
      wb_rsp_valid_q    <= 1'b0;

      if (take_wb) begin
        slot_busy_q[slot_free_idx] <= 1'b1;
        slot_ctx_q[slot_free_idx]  <= wb_req_ctx_i;
        slot_addr_q[slot_free_idx] <= wb_req_addr_i;
      end
      if (take_fill) begin
        fill_beat_q[fill_req_idx_i]  <= '0;
        fill_error_q[fill_req_idx_i] <= 1'b0;
      end

      if (mem_rsp_valid_i && mem_rsp_i.write) begin
        slot_busy_q[rsp_slot] <= 1'b0;
        wb_rsp_valid_q        <= 1'b1;
        wb_rsp_ctx_q          <= slot_ctx_q[rsp_slot];
        wb_rsp_addr_q         <= slot_addr_q[rsp_slot];
        wb_rsp_error_q        <= mem_rsp_i.error;
      end

      if (mem_rsp_valid_i && !mem_rsp_i.write) begin
        fill_beat_q[rsp_miss] <= fill_beat_q[rsp_miss] + 1'b1;
        if (mem_rsp_i.error) begin
          fill_error_q[rsp_miss] <= 1'b1;
        end
        if (mem_rsp_i.last) begin
          fill_done_valid_q <= 1'b1;
          fill_done_idx_q   <= rsp_miss;
          fill_done_error_q <= fill_error_q[rsp_miss] || mem_rsp_i.error;
        end
      end
    end
  end

  // Fill data is not reset
  always_ff @(posedge clk_i) begin
    if (mem_rsp_valid_i && !mem_rsp_i.write) begin
      fill_line_q[rsp_miss][fill_beat_q[rsp_miss]*DataWidth+:DataWidth] <= mem_rsp_i.data;
    end
  end

  assign fill_done_valid_o = fill_done_valid_q;
  assign fill_done_idx_o = fill_done_idx_q;
  assign fill_done_error_o = fill_done_error_q;
  assign fill_line_o = fill_line_q;
  assign wb_rsp_valid_o = wb_rsp_valid_q;
  assign wb_rsp_ctx_o = wb_rsp_ctx_q;
  assign wb_rsp_addr_o = wb_rsp_addr_q;
  assign wb_rsp_error_o = wb_rsp_error_q;

  `ALN_ASSERT_STABLE(MemReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_STABLE(MemWdataStable_A, mem_wdata_valid_o, mem_wdata_ready_i, mem_wdata_o)
  `ALN_ASSERT(WriteRspHasSlot_A,
              mem_rsp_valid_i && mem_rsp_i.write |-> !rsp_fill && slot_busy_q[rsp_slot])
  `ALN_ASSERT(ReadRspIsFill_A, mem_rsp_valid_i && !mem_rsp_i.write |-> rsp_fill)
  `ALN_ASSERT(
      ReadBeatCount_A,
      mem_rsp_valid_i && !mem_rsp_i.write |-> mem_rsp_i.last == (fill_beat_q[rsp_miss] == BeatWidth'(BeatsPerLine - 1)))
  `ALN_ASSERT_KNOWN(MemReqKnown_A, {mem_req_valid_o, mem_wdata_valid_o})

endmodule
