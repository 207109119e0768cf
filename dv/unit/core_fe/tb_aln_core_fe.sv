// Core front end against an AXI master model, a mesh stand-in and a register block model
module tb_aln_core_fe;
  import aln_pkg::*;

  localparam int unsigned Watchdog = 20000;
  localparam logic [47:0] WindowBase = 48'h0000_1000_0000;
  localparam logic [47:0] WindowLimit = 48'h0000_1fff_ffff;

  logic clk, rst_n;
  aln_tile_t tile_id;
  aln_cfg_t  cfg;

  logic [SubIdWidth-1:0] awid, arid, bid, rid;
  logic [SubAddrWidth-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen, wstrb;
  logic [2:0] awprot, arprot;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [63:0] wdata, rdata;
  logic [1:0] bresp, rresp;

  logic [CoreSlots-1:0] cmd_valid, cmd_ready;
  aln_cmd_t [CoreSlots-1:0] cmd;
  logic result_valid;
  aln_result_t result;
  logic eng_cmd_valid, eng_cmd_ready, eng_result_valid;
  aln_cmd_t eng_cmd;
  aln_result_t eng_result;
  logic expect_valid, expect_ready, expect_done_valid;
  aln_expect_t expect_req;
  aln_expect_done_t expect_done;
  logic cpl_valid, cpl_ready;
  aln_result_t cpl;
  logic [LocalCores-1:0][AsyncTags-1:0] cpl_free;
  bit hold_free;
  bit cpl_fast;
  bit hold_cpl;
  int unsigned cpl_cycle[$];
  logic reg_req_valid, reg_req_write, reg_req_ready, reg_rsp_valid, reg_rsp_error;
  logic [15:0] reg_req_addr;
  logic [63:0] reg_req_wdata, reg_rsp_rdata;
  logic err_valid;
  aln_err_t err;

  int unsigned failures, cycle;
  logic hold_ready;
  bit own_rready;

  initial clk = 1'b0;
  always #5 clk = !clk;

  aln_core_fe u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tile_id_i          (tile_id),
      .cfg_i              (cfg),
      .s_axi_awid_i       (awid),
      .s_axi_awaddr_i     (awaddr),
      .s_axi_awlen_i      (awlen),
      .s_axi_awsize_i     (3'd3),
      .s_axi_awburst_i    (2'b01),
      .s_axi_awprot_i     (awprot),
      .s_axi_awvalid_i    (awvalid),
      .s_axi_awready_o    (awready),
      .s_axi_wdata_i      (wdata),
      .s_axi_wstrb_i      (wstrb),
      .s_axi_wlast_i      (wlast),
      .s_axi_wvalid_i     (wvalid),
      .s_axi_wready_o     (wready),
      .s_axi_bid_o        (bid),
      .s_axi_bresp_o      (bresp),
      .s_axi_bvalid_o     (bvalid),
      .s_axi_bready_i     (bready),
      .s_axi_arid_i       (arid),
      .s_axi_araddr_i     (araddr),
      .s_axi_arlen_i      (arlen),
      .s_axi_arsize_i     (3'd3),
      .s_axi_arburst_i    (2'b01),
      .s_axi_arprot_i     (arprot),
      .s_axi_arvalid_i    (arvalid),
      .s_axi_arready_o    (arready),
      .s_axi_rid_o        (rid),
      .s_axi_rdata_o      (rdata),
      .s_axi_rresp_o      (rresp),
      .s_axi_rlast_o      (rlast),
      .s_axi_rvalid_o     (rvalid),
      .s_axi_rready_i     (rready),
      .cmd_valid_o        (cmd_valid),
      .cmd_o              (cmd),
      .cmd_ready_i        (cmd_ready),
      .result_valid_i     (result_valid),
      .result_i           (result),
      .eng_cmd_valid_i    (eng_cmd_valid),
      .eng_cmd_i          (eng_cmd),
      .eng_cmd_ready_o    (eng_cmd_ready),
      .eng_result_valid_o (eng_result_valid),
      .eng_result_o       (eng_result),
      .expect_valid_o     (expect_valid),
      .expect_o           (expect_req),
      .expect_ready_i     (expect_ready),
      .expect_done_valid_i(expect_done_valid),
      .expect_done_i      (expect_done),
      .cpl_valid_o        (cpl_valid),
      .cpl_o              (cpl),
      .cpl_ready_i        (cpl_ready),
      .cpl_free_i         (cpl_free),
      .reg_req_valid_o    (reg_req_valid),
      .reg_req_write_o    (reg_req_write),
      .reg_req_addr_o     (reg_req_addr),
      .reg_req_wdata_o    (reg_req_wdata),
      .reg_req_ready_i    (reg_req_ready),
      .reg_rsp_valid_i    (reg_rsp_valid),
      .reg_rsp_rdata_i    (reg_rsp_rdata),
      .reg_rsp_error_i    (reg_rsp_error),
      .err_valid_o        (err_valid),
      .err_o              (err)
  );

  task automatic fail(string msg);
    failures++;
    $error("%s", msg);
  endtask

  // Mesh stand-in: records commands in order per core, with the cycle each left
  aln_cmd_t cmd_log[CoreSlots][$];
  int unsigned cmd_cycle[CoreSlots][$];
  aln_expect_t expect_log[$];
  int unsigned expect_cycle[$];
  aln_result_t cpl_log[$];

  // Completion queue model: the entry of a handed-over completion is written a few cycles later,
  // which frees its tag
  typedef struct {
    int core;
    int tag;
    int unsigned due;
  } free_t;
  free_t free_due[$];
  aln_result_t eng_result_log[$];
  aln_err_t err_log[$];
  int unsigned reg_reads, reg_writes;
  logic [63:0] rbeats[int][$];
  logic [ 1:0] rresps[int][$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog");
    end
    cmd_ready    <= hold_ready ? '0 : CoreSlots'($urandom);
    expect_ready <= !hold_ready && $urandom_range(2) != 0;
    cpl_ready    <= !hold_ready && !hold_cpl && (cpl_fast || $urandom_range(2) != 0);
    if (!own_rready) rready <= !hold_ready && $urandom_range(3) != 0;
    bready       <= $urandom_range(3) != 0;
    for (int c = 0; c < CoreSlots; c++) begin
      if (cmd_valid[c] && cmd_ready[c]) begin
        cmd_log[c].push_back(cmd[c]);
        cmd_cycle[c].push_back(cycle);
      end
    end
    if (expect_valid && expect_ready) begin
      expect_log.push_back(expect_req);
      expect_cycle.push_back(cycle);
    end
    if (cpl_valid && cpl_ready) begin
      cpl_log.push_back(cpl);
      cpl_cycle.push_back(cycle);
      foreach (free_due[i]) begin
        if (free_due[i].core == int'(cpl.dst.core) && free_due[i].tag == int'(cpl.slot)) begin
          fail("completion handed over twice");
        end
      end
      free_due.push_back('{int'(cpl.dst.core), int'(cpl.slot), cycle + $urandom_range(12, 1)});
    end
    cpl_free <= '0;
    if (!rst_n) begin
      free_due.delete();
    end else if (!hold_free) begin
      for (int i = free_due.size() - 1; i >= 0; i--) begin
        if (free_due[i].due <= cycle) begin
          cpl_free[free_due[i].core][free_due[i].tag] <= 1'b1;
          free_due.delete(i);
        end
      end
    end
    if (eng_result_valid) eng_result_log.push_back(eng_result);
    if (err_valid) err_log.push_back(err);
    if (rvalid && rready) begin
      rbeats[int'(rid)].push_back(rdata);
      rresps[int'(rid)].push_back(rresp);
    end
  end

  // Register block model: answers two cycles after the request
  logic [1:0] reg_delay;
  always @(posedge clk) begin
    reg_rsp_valid <= 1'b0;
    if (!rst_n) begin
      reg_req_ready <= 1'b0;
      reg_delay <= '0;
    end else begin
      reg_req_ready <= 1'b1;
      if (reg_req_valid && reg_req_ready) begin
        reg_delay <= 2'd2;
        reg_rsp_rdata <= {48'h0, reg_req_addr};
        reg_rsp_error <= 1'b0;
        if (reg_req_write) reg_writes++;
        else reg_reads++;
        reg_req_ready <= 1'b0;
      end else if (reg_delay != 0) begin
        reg_req_ready <= 1'b0;
        reg_delay <= reg_delay - 1;
        if (reg_delay == 1) reg_rsp_valid <= 1'b1;
      end
    end
  end

  // AXI master: writes one at a time, reads issued and collected by ID
  task automatic axi_write(input logic [SubAddrWidth-1:0] addr, input logic [63:0] data,
                           input logic priv, output logic [1:0] resp);
    awaddr <= addr;
    awid <= 8'h10;
    awlen <= 8'd0;
    awprot <= {2'b00, priv};
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    wdata   <= data;
    wstrb   <= 8'hff;
    wlast   <= 1'b1;
    wvalid  <= 1'b1;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
    do @(posedge clk); while (!(bvalid && bready));
    resp = bresp;
  endtask

  task automatic axi_read_issue(input logic [SubIdWidth-1:0] id,
                                input logic [SubAddrWidth-1:0] addr, input int unsigned beats,
                                input logic priv);
    araddr <= addr;
    arid <= id;
    arlen <= 8'(beats - 1);
    arprot <= {2'b00, priv};
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
  endtask

  task automatic axi_read_wait(input logic [SubIdWidth-1:0] id, input int unsigned beats);
    while (rbeats[int'(id)].size() < beats) @(posedge clk);
  endtask

  // Bounded wait, for reads that may never be answered
  task automatic axi_read_wait_for(input logic [SubIdWidth-1:0] id, input int unsigned beats,
                                   input int unsigned cycles, output bit answered);
    repeat (cycles) begin
      if (rbeats[int'(id)].size() >= beats) break;
      @(posedge clk);
    end
    answered = rbeats[int'(id)].size() >= beats;
  endtask

  // Reads of one ID behind a held status read: the first read is answered, the held one is
  // queued, and a third read of the ID takes the first one's table entry
  task automatic same_id_reads(int unsigned core, logic [SubIdWidth-1:0] id, bit same_cycle);
    logic [1:0] resp;
    bit answered;
    stage(core, 48'(48'h0001_0000_0400 + 64 * core), 64'(core));
    launch(core, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    if (resp != RESP_OKAY) fail("sync launch for the same-ID reads refused");
    rbeats[int'(id)].delete();
    rresps[int'(id)].delete();
    own_rready = 1'b1;
    rready <= 1'b0;
    axi_read_issue(id, page_addr(core, PG_HANDLE), 1, 1'b0);
    while (!rvalid) @(posedge clk);
    if (same_cycle) begin
      // The held read is taken in the cycle that the first one retires
      araddr  <= page_addr(core, PG_SYNC_STATUS);
      arid    <= id;
      arlen   <= 8'd0;
      arprot  <= 3'b000;
      arvalid <= 1'b1;
      rready  <= 1'b1;
      @(posedge clk);
      if (!arready || !rvalid) fail("held read and retire not in one cycle");
      arvalid <= 1'b0;
    end else begin
      axi_read_issue(id, page_addr(core, PG_SYNC_STATUS), 1, 1'b0);
      rready <= 1'b1;
    end
    axi_read_wait(id, 1);
    axi_read_issue(id, page_addr(core, PG_HANDLE), 1, 1'b0);
    own_rready = 1'b0;
    repeat (10) @(posedge clk);
    send_result(core, SyncSlot, OP_FETCH_ADD, ST_OK, 64'h5, 64'h0);
    axi_read_wait_for(id, 3, 300, answered);
    if (!answered) begin
      fail($sformatf("%0d of 3 reads on one ID answered%s", rbeats[int'(id)].size(),
                     same_cycle ? ", held read taken as the first retired" : ""));
    end else begin
      if (rbeats[int'(id)][0] != 64'(48'h0001_0000_0400 + 64 * core)
          || rbeats[int'(id)][2] != 64'(48'h0001_0000_0400 + 64 * core)) begin
        fail("reads on one ID out of order");
      end
      void'(rbeats[int'(id)].pop_front());
      void'(rresps[int'(id)].pop_front());
      check_status(int'(id), 1'b1, OP_FETCH_ADD, ST_OK, "held read between reads of its ID");
    end
    rbeats[int'(id)].delete();
    rresps[int'(id)].delete();
  endtask

  function automatic logic [SubAddrWidth-1:0] page_addr(int unsigned page, logic [11:0] offset);
    return SubAddrWidth'(page * PageBytes) | SubAddrWidth'(offset);
  endfunction

  task automatic stage(int unsigned core, logic [47:0] handle, logic [63:0] op0);
    logic [1:0] resp;
    axi_write(page_addr(core, PG_HANDLE), 64'(handle), 1'b0, resp);
    axi_write(page_addr(core, PG_OPERAND0), op0, 1'b0, resp);
    axi_write(page_addr(core, PG_OPERAND1), 64'h11, 1'b0, resp);
    axi_write(page_addr(core, PG_OPERAND2), 64'h22, 1'b0, resp);
  endtask

  task automatic launch(int unsigned core, aln_opcode_e opcode, logic async, int unsigned tag,
                        int unsigned length, output logic [1:0] resp);
    aln_launch_t word;
    word = '0;
    word.opcode = opcode;
    word.async = async;
    word.tag = 3'(tag);
    word.length = LengthWidth'(length);
    word.wait_budget = 16'd5;
    axi_write(page_addr(core, PG_LAUNCH), 64'(word), 1'b0, resp);
  endtask

  task automatic send_result(int unsigned core, int unsigned slot, aln_opcode_e opcode,
                             aln_status_e status, logic [63:0] r0, logic [63:0] r1,
                             logic pushed = 1'b0);
    result_valid <= 1'b1;
    result.pushed <= pushed;
    result.dst <= '{tile: tile_id, core: CoreIdxWidth'(core)};
    result.slot <= SlotWidth'(slot);
    result.opcode <= opcode;
    result.status <= status;
    result.result0 <= r0;
    result.result1 <= r1;
    @(posedge clk);
    result_valid <= 1'b0;
  endtask

  task automatic send_expect_done(int unsigned core, int unsigned slot, logic error);
    expect_done_valid <= 1'b1;
    expect_done <= '{
        core: CoreIdxWidth'(core),
        slot: SlotWidth'(slot),
        error: error,
        bytes: 13'd64
    };
    @(posedge clk);
    expect_done_valid <= 1'b0;
  endtask

  task automatic wait_cmd(int unsigned core, int unsigned count);
    while (cmd_log[core].size() < count) @(posedge clk);
  endtask

  task automatic check_status(int unsigned id, logic valid, aln_opcode_e opcode,
                              aln_status_e status, string what);
    logic [63:0] beat;
    beat = rbeats[id].pop_front();
    void'(rresps[id].pop_front());
    if (beat[63] !== valid || (valid && (beat[13:8] !== opcode || beat[3:0] !== status))) begin
      fail($sformatf("%s: status %h", what, beat));
    end
  endtask

  initial begin
    logic [1:0] resp;
    int unsigned errs;
    int unsigned cpls;
    int unsigned sync_cores[3];

    // Reset falls at time zero, so that an engine started from random values sees its edge
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    hold_ready = 1'b0;
    hold_cpl = 1'b0;
    tile_id = 7'd1;
    cfg = '0;
    for (int c = 0; c < LocalCores; c++) begin
      cfg.core_domain[c] = aln_domain_t'(c % Domains);
      cfg.cq[c].enable = 1'b1;
    end
    for (int d = 0; d < Domains; d++) begin
      cfg.window[d][0].base = WindowBase;
      cfg.window[d][0].limit = WindowLimit;
      cfg.window[d][0].rights.read = 1'b1;
      cfg.window[d][0].rights.write = (d == 0);
    end
    {awvalid, wvalid, arvalid, result_valid, expect_done_valid, eng_cmd_valid} = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // A sync command holds its status read while another core's reads and writes go on
    stage(0, 48'h0001_0000_0040, 64'h5);
    launch(0, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    if (resp != RESP_OKAY) fail("sync launch refused");
    wait_cmd(0, 1);
    if (cmd_log[0][0].slot != SyncSlot || cmd_log[0][0].src.tile != tile_id
        || cmd_log[0][0].handle != 48'h0001_0000_0040 || cmd_log[0][0].operand0 != 64'h5
        || cmd_log[0][0].domain != cfg.core_domain[0]) begin
      fail("sync command fields");
    end
    axi_read_issue(8'h01, page_addr(0, PG_SYNC_STATUS), 3, 1'b0);
    stage(1, 48'h0001_0000_0080, 64'h7);
    launch(1, OP_CAS, 1'b1, 3, 0, resp);
    axi_read_issue(8'h02, page_addr(1, PG_SLOT_BUSY), 1, 1'b0);
    axi_read_wait(8'h02, 1);
    if (rbeats[1].size() != 0) fail("held read returned early");
    if (rbeats[2][0] != 64'h8) fail("tag 3 of core 1 not busy");
    void'(rbeats[2].pop_front());
    void'(rresps[2].pop_front());
    send_result(0, SyncSlot, OP_FETCH_ADD, ST_OK, 64'hab, 64'hcd);
    axi_read_wait(8'h01, 3);
    check_status(1, 1'b1, OP_FETCH_ADD, ST_OK, "held sync read");
    if (rbeats[1].pop_front() != 64'hab || rbeats[1].pop_front() != 64'hcd) begin
      fail("sync results");
    end
    rresps[1].delete();
    axi_read_issue(8'h03, page_addr(0, PG_SYNC_STATUS), 1, 1'b0);
    axi_read_wait(8'h03, 1);
    check_status(3, 1'b0, OP_FETCH_ADD, ST_OK, "idle sync read");

    // Busy slot and busy tag are refused and logged
    errs = err_log.size();
    launch(2, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    launch(2, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    if (resp != RESP_SLVERR) fail("busy sync slot accepted");
    launch(1, OP_CAS, 1'b1, 3, 0, resp);
    if (resp != RESP_SLVERR) fail("busy tag accepted");
    repeat (2) @(posedge clk);
    if (err_log.size() != errs + 2 || err_log[$].code != ERR_LAUNCH_BUSY) fail("busy not logged");

    // An async tag stays in use after its completion is handed over, until its entry is written
    hold_free = 1'b1;
    send_result(1, 3, OP_CAS, ST_CAS_FAIL, 64'h99, 64'h0);
    while (cpl_log.size() == 0) @(posedge clk);
    if (cpl_log[0].dst.core != 1 || cpl_log[0].slot != 3 || cpl_log[0].status != ST_CAS_FAIL
        || cpl_log[0].result0 != 64'h99)
      fail("async completion");
    repeat (20) @(posedge clk);
    if (cpl_log.size() != 1) fail("completion handed over again while its entry is written");
    launch(1, OP_CAS, 1'b1, 3, 0, resp);
    if (resp != RESP_SLVERR) fail("tag reused before its entry was written");
    hold_free = 1'b0;
    repeat (20) @(posedge clk);
    launch(1, OP_CAS, 1'b1, 3, 0, resp);
    if (resp != RESP_OKAY) fail("freed tag refused");

    // An async launch is refused while the core's completion queue is disabled, a sync one is not
    cfg.cq[4].enable = 1'b0;
    errs = err_log.size();
    stage(4, 48'h0001_0000_0240, 64'h1);
    launch(4, OP_FETCH_ADD, 1'b1, 2, 0, resp);
    if (resp != RESP_SLVERR) fail("async launch with the queue disabled accepted");
    repeat (2) @(posedge clk);
    if (err_log.size() != errs + 1 || err_log[$].code != ERR_CQ_OFF
        || err_log[$].addr != 48'h0001_0000_0240 || err_log[$].src.core != 4) begin
      fail("launch with the queue disabled not logged");
    end
    launch(4, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    if (resp != RESP_OKAY) fail("sync launch with the queue disabled refused");
    wait_cmd(4, 1);
    send_result(4, SyncSlot, OP_FETCH_ADD, ST_OK, 64'h1, 64'h0);
    axi_read_issue(8'h11, page_addr(4, PG_SYNC_STATUS), 1, 1'b0);
    axi_read_wait(8'h11, 1);
    check_status(17, 1'b1, OP_FETCH_ADD, ST_OK, "sync with the queue disabled");
    cfg.cq[4].enable = 1'b1;

    send_result(2, SyncSlot, OP_FETCH_ADD, ST_OK, 0, 0);
    send_result(1, 3, OP_CAS, ST_OK, 0, 0);

    // Privileged and undecoded pages
    axi_write(page_addr(PrivPage, 12'h008), 64'h1, 1'b0, resp);
    if (resp != RESP_SLVERR) fail("privileged write without AxPROT[0]");
    axi_write(page_addr(PrivPage, 12'h008), 64'h1, 1'b1, resp);
    if (resp != RESP_OKAY || reg_writes != 1) fail("privileged write not forwarded");
    axi_read_issue(8'h04, page_addr(WindowPage, 12'h000), 1, 1'b0);
    axi_read_wait(8'h04, 1);
    if (rresps[4].pop_front() != RESP_SLVERR) fail("window read without AxPROT[0]");
    axi_read_issue(8'h05, page_addr(12, 12'h000), 1, 1'b1);
    axi_read_wait(8'h05, 1);
    if (rresps[5].pop_front() != RESP_DECERR) fail("page 12 not DECERR");
    axi_read_issue(8'h06, page_addr(3, PG_CQ_TAIL), 1, 1'b0);
    axi_read_wait(8'h06, 1);
    if (rbeats[6].pop_front() != 64'h3068 || reg_reads != 1) fail("CQ tail not forwarded");

    // A register write and a register read at once each get their own response
    for (int delay = -3; delay < 4; delay++) begin
      int unsigned writes, reads;
      writes = reg_writes;
      reads  = reg_reads;
      fork
        begin
          repeat (-delay) @(posedge clk);
          axi_write(page_addr(PrivPage, 12'h010), 64'h2, 1'b1, resp);
        end
        begin
          repeat (delay) @(posedge clk);
          axi_read_issue(8'h08, page_addr(2, PG_CQ_TAIL), 1, 1'b0);
        end
      join
      axi_read_wait(8'h08, 1);
      if (resp != RESP_OKAY || reg_writes != writes + 1 || reg_reads != reads + 1) begin
        fail("register accesses at once");
      end
      if (rbeats[8].pop_front() != 64'h2068 || rresps[8].pop_front() != RESP_OKAY) begin
        fail("register read took the write's response");
      end
    end

    // Buffer rights: core 1 (domain 1) has no write window, core 0 has one
    stage(1, 48'h0001_0000_00c0, 64'(WindowBase + 48'h100));
    launch(1, OP_DEQ, 1'b0, 0, 64, resp);
    if (resp != RESP_SLVERR) fail("DEQ without write right accepted");
    repeat (2) @(posedge clk);
    if (err_log[$].code != ERR_LAUNCH_RIGHTS) fail("rights not logged");
    stage(1, 48'h0001_0000_00c0, 64'(WindowLimit - 48'h10));
    launch(1, OP_ENQ, 1'b1, 5, 64, resp);
    if (resp != RESP_SLVERR) fail("ENQ past the window accepted");

    // DEQ: expectation before the command, RESULT then expect_done
    stage(0, 48'h0001_0000_0100, 64'(WindowBase + 48'h200));
    launch(0, OP_DEQ, 1'b0, 0, 128, resp);
    if (resp != RESP_OKAY) fail("DEQ refused");
    wait_cmd(0, 2);
    if (expect_log.size() != 1 || expect_cycle[0] >= cmd_cycle[0][1]
        || expect_log[0].dst_addr != WindowBase + 48'h200 || expect_log[0].cancel) begin
      fail("expectation not registered first");
    end
    axi_read_issue(8'h07, page_addr(0, PG_SYNC_STATUS), 1, 1'b0);
    send_result(0, SyncSlot, OP_DEQ, ST_OK, 64'h1, 64'd64, 1'b1);
    repeat (20) @(posedge clk);
    if (rbeats[7].size() != 0) fail("DEQ completed before its data");
    send_expect_done(0, SyncSlot, 1'b0);
    axi_read_wait(8'h07, 1);
    check_status(7, 1'b1, OP_DEQ, ST_OK, "DEQ result first");

    // DEQ: expect_done first, with an error
    launch(0, OP_DEQ, 1'b1, 2, 128, resp);
    send_expect_done(0, 2, 1'b1);
    repeat (5) @(posedge clk);
    if (cpl_log.size() != 2) fail("DEQ completed before its result");
    send_result(0, 2, OP_DEQ, ST_OK, 64'h1, 64'd64, 1'b1);
    while (cpl_log.size() < 3) @(posedge clk);
    if (cpl_log[2].status != ST_MEM_ERROR) fail("expect_done error not reported");

    // DEQ: a refused RESULT cancels the expectation and completes
    launch(0, OP_DEQ, 1'b1, 4, 128, resp);
    send_result(0, 4, OP_DEQ, ST_EMPTY, 0, 0);
    while (cpl_log.size() < 4) @(posedge clk);
    if (cpl_log[3].status != ST_EMPTY || !expect_log[$].cancel || expect_log[$].slot != 4) begin
      fail("cancel on a refused DEQ");
    end

    // A burst from below SYNC_STATUS is held as a whole and completes the command
    stage(5, 48'h0001_0000_0140, 64'h3);
    launch(5, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    if (resp != RESP_OKAY) fail("sync launch of core 5 refused");
    axi_read_issue(8'h09, page_addr(5, 12'h030), 4, 1'b0);
    repeat (20) @(posedge clk);
    if (rbeats[9].size() != 0) fail("burst through SYNC_STATUS returned early");
    send_result(5, SyncSlot, OP_FETCH_ADD, ST_OK, 64'h5a, 64'h0);
    axi_read_wait(8'h09, 4);
    repeat (2) begin
      void'(rbeats[9].pop_front());
      void'(rresps[9].pop_front());
    end
    check_status(9, 1'b1, OP_FETCH_ADD, ST_OK, "burst through SYNC_STATUS");
    if (rbeats[9].pop_front() != 64'h5a) fail("burst through SYNC_STATUS result");
    rresps[9].delete();
    launch(5, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    if (resp != RESP_OKAY) fail("sync slot not freed by the burst");

    // Async completions of back-to-back results leave one a cycle
    cpl_fast = 1'b1;
    for (int c = 2; c <= 3; c++) begin
      stage(c, 48'(48'h0001_0000_0300 + 64 * c), 64'h1);
      for (int t = 0; t < AsyncTags; t++) begin
        launch(c, OP_FETCH_ADD, 1'b1, t, 0, resp);
        if (resp != RESP_OKAY) fail("async launch for the completion rate refused");
      end
    end
    repeat (5) @(posedge clk);
    cpls = cpl_log.size();
    // Driven here rather than by send_result, whose valid drops between calls in Verilator
    for (int c = 2; c <= 3; c++) begin
      for (int t = 0; t < AsyncTags; t++) begin
        result_valid <= 1'b1;
        result <= '{
            pushed: 1'b0,
            dst: '{tile: tile_id, core: CoreIdxWidth'(c)},
            slot: SlotWidth'(t),
            opcode: OP_FETCH_ADD,
            status: ST_OK,
            result0: 64'(c * 16 + t),
            result1: 64'h0
        };
        @(posedge clk);
      end
    end
    result_valid <= 1'b0;
    repeat (12) @(posedge clk);
    if (cpl_log.size() != cpls + 2 * AsyncTags) begin
      fail($sformatf("%0d of 16 back-to-back completions handed over", cpl_log.size() - cpls));
    end else begin
      $display("16 back-to-back completions handed over in %0d cycles",
               cpl_cycle[$] - cpl_cycle[cpls] + 1);
    end
    if (cpl_log.size() == cpls + 2 * AsyncTags
        && cpl_cycle[$] - cpl_cycle[cpls] > 2 * AsyncTags + 1) begin
      fail($sformatf("16 completions took %0d cycles", cpl_cycle[$] - cpl_cycle[cpls] + 1));
    end
    for (int i = cpls; i < cpl_log.size(); i++) begin
      if (cpl_log[i].result0 != 64'(cpl_log[i].dst.core * 16 + cpl_log[i].slot)) begin
        fail("completion carries another slot's result");
      end
    end
    cpl_fast = 1'b0;
    repeat (20) @(posedge clk);

    // Engine slot
    eng_cmd_valid <= 1'b1;
    eng_cmd <= cmd_log[0][0];
    do @(posedge clk); while (!eng_cmd_ready);
    eng_cmd_valid <= 1'b0;
    send_result(EngineSlot, 1, OP_GRAPH_RECV, ST_OK, 64'h77, 0);
    repeat (3) @(posedge clk);
    if (cmd_log[EngineSlot].size() != 1 || eng_result_log.size() != 1
        || eng_result_log[0].result0 != 64'h77)
      fail("engine slot");

    // Engine burst against a random adapter ready: every command once, in order
    for (int i = 0; i < 12; i++) begin
      aln_cmd_t next;
      next = cmd_log[0][0];
      next.operand1 = 64'(i);
      eng_cmd_valid <= 1'b1;
      eng_cmd <= next;
      do @(posedge clk); while (!eng_cmd_ready);
    end
    eng_cmd_valid <= 1'b0;
    repeat (40) @(posedge clk);
    if (cmd_log[EngineSlot].size() != 13) begin
      fail($sformatf("engine burst: %0d of 12 commands out", cmd_log[EngineSlot].size() - 1));
    end else begin
      for (int i = 0; i < 12; i++) begin
        if (cmd_log[EngineSlot][i+1].operand1 != 64'(i)) fail("engine burst out of order");
      end
    end

    // Reset in mid-traffic: commands queued, a completion and read data waiting, a DEQ launch
    // waiting for its expectation and a held read
    hold_ready = 1'b1;
    repeat (2) @(posedge clk);
    stage(6, 48'h0001_0000_0180, 64'h9);
    launch(6, OP_FETCH_ADD, 1'b1, 1, 0, resp);
    launch(6, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    send_result(6, 1, OP_FETCH_ADD, ST_OK, 64'h1, 64'h0);
    axi_read_issue(8'h0a, page_addr(6, PG_SYNC_STATUS), 1, 1'b0);
    axi_read_issue(8'h0b, page_addr(6, PG_SLOT_BUSY), 1, 1'b0);
    stage(0, 48'h0001_0000_01c0, 64'(WindowBase + 48'h400));
    fork
      launch(0, OP_DEQ, 1'b1, 6, 64, resp);
    join_none
    repeat (12) @(posedge clk);
    if (!cmd_valid[6] || !cpl_valid || !rvalid || !expect_valid) fail("no traffic at reset");
    @(negedge clk);
    rst_n = 1'b0;
    disable fork;
    repeat (3) begin
      {awvalid, wvalid} = '0;
      arvalid = 1'b1;
      awvalid = 1'b1;
      #1;
      if (cmd_valid != '0 || rvalid || bvalid || expect_valid || cpl_valid || reg_req_valid
          || err_valid || eng_result_valid || arready || awready || wready || eng_cmd_ready) begin
        fail("core front end active in reset");
      end
      @(negedge clk);
    end
    {arvalid, awvalid} = '0;
    hold_ready = 1'b0;

    // First cycle after reset: a read and a write are both taken
    @(posedge clk);
    rst_n <= 1'b1;
    araddr <= page_addr(6, PG_SLOT_BUSY);
    arid <= 8'h0c;
    arlen <= 8'd0;
    arprot <= 3'b000;
    arvalid <= 1'b1;
    awaddr <= page_addr(6, PG_HANDLE);
    awid <= 8'h10;
    awlen <= 8'd0;
    awprot <= 3'b000;
    awvalid <= 1'b1;
    @(negedge clk);
    if (!arready || !awready) fail("access in the first cycle after reset refused");
    @(posedge clk);
    {arvalid, awvalid} <= '0;
    wdata <= 64'h0001_0000_0200;
    wstrb <= 8'hff;
    wlast <= 1'b1;
    wvalid <= 1'b1;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
    do @(posedge clk); while (!(bvalid && bready));
    if (bresp != RESP_OKAY) fail("write after reset");
    axi_read_wait(8'h0c, 1);
    if (rbeats[12].pop_front() != 64'h0) fail("slots still busy after reset");

    // Every slot is free again: the sync status reads idle and the same slots launch
    axi_read_issue(8'h0d, page_addr(6, PG_SYNC_STATUS), 1, 1'b0);
    axi_read_wait(8'h0d, 1);
    check_status(13, 1'b0, OP_FETCH_ADD, ST_OK, "sync status after reset");

    // Sync results read zero after reset, also where a result was written before it
    sync_cores = '{0, 4, 6};
    foreach (sync_cores[i]) begin
      axi_read_issue(8'h13, page_addr(sync_cores[i], PG_SYNC_RESULT0), 2, 1'b0);
      axi_read_wait(8'h13, 2);
      if (rbeats[19][0] != 64'h0 || rbeats[19][1] != 64'h0) begin
        fail($sformatf("sync results of core %0d after reset: %h %h", sync_cores[i],
                       rbeats[19][0], rbeats[19][1]));
      end
      rbeats[19].delete();
      rresps[19].delete();
    end
    launch(6, OP_FETCH_ADD, 1'b1, 1, 0, resp);
    if (resp != RESP_OKAY) fail("tag refused after reset");
    launch(6, OP_FETCH_ADD, 1'b0, 0, 0, resp);
    if (resp != RESP_OKAY) fail("sync slot refused after reset");
    stage(0, 48'h0001_0000_01c0, 64'(WindowBase + 48'h400));
    launch(0, OP_DEQ, 1'b1, 6, 64, resp);
    if (resp != RESP_OKAY) fail("DEQ refused after reset");
    send_result(6, 1, OP_FETCH_ADD, ST_OK, 64'h2, 64'h0);
    while (cpl_log.size() == 0 || cpl_log[$].dst.core != 6) @(posedge clk);
    if (cpl_log[$].result0 != 64'h2) fail("completion after reset");

    // An async result of a core leaves its sync results at zero
    stage(4, 48'h0001_0000_0240, 64'h5);
    launch(4, OP_FETCH_ADD, 1'b1, 3, 0, resp);
    if (resp != RESP_OKAY) fail("async launch of core 4 after reset refused");
    send_result(4, 3, OP_FETCH_ADD, ST_OK, 64'h5a, 64'h5b);
    while (cpl_log.size() == 0 || cpl_log[$].dst.core != 4) @(posedge clk);
    axi_read_issue(8'h13, page_addr(4, PG_SYNC_RESULT0), 2, 1'b0);
    axi_read_wait(8'h13, 2);
    if (rbeats[19][0] != 64'h0 || rbeats[19][1] != 64'h0) begin
      fail($sformatf("sync results of core 4 after an async result: %h %h", rbeats[19][0],
                     rbeats[19][1]));
    end
    rbeats[19].delete();
    rresps[19].delete();

    // Completions left over from before a reset: an idle tag, an idle expectation and a second
    // RESULT for the sync slot are dropped and logged, and the first RESULT stands
    repeat (10) @(posedge clk);
    errs = err_log.size();
    cpls = cpl_log.size();
    send_result(3, 7, OP_FETCH_ADD, ST_OK, 64'hdead, 64'h0);
    send_expect_done(2, 3, 1'b0);
    send_result(6, SyncSlot, OP_FETCH_ADD, ST_OK, 64'h33, 64'h0);
    send_result(6, SyncSlot, OP_FETCH_ADD, ST_OK, 64'h44, 64'h0);
    repeat (10) @(posedge clk);
    if (err_log.size() != errs + 3) begin
      fail($sformatf("%0d stale completions logged, 3 expected", err_log.size() - errs));
    end
    for (int i = errs; i < err_log.size(); i++) begin
      if (err_log[i].code != ERR_BAD_PACKET) fail("stale completion logged with the wrong code");
    end
    if (err_log.size() == errs + 3 && (err_log[errs].src.core != 3 || err_log[errs+1].src.core != 2
                                       || err_log[errs+2].src.core != 6)) begin
      fail("stale completion logged for the wrong core");
    end
    if (cpl_log.size() != cpls) fail("stale RESULT completed a tag");
    axi_read_issue(8'h0e, page_addr(6, PG_SYNC_STATUS), 2, 1'b0);
    axi_read_wait(8'h0e, 2);
    check_status(14, 1'b1, OP_FETCH_ADD, ST_OK, "sync status after a second RESULT");
    if (rbeats[14].pop_front() != 64'h33) fail("second RESULT overwrote the first");
    rresps[14].delete();
    axi_read_issue(8'h0f, page_addr(3, PG_SLOT_BUSY), 1, 1'b0);
    axi_read_wait(8'h0f, 1);
    if (rbeats[15].pop_front() != 64'h0) fail("stale RESULT marked a slot");

    // Every slot of one core launched while its commands are held: all nine wait in launch
    // order, and the async results wait two deep while the completions are held
    begin
      int unsigned first;
      first = cmd_log[7].size();
      hold_ready = 1'b1;
      stage(7, 48'h0001_0000_03c0, 64'h4);
      for (int t = 0; t < AsyncTags; t++) begin
        launch(7, OP_FETCH_ADD, 1'b1, t, 0, resp);
        if (resp != RESP_OKAY) fail("async launch of a held core refused");
      end
      launch(7, OP_FETCH_ADD, 1'b0, 0, 0, resp);
      if (resp != RESP_OKAY) fail("sync launch behind eight async ones refused");
      repeat (10) @(posedge clk);
      if (cmd_log[7].size() != first) fail("held command left");
      hold_cpl = 1'b1;
      hold_ready = 1'b0;
      wait_cmd(7, first + CoreSlots);
      for (int i = 0; i < CoreSlots; i++) begin
        if (cmd_log[7][first+i].slot != SlotWidth'((i < AsyncTags) ? i : SyncSlot)) begin
          fail("commands of a full launch queue out of launch order");
        end
      end
      cpls = cpl_log.size();
      // Driven here rather than by send_result, whose valid drops between calls in Verilator
      for (int t = 0; t < AsyncTags; t++) begin
        result_valid <= 1'b1;
        result <= '{
            pushed: 1'b0,
            dst: '{tile: tile_id, core: CoreIdxWidth'(7)},
            slot: SlotWidth'(t),
            opcode: OP_FETCH_ADD,
            status: ST_OK,
            result0: 64'(7 * 16 + t),
            result1: 64'h0
        };
        @(posedge clk);
      end
      result_valid <= 1'b0;
      repeat (10) @(posedge clk);
      if (cpl_log.size() != cpls) fail("completion handed over while held");
      hold_cpl = 1'b0;
      while (cpl_log.size() < cpls + AsyncTags) @(posedge clk);
      for (int i = cpls; i < cpl_log.size(); i++) begin
        if (cpl_log[i].dst.core != 7 || cpl_log[i].result0 != 64'(7 * 16 + cpl_log[i].slot)) begin
          fail("held completion with the wrong core or result");
        end
      end
      send_result(7, SyncSlot, OP_FETCH_ADD, ST_OK, 64'h7e, 64'h0);
      axi_read_issue(8'h12, page_addr(7, PG_SYNC_STATUS), 2, 1'b0);
      axi_read_wait(8'h12, 2);
      check_status(18, 1'b1, OP_FETCH_ADD, ST_OK, "sync behind a full launch queue");
      if (rbeats[18].pop_front() != 64'h7e) fail("sync result behind a full launch queue");
      rresps[18].delete();
    end

    // Page words beside the launch word: an unused word whose offset differs from the launch
    // word's in the top bit only, and a burst that starts one byte below operand 2, so that its
    // second beat is operand 2 and never the launch word
    begin
      int unsigned cmds_before;
      aln_launch_t word;
      cmds_before = cmd_log[3].size();
      axi_write(page_addr(3, PG_LAUNCH | 12'h800), 64'h1234, 1'b0, resp);
      if (resp != RESP_OKAY) fail("write to the word above the launch word");
      word = '0;
      word.opcode = OP_FETCH_ADD;
      word.wait_budget = 16'd5;
      awaddr <= page_addr(3, PG_OPERAND1 | 12'h007);
      awid <= 8'h10;
      awlen <= 8'd1;
      awprot <= '0;
      awvalid <= 1'b1;
      do @(posedge clk); while (!awready);
      awvalid <= 1'b0;
      wdata   <= 64'h0;
      wstrb   <= 8'h80;
      wlast   <= 1'b0;
      wvalid  <= 1'b1;
      do @(posedge clk); while (!wready);
      wdata <= 64'(word);
      wstrb <= 8'hff;
      wlast <= 1'b1;
      do @(posedge clk); while (!wready);
      wvalid <= 1'b0;
      do @(posedge clk); while (!(bvalid && bready));
      if (bresp != RESP_OKAY) fail("burst below the launch word");
      awlen <= 8'd0;
      repeat (30) @(posedge clk);
      if (cmd_log[3].size() != cmds_before) fail("a write beside the launch word launched");
    end

    // DEQ: a BAD_DESC or MEM_ERROR with pushed set waits for the bytes, a BAD_DESC with pushed
    // clear cancels the expectation
    begin
      int unsigned first;
      int cancels;
      aln_status_e pushed_status[2];
      pushed_status = '{ST_BAD_DESC, ST_MEM_ERROR};
      stage(0, 48'h0001_0000_0100, 64'(WindowBase + 48'h600));
      for (int t = 0; t < 3; t++) begin
        first = cmd_log[0].size();
        launch(0, OP_DEQ, 1'b1, t, 128, resp);
        if (resp != RESP_OKAY) fail("DEQ for the pushed-bytes case refused");
        wait_cmd(0, first + 1);
        cancels = 0;
        foreach (expect_log[i]) cancels += expect_log[i].cancel;
        cpls = cpl_log.size();
        send_result(0, t, OP_DEQ, (t < 2) ? pushed_status[t] : ST_BAD_DESC, 64'h0,
                    (t < 2) ? 64'd64 : 64'd0, t < 2);
        repeat (20) @(posedge clk);
        foreach (expect_log[i]) cancels -= expect_log[i].cancel;
        if (t < 2) begin
          if (cpl_log.size() != cpls || cancels != 0) begin
            fail($sformatf("DEQ with 64 bytes pushed and %s completed before its bytes",
                           pushed_status[t].name()));
          end
          send_expect_done(0, t, 1'b0);
          repeat (20) @(posedge clk);
          if (cpl_log.size() != cpls + 1 || cpl_log[$].status != pushed_status[t]
              || cpl_log[$].result1 != 64'd64) begin
            fail($sformatf("DEQ with 64 bytes pushed and %s after its bytes",
                           pushed_status[t].name()));
          end
        end else if (cpl_log.size() != cpls + 1 || cancels != -1) begin
          fail("BAD_DESC with no bytes pushed did not cancel the expectation");
        end
      end
    end

    // DEQ: MEM_ERROR with both result words 0 and pushed set waits for its bytes, whether they
    // are written 300 cycles after the RESULT (sync) or just after it (async tag 3). With pushed
    // clear it completes at once (async tag 5).
    begin
      int unsigned first;
      int unsigned errors;
      int unsigned slot;
      int cancels;
      stage(0, 48'h0001_0000_0100, 64'(WindowBase + 48'h800));
      for (int t = 0; t < 3; t++) begin
        slot = (t == 0) ? SyncSlot : 2 * t + 1;
        first = cmd_log[0].size();
        launch(0, OP_DEQ, t != 0, (t == 0) ? 0 : slot, 2048, resp);
        if (resp != RESP_OKAY) fail("DEQ for the zero-word MEM_ERROR case refused");
        wait_cmd(0, first + 1);
        if (t == 0) axi_read_issue(8'h0d, page_addr(0, PG_SYNC_STATUS), 1, 1'b0);
        cancels = 0;
        foreach (expect_log[i]) cancels += expect_log[i].cancel;
        cpls = cpl_log.size();
        errors = err_log.size();
        send_result(0, slot, OP_DEQ, ST_MEM_ERROR, 64'h0, 64'h0, t != 2);
        repeat ((t == 0) ? 300 : 2) @(posedge clk);
        if (t == 2) begin
          repeat (20) @(posedge clk);
          foreach (expect_log[i]) cancels -= expect_log[i].cancel;
          if (cpl_log.size() != cpls + 1 || cpl_log[$].status != ST_MEM_ERROR
              || cancels != -1) begin
            fail("MEM_ERROR with pushed clear did not cancel the expectation and complete");
          end
        end else begin
          foreach (expect_log[i]) cancels -= expect_log[i].cancel;
          if (cancels != 0 || cpl_log.size() != cpls || (t == 0 && rbeats[13].size() != 0)) begin
            fail($sformatf("MEM_ERROR with pushed set completed %0d cycles after its RESULT, %s",
                           (t == 0) ? 300 : 2, "before its bytes"));
          end
          send_expect_done(0, slot, 1'b0);
          if (t == 0) begin
            axi_read_wait(8'h0d, 1);
            check_status(13, 1'b1, OP_DEQ, ST_MEM_ERROR, "sync MEM_ERROR with pushed set");
          end else begin
            repeat (20) @(posedge clk);
            if (cpl_log.size() != cpls + 1 || cpl_log[$].status != ST_MEM_ERROR
                || cpl_log[$].result0 != 0 || cpl_log[$].result1 != 0) begin
              fail("async MEM_ERROR with pushed set after its bytes");
            end
          end
        end
        if (err_log.size() != errors) fail("zero-word MEM_ERROR DEQ logged an error");
      end
    end

    // Reads on one ID while a retired entry of that ID is taken again
    same_id_reads(2, 8'h20, 1'b0);
    same_id_reads(3, 8'h21, 1'b1);

    repeat (20) @(posedge clk);
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
