Code coverage
=============

We measure line and branch coverage of the RTL in Verilator, because the simulator that runs
``make test`` counts none. ``make coverage`` builds every testbench of ``dv/tests.list`` with
Verilator's line coverage, runs the tests on the same fixed seed as ``make test``, merges their
coverage files with ``verilator_coverage`` and reports the points that lie in ``rtl/`` per unit and
in total. The testbench, the macro models of ``syn/models`` and the reference model are not counted.

The target is 90% of the RTL's lines and 90% of its branches, and every cover point of the RTL hit
or listed below with the reason that no legal stimulus reaches it. ``make coverage`` fails when a
test fails in Verilator, when either figure is below 90%, or when a cover point of the RTL is
neither hit nor listed, and it prints the figures either way.

How the points are counted
--------------------------

Verilator places a line point on every block of statements and a branch point on every arm of an
``if``, ``case`` item and ``?:``. A branch point that was never taken, such as the ``else`` of an
``if`` that was always true, shows up as a missed branch even when every line ran. We count each
point once per source position. A point that sits in several instances, builds or testbenches is hit
when any of them hit it, so a FIFO that fills in one unit covers its full path for every unit.

Cover points (``cover property`` and the ``ALN_COVER`` macro) are collected with
``--coverage-user``. A cover point of the RTL is counted once by its place: a point of a design
module by module and name (``aln_order_wait.ReserveTaken_C``), and the full point of a common FIFO
by the module that places the FIFO, its instance and the name (``aln_order_track.u_order_fifo.Full_C``),
with generate indices left out. It is hit when any instance in any build or testbench hits it. A
FIFO placed only in a testbench, and the points of the testbenches and proof harnesses, are kept in
the per-testbench list but not counted.

The models are built with ``--coverage-per-instance``. Without it Verilator adds up the instances of
one module variant in a model into one record, and the record's path names none of them exactly
(``u_a*_fifo`` for the two address FIFOs of the memory port). The report places a FIFO's record by
walking its instance path through the module and instance names of ``rtl/``, ``dv/`` and ``formal/``.
A record that still names several places, as in a coverage file from a build without the option,
is not credited and is counted in the per-testbench list.

The summary gives the number of cover points of the RTL, how many were hit, and each one not hit
with whether it is listed below. A listed point that a test hits is reported and does not fail the
run. The report also fails when a listed point is no cover point of the RTL, and when the cover
point table of the test plan (Top-level test plan, Cover points of the RTL) misses a point of the
RTL or names one that does not exist. A run of a subset (``TESTS=a,b`` or ``COV_SET=unit``) prints
the points not hit of the models it built, and a point that it does not hit does not fail it.

=================================  ================================================================
Output (under ``build/coverage``)  Contents
=================================  ================================================================
``summary.txt``                    Per-unit table, total and the cover points not hit
``cover_benches.txt``              Cover points per testbench, every instance and build counted
``missed.txt``                     Every missed point as file, line, column, kind and arm
``annotate/``                      The RTL sources annotated by ``verilator_coverage``
``merged.dat``                     Merged coverage of every test, for ``verilator_coverage --rank``
``log/``                           One log per test
=================================  ================================================================

Tests and settings
------------------

``make coverage`` runs every unit test of ``dv/tests.list`` in both builds and every two-tile
top-level test of the Small build (``tb_top``), in the build that the list gives it, and it runs in
CI. The long tests run only in ``make test``: the ``perf_*`` tests and ``top_hot_queue`` measure
the targets of ``doc/targets.rst`` on 5 to 16 tiles, and the random tests (``top_random_all_*``,
``top_random_lists_*``) take 10 to 30 minutes each in Verilator. A top-level model takes about 20
processor minutes to build (1,190 processor seconds for ``tb_top`` and 1,298 for ``tb_top3`` in the
Small build, in the last full run of ``make coverage``), so the default set builds only one. The
top-level tests of the Large build are left out, and so are the two three-tile tests that are not
random (``top_grant_pile_small`` and ``top_stale_sources_small``). In that last run they hit no
line or branch of ``rtl/`` that the other tests of the set missed (checked from the per-test
coverage files), and they cost a model of their own. ``COV_SET=all`` adds them all, and
``COV_SET=unit`` runs the unit tests alone. Tests run with ``+verilator+seed+1`` from an all-zero
state.

The models are split into many small files (``--output-split``, no output groups), with one
simulation thread and loops unrolled only up to four iterations. The engine is kept as a module of
its own (``lint/coverage.vlt``) so that the tiles of a top-level testbench share its code. The
design and the bench's models, which run on every clock edge, are compiled with light C++
optimization (``-O1``, ``COV_OPT`` changes it). The code that runs once and the test program are
compiled without (``scripts/coverage_opt.mk``). The test program is one long coroutine per file
(the bench's initial block with every task of ``aln_tests_pkg`` inlined, 8.8 MB of C++ in
``tb_top``), and at ``-O1`` that file alone had not compiled after nine processor minutes. The
compiler cache (``ccache``) is used when it is installed, so the runtime files that every model
compiles are built once per run.

Builds and runs share the job slots. A slot goes first to a long run (the large graph copy and the
three-tile tests), then to a build, top-level models first, and then to the other runs, so the
tests of a model start as soon as it is built. As many slots as there are cores are used (``JOBS=N``
changes it), fewer when free memory is short: a compiler job takes up to about 1.5 GB and a
top-level run up to about 2 GB. A test that runs past 2,400 seconds (``TEST_TIMEOUT``) is stopped,
reported as ``TIMEOUT`` and fails the run, even when it is listed in ``dv/known_issues.list``, and
its coverage is not merged. Each build and test prints its wall and processor seconds.

``top_graph_large`` runs in a shorter form (``+first_copy``), which stops after the first of its
four copies. That copy already holds more live objects than the visited table (4,696 objects
against 4,096 in Large, 1,624 against 1,024 in Small) and writes 150,272 bytes (Large) or 51,968
bytes (Small) of output. Its worklist spills in Small, where the spill point of the list passes
1,400 records, and this was not checked in Large. The later copies walk the same graph again with
dirty lines and beside a payload stream, and the maintenance commands walk it without writing.
``top_graph_maint`` makes the maintenance walks and a flushing copy on a small graph. Whether the
later copies of the full form reach a line that no other test reaches has not been measured,
because the full form needs about 2 million cycles in Large, which takes hours in Verilator.

``TESTS=a,b`` runs a subset, which is useful to see what one test adds. ``verilator_coverage --rank
build/coverage/dat/*.dat`` ranks the tests by the points that only they hit.

Differences from the simulator
------------------------------

Verilator simulates two states, so the testbench had to avoid a few constructs.

* The common-cell testbenches declare their table of test shapes as a packed struct, because
  Verilator cannot take a parameter from an unpacked struct array.
* A task output must not be bound to a queue element (``data[0]``), because Verilator generates C++
  that cannot assign it. Such a call needs a plain variable.
* ``ENUMVALUE`` is waived, because the queue manager testbench clears structs that hold enums with
  ``'{default: '0}``.
* A part-select write that runs past the top of a vector (``wdata[i+:32]`` on 30 bits) leaves the
  bits above its width set, so random data is built in whole words and then truncated.
* Two nonblocking writes to one signal in the same time step can end with the first value, so a
  driver task drops its valid with a blocking write at the falling edge.
* Verilator keeps one set of locals for all concurrent calls of a task outside a class that
  contains a fork, so such a task must not be started once per core. The random test's core loop
  is therefore a method of an object made for each core. The same happens to a task whose event
  control names one of its arguments (``@(posedge drivers[tile].vif.rst_ni)``). Tests started once
  per tile therefore wait for the end of a reset with the driver's ``reset_release``, and the two
  accesses of ``sync_result_reset`` in the first cycle after a reset are made by two tasks without
  a fork.
* Tests start from zeros, not from the random state that ``make test`` uses. The testbenches still
  drop their resets at time zero with an edge, because a design that starts from random two-state
  values sees no edge from a reset that is low from the start. The top-level benches also leave
  their checks off until the first clock edge has passed, because the engine's reset synchronizer
  can start asserted, and then only that edge clears the engine.
* A delay in the bench that ends at the time of a clock edge can make Verilator drop that edge in
  the design. The completion tracker bench (``tb_order_track``) took up to five 1-unit steps after
  each falling edge on a half period of 5, and on a cycle with a decision the last step ended on
  the rising edge. The tracker then missed the take of that edge, and ``order_track_hold`` failed
  its first hold check. The bench now runs on a half period of 10. Every step after a falling edge
  must end before the next rising edge. A ten-cycle bench that waits five 1-unit steps after each
  falling edge of a half period of 5 counts 1 rising edge in Verilator 5.052 and 10 in the
  simulator, and 10 in both with four steps.
* ``$urandom`` draws other numbers than in the simulator, so stimulus that reaches a case only by
  chance can miss it or meet a corner that the simulator's runs never met. The queue manager bench
  made no failed link write in ``queue_mgr_list_link_error_small``, so it now fails the first link
  write of the late part of the run on purpose. In ``order_table_idle_held`` a held allocation met
  the idle check of handle 2 while a completed entry of that handle was still waiting for its
  result to be queued, because results of one handle can leave out of order. The table is right
  not to report idle then, and the bench now also waits until no completed entry of handle 2 is
  left before it makes such an allocation.

Exclusions
----------

None. Every line and branch point in ``rtl/`` counts.

Cover points that no test reaches
---------------------------------

The cover points below are not hit by any test, because no legal stimulus reaches them. Each
reason was worked out from the point's condition and the logic that drives the signals it names,
not proved. ``make coverage`` reads this table, and a point listed here that a test does hit is
reported in the summary.

================================================  ==============================================
Cover point                                       Reason
================================================  ==============================================
``aln_desc_miss_regs.u_miss_queue.Full_C``        The miss queue is as deep as the ordering table
                                                  (64 entries in Large, 16 in Small). It grows
                                                  only while every miss register (4 in Large, 2
                                                  in Small) serves a miss, because a free register
                                                  takes the head in the same cycle, and each of
                                                  those misses is an operation that holds its own
                                                  table entry outside the queue. A full queue
                                                  would need more operations than the table holds.
``aln_graph_hash.SlotHeld_C``                     A probe issues only while no other probe entry
                                                  has a read or an insert on its slot, and the
                                                  request register loads at most every other
                                                  cycle, so the hold that the next load sees is
                                                  current. Two entries are therefore never in the
                                                  read or insert state on one slot, and an entry
                                                  that inserts is never held.
``aln_graph_hash.u_requests.Full_C``              The request queue is as deep as the visited
                                                  table's reorder buffer (16 entries), and each
                                                  request keeps its own reorder entry until the
                                                  hash answers it. The queue grows only while both
                                                  fold stages behind it are held, so a full queue
                                                  would need 18 requests out.
``aln_graph_pack.u_out_reqs.Full_C``              A write request is cut only at a 256-byte
                                                  boundary of the output area and at the copy's
                                                  last word, and the next request leaves only once
                                                  every beat of the one before it has left, so the
                                                  beats of every queued request are still in the
                                                  beat FIFO. Eight queued requests would need at
                                                  least six whole bursts there (48 beats in Large,
                                                  96 in Small), and the beat FIFO holds four (32
                                                  and 64). A copy ends only once its writes are
                                                  answered, so two copies never share the queues.
``aln_graph_pack.u_out_beats.Full_C``             The scan hands a word on only while the beat
                                                  FIFO holds at most 22 beats in Large or 46 in
                                                  Small (10 and 18 below full). Behind the scan at
                                                  most 25 words are in flight: six lookup stages,
                                                  the 16-entry reorder buffer and three retire
                                                  stages of the visited table. They fill at most
                                                  8 beats in Large and 14 in Small with a partial
                                                  beat, so the FIFO peaks at 30 of 32 or 60 of 64
                                                  beats.
================================================  ==============================================

Results
-------

The last run is the ``make coverage`` of the final ``.ci/run`` of this round, on eight cores, a clean
clone and an empty HOME, which took 858 seconds. 355 tests passed and were merged. One listed
failure (``top_hot_memory_port_small``) and one failure that was listed after the run
(``top_port_hazard_release_small``, both in ``doc/known_issues.rst``) were not merged, and none
timed out. A "line" is one of Verilator's statement blocks. The tree of that run differs from this
one by documents and the known-issues list only.

===============  =============  ========  ===============  ========
Unit             Lines          %         Branches         %
===============  =============  ========  ===============  ========
common           52/52          100.0     91/92            98.9
mesh_adapter     79/84          94.0      206/212          97.2
core_fe          110/111        99.1      145/152          95.4
admission        112/112        100.0     204/204          100.0
order_table      191/198        96.5      277/280          98.9
desc_cache       135/139        97.1      284/294          96.6
atomic_seq       55/67          82.1      60/60            100.0
queue_mgr        140/142        98.6      205/208          98.6
payload_mover    166/169        98.2      307/310          99.0
graph_copy       188/195        96.4      397/412          96.4
cache_maint      15/16          93.8      23/24            95.8
mem_port         66/66          100.0     96/96            100.0
notify           58/58          100.0     102/102          100.0
regs             73/74          98.6      71/74            95.9
top              6/7            85.7      0/0              100.0
Total            1446/1490      97.0      2468/2520        97.9
===============  =============  ========  ===============  ========

Both totals reach 90%, and no point is excluded. The atomic sequencer is below 90% of lines on its
own, as it was in the previous round's run with every top-level test of both builds. Its missed
lines are listed in ``build/coverage/missed.txt`` and were not traced on this tree.

The RTL has 166 cover points, counted once by their place. In that run 161 of them were hit and the 5
others are listed above with their reasons, so the run's cover point gate passed. The tests added for the
cover points (``order_track_fill``, ``atomic_seq_mem_stall``, ``graph_copy_drop_at_finish``,
``mem_port_write_order_fill``, ``payload_mover_share_held``, ``mover_grant_graph_late_notice``,
``order_wait_w6`` and a case of ``core_fe``) each hit their points in both builds. ``graph_copy_many_write_stall`` and
``graph_copy_hash_write_stall`` hold the graph copy's writes in windows of 150 cycles in every 600.
They hit no new point, and the beat, request and hash request FIFOs of the graph copy stayed short
of full in them, as in two more such runs (all writes with short windows, and the large graph with
windows of 60 cycles) that were not kept. The CI run's file has no points per instance, so nine of its FIFO records
name several places and are not credited there, and the unit runs credit those FIFOs again. Every
top-level point is credited from the CI run alone. ``make coverage`` has not been run in full with
these changes, so its cover point gate has not run on a whole set of tests.
