// Visited table and object list of the graph walk
//
// In the discovery pass every pointer word is checked against the tile and the domain's windows,
// hashed to a set of the 4-way visited table and looked up. A miss allocates a way at once, naming
// the next free entry of the object list, which records the object's address. In the rewrite pass
// the same lookup finds the object's index, the offset table gives its place in the output, and
// the pointer leaves as the destination buffer address plus that offset.
module aln_graph_visit
  import aln_pkg::*;
#(
    parameter  int unsigned ObjectEntries = VisitedEntries / 4,
    parameter  int unsigned OffsetWidth   = LengthWidth,
    localparam int unsigned ObjIdxWidth   = $clog2(ObjectEntries)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input aln_tile_t                          tile_id_i,
    input aln_window_t [WindowsPerDomain-1:0] windows_i,

    // Traversal control
    input  logic                       start_i,
    output logic                       ready_o,
    input  logic                       rewrite_i,
    input  aln_gaddr_t                 dst_base_i,
    output logic                       idle_o,
    output logic       [ObjIdxWidth:0] count_o,
    output logic                       space_error_o,
    output logic                       addr_error_o,
    output logic                       miss_error_o,

    // Object words in walk order
    input  logic        word_valid_i,
    input  logic [63:0] word_i,
    input  logic        word_ptr_i,
    input  logic        word_root_i,
    output logic        word_ready_o,

    // Rewritten words in the same order
    output logic        out_valid_o,
    output logic [63:0] out_word_o,

    // Object list access by the walk
    input  logic                    list_re_i,
    input  logic [ ObjIdxWidth-1:0] list_raddr_i,
    output logic [MemAddrWidth-1:3] list_addr_o,
    input  logic                    offset_we_i,
    input  logic [ ObjIdxWidth-1:0] offset_waddr_i,
    input  logic [ OffsetWidth-1:0] offset_wdata_i
);

  `include "aln_assert.svh"

  localparam int unsigned Ways = 4;
  localparam int unsigned Sets = VisitedEntries / Ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned KeyWidth = MemAddrWidth - 3;
  localparam int unsigned EpochWidth = 4;
  localparam int unsigned HalfWidth = GlobalAddrWidth / 2;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [ObjIdxWidth-1:0] obj_idx_t;

  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    key_t                  key;
    obj_idx_t              index;
  } way_t;

  typedef way_t [Ways-1:0] set_line_t;

  // Key fold, split in two stages
  localparam int unsigned FoldParts = (KeyWidth + SetWidth - 1) / SetWidth;
  localparam int unsigned FoldHalf = (FoldParts + 1) / 2;

  function automatic set_t fold_range(key_t key, int unsigned first, int unsigned last);
    set_t value;
    logic [FoldParts*SetWidth-1:0] padded;
    padded = (FoldParts * SetWidth)'(key);
    value  = '0;
    for (int unsigned p = first; p < last; p++) begin
      value = value ^ padded[p*SetWidth+:SetWidth];
    end
    return value;
  endfunction

  // Epoch and sweep
  logic [EpochWidth-1:0] epoch_q;
  logic sweep_q;
  set_t sweep_set_q;
  logic [ObjIdxWidth:0] tail_q;
  logic space_error_q, addr_error_q, miss_error_q;

  assign ready_o = !sweep_q;
  assign count_o = tail_q;
  assign space_error_o = space_error_q;
  assign addr_error_o = addr_error_q;
  assign miss_error_o = miss_error_q;

  // Pipeline registers
  logic front_enable;
  logic s1_valid_q, s2_valid_q, s3_valid_q, s4_valid_q, s5_valid_q, s6_valid_q;
  logic s7_valid_q, s8_valid_q, s9_valid_q;
  logic s1_look_q, s2_look_q, s3_look_q, s4_look_q, s5_look_q, s6_look_q;
  logic s7_look_q, s8_look_q;
  logic [63:0] s1_word_q, s2_word_q, s3_word_q, s4_word_q, s5_word_q, s6_word_q;
  logic [63:0] s7_word_q, s8_word_q, s9_word_q;
  logic s2_addr_ok_q;
  logic [WindowsPerDomain-1:0] s2_low_ok_q, s2_high_ok_q, s2_right_q;
  set_t s2_fold_low_q, s2_fold_high_q;
  set_t s3_set_q, s4_set_q, s5_set_q, s6_set_q;
  logic s3_addr_ok_q;
  set_line_t s5_line_q, s6_line_q;
  logic s6_hit_q, s6_free_q;
  logic [Ways-1:0] s6_free_way_q;
  obj_idx_t s6_index_q;
  logic [HalfWidth:0] s8_low_q;
  logic [OffsetWidth-1:0] offset_rdata;

  // Stage 1: register the word
  logic take, look_in;

  assign word_ready_o = front_enable && !sweep_q;
  assign take = word_valid_i && word_ready_o;
  assign look_in = rewrite_i ? word_ptr_i && (word_i != '0)
                             : word_root_i || (word_ptr_i && (word_i != '0));

  // Stage 2: address checks and first half of the fold
  key_t s1_key;
  logic s1_addr_ok;
  logic [WindowsPerDomain-1:0] s1_low_ok, s1_high_ok, s1_right;

  assign s1_key = s1_word_q[MemAddrWidth-1:3];
  assign s1_addr_ok = (s1_word_q[63:GlobalAddrWidth] == '0)
                      && (s1_word_q[GlobalAddrWidth-1:HomeTileLsb+TileWidth] == '0)
                      && (home_of(
      s1_word_q[GlobalAddrWidth-1:0]
  ) == tile_id_i) && (s1_word_q[2:0] == '0);

  always_comb begin
    for (int w = 0; w < WindowsPerDomain; w++) begin
      s1_low_ok[w]  = windows_i[w].base <= s1_word_q[GlobalAddrWidth-1:0];
      s1_high_ok[w] = {s1_word_q[GlobalAddrWidth-1:3], 3'b111} <= windows_i[w].limit;
      s1_right[w]   = windows_i[w].rights.copy || windows_i[w].rights.read;
    end
  end

  // Stage 3: window verdict and set
  logic s2_window_ok;

  assign s2_window_ok = |(s2_low_ok_q & s2_high_ok_q & s2_right_q);

  // Stage 3 issue, held while an older lookup of the same set is in flight
  logic hazard, s3_read;

  assign hazard = !rewrite_i && s3_valid_q && s3_look_q
                  && ((s4_valid_q && s4_look_q && s4_set_q == s3_set_q)
                      || (s5_valid_q && s5_look_q && s5_set_q == s3_set_q)
                      || (s6_valid_q && s6_look_q && s6_set_q == s3_set_q));
  assign front_enable = !hazard;
  assign s3_read = s3_valid_q && s3_look_q && s3_addr_ok_q && !hazard;

  // Visited table storage
  set_line_t set_rdata, set_wdata;
  logic set_we;
  set_t set_waddr;

  aln_ram_1r1w #(
      .Width($bits(set_line_t)),
      .Depth(Sets)
  ) u_sets (
      .clk_i  (clk_i),
      .we_i   (set_we),
      .waddr_i(set_waddr),
      .wdata_i(set_wdata),
      .re_i   (s3_read),
      .raddr_i(s3_set_q),
      .rdata_o(set_rdata)
  );

  // Stage 5: compare the ways
  logic [Ways-1:0] way_hit, way_free, first_free;
  obj_idx_t hit_index;

  always_comb begin
    hit_index = '0;
    for (int w = 0; w < Ways; w++) begin
      way_free[w] = (s5_line_q[w].epoch != epoch_q);
      way_hit[w]  = !way_free[w] && (s5_line_q[w].key == s5_word_q[MemAddrWidth-1:3]);
      if (way_hit[w]) begin
        hit_index = s5_line_q[w].index;
      end
    end
    first_free = way_free & ~(way_free - 1'b1);
  end

  // Stage 6: allocate on a miss in discovery, fetch the offset in rewrite
  logic allocate;
  logic list_full;

  assign list_full = (tail_q == (ObjIdxWidth + 1)'(ObjectEntries));
  assign allocate  = !rewrite_i && s6_valid_q && s6_look_q && !s6_hit_q && s6_free_q && !list_full;

  always_comb begin
    set_we = 1'b0;
    set_waddr = s6_set_q;
    set_wdata = '0;
    if (sweep_q) begin
      set_we = 1'b1;
      set_waddr = sweep_set_q;
    end else if (allocate) begin
      set_we = 1'b1;
      for (int w = 0; w < Ways; w++) begin
        set_wdata[w] = s6_line_q[w];
        if (s6_free_way_q[w]) begin
          set_wdata[w] = '{
              epoch: epoch_q,
              key: s6_word_q[MemAddrWidth-1:3],
              index: tail_q[ObjIdxWidth-1:0]
          };
        end
      end
    end
  end

  // Object list: address of each discovered object
  aln_ram_1r1w #(
      .Width(KeyWidth),
      .Depth(ObjectEntries)
  ) u_list (
      .clk_i  (clk_i),
      .we_i   (allocate),
      .waddr_i(tail_q[ObjIdxWidth-1:0]),
      .wdata_i(s6_word_q[MemAddrWidth-1:3]),
      .re_i   (list_re_i),
      .raddr_i(list_raddr_i),
      .rdata_o(list_addr_o)
  );

  // Output offset of each object
  aln_ram_1r1w #(
      .Width(OffsetWidth),
      .Depth(ObjectEntries)
  ) u_offset (
      .clk_i  (clk_i),
      .we_i   (offset_we_i),
      .waddr_i(offset_waddr_i),
      .wdata_i(offset_wdata_i),
      .re_i   (rewrite_i && s6_valid_q && s6_look_q),
      .raddr_i(s6_index_q),
      .rdata_o(offset_rdata)
  );

  // Pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      s7_valid_q <= 1'b0;
      s8_valid_q <= 1'b0;
      s9_valid_q <= 1'b0;
      s1_look_q <= 1'b0;
      s2_look_q <= 1'b0;
      s3_look_q <= 1'b0;
      s4_look_q <= 1'b0;
      s5_look_q <= 1'b0;
      s6_look_q <= 1'b0;
      s7_look_q <= 1'b0;
      s8_look_q <= 1'b0;
      s1_word_q <= '0;
      s2_word_q <= '0;
      s3_word_q <= '0;
      s4_word_q <= '0;
      s5_word_q <= '0;
      s6_word_q <= '0;
      s7_word_q <= '0;
      s8_word_q <= '0;
      s9_word_q <= '0;
      s2_addr_ok_q <= 1'b0;
      s2_low_ok_q <= '0;
      s2_high_ok_q <= '0;
      s2_right_q <= '0;
      s2_fold_low_q <= '0;
      s2_fold_high_q <= '0;
      s3_set_q <= '0;
      s4_set_q <= '0;
      s5_set_q <= '0;
      s6_set_q <= '0;
      s3_addr_ok_q <= 1'b0;
      s5_line_q <= '0;
      s6_line_q <= '0;
      s6_hit_q <= 1'b0;
      s6_free_q <= 1'b0;
      s6_free_way_q <= '0;
      s6_index_q <= '0;
      s8_low_q <= '0;
    end else begin
      if (front_enable) begin
        s1_valid_q <= take;
        s1_look_q <= take && look_in;
        s1_word_q <= word_i;
        s2_valid_q <= s1_valid_q;
        s2_look_q <= s1_look_q;
        s2_word_q <= s1_word_q;
        s2_addr_ok_q <= s1_addr_ok;
        s2_low_ok_q <= s1_low_ok;
        s2_high_ok_q <= s1_high_ok;
        s2_right_q <= s1_right;
        s2_fold_low_q <= fold_range(s1_key, 0, FoldHalf);
        s2_fold_high_q <= fold_range(s1_key, FoldHalf, FoldParts);
        s3_valid_q <= s2_valid_q;
        s3_look_q <= s2_look_q;
        s3_word_q <= s2_word_q;
        s3_set_q <= s2_fold_low_q ^ s2_fold_high_q;
        s3_addr_ok_q <= s2_addr_ok_q && s2_window_ok;
      end

      // A held word leaves a bubble behind it
      s4_valid_q <= s3_valid_q && !hazard;
      s4_look_q <= s3_read;
      s4_word_q <= s3_word_q;
      s4_set_q <= s3_set_q;

      s5_valid_q <= s4_valid_q;
      s5_look_q <= s4_look_q;
      s5_word_q <= s4_word_q;
      s5_set_q <= s4_set_q;
      s5_line_q <= set_rdata;

      s6_valid_q <= s5_valid_q;
      s6_look_q <= s5_look_q;
      s6_word_q <= s5_word_q;
      s6_set_q <= s5_set_q;
      s6_line_q <= s5_line_q;
      s6_hit_q <= |way_hit;
      s6_free_q <= |way_free;
      s6_free_way_q <= first_free;
      s6_index_q <= hit_index;

      s7_valid_q <= s6_valid_q;
      s7_look_q <= s6_look_q;
      s7_word_q <= s6_word_q;

      s8_valid_q <= s7_valid_q;
      s8_look_q <= s7_look_q;
      s8_word_q <= s7_word_q;
      s8_low_q <= (HalfWidth + 1)'(dst_base_i[HalfWidth-1:0]) + (HalfWidth + 1)'(offset_rdata);

      s9_valid_q <= s8_valid_q;
      s9_word_q <= s8_word_q;
      if (s8_look_q) begin
        s9_word_q <= {
          16'h0,
          dst_base_i[GlobalAddrWidth-1:HalfWidth] + HalfWidth'(s8_low_q[HalfWidth]),
          s8_low_q[HalfWidth-1:0]
        };
      end
    end
  end

  assign out_valid_o = rewrite_i && s9_valid_q;
  assign out_word_o = s9_word_q;
  assign idle_o = !(s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q
                    || s6_valid_q || s7_valid_q || s8_valid_q || s9_valid_q);

  // Epoch, sweep, tail and errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= EpochWidth'(1);
      sweep_q <= 1'b1;
      sweep_set_q <= '0;
      tail_q <= '0;
      space_error_q <= 1'b0;
      addr_error_q <= 1'b0;
      miss_error_q <= 1'b0;
    end else begin
      if (sweep_q) begin
        sweep_set_q <= sweep_set_q + 1'b1;
        if (sweep_set_q == set_t'(Sets - 1)) begin
          sweep_q <= 1'b0;
        end
      end

      // Epoch 0 marks a swept way, so a wrap clears the table first
      if (start_i) begin
        tail_q <= '0;
        space_error_q <= 1'b0;
        addr_error_q <= 1'b0;
        miss_error_q <= 1'b0;
        if (epoch_q == '1) begin
          epoch_q <= EpochWidth'(1);
          sweep_q <= 1'b1;
          sweep_set_q <= '0;
        end else begin
          epoch_q <= epoch_q + 1'b1;
        end
      end else begin
        if (allocate) begin
          tail_q <= tail_q + 1'b1;
        end
        if (!rewrite_i && s6_valid_q && s6_look_q && !s6_hit_q && (!s6_free_q || list_full)) begin
          space_error_q <= 1'b1;
        end
        if (!rewrite_i && s3_valid_q && s3_look_q && !s3_addr_ok_q && !hazard) begin
          addr_error_q <= 1'b1;
        end
        if (rewrite_i && s6_valid_q && s6_look_q && !s6_hit_q) begin
          miss_error_q <= 1'b1;
        end
      end
    end
  end

  // Checks
  `ALN_ASSERT(StartIdle_A, start_i |-> idle_o)
  `ALN_ASSERT(NoReadWriteClash_A, s3_read && set_we |-> set_waddr != s3_set_q)
  `ALN_ASSERT(AllocOneWay_A, allocate |-> $onehot(s6_free_way_q))
  `ALN_ASSERT(TailBound_A, tail_q <= (ObjIdxWidth + 1)'(ObjectEntries))
  `ALN_ASSERT_KNOWN(ReadyKnown_A, word_ready_o)
  `ALN_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `ALN_COVER(SameSetHeld_C, hazard)
  `ALN_COVER(SetFull_C, !rewrite_i && s6_valid_q && s6_look_q && !s6_hit_q && !s6_free_q)

endmodule
