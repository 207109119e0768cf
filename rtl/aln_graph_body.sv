// Body reads and word scan of one graph object
//
// We read the object body in bursts that stop at every 256-byte boundary, several at once, into a
// staging buffer. Responses may return in any order, so each burst counts its own beats. The
// scanner then hands the words to the visited table in order, one a cycle, once their burst is in,
// with the pointer bit of each word from the type's map.
module aln_graph_body
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         setup_i,
    input logic                         active_i,
    input aln_maddr_t                   obj_addr_i,
    input logic       [LengthWidth-1:0] obj_size_i,
    input logic       [ PtrMapBits-1:0] map_i,
    input logic                         credit_i,

    // Body reads
    output logic         rd_valid_o,
    output aln_mem_req_t rd_req_o,
    input  logic         rd_ready_i,
    input  logic         mem_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_mem_rsp_t mem_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Words in order
    output logic        word_valid_o,
    output logic [63:0] word_o,
    output logic        word_ptr_o,
    input  logic        word_ready_i,
    output logic        last_o,
    output logic        drained_o
);

  `include "aln_assert.svh"

  localparam int unsigned MaxObjectBytes = 4096;
  localparam int unsigned SizeWidth = LengthWidth;
  localparam int unsigned WordsPerBeat = DataBytes / 8;
  localparam int unsigned BeatShift = $clog2(DataBytes);
  localparam int unsigned LaneWidth = (WordsPerBeat > 1) ? $clog2(WordsPerBeat) : 1;
  localparam int unsigned BurstShift = $clog2(MaxBurstBytes);
  localparam int unsigned PosWidth = SizeWidth;
  localparam int unsigned Bursts = MaxObjectBytes / MaxBurstBytes + 1;
  localparam int unsigned BurstIdxWidth = $clog2(Bursts);
  localparam int unsigned BufBeats = 2 ** (PosWidth - BeatShift);
  localparam int unsigned BufIdxWidth = PosWidth - BeatShift;
  localparam int unsigned BurstBeats = MaxBurstBytes / DataBytes;
  localparam int unsigned BurstBeatWidth = $clog2(BurstBeats + 1);

  // Body reads
  aln_maddr_t body_addr_q;
  logic [SizeWidth-1:0] body_left_q;
  logic [BurstIdxWidth-1:0] body_burst_q;
  logic [MemLenWidth-1:0] body_bytes;
  logic [Bursts-1:0] burst_done_q;
  logic [Bursts-1:0][BurstBeatWidth-1:0] burst_beat_q;

  always_comb begin
    logic [MemLenWidth-1:0] room;
    room = MemLenWidth'(MaxBurstBytes) - MemLenWidth'(body_addr_q[BurstShift-1:0]);
    body_bytes = (body_left_q < SizeWidth'(room)) ? MemLenWidth'(body_left_q) : room;
  end

  assign rd_valid_o = active_i && (body_left_q != '0);
  assign rd_req_o = '{
          write: 1'b0,
          addr: body_addr_q,
          bytes: body_bytes,
          tag: MemTagWidth'(body_burst_q)
      };
  assign drained_o = (body_left_q == '0);

  // Response routing by burst
  logic rsp_body;
  logic [BurstIdxWidth-1:0] rsp_burst;
  logic [BufIdxWidth-1:0] rsp_index;

  assign rsp_body = mem_rsp_valid_i && !mem_rsp_i.write && (mem_rsp_i.tag < MemTagWidth'(Bursts));
  assign rsp_burst = BurstIdxWidth'(mem_rsp_i.tag);
  assign rsp_index = ((rsp_burst == '0) ? BufIdxWidth'(obj_addr_i[BurstShift-1:BeatShift])
                                         : BufIdxWidth'({rsp_burst, {(BurstShift - BeatShift){1'b0}}}))
                     + BufIdxWidth'(burst_beat_q[rsp_burst]);

  // Staging buffer of one object body
  logic buf_re;
  logic [BufIdxWidth-1:0] buf_raddr;
  logic [DataWidth-1:0] buf_rdata;

  aln_ram_1r1w #(
      .Width(DataWidth),
      .Depth(BufBeats)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (rsp_body),
      .waddr_i(rsp_index),
      .wdata_i(mem_rsp_i.data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // Scanner: object words in order, one a cycle
  logic [ PosWidth-1:0] scan_pos_q;
  logic [SizeWidth-4:0] scan_word_q;
  logic scan_pending_q, scan_have_q, scan_done_q;
  logic [DataWidth-1:0] scan_beat_q;
  logic [LaneWidth-1:0] scan_lane;
  logic scan_last, scan_emit;

  assign scan_lane = (WordsPerBeat > 1) ? LaneWidth'(scan_pos_q[BeatShift-1:3]) : '0;
  assign scan_last = (scan_word_q == obj_size_i[SizeWidth-1:3] - 1'b1);
  assign buf_raddr = BufIdxWidth'(scan_pos_q >> BeatShift);
  assign buf_re = active_i && !scan_done_q && !scan_have_q && !scan_pending_q
                  && burst_done_q[BurstIdxWidth'(scan_pos_q >> BurstShift)];

  assign word_valid_o = active_i && scan_have_q && !scan_done_q && credit_i;
  assign word_o = scan_beat_q[{scan_lane, 6'b0}+:64];
  assign word_ptr_o = map_i[scan_word_q[SizeWidth-5:0]];
  assign scan_emit = word_valid_o && word_ready_i;
  assign last_o = scan_emit && scan_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_addr_q <= '0;
      body_left_q <= '0;
      body_burst_q <= '0;
      burst_done_q <= '0;
      burst_beat_q <= '0;
      scan_pos_q <= '0;
      scan_word_q <= '0;
      scan_pending_q <= 1'b0;
      scan_have_q <= 1'b0;
      scan_done_q <= 1'b0;
      scan_beat_q <= '0;
    end else begin
      if (setup_i) begin
        body_addr_q <= obj_addr_i;
        body_left_q <= obj_size_i;
        body_burst_q <= '0;
        burst_done_q <= '0;
        burst_beat_q <= '0;
        scan_pos_q <= PosWidth'(obj_addr_i[BurstShift-1:0]);
        scan_word_q <= '0;
        scan_pending_q <= 1'b0;
        scan_have_q <= 1'b0;
        scan_done_q <= 1'b0;
      end else begin
        if (rd_valid_o && rd_ready_i) begin
          body_addr_q  <= body_addr_q + MemAddrWidth'(body_bytes);
          body_left_q  <= body_left_q - SizeWidth'(body_bytes);
          body_burst_q <= body_burst_q + 1'b1;
        end
        if (rsp_body) begin
          burst_beat_q[rsp_burst] <= burst_beat_q[rsp_burst] + 1'b1;
          if (mem_rsp_i.last) begin
            burst_done_q[rsp_burst] <= 1'b1;
          end
        end

        scan_pending_q <= buf_re;
        if (scan_pending_q) begin
          scan_beat_q <= buf_rdata;
          scan_have_q <= 1'b1;
        end
        if (scan_emit) begin
          scan_pos_q  <= scan_pos_q + PosWidth'(8);
          scan_word_q <= scan_word_q + 1'b1;
          if (scan_lane == LaneWidth'(WordsPerBeat - 1)) begin
            scan_have_q <= 1'b0;
          end
          if (scan_last) begin
            scan_done_q <= 1'b1;
            scan_have_q <= 1'b0;
          end
        end
      end
    end
  end

  // Checks
  `ALN_ASSERT(OneSetup_A, setup_i |-> !active_i)
  `ALN_ASSERT(BurstInRange_A, rsp_body |-> 32'(rsp_burst) < 32'(Bursts))
  `ALN_ASSERT(
      RequestNoCross_A,
      rd_valid_o |-> 32'(body_addr_q[BurstShift-1:0]) + 32'(body_bytes) <= 32'(MaxBurstBytes))

endmodule
