// Mesh adapter: packets, link credits, request credits and the local loopback
//
// The transmit side turns commands, results, credits, grants and data into packets on three
// classes, or loops them back when this tile is the destination. The receive side reassembles
// them. Here the two meet at one merge point per consumer, where a message from the link always
// wins over a looped-back one, because the link side must keep draining its buffers. Loopback
// messages never wait on the link, so the two paths cannot block each other.
module aln_mesh_adapter
  import aln_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,

    // Link
    output logic                    mesh_tx_valid_o,
    output aln_flit_t               mesh_tx_flit_o,
    input  logic      [VcCount-1:0] mesh_tx_credit_i,
    input  logic                    mesh_rx_valid_i,
    input  aln_flit_t               mesh_rx_flit_i,
    output logic      [VcCount-1:0] mesh_rx_credit_o,
    output logic                    mesh_link_up_o,
    input  logic                    mesh_link_up_i,

    // Core front end
    input  logic        [CoreSlots-1:0] fe_cmd_valid_i,
    input  aln_cmd_t    [CoreSlots-1:0] fe_cmd_i,
    output logic        [CoreSlots-1:0] fe_cmd_ready_o,
    output logic                        fe_result_valid_o,
    output aln_result_t                 fe_result_o,

    // Admission and ordering table
    output logic         adm_cmd_valid_o,
    output aln_cmd_t     adm_cmd_o,
    input  logic         adm_credit_valid_i,
    input  aln_core_id_t adm_credit_i,
    output logic         adm_credit_ready_o,
    input  logic         adm_result_valid_i,
    input  aln_result_t  adm_result_i,
    output logic         adm_result_ready_o,
    input  logic         ot_result_valid_i,
    input  aln_result_t  ot_result_i,
    output logic         ot_result_ready_o,

    // Payload mover and graph unit
    input  logic           grant_tx_valid_i,
    input  aln_grant_t     grant_tx_i,
    output logic           grant_tx_ready_o,
    output logic           grant_rx_valid_o,
    output aln_grant_t     grant_rx_o,
    input  logic           grant_rx_ready_i,
    output logic           eng_grant_valid_o,
    output aln_grant_t     eng_grant_o,
    input  logic           eng_grant_ready_i,
    input  logic           data_tx_hdr_valid_i,
    input  aln_data_hdr_t  data_tx_hdr_i,
    output logic           data_tx_hdr_ready_o,
    input  logic           data_tx_beat_valid_i,
    input  aln_data_beat_t data_tx_beat_i,
    output logic           data_tx_beat_ready_o,
    output logic           data_rx_hdr_valid_o,
    output aln_data_hdr_t  data_rx_hdr_o,
    output aln_tile_t      data_rx_src_o,
    input  logic           data_rx_hdr_ready_i,
    output logic           data_rx_beat_valid_o,
    output aln_data_beat_t data_rx_beat_o,
    input  logic           data_rx_beat_ready_i,

    output logic     err_valid_o,
    output aln_err_t err_o,
    input  logic     err_ready_i
);

  `include "aln_assert.svh"

  localparam int unsigned LaneWidth = $clog2(DataBytes);

  typedef enum logic [1:0] {
    OwnerNone,
    OwnerLink,
    OwnerLoop
  } data_owner_e;

  logic partner_up, link_up_q, link_ready_q;
  logic credit_dup;

  logic loop_cmd_valid;
  aln_cmd_t loop_cmd;
  logic link_cmd_valid;
  logic [CoreIdxWidth-1:0] link_cmd_core;
  logic [SlotWidth-1:0] link_cmd_slot;
  logic rx_cmd_valid;
  aln_cmd_t rx_cmd;
  logic adm_cmd_valid_q;
  aln_cmd_t adm_cmd_q;

  logic loop_result_valid, loop_result_ready;
  aln_result_t loop_result;
  logic rx_result_valid;
  aln_result_t rx_result;
  logic fe_result_valid_q;
  aln_result_t fe_result_q;

  logic rx_credit_valid;
  aln_credit_t rx_credit;

  logic loop_grant_valid, loop_grant_ready;
  aln_grant_t loop_grant;
  logic rx_grant_valid, rx_grant_ready;
  aln_grant_t rx_grant;
  logic loop_grant_eng, rx_grant_eng;
  logic mover_grant_free, eng_grant_free;
  logic loop_grant_fits, rx_grant_fits, take_loop_grant, take_rx_grant;
  logic grant_pick_loop_q;
  logic mover_grant_push, eng_grant_push;
  logic mover_grant_full, eng_grant_full, mover_grant_empty, eng_grant_empty;
  aln_grant_t grant_next;

  logic loop_hdr_valid, loop_hdr_ready, loop_beat_valid, loop_beat_ready;
  aln_data_hdr_t  loop_hdr;
  aln_data_beat_t loop_beat;
  logic rx_hdr_valid, rx_hdr_ready, rx_beat_valid, rx_beat_ready;
  aln_data_hdr_t  rx_hdr;
  aln_tile_t      rx_src;
  aln_data_beat_t rx_beat;
  data_owner_e owner_d, owner_q, hdr_source, beat_owner;
  logic hdr_take, hdr_has_beats, beat_phase;
  logic hdr_pending_d, hdr_pending_q;

  logic [CoreSlots-1:0] tx_cmd_ready;
  logic tx_credit_ready, tx_adm_result_ready, tx_ot_result_ready, tx_grant_ready;
  logic tx_hdr_ready, tx_beat_ready;
  logic sink_hdr_valid, sink_beat_valid;

  // The partner's link-up falls with its reset, anywhere in the clock period. It is synchronized
  // here alone, and every register below takes the synchronized level, two cycles after the pin.
  aln_sync u_link_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (mesh_link_up_i),
      .q_o   (partner_up)
  );

  // Link-up: ready to receive right after reset, credits flow while the partner is up too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q    <= 1'b0;
      link_ready_q <= 1'b0;
    end else begin
      link_up_q    <= 1'b1;
      link_ready_q <= link_up_q && partner_up;
    end
  end

  assign mesh_link_up_o = link_up_q;

  aln_mesh_tx u_tx (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .tile_id_i             (tile_id_i),
      .link_ready_i          (link_ready_q),
      .link_up_i             (partner_up),
      .mesh_tx_valid_o       (mesh_tx_valid_o),
      .mesh_tx_flit_o        (mesh_tx_flit_o),
      .mesh_tx_credit_i      (mesh_tx_credit_i),
      .fe_cmd_valid_i        (fe_cmd_valid_i),
      .fe_cmd_i              (fe_cmd_i),
      .fe_cmd_ready_o        (tx_cmd_ready),
      .loop_cmd_valid_o      (loop_cmd_valid),
      .loop_cmd_o            (loop_cmd),
      .loop_cmd_free_i       (!rx_cmd_valid),
      .link_cmd_valid_o      (link_cmd_valid),
      .link_cmd_core_o       (link_cmd_core),
      .link_cmd_slot_o       (link_cmd_slot),
      .credit_rx_valid_i     (rx_credit_valid),
      .credit_rx_i           (rx_credit),
      .adm_credit_valid_i    (adm_credit_valid_i),
      .adm_credit_i          (adm_credit_i),
      .adm_credit_ready_o    (tx_credit_ready),
      .adm_result_valid_i    (adm_result_valid_i),
      .adm_result_i          (adm_result_i),
      .adm_result_ready_o    (tx_adm_result_ready),
      .ot_result_valid_i     (ot_result_valid_i),
      .ot_result_i           (ot_result_i),
      .ot_result_ready_o     (tx_ot_result_ready),
      .loop_result_valid_o   (loop_result_valid),
      .loop_result_o         (loop_result),
      .loop_result_ready_i   (loop_result_ready),
      .grant_tx_valid_i      (grant_tx_valid_i),
      .grant_tx_i            (grant_tx_i),
      .grant_tx_ready_o      (tx_grant_ready),
      .loop_grant_valid_o    (loop_grant_valid),
      .loop_grant_o          (loop_grant),
      .loop_grant_ready_i    (loop_grant_ready),
      .data_tx_hdr_valid_i   (data_tx_hdr_valid_i),
      .data_tx_hdr_i         (data_tx_hdr_i),
      .data_tx_hdr_ready_o   (tx_hdr_ready),
      .data_tx_beat_valid_i  (data_tx_beat_valid_i),
      .data_tx_beat_i        (data_tx_beat_i),
      .data_tx_beat_ready_o  (tx_beat_ready),
      .loop_data_hdr_valid_o (loop_hdr_valid),
      .loop_data_hdr_o       (loop_hdr),
      .loop_data_hdr_ready_i (loop_hdr_ready),
      .loop_data_beat_valid_o(loop_beat_valid),
      .loop_data_beat_o      (loop_beat),
      .loop_data_beat_ready_i(loop_beat_ready),
      .credit_dup_o          (credit_dup)
  );

  aln_mesh_rx u_rx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tile_id_i        (tile_id_i),
      .link_ready_i     (link_ready_q),
      .link_up_i        (partner_up),
      .link_cmd_valid_i (link_cmd_valid),
      .link_cmd_core_i  (link_cmd_core),
      .link_cmd_slot_i  (link_cmd_slot),
      .mesh_rx_valid_i  (mesh_rx_valid_i),
      .mesh_rx_flit_i   (mesh_rx_flit_i),
      .mesh_rx_credit_o (mesh_rx_credit_o),
      .cmd_valid_o      (rx_cmd_valid),
      .cmd_o            (rx_cmd),
      .result_valid_o   (rx_result_valid),
      .result_o         (rx_result),
      .credit_valid_o   (rx_credit_valid),
      .credit_o         (rx_credit),
      .grant_valid_o    (rx_grant_valid),
      .grant_o          (rx_grant),
      .grant_ready_i    (rx_grant_ready),
      .data_hdr_valid_o (rx_hdr_valid),
      .data_hdr_o       (rx_hdr),
      .data_src_o       (rx_src),
      .data_hdr_ready_i (rx_hdr_ready),
      .data_beat_valid_o(rx_beat_valid),
      .data_beat_o      (rx_beat),
      .data_beat_ready_i(rx_beat_ready),
      .credit_dup_i     (credit_dup),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o),
      .err_ready_i      (err_ready_i)
  );

  // Every ready is closed while in reset, so no transfer is taken by logic that is held
  assign fe_cmd_ready_o       = rst_ni ? tx_cmd_ready : '0;
  assign adm_credit_ready_o   = rst_ni && tx_credit_ready;
  assign adm_result_ready_o   = rst_ni && tx_adm_result_ready;
  assign ot_result_ready_o    = rst_ni && tx_ot_result_ready;
  assign grant_tx_ready_o     = rst_ni && tx_grant_ready;
  assign data_tx_hdr_ready_o  = rst_ni && tx_hdr_ready;
  assign data_tx_beat_ready_o = rst_ni && tx_beat_ready;

  // Commands to admission
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_cmd_valid_q <= 1'b0;
    end else begin
      adm_cmd_valid_q <= rx_cmd_valid || loop_cmd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    adm_cmd_q <= rx_cmd_valid ? rx_cmd : loop_cmd;
  end

  assign adm_cmd_valid_o   = adm_cmd_valid_q;
  assign adm_cmd_o         = adm_cmd_q;

  // Results to the core front end
  assign loop_result_ready = !rx_result_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_result_valid_q <= 1'b0;
    end else begin
      fe_result_valid_q <= rx_result_valid || loop_result_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    fe_result_q <= rx_result_valid ? rx_result : loop_result;
  end

  assign fe_result_valid_o = fe_result_valid_q;
  assign fe_result_o = fe_result_q;

  // Grants, one output buffer per consumer so a busy graph unit never blocks the mover. Each
  // buffer holds two grants and takes a new one whenever its own count says it has room, so the
  // consumers' ready inputs end in the buffers' registers and a grant still passes every cycle.
  assign loop_grant_eng = 32'(loop_grant.dst.core) == EngineSlot;
  assign rx_grant_eng = 32'(rx_grant.dst.core) == EngineSlot;
  assign mover_grant_free = !mover_grant_full;
  assign eng_grant_free = !eng_grant_full;
  assign loop_grant_fits = loop_grant_valid && (loop_grant_eng ? eng_grant_free : mover_grant_free);
  assign rx_grant_fits = rx_grant_valid && (rx_grant_eng ? eng_grant_free : mover_grant_free);
  assign take_loop_grant = loop_grant_fits && (grant_pick_loop_q || !rx_grant_fits);
  assign take_rx_grant = rx_grant_fits && !take_loop_grant;
  assign loop_grant_ready = take_loop_grant;
  assign rx_grant_ready = take_rx_grant;
  assign grant_next = take_loop_grant ? loop_grant : rx_grant;
  assign mover_grant_push = (take_loop_grant && !loop_grant_eng) || (take_rx_grant && !rx_grant_eng);
  assign eng_grant_push = (take_loop_grant && loop_grant_eng) || (take_rx_grant && rx_grant_eng);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_pick_loop_q <= 1'b0;
    end else if (take_loop_grant) begin
      grant_pick_loop_q <= 1'b0;
    end else if (take_rx_grant) begin
      grant_pick_loop_q <= 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  aln_fifo #(
      .Width   ($bits(aln_grant_t)),
      .Depth   (2),
      .HeadFlop(1'b1)
  ) u_mover_grant_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (mover_grant_push),
      .data_i (grant_next),
      .full_o (mover_grant_full),
      .pop_i  (grant_rx_valid_o && grant_rx_ready_i),
      .data_o (grant_rx_o),
      .empty_o(mover_grant_empty),
      .count_o()
  );

  aln_fifo #(
      .Width   ($bits(aln_grant_t)),
      .Depth   (2),
      .HeadFlop(1'b1)
  ) u_eng_grant_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (eng_grant_push),
      .data_i (grant_next),
      .full_o (eng_grant_full),
      .pop_i  (eng_grant_valid_o && eng_grant_ready_i),
      .data_o (eng_grant_o),
      .empty_o(eng_grant_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign grant_rx_valid_o  = !mover_grant_empty;
  assign eng_grant_valid_o = !eng_grant_empty;

  // Data to the bulk sink, whole packets from one source at a time
  function automatic logic has_beats(logic [LaneWidth-1:0] lane, logic [ChunkLenWidth-1:0] bytes);
    return lane != '0 || bytes != '0;
  endfunction

  always_comb begin
    if (owner_q == OwnerNone) begin
      hdr_source = rx_hdr_valid ? OwnerLink : (loop_hdr_valid ? OwnerLoop : OwnerNone);
    end else begin
      hdr_source = hdr_pending_q ? owner_q : OwnerNone;
    end
  end

  assign sink_hdr_valid = hdr_source != OwnerNone;
  assign data_rx_hdr_valid_o = rst_ni && sink_hdr_valid;
  assign data_rx_hdr_o = (hdr_source == OwnerLoop) ? loop_hdr : rx_hdr;
  assign data_rx_src_o = (hdr_source == OwnerLoop) ? tile_id_i : rx_src;
  assign hdr_take = data_rx_hdr_valid_o && data_rx_hdr_ready_i;
  assign hdr_has_beats = has_beats(data_rx_hdr_o.dst_addr[LaneWidth-1:0], data_rx_hdr_o.bytes);
  assign rx_hdr_ready = hdr_source == OwnerLink && data_rx_hdr_ready_i;
  assign loop_hdr_ready = hdr_source == OwnerLoop && data_rx_hdr_ready_i;

  // The first beat may pass in the cycle that its header is taken, so a packet of n beats holds
  // the sink for n cycles and not n + 1
  assign beat_owner = hdr_take ? hdr_source : owner_q;
  assign beat_phase = (owner_q != OwnerNone && !hdr_pending_q) || (hdr_take && hdr_has_beats);
  assign sink_beat_valid = beat_phase && (beat_owner == OwnerLoop ? loop_beat_valid
                                                                  : rx_beat_valid);
  assign data_rx_beat_valid_o = rst_ni && sink_beat_valid;
  assign data_rx_beat_o = (beat_owner == OwnerLoop) ? loop_beat : rx_beat;
  assign rx_beat_ready = beat_phase && beat_owner == OwnerLink && data_rx_beat_ready_i;
  assign loop_beat_ready = beat_phase && beat_owner == OwnerLoop && data_rx_beat_ready_i;

  // The source is fixed as soon as its header is offered, so the offer never changes under the sink
  always_comb begin
    owner_d       = owner_q;
    hdr_pending_d = hdr_pending_q;
    if (hdr_source != OwnerNone) begin
      owner_d       = hdr_source;
      hdr_pending_d = 1'b1;
    end
    if (hdr_take) begin
      owner_d       = hdr_has_beats ? hdr_source : OwnerNone;
      hdr_pending_d = 1'b0;
    end
    if (data_rx_beat_valid_o && data_rx_beat_ready_i && data_rx_beat_o.last) begin
      owner_d = OwnerNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q       <= OwnerNone;
      hdr_pending_q <= 1'b0;
    end else begin
      owner_q       <= owner_d;
      hdr_pending_q <= hdr_pending_d;
    end
  end

  // Assertions
  `ALN_ASSERT(LinkUpLowInReset_A, !link_up_q |-> !link_ready_q)
  `ALN_ASSERT(OneCmdPerCycle_A, !(rx_cmd_valid && loop_cmd_valid))
  `ALN_ASSERT(RxResultNotDropped_A, rx_result_valid && loop_result_valid |-> !loop_result_ready)
  `ALN_ASSERT_STABLE(GrantRxStable_A, grant_rx_valid_o, grant_rx_ready_i, grant_rx_o)
  `ALN_ASSERT_STABLE(EngGrantStable_A, eng_grant_valid_o, eng_grant_ready_i, eng_grant_o)
  `ALN_ASSERT_STABLE(DataRxHdrStable_A, data_rx_hdr_valid_o, data_rx_hdr_ready_i, data_rx_hdr_o)
  `ALN_ASSERT_STABLE(DataRxBeatStable_A, data_rx_beat_valid_o, data_rx_beat_ready_i, data_rx_beat_o)
  `ALN_ASSERT_KNOWN(LinkUpKnown_A, mesh_link_up_o)
  `ALN_ASSERT(
      IdleInReset_A,
      !rst_ni |-> !mesh_tx_valid_o && mesh_rx_credit_o == '0 && !adm_cmd_valid_o && !fe_result_valid_o,
      clk_i, 1'b1)
  `ALN_COVER(LoopAndLinkData_C, rx_hdr_valid && loop_hdr_valid)
  `ALN_COVER(LinkPartnerReset_C, link_up_q && $fell(partner_up))

endmodule
