// Page decode shared by the write and read sides of the core front end
package aln_core_fe_pkg;
  import aln_pkg::*;

  localparam int unsigned FeSlots = LocalCores * CoreSlots;
  localparam int unsigned FeSlotIdxWidth = $clog2(FeSlots);
  localparam int unsigned FeCoreWidth = $clog2(LocalCores);
  localparam int unsigned PageWidth = 4;
  localparam int unsigned OffsetWidth = 12;
  localparam int unsigned FirstDecerrPage = LocalCores + 2;

  typedef logic [LocalCores-1:0][CoreSlots-1:0] fe_slot_vec_t;
  typedef logic [LocalCores-1:0][63:0] fe_stage_t;

  typedef enum logic [1:0] {
    AccessLocal,
    AccessReg,
    AccessSlverr,
    AccessDecerr
  } fe_access_e;

  // One accepted AXI burst
  typedef struct packed {
    logic [SubIdWidth-1:0]   id;
    logic [SubAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic                    fixed;
    logic                    priv;
  } fe_axi_req_t;

  function automatic fe_access_e fe_classify(logic [SubAddrWidth-1:0] addr, logic priv);
    logic [  PageWidth-1:0] page;
    logic [OffsetWidth-1:0] offset;
    page   = addr[OffsetWidth+:PageWidth];
    offset = addr[OffsetWidth-1:0] & ~OffsetWidth'(7);
    if (32'(page) >= FirstDecerrPage) begin
      return AccessDecerr;
    end else if (32'(page) >= LocalCores) begin
      return priv ? AccessReg : AccessSlverr;
    end else if (offset == PG_CQ_HEAD || offset == PG_CQ_TAIL) begin
      return AccessReg;
    end
    return AccessLocal;
  endfunction

  function automatic logic [1:0] fe_worse(logic [1:0] a, logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

endpackage
