// Events of the ordering table toward admission, the counters and the descriptor cache
//
// Admission learns from us when an entry or its quota is given back, when an entry parks or leaves
// its wait list, and whether a leaving entry was of the kind that takes a buffer or a ring slot. We
// also run the idle check of a handle that may now be unpinned, a cycle after the event on the
// registered handle, against every live entry and, through the tracker's probe, every busy slot.
module aln_order_events
  import aln_pkg::*;
#(
    parameter int unsigned Entries = OtEntries
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  aln_gaddr_t   [Entries-1:0] handle_i,
    input  aln_domain_t  [Entries-1:0] domain_i,
    input  aln_core_id_t [Entries-1:0] src_i,
    input  aln_opcode_e  [Entries-1:0] opcode_i,
    input  logic         [Entries-1:0] live_i,
    input  logic         [Entries-1:0] from_park_i,
    input  logic                       alloc_i,
    input  aln_domain_t                alloc_domain_i,
    input  aln_gaddr_t                 alloc_handle_i,
    input  logic                       alloc_held_i,
    input  logic                       complete_pick_i,
    input  aln_ot_idx_t                complete_idx_i,
    input  logic                       handover_i,
    input  aln_ot_idx_t                handover_idx_i,
    input  logic                       track_pick_i,
    input  aln_domain_t                track_domain_i,
    input  aln_gaddr_t                 track_handle_i,
    input  logic                       park_commit_i,
    input  logic                       park_accept_i,
    input  aln_ot_idx_t                park_idx_i,
    input  logic                       park_again_i,
    input  logic                       unpark_i,
    input  aln_ot_idx_t                unpark_idx_i,
    output aln_gaddr_t                 probe_handle_o,
    input  logic                       probe_hit_i,
    output logic                       free_valid_o,
    output aln_domain_t                free_domain_o,
    output logic                       free_engine_o,
    output logic                       free_tracked_o,
    output logic                       free_take_o,
    output logic                       vacate_o,
    output logic                       vacate_take_o,
    output aln_domain_t                vacate_domain_o,
    output logic                       park_valid_o,
    output logic                       park_first_o,
    output aln_domain_t                park_domain_o,
    output logic                       unpark_valid_o,
    output aln_domain_t                unpark_domain_o,
    output aln_dom_occ_t               occupancy_o,
    output logic                       idle_valid_o,
    output aln_gaddr_t                 idle_handle_o
);

  `include "aln_assert.svh"

  // Idle check when an entry leaves the chain for good or a tracked result leaves
  logic idle_check, idle_check_q, idle_d, idle_table_hit;
  aln_gaddr_t idle_handle, idle_handle_q;

  assign idle_check = (complete_pick_i && !from_park_i[complete_idx_i])
                      || (park_commit_i && park_accept_i) || track_pick_i;
  assign idle_handle = track_pick_i ? track_handle_i :
                       park_commit_i ? handle_i[park_idx_i] : handle_i[complete_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_check_q  <= 1'b0;
      idle_handle_q <= '0;
    end else begin
      idle_check_q  <= idle_check;
      idle_handle_q <= idle_handle;
    end
  end

  assign probe_handle_o = idle_handle_q;

  always_comb begin
    idle_table_hit = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      idle_table_hit |= live_i[i] && (handle_i[i] == idle_handle_q);
    end
    idle_d = idle_check_q && !idle_table_hit && !probe_hit_i;
    if (alloc_i && !alloc_held_i && (alloc_handle_i == idle_handle_q)) begin
      idle_d = 1'b0;
    end
  end

  // Engine commands are outside the kind limits of admission
  logic complete_take, handover_take;

  assign complete_take = takes_room(
      opcode_i[complete_idx_i]
  ) && (32'(src_i[complete_idx_i].core) != EngineSlot);
  assign handover_take = takes_room(
      opcode_i[handover_idx_i]
  ) && (32'(src_i[handover_idx_i].core) != EngineSlot);

  // Registered events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_o    <= 1'b0;
      free_domain_o   <= '0;
      free_engine_o   <= 1'b0;
      free_tracked_o  <= 1'b0;
      free_take_o     <= 1'b0;
      vacate_o        <= 1'b0;
      vacate_take_o   <= 1'b0;
      vacate_domain_o <= '0;
      park_valid_o    <= 1'b0;
      park_first_o    <= 1'b0;
      park_domain_o   <= '0;
      unpark_valid_o  <= 1'b0;
      unpark_domain_o <= '0;
      idle_valid_o    <= 1'b0;
      idle_handle_o   <= '0;
    end else begin
      free_valid_o    <= complete_pick_i || track_pick_i;
      free_domain_o   <= track_pick_i ? track_domain_i : domain_i[complete_idx_i];
      free_engine_o   <= complete_pick_i && (32'(src_i[complete_idx_i].core) == EngineSlot);
      free_tracked_o  <= track_pick_i;
      free_take_o     <= complete_pick_i && complete_take;
      vacate_o        <= handover_i;
      vacate_take_o   <= handover_i && handover_take;
      vacate_domain_o <= domain_i[handover_idx_i];
      park_valid_o    <= park_commit_i && park_accept_i;
      park_first_o    <= park_commit_i && park_accept_i && !park_again_i;
      park_domain_o   <= domain_i[park_idx_i];
      unpark_valid_o  <= unpark_i;
      unpark_domain_o <= domain_i[unpark_idx_i];
      idle_valid_o    <= idle_d;
      idle_handle_o   <= idle_handle_q;
    end
  end

  // Occupancy per domain
  // The counts follow the registered events, one cycle behind the table, because a tracked
  // result's pick arrives late in the cycle. They feed only the counters.
  aln_dom_occ_t occupancy_d, occupancy_q;
  logic alloc_q;
  aln_domain_t alloc_domain_q;

  always_comb begin
    occupancy_d = occupancy_q;
    for (int d = 0; d < Domains; d++) begin
      if (alloc_q && alloc_domain_q == aln_domain_t'(d)) begin
        occupancy_d[d] = occupancy_d[d] + 1'b1;
      end
      if (free_valid_o && free_domain_o == aln_domain_t'(d)) begin
        occupancy_d[d] = occupancy_d[d] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q        <= 1'b0;
      alloc_domain_q <= '0;
      occupancy_q    <= '0;
    end else begin
      alloc_q        <= alloc_i;
      alloc_domain_q <= alloc_domain_i;
      occupancy_q    <= occupancy_d;
    end
  end

  assign occupancy_o = occupancy_q;

  `ALN_ASSERT(OneFreePerCycle_A, !(complete_pick_i && track_pick_i))
  `ALN_ASSERT(FirstParkIsPark_A, park_first_o |-> park_valid_o)
  `ALN_COVER(ParkAgain_C, park_commit_i && park_accept_i && park_again_i)
  `ALN_ASSERT_KNOWN(EventsKnown_A, {free_valid_o, vacate_o, park_valid_o, unpark_valid_o,
                                    idle_valid_o})

endmodule
