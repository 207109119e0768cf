// Mesh adapter transmit side
//
// Commands, results, credits, grants and data leave here either as packets on the link or, when
// their destination is this tile, on the loopback outputs. Each class has its own serializer, and
// a round-robin picks one class with a flit and a link credit per cycle, so packets of different
// classes interleave flit by flit. Commands also need their core slot's end-to-end credit for the
// home tile, which this side keeps in a table of one bit per core slot and tile.
//
// Packet layout. The head flit carries aln_route_hdr_t in bits [25:0] (flits = packet length
// including the head), bits [31:26] are zero, and the message body starts at bit 32 (MsgBodyLsb).
// The body is the packed message struct, LSB first, continuing from bit 0 of the next flit.
//
//   message  class  body                  flits (Large / Small)
//   CMD      REQ    aln_cmd_t, 294 bits   2 / 3
//   RESULT   RSP    aln_result_t, 154     1 / 2
//   GRANT    RSP    aln_grant_t, 144      1 / 2
//   CREDIT   RSP    aln_credit_t, 16      1 / 1
//   DATA     BULK   aln_data_hdr_t, 91    1 + beats / 1 + beats
//
// Body bit ranges:
//   CMD     slot [3:0], src.core [7:4], src.tile [14:8], domain [18:15], wait_budget [34:19],
//           length [47:35], operand2 [111:48], operand1 [175:112], operand0 [239:176],
//           handle [287:240], opcode [293:288]
//   RESULT  result1 [63:0], result0 [127:64], status [131:128], opcode [137:132], slot [141:138],
//           dst.core [145:142], dst.tile [152:146], pushed [153]
//   GRANT   xfer_id [8:0], last [9], total [28:10], bytes [38:29], dst_addr [86:39],
//           src_addr [134:87], slot [138:135], dst.core [142:139], dst.tile [149:143]
//   CREDIT  cores [8:0] (one bit per core slot), tile [15:9] (the home returning them)
//   DATA    total [18:0], error [19], last [20], bytes [30:21], dst_addr [78:31],
//           xfer_id [87:79], kind [89:88], sent to home_of(dst_addr)
//
// A DATA head is followed by beats = ceil((dst_addr mod DataBytes + bytes) / DataBytes) flits,
// each the beat's data with lanes at the destination offset. Strobes are not sent, because the
// receiver rebuilds them from dst_addr and bytes. Every packet sets flit.last on its final flit.
module aln_mesh_tx
  import aln_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,
    input logic      link_ready_i,
    // Partner's link-up, synchronized
    input logic      link_up_i,

    // Link
    output logic                    mesh_tx_valid_o,
    output aln_flit_t               mesh_tx_flit_o,
    input  logic      [VcCount-1:0] mesh_tx_credit_i,

    // Commands from the core slots
    input  logic     [   CoreSlots-1:0] fe_cmd_valid_i,
    input  aln_cmd_t [   CoreSlots-1:0] fe_cmd_i,
    output logic     [   CoreSlots-1:0] fe_cmd_ready_o,
    output logic                        loop_cmd_valid_o,
    output aln_cmd_t                    loop_cmd_o,
    input  logic                        loop_cmd_free_i,
    output logic                        link_cmd_valid_o,
    output logic     [CoreIdxWidth-1:0] link_cmd_core_o,
    output logic     [   SlotWidth-1:0] link_cmd_slot_o,

    // Request credits
    input  logic         credit_rx_valid_i,
    input  aln_credit_t  credit_rx_i,
    input  logic         adm_credit_valid_i,
    input  aln_core_id_t adm_credit_i,
    output logic         adm_credit_ready_o,

    // Results
    input  logic        adm_result_valid_i,
    input  aln_result_t adm_result_i,
    output logic        adm_result_ready_o,
    input  logic        ot_result_valid_i,
    input  aln_result_t ot_result_i,
    output logic        ot_result_ready_o,
    output logic        loop_result_valid_o,
    output aln_result_t loop_result_o,
    input  logic        loop_result_ready_i,

    // Grants
    input  logic       grant_tx_valid_i,
    input  aln_grant_t grant_tx_i,
    output logic       grant_tx_ready_o,
    output logic       loop_grant_valid_o,
    output aln_grant_t loop_grant_o,
    input  logic       loop_grant_ready_i,

    // Data
    input  logic           data_tx_hdr_valid_i,
    input  aln_data_hdr_t  data_tx_hdr_i,
    output logic           data_tx_hdr_ready_o,
    input  logic           data_tx_beat_valid_i,
    input  aln_data_beat_t data_tx_beat_i,
    output logic           data_tx_beat_ready_o,
    output logic           loop_data_hdr_valid_o,
    output aln_data_hdr_t  loop_data_hdr_o,
    input  logic           loop_data_hdr_ready_i,
    output logic           loop_data_beat_valid_o,
    output aln_data_beat_t loop_data_beat_o,
    input  logic           loop_data_beat_ready_i,

    output logic credit_dup_o
);

  `include "aln_assert.svh"

  localparam int unsigned CmdBits = $bits(aln_cmd_t);
  localparam int unsigned ResultBits = $bits(aln_result_t);
  localparam int unsigned GrantBits = $bits(aln_grant_t);
  localparam int unsigned CmdFlits = (MsgBodyLsb + CmdBits + FlitWidth - 1) / FlitWidth;
  localparam int unsigned ResultFlits = (MsgBodyLsb + ResultBits + FlitWidth - 1) / FlitWidth;
  localparam int unsigned GrantFlits = (MsgBodyLsb + GrantBits + FlitWidth - 1) / FlitWidth;
  localparam int unsigned RspFlits = (ResultFlits > GrantFlits) ? ResultFlits : GrantFlits;
  localparam int unsigned CmdPktBits = CmdFlits * FlitWidth;
  localparam int unsigned RspPktBits = RspFlits * FlitWidth;
  localparam int unsigned LaneWidth = $clog2(DataBytes);
  localparam int unsigned CmdIndexWidth = (CoreSlots > 1) ? $clog2(CoreSlots) : 1;
  localparam int unsigned TileIdxWidth = (Tiles > 1) ? $clog2(Tiles) : 1;
  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned LinkCreditWidth = $clog2(RxBufferFlits + 1);
  localparam int unsigned FlitCountWidth = $clog2(CmdFlits + 1);

  typedef enum logic [2:0] {
    BulkIdle,
    BulkHead,
    BulkBeats,
    BulkLoop,
    BulkDrop
  } bulk_state_e;

  typedef enum int unsigned {
    RspAdmResult = 0,
    RspOtResult  = 1,
    RspCredit    = 2,
    RspGrant     = 3,
    RspSources   = 4
  } rsp_source_e;

  function automatic aln_route_hdr_t route(aln_tile_t src, aln_tile_t dst, aln_msg_e msg,
                                           logic [8:0] flits);
    aln_route_hdr_t hdr;
    hdr.flits    = flits;
    hdr.msg      = msg;
    hdr.src_tile = src;
    hdr.dst_tile = dst;
    return hdr;
  endfunction

  function automatic logic [BeatCountWidth-1:0] beat_count(logic [LaneWidth-1:0] lane,
                                                           logic [ChunkLenWidth-1:0] bytes);
    logic [BeatCountWidth+LaneWidth-1:0] span;
    span = (BeatCountWidth + LaneWidth)'(lane) + (BeatCountWidth + LaneWidth)'(bytes)
           + (BeatCountWidth + LaneWidth)'(DataBytes - 1);
    return BeatCountWidth'(span >> LaneWidth);
  endfunction

  // Link credits and class select
  logic [VcCount-1:0][LinkCreditWidth-1:0] link_credit_d, link_credit_q;
  logic [VcCount-1:0] class_avail, class_req, class_send;
  logic [VcCount-1:0][FlitWidth-1:0] class_data;
  logic [VcCount-1:0] class_last;
  logic send_req, send_rsp, send_bulk;

  // Serializers
  logic [CmdPktBits-1:0] req_pkt_d, req_pkt_q;
  logic [FlitCountWidth-1:0] req_left_d, req_left_q;
  logic req_free, req_load;
  logic [VcCount-1:0] mid_d, mid_q;
  logic link_up_q, link_fall;
  logic req_cut, rsp_cut, bulk_cut;
  logic [SlotWidth-1:0] req_slot_q;
  logic [TileIdxWidth-1:0] req_home_q;
  logic [RspPktBits-1:0] rsp_pkt_d, rsp_pkt_q;
  logic [FlitCountWidth-1:0] rsp_left_d, rsp_left_q;
  logic rsp_free, rsp_load;
  logic [RspPktBits-1:0] rsp_load_pkt;
  logic [FlitCountWidth-1:0] rsp_load_flits;

  bulk_state_e bulk_state_d, bulk_state_q;
  logic [FlitWidth-1:0] bulk_head_d, bulk_head_q;
  logic [BeatCountWidth-1:0] bulk_left_d, bulk_left_q;
  logic bulk_free;
  logic [BeatCountWidth-1:0] tx_beats;
  logic data_local;

  // Command arbitration and request credits
  logic [CoreSlots-1:0][Tiles-1:0] req_credit_d, req_credit_q;
  logic [CoreSlots-1:0] cmd_local, cmd_credit, cmd_eligible, cmd_grant;
  aln_tile_t [CoreSlots-1:0] cmd_home;
  aln_cmd_t cmd_sel;
  logic [SlotWidth-1:0] cmd_sel_slot;
  logic [CmdIndexWidth-1:0] cmd_grant_index;
  aln_tile_t cmd_sel_home;
  logic cmd_sel_local, cmd_take;

  // Credit merge register for one remote tile
  logic credit_pend_valid_d, credit_pend_valid_q;
  aln_credit_t credit_pend_d, credit_pend_q;
  logic adm_credit_local, adm_credit_take;

  // Response sources
  logic [RspSources-1:0] rsp_req, rsp_grant;
  logic adm_result_local, ot_result_local, grant_local;
  logic loop_pick_ot_d, loop_pick_ot_q;
  logic loop_take_adm, loop_take_ot;

  logic tx_valid_d, tx_valid_q;
  aln_flit_t tx_flit_d, tx_flit_q;

  // Command arbitration
  for (genvar s = 0; s < CoreSlots; s++) begin : gen_cmd_slot
    assign cmd_home[s] = home_of(fe_cmd_i[s].handle);
    assign cmd_local[s] = cmd_home[s] == tile_id_i;
    assign cmd_credit[s] = req_credit_q[s][TileIdxWidth'(cmd_home[s])];
    assign cmd_eligible[s] = fe_cmd_valid_i[s] && cmd_credit[s]
                             && (cmd_local[s] ? loop_cmd_free_i : req_free);
  end

  aln_rr_arb #(
      .Width(CoreSlots)
  ) u_cmd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cmd_eligible),
      .grant_o  (cmd_grant),
      .advance_i(1'b1)
  );

  aln_onehot_index #(
      .Width(CoreSlots)
  ) u_cmd_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(cmd_grant),
      .index_o (cmd_grant_index)
  );

  // The command and its home are picked by AND-OR on the one-hot grant, not through its index,
  // because the grant comes late, after the credit lookup and the arbiter, and the picked command
  // feeds the admission and request packet registers. Without a grant the fields stay zero,
  // because the receive side sees the link command fields while the pick is idle.
  always_comb begin
    cmd_sel       = '0;
    cmd_sel_home  = '0;
    cmd_sel_local = 1'b0;
    for (int s = 0; s < CoreSlots; s++) begin
      cmd_sel |= cmd_grant[s] ? fe_cmd_i[s] : '0;
      cmd_sel_home |= cmd_grant[s] ? cmd_home[s] : '0;
      cmd_sel_local |= cmd_grant[s] && cmd_local[s];
    end
  end

  assign cmd_take         = |cmd_grant;
  assign cmd_sel_slot     = cmd_take ? SlotWidth'(cmd_grant_index) : '0;
  assign fe_cmd_ready_o   = cmd_grant;
  assign loop_cmd_valid_o = cmd_take && cmd_sel_local;
  assign loop_cmd_o       = cmd_sel;
  assign req_load         = cmd_take && !cmd_sel_local;
  assign link_cmd_valid_o = req_load;
  assign link_cmd_core_o  = CoreIdxWidth'(cmd_sel_slot);
  assign link_cmd_slot_o  = cmd_sel.slot;

  // Request credit table
  assign adm_credit_local = adm_credit_i.tile == tile_id_i;
  assign adm_credit_take  = adm_credit_valid_i && adm_credit_ready_o;

  always_comb begin
    req_credit_d = req_credit_q;
    for (int s = 0; s < CoreSlots; s++) begin
      if (cmd_grant[s]) begin
        req_credit_d[s][TileIdxWidth'(cmd_home[s])] = 1'b0;
      end
    end
    if (adm_credit_take && adm_credit_local && 32'(adm_credit_i.core) < CoreSlots) begin
      req_credit_d[adm_credit_i.core][TileIdxWidth'(tile_id_i)] = 1'b1;
    end
    if (credit_rx_valid_i) begin
      for (int s = 0; s < CoreSlots; s++) begin
        if (credit_rx_i.cores[s]) begin
          req_credit_d[s][TileIdxWidth'(credit_rx_i.tile)] = 1'b1;
        end
      end
    end
    // A command cut off by a link reset never reaches its home, so its credit comes back here
    if (req_cut) begin
      req_credit_d[req_slot_q][req_home_q] = 1'b1;
    end
  end

  // A CREDIT for a credit that is already here is left over from before a reset and only logged
  always_comb begin
    credit_dup_o = 1'b0;
    for (int s = 0; s < CoreSlots; s++) begin
      if (credit_rx_valid_i && credit_rx_i.cores[s]
          && req_credit_q[s][TileIdxWidth'(credit_rx_i.tile)]) begin
        credit_dup_o = 1'b1;
      end
    end
  end

  // Credits for other tiles merge while they wait for the response serializer
  always_comb begin
    credit_pend_valid_d = credit_pend_valid_q;
    credit_pend_d = credit_pend_q;
    adm_credit_ready_o  = adm_credit_local || !credit_pend_valid_q
                          || credit_pend_q.tile == adm_credit_i.tile || rsp_grant[RspCredit];
    if (rsp_grant[RspCredit]) begin
      credit_pend_valid_d = 1'b0;
      credit_pend_d.cores = '0;
    end
    if (adm_credit_take && !adm_credit_local) begin
      credit_pend_valid_d = 1'b1;
      credit_pend_d.tile = adm_credit_i.tile;
      credit_pend_d.cores[adm_credit_i.core] = 1'b1;
    end
  end

  // Results: local ones loop back, others go out on the response class
  assign adm_result_local = adm_result_i.dst.tile == tile_id_i;
  assign ot_result_local = ot_result_i.dst.tile == tile_id_i;
  assign grant_local = grant_tx_i.dst.tile == tile_id_i;

  assign loop_take_adm = loop_result_ready_i && adm_result_valid_i && adm_result_local
                         && !(loop_pick_ot_q && ot_result_valid_i && ot_result_local);
  assign loop_take_ot  = loop_result_ready_i && ot_result_valid_i && ot_result_local
                         && !loop_take_adm;

  assign loop_result_valid_o = (adm_result_valid_i && adm_result_local)
                               || (ot_result_valid_i && ot_result_local);
  assign loop_result_o = (ot_result_valid_i && ot_result_local
                          && (loop_pick_ot_q || !(adm_result_valid_i && adm_result_local)))
                         ? ot_result_i : adm_result_i;
  assign loop_pick_ot_d = loop_take_adm ? 1'b1 : (loop_take_ot ? 1'b0 : loop_pick_ot_q);

  assign loop_grant_valid_o = grant_tx_valid_i && grant_local;
  assign loop_grant_o = grant_tx_i;

  assign rsp_req[RspAdmResult] = rsp_free && adm_result_valid_i && !adm_result_local;
  assign rsp_req[RspOtResult] = rsp_free && ot_result_valid_i && !ot_result_local;
  assign rsp_req[RspCredit] = rsp_free && credit_pend_valid_q;
  assign rsp_req[RspGrant] = rsp_free && grant_tx_valid_i && !grant_local;

  aln_rr_arb #(
      .Width(RspSources)
  ) u_rsp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rsp_req),
      .grant_o  (rsp_grant),
      .advance_i(1'b1)
  );

  assign rsp_load = |rsp_grant;

  assign adm_result_ready_o = adm_result_local ? loop_take_adm : rsp_grant[RspAdmResult];
  assign ot_result_ready_o = ot_result_local ? loop_take_ot : rsp_grant[RspOtResult];
  assign grant_tx_ready_o = grant_local ? loop_grant_ready_i : rsp_grant[RspGrant];

  always_comb begin
    rsp_load_pkt   = '0;
    rsp_load_flits = '0;
    unique case (1'b1)
      rsp_grant[RspAdmResult]: begin
        rsp_load_pkt = RspPktBits'({
          adm_result_i, 6'b0, route(tile_id_i, adm_result_i.dst.tile, MSG_RESULT, 9'(ResultFlits))
        });
        rsp_load_flits = FlitCountWidth'(ResultFlits);
      end
      rsp_grant[RspOtResult]: begin
        rsp_load_pkt = RspPktBits'({
          ot_result_i, 6'b0, route(tile_id_i, ot_result_i.dst.tile, MSG_RESULT, 9'(ResultFlits))
        });
        rsp_load_flits = FlitCountWidth'(ResultFlits);
      end
      rsp_grant[RspCredit]: begin
        rsp_load_pkt = RspPktBits'({
          tile_id_i,
          credit_pend_q.cores,
          6'b0,
          route(tile_id_i, credit_pend_q.tile, MSG_CREDIT, 9'd1)
        });
        rsp_load_flits = FlitCountWidth'(1);
      end
      rsp_grant[RspGrant]: begin
        rsp_load_pkt = RspPktBits'({
          grant_tx_i, 6'b0, route(tile_id_i, grant_tx_i.dst.tile, MSG_GRANT, 9'(GrantFlits))
        });
        rsp_load_flits = FlitCountWidth'(GrantFlits);
      end
      default: ;
    endcase
  end

  // Request and response serializers
  assign req_free = (req_left_q == '0) || (req_left_q == FlitCountWidth'(1) && send_req);
  assign rsp_free = (rsp_left_q == '0) || (rsp_left_q == FlitCountWidth'(1) && send_rsp);

  // Link reset: a packet with flits already sent is abandoned, because the router drops its
  // start. One that has not started waits for the link to come back.
  assign req_cut  = !link_up_i && mid_q[VC_REQ] && !send_req;
  assign rsp_cut  = !link_up_i && mid_q[VC_RSP] && !send_rsp;
  assign bulk_cut = !link_up_i && bulk_state_q == BulkBeats && !send_bulk;

  for (genvar c = 0; c < VcCount; c++) begin : gen_mid
    assign mid_d[c] = class_send[c] ? !class_last[c] : (link_up_i && mid_q[c]);
  end

  always_comb begin
    req_pkt_d  = req_pkt_q;
    req_left_d = req_left_q;
    if (req_cut) begin
      req_left_d = '0;
    end
    if (send_req) begin
      req_pkt_d  = req_pkt_q >> FlitWidth;
      req_left_d = req_left_q - 1'b1;
    end
    if (req_load) begin
      req_pkt_d = CmdPktBits'({
        cmd_sel, 6'b0, route(tile_id_i, cmd_sel_home, MSG_CMD, 9'(CmdFlits))
      });
      req_left_d = FlitCountWidth'(CmdFlits);
    end
  end

  always_comb begin
    rsp_pkt_d  = rsp_pkt_q;
    rsp_left_d = rsp_left_q;
    if (rsp_cut) begin
      rsp_left_d = '0;
    end
    if (send_rsp) begin
      // Widened first because a response packet can be a single flit, and a shift by the whole
      // width is out of range
      rsp_pkt_d  = RspPktBits'({FlitWidth'(0), rsp_pkt_q} >> FlitWidth);
      rsp_left_d = rsp_left_q - 1'b1;
    end
    if (rsp_load) begin
      rsp_pkt_d  = rsp_load_pkt;
      rsp_left_d = rsp_load_flits;
    end
  end

  // Data: one packet at a time, to the link or looped back
  assign data_local = home_of(data_tx_hdr_i.dst_addr) == tile_id_i;
  assign tx_beats = beat_count(data_tx_hdr_i.dst_addr[LaneWidth-1:0], data_tx_hdr_i.bytes);
  assign bulk_free  = (bulk_state_q == BulkIdle)
                      || (send_bulk && bulk_state_q == BulkHead && bulk_left_q == '0)
                      || (send_bulk && bulk_state_q == BulkBeats
                          && bulk_left_q == BeatCountWidth'(1));

  always_comb begin
    bulk_state_d           = bulk_state_q;
    bulk_head_d            = bulk_head_q;
    bulk_left_d            = bulk_left_q;
    data_tx_hdr_ready_o    = 1'b0;
    data_tx_beat_ready_o   = 1'b0;
    loop_data_hdr_valid_o  = 1'b0;
    loop_data_beat_valid_o = 1'b0;

    unique case (bulk_state_q)
      BulkHead: begin
        if (send_bulk) begin
          bulk_state_d = (bulk_left_q == '0) ? BulkIdle : BulkBeats;
        end
      end
      BulkBeats: begin
        data_tx_beat_ready_o = send_bulk;
        if (send_bulk) begin
          bulk_left_d = bulk_left_q - 1'b1;
          if (bulk_left_q == BeatCountWidth'(1)) begin
            bulk_state_d = BulkIdle;
          end
        end
      end
      BulkDrop: begin
        data_tx_beat_ready_o = 1'b1;
        if (data_tx_beat_valid_i && data_tx_beat_i.last) begin
          bulk_state_d = BulkIdle;
        end
      end
      BulkLoop: begin
        loop_data_beat_valid_o = data_tx_beat_valid_i;
        data_tx_beat_ready_o   = loop_data_beat_ready_i;
        if (data_tx_beat_valid_i && loop_data_beat_ready_i && data_tx_beat_i.last) begin
          bulk_state_d = BulkIdle;
        end
      end
      default: ;
    endcase

    // The rest of a cut data packet is taken from the mover and dropped
    if (bulk_cut) begin
      bulk_state_d = BulkDrop;
    end

    // The next header loads as the previous packet's final flit leaves
    if (bulk_free && data_tx_hdr_valid_i) begin
      if (data_local) begin
        if (bulk_state_q == BulkIdle) begin
          loop_data_hdr_valid_o = 1'b1;
          data_tx_hdr_ready_o   = loop_data_hdr_ready_i;
          if (loop_data_hdr_ready_i && tx_beats != '0) begin
            bulk_state_d = BulkLoop;
          end
        end
      end else begin
        data_tx_hdr_ready_o = 1'b1;
        bulk_state_d = BulkHead;
        bulk_left_d = tx_beats;
        bulk_head_d = FlitWidth'({
          data_tx_hdr_i,
          6'b0,
          route(tile_id_i, home_of(data_tx_hdr_i.dst_addr), MSG_DATA, 9'(tx_beats) + 9'd1)
        });
      end
    end
  end

  assign loop_data_hdr_o = data_tx_hdr_i;
  assign loop_data_beat_o = data_tx_beat_i;

  // Class select, one flit per cycle
  assign class_avail[VC_REQ] = req_left_q != '0;
  assign class_avail[VC_RSP] = rsp_left_q != '0;
  assign class_avail[VC_BULK] = (bulk_state_q == BulkHead)
                                || (bulk_state_q == BulkBeats && data_tx_beat_valid_i);

  assign class_data[VC_REQ] = req_pkt_q[FlitWidth-1:0];
  assign class_data[VC_RSP] = rsp_pkt_q[FlitWidth-1:0];
  assign class_data[VC_BULK] = (bulk_state_q == BulkHead) ? bulk_head_q : data_tx_beat_i.data;
  assign class_last[VC_REQ] = req_left_q == FlitCountWidth'(1);
  assign class_last[VC_RSP] = rsp_left_q == FlitCountWidth'(1);
  assign class_last[VC_BULK] = (bulk_state_q == BulkHead) ? (bulk_left_q == '0)
                                                          : (bulk_left_q == BeatCountWidth'(1));

  for (genvar c = 0; c < VcCount; c++) begin : gen_class_req
    assign class_req[c] = link_ready_i && class_avail[c] && link_credit_q[c] != '0;
  end

  aln_rr_arb #(
      .Width(VcCount)
  ) u_class_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (class_req),
      .grant_o  (class_send),
      .advance_i(1'b1)
  );

  assign send_req  = class_send[VC_REQ];
  assign send_rsp  = class_send[VC_RSP];
  assign send_bulk = class_send[VC_BULK];

  // A flit picked once the link is seen down is not sent. The link-up comes through a synchronizer,
  // so the flits of the two cycles before that reach a router in reset, which drops them.
  always_comb begin
    tx_valid_d = |class_send && link_up_i;
    tx_flit_d  = '0;
    for (int c = 0; c < VcCount; c++) begin
      if (class_send[c]) begin
        tx_flit_d.data = class_data[c];
        tx_flit_d.last = class_last[c];
        tx_flit_d.vc   = aln_vc_e'(c);
      end
    end
  end

  // The router forgets our buffers when its side of the link goes down, and returns them all when
  // it comes back. Only the fall clears them, because after a reset a partner's first credits may
  // arrive before its link-up does.
  assign link_fall = link_up_q && !link_up_i;

  for (genvar c = 0; c < VcCount; c++) begin : gen_link_credit
    assign link_credit_d[c] = link_fall ? '0
                                        : link_credit_q[c] + LinkCreditWidth'(mesh_tx_credit_i[c])
                                          - LinkCreditWidth'(class_send[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_credit_q       <= '0;
      req_left_q          <= '0;
      rsp_left_q          <= '0;
      bulk_state_q        <= BulkIdle;
      bulk_left_q         <= '0;
      req_credit_q        <= '1;
      credit_pend_valid_q <= 1'b0;
      credit_pend_q       <= '0;
      loop_pick_ot_q      <= 1'b0;
      tx_valid_q          <= 1'b0;
      mid_q               <= '0;
      link_up_q           <= 1'b0;
    end else begin
      link_credit_q       <= link_credit_d;
      req_left_q          <= req_left_d;
      rsp_left_q          <= rsp_left_d;
      bulk_state_q        <= bulk_state_d;
      bulk_left_q         <= bulk_left_d;
      req_credit_q        <= req_credit_d;
      credit_pend_valid_q <= credit_pend_valid_d;
      credit_pend_q       <= credit_pend_d;
      loop_pick_ot_q      <= loop_pick_ot_d;
      tx_valid_q          <= tx_valid_d;
      mid_q               <= mid_d;
      link_up_q           <= link_up_i;
    end
  end

  // Packet and flit payloads are not reset
  always_ff @(posedge clk_i) begin
    req_pkt_q   <= req_pkt_d;
    rsp_pkt_q   <= rsp_pkt_d;
    bulk_head_q <= bulk_head_d;
    tx_flit_q   <= tx_flit_d;
    if (req_load) begin
      req_slot_q <= cmd_sel_slot;
      req_home_q <= TileIdxWidth'(cmd_sel_home);
    end
  end

  assign mesh_tx_valid_o = tx_valid_q;
  assign mesh_tx_flit_o  = tx_flit_q;

  // Assertions
  for (genvar c = 0; c < VcCount; c++) begin : gen_credit_assert
    `ALN_ASSERT(LinkCreditRange_A, link_credit_q[c] <= LinkCreditWidth'(RxBufferFlits))
    `ALN_ASSERT(LinkCreditNoUnderflow_A, class_send[c] |-> link_credit_q[c] != '0)
    `ALN_ASSERT(LinkCreditNoOverflow_A,
                mesh_tx_credit_i[c] && !class_send[c]
                |-> link_credit_q[c] < LinkCreditWidth'(RxBufferFlits))
  end

  `ALN_ASSERT(NoSendBeforeLinkUp_A, !link_ready_i |-> class_send == '0)
  `ALN_ASSERT(CmdTakesCredit_A, cmd_take |-> (|(cmd_grant & cmd_credit)))
  `ALN_ASSERT(
      LocalCreditWasTaken_A,
      adm_credit_take && adm_credit_local |-> !req_credit_q[adm_credit_i.core][TileIdxWidth'(tile_id_i)])
  `ALN_ASSERT(AdmCreditCoreInRange_A, adm_credit_valid_i |-> 32'(adm_credit_i.core) < CoreSlots)
  `ALN_ASSERT(NoCreditsAfterLinkFall_A, link_fall |=> link_credit_q == '0)
  `ALN_ASSERT(CutOnlyMidPacket_A, req_cut |-> req_left_q != '0)
  `ALN_COVER(CmdCut_C, req_cut)
  `ALN_COVER(DataCut_C, bulk_cut)
  `ALN_COVER(DuplicateCredit_C, credit_dup_o)
  `ALN_ASSERT(
      BeatLastMatchesCount_A,
      bulk_state_q == BulkBeats && send_bulk |-> data_tx_beat_i.last == (bulk_left_q == BeatCountWidth'(1)))
  `ALN_ASSERT_STABLE(FeCmdStable_A, fe_cmd_valid_i[0], fe_cmd_ready_o[0], fe_cmd_i[0])
  `ALN_ASSERT_KNOWN(TxValidKnown_A, mesh_tx_valid_o)
  `ALN_COVER(AllClassesBusy_C, class_req == '1)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < VcCount; c++) begin
        assert (link_credit_q[c] <= LinkCreditWidth'(RxBufferFlits));
        assert (!class_send[c] || link_credit_q[c] != '0);
      end
    end
  end
`endif

endmodule
