// Payload mover: grants at the home, outgoing streams and the bulk sink
//
// Receives from the queue manager go to the grant scheduler and register their range with the
// sink. Pushes from the queue manager, jobs of the graph unit and grants from remote homes become
// stream jobs on one of 16 contexts, where a domain gets at most half of them while another
// domain waits. The sink and the streams share one memory port, with the sink's writes first.
module aln_payload_mover
  import aln_pkg::*;
  import aln_mover_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,
    input aln_cfg_t  cfg_i,

    input  logic           queue_move_valid_i,
    input  aln_move_t      queue_move_i,
    output logic           queue_move_ready_o,
    input  logic           graph_move_valid_i,
    input  aln_graph_job_t graph_move_i,
    output logic           graph_move_ready_o,
    output logic           move_done_valid_o,
    output aln_move_done_t move_done_o,
    output logic           graph_done_valid_o,
    output aln_move_done_t graph_done_o,

    input  logic             expect_valid_i,
    input  aln_expect_t      expect_i,
    output logic             expect_ready_o,
    output logic             expect_done_valid_o,
    output aln_expect_done_t expect_done_o,

    output logic       grant_tx_valid_o,
    output aln_grant_t grant_tx_o,
    input  logic       grant_tx_ready_i,
    input  logic       grant_rx_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_grant_t grant_rx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       grant_rx_ready_o,

    output logic           data_tx_hdr_valid_o,
    output aln_data_hdr_t  data_tx_hdr_o,
    input  logic           data_tx_hdr_ready_i,
    output logic           data_tx_beat_valid_o,
    output aln_data_beat_t data_tx_beat_o,
    input  logic           data_tx_beat_ready_i,
    input  logic           data_rx_hdr_valid_i,
    input  aln_data_hdr_t  data_rx_hdr_i,
    input  aln_tile_t      data_rx_src_i,
    output logic           data_rx_hdr_ready_o,
    input  logic           data_rx_beat_valid_i,
    input  aln_data_beat_t data_rx_beat_i,
    output logic           data_rx_beat_ready_o,

    output logic           mem_req_valid_o,
    output aln_mem_req_t   mem_req_o,
    input  logic           mem_req_ready_i,
    output logic           mem_wdata_valid_o,
    output aln_mem_wdata_t mem_wdata_o,
    input  logic           mem_wdata_ready_i,
    input  logic           mem_rsp_valid_i,
    input  aln_mem_rsp_t   mem_rsp_i,
    output logic           mem_rsp_ready_o,

    output logic                        err_valid_o,
    output aln_err_t                    err_o,
    input  logic                        err_ready_i,
    output logic     [ErrLostWidth-1:0] err_lost_o
);

  `include "aln_assert.svh"

  // A grant's initiator core is this tile's own, only its core index is read

  localparam int unsigned Sources = 3;
  localparam int unsigned SrcGrant = 0;
  localparam int unsigned SrcQueue = 1;
  localparam int unsigned SrcGraph = 2;
  localparam int unsigned DomainShare = MoverContexts / 2;
  localparam int unsigned CountWidth = MoverIdxWidth + 1;
  localparam int unsigned DomIdxWidth = (Domains > 1) ? $clog2(Domains) : 1;

  // Nothing is taken in the first cycle after reset, so no port accepts while in reset
  logic active_q;
  logic queue_move_valid, graph_move_valid, grant_rx_valid, expect_valid;
  logic data_rx_hdr_valid, data_rx_beat_valid, mem_rsp_valid;
  logic sink_hdr_ready, sink_beat_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign queue_move_valid = active_q && queue_move_valid_i;
  assign graph_move_valid = active_q && graph_move_valid_i;
  assign grant_rx_valid = active_q && grant_rx_valid_i;
  assign expect_valid = active_q && expect_valid_i;
  assign data_rx_hdr_valid = active_q && data_rx_hdr_valid_i;
  assign data_rx_beat_valid = active_q && data_rx_beat_valid_i;
  assign mem_rsp_valid = active_q && mem_rsp_valid_i;
  assign data_rx_hdr_ready_o = active_q && sink_hdr_ready;
  assign data_rx_beat_ready_o = active_q && sink_beat_ready;

  // Receives
  logic queue_recv, grant_recv_ready;
  logic recv_valid;

  assign queue_recv = queue_move_valid_i && queue_move_i.kind == MOVE_RECV;
  assign recv_valid = queue_move_valid && queue_recv;

  // Stream jobs from the three sources
  mv_job_t [Sources-1:0] job;
  logic [Sources-1:0] job_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [XferIdWidth-1:0] push_xfer_id(aln_move_t move);
    if (move.xfer_kind == XFER_DEQ) begin
      return XferIdWidth'({move.initiator.core, move.slot});
    end
    return XferIdWidth'(move.entry);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic mv_job_t push_job(aln_move_t move);
    mv_job_t j;
    j.origin = ORIGIN_QUEUE;
    j.domain = move.domain;
    j.entry = move.entry;
    j.src = move.src_addr[MemAddrWidth-1:0];
    j.dst = move.dst_addr;
    j.bytes = move.length;
    j.kind = move.xfer_kind;
    j.xfer_id = push_xfer_id(move);
    j.total = move.length;
    j.last = 1'b1;
    j.initiator = move.initiator;
    j.opcode = OP_DEQ;
    return j;
  endfunction

  always_comb begin
    job[SrcGrant].origin = ORIGIN_GRANT;
    job[SrcGrant].domain = cfg_i.core_domain[grant_rx_i.dst.core[$clog2(LocalCores)-1:0]];
    job[SrcGrant].entry = '0;
    job[SrcGrant].src = grant_rx_i.src_addr[MemAddrWidth-1:0];
    job[SrcGrant].dst = grant_rx_i.dst_addr;
    job[SrcGrant].bytes = XferLenWidth'(grant_rx_i.bytes);
    job[SrcGrant].kind = XFER_ENQ;
    job[SrcGrant].xfer_id = grant_rx_i.xfer_id;
    job[SrcGrant].total = grant_rx_i.total;
    job[SrcGrant].last = grant_rx_i.last;
    job[SrcGrant].initiator = '{tile: tile_id_i, core: grant_rx_i.dst.core};
    job[SrcGrant].opcode = OP_ENQ;
    job[SrcQueue] = push_job(queue_move_i);
    // A chunk of a graph copy ends like a grant's job, only the graph unit's notices report done
    job[SrcGraph].origin = (graph_move_i.grant.bytes == '0) ? ORIGIN_GRAPH : ORIGIN_GRANT;
    job[SrcGraph].domain = graph_move_i.domain;
    job[SrcGraph].entry = aln_ot_idx_t'(graph_move_i.grant.xfer_id);
    job[SrcGraph].src = graph_move_i.grant.src_addr[MemAddrWidth-1:0];
    job[SrcGraph].dst = graph_move_i.grant.dst_addr;
    job[SrcGraph].bytes = XferLenWidth'(graph_move_i.grant.bytes);
    job[SrcGraph].kind = XFER_GRAPH;
    job[SrcGraph].xfer_id = graph_move_i.grant.xfer_id;
    job[SrcGraph].total = graph_move_i.grant.total;
    job[SrcGraph].last = graph_move_i.grant.last;
    job[SrcGraph].initiator = graph_move_i.grant.dst;
    job[SrcGraph].opcode = OP_GRAPH_COPY;
    job_valid[SrcGrant] = grant_rx_valid;
    job_valid[SrcQueue] = queue_move_valid && !queue_recv;
    job_valid[SrcGraph] = graph_move_valid;
  end

  // Context allocation, at most one every other cycle so the domain counts are current
  logic free_valid;
  logic [MoverIdxWidth-1:0] free_ctx;
  logic [MoverContexts-1:0] busy;
  aln_domain_t [MoverContexts-1:0] ctx_domain_q;
  logic [Domains-1:0][CountWidth-1:0] domain_count_q;
  logic alloc_gap_q;
  logic [Sources-1:0] eligible, source_grant;
  logic alloc;
  mv_job_t alloc_job;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      logic other_waiting;
      logic below_share;
      other_waiting = 1'b0;
      for (int o = 0; o < Sources; o++) begin
        if (o != s && job_valid[o] && job[o].domain != job[s].domain) begin
          other_waiting = 1'b1;
        end
      end
      below_share = domain_count_q[DomIdxWidth'(job[s].domain)] < CountWidth'(DomainShare);
      eligible[s] = job_valid[s] && free_valid && !alloc_gap_q && (!other_waiting || below_share);
    end
  end

  assign alloc = (eligible != '0);

  aln_rr_arb #(
      .Width(Sources)
  ) u_source_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .grant_o  (source_grant),
      .advance_i(alloc)
  );

  always_comb begin
    alloc_job = '0;
    for (int s = 0; s < Sources; s++) begin
      if (source_grant[s]) begin
        alloc_job = job[s];
      end
    end
  end

  assign grant_rx_ready_o = source_grant[SrcGrant] && alloc;
  assign graph_move_ready_o = source_grant[SrcGraph] && alloc;
  assign queue_move_ready_o = active_q && (queue_recv ? grant_recv_ready
                                                      : (source_grant[SrcQueue] && alloc));

  logic [Domains-1:0][MoverContexts-1:0] domain_ctx;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      for (int c = 0; c < MoverContexts; c++) begin
        domain_ctx[d][c] = (ctx_domain_q[c] == aln_domain_t'(d));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_domain_q   <= '0;
      domain_count_q <= '0;
      alloc_gap_q    <= 1'b0;
    end else begin
      alloc_gap_q <= alloc;
      if (alloc) begin
        ctx_domain_q[free_ctx] <= alloc_job.domain;
      end
      for (int d = 0; d < Domains; d++) begin
        domain_count_q[d] <= CountWidth'($countones(busy & domain_ctx[d]));
      end
    end
  end

  // Memory port: sink writes first, a waiting request keeps its turn
  logic sink_req_valid, sink_req_ready, stream_req_valid, stream_req_ready;
  aln_mem_req_t sink_req, stream_req;
  logic sel_sink, hold_q, hold_sink_q;

  assign sel_sink = hold_q ? hold_sink_q : sink_req_valid;
  assign mem_req_valid_o = sel_sink ? sink_req_valid : stream_req_valid;
  assign mem_req_o = sel_sink ? sink_req : stream_req;
  assign sink_req_ready = sel_sink && mem_req_ready_i;
  assign stream_req_ready = !sel_sink && mem_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_sink_q <= 1'b0;
    end else begin
      hold_q      <= mem_req_valid_o && !mem_req_ready_i;
      hold_sink_q <= sel_sink;
    end
  end

  // The streams reserved buffer room before they read, and the sink counts the records it cannot
  // queue, so responses never wait
  assign mem_rsp_ready_o = active_q;

  // Completions
  logic recv_done_valid;
  aln_move_done_t recv_done;
  logic stream_done_valid, stream_done_ready;
  mv_done_t stream_done;
  logic stream_done_graph;

  assign stream_done_graph = (stream_done.origin == ORIGIN_GRAPH);
  assign stream_done_ready = stream_done_graph || !recv_done_valid;
  assign move_done_valid_o = recv_done_valid || (stream_done_valid && !stream_done_graph);
  assign move_done_o = recv_done_valid ? recv_done : '{
          entry: stream_done.entry,
          error: stream_done.error,
          bytes: stream_done.bytes
      };
  assign graph_done_valid_o = stream_done_valid && stream_done_graph;
  assign graph_done_o = '{
          entry: stream_done.entry,
          error: stream_done.error,
          bytes: stream_done.bytes
      };

  assign expect_ready_o = active_q;

  // Length notices of graph receives, once the sink has checked them against their receive. The
  // sink learns from the buffer grant leaving which graph receives may take a notice.
  logic buffer_sent;
  logic sink_notice_valid, notice_valid_q;
  aln_ot_idx_t sink_notice_entry, notice_entry_q;
  logic [XferLenWidth-1:0] sink_notice_bytes, notice_bytes_q;

  assign buffer_sent = grant_tx_valid_o && grant_tx_ready_i && grant_tx_o.bytes == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_valid_q <= 1'b0;
      notice_entry_q <= '0;
      notice_bytes_q <= '0;
    end else begin
      notice_valid_q <= sink_notice_valid;
      notice_entry_q <= sink_notice_entry;
      notice_bytes_q <= sink_notice_bytes;
    end
  end

  // Parts
  logic arrival_valid;
  aln_ot_idx_t arrival_entry;
  logic [ChunkLenWidth-1:0] arrival_bytes;
  logic sink_err_valid, stream_err_valid;
  aln_err_t sink_err, stream_err, stream_record;

  // A graph chunk is read from the copy's scratch output area, so its read error names
  // SCRATCH_BASE like the copy's other scratch errors
  always_comb begin
    stream_record = stream_err;
    if (stream_err.opcode == OP_GRAPH_COPY) begin
      stream_record.addr = cfg_i.scratch_base;
    end
  end

  aln_mover_grant u_grant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .recv_valid_i   (recv_valid),
      .recv_i         (queue_move_i),
      .recv_ready_o   (grant_recv_ready),
      .arrival_valid_i(arrival_valid),
      .arrival_entry_i(arrival_entry),
      .arrival_bytes_i(arrival_bytes),
      .end_valid_i    (recv_done_valid),
      .end_entry_i    (recv_done.entry),
      .notice_valid_i (notice_valid_q),
      .notice_entry_i (notice_entry_q),
      .notice_bytes_i (notice_bytes_q),
      .grant_valid_o  (grant_tx_valid_o),
      .grant_o        (grant_tx_o),
      .grant_ready_i  (grant_tx_ready_i)
  );

  aln_mover_sink u_sink (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tile_id_i          (tile_id_i),
      .recv_valid_i       (recv_valid && grant_recv_ready),
      .recv_i             (queue_move_i),
      .expect_valid_i     (expect_valid),
      .expect_i           (expect_i),
      .buffer_sent_valid_i(buffer_sent),
      .buffer_sent_entry_i(aln_ot_idx_t'(grant_tx_o.xfer_id)),
      .hdr_valid_i        (data_rx_hdr_valid),
      .hdr_i              (data_rx_hdr_i),
      .hdr_src_i          (data_rx_src_i),
      .hdr_ready_o        (sink_hdr_ready),
      .beat_valid_i       (data_rx_beat_valid),
      .beat_i             (data_rx_beat_i),
      .beat_ready_o       (sink_beat_ready),
      .wr_req_valid_o     (sink_req_valid),
      .wr_req_o           (sink_req),
      .wr_req_ready_i     (sink_req_ready),
      .wdata_valid_o      (mem_wdata_valid_o),
      .wdata_o            (mem_wdata_o),
      .wdata_ready_i      (mem_wdata_ready_i),
      .wr_rsp_valid_i     (mem_rsp_valid && mem_rsp_i.write),
      .wr_rsp_i           (mem_rsp_i),
      .rd_rsp_error_i     (mem_rsp_valid && !mem_rsp_i.write && mem_rsp_i.error),
      .recv_done_valid_o  (recv_done_valid),
      .recv_done_o        (recv_done),
      .recv_done_ready_i  (1'b1),
      .expect_done_valid_o(expect_done_valid_o),
      .expect_done_o      (expect_done_o),
      .arrival_valid_o    (arrival_valid),
      .arrival_entry_o    (arrival_entry),
      .arrival_bytes_o    (arrival_bytes),
      .notice_valid_o     (sink_notice_valid),
      .notice_entry_o     (sink_notice_entry),
      .notice_bytes_o     (sink_notice_bytes),
      .stream_err_valid_i (stream_err_valid),
      .stream_err_i       (stream_record),
      .err_valid_o        (sink_err_valid),
      .err_o              (sink_err),
      .err_ready_i        (err_ready_i),
      .err_lost_o         (err_lost_o)
  );

  aln_mover_stream u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_id_i     (tile_id_i),
      .job_valid_i   (alloc),
      .job_i         (alloc_job),
      .job_ctx_i     (free_ctx),
      .free_valid_o  (free_valid),
      .free_ctx_o    (free_ctx),
      .busy_o        (busy),
      .done_valid_o  (stream_done_valid),
      .done_o        (stream_done),
      .done_ready_i  (stream_done_ready),
      .rd_req_valid_o(stream_req_valid),
      .rd_req_o      (stream_req),
      .rd_req_ready_i(stream_req_ready),
      .rd_rsp_valid_i(mem_rsp_valid && !mem_rsp_i.write),
      .rd_rsp_i      (mem_rsp_i),
      .hdr_valid_o   (data_tx_hdr_valid_o),
      .hdr_o         (data_tx_hdr_o),
      .hdr_ready_i   (data_tx_hdr_ready_i),
      .beat_valid_o  (data_tx_beat_valid_o),
      .beat_o        (data_tx_beat_o),
      .beat_ready_i  (data_tx_beat_ready_i),
      .err_valid_o   (stream_err_valid),
      .err_o         (stream_err)
  );

  // The sink queues the streams' read errors with its own records
  assign err_valid_o = sink_err_valid;
  assign err_o = sink_err;

  // Assertions
  `ALN_ASSERT(
      IdleInReset_A,
      !rst_ni |-> !queue_move_ready_o && !graph_move_ready_o && !grant_rx_ready_o && !expect_ready_o && !data_rx_hdr_ready_o && !data_rx_beat_ready_o && !mem_rsp_ready_o,
      clk_i, 1'b1)
  `ALN_ASSERT(MoveKnown_A, queue_move_valid_i |-> queue_move_i.kind != MOVE_COPY)
  `ALN_ASSERT(GraphJobAddr_A, graph_move_valid_i && graph_move_i.grant.bytes != '0 |-> home_of(
                              graph_move_i.grant.src_addr) == tile_id_i)
  `ALN_ASSERT(
      PushLength_A,
      queue_move_valid_i && queue_move_i.length == '0 |-> queue_move_i.xfer_kind != XFER_ENQ)
  `ALN_ASSERT(GrantBytes_A, grant_rx_valid_i |-> grant_rx_i.bytes != '0)
  `ALN_ASSERT(OneDonePerCycle_A,
              !(recv_done_valid && stream_done_valid && !stream_done_graph && stream_done_ready))
  `ALN_ASSERT_STABLE(MemReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_STABLE(QueueMoveStable_A, queue_move_valid_i, queue_move_ready_o, queue_move_i)
  `ALN_ASSERT_KNOWN(ReadyKnown_A, {queue_move_ready_o, graph_move_ready_o, grant_rx_ready_o,
                                   data_rx_hdr_ready_o, data_rx_beat_ready_o})
  `ALN_COVER(DomainShareHeld_C, job_valid != '0 && free_valid && !alloc_gap_q && !alloc)
  `ALN_COVER(GraphNotice_C, notice_valid_q)

endmodule
