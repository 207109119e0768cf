// Transfer tracking of the bulk sink
//
// Each DATA header is named to its receive or dequeue expectation, looked up a cycle later and
// decided in the third stage, which hands accepted packets to the write path and counts every
// packet and write response against its transfer. A transfer reports its end from registered
// ready vectors, lowest entry first. The sink's write path and records sit beside this module.
module aln_mover_sink_track
  import aln_pkg::*;
  import aln_mover_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,

    input logic        recv_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_move_t   recv_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        expect_valid_i,
    input aln_expect_t expect_i,
    input logic        buffer_sent_valid_i,
    input aln_ot_idx_t buffer_sent_entry_i,

    input  logic          hdr_valid_i,
    input  aln_data_hdr_t hdr_i,
    input  aln_tile_t     hdr_src_i,
    output logic          hdr_ready_o,

    // Write path
    output logic         decision_push_o,
    output mv_decision_t decision_o,
    input  logic         decision_full_i,

    // Write responses and error records
    input  logic         rsp_valid_i,
    input  logic         rsp_error_i,
    input  mv_wtag_t     rsp_xfer_i,
    input  mv_wtag_t     look_xfer_i,
    output aln_maddr_t   xfer_base_o,
    output aln_core_id_t xfer_src_o,
    output aln_opcode_e  xfer_opcode_o,
    output logic         drop_valid_o,
    output aln_err_t     drop_o,

    output logic             recv_done_valid_o,
    output aln_move_done_t   recv_done_o,
    output logic             expect_done_valid_o,
    output aln_expect_done_t expect_done_o,

    output logic                            arrival_valid_o,
    output aln_ot_idx_t                     arrival_entry_o,
    output logic        [ChunkLenWidth-1:0] arrival_bytes_o,
    output logic                            notice_valid_o,
    output aln_ot_idx_t                     notice_entry_o,
    output logic        [ XferLenWidth-1:0] notice_bytes_o
);

  `include "aln_assert.svh"

  localparam int unsigned Recvs = OtEntries;
  localparam int unsigned Expects = ExpectEntries;
  localparam int unsigned IndexWidth = MemTagWidth - 1;
  localparam int unsigned OffsetWidth = XferLenWidth;

  typedef logic [IndexWidth-1:0] index_t;

  // Receive and expectation tables
  logic [Recvs-1:0] recv_valid_q, recv_used_q, recv_graph_q, recv_error_q, recv_last_q;
  logic [Recvs-1:0] recv_granted_q, recv_noticed_q;
  aln_maddr_t [Recvs-1:0] recv_base_q;
  logic [Recvs-1:0][XferLenWidth-1:0] recv_length_q, recv_count_q, recv_seen_q, recv_total_q;
  logic [Recvs-1:0][SegCountWidth-1:0] recv_pend_q;
  aln_core_id_t [Recvs-1:0] recv_src_q;

  logic [Expects-1:0] exp_valid_q, exp_error_q, exp_last_q, exp_total_set_q;
  aln_maddr_t [Expects-1:0] exp_base_q;
  aln_tile_t  [Expects-1:0] exp_home_q;
  logic [Expects-1:0][LengthWidth-1:0] exp_length_q, exp_total_q;
  logic [Expects-1:0][LengthWidth:0] exp_count_q;
  logic [Expects-1:0][SegCountWidth-1:0] exp_pend_q;
  logic [Expects-1:0][CoreIdxWidth-1:0] exp_core_q;
  logic [Expects-1:0][SlotWidth-1:0] exp_slot_q;

  function automatic index_t expect_index(logic [CoreIdxWidth-1:0] core,
                                          logic [SlotWidth-1:0] slot);
    return index_t'({core, 3'b000}) + index_t'(core) + index_t'(slot);
  endfunction

  function automatic logic [LengthWidth:0] sat_add(logic [LengthWidth:0] count,
                                                   logic [ChunkLenWidth-1:0] bytes);
    logic [LengthWidth+1:0] sum;
    sum = (LengthWidth + 2)'(count) + (LengthWidth + 2)'(bytes);
    return sum[LengthWidth+1] ? '1 : sum[LengthWidth:0];
  endfunction

  // Header stage 0: name the transfer
  logic h0_valid_q, h0_move;
  aln_data_hdr_t h0_hdr_q;
  logic h0_deq_q, h0_named_q;
  index_t h0_index_q;
  aln_tile_t h0_src_q;
  logic h0_deq, h0_named;
  index_t h0_index;

  always_comb begin
    h0_deq = (hdr_i.kind == XFER_DEQ);
    if (h0_deq) begin
      h0_named = (hdr_i.xfer_id[XferIdWidth-1:CoreIdxWidth+SlotWidth] == '0)
                 && (hdr_i.xfer_id[SlotWidth+:CoreIdxWidth] < CoreIdxWidth'(LocalCores))
                 && (hdr_i.xfer_id[SlotWidth-1:0] < SlotWidth'(ExpectSlots));
      h0_index = expect_index(hdr_i.xfer_id[SlotWidth+:CoreIdxWidth], hdr_i.xfer_id[SlotWidth-1:0]);
    end else begin
      h0_named = (hdr_i.kind == XFER_ENQ || hdr_i.kind == XFER_GRAPH)
                 && (hdr_i.xfer_id < XferIdWidth'(Recvs));
      h0_index = index_t'(hdr_i.xfer_id);
    end
  end

  // Header stage 1: look up the range and take the offset
  logic h1_valid_q, h1_move;
  /* verilator lint_off UNUSEDSIGNAL */
  aln_data_hdr_t h1_hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic h1_deq_q, h1_known_q, h1_tile_ok_q, h1_peer_ok_q;
  logic h1_granted_q, h1_noticed_q, h1_total_same_q, h1_at_base_q;
  index_t h1_index_q;
  logic [MemAddrWidth:0] h1_diff_q;
  logic [XferLenWidth-1:0] h1_length_q;
  aln_core_id_t h1_src_q;
  logic lookup_known;
  aln_maddr_t lookup_base;
  logic [XferLenWidth-1:0] lookup_length;
  aln_core_id_t lookup_name;
  aln_tile_t lookup_peer;
  logic lookup_granted, lookup_noticed, lookup_total_same;
  logic [XferLenWidth-1:0] lookup_total;
  logic notice_take, h1_count;
  logic [CoreIdxWidth-1:0] h0_deq_core;

  assign h0_deq_core = h0_hdr_q.xfer_id[SlotWidth+:CoreIdxWidth];

  // A code-10 record names the last transfer of the packet's kind on its entry, ended or not, so
  // the name does not depend on when the packet comes
  always_comb begin
    lookup_granted = recv_granted_q[h0_index_q[OtIdxWidth-1:0]];
    lookup_noticed = recv_noticed_q[h0_index_q[OtIdxWidth-1:0]];
    lookup_total   = recv_total_q[h0_index_q[OtIdxWidth-1:0]];
    // A notice taken in stage 2 in this cycle is not yet in the table
    if (notice_take && h1_index_q == h0_index_q) begin
      lookup_noticed = 1'b1;
      lookup_total   = h1_hdr_q.total;
    end
    if (h0_deq_q) begin
      lookup_known  = h0_named_q && exp_valid_q[h0_index_q];
      lookup_base   = exp_base_q[h0_index_q];
      lookup_length = XferLenWidth'(exp_length_q[h0_index_q]);
      lookup_peer   = exp_home_q[h0_index_q];
      lookup_name   = h0_named_q ? '{tile: tile_id_i, core: h0_deq_core} : '0;
      // The first packet a dequeue takes sets its total, also when it is taken in stage 2 now
      if (h1_count && h1_deq_q && h1_index_q == h0_index_q) begin
        lookup_total_same = (h0_hdr_q.total == h1_hdr_q.total);
      end else if (exp_total_set_q[h0_index_q]) begin
        lookup_total_same = (h0_hdr_q.total == XferLenWidth'(exp_total_q[h0_index_q]));
      end else begin
        lookup_total_same = (h0_hdr_q.total[XferLenWidth-1:LengthWidth] == '0);
      end
    end else begin
      lookup_known = h0_named_q && recv_valid_q[h0_index_q[OtIdxWidth-1:0]]
                     && (recv_graph_q[h0_index_q[OtIdxWidth-1:0]] == (h0_hdr_q.kind == XFER_GRAPH));
      lookup_base = recv_base_q[h0_index_q[OtIdxWidth-1:0]];
      lookup_length = recv_length_q[h0_index_q[OtIdxWidth-1:0]];
      lookup_peer = recv_src_q[h0_index_q[OtIdxWidth-1:0]].tile;
      lookup_name = (h0_named_q && recv_used_q[h0_index_q[OtIdxWidth-1:0]]
                     && (recv_graph_q[h0_index_q[OtIdxWidth-1:0]] == (h0_hdr_q.kind == XFER_GRAPH)))
                    ? recv_src_q[h0_index_q[OtIdxWidth-1:0]] : '0;
      lookup_total_same = (h0_hdr_q.kind == XFER_GRAPH) ? (h0_hdr_q.total == lookup_total)
                          : (h0_hdr_q.total == lookup_length);
    end
  end

  // Header stage 2: decide, account and queue the writes
  mv_decision_t decision_in;
  logic in_range, in_buffer, ends_ok, belongs, range_fail, expected, graph_packet;
  logic notice_shape, abort_shape;
  logic [OffsetWidth:0] range_end;
  logic [SegCountWidth-1:0] h1_segs;
  logic [BurstOffsetWidth+ChunkLenWidth:0] seg_span;

  // Graph receive phases. Before its notice, a graph receive whose buffer grant has left takes only
  // the notice or the failed last packet, both naming the buffer's beat. After the notice every
  // packet must carry the noticed total, and an empty one is only the error marker of a cut packet.
  // Anything else is a stray, dropped and logged without touching the receive.
  always_comb begin
    graph_packet = !h1_deq_q && (h1_hdr_q.kind == XFER_GRAPH);
    notice_shape = (h1_hdr_q.bytes == '0) && !h1_hdr_q.last && !h1_hdr_q.error;
    abort_shape  = (h1_hdr_q.bytes == '0) && h1_hdr_q.last && h1_hdr_q.error;
    if (!graph_packet) begin
      expected = 1'b1;
    end else if (!h1_noticed_q) begin
      expected = h1_granted_q && h1_at_base_q
                 && ((notice_shape && (h1_hdr_q.total != '0) && (h1_hdr_q.total <= h1_length_q))
                     || (abort_shape && (h1_hdr_q.total == '0)));
    end else begin
      expected = h1_total_same_q && ((h1_hdr_q.bytes != '0) || (h1_hdr_q.error && !h1_hdr_q.last));
    end
    belongs = h1_known_q && h1_tile_ok_q && h1_peer_ok_q
              && (graph_packet ? expected : h1_total_same_q);
  end

  always_comb begin
    range_end = (OffsetWidth + 1)'(h1_diff_q[OffsetWidth-1:0]) + (OffsetWidth + 1)'(h1_hdr_q.bytes);
    // A packet without bytes writes nothing, so only its transfer is checked
    in_buffer = (h1_hdr_q.bytes == '0)
                || (!h1_diff_q[MemAddrWidth] && (h1_diff_q[MemAddrWidth-1:OffsetWidth] == '0)
                    && (range_end <= (OffsetWidth + 1)'(h1_length_q)));
    ends_ok = (h1_hdr_q.bytes == '0)
              || ((range_end <= (OffsetWidth + 1)'(h1_hdr_q.total))
                  && (!h1_hdr_q.last || range_end == (OffsetWidth + 1)'(h1_hdr_q.total)));
    in_range = belongs && in_buffer && ends_ok;
    range_fail = belongs && !in_buffer;
    seg_span = (BurstOffsetWidth + ChunkLenWidth + 1)'(h1_hdr_q.dst_addr[BurstOffsetWidth-1:0])
               + (BurstOffsetWidth + ChunkLenWidth + 1)'(h1_hdr_q.bytes)
               + (BurstOffsetWidth + ChunkLenWidth + 1)'(MaxBurstBytes - 1);
    decision_in.accept = in_range && (h1_hdr_q.bytes != '0);
    h1_segs = decision_in.accept ? SegCountWidth'(seg_span >> BurstOffsetWidth) : '0;
    decision_in.addr = h1_hdr_q.dst_addr[MemAddrWidth-1:0];
    decision_in.bytes = h1_hdr_q.bytes;
    decision_in.first = burst_bytes(h1_hdr_q.dst_addr[BurstOffsetWidth-1:0], h1_hdr_q.bytes);
    decision_in.beats = beats_of(h1_hdr_q.dst_addr[BeatOffsetWidth-1:0], h1_hdr_q.bytes);
    decision_in.xfer = '{deq: h1_deq_q, index: h1_index_q};
    // A packet that names no transfer has no base, so its offset is left at zero
    decision_in.offset = in_range ? h1_diff_q[OffsetWidth-1:0] : '0;
  end

  assign h1_move = h1_valid_q && !decision_full_i;
  assign h0_move = h0_valid_q && (!h1_valid_q || h1_move);
  assign hdr_ready_o = !h0_valid_q || h0_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h0_valid_q      <= 1'b0;
      h0_hdr_q        <= '0;
      h0_deq_q        <= 1'b0;
      h0_named_q      <= 1'b0;
      h0_index_q      <= '0;
      h0_src_q        <= '0;
      h1_valid_q      <= 1'b0;
      h1_hdr_q        <= '0;
      h1_deq_q        <= 1'b0;
      h1_known_q      <= 1'b0;
      h1_tile_ok_q    <= 1'b0;
      h1_peer_ok_q    <= 1'b0;
      h1_index_q      <= '0;
      h1_diff_q       <= '0;
      h1_length_q     <= '0;
      h1_src_q        <= '0;
      h1_granted_q    <= 1'b0;
      h1_noticed_q    <= 1'b0;
      h1_total_same_q <= 1'b0;
      h1_at_base_q    <= 1'b0;
    end else begin
      if (hdr_ready_o) begin
        h0_valid_q <= hdr_valid_i;
        h0_hdr_q   <= hdr_i;
        h0_deq_q   <= h0_deq;
        h0_named_q <= h0_named;
        h0_index_q <= h0_index;
        h0_src_q   <= hdr_src_i;
      end
      if (h0_move) begin
        h1_valid_q <= 1'b1;
        h1_hdr_q <= h0_hdr_q;
        h1_deq_q <= h0_deq_q;
        h1_known_q <= lookup_known;
        h1_tile_ok_q <= (home_of(h0_hdr_q.dst_addr) == tile_id_i);
        h1_peer_ok_q <= (h0_src_q == lookup_peer);
        h1_index_q <= h0_index_q;
        h1_diff_q <= {1'b0, h0_hdr_q.dst_addr[MemAddrWidth-1:0]} - {1'b0, lookup_base};
        h1_length_q <= lookup_length;
        h1_src_q <= lookup_name;
        h1_granted_q <= lookup_granted;
        h1_noticed_q <= lookup_noticed;
        h1_total_same_q <= lookup_total_same;
        // An empty packet is sent from the start of its beat
        h1_at_base_q    <= (h0_hdr_q.dst_addr[MemAddrWidth-1:BeatOffsetWidth]
                            == lookup_base[MemAddrWidth-1:BeatOffsetWidth]);
      end else if (h1_move) begin
        h1_valid_q <= 1'b0;
      end
    end
  end

  // Accounting
  logic recv_report, expect_report;
  aln_ot_idx_t recv_report_index;
  logic [ExpectIdxWidth-1:0] expect_report_index;
  logic [Recvs-1:0] recv_ready_q;
  logic [Expects-1:0] exp_ready_q;

  logic [Recvs-1:0] recv_hit, recv_rsp_hit;
  logic [Expects-1:0] exp_hit, exp_rsp_hit;

  // A stray packet counts toward nothing, so it can neither end nor stall its transfer
  assign h1_count = h1_move && (in_range || range_fail);
  assign notice_take = h1_move && in_range && graph_packet && notice_shape && !h1_noticed_q;

  always_comb begin
    for (int e = 0; e < Recvs; e++) begin
      recv_hit[e] = h1_count && !h1_deq_q && h1_index_q == index_t'(e);
      recv_rsp_hit[e] = rsp_valid_i && !rsp_xfer_i.deq && rsp_xfer_i.index == index_t'(e);
    end
    for (int e = 0; e < Expects; e++) begin
      exp_hit[e] = h1_count && h1_deq_q && h1_index_q == index_t'(e);
      exp_rsp_hit[e] = rsp_valid_i && rsp_xfer_i.deq && rsp_xfer_i.index == index_t'(e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_valid_q  <= '0;
      recv_used_q   <= '0;
      recv_graph_q  <= '0;
      recv_error_q  <= '0;
      recv_last_q   <= '0;
      recv_granted_q <= '0;
      recv_noticed_q <= '0;
      recv_base_q   <= '0;
      recv_length_q <= '0;
      recv_count_q  <= '0;
      recv_seen_q   <= '0;
      recv_total_q  <= '0;
      recv_pend_q   <= '0;
      recv_src_q    <= '0;
      exp_valid_q   <= '0;
      exp_error_q   <= '0;
      exp_last_q    <= '0;
      exp_total_set_q <= '0;
      exp_base_q    <= '0;
      exp_home_q    <= '0;
      exp_length_q  <= '0;
      exp_total_q   <= '0;
      exp_count_q   <= '0;
      exp_pend_q    <= '0;
      exp_core_q    <= '0;
      exp_slot_q    <= '0;
    end else begin
      for (int e = 0; e < Recvs; e++) begin
        recv_pend_q[e] <= recv_pend_q[e] + (recv_hit[e] ? h1_segs : '0)
                          - SegCountWidth'(recv_rsp_hit[e]);
        // Dropped bytes count only as seen, never toward the receive
        if (recv_hit[e]) begin
          recv_seen_q[e] <= recv_seen_q[e] + XferLenWidth'(h1_hdr_q.bytes);
          if (in_range) begin
            recv_count_q[e] <= recv_count_q[e] + XferLenWidth'(h1_hdr_q.bytes);
          end
          if (range_fail || h1_hdr_q.error) begin
            recv_error_q[e] <= 1'b1;
          end
          if (h1_hdr_q.last) begin
            recv_last_q[e]  <= 1'b1;
            recv_total_q[e] <= h1_hdr_q.total;
          end
        end
        if (recv_rsp_hit[e] && rsp_error_i) begin
          recv_error_q[e] <= 1'b1;
        end
        if (buffer_sent_valid_i && buffer_sent_entry_i == aln_ot_idx_t'(e)) begin
          recv_granted_q[e] <= 1'b1;
        end
        if (notice_take && h1_index_q == index_t'(e)) begin
          recv_noticed_q[e] <= 1'b1;
          recv_total_q[e]   <= h1_hdr_q.total;
        end
        if (recv_report && recv_report_index == aln_ot_idx_t'(e)) begin
          recv_valid_q[e] <= 1'b0;
        end
        if (recv_valid_i && recv_i.entry == aln_ot_idx_t'(e)) begin
          recv_valid_q[e]  <= 1'b1;
          recv_used_q[e]   <= 1'b1;
          recv_graph_q[e]  <= (recv_i.xfer_kind == XFER_GRAPH);
          recv_src_q[e]    <= recv_i.initiator;
          recv_error_q[e]  <= 1'b0;
          recv_last_q[e]   <= 1'b0;
          recv_granted_q[e] <= 1'b0;
          recv_noticed_q[e] <= 1'b0;
          recv_base_q[e]   <= recv_i.dst_addr[MemAddrWidth-1:0];
          recv_length_q[e] <= recv_i.length;
          recv_count_q[e]  <= '0;
          recv_seen_q[e]   <= '0;
          recv_total_q[e]  <= '0;
        end
      end

      for (int e = 0; e < Expects; e++) begin
        exp_pend_q[e] <= exp_pend_q[e] + (exp_hit[e] ? h1_segs : '0)
                         - SegCountWidth'(exp_rsp_hit[e]);
        if (exp_hit[e]) begin
          exp_count_q[e] <= sat_add(exp_count_q[e], h1_hdr_q.bytes);
          exp_total_set_q[e] <= 1'b1;
          exp_total_q[e] <= LengthWidth'(h1_hdr_q.total);
          if (range_fail || h1_hdr_q.error) begin
            exp_error_q[e] <= 1'b1;
          end
          if (h1_hdr_q.last) begin
            exp_last_q[e] <= 1'b1;
          end
        end
        if (exp_rsp_hit[e] && rsp_error_i) begin
          exp_error_q[e] <= 1'b1;
        end
        if (expect_report && expect_report_index == ExpectIdxWidth'(e)) begin
          exp_valid_q[e] <= 1'b0;
        end
        if (expect_valid_i && expect_index(expect_i.core, expect_i.slot) == index_t'(e)) begin
          exp_valid_q[e] <= !expect_i.cancel;
          exp_error_q[e] <= 1'b0;
          exp_last_q[e] <= 1'b0;
          exp_total_set_q[e] <= 1'b0;
          exp_count_q[e] <= '0;
          exp_home_q[e] <= expect_i.home;
          exp_base_q[e] <= expect_i.dst_addr[MemAddrWidth-1:0];
          exp_length_q[e] <= expect_i.length;
          exp_total_q[e] <= '0;
          exp_core_q[e] <= expect_i.core;
          exp_slot_q[e] <= expect_i.slot;
        end
      end
    end
  end

  // Completion: the ready vectors are registered and the lowest entry reports first. A payload
  // receive ends when its bytes have all been written, or once its last packet has come and the
  // dropped bytes make up the rest, and a dequeue once its last packet has come and its bytes make
  // up the total. No packet of the transfer is then left to land in the next user of the entry.
  logic [Recvs-1:0] recv_complete;

  always_comb begin
    for (int e = 0; e < Recvs; e++) begin
      recv_complete[e] = recv_graph_q[e] ? (recv_last_q[e] && recv_seen_q[e] >= recv_total_q[e])
                       : ((recv_count_q[e] >= recv_length_q[e])
                          || (recv_last_q[e] && recv_seen_q[e] >= recv_length_q[e]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_ready_q <= '0;
      exp_ready_q  <= '0;
    end else begin
      for (int e = 0; e < Recvs; e++) begin
        recv_ready_q[e] <= recv_valid_q[e] && (recv_pend_q[e] == '0) && recv_complete[e]
                           && !(recv_report && recv_report_index == aln_ot_idx_t'(e))
                           && !(recv_valid_i && recv_i.entry == aln_ot_idx_t'(e));
      end
      for (int e = 0; e < Expects; e++) begin
        exp_ready_q[e] <= exp_valid_q[e] && (exp_pend_q[e] == '0) && exp_last_q[e]
                          && (exp_count_q[e] >= (LengthWidth + 1)'(exp_total_q[e]))
                          && !(expect_report && expect_report_index == ExpectIdxWidth'(e))
                          && !(expect_valid_i
                               && expect_index(expect_i.core, expect_i.slot) == index_t'(e));
      end
    end
  end

  always_comb begin
    recv_report_index = '0;
    for (int e = Recvs - 1; e >= 0; e--) begin
      if (recv_ready_q[e]) begin
        recv_report_index = aln_ot_idx_t'(e);
      end
    end
    expect_report_index = '0;
    for (int e = Expects - 1; e >= 0; e--) begin
      if (exp_ready_q[e]) begin
        expect_report_index = ExpectIdxWidth'(e);
      end
    end
  end

  // Reports leave through registers, because the pick over every entry fills a cycle. The done
  // consumer always takes a report.
  assign recv_report   = (recv_ready_q != '0);
  assign expect_report = (exp_ready_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_done_valid_o   <= 1'b0;
      recv_done_o         <= '0;
      expect_done_valid_o <= 1'b0;
      expect_done_o       <= '0;
    end else begin
      recv_done_valid_o <= recv_report;
      recv_done_o.entry <= recv_report_index;
      recv_done_o.error <= recv_error_q[recv_report_index];
      recv_done_o.bytes <= recv_graph_q[recv_report_index] ? recv_total_q[recv_report_index]
                                                           : recv_length_q[recv_report_index];
      expect_done_valid_o <= expect_report;
      expect_done_o.core <= exp_core_q[expect_report_index];
      expect_done_o.slot <= exp_slot_q[expect_report_index];
      expect_done_o.error <= exp_error_q[expect_report_index];
      expect_done_o.bytes <= exp_total_q[expect_report_index];
    end
  end

  // Arrivals release grant budget. A packet that names no live receive releases nothing, because
  // the grant scheduler takes back whatever a transfer still has out when the receive ends.
  assign arrival_valid_o = h1_count && !h1_deq_q;
  assign arrival_entry_o = h1_index_q[OtIdxWidth-1:0];
  assign arrival_bytes_o = h1_hdr_q.bytes;

  // Length notices go on to the grant scheduler
  assign notice_valid_o = notice_take;
  assign notice_entry_o = h1_index_q[OtIdxWidth-1:0];
  assign notice_bytes_o = h1_hdr_q.total;

  // Error records
  assign decision_push_o = h1_move;
  assign decision_o = decision_in;
  assign drop_valid_o = h1_move && !in_range;

  always_comb begin
    drop_o = '0;
    drop_o.code = ERR_DATA_RANGE;
    drop_o.src = h1_src_q;
    drop_o.opcode = h1_deq_q ? OP_DEQ : (h1_hdr_q.kind == XFER_GRAPH) ? OP_GRAPH_RECV : OP_ENQ;
    drop_o.addr = h1_hdr_q.dst_addr;
    if (look_xfer_i.deq) begin
      xfer_base_o   = exp_base_q[look_xfer_i.index];
      xfer_src_o    = '{tile: tile_id_i, core: exp_core_q[look_xfer_i.index]};
      xfer_opcode_o = OP_DEQ;
    end else begin
      xfer_base_o   = recv_base_q[look_xfer_i.index[OtIdxWidth-1:0]];
      xfer_src_o    = recv_src_q[look_xfer_i.index[OtIdxWidth-1:0]];
      xfer_opcode_o = recv_graph_q[look_xfer_i.index[OtIdxWidth-1:0]] ? OP_GRAPH_RECV : OP_ENQ;
    end
  end


  // Assertions
  `ALN_ASSERT(
      RecvPendKnown_A,
      rsp_valid_i && !rsp_xfer_i.deq |-> recv_pend_q[rsp_xfer_i.index[OtIdxWidth-1:0]] != '0)
  `ALN_ASSERT(ExpectPendKnown_A,
              rsp_valid_i && rsp_xfer_i.deq |-> exp_pend_q[rsp_xfer_i.index] != '0)
  `ALN_ASSERT(
      RecordXferLive_A,
      rsp_valid_i && rsp_error_i |-> (rsp_xfer_i.deq ? exp_valid_q[rsp_xfer_i.index] : recv_valid_q[rsp_xfer_i.index[OtIdxWidth-1:0]]))
  `ALN_ASSERT(RecvFree_A, recv_valid_i |-> !recv_valid_q[recv_i.entry])
  `ALN_ASSERT(
      BufferSentLive_A,
      buffer_sent_valid_i |-> recv_valid_q[buffer_sent_entry_i] && recv_graph_q[buffer_sent_entry_i] && !recv_granted_q[buffer_sent_entry_i])
  `ALN_ASSERT(NoticeOnce_A, notice_take |-> !recv_noticed_q[h1_index_q[OtIdxWidth-1:0]])
  `ALN_ASSERT_KNOWN(HdrReadyKnown_A, hdr_ready_o)
  `ALN_COVER(RangeDrop_C, h1_move && !in_range)
  `ALN_COVER(RangeDropLive_C, h1_move && range_fail)
  `ALN_COVER(StrayFromOtherTile_C, h1_move && h1_known_q && !h1_peer_ok_q)
  `ALN_COVER(StrayTotal_C, h1_move && h1_known_q && !graph_packet && !h1_total_same_q)
  `ALN_COVER(StrayEnd_C, h1_move && belongs && in_buffer && !ends_ok)
  `ALN_COVER(GraphStray_C, h1_move && h1_known_q && graph_packet && !expected)
  `ALN_COVER(
      EmptyGraphError_C,
      h1_move && h1_known_q && h1_hdr_q.kind == XFER_GRAPH && h1_hdr_q.bytes == '0 && h1_hdr_q.error)

endmodule
