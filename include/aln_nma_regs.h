/* Alnilam-NMA register map for software */
#ifndef ALN_NMA_REGS_H
#define ALN_NMA_REGS_H

#include <stdint.h>

/* Pages of the engine's 64 KB register window */
#define ALN_PAGE_BYTES            0x1000u
#define ALN_LOCAL_CORES           8u
#define ALN_CORE_PAGE(core)       ((uint32_t)(core) * ALN_PAGE_BYTES)
#define ALN_PRIV_PAGE             (8u * ALN_PAGE_BYTES)
#define ALN_WINDOW_PAGE           (9u * ALN_PAGE_BYTES)

/* Command page, one per local core */
#define ALN_PG_HANDLE             0x000u
#define ALN_PG_OPERAND0           0x008u
#define ALN_PG_OPERAND1           0x010u
#define ALN_PG_OPERAND2           0x018u
#define ALN_PG_LAUNCH             0x020u
#define ALN_PG_SYNC_STATUS        0x040u
#define ALN_PG_SYNC_RESULT0       0x048u
#define ALN_PG_SYNC_RESULT1       0x050u
#define ALN_PG_SLOT_BUSY          0x058u
#define ALN_PG_CQ_HEAD            0x060u
#define ALN_PG_CQ_TAIL            0x068u

/* Launch word */
#define ALN_LAUNCH_OPCODE_SHIFT   0u
#define ALN_LAUNCH_OPCODE_MASK    0x3full
#define ALN_LAUNCH_ASYNC_SHIFT    15u
#define ALN_LAUNCH_TAG_SHIFT      16u
#define ALN_LAUNCH_TAG_MASK       0x7ull
#define ALN_LAUNCH_LENGTH_SHIFT   32u
#define ALN_LAUNCH_LENGTH_MASK    0x1fffull
#define ALN_LAUNCH_BUDGET_SHIFT   48u
#define ALN_LAUNCH_BUDGET_MASK    0xffffull

#define ALN_LAUNCH(op, async, tag, length, budget)                                 \
  ((((uint64_t)(op) & ALN_LAUNCH_OPCODE_MASK) << ALN_LAUNCH_OPCODE_SHIFT) |        \
   (((uint64_t)(async) & 1u) << ALN_LAUNCH_ASYNC_SHIFT) |                          \
   (((uint64_t)(tag) & ALN_LAUNCH_TAG_MASK) << ALN_LAUNCH_TAG_SHIFT) |             \
   (((uint64_t)(length) & ALN_LAUNCH_LENGTH_MASK) << ALN_LAUNCH_LENGTH_SHIFT) |    \
   (((uint64_t)(budget) & ALN_LAUNCH_BUDGET_MASK) << ALN_LAUNCH_BUDGET_SHIFT))

/* Sync status word */
#define ALN_SYNC_VALID_SHIFT      63u
#define ALN_SYNC_OPCODE_SHIFT     8u
#define ALN_SYNC_OPCODE_MASK      0x3full
#define ALN_SYNC_STATUS_SHIFT     0u
#define ALN_SYNC_STATUS_MASK      0xfull

/* Slot busy word */
#define ALN_SLOT_BUSY_TAGS_MASK   0xffull
#define ALN_SLOT_BUSY_SYNC_SHIFT  8u

/* Privileged page, needs a privileged access (AxPROT[0] set) */
#define ALN_PRIV_CORE_DOMAIN      0x000u
#define ALN_PRIV_DOM_WEIGHT       0x008u
#define ALN_PRIV_DOM_QUOTA_LO     0x010u
#define ALN_PRIV_DOM_QUOTA_HI     0x018u
#define ALN_PRIV_MEM_SHARE        0x020u
#define ALN_PRIV_GRANT_BUDGET     0x028u
#define ALN_PRIV_SCRATCH_BASE     0x030u
#define ALN_PRIV_SCRATCH_SIZE     0x038u
#define ALN_PRIV_ERR_STATUS       0x040u
#define ALN_PRIV_ERR_CLEAR        0x048u
#define ALN_PRIV_CTRL             0x050u
#define ALN_PRIV_EVENT_DROPS      0x058u
#define ALN_PRIV_CQ_BASE(core)    (0x100u + 8u * (uint32_t)(core))
#define ALN_PRIV_CQ_CFG(core)     (0x140u + 8u * (uint32_t)(core))
#define ALN_PRIV_ERR_LOG(i)       (0x200u + 16u * (uint32_t)(i))
#define ALN_PRIV_COUNTERS(dom)    (0x400u + 64u * (uint32_t)(dom))

/* Four-bit fields packed per core, domain or memory requester */
#define ALN_NIBBLE_SHIFT(i)       (4u * (uint32_t)(i))
#define ALN_NIBBLE_MASK           0xfull
/* Quotas are 8 bits per domain, domains 0 to 7 in QUOTA_LO and 8 to 15 in QUOTA_HI */
#define ALN_QUOTA_SHIFT(dom)      (8u * ((uint32_t)(dom) & 7u))
#define ALN_QUOTA_MASK            0xffull

/* Memory port requesters, for MEM_SHARE */
#define ALN_MEMREQ_DESC           0u
#define ALN_MEMREQ_QUEUE          1u
#define ALN_MEMREQ_ATOMIC         2u
#define ALN_MEMREQ_MOVER          3u
#define ALN_MEMREQ_GRAPH          4u
#define ALN_MEMREQ_NOTIFY         5u

/* Error status */
#define ALN_ERR_COUNT_SHIFT       0u
#define ALN_ERR_COUNT_MASK        0x1full
#define ALN_ERR_OVERFLOW_SHIFT    16u
#define ALN_ERR_OVERFLOW_MASK     0xffffffffull
#define ALN_ERR_LOG_DEPTH         16u

/* Watermark events dropped, saturating, cleared by ERR_CLEAR */
#define ALN_EVENT_DROPS_MASK      0xffffffffull

/* Control */
#define ALN_CTRL_ERROR_IRQ_MASK   0xffull
#define ALN_CTRL_CLEAR_COUNTERS   (1ull << 8)

/* Completion queue settings; the base is 16-byte aligned */
#define ALN_CQ_BASE_MASK          0xffffffff0ull
#define ALN_CQ_SIZE_LOG2_SHIFT    0u
#define ALN_CQ_SIZE_LOG2_MASK     0x1full
#define ALN_CQ_COAL_COUNT_SHIFT   8u
#define ALN_CQ_COAL_COUNT_MASK    0xffull
#define ALN_CQ_COAL_TIMEOUT_SHIFT 16u
#define ALN_CQ_COAL_TIMEOUT_MASK  0xffffull
#define ALN_CQ_ENABLE             (1ull << 32)

/* Error log record, second word (the first word is the address) */
#define ALN_ERR_REC_CODE_SHIFT    60u
#define ALN_ERR_REC_CODE_MASK     0xfull
#define ALN_ERR_REC_TILE_SHIFT    52u
#define ALN_ERR_REC_TILE_MASK     0x7full
#define ALN_ERR_REC_CORE_SHIFT    48u
#define ALN_ERR_REC_CORE_MASK     0xfull
#define ALN_ERR_REC_OPCODE_SHIFT  40u
#define ALN_ERR_REC_OPCODE_MASK   0x3full

/* Per-domain counters, offsets inside a domain's block. The first four wrap at 2^48. */
#define ALN_CNT_GRANTS            0x00u
#define ALN_CNT_PARKED            0x08u
#define ALN_CNT_ADMISSION_WAIT    0x10u
#define ALN_CNT_OCCUPANCY_SUM     0x18u
#define ALN_CNT_OCCUPANCY         0x20u
#define ALN_CNT_CURRENT_MASK      0xffull
#define ALN_CNT_PEAK_SHIFT        8u
#define ALN_CNT_PEAK_MASK         0xffull
#define ALN_CNT_WRAP_MASK         0xffffffffffffull

/* Window page: window w of domain d */
#define ALN_WINDOW_STRIDE         32u
#define ALN_WINDOW(dom, w, per_domain)                                             \
  (((uint32_t)(dom) * (uint32_t)(per_domain) + (uint32_t)(w)) * ALN_WINDOW_STRIDE)
#define ALN_WINDOW_BASE           0x00u
#define ALN_WINDOW_LIMIT          0x08u
#define ALN_WINDOW_RIGHTS         0x10u
#define ALN_WINDOWS_LARGE         8u
#define ALN_WINDOWS_SMALL         4u

#define ALN_RIGHT_ATOMIC          (1u << 0)
#define ALN_RIGHT_PRODUCE         (1u << 1)
#define ALN_RIGHT_CONSUME         (1u << 2)
#define ALN_RIGHT_READ            (1u << 3)
#define ALN_RIGHT_WRITE           (1u << 4)
#define ALN_RIGHT_ADMIN           (1u << 5)
#define ALN_RIGHT_COPY            (1u << 6)

/* Opcodes */
#define ALN_OP_FETCH_ADD          0x00u
#define ALN_OP_CAS                0x01u
#define ALN_OP_SEM_WAIT           0x02u
#define ALN_OP_SEM_POST           0x03u
#define ALN_OP_STACK_PUSH         0x04u
#define ALN_OP_STACK_POP          0x05u
#define ALN_OP_LIST_ENQ           0x06u
#define ALN_OP_LIST_DEQ           0x07u
#define ALN_OP_ENQ                0x08u
#define ALN_OP_DEQ                0x09u
#define ALN_OP_ENQ_PTR            0x0au
#define ALN_OP_DEQ_PTR            0x0bu
#define ALN_OP_POOL_POP           0x0cu
#define ALN_OP_POOL_PUSH          0x0du
#define ALN_OP_GRAPH_COPY         0x10u
#define ALN_OP_GRAPH_WRITEBACK    0x11u
#define ALN_OP_GRAPH_INVALIDATE   0x12u
#define ALN_OP_RANGE_WRITEBACK    0x18u
#define ALN_OP_RANGE_INVALIDATE   0x19u
#define ALN_OP_DESC_FLUSH         0x1au
#define ALN_OP_DESC_INVALIDATE    0x1bu
#define ALN_OP_FLUSH_ALL          0x1cu

/* Completion status */
#define ALN_ST_OK                 0x0u
#define ALN_ST_DENIED             0x1u
#define ALN_ST_BAD_DESC           0x2u
#define ALN_ST_BAD_OP             0x3u
#define ALN_ST_EMPTY              0x4u
#define ALN_ST_FULL               0x5u
#define ALN_ST_TIMEOUT            0x6u
#define ALN_ST_CANCELLED          0x7u
#define ALN_ST_MEM_ERROR          0x8u
#define ALN_ST_GRAPH_SIZE         0x9u
#define ALN_ST_GRAPH_SPACE        0xau
#define ALN_ST_GRAPH_TYPE         0xbu
#define ALN_ST_GRAPH_ADDR         0xcu
#define ALN_ST_CAS_FAIL           0xdu

/* Error log codes */
#define ALN_ERR_LAUNCH_BUSY       0x1u
#define ALN_ERR_LAUNCH_RIGHTS     0x2u
#define ALN_ERR_DENIED            0x3u
#define ALN_ERR_BAD_PACKET        0x4u
#define ALN_ERR_MEM_READ          0x5u
#define ALN_ERR_MEM_WRITE         0x6u
#define ALN_ERR_BAD_DESC          0x7u
#define ALN_ERR_BAD_OP            0x8u
#define ALN_ERR_GRAPH             0x9u
#define ALN_ERR_DATA_RANGE        0xau
#define ALN_ERR_CQ_OFF            0xbu
#define ALN_ERR_CPL_DROP          0xcu
#define ALN_ERR_EVENT_DROP        0xdu

/* A completion entry write is attempted once and retried this many times before it is dropped */
#define ALN_CQ_WRITE_RETRIES      3u

/*
 * Completion queue entry, 16 bytes at base + (index mod size) * 16. The phase bit is 1 on the
 * first pass through the queue and flips on every wrap, so a consumer sees a new entry when the
 * phase matches the pass it expects. A watermark event has opcode ALN_CQE_EVENT_OPCODE, status OK
 * and the handle in result0. Only the low 40 bits of result1 are kept.
 */
typedef struct {
  uint64_t result0;
  uint64_t word1;
} aln_cq_entry_t;

#define ALN_CQE_RESULT1_MASK      0xffffffffffull
#define ALN_CQE_STATUS_SHIFT      40u
#define ALN_CQE_STATUS_MASK       0xfull
#define ALN_CQE_OPCODE_SHIFT      48u
#define ALN_CQE_OPCODE_MASK       0x3full
#define ALN_CQE_EVENT_OPCODE      0x3full
#define ALN_CQE_TAG_SHIFT         56u
#define ALN_CQE_TAG_MASK          0x7ull
#define ALN_CQE_PHASE_SHIFT       63u

#define ALN_CQE_STATUS(e)  ((unsigned)(((e)->word1 >> ALN_CQE_STATUS_SHIFT) & ALN_CQE_STATUS_MASK))
#define ALN_CQE_OPCODE(e)  ((unsigned)(((e)->word1 >> ALN_CQE_OPCODE_SHIFT) & ALN_CQE_OPCODE_MASK))
#define ALN_CQE_TAG(e)     ((unsigned)(((e)->word1 >> ALN_CQE_TAG_SHIFT) & ALN_CQE_TAG_MASK))
#define ALN_CQE_PHASE(e)   ((unsigned)((e)->word1 >> ALN_CQE_PHASE_SHIFT))
#define ALN_CQE_RESULT1(e) ((e)->word1 & ALN_CQE_RESULT1_MASK)

#endif
