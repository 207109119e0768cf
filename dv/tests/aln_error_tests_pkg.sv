// Top-level tests of graph failures, bad packets, list queue watermarks and port backpressure
package aln_error_tests_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;
  import aln_notify_tests_pkg::*;

  localparam logic [3:0] CodeBadPacket = 4'd4;
  localparam logic [3:0] CodeGraph = 4'd9;
  localparam logic [3:0] CodeDataRange = 4'd10;

  // Message body widths and the address of a list descriptor's watermark fields
  localparam int unsigned CmdBodyBits = 294;
  localparam int unsigned GrantBodyBits = 150;
  localparam int unsigned ResultBodyBits = 154;
  localparam int unsigned CreditBodyBits = 16;
  // Erroneous commands of each core in the error burst
  localparam int unsigned BurstRounds = 6;
  localparam int unsigned WordSixLsb = 384;

  // Error log

  function automatic void clear_log_count(int tile);
    log_count[tile] = 0;
  endfunction

  task automatic clear_log(int tile);
    priv_wr(tile, PRIV_ERR_CLEAR, 64'd1);
    log_count[tile] = 0;
  endtask

  // Waits for the next record and returns it, failing when none arrives or, when exact is set,
  // when more than one does
  task automatic next_record(int tile, string label, output aln_log_rec_t rec, output bit found,
                             input bit exact = 1'b1);
    int count;
    longint unsigned overflow;
    int waited;
    found = 1'b0;
    waited = 0;
    do begin
      read_status(tile, count, overflow);
      if (count > log_count[tile]) break;
      cycles(16);
      waited += 16;
    end while (waited < 4000);
    if (count <= log_count[tile]) begin
      tb_error($sformatf("%s: no new record on tile %0d", label, tile));
      return;
    end
    cycles(200);
    read_status(tile, count, overflow);
    if (exact && count != log_count[tile] + 1) begin
      tb_error($sformatf("%s: tile %0d log holds %0d records, expected %0d", label, tile, count,
                         log_count[tile] + 1));
    end
    read_record(tile, log_count[tile], rec);
    log_count[tile] = count;
    found = 1'b1;
    $display("%s: record code %0d tile %0d core %0d opcode %h address %h", label, rec.code,
             rec.tile, rec.core, rec.opcode, rec.address);
  endtask

  function automatic bit address_in(logic [63:0] address, aln_gaddr_t choices[$]);
    foreach (choices[i]) if (address == 64'(choices[i])) return 1'b1;
    return 1'b0;
  endfunction

  // Code, core and opcode exactly, the address one of the choices
  task automatic expect_record_of(int tile, string label, logic [3:0] code,
                                  aln_gaddr_t addresses[$], int rec_tile, int rec_core,
                                  logic [5:0] opcode);
    aln_log_rec_t rec;
    bit found;
    next_record(tile, label, rec, found);
    if (!found) return;
    if (rec.code != code || rec.tile != rec_tile || rec.core != rec_core || rec.opcode != opcode)
    begin
      tb_error($sformatf("%s: record code %0d t%0d.c%0d opcode %h, expected %0d t%0d.c%0d %h",
                         label, rec.code, rec.tile, rec.core, rec.opcode, code, rec_tile,
                         rec_core, opcode));
    end
    if (!address_in(rec.address, addresses)) begin
      tb_error($sformatf("%s: record address %h is none of the %0d expected", label, rec.address,
                         addresses.size()));
    end
  endtask

  // Destination pools of graph copies

  task automatic expect_pool_top(aln_gaddr_t pool, int top, string label);
    aln_pool_desc_t desc;
    aln_cmd_rec rec;
    rec = cmd(int'(home_of(pool)), 0, OP_DESC_FLUSH, pool);
    run_direct(rec);
    desc = aln_pool_desc_t'(mem_line(pool));
    if (desc.top != 32'(top)) begin
      tb_error($sformatf("%s: destination pool top %0d, expected %0d", label, desc.top, top));
    end
  endtask

  // A chain of objects of one type, each pointing at the next
  function automatic aln_gaddr_t make_chain(int tile, int count, int bytes,
                                            output aln_gaddr_t types, ref aln_gaddr_t objects[$]);
    types = alloc(tile, TypeEntryBytes, 128);
    for (int w = 0; w < 16; w++) mem_write64(types + aln_gaddr_t'(8 * w), '0);
    mem_write64(types, 64'(bytes));
    mem_write64(types + 64, 64'b10);
    objects.delete();
    for (int i = 0; i < count; i++) objects.push_back(alloc(tile, bytes, 64));
    foreach (objects[i]) begin
      mem_write64(objects[i], 64'h0);
      mem_write64(objects[i] + 8, (i + 1 < count) ? 64'(objects[i+1]) : 64'h0);
      for (int w = 2; w < bytes / 8; w++) begin
        mem_write64(objects[i] + aln_gaddr_t'(8 * w), 64'h0bad_0000 + 64'(i * 16 + w));
      end
    end
    return objects[0];
  endfunction

  function automatic void small_graph_objects(aln_gaddr_t root, ref aln_gaddr_t objects[$]);
    objects.delete();
    objects.push_back(root);
    objects.push_back(aln_gaddr_t'(mem_read64(root + 8)));
    objects.push_back(aln_gaddr_t'(mem_read64(root + 16)));
  endfunction

  task automatic graph_case(string label, int core, aln_gaddr_t root, aln_gaddr_t pool,
                            aln_gaddr_t types, int pool_top, aln_status_e status,
                            aln_gaddr_t addresses[$]);
    aln_cmd_rec rec;
    rec = cmd(int'(home_of(root)), core, OP_GRAPH_COPY, root, 64'(pool), 64'(types), 64'd0);
    run_direct(rec);
    expect_status(rec, status, label);
    if (status == ST_EMPTY) begin
      expect_no_record(0, label);
      expect_no_record(1, label);
    end else begin
      expect_record_of(int'(home_of(root)), label, CodeGraph, addresses, int'(home_of(root)), core,
                       OP_GRAPH_COPY);
    end
    expect_pool_top(pool, pool_top, label);
  endtask

  task automatic test_graph_errors();
    aln_gaddr_t root;
    aln_gaddr_t types;
    aln_gaddr_t high;
    aln_gaddr_t pool;
    aln_gaddr_t far;
    aln_gaddr_t region;
    aln_gaddr_t limit;
    aln_gaddr_t objects[$];
    aln_gaddr_t addresses[$];
    aln_cmd_rec rec;
    clear_log_count(0);
    clear_log_count(1);

    // The copy is larger than the destination buffer
    root = make_small_graph(0, types, high);
    small_graph_objects(root, objects);
    pool = make_pool(1, 4, 2, 64);
    addresses = objects;
    graph_case("graph_errors size", 1, root, pool, types, 2, ST_GRAPH_SIZE, addresses);

    // The destination pool is empty, remote and local: no record at either end
    pool = make_pool(1, 4, 0, 4096);
    graph_case("graph_errors empty remote", 2, root, pool, types, 0, ST_EMPTY, addresses);
    pool = make_pool(0, 4, 0, 4096);
    graph_case("graph_errors empty local", 2, root, pool, types, 0, ST_EMPTY, addresses);

    // A pointer to another tile
    root = make_small_graph(0, types, high);
    small_graph_objects(root, objects);
    far = make_line(1);
    mem_write64(objects[1] + 16, 64'(far));
    addresses = objects;
    addresses.push_back(far);
    pool = make_pool(1, 4, 2, 4096);
    graph_case("graph_errors pointer off the tile", 3, root, pool, types, 2, ST_GRAPH_ADDR,
               addresses);

    // The output area of 2 KB (4 KB of scratch) is too small for 40 objects of 64 bytes
    root = make_chain(0, 40, 64, types, objects);
    pool = make_pool(1, 4, 2, 4096);
    priv_wr(0, PRIV_SCRATCH_SIZE, 64'd4096);
    addresses = objects;
    addresses.push_back(gaddr(0, ScratchBase));
    graph_case("graph_errors output area", 4, root, pool, types, 2, ST_GRAPH_SPACE, addresses);

    // No scratch at all, so even the root does not fit
    priv_wr(0, PRIV_SCRATCH_SIZE, 64'd0);
    root = make_small_graph(0, types, high);
    small_graph_objects(root, objects);
    addresses = objects;
    addresses.push_back(gaddr(0, ScratchBase));
    graph_case("graph_errors no scratch", 5, root, pool, types, 2, ST_GRAPH_SPACE, addresses);
    priv_wr(0, PRIV_SCRATCH_SIZE, ScratchBytes);

    // The same chain copies once the region is back
    root = make_chain(0, 40, 64, types, objects);
    rec = cmd(0, 4, OP_GRAPH_COPY, root, 64'(pool), 64'(types), 64'd0);
    run_direct(rec);
    expect_status(rec, ST_OK, "graph_errors chain after the region is back");
    if (rec.status == ST_OK) begin
      check_graph(root, rec.result0[47:0], int'(rec.result1), types, objects[0],
                  objects[$] + 64);
    end
    expect_no_record(0, "graph_errors chain after the region is back");

    // A pointer outside the windows of domain 1, whose one window holds the rest of the graph
    region = alloc(0, 64, 4096);
    pool = make_pool(0, 4, 2, 4096);
    root = make_small_graph(0, types, high);
    small_graph_objects(root, objects);
    limit = aln_gaddr_t'(64'(gaddr(0, next_free[0])) - 1);
    far = alloc(0, 64, 4096);
    for (int w = 0; w < 8; w++) mem_write64(far + aln_gaddr_t'(8 * w), '0);
    mem_write64(objects[1] + 16, 64'(far));
    set_domain_one(4, aln_rights_t'(AllRights), region, limit);
    addresses = objects;
    addresses.push_back(far);
    graph_case("graph_errors pointer off the windows", 6, root, pool, types, 2, ST_GRAPH_ADDR,
               addresses);

    // Domain 0 may copy it
    rec = cmd(0, 1, OP_GRAPH_COPY, root, 64'(pool), 64'(types), 64'd0);
    run_direct(rec);
    expect_status(rec, ST_OK, "graph_errors domain 0 copy");
    expect_no_record(0, "graph_errors domain 0 copy");
    board.records.delete();
  endtask

  // Packets put on a receive link by the testbench

  // The header's message type is set by the caller
  task automatic inject(int dst, int src, aln_route_hdr_t hdr, int vc, logic [511:0] body,
                        int body_bits, int extra_flits = 0);
    aln_flit_t flit;
    logic [1023:0] bits;
    int flits;
    flits = (32 + body_bits + FlitWidth - 1) / FlitWidth;
    hdr.dst_tile = aln_tile_t'(dst);
    hdr.src_tile = aln_tile_t'(src);
    hdr.flits = 9'(flits + extra_flits);
    bits = '0;
    bits[RouteHdrWidth-1:0] = hdr;
    bits[32+:512] = body;
    for (int i = 0; i < flits; i++) begin
      flit = '0;
      flit.data = bits[i*FlitWidth+:FlitWidth];
      flit.last = (i == flits - 1);
      flit.vc = aln_vc_e'(vc);
      g_inject_flits[dst].push_back(flit);
    end
    while (g_inject_flits[dst].size() > 0) cycles(1);
  endtask

  function automatic logic [511:0] result_body(int tile, int core, int slot, logic [5:0] opcode);
    logic [511:0] body;
    body = '0;
    body[63:0] = 64'h1111_2222_3333_4444;
    body[127:64] = 64'h5555_6666_7777_8888;
    body[131:128] = 4'(ST_OK);
    body[137:132] = opcode;
    body[141:138] = 4'(slot);
    body[145:142] = 4'(core);
    body[152:146] = 7'(tile);
    return body;
  endfunction

  function automatic logic [511:0] grant_body(int tile, int core, int slot, aln_gaddr_t dst_addr,
                                              aln_gaddr_t src_addr, int bytes);
    logic [511:0] body;
    body = '0;
    body[8:0] = 9'd5;
    body[9] = 1'b1;
    body[28:10] = 19'(bytes);
    body[38:29] = 10'(bytes);
    body[86:39] = dst_addr;
    body[134:87] = src_addr;
    body[138:135] = 4'(slot);
    body[142:139] = 4'(core);
    body[149:143] = 7'(tile);
    return body;
  endfunction

  function automatic logic [511:0] credit_body(int tile, int core);
    logic [511:0] body;
    body = '0;
    body[core] = 1'b1;
    body[15:9] = 7'(tile);
    return body;
  endfunction

  function automatic logic [511:0] cmd_body(int tile, int core, aln_opcode_e opcode,
                                            aln_gaddr_t handle, logic [63:0] operand0);
    logic [511:0] body;
    body = '0;
    body[3:0] = 4'd8;
    body[7:4] = 4'(core);
    body[14:8] = 7'(tile);
    body[239:176] = operand0;
    body[287:240] = handle;
    body[293:288] = 6'(opcode);
    return body;
  endfunction

  // A payload ring of 4 slots and two buffers that the reference model does not see
  function automatic aln_gaddr_t raw_payload_ring(int tile, int bytes, int buffers,
                                                  ref aln_gaddr_t owned[$]);
    aln_ring_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagPayload] = 1'b1;
    desc.elem_bytes = LengthWidth'(bytes);
    desc.slots_log2 = 5'd2;
    desc.ring_base = alloc(tile, 32);
    desc.pool_base = alloc(tile, 8 * buffers);
    desc.pool_capacity = 32'(buffers);
    desc.pool_top = 32'(buffers);
    desc.pool_high = 16'hffff;
    desc.queue_high = 16'hffff;
    for (int i = 0; i < 4; i++) mem_write64(desc.ring_base + aln_gaddr_t'(8 * i), '0);
    owned.delete();
    for (int i = 0; i < buffers; i++) begin
      owned.push_back(alloc(tile, bytes));
      mem_write64(desc.pool_base + aln_gaddr_t'(8 * i), 64'(owned[i]));
    end
    for (int w = 0; w < WordsPerLine; w++) begin
      mem_write64(handle + aln_gaddr_t'(8 * w), desc[64*w+:64]);
    end
    return handle;
  endfunction

  function automatic bit bytes_equal(aln_gaddr_t a, aln_gaddr_t b, int bytes);
    for (int i = 0; i < bytes; i++) begin
      if (mem_byte(a + aln_gaddr_t'(i)) != mem_byte(b + aln_gaddr_t'(i))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void fill(aln_gaddr_t addr, int bytes, byte unsigned value);
    for (int i = 0; i < bytes; i++) g_mem[addr + aln_gaddr_t'(i)] = value;
  endfunction

  function automatic bit all_bytes(aln_gaddr_t addr, int bytes, byte unsigned value);
    for (int i = 0; i < bytes; i++) if (mem_byte(addr + aln_gaddr_t'(i)) != value) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_bad_packets();
    aln_gaddr_t counter;
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_gaddr_t landing;
    aln_gaddr_t buffers[$];
    aln_gaddr_t addresses[$];
    aln_ring_desc_t desc;
    aln_log_rec_t record;
    aln_cmd_rec rec;
    aln_route_hdr_t hdr;
    bit found;
    int count;
    longint unsigned overflow;
    clear_log_count(0);
    clear_log_count(1);

    // A RESULT for a slot with nothing in flight
    hdr = '0;
    hdr.msg = MSG_RESULT;
    inject(1, 0, hdr, 1, result_body(1, 2, 3, 6'(OP_FETCH_ADD)), ResultBodyBits);
    next_record(1, "bad_packets result to an idle slot", record, found);
    if (found && (record.code != CodeBadPacket || record.address != '0 || record.core != 2
                  || !(record.tile inside {0, 1}) || record.opcode != 6'(OP_FETCH_ADD))) begin
      tb_error("bad_packets result to an idle slot: expected code 4, address 0, core 2, FETCH_ADD");
    end

    // A GRANT for a slot with nothing in flight: no DATA may follow
    source = alloc(1, 128);
    poke_random(source, 64);
    destination = alloc(0, 128);
    fill(destination, 128, 8'h5a);
    hdr = '0;
    hdr.msg = MSG_GRANT;
    inject(1, 0, hdr, 1, grant_body(1, 2, 4, destination, source, 64), GrantBodyBits);
    next_record(1, "bad_packets grant to an idle slot", record, found);
    if (found && (record.code != CodeBadPacket || record.address != '0 || record.core != 2
                  || !(record.tile inside {0, 1}))) begin
      tb_error("bad_packets grant to an idle slot: expected code 4, address 0, core 2");
    end
    expect_no_record(0, "bad_packets grant to an idle slot, initiator side");
    if (!all_bytes(destination, 128, 8'h5a)) begin
      tb_error("bad_packets grant to an idle slot: bytes arrived at the named destination");
    end

    // A CMD whose header promises one flit more than arrives
    counter = make_line(1, 64'd40);
    hdr = '0;
    hdr.msg = MSG_CMD;
    inject(1, 0, hdr, 0, cmd_body(0, 5, OP_FETCH_ADD, counter, 64'd7), CmdBodyBits, 1);
    addresses.delete();
    addresses.push_back(counter);
    expect_record_of(1, "bad_packets cut command", CodeBadPacket, addresses, 0, 5,
                     6'(OP_FETCH_ADD));
    expect_no_record(0, "bad_packets cut command, no credit back");

    // A CMD whose header counts one flit fewer than arrive. Its tail may be taken for a packet
    // of its own, so only the first record is checked.
    hdr = '0;
    hdr.msg = MSG_CMD;
    inject(1, 0, hdr, 0, cmd_body(0, 5, OP_FETCH_ADD, counter, 64'd9), CmdBodyBits, -1);
    next_record(1, "bad_packets long command", record, found, 1'b0);
    if (found && (record.code != CodeBadPacket || record.tile != 0)) begin
      tb_error("bad_packets long command: expected code 4 from tile 0");
    end
    read_status(1, count, overflow);
    log_count[1] = count;
    expect_no_record(0, "bad_packets long command, no credit back");
    rec = cmd(0, 5, OP_FETCH_ADD, counter, 64'd1);
    run_sync(rec);
    expect_status(rec, ST_OK, "bad_packets counter after the cut command");
    if (rec.result0 != 64'd40) begin
      tb_error($sformatf("bad_packets: counter read %0d after the cut command, expected 40",
                         rec.result0));
    end

    // A CREDIT that tile 1 never owed to core 2 of tile 0
    hdr = '0;
    hdr.msg = MSG_CREDIT;
    inject(0, 1, hdr, 1, credit_body(1, 2), CreditBodyBits);
    next_record(0, "bad_packets unexpected credit", record, found);
    if (found && (record.code != CodeBadPacket || record.address != '0 || record.tile != 1)) begin
      tb_error("bad_packets unexpected credit: expected code 4 from tile 1 with address 0");
    end
    for (int i = 0; i < 3; i++) begin
      rec = cmd(0, 2, OP_FETCH_ADD, counter, 64'd1);
      launch_async(rec);
    end
    wait_all_done();
    expect_no_record(0, "bad_packets commands after the unexpected credit");

    // A DATA packet of a remote ENQ moved 1 MB past its buffer
    ring = raw_payload_ring(1, 256, 2, buffers);
    source = alloc(0, 320) + 3;
    poke_random(source, 256);
    foreach (buffers[i]) fill(buffers[i] + 64'h10_0000, 256, 8'ha5);
    g_data_rewritten.delete();
    g_data_rewrite_tile = 0;
    g_data_shift = 64'h10_0000;
    g_data_rewrites = 1;
    rec = cmd(0, 1, OP_ENQ, ring, 64'(source), '0, '0, 256);
    run_direct(rec);
    expect_status(rec, ST_MEM_ERROR, "bad_packets enqueue data out of range");
    if (g_data_rewritten.size() != 1) begin
      tb_error($sformatf("bad_packets: %0d DATA heads rewritten, expected 1",
                         g_data_rewritten.size()));
    end else begin
      addresses.delete();
      addresses.push_back(g_data_rewritten[0]);
      expect_record_of(1, "bad_packets enqueue data out of range", CodeDataRange, addresses, 0,
                       1, 6'(OP_ENQ));
    end
    g_data_rewrites = 0;
    foreach (buffers[i]) begin
      if (!all_bytes(buffers[i] + 64'h10_0000, 256, 8'ha5)) begin
        tb_error("bad_packets: the dropped DATA packet was written");
      end
    end
    rec = cmd(0, 2, OP_DEQ_PTR, ring);
    run_direct(rec);
    expect_status(rec, ST_EMPTY, "bad_packets nothing published");
    run_direct(cmd(1, 0, OP_DESC_FLUSH, ring));
    desc = aln_ring_desc_t'(mem_line(ring));
    if (desc.pool_top != 32'd2 || desc.tail != 32'd0 || desc.pending != 32'd0) begin
      tb_error($sformatf("bad_packets: pool top %0d tail %0d pending %0d, expected 2 0 0",
                         desc.pool_top, desc.tail, desc.pending));
    end
    for (int i = 0; i < 2; i++) begin
      rec = cmd(0, 1, OP_ENQ, ring, 64'(source), '0, '0, 256);
      run_direct(rec);
      expect_status(rec, ST_OK, "bad_packets enqueue after the dropped packet");
      if (rec.status == ST_OK && !bytes_equal(aln_gaddr_t'(rec.result0), source, 256)) begin
        tb_error("bad_packets: element bytes differ from the source");
      end
    end
    expect_no_record(1, "bad_packets enqueues after the dropped packet");

    // The DATA packet of a remote DEQ moved past its destination
    destination = alloc(0, 320) + 5;
    fill(destination, 256, 8'h3c);
    landing = destination + 64'h10_0000;
    fill(landing, 256, 8'h3c);
    g_data_rewritten.delete();
    g_data_rewrite_tile = 1;
    g_data_rewrites = 1;
    rec = cmd(0, 3, OP_DEQ, ring, 64'(destination), '0, '0, 256);
    run_direct(rec);
    expect_status(rec, ST_MEM_ERROR, "bad_packets dequeue data out of range");
    if (g_data_rewritten.size() != 1) begin
      tb_error($sformatf("bad_packets: %0d DATA heads rewritten, expected 1",
                         g_data_rewritten.size()));
    end else begin
      addresses.delete();
      addresses.push_back(g_data_rewritten[0]);
      expect_record_of(0, "bad_packets dequeue data out of range", CodeDataRange, addresses, 0, 3,
                       6'(OP_DEQ));
    end
    g_data_rewrites = 0;
    if (!all_bytes(destination, 256, 8'h3c) || !all_bytes(landing, 256, 8'h3c)) begin
      tb_error("bad_packets: the dropped DATA packet of the dequeue was written");
    end

    // The element left the queue with its DEQ, and the other one is still there
    rec = cmd(0, 3, OP_DEQ, ring, 64'(destination), '0, '0, 256);
    run_direct(rec);
    expect_status(rec, ST_OK, "bad_packets dequeue after the dropped packet");
    if (rec.status == ST_OK && !bytes_equal(destination, source, 256)) begin
      tb_error("bad_packets: dequeued bytes differ from the source");
    end
    rec = cmd(0, 3, OP_DEQ_PTR, ring);
    run_direct(rec);
    expect_status(rec, ST_EMPTY, "bad_packets ring empty at the end");
    expect_no_record(0, "bad_packets end");
    expect_no_record(1, "bad_packets end");
    board.records.delete();
  endtask

  // Payload errors with their records: the record may be kept at either end of the transfer

  task automatic next_record_either(string label, output aln_log_rec_t rec, output int tile,
                                    output bit found);
    int count[2];
    longint unsigned overflow;
    int waited;
    found = 1'b0;
    tile = -1;
    waited = 0;
    do begin
      for (int t = 0; t < 2; t++) read_status(t, count[t], overflow);
      if (count[0] > log_count[0] || count[1] > log_count[1]) break;
      cycles(16);
      waited += 16;
    end while (waited < 4000);
    cycles(200);
    for (int t = 0; t < 2; t++) read_status(t, count[t], overflow);
    if (count[0] + count[1] != log_count[0] + log_count[1] + 1) begin
      tb_error($sformatf("%s: %0d and %0d records on tiles 0 and 1, expected one new", label,
                         count[0] - log_count[0], count[1] - log_count[1]));
    end
    for (int t = 0; t < 2; t++) begin
      if (!found && count[t] > log_count[t]) begin
        read_record(t, log_count[t], rec);
        tile = t;
        found = 1'b1;
        $display("%s: tile %0d record code %0d tile %0d core %0d opcode %h address %h", label, t,
                 rec.code, rec.tile, rec.core, rec.opcode, rec.address);
      end
      log_count[t] = count[t];
    end
    if (!found) tb_error($sformatf("%s: no new record", label));
  endtask

  // The packet's first byte lies in the failing line or at most 511 bytes before it
  task automatic expect_payload_record(string label, logic [3:0] code, aln_gaddr_t line,
                                       aln_gaddr_t low, aln_gaddr_t high, int rec_tile,
                                       int rec_core, logic [5:0] opcode);
    aln_log_rec_t rec;
    int tile;
    bit found;
    aln_gaddr_t first;
    next_record_either(label, rec, tile, found);
    if (!found) return;
    first = aln_gaddr_t'(rec.address);
    if (rec.code != code || rec.tile != rec_tile || rec.core != rec_core || rec.opcode != opcode)
    begin
      tb_error($sformatf("%s: record code %0d t%0d.c%0d opcode %h, expected %0d t%0d.c%0d %h",
                         label, rec.code, rec.tile, rec.core, rec.opcode, code, rec_tile,
                         rec_core, opcode));
    end
    if (first < low || first >= high || first > line + 63 || first + 512 <= line) begin
      tb_error($sformatf("%s: record address %h is not the first byte of a packet over line %h",
                         label, first, line));
    end
  endtask

  task automatic test_payload_records();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_gaddr_t line;
    aln_cmd_rec rec;
    clear_log_count(0);
    clear_log_count(1);
    ring = make_ring(1, 3, 1'b1, 2048, 4);

    // Source read error in the middle of a remote ENQ
    source = alloc(0, 2048 + 64) + 5;
    poke_random(source, 2048);
    line = line_of(source + 1100) << LineOffsetWidth;
    g_read_err[line_of(line)] = 1'b1;
    rec = cmd(0, 2, OP_ENQ, ring, 64'(source), '0, '0, 2048);
    run_sync(rec);
    g_read_err.delete();
    expect_status(rec, ST_MEM_ERROR, "payload_records source read");
    expect_payload_record("payload_records source read", 4'd5, line, source, source + 2048, 0, 2,
                          6'(OP_ENQ));

    // Destination write error in the middle of a remote DEQ
    run_sync(cmd(0, 3, OP_ENQ, ring, 64'(source), '0, '0, 2048));
    destination = alloc(0, 2048 + 64) + 9;
    line = line_of(destination + 1500) << LineOffsetWidth;
    g_write_err[line_of(line)] = 1'b1;
    rec = cmd(0, 4, OP_DEQ, ring, 64'(destination), '0, '0, 2048);
    run_sync(rec);
    g_write_err.delete();
    expect_status(rec, ST_MEM_ERROR, "payload_records destination write");
    expect_payload_record("payload_records destination write", 4'd6, line, destination,
                          destination + 2048, 0, 4, 6'(OP_DEQ));

    // The same two from the home tile's own cores
    source = alloc(1, 2048 + 64) + 11;
    poke_random(source, 2048);
    line = line_of(source + 300) << LineOffsetWidth;
    g_read_err[line_of(line)] = 1'b1;
    rec = cmd(1, 5, OP_ENQ, ring, 64'(source), '0, '0, 2048);
    run_sync(rec);
    g_read_err.delete();
    expect_status(rec, ST_MEM_ERROR, "payload_records local source read");
    expect_payload_record("payload_records local source read", 4'd5, line, source, source + 2048,
                          1, 5, 6'(OP_ENQ));
    run_sync(cmd(1, 6, OP_ENQ, ring, 64'(source), '0, '0, 2048));
    destination = alloc(1, 2048 + 64) + 13;
    line = line_of(destination + 1900) << LineOffsetWidth;
    g_write_err[line_of(line)] = 1'b1;
    rec = cmd(1, 7, OP_DEQ, ring, 64'(destination), '0, '0, 2048);
    run_sync(rec);
    g_write_err.delete();
    expect_status(rec, ST_MEM_ERROR, "payload_records local destination write");
    expect_payload_record("payload_records local destination write", 4'd6, line, destination,
                          destination + 2048, 1, 7, 6'(OP_DEQ));
    check_end("payload_records");
  endtask

  // Watermarks of a list queue and of its embedded pool

  function automatic void list_marks(aln_gaddr_t list, int low, int high, int queue_high,
                                     logic [3:0] armed, int core);
    aln_line_t line;
    line = model.rd_line(list);
    line[WordSixLsb+8+:4] = armed;
    line[WordSixLsb+12+:4] = 4'(core);
    line[WordSixLsb+16+:16] = 16'(low);
    line[WordSixLsb+32+:16] = 16'(high);
    line[WordSixLsb+48+:16] = 16'(queue_high);
    poke_line(list, line);
  endfunction

  task automatic expect_armed(aln_gaddr_t list, logic [3:0] armed, string label);
    aln_line_t line;
    aln_cmd_rec rec;
    rec = cmd(int'(home_of(list)), 0, OP_DESC_FLUSH, list);
    run_sync(rec);
    line = mem_line(list);
    if (line[WordSixLsb+8+:3] != armed[2:0]) begin
      tb_error($sformatf("list_watermarks %s: armed bits %b, expected %b", label,
                         line[WordSixLsb+8+:3], armed[2:0]));
    end
  endtask

  task automatic test_list_watermarks();
    aln_gaddr_t plist;
    aln_gaddr_t nlist;
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_gaddr_t nodes[$];
    logic [63:0] popped[$];
    aln_cmd_rec rec;
    take_over(0);

    // Payload list of 8 buffers: pool low 3, pool high 5, queue high 3, armed by use
    plist = make_list(0, 1'b1, 64, 8);
    list_marks(plist, 3, 5, 3, 4'b000, 6);
    source = alloc(1, 128) + 1;
    poke_random(source, 64);
    destination = alloc(1, 128) + 2;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 6; i++) run_sync(cmd(1, 3, OP_ENQ, plist, 64'(source), '0, '0, 64));
      expect_events(plist, 3 * pass + 2, $sformatf("queue high and pool low, pass %0d", pass));
      expect_armed(plist, 4'b010, $sformatf("after the enqueues, pass %0d", pass));
      for (int i = 0; i < 6; i++) begin
        run_sync(cmd(1, 4, OP_DEQ, plist, 64'(destination), '0, '0, 64));
      end
      expect_events(plist, 3 * pass + 3, $sformatf("pool high, pass %0d", pass));
      expect_armed(plist, 4'b101, $sformatf("after the dequeues, pass %0d", pass));
    end

    // The embedded pool alone, through POOL_POP and POOL_PUSH from the other tile
    for (int i = 0; i < 6; i++) begin
      rec = cmd(1, 5, OP_POOL_POP, plist);
      run_sync(rec);
      popped.push_back(rec.result0);
    end
    expect_events(plist, 7, "pool low by POOL_POP");
    for (int i = 0; i < 6; i++) run_sync(cmd(1, 5, OP_POOL_PUSH, plist, popped.pop_back()));
    expect_events(plist, 8, "pool high by POOL_PUSH");
    expect_armed(plist, 4'b101, "after the pool round trip");

    // Pointer-only list from both tiles, queue high 4, armed from the start
    nlist = make_list(0, 1'b0, 8, 0);
    list_marks(nlist, 0, 16'hffff, 4, 4'b111, 6);
    for (int i = 0; i < 14; i++) nodes.push_back(make_node(0));
    for (int i = 0; i < 7; i++) run_sync(cmd(i % 2, 1, OP_ENQ_PTR, nlist, 64'(nodes[i])));
    expect_events(nlist, 1, "pointer list queue high");
    for (int i = 0; i < 6; i++) run_sync(cmd((i + 1) % 2, 2, OP_DEQ_PTR, nlist));
    expect_events(nlist, 1, "pointer list back inside");
    for (int i = 7; i < 13; i++) run_sync(cmd(i % 2, 1, OP_ENQ_PTR, nlist, 64'(nodes[i])));
    expect_events(nlist, 2, "pointer list queue high again");
    for (int i = 0; i < 7; i++) run_sync(cmd(i % 2, 2, OP_DEQ_PTR, nlist));
    expect_events(nlist, 2, "pointer list drained");
    check_end("list_watermarks");
  endtask

  // Error log refilled after a clear, so that its storage is reused past its last entry

  task automatic test_log_refill();
    aln_gaddr_t counter;
    aln_gaddr_t region;
    aln_gaddr_t foreign;
    aln_gaddr_t handles[$];
    aln_log_rec_t rec;
    aln_cmd_rec cmd_rec;
    int count;
    longint unsigned overflow;
    clear_log_count(0);
    for (int round = 0; round < 4; round++) begin
      handles.delete();
      for (int i = 0; i < 11; i++) begin
        counter = raw_line(0);
        handles.push_back(counter);
        cmd_rec = cmd(0, i % LocalCores, aln_opcode_e'(UnusedOpcode), counter);
        run_direct(cmd_rec);
        expect_status(cmd_rec, ST_BAD_OP, $sformatf("log_refill round %0d", round));
      end
      cycles(200);
      read_status(0, count, overflow);
      if (count != 11 || overflow != 0) begin
        tb_error($sformatf("log_refill round %0d: %0d records and %0d lost, expected 11 and 0",
                           round, count, overflow));
      end
      for (int i = 0; i < 11 && i < count; i++) begin
        read_record(0, i, rec);
        if (rec.code != 4'd8 || rec.address != 64'(handles[i]) || rec.core != i % LocalCores
            || rec.opcode != UnusedOpcode) begin
          tb_error($sformatf("log_refill round %0d: record %0d code %0d core %0d address %h", round,
                             i, rec.code, rec.core, rec.address));
        end
      end
      clear_log(0);
      read_status(0, count, overflow);
      if (count != 0) tb_error($sformatf("log_refill: %0d records after ERR_CLEAR", count));
    end

    // Errors from the launch checks, the admission check and the opcode check of tile 0 at once,
    // cores 4 to 7 in domain 1 with one window
    region = alloc(0, 4096, 4096);
    foreign = raw_line(0);
    set_domain_one(4, aln_rights_t'(AllRights), region, region + 4095);
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          burst_errors(tile, core, foreign, region);
        join_none
      end
    end
    wait fork;
    cycles(400);
    read_status(0, count, overflow);
    if (count != 16 || count + overflow != 3 * 4 * BurstRounds) begin
      tb_error($sformatf("log_refill burst: %0d records and %0d lost, expected 16 and %0d", count,
                         overflow, 3 * 4 * BurstRounds - 16));
    end
    for (int i = 0; i < count && i < 16; i++) begin
      read_record(0, i, rec);
      if (!(rec.code inside {4'd2, 4'd3, 4'd8})) begin
        tb_error($sformatf("log_refill burst: record %0d has code %0d", i, rec.code));
      end
    end
    read_status(1, count, overflow);
    if (count != 0) tb_error($sformatf("log_refill burst: %0d records on tile 1", count));
    clear_log(0);
    board.records.delete();
  endtask

  // Cores 0 to 3 of tile 0 send an unused opcode, cores 4 to 7 of tile 0 launch an ENQ whose
  // source is outside their windows, and cores 4 to 7 of tile 1 touch a line of tile 0 outside them
  task automatic burst_errors(int tile, int core, aln_gaddr_t foreign, aln_gaddr_t region);
    aln_cmd_rec rec;
    logic [1:0] resp;
    if (tile == 1 && core < 4) return;
    for (int i = 0; i < BurstRounds; i++) begin
      if (tile == 0 && core < 4) begin
        rec = cmd(0, core, aln_opcode_e'(UnusedOpcode), foreign);
        run_direct(rec);
        expect_status(rec, ST_BAD_OP, "log_refill burst");
      end else if (tile == 0) begin
        rec = cmd(0, core, OP_ENQ, region, 64'(foreign), '0, '0, 64);
        launch_raw(rec, 1'b0, 0, resp);
        if (resp != RESP_SLVERR) begin
          tb_error($sformatf("log_refill burst: refused launch answered %0d", resp));
        end
      end else begin
        rec = cmd(1, core, OP_FETCH_ADD, foreign, 64'd1);
        run_direct(rec);
        expect_status(rec, ST_DENIED, "log_refill burst");
      end
    end
  endtask

  // The router side of a link reset alone, idle and then under a DATA packet

  task automatic test_partner_reset();
    aln_gaddr_t ring;
    aln_gaddr_t source;
    aln_gaddr_t buffers[$];
    aln_log_rec_t rec;
    aln_cmd_rec enq;
    logic [1:0] resp;
    bit found;
    clear_log_count(0);
    clear_log_count(1);

    // Idle link of each tile, then traffic both ways and every credit back
    for (int t = 0; t < 2; t++) begin
      cycles(50);
      router_up[t] = 1'b0;
      cycles(20);
      router_up[t] = 1'b1;
      cycles(50);
      link_traffic_and_credits($sformatf("partner_reset idle link %0d", t));
    end
    expect_no_record(0, "partner_reset idle");
    expect_no_record(1, "partner_reset idle");

    // A 4 KB ENQ from tile 0 whose first DATA packet is cut when tile 0's router side resets
    ring = raw_payload_ring(1, 4096, 2, buffers);
    source = alloc(0, 4096 + 64);
    poke_random(source, 4096);
    g_data_rewritten.delete();
    g_data_rewrite_tile = 0;
    g_data_shift = 0;
    g_data_rewrites = 1;
    // One-cycle hops, so that the head is routed and the packet open when the link goes down
    g_hop_max = 1;
    enq = cmd(0, 6, OP_ENQ, ring, 64'(source), '0, '0, 4096);
    launch_raw(enq, 1'b1, 0, resp);
    while (g_data_rewritten.size() == 0) cycles(1);
    cycles(3);
    router_up[0] = 1'b0;
    cycles(20);
    router_up[0] = 1'b1;
    g_hop_max = 12;

    // Later packets of the broken transfer may be logged too, so only the first record is checked
    next_record(1, "partner_reset cut DATA packet", rec, found, 1'b0);
    if (found && (rec.code != CodeBadPacket || rec.tile != 0 || rec.address != '0)) begin
      tb_error($sformatf("partner_reset: record code %0d from tile %0d address %h, expected %s",
                         rec.code, rec.tile, rec.address, "code 4 from tile 0 with address 0"));
    end

    // The command may be lost, so its tag is given back and the ring is not used again
    cycles(3000);
    forget_tag(0, 6, 0);
    check_link_credits("partner_reset after the cut packet");

    // The same from the receiving side: tile 1's router side resets while the packet arrives.
    // What the broken transfer then does is not stated, so only the link is checked.
    ring = raw_payload_ring(1, 4096, 2, buffers);
    g_data_rewritten.delete();
    g_data_rewrites = 1;
    g_hop_max = 1;
    enq = cmd(0, 5, OP_ENQ, ring, 64'(source), '0, '0, 4096);
    launch_raw(enq, 1'b1, 1, resp);
    while (g_data_rewritten.size() == 0) cycles(1);
    cycles(4);
    router_up[1] = 1'b0;
    cycles(20);
    router_up[1] = 1'b1;
    g_hop_max = 12;
    cycles(3000);
    forget_tag(0, 5, 1);
    check_link_credits("partner_reset after the receiver's link reset");
    board.records.delete();
  endtask

  // Objects whose addresses fold to one visited-table set under either a plain index or the
  // hash fold of the specification, so that a set fills and keys go to the hash

  task automatic test_graph_set_full();
    aln_gaddr_t types;
    aln_gaddr_t objects[$];
    aln_gaddr_t pool;
    aln_cmd_rec rec;
    aln_gaddr_t dense;
    longint unsigned stride[2] = '{64'h80_0000, 64'h80_0008};
    clear_log_count(0);
    clear_log_count(1);
    for (int tile = 0; tile < 2; tile++) begin
      objects.delete();

      // Type 0 is a 32-byte object with two pointers, type 1 a 256-byte object of pointers
      types = alloc(tile, 2 * TypeEntryBytes, 128);
      for (int w = 0; w < 32; w++) mem_write64(types + aln_gaddr_t'(8 * w), '0);
      mem_write64(types, 64'd32);
      mem_write64(types + 64, 64'b0110);
      mem_write64(types + TypeEntryBytes, 64'd256);
      mem_write64(types + TypeEntryBytes + 64, 64'hffff_fffe);
      for (int group = 0; group < 2; group++) begin
        for (int k = 0; k < 8; k++) begin
          objects.push_back(gaddr(tile, 64'h2000_0000 + 64'(group) * 64'h40_0000
                                  + 64'(k) * stride[group]));
        end
      end

      // A third group folds to the last hash slot, so that its probes wrap to slot 0
      for (int k = 1; k <= 8; k++) begin
        objects.push_back(gaddr(tile, (64'(k) << 23) | (64'(15'h7fff ^ 15'(k)) << 3)));
      end
      foreach (objects[i]) begin
        mem_write64(objects[i], 64'h0);
        mem_write64(objects[i] + 8, (i + 1 < objects.size()) ? 64'(objects[i+1]) : 64'h0);
        mem_write64(objects[i] + 16, 64'(objects[(i * 5) % objects.size()]));
        mem_write64(objects[i] + 24, 64'h5e70_0000 + 64'(i));
      end
      dense = alloc(tile, 256, 64);
      mem_write64(dense, 64'h1);
      for (int w = 1; w < 32; w++) begin
        mem_write64(dense + aln_gaddr_t'(8 * w), 64'(objects[(w * 7) % objects.size()]));
      end
      pool = make_pool(1 - tile, 2, 1, 4096);
      rec = cmd(tile, 2, OP_GRAPH_COPY, dense, 64'(pool), 64'(types), 64'd0);
      run_direct(rec);
      expect_status(rec, ST_OK, "graph_set_full");
      if (rec.status == ST_OK) begin
        check_graph(dense, rec.result0[47:0], int'(rec.result1), types, gaddr(tile, 0),
                    gaddr(tile, 64'h3000_0000));
        if (rec.result1 != 64'(256 + 32 * objects.size())) begin
          tb_error($sformatf("graph_set_full: %0d bytes used, expected %0d", rec.result1,
                             256 + 32 * objects.size()));
        end
      end
    end
    expect_no_record(0, "graph_set_full");
    expect_no_record(1, "graph_set_full");
    board.records.delete();
  endtask

  // Held status reads that start below SYNC_STATUS

  task automatic burst_below(int core, int first_offset, int beats, logic [63:0] value);
    aln_gaddr_t ring;
    aln_cmd_rec rec;
    logic [63:0] data[$];
    logic [1:0] resp;
    longint unsigned enqueued;
    longint unsigned returned;
    int status_beat;
    string label;
    label = $sformatf("status_burst from %h", first_offset);
    ring = raw_ring(0, 2, 4);
    rec = cmd(0, core, OP_DEQ_PTR, ring, '0, '0, '0, 0, 4000);
    launch_raw(rec, 1'b0, 0, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("%s: launch answered %0d", label, resp));
    enqueued = 0;
    fork
      begin
        cycles(300);
        enqueued = g_cycle;
        run_direct(cmd(1, core, OP_ENQ_PTR, ring, value));
      end
      begin
        drivers[0].read(core * 16 + 1, drivers[0].page_addr(core, 12'(first_offset)), beats, 1'b0,
                        data, resp);
        returned = g_cycle;
      end
    join
    drivers[0].sync_rec[core] = null;
    status_beat = (int'(PG_SYNC_STATUS) - first_offset) / 8;
    $display("%s: waking enqueue at %0d, read back at %0d", label, enqueued, returned);
    if (enqueued == 0 || returned < enqueued) begin
      tb_error($sformatf("%s: the read returned at %0d, before the waking enqueue at %0d", label,
                         returned, enqueued));
    end
    if (resp != RESP_OKAY || data.size() != beats) begin
      tb_error($sformatf("%s: answered %0d with %0d beats", label, resp, data.size()));
      return;
    end
    for (int b = 0; b < status_beat; b++) begin
      if (data[b] != '0) begin
        tb_error($sformatf("%s: beat %0d reads %h, expected 0", label, b, data[b]));
      end
    end
    if (!data[status_beat][63] || data[status_beat][13:8] != 6'(OP_DEQ_PTR)
        || data[status_beat][3:0] != 4'(ST_OK)) begin
      tb_error($sformatf("%s: status beat %h, expected valid DEQ_PTR OK", label,
                         data[status_beat]));
    end
    if (status_beat + 1 < beats && data[status_beat+1] != value) begin
      tb_error($sformatf("%s: result 0 %h, expected %h", label, data[status_beat+1], value));
    end
  endtask

  task automatic test_status_burst();
    logic [63:0] data[$];
    logic [1:0] resp;
    burst_below(3, int'(PG_SYNC_STATUS) - 8, 3, 64'h5151);
    burst_below(4, int'(PG_SYNC_STATUS) - 16, 4, 64'h5252);

    // With the command completed, the slot is free and a read answers at once with valid=0
    drivers[0].read(8'h31, drivers[0].page_addr(3, PG_SYNC_STATUS), 1, 1'b0, data, resp);
    if (resp != RESP_OKAY || data[0][63]) begin
      tb_error($sformatf("status_burst: idle status read answered %0d valid %0d", resp,
                         data[0][63]));
    end
    board.records.delete();
  endtask

  // Slow ports everywhere, so that the engines' queues fill

  task automatic bp_stream(int tile, int core, aln_gaddr_t ring, aln_gaddr_t counter,
                           aln_gaddr_t ptr_ring, int rounds);
    aln_gaddr_t source;
    aln_gaddr_t destination;
    aln_cmd_rec rec;
    int bytes;
    source = alloc(tile, 4096 + 64) + aln_gaddr_t'(core);
    poke_random(source, 4096);
    destination = alloc(tile, 4096 + 64) + aln_gaddr_t'(core + 1);
    for (int i = 0; i < rounds; i++) begin
      bytes = (i % 3 == 0) ? 2048 : (i % 3 == 1) ? 128 : 700;
      rec = cmd(tile, core, OP_ENQ, ring, 64'(source), '0, '0, bytes);
      launch_async(rec);
      rec = cmd(tile, core, OP_FETCH_ADD, counter, 64'(i + 1));
      launch_async(rec);
      rec = cmd(tile, core, OP_ENQ_PTR, ptr_ring, 64'(tile * 1000 + core * 100 + i + 1));
      launch_async(rec);
      rec = cmd(tile, core, OP_DEQ_PTR, ptr_ring);
      launch_async(rec);
      rec = cmd(tile, core, OP_DEQ, ring, 64'(destination), '0, '0, 2048);
      if (i % 4 == 3) run_sync(rec);
      else launch_async(rec);
    end
  endtask

  task automatic test_backpressure();
    aln_gaddr_t ring[2][LocalCores];
    aln_gaddr_t ptr_ring[2][LocalCores];
    aln_gaddr_t counter[2];
    aln_gaddr_t roots[2];
    aln_gaddr_t types[2];
    aln_gaddr_t pools[2];
    aln_gaddr_t objects[2][$];
    aln_cmd_rec copies[2];
    g_ready_percent = 12;
    g_credit_percent = 20;
    g_bresp_percent = 50;
    g_hop_max = 40;

    // Each core has rings of its own on the tile across or its own, so that the scoreboard
    // has little to search, and the counters are shared
    for (int t = 0; t < 2; t++) begin
      counter[t] = make_line(t);
      for (int c = 0; c < LocalCores; c++) begin
        ring[t][c] = make_ring((t + c) % 2, 3, 1'b1, 2048, 6);
        ptr_ring[t][c] = make_ring((t + c + 1) % 2, 3, 1'b0, 8, 0);
      end
    end
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          bp_stream(tile, core, ring[tile][core], counter[core % 2], ptr_ring[tile][core], 4);
        join_none
      end
    end
    wait fork;
    wait_all_done(2000000);
    check_end("backpressure");

    // Crossed graph copies on the slow ports
    for (int home = 0; home < 2; home++) begin
      aln_gaddr_t chain[$];
      aln_gaddr_t table_addr;
      roots[home] = make_chain(home, 48, 64, table_addr, chain);
      types[home] = table_addr;
      objects[home] = chain;
      pools[home] = make_pool(1 - home, 2, 1, 4096);
    end
    for (int home = 0; home < 2; home++) begin
      automatic int h = home;
      fork
        begin
          copies[h] = cmd(h, 7, OP_GRAPH_COPY, roots[h], 64'(pools[h]), 64'(types[h]), 64'd1);
          run_direct(copies[h]);
        end
      join_none
    end
    wait fork;
    for (int home = 0; home < 2; home++) begin
      expect_status(copies[home], ST_OK, "backpressure graph copy");
      if (copies[home].status == ST_OK) begin
        check_graph(roots[home], copies[home].result0[47:0], int'(copies[home].result1),
                    types[home], objects[home][0], objects[home][$] + 64);
      end
    end
    board.records.delete();
    g_ready_percent = 80;
    g_credit_percent = 100;
    g_bresp_percent = 100;
    g_hop_max = 12;
  endtask

  // Registration with the dispatch of the top-level tests

  class aln_error_group extends aln_test_group;
    virtual function bit owns(string name);
      return name inside {"graph_errors", "bad_packets", "payload_records", "list_watermarks",
                          "backpressure", "log_refill", "partner_reset", "graph_set_full",
                          "status_burst"};
    endfunction

    virtual task run_test(string name);
      case (name)
        "graph_errors": test_graph_errors();
        "bad_packets": test_bad_packets();
        "payload_records": test_payload_records();
        "list_watermarks": test_list_watermarks();
        "backpressure": test_backpressure();
        "log_refill": test_log_refill();
        "partner_reset": test_partner_reset();
        "graph_set_full": test_graph_set_full();
        "status_burst": test_status_burst();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
    endtask
  endclass

  function automatic bit register_group();
    aln_error_group group;
    group = new();
    test_groups.push_back(group);
    return 1'b1;
  endfunction

  bit registered = register_group();

endpackage
