// Admission and protection at the home tile
//
// Every source core owns one command entry, written into a RAM as the command arrives. The command
// is checked against its domain's windows on the way in. A checked entry waits for the arbiter,
// which hands it to the ordering table, and a denied entry waits for the deny picker, which
// answers DENIED (or BAD_OP) without ever reaching the table. Both read the entry back from the
// RAM and return the source's credit.
module aln_admission
  import aln_pkg::*;
#(
    parameter int unsigned Sources = AdmEntries,
    parameter int unsigned TableEntries = OtEntries,
    parameter int unsigned GroupSize = 32
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  aln_tile_t    tile_id_i,
    // Admission reads only the windows, weights and quotas of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_cfg_t     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         cmd_valid_i,
    input  aln_cmd_t     cmd_i,
    output logic         credit_valid_o,
    output aln_core_id_t credit_o,
    input  logic         credit_ready_i,
    output logic         result_valid_o,
    output aln_result_t  result_o,
    input  logic         result_ready_i,
    output logic         alloc_valid_o,
    output aln_cmd_t     alloc_o,
    input  logic         alloc_ready_i,
    input  logic         free_valid_i,
    input  aln_domain_t  free_domain_i,
    input  logic         free_engine_i,
    input  logic         free_tracked_i,
    input  logic         free_take_i,
    input  logic         vacate_i,
    input  logic         vacate_take_i,
    input  aln_domain_t  vacate_domain_i,
    input  logic         park_valid_i,
    input  logic         park_first_i,
    input  aln_domain_t  park_domain_i,
    input  logic         unpark_valid_i,
    input  aln_domain_t  unpark_domain_i,
    input  logic         graph_room_i,
    output aln_dom_evt_t dom_evt_o,
    output logic         err_valid_o,
    output aln_err_t     err_o
);

  `include "aln_assert.svh"

  localparam int unsigned Classes = Domains + 1;
  localparam int unsigned ClassWidth = $clog2(Classes);
  localparam int unsigned Groups = (Sources + GroupSize - 1) / GroupSize;
  localparam int unsigned Padded = Groups * GroupSize;
  localparam int unsigned IdxWidth = (Padded > 1) ? $clog2(Padded) : 1;
  localparam int unsigned RamAddrWidth = (Sources > 1) ? $clog2(Sources) : 1;
  localparam int unsigned GroupBits = $clog2(GroupSize);
  localparam int unsigned GroupIdxWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned CreditDepth = 8;
  localparam int unsigned AllocDepth = 4;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned CmdWidth = $bits(aln_cmd_t);
  localparam int unsigned ResultWidth = $bits(aln_result_t);
  localparam int unsigned CreditWidth = $bits(aln_core_id_t);

  typedef logic [IdxWidth-1:0] index_t;
  typedef logic [GroupIdxWidth-1:0] group_t;
  typedef logic [GroupBits-1:0] offset_t;

  // Arrival
  logic cmd_valid_q;
  aln_cmd_t cmd_q;
  index_t cmd_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= cmd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) cmd_q <= cmd_i;
  end

  assign cmd_index = index_t'({cmd_q.src.tile, 3'b000}) + index_t'(cmd_q.src.tile)
      + index_t'(cmd_q.src.core);

  // Rights check
  logic chk_valid, chk_allowed, chk_graph, chk_take;
  index_t chk_index;
  logic [ClassWidth-1:0] chk_class;

  aln_admission_check #(
      .IdxWidth(IdxWidth)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_id_i    (tile_id_i),
      .window_i     (cfg_i.window),
      .in_valid_i   (cmd_valid_q),
      .in_opcode_i  (cmd_q.opcode),
      .in_handle_i  (cmd_q.handle),
      .in_length_i  (cmd_q.operand0),
      .in_domain_i  (cmd_q.domain),
      .in_engine_i  (cmd_q.src.core == CoreIdxWidth'(EngineSlot)),
      .in_index_i   (cmd_index),
      .out_valid_o  (chk_valid),
      .out_index_o  (chk_index),
      .out_allowed_o(chk_allowed),
      .out_class_o  (chk_class),
      .out_graph_o  (chk_graph),
      .out_take_o   (chk_take)
  );

  // Weighted parts of the table, max(1, floor((TableEntries - 1) * w / W)), by restoring division
  // over three stages (two quotient bits a stage at the Large size). With the stage of the weight
  // sum, a change of a weight or of the active set reaches the parts in four cycles. A domain
  // outside the active set is divided by W plus its own weight, which is the part it will get
  // once it becomes active, and keeps the divisor above zero.
  localparam int unsigned OccWidth = $clog2(TableEntries + 1);
  localparam int unsigned MaxWeight = 2 ** WeightWidth - 1;
  localparam int unsigned SumWidth = $clog2(Domains * MaxWeight + 1);
  localparam int unsigned NumWidth = $clog2((TableEntries - 1) * MaxWeight + 1);
  localparam int unsigned QuotWidth = (TableEntries > 2) ? $clog2(TableEntries) : 1;
  localparam int unsigned DivStages = 3;
  localparam int unsigned BitsPerStage = (QuotWidth + DivStages - 1) / DivStages;
  localparam int unsigned HoldWidth = 11;

  typedef struct packed {
    logic [NumWidth-1:0]  rem;
    logic [SumWidth-1:0]  div;
    logic [QuotWidth-1:0] quot;
  } div_step_t;

  function automatic div_step_t divide_bits(div_step_t state, int unsigned stage);
    div_step_t next;
    next = state;
    for (int k = 0; k < int'(BitsPerStage); k++) begin
      int position;
      logic [NumWidth+QuotWidth-1:0] trial;
      position = int'(QuotWidth) - 1 - int'(stage * BitsPerStage) - k;
      if (position >= 0) begin
        trial = (NumWidth + QuotWidth)'(next.div) << position;
        if ((NumWidth + QuotWidth)'(next.rem) >= trial) begin
          next.rem = next.rem - NumWidth'(trial);
          next.quot[position] = 1'b1;
        end
      end
    end
    return next;
  endfunction

  logic [Domains-1:0] part_active, part_counted;
  logic [Domains-1:0][HoldWidth-1:0] part_hold_q;
  logic [Domains-1:0][WeightWidth-1:0] part_weight;
  logic [SumWidth-1:0] part_sum;
  div_step_t [DivStages:0][Domains-1:0] part_div_q;
  logic [Domains-1:0][OccWidth-1:0] part;

  // Active set, held for 2,048 cycles after a domain's last command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_hold_q <= '0;
    end else begin
      for (int d = 0; d < Domains; d++) begin
        if (part_active[d]) begin
          part_hold_q[d] <= {HoldWidth{1'b1}};
        end else if (part_hold_q[d] != '0) begin
          part_hold_q[d] <= part_hold_q[d] - 1'b1;
        end
      end
    end
  end

  // Weight sum and dividends
  always_comb begin
    part_sum = '0;
    for (int d = 0; d < Domains; d++) begin
      part_counted[d] = part_active[d] || (part_hold_q[d] != '0);
      part_weight[d]  = (cfg_i.weight[d] == '0) ? WeightWidth'(1) : cfg_i.weight[d];
      if (part_counted[d]) part_sum = part_sum + SumWidth'(part_weight[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s <= DivStages; s++) begin
        for (int d = 0; d < Domains; d++) begin
          part_div_q[s][d] <= '{rem: '0, div: SumWidth'(1), quot: '0};
        end
      end
    end else begin
      for (int d = 0; d < Domains; d++) begin
        part_div_q[0][d].rem  <= NumWidth'((TableEntries - 1) * 32'(part_weight[d]));
        part_div_q[0][d].div  <= part_counted[d] ? part_sum : part_sum + SumWidth'(part_weight[d]);
        part_div_q[0][d].quot <= '0;
        for (int unsigned s = 0; s < DivStages; s++) begin
          part_div_q[s+1][d] <= divide_bits(part_div_q[s][d], s);
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      part[d] = (part_div_q[DivStages][d].quot == '0) ? OccWidth'(1)
                                                      : OccWidth'(part_div_q[DivStages][d].quot);
    end
  end

  // Arbiter
  logic start_allow;
  logic [1:0] arb_inflight;
  logic arb_commit_stage;
  logic grant_valid;
  index_t grant_index;
  logic [Domains-1:0] grant_evt, waiting;

  aln_admission_arb #(
      .Sources     (Sources),
      .NumDomains  (Domains),
      .TableEntries(TableEntries),
      .GroupSize   (GroupSize)
  ) u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .weight_i       (cfg_i.weight),
      .quota_i        (cfg_i.quota),
      .set_valid_i    (chk_valid && chk_allowed),
      .set_index_i    (chk_index),
      .set_class_i    (chk_class),
      .set_graph_i    (chk_graph),
      .set_take_i     (chk_take),
      .graph_room_i   (graph_room_i),
      .start_allow_i  (start_allow),
      .free_valid_i   (free_valid_i),
      .free_domain_i  (free_domain_i),
      .free_engine_i  (free_engine_i),
      .free_tracked_i (free_tracked_i),
      .free_take_i    (free_take_i),
      .vacate_i       (vacate_i),
      .vacate_take_i  (vacate_take_i),
      .vacate_domain_i(vacate_domain_i),
      .part_i         (part),
      .park_valid_i   (park_valid_i),
      .park_domain_i  (park_domain_i),
      .unpark_valid_i (unpark_valid_i),
      .unpark_domain_i(unpark_domain_i),
      .inflight_o     (arb_inflight),
      .commit_stage_o (arb_commit_stage),
      .grant_valid_o  (grant_valid),
      .grant_index_o  (grant_index),
      .grant_evt_o    (grant_evt),
      .waiting_o      (waiting),
      .active_o       (part_active)
  );

  // Denied entries
  logic [Padded-1:0] deny_d, deny_q;
  logic [Groups-1:0] deny_any_q;
  logic deny_pick_q;
  group_t deny_group_q, deny_last_group_q;
  logic [GroupSize-1:0] deny_bits;
  logic [Groups-1:0] deny_after;
  logic deny_launch, deny_commit, deny_space;
  group_t deny_launch_group;
  offset_t deny_offset;
  index_t deny_commit_index;
  logic deny_read_q;
  index_t deny_read_index_q;

  always_comb begin
    deny_launch_group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      deny_after[g] = deny_any_q[g] && (group_t'(g) > deny_last_group_q);
      if (deny_any_q[g]) deny_launch_group = group_t'(g);
    end
    for (int g = Groups - 1; g >= 0; g--) begin
      if (deny_after[g]) deny_launch_group = group_t'(g);
    end
    deny_launch = !deny_pick_q && |deny_any_q;

    deny_bits   = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_t'(g) == deny_group_q) deny_bits = deny_q[g*GroupSize+:GroupSize];
    end
    deny_offset = '0;
    for (int k = GroupSize - 1; k >= 0; k--) begin
      if (deny_bits[k]) deny_offset = offset_t'(k);
    end
    deny_commit_index = index_t'((Padded)'(deny_group_q) << GroupBits) | index_t'(deny_offset);
    deny_commit = deny_pick_q && |deny_bits && deny_space && !arb_commit_stage;

    deny_d = deny_q;
    if (chk_valid && !chk_allowed) deny_d[chk_index] = 1'b1;
    if (deny_commit) deny_d[deny_commit_index] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deny_q            <= '0;
      deny_any_q        <= '0;
      deny_pick_q       <= 1'b0;
      deny_group_q      <= '0;
      deny_last_group_q <= '0;
      deny_read_q       <= 1'b0;
      deny_read_index_q <= '0;
    end else begin
      deny_q <= deny_d;
      for (int unsigned g = 0; g < Groups; g++) begin
        deny_any_q[g] <= |deny_d[g*GroupSize+:GroupSize];
      end
      if (deny_launch) begin
        deny_pick_q  <= 1'b1;
        deny_group_q <= deny_launch_group;
      end else if (deny_pick_q && (deny_commit || !(|deny_bits))) begin
        deny_pick_q <= 1'b0;
      end
      if (deny_commit) deny_last_group_q <= deny_group_q;
      deny_read_q       <= deny_commit;
      deny_read_index_q <= deny_commit_index;
    end
  end

  // Entry RAM, read back on grant or deny
  aln_cmd_t ram_rdata;
  logic read_grant_q, read_deny_q;

  aln_ram_1r1w #(
      .Width(CmdWidth),
      .Depth(Sources)
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (cmd_valid_q),
      .waddr_i(RamAddrWidth'(cmd_index)),
      .wdata_i(cmd_q),
      .re_i   (grant_valid || deny_read_q),
      .raddr_i(RamAddrWidth'(grant_valid ? grant_index : deny_read_index_q)),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_grant_q <= 1'b0;
      read_deny_q  <= 1'b0;
    end else begin
      read_grant_q <= grant_valid;
      read_deny_q  <= deny_read_q;
    end
  end

  // Output queues
  logic credit_full, credit_empty, alloc_full, alloc_empty, result_full, result_empty;
  logic [$clog2(CreditDepth+1)-1:0] credit_count;
  logic [ $clog2(AllocDepth+1)-1:0] alloc_count;
  logic [$clog2(ResultDepth+1)-1:0] result_count;
  logic [3:0] credit_inflight, alloc_inflight, result_inflight;
  aln_result_t deny_result;

  assign credit_inflight = 4'(arb_inflight) + 4'(grant_valid) + 4'(read_grant_q)
      + 4'(deny_read_q) + 4'(read_deny_q);
  assign alloc_inflight = 4'(arb_inflight) + 4'(grant_valid) + 4'(read_grant_q);
  assign result_inflight = 4'(deny_read_q) + 4'(read_deny_q);
  // A refusal that can go out holds off new grants until the shared read port is free
  assign start_allow = !(deny_pick_q && deny_space)
      && 32'(credit_count) + 32'(credit_inflight) < CreditDepth
      && 32'(alloc_count) + 32'(alloc_inflight) < AllocDepth;
  assign deny_space = 32'(credit_count) + 32'(credit_inflight) < CreditDepth
      && 32'(result_count) + 32'(result_inflight) < ResultDepth;

  always_comb begin
    deny_result = '0;
    deny_result.dst = ram_rdata.src;
    deny_result.slot = ram_rdata.slot;
    deny_result.opcode = ram_rdata.opcode;
    // An unknown opcode, and a graph receive that a core launched, are bad opcodes
    deny_result.status = (unit_of(ram_rdata.opcode) == UNIT_NONE ||
                          (ram_rdata.opcode == OP_GRAPH_RECV && ram_rdata.src.core !=
                           CoreIdxWidth'(EngineSlot))) ? ST_BAD_OP : ST_DENIED;
  end

  // The credit and refusal heads are far outputs, so those two FIFOs shift into fixed head flops
  aln_fifo #(
      .Width   (CreditWidth),
      .Depth   (CreditDepth),
      .HeadFlop(1'b1)
  ) u_credit_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_grant_q || read_deny_q),
      .data_i (ram_rdata.src),
      .full_o (credit_full),
      .pop_i  (credit_ready_i && !credit_empty),
      .data_o (credit_o),
      .empty_o(credit_empty),
      .count_o(credit_count)
  );

  aln_fifo #(
      .Width(CmdWidth),
      .Depth(AllocDepth)
  ) u_alloc_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_grant_q),
      .data_i (ram_rdata),
      .full_o (alloc_full),
      .pop_i  (alloc_ready_i && !alloc_empty),
      .data_o (alloc_o),
      .empty_o(alloc_empty),
      .count_o(alloc_count)
  );

  aln_fifo #(
      .Width   (ResultWidth),
      .Depth   (ResultDepth),
      .HeadFlop(1'b1)
  ) u_result_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_deny_q),
      .data_i (deny_result),
      .full_o (result_full),
      .pop_i  (result_ready_i && !result_empty),
      .data_o (result_o),
      .empty_o(result_empty),
      .count_o(result_count)
  );

  assign credit_valid_o = !credit_empty;
  assign alloc_valid_o  = !alloc_empty;
  assign result_valid_o = !result_empty;

  // Error record of a refused command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= read_deny_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_deny_q) begin
      err_o.code   <= (deny_result.status == ST_BAD_OP) ? ERR_BAD_OP : ERR_DENIED;
      err_o.src    <= ram_rdata.src;
      err_o.opcode <= ram_rdata.opcode;
      err_o.addr   <= ram_rdata.handle;
    end
  end

  // Domain events. The parked-waits counter takes an operation once, at its first park, and not
  // again when it parks after a wake.
  always_comb begin
    dom_evt_o.grant   = grant_evt;
    dom_evt_o.waiting = waiting;
    for (int unsigned d = 0; d < Domains; d++) begin
      dom_evt_o.park[d] = park_first_i && park_domain_i == aln_domain_t'(d);
    end
  end

  `ALN_ASSERT(CmdIndexInRange, cmd_valid_q |-> 32'(cmd_index) < Sources)
  `ALN_ASSERT(EntryFree, cmd_valid_q |-> !deny_q[cmd_index])
  `ALN_ASSERT(ReadPortShared, !(grant_valid && deny_read_q))
  `ALN_ASSERT(CreditRoom, (read_grant_q || read_deny_q) |-> !credit_full)
  `ALN_ASSERT(AllocRoom, read_grant_q |-> !alloc_full)
  `ALN_ASSERT(ResultRoom, read_deny_q |-> !result_full)
  `ALN_ASSERT_STABLE(CreditStable, credit_valid_o, credit_ready_i, credit_o)
  `ALN_ASSERT_STABLE(AllocStable, alloc_valid_o, alloc_ready_i, alloc_o)
  `ALN_ASSERT_STABLE(ResultStable, result_valid_o, result_ready_i, result_o)
  `ALN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `ALN_ASSERT_KNOWN(CreditValidKnown, credit_valid_o)
  `ALN_COVER(DenyWhileGranting, deny_pick_q && arb_commit_stage)

endmodule
