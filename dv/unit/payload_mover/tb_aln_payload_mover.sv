// Payload mover testbench: grants and data looped back on one tile, memory behind the mover port
module tb_aln_payload_mover;
  import aln_pkg::*;

  localparam aln_tile_t Tile = 7'd5;
  localparam longint unsigned SrcBase = 64'h0010_0000;
  localparam longint unsigned DstBase = 64'h0080_0000;
  localparam longint unsigned PoisonBase = 64'h0040_0000;
  localparam longint unsigned PoisonBytes = 64'h0020_0000;
  localparam longint unsigned GraphBase = 64'h00c0_0000;
  localparam int unsigned Slot = 64'h2000;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Entries = (OtEntries < 16) ? OtEntries : 16;
  localparam int unsigned StreamGrants = 128;
  // Launches keep two entries free, which the proof size cannot spare for four receives
  localparam int unsigned SinkRecvs = (Entries > 5) ? 4 : Entries - 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Reset falls before the first clock edge, so every flop is defined at that edge
  initial #2 rst_n = 1'b0;

  aln_cfg_t cfg;

  logic queue_move_valid, queue_move_ready, graph_move_valid, graph_move_ready;
  aln_move_t queue_move;
  aln_graph_job_t graph_move;
  logic move_done_valid, graph_done_valid, expect_valid, expect_ready, expect_done_valid;
  aln_move_done_t move_done, graph_done;
  aln_expect_t expect_req;
  aln_expect_done_t expect_done;
  logic grant_tx_valid, grant_tx_ready, grant_rx_valid, grant_rx_ready;
  aln_grant_t grant_tx, grant_rx;
  logic tx_hdr_valid, tx_hdr_ready, tx_beat_valid, tx_beat_ready;
  aln_data_hdr_t tx_hdr, rx_hdr;
  aln_tile_t rx_src;
  logic [ErrLostWidth-1:0] err_lost;
  aln_data_beat_t tx_beat, rx_beat;
  logic rx_hdr_valid, rx_hdr_ready, rx_beat_valid, rx_beat_ready;
  logic mem_req_valid, mem_req_ready, mem_wdata_valid, mem_wdata_ready;
  logic mem_rsp_valid, mem_rsp_ready;
  aln_mem_req_t mem_req;
  aln_mem_wdata_t mem_wdata;
  aln_mem_rsp_t mem_rsp;
  logic err_valid;
  aln_err_t err;

  // The log's holding register for the mover, emptied in the cycle after it fills
  logic err_hold = 1'b0;
  logic err_ready;

  assign err_ready = !err_hold;

  always @(posedge clk) err_hold <= rst_n && err_valid;

  aln_payload_mover u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tile_id_i           (Tile),
      .cfg_i               (cfg),
      .queue_move_valid_i  (queue_move_valid),
      .queue_move_i        (queue_move),
      .queue_move_ready_o  (queue_move_ready),
      .graph_move_valid_i  (graph_move_valid),
      .graph_move_i        (graph_move),
      .graph_move_ready_o  (graph_move_ready),
      .move_done_valid_o   (move_done_valid),
      .move_done_o         (move_done),
      .graph_done_valid_o  (graph_done_valid),
      .graph_done_o        (graph_done),
      .expect_valid_i      (expect_valid),
      .expect_i            (expect_req),
      .expect_ready_o      (expect_ready),
      .expect_done_valid_o (expect_done_valid),
      .expect_done_o       (expect_done),
      .grant_tx_valid_o    (grant_tx_valid),
      .grant_tx_o          (grant_tx),
      .grant_tx_ready_i    (grant_tx_ready),
      .grant_rx_valid_i    (grant_rx_valid),
      .grant_rx_i          (grant_rx),
      .grant_rx_ready_o    (grant_rx_ready),
      .data_tx_hdr_valid_o (tx_hdr_valid),
      .data_tx_hdr_o       (tx_hdr),
      .data_tx_hdr_ready_i (tx_hdr_ready),
      .data_tx_beat_valid_o(tx_beat_valid),
      .data_tx_beat_o      (tx_beat),
      .data_tx_beat_ready_i(tx_beat_ready),
      .data_rx_hdr_valid_i (rx_hdr_valid),
      .data_rx_hdr_i       (rx_hdr),
      .data_rx_src_i       (rx_src),
      .data_rx_hdr_ready_o (rx_hdr_ready),
      .data_rx_beat_valid_i(rx_beat_valid),
      .data_rx_beat_i      (rx_beat),
      .data_rx_beat_ready_o(rx_beat_ready),
      .mem_req_valid_o     (mem_req_valid),
      .mem_req_o           (mem_req),
      .mem_req_ready_i     (mem_req_ready),
      .mem_wdata_valid_o   (mem_wdata_valid),
      .mem_wdata_o         (mem_wdata),
      .mem_wdata_ready_i   (mem_wdata_ready),
      .mem_rsp_valid_i     (mem_rsp_valid),
      .mem_rsp_i           (mem_rsp),
      .mem_rsp_ready_o     (mem_rsp_ready),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .err_ready_i         (err_ready),
      .err_lost_o          (err_lost)
  );

  int fails = 0;

  function automatic void fail(string message);
    fails++;
    $error("%s", message);
  endfunction

  longint unsigned cycle = 0;
  int unsigned lat_min = 5;
  int unsigned lat_max = 60;
  int unsigned ready_pct = 85;
  int unsigned link_pct = 90;

  always @(posedge clk) cycle <= cycle + 1;

  // Memory behind the mover's port
  byte unsigned mem[longint unsigned];

  function automatic byte unsigned mem_read(longint unsigned a);
    return mem.exists(a) ? mem[a] : 8'(a ^ (a >> 9) ^ 8'h3c);
  endfunction

  function automatic bit poisoned(longint unsigned a, int unsigned n);
    return (a < PoisonBase + PoisonBytes) && (a + n > PoisonBase);
  endfunction

  class mem_op;
    bit write;
    longint unsigned addr;
    int unsigned bytes;
    int unsigned tag;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
    bit error;
    int unsigned got;
  endclass

  mem_op write_wait[$];
  mem_op rsp_wait[$];
  int unsigned mem_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_req_ready   <= 1'b0;
      mem_wdata_ready <= 1'b0;
      mem_rsp_valid   <= 1'b0;
    end else begin
      if (mem_req_valid && mem_req_ready) begin
        automatic mem_op op = new();
        op.write = mem_req.write;
        op.addr  = mem_req.addr;
        op.bytes = mem_req.bytes;
        op.tag   = mem_req.tag;
        op.beats = ((op.addr % DataBytes) + op.bytes + DataBytes - 1) / DataBytes;
        op.sent  = 0;
        op.got   = 0;
        op.error = poisoned(op.addr, op.bytes);
        op.due   = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
        if (!op.write) begin
          mem_reads++;
        end
        if (op.bytes == 0 || op.bytes > MaxBurstBytes
            || (op.addr % PageBytes) + op.bytes > PageBytes) begin
          fail($sformatf("bad memory request at %0h, %0d bytes", op.addr, op.bytes));
        end
        if (op.write) begin
          write_wait.push_back(op);
        end else begin
          rsp_wait.push_back(op);
        end
      end
      if (mem_wdata_valid && mem_wdata_ready) begin
        if (write_wait.size() == 0) begin
          fail("write data without a request");
        end else begin
          automatic mem_op op = write_wait[0];
          automatic longint unsigned beat_addr = (op.addr / DataBytes + op.got) * DataBytes;
          for (int l = 0; l < DataBytes; l++) begin
            automatic longint unsigned a = beat_addr + l;
            if (mem_wdata.strb[l]) begin
              if (a < op.addr || a >= op.addr + op.bytes) begin
                fail($sformatf("strobe outside the write at %0h", a));
              end
              if (!op.error) begin
                mem[a] = mem_wdata.data[8*l+:8];
              end
            end
          end
          op.got++;
          if (mem_wdata.last != (op.got == op.beats)) begin
            fail("write data last flag");
          end
          if (op.got == op.beats) begin
            void'(write_wait.pop_front());
            op.due = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
            rsp_wait.push_back(op);
          end
        end
      end
      if (err_valid && !err_ready) begin
        fail("an error record was sent while the log could not take it");
      end

      // One response beat per cycle, any due access. A response the mover holds off stays.
      if (!mem_rsp_valid || mem_rsp_ready) begin
        automatic int due[$];
        mem_rsp_valid <= 1'b0;
        foreach (rsp_wait[i]) begin
          if (rsp_wait[i].due <= cycle) begin
            due.push_back(i);
          end
        end
        if (due.size() != 0 && ($urandom % 100) < ready_pct) begin
          automatic int pick = due[$urandom%due.size()];
          automatic mem_op op = rsp_wait[pick];
          mem_rsp_valid <= 1'b1;
          mem_rsp.tag   <= MemTagWidth'(op.tag);
          mem_rsp.error <= op.error;
          mem_rsp.write <= op.write;
          if (op.write) begin
            mem_rsp.last <= 1'b1;
            mem_rsp.data <= '0;
            rsp_wait.delete(pick);
          end else begin
            automatic logic [DataWidth-1:0] d;
            automatic longint unsigned beat_addr = (op.addr / DataBytes + op.sent) * DataBytes;
            for (int l = 0; l < DataBytes; l++) begin
              d[8*l+:8] = mem_read(beat_addr + l);
            end
            mem_rsp.data <= d;
            op.sent++;
            mem_rsp.last <= (op.sent == op.beats);
            if (op.sent == op.beats) begin
              rsp_wait.delete(pick);
            end
          end
        end
      end
      mem_req_ready   <= ($urandom % 100) < ready_pct;
      // Write data is only taken for a request already accepted, as at the memory port
      mem_wdata_ready <= ($urandom % 100) < ready_pct && write_wait.size() != 0;
    end
  end

  // Transfers
  typedef enum {
    T_RECV,
    T_PUSH,
    T_GRAPH
  } kind_e;

  class transfer;
    kind_e kind;
    int unsigned entry;
    int unsigned push_entry;
    int unsigned core;
    int unsigned slot;
    aln_domain_t domain;
    longint unsigned src;
    longint unsigned dst;
    int unsigned length;
    int unsigned capacity;
    int unsigned used;
    bit error;
    bit abort;
    bit range_fault;
    bit hold;
    bit recv_done;
    bit push_done;
    bit exp_done;
    longint unsigned started;
  endclass

  transfer by_entry[int];
  transfer by_expect[int];
  transfer all[$];
  aln_move_t move_script[$];
  aln_expect_t expect_script[$];
  aln_grant_t grant_loop[$];
  aln_grant_t held[$];
  aln_graph_job_t graph_script[$];
  int unsigned free_entries[$];
  int unsigned free_expects[$];
  int unsigned errors_logged = 0;
  aln_err_t write_records[$];
  int unsigned range_logged = 0;
  aln_err_t last_err;

  function automatic longint unsigned to_global(longint unsigned local_addr);
    return (longint'(Tile) << HomeTileLsb) | local_addr;
  endfunction

  // Queue moves and expectations
  bit present_at_release = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      // A move can be waiting when reset ends, to be taken in the first cycle after it
      queue_move_valid <= present_at_release && move_script.size() != 0;
      if (move_script.size() != 0) begin
        queue_move <= move_script[0];
      end
      expect_valid <= 1'b0;
      graph_move_valid <= 1'b0;
    end else begin
      if (expect_valid && expect_ready) begin
        void'(expect_script.pop_front());
      end
      if (!expect_valid || expect_ready) begin
        expect_valid <= (expect_script.size() != 0);
        if (expect_script.size() != 0) begin
          expect_req <= expect_script[0];
        end
      end

      if (queue_move_valid && queue_move_ready) begin
        void'(move_script.pop_front());
      end
      if (!queue_move_valid || queue_move_ready) begin
        queue_move_valid <= 1'b0;
        if (move_script.size() != 0 && expect_script.size() == 0 && !expect_valid
            && ($urandom % 100) < 50) begin
          queue_move_valid <= 1'b1;
          queue_move <= move_script[0];
        end
      end

      if (graph_move_valid && graph_move_ready) begin
        void'(graph_script.pop_front());
      end
      if (!graph_move_valid || graph_move_ready) begin
        graph_move_valid <= (graph_script.size() != 0);
        if (graph_script.size() != 0) begin
          graph_move <= graph_script[0];
        end
      end
    end
  end

  // Grants loop back. Engine grants play the graph unit: a buffer grant is answered by the
  // length notice, or the failed packet, and a chunk grant goes back to the mover as a job.
  int unsigned stray_grants = 0;
  int unsigned graph_chunks = 0;
  bit graph_in_order = 1'b1;
  int unsigned graph_granted[int];
  // Jobs of a held graph copy wait here, and a stalled link keeps every grant in the mover
  aln_graph_job_t graph_held[$];
  bit grant_stall = 1'b0;
  bit echo_notices = 1'b0;
  int unsigned notices_echoed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_tx_ready <= 1'b0;
      grant_rx_valid <= 1'b0;
    end else begin
      if (grant_tx_valid && grant_tx_ready && !by_entry.exists(int'(grant_tx.xfer_id))) begin
        stray_grants++;
      end else if (grant_tx_valid && grant_tx_ready) begin
        automatic transfer t = by_entry[int'(grant_tx.xfer_id)];
        if (grant_tx.dst.core == CoreIdxWidth'(EngineSlot) && grant_tx.bytes == '0) begin
          automatic aln_graph_job_t j = '0;
          if (grant_tx.last || grant_tx.total != XferLenWidth'(t.length)
              || grant_tx.dst_addr != aln_gaddr_t'(to_global(t.dst))) begin
            fail("the buffer grant must name the whole buffer");
          end
          j.domain = t.domain;
          j.grant.dst = grant_tx.dst;
          j.grant.slot = grant_tx.slot;
          j.grant.dst_addr = grant_tx.dst_addr;
          j.grant.total = t.abort ? '0 : XferLenWidth'(t.used);
          j.grant.last = t.abort;
          j.grant.xfer_id = grant_tx.xfer_id;
          graph_granted[int'(t.entry)] = 0;
          if (t.hold) begin
            graph_held.push_back(j);
          end else begin
            graph_script.push_back(j);
          end
        end else if (grant_tx.dst.core == CoreIdxWidth'(EngineSlot)) begin
          automatic aln_graph_job_t j = '0;
          automatic int unsigned offset = graph_granted[int'(t.entry)];
          if (t.abort || grant_tx.total != XferLenWidth'(t.used)
              || grant_tx.src_addr != aln_gaddr_t'(to_global(t.src + offset))
              || grant_tx.dst_addr != aln_gaddr_t'(to_global(t.dst + offset))
              || grant_tx.last != (offset + grant_tx.bytes == t.used)) begin
            graph_in_order = 1'b0;
            fail($sformatf("graph chunk of entry %0d at %0h: %0d bytes, %0d granted before",
                           t.entry, grant_tx.dst_addr, grant_tx.bytes, offset));
          end
          graph_granted[int'(t.entry)] = offset + grant_tx.bytes;
          graph_chunks++;
          j.domain = t.domain;
          j.grant = grant_tx;
          if (t.hold) begin
            graph_held.push_back(j);
          end else begin
            graph_script.push_back(j);
          end
        end else if (t.hold) begin
          held.push_back(grant_tx);
        end else begin
          grant_loop.push_back(grant_tx);
        end
        if (grant_tx.dst_addr[MemAddrWidth-1:0] < t.dst || grant_tx.bytes > MaxChunkBytes) begin
          fail("grant outside its transfer");
        end
      end
      if (grant_rx_valid && grant_rx_ready) begin
        void'(grant_loop.pop_front());
      end
      if (!grant_rx_valid || grant_rx_ready) begin
        grant_rx_valid <= 1'b0;
        if (grant_loop.size() != 0 && ($urandom % 100) < link_pct) begin
          grant_rx_valid <= 1'b1;
          grant_rx <= grant_loop[0];
        end
      end
      grant_tx_ready <= ($urandom % 100) < link_pct && !grant_stall;
    end
  end

  // DATA loops back packet by packet; extra packets can be slipped in between
  aln_data_hdr_t empty_packets[$];

  function automatic int unsigned beats_of_hdr(aln_data_hdr_t h);
    return ((h.dst_addr % DataBytes) + h.bytes + DataBytes - 1) / DataBytes;
  endfunction

  aln_data_hdr_t pkt_hdr[$];
  aln_tile_t pkt_src[$];
  aln_data_beat_t pkt_beats[$];
  int unsigned pkt_beat_count[$];
  int unsigned tx_beats_in_pkt = 0;
  aln_data_hdr_t tx_cur_hdr[$];
  longint unsigned link_first = 0;
  longint unsigned link_last = 0;
  longint unsigned link_bytes = 0;
  bit measuring = 1'b0;
  bit drain_tx = 1'b0;
  // Packets for other tiles are dropped, packets for this tile come back
  bit drain_remote = 1'b0;

  function automatic bit drained(aln_data_hdr_t h);
    return drain_tx || (drain_remote && home_of(h.dst_addr) != Tile);
  endfunction
  longint unsigned drained_bytes = 0;
  bit rx_measuring = 1'b0;
  longint unsigned rx_first = 0;
  longint unsigned rx_last = 0;
  longint unsigned rx_bytes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_hdr_ready  <= 1'b0;
      tx_beat_ready <= 1'b0;
      rx_hdr_valid  <= 1'b0;
      rx_beat_valid <= 1'b0;
    end else begin
      if (tx_hdr_valid && tx_hdr_ready) begin
        tx_cur_hdr.push_back(tx_hdr);
        if (home_of(tx_hdr.dst_addr) != Tile && !drain_tx && !drain_remote) begin
          fail("DATA sent to another tile");
        end
      end
      if (tx_beat_valid && tx_beat_ready) begin
        pkt_beats.push_back(tx_beat);
        tx_beats_in_pkt++;
        if (measuring) begin
          if (link_first == 0) begin
            link_first = cycle;
          end
          link_last = cycle;
          link_bytes += $countones(tx_beat.strb);
        end
        if (tx_beat.last) begin
          if (tx_cur_hdr.size() == 0) begin
            fail("DATA beats range_before their header");
          end else begin
            automatic aln_data_hdr_t h = tx_cur_hdr.pop_front();
            automatic
            int unsigned
            want = ((h.dst_addr % DataBytes) + h.bytes + DataBytes - 1) / DataBytes;
            if (tx_beats_in_pkt != want) begin
              fail($sformatf(
                   "packet of %0d bytes at %0h has %0d beats", h.bytes, h.dst_addr, tx_beats_in_pkt
                   ));
            end
            if (drained(h)) begin
              drained_bytes += h.bytes;
              repeat (tx_beats_in_pkt) void'(pkt_beats.pop_back());
            end else begin
              pkt_hdr.push_back(h);
              pkt_src.push_back(Tile);
              pkt_beat_count.push_back(tx_beats_in_pkt);
            end
          end
          tx_beats_in_pkt = 0;
        end
      end
      // A header without beats is a whole packet once the packets before it are
      while (tx_beats_in_pkt == 0 && tx_cur_hdr.size() != 0 && beats_of_hdr(
          tx_cur_hdr[0]
      ) == 0) begin
        automatic aln_data_hdr_t h = tx_cur_hdr.pop_front();
        empty_packets.push_back(h);
        if (!drained(h)) begin
          pkt_hdr.push_back(h);
          pkt_src.push_back(Tile);
          pkt_beat_count.push_back(0);
        end
        // A copy of a length notice right behind it, as a link that delivers it twice would
        if (!drained(h) && echo_notices && h.kind == XFER_GRAPH && !h.last && !h.error) begin
          pkt_hdr.push_back(h);
          pkt_src.push_back(Tile);
          pkt_beat_count.push_back(0);
          notices_echoed++;
        end
      end
      tx_hdr_ready  <= ($urandom % 100) < link_pct;
      tx_beat_ready <= ($urandom % 100) < link_pct;
    end
  end

  // Receive side drives one whole packet at a time
  int unsigned rx_left = 0;
  int unsigned graph_rx_bytes[int];
  aln_data_beat_t rx_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_hdr_valid  <= 1'b0;
      rx_beat_valid <= 1'b0;
    end else begin
      if (rx_hdr_valid && rx_hdr_ready) begin
        rx_hdr_valid <= 1'b0;
      end
      if (rx_hdr_valid && rx_hdr_ready && rx_hdr.kind == XFER_GRAPH) begin
        graph_rx_bytes[int'(rx_hdr.xfer_id)] += int'(rx_hdr.bytes);
      end
      if (rx_hdr_valid && rx_hdr_ready && rx_measuring && rx_first == 0) begin
        rx_first = cycle;
      end
      if (rx_beat_valid && rx_beat_ready) begin
        if (rx_measuring) begin
          rx_last = cycle;
          rx_bytes += $countones(rx_beat.strb);
        end
        void'(rx_queue.pop_front());
        rx_beat_valid <= 1'b0;
        rx_left--;
      end
      if (rx_left == 0 && !(rx_hdr_valid && !rx_hdr_ready) && pkt_hdr.size() != 0
          && !(rx_beat_valid && !rx_beat_ready)) begin
        automatic int unsigned n = pkt_beat_count.pop_front();
        rx_hdr <= pkt_hdr.pop_front();
        rx_src <= pkt_src.pop_front();
        rx_hdr_valid <= 1'b1;
        rx_left = n;
        for (int i = 0; i < n; i++) begin
          rx_queue.push_back(pkt_beats.pop_front());
        end
      end else if (rx_queue.size() != 0 && !(rx_beat_valid && !rx_beat_ready)
                   && ($urandom % 100) < link_pct) begin
        rx_beat <= rx_queue[0];
        rx_beat_valid <= 1'b1;
      end
    end
  end

  // A packet that did not come from the mover
  task automatic inject(aln_data_hdr_t h, aln_tile_t src = Tile);
    automatic int unsigned n = ((h.dst_addr % DataBytes) + h.bytes + DataBytes - 1) / DataBytes;
    pkt_hdr.push_back(h);
    pkt_src.push_back(src);
    pkt_beat_count.push_back(n);
    for (int i = 0; i < n; i++) begin
      automatic aln_data_beat_t b;
      b.data = {DataBytes{8'hee}};
      b.strb = '1;
      b.last = (i == n - 1);
      pkt_beats.push_back(b);
    end
  endtask

  // A packet carrying a copy of local bytes, lanes at the destination offset
  task automatic inject_copy(aln_data_hdr_t h, longint unsigned src_addr, aln_tile_t src = Tile);
    automatic int unsigned lane0 = h.dst_addr % DataBytes;
    automatic int unsigned n = (lane0 + h.bytes + DataBytes - 1) / DataBytes;
    pkt_hdr.push_back(h);
    pkt_src.push_back(src);
    pkt_beat_count.push_back(n);
    for (int i = 0; i < n; i++) begin
      automatic aln_data_beat_t b = '0;
      for (int l = 0; l < DataBytes; l++) begin
        automatic int k = i * DataBytes + l - lane0;
        if (k >= 0 && k < h.bytes) begin
          b.data[8*l+:8] = mem_read(src_addr + k);
          b.strb[l] = 1'b1;
        end
      end
      b.last = (i == n - 1);
      pkt_beats.push_back(b);
    end
  endtask

  // Completions
  always @(posedge clk) begin
    if (rst_n) begin
      if (move_done_valid) begin
        if (!by_entry.exists(int'(move_done.entry))) begin
          fail($sformatf("move_done for idle entry %0d", move_done.entry));
        end else begin
          automatic transfer t = by_entry[int'(move_done.entry)];
          automatic bit is_push = (t.kind == T_PUSH && int'(move_done.entry) == t.push_entry);
          if (is_push) begin
            t.push_done = 1'b1;
            if (move_done.bytes != XferLenWidth'(t.length) || move_done.error != t.error) begin
              fail($sformatf(
                   "push done entry %0d: bytes %0d error %0b",
                   move_done.entry,
                   move_done.bytes,
                   move_done.error
                   ));
            end
          end else begin
            automatic int unsigned want = (t.kind == T_GRAPH) ? t.used : t.length;
            t.recv_done = 1'b1;
            if (t.kind == T_GRAPH && graph_rx_bytes[int'(move_done.entry)] != t.used) begin
              fail($sformatf("graph receive %0d ended with %0d of %0d bytes arrived",
                             move_done.entry, graph_rx_bytes[int'(move_done.entry)], t.used));
            end
            if (move_done.bytes != XferLenWidth'(want)
                || move_done.error != (t.error || t.range_fault)) begin
              fail($sformatf(
                   "receive done entry %0d: bytes %0d error %0b, expected %0d %0b",
                   move_done.entry,
                   move_done.bytes,
                   move_done.error,
                   want,
                   t.error || t.range_fault
                   ));
            end
          end
          by_entry.delete(int'(move_done.entry));
          free_entries.push_back(move_done.entry);
        end
      end
      if (graph_done_valid) begin
        if (!by_entry.exists(int'(graph_done.entry))) begin
          fail("graph_done for an idle entry");
        end else begin
          automatic transfer t = by_entry[int'(graph_done.entry)];
          t.push_done = 1'b1;
          if (graph_done.bytes != '0 || graph_done.error != t.abort) begin
            fail("graph notice done fields");
          end
        end
      end
      if (expect_done_valid) begin
        automatic int key = int'(expect_done.core) * 16 + int'(expect_done.slot);
        if (!by_expect.exists(key)) begin
          fail("expect_done without an expectation");
        end else begin
          automatic transfer t = by_expect[key];
          t.exp_done = 1'b1;
          if (expect_done.bytes != LengthWidth'(t.length) || expect_done.error != t.error) begin
            fail($sformatf(
                 "expect done %0d/%0d: bytes %0d error %0b",
                 expect_done.core,
                 expect_done.slot,
                 expect_done.bytes,
                 expect_done.error
                 ));
          end
          by_expect.delete(key);
          free_expects.push_back(key);
        end
      end
      if (err_valid) begin
        errors_logged++;
        last_err = err;
        if (err.code == ERR_MEM_WRITE) write_records.push_back(err);
        if (err.code == ERR_DATA_RANGE) begin
          range_logged++;
        end
      end
    end
  end

  // Transfer launch
  int unsigned launched = 0;
  // Initiator core of each entry's last receive, while that receive was an ENQ
  int unsigned enq_core[int];
  int forced_domain = -1;

  task automatic launch(kind_e kind, int unsigned length, bit error, int unsigned src_lane,
                        int unsigned dst_lane, bit hold, longint unsigned src_at = 0,
                        longint unsigned dst_at = 0);
    automatic transfer t = new();
    automatic aln_move_t m = '0;
    automatic int unsigned index = launched;
    while (free_entries.size() < 2 || (kind == T_PUSH && free_expects.size() == 0)) begin
      @(posedge clk);
    end
    launched++;
    t.kind = kind;
    t.length = length;
    t.used = length;
    t.error = error;
    t.hold = hold;
    t.domain = (forced_domain >= 0) ? aln_domain_t'(forced_domain)
                                    : aln_domain_t'($urandom % Domains);
    t.started = cycle;
    t.src = (error ? PoisonBase : SrcBase) + (index % 256) * Slot + src_lane;
    t.dst = DstBase + (index % 256) * Slot + dst_lane;
    if (kind == T_GRAPH) begin
      t.src = (error ? PoisonBase : GraphBase) + (index % 64) * Slot + src_lane;
      t.capacity = length + ($urandom % 64);
      t.length = t.capacity;
    end
    if (src_at != 0) t.src = src_at;
    if (dst_at != 0) t.dst = dst_at;
    for (int i = 0; i < length + 64; i++) begin
      mem[t.dst-32+i] = 8'hd5;
    end
    t.entry = free_entries.pop_front();
    t.push_entry = t.entry;
    graph_rx_bytes[int'(t.entry)] = 0;
    by_entry[int'(t.entry)] = t;
    m.domain = t.domain;
    m.slot = SlotWidth'($urandom % 9);
    unique case (kind)
      T_RECV, T_GRAPH: begin
        m.kind = MOVE_RECV;
        m.entry = aln_ot_idx_t'(t.entry);
        m.initiator.tile = Tile;
        m.initiator.core = (kind == T_GRAPH) ? CoreIdxWidth'(EngineSlot)
                                             : CoreIdxWidth'($urandom % LocalCores);
        m.src_addr = to_global(t.src);
        m.dst_addr = to_global(t.dst);
        m.length = XferLenWidth'(t.length);
        m.xfer_kind = (kind == T_GRAPH) ? XFER_GRAPH : XFER_ENQ;
      end
      default: begin
        automatic aln_expect_t e;
        automatic int key = free_expects.pop_front();
        t.core = key / 16;
        t.slot = key % 16;
        t.capacity = length + ($urandom % 128);
        by_expect[key] = t;
        e.core = CoreIdxWidth'(t.core);
        e.slot = SlotWidth'(t.slot);
        e.dst_addr = to_global(t.dst);
        e.length = LengthWidth'(t.capacity);
        e.cancel = 1'b0;
        e.home = Tile;
        expect_script.push_back(e);
        m.kind = MOVE_PUSH;
        m.entry = aln_ot_idx_t'(t.entry);
        m.initiator.tile = Tile;
        m.initiator.core = CoreIdxWidth'(t.core);
        m.slot = SlotWidth'(t.slot);
        m.src_addr = to_global(t.src);
        m.dst_addr = to_global(t.dst);
        m.length = XferLenWidth'(t.length);
        m.xfer_kind = XFER_DEQ;
      end
    endcase
    if (kind == T_RECV) begin
      enq_core[int'(t.entry)] = int'(m.initiator.core);
    end else if (kind == T_GRAPH) begin
      enq_core.delete(int'(t.entry));
    end
    if (kind == T_GRAPH) begin
      t.used = (length > 4) ? length - ($urandom % 4) : length;
    end
    all.push_back(t);
    move_script.push_back(m);
  endtask

  task automatic wait_quiet();
    do begin
      @(posedge clk);
    end while (by_entry.size() != 0 || by_expect.size() != 0 || move_script.size() != 0 ||
               graph_script.size() != 0);
    repeat (20) @(posedge clk);
  endtask

  function automatic int unsigned rand_length();
    int unsigned pick = $urandom % 10;
    if (pick < 3) begin
      return 4 + ($urandom % 60);
    end else if (pick < 7) begin
      return 4 + ($urandom % 1024);
    end
    return 4 + ($urandom % 4093);
  endfunction

  // Destination images
  task automatic check_images();
    foreach (all[i]) begin
      automatic transfer t = all[i];
      automatic int unsigned n = (t.kind == T_GRAPH) ? t.used : t.length;
      if (t.error || t.range_fault) begin
        continue;
      end
      for (int b = 0; b < n; b++) begin
        if (mem_read(t.dst + b) != mem_read(t.src + b)) begin
          fail($sformatf(
               "transfer %0d (kind %0d, %0d bytes, %0h to %0h): byte %0d is %0h, not %0h",
               i,
               t.kind,
               n,
               t.src,
               t.dst,
               b,
               mem_read(
                   t.dst + b
               ),
               mem_read(
                   t.src + b
               )
               ));
          break;
        end
      end
      if (mem_read(t.dst - 1) != 8'hd5 || mem_read(t.dst + n) != 8'hd5) begin
        fail($sformatf("transfer %0d wrote outside its destination", i));
      end
    end
  endtask

  // Nothing leaves or is taken while the mover is in reset
  task automatic check_idle();
    if (queue_move_ready || graph_move_ready || grant_rx_ready || expect_ready || rx_hdr_ready
        || rx_beat_ready || mem_rsp_ready) begin
      fail("the mover took an input during reset");
    end
    if (grant_tx_valid || tx_hdr_valid || tx_beat_valid || mem_req_valid || mem_wdata_valid
        || move_done_valid || graph_done_valid || expect_done_valid || err_valid) begin
      fail("the mover drove an output during reset");
    end
  endtask

  // Transfers cut by a reset are forgotten, with everything the models held for them
  task automatic flush_testbench();
    by_entry.delete();
    by_expect.delete();
    all.delete();
    move_script.delete();
    expect_script.delete();
    graph_script.delete();
    grant_loop.delete();
    held.delete();
    pkt_hdr.delete();
    pkt_src.delete();
    pkt_beats.delete();
    pkt_beat_count.delete();
    tx_cur_hdr.delete();
    tx_beats_in_pkt = 0;
    rx_queue.delete();
    rx_left = 0;
    rsp_wait.delete();
    write_wait.delete();
    free_entries.delete();
    for (int e = 0; e < Entries; e++) begin
      free_entries.push_back(e);
    end
    free_expects.delete();
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < AsyncTags + 1; s++) begin
        free_expects.push_back(c * 16 + s);
      end
    end
    free_expects.shuffle();
  endtask

  // Optional cases, chosen with +case=
  string test_case = "";
  int unsigned peak_busy = 0;
  int unsigned peak_reads = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int unsigned reads = 0;
      foreach (rsp_wait[i]) begin
        reads += !rsp_wait[i].write;
      end
      if ($countones(u_dut.busy) > peak_busy) begin
        peak_busy = $countones(u_dut.busy);
      end
      if (reads > peak_reads) begin
        peak_reads = reads;
      end
    end
  end

  // Every context in use: slow memory, one domain, grants queued faster than reads return
  task automatic run_full_streams();
    lat_min = 100;
    lat_max = 100;
    ready_pct = 100;
    link_pct = 100;
    drain_tx = 1'b1;
    for (int c = 0; c < LocalCores; c++) begin
      cfg.core_domain[c] = '0;
    end
    for (int i = 0; i < 4 * StreamGrants; i++) begin
      automatic aln_grant_t g = '0;
      g.dst.tile = Tile;
      g.dst.core = CoreIdxWidth'(i % LocalCores);
      g.slot = SlotWidth'(i % 4);
      g.src_addr = to_global(SrcBase + (i / 4) * Slot + (i % 4) * MaxChunkBytes);
      g.dst_addr = (64'(Tile + 1) << HomeTileLsb) | (DstBase + (i / 4) * Slot
                                                     + (i % 4) * MaxChunkBytes);
      g.bytes = ChunkLenWidth'(MaxChunkBytes);
      g.total = XferLenWidth'(4 * MaxChunkBytes);
      g.last = (i % 4 == 3);
      g.xfer_id = XferIdWidth'(i / 4);
      grant_loop.push_back(g);
    end
    while (grant_loop.size() != 0 || drained_bytes < 4 * StreamGrants * MaxChunkBytes) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    drain_tx = 1'b0;
    $display("full streams: %0d contexts busy at most, %0d reads outstanding at most",
             peak_busy, peak_reads);
    if (peak_busy != MoverContexts) begin
      fail($sformatf("only %0d of %0d contexts were busy at once with one domain",
                     peak_busy, MoverContexts));
    end
    if (drained_bytes != 4 * StreamGrants * MaxChunkBytes) begin
      fail("stream bytes lost or repeated");
    end
    if ($countones(u_dut.busy) != 0) begin
      fail("contexts still busy after the streams ended");
    end
  endtask

  // Stream grants of one domain beside long pushes of another, against a slow memory, so that the
  // contexts split eight and eight and both sources wait at their share when a context frees
  task automatic run_share_held();
    longint unsigned start_bytes;
    lat_min = 100;
    lat_max = 100;
    ready_pct = 100;
    link_pct = 100;
    drain_remote = 1'b1;
    for (int c = 0; c < LocalCores; c++) begin
      cfg.core_domain[c] = aln_domain_t'(1);
    end
    start_bytes = drained_bytes;
    for (int i = 0; i < 2 * StreamGrants; i++) begin
      automatic aln_grant_t g = '0;
      g.dst.tile = Tile;
      g.dst.core = CoreIdxWidth'(i % LocalCores);
      g.slot = SlotWidth'(i % 4);
      g.src_addr = to_global(SrcBase + (i / 4) * Slot + (i % 4) * MaxChunkBytes);
      g.dst_addr = (64'(Tile + 1) << HomeTileLsb) | (DstBase + (i / 4) * Slot
                                                     + (i % 4) * MaxChunkBytes);
      g.bytes = ChunkLenWidth'(MaxChunkBytes);
      g.total = XferLenWidth'(4 * MaxChunkBytes);
      g.last = (i % 4 == 3);
      g.xfer_id = XferIdWidth'(i / 4);
      grant_loop.push_back(g);
    end
    forced_domain = 2;
    for (int i = 0; i < 48; i++) begin
      launch(T_PUSH, 1024 + ($urandom % 3072), 1'b0, $urandom % 64, $urandom % 64, 1'b0);
    end
    forced_domain = -1;
    while (grant_loop.size() != 0) @(posedge clk);
    wait_quiet();
    repeat (200) @(posedge clk);
    drain_remote = 1'b0;
    check_images();
    $display("share held: %0d contexts busy at most, %0d stream bytes drained", peak_busy,
             drained_bytes - start_bytes);
    if (drained_bytes - start_bytes < 2 * StreamGrants * MaxChunkBytes) begin
      fail("stream bytes lost");
    end
    if ($countones(u_dut.busy) != 0) begin
      fail("contexts still busy after the streams ended");
    end
  endtask

  // Emitter interleave: while a context waits with its packet ready, no other domain gets two
  // packets picked before the context's own domain has a turn. The monitor runs in every case.
  int unsigned picks_while_waiting[MoverContexts][Domains];
  int unsigned worst_wait_picks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < MoverContexts; c++) begin
        for (int d = 0; d < Domains; d++) picks_while_waiting[c][d] = 0;
      end
    end else if (u_dut.u_stream.emit_pick) begin
      automatic int unsigned picked = int'(u_dut.u_stream.emit_ctx);
      automatic int unsigned picked_domain = int'(u_dut.u_stream.job_q[picked].domain);
      for (int c = 0; c < MoverContexts; c++) begin
        // A turn of the context's own domain starts its count again
        if (int'(u_dut.u_stream.job_q[c].domain) == picked_domain) begin
          for (int d = 0; d < Domains; d++) picks_while_waiting[c][d] = 0;
        end else if (u_dut.u_stream.emit_want[c]
                     && int'(u_dut.u_stream.job_q[c].domain) != picked_domain) begin
          picks_while_waiting[c][picked_domain]++;
          if (picks_while_waiting[c][picked_domain] > worst_wait_picks) begin
            worst_wait_picks = picks_while_waiting[c][picked_domain];
          end
          if (picks_while_waiting[c][picked_domain] > 1) begin
            fail($sformatf("context %0d waited for two packets of domain %0d", c,
                           picked_domain));
          end
        end
      end
    end
  end

  // A victim domain's single grant among many grants of another domain
  task automatic run_interleave();
    automatic longint unsigned victim_grant = 0;
    automatic longint unsigned victim_sent = 0;
    lat_min = 100;
    lat_max = 100;
    ready_pct = 100;
    link_pct = 100;
    drain_tx = 1'b1;
    for (int c = 0; c < LocalCores; c++) begin
      cfg.core_domain[c] = aln_domain_t'((c == LocalCores - 1) ? 2 : 1);
    end
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 24; i++) begin
        automatic aln_grant_t g = '0;
        g.dst.tile = Tile;
        g.dst.core = CoreIdxWidth'(i % (LocalCores - 1));
        g.slot = SlotWidth'(i % 4);
        g.src_addr = to_global(SrcBase + i * MaxChunkBytes);
        g.dst_addr = (64'(Tile + 1) << HomeTileLsb) | (DstBase + i * MaxChunkBytes);
        g.bytes = ChunkLenWidth'(MaxChunkBytes);
        g.total = XferLenWidth'(MaxChunkBytes);
        g.last = 1'b1;
        g.xfer_id = XferIdWidth'(i);
        grant_loop.push_back(g);
      end
      repeat (40 + 13 * round) @(posedge clk);
      begin
        automatic aln_grant_t g = '0;
        g.dst.tile = Tile;
        g.dst.core = CoreIdxWidth'(LocalCores - 1);
        g.src_addr = to_global(SrcBase + 64'h8000 + round * 256 + round);
        g.dst_addr = (64'(Tile + 1) << HomeTileLsb) | (DstBase + 64'h8000 + round * 256);
        g.bytes = ChunkLenWidth'(128);
        g.total = XferLenWidth'(128);
        g.last = 1'b1;
        g.xfer_id = XferIdWidth'(100 + round);
        grant_loop.push_back(g);
      end
      while (grant_loop.size() != 0) @(posedge clk);
      repeat (400) @(posedge clk);
    end
    drain_tx = 1'b0;
    $display("interleave: a waiting packet saw at most %0d packets of another domain",
             worst_wait_picks);
    if (worst_wait_picks == 0) begin
      fail("no packet waited behind another domain");
    end
  endtask

  // Short pushes, empty graph pushes and short receives in a burst, so that push contexts finish
  // in the same cycle and wait together for their done reports
  int unsigned done_pairs = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int unsigned waiting = 0;
      for (int c = 0; c < MoverContexts; c++) begin
        if (u_dut.u_stream.state_q[c] == 3'd5 && u_dut.u_stream.job_q[c].origin != 2'd0) begin
          waiting++;
        end
      end
      if (waiting > 1) done_pairs++;
    end
  end

  task automatic run_done_pairs();
    for (int i = 0; i < 400; i++) begin
      automatic int unsigned pick = $urandom % 10;
      if (pick < 5) begin
        launch(T_PUSH, 4 + ($urandom % 40), 1'b0, $urandom % 64, $urandom % 64, 1'b0);
      end else if (pick < 8) begin
        launch(T_RECV, 4 + ($urandom % 64), 1'b0, $urandom % 64, $urandom % 64, 1'b0);
      end else begin
        automatic transfer t;
        launch(T_GRAPH, 64, 1'b0, $urandom % 64, 0, 1'b0);
        t = all[$];
        if (($urandom % 2) == 0) begin
          t.abort = 1'b1;
          t.used  = 0;
          t.error = 1'b1;
        end
      end
    end
    wait_quiet();
    foreach (all[i]) begin
      automatic transfer t = all[i];
      if ((t.kind == T_PUSH && (!t.push_done || !t.exp_done))
          || (t.kind == T_RECV && !t.recv_done)
          || (t.kind == T_GRAPH && (!t.recv_done || !t.push_done))) begin
        fail($sformatf("transfer %0d (%s, %0d bytes) did not finish", i, t.kind.name(),
                       t.length));
      end
    end
    $display("done pairs: %0d cycles with two or more push contexts waiting to report",
             done_pairs);
    if (done_pairs == 0) begin
      fail("no two push contexts waited to report at once");
    end
  endtask

  // Every expectation slot of every core takes a push, so the last slot reports too
  task automatic run_all_expects();
    bit used[int];
    for (int i = 0; i < LocalCores * (AsyncTags + 1) + 8; i++) begin
      launch(T_PUSH, 4 + ($urandom % 300), 1'b0, $urandom % 64, $urandom % 64, 1'b0);
      used[all[$].core * 16 + all[$].slot] = 1'b1;
    end
    wait_quiet();
    check_images();
    if (used.num() != LocalCores * (AsyncTags + 1)) begin
      fail($sformatf("pushes used %0d expectation slots", used.num()));
    end
    foreach (all[i]) begin
      if (!all[i].exp_done || !all[i].push_done) begin
        fail($sformatf("push %0d to core %0d slot %0d did not finish", i, all[i].core,
                       all[i].slot));
      end
    end
    $display("all expectation slots done at cycle %0d", cycle);
  endtask

  // Graph copies paced by chunk grants: a long copy whose chunks must land in order and complete,
  // then a copy whose destination turns SLVERR in the middle of its second chunk
  task automatic run_graph();
    automatic transfer t;
    automatic int unsigned chunks_before;
    chunks_before = graph_chunks;
    launch(T_GRAPH, 20000, 1'b0, 0, 0, 1'b0, 64'h00d0_0008, 64'h00e0_0018);
    t = all[$];
    t.used = 20000;
    launch(T_RECV, 2048, 1'b0, 3, 9, 1'b0);
    launch(T_GRAPH, 1500, 1'b0, 0, 0, 1'b0, 64'h00d8_0000, 64'h00f0_0004);
    all[$].used = 1500;
    wait_quiet();
    check_images();
    if (!t.recv_done || !t.push_done) fail("the long graph copy did not finish");
    // A chunk is shrunk to the room left in its domain's share, but not below 256 bytes
    if (graph_chunks - chunks_before < (20000 + 511) / 512 + (1500 + 511) / 512
        || graph_chunks - chunks_before > (20000 + 255) / 256 + (1500 + 255) / 256) begin
      fail($sformatf("%0d graph chunks granted", graph_chunks - chunks_before));
    end
    if (!graph_in_order) fail("graph chunks were not granted in order");
    $display("graph copies of 20,000 and 1,500 bytes done in %0d chunks at cycle %0d",
             graph_chunks - chunks_before, cycle);

    // Destination write error in the middle of a chunk: the receive still ends only once every
    // chunk has arrived, and ends with the error so the buffer goes back to its pool
    begin
      automatic int unsigned errors_before = errors_logged;
      write_records.delete();
      launch(T_GRAPH, 3000, 1'b0, 0, 0, 1'b0, 64'h00d4_0000, PoisonBase - 700);
      t = all[$];
      t.used = 3000;
      t.error = 1'b1;
      wait_quiet();
      if (!t.recv_done) fail("the graph copy with a write error did not end");
      if (errors_logged == errors_before) fail("the graph write error was not logged");
      // Each record names the copy's engine slot and GRAPH_RECV, and the first byte of a chunk
      // that reaches the failing region. The first chunk lies before it.
      if (write_records.size() == 0) fail("no write error record for the graph chunks");
      foreach (write_records[i]) begin
        automatic longint unsigned a = longint'(write_records[i].addr) & ((64'd1 << HomeTileLsb) - 1);
        if (write_records[i].opcode != OP_GRAPH_RECV
            || write_records[i].src != '{tile: Tile, core: CoreIdxWidth'(EngineSlot)}
            || a <= t.dst || a >= t.dst + 3000 || a + 512 <= PoisonBase) begin
          fail($sformatf("graph write error record t%0d.c%0d opcode %h address %h",
                         write_records[i].src.tile, write_records[i].src.core,
                         write_records[i].opcode, write_records[i].addr));
        end
      end
      write_records.delete();
      for (int b = 0; b < 512; b++) begin
        if (mem_read(t.dst + b) != mem_read(t.src + b)) begin
          fail("the graph chunk before the error did not land");
          break;
        end
      end
      $display("graph copy with a write error done at cycle %0d", cycle);
    end

    // Read error on the last chunk of the scratch output area: one record with the read code and
    // SCRATCH_BASE
    begin
      automatic int unsigned errors_before = errors_logged;
      cfg.scratch_base = aln_gaddr_t'(to_global(GraphBase));
      launch(T_GRAPH, 1200, 1'b1, 0, 0, 1'b0, PoisonBase - 1024, 64'h00f4_0000);
      wait_quiet();
      if (errors_logged != errors_before + 1) begin
        fail($sformatf("the graph chunk read error logged %0d records, not 1",
                       errors_logged - errors_before));
      end else if (last_err.code != ERR_MEM_READ || last_err.addr != cfg.scratch_base) begin
        fail($sformatf("the graph chunk read error logged %s at %h, expected %s at %h",
                       last_err.code.name(), last_err.addr, "ERR_MEM_READ", cfg.scratch_base));
      end
      $display("graph copy with a chunk read error done at cycle %0d", cycle);
    end
  endtask

  // Stray packets at a graph receive are dropped and logged naming the receive, and neither end it
  // nor count toward it
  task automatic inject_stray(transfer t, aln_data_hdr_t h, string what);
    automatic int unsigned range_before = range_logged;
    // The stray's bytes never count toward the copy
    graph_rx_bytes[int'(t.entry)] -= int'(h.bytes);
    inject(h);
    repeat (200) @(posedge clk);
    if (range_logged != range_before + 1) begin
      fail($sformatf("%s: %0d records, not 1", what, range_logged - range_before));
    end else if (last_err.code != ERR_DATA_RANGE || last_err.opcode != OP_GRAPH_RECV
                 || last_err.src.tile != Tile || last_err.src.core != CoreIdxWidth'(EngineSlot)
                 || last_err.addr != h.dst_addr) begin
      fail($sformatf("%s: logged %s for %0d.%0d %s at %h", what, last_err.code.name(),
                     last_err.src.tile, last_err.src.core, last_err.opcode.name(), last_err.addr));
    end
    if (t.recv_done) begin
      fail($sformatf("%s ended the graph receive", what));
    end
    if (mem_read(t.dst) == 8'hee || mem_read(t.dst + 64) == 8'hee) begin
      fail($sformatf("%s was written", what));
    end
  endtask

  // A stray ENQ packet is logged naming the initiator of the last receive on its entry. A stray
  // goes to every free entry whose last receive was an ENQ, the upper half of the entries
  // included, so that the name is looked up with every bit of the entry number.
  task automatic run_stray_names();
    automatic int unsigned named = 0;
    automatic int unsigned upper = 0;
    wait_quiet();
    foreach (free_entries[i]) begin
      automatic int unsigned e = free_entries[i];
      automatic aln_data_hdr_t h = '0;
      automatic int unsigned range_before = range_logged;
      if (!enq_core.exists(int'(e))) continue;
      h.kind = XFER_ENQ;
      h.xfer_id = XferIdWidth'(e);
      h.dst_addr = to_global(DstBase + 64'h0040_0000);
      h.bytes = 64;
      h.total = 64;
      inject(h);
      repeat (100) @(posedge clk);
      if (range_logged != range_before + 1) begin
        fail($sformatf("stray on entry %0d: %0d records, not 1", e, range_logged - range_before));
      end else if (last_err.code != ERR_DATA_RANGE || last_err.opcode != OP_ENQ
                   || last_err.src.tile != Tile || int'(last_err.src.core) != enq_core[int'(e)]
                   || last_err.addr != h.dst_addr) begin
        fail($sformatf("stray on entry %0d: logged %s for %0d.%0d %s at %h, expected core %0d", e,
                       last_err.code.name(), last_err.src.tile, last_err.src.core,
                       last_err.opcode.name(), last_err.addr, enq_core[int'(e)]));
      end
      named++;
      if (e >= Entries / 2) upper++;
    end
    if (upper == 0) begin
      fail("no stray named an entry of the upper half");
    end
    $display("stray names: %0d entries named, %0d of the upper half, done at cycle %0d", named,
             upper, cycle);
  endtask

  task automatic release_graph(transfer t);
    t.hold = 1'b0;
    while (graph_held.size() != 0) begin
      graph_script.push_back(graph_held.pop_front());
    end
  endtask

  task automatic finish_graph(transfer t, string what);
    wait_quiet();
    check_images();
    if (!t.recv_done || !t.push_done) begin
      fail($sformatf("the graph copy with %s did not finish", what));
    end
    $display("graph copy with %s done at cycle %0d", what, cycle);
  endtask

  // Stray last packets, before the notice and while the copy's chunks are out
  task automatic run_graph_stray_last();
    automatic transfer t;
    automatic aln_data_hdr_t h = '0;
    launch(T_GRAPH, 3000, 1'b0, 0, 0, 1'b1, 64'h00d4_0000, 64'h00e0_0000);
    t = all[$];
    t.used = 3000;
    while (graph_held.size() != 1) begin
      @(posedge clk);
    end
    h.kind = XFER_GRAPH;
    h.xfer_id = XferIdWidth'(t.entry);
    h.dst_addr = to_global(t.dst);
    h.last = 1'b1;
    inject_stray(t, h, "an empty last packet before the notice");
    h.bytes = 64;
    h.total = 64;
    inject_stray(t, h, "a last packet before the notice");

    graph_script.push_back(graph_held.pop_front());
    while (graph_held.size() == 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    inject_stray(t, h, "a last packet with a small total");
    h.dst_addr = to_global(t.dst + 64);
    inject_stray(t, h, "a last packet with a small total at an offset");
    h.dst_addr = to_global(t.dst);
    h.bytes = 0;
    h.total = XferLenWidth'(t.used);
    inject_stray(t, h, "an empty last packet after the notice");
    release_graph(t);
    finish_graph(t, "stray last packets");
  endtask

  // Stray notices: before the buffer grant left, naming another buffer or too many bytes, and a
  // second notice after the real one
  task automatic run_graph_stray_notice();
    automatic transfer t;
    automatic aln_data_hdr_t h = '0;
    automatic int unsigned chunks_before = graph_chunks;
    grant_stall = 1'b1;
    launch(T_GRAPH, 2000, 1'b0, 0, 0, 1'b1, 64'h00d6_0000, 64'h00e8_0000);
    t = all[$];
    t.used = 2000;
    while (move_script.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    h.kind = XFER_GRAPH;
    h.xfer_id = XferIdWidth'(t.entry);
    h.dst_addr = to_global(t.dst);
    h.total = 1000;
    inject_stray(t, h, "a notice before the buffer grant left");
    grant_stall = 1'b0;

    while (graph_held.size() != 1) begin
      @(posedge clk);
    end
    h.dst_addr = to_global(t.dst + 64);
    inject_stray(t, h, "a notice naming another buffer");
    h.dst_addr = to_global(t.dst);
    h.total = XferLenWidth'(t.length + 1);
    inject_stray(t, h, "a notice beyond the buffer");
    h.total = 0;
    inject_stray(t, h, "a notice of no bytes");
    if (graph_chunks != chunks_before) begin
      fail("a stray notice was taken");
    end

    graph_script.push_back(graph_held.pop_front());
    while (graph_held.size() == 0) begin
      @(posedge clk);
    end
    h.total = 1000;
    inject_stray(t, h, "a second notice");
    release_graph(t);
    finish_graph(t, "stray notices");
  endtask

  // Duplicate notices: a copy right behind the real one, a copy long after it, and an empty last
  // packet with the copy's total
  task automatic run_graph_duplicate_notice();
    automatic transfer t;
    automatic aln_data_hdr_t h = '0;
    automatic int unsigned range_before;
    automatic int unsigned chunks_before;
    launch(T_GRAPH, 4096, 1'b0, 0, 0, 1'b1, 64'h00d8_0000, 64'h00f0_0000);
    t = all[$];
    t.used = 4096;
    while (graph_held.size() != 1) begin
      @(posedge clk);
    end

    range_before = range_logged;
    echo_notices = 1'b1;
    graph_script.push_back(graph_held.pop_front());
    while (graph_held.size() == 0) begin
      @(posedge clk);
    end
    echo_notices = 1'b0;
    repeat (200) @(posedge clk);
    if (notices_echoed != 1) begin
      fail($sformatf("%0d notices echoed, not 1", notices_echoed));
    end
    if (range_logged != range_before + 1) begin
      fail($sformatf("a notice right behind the real one: %0d records, not 1",
                     range_logged - range_before));
    end else if (last_err.code != ERR_DATA_RANGE || last_err.opcode != OP_GRAPH_RECV
                 || last_err.src.tile != Tile || last_err.src.core != CoreIdxWidth'(EngineSlot)
                 || last_err.addr != to_global(t.dst)) begin
      fail($sformatf("a notice right behind the real one: logged %s for %0d.%0d %s at %h",
                     last_err.code.name(), last_err.src.tile, last_err.src.core,
                     last_err.opcode.name(), last_err.addr));
    end

    chunks_before = graph_chunks;
    h.kind = XFER_GRAPH;
    h.xfer_id = XferIdWidth'(t.entry);
    h.dst_addr = to_global(t.dst);
    h.total = XferLenWidth'(t.used);
    inject_stray(t, h, "a copy of the notice");
    h.last = 1'b1;
    inject_stray(t, h, "an empty last packet with the notice's total");
    if (graph_chunks != chunks_before) begin
      fail("a duplicate notice was granted again");
    end
    release_graph(t);
    finish_graph(t, "duplicate notices");
  endtask

  // Bytes granted but not arrived of each domain, counted at the links. A grant is counted when
  // the link takes it and an arrival when the sink takes its header, so these counts never exceed
  // the scheduler's own, and a grant made with bytes out must stay within the share.
  int unsigned checked_share = 0;
  longint out_bytes[Domains];
  longint peak_out_bytes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < Domains; d++) out_bytes[d] = 0;
    end else if (checked_share != 0) begin
      if (rx_hdr_valid && rx_hdr_ready && rx_hdr.kind == XFER_ENQ
          && by_entry.exists(int'(rx_hdr.xfer_id))) begin
        out_bytes[by_entry[int'(rx_hdr.xfer_id)].domain] -= longint'(rx_hdr.bytes);
      end
      if (grant_tx_valid && grant_tx_ready && by_entry.exists(int'(grant_tx.xfer_id))
          && grant_tx.dst.core != CoreIdxWidth'(EngineSlot)) begin
        automatic int unsigned d = by_entry[int'(grant_tx.xfer_id)].domain;
        if (out_bytes[d] != 0 && out_bytes[d] + longint'(grant_tx.bytes) > checked_share) begin
          fail($sformatf("domain %0d granted %0d bytes with %0d out, share %0d", d,
                         grant_tx.bytes, out_bytes[d], checked_share));
        end
        out_bytes[d] += longint'(grant_tx.bytes);
        if (out_bytes[d] > peak_out_bytes) begin
          peak_out_bytes = out_bytes[d];
        end
      end
    end
  end

  // Pushes land at this home while its receives are held by the budget. Their DATA releases no
  // budget, so the one domain never has more than its share out.
  task automatic run_deq_budget();
    automatic int unsigned pushes = 0;
    cfg.grant_budget = 16'd1024;
    forced_domain = 0;
    checked_share = 1024;
    for (int i = 0; i < 4; i++) begin
      launch(T_RECV, 24576 + 1000 * i, 1'b0, 0, 0, 1'b0, 64'h0300_0000 + i * 64'h1_0008,
             64'h0200_0000 + i * 64'h1_0004);
    end
    // Every expectation slot twice, so that every entry of a receive has a push of its index
    for (int i = 0; i < 2 * LocalCores * (AsyncTags + 1); i++) begin
      launch(T_PUSH, 300 + ($urandom % 700), 1'b0, $urandom % 64, $urandom % 64, 1'b0);
      pushes++;
    end
    wait_quiet();
    check_images();
    foreach (all[i]) begin
      if ((all[i].kind == T_RECV && !all[i].recv_done)
          || (all[i].kind == T_PUSH && (!all[i].push_done || !all[i].exp_done))) begin
        fail($sformatf("transfer %0d (%s) did not finish", i, all[i].kind.name()));
      end
    end
    $display("%0d pushes beside budget-bound receives, at most %0d bytes out of a %0d-byte share",
             pushes, peak_out_bytes, checked_share);
    if (peak_out_bytes < checked_share / 2) begin
      fail("the receives were never held by the budget");
    end
    checked_share = 0;
    forced_domain = -1;
  endtask

  // Dequeues of no bytes, at several lanes and between ordinary ones, end clean
  task automatic run_empty_deq();
    launch(T_PUSH, 0, 1'b0, 3, 17, 1'b0);
    launch(T_PUSH, 40, 1'b0, 5, 9, 1'b0);
    launch(T_PUSH, 0, 1'b0, 0, 0, 1'b0);
    launch(T_RECV, 100, 1'b0, 0, 0, 1'b0);
    launch(T_PUSH, 0, 1'b0, 63, 1, 1'b0);
    wait_quiet();
    check_images();
    foreach (all[i]) begin
      if ((all[i].kind == T_RECV && !all[i].recv_done)
          || (all[i].kind == T_PUSH && (!all[i].push_done || !all[i].exp_done))) begin
        fail($sformatf("transfer %0d (%s) did not finish", i, all[i].kind.name()));
      end
    end
    if (errors_logged != 0) begin
      fail($sformatf("%0d error records for clean transfers", errors_logged));
    end
  endtask

  // Sources and destinations with the top local address bit set
  localparam longint unsigned HighBit = 64'h1 << (MemAddrWidth - 1);

  task automatic run_high_addresses();
    launch(T_RECV, 3000, 1'b0, 0, 0, 1'b0, HighBit | 64'h0010_0004, HighBit | 64'h0080_0010);
    launch(T_PUSH, 2000, 1'b0, 0, 0, 1'b0, HighBit | 64'h0012_0000, HighBit | 64'h0088_0007);
    launch(T_RECV, 700, 1'b0, 0, 0, 1'b0, 64'h0014_0000, HighBit | 64'h0090_0020);
    launch(T_GRAPH, 1800, 1'b0, 0, 0, 1'b0, HighBit | 64'h00d0_0000, HighBit | 64'h00f0_0000);
    all[$].used = 1800;
    wait_quiet();
    check_images();
    foreach (all[i]) begin
      if ((all[i].kind != T_PUSH && !all[i].recv_done)
          || (all[i].kind == T_PUSH && (!all[i].push_done || !all[i].exp_done))) begin
        fail($sformatf("transfer %0d (%s) at %h did not finish", i, all[i].kind.name(),
                       all[i].dst));
      end
    end
    if (range_logged != 0) begin
      fail($sformatf("%0d range records for transfers inside their buffers", range_logged));
    end
    $display("transfers at high addresses done at cycle %0d", cycle);
  endtask

  initial begin
    queue_move_valid = 1'b0;
    graph_move_valid = 1'b0;
    expect_valid = 1'b0;
    grant_rx_valid = 1'b0;
    rx_hdr_valid = 1'b0;
    rx_beat_valid = 1'b0;
    mem_rsp_valid = 1'b0;
    cfg = '0;
    queue_move = '0;
    graph_move = '0;
    expect_req = '0;
    grant_rx = '0;
    rx_hdr = '0;
    rx_beat = '0;
    mem_rsp = '0;
    for (int d = 0; d < Domains; d++) begin
      cfg.weight[d] = WeightWidth'(1 + d % 4);
    end
    for (int c = 0; c < LocalCores; c++) begin
      cfg.core_domain[c] = aln_domain_t'(c % Domains);
    end
    for (int e = 0; e < Entries; e++) begin
      free_entries.push_back(e);
    end
    for (int c = 0; c < LocalCores; c++) begin
      for (int s = 0; s < AsyncTags + 1; s++) begin
        free_expects.push_back(c * 16 + s);
      end
    end
    free_expects.shuffle();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if ($value$plusargs("case=%s", test_case)) begin
      case (test_case)
        "full_streams": run_full_streams();
        "share_held":   run_share_held();
        "all_expects":  run_all_expects();
        "done_pairs":   run_done_pairs();
        "interleave":   run_interleave();
        "graph":        run_graph();
        "graph_stray_last": run_graph_stray_last();
        "graph_stray_notice": run_graph_stray_notice();
        "graph_duplicate_notice": run_graph_duplicate_notice();
        "deq_budget": run_deq_budget();
        "high_addresses": run_high_addresses();
        "empty_deq": run_empty_deq();
        default: fail($sformatf("unknown case %s", test_case));
      endcase
      if (fails == 0) begin
        $display("TEST PASSED");
      end
      $finish;
    end

    // One of each, aligned and not
    launch(T_RECV, 100, 1'b0, 0, 0, 1'b0);
    launch(T_PUSH, 100, 1'b0, 3, 17, 1'b0);
    launch(T_RECV, 1000, 1'b0, 29, 5, 1'b0);
    launch(T_GRAPH, 700, 1'b0, 9, 1, 1'b0);
    wait_quiet();
    check_images();
    $display("directed transfers done at cycle %0d", cycle);

    // Random kinds, alignments and lengths
    for (int i = 0; i < 120; i++) begin
      automatic int unsigned pick = $urandom % 10;
      automatic kind_e kind = (pick < 5) ? T_RECV : (pick < 9) ? T_PUSH : T_GRAPH;
      launch(kind, rand_length(), ($urandom % 12) == 0, $urandom % 64, $urandom % 64, 1'b0);
      if (($urandom % 4) == 0) begin
        repeat ($urandom % 200) @(posedge clk);
      end
    end
    wait_quiet();
    check_images();
    $display("random transfers done at cycle %0d", cycle);

    // Out of range: a packet for an idle entry, and one outside a live receive
    begin
      automatic aln_data_hdr_t h = '0;
      automatic transfer t;
      automatic int unsigned range_before = range_logged;
      h.kind = XFER_DEQ;
      h.xfer_id = XferIdWidth'(8'h7f);
      h.dst_addr = to_global(DstBase + 64'h40);
      h.bytes = 40;
      h.total = 40;
      inject(h);
      launch(T_RECV, 2000, 1'b0, 7, 11, 1'b1);
      t = all[$];
      t.range_fault = 1'b1;
      repeat (50) @(posedge clk);
      h.kind = XFER_ENQ;
      h.xfer_id = XferIdWidth'(t.entry);
      h.dst_addr = to_global(t.dst + t.length + 8);
      h.total = XferLenWidth'(t.length);
      inject(h);
      repeat (50) @(posedge clk);
      t.hold = 1'b0;
      while (held.size() != 0) begin
        grant_loop.push_back(held.pop_front());
      end
      wait_quiet();
      if (range_logged < range_before + 2) begin
        fail("range violations were not logged");
      end
      if (mem_read(DstBase + 64'h40) == 8'hee) begin
        fail("a dropped packet reached memory");
      end
    end

    // A failed graph copy pushes no bytes, so one empty DATA with the error flag must end it
    begin
      automatic transfer t;
      automatic aln_data_hdr_t h;
      automatic int unsigned reads_before = mem_reads;
      automatic int unsigned empty_before = empty_packets.size();
      launch(T_GRAPH, 600, 1'b0, 5, 3, 1'b0);
      t = all[$];
      t.abort = 1'b1;
      t.used = 0;
      t.error = 1'b1;
      wait_quiet();
      if (!t.recv_done || !t.push_done) begin
        fail("the failed graph copy did not finish");
      end
      if (mem_reads != reads_before) begin
        fail("an empty graph push read memory");
      end
      if (empty_packets.size() != empty_before + 1) begin
        fail("the failed graph copy did not send exactly one empty packet");
      end else begin
        h = empty_packets[$];
        if (h.kind != XFER_GRAPH || !h.last || !h.error || h.total != '0
            || h.xfer_id != XferIdWidth'(t.entry)) begin
          fail("empty graph packet header");
        end
      end
      for (int b = 0; b < 600; b++) begin
        if (mem_read(t.dst + b) != 8'hd5) begin
          fail("the failed graph copy wrote its buffer");
          break;
        end
      end
      $display("failed graph copy done at cycle %0d", cycle);
    end

    // Dropped bytes never end a receive: a stray packet first, then a last packet out of range.
    // The stray's total is not the receive's, so it neither counts nor fails the receive.
    begin
      automatic aln_data_hdr_t h = '0;
      automatic transfer t;
      automatic int unsigned range_before = range_logged;
      launch(T_RECV, 300, 1'b0, 0, 4, 1'b1);
      t = all[$];
      while (held.size() != 1) begin
        @(posedge clk);
      end
      h.kind = XFER_ENQ;
      h.xfer_id = XferIdWidth'(t.entry);
      h.dst_addr = to_global(t.dst + 1024);
      h.bytes = 400;
      h.total = 400;
      inject(h);
      repeat (200) @(posedge clk);
      if (t.recv_done) begin
        fail("an out-of-range packet ended its receive");
      end
      grant_loop.push_back(held.pop_front());
      t.hold = 1'b0;
      wait_quiet();
      if (!t.recv_done || range_logged != range_before + 1) begin
        fail("the receive with a stray packet did not end once, with the drop logged");
      end
      if (mem_read(t.dst + 1024) == 8'hee) begin
        fail("a stray packet reached memory");
      end

      launch(T_RECV, 700, 1'b0, 0, 0, 1'b1);
      t = all[$];
      t.range_fault = 1'b1;
      while (held.size() != 2) begin
        @(posedge clk);
      end
      held.delete();
      h.xfer_id = XferIdWidth'(t.entry);
      h.dst_addr = to_global(t.dst + 2048);
      h.bytes = 188;
      h.total = 700;
      h.last = 1'b1;
      inject(h);
      repeat (200) @(posedge clk);
      if (t.recv_done) begin
        fail("a last packet out of range ended its receive before the rest arrived");
      end
      h.dst_addr = to_global(t.dst);
      h.bytes = ChunkLenWidth'(MaxChunkBytes);
      h.last = 1'b0;
      inject_copy(h, t.src);
      wait_quiet();
      if (!t.recv_done || range_logged != range_before + 2) begin
        fail("the receive with its last packet out of range did not end");
      end
      $display("out-of-range accounting done at cycle %0d", cycle);
    end
    run_stray_names();

    // A cancelled expectation reports nothing, and a packet for it is dropped
    begin
      automatic aln_expect_t e = '0;
      automatic aln_data_hdr_t h = '0;
      automatic int unsigned range_before = range_logged;
      automatic int key = free_expects.pop_front();
      automatic longint unsigned base = DstBase + 64'h0030_0000;
      e.core = CoreIdxWidth'(key / 16);
      e.slot = SlotWidth'(key % 16);
      e.dst_addr = to_global(base);
      e.length = 256;
      e.home = Tile;
      expect_script.push_back(e);
      e.cancel = 1'b1;
      expect_script.push_back(e);
      while (expect_script.size() != 0) begin
        @(posedge clk);
      end
      repeat (5) @(posedge clk);
      h.kind = XFER_DEQ;
      h.xfer_id = XferIdWidth'({e.core, e.slot});
      h.dst_addr = to_global(base);
      h.bytes = 64;
      h.total = 64;
      h.last = 1'b1;
      inject(h);
      repeat (300) @(posedge clk);
      if (range_logged != range_before + 1) begin
        fail("a packet for a cancelled expectation was not logged");
      end
      if (mem_read(base) == 8'hee) begin
        fail("a packet for a cancelled expectation reached memory");
      end
      free_expects.push_back(key);
      $display("cancelled expectation done at cycle %0d", cycle);
    end

    // Reset in mid-traffic, with a move waiting in the first cycle after it
    begin
      automatic transfer t;
      automatic int unsigned waited = 0;
      for (int i = 0; i < 12; i++) begin
        automatic int unsigned pick = $urandom % 10;
        automatic kind_e kind = (pick < 5) ? T_RECV : (pick < 9) ? T_PUSH : T_GRAPH;
        launch(kind, rand_length(), 1'b0, $urandom % 64, $urandom % 64, 1'b0);
      end
      repeat (150 + $urandom % 100) @(posedge clk);
      if (by_entry.size() == 0) begin
        fail("no transfer was in flight at reset");
      end
      rst_n <= 1'b0;
      repeat (8) begin
        @(negedge clk);
        check_idle();
      end
      flush_testbench();
      present_at_release = 1'b1;
      launch(T_RECV, 1500, 1'b0, 13, 7, 1'b0);
      t = all[$];
      @(negedge clk);
      check_idle();
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      if (!queue_move_valid) begin
        fail("no move waited in the first cycle after reset");
      end
      while (move_script.size() != 0 && waited < 10) begin
        @(posedge clk);
        waited++;
      end
      present_at_release = 1'b0;
      if (move_script.size() != 0) begin
        fail("the move waiting at the end of reset was not taken");
      end
      wait_quiet();
      if (!t.recv_done) begin
        fail("the first transfer after reset did not finish");
      end
      check_images();
      $display("reset in mid-traffic done at cycle %0d, first move taken %0d cycles after release",
               cycle, waited);
    end

    // The rates are measured from an idle mover and idle models
    while (rsp_wait.size() != 0 || write_wait.size() != 0 || pkt_hdr.size() != 0
           || grant_loop.size() != 0) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);

    // Link rate of the streams alone: grants from another home, DATA leaves the tile
    begin
      real rate;
      lat_min = 100;
      lat_max = 100;
      ready_pct = 100;
      link_pct = 100;
      drain_tx = 1'b1;
      measuring = 1'b1;
      link_first = 0;
      link_bytes = 0;
      for (int i = 0; i < StreamGrants; i++) begin
        automatic aln_grant_t g = '0;
        g.dst.tile = Tile;
        g.dst.core = CoreIdxWidth'(i % LocalCores);
        g.slot = SlotWidth'(i % 4);
        g.src_addr = to_global(SrcBase + (i / 4) * Slot + (i % 4) * MaxChunkBytes);
        g.dst_addr = (64'(Tile + 1) << HomeTileLsb) | (DstBase + (i / 4) * Slot
                                                       + (i % 4) * MaxChunkBytes);
        g.bytes = ChunkLenWidth'(MaxChunkBytes);
        g.total = XferLenWidth'(4 * MaxChunkBytes);
        g.last = (i % 4 == 3);
        g.xfer_id = XferIdWidth'(i / 4);
        grant_loop.push_back(g);
      end
      while (grant_loop.size() != 0 || drained_bytes < StreamGrants * MaxChunkBytes) begin
        @(posedge clk);
      end
      measuring = 1'b0;
      drain_tx = 1'b0;
      rate = real'(link_bytes) / (real'(link_last - link_first + 1) * DataBytes);
      $display(
          "stream link rate, 2 KB in 512-byte grants: %0.3f of the flit rate (%0d bytes in %0d cycles)",
          rate, link_bytes, link_last - link_first + 1);
      if (rate < 0.85) begin
        fail("stream payload below 85% of the link rate");
      end
    end

    // Link rate of the sink alone: packets arrive back to back for a few 2 KB receives
    begin
      automatic transfer recvs[$];
      real rate;
      for (int i = 0; i < SinkRecvs; i++) begin
        launch(T_RECV, 2048, 1'b0, 0, 0, 1'b1);
        all[$].range_fault = 1'b0;
        recvs.push_back(all[$]);
      end
      while (move_script.size() != 0) begin
        @(posedge clk);
      end
      repeat (20) @(posedge clk);
      rx_first = 0;
      rx_bytes = 0;
      rx_measuring = 1'b1;
      for (int c = 0; c < 4; c++) begin
        foreach (recvs[i]) begin
          automatic aln_data_hdr_t h = '0;
          h.kind = XFER_ENQ;
          h.xfer_id = XferIdWidth'(recvs[i].entry);
          h.dst_addr = to_global(recvs[i].dst + c * MaxChunkBytes);
          h.bytes = ChunkLenWidth'(MaxChunkBytes);
          h.total = 2048;
          h.last = (c == 3);
          inject_copy(h, recvs[i].src + c * MaxChunkBytes);
        end
      end
      wait_quiet();
      held.delete();
      rx_measuring = 1'b0;
      rate = real'(rx_bytes) / (real'(rx_last - rx_first + 1) * DataBytes);
      $display(
          "sink link rate, %0d receives of 2 KB: %0.3f of the flit rate (%0d bytes in %0d cycles)",
          SinkRecvs, rate, rx_bytes, rx_last - rx_first + 1);
      if (rate < 0.85) begin
        fail("sink payload below 85% of the link rate");
      end
      check_images();
    end

    if (errors_logged == 0) begin
      fail("no error was logged");
    end
    if (fails == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #(10 * Watchdog);
    $fatal(1, "watchdog: cycle limit reached");
  end

endmodule
