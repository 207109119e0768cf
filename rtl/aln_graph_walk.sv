// Breadth-first walk of one object graph
//
// The walk takes objects in discovery order from the head unit, which brings each object's record
// and type word one object ahead. For each object we read the type entry unless it is cached,
// check size and windows, and read the body in bursts of up to 256 bytes into a staging buffer,
// from which the words are scanned in order into the visited table. The discovery pass assigns
// each object its output offset. The rewrite pass reads every object again and packs the
// rewritten words into write bursts to the output area of the scratch region.
module aln_graph_walk
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input aln_tile_t                          tile_id_i,
    input aln_gaddr_t                         scratch_base_i,
    input logic        [                31:0] scratch_bytes_i,
    input aln_window_t [WindowsPerDomain-1:0] windows_i,

    // Traversal control
    input  logic               start_i,
    input  logic               rewrite_i,
    input  aln_gaddr_t         root_i,
    input  aln_gaddr_t         table_i,
    input  aln_gaddr_t         dst_base_i,
    input  logic               writeback_first_i,
    input  logic               maint_each_i,
    input  aln_l2_op_e         maint_op_i,
    input  aln_ot_idx_t        entry_i,
    output logic               busy_o,
    output logic               done_o,
    output aln_status_e        status_o,
    output logic        [31:0] used_o,
    output logic        [31:0] lines_o,
    output aln_gaddr_t         fault_addr_o,
    output logic               write_error_o,

    // Line maintenance
    output logic           maint_valid_o,
    output aln_maint_req_t maint_o,
    input  logic           maint_ready_i,
    input  logic           maint_done_i,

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

  localparam int unsigned MaxObjectBytes = 4096;
  localparam int unsigned SizeWidth = LengthWidth;
  localparam int unsigned WordsPerBeat = DataBytes / 8;
  localparam int unsigned Bursts = MaxObjectBytes / MaxBurstBytes + 1;
  localparam int unsigned BurstBeats = MaxBurstBytes / DataBytes;
  localparam int unsigned OutBeats = 4 * BurstBeats;
  localparam int unsigned OutSlack = 32 / WordsPerBeat + 2;
  localparam int unsigned CountWidth = 6;
  localparam int unsigned Sources = 6;

  // Object sequencer
  logic walk_busy, rewrite, walk_error, read_error;
  aln_gaddr_t root, dst_base;
  aln_maddr_t type_table;
  aln_graph_record_t record;
  aln_maddr_t obj_addr;
  logic [SizeWidth-1:0] obj_size;
  logic [TypeIdxWidth-1:0] type_index;
  logic [PtrMapBits-1:0] obj_map;
  logic [31:0] used_bytes;
  logic root_valid, type_wait, body_setup, body_active;

  // Scratch layout
  aln_graph_layout_t layout_q;

  aln_graph_layout u_layout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .scratch_base_i (scratch_base_i),
      .scratch_bytes_i(scratch_bytes_i),
      .layout_o       (layout_q)
  );

  // Visited table
  logic visit_start, visit_pass, visit_ready, visit_idle;
  logic visit_space_error, visit_addr_error, visit_miss_error, visit_mem_error;
  logic word_valid, word_ptr, word_root, word_ready;
  logic [63:0] word;
  logic out_valid;
  logic [63:0] out_word;
  logic offset_we, offset_ready;
  logic rec_valid, rec_ready;
  aln_graph_record_t rec;

  // Memory sources: walk reads, output writes, hash, worklist, type words
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Sources-1:0] src_req_valid, src_req_ready, src_wdata_valid, src_wdata_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_mem_req_t   [Sources-1:0] src_req;
  aln_mem_wdata_t [Sources-1:0] src_wdata;

  assign visit_start = !walk_busy && start_i && !rewrite_i;
  assign visit_pass  = !walk_busy && start_i;

  aln_graph_visit u_visit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tile_id_i        (tile_id_i),
      .windows_i        (windows_i),
      .start_i          (visit_start),
      .pass_i           (visit_pass),
      .ready_o          (visit_ready),
      .rewrite_i        (rewrite),
      .abort_i          (walk_error),
      .layout_i         (layout_q),
      .dst_base_i       (dst_base),
      .idle_o           (visit_idle),
      .space_error_o    (visit_space_error),
      .addr_error_o     (visit_addr_error),
      .miss_error_o     (visit_miss_error),
      .mem_error_o      (visit_mem_error),
      .word_valid_i     (word_valid),
      .word_i           (word),
      .word_ptr_i       (word_ptr),
      .word_root_i      (word_root),
      .word_ready_o     (word_ready),
      .out_valid_o      (out_valid),
      .out_word_o       (out_word),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .rec_ready_i      (rec_ready),
      .offset_we_i      (offset_we),
      .offset_record_i  (record),
      .offset_wdata_i   (aln_graph_offset_t'(used_bytes)),
      .offset_ready_o   (offset_ready),
      .mem_req_valid_o  (src_req_valid[2]),
      .mem_req_o        (src_req[2]),
      .mem_req_ready_i  (src_req_ready[2]),
      .mem_wdata_valid_o(src_wdata_valid[2]),
      .mem_wdata_o      (src_wdata[2]),
      .mem_wdata_ready_i(src_wdata_ready[2]),
      .mem_rsp_valid_i  (mem_rsp_valid_i),
      .mem_rsp_i        (mem_rsp_i)
  );

  // Object list
  logic list_idle, list_mem_error, list_space_error, list_get, list_get_ready;
  logic [31:0] list_count, list_index;
  aln_graph_record_t list_rec;

  aln_graph_list u_list (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (visit_start),
      .pass_i           (visit_pass),
      .rewrite_i        (rewrite),
      .abort_i          (walk_error),
      .layout_i         (layout_q),
      .idle_o           (list_idle),
      .mem_error_o      (list_mem_error),
      .space_error_o    (list_space_error),
      .count_o          (list_count),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .rec_ready_o      (rec_ready),
      .get_i            (list_get),
      .head_i           (list_index),
      .get_ready_o      (list_get_ready),
      .rec_o            (list_rec),
      .mem_req_valid_o  (src_req_valid[3]),
      .mem_req_o        (src_req[3]),
      .mem_req_ready_i  (src_req_ready[3]),
      .mem_wdata_valid_o(src_wdata_valid[3]),
      .mem_wdata_o      (src_wdata[3]),
      .mem_wdata_ready_i(src_wdata_ready[3]),
      .mem_rsp_valid_i  (mem_rsp_valid_i),
      .mem_rsp_i        (mem_rsp_i)
  );

  // Object heads
  logic head_rec_valid, head_type_valid, head_type_error, head_take, head_idle;
  aln_graph_record_t head_rec;
  logic [15:0] type_word;

  aln_graph_head u_head (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (visit_pass),
      .ahead_i        (!(writeback_first_i && !rewrite_i)),
      .abort_i        (walk_error),
      .count_i        (list_count),
      .get_o          (list_get),
      .index_o        (list_index),
      .get_ready_i    (list_get_ready),
      .rec_i          (list_rec),
      .rec_valid_o    (head_rec_valid),
      .rec_o          (head_rec),
      .type_go_i      (type_wait),
      .type_valid_o   (head_type_valid),
      .type_word_o    (type_word),
      .type_error_o   (head_type_error),
      .take_i         (head_take),
      .idle_o         (head_idle),
      .mem_req_valid_o(src_req_valid[4]),
      .mem_req_o      (src_req[4]),
      .mem_req_ready_i(src_req_ready[4]),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i)
  );

  assign src_wdata_valid[4] = 1'b0;
  assign src_wdata[4] = '0;

  // Type entries
  logic type_hit, type_miss, type_done, type_addr_error, type_read_error, type_idle;
  aln_maddr_t entry_addr;
  logic [SizeWidth-1:0] type_size;
  logic [PtrMapBits-1:0] type_map;


  aln_graph_type u_type (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .windows_i      (windows_i),
      .clear_i        (visit_pass),
      .table_i        (type_table),
      .index_i        (type_index),
      .hit_o          (type_hit),
      .miss_i         (type_miss),
      .done_o         (type_done),
      .addr_error_o   (type_addr_error),
      .read_error_o   (type_read_error),
      .entry_addr_o   (entry_addr),
      .size_o         (type_size),
      .map_o          (type_map),
      .idle_o         (type_idle),
      .mem_req_valid_o(src_req_valid[5]),
      .mem_req_o      (src_req[5]),
      .mem_req_ready_i(src_req_ready[5]),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i)
  );

  assign src_wdata_valid[5] = 1'b0;
  assign src_wdata[5] = '0;

  // Body reads and scan
  logic rd_valid, rd_ready;
  logic [CountWidth-1:0] reads_out_q;
  logic body_rd_valid, body_word_valid, body_word_ptr, body_last, body_drained, scan_credit;
  aln_mem_req_t body_rd_req;
  logic [63:0] body_word;
  logic [7:0] out_count;

  assign scan_credit = !rewrite || (32'(out_count) + 32'(OutSlack) <= 32'(OutBeats));

  aln_graph_body u_body (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .setup_i        (body_setup),
      .active_i       (body_active),
      .obj_addr_i     (obj_addr),
      .obj_size_i     (obj_size),
      .map_i          (obj_map),
      .credit_i       (scan_credit && !read_error),
      .rd_valid_o     (body_rd_valid),
      .rd_req_o       (body_rd_req),
      .rd_ready_i     (rd_ready),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i),
      .word_valid_o   (body_word_valid),
      .word_o         (body_word),
      .word_ptr_o     (body_word_ptr),
      .word_ready_i   (word_ready),
      .last_o         (body_last),
      .drained_o      (body_drained)
  );

  // Body reads
  aln_mem_req_t rd_req;

  assign rd_valid = body_active && body_rd_valid;
  assign rd_req   = body_rd_req;

  // Body responses, type words and entries go to their own units
  logic rsp_read;

  assign mem_rsp_ready_o = 1'b1;
  assign rsp_read = mem_rsp_valid_i && !mem_rsp_i.write && (mem_rsp_i.tag < TagType);

  // Words to the visited table: the root, then the scanned bodies
  always_comb begin
    word_valid = 1'b0;
    word = body_word;
    word_ptr = body_word_ptr;
    word_root = 1'b0;
    if (root_valid) begin
      word_valid = 1'b1;
      word = {16'h0, root};
      word_ptr = 1'b1;
      word_root = 1'b1;
    end else if (body_active) begin
      word_valid = body_word_valid;
    end
  end

  // Output packing into the output area
  logic pack_idle;
  logic [31:0] pack_bytes;

  aln_graph_pack u_pack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (!walk_busy),
      .base_i           (scratch_base_i[MemAddrWidth-1:0]),
      .total_i          (used_bytes),
      .error_i          (walk_error),
      .word_valid_i     (out_valid),
      .word_i           (out_word),
      .bytes_o          (pack_bytes),
      .beats_o          (out_count),
      .idle_o           (pack_idle),
      .mem_req_valid_o  (src_req_valid[1]),
      .mem_req_o        (src_req[1]),
      .mem_req_ready_i  (src_req_ready[1]),
      .mem_wdata_valid_o(src_wdata_valid[1]),
      .mem_wdata_o      (src_wdata[1]),
      .mem_wdata_ready_i(src_wdata_ready[1]),
      .mem_rsp_valid_i  (mem_rsp_valid_i),
      .mem_rsp_i        (mem_rsp_i)
  );

  // Walk reads never write
  assign src_req_valid[0] = rd_valid;
  assign src_req[0] = rd_req;
  assign rd_ready = src_req_ready[0];
  assign src_wdata_valid[0] = 1'b0;
  assign src_wdata[0] = '0;

  aln_graph_port #(
      .Sources(Sources)
  ) u_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (src_req_valid),
      .req_i            (src_req),
      .req_ready_o      (src_req_ready),
      .wdata_valid_i    (src_wdata_valid),
      .wdata_i          (src_wdata),
      .wdata_ready_o    (src_wdata_ready),
      .mem_req_valid_o  (mem_req_valid_o),
      .mem_req_o        (mem_req_o),
      .mem_req_ready_i  (mem_req_ready_i),
      .mem_wdata_valid_o(mem_wdata_valid_o),
      .mem_wdata_o      (mem_wdata_o),
      .mem_wdata_ready_i(mem_wdata_ready_i)
  );

  // Sequencing, maintenance and errors
  logic units_idle;

  assign units_idle = (reads_out_q == '0) && visit_idle && pack_idle && list_idle && head_idle
                      && type_idle;

  aln_graph_control u_control (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tile_id_i          (tile_id_i),
      .scratch_base_i     (scratch_base_i),
      .windows_i          (windows_i),
      .out_limit_i        (layout_q.out_limit),
      .start_i            (start_i),
      .rewrite_i          (rewrite_i),
      .root_i             (root_i),
      .table_i            (table_i),
      .dst_base_i         (dst_base_i),
      .writeback_first_i  (writeback_first_i),
      .maint_each_i       (maint_each_i),
      .maint_op_i         (maint_op_i),
      .entry_i            (entry_i),
      .busy_o             (walk_busy),
      .done_o             (done_o),
      .status_o           (status_o),
      .used_o             (used_bytes),
      .lines_o            (lines_o),
      .fault_addr_o       (fault_addr_o),
      .write_error_o      (write_error_o),
      .maint_valid_o      (maint_valid_o),
      .maint_o            (maint_o),
      .maint_ready_i      (maint_ready_i),
      .maint_done_i       (maint_done_i),
      .rewrite_o          (rewrite),
      .root_o             (root),
      .table_o            (type_table),
      .dst_base_o         (dst_base),
      .record_o           (record),
      .obj_addr_o         (obj_addr),
      .obj_size_o         (obj_size),
      .map_o              (obj_map),
      .type_index_o       (type_index),
      .error_o            (walk_error),
      .read_error_o       (read_error),
      .root_valid_o       (root_valid),
      .type_wait_o        (type_wait),
      .type_take_o        (head_take),
      .type_miss_o        (type_miss),
      .body_setup_o       (body_setup),
      .body_active_o      (body_active),
      .offset_we_o        (offset_we),
      .visit_ready_i      (visit_ready),
      .visit_idle_i       (visit_idle),
      .visit_space_error_i(visit_space_error),
      .visit_addr_error_i (visit_addr_error),
      .visit_miss_error_i (visit_miss_error),
      .visit_mem_error_i  (visit_mem_error),
      .list_count_i       (list_count),
      .list_get_ready_i   (list_get_ready),
      .list_space_error_i (list_space_error),
      .list_mem_error_i   (list_mem_error),
      .word_ready_i       (word_ready),
      .head_rec_valid_i   (head_rec_valid),
      .head_rec_i         (head_rec),
      .head_type_valid_i  (head_type_valid),
      .head_type_error_i  (head_type_error),
      .type_word_i        (type_word),
      .type_hit_i         (type_hit),
      .type_done_i        (type_done),
      .type_addr_error_i  (type_addr_error),
      .type_read_error_i  (type_read_error),
      .entry_addr_i       (entry_addr),
      .type_size_i        (type_size),
      .type_map_i         (type_map),
      .offset_ready_i     (offset_ready),
      .body_last_i        (body_last),
      .body_drained_i     (body_drained),
      .units_idle_i       (units_idle),
      .pack_bytes_i       (pack_bytes),
      .rsp_read_i         (rsp_read),
      .rsp_read_error_i   (rsp_read && mem_rsp_i.error),
      .rsp_write_error_i  (mem_rsp_valid_i && mem_rsp_i.write && mem_rsp_i.error)
  );

  // Reads in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out_q <= '0;
    end else begin
      reads_out_q <= reads_out_q + CountWidth'(rd_valid && rd_ready)
                     - CountWidth'(rsp_read && mem_rsp_i.last);
    end
  end

  assign busy_o = walk_busy;
  assign used_o = used_bytes;

  // Checks
  `ALN_ASSERT(OutOnlyRewrite_A, out_valid |-> rewrite)
  `ALN_ASSERT(ReadsBound_A, reads_out_q <= CountWidth'(Bursts))
  `ALN_ASSERT(RequestNoCross_A,
              mem_req_valid_o |-> (mem_req_o.addr[11:0] + 13'(mem_req_o.bytes)) <= 13'h1000)
  `ALN_ASSERT_KNOWN(ReqValidKnown_A, mem_req_valid_o)
  `ALN_COVER(PointerDense_C, body_active && word_valid && word_ptr && !word_ready)

endmodule
