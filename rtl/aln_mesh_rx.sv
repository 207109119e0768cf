// Mesh adapter receive side
//
// Incoming flits land in one buffer of RxBufferFlits per class and are reassembled per class, so
// classes may interleave on the link. Request and response buffers are popped every cycle, because
// their outputs always accept. A packet that fails a check is dropped up to its last flit and
// logged, and nothing of it is delivered. Every popped flit returns one link credit, except that a
// GRANT keeps the credits of its flits until it leaves the grant buffer. When the router side of
// the link resets, we drain the flits that came before it, then drop any packet they left
// unfinished and return the free buffers as credits once the link is back. A class whose error
// record still waits for the log pops nothing more, so records of different classes never
// collide.
module aln_mesh_rx
  import aln_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,
    input logic      link_ready_i,
    // Partner's link-up, synchronized
    input logic      link_up_i,

    // Commands sent on the link, whose slots may take grants
    input logic                    link_cmd_valid_i,
    input logic [CoreIdxWidth-1:0] link_cmd_core_i,
    input logic [   SlotWidth-1:0] link_cmd_slot_i,

    // Link
    input  logic                    mesh_rx_valid_i,
    input  aln_flit_t               mesh_rx_flit_i,
    output logic      [VcCount-1:0] mesh_rx_credit_o,

    // Reassembled messages
    output logic           cmd_valid_o,
    output aln_cmd_t       cmd_o,
    output logic           result_valid_o,
    output aln_result_t    result_o,
    output logic           credit_valid_o,
    output aln_credit_t    credit_o,
    output logic           grant_valid_o,
    output aln_grant_t     grant_o,
    input  logic           grant_ready_i,
    output logic           data_hdr_valid_o,
    output aln_data_hdr_t  data_hdr_o,
    output aln_tile_t      data_src_o,
    input  logic           data_hdr_ready_i,
    output logic           data_beat_valid_o,
    output aln_data_beat_t data_beat_o,
    input  logic           data_beat_ready_i,

    // Duplicate CREDIT found by the transmit side, for the credit on credit_o
    input logic credit_dup_i,

    output logic     err_valid_o,
    output aln_err_t err_o,
    input  logic     err_ready_i
);

  `include "aln_assert.svh"

  localparam int unsigned CmdBits = $bits(aln_cmd_t);
  localparam int unsigned ResultBits = $bits(aln_result_t);
  localparam int unsigned GrantBits = $bits(aln_grant_t);
  localparam int unsigned CreditBits = $bits(aln_credit_t);
  localparam int unsigned DataHdrBits = $bits(aln_data_hdr_t);
  localparam int unsigned CmdFlits = (MsgBodyLsb + CmdBits + FlitWidth - 1) / FlitWidth;
  localparam int unsigned ResultFlits = (MsgBodyLsb + ResultBits + FlitWidth - 1) / FlitWidth;
  localparam int unsigned GrantFlits = (MsgBodyLsb + GrantBits + FlitWidth - 1) / FlitWidth;
  localparam int unsigned RspFlits = (ResultFlits > GrantFlits) ? ResultFlits : GrantFlits;
  localparam int unsigned CmdPktBits = CmdFlits * FlitWidth;
  localparam int unsigned RspPktBits = RspFlits * FlitWidth;
  localparam int unsigned GrantDepth = RxBufferFlits / GrantFlits;
  localparam int unsigned LaneWidth = $clog2(DataBytes);
  localparam int unsigned RouteSrcLsb = TileWidth;
  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned LinkCreditWidth = $clog2(RxBufferFlits + 1);
  localparam int unsigned FlitCountWidth = $clog2(CmdFlits + 1);
  localparam int unsigned BufferWidth = FlitWidth + 1;
  localparam int unsigned BufferCountWidth = $clog2(RxBufferFlits + 1);
  localparam int unsigned GrantCountWidth = $clog2(GrantDepth + 1);
  localparam int unsigned SlotCount = 2 ** SlotWidth;

  function automatic logic [BeatCountWidth-1:0] beat_count(logic [LaneWidth-1:0] lane,
                                                           logic [ChunkLenWidth-1:0] bytes);
    logic [BeatCountWidth+LaneWidth-1:0] span;
    span = (BeatCountWidth + LaneWidth)'(lane) + (BeatCountWidth + LaneWidth)'(bytes)
           + (BeatCountWidth + LaneWidth)'(DataBytes - 1);
    return BeatCountWidth'(span >> LaneWidth);
  endfunction

  // The empty packet with the error flag that closes a transfer whose packet was cut
  function automatic aln_data_hdr_t closing_hdr(aln_data_hdr_t hdr);
    aln_data_hdr_t closing;
    closing                         = hdr;
    closing.bytes                   = '0;
    closing.error                   = 1'b1;
    closing.last                    = 1'b0;
    closing.dst_addr[LaneWidth-1:0] = '0;
    return closing;
  endfunction

  function automatic logic [FlitCountWidth-1:0] rsp_flits(aln_msg_e msg);
    unique case (msg)
      MSG_RESULT: return FlitCountWidth'(ResultFlits);
      MSG_GRANT:  return FlitCountWidth'(GrantFlits);
      MSG_CREDIT: return FlitCountWidth'(1);
      default:    return '0;
    endcase
  endfunction

  // Class buffers
  logic [VcCount-1:0] buf_push, buf_pop, buf_full, buf_empty;
  logic [VcCount-1:0][BufferWidth-1:0] buf_data;
  logic [VcCount-1:0][BufferCountWidth-1:0] buf_count;
  logic [VcCount-1:0][FlitWidth-1:0] head_data;
  logic [VcCount-1:0] head_last;
  aln_route_hdr_t [VcCount-1:0] head_route;
  logic bad_vc, overrun;
  aln_tile_t in_src_tile;

  // Credit return
  logic [VcCount-1:0][LinkCreditWidth-1:0] ret_d, ret_q;
  logic [VcCount-1:0][2:0] ret_add;
  logic [2:0] rsp_ret_add;
  logic bulk_pop;
  logic [VcCount-1:0] ret_pulse;
  logic [VcCount-1:0][BufferCountWidth-1:0] held_flits;

  // Link reset: flits that arrived before it, and packets it cut
  logic [VcCount-1:0][BufferCountWidth-1:0] stale_d, stale_q;
  logic [VcCount-1:0] cut_d, cut_q, abandon_due, abandon;
  logic req_abandon, rsp_abandon, bulk_abandon, abandon_bad;
  logic bulk_pad_d, bulk_pad_q;

  // Request class
  logic [FlitCountWidth-1:0] req_idx_d, req_idx_q;
  logic req_drop_d, req_drop_q;
  aln_route_hdr_t req_route_d, req_route_q;
  logic [CmdPktBits-1:0] req_asm_d, req_asm_q, req_pkt;
  aln_cmd_t req_cmd;
  // The record reads only a few fields of what has arrived
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CmdPktBits-1:0] req_seen;
  aln_cmd_t req_seen_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic req_bad, req_fault;
  aln_err_t req_rec;
  logic cmd_valid_d, cmd_valid_q;
  aln_cmd_t cmd_d, cmd_q;

  // Response class
  logic [FlitCountWidth-1:0] rsp_idx_d, rsp_idx_q;
  logic rsp_drop_d, rsp_drop_q;
  aln_route_hdr_t rsp_route_d, rsp_route_q;
  aln_msg_e rsp_msg;
  logic [FlitCountWidth-1:0] rsp_expect;
  logic [RspPktBits-1:0] rsp_asm_d, rsp_asm_q, rsp_pkt;
  logic [1:0] rsp_held_d, rsp_held_q;
  aln_result_t rsp_result;
  aln_grant_t rsp_grant;
  aln_credit_t rsp_credit;
  logic rsp_bad;
  logic result_valid_d, result_valid_q;
  aln_result_t result_d, result_q;
  logic credit_valid_d, credit_valid_q;
  aln_credit_t credit_d, credit_q;
  logic grant_push, grant_full, grant_empty, grant_pop;
  logic grant_slot_core, grant_expected, grant_idle;
  logic [CoreSlots-1:0][SlotCount-1:0] slot_out_d, slot_out_q;
  logic [GrantCountWidth-1:0] grant_count;

  // Bulk class
  logic [BeatCountWidth-1:0] bulk_left_d, bulk_left_q, head_beats;
  logic bulk_drop_d, bulk_drop_q;
  logic bulk_hdr_valid_d, bulk_hdr_valid_q, hdr_leaving;
  aln_data_hdr_t bulk_hdr_d, bulk_hdr_q, head_hdr;
  logic bulk_first_d, bulk_first_q;
  logic [DataBytes-1:0] first_strb_d, first_strb_q, last_strb_d, last_strb_q;
  logic [LaneWidth-1:0] head_end_lane;
  logic bulk_bad, bulk_frame_bad, beat_misframed;
  aln_tile_t bulk_src_d, bulk_src_q;

  // Error records
  logic [VcCount-1:0] rec_waiting;
  logic dup_waiting;

  // Class buffers
  assign bad_vc = mesh_rx_valid_i && mesh_rx_flit_i.vc == 2'd3;

  for (genvar c = 0; c < VcCount; c++) begin : gen_buffer
    assign buf_push[c] = mesh_rx_valid_i && mesh_rx_flit_i.vc == aln_vc_e'(c) && !buf_full[c];

    aln_fifo #(
        .Width(BufferWidth),
        .Depth(RxBufferFlits)
    ) u_buffer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (buf_push[c]),
        .data_i ({mesh_rx_flit_i.last, mesh_rx_flit_i.data}),
        .full_o (buf_full[c]),
        .pop_i  (buf_pop[c]),
        .data_o (buf_data[c]),
        .empty_o(buf_empty[c]),
        .count_o(buf_count[c])
    );

    assign head_data[c]  = buf_data[c][FlitWidth-1:0];
    assign head_last[c]  = buf_data[c][FlitWidth];
    assign head_route[c] = aln_route_hdr_t'(head_data[c][RouteHdrWidth-1:0]);
  end

  assign in_src_tile = mesh_rx_flit_i.data[RouteSrcLsb+:TileWidth];
  assign overrun = mesh_rx_valid_i && !bad_vc && buf_full[mesh_rx_flit_i.vc];

  // Commands
  assign buf_pop[VC_REQ] = !buf_empty[VC_REQ] && !req_abandon && !rec_waiting[VC_REQ];

  always_comb begin
    req_pkt = req_asm_q;
    if (req_idx_q < FlitCountWidth'(CmdFlits)) begin
      req_pkt[req_idx_q*FlitWidth+:FlitWidth] = head_data[VC_REQ];
    end
  end

  assign req_cmd = aln_cmd_t'(req_pkt[MsgBodyLsb+:CmdBits]);

  // A faulty command is dropped up to its last flit and logged when it ends, so that its record
  // can carry the fields of every flit that came. Fields of flits that never came read as 0.
  always_comb begin
    req_seen = req_pkt;
    for (int f = 0; f < CmdFlits; f++) begin
      if (FlitCountWidth'(f) > req_idx_q
          || (FlitCountWidth'(f) == req_idx_q && !buf_pop[VC_REQ])) begin
        req_seen[f*FlitWidth+:FlitWidth] = '0;
      end
    end
  end

  assign req_seen_cmd = aln_cmd_t'(req_seen[MsgBodyLsb+:CmdBits]);

  always_comb begin
    req_idx_d   = req_idx_q;
    req_drop_d  = req_drop_q;
    req_route_d = req_route_q;
    req_asm_d   = req_asm_q;
    req_fault   = req_drop_q;
    req_bad     = 1'b0;
    cmd_valid_d = 1'b0;
    cmd_d       = req_cmd;

    if (req_abandon) begin
      req_idx_d  = '0;
      req_drop_d = 1'b0;
    end

    if (buf_pop[VC_REQ]) begin
      req_asm_d = req_pkt;

      // Header checks
      if (req_idx_q == '0) begin
        req_route_d = head_route[VC_REQ];
        if (head_route[VC_REQ].msg != MSG_CMD || head_route[VC_REQ].dst_tile != tile_id_i
            || head_route[VC_REQ].flits != 9'(CmdFlits)) begin
          req_fault = 1'b1;
        end
      end
      if (req_idx_q == FlitCountWidth'(CmdFlits - 1) && !head_last[VC_REQ]) begin
        req_fault = 1'b1;
      end

      // Packet end
      if (head_last[VC_REQ]) begin
        req_idx_d  = '0;
        req_drop_d = 1'b0;
        if (req_fault || req_idx_q != FlitCountWidth'(CmdFlits - 1)
            || req_cmd.src.tile != req_route_d.src_tile || 32'(req_cmd.src.core) >= CoreSlots) begin
          req_bad = 1'b1;
        end else begin
          cmd_valid_d = 1'b1;
        end
      end else begin
        req_drop_d = req_fault;
        if (req_idx_q != FlitCountWidth'(CmdFlits)) begin
          req_idx_d = req_idx_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    req_rec          = '0;
    req_rec.code     = ERR_BAD_PACKET;
    req_rec.src.tile = req_route_d.src_tile;
    if (req_route_d.msg == MSG_CMD) begin
      req_rec.src.core = req_seen_cmd.src.core;
      req_rec.opcode   = req_seen_cmd.opcode;
      req_rec.addr     = req_seen_cmd.handle;
    end
  end

  // Results, credits and grants
  // Each CREDIT popped while a duplicate waits may be another one, so none is popped then
  assign buf_pop[VC_RSP] = !buf_empty[VC_RSP] && !rsp_abandon && !rec_waiting[VC_RSP] && !dup_waiting;
  assign rsp_msg = (rsp_idx_q == '0) ? head_route[VC_RSP].msg : rsp_route_q.msg;
  assign rsp_expect = rsp_flits(rsp_msg);

  always_comb begin
    rsp_pkt = rsp_asm_q;
    rsp_pkt[rsp_idx_q*FlitWidth+:FlitWidth] = head_data[VC_RSP];
  end

  assign rsp_result = aln_result_t'(rsp_pkt[MsgBodyLsb+:ResultBits]);
  assign rsp_grant  = aln_grant_t'(rsp_pkt[MsgBodyLsb+:GrantBits]);
  assign rsp_credit = aln_credit_t'(rsp_pkt[MsgBodyLsb+:CreditBits]);

  always_comb begin
    rsp_idx_d      = rsp_idx_q;
    rsp_drop_d     = rsp_drop_q;
    rsp_route_d    = rsp_route_q;
    rsp_asm_d      = rsp_asm_q;
    rsp_held_d     = rsp_held_q;
    rsp_bad        = 1'b0;
    result_valid_d = 1'b0;
    result_d       = rsp_result;
    credit_valid_d = 1'b0;
    credit_d       = rsp_credit;
    grant_push     = 1'b0;
    grant_idle     = 1'b0;
    rsp_ret_add    = '0;

    if (rsp_abandon) begin
      rsp_idx_d   = '0;
      rsp_drop_d  = 1'b0;
      rsp_held_d  = '0;
      rsp_ret_add = 3'(rsp_held_q);
    end

    if (buf_pop[VC_RSP]) begin
      rsp_asm_d = rsp_pkt;
      if (rsp_drop_q) begin
        rsp_drop_d  = !head_last[VC_RSP];
        rsp_ret_add = 3'd1;
      end else begin
        if (rsp_idx_q == '0) begin
          rsp_route_d = head_route[VC_RSP];
        end
        if (rsp_idx_q == '0 && (rsp_expect == '0 || head_route[VC_RSP].dst_tile != tile_id_i
                                || head_route[VC_RSP].flits != 9'(rsp_expect))) begin
          rsp_bad     = 1'b1;
          rsp_drop_d  = !head_last[VC_RSP];
          rsp_ret_add = 3'd1;
        end else if (rsp_idx_q == rsp_expect - 1'b1) begin
          rsp_idx_d  = '0;
          rsp_held_d = '0;
          if (!head_last[VC_RSP]) begin
            rsp_bad    = 1'b1;
            rsp_drop_d = 1'b1;
          end else begin
            unique case (rsp_msg)
              MSG_RESULT: begin
                rsp_bad = rsp_result.dst.tile != tile_id_i || 32'(rsp_result.dst.core) >= CoreSlots;
                result_valid_d = !rsp_bad;
              end
              MSG_CREDIT: begin
                rsp_bad        = rsp_credit.tile != rsp_route_d.src_tile;
                credit_valid_d = !rsp_bad;
              end
              default: begin
                grant_idle = rsp_grant.dst.tile == tile_id_i && grant_slot_core && !grant_expected;
                rsp_bad = rsp_grant.dst.tile != tile_id_i || !grant_expected;
                grant_push = !rsp_bad;
              end
            endcase
          end
          // A grant's credits stay with it in the grant buffer
          if (!grant_push) begin
            rsp_ret_add = 3'(rsp_held_q) + 3'd1;
          end
        end else begin
          rsp_idx_d = rsp_idx_q + 1'b1;
          if (head_last[VC_RSP]) begin
            rsp_bad     = 1'b1;
            rsp_idx_d   = '0;
            rsp_held_d  = '0;
            rsp_ret_add = 3'(rsp_held_q) + 3'd1;
          end else if (rsp_msg == MSG_GRANT) begin
            rsp_held_d = rsp_held_q + 1'b1;
          end else begin
            rsp_ret_add = 3'd1;
          end
        end
      end
    end

    if (grant_pop) begin
      rsp_ret_add = rsp_ret_add + 3'(GrantFlits);
    end
  end

  // Slots waiting for grants
  assign grant_slot_core = 32'(rsp_grant.dst.core) < CoreSlots;
  assign grant_expected  = grant_slot_core && slot_out_q[rsp_grant.dst.core][rsp_grant.slot];

  // A GRANT is taken only for a core slot whose command went out on the link and whose RESULT has
  // not come back. The engine slot counts as a core slot here, because its GRAPH_RECV gets grants
  // the same way.
  always_comb begin
    slot_out_d = slot_out_q;
    if (result_valid_d && 32'(result_d.dst.core) < CoreSlots) begin
      slot_out_d[result_d.dst.core][result_d.slot] = 1'b0;
    end
    if (link_cmd_valid_i && 32'(link_cmd_core_i) < CoreSlots) begin
      slot_out_d[link_cmd_core_i][link_cmd_slot_i] = 1'b1;
    end
  end

  // The partner never holds more credits than this buffer has room for grants
  aln_fifo #(
      .Width($bits(aln_grant_t)),
      .Depth(GrantDepth)
  ) u_grant_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (grant_push),
      .data_i (rsp_grant),
      .full_o (grant_full),
      .pop_i  (grant_pop),
      .data_o (grant_o),
      .empty_o(grant_empty),
      .count_o(grant_count)
  );

  assign grant_valid_o = !grant_empty;
  assign grant_pop = grant_valid_o && grant_ready_i;

  // Data
  assign head_hdr = aln_data_hdr_t'(head_data[VC_BULK][MsgBodyLsb+:DataHdrBits]);
  assign head_beats = beat_count(head_hdr.dst_addr[LaneWidth-1:0], head_hdr.bytes);
  assign head_end_lane = head_hdr.dst_addr[LaneWidth-1:0] + LaneWidth'(head_hdr.bytes) - 1'b1;

  assign data_hdr_valid_o = bulk_hdr_valid_q;
  assign data_hdr_o = bulk_hdr_q;
  assign data_src_o = bulk_src_q;
  // The beats of a packet cut by a link reset are made up with no byte enabled, and an empty
  // packet with the error flag follows, so the transfer fails instead of counting missing bytes.
  // A flit whose last flag disagrees with the header's count is the router's filler after a cut
  // at the sender, so it is passed on the same way and the packet ends there.
  assign beat_misframed = head_last[VC_BULK] != (bulk_left_q == BeatCountWidth'(1));
  // The first beat leaves in the cycle that the sink takes its header. Waiting a cycle more cost
  // every packet a bubble, and 512-byte packets then filled at most 17 of 18 link cycles.
  assign hdr_leaving = bulk_hdr_valid_q && data_hdr_ready_i;
  assign data_beat_valid_o = !bulk_drop_q && (!bulk_hdr_valid_q || hdr_leaving) && bulk_left_q != '0
                             && (bulk_pad_q || (!buf_empty[VC_BULK] && !abandon_due[VC_BULK]
                                                && !rec_waiting[VC_BULK]));
  assign data_beat_o.data = bulk_pad_q ? '0 : head_data[VC_BULK];
  assign data_beat_o.last = bulk_left_q == BeatCountWidth'(1);
  assign data_beat_o.strb  = (bulk_pad_q || beat_misframed) ? '0
                             : (bulk_first_q ? first_strb_q : '1)
                               & ((bulk_left_q == BeatCountWidth'(1)) ? last_strb_q : '1);

  always_comb begin
    bulk_left_d      = bulk_left_q;
    bulk_drop_d      = bulk_drop_q;
    bulk_hdr_valid_d = bulk_hdr_valid_q;
    bulk_hdr_d       = bulk_hdr_q;
    bulk_first_d     = bulk_first_q;
    bulk_src_d       = bulk_src_q;
    first_strb_d     = first_strb_q;
    last_strb_d      = last_strb_q;
    bulk_bad         = 1'b0;
    bulk_frame_bad   = 1'b0;
    bulk_pop         = 1'b0;
    bulk_pad_d       = bulk_pad_q;

    if (bulk_abandon) begin
      bulk_drop_d = 1'b0;
      bulk_pad_d  = bulk_left_q != '0;
    end

    if (hdr_leaving) begin
      bulk_hdr_valid_d = 1'b0;
    end

    if (bulk_hdr_valid_q && !hdr_leaving) begin
      // Header still waits for the sink
    end else if (bulk_drop_q) begin
      bulk_pop = !buf_empty[VC_BULK] && !abandon_due[VC_BULK];
      if (bulk_pop && head_last[VC_BULK]) begin
        bulk_drop_d = 1'b0;
      end
    end else if (bulk_pad_q) begin
      if (data_beat_valid_o && data_beat_ready_i) begin
        bulk_left_d  = bulk_left_q - 1'b1;
        bulk_first_d = 1'b0;
        if (bulk_left_q == BeatCountWidth'(1)) begin
          bulk_pad_d       = 1'b0;
          bulk_hdr_valid_d = 1'b1;
          bulk_hdr_d       = closing_hdr(bulk_hdr_q);
        end
      end
    end else if (bulk_left_q != '0) begin
      bulk_pop = data_beat_valid_o && data_beat_ready_i;
      if (bulk_pop) begin
        bulk_left_d    = bulk_left_q - 1'b1;
        bulk_first_d   = 1'b0;
        bulk_frame_bad = beat_misframed;

        // Misframed packet: an early last flag leaves beats to make up, a late one leaves flits
        // to drop. Either way the transfer is closed with the error flag and logged once.
        if (beat_misframed && bulk_left_q != BeatCountWidth'(1)) begin
          bulk_pad_d = 1'b1;
        end
        if (beat_misframed && bulk_left_q == BeatCountWidth'(1)) begin
          bulk_drop_d      = 1'b1;
          bulk_hdr_valid_d = 1'b1;
          bulk_hdr_d       = closing_hdr(bulk_hdr_q);
        end
      end
    end else if (!bulk_hdr_valid_q && !buf_empty[VC_BULK] && !rec_waiting[VC_BULK]) begin
      bulk_pop   = 1'b1;
      bulk_src_d = head_route[VC_BULK].src_tile;
      if (head_route[VC_BULK].msg != MSG_DATA || head_route[VC_BULK].dst_tile != tile_id_i
          || home_of(
              head_hdr.dst_addr
          ) != tile_id_i || head_route[VC_BULK].flits != 9'(head_beats) + 9'd1 ||
              head_last[VC_BULK] != (head_beats == '0)) begin
        bulk_bad    = 1'b1;
        bulk_drop_d = !head_last[VC_BULK];
      end else begin
        bulk_hdr_valid_d = 1'b1;
        bulk_hdr_d       = head_hdr;
        bulk_left_d      = head_beats;
        bulk_first_d     = 1'b1;
        first_strb_d     = {DataBytes{1'b1}} << head_hdr.dst_addr[LaneWidth-1:0];
        last_strb_d      = {DataBytes{1'b1}} >> (LaneWidth'(DataBytes - 1) - head_end_lane);
      end
    end
  end

  // Credit return, starting with the full buffer once the partner is up
  assign buf_pop[VC_BULK] = bulk_pop;
  assign ret_add[VC_REQ] = 3'(buf_pop[VC_REQ]);
  assign ret_add[VC_RSP] = rsp_ret_add;
  assign ret_add[VC_BULK] = 3'(bulk_pop);

  // While the router side is down it holds no credit of ours, so every buffer that is free after
  // this cycle is owed to it, and returns pulsed meanwhile are lost with its reset
  assign held_flits[VC_REQ] = '0;
  assign held_flits[VC_RSP]  = BufferCountWidth'(rsp_held_q) + BufferCountWidth'(grant_count)
                               * BufferCountWidth'(GrantFlits);
  assign held_flits[VC_BULK] = '0;

  for (genvar c = 0; c < VcCount; c++) begin : gen_return
    assign ret_pulse[c] = link_ready_i && ret_q[c] != '0;
    assign ret_d[c] = link_up_i
        ? ret_q[c] + LinkCreditWidth'(ret_add[c]) - LinkCreditWidth'(ret_pulse[c])
        : LinkCreditWidth'(RxBufferFlits) - LinkCreditWidth'(buf_count[c])
          - LinkCreditWidth'(held_flits[c]) - LinkCreditWidth'(buf_push[c])
          + LinkCreditWidth'(ret_add[c]);
  end

  // Flits still buffered from before a link reset are counted out. Once none is left, a packet
  // they did not finish is dropped, because the router lost its rest.
  for (genvar c = 0; c < VcCount; c++) begin : gen_stale
    assign stale_d[c] = !link_up_i ? buf_count[c] + BufferCountWidth'(buf_push[c])
                                     - BufferCountWidth'(buf_pop[c])
                                   : stale_q[c] - BufferCountWidth'(buf_pop[c] && stale_q[c] != '0);
    assign abandon_due[c] = cut_q[c] && stale_q[c] == '0;
    assign abandon[c] = abandon_due[c] && !rec_waiting[c];
    assign cut_d[c] = !link_up_i || (cut_q[c] && !abandon[c]);
  end

  assign req_abandon = abandon[VC_REQ] && req_idx_q != '0;
  assign rsp_abandon = abandon[VC_RSP] && (rsp_idx_q != '0 || rsp_drop_q);
  assign bulk_abandon = abandon[VC_BULK] && !bulk_pad_q && (bulk_left_q != '0 || bulk_drop_q);
  assign abandon_bad  = req_abandon || (rsp_abandon && rsp_idx_q != '0)
                        || (bulk_abandon && bulk_left_q != '0);

  assign mesh_rx_credit_o = ret_pulse;

  // Bad packet records
  aln_mesh_rx_log u_log (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .req_bad_i      (req_bad || req_abandon),
      .req_rec_i      (req_rec),
      .grant_idle_i   (grant_idle),
      .grant_core_i   (rsp_grant.dst.core),
      .rsp_bad_i      (rsp_bad),
      .rsp_bad_tile_i (rsp_route_d.src_tile),
      .rsp_cut_i      (rsp_abandon && rsp_idx_q != '0),
      .rsp_cut_tile_i (rsp_route_q.src_tile),
      .bulk_bad_i     (bulk_bad || bulk_frame_bad),
      .bulk_bad_tile_i(bulk_src_d),
      .bulk_cut_i     (bulk_abandon && bulk_left_q != '0),
      .bulk_cut_tile_i(bulk_src_q),
      .intake_bad_i   (bad_vc || overrun),
      .intake_tile_i  (in_src_tile),
      .dup_i          (credit_dup_i),
      .dup_tile_i     (credit_q.tile),
      .class_waiting_o(rec_waiting),
      .dup_waiting_o  (dup_waiting),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o),
      .err_ready_i    (err_ready_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_q            <= {VcCount{LinkCreditWidth'(RxBufferFlits)}};
      req_idx_q        <= '0;
      req_drop_q       <= 1'b0;
      rsp_idx_q        <= '0;
      rsp_drop_q       <= 1'b0;
      rsp_held_q       <= '0;
      cmd_valid_q      <= 1'b0;
      result_valid_q   <= 1'b0;
      credit_valid_q   <= 1'b0;
      bulk_left_q      <= '0;
      bulk_drop_q      <= 1'b0;
      bulk_hdr_valid_q <= 1'b0;
      bulk_first_q     <= 1'b0;
      bulk_pad_q       <= 1'b0;
      stale_q          <= '0;
      cut_q            <= '0;
      slot_out_q       <= '0;
    end else begin
      ret_q            <= ret_d;
      req_idx_q        <= req_idx_d;
      req_drop_q       <= req_drop_d;
      rsp_idx_q        <= rsp_idx_d;
      rsp_drop_q       <= rsp_drop_d;
      rsp_held_q       <= rsp_held_d;
      cmd_valid_q      <= cmd_valid_d;
      result_valid_q   <= result_valid_d;
      credit_valid_q   <= credit_valid_d;
      bulk_left_q      <= bulk_left_d;
      bulk_drop_q      <= bulk_drop_d;
      bulk_hdr_valid_q <= bulk_hdr_valid_d;
      bulk_first_q     <= bulk_first_d;
      bulk_pad_q       <= bulk_pad_d;
      stale_q          <= stale_d;
      cut_q            <= cut_d;
      slot_out_q       <= slot_out_d;
    end
  end

  // Message payloads are not reset
  always_ff @(posedge clk_i) begin
    req_route_q  <= req_route_d;
    req_asm_q    <= req_asm_d;
    cmd_q        <= cmd_d;
    rsp_route_q  <= rsp_route_d;
    rsp_asm_q    <= rsp_asm_d;
    result_q     <= result_d;
    credit_q     <= credit_d;
    bulk_hdr_q   <= bulk_hdr_d;
    bulk_src_q   <= bulk_src_d;
    first_strb_q <= first_strb_d;
    last_strb_q  <= last_strb_d;
  end

  assign cmd_valid_o    = cmd_valid_q;
  assign cmd_o          = cmd_q;
  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;
  assign credit_valid_o = credit_valid_q;
  assign credit_o       = credit_q;

  // Assertions
  for (genvar c = 0; c < VcCount; c++) begin : gen_return_assert
    `ALN_ASSERT(ReturnRange_A, ret_q[c] <= LinkCreditWidth'(RxBufferFlits))
    `ALN_ASSERT(BufferAndReturnBound_A, 32'(buf_count[c]) + 32'(ret_q[c]) <= RxBufferFlits)
    `ALN_ASSERT(ReturnNoOverflow_A,
                32'(ret_q[c]) + 32'(ret_add[c]) - 32'(ret_pulse[c]) <= RxBufferFlits)
    `ALN_ASSERT(StaleWithinBuffer_A, stale_q[c] <= buf_count[c])
    `ALN_ASSERT(BufferNoOverrun_A,
                mesh_rx_valid_i && mesh_rx_flit_i.vc == aln_vc_e'(c) |-> !buf_full[c])
  end

  `ALN_ASSERT(GrantBufferNoOverflow_A, grant_push |-> !grant_full)
  `ALN_ASSERT(GrantHeldBound_A, 32'(rsp_held_q) < GrantFlits)
  `ALN_ASSERT(
      RspCreditConserved_A,
      32'(buf_count[VC_RSP]) + 32'(rsp_held_q) + 32'(grant_count) * GrantFlits + 32'(ret_q[VC_RSP]) <= RxBufferFlits)
  `ALN_ASSERT(NoBadVc_A, !bad_vc)
  `ALN_ASSERT_STABLE(DataHdrStable_A, data_hdr_valid_o, data_hdr_ready_i, data_hdr_o)
  `ALN_ASSERT_STABLE(DataBeatStable_A, data_beat_valid_o, data_beat_ready_i, data_beat_o)
  `ALN_ASSERT_STABLE(GrantStable_A, grant_valid_o, grant_ready_i, grant_o)
  `ALN_ASSERT(GrantOnlyToWaitingSlot_A,
              grant_push |-> grant_slot_core && slot_out_q[rsp_grant.dst.core][rsp_grant.slot])
  `ALN_ASSERT(FaultOnlyMidPacket_A, req_drop_q |-> req_idx_q != '0)
  `ALN_ASSERT(PadOnlyInBeats_A, bulk_pad_q |-> bulk_left_q != '0 && !bulk_drop_q)
  `ALN_COVER(PacketCut_C, abandon_bad)
  `ALN_COVER(DataPadded_C, bulk_pad_q && data_beat_valid_o && data_beat_ready_i)
  `ALN_COVER(DataEndsEarly_C, bulk_frame_bad && head_last[VC_BULK])
  `ALN_COVER(DataEndsLate_C, bulk_frame_bad && !head_last[VC_BULK])
  `ALN_COVER(GrantBufferFull_C, grant_full)
  `ALN_ASSERT(DupOnlyWithCredit_A, credit_dup_i |-> credit_valid_q)
  `ALN_COVER(GrantToIdleSlot_C, grant_idle)
  `ALN_COVER(CommandCutShort_C, req_bad && req_idx_q < FlitCountWidth'(CmdFlits - 1))

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < VcCount; c++) begin
        assert (ret_q[c] <= LinkCreditWidth'(RxBufferFlits));
      end
      assert (!grant_push || !grant_full);
      assert (32'(buf_count[VC_RSP]) + 32'(rsp_held_q) + 32'(grant_count) * GrantFlits
              + 32'(ret_q[VC_RSP]) <= RxBufferFlits);
    end
  end
`endif

endmodule
