// Visited table of the graph walk
//
// In the discovery pass every pointer word is checked against the tile and the domain's windows,
// hashed to a set of the 4-way visited table and looked up. A miss allocates a way at once. A miss
// in a full set goes to the in-memory hash, and a reorder buffer keeps the words in walk order while
// its probes are out, so new objects join the object list in discovery order. In the rewrite pass
// the same lookup finds the object's output offset, and the pointer leaves as the destination buffer
// address plus that offset.
module aln_graph_visit
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input aln_tile_t                          tile_id_i,
    input aln_window_t [WindowsPerDomain-1:0] windows_i,

    // Traversal control
    input  logic              start_i,
    input  logic              pass_i,
    output logic              ready_o,
    input  logic              rewrite_i,
    input  logic              abort_i,
    input  aln_graph_layout_t layout_i,
    input  aln_gaddr_t        dst_base_i,
    output logic              idle_o,
    output logic              space_error_o,
    output logic              addr_error_o,
    output logic              miss_error_o,
    output logic              mem_error_o,

    // Object words in walk order
    input  logic        word_valid_i,
    input  logic [63:0] word_i,
    input  logic        word_ptr_i,
    input  logic        word_root_i,
    output logic        word_ready_o,

    // Rewritten words in the same order
    output logic        out_valid_o,
    output logic [63:0] out_word_o,

    // New objects in discovery order
    output logic              rec_valid_o,
    output aln_graph_record_t rec_o,
    input  logic              rec_ready_i,

    // Output offset of each object, written as the walk places it
    input  logic              offset_we_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_graph_record_t offset_record_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  aln_graph_offset_t offset_wdata_i,
    output logic              offset_ready_o,

    // Memory source of the hash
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

  localparam int unsigned Ways = VisitedWays;
  localparam int unsigned Sets = VisitedSets;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned EntryIdxWidth = SetWidth + WayWidth;
  localparam int unsigned EpochWidth = 4;
  localparam int unsigned HalfWidth = GlobalAddrWidth / 2;
  localparam int unsigned RobRoom = 4;

  typedef logic [SetWidth-1:0] set_t;
  typedef aln_graph_key_t key_t;

  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    key_t                  key;
  } way_t;

  typedef way_t [Ways-1:0] set_line_t;

  typedef struct packed {
    logic [63:0]       word;
    logic              look;
    logic              done;
    logic              is_new;
    logic              in_hash;
    aln_graph_loc_t    loc;
    aln_graph_offset_t offset;
  } rob_t;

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
  logic addr_error_q, miss_error_q;
  logic hash_space_error, hash_miss_error, hash_mem_error, hash_used, hash_idle;
  logic failed;

  assign ready_o = !sweep_q;
  assign addr_error_o = addr_error_q;
  assign space_error_o = hash_space_error;
  assign miss_error_o = miss_error_q || hash_miss_error;
  assign mem_error_o = hash_mem_error;
  assign failed = abort_i;

  // Pipeline registers
  logic advance, rob_room;
  logic s1_valid_q, s2_valid_q, s3_valid_q, s4_valid_q, s5_valid_q, s6_valid_q;
  logic s1_look_q, s2_look_q, s3_look_q, s4_look_q, s5_look_q, s6_look_q;
  logic [63:0] s1_word_q, s2_word_q, s3_word_q, s4_word_q, s5_word_q, s6_word_q;
  logic s2_addr_ok_q;
  logic [WindowsPerDomain-1:0] s2_low_ok_q, s2_high_ok_q, s2_right_q;
  set_t s2_fold_low_q, s2_fold_high_q;
  set_t s3_set_q, s4_set_q, s5_set_q, s6_set_q;
  logic s3_addr_ok_q;
  set_line_t s5_line_q, s6_line_q;
  logic s6_hit_q, s6_free_q;
  logic [Ways-1:0] s6_free_way_q;
  logic [WayWidth-1:0] s6_hit_index_q, s6_free_index_q;

  // Stage 1: register the word
  logic take, look_in;

  assign word_ready_o = advance && !sweep_q;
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

  // Stage 3 issue, held while an older lookup of the same set is in flight or the reorder buffer
  // could not take every word behind it
  logic hazard, s3_read;
  logic [RobIdxWidth:0] rob_count_q;

  assign hazard = !rewrite_i && s3_valid_q && s3_look_q
                  && ((s4_valid_q && s4_look_q && s4_set_q == s3_set_q)
                      || (s5_valid_q && s5_look_q && s5_set_q == s3_set_q)
                      || (s6_valid_q && s6_look_q && s6_set_q == s3_set_q));
  assign rob_room = (rob_count_q <= (RobIdxWidth + 1)'(RobDepth - RobRoom));
  assign advance = !hazard && rob_room;
  assign s3_read = s3_valid_q && s3_look_q && s3_addr_ok_q && advance;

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
  logic [WayWidth-1:0] hit_index, free_index;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_free[w] = (s5_line_q[w].epoch != epoch_q);
      way_hit[w]  = !way_free[w] && (s5_line_q[w].key == s5_word_q[MemAddrWidth-1:3]);
    end
    first_free = way_free & ~(way_free - 1'b1);
  end

  // A key is in at most one way of its set
  aln_onehot_index #(
      .Width(Ways)
  ) u_hit_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(way_hit),
      .index_o (hit_index)
  );

  aln_onehot_index #(
      .Width(Ways)
  ) u_free_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(first_free),
      .index_o (free_index)
  );

  // Stage 6: allocate on a miss, or pass a miss in a full set to the hash
  logic allocate, to_hash, s6_miss;

  assign s6_miss  = s6_valid_q && s6_look_q && !s6_hit_q;
  assign allocate = !rewrite_i && s6_miss && s6_free_q;
  assign to_hash  = s6_miss && (rewrite_i ? hash_used : !s6_free_q) && !failed;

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
          set_wdata[w] = '{epoch: epoch_q, key: s6_word_q[MemAddrWidth-1:3]};
        end
      end
    end
  end

  // Pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      s1_look_q <= 1'b0;
      s2_look_q <= 1'b0;
      s3_look_q <= 1'b0;
      s4_look_q <= 1'b0;
      s5_look_q <= 1'b0;
      s6_look_q <= 1'b0;
      s1_word_q <= '0;
      s2_word_q <= '0;
      s3_word_q <= '0;
      s4_word_q <= '0;
      s5_word_q <= '0;
      s6_word_q <= '0;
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
      s6_hit_index_q <= '0;
      s6_free_index_q <= '0;
    end else begin
      if (advance) begin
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
      s4_valid_q <= s3_valid_q && advance;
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
      s6_hit_index_q <= hit_index;
      s6_free_index_q <= free_index;
    end
  end

  // In-memory hash
  logic [RobIdxWidth-1:0] rob_head_q, rob_tail_q;
  logic hash_done_valid, hash_done_new;
  logic [RobIdxWidth-1:0] hash_done_rob;
  aln_graph_loc_t hash_done_slot;
  aln_graph_offset_t hash_done_offset;
  logic update_valid, update_ready;

  assign update_valid   = offset_we_i && offset_record_i.in_hash;
  assign offset_ready_o = !offset_record_i.in_hash || update_ready;

  aln_graph_hash u_hash (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .pass_i           (pass_i),
      .rewrite_i        (rewrite_i),
      .abort_i          (abort_i),
      .layout_i         (layout_i),
      .used_o           (hash_used),
      .idle_o           (hash_idle),
      .mem_error_o      (hash_mem_error),
      .space_error_o    (hash_space_error),
      .miss_error_o     (hash_miss_error),
      .req_valid_i      (to_hash),
      .req_key_i        (s6_word_q[MemAddrWidth-1:3]),
      .req_rob_i        (rob_tail_q),
      .done_valid_o     (hash_done_valid),
      .done_rob_o       (hash_done_rob),
      .done_new_o       (hash_done_new),
      .done_slot_o      (hash_done_slot),
      .done_offset_o    (hash_done_offset),
      .update_valid_i   (update_valid),
      .update_key_i     (offset_record_i.key),
      .update_slot_i    (offset_record_i.loc),
      .update_offset_i  (offset_wdata_i),
      .update_ready_o   (update_ready),
      .mem_req_valid_o  (mem_req_valid_o),
      .mem_req_o        (mem_req_o),
      .mem_req_ready_i  (mem_req_ready_i),
      .mem_wdata_valid_o(mem_wdata_valid_o),
      .mem_wdata_o      (mem_wdata_o),
      .mem_wdata_ready_i(mem_wdata_ready_i),
      .mem_rsp_valid_i  (mem_rsp_valid_i),
      .mem_rsp_i        (mem_rsp_i)
  );

  // Reorder buffer, filled from stage 6 and completed by the hash
  rob_t [RobDepth-1:0] rob_q;
  rob_t rob_in, rob_head;
  logic rob_push, retire;

  assign rob_push = s6_valid_q;
  assign rob_head = rob_q[rob_head_q];
  assign retire = (rob_count_q != '0) && rob_head.done && !failed
                  && (rewrite_i || !rob_head.is_new || rec_ready_i);

  always_comb begin
    rob_in = '{
        word: s6_word_q,
        look: s6_look_q,
        done: !to_hash,
        is_new: allocate,
        in_hash: 1'b0,
        loc: aln_graph_loc_t'({s6_set_q, allocate ? s6_free_index_q : s6_hit_index_q}),
        offset: '0
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_q <= '0;
      rob_head_q <= '0;
      rob_tail_q <= '0;
      rob_count_q <= '0;
    end else if (failed || pass_i) begin
      rob_head_q  <= '0;
      rob_tail_q  <= '0;
      rob_count_q <= '0;
    end else begin
      if (rob_push) begin
        rob_q[rob_tail_q] <= rob_in;
        rob_tail_q <= rob_tail_q + 1'b1;
      end
      if (hash_done_valid) begin
        rob_q[hash_done_rob].done <= 1'b1;
        rob_q[hash_done_rob].is_new <= hash_done_new && !rewrite_i;
        rob_q[hash_done_rob].in_hash <= 1'b1;
        rob_q[hash_done_rob].loc <= hash_done_slot;
        rob_q[hash_done_rob].offset <= hash_done_offset;
      end
      if (retire) begin
        rob_head_q <= rob_head_q + 1'b1;
      end
      rob_count_q <= rob_count_q + (RobIdxWidth + 1)'(rob_push) - (RobIdxWidth + 1)'(retire);
    end
  end

  assign rec_valid_o = retire && !rewrite_i && rob_head.is_new;
  assign rec_o = '{
          key: rob_head.word[MemAddrWidth-1:3],
          in_hash: rob_head.in_hash,
          loc: rob_head.loc,
          default: '0
      };

  // Output offsets of on-chip objects, by visited entry
  logic offset_re;
  aln_graph_offset_t offset_rdata;

  assign offset_re = retire && rewrite_i && rob_head.look && !rob_head.in_hash;

  aln_ram_1r1w #(
      .Width(OffsetWidth),
      .Depth(VisitedEntries)
  ) u_offset (
      .clk_i  (clk_i),
      .we_i   (offset_we_i && !offset_record_i.in_hash),
      .waddr_i(offset_record_i.loc[EntryIdxWidth-1:0]),
      .wdata_i(offset_wdata_i),
      .re_i   (offset_re),
      .raddr_i(rob_head.loc[EntryIdxWidth-1:0]),
      .rdata_o(offset_rdata)
  );

  // Rewrite: offset, then the low and high halves of the address
  logic r1_valid_q, r2_valid_q, r3_valid_q;
  logic r1_look_q, r2_look_q, r1_in_hash_q;
  logic [63:0] r1_word_q, r2_word_q, r3_word_q;
  aln_graph_offset_t r1_offset_q;
  logic [HalfWidth:0] r2_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
      r1_look_q <= 1'b0;
      r2_look_q <= 1'b0;
      r1_in_hash_q <= 1'b0;
      r1_word_q <= '0;
      r2_word_q <= '0;
      r3_word_q <= '0;
      r1_offset_q <= '0;
      r2_low_q <= '0;
    end else begin
      r1_valid_q <= retire && rewrite_i;
      r1_look_q <= rob_head.look;
      r1_in_hash_q <= rob_head.in_hash;
      r1_word_q <= rob_head.word;
      r1_offset_q <= rob_head.offset;

      r2_valid_q <= r1_valid_q && !failed;
      r2_look_q <= r1_look_q;
      r2_word_q <= r1_word_q;
      r2_low_q <= (HalfWidth + 1)'(dst_base_i[HalfWidth-1:0])
                  + (HalfWidth + 1)'(r1_in_hash_q ? r1_offset_q : offset_rdata);

      r3_valid_q <= r2_valid_q && !failed;
      r3_word_q <= r2_word_q;
      if (r2_look_q) begin
        r3_word_q <= {
          16'h0,
          dst_base_i[GlobalAddrWidth-1:HalfWidth] + HalfWidth'(r2_low_q[HalfWidth]),
          r2_low_q[HalfWidth-1:0]
        };
      end
    end
  end

  assign out_valid_o = rewrite_i && r3_valid_q;
  assign out_word_o = r3_word_q;
  assign idle_o = !(s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q
                    || s6_valid_q || r1_valid_q || r2_valid_q || r3_valid_q)
                  && (rob_count_q == '0) && hash_idle;

  // Epoch, sweep and errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= EpochWidth'(1);
      sweep_q <= 1'b1;
      sweep_set_q <= '0;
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
        if (epoch_q == '1) begin
          epoch_q <= EpochWidth'(1);
          sweep_q <= 1'b1;
          sweep_set_q <= '0;
        end else begin
          epoch_q <= epoch_q + 1'b1;
        end
      end
      if (pass_i) begin
        addr_error_q <= 1'b0;
        miss_error_q <= 1'b0;
      end else begin
        if (!rewrite_i && s3_valid_q && s3_look_q && !s3_addr_ok_q && advance) begin
          addr_error_q <= 1'b1;
        end
        if (rewrite_i && s6_miss && !hash_used) begin
          miss_error_q <= 1'b1;
        end
      end
    end
  end

  // Checks
  `ALN_ASSERT(StartIdle_A, pass_i |-> idle_o)
  `ALN_ASSERT(NoReadWriteClash_A, s3_read && set_we |-> set_waddr != s3_set_q)
  `ALN_ASSERT(AllocOneWay_A, allocate |-> $onehot(s6_free_way_q))
  `ALN_ASSERT(RobBound_A, rob_count_q <= (RobIdxWidth + 1)'(RobDepth))
  `ALN_ASSERT(RobPushRoom_A, rob_push |-> rob_count_q != (RobIdxWidth + 1)'(RobDepth) || retire)
  `ALN_ASSERT(HashDoneWaiting_A, hash_done_valid |-> !rob_q[hash_done_rob].done)
  `ALN_ASSERT_KNOWN(ReadyKnown_A, word_ready_o)
  `ALN_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `ALN_COVER(SameSetHeld_C, hazard)
  `ALN_COVER(SetFull_C, !rewrite_i && s6_miss && !s6_free_q)
  `ALN_COVER(RobFull_C, !rob_room)

endmodule
