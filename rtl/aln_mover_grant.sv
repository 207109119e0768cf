// Grant scheduler of the payload mover at a home
//
// Every receive waits in its domain's FIFO, and the head transfer of each domain sits in a head
// register. A head chunk of at most 512 bytes fits when the domain's bytes out plus the chunk stay
// within the domain's share of the budget. Among the fitting domains we pick one per cycle by a
// byte-deficit weighted round-robin, and the grant then takes three more stages to read the
// transfer's addresses and add the offset. Arrivals and the end of a receive return the bytes.
// A graph receive is first granted its buffer alone, and is listed again with the copy's length
// when the sending tile's length notice arrives.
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

    input logic                            arrival_valid_i,
    input aln_ot_idx_t                     arrival_entry_i,
    input logic        [ChunkLenWidth-1:0] arrival_bytes_i,
    input logic                            end_valid_i,
    input aln_ot_idx_t                     end_entry_i,
    input logic                            notice_valid_i,
    input aln_ot_idx_t                     notice_entry_i,
    input logic        [ XferLenWidth-1:0] notice_bytes_i,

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
  localparam int unsigned HalfWidth = GlobalAddrWidth / 2;
  localparam int unsigned DomIdxWidth = (Domains > 1) ? $clog2(Domains) : 1;
  localparam int unsigned DeficitWidth = 15;
  localparam int unsigned ChunkShift = $clog2(MaxChunkBytes);
  localparam int unsigned MinChunkBytes = 256;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef logic [DomIdxWidth-1:0] dom_idx_t;
  typedef logic signed [DeficitWidth-1:0] deficit_t;
  typedef logic [XferLenWidth-1:0] xfer_len_t;

  typedef struct packed {
    aln_core_id_t         initiator;
    logic [SlotWidth-1:0] slot;
    aln_gaddr_t           src_addr;
    aln_gaddr_t           dst_addr;
  } recv_info_t;

  // Transfer table. A graph receive is parked from its buffer grant until its length notice, and
  // sized from then on.
  xfer_len_t [Recvs-1:0] length_q;
  logic [Recvs-1:0] graph_q, parked_q, sized_q;
  dom_idx_t [Recvs-1:0] domain_q;
  logic [Recvs-1:0][BudgetWidth-1:0] out_entry_q;

  // Domain FIFOs and head registers
  logic [Domains-1:0] listed_q;
  aln_ot_idx_t [Domains-1:0] head_q, tail_q;
  aln_ot_idx_t [Recvs-1:0] next_q;
  logic [Domains-1:0] head_valid_q, head_buffer_q;
  aln_ot_idx_t [Domains-1:0] head_entry_q;
  xfer_len_t [Domains-1:0] head_left_q, head_offset_q, head_total_q;

  // Budget state
  logic [Domains-1:0][BudgetWidth-1:0] out_domain_q, share;
  deficit_t [Domains-1:0] deficit_q, deficit;

  // Length notices are checked against the entry's flags as they come in and listed again in the
  // next cycle. A notice for a receive that is not parked is ignored.
  logic notice_valid_q, relist;
  aln_ot_idx_t notice_entry_q;
  xfer_len_t   notice_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_valid_q <= 1'b0;
      notice_entry_q <= '0;
      notice_bytes_q <= '0;
    end else begin
      notice_valid_q <= notice_valid_i && parked_q[notice_entry_i] && (notice_bytes_i != '0)
                        && !(end_valid_i && end_entry_i == notice_entry_i)
                        && !(notice_valid_q && notice_entry_q == notice_entry_i);
      notice_entry_q <= notice_entry_i;
      notice_bytes_q <= notice_bytes_i;
    end
  end

  assign relist = notice_valid_q;

  // A receive waits for the cycle in which a graph receive is listed again
  logic append, recv_take;
  dom_idx_t append_domain;
  aln_ot_idx_t append_entry;

  assign recv_ready_o = !relist;
  assign recv_take = recv_valid_i && recv_ready_o;
  assign append = recv_take || relist;
  assign append_entry = relist ? notice_entry_q : recv_i.entry;
  assign append_domain = relist ? domain_q[notice_entry_q] : dom_idx_t'(recv_i.domain);

  // Shares of the active domains
  logic [Domains-1:0] active;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      active[d] = listed_q[d] || (out_domain_q[d] != '0);
    end
  end

  aln_mover_share u_share (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .weight_i(cfg_i.weight),
      .budget_i(cfg_i.grant_budget),
      .active_i(active),
      .share_o (share)
  );

  // Fit test and deficit pick
  logic [Domains-1:0][ChunkLenWidth-1:0] chunk;
  logic [Domains-1:0] fits, candidate, loading, pick_req, pick_grant, credit;
  logic [OutCountWidth-1:0] out_count;
  logic s1_valid_q, s2_valid_q;
  logic room, pick, refill;
  dom_idx_t pick_domain;

  // A chunk shrinks to the space left in the share, down to 256 bytes, so that a domain's bytes
  // out stay close to its share and not up to 511 bytes below it.
  logic [Domains-1:0][ChunkLenWidth-1:0] whole;
  logic [Domains-1:0][BudgetWidth-1:0] space;
  logic [Domains-1:0] whole_fits;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      if (head_buffer_q[d]) begin
        whole[d] = '0;
      end else if (head_left_q[d] > xfer_len_t'(MaxChunkBytes)) begin
        whole[d] = ChunkLenWidth'(MaxChunkBytes);
      end else begin
        whole[d] = ChunkLenWidth'(head_left_q[d]);
      end
      space[d] = (share[d] > out_domain_q[d]) ? share[d] - out_domain_q[d] : '0;
      whole_fits[d] = head_buffer_q[d] || (out_domain_q[d] == '0)
                      || (space[d] >= BudgetWidth'(whole[d]));
      chunk[d] = whole_fits[d] ? whole[d] : ChunkLenWidth'(space[d]);
      fits[d] = head_valid_q[d] && (whole_fits[d] || (space[d] >= BudgetWidth'(MinChunkBytes)));
      candidate[d] = fits[d] && credit[d];
      loading[d] = listed_q[d] && !head_valid_q[d] && credit[d];
    end
  end

  // A refill is held while a domain with credit only loads its next transfer, so that a cycle
  // between two of its transfers costs it nothing. The refill and its pick share one cycle: after
  // a refill every listed domain has credit, because a quantum covers the largest chunk.

  assign room = (32'(out_count) + 32'(s1_valid_q) + 32'(s2_valid_q)) < OutDepth;
  assign refill = room && (fits != '0) && (candidate == '0) && (loading == '0);
  assign pick_req = refill ? fits : candidate;
  assign pick = room && (pick_req != '0);

  aln_rr_arb #(
      .Width(Domains)
  ) u_pick_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pick_req),
      .grant_o  (pick_grant),
      .advance_i(pick)
  );

  aln_onehot_index #(
      .Width(Domains)
  ) u_pick_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(pick_grant),
      .index_o (pick_domain)
  );

  logic [ChunkLenWidth-1:0] pick_bytes;
  aln_ot_idx_t pick_entry;
  logic pick_buffer, pick_last, pop;

  assign pick_bytes  = chunk[pick_domain];
  assign pick_entry  = head_entry_q[pick_domain];
  assign pick_buffer = head_buffer_q[pick_domain];
  // Each domain's last-chunk test runs beside the pick, so only the grant's select follows it
  logic [Domains-1:0] chunk_last;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      chunk_last[d] = head_buffer_q[d] || (head_left_q[d] == xfer_len_t'(chunk[d]));
    end
  end

  assign pick_last = (pick_grant & chunk_last) != '0;
  assign pop = pick && pick_last;

  // Head and second loads, one domain per cycle. The second transfer of a FIFO waits in a register
  // of its own, so its first chunk can be picked in the cycle after its predecessor's last one.
  logic [Domains-1:0] second_valid_q, second_buffer_q;
  aln_ot_idx_t [Domains-1:0] second_entry_q;
  xfer_len_t   [Domains-1:0] second_length_q;
  logic [Domains-1:0] load_want, load_grant;
  logic load, load_head;
  dom_idx_t load_domain;
  aln_ot_idx_t load_entry;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      load_want[d] = listed_q[d]
                     && (!head_valid_q[d] || (!second_valid_q[d] && head_q[d] != tail_q[d]));
    end
  end

  assign load = (load_want != '0);

  aln_rr_arb #(
      .Width(Domains)
  ) u_load_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (load_want),
      .grant_o  (load_grant),
      .advance_i(load)
  );

  aln_onehot_index #(
      .Width(Domains)
  ) u_load_index (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(load_grant),
      .index_o (load_domain)
  );

  always_comb begin
    // A second that is loaded while its head leaves becomes the head at once
    load_head  = !head_valid_q[load_domain] || (pop && ((pick_grant & load_grant) != '0));
    load_entry = head_valid_q[load_domain] ? next_q[head_q[load_domain]] : head_q[load_domain];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q    <= '0;
      head_buffer_q   <= '0;
      head_entry_q    <= '0;
      head_left_q     <= '0;
      head_offset_q   <= '0;
      head_total_q    <= '0;
      second_valid_q  <= '0;
      second_buffer_q <= '0;
      second_entry_q  <= '0;
      second_length_q <= '0;
    end else begin
      if (pick) begin
        head_left_q[pick_domain]   <= head_left_q[pick_domain] - xfer_len_t'(pick_bytes);
        head_offset_q[pick_domain] <= head_offset_q[pick_domain] + xfer_len_t'(pick_bytes);
        if (pick_last) begin
          head_valid_q[pick_domain]   <= second_valid_q[pick_domain];
          head_buffer_q[pick_domain]  <= second_buffer_q[pick_domain];
          head_entry_q[pick_domain]   <= second_entry_q[pick_domain];
          head_left_q[pick_domain]    <= second_length_q[pick_domain];
          head_offset_q[pick_domain]  <= '0;
          head_total_q[pick_domain]   <= second_length_q[pick_domain];
          second_valid_q[pick_domain] <= 1'b0;
        end
      end
      if (load && load_head) begin
        head_valid_q[load_domain]  <= 1'b1;
        head_buffer_q[load_domain] <= graph_q[load_entry] && !sized_q[load_entry];
        head_entry_q[load_domain]  <= load_entry;
        head_left_q[load_domain]   <= length_q[load_entry];
        head_offset_q[load_domain] <= '0;
        head_total_q[load_domain]  <= length_q[load_entry];
      end else if (load) begin
        second_valid_q[load_domain]  <= 1'b1;
        second_buffer_q[load_domain] <= graph_q[load_entry] && !sized_q[load_entry];
        second_entry_q[load_domain]  <= load_entry;
        second_length_q[load_domain] <= length_q[load_entry];
      end
    end
  end

  // Deficits: a refill for every listed domain when no fitting domain has credit left, never above
  // one quantum, so a domain held back by its share saves up nothing. A domain keeps its credit
  // while it has nothing listed and gets no refill then, so leaving and coming back gains nothing.
  // A pick is charged to the deficit register one cycle later, to keep the subtract off the path
  // from the fit test through the pick. Until then the charge is taken off where the deficit is
  // read, so every pick sees the same credit as with an immediate charge.
  // The credit test compares against the pending charge instead of testing the difference, which
  // keeps the subtract and its zero test off the pick path.
  logic [Domains-1:0] charge_q;
  logic [ChunkLenWidth-1:0] charge_bytes_q;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      deficit[d] = deficit_q[d];
      credit[d]  = deficit_q[d] > 0;
      if (charge_q[d]) begin
        deficit[d] = deficit_q[d] - deficit_t'(charge_bytes_q);
        credit[d]  = deficit_q[d] > deficit_t'(charge_bytes_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q      <= '0;
      charge_q       <= '0;
      charge_bytes_q <= '0;
    end else begin
      charge_q       <= pick ? pick_grant : '0;
      charge_bytes_q <= pick_bytes;
      for (int d = 0; d < Domains; d++) begin
        deficit_t quantum;
        logic [WeightWidth-1:0] weight;
        weight  = (cfg_i.weight[d] == '0) ? WeightWidth'(1) : cfg_i.weight[d];
        quantum = deficit_t'({weight, {ChunkShift{1'b0}}});
        if (refill && listed_q[d]) begin
          deficit_q[d] <= (deficit[d] >= 0) ? quantum : deficit[d] + quantum;
        end else begin
          deficit_q[d] <= deficit[d];
        end
      end
    end
  end

  // Returned bytes. The transfer's count is read as a report comes in, stage A sizes the return
  // against it, and stage B applies the return. Returns that were applied or are still pending
  // since the read are taken off, so two reports of one transfer never return a byte twice.
  logic arr_valid_q, end_valid_q;
  aln_ot_idx_t arr_entry_q, end_entry_q;
  logic [ChunkLenWidth-1:0] arr_bytes_q;
  logic [BudgetWidth-1:0] arr_raw_q, end_raw_q;
  dom_idx_t arr_domain_q, end_domain_q;
  logic ret_arr_valid_q, ret_end_valid_q;
  aln_ot_idx_t ret_arr_entry_q, ret_end_entry_q;
  dom_idx_t ret_arr_domain_q, ret_end_domain_q;
  logic [BudgetWidth-1:0] ret_arr_bytes_q, ret_end_bytes_q;
  logic old_arr_valid_q, old_end_valid_q;
  aln_ot_idx_t old_arr_entry_q, old_end_entry_q;
  logic [BudgetWidth-1:0] old_arr_bytes_q, old_end_bytes_q;

  function automatic logic [BudgetWidth-1:0] pending_of(
      aln_ot_idx_t entry, logic arr_valid, aln_ot_idx_t arr_entry,
      logic [BudgetWidth-1:0] arr_bytes, logic end_valid, aln_ot_idx_t end_entry,
      logic [BudgetWidth-1:0] end_bytes);
    return ((arr_valid && arr_entry == entry) ? arr_bytes : '0)
        + ((end_valid && end_entry == entry) ? end_bytes : '0);
  endfunction

  logic [BudgetWidth-1:0] arr_avail, end_avail, arr_take;

  always_comb begin
    arr_avail = arr_raw_q - pending_of(
      arr_entry_q,
      ret_arr_valid_q,
      ret_arr_entry_q,
      ret_arr_bytes_q,
      ret_end_valid_q,
      ret_end_entry_q,
      ret_end_bytes_q
    ) - pending_of(
      arr_entry_q,
      old_arr_valid_q,
      old_arr_entry_q,
      old_arr_bytes_q,
      old_end_valid_q,
      old_end_entry_q,
      old_end_bytes_q
    );
    end_avail = end_raw_q - pending_of(
      end_entry_q,
      ret_arr_valid_q,
      ret_arr_entry_q,
      ret_arr_bytes_q,
      ret_end_valid_q,
      ret_end_entry_q,
      ret_end_bytes_q
    ) - pending_of(
      end_entry_q,
      old_arr_valid_q,
      old_arr_entry_q,
      old_arr_bytes_q,
      old_end_valid_q,
      old_end_entry_q,
      old_end_bytes_q
    );
    arr_take = (BudgetWidth'(arr_bytes_q) < arr_avail) ? BudgetWidth'(arr_bytes_q) : arr_avail;
    // The end of the same transfer in the same cycle returns everything itself
    if (end_valid_q && end_entry_q == arr_entry_q) begin
      arr_take = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_valid_q      <= 1'b0;
      arr_entry_q      <= '0;
      arr_bytes_q      <= '0;
      arr_raw_q        <= '0;
      arr_domain_q     <= '0;
      end_valid_q      <= 1'b0;
      end_entry_q      <= '0;
      end_raw_q        <= '0;
      end_domain_q     <= '0;
      ret_arr_valid_q  <= 1'b0;
      ret_arr_entry_q  <= '0;
      ret_arr_bytes_q  <= '0;
      ret_arr_domain_q <= '0;
      ret_end_valid_q  <= 1'b0;
      ret_end_entry_q  <= '0;
      ret_end_bytes_q  <= '0;
      ret_end_domain_q <= '0;
      old_arr_valid_q  <= 1'b0;
      old_arr_entry_q  <= '0;
      old_arr_bytes_q  <= '0;
      old_end_valid_q  <= 1'b0;
      old_end_entry_q  <= '0;
      old_end_bytes_q  <= '0;
    end else begin
      arr_valid_q      <= arrival_valid_i;
      arr_entry_q      <= arrival_entry_i;
      arr_bytes_q      <= arrival_bytes_i;
      arr_raw_q        <= out_entry_q[arrival_entry_i];
      arr_domain_q     <= domain_q[arrival_entry_i];
      end_valid_q      <= end_valid_i;
      end_entry_q      <= end_entry_i;
      end_raw_q        <= out_entry_q[end_entry_i];
      end_domain_q     <= domain_q[end_entry_i];
      ret_arr_valid_q  <= arr_valid_q;
      ret_arr_entry_q  <= arr_entry_q;
      ret_arr_bytes_q  <= arr_take;
      ret_arr_domain_q <= arr_domain_q;
      ret_end_valid_q  <= end_valid_q;
      ret_end_entry_q  <= end_entry_q;
      ret_end_bytes_q  <= end_avail;
      ret_end_domain_q <= end_domain_q;
      old_arr_valid_q  <= ret_arr_valid_q;
      old_arr_entry_q  <= ret_arr_entry_q;
      old_arr_bytes_q  <= ret_arr_bytes_q;
      old_end_valid_q  <= ret_end_valid_q;
      old_end_entry_q  <= ret_end_entry_q;
      old_end_bytes_q  <= ret_end_bytes_q;
    end
  end

  // Bytes out per domain at once, for the next fit test, and per transfer a cycle later
  logic count_pick;
  logic s1_counted_q;
  aln_ot_idx_t s1_entry_q;
  logic [ChunkLenWidth-1:0] s1_bytes_q;

  assign count_pick = pick && !pick_buffer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_entry_q  <= '0;
      out_domain_q <= '0;
    end else begin
      for (int e = 0; e < Recvs; e++) begin
        out_entry_q[e] <= out_entry_q[e]
            + ((s1_counted_q && s1_entry_q == aln_ot_idx_t'(e)) ? BudgetWidth'(s1_bytes_q) : '0)
            - ((ret_arr_valid_q && ret_arr_entry_q == aln_ot_idx_t'(e)) ? ret_arr_bytes_q : '0)
            - ((ret_end_valid_q && ret_end_entry_q == aln_ot_idx_t'(e)) ? ret_end_bytes_q : '0);
      end
      for (int d = 0; d < Domains; d++) begin
        out_domain_q[d] <= out_domain_q[d]
            + ((count_pick && pick_domain == dom_idx_t'(d)) ? BudgetWidth'(pick_bytes) : '0)
            - ((ret_arr_valid_q && ret_arr_domain_q == dom_idx_t'(d)) ? ret_arr_bytes_q : '0)
            - ((ret_end_valid_q && ret_end_domain_q == dom_idx_t'(d)) ? ret_end_bytes_q : '0);
      end
    end
  end

  // Transfer table writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
      graph_q  <= '0;
      parked_q <= '0;
      sized_q  <= '0;
      domain_q <= '0;
    end else begin
      if (pick && pick_buffer) begin
        parked_q[pick_entry] <= 1'b1;
      end
      if (end_valid_i) begin
        parked_q[end_entry_i] <= 1'b0;
      end
      if (relist) begin
        length_q[notice_entry_q] <= notice_bytes_q;
        parked_q[notice_entry_q] <= 1'b0;
        sized_q[notice_entry_q]  <= 1'b1;
      end else if (recv_take) begin
        length_q[append_entry] <= recv_i.length;
        graph_q[append_entry]  <= (recv_i.xfer_kind == XFER_GRAPH);
        parked_q[append_entry] <= 1'b0;
        sized_q[append_entry]  <= 1'b0;
        domain_q[append_entry] <= append_domain;
      end
    end
  end

  // Domain FIFOs: pop with the last chunk, append for a new receive
  logic [Domains-1:0] listed_d;
  aln_ot_idx_t [Domains-1:0] head_d, tail_d;
  aln_ot_idx_t [Recvs-1:0] next_d;

  // Each domain reads its successor beside the pick, so the pop needs only its grant bit
  logic [Domains-1:0] pop_domain, head_is_tail;
  aln_ot_idx_t [Domains-1:0] head_next;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      pop_domain[d]   = pick && pick_grant[d] && chunk_last[d];
      head_is_tail[d] = head_q[d] == tail_q[d];
      head_next[d]    = next_q[head_q[d]];
    end
  end

  always_comb begin
    listed_d = listed_q;
    head_d   = head_q;
    tail_d   = tail_q;
    next_d   = next_q;
    for (int d = 0; d < Domains; d++) begin
      if (pop_domain[d]) begin
        if (head_is_tail[d]) begin
          listed_d[d] = 1'b0;
        end else begin
          head_d[d] = head_next[d];
        end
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

  // Stage 1: transfer details and the low address halves
  recv_info_t info_rdata;

  aln_ram_1r1w #(
      .Width($bits(recv_info_t)),
      .Depth(Recvs)
  ) u_info (
      .clk_i  (clk_i),
      .we_i   (recv_take),
      .waddr_i(recv_i.entry),
      .wdata_i({recv_i.initiator, recv_i.slot, recv_i.src_addr, recv_i.dst_addr}),
      .re_i   (pick),
      .raddr_i(pick_entry),
      .rdata_o(info_rdata)
  );

  xfer_len_t s1_offset_q, s1_total_q;
  logic s1_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_entry_q <= '0;
      s1_offset_q <= '0;
      s1_total_q <= '0;
      s1_bytes_q <= '0;
      s1_last_q <= 1'b0;
      s1_counted_q <= 1'b0;
    end else begin
      s1_valid_q   <= pick;
      s1_counted_q <= count_pick;
      if (pick) begin
        s1_entry_q  <= pick_entry;
        s1_offset_q <= head_offset_q[pick_domain];
        s1_total_q  <= head_total_q[pick_domain];
        s1_bytes_q  <= pick_bytes;
        s1_last_q   <= pick_last && !pick_buffer;
      end
    end
  end

  // Stage 2: low halves plus the offset
  logic [GlobalAddrWidth-HalfWidth-1:0] s2_src_high_q, s2_dst_high_q;
  aln_grant_t s2_grant_q;
  logic s2_src_carry_q, s2_dst_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_src_high_q  <= '0;
      s2_dst_high_q  <= '0;
      s2_grant_q     <= '0;
      s2_src_carry_q <= 1'b0;
      s2_dst_carry_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_src_high_q <= info_rdata.src_addr[GlobalAddrWidth-1:HalfWidth];
        s2_dst_high_q <= info_rdata.dst_addr[GlobalAddrWidth-1:HalfWidth];
        {s2_src_carry_q, s2_grant_q.src_addr[HalfWidth-1:0]} <=
            {1'b0, info_rdata.src_addr[HalfWidth-1:0]} + (HalfWidth + 1)'(s1_offset_q);
        {s2_dst_carry_q, s2_grant_q.dst_addr[HalfWidth-1:0]} <=
            {1'b0, info_rdata.dst_addr[HalfWidth-1:0]} + (HalfWidth + 1)'(s1_offset_q);
        s2_grant_q.dst <= info_rdata.initiator;
        s2_grant_q.slot <= info_rdata.slot;
        s2_grant_q.bytes <= s1_bytes_q;
        s2_grant_q.total <= s1_total_q;
        s2_grant_q.last <= s1_last_q;
        s2_grant_q.xfer_id <= XferIdWidth'(s1_entry_q);
      end
    end
  end

  // Stage 3: high halves into the output FIFO
  aln_grant_t s3_grant;
  logic out_full, out_empty;

  always_comb begin
    s3_grant = s2_grant_q;
    s3_grant.src_addr[GlobalAddrWidth-1:HalfWidth] = s2_src_high_q + HalfWidth'(s2_src_carry_q);
    s3_grant.dst_addr[GlobalAddrWidth-1:HalfWidth] = s2_dst_high_q + HalfWidth'(s2_dst_carry_q);
  end

  aln_fifo #(
      .Width($bits(aln_grant_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s2_valid_q),
      .data_i (s3_grant),
      .full_o (out_full),
      .pop_i  (grant_valid_o && grant_ready_i),
      .data_o (grant_o),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign grant_valid_o = !out_empty;

  // Assertions
  `ALN_ASSERT(RecvDomain_A, recv_valid_i |-> int'(recv_i.domain) < Domains)
  `ALN_ASSERT(RecvLength_A, recv_valid_i |-> recv_i.length != '0)
  `ALN_ASSERT(RecvKind_A, recv_valid_i |-> recv_i.kind == MOVE_RECV)
  `ALN_ASSERT(RecvEntryIdle_A, recv_valid_i |-> out_entry_q[recv_i.entry] == '0)
  `ALN_ASSERT(RecvNotParked_A, recv_take |-> !parked_q[recv_i.entry])
  `ALN_ASSERT(RelistGraph_A, relist |-> graph_q[notice_entry_q] && !sized_q[notice_entry_q])
  `ALN_ASSERT(RelistIdle_A, relist |-> out_entry_q[notice_entry_q] == '0)
  `ALN_ASSERT(OutNoOverflow_A, s2_valid_q |-> !out_full)
  `ALN_ASSERT(
      PickBytes_A,
      pick |-> (pick_bytes != '0 || pick_buffer) && pick_bytes <= ChunkLenWidth'(MaxChunkBytes))
  `ALN_ASSERT(ArrivalTaken_A, arr_valid_q |-> arr_avail <= arr_raw_q)
  `ALN_ASSERT(EndTaken_A, end_valid_q |-> end_avail <= end_raw_q)
  `ALN_ASSERT(PickListed_A, pick |-> listed_q[pick_domain])
  `ALN_ASSERT(PopOneDomain_A, (pop_domain != '0) == pop && $onehot0(pop_domain))
  `ALN_ASSERT(HeadIsFirst_A, pick |-> head_q[pick_domain] == pick_entry)
  `ALN_ASSERT(
      SecondFollowsHead_A,
      second_valid_q[pick_domain] |-> second_entry_q[pick_domain] == next_q[head_q[pick_domain]])
  `ALN_ASSERT_STABLE(GrantStable_A, grant_valid_o, grant_ready_i, grant_o)
  `ALN_COVER(FitPastWaiting_C, pick && ((head_valid_q & ~fits) != '0))
  `ALN_COVER(Refill_C, refill)
  `ALN_COVER(BackToBack_C, pick && s1_valid_q && s1_entry_q == pick_entry)
  `ALN_COVER(RelistHoldsRecv_C, relist && recv_valid_i)
  `ALN_COVER(StrayNotice_C, notice_valid_i && !parked_q[notice_entry_i])

endmodule
