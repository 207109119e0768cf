// Completion tracker inside the rules its neighbours keep, for equivalence runs of its mutants
//
// The queue manager reads room_o in its decision stage, and the tracked done it makes there reaches
// the tracker as a take one cycle later, so a take is legal only in the cycle after room_o was
// high. The ordering table picks a result only while ready_o is high, the memory answers a tracked
// write only after it went out, in one beat, and only writes carry the tracker's tag bit. Inputs
// outside these rules are dropped here, and a take may wait only for slots taken before it whose
// write has not been answered. The neighbours read each data output only with its valid,
// so the outputs are compared the same way.
module aln_order_track_env
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        take_valid_i,
    input  aln_result_t take_result_i,
    input  aln_domain_t take_domain_i,
    input  aln_gaddr_t  take_handle_i,
    output logic        room_o,

    input  aln_gaddr_t       watch_handle_i,
    output aln_track_watch_t watch_o,
    input  aln_track_dep_t   take_dep_i,
    input  logic             drop_valid_i,
    input  aln_gaddr_t       drop_handle_i,
    input  aln_gaddr_t       hold_handle_i,
    output logic             hold_hit_o,

    input  logic         req_valid_i,
    input  aln_mem_req_t req_i,
    output logic         req_ready_o,
    output logic         req_valid_o,
    output aln_mem_req_t req_o,
    input  logic         req_ready_i,
    input  logic         rsp_valid_i,
    input  aln_mem_rsp_t rsp_i,
    output logic         rsp_ready_o,
    output logic         rsp_valid_o,
    output aln_mem_rsp_t rsp_o,
    input  logic         rsp_ready_i,

    output logic        ready_o,
    output aln_domain_t ready_domain_o,
    output aln_gaddr_t  ready_handle_o,
    input  logic        pick_i,
    output aln_result_t result_o,

    input  aln_gaddr_t probe_handle_i,
    output logic       probe_hit_o,

    input  logic       [OtEntries-1:0] exec_i,
    output aln_gaddr_t                 mark_handle_o,
    input  logic       [OtEntries-1:0] mark_holders_i,

    output logic       fault_valid_o,
    output aln_gaddr_t fault_handle_o,
    output logic       err_valid_o,
    output aln_err_t   err_o,

    output logic [TrackIdxWidth:0] busy_count_o
);

  typedef logic [TrackIdxWidth-1:0] slot_idx_t;

  logic room_seen_q;
  logic [TrackEntries-1:0] issued_q;
  logic [TrackEntries-1:0] owed_q;
  aln_track_dep_t take_dep;
  logic result_valid_q;
  logic take;
  logic [OtEntries-1:0] mark_holders;
  logic pick;
  logic req_valid;
  logic rsp_valid;
  logic rsp_tracked;
  aln_mem_rsp_t rsp;
  slot_idx_t req_slot;
  slot_idx_t rsp_slot;

  logic track_ready;
  aln_domain_t track_domain;
  aln_gaddr_t track_handle;
  aln_result_t track_result;
  logic fault_valid;
  aln_gaddr_t fault_handle;
  logic err_valid;
  aln_err_t err;

  // Legal stimulus. A completion of the response side takes the slot it reserved, without room.
  // The ordering table names at most one token holder of a handle.
  assign take = take_valid_i && (room_seen_q || take_dep_i.unreserve);
  assign mark_holders = $onehot0(mark_holders_i & exec_i) ? mark_holders_i & exec_i : '0;

  always_comb begin
    take_dep = take_dep_i;
    take_dep.open = take_dep_i.open & owed_q;
  end
  assign pick = pick_i && track_ready;
  assign req_valid = req_valid_i && !(req_i.tag[TrackTagBit] && !req_i.write);
  assign req_slot = req_o.tag[TrackIdxWidth-1:0];
  assign rsp_slot = rsp_i.tag[TrackIdxWidth-1:0];
  assign rsp_tracked = rsp_i.write && rsp_i.tag[TrackTagBit];
  assign rsp_valid = rsp_valid_i && (!rsp_tracked || issued_q[rsp_slot]);

  always_comb begin
    rsp = rsp_i;
    if (rsp_tracked) begin
      rsp.last = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_seen_q    <= 1'b0;
      issued_q       <= '0;
      owed_q         <= '0;
      result_valid_q <= 1'b0;
    end else begin
      if (rsp_valid && rsp_tracked) begin
        owed_q[rsp_slot] <= 1'b0;
      end
      if (take && !take_dep.no_write) begin
        owed_q[watch_o.take_slot] <= 1'b1;
      end
      room_seen_q    <= room_o;
      result_valid_q <= pick;
      if (rsp_valid && rsp_tracked) begin
        issued_q[rsp_slot] <= 1'b0;
      end
      if (req_valid_o && req_ready_i && req_o.write && req_o.tag[TrackTagBit]) begin
        issued_q[req_slot] <= 1'b1;
      end
    end
  end

  // Data outputs as their readers see them
  assign ready_o = track_ready;
  assign ready_domain_o = track_ready ? track_domain : '0;
  assign ready_handle_o = track_ready ? track_handle : '0;
  assign result_o = result_valid_q ? track_result : '0;
  assign fault_valid_o = fault_valid;
  assign fault_handle_o = fault_valid ? fault_handle : '0;
  assign err_valid_o = err_valid;
  assign err_o = err_valid ? err : '0;

  aln_order_track u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_valid_i  (take),
      .take_result_i (take_result_i),
      .take_domain_i (take_domain_i),
      .take_handle_i (take_handle_i),
      .room_o        (room_o),
      .watch_handle_i(watch_handle_i),
      .watch_o       (watch_o),
      .take_dep_i    (take_dep),
      .drop_valid_i  (drop_valid_i),
      .drop_handle_i (drop_handle_i),
      .hold_handle_i (hold_handle_i),
      .hold_hit_o    (hold_hit_o),
      .req_valid_i   (req_valid),
      .req_i         (req_i),
      .req_ready_o   (req_ready_o),
      .req_valid_o   (req_valid_o),
      .req_o         (req_o),
      .req_ready_i   (req_ready_i),
      .rsp_valid_i   (rsp_valid),
      .rsp_i         (rsp),
      .rsp_ready_o   (rsp_ready_o),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .rsp_ready_i   (rsp_ready_i),
      .ready_o       (track_ready),
      .ready_domain_o(track_domain),
      .ready_handle_o(track_handle),
      .pick_i        (pick),
      .result_o      (track_result),
      .probe_handle_i(probe_handle_i),
      .probe_hit_o   (probe_hit_o),
      .exec_i        (exec_i),
      .mark_handle_o (mark_handle_o),
      .mark_holders_i(mark_holders),
      .fault_valid_o (fault_valid),
      .fault_handle_o(fault_handle),
      .err_valid_o   (err_valid),
      .err_o         (err),
      .busy_count_o  (busy_count_o)
  );

endmodule
