// Types and checks shared by the queue manager, its stages and the atomic sequencer
package aln_queue_pkg;
  import aln_pkg::*;

  localparam int unsigned LaneLsb = 3;
  localparam int unsigned LaneWidth = (DataBytes / 8 > 1) ? $clog2(DataBytes / 8) : 1;
  localparam int unsigned IssueDepth = 4;
  localparam int unsigned MinElementBytes = 4;

  // Valid bit of a ring's pool top cache in its engine word
  localparam int unsigned PoolCacheValid = 63;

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
    CTX_RECV_BUFFER = 3'd4,
    CTX_LIST_NEXT   = 3'd5,
    CTX_LIST_TAKE   = 3'd6
  } qm_ctx_kind_e;

  typedef struct packed {
    qm_ctx_kind_e            kind;
    logic                    list;
    aln_gaddr_t              element;
    logic [LengthWidth-1:0]  element_bytes;
    logic [LaneWidth-1:0]    lane;
    aln_status_e             status;
    aln_gaddr_t              addr;
    logic [XferLenWidth-1:0] length;
    aln_opcode_e             opcode;
    aln_gaddr_t              handle;
    aln_core_id_t            src;
    logic [SlotWidth-1:0]    slot;
    aln_domain_t             domain;
    logic                    hold;
    aln_line_t               line;
  } qm_ctx_t;

  typedef struct packed {
    logic                   write;
    aln_maddr_t             addr;
    logic [MemTagWidth-1:0] tag;
    logic [63:0]            data;
  } qm_issue_t;

  // Pool fields of either descriptor kind
  typedef struct packed {
    aln_gaddr_t              base;
    logic [31:0]             top;
    logic [31:0]             capacity;
    logic [15:0]             low;
    logic [15:0]             high;
    logic [XferLenWidth-1:0] buffer_bytes;
    logic [3:0]              event_core;
    logic [3:0]              armed;
    logic [7:0]              wait_bound;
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
          buffer_bytes: XferLenWidth'(ring.elem_bytes),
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

  typedef logic [WindowsPerDomain-1:0] qm_hits_t;

  // Inclusive last byte of a range, with a carry bit that fails every window on wrap
  typedef logic [GlobalAddrWidth:0] qm_last_t;

  // Pipeline records of the decision path
  typedef struct packed {
    aln_op_t     op;
    logic        line_valid;
    logic        faulted;
    aln_line_t   line;
    qm_class_e   op_class;
    logic        second;
    logic        ring_desc;
    logic        pool_desc;
    logic        list_desc;
    logic [31:0] occupancy;
    logic [31:0] count_up;
    logic [31:0] count_down;
    logic        count_one;
    aln_maddr_t  link_addr;
    aln_gaddr_t  operand_first;
    logic [31:0] tail_next;
    logic [31:0] head_next;
    logic [31:0] pending_up;
    logic [31:0] pending_down;
    logic [31:0] top_down;
    logic [31:0] top_up;
    logic [32:0] capacity;
    logic [31:0] ring_index;
    logic        top_zero;
    logic        top_full;
    logic        home_ok;
    logic        length_ok;
    logic        checked;
    qm_last_t    ring_last;
    qm_last_t    pool_last;
    qm_last_t    operand_last;
    aln_gaddr_t  buffer;
  } qm_stage_a_t;

  typedef struct packed {
    qm_stage_a_t a;
    logic [32:0] used;
    aln_maddr_t  slot_addr;
    aln_maddr_t  pool_addr;
    logic        occupancy_zero;
    logic        low_hit_pop;
    logic        high_ok_pop;
    logic        high_hit_push;
    logic        low_ok_push;
    logic        queue_hit_publish;
    logic        queue_ok_consume;
    qm_hits_t    ring_hits;
    qm_hits_t    pool_hits;
    qm_hits_t    operand_hits;
  } qm_stage_b_t;

  // Windows of the domain that hold first..last with every needed right. The range is compared
  // here and the hits are ORed a stage later, to keep 48-bit compares apart from the decision.
  function automatic qm_hits_t window_hits(aln_window_t [WindowsPerDomain-1:0] windows,
                                           aln_gaddr_t first, qm_last_t last, aln_rights_t needed);
    qm_hits_t hits;
    for (int w = 0; w < WindowsPerDomain; w++) begin
      hits[w] = (windows[w].rights & needed) == needed && windows[w].base <= first
          && !last[GlobalAddrWidth] && last[GlobalAddrWidth-1:0] <= windows[w].limit;
    end
    return hits;
  endfunction

  // Last byte of a buffer of the given length, taking a length of 0 as one byte
  function automatic qm_last_t buffer_last(aln_gaddr_t first, logic [XferLenWidth-1:0] length);
    logic [XferLenWidth-1:0] bytes;
    bytes = (length == '0) ? XferLenWidth'(1) : length;
    return {1'b0, first} + qm_last_t'(bytes) - qm_last_t'(1);
  endfunction

  // Last byte of an element with its link word, or of a node
  function automatic qm_last_t element_last(aln_gaddr_t first, logic [LengthWidth-1:0] length);
    return {1'b0, first} + qm_last_t'(length) + qm_last_t'(LinkHeaderBytes) - qm_last_t'(1);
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
