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
   * - Hot queue (``perf_hot_queue``, ``make test``)
     - at most 8 cycles per enqueue
     - HOTQ_LARGE
     - HOTQ_REASON
   * - Payload rate (``perf_payload``, ``make test``)
     - at least 85% of the link rate
     - PAY_LARGE
     - PAY_REASON
   * - Isolation, aggressor (``perf_isolation_aggressor``, ``make test``)
     - victim p99 at most 1.2 times solo
     - ISO_LARGE
     - ISO_REASON
   * - Clock (``make synth``)
     - 1,739 ps at the slow corner
     - SYN_FIGURE
     - SYN_REASON

Failing tests
-------------

FAILING_TESTS

Features not built
------------------

- The visited table and the worklist of the graph copy do not spill to memory. A graph with more
  objects than the on-chip object list (1,024 in Large, 256 in Small) or a full visited-table set
  ends GRAPH_SPACE. A graph copy also needs a scratch region of at least its output size.
- A graph copy's output is limited to 8,191 bytes by the 13-bit length of a transfer.
- Watermark events are dropped when the notification unit's event queue of four is full.

Weaknesses
----------

- A domain can park as many operations as its quota allows. Its own further commands then wait at
  admission until a waiter times out, although the table has room. The fix needs the ordering
  table to see the quotas and to refuse a park that would use a domain's last quota entry.
- A completion queue write that keeps failing is retried without end, and completions of every core
  wait behind it. A core whose completion queue is disabled also holds up the completion channel of
  the other cores.
- The memory port issues in order apart from four park slots, so more than four accesses waiting on
  hazards at once stall the others.
- The proofs are bounded except the admission table and quota proof: the credit proof of the mesh
  adapter to 24 cycles, the grant gap of admission to 16, the ordering table to 10 and the ring and
  pool proof to 24 cycles.
- The flat source arbiter grants one domain at most every other cycle.
