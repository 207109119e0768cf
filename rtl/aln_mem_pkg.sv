// Types of the memory port and its tables
package aln_mem_pkg;
  import aln_pkg::*;

  localparam int unsigned ReqIdxWidth = $clog2(MemRequesters);
  localparam int unsigned PageLsb = 12;
  localparam int unsigned PageWidth = MemAddrWidth - PageLsb;
  localparam int unsigned WordIdxWidth = PageLsb - 3;
  localparam int unsigned RdIdxWidth = (ReadIds > 1) ? $clog2(ReadIds) : 1;
  localparam int unsigned WrIdxWidth = (WriteMax > 1) ? $clog2(WriteMax) : 1;
  localparam int unsigned WriteIds = WriteMax;
  localparam int unsigned AddrDepth = 4;
  localparam int unsigned AddrCountWidth = $clog2(AddrDepth + 1);
  localparam int unsigned WorderCountWidth = $clog2(WriteMax + 1);

  // Four slots of a kind let one requester stream an access per cycle, because a slot is counted
  // busy from the grant until the cycle after its access issues, two cycles after its pick. Reads
  // that wait for an overlapping write may take four more read slots, so they never hold up an
  // independent read of their requester.
  localparam int unsigned KindSlots = 4;
  localparam int unsigned WaitSlots = 4;
  localparam int unsigned ReadSlots = KindSlots + WaitSlots;
  localparam int unsigned ReqSlots = ReadSlots + KindSlots;
  localparam int unsigned IssueSlots = MemRequesters * ReqSlots;
  localparam int unsigned IssueSlotIdxWidth = $clog2(IssueSlots);

  typedef logic [ReqIdxWidth-1:0] req_idx_t;
  typedef logic [RdIdxWidth-1:0] rd_idx_t;
  typedef logic [WrIdxWidth-1:0] wr_idx_t;

  // Words touched by an access. Requests stay inside one 4 KB page, so the 8-byte words form
  // one interval of the page and two accesses overlap exactly when their intervals intersect.
  typedef struct packed {
    logic [PageWidth-1:0]    page;
    logic [WordIdxWidth-1:0] first;
    logic [WordIdxWidth-1:0] last;
  } span_t;

  typedef struct packed {
    logic                   write;
    req_idx_t               requester;
    logic [MemTagWidth-1:0] tag;
    aln_maddr_t             addr;
    logic [7:0]             len;
    span_t                  span;
  } access_t;

  typedef struct packed {
    logic [MemTagWidth-1:0] tag;
    logic [DataWidth-1:0]   data;
    logic                   last;
    logic                   error;
  } rbeat_t;

  typedef struct packed {
    logic [MemTagWidth-1:0] tag;
    logic                   error;
  } bresp_t;

  function automatic logic spans_overlap(span_t a, span_t b);
    return (a.page == b.page) && (a.first <= b.last) && (b.first <= a.last);
  endfunction

endpackage
