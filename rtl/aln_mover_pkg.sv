// Types shared by the payload mover and its parts
package aln_mover_pkg;
  import aln_pkg::*;

  localparam int unsigned BeatOffsetWidth = $clog2(DataBytes);
  localparam int unsigned BurstOffsetWidth = $clog2(MaxBurstBytes);
  localparam int unsigned PacketBeats = MaxChunkBytes / DataBytes + 1;
  localparam int unsigned CtxBeats = 2 ** $clog2(PacketBeats);
  localparam int unsigned CtxBeatWidth = $clog2(CtxBeats);
  localparam int unsigned PacketBeatWidth = $clog2(PacketBeats + 1);
  localparam int unsigned ReadsPerPacket = 4;
  localparam int unsigned ReadIdxWidth = $clog2(ReadsPerPacket);
  localparam int unsigned ExpectSlots = AsyncTags + 1;
  localparam int unsigned ExpectEntries = LocalCores * ExpectSlots;
  localparam int unsigned ExpectIdxWidth = $clog2(ExpectEntries);
  localparam int unsigned SegCountWidth = 6;
  localparam int unsigned DefaultGrantBudget = 4096;
  localparam int unsigned BudgetWidth = 17;

  // Who asked for a stream, and so who hears of its end
  typedef enum logic [1:0] {
    ORIGIN_GRANT = 2'd0,
    ORIGIN_QUEUE = 2'd1,
    ORIGIN_GRAPH = 2'd2
  } mv_origin_e;

  // One outgoing stream: local source, remote destination
  typedef struct packed {
    mv_origin_e              origin;
    aln_domain_t             domain;
    aln_ot_idx_t             entry;
    aln_maddr_t              src;
    aln_gaddr_t              dst;
    logic [XferLenWidth-1:0] bytes;
    aln_xfer_kind_e          kind;
    logic [XferIdWidth-1:0]  xfer_id;
    logic [XferLenWidth-1:0] total;
    logic                    last;
    aln_core_id_t            initiator;
    aln_opcode_e             opcode;
  } mv_job_t;

  typedef struct packed {
    mv_origin_e              origin;
    aln_ot_idx_t             entry;
    logic                    error;
    logic [XferLenWidth-1:0] bytes;
  } mv_done_t;

  // Read tags carry the context and the read's place within its packet
  function automatic logic [MemTagWidth-1:0] read_tag(logic [MoverIdxWidth-1:0] ctx,
                                                      logic [ReadIdxWidth-1:0] idx);
    return MemTagWidth'({ctx, idx});
  endfunction

  // The transfer of a sink write, kept with the write's ID
  typedef struct packed {
    logic                   deq;
    logic [MemTagWidth-2:0] index;
  } mv_wtag_t;

  // Verdict of the sink's header check on one packet, with what its writes need
  typedef struct packed {
    logic                       accept;
    aln_maddr_t                 addr;
    logic [ChunkLenWidth-1:0]   bytes;
    logic [ChunkLenWidth-1:0]   first;
    logic [PacketBeatWidth-1:0] beats;
    mv_wtag_t                   xfer;
    logic [XferLenWidth-1:0]    offset;
  } mv_decision_t;

  // Beats that cover bytes starting at lane offset
  function automatic logic [PacketBeatWidth-1:0] beats_of(logic [BeatOffsetWidth-1:0] offset,
                                                          logic [ChunkLenWidth-1:0] bytes);
    logic [ChunkLenWidth:0] span;
    span = (ChunkLenWidth + 1)'(offset) + (ChunkLenWidth + 1)'(bytes)
           + (ChunkLenWidth + 1)'(DataBytes - 1);
    return PacketBeatWidth'(span >> BeatOffsetWidth);
  endfunction

  // Bytes up to the next 256-byte boundary, so no access crosses 4 KB either
  function automatic logic [ChunkLenWidth-1:0] burst_bytes(logic [BurstOffsetWidth-1:0] offset,
                                                           logic [ChunkLenWidth-1:0] left);
    logic [ChunkLenWidth-1:0] room;
    room = ChunkLenWidth'(MaxBurstBytes) - ChunkLenWidth'(offset);
    return (left < room) ? left : room;
  endfunction

endpackage
