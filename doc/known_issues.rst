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
   * - Staging rate of small SENDs
     - ``sched_rates``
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
       At the top level, 0.5 small SENDs a
       cycle at a 400-cycle host would need about 200 payload reads in flight,
       against the 96 host read tags that request payload may use, so the
       host interface bounds that load to about 0.24 packets a cycle.
   * - Long QP not evicted on the sending engine
     - ``top_ctx_evict_staged``
     - The test wants the long QP's context line written back on each engine
       between the QP's first and last frame. A QP holds its context entry
       with a long pin for as long as it has send WQEs in flight
       (specification, section 10.6), so on A the long QP's line cannot leave
       the cache while the QP sends. On A it was written back twice, outside
       that window, and on B 12 and 10 times (seeds 1 and 2). No request was
       refused for room or dropped at either engine, and the data,
       completions and counters match the model.

   * - Other QPs' READ responses held behind a cold QP's pieces
     - ``top_placement_pool_cap``
     - Fifteen QPs of A keep 16 KB READs with 1 KB responses in flight
       while a sixteenth reads 64 KB at a time through four SGEs that each
       start 512 bytes before a page boundary. Its lkey is dropped once its
       requests have left, and A's host answers reads after 1,200 cycles.
       A response of the fifteen QPs, whose lkeys and translations are
       cached, must be placed within 108 cycles of its first beat
       (specification, section 10.4). Before the bursts the longest such
       wait is 72 cycles, during them 1,406 cycles with 322 responses over
       108 (seed 1, and 1,644 cycles with 523 in seed 2), and after them
       172 cycles with one response over 108 (149 in seed 2). The fifteen
       QPs place 37.84, 30.03 and 37.94 bytes a cycle before, during and
       after the bursts (seed 1), and the specification states no rate for
       this case. These figures were taken before the placement pool gave
       each QP a share. With the share, the cold QP's responses are refused
       and resent while its lkey stays cold, and in seed 1 a response of
       the fifteen QPs waited up to 2,371 cycles during the bursts and 190
       after them. Retired READs leave the hold queue in retirement order,
       so the cold QP's writes still hold the others' completions (READ
       completions behind a parked QP, below).

   * - READs and atomics linked around a WQE slot release
     - ``top_release_read_restart``
     - While class 0 is short of WQE slots, 160 QPs of class 1 each send two
       WRITEs whose answers B holds for 2,500 cycles on a link that loses
       nothing, and 148 of them are released (seed 1). Each is given a READ
       or atomic 200 to 2,108 cycles after its last request left, and a
       further READ and WRITE 4,000 cycles later, with one READ or atomic
       allowed in flight. Ten QPs given their READ 260 to 1,748 cycles
       after their last request (A's QP 2005 first) never send the later
       READ and WRITE within 1,500,000 cycles, as if the first READ's credit
       were not returned (seed 1, and QP 2056 at 872 cycles in seed 2). A
       counts 21 rewinds and 16 timer expiries where the model expects none,
       seven of those QPs restart once, 13,799 bytes of A's host memory
       differ from the model (seed 1), and reliability's checker fails
       ``a_restart_inside`` (seeds 1 and 2). Those figures were taken
       before reliability returned the READ credit of a dropped range. On
       the current tree no QP stalls. In seed 1 A counts 11 rewinds and 11
       timer expiries on a link that loses nothing, and everything else
       matches the model. In seed 2 the WRITE at WQE index 1 of A's QP 2074
       completes with status 10 (transport retry exceeded), its later WQEs
       are flushed, and reliability's checker fails ``a_range_contiguous``
       as they are. A reliability that dropped a READ response arriving while
       it held no open READ of the QP sent four QPs of each seed to ERROR in
       this test, and now such a response rewinds as before. Why the
       responses of resent requests are not taken was not found.

   * - Release sweep with a retransmit timeout that B's answers outlast
     - ``top_release_read_restart_fast_timer``
     - The sweep of ``top_release_read_restart`` runs with a retransmit
       timeout of 2^7 ticks of 64 cycles, so the racers' timers expire while
       B holds their answers. Within the run's first ten errors the swept
       READ or atomic (WQE index 2) of three or four QPs completes with
       status 10 (transport retry exceeded), which the model never expects,
       and their later WQEs are flushed (A's QPs 2074, 2095, 2098 and 2117
       in seed 1, and 2045, 2051 and 2110 in seed 2). Reliability's checker fails
       ``a_range_contiguous`` as those WQEs are flushed. Seven retries
       without progress take at least 57,344 cycles, far past B's hold of
       2,500 cycles, so the responses to the resent READ or atomic are not
       taken. No WRITE is sent again at a new PSN in either seed.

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
   * - First packet after a context load not rate-limited
     - A QP's rate reaches its limiter with the connection segment that
       staging reads after each context load, so the first packet after a load
       is sent whatever the token count. Its bytes are charged, so the long-run
       rate is kept.
   * - Short pins of a crowded context set have no turn
     - A short pin that finds the four ways of its set and all 16 overflow
       entries pinned, reserved or kept is answered ``RETRY`` and does not
       mark the set, so it has no priority over the other QPs' next pins.
       When other QPs keep every such entry pinned without a pause (more than
       20 QPs of one set with packets in flight on one engine, or fewer when
       long pins hold overflow entries), one QP's receive packets or staged
       responses can wait for as long as the others stream. With 16 QPs of
       each engine in one set every short pin finds an entry
       (``top_isolation_across_one_set``).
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
     - A QP that holds 16 or more of the 64 placement entries has its
       responses refused while 24 or fewer are free, but the jobs already
       past the event stage (up to nine) still bring their pieces, up to
       eight each when a response spans four SGEs and their page
       boundaries. QPs that hold fewer than 16 are never refused, so four or
       more cold QPs can still fill the pool and hold the walker. Each refusal costs the QP one rewind and one
       retry, and its resent READ is refused again while its lkey stays
       cold and its share is full. One cold QP on one-piece responses waited
       with 47 or 48 responses in the unit test.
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
       so that the receive port's row writes are not held by back-to-back
       reads. The rows of a large piece alternate banks and keep one read a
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
   * - Read data held back by the payload row skid
     - A row write that meets the reader on its bank waits in a skid of eight
       rows, and the DMA engine takes a read beat only while both skids have
       room for every row in flight, so the builder's reads are never refused
       and a frame is never cut short. With both banks busy every cycle,
       interleaved beats of many reads can still fill a skid and hold the
       read data channel. Three QPs sending into a MAC without pacing still
       reach 126.21 frame bytes a cycle (``top_fence_rate`` seed 2, before
       its READs).
   * - Timing at 320 MHz
     - The whole design (``make synth``, slow corner, README, section 3)
       missed the clock by 168 ps by the layout estimate, on the receive
       parser's free-list pick and the key cache's ``KEY_INVALIDATE`` end
       address. Both paths were changed after the run and meet the estimate
       in their units alone, but the whole design was not synthesized again.
       Under ideal clocks it misses by 853 ps, with a total negative slack
       of 4,887,150 ps over 12,039 endpoints. By unit, with the worst slack
       under ideal clocks: the scheduler -853 ps, from the send table's
       valid bits through the 256-entry pick to a packet's class and size;
       requester reliability -485 ps, from its wake wheel to the read
       address of its QP RAM; the context cache -389 ps, from the
       responder's read-ahead hints to the read address of its connection
       RAM; the responder -351 ps, between its placement lanes; the DMA
       engine -193 ps, from a placement lane to its write order queue; and
       the doorbell unit -175 ps, from the scheduler's response context to
       its second QPN. The receive parser alone misses the ideal clock by
       256 ps, from the receive WQE take answer into its commit stage's state
       RAM. The scheduler alone misses the layout estimate by 66 ps on the
       pick of a free slot in its per-slot state.
   * - Staging class choice timing
     - The class choice of request staging (``dn_sched_class``) forms 56
       cross products of 12-bit counts and 16-bit weights and eight limit
       products in one register stage, and picks a class from the ring heads
       in the cycle of the pop. Synthesized with the scheduler alone
       (``make synth-unit``), it misses the clock by 42 ps by the layout
       estimate and by 544 ps under ideal clocks, on paths from the
       configured weights and staging limit to the limit products. Its area is not reported apart from
       the scheduler's, which is 95,844 um2 in all.
   * - Routing with register-file macros
     - Units whose RAMs map to the ``fakeregfile`` macros do not route
       (``make pnr-unit``), because the macros' M4 supply stripes reach past
       their blockage. Units with ``fakeram`` macros route clean.
   * - Files over the split guide
     - The WQE prefetcher (``dn_wqe.v``) holds about 760 lines of logic,
       past the guide of about 600. The scheduler top and rate limiter, the
       responder top and placement and the key cache top (``dn_key.v``, about
       630) are between 600 and 730, and the scheduler's per-slot state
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
   * - Key entries placed by index alone
     - The key cache is direct-mapped by key index bits 10:0
       (microarchitecture, section 9), so two keys in use whose indices
       differ by a multiple of 2,048 evict each other's entry, and each
       lookup of one after the other waits for a key fill. The translation
       lines are kept in four-way sets by least recent use, and the key
       entries are not.
