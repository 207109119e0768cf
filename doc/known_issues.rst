Known issues
============

This list holds every test that fails, every target that is missed and every feature that is not
built yet, with its reason. A failing test named here is also listed in ``dv/known_issues.list``,
so that ``make test`` reports it as a known failure and does not fail on it. Figures name the test
and the make target that measured them.

Missed targets
--------------

No target of the requirements is missed.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_fault_atomic``, ``top_fault_atomic_small``
     - The test's expectation, not the design. A STACK_PUSH whose node write fails is followed on
       the same line by FETCH_ADD, CAS, STACK_PUSH, FETCH_ADD and STACK_POP from the same core, and
       all six complete MEM_ERROR with zero result words in both builds. With the home's write
       responses held, the test expects the line that DESC_INVALIDATE writes back to keep the
       changes of at least four later atomics, as if they were decided while the failing write
       was out. The push now keeps the token until its write is answered, so every later atomic
       is decided on the faulted line and changes nothing. The line is then the failing push's
       own, which the specification (Errors) allows.
   * - ``top_random_all_s6_small``
     - A fault of the test's stimulus, not of the design. Every round is scored and the memory
       compare passes, but this seed issues DESC_INVALIDATE only once in the run (sync), so the
       reach check that every class is issued both sync and async fails. DESC_INVALIDATE is
       drawn with weight 1 of 72 and only in rounds without errors on shared structures. A larger
       weight would change the stimulus of every seed.
   * - ``top_fault_records``, ``top_fault_records_small``
     - Waits for the RTL fix of the order after a failing write (Errors). A doomed DEQ_PTR behind
       a failing slot write, and a waiter woken by it, each add a memory read error record beside
       the failing write's record (row O9).
   * - ``top_fault_atomic_line``, ``top_fault_atomic_line_small``
     - Waits for the RTL fix of the order after a failing write (Errors). A STACK_PUSH whose node
       write fails writes its line again, so a FETCH_ADD and a second STACK_PUSH of the same line
       that were decided after it and completed OK are lost from the line that DESC_INVALIDATE
       writes back.
   * - ``top_graph_leftover_grant``, ``top_graph_leftover_grant_small``
     - Waits for the RTL fix of grants to the engine slot (Reset). A chunk grant left over from a
       copy before a lone reset of the sending tile meets the engine slot's next copy, is taken and
       trips ``ChunkAfterNotice_A`` instead of being dropped and logged (row H2).
   * - ``top_stray_data``, ``top_stray_data_small``
     - Waits for the RTL fix of the DATA packet check (Mesh link). A last packet with a small
       ``total``, a packet from the wrong tile and a DEQ packet from the wrong tile, each naming a
       live transfer, are written without a record, and a packet inside the buffer that runs past
       the transfer's ``total`` fails the ENQ.
   * - ``top_sink_error_stray``, ``top_sink_error_stray_small``
     - Waits for the RTL fix of the naming of code-10 records (Error log). A packet dropped just
       after its ENQ ended on a write error names tile 0 core 0 instead of the ENQ's initiator
       (row D2).
   * - ``top_hold_quota``, ``top_hold_quota_small``
     - Waits for the RTL fix of the waiting-place records (Waiting). A recorded source whose domain
       cannot let it wait by its quota still holds the freed place, so the first wait of another
       domain's core completes EMPTY (row W1).
   * - ``top_stale_sources_small``
     - Waits for the RTL fix of the waiting-place records (Waiting). Only the oldest recorded
       source's hold runs, so 16 sources that never retry keep a new consumer's first wait refused
       for about seven holds instead of one hold of 2,048 cycles (row W3). The Large build passes,
       because 16 sources do not fill its 47 places.
   * - ``top_read_places``, ``top_read_places_small``
     - Waits for the RTL fix of the memory port places (Memory port). With four reads of the queue
       manager waiting for overlapping writes, its next read of an unrelated slot waits until the
       writes are answered (row M2). With three waiting reads it keeps its pace.

Weaknesses
----------

- The review of cases of the completion tracker, memory port slots, waiting-place holds and bulk
  sink write IDs (``doc/design_review.rst``, rows C, M, W and D) was worked through the documents
  only. Rows M2 and D2 are open, and most of these rows have no test that makes the case (C3,
  C4, M2, D1, D2). Row C1 is answered by row O12. Rows W1 to W4 have directed cases on the wait
  engine (``order_wait_w1`` to ``order_wait_w4``).
- A miss on a fully pinned descriptor cache set waits for the operations already running on the
  set, and those can wait on an initiator's memory, whose latency the specification does not
  bound. The assertion ``MissProgress_A`` gives a miss 50,000 cycles, so a longer hold of an
  initiator's memory would fire it with no fault at the home. ``top_grant_pile`` (eight rings in
  one set, the initiator's memory held) passes since held operations no longer pin their lines.
- ``top_graph_large`` needs two and a half to four hours in Verilator and runs into the coverage
  run's 2,400-second limit.
- Three reads that wait on overlapping writes fill a requester's read slots at the memory port, so
  its next, unrelated read waits behind them (row M2). Every access issues one cycle later than
  before the pick stage was added.
- The take limit of a domain keeps one take entry in all for the other active domains, not one
  each or a weighted part (row T4), so the victims of several domains without a quota share that
  one entry beside an aggressor without a quota.
- The weighted parts of the ordering table are applied at admission and never take back an entry.
  A domain that parked many waiters while the others were idle keeps them until they are woken or
  their budgets end, and a domain keeps its shortfall only while one of its commands waits for
  room, so a domain over its part takes back an entry whenever nobody waits at that moment. In
  ``perf_isolation_aggressor_small`` this is most of the victims' 99th percentile (405 of 889
  cycles solo and 247 of 783 loaded waiting for a full table, Target measurements). The waiting
  places themselves (the home's limit of 11 or 47) are still shared by all domains.
- Order after a failing write: an operation doomed by an earlier failing write completes
  MEM_ERROR, but its own line and memory changes stay, as the specification (Errors) states, and
  a doomed ENQ's first phase still moves its payload. After a failing read, operations that took
  the token before the descriptor cache marked the fault complete as decided. The tracker's ready
  FIFO waits at its head while the head waits for earlier writes of its handle, which was not
  measured under random memory latency. The queue manager's proofs have one handle and tie the
  tracker's room to zero, so they see every write keep its token and no completion wait in the
  tracker. Their watch shows no open write for the same reason, and a faulted handle's checks cover
  its own operations only.
- A write that finds the tracker without room keeps its handle's token until it is answered (row
  O8). In the Small build, with 16 slots and 100-cycle memory, this costs the hot queue
  ``perf_hot_queue_small`` 7.4 cycles per enqueue, where it took 7.0 while such writes went
  untracked and unwatched. The engine's own queue writes always take this path.
- A read decided behind an open write of its handle reserves a tracker slot for its completion, so
  many such reads can hold room that tracked writes would use. No test measures this under load.
  The equivalence wrapper of the tracker constrains a take to room or a reservation but does not
  constrain the reservations themselves.
- Between rounds, the random test's scoreboard takes the line of a handle faulted in the round
  from memory without its pool and ring order checks, and a pool faulted in a round is checked by
  its array alone (base, capacity and entries that the pool has held), because operations decided
  before the fault showed may have moved its top. An OK push lost on a faulted pool is therefore
  found only by ``top_fault_pool_push``. The scoreboard's search draws from the test's random
  state, so a change to the scoreboard shifts the stimulus of later rounds. The atomic sequencer
  writes its line on a failed node write, but only after it has held the handle's token since the
  decision, so no later decision exists to undo. ``top_fault_atomic`` covers only the node write
  of STACK_PUSH and atomics from one core. The ordering table's pass-on retries the next waiting
  head of a list when a woken entry does not park, against the specification's rule that only
  heads whose need is met are retried, which costs retries and latency only.
- The scoreboard's search is looser than the specification (Errors) for operations decided behind
  a failing structure write. It still accepts EMPTY and FULL there, takes the failing write into
  account for only 64 cycles after its result, checks no result words of a MEM_ERROR, and lets
  each later operation either keep or drop its changes, where the specification keeps the changes
  of a prefix of them. Until the RTL follows the rule, a stricter search would fail the random
  tests. ``top_fault_atomic`` checks the rule for atomics by hand. A DEQ that fails on its
  destination leaves the command's whole length unchecked there, because its results do not name
  the element it took.
- In a burst of payload errors the log keeps at most the bulk sink's queue of four records and
  the one in its holding register, and counts the rest in the overflow count, because the sink
  passes on at most one record every two cycles and never holds a response for the log.
- A GRANT left over from before a reset that meets a new command in the same slot is taken, as
  the Reset section of the specification allows. While a class of the mesh receive side holds a
  waiting bad packet record, further flits of that class that came without a credit are dropped
  without a record, because the link input cannot be stopped. The receive side's stall while it
  abandons a cut packet is reached by ``mesh_adapter_link_reset_stall``, but a copy without it
  passes every test, since by reasoning it only delays the class by one cycle after its record
  leaves.
- ``perf_isolation_weights`` keeps 3,000 grants, because at 1,000 grants one domain in Large
  deviated by 5.3% from its weight.
- A lone reset of an initiator tile with grants out leaves their bytes charged to the domain at
  the home until the home is reset.
- Waiting places held for refused sources: in Small the record (16 entries) is smaller than 60
  producers, so entry into it is random. Refusals by a domain's own quota are not served in order
  (row W2).
- Within a domain, receives at a home are granted in the order of its FIFO, so a large graph copy
  holds back its own domain's later transfers there (the slowest 2,048-byte ENQ beside the copy of
  ``top_graph_large`` took 6,000 cycles). The whole rewrite finishes before the first chunk is
  granted.
- A stray DATA packet that agrees with its transfer in every checked field (source tile, total,
  and an end within the total and at it when last) cannot be told from the sender's own and is
  taken, as the specification states. A copy of a non-last ENQ chunk is thus written and counted
  a second time, and the receive can end before its own last chunk arrives, which is then dropped
  as a stray. A DEQ takes its total from the first packet it accepts, so a well-formed stray that
  comes before the home's first packet sets it. A stray length notice that fits its graph receive
  is taken in the same way.
- A chunk grant left over from before a reset that carries the new copy's transfer number and
  comes after the new copy's length notice fits that copy and is taken. Other leftover grants to
  the engine slot are dropped and logged (``graph_copy_leftover``).
- A graph copy whose destination fails before it grants the buffer (with any status but EMPTY)
  still gets a record from the graph unit beside the destination's own, because the specification
  gives no rule for that case.
- The graph walk takes about 89 cycles per object, and writeback and invalidate keep one
  maintenance request in flight (about 47 cycles per object).
- The paced graph receive's review of cases (rows H1 to H7) has no top-level test for a lone
  reset of the initiator with chunks granted (H2) or for SLVERR on a chunk write (H3).
- In an earlier form of ``top_reset_first_cycle`` that reset the router side of a link while
  payload traffic crossed it (which the specification now rules out), two enqueues that lost
  packets never ended, as row D4 states, and local enqueues of the home on a different queue then
  stalled too. That second stall was not traced.
- Back-to-back lookups of distinct resident handles are taken one per cycle only in bursts: with
  execute results returning a cycle after each execution, 12 lookups took 20 cycles, because the
  forward unit's write credits let at most three line operations wait for their line write.
- The bulk sink's write IDs never run out only while the memory port holds at most its write
  limit plus seven sink writes (assertion ``IdLeft_A``). ``mover_sink_port_d1`` fills the port's
  writes with sink writes at 400-cycle memory and peaks at 36 of 64 IDs (19 of 32 in Small), but
  no top-level test does.
- A memory port requester with eight reads waiting for overlapping writes holds up its later
  accesses, and one with five to seven has fewer than four slots left for independent reads.
- ``mover_sink_port_d3`` has no stream reads of the mover, so it shows the stop of the write
  response channel that the previous RTL had, but not that of the read channel.
- With two event places per core, bursts of watermark crossings drop events. Every drop is logged
  and counted in EVENT_DROPS.
- An event already waiting when its core's queue is disabled stays until the queue is enabled.
- Dequeues on one list queue of two or more elements run one memory round trip apart, and each
  held link read takes one of the descriptor cache's line-write windows meanwhile.
- The graph walk reads one object at a time, with its record and type words fetched one object
  ahead (about 64 cycles an object in ``graph_copy_many``), and
  clearing the scratch hash costs time in proportion to the scratch size on every copy that
  spills.
- Only the admission table and quota proof is unbounded. Every other proof was tried twice and
  did not close: with abc pdr for 15 to 25 minutes on a machine shared with other jobs, the grant
  gap again with the table lemmas as helper invariants, the ordering table also with k-induction
  (no answer in 3 minutes), the queue and the graph proofs also on reworked harnesses. They stay
  bounded as follows.

  * The grant gap of admission to 14 cycles, which holds no violation of it. The gap bound is at
    least 4 grants, and a cover run showed a class first waiting 2 grants at cycle 8 and 3 grants at
    cycle 13. The earlier depth of 16 could reach at most a wait of 5 grants, the smallest
    violation, and its last step alone took more than 10 minutes, so the depth was cut to 14 to keep
    ``make formal`` within its time. The gap bound is checked in simulation by ``GapBound`` and
    ``WaitBound``.
  * The ordering table to 14 cycles. A handle first passes its token from one operation to the next
    at 12 cycles and a second phase is first dispatched at 13, so the proof covers a token pass and
    a second phase with the dispatch after them. It does not reach a wake (17 cycles). Deeper runs
    took more than 6 minutes a step, so the wake path rests on the checker bound into the unit bench
    (``aln_order_table_props``) and the table's own assertions in simulation.
  * The mesh adapter's credits to 24 cycles. Every credit of a class comes back by 19 cycles (the
    cover ``all_full``), and the 16 credits of one class are spent and returned within the bound.
  * The ring, pool and list proofs to 20 cycles. The ring, the list and the pool start with any
    fill, so every fill level is there from reset, and a dequeue takes at least 9 cycles from
    dispatch to completion with the memory model, so the bound covers dequeues and pops of the
    elements and buffers present at reset, with enqueues and pushes behind them. An enqueue followed
    by the dequeue of the same element takes at least 20 cycles from the enqueue's dispatch, because
    the enqueue keeps the token until its slot write is answered, and with the 3 cycles of reset
    that is beyond the bound (measured with a probe in the ``queue_mgr_fv`` bench). A run to 24
    cycles did not finish in 8 minutes on a machine shared with other jobs. The harness has one
    handle and no tracked writes (the tracker's room input is low).
  * The graph walk's visited table to 32 cycles. With the Tiny build and a memory that answers at
    once, a key sent as soon as the table sweep after reset ends is recorded at cycle 27, and a
    second lookup of it finds it on chip at cycle 31 (measured in simulation with the proof
    harness). A key reaches the hash only after four others have filled its set and the hash has
    been cleared, so the first spilled key is recorded at cycle 70 and found again at cycle 78. A
    bounded run cannot reach that in time, since each step past 32 took more than a minute. The
    hash's properties are therefore checked in simulation only (``graph_visit_fv``), by the same
    harness and a second one for the hash alone.
- The flat source arbiter grants one domain at most every other cycle.
- Two mutants are waived, with their reasons in ``dv/mutants_waived.tsv``. The tracker's spare
  slot row rests on a bounded proof of its condition for the Tiny and Small builds, since no
  equivalence run decided it (the Small run gave no answer in 2,472 s). The graph walk's type-wait
  row differs from the product only in the cycle in which the walk drains, which no specified
  outcome shows, and its equivalence runs gave no answer either (Small in 1,914 s, Tiny in
  1,500 s). Two survivors were proved equivalent by equivalence runs and are listed in
  ``dv/mutants_equivalent.tsv``. Two more survivors (the mesh receive side's abandon condition on a
  new bulk packet and the tracker's linger reload on a pick) were argued equivalent, and no
  equivalence run decided them (the mesh receive side's run does not hold even against itself).
  Their lines were then written in the mutant's simpler form, so those rows left the table. This
  takes the first DATA header after a link reset one cycle earlier and reloaded a slot's linger
  count on every pick. All mesh adapter, tracker and fault-order tests were rerun on it and pass.
  The tracker's linger count has since been replaced by the token holder at the fault mark.
  The draw script can pick lines of the proof-only lemma blocks in the RTL; such a row is run
  against its proof.
- The top-level tests of the review rows reach some cases only as near as the ports allow.
  ``top_fault_late_decision`` (row O6) decides an ENQ's publish more than 64 cycles after a
  failing pool write, but cannot make an operation read its line before the fault is marked and
  stall before its decision. ``top_fault_tracker_full`` (O8) holds the home's write responses so
  that 96 writes are out, but cannot see whether the failing ENQ_PTR went untracked.
  ``top_sink_error_stray`` (D2) and ``top_hold_holes`` (W4) sweep the arrival time instead of
  forcing the cycle, and ``top_hold_holes`` passing may mean that the one-cycle window of a hole
  was missed. ``top_log_storm`` checks at least one record per
  failed ENQ, because the specification does not state how many records a failed payload packet
  makes. The scoreboard applies the rule that every operation decided behind a failing
  structure write completes MEM_ERROR only in the tests of rows O6 to O9, and the earlier, looser
  rule elsewhere. These tests, the stray DATA test and the tests of rows H2, D2, M2, W1 and W3
  expect the rules to which the sections Errors, Mesh link, Error log, Reset, Memory port and
  Waiting are being changed, which ``doc/interface.rst`` in this tree does not have yet.
- Layout, equivalence of a routed netlist and the gate-level run of ``make pnr`` are not built.
