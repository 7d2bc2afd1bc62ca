=========================
Dulnain-RNIC Known Issues
=========================

1. Failing tests
================

Every test that fails is listed in the following table with its reason. A test
named in the Test column is expected to fail, and ``make test`` reports it as
XFAIL without failing. A name of the form ``NAME-SEED`` lists one seed of a test
whose other seeds pass. The list is kept true: a listed test that passes fails
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Item
     - Test
     - Reason
   * - Performance targets not met
     - ``top_line_rate``, ``top_line_rate_key_miss``, ``top_line_rate_key_fail``,
       ``top_shares``, ``top_isolation_across``, ``top_isolation_within``,
       ``top_isolation_across_cold_key``
     - With the staging pipeline the engine sends 73.20 frame bytes per cycle
       on the line-rate load against 78, 72.52 with a tenth of the keys
       cold and 73.24 beside a QP whose lkey checks fail. Under the share and
       isolation loads the receivers drop requests at their per-QP cap and
       answer with sequence NAKs that the lossless model of these tests does
       not predict, so the tests stop before their measurement window.
   * - Small QP stalled with every QP in one context set
     - ``top_isolation_across_one_set``, ``top_isolation_within_one_set``
     - With the 16 QPs of each engine in one context set (design review
       DR-14), the small QP's SENDs leave within about 900 cycles when idle,
       but none leaves in 50,000 cycles once the bulk QPs stream.
   * - Requests dropped at the receive cap
     - ``top_write_then_read``, ``top_fence_read``, ``top_rx_cold_qp``,
       ``top_fence_rate``, ``top_ctx_evict_staged``, ``top_set_pins-2``,
       ``top_ctx_thrash-2``
     - A request dropped at the receiver's per-QP cap is answered with an RNR
       NAK (rule R22) or a sequence NAK, and the resends do not match the
       lossless model of these tests, which expects an ACK. The write-then-read
       test also hangs after an RNR NAK at the PSN of an open READ, which
       requester reliability takes as an implied NAK and ignores. The fence
       test's neighbours run out of work inside the window.
   * - Errors and flush
     - ``top_error_flush``
     - The failing QP's WQEs are not all sent within the test's wait, because
       request staging is slow, so the error path is not reached. With a
       longer wait the flush completes and matches the model.
   * - Partly sent WQE flushed twice
     - ``top_rnr_exhaust_rate``
     - When a QP runs out of RNR retries, the WQE whose packets were partly
       sent is announced again as flushed, so reliability completes it twice
       and the checkers stop the run.
   * - ACK order after a lost READ response
     - ``top_read_loss``
     - The responder holds an ACK while a duplicate READ of its QP is on its
       way to the response state (rule R14), but the testbench's order check
       also reports an ACK that left the responder before the duplicate READ
       arrived.
   * - Late ACK during a resend
     - ``top_late_ack-2``
     - In the second seed the late ACK does not land during the resend, and
       15 acknowledged frames are resent after it.
   * - Random traffic over a lossy link
     - ``top_lossy_random-2``, ``top_lossy_random-3``
     - After losses one QP completes a WQE the model does not expect and
       leaves its last WQE incomplete (seed 2), and an ACK and an atomic
       acknowledge of one PSN arrive in the order the order check rejects
       (seed 3).
   * - READ response placement rate
     - ``rel_read_rate``, ``top_read64_burst``
     - Requester reliability takes one event every two cycles, but places one
       64-byte READ response every 11.3 cycles, because placement splits one
       response at a time and writes one piece at a time. Offered one
       response every two cycles, the engine drops most of them for lack of
       RX room.
   * - Retransmit timer not restarted by sending
     - ``top_timer_restart``
     - Rule R11 restarts the retransmit timer with every packet sent, but
       requester reliability gets no notice per packet, so a message that
       takes longer than the timeout to leave is rewound from its first PSN.
   * - Rate limiter not built
     - ``top_rate_wake``, ``top_rate_limit``
     - The per-QP rate limiter of the specification (section 7.5) is not built.
   * - Healthy QPs starved by dead-peer QPs of their class
     - ``top_dead_peer_class``
     - WQE slots of QPs that only wait on their peer are not released (design
       review R2-5), so 512 dead-peer QPs of class 0 take that class's 384
       slots. Sixteen healthy QPs of class 0 send 78.12 frame bytes per cycle
       alone and nothing beside them until the dead QPs reach ERROR.

2. Open cases
=============

The faults and gaps known in the design are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Request staging one WQE at a time
     - Request staging in the scheduler is one state machine that takes a
       single WQE through its steps and keeps one key check outstanding, so a
       key or translation miss stalls staging for every QP for a host round
       trip. A staging pipeline of 16 tagged contexts reached 78.12 frame
       bytes per cycle in the scheduler's own test but is not in the design,
       because with it the receivers drop requests under full load.
   * - Per-QP rate limiters not built
     - The tokens field is kept, but ``RATE_LIMIT_EN`` has no effect and
       ``FLAGS`` bit 5 is ignored in every build.
   * - QPs of one class waiting on a dead peer
     - Each class keeps 8 WQE slots and holds at most 384, which protects the
       other classes (``top_dead_peer``), but dead-peer QPs of one class can
       still take that class's 384 slots. Releasing the slots of QPs that wait
       on their peer is not built.
   * - One QP is placed by one lane at a time
     - A QP's packets are placed one after another by the placement lane bound
       to it, and a 4 KB packet takes about 57 cycles from its take to its
       release, so one QP alone is placed at about 73 frame bytes per cycle
       and backs up to its receive cap at line rate. Sixty-four QPs reach line
       rate (``resp_line_rate``).
   * - First packet of a SEND waits for its receive WQE
     - The responder reads a message's receive WQE from the host when its
       first packet is placed, so that packet holds its RX cells for a host
       round trip. Reading receive WQEs ahead when they are posted is not
       built.
   * - Atomics parked behind other packets of their QP
     - Atomics to one address run one at a time and in commit order among
       those held by placement lanes. An older atomic that still waits in its
       QP's park list behind another packet of that QP is not seen, so a
       younger atomic of another QP may run first (specification, section
       10.3).
   * - Payload reads do not name their QP
     - Context, WQE, responder and completion transfers carry their owner QP,
       but the scheduler's request and response payload reads do not, so a
       host memory error on one sets ``STATUS.FATAL`` and stops the engine
       instead of moving one QP to ERROR.
   * - QP error event ahead of receive flush CQEs
     - Every QP error now sends a receive flush range, but the completion
       engine does not hold the QP error event until that range's flush CQEs
       are written, so the event can come first.
   * - Reader held back by the payload row skid
     - A row write that meets the reader on its bank waits in a skid of four
       rows, and a fifth refuses the builder's read for that cycle. A long run
       of writes to the bank being read holds the builder's reads until it
       ends. No row is lost.
   * - ``QP_MODIFY`` with a new PSN on a QP with traffic
     - The context cache gathers the dynamic half, reloads the connection
       segment and broadcasts the gathered half with the new PSN. A change the
       owners make to the QP's dynamic fields during that host read is lost.
       No test modifies a PSN while packets flow.
   * - Timing at 320 MHz
     - The full design misses the clock at the slow corner in synthesis
       (``make synth``). The figures and the worst paths by unit are in the
       README.
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - Files over the split guide
     - The scheduler's staging (``dn_sched_stage.v``) and per-QP state
       (``dn_sched_qp.v``), the responder top (``dn_resp.v``) and its
       placement (``dn_resp_place.v``) exceed about 600 lines of logic.
   * - X propagation in tests
     - Tests start the design from a random two-state value, so undefined
       values inside the design are not seen in ``make test``.
   * - Coverage not in CI
     - ``make coverage`` fails its goals and does not fit the half-hour
       budget. Over the unit tests alone, one build at a time at ``-O0``, the
       first 22 of 34 tests took 17 minutes. The runs that passed cover 99.6%
       of the lines and 99.5% of the branches of the files they build, but
       the context cache, reliability, responder, receive, scheduler and WQE
       units and the top level were not reached. The ``cqe`` test times out
       at every seed under Verilator, although it passes in the simulator. An
       earlier full run of the unit tests measured 95.0% of lines and 95.8%
       of branches.
   * - Payload buffer properties without a concurrent assertion
     - The formal job checks that answers to cell requests come in order and
       in time and that granted cells are distinct and free. The payload
       buffer's bound checker does not assert these, so the simulator does
       not run them.
   * - Invariants of the requirements in the checkers
     - Contiguous PSNs and completion of each WQE once in post order are
       asserted in the reliability and completion checkers. That both memory
       images match the model is checked by the testbench only.
