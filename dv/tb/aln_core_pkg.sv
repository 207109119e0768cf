// Core models: one AXI4 manager per tile shared by its eight cores
package aln_core_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;

  typedef struct {
    logic [63:0] data;
    logic [1:0] resp;
    logic last;
  } aln_rbeat_t;

  localparam int unsigned CqBytesLog2 = 6;
  localparam longint unsigned CqRegion = 64'h0_f000_0000;

  // Reads on the AR channel in a fixed order, with the answers as they come
  class aln_read_train;
    int ids[$];
    logic [SubAddrWidth-1:0] addrs[$];
    int gaps[$];
    longint unsigned issued[$];
    logic [63:0] data[$];
    logic [1:0] resps[$];
    bit answered[$];
    int answer_order[$];

    function void add(int id, logic [SubAddrWidth-1:0] addr, int gap = 0);
      ids.push_back(id);
      addrs.push_back(addr);
      gaps.push_back(gap);
    endfunction

    function void start();
      issued.delete();
      data.delete();
      resps.delete();
      answered.delete();
      answer_order.delete();
      foreach (ids[i]) begin
        issued.push_back(0);
        data.push_back('0);
        resps.push_back(RESP_OKAY);
        answered.push_back(1'b0);
      end
    endfunction

    function bit all_answered();
      foreach (answered[i]) if (!answered[i]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  class aln_core_driver;
    virtual aln_core_if vif;
    int tile;
    semaphore ar_lock;
    semaphore aw_lock;
    semaphore core_lock[LocalCores];
    aln_rbeat_t r_beats[int][$];
    // Reads issued and answered per ID. A read takes its beats only when every older read of its
    // ID has taken its own, because several reads of one ID may be outstanding.
    int reads_issued[int];
    int reads_answered[int];
    logic [1:0] b_resps[int][$];
    bit tag_busy[LocalCores][AsyncTags];
    aln_cmd_rec async_recs[LocalCores][AsyncTags];
    aln_cmd_rec sync_rec[LocalCores];
    int cq_head[LocalCores];
    int cq_log2 = CqBytesLog2;
    int coal_timeout = 64;
    bit irq_seen[LocalCores];
    int events[LocalCores];
    bit running;

    function new(virtual aln_core_if core_vif, int tile_index);
      vif = core_vif;
      tile = tile_index;
      ar_lock = new(1);
      aw_lock = new(1);
      foreach (core_lock[c]) core_lock[c] = new(1);
    endfunction

    function aln_gaddr_t cq_base(int core);
      return gaddr(tile, CqRegion + longint'(core) * 64'h1000);
    endfunction

    // Manager outputs idle, queues and tag state dropped
    function void clear();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready <= 1'b0;
      vif.rready <= 1'b0;
      r_beats.delete();
      reads_issued.delete();
      reads_answered.delete();
      b_resps.delete();
      foreach (tag_busy[c, t]) begin
        tag_busy[c][t] = 1'b0;
        async_recs[c][t] = null;
      end
      foreach (sync_rec[c]) sync_rec[c] = null;
      foreach (cq_head[c]) cq_head[c] = 0;
      ar_lock = new(1);
      aw_lock = new(1);
      foreach (core_lock[c]) core_lock[c] = new(1);
    endfunction

    task automatic cycles(int count);
      repeat (count) @(posedge vif.clk_i);
    endtask

    // Tests wait for the end of a reset here rather than on drivers[tile].vif themselves. Verilator
    // shares a task argument that an event control names between concurrent calls of the task, so
    // a test forked once per tile would otherwise wait on the last tile only.
    task automatic reset_release();
      @(posedge vif.rst_ni);
    endtask

    // Response collectors with random ready
    task automatic collect();
      bit reseeded;
      reseeded = 1'b0;
      forever begin
        @(posedge vif.clk_i);
        if (!reseeded && g_seed != 0) begin
          process::self().srandom(g_seed * 31 + 200 + tile);
          reseeded = 1'b1;
        end
        if (vif.rst_ni && vif.rvalid && vif.rready) begin
          aln_rbeat_t beat;
          beat.data = vif.rdata;
          beat.resp = vif.rresp;
          beat.last = vif.rlast;
          r_beats[int'(vif.rid)].push_back(beat);
        end
        if (vif.rst_ni && vif.bvalid && vif.bready) b_resps[int'(vif.bid)].push_back(vif.bresp);
        vif.rready <= !g_core_hold[tile] && ($urandom_range(99) < g_ready_percent);
        vif.bready <= !g_core_hold[tile] && ($urandom_range(99) < g_ready_percent);
      end
    endtask

    // One AR handshake; returns the read's place among the reads of its ID. The caller holds
    // ar_lock.
    task automatic read_address(int id, logic [SubAddrWidth-1:0] addr, int beats, bit privileged,
                                output int ticket);
      vif.arid <= SubIdWidth'(id);
      vif.araddr <= addr;
      vif.arlen <= 8'(beats - 1);
      vif.arsize <= 3'd3;
      vif.arburst <= 2'b01;
      vif.arprot <= {2'b00, privileged};
      vif.arvalid <= 1'b1;
      do @(posedge vif.clk_i); while (!vif.arready);
      vif.arvalid <= 1'b0;
      if (!reads_issued.exists(id)) begin
        reads_issued[id] = 0;
        reads_answered[id] = 0;
      end
      ticket = reads_issued[id];
      reads_issued[id]++;
    endtask

    // Beats of one issued read, after those of the older reads of its ID
    task automatic read_data(int id, int ticket, int beats, output logic [63:0] data[$],
                             output logic [1:0] resp);
      while (reads_answered[id] != ticket) @(posedge vif.clk_i);
      data.delete();
      resp = RESP_OKAY;
      while (data.size() < beats) begin
        if (r_beats.exists(id) && r_beats[id].size() > 0) begin
          aln_rbeat_t beat;
          beat = r_beats[id].pop_front();
          data.push_back(beat.data);
          if (beat.resp != RESP_OKAY) resp = beat.resp;
          if (beat.last != (data.size() == beats)) begin
            tb_error($sformatf("tile %0d: RLAST wrong on beat %0d of id %0h", tile, data.size(),
                               id));
          end
        end else begin
          @(posedge vif.clk_i);
        end
      end
      reads_answered[id]++;
    endtask

    function int beats_waiting(int id);
      return r_beats.exists(id) ? r_beats[id].size() : 0;
    endfunction

    task automatic read(int id, logic [SubAddrWidth-1:0] addr, int beats, bit privileged,
                        output logic [63:0] data[$], output logic [1:0] resp);
      int ticket;
      ar_lock.get(1);
      if (g_valid_delay_max > 0) cycles($urandom_range(g_valid_delay_max));
      read_address(id, addr, beats, privileged, ticket);
      ar_lock.put(1);
      read_data(id, ticket, beats, data, resp);
    endtask

    // Single-beat reads of a train issued on consecutive AR handshakes, after the idle cycles
    // the train gives each one; every answer is kept in the train as it arrives
    task automatic read_train(aln_read_train train);
      int tickets[$];
      train.start();
      ar_lock.get(1);
      foreach (train.ids[i]) begin
        int ticket;
        if (train.gaps[i] > 0) cycles(train.gaps[i]);
        read_address(train.ids[i], train.addrs[i], 1, 1'b0, ticket);
        train.issued[i] = g_cycle;
        tickets.push_back(ticket);
      end
      ar_lock.put(1);
      foreach (train.ids[i]) begin
        automatic int index = i;
        automatic int ticket = tickets[i];
        fork
          begin
            logic [63:0] beat_data[$];
            logic [1:0] beat_resp;
            read_data(train.ids[index], ticket, 1, beat_data, beat_resp);
            train.data[index] = beat_data[0];
            train.resps[index] = beat_resp;
            train.answered[index] = 1'b1;
            train.answer_order.push_back(index);
          end
        join_none
      end
    endtask

    task automatic write(int id, logic [SubAddrWidth-1:0] addr, logic [63:0] data,
                         bit privileged, output logic [1:0] resp);
      bit aw_done;
      bit w_done;
      aw_lock.get(1);
      if (g_valid_delay_max > 0) cycles($urandom_range(g_valid_delay_max));
      vif.awid <= SubIdWidth'(id);
      vif.awaddr <= addr;
      vif.awlen <= 8'd0;
      vif.awsize <= 3'd3;
      vif.awburst <= 2'b01;
      vif.awprot <= {2'b00, privileged};
      vif.awvalid <= 1'b1;
      vif.wdata <= data;
      vif.wstrb <= 8'hff;
      vif.wlast <= 1'b1;
      vif.wvalid <= 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk_i);
        if (vif.awvalid && vif.awready) begin
          aw_done = 1'b1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
      end
      aw_lock.put(1);
      while (!(b_resps.exists(id) && b_resps[id].size() > 0)) @(posedge vif.clk_i);
      resp = b_resps[id].pop_front();
    endtask

    function logic [SubAddrWidth-1:0] page_addr(int page, logic [11:0] offset);
      return SubAddrWidth'(page * PageBytes) | SubAddrWidth'(offset);
    endfunction

    task automatic priv_write(int page, logic [11:0] offset, logic [63:0] value);
      logic [1:0] resp;
      write(8'hf0, page_addr(page, offset), value, 1'b1, resp);
      if (resp != RESP_OKAY) begin
        tb_error($sformatf("tile %0d: privileged write %0d:%h answered %0d", tile, page, offset,
                           resp));
      end
    endtask

    task automatic priv_read(int page, logic [11:0] offset, output logic [63:0] value);
      logic [63:0] data[$];
      logic [1:0] resp;
      read(8'hf1, page_addr(page, offset), 1, 1'b1, data, resp);
      value = data[0];
      if (resp != RESP_OKAY) begin
        tb_error($sformatf("tile %0d: privileged read %0d:%h answered %0d", tile, page, offset,
                           resp));
      end
    endtask

    // Stage the fields and launch; returns the launch write's response
    task automatic launch(aln_cmd_rec rec, output logic [1:0] resp);
      aln_launch_t word;
      int id;
      id = rec.core * 16 + 2;
      core_lock[rec.core].get(1);
      write(id, page_addr(rec.core, PG_HANDLE), 64'(rec.handle), 1'b0, resp);
      write(id, page_addr(rec.core, PG_OPERAND0), rec.operand0, 1'b0, resp);
      write(id, page_addr(rec.core, PG_OPERAND1), rec.operand1, 1'b0, resp);
      write(id, page_addr(rec.core, PG_OPERAND2), rec.operand2, 1'b0, resp);
      word = '0;
      word.opcode = rec.opcode;
      word.async = rec.async;
      word.tag = 3'(rec.tag);
      word.length = LengthWidth'(rec.length);
      word.wait_budget = WaitBudgetWidth'(rec.wait_budget);
      if (rec.async) begin
        async_recs[rec.core][rec.tag] = rec;
        tag_busy[rec.core][rec.tag] = 1'b1;
      end else begin
        sync_rec[rec.core] = rec;
      end
      rec.launch_time = g_cycle;
      write(id, page_addr(rec.core, PG_LAUNCH), word, 1'b0, resp);
      core_lock[rec.core].put(1);
      rec.launched = (resp == RESP_OKAY);
      if (g_verbose) note($sformatf("launch %s tag %0d -> resp %0d", rec.describe(), rec.tag,
                                    resp));
      if (!rec.launched && rec.async) begin
        async_recs[rec.core][rec.tag] = null;
        tag_busy[rec.core][rec.tag] = 1'b0;
      end
    endtask

    // Held read of SYNC_STATUS, result words in the same burst
    task automatic sync_wait(aln_cmd_rec rec);
      logic [63:0] data[$];
      logic [1:0] resp;
      read(rec.core * 16 + 1, page_addr(rec.core, PG_SYNC_STATUS), 3, 1'b0, data, resp);
      rec.complete_time = g_cycle;
      if (resp != RESP_OKAY || !data[0][63]) begin
        tb_error($sformatf("tile %0d: sync read of %s answered resp %0d valid %0d", tile,
                           rec.describe(), resp, data[0][63]));
        return;
      end
      if (data[0][13:8] != rec.opcode) begin
        tb_error($sformatf("tile %0d: sync status names opcode %h for %s", tile, data[0][13:8],
                           rec.describe()));
      end
      rec.status = aln_status_e'(data[0][3:0]);
      rec.result0 = data[1];
      rec.result1 = data[2];
      rec.done = 1'b1;
      sync_rec[rec.core] = null;
      if (g_verbose) begin
        note($sformatf("done %s -> %s r0=%h r1=%h", rec.describe(), rec.status.name(),
                       rec.result0, rec.result1));
      end
    endtask

    function int free_tag(int core);
      for (int t = 0; t < AsyncTags; t++) if (!tag_busy[core][t]) return t;
      return -1;
    endfunction

    // Completion queue of one core: entries from memory, in order, then CQ_HEAD
    task automatic cq_service(int core);
      int waited;
      logic [1:0] resp;
      forever begin
        aln_gaddr_t entry_addr;
        logic [127:0] raw;
        aln_cq_entry_t entry;
        bit expected_phase;
        entry_addr = cq_base(core) + aln_gaddr_t'((cq_head[core] % (1 << cq_log2)) * 16);
        expected_phase = ((cq_head[core] >> cq_log2) % 2) == 0;
        // Only the byte that holds the phase bit is read while the queue is empty, because every
        // core polls in every cycle
        if (!running || mem_byte(entry_addr + 15) >> 7 != 8'(expected_phase)) begin
          waited = 0;
          @(posedge vif.clk_i);
          continue;
        end
        raw = {mem_read64(entry_addr + 8), mem_read64(entry_addr)};
        entry = aln_cq_entry_t'(raw);

        // A new entry must raise the level within the coalescing timeout
        waited = 0;
        while (!vif.irq[core] && waited < coal_timeout + 64) begin
          @(posedge vif.clk_i);
          waited++;
        end
        if (!vif.irq[core]) begin
          tb_error($sformatf("tile %0d core %0d: completion in memory but no interrupt", tile,
                             core));
        end
        irq_seen[core] = 1'b1;
        consume(core, entry);
        cq_head[core]++;
        write(core * 16 + 3, page_addr(core, PG_CQ_HEAD), 64'(cq_head[core]), 1'b0, resp);
      end
    endtask

    function void consume(int core, aln_cq_entry_t entry);
      aln_cmd_rec rec;
      rec = async_recs[core][entry.tag];

      // Watermark events carry their own opcode and tag 0
      if (entry.opcode == aln_opcode_e'(WatermarkEventOpcode)) begin
        events[core]++;
        return;
      end
      if (entry.opcode == aln_opcode_e'(6'h0) && (rec == null || rec.opcode != OP_FETCH_ADD)) begin
        return;
      end
      if (rec == null) begin
        tb_error($sformatf("tile %0d core %0d: completion for idle tag %0d", tile, core,
                           entry.tag));
        return;
      end
      if (entry.opcode != rec.opcode) begin
        tb_error($sformatf("tile %0d core %0d: completion opcode %h for %s", tile, core,
                           entry.opcode, rec.describe()));
      end
      rec.status = entry.status;
      rec.result0 = entry.result0;
      rec.result1 = 64'(entry.result1);
      rec.complete_time = g_cycle;
      rec.done = 1'b1;
      if (g_verbose) begin
        note($sformatf("done %s -> %s r0=%h r1=%h", rec.describe(), rec.status.name(),
                       rec.result0, rec.result1));
      end
      async_recs[core][entry.tag] = null;
      tag_busy[core][entry.tag] = 1'b0;
    endfunction

    // Called from the tile's own process, so that a test's wait fork never waits on these
    task automatic start();
      fork
        collect();
      join_none
      for (int c = 0; c < LocalCores; c++) begin
        automatic int core = c;
        fork
          cq_service(core);
        join_none
      end
    endtask
  endclass

endpackage
