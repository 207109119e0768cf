Alnilam-NMA microarchitecture
=============================

This is the design as a new colleague should see it. What is visible at the ports and in the
registers is specified in ``doc/interface.rst``, which wins wherever the two differ.

The design basis is the thesis "Near-Memory Acceleration of Inter-Process Communication on
Tile-Based Many-Core Architectures". We take from it the compositional atomics on software-defined
structures (Section 3.5), the hardware-managed queues with coupled payload transfer (Chapter 4),
the rule that the initiating tile never holds a resource while it waits for a home (its deadlock
argument), and the near-memory graph copy with near-cache writeback and invalidate. We leave
behind its bus locking, its FPGA sizes and its software API. Atomicity here comes from serializing
each handle inside the engine.

Block diagram
-------------

::

          cores (AXI4 sub)                                 mesh (flits, 3 classes)
                |                                                   |
          +-----v------+   commands, per-core credits    +---------v---------+
          |  core_fe   |-------------------------------->|   mesh_adapter    |
          |            |<--------------------------------|  loopback + link  |
          +--+------+--+   results                       +--+----------+-----+
             |      |                                       |          | GRANT, DATA
       async |      | registers                     CMD     |          |
             v      v                                       v          v
        +--------+ +------+                          +-----------+ +---------------+
        | notify | | regs |-- cfg to every unit      | admission | | payload_mover |
        +---+----+ +------+                          +-----+-----+ +-------+-------+
            |                                              |               ^
            |                                        +-----v-------+       | moves
            |                                        | order_table |<------+ done
            |                                        +-----+-------+       |
            |                                              | dispatch      |
            |                                        +-----v-------+       |
            |                                        | desc_cache  |       |
            |                                        +-----+-------+       |
            |                    +----------------+--------+--------+------+
            |                    v                v                 v
            |             +------------+   +-----------+    +------------+  +-------------+
            |             | atomic_seq |   | queue_mgr |    | graph_copy |  | cache_maint |--> L2
            |             +-----+------+   +-----+-----+    +-----+------+  +-------------+
            |                   |                |                |
            +-------------------+----------------+----------------+--> mem_port --> AXI4 memory

Life of a remote enqueue
------------------------

A core on tile I writes HANDLE, OPERAND0 (its source buffer) and LAUNCH of its command page. The
core front end checks the source buffer against the core's windows, stamps the core's domain and
slot into the command, and queues it for the mesh adapter. The adapter sends the CMD only when it
holds that core's request credit for home tile H. At H the adapter writes the command into the
core's own admission entry, which the credit guarantees is free.

Admission checks the handle against the domain's windows, then arbitrates. Its grant moves the
command into the ordering table and returns the request credit to I. The ordering table links the
new entry behind any older operation on the same handle. When the entry holds the handle's token it
is dispatched to the descriptor cache, which attaches the current line (from a forwarding entry, a
bank read or a fill) and passes the operation to the queue manager.

The queue manager checks for room, pops a buffer from the queue's embedded pool, counts the element
as pending, writes the new line back and releases the token, so the next operation on the queue can
start. When the pool read returns the buffer address it asks the payload mover to receive the
payload. The mover sends GRANTs of at most 512 bytes to I, paced by the byte budget and chosen by
weighted round-robin over domains. For each GRANT, I's payload mover reads the chunk of the source
buffer, realigns it and streams DATA back. H's bulk sink writes the beats through the memory port.
When the last write has been acknowledged, the ordering table dispatches the enqueue's second phase,
which queues the ring slot write and advances the tail. The enqueue then leaves the ordering table
for the completion tracker, which sends the RESULT once the slot write is acknowledged. The RESULT
travels back to I, where the core front end releases the held read of SYNC_STATUS.

A local command takes the same path, except that the mesh adapter loops it back instead of sending
flits.

Units
-----

Mesh adapter
~~~~~~~~~~~~

The adapter packs messages into flits and unpacks them, with one receive FIFO per class. Link
credits count the partner's free flit buffers per class. The request credits, one per local core
slot and home tile, live here too, so a core whose credit for a home is out never blocks another
core. Results, grants and data for this tile are looped back without the link.

Grants for the payload mover and the graph unit leave through a buffer of two entries each, with
the head in flops. A buffer takes a grant whenever its own count shows room, so a consumer's ready
reaches only registers, and a grant still leaves every cycle while its consumer is ready.

The receive side takes a GRANT only for a slot that has a command out on the link. It keeps one
bit per core slot, the engine slot included, which is set when the slot's CMD leaves on the link
and cleared when its RESULT arrives. A GRANT whose bit is clear, usually one left over from before
a reset, is dropped with its credits returned and logged with this tile, the core it names and
ENQ (GRAPH_RECV for the engine slot). The check sits in the same cycle as the grant's other
checks, so the grant path keeps its length. A leftover GRANT that meets a new command of its slot
is still taken, and the DATA it causes is checked at its home like any other. The graph unit then
checks a grant to the engine slot against its copy's phase. It takes the buffer grant only while
the copy waits for it, and a chunk grant only after the copy's notice has left, for the transfer
number of its buffer grant. It drops any other grant with a bad packet record, so a chunk grant
left over from a copy before a reset never sends the new copy's scratch data to the old buffer.

When the router side of a sender's link resets in the middle of a DATA packet, the router ends the
packet with a zero flit marked last, so the last flag and the header's flit count disagree. We
only see this after some beats have gone to the payload mover. From the flit that disagrees on,
we write no byte: the beats still owed are made up with no byte enabled, any flits beyond the
count are dropped up to the one marked last, and an empty packet with the error flag closes the
transfer. For example, a packet of four beats cut after its first beat reaches the mover as one
real beat, three beats without strobes and the closing packet. The packet is logged once.

A DATA packet goes to the bulk sink at the pace of the link. The sink takes the header, and the
first beat follows in the same cycle, from the link as from the loopback, so a 512-byte packet of
16 beats holds the sink for the 17 cycles it took on the link. With a free cycle between the header
and the first beat, as before, the bulk receive buffer filled whenever the home's link was busy.
The router then waited for bulk credits in about a third of the cycles, each header sat some 14
cycles in the buffer before the sink reported its bytes as arrived, and the payload rate could
not pass 16 beats in 18 cycles (0.89 of the link rate).

Bad packet records sit in their own module (``aln_mesh_rx_log``). Each class keeps one waiting
record and the link input keeps one more, and a round-robin passes them through one register to
the error log. A class whose record waits pops nothing more, and a packet cut by a link reset is
given up only after that record has left, so bad packets of several classes that end in the same
cycle are all logged. Duplicate CREDITs from the transmit side wait in a FIFO of two, and the
response class stops while one waits. A flit refused at the link input while its record waits is
dropped without a record, because the input cannot be stopped.

Core front end
~~~~~~~~~~~~~~

The AXI subordinate serves the command pages. Each core has staging registers, a sync slot, eight
async tags and a small launch FIFO. A held SYNC_STATUS read is parked in a per-core register so that
the read channel keeps serving other IDs. The front end also registers the expected arrival of a
dequeue's payload with the payload mover and completes the dequeue only when both the RESULT and
the last byte have arrived.

The write side sends its slot updates (busy, dequeue launch, cancel done) to the read side from
registers, so the read side's slot state follows every launch and cancel by one cycle, and a
dequeue enters its launch FIFO one cycle after the payload mover takes its expectation. Engine
commands from the graph unit wait in a two-entry buffer with the head in flops and reach the mesh
adapter one cycle later.

A dequeue can also fail after its home has pushed the bytes, for example when its second phase
finds the pool full or is decided behind a failing write of its handle. We therefore go by the
RESULT's ``pushed`` bit and never by its status or result words. With ``pushed`` set we keep the
expectation and complete on the last byte as usual, whatever the status. With ``pushed`` clear we
cancel the expectation at once, because no byte will come.

At the home the ordering table sets ``pushed`` for a DEQ whose entry was dispatched for its second
phase, which happens only after the payload mover has finished its push. The entry's phase is
kept until the result leaves, and the completion tracker carries the bit in the stored result, so
a status that the tracker turns into MEM_ERROR with zero result words keeps it.

The result RAM is not reset. A per-core flag, cleared by reset, records whether the sync slot has
had a RESULT since, and SYNC_RESULT0 and SYNC_RESULT1 read zero until it has.

Admission
~~~~~~~~~

There is one admission entry for every core of every tile and one per tile for engine commands
(1,152 entries in an SRAM). Pending flags live in flops, grouped so that the source choice can be
made by a pipelined tree that still grants exactly as one flat round-robin. Domains are chosen by
weighted round-robin among those with a pending entry and room in their quota.

Commands that take a buffer or a ring slot (ENQ, ENQ_PTR and POOL_POP from cores) may hold at most
half of the ordering table, 8 entries in Small and 32 in Large, waiting ones included. We need this
because a producer holds its entry for a long time (a payload enqueue for its whole transfer, a
waiting one until a buffer comes back), while the consumers that give buffers and slots back
(DEQ, DEQ_PTR, POOL_PUSH) hold theirs for about one memory access. Without the limit, 16 producers
and 4 consumer cores of one domain in the Small build filled all 12 entries the domain may use with
enqueues, the consumers got about one grant in five but needed two per element, and the pool ran
dry. The producers then parked or retried EMPTY, which took even more grants from the consumers.

The take limit also applies per domain. The arbiter counts the takes of each domain in the table,
which needs the domain of an entry that the table hands to the tracker, and keeps each domain
active for takes for 2,048 cycles after its last one. While another active domain has none, a
domain may hold the limit less one, so an aggressor without a quota leaves a take entry for a
victim that enqueues with gaps. Keeping one entry for each such domain stopped the domain of weight
8 in ``perf_isolation_weights_small`` at 5 or 6 of the 8 entries, and the round-robin's early
refills then gave the domain of weight 1 a share 7.5% too high. Weighted parts of the takes would
be worse, because in Small the parts of weights 1:2:4:8 come to 1, 1, 2 and 4 of 8 entries and
would set the shares instead of the weights.

Each active domain also keeps a weighted part of the ordering table, ``max(1, floor((entries - 1)
* w / W))``. Admission finds the quotient by restoring division over three stages after the weight
sum (two quotient bits a stage in Large), so a part follows a change of a weight or of the active
set in four cycles. A domain outside the active set is divided by *W* plus its own weight, which
gives the part it will have once it is active. A domain at or above its part is granted only while
the free entries leave out what the domains whose commands wait for room lack to their parts, and
the entries kept for domains without a running entry. A domain waits for room from the cycle it
finds none until its last waiting command is granted, so its shortfall still counts in the cycle
when a freed entry is handed out. A domain that does not wait for room keeps
nothing, because while the take limit holds every domain's takes the parts of weights 1:2:4:8 (1,
2, 4 and 8 of 15) would otherwise stop domains at their part although the table has room. Parked dequeues are the case this is for: in
``perf_isolation_aggressor_small`` the idle consumers of the aggressor's ring parked up to 11
dequeues, their domain held 15 of the 16 entries, and the four victims shared one kept entry. The
part test and the per-domain take test are registered from the next counts, a cycle ahead of the
pick, so that their adders stay off the pick path. A class in stage 1 cannot be picked, so its own
count is exact, and the terms of other classes are only ever counted high.

The arbiter keeps the ready sources of each class counted apart by kind, per group and per class.
Stage 1 compares the class and kind of all 1,152 sources with its pick anyway, and registers that
match for stage 2, with the tags of a source set in the same cycle. Stage 2 then starts its source
choice from flip-flops, and the grant's kind comes from the one-hot first source rather than from
an index. This took the class compares off the path from stage 2 into the per-class counters,
which had the least slack of the Large build in the previous round's ``make synth``.
Stage 0 counts the takes in the table plus the picks in stages 1 and 2 that may grant one, and when
that reaches the limit it offers a class only for its other commands. Stages 1 and 2 then mask the
takes out of the group choice and the source choice. While the takes have room, a class is granted
in one flat round-robin order over both kinds, as before. The ordering table tags every free and
every handover to the tracker with the kind of the leaving entry, which keeps the count exact.

Grants made while the takes are held move the class's last grant over the waiting producers. If
the next take simply followed that pointer, it would always go to the producer numbered lowest
after the consumers, and in the fair sharing workload that producer finished its 19 enqueues while
most others had one. Each class therefore also keeps its last granted take and a resume flag, set
when a grant passes over held takes. The first take after a hold starts from the last take, and
the flat order goes on from there. A pick in stage 0 also resumes when such a grant of its class is
still in stage 2, because that grant moves the pointer the pick would start from in the same cycle.
Without it, the fair sharing run ended with 14 to 19 enqueues a producer and did not reach its
first full window.

In the fair sharing workload this also gives the producers their turns. With the pool empty, the
8 enqueues in the table wait in the pool's wait list and are woken in their order, while the other
52 producers wait at admission and are granted in round-robin order as the woken ones leave. Eight
waiting enqueues stay below the home's limit of 11 waiting operations, so an enqueue is refused a
place only while consumers wait as well.

With these rules the Small build streams 2,048-byte enqueues at 88.6% of the link rate
(``perf_payload_small``, up from 51.0%), and its fair sharing run at 15 tiles keeps a Jain index of
at least 0.9990 over 41 windows of 1,000 grants with no refused enqueue
(``perf_fair_t15_128_small``), both measured by ``make test``.

Ordering table
~~~~~~~~~~~~~~

Every operation in flight holds an entry. A same-handle relation recorded at allocation and an age
order give the per-handle chains. Only the head of a chain (the token holder) is dispatched, and
distinct handles dispatch one per cycle. Second phases of payload operations take the token in
arrival order ahead of waiting first phases. Parked operations leave their chain and wait in
per-handle lists kept by the resource they need. Woken operations take the token oldest first, and
a woken operation also waits while an older one of its handle has a wake on the way from the wait
engine. A done that wakes a handle's list also keeps that handle's woken operations out of the next
cycle's pick, whose eligibility was computed before the wake reached the list. Otherwise a younger
waiter released earlier could run between a second phase and the older head that the second phase
woke, and take the slot and buffer that were meant for it. The wait engine decides one park request at a time
and keeps a count of parked entries per domain, so it can refuse a park that would use the last
quota entry of the domain. Without that rule a domain could park its whole quota on an empty ring,
and its own producer would then wait at admission until a waiter timed out. The per-domain counts
take a park or an unpark a cycle after the decision, to keep them off the path of the pick. That is
safe because the next park decision reads them two cycles after a commit at the earliest, and an
unpark that shows a cycle late can only refuse a park that would have fitted. The test of each
domain's count against its quota is registered as well, from the count of the next cycle, because
the reserve stage below sums it over every recorded source. A write of DOM_QUOTA therefore reaches
the wait engine one cycle after the register changes.

The descriptor cache hands operations to every execute unit through one queue, so an operation
that its unit cannot take stops the others behind it. The graph unit takes at most four commands
(``EngineCmds``), and a copy among them can wait for the result of a graph receive that sits
behind the stalled command, which is a deadlock. The table therefore dispatches a graph command
only while fewer than four graph entries are dispatched and unfinished. The count is taken from the
entry states a cycle late, so the previous cycle's pick is added to it. Graph commands never take
the standby register, because the room seen when it is filled may be gone when it fires.

Producers that retry refused enqueues would otherwise win freed places by the timing of their
retries, which is close to random. Random service of *N* producers gives a Jain index near
``1/(1+N/1000)`` over 1,000 grants, about 0.985 for 16 producers and 0.94 for 60, against the target
of 0.99. The wait engine therefore keeps the sources of refused parks in a record of registers as
deep as the table, oldest in slot 0 and packed, with each source's domain and age. A source that
parks or expires is taken out and the younger ones shift down in the same cycle, so the record has
no holes. A source holds a place only while its age is below 2,048 and its domain could let it wait
under its quota. The match stage of a park decision compares the candidate's source with every
recorded source (to record a source once, and to drop it when it parks), finds whether it is the
oldest source that holds a place, and registers whether the free places are all held. The commit
stage then refuses a first park from any other source. Every recorded source ages in the cycles
with a free place, so a source that stops retrying holds places for at most 2,048 such cycles, and
a full record of them for no longer. The expired sources are always the oldest, and they leave
from slot 0 one per cycle.

The rate of a hot queue is set by the loop that its token runs through the table, the descriptor
cache and an execute unit. To keep that loop short, the table reads the command of a busy handle's
next first phase ahead into a standby register, and the holder's release sends it to the cache in
the next cycle, ahead of picks already queued. Only a release from the atomic sequencer or the
queue manager fires the standby, and only when the release neither parks nor waits for a second
phase and the handle has no second phase ready and no waiter, because those take the token first.
Any other release still counts in the eligibility of its own cycle, so the successor is then picked
one cycle later by the normal path. For ENQ_PTR on a resident ring the loop takes 7 cycles:

=====  ==================  ===========================================================
Cycle  Unit                Step
=====  ==================  ===========================================================
0      queue manager       done with the new line and the token released
1      ordering table      standby of the next ENQ_PTR dispatched
2      descriptor cache    tag row read and forwarding match
3      descriptor cache    hit decision, line from the forwarding entry
4      queue manager       exec taken, indices and increments
5      queue manager       sums, slot address and window compares
6      queue manager       decision, new line and slot write queued
=====  ==================  ===========================================================

The model of this pipeline (``doc/models.rst``) showed three rules that the table must keep. The
compare stage of allocation also matches the operation in the encode stage, which then becomes the
tail. An append checks that its tail is still in the chain after the token release of the same
cycle, and otherwise starts a new chain. A second phase whose data has arrived waits for an older
second phase of the handle that is still waiting for data, while first phases go on.

Completion tracker
~~~~~~~~~~~~~~~~~~

Many operations end with one memory write and nothing else to do (ENQ_PTR, POOL_PUSH, the second
phase of a payload ENQ or DEQ). Waiting for the write response in the ordering table would hold an
entry for the whole memory latency, and a 16-entry table cannot cover 100 cycles at one enqueue per
8 cycles. Such an operation therefore leaves the table as soon as its write is queued and waits in
the completion tracker, which has one slot per outstanding memory write (32 in Large, 16 in Small).

The queue manager hands an operation over by a done that carries its finished result and the track
flag, and only while the tracker shows room. Room means two free slots beyond the reservations
(Order after a failing write), because two decisions can be on their way when the flag is sampled.
Without room the write keeps the handle's token and stays in the table until it is answered, so a
full tracker costs speed and nothing else. At the handover the table frees the entry,
which admission can reuse at once, but the operation still counts against its domain's quota until
its result leaves. Admission therefore sees two events: a vacated entry at the handover and the
quota release with the result.

The queue manager's write carries tag bit 7. When the memory port takes it, the tracker replaces the
low tag bits by the slot number, taken from a FIFO of slots in handover order, which is the order in
which the queue manager issues its accesses. Write responses with bit 7 set end in the tracker. A slot
whose response has arrived joins a ready FIFO, so tracked results leave in the order of their write
responses, alternating with the table's own completions for the result queue. A slot without a
write of its own (below) goes ahead of the head of that FIFO.

A slot's result also waits for the earlier tracked writes of its handle. The queue manager takes a
snapshot of them at the decision (Queue manager, Order after a failing write) and hands it over with
the done, and the slot keeps it as a mask of slots that clears as their responses arrive. The head
of the ready FIFO leaves only when its mask is empty. A response with an error sets the doomed flag
of every slot whose mask holds it, and a doomed result leaves as MEM_ERROR with zero result words
without logging or faulting anything more.

A write error turns the result into MEM_ERROR with zero result words, logs a memory write error and
faults the handle. The tracker sends the handle to the descriptor cache, which marks the line by a
tag compare in the way it unpins idle handles. The line is still cached at that point, because the
table treats a handle as busy while a tracker slot holds it: the idle check compares the handle
with every live entry and every busy slot, and a tracked result leaving runs the check again.

A DESC_INVALIDATE or DESC_FLUSH waits in the table until the tracker holds no unanswered write of
its handle. Otherwise a late write error would fault the line that the next operation refills, and a
late slot write could land after software had reused the old ring array. The table probes one such
entry per cycle (round-robin) once no older entry of its handle can still run, because no new write
of the handle can reach the tracker from then on. Parked entries do not count, since the invalidate
cancels them, and a waiter that is woken before the invalidate runs makes it probe again. The probe compares the handle with every busy slot in
the tracker, and an entry whose probe finds no open write is released to the scheduler for good.
This costs an invalidate at least three cycles, and a write's latency when one is out.

Descriptor cache
~~~~~~~~~~~~~~~~

Four ways, tags in flops and each way's data in its own single-port bank, so a dispatch read and a
line write can proceed in one cycle. Four forwarding entries hold the most recently written lines,
which serves a hot queue without touching the banks. A line is pinned while its handle has work in
the ordering table and while any memory access for it is outstanding. A miss on a set whose ways
are all pinned holds new operations on that set in the ordering table until a way unpins. A held
operation does not count as work of its handle, because the line it would keep pinned is what the
hold waits for. For example, with four rings of one set each running a slow DEQ_PTR, a miss on a
fifth ring of the set and one more command for each of the four, the four lines unpin as the
DEQ_PTRs finish and the miss takes one of them. A miss that finds no free miss register waits in
a queue of its own so that hits behind it go on. A bank write lands a cycle after its line is
written, or later when a dispatch read holds the bank, so the forwarding entries are needed for
correctness as well as speed. An entry is only replaced once its line has drained, so a
forwarding match made in the cycle that its entry takes a new line is dropped at the hit decision,
and that operation reads the old line from its bank. DESC_INVALIDATE also drops the handle's
forwarding entry. A
DESC_FLUSH or DESC_INVALIDATE of a faulted line completes MEM_ERROR even when its writeback passes,
and only the invalidate drops the line.

Execute units
~~~~~~~~~~~~~

The atomic sequencer runs the multi-access sequences of the atomics. The queue manager runs rings,
list queues and pools, including the two phases of payload operations. The graph copy unit walks
object graphs through the type table. The maintenance unit turns ranges into L2 line commands, one per cycle.
Each unit keeps several operations in flight and answers the ordering table with what it did: a new
line, a token release, a completion, a park or a wait for a second phase.

Atomic sequencer
~~~~~~~~~~~~~~~~

An atomic passes three decision stages in ``aln_atomic_decide``: word select, then the low half of
the sum and the compares, then the high half and the decision. ``aln_atomic_seq`` issues the node
accesses of the decision, keeps each entry's record (the new line and what the response leads to)
in a RAM, and finishes the operation from its responses. FETCH_ADD, CAS, SEM_WAIT and SEM_POST
change only the line, so they complete and pass the token on at the decision, and the next atomic
on the handle follows a few cycles later.

The linked stacks and lists keep the token while their node accesses are out. A STACK_PUSH writes
the old head into its node's link word. A LIST_ENQ writes a null link into its node and, when the
list is not empty, the node's address into the old tail's link. The two writes go out back to back,
and the response that answers the last of them sends the line from the record with the completion
and the release. When a write failed, that completion is MEM_ERROR with the fault and the same line.
The next operation on the handle therefore reads the line after the fault is marked and completes
MEM_ERROR, as the specification (Errors) requires. A STACK_POP or LIST_DEQ reads the head node's
link word and writes the line with that word as the new head. A failed read, or a link that the
domain may not reach, completes MEM_ERROR without a line, so the structure stays as it was.

We hold the token across node writes because a pop decided behind an open push would take the
pushed node and read a link word that the push has not stored yet, or never stores if its write
fails. The cost is that pushes and enqueues on one handle run one memory write round trip apart,
as dequeues of one list queue already run one read round trip apart. No requirement sets a rate
for linked stacks or lists, and rings and pools do not pass through the sequencer.

Queue manager
~~~~~~~~~~~~~

An operation passes three stages. The first computes indices, increments and the ends of the
ranges that the windows must hold, the second the sums, addresses and window compares, and the
third decides the outcome, the new line and at most one 8-byte memory access. Most operations
release the token in that third stage, so the next operation on the handle follows a few cycles
later while the access is still out. Each access carries its ordering table entry as tag, and the
entry's record (what the response leads to and the line as it was decided) waits in a RAM. The
response side reads the record back, checks a pointer read from memory against the windows over
three stages, and turns it into a completion, a payload move or, for a graph receive, an L2
invalidate.

A list queue differs from a ring in one place: a dequeue learns the new head only from the link
word of the element it takes. When the list holds more than one element, the decision stage keeps
the token, queues the link read and leaves the new line (count, armed bits) in the record. The
response writes the line with the link word as head link and releases the token together with the
completion, or for a payload dequeue together with the move and the wait for the second phase. A
failed read completes MEM_ERROR without a line, so the list is unchanged. Dequeues of one list are
therefore one memory round trip apart, while enqueues, dequeues of a one-element list and
operations on other handles keep the pipelined rate.

Enqueues need no read. ENQ_PTR and the second phase of a payload ENQ write the link word into the
old tail, or set the head link without any access when the list is empty. A payload dequeue of the
last element has nothing to read either. The decision stage then injects the element into the
response pipeline through a one-entry register that goes ahead of memory responses, so the move
starts from the same place as every other dequeue's.

A held link read keeps its descriptor cache write window open until the response. The cache
admits new line operations only while every open window can still find a forwarding entry, so a
few lists dequeuing at once can slow the dispatch of other line operations for the length of a
read.

Order after a failing write
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The token leaves at the decision, so the next operation on a handle can run while an earlier write
of that handle is still out. When that write fails, the operations decided in between must not
complete OK on data that was never written. We keep the waiting off the ordering table and the
token loop, because a fence that held completions of a handle behind every open access of it cut
``perf_payload`` from 89.0% to 83.5% of the link rate. The second phase of a 2,048-byte ENQ then
took 296 cycles instead of 180, since its entry and result waited behind the reads and writes of
the consumers on the same ring.

The decision stage compares its handle with every busy tracker slot (the watch). The result is the
set of tracked writes of the handle that have not been answered, plus the slot being taken in this
cycle when the previous decision was a tracked write of the same handle, because that slot is not
yet busy in the tracker. The watch also reports whether a slot of the handle has failed. Every
completion of a core's operation then leaves through the tracker whenever that set is not empty or
a slot has failed:

==============================  ===================================================================
Operation                       Use of the snapshot
==============================  ===================================================================
Tracked write                   handed to the tracker with the done, the result waits for the set
Completion at the decision      with a set or a failed slot, handed to the tracker as a slot
                                without a write of its own, the result waits for the set
Access answered here            kept by entry in ``aln_queue_mgr_watch``, a failure in the set
                                dooms the entry, and a set that is still open when the completion
                                leaves the response side goes to the tracker with it
Park                            kept by entry like an access, and read by the ordering table when
                                the park is refused or the waiter leaves without a wake
==============================  ===================================================================

A slot without a write counts as answered when it is taken and leaves as soon as its set has
cleared, ahead of the head of the ready FIFO. The tracker has no way to refuse a completion from
the response side, because holding the response would also hold the write responses that the set
waits for. A read with a set therefore reserves a slot at its decision, and
the reservation is given back when its completion leaves, with or without the slot. The decision
stage waits while the tracker has no room for a completion or a reservation that needs one. The
wait costs only speed, because the tracker frees its slots from write responses alone.

A write that finds no room, and every write of the engine's own operations, is not tracked. Such a
write keeps the token and leaves its new line in the entry's record, and its response writes the
line, releases the token and completes the operation, like a held list dequeue. When it fails, the
line is written with the fault, because no later decision can have changed it. No later operation
of the handle is decided while the write is out, so every write is either watched or ahead of the
next decision. With 16 slots and 100-cycle memory the Small build runs short of room on a hot
queue, where ``make test TESTS=perf_hot_queue_small`` gives 7.4 cycles per enqueue against 7.0
while such writes went untracked and released the token at the decision.

The wait engine decides a park a few cycles after the decision stage, and it may refuse it for
reasons that the queue manager cannot see (the home's limit, the domain's quota, a hold or a
cancel). A refused park, or a waiter that times out or is cancelled, therefore goes to a state of
its own in the ordering table while its recorded set is still open, and completes when the set
has cleared, as MEM_ERROR with zero result words when a write of the set failed. The table reads
two bits per entry from the watch (a write of the set still out, a write failed), so the hold
takes no tracker slot and a full tracker does not change the outcome. For example, take an
ENQ_PTR on an empty ring followed by two DEQ_PTRs without a wait budget. The second DEQ_PTR finds
the ring empty while the ENQ_PTR's slot write is still out, and when that write fails it completes
MEM_ERROR once the write has been answered, not EMPTY.

The per-entry sets take 2,048 flops in Large (64 entries by 32 slots) and 256 in Small, and they
clear as the tracker reports write responses.

A response whose entry is doomed enters the response stage with its error bit set, so it takes
the existing paths for a failed read or write: MEM_ERROR, the handle faulted, no payload move. It
logs no error record, because memory answered it, and the failing write has logged its own. A
failed response sends only the fault to the descriptor cache and no line, because its decision
already wrote the line and a later decision on the handle may have changed it since. The
overlapping-word rule of the memory port makes the common case exact. A DEQ_PTR that reads the
slot of a failing ENQ_PTR is issued after the write has been answered, so its response always finds
the entry doomed.

Wakes are the other path. A decision that issues an access answered here (a read, or a write that
is not tracked) keeps its wake bits by entry and sends them with the response's done instead. A
POOL_PUSH parked on a full pool and woken by a POOL_POP whose read fails therefore runs after the
fault is in the line and completes MEM_ERROR. Tracked writes still wake at the decision, because their woken readers are covered by
the watch.

The token of such an access has already moved on at the decision, so the ordering table keeps new
operations of the handle back while the access is out and the handle has waiters. Otherwise a new
POOL_PUSH could take the room that the POOL_POP's response is about to offer the parked one. A
handle without waiters is not held, so a hot queue keeps its rate.

A woken operation passes the wake on to the next head of its list only when its own decision
leaves that list's need met. The queue manager and the atomic sequencer know the structure after
the decision, so they set the bit of the operation's own list in the done. A DEQ_PTR that takes
one of two elements sets the DEQ bit, one that takes the last does not, and one that ends DENIED
or MEM_ERROR without taking anything sets it as the need stands. These bits travel like the other
wake bits, so for an access answered here they come with the response. The table holds new first
phases back only for the lists above (the slot list behind a DEQ or DEQ_PTR, the buffer list behind
an ENQ's pop, a POOL_POP or a GRAPH_RECV), not for the operation's own list. Holding them for the own
list as well stalled the queue manager for up to about 1,900 cycles under the aggressor of
``perf_isolation_aggressor``, whose consumers keep dequeues parked on their ring, so a new first
phase can go ahead of a waiter that such a response retries. Passing every wake on would
not be harmless. Behind a failing structure write the retried waiter is decided after the write
and must complete MEM_ERROR, although it parked before the write and nothing was there for it.
The table still passes the wake on for a woken entry that another unit ends (a read error of its
descriptor), since that entry has taken nothing. The wait engine hands on only a wake that
reaches a head in the cycle the head times out or is refused its park, which would be dropped
otherwise.

The descriptor cache marks the fault three cycles after the failing response. An operation that
read the line before that but is decided after the failed slot's result has left must still see
the failure. A failed slot therefore lingers after its result. When the mark is made, the tracker
takes from the ordering table the entry that holds the handle's token, if any, and the slot lingers
until that entry no longer holds it. Every later holder of the token reads the line after the mark.
The lingering slot is still busy, so it pins the line and is matched by the watch, but it holds no
result and is not counted in the tracker's busy count that admission uses. A DESC_INVALIDATE of the
handle ends the linger when it completes, because the operations after it run on a refilled line
and must not be taken for late ones.

For the payload test the snapshot costs nothing measurable. ``make test TESTS=perf_payload`` gives
the same stage breakdown of a 2,048-byte ENQ with and without it:

==========================  ============  ==========  ===========
Stage (mean cycles)         Before        With watch  Fence
==========================  ============  ==========  ===========
command to the home         20.0          20.0        19.8
admission and first phase   82.4          82.4        113.8
pool pop                    69.2          69.2        77.1
grant wait                  418.8         418.8       323.7
data                        212.6         212.6       214.6
write responses             143.5         143.5       143.3
second phase                179.7         179.7       296.4
result to the core          21.9          21.9        22.1
total                       1148.1        1148.1      1210.7
link rate                   89.0%         89.0%       83.5%
==========================  ============  ==========  ===========

The producers' slot writes and the consumers' pool writes are answered in issue order at the fixed
latency of that test, so a result never finds an earlier write of its handle still out.

Pool top cache
^^^^^^^^^^^^^^

A payload enqueue needs a buffer before its payload can move, and reading ``pool_base[top - 1]``
costs it a memory round trip on its critical path. A ring therefore keeps the buffer on top of its
embedded pool in its own descriptor (word 7, bit 63 valid). Every operation that changes the pool
top holds the token and writes the line, so the cache is kept exact there:

==============================================  ============================================
Operation on the ring's pool                    Cache afterwards
==============================================  ============================================
Push (POOL_PUSH, DEQ second phase, a failed     valid, the pushed buffer
ENQ or graph receive giving its buffer back)
ENQ first phase with the cache valid            taken: the buffer goes to the response side
                                                without a read, and the cache is cleared
Any other pop (ENQ with the cache clear,        cleared
POOL_POP, GRAPH_RECV)
==============================================  ============================================

A valid cache always equals ``pool_base[top - 1]``, because a push writes that word and sets the
cache in one decision, and every pop clears it. The word written by the push may still be in
flight when a later pop reads it, which the memory port orders, and a hit does not read it at all.
The cache never needs to be dropped. An evicted line carries it to memory and back, and nothing
changes the pool array while the line is out, because every change goes through the line. After
DESC_INVALIDATE, software writes the descriptor with word 7 zero. A faulted handle completes every
operation MEM_ERROR, so its cache is never used.

The ENQ that hits hands the buffer to the response side through the same one-entry injection
register as a list dequeue of its last element, and the buffer is checked against the windows
there like a buffer read from memory. The cache pays off when pushes and enqueues alternate, as
when consumers return buffers while producers enqueue. A run of enqueues without pushes between
them reads the pool as before, from the second enqueue on. Lists and standalone pools have no
cache.

In the payload measurement (``make test TESTS=perf_payload``, 16 producers on four tiles enqueueing
2,048 bytes into one ring while local consumers dequeue), the cache brought the mean enqueue
latency from 1,398 to 1,177 cycles and the home link rate from 0.728 to 0.864.

Graph copy
~~~~~~~~~~

A graph operation walks its graph twice. The discovery pass numbers the objects in breadth-first
order and gives each one its offset in the output. The rewrite pass, run once the destination has
granted a buffer, reads every object again, replaces each pointer by the buffer address plus the
target's offset, and packs the words into 256-byte writes to the output area of the scratch region.
The output then leaves in chunks as the destination grants them (see Graph receives under
Payload mover). Writeback and invalidate run only the first
pass. The unit is split as follows.

=====================  =========================================================================
Module                 Role
=====================  =========================================================================
``aln_graph_copy``     Operation queue, GRAPH_RECV, buffer grant, length notice, chunk grants and
                       completion
``aln_graph_head``     Object records and type words, fetched one object ahead of the walk
``aln_graph_type``     The two type entries read last, and the read and window check of others
``aln_graph_walk``     Unit instances, the word feed of the visited table, memory sources
``aln_graph_control``  Object sequencing, size and window checks, maintenance, first error
``aln_graph_body``     Body reads into a staging buffer and the word scan
``aln_graph_visit``    Lookup pipeline over the on-chip visited table, reorder buffer, offsets
``aln_graph_hash``     Probe entries of the in-memory hash
``aln_graph_list``     Object list: on-chip ring, spill and refill
``aln_graph_pack``     Output packing and its writes
``aln_graph_port``     Round-robin of the four memory sources onto the unit's memory requester
``aln_graph_layout``   Scratch layout from SCRATCH_BASE and SCRATCH_SIZE
=====================  =========================================================================

For each object the walk needs the type word, then the 128-byte type entry, unless the entry is one
of the two it read last in this pass, and then the body in bursts of up to 256 bytes. The type entry
is checked against the windows when it is read. The head unit keeps two slots, so it takes the next
object's record from the object list and reads its type word while the walk still works on the
current object. Each object then costs one memory round trip on the walk's path instead of two.
A flushing copy must write back an object's lines before it reads any of them, so in its discovery
pass the head unit reads a type word only for the current object and only after that writeback.
In the unit testbench (``make test TESTS=graph_copy_many``) a copy of 4,696 objects of 40 bytes
takes 301,137 cycles, against 417,378 when every type word was read on the walk's path.

The lookup pipeline takes one word a cycle. It checks the address, folds the key to a set, reads
the set's four ways and compares them. A miss allocates a way at once, and a later lookup of the
same set waits in stage 3 until that write is done. A miss in a full set goes to the hash. Every
word then enters a 16-entry reorder buffer, which releases words in walk order as their lookups
finish. New objects join the object list as they leave, so the list keeps the breadth-first order
even when a spilled key's probe returns after a later key's on-chip allocation. The front of the
pipeline stops while the buffer could not take the words already behind stage 3.

The hash folds a key in one stage and masks it and forms the slot address in a second. The key
then takes one of eight probe entries, each of which reads one slot at a time and steps to the
next slot on a different key. Eight probes can thus be out at once. Two rules keep the table
consistent with several probes in flight. A key is compared with every busy entry for a cycle
before it takes one, and it waits while an entry holds the same key, so a shared child that two
parents reach at once is looked up a second time only after the first lookup has inserted it.
A probe of a slot waits while another entry has a read out or an insert pending on that slot, so
two new keys never claim the same empty slot. Inserts and the later offset writes go through the
memory port, which keeps accesses to one word in issue order, so a probe that follows an insert
sees the key. The first spilled key of a traversal clears the table with 256-byte writes of zeros.

The object list keeps its newest 1,024 records (256 in the Small build) in an on-chip ring. When
the ring holds 64 records short of full, its oldest 32 are read out and written to the worklist in
one burst. A record below that spill point comes from a two-burst refill buffer, fetched ahead of
the walk. The rewrite pass reads the list from the start again, through the same refill buffer.

The offsets of on-chip objects sit in a RAM indexed by their visited entry, and a spilled object's
offset is written into its hash slot when it is placed. Offsets and byte counts are 19 bits wide,
which covers the largest output of 262,144 bytes.

Payload mover
~~~~~~~~~~~~~

The mover holds the home's grant scheduler, 16 stream contexts for outgoing data, and the bulk sink
for incoming data. A byte rotator realigns source beats to destination lanes. Every receive the
queue manager asks for (the payload of an ENQ, or the buffer of a GRAPH_RECV) is listed in its
domain's FIFO of transfers at the home. For an ENQ the home asks the initiator for the data one
chunk of at most 512 bytes at a time with GRANT messages, and the initiator answers each GRANT
with one DATA packet.

**Domain shares.** GRANT_BUDGET is split among the domains that are active at the home, in
proportion to their weights. A domain is active while it has a listed transfer or granted bytes that
have not arrived, and for 2,048 cycles after that. The hold matters for a domain with gaps between
its transfers, such as a core that runs synchronous 128-byte ENQs: without it the other domains
would take the whole budget in every gap, and the next small transfer would queue behind all of
their bytes at the home's ejection link. With *B* the budget, *w* a domain's weight and *W* the sum
of the weights of the active domains (a weight of 0 counts as 1), the domain's share is ``max(512,
floor(B * w / W))`` bytes. We avoid a divider: a constant table holds ``floor(2^16 / W)`` for every
possible *W*, and the share is ``(B * table(W)) >> 16`` times *w*, in four pipeline stages. The
shares are recomputed every cycle and follow a change of the active set, a weight or the budget four
cycles later. With every domain at weight 1 and the default budget of 4,096 bytes, a lone domain may
have 4,096 bytes out, and two active domains 2,048 each. A domain that had a transfer within the
last 2,048 cycles therefore finds at most the other active domains' shares ahead of its chunk at the
home, while after a longer idle spell the others may hold the whole budget. Because every share is
at least one chunk, the sum of the shares can exceed the budget when many domains are active, by at
most 511 bytes per domain.

**Fitting and picking.** A domain's head chunk fits when the domain has no bytes out, or when its
bytes out plus the chunk are within its own share. When only part of the chunk fits, the chunk
shrinks to the space left in the share, down to 256 bytes, so that a share that is no multiple of
512 is still filled. The bytes out of other domains never matter, so a domain whose head does not
fit holds up nobody else. Among the domains whose head fits, the scheduler picks by a byte-deficit
weighted round-robin. Each domain has a signed deficit. A pick is allowed only while the deficit is
positive, and the chunk's bytes are subtracted from it. When no fitting domain has a positive
deficit, every domain with a listed transfer gets ``512 * w`` more, capped at ``512 * w``, and the
pick of that cycle already uses the new credit. The cap keeps a domain that is blocked by its share
from saving up credit. A domain with nothing listed keeps its deficit and gets no refill, so a
domain that comes and goes gains nothing by it. The refill waits while a domain with credit is only
loading its next transfer, because it would lose that credit. Since deficits are counted in bytes,
the long-run shares follow the weights for any mix of chunk sizes (a 128-byte ENQ of one domain
against 2,048-byte ENQs of another counts as 128 against 512 per grant).

**Pipeline.** The pick uses only registered state, and its result updates the picked domain's head
and bytes out in the same cycle, so the same domain or another can be picked in the next cycle.
The deficit register takes the charge of a pick one cycle later, because the subtract after the
pick did not fit the clock, and the pending charge is taken off wherever the deficit is read. The
picks are the same as with an immediate charge. A transfer's chunks are therefore granted back to
back while its share allows. Each domain
also holds its second transfer in a register, which becomes the head in the cycle after the last
chunk of the first is picked. A loader fills one head or second register per cycle from the FIFO.

=====  ===========================================================================
Stage  Step
=====  ===========================================================================
0      Fit test and deficit-weighted pick among the domains, update of the picked
       domain's head offset, bytes out and deficit
1      Read of the transfer's addresses, initiator and slot
2      Low halves of source and destination address plus the offset
3      High halves with the carries, GRANT into a 4-entry output FIFO
=====  ===========================================================================

A pick is made only while the output FIFO has room for every grant in stages 1 to 3, so a stalled
response link stops the scheduler without losing a grant.

**Bytes out.** The scheduler counts granted bytes twice: per domain, for the fit test, and per
transfer. When a DATA packet of a live receive arrives, the sink reports its transfer and bytes, and
the scheduler subtracts them from both counts, limited to what the transfer still has out. When the
sink ends a receive, whatever the transfer still has out (a packet that was dropped) goes back to
its domain. A byte is thus returned exactly once, by its arrival or by the end of its transfer. A
new budget or weight changes only the shares, never the counts, so a change at run time takes effect
within four cycles and loses or counts twice no byte in flight. A domain that is over its new share
simply gets no new grant until arrivals bring it back within it.

Every GRANT is answered by exactly one DATA packet, with the error flag set when the source read
failed. An ENQ receive ends only when every byte of the transfer has arrived or been dropped, so
after an SLVERR in the middle of a transfer the home still grants the remaining chunks, and no DATA
of the failed transfer can arrive after its buffer has gone back to the pool. The end of a receive
returns its bytes three cycles after the sink reports it, well before the ordering table can give
the entry to a new receive.

**Sink writes and their records.** The sink writes every accepted packet in pieces that end at
256-byte boundaries, one memory write per piece. Each write takes a free ID from a pool of
``2^ceil(log2(WriteMax + 8))`` (64 in the Large build, 32 in the Small), and the ID is its memory
tag. The ID keeps two things: the transfer the write belongs to (a receive entry or a core's
expectation) and the offset of the write's packet within the transfer. The transfer itself keeps
what a record needs besides the address, namely its base address, the initiator's tile and core
taken from the receive request (or the local core of a dequeue expectation), and whether it is an
ENQ, DEQ or GRAPH_RECV. The memory port holds at most ``WriteMax + 7`` writes of the sink (its
request register, three slots, the outstanding table, the response stage and the two-entry
response buffer), so the pool never runs dry and a write never waits for an ID. The next free ID
is found a cycle ahead.

A write response frees its ID and reads the ID's transfer in the same cycle, so the accounting
sees the response as early as it would with a tag that named the transfer. The payload rate
depends on it: ``make test TESTS=perf_payload`` measured 89.0% of the link rate with the read in
the response cycle and 86.2% with a registered read. A response that carries an error is
registered first, so the port's response path ends at the ID store. The next stage reads the
transfer's base, core and opcode, and the stage after adds the offset to the base. The record thus names the packet's first byte, as the error log table of the
specification asks. For example, a 2,048-byte ENQ into a buffer at ``0x1000`` whose third packet
(offset 1,024) fails in its second piece is logged with address ``0x1400`` on the home tile and the
initiator's core.

Range drops, write errors and the read errors of the streams go through one four-entry record queue.
A record leaves the queue only while the register block's holding register for the mover is empty,
and the block serves the holding registers of all units in turn, so a record may wait for any number
of cycles. The mover still takes every memory response and every header at once. Records made in
one cycle enter the queue in the order drop, write error, read error, and those that find it full
are counted on a two-bit output that the register block adds to the log's overflow count. An
earlier version budgeted every record and held responses and drops instead, but then the port's
shared response channels stopped for every requester while the log fell behind.

In the error-free case the queue stays empty. A holding register takes a new record in the cycle
after it empties, so the sink passes on at most one record every two cycles, even when no other
unit reports. For example, with a region that answers SLVERR to every write and the log held, the
log keeps the first five records of a burst (the holding register and the queue) and counts the
rest, while the reads and writes of other requesters keep their latency (``mover_sink_port_d3``).

**Graph receives.** A graph copy's output moves under the same shares as any payload, in two
steps. A GRAPH_RECV is listed like an ENQ receive of its command's domain, but its first pick makes
a buffer grant, a GRANT of 0 bytes that names the popped buffer in ``dst_addr`` and its size in
``total``. It goes to the graph unit of the sending tile, which needs the address to rewrite the
pointers, and it counts nothing against the domain. The pick takes the transfer out of the domain's
FIFO, so the domain's later transfers go on while the sending tile lays out and rewrites the copy.

Once the rewritten copy is in its scratch output area, the graph unit answers the buffer grant with
a length notice, a DATA packet of 0 bytes whose ``total`` is the copy's length and whose ``last``
and error flags are clear. The sink checks the notice against its receive, and the
scheduler lists the transfer again, at the tail of its domain's FIFO, with that length. From then
on the transfer is granted like an ENQ, in chunks of at most 512 bytes that are each fitted into
the domain's share and picked by the deficit round-robin, with ``src_addr`` the scratch output
area plus the chunk's offset. A copy of 150,272 bytes thus becomes 294 grants, and with a budget of
4,096 bytes and one other active domain at equal weight, at most four of its chunks are out at
once. A receive that is listed again takes the place of the queue manager's next receive for one
cycle, so the FIFOs need only one append port.

The sending tile's graph unit passes each chunk grant to its mover as a stream job of the copy's
domain, so the output streams chunk by chunk as grants arrive, and no context is taken before its
grant. The packets of one copy can arrive out of order, because each takes its own context. The
sink therefore ends a graph receive once its last packet has come and the bytes that arrived or
were dropped add up to the ``total`` of that packet, in the way an ENQ receive ends. A copy that
fails answers the buffer grant with the empty last packet with the error flag instead of the
notice, and is never listed again. A write error in the destination buffer marks the receive, which
still ends only when every byte is accounted for, so the queue manager returns the buffer and the
copy completes MEM_ERROR with nothing published.

Within a domain, receives are still granted in the order of its FIFO. A large copy therefore holds
back the later transfers of its own domain at that home until its last chunk is granted, while
other domains keep their shares. In ``make test TESTS=top_graph_large`` the copy of 150,272 bytes
is made while four cores of the same domain run synchronous 2,048-byte ENQs to the same home. The
copy took 471,369 cycles, and the slowest of those ENQs 6,000 cycles.

**Checks on every packet.** The header stage checks each packet against the transfer it names. It
must come from the transfer's other end (the initiator's tile for a receive, the handle's home for
a DEQ, which the front end records with the expectation), and carry the transfer's total (the
ENQ's length, the notice's total, or for a DEQ the total of the first packet it took). A packet
inside the buffer must also end within its total, and exactly at it when it is the last. A packet
that fails one of these is a stray, which is dropped and logged but counts for nothing. A packet
that passes them but lies outside the buffer fails its transfer, as before. The record of a drop
names the last receive of the packet's kind on its entry, which the sink keeps after the receive
ends, so the name does not depend on whether the drop came just before or just after the end.
A DEQ now ends once its bytes make up its total, not on its last packet alone.

A notice names its transfer by number, like every DATA packet, so the sink keeps two phase bits
for each graph receive. The first is set when the buffer grant leaves the home's output FIFO and
the second when the sink takes the notice, which also stores the notice's ``total`` in the
receive. The header stage compares each packet with these, and a packet that does not fit the phase
(a notice before the grant or after the first one, a chunk whose ``total`` differs, an empty last
packet after the notice) is dropped and logged but counts neither as seen nor as last. A stray last
packet with a small ``total`` thus cannot end a live copy early. Only notices that the sink has
taken reach the scheduler, which still lists a receive again only while it is parked, so a
repeated notice cannot link an entry into a FIFO twice.

**Streams at the initiator.** A GRANT becomes a job on a free stream context, as do the pushes of a
dequeue's payload and of a graph copy. A context reads its packet's source bytes into its region of
a shared beat buffer and then waits for the emitter. No context is taken before its data may be
sent, so no context is held while a home is being waited on (the deadlock rule below). Two pickers
serve the contexts, one for source reads and one for the emitter that sends DATA. Each first picks a
domain by round-robin among the domains with a ready context, and then a context of that domain. A
victim's packet therefore waits at the emitter for at most one packet of each other domain, and its
reads wait for at most one read of each other domain. A domain alone may fill all 16 contexts, but
while another domain waits for a context it can take no more than half. A context holds one chunk of
a grant, so one of them frees within one packet time and the waiting domain gets it.

A GRANT that finds no free context waits in the response class at the initiator. This wait is
bounded and cannot deadlock, because a busy context needs nothing from the response class: it reads
local memory and sends DATA on the bulk class, which always sinks at the home. The grant therefore
waits for at most one context to finish its packet.

For example, take one tile whose core 0 (domain 1) sends a 128-byte ENQ to a home where cores 1 to 3
(domain 2) flood 2,048-byte ENQs, both at weight 1 with a budget of 5,120. While domain 1 has sent a
transfer within the last 2,048 cycles, domain 2 is limited to 2,560 bytes out, and domain 1's single
chunk fits at once because domain 1 has nothing out. The grant leaves in the next free cycle of the
scheduler. At the initiator the chunk waits for at most one 512-byte packet of domain 2 before its
header leaves, and at the home it queues behind at most the 2,560 bytes of domain 2 that are in
flight.

Memory port
~~~~~~~~~~~

The memory port arbitrates the six requesters by their shares (MEM_SHARE) one burst at a time, so
a long transfer of one requester is interleaved with the others burst by burst. A granted access
is compared in the next cycle with every outstanding read and write (by page and 8-byte word span)
and with every access that still waits, and then takes one of the slots of its requester: eight
for reads and four for writes. A slot issues when the accesses it overlaps have finished (a read
after a write, a write after a read) or, for a write over older writes of one AWID, at once on that
AWID. Writes of one requester also issue in their order, because their data follows in that order.
A read is taken only while fewer than four of its requester's reads in slots can issue, so reads
that wait for overlapping writes use the four extra slots and leave four for independent reads.
Without them, a queue manager whose DEQ_PTRs closely follow the ENQ_PTRs of their elements held
its read slots with reads waiting a whole memory latency, and its other reads issued one every
four cycles. A waiting access thus holds up only the accesses that overlap it and the later
writes of its requester, until eight reads of a requester wait. A read never waits for an
unrelated write, even one that waits for a free write ID, and no number of waiting accesses stalls
the other requesters.

The issue stage (``aln_mem_issue``) picks one ready slot per cycle, its requester chosen by the
shares again so that the shares hold also when every slot is full, and the picked access issues in
the following cycle. We split pick and issue because the pick, the slot read and the table update
did not fit one cycle at 575 MHz together. The pick counts the access that issues in the same
cycle, so it only picks when a second ARID or write entry and a second FIFO place are free, and it
may pick a write while the older write of its requester that it follows is issuing. An access
therefore issues three cycles after its grant when nothing holds it (compare, pick and issue
cycles), and a requester still streams one access per cycle. Four slots of a kind are what this
takes, because a slot is counted busy from the grant until the cycle after its access issues.
A picked write joins the write data order at once, so its data can be taken from the requester in
the cycle its address issues. This matters to the bulk sink, which requests a piece's write only
once all its beats are buffered and frees them only as the port takes the data. With the data
starting a cycle later, its beat queue backed up into the link and ``perf_payload`` fell from 0.89
to 0.82 of the link rate. An access that overlaps an access issuing in the same cycle is evaluated
again in the next cycle, which costs it one cycle. A slot records the accesses it waits for as
bits by ARID and write entry, and a bit is dropped as soon as its ARID or entry is free, so an
access does not wait for an unrelated one that takes the same ARID or entry later. The tables of outstanding accesses
(``aln_mem_tables``) keep the reads by ARID and the writes in one list per AWID.

Notification and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The notification unit writes async completions and watermark events into per-core completion
queues and drives the interrupt levels with count and timeout coalescing. It is built so that one
core's queue never holds up another's.

* Completions wait per core. The core front end hands a completion over as soon as its result is
  in, and keeps the tag busy until the notification unit reports the entry written or dropped. A
  core therefore has at most eight completions in the unit, and the unit keeps them in a 64-entry
  store, one FIFO of eight per core, so the handover never stalls. Watermark events wait in a
  two-entry queue per core.
* A three-stage pipeline writes the entries. The first stage picks, by round-robin, a core that
  has something waiting and room in its queue, reserves the slot and reads the store. The second
  forms the entry and adds the slot offset to the queue base. The third hands request and data beat
  to the memory port. A core's room is computed from registered pointers, so a core picked in one
  cycle sits out the next, while other cores fill the cycle.
* Up to eight writes are in flight, tagged by the index of a small table that keeps each entry for
  its retries. A failed write goes back to the third stage ahead of new entries, at most three
  times. Each core keeps a done bit for each of its eight slots in flight, and its tail moves in
  slot order past written and given-up entries. A core may not have more than eight slots between
  its tail and its next slot, so these done bits never alias.
* A core whose queue is disabled has its waiting completions read out and dropped, one a cycle, with
  a log record and a tag release each. Given-up writes and these drops share one error port, with
  the given-up write first. Dropped events have a second port and a pulse for EVENT_DROPS.
* The coalescing timeout ages the entry at CQ_HEAD. When a core's tail passes an entry, we write
  a 17-bit cycle stamp for it into that core's stamp RAM, a ring of its newest 256 entries. Every
  cycle the RAM is read at the head slot, and the head entry's age (the cycle count less its stamp)
  is compared with the timeout. The timeout only matters while ``tail - head`` is below the count,
  which is at most 255, so the head entry's stamp is still in the ring whenever it is needed. Each
  core has its own RAM, because all eight tails and heads can move in the same cycle and a macro
  takes one write and one read a cycle. A word holds the stamps of an even entry and the odd entry
  after it, so the RAM is 128 words of 34 bits and fits one register-file macro. The even stamp
  waits in a register until the odd entry passes, and a head entry whose odd neighbour has not
  passed yet takes its stamp from that register.
* A 17-bit age is exact up to 2^17 - 1 cycles. Each core also counts the entries its tail passed
  since each of the last two epoch starts, one every 2^16 cycles. A head entry passed before the
  previous epoch began has waited over 2^16 cycles, more than any timeout, and every other head
  entry has waited less than 2^17 cycles, so its age is exact. For example, an entry passed at
  cycle 10,000 that becomes the head at cycle 141,082 (two epochs later) reads an age of 10, but it
  lies before the start of the previous epoch (cycle 65,536) and counts as timed out.
* CQ_HEAD comes straight from a register of the registers unit, so in the cycle in which it
  arrives we use it only for equality tests, the stamp RAM address and the subtract from the tail.
  The difference is registered, and whether the head lies in the ring and whether it was passed
  before the previous epoch began are decided from that register in the next cycle, beside the
  stamp read back. The epoch count for that test is registered in the same cycle as the
  difference. An even head whose pair is still open has the tail's upper 31 bits and an odd tail,
  so that case is found by equality in the first cycle, in time to pick the stamp register.
* The stamp is read in one cycle and compared in the next, and the level follows a cycle later, so
  a lone entry raises the level the timeout plus one cycle after CQ_TAIL passes it. With a timeout
  of 1, any entry below the tail counts as timed out, because its stamp cannot be back in time. A
  head move clears the level, and two cycles later the count and the new head entry's age decide
  again. A move that leaves entries which already meet the count or the timeout therefore brings
  the level back three cycles after the new head reaches the unit.

The register block holds the configuration, the error log and the per-domain counters. Error
reports from each unit wait in a holding register per source and enter the log one a cycle. The
payload mover sees whether its holding register is empty and sends a record only then. The log
keeps the oldest 16 records and counts the rest. The counters add the admission and ordering table
events of the previous cycle, so their adders are not on the admission path.

Deadlock freedom
----------------

The engine never holds a resource on the initiating tile while it waits for a home. A CMD is only
sent with its core's request credit, so requests never wait for admission space. A RESULT goes only
to a slot that reserved room for it at launch, and DATA goes only where the receiver asked for it,
into a buffer reserved first, so responses and bulk data always sink. One ordering table entry per
home is kept for engine commands outside every quota, so a graph copy's receive at the destination
always finds an entry.

Area
----

The table gives the Large build by unit, as ``make area`` counts it on ASAP7 at the slow corner.
That run synthesizes the engine as ``make synth`` does, but keeps each unit's border so that every
cell can be counted to its unit. Areas include the RAM macros. The run was made on this tree. The
kept borders cost 5.3% more cells and 2.3% more area than the flat netlist of the ``make synth``
run on the same tree (1,189,309 cells, 225,169 flip-flops, 244,931 um2).

========================================  =========  ===========  =======  =========  =======
Unit                                      Cells      Flip-flops   Macros   Area       Share
                                                                           (um2)
========================================  =========  ===========  =======  =========  =======
Ordering table (``aln_order_table``)      259,028    28,066       14       38,297     15.3%
Descriptor cache (``aln_desc_cache``)     137,007    24,814       14       34,565     13.8%
Payload mover (``aln_payload_mover``)     176,745    34,240       23       33,215     13.3%
Graph copy (``aln_graph_copy``)           75,653     17,059       77       32,882     13.1%
Admission (``aln_admission``)             142,042    25,468       45       32,257     12.9%
Memory port (``aln_mem_port``)            103,997    22,506       0        16,191     6.5%
Core front end (``aln_core_fe``)          98,268     26,397       3        16,018     6.4%
Registers (``aln_regs``)                  106,765    20,018       0        15,687     6.3%
Queue manager (``aln_queue_mgr``)         66,775     11,412       12       12,697     5.1%
Mesh adapter (``aln_mesh_adapter``)       34,936     8,175        14       8,375      3.3%
Atomic sequencer (``aln_atomic_seq``)     30,533     4,390        10       6,690      2.7%
Notification (``aln_notify``)             16,919     4,405        2        3,246      1.3%
Cache maintenance (``aln_cache_maint``)   2,998      456          0        408        0.2%
Top level and reset synchronizer          67         9            0        8          0.0%
Engine (``aln_nma``)                      1,251,733  227,415      214      250,536    100.0%
========================================  =========  ===========  =======  =========  =======

The notification unit's row does not include its eight stamp RAMs. Laid out alone by ``make pnr``,
the unit has 19,220 cells, ten macros and an area of 6,502 um2.

With its borders kept, the engine misses the clock by 250 ps in that run, and synthesis does not
find it out of reach. Its latest paths end in the queue manager's ring slot address (stage A to
stage B, 250 ps), the registers unit's window register (216 ps) and the wait engine's first-place
test of the park match (213 ps).

Large register arrays
---------------------

Arrays over 4,096 bits belong in RAM macros, behind ``aln_ram_1p`` or ``aln_ram_1r1w``. The
register-file macro that ``aln_ram_1r1w`` uses has one read port and one write port, so an array
can move into it only if it is read at most once and written at most once in a cycle, and its
reader can take the data one cycle after the address. It also cannot be reset as a whole.

The Large build has six register arrays over 4,096 bits, listed by ``syn/unit_area.py --registers
4096`` from the netlist of the last ``make synth``. None of them is read only once a cycle, so none
can move into a macro as the RTL stands, and none was moved.

=======================================  ======  ========================================================
Array                                    Bits    Accesses in one cycle
=======================================  ======  ========================================================
``aln_regs.window_q``                    13,184  Every window goes out to admission, which checks a
                                                 handle against all windows of its domain at once. A
                                                 write changes one field (base, limit or rights) of
                                                 one window.
``aln_desc_tags.tag_handle_q``           10,752  One write (the fill). The lookup reads one set, and
                                                 the forwarding buffer, the writeback job, the unpin
                                                 of an idle handle and the fault of a tracked write
                                                 each read a way or a set in the same cycle.
``aln_admission_arb.group_cnt_q``        7,344   Every counter is read each cycle by the pick, and
                                                 several can change at once.
``aln_admission_arb.class_q``            5,760   One write, but the class of every source is read
                                                 each cycle to form the stage 1 match.
``aln_mem_issue.slot_after_q``           5,184   Every row drops the bits of the slots that issue in
                                                 the cycle, and every row is read to find the slots
                                                 that may issue.
``aln_mem_issue.slot_q``                 4,248   One write (the slot that takes the compared access),
                                                 but every slot's byte span is compared with the new
                                                 access each cycle, beside the read of the issuing
                                                 slot.
=======================================  ======  ========================================================

In the tag array the flip-flops alone take about 3,100 um2, 9% of the descriptor cache, against
550 um2 for the two 128-word register-file macros that would hold it. With its read multiplexers
the move could save a tenth of the unit, but this count does not separate them. It would first
need its readers brought down to one, for example by keeping a copy of the handle with each
forwarding entry and each writeback job, and by making the unpin and fault matches wait for the
lookup's read. Admission's arrays and the windows are read whole every cycle, so they stay in
flip-flops.
