// Object sequencer of the graph walk
//
// We step through the objects of one pass in list order: the head record, an optional writeback
// of the first line, the type entry, the size and window checks, the maintenance request and the
// body scan. The first error of the pass is recorded with its status and address, and the walk
// then drains until every unit is idle.
module aln_graph_control
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input aln_tile_t                          tile_id_i,
    input aln_gaddr_t                         scratch_base_i,
    input aln_window_t [WindowsPerDomain-1:0] windows_i,
    input logic        [                32:0] out_limit_i,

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

    // Current pass and object
    output logic                                 rewrite_o,
    output aln_gaddr_t                           root_o,
    output aln_maddr_t                           table_o,
    output aln_gaddr_t                           dst_base_o,
    output aln_graph_record_t                    record_o,
    output aln_maddr_t                           obj_addr_o,
    output logic              [ LengthWidth-1:0] obj_size_o,
    output logic              [  PtrMapBits-1:0] map_o,
    output logic              [TypeIdxWidth-1:0] type_index_o,
    output logic                                 error_o,
    output logic                                 read_error_o,

    // Steps
    output logic root_valid_o,
    output logic type_wait_o,
    output logic type_take_o,
    output logic type_miss_o,
    output logic body_setup_o,
    output logic body_active_o,
    output logic offset_we_o,

    // Unit status
    input logic                                visit_ready_i,
    input logic                                visit_idle_i,
    input logic                                visit_space_error_i,
    input logic                                visit_addr_error_i,
    input logic                                visit_miss_error_i,
    input logic                                visit_mem_error_i,
    input logic              [           31:0] list_count_i,
    input logic                                list_get_ready_i,
    input logic                                list_space_error_i,
    input logic                                list_mem_error_i,
    input logic                                word_ready_i,
    input logic                                head_rec_valid_i,
    input aln_graph_record_t                   head_rec_i,
    input logic                                head_type_valid_i,
    input logic                                head_type_error_i,
    input logic              [           15:0] type_word_i,
    input logic                                type_hit_i,
    input logic                                type_done_i,
    input logic                                type_addr_error_i,
    input logic                                type_read_error_i,
    input aln_maddr_t                          entry_addr_i,
    input logic              [LengthWidth-1:0] type_size_i,
    input logic              [ PtrMapBits-1:0] type_map_i,
    input logic                                offset_ready_i,
    input logic                                body_last_i,
    input logic                                body_drained_i,
    input logic                                units_idle_i,
    input logic              [           31:0] pack_bytes_i,

    // Memory responses
    input logic rsp_read_i,
    input logic rsp_read_error_i,
    input logic rsp_write_error_i
);

  `include "aln_assert.svh"

  localparam int unsigned MaxObjectBytes = 4096;
  localparam int unsigned SizeWidth = LengthWidth;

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

  // Step strobes
  logic head_take, offset_we;

  assign head_take = (state_q == W_TYPE_WAIT) && head_type_valid_i;

  // Window check of the whole object
  logic [WindowsPerDomain-1:0] range_low_ok_q, range_high_ok_q, range_right_q;
  logic range_ok;

  // Room for the object in the output, registered every cycle so that its sum stays off the state
  // and error logic. W_RANGE always comes first and changes neither term, and the scratch layout
  // does not change while a graph operation runs.
  logic over_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_limit_q <= 1'b0;
    end else begin
      over_limit_q <= 33'(bump_q) + 33'(obj_size_q) > out_limit_i;
    end
  end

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

  assign failure = visit_space_error_i || visit_addr_error_i || visit_miss_error_i
                   || visit_mem_error_i || list_space_error_i || list_mem_error_i;

  assign pass_end = (index_q == list_count_i) && visit_idle_i;
  assign walk_idle = units_idle_i && !maint_out_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      W_IDLE: begin
        if (start_i) begin
          state_d = rewrite_i ? W_NEXT : W_SWEEP;
        end
      end
      W_SWEEP: begin
        if (visit_ready_i) begin
          state_d = W_ROOT;
        end
      end
      W_ROOT: begin
        if (word_ready_i) begin
          state_d = W_NEXT;
        end
      end
      W_NEXT: begin
        if (error_q || failure) begin
          state_d = W_DRAIN;
        end else if (rewrite_q ? (index_q == list_count_i) : pass_end) begin
          state_d = W_DRAIN;
        end else if (index_q < list_count_i) begin
          state_d = W_LIST;
        end
      end
      W_LIST: begin
        if (error_q || failure) begin
          state_d = W_DRAIN;
        end else if (head_rec_valid_i) begin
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
        if (head_type_valid_i) begin
          state_d = head_type_error_i ? W_DRAIN : W_ENTRY;
        end else if (error_q || failure) begin
          state_d = W_DRAIN;
        end
      end
      W_ENTRY: begin
        if (type_bad_q) begin
          state_d = W_DRAIN;
        end else if (type_hit_i) begin
          state_d = rewrite_q ? W_BODY_SETUP : W_SIZE;
        end else begin
          state_d = W_ENTRY_WAIT;
        end
      end
      W_ENTRY_WAIT: begin
        if (type_done_i) begin
          if (type_addr_error_i || type_read_error_i || read_error_q) begin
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
        if (!range_ok || over_limit_q) begin
          state_d = W_DRAIN;
        end else if (!offset_ready_i) begin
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
        if (read_error_q && body_drained_i) begin
          state_d = W_DRAIN;
        end else if (body_last_i) begin
          state_d = W_NEXT;
        end
      end
      W_DRAIN: begin
        if (walk_idle && (error_q || !rewrite_q || pack_bytes_i == bump_q)) begin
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

      if (state_q == W_LIST && head_rec_valid_i) begin
        obj_addr_q <= {head_rec_i.key, 3'b0};
        record_q   <= head_rec_i;
      end

      if (head_take) begin
        type_index_q <= type_word_i[TypeIdxWidth-1:0];
        type_bad_q <= (type_word_i[15:TypeIdxWidth] != '0) || (table_q[6:0] != '0) || (home_of(
            table_q
        ) != tile_id_i);
      end
      if (state_q == W_LIST) begin
        type_bad_q <= 1'b0;
      end

      if ((state_q == W_ENTRY && !type_bad_q && type_hit_i)
          || (state_q == W_ENTRY_WAIT && type_done_i)) begin
        obj_size_q <= type_size_i;
        map_q <= type_map_i;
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
      if (body_last_i) begin
        index_q <= index_q + 1'b1;
      end

      maint_out_q <= maint_out_q ? !maint_done_i
                                 : (state_q == W_MAINT && maint_valid_o && maint_ready_i);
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
        if (rsp_read_error_i || (head_take && head_type_error_i)
            || (type_done_i && type_read_error_i)) begin
          error_q <= 1'b1;
          read_error_q <= 1'b1;
          status_q <= ST_MEM_ERROR;
          fault_addr_q <= {5'b0, tile_id_i, obj_addr_q};
        end else if (rsp_write_error_i || visit_mem_error_i || list_mem_error_i) begin
          error_q <= 1'b1;
          status_q <= ST_MEM_ERROR;
          fault_addr_q <= scratch_base_i;
          write_error_q <= rsp_write_error_i;
        end else if (visit_addr_error_i) begin
          error_q  <= 1'b1;
          status_q <= ST_GRAPH_ADDR;
        end else if (visit_space_error_i || visit_miss_error_i || list_space_error_i) begin
          error_q  <= 1'b1;
          status_q <= ST_GRAPH_SPACE;
        end else if (type_done_i && type_addr_error_i) begin
          error_q <= 1'b1;
          status_q <= ST_GRAPH_ADDR;
          fault_addr_q <= {5'b0, tile_id_i, entry_addr_i};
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

  // Outputs
  assign busy_o = (state_q != W_IDLE);
  assign done_o = (state_q == W_DONE);
  assign status_o = status_q;
  assign used_o = bump_q;
  assign lines_o = lines_q;
  assign fault_addr_o = fault_addr_q;
  assign write_error_o = write_error_q;

  assign rewrite_o = rewrite_q;
  assign root_o = root_q;
  assign table_o = table_q[MemAddrWidth-1:0];
  assign dst_base_o = dst_base_q;
  assign record_o = record_q;
  assign obj_addr_o = obj_addr_q;
  assign obj_size_o = obj_size_q;
  assign map_o = map_q;
  assign type_index_o = type_index_q;
  assign error_o = error_q;
  assign read_error_o = read_error_q;

  assign root_valid_o = (state_q == W_ROOT);
  assign type_wait_o = (state_q == W_TYPE_WAIT);
  assign type_take_o = head_take;
  assign type_miss_o = (state_q == W_ENTRY) && !type_bad_q && !type_hit_i;
  assign body_setup_o = (state_q == W_BODY_SETUP);
  assign body_active_o = (state_q == W_BODY);
  assign offset_we_o = offset_we;

  // Checks
  `ALN_ASSERT(StartIdle_A, start_i |-> state_q == W_IDLE)
  `ALN_ASSERT(OneMaint_A, maint_valid_o && maint_ready_i |-> !maint_out_q)
  `ALN_ASSERT(BodyTag_A, rsp_read_i |-> state_q == W_BODY || state_q == W_DRAIN)
  `ALN_ASSERT_STABLE(MaintStable_A, maint_valid_o, maint_ready_i, maint_o)
  `ALN_COVER(ListWait_C, state_q == W_LIST && !list_get_ready_i)

endmodule
