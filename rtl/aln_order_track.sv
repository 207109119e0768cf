// Completion tracker of the ordering table
//
// An operation whose only remaining work is the write it has just queued leaves the ordering table
// and takes a slot here with its finished result. We give its write the slot number as memory tag
// when the queue manager issues it, and the slot's result goes out once the write response is back,
// in the order the responses arrive. A write error turns the result into MEM_ERROR and faults the
// handle in the descriptor cache, whose line stays pinned while the slot is busy.
module aln_order_track
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        take_valid_i,
    input  aln_result_t take_result_i,
    input  aln_domain_t take_domain_i,
    input  aln_gaddr_t  take_handle_i,
    output logic        room_o,

    input  logic         req_valid_i,
    input  aln_mem_req_t req_i,
    output logic         req_ready_o,
    output logic         req_valid_o,
    output aln_mem_req_t req_o,
    input  logic         req_ready_i,
    input  logic         rsp_valid_i,
    input  aln_mem_rsp_t rsp_i,
    output logic         rsp_ready_o,
    output logic         rsp_valid_o,
    output aln_mem_rsp_t rsp_o,
    input  logic         rsp_ready_i,

    output logic        ready_o,
    output aln_domain_t ready_domain_o,
    output aln_gaddr_t  ready_handle_o,
    input  logic        pick_i,
    output aln_result_t result_o,

    input  aln_gaddr_t probe_handle_i,
    output logic       probe_hit_o,

    output logic       fault_valid_o,
    output aln_gaddr_t fault_handle_o,
    output logic       err_valid_o,
    output aln_err_t   err_o,

    output logic [TrackIdxWidth:0] busy_count_o
);

  `include "aln_assert.svh"

  localparam int unsigned Slots = TrackEntries;
  localparam int unsigned CountWidth = TrackIdxWidth + 1;
  // Tracked done of the decision in flight and the one being decided, plus one spare
  localparam int unsigned RoomMargin = 3;

  typedef logic [TrackIdxWidth-1:0] slot_idx_t;

  // No FIFO fill level is needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // Slot state
  logic [Slots-1:0] busy_q, busy_d;
  logic [Slots-1:0] error_q;
  aln_gaddr_t [Slots-1:0] handle_q;
  aln_domain_t [Slots-1:0] domain_q;
  logic free_any_q;
  slot_idx_t free_idx_q;
  logic [CountWidth-1:0] free_count_q;
  logic room_q;

  logic take, rsp_track, rsp_take, req_track, req_take;
  slot_idx_t rsp_slot;

  // Slots in the order their writes will leave the queue manager
  logic order_full, order_empty;
  slot_idx_t order_head;

  // Slots whose write response is back, in response order
  logic ready_full, ready_empty;
  slot_idx_t ready_head;

  assign take = take_valid_i;

  always_comb begin
    busy_d = busy_q;
    if (take) begin
      busy_d[free_idx_q] = 1'b1;
    end
    if (pick_i) begin
      busy_d[ready_head] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      error_q      <= '0;
      free_any_q   <= 1'b1;
      free_idx_q   <= '0;
      free_count_q <= CountWidth'(Slots);
      room_q       <= 1'b0;
    end else begin
      logic [CountWidth-1:0] free_count;
      busy_q <= busy_d;
      if (take) begin
        error_q[free_idx_q] <= 1'b0;
      end
      if (rsp_take && rsp_i.error) begin
        error_q[rsp_slot] <= 1'b1;
      end
      free_count = CountWidth'($countones(~busy_d));
      free_count_q <= free_count;
      room_q <= free_count >= CountWidth'(RoomMargin);
      free_any_q <= (busy_d != '1);
      free_idx_q <= '0;
      for (int k = Slots - 1; k >= 0; k--) begin
        if (!busy_d[k]) begin
          free_idx_q <= slot_idx_t'(k);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      handle_q[free_idx_q] <= take_handle_i;
      domain_q[free_idx_q] <= take_domain_i;
    end
  end

  assign room_o = room_q;
  assign busy_count_o = CountWidth'(Slots) - free_count_q;

  // Result words, read when the slot's result leaves
  aln_result_t ram_rdata;

  aln_ram_1r1w #(
      .Width($bits(aln_result_t)),
      .Depth(Slots)
  ) u_result_ram (
      .clk_i  (clk_i),
      .we_i   (take),
      .waddr_i(free_idx_q),
      .wdata_i(take_result_i),
      .re_i   (pick_i),
      .raddr_i(ready_head),
      .rdata_o(ram_rdata)
  );

  // Write requests: a tracked write takes the tag of its slot
  aln_fifo #(
      .Width(TrackIdxWidth),
      .Depth(Slots)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (take),
      .data_i (free_idx_q),
      .full_o (order_full),
      .pop_i  (req_take),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o()
  );

  assign req_track = req_i.write && req_i.tag[TrackTagBit];
  assign req_valid_o = req_valid_i && !(req_track && order_empty);
  assign req_ready_o = req_ready_i && !(req_track && order_empty);
  assign req_take = req_valid_o && req_ready_i && req_track;

  always_comb begin
    req_o = req_i;
    if (req_track) begin
      req_o.tag = '0;
      req_o.tag[TrackTagBit] = 1'b1;
      req_o.tag[TrackIdxWidth-1:0] = order_head;
    end
  end

  // Responses: tracked ones end here, the rest pass to the queue manager
  assign rsp_track = rsp_i.write && rsp_i.tag[TrackTagBit];
  assign rsp_slot = rsp_i.tag[TrackIdxWidth-1:0];
  assign rsp_take = rsp_valid_i && rsp_track;
  assign rsp_valid_o = rsp_valid_i && !rsp_track;
  assign rsp_o = rsp_i;
  assign rsp_ready_o = rsp_track || rsp_ready_i;

  aln_fifo #(
      .Width(TrackIdxWidth),
      .Depth(Slots)
  ) u_ready_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_take),
      .data_i (rsp_slot),
      .full_o (ready_full),
      .pop_i  (pick_i),
      .data_o (ready_head),
      .empty_o(ready_empty),
      .count_o()
  );

  assign ready_o = !ready_empty;
  assign ready_domain_o = domain_q[ready_head];
  assign ready_handle_o = handle_q[ready_head];

  // Result stage. An error clears the result words, as for every MEM_ERROR.
  logic out_error_q;
  aln_gaddr_t out_handle_q;
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_error_q  <= 1'b0;
      out_handle_q <= '0;
    end else begin
      out_valid_q <= pick_i;
      if (pick_i) begin
        out_error_q  <= error_q[ready_head];
        out_handle_q <= handle_q[ready_head];
      end
    end
  end

  always_comb begin
    result_o = ram_rdata;
    if (out_error_q) begin
      result_o.status  = ST_MEM_ERROR;
      result_o.result0 = '0;
      result_o.result1 = '0;
    end
  end

  assign err_valid_o = out_valid_q && out_error_q;
  assign err_o = '{
          code: ERR_MEM_WRITE,
          src: ram_rdata.dst,
          opcode: ram_rdata.opcode,
          addr: out_handle_q
      };

  // Fault of the handle, as soon as the error is seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o  <= 1'b0;
      fault_handle_o <= '0;
    end else begin
      fault_valid_o  <= rsp_take && rsp_i.error;
      fault_handle_o <= handle_q[rsp_slot];
    end
  end

  // Busy slots of one handle
  always_comb begin
    probe_hit_o = 1'b0;
    for (int k = 0; k < Slots; k++) begin
      probe_hit_o |= busy_q[k] && (handle_q[k] == probe_handle_i);
    end
  end

  // Assertions
  logic [Slots-1:0] acked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q <= '0;
    end else begin
      if (take) begin
        acked_q[free_idx_q] <= 1'b0;
      end
      if (rsp_take) begin
        acked_q[rsp_slot] <= 1'b1;
      end
    end
  end

  `ALN_ASSERT(TakeIntoFreeSlot_A, take |-> free_any_q && !busy_q[free_idx_q])
  `ALN_ASSERT(RspForBusySlot_A, rsp_take |-> busy_q[rsp_slot] && !acked_q[rsp_slot])
  `ALN_ASSERT(SingleBeatRsp_A, rsp_take |-> rsp_i.last)
  `ALN_ASSERT(PickReady_A, pick_i |-> !ready_empty && acked_q[ready_head])
  `ALN_ASSERT(OrderNeverFull_A, take |-> !order_full)
  `ALN_ASSERT(ReadyNeverFull_A, rsp_take |-> !ready_full)
  `ALN_ASSERT(TrackedReqIsWrite_A, req_valid_i && req_i.tag[TrackTagBit] |-> req_i.write)
  `ALN_ASSERT_KNOWN(ControlKnown_A, {req_valid_o, rsp_valid_o, ready_o, fault_valid_o, room_o})
  `ALN_COVER(TrackedWriteError_C, rsp_take && rsp_i.error)
  `ALN_COVER(TrackerFull_C, busy_q == '1)
  `ALN_COVER(RequestWaitsForSlot_C, req_valid_i && req_track && order_empty)

endmodule
