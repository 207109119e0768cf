// Bulk sink behind the memory port, with a fixed-latency AXI memory and a reading requester
module tb_aln_sink_port;
  import aln_pkg::*;
  import aln_mover_pkg::*;

  localparam aln_tile_t Tile = 7'd5;
  localparam aln_core_id_t Initiator = '{tile: 7'd2, core: 4'd3};
  localparam int unsigned PacketBytes = 512;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Reader = MEMREQ_QUEUE;
  localparam int unsigned Mover = MEMREQ_MOVER;
  localparam longint unsigned ErrBase = 64'h80_0000;
  localparam longint unsigned ReadBase = 64'h40_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  initial #2 rst_n = 1'b0;

  longint unsigned cycle = 0;
  int fails = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    fails++;
    $error("%s", message);
  endfunction

  function automatic aln_gaddr_t to_global(longint unsigned local_addr);
    return aln_gaddr_t'((longint'(Tile) << HomeTileLsb) | local_addr);
  endfunction

  // Memory port with the sink as the mover's requester and one reading requester
  aln_cfg_t cfg;
  logic [MemRequesters-1:0] req_valid, req_ready, wdata_valid, wdata_ready;
  logic [MemRequesters-1:0] rsp_valid, rsp_ready;
  aln_mem_req_t [MemRequesters-1:0] req;
  aln_mem_wdata_t [MemRequesters-1:0] wdata;
  aln_mem_rsp_t [MemRequesters-1:0] rsp;

  logic [ManIdWidth-1:0] awid, arid, bid, rid;
  aln_maddr_t awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [DataWidth-1:0] wdata_bus, rdata;
  logic [DataBytes-1:0] wstrb;

  aln_mem_port u_port (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .wdata_valid_i  (wdata_valid),
      .wdata_i        (wdata),
      .wdata_ready_o  (wdata_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata_bus),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );

  // Sink
  logic recv_valid = 1'b0;
  aln_move_t recv;
  logic hdr_valid = 1'b0;
  logic beat_valid = 1'b0;
  logic hdr_ready, beat_ready;
  aln_data_hdr_t hdr;
  aln_data_beat_t beat;
  logic recv_done_valid, err_valid;
  aln_move_done_t recv_done;
  aln_err_t err;
  logic [ErrLostWidth-1:0] err_lost;
  logic err_hold = 1'b0;
  logic log_stalled = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) err_hold <= 1'b0;
    else if (err_valid) err_hold <= 1'b1;
    else if (!log_stalled) err_hold <= 1'b0;
  end

  aln_mover_sink u_sink (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tile_id_i          (Tile),
      .recv_valid_i       (recv_valid),
      .recv_i             (recv),
      .expect_valid_i     (1'b0),
      .expect_i           ('0),
      .buffer_sent_valid_i(1'b0),
      .buffer_sent_entry_i('0),
      .hdr_valid_i        (hdr_valid),
      .hdr_i              (hdr),
      .hdr_src_i          (Initiator.tile),
      .hdr_ready_o        (hdr_ready),
      .beat_valid_i       (beat_valid),
      .beat_i             (beat),
      .beat_ready_o       (beat_ready),
      .wr_req_valid_o     (req_valid[Mover]),
      .wr_req_o           (req[Mover]),
      .wr_req_ready_i     (req_ready[Mover]),
      .wdata_valid_o      (wdata_valid[Mover]),
      .wdata_o            (wdata[Mover]),
      .wdata_ready_i      (wdata_ready[Mover]),
      .wr_rsp_valid_i     (rsp_valid[Mover] && rsp[Mover].write),
      .wr_rsp_i           (rsp[Mover]),
      .rd_rsp_error_i     (1'b0),
      .recv_done_valid_o  (recv_done_valid),
      .recv_done_o        (recv_done),
      .recv_done_ready_i  (1'b1),
      .expect_done_valid_o(),
      .expect_done_o      (),
      .arrival_valid_o    (),
      .arrival_entry_o    (),
      .arrival_bytes_o    (),
      .notice_valid_o     (),
      .notice_entry_o     (),
      .notice_bytes_o     (),
      .stream_err_valid_i (1'b0),
      .stream_err_i       ('0),
      .err_valid_o        (err_valid),
      .err_o              (err),
      .err_ready_i        (!err_hold),
      .err_lost_o         (err_lost)
  );

  // The mover takes every response, as the payload mover does
  assign rsp_ready[Mover] = 1'b1;

  // Idle requesters
  for (genvar r = 0; r < MemRequesters; r++) begin : g_idle
    if (r != Reader && r != Mover) begin : g_one
      assign req_valid[r] = 1'b0;
      assign req[r] = '0;
      assign wdata_valid[r] = 1'b0;
      assign wdata[r] = '0;
      assign rsp_ready[r] = 1'b1;
    end
  end

  assign rsp_ready[Reader] = 1'b1;

  // AXI memory with a fixed latency. Every write at or above ErrBase gets SLVERR.
  int unsigned latency = 400;

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    longint unsigned due;
  } burst_t;

  burst_t aw_wait[$];
  burst_t b_wait[$];
  burst_t r_wait[$];
  int unsigned w_beats = 0;
  int unsigned r_sent = 0;
  int unsigned writes_out = 0;
  int unsigned writes_peak = 0;

  assign awready = 1'b1;
  assign wready = 1'b1;
  assign arready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      if (awvalid) begin
        aw_wait.push_back('{awid, longint'(awaddr), int'(awlen) + 1, 0});
        writes_out++;
        if (writes_out > writes_peak) writes_peak = writes_out;
      end
      if (wvalid) begin
        w_beats++;
        if (wlast) begin
          automatic burst_t b = aw_wait.pop_front();
          if (w_beats != b.beats) fail("write burst length");
          w_beats = 0;
          b.due = cycle + latency;
          b_wait.push_back(b);
        end
      end
      if (arvalid) r_wait.push_back('{arid, longint'(araddr), int'(arlen) + 1, cycle + latency});

      if (bvalid && bready) writes_out--;
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (b_wait.size() != 0 && b_wait[0].due <= cycle) begin
          automatic burst_t b = b_wait.pop_front();
          bvalid <= 1'b1;
          bid <= ManIdWidth'(b.id);
          bresp <= (b.addr >= ErrBase) ? RESP_SLVERR : RESP_OKAY;
        end
      end
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (r_wait.size() != 0 && r_wait[0].due <= cycle) begin
          rvalid <= 1'b1;
          rid <= ManIdWidth'(r_wait[0].id);
          rdata <= '0;
          rresp <= RESP_OKAY;
          rlast <= (r_sent + 1 == r_wait[0].beats);
          if (r_sent + 1 == r_wait[0].beats) begin
            void'(r_wait.pop_front());
            r_sent = 0;
          end else begin
            r_sent++;
          end
        end
      end
    end
  end

  // Second requester: 8-byte reads and writes in turn, one at a time with a gap, and the latency
  // of each from its request to its data or write response
  bit reading = 1'b0;
  bit read_busy = 1'b0;
  bit next_write = 1'b0;
  int unsigned read_gap = 6;
  int unsigned read_wait = 0;
  longint unsigned read_start = 0;
  longint unsigned read_latency_max = 0;
  longint unsigned write_latency_max = 0;
  int unsigned reads_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid[Reader] <= 1'b0;
      req[Reader] <= '0;
      wdata_valid[Reader] <= 1'b0;
      wdata[Reader] <= '0;
      read_busy = 1'b0;
    end else begin
      if (req_valid[Reader] && req_ready[Reader]) begin
        req_valid[Reader] <= 1'b0;
      end
      if (wdata_valid[Reader] && wdata_ready[Reader]) begin
        wdata_valid[Reader] <= 1'b0;
      end
      if (rsp_valid[Reader] && rsp[Reader].last) begin
        if (rsp[Reader].write) begin
          if (cycle - read_start > write_latency_max) write_latency_max = cycle - read_start;
        end else begin
          if (cycle - read_start > read_latency_max) read_latency_max = cycle - read_start;
        end
        reads_done++;
        read_busy = 1'b0;
        read_wait = read_gap;
      end else if (read_wait != 0) begin
        read_wait--;
      end else if (reading && !read_busy) begin
        read_busy = 1'b1;
        read_start = cycle + 1;
        req_valid[Reader] <= 1'b1;
        req[Reader].write <= next_write;
        req[Reader].addr <= MemAddrWidth'(ReadBase + 64 * (reads_done % 64));
        req[Reader].bytes <= MemLenWidth'(8);
        req[Reader].tag <= MemTagWidth'(reads_done % 16);
        if (next_write) begin
          wdata_valid[Reader] <= 1'b1;
          wdata[Reader] <= '{data: '0, strb: DataBytes'(8'hff), last: 1'b1};
        end
        next_write = !next_write;
      end
    end
  end

  // Link side: back-to-back headers and beats
  aln_data_hdr_t hdr_queue[$];
  aln_data_beat_t beat_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid  <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      if (!hdr_valid || hdr_ready) begin
        if (hdr_valid) void'(hdr_queue.pop_front());
        hdr_valid <= hdr_queue.size() != 0;
        if (hdr_queue.size() != 0) hdr <= hdr_queue[0];
      end
      if (!beat_valid || beat_ready) begin
        if (beat_valid) void'(beat_queue.pop_front());
        beat_valid <= beat_queue.size() != 0;
        if (beat_queue.size() != 0) beat <= beat_queue[0];
      end
    end
  end

  function automatic void send_packet(int unsigned entry, longint unsigned dst, int unsigned bytes,
                                      bit last, int unsigned total);
    aln_data_hdr_t h;
    int unsigned beats;
    h = '0;
    h.kind = XFER_ENQ;
    h.xfer_id = XferIdWidth'(entry);
    h.dst_addr = to_global(dst);
    h.bytes = ChunkLenWidth'(bytes);
    h.last = last;
    h.total = XferLenWidth'(total);
    hdr_queue.push_back(h);
    beats = ((dst % DataBytes) + bytes + DataBytes - 1) / DataBytes;
    for (int b = 0; b < beats; b++) begin
      aln_data_beat_t d;
      d = '0;
      for (int l = 0; l < DataBytes; l++) begin
        automatic longint unsigned a = (dst / DataBytes + b) * DataBytes + l;
        d.strb[l] = (a >= dst) && (a < dst + bytes);
        d.data[8*l+:8] = 8'(a);
      end
      d.last = (b == beats - 1);
      beat_queue.push_back(d);
    end
  endfunction

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic open_recv(int unsigned entry, longint unsigned base, int unsigned length);
    @(posedge clk);
    recv_valid <= 1'b1;
    recv <= '0;
    recv.kind <= MOVE_RECV;
    recv.entry <= aln_ot_idx_t'(entry);
    recv.initiator <= Initiator;
    recv.dst_addr <= to_global(base);
    recv.length <= XferLenWidth'(length);
    recv.xfer_kind <= XFER_ENQ;
    @(posedge clk);
    recv_valid <= 1'b0;
  endtask

  // Receives of 2,048 bytes in 512-byte packets that start 64 bytes into a 256-byte block, so
  // every packet is written in three pieces
  int unsigned ended = 0;
  int unsigned ended_error = 0;
  int unsigned records = 0;
  int unsigned lost = 0;
  int unsigned ids_peak = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (recv_done_valid) begin
        ended++;
        if (recv_done.error) ended_error++;
      end
      if (err_valid) records++;
      lost += err_lost;
      if ($countones(u_sink.u_log.busy_q) > ids_peak) ids_peak = $countones(u_sink.u_log.busy_q);
    end
  end

  task automatic run_receives(longint unsigned region, int unsigned receives);
    for (int r = 0; r < receives; r++) begin
      open_recv(r, region + r * 4096 + 64, 2048);
    end
    for (int p = 0; p < 4; p++) begin
      for (int r = 0; r < receives; r++) begin
        send_packet(r, region + r * 4096 + 64 + p * PacketBytes, PacketBytes, p == 3, 2048);
      end
    end
  endtask

  string test_case = "d1";

  initial begin
    void'($value$plusargs("case=%s", test_case));
    cfg = '0;
    for (int r = 0; r < MemRequesters; r++) cfg.mem_share[r] = WeightWidth'(1);
    cycles(3);
    rst_n = 1'b1;
    cycles(5);

    if (test_case == "d1") begin
      // 400-cycle memory and 16 receives of 48 pieces each, so the sink's writes alone keep
      // every write entry of the port taken
      latency = 400;
      run_receives(64'h10_0000, 16);
      while (ended < 16 && cycle < Watchdog - 1000) cycles(1);
      $display("d1: %0d receives ended, %0d with an error, port writes at most %0d of %0d",
               ended, ended_error, writes_peak, WriteMax);
      $display("d1: at most %0d of %0d write IDs of the sink in use", ids_peak,
               2 ** $clog2(WriteMax + 8));
      if (ended != 16 || ended_error != 0) fail("d1: receives did not all end cleanly");
      if (writes_peak != WriteMax) fail("d1: the sink's writes did not fill the port's writes");
    end else if (test_case == "d3") begin
      // The reads of another requester alone, then beside two receives whose every write fails
      // while the log is held, so the sink can queue only four records
      longint unsigned quiet_max, quiet_write_max;
      latency = 100;
      reading = 1'b1;
      cycles(3000);
      quiet_max = read_latency_max;
      quiet_write_max = write_latency_max;
      read_latency_max = 0;
      write_latency_max = 0;
      log_stalled = 1'b1;
      run_receives(ErrBase, 2);
      while (ended < 2 && cycle < Watchdog - 1000) cycles(1);
      cycles(500);
      reading = 1'b0;
      log_stalled = 1'b0;
      cycles(300);
      $display("d3: read latency at most %0d cycles alone and %0d beside the failed writes",
               quiet_max, read_latency_max);
      $display("d3: write latency at most %0d cycles alone and %0d beside the failed writes",
               quiet_write_max, write_latency_max);
      $display("d3: %0d records logged and %0d counted as lost for %0d failed writes", records,
               lost, 2 * 4 * 3);
      if (ended != 2 || ended_error != 2) fail("d3: the failed receives did not both end");
      if (read_latency_max > quiet_max + 16) fail("d3: the reads waited for the error log");
      if (write_latency_max > quiet_write_max + 16) begin
        fail("d3: the writes waited for the error log");
      end
      if (records + lost != 2 * 4 * 3) fail("d3: records neither logged nor counted");
      if (records != 5) fail("d3: the holding register and the queue should keep five records");
    end else begin
      $fatal(1, "unknown case %s", test_case);
    end

    if (fails == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * Watchdog);
    $fatal(1, "watchdog: cycle limit reached");
  end

endmodule
