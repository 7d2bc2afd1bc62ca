==========================
Dulnain-RNIC Design Review
==========================

1. Scope
========

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the plan. They traced concrete
cases through it (operations meeting on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. A second review of the plan
added the cases R2-1 to R2-6, and the model check of the protocol and the
requester pipeline added CE-1 to CE-3. The change of the receive path that let
a request wait for RX room added RX-1 to RX-3, and their fixes now follow the
receive path in which a request without room is refused. Every finding below
was fixed in the architecture and the specification, except where the table
says otherwise.

2. Findings
===========

The findings are listed in the following table. A test named in the last column
is a top-level test in ``dv/tests`` unless it is marked as a unit test. A name
marked "planned" is in the test plan but not yet written. A covering test that
does not pass yet is carried by the known-issues list with its reason.

.. list-table::
   :header-rows: 1
   :widths: 8 30 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-01
     - A WRITE to buffer X then a READ of X on one QP. The READ's host reads overtake the WRITE's queued placement writes and return old data. Two FETCH_ADDs to one address both read the old value.
     - High
     - Host writes are numbered in issue order. A READ or atomic job issues its host reads only after the response of the last write issued before it became ready.
     - ``top_write_then_read``, ``top_atomic_same_addr``
   * - DR-02
     - A READ into L, then a fenced WRITE that sends L. The READ retires while its placement writes queue, and the WRITE sends stale L.
     - High
     - A READ or atomic completes (retirement, fence, credit) only after its placement writes' responses return.
     - ``top_fence_read``, ``top_fence_rate``
   * - DR-03
     - A dirty context line is evicted and the next packet of the QP refills it from host memory before the write-back lands.
     - High
     - An evicted line stays in a write-back buffer until its write response returns, and a matching miss is served from it.
     - ``qpc`` unit test, ``top_ctx_thrash``
   * - DR-04
     - Software changes a connection segment in host memory and an unrelated eviction overwrites it.
     - High
     - The engine writes back only bytes 64 to 127 with strobes. The connection segment changes only by ``QP_MODIFY``, which reloads it.
     - ``qpc`` unit test, ``top_modify_active``
   * - DR-05
     - SRQ WQEs held per QP are stranded when the QP goes idle or is evicted.
     - High
     - SRQ WQEs are taken by index in SRQ order at the commit stage and fetched on demand.
     - ``resp`` unit test (three QPs on one SRQ), ``top_srq_order``
   * - DR-06
     - The expected PSN advances before the responder finds no receive WQE, so the retried SEND is a duplicate and is never delivered.
     - High
     - One commit stage classifies and commits. RNR is decided there from the queue indices and leaves the expected PSN unchanged. After commit a packet only waits.
     - ``rxp`` unit test, ``top_rnr_retry``, ``top_rnr_exhaust_rate``
   * - DR-07
     - Atomic results in a shared pool are freed before a duplicate arrives, or never freed.
     - High
     - Each QP has a 16-entry responder resource ring in host memory holding the result; the on-chip pool is a cache.
     - ``resp`` unit test (duplicate atomic from the ring), ``top_atomic_dup``
   * - DR-08
     - One lost READ response makes every later response rewind again. A lost last READ response before a SEND's ACK is never requested again.
     - High
     - Rewind once per loss and ignore out-of-sequence responses until the expected one or the timer. An ACK beyond an unfinished READ is an implied NAK.
     - ``top_read_loss``, ``top_psn_wrap_resend``
   * - DR-09
     - Two engines long-pin three ways of a set with READs outstanding, and each side's READ job is refused a pin.
     - High
     - Responses hold no long pin. Response state is in the responder segment with a response-pending bitmap, and staged responses pin briefly.
     - ``top_set_collide``
   * - DR-10
     - A QP in ERROR has WQEs not yet fetched, so the flush cannot reach them and later posts are lost.
     - High path runs
     - CQEs name WQEs by index. In ERROR the prefetch to the producer index, later doorbells included, passing WQEs marked flushed.
     - ``top_error_flush``, ``top_rnr_exhaust_rate``, ``top_reset_one``
   * - DR-11
     - 15 big QPs and one small QP in one class. A queue of 16-cell requests sits ahead of the small request, giving about 2.3 times idle.
     - High
     - Per-class staging limit (default 192 cells) and round-robin admission in which a fitting request may pass a bounded number of times.
     - ``top_isolation_within``
   * - DR-12
     - Two packets staged per QP caps one QP at about 20 bytes a cycle, so one QP per class cannot hold the 4:2:1:1 shares.
     - High
     - Stage ahead by bytes up to the per-QP cap (default 176 cells).
     - ``top_shares``
   * - DR-13
     - The single-port payload and RX buffers need 1.24 accesses a cycle at line rate.
     - High
     - Even and odd rows in separate banks, with a 32-row writer skid per bank. The builder starts a frame's row reads only while both skids have room for all of them.
     - ``pbuf`` unit test, ``top_line_rate``
   * - DR-14
     - Three big QPs and the small QP share a context cache set, and the small QP's long pin is refused for the whole transfer.
     - High
     - A 16-entry fully associative overflow takes long pins beyond three ways of a set and any miss that a full set refuses, so the fourth way and the overflow always serve short pins. A refused long pin marks the set contended, and other QPs' long pins wait until it has its entry. A filled slot is kept for its QP for at most 2,048 cycles.
     - ``qpc`` unit test (overflow, contended set, kept ways that are never looked up), ``top_isolation_across_one_set``, ``top_isolation_within_one_set``, ``top_set_pins``, ``top_ctx_evict_staged``
   * - DR-15
     - A 512-entry READ job pool serves only 32 QPs with 16 READs each.
     - Medium
     - The responder resource ring of DR-07 holds 16 per QP, and the on-chip pool is a cache.
     - ``top_read_depth``
   * - R2-1
     - A late ACK during a retransmission retires a WQE whose slot is then refilled by another QP while the scheduler still sends from it.
     - High
     - An ACK that passes the send point moves it to the first unacknowledged PSN (``ACK_ADVANCE``). A slot is freed only when the scheduler reports that no staged packet or read still uses it.
     - ``sched`` unit test, ``top_late_ack``
   * - R2-2
     - Two atomics from two QPs to one address. The second records its write number before the first has issued its result write, so both read the old value.
     - High
     - A table of atomics in flight by 8-byte address holds an atomic's read until every older atomic to those bytes has its write response.
     - ``resp`` unit test (four QPs adding to one counter), ``top_atomic_same_addr``
   * - R2-3
     - A budget-full clear of the active bit lands after the slots it counted have all retired, and no later event sets the bit again.
     - High
     - Slot frees and clears travel on one ordered channel, and a free for a QP cleared on budget sends a set after the clear.
     - ``wqe`` unit test, ``top_budget_wakeup``
   * - R2-4
     - A short RNR or rate-limiter wake queued behind a 200-tick retransmit deadline in a one-link wheel is served 100 times late.
     - Medium
     - A second timer wheel with its own link per QP holds RNR and rate-limiter wakes. Retransmit deadlines only move later and stay in the first.
     - ``top_rate_wake``
   * - R2-5
     - 512 QPs waiting on a dead peer each hold one WQE slot for half a second, so healthy QPs of that class cannot fetch WQEs.
     - High
     - Per-class slot budgets keep other classes running. While a class is short of slots, a QP that has staged all its WQEs and has sent nothing for 16 timer ticks gives its slots back and keeps its oldest unfinished WQE's index and first PSN. Its WQEs are fetched again for the next acknowledgement, NAK, timeout or error, so it still times out, retries and reaches ERROR as specified.
     - ``top_dead_peer``, ``top_dead_peer_class`` (16 healthy QPs send 78.02 frame bytes a cycle beside 512 dead-peer QPs against 78.12 alone), ``wqe`` unit test
   * - R2-6
     - One QP's cold receive path fills the RX buffer with committed packets and stalls every other QP's ACKs and READ responses.
     - High
     - RX cells are reserved for response packets, and each QP's requests may hold a capped share of the buffer before commit. Beyond it they are dropped before any state change.
     - ``rxp`` unit test, ``top_rx_cold_qp``, ``top_read64_rx``
   * - RX-1
     - Every request cell of the RX buffer is held by committed first packets of QPs whose keys and receive WQEs are cold, with the host at 400 cycles. A SEND reads its receive WQE (about 400 cycles) and then its lkey and translation (about 770 cycles, as measured for a cold WRITE key), so the first cells are freed after about 1,200 cycles, and since the key cache keeps ten misses in flight for the responder a further cold QP waits for a second round of fills.
     - Medium
     - A request that finds no room is refused at its first beat and never holds the receive stream. It keeps only its header cell, and the commit stage answers it with the RNR NAK of rule R22, so the sender resends after the RNR delay. The RNR retry count is reloaded whenever una advances, so refusals spread over a QP's messages never exhaust it (message model). The buffer has 256 cells of 512 bytes, and its 232 request cells hold about 1,370 cycles of 4,096-byte WRITEs at line rate, more than the chain above, so only a load that needs a second round of fills is refused.
     - ``rxp`` unit test (refusal, RNR NAK, refused duplicate), message model (``make model``), ``top_isolation_across`` (no request refused, at most 139 cells in use on the receiving engine, seed 1), ``top_set_pins`` (requests refused for room, each RNR NAK followed to its resend by the model and the top-level checker, ``RX_PARK_DROP`` and ``RNR_NAK_SENT`` checked against the model). A load of cold SENDs only is not tested.
   * - RX-2
     - Without a per-QP receive cap one QP holds most of the request cells, and a request of another QP or a response (ACK, READ response) arrives behind a request that waits for room.
     - High
     - No request waits at the receive stream, so nothing arrives behind one. Responses keep their 16 reserved cells (8 KB, as many bytes as the 32 cells of 256 bytes before) and are never refused. A response waits only when earlier responses hold its reserve, and reliability frees those with host memory alone, never waiting on a request (specification, section 10.4). Requests of other QPs are stored or refused on their own first beat. A per-QP cap is not kept, since the targets need one QP to hold about 51 KB while its first WRITE waits for a cold key and translation (``top_shares``).
     - ``top_isolation_across`` (p99 latency 1.20 times idle), ``top_isolation_within`` (1.28), ``rxp`` unit test, bound checker assertion that ``tready`` is low for at most 4 cycles outside a response's wait (longest stall seen 1 cycle)
   * - RX-3
     - A cycle through transmit. Committed SENDs and WRITEs need only host reads and writes, but a committed READ or atomic hands its job to the response class, which waits for payload cells that the transmit stream frees, a later request of the same QP follows it in lane order, and a parked packet's context load can wait for a way pinned by staging. Two engines whose receive streams both wait for room could each hold up the other's transmit stream.
     - High
     - No receive stream waits for request room, so each transmit stream drains into its peer, and the response class's own payload cells, host read tags and link share let every committed READ and atomic send its response. The specification (section 10.7) argues the cycle from these reservations alone, with no timeout or bounded wait in the argument.
     - ``top_send_write_read`` and ``top_ctx_evict_staged`` run both engines under host and link backpressure, with the stall assertion bound in both engines.
   * - CE-1
     - Model check of the protocol. One lost READ response rewinds the QP on the out-of-sequence response and again on the implied NAK of the ACK behind it, so a retry count of 1 ends in ERROR after one loss.
     - High
     - Recovery lasts until una reaches the highest PSN sent at the rewind (rule R5 of the interface specification).
     - ``top_read_loss``, ``top_nak_mid_resend``
   * - CE-2
     - Model check of the requester pipeline. A late ACK restarts the QP a second time and brings a one-bit generation back to the value of a payload read still in flight, which then lands as current.
     - High
     - A restart waits while any payload read of the previous generation is in flight (rule R18 of the microarchitecture).
     - ``top_late_ack``
   * - CE-3
     - Model check of the requester pipeline. A timer expiry in the cycle in which the last outstanding PSN is acknowledged rewinds a QP with nothing outstanding.
     - Medium
     - A response that moves una in the same cycle as an expiry cancels the expiry (rule R11).
     - ``rel`` unit test
