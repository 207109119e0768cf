Design review
=============

The plan was reviewed before design by reviewers who had only the requirements and the plan. They
worked concrete cases through it (operations that meet on one handle, full queues, errors and
resets in mid-operation) and recomputed its budgets. Every finding below was confirmed and the plan
fixed before the RTL was written. A second review of the plan later added the cases S1 to S6. The
last column names the test or run that covers each case, and ``doc/known_issues.rst`` lists any of
them that does not pass yet.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Request credits shared by all cores of a tile let two domains on one tile reach admission in
       launch order, so weights 1:8 came out 1:1, and an aggressor held by its quota kept a
       victim's command from leaving the tile.
     - high
     - One admission entry and one end-to-end request credit for every source core and home, plus
       one per tile for engine commands. A command held by its quota blocks only its own core.
     - ``admission`` (weights 1:2:4:8), ``perf_isolation_weights`` (domains share tiles)
   * - R2
     - A two-level source round-robin shares grants between groups, so producers in a crowded group
       got 1/33 of the grants and others 1/12 (Jain's index 0.78).
     - high
     - The source choice behaves exactly as one flat round-robin after the last granted source,
       built as a pipelined tree only for timing. Fairness is counted over producer cores.
     - ``admission`` (flat round-robin order), ``formal/admission`` grant bound, ``perf_fair_*``
   * - R3
     - Unpaced grants let an aggressor keep many 2 KB transfers granted, so a victim's 128-byte
       payload waited about 76 cycles at the home's ejection link against a 72-cycle allowance.
     - high
     - The home grants chunks of at most 512 bytes within a programmable budget of bytes granted
       but not arrived, chosen by weighted round-robin over domains.
     - ``payload_mover`` (pacing), ``perf_isolation_aggressor``, ``perf_payload`` (both listed as missed targets)
   * - R4
     - The memory port held a write behind any older write to the same line. Eight ring slots share
       a line, so pointer enqueues ran about one per 88 cycles.
     - high
     - Hazards are tracked per 8-byte word. An overlapping write goes out on the older write's ID.
       Outstanding writes are 32 (Large) and 16 (Small).
     - ``mem_port`` (same-line writes one per cycle), ``perf_hot_queue``
   * - R5
     - Single-port line storage needs a read and a writeback per operation, halving dispatch, and one
       forwarding register cannot serve two interleaved hot handles.
     - medium
     - One single-port bank per way with the hit way known from the tags, and four forwarding
       entries.
     - ``desc_cache_hot``, ``desc_cache_forward_burst``
   * - R6
     - A graph copy to another tile had no receive transfer, its RESULT could overtake its DATA,
       and a pool push on error could overtake late DATA that then overwrote the next owner.
     - high
     - The engine command GRAPH_RECV pops, invalidates the buffer in the destination's L2 and
       grants. The last DATA carries the length or an error, the destination returns the buffer
       itself on error, and its RESULT follows the last write response.
     - ``graph_copy`` (error push), ``top_graph``, ``top_model_cases`` (crossed copies)
   * - R7
     - A graph copy's pool pop was charged to the copy's domain. With the domain at quota, or the
       destination's table full of graph commands waiting on the source, both copies hung.
     - high
     - One ordering table entry per home is kept for engine commands outside all quotas. Engine
       commands never wait, and graph commands are admitted only while the graph unit has room.
     - ``model/aln_protocol.m`` (graph receives both ways), ``admission`` (engine entry), ``top_model_cases``
   * - R8
     - DESC_INVALIDATE could take the token while a payload enqueue's second phase was pending, drop
       a pinned line, and let the late publish land in a rewritten descriptor.
     - high
     - DESC_INVALIDATE takes the token only when the handle has no pending second phase.
     - ``order_table``, ``model/aln_order_pipe.m``, ``top_park_flush``
   * - R9
     - A miss on a set whose four ways are pinned by busy queues never completed while new
       operations kept those chains alive. In Small two such misses stopped every miss.
     - high
     - While such a miss waits, new operations on that set are held in the ordering table, and a
       miss never blocks hits to other sets.
     - ``desc_cache_one_set`` (Small build), ``desc_cache_pinned_small``, ``model/aln_order_pipe.m``
   * - R10
     - A failed writeback of an evicted line lost it, so the next fill read a stale pool top. A read
       error after the token was released left the structure moved with nothing flagged.
     - high
     - A line stays pinned until every access for it returns. A failed write, or a failed read after
       the token was released, consumes the slot and faults the handle until DESC_INVALIDATE.
     - ``desc_cache_wb_error``, ``queue_mgr_mem_error``, ``atomic_seq_mem_error``, ``top_slverr``, ``top_enq_read_error``
   * - R11
     - One wait list per handle woke a payload enqueue that still lacked a buffer, which re-parked
       behind a later enqueue of the same producer and lost the wakeup of an ENQ_PTR.
     - high
     - Wait lists are kept per awaited resource, newcomers join a non-empty list, heads whose need
       is met are woken oldest first, and a woken entry that fails returns to the head.
     - ``order_table`` (wait lists), ``queue_mgr_wake``, ``top_wait_buffer``, ``formal/queue_mgr``
       (per-producer order)
   * - R12
     - Two parents of a shared child both missed the visited table while the first spill probe was
       out, so the child was copied twice.
     - high
     - A first miss allocates its on-chip entry at once, and later lookups of its set wait for the
       write. A key that spills to the in-memory hash holds one of eight probe entries until its
       insert is issued, and a later lookup of the same key waits at the hash until that entry is
       gone, so it finds the inserted key. A probe of a slot also waits while another key has a read
       or an insert pending there.
     - ``graph_copy`` (shared children), ``graph_copy_hash`` (a spilled key twice in a row, shared
       and cyclic spilled children), ``graph_copy_hash_slow_mem`` (five probes in flight),
       ``graph_copy_many_maint``, ``graph_copy_space``, ``top_graph``

Cases of the second review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Resolution
     - Covered by
   * - S1
     - A payload enqueue waiting only for a buffer blocked an ENQ_PTR from another core that would
       have published the buffer's element, and when it timed out nothing rechecked the list.
     - high
     - A payload enqueue with ring room but no buffer waits on the buffer list, not the slot list,
       and a timeout of a list head retries the next head.
     - ``top_wait_buffer``, ``queue_mgr_wake``, ``order_table`` (timeout recheck)
   * - S2
     - Pointers read from memory were not checked against the domain's windows, so a crafted
       object, ring base or pool base reached another domain's memory.
     - high
     - Every address taken from a descriptor, operand or node is checked against the command
       domain's windows before use (interface specification, queue and pool operations).
     - ``queue_mgr_denied``, ``atomic_seq_denied``, ``top_window_pointer``, ``graph_copy`` (off-window
       pointer)
   * - S3
     - Four faulted lines in one cache set pinned it for good, so every other handle of that set
       hung.
     - high
     - A spare line outside the ways serves a set whose four lines are faulted, and DESC_INVALIDATE
       drops a faulted line even when its writeback fails again.
     - ``desc_cache_spare``, ``desc_cache_spare_small``
   * - S4
     - Parked operations filled the table so that the operations that would wake them never got an
       entry.
     - high
     - Admission keeps one entry free for every domain that has no running entry, counting parked
       entries as not running, and the ordering table refuses a park once the waiting operations
       would leave no such entry. A domain that parks up to its quota is still open (known issues).
     - ``top_parked_full_small``, ``order_table_flood``, ``admission`` (reserve)
   * - S5
     - A payload dequeue completed when its last byte arrived, before the writes were acknowledged.
     - high
     - A dequeue completes, and an enqueue publishes, only after every payload write has been
       acknowledged OKAY, and a write error is reported in the result.
     - ``top_deq_write_ack``, ``payload_mover`` (expect done after OKAY), ``core_fe``
   * - S6
     - Link credits returned at the end of reset were lost when the two ends left reset in
       different cycles.
     - high
     - A link-up level in each direction. Each side returns its initial credits only after it sees
       the partner's level.
     - ``mesh_adapter``, ``mesh_adapter_reset`` (resets released apart in both orders),
       ``mesh_adapter_link_reset``, ``top_link_reset``, ``top_reset_first_cycle``

Cases of the grant path review
------------------------------

The reworked grant path (domain shares, deficit pick, domain-first stream picks) was reviewed from
its design text and the requirements alone, before its RTL was finished.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - An SLVERR answers chunk 2 of 4 while chunks 3 and 4 are granted. If the receive ended at the
       error packet, the buffer would return to the pool and the late chunks could land in the next
       owner's buffer under the same transfer number.
     - high
     - None needed in the RTL, now stated: every GRANT gets exactly one DATA packet, error or not,
       and an ENQ receive ends only when every byte has arrived or been dropped.
     - ``top_enq_read_error`` (SLVERR at byte 1,024 of a remote 2,048-byte ENQ, buffer reused at
       once), ``top_enq_read_error_small``
   * - G2
     - Per-grant stream jobs of a graph push could leave out of order, so the packet with the last
       flag could end the receive before an earlier chunk arrived.
     - high
     - Graph pushes stay one stream on one context, whose packets leave in order. Pacing graph data
       by grants is not built yet and is listed as a known issue.
     - ``top_graph``, ``top_graph_small``, ``payload_mover`` (graph pushes)
   * - G3
     - With all 16 contexts busy, grants wait at the initiator in the response class, which must
       always sink.
     - high
     - Stated with its bound: a busy context needs nothing from the response class (local reads,
       DATA on the bulk class that always sinks), so a grant waits for at most one packet time.
     - ``payload_mover_full_streams``, ``perf_payload`` (16 contexts per tile in use)
   * - G4
     - A victim that is idle between its enqueues left the whole budget to the aggressor in every
       gap, so its next chunk queued behind up to 4,096 bytes at the home's ejection link.
     - medium
     - A domain stays counted in the share split for 2,048 cycles after its last transfer, so a
       recurring victim keeps its share. The bound is stated in the architecture.
     - ``perf_isolation_aggressor``, ``perf_isolation_aggressor_small`` (victims run synchronous
       ENQs with gaps)
   * - G5
     - A lone reset of an initiator with grants out leaves the home's transfer unended, and its
       bytes stay charged to its domain at the home.
     - low
     - Stated in the Reset section of the interface specification, next to the rule that software
       quiesces a tile before it resets it alone.
     - Specification only
   * - G6
     - A budget change while grants are out.
     - low
     - Stated: shares follow within four cycles, counts never change, and a share below a domain's
       bytes out only stops its new grants.
     - ``mover_grant_weights`` (weights and budget changed with grants out, bytes out back to zero
       at the end), ``mover_grant_weights_small``

Cases for the pool top cache
----------------------------

A ring keeps the buffer on top of its embedded pool in its descriptor (``doc/architecture.rst``,
Pool top cache). The cases below were checked against that design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - P1
     - A cached pointer is ``pool_base[top - 1]``. A POOL_PUSH writes ``pool_base[top]`` and raises
       top, so a cached value would no longer be the top, and a POOL_POP takes the top.
     - high
     - A push sets the cache to the pushed buffer in the decision that writes the line, and every
       pop clears it or, for an enqueue, takes it. A valid cache therefore always names the top.
     - ``queue_mgr``, ``queue_mgr_small``, ``queue_mgr_wake`` (ENQ, DEQ, POOL_PUSH, POOL_POP and
       GRAPH_RECV mixed on payload rings, the cache compared with the pool model at every
       dispatch)
   * - P2
     - DESC_INVALIDATE, eviction and a faulted line must not leave a stale pointer, and a failed
       read of a prefetch must not fault a handle before an enqueue uses it.
     - high
     - The cache is filled only by pushes, never by a read, so no prefetch read can fail. It lives
       in the line, so an eviction writes it to memory and a fill brings it back unchanged, and
       nothing else changes the pool array meanwhile. Software writes word 7 as 0 with a new
       descriptor after DESC_INVALIDATE. A faulted handle completes every operation MEM_ERROR and
       uses no cache.
     - ``queue_mgr_mem_error`` (faulted handles). Eviction and DESC_INVALIDATE of a ring with a
       valid cache have no directed test.
   * - P3
     - A prefetch read still out when the token passes would let the next enqueue use an older
       value.
     - high
     - There is no prefetch read. The cache changes only in the decision of an operation that
       holds the token, and the next operation on the handle gets the line that decision wrote.
     - ``queue_mgr_hot``, ``queue_mgr`` (lines loop back as from the descriptor cache)

Cases for the queue manager's fence
-----------------------------------

Operations that follow a failing access on a handle must complete MEM_ERROR, also when they ran
before the error was known (``doc/architecture.rst``, Fence). The cases below were worked through
against that design. The last column names the tests that were run on it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - F1
     - A DEQ_PTR parked on an empty ring is woken by an ENQ_PTR whose tracked slot write then fails.
       The woken read returns the old slot word and completed OK.
     - high
     - The dequeue's fence slot is linked behind the write's. Its completion waits until the write
       has answered and leaves as MEM_ERROR because the link is doomed.
     - ``queue_fence``, ``queue_fence_small`` (read answered before the write, with and without
       SLVERR), ``top_fault_cases``
   * - F2
     - A POOL_POP woken by a POOL_PUSH whose array write fails, and a second push whose own write
       passes, completed OK on a faulted pool.
     - high
     - Both are linked behind the failing push. The pop is held in the fence and the second push
       waits in the tracker, and both complete MEM_ERROR.
     - ``queue_fence``, ``queue_fence_small``
   * - F3
     - A POOL_PUSH woken by a POOL_POP whose array read fails completed OK.
     - high
     - The push's tracked write is linked behind the pop's read, which the response side reports
       as failed, so the tracker sends the push as MEM_ERROR.
     - ``top_fault_cases``, ``top_fault_cases_small``
   * - F4
     - An operation that read the line just before the fault was marked in the descriptor cache
       is decided after the error has been answered, so it finds no open access.
     - medium
     - A failed fence slot stays for 64 cycles after its error. An operation that waits longer
       than that between its line read and its decision is not covered.
     - No directed test.
   * - F5
     - The pointer ring of a hot queue chains every ENQ_PTR behind the one before, so a result can
       wait for earlier writes of the handle.
     - medium
     - Nothing waits at the decision, so the token loop keeps its length. Results of one handle
       leave no earlier than the writes before them answer.
     - ``perf_hot_queue``, ``perf_hot_queue_small`` (7.0 cycles per ENQ_PTR in both)
