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
   :widths: 30 25 45

   * - Item
     - Test
     - Reason
   * - Two-engine traffic beyond the main path
     - ``top_write_then_read``, ``top_read_depth``, ``top_modify_active``,
       ``top_ctx_thrash``, ``top_fence_read``, ``top_budget_wakeup``,
       ``top_late_ack``, ``top_read_loss``, ``top_rnr_retry``,
       ``top_error_flush``, ``top_atomic_dup``, ``top_rx_cold_qp``,
       ``top_rate_wake``, ``top_ctx_evict_staged``
     - These tests stop on assertion failures, model mismatches or the
       wall-clock limit before their traffic completes. The cases found so far
       are in section 2.
   * - Performance targets not met
     - ``top_line_rate``, ``top_shares``, ``top_isolation_across``,
       ``top_isolation_within``, ``sched_key_miss``
     - The engine reaches 6.91 frame bytes per cycle at the top level against
       the target of 78, because request staging waits for each key or
       translation miss in turn (section 2). The other three targets depend on
       the same staging rate and are not met either. The scheduler's own test
       with a tenth of key checks answered after a host miss shows the same
       limit without the other units.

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
       translation miss stalls staging for all QPs for one host round trip.
   * - Per-QP rate limiters not built
     - The tokens field is kept, but ``RATE_LIMIT_EN`` has no effect and
       ``FLAGS`` bit 5 is ignored in every build.
   * - QPs of one class waiting on a dead peer
     - Each class keeps 8 WQE slots and holds at most 384, which protects the
       other classes, but dead-peer QPs of one class can still take that
       class's 384 slots. Releasing the slots of QPs that wait on their peer is
       not built.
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
     - The scheduler missed the clock by 1.6 ns at the slow corner in the last
       synthesis run (``make synth-unit UNIT=dn_sched``), on a 512-slot search
       and a three-adder SGE walk. The full design does not synthesize yet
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
