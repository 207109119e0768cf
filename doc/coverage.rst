Code coverage
=============

We measure line and branch coverage of the RTL in Verilator, because the simulator that runs
``make test`` counts none. ``make coverage`` builds every testbench of ``dv/tests.list`` with
Verilator's line coverage, runs the tests on the same fixed seed as ``make test``, merges their
coverage files with ``verilator_coverage`` and reports the points that lie in ``rtl/`` per unit and
in total. The testbench, the macro models of ``syn/models`` and the reference model are not counted.

The target is 90% of the RTL's lines and 90% of its branches. ``make coverage`` fails when a test
fails in Verilator or either figure is below 90%, and it prints the figures either way.

How the points are counted
--------------------------

Verilator places a line point on every block of statements and a branch point on every arm of an
``if``, ``case`` item and ``?:``. A branch point that was never taken, such as the ``else`` of an
``if`` that was always true, shows up as a missed branch even when every line ran. We count each
point once per source position. A point that sits in several instances, builds or testbenches is hit
when any of them hit it, so a FIFO that fills in one unit covers its full path for every unit.

Cover points (``cover property`` and the ``ALN_COVER`` macro in the RTL and the testbench) are
collected with ``--coverage-user`` and listed with the missed ones by name. They do not gate the
target.

=================================  ================================================================
Output (under ``build/coverage``)  Contents
=================================  ================================================================
``summary.txt``                    Per-unit table, total and the cover points not hit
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
  is therefore a method of an object made for each core.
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

None. Every point in ``rtl/`` counts.

Results
-------

The last run is the ``make coverage`` of one ``.ci/run`` on this tree, on eight cores, which took
814 seconds and about 5,600 processor seconds. 295 tests passed and were merged, and
``mesh_adapter_cut_data_small`` failed in Verilator (``doc/known_issues.rst``); it has been listed
since, and ``make coverage`` was not run again. No test timed out. A "line" is one of Verilator's statement
blocks.

===============  =============  ========  ===============  ========
Unit             Lines          %         Branches         %
===============  =============  ========  ===============  ========
common           51/51          100.0     89/90            98.9
mesh_adapter     77/82          93.9      224/230          97.4
core_fe          99/104         95.2      134/142          94.4
admission        100/100        100.0     180/180          100.0
order_table      168/172        97.7      252/254          99.2
desc_cache       135/139        97.1      284/294          96.6
atomic_seq       49/61          80.3      58/58            100.0
queue_mgr        131/136        96.3      207/208          99.5
payload_mover    166/169        98.2      307/310          99.0
graph_copy       188/195        96.4      396/412          96.1
cache_maint      15/16          93.8      23/24            95.8
mem_port         66/66          100.0     94/94            100.0
notify           43/43          100.0     89/90            98.9
regs             74/75          98.7      73/76            96.1
top              5/6            83.3      0/0              100.0
Total            1367/1415      96.6      2410/2462        97.9
===============  =============  ========  ===============  ========

Both totals reach 90%, and no point is excluded. The atomic sequencer is below 90% of lines on its
own, as it was in the previous round's run with every top-level test of both builds. Its missed
lines are listed in ``build/coverage/missed.txt`` and were not traced on this tree.

Cover points are counted per testbench, so a point of a unit counts once in its unit bench and once
in each top-level bench. 344 of 593 were hit. The points not hit are listed by name in
``build/coverage/summary.txt``. They were not checked one by one against the cover points of
``doc/testplan.rst`` on this tree, and many of them are hit in another bench (for example FIFO-full
points of a unit that its own bench fills but the top-level bench does not). Which of them no legal
stimulus reaches was not worked out.
