// Proof harness: the graph walk's visited table and its in-memory hash, in the discovery pass
//
// One key (watched_key) is followed through a traversal of pointer words with free short keys.
// The hash has 32 slots behind a small memory model that keeps, for each slot, only whether it is
// valid and whether it holds the watched key. A read of a valid slot without the watched key
// returns some other free key, which allows more than real memory does, so the checks on the
// watched key hold for every key and any contents of the other slots.
module fv_graph_visit
  import aln_pkg::*;
  import aln_graph_pkg::*;
#(
  // Keys of eight bits fall 16 to a set of the Tiny table and fill it, so the hash is used
  parameter int unsigned KeyBits = 8,
  // Simulation keeps every slot's key, one case of what the free model allows
  parameter bit ExactMemory = 1'b0
) (
  input logic                 clk_i,
  input logic [KeyBits-1:0]   watched_key,
  input logic                 begin_traversal,
  input logic                 word_valid,
  input logic [KeyBits-1:0]   word_key,
  input logic                 word_root,
  input logic                 rec_ready,
  input logic                 req_ready,
  input logic                 wdata_ready,
  input logic [KeyBits-1:0]   other_key
);

  localparam int unsigned HashBits = 5;
  localparam int unsigned Slots = 1 << HashBits;
  localparam aln_maddr_t HashBase = 36'h1000;
  localparam int unsigned Lanes = DataWidth / 64;

  // Reset for the first cycles only
  logic [1:0] init_q = 2'd0;
  logic rst_ni;
  assign rst_ni = init_q == 2'd3;
  always_ff @(posedge clk_i) begin
    if (init_q != 2'd3) init_q <= init_q + 2'd1;
  end

  aln_window_t [WindowsPerDomain-1:0] windows;
  aln_graph_layout_t layout;

  always_comb begin
    windows = '0;
    windows[0] = '{base: '0, limit: '1, rights: '1};
    layout = '0;
    layout.hash_base = HashBase;
    layout.hash_bits = HashBitsWidth'(HashBits);
    layout.spill_ok = 1'b1;
  end

  logic ready, idle, start, word_ready, rec_valid;
  aln_graph_record_t rec;
  logic space_error, addr_error, miss_error, mem_error;
  logic mem_req_valid, mem_wdata_valid, mem_rsp_valid, mem_req_ready, mem_wdata_ready;
  aln_mem_req_t mem_req;
  aln_mem_wdata_t mem_wdata;
  aln_mem_rsp_t mem_rsp;
  logic [63:0] word;

  assign start = rst_ni && begin_traversal && ready && idle;
  assign word = 64'({word_key, 3'b000});

  aln_graph_visit dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tile_id_i        ('0),
    .windows_i        (windows),
    .start_i          (start),
    .pass_i           (start),
    .ready_o          (ready),
    .rewrite_i        (1'b0),
    .abort_i          (space_error),
    .layout_i         (layout),
    .dst_base_i       ('0),
    .idle_o           (idle),
    .space_error_o    (space_error),
    .addr_error_o     (addr_error),
    .miss_error_o     (miss_error),
    .mem_error_o      (mem_error),
    .word_valid_i     (rst_ni && word_valid && !start),
    .word_i           (word),
    .word_ptr_i       (1'b1),
    .word_root_i      (word_root),
    .word_ready_o     (word_ready),
    .out_valid_o      (),
    .out_word_o       (),
    .rec_valid_o      (rec_valid),
    .rec_o            (rec),
    .rec_ready_i      (rec_ready),
    .offset_we_i      (1'b0),
    .offset_record_i  ('0),
    .offset_wdata_i   ('0),
    .offset_ready_o   (),
    .mem_req_valid_o  (mem_req_valid),
    .mem_req_o        (mem_req),
    .mem_req_ready_i  (mem_req_ready),
    .mem_wdata_valid_o(mem_wdata_valid),
    .mem_wdata_o      (mem_wdata),
    .mem_wdata_ready_i(mem_wdata_ready),
    .mem_rsp_valid_i  (mem_rsp_valid),
    .mem_rsp_i        (mem_rsp)
  );

  // Hash memory: a valid bit and a watched-key bit per slot, one access at a time
  logic [Slots-1:0] slot_valid_q, slot_watched_q;
  logic [Slots-1:0][KeyBits-1:0] slot_key_q;
  logic write_owed_q;
  aln_mem_req_t write_req_q;
  logic [HashBits-1:0] write_slot_q;
  logic read_owed_q;
  aln_mem_req_t read_req_q;
  aln_graph_slot_t read_word;
  logic [HashBits-1:0] read_slot;
  logic wdata_fire;
  aln_graph_slot_t [Lanes-1:0] lane_data;
  logic watched_write;

  assign mem_req_ready = req_ready && !write_owed_q && !read_owed_q;
  assign mem_wdata_ready = wdata_ready && write_owed_q;
  assign wdata_fire = mem_wdata_valid && mem_wdata_ready;
  assign read_slot = read_req_q.addr[HashBits+2:3];
  assign lane_data = mem_wdata.data;

  always_comb begin
    read_word = '0;
    read_word.valid = slot_valid_q[read_slot];
    if (ExactMemory) begin
      read_word.key = KeyWidth'(slot_key_q[read_slot]);
    end else begin
      read_word.key = KeyWidth'(slot_watched_q[read_slot] ? watched_key : other_key);
    end
  end

  always_comb begin
    mem_rsp_valid = read_owed_q || (wdata_fire && mem_wdata.last);
    mem_rsp = '0;
    mem_rsp.last = 1'b1;
    if (read_owed_q) begin
      mem_rsp.tag  = read_req_q.tag;
      mem_rsp.data = {Lanes{read_word}};
    end else begin
      mem_rsp.write = 1'b1;
      mem_rsp.tag   = write_req_q.tag;
    end
  end

  // A write beat lands on its slot or, for a clear burst, on two slots
  always_comb begin
    watched_write = 1'b0;
    if (wdata_fire) begin
      for (int l = 0; l < Lanes; l++) begin
        if (mem_wdata.strb[l*8]) begin
          watched_write |= lane_data[l].valid
              && lane_data[l].key == KeyWidth'(watched_key);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_valid_q <= '1;
      slot_watched_q <= '0;
      write_owed_q <= 1'b0;
      read_owed_q <= 1'b0;
    end else begin
      if (read_owed_q) read_owed_q <= 1'b0;
      if (mem_req_valid && mem_req_ready) begin
        if (mem_req.write) begin
          write_owed_q <= 1'b1;
          write_req_q  <= mem_req;
          // A beat holds several slots, and its strobes pick the one written
          write_slot_q <= mem_req.addr[HashBits+2:3] & ~HashBits'(Lanes - 1);
        end else begin
          read_owed_q <= 1'b1;
          read_req_q  <= mem_req;
        end
      end
      if (wdata_fire) begin
        for (int l = 0; l < Lanes; l++) begin
          if (mem_wdata.strb[l*8]) begin
            slot_valid_q[write_slot_q+HashBits'(l)] <= lane_data[l].valid;
            slot_watched_q[write_slot_q+HashBits'(l)] <= lane_data[l].valid
                && lane_data[l].key == KeyWidth'(watched_key);
            if (ExactMemory) begin
              slot_key_q[write_slot_q+HashBits'(l)] <= KeyBits'(lane_data[l].key);
            end
          end
        end
        if (mem_wdata.strb == '1) write_slot_q <= write_slot_q + HashBits'(Lanes);
        if (mem_wdata.last) write_owed_q <= 1'b0;
      end
    end
  end

  // Every access stays in the hash region
  AccessInHash_A: assert property (@(posedge clk_i)
      !(rst_ni && mem_req_valid) || mem_req.addr[35:HashBits+3] == HashBase[35:HashBits+3]);

  // What the traversal has done with the watched key
  logic recorded_q, in_hash_q, on_chip_q;
  logic watched_rec;

  assign watched_rec = rst_ni && !start && rec_valid && rec_ready
      && rec.key == KeyWidth'(watched_key);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start) begin
      recorded_q <= 1'b0;
      in_hash_q  <= 1'b0;
      on_chip_q  <= 1'b0;
    end else begin
      if (watched_rec) begin
        recorded_q <= 1'b1;
        if (!rec.in_hash) on_chip_q <= 1'b1;
      end
      if (watched_write) in_hash_q <= 1'b1;
    end
  end

  // Environment: the watched key holds still
  logic [KeyBits-1:0] key_q;

  always_ff @(posedge clk_i) key_q <= watched_key;
  WatchedKeyStable_M: assume property (@(posedge clk_i) !rst_ni || watched_key == key_q);
  OtherKey_M: assume property (@(posedge clk_i) other_key != watched_key);

  // A key joins the object list once per traversal: a lookup after its insert finds it
  RecordOnce_A: assert property (@(posedge clk_i) !watched_rec || !recorded_q);

  // The hash gets at most one copy of the key, and never one of a key held on chip
  HashCopyOnce_A: assert property (@(posedge clk_i)
      !(rst_ni && !start && watched_write) || !(in_hash_q || on_chip_q));

  // An object taken into the hash is recorded from the hash
  RecordFromHash_A: assert property (@(posedge clk_i)
      !(watched_rec && in_hash_q) || rec.in_hash);

  OnChipNotInHash_A: assert property (@(posedge clk_i)
      !(watched_rec && !rec.in_hash) || !in_hash_q);

  NoErrors_A: assert property (@(posedge clk_i)
      !rst_ni || !(addr_error || miss_error || mem_error));

endmodule
