// Ordering table: the holds that keep an entry from dispatch
//
// An entry is held while the descriptor cache waits on its set (every way pinned), a
// DESC_INVALIDATE or DESC_FLUSH is held until the tracker has no unanswered write of its handle,
// and graph commands are blocked while the graph unit has no free slot. The tracker is probed
// for one invalidate or flush a cycle, chosen round-robin.
module aln_order_hold
  import aln_pkg::*;
#(
    parameter int unsigned Entries = OtEntries
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic        [  MissRegs-1:0]                 hold_valid_i,
    input  logic        [  MissRegs-1:0][DcSetWidth-1:0] hold_set_i,
    input  aln_opcode_e [   Entries-1:0]                 opcode_i,
    input  aln_gaddr_t  [   Entries-1:0]                 handle_i,
    input  logic        [   Entries-1:0][DcSetWidth-1:0] set_i,
    input  logic        [   Entries-1:0]                 free_i,
    input  logic        [   Entries-1:0]                 chain_i,
    input  logic        [   Entries-1:0]                 exec_i,
    input  logic        [   Entries-1:0]                 flight_i,
    input  logic        [   Entries-1:0]                 parked_i,
    input  logic        [   Entries-1:0]                 complete_i,
    input  logic        [   Entries-1:0][   Entries-1:0] same_i,
    input  logic        [   Entries-1:0][   Entries-1:0] older_col_i,
    input  logic                                         alloc_i,
    input  aln_ot_idx_t                                  alloc_idx_i,
    input  logic        [DcSetWidth-1:0]                 alloc_set_i,
    input  aln_opcode_e                                  alloc_opcode_i,
    input  logic                                         pick_i,
    input  aln_ot_idx_t                                  pick_idx_i,
    output logic        [   Entries-1:0]                 cache_held_o,
    output logic                                         alloc_held_o,
    output logic        [   Entries-1:0]                 track_hold_o,
    output aln_gaddr_t                                   probe_handle_o,
    input  logic                                         probe_hit_i,
    output logic        [   Entries-1:0]                 graph_entry_o,
    output logic        [   Entries-1:0]                 graph_block_o
);

  `include "aln_assert.svh"

  typedef logic [Entries-1:0] vec_t;

  // Hold while the cache waits for a pinned set
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      cache_held_o[i] = 1'b0;
      for (int m = 0; m < MissRegs; m++) begin
        cache_held_o[i] |= hold_valid_i[m] && (hold_set_i[m] == set_i[i]);
      end
      cache_held_o[i] &= (unit_of(opcode_i[i]) != UNIT_DESC);
    end
  end

  // A held entry does not keep its handle busy for the idle check. The cache holds a set only
  // when all its ways are pinned, and a held entry that kept its line pinned would wait for
  // itself, so the line unpins once the last running entry of its handle leaves.
  always_comb begin
    alloc_held_o = 1'b0;
    for (int m = 0; m < MissRegs; m++) begin
      alloc_held_o |= hold_valid_i[m] && (hold_set_i[m] == alloc_set_i);
    end
    alloc_held_o &= (unit_of(alloc_opcode_i) != UNIT_DESC);
  end

  // DESC_INVALIDATE and DESC_FLUSH wait until the tracker holds no unanswered write of their
  // handle. We probe one of them per cycle once no older entry of its handle can still run, because
  // from then on no new write of the handle can reach the tracker before it does. Parked entries
  // do not count, since the invalidate cancels them, but a woken one takes the release back.
  vec_t candidate, grant, clear_q, head, runs;
  logic probe_q;
  aln_ot_idx_t probe_idx_q, grant_idx;
  aln_gaddr_t probe_handle_q;

  assign runs = ~free_i & ~parked_i & ~complete_i;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic desc_maint;
      desc_maint = opcode_i[i] inside {OP_DESC_INVALIDATE, OP_DESC_FLUSH};
      head[i] = (same_i[i] & older_col_i[i] & runs) == '0;
      track_hold_o[i] = desc_maint && !clear_q[i];
      candidate[i] = chain_i[i] && desc_maint && head[i] && !clear_q[i];
    end
  end

  aln_onehot_index #(
      .Width(Entries)
  ) u_grant_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(grant),
      .index_o (grant_idx)
  );

  aln_rr_arb #(
      .Width(Entries)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidate),
      .grant_o  (grant),
      .advance_i(1'b1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q        <= 1'b0;
      probe_idx_q    <= '0;
      probe_handle_q <= '0;
      clear_q        <= '0;
    end else begin
      probe_q        <= candidate != '0;
      probe_idx_q    <= grant_idx;
      probe_handle_q <= handle_i[grant_idx];
      clear_q        <= clear_q & head;
      if (probe_q && !probe_hit_i && candidate[probe_idx_q]) begin
        clear_q[probe_idx_q] <= 1'b1;
      end
      if (alloc_i) begin
        clear_q[alloc_idx_i] <= 1'b0;
      end
    end
  end

  assign probe_handle_o = probe_handle_q;

  // Graph unit credit. A graph command that the graph unit cannot take stalls the cache's shared
  // execute queue for every unit, and the copy ahead of it may wait for a receive behind it. We
  // dispatch a graph command only while its queue has room, counting entries that have been sent
  // and not finished. The count runs a cycle late, so the last pick is added.
  localparam int unsigned GraphSlots = EngineCmds;
  localparam int unsigned CountWidth = $clog2(Entries + 1);

  vec_t graph_sent;
  logic [CountWidth-1:0] graph_sent_count, graph_sent_q;
  logic graph_pick_q, graph_room;

  // Graph entries are marked at allocation, when the table writes the opcode, so the block reaches
  // the scheduler from flops
  vec_t graph_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      graph_entry_q <= '0;
    end else if (alloc_i) begin
      graph_entry_q[alloc_idx_i] <= unit_of(alloc_opcode_i) == UNIT_GRAPH;
    end
  end

  assign graph_entry_o = graph_entry_q;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      graph_sent[i] = graph_entry_q[i] && (exec_i[i] || flight_i[i]);
    end
  end

  assign graph_sent_count = CountWidth'($countones(graph_sent));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      graph_sent_q <= '0;
      graph_pick_q <= 1'b0;
    end else begin
      graph_sent_q <= graph_sent_count;
      graph_pick_q <= pick_i && graph_entry_o[pick_idx_i];
    end
  end

  assign graph_room    = (32'(graph_sent_q) + 32'(graph_pick_q)) < GraphSlots;
  assign graph_block_o = graph_room ? '0 : graph_entry_o;

  `ALN_ASSERT(GrantOneHot_A, $onehot0(grant))
  `ALN_ASSERT(GrantIsCandidate_A, (grant & ~candidate) == '0)
  `ALN_ASSERT(GraphWithinSlots_A, graph_sent_count <= CountWidth'(GraphSlots))

`ifndef SYNTHESIS
  vec_t graph_entry_stale;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      graph_entry_stale[i] = !free_i[i] && graph_entry_q[i] != (unit_of(opcode_i[i]) == UNIT_GRAPH);
    end
  end

  `ALN_ASSERT(GraphEntryMatchesOpcode_A, graph_entry_stale == '0)
`endif

endmodule
