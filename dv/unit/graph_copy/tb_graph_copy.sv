// Graph copy unit testbench
//
// Models of the memory (random latency, SLVERR on a chosen object), the engine slot (grant of a
// destination buffer, then the RESULT), the payload mover (copies scratch into a destination
// memory) and the maintenance unit surround the unit. Every copy is walked side by side with its
// source to check that it is isomorphic and points only into its own buffer.
`define TB_ERROR(args) begin errors++; $error args; end

module tb_graph_copy;
  import aln_pkg::*;

  int unsigned errors = 0;

  localparam aln_tile_t Tile = 7'd3;
  localparam aln_tile_t OtherTile = 7'd5;
  localparam longint unsigned Watchdog = 2000000;
  localparam logic [35:0] TableBase = 36'h0001_0000;
  localparam logic [35:0] HeapBase = 36'h0010_0000;
  localparam logic [35:0] ScratchBase = 36'h0080_0000;
  localparam aln_gaddr_t DstBuffer = {5'b0, OtherTile, 36'h0004_0000};
  localparam aln_gaddr_t DstPool = {5'b0, OtherTile, 36'h0000_1000};
  localparam aln_domain_t Domain = 4'd1;
  localparam int unsigned GrantXfer = 9'd5;

  logic clk_i = 1'b0;
  logic rst_ni;
  always #1 clk_i = ~clk_i;

  aln_cfg_t       cfg;
  logic           exec_valid;
  aln_exec_t      exec;
  logic           exec_ready;
  logic           done_valid;
  aln_done_t      done;
  logic           room;
  logic           eng_cmd_valid;
  aln_cmd_t       eng_cmd;
  logic           eng_cmd_ready;
  logic           eng_result_valid;
  aln_result_t    eng_result;
  logic           grant_valid;
  aln_grant_t     grant;
  logic           grant_ready;
  logic           move_valid;
  aln_graph_job_t move;
  logic           move_ready;
  logic           move_done_valid;
  aln_move_done_t move_done;
  logic           maint_valid;
  aln_maint_req_t maint;
  logic           maint_ready;
  logic           maint_done;
  logic           mem_req_valid;
  aln_mem_req_t   mem_req;
  logic           mem_req_ready;
  logic           mem_wdata_valid;
  aln_mem_wdata_t mem_wdata;
  logic           mem_wdata_ready;
  logic           mem_rsp_valid;
  aln_mem_rsp_t   mem_rsp;
  logic           mem_rsp_ready;
  logic           err_valid;
  aln_err_t       err;

  aln_graph_copy dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (Tile),
      .cfg_i             (cfg),
      .exec_valid_i      (exec_valid),
      .exec_i            (exec),
      .exec_ready_o      (exec_ready),
      .done_valid_o      (done_valid),
      .done_o            (done),
      .room_o            (room),
      .eng_cmd_valid_o   (eng_cmd_valid),
      .eng_cmd_o         (eng_cmd),
      .eng_cmd_ready_i   (eng_cmd_ready),
      .eng_result_valid_i(eng_result_valid),
      .eng_result_i      (eng_result),
      .grant_valid_i     (grant_valid),
      .grant_i           (grant),
      .grant_ready_o     (grant_ready),
      .move_valid_o      (move_valid),
      .move_o            (move),
      .move_ready_i      (move_ready),
      .move_done_valid_i (move_done_valid),
      .move_done_i       (move_done),
      .maint_valid_o     (maint_valid),
      .maint_o           (maint),
      .maint_ready_i     (maint_ready),
      .maint_done_i      (maint_done),
      .mem_req_valid_o   (mem_req_valid),
      .mem_req_o         (mem_req),
      .mem_req_ready_i   (mem_req_ready),
      .mem_wdata_valid_o (mem_wdata_valid),
      .mem_wdata_o       (mem_wdata),
      .mem_wdata_ready_i (mem_wdata_ready),
      .mem_rsp_valid_i   (mem_rsp_valid),
      .mem_rsp_i         (mem_rsp),
      .mem_rsp_ready_o   (mem_rsp_ready),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  // Source tile memory and destination tile memory, by 8-byte word
  logic [63:0] mem[longint unsigned];
  logic [63:0] dst_mem[longint unsigned];
  longint unsigned error_word = '1;
  longint unsigned error_write_word = '1;
  bit clear_insert_only = 0;
  int unsigned mem_min = 1;
  int unsigned mem_max = 20;

  function automatic logic [63:0] read_word(longint unsigned addr);
    return mem.exists(addr >> 3) ? mem[addr>>3] : 64'h0;
  endfunction

  function automatic logic [63:0] read_dst(longint unsigned addr);
    return dst_mem.exists(addr >> 3) ? dst_mem[addr>>3] : 64'h0;
  endfunction

  // Memory model
  // A read waits for every write accepted before it, as the memory port orders them
  typedef struct {
    aln_mem_req_t req;
    longint       due;
    longint       need;
    bit           error;
  } pending_t;

  longint writes_accepted = 0;
  longint writes_applied = 0;

  pending_t reads[$];
  pending_t write_rsps[$];
  aln_mem_req_t write_q[$];
  longint cycle = 0;
  int unsigned read_beat = 0;
  int read_pick = -1;
  int unsigned writes_left = 0;
  longint unsigned write_addr;

  always @(posedge clk_i) cycle <= cycle + 1;

  // Write stall windows, write_stall cycles in every 4 * write_stall: a write request at the head
  // and all write data are refused
  int unsigned write_stall = 0;
  always @(posedge clk_i) begin
    bit stall;
    stall = write_stall > 0 && (cycle % (4 * write_stall)) < write_stall;
    mem_req_ready   <= ($urandom_range(3) != 0) && !(stall && mem_req_valid && mem_req.write);
    mem_wdata_ready <= ($urandom_range(3) != 0) && !stall;
  end

  // Paired mode holds the read that carries the SLVERR until the next type word read, then
  // answers the two pair_gap cycles apart
  localparam longint HeldDue = 64'h3fff_ffff_ffff_ffff;
  bit pair_mode = 1'b0;
  bit pair_held = 1'b0;
  bit pair_done = 1'b0;
  int unsigned pair_gap = 0;
  longint pair_since = 0;

  function automatic bit covers_error(aln_mem_req_t req);
    return !req.write && error_word >= req.addr / 8 && error_word < (req.addr + req.bytes + 7) / 8;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && mem_req_valid && mem_req_ready) begin
      if (mem_req.bytes == 0 || mem_req.bytes > 256
          || (mem_req.addr[11:0] + 13'(mem_req.bytes)) > 13'h1000) begin
        `TB_ERROR(("bad memory request addr %h bytes %0d", mem_req.addr, mem_req.bytes));
      end
      if (mem_req.write) begin
        write_q.push_back(mem_req);
        writes_accepted++;
      end else begin
        longint due;
        due = cycle + $urandom_range(mem_max, mem_min);
        if (pair_mode && !pair_held && !pair_done && covers_error(mem_req)) begin
          pair_held  = 1'b1;
          pair_since = cycle;
          due = HeldDue;
        end else if (pair_held && is_object_start(mem_req)) begin
          foreach (reads[k]) if (covers_error(reads[k].req)) reads[k].due = cycle + 2;
          due = cycle + 2 + pair_gap;
          pair_held = 1'b0;
          pair_done = 1'b1;
        end
        reads.push_back('{req: mem_req, due: due, need: writes_accepted, error: 1'b0});
      end
    end

    // Nothing fetched a type word in time, so the held read goes out with its own latency
    if (pair_held && cycle - pair_since > 400) begin
      foreach (reads[k]) if (covers_error(reads[k].req)) reads[k].due = cycle;
      pair_held = 1'b0;
      pair_done = 1'b1;
    end
  end

  // Write data, applied by strobe
  always @(posedge clk_i) begin
    if (rst_ni && mem_wdata_valid && mem_wdata_ready) begin
      if (writes_left == 0) begin
        if (write_q.size() == 0) begin
          `TB_ERROR(("write data without a request"));
        end else begin
          write_addr  = write_q[0].addr;
          writes_left = (write_addr % DataBytes + write_q[0].bytes + DataBytes - 1) / DataBytes;
        end
      end
      for (int w = 0; w < DataBytes / 8; w++) begin
        longint unsigned word_addr;
        word_addr = (write_addr / DataBytes) * DataBytes + w * 8;
        if (mem_wdata.strb[w*8+:8] == 8'hff) begin
          mem[word_addr>>3] = mem_wdata.data[w*64+:64];
        end else if (mem_wdata.strb[w*8+:8] != 8'h00) begin
          `TB_ERROR(("partial word strobe"));
        end
      end
      write_addr = (write_addr / DataBytes + 1) * DataBytes;
      writes_left--;
      if (mem_wdata.last != (writes_left == 0)) begin
        `TB_ERROR(("write last misplaced"));
      end
      if (writes_left == 0) begin
        bit error;
        error = (error_write_word >= write_q[0].addr / 8)
                && (error_write_word < (write_q[0].addr + write_q[0].bytes + 7) / 8)
                && (!clear_insert_only || write_q[0].bytes == 8);
        write_rsps.push_back('{
            req: write_q[0],
            due: cycle + $urandom_range(mem_max, mem_min),
            need: 0,
            error: error
        });
        void'(write_q.pop_front());
        writes_applied++;
      end
    end
  end

  // Read beats, one response at a time but in any order across requests
  always @(posedge clk_i) begin
    mem_rsp_valid <= 1'b0;
    if (rst_ni) begin
      if (write_rsps.size() != 0 && write_rsps[0].due <= cycle && read_pick < 0) begin
        mem_rsp_valid <= 1'b1;
        mem_rsp <= '{
            write: 1'b1,
            tag: write_rsps[0].req.tag,
            data: '0,
            last: 1'b1,
            error: write_rsps[0].error
        };
        void'(write_rsps.pop_front());
      end else begin
        if (read_pick < 0 && reads.size() != 0) begin
          int candidate;
          candidate = $urandom_range(reads.size() - 1);
          if (reads[candidate].due <= cycle && reads[candidate].need <= writes_applied) begin
            read_pick = candidate;
            read_beat = 0;
          end
        end
        if (read_pick >= 0) begin
          aln_mem_req_t req;
          int unsigned beats;
          longint unsigned beat_addr;
          logic [DataWidth-1:0] data;
          logic error;
          req = reads[read_pick].req;
          beats = (req.addr % DataBytes + req.bytes + DataBytes - 1) / DataBytes;
          beat_addr = (req.addr / DataBytes + read_beat) * DataBytes;
          error = 1'b0;
          for (int w = 0; w < DataBytes / 8; w++) begin
            data[w*64+:64] = read_word(beat_addr + w * 8);
            if (((beat_addr + w * 8) >> 3) == error_word) begin
              error = 1'b1;
            end
          end
          mem_rsp_valid <= 1'b1;
          mem_rsp <= '{
              write: 1'b0,
              tag: req.tag,
              data: data,
              last: (read_beat == beats - 1),
              error: error
          };
          read_beat++;
          if (read_beat == beats) begin
            reads.delete(read_pick);
            read_pick = -1;
          end
        end
      end
    end
  end

  // Reads of the hash region in flight, the most seen since the last clear
  int unsigned probes_out = 0;
  int unsigned probes_most = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      longint unsigned hash_lo, hash_hi;
      int unsigned issued, returned;
      hash_lo = hash_base_of(cfg.scratch_base[35:0], cfg.scratch_bytes);
      hash_hi = hash_lo + 8 * (64'd1 << hash_bits_of(cfg.scratch_bytes));
      issued = (mem_req_valid && mem_req_ready && !mem_req.write && mem_req.addr >= hash_lo
                && mem_req.addr < hash_hi) ? 1 : 0;
      returned = (mem_rsp_valid && !mem_rsp.write && mem_rsp.tag >= 8'h80) ? 1 : 0;
      probes_out = probes_out + issued - returned;
      if (probes_out > probes_most) probes_most = probes_out;
    end
  end

  // Cycles in which a spilled key waited for an entry holding the same key, read from inside the
  // design because the wait is not visible at its ports
  int unsigned key_waits = 0;

  always @(posedge clk_i) begin
    if (rst_ni && dut.u_walk.u_visit.u_hash.b_valid_q && dut.u_walk.u_visit.u_hash.b_fresh_q
        && dut.u_walk.u_visit.u_hash.b_match_q) begin
      key_waits++;
    end
  end

  // Maintenance model
  int unsigned maint_count = 0;
  int unsigned maint_lines = 0;
  int maint_timer = -1;

  always @(posedge clk_i) begin
    maint_done  <= 1'b0;
    maint_ready <= ($urandom_range(1) != 0);
    if (rst_ni && maint_valid && maint_ready) begin
      if (maint_timer >= 0) begin
        `TB_ERROR(("second maintenance request in flight"));
      end
      maint_count++;
      maint_lines += (maint.addr + maint.bytes - 1) / 64 - maint.addr / 64 + 1;
      maint_timer = $urandom_range(8, 1);
    end else if (maint_timer > 0) begin
      maint_timer--;
    end else if (maint_timer == 0) begin
      maint_done <= 1'b1;
      maint_timer = -1;
    end
  end

  // Engine slot and payload mover models. The home answers GRAPH_RECV with a buffer grant, and
  // once the length notice comes it grants the copy in chunks of at most 512 bytes. Each chunk
  // job that comes back is copied from scratch into the destination memory.
  int unsigned buffer_bytes = 4096;
  bit pool_empty = 0;
  bit dst_write_error = 0;
  int grant_timer = -1;
  int result_timer = -1;
  int move_timer = -1;
  aln_cmd_t recv_cmd;
  aln_graph_job_t notice;
  aln_status_e recv_status;
  int unsigned aborts = 0;
  int unsigned copy_bytes = 0;
  int unsigned granted_bytes = 0;
  int unsigned landed_bytes = 0;
  int unsigned chunk_jobs = 0;
  int unsigned chunk_waits = 0;
  aln_grant_t chunk_queue[$];
  // Grants left over from a copy before a reset: a chunk grant of the same transfer number ahead
  // of the buffer grant, then a chunk grant of another number and a second buffer grant right
  // after the length notice
  bit leftovers = 0;
  int unsigned leftovers_sent = 0;
  // Buffer grants of the next engine slot, one a cycle from the copy's GRAPH_RECV on
  bit flood = 0;
  int flood_slot = -1;
  int unsigned flood_sent = 0;

  function automatic aln_grant_t chunk_grant(int unsigned offset, int unsigned bytes);
    aln_grant_t g;
    g.dst = '{tile: Tile, core: 4'(EngineSlot)};
    g.slot = recv_cmd.slot;
    g.src_addr = cfg.scratch_base + aln_gaddr_t'(offset);
    g.dst_addr = DstBuffer + aln_gaddr_t'(offset);
    g.bytes = ChunkLenWidth'(bytes);
    g.total = XferLenWidth'(copy_bytes);
    g.last = (offset + bytes == copy_bytes);
    g.xfer_id = 9'(GrantXfer);
    return g;
  endfunction

  always @(posedge clk_i) begin
    eng_result_valid <= 1'b0;
    move_done_valid <= 1'b0;
    eng_cmd_ready <= ($urandom_range(1) != 0);
    move_ready <= ($urandom_range(1) != 0);
    if (grant_valid && grant_ready) begin
      grant_valid <= 1'b0;
    end
    if (grant_valid && !grant_ready) begin
      chunk_waits++;
    end
    if (rst_ni) begin
      if (eng_cmd_valid && eng_cmd_ready) begin
        recv_cmd = eng_cmd;
        if (eng_cmd.opcode != OP_GRAPH_RECV || eng_cmd.handle != DstPool || eng_cmd.src !=
            '{tile: Tile, core: 4'(EngineSlot)}
            || eng_cmd.domain != Domain) begin
          `TB_ERROR(("bad GRAPH_RECV command"));
        end
        if (leftovers) begin
          automatic aln_grant_t g = chunk_grant(0, 512);
          g.src_addr = cfg.scratch_base + 64'h100;
          chunk_queue.push_back(g);
          leftovers_sent++;
        end
        if (flood) flood_slot = (int'(eng_cmd.slot) + 1) % EngineCmds;
        if (pool_empty) begin
          recv_status  = ST_EMPTY;
          result_timer = $urandom_range(40, 2);
        end else begin
          grant_timer = $urandom_range(60, 2);
        end
      end
      if (grant_timer > 0) begin
        grant_timer--;
      end else if (grant_timer == 0) begin
        chunk_queue.push_back('{
            dst: '{tile: Tile, core: 4'(EngineSlot)},
            slot: recv_cmd.slot,
            src_addr: '0,
            dst_addr: DstBuffer,
            bytes: '0,
            total: buffer_bytes,
            last: 1'b0,
            xfer_id: 9'(GrantXfer)
        });
        grant_timer = -1;
      end
      // Chunks are granted a few at a time, as a share of the budget would allow
      if (copy_bytes != 0 && granted_bytes < copy_bytes && chunk_queue.size() < 3
          && granted_bytes < landed_bytes + 2048 && $urandom_range(3) == 0) begin
        automatic int unsigned left = copy_bytes - granted_bytes;
        automatic int unsigned bytes = (left > 512) ? 512 : left;
        if (left > 512 && $urandom_range(3) == 0) bytes = 256 + 8 * $urandom_range(31);
        chunk_queue.push_back(chunk_grant(granted_bytes, bytes));
        granted_bytes += bytes;
      end
      if (flood && flood_slot >= 0 && chunk_queue.size() == 0) begin
        automatic aln_grant_t g = chunk_grant(0, 0);
        g.slot = SlotWidth'(flood_slot);
        g.src_addr = '0;
        g.dst_addr = DstBuffer;
        g.total = XferLenWidth'(buffer_bytes);
        g.last = 1'b0;
        chunk_queue.push_back(g);
        flood_sent++;
      end
      if ((!grant_valid || grant_ready) && chunk_queue.size() != 0) begin
        grant_valid <= 1'b1;
        grant <= chunk_queue.pop_front();
      end
      if (move_valid && move_ready) begin
        if (move.domain != Domain || move.grant.xfer_id != 9'(GrantXfer)) begin
          `TB_ERROR(("graph job of domain %0d, transfer %0d", move.domain, move.grant.xfer_id));
        end
        if (move.grant.bytes == '0) begin
          // Length notice or the failed last packet
          notice = move;
          if (move.grant.dst_addr != DstBuffer || move.grant.slot != recv_cmd.slot
              || move.grant.last != (move.grant.total == '0)) begin
            `TB_ERROR(("bad graph notice"));
          end
          if (move.grant.total > buffer_bytes) begin
            `TB_ERROR(("copy longer than the buffer"));
          end
          move_timer = $urandom_range(30, 2);
          if (leftovers && !move.grant.last) begin
            automatic aln_grant_t g = chunk_grant(512, 256);
            g.xfer_id = 9'(GrantXfer) ^ 9'h1;
            chunk_queue.push_back(g);
            g = chunk_grant(0, 0);
            g.src_addr = '0;
            g.dst_addr = DstBuffer;
            g.total = XferLenWidth'(buffer_bytes);
            g.last = 1'b0;
            chunk_queue.push_back(g);
            leftovers_sent += 2;
          end
        end else begin
          automatic int unsigned offset = int'(move.grant.dst_addr - DstBuffer);
          if (offset != landed_bytes || move.grant.src_addr != cfg.scratch_base
              + aln_gaddr_t'(offset)) begin
            `TB_ERROR(("chunk job at offset %0d, %0d bytes have landed", offset, landed_bytes));
          end
          for (int unsigned b = 0; b < move.grant.bytes; b += 8) begin
            dst_mem[(DstBuffer+offset+b)>>3] = read_word(cfg.scratch_base[35:0] + offset + b);
          end
          landed_bytes = offset + move.grant.bytes;
          chunk_jobs++;
          if (move.grant.last) begin
            recv_status  = dst_write_error ? ST_MEM_ERROR : ST_OK;
            result_timer = $urandom_range(20, 1);
          end
        end
      end
      if (move_timer > 0) begin
        move_timer--;
      end else if (move_timer == 0) begin
        move_done_valid <= 1'b1;
        move_done <= '{entry: aln_ot_idx_t'(GrantXfer), error: notice.grant.last, bytes: '0};
        move_timer = -1;
        if (notice.grant.last) begin
          aborts++;
          copy_bytes = 0;
          recv_status = ST_MEM_ERROR;
          result_timer = $urandom_range(20, 1);
        end else begin
          copy_bytes = int'(notice.grant.total);
          granted_bytes = 0;
          landed_bytes = 0;
        end
      end
      if (result_timer > 0) begin
        result_timer--;
      end else if (result_timer == 0) begin
        eng_result_valid <= 1'b1;
        eng_result <= '{
            pushed: 1'b0,
            dst: '{tile: Tile, core: 4'(EngineSlot)},
            slot: recv_cmd.slot,
            opcode: OP_GRAPH_RECV,
            status: recv_status,
            result0: 64'(DstBuffer),
            result1: 64'(copy_bytes)
        };
        result_timer = -1;
        copy_bytes = 0;
      end
    end
  end

  // Type table: size and pointer words of each type
  int unsigned type_size[int unsigned];
  int unsigned type_ptrs[int unsigned] [$];

  task automatic add_type(int unsigned index, int unsigned size, int unsigned ptrs[$]);
    logic [PtrMapBits-1:0] map;
    longint unsigned entry;
    entry = TableBase + index * TypeEntryBytes;
    type_size[index] = size;
    type_ptrs[index] = ptrs;
    map = '0;
    foreach (ptrs[i]) map[ptrs[i]] = 1'b1;
    mem[entry>>3] = 64'(size);
    for (int w = 0; w < 8; w++) begin
      mem[(entry+64)/8+w] = map[w*64+:64];
    end
  endtask

  // Objects: address, type, pointer targets by list index
  longint unsigned obj_addr  [$];

  function automatic bit is_object_start(aln_mem_req_t req);
    if (req.write || req.bytes != 8) return 1'b0;
    foreach (obj_addr[i]) if (obj_addr[i] == 64'(req.addr)) return 1'b1;
    return 1'b0;
  endfunction

  longint unsigned next_free;

  function automatic aln_gaddr_t global_addr(longint unsigned local_addr);
    return {5'b0, Tile, 36'(local_addr)};
  endfunction

  function automatic int new_object(int unsigned type_index);
    longint unsigned addr;
    addr = next_free;
    next_free += type_size[type_index] + 8 * $urandom_range(5);
    mem[addr>>3] = 64'(type_index);
    for (int w = 1; w < type_size[type_index] / 8; w++) begin
      mem[(addr>>3)+w] = {$urandom, $urandom};
    end
    foreach (type_ptrs[type_index][i]) mem[(addr>>3)+type_ptrs[type_index][i]] = 64'h0;
    obj_addr.push_back(addr);
    return obj_addr.size() - 1;
  endfunction

  task automatic link(int from, int unsigned slot, int to);
    int unsigned type_index;
    type_index = 32'(read_word(obj_addr[from]));
    mem[(obj_addr[from]>>3)+type_ptrs[type_index][slot]] = 64'(global_addr(obj_addr[to]));
  endtask

  initial begin
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    mem_req_ready = 1'b0;
    mem_wdata_ready = 1'b0;
    maint_ready = 1'b0;
    maint_done = 1'b0;
    grant_valid = 1'b0;
    grant = '0;
    eng_result_valid = 1'b0;
    eng_result = '0;
    eng_cmd_ready = 1'b0;
    move_ready = 1'b0;
    move_done_valid = 1'b0;
    move_done = '0;
  end

  // Operation driver
  int unsigned next_entry = 0;
  int unsigned releases = 0;
  aln_done_t completions[$];

  always @(posedge clk_i) begin
    if (rst_ni && done_valid) begin
      if (done.release_token && !done.complete) begin
        releases++;
      end else if (done.complete) begin
        completions.push_back(done);
      end else begin
        `TB_ERROR(("done with neither release nor completion"));
      end
    end
  end

  longint launch_cycle = 0;

  task automatic launch(aln_opcode_e opcode, longint unsigned root, logic flush);
    launch_cycle = cycle;
    exec <= '0;
    exec.op.entry <= aln_ot_idx_t'(next_entry);
    exec.op.phase <= PHASE_FIRST;
    exec.op.cmd.opcode <= opcode;
    exec.op.cmd.handle <= global_addr(root);
    exec.op.cmd.operand0 <= 64'(DstPool);
    exec.op.cmd.operand1 <= 64'(global_addr(TableBase));
    exec.op.cmd.operand2 <= 64'(flush);
    exec.op.cmd.domain <= Domain;
    exec.op.cmd.src <= '{tile: Tile, core: 4'd2};
    exec_valid <= 1'b1;
    next_entry++;
    @(posedge clk_i);
    while (!exec_ready) @(posedge clk_i);

    // Drop valid at the falling edge with a blocking write. Verilator lets this nonblocking write
    // win over the next launch's in the same time step, so back-to-back launches were lost.
    @(negedge clk_i);
    exec_valid = 1'b0;
  endtask

  task automatic wait_done(output aln_done_t result);
    while (completions.size() == 0) @(posedge clk_i);
    result = completions.pop_front();
  endtask

  // Walk source and copy side by side
  task automatic check_copy(longint unsigned root, aln_done_t result);
    longint unsigned src_of_dst[longint unsigned];
    longint unsigned dst_of_src[longint unsigned];
    longint unsigned work[$];
    longint unsigned buffer_end;
    int unsigned total;
    buffer_end = DstBuffer + result.result1;
    total = 0;
    if (result.result0 != 64'(DstBuffer)) begin
      `TB_ERROR(("copy result names %h, not the buffer", result.result0));
    end
    dst_of_src[root] = DstBuffer;
    src_of_dst[DstBuffer] = root;
    work.push_back(root);
    while (work.size() != 0) begin
      longint unsigned src, dst;
      int unsigned type_index;
      src = work.pop_front();
      dst = dst_of_src[src];
      type_index = 32'(read_word(src));
      total += type_size[type_index];
      if (read_dst(dst) != read_word(src)) begin
        `TB_ERROR(("type word differs at copy %h", dst));
      end
      if (dst + type_size[type_index] > buffer_end) begin
        `TB_ERROR(("copy object %h runs past the used bytes", dst));
      end
      for (int unsigned w = 1; w < type_size[type_index] / 8; w++) begin
        logic [63:0] s, d;
        bit is_ptr;
        s = read_word(src + 8 * w);
        d = read_dst(dst + 8 * w);
        is_ptr = 0;
        foreach (type_ptrs[type_index][i]) if (type_ptrs[type_index][i] == w) is_ptr = 1;
        if (!is_ptr || s == 0) begin
          if (s != d) begin
            `TB_ERROR(("word %0d of copy %h differs", w, dst));
          end
        end else begin
          longint unsigned child;
          child = s[35:0];
          if (d < DstBuffer || d >= buffer_end) begin
            `TB_ERROR(("pointer %h of copy %h leaves the buffer", d, dst));
          end else if (dst_of_src.exists(child)) begin
            if (dst_of_src[child] != d) begin
              `TB_ERROR(("shared object %h copied twice", child));
            end
          end else if (src_of_dst.exists(d)) begin
            `TB_ERROR(("two objects share copy %h", d));
          end else begin
            dst_of_src[child] = d;
            src_of_dst[d] = child;
            work.push_back(child);
          end
        end
      end
    end
    if (total != result.result1) begin
      `TB_ERROR(("used bytes %0d, graph holds %0d", result.result1, total));
    end
  endtask

  // No word of the copy that was a pointer in the source names the source tile
  task automatic check_no_source(aln_done_t result);
    for (longint unsigned b = 0; b < result.result1; b += 8) begin
      logic [63:0] d;
      d = read_dst(DstBuffer + b);
      if (d[63:36] == {16'h0, 5'b0, Tile} && d[35:0] >= HeapBase && d[35:0] < CollideLimit) begin
        `TB_ERROR(("copy word at %h points into the source at %h", DstBuffer + b, d));
      end
    end
  endtask

  // Last error log record, and the bad packet records of dropped grants
  aln_err_t last_err;
  int unsigned err_records = 0;
  int unsigned bad_records = 0;

  always @(posedge clk_i) begin
    if (rst_ni && err_valid) begin
      last_err = err;
      err_records++;
      if (err.code == ERR_BAD_PACKET) begin
        bad_records++;
        if (err.src != '{tile: Tile, core: 4'(EngineSlot)} || err.opcode != OP_GRAPH_RECV
            || err.addr != '0) begin
          `TB_ERROR(("bad packet record t%0d.c%0d opcode %h address %h", err.src.tile,
                     err.src.core, err.opcode, err.addr));
        end
      end
    end
  end

  task automatic expect_log(aln_err_code_e code, aln_gaddr_t addr, string name);
    repeat (3) @(posedge clk_i);
    if (last_err.code != code || last_err.addr != addr) begin
      `TB_ERROR(("%s: logged %s at %h, expected %s at %h", name, last_err.code.name(),
                 last_err.addr, code.name(), addr));
    end
  endtask

  task automatic expect_status(aln_done_t result, aln_status_e status, string name);
    if (result.status != status) begin
      `TB_ERROR(("%s: status %s, expected %s", name, result.status.name(), status.name()));
    end else begin
      $display("%s: %s in %0d cycles", name, status.name(), cycle - launch_cycle);
    end
  endtask

  // Graphs
  int tree_root, cycle_root, shared_root, remote_root, big_root;
  int unsigned shared_objects;

  task automatic build_graphs();
    int a, b, c, d, e;
    int unsigned none[$];
    add_type(1, 24, '{1, 2});
    add_type(2, 40, '{1, 3});
    add_type(3, 16, '{1});
    add_type(4, 264, '{1, 17, 30, 32});
    add_type(5, 32, none);
    add_type(6, 128, '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15});
    add_type(7, 40, '{1, 2, 3, 4});
    next_free = HeapBase + 8;

    // Tree
    tree_root = new_object(1);
    a = new_object(2);
    b = new_object(4);
    c = new_object(5);
    d = new_object(3);
    link(tree_root, 0, a);
    link(tree_root, 1, b);
    link(a, 0, c);
    link(b, 2, d);

    // Cycle with a self pointer
    cycle_root = new_object(3);
    a = new_object(1);
    b = new_object(3);
    link(cycle_root, 0, a);
    link(a, 0, b);
    link(a, 1, a);
    link(b, 0, cycle_root);

    // Shared children
    shared_root = new_object(2);
    a = new_object(1);
    b = new_object(4);
    c = new_object(2);
    e = new_object(5);
    link(shared_root, 0, a);
    link(shared_root, 1, b);
    link(a, 0, c);
    link(a, 1, c);
    link(b, 0, c);
    link(b, 3, shared_root);
    link(c, 0, e);
    link(c, 1, e);
    shared_objects = 5;

    // Pointer to another tile
    remote_root = new_object(3);
    mem[(obj_addr[remote_root]>>3)+1] = 64'({5'b0, OtherTile, 36'h100});

    // A chain longer than the object list
    big_root = new_object(3);
    a = big_root;
    for (int i = 0; i < VisitedEntries / 4 + 8; i++) begin
      b = new_object(3);
      link(a, 0, b);
      a = b;
    end
  endtask

  // Scratch layout of the specification: output area, worklist and hash region
  function automatic longint unsigned quarter_of(int unsigned scratch_bytes);
    return (scratch_bytes >> 12) << 10;
  endfunction

  function automatic int unsigned hash_bits_of(int unsigned scratch_bytes);
    int unsigned bits;
    bits = 7;
    for (int b = 13; b < 32; b++) if ((scratch_bytes >> b) != 0) bits = b - 5;
    return (bits > 20) ? 20 : bits;
  endfunction

  function automatic longint unsigned hash_base_of(longint unsigned base, int unsigned bytes);
    return base + 3 * quarter_of(bytes);
  endfunction

  function automatic longint unsigned list_base_of(longint unsigned base, int unsigned bytes);
    return base + 2 * quarter_of(bytes);
  endfunction

  // Home slot of the specification's hash
  function automatic int unsigned home_slot(longint unsigned addr, int unsigned bits);
    longint unsigned key;
    key = (addr >> 3) & 64'h1_ffff_ffff;
    return int'(((key & 64'hf_ffff) ^ (key >> 20)) & ((64'd1 << bits) - 1));
  endfunction

  // Set of the on-chip table, used only to choose stimulus that fills one set
  localparam int unsigned SetWidth = $clog2(VisitedEntries / 4);

  function automatic int unsigned set_of(longint unsigned addr);
    longint unsigned key;
    int unsigned value;
    key   = (addr >> 3) & 64'h1_ffff_ffff;
    value = 0;
    for (int p = 0; p < 33; p += SetWidth) value ^= int'((key >> p) & ((64'd1 << SetWidth) - 1));
    return value;
  endfunction

  function automatic int new_object_at(int unsigned type_index, longint unsigned addr);
    mem[addr>>3] = 64'(type_index);
    for (int w = 1; w < type_size[type_index] / 8; w++) begin
      mem[(addr>>3)+w] = {$urandom, $urandom};
    end
    foreach (type_ptrs[type_index][i]) mem[(addr>>3)+type_ptrs[type_index][i]] = 64'h0;
    obj_addr.push_back(addr);
    return obj_addr.size() - 1;
  endfunction

  // Keys of one on-chip set: cold ones anywhere in the hash, hot ones in its top eight slots
  localparam longint unsigned CollideBase = 36'h0040_0000;
  localparam longint unsigned CollideLimit = 36'h007f_0000;
  localparam int unsigned CollideSet = 5;
  longint unsigned hot_keys[$];
  longint unsigned cold_keys[$];

  task automatic find_keys(int unsigned bits, int unsigned hot, int unsigned cold);
    int unsigned mask;
    mask = (1 << bits) - 1;
    hot_keys.delete();
    cold_keys.delete();
    for (longint unsigned a = CollideBase; a < CollideLimit; a += 16) begin
      if (set_of(a) == CollideSet) begin
        if (home_slot(a, bits) + 8 > mask) begin
          if (hot_keys.size() < hot) hot_keys.push_back(a);
        end else if (cold_keys.size() < cold) begin
          cold_keys.push_back(a);
        end
      end
      if (hot_keys.size() == hot && cold_keys.size() == cold) break;
    end
    if (hot_keys.size() != hot || cold_keys.size() != cold) begin
      $fatal(1, "found %0d hot and %0d cold keys", hot_keys.size(), cold_keys.size());
    end
  endtask

  // Root of 15 pointers over one set: four keys that fill it, then spilled keys, one of them
  // twice in a row, children chained and shared, the last one back to the root
  int collide_root;
  int unsigned collide_spilled;

  task automatic build_collide(int unsigned bits);
    int hot_index[$];
    int cold_index[$];
    int order[15];
    int unsigned none[$];
    find_keys(bits, 9, 4);
    while (set_of(next_free) == CollideSet) next_free += 8;
    collide_root = new_object(6);
    foreach (cold_keys[i]) cold_index.push_back(new_object_at(3, cold_keys[i]));
    foreach (hot_keys[i]) hot_index.push_back(new_object_at(3, hot_keys[i]));
    order = '{
        cold_index[0],
        cold_index[1],
        cold_index[2],
        cold_index[3],
        hot_index[0],
        hot_index[0],
        hot_index[1],
        hot_index[2],
        hot_index[3],
        hot_index[4],
        hot_index[5],
        hot_index[6],
        hot_index[7],
        hot_index[8],
        hot_index[0]
    };
    for (int i = 0; i < 15; i++) link(collide_root, i, order[i]);
    for (int i = 0; i < 4; i++) link(cold_index[i], 0, hot_index[i]);
    for (int i = 0; i < 8; i++) link(hot_index[i], 0, hot_index[i+1]);
    link(hot_index[8], 0, collide_root);
    collide_spilled = 9;
  endtask

  // Two levels of 15 pointers to more keys of one set than a small hash holds
  int fan_root;

  task automatic build_fan(int unsigned bits, int unsigned keys);
    int middle[15];
    find_keys(bits, 0, keys);
    fan_root = new_object(6);
    for (int i = 0; i < 15; i++) begin
      middle[i] = new_object(6);
      link(fan_root, i, middle[i]);
    end
    for (int k = 0; k < keys && k < 225; k++) begin
      int leaf;
      leaf = new_object_at(3, cold_keys[k]);
      link(middle[k/15], k % 15, leaf);
    end
  endtask

  // Tree of three children a node in breadth-first numbering, each node with one more pointer to
  // a random node or 0, which makes shared children and cycles
  localparam longint unsigned ManyBase = 36'h0020_0000;
  localparam longint unsigned ChainBase = 36'h0018_0000;
  int tree_first;

  task automatic build_tree(int unsigned nodes);
    longint unsigned addr;
    addr = ManyBase;
    tree_first = obj_addr.size();
    for (int unsigned i = 0; i < nodes; i++) begin
      void'(new_object_at(7, addr));
      addr += type_size[7] + 8 * $urandom_range(2);
    end
    for (int unsigned i = 0; i < nodes; i++) begin
      for (int unsigned c = 0; c < 3; c++) begin
        if (3 * i + c + 1 < nodes) link(tree_first + i, c, tree_first + 3 * i + c + 1);
      end
      if ($urandom_range(3) != 0) link(tree_first + i, 3, tree_first + $urandom_range(nodes - 1));
    end
  endtask

  // Independent walk: objects and lines reachable from a root
  task automatic reach(longint unsigned root, output int unsigned objects,
                       output int unsigned lines, output int unsigned bytes);
    bit seen[longint unsigned];
    longint unsigned work[$];
    objects = 0;
    lines = 0;
    bytes = 0;
    seen[root] = 1;
    work.push_back(root);
    while (work.size() != 0) begin
      longint unsigned src;
      int unsigned type_index;
      src = work.pop_front();
      type_index = 32'(read_word(src));
      objects++;
      bytes += type_size[type_index];
      lines += (src + type_size[type_index] - 1) / 64 - src / 64 + 1;
      foreach (type_ptrs[type_index][i]) begin
        logic [63:0] p;
        p = read_word(src + 8 * type_ptrs[type_index][i]);
        if (p != 0 && !seen.exists(p[35:0])) begin
          seen[p[35:0]] = 1;
          work.push_back(p[35:0]);
        end
      end
    end
  endtask

  // Hash region after a traversal: every valid slot holds a key of the graph, reached from its
  // home slot over valid slots only
  task automatic check_hash(longint unsigned base, int unsigned bytes, int unsigned expect_valid,
                            string name);
    int unsigned bits, slots, valid_count;
    longint unsigned hash_base;
    bits = hash_bits_of(bytes);
    slots = 1 << bits;
    hash_base = hash_base_of(base, bytes);
    valid_count = 0;
    for (int unsigned p = 0; p < slots; p++) begin
      logic [63:0] slot;
      slot = read_word(hash_base + 8 * p);
      if (slot[63]) begin
        int unsigned home;
        valid_count++;
        home = home_slot(slot[35:0], bits);
        for (int unsigned q = home; q != p; q = (q + 1) % slots) begin
          if (!read_word(hash_base + 8 * q) [63]) begin
            `TB_ERROR(("%s: key %h at slot %0d, but slot %0d after its home %0d is empty", name,
                       slot[35:0], p, q, home));
          end
        end
        if (read_word(slot[35:0]) == 0) begin
          `TB_ERROR(("%s: slot %0d holds %h, not an object", name, p, slot[35:0]));
        end
      end
    end
    if (valid_count != expect_valid) begin
      `TB_ERROR(("%s: %0d keys in the hash, expected %0d", name, valid_count, expect_valid));
    end
  endtask

  function automatic aln_cfg_t make_cfg(int unsigned scratch_bytes,
                                       longint unsigned base = ScratchBase);
    aln_cfg_t value;
    value = '0;
    value.window[Domain][0] = '{
        base: global_addr(36'h0),
        limit: global_addr(36'h0ff_ffff),
        rights: '{copy: 1'b1, default: 1'b0}
    };
    value.window[Domain][1] = '{
        base: global_addr(ScratchBase),
        limit: global_addr(ScratchBase + 36'hffff),
        rights: '{write: 1'b1, default: 1'b0}
    };
    value.scratch_base = global_addr(base);
    value.scratch_bytes = scratch_bytes;
    return value;
  endfunction

  task automatic clear_dst();
    dst_mem.delete();
  endtask

  // Failures that arrive while the walk waits for a type word. The probe only counts the timing
  // that a copy met, and the checks stay on the ports.
  localparam int unsigned TypeWaitBound = 5000;
  localparam int unsigned TypeWaitTrials = 420;
  localparam logic [4:0] WalkTypeWait = 5'd9;
  int unsigned type_wait_hits = 0, type_wait_late = 0;
  bit type_wait_armed = 1'b0;

  always @(posedge clk_i) begin
    if (type_wait_armed && dut.u_walk.head_type_valid) type_wait_late++;
    type_wait_armed = 1'b0;
    if (rst_ni && dut.u_walk.u_control.state_q == WalkTypeWait && dut.u_walk.u_control.failure
        && !dut.u_walk.u_control.error_q && !dut.u_walk.head_type_valid) begin
      type_wait_hits++;
      type_wait_armed = 1'b1;
    end
  end

  // Sequence
  string test_case;
  aln_done_t result;

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "all";
    void'($value$plusargs("mem_min=%d", mem_min));
    void'($value$plusargs("mem_max=%d", mem_max));
    void'($value$plusargs("write_stall=%d", write_stall));
    exec_valid = 1'b0;
    exec = '0;
    cfg = make_cfg(32'h1_0000);
    rst_ni = 1'b0;
    build_graphs();
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);

    if (test_case == "all") begin
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[tree_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "tree copy");
      check_copy(obj_addr[tree_root], result);

      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[cycle_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "cycle copy");
      check_copy(obj_addr[cycle_root], result);

      clear_dst();
      maint_count = 0;
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b1);
      wait_done(result);
      expect_status(result, ST_OK, "shared copy with writeback");
      check_copy(obj_addr[shared_root], result);
      if (maint_count != 2 * shared_objects) begin
        `TB_ERROR(
            ("writeback first issued %0d requests, expected %0d", maint_count, 2 * shared_objects));
      end

      maint_count = 0;
      maint_lines = 0;
      launch(OP_GRAPH_WRITEBACK, obj_addr[shared_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "shared writeback");
      if (maint_count != shared_objects || result.result0 != 64'(maint_lines)) begin
        `TB_ERROR(
            ("writeback: %0d requests, %0d lines reported, %0d issued", maint_count,
               result.result0, maint_lines));
      end

      launch(OP_GRAPH_INVALIDATE, obj_addr[cycle_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "cycle invalidate");

      launch(OP_GRAPH_COPY, obj_addr[remote_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_ADDR, "remote pointer");

      buffer_bytes = 64;
      launch(OP_GRAPH_COPY, obj_addr[tree_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_SIZE, "small buffer");
      buffer_bytes = 4096;

      pool_empty   = 1;
      launch(OP_GRAPH_COPY, obj_addr[tree_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_EMPTY, "empty pool");
      pool_empty = 0;

      error_word = (obj_addr[cycle_root+2] >> 3) + 1;
      launch(OP_GRAPH_COPY, obj_addr[cycle_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_MEM_ERROR, "read error");
      error_word = '1;

      cfg = make_cfg(32'd40);
      launch(OP_GRAPH_COPY, obj_addr[tree_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_SPACE, "small scratch");
      cfg = make_cfg(32'h1_0000);

      // Four at once fill the queue
      for (int i = 0; i < 4; i++) begin
        launch(i[0] ? OP_GRAPH_WRITEBACK : OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      end
      if (room) begin
        `TB_ERROR(("queue of four still shows room"));
      end
      for (int i = 0; i < 4; i++) begin
        wait_done(result);
        expect_status(result, ST_OK, "queued operation");
      end
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      wait_done(result);
      check_copy(obj_addr[shared_root], result);
      if (aborts != 4) begin
        `TB_ERROR(("%0d aborted transfers, expected 4", aborts));
      end
    end else if (test_case == "space") begin
      // A scratch base off a 256-byte boundary leaves no room to spill the object list
      cfg = make_cfg(32'h10_0000, ScratchBase + 8);
      launch(OP_GRAPH_COPY, obj_addr[big_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_SPACE, "long chain, unaligned scratch");
      cfg = make_cfg(32'h10_0000);

      // A type table outside the domain's windows
      cfg.window[Domain][0].base = global_addr(HeapBase);
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_ADDR, "type table outside the windows");
      cfg = make_cfg(32'h10_0000);
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "copy after overflow");
      check_copy(obj_addr[shared_root], result);
    end else if (test_case == "hash") begin
      int unsigned objects, lines, bytes;
      cfg = make_cfg(32'h1000);
      build_collide(hash_bits_of(32'h1000));
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[collide_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "spilled set copy");
      check_copy(obj_addr[collide_root], result);
      check_hash(ScratchBase, 32'h1000, collide_spilled, "spilled set copy");
      $display("most probes in flight: %0d", probes_most);
      if (key_waits == 0) begin
        `TB_ERROR(("the second lookup of a spilled key never waited for the first"));
      end
      if (mem_min >= 50 && probes_most < 2) begin
        `TB_ERROR(("with slow memory at most %0d probe was in flight", probes_most));
      end

      maint_count = 0;
      maint_lines = 0;
      reach(obj_addr[collide_root], objects, lines, bytes);
      launch(OP_GRAPH_WRITEBACK, obj_addr[collide_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "spilled set writeback");
      if (maint_count != objects || maint_lines != lines || result.result0 != 64'(lines)) begin
        `TB_ERROR(("spilled set writeback: %0d requests, %0d lines, result %0d, graph %0d and %0d",
                   maint_count, maint_lines, result.result0, objects, lines));
      end

      // Same copy again, so the clear of the previous table is exercised
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[collide_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "spilled set copy again");
      check_copy(obj_addr[collide_root], result);
    end else if (test_case == "hash_full") begin
      // 4 KB of scratch holds a 128-slot hash, and the fan spills 146 keys of one set
      cfg = make_cfg(32'h1000);
      build_fan(hash_bits_of(32'h1000), 150);
      launch(OP_GRAPH_COPY, obj_addr[fan_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_SPACE, "full hash");
      check_hash(ScratchBase, 32'h1000, 1 << hash_bits_of(32'h1000), "full hash");

      cfg = make_cfg(32'h1_0000, ScratchBase + 64);
      build_collide(hash_bits_of(32'h1000));
      launch(OP_GRAPH_COPY, obj_addr[collide_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_SPACE, "spilled set, unaligned scratch");

      cfg = make_cfg(32'hfff);
      launch(OP_GRAPH_COPY, obj_addr[collide_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_SPACE, "spilled set, scratch under 4 KB");

      cfg = make_cfg(32'h1_0000);
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "copy after a full hash");
      check_copy(obj_addr[shared_root], result);
    end else if (test_case == "list" || test_case == "many_maint" || test_case == "many") begin
      int unsigned objects, lines, bytes, nodes;
      nodes = (test_case == "list") ? 3 * VisitedEntries / 4 : VisitedEntries + 600;
      cfg = make_cfg(32'h10_0000);
      build_tree(nodes);
      reach(obj_addr[tree_first], objects, lines, bytes);
      $display("tree of %0d nodes, %0d reachable, %0d bytes", nodes, objects, bytes);
      if (test_case != "many") begin
        maint_count = 0;
        maint_lines = 0;
        launch(OP_GRAPH_WRITEBACK, obj_addr[tree_first], 1'b0);
        wait_done(result);
        expect_status(result, ST_OK, "tree writeback");
        if (maint_count != objects || maint_lines != lines || result.result0 != 64'(lines)) begin
          `TB_ERROR(("tree writeback: %0d requests, %0d lines, result %0d, graph %0d and %0d",
                     maint_count, maint_lines, result.result0, objects, lines));
        end
      end
      if (test_case == "list") begin
        // A chain that fits the buffer, spilled and refilled in the Small build
        longint unsigned addr;
        int chain_first;
        addr = ChainBase;
        chain_first = obj_addr.size();
        for (int i = 0; i < 511; i++) begin
          void'(new_object_at(3, addr));
          if (i != 0) link(chain_first + i - 1, 0, chain_first + i);
          addr += 16 + 8 * $urandom_range(4);
        end
        buffer_bytes = 8184;
        clear_dst();
        launch(OP_GRAPH_COPY, obj_addr[chain_first], 1'b0);
        wait_done(result);
        expect_status(result, ST_OK, "chain copy");
        check_copy(obj_addr[chain_first], result);
      end
      if (test_case == "many") begin
        buffer_bytes = XferMaxBytes;
        clear_dst();
        launch(OP_GRAPH_COPY, obj_addr[tree_first], 1'b0);
        wait_done(result);
        expect_status(result, ST_OK, "tree copy");
        check_copy(obj_addr[tree_first], result);
        check_no_source(result);
        $display("tree copy of %0d bytes moved in %0d chunk jobs, %0d cycles of chunk backpressure",
                 result.result1, chunk_jobs, chunk_waits);
        if (chunk_jobs < result.result1 / 512) begin
          `TB_ERROR(("%0d chunk jobs for %0d bytes", chunk_jobs, result.result1));
        end
      end
    end else if (test_case == "errors") begin
      longint unsigned list_base;
      int unsigned spill_at;
      int unsigned bits;

      // SLVERR on the first probe of a spilled key
      cfg = make_cfg(32'h1000);
      bits = hash_bits_of(32'h1000);
      build_collide(bits);
      error_word = (hash_base_of(ScratchBase, 32'h1000) >> 3) + home_slot(hot_keys[0], bits);
      launch(OP_GRAPH_COPY, obj_addr[collide_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_MEM_ERROR, "probe read error");
      expect_log(ERR_MEM_READ, cfg.scratch_base, "probe read error");
      error_word = '1;

      // SLVERR on the clear of the hash, then on the insert of a spilled key
      error_write_word = (hash_base_of(ScratchBase, 32'h1000) >> 3) + 40;
      launch(OP_GRAPH_COPY, obj_addr[collide_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_MEM_ERROR, "hash clear write error");
      expect_log(ERR_MEM_WRITE, cfg.scratch_base, "hash clear write error");
      error_write_word = (hash_base_of(ScratchBase, 32'h1000) >> 3) + home_slot(hot_keys[0], bits);
      clear_insert_only = 1;
      launch(OP_GRAPH_COPY, obj_addr[collide_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_MEM_ERROR, "hash insert write error");
      clear_insert_only = 0;
      error_write_word = '1;

      // SLVERR on the first spill write of the object list
      cfg = make_cfg(32'h10_0000);
      list_base = list_base_of(ScratchBase, 32'h10_0000);
      error_write_word = list_base >> 3;
      launch(OP_GRAPH_COPY, obj_addr[big_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_MEM_ERROR, "spill write error");
      expect_log(ERR_MEM_WRITE, cfg.scratch_base, "spill write error");
      error_write_word = '1;

      // SLVERR on a refill read, at the first record past the ring
      build_tree(3 * VisitedEntries / 4);
      error_word = (list_base >> 3) + VisitedEntries / 4;
      launch(OP_GRAPH_COPY, obj_addr[tree_first], 1'b0);
      wait_done(result);
      expect_status(result, ST_MEM_ERROR, "refill read error");
      expect_log(ERR_MEM_READ, cfg.scratch_base, "refill read error");
      error_word = '1;

      // SLVERR on a write into the destination buffer: the home answers MEM_ERROR after the last
      // chunk, and the copy publishes nothing. The home logs the write, so the unit logs nothing.
      begin
        int unsigned jobs_before;
        int unsigned records_before;
        jobs_before = chunk_jobs;
        records_before = err_records;
        dst_write_error = 1;
        buffer_bytes = XferMaxBytes;
        launch(OP_GRAPH_COPY, obj_addr[tree_first], 1'b0);
        wait_done(result);
        expect_status(result, ST_MEM_ERROR, "destination write error");
        if (result.result0 != '0 || result.result1 != '0) begin
          `TB_ERROR(("the copy with a destination write error published %h, %0d bytes",
                     result.result0, result.result1));
        end
        if (chunk_jobs - jobs_before < 2) begin
          `TB_ERROR(("the copy with a destination write error sent %0d chunks",
                     chunk_jobs - jobs_before));
        end
        repeat (3) @(posedge clk_i);
        if (err_records != records_before) begin
          `TB_ERROR(("the copy with a destination write error logged %0d records, the last %s at %h",
                     err_records - records_before, last_err.code.name(), last_err.addr));
        end
        dst_write_error = 0;
        buffer_bytes = 4096;
      end

      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "copy after the errors");
      check_copy(obj_addr[shared_root], result);
      if (aborts != 5) begin
        `TB_ERROR(("%0d aborted transfers, expected 5", aborts));
      end
    end else if (test_case == "leftover") begin
      // Every copy meets grants left over from an earlier copy of its engine slot. Each is dropped
      // and logged, no stream job comes of it, and the copy lands whole.
      leftovers = 1;
      for (int trial = 0; trial < 3; trial++) begin
        clear_dst();
        launch(OP_GRAPH_COPY, obj_addr[(trial == 1) ? cycle_root : tree_root], 1'b0);
        wait_done(result);
        expect_status(result, ST_OK, $sformatf("copy %0d with leftover grants", trial));
        check_copy(obj_addr[(trial == 1) ? cycle_root : tree_root], result);
      end
      leftovers = 0;

      // Buffer grants of every engine slot while a writeback runs, which takes no grant. They
      // must all be presented before the writeback ends, or the case proves nothing.
      launch(OP_GRAPH_WRITEBACK, obj_addr[shared_root], 1'b0);
      repeat (4) @(posedge clk_i);
      for (int s = 0; s < EngineCmds; s++) begin
        automatic aln_grant_t g = chunk_grant(0, 0);
        g.slot = SlotWidth'(s);
        g.src_addr = '0;
        g.dst_addr = DstBuffer;
        g.total = XferLenWidth'(buffer_bytes);
        g.last = 1'b0;
        chunk_queue.push_back(g);
        leftovers_sent++;
      end
      while (chunk_queue.size() != 0 || grant_valid) @(posedge clk_i);
      if (completions.size() != 0) begin
        `TB_ERROR(("the writeback ended before the leftover buffer grants were presented"));
      end
      wait_done(result);
      expect_status(result, ST_OK, "writeback beside leftover buffer grants");

      repeat (10) @(posedge clk_i);
      $display("leftover: %0d grants dropped and logged, %0d sent", bad_records, leftovers_sent);
      if (bad_records != leftovers_sent || leftovers_sent != 9 + EngineCmds) begin
        `TB_ERROR(("%0d bad packet records for %0d leftover grants", bad_records,
                   leftovers_sent));
      end
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "copy after the leftover grants");
      check_copy(obj_addr[shared_root], result);
    end else if (test_case == "drop_at_finish") begin
      // Buffer grants of another engine slot arrive every cycle while copies fail on a read
      // error, so that one is dropped in the cycle that the copy reports its failure. Every
      // dropped grant is logged as well as the failure.
      for (int trial = 0; trial < 4; trial++) begin
        int unsigned records;
        records = bad_records;
        flood_sent = 0;
        error_word = (obj_addr[cycle_root+2] >> 3) + 1;
        flood = 1'b1;
        launch(OP_GRAPH_COPY, obj_addr[cycle_root], 1'b0);
        wait_done(result);
        flood = 1'b0;
        flood_slot = -1;
        expect_status(result, ST_MEM_ERROR,
                      $sformatf("read error %0d beside dropped grants", trial));
        error_word = '1;
        while (chunk_queue.size() != 0 || grant_valid) @(posedge clk_i);
        repeat (10) @(posedge clk_i);
        $display("copy %0d: %0d grants dropped and %0d logged", trial, flood_sent,
                 bad_records - records);
        if (flood_sent == 0 || bad_records - records != flood_sent) begin
          `TB_ERROR(("%0d bad packet records for %0d dropped grants", bad_records - records,
                     flood_sent));
        end
      end
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[tree_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "copy after the dropped grants");
      check_copy(obj_addr[tree_root], result);
    end else if (test_case == "type_wait") begin
      int unsigned bits;
      int unsigned first_hits;
      first_hits = type_wait_hits;

      // The first probe of a spilled key fails with SLVERR. Its response comes after the root's
      // body, while the walk fetches a later object. Writeback first keeps the object heads from
      // reading ahead, so every object waits for its type word, and the latency moves the error
      // around that wait.
      cfg = make_cfg(32'h1000);
      bits = hash_bits_of(32'h1000);
      build_collide(bits);
      error_word = (hash_base_of(ScratchBase, 32'h1000) >> 3) + home_slot(hot_keys[0], bits);
      pair_mode = 1'b1;
      for (int trial = 0; trial < TypeWaitTrials; trial++) begin
        longint start;
        mem_min = 1 + trial % 4;
        mem_max = mem_min + 4 * ((trial / 4) % 6);
        pair_gap = trial % 7;
        pair_done = 1'b0;
        launch(OP_GRAPH_COPY, obj_addr[collide_root], 1'b1);
        start = cycle;
        while (completions.size() == 0) begin
          @(posedge clk_i);
          if (cycle - start > TypeWaitBound) begin
            $fatal(1, "watchdog: copy %0d did not end within %0d cycles of its launch",
                   trial, TypeWaitBound);
          end
        end
        result = completions.pop_front();
        if (result.status != ST_MEM_ERROR) begin
          `TB_ERROR(("copy %0d: status %s, expected MEM_ERROR", trial, result.status.name()));
        end
        expect_log(ERR_MEM_READ, cfg.scratch_base, $sformatf("probe read error, copy %0d", trial));
      end
      error_word = '1;
      pair_mode = 1'b0;
      mem_min = 1;
      mem_max = 20;

      $display("type wait: %0d failures during the wait, %0d with the type word a cycle later",
               type_wait_hits - first_hits, type_wait_late);
      if (type_wait_late == 0) begin
        `TB_ERROR(("no failure met the walk a cycle before its type word"));
      end

      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "copy after the type wait failures");
      check_copy(obj_addr[shared_root], result);
    end else begin
      $fatal(1, "unknown case %s", test_case);
    end

    if (releases != next_entry) begin
      `TB_ERROR(("%0d token releases for %0d operations", releases, next_entry));
    end
    repeat (20) @(posedge clk_i);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $fatal(1, "watchdog expired");
  end

endmodule
