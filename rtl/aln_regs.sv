// Configuration registers, error log and per-domain counters
//
// One register access is served at a time. A request is taken into a holding register, writes
// take effect in the next cycle, and reads go through a two-stage mux, so the response comes three
// cycles after the request is accepted. Error pulses from every unit are parked in one holding
// register per source and copied into the log one per cycle, so several pulses in one cycle are
// all kept. A pulse that finds its holding register still full is counted as an overflow.
module aln_regs
  import aln_pkg::*;
#(
    // Narrower counters only let a testbench reach the wrap
    parameter int unsigned CounterBits = CounterWidth
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                req_valid_i,
    input  logic                                req_write_i,
    input  logic         [          15:0]       req_addr_i,
    input  logic         [          63:0]       req_wdata_i,
    output logic                                req_ready_o,
    output logic                                rsp_valid_o,
    output logic         [          63:0]       rsp_rdata_o,
    output logic                                rsp_error_o,
    output aln_cfg_t                            cfg_o,
    output logic         [LocalCores-1:0][31:0] cq_head_o,
    input  logic         [LocalCores-1:0][31:0] cq_tail_i,
    input  logic         [ErrSources-1:0]       err_valid_i,
    input  aln_err_t     [ErrSources-1:0]       err_i,
    output logic         [ErrSources-1:0]       err_ready_o,
    input  aln_lost_t                           err_lost_i,
    output logic                                err_pending_o,
    input  logic                                wm_drop_i,
    input  aln_dom_evt_t                        dom_evt_i,
    input  aln_dom_occ_t                        occupancy_i
);

  `include "aln_assert.svh"

  localparam int unsigned Windows = Domains * WindowsPerDomain;
  localparam int unsigned WindowIdxWidth = $clog2(Windows);
  localparam int unsigned LogIdxWidth = $clog2(ErrorLogDepth);
  localparam int unsigned SourceIdxWidth = $clog2(ErrSources);
  localparam int unsigned OverflowWidth = 32;
  localparam int unsigned DropCountWidth = 32;
  localparam int unsigned OccWidth = OtIdxWidth + 1;
  localparam int unsigned QuotaRegWidth = 8;
  localparam int unsigned SumLowWidth = 8;

  typedef enum logic [2:0] {
    READ_ZERO,
    READ_MISC,
    READ_WINDOW,
    READ_LOG,
    READ_COUNTER
  } read_sel_e;

  // Request holding register
  logic busy_q, stage1_q, stage2_q;
  logic write_q;
  logic [3:0] page_q;
  logic [11:0] offset_q;
  logic [63:0] wdata_q;
  logic take;

  // Requests are taken from the cycle after reset ends
  logic active_q;

  assign req_ready_o = active_q && !busy_q;
  assign take = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      busy_q   <= 1'b0;
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
      write_q  <= 1'b0;
      page_q   <= '0;
      offset_q <= '0;
      wdata_q  <= '0;
    end else begin
      active_q <= 1'b1;
      stage1_q <= take;
      stage2_q <= stage1_q;
      if (take) begin
        busy_q   <= 1'b1;
        write_q  <= req_write_i;
        page_q   <= req_addr_i[15:12];
        offset_q <= req_addr_i[11:0];
        wdata_q  <= req_wdata_i;
      end else if (stage2_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Address decode
  logic on_priv, on_window, on_core;
  logic [2:0] core_sel;
  logic [WindowIdxWidth-1:0] window_sel;
  logic window_in_range;
  logic [LogIdxWidth-1:0] record_sel;
  aln_domain_t counter_domain;
  logic counter_in_range;
  logic in_log, in_counters, in_cq_base, in_cq_cfg;

  always_comb begin
    on_priv = (page_q == 4'(PrivPage));
    on_window = (page_q == 4'(WindowPage));
    on_core = (page_q < 4'(LocalCores));
    core_sel = page_q[2:0];
    window_sel = offset_q[5+:WindowIdxWidth];
    window_in_range = (32'(offset_q[11:5]) < Windows);
    record_sel = offset_q[4+:LogIdxWidth];
    counter_domain = offset_q[9:6];
    counter_in_range = (32'(counter_domain) < Domains) && (offset_q[5:3] <= 3'd4);
    in_cq_base = (offset_q[11:6] == PRIV_CQ_BASE[11:6]);
    in_cq_cfg = (offset_q[11:6] == PRIV_CQ_CFG[11:6]);
    in_log = (offset_q[11:8] == PRIV_ERR_LOG[11:8]);
    in_counters = (offset_q[11:10] == PRIV_COUNTERS[11:10]);
  end

  // Configuration registers
  aln_window_t [Domains-1:0][WindowsPerDomain-1:0] window_q;
  logic [Domains-1:0][WeightWidth-1:0] weight_q;
  logic [Domains-1:0][QuotaRegWidth-1:0] quota_q;
  aln_domain_t [LocalCores-1:0] core_domain_q;
  logic [MemRequesters-1:0][WeightWidth-1:0] mem_share_q;
  logic [15:0] grant_budget_q;
  aln_gaddr_t scratch_base_q;
  logic [31:0] scratch_bytes_q;
  aln_cq_cfg_t [LocalCores-1:0] cq_q;
  logic [LocalCores-1:0] error_irq_core_q;
  logic [LocalCores-1:0][31:0] cq_head_q;
  logic write_now, clear_counters, clear_log;

  assign write_now = stage1_q && write_q;
  assign clear_counters = write_now && on_priv && offset_q == PRIV_CTRL && wdata_q[8];
  assign clear_log = write_now && on_priv && offset_q == PRIV_ERR_CLEAR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 0; d < Domains; d++) begin
        window_q[d] <= '0;
      end
      weight_q         <= '0;
      quota_q          <= '0;
      core_domain_q    <= '0;
      mem_share_q      <= '0;
      grant_budget_q   <= '0;
      scratch_base_q   <= '0;
      scratch_bytes_q  <= '0;
      cq_q             <= '0;
      error_irq_core_q <= '0;
      cq_head_q        <= '0;
    end else if (write_now) begin
      if (on_core && offset_q == PG_CQ_HEAD) begin
        cq_head_q[core_sel] <= wdata_q[31:0];
      end

      if (on_window && window_in_range) begin
        for (int unsigned d = 0; d < Domains; d++) begin
          for (int unsigned w = 0; w < WindowsPerDomain; w++) begin
            if (window_sel == WindowIdxWidth'(d * WindowsPerDomain + w)) begin
              unique case (offset_q[4:3])
                2'd0: window_q[d][w].base <= wdata_q[GlobalAddrWidth-1:0];
                2'd1: window_q[d][w].limit <= wdata_q[GlobalAddrWidth-1:0];
                2'd2: window_q[d][w].rights <= wdata_q[$bits(aln_rights_t)-1:0];
                default: ;
              endcase
            end
          end
        end
      end

      if (on_priv) begin
        unique case (offset_q)
          PRIV_CORE_DOMAIN: core_domain_q <= wdata_q[$bits(core_domain_q)-1:0];
          PRIV_DOM_WEIGHT: weight_q <= wdata_q[$bits(weight_q)-1:0];
          PRIV_DOM_QUOTA: begin
            for (int unsigned d = 0; d < Domains && d < 8; d++) begin
              quota_q[d] <= wdata_q[8*d+:8];
            end
          end
          PRIV_DOM_QUOTA + 12'h008: begin
            for (int unsigned d = 8; d < Domains; d++) begin
              quota_q[d] <= wdata_q[8*(d-8)+:8];
            end
          end
          PRIV_MEM_SHARE: mem_share_q <= wdata_q[$bits(mem_share_q)-1:0];
          PRIV_GRANT_BUDGET: grant_budget_q <= wdata_q[15:0];
          PRIV_SCRATCH_BASE: scratch_base_q <= wdata_q[GlobalAddrWidth-1:0];
          PRIV_SCRATCH_SIZE: scratch_bytes_q <= wdata_q[31:0];
          PRIV_CTRL: error_irq_core_q <= wdata_q[LocalCores-1:0];
          default: ;
        endcase
        if (in_cq_base) cq_q[offset_q[5:3]].base <= {wdata_q[MemAddrWidth-1:4], 4'b0000};
        if (in_cq_cfg) begin
          cq_q[offset_q[5:3]].enable       <= wdata_q[32];
          cq_q[offset_q[5:3]].coal_timeout <= wdata_q[31:16];
          cq_q[offset_q[5:3]].coal_count   <= wdata_q[15:8];
          cq_q[offset_q[5:3]].size_log2    <= wdata_q[4:0];
        end
      end
    end
  end

  // Quotas above the table size saturate
  always_comb begin
    cfg_o.window = window_q;
    cfg_o.weight = weight_q;
    for (int unsigned d = 0; d < Domains; d++) begin
      cfg_o.quota[d] = (quota_q[d] > QuotaRegWidth'((1 << QuotaWidth) - 1)) ? '1
                       : quota_q[d][QuotaWidth-1:0];
    end
    cfg_o.core_domain = core_domain_q;
    cfg_o.mem_share = mem_share_q;
    cfg_o.grant_budget = grant_budget_q;
    cfg_o.scratch_base = scratch_base_q;
    cfg_o.scratch_bytes = scratch_bytes_q;
    cfg_o.cq = cq_q;
    cfg_o.error_irq_core = error_irq_core_q;
  end

  assign cq_head_o = cq_head_q;

  // Error intake, one holding register per source
  logic [ErrSources-1:0] hold_valid_q;
  aln_err_t [ErrSources-1:0] hold_q;
  logic [SourceIdxWidth-1:0] hold_last_q;
  logic [ErrSources-1:0] hold_after;
  logic hold_take;
  logic [SourceIdxWidth-1:0] hold_pick;
  logic [ErrSources-1:0] lost_pulses;
  logic [ErrSources-1:0] hold_taken;

  always_comb begin
    hold_pick = '0;
    for (int s = ErrSources - 1; s >= 0; s--) begin
      hold_after[s] = hold_valid_q[s] && (SourceIdxWidth'(s) > hold_last_q);
      if (hold_valid_q[s]) hold_pick = SourceIdxWidth'(s);
    end
    for (int s = ErrSources - 1; s >= 0; s--) begin
      if (hold_after[s]) hold_pick = SourceIdxWidth'(s);
    end
    hold_take   = |hold_valid_q;
    hold_taken  = ErrSources'(hold_take) << hold_pick;

    lost_pulses = err_valid_i & hold_valid_q & ~hold_taken;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_q       <= '0;
      hold_last_q  <= '0;
    end else begin
      if (hold_take) begin
        hold_valid_q[hold_pick] <= 1'b0;
        hold_last_q <= hold_pick;
      end
      for (int unsigned s = 0; s < ErrSources; s++) begin
        if (err_valid_i[s] && (!hold_valid_q[s] || (hold_take && hold_pick == SourceIdxWidth'(s)))) begin
          hold_valid_q[s] <= 1'b1;
          hold_q[s] <= err_i[s];
        end
      end
    end
  end

  // A source that must never lose a record sends one only while its holding register is empty
  assign err_ready_o = ~hold_valid_q;

  // Error log, the oldest records kept
  aln_err_t [ErrorLogDepth-1:0] log_q;
  logic [LogIdxWidth:0] log_count_q;
  logic [OverflowWidth-1:0] overflow_q;
  logic log_full;
  logic [OverflowWidth:0] overflow_next;
  logic [ErrSources-1:0] lost_pulses_q;
  aln_lost_t err_lost_q;
  logic [SourceIdxWidth:0] dropped;
  logic [DropCountWidth-1:0] event_drops_q;

  assign log_full = (log_count_q == (LogIdxWidth + 1)'(ErrorLogDepth));

  // The error inputs leave little time inside the unit, so the pulses lost at the holding registers
  // are registered as they are and counted into the overflow a cycle later. A lost pulse then shows
  // in ERR_STATUS in the same cycle as a record taken while the log is full. Records that the
  // payload mover could not queue count like lost pulses.
  assign dropped = (SourceIdxWidth + 1)'($countones(lost_pulses_q));

  assign overflow_next = (OverflowWidth + 1)'(overflow_q) + (OverflowWidth + 1)'(dropped)
      + (OverflowWidth + 1)'(hold_take && log_full) + (OverflowWidth + 1)'(err_lost_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q         <= '0;
      log_count_q   <= '0;
      overflow_q    <= '0;
      lost_pulses_q <= '0;
      err_lost_q    <= '0;
    end else if (clear_log) begin
      log_count_q   <= '0;
      overflow_q    <= '0;
      lost_pulses_q <= '0;
      err_lost_q    <= '0;
    end else begin
      if (hold_take && !log_full) begin
        log_q[LogIdxWidth'(log_count_q)] <= hold_q[hold_pick];
        log_count_q <= log_count_q + 1'b1;
      end
      lost_pulses_q <= lost_pulses;
      err_lost_q    <= err_lost_i;
      // The overflow and event drop counts saturate
      overflow_q <= overflow_next[OverflowWidth] ? '1 : overflow_next[OverflowWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_drops_q <= '0;
    end else if (clear_log) begin
      event_drops_q <= '0;
    end else if (wm_drop_i && event_drops_q != '1) begin
      event_drops_q <= event_drops_q + 1'b1;
    end
  end

  assign err_pending_o = (log_count_q != '0);

  // Per-domain counters, which wrap
  aln_dom_evt_t evt_q;
  aln_dom_occ_t occ_q;
  logic [Domains-1:0][CounterBits-1:0] grants_q, parked_q, waits_q, occ_sum_q;
  logic [Domains-1:0][ OccWidth-1:0] peak_q;
  logic [Domains-1:0][SumLowWidth:0] sum_low;

  always_comb begin
    for (int unsigned d = 0; d < Domains; d++) begin
      sum_low[d] = (SumLowWidth + 1)'(occ_sum_q[d][SumLowWidth-1:0]) + (SumLowWidth + 1)'(occ_q[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q     <= '0;
      occ_q     <= '0;
      grants_q  <= '0;
      parked_q  <= '0;
      waits_q   <= '0;
      occ_sum_q <= '0;
      peak_q    <= '0;
    end else begin
      evt_q <= dom_evt_i;
      occ_q <= occupancy_i;
      for (int unsigned d = 0; d < Domains; d++) begin
        if (clear_counters) begin
          grants_q[d]  <= '0;
          parked_q[d]  <= '0;
          waits_q[d]   <= '0;
          occ_sum_q[d] <= '0;
          peak_q[d]    <= occupancy_i[d];
        end else begin
          grants_q[d] <= grants_q[d] + CounterBits'(evt_q.grant[d]);
          parked_q[d] <= parked_q[d] + CounterBits'(evt_q.park[d]);
          waits_q[d] <= waits_q[d] + CounterBits'(evt_q.waiting[d]);
          occ_sum_q[d] <= {
            occ_sum_q[d][CounterBits-1:SumLowWidth]
                           + (CounterBits - SumLowWidth)'(sum_low[d][SumLowWidth]),
            sum_low[d][SumLowWidth-1:0]
          };
          // Peak takes the same sample as occ_q, so a read never finds current above peak
          if (occupancy_i[d] > peak_q[d]) peak_q[d] <= occupancy_i[d];
        end
      end
    end
  end

  // Read, first stage
  read_sel_e sel_d, sel_q;
  logic [63:0] misc_d, misc_q;
  aln_window_t win_d, win_q;
  logic [1:0] win_field_q;
  aln_err_t rec_d, rec_q;
  logic rec_word_q;
  logic [4:0][63:0] ctr_d;
  logic [63:0] ctr_pick_d, ctr_q;
  logic [2:0] ctr_field;

  // Offsets past the last counter of a block are decoded as zero before this mux
  assign ctr_field = (offset_q[5:3] > 3'd4) ? 3'd4 : offset_q[5:3];

  always_comb begin
    sel_d  = READ_ZERO;
    misc_d = '0;
    if (on_core) begin
      sel_d = READ_MISC;
      if (offset_q == PG_CQ_HEAD) misc_d = 64'(cq_head_q[core_sel]);
      if (offset_q == PG_CQ_TAIL) misc_d = 64'(cq_tail_i[core_sel]);
    end else if (on_window && window_in_range) begin
      sel_d = READ_WINDOW;
    end else if (on_priv) begin
      sel_d = READ_MISC;
      unique case (offset_q)
        PRIV_CORE_DOMAIN: misc_d = 64'(core_domain_q);
        PRIV_DOM_WEIGHT: misc_d = 64'(weight_q);
        PRIV_DOM_QUOTA: begin
          for (int unsigned d = 0; d < Domains && d < 8; d++) misc_d[8*d+:8] = quota_q[d];
        end
        PRIV_DOM_QUOTA + 12'h008: begin
          for (int unsigned d = 8; d < Domains; d++) misc_d[8*(d-8)+:8] = quota_q[d];
        end
        PRIV_MEM_SHARE: misc_d = 64'(mem_share_q);
        PRIV_GRANT_BUDGET: misc_d = 64'(grant_budget_q);
        PRIV_SCRATCH_BASE: misc_d = 64'(scratch_base_q);
        PRIV_SCRATCH_SIZE: misc_d = 64'(scratch_bytes_q);
        PRIV_ERR_STATUS: misc_d = {16'h0000, overflow_q, 11'h000, 5'(log_count_q)};
        PRIV_CTRL: misc_d = 64'(error_irq_core_q);
        PRIV_EVENT_DROPS: misc_d = 64'(event_drops_q);
        default: ;
      endcase
      if (in_cq_base) misc_d = 64'(cq_q[offset_q[5:3]].base);
      if (in_cq_cfg) begin
        misc_d[32] = cq_q[offset_q[5:3]].enable;
        misc_d[31:16] = cq_q[offset_q[5:3]].coal_timeout;
        misc_d[15:8] = cq_q[offset_q[5:3]].coal_count;
        misc_d[4:0] = cq_q[offset_q[5:3]].size_log2;
      end
      if (in_log) sel_d = (5'(record_sel) < 5'(log_count_q)) ? READ_LOG : READ_ZERO;
      if (in_counters) sel_d = counter_in_range ? READ_COUNTER : READ_ZERO;
    end

    win_d = '0;
    for (int unsigned d = 0; d < Domains; d++) begin
      for (int unsigned w = 0; w < WindowsPerDomain; w++) begin
        if (window_sel == WindowIdxWidth'(d * WindowsPerDomain + w)) win_d = window_q[d][w];
      end
    end

    rec_d = log_q[record_sel];

    ctr_d[0] = 64'(grants_q[counter_domain[$clog2(Domains)-1:0]]);
    ctr_d[1] = 64'(parked_q[counter_domain[$clog2(Domains)-1:0]]);
    ctr_d[2] = 64'(waits_q[counter_domain[$clog2(Domains)-1:0]]);
    ctr_d[3] = 64'(occ_sum_q[counter_domain[$clog2(Domains)-1:0]]);
    ctr_d[4] = {
      48'h0,
      8'(peak_q[counter_domain[$clog2(Domains)-1:0]]),
      8'(occ_q[counter_domain[$clog2(Domains)-1:0]])
    };
    ctr_pick_d = ctr_d[ctr_field];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q       <= READ_ZERO;
      misc_q      <= '0;
      win_q       <= '0;
      win_field_q <= '0;
      rec_q       <= '0;
      rec_word_q  <= 1'b0;
      ctr_q       <= '0;
    end else if (stage1_q) begin
      sel_q       <= write_q ? READ_ZERO : sel_d;
      misc_q      <= misc_d;
      win_q       <= win_d;
      win_field_q <= offset_q[4:3];
      rec_q       <= rec_d;
      rec_word_q  <= offset_q[3];
      ctr_q       <= ctr_pick_d;
    end
  end

  // Read, second stage
  logic [63:0] rdata_d;

  always_comb begin
    rdata_d = '0;
    unique case (sel_q)
      READ_MISC: rdata_d = misc_q;
      READ_WINDOW: begin
        unique case (win_field_q)
          2'd0: rdata_d = 64'(win_q.base);
          2'd1: rdata_d = 64'(win_q.limit);
          2'd2: rdata_d = 64'(win_q.rights);
          default: rdata_d = '0;
        endcase
      end
      READ_LOG: begin
        rdata_d = rec_word_q ? {rec_q.code, 1'b0, rec_q.src, 2'b00, rec_q.opcode, 40'h0}
                             : 64'(rec_q.addr);
      end
      READ_COUNTER: rdata_d = ctr_q;
      default: rdata_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_rdata_o <= '0;
    end else begin
      rsp_valid_o <= stage2_q;
      rsp_rdata_o <= stage2_q ? rdata_d : '0;
    end
  end

  // Every access is answered, unknown offsets included
  assign rsp_error_o = 1'b0;

  `ALN_ASSERT(OneAccess, req_valid_i && req_ready_o |=> !req_ready_o)
  `ALN_ASSERT(ResponseFollows, stage2_q |=> rsp_valid_o)
  `ALN_ASSERT(LogCountRange, log_count_q <= (LogIdxWidth + 1)'(ErrorLogDepth))
  `ALN_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `ALN_COVER(ErrorsSameCycle, $countones(err_valid_i) > 1)
  `ALN_COVER(LogFull, hold_take && log_full)
  for (genvar d = 0; d < Domains; d++) begin : gen_peak
    `ALN_ASSERT(PeakAtLeastCurrent, peak_q[d] >= occ_q[d])
  end

endmodule
