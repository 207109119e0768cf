// Grant scheduler of the payload mover at a home
//
// Every receive waits in the list of its domain. The scheduler picks a domain by weighted
// round-robin and grants the next chunk of at most 512 bytes of that domain's head transfer once
// the bytes granted but not yet arrived leave room in the budget. A transfer leaves the head with
// its last chunk, so transfers of one domain finish in arrival order rather than all together.
// A graph receive gets one grant for its whole buffer and is not paced.
module aln_mover_grant
  import aln_pkg::*;
  import aln_mover_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input aln_cfg_t cfg_i,

    input  logic      recv_valid_i,
    input  aln_move_t recv_i,
    output logic      recv_ready_o,

    input logic                     arrival_valid_i,
    input logic [ChunkLenWidth-1:0] arrival_bytes_i,

    output logic       grant_valid_o,
    output aln_grant_t grant_o,
    input  logic       grant_ready_i
);

  `include "aln_assert.svh"

  // Only the domain weights and the grant budget are read from cfg
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cfg_t unused_cfg;
  assign unused_cfg = cfg_i;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Recvs = OtEntries;

  typedef struct packed {
    aln_core_id_t         initiator;
    logic [SlotWidth-1:0] slot;
    aln_gaddr_t           src_addr;
    aln_gaddr_t           dst_addr;
  } recv_info_t;

  typedef enum logic [2:0] {
    G_IDLE   = 3'd0,
    G_CHECK  = 3'd1,
    G_ADD_LO = 3'd2,
    G_ADD_HI = 3'd3,
    G_SEND   = 3'd4
  } grant_state_e;

  localparam int unsigned HalfWidth = GlobalAddrWidth / 2;
  localparam int unsigned DomIdxWidth = (Domains > 1) ? $clog2(Domains) : 1;

  typedef logic [DomIdxWidth-1:0] dom_idx_t;

  grant_state_e state_q;
  aln_ot_idx_t cur_q;
  dom_idx_t cur_domain_q;
  logic [XferLenWidth-1:0] chunk_q;
  recv_info_t info_q;
  logic src_carry_q, dst_carry_q;

  logic [Recvs-1:0][XferLenWidth-1:0] length_q, offset_q;
  logic [Recvs-1:0] graph_q;
  aln_ot_idx_t [Recvs-1:0] next_q;
  logic [Domains-1:0] listed_q;
  aln_ot_idx_t [Domains-1:0] head_q, tail_q;
  logic [BudgetWidth-1:0] outstanding_q;

  logic [Domains-1:0] domain_grant;
  logic pick;
  dom_idx_t pick_domain;
  aln_ot_idx_t pick_entry;

  // Transfer details
  recv_info_t info_rdata;

  aln_ram_1r1w #(
      .Width($bits(recv_info_t)),
      .Depth(Recvs)
  ) u_info (
      .clk_i  (clk_i),
      .we_i   (recv_valid_i && recv_ready_o),
      .waddr_i(recv_i.entry),
      .wdata_i({recv_i.initiator, recv_i.slot, recv_i.src_addr, recv_i.dst_addr}),
      .re_i   (pick),
      .raddr_i(pick_entry),
      .rdata_o(info_rdata)
  );

  // Domain pick

  assign pick = (state_q == G_IDLE) && (listed_q != '0);

  aln_wrr_arb #(
      .Width(Domains)
  ) u_domain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (listed_q),
      .weight_i (cfg_i.weight),
      .grant_o  (domain_grant),
      .advance_i(pick)
  );

  always_comb begin
    pick_domain = '0;
    for (int d = 0; d < Domains; d++) begin
      if (domain_grant[d]) begin
        pick_domain = dom_idx_t'(d);
      end
    end
    pick_entry = head_q[pick_domain];
  end

  // Budget
  logic [ BudgetWidth-1:0] budget;
  logic [XferLenWidth-1:0] remaining;
  logic fits, send, finish;

  assign budget = (cfg_i.grant_budget == '0) ? BudgetWidth'(DefaultGrantBudget)
                                             : BudgetWidth'(cfg_i.grant_budget);
  assign remaining = length_q[cur_q] - offset_q[cur_q];
  assign fits = graph_q[cur_q] || (outstanding_q == '0)
                || (outstanding_q + BudgetWidth'(chunk_q) <= budget);
  assign send = (state_q == G_SEND) && grant_ready_i;
  assign finish = send && grant_o.last;

  assign recv_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= G_IDLE;
      cur_q         <= '0;
      cur_domain_q  <= '0;
      chunk_q       <= '0;
      info_q        <= '0;
      src_carry_q   <= 1'b0;
      dst_carry_q   <= 1'b0;
      grant_valid_o <= 1'b0;
      grant_o       <= '0;
    end else begin
      unique case (state_q)
        G_IDLE: begin
          if (pick) begin
            cur_q        <= pick_entry;
            cur_domain_q <= pick_domain;
            state_q      <= G_CHECK;
          end
        end
        G_CHECK: begin
          info_q <= info_rdata;
          if (graph_q[cur_q]) begin
            chunk_q <= length_q[cur_q];
          end else begin
            chunk_q <= (remaining > XferLenWidth'(MaxChunkBytes)) ? XferLenWidth'(MaxChunkBytes)
                                                                 : remaining;
          end
          state_q <= G_ADD_LO;
        end
        G_ADD_LO: begin
          if (fits) begin
            {src_carry_q, grant_o.src_addr[HalfWidth-1:0]} <=
                {1'b0, info_q.src_addr[HalfWidth-1:0]} + (HalfWidth + 1)'(offset_q[cur_q]);
            {dst_carry_q, grant_o.dst_addr[HalfWidth-1:0]} <=
                {1'b0, info_q.dst_addr[HalfWidth-1:0]} + (HalfWidth + 1)'(offset_q[cur_q]);
            state_q <= G_ADD_HI;
          end
        end
        G_ADD_HI: begin
          grant_valid_o <= 1'b1;
          grant_o.src_addr[GlobalAddrWidth-1:HalfWidth] <=
              info_q.src_addr[GlobalAddrWidth-1:HalfWidth] + HalfWidth'(src_carry_q);
          grant_o.dst_addr[GlobalAddrWidth-1:HalfWidth] <=
              info_q.dst_addr[GlobalAddrWidth-1:HalfWidth] + HalfWidth'(dst_carry_q);
          grant_o.dst <= info_q.initiator;
          grant_o.slot <= info_q.slot;
          grant_o.bytes   <= (chunk_q > XferLenWidth'(MaxChunkBytes)) ? ChunkLenWidth'(MaxChunkBytes)
                                                                     : ChunkLenWidth'(chunk_q);
          grant_o.total <= length_q[cur_q];
          grant_o.last <= graph_q[cur_q] || (offset_q[cur_q] + chunk_q == length_q[cur_q]);
          grant_o.xfer_id <= XferIdWidth'(cur_q);
          state_q <= G_SEND;
        end
        G_SEND: begin
          if (grant_ready_i) begin
            grant_valid_o <= 1'b0;
            state_q <= G_IDLE;
          end
        end
        default: state_q <= G_IDLE;
      endcase
    end
  end

  // Per-transfer progress and budget
  logic [BudgetWidth-1:0] granted, level;

  always_comb begin
    granted = outstanding_q;
    if (send && !graph_q[cur_q]) begin
      granted = outstanding_q + BudgetWidth'(chunk_q);
    end
    level = granted;
    if (arrival_valid_i) begin
      level = (granted > BudgetWidth'(arrival_bytes_i)) ? granted - BudgetWidth'(arrival_bytes_i)
                                                        : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q      <= '0;
      offset_q      <= '0;
      graph_q       <= '0;
      outstanding_q <= '0;
    end else begin
      if (send) begin
        offset_q[cur_q] <= offset_q[cur_q] + chunk_q;
      end
      if (recv_valid_i && recv_ready_o) begin
        length_q[recv_i.entry] <= recv_i.length;
        offset_q[recv_i.entry] <= '0;
        graph_q[recv_i.entry]  <= (recv_i.xfer_kind == XFER_GRAPH);
      end
      outstanding_q <= level;
    end
  end

  // Domain lists: pop with the last chunk, append for a new receive
  logic [Domains-1:0] listed_d;
  aln_ot_idx_t [Domains-1:0] head_d, tail_d;
  aln_ot_idx_t [Recvs-1:0] next_d;
  logic append;
  dom_idx_t append_domain;
  aln_ot_idx_t append_entry;

  assign append = recv_valid_i && recv_ready_o;
  assign append_domain = dom_idx_t'(recv_i.domain);
  assign append_entry = recv_i.entry;

  always_comb begin
    listed_d = listed_q;
    head_d   = head_q;
    tail_d   = tail_q;
    next_d   = next_q;
    if (finish) begin
      if (head_q[cur_domain_q] == tail_q[cur_domain_q]) begin
        listed_d[cur_domain_q] = 1'b0;
      end else begin
        head_d[cur_domain_q] = next_q[cur_q];
      end
    end
    if (append) begin
      if (!listed_d[append_domain]) begin
        listed_d[append_domain] = 1'b1;
        head_d[append_domain]   = append_entry;
      end else begin
        next_d[tail_d[append_domain]] = append_entry;
      end
      tail_d[append_domain] = append_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      next_q   <= '0;
    end else begin
      listed_q <= listed_d;
      head_q   <= head_d;
      tail_q   <= tail_d;
      next_q   <= next_d;
    end
  end

  // Assertions
  `ALN_ASSERT(RecvDomain_A, recv_valid_i |-> int'(recv_i.domain) < Domains)
  `ALN_ASSERT(RecvLength_A, recv_valid_i |-> recv_i.length != '0)
  `ALN_ASSERT(RecvKind_A, recv_valid_i |-> recv_i.kind == MOVE_RECV)
  `ALN_ASSERT(
      ChunkBound_A,
      state_q == G_ADD_LO && !graph_q[cur_q] |-> chunk_q <= XferLenWidth'(MaxChunkBytes) && chunk_q != '0)
  `ALN_ASSERT(BudgetKept_A, outstanding_q <= budget + BudgetWidth'(MaxChunkBytes))
  `ALN_ASSERT_STABLE(GrantStable_A, grant_valid_o, grant_ready_i, grant_o)
  `ALN_ASSERT(HeadInService_A,
              state_q != G_IDLE |-> listed_q[cur_domain_q] && head_q[cur_domain_q] == cur_q)
  `ALN_COVER(BudgetWait_C, state_q == G_ADD_LO && !fits)

endmodule
