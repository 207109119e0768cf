// Testbench state shared by the models, the reference model and the scoreboard
package aln_tb_pkg;
  import aln_pkg::*;

  // Backing store of every tile, keyed by global address
  byte unsigned g_mem[aln_gaddr_t];

  // Injected memory errors, keyed by global line address (address >> 6)
  bit g_read_err[aln_gaddr_t];
  bit g_write_err[aln_gaddr_t];
  // Write beats that met an injected error, per line, so a test can count attempts
  int g_write_err_hits[aln_gaddr_t];

  // Lines that cores hold dirty in their L2, keyed by global line address
  logic [LineBits-1:0] g_l2_dirty[aln_gaddr_t];

  // Model knobs
  int g_mem_fixed_latency = 0;
  int g_mem_min_latency = 2;
  int g_mem_max_latency = 40;
  // Read latency in cycles of chosen lines, keyed by global line address, in place of the others
  int g_line_latency[aln_gaddr_t];
  int g_ready_percent = 80;
  int g_hop_max = 12;
  // Seed of the mesh's own stream of hop latencies from +hop_seed, 0 draws them with the rest
  int g_hop_seed = 0;
  // Percent of cycles in which the mesh returns a waiting credit and the memory offers a write
  // response, and the most idle cycles a core waits before it raises a valid
  int g_credit_percent = 100;
  int g_bresp_percent = 100;
  int g_valid_delay_max = 0;
  // Port models of a tile held back by a test: the memory takes no request and answers nothing
  // or answers no write, the L2 acknowledges nothing, the cores take no read data or write
  // response, and the mesh delivers nothing to the tile
  bit g_mem_hold[128];
  bit g_bresp_hold[128];
  bit g_l2_hold[128];
  bit g_core_hold[128];
  bit g_mesh_hold[128];
  // Link credit classes whose return the mesh holds back from a tile, one bit per class
  bit [2:0] g_credit_hold[128];
  // Seed of the port models' random streams from +seed, 0 keeps the simulator's own
  int g_seed = 0;
  longint unsigned g_cycle;
  int g_errors = 0;
  int g_num_tiles = 2;
  // Link credits that the mesh model holds for each tile and class, as tile * 4 + class
  int g_link_credits[int];

  // Packets that a test hands to the mesh for a tile's receive link, whole packets in order
  aln_flit_t g_inject_flits[int][$];
  // The next g_data_rewrites DATA heads sent by tile g_data_rewrite_tile get g_data_shift added to
  // their destination address, and the rewritten addresses are kept in order
  int g_data_rewrites = 0;
  int g_data_rewrite_tile = 0;
  longint unsigned g_data_shift = 0;
  aln_gaddr_t g_data_rewritten[$];
  // Request-class credits the mesh still returns to tile g_request_cap_tile, no limit while
  // negative, and per tile whether its last request-class flit left a CMD open
  int g_request_credit_cap = -1;
  int g_request_cap_tile = 0;
  bit g_cmd_open[128];
  // Buffer grants (GRANTs of 0 bytes) seen on the link, as the home tile and the body's xfer_id
  int g_buffer_grant_tile[$];
  int g_buffer_grant_xfer[$];
  // DATA packets of 0 bytes (length notices and failed last packets) the tiles sent
  int g_empty_data_seen = 0;
  // Chunk GRANTs (GRANTs with bytes) toward tile g_grant_divert_tile are kept here, whole packets
  // in order, instead of being delivered while g_grant_divert is set
  bit g_grant_divert = 1'b0;
  int g_grant_divert_tile = 0;
  aln_flit_t g_grant_diverted[$];
  // Head flits of the DATA packets the tiles sent while g_log_data_heads is set, with the sending
  // tile, and the DATA packets routed toward each tile
  bit g_log_data_heads = 1'b0;
  aln_flit_t g_data_heads[$];
  int g_data_head_tile[$];
  int g_bulk_routed[int];
  // Cycle in which the mesh took each logged DATA head from its tile, and the heads of the DATA
  // packets delivered to each tile with their cycle, while g_log_data_heads is set
  longint unsigned g_data_head_cycle[$];
  aln_flit_t g_bulk_delivered[$];
  int g_bulk_delivered_tile[$];
  longint unsigned g_bulk_delivered_cycle[$];
  // Bulk flits toward a tile wait in the mesh while its bit is set
  bit g_bulk_hold[128];

  // Tiles that a test's model plays. Packets toward them are kept here whole, in the order they
  // left their tiles, and the senders get their credits back.
  bit g_model_tile[128];
  aln_flit_t g_model_flits[int][$];

  // Write responses that the memory models gave while g_log_write_answers is set
  typedef struct {
    aln_gaddr_t addr;
    int beats;
    logic [1:0] resp;
    longint unsigned cycle;
  } aln_write_answer_t;

  bit g_log_write_answers = 1'b0;
  aln_write_answer_t g_write_answers[$];
  // Write response latency in cycles of chosen lines, keyed by global line address
  int g_write_line_latency[aln_gaddr_t];

  // Address handshakes that the memory models took, and last read beats that the engines took,
  // while g_log_port is set
  typedef struct {
    int tile;
    aln_gaddr_t addr;
    int beats;
    int id;
    longint unsigned cycle;
  } aln_port_event_t;

  bit g_log_port = 1'b0;
  aln_port_event_t g_ar_log[$];
  aln_port_event_t g_aw_log[$];
  aln_port_event_t g_r_log[$];
  // A burst that covers one of these 8-byte words (global address >> 3) gets no write response,
  // or no read data, until the test deletes the word
  bit g_bresp_hold_word[aln_gaddr_t];
  bit g_rdata_hold_word[aln_gaddr_t];

  function automatic aln_gaddr_t gaddr(int tile, longint unsigned offset);
    aln_gaddr_t addr;
    addr = '0;
    addr[HomeTileLsb+:TileWidth] = aln_tile_t'(tile);
    addr[MemAddrWidth-1:0] = aln_maddr_t'(offset);
    return addr;
  endfunction

  function automatic aln_gaddr_t line_of(aln_gaddr_t addr);
    return addr >> LineOffsetWidth;
  endfunction

  function automatic bit range_hits(ref bit err[aln_gaddr_t], input aln_gaddr_t addr,
                                    input longint unsigned bytes);
    aln_gaddr_t first;
    aln_gaddr_t last;
    if (bytes == 0) return 1'b0;
    first = line_of(addr);
    last = line_of(addr + aln_gaddr_t'(bytes - 1));
    for (aln_gaddr_t line = first; line <= last; line++) begin
      if (err.exists(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic byte unsigned mem_byte(aln_gaddr_t addr);
    return g_mem.exists(addr) ? g_mem[addr] : 8'h00;
  endfunction

  function automatic logic [63:0] mem_read64(aln_gaddr_t addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = mem_byte(addr + aln_gaddr_t'(i));
    return value;
  endfunction

  function automatic void mem_write64(aln_gaddr_t addr, logic [63:0] value);
    for (int i = 0; i < 8; i++) g_mem[addr + aln_gaddr_t'(i)] = value[8*i+:8];
  endfunction

  // Per-command launch and completion lines with +verbose. Callers on a per-command path test
  // g_verbose first, so that the line is not formatted when nobody prints it.
  bit g_verbose = 1'b0;

  function automatic void note(string text);
    if (g_verbose) $display("[%0d] %s", g_cycle, text);
  endfunction

  // Self-tests of the checkers set g_quiet to see refusals without failing the run
  bit g_quiet = 1'b0;
  int g_refusals = 0;

  function automatic void tb_error(string text);
    if (g_quiet) begin
      g_refusals++;
      return;
    end
    g_errors++;
    $error("%s", text);
  endfunction

  // One command as launched by a core and as seen to complete
  class aln_cmd_rec;
    int id;
    int epoch;
    int tile;
    int core;
    aln_opcode_e opcode;
    aln_gaddr_t handle;
    logic [63:0] operand0;
    logic [63:0] operand1;
    logic [63:0] operand2;
    int length;
    int wait_budget;
    bit async;
    int tag;
    longint unsigned launch_time;
    longint unsigned complete_time;
    bit launched;
    bit done;
    aln_status_e status;
    logic [63:0] result0;
    logic [63:0] result1;
    // Injected errors as they stood at launch, because scoring runs after the test clears them
    bit read_err[aln_gaddr_t];
    bit write_err[aln_gaddr_t];
    // Model bookkeeping during linearization
    aln_gaddr_t model_buffer;
    int model_bytes;
    bit model_error;

    function string describe();
      return $sformatf("cmd%0d t%0d.c%0d %s h=%h op0=%h len=%0d %s", id, tile, core, opcode.name(),
                       handle, operand0, length, async ? "async" : "sync");
    endfunction
  endclass

  // Outcome of applying one event to the model
  typedef enum int {
    OUT_COMPLETE,
    OUT_SECOND,
    OUT_PARK,
    OUT_REFUSE
  } aln_outcome_e;

  typedef struct {
    aln_gaddr_t addr;
    bit existed;
    byte unsigned value;
  } aln_undo_t;

  // Transaction-level model of the engines of every tile: memory image, rights and the
  // semantics of each command. The scoreboard drives it one event at a time.
  class aln_ref_model;
    byte unsigned image[aln_gaddr_t];
    bit no_compare[aln_gaddr_t];
    // Handles faulted since the last adoption, whose written-back line may have moved further
    bit faulted_since[aln_gaddr_t];
    // Set by tests whose timing leaves open which operations ran before a fault showed
    bit open_faulted_pools;
    aln_undo_t undo_log[$];
    // Set for one first phase that runs on the line as it was before the handle's fault
    bit decide_unfaulted;

    // Windows as programmed (identical on every tile) and core domains per tile
    aln_window_t windows[int][$];
    int core_domain[int];

    function void preload64(aln_gaddr_t addr, logic [63:0] value);
      for (int i = 0; i < 8; i++) image[addr + aln_gaddr_t'(i)] = value[8*i+:8];
    endfunction

    function void preload_byte(aln_gaddr_t addr, byte unsigned value);
      image[addr] = value;
    endfunction

    function void mask(aln_gaddr_t addr, int bytes);
      for (int i = 0; i < bytes; i++) no_compare[addr + aln_gaddr_t'(i)] = 1'b1;
    endfunction

    function byte unsigned rd8(aln_gaddr_t addr);
      return image.exists(addr) ? image[addr] : 8'h00;
    endfunction

    function void wr8(aln_gaddr_t addr, byte unsigned value);
      aln_undo_t entry;
      entry.addr = addr;
      entry.existed = image.exists(addr);
      entry.value = entry.existed ? image[addr] : 8'h00;
      undo_log.push_back(entry);
      image[addr] = value;
    endfunction

    function logic [63:0] rd64(aln_gaddr_t addr);
      logic [63:0] value;
      for (int i = 0; i < 8; i++) value[8*i+:8] = rd8(addr + aln_gaddr_t'(i));
      return value;
    endfunction

    function void wr64(aln_gaddr_t addr, logic [63:0] value);
      for (int i = 0; i < 8; i++) wr8(addr + aln_gaddr_t'(i), value[8*i+:8]);
    endfunction

    function aln_line_t rd_line(aln_gaddr_t handle);
      aln_line_t line;
      for (int w = 0; w < WordsPerLine; w++) line[64*w+:64] = rd64(handle + aln_gaddr_t'(8 * w));
      return line;
    endfunction

    function void wr_line(aln_gaddr_t handle, aln_line_t line);
      for (int w = 0; w < WordsPerLine; w++) wr64(handle + aln_gaddr_t'(8 * w), line[64*w+:64]);
    endfunction

    function int undo_mark();
      return undo_log.size();
    endfunction

    function void undo_to(int mark);
      aln_undo_t entry;
      while (undo_log.size() > mark) begin
        entry = undo_log.pop_back();
        if (entry.existed) image[entry.addr] = entry.value;
        else image.delete(entry.addr);
      end
    endfunction

    // Faulted flags live beside the image at a pseudo address so that undo covers them
    function aln_gaddr_t fault_key(aln_gaddr_t handle);
      return handle | (aln_gaddr_t'(1) << 47);
    endfunction

    function bit faulted(aln_gaddr_t handle);
      return rd8(fault_key(handle)) != 0;
    endfunction

    function void set_fault(aln_gaddr_t handle, bit value);
      if (value) faulted_since[handle] = 1'b1;
      wr8(fault_key(handle), 8'(value));
      no_compare[fault_key(handle)] = 1'b1;
    endfunction

    function void add_window(int domain, aln_gaddr_t base, aln_gaddr_t limit, aln_rights_t rights);
      aln_window_t window;
      window.base = base;
      window.limit = limit;
      window.rights = rights;
      windows[domain].push_back(window);
    endfunction

    function int domain_of(int tile, int core);
      return core_domain.exists(tile * CoreSlots + core) ? core_domain[tile * CoreSlots + core] : 0;
    endfunction

    function bit allowed(int domain, aln_gaddr_t addr, longint unsigned bytes, aln_rights_t need);
      if (!windows.exists(domain)) return 1'b0;
      for (int i = 0; i < windows[domain].size(); i++) begin
        aln_window_t w;
        w = windows[domain][i];
        if (w.limit < w.base) continue;
        if (w.base <= addr && addr + aln_gaddr_t'(bytes) - 1 <= w.limit
            && (w.rights & need) == need) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Launch-time buffer check at the initiator; 1 means the launch must be refused
    function bit launch_refused(aln_cmd_rec rec);
      aln_rights_t need;
      int domain;
      need = '0;
      domain = domain_of(rec.tile, rec.core);
      if (rec.opcode == OP_ENQ) begin
        need.read = 1'b1;
        return !allowed(domain, rec.operand0[47:0], rec.length, need);
      end
      if (rec.opcode == OP_DEQ) begin
        need.write = 1'b1;
        return !allowed(domain, rec.operand0[47:0], rec.length, need);
      end
      return 1'b0;
    endfunction

    function bit denied(aln_cmd_rec rec);
      return !allowed(domain_of(rec.tile, rec.core), rec.handle, LineBytes,
                      rights_needed(rec.opcode));
    endfunction

    function bit array_denied(aln_cmd_rec rec, aln_line_t line);
      aln_ring_desc_t ring;
      aln_gaddr_t base;
      logic [31:0] top;
      logic [31:0] capacity;
      bit ok;
      int domain;
      domain = domain_of(rec.tile, rec.core);
      ring = aln_ring_desc_t'(line);
      if (rec.opcode inside {OP_ENQ_PTR, OP_DEQ_PTR, OP_ENQ, OP_DEQ} && ring_ok(ring)) begin
        if (!allowed(domain, ring.ring_base, 64'd8 << ring.slots_log2,
                     rights_needed(rec.opcode))) return 1'b1;
      end
      if (rec.opcode inside {OP_POOL_POP, OP_POOL_PUSH, OP_ENQ, OP_DEQ}) begin
        pool_fields(line, base, top, capacity, ok);
        if (ok && capacity != 0 && !allowed(domain, base, 64'(capacity) * 8,
                                            rights_needed(rec.opcode))) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Ring helpers on a descriptor line
    function bit ring_ok(aln_ring_desc_t desc);
      return desc.kind == DESC_RING && desc.version == 4'h0;
    endfunction

    // A line that only looks like a ring or pool (a counter word, a node address) can hold any
    // head, tail or top, so walks over its slots and entries are taken only when they fit
    function bit ring_walk_ok(aln_ring_desc_t desc);
      return ring_ok(desc) && desc.tail - desc.head <= (32'd1 << desc.slots_log2)
          && desc.tail - desc.head <= 32'd4096;
    endfunction

    function bit pool_walk_ok(logic [31:0] top, logic [31:0] capacity);
      return capacity != 0 && capacity <= 32'd4096 && top <= capacity;
    endfunction

    function aln_gaddr_t slot_addr(aln_ring_desc_t desc, logic [31:0] index);
      logic [31:0] mask_bits;
      mask_bits = (32'd1 << desc.slots_log2) - 1;
      return desc.ring_base + aln_gaddr_t'({index & mask_bits, 3'b000});
    endfunction

    // Embedded or standalone pool view of a line
    function void pool_fields(aln_line_t line, output aln_gaddr_t base, output logic [31:0] top,
                              output logic [31:0] capacity, output bit ok);
      aln_ring_desc_t ring;
      aln_pool_desc_t pool;
      ring = aln_ring_desc_t'(line);
      pool = aln_pool_desc_t'(line);
      ok = 1'b1;
      if (ring.kind inside {DESC_RING, DESC_LIST}) begin
        base = ring.pool_base;
        top = ring.pool_top;
        capacity = ring.pool_capacity;
      end else if (pool.kind == DESC_POOL) begin
        base = pool.base;
        top = pool.top;
        capacity = pool.capacity;
      end else begin
        base = '0;
        top = '0;
        capacity = '0;
        ok = 1'b0;
      end
      if (line[3:0] != 4'h0) ok = 1'b0;
    endfunction

    function aln_line_t pool_set_top(aln_line_t line, logic [31:0] top);
      aln_ring_desc_t ring;
      aln_pool_desc_t pool;
      ring = aln_ring_desc_t'(line);
      pool = aln_pool_desc_t'(line);
      if (ring.kind inside {DESC_RING, DESC_LIST}) begin
        ring.pool_top = top;
        return aln_line_t'(ring);
      end
      pool.top = top;
      return aln_line_t'(pool);
    endfunction

    function logic [7:0] wait_bound_of(aln_line_t line);
      aln_ring_desc_t ring;
      aln_pool_desc_t pool;
      ring = aln_ring_desc_t'(line);
      pool = aln_pool_desc_t'(line);
      return (ring.kind inside {DESC_RING, DESC_LIST}) ? ring.wait_bound : pool.wait_bound;
    endfunction

    // Bytes that the model cannot predict stay unpredictable where they are copied. A masked byte
    // stays masked when a known one is copied over it, because the search does not undo masks
    // and may have tried that copy in an order it then dropped.
    function void copy_bytes(aln_gaddr_t src, aln_gaddr_t dst, int bytes);
      for (int i = 0; i < bytes; i++) begin
        wr8(dst + aln_gaddr_t'(i), rd8(src + aln_gaddr_t'(i)));
        if (no_compare.exists(src + aln_gaddr_t'(i))) no_compare[dst + aln_gaddr_t'(i)] = 1'b1;
      end
    endfunction

    // Known bytes of a destination against memory
    function bit destination_matches(aln_gaddr_t destination, int bytes);
      for (int i = 0; i < bytes; i++) begin
        if (no_compare.exists(destination + aln_gaddr_t'(i))) continue;
        if (rd8(destination + aln_gaddr_t'(i)) != mem_byte(destination + aln_gaddr_t'(i))) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // A failing payload ENQ may have written any part of its payload into the buffer it
    // popped. The random test also masks the buffer that the engine names in result 0, once
    // the round is over, because the search must stay cheap.
    function void mask_failed_enq(aln_cmd_rec rec, int offset);
      mask(rec.model_buffer + aln_gaddr_t'(offset), rec.length);
    endfunction

    // A node write of STACK_PUSH or LIST_ENQ that fails leaves the line as the command decided
    // it and faults the handle
    function void atomic_write_failed(aln_cmd_rec rec, output aln_status_e status,
                                      output bit check_results);
      set_fault(rec.handle, 1'b1);
      mask(rec.handle, LineBytes);
      status = ST_MEM_ERROR;
      check_results = 1'b0;
    endfunction

    // First phase (or a retry of a waiter). allow_park chooses the waiting branch where the
    // specification allows both waiting and an immediate EMPTY or FULL.
    function aln_outcome_e first_phase(aln_cmd_rec rec, bit allow_park, bit retry,
                                       output aln_status_e status, output logic [63:0] result0,
                                       output logic [63:0] result1, output bit check_results);
      aln_line_t line;
      aln_ring_desc_t ring;
      aln_gaddr_t base;
      logic [31:0] top;
      logic [31:0] capacity;
      logic [63:0] word;
      logic [63:0] value;
      aln_gaddr_t node;
      bit ok;
      bit can_wait;
      int word_index;
      status = ST_OK;
      result0 = '0;
      result1 = '0;
      check_results = 1'b1;

      if (!retry && denied(rec)) begin
        status = ST_DENIED;
        check_results = 1'b0;
        return OUT_COMPLETE;
      end

      // Maintenance commands leave the model's state alone. A faulted handle answers every
      // operation but DESC_INVALIDATE with MEM_ERROR, its own flush included.
      if (rec.opcode inside {OP_DESC_FLUSH, OP_FLUSH_ALL, OP_RANGE_WRITEBACK,
                             OP_RANGE_INVALIDATE}) begin
        check_results = 1'b0;
        if (rec.opcode == OP_DESC_FLUSH && faulted(rec.handle)) status = ST_MEM_ERROR;
        return OUT_COMPLETE;
      end
      if (rec.opcode == OP_DESC_INVALIDATE) begin
        check_results = 1'b0;
        if (faulted(rec.handle)) begin
          set_fault(rec.handle, 1'b0);
          status = ST_MEM_ERROR;
        end
        return OUT_COMPLETE;
      end

      if ((faulted(rec.handle) && !decide_unfaulted)
          || range_hits(rec.read_err, rec.handle, LineBytes)) begin
        status = ST_MEM_ERROR;
        check_results = 1'b0;
        return OUT_COMPLETE;
      end

      line = rd_line(rec.handle);
      ring = aln_ring_desc_t'(line);
      can_wait = allow_park && rec.wait_budget != 0;

      // Ring and pool arrays checked against the command's windows
      if (!retry && array_denied(rec, line)) begin
        status = ST_DENIED;
        check_results = 1'b0;
        return OUT_COMPLETE;
      end
      unique case (rec.opcode)
        OP_FETCH_ADD: begin
          word_index = int'(rec.operand1[2:0]);
          word = line[64*word_index+:64];
          result0 = word;
          wr64(rec.handle + aln_gaddr_t'(8 * word_index), word + rec.operand0);
          return OUT_COMPLETE;
        end
        OP_CAS: begin
          word_index = int'(rec.operand2[2:0]);
          word = line[64*word_index+:64];
          result0 = word;
          if (word == rec.operand0) begin
            wr64(rec.handle + aln_gaddr_t'(8 * word_index), rec.operand1);
          end else begin
            status = ST_CAS_FAIL;
          end
          return OUT_COMPLETE;
        end
        OP_SEM_WAIT: begin
          word = line[63:0];
          if (word == 0) begin
            if (can_wait) return OUT_PARK;
            status = ST_EMPTY;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          result0 = word - 1;
          wr64(rec.handle, word - 1);
          return OUT_COMPLETE;
        end
        OP_SEM_POST: begin
          word = line[63:0];
          if (word == line[127:64]) begin
            status = ST_FULL;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          result0 = word + 1;
          wr64(rec.handle, word + 1);
          return OUT_COMPLETE;
        end
        OP_STACK_PUSH: begin
          node = rec.operand0[47:0];
          if (range_hits(rec.write_err, node, 8)) begin
            wr64(rec.handle, 64'(node));
            atomic_write_failed(rec, status, check_results);
            return OUT_COMPLETE;
          end
          wr64(node, line[63:0]);
          wr64(rec.handle, 64'(node));
          result0 = 64'(node);
          return OUT_COMPLETE;
        end
        OP_STACK_POP: begin
          node = line[47:0];
          if (node == 0) begin
            if (can_wait) return OUT_PARK;
            status = ST_EMPTY;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          wr64(rec.handle, rd64(node));
          result0 = 64'(node);
          return OUT_COMPLETE;
        end
        OP_LIST_ENQ: begin
          bit failed;
          node = rec.operand0[47:0];
          failed = range_hits(rec.write_err, node, 8);
          if (!failed) wr64(node, 64'h0);
          if (line[111:64] == 0) begin
            wr64(rec.handle, 64'(node));
          end else if (range_hits(rec.write_err, line[111:64], 8)) begin
            failed = 1'b1;
          end else begin
            wr64(line[111:64], 64'(node));
          end
          wr64(rec.handle + 8, 64'(node));
          if (failed) begin
            atomic_write_failed(rec, status, check_results);
            return OUT_COMPLETE;
          end
          result0 = 64'(node);
          return OUT_COMPLETE;
        end
        OP_LIST_DEQ: begin
          node = line[47:0];
          if (node == 0) begin
            if (can_wait) return OUT_PARK;
            status = ST_EMPTY;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          value = rd64(node);
          wr64(rec.handle, value);
          if (value == 0) wr64(rec.handle + 8, 64'h0);
          result0 = 64'(node);
          return OUT_COMPLETE;
        end
        OP_ENQ_PTR, OP_ENQ: begin
          if (line[7:4] == DESC_LIST && line[3:0] == 4'h0) begin
            return list_first(rec, line, can_wait, status, result0, check_results);
          end
          if (!ring_ok(ring) || (rec.opcode == OP_ENQ && (!ring.flags[RingFlagPayload]
              || rec.length < 4 || rec.length > int'(ring.elem_bytes)))) begin
            status = ST_BAD_DESC;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          if ((ring.tail - ring.head) + ring.pending >= (32'd1 << ring.slots_log2)) begin
            if (can_wait && ring.wait_bound != 0) return OUT_PARK;
            status = ST_FULL;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          if (rec.opcode == OP_ENQ_PTR) begin
            if (range_hits(rec.write_err, slot_addr(ring, ring.tail), 8)) begin
              ring.tail = ring.tail + 1;
              wr_line(rec.handle, aln_line_t'(ring));
              set_fault(rec.handle, 1'b1);
              mask(rec.handle, LineBytes);
              status = ST_MEM_ERROR;
              check_results = 1'b0;
              return OUT_COMPLETE;
            end
            wr64(slot_addr(ring, ring.tail), rec.operand0);
            note_slot(rec.handle, rec.operand0);
            ring.tail = ring.tail + 1;
            wr_line(rec.handle, aln_line_t'(ring));
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          if (ring.pool_top == 0) begin
            if (can_wait && ring.wait_bound != 0) return OUT_PARK;
            status = ST_EMPTY;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          ring.pool_top = ring.pool_top - 1;
          rec.model_buffer = aln_gaddr_t'(rd64(ring.pool_base + aln_gaddr_t'(ring.pool_top * 8)));
          ring.pending = ring.pending + 1;
          wr_line(rec.handle, aln_line_t'(ring));
          return OUT_SECOND;
        end
        OP_DEQ_PTR, OP_DEQ: begin
          if (line[7:4] == DESC_LIST && line[3:0] == 4'h0) begin
            return list_first(rec, line, can_wait, status, result0, check_results);
          end
          if (!ring_ok(ring) || (rec.opcode == OP_DEQ && !ring.flags[RingFlagPayload])) begin
            status = ST_BAD_DESC;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          if (ring.tail == ring.head) begin
            if (can_wait && ring.wait_bound != 0) return OUT_PARK;
            status = ST_EMPTY;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          value = rd64(slot_addr(ring, ring.head));
          if (range_hits(rec.read_err, slot_addr(ring, ring.head), 8)) begin
            ring.head = ring.head + 1;
            wr_line(rec.handle, aln_line_t'(ring));
            set_fault(rec.handle, 1'b1);
            mask(rec.handle, LineBytes);
            status = ST_MEM_ERROR;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          ring.head = ring.head + 1;
          wr_line(rec.handle, aln_line_t'(ring));
          if (rec.opcode == OP_DEQ_PTR) begin
            result0 = value;
            return OUT_COMPLETE;
          end
          rec.model_buffer = value[47:0];
          rec.model_bytes = int'(value[SlotLengthLsb+:LengthWidth]);
          if (rec.model_bytes > rec.length) rec.model_bytes = rec.length;
          return OUT_SECOND;
        end
        OP_POOL_POP: begin
          pool_fields(line, base, top, capacity, ok);
          if (!ok) begin
            status = ST_BAD_DESC;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          if (top == 0) begin
            if (can_wait && wait_bound_of(line) != 0) return OUT_PARK;
            status = ST_EMPTY;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          top = top - 1;
          wr_line(rec.handle, pool_set_top(line, top));
          if (range_hits(rec.read_err, base + aln_gaddr_t'(top * 8), 8)) begin
            set_fault(rec.handle, 1'b1);
            mask(rec.handle, LineBytes);
            status = ST_MEM_ERROR;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          result0 = rd64(base + aln_gaddr_t'(top * 8));
          return OUT_COMPLETE;
        end
        OP_POOL_PUSH: begin
          pool_fields(line, base, top, capacity, ok);
          if (!ok) begin
            status = ST_BAD_DESC;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          if (top == capacity) begin
            if (can_wait && wait_bound_of(line) != 0) return OUT_PARK;
            status = ST_FULL;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          // A failed array write still moves the top and faults the pool, as a slot write does
          if (range_hits(rec.write_err, base + aln_gaddr_t'(top * 8), 8)) begin
            wr_line(rec.handle, pool_set_top(line, top + 1));
            set_fault(rec.handle, 1'b1);
            mask(rec.handle, LineBytes);
            status = ST_MEM_ERROR;
            check_results = 1'b0;
            return OUT_COMPLETE;
          end
          wr64(base + aln_gaddr_t'(top * 8), rec.operand0);
          wr_line(rec.handle, pool_set_top(line, top + 1));
          check_results = 1'b0;
          return OUT_COMPLETE;
        end
        default: begin
          status = ST_BAD_OP;
          check_results = 1'b0;
          return OUT_COMPLETE;
        end
      endcase
    endfunction

    // List queue descriptor words
    function void list_words(aln_line_t line, output logic [63:0] head_link,
                             output aln_gaddr_t tail, output logic [31:0] pending,
                             output logic [31:0] count, output logic [31:0] capacity);
      head_link = line[127:64];
      tail = line[128+:48];
      pending = line[192+:32];
      count = line[224+:32];
      capacity = line[448+:32];
    endfunction

    function void list_store(aln_gaddr_t handle, logic [63:0] head_link, aln_gaddr_t tail,
                             logic [31:0] pending, logic [31:0] count);
      wr64(handle + 8, head_link);
      wr64(handle + 16, 64'(tail));
      wr64(handle + 24, {count, pending});
    endfunction

    // Links an element behind the tail; 1 when the link write failed
    function bit list_link(aln_cmd_rec rec, aln_gaddr_t element, int length);
      logic [63:0] head_link;
      aln_gaddr_t tail;
      logic [31:0] pending;
      logic [31:0] count;
      logic [31:0] capacity;
      logic [63:0] link;
      bit failed;
      list_words(rd_line(rec.handle), head_link, tail, pending, count, capacity);
      link = (64'(length) << SlotLengthLsb) | 64'(element);
      note_slot(rec.handle, 64'(element));
      failed = 1'b0;
      if (count == 0) begin
        head_link = link;
      end else if (range_hits(rec.write_err, tail, 8)) begin
        failed = 1'b1;
      end else begin
        wr64(tail, link);
      end
      list_store(rec.handle, head_link, element, pending, count + 1);
      if (failed) begin
        set_fault(rec.handle, 1'b1);
        mask(rec.handle, LineBytes);
      end
      return failed;
    endfunction

    // First phase of ENQ_PTR, DEQ_PTR, ENQ and DEQ on a list queue
    function aln_outcome_e list_first(aln_cmd_rec rec, aln_line_t line, bit can_wait,
                                      output aln_status_e status, output logic [63:0] result0,
                                      output bit check_results);
      logic [63:0] head_link;
      logic [63:0] next_link;
      aln_gaddr_t tail;
      aln_gaddr_t element;
      aln_gaddr_t base;
      logic [31:0] pending;
      logic [31:0] count;
      logic [31:0] capacity;
      logic [31:0] top;
      logic [31:0] pool_capacity;
      aln_rights_t need;
      bit payload;
      bit ok;
      int domain;
      status = ST_OK;
      result0 = '0;
      check_results = 1'b0;
      domain = domain_of(rec.tile, rec.core);
      payload = line[16];
      list_words(line, head_link, tail, pending, count, capacity);
      if (rec.opcode inside {OP_ENQ, OP_DEQ} && !payload
          || rec.opcode == OP_ENQ && (rec.length < 4 || rec.length > int'(line[24+:LengthWidth]))) begin
        status = ST_BAD_DESC;
        return OUT_COMPLETE;
      end

      // Enqueues
      if (rec.opcode inside {OP_ENQ_PTR, OP_ENQ}) begin
        if (rec.opcode == OP_ENQ_PTR) begin
          element = rec.operand0[47:0];
          if (rec.operand0[63:48] != 0 || rec.operand0[2:0] != 0
              || home_of(element) != home_of(rec.handle)) begin
            status = ST_BAD_DESC;
            return OUT_COMPLETE;
          end
          need = '0;
          need.produce = 1'b1;
          if (!allowed(domain, element, 8, need)) begin
            status = ST_DENIED;
            return OUT_COMPLETE;
          end
        end
        if (capacity != 0 && count + pending >= capacity) begin
          if (can_wait && line[384+:8] != 0) return OUT_PARK;
          status = ST_FULL;
          return OUT_COMPLETE;
        end
        if (rec.opcode == OP_ENQ_PTR) begin
          if (list_link(rec, element, 0)) status = ST_MEM_ERROR;
          return OUT_COMPLETE;
        end
        pool_fields(line, base, top, pool_capacity, ok);
        if (top == 0) begin
          if (can_wait && line[384+:8] != 0) return OUT_PARK;
          status = ST_EMPTY;
          return OUT_COMPLETE;
        end
        top = top - 1;
        rec.model_buffer = aln_gaddr_t'(rd64(base + aln_gaddr_t'(top * 8)));
        wr_line(rec.handle, pool_set_top(line, top));
        list_store(rec.handle, head_link, tail, pending + 1, count);
        check_results = 1'b1;
        return OUT_SECOND;
      end

      // Dequeues
      if (count == 0) begin
        if (can_wait && line[384+:8] != 0) return OUT_PARK;
        status = ST_EMPTY;
        return OUT_COMPLETE;
      end
      element = head_link[47:0];
      if (count == 1) begin
        list_store(rec.handle, 64'h0, '0, pending, 0);
      end else begin
        if (range_hits(rec.read_err, element, 8)) begin
          status = ST_MEM_ERROR;
          return OUT_COMPLETE;
        end
        next_link = rd64(element);
        list_store(rec.handle, next_link, tail, pending, count - 1);
      end
      if (rec.opcode == OP_DEQ_PTR) begin
        result0 = 64'(element);
        check_results = 1'b1;
        return OUT_COMPLETE;
      end
      rec.model_buffer = element;
      rec.model_bytes = int'(head_link[SlotLengthLsb+:LengthWidth]);
      if (rec.model_bytes > rec.length) rec.model_bytes = rec.length;
      check_results = 1'b1;
      return OUT_SECOND;
    endfunction

    function void list_second(aln_cmd_rec rec, output aln_status_e status,
                              output logic [63:0] result0, output logic [63:0] result1,
                              output bit check_results);
      aln_line_t line;
      aln_gaddr_t base;
      logic [31:0] top;
      logic [31:0] capacity;
      logic [63:0] head_link;
      aln_gaddr_t tail;
      logic [31:0] pending;
      logic [31:0] count;
      logic [31:0] limit;
      bit ok;
      line = rd_line(rec.handle);
      pool_fields(line, base, top, capacity, ok);
      status = ST_OK;
      result0 = '0;
      result1 = '0;
      check_results = 1'b1;
      if (rec.opcode == OP_ENQ) begin
        list_words(line, head_link, tail, pending, count, limit);
        if (range_hits(rec.read_err, rec.operand0[47:0], rec.length)
            || range_hits(rec.write_err, rec.model_buffer + 8, rec.length)) begin
          mask_failed_enq(rec, 8);
          status = ST_MEM_ERROR;
          if (top >= capacity) begin
            status = ST_BAD_DESC;
          end else begin
            wr64(base + aln_gaddr_t'(top * 8), 64'(rec.model_buffer));
            wr_line(rec.handle, pool_set_top(line, top + 1));
          end
          list_store(rec.handle, head_link, tail, pending - 1, count);
          check_results = 1'b0;
          return;
        end
        copy_bytes(rec.operand0[47:0], rec.model_buffer + 8, rec.length);
        list_store(rec.handle, head_link, tail, pending - 1, count);
        if (list_link(rec, rec.model_buffer, rec.length)) begin
          status = ST_MEM_ERROR;
          check_results = 1'b0;
          return;
        end
        result0 = 64'(rec.model_buffer);
        return;
      end
      if (range_hits(rec.write_err, rec.operand0[47:0], rec.model_bytes)) begin
        mask(rec.operand0[47:0], rec.length);
        status = ST_MEM_ERROR;
        check_results = 1'b0;
      end else begin
        copy_bytes(rec.model_buffer + 8, rec.operand0[47:0], rec.model_bytes);
        result0 = 64'(rec.model_buffer);
        result1 = 64'(rec.model_bytes);
        if (top >= capacity) begin
          status = ST_BAD_DESC;
          check_results = 1'b0;
          return;
        end
      end
      wr64(base + aln_gaddr_t'(top * 8), 64'(rec.model_buffer));
      wr_line(rec.handle, pool_set_top(rd_line(rec.handle), top + 1));
    endfunction

    // Second phase of a payload ENQ (publish or abort) or DEQ (deliver and return the buffer)
    function void second_phase(aln_cmd_rec rec, output aln_status_e status,
                               output logic [63:0] result0, output logic [63:0] result1,
                               output bit check_results);
      aln_ring_desc_t ring;
      aln_gaddr_t source;
      aln_gaddr_t destination;
      ring = aln_ring_desc_t'(rd_line(rec.handle));
      if (ring.kind == DESC_LIST) begin
        list_second(rec, status, result0, result1, check_results);
        return;
      end
      status = ST_OK;
      result0 = '0;
      result1 = '0;
      check_results = 1'b1;
      if (rec.opcode == OP_ENQ) begin
        source = rec.operand0[47:0];
        if (range_hits(rec.read_err, source, rec.length)
            || range_hits(rec.write_err, rec.model_buffer, rec.length)) begin
          mask_failed_enq(rec, 0);
          status = ST_MEM_ERROR;
          if (ring.pool_top >= ring.pool_capacity) begin
            status = ST_BAD_DESC;
          end else begin
            wr64(ring.pool_base + aln_gaddr_t'(ring.pool_top * 8), 64'(rec.model_buffer));
            ring.pool_top = ring.pool_top + 1;
          end
          ring.pending = ring.pending - 1;
          wr_line(rec.handle, aln_line_t'(ring));
          check_results = 1'b0;
          return;
        end
        copy_bytes(source, rec.model_buffer, rec.length);
        wr64(slot_addr(ring, ring.tail),
             (64'(rec.length) << SlotLengthLsb) | 64'(rec.model_buffer));
        note_slot(rec.handle, (64'(rec.length) << SlotLengthLsb) | 64'(rec.model_buffer));
        ring.tail = ring.tail + 1;
        ring.pending = ring.pending - 1;
        wr_line(rec.handle, aln_line_t'(ring));
        result0 = 64'(rec.model_buffer);
        return;
      end
      destination = rec.operand0[47:0];
      if (range_hits(rec.write_err, destination, rec.model_bytes)) begin
        wr64(ring.pool_base + aln_gaddr_t'(ring.pool_top * 8), 64'(rec.model_buffer));
        ring.pool_top = ring.pool_top + 1;
        wr_line(rec.handle, aln_line_t'(ring));
        status = ST_MEM_ERROR;
        check_results = 1'b0;
        // The results of a failed DEQ do not name its element, which may be another one than the
        // model's, so every byte that the command may write stays open
        mask(destination, rec.length);
        return;
      end
      copy_bytes(rec.model_buffer, destination, rec.model_bytes);

      // A buffer returned to a full pool is not written, and the result words are left open
      if (ring.pool_top >= ring.pool_capacity) begin
        status = ST_BAD_DESC;
        check_results = 1'b0;
        return;
      end
      wr64(ring.pool_base + aln_gaddr_t'(ring.pool_top * 8), 64'(rec.model_buffer));
      ring.pool_top = ring.pool_top + 1;
      wr_line(rec.handle, aln_line_t'(ring));
      result0 = 64'(rec.model_buffer);
      result1 = 64'(rec.model_bytes);
    endfunction

    // Values each pool array may hold, by pool handle: its initial buffers and every buffer
    // pushed or returned to it
    bit pool_values[aln_gaddr_t][logic [63:0]];

    // Values each ring's slots have held, by ring handle
    bit ring_values[aln_gaddr_t][logic [63:0]];

    function void track_pool(aln_gaddr_t handle);
      aln_gaddr_t base;
      logic [31:0] top;
      logic [31:0] capacity;
      bit ok;
      pool_fields(rd_line(handle), base, top, capacity, ok);
      pool_values[handle][64'h0] = 1'b1;
      for (int i = 0; i < int'(capacity); i++) begin
        pool_values[handle][rd64(base + aln_gaddr_t'(8 * i))] = 1'b1;
      end
    endfunction

    // Slots and pool of a payload ring hold the ring's buffers between them. Enqueues that
    // overlap publish in either order, and a DEQ that fails on its destination returns its
    // buffer without naming it, so which buffer went back can differ from the model. Where
    // head, tail and base agree with memory, the live slots' buffers are therefore counted with
    // the pool entries, and each live slot must hold a value that the ring has held.
    function bit ring_shares_pool(aln_gaddr_t handle);
      aln_ring_desc_t ring;
      aln_ring_desc_t mem_ring;
      aln_line_t mem_line;
      if (!ring_values.exists(handle) || !pool_values.exists(handle)) return 1'b0;
      if (no_compare.exists(handle)) return 1'b0;
      ring = aln_ring_desc_t'(rd_line(handle));
      for (int w = 0; w < WordsPerLine; w++) begin
        mem_line[64*w+:64] = mem_read64(handle + aln_gaddr_t'(8 * w));
      end
      mem_ring = aln_ring_desc_t'(mem_line);
      return ring_walk_ok(ring) && ring.flags[RingFlagPayload]
          && mem_ring.ring_base == ring.ring_base && mem_ring.slots_log2 == ring.slots_log2
          && mem_ring.head == ring.head && mem_ring.tail == ring.tail;
    endfunction

    // Concurrent pushes to one pool take either order and nothing in their results shows
    // which, so the entries below top are compared as a multiset. Entries at or above top are
    // stale and must hold a value the pool has held.
    // With adopt set, a pool whose entries match as a multiset takes the order seen in memory,
    // so that a later check starts from the order that the engine chose
    function int compare_pools(string label, ref bit skip[aln_gaddr_t], input bit adopt = 1'b0);
      int failures;
      failures = 0;
      foreach (pool_values[handle]) begin
        int earlier;
        aln_gaddr_t base;
        aln_gaddr_t mem_base;
        logic [31:0] top;
        logic [31:0] mem_top;
        logic [31:0] capacity;
        logic [31:0] mem_capacity;
        aln_line_t mem_line;
        bit ok;
        bit mem_ok;
        int count[logic [63:0]];
        if (adopt && faulted_since.exists(handle)) continue;
        earlier = failures;
        pool_fields(rd_line(handle), base, top, capacity, ok);
        for (int w = 0; w < WordsPerLine; w++) begin
          mem_line[64*w+:64] = mem_read64(handle + aln_gaddr_t'(8 * w));
        end
        pool_fields(mem_line, mem_base, mem_top, mem_capacity, mem_ok);

        // Operations decided before a fault showed may have moved the top further than the
        // chosen order, and results do not tell which did. Where the line is masked for that
        // reason, only the array is checked against the values the pool has held.
        if (open_faulted_pools && no_compare.exists(handle) && ok && mem_ok && mem_base == base
            && mem_capacity == capacity && mem_top <= capacity) begin
          for (int i = 0; i < int'(capacity); i++) begin
            logic [63:0] seen;
            seen = mem_read64(base + aln_gaddr_t'(8 * i));
            for (int b = 0; b < 8; b++) skip[base + aln_gaddr_t'(8 * i + b)] = 1'b1;
            if (!pool_values[handle].exists(seen)) begin
              tb_error($sformatf("%s: faulted pool %h entry %0d holds %h, never in the pool",
                                 label, handle, i, seen));
              failures++;
            end
          end
          continue;
        end

        if (!ok || !mem_ok || mem_base != base || mem_top != top || mem_capacity != capacity) begin
          tb_error($sformatf("%s: pool %h has top %0d of %0d in memory, model top %0d of %0d",
                             label, handle, mem_top, mem_capacity, top, capacity));
          failures++;
          continue;
        end
        for (int i = 0; i < int'(capacity); i++) begin
          logic [63:0] seen;
          logic [63:0] expected;
          seen = mem_read64(base + aln_gaddr_t'(8 * i));
          expected = rd64(base + aln_gaddr_t'(8 * i));
          for (int b = 0; b < 8; b++) skip[base + aln_gaddr_t'(8 * i + b)] = 1'b1;
          if (i < int'(top)) begin
            count[seen] = count.exists(seen) ? count[seen] + 1 : 1;
            count[expected] = count.exists(expected) ? count[expected] - 1 : -1;
          end else if (seen != expected && !pool_values[handle].exists(seen)) begin
            tb_error($sformatf("%s: pool %h entry %0d above top holds %h, never in the pool",
                               label, handle, i, seen));
            failures++;
          end
        end

        if (ring_shares_pool(handle)) begin
          aln_ring_desc_t ring;
          ring = aln_ring_desc_t'(rd_line(handle));
          for (logic [31:0] i = ring.head; i != ring.tail; i++) begin
            logic [63:0] seen;
            logic [63:0] expected;
            seen = 64'(mem_read64(slot_addr(ring, i)) & 64'hffff_ffff_ffff);
            expected = 64'(rd64(slot_addr(ring, i)) & 64'hffff_ffff_ffff);
            count[seen] = count.exists(seen) ? count[seen] + 1 : 1;
            count[expected] = count.exists(expected) ? count[expected] - 1 : -1;
          end
        end

        // Both arrays ahead of the error, because the simulator may stop at the first one
        if (!g_quiet && count.find_first_index(x) with (x != 0).size() > 0) begin
          $display("  pool %h top %0d, entry: memory, model", handle, top);
          for (int i = 0; i < int'(capacity); i++) begin
            $display("    %0d: %h %h", i, mem_read64(base + aln_gaddr_t'(8 * i)),
                     rd64(base + aln_gaddr_t'(8 * i)));
          end
        end
        foreach (count[value]) begin
          if (count[value] != 0) begin
            tb_error($sformatf("%s: pool %h%s holds buffer %h %0d times more than the model",
                               label, handle, ring_shares_pool(handle) ? " with its slots" : "",
                               value, count[value]));
            failures++;
          end
        end
        if (adopt && failures == earlier) begin
          for (int i = 0; i < int'(top); i++) begin
            wr64(base + aln_gaddr_t'(8 * i), mem_read64(base + aln_gaddr_t'(8 * i)));
          end
        end
      end
      return failures;
    endfunction

    function void track_ring(aln_gaddr_t handle);
      aln_ring_desc_t ring;
      ring = aln_ring_desc_t'(rd_line(handle));
      ring_values[handle][64'h0] = 1'b1;
      for (int i = 0; i < (1 << ring.slots_log2); i++) begin
        ring_values[handle][rd64(slot_addr(ring, 32'(i)))] = 1'b1;
      end
    endfunction

    function void note_slot(aln_gaddr_t handle, logic [63:0] value);
      if (ring_values.exists(handle)) ring_values[handle][value] = 1'b1;
    endfunction

    // Enqueues that overlap in time publish in an order that no later result need reveal, so
    // the live slots are compared as a multiset, or with the pool where the ring shares its
    // buffers with one, and each stale slot must hold a value that the ring has held. Head,
    // tail and every other byte are compared exactly. A ring faulted in the round has its line
    // masked, but its slots are still compared this way when memory's head and tail agree with
    // the model's, and byte by byte otherwise.
    function int compare_rings(string label, ref bit skip[aln_gaddr_t], input bit adopt = 1'b0);
      int failures;
      failures = 0;
      foreach (ring_values[handle]) begin
        int earlier;
        aln_ring_desc_t ring;
        aln_ring_desc_t mem_ring;
        aln_line_t mem_line;
        int count[logic [63:0]];
        int slots;
        bit shared;
        if (adopt && faulted_since.exists(handle)) continue;
        earlier = failures;
        if (adopt && no_compare.exists(handle)) continue;
        ring = aln_ring_desc_t'(rd_line(handle));
        for (int w = 0; w < WordsPerLine; w++) begin
          mem_line[64*w+:64] = mem_read64(handle + aln_gaddr_t'(8 * w));
        end
        mem_ring = aln_ring_desc_t'(mem_line);
        if (!ring_ok(ring) || mem_ring.ring_base != ring.ring_base
            || mem_ring.slots_log2 != ring.slots_log2 || mem_ring.head != ring.head
            || mem_ring.tail != ring.tail) begin
          continue;
        end
        shared = ring_shares_pool(handle);
        slots = 1 << ring.slots_log2;
        for (int i = 0; i < slots; i++) begin
          aln_gaddr_t addr;
          logic [63:0] seen;
          logic [63:0] expected;
          addr = slot_addr(ring, 32'(i));
          seen = mem_read64(addr);
          expected = rd64(addr);
          for (int b = 0; b < 8; b++) skip[addr + aln_gaddr_t'(b)] = 1'b1;
          if (32'(i - int'(ring.head)) % 32'(slots) < ring.tail - ring.head && shared) begin
            if (seen != expected && !ring_values[handle].exists(seen)) begin
              tb_error($sformatf("%s: ring %h live slot %0d holds %h, never enqueued", label,
                                 handle, i, seen));
              failures++;
            end
          end else if (32'(i - int'(ring.head)) % 32'(slots) < ring.tail - ring.head) begin
            count[seen] = count.exists(seen) ? count[seen] + 1 : 1;
            count[expected] = count.exists(expected) ? count[expected] - 1 : -1;
          end else if (seen != expected && !ring_values[handle].exists(seen)) begin
            tb_error($sformatf("%s: ring %h stale slot %0d holds %h, never enqueued", label,
                               handle, i, seen));
            failures++;
          end
        end
        foreach (count[value]) begin
          if (count[value] != 0) begin
            tb_error($sformatf("%s: ring %h holds element %h %0d times more than the model",
                               label, handle, value, count[value]));
            failures++;
          end
        end
        // Stale slots are taken too, because a ring that faults later is compared exactly
        if (adopt && failures == earlier) begin
          for (int i = 0; i < slots; i++) begin
            wr64(slot_addr(ring, 32'(i)), mem_read64(slot_addr(ring, 32'(i))));
          end
        end
      end
      return failures;
    endfunction

    // A handle that was faulted and then invalidated holds what the engine wrote back, and
    // operations already under way when the fault was marked may have moved it further. Its
    // line, live slots and pool entries are taken from memory, and the line is compared again
    // from here on except for the fields that the engine keeps for itself. The handle must be
    // out of the engine's cache.
    function void adopt_handle(aln_gaddr_t handle);
      aln_line_t line;
      aln_ring_desc_t ring;
      aln_gaddr_t base;
      logic [31:0] top;
      logic [31:0] capacity;
      bit ok;
      for (int w = 0; w < WordsPerLine; w++) begin
        line[64*w+:64] = mem_read64(handle + aln_gaddr_t'(8 * w));
      end
      wr_line(handle, line);
      ring = aln_ring_desc_t'(line);
      if (ring_walk_ok(ring)) begin
        for (logic [31:0] i = ring.head; i != ring.tail; i++) begin
          wr64(slot_addr(ring, i), mem_read64(slot_addr(ring, i)));
        end
      end
      pool_fields(line, base, top, capacity, ok);
      if (ok && pool_walk_ok(top, capacity)) begin
        for (int i = 0; i < int'(top); i++) begin
          wr64(base + aln_gaddr_t'(8 * i), mem_read64(base + aln_gaddr_t'(8 * i)));
        end
      end
      for (int i = 0; i < LineBytes; i++) no_compare.delete(handle + aln_gaddr_t'(i));
      if (ring.kind == DESC_RING) begin
        mask(handle + 56, 8);
        mask(handle + 49, 1);
      end else if (ring.kind == DESC_LIST) begin
        mask(handle + 49, 1);
      end else if (ring.kind == DESC_POOL) begin
        mask(handle + 27, 1);
      end
    endfunction

    // A linked stack or atomic list whose pushes overlapped holds its nodes in an order that no
    // result shows. The chain in memory must hold the model's nodes, and its order is adopted.
    function int adopt_chain(string label, aln_gaddr_t handle);
      int count[aln_gaddr_t];
      aln_gaddr_t node;
      int failures;
      failures = 0;
      node = rd64(handle);
      for (int i = 0; i < 256 && node != 0; i++) begin
        count[node] = count.exists(node) ? count[node] + 1 : 1;
        node = rd64(node);
      end
      node = mem_read64(handle);
      for (int i = 0; i < 256 && node != 0; i++) begin
        count[node] = count.exists(node) ? count[node] - 1 : -1;
        node = mem_read64(node);
      end
      foreach (count[value]) begin
        if (count[value] != 0) begin
          tb_error($sformatf("%s: chain of %h holds node %h %0d times less than the model", label,
                             handle, value, count[value]));
          failures++;
        end
      end
      if (failures != 0) return failures;
      node = mem_read64(handle);
      wr64(handle, 64'(node));
      wr64(handle + 8, mem_read64(handle + 8));
      for (int i = 0; i < 256 && node != 0; i++) begin
        wr64(node, mem_read64(node));
        node = mem_read64(node);
      end
      return 0;
    endfunction

    // Between rounds of a random test: the orders that the results left open are taken from
    // memory. Every structure must be flushed first.
    // A handle faulted in the round is left to adopt_handle, because operations under way when
    // the fault was marked may have moved its line further.
    function int adopt_orders(string label);
      bit skip[aln_gaddr_t];
      int failures;
      failures = compare_pools(label, skip, 1'b1) + compare_rings(label, skip, 1'b1);
      faulted_since.delete();
      return failures;
    endfunction

    // Compare the model image with the backing store
    function int compare_memory(string label);
      int mismatches;
      bit skip[aln_gaddr_t];
      mismatches = compare_pools(label, skip);
      mismatches += compare_rings(label, skip);
      foreach (image[addr]) begin
        if (addr[47]) continue;
        if (no_compare.exists(addr)) continue;
        if (skip.exists(addr)) continue;
        if (mem_byte(addr) != image[addr]) begin
          if (mismatches < 16) begin
            tb_error($sformatf("%s: memory at %h is %h, model %h", label, addr, mem_byte(addr),
                               image[addr]));
          end
          mismatches++;
        end
      end
      if (mismatches >= 16) tb_error($sformatf("%s: %0d bytes differ", label, mismatches));
      return mismatches;
    endfunction
  endclass

  // Move of the linearization search
  typedef enum int {
    MV_FIRST,
    MV_FIRST_PARK,
    MV_SECOND,
    MV_WAKE,
    MV_TIMEOUT,
    MV_FIRST_DECIDED
  } aln_move_kind_e;

  class aln_search_frame;
    aln_move_kind_e move_kind[$];
    int move_arg[$];
    int choice;
    int mark;
    int next_index[$];
    int second_queue[$];
    int parked[$];
    bit resolved[$];
    longint unsigned key;
    longint unsigned fault_end;
    bit fault_by_write;
  endclass

  // Checks the completions of each handle against some legal order of its operations. The
  // order per core follows launch order, a command launched after another completed comes after
  // it, and enqueues publish in arrival order.
  // The search is bounded per handle: at most search_budget moves, and fewer on a handle with
  // many commands, because a move costs time in proportion to them (work_budget is moves times
  // commands). Four moves per command are always allowed, so that a long history in one order
  // (thousands of commands on one ring) can still be decided. States that led nowhere are kept as 64-bit hashes, at most dead_limit of them. A
  // handle that runs out of moves fails as undecided. On a ring faulted during the search, an
  // order must also leave every slot as memory holds it.
  class aln_scoreboard;
    aln_ref_model model;
    aln_cmd_rec records[$];
    int epoch;
    int next_id;
    int search_budget = 200000;
    longint work_budget = 20000000;
    int dead_limit = 200000;
    longint unsigned total_steps;
    int largest_steps;
    int checked;
    int outcome_count[string];
    int wakes;
    int rejected;
    // The rule that every operation decided behind a failing structure write completes
    // MEM_ERROR, EMPTY and FULL and second phases included
    bit write_fault_strict;
    // Set by tests that write each DEQ destination once. The search then drops an order in which
    // an OK DEQ leaves its destination unlike memory, because a DEQ that fails on its destination
    // does not name its element, and two elements that passed through one buffer can then be
    // given to either DEQ with the same results.
    bit check_destinations;

    function new(aln_ref_model ref_model);
      model = ref_model;
      write_fault_strict = 1'b1;
      void'($value$plusargs("search_budget=%d", search_budget));
    endfunction

    function aln_cmd_rec create();
      aln_cmd_rec rec;
      rec = new();
      rec.id = next_id++;
      rec.epoch = epoch;
      rec.read_err = g_read_err;
      rec.write_err = g_write_err;
      return rec;
    endfunction

    function void add(aln_cmd_rec rec);
      records.push_back(rec);
    endfunction

    // Drop everything in flight, for a reset in mid-traffic
    function void flush_epoch();
      records.delete();
      epoch++;
    endfunction

    // Drop the commands on one handle, whose outcome a link reset left open
    function void drop_handle(aln_gaddr_t handle);
      for (int i = records.size() - 1; i >= 0; i--) begin
        if (records[i].handle == handle) records.delete(i);
      end
    endfunction

    function bit results_match(aln_cmd_rec rec, aln_status_e status, logic [63:0] result0,
                               logic [63:0] result1, bit check_results);
      if (rec.status != status) return 1'b0;
      if (!check_results) return 1'b1;
      if (rec.async) return rec.result0 == result0 && rec.result1[39:0] == result1[39:0];
      return rec.result0 == result0 && rec.result1 == result1;
    endfunction

    // Linearize every handle and check; returns the number of failures
    function int check_all(string label);
      aln_gaddr_t handles[$];
      bit seen[aln_gaddr_t];
      int failures;
      failures = 0;
      // Nothing is undone past a check, so the model's undo log starts again here
      model.undo_log.delete();
      foreach (records[i]) begin
        if (!records[i].launched) continue;
        if (!records[i].done) begin
          tb_error($sformatf("%s: never completed: %s", label, records[i].describe()));
          failures++;
          continue;
        end
        if (!seen.exists(records[i].handle)) begin
          seen[records[i].handle] = 1'b1;
          handles.push_back(records[i].handle);
        end
      end
      foreach (handles[i]) failures += check_handle(handles[i], label);
      // A push or pointer enqueue that completed MEM_ERROR behind a failed access of its handle
      // may still have written its entry or slot
      foreach (records[i]) begin
        if (records[i].status == ST_MEM_ERROR && records[i].opcode == OP_ENQ_PTR) begin
          model.note_slot(records[i].handle, records[i].operand0);
        end
      end
      foreach (records[i]) begin
        if (!model.pool_values.exists(records[i].handle)) continue;
        if (records[i].opcode == OP_POOL_PUSH && records[i].status == ST_MEM_ERROR) begin
          model.pool_values[records[i].handle][records[i].operand0] = 1'b1;
        end
        if (records[i].status != ST_OK) continue;
        if (records[i].opcode == OP_POOL_PUSH) begin
          model.pool_values[records[i].handle][records[i].operand0] = 1'b1;
        end else if (records[i].opcode inside {OP_ENQ, OP_DEQ}) begin
          model.pool_values[records[i].handle][records[i].result0] = 1'b1;
        end
      end
      records.delete();
      return failures;
    endfunction

    function int check_handle(aln_gaddr_t handle, string label);
      aln_cmd_rec cmds[$];
      int sources[$];
      int source_cmds[$][$];
      int source_of_cmd[$];
      int prior[$][$];
      aln_search_frame frames[$];
      aln_search_frame frame;
      aln_search_frame top;
      int empty_list[$];
      int steps;
      int total;
      int key;
      int found;
      bit progress;
      bit dead[longint unsigned];
      int deepest;
      int depth_resolved;
      int dropped;
      int first_drop;
      aln_move_kind_e deepest_kind[$];
      int deepest_arg[$];
      bit deepest_resolved[$];

      foreach (records[i]) begin
        if (records[i].launched && records[i].done && records[i].handle == handle) begin
          cmds.push_back(records[i]);
        end
      end
      total = cmds.size();
      if (total == 0) return 0;
      if ($test$plusargs("show_search")) begin
        $display("%s: searching handle %h, %0d commands", label, handle, total);
      end

      // Group by source in launch order
      foreach (cmds[i]) begin
        key = cmds[i].tile * CoreSlots + cmds[i].core;
        found = -1;
        foreach (sources[s]) if (sources[s] == key) found = s;
        if (found < 0) begin
          sources.push_back(key);
          source_cmds.push_back(empty_list);
          found = sources.size() - 1;
        end
        source_cmds[found].push_back(i);
        source_of_cmd.push_back(found);
      end
      foreach (source_cmds[s]) begin
        source_cmds[s].sort() with (cmds[item].launch_time * 64'd1000000 + 64'(cmds[item].id));
      end

      // Commands that completed before each command was launched
      foreach (cmds[i]) begin
        prior.push_back(empty_list);
        foreach (cmds[j]) begin
          if (cmds[j].complete_time < cmds[i].launch_time) prior[i].push_back(j);
        end
      end

      add_ring_order(cmds, prior);

      frame = new();
      frame.mark = model.undo_mark();
      foreach (sources[s]) frame.next_index.push_back(0);
      foreach (cmds[i]) frame.resolved.push_back(1'b0);
      build_moves(frame, cmds, source_cmds, prior);
      frames.push_back(frame);
      steps = 0;
      deepest = -1;

      while (frames.size() > 0) begin
        top = frames[$];

        // Deepest partial order, for the report of a handle that fails
        depth_resolved = 0;
        foreach (top.resolved[i]) depth_resolved += int'(top.resolved[i]);
        if (depth_resolved > deepest) begin
          deepest = depth_resolved;
          deepest_resolved = top.resolved;
          deepest_kind.delete();
          deepest_arg.delete();
          for (int i = 1; i < frames.size(); i++) begin
            deepest_kind.push_back(frames[i - 1].move_kind[frames[i - 1].choice - 1]);
            deepest_arg.push_back(frames[i - 1].move_arg[frames[i - 1].choice - 1]);
          end
        end

        // A masked ring's slots are compared exactly with memory at the end, and operations
        // decided before its fault showed may keep or drop their slot writes. An order whose
        // slots differ from memory is dropped here, and the search goes on past it.
        if (all_resolved(top) && top.fault_end != 0 && !slots_match(handle)) begin
          rejected++;
          if (dropped++ == 0) first_drop = steps;
          void'(frames.pop_back());
          model.undo_to(top.mark);
          continue;
        end

        if (all_resolved(top)) begin
          // The replay builds frames, and every new object draws from this thread's random
          // state, so that state is put back to keep the stimulus the same as without the option
          if ($test$plusargs("show_handles")) begin
            string random_state;
            random_state = process::self().get_randstate();
            model.undo_to(frames[0].mark);
            show_handle(handle, cmds);
            for (int i = 1; i < frames.size(); i++) begin
              void'(try_move(frames[i - 1], frames[i - 1].choice - 1, cmds, source_cmds, prior));
              $display("    %s %s", frames[i - 1].move_kind[frames[i - 1].choice - 1].name(),
                       cmds[frames[i - 1].move_arg[frames[i - 1].choice - 1]].describe());
            end
            process::self().set_randstate(random_state);
          end
          checked += total;
          foreach (cmds[i]) begin
            string name;
            name = {cmds[i].opcode.name(), " ", cmds[i].status.name()};
            if (!outcome_count.exists(name)) outcome_count[name] = 0;
            outcome_count[name]++;
          end
          foreach (frames[i]) begin
            if (i > 0 && frames[i - 1].move_kind[frames[i - 1].choice - 1] == MV_WAKE) wakes++;
          end
          note_steps(steps);
          note_long_search(handle, steps, total, label);
          return 0;
        end
        steps++;
        // Once an order has failed on the slots, the search gets a short budget of its own,
        // because a slot that no order explains would otherwise cost the whole budget
        if (steps > search_budget
            || (steps > 4 * total && longint'(steps) * longint'(total) > work_budget)
            || (dropped > 0 && steps - first_drop > 4 * total + 1000)) begin
          note_steps(steps);
          model.undo_to(frames[0].mark);
          show_failure(handle, cmds, deepest_kind, deepest_arg, deepest_resolved);
          if (dropped > 0) show_slots(handle);
          tb_error($sformatf({"%s: no decision on handle %h after %0d steps (%0d commands, ",
                              "%0d orders left its slots unlike memory)"}, label, handle, steps,
                             total, dropped));
          return 1;
        end
        progress = 1'b0;
        while (top.choice < top.move_kind.size()) begin
          frame = try_move(top, top.choice, cmds, source_cmds, prior);
          top.choice++;
          if (frame != null) begin
            // A state reached before by another order, which led nowhere, is not searched again
            frame.key = state_hash(handle, frame, cmds);
            if (dead.exists(frame.key)) begin
              model.undo_to(frame.mark);
              continue;
            end
            frames.push_back(frame);
            progress = 1'b1;
            break;
          end
        end
        if (!progress) begin
          void'(frames.pop_back());
          model.undo_to(top.mark);
          if (dead.size() < dead_limit) dead[top.key] = 1'b1;
        end
      end
      note_steps(steps);
      show_failure(handle, cmds, deepest_kind, deepest_arg, deepest_resolved);
      if (dropped > 0) show_slots(handle);
      tb_error($sformatf("%s: no legal order explains the completions on handle %h%s", label,
                         handle, dropped > 0
                         ? $sformatf(" (%0d orders left its slots unlike memory)", dropped) : ""));
      return 1;
    endfunction

    // Slots that memory holds otherwise than the model before the commands
    function void show_slots(aln_gaddr_t handle);
      aln_ring_desc_t ring;
      aln_gaddr_t addr;
      if (g_quiet) return;
      ring = aln_ring_desc_t'(model.rd_line(handle));
      if (!model.ring_ok(ring)) return;
      $display("  slots in memory unlike the model before these commands:");
      for (int i = 0; i < (1 << ring.slots_log2) && i < 4096; i++) begin
        addr = model.slot_addr(ring, 32'(i));
        if (mem_read64(addr) == model.rd64(addr)) continue;
        $display("    slot %0d: memory %h, model %h", i, mem_read64(addr), model.rd64(addr));
      end
    endfunction

    // Every slot of a masked pointer ring against memory, as compare_memory sees them. A payload
    // ring's slots hold buffers that also pass through its pool, whose doomed pushes and pops may
    // keep or drop their writes, so its slots are left to the memory compare.
    function bit slots_match(aln_gaddr_t handle);
      aln_ring_desc_t ring;
      aln_gaddr_t addr;
      if (!model.no_compare.exists(handle)) return 1'b1;
      ring = aln_ring_desc_t'(model.rd_line(handle));
      if (!model.ring_ok(ring) || ring.flags[RingFlagPayload]) return 1'b1;
      for (int i = 0; i < (1 << ring.slots_log2) && i < 4096; i++) begin
        for (int b = 0; b < 8; b++) begin
          addr = model.slot_addr(ring, 32'(i)) + aln_gaddr_t'(b);
          if (!model.image.exists(addr) || model.no_compare.exists(addr)) continue;
          if (mem_byte(addr) != model.image[addr]) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function void note_steps(int steps);
      total_steps += longint'(steps);
      if (steps > largest_steps) largest_steps = steps;
    endfunction

    // Searches that come near the budget are named, so that a budget in use can be judged
    function void note_long_search(aln_gaddr_t handle, int steps, int total, string label);
      if (steps > search_budget / 10) begin
        $display("%s: handle %h took %0d search moves for %0d commands", label, handle, steps,
                 total);
      end
    endfunction

    // A failing handle as a short case: the state before its commands, the longest prefix of a
    // legal order that the search found, and the commands that no move after it explains,
    // earliest completion first
    function void show_failure(aln_gaddr_t handle, ref aln_cmd_rec cmds[$],
                               ref aln_move_kind_e kinds[$], ref int args[$],
                               ref bit resolved[$]);
      int open[$];
      if (g_quiet) return;
      show_handle(handle, cmds);
      $display("  longest legal prefix, %0d moves:", kinds.size());
      foreach (kinds[i]) begin
        $display("    %s %s", kinds[i].name(), cmds[args[i]].describe());
      end
      foreach (cmds[i]) if (i >= resolved.size() || !resolved[i]) open.push_back(i);
      open.sort() with (cmds[item].complete_time);
      $display("  not explained after that prefix, earliest completion first:");
      foreach (open[i]) begin
        if (i >= 8) break;
        $display("    %s -> %s r0=%h r1=%h launch=%0d done=%0d", cmds[open[i]].describe(),
                 cmds[open[i]].status.name(), cmds[open[i]].result0, cmds[open[i]].result1,
                 cmds[open[i]].launch_time, cmds[open[i]].complete_time);
      end
    endfunction

    // Everything that decides the rest of a search, folded into 64 bits: the commands still
    // open, the handle's line, its live slots, pool entries or node chain, and the buffers of
    // open second phases
    function longint unsigned mix(longint unsigned hash, logic [63:0] value);
      hash = (hash ^ longint'(value)) * 64'h0000_0100_0000_01b3;
      return hash ^ (hash >> 29);
    endfunction

    function longint unsigned state_hash(aln_gaddr_t handle, aln_search_frame frame,
                                         ref aln_cmd_rec cmds[$]);
      longint unsigned hash;
      aln_line_t line;
      aln_ring_desc_t ring;
      aln_gaddr_t base;
      aln_gaddr_t node;
      logic [31:0] top;
      logic [31:0] capacity;
      logic [63:0] bits;
      bit ok;
      int waiting[$];
      hash = 64'hcbf2_9ce4_8422_2325;
      line = model.rd_line(handle);
      for (int w = 0; w < WordsPerLine; w++) hash = mix(hash, line[64*w+:64]);
      hash = mix(hash, 64'(model.faulted(handle)));
      hash = mix(hash, 64'(frame.fault_end));
      hash = mix(hash, 64'(frame.fault_by_write));

      // Open commands and where each source stands
      bits = '0;
      foreach (frame.resolved[i]) begin
        bits[i%64] = frame.resolved[i];
        if (i % 64 == 63) begin
          hash = mix(hash, bits);
          bits = '0;
        end
      end
      hash = mix(hash, bits);
      foreach (frame.next_index[i]) hash = mix(hash, 64'(frame.next_index[i]));
      hash = mix(hash, 64'h5);
      foreach (frame.second_queue[i]) begin
        hash = mix(hash, 64'(frame.second_queue[i]));
        hash = mix(hash, 64'(cmds[frame.second_queue[i]].model_buffer));
        hash = mix(hash, 64'(cmds[frame.second_queue[i]].model_bytes));
        if (check_destinations) begin
          hash = mix(hash, model.rd64(cmds[frame.second_queue[i]].model_buffer));
          hash = mix(hash, model.rd64(cmds[frame.second_queue[i]].model_buffer + 8));
        end
      end
      hash = mix(hash, 64'h7);
      // Waiters as a set, since the order of their retries is searched anyway
      waiting = frame.parked;
      waiting.sort();
      foreach (waiting[i]) hash = mix(hash, 64'(waiting[i]));
      hash = mix(hash, 64'hb);

      // Memory behind the line. Where destinations are checked, the first payload word of each
      // buffer counts too, since two elements in one buffer leave equal slots.
      ring = aln_ring_desc_t'(line);
      model.pool_fields(line, base, top, capacity, ok);
      if (model.ring_walk_ok(ring)) begin
        for (logic [31:0] i = ring.head; i != ring.tail; i++) begin
          hash = mix(hash, model.rd64(model.slot_addr(ring, i)));
          if (check_destinations && ring.flags[RingFlagPayload]) begin
            hash = mix(hash, model.rd64(aln_gaddr_t'(model.rd64(model.slot_addr(ring, i)))));
          end
        end
      end
      // Stale slots count as well where the end of the search compares them with memory
      if (frame.fault_end != 0 && model.ring_ok(ring) && model.no_compare.exists(handle)) begin
        for (int i = 0; i < (1 << ring.slots_log2) && i < 4096; i++) begin
          hash = mix(hash, model.rd64(model.slot_addr(ring, 32'(i))));
        end
      end
      if (ok && model.pool_walk_ok(top, capacity)) begin
        for (int i = 0; i < int'(top) && i < 4096; i++) begin
          hash = mix(hash, model.rd64(base + aln_gaddr_t'(8 * i)));
        end
      end
      if (line[7:4] == DESC_LIST) begin
        node = line[111:64];
        for (int i = 0; i < int'(line[224+:32]) && i < 64; i++) begin
          hash = mix(hash, model.rd64(node));
          if (check_destinations) hash = mix(hash, model.rd64(node + 8));
          node = model.rd64(node);
        end
      end else if (!model.ring_ok(ring) && !(ok && capacity != 0)) begin
        node = line[47:0];
        for (int i = 0; i < 64 && node != 0; i++) begin
          node = model.rd64(node);
          hash = mix(hash, 64'(node));
        end
      end
      return hash;
    endfunction

    // The model's view of the handle before these commands, and the commands
    function void show_handle(aln_gaddr_t handle, ref aln_cmd_rec cmds[$]);
      aln_line_t line;
      aln_ring_desc_t ring;
      aln_gaddr_t base;
      logic [31:0] top;
      logic [31:0] capacity;
      bit ok;
      if (g_quiet) return;
      line = model.rd_line(handle);
      ring = aln_ring_desc_t'(line);
      $display("  model: words %h %h, faulted %0d", line[63:0], line[127:64],
               model.faulted(handle));
      if (model.ring_walk_ok(ring)) begin
        $display("  ring: head %0d tail %0d pending %0d", ring.head, ring.tail, ring.pending);
        for (logic [31:0] i = ring.head; i != ring.tail; i++) begin
          $display("    slot %0d: %h", i, model.rd64(model.slot_addr(ring, i)));
        end
      end
      if (!model.ring_ok(ring) && line[3:0] == 4'h0 && line[7:4] == 4'h0) begin
        aln_gaddr_t node;
        node = line[47:0];
        for (int i = 0; i < 16 && node != 0; i++) begin
          $display("    node %h -> %h", node, model.rd64(node));
          node = model.rd64(node);
        end
      end
      model.pool_fields(line, base, top, capacity, ok);
      if (ok && model.pool_walk_ok(top, capacity)) begin
        $display("  pool: top %0d of %0d", top, capacity);
        for (int i = 0; i < int'(top); i++) $display("    %0d: %h", i,
                                                    model.rd64(base + aln_gaddr_t'(8 * i)));
      end
      foreach (cmds[i]) begin
        $display("  %s -> %s r0=%h r1=%h launch=%0d done=%0d", cmds[i].describe(),
                 cmds[i].status.name(), cmds[i].result0, cmds[i].result1, cmds[i].launch_time,
                 cmds[i].complete_time);
      end
    endfunction

    // Ring FIFO order as extra precedence. A value enqueued and dequeued exactly once links its
    // ENQ_PTR to its DEQ_PTR, and when one dequeue finished before another began, the first
    // value was enqueued first. Without this the search tries every order of the ENQ_PTRs.
    function void add_ring_order(ref aln_cmd_rec cmds[$], ref int prior[$][$]);
      int enq_of[logic [63:0]];
      int deq_of[logic [63:0]];
      int enq_count[logic [63:0]];
      int deq_count[logic [63:0]];
      logic [63:0] values[$];
      logic [63:0] published;
      foreach (cmds[i]) begin
        if (cmds[i].opcode == OP_ENQ_PTR && cmds[i].status == ST_OK) begin
          enq_count[cmds[i].operand0] = enq_count.exists(cmds[i].operand0)
              ? enq_count[cmds[i].operand0] + 1 : 1;
          enq_of[cmds[i].operand0] = i;
        end
        // A payload ENQ publishes the same slot word as an ENQ_PTR of its buffer and length, so
        // a buffer that changed owners in the round can carry one value twice
        if (cmds[i].opcode == OP_ENQ && cmds[i].status == ST_OK) begin
          published = (64'(cmds[i].length) << SlotLengthLsb) | 64'(cmds[i].result0[47:0]);
          enq_count[published] = enq_count.exists(published) ? enq_count[published] + 1 : 1;
        end
        if (cmds[i].opcode == OP_DEQ_PTR && cmds[i].status == ST_OK) begin
          deq_count[cmds[i].result0] = deq_count.exists(cmds[i].result0)
              ? deq_count[cmds[i].result0] + 1 : 1;
          deq_of[cmds[i].result0] = i;
        end
      end
      // A dequeue that may have waited can take its first phase before the enqueue, so only
      // one without a wait budget must follow it. A value that the ring held before these
      // commands may be dequeued from its earlier enqueue, so it links nothing.
      foreach (enq_of[value]) begin
        if (model.ring_values.exists(cmds[0].handle)
            && model.ring_values[cmds[0].handle].exists(value)) continue;
        if (enq_count[value] == 1 && deq_count.exists(value) && deq_count[value] == 1) begin
          values.push_back(value);
          if (cmds[deq_of[value]].wait_budget == 0) prior[deq_of[value]].push_back(enq_of[value]);
        end
      end
      foreach (values[a]) begin
        foreach (values[b]) begin
          if (cmds[deq_of[values[a]]].complete_time < cmds[deq_of[values[b]]].launch_time) begin
            prior[enq_of[values[b]]].push_back(enq_of[values[a]]);
          end
        end
      end
    endfunction

    // An ENQ or DEQ that completed OK names the buffer its first phase took, and a DEQ also the
    // bytes it delivered, which the second phase only repeats. A first phase that took another
    // buffer or element is dropped there, instead of after every move up to its second phase.
    function bit second_results_fit(aln_cmd_rec rec);
      if (rec.status != ST_OK || !(rec.opcode inside {OP_ENQ, OP_DEQ})) return 1'b1;
      return results_match(rec, ST_OK, 64'(rec.model_buffer),
                           rec.opcode == OP_DEQ ? 64'(rec.model_bytes) : 64'h0, 1'b1);
    endfunction

    function bit all_resolved(aln_search_frame frame);
      foreach (frame.resolved[i]) if (!frame.resolved[i]) return 1'b0;
      return 1'b1;
    endfunction

    function bit eligible(aln_search_frame frame, int index, ref int prior[$][$]);
      for (int k = 0; k < prior[index].size(); k++) begin
        if (!frame.resolved[prior[index][k]]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Candidate moves, most likely first
    function void build_moves(aln_search_frame frame, ref aln_cmd_rec cmds[$],
                              ref int source_cmds[$][$], ref int prior[$][$]);
      longint unsigned keys[$];
      aln_move_kind_e kinds[$];
      int args[$];
      int order[$];
      int index;
      bit pending_publish;
      bit first_enq;
      pending_publish = 1'b0;
      foreach (frame.second_queue[i]) begin
        if (cmds[frame.second_queue[i]].opcode == OP_ENQ) pending_publish = 1'b1;
      end
      // Enqueues publish in admission order, while a dequeue's delivery and buffer return may
      // finish before or after any other second phase
      first_enq = 1'b1;
      foreach (frame.second_queue[i]) begin
        index = frame.second_queue[i];
        if (cmds[index].opcode == OP_ENQ) begin
          if (!first_enq) continue;
          first_enq = 1'b0;
        end
        kinds.push_back(MV_SECOND);
        args.push_back(index);
        keys.push_back(cmds[index].complete_time);
      end
      foreach (frame.parked[i]) begin
        index = frame.parked[i];
        kinds.push_back(MV_WAKE);
        args.push_back(index);
        keys.push_back(cmds[index].complete_time);
        if (cmds[index].status inside {ST_TIMEOUT, ST_CANCELLED}) begin
          kinds.push_back(MV_TIMEOUT);
          args.push_back(index);
          keys.push_back(cmds[index].complete_time);
        end
      end
      foreach (source_cmds[s]) begin
        if (frame.next_index[s] >= source_cmds[s].size()) continue;
        index = source_cmds[s][frame.next_index[s]];
        if (!eligible(frame, index, prior)) continue;
        if (cmds[index].opcode == OP_ENQ_PTR && pending_publish) continue;
        if (cmds[index].opcode == OP_DESC_INVALIDATE && frame.second_queue.size() > 0) continue;
        kinds.push_back(MV_FIRST);
        args.push_back(index);
        keys.push_back(cmds[index].launch_time);
        if (model.faulted(cmds[index].handle) && cmds[index].launch_time <= frame.fault_end
            && !(cmds[index].opcode inside {OP_DESC_FLUSH, OP_FLUSH_ALL, OP_RANGE_WRITEBACK,
                                            OP_RANGE_INVALIDATE, OP_DESC_INVALIDATE})) begin
          kinds.push_back(MV_FIRST_DECIDED);
          args.push_back(index);
          keys.push_back(cmds[index].launch_time);
        end
        // A waiter leaves only woken, timed out or cancelled, never EMPTY or FULL
        if (cmds[index].wait_budget != 0 && !(cmds[index].status inside {ST_EMPTY, ST_FULL})) begin
          kinds.push_back(MV_FIRST_PARK);
          args.push_back(index);
          keys.push_back(cmds[index].launch_time);
        end
      end
      foreach (kinds[i]) order.push_back(i);
      order.sort() with (keys[item]);
      foreach (order[i]) begin
        frame.move_kind.push_back(kinds[order[i]]);
        frame.move_arg.push_back(args[order[i]]);
      end
    endfunction

    // Apply one move to a copy of the frame; null when the outcome contradicts what was seen
    function aln_search_frame try_move(aln_search_frame top, int choice, ref aln_cmd_rec cmds[$],
                                       ref int source_cmds[$][$], ref int prior[$][$]);
      aln_search_frame next;
      aln_cmd_rec rec;
      aln_move_kind_e kind;
      aln_outcome_e outcome;
      aln_status_e status;
      logic [63:0] result0;
      logic [63:0] result1;
      bit check_results;
      int index;
      int mark;
      bit was_faulted;
      kind = top.move_kind[choice];
      index = top.move_arg[choice];
      rec = cmds[index];
      mark = model.undo_mark();
      next = new();
      next.mark = mark;
      next.next_index = top.next_index;
      next.second_queue = top.second_queue;
      next.parked = top.parked;
      next.resolved = top.resolved;
      next.fault_end = top.fault_end;
      next.fault_by_write = top.fault_by_write;
      was_faulted = model.faulted(rec.handle);

      unique case (kind)
        MV_FIRST, MV_FIRST_PARK: begin
          foreach (source_cmds[s]) begin
            if (source_cmds[s].size() > next.next_index[s]
                && source_cmds[s][next.next_index[s]] == index) next.next_index[s]++;
          end
          outcome = model.first_phase(rec, kind == MV_FIRST_PARK, 1'b0, status, result0, result1,
                                      check_results);
          if (kind == MV_FIRST_PARK && outcome != OUT_PARK) begin
            model.undo_to(mark);
            return null;
          end
          if (outcome == OUT_SECOND && !second_results_fit(rec)) begin
            model.undo_to(mark);
            return null;
          end
          if (outcome == OUT_PARK) begin
            next.parked.push_back(index);
          end else if (outcome == OUT_SECOND) begin
            next.second_queue.push_back(index);
          end else begin
            if (!results_match(rec, status, result0, result1, check_results)) begin
              model.undo_to(mark);
              return null;
            end
            next.resolved[index] = 1'b1;
          end
          if (rec.opcode == OP_DESC_INVALIDATE) begin
            // Every waiter of the handle completes CANCELLED
            foreach (next.parked[i]) begin
              if (cmds[next.parked[i]].status != ST_CANCELLED) begin
                model.undo_to(mark);
                return null;
              end
              next.resolved[next.parked[i]] = 1'b1;
            end
            next.parked.delete();
          end
        end
        MV_SECOND: begin
          foreach (next.second_queue[i]) begin
            if (next.second_queue[i] == index) begin
              next.second_queue.delete(i);
              break;
            end
          end
          model.second_phase(rec, status, result0, result1, check_results);
          if (model.faulted(rec.handle) && rec.status == ST_MEM_ERROR) begin
            status = ST_MEM_ERROR;
            check_results = 1'b0;
          end else if (model.faulted(rec.handle) && top.fault_by_write && write_fault_strict) begin
            model.undo_to(mark);
            return null;
          end
          if (!results_match(rec, status, result0, result1, check_results)) begin
            model.undo_to(mark);
            return null;
          end
          if (check_destinations && rec.opcode == OP_DEQ && status == ST_OK
              && !model.destination_matches(rec.operand0[47:0], rec.model_bytes)) begin
            model.undo_to(mark);
            return null;
          end
          next.resolved[index] = 1'b1;
        end
        MV_WAKE: begin
          outcome = model.first_phase(rec, 1'b0, 1'b1, status, result0, result1, check_results);
          if (status inside {ST_EMPTY, ST_FULL}
              || (outcome == OUT_SECOND && !second_results_fit(rec))) begin
            model.undo_to(mark);
            return null;
          end
          foreach (next.parked[i]) begin
            if (next.parked[i] == index) begin
              next.parked.delete(i);
              break;
            end
          end
          if (outcome == OUT_SECOND) begin
            next.second_queue.push_back(index);
          end else begin
            if (!results_match(rec, status, result0, result1, check_results)) begin
              model.undo_to(mark);
              return null;
            end
            next.resolved[index] = 1'b1;
          end
        end
        MV_TIMEOUT: begin
          foreach (next.parked[i]) begin
            if (next.parked[i] == index) begin
              next.parked.delete(i);
              break;
            end
          end
          next.resolved[index] = 1'b1;
        end

        // Decided behind a failing access before the handle showed as faulted. It completes
        // as decided, or MEM_ERROR with its changes kept when it met the failing write. Behind a
        // failing write, only completions without a memory access may still be OK here, because
        // the search cannot tell a read answered before that write from one answered after it.
        // Behind a failing read, a command that ended TIMEOUT or CANCELLED may have parked, since
        // nothing on the faulted handle wakes it.
        MV_FIRST_DECIDED: begin
          bit park;
          if (top.fault_by_write && !(rec.status inside {ST_MEM_ERROR, ST_EMPTY, ST_FULL})) begin
            return null;
          end
          if (top.fault_by_write && write_fault_strict && rec.status != ST_MEM_ERROR) return null;
          foreach (source_cmds[s]) begin
            if (source_cmds[s].size() > next.next_index[s]
                && source_cmds[s][next.next_index[s]] == index) next.next_index[s]++;
          end
          park = !top.fault_by_write && rec.status inside {ST_TIMEOUT, ST_CANCELLED};
          model.decide_unfaulted = 1'b1;
          outcome = model.first_phase(rec, park, 1'b0, status, result0, result1, check_results);
          model.decide_unfaulted = 1'b0;
          if (outcome == OUT_PARK && park) begin
            next.parked.push_back(index);
            build_moves(next, cmds, source_cmds, prior);
            return next;
          end
          if (outcome != OUT_COMPLETE) begin
            model.undo_to(mark);
            return null;
          end
          if (rec.status != ST_MEM_ERROR
              && !results_match(rec, status, result0, result1, check_results)) begin
            model.undo_to(mark);
            return null;
          end
          next.resolved[index] = 1'b1;
        end
        default: ;
      endcase

      // A failing access is taken into account until 64 cycles after its own result
      if (!was_faulted && model.faulted(rec.handle)) begin
        next.fault_end = rec.complete_time + 64;
        next.fault_by_write = !(rec.opcode inside {OP_DEQ_PTR, OP_DEQ, OP_POOL_POP});
      end
      build_moves(next, cmds, source_cmds, prior);
      return next;
    endfunction
    function void report();
      $display("scoreboard: %0d commands checked, %0d wakes, %0d search moves (%0d on one handle)",
               checked, wakes, total_steps, largest_steps);
      if (rejected > 0) $display("  orders dropped on a ring's slots in memory: %0d", rejected);
      foreach (outcome_count[name]) $display("  %s: %0d", name, outcome_count[name]);
    endfunction
  endclass

endpackage
