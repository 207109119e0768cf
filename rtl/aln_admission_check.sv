// Rights check of an arriving command against the windows of its domain
//
// The 64-byte line of the handle, and for range operations the op0 bytes from the handle, must lie
// inside one enabled window of the command's domain that holds every right the opcode needs, and
// on this tile.
// Engine commands are trusted. The check takes four stages: window select and length decrement,
// split end-address add and lower-bound compares, upper-bound compares, then the reduction.
module aln_admission_check
  import aln_pkg::*;
#(
    parameter  int unsigned IdxWidth   = AdmIdxWidth,
    localparam int unsigned ClassWidth = $clog2(Domains + 1)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  aln_tile_t                                          tile_id_i,
    input  aln_window_t [   Domains-1:0][WindowsPerDomain-1:0] window_i,
    input  logic                                               in_valid_i,
    input  aln_opcode_e                                        in_opcode_i,
    input  aln_gaddr_t                                         in_handle_i,
    input  logic        [          63:0]                       in_length_i,
    input  aln_domain_t                                        in_domain_i,
    input  logic                                               in_engine_i,
    input  logic        [  IdxWidth-1:0]                       in_index_i,
    output logic                                               out_valid_o,
    output logic        [  IdxWidth-1:0]                       out_index_o,
    output logic                                               out_allowed_o,
    output logic        [ClassWidth-1:0]                       out_class_o,
    output logic                                               out_graph_o,
    output logic                                               out_take_o
);

  `include "aln_assert.svh"

  localparam int unsigned HalfWidth = GlobalAddrWidth / 2;
  localparam int unsigned Windows = WindowsPerDomain;

  typedef logic [HalfWidth-1:0] half_t;

  typedef struct packed {
    logic [IdxWidth-1:0]   index;
    logic                  engine;
    logic [ClassWidth-1:0] cls;
    logic                  graph;
    logic                  take;
    logic                  bad;
  } tag_t;

  // Stage 1: window select, length decrement
  tag_t tag1;
  aln_rights_t needed1;
  logic is_range, len_zero;
  logic [GlobalAddrWidth-1:0] length;

  always_comb begin
    tag1.index = in_index_i;
    tag1.engine = in_engine_i;
    tag1.cls = in_engine_i ? ClassWidth'(Domains) : ClassWidth'(in_domain_i);
    tag1.graph = (unit_of(in_opcode_i) == UNIT_GRAPH);
    tag1.take = takes_room(in_opcode_i) && !in_engine_i;
    needed1 = rights_needed(in_opcode_i);
    is_range = (in_opcode_i == OP_RANGE_WRITEBACK) || (in_opcode_i == OP_RANGE_INVALIDATE);
    length = in_length_i[GlobalAddrWidth-1:0];
    len_zero = (length == '0);
    // Unknown opcodes and engine-only opcodes from a core never pass the check
    tag1.bad = (unit_of(in_opcode_i) == UNIT_NONE) || (in_opcode_i == OP_GRAPH_RECV && !in_engine_i)
        || (is_range && in_length_i[63:GlobalAddrWidth] != '0) ||
        (!in_engine_i && 32'(in_domain_i) >= Domains);
  end

  logic v2_q;
  tag_t tag2_q;
  aln_rights_t needed2_q;
  aln_gaddr_t handle2_q, span2_q;
  aln_window_t [Windows-1:0] win2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      tag2_q <= tag1;
      needed2_q <= needed1;
      handle2_q <= is_range ? in_handle_i : {in_handle_i[GlobalAddrWidth-1:LineOffsetWidth],
                                             LineOffsetWidth'(0)};
      span2_q <= !is_range ? GlobalAddrWidth'(LineBytes - 1) : len_zero ? '0 : length - 1'b1;
      for (int unsigned d = 0; d < Domains; d++) begin
        if (in_domain_i == aln_domain_t'(d)) win2_q <= window_i[d];
      end
    end
  end

  // Stage 2: split add of the last byte, lower-bound and enable compares
  logic v3_q;
  tag_t tag3_q;
  aln_rights_t needed3_q;
  aln_gaddr_t handle3_q;
  logic [HalfWidth:0] low3_q, high3_q, high3_carry_q;
  aln_window_t [Windows-1:0] win3_q;
  logic [Windows-1:0] base_ok3_q, enabled3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v2_q) begin
      tag3_q <= tag2_q;
      needed3_q <= needed2_q;
      handle3_q <= handle2_q;
      win3_q <= win2_q;
      low3_q <= (HalfWidth + 1)'(handle2_q[HalfWidth-1:0]) + span2_q[HalfWidth-1:0];
      high3_q       <= (HalfWidth + 1)'(handle2_q[GlobalAddrWidth-1:HalfWidth])
          + span2_q[GlobalAddrWidth-1:HalfWidth];
      high3_carry_q <= (HalfWidth + 1)'(handle2_q[GlobalAddrWidth-1:HalfWidth])
          + span2_q[GlobalAddrWidth-1:HalfWidth] + 1'b1;
      for (int unsigned w = 0; w < Windows; w++) begin
        base_ok3_q[w] <= (win2_q[w].base <= handle2_q);
        enabled3_q[w] <= (win2_q[w].base <= win2_q[w].limit);
      end
    end
  end

  // Stage 3: upper-bound compares
  logic [HalfWidth:0] high3;
  aln_gaddr_t last3;
  logic overflow3;

  always_comb begin
    high3 = low3_q[HalfWidth] ? high3_carry_q : high3_q;
    last3 = {half_t'(high3), half_t'(low3_q)};
    overflow3 = high3[HalfWidth];
  end

  logic v4_q;
  tag_t tag4_q;
  logic [Windows-1:0] hit4_q;
  logic home4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
    end else begin
      v4_q <= v3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v3_q) begin
      tag4_q  <= tag3_q;
      home4_q <= !overflow3 && home_of(handle3_q) == tile_id_i && home_of(last3) == tile_id_i;
      for (int unsigned w = 0; w < Windows; w++) begin
        hit4_q[w] <= base_ok3_q[w] && enabled3_q[w] && !overflow3 && (last3 <= win3_q[w].limit)
            && ((win3_q[w].rights & needed3_q) == needed3_q);
      end
    end
  end

  // Stage 4: reduction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= v4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v4_q) begin
      out_index_o   <= tag4_q.index;
      out_class_o   <= tag4_q.cls;
      out_graph_o   <= tag4_q.graph;
      out_take_o    <= tag4_q.take;
      out_allowed_o <= !tag4_q.bad && (tag4_q.engine || (home4_q && |hit4_q));
    end
  end

  `ALN_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
