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

``make coverage`` ran 128 tests (every test but the target tests and ``top_hot_queue``) in 14
minutes with four jobs. 126 passed and the two listed runs of ``top_reset_first_cycle`` failed in
Verilator (see the known issues). A "line" is one of Verilator's statement blocks.

===============  =============  ========  ===============  ========
Unit             Lines          %         Branches         %
===============  =============  ========  ===============  ========
common           43/43          100.0     82/82            100.0
mesh_adapter     71/83          85.5      179/194          92.3
core_fe          98/103         95.1      136/144          94.4
admission        80/80          100.0     140/140          100.0
order_table      112/116        96.6      162/164          98.8
desc_cache       139/141        98.6      270/280          96.4
atomic_seq       50/63          79.4      56/56            100.0
queue_mgr        79/84          94.0      107/108          99.1
payload_mover    95/97          97.9      205/208          98.6
graph_copy       87/93          93.5      215/226          95.1
cache_maint      17/18          94.4      25/26            96.2
mem_port         38/38          100.0     92/92            100.0
notify           21/21          100.0     49/50            98.0
regs             70/71          98.6      73/76            96.1
top              5/6            83.3      0/0              100.0
Total            1005/1057      95.1      1791/1846        97.0
===============  =============  ========  ===============  ========

Both totals reach 90%, and no point is excluded. The mesh adapter and the atomic sequencer are below
90% of lines on their own. Of 161 testbench cover points, 96 were hit.
