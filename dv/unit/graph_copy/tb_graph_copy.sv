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
  aln_move_t      move;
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
  int unsigned mem_min = 1;
  int unsigned mem_max = 20;

  function automatic logic [63:0] read_word(longint unsigned addr);
    return mem.exists(addr >> 3) ? mem[addr>>3] : 64'h0;
  endfunction

  function automatic logic [63:0] read_dst(longint unsigned addr);
    return dst_mem.exists(addr >> 3) ? dst_mem[addr>>3] : 64'h0;
  endfunction

  // Memory model
  typedef struct {
    aln_mem_req_t req;
    longint       due;
  } pending_t;

  pending_t reads[$];
  pending_t write_rsps[$];
  aln_mem_req_t write_q[$];
  longint cycle = 0;
  int unsigned read_beat = 0;
  int read_pick = -1;
  int unsigned writes_left = 0;
  longint unsigned write_addr;

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i) begin
    mem_req_ready   <= ($urandom_range(3) != 0);
    mem_wdata_ready <= ($urandom_range(3) != 0);
  end

  always @(posedge clk_i) begin
    if (rst_ni && mem_req_valid && mem_req_ready) begin
      if (mem_req.bytes == 0 || mem_req.bytes > 256
          || (mem_req.addr[11:0] + 13'(mem_req.bytes)) > 13'h1000) begin
        `TB_ERROR(("bad memory request addr %h bytes %0d", mem_req.addr, mem_req.bytes));
      end
      if (mem_req.write) begin
        write_q.push_back(mem_req);
      end else begin
        reads.push_back('{req: mem_req, due: cycle + $urandom_range(mem_max, mem_min)});
      end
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
        write_rsps.push_back('{req: write_q[0], due: cycle + $urandom_range(mem_max, mem_min)});
        void'(write_q.pop_front());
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
            error: 1'b0
        };
        void'(write_rsps.pop_front());
      end else begin
        if (read_pick < 0 && reads.size() != 0) begin
          int candidate;
          candidate = $urandom_range(reads.size() - 1);
          if (reads[candidate].due <= cycle) begin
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

  // Engine slot and payload mover models
  int unsigned buffer_bytes = 4096;
  bit pool_empty = 0;
  int grant_timer = -1;
  int result_timer = -1;
  int move_timer = -1;
  aln_cmd_t recv_cmd;
  aln_move_t pushed;
  aln_status_e recv_status;
  int unsigned aborts = 0;

  always @(posedge clk_i) begin
    grant_valid <= 1'b0;
    eng_result_valid <= 1'b0;
    move_done_valid <= 1'b0;
    eng_cmd_ready <= ($urandom_range(1) != 0);
    move_ready <= ($urandom_range(1) != 0);
    if (rst_ni) begin
      if (eng_cmd_valid && eng_cmd_ready) begin
        recv_cmd = eng_cmd;
        if (eng_cmd.opcode != OP_GRAPH_RECV || eng_cmd.handle != DstPool || eng_cmd.src !=
            '{tile: Tile, core: 4'(EngineSlot)}
            || eng_cmd.domain != Domain) begin
          `TB_ERROR(("bad GRAPH_RECV command"));
        end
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
        grant_valid <= 1'b1;
        grant <= '{
            dst: '{tile: Tile, core: 4'(EngineSlot)},
            slot: recv_cmd.slot,
            src_addr: '0,
            dst_addr: DstBuffer,
            bytes: '0,
            total: LengthWidth'(buffer_bytes),
            last: 1'b1,
            xfer_id: 9'(GrantXfer)
        };
        grant_timer = -1;
      end
      if (move_valid && move_ready) begin
        pushed = move;
        if (move.kind != MOVE_PUSH || move.xfer_kind != XFER_GRAPH
            || move.entry != aln_ot_idx_t'(GrantXfer) || move.dst_addr != DstBuffer
            || move.src_addr != {5'b0, Tile, ScratchBase} || move.slot != recv_cmd.slot) begin
          `TB_ERROR(("bad graph move"));
        end
        if (move.length > buffer_bytes) begin
          `TB_ERROR(("move longer than the buffer"));
        end
        for (int unsigned b = 0; b < move.length; b += 8) begin
          dst_mem[(DstBuffer+b)>>3] = read_word(ScratchBase + b);
        end
        move_timer = $urandom_range(30, 2);
      end
      if (move_timer > 0) begin
        move_timer--;
      end else if (move_timer == 0) begin
        move_done_valid <= 1'b1;
        move_done <= '{entry: pushed.entry, error: 1'b0, bytes: pushed.length};
        move_timer = -1;
        if (pushed.length == 0) begin
          aborts++;
        end
        recv_status  = (pushed.length == 0) ? ST_MEM_ERROR : ST_OK;
        result_timer = $urandom_range(20, 1);
      end
      if (result_timer > 0) begin
        result_timer--;
      end else if (result_timer == 0) begin
        eng_result_valid <= 1'b1;
        eng_result <= '{
            dst: '{tile: Tile, core: 4'(EngineSlot)},
            slot: recv_cmd.slot,
            opcode: OP_GRAPH_RECV,
            status: recv_status,
            result0: 64'(DstBuffer),
            result1: 64'(pushed.length)
        };
        result_timer = -1;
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

  task automatic launch(aln_opcode_e opcode, longint unsigned root, logic flush);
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

  task automatic expect_status(aln_done_t result, aln_status_e status, string name);
    if (result.status != status) begin
      `TB_ERROR(("%s: status %s, expected %s", name, result.status.name(), status.name()));
    end else begin
      $display("%s: %s", name, status.name());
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

  function automatic aln_cfg_t make_cfg(int unsigned scratch_bytes);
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
    value.scratch_base = global_addr(ScratchBase);
    value.scratch_bytes = scratch_bytes;
    return value;
  endfunction

  task automatic clear_dst();
    dst_mem.delete();
  endtask

  // Sequence
  string test_case;
  aln_done_t result;

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "all";
    void'($value$plusargs("mem_min=%d", mem_min));
    void'($value$plusargs("mem_max=%d", mem_max));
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
      cfg = make_cfg(32'h10_0000);
      launch(OP_GRAPH_COPY, obj_addr[big_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_GRAPH_SPACE, "long chain");
      clear_dst();
      launch(OP_GRAPH_COPY, obj_addr[shared_root], 1'b0);
      wait_done(result);
      expect_status(result, ST_OK, "copy after overflow");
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
