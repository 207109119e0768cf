// Target measurements at the top level, chosen by +TEST=<name> on tb_perf
package aln_perf_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;
  import aln_core_pkg::*;
  import aln_tests_pkg::*;

  localparam int unsigned HomeTile = 0;
  localparam int unsigned MemLatency = 100;
  localparam int unsigned WindowGrants = 1000;
  localparam int unsigned P99Samples = 100;
  localparam int unsigned ProducersPerTile = 4;
  localparam int unsigned ConsumerCores = 4;
  localparam int unsigned ConsumerLanes = 4;
  localparam int unsigned LongWait = 16'hffff;
  localparam int unsigned ConsumerWait = 64;
  localparam longint unsigned StepLimit = 400000;
  // Longer than a producer's wait budget, so a quiet spell this long is a hang
  localparam longint unsigned StallLimit = 100000;
  localparam logic [63:0] FullLimit = 64'h0000_ffff_ffff_ffff;

  // About the bandwidth-delay product of the home link: a grant crosses the mesh, the source reads
  // 100-cycle memory and the data crosses back, some 160 cycles at one flit per cycle.
  localparam logic [63:0] GrantBudget = 64'(160 * DataBytes);

  // Events seen on the home tile's mesh port
  typedef struct {
    longint unsigned cycle;
    int tile;
    int core;
    aln_opcode_e opcode;
    aln_status_e status;
  } result_event_t;

  typedef struct {
    longint unsigned cycle;
    int src_tile;
    aln_gaddr_t dst_addr;
    int bytes;
    bit error;
  } data_event_t;

  result_event_t results[$];
  data_event_t arrivals[$];
  longint unsigned bulk_flits;
  longint unsigned loop_expected;
  longint unsigned loop_bytes;

  // Stage times of one traced remote ENQ, each seen at a port: the home's mesh port, the home's
  // memory port and the producer's core port
  localparam int unsigned Stages = 8;

  function automatic string stage_name(int stage);
    case (stage)
      0: return "command to the home";
      1: return "admission and first phase";
      2: return "pool pop";
      3: return "grant wait";
      4: return "data";
      5: return "write responses";
      6: return "second phase";
      default: return "result to the core";
    endcase
  endfunction

  // Marks inside the home engine, taken by probes of tb_perf: admitted to the ordering table,
  // first dispatch, receive listed at the grant scheduler, head of its domain, first pick, GRANT out
  // of the scheduler
  localparam int unsigned InnerMarks = 6;
  // Cycles of a head that is not picked, by the reason the scheduler gives
  localparam int unsigned HeadReasons = 4;
  localparam int unsigned InnerStages = 8 + HeadReasons;
  // Admission cycles by reason: before the arbiter, table full, table parts, take limit, quota,
  // round-robin, after the grant
  localparam int unsigned AdmReasons = 7;
  localparam int unsigned InnerLines = InnerStages + AdmReasons;

  // Marks after the first GRANT, at the initiator's port and memory and at the home: GRANT in at
  // the initiator, source read issued, its last beat, DATA head out, first payload write issued at
  // the home, second-phase dispatch, slot write decided by the queue manager, offered to the memory
  // port, taken by it, issued and answered
  localparam int unsigned AfterMarks = 11;
  localparam int unsigned AfterLines = AfterMarks + 3;

  function automatic string inner_name(int stage);
    case (stage)
      0: return "admission";
      1: return "ordering table";
      12: return "  before the arbiter";
      13: return "  table full";
      14: return "  table parts";
      15: return "  take limit";
      16: return "  quota";
      17: return "  round-robin";
      18: return "  after the grant";
      2: return "parked until woken";
      3: return "cache and queue manager";
      4: return "domain FIFO";
      5: return "head, output FIFO full";
      6: return "head, no deficit credit";
      7: return "head, share does not fit";
      8: return "head, other domain picked";
      9: return "head, other";
      10: return "grant pipeline and FIFO";
      default: return "mesh transmit";
    endcase
  endfunction

  function automatic string after_name(int stage);
    case (stage)
      0: return "GRANT across the mesh";
      1: return "GRANT to source read";
      2: return "source read";
      3: return "read data to DATA out";
      4: return "DATA across the mesh";
      5: return "DATA to payload write";
      6: return "payload write";
      7: return "response to dispatch";
      8: return "dispatch to decision";
      9: return "decision to request";
      10: return "request to port";
      11: return "port to slot write";
      12: return "slot write";
      default: return "slot response to RESULT";
    endcase
  endfunction

  class stage_rec;
    int key;
    aln_gaddr_t buffer;
    longint unsigned bytes;
    bit granted;
    // launch, CMD at the home, pool read issued and answered, first GRANT out, last DATA in, last
    // write response of the buffer, RESULT out, completion at the core
    longint unsigned at[Stages + 1];
    int entry;
    bit dispatched;
    bit woken;
    bit adm_granted;
    longint unsigned wake_at;
    longint unsigned inner[InnerMarks];
    longint unsigned head_wait[HeadReasons];
    longint unsigned adm_wait[AdmReasons];
    aln_gaddr_t src;
    aln_gaddr_t handle;
    int read_id;
    int slot_id;
    longint unsigned slot_cycle;
    longint unsigned after[AfterMarks];
  endclass

  typedef struct {
    longint unsigned latency;
    longint unsigned span[AfterLines];
  } after_sample_t;

  after_sample_t after_samples[$];
  int after_missed[AfterMarks];

  typedef struct {
    longint unsigned latency;
    longint unsigned span[InnerLines];
  } inner_sample_t;

  inner_sample_t inner_samples[$];
  int inner_woken;
  stage_rec inner_of_entry[int];

  typedef struct {
    aln_maddr_t addr;
    int beats;
    int beat;
    longint unsigned cycle;
  } mem_access_t;

  typedef struct {
    longint unsigned request;
    longint unsigned answer;
  } pool_read_t;

  aln_gaddr_t slot_rings[$];
  aln_maddr_t slot_low[$];
  aln_maddr_t slot_high[$];
  stage_rec slot_waiting[$];
  stage_rec slot_issuing[$];

  // The queue manager sends no memory request while the memory port has not yet taken the data of
  // its last write, which waits there until the write issues
  localparam longint unsigned HeldMin = 16;
  longint unsigned qm_owed;
  int qm_held_count;
  longint unsigned qm_held_cycles;
  longint unsigned qm_held_longest;

  bit stage_traced[int];
  stage_rec stage_open[$];
  stage_rec stage_closed[int][$];
  mem_access_t home_reads[int][$];
  mem_access_t home_writes[int][$];
  pool_read_t pool_seen[aln_gaddr_t];
  aln_maddr_t pool_low[$];
  aln_maddr_t pool_high[$];
  longint unsigned stage_sum[Stages];
  longint unsigned stage_max[Stages];
  int stage_count;
  int stage_missed;

  function automatic int producer_key(int tile, int core);
    return tile * 16 + core;
  endfunction

  function automatic stage_rec open_of(int key);
    foreach (stage_open[i]) if (stage_open[i].key == key) return stage_open[i];
    return null;
  endfunction

  function automatic stage_rec buffer_of(aln_gaddr_t addr);
    foreach (stage_open[i]) begin
      if (stage_open[i].granted && addr >= stage_open[i].buffer
          && addr < stage_open[i].buffer + aln_gaddr_t'(stage_open[i].bytes)) begin
        return stage_open[i];
      end
    end
    return null;
  endfunction

  function automatic void home_cmd(int src_tile, aln_cmd_t cmd);
    stage_rec rec;
    int key;
    key = producer_key(src_tile, int'(cmd.src.core));
    if (cmd.opcode != OP_ENQ || !stage_traced.exists(key)) return;
    rec = new();
    rec.key = key;
    rec.bytes = longint'(cmd.length);
    rec.at[1] = g_cycle;
    stage_open.push_back(rec);
  endfunction

  function automatic void home_grant(aln_grant_t grant);
    stage_rec rec;
    rec = open_of(producer_key(int'(grant.dst.tile), int'(grant.dst.core)));
    if (rec == null || rec.granted) return;
    rec.granted = 1'b1;
    rec.buffer = grant.dst_addr;
    rec.src = grant.src_addr;
    rec.at[4] = g_cycle;
    if (pool_seen.exists(grant.dst_addr)) begin
      rec.at[2] = pool_seen[grant.dst_addr].request;
      rec.at[3] = pool_seen[grant.dst_addr].answer;
    end
  endfunction

  function automatic void home_data_trace(aln_gaddr_t dst_addr);
    stage_rec rec;
    rec = buffer_of(dst_addr);
    if (rec != null) rec.at[5] = g_cycle;
  endfunction

  // Probes inside the home engine
  function automatic void inner_alloc(aln_cmd_t cmd);
    stage_rec rec;
    if (cmd.opcode != OP_ENQ) return;
    rec = open_of(producer_key(int'(cmd.src.tile), int'(cmd.src.core)));
    if (rec != null && rec.inner[0] == 0) rec.inner[0] = g_cycle;
  endfunction

  function automatic void inner_dispatch(aln_op_t op);
    stage_rec rec;
    if (op.cmd.opcode != OP_ENQ) return;
    rec = open_of(producer_key(int'(op.cmd.src.tile), int'(op.cmd.src.core)));
    if (rec == null) return;
    if (op.phase == PHASE_WAKE) begin
      rec.woken = 1'b1;
      rec.wake_at = g_cycle;
    end
    if (op.phase == PHASE_SECOND && rec.after[5] == 0) begin
      rec.after[5] = g_cycle;
      rec.handle = op.cmd.handle;
      slot_waiting.push_back(rec);
    end
    if (op.phase != PHASE_FIRST || rec.dispatched) return;
    rec.dispatched = 1'b1;
    rec.inner[1] = g_cycle;
    rec.entry = int'(op.entry);
    inner_of_entry[rec.entry] = rec;
  endfunction

  function automatic void inner_listed(int entry);
    if (inner_of_entry.exists(entry) && inner_of_entry[entry].inner[2] == 0) begin
      inner_of_entry[entry].inner[2] = g_cycle;
    end
  endfunction

  // One call per domain and cycle with the scheduler's view of that domain's head
  function automatic void inner_head(bit valid, int entry, bit picked, bit room, bit fits,
                                     bit credit, bit refill);
    stage_rec rec;
    if (!valid || !inner_of_entry.exists(entry)) return;
    rec = inner_of_entry[entry];
    if (rec.inner[2] == 0 || rec.inner[4] != 0) return;
    if (rec.inner[3] == 0) rec.inner[3] = g_cycle;
    if (picked) rec.inner[4] = g_cycle;
    else if (!room) rec.head_wait[0]++;
    else if (!credit && !refill) rec.head_wait[1]++;
    else if (!fits) rec.head_wait[2]++;
    else rec.head_wait[3]++;
  endfunction

  // One call per cycle for each traced source not yet admitted: pending in the arbiter, and the
  // arbiter's view of its class
  function automatic void inner_admission(int key, bit pending, bit room, bit table_room,
                                          bit part_room, bit take_open, bit is_take,
                                          bit quota_room);
    stage_rec rec;
    rec = open_of(key);
    if (rec == null || rec.inner[0] != 0) return;
    if (!pending) begin
      // Before the check sets the entry, or granted and waiting for the table to take it
      if (rec.adm_granted) rec.adm_wait[6]++;
      else rec.adm_wait[0]++;
    end else if (!table_room) rec.adm_wait[1]++;
    else if (!part_room) rec.adm_wait[2]++;
    else if (is_take && !take_open) rec.adm_wait[3]++;
    else if (!quota_room || !room) rec.adm_wait[4]++;
    else rec.adm_wait[5]++;
  endfunction

  function automatic void inner_adm_grant(int key);
    stage_rec rec;
    rec = open_of(key);
    if (rec != null && rec.inner[0] == 0) rec.adm_granted = 1'b1;
  endfunction

  function automatic void inner_grant_out(int entry);
    if (inner_of_entry.exists(entry) && inner_of_entry[entry].inner[4] != 0
        && inner_of_entry[entry].inner[5] == 0) begin
      inner_of_entry[entry].inner[5] = g_cycle;
    end
  endfunction

  function automatic void home_result_trace(aln_result_t result);
    stage_rec rec;
    int key;
    key = producer_key(int'(result.dst.tile), int'(result.dst.core));
    rec = open_of(key);
    if (rec == null || result.opcode != OP_ENQ) return;
    rec.at[7] = g_cycle;
    if (rec.dispatched && inner_of_entry.exists(rec.entry) && inner_of_entry[rec.entry] == rec) begin
      inner_of_entry.delete(rec.entry);
    end
    foreach (stage_open[i]) begin
      if (stage_open[i] == rec) begin
        stage_open.delete(i);
        break;
      end
    end
    // A refused ENQ is retried by the producer and is not traced
    if (result.status == ST_OK) stage_closed[key].push_back(rec);
  endfunction

  // Home memory: reads of a pool word give the buffer it pops, write responses close buffer writes
  function automatic bit in_pool(aln_maddr_t addr);
    foreach (pool_low[i]) if (addr >= pool_low[i] && addr < pool_high[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void home_read_request(int id, aln_maddr_t addr, int beats);
    home_reads[id].push_back('{addr: addr, beats: beats, beat: 0, cycle: g_cycle});
  endfunction

  function automatic void home_read_beat(int id, logic [DataWidth-1:0] data);
    mem_access_t access;
    aln_maddr_t base;
    if (!home_reads.exists(id) || home_reads[id].size() == 0) return;
    access = home_reads[id][0];
    base = (access.addr & ~aln_maddr_t'(DataBytes - 1)) + aln_maddr_t'(access.beat * DataBytes);
    for (int w = 0; w < DataBytes / 8; w++) begin
      aln_maddr_t word;
      aln_gaddr_t pointer;
      word = base + aln_maddr_t'(8 * w);
      if (word < access.addr || !in_pool(word)) continue;
      pointer = aln_gaddr_t'(data[64*w+:64]);
      pool_seen[pointer] = '{request: access.cycle, answer: g_cycle};
    end
    home_reads[id][0].beat++;
    if (home_reads[id][0].beat == access.beats) void'(home_reads[id].pop_front());
  endfunction

  function automatic void home_write_request(int id, aln_maddr_t addr, int beats);
    stage_rec rec;
    home_writes[id].push_back('{addr: addr, beats: beats, beat: 0, cycle: g_cycle});
    rec = buffer_of(gaddr(HomeTile, longint'(addr)));
    if (rec != null && rec.after[4] == 0) rec.after[4] = g_cycle;
    // The slots of a ring are written in the order of its second phases
    foreach (slot_issuing[i]) begin
      if (in_slots_of(slot_issuing[i].handle, addr)) begin
        slot_issuing[i].after[9] = g_cycle;
        slot_issuing[i].slot_id = id;
        slot_issuing[i].slot_cycle = g_cycle;
        slot_issuing.delete(i);
        break;
      end
    end
  endfunction

  function automatic bit in_slots_of(aln_gaddr_t handle, aln_maddr_t addr);
    foreach (slot_rings[i]) begin
      if (slot_rings[i] == handle && addr >= slot_low[i] && addr < slot_high[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The queue manager's writes as it decides them, as they are offered to the memory port and as
  // it takes them
  function automatic void home_slot_decided(aln_maddr_t addr);
    foreach (slot_waiting[i]) begin
      if (in_slots_of(slot_waiting[i].handle, addr) && slot_waiting[i].after[6] == 0) begin
        slot_waiting[i].after[6] = g_cycle;
        break;
      end
    end
  endfunction

  function automatic void home_port_write(aln_maddr_t addr, bit taken);
    foreach (slot_waiting[i]) begin
      if (in_slots_of(slot_waiting[i].handle, addr)) begin
        if (slot_waiting[i].after[7] == 0) slot_waiting[i].after[7] = g_cycle;
        if (taken) begin
          slot_waiting[i].after[8] = g_cycle;
          slot_issuing.push_back(slot_waiting[i]);
          slot_waiting.delete(i);
        end
        break;
      end
    end
  endfunction

  function automatic void home_write_done(int id);
    stage_rec rec;
    mem_access_t access;
    if (!home_writes.exists(id) || home_writes[id].size() == 0) return;
    access = home_writes[id].pop_front();
    rec = buffer_of(gaddr(HomeTile, longint'(access.addr)));
    if (rec != null) rec.at[6] = g_cycle;
    foreach (stage_open[i]) begin
      if (stage_open[i].after[9] != 0 && stage_open[i].after[10] == 0
          && stage_open[i].slot_id == id && stage_open[i].slot_cycle == access.cycle) begin
        stage_open[i].after[10] = g_cycle;
      end
    end
  endfunction

  function automatic void home_qm_owed(bit owed);
    if (owed) begin
      qm_owed++;
      return;
    end
    if (qm_owed >= HeldMin) begin
      qm_held_count++;
      qm_held_cycles += qm_owed;
      if (qm_owed > qm_held_longest) qm_held_longest = qm_owed;
    end
    qm_owed = 0;
  endfunction

  function automatic void trace_pool(aln_gaddr_t base, int buffers);
    pool_low.push_back(aln_maddr_t'(base));
    pool_high.push_back(aln_maddr_t'(base) + aln_maddr_t'(8 * buffers));
  endfunction

  // The initiator's side of a traced enqueue: its GRANT, the stream's source read and its DATA
  function automatic void after_grant_in(int tile, aln_grant_t grant);
    stage_rec rec;
    rec = open_of(producer_key(tile, int'(grant.dst.core)));
    if (rec == null || !rec.granted || rec.after[0] != 0) return;
    rec.after[0] = g_cycle;
  endfunction

  function automatic void after_read_request(int tile, int id, aln_maddr_t addr);
    foreach (stage_open[i]) begin
      if (stage_open[i].key / 16 == tile && stage_open[i].after[0] != 0
          && stage_open[i].after[1] == 0 && aln_maddr_t'(stage_open[i].src) == addr) begin
        stage_open[i].after[1] = g_cycle;
        stage_open[i].read_id = id;
      end
    end
  endfunction

  function automatic void after_read_last(int tile, int id);
    foreach (stage_open[i]) begin
      if (stage_open[i].key / 16 == tile && stage_open[i].after[1] != 0
          && stage_open[i].after[2] == 0 && stage_open[i].read_id == id) begin
        stage_open[i].after[2] = g_cycle;
      end
    end
  endfunction

  function automatic void after_data_out(aln_gaddr_t dst_addr);
    stage_rec rec;
    rec = buffer_of(dst_addr);
    if (rec != null && rec.after[3] == 0) rec.after[3] = g_cycle;
  endfunction

  function automatic void stage_clear();
    foreach (stage_sum[s]) begin
      stage_sum[s] = 0;
      stage_max[s] = 0;
    end
    stage_count = 0;
    stage_missed = 0;
    inner_samples.delete();
    inner_woken = 0;
    after_samples.delete();
    qm_held_count = 0;
    qm_held_cycles = 0;
    qm_held_longest = 0;
    slot_waiting.delete();
    slot_issuing.delete();
    foreach (after_missed[m]) after_missed[m] = 0;
  endfunction

  // A producer's completed ENQ against the oldest RESULT the home sent it; a stage boundary that
  // was not seen, or was seen before the one ahead of it, counts as no time
  function automatic void stage_finish(aln_cmd_rec cmd);
    stage_rec rec;
    int key;
    key = producer_key(cmd.tile, cmd.core);
    if (!stage_closed.exists(key) || stage_closed[key].size() == 0) begin
      stage_missed++;
      return;
    end
    rec = stage_closed[key].pop_front();
    rec.at[0] = cmd.launch_time;
    rec.at[Stages] = cmd.complete_time;
    for (int b = 1; b <= Stages; b++) if (rec.at[b] < rec.at[b-1]) rec.at[b] = rec.at[b-1];
    for (int s = 0; s < Stages; s++) begin
      longint unsigned span;
      span = rec.at[s+1] - rec.at[s];
      stage_sum[s] += span;
      if (span > stage_max[s]) stage_max[s] = span;
    end
    stage_count++;
    inner_finish(rec);
    after_finish(rec);
  endfunction

  // From the first GRANT out to the RESULT out, split at the marks after the GRANT
  function automatic void after_finish(stage_rec rec);
    after_sample_t sample;
    longint unsigned mark[AfterLines + 1];
    mark[0] = rec.at[4];
    for (int m = 0; m < 4; m++) mark[m+1] = rec.after[m];
    mark[5] = rec.at[5];
    mark[6] = rec.after[4];
    mark[7] = rec.at[6];
    for (int m = 5; m < AfterMarks; m++) mark[m+3] = rec.after[m];
    mark[AfterLines] = rec.at[7];
    foreach (rec.after[m]) if (rec.after[m] == 0) after_missed[m]++;
    for (int m = 1; m <= AfterLines; m++) if (mark[m] < mark[m-1]) mark[m] = mark[m-1];
    sample.latency = rec.at[Stages] - rec.at[0];
    for (int s = 0; s < AfterLines; s++) sample.span[s] = mark[s+1] - mark[s];
    after_samples.push_back(sample);
  endfunction

  // From the CMD at the home to the GRANT leaving it, split at the probes. A mark that was not
  // seen takes the one before it, so the spans add up to the port-level time.
  function automatic void inner_finish(stage_rec rec);
    inner_sample_t sample;
    longint unsigned mark[InnerMarks + 2];
    longint unsigned head;
    mark[0] = rec.at[1];
    for (int m = 0; m < InnerMarks; m++) mark[m+1] = rec.inner[m];
    mark[InnerMarks+1] = rec.at[4];
    for (int m = 1; m < InnerMarks + 2; m++) if (mark[m] < mark[m-1]) mark[m] = mark[m-1];
    if (mark[InnerMarks+1] < mark[InnerMarks]) mark[InnerMarks+1] = mark[InnerMarks];
    foreach (sample.span[s]) sample.span[s] = 0;
    sample.latency = rec.at[Stages] - rec.at[0];
    sample.span[0] = mark[1] - mark[0];
    sample.span[1] = mark[2] - mark[1];
    // A parked enqueue is listed after its wake, so the wait for the wake is split off
    if (rec.woken && rec.wake_at > mark[2] && rec.wake_at <= mark[3]) begin
      sample.span[2] = rec.wake_at - mark[2];
      sample.span[3] = mark[3] - rec.wake_at;
    end else begin
      sample.span[3] = mark[3] - mark[2];
    end
    sample.span[4] = mark[4] - mark[3];
    head = mark[5] - mark[4];
    for (int r = 0; r < HeadReasons; r++) begin
      sample.span[5+r] = (rec.head_wait[r] < head) ? rec.head_wait[r] : head;
      head -= sample.span[5+r];
    end
    sample.span[9] = head;
    sample.span[10] = mark[6] - mark[5];
    sample.span[11] = mark[7] - mark[6];
    for (int r = 0; r < AdmReasons; r++) sample.span[InnerStages+r] = rec.adm_wait[r];
    if (rec.woken) inner_woken++;
    inner_samples.push_back(sample);
  endfunction

  function automatic string padded(string text);
    string line;
    line = text;
    while (line.len() < 26) line = {line, " "};
    return line;
  endfunction

  function automatic void stage_report(string label);
    longint unsigned total;
    total = 0;
    foreach (stage_sum[s]) total += stage_sum[s];
    $display("%s: stage breakdown of %0d ENQs (%0d not traced), mean and largest cycles", label,
             stage_count, stage_missed);
    if (stage_count == 0 || total == 0) return;
    foreach (stage_sum[s]) begin
      $display("%s:   %s %8.1f %6.1f%% %6d", label, padded(stage_name(s)),
               real'(stage_sum[s]) / real'(stage_count), 100.0 * real'(stage_sum[s]) / real'(total),
               stage_max[s]);
    end
    $display("%s:   %s %8.1f", label, padded("total"), real'(total) / real'(stage_count));
    inner_report(label);
    after_report(label);
  endfunction

  // First GRANT out to RESULT out: mean, largest and the mean over the tail
  function automatic void after_report(string label);
    longint unsigned sum[AfterLines];
    longint unsigned most[AfterLines];
    longint unsigned tail_sum[AfterLines];
    longint unsigned latency[$];
    longint unsigned cut;
    int tail;
    if (after_samples.size() == 0) return;
    foreach (after_samples[i]) latency.push_back(after_samples[i].latency);
    latency.sort();
    cut = latency[(latency.size() * 99 + 99) / 100 - 1];
    foreach (sum[s]) begin
      sum[s] = 0;
      most[s] = 0;
      tail_sum[s] = 0;
    end
    tail = 0;
    foreach (after_samples[i]) begin
      if (after_samples[i].latency >= cut) tail++;
      foreach (sum[s]) begin
        sum[s] += after_samples[i].span[s];
        if (after_samples[i].span[s] > most[s]) most[s] = after_samples[i].span[s];
        if (after_samples[i].latency >= cut) tail_sum[s] += after_samples[i].span[s];
      end
    end
    $display("%s: first GRANT to RESULT out, mean, largest and mean of the %0d at p99 (%0d)", label,
             tail, cut);
    foreach (after_missed[m]) begin
      if (after_missed[m] != 0) begin
        $display("%s:   mark %0d not seen in %0d", label, m, after_missed[m]);
      end
    end
    $display("%s:   queue manager requests held %0d times for %0d cycles or more, %0d in all",
             label, qm_held_count, HeldMin, qm_held_cycles);
    $display("%s:   longest hold %0d cycles", label, qm_held_longest);
    foreach (sum[s]) begin
      $display("%s:   %s %8.1f %6d %8.1f", label, padded(after_name(s)),
               real'(sum[s]) / real'(after_samples.size()), most[s],
               real'(tail_sum[s]) / real'(tail));
    end
  endfunction

  // CMD at the home to GRANT out, inside the engine: mean, largest, and the mean over the tail
  // (the samples at or above the 99th percentile of the latency)
  function automatic void inner_report(string label);
    longint unsigned sum[InnerLines];
    longint unsigned most[InnerLines];
    longint unsigned tail_sum[InnerLines];
    longint unsigned latency[$];
    longint unsigned cut;
    int tail;
    if (inner_samples.size() == 0) return;
    foreach (inner_samples[i]) latency.push_back(inner_samples[i].latency);
    latency.sort();
    cut = latency[(latency.size() * 99 + 99) / 100 - 1];
    foreach (sum[s]) begin
      sum[s] = 0;
      most[s] = 0;
      tail_sum[s] = 0;
    end
    tail = 0;
    foreach (inner_samples[i]) begin
      if (inner_samples[i].latency >= cut) tail++;
      foreach (sum[s]) begin
        sum[s] += inner_samples[i].span[s];
        if (inner_samples[i].span[s] > most[s]) most[s] = inner_samples[i].span[s];
        if (inner_samples[i].latency >= cut) tail_sum[s] += inner_samples[i].span[s];
      end
    end
    $display("%s: inside the home, CMD to GRANT out, mean, largest and mean of the %0d at p99 (%0d)",
             label, tail, cut);
    $display("%s:   %0d of %0d enqueues parked", label, inner_woken, inner_samples.size());
    for (int line = 0; line < InnerLines; line++) begin
      int s;
      // The admission reasons follow the admission line
      s = (line == 0) ? 0 : (line <= AdmReasons) ? InnerStages + line - 1 : line - AdmReasons;
      $display("%s:   %s %8.1f %6d %8.1f", label, padded(inner_name(s)),
               real'(sum[s]) / real'(inner_samples.size()), most[s],
               real'(tail_sum[s]) / real'(tail));
    end
  endfunction

  // Workload control
  bit stop_producers;
  bit stop_consumers;
  int consumed;
  int consumed_of[aln_gaddr_t];
  int victim_done;
  int lanes_running;
  int producers_running;
  int retried;
  int retries_of[];
  longint unsigned victim_latency[$];
  longint unsigned latency_sum;
  longint unsigned progress_seen;
  longint unsigned progress_cycle;
  bit stalled;

  function automatic void home_result(aln_result_t result);
    result_event_t event_rec;
    event_rec.cycle = g_cycle;
    event_rec.tile = int'(result.dst.tile);
    event_rec.core = int'(result.dst.core);
    event_rec.opcode = result.opcode;
    event_rec.status = result.status;
    results.push_back(event_rec);
    home_result_trace(result);
  endfunction

  function automatic void home_data(int src_tile, aln_data_hdr_t hdr);
    data_event_t event_rec;
    event_rec.cycle = g_cycle;
    event_rec.src_tile = src_tile;
    event_rec.dst_addr = hdr.dst_addr;
    event_rec.bytes = int'(hdr.bytes);
    event_rec.error = hdr.error;
    arrivals.push_back(event_rec);
    home_data_trace(hdr.dst_addr);
    if (!hdr.error) loop_bytes += longint'(hdr.bytes);
  endfunction

  function automatic void home_bulk_flit();
    bulk_flits++;
  endfunction

  // Grant loop of the payload test: every chunk from the scheduler's output FIFO to its DATA head
  // in the home's sink, keyed by the chunk's destination address, and the scheduler's state per
  // cycle. Only the steady part between 10% and 90% of the expected bytes is counted.
  localparam int unsigned LoopMarks = 7;
  localparam int unsigned LoopStates = 6;

  function automatic string loop_name(int mark);
    case (mark)
      0: return "output FIFO";
      1: return "mesh transmit";
      2: return "GRANT across the mesh";
      3: return "source turnaround";
      4: return "DATA across the mesh";
      default: return "home port to the sink";
    endcase
  endfunction

  function automatic string loop_state_name(int state);
    case (state)
      0: return "picked";
      1: return "no receive listed";
      2: return "output FIFO full";
      3: return "share does not fit";
      4: return "no deficit credit";
      default: return "other";
    endcase
  endfunction

  longint unsigned loop_at[aln_gaddr_t][LoopMarks];
  longint unsigned loop_sum[LoopMarks];
  longint unsigned loop_max[LoopMarks];
  int loop_chunks;
  longint unsigned loop_state[LoopStates];
  longint unsigned loop_out_sum;
  longint unsigned loop_link[3];
  localparam int unsigned LoopFlags = 6;
  longint unsigned loop_flag[LoopFlags];
  longint unsigned loop_rx_sum;

  function automatic string loop_flag_name(int flag);
    case (flag)
      0: return "bulk waits for link credit";
      1: return "sink beat queue full";
      2: return "sink decisions full";
      3: return "sink write request held";
      4: return "sink write data held";
      default: return "sink piece waits for beats";
    endcase
  endfunction

  function automatic void loop_flags(logic [LoopFlags-1:0] flags, int rx_count);
    if (!loop_steady()) return;
    foreach (loop_flag[f]) if (flags[f]) loop_flag[f]++;
    loop_rx_sum += longint'(rx_count);
  endfunction

  function automatic bit loop_steady();
    return loop_expected != 0 && loop_bytes >= loop_expected / 10
        && loop_bytes < loop_expected - loop_expected / 10;
  endfunction

  function automatic void loop_mark(int mark, aln_gaddr_t key);
    if (loop_expected == 0) return;
    if (mark == 0) begin
      longint unsigned fresh[LoopMarks];
      foreach (fresh[i]) fresh[i] = 0;
      loop_at[key] = fresh;
    end
    if (!loop_at.exists(key)) return;
    loop_at[key][mark] = g_cycle;
    if (mark == LoopMarks - 1) begin
      if (loop_steady()) begin
        for (int m = 0; m < LoopMarks - 1; m++) begin
          longint unsigned span;
          span = (loop_at[key][m + 1] >= loop_at[key][m]) ? loop_at[key][m + 1] - loop_at[key][m]
                                                          : 0;
          loop_sum[m] += span;
          if (span > loop_max[m]) loop_max[m] = span;
        end
        loop_chunks++;
      end
      loop_at.delete(key);
    end
  endfunction

  function automatic void loop_cycle(int state, longint unsigned bytes_out, int link);
    if (!loop_steady()) return;
    loop_state[state]++;
    loop_out_sum += bytes_out;
    loop_link[link]++;
  endfunction

  function automatic void loop_report(string label);
    longint unsigned cycles;
    longint unsigned round;
    cycles = 0;
    foreach (loop_state[s]) cycles += loop_state[s];
    if (loop_chunks == 0 || cycles == 0) begin
      tb_error($sformatf("%s: no chunk crossed the grant loop in the steady part", label));
      return;
    end
    round = 0;
    foreach (loop_sum[m]) round += loop_sum[m];
    $display("%s grant loop over %0d chunks, mean (largest) cycles:", label, loop_chunks);
    for (int m = 0; m < LoopMarks - 1; m++) begin
      $display("  %s %0.1f (%0d)", padded(loop_name(m)), real'(loop_sum[m]) / loop_chunks,
               loop_max[m]);
    end
    $display("  %s %0.1f", padded("round trip"), real'(round) / loop_chunks);
    $display("%s grant scheduler over %0d cycles, mean %0.0f bytes out:", label, cycles,
             real'(loop_out_sum) / cycles);
    foreach (loop_state[s]) begin
      $display("  %s %0.3f", padded(loop_state_name(s)), real'(loop_state[s]) / cycles);
    end
    $display("%s home link: %0.3f bulk, %0.3f other classes, %0.3f idle", label,
             real'(loop_link[0]) / cycles, real'(loop_link[1]) / cycles,
             real'(loop_link[2]) / cycles);
    $display("%s home receive side, mean %0.1f flits in the bulk buffer:", label,
             real'(loop_rx_sum) / cycles);
    foreach (loop_flag[f]) begin
      $display("  %s %0.3f", padded(loop_flag_name(f)), real'(loop_flag[f]) / cycles);
    end
  endfunction

  // One line per target, and an error when it is missed
  function automatic void report(string target, real value, string unit, bit at_most,
                                 real limit, string detail = "");
    bit pass;
    pass = at_most ? (value <= limit) : (value >= limit);
    $display("target %s: %0.4f %s (target %s %0.4g) %s%s", target, value, unit,
             at_most ? "<=" : ">=", limit, pass ? "PASS" : "FAIL",
             detail == "" ? "" : {", ", detail});
    if (!pass) tb_error($sformatf("target %s missed: %0.4f %s", target, value, unit));
  endfunction

  // Hang check of the waits: RESULTs and DATA at the home and consumed elements count as progress,
  // and once nothing moved for StallLimit cycles every wait gives up. A wait on one command passes
  // the command, whose text is only made for the error.
  function automatic bit no_progress(string label, aln_cmd_rec rec = null);
    longint unsigned mark;
    mark = longint'(results.size()) + longint'(arrivals.size()) + longint'(consumed);
    if (mark != progress_seen || progress_cycle == 0) begin
      progress_seen = mark;
      progress_cycle = g_cycle;
    end
    if (!stalled && g_cycle - progress_cycle >= StallLimit) begin
      if (rec != null) label = rec.describe();
      tb_error($sformatf("%s: nothing completed for %0d cycles", label, StallLimit));
      stalled = 1'b1;
    end
    return stalled;
  endfunction

  // Setup

  function automatic aln_gaddr_t make_ptr_ring(int tile, int slots_log2);
    aln_ring_desc_t desc;
    aln_gaddr_t handle;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagInline] = 1'b1;
    desc.elem_bytes = LengthWidth'(8);
    desc.slots_log2 = 5'(slots_log2);
    desc.ring_base = alloc(tile, 8 << slots_log2);
    desc.pool_high = 16'hffff;
    desc.queue_high = 16'hffff;
    for (int w = 0; w < WordsPerLine; w++) begin
      mem_write64(handle + aln_gaddr_t'(8 * w), desc[64*w+:64]);
    end
    return handle;
  endfunction

  // Payload ring whose embedded pool starts full; buffer contents are left as they are
  function automatic aln_gaddr_t make_payload_ring(int tile, int slots_log2, int elem_bytes,
                                                   int buffers, output aln_gaddr_t first_buffer,
                                                   output aln_gaddr_t last_byte);
    aln_ring_desc_t desc;
    aln_gaddr_t handle;
    aln_gaddr_t buffer;
    handle = alloc(tile, LineBytes);
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagPayload] = 1'b1;
    desc.elem_bytes = LengthWidth'(elem_bytes);
    desc.slots_log2 = 5'(slots_log2);
    desc.ring_base = alloc(tile, 8 << slots_log2);
    slot_rings.push_back(handle);
    slot_low.push_back(aln_maddr_t'(desc.ring_base));
    slot_high.push_back(aln_maddr_t'(desc.ring_base) + aln_maddr_t'(8 << slots_log2));
    desc.wait_bound = 8'd255;
    desc.pool_high = 16'hffff;
    desc.queue_high = 16'hffff;
    desc.pool_base = alloc(tile, 8 * buffers);
    trace_pool(desc.pool_base, buffers);
    desc.pool_capacity = 32'(buffers);
    desc.pool_top = 32'(buffers);
    first_buffer = '0;
    for (int i = 0; i < buffers; i++) begin
      buffer = alloc(tile, elem_bytes);
      if (i == 0) first_buffer = buffer;
      mem_write64(desc.pool_base + aln_gaddr_t'(8 * i), 64'(buffer));
    end
    last_byte = buffer + aln_gaddr_t'(elem_bytes - 1);
    for (int w = 0; w < WordsPerLine; w++) begin
      mem_write64(handle + aln_gaddr_t'(8 * w), desc[64*w+:64]);
    end
    return handle;
  endfunction

  // Same window table on every tile, core domains, weights, quotas and grant budget
  task automatic configure_tile_domains(int tile, logic [63:0] core_domain, logic [63:0] weights,
                                        logic [63:0] quota_low);
    aln_core_driver drv;
    drv = drivers[tile];
    for (int d = 0; d < Domains; d++) begin
      logic [11:0] offset;
      offset = 12'(d * WindowsPerDomain * WindowStride);
      drv.priv_write(WindowPage, offset, 64'h0);
      drv.priv_write(WindowPage, offset + 12'h008, FullLimit);
      drv.priv_write(WindowPage, offset + 12'h010, AllRights);
    end
    drv.priv_write(PrivPage, PRIV_CORE_DOMAIN, core_domain);
    drv.priv_write(PrivPage, PRIV_DOM_WEIGHT, weights);
    drv.priv_write(PrivPage, PRIV_DOM_QUOTA, quota_low);
    drv.priv_write(PrivPage, PRIV_GRANT_BUDGET, GrantBudget);
  endtask

  task automatic configure_all(logic [63:0] remote_domains, logic [63:0] home_domains,
                               logic [63:0] weights, logic [63:0] quota_low);
    for (int t = 0; t < g_num_tiles; t++) begin
      automatic int tile = t;
      fork
        configure_tile_domains(tile, tile == HomeTile ? home_domains : remote_domains, weights,
                               quota_low);
      join_none
    end
    wait fork;
  endtask

  task automatic read_counter(int domain, int word, output longint unsigned value);
    logic [63:0] data;
    drivers[HomeTile].priv_read(PrivPage, PRIV_COUNTERS + 12'(domain * CounterStride + 8 * word),
                                data);
    value = longint'(data);
  endtask

  // Grants, parked waits, admission wait cycles and peak occupancy of the first domains
  task automatic show_counters(string label, int domains);
    longint unsigned value[5];
    for (int d = 0; d < domains; d++) begin
      for (int w = 0; w < 5; w++) if (w != 3) read_counter(d, w, value[w]);
      $display("%s: domain %0d at the home: %0d grants, %0d parked, %0d wait cycles, peak %0d",
               label, d, value[0], value[1], value[2], (value[4] >> 8) & 8'hff);
    end
  endtask

  // Commands

  function automatic aln_cmd_rec new_cmd(int tile, int core, aln_opcode_e opcode,
                                         aln_gaddr_t handle, logic [63:0] operand0 = '0,
                                         int length = 0, int wait_budget = 0);
    aln_cmd_rec rec;
    rec = new();
    rec.tile = tile;
    rec.core = core;
    rec.opcode = opcode;
    rec.handle = handle;
    rec.operand0 = operand0;
    rec.operand1 = '0;
    rec.operand2 = '0;
    rec.length = length;
    rec.wait_budget = wait_budget;
    return rec;
  endfunction

  task automatic issue_sync(aln_cmd_rec rec);
    logic [1:0] resp;
    rec.async = 1'b0;
    drivers[rec.tile].launch(rec, resp);
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
      return;
    end
    drivers[rec.tile].sync_wait(rec);
  endtask

  // Launch on a free async tag, waiting for one
  task automatic launch_any_tag(aln_cmd_rec rec);
    logic [1:0] resp;
    int tag;
    rec.async = 1'b1;
    tag = drivers[rec.tile].free_tag(rec.core);
    while (tag < 0 && !no_progress("free tag")) begin
      cycles(1);
      tag = drivers[rec.tile].free_tag(rec.core);
    end
    if (tag < 0) return;
    rec.tag = tag;
    drivers[rec.tile].launch(rec, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
  endtask

  // Launch on a fixed tag and wait for the completion
  task automatic issue_on_tag(aln_cmd_rec rec, int tag);
    logic [1:0] resp;
    longint unsigned waited;
    rec.async = 1'b1;
    rec.tag = tag;
    drivers[rec.tile].launch(rec, resp);
    if (resp != RESP_OKAY) begin
      tb_error($sformatf("%s: launch answered %0d", rec.describe(), resp));
      return;
    end
    waited = 0;
    while (!rec.done && waited < StepLimit && !no_progress("", rec)) begin
      cycles(4);
      waited += 4;
    end
    if (!rec.done) tb_error($sformatf("%s: no completion after %0d cycles", rec.describe(), waited));
  endtask

  task automatic wait_records(ref aln_cmd_rec recs[$], input string label);
    longint unsigned waited;
    int open;
    waited = 0;
    do begin
      open = 0;
      foreach (recs[i]) if (recs[i].launched && !recs[i].done) open++;
      if (open > 0) begin
        cycles(64);
        waited += 64;
      end
    end while (open > 0 && waited < StepLimit && !no_progress(label));
    if (open > 0) tb_error($sformatf("%s: %0d commands still open", label, open));
    foreach (recs[i]) begin
      if (recs[i].done && recs[i].status != ST_OK) begin
        tb_error($sformatf("%s: %s completed %s", label, recs[i].describe(),
                           recs[i].status.name()));
      end
    end
  endtask

  task automatic wait_count(ref int counter, input int target, input string label);
    longint unsigned waited;
    waited = 0;
    while (counter != target && waited < StepLimit && !no_progress(label)) begin
      cycles(64);
      waited += 64;
    end
    if (counter != target) begin
      tb_error($sformatf("%s: %0d of %0d after %0d cycles", label, counter, target, waited));
    end
  endtask

  // Local consumer lanes: DEQ_PTR, then POOL_PUSH of the element's buffer
  task automatic consumer_lane(int core, int tag, aln_gaddr_t ring);
    aln_cmd_rec take;
    aln_cmd_rec give;
    lanes_running++;
    while (!stop_consumers) begin
      take = new_cmd(HomeTile, core, OP_DEQ_PTR, ring, '0, 0, ConsumerWait);
      issue_on_tag(take, tag);
      if (!take.done) break;
      if (take.status == ST_OK) begin
        give = new_cmd(HomeTile, core, OP_POOL_PUSH, ring, take.result0 & 64'(FullLimit));
        issue_on_tag(give, tag);
        if (!give.done) break;
        if (give.status != ST_OK) begin
          tb_error($sformatf("consumer: %s completed %s", give.describe(), give.status.name()));
        end
        consumed++;
        consumed_of[ring] = consumed_of.exists(ring) ? consumed_of[ring] + 1 : 1;
      end else if (!(take.status inside {ST_EMPTY, ST_TIMEOUT})) begin
        tb_error($sformatf("consumer: %s completed %s", take.describe(), take.status.name()));
      end
    end
    lanes_running--;
  endtask

  task automatic start_consumers(aln_gaddr_t ring, int first_core, int cores, int lanes);
    for (int c = first_core; c < first_core + cores; c++) begin
      for (int l = 0; l < lanes; l++) begin
        automatic int core = c;
        automatic int tag = l;
        fork
          consumer_lane(core, tag, ring);
        join_none
      end
    end
  endtask

  task automatic stop_all_consumers();
    stop_consumers = 1'b1;
    wait_count(lanes_running, 0, "consumer lanes");
    stop_consumers = 1'b0;
  endtask

  function automatic int producer_index(int tile, int core);
    return (tile - 1) * ProducersPerTile + core;
  endfunction

  // (1) Hot queue: ENQ_PTR from every core 0-3 of every remote tile on one resident ring
  task automatic test_hot_queue(int per_core);
    aln_gaddr_t ring;
    aln_cmd_rec warm;
    aln_cmd_rec recs[$];
    int producers;
    int expected;
    int seen;
    int first;
    int last;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    real per_enqueue;

    producers = (g_num_tiles - 1) * ProducersPerTile;
    expected = producers * per_core;
    ring = make_ptr_ring(HomeTile, $clog2(expected) + 1);
    configure_all(64'h0, 64'h0, 64'h0, 64'h0);

    // The descriptor is made resident by an empty dequeue
    warm = new_cmd(HomeTile, 0, OP_DEQ_PTR, ring);
    issue_sync(warm);
    results.delete();

    for (int t = 1; t < g_num_tiles; t++) begin
      for (int c = 0; c < ProducersPerTile; c++) begin
        automatic int tile = t;
        automatic int core = c;
        fork
          for (int i = 0; i < per_core; i++) begin
            aln_cmd_rec rec;
            rec = new_cmd(tile, core, OP_ENQ_PTR, ring, 64'(tile * 65536 + core * 4096 + i));
            recs.push_back(rec);
            launch_any_tag(rec);
          end
        join_none
      end
    end
    wait fork;
    wait_records(recs, "hot queue");

    // Steady window: the middle 80% of the completions leaving the home
    seen = 0;
    first = expected / 10;
    last = expected - expected / 10;
    first_cycle = 0;
    last_cycle = 0;
    foreach (results[i]) begin
      if (results[i].opcode != OP_ENQ_PTR) continue;
      if (seen == first) first_cycle = results[i].cycle;
      if (seen == last) last_cycle = results[i].cycle;
      seen++;
    end
    if (seen != expected) begin
      tb_error($sformatf("hot queue: %0d ENQ_PTR results left the home, expected %0d", seen,
                         expected));
      return;
    end
    per_enqueue = real'(last_cycle - first_cycle) / real'(last - first);
    report("hot_queue", per_enqueue, "cycles per enqueue", 1'b1, 8.0,
           $sformatf("%0d producers, %0d enqueues, window of %0d at the home", producers,
                     expected, last - first));
  endtask

  // Minimum of Jain's index over every window of WindowGrants consecutive grants
  function automatic real min_jain(ref int grant_owner[$], input int owners, input int span,
                                   output int windows);
    int count[];
    longint sum_sq;
    real jain;
    real lowest;
    count = new[owners];
    foreach (count[i]) count[i] = 0;
    sum_sq = 0;
    lowest = 1.0;
    windows = 0;
    for (int i = 0; i < span; i++) begin
      int add;
      add = grant_owner[i];
      sum_sq += 2 * count[add] + 1;
      count[add]++;
      if (i >= WindowGrants) begin
        int drop;
        drop = grant_owner[i - WindowGrants];
        sum_sq -= 2 * count[drop] - 1;
        count[drop]--;
      end
      if (i >= WindowGrants - 1) begin
        jain = real'(WindowGrants) * real'(WindowGrants) / (real'(owners) * real'(sum_sq));
        if (jain < lowest) lowest = jain;
        windows++;
      end
    end
    return lowest;
  endfunction

  // (2) Fair sharing: the scalability workload at one element size
  task automatic test_fair(int per_core, int size);
    aln_gaddr_t ring;
    aln_gaddr_t first_buffer;
    aln_gaddr_t last_byte;
    aln_gaddr_t source[int];
    int producers;
    int grant_owner[$];
    int granted[];
    int span;
    int windows;
    int finished;
    int enqueued_total;
    real lowest;

    producers = (g_num_tiles - 1) * ProducersPerTile;
    configure_all(64'h0, 64'h0, 64'h0, 64'h0);
    ring = make_payload_ring(HomeTile, 10, size, 256, first_buffer, last_byte);
    finished = 0;
    enqueued_total = 0;
    stop_producers = 1'b0;
    retried = 0;
    retries_of = new[producers];
    foreach (retries_of[p]) retries_of[p] = 0;
    for (int p = 0; p < producers; p++) source[p] = alloc(1 + p / ProducersPerTile, size);
    results.delete();
    consumed = 0;
    producers_running = 0;
    start_consumers(ring, 0, ConsumerCores, ConsumerLanes);

    for (int t = 1; t < g_num_tiles; t++) begin
      for (int c = 0; c < ProducersPerTile; c++) begin
        automatic int tile = t;
        automatic int core = c;
        automatic aln_gaddr_t buffer = source[producer_index(t, c)];
        producers_running++;
        fork
          begin
            int enqueued;
            enqueued = 0;
            while (enqueued < per_core && !stop_producers) begin
              aln_cmd_rec rec;
              rec = new_cmd(tile, core, OP_ENQ, ring, 64'(buffer), size, LongWait);
              issue_sync(rec);
              if (!rec.done) break;
              if (rec.status == ST_OK) begin
                enqueued++;
                enqueued_total++;
                if (enqueued == per_core) finished++;
              end else if (rec.status inside {ST_EMPTY, ST_FULL}) begin
                retried++;
                retries_of[producer_index(tile, core)]++;
              end else begin
                tb_error($sformatf("fair: %s completed %s", rec.describe(), rec.status.name()));
                break;
              end
            end
            producers_running--;
          end
        join_none
      end
    end
    // The figure ends where the first producer is done, so the others stop after their command.
    // The full workload runs for millions of cycles, so this wait has no step limit and a run
    // that goes on without finishing is left to the watchdog.
    while (finished == 0 && !no_progress("fair producers")) cycles(16);
    if (finished == 0) tb_error("fair: no producer done");
    else $display("fair: first producer done at cycle %0d, %0d OK ENQs in all", g_cycle,
                  enqueued_total);
    stop_producers = 1'b1;
    wait_count(producers_running, 0, "fair producers");
    stop_producers = 1'b0;
    wait_count(consumed, enqueued_total, "fair consumers");
    stop_all_consumers();
    show_counters("fair", 1);

    // Grants in the order of their RESULTs, while every producer still had work
    granted = new[producers];
    foreach (granted[i]) granted[i] = 0;
    span = 0;
    foreach (results[i]) begin
      int owner;
      if (results[i].opcode != OP_ENQ || results[i].tile == HomeTile) continue;
      if (results[i].status != ST_OK) continue;
      owner = producer_index(results[i].tile, results[i].core);
      if (owner < 0 || owner >= producers || results[i].core >= ProducersPerTile) begin
        tb_error($sformatf("fair: ENQ result for tile %0d core %0d", results[i].tile,
                           results[i].core));
        continue;
      end
      grant_owner.push_back(owner);
      granted[owner]++;
      if (granted[owner] == per_core && span == 0) span = grant_owner.size();
    end
    begin
      int fewest;
      int most;
      int most_retries;
      fewest = per_core;
      most = 0;
      most_retries = 0;
      foreach (granted[p]) begin
        if (granted[p] < fewest) fewest = granted[p];
        if (granted[p] > most) most = granted[p];
        if (retries_of[p] > most_retries) most_retries = retries_of[p];
      end
      $display("fair: %0d to %0d OK ENQs a producer, %0d retries in all, at most %0d by one",
               fewest, most, retried, most_retries);
      if (span > 0 && span < WindowGrants && grant_owner.size() >= WindowGrants) begin
        $display("fair: minimum Jain index %0.4f over the windows of the whole run, for reference",
                 min_jain(grant_owner, producers, grant_owner.size(), windows));
      end
    end
    if (grant_owner.size() != enqueued_total) begin
      tb_error($sformatf("fair: %0d OK ENQ results left the home, the producers saw %0d",
                         grant_owner.size(), enqueued_total));
      return;
    end
    if (span < WindowGrants) begin
      tb_error($sformatf("fair: only %0d grants before the first producer finished, a window is %0d",
                         span, WindowGrants));
      return;
    end
    lowest = min_jain(grant_owner, producers, span, windows);
    report($sformatf("fair_%0d_tiles_%0d_bytes", g_num_tiles - 1, size), lowest,
           "minimum Jain index", 1'b0, 0.99,
           $sformatf("%0d producers, %0d windows of %0d grants, %0d ENQs each, %0d retried",
                     producers, windows, WindowGrants, per_core, retried));
  endtask

  // (3a) Weighted shares: core c of every remote tile in domain c mod 4, weights 1:2:4:8
  task automatic test_weights(int window);
    aln_gaddr_t ring;
    aln_cmd_rec recs[$];
    longint unsigned grants_start[4];
    longint unsigned grants_end[4];
    longint unsigned wait_start[4];
    longint unsigned wait_end[4];
    longint unsigned start_cycle;
    longint unsigned cycles_used;
    longint unsigned total;
    logic [63:0] core_domain;
    int weight[4] = '{1, 2, 4, 8};
    int warmup;

    core_domain = '0;
    for (int c = 0; c < LocalCores; c++) core_domain[4*c+:4] = 4'(c % 4);
    configure_all(core_domain, 64'h0, 64'h8421, 64'h0);
    ring = make_ptr_ring(HomeTile, 16);
    warmup = 500;
    results.delete();
    stop_producers = 1'b0;
    producers_running = 0;

    for (int t = 1; t < g_num_tiles; t++) begin
      for (int c = 0; c < LocalCores; c++) begin
        automatic int tile = t;
        automatic int core = c;
        producers_running++;
        fork
          begin
            int i;
            i = 0;
            while (!stop_producers && !stalled) begin
              aln_cmd_rec rec;
              rec = new_cmd(tile, core, OP_ENQ_PTR, ring, 64'(tile * 65536 + core * 4096 + i));
              recs.push_back(rec);
              launch_any_tag(rec);
              i++;
            end
            producers_running--;
          end
        join_none
      end
    end

    // Counter snapshots around a window of grants after the warm-up
    while (results.size() < warmup && !no_progress("weights warm-up")) cycles(16);
    start_cycle = g_cycle;
    for (int d = 0; d < 4; d++) begin
      read_counter(d, 0, grants_start[d]);
      read_counter(d, 2, wait_start[d]);
    end
    while (results.size() < warmup + window && !no_progress("weights window")) cycles(16);
    cycles_used = g_cycle - start_cycle;
    for (int d = 0; d < 4; d++) begin
      read_counter(d, 0, grants_end[d]);
      read_counter(d, 2, wait_end[d]);
    end
    stop_producers = 1'b1;
    wait_count(producers_running, 0, "weighted producers");
    wait_records(recs, "weighted shares");

    total = 0;
    for (int d = 0; d < 4; d++) total += grants_end[d] - grants_start[d];
    if (total == 0) begin
      tb_error("weights: the grant counters did not move");
      return;
    end
    for (int d = 0; d < 4; d++) begin
      real share;
      real expected;
      real backlog;
      real deviation;
      share = real'(grants_end[d] - grants_start[d]) / real'(total);
      expected = real'(weight[d]) / 15.0;
      backlog = real'(wait_end[d] - wait_start[d]) / real'(cycles_used);
      deviation = (share - expected) / expected;
      if (deviation < 0.0) deviation = -deviation;
      report($sformatf("isolation_weight_domain_%0d", d), deviation,
             "relative deviation from its weight share", 1'b1, 0.05,
             $sformatf("%0d of %0d grants, waiting in %0.2f of the cycles",
                       grants_end[d] - grants_start[d], total, backlog));
      if (backlog < 0.9) begin
        tb_error($sformatf("weights: domain %0d waited only %0.2f of the cycles, not saturated", d,
                           backlog));
      end
    end
  endtask

  function automatic longint unsigned percentile99(longint unsigned samples[$]);
    int index;
    samples.sort();
    index = (samples.size() * 99 + 99) / 100 - 1;
    return samples[index];
  endfunction

  // Victim cores (core 0 of every remote tile) run sync 128-byte ENQs and return latencies
  task automatic victim_run(aln_gaddr_t ring, int per_core, output longint unsigned latency[$]);
    int running;
    running = 0;
    victim_latency.delete();
    for (int t = 1; t < g_num_tiles; t++) begin
      automatic int tile = t;
      automatic aln_gaddr_t buffer = alloc(t, 128);
      running++;
      fork
        begin
          for (int i = 0; i < per_core; i++) begin
            aln_cmd_rec rec;
            rec = new_cmd(tile, 0, OP_ENQ, ring, 64'(buffer), 128, LongWait);
            issue_sync(rec);
            if (rec.done && rec.status == ST_OK) begin
              victim_done++;
              victim_latency.push_back(rec.complete_time - rec.launch_time);
              stage_finish(rec);
            end else if (rec.done) begin
              tb_error($sformatf("victim: %s completed %s", rec.describe(), rec.status.name()));
            end
          end
          running--;
        end
      join_none
    end
    fork
      begin
        int backlog;
        int most;
        most = 0;
        while (running > 0) begin
          backlog = victim_done - (consumed_of.exists(ring) ? consumed_of[ring] : 0);
          if (backlog > most) most = backlog;
          cycles(16);
        end
        $display("victim ring: at most %0d elements waiting for the consumers", most);
      end
    join_none
    wait_count(running, 0, "victim cores");
    cycles(20);
    latency = victim_latency;
  endtask

  // (3b) Aggressor: cores 1-3 of every remote tile flood 2,048-byte ENQs beside the victims
  task automatic test_aggressor(int per_core);
    aln_gaddr_t victim_ring;
    aln_gaddr_t flood_ring;
    aln_gaddr_t victim_first;
    aln_gaddr_t victim_last;
    aln_gaddr_t flood_first;
    aln_gaddr_t flood_last;
    aln_cmd_rec recs[$];
    longint unsigned solo[$];
    longint unsigned loaded[$];
    longint unsigned solo_p99;
    longint unsigned loaded_p99;
    longint unsigned flood_start;
    longint unsigned flood_bytes;
    logic [63:0] remote_domains;
    int victim_launched;
    int flood_arrived;
    int flood_done;

    // Victim domain 1, aggressor domain 2 on the same tiles. Each ring has its own consumers in a
    // domain of their own, home cores 4 and 5 in domain 0 for the victims' ring and cores 1 to 3 in
    // domain 3 for the aggressor's. With both in one domain the victims' consumers fell behind under
    // the flood, the victims' pool ran dry and the loaded run timed the consumers, not the engine.
    remote_domains = 64'h2222_2221;
    configure_all(remote_domains, 64'h3300_3333, 64'h1111, 64'(OtEntries / 4) << 16);
    victim_ring = make_payload_ring(HomeTile, 9, 128, 256, victim_first, victim_last);
    flood_ring = make_payload_ring(HomeTile, 8, 2048, 64, flood_first, flood_last);
    consumed = 0;
    // The victim ring gets two chains on each of two cores and a deep pool, so that the victims
    // time their enqueues and not a dry pool. Two chains in all drained an element about every
    // 250 cycles against one every 150 from the victims, and both runs timed the consumer.
    start_consumers(victim_ring, 4, 2, 2);
    start_consumers(flood_ring, 1, 3, ConsumerLanes);

    for (int t = 1; t < g_num_tiles; t++) stage_traced[producer_key(t, 0)] = 1'b1;
    stage_clear();
    victim_run(victim_ring, per_core, solo);
    stage_report("aggressor solo");

    // Flood until the victims are done
    stop_producers = 1'b0;
    producers_running = 0;
    for (int t = 1; t < g_num_tiles; t++) begin
      for (int c = 1; c < ProducersPerTile; c++) begin
        automatic int tile = t;
        automatic int core = c;
        automatic aln_gaddr_t buffer = alloc(t, 2048);
        producers_running++;
        fork
          begin
            while (!stop_producers && !stalled) begin
              aln_cmd_rec rec;
              rec = new_cmd(tile, core, OP_ENQ, flood_ring, 64'(buffer), 2048, LongWait);
              recs.push_back(rec);
              launch_any_tag(rec);
            end
            producers_running--;
          end
        join_none
      end
    end
    flood_arrived = arrivals.size();
    while (arrivals.size() < flood_arrived + 64 && !no_progress("aggressor start")) cycles(16);
    flood_start = g_cycle;
    flood_arrived = arrivals.size();
    stage_clear();
    victim_run(victim_ring, per_core, loaded);
    stage_report("aggressor loaded");
    flood_bytes = 0;
    for (int i = flood_arrived; i < arrivals.size(); i++) begin
      if (arrivals[i].dst_addr >= flood_first && arrivals[i].dst_addr <= flood_last) begin
        flood_bytes += longint'(arrivals[i].bytes);
      end
    end
    $display("aggressor: %0.2f payload bytes per cycle into the home while the victims ran",
             real'(flood_bytes) / real'(g_cycle - flood_start));
    stop_producers = 1'b1;
    wait_count(producers_running, 0, "aggressor cores");
    wait_records(recs, "aggressor");
    victim_launched = (g_num_tiles - 1) * per_core;
    flood_done = 0;
    foreach (recs[i]) if (recs[i].done && recs[i].status == ST_OK) flood_done++;
    wait_count(consumed, solo.size() + loaded.size() + flood_done, "aggressor consumers");
    stop_all_consumers();
    show_counters("aggressor", 4);

    if (solo.size() != victim_launched || loaded.size() != victim_launched) begin
      tb_error($sformatf("aggressor: %0d solo and %0d loaded samples, expected %0d each",
                         solo.size(), loaded.size(), victim_launched));
      return;
    end
    if (victim_launched < P99Samples) begin
      tb_error($sformatf("aggressor: %0d samples per run, a 99th percentile needs %0d",
                         victim_launched, P99Samples));
      return;
    end
    solo_p99 = percentile99(solo);
    loaded_p99 = percentile99(loaded);
    report("isolation_aggressor", real'(loaded_p99) / real'(solo_p99),
           "times the solo victim p99 latency", 1'b1, 1.2,
           $sformatf("p99 %0d cycles solo, %0d with the aggressor, %0d samples each", solo_p99,
                     loaded_p99, victim_launched));
  endtask

  // (4) Payload rate: sync 2,048-byte ENQs from cores 0-3 of every remote tile
  task automatic test_payload(int per_core);
    aln_gaddr_t ring;
    aln_gaddr_t first_buffer;
    aln_gaddr_t last_byte;
    longint unsigned total;
    longint unsigned sum;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned window_bytes;
    int producers;
    real rate;

    producers = (g_num_tiles - 1) * ProducersPerTile;
    configure_all(64'h0, 64'h0, 64'h0, 64'h0);
    ring = make_payload_ring(HomeTile, 8, 2048, 128, first_buffer, last_byte);
    arrivals.delete();
    consumed = 0;
    latency_sum = 0;
    retried = 0;
    producers_running = 0;
    for (int t = 1; t < g_num_tiles; t++) begin
      for (int c = 0; c < ProducersPerTile; c++) stage_traced[producer_key(t, c)] = 1'b1;
    end
    stage_clear();
    loop_bytes = 0;
    loop_expected = longint'(producers) * longint'(per_core) * 2048;
    start_consumers(ring, 0, ConsumerCores, ConsumerLanes);
    for (int t = 1; t < g_num_tiles; t++) begin
      for (int c = 0; c < ProducersPerTile; c++) begin
        automatic int tile = t;
        automatic int core = c;
        automatic aln_gaddr_t buffer = alloc(t, 2048);
        producers_running++;
        fork
          begin
            int enqueued;
            enqueued = 0;
            while (enqueued < per_core) begin
              aln_cmd_rec rec;
              rec = new_cmd(tile, core, OP_ENQ, ring, 64'(buffer), 2048, LongWait);
              issue_sync(rec);
              if (!rec.done) break;
              latency_sum += rec.complete_time - rec.launch_time;
              if (rec.status == ST_OK) begin
                enqueued++;
                stage_finish(rec);
              end else if (rec.status inside {ST_EMPTY, ST_FULL}) begin
                retried++;
              end else begin
                tb_error($sformatf("payload: %s completed %s", rec.describe(), rec.status.name()));
                break;
              end
            end
            producers_running--;
          end
        join_none
      end
    end
    wait_count(producers_running, 0, "payload producers");
    wait_count(consumed, producers * per_core, "payload consumers");
    stop_all_consumers();
    show_counters("payload", 1);
    stage_report("payload");
    loop_report("payload");
    loop_expected = 0;

    // Payload bytes between the arrivals at 10% and at 90% of the total
    total = 0;
    foreach (arrivals[i]) if (!arrivals[i].error) total += longint'(arrivals[i].bytes);
    if (total != longint'(producers) * longint'(per_core) * 2048) begin
      tb_error($sformatf("payload: %0d bytes arrived at the home, expected %0d", total,
                         producers * per_core * 2048));
      return;
    end
    sum = 0;
    first_cycle = 0;
    last_cycle = 0;
    window_bytes = 0;
    foreach (arrivals[i]) begin
      if (arrivals[i].error) continue;
      if (sum >= total / 10 && sum < total - total / 10) begin
        if (first_cycle == 0) first_cycle = arrivals[i].cycle;
        last_cycle = arrivals[i].cycle;
        window_bytes += longint'(arrivals[i].bytes);
      end
      sum += longint'(arrivals[i].bytes);
    end
    if (last_cycle <= first_cycle) begin
      tb_error("payload: no steady window");
      return;
    end
    rate = real'(window_bytes) / real'(last_cycle - first_cycle) / real'(DataBytes);
    $display("payload: mean ENQ latency %0.1f cycles at the producers, %0d ENQs retried",
             real'(latency_sum) / real'(producers * per_core + retried), retried);
    report("payload", rate, "of the home link rate", 1'b0, 0.85,
           $sformatf("%0d producers on %0d tiles, %0d bytes per cycle, %0d bulk flits in all",
                     producers, g_num_tiles - 1, DataBytes, bulk_flits));
  endtask

  task automatic run_perf(string name);
    int per_core;
    int size;
    int grants;
    g_mem_fixed_latency = MemLatency;
    g_ready_percent = 100;
    env_start();
    bulk_flits = 0;
    if (!$value$plusargs("per_core=%d", per_core)) per_core = 32;
    $display("test %s on %0d tiles, %0d per core", name, g_num_tiles, per_core);
    unique case (name)
      "hot_queue": test_hot_queue(per_core);
      "fair": begin
        if ($value$plusargs("size=%d", size)) begin
          test_fair(per_core, size);
        end else begin
          test_fair(per_core, 4);
          test_fair(per_core, 128);
          test_fair(per_core, 2048);
        end
      end
      "weights": begin
        if (!$value$plusargs("grants=%d", grants)) grants = 3000;
        test_weights(grants);
      end
      "aggressor": test_aggressor(per_core);
      "payload": test_payload(per_core);
      default: tb_error($sformatf("unknown test %s", name));
    endcase
    $display("test %s ended at cycle %0d", name, g_cycle);
  endtask

endpackage
