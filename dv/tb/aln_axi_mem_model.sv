// AXI4 memory of one tile over the shared backing store
`include "aln_assert.svh"
module aln_axi_mem_model
  import aln_pkg::*;
  import aln_tb_pkg::*;
#(
  parameter int unsigned Tile = 0
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [ManIdWidth-1:0]  awid_i,
  input  aln_maddr_t             awaddr_i,
  input  logic [7:0]             awlen_i,
  input  logic [2:0]             awsize_i,
  input  logic [1:0]             awburst_i,
  input  logic                   awvalid_i,
  output logic                   awready_o,
  input  logic [DataWidth-1:0]   wdata_i,
  input  logic [DataBytes-1:0]   wstrb_i,
  input  logic                   wlast_i,
  input  logic                   wvalid_i,
  output logic                   wready_o,
  output logic [ManIdWidth-1:0]  bid_o,
  output logic [1:0]             bresp_o,
  output logic                   bvalid_o,
  input  logic                   bready_i,
  input  logic [ManIdWidth-1:0]  arid_i,
  input  aln_maddr_t             araddr_i,
  input  logic [7:0]             arlen_i,
  input  logic [2:0]             arsize_i,
  input  logic [1:0]             arburst_i,
  input  logic                   arvalid_i,
  output logic                   arready_o,
  output logic [ManIdWidth-1:0]  rid_o,
  output logic [DataWidth-1:0]   rdata_o,
  output logic [1:0]             rresp_o,
  output logic                   rlast_o,
  output logic                   rvalid_o,
  input  logic                   rready_i
);

  typedef struct {
    int id;
    aln_maddr_t addr;
    int beats;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [DataWidth-1:0] data;
    logic [DataBytes-1:0] strb;
    logic last;
  } wbeat_t;

  burst_t reads[$];
  burst_t writes_open[$];
  wbeat_t write_beats[$];
  burst_t writes_done[$];
  logic [1:0] write_resp[$];
  int write_beat;
  bit write_error;
  bit read_active;
  burst_t read_burst;
  int read_beat;
  burst_t answer_burst;
  logic [1:0] answer_resp;
  longint unsigned now;
  bit reseeded;

  int reads_seen;
  int writes_seen;

  function automatic longint unsigned latency(aln_maddr_t addr = '0, bit read = 1'b0);
    if (read && g_line_latency.exists(line_of(gaddr(Tile, longint'(addr))))) begin
      return longint'(g_line_latency[line_of(gaddr(Tile, longint'(addr)))]);
    end
    if (g_mem_fixed_latency != 0) return longint'(g_mem_fixed_latency);
    return longint'($urandom_range(g_mem_max_latency, g_mem_min_latency));
  endfunction

  function automatic longint unsigned write_latency(aln_maddr_t addr);
    if (g_write_line_latency.exists(line_of(gaddr(Tile, longint'(addr))))) begin
      return longint'(g_write_line_latency[line_of(gaddr(Tile, longint'(addr)))]);
    end
    return latency();
  endfunction

  function automatic aln_gaddr_t beat_base(aln_maddr_t addr, int beat);
    aln_maddr_t aligned;
    aligned = addr & ~aln_maddr_t'(DataBytes - 1);
    return gaddr(Tile, longint'(aligned) + longint'(beat) * DataBytes);
  endfunction

  function automatic bit held(burst_t burst, bit write);
    aln_gaddr_t first;
    aln_gaddr_t last;
    first = beat_base(burst.addr, 0) >> 3;
    last = (beat_base(burst.addr, burst.beats) >> 3) - 1;
    if (write) begin
      foreach (g_bresp_hold_word[word]) if (word >= first && word <= last) return 1'b1;
    end else begin
      foreach (g_rdata_hold_word[word]) if (word >= first && word <= last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Index of the oldest due burst of an ID that has no older burst waiting, chosen at random.
  // A held burst still blocks the younger bursts of its ID.
  function automatic int pick(ref burst_t queue[$], input bit write);
    int candidates[$];
    bit older[int];
    if (queue.size() == 0) return -1;
    foreach (queue[i]) begin
      if (!older.exists(queue[i].id) && queue[i].due <= now && !held(queue[i], write)) begin
        candidates.push_back(i);
      end
      older[queue[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic void read_beat_data(burst_t burst, int beat, output logic [DataWidth-1:0] data,
                                         output logic [1:0] resp);
    aln_gaddr_t base;
    aln_gaddr_t line;
    base = beat_base(burst.addr, beat);
    resp = RESP_OKAY;
    for (int i = 0; i < DataBytes; i++) data[8*i+:8] = mem_byte(base + aln_gaddr_t'(i));
    line = line_of(base);
    for (int i = 0; i < DataBytes; i += LineBytes) begin
      if (g_read_err.exists(line_of(base + aln_gaddr_t'(i)))) resp = RESP_SLVERR;
      if (g_l2_dirty.exists(line_of(base + aln_gaddr_t'(i)))) begin
        tb_error($sformatf("tile %0d: engine read line %h that the L2 holds dirty", Tile,
                           line_of(base + aln_gaddr_t'(i)) << LineOffsetWidth));
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes_open.delete();
      write_beats.delete();
      writes_done.delete();
      write_resp.delete();
      write_beat = 0;
      write_error = 1'b0;
      read_active = 1'b0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      now = 0;
    end else begin
      burst_t burst;
      int index;
      logic [DataWidth-1:0] data;
      logic [1:0] resp;
      aln_gaddr_t base;
      if (!reseeded && g_seed != 0) begin
        process::self().srandom(g_seed * 31 + Tile);
        reseeded = 1'b1;
      end
      now = now + 1;

      // Address channels
      if (arvalid_i && arready_o) begin
        if (arburst_i != 2'b01 || arsize_i != 3'($clog2(DataBytes))) begin
          tb_error($sformatf("tile %0d: read burst type %0d size %0d", Tile, arburst_i, arsize_i));
        end
        if (araddr_i[MemAddrWidth-1:12] != 24'((araddr_i & ~aln_maddr_t'(DataBytes - 1))
            + aln_maddr_t'((int'(arlen_i) + 1) * DataBytes - 1) >> 12)) begin
          tb_error($sformatf("tile %0d: read at %h crosses 4 KB", Tile, araddr_i));
        end
        if ((int'(arlen_i) + 1) * DataBytes > MaxBurstBytes) begin
          tb_error($sformatf("tile %0d: read burst of %0d beats", Tile, arlen_i + 1));
        end
        burst.id = int'(arid_i);
        burst.addr = araddr_i;
        burst.beats = int'(arlen_i) + 1;
        burst.due = now + latency(araddr_i, 1'b1);
        reads.push_back(burst);
        reads_seen++;
        if (g_log_port) g_ar_log.push_back('{Tile, gaddr(Tile, longint'(araddr_i)), burst.beats,
                                             burst.id, g_cycle});
      end
      if (awvalid_i && awready_o) begin
        if (awburst_i != 2'b01 || awsize_i != 3'($clog2(DataBytes))) begin
          tb_error($sformatf("tile %0d: write burst type %0d size %0d", Tile, awburst_i, awsize_i));
        end
        if ((int'(awlen_i) + 1) * DataBytes > MaxBurstBytes) begin
          tb_error($sformatf("tile %0d: write burst of %0d beats", Tile, awlen_i + 1));
        end
        if (awaddr_i[MemAddrWidth-1:12] != 24'((awaddr_i & ~aln_maddr_t'(DataBytes - 1))
            + aln_maddr_t'((int'(awlen_i) + 1) * DataBytes - 1) >> 12)) begin
          tb_error($sformatf("tile %0d: write at %h crosses 4 KB", Tile, awaddr_i));
        end
        burst.id = int'(awid_i);
        burst.addr = awaddr_i;
        burst.beats = int'(awlen_i) + 1;
        burst.due = 0;
        writes_open.push_back(burst);
        writes_seen++;
        if (g_log_port) g_aw_log.push_back('{Tile, gaddr(Tile, longint'(awaddr_i)), burst.beats,
                                             burst.id, g_cycle});
      end

      // Write data may lead its address, so beats wait here until their burst is known
      if (wvalid_i && wready_o) begin
        wbeat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        write_beats.push_back(beat);
      end

      // Beats land in address order; beats on an error line are dropped
      while (writes_open.size() > 0 && write_beats.size() > 0) begin
        wbeat_t beat;
        beat = write_beats.pop_front();
        burst = writes_open[0];
        base = beat_base(burst.addr, write_beat);
        if (range_hits(g_write_err, base, DataBytes)) begin
          write_error = 1'b1;
          g_write_err_hits[line_of(base)]++;
        end
        for (int i = 0; i < DataBytes; i++) begin
          if (beat.strb[i] && !range_hits(g_write_err, base, DataBytes)) begin
            g_mem[base + aln_gaddr_t'(i)] = beat.data[8*i+:8];
          end
        end
        if (beat.last != (write_beat == burst.beats - 1)) begin
          tb_error($sformatf("tile %0d: WLAST wrong on beat %0d of the write at %h", Tile,
                             write_beat, burst.addr));
        end
        if (write_beat == burst.beats - 1) begin
          burst.due = now + write_latency(burst.addr);
          writes_done.push_back(burst);
          write_resp.push_back(write_error ? RESP_SLVERR : RESP_OKAY);
          void'(writes_open.pop_front());
          write_beat = 0;
          write_error = 1'b0;
        end else begin
          write_beat = write_beat + 1;
        end
      end

      // Write responses, any ID order
      if (bvalid_o && bready_i) begin
        bvalid_o <= 1'b0;
        if (g_log_write_answers) begin
          g_write_answers.push_back('{gaddr(Tile, longint'(answer_burst.addr)), answer_burst.beats,
                                      answer_resp, g_cycle});
        end
      end
      if ((!bvalid_o || bready_i) && !g_mem_hold[Tile] && !g_bresp_hold[Tile]
          && (g_bresp_percent >= 100 || $urandom_range(99) < g_bresp_percent)) begin
        index = pick(writes_done, 1'b1);
        if (index >= 0) begin
          bid_o <= ManIdWidth'(writes_done[index].id);
          bresp_o <= write_resp[index];
          bvalid_o <= 1'b1;
          answer_burst = writes_done[index];
          answer_resp = write_resp[index];
          writes_done.delete(index);
          write_resp.delete(index);
        end
      end

      // Read data, one burst at a time, bursts in any ID order
      if (rvalid_o && rready_i) begin
        if (read_beat == read_burst.beats - 1) begin
          read_active = 1'b0;
          rvalid_o <= 1'b0;
          if (g_log_port) g_r_log.push_back('{Tile, gaddr(Tile, longint'(read_burst.addr)),
                                              read_burst.beats, read_burst.id, g_cycle});
        end else begin
          read_beat++;
          read_beat_data(read_burst, read_beat, data, resp);
          rdata_o <= data;
          rresp_o <= resp;
          rlast_o <= (read_beat == read_burst.beats - 1);
        end
      end
      if (!read_active && !g_mem_hold[Tile] && $urandom_range(99) < g_ready_percent) begin
        index = pick(reads, 1'b0);
        if (index >= 0) begin
          read_burst = reads[index];
          reads.delete(index);
          read_active = 1'b1;
          read_beat = 0;
          read_beat_data(read_burst, 0, data, resp);
          rid_o <= ManIdWidth'(read_burst.id);
          rdata_o <= data;
          rresp_o <= resp;
          rlast_o <= (read_burst.beats == 1);
          rvalid_o <= 1'b1;
        end
      end

      awready_o <= !g_mem_hold[Tile] && ($urandom_range(99) < g_ready_percent);
      wready_o <= !g_mem_hold[Tile] && ($urandom_range(99) < g_ready_percent);
      arready_o <= !g_mem_hold[Tile] && ($urandom_range(99) < g_ready_percent);
    end
  end

  // Manager-side rules on the engine
  `ALN_ASSERT_STABLE(MemAwStable_A, awvalid_i, awready_o, {awid_i, awaddr_i, awlen_i})
  `ALN_ASSERT_STABLE(MemWStable_A, wvalid_i, wready_o, {wdata_i, wstrb_i, wlast_i})
  `ALN_ASSERT_STABLE(MemArStable_A, arvalid_i, arready_o, {arid_i, araddr_i, arlen_i})
  `ALN_ASSERT_KNOWN(MemValidKnown_A, {awvalid_i, wvalid_i, arvalid_i})
  MemResetIdle_A: assert property (@(posedge clk_i) !rst_ni |-> !awvalid_i && !wvalid_i
      && !arvalid_i)
    else $error("memory manager not idle in reset");

endmodule
