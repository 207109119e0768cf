Alnilam-NMA interface specification
===================================

Alnilam-NMA is the near-memory messaging and synchronization engine of one tile. It executes
operations on structures that software keeps in the tile's memory slice (counters, semaphores,
stacks, queues, buffer pools and object graphs) for the eight local cores and for cores on other
tiles. Atomicity comes from serializing the operations on each handle inside the engine, while
operations on distinct handles overlap. Every tile has one instance, and instances talk to each
other only through the mesh.

This document states what is seen at the ports and in the registers. It is the authority for the
RTL, the reference model and the tests. The microarchitecture is described in
``doc/architecture.rst``.

Builds
------

Both builds have every feature. The build is chosen at compile time (``rtl/aln_large.f`` or
``rtl/aln_small.f``).

=======================================  ==========  ==========
Parameter                                Large       Small
=======================================  ==========  ==========
Memory port and flit data width          256 bits    128 bits
Operations in flight (ordering table)    64          16
Outstanding memory reads (read IDs)      32          8
Outstanding memory writes                32          16
Descriptor cache, 4-way, 64-byte lines   256 lines   64 lines
Protection domains                       16          4
Windows per domain                       8           4
Visited table entries                    4,096       1,024
Parked-handle wait table                 16 handles  4 handles
Tiles addressed, local cores per tile    128, 8      128, 8
Payload mover contexts                   16          16
Async tags per local core                8           8
=======================================  ==========  ==========

The engine runs on one clock (575 MHz target, 1.739 ns) with one active-low asynchronous reset.

Addresses and handles
---------------------

A global address has 48 bits. Bits [42:36] name the home tile and bits [35:0] are the byte offset
in that tile's memory, which the memory port puts on AXI. Bits [47:43] must be zero.

A *handle* is the global address of a 64-byte-aligned line in the home tile's memory. For a queue
or pool the line is its descriptor. For a counter, semaphore, stack or atomic list the line holds the
structure's words. The engine caches the line write-back, so software reads or changes it only
through an engine operation, after ``DESC_FLUSH`` (read), or after ``DESC_INVALIDATE`` (write).

A core is named by its tile and a 4-bit local index. Indices 0 to 7 are the local cores and index 8
is the tile's engine slot, which only the engine itself uses.

Ports
-----

================================  =====  ==================================================
Port                              Dir    Description
================================  =====  ==================================================
``clk_i``                         in     Clock
``rst_ni``                        in     Asynchronous reset, active low
``tile_id_i[6:0]``                in     This tile's number, stable while out of reset
``s_axi_*``                       both   AXI4 subordinate, 64-bit data, 16-bit address,
                                         8-bit ID, INCR bursts, AxPROT used
``m_axi_*``                       both   AXI4 manager to the memory controller, 256 or
                                         128-bit data, 36-bit address, 6-bit ID
``mesh_tx_valid_o``               out    A flit is on ``mesh_tx_flit_o``
``mesh_tx_flit_o``                out    ``{data, last, vc}`` (``aln_flit_t``)
``mesh_tx_credit_i[2:0]``         in     One pulse returns one flit buffer of that class
``mesh_rx_valid_i``               in     A flit is on ``mesh_rx_flit_i``
``mesh_rx_flit_i``                in     ``aln_flit_t``
``mesh_rx_credit_o[2:0]``         out    One pulse per freed receive buffer of that class
``mesh_link_up_o``                out    High when this side can receive
``mesh_link_up_i``                in     The link partner's ``link_up``
``l2_req_valid_o``                out    Line command valid
``l2_req_o``                      out    ``{op, line}`` (``aln_l2_req_t``)
``l2_req_ready_i``                in     L2 accepts the command
``l2_ack_valid_i``                in     One acknowledgement per accepted command, in order
``irq_o[7:0]``                    out    Interrupt level per local core
================================  =====  ==================================================

Software interface
------------------

The AXI subordinate decodes 16 pages of 4 KB. Page *c* (0 to 7) is the command page of local
core *c*. Pages 8 and 9 are privileged and need AxPROT[0] set, otherwise the access gets SLVERR.
Pages 10 to 15 answer DECERR. Every register is 64 bits wide. Reads of an unused offset return zero,
and writes to one are ignored.

Command page
~~~~~~~~~~~~

=============  ======  ====  ==========================================================
Register       Offset  Acc.  Contents
=============  ======  ====  ==========================================================
HANDLE         0x000   RW    Handle of the next command
OPERAND0       0x008   RW    First operand
OPERAND1       0x010   RW    Second operand
OPERAND2       0x018   RW    Third operand
LAUNCH         0x020   WO    Launch word (below). The write launches the command
SYNC_STATUS    0x040   RO    ``{valid[63], opcode[13:8], status[3:0]}``, held (below)
SYNC_RESULT0   0x048   RO    Result word 0 of the last synchronous command, 0 after
                             reset until a sync result is written
SYNC_RESULT1   0x050   RO    Result word 1 of the last synchronous command, 0 after
                             reset until a sync result is written
SLOT_BUSY      0x058   RO    ``[7:0]`` async tags in use, ``[8]`` sync slot in use
CQ_HEAD        0x060   RW    Completion queue head ``[31:0]``, a free-running count
                             written by the core
CQ_TAIL        0x068   RO    Completion queue tail ``[31:0]``, a free-running count
                             kept by the engine
=============  ======  ====  ==========================================================

Launch word (``aln_launch_t``):

========  ========================================================
Bits      Field
========  ========================================================
[5:0]     opcode
[15]      async (1) or sync (0)
[18:16]   async tag
[44:32]   length in bytes
[63:48]   wait budget in units of 16 cycles (0 means never wait)
========  ========================================================

A launch is refused with SLVERR, and an error is logged, when the sync slot (for a sync command) or
the named tag (for an async one) is in use (``ERR_LAUNCH_BUSY``), when an async command is launched
while the core's completion queue is disabled (``ERR_CQ_OFF``, code 11), or when a buffer named by
the command fails the core's windows (``ERR_LAUNCH_RIGHTS``). The checks are made in that order,
and the record names the first that fails. ENQ's source buffer (OPERAND0, length
bytes) needs a window of the core's domain with the read right, and DEQ's destination buffer needs
the write right. A refused launch changes nothing else.

A synchronous command completes when the core reads SYNC_STATUS. While the command is in flight,
that read is held (the read data does not return) until the command's result arrives. Other AXI IDs,
including other cores' accesses, keep flowing in the meantime. The read that returns ``valid=1``
completes the command and frees the slot. With no synchronous command in flight, the read returns
at once with ``valid=0``. A 3-beat INCR read starting at SYNC_STATUS returns status, result 0 and
result 1 together.

Writes and reads of a command page may be INCR bursts, and each beat acts as a single access to its
own register. A read burst any beat of which falls on SYNC_STATUS, including one that starts below
it, is held as a whole before its first beat until the synchronous command completes. That beat
then returns ``valid=1`` and completes the command.

An asynchronous launch completes its AXI write at once. Its completion is later written to the
core's completion queue, and the tag stays in use until that entry is written or the completion is
dropped (below). Once CQ_TAIL has passed the entry, the tag is free. An entry can reach memory a
few tens of cycles before that, so software that reuses a tag as soon as it sees the entry's phase
bit can get ERR_LAUNCH_BUSY.

Commands of one core leave in launch order. A core's commands to one home are admitted there one at
a time in launch order.

Completion queue
~~~~~~~~~~~~~~~~

Each local core has a completion queue in memory with 2^size_log2 entries of 16 bytes, at CQ_BASE.
The engine writes entry ``tail mod size`` and then advances CQ_TAIL. The core consumes entries and
moves CQ_HEAD, which must never pass CQ_TAIL. A core's entries are written in the order its
completions arrive, and CQ_TAIL advances in slot order, so the core sees every entry below CQ_TAIL
in place.

A completion that finds its queue full (``tail - head == size``) waits in its tag and is never
dropped for that reason. The cores' queues are independent: a completion waits only for room in its
own core's queue, and the completions and events of the other cores keep being written meanwhile.
At most eight entry writes are in flight at a time.

Two cases drop a completion instead of writing it. Each frees the tag and logs one record with the
core and the command's opcode, which raises the error interrupt (below).

==========================================  =====  ============================================
Case                                        Code   Record address and slot
==========================================  =====  ============================================
The queue is disabled when the completion   12     0, and no slot is used
arrives or while it waits for room
The entry write gets SLVERR or DECERR on    6      The entry's global address, and the slot
its first attempt and on all three retries         is skipped (below)
==========================================  =====  ============================================

A failed entry write is retried three times, so it is attempted at most four times, and entries of
the same core behind it are written meanwhile. When the last attempt fails, CQ_TAIL still advances
past the slot, which keeps the contents and phase bit of its previous pass. Software that finds an
entry below CQ_TAIL whose phase bit is not the one it expects skips it as lost. Such a slot never
shows the current phase, so a core that polls phase bits reads CQ_TAIL whenever the next slot
shows an old phase. An async launch
while the queue is disabled is refused at launch (``ERR_CQ_OFF`` above), and disabling a queue
while commands are in flight is allowed.

==========  ==========================================================
Bits        Field of ``aln_cq_entry_t``
==========  ==========================================================
[63:0]      result 0
[103:64]    result 1 (low 40 bits)
[107:104]   status
[117:112]   opcode
[122:120]   async tag
[127]       phase, 1 on the first pass through the queue, inverted on
            every wrap, so software can tell a new entry from an old one
==========  ==========================================================

A watermark event is posted as an entry with opcode 0x3f, tag 0, status OK, result 0 set to the
handle and result 1 zero. Software reads the descriptor (after DESC_FLUSH) to see which level moved.
No command uses opcode 0x3f, so software tells events from completions by it.

Events are not coalesced. Up to two events wait per core for room in its queue, and a waiting event
and a waiting completion of one core take turns. An event is dropped when its core already has two
waiting, when the core's queue is disabled, or when the event core of the descriptor is above 7.
Every dropped event increments EVENT_DROPS and logs one record (code 13) with the handle as the
address and the event core, so no crossing is lost without trace. Software that sees a drop reads
the descriptors it watches.

The interrupt of core *c* is a level. It is high while the queue is not empty (``tail != head``) and
either ``tail - head`` has reached the coalescing count or the oldest unacknowledged entry has
waited the coalescing timeout in cycles. An entry's wait starts when CQ_TAIL passes it. A count of
0 or 1 interrupts on every completion, and a timeout of 0 turns the timeout off. The level falls
when the core moves CQ_HEAD so that the condition no longer holds. The error interrupt (below) is
ORed into the levels of the cores selected in CTRL.

Privileged page (page 8)
~~~~~~~~~~~~~~~~~~~~~~~~

=============  =========  ====  =====================================================
Register       Offset     Acc.  Contents
=============  =========  ====  =====================================================
CORE_DOMAIN    0x000      RW    Domain of local core *c* in bits [4c+3:4c]
DOM_WEIGHT     0x008      RW    Weight of domain *d* in bits [4d+3:4d] (0 acts as 1)
DOM_QUOTA      0x010      RW    Quota of domains 0 to 7, 8 bits each
DOM_QUOTA_HI   0x018      RW    Quota of domains 8 to 15
MEM_SHARE      0x020      RW    Memory port share of requester *r* in [4r+3:4r]
GRANT_BUDGET   0x028      RW    Bytes granted but not arrived, [15:0] (0 means 4,096),
                                split among the active domains by weight
SCRATCH_BASE   0x030      RW    Global address of the graph scratch region
SCRATCH_SIZE   0x038      RW    Bytes in the scratch region, [31:0]
ERR_STATUS     0x040      RO    ``{overflow[47:16], count[4:0]}``
ERR_CLEAR      0x048      WO    Any write empties the log and clears the overflow count
CTRL           0x050      RW    ``[7:0]`` cores that receive the error interrupt,
                                ``[8]`` write 1 to clear the counters
EVENT_DROPS    0x058      RO    Watermark events dropped, ``[31:0]``, saturating,
                                cleared by ERR_CLEAR
CQ_BASE        0x100+8c   RW    Completion queue base of core *c* (local byte address)
CQ_CFG         0x140+8c   RW    ``{enable[32], timeout[31:16], count[15:8],
                                size_log2[4:0]}``
ERR_LOG        0x200+16i  RO    Record *i*, 0 the oldest: word 0 the address,
                                word 1 ``{code[63:60], core[58:48], opcode[45:40]}``
COUNTERS       0x400+64d  RO    Domain *d*: +0 grants, +8 parked waits, +16 admission
                                wait cycles, +24 occupancy sum, +32
                                ``{peak[15:8], current[7:0]}``
=============  =========  ====  =====================================================

A quota of 0 lets the domain use the whole table. Memory port requesters are numbered 0 descriptor
cache, 1 queue manager, 2 atomic sequencer, 3 payload mover, 4 graph copy, 5 notification.
Every register resets to zero.

Each record carries one of these codes.

====  ===============================================================
Code  Error
====  ===============================================================
1     Launch refused, slot or tag busy
2     Launch refused, buffer outside the core's windows
3     Denied
4     Bad packet
5     Memory read error
6     Memory write error, a completion entry write given up included
7     Bad descriptor
8     Bad opcode
9     Graph error
10    Data out of range
11    Async launch refused, the core's completion queue disabled
12    Completion dropped, its queue disabled
13    Watermark event dropped
====  ===============================================================

Word 1 of a record names the core that launched the failing command (index 8 for the engine's own
commands) and the command's opcode. A descriptor writeback names the command that caused it (the
flush or invalidate, or the command whose miss evicted the line). A bad packet names the tile it
came from and, for a CMD, the core and opcode it carries. A field of a CMD whose flit never arrived
(a packet cut short) is logged as 0. A RESULT or payload completion that finds its slot idle names
this tile, the local core and the opcode it was for (DEQ for a payload completion). A GRANT for a
slot that has no command out on the link names this tile, the core slot it was sent to and ENQ
(GRAPH_RECV for the engine slot). A DATA packet dropped with code 10 is named from the transfer
number it carries, never from the state of the transfer when it arrives. A DEQ packet names this
tile, the core of its transfer number and DEQ. An ENQ or GRAPH_RECV packet names the initiator's
tile and core of the last receive of the same kind that held its ordering table entry, live or
ended, with that kind's opcode. A packet whose entry has held no receive of its kind since reset, or
whose number names no entry or dequeue slot, names tile 0 core 0 and the opcode of its kind. For
example, a stray packet that names entry 5 in the cycle in which the ENQ of core 3 of tile 2 on
entry 5 ends names tile 2 core 3 and ENQ, and so does one that arrives a thousand cycles later, as
long as no new receive has taken entry 5. Word 0 is a global address, which depends on the code.

===========  ================================================================================
Code         Address in word 0
===========  ================================================================================
1, 11        HANDLE of the refused launch
2            OPERAND0, the buffer that failed the windows
3, 7, 8      The command's handle
4            The handle of a bad CMD (0 if the flit that carries it never arrived),
             otherwise 0
5, 6         The command's handle for a descriptor or structure access. The address of the
             packet's first byte for payload data, read at the source or written at the
             destination. The entry's address for a completion queue write. For a graph
             operation, the address given in Graph scratch region
9            The address given in Graph scratch region
10           The destination address of the dropped DATA packet
12           0
13           The handle whose watermark event was dropped
===========  ================================================================================

The log keeps the 16 oldest records not yet cleared, and counts the ones it could not keep in the
overflow count, which saturates at 2^32 - 1. A record that is lost reaches the overflow count two
cycles after it was made, so a read of ERR_STATUS accepted in the cycle of the loss does not count it
yet, and ERR_CLEAR discards the records lost up to and including the cycle in which it takes
effect. The payload mover's records (data out of range, memory
read and write errors of payload data) reach the log through a queue of four records. A record that
finds this queue full is not kept and is counted in the overflow count, so memory responses and DATA
packets never wait for the log. Every record is therefore either kept or counted, and the records
kept from the mover are in the order they were made. A storm of errors from one requester thus costs
other requesters no memory latency. The error interrupt is high while the log holds at least one
record, and goes to the cores selected in CTRL. ERR_CLEAR lowers it.

The per-domain counters are cleared together by a write of CTRL with bit 8 set, and count from the
next cycle. A clear starts peak at the current value of that cycle.

==========================  ===============================================================
Counter                     Counts
==========================  ===============================================================
grants                      Commands of the domain granted by the admission arbiter
parked waits                Operations of the domain that parked on a wait list, each
                            counted once at its first park (a park after a wake is not
                            counted again)
admission wait cycles       Cycles in which the domain had a checked command waiting for
                            its grant
occupancy sum               ``current``, added once a cycle
current                     Operations of the domain that count against its quota now
                            (its ordering table entries, parked ones included, and
                            operations that wait only for write responses)
peak                        The largest ``current`` since the last clear or reset, never
                            below ``current`` in a read of the counters word
==========================  ===============================================================

Grants, parked waits, admission wait cycles and the occupancy sum are 48-bit counters that wrap to
zero, so software takes differences modulo 2^48 between two reads. At full occupancy of a Large
table the sum wraps after about two hours (2^42 cycles), and the other counters after more than
five days. Current and peak cannot overflow their 8-bit fields.

Window page (page 9)
~~~~~~~~~~~~~~~~~~~~

Window *w* of domain *d* sits at offset ``(d * windows_per_domain + w) * 32``: +0 base (global),
+8 limit (the last byte, inclusive), +16 rights in bits [6:0]. A window whose limit is below its
base is disabled. An access of *n* bytes at address *a* lies in the window when
``base <= a`` and ``a + n - 1 <= limit``.

======  =========  ==========================================================
Bit     Right      Needed by
======  =========  ==========================================================
0       atomic     FETCH_ADD, CAS, SEM_WAIT, SEM_POST, STACK_*, LIST_*
1       produce    ENQ, ENQ_PTR, POOL_PUSH
2       consume    DEQ, DEQ_PTR, POOL_POP
3       read       ENQ source buffer at launch
4       write      DEQ destination buffer at launch, RANGE_WRITEBACK, RANGE_INVALIDATE
5       admin      DESC_FLUSH, DESC_INVALIDATE, FLUSH_ALL
6       copy       GRAPH_COPY, GRAPH_WRITEBACK, GRAPH_INVALIDATE
======  =========  ==========================================================

The windows are checked at the home against the domain carried by the command, which the initiating
tile takes from CORE_DOMAIN. Every tile must be programmed with the same window table.

Commands
--------

=================== ====  ============================  =====================================
Opcode              Code  Operands                      Result
=================== ====  ============================  =====================================
FETCH_ADD           0x00  op0 addend, op1[2:0] word     r0 old value
CAS                 0x01  op0 expected, op1 new,        r0 old value, CAS_FAIL if not equal
                          op2[2:0] word
SEM_WAIT            0x02  none (w0 count, w1 bound)     r0 new count. Count 0: waits, or EMPTY
SEM_POST            0x03  none                          r0 new count. Count at bound: FULL
STACK_PUSH          0x04  op0 node                      r0 node
STACK_POP           0x05  none                          r0 node, EMPTY if none
LIST_ENQ            0x06  op0 node                      r0 node
LIST_DEQ            0x07  none                          r0 node, EMPTY if none
ENQ                 0x08  op0 source buffer, length     r0 buffer that holds the element
DEQ                 0x09  op0 destination, length       r0 element buffer, r1 bytes
ENQ_PTR             0x0a  op0 slot value                none
DEQ_PTR             0x0b  none                          r0 slot value
POOL_POP            0x0c  none                          r0 buffer
POOL_PUSH           0x0d  op0 buffer                    none
GRAPH_COPY          0x10  op0 destination pool handle,  r0 output buffer, r1 used bytes
                          op1 type table, op2[0] flush
GRAPH_WRITEBACK     0x11  op1 type table                r0 lines issued
GRAPH_INVALIDATE    0x12  op1 type table                r0 lines issued
GRAPH_RECV          0x13  engine only: handle the       r0 buffer, r1 used bytes
                          destination pool, op0 the
                          sending tile's SCRATCH_BASE
RANGE_WRITEBACK     0x18  op0 bytes                     none
RANGE_INVALIDATE    0x19  op0 bytes                     none
DESC_FLUSH          0x1a  none                          none
DESC_INVALIDATE     0x1b  none                          none
FLUSH_ALL           0x1c  none                          none
=================== ====  ============================  =====================================

Every command can be sync or async and local or remote. The difference lives only in the initiating
tile. Result words that the table does not name, and those of a status other than OK and CAS_FAIL,
are undefined, except the zero words that Errors gives.

Status codes
~~~~~~~~~~~~

======  ===========  ========================================================================
Code    Status       Meaning
======  ===========  ========================================================================
0x0     OK           Done
0x1     DENIED       The handle is outside the domain's windows or lacks the right
0x2     BAD_DESC     The descriptor or a structure word is malformed
0x3     BAD_OP       Unknown opcode, or GRAPH_RECV from a core
0x4     EMPTY        Nothing to take, and the command did not wait
0x5     FULL         No room, and the command did not wait
0x6     TIMEOUT      The wait budget ran out
0x7     CANCELLED    The handle was invalidated while the command waited
0x8     MEM_ERROR    A memory access failed (see Errors)
0x9     GRAPH_SIZE   The copy does not fit the destination buffer
0xa     GRAPH_SPACE  The graph scratch region cannot hold the traversal
0xb     GRAPH_TYPE   An object's type index is outside the type table or its size is 0
0xc     GRAPH_ADDR   A pointer leaves the source tile or the domain's windows
0xd     CAS_FAIL     CAS found another value; r0 is that value
======  ===========  ========================================================================

Structures in memory
--------------------

Atomic lines
~~~~~~~~~~~~

FETCH_ADD and CAS act on one 64-bit word of the handle's line, chosen by the word operand. A
semaphore keeps its count in word 0 and its bound in word 1. Software keeps the count at or below
the bound, and an operation on a semaphore whose count is above its bound has a free outcome. A
linked stack keeps its head in word 0. An atomic list keeps its head in word 0 and its tail in
word 1. Nodes are 8-byte-aligned global addresses on the home tile, and a node keeps its next
pointer in its first word (0 ends the list).

STACK_PUSH writes the old head into the node and makes the node the head. STACK_POP reads the head
node's first word and makes it the head. LIST_ENQ writes 0 into the node, links it behind the tail
(or makes it the head of an empty list) and makes it the tail. LIST_DEQ takes the head, and clears
the tail when the list becomes empty.

Ring queue descriptor
~~~~~~~~~~~~~~~~~~~~~

The descriptor is one line of eight 64-bit words (``aln_ring_desc_t``). Software writes the fields
marked S before first use, and the engine keeps the fields marked E.

====  ==========  =======================================================================
Word  Bits        Field
====  ==========  =======================================================================
0     [3:0]       S version (0, not checked by the engine)
0     [7:4]       S kind, 1 for a ring queue
0     [15:8]      S owner (informational)
0     [23:16]     S flags: bit 0 payload queue, bit 1 inline elements
0     [36:24]     S element bytes (the largest element of a payload queue)
0     [41:37]     S log2 of the number of ring slots
1     [47:0]      S ring base (global, 8-byte aligned)
2     [31:0]      E head index
2     [63:32]     E tail index
3     [31:0]      E pending enqueues
4     [47:0]      S pool base (global), array of 8-byte buffer pointers
5     [31:0]      E pool top (entries in use)
5     [63:32]     S pool capacity (entries)
6     [7:0]       S wait bound per list (0 means no waiting)
6     [11:8]      E watermark armed bits
6     [15:12]     S watermark event core
6     [31:16]     S pool low watermark
6     [47:32]     S pool high watermark
6     [63:48]     S queue high watermark
7     [63:0]      E pool top cache: bit 63 valid, [47:0] the buffer at ``pool_base[top - 1]``
====  ==========  =======================================================================

Head and tail are free-running 32-bit indices. Slot *i* lives at ``ring_base + (i mod 2^log2) * 8``.
A slot of a payload queue holds the element's buffer pointer in bits [47:0] and its length in bits
[60:48]. A pointer-only queue stores the whole 8-byte value.

Software writes word 7 as 0 whenever it writes a descriptor. The engine uses the pool top cache
only while it is valid and never needs it, so a flushed descriptor may show it either way.

A standalone pool (``aln_pool_desc_t``, kind 3) is a pool without a queue. Its fields mean the same
as the pool fields of a ring, but they sit at other places, and word 3 packs the wait bound, armed
bits, event core and watermarks in another order than word 6 of a ring:

====  ==========  =======================================================================
Word  Bits        Field
====  ==========  =======================================================================
0     [3:0]       S version (0, not checked by the engine)
0     [7:4]       S kind, 3 for a standalone pool
0     [15:8]      S owner (informational)
0     [23:16]     S flags (not used by the engine)
0     [42:24]     S buffer bytes, up to 262,144
0     [63:43]     reserved
1     [47:0]      S pool base (global), array of 8-byte buffer pointers
1     [63:48]     reserved
2     [31:0]      E pool top (entries in use)
2     [63:32]     S pool capacity (entries)
3     [15:0]      reserved
3     [23:16]     S wait bound per list (0 means no waiting)
3     [27:24]     E watermark armed bits
3     [31:28]     S watermark event core
3     [47:32]     S pool low watermark
3     [63:48]     S pool high watermark
4-7   [63:0]      reserved
====  ==========  =======================================================================

Software writes reserved bits as 0. A standalone pool has no queue high watermark, so the engine
keeps its armed bit 2 as software wrote it. For example, a pool with *L* = 3 that software arms
from the start writes ``0x7`` at word 3 [27:24].

Queue and pool operations
~~~~~~~~~~~~~~~~~~~~~~~~~

The capacity of a ring is 2^log2 slots. Published elements are ``tail - head``. An enqueue counts
against capacity from its first phase, so an enqueue is FULL when
``(tail - head) + pending >= capacity``.

ENQ (payload) runs in two phases. The first checks for room, pops a buffer from the queue's
embedded pool (EMPTY, or wait, when the pool is empty), counts the element as pending and moves the
payload from the initiator's source buffer into the popped buffer. The second phase publishes: it
writes the slot at the tail, advances the tail and completes OK. If the payload could not be read
at the initiator or written at the home, the second phase instead pushes the buffer back to the
pool and completes MEM_ERROR, and nothing is published. The result is sent only after every write
of the payload has been acknowledged OKAY.

DEQ (payload) takes the slot at the head, pushes the element's bytes to the destination buffer named
by the command on the initiator's tile, pushes the element's buffer back to the pool and completes.
The initiator completes the command only after the RESULT has arrived and every byte has been
written at the destination with an OKAY response. An element longer than the destination buffer
(the command's length) is cut to that length, and result 1 gives the bytes delivered. A DEQ of zero
bytes (an element of length 0, such as a node on a payload list, or a command length of 0)
completes OK with result 1 = 0 and pushes the element's buffer or node back to the pool.

ENQ and DEQ need a payload queue (flag bit 0), and an ENQ whose length is below 4 or above the
element bytes completes BAD_DESC without a change. ENQ_PTR and DEQ_PTR work on any ring.

ENQ_PTR writes OPERAND0 to the slot at the tail and advances it. DEQ_PTR takes the slot at the
head. POOL_POP returns ``base[top - 1]`` and decrements top (EMPTY at 0). POOL_PUSH writes
``base[top]`` and increments top (FULL at capacity). Both work on a standalone pool and on a
queue's embedded pool. A buffer that a second phase returns to a pool that is already full is not
written, and the command completes BAD_DESC.

A DEQ that completes BAD_DESC in this way has already pushed its bytes, and its result 1 gives the
bytes delivered. A DEQ that completes BAD_DESC for any other reason has pushed nothing, and its
result 1 is 0. A DEQ whose push fails at the home completes MEM_ERROR with result 1 the bytes
pushed.

Whether bytes follow a DEQ's RESULT is told by its ``pushed`` bit, never by the status or the
result words. The home sets it on the RESULT of every DEQ whose first phase pushed the element,
with its bytes or as the empty packet of a DEQ of zero bytes, whatever the status (a DEQ decided
behind a failing write completes MEM_ERROR with zero result words and ``pushed`` set). The
initiator completes a DEQ whose RESULT has ``pushed`` set only after the last packet of its push
has arrived and every byte has been written at the destination with an OKAY response. A RESULT
with ``pushed`` clear completes the DEQ at once, and ``pushed`` is clear on the RESULT of every
other opcode.

Every address that the engine takes from a descriptor, an operand or a node (ring base, pool base,
buffers, list and stack nodes, graph objects) must lie on the home tile, otherwise the command
completes BAD_DESC (GRAPH_ADDR for a graph). It must also lie inside a window of the command's
domain with the right that the opcode needs, so that a domain cannot reach another domain's memory
through a descriptor it wrote. A ring or pool array, or an operand node, that fails this check
completes DENIED with the structure unchanged. A buffer or node pointer read from memory that fails
it completes MEM_ERROR and is logged as denied (code 3) with the handle. The structure is then
unchanged if the handle was still held (STACK_POP, LIST_DEQ), and otherwise the slot is consumed and
the handle is faulted.

List queues
~~~~~~~~~~~

A list queue keeps its elements in a chain instead of a ring, so its length is not fixed by an
array. It has a descriptor of its own (``aln_list_desc_t``, kind 2) and takes the queue opcodes
ENQ, DEQ, ENQ_PTR and DEQ_PTR. The atomic list of LIST_ENQ and LIST_DEQ (Atomic lines) is a
different structure without a descriptor.

====  ==========  =======================================================================
Word  Bits        Field
====  ==========  =======================================================================
0     [3:0]       S version (0, not checked by the engine)
0     [7:4]       S kind, 2 for a list queue
0     [15:8]      S owner (informational)
0     [23:16]     S flags: bit 0 payload queue
0     [36:24]     S element bytes (the largest payload of an element)
1     [63:0]      E head link: the first element in the link word format below
2     [47:0]      E tail: address of the last element
3     [31:0]      E pending enqueues
3     [63:32]     E published elements (the count)
4     [47:0]      S pool base (global), array of 8-byte buffer pointers
5     [31:0]      E pool top (entries in use)
5     [63:32]     S pool capacity (entries)
6     [63:0]      as in the ring descriptor: wait bound, armed bits, event core, watermarks
7     [31:0]      S capacity in elements, 0 for no limit
====  ==========  =======================================================================

Software writes head link, tail, pending and count as 0. An element is an 8-byte-aligned address
on the home tile. Its first word is its link word, which the engine writes when it links the next
element behind it:

=========  =============================================================
Bits       Field of a link word
=========  =============================================================
[47:0]     address of the next element
[60:48]    payload length of the next element in bytes (0 for a node)
[63:61]    zero
=========  =============================================================

A link word therefore describes the element that follows, and the head link in word 1 describes
the first element. The link word of the last element is not written when the element is linked
and keeps whatever it held, because the count, not a null pointer, ends the chain. When the last
element leaves, the engine sets the head link and the tail to 0. For example, after a payload ENQ
of 100 bytes into buffer A and an ENQ_PTR of node B, word 1 holds ``{100, A}``, word 2 holds B, the
count is 2 and A's link word holds ``{0, B}``.

A payload element is a buffer of the list's embedded pool. Its link word is the buffer's first word
and the payload starts at byte 8, so the pool's buffers must hold the element bytes plus 8. A
pointer-only element (a *node*) is memory that the enqueuing core owns. Its link word is its first
word and the engine touches nothing else in it.

List queue operations
~~~~~~~~~~~~~~~~~~~~~

Elements leave a list in the order they were published. Published elements are the count. An
enqueue counts against the capacity from its first phase, so a list with a capacity is FULL when
``count + pending >= capacity``. A capacity of 0 never fills.

============  ===============================================================================
Opcode        Effect on a list queue
============  ===============================================================================
ENQ_PTR       OPERAND0 is the node. The engine links it behind the tail: on an empty list the
              head link becomes ``{0, node}``, otherwise ``{0, node}`` is written into the tail's
              link word. The tail becomes the node, the count grows by one, and the command
              completes OK with no result once the link write is acknowledged (at once when
              nothing is written).
DEQ_PTR       EMPTY when the count is 0. Otherwise result 0 is the head element's address (bits
              [47:0] of the head link). With one element the head link and tail become 0. With
              more, the engine reads the head element's link word and makes it the head link.
              The count falls by one.
ENQ           First phase as on a ring: the length check, FULL by the rule above, a buffer
              popped from the embedded pool (EMPTY, or wait, when the pool is empty), the count
              of pending enqueues raised and the payload moved into the buffer from byte 8. The
              second phase links the buffer as ENQ_PTR links a node, with the element's length
              in the link, and completes OK with result 0 the buffer. If the payload failed,
              the buffer goes back to the pool, nothing is linked and the command completes
              MEM_ERROR.
DEQ           Takes the head element as DEQ_PTR does, pushes ``min(length of the element,
              command length)`` bytes from byte 8 of the element to the destination, then pushes
              the element's buffer back to the pool. Result 0 is the element's buffer and
              result 1 the bytes delivered, as on a ring.
============  ===============================================================================

ENQ and DEQ need a payload list (flag bit 0), otherwise they complete BAD_DESC. ENQ_PTR and
DEQ_PTR work on any list. POOL_POP, POOL_PUSH and a graph receive work on a list's embedded pool as
on a ring's. A dequeue that must read a link word keeps the handle until the read returns, so
the next operation on that list waits for it, while operations on other handles go on.

The node of an ENQ_PTR must be 8-byte aligned, on the home tile and have bits [63:48] of OPERAND0
clear, otherwise the command completes BAD_DESC. Its 8 bytes must lie in a window of the command's
domain with the produce right. A dequeue needs the consume right over the head element's link word
and payload (``8 + length`` bytes from its address), and ENQ and DEQ also need the pool array as on
a ring. A failed check completes DENIED with the list unchanged. The buffer that a payload ENQ pops
is checked over ``8 + length`` bytes when its pointer is read, and fails as on a ring (MEM_ERROR,
the handle faulted).

A link word read by a dequeue names the next head, so its element (``8 + length`` bytes) must lie
in a window of the command's domain with the consume right. A read error on the link word, or a
link that fails this check, completes the dequeue MEM_ERROR with the list unchanged, because the
handle was still held. Nothing is moved and the element stays at the head. A write error on a
link word completes the enqueue MEM_ERROR and faults the handle. The element then counts as linked
in the descriptor (tail and count have moved).

The queue high watermark of a list follows the count as a ring's follows ``tail - head``
(Watermarks). Dequeues of an empty list wait for a published element, enqueues of a full list wait
for room, and an ENQ on an empty pool waits for a buffer, on the same lists and by the same rules
as on a ring (Waiting).

Watermarks
~~~~~~~~~~

Rings, list queues and standalone pools watch the level of their pool (the pool top, in buffers)
against a low and a high watermark, and rings and list queues also watch their queue level (``tail
- head`` for a ring, the count for a list) against a queue high watermark. Each watermark has an
armed bit in word 6 [11:8] of a ring or list descriptor, or word 3 [27:24] of a standalone pool:
bit 0 pool low, bit 1 pool high, bit 2 queue high. A watermark posts one event when an operation
takes the level past it while its bit is set, and clears the bit. The bit is set again by an
operation that leaves the level inside the band. The level is compared after the operation.

==============  ======================================  ===================================
Watermark       Posts when (armed, level after)         Re-arms when (level after)
==============  ======================================  ===================================
Pool low *L*    a pop leaves ``top < L``                a pop or push leaves ``top >= L``
Pool high *H*   a push leaves ``top > H``               a pop or push leaves ``top <= H``
Queue high *Q*  a publish leaves ``level > Q``          a publish or take leaves
                                                        ``level <= Q``
==============  ======================================  ===================================

Pops are POOL_POP, the first phase of ENQ and GRAPH_RECV. Pushes are POOL_PUSH, the second phase of
DEQ, and the return of a buffer by a failed ENQ or graph receive. A publish is ENQ_PTR or the second
phase of a successful ENQ, and a take is DEQ_PTR or the first phase of DEQ. Other operations neither
post nor re-arm. A low watermark of 0 never posts. A high watermark of 0 is off and never posts, and
a high watermark of 0xffff posts only above 65,535. The armed bit of a watermark that is off is
free. Software writes the armed bits as ``0b111`` to arm all three from the start, or as 0, and then
each one arms at the first operation that leaves its level inside the band. For example, with
*L* = 2 and four buffers in the pool, the pop that leaves one buffer posts, the next pop (none left)
does not, and the event is posted again only after the pool has held two or more buffers once more.

Graph objects
~~~~~~~~~~~~~

An object starts with a type word whose bits [15:0] index the type table. The type table holds 4,096
entries and must be 128-byte aligned on the home tile. A type table entry is 128 bytes: word 0 bits
[12:0] give the object size in bytes (8 to 4,096, a multiple of 8), and bytes 64 to 127 are a
pointer map with one bit per 8-byte word of the object (bit *k* set means word *k* holds a global
pointer or 0). GRAPH_COPY copies every object reachable from the root into one buffer popped from
the destination pool, packed in the order of a breadth-first walk, and rewrites every pointer to the
address of the copy. The root is placed at offset 0 of the buffer. A shared object is copied once,
and cycles are preserved. Every object, and the type table entry, must lie in a window of the
command's domain with the copy or read right, otherwise the copy ends GRAPH_ADDR. The result names
the buffer and the bytes used. The output of one copy is at most 262,144 bytes, the largest buffer a
pool descriptor can name.

Graph scratch region
~~~~~~~~~~~~~~~~~~~~

Each tile's graph operations work in the region set by SCRATCH_BASE and SCRATCH_SIZE, which
software gives to the engine and leaves alone while a graph operation runs. With Q, a quarter of
SCRATCH_SIZE rounded down to a multiple of 1 KB (``(SCRATCH_SIZE >> 12) * 1024``), the region is
laid out as follows.

========  ======  =====  ====================================================================
Area      Offset  Bytes  Contents
========  ======  =====  ====================================================================
Output    0       2Q     The copy as it is sent to the destination buffer
Worklist  2Q      Q      Object records in discovery order, record *i* at offset 8i
Hash      3Q      8H     Visited keys that did not fit the on-chip table, one 8-byte slot each
========  ======  =====  ====================================================================

H is the number of hash slots, ``2^(7 + floor(log2(SCRATCH_SIZE >> 12)))`` and at most 2^20, which
is the largest power of two that fits Q. For example, 1 MB of scratch gives a 512 KB output area,
32,768 worklist records and 32,768 hash slots. An object that would end past the output area ends
any graph operation with GRAPH_SPACE.

The engine keeps the newest object records and the visited keys on chip (1,024 records and 4,096
keys in the Large build, 256 and 1,024 in the Small build, the keys in sets of four). The worklist
and the hash are used only when a traversal outgrows them: the oldest records are written to the
worklist in 256-byte bursts and read back when the walk reaches them, and a key whose on-chip set
is full is looked up in the hash. Both need SCRATCH_BASE aligned to 256 bytes and SCRATCH_SIZE of
at least 4 KB. Otherwise a traversal that needs them ends GRAPH_SPACE. The records beyond those
kept on chip must also fit the worklist in whole bursts of 32, or the traversal ends GRAPH_SPACE.

=====  ===========  =============================================================================
Bits   Field        Worklist record
=====  ===========  =============================================================================
35:0   address      Local address of the object
36     in_hash      The object's key is in the hash
56:37  location     Hash slot of the key, or its on-chip set and way
=====  ===========  =============================================================================

=====  ===========  =============================================================================
Bits   Field        Hash slot
=====  ===========  =============================================================================
35:0   address      Local address of the object
54:36  offset       Offset of the object's copy in the output, written when the object is placed
63     valid        The slot is taken
=====  ===========  =============================================================================

Other bits are written as 0. The home slot of an object at address A is
``(A[22:3] XOR A[35:23]) mod H``, the low 20 bits of the key folded with its upper 13 bits. A lookup
reads the home slot and the slots above it, wrapping from H - 1 to 0, until it finds the key or an
empty slot, where the discovery pass inserts the key. The first key of a traversal that goes to the
hash clears all H slots before it is looked up. A key that finds every slot taken ends the
operation with GRAPH_SPACE.

A graph operation ends with the first failure it meets, with the status below.

================================================================  ==============
Failure                                                           Status
================================================================  ==============
A pointer leaves the tile or the domain's windows                 GRAPH_ADDR
A type index above 4,095, a type table that is unaligned or       GRAPH_TYPE
on another tile, or an object size of 0, over 4,096 or not a
multiple of 8
The output area, the worklist or the hash is full, or the         GRAPH_SPACE
region is too small or unaligned for a needed spill
The copy is larger than the destination buffer                    GRAPH_SIZE
The destination pool is empty                                     EMPTY
A read error on an object or the type table                       MEM_ERROR
A read or write error in the scratch region (output write,        MEM_ERROR
worklist spill or refill, hash clear, probe, insert or offset)
================================================================  ==============

A GRAPH_COPY that fails publishes nothing: it sends the destination an empty last packet with the
error flag, and the destination returns the buffer to its pool. A read error on the scratch output
area while a chunk is sent, or a write error in the destination buffer, ends the copy MEM_ERROR in
the same way once every granted chunk has arrived.

A graph operation that fails logs one record. GRAPH_SIZE, GRAPH_SPACE, GRAPH_TYPE and GRAPH_ADDR log
code 9, a failed read code 5 and a failed write code 6, and EMPTY logs none. The address is
SCRATCH_BASE for an error in the scratch region and the type entry for a type entry outside the
windows. GRAPH_SIZE, a pointer that fails its check, a full worklist or hash, and a region too small
or unaligned for a spill name the command's handle (the root). Every other failure names the object,
also for a failed read of its type entry and for a full output area. A copy whose GRAPH_RECV
completes with a status other than OK or EMPTY before any grant ends with that status, and logs it
with the root as the address (code 5 for MEM_ERROR, code 9 otherwise). A failure after the chunks
have left is logged once per failed packet where it happens: a chunk read by the sending tile with
SCRATCH_BASE, a write in the destination buffer by the destination with the address of the packet's
first byte. The copy then adds no record of its own.

Ordering and concurrency
------------------------

These rules state the outcome wherever requests can meet on one address or resource.

Same handle
  Operations on one handle take effect in the order they were admitted at the home. Admission
  takes each core's commands to one home in launch order, so one core's operations on a handle take
  effect in launch order. Between cores the order is the admission order, which is free.

Distinct handles
  Operations on distinct handles are not ordered with respect to each other.

Enqueue against a pending publish
  An enqueue counts against capacity from its first phase but cannot be dequeued until it is
  published. Enqueues publish in admission order, so a later ENQ_PTR publishes after an earlier
  payload ENQ whose data is still arriving, and a DEQ in between finds only what is already
  published (EMPTY if nothing is). A DEQ admitted after such an ENQ_PTR waits for both publishes
  and takes the ENQ's element.

Invalidate against a transfer in flight
  DESC_INVALIDATE takes effect after every payload enqueue and dequeue admitted before it on that
  handle has finished its second phase. It then writes the line back, completes every operation
  waiting on the handle with CANCELLED and drops the line.

Invalidate and flush against structure writes
  DESC_INVALIDATE and DESC_FLUSH take effect only after every structure write of the operations
  admitted before them on that handle has been acknowledged. A write error among them faults the
  handle first, so the invalidate or flush completes MEM_ERROR, and no late error or late write
  reaches a line that software has rewritten after the invalidate.

Pool slot reuse
  A POOL_PUSH that follows a POOL_POP of the same slot writes the slot after the pop has read it.
  The engine orders its own memory accesses to one 8-byte word in issue order.

Two accesses to one memory word
  Within the engine, accesses that overlap in an 8-byte word are performed in issue order. Accesses
  from cores through their caches are not ordered against the engine's, so software keeps engine
  structures (descriptors, rings, pool arrays, nodes) out of its own stores while they are in use.

Invalidate then rewrite
  After DESC_INVALIDATE completes, no copy of the line is left in the engine, including its
  forwarding entries. Software may then rewrite the descriptor, and the next operation on the handle
  reads the rewritten line.

Results
  A RESULT is sent only after every memory write of the operation has been acknowledged. An
  operation whose last work is a single write that it leaves to the completion tracker (ENQ_PTR,
  POOL_PUSH, a list link write, the second phase of ENQ and DEQ) also waits for the tracked writes
  of its handle that were still out when it was decided, and so does every other queue, list or
  pool operation (Errors). Results of different operations may
  otherwise leave the home in any order, also on one handle, while the operations still take effect
  in admission order. For example, two ENQ_PTRs of one ring publish in admission order, and the
  second may complete first, but not before the slot write of the first has been acknowledged.

Wakes after a memory access
  An operation whose memory access is answered by the queue manager (a DEQ_PTR or POOL_POP read,
  the buffer or slot read of a payload ENQ or DEQ, a write that found the completion tracker full
  or that belongs to the engine's own operations) retries the waiters that it makes ready only
  once that access has been answered. A waiter woken by a tracked write can run before the write
  is answered.

Graph receive on an empty pool
  GRAPH_RECV on an empty destination pool answers EMPTY and sends no GRANT, so the graph copy ends
  EMPTY and no data moves.

ABA
  A node popped, pushed back and popped again by another core is handled in admission order on the
  stack's handle, so each pop returns the node that is at the head at that point.

Waiting
-------

An operation that finds its queue or pool empty or full, or a semaphore at zero, waits when its wait
budget is not zero, the descriptor's wait bound is not zero and not yet reached on that list, and
the home's wait table has room for the handle, and fewer than ``entries - domains - 1`` operations
are already waiting at the home (11 in Small, 47 in Large), so that the table always keeps one entry
for every domain and one for engine commands. A semaphore has no wait bound of its own, so SEM_WAIT
waits under a bound of 255 and the other rules. A domain with a quota *Q* other than 0 also keeps
room for one running operation: an operation waits only if fewer than ``Q - 1`` operations of its
domain are already waiting, so a domain's own producer can always be admitted to wake its waiters.
Otherwise the operation completes EMPTY or FULL at once. For example, a domain with quota 4 can have
three DEQ_PTRs waiting on an empty ring. Its fourth DEQ_PTR completes EMPTY, and its next ENQ_PTR is
admitted, runs at once and wakes the oldest waiter. A woken operation that must wait again is
counted as a new waiter.

Places are given to refused operations in turn. When an operation is refused a place (by the home's
limit, by its domain's quota or by a hold), the home records its source core in a list of refused
sources, oldest first, unless the source is already in the list or the list is full (64 sources in
Large, 16 in Small). A recorded source holds a place while its hold runs and while its own domain
could let it wait by the quota rule above. The
free places (the limit minus the operations waiting) are held for the sources that hold a place. An
operation that would wait for the first time completes EMPTY or FULL when the free places do not
outnumber those sources and its own source is not the oldest of them. An operation from a recorded
source that is given a place removes its source from the list. A source's hold runs for 2,048
cycles during which a place is free, counted from its refusal, and every recorded source counts at
the same time, so the list holds no place 2,048 such cycles after its last refusal. A source whose
hold has run out is dropped. A woken operation that must wait again is not subject to holds.

For example, in Small with 11 operations waiting, producers A and then B are refused. When a
waiter is woken, the free place is held for A. A first wait from B, or from a new producer C,
completes EMPTY (C is recorded after B), and A's retry waits. The next free place is held for B.
If A is instead in a domain with quota 4 that already has three operations waiting, A holds no
place, and the free place goes to the first operation that asks for it.

Holds decide only which refused operation gets the next place. Software that retries a refused
operation at once is given places in the order of its refusals by the home's limit or by a hold. A
refusal by the domain's own quota gives no such order: a place that frees within the quota goes to
whichever of the domain's sources asks first.

Waiters are kept per handle in separate lists by what they wait for (a ring slot, a published
element, a pool buffer, pool room, a semaphore count), each in admission order. A newcomer joins
the end of a non-empty list instead of overtaking it, and a woken operation that must wait again
keeps its place by admission order in the list it then waits on. After every operation on the
handle, the heads of the lists whose need is now met are retried, oldest first, before new
operations. A DESC_INVALIDATE completes every waiter on the handle with CANCELLED.

A head is retried only when the operation leaves its need met, and a retry counts as a decision
under the rule of Errors. A woken operation that takes one element, buffer, slot or count and
leaves more (a DEQ_PTR that takes one of two elements) retries the next head of its list. One that
ends without taking anything (DENIED, or MEM_ERROR on a faulted handle) retries it when the need
is still met. A waiter behind a head that times out is not retried, unless a wake reached the head
as it left.
For example, two DEQ_PTRs wait on an empty ring, and an ENQ_PTR whose slot write fails retries the
first of them, which takes the element. The first completes MEM_ERROR. The second is not retried,
because the ring is empty again, so it was decided before the failing write and a DESC_INVALIDATE
completes it CANCELLED.

The wait budget *B* is counted in ticks of a free-running 16-cycle time base, from the cycle in
which the operation first parks, and a woken operation that parks again keeps that deadline. A
waiter that is parked when its budget runs out leaves its list with TIMEOUT between 16B - 14 and
16B + N cycles after its first park, with N the ordering table entries (16 or 64). Waiters leave
their lists one per cycle, oldest first, so each older waiter that is woken, cancelled or timed out
in the same cycles adds one cycle. A woken operation that parks again after its deadline leaves
with TIMEOUT within N + 1 cycles of that park. A wake that reaches a waiter before it has left takes
it instead. For example, a waiter in Small with a budget of 2 leaves between 18 and 48 cycles after
its park when no other waiter leaves.

Admission, protection and quotas
--------------------------------

A command is checked at the home against the windows of its domain before it is arbitrated. The
whole 64-byte line of the handle must lie in one window with the needed right, and a range opcode
needs its whole range in one window. A violation completes DENIED and is logged. It is not
arbitrated, counts in no counter, and touches no memory and no cache state, also when the handle's
line is cached for another domain. The home arbitrates by weighted round-robin over domains that
have a checked command waiting and room in their quota, and then picks among that domain's waiting
sources in one round-robin order over all sources. A domain never holds more ordering table entries
than its quota. One entry is kept free for each domain that has no running (unparked) entry, and one
for engine commands. An operation counts against its domain's quota from admission until its RESULT
leaves the home, also after it has left the ordering table to wait only for its write responses.

Each active domain also has a part of the table, ``max(1, floor((entries - 1) * w / W))`` with *w*
its weight and *W* the sum of the weights of the active domains (a weight of 0 counts as 1). A
domain is active while it has a command waiting at admission or an entry in the table, and for
2,048 cycles after. A quota below the part caps it, because the domain could not use the rest.
While a command of a domain waits for room in the table, the entries that its domain lacks to its
part are kept free of the commands of domains that hold their part or more, so a domain whose
entries wait long cannot take another domain's part. A command waits for room from the cycle its
domain finds the table without room for it until its domain has no checked command waiting. An
inactive domain's part is computed as if it were active, with its own weight added to *W*. A domain below its part is not held by the
parts, and neither is a domain without a running entry. A domain whose commands do not wait for
room keeps nothing, so the parts never act while the table has room (for example while the take
limit holds every domain's takes).
The parts follow a change of the active set or of a weight within four cycles, and every part in
use comes from one active set. In those cycles a domain that has just become active keeps the
part it had before, so the parts may add up to more than the table, which only holds back the
domains at their part for those cycles. For example, in Small with equal weights and three active
domains, each part is 5 entries. A domain that holds 9 entries is not admitted another while the
commands of the two others wait for room and they hold 2 entries and none, because the 3 and 5
entries that those two lack are kept for them.

Commands from cores that take a buffer or a ring slot (ENQ, ENQ_PTR and POOL_POP) hold at most
half of the ordering table (8 entries in Small, 32 in Large), from admission until they leave the
table, waiting ones included. A domain is active for these commands while it has one waiting at
admission or in the table, and for 2,048 cycles after. While another active domain has none in
the table, one domain holds at most the limit less one (7 in Small, 31 in Large), so a domain
without a quota cannot hold every one of them. While a domain's limit or the whole limit is reached, these commands wait
at admission and the other commands of their domain are granted past them. The first of these commands granted
after such a wait is the next one in round-robin order after the last of them that was granted,
and the order over all sources goes on from there. Engine commands are outside this limit. For example, in Small with 8 enqueues waiting on an empty pool, a POOL_PUSH from a consumer
core is admitted at once, wakes the oldest enqueue, and the next enqueue is admitted when the
woken one leaves the table.

A waiting source is granted within a bounded number of grants. Let *A* be the number of arbitration
classes (the domains plus one class for engine commands), *W* the sum of the weights of all classes
(a weight of 0 counts as 1, and the engine class has weight 1), *w* the weight of the source's
domain and *S* the number of sources of that domain with a checked command waiting. At most
``W - w + A - 1`` grants go to other classes between two grants of the domain, and at most ``S - 1``
grants of the domain go to other sources before this one, so the source is granted within
``S * (W - w + A)`` grants. Only grants made while the domain has room in its quota and its part,
and for a command that takes a buffer or a slot while such commands have room, count, and such a command
starts its count again when it is passed over or when the takes resume after a wait. For example,
at the proof size of 3 sources and 2 domains, both of weight 15, the bound is 57 grants. One domain is granted at most every other cycle, and different domains may be
granted in consecutive cycles.

Round-robin tree cell
~~~~~~~~~~~~~~~~~~~~~

The library cell ``aln_rr_tree_arb`` is a pipelined round-robin arbiter for wide request vectors
(``req_i``, ``grant_valid_o``, ``grant_idx_o`` and ``advance_i``). No unit instantiates it, and the
admission arbiter keeps group counters of its own. The grant of the cell in a cycle is the choice
of a flat round-robin after the last granted requester over the requests of the cycle before, so a
winner shows one cycle after its request. While the requests stay, the winner holds until the
advance, and it changes earlier only to a new request that comes ahead of it in the round-robin
order. A requester holds its request until it is granted, and ``advance_i`` is raised only with
``grant_valid_o``. The cycle after an advance shows no grant, and the next winner shows two cycles
after the advance, so a grant is taken at most every other cycle. After reset the order starts at
requester 0.

Errors
------

====================================================  ==========  ===================================
Case                                                  Status      Memory
====================================================  ==========  ===================================
Rights violation                                      DENIED      untouched
Bad descriptor or opcode                              BAD_DESC,   descriptor read only (a DEQ
                                                                  that finds its pool full has
                                                                  pushed its bytes)
                                                      BAD_OP
Empty or full without waiting                         EMPTY,      untouched
                                                      FULL
Wait budget spent, or invalidated while waiting       TIMEOUT,    untouched
                                                      CANCELLED
Read error before the structure changed               MEM_ERROR   structure unchanged
Source read error or write error during a payload     MEM_ERROR   element not published, buffer
enqueue                                                           returned to its pool
Read error after the handle moved on (ring dequeue,   MEM_ERROR   the slot is consumed, the handle is
pool pop), or a write error on a structure word or                marked faulted, and every later
a descriptor writeback                                            operation on it gets MEM_ERROR
                                                                  until DESC_INVALIDATE
Graph errors                                          GRAPH_*,    output buffer returned to its pool
                                                      EMPTY       by the destination
====================================================  ==========  ===================================

A DESC_INVALIDATE of a faulted handle writes the line back, drops it even when the writeback fails
again, and always completes MEM_ERROR. A writeback of its own that fails logs its own memory write
error record. A DESC_FLUSH of a faulted handle writes a dirty line back like any flush but keeps it
cached and faulted, and completes MEM_ERROR. A write error on the slot of an ENQ_PTR consumes the
slot (the tail advances) and faults the handle. A write error at a DEQ destination on the initiator
completes the DEQ with MEM_ERROR, after the element has left the queue.

The queue manager decides an operation on a handle and passes the handle on to the next operation
while the first one's memory access is still out. A write that fails therefore often has later
operations of its handle decided behind it. The rule for them is:

When a queue manager write to a structure word of a handle fails (a ring slot, a list link word or
a pool array word), every operation on that handle decided after that write, up to the completion
of a DESC_INVALIDATE of the handle, completes MEM_ERROR with zero result words.

Operations on one handle are decided in the order in which they take its token. That is admission
order, except that a woken waiter and a second phase run when they become ready. The rule holds
whatever the later operation did and whenever its own access is answered: a completion without a
memory access (EMPTY, FULL, DENIED, a list enqueue onto an empty list), a write of its own, or a
read that memory answered before the failing write. It holds for waiters woken by the failing
operation too. Operations decided before the failing write complete as they were decided. The
failing operation logs one memory write error, and the operations behind it add no record.

To meet the rule, the result of every such operation waits in the engine until the earlier writes
of its handle that were still out at its decision have been answered. A result therefore never
leaves ahead of an unanswered earlier write of its handle, and no limit of time or of tracker
capacity applies.

The later operations' own changes to the line and to memory stay as they decided them (a pointer
written into its slot, a pool top moved, a payload moved by the first phase of an ENQ). The handle
is faulted by then, so these changes show only in the line that DESC_INVALIDATE writes back. The
failing write marks its handle faulted and never writes the line again.

Atomics follow the same rule. A STACK_PUSH or LIST_ENQ keeps the token of its handle until every
node write it issued has been answered, so no later operation on the handle is decided while one of
those writes is out. When a node write fails, the push or enqueue completes MEM_ERROR with zero
result words and faults the handle. Its line keeps the new head or tail as decided, although memory
may lack the node's link word or the old tail's link, so software must repair the structure that
DESC_INVALIDATE writes back. A STACK_POP or LIST_DEQ takes its new head only from the answered read
of the node's link word, and a failed read leaves the structure unchanged. FETCH_ADD, CAS,
SEM_WAIT and SEM_POST access no memory and pass the token on at their decision.

For example, an ENQ_PTR on a ring whose slot write fails is followed by a DEQ_PTR from another
core on the same ring, a POOL_PUSH on the ring's pool that finds it full, and a DEQ_PTR that reads
a slot written long before. All three complete MEM_ERROR, even when the third one's read is
answered before the failing write and the second one needs no memory access at all. An ENQ_PTR
decided before the failing one completes OK.

A failed read (a ring dequeue or pool pop whose read fails after the handle moved on) faults its
handle when its response arrives, and the descriptor cache marks the fault a few cycles later. An
operation woken by the failing read runs on the faulted line and completes MEM_ERROR, and so does
every operation that takes the token after the mark. Other operations complete as decided. A read
stores nothing, so they find the line and memory exactly as the read left them.

Mesh link
---------

The link carries one flit per cycle in each direction. A flit is ``{data, last, vc}``. There are
three classes: request (0) carries CMD, response (1) carries GRANT, RESULT and CREDIT, and bulk (2)
carries DATA. Each class has its own receive buffers of 16 flits at each end, and a sender sends a
flit of a class only while it holds a credit for that class. Every flit a receiver frees returns one
credit on ``mesh_rx_credit_o``. Responses and bulk data always sink at a tile, so neither class
depends on the request class to drain.

``mesh_link_up_o`` is low in reset and rises when the receiver is ready. A side returns its initial
16 credits per class only after it has seen the partner's ``link_up`` high, and sends nothing
before that. The two ends can therefore leave reset in any order and in different cycles without
losing credits. ``mesh_link_up_i`` passes through a two-flop synchronizer, so the engine sees every
change of the partner's ``link_up`` two cycles late.

A packet starts with a head flit whose low 26 bits are the route header (``aln_route_hdr_t``):
bits [6:0] destination tile, [13:7] source tile, [16:14] message type (CMD 0, GRANT 1, RESULT 2,
CREDIT 3, DATA 4), [25:17] number of flits in the packet including the head. The message body is
the packed struct of the message, placed least significant bit first from bit 32 of the head flit
and continuing in the following flits. DATA is different: its head flit holds the route header and
``aln_data_hdr_t`` from bit 32, and each following flit carries one data beat, with byte lanes at
the destination address offset.

=======  ========  ==================  ===================  ===================
Message  Class     Body                Flits, Large         Flits, Small
=======  ========  ==================  ===================  ===================
CMD      request   ``aln_cmd_t``       2                    3
GRANT    response  ``aln_grant_t``     1                    2
RESULT   response  ``aln_result_t``    1                    2
CREDIT   response  ``aln_credit_t``    1                    1
DATA     bulk      ``aln_data_hdr_t``  1 + data beats       1 + data beats
=======  ========  ==================  ===================  ===================

Field positions within each body, counting from bit 0 of the body (bit 32 of the head flit).
A body bit *b* travels in flit ``(b + 32) / W`` at position ``(b + 32) mod W`` for a flit width
*W* of 256 (Large) or 128 (Small).

=======  ===================================================================================
Message  Fields, low bit first
=======  ===================================================================================
CMD      slot [3:0], src.core [7:4], src.tile [14:8], domain [18:15], wait_budget [34:19],
         length [47:35], operand2 [111:48], operand1 [175:112], operand0 [239:176],
         handle [287:240], opcode [293:288]
RESULT   result1 [63:0], result0 [127:64], status [131:128], opcode [137:132], slot [141:138],
         dst.core [145:142], dst.tile [152:146], pushed [153]
GRANT    xfer_id [8:0], last [9], total [28:10], bytes [38:29], dst_addr [86:39],
         src_addr [134:87], slot [138:135], dst.core [142:139], dst.tile [149:143]
CREDIT   cores [8:0] (one bit per core slot), tile [15:9] (the home that returns them)
DATA     total [18:0], error [19], last [20], bytes [30:21], dst_addr [78:31], xfer_id [87:79],
         kind [89:88] (ENQ 0, DEQ 1, graph receive 2)
=======  ===================================================================================

The slot of a core's command is its async tag, or 8 for a sync command. An engine command carries
the running graph copy's place in its queue of four (0 to 3) instead. GRANT and RESULT carry the
slot of their command. The transfer number (``xfer_id``) of a DEQ is ``core * 16 + slot``, and that
of an ENQ or graph receive is the home's ordering table entry.

DATA names no tile in its body, because its destination is always the home tile of ``dst_addr``
(bits [42:36]), and ``total`` carries the length of the whole transfer, up to 262,144 bytes.
A DATA head is followed by ``ceil((dst_addr mod W/8 + bytes) / (W/8))`` data flits. Strobes are not
sent, because the receiver derives them from ``dst_addr`` and ``bytes``. The last flit of every
packet has ``last`` set, and bits above a body are zero.

A DATA packet carries at most 512 bytes. A packet of 0 bytes has no data flits. It is sent as the
answer to the buffer grant of a graph transfer, either the length notice (``last`` and error
clear, ``total`` the copy's length in bytes) or the last packet of a copy that failed (``last`` and
error set, ``total`` 0), and as the only packet of a DEQ of zero bytes, with ``last`` set,
``total`` 0 and ``dst_addr`` the destination rounded down to a beat. A packet of the bulk class is malformed when it is not DATA, when its route
header or ``dst_addr`` names another tile, or when its flit count does not fit its ``bytes`` and
``dst_addr``. A malformed packet is dropped whole and logged as a bad packet (code 4).

Every other DATA packet, one over 512 bytes included, is checked against the transfer that its kind
and transfer number name: an ENQ or GRAPH_RECV receive at this home by ordering table entry, or a
DEQ of a local core by core and tag slot. The packet's offset is its ``dst_addr`` less the
transfer's buffer address. The packet belongs to its transfer when all of these hold:

- The transfer is live. A receive is live from its request to the queue manager's done, and a DEQ
  from its launch to its completion.
- It comes from the transfer's other end. The source tile of its route header is the initiator's
  tile for a receive, and the home tile of the dequeued handle for a DEQ.
- Its ``total`` is the transfer's. For an ENQ that is the ENQ's length. For a DEQ it is the
  ``total`` of the first packet the DEQ took. A graph receive follows the rules of its phase
  (below).

The transfer's buffer is what the transfer may write: the first *length* bytes of the popped buffer
for an ENQ of *length* bytes, the DEQ's destination buffer of its length operand, and the whole
popped buffer for a GRAPH_RECV. A packet that belongs to its transfer but has a byte outside the
transfer's buffer (an offset below 0, or ``offset + bytes`` above the buffer's length) is dropped
whole and logged as data out of range (code 10, word 0 its ``dst_addr``), and the transfer fails.
Its bytes count as arrived, nothing is written, and the ENQ, DEQ or GRAPH_RECV completes MEM_ERROR.
A packet with bytes that lies inside the buffer must also end within its ``total``, and exactly at
it when ``last`` is set (``offset + bytes <= total``, and ``offset + bytes == total`` with
``last``). An ENQ's ``total`` is its length, so an ENQ packet that passes its total lies outside the
buffer and fails the ENQ, even when the popped buffer is larger. A DEQ or graph packet can pass its
total inside the buffer, and is then a stray.

A packet that does not belong to its transfer, or lies inside the buffer but breaks the rule on its
``total``, is a stray. A stray is dropped whole and logged as data out of range, and its transfer
neither counts its bytes nor fails, so a stray can never end a transfer or write into its buffer.
Only a packet that belongs to its transfer and lies inside its buffer is written. A stray that
agrees with its transfer in every field checked cannot be told from the sender's own packet and is
taken.

An ENQ receive ends when its bytes have all been written, or once its last packet has come and the
bytes written or dropped make up its length. A DEQ ends once its last packet has come and the bytes
it took, written or dropped, make up that packet's ``total``. Every write of the transfer has been
answered by then. For example, an ENQ of 1,024 bytes in two packets takes a packet from the
initiator's tile that names it with ``last`` set, 256 bytes at offset 0 and a ``total`` of 256 as
a stray, because its ``total`` is not 1,024. A packet of 512 bytes at offset 512 that names the
ENQ but comes from another tile is a stray too, and neither is written. The ENQ still ends when its
own two packets have been written.

A DATA packet whose ``last`` flag comes before or after the flit count of its header is found out
only after some of its beats have been passed on. From the flit that disagrees on, the receiver
writes no byte. It makes up the beats still owed with no byte enabled, drops any flits beyond the
count up to the one marked last, and then passes on an empty DATA packet with the error flag, so
that the transfer fails. The packet is logged once. A packet arrives like this when the router
side of the sender's link resets in its middle, because the router ends it with a zero flit marked
last.

A class of the receiver whose bad packet record still waits for the error log starts no further
packet until the log has taken it, so bad packets of different classes that end in the same cycle
are all logged. A flit of class 3, or one that arrives while every receive buffer of its class is
full, is dropped at the link input and logged. A flit sent without a credit into a free buffer
cannot be told from a legal one and is taken. A flit that arrives before the engine has seen the
partner's link_up rise counts as one sent before the reset, so its buffer's credit is one of the 16
returned at the rise. While that record waits, further such flits are
dropped without a record.

A CMD is sent only with the issuing core's end-to-end request credit for that home (one for every
local core and home tile, plus one for the engine slot). The home returns the credit when the
command leaves its admission entry, in a CREDIT message. DATA moves only where the receiver asked
for it, so it always sinks into memory writes.

GRANTs of an ENQ carry at most 512 bytes each, and at least 256 bytes unless fewer are left. A
GRAPH_RECV first gets a buffer grant of 0 bytes, which names the buffer in ``dst_addr`` and its
size in ``total`` and is not counted against the budget. The sending tile answers it with a DATA
packet of 0 bytes, the length notice or the failed last packet. After a length notice of *N* bytes
the home grants the copy like an ENQ of *N* bytes from the sending tile's scratch output area
(``src_addr`` is the sending tile's SCRATCH_BASE, carried in the GRAPH_RECV's OPERAND0, plus the
offset), counted against the command domain's share, and
the grant and the packet of the last chunk have ``last`` set. A graph receive ends when its last
packet has arrived and the bytes that arrived or were dropped make up that packet's ``total``.

The home takes a DATA packet for a graph receive only when it fits the receive's phase. Before the
buffer grant has left, no packet fits. After it, only the length notice and the failed last packet
fit, and only with ``dst_addr`` in the buffer's first data beat, the notice with a ``total`` of 1
up to the buffer's size and the failed packet with a ``total`` of 0. After the notice, a packet
fits only when it carries the notice's ``total`` and has bytes, or is the empty packet with the
error flag and ``last`` clear that closes a cut packet. Any other packet that names the receive
(a second notice, a last packet with a smaller ``total``, a chunk before the notice) is a stray. A
stray is dropped whole and logged as data out of range, naming the receive, and the receive
neither counts its bytes nor fails. A stray that fits the phase in every one of these fields cannot
be told from the sending tile's own packet and is taken.

A home splits GRANT_BUDGET among the domains that have had a transfer listed or bytes granted but
not yet arrived within the last 2,048 cycles. A domain of weight *w* gets ``max(512, floor(B * w /
W))`` bytes, with *B* the budget and *W* the sum of those domains' weights (a weight of 0 counts as
1), and its bytes granted but not arrived stay within that share, except that a domain with nothing
out may always be granted one chunk. The shares may therefore add up to more than the budget by at
most 511 bytes per active domain. Among the domains whose next chunk fits, grants follow the weights
in bytes. Every GRANT is answered by exactly one DATA packet, with the error flag set after a failed
source read. Granted bytes count as arrived when the header of their DATA packet reaches the home,
before the data is written, and granted bytes that never arrive count against the share until the
transfer ends at the home. A change of the budget, of a weight or of the active domains applies
within four cycles and does not change the bytes already counted, so a domain whose new share is
below its bytes out only gets no new grant until they arrive.

Memory port
-----------

The engine is an AXI4 manager with INCR bursts of the full bus width, at most 256 bytes, never
crossing a 4 KB boundary. Reads use up to 32 (Large) or 8 (Small) IDs at once and may complete out
of order. Writes that overlap an outstanding write in an 8-byte word are issued on that write's ID. A write
that overlaps outstanding writes on more than one ID waits until those on all but one ID are
answered. The requesters share the port by MEM_SHARE one burst at a time: with equal shares, an
access that waits sees at most one burst of every other requester issued before it. A read waits
only for writes that overlap it, and a write only for accesses that overlap it and for earlier
writes of the same requester. Each requester has four places for writes and eight for reads. A
requester's request is taken while a place of its kind is free, and a read also only while fewer
than four of its reads in places can issue, that is, do not wait for an overlapping write. Reads
that wait for writes therefore never take the four places that independent reads need: with up
to four of a requester's reads waiting for writes, its next read that overlaps nothing issues at
the pace of a requester with no waiting read, and its later writes do not wait for those writes.
A fifth waiting read takes one of the places left, and when all places of a kind are taken (eight
waiting reads, or four waiting writes), the requester's later accesses wait behind them in request
order, also those that overlap nothing.
SLVERR and DECERR are errors as stated in the Errors table.

L2 port
-------

The engine issues line commands to its own tile's L2: writeback (1), invalidate (2) or both (3),
one per accepted handshake, for the line given by address bits [35:6]. The L2 acknowledges every
command once, in order, after the line is written back or dropped. The HANDLE of a range command is the first byte
of the range and need not be line-aligned, and a range of 0 bytes completes OK with no line command.
GRAPH_WRITEBACK and GRAPH_INVALIDATE send the command for every line of every reachable object (none
for the type table), and result 0 counts the commands sent, so a line shared by two objects counts
twice. GRAPH_COPY with OPERAND2 bit 0
set, GRAPH_WRITEBACK and RANGE_WRITEBACK write back before they complete, and a destination buffer
of a graph copy is invalidated in the destination's L2 before data is written to it.

Reset
-----

While ``rst_ni`` is low, no port accepts a transfer and every output is idle: no AXI handshake on
either interface, ``mesh_tx_valid_o``, every credit output and ``mesh_link_up_o`` low,
``l2_req_valid_o`` low and every interrupt low. The reset is released synchronously inside the
block. Reset clears all control state and the registers, and drops the descriptor cache without
writeback, so software flushes first. An access in the first cycle after reset is accepted
normally.

The block has one clock domain, and its reset is normally asserted together with those of every
other tile and of the mesh. A reset of one tile's engine alone, while the mesh and the other tiles
run, is also allowed:

- The tile's ``mesh_link_up_o`` falls. The router must then forget the link credits it held for the
  tile, and may drop flits that were queued toward it.
- Every command that was in flight at the tile, as initiator or as home, is lost. The other tiles'
  commands to it do not complete, so software quiesces traffic to and from a tile before it resets
  the tile alone, or resets every tile. A payload transfer whose initiator resets while its grants
  are out never ends at its home, and its granted bytes stay counted against its domain's share
  there until the home is reset too.
- When the tile leaves reset it raises ``mesh_link_up_o`` and returns its initial credits once it
  sees the router's ``link_up``, as after a full reset.
- The memory controller and the L2 behind the engine's two AXI-style ports must be reset with
  the engine. Accesses that were in flight at the reset are forgotten on both sides, so a
  controller that kept them would finish a half-sent burst with the next burst's data or answer a
  new access with an old response of the same ID.

A reset of the router side of one link alone is seen by the engine as ``mesh_link_up_i`` falling.
The engine samples the pin through a two-flop synchronizer and acts on a change at the third clock
edge, counting the first edge that samples it as the first. At that edge it sets its transmit credits for the link
to zero and it sends no flit after it, so a router side in reset must drop the flits and credits
that the engine sends before that edge. Once ``mesh_link_up_i`` has fallen it must stay low for at
least four cycles, and the router side sends no credit while it is low. When ``mesh_link_up_i``
rises again the engine returns one credit
for every receive buffer that is free, and the others as they drain. Packets that the engine
receives for a slot that has nothing in flight (a RESULT or GRANT left over from before a reset) are
dropped and logged as bad packets. A GRANT for a local core or for the engine slot is expected while
its slot has a command out on the link whose RESULT has not arrived. A leftover GRANT that meets a
new command of its slot is therefore taken, and the DATA it sends is checked at its home like any
other. The engine slot takes a grant only in its copy's phase: the buffer grant while the running
GRAPH_COPY has sent its GRAPH_RECV and has no buffer grant yet, and a chunk grant only after the
copy's length notice has left, for the transfer number of its buffer grant and while the copy has
not failed. Any other grant to the engine slot, such as a chunk grant left over from a copy before
the reset that meets a new GRAPH_RECV, is dropped with its credits returned and logged as a bad
packet (code 4, address 0) with this tile, core 8 and GRAPH_RECV. No DATA answers it, so it can
never carry the new copy's scratch data into the old buffer. A GRANT or DATA packet that such a
reset drops is not sent again, so the transfer it belonged to never ends at its home and its queue
waits as after an initiator reset. Software therefore quiesces payload traffic over a link before it
resets the router side alone.
