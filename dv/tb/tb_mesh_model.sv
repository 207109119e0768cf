// Self-test of the mesh model with three credit-following endpoints
module tb_mesh_model
  import aln_pkg::*;
  import aln_tb_pkg::*;
();
  localparam int unsigned NumTiles = 3;
  localparam int unsigned Packets = 300;

  logic clk;
  logic rst_n;
  logic                router_up [NumTiles];
  logic                tx_valid  [NumTiles];
  aln_flit_t           tx_flit   [NumTiles];
  logic [VcCount-1:0]  tx_credit [NumTiles];
  logic                rx_valid  [NumTiles];
  aln_flit_t           rx_flit   [NumTiles];
  logic [VcCount-1:0]  rx_credit [NumTiles];
  logic                link_up_o [NumTiles];
  logic                link_up_i [NumTiles];

  // Expected flits per destination, source and class
  aln_flit_t expected[NumTiles][NumTiles][VcCount][$];
  int received;
  int sent;
  int generated;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  aln_mesh_model #(
    .NumTiles(NumTiles)
  ) u_mesh (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .router_up_i (router_up),
    .tx_valid_i  (tx_valid),
    .tx_flit_i   (tx_flit),
    .tx_credit_o (tx_credit),
    .rx_valid_o  (rx_valid),
    .rx_flit_o   (rx_flit),
    .rx_credit_i (rx_credit),
    .link_up_i   (link_up_o),
    .link_up_o   (link_up_i)
  );

  for (genvar t = 0; t < NumTiles; t++) begin : g_end
    int credits[VcCount];
    aln_flit_t pending[VcCount][$];
    int to_return[VcCount];
    int remaining;
    bit returned_initial;
    int current_source[VcCount];
    bit in_packet[VcCount];

    // Sender: random packets, classes interleaved, only with a credit
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_valid[t] <= 1'b0;
        rx_credit[t] <= '0;
        link_up_o[t] <= 1'b0;
        foreach (credits[v]) begin
          credits[v] = 0;
          pending[v].delete();
          to_return[v] = 0;
          in_packet[v] = 1'b0;
        end
        remaining = Packets;
        returned_initial = 1'b0;
      end else begin
        int ready_vcs[$];
        logic [VcCount-1:0] pulse;
        link_up_o[t] <= 1'b1;
        for (int v = 0; v < VcCount; v++) if (tx_credit[t][v]) credits[v]++;
        if (remaining > 0 && $urandom_range(3) == 0) begin
          int v;
          int length;
          int dst;
          aln_route_hdr_t hdr;
          aln_flit_t flit;
          v = $urandom_range(VcCount - 1);
          if (pending[v].size() < 40) begin
            length = $urandom_range(5, 1);
            dst = $urandom_range(NumTiles - 1);
            hdr.dst_tile = aln_tile_t'(dst);
            hdr.src_tile = aln_tile_t'(t);
            hdr.msg = MSG_CMD;
            hdr.flits = 9'(length);
            for (int i = 0; i < length; i++) begin
              flit.data = FlitWidth'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                      $urandom, $urandom});
              if (i == 0) flit.data[RouteHdrWidth-1:0] = hdr;
              flit.last = (i == length - 1);
              flit.vc = aln_vc_e'(v);
              pending[v].push_back(flit);
              expected[dst][t][v].push_back(flit);
            end
            remaining--;
            generated++;
          end
        end
        tx_valid[t] <= 1'b0;
        ready_vcs.delete();
        for (int v = 0; v < VcCount; v++) begin
          if (pending[v].size() > 0 && credits[v] > 0) ready_vcs.push_back(v);
        end
        if (ready_vcs.size() > 0 && link_up_i[t]) begin
          int v;
          v = ready_vcs[$urandom_range(ready_vcs.size() - 1)];
          tx_flit[t] <= pending[v].pop_front();
          tx_valid[t] <= 1'b1;
          credits[v]--;
          sent++;
        end

        // Receiver: check order per source and class, free buffers after a while
        if (rx_valid[t]) begin
          int v;
          int source;
          aln_route_hdr_t hdr_in;
          v = int'(rx_flit[t].vc);
          if (!in_packet[v]) begin
            hdr_in = aln_route_hdr_t'(rx_flit[t].data[RouteHdrWidth-1:0]);
            current_source[v] = int'(hdr_in.src_tile);
            in_packet[v] = 1'b1;
          end
          source = current_source[v];
          if (expected[t][source][v].size() == 0 || expected[t][source][v][0] != rx_flit[t]) begin
            tb_error($sformatf("tile %0d: unexpected flit from %0d class %0d", t, source, v));
          end else begin
            void'(expected[t][source][v].pop_front());
          end
          if (rx_flit[t].last) in_packet[v] = 1'b0;
          to_return[v]++;
          received++;
        end
        if (!returned_initial && link_up_i[t]) begin
          returned_initial = 1'b1;
          foreach (to_return[v]) to_return[v] += RxBufferFlits;
        end
        pulse = '0;
        for (int v = 0; v < VcCount; v++) begin
          if (to_return[v] > 0 && $urandom_range(2) == 0) begin
            pulse[v] = 1'b1;
            to_return[v]--;
          end
        end
        rx_credit[t] <= pulse;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    foreach (router_up[t]) router_up[t] = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int t = 0; t < NumTiles; t++) begin
      repeat ($urandom_range(5)) @(posedge clk);
      router_up[t] <= 1'b1;
    end
    for (int waited = 0; waited < 200000; waited += 100) begin
      repeat (100) @(posedge clk);
      if (generated == NumTiles * Packets && received == sent) break;
    end
    repeat (200) @(posedge clk);
    foreach (expected[d, s, v]) begin
      if (expected[d][s][v].size() != 0) begin
        tb_error($sformatf("%0d flits from %0d to %0d class %0d never arrived",
                           expected[d][s][v].size(), s, d, v));
      end
    end
    $display("mesh: %0d flits sent, %0d received", sent, received);
    if (received == 0 || received != sent) tb_error("mesh: flit count mismatch");
    if (g_errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
