// Miss registers of the descriptor cache
//
// A miss from the hit stage takes a free miss register, or waits in the miss queue when every
// register is busy, so that hits behind it keep flowing. A register then reserves a victim
// location, waits for the victim's writeback, reads the line, installs it and replays the
// operation to the execute units. The lowest register in each state is the one served next.
module aln_desc_miss_regs
  import aln_pkg::*;
  import aln_desc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    miss_valid_i,
    input  aln_op_t miss_op_i,
    output logic    miss_room_o,

    input logic                    victim_reserve_i,
    input logic                    victim_writeback_i,
    input logic                    victim_room_i,
    input logic                    victim_hold_i,
    input logic [MissIdxWidth-1:0] victim_miss_i,
    input logic                    victim_extra_i,
    input logic [  DcSetWidth-1:0] victim_set_i,
    input logic [    WayWidth-1:0] victim_way_i,

    input logic                    victim_wb_done_i,
    input logic [MissIdxWidth-1:0] victim_wb_miss_i,

    output logic                    fill_req_valid_o,
    output logic [MissIdxWidth-1:0] fill_req_idx_o,
    input  logic                    fill_req_ready_i,
    input  logic                    fill_done_valid_i,
    input  logic [MissIdxWidth-1:0] fill_done_idx_i,
    input  logic                    fill_done_error_i,

    output logic                    install_any_o,
    output logic [MissIdxWidth-1:0] install_idx_o,
    input  logic                    install_go_i,
    output logic                    replay_valid_o,
    output logic [MissIdxWidth-1:0] replay_idx_o,
    input  logic                    replay_push_i,
    output logic                    error_any_o,
    output logic [MissIdxWidth-1:0] error_idx_o,
    input  logic                    error_grant_i,

    output miss_state_e [MissRegs-1:0]                 miss_state_o,
    output aln_op_t     [MissRegs-1:0]                 miss_op_o,
    output logic        [MissRegs-1:0][DcSetWidth-1:0] miss_set_o,
    output loc_t        [MissRegs-1:0]                 miss_loc_o,

    output logic [MissRegs-1:0]                 hold_valid_o,
    output logic [MissRegs-1:0][DcSetWidth-1:0] hold_set_o
);

  `include "aln_assert.svh"

miss_state_e [MissRegs-1:0] miss_state_q;
  aln_op_t [MissRegs-1:0] miss_op_q;
  logic [MissRegs-1:0][DcSetWidth-1:0] miss_set_q;
  loc_t [MissRegs-1:0] miss_loc_q;
  logic [MissRegs-1:0] miss_hold_q;
  logic [MissIdxWidth-1:0] free_idx;
  logic free_any;
  logic miss_direct;
  logic queue_push;
  logic queue_pop;
  logic queue_full;
  logic queue_empty;
  aln_op_t queue_op;
  logic [MissQueueCountWidth-1:0] queue_count;
  logic load;
  aln_op_t load_op;

  // ---------------------------------------------------------------------------------------------
  // Next register in each state

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    replay_valid_o = 1'b0;
    replay_idx_o = '0;
    install_any_o = 1'b0;
    install_idx_o = '0;
    fill_req_valid_o = 1'b0;
    fill_req_idx_o = '0;
    error_any_o = 1'b0;
    error_idx_o = '0;
    for (int m = MissRegs - 1; m >= 0; m--) begin
      if (miss_state_q[m] == MISS_IDLE) begin
        free_any = 1'b1;
        free_idx = MissIdxWidth'(m);
      end
      if (miss_state_q[m] == MISS_REPLAY) begin
        replay_valid_o = 1'b1;
        replay_idx_o   = MissIdxWidth'(m);
      end
      if (miss_state_q[m] == MISS_INSTALL) begin
        install_any_o = 1'b1;
        install_idx_o = MissIdxWidth'(m);
      end
      if (miss_state_q[m] == MISS_READ) begin
        fill_req_valid_o = 1'b1;
        fill_req_idx_o   = MissIdxWidth'(m);
      end
      if (miss_state_q[m] == MISS_ERROR) begin
        error_any_o = 1'b1;
        error_idx_o = MissIdxWidth'(m);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Miss queue

  // Every queued op owns an ordering table entry, so OtEntries slots never fill
  assign miss_direct = miss_valid_i && free_any && queue_count == '0;
  assign queue_push  = miss_valid_i && !miss_direct && !queue_full;
  assign queue_pop   = !queue_empty && free_any;
  // The room leaves without the miss itself, and the lookup combines the two
  assign miss_room_o = (free_any && queue_count == '0) || !queue_full;

  aln_fifo #(
      .Width($bits(aln_op_t)),
      .Depth(OtEntries)
  ) u_miss_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (miss_op_i),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_op),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  assign load = queue_pop || miss_direct;
  assign load_op = queue_pop ? queue_op : miss_op_i;

  // ---------------------------------------------------------------------------------------------
  // Register states

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_state_q <= {MissRegs{MISS_IDLE}};
      miss_op_q    <= '0;
      miss_set_q   <= '0;
      miss_loc_q   <= '0;
      miss_hold_q  <= '0;
    end else begin
      if (load) begin
        miss_state_q[free_idx] <= MISS_VICTIM;
        miss_op_q[free_idx]    <= load_op;
        miss_set_q[free_idx]   <= dc_set_of(load_op.cmd.handle);
        miss_hold_q[free_idx]  <= 1'b0;
      end

      if (victim_reserve_i) begin
        miss_state_q[victim_miss_i] <= MISS_READ;
        miss_loc_q[victim_miss_i] <= '{
            extra: victim_extra_i,
            set: victim_set_i,
            way: victim_way_i
        };
        miss_hold_q[victim_miss_i] <= 1'b0;
      end else if (victim_writeback_i && victim_room_i) begin
        miss_state_q[victim_miss_i] <= MISS_WB_WAIT;
        miss_hold_q[victim_miss_i]  <= 1'b1;
      end else if (victim_hold_i) begin
        miss_hold_q[victim_miss_i] <= 1'b1;
      end

      if (victim_wb_done_i) begin
        miss_state_q[victim_wb_miss_i] <= MISS_VICTIM;
      end

      if (fill_req_valid_o && fill_req_ready_i) begin
        miss_state_q[fill_req_idx_o] <= MISS_FILL;
      end

      if (fill_done_valid_i) begin
        miss_state_q[fill_done_idx_i] <= fill_done_error_i ? MISS_ERROR : MISS_INSTALL;
      end

      if (install_go_i) begin
        miss_state_q[install_idx_o] <= MISS_REPLAY;
      end

      if (replay_push_i) begin
        miss_state_q[replay_idx_o] <= MISS_IDLE;
      end

      if (error_grant_i) begin
        miss_state_q[error_idx_o] <= MISS_IDLE;
      end
    end
  end

  assign miss_state_o = miss_state_q;
  assign miss_op_o = miss_op_q;
  assign miss_set_o = miss_set_q;
  assign miss_loc_o = miss_loc_q;

  // A register that waits for a victim in its set holds new operations on that set
  for (genvar m = 0; m < MissRegs; m++) begin : gen_hold
    assign hold_valid_o[m] = miss_hold_q[m]
        && (miss_state_q[m] == MISS_VICTIM || miss_state_q[m] == MISS_WB_WAIT);
    assign hold_set_o[m] = miss_set_q[m];
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions

  `ALN_ASSERT(MissQueueRoom_A, miss_valid_i |-> miss_direct || !queue_full)
  `ALN_ASSERT(InstallOnInstall_A, install_go_i |-> install_any_o)
  `ALN_ASSERT(ReplayOnReplay_A, replay_push_i |-> replay_valid_o)
  `ALN_ASSERT(ErrorOnError_A, error_grant_i |-> error_any_o)
  `ALN_ASSERT_KNOWN(HoldKnown_A, hold_valid_o)

`ifndef SYNTHESIS
  // Every miss fills within a bound
  localparam int unsigned MissBound = 50000;
  int unsigned miss_age_q[MissRegs];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < MissRegs; m++) miss_age_q[m] <= 0;
    end else begin
      for (int m = 0; m < MissRegs; m++) begin
        miss_age_q[m] <= (miss_state_q[m] == MISS_IDLE) ? 0 : miss_age_q[m] + 1;
      end
    end
  end

  for (genvar m = 0; m < MissRegs; m++) begin : gen_miss_bound
    `ALN_ASSERT(MissProgress_A, miss_age_q[m] < MissBound)
  end
`endif

  `ALN_COVER(Hold_C, |hold_valid_o)

endmodule
