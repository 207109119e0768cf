Protocol models
===============

Two Murphi models check the parts of the engine where operations meet on shared state. The first
is the message protocol between tiles. The second is the home's ordering table and descriptor cache,
cycle by cycle. Both are kept at the smallest size where requests collide, and ``make model`` runs
each through rumur with a five-minute limit (outside CI). Rumur's C output is built with
``-O2 -mcx16`` and runs on every core of the machine, or on ``MODEL_THREADS`` threads when that is
set (for example ``make model MODEL_THREADS=2``).

===========================  ====================================  ========  ========  ============
Model                        Size                                  States    Time      Result
===========================  ====================================  ========  ========  ============
``model/aln_protocol.m``     3 tiles, 2 cores on one home queue,   823,245   189 s     no error
                             a paced graph receive each way
``model/aln_order_pipe.m``   3 entries, 2 handles, one set of      227,992   99 s      no error
                             one way, one forwarding entry
===========================  ====================================  ========  ========  ============

The figures are from ``make model MODEL_THREADS=2`` (rumur v2025.02.02) on a machine shared with
other jobs, whose load stayed near 40 on its 8 cores. Run side by side with one thread each at
that load, the order model took 249 s, and the protocol model before the paced receive took 256 s
for 562,608 states, so the five-minute limit leaves little room on a busy machine.

The models did not change in the last round. Its ``make model MODEL_THREADS=2``, on a machine loaded
by other jobs, passed the order model (227,992 states, 241 s) and stopped the protocol model at the
five-minute limit in its liveness phase, after it had explored all 823,245 states; that run failed.
The protocol model built and run by the same commands on four threads then found no error in 91 s
(823,245 states).

A liveness property in rumur means that from every reachable state a state where it holds can be
reached. That finds deadlocks and livelocks, but not an operation starved by traffic that keeps
coming, so starvation is checked separately where it matters.

Message protocol
----------------

Tiles 0 and 1 each have one core that sends a command to the ring queue on tile 2. The ring has one
slot and its pool one buffer, so two enqueues, two dequeues or an enqueue against a dequeue always
collide. The home has two ordering table entries for core commands. At the same time a graph copy
on tile 0 sends its output to tile 1 and one on tile 1 sends to tile 0, each holding the only core
entry of its own tile while it waits. Every tile has one receive buffer per class.

A graph receive is paced like an ENQ. Its home pops the buffer and sends a buffer grant, and the
copy answers it with a length notice (a DATA packet of 0 bytes). Only then is the output granted
chunk by chunk, and the copy streams each chunk as its grant comes. The model grants the output in
one chunk, because the chunk loop is the ENQ's, which runs with two. With ``RECV_CHUNKS`` set to 2
the model explored 1,133,344 states in 209 s on two threads without an error. That run was made
once by hand, and it leaves too little room under the five minutes for ``make model``.

The model follows a command through its request credit, its admission entry, the entry grant (which
returns the credit in a CREDIT message), execution, parking on a full or empty ring, wake-up,
timeout, two GRANT chunks and their DATA, the second phase, the dequeue's DATA push and the RESULT.
A command that ends FULL, EMPTY or TIMEOUT may be retried once. Core 0 is synchronous and core 1
asynchronous, with a completion queue of one entry that the core drains at any time. Both cores
have a wait budget. A message that the receiving state does not expect stops the run with an error.

Checks:

* the request credit of every core and home is in exactly one place (credit counter, request
  link, admission entry or CREDIT message);
* the home's buffers are conserved across pool, pending enqueues, published elements and dequeues
  in flight;
* the count of core entries at each home matches the entries in use and never exceeds the table;
* every command and both graph copies complete.

It leaves out quotas, domains and weights, denied commands, memory errors and the DATA error flag
(so also the failed last packet that a copy can send instead of its notice), more than one
operation per core, commands from the home's own cores, a core that skips the wait budget, link
buffers deeper than one, the wait table's size and wait bound, DESC_INVALIDATE and CANCELLED, the
grant budget and the per-domain order of receives, and the graph copy's own traversal. With two
buffers per class, and a graph receive granted in one grant without a notice as the engine did
before the receives were paced, the model explored 1,010,815 states in 206 s on 8 cores without an
error. That run was made once by hand and was not repeated with the paced receive, because the
paced model with one buffer per class already needs most of the five minutes on two cores.
Completion is abstract, so the model does not check result values. The paced model found no
error, so it added no test.

What the model found and what had to be decided:

* A GRAPH_RECV must use the home's engine entry. When it takes an ordinary entry instead, two
  copies in opposite directions with full tables wait for each other forever, which the model
  reports as a deadlock (design review R7).
* An initiator serves a GRANT only when it holds a bulk credit toward the home, so its response
  queue can wait on the bulk class. This is safe because the bulk class always sinks and waits on
  nothing.
* Parking keeps one core entry unparked, so at most one of the two entries parks. That is the
  specification's limit of ``entries - domains - 1`` waiters (Waiting) at this size, with three
  entries counting the engine's and one domain. Because every
  wait ends in TIMEOUT at the latest, the model also completes with the rule removed. The rule
  shortens how long a producer is kept out, which this model does not measure.
* A GRAPH_RECV that finds the pool empty answers EMPTY without a GRANT, and the copy accepts that
  RESULT while it still waits for its GRANT.
* The copy answers a chunk grant only when it holds a bulk credit toward the home, as a core does,
  and the home grants the chunk only after the notice. A buffer grant that reaches a copy which
  has already sent its notice, a chunk grant before the notice and a notice for a receive that
  is not waiting for one each stop the run with an error. None of them was reached. To be sure
  that the chunk grant is reached at all, we ran the model once by hand with an added invariant
  that no graph receive has a chunk granted, and rumur broke it on a trace of 10 rules.
* When every command has completed, the model starts the traffic over. Without that rule rumur
  reports the final state as a deadlock, which is a fault of the model and not of the protocol.

Ordering table pipeline
-----------------------

This model runs the home one clock cycle per step. Its inputs are a new operation (ENQ, ENQ_PTR or
DESC_INVALIDATE on one of two handles), the last DATA of one pending transfer, and which handle the
dispatcher looks at first. Allocation matches the new entry against the chains in one cycle and
appends it in the next. The chain head dispatches when its handle's token is free, at most one
operation per cycle. An execute phase takes two cycles, then writes the line and passes the token.
An ENQ then waits for its data, and its second phase takes the token ahead of waiting first phases,
in arrival order. An ENQ_PTR that meets a pending second phase leaves the chain and queues its
publish behind it. DESC_INVALIDATE takes the token only when its handle has no pending second
phase, writes the line back and drops it. A line write reaches the cache bank one cycle later, and
later still when a dispatch read is using the bank, so a dispatch right after a write must take the
line from the forwarding entry. Both handles map to one set of one way. A miss waits in the miss
register while the way is pinned, and new operations are then held in the compare stage.

Each copy of a line (memory, the way, the forwarding entry) carries its version relative to the
newest write of its handle, reduced to whether it is the newest. Software may rewrite a descriptor
in memory after its DESC_INVALIDATE has completed and before the next operation on it.

Checks:

* never two operations of one handle in their execute phase, and never two chain heads;
* first phases in arrival order, publishes (ENQ second phases and ENQ_PTR) in arrival order, and a
  DESC_INVALIDATE only after every older operation on its handle has finished;
* no dispatch reads a line that is not the newest;
* a waiting miss is overtaken by at most two operations, those that were already past the compare
  stage when it arrived;
* every operation completes, and no cycle leaves the pipeline stuck.

It leaves out wait lists and parking, the atomics and dequeues, memory errors and faulted lines,
DESC_FLUSH and FLUSH_ALL, more than one set or way, four forwarding entries and two miss registers,
and the memory port, whose ordering of a fill behind the writeback of the same line is assumed.

We ran each of the mechanisms below with the mechanism removed, and the model failed every time
with the error given. The first three are not stated in the architecture and must be built as
described here.

=========================================  =======================================================
Mechanism                                  Error without it
=========================================  =======================================================
The compare stage also matches the         Two operations on one handle admitted on consecutive
operation in the encode stage, which then  cycles both become chain heads.
becomes the tail
The append checks that the tail is still   An operation appended in the cycle its tail passes the
in the chain after this cycle's token      token never becomes head (deadlock).
release, and otherwise makes the new
operation the head
DESC_INVALIDATE also drops the handle's    After a software rewrite, the next operation reads the
forwarding entry                           old line from the forwarding entry.
Forwarding entry                           Stale line read from the bank.
DESC_INVALIDATE waits for pending second   Invalidate ahead of an older operation (R8).
phases
ENQ_PTR queues behind pending second       Publish out of arrival order.
phases
Second phases in arrival order             Publish out of arrival order.
Pinned-set hold                            A miss is overtaken without bound (R9).
=========================================  =======================================================

The writer also decided that a DESC_INVALIDATE passes the hold only once it reaches the compare
stage itself, so it never overtakes an older operation held on its handle. A second phase whose
data has arrived still waits for an older one whose data has not, while first phases go on.

Rules outside the models
------------------------

The rules below are stated in the specification (``doc/interface.rst``) but are in neither model.
The first four came in or changed this round. Adding any of them to a model would need domains,
memory writes that can fail, or the wait table, and each of those makes the state space several
times larger. The protocol model already needs most of its five minutes on two cores, so no model
was extended for them.

==========================================  ===================================================
Rule                                        Section of the specification
==========================================  ===================================================
Every operation decided behind a failing    Errors, and Results under Ordering and concurrency
structure write of its handle completes
MEM_ERROR, a refused park and a read
answered early included, and a result
waits for the tracked writes of its handle
that were out at its decision
Wakes after a queue manager access come     Wakes after a memory access, under Ordering and
only once the access is answered            concurrency
Take limit of ENQ, ENQ_PTR and POOL_POP     Admission, protection and quotas
from cores (half of the table, one less
for a domain while another active domain
has none) and the round-robin order after
a take wait
A graph receive granted under the grant     Mesh link (grant budget), Graph receives in
budget, in its domain's order of receives,  ``doc/architecture.rst``
and ended by the failed last packet
Quotas, the entry kept free per domain      Admission, protection and quotas
without a running entry, weighted parts
and the grant bound ``S * (W - w + A)``
Waiting places (``entries - domains - 1``,  Waiting
``Q - 1`` per domain), refused-source
holds, one wait list per need, CANCELLED
on DESC_INVALIDATE
Invalidate and flush only after the         Invalidate and flush against structure writes,
structure writes of older operations are    under Ordering and concurrency
acknowledged
Stray and malformed DATA packets, leftover  Mesh link, Reset
grants after a reset of one tile
Overlapping accesses of the memory port     Memory port
and its read and write places
Completion queue room, retries of a failed  Completion queue
entry write and dropped events
==========================================  ===================================================

Tests from the counterexamples
------------------------------

=========================================  =======================================================
Stimulus                                   Expected
=========================================  =======================================================
Two ENQ_PTR on one ring from two sources,  Both publish in admission order, never both in their
admitted on consecutive cycles             execute phase at once.
ENQ_PTR on a ring, then a second ENQ_PTR   The second completes and publishes after the first.
on it, with the arrival offset swept so
its append falls in the first one's
token-release cycle
ENQ_PTR on a ring, DESC_INVALIDATE, a      The third command writes its slot at the rewritten
software rewrite of the descriptor, then   tail.
ENQ_PTR again
Graph copies from tile 0 to tile 1 and     Both complete.
back at once, with both ordering tables
full
=========================================  =======================================================
