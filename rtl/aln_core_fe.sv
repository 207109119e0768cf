// Core front end: AXI command pages, launch checks and completion of sync and async commands
//
// Writes are taken one beat at a time. A PG_LAUNCH write runs through a three-stage check (slot
// busy, then the buffer rights against the core's domain windows) and, when it passes, pushes the
// command into the core's launch FIFO. Reads sit in a small table so that a PG_SYNC_STATUS read
// can wait for its command while reads with other IDs are served. Results are written into a
// per-slot result RAM, and a slot completes when its RESULT and, for a DEQ, its expect_done are in.
module aln_core_fe
  import aln_pkg::*;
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
    output logic        cpl_valid_o,
    output aln_result_t cpl_o,
    input  logic        cpl_ready_i,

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

  localparam int unsigned Slots = LocalCores * CoreSlots;
  localparam int unsigned SlotIdxWidth = $clog2(Slots);
  localparam int unsigned CoreWidth = $clog2(LocalCores);
  localparam int unsigned ReadEntries = 16;
  localparam int unsigned ReadIdxWidth = $clog2(ReadEntries);
  localparam int unsigned LaunchDepth = CoreSlots;
  localparam int unsigned PageWidth = 4;
  localparam int unsigned OffsetWidth = 12;
  localparam int unsigned FirstDecerrPage = LocalCores + 2;

  typedef struct packed {
    aln_opcode_e opcode;
    aln_status_e status;
    logic [63:0] result0;
    logic [63:0] result1;
  } slot_result_t;

  typedef struct packed {
    logic [SubIdWidth-1:0]   id;
    logic [SubAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic                    fixed;
    logic                    priv;
  } axi_req_t;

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

  typedef enum logic [2:0] {
    RdIdle,
    RdBeat,
    RdReg,
    RdRam,
    RdOut
  } rd_state_e;

  typedef enum logic [1:0] {
    CplIdle,
    CplRead,
    CplOut
  } cpl_state_e;

  typedef enum logic [1:0] {
    AccessLocal,
    AccessReg,
    AccessSlverr,
    AccessDecerr
  } access_e;

  function automatic logic [SlotIdxWidth-1:0] slot_index(logic [CoreWidth-1:0] core,
                                                         logic [SlotWidth-1:0] slot);
    return SlotIdxWidth'({core, 3'b000}) + SlotIdxWidth'(core) + SlotIdxWidth'(slot);
  endfunction

  function automatic access_e classify(logic [SubAddrWidth-1:0] addr, logic priv);
    logic [  PageWidth-1:0] page;
    logic [OffsetWidth-1:0] offset;
    page   = addr[OffsetWidth+:PageWidth];
    offset = addr[OffsetWidth-1:0] & ~OffsetWidth'(7);
    if (32'(page) >= FirstDecerrPage) begin
      return AccessDecerr;
    end else if (32'(page) >= LocalCores) begin
      return priv ? AccessReg : AccessSlverr;
    end else if (offset == PG_CQ_HEAD || offset == PG_CQ_TAIL) begin
      return AccessReg;
    end
    return AccessLocal;
  endfunction

  function automatic logic [1:0] worse(logic [1:0] a, logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Slot state, one set per core and slot
  logic [LocalCores-1:0][CoreSlots-1:0] busy_q, res_got_q, exp_wait_q, exp_err_q, cancel_q;
  logic [LocalCores-1:0][CoreSlots-1:0] busy_set, busy_clr, res_set, exp_done_set, cancel_done;
  logic [LocalCores-1:0][CoreSlots-1:0] complete;
  logic [LocalCores-1:0][CoreSlots-1:0] launch_deq;

  // Staging registers
  logic [LocalCores-1:0][63:0] stage_handle_q, stage_op0_q, stage_op1_q, stage_op2_q;

  // Result RAM
  logic ram_we, ram_re;
  logic [SlotIdxWidth-1:0] ram_waddr, ram_raddr;
  slot_result_t ram_wdata, ram_rdata;

  // Launch FIFOs
  logic [LocalCores-1:0] fifo_push, fifo_full, fifo_empty;
  aln_cmd_t fifo_data;

  // Write side
  wr_state_e wr_state_q;
  axi_req_t wr_req_q;
  logic [1:0] wr_resp_q;
  logic [PageWidth-1:0] wr_page;
  logic [OffsetWidth-1:0] wr_offset;
  logic [CoreWidth-1:0] wr_core;
  access_e wr_access;
  logic [63:0] wr_mask;
  aln_cmd_t launch_cmd_q;
  logic [GlobalAddrWidth-1:0] launch_end_q;
  aln_window_t [WindowsPerDomain-1:0] launch_windows_q;
  logic launch_busy_q, launch_rights_ok_q, launch_needs_check_q, launch_needs_write_q;
  logic bvalid_q;
  logic [SubIdWidth-1:0] bid_q;
  logic [1:0] bresp_q;
  logic wr_reg_sent_q;
  aln_launch_t launch_word;

  // Read side
  logic [ReadEntries-1:0] rd_valid_q;
  axi_req_t [ReadEntries-1:0] rd_entry_q;
  logic [ReadEntries-1:0][ReadEntries-1:0] rd_dep_q;
  logic [ReadEntries-1:0] rd_eligible, rd_grant, rd_held;
  logic [ReadIdxWidth-1:0] rd_alloc_idx, rd_grant_idx;
  rd_state_e rd_state_q;
  logic [ReadIdxWidth-1:0] rd_idx_q;
  axi_req_t rd_req_q;
  logic [SubAddrWidth-1:0] rd_addr_q;
  logic [7:0] rd_left_q;
  logic [PageWidth-1:0] rd_page;
  logic [OffsetWidth-1:0] rd_offset;
  logic [CoreWidth-1:0] rd_core;
  access_e rd_access;
  logic rd_sync_valid_q;
  logic rd_free_sync_q;
  logic rlast_q;
  logic [63:0] rdata_q;
  logic [1:0] rresp_q;
  logic rd_reg_sent_q;
  logic rd_ram_conflict;

  // Completion side
  cpl_state_e cpl_state_q;
  logic [Slots-1:0] cpl_ready_vec, cpl_grant;
  logic [SlotIdxWidth-1:0] cpl_idx, cpl_idx_q;
  aln_result_t cpl_q;
  logic cpl_ram_free;

  // Cancels and expectations
  logic [Slots-1:0] cancel_vec, cancel_grant;
  logic [SlotIdxWidth-1:0] cancel_idx;
  logic expect_launch, cancel_load;
  logic cancel_out_valid_q;
  logic [SlotIdxWidth-1:0] cancel_out_idx_q;

  logic eng_result_valid_q;
  aln_result_t eng_result_q;
  logic err_valid_q;
  aln_err_t err_q;
  logic err_launch;
  aln_err_code_e err_code;

  // Slot completion
  always_comb begin
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < CoreSlots; s++) begin
        complete[c][s] = busy_q[c][s] && res_got_q[c][s] && !exp_wait_q[c][s] && !cancel_q[c][s];
      end
    end
  end

  // Results: the engine slot's go to the graph unit, the others into the result RAM
  assign ram_we = result_valid_i && 32'(result_i.dst.core) < LocalCores;
  assign ram_waddr = slot_index(CoreWidth'(result_i.dst.core), result_i.slot);
  assign ram_wdata = '{
          opcode: result_i.opcode,
          status: result_i.status,
          result0: result_i.result0,
          result1: result_i.result1
      };

  aln_ram_1r1w #(
      .Width($bits(slot_result_t)),
      .Depth(Slots)
  ) u_result_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_comb begin
    res_set      = '0;
    exp_done_set = '0;
    if (ram_we) begin
      res_set[result_i.dst.core[CoreWidth-1:0]][result_i.slot] = 1'b1;
    end
    if (expect_done_valid_i && 32'(expect_done_i.core) < LocalCores) begin
      exp_done_set[expect_done_i.core[CoreWidth-1:0]][expect_done_i.slot] = 1'b1;
    end
  end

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

  assign eng_result_valid_o      = eng_result_valid_q;
  assign eng_result_o            = eng_result_q;

  // Engine commands pass straight through their slot
  assign cmd_valid_o[EngineSlot] = eng_cmd_valid_i;
  assign cmd_o[EngineSlot]       = eng_cmd_i;
  assign eng_cmd_ready_o         = cmd_ready_i[EngineSlot];

  // Launch FIFOs, commands leave each core in launch order
  for (genvar c = 0; c < LocalCores; c++) begin : gen_launch_fifo
    logic [$clog2(LaunchDepth+1)-1:0] count;

    aln_fifo #(
        .Width($bits(aln_cmd_t)),
        .Depth(LaunchDepth)
    ) u_launch_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (fifo_push[c]),
        .data_i (fifo_data),
        .full_o (fifo_full[c]),
        .pop_i  (cmd_valid_o[c] && cmd_ready_i[c]),
        .data_o (cmd_o[c]),
        .empty_o(fifo_empty[c]),
        .count_o(count)
    );

    assign cmd_valid_o[c] = !fifo_empty[c];

    `ALN_ASSERT(LaunchFifoBound_A, 32'(count) <= 32'($countones(busy_q[c])))
  end

  // Write decode
  assign wr_page   = wr_req_q.addr[OffsetWidth+:PageWidth];
  assign wr_offset = {wr_req_q.addr[OffsetWidth-1:3], 3'b000};
  assign wr_core   = CoreWidth'(wr_page);
  assign wr_access = classify(wr_req_q.addr, wr_req_q.priv);

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      wr_mask[b*8+:8] = {8{s_axi_wstrb_i[b]}};
    end
  end

  assign launch_word     = aln_launch_t'(s_axi_wdata_i);
  assign s_axi_awready_o = wr_state_q == WrIdle;
  assign fifo_data       = launch_cmd_q;

  always_comb begin
    s_axi_wready_o = 1'b0;
    if (wr_state_q == WrBeat && s_axi_wvalid_i) begin
      s_axi_wready_o = wr_access != AccessReg
                       && !(wr_access == AccessLocal && wr_offset == PG_LAUNCH);
    end else if (wr_state_q == WrReg) begin
      s_axi_wready_o = wr_reg_sent_q && reg_rsp_valid_i;
    end else if (wr_state_q == WrDecide) begin
      s_axi_wready_o = err_launch || !launch_needs_write_q;
    end else if (wr_state_q == WrExpect) begin
      s_axi_wready_o = expect_launch && expect_ready_i;
    end
  end

  // Launch checks: busy, then rights of the source or destination buffer
  always_comb begin
    busy_set   = '0;
    fifo_push  = '0;
    launch_deq = '0;
    err_launch = 1'b0;
    err_code   = ERR_LAUNCH_BUSY;
    if (wr_state_q == WrDecide) begin
      if (launch_busy_q) begin
        err_launch = 1'b1;
      end else if (launch_needs_check_q && !launch_rights_ok_q) begin
        err_launch = 1'b1;
        err_code   = ERR_LAUNCH_RIGHTS;
      end else if (!launch_needs_write_q) begin
        busy_set[wr_core][launch_cmd_q.slot] = 1'b1;
        fifo_push[wr_core] = 1'b1;
      end
    end else if (wr_state_q == WrExpect && expect_launch && expect_ready_i) begin
      busy_set[wr_core][launch_cmd_q.slot] = 1'b1;
      launch_deq[wr_core][launch_cmd_q.slot] = 1'b1;
      fifo_push[wr_core] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q     <= WrIdle;
      wr_req_q       <= '0;
      wr_resp_q      <= RESP_OKAY;
      wr_reg_sent_q  <= 1'b0;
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
        wr_req_q.addr <= wr_req_q.addr + (wr_req_q.fixed ? '0 : SubAddrWidth'(8));
        wr_state_q    <= s_axi_wlast_i ? WrResp : WrBeat;
      end

      unique case (wr_state_q)
        WrIdle: begin
          if (s_axi_awvalid_i) begin
            wr_req_q <= '{
                id: s_axi_awid_i,
                addr: s_axi_awaddr_i,
                len: s_axi_awlen_i,
                fixed: s_axi_awburst_i == 2'b00,
                priv: s_axi_awprot_i[0]
            };
            wr_resp_q <= RESP_OKAY;
            wr_state_q <= WrBeat;
          end
        end
        WrBeat: begin
          if (s_axi_wvalid_i) begin
            unique case (wr_access)
              AccessDecerr: wr_resp_q <= worse(wr_resp_q, RESP_DECERR);
              AccessSlverr: wr_resp_q <= worse(wr_resp_q, RESP_SLVERR);
              AccessReg: begin
                wr_state_q    <= WrReg;
                wr_reg_sent_q <= 1'b0;
              end
              default: begin
                unique case (wr_offset)
                  PG_HANDLE:
                  stage_handle_q[wr_core] <= (stage_handle_q[wr_core] & ~wr_mask)
                                                        | (s_axi_wdata_i & wr_mask);
                  PG_OPERAND0:
                  stage_op0_q[wr_core] <= (stage_op0_q[wr_core] & ~wr_mask)
                                                       | (s_axi_wdata_i & wr_mask);
                  PG_OPERAND1:
                  stage_op1_q[wr_core] <= (stage_op1_q[wr_core] & ~wr_mask)
                                                       | (s_axi_wdata_i & wr_mask);
                  PG_OPERAND2:
                  stage_op2_q[wr_core] <= (stage_op2_q[wr_core] & ~wr_mask)
                                                       | (s_axi_wdata_i & wr_mask);
                  PG_LAUNCH: wr_state_q <= WrLaunch;
                  default: ;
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
            wr_resp_q <= worse(wr_resp_q, RESP_SLVERR);
          end
        end
        WrLaunch: wr_state_q <= WrRights;
        WrRights: wr_state_q <= WrDecide;
        WrDecide: begin
          if (err_launch) begin
            wr_resp_q <= worse(wr_resp_q, RESP_SLVERR);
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

  // The launch word and staged fields are captured when the beat arrives, so the check sees
  // one consistent command even though the beat is only taken at the decision.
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
      launch_end_q         <= launch_cmd_q.operand0[GlobalAddrWidth-1:0]
                              + GlobalAddrWidth'(launch_cmd_q.length) - 1'b1;
      launch_windows_q <= cfg_i.window[launch_cmd_q.domain];
      launch_busy_q <= busy_q[wr_core][launch_cmd_q.slot];
      launch_needs_check_q <= launch_cmd_q.opcode == OP_ENQ || launch_cmd_q.opcode == OP_DEQ;
      launch_needs_write_q <= launch_cmd_q.opcode == OP_DEQ;
    end
    if (wr_state_q == WrRights) begin
      launch_rights_ok_q <= 1'b0;
      for (int w = 0; w < WindowsPerDomain; w++) begin
        if (launch_windows_q[w].base <= launch_cmd_q.operand0[GlobalAddrWidth-1:0]
            && launch_end_q <= launch_windows_q[w].limit
            && (launch_cmd_q.opcode == OP_DEQ ? launch_windows_q[w].rights.write
                                              : launch_windows_q[w].rights.read)) begin
          launch_rights_ok_q <= 1'b1;
        end
      end
    end
  end

  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bid_o    = bid_q;
  assign s_axi_bresp_o  = bresp_q;

  // Expectations: cancels first, then the DEQ launch waiting in the write path
  always_comb begin
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < CoreSlots; s++) begin
        cancel_vec[c*CoreSlots+s] = cancel_q[c][s];
      end
    end
  end

  aln_rr_arb #(
      .Width(Slots)
  ) u_cancel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cancel_vec),
      .grant_o  (cancel_grant),
      .advance_i(cancel_load)
  );

  always_comb begin
    cancel_idx = '0;
    for (int i = 0; i < Slots; i++) begin
      if (cancel_grant[i]) begin
        cancel_idx = SlotIdxWidth'(i);
      end
    end
  end

  // A cancel waits while a launch expectation is on offer and the other way round, so the offer
  // never changes before it is taken
  assign cancel_load = !cancel_out_valid_q && cancel_vec != '0 && wr_state_q != WrExpect;
  assign expect_launch = wr_state_q == WrExpect && !cancel_out_valid_q;
  assign expect_valid_o = cancel_out_valid_q || expect_launch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_out_valid_q <= 1'b0;
      cancel_out_idx_q   <= '0;
    end else if (cancel_load) begin
      cancel_out_valid_q <= 1'b1;
      cancel_out_idx_q   <= cancel_idx;
    end else if (cancel_out_valid_q && expect_ready_i) begin
      cancel_out_valid_q <= 1'b0;
    end
  end

  always_comb begin
    cancel_done = '0;
    expect_o    = '0;
    if (cancel_out_valid_q) begin
      expect_o.core   = CoreIdxWidth'(32'(cancel_out_idx_q) / CoreSlots);
      expect_o.slot   = SlotWidth'(32'(cancel_out_idx_q) % CoreSlots);
      expect_o.cancel = 1'b1;
      if (expect_ready_i) begin
        cancel_done[32'(cancel_out_idx_q)/CoreSlots][32'(cancel_out_idx_q)%CoreSlots] = 1'b1;
      end
    end else begin
      expect_o.core     = CoreIdxWidth'(wr_core);
      expect_o.slot     = launch_cmd_q.slot;
      expect_o.dst_addr = launch_cmd_q.operand0[GlobalAddrWidth-1:0];
      expect_o.length   = launch_cmd_q.length;
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      res_got_q  <= '0;
      exp_wait_q <= '0;
      exp_err_q  <= '0;
      cancel_q   <= '0;
    end else begin
      for (int c = 0; c < LocalCores; c++) begin
        for (int s = 0; s < CoreSlots; s++) begin
          if (busy_set[c][s]) begin
            busy_q[c][s]     <= 1'b1;
            res_got_q[c][s]  <= 1'b0;
            exp_wait_q[c][s] <= launch_deq[c][s];
            exp_err_q[c][s]  <= 1'b0;
            cancel_q[c][s]   <= 1'b0;
          end else if (busy_clr[c][s]) begin
            busy_q[c][s] <= 1'b0;
          end
          if (res_set[c][s]) begin
            res_got_q[c][s] <= 1'b1;
            if (exp_wait_q[c][s] && result_i.status != ST_OK) begin
              cancel_q[c][s] <= 1'b1;
            end
          end
          if (exp_done_set[c][s]) begin
            exp_wait_q[c][s] <= 1'b0;
            exp_err_q[c][s]  <= expect_done_i.error;
          end
          if (cancel_done[c][s]) begin
            cancel_q[c][s]   <= 1'b0;
            exp_wait_q[c][s] <= 1'b0;
          end
        end
      end
    end
  end

  // Read table: one entry per outstanding read burst, in order per ID
  always_comb begin
    rd_alloc_idx = '0;
    for (int e = ReadEntries - 1; e >= 0; e--) begin
      if (!rd_valid_q[e]) begin
        rd_alloc_idx = ReadIdxWidth'(e);
      end
    end
  end

  assign s_axi_arready_o = !(&rd_valid_q);

  for (genvar e = 0; e < ReadEntries; e++) begin : gen_read_entry
    logic [  PageWidth-1:0] page;
    logic [OffsetWidth-1:0] offset;

    assign page = rd_entry_q[e].addr[OffsetWidth+:PageWidth];
    assign offset = {rd_entry_q[e].addr[OffsetWidth-1:3], 3'b000};
    // A status read waits while its core's sync command is in flight
    assign rd_held[e] = 32'(page) < LocalCores && offset == PG_SYNC_STATUS
                        && busy_q[CoreWidth'(page)][SyncSlot]
                        && !complete[CoreWidth'(page)][SyncSlot];
    assign rd_eligible[e] = rd_valid_q[e] && (rd_dep_q[e] & rd_valid_q) == '0 && !rd_held[e]
                            && !(rd_state_q != RdIdle && rd_idx_q == ReadIdxWidth'(e));
  end

  aln_rr_arb #(
      .Width(ReadEntries)
  ) u_read_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_eligible),
      .grant_o  (rd_grant),
      .advance_i(rd_state_q == RdIdle)
  );

  always_comb begin
    rd_grant_idx = '0;
    for (int e = 0; e < ReadEntries; e++) begin
      if (rd_grant[e]) begin
        rd_grant_idx = ReadIdxWidth'(e);
      end
    end
  end

  // Read beats
  assign rd_page = rd_addr_q[OffsetWidth+:PageWidth];
  assign rd_offset = {rd_addr_q[OffsetWidth-1:3], 3'b000};
  assign rd_core = CoreWidth'(rd_page);
  assign rd_access = classify(rd_addr_q, rd_req_q.priv);

  assign rd_ram_conflict = ram_we && ram_waddr == slot_index(rd_core, SlotWidth'(SyncSlot));
  assign cpl_ram_free    = !(rd_state_q == RdBeat && rd_access == AccessLocal
                             && (rd_offset == PG_SYNC_STATUS || rd_offset == PG_SYNC_RESULT0
                                 || rd_offset == PG_SYNC_RESULT1));

  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = slot_index(rd_core, SlotWidth'(SyncSlot));
    if (!cpl_ram_free) begin
      ram_re = !rd_ram_conflict;
    end else if (cpl_state_q == CplIdle && cpl_ready_vec != '0) begin
      ram_re    = !(ram_we && ram_waddr == cpl_idx);
      ram_raddr = cpl_idx;
    end
  end

  always_comb begin
    busy_clr = '0;
    if (rd_state_q == RdOut && s_axi_rready_i && rlast_q && rd_free_sync_q) begin
      busy_clr[CoreWidth'(rd_req_q.addr[OffsetWidth+:PageWidth])][SyncSlot] = 1'b1;
    end
    if (cpl_state_q == CplOut && cpl_ready_i) begin
      busy_clr[32'(cpl_idx_q)/CoreSlots][32'(cpl_idx_q)%CoreSlots] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q     <= '0;
      rd_state_q     <= RdIdle;
      rd_idx_q       <= '0;
      rd_req_q       <= '0;
      rd_addr_q      <= '0;
      rd_left_q      <= '0;
      rd_free_sync_q <= 1'b0;
      rd_reg_sent_q  <= 1'b0;
      rlast_q        <= 1'b0;
      rresp_q        <= RESP_OKAY;
    end else begin
      if (s_axi_arvalid_i && s_axi_arready_o) begin
        rd_valid_q[rd_alloc_idx] <= 1'b1;
      end

      unique case (rd_state_q)
        RdIdle: begin
          rd_free_sync_q <= 1'b0;
          if (rd_grant != '0) begin
            rd_state_q <= RdBeat;
            rd_idx_q   <= rd_grant_idx;
            rd_req_q   <= rd_entry_q[rd_grant_idx];
            rd_addr_q  <= rd_entry_q[rd_grant_idx].addr;
            rd_left_q  <= rd_entry_q[rd_grant_idx].len;
          end
        end
        RdBeat: begin
          rresp_q <= RESP_OKAY;
          unique case (rd_access)
            AccessDecerr: begin
              rresp_q    <= RESP_DECERR;
              rd_state_q <= RdOut;
            end
            AccessSlverr: begin
              rresp_q    <= RESP_SLVERR;
              rd_state_q <= RdOut;
            end
            AccessReg: begin
              rd_reg_sent_q <= 1'b0;
              rd_state_q    <= RdReg;
            end
            default: begin
              if (cpl_ram_free) begin
                rd_state_q <= RdOut;
              end else if (!rd_ram_conflict) begin
                rd_state_q <= RdRam;
              end
            end
          endcase
        end
        RdReg: begin
          if (reg_req_ready_i) begin
            rd_reg_sent_q <= 1'b1;
          end
          if (rd_reg_sent_q && reg_rsp_valid_i) begin
            rresp_q    <= reg_rsp_error_i ? RESP_SLVERR : RESP_OKAY;
            rd_state_q <= RdOut;
          end
        end
        RdRam: begin
          rd_state_q <= RdOut;
          if (rd_offset == PG_SYNC_STATUS && rd_sync_valid_q) begin
            rd_free_sync_q <= 1'b1;
          end
        end
        default: begin
          if (s_axi_rready_i) begin
            rd_addr_q  <= rd_addr_q + (rd_req_q.fixed ? '0 : SubAddrWidth'(8));
            rd_left_q  <= rd_left_q - 1'b1;
            rd_state_q <= rlast_q ? RdIdle : RdBeat;
            if (rlast_q) begin
              rd_valid_q[rd_idx_q] <= 1'b0;
            end
          end
        end
      endcase

      if (rd_state_q == RdBeat) begin
        rlast_q <= rd_left_q == '0;
      end
    end
  end

  // Read data for the beat
  always_ff @(posedge clk_i) begin
    if (s_axi_arvalid_i && s_axi_arready_o) begin
      rd_entry_q[rd_alloc_idx] <= '{
          id: s_axi_arid_i,
          addr: s_axi_araddr_i,
          len: s_axi_arlen_i,
          fixed: s_axi_arburst_i == 2'b00,
          priv: s_axi_arprot_i[0]
      };
      for (int e = 0; e < ReadEntries; e++) begin
        rd_dep_q[rd_alloc_idx][e] <= rd_valid_q[e] && rd_entry_q[e].id == s_axi_arid_i;
      end
    end
    if (rd_state_q == RdBeat) begin
      rdata_q <= '0;
      unique case (rd_offset)
        PG_HANDLE: rdata_q <= stage_handle_q[rd_core];
        PG_OPERAND0: rdata_q <= stage_op0_q[rd_core];
        PG_OPERAND1: rdata_q <= stage_op1_q[rd_core];
        PG_OPERAND2: rdata_q <= stage_op2_q[rd_core];
        PG_SLOT_BUSY: rdata_q <= 64'(busy_q[rd_core]);
        default: ;
      endcase
      rd_sync_valid_q <= busy_q[rd_core][SyncSlot] && complete[rd_core][SyncSlot];
    end
    if (rd_state_q == RdRam) begin
      rdata_q <= '0;
      unique case (rd_offset)
        PG_SYNC_STATUS: begin
          if (rd_sync_valid_q) begin
            rdata_q[63] <= 1'b1;
            rdata_q[13:8] <= ram_rdata.opcode;
            rdata_q[3:0]  <= (exp_err_q[rd_core][SyncSlot] && ram_rdata.status == ST_OK)
                             ? ST_MEM_ERROR : ram_rdata.status;
          end
        end
        PG_SYNC_RESULT0: rdata_q <= ram_rdata.result0;
        default: rdata_q <= ram_rdata.result1;
      endcase
    end
    if (rd_state_q == RdReg && reg_rsp_valid_i) begin
      rdata_q <= reg_rsp_rdata_i;
    end
  end

  assign s_axi_rvalid_o = rd_state_q == RdOut;
  assign s_axi_rid_o = rd_req_q.id;
  assign s_axi_rdata_o = rdata_q;
  assign s_axi_rresp_o = rresp_q;
  assign s_axi_rlast_o = rlast_q;

  // Register requests, one at a time from the write or the read side
  assign reg_req_valid_o = (wr_state_q == WrReg && !wr_reg_sent_q)
                           || (wr_state_q != WrReg && rd_state_q == RdReg && !rd_reg_sent_q);
  assign reg_req_write_o = wr_state_q == WrReg;
  assign reg_req_addr_o = (wr_state_q == WrReg) ? {wr_page, wr_offset} : {rd_page, rd_offset};
  assign reg_req_wdata_o = s_axi_wdata_i;

  // Async completions
  always_comb begin
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < CoreSlots; s++) begin
        cpl_ready_vec[c*CoreSlots+s] = (s < AsyncTags) && complete[c][s];
      end
    end
  end

  aln_rr_arb #(
      .Width(Slots)
  ) u_cpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cpl_ready_vec),
      .grant_o  (cpl_grant),
      .advance_i(cpl_state_q == CplIdle && cpl_ram_free && ram_re)
  );

  always_comb begin
    cpl_idx = '0;
    for (int i = 0; i < Slots; i++) begin
      if (cpl_grant[i]) begin
        cpl_idx = SlotIdxWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_state_q <= CplIdle;
      cpl_idx_q   <= '0;
    end else begin
      unique case (cpl_state_q)
        CplIdle: begin
          if (cpl_ram_free && ram_re) begin
            cpl_state_q <= CplRead;
            cpl_idx_q   <= cpl_idx;
          end
        end
        CplRead: cpl_state_q <= CplOut;
        default: begin
          if (cpl_ready_i) begin
            cpl_state_q <= CplIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_state_q == CplRead) begin
      cpl_q.dst <= '{tile: tile_id_i, core: CoreIdxWidth'(32'(cpl_idx_q) / CoreSlots)};
      cpl_q.slot <= SlotWidth'(32'(cpl_idx_q) % CoreSlots);
      cpl_q.opcode <= ram_rdata.opcode;
      cpl_q.status  <= (exp_err_q[32'(cpl_idx_q)/CoreSlots][32'(cpl_idx_q)%CoreSlots]
                        && ram_rdata.status == ST_OK) ? ST_MEM_ERROR : ram_rdata.status;
      cpl_q.result0 <= ram_rdata.result0;
      cpl_q.result1 <= ram_rdata.result1;
    end
  end

  assign cpl_valid_o = cpl_state_q == CplOut;
  assign cpl_o       = cpl_q;

  // Launch errors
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
        addr:
        (
        err_code == ERR_LAUNCH_RIGHTS
        ) ?
        launch_cmd_q.operand0[GlobalAddrWidth-1:0]
        :
        launch_cmd_q.handle
    };
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // Burst size, the upper protection bits and most of the configuration are not used here
  logic unused_inputs;
  assign unused_inputs = ^{s_axi_awsize_i, s_axi_arsize_i, s_axi_awprot_i[2:1],
                           s_axi_arprot_i[2:1], expect_done_i.bytes, cfg_i, launch_word,
                           wr_req_q.len, rd_req_q.len};

  // Assertions
  `ALN_ASSERT(ResultToBusySlot_A,
              ram_we |-> busy_q[result_i.dst.core[CoreWidth-1:0]][result_i.slot])
  `ALN_ASSERT(LaunchFifoNoOverflow_A, (fifo_push & fifo_full) == '0)
  `ALN_ASSERT(RamNoReadWriteClash_A, !(ram_re && ram_we && ram_raddr == ram_waddr))
  `ALN_ASSERT_STABLE(RStable_A, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rid_o, s_axi_rdata_o,
                                                                 s_axi_rresp_o, s_axi_rlast_o})
  `ALN_ASSERT_STABLE(BStable_A, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `ALN_ASSERT_STABLE(CplStable_A, cpl_valid_o, cpl_ready_i, cpl_o)
  `ALN_ASSERT(ExpectDoneExpected_A,
              expect_done_valid_i |-> (|exp_wait_q[expect_done_i.core[CoreWidth-1:0]]))
  `ALN_ASSERT_KNOWN(CmdValidKnown_A, cmd_valid_o)
  `ALN_COVER(HeldReadWithOthers_C, (rd_held & rd_valid_q) != '0 && s_axi_rvalid_o)

endmodule
