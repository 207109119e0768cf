Top-level test plan
===================

The top-level testbench (``dv/tb/tb_top.sv``) connects two or more real engines through behavioural
models of everything around them, drives them from core models and scores every completion and the
final memory image against one transaction-level reference model. Both the model and the tests are
written from ``doc/interface.rst`` alone. Where the two disagree with the RTL, the specification
decides.

Environment
-----------

==========================  ==========================================================================
Component                   What it does
==========================  ==========================================================================
Core model                  One AXI4 manager per tile, shared by its eight cores. Each core stages
                            HANDLE and OPERAND0 to 2 and writes LAUNCH. A sync command is completed
                            by a held 3-beat read of SYNC_STATUS while other IDs keep flowing. Async
                            completions are taken from the completion queue in memory when the
                            interrupt rises, and CQ_HEAD is written back.
Mesh model                  Routes each packet by the destination tile in its head flit, keeps a
                            16-flit buffer per class and tile, returns one credit per flit, adds a
                            random hop latency, delivers classes interleaved and stalls at random.
                            It gives its initial credits only once both ends show ``link_up``.
                            When either end of a link goes down it forgets the credits it held for
                            the tile and drops every flit queued toward it. A packet from the tile
                            that was already on its way is ended early with a zero flit marked
                            ``last``, so its destination sees a malformed packet. A test can
                            hand it whole packets for a tile's receive link, have it move the
                            destination address of the next DATA heads sent by a tile, hold back
                            the chunk grants toward a tile, hold the bulk flits toward a tile,
                            and stop returning the link credits of chosen classes to a tile.
                            Packets toward a tile that a model home plays are kept for the test
                            and their credits returned.
Model home                  A home tile beyond the array (tiles 2 and 3) played by the test on
                            the mesh link. It takes each CMD, returns its request credit at once,
                            and answers with RESULT and DATA packets built from the formats of
                            ``doc/interface.rst`` (Mesh link) at times the test chooses.
Memory model                AXI4 subordinate per tile over a shared backing store. Random latency
                            in a range the test sets (2 to 40 cycles unless changed) or a fixed
                            latency, responses out of order across IDs, SLVERR on
                            chosen lines. Write data may arrive before its address and is held
                            until the address comes. Chosen lines can take a write latency of
                            their own, and the write responses can be logged with their cycle.
L2 model                    Acknowledges line commands in order after a random delay. It holds the
                            lines that the tests wrote as dirty core data and fails the run when the
                            engine reads such a line before it was written back.
Interrupt check             A completion found in memory must raise the core's level within the
                            coalescing timeout.
Interrupt controller model  Watches the eight levels of a tile whose completion queues the test
                            serves itself (``dv/tb/aln_irq_model.sv``). It finds each new entry in
                            memory by its phase bit and predicts the level from the queue settings,
                            the head that software wrote and the error interrupt. A level that is
                            high when the prediction is low fails at once. A level that stays low
                            more than 128 cycles after the prediction rose fails too, because the
                            entry reaches memory before its write is answered and CQ_TAIL moves.
                            It counts rising and falling edges per core. The software of each
                            core takes entries below CQ_TAIL when its level rises, or only when
                            the test says so.
Reference model             Executes every command on a copy of memory (atomics, rings, pools,
                            payload moves, waiting, faulted handles, rights). Each command keeps
                            the injected errors that stood at its launch, so scoring after the
                            test has cleared them still sees them.
Scoreboard                  Searches for an order of each handle's commands that explains every
                            status and result seen. One core's commands follow launch order, a
                            command launched after another completed comes after it, and second
                            phases follow arrival order. Commands on distinct handles are free.
                            A command launched within 64 cycles of the result that faulted its
                            handle may also complete as it was decided before the fault showed,
                            behind a failing write only with EMPTY, FULL or MEM_ERROR.
                            The memory image is compared after a DESC_FLUSH of every handle.
==========================  ==========================================================================

Assertions run throughout: handshake stability and known values on every port, no handshake and idle
outputs in reset, credit overflow and flit counts on the mesh, burst size, length and 4 KB rule on
memory reads and writes. Every engine input is checked known out of reset, so an X that fires an
engine assertion can be traced to the engine itself. A cycle watchdog ends a hung run with
``$fatal``.

With ``+verbose`` every command prints a launch line and a completion line with the cycle,
tile, core, opcode, handle, status and results. At the end of every test each tile's error log is
read through the privileged page and printed. The configuration gives every tile a 1 MB graph
scratch region.

Tests
-----

Every test runs on a fixed seed in both builds unless noted, prints ``TEST PASSED`` on success and
reports each mismatch with ``$error``. ``make test TESTS=<name>`` runs one.

=========================  ==============================================================================
Test                       Stimulus and check
=========================  ==============================================================================
top_mesh_model             Mesh model alone with three endpoints: every flit arrives in order per source
                           and class, credits never overrun.
top_ref_model              Scoreboard alone on hand-made histories: legal orders are accepted
                           (two payload DEQs among them), a program-order violation, a duplicated
                           dequeue and a DEQ whose length belongs to another element are refused.
top_remote_sync            Sync ENQ and DEQ with payload between two tiles at 4, 128, 2,048 and 4,096
                           bytes, unaligned source and destination, then twelve in flight at once.
top_remote_async           The same with async launches completed through the completion queue.
top_local_ptr              ENQ_PTR, DEQ_PTR, POOL_POP and POOL_PUSH on the local tile including EMPTY and
                           FULL, then eight cores at once, then the same ring from the remote tile.
top_atomics                FETCH_ADD, CAS (swap and CAS_FAIL), SEM_WAIT and SEM_POST (bound, EMPTY, a
                           parked waiter released by a post), STACK_PUSH and STACK_POP, LIST_ENQ and
                           LIST_DEQ, and the ABA case on one stack from two tiles.
top_denied                 A domain with one window touches lines cached for domain 0 and gets DENIED,
                           memory unchanged. An ENQ whose source is outside its read windows is refused
                           at launch with SLVERR.
top_random                 Every core of every tile issues random sync and async commands on counters,
                           rings and pools of all tiles with ready at 50% on every port.
top_slverr                 A read error in the middle of a 2,048-byte remote ENQ source (MEM_ERROR, the
                           element is never published, the buffer returns to the pool), a read error
                           on a descriptor fill, and a write error on a ring slot that faults the
                           handle until DESC_INVALIDATE.
top_reset                  Payload traffic is cut by a reset of every tile and the mesh. A status read
                           is issued in the first cycle after reset, and the remote payload test then
                           runs again.
top_graph                  GRAPH_COPY of a graph with a cycle, a self-loop and shared children, two of
                           its lines still dirty in the L2. The copy is checked isomorphic with no
                           pointer into the source region.
top_hot_queue              Large only, 16 tiles. 60 producers on 15 tiles send ENQ_PTR to one ring with
                           100-cycle memory. The rate between first and last completion is printed and
                           must be at most 8 cycles per enqueue. The ring is then checked for every
                           value once and FIFO order per producer.
top_aba                    A stack node and a pool buffer are popped, pushed back and popped by a core
                           of the other tile, with the second pop launched 0 to 5 cycles after the
                           first. Each pop must return what the admission order puts at the head.
top_park_flush             Dequeues and a pool pop park on an empty ring and pool. DESC_FLUSH and
                           FLUSH_ALL keep them parked, and later enqueues and a push wake them OK. A
                           second set is completed CANCELLED by DESC_INVALIDATE.
top_enq_read_error         SLVERR on a line in the middle of a 2,048-byte sync remote ENQ source.
                           The ENQ completes MEM_ERROR, the flushed descriptor shows the pool full
                           and nothing published or pending, a DEQ answers EMPTY, and both buffers
                           then carry elements again.
top_denied_cached          A counter, a ring and a pool are cached for domain 0. Domain 1 gets DENIED
                           for every opcode on them from both tiles, their memory lines do not change,
                           and domain 0 then reads the values it left.
top_wait_buffer            Second review S1. The only buffer of a payload ring is popped, a payload
                           ENQ parks for a buffer, and an ENQ_PTR of the popped buffer must complete
                           at once while it waits. A DEQ_PTR then gets that element, and a push of
                           the buffer wakes the parked ENQ.
top_window_pointer         Second review S2. Domain 1 owns a ring and a pool descriptor whose arrays
                           lie in domain 0's memory. ENQ_PTR, DEQ_PTR, POOL_PUSH and POOL_POP from
                           domain 1 complete DENIED and domain 0's words are unchanged.
top_parked_full            Small only, second review S4. Dequeues of two domains with wait budgets
                           park on four rings until the table is full, and enqueues of both domains
                           must still be admitted. No dequeue may end TIMEOUT.
top_pool_wait_limit        Payload ENQs from both tiles find the embedded pool empty. The first
                           ``entries - domains - 1`` (11 in Small, 47 in Large) wait, the four
                           after them and a sync ENQ complete EMPTY at once, and pushed buffers wake
                           the waiters. Each waiter's bytes must come out of the ring exactly once.
top_deq_write_ack          Second review S5. At fixed 100-cycle memory, a remote DEQ of 128, 2,048
                           and 4,096 bytes must find every destination byte in memory when it
                           completes. A write SLVERR at the destination ends MEM_ERROR, and the
                           element is gone from the queue.
top_link_reset             Second review S6. Tile 0's engine leaves reset 9 cycles before its mesh
                           link partner and tile 1's after it, then the other way round. Payload
                           traffic runs both ways after each, and the mesh must then hold all 16
                           credits of every class from both tiles.
top_model_cases            The counterexamples of the models: ENQ_PTR pairs from two tiles on one
                           ring with the second launched 0 to 5 cycles later, ENQ_PTR then
                           DESC_INVALIDATE then a rewrite of the descriptor in memory then ENQ_PTR
                           (the slot at the rewritten tail must hold it), and graph copies from
                           tile 0 to 1 and back at once while other cores keep both tables busy.
top_reset_first_cycle      Four resets, each of 12 cycles, with an access in the first cycle after it
                           ends. (1, 2) Each tile's engine alone: traffic to and from the tile is
                           quiesced and its ring flushed while the other tile keeps its own local
                           traffic running through the reset. A SYNC_STATUS read of the reset tile
                           must answer valid=0, and traffic then runs both ways without a full
                           reset. (3) The router side of tile 0's link alone, in mid-traffic, with
                           a FETCH_ADD across the link from each tile launched as it comes back up.
                           The local traffic and the two FETCH_ADDs are scored, the cross rings are
                           left out because their commands may be lost, and a full reset follows.
                           (4) Every tile and the mesh together, with a SYNC_STATUS read of each
                           tile. Every link credit must be back at the mesh after each.
top_range_maint            FLUSH_ALL after ring, pool and counter updates from both tiles completes OK,
                           and the descriptors read straight from memory show every update. Then
                           RANGE_WRITEBACK and RANGE_INVALIDATE from a core of each tile on tile 0, at
                           1 byte (aligned and at offset 63), 2 bytes across a line, 64, 100, 4,096,
                           5,000 (unaligned) and 200 bytes across a 4 KB boundary, and 0 bytes. Every
                           line of the range and one line either side are dirty in the L2. Each line
                           of the range must get exactly one command of the right kind, acknowledged
                           before the command completes OK, and no other line may get one. A domain
                           whose window lacks the write right, or whose window ends inside the
                           range, gets DENIED with no line command, and the write right alone is
                           enough.
top_notify_counters        Every core of both tiles, cores 4 to 7 in domain 1, runs FETCH_ADD, ENQ_PTR
                           and DEQ_PTR on both tiles after a clear through CTRL. Grants per tile and
                           domain must equal the commands the test launched there, parked waits and
                           current must be 0, wait cycles at most the cycles since the clear, the
                           occupancy sum between the grants and the cycles times the table size, and
                           every idle domain must read 0. Three DEQ_PTR of domain 1 then park on
                           tile 0: grants, parked waits, current and peak must read 3, and over
                           1,000 quiet cycles the occupancy sum must grow by 3 per cycle (within 16
                           cycles) while grants and wait cycles stand still. A clear while they wait
                           zeroes the counts and keeps current and peak at 3. With a quota of 1, a
                           FETCH_ADD behind a parked DEQ_PTR of its domain must add one wait cycle
                           per cycle (within 16) until the waiter is woken.
top_notify_coalesce        The eight cores of tile 0 at once with count 1, count 0, count 3 with
                           timeout 400, count 5 with timeout 200 and count 1 with timeout 100, each
                           served on its interrupt, while held queues check a count of 4 (no edge at
                           3 entries, one rise at 4, a fall when the head moves by one) and a lone
                           entry under a count of 8 (the level must rise 300 cycles after CQ_TAIL
                           moved, bounded by the two CQ_TAIL reads around the move, plus 8). Core 4
                           never drains its queue of 4: the other cores finish every command while
                           four of its completions wait in their tags, and a drain then delivers all
                           eight. The interrupt controller model checks every level throughout.
top_notify_timeout_oldest  Core 2 of tile 0 with 16 entries, a count of 8 and a timeout of 400 gets
                           two FETCH_ADD entries about 100 cycles apart. Once the second has
                           passed, and before the first has waited 400 cycles, the head moves past
                           the first alone. The level must rise 400 cycles after CQ_TAIL passed the
                           second entry, bounded by the two CQ_TAIL reads around that move, plus 8.
top_notify_watermarks      A standalone pool of 16 with marks 4 and 12 is popped from 8 to 1 and
                           pushed back to 8 twice, then pushed to 15 and popped to 8 twice. A ring of
                           16 with a queue mark of 8 is filled to 12 and drained to 2 twice from both
                           tiles, and the embedded pool of 8 of a payload ring with a low mark of 3
                           is taken to 2 by remote ENQ and back to 8 by remote DEQ twice. Each
                           crossing must post exactly one event (opcode 0x3f, tag 0,
                           status OK, result 0 the handle) and none while the level returns inside
                           the band. Three pools then cross their low mark for a core whose queue of
                           2 is full and which has a completion waiting: two events wait, the third
                           is dropped, counted in EVENT_DROPS and logged with code 13. Of the two
                           entries written when two slots are freed, one must be the completion and
                           one an event.
top_notify_error_log       One record for each class the log keeps, checked for code, tile, core,
                           opcode and address: launch busy, launch rights, DENIED from a local and a
                           remote core, BAD_DESC, BAD_OP, a read error, a write error, an async
                           launch with the queue disabled (also ahead of a rights failure), a parked
                           completion whose queue is disabled, a completion entry that fails every
                           attempt, and watermark events for core 9 and for a disabled queue. The
                           error interrupt must be high on the CTRL cores only. Past 16 records the
                           first 16 must stay unchanged and the overflow count must grow by one per
                           error. ERR_CLEAR empties the log, the overflow count and EVENT_DROPS and
                           lowers the interrupt, and a new CTRL moves it to other cores.
top_notify_cq_slverr       A completion entry write fails once (exactly one failed attempt, the entry
                           arrives, nothing logged), then on every attempt at 100-cycle memory:
                           exactly four attempts, a record with the entry's global address, the tag
                           free, CQ_TAIL past the slot, the slot unchanged, and the next entry of the
                           core written while the failing one is retried. The error interrupt rises
                           on the CTRL core and falls with ERR_CLEAR, and the queue keeps working
                           past the skipped slot. A completion waiting for room is dropped when its
                           queue is disabled (code 12, address 0, tag free).
top_error_table            The rows of the Errors table that no other test reaches: TIMEOUT, a write
                           error on the payload buffer at the home (MEM_ERROR, nothing published,
                           both buffers usable again), a read error on a ring slot and on a pool
                           entry after the handle moved (faulted until DESC_INVALIDATE), a failed
                           descriptor writeback on DESC_FLUSH and again on DESC_INVALIDATE, and a
                           graph copy with a type of size 0 (GRAPH_TYPE, destination pool top
                           unchanged). Statuses only.
top_error_records          The same, also checking the log record of each error for code, tile,
                           core, opcode and address as the record table of the specification gives
                           them, and a completion entry write error on tile 1 for its global
                           address.
top_fault_pool_push        A POOL_POP whose array read fails, on a pool of capacity 8 at top 5, and
                           a POOL_PUSH on that pool launched 0 to 128 cycles later (twelve pools).
                           The pop completes MEM_ERROR, the push OK or MEM_ERROR, and the top that
                           DESC_INVALIDATE writes back is 4 plus one for an OK push.
top_fault_maint            A failing write of each kind, with a DESC_FLUSH and a DESC_INVALIDATE of its
                           handle right behind it: a STACK_PUSH whose node write fails, an ENQ_PTR on
                           a ring whose slot write fails, an ENQ_PTR on a list queue whose link write
                           into the tail fails and a POOL_PUSH whose array write fails. When one core
                           launches all three, the flush and the invalidate complete MEM_ERROR, and
                           with 300-cycle memory they complete no earlier than the failing write. From
                           three cores on both tiles the statuses must fit an admission order. The
                           line written back must hold the failing operation's change, and a line that
                           software rewrites after the invalidate must serve the next operation.
top_fault_atomic           A STACK_PUSH whose node write fails, then FETCH_ADD, CAS, STACK_PUSH,
                           STACK_POP and FETCH_ADD on the same line from the same core, 0 to 8 cycles
                           apart. Each later atomic must complete MEM_ERROR with zero result words.
                           The line and nodes that DESC_INVALIDATE writes back must equal the model
                           after the failing push and some first k of the later atomics, and all of
                           them at 300-cycle memory, where each is decided while the failing write is
                           out.
top_fault_refused_wait     An ENQ_PTR whose slot write fails at 400-cycle memory and a DEQ_PTR of its
                           slot, then two DEQ_PTRs with a wait budget on a ring with a wait bound of
                           one. The first parks and runs out of its budget while the write is out,
                           the second is refused a place. Both, and a DEQ_PTR decided afterwards on
                           the faulted line, must complete MEM_ERROR with zero result words.
top_fault_waiter_ring      Two DEQ_PTRs of one core with a long wait budget park 600 cycles apart on
                           an empty pointer ring of four slots with a wait bound of 2, at 400-cycle
                           memory. 300 cycles later an ENQ_PTR without a budget from another core
                           has its slot write fail, and a DESC_INVALIDATE follows its completion. The
                           ENQ_PTR, the first waiter (woken by it) and the invalidate must complete
                           MEM_ERROR. The second waiter must still wait after the failing write and
                           complete CANCELLED, because the first one took the only element.
top_fault_waiter_pool      As ``top_fault_waiter_ring``, with two POOL_POPs on an empty pool of four
                           buffers and a POOL_PUSH whose array write fails.
top_fault_waiter_embedded  As ``top_fault_waiter_ring``, with two payload ENQs of tile 0 on a payload
                           ring whose pool two earlier ENQs emptied, and a POOL_PUSH to that pool
                           whose array write fails.
top_wait_two_producers     Two DEQ_PTRs wait on an empty pointer ring, and two ENQ_PTRs from two cores
                           are launched together, at 0-cycle and at 400-cycle memory. Both waiters
                           must complete OK with different elements.
top_fault_refused_causes   An ENQ_PTR whose slot write fails, then a DEQ_PTR on an empty ring (behind
                           the DEQ_PTR that takes the failed slot) or an ENQ_PTR on a full ring that
                           would park, from another source. The park is refused by the home's limit
                           (every waiting place taken), by a domain quota of 4 with three waiting
                           and by a hold for a source refused earlier. Each case first runs without
                           the failing write and must complete EMPTY or FULL, and the park's grant
                           must come well within the write latency. A parked waiter behind the
                           failing write is cancelled by DESC_INVALIDATE while the write is out and
                           after the write has failed (CANCELLED without the failing write). A park
                           without a wait budget is then launched at 49 offsets, one cycle apart,
                           around the failed result. Every doomed operation must complete MEM_ERROR
                           with zero result words, and the waiters of other rings complete OK.
top_fault_payload_park     Payload ENQs and DEQs of tile 0 that park on a payload ring of tile 1 right
                           behind a write of that ring from tile 1, at 400-cycle memory: a DEQ on an
                           empty ring and an ENQ on a full ring behind a POOL_PUSH of the ring's pool,
                           and an ENQ on an empty pool behind an ENQ_PTR. Each park is refused (no
                           wait budget), runs out of a 128-cycle budget, or waits and is cancelled by
                           a DESC_INVALIDATE 300 cycles after the write was answered. Every case first
                           runs without the failing write and must end EMPTY or FULL, TIMEOUT or
                           CANCELLED. With the write failing, the write and the park must complete
                           MEM_ERROR with zero result words, the invalidate MEM_ERROR, and a DEQ's
                           destination must stay as it was. Then a DEQ waiting on an empty ring is
                           woken by an ENQ_PTR whose slot write fails, and an ENQ waiting on an
                           empty pool by a POOL_PUSH whose array write fails. Both must complete OK
                           without the failing write and MEM_ERROR with zero result words with it.
top_fault_cases            A DEQ_PTR parked on an empty ring, then an ENQ_PTR whose slot write fails
                           (the waiter must not complete OK), and DESC_FLUSH and DESC_INVALIDATE of the
                           faulted ring (MEM_ERROR). A POOL_PUSH parked on a full pool, then a POOL_POP
                           whose array read fails. GRAPH_RECV from a core and an unknown opcode
                           (BAD_OP).
top_fault_order            Operations decided right behind a failing write of their handle, without
                           waiting: a second ENQ_PTR whose own slot write passes, a DEQ_PTR that reads
                           the failed slot, and a POOL_POP that reads the word a failed POOL_PUSH was
                           writing. Each must complete MEM_ERROR.
top_invalidate_waits       A DESC_INVALIDATE launched while a slot write of its ring is out at
                           400-cycle memory must wait for it. The write fails, so the invalidate
                           completes MEM_ERROR and drops the line, and the ring that software then
                           rewrites must work.
top_fault_no_access        Completions made at the decision behind a failing write: EMPTY, FULL, a
                           list enqueue onto an empty list and DENIED must complete MEM_ERROR. A
                           POOL_PUSH on a full pool right after a POOL_POP whose read fails completes
                           as decided, OK.
top_fault_late_decision    A DEQ_PTR decided 300 cycles after a failed slot write, and the publish
                           of a payload ENQ decided more than 64 cycles after the result of a POOL_PUSH
                           whose pool write fails (its packets held in the mesh). Both must complete
                           MEM_ERROR.
top_fault_tracker_full     Tracked writes of twelve cores fill the tracker at 400-cycle memory. An
                           ENQ_PTR whose slot write fails and a DEQ_PTR of the same core that reads
                           that slot must both complete MEM_ERROR.
top_fault_records          The failing write must log exactly one memory write error. A doomed read
                           behind it and a waiter woken by it must add no record.
top_fault_atomic_line      A STACK_PUSH whose node write fails, with a FETCH_ADD and a second
                           STACK_PUSH of the same line decided while that write is out. The line that
                           DESC_INVALIDATE writes back must keep every change decided after the
                           failing push.
top_graph_leftover_grant   The tile that runs a graph copy resets alone while chunk grants of the
                           copy are held in the mesh. A copy of domain 1 from the same engine slot then
                           meets a leftover grant after its notice. It must be dropped and logged, the
                           new copy must complete OK, and nothing may be written into the old buffer.
top_graph_chunk_slverr     A chunk write of a graph copy at the destination answers SLVERR. The copy
                           must complete MEM_ERROR, the buffer go back to its pool, and exactly one
                           write error record appear at the destination and none at the sending tile.
top_stray_data             Stray DATA packets from the mesh model that name a live ENQ receive: a last
                           packet with a small total, a packet from the wrong tile, and a packet that
                           runs past the ENQ's length (which fails the ENQ). Then a stray from the
                           wrong tile that names a live DEQ. Each must be logged as code 10 naming the
                           launching core, the others must complete OK with their own data, and memory
                           is compared at the end.
top_stray_data_ended       Strays that name no live transfer or break a live DEQ's total: an ENQ
                           packet on an ordering table entry that has held no receive since reset
                           (logged as tile 0, core 0, ENQ), the first packet of an ENQ and of a DEQ
                           sent again after the transfer completed (logged with the ENQ's initiator,
                           and with the receiving tile and the DEQ's core), and a packet from the home
                           with half the total of a DEQ whose packets have all been sent, at 300-cycle
                           memory. Each must leave exactly one code-10 record naming its address, no
                           byte of it may be written, both transfers must complete OK, and memory is
                           compared at the end.
top_log_storm              Twenty-four 2,048-byte ENQs into buffers whose lines answer SLVERR, beside
                           a local core's DEQ_PTRs on a healthy ring at 40-cycle memory. The longest
                           DEQ_PTR in the storm must stay within its time alone plus one 256-byte burst
                           of each other requester and two arbitration rounds. The log must hold 16
                           records and count the rest.
top_home_reset_tracked     The engine of home tile 1 resets alone while 20 tracked slot writes of
                           tile 0's cores are out at its 400-cycle memory. Those commands are lost,
                           and the tile must work again after the reset.
top_quota_tracked          Domain 1 has quota 4 and three DEQ_PTRs waiting on one ring. A tracked
                           ENQ_PTR of the domain on another ring is out at 400-cycle memory when
                           another core of the domain sends the ENQ_PTR that wakes the oldest waiter.
top_read_places            Three DEQ_PTRs read slots whose ENQ_PTR writes are still out at 100-cycle
                           memory. A fourth DEQ_PTR of a slot written long before, and the slot writes
                           of a hot ring, must not wait a memory latency behind them.
top_sink_offset            2,048-byte ENQs from tile 0 into buffers that start 64 bytes into a
                           256-byte block, so that each 512-byte packet is written in three pieces, at
                           400-cycle memory. The sink's writes keep the home's write limit full, and
                           every ENQ must complete OK.
top_sink_error_stray       A 1,024-byte ENQ whose last piece answers SLVERR, and a packet that names
                           it and lies outside its buffer, swept in arrival time across that write's
                           response. The ENQ must complete MEM_ERROR, the log must hold exactly the
                           drop record and the write error record, both naming the ENQ's core, and the
                           stray's bytes must not be written.
top_hold_quota             Eleven waiters, three of them of domain 1 with quota 4. Core A of domain 1
                           is refused first, then a waiter of domain 0 is woken. The freed place must
                           go to the first operation of domain 0 that asks for it.
top_quota_order            Domain 1 has quota 4 and three waiters, and four operations of domain 0
                           wait. Cores A and then B of domain 1 are refused by the quota, a waiter of
                           domain 1 leaves, and B retries before A. B must wait and A's retry complete
                           EMPTY.
top_stale_sources          Three tiles, home tile 0. Every core of tiles 1 and 2 has a DEQ_PTR refused
                           while the places are full and never retries. After the waiters are served,
                           a new consumer of tile 0 must be given a place within one hold of the
                           first place freed.
top_hold_holes             Sources A, B, C and D are refused by the limit, and B and C are placed,
                           which leaves two holes in the record. With one place free after A waits,
                           D's first wait one to six cycles later must be placed too.
top_same_id_reads          Trains of five to eight single-beat reads of the command page on one ARID,
                           back to back or with gaps, mixed with reads and bursts on other IDs and
                           with sync commands, under varying read ready. Every read is answered in
                           order with the right data.
top_deq_bad_desc_bytes     DEQs of 4 to 1,024 bytes, local and remote, sync and async, on rings whose
                           pool was pushed one buffer too many, with other payload traffic and hop
                           latencies up to 200. Each completes BAD_DESC with its bytes already at
                           the destination, and no code-10 record is logged.
top_sync_result_reset      Every core leaves known sync result words, then one tile's engine is reset
                           alone and later every tile and the mesh. A status burst and a page write
                           in the first cycle after each reset, then every page register reads zero
                           but the one written.
top_counters_peak          Async ENQ_PTRs on distinct rings with write responses held, trickled and
                           released, and a counter clear, while a thread reads the counters word of
                           domain 0 back to back. Peak is never below current and never falls
                           without a clear.
top_failed_enq_pending     A payload ENQ whose source read fails after its pop let a parked
                           POOL_PUSH refill the pool (ring and list queue, local and remote
                           initiator). The ENQ completes BAD_DESC, the push OK, four ENQ_PTRs OK,
                           and the flushed descriptor shows pending 0.
top_deq_zero_bytes         A DEQ of a node taken from a payload list, and a DEQ of length 0 from a
                           payload ring, local and remote. Each completes OK with result 1 = 0 and
                           returns the buffer or node to the pool.
top_window_line            FETCH_ADD on word 7 of a handle whose line is only partly inside the
                           domain's one window (five windows). Each is DENIED with one code-3
                           record and no memory or L2 access. Two windows that hold the whole line
                           give OK.
top_wake_order             A POOL_PUSH parked on a full pool, a POOL_POP 100 cycles later, and a new
                           POOL_PUSH 2 to 200 cycles after that. The parked push takes the room and
                           the new push completes FULL at every spacing.
top_table_parts            Domains of weights 1, 2 and 4 (Small) and 1, 1, 2 and 4 (Large) keep every
                           async tag busy with long CASes. Over 30,000 cycles no domain holds more
                           than its part of the table while another holds less than its own, beyond
                           63 cycles after an entry frees.
top_graph_maint            GRAPH_WRITEBACK and GRAPH_INVALIDATE from each tile on a graph of four
                           objects (a cycle, a self-loop, a shared child, an object across three
                           lines, two objects in one line) with an unreachable object beside it.
                           Every line of every reachable object gets at least one command of the
                           right kind, no other line gets one, and result 0 equals the commands the
                           L2 received. A flushing GRAPH_COPY of the same graph, with every source
                           line dirty, leaves none dirty and an isomorphic copy.
top_graph_errors           Graph copies that fail, each checked for status, one code-9 record on the
                           root's tile naming the core and opcode, and the destination pool top
                           unchanged after a flush: a 96-byte copy into 64-byte buffers (GRAPH_SIZE), a
                           pointer to the other tile (GRAPH_ADDR), a chain of 40 objects of 64 bytes
                           with 4 KB of scratch, whose output area is 2 KB (GRAPH_SPACE), a copy with
                           SCRATCH_SIZE 0 (GRAPH_SPACE), and a pointer outside the one window of
                           domain 1 (GRAPH_ADDR). A copy into an empty pool, remote and local,
                           completes EMPTY and logs nothing on either tile. The chain then copies OK
                           with the scratch region restored, and domain 0 copies the last graph.
top_bad_packets            The mesh model puts packets on tile 1's receive link: a RESULT and a GRANT
                           for an idle slot of core 2 (code 4, address 0, no DATA may follow the
                           GRANT), and a FETCH_ADD CMD whose header counts one flit more than arrive
                           (code 4 with its core, opcode and handle, the counter unchanged, no record
                           at the sender). A CMD whose header counts one flit fewer than arrive must
                           also be logged as code 4 from tile 0 (later records of its tail are not
                           checked) and leave the counter alone. A CREDIT that tile 1 never owed to a core of tile 0 is
                           logged there as code 4 from tile 1 with address 0, and three async
                           commands of that core to tile 1 then complete. Then the mesh moves the
                           DATA head of a 256-byte remote ENQ
                           1 MB past its buffer, and later that of a remote DEQ: each command ends
                           MEM_ERROR, a code-10 record names the moved address and the launching
                           core, nothing is written at either address, the ENQ publishes nothing and
                           returns its buffer, and the DEQ's element has left the ring.
top_payload_records        A source read error on a 2,048-byte ENQ and a destination write error on a
                           2,048-byte DEQ, from a remote core and from a core of the home tile. Each
                           completes MEM_ERROR and leaves exactly one record (code 5 or 6) on either
                           tile, naming the launching core and opcode and, as its address, the first
                           byte of a packet that covers the failing line.
top_list_watermarks        A payload list queue of 8 buffers with pool marks 3 and 5 and a queue mark
                           of 3, armed bits written as 0, is filled by six remote ENQs and drained by
                           six remote DEQs, twice. Each fill posts two events (queue high and pool
                           low) and each drain one (pool high), and the armed bits read after a
                           flush must be 010 after a fill and 101 after a drain. Six POOL_POPs and six
                           POOL_PUSHes on the embedded pool post pool low and pool high once each. A
                           pointer-only list with a queue mark of 4, armed as 111, is filled to 7,
                           drained to 1 and filled to 7 from both tiles and posts exactly two events.
top_log_refill             Four rounds of eleven BAD_OP launches on tile 0, each followed by
                           ERR_CLEAR, so that the log's storage is reused past its sixteenth place.
                           Every round must read back eleven records in launch order with their
                           handles and cores, nothing lost. Then 72 errors reach tile 0 at once from
                           three checks (BAD_OP from four local cores, refused ENQ launches of four
                           domain-1 cores, DENIED from four domain-1 cores of tile 1). The log must
                           hold 16 records of those codes and count the other 56 as lost.
top_status_burst           A sync DEQ_PTR waits on an empty ring while its core reads 3 beats from
                           0x38 and then, for a second command, 4 beats from 0x30. Each burst must
                           be held until a core of the other tile enqueues 300 cycles later, and then
                           return zeros below SYNC_STATUS, a valid DEQ_PTR status OK and the enqueued
                           value as result 0. A status read with nothing in flight then answers at
                           once with valid=0.
top_partner_reset          The router side of each tile's link is reset alone while idle, then
                           payload traffic runs both ways and every credit must be back. Then, with
                           one-cycle hops, tile 0's router side is reset one cycle after the first
                           DATA head of a 4 KB remote ENQ was routed. The mesh cuts the open packet,
                           and tile 1 must log code 4 naming tile 0 with address 0. The same is done
                           to tile 1's router side while a DATA packet arrives there. The ENQs may be
                           lost and are not scored, and every link credit must be back after each.
top_graph_set_full         GRAPH_COPY from each tile of a 256-byte root of 31 pointers and 24 objects
                           of 32 bytes in three groups of eight. The first group's addresses differ
                           only in 8 MB steps and the second's in steps of 8 MB plus 8 bytes, for
                           which the hash fold of the specification gives one slot. The third group
                           folds to the last slot of the hash, so a probe wraps to slot 0. A visited
                           set fills and keys go to the hash. The copy is checked isomorphic, 1,024
                           bytes used, and nothing is logged.
top_cmd_cut                The mesh holds back tile 0's request credits until a CMD toward tile 1 has
                           left its head and waits for the credit of its next flit, and then tile 0's
                           router side is reset. Tile 1 must log exactly one code-4 record from the
                           launching core of tile 0 with opcode 0 and address 0 (the handle and opcode
                           travel in flits that never arrived) and tile 0 nothing. Every other core
                           of tile 0 then completes a FETCH_ADD at tile 1, and every link credit is
                           back.
top_sink_burst             Four cores of tile 0 run 2,048-byte DEQs into destinations that refuse
                           every write while the mesh moves their DATA packets 1 MB away, and four
                           other cores run 2,048-byte ENQs from sources that refuse every read, all
                           at once. Every command ends MEM_ERROR, each kept record names tile 0, the
                           failing core, its opcode and a code that fits (6 or 10 for a DEQ, 5 for an
                           ENQ), the records and lost count add up to at least eight, and the DEQs'
                           elements have left their rings.
top_stray_notice           Four length notices of graph transfers 0 to 3 that tile 1 never granted
                           arrive there. Each is dropped, nothing is written at its address, and it
                           is logged as code 4 or as code 10 naming tile 0, core 0, GRAPH_RECV and
                           its address. A remote ENQ and DEQ through tile 1 then complete.
top_duplicate_notice       GRAPH_COPY of a chain of 64 objects from tile 0 into a pool on tile 1. After
                           the copy's own length notice has left, a second notice for the same
                           transfer arrives at tile 1. It must be logged (code 4 or 10), and the
                           copy must complete OK and be checked isomorphic.
top_tracker_fill           Tile 1's write responses are held for 3,000 cycles while every core of both
                           tiles launches four POOL_PUSHes and four ENQ_PTRs to pools and rings of
                           its own at tile 1. Every command must complete OK and be scored.
top_grant_pile             On three tiles with GRANT_BUDGET 0xffff at both homes, tile 0's memory
                           answers nothing for 3,000 cycles while every core of tile 0 launches four
                           2,048-byte ENQs alternating between tiles 1 and 2. Every ENQ must complete
                           OK and be scored.
top_backpressure           Every port model slow at once: memory, core and L2 ready at 12%, mesh
                           delivery at 22%, mesh credit return at 20%, write responses at 50% and hops
                           up to 40 cycles. Every core of both tiles runs async payload ENQ and DEQ
                           (128 to 2,048 bytes), FETCH_ADD on shared counters and ENQ_PTR and
                           DEQ_PTR, with some sync DEQs, all scored. Two crossed GRAPH_COPYs of
                           48-object chains with the flush bit then run on the same slow ports and are
                           checked isomorphic.
top_graph_credit_bursts    Three GRAPH_COPYs of a 96-object graph (3,072 bytes) from each of cores 0
                           and 1 of both tiles into a pool on the other tile, core 0 one at a time
                           and core 1 all at once. Meanwhile cores 2 to 7 of both tiles keep every
                           async tag and the sync slot busy with FETCH_ADDs of 1 on a counter of
                           their own at the other tile, the mesh stops returning the link credits
                           of a random set of classes to each tile for 20 to 300 cycles at a time,
                           and the chunk grants toward tile 0 are held and released as in
                           top_grant_bunching. Every copy must complete OK with its own buffer and
                           3,072 bytes and be isomorphic, one core's copies must take the pool's
                           buffers in launch order, the flushed pool must have lost exactly one
                           buffer per copy, and the k-th FETCH_ADD that a core launched must return
                           k. No record may be logged, and every link credit must be back.
top_grant_bunching         Every core of one tile runs async payload ENQs of 4 to 2,048 bytes at
                           odd offsets and DEQs of 700 or 2,048 bytes on a ring of its own at the
                           other tile, and two cores of that tile send the other way, with
                           GRANT_BUDGET 0xffff. The chunk grants toward the first tile are held in
                           the mesh and released in turns, all together after a pause of 40 to 300
                           cycles, or one at a time with one idle cycle between them. Then the two
                           tiles swap roles. Both ways of release must occur, every command is
                           scored, memory is compared, and no record may be logged.
top_hot_memory_port        Two rounds in which every core of both tiles issues 14 random sync and
                           async commands at tile 0: ENQ_PTR and DEQ_PTR on one hot ring, payload
                           ENQ and DEQ of up to 256 bytes on a ring of the core's own, STACK_PUSH
                           and STACK_POP, LIST_ENQ and LIST_DEQ, and FETCH_ADD on twice as many
                           lines as the descriptor cache holds. Tile 0's memory answers after 1 to
                           200 cycles, is ready in 40% of cycles and holds everything for up to
                           150 cycles every 100 to 600 cycles. The ring, stack and list are drained
                           after each round, every command is scored and memory compared. The link
                           words of stack and list nodes are left out of the compare, because the
                           pop results fix them only up to the last node.
top_admission_trickle      Tile 1's memory answers nothing for 3,000 cycles while every core of
                           both tiles launches 16 async and 2 sync FETCH_ADDs to tile 1, two thirds
                           on a counter of its own and the rest on fresh lines. Domain 0 must reach
                           its whole share of the table (the entries less one per domain). Memory
                           then drains at 8% ready with link credits returned in 10% of cycles.
                           The grants counter of domain 0 at tile 1 must rise by exactly the
                           commands sent, current must be 0 at the end, the k-th FETCH_ADD that a
                           core launched on its own counter must return k, every command is
                           scored, and no record may be logged.
top_log_overflow_race      Sixteen BAD_OP launches from both tiles fill tile 0's log, then six more
                           one at a time and one from every core of both tiles at once. ERR_STATUS
                           is read right after each drop and must settle at 16 records and the
                           drops counted, never above, and the records kept must be the first
                           sixteen in order. Then ERR_CLEAR is written 0 to 47 cycles after the
                           launch write of one more BAD_OP on a full log. Each time the log must
                           hold either nothing or that record and count nothing lost, both must be
                           seen across the sweep, and a refill to 18 records must keep the first
                           16 since the clear and count 2 lost.
top_deq_late_bytes         Tile 0 issues eight sync DEQs of 2,048 bytes on handles of model home 2.
                           The home answers each with N bytes (N drawn from 1 to 1,024) in DATA
                           packets of 1 to 512 bytes and a RESULT of MEM_ERROR with zero words and
                           pushed set, sent 300 cycles before the first packet in even cases and
                           right after the last in odd ones. The same core then issues a DEQ into
                           the same buffer on model home 3, answered OK after 400 cycles with
                           bytes of its own. The first DEQ must complete only with its N bytes at
                           the destination, the second must leave its own bytes there, and no
                           record may be logged.
top_deq_pushed_clear       A model home answers a sync DEQ with BAD_DESC, zero words and pushed
                           clear, and sends no data. The DEQ must complete within 2,000 cycles
                           with its destination unwritten, and no record may be logged.
top_deq_empty_packet       A model home answers a DEQ OK with result 1 = 0 and pushed set, once for
                           an empty element and once for a command length of 0, and sends the
                           empty DATA packet (last set, total 0, ``dst_addr`` rounded down to a
                           beat) 300 cycles later. The DEQ must still be open when the packet is
                           sent and complete OK after it, with nothing written and no record.
top_deq_pool_full_zero     Tile 0 dequeues an empty element from a payload ring of tile 1 whose
                           embedded pool is full, while the mesh holds every bulk flit toward
                           tile 0 for 900 cycles. The DEQ must complete BAD_DESC with result 1 = 0
                           only after its empty DATA packet has reached tile 0, and tile 0 may log
                           nothing.
top_deq_behind_fault       An ENQ_PTR of tile 1 writes a slot of a payload ring of tile 1, and
                           memory answers that write with SLVERR after 400 cycles. A DEQ from tile
                           0 of the ring's 200-byte element is decided while the write is out, and
                           the mesh holds bulk flits toward tile 0 for 900 cycles. The DEQ must
                           complete MEM_ERROR with zero words only after its 200 bytes are at the
                           destination, and the ENQ_PTR MEM_ERROR. Tile 0 may log nothing and tile
                           1 only the write error.
top_cq_timeout_head        One core's queue has 16 entries, count 8 and timeout 400. The write of
                           entry A of an async FETCH_ADD is answered at t, a second FETCH_ADD about
                           100 cycles later writes entry B, and the core writes CQ_HEAD past A at
                           t + 302. The level must rise 400 cycles after the write response of B,
                           from 4 cycles before to 12 after, and never before the head write.
top_cq_timeout_head_four   The same with four entries about 50 cycles apart and the head moved past
                           two. The level must rise 400 cycles after the third entry was written.
top_park_ring_fault        Two DEQ_PTRs of tile 0 with a budget of 0x1000 park 600 cycles apart on
                           an empty pointer ring of tile 1 (4 slots, wait bound 4). 300 cycles
                           later an ENQ_PTR of tile 1 without a budget writes a slot that memory
                           answers with SLVERR, and a DESC_INVALIDATE of the ring follows its
                           completion. The ENQ_PTR and the first waiter must complete MEM_ERROR
                           with zero words, the invalidate MEM_ERROR and the second waiter
                           CANCELLED. Tile 0 may log nothing and tile 1 only the write error.
top_park_pool_fault        The same with two POOL_POPs parked on an empty standalone pool and a
                           POOL_PUSH whose pool array write fails.
top_park_embedded_fault    The same with two payload ENQs of 64 bytes parked on the empty embedded
                           pool of a payload ring and a failing POOL_PUSH to that pool.
top_park_two_wakes         Two DEQ_PTRs park on an empty ring as above, then one core of tile 1
                           launches two async ENQ_PTRs back to back. All four must complete OK,
                           the waiters with the two values in launch order, and no record may be
                           logged.
top_random_all_sN          Three tiles, seeds 1 to 6 of each build. Every core runs six rounds of six
                           random commands of every class, sync and async, on shared structures of
                           all homes. Ring slots, a pool array and payload buffers fail in every
                           other round, ENQ sources and DEQ destinations at random, and one tile's
                           engine is reset alone. Each round is scored and memory is compared. A last round runs only where the draws left a
                           class without a sync or an async issue, and issues it that way. Every
                           class must then have been issued both ways.
top_random_lists_sN        The same with list queues of the queue manager in the mix.
=========================  ==============================================================================

Concurrent pushes to one pool can take either order, and no result shows which. The entries of a
pool array below top are therefore compared as a multiset, and an entry at or above top must hold a
buffer that the pool held at some time. Ring slots are treated the same way, because enqueues that
overlap in time publish in an order that no later dequeue need reveal. The live slots between head
and tail are compared as a multiset, and every other slot must hold a value that the ring has held.
Tops, heads, tails and every other byte are compared exactly. This holds for a ring faulted in the
round as well, whose line the model masks, as long as memory's head and tail equal the model's. Its
slots are compared byte by byte otherwise. For example, ``top_random_all_s1`` has three ENQ_PTRs
from three cores within four cycles on a ring whose slot write fails later in the round, and memory
holds their values in another order than the model chose.

A payload ring holds its buffers in its slots and its embedded pool together. When two enqueues
publish in the other order than the model chose and a later DEQ then fails on its destination,
the buffer that goes back to the pool is another one in the model, and result 0 of a MEM_ERROR does
not name it. The buffers of the live slots are therefore counted together with the pool entries
below top as one multiset, and each live slot must hold a value that the ring has held.

A dequeue with a wait budget may take its first phase before the enqueue that later wakes it, so
the scoreboard orders an enqueue before the dequeue that received its value only when the dequeue
could not wait.

A DEQ that fails on its destination does not name the element it took. When two elements pass
through one buffer, the results then allow either DEQ to have taken either element, and only the
bytes of the OK DEQ's destination tell which. The random test writes every DEQ destination once, so
there the search also drops an order in which an OK DEQ leaves its destination unlike memory. For
example, in ``top_random_all_s6_small`` in Verilator a parked 4-byte DEQ and a later 64-byte DEQ
that failed on its destination both took buffer 0x2010004080 of tile 2's payload ring, one with a
100-byte element and the other with a 64-byte one. Before this check the search gave the 4-byte DEQ
the later element and the memory compare of round 0 failed.

An ENQ or DEQ that completes OK names in result 0 the buffer that its first phase took, and a DEQ
names in result 1 the bytes it delivered. The search compares them as soon as it takes the first
phase or the retry of a waiter, and drops an order that gave the operation another buffer or
element there, instead of after every move up to its second phase. A command that completed EMPTY
or FULL is never parked by the search, because a waiter leaves its list only woken, timed out or
cancelled. The parked commands count as a set in the hash of states that led nowhere. None of
these changes the orders that the search accepts.

For example, in round 5 of ``top_random_all_s5_small`` 28 commands met on tile 0's payload ring,
three ENQs waited on its empty pool and two payload ENQs completed MEM_ERROR and returned their
buffers. The engine's order was legal, and the search accepted it when it was given move by move,
but without these changes it gave up after 200,001 moves. With them, ``make test
TESTS=top_random_all_s5_small`` passes with at most 399 moves on one handle, and ``make test
TESTS=top_random_all_s6_small`` takes 109,402 moves for the 27 commands on tile 0's payload ring in
round 1. Later rounds see other traffic after such a change, because the search draws from the
test's random state.

Operations decided behind a failing access before the handle showed as faulted keep their own
changes, and results do not always tell which operations those were. When a ring becomes faulted
during a check, its line is masked and its slots are compared exactly, so the search accepts an
order only if it leaves every slot of the ring as memory holds it, and otherwise backtracks. For
example, an ENQ_PTR that completes MEM_ERROR behind a failing slot write may or may not have
written its own slot, and memory decides which. Between the rounds of the random test, every slot
of a ring that passed its compare is taken from memory, stale ones included, so that a ring that
faults in a later round starts from what memory holds.

An operation decided behind a failing read before the fault was marked may also have parked, when
the read had taken the ring's last element, and nothing on the faulted handle wakes it again. The
search therefore lets a command that completed TIMEOUT or CANCELLED park in that place. For
example, in round 1 of ``top_random_all_s6_small`` in Verilator a DEQ_PTR with a wait budget on
tile 2's pointer ring, launched 15 cycles after a DEQ_PTR whose slot read failed, parked and
completed TIMEOUT. Behind a failing write every such operation completes MEM_ERROR instead.

Random tests in Verilator
-------------------------

The random tests are left out of ``make coverage`` by default, but ``make coverage TESTS=a,b`` runs
them, because a list of tests bypasses both the long-test filter and ``COV_SET``. Verilator draws
other numbers from ``$urandom`` than the simulator, so each seed is a second random run. The runs
below used the model that ``make coverage`` builds and its run step (``scripts/run_coverage.sh
--run``, one test at a time, ``TEST_TIMEOUT=6000``), at most three at once on a machine that other
jobs loaded far beyond its eight cores, so wall seconds run up to three times the processor seconds.
The two changes are the scoreboard's destination check and its park behind a failing read (Tests,
above). In Verilator ``top_random_all_s6_small`` failed in round 0 (512 s, 162 processor seconds)
before both and in round 1 (233 s, 199 processor seconds) before the park move. After both changes
all 14 random tests were run in Verilator on one tree of this round (the tree of the last RTL
change, with the two changes), with the two models built first (1,307 and 1,350 s), three tests at
once at low priority beside the final ``.ci/run``; all 14 pass. The same 14 pass in the simulator
in that ``.ci/run`` (``make test``).

=============================  ==============================
Test                           Verilator, wall (processor) s
=============================  ==============================
top_random_all_s1_small        pass, 1,015 (459)
top_random_all_s2_small        pass, 523 (189)
top_random_all_s3_small        pass, 419 (172)
top_random_all_s4_small        pass, 2,949 (714)
top_random_all_s5_small        pass, 364 (148)
top_random_all_s6_small        pass, 265 (249)
top_random_lists_s2_small      pass, 184 (183)
top_random_all_s1              pass, 2,176 (283)
top_random_all_s2              pass, 2,054 (179)
top_random_all_s3              pass, 240 (186)
top_random_all_s4              pass, 344 (209)
top_random_all_s5              pass, 206 (167)
top_random_all_s6              pass, 538 (161)
top_random_lists_s1            pass, 525 (137)
=============================  ==============================

Memory port unit tests
----------------------

The memory port's own testbench (``dv/unit/mem_port/tb_aln_mem_port.sv``) drives the six
requesters against an AXI4 memory model that answers every read and every write after its own
random latency, and performs writes of one AWID in their order. Each read is checked against a
reference that takes every access in the order the port accepted it, which is the issue order of
the specification (Two accesses to one memory word). Every test runs in both builds, the Small
one with the suffix ``_small``.

==========================  ==========================================================================
Test                        Stimulus and check
==========================  ==========================================================================
mem_port                    Directed cases first: same-line writes issue on consecutive cycles, a read
                            after a write and a write after a read of the same word wait, the other
                            word passes, an overlapping write joins the older write's AWID, and a write
                            over two writes of different AWIDs waits. Then 30,000 cycles of random
                            traffic with injected errors, a reset in mid-traffic and 7,500 more cycles.
mem_port_write_fill         Every write entry is taken by writes to separate lines at 400-cycle memory
                            before the first write response.
mem_port_write_order_fill   Every write entry is taken by 256-byte writes while W is held, so that all
                            of them wait in the write order at once. The data then leaves and every
                            write completes.
mem_port_read_past_write    Unrelated reads issue ahead of writes that wait for a write entry, and reads
                            of a written word from five requesters wait for its response.
mem_port_read_hol           Three, then four reads wait for writes. The requester's next five reads
                            issue at most two cycles apart and its later writes issue, all before the
                            first write response. Then the read room case: five requests are taken on
                            consecutive cycles while every read ID is out.
mem_port_shares             At equal shares a waiting access sees at most one burst of every other
                            requester, and with shares 1 to 6 each requester's share of bursts is
                            within 5% of its weight.
mem_port_stale_hazard       Requester 3 keeps every write entry busy with writes that memory holds
                            for 300 to 600 cycles, and requesters 0, 4 and 5 send fast reads, all at
                            equal shares. In each of 100 trials a read of requester 2 waits for a
                            write of requester 1 to the same word, which memory answers after 100
                            cycles, so that the write's entry is free for one of the held writes.
                            The read must reach AR at most 15 cycles after the write response (10
                            cycles plus one burst of every other requester). The same follows for
                            a write waiting for a read while requester 3 keeps every read ID busy.
mem_port_order              Four phases of 4,000 cycles in which every requester reads and writes 1 to
                            16 bytes within the same 40 bytes, so nearly every access overlaps an
                            older one. Requester 0 mostly reads, so its reads wait in its first slot
                            while the others write those words. Latencies are 1 to 30 or 10 to 80
                            cycles, and in two phases every read takes 40 cycles more, so that a
                            younger write often lands before an older read. Each read is checked
                            against the accepted order, and after each phase every byte of memory
                            must hold the last write accepted for it.
==========================  ==========================================================================

Error coverage
--------------

A row of the Errors table of the specification counts as covered when a top-level test makes the
error, checks the status and, where the error is logged, reads the record back and checks its
code, core, opcode and address. EMPTY, FULL, TIMEOUT, CANCELLED and a graph copy that ends EMPTY
have no log code.

================================================  ===========================  =========================
Errors table row                                  Status checked by            Record checked by
================================================  ===========================  =========================
Rights violation, DENIED                          top_denied,                  top_notify_error_log
                                                  top_denied_cached,           (code 3, a local and a
                                                  top_window_pointer,          remote core)
                                                  top_notify_error_log
Bad descriptor or opcode, BAD_DESC and BAD_OP     top_notify_error_log         top_notify_error_log
                                                                               (codes 7 and 8)
Empty or full without waiting, EMPTY and FULL     top_local_ptr, top_atomics   not logged
Wait budget spent, TIMEOUT                        top_error_table              not logged
Invalidated while waiting, CANCELLED              top_park_flush               not logged
Read error before the structure changed           top_slverr,                  top_notify_error_log
(descriptor fill)                                 top_notify_error_log         (code 5)
Source read error during a payload enqueue        top_slverr,                  top_payload_records
                                                  top_enq_read_error,          (code 5, fails)
                                                  top_payload_records
Write error during a payload enqueue (the         top_error_table,             top_error_records
buffer at the home)                               top_error_records            (code 6)
Read error after the handle moved on (ring        top_error_table,             top_error_records
slot, pool entry)                                 top_error_records            (code 5)
Write error on a structure word (ring slot)       top_slverr,                  top_notify_error_log
                                                  top_notify_error_log         (code 6)
Write error on a descriptor writeback             top_error_table,             top_error_records
                                                  top_error_records            (code 6)
Graph errors, output buffer back in its pool      top_error_table (TYPE),      top_error_records
                                                  top_graph_errors (SIZE,      (TYPE),
                                                  SPACE, ADDR, EMPTY)          top_graph_errors
Invalidate of a faulted handle, MEM_ERROR         top_slverr, top_error_table  top_error_records (with
                                                                               a failing writeback)
Write error on an ENQ_PTR slot consumes the slot  top_slverr                   top_notify_error_log
Write error at a DEQ destination                  top_deq_write_ack,           top_payload_records
                                                  top_payload_records          (code 6, fails)
================================================  ===========================  =========================

The graph failures reached are GRAPH_TYPE (a type of size 0), GRAPH_SIZE, GRAPH_ADDR for a pointer
off the tile and for one off the domain's windows, GRAPH_SPACE for a full output area and for a
region of 0 bytes, and EMPTY from a local and a remote destination pool. GRAPH_SPACE from a full
worklist or hash, from a region too small or unaligned for a spill, and MEM_ERROR on an object or
the scratch region are not reached at the top level.

======  ===================================  ==================================================
Code    Record                               Tests that read it back
======  ===================================  ==================================================
1       launch busy                          top_notify_error_log
2       launch rights                        top_notify_error_log
3       denied                               top_notify_error_log
4       bad packet                           top_bad_packets (fails),
                                             top_partner_reset (fails)
5       memory read error                    top_notify_error_log, top_error_records,
                                             top_payload_records (fails)
6       memory write error                   top_notify_error_log, top_notify_cq_slverr,
                                             top_error_records, top_payload_records (fails)
7       bad descriptor                       top_notify_error_log
8       bad opcode                           top_notify_error_log
9       graph error                          top_error_records, top_graph_errors
10      data out of range                    top_bad_packets (fails)
11      async launch, queue disabled         top_notify_error_log
12      completion dropped                   top_notify_error_log, top_notify_cq_slverr
13      watermark event dropped              top_notify_error_log, top_notify_watermarks
======  ===================================  ==================================================

Four of the new tests fail on the design in both builds and stay in the list. In top_bad_packets
a GRANT for an idle slot is not dropped (the tile sends DATA for it and the receiver logs code 10
instead of the expected code 4), the record of a cut CMD reads back X in its opcode and address,
and both code-10 records name core 0 instead of the launching core. In top_payload_records every
payload record names tile 0 core 0, a destination write error records address 0, and a source
read error on the home tile records a local address without the tile bits. In top_partner_reset
the record of a cut DATA packet carries the packet's destination address instead of 0.

In the Large build top_grant_pile stops when the descriptor cache's assertion
``MissProgress_A`` fires on tile 1, whose own memory is never held. The Small build passes.

Cover points
------------

==================================  =========================================  ===================
Cover point                         Where                                      Test
==================================  =========================================  ===================
Each opcode completes OK            scoreboard, per opcode and status          all
EMPTY, FULL, CAS_FAIL, DENIED       scoreboard                                 local_ptr, atomics,
                                                                               denied
MEM_ERROR on payload, fill, slot    scoreboard                                 slverr
A parked waiter is woken            scoreboard (wake move taken)               atomics
Payload at 4, 128, 2,048, 4,096 B   test                                       remote_sync, async
Unaligned source and destination    test                                       remote_sync, async
Held sync read with other IDs       core model                                 random
Interrupt raised                    ``IrqSeen_C``                              remote_async
Bulk class used                     ``BulkFlit_C``                             remote_sync
Classes interleaved at a tile       mesh model                                 remote_sync
Credit stall (no credit, flit)      mesh model                                 random
Out-of-order memory responses       memory model                               all
Reset in mid-traffic                test                                       reset,
                                                                               reset_first_cycle
Resets released in either order     test                                       every test start,
                                                                               link_reset
Dirty line written back first       L2 model                                   graph
ABA pop swept 0 to 5 cycles         test                                       aba
Waiter kept across a flush          test                                       park_flush
Waiter CANCELLED by invalidate      scoreboard                                 park_flush
DENIED on a line cached elsewhere   test                                       denied_cached
DENIED on an array off the windows  scoreboard                                 window_pointer
ENQ_PTR passes a parked ENQ         test                                       wait_buffer
Table full of parked entries        test                                       parked_full
Waiting limit on an empty pool      test                                       pool_wait_limit
MEM_ERROR on a DEQ destination      scoreboard                                 deq_write_ack
Every link credit returned          mesh model                                 link_reset
Invalidate then rewrite             test                                       model_cases
Crossed graph copies                test                                       model_cases
Each reset alone, first access      test                                       reset_first_cycle
Range line commands, rights         L2 model                                   range_maint
Graph line commands, lines issued   L2 model                                   graph_maint
Level by count, by timeout, falls   interrupt controller model                 notify_coalesce
Timeout of the entry left at head   test                                       notify_timeout_oldest
Completions wait for a full queue   test                                       notify_coalesce
Watermark crossing, re-armed        test                                       notify_watermarks
Watermark event dropped             test                                       notify_watermarks,
                                                                               notify_error_log
Completion write retried, given up  memory model attempt count                 notify_cq_slverr
Error log past 16 records           test                                       notify_error_log
Error interrupt on the CTRL cores   interrupt controller model                 notify_error_log
Counter clear, occupancy per cycle  test                                       notify_counters
Packets for an idle slot, cut CMD   test                                       bad_packets
DATA outside its transfer           test                                       bad_packets
Graph failures at the top level     test                                       graph_errors
Payload error records               test                                       payload_records
Log storage reused after a clear    test                                       log_refill
Errors of three checks at once      test                                       log_refill
Held burst starting below status    test                                       status_burst
Unexpected CREDIT                   test                                       bad_packets
Dense pointer object, hash wrap     test                                       graph_set_full
Router side of a link reset alone   test                                       partner_reset
Cut DATA packet at the receiver     test                                       partner_reset
Visited set full, keys in the hash  test                                       graph_set_full
CMD cut at its sender               test                                       cmd_cut
Mover records of three kinds        test                                       sink_burst
Notice for no or a listed transfer  test                                       stray_notice,
                                                                               duplicate_notice
Receive grant buffer full           ``GrantBufferFull_C``                      grant_pile (Small)
Queue manager issue FIFO full       ``u_issue_fifo`` ``Full_C``                tracker_fill
Watermarks of a list queue          test                                       list_watermarks
Every port model slow at once       test                                       backpressure
==================================  =========================================  ===================

Cover points of the RTL
-----------------------

Every ``ALN_COVER`` and ``cover property`` of the RTL is listed below by its place, as
``make coverage`` counts it (Code coverage, How the points are counted), with one test that hits
it in Verilator. A FIFO's full point is named by the module that places the FIFO and its instance.
Points marked unreachable are hit by no test, and Code coverage, Cover points that no test reaches,
gives the reason for each. ``make coverage`` fails when this table and the RTL disagree.

===============================================  ===================================
Cover point                                      Test
===============================================  ===================================
``aln_admission.DenyWhileGranting``              ``admission``
``aln_admission.u_alloc_fifo.Full_C``            ``admission``
``aln_admission.u_credit_fifo.Full_C``           ``admission``
``aln_admission.u_result_fifo.Full_C``           ``admission``
``aln_admission_arb.BackToBack``                 ``admission``
``aln_admission_arb.PartHeld_C``                 ``admission``
``aln_admission_arb.TakeCapHeld_C``              ``admission``
``aln_admission_arb.TakeHeld``                   ``admission``
``aln_admission_arb.TakesResumed``               ``admission``
``aln_atomic_seq.FailedNodeWrite_C``             ``atomic_seq_follow``
``aln_atomic_seq.PairedWrites_C``                ``atomic_seq``
``aln_cache_maint.u_ack_fifo.Full_C``            ``top_l2_hold_small``
``aln_core_fe.RegBothSides_C``                   ``core_fe``
``aln_core_fe.u_engine_fifo.Full_C``             ``core_fe``
``aln_core_fe.u_launch_fifo.Full_C``             ``core_fe``
``aln_core_fe_read.FailedDeqWaitsForBytes_C``    ``core_fe``
``aln_core_fe_read.HeldBurstFromBelow_C``        ``core_fe``
``aln_core_fe_read.HeldReadWithOthers_C``        ``core_fe``
``aln_core_fe_read.StaleExpectDone_C``           ``core_fe``
``aln_core_fe_read.StaleResult_C``               ``core_fe``
``aln_core_fe_read.u_cpl_fifo.Full_C``           ``core_fe``
``aln_desc_lookup.BankHit_C``                    ``desc_cache_hot``
``aln_desc_lookup.ForwardHit_C``                 ``desc_cache_hot``
``aln_desc_lookup.ReadNotTaken_C``               ``desc_cache_hot``
``aln_desc_lookup.u_exec_buffer.Full_C``         ``desc_cache_hot``
``aln_desc_miss_regs.Hold_C``                    ``desc_cache_pinned``
``aln_desc_miss_regs.u_miss_queue.Full_C``       none, unreachable
``aln_desc_tags.SpareLine_C``                    ``desc_cache_spare``
``aln_graph_control.ListWait_C``                 ``graph_copy``
``aln_graph_copy.Aborted_C``                     ``graph_copy``
``aln_graph_copy.ChunksWait_C``                  ``graph_copy_list``
``aln_graph_copy.DropWaitsForFinish_C``          ``graph_copy_drop_at_finish``
``aln_graph_copy.LeftoverBufferGrantDropped_C``  ``graph_copy_leftover``
``aln_graph_copy.LeftoverChunkDropped_C``        ``graph_copy_leftover``
``aln_graph_copy.QueueFull_C``                   ``graph_copy``
``aln_graph_copy.u_chunks.Full_C``               ``graph_copy_list``
``aln_graph_hash.Collision_C``                   ``graph_copy_hash``
``aln_graph_hash.KeyHeld_C``                     ``graph_visit_fv``
``aln_graph_hash.SlotHeld_C``                    none, unreachable
``aln_graph_hash.Wrap_C``                        ``graph_copy_hash``
``aln_graph_hash.u_requests.Full_C``             none, unreachable
``aln_graph_head.Ahead_C``                       ``graph_copy``
``aln_graph_list.RefillRead_C``                  ``graph_copy_list``
``aln_graph_list.Spill_C``                       ``graph_copy_list``
``aln_graph_pack.WriteBurst_C``                  ``graph_copy``
``aln_graph_pack.u_out_beats.Full_C``            none, unreachable
``aln_graph_pack.u_out_reqs.Full_C``             none, unreachable
``aln_graph_type.EntryMiss_C``                   ``graph_copy``
``aln_graph_visit.RobFull_C``                    ``graph_visit_fv``
``aln_graph_visit.SameSetHeld_C``                ``graph_copy``
``aln_graph_visit.SetFull_C``                    ``graph_visit_fv``
``aln_graph_walk.PointerDense_C``                ``graph_copy_hash``
``aln_mem_issue.ChainedWrite_C``                 ``mem_port``
``aln_mem_issue.FiveReadsWaiting_C``             ``mem_port``
``aln_mem_issue.ReadPassesWaitingWrite_C``       ``mem_port``
``aln_mem_issue.ReadWaitsForWrite_C``            ``mem_port``
``aln_mem_issue.SixSlotsWaiting_C``              ``mem_port``
``aln_mem_issue.WaitsForOlderSlot_C``            ``mem_port``
``aln_mem_issue.WriteFollowsIssuingWrite_C``     ``mem_port``
``aln_mem_port.u_ar_fifo.Full_C``                ``mem_port``
``aln_mem_port.u_aw_fifo.Full_C``                ``mem_port``
``aln_mem_port.u_bbuf.Full_C``                   ``mem_port``
``aln_mem_port.u_rbuf.Full_C``                   ``mem_port``
``aln_mem_port.u_worder_fifo.Full_C``            ``mem_port_write_order_fill``
``aln_mem_port.u_wout_fifo.Full_C``              ``mem_port``
``aln_mesh_adapter.LinkPartnerReset_C``          ``mesh_adapter_link_reset``
``aln_mesh_adapter.LoopAndLinkData_C``           ``mesh_adapter``
``aln_mesh_adapter.u_eng_grant_buffer.Full_C``   ``mesh_adapter``
``aln_mesh_adapter.u_mover_grant_buffer.Full_C`` ``mesh_adapter``
``aln_mesh_rx.CommandCutShort_C``                ``mesh_adapter``
``aln_mesh_rx.DataEndsEarly_C``                  ``mesh_adapter_cut_data``
``aln_mesh_rx.DataEndsLate_C``                   ``mesh_adapter_cut_data_late``
``aln_mesh_rx.DataPadded_C``                     ``mesh_adapter_cut_data``
``aln_mesh_rx.GrantBufferFull_C``                ``top_grant_pile_small``
``aln_mesh_rx.GrantToIdleSlot_C``                ``mesh_adapter``
``aln_mesh_rx.PacketCut_C``                      ``mesh_adapter_link_reset``
``aln_mesh_rx.u_buffer.Full_C``                  ``mesh_adapter_link_reset``
``aln_mesh_rx.u_grant_buffer.Full_C``            ``top_grant_pile_small``
``aln_mesh_rx_log.BadPacket_C``                  ``mesh_adapter``
``aln_mesh_rx_log.RecordWaitsForLog_C``          ``mesh_adapter``
``aln_mesh_rx_log.RecordsSameCycle_C``           ``mesh_adapter_link_reset``
``aln_mesh_rx_log.u_dup_records.Full_C``         ``mesh_adapter_reset``
``aln_mesh_tx.AllClassesBusy_C``                 ``mesh_adapter``
``aln_mesh_tx.CmdCut_C``                         ``mesh_adapter_link_reset_small``
``aln_mesh_tx.DataCut_C``                        ``mesh_adapter_link_reset``
``aln_mesh_tx.DuplicateCredit_C``                ``mesh_adapter``
``aln_mover_grant.BackToBack_C``                 ``payload_mover``
``aln_mover_grant.FitPastWaiting_C``             ``payload_mover``
``aln_mover_grant.Refill_C``                     ``payload_mover``
``aln_mover_grant.RelistHoldsRecv_C``            ``mover_grant_graph``
``aln_mover_grant.StrayNotice_C``                ``mover_grant_graph_late_notice``
``aln_mover_grant.u_out.Full_C``                 ``mover_grant_graph``
``aln_mover_share.ManyActive_C``                 ``mover_grant_shares``
``aln_mover_sink_log.LogWaits_C``                ``mover_sink_port_d3``
``aln_mover_sink_log.QueueFull_C``               ``mover_sink_port_d3``
``aln_mover_sink_log.RecordLost_C``              ``mover_sink_port_d3``
``aln_mover_sink_log.ThreeRecords_C``            ``mover_sink_records_small``
``aln_mover_sink_log.TwoRecords_C``              ``mover_sink_records``
``aln_mover_sink_track.EmptyGraphError_C``       ``payload_mover``
``aln_mover_sink_track.GraphStray_C``            ``payload_mover_graph_stray_last``
``aln_mover_sink_track.RangeDropLive_C``         ``payload_mover``
``aln_mover_sink_track.RangeDrop_C``             ``payload_mover``
``aln_mover_sink_track.StrayEnd_C``              ``mover_sink_records``
``aln_mover_sink_track.StrayFromOtherTile_C``    ``mover_sink_records``
``aln_mover_sink_track.StrayTotal_C``            ``payload_mover``
``aln_mover_sink_write.u_beat_fifo.Full_C``      ``mover_sink_port_d1``
``aln_mover_sink_write.u_decision_fifo.Full_C``  ``mover_sink_port_d1``
``aln_mover_sink_write.u_seg_fifo.Full_C``       ``payload_mover``
``aln_mover_stream.EmptyPacket_C``               ``payload_mover``
``aln_mover_stream.Realign_C``                   ``payload_mover``
``aln_mover_stream.u_hdr_fifo.Full_C``           ``payload_mover_done_pairs``
``aln_mover_stream.u_out_fifo.Full_C``           ``payload_mover``
``aln_notify.CompletionDropped``                 ``notify``
``aln_notify.HeadAgeOver16Bits``                 ``notify``
``aln_notify.HeadBeforeLastEpoch``               ``notify``
``aln_notify.OtherCoreServed``                   ``notify``
``aln_notify.TimedOutOnHeadMove``                ``notify``
``aln_notify.WatermarkDropped``                  ``notify``
``aln_notify.WriteGivenUp``                      ``notify``
``aln_notify.WriteRetried``                      ``notify``
``aln_order_events.ParkAgain_C``                 ``order_table``
``aln_order_result.BothWant_C``                  ``order_table_track``
``aln_order_result.u_result_fifo.Full_C``        ``order_table``
``aln_order_sched.StandbyFire_C``                ``order_table``
``aln_order_sched.u_disp_fifo.Full_C``           ``order_table``
``aln_order_sched.u_standby_fifo.Full_C``        ``order_table``
``aln_order_table.RefusedDoomed_C``              ``top_fault_no_access_small``
``aln_order_table.RefusedHeld_C``                ``top_random_small``
``aln_order_table.SecondPhase_C``                ``order_table``
``aln_order_table.WakePhase_C``                  ``order_table``
``aln_order_track.BareAndHeadReady_C``           ``queue_mgr``
``aln_order_track.BareWaits_C``                  ``queue_mgr``
``aln_order_track.DoomedResult_C``               ``order_track``
``aln_order_track.LingerDropped_C``              ``order_track_slow``
``aln_order_track.LingerForHolder_C``            ``order_track``
``aln_order_track.RequestWaitsForSlot_C``        ``queue_mgr``
``aln_order_track.ResultWaitsForEarlier_C``      ``queue_mgr``
``aln_order_track.RoomHeldByReserve_C``          ``order_track``
``aln_order_track.TrackedWriteError_C``          ``order_track``
``aln_order_track.TrackerFull_C``                ``order_track``
``aln_order_track.u_order_fifo.Full_C``          ``order_track_fill``
``aln_order_track.u_ready_fifo.Full_C``          ``order_track_fill``
``aln_order_wait.ParkRefusedFull_C``             ``order_wait_w1``
``aln_order_wait.ParkRefusedQuota_C``            ``order_wait_w2``
``aln_order_wait.ReserveBlock_C``                ``order_wait_w1``
``aln_order_wait.ReserveExpired_C``              ``order_wait_w3``
``aln_order_wait.ReserveFirstBehind_C``          ``order_wait_w6``
``aln_order_wait.ReserveQuotaHeld_C``            ``order_wait_w1``
``aln_order_wait.ReserveTaken_C``                ``order_wait_w1``
``aln_payload_mover.DomainShareHeld_C``          ``payload_mover_share_held``
``aln_payload_mover.GraphNotice_C``              ``payload_mover``
``aln_queue_mgr.BareCompletion_C``               ``queue_mgr``
``aln_queue_mgr.DoomedResponseQuiet_C``          ``queue_mgr_mem_error``
``aln_queue_mgr.DoomedResponse_C``               ``queue_mgr_mem_error``
``aln_queue_mgr.ResponseTracked_C``              ``queue_mgr``
``aln_queue_mgr.StallCover_C``                   ``queue_mgr``
``aln_queue_mgr.WaitForRoom_C``                  ``queue_mgr_room``
``aln_queue_mgr.WakeHeld_C``                     ``queue_mgr``
``aln_queue_mgr.WatermarkCover_C``               ``queue_mgr``
``aln_queue_mgr.WriteKeepsToken_C``              ``queue_mgr``
``aln_queue_mgr.u_issue_fifo.Full_C``            ``queue_mgr``
``aln_queue_mgr_watch.DoomedEntry_C``            ``queue_mgr_list_link_error_small``
``aln_queue_mgr_watch.RecordWithOpenWrite_C``    ``queue_mgr``
``aln_queue_rsp.MaintMoveWaits_C``               ``queue_mgr``
``aln_regs.ErrorsSameCycle``                     ``regs``
``aln_regs.LogFull``                             ``regs``
===============================================  ===================================

Formal proofs
-------------

``make formal`` runs every ``formal/*/*.sby`` with SymbiYosys at the Tiny size (``ALN_TINY``: 4
ordering table entries, 2 domains, 4-slot rings), as many at once as the machine has cores. A
proof in prove mode (abc pdr) holds for runs of any length from reset. A bounded proof holds for
its depth in cycles from reset, and Known issues gives the reason for each depth. A proof that
ends undecided or runs out of time fails the target. The covers in ``formal/*/measure`` find the
first cycle of the longest sequences that a bound must reach, and one run there takes the gap
proof with room as a free input. They take many minutes, so they are run by hand (``sby -f``) and
not by ``make formal``. On this tree ``make formal`` passed every proof below in 1,726 and 1,886
processor seconds (``JOBS=6`` and ``JOBS=2``), and Known issues gives the share of each proof.

Every proved property also runs in ``make test`` as a concurrent assertion. It is either in the
RTL, in a checker that the unit bench binds into the unit (``dv/unit/<unit>/*_props.sv``), or in
the proof harness itself, which a unit test drives with random legal inputs. A checker keeps the
harness's expression and only widens it to the bench's sizes. Tests are named by their prefix
(``admission*`` is every test of ``dv/unit/admission/files.f``) in both builds.

====================================  ========================================  ===========  ============================================  ===============
Proof                                 Property                                  Result       Assertion in simulation                       Tests
====================================  ========================================  ===========  ============================================  ===============
``admission/admission``               At most 4 entries and 2 takes in use, no  unbounded    ``TableLimit``, ``TakeLimit_A``,              admission*
                                      domain above its quota, flat round-robin               ``FlatRoundRobin`` in the RTL,
                                      order among the sources of a class (any                ``QuotaHeld_A`` (``aln_admission_props``)
                                      table parts)
``admission/admission_gap``           Every class granted within its gap bound  16 cycles    ``GapBound``, ``WaitBound`` in the RTL        admission*
                                      (weights up to 3, any table parts)        (too short)
``order_table/order_table``           Never two operations of one handle        14 cycles    ``OneHolderPerHandle_A``,                     order_table*
                                      between dispatch and done, first phases                ``FirstPhasesInOrder_A``,
                                      in arrival order per handle, no dispatch               ``NoDispatchWhileHeld_A``
                                      of an entry that holds the token (2                    (``aln_order_table_props``)
                                      handles)                                  (no wake)
``order_table/order_table_cover``     A token passed on and a second phase      cover, 14    none (reachability)
                                      dispatched
``mesh_adapter/mesh_adapter``         Link credits of every class in 0 to 16,   24 cycles    ``LinkCreditRange_A``,                        mesh_adapter*
                                      and our count plus the partner's debt                  ``LinkCreditNoUnderflow_A`` and
                                      equal to its buffer                                    ``ReturnRange_A`` in the RTL,
                                                                                             ``CreditsAgree_A``, ``PartnerOwesRange_A``,
                                                                                             ``PartnerMaySendRange_A``
                                                                                             (``aln_mesh_credit_props``)
``mesh_adapter/mesh_adapter_cover``   Both ends back to full credit on every    cover, 24    none (reachability)
                                      class
``queue_mgr/queue_mgr``               Ring: every dequeue returns the oldest    23 cycles    harness assertions (``DequeueOrder_A``,       queue_mgr_fv*
                                      element, the ring holds what the shadow                ``RingCount_A``, ``PoolConserved_A``,
                                      holds, the pool conserves its buffers                  ``PoolPopValue_A``, ``PoolTop_A``,
                                      and pops its top, FULL and EMPTY only                  ``NoSpuriousFull_A``, ``ErrorCompletes_A``,
                                      when true, a failed access completes                   ``FaultedCompletes_A``,
                                      MEM_ERROR and faults the handle, a                     ``FaultedNoAccess_A``)
                                      faulted handle completes MEM_ERROR with
                                      no line write or access (no tracked
                                      writes)
``queue_mgr/queue_mgr_track``         Ring with tracked writes: the ring, pool  17 cycles    harness assertions (the ring, pool and        queue_mgr_fv*
                                      and fault properties above, a completion               fault assertions above,
                                      handed over finds a free slot, a faulted               ``TrackTakeFree_A``,
                                      handle hands no write to the tracker,                  ``FaultedNoTrackedWrite_A``,
                                      and an operation dispatched behind a                   ``DoomedCompletes_A``)
                                      tracked write that fails completes
                                      MEM_ERROR
``queue_mgr/queue_mgr_list``          List: dequeues in order, nodes and        20 cycles    harness assertions (``ListDequeueOrder_A``,   queue_mgr_fv*
                                      buffers conserved, head and tail links    (too short)  ``ListCount_A``, ``NodesConserved_A``,
                                      right, FULL only at capacity, a failed                 ``ListEnds_A``, ``ListFull_A``, the pool and
                                      link read leaves the list as it was,                   fault assertions, ``TrackTakeFree_A``,
                                      faults as for the ring, and with                       ``FaultedNoTrackedWrite_A``,
                                      tracked writes a completion handed over                ``DoomedCompletes_A``)
                                      finds a free slot and an operation
                                      dispatched behind a tracked write that
                                      fails completes MEM_ERROR
``graph_visit/graph_visit``           A key joins the object list once per      32 cycles,   harness assertions (``RecordOnce_A``,         graph_visit_fv*
                                      traversal (a lookup after its insert      on-chip      ``HashCopyOnce_A``, ``RecordFromHash_A``,
                                      finds it), the hash gets at most one      table only   ``OnChipNotInHash_A``), and
                                      copy and none of a key held on chip                    ``InsertOnce_A``, ``FoundOnlyInserted_A`` of
                                                                                             the hash harness
====================================  ========================================  ===========  ============================================  ===============

The queue manager's harness has one handle. Its ring or list and its pool may start with any fill,
memory may answer any access with an error, and a tracked write's data beat may wait up to 3 cycles.
The harness also plays the completion tracker. In the list proof and in
``queue_mgr/queue_mgr_track`` it shows room while two slots beyond the reservations are free, as the
tracker does, and a completion handed over takes the lowest free slot. When it comes with a write,
the write leaves with the slot's tag and the slot shows open in the watch until memory answers it,
once, with or without an error. An answered slot frees in the next cycle. A failed one frees only
after the descriptor cache has marked the fault, 3 cycles after the error, and after the operation
that held the token at the mark has given it up. Decisions therefore run behind open writes of the
handle, and a write that fails dooms them. The ring proof ``queue_mgr/queue_mgr`` gives the tracker
no room, so every write keeps its token until it is answered and the watch shows no open write. The
two ring proofs run the same ring and pool, the one with the tracker to a shorter bound. Known
issues gives the reason for each bound.

The shadow checks hold until the handle is faulted or a tracked write fails. From then on every
operation dispatched with the fault must complete MEM_ERROR with no line write and no memory
access, and every operation dispatched behind the failed write must complete MEM_ERROR unless its
completion goes to the tracker (``DoomedCompletes_A``). A failed link read of a list dequeue
leaves the list as it was and does not fault the handle, so the list checks go on after it. The
tests ``queue_mgr_fv*`` drive the same harness, ring and list, with the tracker's room and random
legal inputs, and fail unless completions are handed to the tracker and decisions are taken behind
its open writes.

The graph proofs follow one watched key through a discovery pass. The hash's memory is a model of
32 slots that keeps only whether a slot is valid and whether it holds the watched key. A valid slot
without it reads as some other free key, which allows more than real memory. The rewrite pass and
offset updates are not covered.

Specification points still open
-------------------------------

The tests assume the following where the specification is silent, and change when it is settled:

* A DESC_INVALIDATE of a faulted handle is expected to complete MEM_ERROR whether or not its
  writeback fails again.
* A write error on an ENQ_PTR slot is expected to consume the slot (tail advances).
* The DENIED check is taken over the whole 64-byte line of the handle.
* The bit positions of a standalone pool's word 3 (wait bound, armed bits, event core, watermarks)
  are taken from ``aln_pool_desc_t``. The armed bits are engine state and are not compared.
* The specification gives GRAPH_SPACE for an object that would end past the output area, and the
  tests take this to hold for a region of 0 bytes as well.
* The L2 port does not state that ``l2_req_valid_o`` and ``l2_req_o`` hold until
  ``l2_req_ready_i``, so the L2 model does not check it.
* With the flush bit set, a graph copy is expected to have written back every dirty source line
  when it completes OK, and never to read a line that the L2 holds dirty.
* A range command of 0 bytes is expected to complete OK without any line command.
* The handle of a range command is taken as the first byte of the range, which need not be
  line-aligned.
* GRAPH_WRITEBACK and GRAPH_INVALIDATE may send more than one command for a line that holds
  parts of two objects, and result 0 is expected to count every command sent, not distinct lines.
* The watermark crossing rule (at or past a mark, and where a mark is re-armed) is not stated. The
  tests move each level well past its mark and back to the middle of the band, and give unused
  marks 0 (low) and 0xffff (high).
* No latency is stated from an entry write to the level. The interrupt controller model allows 128
  cycles after the entry reaches memory. The timeout is checked exactly against CQ_TAIL instead.
* After a clear through CTRL, current keeps the entries held at that time and peak restarts from
  current.
* The 48-bit counters wrap only after 2^42 cycles or more, and software cannot preload them, so no
  top-level test reaches a wrap. The register unit test regs_wrap is built with narrow counters so
  that every counter wraps.
* The record of a RESULT for an idle slot names the local core, but whether its tile field holds
  the sender or the receiving tile is not stated, so both are accepted. A GRANT carries no opcode,
  so the opcode of its record is not checked.
* A DATA packet outside its transfer is expected to end its command MEM_ERROR, for a DEQ as for an
  ENQ.
* The address of a code-9 record is stated as the object or type entry that failed. For GRAPH_SIZE
  and GRAPH_SPACE any object of the graph is accepted (and SCRATCH_BASE for GRAPH_SPACE), and for
  GRAPH_ADDR the object that holds the pointer or the pointer's target.
* Whether a CMD cut by a reset of its sender's router side is sent again is not stated. A command
  that completes must complete OK and once, and a lost one must keep its tag busy. The later
  commands of the cut core to the same home are not checked, because its request credit for that
  home may stay out.
* The tile that keeps the record of a payload read or write error is not stated. The tests accept
  it at either end of the transfer but expect exactly one.
