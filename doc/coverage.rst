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

Every unit and ``top_*`` test of ``dv/tests.list`` runs, in the build that the list gives it. The
``perf_*`` tests and ``top_hot_queue`` are left out. They measure the targets of
``doc/targets.rst`` on 5 to 16 tiles, add little coverage and would take most of the time budget.
Tests run with ``+verilator+seed+1`` from an all-zero state.

The models are built without C++ optimization (``-O0``) and with loops unrolled only up to four
iterations, and the engine is kept as a module of its own (``lint/coverage.vlt``) so that the tiles
of a top-level testbench share its code. A top-level model then takes about three minutes to build
on three cores instead of twenty, and a top-level test about 45 seconds to run. Up to three jobs run
at once (``JOBS=N`` changes it), fewer when free memory is short, since verilating a top-level model
takes about 2.5 GB.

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
* Tests start from zeros, not from the random state that ``make test`` uses. In a two-state start the
  reset is already low at time zero, so no reset edge occurs and the registers keep their random
  values until the first clock edge, where the reset checks of the L2 model fire. The four-state
  simulator sees an edge from X to 0 and resets the registers at once.

Exclusions
----------

None. Every point in ``rtl/`` counts.

Results
-------

The last ``make coverage`` ran the test list of this round's tree before its last two fixes, in 69
minutes with three jobs, and failed. 215 tests passed in Verilator and were merged. It failed on:

* the two mesh adapter unit testbenches, which did not build in Verilator (a cast followed by a
  field select, since rewritten), so their eight tests did not run;
* ``top_pool_wait_limit`` of both builds, which fails in the simulator too and is listed
  (``doc/known_issues.rst``);
* ``top_graph_large`` of both builds, which ran into the 1,200-second limit;
* ``mover_grant_graph`` of both builds, which passes in the simulator but failed its check on a
  grant past the domain's share in Verilator ("domain 1 granted 512 bytes with 512 out, share
  546"). It has not been traced.

The ten random tests and ``top_fault_cases`` of both builds failed as listed. The figures below are
those of the 215 tests that passed, so the mesh adapter is covered only through the top-level tests.
A "line" is one of Verilator's statement blocks.

===============  =============  ========  ===============  ========
Unit             Lines          %         Branches         %
===============  =============  ========  ===============  ========
common           46/46          100.0     87/88            98.9
mesh_adapter     73/82          89.0      193/208          92.8
core_fe          101/106        95.3      136/144          94.4
admission        83/83          100.0     160/160          100.0
order_table      138/142        97.2      212/216          98.1
desc_cache       132/136        97.1      278/288          96.5
atomic_seq       48/61          78.7      56/56            100.0
queue_mgr        117/122        95.9      151/152          99.3
payload_mover    159/162        98.1      302/304          99.3
graph_copy       194/201        96.5      401/416          96.4
cache_maint      17/18          94.4      25/26            96.2
mem_port         60/60          100.0     88/88            100.0
notify           43/43          100.0     89/90            98.9
regs             74/75          98.7      73/76            96.1
top              5/6            83.3      0/0              100.0
Total            1290/1343      96.1      2251/2312        97.4
===============  =============  ========  ===============  ========

Both totals reach 90%, and no point is excluded. The mesh adapter and the atomic sequencer are below
90% of lines on their own. Of 252 cover points, 188 were hit. Of the 64 not hit, 25 are FIFO-full
points of units whose neighbours never back up in these tests, even in ``top_backpressure``, which
slows every port model at once (the core front end's launch and completion FIFOs, the memory port's
write order FIFO, the mover's grant output and sink decision FIFOs, the graph copy's output
FIFOs). The others include the graph copy's spill, refill, hash slot and queue points at the top
level (``top_graph_large`` did not finish in Verilator), the sink's two- and three-record queue
points (errors never met in one cycle at the top), the mover's held domain share and stray length
notice, the waiting-place reservation points at the top level, the tracker full, and the queue
manager's maintenance move wait. Why the last four groups are not reached has not been traced.
``build/coverage/summary.txt`` lists all of them by name.
