Target measurements
-------------------

The four targets of the requirements are measured at the top level by ``dv/tb/tb_perf.sv`` with the
programs of ``dv/tests/aln_perf_pkg.sv``. Every tile runs a real engine, tile 0 is the home of the
structures under test, and the remote tiles carry the producers. Memory answers after a fixed 100
cycles, the mesh adds a random hop latency of 1 to 12 cycles, and the models apply no random
backpressure, so the figures belong to the engine and not to a throttled model. Each test prints one
line per target in the form ``target <name>: <figure> <unit> (target <op> <limit>) PASS`` and
reports a miss with ``$error``. A test that cannot produce its figure (a command that never
completes, a count that does not add up, too few grants for one window) fails as well. A run that
stops making progress fails early: once no RESULT or DATA packet has reached the home and no
consumer has taken an element for 100,000 cycles, longer than a producer's wait budget, every wait
of the test gives up. The watchdog fails a run that hangs in any other way.

We observe the home from outside the engine. A monitor on the home tile's mesh port reassembles the
packets leaving it and records each RESULT (destination core, opcode, status, cycle), which marks the
completion of one remote command. A second monitor on the mesh model's port into the home records
the header of each DATA packet (bytes, destination address, cycle) and counts bulk flits. The
privileged page gives the per-domain grant and admission wait counters.

Every test programs the same window table on every tile (one window per domain over the whole
address space with every right), the core domains, the domain weights and quotas, and a
GRANT_BUDGET of 160 flits of payload (5,120 bytes in Large, 2,560 in Small), which is about the
bandwidth-delay product of one grant round trip with 100-cycle memory.

=========================  ==============  ========================================================
Test                       Top, build      Workload
=========================  ==============  ========================================================
perf_hot_queue             16 tiles, both  Cores 0 to 3 of 15 remote tiles launch async ENQ_PTR on
                                           one pointer-only ring at the home, eight tags each. The
                                           ring is made resident by an empty DEQ_PTR first and is
                                           twice the total count, so it never fills.
perf_fair_t<N>_<bytes>     2, 5, 16 tiles  The scalability workload of "Near-Memory Acceleration of
                                           Inter-Process Communication on Tile-Based Many-Core
                                           Architectures", Section 4.6.3.2, at 4, 128 and 2,048
                                           bytes, one test per tile count (1, 4, 15) and size.
                                           Cores 0 to 3 of each remote tile run sync ENQs into one
                                           payload ring, and four home cores dequeue with DEQ_PTR
                                           and return the buffer with POOL_PUSH. Small runs 1, 4
                                           and 15 tiles at 128 bytes.
perf_isolation_weights     5 tiles, both   Core *c* of every remote tile is in domain *c* mod 4,
                                           so every tile holds all four domains. Weights 1:2:4:8,
                                           no quotas. All 32 cores flood async ENQ_PTR on one ring.
perf_isolation_aggressor   5 tiles, both   Core 0 of every remote tile is the victim (domain 1,
                                           sync 128-byte ENQs), cores 1 to 7 are the aggressor
                                           (domain 2) and cores 1 to 3 flood async 2,048-byte ENQs
                                           on a second ring. Equal weights, the aggressor's quota
                                           is a quarter of the ordering table. Each ring has its
                                           own home consumers in a domain of their own, cores 4
                                           and 5 in domain 0 for the victims' ring and cores 1 to
                                           3 in domain 3 for the aggressor's.
perf_payload               5 tiles, both   Cores 0 to 3 of four remote tiles run sync 2,048-byte
                                           ENQs into one payload ring, drained by four home
                                           consumers.
=========================  ==============  ========================================================

The home consumers keep four chains each (DEQ_PTR then POOL_PUSH of the element's buffer, on their
own async tags), so that the pool never limits the producers for long. Producers wait for a buffer
when the pool runs dry (wait budget 0xffff, wait bound 255). With many producers more enqueues can
wait than the ordering table lets wait, and the surplus completes EMPTY as the Waiting rules of
the specification say. The fairness and payload producers therefore retry an ENQ that completes EMPTY
or FULL, as software would, and the tests print how many retries it took. In every other test, and for
any other status, a producer command that does not complete OK fails the test.

Hot queue
~~~~~~~~~

The figure is the number of cycles per ENQ_PTR completion at the home. We take the RESULTs for
ENQ_PTR that leave the home and measure the cycles between the completion at 10% of the total and
the one at 90%, divided by the completions in between. The ramp at the start and the drain at the
end are left out. The target is at most 8 cycles per enqueue. The run also checks that every
enqueue completed OK and that the count of RESULTs equals the commands launched.

Fair sharing
~~~~~~~~~~~~

A grant is the RESULT of one producer ENQ with status OK leaving the home, in the order of the
RESULTs. A retried ENQ counts once, when it succeeds. The
per-domain grant counter cannot tell cores apart, so it is not used here. We keep the grants up to
the moment the first producer has received its last completion, because after that not every
producer is competing. The other producers then stop after the command they have open, so a run
that starves some producers still ends soon after its span. Over every run of 1,000 consecutive grants in that span (a sliding window,
one window per grant) we compute Jain's index across the producer cores,
``J = (sum x)^2 / (n * sum x^2)``, where *x* is a core's grants in the window and *n* counts every
producer, including cores with no grant in the window. The figure is the lowest index over all
windows, and the target is at least 0.99. The consumers' own operations are not counted, because
each element costs them two operations.

The workload of the thesis is 1,000 ENQs per core, and ``make test-full`` runs it: the twelve rows
of ``dv/tests_full.list`` (``perf_fair_full_t<N>_<bytes>``, the same tile counts, sizes and builds
as above) with ``+per_core=1000``. They are outside CI because a row takes hours in the simulator.
At 15 tiles and 2,048 bytes a row runs for about 4 million cycles, and two 16-tile runs at once
need more memory than a 24 GB machine shared with other jobs gives (one was stopped with exit 137),
so the 16-tile rows are best run one at a time. The producers still stop after their open command
once the first one is done, so in a full row the others end a command or so short of 1,000.

The rows of ``make test`` measure a reduced workload. To keep them within a few minutes the test
scales the count per core down while the window stays 1,000 grants. The count is chosen so that
every run still holds at least one full window before the first producer finishes, and the test
fails when it does not. With *n* producers served in turn the first one finishes after about *n*
times the count less one grants, so the counts are 280 for 4 producers, 72 for 16 and 19 for 60.
A reduced row therefore holds about 1,100 grants, some 50 to 140 overlapping windows of one run,
all taken in the ramp from an empty queue.

=====================  ==============  =====================  ================================
Rows                   ENQs per core   Share of the workload  Grants in the measured span
=====================  ==============  =====================  ================================
``perf_fair_t1_*``     280             28%                    about 1,120
``perf_fair_t4_*``     72              7.2%                   about 1,140
``perf_fair_t15_*``    19              1.9%                   about 1,050
=====================  ==============  =====================  ================================

A figure of these rows is quoted with its reduction. The rows of ``make test-full`` at 1 and 4 tiles
gave the figures below. The four 16-tile rows take several hours each and had not finished, so the
15-tile figure of the full workload is not measured yet (``doc/known_issues.rst``).

=================================  ===============  ========  =================
Row of ``make test-full``          Lowest index     Windows   Cycles
=================================  ===============  ========  =================
``perf_fair_full_t1_4``            1.0000           2,997     530,988
``perf_fair_full_t1_128``          1.0000           2,998     537,820
``perf_fair_full_t1_2048``         1.0000           2,998     654,108
``perf_fair_full_t4_4``            0.9998           14,975    909,043
``perf_fair_full_t4_128``          0.9999           14,979    910,020
``perf_fair_full_t4_2048``         0.9998           14,962    1,156,931
``perf_fair_full_t1_128_small``    0.9977           2,804     607,676
``perf_fair_full_t4_128_small``    0.9999           14,969    961,283
=================================  ===============  ========  =================

Isolation
~~~~~~~~~

The weighted-share figure uses the per-domain grant counters at the home, read through the
privileged page after 500 warm-up completions and again 3,000 completions later. Each domain's
share of the grants in between is compared with its weight share (1/15, 2/15, 4/15 and 8/15), and
the figure is the relative deviation, at most 0.05 in either direction. The share is only
meaningful while every domain has a command waiting, so the test also reads the admission wait
counters over the same span and fails when a domain waited in less than 90% of the cycles.

The aggressor figure compares the victim's 99th-percentile latency with and without the aggressor.
A victim latency runs from the core's LAUNCH write to the return of its held SYNC_STATUS read. Each
victim core first runs its ENQs alone (100 each, ``+per_core``, so 400 samples on four tiles), then
the aggressor starts, and once 64 DATA packets have reached the home the victims run the same count
again. The 99th percentile is the sample at rank ``ceil(0.99 * n)``, and the figure is the loaded
value divided by the solo value, at most 1.2. A run with fewer than 100 samples fails, because its
99th percentile would be its largest sample. The count is not lowered to save time, because at
50 ENQs a core the loaded run was short enough to miss much of the aggressor's effect. The
test also prints the aggressor's payload bytes per cycle into the home during the loaded run, to
show that it was flooding.

The two rings' consumers used to share domain 3. Under the flood the victims' ring then fell up to
256 elements behind its consumers, its pool ran dry and 60 of the 400 loaded victim enqueues
parked for a buffer (649 of the 1,444 cycles of the slowest ones), so the figure measured how the
consumers shared one domain's admission turns and not how the engine isolates the victims. With a
domain for each ring's consumers, in both runs, no victim enqueue parks and the figure measures
the engine.

The aggressor figure depends on the random hop latencies. With ``+hop_seed=N`` the mesh model
draws them from a stream of their own, so a draw does not move with the simulator's seed or with
the other random draws of the testbench. ``dv/tests_full.list`` runs the workload with draws 1 to
40 in each build (``perf_isolation_aggressor_h01`` to ``_h40`` and the same rows for Small, run by
``make test-full``). With the memory port's busy mask, on the
tree before the scheduler's wait for older wakes, draws 1 to 9 gave 1.027 to 1.156 in Large (worst
draw 2, p99 622 cycles solo and 719 loaded). Before that mask, draws 1 to 6 gave 1.032 to 1.121 in
Large and draws 1 to 3 gave 0.865 to 0.887 in Small. In every one of these runs the aggressor
delivered 15.9 to 16.0 payload bytes per cycle into the home in Large and 7.8 in Small. The rows
were not run on this tree, whose only figure is that of ``make test`` (Measured results in the
README).

The target is still listed as missed. Runs of the same workload in which the hop latencies were
drawn in another way held the home at 23.7 payload bytes per cycle, where every row above holds
it at its share of the grant budget, about 16 bytes per cycle in Large and 7.8 in Small. With the
memory port's busy mask those runs gave up to 1.283 times in Large and 1.260 in Small. They are
not reproduced by the rows above, so where they lose their time was not traced.

The victims' tail grows where the queue manager's memory requests wait. The queue manager offers
its next request only once the memory port has taken the data of its last write, and the port
takes that data when the write issues. A pool push into a word that an earlier pool read still
has out (a consumer's POOL_PUSH after an ENQ popped that word) is a write after a read of the same
word, so it waits at the port until the read's data is back, some 100 cycles. Meanwhile no other
request of the queue manager reaches the port, whatever its handle or domain. The victims' own
ring makes such holds in the solo run, and the aggressor's ring, whose producers pop and whose
consumers push the same few pool words, makes more of them in the loaded run. The probes of
``tb_perf`` show it in the worst draw measured with the port's busy mask (Large, draw 2, p99 622
cycles solo and 719 loaded, on the tree before the scheduler's wait for older wakes). Its tail
(the five samples at or above the 99th percentile) gains its time in the queue manager:

=========================================  ==================  ==================
Line (mean of the tail)                    Solo                Loaded
=========================================  ==================  ==================
cache and queue manager, first phase       150.4               212.8
ordering table                             79.8                25.2
dispatch to decision                       5.0                 24.7
decision to request                        2.0                 26.8
port to slot write                         4.0                 4.0
DATA across the mesh                       5.6                 13.7
=========================================  ==================  ==================

The queue manager's requests were held 124 times for 9,623 cycles in all in that loaded run,
against 42 times for 2,121 cycles solo.

Payload
~~~~~~~

The home's ejection link carries one flit per cycle, so its payload rate is the flit width (32
bytes in Large, 16 in Small) per cycle. We sum the bytes of the DATA packets entering the home,
check that the total equals every ENQ's 2,048 bytes, and take the packets that arrive between 10%
and 90% of the total. The figure is their bytes divided by the cycles between the first and the
last of them and by the flit width, and the target is at least 0.85. Note that the packet heads
and the commands share the same link, so with 512-byte chunks the ceiling is about 0.91 in Large.

``make test TESTS=perf_payload,perf_payload_small`` was run with the simulator's seeds 1 to 12 in
the same way. Large passes in every run, between 0.912 and 0.914, with a receive always listed and
the home's link idle in at most 0.4% of the measured cycles. Small passes in every run, between
0.885 and 0.887, and its scheduler always had a receive listed. The Small figures were measured
before the memory port's issue stage dropped the hazard bits of freed entries, and were not
measured again.

======  ==============  ========================  ================  ==================
Seed    Large figure    Large, no receive listed  Large, link idle  Small figure
======  ==============  ========================  ================  ==================
1       0.914           0                         0.001             0.886
2       0.912           0                         0.004             0.886
3       0.913           0                         0.002             0.887
4       0.913           0                         0.002             0.886
5       0.914           0                         0.002             0.886
6       0.913           0                         0.002             0.885
7       0.914           0                         0.002             0.886
8       0.913           0                         0.002             0.885
9       0.913           0                         0.002             0.887
10      0.913           0                         0.003             0.886
11      0.913           0                         0.002             0.887
12      0.914           0                         0.002             0.887
======  ==============  ========================  ================  ==================

Stage breakdown
~~~~~~~~~~~~~~~

``perf_payload`` and ``perf_isolation_aggressor`` also print where the time of their measured
enqueues goes, every producer ENQ in the first and the victims' ENQs in the second (once for the
solo run and once under the aggressor). Every boundary is taken at a port, so the engine is not
looked into. A producer core has one ENQ open at a time, so the packets of one enqueue are found by
their source or destination core, and by the buffer address once the home has granted it.

==========================  ==========================================================================
Stage                       From and to
==========================  ==========================================================================
command to the home         The LAUNCH write at the producer's core port to the last flit of the CMD
                            entering the home
admission and first phase   The CMD at the home to the read of the pool word that holds the granted
                            buffer's address, at the home's memory port
pool pop                    That read's request to its data
grant wait                  The pool word's data to the first GRANT for the producer core leaving
                            the home
data                        The first GRANT to the head of the last DATA packet into the buffer
write responses             The last DATA packet to the last write response of the buffer at the
                            home's memory port
second phase                The last write response to the RESULT leaving the home
result to the core          The RESULT to the return of the producer's held SYNC_STATUS read
==========================  ==========================================================================

Admission and the first phase cannot be told apart at the ports, so they are one stage. A boundary
that is not seen, or is seen before the one ahead of it (a buffer pointer read before the command
arrived, for example), adds no time, so the stages always add up to the latency at the core. The
lines give the mean and the largest value of each stage and its share of the total.

Inside the home
~~~~~~~~~~~~~~~

``perf_isolation_aggressor`` also follows each victim enqueue inside the home engine, from the CMD
at the home to the GRANT leaving it, with probes of the testbench on internal signals. The marks
are the grant of admission, the first dispatch of the ordering table, the receive taken by the
grant scheduler, the enqueue's transfer at the head of its domain, its first pick and the GRANT
leaving the scheduler. A parked enqueue is also split at its wake. Every cycle that an enqueue waits
at admission is given a reason from the arbiter's view of its domain, and every cycle that its
transfer waits at the head is given one from the scheduler's. The lines give the mean, the largest
value and the mean over the samples at or above the run's 99th percentile.

======================================  ==========================================================
Line                                    From and to
======================================  ==========================================================
admission                               CMD at the home to the grant of admission
  before the arbiter, after the grant   The command's way into the arbiter, and from its grant to
                                        the table taking it
  table full, table parts, take limit,  Cycles in the arbiter without room in the table, held by
  quota, round-robin                    the parts, by a take limit or by the quota, and with room
                                        but another source granted
ordering table                          Admission to the first dispatch
parked until woken                      The first dispatch to the wake of an enqueue that parked
cache and queue manager                 Dispatch (or wake) to the receive taken by the scheduler
domain FIFO                             The receive to the head of its domain
head                                    The head to its first pick, by the reason it was not
                                        picked: the output FIFO full, no deficit credit, the share
                                        not fitting, or another domain picked
grant pipeline and FIFO                 The pick to the GRANT leaving the scheduler
mesh transmit                           The scheduler to the GRANT at the home's port
======================================  ==========================================================

The port-level grant wait misleads here. A victim enqueue that finds the ring's pool top cached
reads no pool word, so its pool read is an older one and that boundary falls back to the CMD, and
the grant wait then holds admission as well. Inside the home the grant scheduler takes about 8
cycles in both runs: 2 in the domain FIFO, 3 in the grant pipeline and output FIFO, 3 in mesh
transmit, and no cycle waiting for deficit credit or for the share to fit (at most one cycle in
any sample). In ``make test TESTS=perf_isolation_aggressor_small`` before the change below, with
both rings' consumers in domain 3, the tail was elsewhere:

==========================  ==================  ==================
Line (mean of the tail)     Solo (p99 821)      Loaded (p99 1,444)
==========================  ==================  ==================
admission                   381.8               327.8
ordering table              5.4                 6.4
parked until woken          0                   648.6
cache and queue manager     74.4                10.0
grant scheduler to GRANT    8.0                 8.0
==========================  ==================  ==================

Even alone, a victim's 128-byte synchronous ENQ waited at admission for a full ordering table. The
aggressor's ring is empty in the solo run, so its 12 consumer chains park dequeues there, up to the
home's limit of 11, and each stays for its wait budget of 1,024 cycles. Their domain held up to 15
of the 16 entries, and the four victims shared the one entry that is kept for a domain without a
running entry. The shared consumers returning buffers are the loaded run's problem: the victims'
ring fell 256 elements behind, its pool ran dry and 60 of the 400 victim enqueues parked for a
buffer.

After the change (each ring's consumers in a domain of their own, weighted parts of the table and
the per-domain take limit), ``make test TESTS=perf_isolation_aggressor_small`` gives 0.88 times
(p99 889 cycles solo, 783 loaded):

==========================  ==================  ==================
Line (mean of the tail)     Solo (p99 889)      Loaded (p99 783)
==========================  ==================  ==================
admission                   420.0               264.0
  table full                405.0               247.0
  table parts               0                   1.8
ordering table              7.4                 5.8
parked until woken          0                   0
cache and queue manager     52.8                74.2
grant scheduler to GRANT    8.0                 8.2
==========================  ==================  ==================

No victim enqueue parks any more, and the loaded tail is shorter than the solo one. Both are still
a full table. The aggressor ring's consumers park their dequeues on the empty ring for their whole
wait budget and come back as soon as it ends, so their domain held up to 12 entries. The parts hold
that domain back only while a victim waits for room at that moment, and they never take back an
entry that is parked (Known issues). ``make test TESTS=perf_isolation_aggressor`` gives 1.03 times
in Large (p99 660 cycles solo, 682 loaded).

After the grant
~~~~~~~~~~~~~~~

``perf_isolation_aggressor`` and ``perf_payload`` also split each traced enqueue from its first
GRANT leaving the home to its RESULT leaving the home, at the initiator's mesh port and memory and
at the home's memory port. The lines suit the victims best, whose 128 bytes take one GRANT, one
source read and one DATA packet. For a 2,048-byte enqueue the marks at the initiator are those of
its first chunk. The second phase writes one ring slot. The testbench knows a slot write by the ring's slot range and gives the
slot writes of a ring to its second phases in their order. The lines give the mean, the largest
value and the mean of the tail, as inside the home.

=========================  ===============================================================
Line                       From and to
=========================  ===============================================================
GRANT across the mesh      The GRANT at the home's port to the initiator tile's port
GRANT to source read       That GRANT to the stream's read request at the initiator's memory
source read                The read request to its last beat
read data to DATA out      The last beat to the DATA head leaving the initiator
DATA across the mesh       The initiator's port to the home's port
DATA to payload write      The DATA head at the home to the sink's write on the memory bus
payload write              That write to the last write response of the buffer
response to dispatch       The last write response to the second-phase dispatch
dispatch to decision       The dispatch to the queue manager's decision that queues the
                           slot write
decision to request        The decision to the slot write offered at the memory port's input
request to port            The offer to the port taking it
port to slot write         The port taking it to the write on the memory bus
slot write                 The write to its response
slot response to RESULT    The response to the RESULT leaving the home
=========================  ===============================================================

The queue manager offers its next memory request only after the port has taken the data of its
last write, and the port takes that data when the write issues. The run therefore also counts the
holds of 16 cycles or more in which the queue manager's write data waited for the port, with their
cycles in all and the longest one.

Grant loop
~~~~~~~~~~

``perf_payload`` also follows every chunk around the loop that the grant budget bounds, and prints
what the grant scheduler did in each cycle. Only the steady part between 10% and 90% of the bytes
is counted, as for the figure. A chunk is known by its destination address, from the scheduler's
output FIFO to the sink's report that its bytes have arrived. The pick takes two cycles more before
the FIFO, which the lines leave out.

=========================  ===============================================================
Line                       From and to
=========================  ===============================================================
output FIFO                The grant entering the scheduler's output FIFO to leaving it
mesh transmit              Leaving the FIFO to the GRANT at the home's mesh port
GRANT across the mesh      The home's port to the producer tile's port
source turnaround          The GRANT at the producer tile to its DATA head leaving there,
                           which holds the stream's source read of 100 cycles
DATA across the mesh       The producer tile's port to the home's port, including the wait
                           for the home's link behind other packets
home port to the sink      The DATA head at the home's port to the sink's arrival report,
                           which returns the bytes to the budget
=========================  ===============================================================

Each cycle of the scheduler is counted once, in this order: a pick, no receive listed, the output
FIFO full, no listed domain whose chunk fits its share, no fitting domain with deficit credit. The
run also gives the bytes out on average, how the home's link was used (bulk flits, other classes,
idle), the bulk receive buffer's mean fill and the cycles in which the router held a bulk flit
for lack of a credit or the sink's write side was held.

Before and after the change to the bulk receive side (Mesh adapter in ``doc/architecture.rst``),
``make test TESTS=perf_payload`` with the simulator's seeds 1 to 3 (``--seed`` in ``SIM_CMD``)
gave the lines below. Seed 2 was not run with the probes before the change. The probes
themselves shift the test's random timing, so the figures before the change differ from the runs
without them (0.8172 with seed 1 and 0.8429 with seed 3).

==============================  ==========  ==========  ==========  ==========  ==========
Line                            Seed 1      Seed 3      Seed 1      Seed 2      Seed 3
                                before      before      after       after       after
==============================  ==========  ==========  ==========  ==========  ==========
figure (of the link rate)       0.8104      0.8893      0.8919      0.8909      0.9139
round trip, mean cycles         177.9       175.2       171.9       171.1       170.4
  source turnaround             138.6       135.2       138.8       138.0       137.3
  DATA across the mesh          14.3        14.7        18.4        18.4        18.3
  home port to the sink         14.1        14.7        4.0         4.0         4.0
share does not fit              0.815       0.944       0.910       0.910       0.943
no receive listed               0.134       0.001       0.034       0.034       0.000
link, bulk flits                0.860       0.944       0.947       0.946       0.970
link, other classes             0.025       0.028       0.028       0.028       0.028
link, idle                      0.115       0.029       0.025       0.027       0.002
bulk buffer, mean flits         10.2        11.8        0.9         0.9         1.0
bulk held for a link credit     0.280       0.339       0           0           0
==============================  ==========  ==========  ==========  ==========  ==========

Before the change the scheduler was out of budget in most cycles, because the loop ran longer
than the 160 cycles that a budget of 5,120 bytes covers at the link rate. Each 17-flit DATA packet
took 18 cycles to drain at the home, so the bulk buffer stayed nearly full, the router waited for
credits, and the headers sat about 14 cycles in the buffer before the sink reported them. With
seed 3 the bulk class filled 0.944 of the link cycles, which is the 17 of 18 that the receive side
could take. After the change the buffer holds about one flit, the loop is 5 to 6 cycles shorter,
and with seed 3 the link carries bulk flits in 0.970 of the cycles. The wait for the link now shows
in the DATA line instead of the home's buffer.

The loop is still longer than the budget covers, so the scheduler waits for the share in about
nine cycles of ten, and the source's read of 100 cycles is most of the loop. The ceiling of about
0.91 leaves the target some 6% of room. The queue manager's accesses to a pool line wait at the
home's memory port only for the accesses that overlap them, so the sink's stream of writes does
not hold the ring's queue state, and with seeds 1 to 12 the scheduler had a receive listed in
every measured cycle.
