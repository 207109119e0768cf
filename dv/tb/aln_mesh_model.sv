// Mesh of routers between the tiles' links, one packet lock per destination and class
`include "aln_assert.svh"
module aln_mesh_model
  import aln_pkg::*;
  import aln_tb_pkg::*;
#(
  parameter int unsigned NumTiles = 2
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                router_up_i [NumTiles],
  input  logic                tx_valid_i  [NumTiles],
  input  aln_flit_t           tx_flit_i   [NumTiles],
  output logic [VcCount-1:0]  tx_credit_o [NumTiles],
  output logic                rx_valid_o  [NumTiles],
  output aln_flit_t           rx_flit_o   [NumTiles],
  input  logic [VcCount-1:0]  rx_credit_i [NumTiles],
  input  logic                link_up_i   [NumTiles],
  output logic                link_up_o   [NumTiles]
);

  localparam int unsigned OutDepth = 4;
  // Destination address of a DATA head, bits [78:31] of its body
  localparam int unsigned DataAddrLsb = 32 + 31;

  typedef struct {
    aln_flit_t flit;
    longint unsigned time_in;
  } entry_t;

  entry_t in_q[NumTiles][VcCount][$];
  aln_flit_t out_q[NumTiles][VcCount][$];
  int owner[NumTiles][VcCount];
  bit in_packet[NumTiles][VcCount];
  int packet_dst[NumTiles][VcCount];
  int packet_flits[NumTiles][VcCount];
  int packet_expected[NumTiles][VcCount];
  longint unsigned packet_due[NumTiles][VcCount];
  bit head_timed[NumTiles][VcCount];
  int owed[NumTiles][VcCount];
  int credits[NumTiles][VcCount];
  bit initial_given[NumTiles];
  bit was_up[NumTiles];
  bit link_lost[NumTiles];
  bit [2:0] up_before[NumTiles];
  bit discard[NumTiles][VcCount];
  bit tx_mid[NumTiles][VcCount];
  bit divert_mid[NumTiles];
  int model_dst[NumTiles][VcCount];
  bit rx_mid[NumTiles];
  longint unsigned now;
  bit reseeded;
  int hop_state;

  // Counters for rate measurements
  longint unsigned delivered[NumTiles][VcCount];
  longint unsigned packets[NumTiles][VcCount];

  function automatic void reset_state();
    for (int t = 0; t < NumTiles; t++) begin
      for (int v = 0; v < VcCount; v++) begin
        in_q[t][v].delete();
        out_q[t][v].delete();
        owner[t][v] = -1;
        in_packet[t][v] = 1'b0;
        head_timed[t][v] = 1'b0;
        owed[t][v] = 0;
        credits[t][v] = 0;
        delivered[t][v] = 0;
        packets[t][v] = 0;
      end
      initial_given[t] = 1'b0;
      was_up[t] = 1'b0;
      link_lost[t] = 1'b0;
      up_before[t] = '0;
      for (int v = 0; v < VcCount; v++) discard[t][v] = 1'b0;
      for (int v = 0; v < VcCount; v++) tx_mid[t][v] = 1'b0;
      for (int v = 0; v < VcCount; v++) model_dst[t][v] = -1;
      divert_mid[t] = 1'b0;
      rx_mid[t] = 1'b0;
    end
  endfunction

  // With +hop_seed the hop latencies come from a stream of their own, which the simulator's seed
  // and the other draws of the testbenches do not move
  function automatic int hop_latency();
    if (g_hop_seed == 0) return int'($urandom_range(g_hop_max, 1));
    return $dist_uniform(hop_state, 1, g_hop_max);
  endfunction

  // Zero flits of one class, the last one marked
  function automatic aln_flit_t filler(int vc, bit last);
    aln_flit_t flit;
    flit = '0;
    flit.vc = aln_vc_e'(vc);
    flit.last = last;
    return flit;
  endfunction

  // A link was reset at either end. The router forgets its credits and buffers for the tile and
  // drops what was queued toward it. A packet from the tile that had already started toward its
  // destination is ended at once with a flit count that disagrees with its header, so the
  // destination sees a malformed packet instead of losing its framing.
  function automatic void link_down(int t);
    int dst;
    for (int v = 0; v < VcCount; v++) begin
      if (in_packet[t][v] && !discard[t][v]) begin
        dst = packet_dst[t][v];
        if (dst != t && !link_lost[dst]) begin
          if (packet_flits[t][v] + 1 == packet_expected[t][v]) begin
            out_q[dst][v].push_back(filler(v, 1'b0));
          end
          out_q[dst][v].push_back(filler(v, 1'b1));
        end
        if (owner[dst][v] == t) owner[dst][v] = -1;
      end
      in_packet[t][v] = 1'b0;
      discard[t][v] = 1'b0;
      head_timed[t][v] = 1'b0;
      credits[t][v] = 0;
      owed[t][v] = 0;
      in_q[t][v].delete();
      out_q[t][v].delete();

      // Packets from other tiles toward this one lose their remaining flits
      for (int s = 0; s < NumTiles; s++) begin
        if (s != t && in_packet[s][v] && packet_dst[s][v] == t) discard[s][v] = 1'b1;
      end
      if (owner[t][v] >= 0) owner[t][v] = -1;
    end
    initial_given[t] = 1'b0;
    link_lost[t] = 1'b1;
    rx_mid[t] = 1'b0;
    g_cmd_open[t] = 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      now = 0;
      for (int t = 0; t < NumTiles; t++) begin
        tx_credit_o[t] <= '0;
        rx_valid_o[t] <= 1'b0;
        rx_flit_o[t] <= '0;
        link_up_o[t] <= 1'b0;
      end
    end else begin
      if (!reseeded && g_seed != 0) begin
        process::self().srandom(g_seed * 31 + 1000);
        reseeded = 1'b1;
      end
      if (now == 0) hop_state = g_hop_seed;
      now = now + 1;
      for (int t = 0; t < NumTiles; t++) begin
        entry_t entry;
        aln_route_hdr_t hdr;
        int v;

        // Accept from the tile; its credits bound the buffer. The tile sees link_up through a
        // synchronizer, so flits up to the third edge after link_up fell are allowed, and a router
        // side in reset drops what arrives.
        if (tx_valid_i[t]) begin
          v = int'(tx_flit_i[t].vc);
          if (v >= VcCount) begin
            tb_error($sformatf("mesh: tile %0d sent class %0d", t, v));
          end else if (up_before[t] == '0 && (!link_up_o[t] || !initial_given[t])) begin
            tb_error($sformatf("mesh: tile %0d sent before its link was up", t));
          end else if (router_up_i[t]) begin
            if (in_q[t][v].size() >= RxBufferFlits) begin
              tb_error($sformatf("mesh: tile %0d overran class %0d credits", t, v));
            end
            entry.flit = tx_flit_i[t];
            entry.time_in = now;

            // DATA head rewrite asked by a test
            if (v == int'(VC_BULK) && !tx_mid[t][v] && g_data_rewrites > 0
                && t == g_data_rewrite_tile) begin
              entry.flit.data[DataAddrLsb+:GlobalAddrWidth] += GlobalAddrWidth'(g_data_shift);
              g_data_rewritten.push_back(entry.flit.data[DataAddrLsb+:GlobalAddrWidth]);
              g_data_rewrites--;
            end

            // Buffer grants for tests that answer them a second time
            hdr = aln_route_hdr_t'(tx_flit_i[t].data[RouteHdrWidth-1:0]);
            if (v == int'(VC_RSP) && !tx_mid[t][v] && hdr.msg == MSG_GRANT
                && tx_flit_i[t].data[32+29+:10] == '0) begin
              g_buffer_grant_tile.push_back(t);
              g_buffer_grant_xfer.push_back(int'(tx_flit_i[t].data[32+:XferIdWidth]));
            end
            if (v == int'(VC_BULK) && !tx_mid[t][v] && tx_flit_i[t].data[32+21+:10] == '0) begin
              g_empty_data_seen++;
            end
            if (v == int'(VC_BULK) && !tx_mid[t][v] && g_log_data_heads) begin
              g_data_heads.push_back(entry.flit);
              g_data_head_tile.push_back(t);
              g_data_head_cycle.push_back(g_cycle);
            end

            // Chunk grants held back by a test; the sender gets its credits back
            if (v == int'(VC_RSP) && !tx_mid[t][v]) begin
              divert_mid[t] = g_grant_divert && hdr.msg == MSG_GRANT
                  && int'(hdr.dst_tile) == g_grant_divert_tile
                  && tx_flit_i[t].data[32+29+:10] != '0;
            end
            if (!tx_mid[t][v]) begin
              model_dst[t][v] = g_model_tile[hdr.dst_tile] ? int'(hdr.dst_tile) : -1;
            end
            tx_mid[t][v] = !tx_flit_i[t].last;
            if (v == int'(VC_REQ)) g_cmd_open[t] = !tx_flit_i[t].last;
            if (model_dst[t][v] >= 0) begin
              g_model_flits[model_dst[t][v]].push_back(entry.flit);
              owed[t][v]++;
            end else if (v == int'(VC_RSP) && divert_mid[t]) begin
              g_grant_diverted.push_back(entry.flit);
              owed[t][v]++;
            end else begin
              in_q[t][v].push_back(entry);
            end
          end
        end

        // Credits the tile returns for our deliveries, lost while the router side is in reset
        if (router_up_i[t]) begin
          for (int c = 0; c < VcCount; c++) if (rx_credit_i[t][c]) credits[t][c]++;
        end
        for (int c = 0; c < VcCount; c++) begin
          if (credits[t][c] > RxBufferFlits) begin
            tb_error($sformatf("mesh: tile %0d returned too many class %0d credits", t, c));
            credits[t][c] = RxBufferFlits;
          end
        end

        // Either end of a link that was up went down, so the link starts over
        if (was_up[t] && !(router_up_i[t] && link_up_i[t])) link_down(t);
        was_up[t] = router_up_i[t] && link_up_i[t];

        // Initial credits once both ends are up
        if (!initial_given[t] && router_up_i[t] && link_up_i[t]) begin
          initial_given[t] = 1'b1;
          link_lost[t] = 1'b0;
          for (int c = 0; c < VcCount; c++) owed[t][c] += RxBufferFlits;
        end
        for (int c = 0; c < VcCount; c++) g_link_credits[t * 4 + c] = credits[t][c];
        up_before[t] = {up_before[t][1:0], link_up_o[t]};
        link_up_o[t] <= router_up_i[t];
      end

      // Route heads of the input buffers toward their destination
      for (int t = 0; t < NumTiles; t++) begin
        for (int v = 0; v < VcCount; v++) begin
          entry_t entry;
          aln_route_hdr_t hdr;
          int dst;
          if (in_q[t][v].size() == 0) continue;
          entry = in_q[t][v][0];

          // Rest of a packet toward a tile whose link went down
          if (in_packet[t][v] && discard[t][v]) begin
            void'(in_q[t][v].pop_front());
            owed[t][v]++;
            if (entry.flit.last) begin
              in_packet[t][v] = 1'b0;
              discard[t][v] = 1'b0;
            end
            continue;
          end
          if (!in_packet[t][v]) begin
            hdr = aln_route_hdr_t'(entry.flit.data[RouteHdrWidth-1:0]);
            dst = int'(hdr.dst_tile);
            if (dst >= NumTiles) begin
              tb_error($sformatf("mesh: tile %0d sent a packet to tile %0d", t, dst));
              void'(in_q[t][v].pop_front());
              owed[t][v]++;
              continue;
            end
            if (!head_timed[t][v] && int'(hdr.src_tile) != t) begin
              tb_error($sformatf("mesh: packet from tile %0d names source %0d", t, hdr.src_tile));
            end
            // The hop latency runs before the destination is locked, so packets from
            // different sources travel in parallel and only their flits are serialized
            if (!head_timed[t][v]) begin
              head_timed[t][v] = 1'b1;
              packet_due[t][v] = entry.time_in + longint'(hop_latency());
            end
            if (now < packet_due[t][v]) continue;

            // A tile whose link went down and is not yet back gets nothing
            if (link_lost[dst]) begin
              head_timed[t][v] = 1'b0;
              in_packet[t][v] = 1'b1;
              discard[t][v] = 1'b1;
              packet_dst[t][v] = dst;
              continue;
            end
            if (owner[dst][v] >= 0 && owner[dst][v] != t) continue;
            owner[dst][v] = t;
            head_timed[t][v] = 1'b0;
            in_packet[t][v] = 1'b1;
            packet_dst[t][v] = dst;
            packet_flits[t][v] = 0;
            packet_expected[t][v] = int'(hdr.flits);
          end
          dst = packet_dst[t][v];
          if (now < packet_due[t][v] || out_q[dst][v].size() >= OutDepth) continue;
          void'(in_q[t][v].pop_front());
          owed[t][v]++;
          out_q[dst][v].push_back(entry.flit);
          packet_flits[t][v]++;
          if (entry.flit.last) begin
            if (packet_flits[t][v] != packet_expected[t][v]) begin
              tb_error($sformatf("mesh: packet from tile %0d had %0d flits, header says %0d", t,
                                 packet_flits[t][v], packet_expected[t][v]));
            end
            in_packet[t][v] = 1'b0;
            owner[dst][v] = -1;
            packets[dst][v]++;
            if (v == int'(VC_BULK)) begin
              g_bulk_routed[dst] = g_bulk_routed.exists(dst) ? g_bulk_routed[dst] + 1 : 1;
            end
          end
        end
      end

      // Injected packets join a class once no routed packet holds it
      for (int t = 0; t < NumTiles; t++) begin
        int v;
        if (!g_inject_flits.exists(t) || g_inject_flits[t].size() == 0) continue;
        v = int'(g_inject_flits[t][0].vc);
        if (owner[t][v] >= 0 || out_q[t][v].size() > 0 || link_lost[t]) continue;
        while (g_inject_flits[t].size() > 0) begin
          aln_flit_t flit;
          flit = g_inject_flits[t].pop_front();
          out_q[t][v].push_back(flit);
          if (flit.last) break;
        end
      end

      // Deliver one flit per tile per cycle, classes interleaved at random
      for (int t = 0; t < NumTiles; t++) begin
        int ready_vcs[$];
        int v;
        aln_flit_t flit;
        ready_vcs.delete();
        rx_valid_o[t] <= 1'b0;
        for (int c = 0; c < VcCount; c++) begin
          if (out_q[t][c].size() > 0 && credits[t][c] > 0
              && !(c == int'(VC_BULK) && g_bulk_hold[t])) ready_vcs.push_back(c);
        end
        if (ready_vcs.size() > 0 && !g_mesh_hold[t] && $urandom_range(99) < g_ready_percent + 10)
        begin
          v = ready_vcs[$urandom_range(ready_vcs.size() - 1)];
          flit = out_q[t][v].pop_front();
          if (v == int'(VC_BULK)) begin
            if (!rx_mid[t] && g_log_data_heads) begin
              g_bulk_delivered.push_back(flit);
              g_bulk_delivered_tile.push_back(t);
              g_bulk_delivered_cycle.push_back(g_cycle);
            end
            rx_mid[t] = !flit.last;
          end
          rx_flit_o[t] <= flit;
          rx_valid_o[t] <= 1'b1;
          credits[t][v]--;
          delivered[t][v]++;
        end
      end

      // Return credits to the senders, one per class per cycle
      for (int t = 0; t < NumTiles; t++) begin
        logic [VcCount-1:0] pulse;
        pulse = '0;
        for (int c = 0; c < VcCount; c++) begin
          if (c == int'(VC_REQ) && t == g_request_cap_tile && g_request_credit_cap == 0) continue;
          if (g_credit_hold[t][c]) continue;
          if (owed[t][c] > 0
              && (g_credit_percent >= 100 || $urandom_range(99) < g_credit_percent)) begin
            pulse[c] = 1'b1;
            owed[t][c]--;
            if (c == int'(VC_REQ) && t == g_request_cap_tile && g_request_credit_cap > 0) begin
              g_request_credit_cap--;
            end
          end
        end
        tx_credit_o[t] <= pulse;
      end
    end
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_check
    `ALN_ASSERT_KNOWN(TxValidKnown_A, tx_valid_i[t])
    `ALN_ASSERT_KNOWN(RxCreditKnown_A, rx_credit_i[t])
    `ALN_ASSERT_KNOWN(LinkUpKnown_A, link_up_i[t])
    `ALN_ASSERT_KNOWN(TxFlitKnown_A, tx_valid_i[t] ? tx_flit_i[t] : '0)
  end

endmodule
