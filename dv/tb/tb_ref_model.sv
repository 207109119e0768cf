// Self-test of the reference model and the scoreboard on hand-made histories
module tb_ref_model
  import aln_pkg::*;
  import aln_tb_pkg::*;
();
  aln_ref_model model;
  aln_scoreboard board;

  function automatic aln_cmd_rec make(int core, aln_opcode_e opcode, aln_gaddr_t handle,
                                      logic [63:0] operand0, longint unsigned launch,
                                      longint unsigned complete, aln_status_e status,
                                      logic [63:0] result0, logic [63:0] result1 = '0);
    aln_cmd_rec rec;
    rec = board.create();
    rec.tile = 0;
    rec.core = core;
    rec.opcode = opcode;
    rec.handle = handle;
    rec.operand0 = operand0;
    rec.launch_time = launch;
    rec.complete_time = complete;
    rec.status = status;
    rec.result0 = result0;
    rec.result1 = result1;
    rec.launched = 1'b1;
    rec.done = 1'b1;
    board.add(rec);
    return rec;
  endfunction

  function automatic aln_gaddr_t make_ring(aln_gaddr_t handle, aln_gaddr_t base, int slots_log2,
                                           bit payload, aln_gaddr_t pool, int buffers,
                                           int spare = 0);
    aln_ring_desc_t desc;
    desc = '0;
    desc.kind = DESC_RING;
    desc.flags[RingFlagPayload] = payload;
    desc.slots_log2 = 5'(slots_log2);
    desc.ring_base = base;
    desc.pool_base = pool;
    desc.pool_capacity = 32'(buffers + spare);
    desc.pool_top = 32'(buffers);
    for (int w = 0; w < WordsPerLine; w++) begin
      model.preload64(handle + aln_gaddr_t'(8 * w), aln_line_t'(desc) >> (64 * w));
    end
    for (int i = 0; i < buffers; i++) begin
      model.preload64(pool + aln_gaddr_t'(8 * i), 64'h9000 + 64'(i) * 64'h100);
    end
    return handle;
  endfunction

  // Runs one history and expects it to be accepted or refused
  function automatic void expect_result(string label, bit legal);
    int failures;
    g_quiet = !legal;
    failures = board.check_all(label);
    g_quiet = 1'b0;
    if (legal && failures != 0) begin
      tb_error($sformatf("%s: legal history refused", label));
    end
    if (!legal) begin
      if (failures == 0) tb_error($sformatf("%s: illegal history accepted", label));
    end
  endfunction

  initial begin
    aln_gaddr_t counter;
    aln_gaddr_t ring;
    aln_gaddr_t payload;
    aln_cmd_rec rec;
    model = new();
    board = new(model);
    model.add_window(0, '0, 48'hffff_ffff_ffff, aln_rights_t'(7'h7f));
    counter = 48'h1000;
    model.preload64(counter, 64'd10);

    // Two cores adding concurrently, seen to complete in the other order
    void'(make(0, OP_FETCH_ADD, counter, 64'd1, 10, 50, ST_OK, 64'd12));
    void'(make(1, OP_FETCH_ADD, counter, 64'd2, 12, 40, ST_OK, 64'd10));
    expect_result("fetch_add order free", 1'b1);

    // One core's adds follow launch order
    void'(make(0, OP_FETCH_ADD, counter, 64'd1, 100, 120, ST_OK, 64'd14));
    void'(make(0, OP_FETCH_ADD, counter, 64'd1, 130, 150, ST_OK, 64'd13));
    expect_result("fetch_add program order", 1'b0);

    // Ring: a dequeue between enqueues of two cores, and an EMPTY before any
    ring = make_ring(48'h2000, 48'h3000, 2, 1'b0, 48'h0, 0);
    void'(make(0, OP_DEQ_PTR, ring, '0, 200, 210, ST_EMPTY, '0));
    void'(make(1, OP_ENQ_PTR, ring, 64'haa, 220, 260, ST_OK, '0));
    void'(make(2, OP_ENQ_PTR, ring, 64'hbb, 221, 250, ST_OK, '0));
    void'(make(3, OP_DEQ_PTR, ring, '0, 270, 280, ST_OK, 64'hbb));
    void'(make(3, OP_DEQ_PTR, ring, '0, 290, 300, ST_OK, 64'haa));
    void'(make(3, OP_DEQ_PTR, ring, '0, 310, 320, ST_EMPTY, '0));
    expect_result("ring order", 1'b1);

    // A value dequeued twice is refused
    void'(make(1, OP_ENQ_PTR, ring, 64'hcc, 400, 410, ST_OK, '0));
    void'(make(3, OP_DEQ_PTR, ring, '0, 420, 430, ST_OK, 64'hcc));
    void'(make(3, OP_DEQ_PTR, ring, '0, 440, 450, ST_OK, 64'hcc));
    expect_result("ring duplicate", 1'b0);

    // Payload ring: two DEQs launched together take the elements in either order
    payload = make_ring(48'h4000, 48'h5000, 2, 1'b1, 48'h6000, 0, 4);
    void'(make(1, OP_ENQ_PTR, payload, (64'd16 << SlotLengthLsb) | 64'ha000, 500, 510, ST_OK, '0));
    void'(make(1, OP_ENQ_PTR, payload, (64'd32 << SlotLengthLsb) | 64'hb000, 520, 530, ST_OK, '0));
    rec = make(2, OP_DEQ, payload, 64'hc000, 540, 600, ST_OK, 64'hb000, 64'd32);
    rec.length = 64;
    rec = make(3, OP_DEQ, payload, 64'hd000, 541, 590, ST_OK, 64'ha000, 64'd16);
    rec.length = 64;
    expect_result("payload dequeues in either order", 1'b1);

    // A DEQ that names the buffer of an element with another length
    void'(make(1, OP_ENQ_PTR, payload, (64'd16 << SlotLengthLsb) | 64'he000, 700, 710, ST_OK, '0));
    rec = make(2, OP_DEQ, payload, 64'hc000, 720, 760, ST_OK, 64'he000, 64'd32);
    rec.length = 64;
    expect_result("payload dequeue length", 1'b0);

    if (g_errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
