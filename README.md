# Alnilam-NMA

Alnilam-NMA is a per-tile near-memory messaging and synchronization engine for tile-based
many-core processors. One instance sits beside the memory slice of every tile. It runs atomic
operations on software-defined counters, semaphores, stacks and list queues, hardware-managed ring
and linked-list queues with payload transfer, buffer pools, object-graph copy and L2 maintenance,
for the local cores and for cores on other tiles, with weighted fair admission and per-domain
protection.

```
      cores (AXI4, 64-bit)                                     mesh (3 credit classes)
            |                                                          |
      +-----v------+      commands, per-core credits       +-----------v--------+
      |  core_fe   |-------------------------------------->|    mesh_adapter    |
      |            |<--------------------------------------|  link and loopback |
      +--+------+--+      results                          +---+------------+---+
         |      |                                              |            |
   +-----v--+ +-v----+                                  +------v-----+ +----v----------+
   | notify | | regs |                                  | admission  | | payload_mover |
   +--------+ +------+                                  +------+-----+ +----+----------+
                                                               |            |
                                                       +-------v------+     |
                                                       | order_table  |<----+
                                                       +-------+------+
                                                               |
                                                       +-------v------+
                                                       |  desc_cache  |
                                                       +-------+------+
                   +-------------------+-----------------------+----------------+
                   |                   |                       |                |
            +------v-----+      +------v-----+          +------v-----+   +------v------+
            | atomic_seq |      | queue_mgr  |          | graph_copy |   | cache_maint |--> L2
            +------+-----+      +------+-----+          +------+-----+   +-------------+
                   +-------------------+-----------------------+--> mem_port --> AXI4 memory
```

## Features

- Compositional atomics: FETCH_ADD, CAS, bounded semaphores, linked stacks and list queues.
- Ring and linked-list queues with 4-byte to 4-KB payload elements, synchronous and asynchronous
  remote enqueue and dequeue, pointer-only and ownership operations, embedded and standalone buffer
  pools with a cached pool top, watermarks, and bounded wait lists whose freed places go to
  refused sources in turn.
- Per-handle ordering with a forwarded descriptor line, so operations on one hot queue pipeline.
- A 4-way write-back descriptor cache with flush and invalidate, and fault containment.
- Grant-before-data payload transfer, with the grant budget split among domains by weight, a
  byte-deficit weighted pick, DATA of different domains interleaved per packet, and every DATA
  packet checked against its transfer, so a stray packet is dropped and logged, never written.
- Graph copy through a software-defined type table, with pointer rewrite, cycles and shared objects,
  a visited table that spills to a hash in memory, a worklist that spills to memory, and outputs up
  to 256 KB that move in chunks of at most 512 bytes under the domain's share of the grant budget.
- Range and per-object L2 writeback and invalidate.
- Admission with one entry per source core, domain windows and rights, weighted round-robin over
  domains, a flat round-robin over sources, per-domain quotas, weighted parts of the ordering table
  for domains whose commands wait for room, and a per-domain limit on the entries that commands
  taking a buffer or a ring slot may hold.
- Per-core completion queues with count and timeout interrupt coalescing and bounded write
  retries, an error log whose records name the core, opcode and address of every logged error
  (payload writes included), and per-domain counters.
- Write-completion tracking, so an operation that only waits for write responses leaves the
  ordering table, and one rule for every operation decided behind a failing structure write: it
  completes MEM_ERROR, and its result never leaves before that write is answered.

Two builds have every feature:

| parameter | Large | Small |
|---|---|---|
| memory port and flit width | 256 bits | 128 bits |
| operations in flight | 64 | 16 |
| outstanding reads | 32 | 8 |
| descriptor cache lines | 256 | 64 |
| protection domains | 16 | 4 |
| visited table entries | 4,096 | 1,024 |

## Using it

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`, and the
register header for software `include/aln_nma_regs.h`. RTL file lists are `rtl/aln_large.f` and
`rtl/aln_small.f`.

The test command, which CI runs (`.ci/run`, after it has installed the tools), is:

```
make lint elab test coverage formal mutants
```

| target | what it runs |
|---|---|
| `make lint` | Verilator and slang on both builds, the Verible format check, and a yosys check on both builds that no register but the first flop of its synchronizer takes `mesh_link_up_i` |
| `make elab` | synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit and top-level test in `dv/tests.list` in the simulator, each from a random start state of the design under test |
| `make test-full` | the rows of `dv/tests_full.list`: fair sharing at the full workload of 1,000 ENQs a core, hours a row, and the aggressor workload with 40 draws of the hop latencies per build (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` in Verilator from the unit tests of both builds and the two-tile top-level tests of the Small build but the long ones, 90% of each required, and every cover point of the RTL hit or listed with a reason (`doc/coverage.rst`) |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make mutants` | the mutation table `dv/mutants.tsv` |
| `make model` | the Murphi models in `model/` (outside CI) |
| `make synth` | full-size synthesis for ASAP7 (outside CI) |
| `make pnr` | synthesis, layout and equivalence of the units in `PNR_UNITS`, one at a time (outside CI) |
| `make gate` | the synthesized Small netlist in the simulator: reset from unknown values and one top-level test (outside CI) |
| `make area` | cells, flip-flops and area per unit (outside CI) |

The tools that run each step, and their versions, are listed in `tools/README.rst`.

The final `.ci/run` of this round, on eight cores with a clean clone of `2942045` and an empty HOME,
took 5,953 s: `make test` 4,328 s (518 tests passed), `make coverage` 858 s, `make formal` 496 s,
`make mutants` 143 s (122 killed, none survived), `make lint` 124 s and `make elab` 4 s. Its
coverage step failed on `top_port_hazard_release_small`, which was then listed in
`dv/known_issues.list`, and `.ci/run` was not run again with that list. CI must finish within 100
minutes on two cores, which it did not when that was last measured, on an earlier round's tree
(`doc/known_issues.rst`), and it was not measured on this tree.

## Measured results

Targets are the requirements' figures. Each result names the test, run by `make test`, or the make
target that measured it. The payload figures come from runs of those tests with the simulator's
seeds 1 to 12 on earlier trees of this round and from `make test` on this tree, the aggressor
figures from `make test` on this tree and from hop-latency draws on an earlier tree
(`doc/targets.rst`), the full fair-sharing workload from `make test-full`, and the other figures of
`make test` from the final run of `.ci/run` of this round, each test from a random start state.
The fair-sharing rows of `make test` run a reduced workload.

| target | required | measured | by |
|---|---|---|---|
| hot queue, Large and Small | at most 8 cycles per enqueue | 7.0 (Large), 7.4 (Small) | `perf_hot_queue`, `perf_hot_queue_small` |
| fair sharing, Large, 1, 4 and 15 producer tiles, 4, 128 and 2,048 bytes | Jain's index at least 0.99 | full workload: 0.9998 or more at 1 and 4 tiles, 15 tiles not measured; reduced workload (280, 72 and 19 ENQs a core at 1, 4 and 15 tiles): 0.9985 or more | `perf_fair_full_t1_*`, `perf_fair_full_t4_*` (`make test-full`); `perf_fair_t*` |
| fair sharing, Small, 1, 4 and 15 producer tiles, 128 bytes | Jain's index at least 0.99 | full workload: 0.9977 (1 tile), 0.9999 (4 tiles), 15 tiles not measured; reduced workload: 0.9981, 0.9999 and 0.9990 | `perf_fair_full_t*_128_small` (`make test-full`); `perf_fair_t*_128_small` |
| weighted shares 1:2:4:8 | within 5% | within 1.0% (Large), 0.5% (Small) | `perf_isolation_weights`, `_small` |
| aggressor against victim p99 | at most 1.2 times solo | missed: up to 1.283 times (Large) and 1.260 times (Small) in runs of the workload with hop latencies drawn in another way and 23.7 aggressor bytes per cycle; 1.094 (Large) and 0.984 (Small) in `make test` on this tree; at most 1.156 in Large over hop draws 1 to 9 on the tree before the scheduler's wait for older wakes (`doc/targets.rst`) | `perf_isolation_aggressor`, `_small`; `perf_isolation_aggressor_h*` (`make test-full`) |
| payload rate | at least 85% of the link | 91.3% (Large) and 88.6% (Small) in `make test` on this tree; 91.2% or more in Large over seeds 1 to 12 with the memory port's busy mask, and 88.5% or more in Small over seeds 1 to 12 before it | `perf_payload`, `perf_payload_small` |
| clock, slow corner, Large | 1,739 ps | missed by 123 ps (layout estimate of the flat synthesis under the port budgets, 1,215,646 cells); every unit laid out alone meets it (`make pnr`) | `make synth` |
| line and branch coverage | 90% | 97.0% of lines, 97.9% of branches (unit tests of both builds and top-level tests of the Small build, `doc/coverage.rst`) | `make coverage` |
| cover points of the RTL | every one hit or listed with a reason | 161 of 166 hit, 5 listed with a reason | `make coverage` |

## Status

Every feature of the requirements has RTL in the top, and every test of `dv/tests.list` passes in
`make test`. This tree is not release 1.0. The clock of the whole design is missed (`make synth`,
above), the aggressor target is missed in runs with other hop-latency draws, the 15-tile fair-sharing
rows of the full workload were not measured, four links between units are covered by no pair of
unit budgets, and CI took longer than 100 minutes on two cores when that was last measured
(`doc/known_issues.rst`).

`make pnr` lays out the units one at a time from `pnr/config.mk` and `pnr/aln_unit.sdc` at 575 MHz
with the WC and BC corners, each timed in its own mode, each unit at the Large size when it fits
under 40,000 cells, else at the Small or the reduced (`ALN_TINY`) size, else by its parts, and
proves each routed netlist equal to its RTL. The checks are that every net is routed, the router
reports no DRC violation, setup and hold slack are not negative at WC and BC, and the routed
netlist is proved equal to its RTL. The port budgets of `pnr/aln_unit.sdc` add up to 1.05 periods
on every link between two units, with a driving cell and a load on every port (`syn/README.rst`,
Port budgets), but four links that join two paths through their units are timed only by the flat
synthesis. All 25 layouts of `PNR_UNITS` pass on this tree (`syn/README.rst`, Layout). The
ordering table, queue manager, payload mover and graph copy as wholes, and some of their parts,
were not laid out. `make gate` passed on this tree (reset from unknown register values and `top_remote_sync` on the Small netlist, whose synthesis meets the clock by 2 ps by its estimate).

Known issues, missed targets and weaknesses are listed in `doc/known_issues.rst`. The tools and
their versions are in `tools/README.rst`.
