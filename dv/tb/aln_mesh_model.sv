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
  bit partner_up[NumTiles];
  longint unsigned now;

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
      partner_up[t] = 1'b0;
    end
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
      now = now + 1;
      for (int t = 0; t < NumTiles; t++) begin
        entry_t entry;
        aln_route_hdr_t hdr;
        int v;

        // Accept from the tile; its credits bound the buffer
        if (tx_valid_i[t]) begin
          v = int'(tx_flit_i[t].vc);
          if (v >= VcCount) begin
            tb_error($sformatf("mesh: tile %0d sent class %0d", t, v));
          end else begin
            if (!router_up_i[t] || !initial_given[t]) begin
              tb_error($sformatf("mesh: tile %0d sent before its link was up", t));
            end
            if (in_q[t][v].size() >= RxBufferFlits) begin
              tb_error($sformatf("mesh: tile %0d overran class %0d credits", t, v));
            end
            entry.flit = tx_flit_i[t];
            entry.time_in = now;
            in_q[t][v].push_back(entry);
          end
        end

        // Credits the tile returns for our deliveries
        for (int c = 0; c < VcCount; c++) if (rx_credit_i[t][c]) credits[t][c]++;
        for (int c = 0; c < VcCount; c++) begin
          if (credits[t][c] > RxBufferFlits) begin
            tb_error($sformatf("mesh: tile %0d returned too many class %0d credits", t, c));
            credits[t][c] = RxBufferFlits;
          end
          g_link_credits[t * 4 + c] = credits[t][c];
        end

        // A tile whose link_up falls was reset alone, so its link starts over
        if (partner_up[t] && !link_up_i[t]) begin
          for (int c = 0; c < VcCount; c++) begin
            credits[t][c] = 0;
            owed[t][c] = 0;
            out_q[t][c].delete();
            in_q[t][c].delete();
          end
          initial_given[t] = 1'b0;
        end
        partner_up[t] = link_up_i[t];

        // Initial credits once both ends are up
        if (!initial_given[t] && router_up_i[t] && link_up_i[t]) begin
          initial_given[t] = 1'b1;
          for (int c = 0; c < VcCount; c++) owed[t][c] += RxBufferFlits;
        end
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
              packet_due[t][v] = entry.time_in + longint'($urandom_range(g_hop_max, 1));
            end
            if (now < packet_due[t][v]) continue;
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
          end
        end
      end

      // Deliver one flit per tile per cycle, classes interleaved at random
      for (int t = 0; t < NumTiles; t++) begin
        int ready_vcs[$];
        int v;
        ready_vcs.delete();
        rx_valid_o[t] <= 1'b0;
        for (int c = 0; c < VcCount; c++) begin
          if (out_q[t][c].size() > 0 && credits[t][c] > 0) ready_vcs.push_back(c);
        end
        if (ready_vcs.size() > 0 && $urandom_range(99) < g_ready_percent + 10) begin
          v = ready_vcs[$urandom_range(ready_vcs.size() - 1)];
          rx_flit_o[t] <= out_q[t][v].pop_front();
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
          if (owed[t][c] > 0) begin
            pulse[c] = 1'b1;
            owed[t][c]--;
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
