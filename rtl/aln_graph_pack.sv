// Output packing of the graph copy
//
// Rewritten words arrive in output order. We merge them into beats, cut a write request at every
// 256-byte boundary of the output area and at the last word, and send each request ahead of its
// beats. After an error, beats that no request will carry are dropped.
module aln_graph_pack
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              clear_i,
    input  aln_maddr_t        base_i,
    input  logic       [31:0] total_i,
    input  logic              error_i,
    input  logic              word_valid_i,
    input  logic       [63:0] word_i,
    output logic       [31:0] bytes_o,
    output logic       [ 7:0] beats_o,
    output logic              idle_o,

    // Memory source
    output logic           mem_req_valid_o,
    output aln_mem_req_t   mem_req_o,
    input  logic           mem_req_ready_i,
    output logic           mem_wdata_valid_o,
    output aln_mem_wdata_t mem_wdata_o,
    input  logic           mem_wdata_ready_i,
    input  logic           mem_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_mem_rsp_t   mem_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "aln_assert.svh"

  localparam int unsigned WordsPerBeat = DataBytes / 8;
  localparam int unsigned BeatShift = $clog2(DataBytes);
  localparam int unsigned LaneWidth = (WordsPerBeat > 1) ? $clog2(WordsPerBeat) : 1;
  localparam int unsigned BurstShift = $clog2(MaxBurstBytes);
  localparam int unsigned BurstBeats = MaxBurstBytes / DataBytes;
  localparam int unsigned BurstBeatWidth = $clog2(BurstBeats + 1);
  localparam int unsigned OutBeats = 4 * BurstBeats;
  localparam int unsigned OutCountWidth = $clog2(OutBeats + 1);
  localparam int unsigned OutReqs = 8;
  localparam int unsigned CountWidth = 6;

  typedef struct packed {
    aln_maddr_t             addr;
    logic [MemLenWidth-1:0] bytes;
  } out_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [DataBytes-1:0] strb;
  } out_beat_t;

  // Packing
  aln_maddr_t pack_addr_q, burst_addr_q;
  logic [31:0] pack_bytes_q;
  logic [MemLenWidth-1:0] burst_bytes_q;
  logic [DataWidth-1:0] pack_data_q;
  logic [DataBytes-1:0] pack_strb_q;
  logic [LaneWidth-1:0] pack_lane;
  logic pack_final, beat_end, burst_end;
  out_beat_t beat_in, beat_out;
  out_req_t req_in, req_out;
  logic beat_push, beat_pop, beat_empty, beat_full;
  logic req_push, req_pop, req_empty, req_full;
  logic [DataWidth-1:0] merged_data;
  logic [DataBytes-1:0] merged_strb;
  logic [OutCountWidth-1:0] out_count;

  assign pack_lane = (WordsPerBeat > 1) ? LaneWidth'(pack_addr_q[BeatShift-1:3]) : '0;
  assign pack_final = (pack_bytes_q + 32'd8) == total_i;
  assign beat_end = (pack_lane == LaneWidth'(WordsPerBeat - 1)) || pack_final;
  assign burst_end = (pack_addr_q[BurstShift-1:3] == '1) || pack_final;
  assign bytes_o = pack_bytes_q;
  assign beats_o = 8'(out_count);

  always_comb begin
    merged_data = pack_data_q;
    merged_strb = pack_strb_q;
    merged_data[{pack_lane, 6'b0}+:64] = word_i;
    merged_strb[{pack_lane, 3'b0}+:8] = 8'hff;
  end

  assign beat_in = '{data: merged_data, strb: merged_strb};
  assign beat_push = word_valid_i && beat_end;
  assign req_in = '{
          addr: (burst_bytes_q == '0) ? pack_addr_q : burst_addr_q,
          bytes: burst_bytes_q + MemLenWidth'(8)
      };
  assign req_push = word_valid_i && burst_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_addr_q   <= '0;
      pack_bytes_q  <= '0;
      pack_data_q   <= '0;
      pack_strb_q   <= '0;
      burst_addr_q  <= '0;
      burst_bytes_q <= '0;
    end else if (clear_i) begin
      pack_addr_q   <= base_i;
      pack_bytes_q  <= '0;
      pack_data_q   <= '0;
      pack_strb_q   <= '0;
      burst_bytes_q <= '0;
    end else if (word_valid_i) begin
      pack_addr_q  <= pack_addr_q + MemAddrWidth'(8);
      pack_bytes_q <= pack_bytes_q + 32'd8;
      pack_data_q  <= beat_end ? '0 : merged_data;
      pack_strb_q  <= beat_end ? '0 : merged_strb;
      if (burst_bytes_q == '0) begin
        burst_addr_q <= pack_addr_q;
      end
      burst_bytes_q <= burst_end ? '0 : burst_bytes_q + MemLenWidth'(8);
    end
  end

  aln_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutBeats)
  ) u_out_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (beat_push),
      .data_i (beat_in),
      .full_o (beat_full),
      .pop_i  (beat_pop),
      .data_o (beat_out),
      .empty_o(beat_empty),
      .count_o(out_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  aln_fifo #(
      .Width($bits(out_req_t)),
      .Depth(OutReqs)
  ) u_out_reqs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (req_push),
      .data_i (req_in),
      .full_o (req_full),
      .pop_i  (req_pop),
      .data_o (req_out),
      .empty_o(req_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Writes: request first, then its beats
  logic write_active_q;
  logic [BurstBeatWidth-1:0] write_beats_q;
  logic [CountWidth-1:0] writes_out_q;
  logic discard;

  function automatic logic [BurstBeatWidth-1:0] beats_of(logic [BeatShift-1:0] lane,
                                                         logic [MemLenWidth-1:0] bytes);
    logic [MemLenWidth:0] span;
    span = (MemLenWidth + 1)'(lane) + (MemLenWidth + 1)'(bytes) + (MemLenWidth + 1)'(DataBytes - 1);
    return BurstBeatWidth'(span >> BeatShift);
  endfunction

  assign mem_req_valid_o = !req_empty && !write_active_q;
  assign mem_req_o = '{write: 1'b1, addr: req_out.addr, bytes: req_out.bytes, tag: TagWrite};
  assign req_pop = mem_req_valid_o && mem_req_ready_i;

  // After an error, beats of a burst that was never cut are dropped
  assign discard = error_i && !write_active_q && req_empty;
  assign mem_wdata_valid_o = write_active_q && !beat_empty;
  assign mem_wdata_o = '{
          data: beat_out.data,
          strb: beat_out.strb,
          last: write_beats_q == BurstBeatWidth'(1)
      };
  assign beat_pop = (mem_wdata_valid_o && mem_wdata_ready_i) || (discard && !beat_empty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_active_q <= 1'b0;
      write_beats_q  <= '0;
      writes_out_q   <= '0;
    end else begin
      if (mem_req_valid_o && mem_req_ready_i) begin
        write_active_q <= 1'b1;
        write_beats_q  <= beats_of(req_out.addr[BeatShift-1:0], req_out.bytes);
      end else if (mem_wdata_valid_o && mem_wdata_ready_i) begin
        write_beats_q <= write_beats_q - 1'b1;
        if (write_beats_q == BurstBeatWidth'(1)) begin
          write_active_q <= 1'b0;
        end
      end
      writes_out_q <= writes_out_q + CountWidth'(mem_req_valid_o && mem_req_ready_i)
                      - CountWidth'(mem_rsp_valid_i && mem_rsp_i.write && mem_rsp_i.tag == TagWrite);
    end
  end

  assign idle_o = (writes_out_q == '0) && !write_active_q && req_empty && beat_empty;

  // Checks
  `ALN_ASSERT(BeatRoom_A, beat_push |-> !beat_full)
  `ALN_ASSERT(ReqRoom_A, req_push |-> !req_full)
  `ALN_ASSERT_STABLE(ReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_COVER(WriteBurst_C, req_pop && req_out.bytes == MemLenWidth'(256))

endmodule
