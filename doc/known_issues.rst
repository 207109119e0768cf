Known issues
============

This list holds every test that fails, every target that is missed and every feature that is not
built yet, with its reason. A failing test named here is also listed in ``dv/known_issues.list``,
so that ``make test`` reports it as a known failure and does not fail on it. Figures name the test
and the make target that measured them.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 50

   * - Target
     - Required
     - Best measured
     - Reason
   * - Isolation, aggressor, Small (``perf_isolation_aggressor_small``, ``make test``)
     - victim p99 at most 1.2 times solo
     - 1.84 times (861 cycles solo, 1,586 loaded)
     - Large meets the target at 1.05 times (``perf_isolation_aggressor``). The stage breakdown
       that the test printed in a run at 1.89 times puts the loaded tail in the grant wait, from
       the pool read to the GRANT leaving the home (largest 1,590 cycles loaded against 504 solo),
       while admission and the first phase barely move (48.9 cycles on average solo, 50.5 loaded).
       Three attempts were made:
       two on the grant path (a share held for 2,048 cycles after a domain's last transfer, then
       chunks shrunk to the room left in a share) and one on the home pipeline (the take limit at
       admission, which met the Small payload and fairness targets but left this figure as it was).

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``perf_isolation_aggressor_small``
     - Missed target, above.
   * - ``top_fault_atomic``, ``top_fault_atomic_small``
     - Waits for the RTL fix. A STACK_PUSH whose node write fails is followed on the same line by
       FETCH_ADD, CAS, STACK_PUSH, FETCH_ADD and STACK_POP from the same core. The specification
       (Errors) has every operation that is decided behind a failing structure write complete
       MEM_ERROR with zero result words, and its result wait until that write is answered. The
       atomics decided before the fault is marked complete OK with their results instead, and with
       the home's write responses held their results leave before the failing write is answered
       (in Small the first FETCH_ADD completed 247 cycles before the failing push). The line that
       DESC_INVALIDATE writes back keeps every change of the later atomics in both builds, so no
       later decision is undone.
   * - ``top_random_all_s6_small``
     - A fault of the test's stimulus, not of the design. Every round is scored and the memory
       compare passes, but this seed issues DESC_INVALIDATE only once in the run (sync), so the
       reach check that every class is issued both sync and async fails. DESC_INVALIDATE is
       drawn with weight 1 of 72 and only in rounds without errors on shared structures. A larger
       weight would change the stimulus of every seed.
   * - ``top_random_lists_s2_small``
     - Fails in Verilator only, and on the test's stimulus, not on the design. Verilator draws
       other random numbers than the simulator, and in its run (``make coverage`` settings) every
       round is scored and compared, but the 11 POOL_PUSHes that return a buffer after a failed
       publish or a DEQ_PTR all run sync, so the reach check fails. Such a follow-up runs async
       only when its operation runs beside the core's next ones. The test passes in the simulator.

Weaknesses
----------

- The review of cases of the completion tracker, memory port slots, waiting-place holds and bulk
  sink write IDs (``doc/design_review.rst``, rows C, M, W and D) was worked through the documents
  only. Rows M2, W1 to W4 and D2 are open, and most of these rows have no test that makes the
  case (C3, C4, M2, W1 to W4, D1, D2). Row C1 is answered by row O12.
- A miss on a fully pinned descriptor cache set waits for the operations already running on the
  set, and those can wait on an initiator's memory, whose latency the specification does not
  bound. The assertion ``MissProgress_A`` gives a miss 50,000 cycles, so a longer hold of an
  initiator's memory would fire it with no fault at the home. ``top_grant_pile`` (eight rings in
  one set, the initiator's memory held) passes since held operations no longer pin their lines.
- ``top_graph_large`` needs two and a half to four hours in Verilator and runs into the coverage
  run's 2,400-second limit.
- The random tests were run in Verilator with the settings of ``make coverage`` on a loaded
  machine. All ten but ``top_random_lists_s2_small`` passed (630 to 1,620 s each), which failed
  only its reach check (above). ``top_random_all_s3`` passed once a fault of the model was fixed
  (a DEQ that failed on its destination), and ``top_random_all_s1`` passed in 1,339 s after a
  first run had stopped at the 2,400-second limit. The seeds 5 and 6 of both builds have not run in
  Verilator.
- Three reads that wait on overlapping writes fill a requester's read slots at the memory port, so
  its next, unrelated read waits behind them (row M2). Every access issues one cycle later than
  before the pick stage was added.
- The take limit at admission (half the ordering table for commands that take a buffer or a slot)
  is one count for all domains. Without quotas, an aggressor can hold every take entry, and a
  victim's enqueue then waits at admission (row T5).
- Order after a failing write (rows O6 to O9): completions made at the decision (EMPTY, FULL and
  list operations) are not doomed by an earlier failing write of their handle. A write that goes
  untracked because the tracker is full is not watched. A doomed read adds a read error record to
  the log. A failed write stays matchable for 64 cycles after its result leaves, so a decision
  that stalls longer can miss it (no directed test). An operation doomed by an earlier failing
  access completes MEM_ERROR, but its own line and memory changes stay, as the specification
  (Errors) now states, and a doomed ENQ's first phase still moves its payload. The tracker's ready
  FIFO waits at its head while the head waits for earlier writes of its handle, which was not
  measured under random memory latency. The queue manager's proofs tie the watch input to zero
  and inject no memory errors, and the queue manager bench skips its lost-wake check for a handle
  while an access of it is out.
- Between rounds, the random test's scoreboard takes the line of a handle faulted in the round
  from memory without its pool and ring order checks, and a pool faulted in a round is checked by
  its array alone (base, capacity and entries that the pool has held), because operations decided
  before the fault showed may have moved its top. An OK push lost on a faulted pool is therefore
  found only by ``top_fault_pool_push``. The scoreboard's search draws from the test's random
  state, so a change to the scoreboard shifts the stimulus of later rounds. The atomic sequencer
  was read to write its line again on a failed write, which could undo a later decision on that
  handle. ``top_fault_atomic`` found no such undo in either build, with later atomics decided both
  before and after the fault was marked, but it covers only the node write of STACK_PUSH and
  atomics from one core. The ordering table's pass-on retries the next waiting head of a list
  when a woken entry does not park, against the specification's rule that only heads whose need is
  met are retried, which costs retries and latency only.
- The scoreboard's search is looser than the specification (Errors) for operations decided behind
  a failing structure write. It still accepts EMPTY and FULL there, takes the failing write into
  account for only 64 cycles after its result, checks no result words of a MEM_ERROR, and lets
  each later operation either keep or drop its changes, where the specification keeps the changes
  of a prefix of them. Until the RTL follows the rule, a stricter search would fail the random
  tests. ``top_fault_atomic`` checks the rule for atomics by hand. A DEQ that fails on its
  destination leaves the command's whole length unchecked there, because its results do not name
  the element it took.
- While the bulk sink's error records wait for the register block, its responses wait in the
  memory port, and once the mover's response buffers are full the port's response channels stop
  for every requester until the log takes a record. This happens only in bursts of errors. The
  sink passes on at most one record every two cycles.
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
- Waiting places held for refused sources: a recorded core whose domain is held by its quota can
  keep other cores' first parks refused for up to 2,048 cycles, and in Small the record (16
  entries) is smaller than 60 producers, so entry into it is random.
- Within a domain, receives at a home are granted in the order of its FIFO, so a large graph copy
  holds back its own domain's later transfers there (the slowest 2,048-byte ENQ beside the copy of
  ``top_graph_large`` took 6,000 cycles). The whole rewrite finishes before the first chunk is
  granted.
- A stray length notice that matches a graph receive in every checked field (after its buffer
  grant, for the right buffer, with a total that fits) cannot be told from the real one and is
  taken, as the specification states. ENQ receives and DEQ expectations do not check ``total``, so
  a stray last DATA packet can end them early, and a stray packet in range is written.
- A chunk grant left over from before a reset that meets a new GRAPH_RECV in the same engine slot
  trips the assertion ``ChunkAfterNotice_A``. Without assertions the chunk would be sent from the
  new scratch area into the old buffer. No test makes this case.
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
  limit plus seven sink writes (assertion ``IdLeft_A``). Bursts of write errors make the sink's
  header stage wait while two or more records are queued.
- With two event places per core, bursts of watermark crossings drop events. Every drop is logged
  and counted in EVENT_DROPS.
- An event already waiting when its core's queue is disabled stays until the queue is enabled.
- Dequeues on one list queue of two or more elements run one memory round trip apart, and each
  held link read takes one of the descriptor cache's line-write windows meanwhile.
- The graph walk reads one object at a time, with its record and type words fetched one object
  ahead (about 64 cycles an object in ``graph_copy_many``), and
  clearing the scratch hash costs time in proportion to the scratch size on every copy that
  spills. The graph unit has no formal proof.
- The proofs are bounded except the admission table and quota proof: the credit proof of the mesh
  adapter to 24 cycles, the grant gap of admission to 16, the ordering table to 10 and the ring,
  pool and list proofs to 24 cycles.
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
  takes the first DATA header after a link reset one cycle earlier and reloads a slot's linger
  count on every pick. All mesh adapter, tracker and fault-order tests were rerun on it and pass.
  The draw script can pick lines of the proof-only lemma blocks in the RTL; such a row is run
  against its proof.
- Layout, equivalence of a routed netlist and the gate-level run of ``make pnr`` are not built.
