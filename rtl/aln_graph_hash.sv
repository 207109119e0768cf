// In-memory spill of the visited table
//
// Keys whose on-chip set is full are looked up in an open-addressed hash table in the scratch
// region, with linear probing. A key is folded and masked in two stages, then takes one of eight
// probe entries, each with one slot read in flight. We hold a key while an entry holds the same key,
// so a second lookup of a key sees the first one's insert, and we hold a probe of a slot while
// another entry has that slot read or an insert pending there. The table is cleared by the first
// spilled key of a traversal.
module aln_graph_hash
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Traversal control
    input  logic              start_i,
    input  logic              pass_i,
    input  logic              rewrite_i,
    input  logic              abort_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_graph_layout_t layout_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              used_o,
    output logic              idle_o,
    output logic              mem_error_o,
    output logic              space_error_o,
    output logic              miss_error_o,

    // Lookups from the visited table
    input logic                             req_valid_i,
    input aln_graph_key_t                   req_key_i,
    input logic           [RobIdxWidth-1:0] req_rob_i,

    // Results, one a cycle
    output logic                                done_valid_o,
    output logic              [RobIdxWidth-1:0] done_rob_o,
    output logic                                done_new_o,
    output aln_graph_loc_t                      done_slot_o,
    output aln_graph_offset_t                   done_offset_o,

    // Output offsets of spilled objects
    input  logic              update_valid_i,
    input  aln_graph_key_t    update_key_i,
    input  aln_graph_loc_t    update_slot_i,
    input  aln_graph_offset_t update_offset_i,
    output logic              update_ready_o,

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

  localparam int unsigned BeatShift = $clog2(DataBytes);
  localparam int unsigned WordsPerBeat = DataBytes / 8;
  localparam int unsigned LaneWidth = (WordsPerBeat > 1) ? $clog2(WordsPerBeat) : 1;
  localparam int unsigned BurstBeats = MaxBurstBytes / DataBytes;
  localparam int unsigned BurstBeatWidth = $clog2(BurstBeats + 1);
  localparam int unsigned CountWidth = 6;
  localparam int unsigned ClearWidth = HashMaxBits;

  typedef enum logic [2:0] {
    P_FREE   = 3'd0,
    P_ISSUE  = 3'd1,
    P_WAIT   = 3'd2,
    P_INSERT = 3'd3,
    P_DONE   = 3'd4
  } probe_state_e;

  typedef struct packed {
    probe_state_e           state;
    aln_graph_key_t         key;
    logic [RobIdxWidth-1:0] rob;
    aln_graph_loc_t         slot;
    aln_maddr_t             addr;
    logic [HashMaxBits:0]   probes;
    logic                   fresh;
    logic                   found;
    aln_graph_offset_t      offset;
  } probe_t;

  probe_t [Probes-1:0] probe_q;
  logic used_q, cleared_q, clearing_q;
  logic [ClearWidth-1:0] clear_left_q;
  aln_maddr_t clear_addr_q;
  logic mem_error_q, space_error_q, miss_error_q;
  logic failed;
  aln_graph_loc_t slot_mask;

  assign slot_mask = aln_graph_loc_t'((1 << layout_i.hash_bits) - 1);
  assign failed = abort_i || mem_error_q || space_error_q || miss_error_q;
  assign used_o = used_q;
  assign mem_error_o = mem_error_q;
  assign space_error_o = space_error_q;
  assign miss_error_o = miss_error_q;

  // Request queue, as deep as the reorder buffer so it never fills
  typedef struct packed {
    aln_graph_key_t         key;
    logic [RobIdxWidth-1:0] rob;
  } request_t;

  request_t queue_in, queue_head;
  logic queue_empty, queue_pop;

  assign queue_in = '{key: req_key_i, rob: req_rob_i};

  /* verilator lint_off PINCONNECTEMPTY */
  aln_fifo #(
      .Width($bits(request_t)),
      .Depth(RobDepth)
  ) u_requests (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (req_valid_i),
      .data_i (queue_in),
      .full_o (),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Hash stage 1: fold the key to 20 bits
  logic a_valid_q;
  request_t a_q;
  logic [LocWidth-1:0] a_fold_q;

  // Hash stage 2: mask to the table and form the slot address
  logic b_valid_q, b_fresh_q, b_match_q;
  request_t b_q;
  aln_graph_loc_t b_slot_q;
  aln_maddr_t b_addr_q;
  logic b_load, b_alloc, a_load;
  logic [Probes-1:0] free, key_match;
  logic [ProbeIdxWidth-1:0] free_index;

  always_comb begin
    free_index = '0;
    for (int p = Probes - 1; p >= 0; p--) begin
      free[p] = (probe_q[p].state == P_FREE);
      key_match[p] = !free[p] && (probe_q[p].key == b_q.key);
      if (free[p]) begin
        free_index = ProbeIdxWidth'(p);
      end
    end
  end

  assign b_alloc = b_valid_q && b_fresh_q && !b_match_q && (free != '0) && cleared_q && !failed;
  assign b_load = a_valid_q && (!b_valid_q || b_alloc);
  assign a_load = !queue_empty && (!a_valid_q || b_load) && !failed;
  assign queue_pop = a_load || (failed && !queue_empty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_q <= '0;
      a_fold_q <= '0;
      b_valid_q <= 1'b0;
      b_fresh_q <= 1'b0;
      b_match_q <= 1'b0;
      b_q <= '0;
      b_slot_q <= '0;
      b_addr_q <= '0;
    end else if (failed || pass_i) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_fresh_q <= 1'b0;
    end else begin
      if (a_load) begin
        a_valid_q <= 1'b1;
        a_q <= queue_head;
        a_fold_q <= queue_head.key[LocWidth-1:0] ^ LocWidth'(queue_head.key[KeyWidth-1:LocWidth]);
      end else if (b_load) begin
        a_valid_q <= 1'b0;
      end

      // A new key is compared against the entries for one cycle before it may take one
      b_match_q <= |key_match;
      if (b_load) begin
        b_valid_q <= 1'b1;
        b_fresh_q <= 1'b0;
        b_q <= a_q;
        b_slot_q <= a_fold_q & slot_mask;
        b_addr_q <= layout_i.hash_base + aln_maddr_t'({a_fold_q & slot_mask, 3'b000});
      end else begin
        b_fresh_q <= b_valid_q;
        if (b_alloc) begin
          b_valid_q <= 1'b0;
        end
      end
    end
  end

  // A slot read or insert in flight holds other probes of that slot
  logic [Probes-1:0] blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
    end else begin
      for (int p = 0; p < Probes; p++) begin
        blocked_q[p] <= 1'b0;
        for (int q = 0; q < Probes; q++) begin
          if (q != p && (probe_q[q].state == P_WAIT || probe_q[q].state == P_INSERT)
              && probe_q[q].slot == probe_q[p].slot) begin
            blocked_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  // Entries that want the memory
  logic [Probes-1:0] want, want_grant, done_want, done_grant;
  logic out_valid_q, out_load;
  logic [BurstBeatWidth-1:0] beats_left_q;

  always_comb begin
    for (int p = 0; p < Probes; p++) begin
      want[p] = !failed && ((probe_q[p].state == P_INSERT)
                            || (probe_q[p].state == P_ISSUE && probe_q[p].fresh && !blocked_q[p]));
      done_want[p] = (probe_q[p].state == P_DONE);
    end
  end

  aln_rr_arb #(
      .Width(Probes)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want),
      .grant_o  (want_grant),
      .advance_i(out_load)
  );

  aln_rr_arb #(
      .Width(Probes)
  ) u_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (done_want),
      .grant_o  (done_grant),
      .advance_i(1'b1)
  );

  // Offset updates, address formed in a register stage
  logic upd_valid_q;
  aln_maddr_t upd_addr_q;
  aln_graph_slot_t upd_word_q;
  logic upd_load, upd_take;

  assign upd_take = !clearing_q && upd_valid_q && !out_valid_q && (beats_left_q == '0);
  assign upd_load = update_valid_i && (!upd_valid_q || upd_take);
  assign update_ready_o = !upd_valid_q || upd_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      upd_addr_q  <= '0;
      upd_word_q  <= '0;
    end else if (upd_load) begin
      upd_valid_q <= 1'b1;
      upd_addr_q  <= layout_i.hash_base + aln_maddr_t'({update_slot_i, 3'b000});
      upd_word_q  <= '{valid: 1'b1, offset: update_offset_i, key: update_key_i, default: '0};
    end else if (upd_take) begin
      upd_valid_q <= 1'b0;
    end
  end

  // Request register: clear bursts first, then offset updates, then probe entries
  aln_mem_req_t out_req_q;
  aln_graph_slot_t out_word_q;
  logic out_zero_q;
  logic [ProbeIdxWidth-1:0] want_index;

  aln_onehot_index #(
      .Width(Probes)
  ) u_want_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(want_grant),
      .index_o (want_index)
  );

  assign out_load = !out_valid_q && (beats_left_q == '0) && !clearing_q && !upd_valid_q
                    && (want != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_req_q <= '0;
      out_word_q <= '0;
      out_zero_q <= 1'b0;
      beats_left_q <= '0;
    end else begin
      if (out_valid_q && mem_req_ready_i) begin
        out_valid_q <= 1'b0;
        if (out_req_q.write) begin
          beats_left_q <= out_zero_q ? BurstBeatWidth'(BurstBeats) : BurstBeatWidth'(1);
        end
      end else if (mem_wdata_valid_o && mem_wdata_ready_i) begin
        beats_left_q <= beats_left_q - 1'b1;
      end

      if (!out_valid_q && beats_left_q == '0) begin
        if (clearing_q && !abort_i) begin
          out_valid_q <= 1'b1;
          out_req_q <= '{
              write: 1'b1,
              addr: clear_addr_q,
              bytes: MemLenWidth'(MaxBurstBytes),
              tag: TagHashWrite
          };
          out_zero_q <= 1'b1;
        end else if (upd_valid_q) begin
          out_valid_q <= 1'b1;
          out_req_q <= '{
              write: 1'b1,
              addr: upd_addr_q,
              bytes: MemLenWidth'(8),
              tag: TagHashWrite
          };
          out_word_q <= upd_word_q;
          out_zero_q <= 1'b0;
        end else if (out_load) begin
          out_valid_q <= 1'b1;
          out_zero_q  <= 1'b0;
          if (probe_q[want_index].state == P_INSERT) begin
            out_req_q <= '{
                write: 1'b1,
                addr: probe_q[want_index].addr,
                bytes: MemLenWidth'(8),
                tag: TagHashWrite
            };
            out_word_q <= '{valid: 1'b1, key: probe_q[want_index].key, default: '0};
          end else begin
            out_req_q <= '{
                write: 1'b0,
                addr: probe_q[want_index].addr,
                bytes: MemLenWidth'(8),
                tag: TagProbe | MemTagWidth'(want_index)
            };
          end
        end
      end
    end
  end

  assign mem_req_valid_o = out_valid_q;
  assign mem_req_o = out_req_q;
  assign mem_wdata_valid_o = (beats_left_q != '0);

  always_comb begin
    mem_wdata_o = '{data: '0, strb: '0, last: beats_left_q == BurstBeatWidth'(1)};
    if (out_zero_q) begin
      mem_wdata_o.strb = '1;
    end else begin
      for (int l = 0; l < WordsPerBeat; l++) begin
        if (LaneWidth'(l) == LaneWidth'(out_req_q.addr[BeatShift-1:3]) || WordsPerBeat == 1) begin
          mem_wdata_o.data[l*64+:64] = out_word_q;
          mem_wdata_o.strb[l*8+:8]   = 8'hff;
        end
      end
    end
  end

  // Probe responses, acted on a cycle later
  logic rsp_valid_q, rsp_error_q;
  logic [ProbeIdxWidth-1:0] rsp_index_q;
  /* verilator lint_off UNUSEDSIGNAL */
  aln_graph_slot_t rsp_word_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsp_probe;

  assign rsp_probe = mem_rsp_valid_i && !mem_rsp_i.write
                     && (mem_rsp_i.tag & ~MemTagWidth'(Probes - 1)) == TagProbe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_index_q <= '0;
      rsp_word_q  <= '0;
    end else begin
      rsp_valid_q <= rsp_probe;
      if (rsp_probe) begin
        rsp_index_q <= ProbeIdxWidth'(mem_rsp_i.tag);
        rsp_error_q <= mem_rsp_i.error;
        rsp_word_q <= mem_rsp_i.data[{
          probe_q[ProbeIdxWidth'(mem_rsp_i.tag)].addr[BeatShift-1:3], 6'b0
        }+:64];
      end
    end
  end

  // Probe entries
  logic rsp_hit, rsp_empty, rsp_last_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  probe_t rsp_probe_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_probe_q = probe_q[rsp_index_q];
  assign rsp_hit = rsp_word_q.valid && (rsp_word_q.key == rsp_probe_q.key);
  assign rsp_empty = !rsp_word_q.valid;
  assign rsp_last_slot = (rsp_probe_q.probes + 1'b1) == ((HashMaxBits + 1)'(1) << layout_i.hash_bits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q <= '0;
      mem_error_q <= 1'b0;
      space_error_q <= 1'b0;
      miss_error_q <= 1'b0;
      used_q <= 1'b0;
      cleared_q <= 1'b0;
      clearing_q <= 1'b0;
      clear_left_q <= '0;
      clear_addr_q <= '0;
    end else if (pass_i) begin
      mem_error_q   <= 1'b0;
      space_error_q <= 1'b0;
      miss_error_q  <= 1'b0;
      if (start_i) begin
        used_q <= 1'b0;
        cleared_q <= 1'b0;
      end
    end else begin
      for (int p = 0; p < Probes; p++) begin
        probe_q[p].fresh <= 1'b1;
        if (probe_q[p].state == P_DONE && done_grant[p]) begin
          probe_q[p].state <= P_FREE;
        end
        if (failed && probe_q[p].state != P_WAIT) begin
          probe_q[p].state <= P_FREE;
        end
      end

      // The first spilled key of a traversal clears the table
      if (b_valid_q && !cleared_q && !clearing_q && !failed) begin
        used_q <= 1'b1;
        if (!layout_i.spill_ok) begin
          space_error_q <= 1'b1;
        end else begin
          clearing_q   <= 1'b1;
          clear_addr_q <= layout_i.hash_base;
          clear_left_q <= ClearWidth'(1 << (layout_i.hash_bits - 5));
        end
      end
      if (clearing_q && !out_valid_q && beats_left_q == '0) begin
        if (abort_i) begin
          clearing_q <= 1'b0;
        end else begin
          clear_addr_q <= clear_addr_q + aln_maddr_t'(MaxBurstBytes);
          clear_left_q <= clear_left_q - 1'b1;
          if (clear_left_q == ClearWidth'(1)) begin
            clearing_q <= 1'b0;
            cleared_q  <= 1'b1;
          end
        end
      end

      if (b_alloc) begin
        probe_q[free_index] <= '{
            state: P_ISSUE,
            key: b_q.key,
            rob: b_q.rob,
            slot: b_slot_q,
            addr: b_addr_q,
            probes: '0,
            fresh: 1'b0,
            found: 1'b0,
            offset: '0
        };
      end

      if (out_load) begin
        if (probe_q[want_index].state == P_INSERT) begin
          probe_q[want_index].state <= P_DONE;
        end else begin
          probe_q[want_index].state <= P_WAIT;
        end
      end

      if (rsp_valid_q) begin
        if (rsp_error_q) begin
          mem_error_q <= 1'b1;
          probe_q[rsp_index_q].state <= P_FREE;
        end else if (failed) begin
          probe_q[rsp_index_q].state <= P_FREE;
        end else if (rsp_hit) begin
          probe_q[rsp_index_q].state  <= P_DONE;
          probe_q[rsp_index_q].found  <= 1'b1;
          probe_q[rsp_index_q].offset <= rsp_word_q.offset;
        end else if (rsp_empty) begin
          if (rewrite_i) begin
            miss_error_q <= 1'b1;
            probe_q[rsp_index_q].state <= P_FREE;
          end else begin
            probe_q[rsp_index_q].state <= P_INSERT;
          end
        end else if (rsp_last_slot) begin
          space_error_q <= 1'b1;
          probe_q[rsp_index_q].state <= P_FREE;
        end else begin
          probe_q[rsp_index_q].state <= P_ISSUE;
          probe_q[rsp_index_q].fresh <= 1'b0;
          probe_q[rsp_index_q].probes <= rsp_probe_q.probes + 1'b1;
          probe_q[rsp_index_q].slot <= (rsp_probe_q.slot + 1'b1) & slot_mask;
          probe_q[rsp_index_q].addr <= (rsp_probe_q.slot == slot_mask) ? layout_i.hash_base
                                                                       : rsp_probe_q.addr + 36'd8;
        end
      end
    end
  end

  // Results to the reorder buffer
  logic [ProbeIdxWidth-1:0] done_index;

  aln_onehot_index #(
      .Width(Probes)
  ) u_done_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(done_grant),
      .index_o (done_index)
  );

  assign done_valid_o = (done_want != '0) && !failed;
  assign done_rob_o = probe_q[done_index].rob;
  assign done_new_o = !probe_q[done_index].found;
  assign done_slot_o = probe_q[done_index].slot;
  assign done_offset_o = probe_q[done_index].offset;

  // Outstanding accesses
  logic [CountWidth-1:0] reads_out_q, writes_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out_q  <= '0;
      writes_out_q <= '0;
    end else begin
      reads_out_q <= reads_out_q + CountWidth'(out_valid_q && mem_req_ready_i && !out_req_q.write)
                     - CountWidth'(rsp_probe);
      writes_out_q <= writes_out_q + CountWidth'(out_valid_q && mem_req_ready_i && out_req_q.write)
                      - CountWidth'(mem_rsp_valid_i && mem_rsp_i.write
                                    && mem_rsp_i.tag == TagHashWrite);
    end
  end

  logic probes_free;

  always_comb begin
    probes_free = 1'b1;
    for (int p = 0; p < Probes; p++) begin
      if (probe_q[p].state != P_FREE) begin
        probes_free = 1'b0;
      end
    end
  end

  assign idle_o = probes_free && queue_empty && !a_valid_q && !b_valid_q && !out_valid_q
                  && (beats_left_q == '0) && !upd_valid_q && !clearing_q && (reads_out_q == '0)
                  && (writes_out_q == '0) && !rsp_valid_q;

  // Checks
  logic same_key, same_slot;

  always_comb begin
    same_key  = 1'b0;
    same_slot = 1'b0;
    for (int p = 0; p < Probes; p++) begin
      for (int q = p + 1; q < Probes; q++) begin
        if (probe_q[p].state != P_FREE && probe_q[q].state != P_FREE
            && probe_q[p].key == probe_q[q].key) begin
          same_key = 1'b1;
        end
        if ((probe_q[p].state == P_WAIT || probe_q[p].state == P_INSERT)
            && (probe_q[q].state == P_WAIT || probe_q[q].state == P_INSERT)
            && probe_q[p].slot == probe_q[q].slot) begin
          same_slot = 1'b1;
        end
      end
    end
  end

  `ALN_ASSERT(OneEntryPerKey_A, !same_key)
  `ALN_ASSERT(OneClaimPerSlot_A, !same_slot)
  `ALN_ASSERT(QueueRoom_A, req_valid_i |-> !u_requests.full_o)
  `ALN_ASSERT(OneProbePerKey_A, b_alloc |-> !(|key_match))
  `ALN_ASSERT(ProbeResponseExpected_A,
              rsp_probe |-> probe_q[ProbeIdxWidth'(mem_rsp_i.tag)].state == P_WAIT)
  `ALN_ASSERT_STABLE(ReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_ASSERT_KNOWN(DoneValidKnown_A, done_valid_o)
  `ALN_COVER(KeyHeld_C, b_valid_q && b_fresh_q && b_match_q)
  `ALN_COVER(SlotHeld_C, |(blocked_q & want))
  `ALN_COVER(Collision_C, rsp_valid_q && !rsp_hit && !rsp_empty)
  `ALN_COVER(Wrap_C, rsp_valid_q && !rsp_hit && !rsp_empty && rsp_probe_q.slot == slot_mask)

endmodule
