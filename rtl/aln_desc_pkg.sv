// Types shared by the parts of the descriptor cache
package aln_desc_pkg;
  import aln_pkg::*;

  // Sizes
  localparam int unsigned WayWidth = $clog2(DcWays);
  localparam int unsigned MissIdxWidth = (MissRegs > 1) ? $clog2(MissRegs) : 1;
  localparam int unsigned FwdIdxWidth = $clog2(ForwardEntries);
  localparam int unsigned TagWidth = GlobalAddrWidth - LineOffsetWidth;
  localparam int unsigned WbSlots = 4;
  localparam int unsigned SweepWidth = $clog2(DcLines + 1);
  localparam int unsigned SweepCountWidth = $clog2(WbSlots + 1) + 1;
  localparam int unsigned DoneSources = 2;
  localparam int unsigned MissQueueCountWidth = $clog2(OtEntries + 1);
  localparam int unsigned OpenCountWidth = $clog2(OtEntries + 1);
  localparam int unsigned PendCountWidth = $clog2(ForwardEntries + 1);

  typedef logic [TagWidth-1:0] tag_t;

  // Where a line lives: a way of a set, or the spare buffer
  typedef struct packed {
    logic                  extra;
    logic [DcSetWidth-1:0] set;
    logic [WayWidth-1:0]   way;
  } loc_t;

  // Owner of a writeback
  typedef enum logic [1:0] {
    WB_VICTIM = 2'd0,
    WB_DESC   = 2'd1,
    WB_SWEEP  = 2'd2,
    WB_EXTRA  = 2'd3
  } wb_kind_e;

  typedef struct packed {
    wb_kind_e                kind;
    logic [MissIdxWidth-1:0] miss;
    loc_t                    loc;
  } wb_ctx_t;

  localparam int unsigned CtxWidth = $bits(wb_ctx_t);

  typedef enum logic [2:0] {
    MISS_IDLE,
    MISS_VICTIM,
    MISS_WB_WAIT,
    MISS_READ,
    MISS_FILL,
    MISS_INSTALL,
    MISS_REPLAY,
    MISS_ERROR
  } miss_state_e;

  typedef enum logic [2:0] {
    DESC_IDLE,
    DESC_CHECK,
    DESC_WB,
    DESC_WB_WAIT,
    DESC_SWEEP,
    DESC_DRAIN,
    DESC_DONE
  } desc_state_e;

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_READ,
    SNAP_CAPTURE,
    SNAP_SEND
  } snap_state_e;

  function automatic tag_t tag_of(aln_gaddr_t handle);
    return tag_t'(handle >> LineOffsetWidth);
  endfunction

  // Bank arbitration: drains first, then an install, then a snapshot read, then the dispatch
  // read. The banks and the lookup both evaluate it, so the lookup's advance does not wait for
  // a grant that leaves the banks.
  function automatic logic install_go_of(logic [DcWays-1:0] drain_way, logic install_any,
                                         logic install_extra, logic [WayWidth-1:0] install_way);
    return install_any && (install_extra || !drain_way[install_way]);
  endfunction

  function automatic logic snap_go_of(
      logic [DcWays-1:0] drain_way, logic install_any, logic install_extra,
      logic [WayWidth-1:0] install_way, logic snap_pend, loc_t snap_loc,
      logic [ForwardEntries-1:0] fwd_valid, logic [ForwardEntries-1:0] fwd_pend,
      loc_t [ForwardEntries-1:0] fwd_loc);
    logic pending;
    logic install_bank;
    pending = 1'b0;
    for (int i = 0; i < ForwardEntries; i++) begin
      pending |= fwd_valid[i] && fwd_pend[i] && fwd_loc[i] == snap_loc;
    end
    install_bank = install_go_of(drain_way, install_any, install_extra, install_way) &&
        !install_extra;
    return snap_pend && !pending && (snap_loc.extra
        || (!drain_way[snap_loc.way] && !(install_bank && install_way == snap_loc.way)));
  endfunction

  function automatic logic read_free_of(
      logic [DcWays-1:0] drain_way, logic install_any, logic install_extra,
      logic [WayWidth-1:0] install_way, logic snap_pend, loc_t snap_loc,
      logic [ForwardEntries-1:0] fwd_valid, logic [ForwardEntries-1:0] fwd_pend,
      loc_t [ForwardEntries-1:0] fwd_loc, logic [WayWidth-1:0] way);
    logic install_bank;
    logic snap_bank;
    install_bank = install_go_of(drain_way, install_any, install_extra, install_way) &&
        !install_extra;
    snap_bank = snap_go_of(
        drain_way,
        install_any,
        install_extra,
        install_way,
        snap_pend,
        snap_loc,
        fwd_valid,
        fwd_pend,
        fwd_loc
    ) && !snap_loc.extra;
    return !drain_way[way] && !(install_bank && install_way == way)
        && !(snap_bank && snap_loc.way == way);
  endfunction

  function automatic logic is_desc_op(aln_opcode_e opcode);
    return opcode == OP_DESC_FLUSH || opcode == OP_DESC_INVALIDATE || opcode == OP_FLUSH_ALL;
  endfunction

endpackage
