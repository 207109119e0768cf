// Write pieces of the bulk sink
//
// Each decision of the header check either names bytes to write or beats to drain. We cut an
// accepted packet into pieces that end at 256-byte boundaries, give every piece a write ID and its
// own request, and pair the beats from the link with the pieces in order. The beats of a dropped
// packet are popped without a write.
module aln_mover_sink_write
  import aln_pkg::*;
  import aln_mover_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         decision_push_i,
    input  mv_decision_t decision_i,
    output logic         decision_full_o,

    input  logic                        id_valid_i,
    input  logic     [ MemTagWidth-1:0] id_i,
    output logic                        alloc_o,
    output mv_wtag_t                    alloc_xfer_o,
    output logic     [XferLenWidth-1:0] alloc_offset_o,

    input  logic           beat_valid_i,
    input  aln_data_beat_t beat_i,
    output logic           beat_ready_o,

    output logic           wr_req_valid_o,
    output aln_mem_req_t   wr_req_o,
    input  logic           wr_req_ready_i,
    output logic           wdata_valid_o,
    output aln_mem_wdata_t wdata_o,
    input  logic           wdata_ready_i
);

  `include "aln_assert.svh"

  // No FIFO fill level is needed here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned OffsetWidth = XferLenWidth;
  localparam int unsigned DecisionDepth = 4;
  localparam int unsigned SegDepth = 4;
  localparam int unsigned BeatDepth = 32;
  localparam int unsigned PieceBeats = MaxBurstBytes / DataBytes;
  localparam int unsigned AvailWidth = $clog2(BeatDepth + SegDepth * PacketBeats) + 1;

  // Decisions from the header check
  logic decision_empty, gen_pop, beat_take, seg_last_beat;
  mv_decision_t   decision_head;
  // Beats are counted against their piece, so beat.last is not read
  /* verilator lint_off UNUSEDSIGNAL */
  aln_data_beat_t beat_head;
  /* verilator lint_on UNUSEDSIGNAL */

  aln_fifo #(
      .Width($bits(mv_decision_t)),
      .Depth(DecisionDepth)
  ) u_decision_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (decision_push_i),
      .data_i (decision_i),
      .full_o (decision_full_o),
      .pop_i  (gen_pop),
      .data_o (decision_head),
      .empty_o(decision_empty),
      .count_o()
  );

  // Write requests, one per piece
  //
  // A piece's request goes out only once all of its beats are in the beat queue. Otherwise the
  // memory port would hold its write data channel for beats still on the link, and every other
  // requester's writes would queue behind them.
  typedef struct packed {
    logic                       drop;
    logic [PacketBeatWidth-1:0] beats;
  } seg_t;

  logic gen_active_q;
  aln_maddr_t gen_addr_q;
  logic [ChunkLenWidth-1:0] gen_left_q, gen_bytes_q, next_left, next_bytes;
  logic [PacketBeatWidth-1:0] gen_beats_q, next_beats;
  mv_wtag_t gen_xfer_q;
  logic [OffsetWidth-1:0] gen_offset_q;
  logic seg_full, seg_empty, seg_push;
  seg_t seg_in, seg_head;
  logic gen_drop, gen_req, beat_push;
  logic signed [AvailWidth-1:0] avail_q, need, claim;

  assign gen_drop = !gen_active_q && !decision_empty && !decision_head.accept;
  assign need = AvailWidth'(gen_beats_q);
  assign gen_req = gen_active_q && !seg_full && (!wr_req_valid_o || wr_req_ready_i)
                   && (avail_q >= need) && id_valid_i;
  assign gen_pop = !decision_empty && !gen_active_q && !seg_full;

  // Pieces after the first start on a 256-byte boundary
  always_comb begin
    next_left = gen_left_q - gen_bytes_q;
    next_bytes = (next_left < ChunkLenWidth'(MaxBurstBytes)) ? next_left
                                                              : ChunkLenWidth'(MaxBurstBytes);
    next_beats = PacketBeatWidth'(next_bytes >> BeatOffsetWidth)
                 + PacketBeatWidth'(next_bytes[BeatOffsetWidth-1:0] != '0);
  end

  always_comb begin
    seg_push = 1'b0;
    seg_in   = '0;
    if (gen_drop && !seg_full && decision_head.beats != '0) begin
      seg_push = 1'b1;
      seg_in.drop = 1'b1;
      seg_in.beats = decision_head.beats;
    end else if (gen_req) begin
      seg_push = 1'b1;
      seg_in.beats = gen_beats_q;
    end
  end

  // Beats in the queue that no piece has claimed yet. A dropped packet claims its beats before
  // they arrive, so the count can go below zero.
  assign claim = seg_push ? AvailWidth'(seg_in.beats) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
    end else begin
      avail_q <= avail_q + AvailWidth'(beat_push) - claim;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q   <= 1'b0;
      gen_addr_q     <= '0;
      gen_left_q     <= '0;
      gen_bytes_q    <= '0;
      gen_beats_q    <= '0;
      gen_xfer_q     <= '0;
      gen_offset_q   <= '0;
      wr_req_valid_o <= 1'b0;
      wr_req_o       <= '0;
    end else begin
      if (wr_req_valid_o && wr_req_ready_i) begin
        wr_req_valid_o <= 1'b0;
      end
      if (gen_pop && decision_head.accept) begin
        gen_active_q <= 1'b1;
        gen_addr_q   <= decision_head.addr;
        gen_left_q   <= decision_head.bytes;
        gen_bytes_q  <= decision_head.first;
        gen_beats_q  <= beats_of(decision_head.addr[BeatOffsetWidth-1:0], decision_head.first);
        gen_xfer_q   <= decision_head.xfer;
        gen_offset_q <= decision_head.offset;
      end
      if (gen_req) begin
        wr_req_valid_o <= 1'b1;
        wr_req_o.write <= 1'b1;
        wr_req_o.addr  <= gen_addr_q;
        wr_req_o.bytes <= MemLenWidth'(gen_bytes_q);
        wr_req_o.tag   <= id_i;
        gen_addr_q     <= gen_addr_q + MemAddrWidth'(gen_bytes_q);
        gen_left_q     <= next_left;
        gen_bytes_q    <= next_bytes;
        gen_beats_q    <= next_beats;
        if (next_left == '0) begin
          gen_active_q <= 1'b0;
        end
      end
    end
  end

  aln_fifo #(
      .Width($bits(seg_t)),
      .Depth(SegDepth)
  ) u_seg_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (seg_push),
      .data_i (seg_in),
      .full_o (seg_full),
      .pop_i  (beat_take && seg_last_beat),
      .data_o (seg_head),
      .empty_o(seg_empty),
      .count_o()
  );

  // Beats wait here while their header is checked and until their piece is claimed. The queue
  // holds a piece and most of the next, so the link keeps streaming while a piece is written.
  logic beat_full, beat_empty, beat_pop;
  logic [PacketBeatWidth-1:0] beat_count_q;

  assign beat_ready_o = !beat_full;
  assign beat_push = beat_valid_i && !beat_full;

  aln_fifo #(
      .Width($bits(aln_data_beat_t)),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (beat_push),
      .data_i (beat_i),
      .full_o (beat_full),
      .pop_i  (beat_pop),
      .data_o (beat_head),
      .empty_o(beat_empty),
      .count_o()
  );

  // Beats follow their pieces, or are drained
  assign seg_last_beat = (beat_count_q == seg_head.beats - 1'b1);
  assign wdata_valid_o = !beat_empty && !seg_empty && !seg_head.drop;
  assign wdata_o.data = beat_head.data;
  assign wdata_o.strb = beat_head.strb;
  assign wdata_o.last = seg_last_beat;
  assign beat_take = !beat_empty && !seg_empty && (seg_head.drop || wdata_ready_i);
  assign beat_pop = beat_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (beat_take) begin
      beat_count_q <= seg_last_beat ? '0 : beat_count_q + 1'b1;
    end
  end

  // Write IDs follow the pieces
  assign alloc_o        = gen_req;
  assign alloc_xfer_o   = gen_xfer_q;
  assign alloc_offset_o = gen_offset_q;

  // Assertions
  `ALN_ASSERT(DecisionRoom_A, decision_push_i |-> !decision_full_o)
  `ALN_ASSERT(SegBeats_A, !seg_empty |-> seg_head.beats != '0)
  `ALN_ASSERT(PieceFits_A, gen_active_q |-> gen_beats_q <= PacketBeatWidth'(PieceBeats))
  `ALN_ASSERT(AvailBound_A, avail_q <= $signed(AvailWidth'(BeatDepth)))
  `ALN_ASSERT(PieceInBurst_A, wr_req_valid_o |-> wr_req_o.bytes <= MemLenWidth'(MaxBurstBytes))
  `ALN_ASSERT_STABLE(WrReqStable_A, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ALN_ASSERT_KNOWN(BeatReadyKnown_A, beat_ready_o)

endmodule
