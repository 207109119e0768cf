// Core front end, read side: slot state, results, held sync reads and async completions
//
// Every accepted read burst takes an entry of a small table and bursts are served one at a time,
// in order per ID. A burst that reaches PG_SYNC_STATUS of a core whose sync command is in flight
// stays in the table until the command completes, while bursts with other IDs go ahead. RESULTs
// land in a per-slot result RAM, and a slot completes once its RESULT and, for a DEQ whose RESULT
// has pushed set, its expect_done are in. A DEQ whose RESULT has pushed clear cancels its
// expectation instead. A RESULT or expect_done for a slot that is not waiting for it is left over
// from before a reset, so we drop it and report it for the error log.
module aln_core_fe_read
  import aln_pkg::*;
  import aln_core_fe_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,

    // AXI read channels
    input  logic [  SubIdWidth-1:0] s_axi_arid_i,
    input  logic [SubAddrWidth-1:0] s_axi_araddr_i,
    input  logic [             7:0] s_axi_arlen_i,
    input  logic [             1:0] s_axi_arburst_i,
    input  logic                    s_axi_arprot0_i,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    output logic [  SubIdWidth-1:0] s_axi_rid_o,
    output logic [            63:0] s_axi_rdata_o,
    output logic [             1:0] s_axi_rresp_o,
    output logic                    s_axi_rlast_o,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,

    // Slot state
    input  fe_slot_vec_t busy_set_i,
    input  fe_slot_vec_t launch_deq_i,
    input  fe_slot_vec_t cancel_done_i,
    output fe_slot_vec_t busy_o,
    output fe_slot_vec_t cancel_o,

    // Staging registers
    input fe_stage_t stage_handle_i,
    input fe_stage_t stage_op0_i,
    input fe_stage_t stage_op1_i,
    input fe_stage_t stage_op2_i,

    // Results and payload completions
    input logic             result_valid_i,
    input aln_result_t      result_i,
    input logic             expect_done_valid_i,
    input aln_expect_done_t expect_done_i,

    // Async completions
    output logic                                        cpl_valid_o,
    output aln_result_t                                 cpl_o,
    input  logic                                        cpl_ready_i,
    input  logic        [LocalCores-1:0][AsyncTags-1:0] cpl_free_i,

    // Register block
    output logic        reg_req_valid_o,
    output logic [15:0] reg_req_addr_o,
    input  logic        reg_req_ready_i,
    input  logic        reg_rsp_valid_i,
    input  logic [63:0] reg_rsp_rdata_i,
    input  logic        reg_rsp_error_i,

    output logic     stale_valid_o,
    output aln_err_t stale_o
);

  `include "aln_assert.svh"

  localparam int unsigned ReadEntries = 16;
  localparam int unsigned ReadIdxWidth = $clog2(ReadEntries);
  localparam int unsigned WordWidth = OffsetWidth - 3;
  localparam logic [WordWidth-1:0] StatusWord = PG_SYNC_STATUS[OffsetWidth-1:3];

  typedef struct packed {
    aln_opcode_e opcode;
    aln_status_e status;
    logic [63:0] result0;
    logic [63:0] result1;
  } slot_result_t;

  typedef enum logic [2:0] {
    RdIdle,
    RdBeat,
    RdReg,
    RdRam,
    RdOut
  } rd_state_e;

  function automatic logic [FeSlotIdxWidth-1:0] slot_index(logic [FeCoreWidth-1:0] core,
                                                           logic [SlotWidth-1:0] slot);
    return FeSlotIdxWidth'({core, 3'b000}) + FeSlotIdxWidth'(core) + FeSlotIdxWidth'(slot);
  endfunction

  // A burst reaches the status register when one of its beats lands on it
  function automatic logic reaches_status(logic [WordWidth-1:0] word, logic [7:0] len, logic fixed);
    if (fixed) begin
      return word == StatusWord;
    end
    return word <= StatusWord
           && (WordWidth + 1)'(word) + (WordWidth + 1)'(len) >= (WordWidth + 1)'(StatusWord);
  endfunction

  // Slot state
  fe_slot_vec_t busy_q, res_got_q, exp_wait_q, exp_err_q, cancel_q, handed_q;
  fe_slot_vec_t busy_clr, res_set, exp_done_set, complete;
  logic result_local, result_wanted, expect_local, expect_wanted;
  logic [FeCoreWidth-1:0] result_core, expect_core;
  logic stale_valid_q;
  aln_err_t stale_q;
  logic [LocalCores-1:0] sync_written_q;

  // Result RAM
  logic ram_we, ram_re;
  logic [FeSlotIdxWidth-1:0] ram_waddr, ram_raddr;
  slot_result_t ram_wdata, ram_rdata;

  // Read table and beats
  logic [ReadEntries-1:0] rd_valid_q, rd_status_q;
  fe_axi_req_t [ReadEntries-1:0] rd_entry_q;
  logic [ReadEntries-1:0][ReadEntries-1:0] rd_dep_q;
  logic [ReadEntries-1:0] rd_eligible, rd_grant, rd_held, rd_retire;
  logic [ReadIdxWidth-1:0] rd_alloc_idx, rd_grant_idx;
  rd_state_e rd_state_q;
  logic [ReadIdxWidth-1:0] rd_idx_q;
  fe_axi_req_t rd_req_q;
  logic [SubAddrWidth-1:0] rd_addr_q;
  logic [7:0] rd_left_q;
  logic [PageWidth-1:0] rd_page;
  logic [OffsetWidth-1:0] rd_offset;
  logic [FeCoreWidth-1:0] rd_core;
  fe_access_e rd_access;
  logic rd_sync_valid_q;
  logic rd_free_sync_q;
  logic rlast_q;
  logic [63:0] rdata_q;
  logic [1:0] rresp_q;
  logic rd_reg_sent_q;
  logic rd_ram_conflict;

  // Completions
  localparam int unsigned CplDepth = 2;
  logic cpl_issue, cpl_read_q, cpl_room, cpl_empty, cpl_pop;
  logic [$clog2(CplDepth+1)-1:0] cpl_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cpl_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FeSlots-1:0] cpl_ready_vec, cpl_grant;
  logic [FeSlotIdxWidth-1:0] cpl_idx;
  logic [FeCoreWidth-1:0] cpl_core, cpl_core_q;
  logic [SlotWidth-1:0] cpl_slot, cpl_slot_q;
  aln_result_t cpl_entry;
  logic cpl_ram_free;

  // Slot completion
  always_comb begin
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < CoreSlots; s++) begin
        complete[c][s] = busy_q[c][s] && res_got_q[c][s] && !exp_wait_q[c][s] && !cancel_q[c][s];
      end
    end
  end

  // Results of local cores go into the result RAM, if their slot is waiting for one
  assign result_core = result_i.dst.core[FeCoreWidth-1:0];
  assign result_local = result_valid_i && 32'(result_i.dst.core) < LocalCores;
  assign result_wanted = 32'(result_i.slot) < CoreSlots && busy_q[result_core][result_i.slot]
                         && !res_got_q[result_core][result_i.slot];
  assign ram_we = result_local && result_wanted;
  assign ram_waddr = slot_index(result_core, result_i.slot);
  assign ram_wdata = '{
          opcode: result_i.opcode,
          status: result_i.status,
          result0: result_i.result0,
          result1: result_i.result1
      };

  aln_ram_1r1w #(
      .Width($bits(slot_result_t)),
      .Depth(FeSlots)
  ) u_result_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // The result RAM is not reset, so a sync slot reads zero until its first result since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_written_q <= '0;
    end else if (ram_we && 32'(result_i.slot) == SyncSlot) begin
      sync_written_q[result_core] <= 1'b1;
    end
  end

  always_comb begin
    res_set      = '0;
    exp_done_set = '0;
    if (ram_we) begin
      res_set[result_core][result_i.slot] = 1'b1;
    end
    if (expect_local && expect_wanted) begin
      exp_done_set[expect_core][expect_done_i.slot] = 1'b1;
    end
  end

  assign expect_core = expect_done_i.core[FeCoreWidth-1:0];
  assign expect_local = expect_done_valid_i && 32'(expect_done_i.core) < LocalCores;
  assign expect_wanted = 32'(expect_done_i.slot) < CoreSlots
                         && busy_q[expect_core][expect_done_i.slot]
                         && exp_wait_q[expect_core][expect_done_i.slot];

  // Stale completions, one report per cycle with the RESULT first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_valid_q <= 1'b0;
    end else begin
      stale_valid_q <= (result_local && !result_wanted) || (expect_local && !expect_wanted);
    end
  end

  always_ff @(posedge clk_i) begin
    stale_q        <= '0;
    stale_q.code   <= ERR_BAD_PACKET;
    stale_q.src    <= '{tile: tile_id_i, core: result_i.dst.core};
    stale_q.opcode <= result_i.opcode;
    if (!(result_local && !result_wanted)) begin
      stale_q.src.core <= expect_done_i.core;
      stale_q.opcode   <= OP_DEQ;
    end
  end

  assign stale_valid_o = stale_valid_q;
  assign stale_o       = stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      res_got_q  <= '0;
      exp_wait_q <= '0;
      exp_err_q  <= '0;
      cancel_q   <= '0;
      handed_q   <= '0;
    end else begin
      for (int c = 0; c < LocalCores; c++) begin
        for (int s = 0; s < CoreSlots; s++) begin
          if (busy_set_i[c][s]) begin
            busy_q[c][s]     <= 1'b1;
            res_got_q[c][s]  <= 1'b0;
            exp_wait_q[c][s] <= launch_deq_i[c][s];
            exp_err_q[c][s]  <= 1'b0;
            cancel_q[c][s]   <= 1'b0;
            handed_q[c][s]   <= 1'b0;
          end else if (busy_clr[c][s]) begin
            busy_q[c][s] <= 1'b0;
          end
          if (res_set[c][s]) begin
            res_got_q[c][s] <= 1'b1;
            if (exp_wait_q[c][s] && !result_i.pushed) begin
              cancel_q[c][s] <= 1'b1;
            end
          end
          if (exp_done_set[c][s]) begin
            exp_wait_q[c][s] <= 1'b0;
            exp_err_q[c][s]  <= expect_done_i.error;
          end
          // An async tag stays busy after its completion is handed over, until the entry is
          // written or dropped
          if (cpl_issue && c == int'(cpl_core) && s == int'(cpl_slot)) begin
            handed_q[c][s] <= 1'b1;
          end
          if (cancel_done_i[c][s]) begin
            cancel_q[c][s]   <= 1'b0;
            exp_wait_q[c][s] <= 1'b0;
          end
        end
      end
    end
  end

  assign busy_o   = busy_q;
  assign cancel_o = cancel_q;

  // Read table
  always_comb begin
    rd_alloc_idx = '0;
    for (int e = ReadEntries - 1; e >= 0; e--) begin
      if (!rd_valid_q[e]) begin
        rd_alloc_idx = ReadIdxWidth'(e);
      end
    end
  end

  // Gated by the reset itself so that no burst is taken while the table is held in reset
  assign s_axi_arready_o = rst_ni && !(&rd_valid_q);

  for (genvar e = 0; e < ReadEntries; e++) begin : gen_read_entry
    logic [PageWidth-1:0] page;

    assign page = rd_entry_q[e].addr[OffsetWidth+:PageWidth];
    assign rd_held[e] = rd_status_q[e] && 32'(page) < LocalCores
                        && busy_q[FeCoreWidth'(page)][SyncSlot]
                        && !complete[FeCoreWidth'(page)][SyncSlot];
    assign rd_eligible[e] = rd_valid_q[e] && (rd_dep_q[e] & rd_valid_q) == '0 && !rd_held[e]
                            && !(rd_state_q != RdIdle && rd_idx_q == ReadIdxWidth'(e));

    `ALN_ASSERT(DepOnLiveEntries_A, rd_valid_q[e] |-> (rd_dep_q[e] & ~rd_valid_q) == '0)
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

  aln_onehot_index #(
      .Width(ReadEntries)
  ) u_grant_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(rd_grant),
      .index_o (rd_grant_idx)
  );

  // Read beats
  assign rd_page = rd_addr_q[OffsetWidth+:PageWidth];
  assign rd_offset = {rd_addr_q[OffsetWidth-1:3], 3'b000};
  assign rd_core = FeCoreWidth'(rd_page);
  assign rd_access = fe_classify(rd_addr_q, rd_req_q.priv);

  assign rd_ram_conflict = ram_we && ram_waddr == slot_index(rd_core, SlotWidth'(SyncSlot));
  assign cpl_ram_free = !(rd_state_q == RdBeat && rd_access == AccessLocal
                          && (rd_offset == PG_SYNC_STATUS || rd_offset == PG_SYNC_RESULT0
                              || rd_offset == PG_SYNC_RESULT1));

  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = slot_index(rd_core, SlotWidth'(SyncSlot));
    if (!cpl_ram_free) begin
      ram_re = !rd_ram_conflict;
    end else if (cpl_issue) begin
      ram_re    = 1'b1;
      ram_raddr = cpl_idx;
    end
  end

  always_comb begin
    busy_clr = '0;
    if (rd_state_q == RdOut && s_axi_rready_i && rlast_q && rd_free_sync_q) begin
      busy_clr[FeCoreWidth'(rd_req_q.addr[OffsetWidth+:PageWidth])][SyncSlot] = 1'b1;
    end
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < AsyncTags; s++) begin
        if (cpl_free_i[c][s]) busy_clr[c][s] = 1'b1;
      end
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

  // An entry that retires leaves the dependency rows, or a younger read of its ID that takes its
  // place later would hold up the reads that were waiting for the old one
  always_comb begin
    rd_retire = '0;
    if (rd_state_q == RdOut && s_axi_rready_i && rlast_q) begin
      rd_retire[rd_idx_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ReadEntries; e++) begin
      rd_dep_q[e] <= rd_dep_q[e] & ~rd_retire;
    end
    if (s_axi_arvalid_i && s_axi_arready_o) begin
      rd_entry_q[rd_alloc_idx] <= '{
          id: s_axi_arid_i,
          addr: s_axi_araddr_i,
          len: s_axi_arlen_i,
          fixed: s_axi_arburst_i == 2'b00,
          priv: s_axi_arprot0_i
      };
      rd_status_q[rd_alloc_idx] <= reaches_status(
          s_axi_araddr_i[OffsetWidth-1:3], s_axi_arlen_i, s_axi_arburst_i == 2'b00
      );
      for (int e = 0; e < ReadEntries; e++) begin
        rd_dep_q[rd_alloc_idx][e] <= rd_valid_q[e] && !rd_retire[e]
                                     && rd_entry_q[e].id == s_axi_arid_i;
      end
    end
  end

  // Read data of the beat
  always_ff @(posedge clk_i) begin
    if (rd_state_q == RdBeat) begin
      rdata_q <= '0;
      unique case (rd_offset)
        PG_HANDLE: rdata_q <= stage_handle_i[rd_core];
        PG_OPERAND0: rdata_q <= stage_op0_i[rd_core];
        PG_OPERAND1: rdata_q <= stage_op1_i[rd_core];
        PG_OPERAND2: rdata_q <= stage_op2_i[rd_core];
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
            rdata_q[3:0] <= (exp_err_q[rd_core][SyncSlot] && ram_rdata.status == ST_OK)
                            ? ST_MEM_ERROR : ram_rdata.status;
          end
        end
        PG_SYNC_RESULT0: if (sync_written_q[rd_core]) rdata_q <= ram_rdata.result0;
        default: if (sync_written_q[rd_core]) rdata_q <= ram_rdata.result1;
      endcase
    end
    if (rd_state_q == RdReg && reg_rsp_valid_i) begin
      rdata_q <= reg_rsp_rdata_i;
    end
  end

  assign s_axi_rvalid_o  = rd_state_q == RdOut;
  assign s_axi_rid_o     = rd_req_q.id;
  assign s_axi_rdata_o   = rdata_q;
  assign s_axi_rresp_o   = rresp_q;
  assign s_axi_rlast_o   = rlast_q;

  assign reg_req_valid_o = rd_state_q == RdReg && !rd_reg_sent_q;
  assign reg_req_addr_o  = {rd_page, rd_offset};

  // Async completions
  logic free_unhanded;

  always_comb begin
    free_unhanded = 1'b0;
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < AsyncTags; s++) begin
        if (cpl_free_i[c][s] && !(busy_q[c][s] && handed_q[c][s])) free_unhanded = 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < CoreSlots; s++) begin
        cpl_ready_vec[c*CoreSlots+s] = (s < AsyncTags) && complete[c][s] && !handed_q[c][s];
      end
    end
  end

  aln_rr_arb #(
      .Width(FeSlots)
  ) u_cpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cpl_ready_vec),
      .grant_o  (cpl_grant),
      .advance_i(cpl_issue)
  );

  always_comb begin
    cpl_core = '0;
    cpl_slot = '0;
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < AsyncTags; s++) begin
        if (cpl_grant[c*CoreSlots+s]) begin
          cpl_core = FeCoreWidth'(c);
          cpl_slot = SlotWidth'(s);
        end
      end
    end
  end

  assign cpl_idx = slot_index(cpl_core, cpl_slot);

  // One RAM read a cycle while the queue towards the notification unit has room, counting the
  // read in flight and the entry leaving in this cycle
  assign cpl_pop = !cpl_empty && cpl_ready_i;
  assign cpl_room = 32'(cpl_count) + 32'(cpl_read_q) - 32'(cpl_pop) < CplDepth;
  assign cpl_issue = cpl_ram_free && cpl_ready_vec != '0 && cpl_room
                     && !(ram_we && ram_waddr == cpl_idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_read_q <= 1'b0;
      cpl_core_q <= '0;
      cpl_slot_q <= '0;
    end else begin
      cpl_read_q <= cpl_issue;
      if (cpl_issue) begin
        cpl_core_q <= cpl_core;
        cpl_slot_q <= cpl_slot;
      end
    end
  end

  always_comb begin
    cpl_entry = '0;
    cpl_entry.dst = '{tile: tile_id_i, core: CoreIdxWidth'(cpl_core_q)};
    cpl_entry.slot = cpl_slot_q;
    cpl_entry.opcode = ram_rdata.opcode;
    cpl_entry.status = (exp_err_q[cpl_core_q][cpl_slot_q] && ram_rdata.status == ST_OK)
                       ? ST_MEM_ERROR : ram_rdata.status;
    cpl_entry.result0 = ram_rdata.result0;
    cpl_entry.result1 = ram_rdata.result1;
  end

  aln_fifo #(
      .Width($bits(aln_result_t)),
      .Depth(CplDepth)
  ) u_cpl_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cpl_read_q),
      .data_i (cpl_entry),
      .full_o (cpl_full),
      .pop_i  (cpl_pop),
      .data_o (cpl_o),
      .empty_o(cpl_empty),
      .count_o(cpl_count)
  );

  assign cpl_valid_o = !cpl_empty;

  // Payload byte counts are checked by the mover, not here
  logic unused_inputs;
  assign unused_inputs = ^{expect_done_i.bytes, rd_req_q.len};

  // Assertions
  `ALN_ASSERT(ResultToBusySlot_A, ram_we |-> busy_q[result_core][result_i.slot])
  `ALN_ASSERT(RamNoReadWriteClash_A, !(ram_re && ram_we && ram_raddr == ram_waddr))
  `ALN_ASSERT(ExpectDoneExpected_A, (exp_done_set & ~exp_wait_q) == '0)
  `ALN_COVER(StaleResult_C, result_local && !result_wanted)
  `ALN_COVER(StaleExpectDone_C, expect_local && !expect_wanted)
  `ALN_COVER(FailedDeqWaitsForBytes_C,
             (res_set & exp_wait_q) != '0 && result_i.pushed && result_i.status != ST_OK)
  `ALN_ASSERT(
      SyncFreedOnlyWhenComplete_A,
      rd_state_q == RdOut && s_axi_rready_i && rlast_q && rd_free_sync_q |-> complete[FeCoreWidth'(rd_req_q.addr[OffsetWidth+:PageWidth])][SyncSlot])
  `ALN_ASSERT(HeldNeverServed_A, rd_state_q == RdIdle && rd_grant != '0 |-> !rd_held[rd_grant_idx])
  `ALN_ASSERT_STABLE(RStable_A, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rid_o, s_axi_rdata_o,
                                                                 s_axi_rresp_o, s_axi_rlast_o})
  `ALN_ASSERT_STABLE(CplStable_A, cpl_valid_o, cpl_ready_i, cpl_o)
  `ALN_ASSERT(CplFreeHanded_A, !free_unhanded)
  `ALN_ASSERT(CplQueueRoom_A, cpl_read_q |-> !cpl_full || cpl_pop)
  `ALN_ASSERT_KNOWN(RValidKnown_A, s_axi_rvalid_o)
  `ALN_COVER(HeldReadWithOthers_C, (rd_held & rd_valid_q) != '0 && s_axi_rvalid_o)
  `ALN_COVER(
      HeldBurstFromBelow_C,
      rd_state_q == RdRam && rd_offset == PG_SYNC_STATUS && rd_req_q.addr[OffsetWidth-1:0] < PG_SYNC_STATUS && rd_sync_valid_q)

endmodule
