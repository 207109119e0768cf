// Shared parameters, types and layouts of the near-memory engine
package aln_pkg;

  // Build parameters
`ifdef ALN_TINY
  localparam int unsigned DataWidth = 128;
  localparam int unsigned OtEntries = 4;
  localparam int unsigned ReadIds = 2;
  localparam int unsigned WriteMax = 4;
  localparam int unsigned DcLines = 8;
  localparam int unsigned Domains = 2;
  localparam int unsigned WindowsPerDomain = 2;
  localparam int unsigned VisitedEntries = 64;
  localparam int unsigned MissRegs = 1;
  localparam int unsigned WaitHandles = 2;
  localparam int unsigned Tiles = 2;
`elsif ALN_SMALL
  localparam int unsigned DataWidth = 128;
  localparam int unsigned OtEntries = 16;
  localparam int unsigned ReadIds = 8;
  localparam int unsigned WriteMax = 16;
  localparam int unsigned DcLines = 64;
  localparam int unsigned Domains = 4;
  localparam int unsigned WindowsPerDomain = 4;
  localparam int unsigned VisitedEntries = 1024;
  localparam int unsigned MissRegs = 2;
  localparam int unsigned WaitHandles = 4;
  localparam int unsigned Tiles = 128;
`else
  localparam int unsigned DataWidth = 256;
  localparam int unsigned OtEntries = 64;
  localparam int unsigned ReadIds = 32;
  localparam int unsigned WriteMax = 32;
  localparam int unsigned DcLines = 256;
  localparam int unsigned Domains = 16;
  localparam int unsigned WindowsPerDomain = 8;
  localparam int unsigned VisitedEntries = 4096;
  localparam int unsigned MissRegs = 4;
  localparam int unsigned WaitHandles = 16;
  localparam int unsigned Tiles = 128;
`endif

  // Fixed sizes
  localparam int unsigned LocalCores = 8;
  localparam int unsigned CoreSlots = LocalCores + 1;
  localparam int unsigned EngineSlot = LocalCores;
  localparam int unsigned AsyncTags = 8;
  localparam int unsigned SyncSlot = AsyncTags;
  localparam int unsigned EngineCmds = 4;
  localparam int unsigned MoverContexts = 16;
  localparam int unsigned AdmEntries = Tiles * CoreSlots;
  localparam int unsigned DcWays = 4;
  localparam int unsigned DcSets = DcLines / DcWays;
  localparam int unsigned ForwardEntries = 4;
  localparam int unsigned ErrorLogDepth = 16;
  localparam int unsigned MemRequesters = 6;
  localparam int unsigned L2Requesters = 3;

  // Derived widths
  localparam int unsigned DataBytes = DataWidth / 8;
  localparam int unsigned FlitWidth = DataWidth;
  localparam int unsigned TileWidth = 7;
  localparam int unsigned CoreIdxWidth = 4;
  localparam int unsigned SlotWidth = 4;
  localparam int unsigned DomainWidth = 4;
  localparam int unsigned OtIdxWidth = (OtEntries > 1) ? $clog2(OtEntries) : 1;
  localparam int unsigned AdmIdxWidth = $clog2(AdmEntries);
  localparam int unsigned DcSetWidth = (DcSets > 1) ? $clog2(DcSets) : 1;
  localparam int unsigned MoverIdxWidth = $clog2(MoverContexts);
  localparam int unsigned GlobalAddrWidth = 48;
  localparam int unsigned MemAddrWidth = 36;
  localparam int unsigned HomeTileLsb = 36;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned WordsPerLine = LineBytes / 8;
  localparam int unsigned LengthWidth = 13;
  localparam int unsigned XferLenWidth = 19;
  localparam int unsigned XferMaxBytes = 262144;
  localparam int unsigned WaitBudgetWidth = 16;
  localparam int unsigned MemTagWidth = 8;
  // Completion tracker: one slot per outstanding memory write, and the tag bit of its writes
  localparam int unsigned TrackEntries = WriteMax;
  localparam int unsigned TrackIdxWidth = (TrackEntries > 1) ? $clog2(TrackEntries) : 1;
  localparam int unsigned TrackTagBit = MemTagWidth - 1;
  localparam int unsigned MemLenWidth = 9;
  localparam int unsigned MaxBurstBytes = 256;
  localparam int unsigned MaxChunkBytes = 512;
  localparam int unsigned ChunkLenWidth = 10;
  localparam int unsigned XferIdWidth = 9;
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned QuotaWidth = OtIdxWidth + 1;
  localparam int unsigned CounterWidth = 48;

  // Address and identity types
  typedef logic [GlobalAddrWidth-1:0] aln_gaddr_t;
  typedef logic [MemAddrWidth-1:0] aln_maddr_t;
  typedef logic [TileWidth-1:0] aln_tile_t;
  typedef logic [DomainWidth-1:0] aln_domain_t;
  typedef logic [OtIdxWidth-1:0] aln_ot_idx_t;
  typedef logic [LineBits-1:0] aln_line_t;

  // Core slot 0..7 is a local core, EngineSlot carries engine commands
  typedef struct packed {
    aln_tile_t               tile;
    logic [CoreIdxWidth-1:0] core;
  } aln_core_id_t;

  // Opcodes
  typedef enum logic [5:0] {
    OP_FETCH_ADD        = 6'h00,
    OP_CAS              = 6'h01,
    OP_SEM_WAIT         = 6'h02,
    OP_SEM_POST         = 6'h03,
    OP_STACK_PUSH       = 6'h04,
    OP_STACK_POP        = 6'h05,
    OP_LIST_ENQ         = 6'h06,
    OP_LIST_DEQ         = 6'h07,
    OP_ENQ              = 6'h08,
    OP_DEQ              = 6'h09,
    OP_ENQ_PTR          = 6'h0a,
    OP_DEQ_PTR          = 6'h0b,
    OP_POOL_POP         = 6'h0c,
    OP_POOL_PUSH        = 6'h0d,
    OP_GRAPH_COPY       = 6'h10,
    OP_GRAPH_WRITEBACK  = 6'h11,
    OP_GRAPH_INVALIDATE = 6'h12,
    OP_GRAPH_RECV       = 6'h13,
    OP_RANGE_WRITEBACK  = 6'h18,
    OP_RANGE_INVALIDATE = 6'h19,
    OP_DESC_FLUSH       = 6'h1a,
    OP_DESC_INVALIDATE  = 6'h1b,
    OP_FLUSH_ALL        = 6'h1c
  } aln_opcode_e;

  // Opcode field of a watermark event in a completion queue entry, used by no command
  localparam logic [5:0] WatermarkEventOpcode = 6'h3f;

  // Execute unit that serves an opcode
  typedef enum logic [2:0] {
    UNIT_ATOMIC = 3'd0,
    UNIT_QUEUE  = 3'd1,
    UNIT_GRAPH  = 3'd2,
    UNIT_MAINT  = 3'd3,
    UNIT_DESC   = 3'd4,
    UNIT_NONE   = 3'd7
  } aln_unit_e;

  // Completion status
  typedef enum logic [3:0] {
    ST_OK          = 4'h0,
    ST_DENIED      = 4'h1,
    ST_BAD_DESC    = 4'h2,
    ST_BAD_OP      = 4'h3,
    ST_EMPTY       = 4'h4,
    ST_FULL        = 4'h5,
    ST_TIMEOUT     = 4'h6,
    ST_CANCELLED   = 4'h7,
    ST_MEM_ERROR   = 4'h8,
    ST_GRAPH_SIZE  = 4'h9,
    ST_GRAPH_SPACE = 4'ha,
    ST_GRAPH_TYPE  = 4'hb,
    ST_GRAPH_ADDR  = 4'hc,
    ST_CAS_FAIL    = 4'hd
  } aln_status_e;

  // Domain window rights
  typedef struct packed {
    logic copy;
    logic admin;
    logic write;
    logic read;
    logic consume;
    logic produce;
    logic atomic;
  } aln_rights_t;

  typedef struct packed {
    aln_gaddr_t  base;
    aln_gaddr_t  limit;
    aln_rights_t rights;
  } aln_window_t;

  // Command as launched by a core and carried by CMD
  typedef struct packed {
    aln_opcode_e                opcode;
    aln_gaddr_t                 handle;
    logic [63:0]                operand0;
    logic [63:0]                operand1;
    logic [63:0]                operand2;
    logic [LengthWidth-1:0]     length;
    logic [WaitBudgetWidth-1:0] wait_budget;
    aln_domain_t                domain;
    aln_core_id_t               src;
    logic [SlotWidth-1:0]       slot;
  } aln_cmd_t;

  // Completion of one command, carried by RESULT. pushed tells a DEQ's initiator that bytes
  // follow, whatever the status.
  typedef struct packed {
    logic                 pushed;
    aln_core_id_t         dst;
    logic [SlotWidth-1:0] slot;
    aln_opcode_e          opcode;
    aln_status_e          status;
    logic [63:0]          result0;
    logic [63:0]          result1;
  } aln_result_t;

  // Open tracked writes of the handle in the queue manager's decision stage
  typedef struct packed {
    logic [TrackEntries-1:0]  open;
    logic                     failed;
    logic                     answer;
    logic [TrackIdxWidth-1:0] answer_slot;
    logic                     answer_error;
    logic [TrackIdxWidth-1:0] take_slot;
  } aln_track_watch_t;

  // Earlier tracked writes that a tracked result waits for, whether the result has a write of its
  // own, and the queue manager's slot reservations for completions of its response side
  typedef struct packed {
    logic [TrackEntries-1:0] open;
    logic                    doomed;
    logic                    no_write;
    logic                    reserve;
    logic                    unreserve;
  } aln_track_dep_t;

  // Per ordering table entry, the tracked writes of its handle that were out at its last park or
  // access in the queue manager: whether some are still out and whether one of them failed
  typedef struct packed {
    logic [OtEntries-1:0] open;
    logic [OtEntries-1:0] doomed;
  } aln_entry_deps_t;

  // Home grants one chunk of a payload to the sender
  typedef struct packed {
    aln_core_id_t             dst;
    logic [SlotWidth-1:0]     slot;
    aln_gaddr_t               src_addr;
    aln_gaddr_t               dst_addr;
    logic [ChunkLenWidth-1:0] bytes;
    logic [XferLenWidth-1:0]  total;
    logic                     last;
    logic [XferIdWidth-1:0]   xfer_id;
  } aln_grant_t;

  // Kind of transfer a DATA packet belongs to
  typedef enum logic [1:0] {
    XFER_ENQ   = 2'd0,
    XFER_DEQ   = 2'd1,
    XFER_GRAPH = 2'd2
  } aln_xfer_kind_e;

  // DATA header; beats follow, each lane placed at its destination byte offset
  typedef struct packed {
    aln_xfer_kind_e           kind;
    logic [XferIdWidth-1:0]   xfer_id;
    aln_gaddr_t               dst_addr;
    logic [ChunkLenWidth-1:0] bytes;
    logic                     last;
    logic                     error;
    logic [XferLenWidth-1:0]  total;
  } aln_data_hdr_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [DataBytes-1:0] strb;
    logic                 last;
  } aln_data_beat_t;

  // Mesh link
  typedef enum logic [1:0] {
    VC_REQ  = 2'd0,
    VC_RSP  = 2'd1,
    VC_BULK = 2'd2
  } aln_vc_e;

  localparam int unsigned VcCount = 3;

  typedef enum logic [2:0] {
    MSG_CMD    = 3'd0,
    MSG_GRANT  = 3'd1,
    MSG_RESULT = 3'd2,
    MSG_CREDIT = 3'd3,
    MSG_DATA   = 3'd4
  } aln_msg_e;

  typedef struct packed {
    logic [FlitWidth-1:0] data;
    logic                 last;
    aln_vc_e              vc;
  } aln_flit_t;

  // Routing header in the low bits of every head flit
  typedef struct packed {
    logic [8:0] flits;
    aln_msg_e   msg;
    aln_tile_t  src_tile;
    aln_tile_t  dst_tile;
  } aln_route_hdr_t;

  localparam int unsigned RouteHdrWidth = $bits(aln_route_hdr_t);
  localparam int unsigned MsgBodyLsb = 32;

  // Request credits returned to one source tile
  typedef struct packed {
    aln_tile_t            tile;
    logic [CoreSlots-1:0] cores;
  } aln_credit_t;

  localparam int unsigned RxBufferFlits = 16;

  // Ordering table dispatch
  typedef enum logic [1:0] {
    PHASE_FIRST  = 2'd0,
    PHASE_SECOND = 2'd1,
    PHASE_WAKE   = 2'd2
  } aln_phase_e;

  typedef struct packed {
    aln_ot_idx_t             entry;
    aln_phase_e              phase;
    logic                    xfer_error;
    logic [XferLenWidth-1:0] xfer_bytes;
    aln_cmd_t                cmd;
  } aln_op_t;

  // Dispatch with the handle's line, from the descriptor cache
  typedef struct packed {
    aln_op_t   op;
    logic      line_valid;
    logic      faulted;
    aln_line_t line;
  } aln_exec_t;

  // Wait lists of a parked operation, by awaited resource
  typedef enum logic [2:0] {
    WAIT_ENQ       = 3'd0,
    WAIT_DEQ       = 3'd1,
    WAIT_POOL_POP  = 3'd2,
    WAIT_POOL_PUSH = 3'd3,
    WAIT_SEM       = 3'd4
  } aln_wait_e;
  localparam int unsigned WaitLists = 5;

  // What an execute unit did with an operation
  typedef struct packed {
    aln_ot_idx_t entry;
    logic        line_write;
    logic        faulted;
    aln_line_t   line;
    logic        release_token;
    logic        complete;
    logic        track;
    logic        await_second;
    logic        park;
    aln_wait_e   wait_list;
    logic [4:0]  wake;
    aln_status_e status;
    logic [63:0] result0;
    logic [63:0] result1;
  } aln_done_t;

  // Where the ordering table keeps the result words of a completion
  typedef enum logic [1:0] {
    RES_NONE   = 2'd0,
    RES_ATOMIC = 2'd1,
    RES_QUEUE  = 2'd2,
    RES_GRAPH  = 2'd3
  } aln_res_source_e;

  // Payload mover transfer request from the home pipeline
  typedef enum logic [1:0] {
    MOVE_RECV = 2'd0,
    MOVE_PUSH = 2'd1,
    MOVE_COPY = 2'd2
  } aln_move_e;

  typedef struct packed {
    aln_move_e               kind;
    aln_ot_idx_t             entry;
    aln_domain_t             domain;
    aln_core_id_t            initiator;
    logic [SlotWidth-1:0]    slot;
    aln_gaddr_t              src_addr;
    aln_gaddr_t              dst_addr;
    logic [XferLenWidth-1:0] length;
    aln_xfer_kind_e          xfer_kind;
  } aln_move_t;

  typedef struct packed {
    aln_ot_idx_t             entry;
    logic                    error;
    logic [XferLenWidth-1:0] bytes;
  } aln_move_done_t;

  // Graph unit to the mover: a chunk grant of the copy's output, or with 0 bytes the answer to
  // the buffer grant (the length notice, or the failed last packet when last is set). The grant's
  // dst names the core that launched the copy, for the error log.
  typedef struct packed {
    aln_domain_t domain;
    aln_grant_t  grant;
  } aln_graph_job_t;

  // Initiator registers where a dequeue's payload will land
  typedef struct packed {
    logic [CoreIdxWidth-1:0] core;
    logic [SlotWidth-1:0]    slot;
    aln_gaddr_t              dst_addr;
    logic [LengthWidth-1:0]  length;
    logic                    cancel;
    aln_tile_t               home;
  } aln_expect_t;

  typedef struct packed {
    logic [CoreIdxWidth-1:0] core;
    logic [SlotWidth-1:0]    slot;
    logic                    error;
    logic [LengthWidth-1:0]  bytes;
  } aln_expect_done_t;

  // Memory port requester side
  typedef struct packed {
    logic                   write;
    aln_maddr_t             addr;
    logic [MemLenWidth-1:0] bytes;
    logic [MemTagWidth-1:0] tag;
  } aln_mem_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [DataBytes-1:0] strb;
    logic                 last;
  } aln_mem_wdata_t;

  typedef struct packed {
    logic                   write;
    logic [MemTagWidth-1:0] tag;
    logic [DataWidth-1:0]   data;
    logic                   last;
    logic                   error;
  } aln_mem_rsp_t;

  typedef enum logic [2:0] {
    MEMREQ_DESC   = 3'd0,
    MEMREQ_QUEUE  = 3'd1,
    MEMREQ_ATOMIC = 3'd2,
    MEMREQ_MOVER  = 3'd3,
    MEMREQ_GRAPH  = 3'd4,
    MEMREQ_NOTIFY = 3'd5
  } aln_mem_requester_e;

  // L2 line commands
  typedef enum logic [1:0] {
    L2_WRITEBACK  = 2'd1,
    L2_INVALIDATE = 2'd2,
    L2_WB_INV     = 2'd3
  } aln_l2_op_e;

  typedef struct packed {
    aln_l2_op_e op;
    logic [MemAddrWidth-1:LineOffsetWidth] line;
  } aln_l2_req_t;

  // Range of lines for the maintenance unit
  typedef struct packed {
    aln_l2_op_e            op;
    aln_maddr_t            addr;
    logic [31:0]           bytes;
    logic [OtIdxWidth-1:0] entry;
  } aln_maint_req_t;

  // AXI widths
  localparam int unsigned SubIdWidth = 8;
  localparam int unsigned SubAddrWidth = 16;
  localparam int unsigned ManIdWidth = 6;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PrivPage = LocalCores;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } aln_axi_resp_e;

  // Command page offsets
  localparam logic [11:0] PG_HANDLE = 12'h000;
  localparam logic [11:0] PG_OPERAND0 = 12'h008;
  localparam logic [11:0] PG_OPERAND1 = 12'h010;
  localparam logic [11:0] PG_OPERAND2 = 12'h018;
  localparam logic [11:0] PG_LAUNCH = 12'h020;
  localparam logic [11:0] PG_SYNC_STATUS = 12'h040;
  localparam logic [11:0] PG_SYNC_RESULT0 = 12'h048;
  localparam logic [11:0] PG_SYNC_RESULT1 = 12'h050;
  localparam logic [11:0] PG_SLOT_BUSY = 12'h058;
  localparam logic [11:0] PG_CQ_HEAD = 12'h060;
  localparam logic [11:0] PG_CQ_TAIL = 12'h068;

  // Launch word written to PG_LAUNCH
  typedef struct packed {
    logic [WaitBudgetWidth-1:0] wait_budget;
    logic [2:0]                 reserved_47_45;
    logic [LengthWidth-1:0]     length;
    logic [12:0]                reserved_31_19;
    logic [2:0]                 tag;
    logic                       async;
    logic [8:0]                 reserved_14_6;
    aln_opcode_e                opcode;
  } aln_launch_t;

  // Completion queue entry, 16 bytes
  typedef struct packed {
    logic        phase;
    logic [3:0]  reserved_126_123;
    logic [2:0]  tag;
    logic [1:0]  reserved_119_118;
    aln_opcode_e opcode;
    logic [3:0]  reserved_111_108;
    aln_status_e status;
    logic [39:0] result1;
    logic [63:0] result0;
  } aln_cq_entry_t;

  // Privileged pages: configuration, log and counters on PrivPage, domain windows on WindowPage
  localparam int unsigned WindowPage = LocalCores + 1;
  localparam int unsigned WindowStride = 32;
  localparam int unsigned CounterStride = 64;
  localparam int unsigned ErrRecordStride = 16;
  localparam logic [11:0] PRIV_CORE_DOMAIN = 12'h000;
  localparam logic [11:0] PRIV_DOM_WEIGHT = 12'h008;
  localparam logic [11:0] PRIV_DOM_QUOTA = 12'h010;
  localparam logic [11:0] PRIV_MEM_SHARE = 12'h020;
  localparam logic [11:0] PRIV_GRANT_BUDGET = 12'h028;
  localparam logic [11:0] PRIV_SCRATCH_BASE = 12'h030;
  localparam logic [11:0] PRIV_SCRATCH_SIZE = 12'h038;
  localparam logic [11:0] PRIV_ERR_STATUS = 12'h040;
  localparam logic [11:0] PRIV_ERR_CLEAR = 12'h048;
  localparam logic [11:0] PRIV_CTRL = 12'h050;
  localparam logic [11:0] PRIV_EVENT_DROPS = 12'h058;
  localparam logic [11:0] PRIV_CQ_BASE = 12'h100;
  localparam logic [11:0] PRIV_CQ_CFG = 12'h140;
  localparam logic [11:0] PRIV_ERR_LOG = 12'h200;
  localparam logic [11:0] PRIV_COUNTERS = 12'h400;

  // Per-core completion queue and coalescing settings
  typedef struct packed {
    aln_maddr_t  base;
    logic [4:0]  size_log2;
    logic [7:0]  coal_count;
    logic [15:0] coal_timeout;
    logic        enable;
  } aln_cq_cfg_t;

  // Configuration distributed from the registers
  typedef struct packed {
    aln_window_t [Domains-1:0][WindowsPerDomain-1:0] window;
    logic [Domains-1:0][WeightWidth-1:0]             weight;
    logic [Domains-1:0][QuotaWidth-1:0]              quota;
    aln_domain_t [LocalCores-1:0]                    core_domain;
    logic [MemRequesters-1:0][WeightWidth-1:0]       mem_share;
    logic [15:0]                                     grant_budget;
    aln_gaddr_t                                      scratch_base;
    logic [31:0]                                     scratch_bytes;
    aln_cq_cfg_t [LocalCores-1:0]                    cq;
    logic [LocalCores-1:0]                           error_irq_core;
  } aln_cfg_t;

  // Error log record
  typedef enum logic [3:0] {
    ERR_NONE          = 4'h0,
    ERR_LAUNCH_BUSY   = 4'h1,
    ERR_LAUNCH_RIGHTS = 4'h2,
    ERR_DENIED        = 4'h3,
    ERR_BAD_PACKET    = 4'h4,
    ERR_MEM_READ      = 4'h5,
    ERR_MEM_WRITE     = 4'h6,
    ERR_BAD_DESC      = 4'h7,
    ERR_BAD_OP        = 4'h8,
    ERR_GRAPH         = 4'h9,
    ERR_DATA_RANGE    = 4'ha,
    ERR_CQ_OFF        = 4'hb,
    ERR_CPL_DROP      = 4'hc,
    ERR_EVENT_DROP    = 4'hd
  } aln_err_code_e;

  typedef struct packed {
    aln_err_code_e code;
    aln_core_id_t  src;
    aln_opcode_e   opcode;
    aln_gaddr_t    addr;
  } aln_err_t;

  localparam int unsigned ErrSources = 11;

  // Records the payload mover made but could not queue in one cycle, 0 to 3
  localparam int unsigned ErrLostWidth = 2;
  typedef logic [ErrLostWidth-1:0] aln_lost_t;

  // Per-domain counter events
  typedef struct packed {
    logic [Domains-1:0] grant;
    logic [Domains-1:0] park;
    logic [Domains-1:0] waiting;
  } aln_dom_evt_t;

  typedef logic [Domains-1:0][OtIdxWidth:0] aln_dom_occ_t;

  // Descriptor type tags in word 0
  typedef enum logic [3:0] {
    DESC_RING = 4'h1,
    DESC_LIST = 4'h2,
    DESC_POOL = 4'h3
  } aln_desc_kind_e;

  // Ring queue descriptor, one line
  typedef struct packed {
    logic [63:0]            engine_word;
    logic [15:0]            queue_high;
    logic [15:0]            pool_high;
    logic [15:0]            pool_low;
    logic [3:0]             event_core;
    logic [3:0]             armed;
    logic [7:0]             wait_bound;
    logic [31:0]            pool_capacity;
    logic [31:0]            pool_top;
    logic [15:0]            reserved_w4;
    aln_gaddr_t             pool_base;
    logic [31:0]            reserved_w3;
    logic [31:0]            pending;
    logic [31:0]            tail;
    logic [31:0]            head;
    logic [15:0]            reserved_w1;
    aln_gaddr_t             ring_base;
    logic [21:0]            reserved_w0;
    logic [4:0]             slots_log2;
    logic [LengthWidth-1:0] elem_bytes;
    logic [7:0]             flags;
    logic [7:0]             owner;
    aln_desc_kind_e         kind;
    logic [3:0]             version;
  } aln_ring_desc_t;

  localparam int unsigned RingFlagPayload = 0;
  localparam int unsigned RingFlagInline = 1;

  // List queue descriptor, one line; words 4 to 6 and the element bytes sit as in a ring
  typedef struct packed {
    logic [31:0]            reserved_w7;
    logic [31:0]            capacity;
    logic [15:0]            queue_high;
    logic [15:0]            pool_high;
    logic [15:0]            pool_low;
    logic [3:0]             event_core;
    logic [3:0]             armed;
    logic [7:0]             wait_bound;
    logic [31:0]            pool_capacity;
    logic [31:0]            pool_top;
    logic [15:0]            reserved_w4;
    aln_gaddr_t             pool_base;
    logic [31:0]            count;
    logic [31:0]            pending;
    logic [15:0]            reserved_w2;
    aln_gaddr_t             tail;
    logic [63:0]            head_link;
    logic [26:0]            reserved_w0;
    logic [LengthWidth-1:0] elem_bytes;
    logic [7:0]             flags;
    logic [7:0]             owner;
    aln_desc_kind_e         kind;
    logic [3:0]             version;
  } aln_list_desc_t;

  // Link word of a list element: the next element and its payload length
  localparam int unsigned LinkLengthLsb = 48;
  localparam int unsigned LinkHeaderBytes = 8;

  // Standalone pool descriptor, one line
  typedef struct packed {
    logic [63:0]             reserved_w7;
    logic [63:0]             reserved_w6;
    logic [63:0]             reserved_w5;
    logic [63:0]             reserved_w4;
    logic [15:0]             pool_high;
    logic [15:0]             pool_low;
    logic [3:0]              event_core;
    logic [3:0]              armed;
    logic [7:0]              wait_bound;
    logic [15:0]             reserved_w3;
    logic [31:0]             capacity;
    logic [31:0]             top;
    logic [15:0]             reserved_w1;
    aln_gaddr_t              base;
    logic [20:0]             reserved_w0;
    logic [XferLenWidth-1:0] buffer_bytes;
    logic [7:0]              flags;
    logic [7:0]              owner;
    aln_desc_kind_e          kind;
    logic [3:0]              version;
  } aln_pool_desc_t;

  // Graph type table entry, 128 bytes
  localparam int unsigned TypeEntryBytes = 128;
  localparam int unsigned PtrMapBits = 512;

  // Opcode helpers
  function automatic aln_unit_e unit_of(aln_opcode_e opcode);
    unique case (opcode)
      OP_FETCH_ADD, OP_CAS, OP_SEM_WAIT, OP_SEM_POST,
      OP_STACK_PUSH, OP_STACK_POP, OP_LIST_ENQ, OP_LIST_DEQ:
      return UNIT_ATOMIC;
      OP_ENQ, OP_DEQ, OP_ENQ_PTR, OP_DEQ_PTR, OP_POOL_POP, OP_POOL_PUSH, OP_GRAPH_RECV:
      return UNIT_QUEUE;
      OP_GRAPH_COPY, OP_GRAPH_WRITEBACK, OP_GRAPH_INVALIDATE: return UNIT_GRAPH;
      OP_RANGE_WRITEBACK, OP_RANGE_INVALIDATE: return UNIT_MAINT;
      OP_DESC_FLUSH, OP_DESC_INVALIDATE, OP_FLUSH_ALL: return UNIT_DESC;
      default: return UNIT_NONE;
    endcase
  endfunction

  function automatic logic uses_line(aln_opcode_e opcode);
    aln_unit_e unit;
    unit = unit_of(opcode);
    return unit == UNIT_ATOMIC || unit == UNIT_QUEUE || opcode == OP_DESC_FLUSH
        || opcode == OP_DESC_INVALIDATE;
  endfunction

  function automatic logic has_payload(aln_opcode_e opcode);
    return opcode == OP_ENQ || opcode == OP_DEQ || opcode == OP_GRAPH_RECV;
  endfunction

  // Commands that take a buffer or a free ring slot, as opposed to those that give one back
  function automatic logic takes_room(aln_opcode_e opcode);
    return opcode == OP_ENQ || opcode == OP_ENQ_PTR || opcode == OP_POOL_POP;
  endfunction

  function automatic aln_rights_t rights_needed(aln_opcode_e opcode);
    aln_rights_t rights;
    rights = '0;
    unique case (opcode)
      OP_FETCH_ADD, OP_CAS, OP_SEM_WAIT, OP_SEM_POST,
      OP_STACK_PUSH, OP_STACK_POP, OP_LIST_ENQ, OP_LIST_DEQ:
      rights.atomic = 1'b1;
      OP_ENQ, OP_ENQ_PTR, OP_POOL_PUSH: rights.produce = 1'b1;
      OP_DEQ, OP_DEQ_PTR, OP_POOL_POP: rights.consume = 1'b1;
      OP_GRAPH_COPY, OP_GRAPH_WRITEBACK, OP_GRAPH_INVALIDATE: rights.copy = 1'b1;
      OP_RANGE_WRITEBACK, OP_RANGE_INVALIDATE: rights.write = 1'b1;
      OP_DESC_FLUSH, OP_DESC_INVALIDATE, OP_FLUSH_ALL: rights.admin = 1'b1;
      default: rights = '0;
    endcase
    return rights;
  endfunction

  function automatic logic [DcSetWidth-1:0] dc_set_of(aln_gaddr_t handle);
    return handle[LineOffsetWidth+:DcSetWidth] ^ handle[LineOffsetWidth+DcSetWidth+:DcSetWidth];
  endfunction

  // Ring slot: element pointer and its length
  localparam int unsigned SlotLengthLsb = 48;

  function automatic aln_tile_t home_of(aln_gaddr_t addr);
    return addr[HomeTileLsb+:TileWidth];
  endfunction

endpackage
