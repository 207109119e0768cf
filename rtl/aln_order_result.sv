// Result path of the ordering table: completion pick, result words and the completion tracker
//
// Completed entries and tracked results that are ready take turns for the result queue, one per
// cycle, and a pick is made only while the queue has room for it and the one in the stage. A
// completed entry's result words wait in the RAM of the unit that finished it and are read in the
// pick cycle, while a tracked result comes whole from the tracker.
module aln_order_result
  import aln_pkg::*;
#(
    parameter int unsigned Entries = OtEntries,
    parameter int unsigned ResultRams = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            [   Entries-1:0]                complete_i,
    input  logic                                            hold_i,
    input  aln_core_id_t    [   Entries-1:0]                src_i,
    input  logic            [   Entries-1:0][SlotWidth-1:0] slot_i,
    input  aln_opcode_e     [   Entries-1:0]                opcode_i,
    input  aln_status_e     [   Entries-1:0]                status_i,
    input  logic            [   Entries-1:0]                pushed_i,
    input  aln_res_source_e [   Entries-1:0]                res_src_i,
    input  logic            [ResultRams-1:0]                done_write_i,
    input  aln_done_t       [ResultRams-1:0]                done_i,
    output logic                                            complete_pick_o,
    output aln_ot_idx_t                                     complete_idx_o,

    input  logic                               take_valid_i,
    input  aln_result_t                        take_result_i,
    input  aln_domain_t                        take_domain_i,
    input  aln_gaddr_t                         take_handle_i,
    output logic                               track_room_o,
    input  aln_gaddr_t                         watch_handle_i,
    output aln_track_watch_t                   watch_o,
    input  aln_track_dep_t                     take_dep_i,
    input  logic                               drop_valid_i,
    input  aln_gaddr_t                         drop_handle_i,
    input  aln_gaddr_t                         hold_handle_i,
    output logic                               hold_hit_o,
    output logic                               track_pick_o,
    output aln_domain_t                        track_domain_o,
    output aln_gaddr_t                         track_handle_o,
    output logic             [TrackIdxWidth:0] track_busy_count_o,
    input  aln_gaddr_t                         probe_handle_i,
    output logic                               probe_hit_o,
    input  logic             [    Entries-1:0] exec_i,
    output aln_gaddr_t                         mark_handle_o,
    input  logic             [    Entries-1:0] mark_holders_i,

    input  logic         queue_req_valid_i,
    input  aln_mem_req_t queue_req_i,
    output logic         queue_req_ready_o,
    output logic         mem_req_valid_o,
    output aln_mem_req_t mem_req_o,
    input  logic         mem_req_ready_i,
    input  logic         mem_rsp_valid_i,
    input  aln_mem_rsp_t mem_rsp_i,
    output logic         mem_rsp_ready_o,
    output logic         queue_rsp_valid_o,
    output aln_mem_rsp_t queue_rsp_o,
    input  logic         queue_rsp_ready_i,
    output logic         fault_valid_o,
    output aln_gaddr_t   fault_handle_o,
    output logic         err_valid_o,
    output aln_err_t     err_o,

    output logic        result_valid_o,
    output aln_result_t result_o,
    input  logic        result_ready_i
);

  `include "aln_assert.svh"

  localparam int unsigned ResultDepth = 4;
  localparam int unsigned ResultWords = 128;

  typedef logic [Entries-1:0] vec_t;

  // Result words, one RAM per source that returns them
  logic [ResultRams-1:0][ResultWords-1:0] res_rdata;
  logic complete_pick;
  aln_ot_idx_t complete_idx;

  for (genvar r = 0; r < ResultRams; r++) begin : gen_result_ram
    aln_ram_1r1w #(
        .Width(ResultWords),
        .Depth(Entries)
    ) u_result_ram (
        .clk_i  (clk_i),
        .we_i   (done_write_i[r]),
        .waddr_i(done_i[r].entry),
        .wdata_i({done_i[r].result0, done_i[r].result1}),
        .re_i   (complete_pick),
        .raddr_i(complete_idx),
        .rdata_o(res_rdata[r])
    );
  end

  // Completion tracker
  logic track_ready, track_pick;
  aln_result_t track_out;

  aln_order_track #(
      .Entries(Entries)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_valid_i  (take_valid_i),
      .take_result_i (take_result_i),
      .take_domain_i (take_domain_i),
      .take_handle_i (take_handle_i),
      .room_o        (track_room_o),
      .watch_handle_i(watch_handle_i),
      .watch_o       (watch_o),
      .take_dep_i    (take_dep_i),
      .drop_valid_i  (drop_valid_i),
      .drop_handle_i (drop_handle_i),
      .hold_handle_i (hold_handle_i),
      .hold_hit_o    (hold_hit_o),
      .req_valid_i   (queue_req_valid_i),
      .req_i         (queue_req_i),
      .req_ready_o   (queue_req_ready_o),
      .req_valid_o   (mem_req_valid_o),
      .req_o         (mem_req_o),
      .req_ready_i   (mem_req_ready_i),
      .rsp_valid_i   (mem_rsp_valid_i),
      .rsp_i         (mem_rsp_i),
      .rsp_ready_o   (mem_rsp_ready_o),
      .rsp_valid_o   (queue_rsp_valid_o),
      .rsp_o         (queue_rsp_o),
      .rsp_ready_i   (queue_rsp_ready_i),
      .ready_o       (track_ready),
      .ready_domain_o(track_domain_o),
      .ready_handle_o(track_handle_o),
      .pick_i        (track_pick),
      .result_o      (track_out),
      .probe_handle_i(probe_handle_i),
      .probe_hit_o   (probe_hit_o),
      .exec_i        (exec_i),
      .mark_handle_o (mark_handle_o),
      .mark_holders_i(mark_holders_i),
      .fault_valid_o (fault_valid_o),
      .fault_handle_o(fault_handle_o),
      .err_valid_o   (err_valid_o),
      .err_o         (err_o),
      .busy_count_o  (track_busy_count_o)
  );

  // Pick, alternating between the table and the tracker when both have a result
  vec_t complete_grant;
  logic complete_want, track_want, prefer_track_q;
  logic result_full, result_empty, result_room;
  logic [$clog2(ResultDepth+1)-1:0] result_count;
  logic stage_valid_q, stage_track_q;
  aln_result_t stage_result_q, result_push;
  aln_res_source_e stage_source_q;

  assign result_room = (32'(result_count) + 32'(stage_valid_q) < ResultDepth);
  assign complete_want = (complete_i != '0) && !hold_i && result_room;
  assign track_want = track_ready && !hold_i && result_room;
  assign complete_pick = complete_want && !(track_want && prefer_track_q);
  assign track_pick = track_want && !complete_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_track_q <= 1'b0;
    end else if (complete_pick) begin
      prefer_track_q <= 1'b1;
    end else if (track_pick) begin
      prefer_track_q <= 1'b0;
    end
  end

  // The arbiter sees every completion, not only those of a cycle with a pick, so the entry index
  // does not wait for the tracker's ready test. Its pointer still moves only on a pick.
  aln_rr_arb #(
      .Width(Entries)
  ) u_complete_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (complete_i),
      .grant_o  (complete_grant),
      .advance_i(complete_pick)
  );

  aln_onehot_index #(
      .Width(Entries)
  ) u_complete_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(complete_grant),
      .index_o (complete_idx)
  );

  assign complete_pick_o = complete_pick;
  assign complete_idx_o = complete_idx;
  assign track_pick_o = track_pick;

  // Result stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_track_q  <= 1'b0;
      stage_result_q <= '0;
      stage_source_q <= RES_NONE;
    end else begin
      stage_valid_q <= complete_pick || track_pick;
      stage_track_q <= track_pick;
      if (complete_pick) begin
        stage_result_q.dst    <= src_i[complete_idx];
        stage_result_q.slot   <= slot_i[complete_idx];
        stage_result_q.opcode <= opcode_i[complete_idx];
        stage_result_q.status <= status_i[complete_idx];
        stage_result_q.pushed <= pushed_i[complete_idx];
        stage_source_q        <= res_src_i[complete_idx];
      end
    end
  end

  always_comb begin
    result_push = stage_result_q;
    result_push.result0 = '0;
    result_push.result1 = '0;
    unique case (stage_source_q)
      RES_ATOMIC: {result_push.result0, result_push.result1} = res_rdata[0];
      RES_QUEUE:  {result_push.result0, result_push.result1} = res_rdata[1];
      RES_GRAPH:  {result_push.result0, result_push.result1} = res_rdata[2];
      default:    ;
    endcase
    if (stage_track_q) begin
      result_push = track_out;
    end
  end

  aln_fifo #(
      .Width($bits(aln_result_t)),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stage_valid_q),
      .data_i (result_push),
      .full_o (result_full),
      .pop_i  (result_valid_o && result_ready_i),
      .data_o (result_o),
      .empty_o(result_empty),
      .count_o(result_count)
  );

  assign result_valid_o = !result_empty;

  `ALN_ASSERT(ResultNeverDropped_A, stage_valid_q |-> !result_full)
  `ALN_ASSERT(OnePickPerCycle_A, !(complete_pick && track_pick))
  `ALN_ASSERT(PickOneHot_A, $onehot0(complete_grant))
  `ALN_ASSERT_STABLE(ResultStable_A, result_valid_o, result_ready_i, result_o)
  `ALN_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)
  `ALN_COVER(BothWant_C, complete_want && track_want)

endmodule
