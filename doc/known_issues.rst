=========================
Dulnain-RNIC Known Issues
=========================

1. Failing tests
================

Every test that fails is listed in the following table with its reason. A test
named in the Test column is expected to fail, and ``make test`` reports it as
XFAIL without failing. A name of the form ``NAME-SEED`` lists one seed of a test
whose other seeds pass. The Failure column gives the texts of the error lines
that the test prints when it fails for the reason given. A listed run is XFAIL
only when it ends on errors reported by the test or its checkers, every error
line holds one of those texts and at least one such line is present, so a
time-out, a crash of the simulator or any other error still fails. The list
is kept true: a listed test that passes fails ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 18 20 27 35

   * - Item
     - Test
     - Failure
     - Reason
   * - Staging rate of small SENDs
     - ``sched_rates``
     - ``64-byte SENDs under one packet every two cycles``
     - 64 QPs of 64-byte SENDs reach 0.260 packets a cycle against 0.5. The
       staging engine sends the three operations of each packet (load, WQE
       load and commit) through its one operation port, which carries an
       operation in 84% of cycles. The staging limit also holds them back.
       Each context counts a full frame of 4,160 bytes while it plans, so
       the default of 64 KB lets about 13 contexts plan beside the packets
       that wait for their payload. A limit of 96 KB gave 0.279, but then the
       parts of four backlogged classes exceed the cells they can hold, and
       ``top_shares`` fell to 42.38, 28.82, 14.35 and 14.45 percent. The
       design before the staging class choice reached 0.280 on the same
       testbench. The unit testbench does not limit host reads in flight.
       At the top level (``top_send_rate``, seed 1), 64 QPs posting 64-byte
       SENDs continuously to a 400-cycle host reach 0.049 packets a cycle
       (980 frames in 20,112 cycles). The bound there is the WQE
       prefetcher's 16 fetches, of which 15.2 are in flight on average. A
       frame takes 0.75 send WQE reads, so 14.9 WQE reads in flight at 406
       cycles each carry 0.049 packets a cycle. The sending engine keeps 34
       host reads in flight on average and at most 90, against the 96 tags
       that request payload may use.
   * - Context lines of the long QPs not seen evicted with packets staged
     - ``top_ctx_evict_staged``
     - ``no frame of a long QP left between its line's write-back``,
       ``top_ctx_evict_staged: 0 mismatches``
     - The test needs a frame of a long QP that leaves after a write-back of
       its context line and before the data of the line's next read comes
       back, which shows that the line was evicted with the QP's packets
       staged. The responder holds its line only for each packet and
       response, and the requester holds it long while it has send WQEs in
       flight (specification, section 10.6). In seed 2 A's line was written
       back at cycles 15,138 and 140,718, before the QP's first frame
       (91,068) and after its last (139,041). B's line was written back four
       times, two of them at cycles 110,599 and 111,403 while the QP sent
       (103,546 to 140,124), but each time the data of the next read came
       back (111,328 and 114,431) before the QP's next frame left. The data,
       completions and counters match the model, and B's six RNR NAKs for
       requests refused for room are those of rule R22 that the model
       expects. Seed 1 fails the same check, with the data, completions and
       counters matching the model.

   * - Other QPs' READ responses held behind a cold QP's pieces
     - ``top_placement_pool_cap``
     - ``during the bursts a response of another QP waited``,
       ``after the bursts a response of another QP waited``,
       ``top_placement_pool_cap: 0 mismatches``
     - Fifteen QPs of A keep 16 KB READs with 1 KB responses in flight
       while a sixteenth reads 64 KB at a time through four SGEs that each
       start 512 bytes before a page boundary. Its lkey is dropped once its
       requests have left, and A's host answers reads after 1,200 cycles.
       A response of the fifteen QPs, whose lkeys and translations are
       cached, must be placed within 108 cycles of its first beat
       (specification, section 10.4). The cold QP's jobs beyond its share of
       the placement pool wait in the park before the walker while its lkey
       stays cold. Before the bursts the longest such wait is 50 cycles,
       during them 1,265 cycles with 157 responses over 108 (seed 1, and
       1,263 cycles with 124 in seed 2), and after them 179 cycles with two
       responses over 108 (178 cycles with one in seed 2). The fifteen QPs
       place 37.83, 32.51 and 37.96 bytes a cycle before, during and after the
       bursts (seed 1), and the specification states no rate for this case.
       Retired READs leave the hold queue in retirement order, so the cold
       QP's writes still hold the others' completions (READ completions
       behind a parked QP, below).
   * - Sender's timer after a request dropped at once
     - ``top_drop_at_once_lossless``
     - ``with no WQE left to send``
     - Forty QPs of A send bulk WRITEs to forty QPs of B that share one
       context set, on a slow host. In seed 1 B refused 854 requests for room
       and dropped 202 at once. B's QP 8028 sent an RNR NAK at PSN 019231
       in cycle 178,378, and A's QP 4213 resent PSNs 019231 to 019240 from
       cycle 181,120. The resent 019231 drew no answer, which fits a copy
       dropped at once while the flag of rule R12 is still set, since such a
       copy draws no NAK. A's retransmit timer then rewound the QP in cycle
       1,247,476, 2^14 ticks of 64 cycles after its last frame
       (specification, section 8.3), which is specified
       behaviour. The board follows sequence NAKs after drops at once but
       not a rewind by the timer, so it takes the resent WRITE packets as
       new frames with no WQE left to send.
   * - Frames of QPs in ERROR after a burst of reliability errors
     - ``top_error_burst_rel``
     - ``in ERROR sent``, ``mismatches``
     - In the test, 32 QPs of class 0 keep a READ unanswered and class 0
       short of WQE slots, and 24 further QPs of class 0 give their slots
       back. The READs are then answered with a NAK remote access error and
       the other QPs with an ACK, while 24 QPs of class 1 send to B. A QP
       whose READ failed goes on staging its later SENDs and WRITEs until
       its ``qperr`` notice reaches the scheduler, and the board takes such
       frames for 4,000 cycles after the error. In seed 2, where A's host
       takes writes in 42% of cycles, the NAKs arrived from cycle 44,071
       over 462 cycles. Reliability handed the last of the 32 errors to the
       completion engine about 2,600 cycles after the first, each behind the
       retirements queued before it. The four error entries, each held up to
       about 850 cycles by its QP's flush range and event in the completion
       intake, then started one transition about every 180 cycles. QPs 9716,
       9718, 9725 and 9728 to 9730, whose errors came last, sent frames
       4,025 to 4,212 cycles after their errors. Seed 4 fails in the same
       way, at 4,077 to 4,512 cycles, and seeds 1 and 3 at 4,005 to 5,036
       cycles.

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
       small SENDs (``sched_rates``). An engine whose loads answer with the
       current WQE's records and whose commits take a port and lane of their
       own, with the packet size given back to the class count from the
       plan's third stage and one payload read job taken a cycle, reached
       0.313 packets a cycle with 16 contexts and 0.380 with 32, whose
       context arrays would pass the 4,096 bits that synthesis allows
       outside the RAM wrappers. That engine keeps a full 32 KB quantum of
       4,096-byte frames ready for one QP a class, and in the one-QP-a-class
       phase of ``top_shares`` (seed 1) the responder then held up to 226 of
       its 256 RX cells and refused a WRITE for room, where it holds at most
       189 behind the present engine. The faster engine waits for a
       responder that places such bursts of one QP without filling its RX
       buffer.
   * - Lines that can never be written loaded again after each eviction
     - A write-back entry kept after a failed write asks for its QP's line
       to be loaded again, and that load frees it. A QP whose line can never
       be written therefore returns to its set after every eviction, and
       each return costs a context read, a write and a way of the set. In
       ``top_ctx_wb_error_idle`` ten idle lines of QPs in ERROR failed 46
       and 48 write-backs over two rounds of traffic in their sets (seeds 1
       and 2). This lasts until software destroys the QP.
   * - Responder errors with every error entry held not reached at the top level
     - The completion engine takes every responder error into a work queue
       of its own, so that the notices waiting in the responder behind it
       can pass and free the error entries. Only the unit test
       ``cqe_error_room`` offers responder errors, with and without a CQE,
       while every error entry waits for its flush range and the other work
       queue is full. No top-level test offers one in that state, so the
       case is not seen with the responder and the doorbell manager in the
       loop.
   * - Error of a QP still queued at its reset
     - ``QP_MODIFY`` to RESET and ``QP_CREATE`` clear the QP's error bit in
       the completion engine, but an error of the QP that still waits in a
       work queue, in the pending bitmap or parked with an owed status moves
       the QP to ERROR afterwards all the same. A parked reliability error
       waits until the work queue has room, which during a burst of errors
       of many QPs can take as long as several QPs' flushes. No test
       produces this case.
   * - First packet after a context load not rate-limited
     - A QP's rate reaches its limiter with the connection segment that
       staging reads after each context load, so the first packet after a load
       is sent whatever the token count. Its bytes are charged, so the long-run
       rate is kept.
   * - Short pins of a crowded context set have no turn
     - A short pin that finds the four ways of its set and all 16 overflow
       entries pinned, reserved or kept is answered ``RETRY`` and does not
       mark the set, so it has no priority over the other QPs' next pins.
       Long pins hold at most three ways of a set and 13 overflow entries,
       so the fourth way and at least three overflow entries are then held
       by other QPs' short pins. When those QPs keep them pinned without a
       pause, one QP's receive packets or staged responses can wait for as
       long as the others stream. The waiting packets hold their RX cells,
       so other QPs' requests are then refused with an RNR NAK and, once
       every refusal cell is in use, dropped at once, which their requesters
       recover from through a sequence NAK. With 16 QPs of each engine in one
       set every short pin finds an entry (``top_isolation_across_one_set``).
       While response staging waits for such a pin, the responder's four
       duplicate slots can fill, and further duplicate READs or atomics are
       then dropped unanswered (specification, rule R15).
   * - Refetch notices wait for one of 16 entries
     - The hold queue keeps 16 entries for refetch notices beside its one
       for each WQE slot. When 16 notices are queued, as when more than 16
       released QPs are answered while a READ's placement writes hold the
       queue, the retire stage waits for one to leave, and the retirements
       of every QP behind it wait too. The queue drains without the retire
       stage, so the wait ends, but it is not confined to the QPs that
       refetch.
   * - Packets below a moved una sent after a refetch
     - The ``REFETCH`` command carries ``UNA_PSN`` as the resend floor, and
       una moving while the refetched WQEs wait for slots reaches the
       scheduler only as the ``ACK_ADVANCE`` of the first refetched range
       that una has entered or passed. Packets between the two floors that
       are staged before that advance has come back through the event and
       retire stages are sent again and acknowledged as duplicates. A
       ``REWIND`` asked for while the list is empty is left out, as the
       floor raise it replaced did not rewind either, and the
       retransmit timer recovers a loss met in that time.
   * - Placement pool share not exact
     - A QP that holds 16 or more of the 64 placement entries has its jobs
       parked while 24 or fewer are free, but the jobs already past the park
       (up to 21) still bring their pieces, up to eight each when a response
       spans four SGEs and their page boundaries. QPs that hold fewer than 16
       are never parked, so four or more cold QPs can still fill the pool and
       hold the walker, and a crowded QP that finds all eight park slots held
       is not parked either. Parked responses keep their RX
       cells, so a cold QP's long READ at line rate can fill the RX buffer
       and hold the receive stream until its lkey is answered (specification,
       section 10.4).
   * - Refetched packets below una staged one by one
     - A refetched QP stages its packets from the first PSN of its oldest
       WQE and creates those below una discarded, so each takes a staging
       step, its key checks and a cell grant without leaving. A QP released
       late in a long message therefore takes one staging step for every
       packet already acknowledged before it sends again. Moving the send
       point to una in one step, as a rewind does, needs the WQE's first
       PSN, which the staging engine learns only when it stages the WQE's
       first packet, and is not built.
   * - Room refusal after spent RNR retries
     - Every refusal for room at the expected PSN sends an RNR NAK (rule
       R22), which costs an RNR retry. A QP whose RNR retries were spent on
       an empty receive queue therefore reaches ERROR when its resend at the
       same PSN is refused for room, unless ``RNR_RETRY`` is 7, as a first
       run of the message model showed. The message model explores room
       refusals only where they meet a recovery from a fault, one a run in
       ``make model``. A copy that allows two a run, so that a resend can be
       refused again, explored 11,738,282 states without an error.
   * - Refused requests beyond the refusal cells
     - A request refused for room needs one of the 8 refusal cells to reach
       the commit stage. A refused request that finds none is dropped at once
       without a NAK and recovered by the sequence NAK of its QP's next
       request or by the sender's timer. More than 8 refused requests held at
       once meet this.
   * - Receive WQE reads start after commit
     - The rkey of a WRITE, READ or atomic is touched in the key cache when
       its headers are parsed, but a SEND's receive WQE is still read by its
       placement lane only after the request is committed and its context is
       loaded, and its lkey check waits for the WQE because the lkey is in the
       WQE. A read-ahead hint from the parser cannot be formed there, because
       the responder's read-ahead unit needs the QP's cache slot, its RQ or
       SRQ and the consumer index, which are known only after the context
       lookup and the commit stage's take. A WQE read before the producer
       index shows it posted could also return a WQE that software has not
       yet written, and the table would keep it. A cold SEND therefore still
       waits for its context load, its WQE read and its key fills in turn
       (about 1,200 cycles from commit, design review finding RX-1).
   * - Touches dropped, and their share of the miss table
     - A touch is taken only in a cycle that no port or replay asks for, and
       its queue keeps the oldest four, so while the ports ask in most cycles
       newer touches are dropped (613 of 654 in the random phase of the
       ``key`` unit test, seed 1). A touch fills only the translation line of
       the request's first address, so a long WRITE that crosses lines fills
       the later ones at placement. In ``top_rx_cold_bidir`` (seed 1) 56 of
       each engine's 96 touches find no free shared miss entry, so the mean
       hold of a WRITE frame stays about 710 cycles (715 and 720 on the two
       engines without touches, 704 and 721 with them), while the two rounds
       end in 30,832 and 30,000 cycles against 32,428 and 32,540. The touches
       that do hold shared entries can delay reliability's lkey checks. The
       99th percentile of the READ response wait rises from 552 to 602 cycles
       while its maximum falls from 679 to 647, and in seed 2 the 99th
       percentile falls from 639 to 547 while the maximum rises from 683 to
       726 (rounds of 31,352 and 29,569 cycles against 32,148 and 32,724).
       Entries of their own for touches shortened the hold but lengthened the
       READ response wait further (microarchitecture, section 9.4). A peer
       can send requests
       with any rkey and so make the engine read the key and translation
       entries it names, which changes only the contents of the caches.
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
   * - READ completions behind a parked QP
     - Placement lets the READ responses of other QPs pass one whose lkey
       or translation is cold, but retired READs and atomics still leave the
       hold queue in retirement order. Their completions, and the WQE slots
       they hold, wait for the parked QP's writes (a key fill followed by a
       translation fill, about 770 cycles at a 400-cycle host). A long wait
       can leave the scheduler short of WQE slots, which slows new requests
       but never the responses already sent.
   * - Row reads of one bank two cycles apart
     - Placement reads rows of one RX buffer bank at most every other cycle,
       so that a run of small responses leaves the even bank to the
       responder's reads. The rows of a large piece alternate banks and keep one read a
       cycle, but a small response whose SGEs split it into several pieces
       within one row reads that row once for each piece, so it takes two
       cycles a piece. No test measures that case.
   * - READ retirement commands at the scheduler
     - A READ sends the scheduler two commands (``RETIRE`` and credit), and
       the scheduler takes about 0.4 commands a cycle while it stages. The
       hold queue has one entry for each WQE slot beside those kept for
       refetch notices, so retirement never waits for it, but in a long
       stream of small READs the retired WQEs
       keep their slots until the scheduler takes their commands, and new
       WQEs wait for slots.
   * - Receive path held behind a long-parked atomic
     - The responder stops taking committed requests while 1,008 requests
       have been committed since the oldest atomic that still waits behind
       other requests of its QP, or while 112 later atomics hold tickets, so
       that its ticket table does not alias. The commit stage, and in time
       the receive stream, then wait for that one QP (specification, section
       10.4). At one request every two cycles this needs an atomic held for
       about 2,000 cycles, and no test produces it. A ticket carried in the
       park list's record would remove the bound.
   * - Payload row skid search at 32 rows
     - Each payload buffer bank's skid holds 32 rows of ``DN_DATA_W`` bits in
       flops, and a row read searches all 32 entries for a queued write.
       Synthesized alone (``make synth-unit``), the payload buffer takes
       95,673 um2, and the search meets the layout estimate by 17 ps but
       misses the clock by 231 ps under ideal clocks, from the read row
       (``s_pbrd_data``) to the entry it finds.
   * - NAK after an ACK for a failed placement write
     - A placement write that host memory fails is answered with a NAK
       remote operational error for the PSN of the packet that issued it,
       even when an ACK covering that PSN has already left. The requester
       then sees a NAK for a PSN it has retired. The responder keeps no
       record of the ACKs that have left, so it cannot tell the two cases
       apart.
   * - Timing at 320 MHz
     - Every unit built alone (``make synth-unit``, slow corner, README,
       section 3) but the register file misses the clock by the layout
       estimate. In each, the worst path by the estimate runs from an input
       port to an output port through valid and ready logic. The half-period
       port budgets leave such a path only the clock jitter, so it fails by
       its own delay, and only timing of the assembled engine can clear it.
       The worst of these paths are the following:

       * the scheduler, -525 ps, ``s_rcmd_data`` to ``s_wqev_ready``
       * the context cache, -339 ps, ``s_sctx_valid`` to ``s_sctx_ready``
       * the responder, -263 ps, ``s_rspev_data`` to ``s_rxreq_ready``
       * the DMA engine, -196 ps, ``s_ctxwr_valid`` to ``s_ctxwr_ready``
       * the completion engine, -153 ps, ``s_rcpl_valid`` to
         ``s_rsperr_ready``
       * the payload buffer, -108 ps, ``s_prow_valid`` to ``s_pbrd_ready``
       * the key cache, -107 ps, ``s_lkey_valid`` to ``s_lkey_ready``
       * the receive parser, -103 ps, ``s_rxrd_rel_data`` to
         ``s_rxrd_resp_ready``
       * the doorbell unit, -99 ps, ``s_dbell_data`` to ``s_dbell_ready``
       * the WQE prefetcher, -78 ps, ``s_wfree_valid`` to ``s_wfree_ready``
       * requester reliability, -60 ps, ``s_wpsn_valid`` to
         ``s_wpsn_ready``
       * the builder, -52 ps, ``m_pbrd_ready`` to ``m_pbrd_valid``

       Of the paths that start or end at a register, the scheduler's misses
       the estimate by 378 ps, from the PSN of its per-slot state's first
       lane stage (``u_qp.r1_psn_reg``) to the discard marks of its packet
       table, and the context cache's by 6 ps, from ``commit_held`` to its
       gather state. Under ideal clocks requester reliability misses by
       897 ps, from the lkey answer (``s_lkey_rsp_data``) through the
       placement pool's pick to the picked key, and its event stage by
       252 ps, from ``p1_first_reg`` through the rulings to the RNR wake
       wheel's delay. The responder misses by 569 ps, from ``s_rspev_data``
       to the intake's active bits, with 10,399 endpoints failing in its
       intake, lanes, ring, receive WQE, state and cut stages. The doorbell
       unit misses by 786 ps, from ``m_act_ready`` to its second QPN. A
       register slice before its SQ producer index reads and an ``act``
       queue whose room is counted from registers met the clock there, but
       ``top_isolation_across`` then moved 0.85 of line rate and
       ``top_line_rate_key_miss`` 77.99 frame bytes a cycle, so it is not in
       the design.

       From register to register under ideal clocks the scheduler misses by
       595 ps, in the free slot search of its per-slot state
       (``u_qp.u_slots.free_valid_reg`` to ``pick_reg``). Paths in its
       rings, the staging issue stage, the whole-WQE key checks, the rate
       limiter and the create and discard inputs of the packet table also
       miss, by up to 353 ps. The packet table's pick and credits and the
       products of the staging class choice meet the clock. Because the
       scheduler's port-to-port paths are out of reach, synthesis aims the
       whole unit at a longer period, so its register paths move by a few
       hundred picoseconds between runs of nearly the same RTL.

       Routed alone (``make pnr-unit``), the builder misses setup by 260 ps
       at the slow corner, from ``rst`` to ``m_sent_valid``. The whole
       design has not been synthesized on this RTL or under these
       constraints.

       The figures above are from the units before four later changes,
       which have not been synthesized. The whole-WQE key checks keep one
       job slot for each staging context, with an age matrix and the SGEs of
       every slot in registers (8,192 bits), and the RX buffer's read grant
       now depends on the row that the receive intake offers in the same
       cycle. The completion engine's ``qperr`` notice also waits for the
       queue room of every unit that queues notices, and its error bit
       pipeline reads and writes a RAM of owed statuses (128 words of 512
       bits) beside the error bits, and a QP's field there decides, with
       its error bit, whether an error adds work.
   * - Staging class choice timing
     - The class choice of request staging (``dn_sched_class``) picks a
       class from the ring heads in the cycle of the pop. Synthesized with
       the scheduler alone (``make synth-unit``), its products and compares
       meet the clock under ideal clocks, but the pick misses by 102 ps, on
       paths from the rings' valid bits (``u_qp.u_ring.ring_valid_reg``)
       through the pick to the staged-ahead counts. Its area is not reported
       apart from the scheduler's, which is 97,151 um2 in all.
   * - Release sign-off not built
     - There is no ``make pnr`` of the whole design, no equivalence proof of
       a routed netlist against the RTL and no gate-level test of the
       synthesized netlist started from unknown values. Only single units go
       through the router (``make pnr-unit``).
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - Files over the split guide
     - The WQE prefetcher (``dn_wqe.v``) holds about 760 lines of logic,
       past the guide of about 600. The scheduler top and rate limiter, the
       responder top and placement and the key cache top (``dn_key.v``, about
       670) are between 600 and 730, and the scheduler's per-slot state
       (``dn_sched_qp.v``) and staging top (``dn_sched_stage.v``) hold about
       630 and 620. Lines of logic are counted without comments and blank
       lines.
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
     - Contiguous PSNs, one PSN range for every WQE however often its range
       is sent, and completion of each WQE once in post order are asserted
       in the reliability and completion checkers, and at the top-level
       ports by the top-level checker. At the ports a resend must
       lie inside the window of rule R1, and after a sequence NAK or RNR NAK
       that the QP acts on, its first frame that goes back must start at
       the NAKed PSN, after an RNR NAK no earlier than the RNR delay. The
       ports do not show una, so a NAK is not followed when a READ or atomic
       before its PSN still lacks its last response, and the rewind may go
       back as far as the checker's bound on una when the QP's retransmit
       timer may have expired unseen. Send CQEs may skip the indices of
       unsignaled WQEs, and receive CQEs from an SRQ are not checked. That
       both memory images match the model needs the model, so the testbench
       checks it.
   * - Commit writes put off by a fill are not reached in the unit test
     - The ``rxp`` unit test fills a QP's context only while setting it up,
       so a commit write that meets a fill, and a decision held behind it,
       are reached only by top-level tests such as ``top_ctx_thrash``. The
       test also reads the take answer in the cycle of the decision, which a
       held take would no longer match.
   * - Send index during resends
     - The scheduler's send index (``SQ_SEND``) is set by the commit that
       ends a WQE and by a ``RETIRE`` of the current WQE. It is not moved
       back by a rewind, which carries no SQ index, or by a release.
       A QP destroyed or evicted while it resends writes back the index
       after the newest WQE it has sent. An idle QP writes back its
       producer index.
   * - SRQ WQE of a message cut without a QP error
     - The commit stage ends a SEND in progress and completes its SRQ WQE
       only on a ``qperr`` notice. A ``QP_MODIFY`` to RESET or a
       ``QP_DESTROY`` of a QP in RTR or RTS with such a SEND leaves the WQE
       without a CQE, and a move to RESET keeps ``IN_SEND`` set in the
       responder segment (specification, section 10.5, leaves a destroy with
       work in flight undefined). No test produces this case.
   * - WRITEs refused for room in the one-QP-a-class phase of ``top_shares``
     - In the phase of ``top_shares`` with one QP a class (seed 1), B's
       responder held up to 226 of its 256 RX cells and refused three
       requests for room. It sent two RNR NAKs (rule R22), A sent the WRITEs
       again and the data matched the model. The design before the whole-WQE
       line checks (microarchitecture, section 14.2) held at most 180 cells
       in the same run and refused none. The shares of the phase were 49.60,
       25.19, 12.63 and 12.58 percent, within the target. In the isolation
       loads measured from a cold start (seed 1) B held up to 227 cells and
       refused 35 and 37 requests, while the WRITEs' rkey translations were
       filled, and both isolation targets were met. The cause was not located.
       The line checks move the commit of a WQE's first packet by a few
       cycles, and the responder fills in the same way behind the faster
       staging engine (Request staging bound by the staging engine's
       operation port, above).
   * - Notice slot used after its pin is released
     - The short pin of a ``qperr`` notice's slot is released once the
       receive commit stage has read the slot for the notice. The
       scheduler's per-slot state and rate limiter, reliability's event stage
       and the responder's drop entries queue the notice and use its slot
       later, and no bound on that delay against the release is shown. A slot
       evicted and filled with another QP in between would have the new QP's
       work dropped or held. No test produces this case.
   * - READ answers kept on a loose record
     - The response state's record of the oldest receive completion not yet
       covered by an issued answer cannot move past a READ whose answer is
       issued while more ring entries or an ACK wait behind it. A ``qperr``
       notice that finds ring entries counted and the record loose keeps
       them, and the QP sends those READ responses and its ACK after the
       error, even when every completion they acknowledge is still queued
       and could have been flushed. No test produces this case.
   * - Key entries placed by index alone
     - The key cache is direct-mapped by key index bits 10:0
       (microarchitecture, section 9), so two keys in use whose indices
       differ by a multiple of 2,048 evict each other's entry, and each
       lookup of one after the other waits for a key fill. The translation
       lines are kept in four-way sets by least recent use, and the key
       entries are not.
   * - Notices held by a cut behind a responder error without a CQE
     - The receive commit stage passes a ``qperr`` notice on only once the
       cut of the notice ahead of it has entered the responder, which takes
       a cut only while its completion queue has room. The commit stage's
       queue of four notices is part of the completion engine's notice room.
       A responder error with a CQE never waits in the completion engine,
       but one without a CQE for a QP already in ERROR waits while eight
       ``rspknown`` answers of other QPs wait, and each answer waits for the
       notices of the errors taken before it. With such an error at the head
       of a full completion queue and a cut waiting for that queue, the
       answers, the notices and the cut would wait for each other. A cut
       waits in this way only for an SRQ SEND in progress at its QP's error.
       No test produces this case.
   * - Error bit changed by a refused QP command
     - The completion engine acts on the broadcast of a QP command, not on
       the context cache's answer. A ``QP_CREATE`` refused with status 2, or
       a refused ``QP_MODIFY`` to RESET, still clears the QP's error bit, and
       a ``QP_MODIFY`` to ERROR of a QP that was never created still starts
       an error transition and writes a QP error event. No test issues these
       commands with an error bit set.
   * - Lanes taken before the drop set fills
     - The intake keeps a lane for QPs in the responder's drop set only while
       the set holds a QP, and an error of a QP outside the set is released
       only while two drop entries are free. While the set is empty every
       lane may take a request of any QP. If all 16 lanes hold such requests
       that fail their checks, and notices of errors found elsewhere
       (reliability, host memory, ``QP_MODIFY``) for QPs with parked
       requests fill the entries before the first of them is released, every
       lane waits for entries that only a lane can free. The same holds when a lane's later atomic
       waits for an atomic that has no lane while its QP enters the drop set
       by such a notice, and a request of that QP takes the kept lane behind
       it. No test produces this case.
   * - Fetch bit write of a ``QP_MODIFY`` replaced by the next command
     - The doorbell manager holds the fetch bit write of a ``QP_MODIFY`` in
       one register after the context cache has answered, until its set
       queue has room, and the next QP command broadcast replaces the
       register. The command register does not wait for that write, so a
       write that waits longer than the next command takes would be lost.
       The checker asserts that every such write is taken in time, and no
       test has fired it. A version in which the doorbell manager answers
       ``QP_MODIFY`` only once its write is taken made a healthy SRQ QP's
       last SEND of ``top_key_error_soak`` and ``top_key_page_soak`` (seed
       1) never complete, through the stale context answer of the next row,
       and is not part of the design.
   * - SRQ WQE taken by a stale context answer after a QP error
     - The receive commit stage judges a parked packet's QP state from its
       context answer, which can be older than the QP's move to ERROR. The
       ``qperr`` notice passes the commit stage to cut an SRQ SEND in
       progress, but a parked packet picked after the notice still carries
       the old RTR or RTS answer and can start a new message of several
       packets, which takes an SRQ WQE. The rest of that message is dropped
       and the cut has already passed, so the WQE gets neither a receive CQE
       nor a flush CQE, and the SRQ is one WQE short for later senders. In
       ``top_key_error_soak`` seed 1, with the doorbell manager answering
       ``QP_MODIFY`` only once its fetch bit write was taken (a version that
       is not part of the design), B's QP 3337 took SRQ index 11 five cycles
       after its notice, and a healthy QP's last SEND was refused with RNR
       NAKs until the end of the run. The present design passes that test,
       because the timing differs. A mark set by the notice and cleared
       only by a context fill would drop every request of a QP brought back
       through RESET in the same cache slot without a fill, so a mark kept by
       QPN and cleared by ``QP_CREATE`` and ``QP_MODIFY`` to RESET, or a flush
       of such a WQE in the responder's drop entry, is needed.
