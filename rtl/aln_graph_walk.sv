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

  typedef enum logic [4:0] {
    W_IDLE          = 5'd0,
    W_SWEEP         = 5'd1,
    W_ROOT          = 5'd2,
    W_NEXT          = 5'd3,
    W_LIST          = 5'd4,
    W_WB_FIRST      = 5'd6,
    W_WB_FIRST_WAIT = 5'd7,
    W_TYPE_WAIT     = 5'd9,
    W_ENTRY         = 5'd10,
    W_ENTRY_WAIT    = 5'd11,
    W_SIZE          = 5'd12,
    W_RANGE         = 5'd13,
    W_RANGE_DONE    = 5'd14,
    W_MAINT         = 5'd15,
    W_MAINT_WAIT    = 5'd16,
    W_BODY_SETUP    = 5'd17,
    W_BODY          = 5'd18,
    W_DRAIN         = 5'd19,
    W_DONE          = 5'd20
  } walk_state_e;

  walk_state_e state_q, state_d;
  logic rewrite_q;
  aln_gaddr_t root_q, table_q, dst_base_q;
  logic writeback_first_q, maint_each_q;
  aln_l2_op_e maint_op_q;
  aln_ot_idx_t entry_q;

  logic [31:0] index_q;
  aln_graph_record_t record_q;
  aln_maddr_t obj_addr_q, obj_end_q;
  logic [SizeWidth-1:0] obj_size_q;
  logic [TypeIdxWidth-1:0] type_index_q;
  logic type_bad_q;
  logic [PtrMapBits-1:0] map_q;
  logic [31:0] bump_q, lines_q;

  // Errors, first one wins
  logic error_q;
  aln_status_e status_q;
  logic read_error_q;
  aln_gaddr_t fault_addr_q;
  logic write_error_q;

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

  assign visit_start = (state_q == W_IDLE) && start_i && !rewrite_i;
  assign visit_pass  = (state_q == W_IDLE) && start_i;

  aln_graph_visit u_visit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tile_id_i        (tile_id_i),
      .windows_i        (windows_i),
      .start_i          (visit_start),
      .pass_i           (visit_pass),
      .ready_o          (visit_ready),
      .rewrite_i        (rewrite_q),
      .abort_i          (error_q),
      .layout_i         (layout_q),
      .dst_base_i       (dst_base_q),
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
      .offset_record_i  (record_q),
      .offset_wdata_i   (aln_graph_offset_t'(bump_q)),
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
      .rewrite_i        (rewrite_q),
      .abort_i          (error_q),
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
      .abort_i        (error_q),
      .count_i        (list_count),
      .get_o          (list_get),
      .index_o        (list_index),
      .get_ready_i    (list_get_ready),
      .rec_i          (list_rec),
      .rec_valid_o    (head_rec_valid),
      .rec_o          (head_rec),
      .type_go_i      (state_q == W_TYPE_WAIT),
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
  assign head_take = (state_q == W_TYPE_WAIT) && head_type_valid;

  // Type entries
  logic type_hit, type_miss, type_done, type_addr_error, type_read_error, type_idle;
  aln_maddr_t entry_addr;
  logic [SizeWidth-1:0] type_size;
  logic [PtrMapBits-1:0] type_map;

  assign type_miss = (state_q == W_ENTRY) && !type_bad_q && !type_hit;

  aln_graph_type u_type (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .windows_i      (windows_i),
      .clear_i        (visit_pass),
      .table_i        (table_q[MemAddrWidth-1:0]),
      .index_i        (type_index_q),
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

  // Window check of the whole object
  logic [WindowsPerDomain-1:0] range_low_ok_q, range_high_ok_q, range_right_q;
  logic range_ok;

  assign range_ok = |(range_low_ok_q & range_high_ok_q & range_right_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_low_ok_q  <= '0;
      range_high_ok_q <= '0;
      range_right_q   <= '0;
    end else if (state_q == W_RANGE) begin
      for (int w = 0; w < WindowsPerDomain; w++) begin
        range_low_ok_q[w]  <= windows_i[w].base <= {5'b0, tile_id_i, obj_addr_q};
        range_high_ok_q[w] <= {5'b0, tile_id_i, obj_end_q} <= windows_i[w].limit;
        range_right_q[w]   <= windows_i[w].rights.copy || windows_i[w].rights.read;
      end
    end
  end

  // Body reads and scan
  logic rd_valid, rd_ready;
  logic [CountWidth-1:0] reads_out_q;
  logic body_rd_valid, body_word_valid, body_word_ptr, body_last, body_drained, scan_credit;
  aln_mem_req_t body_rd_req;
  logic [63:0] body_word;
  logic [7:0] out_count;

  assign scan_credit = !rewrite_q || (32'(out_count) + 32'(OutSlack) <= 32'(OutBeats));

  aln_graph_body u_body (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .setup_i        (state_q == W_BODY_SETUP),
      .active_i       (state_q == W_BODY),
      .obj_addr_i     (obj_addr_q),
      .obj_size_i     (obj_size_q),
      .map_i          (map_q),
      .credit_i       (scan_credit && !read_error_q),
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

  assign rd_valid = (state_q == W_BODY) && body_rd_valid;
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
    if (state_q == W_ROOT) begin
      word_valid = 1'b1;
      word = {16'h0, root_q};
      word_ptr = 1'b1;
      word_root = 1'b1;
    end else if (state_q == W_BODY) begin
      word_valid = body_word_valid;
    end
  end

  // Output packing into the output area
  logic pack_idle;
  logic [31:0] pack_bytes;

  aln_graph_pack u_pack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (state_q == W_IDLE),
      .base_i           (scratch_base_i[MemAddrWidth-1:0]),
      .total_i          (bump_q),
      .error_i          (error_q),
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

  // Maintenance requests, one in flight
  logic maint_out_q;
  logic [31:0] obj_lines;

  assign obj_lines = 32'(obj_end_q[MemAddrWidth-1:LineOffsetWidth])
                     - 32'(obj_addr_q[MemAddrWidth-1:LineOffsetWidth]) + 32'd1;

  always_comb begin
    maint_valid_o = 1'b0;
    maint_o = '{op: L2_WRITEBACK, addr: obj_addr_q, bytes: 32'd8, entry: entry_q};
    if (state_q == W_WB_FIRST) begin
      maint_valid_o = 1'b1;
    end else if (state_q == W_MAINT && !maint_out_q) begin
      maint_valid_o = 1'b1;
      maint_o.op = maint_each_q ? maint_op_q : L2_WRITEBACK;
      maint_o.bytes = 32'(obj_size_q);
    end
  end

  // Walk sequencing
  logic pass_end, walk_idle, failure;

  assign failure = visit_space_error || visit_addr_error || visit_miss_error || visit_mem_error
                   || list_space_error || list_mem_error;

  assign pass_end = (index_q == list_count) && visit_idle;
  assign walk_idle = (reads_out_q == '0) && visit_idle && !maint_out_q && pack_idle && list_idle
                     && head_idle && type_idle;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      W_IDLE: begin
        if (start_i) begin
          state_d = rewrite_i ? W_NEXT : W_SWEEP;
        end
      end
      W_SWEEP: begin
        if (visit_ready) begin
          state_d = W_ROOT;
        end
      end
      W_ROOT: begin
        if (word_ready) begin
          state_d = W_NEXT;
        end
      end
      W_NEXT: begin
        if (error_q || failure) begin
          state_d = W_DRAIN;
        end else if (rewrite_q ? (index_q == list_count) : pass_end) begin
          state_d = W_DRAIN;
        end else if (index_q < list_count) begin
          state_d = W_LIST;
        end
      end
      W_LIST: begin
        if (error_q || failure) begin
          state_d = W_DRAIN;
        end else if (head_rec_valid) begin
          state_d = writeback_first_q ? W_WB_FIRST : W_TYPE_WAIT;
        end
      end
      W_WB_FIRST: begin
        if (maint_ready_i) begin
          state_d = W_WB_FIRST_WAIT;
        end
      end
      W_WB_FIRST_WAIT: begin
        if (maint_done_i) begin
          state_d = W_TYPE_WAIT;
        end
      end
      W_TYPE_WAIT: begin
        if (head_type_valid) begin
          state_d = head_type_error ? W_DRAIN : W_ENTRY;
        end else if (error_q || failure) begin
          state_d = W_DRAIN;
        end
      end
      W_ENTRY: begin
        if (type_bad_q) begin
          state_d = W_DRAIN;
        end else if (type_hit) begin
          state_d = rewrite_q ? W_BODY_SETUP : W_SIZE;
        end else begin
          state_d = W_ENTRY_WAIT;
        end
      end
      W_ENTRY_WAIT: begin
        if (type_done) begin
          if (type_addr_error || type_read_error || read_error_q) begin
            state_d = W_DRAIN;
          end else begin
            state_d = rewrite_q ? W_BODY_SETUP : W_SIZE;
          end
        end
      end
      W_SIZE: begin
        if (obj_size_q == '0 || obj_size_q > SizeWidth'(MaxObjectBytes)
            || obj_size_q[2:0] != '0) begin
          state_d = W_DRAIN;
        end else begin
          state_d = W_RANGE;
        end
      end
      W_RANGE: state_d = W_RANGE_DONE;
      W_RANGE_DONE: begin
        if (!range_ok || (33'(bump_q) + 33'(obj_size_q) > layout_q.out_limit)) begin
          state_d = W_DRAIN;
        end else if (!offset_ready) begin
          state_d = W_RANGE_DONE;
        end else if (writeback_first_q || maint_each_q) begin
          state_d = W_MAINT;
        end else begin
          state_d = W_BODY_SETUP;
        end
      end
      W_MAINT: begin
        if (maint_valid_o && maint_ready_i) begin
          state_d = writeback_first_q ? W_MAINT_WAIT : W_BODY_SETUP;
        end
      end
      W_MAINT_WAIT: begin
        if (maint_done_i) begin
          state_d = W_BODY_SETUP;
        end
      end
      W_BODY_SETUP: state_d = W_BODY;
      W_BODY: begin
        if (read_error_q && body_drained) begin
          state_d = W_DRAIN;
        end else if (body_last) begin
          state_d = W_NEXT;
        end
      end
      W_DRAIN: begin
        if (walk_idle && (error_q || !rewrite_q || pack_bytes == bump_q)) begin
          state_d = W_DONE;
        end
      end
      W_DONE: state_d = W_IDLE;
      default: state_d = W_IDLE;
    endcase
  end

  assign offset_we = (state_q == W_RANGE_DONE) && (state_d != W_DRAIN) && (state_d != W_RANGE_DONE);

  // Walk registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= W_IDLE;
      rewrite_q <= 1'b0;
      root_q <= '0;
      table_q <= '0;
      dst_base_q <= '0;
      writeback_first_q <= 1'b0;
      maint_each_q <= 1'b0;
      maint_op_q <= L2_WRITEBACK;
      entry_q <= '0;
      index_q <= '0;
      record_q <= '0;
      obj_addr_q <= '0;
      obj_end_q <= '0;
      obj_size_q <= '0;
      type_index_q <= '0;
      type_bad_q <= 1'b0;
      map_q <= '0;
      bump_q <= '0;
      lines_q <= '0;
      maint_out_q <= 1'b0;
    end else begin
      state_q <= state_d;

      if (state_q == W_IDLE && start_i) begin
        rewrite_q <= rewrite_i;
        root_q <= root_i;
        table_q <= table_i;
        dst_base_q <= dst_base_i;
        writeback_first_q <= writeback_first_i && !rewrite_i;
        maint_each_q <= maint_each_i && !rewrite_i;
        maint_op_q <= maint_op_i;
        entry_q <= entry_i;
        index_q <= '0;
        if (!rewrite_i) begin
          bump_q  <= '0;
          lines_q <= '0;
        end
      end

      if (state_q == W_LIST && head_rec_valid) begin
        obj_addr_q <= {head_rec.key, 3'b0};
        record_q   <= head_rec;
      end

      if (head_take) begin
        type_index_q <= type_word[TypeIdxWidth-1:0];
        type_bad_q <= (type_word[15:TypeIdxWidth] != '0) || (table_q[6:0] != '0) || (home_of(
            table_q
        ) != tile_id_i);
      end
      if (state_q == W_LIST) begin
        type_bad_q <= 1'b0;
      end

      if ((state_q == W_ENTRY && !type_bad_q && type_hit) || (state_q == W_ENTRY_WAIT && type_done))
      begin
        obj_size_q <= type_size;
        map_q <= type_map;
      end

      if (state_q == W_SIZE) begin
        obj_end_q <= obj_addr_q + MemAddrWidth'(obj_size_q) - MemAddrWidth'(1);
      end

      if (offset_we) begin
        bump_q <= bump_q + 32'(obj_size_q);
      end
      if (state_q == W_MAINT && maint_valid_o && maint_ready_i && maint_each_q) begin
        lines_q <= lines_q + obj_lines;
      end
      if (body_last) begin
        index_q <= index_q + 1'b1;
      end

      maint_out_q <= maint_out_q ? !maint_done_i
                                 : (state_q == W_MAINT && maint_valid_o && maint_ready_i);
    end
  end

  // Reads in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out_q <= '0;
    end else begin
      reads_out_q <= reads_out_q + CountWidth'(rd_valid && rd_ready)
                     - CountWidth'(rsp_read && mem_rsp_i.last);
    end
  end

  // Errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
      status_q <= ST_OK;
      read_error_q <= 1'b0;
      fault_addr_q <= '0;
      write_error_q <= 1'b0;
    end else begin
      if (state_q == W_IDLE && start_i) begin
        error_q <= 1'b0;
        status_q <= ST_OK;
        read_error_q <= 1'b0;
        fault_addr_q <= root_i;
        write_error_q <= 1'b0;
      end else if (!error_q) begin
        if ((rsp_read && mem_rsp_i.error) || (head_take && head_type_error)
            || (type_done && type_read_error)) begin
          error_q <= 1'b1;
          read_error_q <= 1'b1;
          status_q <= ST_MEM_ERROR;
          fault_addr_q <= {5'b0, tile_id_i, obj_addr_q};
        end else if ((mem_rsp_valid_i && mem_rsp_i.write && mem_rsp_i.error) || visit_mem_error
                     || list_mem_error) begin
          error_q <= 1'b1;
          status_q <= ST_MEM_ERROR;
          fault_addr_q <= scratch_base_i;
          write_error_q <= mem_rsp_valid_i && mem_rsp_i.write && mem_rsp_i.error;
        end else if (visit_addr_error) begin
          error_q  <= 1'b1;
          status_q <= ST_GRAPH_ADDR;
        end else if (visit_space_error || visit_miss_error || list_space_error) begin
          error_q  <= 1'b1;
          status_q <= ST_GRAPH_SPACE;
        end else if (type_done && type_addr_error) begin
          error_q <= 1'b1;
          status_q <= ST_GRAPH_ADDR;
          fault_addr_q <= {5'b0, tile_id_i, entry_addr};
        end else if ((state_q == W_ENTRY && type_bad_q)
                     || (state_q == W_SIZE && state_d == W_DRAIN)) begin
          error_q <= 1'b1;
          status_q <= ST_GRAPH_TYPE;
          fault_addr_q <= {5'b0, tile_id_i, obj_addr_q};
        end else if (state_q == W_RANGE_DONE && state_d == W_DRAIN) begin
          error_q <= 1'b1;
          status_q <= range_ok ? ST_GRAPH_SPACE : ST_GRAPH_ADDR;
          fault_addr_q <= {5'b0, tile_id_i, obj_addr_q};
        end
      end
    end
  end

  assign busy_o = (state_q != W_IDLE);
  assign done_o = (state_q == W_DONE);
  assign status_o = status_q;
  assign used_o = bump_q;
  assign lines_o = lines_q;
  assign fault_addr_o = fault_addr_q;
  assign write_error_o = write_error_q;

  // Checks
  `ALN_ASSERT(StartIdle_A, start_i |-> state_q == W_IDLE)
  `ALN_ASSERT(OutOnlyRewrite_A, out_valid |-> rewrite_q)
  `ALN_ASSERT(OneMaint_A, maint_valid_o && maint_ready_i |-> !maint_out_q)
  `ALN_ASSERT(ReadsBound_A, reads_out_q <= CountWidth'(Bursts))
  `ALN_ASSERT(BodyTag_A,
              rsp_read && mem_rsp_i.tag < TagType |-> state_q == W_BODY || state_q == W_DRAIN)
  `ALN_ASSERT(RequestNoCross_A,
              mem_req_valid_o |-> (mem_req_o.addr[11:0] + 13'(mem_req_o.bytes)) <= 13'h1000)
  `ALN_ASSERT_STABLE(MaintStable_A, maint_valid_o, maint_ready_i, maint_o)
  `ALN_ASSERT_KNOWN(ReqValidKnown_A, mem_req_valid_o)
  `ALN_COVER(PointerDense_C, state_q == W_BODY && word_valid && word_ptr && !word_ready)
  `ALN_COVER(ListWait_C, state_q == W_LIST && !list_get_ready)

endmodule
