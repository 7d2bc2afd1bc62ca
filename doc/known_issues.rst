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
   * - Send PSN after a context refill or a modify
     - ``top_modify_active``, ``top_ctx_thrash``, ``top_ctx_evict_staged``
     - After ``QP_MODIFY`` or an eviction and refill, a QP sends from a wrong
       PSN (0x79 where 0x0b is due, or 0), and the reliability checker fails
       its contiguous-range assertion. The send PSN is kept by the scheduler
       and saved through the context cache's dynamic half, and the fault is in
       one of the two.
   * - Errors and flush
     - ``top_error_flush``
     - The failing QP's WQEs are not all sent within the test's wait, because
       request staging waits for each key miss in turn, so the error path is
       not reached. With a longer wait the flush completes and matches the
       model, but the reliability checker rejects the PSN ranges of flushed
       WQEs, which take no PSN.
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
       resent READ response (specification, section 8.2). In the late-ACK test
       the receiver drops the 4 KB WRITE packets at its per-QP cap, so the
       held ACK lands after the whole SEND was resent, and a neighbouring QP
       sends a retired WQE again at new PSNs with no WQE range, which the
       reliability checker reports.
   * - Post order under slot budgets
     - ``top_budget_wakeup``
     - A QP whose slot budget is full sends a READ request at the PSN where its
       earlier WRITE was due, so post order is lost on the wire. The unit tests
       of the doorbell manager and the prefetcher cover the wakeup race itself.
   * - READ response placement rate
     - ``rel_read_rate``
     - Requester reliability takes back-to-back 64-byte READ responses at
       11.4 cycles each against the target of 2, because placement splits
       one response into pieces at a time (about eight cycles each) and its
       row writer writes one piece at a time. ACKs and NAKs meet the target
       (the ``rel`` test measures 2.00 cycles per event).
   * - Flushed WQEs fail the reliability checker
     - ``top_line_rate_key_fail``, ``top_no_atomic``, ``top_rnr_exhaust_rate``
     - When a QP goes to ERROR with WQEs behind the failed one, the
       reliability checker's contiguous-range assertion fails on the flushed
       WQEs' PSN ranges. In the build without atomics the statuses, events
       and the NAK of an atomic request are otherwise as specified.
   * - QP remote write and read enables not checked
     - ``top_access_flags``
     - A WRITE and a READ sent to QPs whose remote write or read enable is
       clear are executed and answered with an ACK and a READ response
       instead of the remote access NAK. The remote atomic enable is checked.
   * - Atomics from several QPs after slot reuse
     - ``top_atomic_commit_order``
     - After a first round of atomics has completed, one QP sends the atomic
       WQEs of another QP in place of its own, and B executes atomics to one
       address in the order their key checks finish, not in commit order.
   * - Wrong WQE sent after slot reuse, and receive cap drops
     - ``top_read64_rx``, ``top_fence_rate``, ``top_set_pins``
     - A QP sends READ requests with another WQE's address and rkey after WQE
       slots are reused (see ``top_slot_reuse``), and under full load the
       receiver drops requests at its per-QP cap, so a NAK and resends appear
       where the lossless model expects ACKs, and the fence test's neighbours
       run out of work inside the window.
   * - Random traffic over a lossy link
     - ``top_lossy_random``
     - After losses a QP sends a later WQE at the PSN of an earlier one, flush
       CQEs with indices never posted appear on QPs in RTS, and the
       reliability checker fails its contiguous-range assertion.
   * - Rate limiter not built
     - ``top_rate_wake``, ``top_rate_limit``
     - The per-QP rate limiter of the specification (section 7.5) is not built.
   * - Performance targets not met
     - ``top_line_rate``, ``top_shares``, ``top_isolation_across``,
       ``top_isolation_within``, ``sched_key_miss``,
       ``top_isolation_across_cold_key``, ``top_line_rate_key_miss``,
       ``top_line_rate_key_fail``
     - The engine reaches 6.91 frame bytes per cycle at the top level against
       the target of 78, because request staging waits for each key or
       translation miss in turn. The other three targets depend on the same
       staging rate, and the receivers drop requests at their per-QP cap under
       full load. The scheduler's own test with a tenth of key checks answered
       after a host miss shows the staging limit without the other units. The
       line-rate load reaches 7.82 with one key check in ten cold and 6.99
       beside a QP whose every lkey check fails, and the isolation load with a
       cold lkey on the small QP fails as the other isolation tests do.
   * - Small QP stalled with every QP in one context set
     - ``top_isolation_across_one_set``, ``top_isolation_within_one_set``
     - With the 16 QPs of each engine in one context set (design review
       DR-14), the small QP's SENDs leave within about 900 cycles when idle,
       but none leaves in 50,000 cycles once the bulk QPs stream.

2. Open cases
=============

The faults and gaps known in the design are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Request staging serializes key misses
     - The scheduler keeps one key check outstanding, so every key or
       translation miss stalls staging for all QPs for one host round trip. A
       version with four checks outstanding and parking on a miss reached 33
       frame bytes per cycle at the top level but hung the SRQ-order test, and
       was not taken.
   * - Per-QP rate limiters not built
     - The tokens field is kept, but ``RATE_LIMIT_EN`` has no effect and
       ``FLAGS`` bit 5 is ignored in every build.
   * - QPs of one class waiting on a dead peer
     - Each class keeps 8 WQE slots and holds at most 384, which protects the
       other classes (``top_dead_peer``), but dead-peer QPs of one class can
       still take that class's 384 slots. Releasing the slots of QPs that wait
       on their peer is not built.
   * - READ response placement one job at a time
     - The event and retire stages of requester reliability take one event
       every two cycles, but placement splits one READ response at a time and
       writes one piece at a time, so 64-byte READ responses are placed at
       about one per 11 cycles. Enough for 4 KB messages, too slow for
       64-byte READ responses at line rate.
   * - Host memory errors of most DMA clients are fatal
     - Only the completion engine fills the owner field of its transfers' user
       bits. Context fills and write-backs, WQE fetches and payload reads do
       not name their QP yet, so an error on them sets ``STATUS.FATAL`` and
       stops the engine instead of moving one QP to ERROR.
   * - Receive flush notices without back-pressure
     - ``rqflush`` notices have no ready and wait in an 8-entry queue in the
       completion engine, whose bound checker flags an overflow. A burst of
       ``DB_RQ`` doorbells on QPs in ERROR can exceed it.
   * - QP error event ahead of receive flush CQEs
     - The QP error event follows the error CQE, but the flush CQEs of the
       receive WQEs can follow the event, because the doorbell manager sends
       no receive flush notice for an empty receive queue and the completion
       engine cannot tell whether one will come.
   * - Atomics to one address ordered by key check
     - Atomics to one address run one at a time, but in the order their key
       checks finish rather than strictly in commit order (specification,
       section 10.3).
   * - WQEs of one QP sent by another
     - With four QPs posting atomics after an earlier round has completed and
       freed its slots, one QP sends the other's WQEs at its own PSNs and never
       sends its own (``top_atomic_commit_order``). A WQE buffer slot given to
       two QPs would explain it.
   * - QP access flags for remote write and read
     - Only the remote-atomic flag of the connection segment is checked. Remote
       writes and reads are checked against the key's rights only.
   * - Timing at 320 MHz
     - The scheduler missed the clock by 1.6 ns at the slow corner in the last
       synthesis run (``make synth-unit UNIT=dn_sched``), on a 512-slot search
       and a three-adder SGE walk. The other units met it by their layout
       estimate. The full design does not synthesize yet (``make synth``).
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - Files over the split guide
     - A few modules exceed about 600 lines of logic (the context cache top,
       the scheduler's staging and per-QP state and the responder's
       placement).
   * - X propagation in tests
     - Tests start the design from a random two-state value, so undefined
       values inside the design are not seen in ``make test``.
   * - Cycle watchdogs longer than the wall-clock limits
     - A hung two-engine test ends on the wall-clock limit of ``make test``
       rather than on its cycle watchdog, because the simulator runs a few
       hundred two-engine cycles a second under load.
   * - Coverage not in CI
     - ``make coverage`` fails its goals and does not fit the half-hour
       budget. Over the unit tests alone, one build at a time at ``-O0``, the
       first 22 of 34 tests took 17 minutes and the run was stopped in the
       payload buffer test, whose first seed alone ran 258 s. The 55 runs
       that passed cover 99.6% of the lines and 99.5% of the branches of the
       files they build, but the context cache, reliability, responder,
       receive, scheduler and WQE units and the top level were not reached.
       The ``cqe`` test times out at every seed under Verilator, with or
       without coverage, although it passes in the simulator. An earlier full
       run of
       the unit tests measured 95.0% of lines and 95.8% of branches. The
       top-level tests were not measured, and those listed above as failing
       fail the target.
   * - Payload buffer proof properties without a concurrent assertion
     - The formal job checks that answers to cell requests come in order and
       in time and that granted cells are distinct and free. The payload
       buffer's bound checker does not assert these yet, so the simulator
       does not run them.
