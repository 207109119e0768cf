// Type entries of the graph walk
//
// The two entries read last in a pass are kept in registers and answer a lookup at once. A miss
// forms the entry's address from the table base, checks the whole 128-byte entry against the
// windows and reads it, taking the size from word 0 and the pointer map from the upper half.
module aln_graph_type
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input aln_tile_t                          tile_id_i,
    input aln_window_t [WindowsPerDomain-1:0] windows_i,

    // Lookup by type index
    input  logic                          clear_i,
    input  aln_maddr_t                    table_i,
    input  logic       [TypeIdxWidth-1:0] index_i,
    output logic                          hit_o,
    input  logic                          miss_i,
    output logic                          done_o,
    output logic                          addr_error_o,
    output logic                          read_error_o,
    output aln_maddr_t                    entry_addr_o,
    output logic       [ LengthWidth-1:0] size_o,
    output logic       [  PtrMapBits-1:0] map_o,
    output logic                          idle_o,

    // Entry reads
    output logic         mem_req_valid_o,
    output aln_mem_req_t mem_req_o,
    input  logic         mem_req_ready_i,
    input  logic         mem_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_mem_rsp_t mem_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "aln_assert.svh"

  localparam int unsigned TypeLines = 2;
  localparam int unsigned TypeLineWidth = $clog2(TypeLines);
  localparam int unsigned EntryBeats = TypeEntryBytes / DataBytes;
  localparam int unsigned MapFirstBeat = (TypeEntryBytes / 2) / DataBytes;

  typedef enum logic [2:0] {
    T_IDLE  = 3'd0,
    T_ADDR  = 3'd1,
    T_CHECK = 3'd2,
    T_READ  = 3'd3,
    T_WAIT  = 3'd4,
    T_DONE  = 3'd5
  } type_state_e;

  typedef struct packed {
    logic                    valid;
    logic [TypeIdxWidth-1:0] type_index;
    logic [LengthWidth-1:0]  size;
    logic [PtrMapBits-1:0]   map;
  } type_line_t;

  type_state_e state_q;
  type_line_t [TypeLines-1:0] line_q;
  logic [TypeLineWidth-1:0] victim_q, hit_index;
  logic [TypeIdxWidth-1:0] index_q;
  logic [$clog2(EntryBeats+1)-1:0] beat_q;
  logic [LengthWidth-1:0] size_q;
  logic [PtrMapBits-1:0] map_q;
  logic addr_error_q, read_error_q;

  // Hit on a kept entry
  always_comb begin
    hit_o = 1'b0;
    hit_index = '0;
    for (int t = 0; t < TypeLines; t++) begin
      if (line_q[t].valid && line_q[t].type_index == index_i) begin
        hit_o = 1'b1;
        hit_index = TypeLineWidth'(t);
      end
    end
  end

  // Window check of the whole entry
  logic [WindowsPerDomain-1:0] low_ok_q, high_ok_q, right_q;
  logic range_ok;
  aln_maddr_t entry_last;

  assign range_ok   = |(low_ok_q & high_ok_q & right_q);
  assign entry_last = {entry_addr_o[MemAddrWidth-1:7], 7'h7f};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_ok_q     <= '0;
      high_ok_q    <= '0;
      right_q      <= '0;
      entry_addr_o <= '0;
    end else begin
      if (state_q == T_ADDR) begin
        entry_addr_o <= table_i + MemAddrWidth'({index_q, 7'b0});
      end
      if (state_q == T_CHECK) begin
        for (int w = 0; w < WindowsPerDomain; w++) begin
          low_ok_q[w]  <= windows_i[w].base <= {5'b0, tile_id_i, entry_addr_o};
          high_ok_q[w] <= {5'b0, tile_id_i, entry_last} <= windows_i[w].limit;
          right_q[w]   <= windows_i[w].rights.copy || windows_i[w].rights.read;
        end
      end
    end
  end

  // Entry read
  logic rsp_entry;

  assign rsp_entry = mem_rsp_valid_i && !mem_rsp_i.write && (mem_rsp_i.tag == TagEntry);
  assign mem_req_valid_o = (state_q == T_READ) && range_ok;
  assign mem_req_o = '{
          write: 1'b0,
          addr: entry_addr_o,
          bytes: MemLenWidth'(TypeEntryBytes),
          tag: TagEntry
      };

  // Sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= T_IDLE;
      line_q       <= '0;
      victim_q     <= '0;
      index_q      <= '0;
      beat_q       <= '0;
      size_q       <= '0;
      map_q        <= '0;
      addr_error_q <= 1'b0;
      read_error_q <= 1'b0;
    end else begin
      unique case (state_q)
        T_IDLE: begin
          if (miss_i) begin
            state_q      <= T_ADDR;
            index_q      <= index_i;
            beat_q       <= '0;
            addr_error_q <= 1'b0;
            read_error_q <= 1'b0;
          end
        end
        T_ADDR:  state_q <= T_CHECK;
        T_CHECK: state_q <= T_READ;
        T_READ: begin
          if (!range_ok) begin
            addr_error_q <= 1'b1;
            state_q <= T_DONE;
          end else if (mem_req_ready_i) begin
            state_q <= T_WAIT;
          end
        end
        T_WAIT: begin
          if (rsp_entry) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == '0) begin
              size_q <= mem_rsp_i.data[LengthWidth-1:0];
            end
            for (int b = MapFirstBeat; b < EntryBeats; b++) begin
              if (32'(beat_q) == b) begin
                map_q[(b-MapFirstBeat)*DataWidth+:DataWidth] <= mem_rsp_i.data;
              end
            end
            if (mem_rsp_i.error) begin
              read_error_q <= 1'b1;
            end
            if (mem_rsp_i.last) begin
              state_q <= T_DONE;
            end
          end
        end
        T_DONE:  state_q <= T_IDLE;
        default: state_q <= T_IDLE;
      endcase

      // A good entry replaces the older kept one
      if (clear_i) begin
        line_q <= '0;
      end else if (state_q == T_DONE && !addr_error_q && !read_error_q) begin
        line_q[victim_q] <= '{valid: 1'b1, type_index: index_q, size: size_q, map: map_q};
        victim_q <= victim_q + 1'b1;
      end
    end
  end

  assign done_o = (state_q == T_DONE);
  assign addr_error_o = addr_error_q;
  assign read_error_o = read_error_q;
  assign size_o = (state_q == T_DONE) ? size_q : line_q[hit_index].size;
  assign map_o = (state_q == T_DONE) ? map_q : line_q[hit_index].map;
  assign idle_o = (state_q != T_WAIT) && (state_q != T_READ);

  // Checks
  `ALN_ASSERT(MissIdle_A, miss_i |-> state_q == T_IDLE)
  `ALN_ASSERT(EntryRspExpected_A, rsp_entry |-> state_q == T_WAIT)
  `ALN_ASSERT(EntryBeats_A, rsp_entry && mem_rsp_i.last |-> 32'(beat_q) == EntryBeats - 1)
  `ALN_ASSERT_STABLE(ReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_COVER(EntryMiss_C, done_o && !addr_error_o && !read_error_o)

endmodule
