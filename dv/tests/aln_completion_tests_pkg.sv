// Top-level tests of when DEQs, completion queue interrupts and parked operations complete
package aln_completion_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_irq_pkg::*;
  import aln_tests_pkg::*;
  import aln_notify_tests_pkg::*;

  localparam logic [3:0] CodeWriteError = 4'd6;
  localparam int unsigned SyncSlot = 8;
  localparam int unsigned DeqKind = 1;
  localparam int unsigned ResultBodyBits = 154;
  localparam int unsigned CreditBodyBits = 16;
  localparam int unsigned DeqLength = 2048;
  localparam int unsigned WaitBudget = 'h1000;
  localparam int unsigned WaitBound = 4;
  localparam byte unsigned Background = 8'h5a;

  // Homes played by the model, beyond the two tiles of the array
  localparam int unsigned HomeA = 2;
  localparam int unsigned HomeB = 3;

  // Cycles by which a model home sends a DEQ's bytes after its RESULT, and answers a second DEQ
  localparam int unsigned ResultLead = 300;
  localparam int unsigned SecondDelay = 400;
  // Bulk flits toward the initiator wait this long in the mesh in the two-tile cases
  localparam int unsigned BulkHold = 900;
  // A completion that nothing holds back must show within this many cycles
  localparam int unsigned OpenLimit = 2000;

  // Coalescing case: the level may rise this many cycles before or after the entry's timeout
  localparam int unsigned CoalesceTimeout = 400;
  localparam int unsigned CoalesceCount = 8;
  localparam int unsigned RiseEarly = 4;
  localparam int unsigned RiseLate = 12;

  typedef struct {
    int src_tile;
    int src_core;
    int slot;
    int length;
    logic [5:0] opcode;
    aln_gaddr_t handle;
    logic [63:0] operand0;
    longint unsigned cycle;
  } model_cmd_t;

  model_cmd_t model_cmds[int][$];
  bit model_started = 1'b0;

  // Packets sent as from a model home

  function automatic void send_packet(int dst, int src, aln_msg_e msg, aln_vc_e vc,
                                      logic [1023:0] body, int body_bits);
    aln_route_hdr_t hdr;
    logic [1279:0] bits;
    aln_flit_t flit;
    int flits;
    flits = (32 + body_bits + FlitWidth - 1) / FlitWidth;
    hdr = '0;
    hdr.dst_tile = aln_tile_t'(dst);
    hdr.src_tile = aln_tile_t'(src);
    hdr.msg = msg;
    hdr.flits = 9'(flits);
    bits = '0;
    bits[RouteHdrWidth-1:0] = hdr;
    bits[32+:1024] = body;
    for (int i = 0; i < flits; i++) begin
      flit = '0;
      flit.data = bits[i*FlitWidth+:FlitWidth];
      flit.last = (i == flits - 1);
      flit.vc = vc;
      g_inject_flits[dst].push_back(flit);
    end
  endfunction

  function automatic void send_result(int home, model_cmd_t c, aln_status_e status,
                                      logic [63:0] result0, logic [63:0] result1, bit pushed);
    logic [1023:0] body;
    body = '0;
    body[63:0] = result1;
    body[127:64] = result0;
    body[131:128] = 4'(status);
    body[137:132] = c.opcode;
    body[141:138] = 4'(c.slot);
    body[145:142] = 4'(c.src_core);
    body[152:146] = 7'(c.src_tile);
    body[153] = pushed;
    send_packet(c.src_tile, home, MSG_RESULT, VC_RSP, body, ResultBodyBits);
  endfunction

  function automatic void send_credit(int home, model_cmd_t c);
    logic [1023:0] body;
    body = '0;
    body[c.src_core] = 1'b1;
    body[15:9] = 7'(home);
    send_packet(c.src_tile, home, MSG_CREDIT, VC_RSP, body, CreditBodyBits);
  endfunction

  // One DATA packet of a DEQ, bytes at the lanes of their destination addresses
  function automatic void send_data(int home, model_cmd_t c, aln_gaddr_t dst_addr, int total,
                                    bit last, byte unsigned content[$], int first, int bytes);
    aln_route_hdr_t hdr;
    aln_flit_t flit;
    int beats;
    int lane;
    lane = int'(dst_addr % DataBytes);
    beats = (lane + bytes + DataBytes - 1) / DataBytes;
    hdr = '0;
    hdr.dst_tile = aln_tile_t'(c.src_tile);
    hdr.src_tile = aln_tile_t'(home);
    hdr.msg = MSG_DATA;
    hdr.flits = 9'(1 + beats);
    flit = '0;
    flit.vc = VC_BULK;
    flit.data[RouteHdrWidth-1:0] = hdr;
    flit.data[32+:19] = 19'(total);
    flit.data[32+20] = last;
    flit.data[32+21+:10] = 10'(bytes);
    flit.data[32+31+:48] = dst_addr;
    flit.data[32+79+:9] = 9'(c.src_core * 16 + c.slot);
    flit.data[32+88+:2] = 2'(DeqKind);
    flit.last = (beats == 0);
    g_inject_flits[c.src_tile].push_back(flit);
    for (int b = 0; b < beats; b++) begin
      flit = '0;
      flit.vc = VC_BULK;
      for (int i = 0; i < DataBytes; i++) begin
        int index;
        index = b * DataBytes + i - lane;
        if (index >= 0 && index < bytes) flit.data[8*i+:8] = content[first+index];
      end
      flit.last = (b == beats - 1);
      g_inject_flits[c.src_tile].push_back(flit);
    end
  endfunction

  // Every packet of a push, in order, with no gap
  function automatic void send_push(int home, model_cmd_t c, aln_gaddr_t destination,
                                    byte unsigned content[$], int sizes[$]);
    int offset;
    offset = 0;
    foreach (sizes[i]) begin
      send_data(home, c, destination + aln_gaddr_t'(offset), content.size(),
                i == sizes.size() - 1, content, offset, sizes[i]);
      offset += sizes[i];
    end
  endfunction

  task automatic wait_injected(int tile);
    while (g_inject_flits.exists(tile) && g_inject_flits[tile].size() > 0) cycles(1);
  endtask

  // Model homes keep every CMD and return its request credit at once

  function automatic void take_packets(int home);
    logic [1023:0] bits;
    aln_route_hdr_t hdr;
    model_cmd_t c;
    int end_index;
    while (1) begin
      end_index = -1;
      for (int i = 0; i < g_model_flits[home].size() && end_index < 0; i++) begin
        if (g_model_flits[home][i].last) end_index = i;
      end
      if (end_index < 0) return;
      bits = '0;
      for (int i = 0; i <= end_index; i++) begin
        aln_flit_t flit;
        flit = g_model_flits[home].pop_front();
        if (i < 1024 / FlitWidth) bits[i*FlitWidth+:FlitWidth] = flit.data;
      end
      hdr = aln_route_hdr_t'(bits[RouteHdrWidth-1:0]);
      if (hdr.msg != MSG_CMD) begin
        tb_error($sformatf("model home %0d: tile %0d sent a %s packet, expected only CMDs", home,
                           hdr.src_tile, hdr.msg.name()));
        continue;
      end
      c.slot = int'(bits[32+0+:4]);
      c.src_core = int'(bits[32+4+:4]);
      c.src_tile = int'(bits[32+8+:7]);
      c.length = int'(bits[32+35+:13]);
      c.operand0 = bits[32+176+:64];
      c.handle = bits[32+240+:48];
      c.opcode = bits[32+288+:6];
      c.cycle = g_cycle;
      if (c.src_tile != int'(hdr.src_tile)) begin
        tb_error($sformatf("model home %0d: CMD names tile %0d, its route header tile %0d", home,
                           c.src_tile, hdr.src_tile));
      end
      model_cmds[home].push_back(c);
      send_credit(home, c);
    end
  endfunction

  task automatic model_listen();
    forever begin
      cycles(1);
      take_packets(HomeA);
      take_packets(HomeB);
    end
  endtask

  task automatic start_model();
    if (model_started) return;
    model_started = 1'b1;
    g_model_tile[HomeA] = 1'b1;
    g_model_tile[HomeB] = 1'b1;
    g_model_flits[HomeA] = {};
    g_model_flits[HomeB] = {};
    model_cmds[HomeA] = {};
    model_cmds[HomeB] = {};
    fork
      model_listen();
    join_none
  endtask

  // The next CMD at a model home, which must be the DEQ just launched
  task automatic wait_deq_cmd(int home, aln_cmd_rec rec, output model_cmd_t c, output bit found);
    int waited;
    waited = 0;
    while (model_cmds[home].size() == 0 && waited < OpenLimit) begin
      cycles(1);
      waited++;
    end
    found = model_cmds[home].size() > 0;
    if (!found) begin
      tb_error($sformatf("%s: no CMD reached model home %0d in %0d cycles", rec.describe(), home,
                         OpenLimit));
      return;
    end
    c = model_cmds[home].pop_front();
    if (c.opcode != 6'(OP_DEQ) || c.slot != SyncSlot || c.src_core != rec.core
        || c.src_tile != rec.tile || c.length != rec.length || c.operand0 != rec.operand0
        || c.handle != rec.handle) begin
      tb_error($sformatf({"%s: expected the same DEQ in slot 8 at model home %0d, seen opcode %h ",
                          "slot %0d t%0d.c%0d length %0d operand0 %h handle %h"}, rec.describe(),
                         home, c.opcode, c.slot, c.src_tile, c.src_core, c.length, c.operand0,
                         c.handle));
    end
  endtask

  // Memory helpers

  function automatic void fill(aln_gaddr_t addr, int bytes, byte unsigned value);
    for (int i = 0; i < bytes; i++) g_mem[addr + aln_gaddr_t'(i)] = value;
  endfunction

  function automatic void random_bytes(int bytes, ref byte unsigned content[$]);
    content.delete();
    for (int i = 0; i < bytes; i++) content.push_back(8'($urandom));
  endfunction

  // Bytes from the start that memory holds as given
  function automatic int bytes_matching(aln_gaddr_t addr, byte unsigned content[$]);
    foreach (content[i]) if (mem_byte(addr + aln_gaddr_t'(i)) != content[i]) return i;
    return content.size();
  endfunction

  function automatic int bytes_equal(aln_gaddr_t addr, int bytes, byte unsigned value);
    int count;
    count = 0;
    for (int i = 0; i < bytes; i++) if (mem_byte(addr + aln_gaddr_t'(i)) == value) count++;
    return count;
  endfunction

  // Packet sizes of 1 to 512 bytes that add up to the total
  function automatic void split(int total, ref int sizes[$]);
    int left;
    int size;
    sizes.delete();
    left = total;
    while (left > 0) begin
      size = $urandom_range(left < 512 ? left : 512, 1);
      sizes.push_back(size);
      left -= size;
    end
  endfunction

  // The log of a tile must be empty, and its records are listed when it is not
  task automatic expect_empty_log(int tile, string label);
    int count;
    longint unsigned overflow;
    aln_log_rec_t rec;
    string text;
    read_status(tile, count, overflow);
    if (count == 0 && overflow == 0) return;
    text = "";
    for (int i = 0; i < count && i < 4; i++) begin
      read_record(tile, i, rec);
      text = {text, $sformatf(" [code %0d t%0d.c%0d opcode %h address %h]", rec.code, rec.tile,
                              rec.core, rec.opcode, rec.address)};
    end
    tb_error($sformatf("%s: expected no record on tile %0d, seen %0d (%0d lost):%s", label, tile,
                       count, overflow, text));
  endtask

  // Exactly one record, a memory write error of the given command
  task automatic expect_one_write_error(int tile, int core, logic [5:0] opcode, string label);
    int count;
    longint unsigned overflow;
    aln_log_rec_t rec;
    read_status(tile, count, overflow);
    if (count >= 1) read_record(tile, 0, rec);
    if (count != 1 || overflow != 0 || rec.code != CodeWriteError || rec.core != core
        || rec.tile != tile || rec.opcode != opcode) begin
      tb_error($sformatf({"%s: expected one record on tile %0d, code 6 for t%0d.c%0d opcode %h, ",
                          "seen %0d (%0d lost), the first code %0d t%0d.c%0d opcode %h"}, label,
                         tile, tile, core, opcode, count, overflow, count >= 1 ? rec.code : 0,
                         rec.tile, rec.core, rec.opcode));
    end
  endtask

  task automatic clear_logs();
    for (int t = 0; t < g_num_tiles; t++) priv_wr(t, PRIV_ERR_CLEAR, 64'd1);
  endtask

  function automatic void expect_words(aln_cmd_rec rec, aln_status_e status, logic [63:0] result0,
                                       logic [63:0] result1, string label);
    if (rec.status != status || rec.result0 != result0 || rec.result1 != result1) begin
      tb_error($sformatf("%s: %s expected %s r0 %h r1 %h, seen %s r0 %h r1 %h", label,
                         rec.describe(), status.name(), result0, result1, rec.status.name(),
                         rec.result0, rec.result1));
    end
  endfunction

  task automatic start_direct(aln_cmd_rec rec);
    fork
      run_direct(rec);
    join_none
    #0;
  endtask

  // Async launch outside the scoreboard, whose completion the core model takes
  task automatic start_async(aln_cmd_rec rec);
    logic [1:0] resp;
    int tag;
    rec.async = 1'b1;
    tag = drivers[rec.tile].free_tag(rec.core);
    while (tag < 0) begin
      cycles(1);
      tag = drivers[rec.tile].free_tag(rec.core);
    end
    drivers[rec.tile].tag_busy[rec.core][tag] = 1'b1;
    rec.tag = tag;
    drivers[rec.tile].launch(rec, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
  endtask

  // Waits for a command, and fails when it is still open after the limit
  task automatic wait_done(aln_cmd_rec rec, int limit, string label, output bit done);
    int waited;
    waited = 0;
    while (!rec.done && waited < limit) begin
      cycles(1);
      waited++;
    end
    done = rec.done;
    if (!done) begin
      tb_error($sformatf("%s: %s expected to complete, still open %0d cycles later", label,
                         rec.describe(), limit));
    end
  endtask

  // Raw structures on a tile, outside the reference model

  function automatic void write_line(aln_gaddr_t handle, aln_line_t line);
    for (int w = 0; w < WordsPerLine; w++) begin
      mem_write64(handle + aln_gaddr_t'(8 * w), line[64*w+:64]);
    end
  endfunction

  function automatic aln_gaddr_t raw_queue(int tile, bit payload, int elem_bytes, int wait_bound,
                                           int pool_capacity, int pool_filled,
                                           ref aln_gaddr_t buffers[$]);
    aln_ring_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagPayload] = payload;
    desc.flags[RingFlagInline] = !payload;
    desc.elem_bytes = LengthWidth'(elem_bytes);
    desc.slots_log2 = 5'd2;
    desc.ring_base = alloc(tile, 32);
    desc.wait_bound = 8'(wait_bound);
    desc.pool_high = 16'hffff;
    desc.queue_high = 16'hffff;
    for (int i = 0; i < 4; i++) mem_write64(desc.ring_base + aln_gaddr_t'(8 * i), '0);
    buffers.delete();
    if (pool_capacity > 0) begin
      desc.pool_base = alloc(tile, 8 * pool_capacity);
      desc.pool_capacity = 32'(pool_capacity);
      desc.pool_top = 32'(pool_filled);
      for (int i = 0; i < pool_capacity; i++) begin
        aln_gaddr_t buffer;
        buffer = (i < pool_filled) ? alloc(tile, elem_bytes) : '0;
        if (i < pool_filled) buffers.push_back(buffer);
        mem_write64(desc.pool_base + aln_gaddr_t'(8 * i), 64'(buffer));
      end
    end
    write_line(handle, aln_line_t'(desc));
    return handle;
  endfunction

  // A published element in slot 0 of a raw ring whose head and tail are 0
  function automatic void publish_raw(aln_gaddr_t handle, aln_gaddr_t buffer, int bytes);
    aln_ring_desc_t desc;
    desc = aln_ring_desc_t'(mem_line(handle));
    mem_write64(desc.ring_base, (64'(bytes) << 48) | 64'(buffer));
    desc.tail = 32'd1;
    write_line(handle, aln_line_t'(desc));
  endfunction

  function automatic aln_gaddr_t raw_pool(int tile, int capacity, int buffer_bytes,
                                          int wait_bound);
    aln_pool_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_POOL;
    desc.buffer_bytes = XferLenWidth'(buffer_bytes);
    desc.base = alloc(tile, 8 * capacity);
    desc.capacity = 32'(capacity);
    desc.top = 32'd0;
    desc.wait_bound = 8'(wait_bound);
    desc.pool_high = 16'hffff;
    for (int i = 0; i < capacity; i++) mem_write64(desc.base + aln_gaddr_t'(8 * i), '0);
    write_line(handle, aln_line_t'(desc));
    return handle;
  endfunction

  // DEQ bytes that follow a RESULT with pushed set

  // Sync DEQs of 2,048 bytes from one core, each on model home A, whose N bytes come 300 cycles
  // after its RESULT (MEM_ERROR, zero words, pushed) or right behind it, and then a DEQ into the
  // same buffer on model home B, answered OK with bytes of its own after 400 cycles
  task automatic test_deq_late_bytes();
    localparam int Cases = 8;
    aln_gaddr_t destination;
    aln_gaddr_t element;
    byte unsigned first_bytes[$];
    byte unsigned second_bytes[$];
    int first_sizes[$];
    int second_sizes[$];
    aln_cmd_rec first;
    aln_cmd_rec second;
    int past;
    string label;
    start_model();
    for (int i = 0; i < Cases; i++) begin
      automatic bit early = (i % 2 == 0);
      automatic int core = $urandom_range(LocalCores - 1);
      automatic int at_completion = 0;
      automatic int second_at_completion = 0;
      automatic longint unsigned result_sent = 0;
      automatic longint unsigned push_sent = 0;
      random_bytes($urandom_range(1024, 1), first_bytes);
      random_bytes($urandom_range(1024, 1), second_bytes);
      split(first_bytes.size(), first_sizes);
      split(second_bytes.size(), second_sizes);
      destination = alloc(0, DeqLength + 128) + aln_gaddr_t'($urandom_range(63));
      fill(destination, DeqLength + 64, Background);
      element = gaddr(HomeB, 64'h2000_0000 + 64'(4096 * i));
      label = $sformatf("deq_late_bytes case %0d (core %0d, %0d bytes in %0d packets, %s)",
                        i, core, first_bytes.size(), first_sizes.size(),
                        early ? "RESULT 300 cycles before the first packet"
                              : "RESULT right after the last packet");
      first = cmd(0, core, OP_DEQ, gaddr(HomeA, 64'h1000_0000 + 64'(64 * i)), 64'(destination),
                  '0, '0, DeqLength);
      fork
        begin
          run_direct(first);
          at_completion = bytes_matching(destination, first_bytes);
        end
        begin
          model_cmd_t c;
          bit found;
          wait_deq_cmd(HomeA, first, c, found);
          if (found) begin
            if (early) begin
              send_result(HomeA, c, ST_MEM_ERROR, '0, '0, 1'b1);
              result_sent = g_cycle;
              cycles(ResultLead);
            end
            send_push(HomeA, c, destination, first_bytes, first_sizes);
            if (!early) begin
              send_result(HomeA, c, ST_MEM_ERROR, '0, '0, 1'b1);
              result_sent = g_cycle;
            end
            wait_injected(0);
            push_sent = g_cycle;
          end
        end
      join
      $display("%s: RESULT queued at %0d, all handed to the mesh by %0d, DEQ done at %0d", label,
               result_sent, push_sent, first.complete_time);
      if (at_completion != first_bytes.size()) begin
        tb_error($sformatf({"%s: DEQ of %0d bytes to %h answered MEM_ERROR with pushed set, ",
                            "expected to complete after its %0d bytes were written, seen done at ",
                            "cycle %0d with %0d of them at the destination"}, label, DeqLength,
                           destination, first_bytes.size(), first.complete_time, at_completion));
      end
      expect_words(first, ST_MEM_ERROR, '0, '0, label);

      // The second DEQ into the same buffer gets its own bytes
      second = cmd(0, core, OP_DEQ, gaddr(HomeB, 64'h1000_0000 + 64'(64 * i)), 64'(destination),
                   '0, '0, DeqLength);
      fork
        begin
          run_direct(second);
          second_at_completion = bytes_matching(destination, second_bytes);
        end
        begin
          model_cmd_t c;
          bit found;
          wait_deq_cmd(HomeB, second, c, found);
          if (found) begin
            cycles(SecondDelay);
            send_push(HomeB, c, destination, second_bytes, second_sizes);
            send_result(HomeB, c, ST_OK, 64'(element), 64'(second_bytes.size()), 1'b1);
          end
        end
      join
      cycles(400);
      if (second_at_completion != second_bytes.size()
          || bytes_matching(destination, second_bytes) != second_bytes.size()) begin
        tb_error($sformatf({"%s: second DEQ to %h on home %0d, OK with %0d bytes of its own, ",
                            "expected them at the destination, seen %0d of them at its ",
                            "completion and %0d 400 cycles later"}, label, destination, HomeB,
                           second_bytes.size(), second_at_completion,
                           bytes_matching(destination, second_bytes)));
      end
      expect_words(second, ST_OK, 64'(element), 64'(second_bytes.size()), {label, " second DEQ"});
      past = bytes_equal(destination + aln_gaddr_t'(DeqLength), 64, Background);
      if (past != 64) begin
        tb_error($sformatf("%s: expected the 64 bytes past the buffer at %h unwritten, seen %0d %s",
                           label, destination, 64 - past, "changed"));
      end
      expect_empty_log(0, label);
      clear_logs();
    end
  endtask

  // A RESULT with pushed clear completes the DEQ at once, with no bytes to wait for
  task automatic test_deq_pushed_clear();
    aln_gaddr_t destination;
    aln_cmd_rec rec;
    model_cmd_t c;
    bit found;
    bit done;
    longint unsigned sent;
    string label;
    start_model();
    for (int i = 0; i < 2; i++) begin
      label = $sformatf("deq_pushed_clear case %0d", i);
      destination = alloc(0, 512 + 64) + aln_gaddr_t'(8 * i);
      fill(destination, 512, Background);
      rec = cmd(0, 3 + i, OP_DEQ, gaddr(HomeA, 64'h3000_0000 + 64'(64 * i)), 64'(destination),
                '0, '0, 512);
      start_direct(rec);
      wait_deq_cmd(HomeA, rec, c, found);
      if (!found) continue;
      cycles(20 * i);
      send_result(HomeA, c, ST_BAD_DESC, '0, '0, 1'b0);
      wait_injected(0);
      sent = g_cycle;
      wait_done(rec, OpenLimit, {label, ", RESULT BAD_DESC with pushed clear"}, done);
      if (!done) continue;
      $display("%s: RESULT handed to the mesh at %0d, DEQ done at %0d", label, sent,
               rec.complete_time);
      expect_words(rec, ST_BAD_DESC, '0, '0, label);
      if (bytes_equal(destination, 512, Background) != 512) begin
        tb_error($sformatf({"%s: DEQ answered with pushed clear, expected its destination %h ",
                            "unwritten, seen %0d of 512 bytes changed"}, label, destination,
                           512 - bytes_equal(destination, 512, Background)));
      end
      cycles(200);
      expect_empty_log(0, label);
    end
  endtask

  // A DEQ of zero bytes, OK with pushed set, waits for its empty packet. The element is empty
  // in the first case and the command length 0 in the second.
  task automatic test_deq_empty_packet();
    aln_gaddr_t destination;
    aln_gaddr_t element;
    aln_cmd_rec rec;
    model_cmd_t c;
    bit found;
    bit done;
    byte unsigned none[$];
    longint unsigned empty_sent;
    string label;
    start_model();
    for (int i = 0; i < 2; i++) begin
      label = $sformatf("deq_empty_packet case %0d (%s)", i,
                        i == 0 ? "empty element" : "command length 0");
      destination = alloc(0, 512 + 64) + aln_gaddr_t'(8 + 20 * i);
      fill(destination, 512, Background);
      element = gaddr(HomeA, 64'h4000_0000 + 64'(4096 * i));
      rec = cmd(0, 5 + i, OP_DEQ, gaddr(HomeA, 64'h3100_0000 + 64'(64 * i)), 64'(destination),
                '0, '0, i == 0 ? 512 : 0);
      start_direct(rec);
      wait_deq_cmd(HomeA, rec, c, found);
      if (!found) continue;
      send_result(HomeA, c, ST_OK, 64'(element), '0, 1'b1);
      for (int k = 0; k < ResultLead && !rec.done; k++) cycles(1);
      if (rec.done) begin
        tb_error($sformatf({"%s: DEQ answered OK, result 1 = 0, pushed set, expected to wait ",
                            "for its empty DATA packet (sent %0d cycles after the RESULT), seen ",
                            "done at cycle %0d before it was sent"}, label, ResultLead,
                           rec.complete_time));
        continue;
      end
      none.delete();
      send_data(HomeA, c, destination & ~aln_gaddr_t'(DataBytes - 1), 0, 1'b1, none, 0, 0);
      wait_injected(0);
      empty_sent = g_cycle;
      wait_done(rec, OpenLimit, {label, ", empty DATA packet sent"}, done);
      if (!done) continue;
      $display("%s: empty packet handed to the mesh at %0d, DEQ done at %0d", label, empty_sent,
               rec.complete_time);
      expect_words(rec, ST_OK, 64'(element), '0, label);
      if (bytes_equal(destination, 512, Background) != 512) begin
        tb_error($sformatf({"%s: DEQ of zero bytes, expected its destination %h unwritten, seen ",
                            "%0d of 512 bytes changed"}, label, destination,
                           512 - bytes_equal(destination, 512, Background)));
      end
      cycles(200);
      expect_empty_log(0, label);
    end
  endtask

  // Heads of the DEQ packets that reached a tile for a core's sync slot, newest last
  function automatic void delivered_deq_heads(int tile, int core,
                                              ref longint unsigned cycles_seen[$],
                                              ref int bytes_seen[$], ref bit last_seen[$]);
    cycles_seen.delete();
    bytes_seen.delete();
    last_seen.delete();
    foreach (g_bulk_delivered[i]) begin
      aln_flit_t flit;
      flit = g_bulk_delivered[i];
      if (g_bulk_delivered_tile[i] != tile) continue;
      if (int'(flit.data[32+79+:9]) != core * 16 + SyncSlot || flit.data[32+88+:2] != 2'(DeqKind))
        continue;
      cycles_seen.push_back(g_bulk_delivered_cycle[i]);
      bytes_seen.push_back(int'(flit.data[32+21+:10]));
      last_seen.push_back(flit.data[32+20]);
    end
  endfunction

  // The DEQ must complete only after the last packet of its push has reached tile 0
  function automatic void expect_after_last_packet(aln_cmd_rec rec, string label);
    longint unsigned cycles_seen[$];
    int bytes_seen[$];
    bit last_seen[$];
    int last_index;
    delivered_deq_heads(0, rec.core, cycles_seen, bytes_seen, last_seen);
    last_index = -1;
    foreach (last_seen[i]) if (last_seen[i]) last_index = i;
    if (last_index < 0) begin
      tb_error($sformatf("%s: %s expected its last DATA packet at tile 0, none seen (%0d packets)",
                         label, rec.describe(), cycles_seen.size()));
    end else if (cycles_seen[last_index] >= rec.complete_time) begin
      tb_error($sformatf({"%s: %s expected to complete after its last DATA packet (%0d bytes) ",
                          "reached tile 0 at cycle %0d, seen done at %0d"}, label, rec.describe(),
                         bytes_seen[last_index], cycles_seen[last_index], rec.complete_time));
    end
  endfunction

  // Two real tiles: a DEQ of an empty element whose second phase finds the pool full pushes an
  // empty packet and completes BAD_DESC with result 1 = 0
  task automatic test_deq_pool_full_zero();
    aln_gaddr_t ring;
    aln_gaddr_t destination;
    aln_gaddr_t buffers[$];
    aln_gaddr_t element;
    aln_cmd_rec rec;
    bit done;
    string label;
    label = "deq_pool_full_zero";
    ring = raw_queue(1, 1'b1, 256, 0, 2, 2, buffers);
    element = alloc(1, 256);
    publish_raw(ring, element, 0);
    destination = alloc(0, 256 + 64) + aln_gaddr_t'(24);
    fill(destination, 256, Background);
    g_log_data_heads = 1'b1;
    g_bulk_hold[0] = 1'b1;
    rec = cmd(0, 3, OP_DEQ, ring, 64'(destination), '0, '0, 256);
    start_direct(rec);
    for (int k = 0; k < BulkHold && !rec.done; k++) cycles(1);
    if (rec.done) begin
      tb_error($sformatf({"%s: %s expected to wait for its empty DATA packet, held in the mesh ",
                          "for %0d cycles, seen done at cycle %0d (%s r1 %h)"}, label,
                         rec.describe(), BulkHold, rec.complete_time, rec.status.name(),
                         rec.result1));
    end
    g_bulk_hold[0] = 1'b0;
    wait_done(rec, OpenLimit, label, done);
    if (done) begin
      expect_after_last_packet(rec, label);
      expect_words(rec, ST_BAD_DESC, rec.result0, '0, label);
    end
    cycles(400);
    expect_empty_log(0, label);
    g_log_data_heads = 1'b0;
  endtask

  // Two real tiles: a DEQ decided while the failing slot write of an earlier ENQ_PTR is out
  // pushes its element and completes MEM_ERROR with zero words
  task automatic test_deq_behind_fault();
    localparam int Bytes = 200;
    aln_gaddr_t ring;
    aln_gaddr_t destination;
    aln_gaddr_t buffers[$];
    aln_gaddr_t element;
    aln_ring_desc_t desc;
    byte unsigned content[$];
    aln_cmd_rec put;
    aln_cmd_rec rec;
    bit done;
    int at_completion;
    string label;
    label = "deq_behind_fault";
    ring = raw_queue(1, 1'b1, 256, 0, 4, 2, buffers);
    element = alloc(1, 256);
    random_bytes(Bytes, content);
    foreach (content[i]) g_mem[element + aln_gaddr_t'(i)] = content[i];
    publish_raw(ring, element, Bytes);
    desc = aln_ring_desc_t'(mem_line(ring));
    destination = alloc(0, 256 + 64) + aln_gaddr_t'(40);
    fill(destination, 256, Background);

    // The slot write fails after 400 cycles
    g_write_err[line_of(desc.ring_base)] = 1'b1;
    g_write_line_latency[line_of(desc.ring_base)] = 400;
    put = cmd(1, 2, OP_ENQ_PTR, ring, (64'(8) << 48) | 64'(alloc(1, 64)));
    start_direct(put);
    while (!g_write_err_hits.exists(line_of(desc.ring_base))) cycles(1);

    g_log_data_heads = 1'b1;
    g_bulk_hold[0] = 1'b1;
    rec = cmd(0, 3, OP_DEQ, ring, 64'(destination), '0, '0, 256);
    start_direct(rec);
    for (int k = 0; k < BulkHold && !rec.done; k++) cycles(1);
    if (rec.done) begin
      tb_error($sformatf({"%s: %s expected to wait for its %0d bytes, held in the mesh for %0d ",
                          "cycles, seen done at cycle %0d (%s r0 %h r1 %h) with %0d of them ",
                          "written"}, label, rec.describe(), Bytes, BulkHold, rec.complete_time,
                         rec.status.name(), rec.result0, rec.result1,
                         bytes_matching(destination, content)));
    end
    g_bulk_hold[0] = 1'b0;
    wait_done(rec, OpenLimit, label, done);
    at_completion = bytes_matching(destination, content);
    if (done) begin
      expect_after_last_packet(rec, label);
      if (at_completion != Bytes) begin
        tb_error($sformatf("%s: %s expected its %0d bytes at the destination, seen %0d", label,
                           rec.describe(), Bytes, at_completion));
      end
      expect_words(rec, ST_MEM_ERROR, '0, '0, label);
    end
    wait_done(put, OpenLimit, label, done);
    if (done) expect_status(put, ST_MEM_ERROR, {label, " failing slot write"});
    g_write_err.delete();
    g_write_line_latency.delete();
    cycles(400);
    expect_empty_log(0, label);
    expect_one_write_error(1, 2, 6'(OP_ENQ_PTR), label);
    g_log_data_heads = 1'b0;
  endtask

  // Coalescing timeout after a head move

  // Written entries of one core are found by their write responses after the launch, because a
  // beat of the Large build covers two entries
  task automatic entry_answer(int core, int index, longint unsigned launched,
                              output longint unsigned cycle);
    aln_gaddr_t entry;
    entry = drivers[0].cq_base(core) + aln_gaddr_t'(16 * index);
    cycle = 0;
    for (int waited = 0; waited < OpenLimit && cycle == 0; waited++) begin
      foreach (g_write_answers[i]) begin
        if (cycle == 0 && g_write_answers[i].cycle > launched && g_write_answers[i].addr <= entry
            && entry < g_write_answers[i].addr + aln_gaddr_t'(g_write_answers[i].beats * DataBytes))
        begin
          cycle = g_write_answers[i].cycle;
          if (g_write_answers[i].resp != RESP_OKAY) begin
            tb_error($sformatf("core %0d entry %0d: expected its write answered OKAY, seen %0d",
                               core, index, g_write_answers[i].resp));
          end
        end
      end
      if (cycle == 0) cycles(1);
    end
    if (cycle == 0) begin
      tb_error($sformatf("core %0d entry %0d: expected its write response within %0d cycles, none",
                         core, index, OpenLimit));
    end
  endtask

  // Entries are written about every spacing cycles, and the head moves past the first passed of
  // them 308 cycles after the first. The level must rise 400 cycles after the next one was written.
  task automatic coalesce_case(int core, int entries, int passed, int spacing, string label);
    aln_gaddr_t counter;
    aln_cmd_rec recs[$];
    longint unsigned written[$];
    longint unsigned head_start;
    longint unsigned head_done;
    longint unsigned rise;
    longint unsigned due;
    aln_irq_model m;
    int lag;
    m = irq_models[0];

    // The window below is far tighter than the model's lag, and its message tells more
    lag = m.lag;
    m.lag = 4 * CoalesceTimeout;
    counter = make_line(0);
    set_queue(0, core, 4, CoalesceCount, CoalesceTimeout, DRAIN_HELD);
    g_write_answers.delete();
    g_log_write_answers = 1'b1;
    rise = 0;
    fork
      begin
        for (int k = 0; k < entries; k++) begin
          longint unsigned cycle;
          aln_cmd_rec rec;
          if (k > 0) while (g_cycle < written[0] + longint'(spacing * k)) cycles(1);
          rec = cmd(0, core, OP_FETCH_ADD, counter, 64'(k + 1));
          recs.push_back(rec);
          launch_async(rec);
          entry_answer(core, k, rec.launch_time, cycle);
          written.push_back(cycle);
        end
        while (g_cycle < written[0] + 302) cycles(1);
        head_start = g_cycle;
        for (int k = 0; k < passed; k++) take_entry(0, core, m.entry(core, k));
        write_head(0, core, passed);
        head_done = g_cycle;
      end
      begin
        while (written.size() == 0) cycles(1);
        while (rise == 0 && g_cycle < written[0] + 1200) begin
          if (drivers[0].vif.irq[core]) rise = g_cycle;
          else cycles(1);
        end
      end
    join
    g_log_write_answers = 1'b0;
    begin
      string text;
      text = "";
      foreach (written[k]) text = {text, $sformatf(" %0d", written[k])};
      $display("%s: entries written at%s, head written %0d to %0d, level up at %0d", label, text,
               head_start, head_done, rise);
    end
    for (int k = 0; k < entries; k++) begin
      if (written[k] >= head_start) begin
        tb_error($sformatf("%s: entry %0d expected written before the head write at %0d, seen %0d",
                           label, k, head_start, written[k]));
      end
    end
    if (head_done + 10 >= written[0] + CoalesceTimeout) begin
      tb_error($sformatf("%s: head write expected to end before %0d, seen at %0d", label,
                         written[0] + CoalesceTimeout - 10, head_done));
    end
    due = written[passed] + CoalesceTimeout;
    if (rise == 0 || rise + RiseEarly < due || rise > due + RiseLate) begin
      tb_error($sformatf({"%s: count %0d timeout %0d, %0d entries written from %0d, CQ_HEAD ",
                          "moved past %0d of them by %0d, expected the level up %0d cycles after ",
                          "entry %0d was written, at %0d (%0d early to %0d late), seen %0d (%0d ",
                          "after the entry, %0d after the head write)"}, label, CoalesceCount,
                         CoalesceTimeout, entries, written[0], passed, head_done,
                         CoalesceTimeout, passed, due, RiseEarly, RiseLate, rise,
                         rise - written[passed], rise - head_done));
    end

    m.lag = lag;

    // The rest is taken and the level falls
    for (int k = passed; k < entries; k++) take_entry(0, core, m.entry(core, k));
    write_head(0, core, entries);
    cycles(20);
    if (drivers[0].vif.irq[core]) begin
      tb_error($sformatf("%s: every entry taken, expected the level low, seen high", label));
    end
  endtask

  task automatic test_cq_timeout_head();
    take_over(0);
    coalesce_case(2, 2, 1, 100, "cq_timeout_head");
    check_end("cq_timeout_head");
  endtask

  task automatic test_cq_timeout_head_four();
    take_over(0);
    coalesce_case(5, 4, 2, 50, "cq_timeout_head_four");
    check_end("cq_timeout_head_four");
  endtask

  // Parked operations behind a failing write

  // Two waiters from tile 0 park 600 cycles apart, then a command of tile 1 without a budget whose
  // write fails wakes the first, and an invalidate cancels the second
  task automatic parked_pair_case(aln_gaddr_t handle, aln_opcode_e wait_op,
                                  logic [63:0] wait_operand[2], int wait_length,
                                  aln_opcode_e wake_op, logic [63:0] wake_operand,
                                  aln_gaddr_t fail_line, string label);
    aln_cmd_rec waiter[2];
    aln_cmd_rec wake;
    aln_cmd_rec drop;
    bit done;
    for (int k = 0; k < 2; k++) begin
      waiter[k] = cmd(0, 1 + k, wait_op, handle, wait_operand[k], '0, '0, wait_length,
                      WaitBudget);
      start_direct(waiter[k]);
      for (int w = 0; w < (k == 0 ? 600 : 300); w++) cycles(1);
      if (waiter[k].done) begin
        tb_error($sformatf("%s: waiter %0d %s expected to park, seen %s", label, k,
                           waiter[k].describe(), waiter[k].status.name()));
        return;
      end
    end

    g_write_err[fail_line] = 1'b1;
    wake = cmd(1, 3, wake_op, handle, wake_operand);
    run_direct(wake);
    expect_words(wake, ST_MEM_ERROR, '0, '0, {label, ", failing write"});
    wait_done(waiter[0], OpenLimit, {label, ", first waiter after the failing write"}, done);
    if (!done) return;
    expect_words(waiter[0], ST_MEM_ERROR, '0, '0,
                 {label, ", first waiter woken by the failing write"});

    cycles(100);
    if (waiter[1].done) begin
      tb_error($sformatf({"%s: second waiter %s expected parked until the invalidate, seen done ",
                          "at cycle %0d with %s"}, label, waiter[1].describe(),
                         waiter[1].complete_time, waiter[1].status.name()));
      return;
    end

    drop = cmd(1, 4, OP_DESC_INVALIDATE, handle);
    run_direct(drop);
    expect_status(drop, ST_MEM_ERROR, {label, ", invalidate of the faulted handle"});
    wait_done(waiter[1], OpenLimit, {label, ", second waiter after the invalidate"}, done);
    if (!done) return;
    if (waiter[1].status != ST_CANCELLED) begin
      tb_error($sformatf({"%s: second waiter %s, parked before the failing write, expected ",
                          "CANCELLED at the invalidate (done at %0d), seen %s at %0d"}, label,
                         waiter[1].describe(), drop.complete_time, waiter[1].status.name(),
                         waiter[1].complete_time));
    end
    g_write_err.delete();
    cycles(200);
    expect_empty_log(0, label);
    expect_one_write_error(1, 3, 6'(wake_op), label);
  endtask

  task automatic test_park_ring_fault();
    aln_gaddr_t ring;
    aln_gaddr_t buffers[$];
    aln_ring_desc_t desc;
    logic [63:0] operands[2];
    ring = raw_queue(1, 1'b0, 8, WaitBound, 0, 0, buffers);
    desc = aln_ring_desc_t'(mem_line(ring));
    operands = '{64'h0, 64'h0};
    parked_pair_case(ring, OP_DEQ_PTR, operands, 0, OP_ENQ_PTR, 64'h77,
                     line_of(desc.ring_base), "park_ring_fault");
  endtask

  task automatic test_park_pool_fault();
    aln_gaddr_t pool;
    aln_pool_desc_t desc;
    logic [63:0] operands[2];
    pool = raw_pool(1, 4, 64, WaitBound);
    desc = aln_pool_desc_t'(mem_line(pool));
    operands = '{64'h0, 64'h0};
    parked_pair_case(pool, OP_POOL_POP, operands, 0, OP_POOL_PUSH, 64'(alloc(1, 64)),
                     line_of(desc.base), "park_pool_fault");
  endtask

  task automatic test_park_embedded_fault();
    aln_gaddr_t ring;
    aln_gaddr_t buffers[$];
    aln_ring_desc_t desc;
    logic [63:0] operands[2];
    ring = raw_queue(1, 1'b1, 64, WaitBound, 4, 0, buffers);
    desc = aln_ring_desc_t'(mem_line(ring));
    for (int k = 0; k < 2; k++) begin
      aln_gaddr_t source;
      source = alloc(0, 64);
      for (int i = 0; i < 64; i++) g_mem[source + aln_gaddr_t'(i)] = 8'($urandom);
      operands[k] = 64'(source);
    end
    parked_pair_case(ring, OP_ENQ, operands, 64, OP_POOL_PUSH, 64'(alloc(1, 64)),
                     line_of(desc.pool_base), "park_embedded_fault");
  endtask

  // Two ENQ_PTRs back to back on an empty ring wake its two parked DEQ_PTRs in order
  task automatic test_park_two_wakes();
    aln_gaddr_t ring;
    aln_gaddr_t buffers[$];
    aln_cmd_rec waiter[2];
    aln_cmd_rec put[2];
    bit done;
    string label;
    label = "park_two_wakes";
    ring = raw_queue(1, 1'b0, 8, WaitBound, 0, 0, buffers);
    for (int k = 0; k < 2; k++) begin
      waiter[k] = cmd(0, 1 + k, OP_DEQ_PTR, ring, '0, '0, '0, 0, WaitBudget);
      start_direct(waiter[k]);
      for (int w = 0; w < (k == 0 ? 600 : 300); w++) cycles(1);
      if (waiter[k].done) begin
        tb_error($sformatf("%s: waiter %0d %s expected to park, seen %s", label, k,
                           waiter[k].describe(), waiter[k].status.name()));
        return;
      end
    end
    for (int k = 0; k < 2; k++) begin
      put[k] = cmd(1, 3, OP_ENQ_PTR, ring, 64'h51 + 64'(k));
      start_async(put[k]);
    end
    for (int k = 0; k < 2; k++) begin
      wait_done(put[k], OpenLimit, label, done);
      if (done) expect_status(put[k], ST_OK, {label, ", ENQ_PTR"});
    end
    for (int k = 0; k < 2; k++) begin
      wait_done(waiter[k], OpenLimit, label, done);
      if (done) expect_words(waiter[k], ST_OK, 64'h51 + 64'(k), waiter[k].result1, label);
    end
    cycles(200);
    expect_empty_log(0, label);
    expect_empty_log(1, label);
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_completion_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"deq_late_bytes", "deq_pushed_clear", "deq_empty_packet",
                          "deq_pool_full_zero", "deq_behind_fault", "cq_timeout_head",
                          "cq_timeout_head_four", "park_ring_fault",
                          "park_pool_fault", "park_embedded_fault",
                          "park_two_wakes"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "deq_late_bytes": test_deq_late_bytes();
        "deq_pushed_clear": test_deq_pushed_clear();
        "deq_empty_packet": test_deq_empty_packet();
        "deq_pool_full_zero": test_deq_pool_full_zero();
        "deq_behind_fault": test_deq_behind_fault();
        "cq_timeout_head": test_cq_timeout_head();
        "cq_timeout_head_four": test_cq_timeout_head_four();
        "park_ring_fault": test_park_ring_fault();
        "park_pool_fault": test_park_pool_fault();
        "park_embedded_fault": test_park_embedded_fault();
        "park_two_wakes": test_park_two_wakes();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_completion_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
