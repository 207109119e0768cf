// Bulk sink testbench: error records of failed payload writes, range drops, strays and stream errors
module tb_aln_mover_sink;
  import aln_pkg::*;
  import aln_mover_pkg::*;

  localparam aln_tile_t Tile = 7'd5;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned PacketBytes = 512;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  initial #2 rst_n = 1'b0;

  logic recv_valid = 1'b0;
  logic expect_valid = 1'b0;
  aln_move_t recv;
  aln_expect_t expect_req;
  logic hdr_valid = 1'b0;
  logic beat_valid = 1'b0;
  logic hdr_ready, beat_ready;
  aln_data_hdr_t hdr;
  aln_tile_t hdr_src;
  aln_data_beat_t beat;
  logic wr_req_ready = 1'b0;
  logic wdata_ready = 1'b0;
  logic wr_rsp_valid = 1'b0;
  logic wr_req_valid, wdata_valid;
  aln_mem_req_t wr_req;
  aln_mem_wdata_t wdata;
  aln_mem_rsp_t wr_rsp;
  logic recv_done_valid, expect_done_valid, arrival_valid;
  aln_move_done_t recv_done;
  aln_expect_done_t expect_done;
  aln_ot_idx_t arrival_entry;
  logic [ChunkLenWidth-1:0] arrival_bytes;
  logic stream_err_valid = 1'b0;
  logic err_valid;
  aln_err_t stream_err, err;
  logic rd_rsp_error = 1'b0;
  logic [ErrLostWidth-1:0] err_lost;

  // The log's holding register for the sink. It empties in the cycle after it fills unless a test
  // holds it, as the log does while it serves other units.
  logic err_hold = 1'b0;
  logic log_stalled = 1'b0;
  int unsigned log_busy_pct = 0;
  logic err_ready;

  assign err_ready = !err_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_hold <= 1'b0;
    end else if (err_valid) begin
      err_hold <= 1'b1;
    end else if (!log_stalled && ($urandom % 100) >= log_busy_pct) begin
      err_hold <= 1'b0;
    end
  end

  aln_mover_sink u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tile_id_i          (Tile),
      .recv_valid_i       (recv_valid),
      .recv_i             (recv),
      .expect_valid_i     (expect_valid),
      .expect_i           (expect_req),
      .buffer_sent_valid_i(1'b0),
      .buffer_sent_entry_i('0),
      .hdr_valid_i        (hdr_valid),
      .hdr_i              (hdr),
      .hdr_src_i          (hdr_src),
      .hdr_ready_o        (hdr_ready),
      .beat_valid_i       (beat_valid),
      .beat_i             (beat),
      .beat_ready_o       (beat_ready),
      .wr_req_valid_o     (wr_req_valid),
      .wr_req_o           (wr_req),
      .wr_req_ready_i     (wr_req_ready),
      .wdata_valid_o      (wdata_valid),
      .wdata_o            (wdata),
      .wdata_ready_i      (wdata_ready),
      .wr_rsp_valid_i     (wr_rsp_valid),
      .wr_rsp_i           (wr_rsp),
      .rd_rsp_error_i     (rd_rsp_error),
      .recv_done_valid_o  (recv_done_valid),
      .recv_done_o        (recv_done),
      .recv_done_ready_i  (1'b1),
      .expect_done_valid_o(expect_done_valid),
      .expect_done_o      (expect_done),
      .arrival_valid_o    (arrival_valid),
      .arrival_entry_o    (arrival_entry),
      .arrival_bytes_o    (arrival_bytes),
      .notice_valid_o     (),
      .notice_entry_o     (),
      .notice_bytes_o     (),
      .stream_err_valid_i (stream_err_valid),
      .stream_err_i       (stream_err),
      .err_valid_o        (err_valid),
      .err_o              (err),
      .err_ready_i        (err_ready),
      .err_lost_o         (err_lost)
  );

  int fails = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string message);
    fails++;
    $error("%s", message);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  function automatic aln_gaddr_t to_global(longint unsigned local_addr);
    return aln_gaddr_t'((longint'(Tile) << HomeTileLsb) | local_addr);
  endfunction

  // Memory behind the sink: writes that start at a listed address get SLVERR
  bit fail_at[longint unsigned];
  int unsigned lat_min = 3;
  int unsigned lat_max = 40;
  int unsigned ready_pct = 85;

  class write_op;
    longint unsigned addr;
    int unsigned bytes;
    int unsigned tag;
    int unsigned beats;
    int unsigned got;
    longint unsigned due;
    bit error;
  endclass

  write_op data_wait[$];
  write_op rsp_wait[$];
  bit tag_out[int unsigned];
  int unsigned writes_failed = 0;

  // Bytes written, by address, and the records the sink could not queue
  int unsigned byte_writes[longint unsigned];
  int unsigned lost = 0;

  always @(posedge clk) begin
    if (rst_n) lost += err_lost;
  end

  // Read responses share the channel: a failed read that the sink takes raises a stream error in
  // the next cycle, as the streams do
  int unsigned stream_errors_left = 0;
  int unsigned stream_pct = 0;
  longint unsigned stream_addr = 64'h7700_0000;

  // Records of failing writes by piece address, and the order in which their responses were taken
  aln_err_t piece_record[longint unsigned];
  aln_err_t taken_order[$];
  write_op rsp_op;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready     <= 1'b0;
      wdata_ready      <= 1'b0;
      wr_rsp_valid     <= 1'b0;
      wr_rsp           <= '0;
      rd_rsp_error     <= 1'b0;
      stream_err_valid <= 1'b0;
      stream_err       <= '0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        automatic write_op op = new();
        op.addr  = longint'(wr_req.addr);
        op.bytes = wr_req.bytes;
        op.tag   = wr_req.tag;
        op.beats = ((op.addr % DataBytes) + op.bytes + DataBytes - 1) / DataBytes;
        op.got   = 0;
        op.error = fail_at.exists(op.addr);
        if (!wr_req.write) fail("the sink issued a read");
        if (tag_out.exists(op.tag)) fail($sformatf("tag %0d issued while still out", op.tag));
        tag_out[op.tag] = 1'b1;
        data_wait.push_back(op);
      end
      if (wdata_valid && wdata_ready) begin
        if (data_wait.size() == 0) begin
          fail("write data without a request");
        end else begin
          automatic write_op op = data_wait[0];
          for (int l = 0; l < DataBytes; l++) begin
            automatic longint unsigned a = (op.addr / DataBytes + op.got) * DataBytes + l;
            if (wdata.strb[l]) byte_writes[a]++;
          end
          op.got++;
          if (wdata.last != (op.got == op.beats)) fail("write data last flag");
          if (op.got == op.beats) begin
            void'(data_wait.pop_front());
            op.due = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
            rsp_wait.push_back(op);
          end
        end
      end

      // Responses taken by the sink
      stream_err_valid <= rd_rsp_error;
      if (rd_rsp_error) begin
        stream_err.code   <= ERR_MEM_READ;
        stream_err.src    <= '{tile: 7'd1, core: 4'd1};
        stream_err.opcode <= OP_ENQ;
        stream_err.addr   <= aln_gaddr_t'(stream_addr);
        stream_addr += 64;
      end
      if (wr_rsp_valid) begin
        if (rsp_op.error) begin
          writes_failed++;
          if (piece_record.exists(rsp_op.addr)) taken_order.push_back(piece_record[rsp_op.addr]);
        end
        tag_out.delete(rsp_op.tag);
      end
      if (err_valid && !err_ready) fail("an error record was sent while the log could not take it");

      // One response per cycle, a due write in any order or a failed read. The sink takes every
      // response in the cycle it comes.
      begin
        wr_rsp_valid <= 1'b0;
        rd_rsp_error <= 1'b0;
        if (stream_errors_left != 0 && ($urandom % 100) < stream_pct) begin
          rd_rsp_error <= 1'b1;
          stream_errors_left--;
        end else begin
          automatic int due[$];
          foreach (rsp_wait[i]) begin
            if (rsp_wait[i].due <= cycle) due.push_back(i);
          end
          if (due.size() != 0 && ($urandom % 100) < ready_pct) begin
            automatic int pick = due[$urandom%due.size()];
            rsp_op = rsp_wait[pick];
            wr_rsp_valid <= 1'b1;
            wr_rsp       <= '0;
            wr_rsp.write <= 1'b1;
            wr_rsp.last  <= 1'b1;
            wr_rsp.tag   <= MemTagWidth'(rsp_op.tag);
            wr_rsp.error <= rsp_op.error;
            rsp_wait.delete(pick);
          end
        end
      end
      wr_req_ready <= ($urandom % 100) < ready_pct;
      wdata_ready  <= ($urandom % 100) < ready_pct && data_wait.size() != 0;
    end
  end

  // Link side: headers and beats queued by the test, sent with gaps
  aln_data_hdr_t hdr_queue[$];
  aln_tile_t src_queue[$];
  aln_data_beat_t beat_queue[$];
  int unsigned link_pct = 90;

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid  <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      if (!hdr_valid || hdr_ready) begin
        if (hdr_valid) begin
          void'(hdr_queue.pop_front());
          void'(src_queue.pop_front());
        end
        hdr_valid <= 1'b0;
        if (hdr_queue.size() != 0 && ($urandom % 100) < link_pct) begin
          hdr_valid <= 1'b1;
          hdr <= hdr_queue[0];
          hdr_src <= src_queue[0];
        end
      end
      if (!beat_valid || beat_ready) begin
        if (beat_valid) void'(beat_queue.pop_front());
        beat_valid <= 1'b0;
        if (beat_queue.size() != 0 && ($urandom % 100) < link_pct) begin
          beat_valid <= 1'b1;
          beat <= beat_queue[0];
        end
      end
    end
  end

  // The tile at the other end of each transfer, which sends its packets unless a test says
  // otherwise
  aln_tile_t recv_peer[int unsigned];
  aln_tile_t expect_peer[int unsigned];

  function automatic aln_tile_t peer_of(aln_xfer_kind_e kind, int unsigned xfer_id);
    if (kind == XFER_DEQ) return expect_peer.exists(xfer_id) ? expect_peer[xfer_id] : '0;
    return recv_peer.exists(xfer_id) ? recv_peer[xfer_id] : '0;
  endfunction

  function automatic void send_packet(aln_xfer_kind_e kind, int unsigned xfer_id,
                                      longint unsigned dst, int unsigned bytes, bit last,
                                      int unsigned total, int from = -1, byte unsigned fill = 0);
    aln_data_hdr_t h;
    int unsigned beats;
    src_queue.push_back((from < 0) ? peer_of(kind, xfer_id) : aln_tile_t'(from));
    h = '0;
    h.kind = kind;
    h.xfer_id = XferIdWidth'(xfer_id);
    h.dst_addr = to_global(dst);
    h.bytes = ChunkLenWidth'(bytes);
    h.last = last;
    h.total = XferLenWidth'(total);
    hdr_queue.push_back(h);
    beats = bytes == 0 ? 0 : ((dst % DataBytes) + bytes + DataBytes - 1) / DataBytes;
    for (int b = 0; b < beats; b++) begin
      aln_data_beat_t d;
      d = '0;
      for (int l = 0; l < DataBytes; l++) begin
        automatic longint unsigned a = (dst / DataBytes + b) * DataBytes + l;
        d.strb[l] = (a >= dst) && (a < dst + bytes);
        d.data[8*l+:8] = 8'(a) ^ fill;
      end
      d.last = (b == beats - 1);
      beat_queue.push_back(d);
    end
  endfunction

  // Drops decided in the cycle of a failed write response
  int unsigned drop_on_error = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.drop_valid && u_dut.rsp_error) drop_on_error++;
  end

  // Expected records, matched in any order
  aln_err_t expected[$];
  aln_err_t seen[$];

  always @(posedge clk) begin
    if (rst_n && err_valid) seen.push_back(err);
  end

  function automatic aln_err_t record(aln_err_code_e code, aln_core_id_t src, aln_opcode_e opcode,
                                      aln_gaddr_t addr);
    aln_err_t r;
    r.code = code;
    r.src = src;
    r.opcode = opcode;
    r.addr = addr;
    return r;
  endfunction

  // Every piece start of a packet, as the sink cuts it at 256-byte boundaries
  function automatic void pieces_of(longint unsigned dst, int unsigned bytes,
                                    ref longint unsigned starts[$]);
    longint unsigned a = dst;
    starts.delete();
    while (a < dst + bytes) begin
      starts.push_back(a);
      a = (a / MaxBurstBytes + 1) * MaxBurstBytes;
    end
  endfunction

  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic open_recv(int unsigned entry, aln_core_id_t src, longint unsigned base,
                           int unsigned length);
    @(posedge clk);
    recv_valid <= 1'b1;
    recv <= '0;
    recv.kind <= MOVE_RECV;
    recv.entry <= aln_ot_idx_t'(entry);
    recv.initiator <= src;
    recv_peer[entry] = src.tile;
    recv.dst_addr <= to_global(base);
    recv.length <= XferLenWidth'(length);
    recv.xfer_kind <= XFER_ENQ;
    @(posedge clk);
    recv_valid <= 1'b0;
  endtask

  localparam aln_tile_t DeqHome = 7'd4;

  task automatic open_expect(int unsigned core, int unsigned slot, longint unsigned base,
                             int unsigned length, aln_tile_t home = DeqHome);
    @(posedge clk);
    expect_valid <= 1'b1;
    expect_req <= '0;
    expect_req.core <= CoreIdxWidth'(core);
    expect_req.slot <= SlotWidth'(slot);
    expect_req.dst_addr <= to_global(base);
    expect_req.length <= LengthWidth'(length);
    expect_req.home <= home;
    expect_peer[{4'(core), 4'(slot)}] = home;
    @(posedge clk);
    expect_valid <= 1'b0;
  endtask

  // Ends of receives and expectations, checked against the error each should carry
  bit recv_ended[int unsigned];
  bit recv_error[int unsigned];
  bit expect_ended[int unsigned];
  bit expect_error[int unsigned];

  always @(posedge clk) begin
    if (rst_n && recv_done_valid) begin
      recv_ended[recv_done.entry] = 1'b1;
      recv_error[recv_done.entry] = recv_done.error;
    end
    if (rst_n && expect_done_valid) begin
      expect_ended[{expect_done.core, expect_done.slot}] = 1'b1;
      expect_error[{expect_done.core, expect_done.slot}] = expect_done.error;
    end
  end

  task automatic wait_recv(int unsigned entry, bit error, string label);
    int unsigned waited = 0;
    while (!recv_ended.exists(entry) && waited < 20000) begin
      cycles(1);
      waited++;
    end
    if (!recv_ended.exists(entry)) begin
      fail($sformatf("%s: receive %0d did not end", label, entry));
    end else if (recv_error[entry] != error) begin
      fail($sformatf("%s: receive %0d ended with error %0d", label, entry, recv_error[entry]));
    end
    recv_ended.delete(entry);
  endtask

  task automatic wait_expect(int unsigned core, int unsigned slot, bit error, string label);
    int unsigned key = {4'(core), 4'(slot)};
    int unsigned waited = 0;
    while (!expect_ended.exists(key) && waited < 20000) begin
      cycles(1);
      waited++;
    end
    if (!expect_ended.exists(key)) begin
      fail($sformatf("%s: expectation %0d.%0d did not end", label, core, slot));
    end else if (expect_error[key] != error) begin
      fail($sformatf("%s: expectation %0d.%0d ended with error %0d", label, core, slot,
                     expect_error[key]));
    end
    expect_ended.delete(key);
  endtask

  // Compare what was logged with what was expected, then start afresh. A record the sink could
  // not queue is counted as lost, so the records missing must be exactly the ones counted.
  int unsigned lost_mark = 0;

  task automatic check_records(string label);
    int unsigned lost_now;
    cycles(100);
    lost_now = lost - lost_mark;
    lost_mark = lost;
    $display("%s: %0d records logged, %0d lost, %0d expected", label, seen.size(), lost_now,
             expected.size());
    foreach (seen[i]) begin
      int found = -1;
      foreach (expected[j]) begin
        if (found < 0 && expected[j] == seen[i]) found = j;
      end
      if (found < 0) begin
        fail($sformatf("%s: unexpected record code %0d t%0d.c%0d opcode %h address %h", label,
                       seen[i].code, seen[i].src.tile, seen[i].src.core, seen[i].opcode,
                       seen[i].addr));
      end else begin
        expected.delete(found);
      end
    end
    if (expected.size() != lost_now) begin
      foreach (expected[j]) begin
        fail($sformatf("%s: missing record code %0d t%0d.c%0d opcode %h address %h", label,
                       expected[j].code, expected[j].src.tile, expected[j].src.core,
                       expected[j].opcode, expected[j].addr));
      end
      fail($sformatf("%s: %0d records missing, %0d counted as lost", label, expected.size(),
                     lost_now));
    end
    seen.delete();
    expected.delete();
    fail_at.delete();
  endtask

  // A receive of whole packets; fail_piece lists (packet, piece) pairs whose write fails
  task automatic run_recv(int unsigned entry, aln_core_id_t src, longint unsigned base,
                          int unsigned length, int fail_packet[$], int fail_piece[$],
                          string label);
    int unsigned packets = (length + PacketBytes - 1) / PacketBytes;
    open_recv(entry, src, base, length);
    for (int p = 0; p < packets; p++) begin
      longint unsigned dst = base + p * PacketBytes;
      int unsigned bytes = (length - p * PacketBytes < PacketBytes) ? length - p * PacketBytes
                                                                    : PacketBytes;
      longint unsigned starts[$];
      pieces_of(dst, bytes, starts);
      foreach (fail_packet[i]) begin
        if (fail_packet[i] == p) begin
          int unsigned k = (fail_piece[i] < 0) ? starts.size() - 1 : fail_piece[i];
          fail_at[starts[k]] = 1'b1;
          expected.push_back(record(ERR_MEM_WRITE, src, OP_ENQ, to_global(dst)));
        end
      end
      send_packet(XFER_ENQ, entry, dst, bytes, p == packets - 1, length);
    end
    wait_recv(entry, fail_packet.size() != 0, label);
  endtask

  localparam aln_core_id_t CoreA = '{tile: 7'd2, core: 4'd6};
  localparam aln_core_id_t CoreB = '{tile: 7'd3, core: 4'd1};
  localparam aln_core_id_t CoreC = '{tile: 7'd1, core: 4'd2};
  localparam aln_core_id_t CoreD = '{tile: 7'd6, core: 4'd7};

  int none[$];

  initial begin
    void'($value$plusargs("mem_max=%d", lat_max));
    recv_valid   = 1'b0;
    expect_valid = 1'b0;
    recv         = '0;
    expect_req   = '0;
    cycles(3);
    rst_n = 1'b1;
    cycles(5);

    // A clean receive logs nothing
    run_recv(2, CoreA, 64'h2020, 2048, none, none, "clean");
    check_records("clean");

    // First, a middle and the last write of one receive fail; packets start 64 bytes into a
    // burst, so each has three pieces
    run_recv(3, CoreB, 64'h1_0040, 2048, '{0, 1, 3}, '{0, 1, -1}, "first, middle and last");
    check_records("first, middle and last");

    // Same for a dequeue's payload, named by its local core
    begin
      automatic longint unsigned base = 64'h3_0010;
      longint unsigned starts[$];
      open_expect(4, 2, base, 1024);
      for (int p = 0; p < 2; p++) begin
        pieces_of(base + p * PacketBytes, PacketBytes, starts);
        if (p == 1) begin
          fail_at[starts[1]] = 1'b1;
          expected.push_back(record(ERR_MEM_WRITE, '{tile: Tile, core: 4'd4}, OP_DEQ,
                                    to_global(base + p * PacketBytes)));
        end
        send_packet(XFER_DEQ, {4'd4, 4'd2}, base + p * PacketBytes, PacketBytes, p == 1, 1024);
      end
      wait_expect(4, 2, 1'b1, "dequeue");
      check_records("dequeue");
    end

    // Two receives of different cores whose failing writes issue back to back: the last write
    // of one and the first of the other
    begin
      automatic longint unsigned base_c = 64'h4_0000;
      automatic longint unsigned base_d = 64'h5_0080;
      longint unsigned starts[$];
      open_recv(9, CoreC, base_c, 1024);
      open_recv(12, CoreD, base_d, 1024);
      pieces_of(base_c + PacketBytes, PacketBytes, starts);
      fail_at[starts[starts.size()-1]] = 1'b1;
      pieces_of(base_d + PacketBytes, PacketBytes, starts);
      fail_at[starts[0]] = 1'b1;
      expected.push_back(record(ERR_MEM_WRITE, CoreC, OP_ENQ, to_global(base_c + PacketBytes)));
      expected.push_back(record(ERR_MEM_WRITE, CoreD, OP_ENQ, to_global(base_d + PacketBytes)));
      send_packet(XFER_ENQ, 9, base_c, PacketBytes, 1'b0, 1024);
      send_packet(XFER_ENQ, 12, base_d, PacketBytes, 1'b0, 1024);
      send_packet(XFER_ENQ, 9, base_c + PacketBytes, PacketBytes, 1'b1, 1024);
      send_packet(XFER_ENQ, 12, base_d + PacketBytes, PacketBytes, 1'b1, 1024);
      wait_recv(9, 1'b1, "back to back");
      wait_recv(12, 1'b1, "back to back");
      check_records("back to back");
    end

    // A packet outside its live transfer is dropped and names the transfer's core and opcode
    begin
      automatic longint unsigned base = 64'h8_0000;
      automatic longint unsigned deq_base = 64'h8_4000;
      open_recv(14, CoreB, base, 1024);
      open_expect(6, 8, deq_base, 512);
      send_packet(XFER_ENQ, 14, base + 64'h10_0000, 256, 1'b0, 1024);
      expected.push_back(record(ERR_DATA_RANGE, CoreB, OP_ENQ, to_global(base + 64'h10_0000)));
      send_packet(XFER_DEQ, {4'd6, 4'd8}, deq_base + 64'h10_0000, 256, 1'b0, 512);
      expected.push_back(record(ERR_DATA_RANGE, '{tile: Tile, core: 4'd6}, OP_DEQ,
                                to_global(deq_base + 64'h10_0000)));
      send_packet(XFER_ENQ, 14, base, PacketBytes, 1'b0, 1024);
      send_packet(XFER_ENQ, 14, base + PacketBytes, PacketBytes, 1'b1, 1024);
      send_packet(XFER_DEQ, {4'd6, 4'd8}, deq_base, PacketBytes, 1'b1, 512);
      wait_recv(14, 1'b1, "range drop");
      wait_expect(6, 8, 1'b1, "range drop");
      check_records("range drop");
    end

    // Strays name a live transfer but do not belong to it: a last packet with a small total, a
    // packet in range from another tile, a last packet that ends before its total, and a DEQ
    // packet from one slot's home that names another slot. Each is logged with the transfer's name
    // and never written, and every transfer ends on its own packets without an error.
    begin
      automatic longint unsigned base = 64'hE_0000;
      automatic longint unsigned deq_a = 64'hE_4000;
      automatic longint unsigned deq_b = 64'hE_8000;
      automatic int unsigned written = 0;
      byte_writes.delete();
      open_recv(1, CoreA, base, 1024);
      open_expect(3, 1, deq_a, 1024);
      open_expect(3, 2, deq_b, 1024, 7'd6);
      send_packet(XFER_ENQ, 1, base, PacketBytes, 1'b0, 1024);
      send_packet(XFER_ENQ, 1, base, 256, 1'b1, 256, -1, 8'h5a);
      expected.push_back(record(ERR_DATA_RANGE, CoreA, OP_ENQ, to_global(base)));
      send_packet(XFER_ENQ, 1, base + PacketBytes, PacketBytes, 1'b1, 1024, 7, 8'h5a);
      expected.push_back(record(ERR_DATA_RANGE, CoreA, OP_ENQ, to_global(base + PacketBytes)));
      send_packet(XFER_ENQ, 1, base + 256, 256, 1'b1, 1024, -1, 8'h5a);
      expected.push_back(record(ERR_DATA_RANGE, CoreA, OP_ENQ, to_global(base + 256)));
      send_packet(XFER_DEQ, {4'd3, 4'd1}, deq_a, PacketBytes, 1'b0, 1024);
      send_packet(XFER_DEQ, {4'd3, 4'd1}, deq_a, 128, 1'b1, 128, -1, 8'h5a);
      expected.push_back(record(ERR_DATA_RANGE, '{tile: Tile, core: 4'd3}, OP_DEQ,
                                to_global(deq_a)));
      send_packet(XFER_DEQ, {4'd3, 4'd2}, deq_b, PacketBytes, 1'b0, 1024, DeqHome, 8'h5a);
      expected.push_back(record(ERR_DATA_RANGE, '{tile: Tile, core: 4'd3}, OP_DEQ,
                                to_global(deq_b)));
      send_packet(XFER_ENQ, 1, base + PacketBytes, PacketBytes, 1'b1, 1024);
      send_packet(XFER_DEQ, {4'd3, 4'd1}, deq_a + PacketBytes, PacketBytes, 1'b1, 1024);
      send_packet(XFER_DEQ, {4'd3, 4'd2}, deq_b, PacketBytes, 1'b0, 1024);
      send_packet(XFER_DEQ, {4'd3, 4'd2}, deq_b + PacketBytes, PacketBytes, 1'b1, 1024);
      wait_recv(1, 1'b0, "strays");
      wait_expect(3, 1, 1'b0, "strays");
      wait_expect(3, 2, 1'b0, "strays");
      foreach (byte_writes[a]) begin
        written += byte_writes[a];
        if (byte_writes[a] != 1) begin
          fail($sformatf("strays: byte %h written %0d times", a, byte_writes[a]));
        end
      end
      if (written != 3 * 1024) fail($sformatf("strays: %0d bytes written, expected 3072", written));
      check_records("strays");
    end

    // After its receive has ended, a stray still names it, and a stray whose entry never held a
    // receive names tile 0 core 0
    begin
      send_packet(XFER_ENQ, 1, 64'hE_0000 + 64'h10_0000, 256, 1'b0, 1024, 2);
      expected.push_back(record(ERR_DATA_RANGE, CoreA, OP_ENQ, to_global(64'hE_0000 + 64'h10_0000)));
      send_packet(XFER_GRAPH, 1, 64'hE_0000, 0, 1'b0, 1024, 2);
      expected.push_back(record(ERR_DATA_RANGE, '0, OP_GRAPH_RECV, to_global(64'hE_0000)));
      send_packet(XFER_ENQ, 15, 64'hE_0000, 64, 1'b1, 64, 2);
      expected.push_back(record(ERR_DATA_RANGE, '0, OP_ENQ, to_global(64'hE_0000)));
      check_records("ended");
    end

    // Receive R gets an error on the write of its last piece while a packet that names R but lies
    // outside its buffer comes in. We move the packet one cycle at a time across the response, so
    // in one run the drop is decided in the cycle of the failed response. The drop record names R
    // in every run.
    begin
      automatic longint unsigned base = 64'hF_0040;
      automatic int unsigned same_cycle_before = drop_on_error;
      automatic int unsigned lat_min_before = lat_min;
      automatic int unsigned lat_max_before = lat_max;
      automatic int unsigned ready_before = ready_pct;
      longint unsigned starts[$];
      link_pct = 100;
      lat_min = 20;
      lat_max = 20;
      ready_pct = 100;
      for (int delay = 0; delay < 160; delay++) begin
        open_recv(4, CoreB, base, 1024);
        pieces_of(base + PacketBytes, PacketBytes, starts);
        fail_at[starts[starts.size()-1]] = 1'b1;
        expected.push_back(record(ERR_MEM_WRITE, CoreB, OP_ENQ, to_global(base + PacketBytes)));
        send_packet(XFER_ENQ, 4, base, PacketBytes, 1'b0, 1024);
        send_packet(XFER_ENQ, 4, base + PacketBytes, PacketBytes, 1'b1, 1024);
        while (hdr_queue.size() != 0) cycles(1);
        cycles(delay);
        send_packet(XFER_ENQ, 4, base + 64'h10_0000, 256, 1'b0, 1024);
        expected.push_back(record(ERR_DATA_RANGE, CoreB, OP_ENQ, to_global(base + 64'h10_0000)));
        wait_recv(4, 1'b1, "last piece error");
        check_records($sformatf("last piece error, stray after %0d cycles", delay));
      end
      if (drop_on_error == same_cycle_before) begin
        fail("last piece error: no drop was decided in the cycle of a failed response");
      end
      lat_min = lat_min_before;
      lat_max = lat_max_before;
      ready_pct = ready_before;
    end

    // Every write of a receive fails while empty packets of no receive are dropped and read
    // errors come in, so records of all three kinds meet in the queue
    begin
      automatic longint unsigned base = 64'h6_0020;
      longint unsigned starts[$];
      link_pct = 100;
      lat_min = 1;
      lat_max = 4;
      stream_pct = 30;
      stream_errors_left = 24;
      open_recv(5, CoreA, base, 4096);
      for (int p = 0; p < 8; p++) begin
        pieces_of(base + p * PacketBytes, PacketBytes, starts);
        foreach (starts[k]) fail_at[starts[k]] = 1'b1;
        expected.push_back(record(ERR_MEM_WRITE, CoreA, OP_ENQ, to_global(base + p * PacketBytes))
                           );
        for (int k = 1; k < starts.size(); k++) begin
          expected.push_back(expected[$]);
        end
        send_packet(XFER_ENQ, 5, base + p * PacketBytes, PacketBytes, p == 7, 4096);
        for (int d = 0; d < 3; d++) begin
          longint unsigned stray = 64'h9_0000 + (p * 3 + d) * 64;
          send_packet(XFER_ENQ, 13, stray, 0, 1'b0, 0);
          expected.push_back(record(ERR_DATA_RANGE, '0, OP_ENQ, to_global(stray)));
        end
      end
      wait_recv(5, 1'b1, "queue");
      while (stream_errors_left != 0 || rd_rsp_error) cycles(1);
      cycles(2);
      for (longint unsigned a = 64'h7700_0000; a < stream_addr; a += 64) begin
        expected.push_back(record(ERR_MEM_READ, '{tile: 7'd1, core: 4'd1}, OP_ENQ,
                                  aln_gaddr_t'(a)));
      end
      check_records("queue");
    end

    // The log holds the sink off for 3,000 cycles while every write of a receive fails, with the
    // responses back to back. Responses never wait for the log, so the receive ends while the log
    // is held. The log's holding register and the queue of four keep the first five records, in
    // the order in which the sink took the responses, and every other one is counted as lost.
    begin
      automatic longint unsigned base = 64'hA_0040;
      automatic int unsigned pieces = 0;
      automatic int unsigned lost_before = lost;
      longint unsigned starts[$];
      link_pct = 100;
      lat_min = 1;
      lat_max = 2;
      ready_pct = 100;
      stream_pct = 0;
      taken_order.delete();
      log_stalled <= 1'b1;
      open_recv(10, CoreC, base, 4096);
      for (int p = 0; p < 8; p++) begin
        pieces_of(base + p * PacketBytes, PacketBytes, starts);
        foreach (starts[k]) begin
          fail_at[starts[k]] = 1'b1;
          piece_record[starts[k]] = record(ERR_MEM_WRITE, CoreC, OP_ENQ,
                                           to_global(base + p * PacketBytes));
          pieces++;
        end
        send_packet(XFER_ENQ, 10, base + p * PacketBytes, PacketBytes, p == 7, 4096);
      end
      wait_recv(10, 1'b1, "held log");
      if (!log_stalled) fail("held log: the receive did not end while the log was held");
      cycles(3000);
      $display("held log: %0d records out while the log was held", seen.size());
      log_stalled <= 1'b0;
      cycles(100);
      $display("held log: %0d records logged, %0d lost, %0d failed writes", seen.size(),
               lost - lost_before, pieces);
      if (taken_order.size() != pieces) begin
        fail($sformatf("held log: %0d failed writes answered, %0d expected", taken_order.size(),
                       pieces));
      end
      if (seen.size() != 5) begin
        fail($sformatf("held log: %0d records kept, expected 5", seen.size()));
      end
      if (seen.size() + (lost - lost_before) != taken_order.size()) begin
        fail($sformatf("held log: %0d records kept and %0d lost for %0d failed writes",
                       seen.size(), lost - lost_before, taken_order.size()));
      end
      foreach (seen[i]) begin
        if (i < taken_order.size() && seen[i] != taken_order[i]) begin
          fail($sformatf("held log: record %0d has address %h, expected %h", i, seen[i].addr,
                         taken_order[i].addr));
        end
      end
      lost_mark = lost;
      seen.delete();
      fail_at.delete();
      piece_record.delete();
    end

    // Two receives whose every write fails, read errors and drops while the log serves other
    // units most of the time. Every record is either logged or counted as lost.
    begin
      automatic longint unsigned base_a = 64'hB_0020;
      automatic longint unsigned base_b = 64'hC_0020;
      automatic longint unsigned first_read = stream_addr;
      longint unsigned starts[$];
      log_busy_pct = 70;
      stream_pct = 40;
      stream_errors_left = 32;
      open_recv(6, CoreA, base_a, 2048);
      open_recv(7, CoreD, base_b, 2048);
      for (int p = 0; p < 4; p++) begin
        pieces_of(base_a + p * PacketBytes, PacketBytes, starts);
        foreach (starts[k]) begin
          fail_at[starts[k]] = 1'b1;
          expected.push_back(record(ERR_MEM_WRITE, CoreA, OP_ENQ,
                                    to_global(base_a + p * PacketBytes)));
        end
        send_packet(XFER_ENQ, 6, base_a + p * PacketBytes, PacketBytes, p == 3, 2048);
        pieces_of(base_b + p * PacketBytes, PacketBytes, starts);
        foreach (starts[k]) begin
          fail_at[starts[k]] = 1'b1;
          expected.push_back(record(ERR_MEM_WRITE, CoreD, OP_ENQ,
                                    to_global(base_b + p * PacketBytes)));
        end
        send_packet(XFER_ENQ, 7, base_b + p * PacketBytes, PacketBytes, p == 3, 2048);
        begin
          automatic longint unsigned stray = 64'hD_0000 + p * 64;
          send_packet(XFER_ENQ, 13, stray, 0, 1'b0, 0);
          expected.push_back(record(ERR_DATA_RANGE, '0, OP_ENQ, to_global(stray)));
        end
      end
      wait_recv(6, 1'b1, "slow log");
      wait_recv(7, 1'b1, "slow log");
      while (stream_errors_left != 0 || rd_rsp_error) cycles(1);
      cycles(2);
      for (longint unsigned a = first_read; a < stream_addr; a += 64) begin
        expected.push_back(record(ERR_MEM_READ, '{tile: 7'd1, core: 4'd1}, OP_ENQ,
                                  aln_gaddr_t'(a)));
      end
      cycles(400);
      check_records("slow log");
      log_busy_pct = 0;
    end

    if (writes_failed == 0) fail("no write failed");
    if (fails == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * Watchdog);
    $fatal(1, "watchdog: cycle limit reached");
  end

endmodule
