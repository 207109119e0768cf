// Word memory behind a unit's memory port, stepped once a cycle by its testbench
module aln_unit_mem_model
  import aln_pkg::*;
#(
  parameter logic [63:0] Fill = 64'h0bad_0000_0000_0000,
  parameter bit WordBeats = 1'b0
) (
  input  logic           req_valid_i,
  input  aln_mem_req_t   req_i,
  output logic           req_ready_o,
  input  logic           wdata_valid_i,
  input  aln_mem_wdata_t wdata_i,
  output logic           wdata_ready_o,
  output logic           rsp_valid_o,
  output aln_mem_rsp_t   rsp_o,
  input  logic           rsp_ready_i
);

  typedef struct {
    aln_mem_rsp_t rsp;
    longint due;
  } pending_t;

  int unsigned min_latency = 1;
  int unsigned max_latency = 40;
  int unsigned error_percent = 0;
  // Requests refused for stall_len cycles in every stall_every, none by default
  int unsigned stall_every = 0;
  int unsigned stall_len = 0;
  int errors = 0;

  // Tags of writes answered with SLVERR, for the testbench to take after each step
  int dropped_writes[$];

  // Tags whose next access the testbench wants to fail, on top of the random errors
  bit fail_tag[int];

  logic [63:0] memory[longint];
  pending_t pending[$];
  longint cycle = 0;
  bit wdata_wait = 1'b0;
  aln_mem_req_t wdata_req;

  // Latency and SLVERR percentage from the plusargs
  initial begin
    void'($value$plusargs("mem_min=%d", min_latency));
    void'($value$plusargs("mem_max=%d", max_latency));
    void'($value$plusargs("mem_err=%d", error_percent));
    void'($value$plusargs("mem_stall_every=%d", stall_every));
    void'($value$plusargs("mem_stall_len=%d", stall_len));
    req_ready_o = 1'b0;
    wdata_ready_o = 1'b0;
    rsp_valid_o = 1'b0;
    rsp_o = '0;
  end

  function automatic logic [63:0] read(aln_maddr_t addr);
    longint key;
    key = longint'(addr >> 3);
    return memory.exists(key) ? memory[key] : Fill | 64'(addr);
  endfunction

  function automatic void write(aln_maddr_t addr, logic [63:0] value);
    memory[longint'(addr >> 3)] = value;
  endfunction

  function automatic bit stalled();
    return stall_every > 0 && longint'(cycle % stall_every) < longint'(stall_len);
  endfunction

  function automatic longint due_cycle();
    return cycle + $urandom_range(min_latency, max_latency);
  endfunction

  // The testbench calls this from its own cycle loop, so that the model's bookkeeping and the
  // testbench's checks of one cycle run in a fixed order.
  task automatic step();
    aln_mem_rsp_t rsp;
    cycle++;
    req_ready_o <= ($urandom_range(0, 3) != 0) && !wdata_wait && !stalled();
    wdata_ready_o <= $urandom_range(0, 3) != 0;

    // Requests: a write waits for its one data beat
    if (req_valid_i && req_ready_o) begin
      if (WordBeats && (req_i.bytes != 9'd8 || req_i.addr[2:0] != 3'd0)) begin
        $error("memory access of %0d bytes at %h", req_i.bytes, req_i.addr);
        errors++;
      end
      if (req_i.write) begin
        wdata_wait = 1'b1;
        wdata_req = req_i;
        req_ready_o <= 1'b0;
      end else begin
        rsp = '0;
        rsp.tag = req_i.tag;
        rsp.last = 1'b1;
        rsp.error = $urandom_range(0, 99) < error_percent || fail_tag.exists(int'(req_i.tag));
        fail_tag.delete(int'(req_i.tag));
        rsp.data[req_i.addr[$clog2(DataBytes)-1:3]*64+:64] = read(req_i.addr);
        pending.push_back('{rsp: rsp, due: due_cycle()});
      end
    end

    // Write data: a failed write leaves the word as it was
    if (wdata_valid_i && wdata_ready_o) begin
      int lane;
      lane = int'(wdata_req.addr[$clog2(DataBytes)-1:3]);
      if (!wdata_wait || wdata_i.strb != (DataBytes'(8'hff) << (lane * 8))
          || (WordBeats && !wdata_i.last)) begin
        $error("write data beat out of place");
        errors++;
      end
      rsp = '0;
      rsp.write = 1'b1;
      rsp.tag = wdata_req.tag;
      rsp.last = 1'b1;
      rsp.error = $urandom_range(0, 99) < error_percent || fail_tag.exists(int'(wdata_req.tag));
      fail_tag.delete(int'(wdata_req.tag));
      if (rsp.error) dropped_writes.push_back(int'(wdata_req.tag));
      else write(wdata_req.addr, wdata_i.data[lane*64+:64]);
      pending.push_back('{rsp: rsp, due: due_cycle()});
      wdata_wait = 1'b0;
    end

    // Responses leave in any order once due, and a waiting response is held
    if (rsp_valid_o && rsp_ready_i) begin
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].rsp == rsp_o) begin
          pending.delete(i);
          break;
        end
      end
    end
    if (!(rsp_valid_o && !rsp_ready_i)) begin
      rsp_valid_o <= 1'b0;
      foreach (pending[i]) begin
        if (pending[i].due <= cycle && $urandom_range(0, 1) == 0) begin
          rsp_valid_o <= 1'b1;
          rsp_o <= pending[i].rsp;
          break;
        end
      end
    end
  endtask

endmodule
