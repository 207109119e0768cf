// Proof harness: the in-memory hash of the visited table alone, in the discovery pass
//
// One key (watched_key) is followed through a traversal of lookups with free short keys, as the
// visited table sends them when a set is full. The hash has 32 slots behind a small memory model
// that keeps, for each slot, only whether it is valid and whether it holds the watched key. A read
// of a valid slot without the watched key returns some other free key, which allows more than real
// memory does, so the checks on the watched key hold for every key and any contents of the other
// slots.
module fv_graph_hash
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
  input logic                 req_valid,
  input logic [KeyBits-1:0]   req_key,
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

  aln_graph_layout_t layout;

  always_comb begin
    layout = '0;
    layout.hash_base = HashBase;
    layout.hash_bits = HashBitsWidth'(HashBits);
    layout.spill_ok = 1'b1;
  end

  logic idle, start, space_error, miss_error, mem_error, used;
  logic done_valid, done_new;
  logic [RobIdxWidth-1:0] done_rob;
  logic mem_req_valid, mem_wdata_valid, mem_rsp_valid, mem_req_ready, mem_wdata_ready;
  aln_mem_req_t mem_req;
  aln_mem_wdata_t mem_wdata;
  aln_mem_rsp_t mem_rsp;
  logic request;
  logic [4:0] pending_q;

  // The visited table never has more lookups out than its reorder buffer holds. A lookup of the
  // watched key is marked in the reorder buffer index, which the result carries back.
  assign start = rst_ni && begin_traversal && idle;
  assign request = rst_ni && !start && req_valid && pending_q != 5'(RobDepth);

  aln_graph_hash dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .start_i          (start),
    .pass_i           (start),
    .rewrite_i        (1'b0),
    .abort_i          (space_error),
    .layout_i         (layout),
    .used_o           (used),
    .idle_o           (idle),
    .mem_error_o      (mem_error),
    .space_error_o    (space_error),
    .miss_error_o     (miss_error),
    .req_valid_i      (request),
    .req_key_i        (KeyWidth'(req_key)),
    .req_rob_i        (RobIdxWidth'(req_key == watched_key)),
    .done_valid_o     (done_valid),
    .done_rob_o       (done_rob),
    .done_new_o       (done_new),
    .done_slot_o      (),
    .done_offset_o    (),
    .update_valid_i   (1'b0),
    .update_key_i     ('0),
    .update_slot_i    ('0),
    .update_offset_i  ('0),
    .update_ready_o   (),
    .mem_req_valid_o  (mem_req_valid),
    .mem_req_o        (mem_req),
    .mem_req_ready_i  (mem_req_ready),
    .mem_wdata_valid_o(mem_wdata_valid),
    .mem_wdata_o      (mem_wdata),
    .mem_wdata_ready_i(mem_wdata_ready),
    .mem_rsp_valid_i  (mem_rsp_valid),
    .mem_rsp_i        (mem_rsp)
  );

  // Lookups out, dropped when the traversal fails or ends
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start || space_error) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + 5'(request) - 5'(done_valid);
    end
  end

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
  logic inserted_q, in_hash_q;
  logic watched_done;

  assign watched_done = done_valid && done_rob[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start) begin
      inserted_q <= 1'b0;
      in_hash_q  <= 1'b0;
    end else begin
      if (watched_done && done_new) inserted_q <= 1'b1;
      if (watched_write) in_hash_q <= 1'b1;
    end
  end

  // Environment: the watched key holds still
  logic [KeyBits-1:0] key_q;

  always_ff @(posedge clk_i) key_q <= watched_key;
  WatchedKeyStable_M: assume property (@(posedge clk_i) !rst_ni || watched_key == key_q);
  OtherKey_M: assume property (@(posedge clk_i) other_key != watched_key);

  // A key is inserted once per traversal, and a lookup after its insert finds it
  InsertOnce_A: assert property (@(posedge clk_i)
      !(rst_ni && !start && watched_done && done_new) || !inserted_q);

  // The table gets at most one copy of the key
  HashCopyOnce_A: assert property (@(posedge clk_i)
      !(rst_ni && !start && watched_write) || !in_hash_q);

  // A lookup finds the key only where an insert put it
  FoundOnlyInserted_A: assert property (@(posedge clk_i)
      !(rst_ni && !start && watched_done && !done_new) || in_hash_q);

  NoErrors_A: assert property (@(posedge clk_i) !rst_ni || !(miss_error || mem_error));

endmodule
