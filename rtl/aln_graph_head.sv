// Object heads of the graph walk: list records and type words, one object ahead
//
// We hold two slots, the walk's current object and the next one. Each slot takes its record from
// the object list and then reads the object's type word, so the next object's round trip overlaps
// the current object's body. When the walk writes back each object before reading it, only the
// current slot is used and its type word is read once the walk allows it.
module aln_graph_head
  import aln_pkg::*;
  import aln_graph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass control
    input logic        start_i,
    input logic        ahead_i,
    input logic        abort_i,
    input logic [31:0] count_i,

    // Object list reads
    output logic                     get_o,
    output logic              [31:0] index_o,
    input  logic                     get_ready_i,
    input  aln_graph_record_t        rec_i,

    // Current object to the walk
    output logic                     rec_valid_o,
    output aln_graph_record_t        rec_o,
    input  logic                     type_go_i,
    output logic                     type_valid_o,
    output logic              [15:0] type_word_o,
    output logic                     type_error_o,
    input  logic                     take_i,
    output logic                     idle_o,

    // Type word reads
    output logic         mem_req_valid_o,
    output aln_mem_req_t mem_req_o,
    input  logic         mem_req_ready_i,
    input  logic         mem_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_mem_rsp_t mem_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "aln_assert.svh"

  localparam int unsigned Slots = 2;
  localparam int unsigned BeatShift = $clog2(DataBytes);

  typedef enum logic [2:0] {
    H_EMPTY = 3'd0,
    H_LIST  = 3'd1,
    H_REC   = 3'd2,
    H_READ  = 3'd3,
    H_HAVE  = 3'd4
  } slot_state_e;

  slot_state_e [Slots-1:0] state_q;
  aln_graph_record_t [Slots-1:0] rec_q;
  logic [Slots-1:0][15:0] word_q;
  logic [Slots-1:0] error_q;
  logic ahead_q;
  logic current_q;
  logic [1:0] used_q;
  logic [31:0] fetch_q;

  // Next free slot follows the current one
  logic fill;
  logic [1:0] limit;

  assign fill  = current_q ^ used_q[0];
  assign limit = ahead_q ? 2'd2 : 2'd1;

  // List reads, the record one cycle after the read is taken
  logic get_taken, list_pending_q;
  logic list_slot_q;

  assign get_o = !start_i && !abort_i && !list_pending_q && (used_q < limit) && (fetch_q < count_i);
  assign index_o = fetch_q;
  assign get_taken = get_o && get_ready_i;

  // Type word reads, the current slot first
  logic [Slots-1:0] may_read;
  logic read_load, read_slot;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      may_read[s] = (state_q[s] == H_REC) && (ahead_q || (current_q == 1'(s) && type_go_i));
    end
  end

  assign read_load = (!mem_req_valid_o || mem_req_ready_i) && (may_read != '0) && !abort_i;
  assign read_slot = may_read[current_q] ? current_q : !current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_req_valid_o <= 1'b0;
      mem_req_o       <= '0;
    end else if (!mem_req_valid_o || mem_req_ready_i) begin
      mem_req_valid_o <= read_load;
      if (read_load) begin
        mem_req_o <= '{
            write: 1'b0,
            addr: {rec_q[read_slot].key, 3'b000},
            bytes: MemLenWidth'(8),
            tag: {TagType[MemTagWidth-1:1], read_slot}
        };
      end
    end
  end

  // Type word responses by slot
  logic rsp_type, rsp_slot;
  logic [15:0] rsp_word;

  assign rsp_type = mem_rsp_valid_i && !mem_rsp_i.write
                    && (mem_rsp_i.tag[MemTagWidth-1:1] == TagType[MemTagWidth-1:1]);
  assign rsp_slot = mem_rsp_i.tag[0];
  assign rsp_word = mem_rsp_i.data[{rec_q[rsp_slot].key[BeatShift-4:0], 6'b0}+:16];

  // Slot updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= '{H_EMPTY, H_EMPTY};
      rec_q          <= '0;
      word_q         <= '0;
      error_q        <= '0;
      ahead_q        <= 1'b0;
      current_q      <= 1'b0;
      used_q         <= '0;
      fetch_q        <= '0;
      list_pending_q <= 1'b0;
      list_slot_q    <= 1'b0;
    end else if (start_i) begin
      state_q        <= '{H_EMPTY, H_EMPTY};
      ahead_q        <= ahead_i;
      current_q      <= 1'b0;
      used_q         <= '0;
      fetch_q        <= '0;
      list_pending_q <= 1'b0;
    end else begin
      list_pending_q <= get_taken;
      if (get_taken) begin
        state_q[fill] <= H_LIST;
        list_slot_q   <= fill;
        fetch_q       <= fetch_q + 32'd1;
      end
      if (list_pending_q) begin
        state_q[list_slot_q] <= H_REC;
        rec_q[list_slot_q]   <= rec_i;
      end
      if (read_load) begin
        state_q[read_slot] <= H_READ;
      end
      if (rsp_type) begin
        state_q[rsp_slot] <= H_HAVE;
        word_q[rsp_slot]  <= rsp_word;
        error_q[rsp_slot] <= mem_rsp_i.error;
      end
      if (take_i) begin
        state_q[current_q] <= H_EMPTY;
        current_q <= !current_q;
      end
      used_q <= used_q + 2'(get_taken) - 2'(take_i);
    end
  end

  // Current slot
  assign rec_valid_o = (state_q[current_q] == H_REC) || (state_q[current_q] == H_READ)
                       || (state_q[current_q] == H_HAVE);
  assign rec_o = rec_q[current_q];
  assign type_valid_o = (state_q[current_q] == H_HAVE);
  assign type_word_o = word_q[current_q];
  assign type_error_o = error_q[current_q];

  // Reads still out
  assign idle_o = (state_q[0] != H_LIST) && (state_q[0] != H_READ) && (state_q[1] != H_LIST)
                  && (state_q[1] != H_READ) && !mem_req_valid_o;

  // Checks
  `ALN_ASSERT(UsedBound_A, used_q <= 2'd2)
  `ALN_ASSERT(TakeHave_A, take_i |-> type_valid_o)
  `ALN_ASSERT(RspRead_A, rsp_type |-> mem_rsp_i.last && state_q[rsp_slot] == H_READ)
  `ALN_ASSERT(FillEmpty_A, get_taken |-> state_q[fill] == H_EMPTY)
  `ALN_ASSERT(NoStartBusy_A, start_i |-> idle_o)
  `ALN_ASSERT_STABLE(ReqStable_A, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `ALN_COVER(Ahead_C, ahead_q && type_valid_o && state_q[!current_q] == H_HAVE)

endmodule
