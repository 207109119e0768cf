# Alnilam-NMA

Alnilam-NMA is a per-tile near-memory messaging and synchronization engine for tile-based
many-core processors. One instance sits beside the memory slice of every tile. It runs atomic
operations on software-defined counters, semaphores, stacks and list queues, hardware-managed ring
queues with payload transfer, buffer pools, object-graph copy and L2 maintenance, for the local
cores and for cores on other tiles, with weighted fair admission and per-domain protection.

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
- Ring queues with 4-byte to 4-KB payload elements, synchronous and asynchronous remote enqueue and
  dequeue, pointer-only and ownership operations, embedded and standalone buffer pools,
  watermarks, and bounded wait lists.
- Per-handle ordering with a forwarded descriptor line, so operations on one hot queue pipeline.
- A 4-way write-back descriptor cache with flush and invalidate, and fault containment.
- Grant-before-data payload transfer paced by a byte budget and weighted round-robin over domains.
- Graph copy through a software-defined type table, with pointer rewrite, cycles and shared objects.
- Range and per-object L2 writeback and invalidate.
- Admission with one entry per source core, domain windows and rights, weighted round-robin over
  domains, a flat round-robin over sources, and per-domain quotas.
- Completion queues with count and timeout interrupt coalescing, an error log and per-domain
  counters.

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

The test command, which CI runs, is:

```
make lint elab test mutants
```

The proofs (`make formal`) and line and branch coverage (`make coverage`) run before a release
and are left out of CI until every feature is tested at the top level.

| target | what it runs |
|---|---|
| `make lint` | Verilator and slang on both builds, and the Verible format check |
| `make elab` | synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit and top-level test in `dv/tests.list` in the simulator |
| `make coverage` | line and branch coverage of `rtl/` in Verilator, from every test but the target tests |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make model` | the Murphi models in `model/` (outside CI) |
| `make mutants` | the mutation table `dv/mutants.tsv` |
| `make synth` | full-size synthesis for ASAP7 (outside CI) |

The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Targets are the requirements' figures. Each result names the test, run by `make test`, or the make
target that measured it.

| target | required | measured | by |
|---|---|---|---|
| hot queue, Large | at most 8 cycles per enqueue | 7.0 cycles | `perf_hot_queue` |
| hot queue, Small | at most 8 cycles per enqueue | 10.8 cycles (missed) | `perf_hot_queue_small` |
| fair sharing, Large, 1 and 4 producer tiles | Jain's index at least 0.99 | 0.9999 or more | `perf_fair_t1_*`, `perf_fair_t4_*` |
| fair sharing, 15 producer tiles | Jain's index at least 0.99 | not measured (listed issue) | `perf_fair_t15_*` |
| weighted shares 1:2:4:8 | within 5% | within 0.1% | `perf_isolation_weights` |
| aggressor against victim p99 | at most 1.2 times solo | 2.54 times (missed) | `perf_isolation_aggressor` |
| payload rate, Large | at least 85% of the link | 72.8% (missed) | `perf_payload` |
| clock, slow corner | 1,739 ps | +17 ps slack, 884,837 cells | `make synth` |
| line and branch coverage | 90% | 95.1% lines, 97.0% branches | `make coverage` |

## Status

Every feature of the requirements has RTL in the top. The in-memory spill of the graph copy's
visited table and worklist is not built yet, and a larger graph ends GRAPH_SPACE. Layout
(`make pnr`) is not built. Known issues, missed targets and failing tests are listed in
`doc/known_issues.rst`.
