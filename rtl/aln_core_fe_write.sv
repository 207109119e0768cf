// Core front end, write side: command pages, launch checks and the per-core launch FIFOs
//
// Bursts are taken one beat at a time. A PG_LAUNCH beat captures the staged fields, checks the
// slot, then the buffer rights against the core's domain windows, and pushes the command into the
// core's launch FIFO. A DEQ first registers its payload expectation, and cancels of refused DEQs
// share that channel.
module aln_core_fe_write
  import aln_pkg::*;
  import aln_core_fe_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,
    input aln_cfg_t  cfg_i,

    // AXI write channels
    input  logic [  SubIdWidth-1:0] s_axi_awid_i,
    input  logic [SubAddrWidth-1:0] s_axi_awaddr_i,
    input  logic [             1:0] s_axi_awburst_i,
    input  logic                    s_axi_awprot0_i,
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

    // Slot state
    input  fe_slot_vec_t busy_i,
    input  fe_slot_vec_t cancel_i,
    output fe_slot_vec_t busy_set_o,
    output fe_slot_vec_t launch_deq_o,
    output fe_slot_vec_t cancel_done_o,

    // Staging registers
    output fe_stage_t stage_handle_o,
    output fe_stage_t stage_op0_o,
    output fe_stage_t stage_op1_o,
    output fe_stage_t stage_op2_o,

    // Launched commands, into the launch FIFO of each core
    output logic     [LocalCores-1:0] launch_push_o,
    output aln_cmd_t                  launch_cmd_o,

    // Dequeue payload expectations
    output logic        expect_valid_o,
    output aln_expect_t expect_o,
    input  logic        expect_ready_i,

    // Register block
    output logic        reg_req_valid_o,
    output logic [15:0] reg_req_addr_o,
    output logic [63:0] reg_req_wdata_o,
    input  logic        reg_req_ready_i,
    input  logic        reg_rsp_valid_i,
    input  logic        reg_rsp_error_i,

    output logic     err_valid_o,
    output aln_err_t err_o
);

  `include "aln_assert.svh"

  typedef enum logic [2:0] {
    WrIdle,
    WrBeat,
    WrReg,
    WrLaunch,
    WrRights,
    WrDecide,
    WrExpect,
    WrResp
  } wr_state_e;

  wr_state_e wr_state_q;
  fe_axi_req_t wr_req_q;
  logic [1:0] wr_resp_q;
  logic [PageWidth-1:0] wr_page;
  logic [OffsetWidth-1:0] wr_offset;
  logic [FeCoreWidth-1:0] wr_core;
  fe_access_e wr_access;
  logic [63:0] wr_mask;
  logic wr_reg_sent_q;
  logic [SubAddrWidth-1:0] wr_next_addr;
  logic beat_ready_q;
  logic bvalid_q;
  logic [SubIdWidth-1:0] bid_q;
  logic [1:0] bresp_q;

  fe_stage_t stage_handle_q, stage_op0_q, stage_op1_q, stage_op2_q;

  aln_launch_t launch_word;
  aln_cmd_t launch_cmd_q;
  logic [GlobalAddrWidth-1:0] launch_end_q;
  aln_window_t [WindowsPerDomain-1:0] launch_windows_q;
  logic launch_busy_q, launch_rights_ok_q, launch_needs_check_q, launch_needs_write_q;
  logic launch_no_queue_q, launch_rights_ok, decide_ready_q;

  fe_slot_vec_t busy_set, launch_deq, cancel_done;
  fe_slot_vec_t busy_set_q, launch_deq_q, cancel_done_q;
  logic [LocalCores-1:0] launch_push, deq_push, deq_push_q;

  logic [FeSlots-1:0] cancel_vec, cancel_grant;
  logic [FeCoreWidth-1:0] cancel_core, cancel_core_q;
  logic [SlotWidth-1:0] cancel_slot, cancel_slot_q;
  logic expect_launch, cancel_load;
  logic cancel_out_valid_q;

  logic err_launch;
  aln_err_code_e err_code;
  logic err_valid_q;
  aln_err_t err_q;
  logic [GlobalAddrWidth-1:0] err_addr;

  // Write decode
  assign wr_page   = wr_req_q.addr[OffsetWidth+:PageWidth];
  assign wr_offset = {wr_req_q.addr[OffsetWidth-1:3], 3'b000};
  assign wr_core   = FeCoreWidth'(wr_page);
  assign wr_access = fe_classify(wr_req_q.addr, wr_req_q.priv);

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      wr_mask[b*8+:8] = {8{s_axi_wstrb_i[b]}};
    end
  end

  assign launch_word     = aln_launch_t'(s_axi_wdata_i);
  assign s_axi_awready_o = rst_ni && wr_state_q == WrIdle;

  // A beat is taken at once unless it goes to the registers or launches. The test is made for the
  // next address when the burst starts or a beat is taken, because the ready output has only a short
  // budget to the port and must come straight from a register.
  function automatic logic beat_at_once(logic [SubAddrWidth-1:0] addr, logic priv);
    fe_access_e access;
    access = fe_classify(addr, priv);
    return access != AccessReg
           && !(access == AccessLocal && {addr[OffsetWidth-1:3], 3'b000} == PG_LAUNCH);
  endfunction

  assign wr_next_addr = wr_req_q.addr + (wr_req_q.fixed ? '0 : SubAddrWidth'(8));

  always_comb begin
    s_axi_wready_o = 1'b0;
    if (wr_state_q == WrBeat) begin
      s_axi_wready_o = beat_ready_q;
    end else if (wr_state_q == WrReg) begin
      s_axi_wready_o = wr_reg_sent_q && reg_rsp_valid_i;
    end else if (wr_state_q == WrDecide) begin
      s_axi_wready_o = decide_ready_q;
    end else if (wr_state_q == WrExpect) begin
      s_axi_wready_o = expect_launch && expect_ready_i;
    end
  end

  // Launch decision: busy first, then the completion queue, then the buffer rights
  always_comb begin
    busy_set    = '0;
    launch_push = '0;
    deq_push    = '0;
    launch_deq  = '0;
    err_launch  = 1'b0;
    err_code    = ERR_LAUNCH_BUSY;
    if (wr_state_q == WrDecide) begin
      if (launch_busy_q) begin
        err_launch = 1'b1;
      end else if (launch_no_queue_q) begin
        err_launch = 1'b1;
        err_code   = ERR_CQ_OFF;
      end else if (launch_needs_check_q && !launch_rights_ok_q) begin
        err_launch = 1'b1;
        err_code   = ERR_LAUNCH_RIGHTS;
      end else if (!launch_needs_write_q) begin
        busy_set[wr_core][launch_cmd_q.slot] = 1'b1;
        launch_push[wr_core] = 1'b1;
      end
    end else if (wr_state_q == WrExpect && expect_launch && expect_ready_i) begin
      busy_set[wr_core][launch_cmd_q.slot] = 1'b1;
      launch_deq[wr_core][launch_cmd_q.slot] = 1'b1;
      deq_push[wr_core] = 1'b1;
    end
  end

  // Write state and staging
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q     <= WrIdle;
      wr_req_q       <= '0;
      wr_resp_q      <= RESP_OKAY;
      wr_reg_sent_q  <= 1'b0;
      beat_ready_q   <= 1'b0;
      decide_ready_q <= 1'b0;
      bvalid_q       <= 1'b0;
      bid_q          <= '0;
      bresp_q        <= RESP_OKAY;
      stage_handle_q <= '0;
      stage_op0_q    <= '0;
      stage_op1_q    <= '0;
      stage_op2_q    <= '0;
    end else begin
      if (bvalid_q && s_axi_bready_i) begin
        bvalid_q <= 1'b0;
      end
      if (s_axi_wvalid_i && s_axi_wready_o) begin
        wr_req_q.addr <= wr_next_addr;
        beat_ready_q  <= beat_at_once(wr_next_addr, wr_req_q.priv);
        wr_state_q    <= s_axi_wlast_i ? WrResp : WrBeat;
      end

      unique case (wr_state_q)
        WrIdle: begin
          if (s_axi_awvalid_i) begin
            wr_req_q <= '{
                id: s_axi_awid_i,
                addr: s_axi_awaddr_i,
                len: '0,
                fixed: s_axi_awburst_i == 2'b00,
                priv: s_axi_awprot0_i
            };
            wr_resp_q <= RESP_OKAY;
            beat_ready_q <= beat_at_once(s_axi_awaddr_i, s_axi_awprot0_i);
            wr_state_q <= WrBeat;
          end
        end
        WrBeat: begin
          if (s_axi_wvalid_i) begin
            unique case (wr_access)
              AccessDecerr: wr_resp_q <= fe_worse(wr_resp_q, RESP_DECERR);
              AccessSlverr: wr_resp_q <= fe_worse(wr_resp_q, RESP_SLVERR);
              AccessReg: begin
                wr_state_q    <= WrReg;
                wr_reg_sent_q <= 1'b0;
              end
              default: begin
                unique case (wr_offset)
                  PG_HANDLE: begin
                    stage_handle_q[wr_core] <= (stage_handle_q[wr_core] & ~wr_mask)
                                               | (s_axi_wdata_i & wr_mask);
                  end
                  PG_OPERAND0: begin
                    stage_op0_q[wr_core] <= (stage_op0_q[wr_core] & ~wr_mask)
                                            | (s_axi_wdata_i & wr_mask);
                  end
                  PG_OPERAND1: begin
                    stage_op1_q[wr_core] <= (stage_op1_q[wr_core] & ~wr_mask)
                                            | (s_axi_wdata_i & wr_mask);
                  end
                  PG_OPERAND2: begin
                    stage_op2_q[wr_core] <= (stage_op2_q[wr_core] & ~wr_mask)
                                            | (s_axi_wdata_i & wr_mask);
                  end
                  PG_LAUNCH: wr_state_q <= WrLaunch;
                  default:   ;
                endcase
              end
            endcase
          end
        end
        WrReg: begin
          if (reg_req_ready_i) begin
            wr_reg_sent_q <= 1'b1;
          end
          if (wr_reg_sent_q && reg_rsp_valid_i && reg_rsp_error_i) begin
            wr_resp_q <= fe_worse(wr_resp_q, RESP_SLVERR);
          end
        end
        WrLaunch: wr_state_q <= WrRights;
        // The decision's beat ready is formed a cycle early, for the short budget of the port
        WrRights: begin
          wr_state_q <= WrDecide;
          decide_ready_q <= launch_busy_q || launch_no_queue_q
              || (launch_needs_check_q && !launch_rights_ok) || !launch_needs_write_q;
        end
        WrDecide: begin
          if (err_launch) begin
            wr_resp_q <= fe_worse(wr_resp_q, RESP_SLVERR);
          end else if (launch_needs_write_q) begin
            wr_state_q <= WrExpect;
          end
        end
        default:  ;
      endcase

      if (wr_state_q == WrResp && (!bvalid_q || s_axi_bready_i)) begin
        bvalid_q   <= 1'b1;
        bid_q      <= wr_req_q.id;
        bresp_q    <= wr_resp_q;
        wr_state_q <= WrIdle;
      end
    end
  end

  assign s_axi_bvalid_o  = bvalid_q;
  assign s_axi_bid_o     = bid_q;
  assign s_axi_bresp_o   = bresp_q;

  assign stage_handle_o  = stage_handle_q;
  assign stage_op0_o     = stage_op0_q;
  assign stage_op1_o     = stage_op1_q;
  assign stage_op2_o     = stage_op2_q;

  assign reg_req_valid_o = wr_state_q == WrReg && !wr_reg_sent_q;
  assign reg_req_addr_o  = {wr_page, wr_offset};
  assign reg_req_wdata_o = s_axi_wdata_i;

  // We capture the launch word and the staged fields when the beat arrives, because the beat
  // itself is only taken at the decision and the check must see one consistent command.
  always_ff @(posedge clk_i) begin
    if (wr_state_q == WrBeat) begin
      launch_cmd_q.opcode <= launch_word.opcode;
      launch_cmd_q.handle <= stage_handle_q[wr_core][GlobalAddrWidth-1:0];
      launch_cmd_q.operand0 <= stage_op0_q[wr_core];
      launch_cmd_q.operand1 <= stage_op1_q[wr_core];
      launch_cmd_q.operand2 <= stage_op2_q[wr_core];
      launch_cmd_q.length <= launch_word.length;
      launch_cmd_q.wait_budget <= launch_word.wait_budget;
      launch_cmd_q.domain <= cfg_i.core_domain[wr_core];
      launch_cmd_q.src <= '{tile: tile_id_i, core: CoreIdxWidth'(wr_core)};
      launch_cmd_q.slot <= launch_word.async ? SlotWidth'(launch_word.tag) : SlotWidth'(SyncSlot);
    end
    if (wr_state_q == WrLaunch) begin
      launch_end_q <= launch_cmd_q.operand0[GlobalAddrWidth-1:0]
                      + GlobalAddrWidth'(launch_cmd_q.length) - 1'b1;
      launch_windows_q <= cfg_i.window[launch_cmd_q.domain];
      launch_busy_q <= busy_i[wr_core][launch_cmd_q.slot];
      launch_no_queue_q <= launch_cmd_q.slot != SlotWidth'(SyncSlot) && !cfg_i.cq[wr_core].enable;
      launch_needs_check_q <= launch_cmd_q.opcode == OP_ENQ || launch_cmd_q.opcode == OP_DEQ;
      launch_needs_write_q <= launch_cmd_q.opcode == OP_DEQ;
    end
    if (wr_state_q == WrRights) begin
      launch_rights_ok_q <= launch_rights_ok;
    end
  end

  always_comb begin
    launch_rights_ok = 1'b0;
    for (int w = 0; w < WindowsPerDomain; w++) begin
      if (launch_windows_q[w].base <= launch_cmd_q.operand0[GlobalAddrWidth-1:0]
          && launch_end_q <= launch_windows_q[w].limit
          && (launch_cmd_q.opcode == OP_DEQ ? launch_windows_q[w].rights.write
                                            : launch_windows_q[w].rights.read)) begin
        launch_rights_ok = 1'b1;
      end
    end
  end

  assign launch_cmd_o = launch_cmd_q;

  // Expectations: cancels first, then the DEQ launch waiting in the write path
  always_comb begin
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < CoreSlots; s++) begin
        cancel_vec[c*CoreSlots+s] = cancel_i[c][s] && !cancel_done_q[c][s];
      end
    end
  end

  aln_rr_arb #(
      .Width(FeSlots)
  ) u_cancel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cancel_vec),
      .grant_o  (cancel_grant),
      .advance_i(cancel_load)
  );

  always_comb begin
    cancel_core = '0;
    cancel_slot = '0;
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < CoreSlots; s++) begin
        if (cancel_grant[c*CoreSlots+s]) begin
          cancel_core = FeCoreWidth'(c);
          cancel_slot = SlotWidth'(s);
        end
      end
    end
  end

  // A cancel waits while a launch expectation is on offer, and the other way round, so the offer
  // never changes before it is taken.
  assign cancel_load = !cancel_out_valid_q && cancel_vec != '0 && wr_state_q != WrExpect;
  assign expect_launch = wr_state_q == WrExpect && !cancel_out_valid_q;
  assign expect_valid_o = cancel_out_valid_q || expect_launch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_out_valid_q <= 1'b0;
      cancel_core_q      <= '0;
      cancel_slot_q      <= '0;
    end else if (cancel_load) begin
      cancel_out_valid_q <= 1'b1;
      cancel_core_q      <= cancel_core;
      cancel_slot_q      <= cancel_slot;
    end else if (cancel_out_valid_q && expect_ready_i) begin
      cancel_out_valid_q <= 1'b0;
    end
  end

  always_comb begin
    cancel_done = '0;
    expect_o    = '0;
    if (cancel_out_valid_q) begin
      expect_o.core   = CoreIdxWidth'(cancel_core_q);
      expect_o.slot   = cancel_slot_q;
      expect_o.cancel = 1'b1;
      if (expect_ready_i) begin
        cancel_done[cancel_core_q][cancel_slot_q] = 1'b1;
      end
    end else begin
      expect_o.core     = CoreIdxWidth'(wr_core);
      expect_o.slot     = launch_cmd_q.slot;
      expect_o.dst_addr = launch_cmd_q.operand0[GlobalAddrWidth-1:0];
      expect_o.length   = launch_cmd_q.length;
      expect_o.home     = home_of(launch_cmd_q.handle);
    end
  end

  // Whatever the expectation ready decides leaves from flops, so that input reaches no output
  // towards the read side or the launch FIFOs. The read side then sees a launch or a cancel one
  // cycle later, and a cancel that was just taken stays out of the next pick until its slot
  // clears. A DEQ is pushed into its launch FIFO one cycle after its expectation is taken. The
  // launch command register still holds it then, because it loads again only as WrBeat ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_set_q    <= '0;
      launch_deq_q  <= '0;
      cancel_done_q <= '0;
      deq_push_q    <= '0;
    end else begin
      busy_set_q    <= busy_set;
      launch_deq_q  <= launch_deq;
      cancel_done_q <= cancel_done;
      deq_push_q    <= deq_push;
    end
  end

  assign launch_push_o = launch_push | deq_push_q;

  assign busy_set_o = busy_set_q;
  assign launch_deq_o = launch_deq_q;
  assign cancel_done_o = cancel_done_q;

  // Launch errors
  assign err_addr = (err_code == ERR_LAUNCH_RIGHTS) ? launch_cmd_q.operand0[GlobalAddrWidth-1:0]
                                                    : launch_cmd_q.handle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_launch;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= '{
        code: err_code,
        src: launch_cmd_q.src,
        opcode: launch_cmd_q.opcode,
        addr: err_addr
    };
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // Only the domain map and the windows of the configuration are used here
  logic unused_inputs;
  assign unused_inputs = ^{launch_word, wr_req_q.len, cfg_i};

  // Assertions
  `ALN_ASSERT(DecideReadyMatches_A,
              wr_state_q == WrDecide |-> decide_ready_q == (err_launch || !launch_needs_write_q))
  `ALN_ASSERT(LaunchOnlyIdleSlot_A, ((busy_set | busy_set_q) & busy_i) == '0)
  `ALN_ASSERT(OneWriteSlotSet_A, $onehot0(busy_set))
  `ALN_ASSERT(CancelOnlyMarked_A, ((cancel_done | cancel_done_q) & ~cancel_i) == '0)
  `ALN_ASSERT_STABLE(BStable_A, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `ALN_ASSERT_STABLE(ExpectStable_A, expect_valid_o, expect_ready_i, expect_o)
  `ALN_ASSERT_KNOWN(LaunchPushKnown_A, launch_push_o)
  `ALN_ASSERT(OneLaunchPush_A, $onehot0(launch_push_o))

endmodule
