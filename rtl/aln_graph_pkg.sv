// Types and constants of the graph copy unit
package aln_graph_pkg;
  import aln_pkg::*;

  // Sizes
  localparam int unsigned ObjectEntries = VisitedEntries / 4;
  localparam int unsigned VisitedWays = 4;
  localparam int unsigned VisitedSets = VisitedEntries / VisitedWays;
  localparam int unsigned LocWidth = 20;
  localparam int unsigned HashBitsWidth = 5;
  localparam int unsigned HashMinBits = 7;
  localparam int unsigned HashMaxBits = LocWidth;
  localparam int unsigned OffsetWidth = XferLenWidth;
  localparam int unsigned RobDepth = 16;
  localparam int unsigned RobIdxWidth = $clog2(RobDepth);
  localparam int unsigned Probes = 8;
  localparam int unsigned ProbeIdxWidth = $clog2(Probes);
  localparam int unsigned RecordsPerBurst = MaxBurstBytes / 8;
  localparam int unsigned KeyWidth = MemAddrWidth - 3;
  localparam int unsigned TypeIdxWidth = 12;

  // Memory tags of the unit's sources
  // Type word reads use TagType and the tag above it, one for each object head slot
  localparam logic [MemTagWidth-1:0] TagType = MemTagWidth'(8'h20);
  localparam logic [MemTagWidth-1:0] TagEntry = MemTagWidth'(8'h22);
  localparam logic [MemTagWidth-1:0] TagWrite = MemTagWidth'(8'h40);
  localparam logic [MemTagWidth-1:0] TagHashWrite = MemTagWidth'(8'h41);
  localparam logic [MemTagWidth-1:0] TagListWrite = MemTagWidth'(8'h42);
  localparam logic [MemTagWidth-1:0] TagRefill = MemTagWidth'(8'h50);
  localparam logic [MemTagWidth-1:0] TagProbe = MemTagWidth'(8'h80);

  typedef logic [KeyWidth-1:0] aln_graph_key_t;
  typedef logic [LocWidth-1:0] aln_graph_loc_t;
  typedef logic [OffsetWidth-1:0] aln_graph_offset_t;

  // Worklist record, one 8-byte word in the scratch worklist region
  typedef struct packed {
    logic [6:0]     reserved;
    aln_graph_loc_t loc;
    logic           in_hash;
    aln_graph_key_t key;
    logic [2:0]     zero;
  } aln_graph_record_t;

  // Hash slot, one 8-byte word in the scratch hash region
  typedef struct packed {
    logic              valid;
    logic [7:0]        reserved;
    aln_graph_offset_t offset;
    aln_graph_key_t    key;
    logic [2:0]        zero;
  } aln_graph_slot_t;

  // Scratch layout, derived from SCRATCH_BASE and SCRATCH_SIZE
  typedef struct packed {
    logic [32:0]              out_limit;
    aln_maddr_t               list_base;
    logic [31:0]              list_records;
    aln_maddr_t               hash_base;
    logic [HashBitsWidth-1:0] hash_bits;
    logic                     spill_ok;
  } aln_graph_layout_t;

endpackage
