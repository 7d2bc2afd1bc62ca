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
   * - Line rate not met
     - ``top_line_rate``, ``top_line_rate_key_miss``, ``top_line_rate_key_fail``
     - The engine sends 72.8 to 73.2 frame bytes per cycle against 78 (seed
       1). A class stages at most 192 cells, twelve 4 KB packets, and a
       packet holds its cells for about 680 cycles from grant to release at a
       400-cycle host: about 30 in staging, 13 of them waiting for key
       checks, and about 440 for each payload read, of which the host model
       adds about 38 by interleaving the beats of many reads. The staging
       limits assume about 600.
   * - Weighted shares off
     - ``top_shares``
     - The classes take 40.85, 24.49, 17.86 and 16.80 percent of the bytes
       against weights of 50, 25, 12.5 and 12.5, while the engine sends
       78.13 frame bytes per cycle over the window, so the weighting on the
       transmit side is suspected.
   * - Throughput with a cold key
     - ``top_isolation_across_cold_key``
     - The small QP's 99th-percentile latency stays within 1.29 times its
       idle latency, but the bulk WRITEs reach 0.70 of line rate against
       0.95. The receiving engine holds ``tready`` low for less than one
       cycle in a hundred during the window, so the loss is on the sending
       engine. The ``KEY_INVALIDATE`` before each small SEND clears every
       translation line there, which is suspected.
   * - Staging rates of small SENDs and of one QP
     - ``sched_rates``
     - The per-slot send state takes one operation a cycle, and a 64-byte
       SEND costs about seven (arrival, load, WQE load, commit, acknowledge,
       retirement and slot free), so 64 QPs of 64-byte SENDs reach 0.071
       packets a cycle against 0.5. One QP of 4,096-byte WRITEs reaches 69.06
       frame bytes a cycle against 78, because at a 400-cycle host its cells
       in flight stop at the per-QP cap of 144 cells.
   * - Small QP stalled with every QP in one context set
     - ``top_isolation_across_one_set``, ``top_isolation_within_one_set``
     - With the 16 QPs of each engine in one context set (design review
       DR-14), the small QP's SENDs leave within about 900 cycles when idle,
       but none leaves in 50,000 cycles once the bulk QPs stream.
   * - Small QP of a shared context set finishes late
     - ``top_set_pins``
     - The receiving engine no longer refuses requests in this test, but the
       small QP's last SEND leaves engine A at cycle 20,422 and the last long
       WRITE at 17,504 (seed 1; 20,127 and 17,047 in seed 2), where the test
       wants the small QP done first. On engine B the five QPs share the four
       ways of one context set, and its requests hold 187 to 204 RX buffer
       cells at a time, so a new request waits 3 to 66 cycles for room about
       a hundred times (2,234 cycles in all in seed 1). The waits hold up
       engine A's frames, the small QP's among them. Context evictions on B
       that stall one large QP's packets before commit are suspected.
   * - Request fields of another WQE after a context refill
     - ``top_ctx_thrash``, ``top_ctx_evict_staged``
     - After a QP's context is evicted and loaded again while its packets
       are staged, a WRITE or READ request leaves with the virtual address,
       rkey and length of another WQE of that QP (for example ``reth_va``
       600004203ffe where 600006207f88 is due).
   * - READ staging stops after fast retirement
     - ``top_read64_rx-1``
     - After 920 of 1,024 64-byte READs one QP's last four WQEs are never
       staged, although reliability returned a credit for every READ it
       took. The READ credit path of request staging is suspected.
   * - READ completion of another WQE after a loss
     - ``top_read_loss``, ``top_lossy_random``
     - After a lost READ response, a READ WQE completes with length 0 and
       the next WQE's CQE (a SEND of 2,048 bytes) takes its place, so the
       completion order check stops the run (``top_read_loss``,
       ``top_lossy_random`` seed 3). In seeds 1 and 2 of the random test the
       responses of a resent READ are never seen.
   * - Neighbours out of work in the rate window
     - ``top_fence_rate``, ``top_rnr_exhaust_rate``
     - The neighbour QPs finish the work the tests post for them before the
       measurement window ends (about 111 bytes a cycle), so the tests stop
       before they measure the neighbours' rate.
   * - READ response placement at the top level
     - ``top_read64_burst``
     - Placement keeps up with one 64-byte READ response every two cycles in
       its unit test (``rel_read_rate``), but at the top level the piece
       ring's head waits for lkey answers for most of the burst and the
       retire stage waits on the command channel to the scheduler. Offered
       one response every two cycles, engine A refuses 26 of 474 response
       beats and leaves READs incomplete.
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
   * - Receive stream held for RX room
     - A request that finds the RX buffer full waits at the receive stream for
       up to 1,023 cycles instead of being dropped, so frames of other QPs
       behind it wait as well. The 224 request cells hold about 730 cycles of
       line rate, less than a key fill followed by a translation fill (about
       770 cycles at a 400-cycle host), so a load whose keys are all cold
       reaches the wait at its start.
   * - Receive WQEs read two ahead
     - The commit stage hints the responder to read up to two receive WQEs
       ahead of each take, using the producer index in the take's answer. The
       first message of a QP after it has been idle has no hint, so it waits a
       whole host read for its WQE. In ``resp_line_rate_one_qp_send`` that
       wait makes up the peak of 170 cells, and the QP holds 34 to 51 cells
       afterwards. Reading three ahead fails
       because the table keeps four WQEs per QP: once placement lags the
       commit stage by a message (as it does after that first wait), the WQE
       read for message m+3 arrives while message m-1 still holds the same
       entry, and a read-ahead fill only takes a free entry. The first and
       second packets of every later message then read the WQE from the host
       themselves, and one QP's SENDs fall to 29.3 frame bytes per cycle.
       Reading a QP's first WQE when its receive queue doorbell is rung, and
       keeping a read-ahead fill until its entry is free, are not built.
   * - Finished key checks given up with a refused cell request
     - Staging asks for a packet's cells before its key checks, about 13
       cycles of each packet's hold on its cells. Starting the checks first,
       or alongside the cell request, lost rate in ``sched_key_miss`` (72.0
       and 72.1 against 78.1), because a refused request throws away checks
       that had finished. Keeping finished checks across a refusal is not
       built.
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
     - The full design was last synthesized before most units were
       pipelined, and missed the clock then (``make synth``). Each unit alone
       (``make synth-unit``) meets the clock by the layout estimate except the
       responder (-337 ps, on the build of a duplicate's job in its placement
       lanes). Under ideal clocks the doorbell unit, WQE prefetcher,
       scheduler, reliability, receive parser, responder and completion engine
       still have failing paths, several inside the shared bitmap find or
       from input ports (README, section 3).
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - Files over the split guide
     - The scheduler's staging (``dn_sched_stage.v``, about 1,180 lines of
       logic) is well past the guide of about 600. The scheduler top and
       rate limiter, the responder top and placement, the context cache top
       (mostly port connections), the WQE prefetcher, the register file, the
       key cache top and the completion engine's error block are between 600
       and 760.
   * - Rate limiter wakes on a wheel of their own
     - The specification (section 8.3) puts rate limiter wakes on the RNR
       delay wheel. The limiter uses a wheel of its own in the scheduler,
       built from the reliability wheel module, so a rate wake still never
       waits behind a retransmit deadline.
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
