// The completion tracker's last slot stays free under the rules of aln_order_track_env
//
// A tracked write carries its slot as tag, so a slot that was ever taken shows up at req_o once
// a tracked write is sent. The property therefore holds exactly when the last slot is never taken.
module aln_order_track_spare_fv
  import aln_pkg::*;
(
    input logic clk_i,

    input logic         take_valid_i,
    input aln_result_t  take_result_i,
    input aln_domain_t  take_domain_i,
    input aln_gaddr_t   take_handle_i,
    input logic         req_valid_i,
    input aln_mem_req_t req_i,
    input logic         req_ready_i,
    input logic         rsp_valid_i,
    input aln_mem_rsp_t rsp_i,
    input logic         rsp_ready_i,
    input logic         pick_i,
    input aln_gaddr_t   probe_handle_i,
    input aln_gaddr_t     watch_handle_i,
    input aln_track_dep_t take_dep_i,
    input logic           drop_valid_i,
    input aln_gaddr_t     drop_handle_i,
    input aln_gaddr_t     hold_handle_i
);

  typedef logic [TrackIdxWidth-1:0] slot_idx_t;

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic         req_valid;
  aln_mem_req_t req;

  aln_order_track_env u_env (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .take_valid_i  (take_valid_i),
      .take_result_i (take_result_i),
      .take_domain_i (take_domain_i),
      .take_handle_i (take_handle_i),
      .room_o        (),
      .watch_handle_i(watch_handle_i),
      .watch_o       (),
      .take_dep_i    (take_dep_i),
      .drop_valid_i  (drop_valid_i),
      .drop_handle_i (drop_handle_i),
      .hold_handle_i (hold_handle_i),
      .hold_hit_o    (),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .req_ready_o   (),
      .req_valid_o   (req_valid),
      .req_o         (req),
      .req_ready_i   (req_ready_i),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_i         (rsp_i),
      .rsp_ready_o   (),
      .rsp_valid_o   (),
      .rsp_o         (),
      .rsp_ready_i   (rsp_ready_i),
      .ready_o       (),
      .ready_domain_o(),
      .ready_handle_o(),
      .pick_i        (pick_i),
      .result_o      (),
      .probe_handle_i(probe_handle_i),
      .probe_hit_o   (),
      .fault_valid_o (),
      .fault_handle_o(),
      .err_valid_o   (),
      .err_o         (),
      .busy_count_o  ()
  );

  always_comb begin
    if (rst_n && req_valid && req.write && req.tag[TrackTagBit]) begin
      assert (req.tag[TrackIdxWidth-1:0] != slot_idx_t'(TrackEntries - 1));
    end
  end

endmodule
