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
     - A slot evicted in the cycles after its fill returns the previous
       occupant's send PSN, because the scheduler queues a fill but answers a
       gather of the same slot at once. With that fixed, ``top_modify_active``
       passes, and ``top_ctx_thrash`` (seed 2) and ``top_ctx_evict_staged``
       draw sequence NAKs that the model does not predict, after which the
       long QP of ``top_ctx_evict_staged`` does not complete.
   * - Errors and flush
     - ``top_error_flush``
     - The failing QP's WQEs are not all sent within the test's wait, because
       request staging waits for each key miss in turn, so the error path is
       not reached. With a longer wait the flush completes and matches the
       model, but the reliability checker rejects the PSN ranges of flushed
       WQEs, which take no PSN.
   * - Requests dropped at the receive cap
     - ``top_write_then_read``, ``top_fence_read``, ``top_rx_cold_qp``
     - B's slow host writes make it drop requests of QP 520 at its per-QP
       cap (PSNs 0x3fa and 0x41b in ``top_write_then_read`` seed 1). B
       answers each with an RNR NAK (rule R22), which the reference model
       does not allow yet. The second drop is a READ request, and A's
       reliability takes an RNR NAK at an open READ's own PSN as an implied
       NAK and ignores it during its recovery, so the QP stops.
   * - Many READs outstanding
     - ``top_read_depth``
     - Engine A stops after 455 of its 1,024 READ requests and sends nothing
       more.
   * - Losses and late acknowledges
     - ``top_read_loss``, ``top_late_ack``
     - After a lost READ response B's first ACK for PSN 3 leaves at 2 us, two
       microseconds before A sends the re-requested READ (transmit captures of
       seed 1), and the board's order check still reports that ACK as ahead of
       the READ's answer. The responder holds an ACK that is pending when a
       duplicate READ arrives (rule R14). In the late-ACK test
       the receiver drops the 4 KB WRITE packets at its per-QP cap, so the
       held ACK lands after the whole SEND was resent, and a neighbouring QP
       sends a retired WQE again at new PSNs with no WQE range, which the
       reliability checker reports.
   * - Post order under slot budgets
     - ``top_budget_wakeup``
     - A QP whose slot budget is full sends a READ request at the PSN where its
       earlier WRITE was due, so post order is lost on the wire. The scheduler
       keeps a QP's list tail after its last WQE has retired, and links the
       next WQE behind that slot once another QP has fetched into it.
   * - READ response placement rate
     - ``rel_read_rate``
     - Requester reliability takes back-to-back 64-byte READ responses at
       11.3 cycles each against the target of 2. Placement splits one
       response at a time into pieces and writes one piece at a time, and a
       response's end record and its READ's marker each wait until the
       writer is idle. ACKs and NAKs meet the target (the ``rel`` test
       measures 2.00 cycles per event).
   * - Flushed WQEs fail the reliability checker
     - ``top_line_rate_key_fail``, ``top_no_atomic``, ``top_rnr_exhaust_rate``
     - When a QP goes to ERROR with WQEs behind the failed one, the
       reliability checker's contiguous-range assertion fails on the flushed
       WQEs' PSN ranges. In the build without atomics the statuses, events
       and the NAK of an atomic request are otherwise as specified.
   * - Interrupts and a flush after remote access NAKs
   * - A partly sent WQE is flushed twice
     - ``top_rnr_exhaust_rate``
     - When a QP goes to ERROR while a WQE is partly sent, the scheduler
       announces that WQE on ``wpsn`` a second time as flushed. Reliability
       retires it twice, so it gets two flush CQEs, and the reliability
       checker's contiguous-range assertion fails on the second range.
   * - QP remote write and read enables not checked
     - ``top_access_flags``
     - A WRITE and a READ sent to QPs whose remote write or read enable is
       clear are executed and answered with an ACK and a READ response
       instead of the remote access NAK. The remote atomic enable is checked.
   * - WQEs of one QP sent by another after slot reuse
     - ``top_slot_reuse``
     - After a first round of one WRITE a QP has completed, QP 150 sends its
       first two WQEs of the second round and then the WQEs of another QP at
       its own PSNs, and never sends its own.
   * - Atomics to one address in key-check order
     - ``top_atomic_commit_order``
     - The responder executes atomics to one address in the order their key
       checks finish, not in commit order.
     - B answers the WRITE, READ and atomic with the remote access NAK as
       specified. The test still fails because both engines count three
       interrupts where the model expects none (counter 14), and in seed 1 A
       writes a flush CQE for QP 131 that the model does not expect.
   * - Atomics from several QPs after slot reuse
     - ``top_atomic_commit_order``
     - After a first round of atomics has completed, one QP sends the atomic
       WQEs of another QP in place of its own (A's QP 150 sends FETCH_ADDs at
       PSNs 0xe to 0x12 with no WQE left to send), so the order B gives to
       atomics to one address cannot be judged by this test yet.
   * - Wrong WQE sent after slot reuse, and receive cap drops
     - ``top_read64_rx``, ``top_fence_rate``, ``top_set_pins``
     - A QP sends READ requests with another WQE's address and rkey after WQE
       slots are reused (see ``top_slot_reuse``), and under full load the
       receiver drops requests at its per-QP cap, so a NAK and resends appear
       where the lossless model expects ACKs, and the fence test's neighbours
       run out of work inside the window.
   * - Flush after the peer is reset
     - ``top_reset_one``
     - When the QPs towards a reset engine are moved to ERROR, the WQE whose
       frames were partly sent gets two flush CQEs, and the engine that stayed
       up then sends no request on its fresh QPs. The reliability checker also
       fails on the flushed WQEs, as above.
   * - Retransmit timer not restarted by sending
     - ``top_timer_restart``
     - A QP that sends a long WRITE without loss times out and rewinds about
       6,700 cycles after its first frame, although it has sent a frame every
       500 cycles and the timer restarts with every packet sent (rule R11).
   * - Requester below its event rate
     - ``top_read64_burst``
     - Offered one 64-byte READ response every two cycles, A takes every beat
       but drops 372 of 448 responses for lack of RX room (``RX_PARK_DROP``),
       because requester reliability handles one event at a time.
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
   * - READ response placement one piece at a time
     - The event and retire stages of requester reliability take one event
       every two cycles, but placement splits one response at a time and
       writes one piece at a time, so 64-byte READ responses are placed at
       about one per 11 cycles. A four-stage piece walker alone moved this
       only to 11.0 cycles, because the single row writer is the limit.
       Enough for 4 KB messages, too slow for 64-byte READ responses at line
       rate.
   * - Host memory errors of most DMA clients are fatal
     - Only the completion engine fills the owner field of its transfers' user
       bits. Context fills and write-backs, WQE fetches, payload reads and the
       responder's writes do not name their QP yet, so an error on them sets
       ``STATUS.FATAL`` and stops the engine instead of moving one QP to
       ERROR. An error on a responder resource ring read is dropped, because
       the responder checks the error bit only on its placement reads.
   * - Receive flush notices without back-pressure
     - ``rqflush`` notices have no ready and wait in an 8-entry queue in the
       completion engine, whose bound checker flags an overflow. A burst of
       ``DB_RQ`` doorbells on QPs in ERROR can exceed it.
   * - QP error event ahead of receive flush CQEs
     - The QP error event follows the error CQE, but the flush CQEs of the
       receive WQEs can follow the event, because the doorbell manager sends
       no receive flush notice for an empty receive queue and the completion
       engine cannot tell whether one will come.
   * - WQEs of one QP sent by another
     - With two or more QPs posting again after an earlier round has completed
       and freed its slots, one QP sends another's WQEs at its own PSNs and
       never sends its own (``top_slot_reuse``). The scheduler keeps a QP's
       list tail after its last WQE retires, so the QP's next WQE is linked
       behind a slot that another QP has since taken, which is also the fault
       behind ``top_budget_wakeup``.
   * - QP access flags for remote write and read
     - Only the remote-atomic flag of the connection segment is checked. Remote
       writes and reads are checked against the key's rights only.
     - With four QPs posting atomics after an earlier round has completed and
       freed its slots, one QP sends the other's WQEs at its own PSNs and never
       sends its own (``top_atomic_commit_order``). A WQE buffer slot given to
       two QPs would explain it.
   * - Atomics parked behind other packets of their QP
     - Atomics to one address run one at a time and in commit order among
       those held by placement lanes, whatever the order of their key checks.
       An older atomic that still waits in its QP's park list behind another
       packet of that QP is not seen, so a younger atomic of another QP may run
       first (specification, section 10.3).
   * - First packet of a SEND waits for its receive WQE
     - The responder reads a message's receive WQE from the host when its
       first packet is placed, so that packet holds its RX cells for a host
       round trip. With 4 KB SENDs of four packets over 64 QPs at line rate
       the peak is 187 of the 224 request cells. With a tenth of key checks
       also missing to the host a trial run (``resp_line_rate_send`` with
       ``+key_miss_percent=10``, seeds 1 and 2) peaked at 238 and would have
       dropped 1 and 4 of 4,096 packets for buffer room, though none at the
       per-QP cap. Reading receive WQEs ahead when they are posted is not
       built.
   * - One QP is placed by one lane at a time
     - A QP's packets are placed one after another by the lane bound to it,
       and each 4 KB packet takes about 57 cycles from its take to its
       release, so one QP alone is placed at 73 frame bytes per cycle and
       backs up to its cap at line rate (trial run of ``resp_line_rate`` with
       ``+qps=1 +packets=512``, seeds 1 and 2). Sixty-four QPs reach line rate
       (``resp_line_rate``). Overlapping a packet's connection read and key
       check with the previous packet's write beats is not built.
   * - Timing at 320 MHz
     - The scheduler missed the clock by 1.6 ns at the slow corner in the last
       synthesis run (``make synth-unit UNIT=dn_sched``), on a 512-slot search
       and a three-adder SGE walk. The other units met it by their layout
       estimate. The full design does not synthesize yet (``make synth``).
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - ``QP_MODIFY`` with a new PSN on a QP with traffic
     - The context cache gathers the whole dynamic half, reloads the
       connection segment from host memory and then broadcasts the gathered
       half with the new PSN. Any change the owners make to the QP's dynamic
       fields during that host read (a received packet moving the expected PSN
       of a QP in RTR, for example) is lost. No test modifies a PSN while
       packets flow.
   * - Files over the split guide
     - A few modules exceed about 600 lines of logic (the scheduler's staging
       and per-QP state and the responder's placement).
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
