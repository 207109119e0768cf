// Bulk sink of the payload mover
//
// Incoming DATA is checked against the transfer it names: a receive at this home (kinds ENQ and
// GRAPH, by ordering table entry) or a dequeue expectation of a local core (kind DEQ, by core and
// slot). A packet from the wrong tile, with another total or ending off its total is a stray and
// touches nothing, and one of the transfer outside its buffer fails the transfer. Accepted packets
// are written through in pieces that end at 256-byte boundaries, and dropped packets are still
// drained, so the sink waits only on memory writes. A transfer ends when all its bytes are
// accounted for and every write answered.
module aln_mover_sink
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

    input  logic           hdr_valid_i,
    input  aln_data_hdr_t  hdr_i,
    input  aln_tile_t      hdr_src_i,
    output logic           hdr_ready_o,
    input  logic           beat_valid_i,
    input  aln_data_beat_t beat_i,
    output logic           beat_ready_o,

    output logic           wr_req_valid_o,
    output aln_mem_req_t   wr_req_o,
    input  logic           wr_req_ready_i,
    output logic           wdata_valid_o,
    output aln_mem_wdata_t wdata_o,
    input  logic           wdata_ready_i,
    input  logic           wr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_mem_rsp_t   wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           rd_rsp_error_i,

    output logic             recv_done_valid_o,
    output aln_move_done_t   recv_done_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             recv_done_ready_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             expect_done_valid_o,
    output aln_expect_done_t expect_done_o,

    output logic                            arrival_valid_o,
    output aln_ot_idx_t                     arrival_entry_o,
    output logic        [ChunkLenWidth-1:0] arrival_bytes_o,
    output logic                            notice_valid_o,
    output aln_ot_idx_t                     notice_entry_o,
    output logic        [ XferLenWidth-1:0] notice_bytes_o,

    input  logic                        stream_err_valid_i,
    input  aln_err_t                    stream_err_i,
    output logic                        err_valid_o,
    output aln_err_t                    err_o,
    input  logic                        err_ready_i,
    output logic     [ErrLostWidth-1:0] err_lost_o
);

  `include "aln_assert.svh"

  // Transfer tracking and write path
  logic decision_push, decision_full;
  mv_decision_t decision;

  // Write IDs and records
  logic id_valid;
  logic [MemTagWidth-1:0] write_id;
  logic alloc;
  mv_wtag_t alloc_xfer;
  logic [XferLenWidth-1:0] alloc_offset;
  logic rsp_valid, rsp_error;
  mv_wtag_t rsp_xfer, look_xfer;
  aln_maddr_t xfer_base;
  aln_core_id_t xfer_src;
  aln_opcode_e xfer_opcode;
  logic drop_valid;
  aln_err_t drop_err;

  aln_mover_sink_track u_track (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tile_id_i          (tile_id_i),
      .recv_valid_i       (recv_valid_i),
      .recv_i             (recv_i),
      .expect_valid_i     (expect_valid_i),
      .expect_i           (expect_i),
      .buffer_sent_valid_i(buffer_sent_valid_i),
      .buffer_sent_entry_i(buffer_sent_entry_i),
      .hdr_valid_i        (hdr_valid_i),
      .hdr_i              (hdr_i),
      .hdr_src_i          (hdr_src_i),
      .hdr_ready_o        (hdr_ready_o),
      .decision_push_o    (decision_push),
      .decision_o         (decision),
      .decision_full_i    (decision_full),
      .rsp_valid_i        (rsp_valid),
      .rsp_error_i        (rsp_error),
      .rsp_xfer_i         (rsp_xfer),
      .look_xfer_i        (look_xfer),
      .xfer_base_o        (xfer_base),
      .xfer_src_o         (xfer_src),
      .xfer_opcode_o      (xfer_opcode),
      .drop_valid_o       (drop_valid),
      .drop_o             (drop_err),
      .recv_done_valid_o  (recv_done_valid_o),
      .recv_done_o        (recv_done_o),
      .expect_done_valid_o(expect_done_valid_o),
      .expect_done_o      (expect_done_o),
      .arrival_valid_o    (arrival_valid_o),
      .arrival_entry_o    (arrival_entry_o),
      .arrival_bytes_o    (arrival_bytes_o),
      .notice_valid_o     (notice_valid_o),
      .notice_entry_o     (notice_entry_o),
      .notice_bytes_o     (notice_bytes_o)
  );

  aln_mover_sink_write u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .decision_push_i(decision_push),
      .decision_i     (decision),
      .decision_full_o(decision_full),
      .id_valid_i     (id_valid),
      .id_i           (write_id),
      .alloc_o        (alloc),
      .alloc_xfer_o   (alloc_xfer),
      .alloc_offset_o (alloc_offset),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .beat_ready_o   (beat_ready_o),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_o       (wr_req_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wdata_valid_o  (wdata_valid_o),
      .wdata_o        (wdata_o),
      .wdata_ready_i  (wdata_ready_i)
  );

  aln_mover_sink_log u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .id_valid_o        (id_valid),
      .id_o              (write_id),
      .alloc_i           (alloc),
      .alloc_xfer_i      (alloc_xfer),
      .alloc_offset_i    (alloc_offset),
      .wr_rsp_valid_i    (wr_rsp_valid_i),
      .wr_rsp_i          (wr_rsp_i),
      .rd_rsp_error_i    (rd_rsp_error_i),
      .rsp_valid_o       (rsp_valid),
      .rsp_error_o       (rsp_error),
      .rsp_xfer_o        (rsp_xfer),
      .look_xfer_o       (look_xfer),
      .xfer_base_i       (xfer_base),
      .xfer_src_i        (xfer_src),
      .xfer_opcode_i     (xfer_opcode),
      .drop_valid_i      (drop_valid),
      .drop_i            (drop_err),
      .stream_err_valid_i(stream_err_valid_i),
      .stream_err_i      (stream_err_i),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o),
      .err_ready_i       (err_ready_i),
      .err_lost_o        (err_lost_o)
  );

  // Assertions
  `ALN_ASSERT(DoneTaken_A, recv_done_valid_o |-> recv_done_ready_i)
  `ALN_ASSERT(RspIsWrite_A, wr_rsp_valid_i |-> wr_rsp_i.write)
  `ALN_ASSERT_KNOWN(BeatReadyKnown_A, beat_ready_o)

endmodule
