// Runs the visited table and hash proof harnesses on random traversals so their properties are
// also checked in simulation
module tb_fv_graph_visit;
  import aln_pkg::*;
  import aln_graph_pkg::*;

  localparam int unsigned Traversals = 400;
  localparam int unsigned SetBits = $clog2(VisitedSets);
  localparam int unsigned KeyBits = 2 * SetBits;
  localparam int unsigned PoolSize = 24;

  logic clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic [KeyBits-1:0] watched_key, word_key, other_key;
  logic begin_traversal, word_valid, word_root, rec_ready, req_ready, wdata_ready;

  fv_graph_visit #(
    .KeyBits    (KeyBits),
    .ExactMemory(1'b1)
  ) u_harness (
    .clk_i          (clk_i),
    .watched_key    (watched_key),
    .begin_traversal(begin_traversal),
    .word_valid     (word_valid),
    .word_key       (word_key),
    .word_root      (word_root),
    .rec_ready      (rec_ready),
    .req_ready      (req_ready),
    .wdata_ready    (wdata_ready),
    .other_key      (other_key)
  );

  // The hash alone, with lookups of the same keys
  logic hash_begin, hash_req;
  logic [KeyBits-1:0] hash_key;
  int unsigned hash_traversals = 0, hash_inserts = 0;

  fv_graph_hash #(
    .KeyBits    (KeyBits),
    .ExactMemory(1'b1)
  ) u_hash (
    .clk_i          (clk_i),
    .watched_key    (watched_key),
    .begin_traversal(hash_begin),
    .req_valid      (hash_req),
    .req_key        (hash_key),
    .req_ready      (req_ready),
    .wdata_ready    (wdata_ready),
    .other_key      (other_key)
  );

  always @(posedge clk_i) begin
    if (u_hash.start) hash_traversals++;
    if (u_hash.watched_done && u_hash.done_new) hash_inserts++;
  end

  always @(negedge clk_i) begin
    hash_begin = u_hash.idle && $urandom_range(0, 3) == 0;
    hash_req = $urandom_range(0, 2) == 0;
    hash_key = pool_key($urandom_range(0, PoolSize - 1));
  end

  // Keys made of two equal halves fold to set 0, so the set fills and later keys spill
  logic [PoolSize-1:0][SetBits-1:0] pool;
  int unsigned watched_records = 0, spilled_records = 0, traversals = 0;

  function automatic logic [KeyBits-1:0] pool_key(int unsigned index);
    return {pool[index], pool[index]};
  endfunction

  always @(posedge clk_i) begin
    if (u_harness.rec_valid && u_harness.rec_ready) begin
      if (u_harness.rec.key == KeyWidth'(watched_key)) watched_records++;
      if (u_harness.rec.in_hash) spilled_records++;
    end
    if (u_harness.start) traversals++;
  end

  initial begin
    force u_harness.rst_ni = 1'b1;
    force u_hash.rst_ni = 1'b1;
    #2;
    release u_harness.rst_ni;
    release u_hash.rst_ni;
  end

  initial begin
    for (int i = 0; i < PoolSize; i++) begin
      pool[i] = SetBits'(i * 7 + 3);
    end
    watched_key = pool_key(0);
    other_key = '1;
    begin_traversal = 1'b0;
    word_valid = 1'b0;
    word_key = '0;
    word_root = 1'b0;
    rec_ready = 1'b1;
    req_ready = 1'b1;
    wdata_ready = 1'b1;
    while (traversals < Traversals) begin
      // Start when idle, then send a run of words with gaps, then drain
      begin_traversal = 1'b1;
      do @(negedge clk_i); while (!u_harness.start);
      begin_traversal = 1'b0;
      for (int w = $urandom_range(10, 60); w > 0;) begin
        word_valid = $urandom_range(0, 1) == 0;
        word_key = pool_key($urandom_range(0, PoolSize - 1));
        word_root = $urandom_range(0, 7) == 0;
        rec_ready = $urandom_range(0, 3) != 0;
        req_ready = $urandom_range(0, 3) != 0;
        wdata_ready = $urandom_range(0, 3) != 0;
        @(negedge clk_i);
        if (word_valid && u_harness.word_ready) w--;
      end
      word_valid = 1'b0;
      for (int c = 0; c < 2000 && !u_harness.idle; c++) begin
        rec_ready = $urandom_range(0, 3) != 0;
        req_ready = $urandom_range(0, 3) != 0;
        wdata_ready = $urandom_range(0, 3) != 0;
        @(negedge clk_i);
      end
    end
    $display("traversals %0d, records of the watched key %0d, records from the hash %0d", traversals,
             watched_records, spilled_records);
    $display("hash traversals %0d, inserts of the watched key %0d", hash_traversals, hash_inserts);
    if (watched_records < Traversals / 2 || spilled_records == 0 || hash_inserts < 10) begin
      $error("the harness did not reach repeated traversals and spilled keys");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
