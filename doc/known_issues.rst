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
   * - Weighted shares off
     - ``top_shares``
     - The classes take 43.12, 23.63, 17.44 and 15.81 percent of the bytes
       (4 QPs a class, seed 1) against weights of 50, 25, 12.5 and 12.5,
       while the engine sends 78.12 frame bytes per cycle over the window.
       The weight-4 class has a packet ready at the class arbiter in only
       56 percent of the cycles. Payload cells are not what holds it back.
       With the other classes kept to their weighted parts of the shared
       pool, it held about 120 cells while 80 shared cells stayed free, and
       it was still ready in only 62 percent of the cycles. Its QPs were on
       the staging ring about 5 percent of the time, with 1.5 of its 4 QPs
       in staging contexts. Engine B also holds ``s_axis_rx_tready`` low
       for 264 cycles as the streams start on cold keys, past the bound of
       the top-level checker.
   * - Throughput with a cold key
     - ``top_isolation_across_cold_key``
     - The small QP's 99th-percentile latency stays within 1.01 times its
       idle latency, but the bulk WRITEs reach 0.87 of line rate against
       0.95 (seed 1). The key cache is not the cause. It holds lookups for
       7 cycles per invalidate and answers every bulk check at once. While
       the small SEND's context is parked on its cold key (about 1,000
       cycles), the class selection of the staging engine counts the small
       class as backlogged with credit, so no class is refilled, class 0
       runs out of credit and takes almost no QPs although 14 contexts are
       free. Leaving parked contexts out of that count reaches 1.00 (ratio
       1.12) but moves the ``top_shares`` class 0 share from 40.9 to 30.6
       percent, so it was not taken.
   * - Staging rates of small SENDs and of one QP
     - ``sched_rates``
     - 64 QPs of 64-byte SENDs reach 0.288 packets a cycle against 0.5. The
       staging engine sends the three operations of each packet (load, WQE
       load and commit) through its one operation port, which carries an
       operation in 84% of cycles. One QP of 4,096-byte WRITEs reaches 71.66
       frame bytes a cycle against 78, because at a 400-cycle host its cells
       in flight stop at the per-QP cap of 144 cells. The unit testbench does
       not limit host reads in flight. At the top level, 0.5 small SENDs a
       cycle at a 400-cycle host would need about 200 payload reads in flight,
       against the 96 host read tags that request payload may use, so the
       host interface bounds that load to about 0.24 packets a cycle.
   * - Small QP stalled with every QP in one context set
     - ``top_isolation_across_one_set``, ``top_isolation_within_one_set``
     - With the 16 QPs of each engine in one context set (design review
       DR-14), the small QP's SENDs leave within about 900 cycles when idle.
       Under load the receiving engine used to refuse the small QP's SENDs
       for good, because another QP's miss evicted the way filled for it
       before its parked request replayed. A filled way is now kept until a
       lookup of its QP hits it, and in ``top_isolation_across_one_set``
       (seed 1) the loaded SENDs leave in time up to WQE index 112 of the
       small QP, where none did before. The next one reaches engine A's
       scheduler but is not sent within 50,000 cycles, while every context
       lookup of the QP on engine A is answered with a hit. Once sent, engine
       B refuses it for thousands of cycles, because its four ways are
       pinned or filling for the bulk QPs and short pins have neither
       overflow entries nor a contended-set rule. Four loaded SENDs time
       out in that run, and five bulk QPs run out of WRITEs before the
       window ends. In ``top_isolation_within_one_set`` (seed 1) 3 of the
       100 loaded SENDs time out, the median is 1,074 cycles and the 99th
       percentile 48.33 times idle. In both runs engine B's DMA checker
       reports two write responses counted in one cycle (``a_done_steps``).
   * - Small QP of a shared context set finishes late
     - ``top_set_pins``
     - The receiving engine no longer refuses requests in this test, but the
       small QP's last SEND leaves engine A at cycle 20,375 and the last long
       WRITE at 17,383 (seed 1; 20,266 and 17,074 in seed 2), where the test
       wants the small QP done first. On engine B the five QPs share the four
       ways of one context set, and its requests hold 187 to 204 RX buffer
       cells at a time, so a new request waits 3 to 66 cycles for room about
       a hundred times (2,234 cycles in all in seed 1). The waits hold up
       engine A's frames, the small QP's among them. Context evictions on B
       that stall one large QP's packets before commit are suspected.
   * - Requests refused by the park list under context evictions
     - ``top_ctx_evict_staged``
     - While contexts are evicted and loaded again, 16 packets of one QP (seed
       1, engine B) wait for its context in the park list before the commit
       stage, with 59 of its 60 entries in use in one run, so the next request
       of that QP is refused with the RNR NAK of rule R22 (seeds 1 and 2),
       which the lossless model does not predict. A park list whose entries
       per QP come from a pool sized to the RX buffer is not built.
   * - READ placement behind the row writer
     - ``top_read64_burst``
     - Offered one 64-byte READ response every two cycles, engine A refuses
       30 of 478 response beats (28 of 476 in seed 2). No lkey check is
       retried, but the head of the piece ring waits 240 cycles of the burst
       for the row writer, whose host write channel refuses beats for 110
       cycles, and about 90 cycles for key answers. The same placement took
       all 448 responses without a refusal before the latest changes to the
       receive path, payload buffer, DMA, key cache and reliability's slot
       release were merged.
   * - Receive stream held past the stall bound
     - ``top_rx_cold_bidir``, ``top_isolation_across``,
       ``top_isolation_within``, ``top_isolation_across_cold_key``,
       ``top_isolation_across_one_set``, ``top_isolation_within_one_set``,
       ``top_set_pins``, ``top_rate_limit``
     - The top-level checker lets ``s_axis_rx_tready`` stay low against a
       valid beat for at most 16 cycles, the MAC FIFO figure that the
       specification will give once a request without RX room is dropped at
       once. Today such a request waits at the receive stream for up to
       1,023 cycles (specification, section 10.4). In
       ``top_rx_cold_bidir`` (seed 1) each engine starts two 32 KB WRITEs,
       two 8 KB SENDs and a 16 KB READ on each of 16 QPs, with keys neither
       engine has touched, uncached receive WQEs and a 400-cycle host.
       Engine A then holds ``tready`` low for 309 cycles and engine B for
       314 (304 and 302 in seed 2). With the bound lifted both seeds pass,
       neither engine drops a request, and READ responses are placed at
       most 686 cycles (99th percentile 541) after their first beat. In both isolation tests
       (seed 1) engine B holds ``tready`` low for 210 cycles as the bulk
       WRITE streams start on cold keys. With the bound lifted they pass
       with latency ratios of 1.21 and 1.24, full throughput and no drop.
       Engine B holds ``tready`` low for 210 cycles in
       ``top_isolation_across_cold_key``, for 766 in both one-set tests, for
       158 in ``top_set_pins`` and for 164 in ``top_rate_limit`` (seed 1),
       whose runs now stop at the checker's errors before their own checks.
   * - Responses held at the receive stream behind a cold lkey
     - ``top_read_cold_lkey``
     - Fifteen QPs of engine A keep two 16 KB READs each in flight from B,
       and a sixteenth reads 512 bytes at a time into a buffer whose lkey A
       drops before each READ and again once the request has left. The
       receive stream must not wait on one QP's condition (specification,
       section 10.4), but engine A holds ``tready`` low against READ
       response beats six times, for up to 45 cycles, while the cold QP's
       responses wait for their key. The other QPs keep 0.995 of their
       placement rate (71.18 against 71.54 bytes a cycle), within the 5%
       margin, and each cold READ takes a median of 3,854 cycles from its
       request to its placed data. Seeds 1 and 2 give the same figures.
   * - Weighted shares off with one QP a class
     - ``top_shares_one_qp``
     - With one QP in each class the classes take 47.93, 26.00, 13.03 and
       13.04 percent of the bytes (seed 1) against weights of 50, 25, 12.5
       and 12.5, each 4.0 to 4.3 percent of its weight away, while the
       engine sends 78.12 frame bytes per cycle. Engine B also holds
       ``s_axis_rx_tready`` low for 251 cycles as the streams start on cold
       keys, past the bound of the top-level checker.

2. Open cases
=============

The faults and gaps known in the design are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Request staging bound by the staging engine's operation port
     - The per-slot send state takes three operations a cycle in three lanes,
       but the staging engine still sends three operations a packet through
       one port, so staging reaches about one packet every 3.6 cycles for
       small SENDs (``sched_rates``). The WQE load could be folded into the
       QP load, whose answer would then carry the current WQE's records.
   * - First packet after a context load not rate-limited
     - A QP's rate reaches its limiter with the connection segment that
       staging reads after each context load, so the first packet after a load
       is sent whatever the token count. Its bytes are charged, so the long-run
       rate is kept.
   * - Receive stream held for RX room
     - A request that finds the RX buffer full waits at the receive stream for
       up to 1,023 cycles instead of being dropped, so frames of other QPs
       and responses behind it wait as well (design review RX-2). The 224 request cells hold about 730 cycles of
       line rate, less than a key fill followed by a translation fill (about
       770 cycles at a 400-cycle host), so a load whose keys are all cold
       reaches the wait at its start.
   * - Filled context ways kept until their QP hits
     - A way of the context cache that a fill completes is kept out of the
       victims until a lookup of its QP hits it, an eviction or a new
       allocation takes it, or its fill fails. If the request that caused the
       miss never looks the QP up again (for example a parked receive packet
       that is dropped, or a prefetch decision that is abandoned), the way
       stays out of the victims for good, and four such ways would leave
       their set with no victim. No test produces this. A bound on how long a
       way may stay kept is not built.
   * - Narrow races of the WQE slot release
     - A QP whose WQEs were released is marked refetching until its first
       range comes back. A range that was still in staging's creation queue
       when the release was decided, and that reaches reliability only after
       an acknowledgement has already started the refetch, is appended as a
       new WQE, and a WQE that the prefetcher announced before the park and
       that reaches the scheduler after the refetch is linked. Either would
       send a WQE twice. Both need a response to arrive within the few tens
       of cycles between the release and its park, and no test produces it.
   * - Released QP resends from its oldest WQE
     - A QP whose slots were released resends from the first PSN of its
       oldest unfinished WQE, so an acknowledgement or NAK of a released QP
       sends the packets below ``UNA_PSN`` again as duplicates. A QP whose
       last packets were staged but had not left when it was released waits
       for its retransmit timeout.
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
   * - Key checks after the cell grant
     - Staging asks for a packet's cells before its key checks, about 13
       cycles of each packet's hold on its cells. Starting the checks with
       the cell request and keeping them across one refusal was built and
       taken out again. It kept ``sched_key_miss`` at 78.12 frame bytes per
       cycle and ``top_line_rate`` at 78.13, but requeued QPs checked their
       keys again (11,124 checks against 2,433 in ``sched_key_miss``), and
       the weighted shares of ``top_shares`` (seed 1) fell from 43.12, 23.63,
       17.44 and 15.81 percent to 29.32, 31.40, 19.64 and 19.64. Keeping
       finished checks with a requeued QP is not built.
   * - READ placement behind a cold lkey
     - Reliability checks each READ's and atomic's first lkey as its PSN
       range arrives, so a response normally finds its key loaded. A
       response that comes back sooner than a key miss is served still
       waits at the head of the piece ring and holds the responses of
       other QPs behind it. Placing other QPs' pieces past a missing head
       is not built.
   * - READ retirement commands at the scheduler
     - A READ sends the scheduler two commands (``RETIRE`` and credit), and
       the scheduler takes about 0.4 commands a cycle while it stages. The
       hold queue has one entry for each WQE slot, so retirement never
       waits for it, but in a long stream of small READs the retired WQEs
       keep their slots until the scheduler takes their commands, and new
       WQEs wait for slots.
   * - Atomics parked behind other packets of their QP
     - Atomics to one address run one at a time and in commit order among
       those held by placement lanes. An older atomic that still waits in its
       QP's park list behind another packet of that QP is not seen, so a
       younger atomic of another QP may run first (specification, section
       10.3).
   * - Read data held back by the payload row skid
     - A row write that meets the reader on its bank waits in a skid of eight
       rows, and the DMA engine takes a read beat only while both skids have
       room for every row in flight, so the builder's reads are never refused
       and a frame is never cut short. With both banks busy every cycle,
       interleaved beats of many reads can still fill a skid and hold the
       read data channel. Three QPs sending into a MAC without pacing still
       reach 126.21 frame bytes a cycle (``top_fence_rate`` seed 2, before
       its READs).
   * - ``QP_MODIFY`` with a new PSN on a QP with traffic
     - The context cache gathers the dynamic half, reloads the connection
       segment and broadcasts the gathered half with the new PSN. A change the
       owners make to the QP's dynamic fields during that host read is lost.
       No test modifies a PSN while packets flow.
   * - Timing at 320 MHz
     - The whole design meets the clock by the layout estimate with 125 ps
       to spare (``make synth``, slow corner). Under ideal clocks it misses
       by 582 ps, with a total negative slack of 256,119 ps over 831
       endpoints in the scheduler, WQE prefetcher, requester reliability,
       context cache, responder, DMA engine, doorbell unit and receive
       parser (README, section 3). Each unit alone (``make synth-unit``)
       meets the clock by the layout estimate except the responder (-337 ps,
       on the build of a duplicate's job in its placement lanes). The whole
       design was not synthesized again after the per-slot send state moved
       to four banks and the packet table to 256 entries. The scheduler alone
       then met the clock by the layout estimate with 0.3 ps to spare and
       missed it by 875 ps under ideal clocks, on the 256-entry pick into the
       descriptor RAM address. The doorbell unit's path from the prefetcher's
       ``m_act_ready`` into its fill decision misses by 85 ps in the whole
       design.
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - Files over the split guide
     - The scheduler's staging (``dn_sched_stage.v``, about 1,180 lines of
       logic) is well past the guide of about 600, and so is the
       scheduler's per-slot state (``dn_sched_qp.v``, about 860). The
       scheduler top and rate limiter, the responder top and placement and
       the WQE prefetcher are between 600 and 730. Lines of logic are
       counted without comments and blank lines.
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
