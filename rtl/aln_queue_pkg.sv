// Types shared by the queue manager and its response stage
package aln_queue_pkg;
  import aln_pkg::*;

  localparam int unsigned LaneLsb = 3;
  localparam int unsigned LaneWidth = (DataBytes / 8 > 1) ? $clog2(DataBytes / 8) : 1;
  localparam int unsigned IssueDepth = 4;
  localparam int unsigned MinElementBytes = 4;

  // Armed bits in the descriptor
  localparam int unsigned ArmPoolLow = 0;
  localparam int unsigned ArmPoolHigh = 1;
  localparam int unsigned ArmQueueHigh = 2;

  typedef enum logic [2:0] {
    QM_ENQ       = 3'd0,
    QM_DEQ       = 3'd1,
    QM_ENQ_PTR   = 3'd2,
    QM_DEQ_PTR   = 3'd3,
    QM_POOL_POP  = 3'd4,
    QM_POOL_PUSH = 3'd5,
    QM_RECV      = 3'd6,
    QM_BAD       = 3'd7
  } qm_class_e;

  typedef enum logic [1:0] {
    LEVEL_SAME = 2'd0,
    LEVEL_UP   = 2'd1,
    LEVEL_DOWN = 2'd2
  } qm_level_e;

  // What the response of an entry's access leads to
  typedef enum logic [2:0] {
    CTX_WRITE       = 3'd0,
    CTX_READ_RESULT = 3'd1,
    CTX_ENQ_BUFFER  = 3'd2,
    CTX_DEQ_SLOT    = 3'd3,
    CTX_RECV_BUFFER = 3'd4
  } qm_ctx_kind_e;

  typedef struct packed {
    qm_ctx_kind_e           kind;
    logic [LaneWidth-1:0]   lane;
    aln_status_e            status;
    aln_gaddr_t             addr;
    logic [LengthWidth-1:0] length;
    aln_opcode_e            opcode;
    aln_gaddr_t             handle;
    aln_core_id_t           src;
    logic [SlotWidth-1:0]   slot;
    aln_domain_t            domain;
    aln_line_t              line;
  } qm_ctx_t;

  typedef struct packed {
    logic                   write;
    aln_maddr_t             addr;
    logic [MemTagWidth-1:0] tag;
    logic [63:0]            data;
  } qm_issue_t;

  // Pool fields of either descriptor kind
  typedef struct packed {
    aln_gaddr_t             base;
    logic [31:0]            top;
    logic [31:0]            capacity;
    logic [15:0]            low;
    logic [15:0]            high;
    logic [LengthWidth-1:0] buffer_bytes;
    logic [3:0]             event_core;
    logic [3:0]             armed;
    logic [7:0]             wait_bound;
  } qm_pool_view_t;

  function automatic qm_pool_view_t pool_view(aln_line_t line);
    // A view reads only the pool fields of each layout
    /* verilator lint_off UNUSEDSIGNAL */
    aln_ring_desc_t ring;
    aln_pool_desc_t pool;
    /* verilator lint_on UNUSEDSIGNAL */
    qm_pool_view_t  view;
    ring = aln_ring_desc_t'(line);
    pool = aln_pool_desc_t'(line);
    if (pool.kind == DESC_POOL) begin
      view = '{
          base: pool.base,
          top: pool.top,
          capacity: pool.capacity,
          low: pool.pool_low,
          high: pool.pool_high,
          buffer_bytes: pool.buffer_bytes,
          event_core: pool.event_core,
          armed: pool.armed,
          wait_bound: pool.wait_bound
      };
    end else begin
      view = '{
          base: ring.pool_base,
          top: ring.pool_top,
          capacity: ring.pool_capacity,
          low: ring.pool_low,
          high: ring.pool_high,
          buffer_bytes: ring.elem_bytes,
          event_core: ring.event_core,
          armed: ring.armed,
          wait_bound: ring.wait_bound
      };
    end
    return view;
  endfunction

  function automatic qm_class_e class_of(aln_opcode_e opcode);
    unique case (opcode)
      OP_ENQ:        return QM_ENQ;
      OP_DEQ:        return QM_DEQ;
      OP_ENQ_PTR:    return QM_ENQ_PTR;
      OP_DEQ_PTR:    return QM_DEQ_PTR;
      OP_POOL_POP:   return QM_POOL_POP;
      OP_POOL_PUSH:  return QM_POOL_PUSH;
      OP_GRAPH_RECV: return QM_RECV;
      default:       return QM_BAD;
    endcase
  endfunction

  function automatic logic [4:0] wake_bit(aln_wait_e list);
    return 5'd1 << list;
  endfunction

  // Payload ring slot: element length above the buffer pointer
  function automatic logic [63:0] slot_word(aln_gaddr_t buffer, logic [LengthWidth-1:0] length);
    logic [63:0] word;
    word = 64'(buffer);
    word[SlotLengthLsb+:LengthWidth] = length;
    return word;
  endfunction

endpackage
