// Two mesh adapters back to back through a link with random delay and credit backpressure
//
// With +link_reset the link alone goes down in mid-traffic, as when the routers on both sides
// reset: flits and credits on it are lost, and both adapters must drop what was cut, return their
// free buffers and carry on. Messages that were in flight may then be missing, so the checkers
// skip forward to the next match, and cut data shows up as beats without strobes followed by an
// empty packet with the error flag. No new command is offered after the link reset, because one
// that was lost keeps its request credit.
module tb_aln_mesh_adapter;
  import aln_pkg::*;

  localparam int unsigned Sides = 2;
  localparam int unsigned Streams = 2;
  localparam int unsigned CmdsPerSlot = 40;
  localparam int unsigned ResultsPerStream = 200;
  localparam int unsigned GrantsPerSide = 200;
  localparam int unsigned DataPerSide = 60;
  localparam int unsigned BadPackets = 12;
  localparam int unsigned GrantFlits = (MsgBodyLsb + $bits(aln_grant_t) + FlitWidth - 1) / FlitWidth;
  localparam int unsigned RateGrants = 6;
  localparam int unsigned RatePackets = 4;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned LaneWidth = $clog2(DataBytes);

  logic                                    clk;
  logic         [Sides-1:0]                rst_n;
  aln_tile_t    [Sides-1:0]                tile_id;

  logic         [Sides-1:0]                tx_valid;
  aln_flit_t    [Sides-1:0]                tx_flit;
  logic         [Sides-1:0][  VcCount-1:0] tx_credit;
  logic         [Sides-1:0]                rx_valid;
  aln_flit_t    [Sides-1:0]                rx_flit;
  logic         [Sides-1:0][  VcCount-1:0] rx_credit;
  logic         [Sides-1:0]                link_up;
  logic         [Sides-1:0]                link_up_in;

  logic         [Sides-1:0][CoreSlots-1:0] fe_cmd_valid;
  aln_cmd_t     [Sides-1:0][CoreSlots-1:0] fe_cmd;
  logic         [Sides-1:0][CoreSlots-1:0] fe_cmd_ready;
  logic         [Sides-1:0]                fe_result_valid;
  aln_result_t  [Sides-1:0]                fe_result;
  logic         [Sides-1:0]                adm_cmd_valid;
  aln_cmd_t     [Sides-1:0]                adm_cmd;
  logic         [Sides-1:0]                adm_credit_valid;
  aln_core_id_t [Sides-1:0]                adm_credit;
  logic         [Sides-1:0]                adm_credit_ready;
  logic         [Sides-1:0][  Streams-1:0] res_valid;
  aln_result_t  [Sides-1:0][  Streams-1:0] res;
  logic         [Sides-1:0][  Streams-1:0] res_ready;
  logic [Sides-1:0] grant_tx_valid, grant_tx_ready;
  aln_grant_t [Sides-1:0] grant_tx;
  logic [Sides-1:0] grant_rx_valid, grant_rx_ready, eng_grant_valid, eng_grant_ready;
  aln_grant_t [Sides-1:0] grant_rx, eng_grant;
  logic [Sides-1:0] dtx_hdr_valid, dtx_hdr_ready, dtx_beat_valid, dtx_beat_ready;
  aln_data_hdr_t  [Sides-1:0] dtx_hdr;
  aln_data_beat_t [Sides-1:0] dtx_beat;
  logic [Sides-1:0] drx_hdr_valid, drx_hdr_ready, drx_beat_valid, drx_beat_ready;
  aln_data_hdr_t  [Sides-1:0] drx_hdr;
  aln_tile_t      [Sides-1:0] drx_src;
  aln_data_beat_t [Sides-1:0] drx_beat;
  logic           [Sides-1:0] err_valid, err_ready;
  aln_err_t       [Sides-1:0] err;

  initial clk = 1'b0;
  always #5 clk = !clk;

  for (genvar i = 0; i < Sides; i++) begin : gen_side
    aln_mesh_adapter u_adapter (
        .clk_i               (clk),
        .rst_ni              (rst_n[i]),
        .tile_id_i           (tile_id[i]),
        .mesh_tx_valid_o     (tx_valid[i]),
        .mesh_tx_flit_o      (tx_flit[i]),
        .mesh_tx_credit_i    (tx_credit[i]),
        .mesh_rx_valid_i     (rx_valid[i]),
        .mesh_rx_flit_i      (rx_flit[i]),
        .mesh_rx_credit_o    (rx_credit[i]),
        .mesh_link_up_o      (link_up[i]),
        .mesh_link_up_i      (link_up_in[i]),
        .fe_cmd_valid_i      (fe_cmd_valid[i]),
        .fe_cmd_i            (fe_cmd[i]),
        .fe_cmd_ready_o      (fe_cmd_ready[i]),
        .fe_result_valid_o   (fe_result_valid[i]),
        .fe_result_o         (fe_result[i]),
        .adm_cmd_valid_o     (adm_cmd_valid[i]),
        .adm_cmd_o           (adm_cmd[i]),
        .adm_credit_valid_i  (adm_credit_valid[i]),
        .adm_credit_i        (adm_credit[i]),
        .adm_credit_ready_o  (adm_credit_ready[i]),
        .adm_result_valid_i  (res_valid[i][0]),
        .adm_result_i        (res[i][0]),
        .adm_result_ready_o  (res_ready[i][0]),
        .ot_result_valid_i   (res_valid[i][1]),
        .ot_result_i         (res[i][1]),
        .ot_result_ready_o   (res_ready[i][1]),
        .grant_tx_valid_i    (grant_tx_valid[i]),
        .grant_tx_i          (grant_tx[i]),
        .grant_tx_ready_o    (grant_tx_ready[i]),
        .grant_rx_valid_o    (grant_rx_valid[i]),
        .grant_rx_o          (grant_rx[i]),
        .grant_rx_ready_i    (grant_rx_ready[i]),
        .eng_grant_valid_o   (eng_grant_valid[i]),
        .eng_grant_o         (eng_grant[i]),
        .eng_grant_ready_i   (eng_grant_ready[i]),
        .data_tx_hdr_valid_i (dtx_hdr_valid[i]),
        .data_tx_hdr_i       (dtx_hdr[i]),
        .data_tx_hdr_ready_o (dtx_hdr_ready[i]),
        .data_tx_beat_valid_i(dtx_beat_valid[i]),
        .data_tx_beat_i      (dtx_beat[i]),
        .data_tx_beat_ready_o(dtx_beat_ready[i]),
        .data_rx_hdr_valid_o (drx_hdr_valid[i]),
        .data_rx_hdr_o       (drx_hdr[i]),
        .data_rx_src_o       (drx_src[i]),
        .data_rx_hdr_ready_i (drx_hdr_ready[i]),
        .data_rx_beat_valid_o(drx_beat_valid[i]),
        .data_rx_beat_o      (drx_beat[i]),
        .data_rx_beat_ready_i(drx_beat_ready[i]),
        .err_valid_o         (err_valid[i]),
        .err_o               (err[i]),
        .err_ready_i         (err_ready[i])
    );
  end

  assign tile_id[0] = aln_tile_t'(0);
  assign tile_id[1] = aln_tile_t'(Tiles - 1);

  // Scoreboards, indexed by source side and destination side
  aln_cmd_t    cmd_expect[Sides][Sides][CoreSlots][$];
  aln_result_t result_expect[Sides][Streams][Sides][$];
  aln_grant_t  grant_expect[Sides][Sides][2][$];
  aln_data_hdr_t  data_hdr_expect[Sides][Sides][$];
  aln_data_beat_t data_beat_expect[Sides][Sides][$];
  // A receiver makes up the missing beats of a cut packet at its own pace, often before the
  // sender has offered the beats they stand for. Those beats are counted here and struck off as
  // the sender offers them, which it does up to the packet's end.
  int unsigned beats_ahead[Sides][Sides];
  aln_core_id_t credit_owed[Sides][$];

  int unsigned cmds_sent[Sides][CoreSlots];
  int unsigned results_sent[Sides][Streams];
  int unsigned grants_sent[Sides];
  int unsigned data_sent[Sides];
  int unsigned received, errors_seen, bad_injected, cuts_made, failures;
  int unsigned cycle;

  // Core slots of each side with a command out on the link, the engine slot included. Only slots
  // 8 to 15 are armed, and results name slots 0 to 7, so an armed slot stays out and may take
  // grants for the whole run.
  bit slot_armed[Sides][CoreSlots][16];

  // Grant bursts of the rate check: grants still to send, their side and core, and the grant
  // sinks' ready held at a fixed value
  int unsigned rate_left[Sides];
  int unsigned rate_dst[Sides];
  int unsigned rate_core[Sides];
  logic rate_hold[Sides];
  logic rate_ready[Sides];
  logic rate_cmd[Sides];

  // Data bursts of the rate check: the data sinks' ready held high, and the cycles in which they
  // took a header meanwhile
  logic data_hold[Sides];
  int unsigned data_hdr_cycles[Sides][$];

  // A stray CREDIT for core slot 0 is only seen as one while that slot's credit is home, so it is
  // injected only then, and the slot sends nothing until it has been logged
  int unsigned core0_out[Sides];
  int unsigned credit_probe_wait[Sides];

  // GRANTs for an idle slot, put on the link by the link model: the second flit of one in Small,
  // and per receiving side the grants injected and the records that name them
  aln_flit_t inject_next[Sides];

  // No command uses the idle slot, so a grant for it always finds the slot idle. With +idle_zero
  // it is slot 0 and the grants for a core name core 0, which is what the command arbiter shows
  // toward the receive side while it picks nothing.
  logic [SlotWidth-1:0] idle_slot;
  logic idle_zero;

  // A DATA packet from side 0 cut the way a router cuts one whose sender's link resets. With
  // +cut_data the first packet of three beats or more after that cycle is ended by a zero flit
  // marked last after its first beat, and its other flits are dropped by the link. With +cut_late
  // its last beat is replaced by a zero flit and a zero flit marked last follows.
  typedef enum int unsigned {
    CutWait,
    CutBeats,
    CutDrop,
    CutDone
  } cut_state_e;
  int unsigned cut_cycle;
  logic cut_late, cut_open, cut_active, cut_close_wait;
  cut_state_e cut_state;
  int unsigned cut_passed, cut_beats, cut_beat_idx;
  aln_data_hdr_t cut_hdr;
  logic inject_next_valid[Sides];
  int unsigned idle_grants[Sides];
  int unsigned idle_logged[Sides];

  // Classes of each direction with a packet partly delivered. Each one open when the link goes
  // down is logged once by its receiver, and with +link_open=N the link goes down only once N
  // classes of one direction are open together, so that their records meet.
  logic class_open[Sides][VcCount];
  int unsigned link_open, link_cuts;

  // Bad packets of every class put on an idle link while the receiver's error log is not ready,
  // and the link credits their flits take from the sender, kept back as the receiver returns them
  aln_flit_t burst_flits[Sides][$];
  int unsigned credit_debt[Sides][VcCount];
  logic err_hold[Sides];
  int unsigned rx_data_src[Sides];
  logic rx_data_busy[Sides];

  // With +stall_cut a bad DATA packet of side 0 is cut by the link reset while its record waits
  // for side 1's log, and the cycles in which side 1 owes the bulk class an abandon but must wait
  // for that record are counted
  logic stall_cut, stall_hold;
  int unsigned stall_cycles;

  aln_data_hdr_t tx_hdr_cur[Sides];
  int unsigned tx_beats_left[Sides];
  int unsigned tx_beat_idx[Sides];

  // Link model state per direction: flits in flight and credits on their way back
  aln_flit_t link_queue[Sides][$];
  int unsigned credit_pending[Sides][VcCount];
  int unsigned hold_percent;

  function automatic int unsigned side_of(aln_tile_t tile);
    return (tile == tile_id[0]) ? 0 : 1;
  endfunction

  function automatic aln_gaddr_t addr_on(int unsigned side);
    aln_gaddr_t addr;
    addr = {$urandom, $urandom};
    addr[HomeTileLsb+:TileWidth] = tile_id[side];
    addr[47:43] = '0;
    return addr;
  endfunction

  function automatic aln_cmd_t random_cmd(int unsigned side, int unsigned slot);
    aln_cmd_t cmd;
    cmd = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    cmd.opcode = aln_opcode_e'(6'h08);
    cmd.handle = addr_on($urandom_range(1));
    cmd.src.tile = tile_id[side];
    cmd.src.core = 4'(slot);
    if (cmd.slot == idle_slot) cmd.slot = 4'hd;
    return cmd;
  endfunction

  function automatic int unsigned most_open();
    int unsigned most;
    most = 0;
    for (int i = 0; i < Sides; i++) begin
      int unsigned open;
      open = 0;
      for (int c = 0; c < VcCount; c++) open += 32'(class_open[i][c]);
      if (open > most) most = open;
    end
    return most;
  endfunction

  function automatic logic [DataBytes-1:0] strb_of(aln_data_hdr_t hdr, int unsigned beat);
    logic [DataBytes-1:0] strb;
    int unsigned last;
    last = 32'(hdr.dst_addr[LaneWidth-1:0]) + 32'(hdr.bytes);
    for (int b = 0; b < DataBytes; b++) begin
      strb[b] = (beat * DataBytes + b >= 32'(hdr.dst_addr[LaneWidth-1:0]))
                && (beat * DataBytes + b < last);
    end
    return strb;
  endfunction

  // Resets released apart, the order from +first_side or the seed, and once more after a reset of
  // both sides in mid-traffic when +mid_reset names its cycle
  int unsigned gap, first_side_arg, mid_reset_cycle, link_reset_cycle;
  logic first_side, no_inject, link_down, lossy;
  int unsigned received_at_link_reset;
  logic [Sides-1:0] rsp_mid;

  task automatic fail(string msg);
    failures++;
    $error("%s", msg);
  endtask

  // Called right after a clock edge: a command offered in the first cycle must be taken
  task automatic first_access(int unsigned side);
    #1;
    fe_cmd_valid[side][0] = 1'b1;
    fe_cmd[side][0] = random_cmd(side, 0);
    cmds_sent[side][0]++;
    @(negedge clk);
    if (!fe_cmd_ready[side][0])
      fail($sformatf("side %0d: first command after reset refused", side));
  endtask

  task automatic release_resets();
    rst_n[first_side] <= 1'b1;
    first_access(first_side);
    repeat (gap) @(posedge clk);
    rst_n[!first_side] <= 1'b1;
    first_access(!first_side);
  endtask

  // The late cut adds a flit, which needs a link credit on its way back to side 0
  function automatic logic cut_hold(aln_flit_t flit);
    return cut_state == CutBeats && cut_late && flit.vc == VC_BULK && flit.last
           && credit_pending[0][VC_BULK] == 0;
  endfunction

  task automatic cut_step(inout aln_flit_t flit, inout logic deliver);
    aln_route_hdr_t route;
    aln_flit_t filler;
    filler = '0;
    filler.vc = VC_BULK;
    route = aln_route_hdr_t'(flit.data[RouteHdrWidth-1:0]);
    unique case (cut_state)
      CutWait: begin
        if (cut_cycle != 0 && cycle >= cut_cycle && !cut_open && route.flits >= 9'd4) begin
          cut_hdr    = aln_data_hdr_t'(flit.data[MsgBodyLsb+:$bits(aln_data_hdr_t)]);
          cut_beats  = 32'(route.flits) - 1;
          cut_passed = 0;
          cut_state  = CutBeats;
        end
      end
      CutBeats: begin
        if (!cut_late && cut_passed == 1) begin
          filler.last = 1'b1;
          flit = filler;
          cut_state = CutDrop;
          cuts_made++;
        end else if (cut_late && flit.last) begin
          flit = filler;
          filler.last = 1'b1;
          inject_next[0] = filler;
          inject_next_valid[0] = 1'b1;
          credit_pending[0][VC_BULK]--;
          cut_state = CutDone;
          cuts_made++;
        end else begin
          cut_passed++;
        end
      end
      CutDrop: begin
        // The rest of the packet is lost with the router, which gives its buffers back
        deliver = 1'b0;
        credit_pending[0][VC_BULK]++;
        if (flit.last) cut_state = CutDone;
      end
      default: ;
    endcase
    if (deliver) cut_open = !flit.last;
  endtask

  // Messages in flight are lost with the reset, so the scoreboards and the link start empty
  task automatic flush();
    for (int i = 0; i < Sides; i++) begin
      for (int j = 0; j < Sides; j++) begin
        for (int s = 0; s < CoreSlots; s++) cmd_expect[i][j][s].delete();
        for (int t = 0; t < Streams; t++) result_expect[i][t][j].delete();
        grant_expect[i][j][0].delete();
        grant_expect[i][j][1].delete();
        data_hdr_expect[i][j].delete();
        data_beat_expect[i][j].delete();
        beats_ahead[i][j] = 0;
      end
      credit_owed[i].delete();
      link_queue[i].delete();
      for (int c = 0; c < VcCount; c++) credit_pending[i][c] = 0;
      rsp_mid[i] = 1'b0;
      for (int c = 0; c < VcCount; c++) class_open[i][c] = 1'b0;
      rx_data_busy[i] = 1'b0;
      tx_beats_left[i] = 0;
    end
  endtask

  // Inputs are offered during reset and nothing may take them
  task automatic check_idle_in_reset();
    for (int i = 0; i < Sides; i++) begin
      fe_cmd_valid[i] = '1;
      adm_credit_valid[i] = 1'b1;
      res_valid[i] = '1;
      grant_tx_valid[i] = 1'b1;
      dtx_hdr_valid[i] = 1'b1;
    end
    #1;
    for (int i = 0; i < Sides; i++) begin
      fe_cmd_valid[i] = '0;
      adm_credit_valid[i] = 1'b0;
      res_valid[i] = '0;
      grant_tx_valid[i] = 1'b0;
      dtx_hdr_valid[i] = 1'b0;
      if (tx_valid[i] || rx_credit[i] != '0 || link_up[i] || fe_result_valid[i] || adm_cmd_valid[i]
          || grant_rx_valid[i] || eng_grant_valid[i] || drx_hdr_valid[i] || drx_beat_valid[i]
          || err_valid[i]) begin
        fail($sformatf("side %0d: output active in reset", i));
      end
      if (fe_cmd_ready[i] != '0 || adm_credit_ready[i] || res_ready[i] != '0 || grant_tx_ready[i]
          || dtx_hdr_ready[i] || dtx_beat_ready[i]) begin
        fail($sformatf("side %0d: input taken in reset", i));
      end
    end
  endtask

  initial begin
    // Resets fall at time zero, so that adapters started from random values see their edge
    rst_n = '1;
    #0 rst_n = '0;
    no_inject = 1'b0;
    if (!$value$plusargs("first_side=%d", first_side_arg)) first_side_arg = $urandom_range(1);
    if (!$value$plusargs("mid_reset=%d", mid_reset_cycle)) mid_reset_cycle = 0;
    if (!$value$plusargs("link_reset=%d", link_reset_cycle)) link_reset_cycle = 0;
    if (!$value$plusargs("cut_data=%d", cut_cycle)) cut_cycle = 0;
    if (!$value$plusargs("link_open=%d", link_open)) link_open = 0;
    cut_late = $test$plusargs("cut_late");
    stall_cut = $test$plusargs("stall_cut");
    idle_zero = $test$plusargs("idle_zero");
    idle_slot = idle_zero ? '0 : 4'he;
    link_down = 1'b0;
    lossy = 1'b0;
    first_side = 1'(first_side_arg);
    gap = $urandom_range(5, 25);
    hold_percent = $urandom_range(10, 60);
    repeat (3) @(posedge clk);
    release_resets();

    if (mid_reset_cycle != 0) begin
      wait (cycle >= mid_reset_cycle);
      no_inject = 1'b1;
      repeat (20) @(posedge clk);
      if (outstanding() == 0 || cycles_done()) fail("mid-traffic reset came after the traffic");
      @(negedge clk);
      rst_n = '0;
      flush();
      repeat (4) begin
        @(negedge clk);
        check_idle_in_reset();
      end
      @(posedge clk);
      release_resets();
      no_inject = 1'b0;
      $display("reset of both sides at cycle %0d, side %0d released first", mid_reset_cycle,
               first_side);
    end

    if (link_reset_cycle != 0) begin
      int unsigned open_wait;
      wait (cycle >= link_reset_cycle);
      @(negedge clk);
      open_wait = 0;
      while (most_open() < link_open && open_wait < 20000) begin
        @(negedge clk);
        open_wait++;
      end
      if (most_open() < link_open) fail($sformatf("never %0d classes open at once", link_open));
      if (stall_cut) cut_behind_record();
      if (outstanding() == 0 || cycles_done()) fail("link reset came after the traffic");
      link_cuts = 0;
      for (int i = 0; i < Sides; i++) begin
        for (int c = 0; c < VcCount; c++) link_cuts += 32'(class_open[i][c]);
      end
      $display("link reset at cycle %0d with %0d packets open", cycle, link_cuts);
      link_down = 1'b1;
      lossy = 1'b1;
      received_at_link_reset = received;
      // The adapters see the fall two cycles late, and the link must still drop what they send
      repeat ($urandom_range(4, 30)) @(negedge clk);
      link_down = 1'b0;
      $display("link down at cycle %0d", link_reset_cycle);
      if (stall_cut) begin
        repeat (200) @(negedge clk);
        err_hold[1] = 1'b0;
        no_inject   = 1'b0;
      end
    end
  end

  // The partner's link-up arrives a few cycles late
  logic [Sides-1:0][3:0] link_up_delay;

  initial begin
    link_up_delay = '0;
    stall_cycles = 0;
    stall_hold = 1'b0;
    cut_state = CutWait;
    cut_open = 1'b0;
    link_cuts = 0;
    for (int i = 0; i < Sides; i++) begin
      for (int c = 0; c < VcCount; c++) class_open[i][c] = 1'b0;
    end
    cut_active = 1'b0;
    cut_close_wait = 1'b0;
    for (int i = 0; i < Sides; i++) begin
      err_hold[i] = 1'b0;
      for (int c = 0; c < VcCount; c++) credit_debt[i][c] = 0;
      inject_next_valid[i] = 1'b0;
      idle_grants[i] = 0;
      idle_logged[i] = 0;
      rate_left[i]  = 0;
      rate_hold[i]  = 1'b0;
      rate_ready[i] = 1'b0;
      data_hold[i]  = 1'b0;
      rate_cmd[i]   = 1'b0;
    end
    rsp_mid = '0;
    rx_valid = '0;
    tx_credit = '0;
  end

  always @(posedge clk) begin
    for (int i = 0; i < Sides; i++) begin
      link_up_delay[i] <= {link_up_delay[i][2:0], link_up[1-i]};
      link_up_in[i] <= link_up_delay[i][3] && !link_down;
    end
  end

  // Link: flits cross with random delay, credits return with random delay
  always @(posedge clk) begin
    for (int dir = 0; dir < Sides; dir++) begin
      int unsigned dst;
      dst = 1 - dir;
      if (link_down) begin
        // A GRANT for an idle slot that loses its second flit here is logged as a packet cut by
        // the link reset, which the count of open packets already covers
        if (inject_next_valid[dir] && inject_next[dir].vc == VC_RSP) begin
          bad_injected--;
          idle_grants[dst]--;
        end
        inject_next_valid[dir] = 1'b0;
        for (int c = 0; c < VcCount; c++) class_open[dir][c] = 1'b0;
        link_queue[dir].delete();
        for (int c = 0; c < VcCount; c++) credit_pending[dir][c] = 0;
        rsp_mid[dir] <= 1'b0;
        rx_valid[dst] <= 1'b0;
        tx_credit[dir] <= '0;
        continue;
      end
      if (tx_valid[dir]) begin
        link_queue[dir].push_back(tx_flit[dir]);
      end
      rx_valid[dst] <= 1'b0;
      if (inject_next_valid[dir]) begin
        rx_valid[dst] <= 1'b1;
        rx_flit[dst]  <= inject_next[dir];
        class_open[dir][inject_next[dir].vc] = !inject_next[dir].last;
        inject_next_valid[dir] = 1'b0;
      end else if (burst_flits[dir].size() != 0) begin
        rx_valid[dst] <= 1'b1;
        rx_flit[dst]  <= burst_flits[dir].pop_front();
      end else if (link_queue[dir].size() != 0 && $urandom_range(99) >= hold_percent
                   && !(dir == 0 && cut_hold(link_queue[dir][0]))) begin
        aln_flit_t flit;
        logic deliver;
        flit = link_queue[dir].pop_front();
        deliver = 1'b1;
        if (dir == 0 && flit.vc == VC_BULK) begin
          cut_step(flit, deliver);
        end
        rx_valid[dst] <= deliver;
        rx_flit[dst]  <= flit;
        if (deliver) class_open[dir][flit.vc] = !flit.last;
        if (flit.vc == VC_RSP) begin
          aln_route_hdr_t route;
          route = aln_route_hdr_t'(flit.data[RouteHdrWidth-1:0]);
          rsp_mid[dir] <= !flit.last;
          if (!rsp_mid[dir] && route.msg == MSG_CREDIT
              && flit.data[MsgBodyLsb] && core0_out[dst] != 0) begin
            core0_out[dst]--;
          end
        end
      end else if (bad_injected < BadPackets && cycle > 200 && $urandom_range(
              40
          ) == 0 && credit_pending[dir][VC_RSP] != 0 && !rsp_mid[dir] && rst_n == '1 &&
              !no_inject) begin
        aln_route_hdr_t route;
        aln_flit_t flit;
        aln_credit_t credit;
        route = '0;
        route.flits = 9'd1;
        route.msg = (bad_injected % 2 == 0) ? aln_msg_e'(3'd7) : MSG_CMD;
        route.src_tile = tile_id[dir];
        route.dst_tile = tile_id[dst];
        flit.data = FlitWidth'(route);
        flit.last = 1'b1;
        flit.vc = VC_RSP;
        // Every third one is a CREDIT for a credit that is already home, which only a run
        // without resets can be sure of until it lands
        if (bad_injected % 3 == 2 && mid_reset_cycle == 0 && link_reset_cycle == 0
            && core0_out[dst] == 0 && !fe_cmd_valid[dst][0]) begin
          route.msg = MSG_CREDIT;
          credit.tile = tile_id[dir];
          credit.cores = CoreSlots'(1);
          flit.data = FlitWidth'({credit, 6'b0, route});
          credit_probe_wait[dst] = 32;
        end else if (bad_injected % 4 == 3 && credit_pending[dir][VC_RSP] >= GrantFlits) begin
          // A GRANT for the idle slot of the engine or of a core
          aln_grant_t grant;
          logic [2*FlitWidth-1:0] packet;
          grant = {$urandom, $urandom, $urandom, $urandom, $urandom};
          grant.dst.tile = tile_id[dst];
          grant.dst.core = (bad_injected % 8 == 3) ? 4'(EngineSlot)
                           : idle_zero ? '0 : 4'($urandom_range(LocalCores - 1));
          grant.slot = idle_slot;
          route.msg = MSG_GRANT;
          route.flits = 9'(GrantFlits);
          packet = (2 * FlitWidth)'({grant, 6'b0, route});
          flit.data = packet[FlitWidth-1:0];
          if (GrantFlits > 1) begin
            flit.last = 1'b0;
            inject_next[dir].data = packet[FlitWidth+:FlitWidth];
            inject_next[dir].last = 1'b1;
            inject_next[dir].vc = VC_RSP;
            inject_next_valid[dir] = 1'b1;
          end
          credit_pending[dir][VC_RSP] -= GrantFlits - 1;
          idle_grants[dst]++;
        end
        // An injected packet spends a credit that the sender would otherwise get back
        credit_pending[dir][VC_RSP]--;
        bad_injected++;
        rx_valid[dst] <= 1'b1;
        rx_flit[dst]  <= flit;
        class_open[dir][VC_RSP] = !flit.last;
      end
      if (credit_probe_wait[dst] != 0) begin
        credit_probe_wait[dst]--;
      end
      for (int c = 0; c < VcCount; c++) begin
        if (rx_credit[dst][c] && credit_debt[dir][c] != 0) begin
          credit_debt[dir][c]--;
        end else if (rx_credit[dst][c]) begin
          credit_pending[dir][c]++;
        end
        tx_credit[dir][c] <= 1'b0;
        // The last response credits, enough for a GRANT, stay back while bad packets are still
        // to be injected, so that even a fast link leaves room for them. One bulk credit of side 0
        // stays back while a late cut is due, because its extra flit waits at the head of the link
        // for one and would otherwise block the link once every credit had gone home.
        if (credit_pending[dir][c] != 0 && $urandom_range(
                99
            ) >= hold_percent && !(c == VC_RSP && credit_pending[dir][c] <= GrantFlits &&
                                   bad_injected < BadPackets && cycle > 200)
            && !(stall_hold && dir == 0 && c != VC_REQ && credit_pending[dir][c] == 1)
            && !(dir == 0 && c == VC_BULK && cut_late && cut_state == CutBeats
                 && credit_pending[dir][c] == 1)) begin
          tx_credit[dir][c] <= 1'b1;
          credit_pending[dir][c]--;
        end
      end
    end
  end

  // Traffic sources and sinks of each side
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int i = 0; i < Sides; i++) begin
      if (!rst_n[i]) begin
        fe_cmd_valid[i]     <= '0;
        adm_credit_valid[i] <= 1'b0;
        res_valid[i]        <= '0;
        grant_tx_valid[i]   <= 1'b0;
        dtx_hdr_valid[i]    <= 1'b0;
        dtx_beat_valid[i]   <= 1'b0;
        grant_rx_ready[i]   <= 1'b0;
        eng_grant_ready[i]  <= 1'b0;
        drx_hdr_ready[i]    <= 1'b0;
        drx_beat_ready[i]   <= 1'b0;
        err_ready[i]        <= 1'b0;
        for (int c = 0; c < CoreSlots; c++) begin
          for (int n = 0; n < 16; n++) slot_armed[i][c][n] = 1'b0;
        end
      end else begin
        // Commands
        for (int s = 0; s < CoreSlots; s++) begin
          if (fe_cmd_valid[i][s] && fe_cmd_ready[i][s]) begin
            cmd_expect[i][side_of(home_of(fe_cmd[i][s].handle))][s].push_back(fe_cmd[i][s]);
            if (side_of(home_of(fe_cmd[i][s].handle)) != i && fe_cmd[i][s].slot[3]) begin
              slot_armed[i][s][fe_cmd[i][s].slot] = 1'b1;
            end
            if (side_of(home_of(fe_cmd[i][s].handle)) != i && s == 0) begin
              core0_out[i]++;
            end
            fe_cmd_valid[i][s] <= 1'b0;
          end
          if ((!fe_cmd_valid[i][s] || fe_cmd_ready[i][s]) && cmds_sent[i][s] < CmdsPerSlot && !lossy
              && !(s == 0 && credit_probe_wait[i] != 0)
              && $urandom_range(
                  3
              ) == 0) begin
            fe_cmd_valid[i][s] <= 1'b1;
            fe_cmd[i][s]       <= random_cmd(i, s);
            cmds_sent[i][s]++;
          end else if (s == EngineSlot && rate_cmd[i] && !fe_cmd_valid[i][s]) begin
            // An engine command to the other side, so that the engine slot may take grants
            aln_cmd_t cmd;
            cmd = random_cmd(i, s);
            cmd.handle = addr_on(1 - i);
            cmd.slot = 4'hf;
            fe_cmd_valid[i][s] <= 1'b1;
            fe_cmd[i][s]       <= cmd;
            rate_cmd[i] = 1'b0;
          end
        end

        // Admission: check arrivals and return their credits in random order
        if (adm_cmd_valid[i]) begin
          int unsigned src;
          src = side_of(adm_cmd[i].src.tile);
          if (lossy) begin
            while (cmd_expect[src][i][adm_cmd[i].src.core].size() > 1
                   && cmd_expect[src][i][adm_cmd[i].src.core][0] != adm_cmd[i]) begin
              void'(cmd_expect[src][i][adm_cmd[i].src.core].pop_front());
            end
          end
          if (cmd_expect[src][i][adm_cmd[i].src.core].size() == 0) begin
            failures++;
            $error("side %0d: unexpected command from %0d", i, src);
          end else if (cmd_expect[src][i][adm_cmd[i].src.core].pop_front() != adm_cmd[i]) begin
            failures++;
            $error("side %0d: command mismatch from %0d slot %0d", i, src, adm_cmd[i].src.core);
          end
          received++;
          credit_owed[i].push_back(adm_cmd[i].src);
        end
        if (adm_credit_valid[i] && adm_credit_ready[i]) begin
          adm_credit_valid[i] <= 1'b0;
        end
        if ((!adm_credit_valid[i] || adm_credit_ready[i]) && credit_owed[i].size() != 0
            && $urandom_range(
                2
            ) == 0) begin
          int unsigned pick;
          pick = $urandom_range(credit_owed[i].size() - 1);
          adm_credit_valid[i] <= 1'b1;
          adm_credit[i]       <= credit_owed[i][pick];
          credit_owed[i].delete(pick);
        end

        // Results from admission and the ordering table
        for (int t = 0; t < Streams; t++) begin
          if (res_valid[i][t] && res_ready[i][t]) begin
            result_expect[i][t][side_of(res[i][t].dst.tile)].push_back(res[i][t]);
            res_valid[i][t] <= 1'b0;
          end
          if ((!res_valid[i][t] || res_ready[i][t]) && results_sent[i][t] < ResultsPerStream
              && $urandom_range(
                  3
              ) == 0) begin
            aln_result_t result;
            result = {$urandom, $urandom, $urandom, $urandom, $urandom};
            result.dst.tile = tile_id[$urandom_range(1)];
            result.dst.core = 4'($urandom_range(CoreSlots - 1));
            result.slot[3] = 1'b0;
            result.result0[63:56] = 8'(i * Streams + t);
            res_valid[i][t] <= 1'b1;
            res[i][t]       <= result;
            results_sent[i][t]++;
          end
        end

        // Grants sent by the mover
        if (grant_tx_valid[i] && grant_tx_ready[i]) begin
          int unsigned eng;
          eng = 32'(32'(grant_tx[i].dst.core) == EngineSlot);
          grant_expect[i][side_of(grant_tx[i].dst.tile)][eng].push_back(grant_tx[i]);
          grant_tx_valid[i] <= 1'b0;
        end
        if ((!grant_tx_valid[i] || grant_tx_ready[i]) && (rate_left[i] != 0
            || (grants_sent[i] < GrantsPerSide && $urandom_range(
                3
            ) == 0))) begin
          aln_grant_t grant;
          bit held, rate;
          grant = {$urandom, $urandom, $urandom, $urandom, $urandom};
          grant.dst.tile = tile_id[$urandom_range(1)];
          grant.dst.core = 4'($urandom_range(CoreSlots - 1));
          held = 1'b0;
          rate = rate_left[i] != 0;
          if (rate) begin
            grant.dst.tile = tile_id[rate_dst[i]];
            grant.dst.core = 4'(rate_core[i]);
            grant.slot = 4'hf;
            rate_left[i]--;
          end else if (side_of(grant.dst.tile) != i) begin
            // A grant to the other side names an armed slot of its core, and waits for one
            int unsigned armed[$];
            armed.delete();
            for (int n = 0; n < 16; n++) begin
              if (slot_armed[1-i][grant.dst.core][n]) armed.push_back(n);
            end
            if (armed.size() == 0) begin
              held = 1'b1;
            end else begin
              grant.slot = 4'(armed[$urandom_range(armed.size() - 1)]);
            end
          end
          grant.xfer_id[8] = 1'(i);
          if (!held) begin
            grant_tx_valid[i] <= 1'b1;
            grant_tx[i]       <= grant;
            if (!rate) grants_sent[i]++;
          end
        end

        // Data sent by the mover, header then beats
        if (dtx_hdr_valid[i] && dtx_hdr_ready[i]) begin
          dtx_hdr_valid[i] <= 1'b0;
        end
        if (dtx_beat_valid[i] && dtx_beat_ready[i]) begin
          dtx_beat_valid[i] <= 1'b0;
        end
        if (!(dtx_hdr_valid[i] && !dtx_hdr_ready[i]) && !(dtx_beat_valid[i] && !dtx_beat_ready[i])
            && $urandom_range(
                1
            ) == 0) begin
          if (tx_beats_left[i] != 0) begin
            aln_data_beat_t beat;
            int unsigned dst;
            beat.data = {
              $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
            };
            beat.strb = strb_of(tx_hdr_cur[i], tx_beat_idx[i]);
            beat.last = tx_beats_left[i] == 1;
            dtx_beat_valid[i] <= 1'b1;
            dtx_beat[i]       <= beat;
            dst = side_of(home_of(tx_hdr_cur[i].dst_addr));
            if (beats_ahead[i][dst] != 0) begin
              beats_ahead[i][dst]--;
            end else begin
              data_beat_expect[i][dst].push_back(beat);
            end
            tx_beats_left[i]--;
            tx_beat_idx[i]++;
          end else if (data_sent[i] < DataPerSide && !dtx_hdr_valid[i]) begin
            aln_data_hdr_t hdr;
            logic [95:0]   noise;
            int unsigned   beats;
            noise = {$urandom, $urandom, $urandom};
            hdr = '0;
            hdr.total = XferLenWidth'(noise[12:0]);
            hdr.error = noise[13];
            hdr.last = noise[14];
            hdr.dst_addr = noise[72:25];
            hdr.xfer_id = noise[81:73];
            hdr.kind = aln_xfer_kind_e'(noise[83:82]);
            hdr.dst_addr[GlobalAddrWidth-1:HomeTileLsb] = '0;
            hdr.dst_addr[HomeTileLsb+:TileWidth] = tile_id[$urandom_range(1)];
            hdr.bytes = ($urandom_range(7) == 0) ? 10'd0 : 10'($urandom_range(1, MaxChunkBytes));
            hdr.xfer_id[8] = 1'(i);
            beats = (32'(hdr.dst_addr[LaneWidth-1:0]) + 32'(hdr.bytes) + DataBytes - 1) / DataBytes;
            dtx_hdr_valid[i] <= 1'b1;
            dtx_hdr[i]       <= hdr;
            tx_hdr_cur[i]    <= hdr;
            tx_beats_left[i] <= beats;
            tx_beat_idx[i]   <= 0;
            data_hdr_expect[i][side_of(home_of(hdr.dst_addr))].push_back(hdr);
            if (beats_ahead[i][side_of(home_of(hdr.dst_addr))] != 0) begin
              fail($sformatf("side %0d: %0d beats made up beyond the cut packet's end", 1 - i,
                             beats_ahead[i][side_of(home_of(hdr.dst_addr))]));
            end
            data_sent[i]++;
          end
        end

        // Grant and data sinks with random backpressure
        grant_rx_ready[i]  <= rate_hold[i] ? rate_ready[i] : $urandom_range(2) != 0;
        eng_grant_ready[i] <= rate_hold[i] ? rate_ready[i] : $urandom_range(3) == 0;
        drx_hdr_ready[i]   <= ($urandom_range(2) != 0) || data_hold[i];
        drx_beat_ready[i]  <= ($urandom_range(3) != 0) || data_hold[i];
        err_ready[i]       <= !err_hold[i] && $urandom_range(3) != 0;
      end
    end
  end

  // Checkers at the receiving side
  always @(posedge clk) begin
    for (int i = 0; i < Sides; i++) begin
      if (rst_n[i]) begin
        if (fe_result_valid[i]) begin
          int unsigned key, src, stream;
          key = 32'(fe_result[i].result0[63:56]);
          src = key / Streams;
          stream = key % Streams;
          if (lossy) begin
            while (result_expect[src][stream][i].size() > 1
                   && result_expect[src][stream][i][0] != fe_result[i]) begin
              void'(result_expect[src][stream][i].pop_front());
            end
          end
          if (result_expect[src][stream][i].size() == 0) begin
            failures++;
            $error("side %0d: unexpected result", i);
          end else if (result_expect[src][stream][i].pop_front() != fe_result[i]) begin
            failures++;
            $error("side %0d: result mismatch from %0d stream %0d", i, src, stream);
          end
          received++;
        end
        if (grant_rx_valid[i] && grant_rx_ready[i]) begin
          check_grant(i, grant_rx[i], 0);
        end
        if (eng_grant_valid[i] && eng_grant_ready[i]) begin
          check_grant(i, eng_grant[i], 1);
        end
        if (drx_hdr_valid[i] && drx_hdr_ready[i]) begin
          int unsigned src;
          if (data_hold[i]) data_hdr_cycles[i].push_back(cycle);
          src = 32'(drx_hdr[i].xfer_id[8]);
          if (drx_src[i] != tile_id[src]) begin
            failures++;
            $error("side %0d: data header from tile %0d, sent by tile %0d", i, drx_src[i],
                   tile_id[src]);
          end
          if (rx_data_busy[i]) begin
            failures++;
            $error("side %0d: data header inside a packet", i);
          end
          if (lossy) skip_data(src, i, drx_hdr[i]);
          if (i == 1 && cut_close_wait) begin
            // The empty packet with the error flag that closes the cut packet
            if (drx_hdr[i] != closing_hdr(cut_hdr)) begin
              fail("side 1: the cut data packet is not closed by an empty packet with the error flag");
            end
            cut_close_wait = 1'b0;
          end else if (lossy && drx_hdr[i].bytes == '0 && drx_hdr[i].error && !drx_hdr[i].last
              && drx_hdr[i].dst_addr[LaneWidth-1:0] == '0
              && (data_hdr_expect[src][i].size() == 0 || data_hdr_expect[src][i][0] != drx_hdr[i])) begin
            // The empty packet that closes a transfer cut by the link reset
            padded_closed++;
          end else if (data_hdr_expect[src][i].size() == 0) begin
            failures++;
            $error("side %0d: unexpected data header", i);
          end else if (data_hdr_expect[src][i].pop_front() != drx_hdr[i]) begin
            failures++;
            $error("side %0d: data header mismatch from %0d", i, src);
          end
          if (i == 1 && cut_state != CutWait && !cut_active && drx_hdr[i] == cut_hdr) begin
            cut_active   = 1'b1;
            cut_beat_idx = 0;
          end
          rx_data_src[i]  = src;
          rx_data_busy[i] = (32'(drx_hdr[i].dst_addr[LaneWidth-1:0]) + 32'(drx_hdr[i].bytes)) != 0;
          received++;
        end
        if (drx_beat_valid[i] && drx_beat_ready[i]) begin
          logic cut_beat, made_up;
          cut_beat = i == 1 && cut_active && (cut_late ? cut_beat_idx == cut_beats - 1
                                                       : cut_beat_idx >= 1);
          made_up = cut_beat || (lossy && drx_beat[i].strb == '0);
          if (!rx_data_busy[i] || (data_beat_expect[rx_data_src[i]][i].size() == 0 && !made_up))
          begin
            failures++;
            $error("side %0d: unexpected data beat", i);
          end else begin
            // Beats from the zero flit on are passed with no byte enabled
            if (cut_beat && (drx_beat[i].strb != '0
                             || drx_beat[i].last != (cut_beat_idx == cut_beats - 1))) begin
              fail($sformatf("side 1: beat %0d of the cut packet has strobes %h last %0d",
                             cut_beat_idx, drx_beat[i].strb, drx_beat[i].last));
            end
            if (data_beat_expect[rx_data_src[i]][i].size() == 0) begin
              beats_ahead[rx_data_src[i]][i]++;
              if (!cut_beat) padded_beats++;
            end else if (cut_beat) begin
              void'(data_beat_expect[rx_data_src[i]][i].pop_front());
            end else if (lossy && drx_beat[i].strb == '0
                         && data_beat_expect[rx_data_src[i]][i][0] != drx_beat[i]) begin
              void'(data_beat_expect[rx_data_src[i]][i].pop_front());
              padded_beats++;
            end else if (data_beat_expect[rx_data_src[i]][i].pop_front() != drx_beat[i]) begin
              failures++;
              $error("side %0d: data beat mismatch from %0d", i, rx_data_src[i]);
            end
          end
          if (i == 1 && cut_active) begin
            cut_beat_idx++;
            if (drx_beat[i].last) begin
              cut_active     = 1'b0;
              cut_close_wait = 1'b1;
            end
          end
          if (drx_beat[i].last) begin
            rx_data_busy[i] = 1'b0;
          end
        end
        if (err_valid[i]) begin
          if (err[i].code != ERR_BAD_PACKET) begin
            failures++;
            $error("side %0d: wrong error code", i);
          end
          // Only a grant for an idle slot is logged with this tile as its source
          if (err[i].src.tile == tile_id[i]) begin
            if (err[i].addr != '0 || err[i].opcode != (32'(err[i].src.core) == EngineSlot
                                                       ? OP_GRAPH_RECV : OP_ENQ)) begin
              fail($sformatf("side %0d: record of a grant for an idle slot core %0d opcode %h address %h",
                             i, err[i].src.core, err[i].opcode, err[i].addr));
            end
            idle_logged[i]++;
          end
          errors_seen++;
        end
      end
    end
  end

  int unsigned padded_beats, padded_closed;

  function automatic aln_data_hdr_t closing_hdr(aln_data_hdr_t hdr);
    aln_data_hdr_t closing;
    closing = hdr;
    closing.bytes = '0;
    closing.error = 1'b1;
    closing.last = 1'b0;
    closing.dst_addr[LaneWidth-1:0] = '0;
    return closing;
  endfunction

  // Packets lost with the link are skipped, each header with its beats
  function automatic int unsigned beats_of(aln_data_hdr_t hdr);
    return (32'(hdr.dst_addr[LaneWidth-1:0]) + 32'(hdr.bytes) + DataBytes - 1) / DataBytes;
  endfunction

  task automatic skip_data(int unsigned src, int unsigned side, aln_data_hdr_t hdr);
    int found;
    found = -1;
    foreach (data_hdr_expect[src][side][k]) begin
      if (found < 0 && data_hdr_expect[src][side][k] == hdr) found = k;
    end
    for (int k = 0; k < found; k++) begin
      aln_data_hdr_t lost;
      lost = data_hdr_expect[src][side].pop_front();
      for (int b = 0; b < beats_of(lost); b++) void'(data_beat_expect[src][side].pop_front());
    end
  endtask

  task automatic check_grant(int unsigned side, aln_grant_t grant, int unsigned eng);
    int unsigned src;
    src = 32'(grant.xfer_id[8]);
    if (lossy) begin
      while (grant_expect[src][side][eng].size() > 1 && grant_expect[src][side][eng][0] != grant) begin
        void'(grant_expect[src][side][eng].pop_front());
      end
    end
    if (grant_expect[src][side][eng].size() == 0) begin
      failures++;
      $error("side %0d: unexpected grant", side);
    end else if (grant_expect[src][side][eng].pop_front() != grant) begin
      failures++;
      $error("side %0d: grant mismatch from %0d", side, src);
    end
    received++;
  endtask

  // Grant rate. The graph unit and the mover each take one grant per cycle while they are ready,
  // which is the rate at which one-flit grants arrive on the link, so a burst of back-to-back
  // grants must leave its output register in consecutive cycles. A burst over the link first
  // fills the receiving side's grant buffer while its sink is not ready.
  task automatic grant_burst(int unsigned src, int unsigned dst, int unsigned core);
    int unsigned taken, first, last, waited;
    string label;
    label = $sformatf("grant burst from side %0d to side %0d core %0d", src, dst, core);
    first = 0;
    last = 0;
    if (src != dst) begin
      rate_cmd[dst] = 1'b1;
      waited = 0;
      while (!slot_armed[dst][core][15] && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!slot_armed[dst][core][15]) begin
        fail($sformatf("%s: the slot's command did not leave", label));
        return;
      end
    end
    rate_hold[dst]  = 1'b1;
    rate_ready[dst] = src == dst;
    repeat (2) @(negedge clk);
    rate_dst[src]  = dst;
    rate_core[src] = core;
    rate_left[src] = RateGrants;
    if (src != dst) begin
      wait (rate_left[src] == 0 && !grant_tx_valid[src]);
      repeat (300) @(negedge clk);
      rate_ready[dst] = 1'b1;
    end
    taken  = 0;
    waited = 0;
    while (taken < RateGrants && waited < 1000) begin
      @(negedge clk);
      waited++;
      if (core == EngineSlot ? eng_grant_valid[dst] && eng_grant_ready[dst]
                             : grant_rx_valid[dst] && grant_rx_ready[dst]) begin
        if (taken == 0) first = waited;
        last = waited;
        taken++;
      end
    end
    if (taken < RateGrants) begin
      fail($sformatf("%s: %0d of %0d grants taken", label, taken, RateGrants));
    end else if (last - first + 1 != RateGrants) begin
      fail($sformatf("%s: %0d grants took %0d cycles", label, RateGrants, last - first + 1));
    end else begin
      $display("%s: %0d grants in %0d cycles", label, RateGrants, last - first + 1);
    end
    rate_hold[dst] = 1'b0;
  endtask

  // Data rate. Back-to-back DATA packets of 512 bytes from the link must reach a sink that is
  // always ready at the link's pace, one header every beats + 1 cycles, so the first beat has to
  // pass in the cycle its header is taken. The link model puts the packets on an idle link and
  // keeps back the credits that their flits take from the sender.
  task automatic data_burst(int unsigned dir);
    int unsigned dst, beats, waited;
    string label;
    dst = 1 - dir;
    label = $sformatf("data burst from side %0d to side %0d", dir, dst);
    beats = MaxChunkBytes / DataBytes;
    data_hold[dst] = 1'b1;
    data_hdr_cycles[dst].delete();
    repeat (4) @(negedge clk);
    for (int p = 0; p < RatePackets; p++) begin
      aln_route_hdr_t route;
      aln_data_hdr_t hdr;
      aln_flit_t flit;
      hdr = '0;
      hdr.kind = XFER_ENQ;
      hdr.xfer_id = 9'(p);
      hdr.xfer_id[8] = 1'(dir);
      hdr.dst_addr[HomeTileLsb+:TileWidth] = tile_id[dst];
      hdr.dst_addr[MemAddrWidth-1:0] = MemAddrWidth'(p * MaxChunkBytes);
      hdr.bytes = ChunkLenWidth'(MaxChunkBytes);
      hdr.total = XferLenWidth'(RatePackets * MaxChunkBytes);
      hdr.last = p == RatePackets - 1;
      route = '0;
      route.src_tile = tile_id[dir];
      route.dst_tile = tile_id[dst];
      route.flits = 9'(beats + 1);
      route.msg = MSG_DATA;
      flit = '0;
      flit.vc = VC_BULK;
      flit.data = FlitWidth'({hdr, 6'b0, route});
      burst_flits[dir].push_back(flit);
      data_hdr_expect[dir][dst].push_back(hdr);
      for (int b = 0; b < beats; b++) begin
        aln_data_beat_t beat;
        beat.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        beat.strb = '1;
        beat.last = b == beats - 1;
        flit.data = beat.data;
        flit.last = beat.last;
        burst_flits[dir].push_back(flit);
        data_beat_expect[dir][dst].push_back(beat);
      end
      credit_debt[dir][VC_BULK] += beats + 1;
    end
    waited = 0;
    while ((data_beat_expect[dir][dst].size() != 0 || burst_flits[dir].size() != 0)
           && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (data_beat_expect[dir][dst].size() != 0) begin
      fail($sformatf("%s: %0d beats not delivered", label, data_beat_expect[dir][dst].size()));
    end else if (data_hdr_cycles[dst].size() != RatePackets) begin
      fail($sformatf("%s: %0d headers taken", label, data_hdr_cycles[dst].size()));
    end else begin
      for (int p = 1; p < RatePackets; p++) begin
        if (data_hdr_cycles[dst][p] - data_hdr_cycles[dst][p-1] != beats + 1) begin
          fail($sformatf("%s: header %0d taken %0d cycles after the one before, not %0d", label,
                         p, data_hdr_cycles[dst][p] - data_hdr_cycles[dst][p-1], beats + 1));
        end
      end
      $display("%s: %0d packets of %0d beats, headers %0d cycles apart", label, RatePackets,
               beats, data_hdr_cycles[dst][1] - data_hdr_cycles[dst][0]);
    end
    data_hold[dst] = 1'b0;
  endtask

  // A command or CREDIT lost with the link keeps its request credit away, so the bursts over the
  // link, which need an engine command out, run only without a link reset
  task automatic grant_rates();
    for (int i = 0; i < Sides; i++) begin
      grant_burst(i, i, EngineSlot);
      grant_burst(i, i, 0);
    end
    if (!lossy) begin
      grant_burst(1, 0, EngineSlot);
      grant_burst(0, 1, EngineSlot);
    end
  endtask

  // Side 1's log is held not ready, a bad one-flit response fills its output register, and the
  // head of a three-flit DATA packet addressed to its own sender is the last flit before the link
  // goes down. Side 1 drops that packet and logs it from its head, and once the flits from before
  // the reset are gone it must give the packet up without a second record, whenever the log takes
  // the first one.
  task automatic cut_behind_record();
    aln_route_hdr_t route;
    aln_flit_t flit;
    int unsigned waited;
    // Injection stops here until side 1's log is released, and every packet already injected is
    // logged first. A second waiting record would stop side 1's response class, and an injection
    // could spend the response credit kept back below.
    no_inject = 1'b1;
    waited = 0;
    while (errors_seen != bad_injected && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (waited == 5000) begin
      fail("bad packets injected before the cut packet were never logged");
      return;
    end
    err_hold[1] = 1'b1;
    // One response and one bulk credit of side 0 are kept back for the two flits
    stall_hold  = 1'b1;
    repeat (4) @(negedge clk);
    waited = 0;
    while ((class_open[0][VC_BULK] || class_open[0][VC_RSP] || rsp_mid[0] || inject_next_valid[0]
            || credit_pending[0][VC_BULK] == 0 || credit_pending[0][VC_RSP] == 0)
           && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    stall_hold = 1'b0;
    if (waited == 5000) begin
      fail("side 0 never had both classes closed and a credit of each for the cut packet");
      return;
    end
    route = '0;
    route.src_tile = tile_id[0];
    route.dst_tile = tile_id[1];
    route.flits = 9'd1;
    route.msg = aln_msg_e'(3'd7);
    flit = '0;
    flit.last = 1'b1;
    flit.vc = VC_RSP;
    flit.data = FlitWidth'(route);
    burst_flits[0].push_back(flit);
    route.dst_tile = tile_id[0];
    route.flits = 9'd3;
    route.msg = MSG_DATA;
    flit.last = 1'b0;
    flit.vc = VC_BULK;
    flit.data = FlitWidth'(route);
    burst_flits[0].push_back(flit);
    credit_pending[0][VC_RSP]--;
    credit_pending[0][VC_BULK]--;
    bad_injected += 2;
    wait (burst_flits[0].size() == 0);
    @(negedge clk);
  endtask

  always @(posedge clk) begin
    if (stall_cut && gen_side[1].u_adapter.u_rx.abandon_due[VC_BULK]
        && gen_side[1].u_adapter.u_rx.rec_waiting[VC_BULK]) begin
      stall_cycles++;
    end
  end

  // While a record waits for the log, its class must take no further packet, and duplicate
  // CREDITs beyond the two that fit behind the output register must wait, so every one of these
  // is logged once the log is ready again. Duplicates are
  // sure only where every request credit is home, which a link reset does not leave.
  task automatic record_burst(int unsigned dir);
    int unsigned dst;
    aln_route_hdr_t route;
    aln_credit_t credit;
    aln_flit_t flit;
    dst = 1 - dir;
    err_hold[dst] = 1'b1;
    repeat (4) @(negedge clk);
    route = '0;
    route.src_tile = tile_id[dir];
    route.dst_tile = tile_id[dst];
    route.flits = 9'd1;
    flit = '0;
    flit.last = 1'b1;
    for (int k = 0; k < 10; k++) begin
      if (k < 4 && lossy) continue;
      if (k < 4) begin
        route.msg = MSG_CREDIT;
        credit.tile = tile_id[dir];
        credit.cores = CoreSlots'(1);
        flit.data = FlitWidth'({credit, 6'b0, route});
        flit.vc = VC_RSP;
      end else if (k < 6) begin
        route.msg = aln_msg_e'(3'd7);
        flit.data = FlitWidth'(route);
        flit.vc = VC_RSP;
      end else if (k < 8) begin
        route.msg = MSG_CMD;
        flit.data = FlitWidth'(route);
        flit.vc = VC_REQ;
      end else begin
        // A DATA head addressed to the sending tile itself
        route.msg = MSG_DATA;
        route.dst_tile = tile_id[dir];
        flit.data = FlitWidth'(route);
        flit.vc = VC_BULK;
      end
      burst_flits[dir].push_back(flit);
      credit_debt[dir][flit.vc]++;
      bad_injected++;
    end
    wait (burst_flits[dir].size() == 0);
    repeat (100) @(negedge clk);
    err_hold[dst] = 1'b0;
    repeat (200) @(negedge clk);
  endtask

  // End of test: every message delivered and every credit back home
  function automatic int unsigned outstanding();
    int unsigned count;
    count = 0;
    for (int i = 0; i < Sides; i++) begin
      for (int j = 0; j < Sides; j++) begin
        for (int s = 0; s < CoreSlots; s++) count += cmd_expect[i][j][s].size();
        for (int t = 0; t < Streams; t++) count += result_expect[i][t][j].size();
        count += grant_expect[i][j][0].size() + grant_expect[i][j][1].size();
        count += data_hdr_expect[i][j].size() + data_beat_expect[i][j].size();
      end
      // A command whose request credit was lost with the link can never leave
      count += credit_owed[i].size() + 32'(adm_credit_valid[i]) + 32'(|fe_cmd_valid[i] && !lossy);
      count += 32'(|res_valid[i]) + 32'(grant_tx_valid[i]) + 32'(dtx_hdr_valid[i]);
      count += tx_beats_left[i] + 32'(dtx_beat_valid[i]);
    end
    return count;
  endfunction

  int unsigned lost_wait;

  task automatic clear_lost();
    for (int i = 0; i < Sides; i++) begin
      for (int j = 0; j < Sides; j++) begin
        for (int s = 0; s < CoreSlots; s++) cmd_expect[i][j][s].delete();
        for (int t = 0; t < Streams; t++) result_expect[i][t][j].delete();
        grant_expect[i][j][0].delete();
        grant_expect[i][j][1].delete();
        if (!rx_data_busy[j]) begin
          data_hdr_expect[i][j].delete();
          data_beat_expect[i][j].delete();
        end
      end
    end
  endtask

  initial begin
    int unsigned idle;
    idle = 0;
    lost_wait = 0;
    wait (rst_n == '1);
    while (idle < 300) begin
      @(posedge clk);
      if (cycle > Watchdog) begin
        $fatal(1, "watchdog: %0d messages outstanding", outstanding());
      end
      idle = (outstanding() == 0 && cycles_done()) ? idle + 1 : 0;
      if (lossy && cycles_done() && !link_down && idle == 0) begin
        lost_wait++;
        // Whatever is still expected after a long quiet spell was lost with the link
        if (lost_wait > 3000) begin
          clear_lost();
          lost_wait = 0;
        end
      end
    end
    grant_rates();
    data_burst(0);
    data_burst(1);
    record_burst(0);
    record_burst(1);
    idle = 0;
    while (idle < 300) begin
      @(posedge clk);
      if (cycle > Watchdog) begin
        $fatal(1, "watchdog: %0d messages outstanding after the grant bursts", outstanding());
      end
      idle = (outstanding() == 0) ? idle + 1 : 0;
    end
    if (errors_seen != bad_injected + cuts_made + link_cuts) begin
      failures++;
      $error("bad packets: %0d injected, %0d cut and %0d open at the link reset, %0d logged",
             bad_injected, cuts_made, link_cuts, errors_seen);
    end
    if (cut_cycle != 0 && (cut_state != CutDone || cut_active || cut_close_wait)) begin
      fail($sformatf("cut data packet: cut %0d, beats still due %0d, close still due %0d",
                     cut_state == CutDone, cut_active, cut_close_wait));
    end
    for (int i = 0; i < Sides; i++) begin
      for (int j = 0; j < Sides; j++) begin
        if (beats_ahead[i][j] != 0) begin
          fail($sformatf("side %0d: %0d beats made up that side %0d never sent", j,
                         beats_ahead[i][j], i));
        end
      end
    end
    if (stall_cut && stall_cycles == 0) begin
      fail("side 1 never had to wait with the cut packet for its record");
    end
    if (bad_injected == 0) begin
      failures++;
      $error("no bad packet was injected");
    end
    for (int i = 0; i < Sides; i++) begin
      if (idle_logged[i] != idle_grants[i]) begin
        fail($sformatf("side %0d: %0d grants for idle slots injected, %0d logged", i,
                       idle_grants[i], idle_logged[i]));
      end
    end
    if (idle_grants[0] + idle_grants[1] == 0) fail("no grant for an idle slot was injected");
    if (gen_side[0].u_adapter.u_tx.link_credit_q != {VcCount{5'(RxBufferFlits)}}
        || gen_side[1].u_adapter.u_tx.link_credit_q != {VcCount{5'(RxBufferFlits)}}) begin
      failures++;
      $error("link credits not all returned");
    end
    // A command or CREDIT lost with the link keeps its request credit away, so only a run without
    // a link reset can count them
    if (!lossy && (gen_side[0].u_adapter.u_tx.req_credit_q != '1
                   || gen_side[1].u_adapter.u_tx.req_credit_q != '1)) begin
      failures++;
      $error("request credits not all returned");
    end
    if (lossy && received < received_at_link_reset + 500) begin
      failures++;
      $error("only %0d messages after the link reset", received - received_at_link_reset);
    end
    if (cut_cycle != 0) begin
      $display("cut data packet of %0d beats, %s", cut_beats, cut_late ? "late" : "early");
    end
    if (lossy) begin
      $display("link reset: %0d beats made up, %0d cut transfers closed", padded_beats,
               padded_closed);
    end
    if (stall_cut) begin
      $display("cut packet behind its record: the abandon waited %0d cycles", stall_cycles);
    end
    $display("received %0d messages, %0d bad packets dropped (%0d grants for idle slots), reset gap %0d",
             received, errors_seen, idle_logged[0] + idle_logged[1], gap);
    if (failures == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  function automatic logic cycles_done();
    for (int i = 0; i < Sides; i++) begin
      if (data_sent[i] < DataPerSide || grants_sent[i] < GrantsPerSide) return 1'b0;
      for (int s = 0; s < CoreSlots; s++) if (cmds_sent[i][s] < CmdsPerSlot && !lossy) return 1'b0;
      for (int t = 0; t < Streams; t++) if (results_sent[i][t] < ResultsPerStream) return 1'b0;
    end
    return 1'b1;
  endfunction

endmodule
