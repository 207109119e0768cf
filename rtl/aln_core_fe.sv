// Core front end: AXI command pages, launch checks and completion of sync and async commands
//
// The write side takes command page writes and launches commands into per-core FIFOs, and the
// read side keeps the slot state, serves reads and hands out async completions. Here they share
// the register block port, which carries one access at a time, so we lock it to the side whose
// request was taken until its response returns.
module aln_core_fe
  import aln_pkg::*;
  import aln_core_fe_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,
    input aln_cfg_t  cfg_i,

    // AXI subordinate
    input  logic [  SubIdWidth-1:0] s_axi_awid_i,
    input  logic [SubAddrWidth-1:0] s_axi_awaddr_i,
    input  logic [             7:0] s_axi_awlen_i,
    input  logic [             2:0] s_axi_awsize_i,
    input  logic [             1:0] s_axi_awburst_i,
    input  logic [             2:0] s_axi_awprot_i,
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [            63:0] s_axi_wdata_i,
    input  logic [             7:0] s_axi_wstrb_i,
    input  logic                    s_axi_wlast_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    output logic [  SubIdWidth-1:0] s_axi_bid_o,
    output logic [             1:0] s_axi_bresp_o,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,
    input  logic [  SubIdWidth-1:0] s_axi_arid_i,
    input  logic [SubAddrWidth-1:0] s_axi_araddr_i,
    input  logic [             7:0] s_axi_arlen_i,
    input  logic [             2:0] s_axi_arsize_i,
    input  logic [             1:0] s_axi_arburst_i,
    input  logic [             2:0] s_axi_arprot_i,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    output logic [  SubIdWidth-1:0] s_axi_rid_o,
    output logic [            63:0] s_axi_rdata_o,
    output logic [             1:0] s_axi_rresp_o,
    output logic                    s_axi_rlast_o,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,

    // Commands and results
    output logic        [CoreSlots-1:0] cmd_valid_o,
    output aln_cmd_t    [CoreSlots-1:0] cmd_o,
    input  logic        [CoreSlots-1:0] cmd_ready_i,
    input  logic                        result_valid_i,
    input  aln_result_t                 result_i,

    // Engine slot
    input  logic        eng_cmd_valid_i,
    input  aln_cmd_t    eng_cmd_i,
    output logic        eng_cmd_ready_o,
    output logic        eng_result_valid_o,
    output aln_result_t eng_result_o,

    // Dequeue payload expectations
    output logic             expect_valid_o,
    output aln_expect_t      expect_o,
    input  logic             expect_ready_i,
    input  logic             expect_done_valid_i,
    input  aln_expect_done_t expect_done_i,

    // Async completions
    output logic                                        cpl_valid_o,
    output aln_result_t                                 cpl_o,
    input  logic                                        cpl_ready_i,
    input  logic        [LocalCores-1:0][AsyncTags-1:0] cpl_free_i,

    // Register block
    output logic        reg_req_valid_o,
    output logic        reg_req_write_o,
    output logic [15:0] reg_req_addr_o,
    output logic [63:0] reg_req_wdata_o,
    input  logic        reg_req_ready_i,
    input  logic        reg_rsp_valid_i,
    input  logic [63:0] reg_rsp_rdata_i,
    input  logic        reg_rsp_error_i,

    output logic     err_valid_o,
    output aln_err_t err_o
);

  `include "aln_assert.svh"

  typedef enum logic [1:0] {
    RegFree,
    RegWrite,
    RegRead
  } reg_owner_e;

  fe_slot_vec_t busy, cancel, busy_set, launch_deq, cancel_done;
  fe_stage_t stage_handle, stage_op0, stage_op1, stage_op2;

  logic wr_reg_valid, wr_reg_ready, wr_reg_rsp_valid;
  logic [15:0] wr_reg_addr;
  logic rd_reg_valid, rd_reg_ready, rd_reg_rsp_valid;
  logic [15:0] rd_reg_addr;
  reg_owner_e reg_owner_q;
  logic reg_pick_write;

  logic engine_full, engine_empty;
  logic eng_result_valid_q;
  aln_result_t eng_result_q;

  logic wr_err_valid, stale_valid, stale_wait_d, stale_wait_q;
  aln_err_t wr_err, stale, stale_held_q;

  logic [LocalCores-1:0] launch_push, launch_full, launch_empty;
  aln_cmd_t launch_cmd;

  aln_core_fe_write u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .cfg_i          (cfg_i),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awprot0_i(s_axi_awprot_i[0]),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .busy_i         (busy),
      .cancel_i       (cancel),
      .busy_set_o     (busy_set),
      .launch_deq_o   (launch_deq),
      .cancel_done_o  (cancel_done),
      .stage_handle_o (stage_handle),
      .stage_op0_o    (stage_op0),
      .stage_op1_o    (stage_op1),
      .stage_op2_o    (stage_op2),
      .launch_push_o  (launch_push),
      .launch_cmd_o   (launch_cmd),
      .expect_valid_o (expect_valid_o),
      .expect_o       (expect_o),
      .expect_ready_i (expect_ready_i),
      .reg_req_valid_o(wr_reg_valid),
      .reg_req_addr_o (wr_reg_addr),
      .reg_req_wdata_o(reg_req_wdata_o),
      .reg_req_ready_i(wr_reg_ready),
      .reg_rsp_valid_i(wr_reg_rsp_valid),
      .reg_rsp_error_i(reg_rsp_error_i),
      .err_valid_o    (wr_err_valid),
      .err_o          (wr_err)
  );

  // Launch FIFOs, so commands leave each core in launch order. Their heads sit in fixed flops,
  // because the mesh adapter's command pick reads all of them and a read mux behind the pointer
  // left the pick too little of the cycle.
  for (genvar c = 0; c < LocalCores; c++) begin : gen_launch_fifo
    logic [$clog2(CoreSlots+1)-1:0] count;

    aln_fifo #(
        .Width($bits(aln_cmd_t)),
        .Depth(CoreSlots),
        .HeadFlop(1'b1)
    ) u_launch_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (launch_push[c]),
        .data_i (launch_cmd),
        .full_o (launch_full[c]),
        .pop_i  (cmd_valid_o[c] && cmd_ready_i[c]),
        .data_o (cmd_o[c]),
        .empty_o(launch_empty[c]),
        .count_o(count)
    );

    assign cmd_valid_o[c] = !launch_empty[c];

    `ALN_ASSERT(LaunchFifoBound_A, 32'(count) <= 32'($countones(busy[c] | busy_set[c])))
  end

  aln_core_fe_read u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tile_id_i          (tile_id_i),
      .s_axi_arid_i       (s_axi_arid_i),
      .s_axi_araddr_i     (s_axi_araddr_i),
      .s_axi_arlen_i      (s_axi_arlen_i),
      .s_axi_arburst_i    (s_axi_arburst_i),
      .s_axi_arprot0_i    (s_axi_arprot_i[0]),
      .s_axi_arvalid_i    (s_axi_arvalid_i),
      .s_axi_arready_o    (s_axi_arready_o),
      .s_axi_rid_o        (s_axi_rid_o),
      .s_axi_rdata_o      (s_axi_rdata_o),
      .s_axi_rresp_o      (s_axi_rresp_o),
      .s_axi_rlast_o      (s_axi_rlast_o),
      .s_axi_rvalid_o     (s_axi_rvalid_o),
      .s_axi_rready_i     (s_axi_rready_i),
      .busy_set_i         (busy_set),
      .launch_deq_i       (launch_deq),
      .cancel_done_i      (cancel_done),
      .busy_o             (busy),
      .cancel_o           (cancel),
      .stage_handle_i     (stage_handle),
      .stage_op0_i        (stage_op0),
      .stage_op1_i        (stage_op1),
      .stage_op2_i        (stage_op2),
      .result_valid_i     (result_valid_i),
      .result_i           (result_i),
      .expect_done_valid_i(expect_done_valid_i),
      .expect_done_i      (expect_done_i),
      .cpl_valid_o        (cpl_valid_o),
      .cpl_o              (cpl_o),
      .cpl_ready_i        (cpl_ready_i),
      .cpl_free_i         (cpl_free_i),
      .reg_req_valid_o    (rd_reg_valid),
      .reg_req_addr_o     (rd_reg_addr),
      .reg_req_ready_i    (rd_reg_ready),
      .reg_rsp_valid_i    (rd_reg_rsp_valid),
      .reg_rsp_rdata_i    (reg_rsp_rdata_i),
      .reg_rsp_error_i    (reg_rsp_error_i),
      .stale_valid_o      (stale_valid),
      .stale_o            (stale)
  );

  // Error log: launch errors go first, and a stale completion waits one cycle behind one
  assign stale_wait_d = (stale_valid || stale_wait_q) && wr_err_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_wait_q <= 1'b0;
    end else begin
      stale_wait_q <= stale_wait_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stale_valid) begin
      stale_held_q <= stale;
    end
  end

  assign err_valid_o = wr_err_valid || stale_valid || stale_wait_q;
  assign err_o       = wr_err_valid ? wr_err : (stale_wait_q ? stale_held_q : stale);

  // Engine commands go through a two-entry buffer with its head in flops, because the adapter's
  // ready depends on the command and a path straight through here would chain two such paths.
  // The ready is held low in reset, when the buffer takes no push.
  /* verilator lint_off PINCONNECTEMPTY */
  aln_fifo #(
      .Width($bits(aln_cmd_t)),
      .Depth(2),
      .HeadFlop(1'b1)
  ) u_engine_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (eng_cmd_valid_i && eng_cmd_ready_o),
      .data_i (eng_cmd_i),
      .full_o (engine_full),
      .pop_i  (cmd_valid_o[EngineSlot] && cmd_ready_i[EngineSlot]),
      .data_o (cmd_o[EngineSlot]),
      .empty_o(engine_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cmd_valid_o[EngineSlot] = !engine_empty;
  assign eng_cmd_ready_o         = rst_ni && !engine_full;

  // Engine slot results go to the graph unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_result_valid_q <= 1'b0;
    end else begin
      eng_result_valid_q <= result_valid_i && 32'(result_i.dst.core) == EngineSlot;
    end
  end

  always_ff @(posedge clk_i) begin
    eng_result_q <= result_i;
  end

  assign eng_result_valid_o = eng_result_valid_q;
  assign eng_result_o       = eng_result_q;

  // Register port, writes first
  assign reg_pick_write     = wr_reg_valid;
  assign reg_req_valid_o    = reg_owner_q == RegFree && (wr_reg_valid || rd_reg_valid);
  assign reg_req_write_o    = reg_pick_write;
  assign reg_req_addr_o     = reg_pick_write ? wr_reg_addr : rd_reg_addr;
  assign wr_reg_ready       = reg_owner_q == RegFree && reg_pick_write && reg_req_ready_i;
  assign rd_reg_ready       = reg_owner_q == RegFree && !reg_pick_write && reg_req_ready_i;
  assign wr_reg_rsp_valid   = reg_owner_q == RegWrite && reg_rsp_valid_i;
  assign rd_reg_rsp_valid   = reg_owner_q == RegRead && reg_rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_owner_q <= RegFree;
    end else if (reg_req_valid_o && reg_req_ready_i) begin
      reg_owner_q <= reg_pick_write ? RegWrite : RegRead;
    end else if (reg_rsp_valid_i) begin
      reg_owner_q <= RegFree;
    end
  end

  // Burst size, write length and the upper protection bits are not used
  logic unused_inputs;
  assign unused_inputs = ^{s_axi_awsize_i, s_axi_arsize_i, s_axi_awprot_i[2:1],
                           s_axi_arprot_i[2:1], s_axi_awlen_i};

  // Assertions
  `ALN_ASSERT(RegResponseExpected_A, reg_rsp_valid_i |-> reg_owner_q != RegFree)
  `ALN_ASSERT(RegOneOwner_A, !(wr_reg_rsp_valid && rd_reg_rsp_valid))
  `ALN_ASSERT(LaunchFifoNoOverflow_A, (launch_push & launch_full) == '0)
  `ALN_ASSERT_KNOWN(CmdValidKnown_A, cmd_valid_o[LocalCores-1:0])
  `ALN_ASSERT_KNOWN(RegReqValidKnown_A, reg_req_valid_o)
  `ALN_COVER(RegBothSides_C, wr_reg_valid && rd_reg_valid)

endmodule
