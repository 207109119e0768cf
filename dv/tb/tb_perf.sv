// Top for the target measurements: real engines on every tile, home tile 0
`include "aln_assert.svh"
module tb_perf
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_perf_pkg::*;
#(
  parameter int unsigned NumTiles = 16,
  parameter int unsigned WatchdogCycles = 3000000
);

  localparam int unsigned PacketBits = 4 * FlitWidth;

  logic clk;
  logic tile_rst_n [NumTiles];
  logic tx_valid   [NumTiles];
  aln_flit_t tx_flit [NumTiles];
  logic rx_valid   [NumTiles];
  aln_flit_t rx_flit [NumTiles];

  initial clk = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) g_cycle <= g_cycle + 1;

  aln_tile_array #(
    .NumTiles(NumTiles),
    .Checks  (1'b0)
  ) u_tiles (
    .clk_i      (clk),
    .tile_rst_no(tile_rst_n),
    .tx_valid_o (tx_valid),
    .tx_flit_o  (tx_flit),
    .rx_valid_o (rx_valid),
    .rx_flit_o  (rx_flit)
  );

  // Packets leaving the home: RESULTs mark completions of remote commands
  aln_route_hdr_t        tx_route [VcCount];
  logic [PacketBits-1:0] tx_body  [VcCount];
  int unsigned           tx_count [VcCount];

  always @(posedge clk) begin : home_tx_monitor
    int v;
    if (!tile_rst_n[HomeTile]) begin
      for (int c = 0; c < VcCount; c++) tx_count[c] = 0;
    end else if (tx_valid[HomeTile]) begin
      v = int'(tx_flit[HomeTile].vc);
      if (tx_count[v] == 0) begin
        tx_route[v] = aln_route_hdr_t'(tx_flit[HomeTile].data[RouteHdrWidth-1:0]);
        tx_body[v] = PacketBits'(tx_flit[HomeTile].data >> MsgBodyLsb);
      end else begin
        tx_body[v] |= PacketBits'(tx_flit[HomeTile].data)
            << (FlitWidth - MsgBodyLsb + (tx_count[v] - 1) * FlitWidth);
      end
      tx_count[v]++;
      if (tx_flit[HomeTile].last) begin
        if (tx_route[v].msg == MSG_RESULT) begin
          home_result(aln_result_t'(tx_body[v][$bits(aln_result_t)-1:0]));
        end
        if (tx_route[v].msg == MSG_GRANT) begin
          home_grant(aln_grant_t'(tx_body[v][$bits(aln_grant_t)-1:0]));
        end
        tx_count[v] = 0;
      end
    end
  end

  // Packets entering the home: DATA headers give the payload bytes on the bulk class, CMDs start
  // the traced enqueues
  aln_route_hdr_t        rx_route [VcCount];
  logic [PacketBits-1:0] rx_body  [VcCount];
  int unsigned           rx_count [VcCount];

  always @(posedge clk) begin : home_rx_monitor
    int v;
    if (!tile_rst_n[HomeTile]) begin
      for (int c = 0; c < VcCount; c++) rx_count[c] = 0;
    end else if (rx_valid[HomeTile]) begin
      v = int'(rx_flit[HomeTile].vc);
      if (rx_count[v] == 0) begin
        rx_route[v] = aln_route_hdr_t'(rx_flit[HomeTile].data[RouteHdrWidth-1:0]);
        rx_body[v] = PacketBits'(rx_flit[HomeTile].data >> MsgBodyLsb);
        if (rx_route[v].msg == MSG_DATA) begin
          home_data(int'(rx_route[v].src_tile),
                    aln_data_hdr_t'(rx_flit[HomeTile].data[MsgBodyLsb+:$bits(aln_data_hdr_t)]));
        end
      end else if (rx_route[v].msg == MSG_CMD && rx_count[v] < 4) begin
        rx_body[v] |= PacketBits'(rx_flit[HomeTile].data)
            << (FlitWidth - MsgBodyLsb + (rx_count[v] - 1) * FlitWidth);
      end
      if (v == int'(VC_BULK)) home_bulk_flit();
      if (rx_flit[HomeTile].last && rx_route[v].msg == MSG_CMD) begin
        home_cmd(int'(rx_route[v].src_tile), aln_cmd_t'(rx_body[v][$bits(aln_cmd_t)-1:0]));
      end
      rx_count[v] = rx_flit[HomeTile].last ? 0 : rx_count[v] + 1;
    end
  end

  // Memory traffic of the home for the stage breakdown
  always @(posedge clk) begin : home_memory_monitor
    if (tile_rst_n[HomeTile]) begin
      if (u_tiles.g_tile[HomeTile].arvalid && u_tiles.g_tile[HomeTile].arready) begin
        home_read_request(int'(u_tiles.g_tile[HomeTile].arid), u_tiles.g_tile[HomeTile].araddr,
                          int'(u_tiles.g_tile[HomeTile].arlen) + 1);
      end
      if (u_tiles.g_tile[HomeTile].rvalid && u_tiles.g_tile[HomeTile].rready) begin
        home_read_beat(int'(u_tiles.g_tile[HomeTile].rid), u_tiles.g_tile[HomeTile].rdata);
      end
      if (u_tiles.g_tile[HomeTile].awvalid && u_tiles.g_tile[HomeTile].awready) begin
        home_write_request(int'(u_tiles.g_tile[HomeTile].awid), u_tiles.g_tile[HomeTile].awaddr,
                           int'(u_tiles.g_tile[HomeTile].awlen) + 1);
      end
      if (u_tiles.g_tile[HomeTile].u_nma.u_queue_mgr.c_fire
          && u_tiles.g_tile[HomeTile].u_nma.u_queue_mgr.c_issue
          && u_tiles.g_tile[HomeTile].u_nma.u_queue_mgr.issue_in.write) begin
        home_slot_decided(u_tiles.g_tile[HomeTile].u_nma.u_queue_mgr.issue_in.addr);
      end
      if (u_tiles.g_tile[HomeTile].u_nma.mem_req_valid[MEMREQ_QUEUE]
          && u_tiles.g_tile[HomeTile].u_nma.mem_req[MEMREQ_QUEUE].write) begin
        home_port_write(u_tiles.g_tile[HomeTile].u_nma.mem_req[MEMREQ_QUEUE].addr,
                        u_tiles.g_tile[HomeTile].u_nma.mem_req_ready[MEMREQ_QUEUE]);
      end
      if (u_tiles.g_tile[HomeTile].u_nma.u_queue_mgr.mem_wdata_valid_o) begin
        home_qm_owed(!u_tiles.g_tile[HomeTile].u_nma.u_queue_mgr.mem_wdata_ready_i);
      end
      if (u_tiles.g_tile[HomeTile].bvalid && u_tiles.g_tile[HomeTile].bready) begin
        home_write_done(int'(u_tiles.g_tile[HomeTile].bid));
      end
    end
  end

  // Probes inside the home engine for the breakdown of the traced enqueues
  always @(posedge clk) begin : home_inner_monitor
    if (tile_rst_n[HomeTile]) begin
      if (u_tiles.g_tile[HomeTile].u_nma.adm_alloc_valid
          && u_tiles.g_tile[HomeTile].u_nma.adm_alloc_ready) begin
        inner_alloc(u_tiles.g_tile[HomeTile].u_nma.adm_alloc);
      end
      if (u_tiles.g_tile[HomeTile].u_nma.ot_disp_valid
          && u_tiles.g_tile[HomeTile].u_nma.ot_disp_ready) begin
        inner_dispatch(u_tiles.g_tile[HomeTile].u_nma.ot_disp);
      end
      foreach (stage_traced[key]) begin
        int index;
        int cls;
        index = (key / 16) * CoreSlots + key % 16;
        cls = int'(u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.class_q[index]);
        inner_admission(key, u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.ready_q[index],
                        u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.room[cls],
                        u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.reserved[cls]
                            ? u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.avail >= 0
                            : u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.avail >= 1,
                        u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.reserved[cls]
                            || u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.part_room[cls],
                        u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.class_open[cls][1],
                        u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.take_q[index],
                        1'b1);
        if (u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.commit
            && int'(u_tiles.g_tile[HomeTile].u_nma.u_admission.u_arb.commit_index) == index) begin
          inner_adm_grant(key);
        end
      end
      if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.recv_take) begin
        inner_listed(int'(u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.recv_i.entry));
      end
      for (int d = 0; d < Domains; d++) begin
        inner_head(u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.head_valid_q[d],
                   int'(u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.head_entry_q[d]),
                   u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.pick
                       && u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.pick_grant[d],
                   u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.room,
                   u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.fits[d],
                   u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.credit[d],
                   u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.refill);
      end
      if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.grant_valid_o
          && u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.grant_ready_i) begin
        inner_grant_out(int'(u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.grant_o.xfer_id));
      end
    end
  end

  // The initiators' side of the traced enqueues: GRANTs in, source reads and DATA heads out
  for (genvar t = 0; t < NumTiles; t++) begin : g_initiator_monitor
    if (t != HomeTile) begin : g_remote
      bit tx_mid [VcCount];
      bit rx_mid [VcCount];

      always @(posedge clk) begin
        aln_route_hdr_t route;
        aln_data_hdr_t data;
        if (tile_rst_n[HomeTile] && stage_traced.size() > 0) begin
          if (rx_valid[t]) begin
            if (!rx_mid[rx_flit[t].vc]) begin
              route = aln_route_hdr_t'(rx_flit[t].data[RouteHdrWidth-1:0]);
              if (route.msg == MSG_GRANT) begin
                after_grant_in(t, aln_grant_t'(rx_flit[t].data[MsgBodyLsb+:$bits(aln_grant_t)]));
              end
            end
            rx_mid[rx_flit[t].vc] = !rx_flit[t].last;
          end
          if (tx_valid[t]) begin
            if (!tx_mid[tx_flit[t].vc]) begin
              route = aln_route_hdr_t'(tx_flit[t].data[RouteHdrWidth-1:0]);
              if (route.msg == MSG_DATA) begin
                data = aln_data_hdr_t'(tx_flit[t].data[MsgBodyLsb+:$bits(aln_data_hdr_t)]);
                after_data_out(data.dst_addr);
              end
            end
            tx_mid[tx_flit[t].vc] = !tx_flit[t].last;
          end
          if (u_tiles.g_tile[t].arvalid && u_tiles.g_tile[t].arready) begin
            after_read_request(t, int'(u_tiles.g_tile[t].arid), u_tiles.g_tile[t].araddr);
          end
          if (u_tiles.g_tile[t].rvalid && u_tiles.g_tile[t].rready
              && u_tiles.g_tile[t].rlast) begin
            after_read_last(t, int'(u_tiles.g_tile[t].rid));
          end
        end
      end
    end
  end

  // Grant loop of the payload test: the scheduler, GRANT and DATA heads on every tile's port and
  // the sink's arrivals, with the scheduler's state in every cycle
  bit loop_tx_mid [NumTiles][VcCount];
  bit loop_rx_mid [NumTiles][VcCount];

  always @(posedge clk) begin : grant_loop_monitor
    aln_route_hdr_t route;
    aln_grant_t grant;
    aln_data_hdr_t data;
    longint unsigned out_bytes;
    int state;
    int link;
    if (tile_rst_n[HomeTile] && loop_expected != 0) begin
      if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.s2_valid_q) begin
        loop_mark(0, u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.s3_grant.dst_addr);
      end
      if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.grant_valid_o
          && u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.grant_ready_i) begin
        loop_mark(1, u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.grant_o.dst_addr);
      end

      for (int t = 0; t < NumTiles; t++) begin
        if (tx_valid[t]) begin
          if (!loop_tx_mid[t][tx_flit[t].vc]) begin
            route = aln_route_hdr_t'(tx_flit[t].data[RouteHdrWidth-1:0]);
            if (t == HomeTile && route.msg == MSG_GRANT) begin
              grant = aln_grant_t'(tx_flit[t].data[MsgBodyLsb+:$bits(aln_grant_t)]);
              loop_mark(2, grant.dst_addr);
            end
            if (t != HomeTile && route.msg == MSG_DATA) begin
              data = aln_data_hdr_t'(tx_flit[t].data[MsgBodyLsb+:$bits(aln_data_hdr_t)]);
              loop_mark(4, data.dst_addr);
            end
          end
          loop_tx_mid[t][tx_flit[t].vc] = !tx_flit[t].last;
        end
        if (rx_valid[t]) begin
          if (!loop_rx_mid[t][rx_flit[t].vc]) begin
            route = aln_route_hdr_t'(rx_flit[t].data[RouteHdrWidth-1:0]);
            if (t != HomeTile && route.msg == MSG_GRANT) begin
              grant = aln_grant_t'(rx_flit[t].data[MsgBodyLsb+:$bits(aln_grant_t)]);
              loop_mark(3, grant.dst_addr);
            end
            if (t == HomeTile && route.msg == MSG_DATA) begin
              data = aln_data_hdr_t'(rx_flit[t].data[MsgBodyLsb+:$bits(aln_data_hdr_t)]);
              loop_mark(5, data.dst_addr);
            end
          end
          loop_rx_mid[t][rx_flit[t].vc] = !rx_flit[t].last;
        end
      end
      if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.arrival_valid_o) begin
        loop_mark(6, u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_track.h1_hdr_q.dst_addr);
      end

      if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.pick) state = 0;
      else if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.listed_q == '0) state = 1;
      else if (!u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.room) state = 2;
      else if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.fits == '0) state = 3;
      else if (u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.candidate == '0) state = 4;
      else state = 5;
      out_bytes = 0;
      for (int d = 0; d < Domains; d++) begin
        out_bytes += longint'(u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_grant.out_domain_q[d]);
      end
      if (!rx_valid[HomeTile]) link = 2;
      else if (rx_flit[HomeTile].vc == VC_BULK) link = 0;
      else link = 1;
      loop_cycle(state, out_bytes, link);
      loop_flags({u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_write.beat_empty
                      && !u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_write.seg_empty,
                  u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_write.wdata_valid_o
                      && !u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_write.wdata_ready_i,
                  u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_write.wr_req_valid_o
                      && !u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_write.wr_req_ready_i,
                  u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_write.decision_full_o,
                  u_tiles.g_tile[HomeTile].u_nma.u_payload_mover.u_sink.u_write.beat_full,
                  u_tiles.u_mesh.out_q[HomeTile][VC_BULK].size() > 0
                      && u_tiles.u_mesh.credits[HomeTile][VC_BULK] == 0},
                 int'(u_tiles.g_tile[HomeTile].u_nma.u_mesh_adapter.u_rx.buf_count[VC_BULK]));
    end
  end

  // Progress lines with +progress
  initial begin
    if ($test$plusargs("progress")) begin
      forever begin
        repeat (10000) @(posedge clk);
        $display("cycle %0d: %0d results and %0d data packets at the home", g_cycle,
                 results.size(), arrivals.size());
      end
    end
  end

  // Watchdog, +watchdog=N overrides
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = WatchdogCycles;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: workload not finished after %0d cycles", limit);
  end

  initial begin
    string name;
    mesh_reset_n = 1'b0;
    for (int t = 0; t < NumTiles; t++) begin
      tile_reset_n[t] = 1'b0;
      aln_tests_pkg::router_up[t] = 1'b0;
    end
    g_num_tiles = NumTiles;
    g_verbose = $test$plusargs("verbose");
    if (!$value$plusargs("TEST=%s", name)) name = "hot_queue";
    if ($value$plusargs("hop_seed=%d", g_hop_seed)) begin
      $display("hop latencies from seed %0d", g_hop_seed);
    end
    @(posedge clk);
    run_perf(name);
    cycles(100);
    if (g_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", g_errors);
    $finish;
  end

endmodule

// Tile counts used by the tests: one, four and fifteen remote tiles
module tb_perf2;
  tb_perf #(.NumTiles(2)) u_top ();
endmodule

module tb_perf5;
  tb_perf #(.NumTiles(5)) u_top ();
endmodule

module tb_perf16;
  tb_perf #(.NumTiles(16)) u_top ();
endmodule
