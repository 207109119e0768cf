// Write IDs and error records of the bulk sink
//
// Every sink write takes a free ID, which is its memory tag and keeps the write's transfer and the
// offset of its packet within the transfer. A response hands the transfer to the accounting in the
// same cycle, and a failed write becomes a record whose address we add from the transfer's base and
// that offset. Range drops, write errors and the streams' read errors meet in a four-entry queue
// that hands a record to the log whenever the log's holding register is free. A record that finds
// the queue full is counted as lost, so responses and packets never wait for the log.
module aln_mover_sink_log
  import aln_pkg::*;
  import aln_mover_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input aln_tile_t tile_id_i,

    output logic                        id_valid_o,
    output logic     [ MemTagWidth-1:0] id_o,
    input  logic                        alloc_i,
    input  mv_wtag_t                    alloc_xfer_i,
    input  logic     [XferLenWidth-1:0] alloc_offset_i,

    input logic         wr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_mem_rsp_t wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         rd_rsp_error_i,

    output logic     rsp_valid_o,
    output logic     rsp_error_o,
    output mv_wtag_t rsp_xfer_o,

    output mv_wtag_t     look_xfer_o,
    input  aln_maddr_t   xfer_base_i,
    input  aln_core_id_t xfer_src_i,
    input  aln_opcode_e  xfer_opcode_i,

    input logic     drop_valid_i,
    input aln_err_t drop_i,
    input logic     stream_err_valid_i,
    input aln_err_t stream_err_i,

    output logic                        err_valid_o,
    output aln_err_t                    err_o,
    input  logic                        err_ready_i,
    output logic     [ErrLostWidth-1:0] err_lost_o
);

  `include "aln_assert.svh"

  // The sink holds at most WriteMax + 7 writes in the memory port: its request register, three
  // slots, the outstanding table, the response stage and the two-entry response buffer.
  localparam int unsigned Ids = 2 ** $clog2(WriteMax + 8);
  localparam int unsigned IdWidth = $clog2(Ids);
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned RecordCountWidth = $clog2(RecordDepth + 1);
  localparam int unsigned Pushes = 3;
  localparam int unsigned PushCountWidth = $clog2(Pushes + 1);

  typedef logic [IdWidth-1:0] id_t;

  // Free ID, found a cycle ahead
  logic [Ids-1:0] busy_q, taken;
  id_t free_id_q, next_id;
  logic free_valid_q, next_valid;
  mv_wtag_t [Ids-1:0] id_xfer_q;
  logic [Ids-1:0][XferLenWidth-1:0] id_offset_q;
  id_t rsp_id;

  assign id_valid_o = free_valid_q;
  assign id_o = MemTagWidth'(free_id_q);
  assign rsp_id = id_t'(wr_rsp_i.tag);

  // The ID on offer counts as taken, so the search finds the one after it
  always_comb begin
    taken = busy_q;
    if (free_valid_q) begin
      taken[free_id_q] = 1'b1;
    end
    next_valid = 1'b0;
    next_id = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (!taken[i]) begin
        next_valid = 1'b1;
        next_id = id_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      free_id_q    <= '0;
      free_valid_q <= 1'b1;
    end else begin
      if (wr_rsp_valid_i) begin
        busy_q[rsp_id] <= 1'b0;
      end
      if (alloc_i) begin
        busy_q[free_id_q] <= 1'b1;
      end
      if (alloc_i || !free_valid_q) begin
        free_id_q    <= next_id;
        free_valid_q <= next_valid;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_xfer_q   <= '0;
      id_offset_q <= '0;
    end else if (alloc_i) begin
      id_xfer_q[free_id_q]   <= alloc_xfer_i;
      id_offset_q[free_id_q] <= alloc_offset_i;
    end
  end

  // Responses name their transfer in the same cycle, so a receive ends as early as with a tag
  // that named the transfer
  logic [XferLenWidth-1:0] rsp_offset;

  assign rsp_valid_o = wr_rsp_valid_i;
  assign rsp_error_o = wr_rsp_valid_i && wr_rsp_i.error;
  assign rsp_xfer_o  = id_xfer_q[rsp_id];
  assign rsp_offset  = id_offset_q[rsp_id];

  // Write error record: the failed response is registered, then its transfer looked up, then the
  // address added, so the port's response path ends at the ID store
  logic failed_valid_q;
  mv_wtag_t failed_xfer_q;
  logic [XferLenWidth-1:0] failed_offset_q;
  logic look_valid_q;
  aln_maddr_t look_base_q;
  logic [XferLenWidth-1:0] look_offset_q;
  aln_core_id_t look_src_q;
  aln_opcode_e look_opcode_q;
  logic write_valid_q;
  aln_err_t write_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_valid_q  <= 1'b0;
      failed_xfer_q   <= '0;
      failed_offset_q <= '0;
      look_valid_q  <= 1'b0;
      look_base_q   <= '0;
      look_offset_q <= '0;
      look_src_q    <= '0;
      look_opcode_q <= OP_ENQ;
      write_valid_q <= 1'b0;
      write_err_q   <= '0;
    end else begin
      failed_valid_q <= rsp_error_o;
      look_valid_q   <= failed_valid_q;
      write_valid_q  <= look_valid_q;
      if (rsp_error_o) begin
        failed_xfer_q   <= rsp_xfer_o;
        failed_offset_q <= rsp_offset;
      end
      if (failed_valid_q) begin
        look_base_q   <= xfer_base_i;
        look_offset_q <= failed_offset_q;
        look_src_q    <= xfer_src_i;
        look_opcode_q <= xfer_opcode_i;
      end
      if (look_valid_q) begin
        write_err_q.code <= ERR_MEM_WRITE;
        write_err_q.src <= look_src_q;
        write_err_q.opcode <= look_opcode_q;
        write_err_q.addr   <= (GlobalAddrWidth'(tile_id_i) << HomeTileLsb)
                              | GlobalAddrWidth'(look_base_q + MemAddrWidth'(look_offset_q));
      end
    end
  end

  assign look_xfer_o = failed_xfer_q;

  // Record queue. Records of one cycle enter in the order drop, write error, read error, and
  // those that find no place are counted as lost.
  aln_err_t [RecordDepth-1:0] record_q, record_d;
  logic [RecordCountWidth-1:0] record_count_q, record_count_d, record_kept, record_room;
  aln_err_t [Pushes-1:0] push_err;
  logic [PushCountWidth-1:0] push_count, push_kept;
  logic record_pop;

  always_comb begin
    push_err   = '0;
    push_count = '0;
    if (drop_valid_i) begin
      push_err[push_count] = drop_i;
      push_count = push_count + 1'b1;
    end
    if (write_valid_q) begin
      push_err[push_count] = write_err_q;
      push_count = push_count + 1'b1;
    end
    if (stream_err_valid_i) begin
      push_err[push_count] = stream_err_i;
      push_count = push_count + 1'b1;
    end
  end

  assign record_pop = (record_count_q != '0) && err_ready_i;
  assign record_kept = record_count_q - RecordCountWidth'(record_pop);
  assign record_room = RecordCountWidth'(RecordDepth) - record_kept;
  assign push_kept   = (RecordCountWidth'(push_count) > record_room) ? PushCountWidth'(record_room)
                                                                     : push_count;

  always_comb begin
    for (int i = 0; i < RecordDepth; i++) begin
      if (RecordCountWidth'(i) < record_kept) begin
        record_d[i] = record_pop ? record_q[(i+1<RecordDepth)?i+1 : i] : record_q[i];
      end else if (RecordCountWidth'(i) < record_kept + RecordCountWidth'(push_kept)) begin
        record_d[i] = push_err[PushCountWidth'(RecordCountWidth'(i)-record_kept)];
      end else begin
        record_d[i] = record_q[i];
      end
    end
    record_count_d = record_kept + RecordCountWidth'(push_kept);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q       <= '0;
      record_count_q <= '0;
      err_lost_o     <= '0;
    end else begin
      record_q       <= record_d;
      record_count_q <= record_count_d;
      err_lost_o     <= ErrLostWidth'(push_count - push_kept);
    end
  end

  assign err_valid_o = record_pop;
  assign err_o = record_q[0];

  // Assertions
  `ALN_ASSERT(IdLeft_A, id_valid_o)
  `ALN_ASSERT(IdFreeOnAlloc_A, alloc_i |-> id_valid_o && !busy_q[free_id_q])
  `ALN_ASSERT(RspIdBusy_A, wr_rsp_valid_i |-> busy_q[rsp_id])
  `ALN_ASSERT(RspTagInRange_A, wr_rsp_valid_i |-> wr_rsp_i.tag < MemTagWidth'(Ids))
  `ALN_ASSERT(StreamErrAfterRead_A, stream_err_valid_i |-> $past(rd_rsp_error_i))
  `ALN_ASSERT(RecordCountBound_A, 32'(record_count_q) <= RecordDepth)
  `ALN_COVER(TwoRecords_C, push_count >= 2)
  `ALN_COVER(ThreeRecords_C, push_count == 3)
  `ALN_COVER(QueueFull_C, record_count_q == RecordCountWidth'(RecordDepth))
  `ALN_COVER(LogWaits_C, record_count_q != '0 && !err_ready_i)
  `ALN_COVER(RecordLost_C, push_kept != push_count)

endmodule
