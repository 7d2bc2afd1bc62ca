=========================
Dulnain-RNIC Known Issues
=========================

1. Failing tests
================

Every test that fails is listed in the following table with its reason. A test
named in the Test column is expected to fail, and ``make test`` reports it as
XFAIL without failing. The list is kept true: a listed test that passes fails
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Item
     - Test
     - Reason
   * - QPs evicted while they are staged
     - ``top_ctx_thrash``, ``top_ctx_evict_staged``
     - A QP whose context is evicted and filled again while a staging context
       holds it sends a packet of the wrong length or a second copy of a WQE
       (``top_ctx_evict_staged``), and a READ response appears that the model
       does not expect (``top_ctx_thrash``). This is not traced yet. A fill
       clears the scheduler's record of the slot, so a staging context that
       still holds the slot may go on with its old copy.
   * - Errors and flush
     - ``top_error_flush``, ``top_rnr_retry``
     - The failing QP's WQEs are not all sent within the test's wait, so the
       error path is not reached, and after an RNR pause the scheduler's WQE
       PSN ranges are not contiguous.
   * - Requests dropped at the receive cap are recovered slowly
     - ``top_write_then_read``, ``top_fence_read``, ``top_rx_cold_qp``
     - A request dropped at the receiver's per-QP cap (specification, section
       10.4) leaves the sequence-NAK flag set, so a resend that is dropped again
       draws no second NAK (rule R12) and only the retransmit timer recovers it.
       The tests wait less than that timer.
   * - Many READs outstanding
     - ``top_read_depth``
     - Engine A stops after 455 of its 1,024 READ requests and sends nothing
       more.
   * - Losses and late acknowledges
     - ``top_read_loss``, ``top_late_ack``
     - After a lost READ response the responder sends an ACK ahead of the
       resent READ response (specification, section 8.2), and after a late ACK
       the reliability checker fails and a flushed CQE appears where none is
       due.
   * - Post order under slot budgets
     - ``top_budget_wakeup``
     - A QP whose slot budget is full sends a READ request at the PSN where its
       earlier WRITE was due, so post order is lost on the wire. The unit tests
       of the doorbell manager and the prefetcher cover the wakeup race itself.
   * - Rate limiter not built
     - ``top_rate_wake``
     - The per-QP rate limiter of the specification (section 7.5) is not built.
   * - Performance targets not met
     - ``top_line_rate``, ``top_shares``, ``top_isolation_across``,
       ``top_isolation_within``, ``sched_rates``
     - Under full load the receivers drop requests at their RX room and
       per-QP cap, and the resends do not match the lossless model of the
       top-level tests. The payload buffer's row write skid also overflows
       when many payload reads land interleaved (``top_shares`` and both
       isolation tests). In ``top_line_rate`` engine A sends no frame in the
       measurement window after B has dropped one request. A's packet table
       and class 0's cells are empty, but the payload buffer keeps a class 0
       waiter (slot 428, its pass count at the limit) that never asks again,
       so every other cell request of the class is refused while the staging
       contexts keep retrying. How that QP left staging without withdrawing
       its claim is not traced yet. In the scheduler's
       own test one QP of 4,096-byte WRITEs reaches 69.06 frame bytes per
       cycle against 78, because a QP is staged again only after its commit,
       about 60 cycles a packet. 64-byte SENDs over 64 QPs reach 0.071
       packets per cycle against 0.5, because the per-QP state port takes one
       operation a cycle and a one-packet WQE needs six.

2. Open cases
=============

The faults and gaps known in the design are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Request staging and the per-QP state port
     - Staging keeps 16 packets of different QPs in flight with their key
       checks answered in any order, but every packet still takes
       ``LOAD_QP``, ``LOAD_WQE`` and ``COMMIT`` on the single operation port of
       the per-QP state, which also takes WQE arrivals, reliability commands
       and slot frees. Small packets are limited by that port.
   * - Key cache thrash between neighbouring regions
     - A translation line is tagged with its key's slot, so QPs whose regions
       share a line evict each other's translations. The key cache also drops
       a fill when its holding line is busy.
   * - Per-QP rate limiters not built
     - The tokens field is kept, but ``RATE_LIMIT_EN`` has no effect and
       ``FLAGS`` bit 5 is ignored in every build.
   * - QPs of one class waiting on a dead peer
     - Each class keeps 8 WQE slots and holds at most 384, which protects the
       other classes (``top_dead_peer``), but dead-peer QPs of one class can
       still take that class's 384 slots. Releasing the slots of QPs that wait
       on their peer is not built.
   * - Requester reliability handles one event at a time
     - About 8 cycles per ACK or response plus 2 per retired WQE, and one
       placement piece at a time for READ responses. Enough for 4 KB messages,
       too slow for 64-byte READ responses at line rate.
   * - Host memory errors of most DMA clients are fatal
     - The user field of a failed transfer does not carry the QP, so the
       completion engine treats the error as fatal instead of moving one QP to
       ERROR. ``STATUS.FATAL`` is not driven.
   * - Notice queues without back-pressure
     - ``qperr``, ``rqflush`` and ``dmaerr`` notices have short queues. A burst
       beyond them is lost, which the bound checkers flag.
   * - Atomics to one address ordered by key check
     - Atomics to one address run one at a time, but in the order their key
       checks finish rather than strictly in commit order (specification,
       section 10.3).
   * - QP access flags for remote write and read
     - Only the remote-atomic flag of the connection segment is checked. Remote
       writes and reads are checked against the key's rights only.
   * - Timing at 320 MHz
     - Every unit meets the clock by its layout estimate, the scheduler with
       63 ps of slack at the slow corner (``make synth-unit UNIT=dn_sched``).
       Under ideal clocks the scheduler's ring select from ``class_room``
       misses by 0.45 ns. The full design does not synthesize yet
       (``make synth``).
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - Files over the split guide
     - A few modules exceed about 600 lines of logic (the context cache top,
       the scheduler's staging and per-QP state, the reliability engine and
       the responder's placement).
   * - X propagation in tests
     - Tests start the design from a random two-state value, so undefined
       values inside the design are not seen in ``make test``.
   * - Cycle watchdogs longer than the wall-clock limits
     - A hung two-engine test ends on the wall-clock limit of ``make test``
       rather than on its cycle watchdog, because the simulator runs a few
       hundred two-engine cycles a second under load.
   * - Coverage and formal not in CI
     - ``make coverage`` measured 95.0% of lines and 95.8% of branches over the
       unit tests, but it does not pass while top-level tests fail, and a full
       run takes longer than CI allows. ``make formal`` passes its four jobs
       one by one (the bitmap and payload buffer jobs are bounded, at depths
       12 and 25), and has not been timed as one run.
