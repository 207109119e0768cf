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
     - ``payload_mover`` (pacing), ``perf_isolation_aggressor``, ``perf_payload`` (both met in
       their runs after the bulk receive change, B7)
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
       miss never blocks hits to other sets. A held operation does not keep its handle's line
       pinned. It did at first, so a held command on each of the four handles kept every way
       pinned and the miss waited for good.
     - ``desc_cache_one_set`` (Small build), ``desc_cache_pinned_small``, ``model/aln_order_pipe.m``,
       ``top_desc_hold_pinned``, ``top_desc_hold_pinned_small``, ``top_grant_pile``,
       ``top_grant_pile_small``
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
       and a list head that times out as a wake reaches it hands the wake to the next head.
     - ``top_wait_buffer``, ``queue_mgr_wake``, ``order_wait_w7`` (timeout handover)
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
     - A graph receive ends like an ENQ receive: once its last packet has come and the bytes that
       arrived or were dropped make up the packet's ``total``. Graph data now moves in chunk grants,
       one packet per grant, so the packets may arrive in any order.
     - ``payload_mover_graph`` (43 chunks of two copies, images compared), ``top_graph``,
       ``top_graph_small``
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

Cases for the completion tracker
--------------------------------

The completion tracker, the slots of the memory port, the holds on waiting places and the write IDs
of the bulk sink were specified before their RTL. The cases in this and the next three tables were
worked through their text in the microarchitecture and the interface specification only, without
reading the RTL. A test is named only where it makes the case itself. Where the text is wrong or
silent the row says so and is marked open, and unlike the rows above it is not fixed yet. As for
the pool top cache, the severity is that of the case, whether or not the design answers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - C1
     - An ENQ_PTR on ring R is tracked and its slot write is out. A DESC_INVALIDATE of R takes the
       token, writes the line back, drops it and completes. Software rewrites the descriptor, an
       ENQ_PTR on R fills the line again, and only then does the first slot write return SLVERR.
     - medium
     - Answered by row O12. Before that change: the first ENQ_PTR completes MEM_ERROR and a memory
       write error is logged, as required. The tracker then sends the handle to the descriptor
       cache, whose tag compare finds the refilled line and faults it, so the rewritten ring
       completes everything MEM_ERROR until the next DESC_INVALIDATE. Had the response come before
       the refill, nothing would be faulted. The microarchitecture (Completion tracker) says that
       such an error faults nothing, which holds only in that order, and the specification
       (Ordering and concurrency, Invalidate then rewrite) gives no outcome. The late slot write
       can also land after software has reused the old ring array, because nothing shows software
       that it is still out. A DESC_INVALIDATE that waits until no older entry or tracker slot
       holds its handle would remove both effects.
     - None. ``order_table_track`` mixes DESC_INVALIDATE with tracked writes that fail, but its
       bench has no descriptor cache and expects a fault request for every error.
   * - C2
     - Large, 100-cycle memory. Producers keep 30 tracked slot writes out, so the tracker shows
       fewer than two free slots while the ordering table has free entries, and the next
       ENQ_PTR is decided.
     - low
     - Meets the requirements. The queue manager does not set the track flag, so the operation
       keeps its entry and its token, its write carries no tag bit 7 and takes no slot, and it
       completes from the table when the write is answered (row O8). The slot FIFO stays in
       handover order because only tracked writes take from it. A full tracker costs entries and
       speed and nothing else. At one enqueue per 8 cycles a write is out for the 100 cycles of
       memory plus the port's stages, so about 14 slots are busy. Large has 32. Small has 16 and
       stops handing over when fewer than two are free, so in Small this load sits at the
       tracker's limit.
     - ``order_table_track_full``, ``order_table_track_full_small`` (tracks only while room is
       shown, checks that the tracker was full at some point and that every operation completes
       with its result)
   * - C3
     - The engine of home tile H alone is reset while 20 tracked slot writes are out at its memory
       controller and their initiators wait for the RESULTs.
     - low
     - Meets the specification for the tracker. Reset clears the tracker's slots, FIFOs and counts
       with the rest of the control state, and admission's quota counts with them. The tracked
       operations are lost like every command in flight, and their initiators wait until software
       recovers them, as the Reset section of the specification states for a lone reset. Writes
       that are still out may be answered after the reset, and what then happens is not stated
       (M4).
     - ``top_home_reset_tracked``, ``top_home_reset_tracked_small`` (the home engine alone is reset
       while tracked slot writes are out, and its initiators are recovered as the Reset section
       states).
   * - C4
     - Domain 1 has quota 4 and three DEQ_PTRs waiting on empty ring R2. One of its cores runs an
       ENQ_PTR on ring R1, which is tracked, and another core then sends an ENQ_PTR to R2 that
       would wake a waiter.
     - low
     - Meets the requirements (Admission, protection and quotas). The tracked ENQ_PTR left the
       table at its handover, but admission counts it against the quota until its RESULT leaves,
       so the domain is at 4 of 4 and the ENQ_PTR to R2 waits at admission for about one write
       latency although the table has free entries. The waiters are not starved, because a
       tracked operation frees its quota without needing any other operation, and at most
       ``Q - 1`` waiters leave the last unit to a running operation once the result has left. The
       cost is up to one write latency for each tracked operation of a domain at its quota.
     - ``top_quota_tracked``, ``top_quota_tracked_small`` (a domain at its quota with a tracked
       ENQ_PTR out, and an ENQ_PTR to another ring that wakes a waiter).

Cases for the memory port
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - M1
     - The bulk sink (requester 3) streams the 256-byte writes of a 2,048-byte payload while the
       port is at its write limit, so some of them wait for a write ID. The queue manager
       (requester 1) reads a ring slot in another line, and another requester reads a word that
       one of the waiting writes covers.
     - high
     - Meets the requirements (Memory port). Each read is compared in the cycle after its grant
       with the outstanding and waiting accesses. The unrelated read takes a read slot and issues
       when the pick by shares reaches it, after at most one burst of every other requester at
       equal shares, and it does not wait for the writes that wait for an ID. The overlapping read
       waits in its slot until that write has been issued and answered.
     - ``mem_port_read_past_write``, ``mem_port_read_past_write_small`` (unrelated reads pass
       writes that wait for a write entry, reads of a written word from five requesters wait for
       its response), ``mem_port`` (read after write)
   * - M2
     - Three consumers on one home each run a DEQ_PTR on an element whose ENQ_PTR slot write is
       still out at 100-cycle memory, so three queue manager reads wait for overlapping writes. A
       fourth DEQ_PTR then reads a slot that was written long ago, and the slot writes of a hot
       ring follow it.
     - medium
     - Fixed. Before, each waiting read held one of the requester's four read slots until its
       write was answered, so the reads that overlapped nothing shared the one slot left and
       issued one every four cycles, and with four waiting reads they and the hot ring's writes
       behind them waited up to a memory latency. Now a requester has eight read slots, and a
       read is taken only while fewer than four of its reads can issue, so up to four reads that
       wait for writes never take the slots of independent reads. The rule is stated in the
       specification (Memory port). A fifth waiting read takes one of the free slots, and eight
       waiting reads still hold up the requester.
     - ``mem_port_read_hol``, ``mem_port_read_hol_small`` (three, then four reads of requester 1
       wait for its own writes to 400-cycle memory. Its next five reads must issue at most two
       cycles apart and its three later writes must issue, all before the first write response.
       The case failed on the previous RTL with reads four cycles apart.), ``top_read_places``,
       ``top_read_places_small`` (four DEQ_PTRs wait for slot writes at 400-cycle memory and an
       unrelated one keeps its latency)
   * - M3
     - A 72-byte write arrives while two 8-byte writes that it overlaps are out on two different
       AWIDs.
     - high
     - Meets the requirements, open for the wording of the specification. The write may join an
       older write's AWID only when every write it overlaps is on that one AWID. Here it waits in
       its slot until one of the two is answered, then issues on the other's AWID, and the later
       writes of its requester wait behind it, so the words are written in issue order. The
       specification says only that an overlapping write is issued on that write's ID, which
       leaves this case open, and should say that the write waits.
     - ``mem_port``, ``mem_port_small`` (a write over two older writes of different IDs, then a
       read of the range checked against the reference)
   * - M4
     - The engine of tile H alone is reset while its port has a 256-byte write whose AW was
       accepted but whose last two W beats were not, eight writes waiting for B and four reads
       waiting for R. The memory controller is not reset.
     - high
     - Stated now (specification, Reset): the memory controller and the L2 are reset with the
       engine. Before that rule the case was open. In reset the port takes nothing (BREADY, RREADY and
       WVALID are low), and reset clears the outstanding tables. After reset the controller still
       expects two beats of the cut burst and takes them from the first burst that the engine
       writes, so that data lands at the old address. The old B and R responses then arrive on
       IDs that the port may already have given to new accesses, so a new write counts as
       answered before it was performed (a tracked RESULT can leave early and an overlapping read
       can pass it), and its real response later finds nothing outstanding. The Reset section of
       the specification covers the mesh in a lone reset but not the memory interface, and an
       AXI interface has one reset for both ends, so the requirement that the specification says
       what a lone reset does is not met here. The L2 port has the same gap, because its
       acknowledgements come in order and an old one would answer a new command. Both benches
       reset the memory and L2 models together with the engine, which is the rule to write down.
     - None. ``mem_port`` resets its memory model with the port, and ``top_reset_first_cycle``
       quiesces a tile before its lone reset and resets its memory model with it.

Cases for the waiting places
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - W1
     - Small, 11 operations waiting, three of them from domain 1 with quota 4 and eight from
       domain 0 without a quota. Core A of domain 1 is refused and recorded first. A waiter of
       domain 0 is woken, and consumers of domain 0 then try to wait.
     - medium
     - Fixed. A recorded source holds a place only while its own domain could let it wait, so A
       holds none while domain 1 has three waiting, and the free place goes to the first consumer
       of domain 0. The record keeps each source's domain, and the wait engine compares it with the
       per-domain waiting counts it already keeps (Waiting in the specification). That compare is
       now registered from the next counts, so a quota write reaches it a cycle later. The tests
       of this row and of W2 were run again after that change and pass.
     - ``order_wait_w1`` and ``order_wait_w1_small`` (a domain 0 source waits beside the recorded
       A, and A's retry is refused by its quota), ``top_hold_quota``, ``top_hold_quota_small``
   * - W2
     - Small. Domain 1 has quota 4 and three waiters, and four operations of other domains wait.
       Cores A and then B of domain 1 are refused by the quota and recorded in that order. A
       waiter of domain 1 leaves, and B retries before A.
     - medium
     - Fixed in the specification. Five free places outnumber the two recorded sources, so no hold
       applies, B waits and A's retry is refused by the quota again. The promise of order is now
       limited to refusals by the home's limit or by a hold. Holding a domain's last place for its
       oldest recorded source would need a count and an oldest source per domain in the record,
       which the one gain (order among the cores of one domain at its own quota) does not pay for.
     - ``order_wait_w2`` and ``order_wait_w2_small`` (B waits and A is refused),
       ``top_quota_order``, ``top_quota_order_small``
   * - W3
     - Small. Sixteen cores each have a DEQ_PTR refused while 11 operations wait, which fills the
       record, and then never retry. The 11 waiters are served and leave, and new consumers start
       to wait on other rings of the home.
     - medium
     - Fixed. Every recorded source ages in the cycles with a free place, not only the oldest, and
       stops holding once its 2,048 cycles have passed. The ages only grow towards the oldest
       source, so the sources whose hold ran out leave from the head of the record one per cycle
       and hold nothing meanwhile. The list therefore holds no place 2,048 cycles with a free place
       after its last refusal, in Large as in Small, and the specification states this bound.
     - ``order_wait_w3`` and ``order_wait_w3_small`` (a full record that never retries, a new
       source refused at once and 1,988 cycles after the waiters began to leave, and waiting at
       2,068), ``order_table_reserve`` and ``order_table_reserve_small`` (the holds of B and C run
       out together), ``top_stale_sources``, ``top_stale_sources_small``
   * - W4
     - Large. Sources A, B, C and D are recorded in that order. B and C wait while the free places
       outnumber the recorded sources, which leaves two holes. Then A waits, one place is free,
       and D tries its first wait in the next cycle.
     - low
     - Fixed. The record is packed: a source that leaves shifts the younger ones towards the head
       in the same cycle, so there are no holes, and the compare takes the oldest source that holds
       a place. D waits.
     - ``order_wait_w4`` and ``order_wait_w4_small`` (D's wait follows A's at once and is given
       the place), ``top_hold_holes``, ``top_hold_holes_small`` (which sweep the arrival time and
       may miss the one-cycle window)

Cases for the bulk sink
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - D1
     - Large, 400-cycle memory. The home receives 2,048-byte ENQs whose 512-byte packets start 64
       bytes into a 256-byte block, so each packet is written in three pieces, and the sink's
       writes alone keep the port's 32 writes out.
     - high
     - Meets the requirements. Every piece takes one of 64 IDs. The port holds at most 39 sink
       writes (its request register, three write slots, 32 outstanding writes, the response stage
       and the two-entry response buffer), so 25 IDs are left for writes that have taken an ID but
       are still in the sink, and the pool of ``WriteMax + 8`` assumes one such write. In Small the
       port holds at most 23 of 32. The next free ID is chosen a cycle ahead, and a response frees
       its ID in the cycle it arrives. The bound rests on the port's stages, which ``IdLeft_A``
       watches.
     - ``mover_sink_port_d1``, ``mover_sink_port_d1_small``: the sink alone behind the memory
       port with 400-cycle memory takes 16 receives of 2,048 bytes in 512-byte packets that start
       64 bytes into a block. The port's writes reach 32 of 32 (16 of 16 in Small), the sink uses
       at most 36 of its 64 IDs (19 of 32), and ``IdLeft_A`` holds throughout.
       ``top_sink_offset``, ``top_sink_offset_small`` make the same packets at the top level.
   * - D2
     - Receive R (a 1,024-byte ENQ in two packets) gets SLVERR on the write of its last piece in
       cycle t. In the same cycle the header stage drops a 256-byte packet that names R but lies
       outside R's buffer. The record queue holds one record.
     - medium
     - Meets the requirements, and the naming rule is settled. The drop is decided whatever the
       queue holds, and its record enters the queue or is counted as lost (see D3). The dropped
       bytes never count toward R, and the response to its last write ends R failed, so the ENQ
       completes MEM_ERROR and the buffer returns to its pool. A code-10 record names the last
       receive of the packet's kind on its ordering table entry, live or ended (specification,
       Error log), so the record names R's core and ENQ whether the drop is decided before, in or
       after cycle t. Before, a drop decided a cycle or two late found R ended and named tile 0
       core 0.
     - ``mover_sink_records``, ``mover_sink_records_small``, case "last piece error": the stray is
       moved one cycle at a time across the failed response of R's last piece in 160 runs, at
       least one run decides the drop in the cycle of that response, and every run logs the write
       error and a drop record that names R. Case "ended" names a receive after it has ended.
       ``top_sink_error_stray``, ``top_sink_error_stray_small`` sweep the stray across the end of an
       ENQ at the top level.
   * - D3
     - Large. A memory region answers SLVERR to everything. Two 2,048-byte ENQs into buffers
       there have at least 16 pieces whose write responses come back to back, while DEQ_PTRs of
       rings in the same region fail their slot reads at one per cycle on the read channel.
     - medium
     - Fixed. Before, the sink budgeted every record and held memory responses and range drops
       while its four-entry queue might overflow, and the port's shared response channels then
       stopped for every requester until the log took a record. Now the mover takes every
       response and every header at once. Records of one cycle enter the queue in the order drop,
       write error, read error, and a record that finds the queue full is counted in the log's
       overflow count (specification, Error log). Every record is thus logged or counted, and the
       queue manager's slot reads keep their latency.
     - ``mover_sink_records`` (both builds): case "held log" holds the log for 3,000 cycles while
       24 write errors come back to back, the receive ends meanwhile, the first five records come
       out in response order and 19 are counted. Cases "queue" and "slow log" check that the
       records missing are exactly the ones counted. ``mover_sink_port_d3`` (both builds): the
       sink behind the memory port fails every write of two receives while the log is held, and
       the 8-byte reads and writes of requester 1 at 100-cycle memory take at most 107 cycles
       alone and beside the failed writes at most 107 for reads and 111 (119 in Small) for
       writes. On the previous RTL the same case (run once, Large, with the sink's old ports)
       kept requester 1's writes waiting 396,414 cycles, the whole time the log was held. Its reads
       did not wait there, because the sink makes no reads and so only the write response channel
       stopped. No top-level test runs the failed slot reads together with the failed writes.
   * - D4
     - Receive R of a 2,048-byte remote ENQ has four grants out when the router side of the
       initiator's link is reset alone. The router drops the GRANT queued toward the initiator,
       or ends a DATA packet already on its way with a zero flit (as the mesh model of the
       testbench does), so the home drops it as malformed.
     - high
     - Stated now (specification, Reset): software quiesces payload traffic over a link before
       its router side is reset alone, and a transfer that loses a packet to such a reset waits
       as after an initiator reset. Before that rule the case was open. A malformed packet is
       dropped whole and its bytes never
       count toward the transfer, and an ENQ receive ends only when every byte has arrived, so R
       never ends. Its second phase never runs, and the ENQ keeps its ordering table entry, its
       quota, its buffer and its granted bytes at the home. Enqueues publish in admission order,
       so every later ENQ and ENQ_PTR on the handle waits for R's second phase, and a
       DESC_INVALIDATE of the handle waits for it too. The queue publishes no more elements until
       the home is reset. The Reset section of the specification gives the engine's credits after a
       lone router-side reset but not what happens to commands and transfers in flight. It must
       state either that software quiesces traffic over a link before its router side is reset
       alone, as for a tile, or a way for the home to end such a transfer.
     - None for a lost packet. ``top_reset_first_cycle`` follows the stated rule: it stops the
       payload traffic across tile 0's link before resetting its router side alone, keeps the local
       traffic running, and scores the cross rings after the link comes back.

Cases for the descriptor cache faults
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - F1
     - A DESC_FLUSH of a faulted handle completed OK, both when its line was clean and when its
       writeback passed, although every later operation on a faulted handle must get MEM_ERROR.
     - medium
     - The descriptor operation takes the status from the line's fault flag for DESC_FLUSH as it
       did for DESC_INVALIDATE. A dirty faulted line is still written back and stays cached and
       faulted until DESC_INVALIDATE.
     - ``desc_cache_spare``, ``desc_cache_spare_small`` (two flushes of each faulted handle, the
       first with a writeback, the second clean), ``top_fault_cases``

Cases for the room kept for returns
-----------------------------------

Commands that take a buffer or a ring slot may hold at most half of the ordering table
(``doc/architecture.rst``, Admission). The cases below were worked through that design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - T1
     - Small, one domain, 16 producers of 2,048-byte enqueues and 4 consumer cores. The enqueues
       fill the 12 entries the domain may use for their whole transfers, the consumers get one
       grant in five but need two commands per element, the pool runs dry and the producers'
       retries take still more grants (51.0% of the link rate).
     - high
     - At most 8 enqueues are in the table, and the consumers are granted past the producers
       waiting at admission, so the pool is refilled as fast as the consumers run.
     - ``admission`` and ``admission_small`` (consumers pass while the takes are full),
       ``perf_payload_small``
   * - T2
     - Every take entry is an enqueue waiting on an empty pool, and more producers wait at
       admission. Can the home deadlock?
     - high
     - Only returns give the waiting enqueues their buffers, and returns are never held by the
       take limit. Each domain's kept entry and quota rule still apply to them, and a waiter that
       is never woken times out.
     - ``admission_small``, ``perf_fair_t15_128_small``
   * - T3
     - An ENQ_PTR leaves the table for the completion tracker, and its quota is released only
       with its result. If the take count followed the quota, a hot queue would hold the take
       entries for the whole write latency.
     - medium
     - The take count follows the table entry: the handover to the tracker carries the kind of
       the leaving entry, and the later quota release carries none.
     - ``order_table_track`` and ``order_table_track_small`` (every take leaves with its flag),
       ``perf_hot_queue_small``
   * - T4
     - Weighted shares when every domain sends only takes: a limit per domain would stop the
       domain of weight 8 below its share.
     - medium
     - The limit is one count over all domains, so it acts like a smaller table and the weighted
       round-robin over the domains with room is unchanged. The limit of each domain (T5) keeps
       only one entry while another active domain holds none, so the domain of weight 8 may hold 7
       of the 8 entries, more than the round-robin gives it over one entry's residence. One entry
       for each such domain was tried first and stopped that domain at 5 or 6 entries, and the
       early refills then gave domain 0 of weight 1 a share 7.5% too high
       (``perf_isolation_weights_small``). Weighted parts of the take entries would be worse: in
       Small they come to 1, 1, 2 and 4 entries and would set the shares themselves.
     - ``admission_small`` (weights 1:2:4:8 with ENQ_PTR), ``perf_isolation_weights_small``
   * - T5
     - An aggressor without a quota can hold every take entry, and a victim's enqueue then waits
       at admission for one of them to leave.
     - medium
     - Fixed. A domain is active for takes while it has one waiting or in the table and for 2,048
       cycles after, and while another active domain has none, one domain holds at most the limit
       less one. A victim whose enqueues come with gaps therefore finds a take entry
       while an aggressor without a quota floods, and the weighted parts of the table keep the
       entry itself free (Admission in the specification).
     - ``admission`` and ``admission_small`` (no quotas, the aggressor's producers hold one entry
       less than the limit and the victim's next enqueue is admitted within 60 cycles),
       ``perf_isolation_aggressor_small``
   * - T6
     - A graph receive is an engine command that pops a buffer. Holding it for room would make a
       graph copy wait on the producers of its destination.
     - medium
     - Engine commands are outside the limit and keep their own entry.
     - ``admission_small`` (engine commands pass a saturated table)
   * - T7
     - While the takes are held, the consumers' grants move the class's last grant to the
       consumers' low source numbers, so every take after a hold goes to the producer numbered
       lowest after them. In the fair sharing run at 15 tiles one producer finished 19 enqueues
       while most others had one.
     - high
     - The class keeps its last granted take and resumes the takes from there after a hold, also
       for a pick made while the grant that passed over them is still in stage 2.
     - ``admission_small`` (takes checked against the previous take),
       ``perf_fair_t15_128_small``
   * - T8
     - Letting the two kinds of a class take turns instead gives the consumers every other grant
       whenever they wait. In Large, where the limit is never reached in the payload test, that
       order cut ``perf_payload`` to 75.9% of the link rate, with the second phase at 327 cycles
       on average.
     - high
     - While the takes have room, a class keeps one flat round-robin order over both kinds.
     - ``perf_payload``
   * - T9
     - The per-domain parked counts are updated a cycle after the park decision to meet the clock.
       A park decision that read them in that cycle could let a domain park its last quota entry.
     - high
     - The next decision reads the counts in its match stage, two cycles after the previous commit
       at the earliest, and an assertion checks that no park is pending then. A late unpark only
       refuses early.
     - ``order_table_park_quota`` and ``order_table_park_quota_small``

Cases for the table parts and the take limit per domain
--------------------------------------------------------

Each active domain keeps a weighted part of the ordering table, and one domain may hold the take
limit less one entry for each other active domain without a take (Admission in the specification).
The change was reviewed from its description and the specification before it landed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - T10
     - Small, equal weights. Domain 1 has quota 2, holds two entries and has a third command
       waiting, so it stays active, and its shortfall to a part of 3 or more is kept although the
       quota forbids it to use it.
     - medium
     - Fixed. A quota below the part caps the part. A domain whose waiting commands are all takes
       held by its take limit has no command waiting for room, so it keeps nothing (T16).
     - ``admission`` and ``admission_small`` (domain 0 reaches the table less the kept entries
       beside domain 1 at its quota of 2)
   * - T11
     - A domain that has gone idle stays active for 2,048 cycles, so the others lose up to its
       part for that long.
     - low
     - Fixed with T16: a domain keeps its shortfall only while one of its commands waits for room
       in the table, so an idle domain keeps nothing. Its activity still counts in the sizes of
       the other parts for 2,048 cycles, which the specification states.
     - ``perf_fair_t15_128_small``, ``perf_payload_small``, ``perf_isolation_weights_small``
   * - T12
     - A part ``floor((entries - 1) * w / W)`` would be a divide on signals.
     - high if present
     - Not present. The parts come from a second copy of the grant budget's share unit, a
       constant table of ``2^16 / W`` and a multiply, in four stages. Every part in use comes from
       one active set, and a domain that has just become active keeps the part computed without it
       for those cycles, which only holds back domains at their part. Stated in the specification.
     - ``admission`` and ``admission_small``, ``perf_isolation_aggressor_small``
   * - T13
     - The condition under which a recorded source holds a place repeats the quota rule of
       waiting (at most ``Q - 1`` waiters).
     - low
     - The specification states the rule once and the record refers to it. The unit case now puts
       the domain at ``Q - 1`` waiters (A holds nothing) and then at ``Q - 2`` (A holds the place).
     - ``order_wait_w1`` and ``order_wait_w1_small``
   * - T14
     - No path to admission: (a) a domain over its part with every entry parked but one running
       enqueue, and its producer waiting at admission; (b) a domain at its take limit whose takes
       all wait on a full ring, with its dequeue waiting at admission; (c) a full record of sources
       that never retry.
     - medium
     - No fault. (a) When the running entry leaves, the domain has no running entry, its kept
       entry is exact and the parts never hold it. (b) Returns pass the take limits. (c) Every
       record stops holding after 2,048 cycles with a free place, all at once.
     - (a) ``admission`` and ``admission_small`` (the producer is admitted within 60 cycles of the
       last running entry leaving), (b) the same tests (the aggressor's DEQ_PTR is admitted at its
       take limit), (c) ``order_wait_w3`` and ``order_wait_w3_small`` (a new source is refused at
       1,988 cycles and waits at 2,068)
   * - T15
     - With 16 active domains in Large and a take limit of 32, a flooder keeps 17. The formula and
       its floor should be stated.
     - low
     - The rule is now one entry in all (T4), so a domain's limit is the limit less one while
       another active domain has no take, 7 in Small and 31 in Large, as the specification
       states. Several victim domains share that one entry.
     - ``admission`` and ``admission_small`` (the aggressor holds the limit less one beside one
       active victim)
   * - T16
     - Found by measurement. ``perf_isolation_weights_small`` gave domain 0 of weight 1 215 of
       3,000 grants, 7.5% above its share, with the shortfalls kept for every active domain and
       one take entry kept for each other active domain without a take. The take limit holds 8
       entries in Small while the parts of weights 1:2:4:8 add up to 15, so a domain at its part
       could wait although the table had room.
     - high
     - Two changes. A domain keeps its shortfall only while a command of it waits for room in the
       table, so the parts do nothing while the table has room. That alone still gave 215 of
       2,999 grants, so the take limit was the cause: it now keeps one entry in all (T4), and the
       run gives at most 1.5% deviation.
     - ``perf_isolation_weights_small``, ``admission`` and ``admission_small`` (a domain over its
       part leaves every freed entry to a domain below its part that waits for room)

Cases for bad packets
---------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - B1
     - A GRANT for a core slot with nothing in flight (left over from before a reset) was passed
       to the payload mover, which read the named source and sent a DATA packet to the home tile.
     - high
     - The receive side keeps one bit per local core slot, set when the slot's CMD leaves on the
       link and cleared when its RESULT arrives. A GRANT for a local core whose bit is clear is
       dropped with its credits returned and logged as a bad packet (this tile, the core it names,
       ENQ). The check sits in the same cycle as the grant's other checks and adds no cycle to the
       grant path. The engine slot has its own bits and is checked the same way (case B3). A
       leftover GRANT for a slot that has a new command out is still taken.
     - ``top_bad_packets``, ``top_bad_packets_small``
   * - B2
     - A CMD whose route header counts one flit more than arrives was logged with core 0 and an
       unknown opcode and handle, read from a partly filled packet register that is not reset.
     - medium
     - A faulty request packet is still dropped up to its last flit, but its record is written
       when the packet ends (or is cut by a link reset), from the flits that did arrive. A field
       whose flit never came is logged as 0. The same holds for a CMD one flit longer than its
       header says.
     - ``top_bad_packets``, ``top_bad_packets_small``

Cases for the mesh receive side
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - B3
     - A GRANT for the engine slot was passed to the graph unit whether or not a GRAPH_RECV of
       that slot was out. A leftover buffer grant could then meet a graph copy in a state that the
       graph unit's assertion on buffer grants does not allow.
     - high
     - The bits of B1 cover the engine slot too. A GRANT for it with no command out is dropped and
       logged with core 8 and GRAPH_RECV.
     - ``mesh_adapter`` and the other mesh adapter tests (a GRANT for slot 14 of the engine or of a
       core, which no command uses, must be logged and never delivered)
   * - B4
     - When the router side of the sending tile's link resets in the middle of a DATA packet, the
       router ends the packet with a zero flit marked last. The receiver logged the early last
       flag, passed the zero flit on as data, and then took the flits of the next packet as the
       rest of the cut one, so they were written into the cut packet's range and a second record
       followed (``top_partner_reset``, a cut one cycle after the head was routed).
     - high
     - From the flit whose last flag disagrees with the header's count, no byte is written. The
       beats still owed are made up with no byte enabled, flits past the count are dropped up to
       the one marked last, and an empty packet with the error flag closes the transfer. The
       packet is logged once.
     - ``mesh_adapter_cut_data`` and ``mesh_adapter_cut_data_late`` in both builds,
       ``top_partner_reset``, ``top_partner_reset_small``
   * - B5
     - The receive side wrote one error record per cycle by a fixed priority, so when two classes
       found a bad packet in the same cycle (for example packets of several classes cut by one
       link reset), all but one record were lost without being counted.
     - medium
     - Each class keeps one waiting record and pops no flit while it waits. The records leave by
       round-robin through a register that the error log takes only while its holding register
       for the adapter is free. Duplicate CREDITs wait in a FIFO of two, and the response class
       stops while one waits. A flit refused at the link input (class 3 or no credit) still has
       only one waiting record, because the link input cannot be stopped.
     - ``mesh_adapter_link_reset_open`` (two classes open at the link reset) and
       ``mesh_adapter_link_reset_open_small`` (three), which count every record exactly
   * - B6
     - No test checked that the engine's GRANT register takes the next grant in the cycle the graph
       unit takes the current one. A register refilled only after it empties halves the rate of
       back-to-back chunk grants, below the link's flit rate, and the mesh adapter tests passed
       with such a register.
     - medium
     - The engine's grant buffer holds two grants and takes the next one while the current one waits, so a burst is not slowed. The bench sends bursts of six grants to the engine and to a core, looped back and over the link
       into a full grant buffer, and requires each burst to leave in six consecutive cycles.
     - ``mesh_adapter``, ``mesh_adapter_small`` and the other mesh adapter tests
   * - B7
     - The bulk receive side passed a DATA packet's first beat only in the cycle after the sink
       took its header, so a packet of 16 beats held the sink for 18 cycles against 17 on the
       link. At the home of ``perf_payload`` the bulk buffer then filled, the router waited for
       bulk credits in 28% to 34% of the cycles, each header waited about 14 cycles before the
       sink counted its bytes as arrived, and the payload rate could not pass 0.89 of the link
       rate. The mesh adapter tests passed with the extra cycle.
     - high
     - The first beat passes in the cycle its header is taken, from the link as from the
       loopback. The bench puts four back-to-back packets of 512 bytes on an idle link into a
       sink that is always ready and requires their headers to be taken exactly beats + 1 cycles
       apart. With the previous receive side the check fails at 18 cycles. The Verilator failure
       of ``mesh_adapter_cut_data_small`` after this change was traced to the bench, whose
       scoreboard fell behind the made-up beats of the cut packet, and not to the receive side
       (``doc/known_issues.rst``, Failing tests).
     - ``mesh_adapter``, ``mesh_adapter_small`` and the other mesh adapter tests, in the simulator
       and in Verilator, ``perf_payload``

Cases for the paced graph receive
---------------------------------

The graph receive that is granted chunk by chunk after its length notice (``doc/architecture.rst``,
Graph receives) was worked through for the cases below, against that description and the RTL of
the grant scheduler, the bulk sink and the graph unit.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - H1
     - The length notice arrives while another domain has filled the whole budget with its own
       chunks, none of them answered yet.
     - medium
     - The copy is listed again at the tail of its own domain's FIFO. Its domain becomes active,
       so the shares are split within four cycles, and the copy is fitted against its own share
       only, because the other domain's bytes out never enter the fit test. With a budget of 4,096
       bytes and equal weights the copy has 2,048 bytes out right after its notice, while the
       other domain keeps its 4,096 bytes counted and gets no new grant until its arrivals bring
       it under its new share.
     - ``mover_grant_graph_late``, ``mover_grant_graph_late_small``
   * - H2
     - The initiator tile (the tile that runs the copy) resets alone while chunks of its copy are
       granted and unanswered.
     - high
     - As the specification states for any payload transfer, the receive never ends at the home.
       The buffer stays popped, the GRAPH_RECV never completes, and the granted bytes stay counted
       against the domain's share there until the home resets too. The scheduler keeps granting
       the copy's later chunks while they fit the share, and the reset tile drops each of them as
       a bad packet (core 8, GRAPH_RECV) because its engine slot has no command out. The copy stays
       at the head of its domain's FIFO, so that domain's later transfers at this home are never
       granted. A leftover grant that meets a new GRAPH_RECV of the same engine slot is now taken
       only when it fits the new copy's phase (specification, Reset). A chunk grant before the new
       copy's length notice, or one of another transfer number, is dropped and logged as a bad
       packet with this tile, core 8 and GRAPH_RECV, so no chunk of the new scratch area can reach
       the old buffer. A chunk grant of the same transfer number after the notice cannot be told
       from the new copy's own and is taken.
     - ``graph_copy_leftover``, ``graph_copy_leftover_small``: three copies each meet a chunk
       grant of their own transfer number before the buffer grant, and a chunk grant of another
       number and a second buffer grant after the notice. All nine are logged, none becomes a
       stream job, and every copy lands whole. ``top_graph_leftover_grant``,
       ``top_graph_leftover_grant_small`` reset the initiator alone with chunks granted and start a
       new GRAPH_RECV in the slot.
   * - H3
     - A chunk write at the destination is answered with SLVERR while later chunks are still
       granted or on the link.
     - high
     - The write response marks the receive failed. The receive still ends only once its last
       packet has arrived, the bytes seen make up the noticed total and every write has been
       answered, so no late chunk can land in the next owner of the buffer. The queue manager then
       returns the buffer to its pool and GRAPH_RECV completes MEM_ERROR. The home logs the write
       error with the address of the packet's first byte, and the graph unit takes MEM_ERROR from
       the RESULT without a record of its own.
     - ``payload_mover_graph``, ``payload_mover_graph_small`` (SLVERR from the middle of the
       second chunk of a 3,000-byte copy on, the receive ends after every chunk with the error,
       and every write error record names the engine slot, GRAPH_RECV and the first byte of a
       chunk that reaches the failing region), ``top_graph_chunk_slverr``,
       ``top_graph_chunk_slverr_small``, ``graph_copy_errors`` (the copy completes
       MEM_ERROR, publishes nothing and logs nothing). The row needs no change of the RTL.
       ``top_graph_chunk_slverr`` injects the SLVERR at the top level.
   * - H4
     - The copy's output is smaller than one chunk (for example 224 bytes).
     - low
     - The notice lists the receive again with 224 bytes. It is granted in one chunk of 224 bytes
       with ``last`` set once it fits the domain's share, and the single DATA packet carries
       ``last`` and a ``total`` of 224, so the receive ends on it.
     - ``top_graph`` (a copy of 224 bytes), ``payload_mover`` (random copies from 4 bytes),
       ``payload_mover_done_pairs`` (copies of 64 bytes)
   * - H5
     - A weight changes while chunks of the copy are out.
     - medium
     - Only the shares follow the weight, within four cycles, and the bytes already counted stay
       as they are. A larger share lets the copy be granted up to it at once. A share below the
       copy's bytes out grants nothing more until arrivals bring the copy back under it. In the
       test the copy goes from 2,048 to 3,072 bytes out when its weight goes from 1 to 3, keeps
       3,072 with no new grant when the weights become 1 and 3 the other way round, and ends with
       every count back at zero.
     - ``mover_grant_graph_late``, ``mover_grant_graph_late_small``
   * - H6
     - A stray last DATA packet with a small ``total`` names a live graph receive, either before
       its notice or while its chunks are out.
     - high
     - Before this change the sink took the packet's ``last`` and ``total`` and ended the receive
       as soon as the bytes seen reached that total, with chunks still granted, and wrote its
       bytes when they lay in the buffer. The sink now keeps the receive's phase (buffer grant
       sent, notice taken) and the noticed total, and drops and logs any packet that does not fit
       the phase. A stray counts neither as seen nor as last and does not fail the receive.
     - ``payload_mover_graph_stray_last``, ``payload_mover_graph_stray_last_small``
   * - H7
     - A stray length notice names a graph receive whose buffer grant has left, or one whose
       buffer grant has not left yet, or one that already had its notice.
     - high
     - Before this change the first notice of a parked receive was taken with the length it
       carried, and notices that the scheduler ignored were not logged. The sink now passes on only
       a notice that comes after the buffer grant and before any other notice, in the buffer's
       first data beat, with a total of 1 up to the buffer's size. Others are dropped and logged. A
       stray notice that fits in all of these is still taken, because nothing in the packet tells
       it from the sending tile's own.
     - ``payload_mover_graph_stray_notice``, ``payload_mover_graph_stray_notice_small``,
       ``payload_mover_graph_duplicate_notice``, ``payload_mover_graph_duplicate_notice_small``,
       ``top_duplicate_notice``, ``top_duplicate_notice_small``

Cases for the order after a failing write
-----------------------------------------

Operations decided on a handle while an earlier write of it is still out must not complete OK on
data that the write never stored (``doc/architecture.rst``, Order after a failing write). The cases
below were worked through against that design and its RTL. The last column names the tests that
make each case, and the row says where no test makes it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Case
     - Severity
     - Answer of the design
     - Covered by
   * - O1
     - A DEQ_PTR parked on an empty ring is woken by an ENQ_PTR whose tracked slot write then
       fails. The woken read returns the old slot word.
     - high
     - The dequeue's decision finds the write open in the watch and records its slot. The memory
       port issues the read after the write has answered, so the entry is doomed by then and the
       response is handled as a read error: MEM_ERROR, no result word.
     - ``top_fault_cases``, ``top_fault_cases_small``
   * - O2
     - A POOL_PUSH parked on a full pool is woken by a POOL_POP whose array read then fails.
     - high
     - The pop's decision keeps its wake bits, and they leave with the pop's failed response,
       which also faults the line. The push runs after that and completes MEM_ERROR.
     - ``top_fault_cases``, ``top_fault_cases_small``
   * - O3
     - Two ENQ_PTRs of one core on one ring, the first on the last slot of a line that answers
       SLVERR and the second on the next line, whose write passes.
     - high
     - The second is tracked with the first's slot in its wait set, so its result leaves after the
       first write and as MEM_ERROR. Its slot stays written, and the scoreboard takes the ring from
       memory after the invalidate.
     - ``top_fault_order``, ``top_fault_order_small``, ``order_track`` (results against the
       writes open at their decision, out-of-order answers)
   * - O4
     - A DEQ_PTR launched right behind an ENQ_PTR on an empty ring, not woken, reads the slot
       whose write fails. A POOL_POP right behind a failing POOL_PUSH pops the word it was writing.
     - high
     - Same as O1 without the wake. Both reads overlap the failing write, so they are issued after
       it has answered and find their entries doomed.
     - ``top_fault_order``, ``top_fault_order_small``. The proofs ``queue_mgr/queue_mgr_list``
       (a list and its pool, 20 cycles) and ``queue_mgr/queue_mgr_track`` (a 4-slot ring and its
       pool, 17 cycles) check the rule for operations that complete in the queue manager
       (``DoomedCompletes_A``, one handle). On the ring the first doomed completion lies at cycle
       16 (cover ``DoomedDecision_C``), and on the list its depth was not measured.
   * - O5
     - The previous decision was a tracked write of the same handle, and its take into the
       tracker happens in the cycle of the next decision, so the watch does not show it yet.
     - high
     - The decision stage adds the slot being taken when the previous decision was a tracked done
       of the same handle.
     - ``order_track`` (the bench takes its snapshots from its own records and compares them with
       the watch in every decision)
   * - O6
     - An operation read the line before the descriptor cache marked the fault and is decided
       after the failed slot's result has left.
     - medium
     - A failed slot lingers after its result until the mark is made and the entry that held the
       handle's token at the mark has let it go. Every later holder reads the line after the mark,
       so no stall between the line read and the decision can miss the failure. A completed
       DESC_INVALIDATE of the handle still ends the linger early. A park decided while the failed
       slot lingers is recorded as failed, so a refusal of it completes MEM_ERROR.
     - ``order_track``, ``order_track_small`` and ``order_track_slow`` (random token holders, the
       watch checked in every decision against the holder at the mark, 126 failed writes held for
       a holder in ``order_track``). ``top_fault_late_decision``, ``top_fault_late_decision_small``
       decide an ENQ's publish over 64 cycles after the failed result, but no top-level test can
       stall a decision on purpose. ``top_fault_refused_causes`` and its Small form launch a
       park without a wait budget at 49 offsets one cycle apart around the failed result, and all
       49 complete MEM_ERROR (``make test``). Their completions spread from 4 cycles before to 21
       cycles after the failing ENQ_PTR's, so the decisions cross the result, but which of them
       fell in the linger cannot be seen at the ports.
   * - O7
     - A completion made at the decision without an access (EMPTY, FULL, DENIED, a list enqueue
       onto an empty list) while a write of the handle is out that then fails. Also a POOL_PUSH
       that arrives on a full pool right after a POOL_POP whose read then fails, without having
       waited.
     - medium
     - With a set of open writes or a failed slot in its snapshot, the completion takes a tracker
       slot without a write of its own and leaves when the set has cleared, as MEM_ERROR when one
       of them failed. The same holds for a read answered before the failing write: it reserves a
       slot at its decision, and its completion goes to the tracker with what is left of the set.
       The push case follows a failing read, which the specification (Errors) leaves as decided,
       because a read stores nothing. An EMPTY or FULL that finds the queue or pool empty or full
       parks, and the wait engine decides a few cycles later whether it may wait. The park records
       its set in the watch like an access. When the wait engine refuses it, for whatever reason
       (no wait budget, a wait bound of zero, the home's limit, the quota, a hold or a cancel), or
       a waiter leaves without a wake (time-out or cancel), the ordering table keeps the entry in
       a state of its own until the set has been answered. It then completes as decided, or
       MEM_ERROR with zero result words when a write of the set failed. A decision on a faulted
       line clears result 1, which otherwise carried the ring's wait bound into the MEM_ERROR.
     - ``order_track`` (completions without a write and on reservations), ``queue_mgr``,
       ``queue_mgr_small``, ``queue_mgr_room``, ``queue_mgr_room_small``,
       ``queue_mgr_room_mem_error`` (results from the tracker checked against the model, up to 265
       such completions per run). At the top level ``top_fault_no_access`` and
       ``top_fault_no_access_small`` decide an EMPTY and a FULL without a wait budget behind a
       failing slot write, and ``top_fault_refused_wait`` and ``top_fault_refused_wait_small`` a
       waiter that runs out of its budget while the write is out, a park refused by the ring's
       wait bound and a DEQ_PTR on the faulted line of a ring whose wait bound is one. With the
       hold in place, ``make test`` passed these four, ``top_fault_cases`` and its Small form, every
       ``order_table`` and ``queue_mgr`` unit test, ``top_random_all`` seeds 1 to 4 and 6 of the
       Large build and all six of the Small build, ``top_random_lists_s1``, ``perf_hot_queue`` (7.0
       cycles per enqueue) and ``perf_hot_queue_small`` (7.4), and ``top_random_all_s5`` stopped
       at its listed difference. ``top_fault_refused_causes`` and ``top_fault_refused_causes_small``
       refuse a DEQ_PTR and an ENQ_PTR park behind a failing slot write by the home's limit, by a
       domain quota of 4 and by a hold, and cancel a waiter behind it while the write is out and
       after it has failed. All of them complete MEM_ERROR with zero result words in ``make
       test``. ``top_fault_payload_park`` and ``top_fault_payload_park_small`` do the same for
       payload parks from the other tile: a DEQ on an empty ring and an ENQ on a full ring behind
       a failing POOL_PUSH of the ring's pool, and an ENQ on an empty pool behind a failing
       ENQ_PTR, each refused, out of its budget, or cancelled after the failed write, and a DEQ
       and an ENQ woken by the failing write itself. Each first runs without the failing write
       and ends EMPTY or FULL, TIMEOUT, CANCELLED or OK. Both builds pass in ``make test``.
   * - O8
     - The tracker is full, so an ENQ_PTR's slot write is not tracked, and it fails.
     - medium
     - A write that finds no room keeps the handle's token until it is answered and writes its
       line from the response, with the fault when it fails. No later operation of the handle is
       decided while it is out. The engine's own writes take the same path. The hold of a refused
       park (row O7) takes no tracker slot, so a full tracker does not change its outcome.
     - ``queue_mgr_room``, ``queue_mgr_room_small``, ``queue_mgr_list_room``,
       ``queue_mgr_room_mem_error`` (room hidden in 40% of the cycles), ``top_fault_tracker_full``,
       ``top_fault_tracker_full_small``, ``perf_hot_queue_small``
       (the cost, 7.4 cycles per enqueue).
   * - O9
     - A doomed read is reported like a failed one.
     - low
     - A doomed response completes MEM_ERROR without an error record, because memory answered it
       and the failing write has logged its own. A refused park or a waiter that completes
       MEM_ERROR behind a failed write (row O7) logs nothing either, because the table completes
       it without the error port.
     - ``queue_mgr_mem_error``, ``queue_mgr_room_mem_error`` (a MEM_ERROR completion without a
       failure of its own must log nothing, 2,169 and 2,309 of them), ``order_track`` (a doomed
       result logs nothing). The top-level tests are ``top_fault_records`` and
       ``top_fault_records_small``.
   * - O10
     - The payload fast path: the second phase of a 2,048-byte ENQ finds the slot writes and the
       pool writes of the ring still out in the tracker.
     - medium
     - Its result waits only for those, not for reads or table entries, and at the test's fixed
       memory latency they are answered before its own write. The stage breakdown is unchanged.
     - ``perf_payload`` (89.0%), ``perf_payload_small`` (88.4%)
   * - O11
     - A DEQ_PTR's wake for producers parked on a full ring now waits for its slot read.
     - low
     - The producers are retried about one memory latency later. The token loop of the hot queue
       has no read in it and keeps its length.
     - ``perf_hot_queue``, ``perf_hot_queue_small``
   * - O12
     - Row C1 of the completion tracker cases: an ENQ_PTR's slot write is still out when a
       DESC_INVALIDATE of its ring runs, and the write fails after software has refilled the line.
     - medium
     - DESC_INVALIDATE and DESC_FLUSH now wait in the table until a probe of the tracker finds no
       unanswered write of their handle. The write error therefore faults the old line, the
       invalidate completes MEM_ERROR and drops it, and the refilled ring is clean.
     - ``top_invalidate_waits``, ``top_invalidate_waits_small`` (400-cycle memory, fail before the
       change). ``top_fault_maint`` and ``top_fault_maint_small`` hold the home's write
       responses for 300 cycles and send a DESC_FLUSH and a DESC_INVALIDATE right behind a
       failing write of an atomic, a ring, a list queue and a pool. A flush or invalidate that
       finds the handle faulted must complete after the failing write was answered.
   * - O13
     - A DESC_INVALIDATE with waiters parked on its handle. Waiting for every older entry would
       wait for the waiters, which only the invalidate can cancel.
     - high
     - Parked and completed entries do not hold back the probe. A waiter woken before the
       invalidate runs clears the probe's release, so its write is waited for as well.
     - ``top_list_queue`` (invalidate of a list with parked DEQ_PTRs, which timed out before
       parked entries were left out), ``top_park_flush``
   * - O14
     - A STACK_POP decided right behind a STACK_PUSH whose node write fails takes the pushed node
       and reads the link word that the write never stored. A second pop would return that stale
       word as a node.
     - high
     - Every atomic that writes memory keeps the token until its writes are answered and then
       writes its line with the completion, or with the fault and MEM_ERROR. No atomic is decided
       behind an open node write, and the pop runs on the faulted line.
     - ``atomic_seq_follow``, ``atomic_seq_follow_small``, ``atomic_seq_follow_fast`` (the push
       fails, a pop follows a second push), ``atomic_seq_mem_error`` (no token passes with a write
       out), ``top_fault_atomic``, ``top_fault_atomic_small`` (statuses and result words)
