// Outgoing payload streams of the mover
//
// Each of the 16 contexts cuts its stream into packets of at most 512 bytes, reads a packet's
// source bytes into its own region of a shared beat buffer and, once every beat is back, hands
// the packet to one emitter. Reads and packets are picked by domain first, then by context. The emitter sends the header, reads the region back and turns source
// lanes into destination lanes with a two-stage byte rotator. Contexts read while others emit,
// so several packets are in flight at once.
module aln_mover_stream
  import aln_pkg::*;
  import aln_mover_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,

    input  logic                        job_valid_i,
    input  mv_job_t                     job_i,
    input  logic    [MoverIdxWidth-1:0] job_ctx_i,
    output logic                        free_valid_o,
    output logic    [MoverIdxWidth-1:0] free_ctx_o,
    output logic    [MoverContexts-1:0] busy_o,

    output logic     done_valid_o,
    output mv_done_t done_o,
    input  logic     done_ready_i,

    output logic         rd_req_valid_o,
    output aln_mem_req_t rd_req_o,
    input  logic         rd_req_ready_i,
    input  logic         rd_rsp_valid_i,
    input  aln_mem_rsp_t rd_rsp_i,

    output logic           hdr_valid_o,
    output aln_data_hdr_t  hdr_o,
    input  logic           hdr_ready_i,
    output logic           beat_valid_o,
    output aln_data_beat_t beat_o,
    input  logic           beat_ready_i,

    output logic     err_valid_o,
    output aln_err_t err_o
);

  `include "aln_assert.svh"

  // The beat buffer's fill level is the only FIFO level read here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned Contexts = MoverContexts;
  localparam int unsigned BufAddrWidth = MoverIdxWidth + CtxBeatWidth;
  localparam int unsigned OutDepth = 6;

  typedef logic [MoverIdxWidth-1:0] ctx_idx_t;
  typedef logic [BeatOffsetWidth-1:0] lane_t;

  typedef enum logic [2:0] {
    CTX_IDLE  = 3'd0,
    CTX_SETUP = 3'd1,
    CTX_READ  = 3'd2,
    CTX_WAIT  = 3'd3,
    CTX_EMIT  = 3'd4,
    CTX_DONE  = 3'd5
  } ctx_state_e;

  // Context state
  ctx_state_e [Contexts-1:0] state_q;
  mv_job_t [Contexts-1:0] job_q;
  aln_maddr_t [Contexts-1:0] src_q;
  aln_gaddr_t [Contexts-1:0] dst_q;
  logic [Contexts-1:0][XferLenWidth-1:0] left_q;
  logic [Contexts-1:0][ChunkLenWidth-1:0] pkt_bytes_q;
  logic [Contexts-1:0][PacketBeatWidth-1:0] src_beats_q;
  logic [Contexts-1:0][PacketBeatWidth:0] reads_q;
  logic [Contexts-1:0][PacketBeatWidth-1:0] rcv_q;
  aln_maddr_t [Contexts-1:0] rd_addr_q;
  logic [Contexts-1:0][ChunkLenWidth-1:0] rd_left_q;
  logic [Contexts-1:0][CtxBeatWidth-1:0] rd_slot_q;
  logic [Contexts-1:0][ReadIdxWidth-1:0] rd_idx_q;
  logic [Contexts-1:0][ReadsPerPacket-1:0][CtxBeatWidth-1:0] rd_base_q;
  logic [Contexts-1:0] err_q;
  logic [Contexts-1:0] err_logged_q;

  // Reads and packets are picked by domain first
  aln_domain_t [Contexts-1:0] ctx_domain;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      ctx_domain[c] = job_q[c].domain;
    end
  end

  // Read request per context
  logic [Contexts-1:0] rd_want;
  logic [Contexts-1:0][ChunkLenWidth-1:0] rd_bytes;
  logic [Contexts-1:0] rd_grant;
  logic rd_load;
  ctx_idx_t rd_ctx;

  logic [Contexts-1:0][ChunkLenWidth-1:0] chunk;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      chunk[c] = (left_q[c] > XferLenWidth'(MaxChunkBytes)) ? ChunkLenWidth'(MaxChunkBytes)
                                                           : ChunkLenWidth'(left_q[c]);
      rd_want[c] = (state_q[c] == CTX_READ);
      rd_bytes[c] = burst_bytes(rd_addr_q[c][BurstOffsetWidth-1:0], rd_left_q[c]);
    end
  end

  assign rd_load = (rd_want != '0) && (!rd_req_valid_o || rd_req_ready_i);

  aln_mover_pick #(
      .Width(Contexts)
  ) u_rd_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_want),
      .domain_i (ctx_domain),
      .grant_o  (rd_grant),
      .advance_i(rd_load)
  );

  aln_onehot_index #(
      .Width(Contexts)
  ) u_rd_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(rd_grant),
      .index_o (rd_ctx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      rd_req_o       <= '0;
    end else if (!rd_req_valid_o || rd_req_ready_i) begin
      rd_req_valid_o <= rd_load;
      if (rd_load) begin
        rd_req_o.write <= 1'b0;
        rd_req_o.addr  <= rd_addr_q[rd_ctx];
        rd_req_o.bytes <= MemLenWidth'(rd_bytes[rd_ctx]);
        rd_req_o.tag   <= read_tag(rd_ctx, rd_idx_q[rd_ctx]);
      end
    end
  end

  // Read data into the beat buffer
  ctx_idx_t rsp_ctx;
  logic [ReadIdxWidth-1:0] rsp_idx;
  logic [CtxBeatWidth-1:0] rsp_slot;

  // Beats of one read arrive in order, so last is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp_last;
  assign unused_rsp_last = rd_rsp_i.last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_ctx = rd_rsp_i.tag[ReadIdxWidth+:MoverIdxWidth];
  assign rsp_idx = rd_rsp_i.tag[ReadIdxWidth-1:0];
  assign rsp_slot = rd_base_q[rsp_ctx][rsp_idx];

  // Emitter pick
  logic [Contexts-1:0] emit_want;
  logic [Contexts-1:0] emit_grant;
  logic emit_pick;
  ctx_idx_t emit_ctx;
  logic eng_busy_q;
  logic eng_last_read;
  ctx_idx_t eng_ctx_q;
  logic hdr_full, hdr_empty;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      emit_want[c] = (state_q[c] == CTX_WAIT) && (rcv_q[c] == src_beats_q[c]);
    end
  end

  assign emit_pick = (emit_want != '0) && (!eng_busy_q || eng_last_read) && !hdr_full;

  aln_mover_pick #(
      .Width(Contexts)
  ) u_emit_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (emit_want),
      .domain_i (ctx_domain),
      .grant_o  (emit_grant),
      .advance_i(emit_pick)
  );

  aln_onehot_index #(
      .Width(Contexts)
  ) u_emit_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(emit_grant),
      .index_o (emit_ctx)
  );

  // Done reporting
  logic [Contexts-1:0] done_want;
  logic [Contexts-1:0] done_grant;
  ctx_idx_t done_ctx;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      done_want[c] = (state_q[c] == CTX_DONE) && (job_q[c].origin != ORIGIN_GRANT);
    end
  end

  aln_rr_arb #(
      .Width(Contexts)
  ) u_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (done_want),
      .grant_o  (done_grant),
      .advance_i(done_ready_i)
  );

  aln_onehot_index #(
      .Width(Contexts)
  ) u_done_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(done_grant),
      .index_o (done_ctx)
  );

  assign done_valid_o  = (done_want != '0);
  assign done_o.origin = job_q[done_ctx].origin;
  assign done_o.entry  = job_q[done_ctx].entry;
  assign done_o.error  = err_q[done_ctx];
  assign done_o.bytes  = job_q[done_ctx].bytes;

  // Context updates
  ctx_state_e [Contexts-1:0] state_d;
  logic [Contexts-1:0] busy_d;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      state_d[c] = state_q[c];
      unique case (state_q[c])
        CTX_IDLE: begin
          if (job_valid_i && job_ctx_i == ctx_idx_t'(c)) begin
            state_d[c] = CTX_SETUP;
          end
        end
        CTX_SETUP: state_d[c] = (left_q[c] == '0) ? CTX_WAIT : CTX_READ;
        CTX_READ: begin
          if (rd_load && rd_ctx == ctx_idx_t'(c) && rd_left_q[c] == rd_bytes[c]) begin
            state_d[c] = CTX_WAIT;
          end
        end
        CTX_WAIT: begin
          if (emit_pick && emit_ctx == ctx_idx_t'(c)) begin
            state_d[c] = (pkt_bytes_q[c] == '0) ? CTX_DONE : CTX_EMIT;
          end
        end
        CTX_EMIT: begin
          if (eng_last_read && eng_ctx_q == ctx_idx_t'(c)) begin
            state_d[c] = (left_q[c] == XferLenWidth'(pkt_bytes_q[c])) ? CTX_DONE : CTX_SETUP;
          end
        end
        CTX_DONE: begin
          if (job_q[c].origin == ORIGIN_GRANT || (done_ready_i && done_grant[c])) begin
            state_d[c] = CTX_IDLE;
          end
        end
        default:   state_d[c] = CTX_IDLE;
      endcase
      // Written out so that the free context does not wait for the emitter's pick
      busy_d[c] = (state_q[c] == CTX_IDLE) ? (job_valid_i && job_ctx_i == ctx_idx_t'(c))
                : !((state_q[c] == CTX_DONE)
                    && (job_q[c].origin == ORIGIN_GRANT || (done_ready_i && done_grant[c])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      free_valid_o <= 1'b0;
      free_ctx_o   <= '0;
    end else begin
      state_q      <= state_d;
      free_valid_o <= 1'b0;
      free_ctx_o   <= '0;
      for (int c = Contexts - 1; c >= 0; c--) begin
        if (!busy_d[c]) begin
          free_valid_o <= 1'b1;
          free_ctx_o   <= ctx_idx_t'(c);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      busy_o[c] = (state_q[c] != CTX_IDLE);
    end
  end

  logic [Contexts-1:0] busy_by_state;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      busy_by_state[c] = (state_d[c] != CTX_IDLE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q        <= '0;
      src_q        <= '0;
      dst_q        <= '0;
      left_q       <= '0;
      pkt_bytes_q  <= '0;
      src_beats_q  <= '0;
      reads_q      <= '0;
      rcv_q        <= '0;
      rd_addr_q    <= '0;
      rd_left_q    <= '0;
      rd_slot_q    <= '0;
      rd_idx_q     <= '0;
      rd_base_q    <= '0;
      err_q        <= '0;
      err_logged_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        unique case (state_q[c])
          CTX_IDLE: begin
            if (job_valid_i && job_ctx_i == ctx_idx_t'(c)) begin
              job_q[c]        <= job_i;
              src_q[c]        <= job_i.src;
              dst_q[c]        <= job_i.dst;
              left_q[c]       <= job_i.bytes;
              // An empty last job of the graph unit reports a failed copy, while an empty
              // dequeue is a clean push of no bytes
              err_q[c]        <= (job_i.bytes == '0) && job_i.last && job_i.origin == ORIGIN_GRAPH;
              err_logged_q[c] <= 1'b0;
            end
          end
          CTX_SETUP: begin
            pkt_bytes_q[c] <= chunk[c];
            src_beats_q[c] <= (chunk[c] == '0) ? '0 : beats_of(
                src_q[c][BeatOffsetWidth-1:0], chunk[c]
            );
            // Source reads of the packet, taken here so that the emitter pick only selects them
            reads_q[c] <= (PacketBeatWidth + 1)'(beats_of(
                dst_q[c][BeatOffsetWidth-1:0], chunk[c]
            )) + (PacketBeatWidth + 1)
                '(src_q[c][BeatOffsetWidth-1:0] >= dst_q[c][BeatOffsetWidth-1:0]);
            rcv_q[c] <= '0;
            rd_addr_q[c] <= src_q[c];
            rd_left_q[c] <= chunk[c];
            rd_slot_q[c] <= '0;
            rd_idx_q[c] <= '0;
          end
          CTX_READ: begin
            if (rd_load && rd_ctx == ctx_idx_t'(c)) begin
              rd_base_q[c][rd_idx_q[c]] <= rd_slot_q[c];
              rd_slot_q[c] <= rd_slot_q[c] + CtxBeatWidth'(beats_of(
                  rd_addr_q[c][BeatOffsetWidth-1:0], rd_bytes[c]
              ));
              rd_addr_q[c] <= rd_addr_q[c] + MemAddrWidth'(rd_bytes[c]);
              rd_left_q[c] <= rd_left_q[c] - rd_bytes[c];
              rd_idx_q[c] <= rd_idx_q[c] + 1'b1;
            end
          end
          CTX_EMIT: begin
            if (eng_last_read && eng_ctx_q == ctx_idx_t'(c)) begin
              src_q[c] <= src_q[c] + MemAddrWidth'(pkt_bytes_q[c]);
              dst_q[c][MemAddrWidth-1:0] <= dst_q[c][MemAddrWidth-1:0]
                                            + MemAddrWidth'(pkt_bytes_q[c]);
              left_q[c] <= left_q[c] - XferLenWidth'(pkt_bytes_q[c]);
            end
          end
          default: ;
        endcase

        // Read data arrives for contexts in CTX_READ or CTX_WAIT
        if (rd_rsp_valid_i && rsp_ctx == ctx_idx_t'(c)) begin
          rcv_q[c] <= rcv_q[c] + 1'b1;
          rd_base_q[c][rsp_idx] <= rsp_slot + 1'b1;
          if (rd_rsp_i.error) begin
            err_q[c] <= 1'b1;
            err_logged_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Read error log, once per stream, naming the launching core and the source start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= rd_rsp_valid_i && rd_rsp_i.error && !err_logged_q[rsp_ctx];
      err_o.code <= ERR_MEM_READ;
      err_o.src <= job_q[rsp_ctx].initiator;
      err_o.opcode <= job_q[rsp_ctx].opcode;
      err_o.addr <= {5'b0, tile_id_i, src_q[rsp_ctx]};
    end
  end

  // Beat buffer
  logic buf_re;
  logic [BufAddrWidth-1:0] buf_raddr;
  logic [DataWidth-1:0] buf_rdata;

  aln_ram_1r1w #(
      .Width(DataWidth),
      .Depth(Contexts * CtxBeats)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (rd_rsp_valid_i),
      .waddr_i({rsp_ctx, rsp_slot}),
      .wdata_i(rd_rsp_i.data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // Emitter
  logic [PacketBeatWidth:0] eng_read_q, eng_reads_q;
  logic eng_skip_q;
  lane_t eng_shift_q, eng_first_lane_q, eng_last_lane_q;
  logic [3:0] eng_inflight_q;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_full, out_empty;
  logic eng_issue;

  // Packet geometry at pick
  lane_t pick_src_lane, pick_dst_lane;
  logic [ChunkLenWidth-1:0] pick_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ChunkLenWidth:0] pick_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pick_final;
  aln_data_hdr_t pick_hdr;

  always_comb begin
    pick_src_lane = src_q[emit_ctx][BeatOffsetWidth-1:0];
    pick_dst_lane = dst_q[emit_ctx][BeatOffsetWidth-1:0];
    pick_bytes = pkt_bytes_q[emit_ctx];
    pick_end = (ChunkLenWidth + 1)'(pick_dst_lane) + (ChunkLenWidth + 1)'(pick_bytes) - 1'b1;
    pick_final = (left_q[emit_ctx] == XferLenWidth'(pick_bytes));
    pick_hdr.kind = job_q[emit_ctx].kind;
    pick_hdr.xfer_id = job_q[emit_ctx].xfer_id;
    pick_hdr.dst_addr = dst_q[emit_ctx];
    // A job of zero bytes is a graph length notice, the report of a failed copy or an empty
    // dequeue. It reads nothing and sends a header at a beat-aligned address, so no beat follows.
    if (pick_bytes == '0) begin
      pick_hdr.dst_addr[BeatOffsetWidth-1:0] = '0;
    end
    pick_hdr.bytes = pick_bytes;
    pick_hdr.last  = pick_final && job_q[emit_ctx].last;
    pick_hdr.error = err_q[emit_ctx];
    pick_hdr.total = job_q[emit_ctx].total;
  end

  aln_fifo #(
      .Width($bits(aln_data_hdr_t)),
      .Depth(2)
  ) u_hdr_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (emit_pick),
      .data_i (pick_hdr),
      .full_o (hdr_full),
      .pop_i  (hdr_valid_o && hdr_ready_i),
      .data_o (hdr_o),
      .empty_o(hdr_empty),
      .count_o()
  );

  assign hdr_valid_o = !hdr_empty;

  // A source beat is read only when the output has room for everything in the rotator
  assign eng_issue = eng_busy_q && ((4'(out_count) + eng_inflight_q) < 4'(OutDepth));
  assign eng_last_read = eng_issue && (eng_read_q == eng_reads_q - 1'b1);
  assign buf_re = eng_issue;
  assign buf_raddr = {
    eng_ctx_q,
    (eng_read_q >= (PacketBeatWidth+1)'(CtxBeats))
                                 ? CtxBeatWidth'(CtxBeats - 1) : CtxBeatWidth'(eng_read_q)
  };

  // Rotator stage tags
  typedef struct packed {
    logic  emit;
    logic  first;
    logic  last;
    lane_t shift;
    lane_t first_lane;
    lane_t last_lane;
  } rot_tag_t;

  rot_tag_t issue_tag, p1_tag_q;
  /* verilator lint_off UNUSEDSIGNAL */
  rot_tag_t p2_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic p1_valid_q, p2_valid_q;
  logic [  DataWidth-1:0] prev_q;
  logic [2*DataWidth-1:0] p2_window_q;

  always_comb begin
    issue_tag.emit = !(eng_skip_q && eng_read_q == '0);
    issue_tag.first = eng_skip_q ? (eng_read_q == (PacketBeatWidth + 1)'(1)) : (eng_read_q == '0);
    issue_tag.last = (eng_read_q == eng_reads_q - 1'b1);
    issue_tag.shift = eng_shift_q;
    issue_tag.first_lane = eng_first_lane_q;
    issue_tag.last_lane = eng_last_lane_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_busy_q       <= 1'b0;
      eng_ctx_q        <= '0;
      eng_read_q       <= '0;
      eng_reads_q      <= '0;
      eng_skip_q       <= 1'b0;
      eng_shift_q      <= '0;
      eng_first_lane_q <= '0;
      eng_last_lane_q  <= '0;
    end else begin
      if (eng_issue) begin
        eng_read_q <= eng_read_q + 1'b1;
      end
      if (eng_last_read) begin
        eng_busy_q <= 1'b0;
      end
      if (emit_pick && pick_bytes != '0) begin
        // A source offset at or past the destination offset needs one source beat ahead
        eng_busy_q <= 1'b1;
        eng_ctx_q <= emit_ctx;
        eng_read_q <= '0;
        eng_skip_q <= (pick_src_lane >= pick_dst_lane);
        eng_reads_q <= reads_q[emit_ctx];
        eng_shift_q <= pick_src_lane - pick_dst_lane;
        eng_first_lane_q <= pick_dst_lane;
        eng_last_lane_q <= pick_end[BeatOffsetWidth-1:0];
      end
    end
  end

  // Rotator: word shift, then byte shift
  logic [2*DataWidth-1:0] p1_window;
  logic [DataWidth-1:0] p3_data;
  logic [DataBytes-1:0] p3_strb;
  aln_data_beat_t out_beat;

  assign p1_window = {buf_rdata, prev_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q     <= 1'b0;
      p1_tag_q       <= '0;
      p2_valid_q     <= 1'b0;
      p2_tag_q       <= '0;
      eng_inflight_q <= '0;
    end else begin
      p1_valid_q <= eng_issue;
      p1_tag_q <= issue_tag;
      p2_valid_q <= p1_valid_q && p1_tag_q.emit;
      p2_tag_q <= p1_tag_q;
      eng_inflight_q <= eng_inflight_q + 4'(eng_issue && issue_tag.emit) - 4'(p2_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      prev_q <= buf_rdata;
      p2_window_q <= p1_window >> (32 * p1_tag_q.shift[BeatOffsetWidth-1:2]);
    end
  end

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*DataWidth-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    shifted = p2_window_q >> (8 * p2_tag_q.shift[1:0]);
    p3_data = shifted[DataWidth-1:0];
    for (int l = 0; l < DataBytes; l++) begin
      p3_strb[l] = !(p2_tag_q.first && lane_t'(l) < p2_tag_q.first_lane)
                   && !(p2_tag_q.last && lane_t'(l) > p2_tag_q.last_lane);
    end
    // Lanes without a strobe are zeroed so no stale buffer data leaves the tile
    for (int l = 0; l < DataBytes; l++) begin
      out_beat.data[8*l+:8] = p3_strb[l] ? p3_data[8*l+:8] : 8'h00;
    end
    out_beat.strb = p3_strb;
    out_beat.last = p2_tag_q.last;
  end

  aln_fifo #(
      .Width($bits(aln_data_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (p2_valid_q),
      .data_i (out_beat),
      .full_o (out_full),
      .pop_i  (beat_valid_o && beat_ready_i),
      .data_o (beat_o),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign beat_valid_o = !out_empty;

  // Assertions
  `ALN_ASSERT(OutNoOverflow_A, p2_valid_q |-> !out_full)
  `ALN_ASSERT(BusyIsState_A, busy_d == busy_by_state)
  `ALN_ASSERT(JobToIdle_A, job_valid_i |-> state_q[job_ctx_i] == CTX_IDLE)
  `ALN_ASSERT(JobBytes_A, job_valid_i |-> job_i.bytes != '0 || job_i.origin != ORIGIN_GRANT)
  `ALN_ASSERT(EmptyJobNoRead_A, rd_load |-> rd_bytes[rd_ctx] != '0)
  `ALN_ASSERT(ReadRspOwned_A,
              rd_rsp_valid_i |-> (state_q[rsp_ctx] == CTX_READ || state_q[rsp_ctx] == CTX_WAIT))
  `ALN_ASSERT(ReadRspNotWrite_A, rd_rsp_valid_i |-> !rd_rsp_i.write)
  `ALN_ASSERT(
      ReadsAtPick_A,
      emit_pick && pick_bytes != '0 |-> reads_q[emit_ctx] == (PacketBeatWidth + 1)'(beats_of(
      pick_dst_lane, pick_bytes)) + (PacketBeatWidth + 1)'(pick_src_lane >= pick_dst_lane))
  `ALN_ASSERT(ReadFitsPacket_A, rd_rsp_valid_i |-> rcv_q[rsp_ctx] < src_beats_q[rsp_ctx])
  `ALN_ASSERT_STABLE(RdReqStable_A, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ALN_ASSERT_KNOWN(OutValidKnown_A, {hdr_valid_o, beat_valid_o, rd_req_valid_o, done_valid_o})
  `ALN_COVER(Realign_C, emit_pick && pick_src_lane != pick_dst_lane)
  `ALN_COVER(EmptyPacket_C, emit_pick && pick_bytes == '0)

endmodule
