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
     - The engine reaches 73.20 frame bytes per cycle at the top level
       against 78 (``top_line_rate``, seed 1), and the key-miss variants stay
       below it. Under the share and isolation loads the receivers drop
       requests at their per-QP cap and answer with NAKs that the lossless
       model of these tests does not predict, so the tests stop before their
       measurement window.
   * - Staging rates of small SENDs and of one QP
     - ``sched_rates``
     - The per-slot send state takes one operation a cycle, and a 64-byte
       SEND costs about seven (arrival, load, WQE load, commit, acknowledge,
       retirement and slot free), so 64 QPs of 64-byte SENDs reach 0.071
       packets a cycle against 0.5. One QP of 4,096-byte WRITEs reaches 69.06
       frame bytes a cycle against 78, because at a 400-cycle host its cells
       in flight stop at the per-QP cap of 144 cells (77.06 with a cap of
       400).
   * - Small QP stalled with every QP in one context set
     - ``top_isolation_across_one_set``, ``top_isolation_within_one_set``
     - With the 16 QPs of each engine in one context set (design review
       DR-14), the small QP's SENDs leave within about 900 cycles when idle,
       but none leaves in 50,000 cycles once the bulk QPs stream.
   * - Requests dropped at the receive cap
     - ``top_write_then_read``, ``top_fence_read``, ``top_rx_cold_qp``,
       ``top_fence_rate``, ``top_ctx_evict_staged``, ``top_set_pins-2``,
       ``top_ctx_thrash-2``, ``top_error_flush``
     - A request dropped at the receiver's per-QP cap is answered with an RNR
       NAK (rule R22) or a sequence NAK, and the resends do not match the
       lossless model of these tests, which expects an ACK. The fence test's
       neighbours run out of work inside the window.
   * - Errors and flush
     - ``top_error_flush-1``
     - The failing QP's flush and event match the model, but a neighbour QP
       is answered with an RNR NAK at the PSN of a READ request it sent
       (rule R22), and requester reliability never resends from that PSN, so
       the neighbour's last WQEs are not sent within the test's wait.
   * - Requests refused for park-list room
     - ``top_reset_one-2``
     - After B's reset, A's park list refuses a READ request of one QP for
       lack of room, and A answers with the RNR NAK of rule R22 at its PSN.
       The lossless model of the test does not allow that NAK, and the test
       stops.
   * - Neighbours out of work in the rate window
     - ``top_rnr_exhaust_rate``
     - The neighbour QPs finish the work the test posts for them before the
       measurement window ends, at about 111 bytes a cycle, so the test stops
       before it measures their rate after the error.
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
   * - One QP's requests past the receive cap in the responder's tests
     - ``resp_line_rate_one_qp_send``, ``resp_line_rate_one_qp-1``
     - One QP's 4,096-byte SENDs are placed at 78.12 frame bytes per cycle,
       but with two receive WQEs read ahead its committed requests still
       hold up to 170 cells against the cap of 64, and 45 and 43 packets
       (seeds 1 and 2) would be dropped at the cap. One QP's WRITEs hold 68
       cells in seed 1.
   * - Random traffic over a lossy link
     - ``top_lossy_random-2``, ``top_lossy_random-3``
     - After losses one QP completes a WQE the model does not expect and
       leaves its last WQE incomplete (seed 2), and an ACK and an atomic
       acknowledge of one PSN arrive in the order the order check rejects
       (seed 3).
   * - Interrupts after remote access NAKs
     - ``top_access_flags``
     - The remote access NAKs, statuses and flushes are as specified, but
       both engines count three interrupt messages where the model expects
       none.
   * - READ response placement at the top level
     - ``top_read64_burst``
     - Placement keeps up with one 64-byte READ response every two cycles in
       its unit test (``rel_read_rate``), but at the top level the piece
       ring's head waits for lkey answers for most of the burst and the
       retire stage waits on the command channel to the scheduler. Offered
       one response every two cycles, engine A refuses 21 of 469 beats, drops
       172 responses for lack of RX room and leaves one READ incomplete.
   * - Healthy QPs starved by dead-peer QPs of their class
     - ``top_dead_peer_class``
     - WQE slots of QPs that only wait on their peer are not released (design
       review R2-5), so 512 dead-peer QPs of class 0 take that class's 384
       slots. Sixteen healthy QPs of class 0 send 78.12 frame bytes per cycle
       alone and nothing beside them until the dead QPs reach ERROR.
   * - Rate-limited QPs beside bulk WRITEs
     - ``top_rate_limit``
     - The receiving engine drops the bulk QPs' requests at its per-QP cap and
       answers with sequence NAKs that the lossless model of the test does not
       predict, so the test stops before its window.

2. Open cases
=============

The faults and gaps known in the design are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Request staging bound by the per-slot state port
     - Request staging holds 16 tagged contexts with their own key checks,
       but every packet still takes several operations on the single
       operation port of the per-slot send state, so staging reaches about
       one packet every 14 cycles for small SENDs (``sched_rates``).
   * - First packet after a context load not rate-limited
     - A QP's rate reaches its limiter with the connection segment that
       staging reads after each context load, so the first packet after a load
       is sent whatever the token count. Its bytes are charged, so the long-run
       rate is kept.
   * - QPs of one class waiting on a dead peer
     - Each class keeps 8 WQE slots and holds at most 384, which protects the
       other classes (``top_dead_peer``), but dead-peer QPs of one class can
       still take that class's 384 slots. Releasing the slots of QPs that wait
       on their peer is not built.
   * - Receive WQEs read one ahead
     - The commit stage learns only whether the WQE behind the one it takes
       is posted, so the responder reads one WQE ahead of each take. A WQE
       posted after that look, and the second WQE ahead, are read when their
       message's first packet is placed, which holds that packet's RX cells
       for a host round trip.
   * - Atomics parked behind other packets of their QP
     - Atomics to one address run one at a time and in commit order among
       those held by placement lanes. An older atomic that still waits in its
       QP's park list behind another packet of that QP is not seen, so a
       younger atomic of another QP may run first (specification, section
       10.3).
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
       README. Requester reliability alone (``make synth-unit UNIT=dn_rel``)
       meets the clock by the layout estimate with 123 ps to spare, and under
       ideal clocks only paths from its input ports fail, with the unit
       constraints' input delay of 40% of the period: 770 endpoints from
       ``s_wpsn_valid`` through event selection to the state RAM's read
       address (-1,259 ps) and 7 from ``m_relwr_ready`` to the row writer's
       queue count (-265 ps).
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - Files over the split guide
     - The scheduler's staging (``dn_sched_stage.v``), the responder top
       (``dn_resp.v``) and its placement (``dn_resp_place.v``) exceed about
       600 lines of logic.
   * - X propagation in tests
     - Tests start the design from a random two-state value, so undefined
       values inside the design are not seen in ``make test``.
   * - Coverage not in CI
     - ``make coverage`` fails its goals and does not fit the half-hour
       budget. Over the unit tests alone, one build at a time at ``-O0``, the
       first 22 of 34 tests took 17 minutes. The runs that passed cover 99.6%
       of the lines and 99.5% of the branches of the files they build, but
       the context cache, reliability, responder, receive, scheduler and WQE
       units and the top level were not reached. An earlier full run of the
       unit tests measured 95.0% of lines and 95.8% of branches. The ``cqe``
       test now passes at every seed under Verilator. A later run over all 36
       unit tests (90 runs) with two jobs, on a machine whose load average
       stood near 90 on 8 cores, took 57 minutes to build and had finished 73
       runs after 87 minutes, when it was stopped. The payload buffer test
       took 640 s a seed, and ``rel_read_rate`` failed as it does in the
       simulator.
   * - Payload buffer properties without a concurrent assertion
     - The formal job checks that answers to cell requests come in order and
       in time and that granted cells are distinct and free. The payload
       buffer's bound checker does not assert these, so the simulator does
       not run them.
   * - Invariants of the requirements in the checkers
     - Contiguous PSNs and completion of each WQE once in post order are
       asserted in the reliability and completion checkers, and at the
       top-level ports by the top-level checker. At the ports a resend is
       checked to lie inside the window of rule R1, not to start at the PSN
       a NAK named. Send CQEs may skip the indices of unsignaled WQEs, and
       receive CQEs from an SRQ are not checked. That both memory images
       match the model needs the model, so the testbench checks it.
