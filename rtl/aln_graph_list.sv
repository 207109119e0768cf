// Object list of the graph walk, with spill and refill
//
// Records are appended in discovery order and read back by index, once in each pass. The newest
// records sit in an on-chip ring. When the ring is nearly full we write its oldest 32 records to the
// worklist region of the scratch area in one burst. A record below the spill point is read from a
// two-burst refill buffer that we fetch ahead of the walk.
module aln_graph_list
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Traversal control
    input  logic                     start_i,
    input  logic                     pass_i,
    input  logic                     rewrite_i,
    input  logic                     abort_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_graph_layout_t        layout_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     idle_o,
    output logic                     mem_error_o,
    output logic                     space_error_o,
    output logic              [31:0] count_o,

    // Appends in discovery order
    input  logic              rec_valid_i,
    input  aln_graph_record_t rec_i,
    output logic              rec_ready_o,

    // Reads by the walk, the record one cycle after the read is taken
    input  logic                     get_i,
    input  logic              [31:0] head_i,
    output logic                     get_ready_o,
    output aln_graph_record_t        rec_o,

    // Memory source
    output logic           mem_req_valid_o,
    output aln_mem_req_t   mem_req_o,
    input  logic           mem_req_ready_i,
    output logic           mem_wdata_valid_o,
    output aln_mem_wdata_t mem_wdata_o,
    input  logic           mem_wdata_ready_i,
    input  logic           mem_rsp_valid_i,
    input  aln_mem_rsp_t   mem_rsp_i
);

  `include "aln_assert.svh"

  localparam int unsigned Ring = ObjectEntries;
  localparam int unsigned RingIdxWidth = $clog2(Ring);
  localparam int unsigned Burst = RecordsPerBurst;
  localparam int unsigned BurstShift = $clog2(Burst);
  localparam int unsigned WordsPerBeat = DataBytes / 8;
  localparam int unsigned LaneWidth = (WordsPerBeat > 1) ? $clog2(WordsPerBeat) : 1;
  localparam int unsigned BurstBeats = MaxBurstBytes / DataBytes;
  localparam int unsigned BeatIdxWidth = $clog2(BurstBeats);
  localparam int unsigned SpillAt = Ring - 2 * Burst;
  localparam int unsigned CountWidth = 4;

  typedef enum logic [1:0] {
    S_IDLE  = 2'd0,
    S_READ  = 2'd1,
    S_REQ   = 2'd2,
    S_BEATS = 2'd3
  } spill_state_e;

  typedef enum logic [1:0] {
    H_EMPTY = 2'd0,
    H_FETCH = 2'd1,
    H_FULL  = 2'd2
  } half_state_e;

  logic [31:0] tail_q, spill_q, live;
  logic failed;
  logic mem_error_q, space_error_q;

  assign live = tail_q - spill_q;
  assign failed = abort_i || mem_error_q || space_error_q;
  assign count_o = tail_q;
  assign mem_error_o = mem_error_q;
  assign space_error_o = space_error_q;
  assign rec_ready_o = (live != 32'(Ring)) && !failed;

  // Spill of the oldest burst
  spill_state_e spill_state_q;
  logic [BurstShift-1:0] spill_count_q;
  logic spill_pending_q;
  logic [BurstShift-1:0] spill_slot_q;
  logic [BurstBeats-1:0][DataBytes/8-1:0][63:0] spill_buf_q;
  logic [BeatIdxWidth-1:0] spill_beat_q;
  aln_maddr_t spill_addr_q;
  logic can_spill;

  assign can_spill = layout_i.spill_ok && (spill_q + 32'(Burst) <= layout_i.list_records);

  // Ring
  logic ring_re;
  logic [RingIdxWidth-1:0] ring_raddr;
  aln_graph_record_t ring_rdata;
  logic append;

  assign append = rec_valid_i && rec_ready_o;

  aln_ram_1r1w #(
      .Width($bits(aln_graph_record_t)),
      .Depth(Ring)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (append),
      .waddr_i(tail_q[RingIdxWidth-1:0]),
      .wdata_i(rec_i),
      .re_i   (ring_re),
      .raddr_i(ring_raddr),
      .rdata_o(ring_rdata)
  );

  // Refill halves
  half_state_e [1:0] half_state_q;
  logic [1:0][31-BurstShift:0] half_burst_q;
  logic [1:0][BeatIdxWidth-1:0] half_beat_q;
  logic [31-BurstShift:0] fetch_q, target_q, head_burst;
  logic [1:0] half_hit;
  logic refill_re;
  logic [BeatIdxWidth:0] refill_raddr;
  logic [DataWidth-1:0] refill_rdata;
  logic rsp_refill;
  logic rsp_half;

  assign head_burst = head_i[31:BurstShift];
  assign rsp_refill = mem_rsp_valid_i && !mem_rsp_i.write
                      && (mem_rsp_i.tag & ~MemTagWidth'(1)) == TagRefill;
  assign rsp_half = mem_rsp_i.tag[0];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      half_hit[k] = (half_state_q[k] == H_FULL) && (half_burst_q[k] == head_burst);
    end
  end

  aln_ram_1r1w #(
      .Width(DataWidth),
      .Depth(2 * BurstBeats)
  ) u_refill (
      .clk_i  (clk_i),
      .we_i   (rsp_refill),
      .waddr_i({rsp_half, half_beat_q[rsp_half]}),
      .wdata_i(mem_rsp_i.data),
      .re_i   (refill_re),
      .raddr_i(refill_raddr),
      .rdata_o(refill_rdata)
  );

  // Reads by the walk: spilled records from the refill buffer, the rest from the ring
  logic from_ring, from_refill;
  logic src_ring_q;
  logic [LaneWidth-1:0] lane_q;

  assign from_ring = get_i && (head_i >= spill_q) && (spill_state_q != S_READ);
  assign from_refill = get_i && (head_i < spill_q) && (half_hit != '0);
  assign get_ready_o = from_ring || from_refill;
  assign refill_re = from_refill;
  assign refill_raddr = {half_hit[1], BeatIdxWidth'(head_i[BurstShift-1:0] >> LaneWidth)};

  always_comb begin
    ring_re = 1'b0;
    ring_raddr = head_i[RingIdxWidth-1:0];
    if (spill_state_q == S_READ) begin
      ring_re = 1'b1;
      ring_raddr = spill_q[RingIdxWidth-1:0] + RingIdxWidth'(spill_count_q);
    end else if (from_ring) begin
      ring_re = 1'b1;
    end
  end

  always_comb begin
    rec_o = ring_rdata;
    if (!src_ring_q) begin
      rec_o = aln_graph_record_t'(refill_rdata[{lane_q, 6'b0}+:64]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_ring_q <= 1'b1;
      lane_q <= '0;
    end else if (get_ready_o) begin
      src_ring_q <= from_ring;
      lane_q <= (WordsPerBeat > 1) ? LaneWidth'(head_i) : '0;
    end
  end

  // Request register
  logic out_valid_q;
  aln_mem_req_t out_req_q;
  logic [1:0] fetch_free;
  logic fetch_load, fetch_half;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      fetch_free[k] = (half_state_q[k] == H_EMPTY);
    end
  end

  assign fetch_half = !fetch_free[0];
  assign fetch_load = !out_valid_q && (spill_state_q != S_REQ) && (fetch_free != '0)
                      && ({target_q, {BurstShift{1'b0}}} < spill_q) && !failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_req_q   <= '0;
    end else if (out_valid_q) begin
      if (mem_req_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end else if (spill_state_q == S_REQ && !abort_i) begin
      out_valid_q <= 1'b1;
      out_req_q <= '{
          write: 1'b1,
          addr: spill_addr_q,
          bytes: MemLenWidth'(MaxBurstBytes),
          tag: TagListWrite
      };
    end else if (fetch_load) begin
      out_valid_q <= 1'b1;
      out_req_q <= '{
          write: 1'b0,
          addr: layout_i.list_base + aln_maddr_t'({target_q, 8'b0}),
          bytes: MemLenWidth'(MaxBurstBytes),
          tag: TagRefill | MemTagWidth'(fetch_half)
      };
    end
  end

  assign mem_req_valid_o = out_valid_q;
  assign mem_req_o = out_req_q;
  assign mem_wdata_valid_o = (spill_state_q == S_BEATS);
  assign mem_wdata_o = '{
          data: spill_buf_q[spill_beat_q],
          strb: '1,
          last: spill_beat_q == BeatIdxWidth'(BurstBeats - 1)
      };

  // Spill sequencing and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      spill_q <= '0;
      spill_state_q <= S_IDLE;
      spill_count_q <= '0;
      spill_pending_q <= 1'b0;
      spill_slot_q <= '0;
      spill_buf_q <= '0;
      spill_beat_q <= '0;
      spill_addr_q <= '0;
      space_error_q <= 1'b0;
    end else if (start_i) begin
      tail_q <= '0;
      spill_q <= '0;
      space_error_q <= 1'b0;
    end else begin
      if (append) begin
        tail_q <= tail_q + 32'd1;
      end
      if (live == 32'(Ring) && !can_spill && !failed) begin
        space_error_q <= 1'b1;
      end

      spill_pending_q <= (spill_state_q == S_READ);
      spill_slot_q <= spill_count_q;
      if (spill_pending_q) begin
        spill_buf_q[spill_slot_q>>LaneWidth][LaneWidth'(spill_slot_q)] <= ring_rdata;
      end

      unique case (spill_state_q)
        S_IDLE: begin
          if (!rewrite_i && live >= 32'(SpillAt) && can_spill && !failed) begin
            spill_state_q <= S_READ;
            spill_count_q <= '0;
            spill_addr_q  <= layout_i.list_base + aln_maddr_t'({spill_q, 3'b000});
          end
        end
        S_READ: begin
          spill_count_q <= spill_count_q + 1'b1;
          if (spill_count_q == BurstShift'(Burst - 1)) begin
            spill_state_q <= S_REQ;
          end
        end
        S_REQ: begin
          if (abort_i && !out_valid_q) begin
            spill_state_q <= S_IDLE;
          end
          if (out_valid_q && out_req_q.write && mem_req_ready_i) begin
            spill_q <= spill_q + 32'(Burst);
            spill_state_q <= S_BEATS;
            spill_beat_q <= '0;
          end
        end
        S_BEATS: begin
          if (mem_wdata_ready_i) begin
            spill_beat_q <= spill_beat_q + 1'b1;
            if (spill_beat_q == BeatIdxWidth'(BurstBeats - 1)) begin
              spill_state_q <= S_IDLE;
            end
          end
        end
        default: spill_state_q <= S_IDLE;
      endcase
    end
  end

  // Refill sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_state_q <= '{H_EMPTY, H_EMPTY};
      half_burst_q <= '0;
      half_beat_q <= '0;
      fetch_q <= '0;
      target_q <= '0;
      mem_error_q <= 1'b0;
    end else if (pass_i) begin
      half_state_q <= '{H_EMPTY, H_EMPTY};
      fetch_q <= '0;
      target_q <= '0;
      mem_error_q <= 1'b0;
    end else begin
      target_q <= (fetch_q > head_burst) ? fetch_q : head_burst;
      if (fetch_load) begin
        half_state_q[fetch_half] <= H_FETCH;
        half_burst_q[fetch_half] <= target_q;
        half_beat_q[fetch_half] <= '0;
        fetch_q <= target_q + 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (half_state_q[k] == H_FULL && (half_burst_q[k] < head_burst || failed)) begin
          half_state_q[k] <= H_EMPTY;
        end
      end
      if (rsp_refill) begin
        half_beat_q[rsp_half] <= half_beat_q[rsp_half] + 1'b1;
        if (mem_rsp_i.error) begin
          mem_error_q <= 1'b1;
        end
        if (mem_rsp_i.last) begin
          half_state_q[rsp_half] <= H_FULL;
        end
      end
    end
  end

  // Outstanding writes
  logic [CountWidth-1:0] writes_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_out_q <= '0;
    end else begin
      writes_out_q <= writes_out_q + CountWidth'(out_valid_q && mem_req_ready_i && out_req_q.write)
                      - CountWidth'(mem_rsp_valid_i && mem_rsp_i.write
                                    && mem_rsp_i.tag == TagListWrite);
    end
  end

  assign idle_o = (spill_state_q == S_IDLE) && !out_valid_q && (writes_out_q == '0)
                  && (half_state_q[0] != H_FETCH) && (half_state_q[1] != H_FETCH);

  // Checks
  `ALN_ASSERT(RingBound_A, live <= 32'(Ring))
  `ALN_ASSERT(SpillBelowTail_A, spill_q <= tail_q)
  `ALN_ASSERT(NoRingClash_A, append && ring_re |-> ring_raddr != tail_q[RingIdxWidth-1:0])
  `ALN_ASSERT(RefillExpected_A, rsp_refill |-> half_state_q[rsp_half] == H_FETCH)
  `ALN_ASSERT_STABLE(ReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_COVER(Spill_C, spill_state_q == S_BEATS)
  `ALN_COVER(RefillRead_C, from_refill)

endmodule
