// Types shared by the decision and response halves of the atomic sequencer
package aln_atomic_pkg;
  import aln_pkg::*;
  import aln_queue_pkg::qm_last_t;

  localparam int unsigned LaneLsb = 3;
  localparam int unsigned LaneWidth = (DataBytes / 8 > 1) ? $clog2(DataBytes / 8) : 1;

  typedef enum logic [1:0] {
    CTX_WRITES   = 2'd0,
    CTX_POP_NEXT = 2'd1,
    CTX_DEQ_NEXT = 2'd2
  } at_ctx_kind_e;

  typedef struct packed {
    at_ctx_kind_e         kind;
    logic [LaneWidth-1:0] lane;
    aln_gaddr_t           node;
    aln_opcode_e          opcode;
    aln_gaddr_t           handle;
    aln_core_id_t         src;
    aln_domain_t          domain;
    aln_line_t            line;
  } at_ctx_t;

  typedef struct packed {
    logic                   write;
    logic                   pair;
    aln_maddr_t             addr0;
    logic [63:0]            data0;
    aln_maddr_t             addr1;
    logic [63:0]            data1;
    logic [MemTagWidth-1:0] tag;
  } at_issue_t;

  // A node must be an aligned, non-null address on the handle's own tile
  function automatic logic node_valid(logic [63:0] node, aln_gaddr_t handle);
    return node[GlobalAddrWidth-1:0] != '0 && node[2:0] == 3'd0
        && node[63:GlobalAddrWidth] == '0 && home_of(node[GlobalAddrWidth-1:0]) == home_of(handle);
  endfunction

  // Nodes are 8-byte aligned where they are checked, so the last byte needs no adder
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic qm_last_t node_last(logic [63:0] node);
    return {1'b0, node[GlobalAddrWidth-1:3], 3'b111};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
