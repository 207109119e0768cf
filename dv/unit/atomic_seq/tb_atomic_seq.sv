// Atomic sequencer unit testbench
//
// Stands in for the ordering table and descriptor cache as the queue manager testbench does: one
// operation per handle holds the token, written lines loop back into the next dispatch, and the
// memory model answers with random latency and optional SLVERR. Results, lines and the final
// node chains in memory are checked against a reference model of counters, semaphores, stacks and
// lists. A failing node write faults its handle in the model, and every operation of the handle
// dispatched after it must complete MEM_ERROR with zero result words.
module tb_atomic_seq;
  import aln_pkg::*;

  localparam int unsigned Handles = 9;
  localparam int unsigned Counter = 0;
  localparam int unsigned Semaphore = 1;
  localparam int unsigned Stack = 2;
  localparam int unsigned List = 3;
  localparam int unsigned Remote = 4;
  // Handles past Remote are further stacks, used only with +stacks=N
  localparam int unsigned MoreStacks = 5;
  localparam int unsigned Nodes = 12;
  localparam int unsigned FollowNodes = 48;
  localparam aln_tile_t HomeTile = 7'd2;
  localparam longint unsigned Watchdog = 400000;

  typedef struct {
    bit            valid;
    int            handle;
    aln_cmd_t      cmd;
    aln_status_e   status;
    bit            check_result0;
    logic [63:0]   result0;
    bit            parkable;
    bit            popped;
    logic [63:0]   popped_node;
    bit            refused;
    bit            saw_fault;
    longint        seq;
  } pending_t;

  logic clk_i = 1'b0;
  logic rst_ni;
  always #1 clk_i = ~clk_i;

  logic            exec_valid;
  aln_exec_t       exec;
  logic            exec_ready;
  logic            done_valid;
  aln_done_t       done;
  logic            mem_req_valid;
  aln_mem_req_t    mem_req;
  logic            mem_req_ready;
  logic            mem_wdata_valid;
  aln_mem_wdata_t  mem_wdata;
  logic            mem_wdata_ready;
  logic            mem_rsp_valid;
  aln_mem_rsp_t    mem_rsp;
  logic            mem_rsp_ready;
  logic            err_valid;
  aln_err_t        err;

  aln_atomic_seq dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg),
    .exec_valid_i      (exec_valid),
    .exec_i            (exec),
    .exec_ready_o      (exec_ready),
    .done_valid_o      (done_valid),
    .done_o            (done),
    .mem_req_valid_o   (mem_req_valid),
    .mem_req_o         (mem_req),
    .mem_req_ready_i   (mem_req_ready),
    .mem_wdata_valid_o (mem_wdata_valid),
    .mem_wdata_o       (mem_wdata),
    .mem_wdata_ready_i (mem_wdata_ready),
    .mem_rsp_valid_i   (mem_rsp_valid),
    .mem_rsp_i         (mem_rsp),
    .mem_rsp_ready_o   (mem_rsp_ready),
    .err_valid_o       (err_valid),
    .err_o             (err)
  );

  aln_unit_mem_model #(
    .Fill     (64'h0bad_0000_0000_0000),
    .WordBeats(1'b0)
  ) u_mem (
    .req_valid_i  (mem_req_valid),
    .req_i        (mem_req),
    .req_ready_o  (mem_req_ready),
    .wdata_valid_i(mem_wdata_valid),
    .wdata_i      (mem_wdata),
    .wdata_ready_o(mem_wdata_ready),
    .rsp_valid_o  (mem_rsp_valid),
    .rsp_o        (mem_rsp),
    .rsp_ready_i  (mem_rsp_ready)
  );

  int unsigned ops_total = 3000;

  longint cycle = 0;
  int errors = 0;

  int unsigned live_handles = MoreStacks;
  aln_gaddr_t handle_addr[Handles];
  aln_line_t line_of[Handles];
  bit faulted_of[Handles];
  int token_holder[Handles];

  // Token order per handle, and the faults the model expects from failing node writes
  longint op_seq = 0;
  longint last_seq[Handles];
  bit model_fault[Handles];
  int writes_out[OtEntries];

  // Reference model
  logic [63:0] ref_words[Handles][8];
  logic [63:0] ref_chain[Handles][$];
  logic [63:0] owned_nodes[Handles][$];

  pending_t entries[OtEntries];
  int free_entries[$];
  int unsigned ops_issued = 0, ops_done = 0;
  int unsigned status_count[16];

  bit injected[OtEntries];

  // Every domain reaches the whole home tile with every right. In the denied mode domain 1 lacks
  // the atomic right, so its pushed nodes are refused.
  aln_cfg_t cfg;
  int unsigned denied_mode = 0;

  function automatic void setup_windows();
    cfg = '0;
    for (int d = 0; d < Domains; d++) begin
      cfg.window[d][0] = '{base: global_addr(36'h0), limit: global_addr(36'hf_ffff_ffff),
                           rights: (denied_mode != 0 && d == 1) ? 7'h7e : 7'h7f};
    end
  endfunction

  function automatic aln_gaddr_t global_addr(logic [35:0] offset);
    return {5'd0, HomeTile, offset};
  endfunction

  function automatic logic [63:0] mem_read(aln_maddr_t addr);
    return u_mem.read(addr);
  endfunction

  function automatic int role(int h);
    return (h >= MoreStacks) ? Stack : h;
  endfunction

  function automatic bit is_list(int h);
    return role(h) == Stack || role(h) == List;
  endfunction

  function automatic aln_line_t words_line(int h);
    aln_line_t line;
    for (int i = 0; i < 8; i++) line[i*64+:64] = ref_words[h][i];
    return line;
  endfunction

  // Expected outcome at dispatch; pops undo themselves if their read fails
  function automatic void ref_execute(int e);
    int h;
    aln_cmd_t cmd;
    logic [63:0] node;
    int index;
    h = entries[e].handle;
    cmd = entries[e].cmd;
    entries[e].check_result0 = 1'b0;
    entries[e].parkable = 1'b0;
    entries[e].popped = 1'b0;
    entries[e].status = ST_OK;
    if (entries[e].saw_fault) begin
      entries[e].status = ST_MEM_ERROR;
      return;
    end
    unique case (cmd.opcode)
      OP_FETCH_ADD: begin
        index = int'(cmd.operand1[2:0]);
        entries[e].check_result0 = 1'b1;
        entries[e].result0 = ref_words[h][index];
        ref_words[h][index] += cmd.operand0;
      end
      OP_CAS: begin
        index = int'(cmd.operand2[2:0]);
        entries[e].check_result0 = 1'b1;
        entries[e].result0 = ref_words[h][index];
        if (ref_words[h][index] == cmd.operand0) ref_words[h][index] = cmd.operand1;
        else entries[e].status = ST_CAS_FAIL;
      end
      OP_SEM_WAIT: begin
        if (ref_words[h][0] == 0) begin
          entries[e].status = ST_EMPTY;
          entries[e].parkable = 1'b1;
        end else begin
          ref_words[h][0]--;
          entries[e].check_result0 = 1'b1;
          entries[e].result0 = ref_words[h][0];
        end
      end
      OP_SEM_POST: begin
        entries[e].check_result0 = 1'b1;
        if (ref_words[h][0] == ref_words[h][1]) begin
          entries[e].status = ST_FULL;
        end else begin
          ref_words[h][0]++;
        end
        entries[e].result0 = ref_words[h][0];
      end
      OP_STACK_PUSH, OP_LIST_ENQ: begin
        if (h == Remote || cmd.operand0[2:0] != 0 || cmd.operand0 == 0) begin
          entries[e].status = ST_BAD_DESC;
        end else if (denied_mode != 0 && cmd.domain == 1) begin
          entries[e].status = ST_DENIED;
          entries[e].refused = 1'b1;
        end else begin
          entries[e].check_result0 = 1'b1;
          entries[e].result0 = cmd.operand0;
          if (cmd.opcode == OP_STACK_PUSH) begin
            ref_chain[h].push_front(cmd.operand0);
            ref_words[h][0] = cmd.operand0;
          end else begin
            ref_chain[h].push_back(cmd.operand0);
            if (ref_words[h][1] == 0) ref_words[h][0] = cmd.operand0;
            ref_words[h][1] = cmd.operand0;
          end
        end
      end
      OP_STACK_POP, OP_LIST_DEQ: begin
        if (ref_chain[h].size() == 0) begin
          entries[e].status = ST_EMPTY;
        end else if (denied_mode != 0 && cmd.domain == 1 && ref_chain[h].size() > 1) begin
          // The next pointer is a node the domain may not reach, so nothing changes
          entries[e].status = ST_MEM_ERROR;
          entries[e].refused = 1'b1;
        end else begin
          node = ref_chain[h].pop_front();
          entries[e].popped = 1'b1;
          entries[e].popped_node = node;
          entries[e].check_result0 = 1'b1;
          entries[e].result0 = node;
          ref_words[h][0] = (ref_chain[h].size() > 0) ? ref_chain[h][0] : 64'h0;
          if (cmd.opcode == OP_LIST_DEQ && ref_chain[h].size() == 0) ref_words[h][1] = 64'h0;
        end
      end
      default: entries[e].status = ST_BAD_OP;
    endcase
  endfunction

  function automatic aln_cmd_t random_cmd(int h);
    aln_cmd_t cmd;
    int pick;
    cmd = '0;
    cmd.handle = handle_addr[h];
    cmd.src = '{tile: 7'($urandom_range(0, 3)), core: 4'($urandom_range(0, 7))};
    cmd.slot = 4'($urandom_range(0, 8));
    cmd.domain = 4'($urandom_range(0, Domains - 1));
    cmd.operand0 = {$urandom, $urandom};
    cmd.operand1 = {$urandom, $urandom};
    cmd.operand2 = {$urandom, $urandom};
    pick = $urandom_range(0, 99);
    unique case (role(h))
      Counter: begin
        if (pick < 50) begin
          cmd.opcode = OP_FETCH_ADD;
        end else if (pick < 95) begin
          cmd.opcode = OP_CAS;
          if (pick < 80) cmd.operand0 = ref_words[h][cmd.operand2[2:0]];
        end else begin
          cmd.opcode = OP_ENQ;
        end
      end
      Semaphore: cmd.opcode = (pick < 50) ? OP_SEM_WAIT : OP_SEM_POST;
      Stack, Remote: cmd.opcode = (pick < 50) ? OP_STACK_PUSH : OP_STACK_POP;
      default: cmd.opcode = (pick < 50) ? OP_LIST_ENQ : OP_LIST_DEQ;
    endcase
    return cmd;
  endfunction

  int pick_handle;

  // Follow mode: each round is a STACK_PUSH whose node write fails and, a few cycles behind it on
  // the same handle, a FETCH_ADD, a CAS, a second push and a pop in random order. Every one of
  // them comes after the failing push in token order, so all four complete MEM_ERROR and change
  // neither the line nor memory. Words 3 and 4 of the stack line are free for the counter
  // operations.
  int unsigned follow_rounds = 0;
  int unsigned rounds_done = 0;
  aln_cmd_t script[$];
  int script_gap = 0;
  int failed_entry = -1;
  logic [63:0] failed_node;
  logic [63:0] failed_node_word;
  logic [63:0] second_node;
  logic [63:0] second_node_word;
  bit round_active = 1'b0;
  int unsigned follow_checked = 0;

  function automatic aln_cmd_t stack_cmd(aln_opcode_e opcode);
    aln_cmd_t cmd;
    cmd = random_cmd(Stack);
    cmd.opcode = opcode;
    return cmd;
  endfunction

  task automatic start_round();
    aln_cmd_t follow[$];
    aln_cmd_t cmd;
    if (owned_nodes[Stack].size() < 2) begin
      $fatal(1, "follow mode ran out of nodes");
    end
    script.delete();
    cmd = stack_cmd(OP_STACK_PUSH);
    cmd.operand0 = owned_nodes[Stack].pop_front();
    failed_node = cmd.operand0;
    failed_node_word = mem_read(failed_node[35:0]);
    script.push_back(cmd);
    cmd = stack_cmd(OP_FETCH_ADD);
    cmd.operand1 = 64'd3;
    follow.push_back(cmd);
    cmd = stack_cmd(OP_CAS);
    cmd.operand2 = 64'd4;
    if ($urandom_range(0, 3) != 0) cmd.operand0 = ref_words[Stack][4];
    follow.push_back(cmd);
    cmd = stack_cmd(OP_STACK_PUSH);
    cmd.operand0 = owned_nodes[Stack].pop_front();
    second_node = cmd.operand0;
    second_node_word = mem_read(second_node[35:0]);
    follow.push_back(cmd);
    follow.shuffle();
    // The pop comes after the second push, so that it would take that node if it ran
    for (int i = 0; i < follow.size(); i++) begin
      if (follow[i].opcode == OP_STACK_PUSH) begin
        follow.insert($urandom_range(i + 1, follow.size()), stack_cmd(OP_STACK_POP));
        break;
      end
    end
    foreach (follow[i]) script.push_back(follow[i]);
    failed_entry = -1;
    round_active = 1'b1;
  endtask

  // Between rounds the handle is taken back as DESC_INVALIDATE and a refill would: the line as
  // the sequencer left it, the fault cleared, and the failed node's link repaired by software.
  // The failing push is the last change of the round, so its node heads the stack.
  task automatic end_round();
    int h;
    h = Stack;
    if (!faulted_of[h]) begin
      $error("round %0d: the failed node write did not fault the handle", rounds_done);
      errors++;
    end
    if (line_of[h] != words_line(h)) begin
      $error("round %0d: line %h %h %h %h, model %h %h %h %h", rounds_done, line_of[h][63:0],
             line_of[h][127:64], line_of[h][255:192], line_of[h][319:256], ref_words[h][0],
             ref_words[h][1], ref_words[h][3], ref_words[h][4]);
      errors++;
    end
    if (mem_read(failed_node[35:0]) != failed_node_word) begin
      $error("round %0d: the failed node word changed to %h", rounds_done,
             mem_read(failed_node[35:0]));
      errors++;
    end
    if (mem_read(second_node[35:0]) != second_node_word) begin
      $error("round %0d: the push behind the failing one wrote its node", rounds_done);
      errors++;
    end
    if (ref_chain[h].size() == 0 || ref_chain[h][0] != failed_node) begin
      $error("round %0d: the model's stack is not headed by the failed node", rounds_done);
      errors++;
    end
    owned_nodes[h].push_back(second_node);
    // The failed node is still on the chain. Its link must name the node below it.
    for (int i = 0; i < ref_chain[h].size(); i++) begin
      if (ref_chain[h][i] == failed_node) begin
        u_mem.write(failed_node[35:0], (i + 1 < ref_chain[h].size()) ? ref_chain[h][i+1] : 64'h0);
      end
    end
    faulted_of[h] = 1'b0;
    model_fault[h] = 1'b0;
    rounds_done++;
    round_active = 1'b0;
  endtask

  task automatic drive_follow();
    int e, h;
    h = Stack;
    exec_valid <= 1'b0;
    if (!round_active) begin
      if (rounds_done < follow_rounds && token_holder[h] < 0 && free_entries.size() == OtEntries)
      begin
        start_round();
      end else begin
        return;
      end
    end
    if (script.size() == 0) begin
      if (free_entries.size() == OtEntries && token_holder[h] < 0) end_round();
      return;
    end
    if (token_holder[h] >= 0) return;
    if (script_gap > 0) begin
      script_gap--;
      return;
    end
    script_gap = $urandom_range(0, 3);
    e = free_entries.pop_front();
    ops_issued++;
    entries[e] = '{default: '0};
    entries[e].valid = 1'b1;
    entries[e].handle = h;
    entries[e].cmd = script.pop_front();
    if (failed_entry < 0) begin
      failed_entry = e;
      u_mem.fail_tag[e] = 1'b1;
    end
    exec_valid <= 1'b1;
    exec.op <= '{entry: aln_ot_idx_t'(e), phase: PHASE_FIRST, xfer_error: 1'b0, xfer_bytes: '0,
                 cmd: entries[e].cmd};
    exec.line_valid <= 1'b1;
    exec.faulted <= faulted_of[h];
    exec.line <= line_of[h];
    entries[e].saw_fault = model_fault[h];
    entries[e].seq = ++op_seq;
    last_seq[h] = op_seq;
    token_holder[h] = e;
  endtask

  task automatic drive_dispatch();
    int start, e, h;
    pick_handle = -1;
    if (ops_issued < ops_total && free_entries.size() > 0) begin
      start = $urandom_range(0, live_handles - 1);
      for (int k = 0; k < live_handles; k++) begin
        h = (start + k) % live_handles;
        if (token_holder[h] < 0) begin
          pick_handle = h;
          break;
        end
      end
    end
    if (pick_handle < 0) begin
      exec_valid <= 1'b0;
      return;
    end
    h = pick_handle;
    e = free_entries.pop_front();
    ops_issued++;
    entries[e] = '{default: '0};
    entries[e].valid = 1'b1;
    entries[e].handle = h;
    entries[e].cmd = random_cmd(h);
    // Nodes are conserved: push only nodes the testbench owns
    if (entries[e].cmd.opcode inside {OP_STACK_PUSH, OP_LIST_ENQ}) begin
      if (owned_nodes[h].size() > 0 && $urandom_range(0, 19) != 0) begin
        entries[e].cmd.operand0 = owned_nodes[h].pop_front();
      end else if (h != Remote) begin
        entries[e].cmd.opcode = (role(h) == Stack) ? OP_STACK_POP : OP_LIST_DEQ;
      end
    end
    exec_valid <= 1'b1;
    exec.op <= '{entry: aln_ot_idx_t'(e), phase: PHASE_FIRST, xfer_error: 1'b0, xfer_bytes: '0,
                 cmd: entries[e].cmd};
    exec.line_valid <= 1'b1;
    exec.faulted <= faulted_of[h];
    exec.line <= line_of[h];
    entries[e].saw_fault = model_fault[h];
    entries[e].seq = ++op_seq;
    last_seq[h] = op_seq;
    token_holder[h] = e;
  endtask

  task automatic dispatch_taken();
    int e, h;
    e = int'(exec.op.entry);
    h = entries[e].handle;
    if (line_of[h] != words_line(h)) begin
      $error("handle %0d line differs from the model: %h %h / %h %h", h, line_of[h][63:0], line_of[h][127:64], ref_words[h][0], ref_words[h][1]);
      errors++;
    end
    ref_execute(e);
  endtask

  task automatic handle_done();
    int e, h;
    e = int'(done.entry);
    h = entries[e].handle;
    if (!entries[e].valid) begin
      $error("done for idle entry %0d", e);
      errors++;
      return;
    end
    // Only the token holder may write the line, because the token has moved on from any other
    if (done.line_write && token_holder[h] != e) begin
      $error("entry %0d %s writes the line of handle %0d without the token", e,
             entries[e].cmd.opcode.name(), h);
      errors++;
    end
    if (done.line_write) line_of[h] = done.line;
    if (done.faulted) faulted_of[h] = 1'b1;
    if ((done.release_token || done.complete || done.park) && writes_out[e] != 0) begin
      $error("entry %0d %s passes the token on with %0d node writes unanswered", e,
             entries[e].cmd.opcode.name(), writes_out[e]);
      errors++;
    end
    if ((done.release_token || done.complete || done.park) && token_holder[h] == e) begin
      token_holder[h] = -1;
    end
    if (!(done.complete || done.park)) return;
    status_count[done.status]++;
    if (injected[e]) begin
      // A failed node read leaves the structure as it was; a failed write faults the handle
      if (entries[e].popped) begin
        if (done.status != ST_MEM_ERROR || done.line_write) begin
          $error("entry %0d: failed pop answered %s", e, done.status.name());
          errors++;
        end
        ref_chain[h].push_front(entries[e].popped_node);
        ref_words[h][0] = entries[e].popped_node;
        if (entries[e].cmd.opcode == OP_LIST_DEQ && ref_chain[h].size() == 1) begin
          ref_words[h][1] = entries[e].popped_node;
        end
      end else begin
        // The line goes out as decided, and the model kept the operation's change
        if (done.status != ST_MEM_ERROR || !done.faulted || !done.line_write
            || done.result0 != 0 || done.result1 != 0) begin
          $error("entry %0d: failed write answered %s faulted %0d line %0d r0 %h r1 %h", e,
                 done.status.name(), done.faulted, done.line_write, done.result0, done.result1);
          errors++;
        end
      end
      injected[e] = 1'b0;
    end else if (entries[e].saw_fault && (done.result0 != 0 || done.result1 != 0)) begin
      $error("entry %0d %s on a faulted handle gave results %h %h, expected zero", e,
             entries[e].cmd.opcode.name(), done.result0, done.result1);
      errors++;
    end else if (done.status != entries[e].status || done.park != entries[e].parkable
        || (entries[e].check_result0 && done.result0 != entries[e].result0)) begin
      $error("entry %0d %s: %s park %0d r0 %h, model %s park %0d r0 %h", e,
             entries[e].cmd.opcode.name(), done.status.name(), done.park, done.result0,
             entries[e].status.name(), entries[e].parkable, entries[e].result0);
      errors++;
    end
    if (follow_rounds != 0) follow_checked++;
    if (done.status == ST_OK && entries[e].popped) owned_nodes[h].push_back(done.result0);
    if (done.status == ST_DENIED && entries[e].refused) owned_nodes[h].push_back(entries[e].cmd.operand0);
    entries[e].valid = 1'b0;
    free_entries.push_back(e);
    ops_done++;
  endtask

  // Memory step, then the handles of dropped writes and the tags of failed responses
  task automatic memory_cycle();
    if (mem_req_valid && mem_req_ready && mem_req.write) writes_out[int'(mem_req.tag)]++;
    if (mem_rsp_valid && mem_rsp_ready && mem_rsp.write) writes_out[int'(mem_rsp.tag)]--;
    u_mem.step();
    // A dropped node write faults its handle in the model. The writing operation still holds the
    // token, so nothing later on the handle may have been dispatched yet.
    while (u_mem.dropped_writes.size() > 0) begin
      int e;
      int h;
      e = u_mem.dropped_writes.pop_front();
      h = entries[e].handle;
      if (last_seq[h] != entries[e].seq) begin
        $error("handle %0d: operations were dispatched behind the unanswered write of entry %0d",
               h, e);
        errors++;
      end
      model_fault[h] = 1'b1;
    end
    if (mem_rsp_valid && mem_rsp_ready && mem_rsp.error) injected[int'(mem_rsp.tag)] = 1'b1;
  endtask

  // Walk each chain in memory from the line's head
  task automatic check_chains();
    for (int h = 0; h < live_handles; h++) begin
      logic [63:0] node;
      if (!is_list(h)) continue;
      if (line_of[h] != words_line(h)) begin
        $error("handle %0d final line differs from the model", h);
        errors++;
      end
      // The head of a faulted handle can be a node whose link was never stored
      if (model_fault[h]) continue;
      node = line_of[h][63:0];
      for (int i = 0; i < ref_chain[h].size(); i++) begin
        if (node != ref_chain[h][i]) begin
          $error("handle %0d chain position %0d holds %h, model %h", h, i, node, ref_chain[h][i]);
          errors++;
          break;
        end
        node = mem_read(node[35:0]);
      end
      if (ref_chain[h].size() > 0 && node != 0) begin
        $error("handle %0d chain does not end in null", h);
        errors++;
      end
    end
  endtask

  initial begin
    void'($value$plusargs("ops=%d", ops_total));
    void'($value$plusargs("follow=%d", follow_rounds));
    begin
      int unsigned stacks;
      if ($value$plusargs("stacks=%d", stacks)) begin
        if (stacks > Handles - MoreStacks) stacks = Handles - MoreStacks;
        live_handles = MoreStacks + stacks;
      end
    end
    if (follow_rounds != 0) ops_total = follow_rounds * 5;

    exec_valid = 1'b0;
    exec = '0;
    rst_ni = 1'b0;
    void'($value$plusargs("denied=%d", denied_mode));
    setup_windows();

    for (int h = 0; h < live_handles; h++) begin
      handle_addr[h] = global_addr(36'h4000 + 36'(h) * 64);
      for (int i = 0; i < 8; i++) ref_words[h][i] = {$urandom, $urandom};
      token_holder[h] = -1;
      faulted_of[h] = 1'b0;
      model_fault[h] = 1'b0;
      last_seq[h] = 0;
    end
    ref_words[Semaphore][1] = 64'd3;
    ref_words[Semaphore][0] = 64'd1;
    for (int h = Stack; h < live_handles; h++) begin
      ref_words[h][0] = 64'h0;
      ref_words[h][1] = 64'h0;
      for (int n = 0; n < ((follow_rounds != 0) ? FollowNodes : Nodes); n++) begin
        owned_nodes[h].push_back(64'(global_addr(36'h80000 + 36'(h) * 36'h1000 + 36'(n) * 64)));
      end
    end
    // Nodes of the remote handle name another tile
    for (int n = 0; n < Nodes; n++) begin
      owned_nodes[Remote][n][HomeTileLsb+:TileWidth] = HomeTile + 7'd1;
    end
    for (int h = 0; h < live_handles; h++) line_of[h] = words_line(h);
    for (int e = 0; e < OtEntries; e++) begin
      free_entries.push_back(e);
      injected[e] = 1'b0;
      writes_out[e] = 0;
      entries[e].valid = 1'b0;
    end

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    while (ops_done < ops_total) begin
      @(posedge clk_i);
      cycle++;
      if (exec_valid && exec_ready) dispatch_taken();
      if (done_valid) handle_done();
      memory_cycle();
      if (!exec_valid || exec_ready) begin
        if (follow_rounds != 0) drive_follow();
        else drive_dispatch();
      end
      if (cycle > Watchdog) begin
        $fatal(1, "watchdog: %0d of %0d operations done", ops_done, ops_total);
      end
    end
    exec_valid <= 1'b0;
    repeat (100) @(posedge clk_i);
    if (follow_rounds != 0) begin
      if (round_active) end_round();
      if (rounds_done != follow_rounds || follow_checked != follow_rounds * 5) begin
        $error("follow mode: %0d of %0d rounds, %0d results checked", rounds_done, follow_rounds,
               follow_checked);
        errors++;
      end
    end
    check_chains();

    $display("operations %0d, OK %0d, CAS_FAIL %0d, EMPTY %0d, FULL %0d, BAD_DESC %0d, BAD_OP %0d, MEM_ERROR %0d",
             ops_done, status_count[ST_OK], status_count[ST_CAS_FAIL], status_count[ST_EMPTY],
             status_count[ST_FULL], status_count[ST_BAD_DESC], status_count[ST_BAD_OP],
             status_count[ST_MEM_ERROR]);
    $display("DENIED %0d", status_count[ST_DENIED]);
    if (denied_mode != 0 && status_count[ST_DENIED] == 0) begin
      $error("no node was denied");
      errors++;
    end
    errors += u_mem.errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
