=====================================
Dulnain-RNIC Microarchitecture
=====================================

1. Structure
============

The engine is thirteen units under the top level ``dn_rnic``, one clock ``clk``
and one synchronous reset ``rst``. Every unit is a ``dn_`` module in its own
folder of ``rtl/``. The shared modules (RAM wrappers, FIFOs, arbiters, the
two-level bitmap search, the park list, the cell allocator and the ICRC) are in
``rtl/common``. Widths, field ranges, opcodes and encodings are defined once in
``rtl/include/dn_defs.vh``. Every payload below is a flat vector whose fields are
the ``DN_<CHANNEL>_<FIELD>`` ranges of that file.

The units and their folders are listed in the following table.

============  ==============  ====================================================
Unit          Folder          Job
============  ==============  ====================================================
``dn_csr``    ``rtl/csr``     AXI4-Lite slave, configuration, counters, commands,
                              doorbell decode, interrupt vector table
``dn_db``     ``rtl/db``      SQ, RQ and SRQ producer indices, active-QP bitmap
``dn_qpc``    ``rtl/qpc``     QP context cache, pins, fill and write-back
``dn_wqe``    ``rtl/wqe``     WQE prefetch, WQE buffer, per-QP slot lists
``dn_key``    ``rtl/key``     Memory key and translation cache
``dn_sched``  ``rtl/sched``   Readiness, staging, ready lists, class arbitration
``dn_pbuf``   ``rtl/pbuf``    Payload buffer, cell allocation and admission
``dn_dma``    ``rtl/dma``     AXI4 master, tags, read steering, write ordering
``dn_build``  ``rtl/build``   Frame headers, payload packing, checksums, ICRC
``dn_rxp``    ``rtl/rxp``     Receive parse, ICRC check, RX buffer, commit stage
``dn_resp``   ``rtl/resp``    Placement, receive queues, READ and atomic jobs
``dn_rel``    ``rtl/rel``     ACK and READ response handling, timers, go-back-N
``dn_cqe``    ``rtl/cqe``     CQEs, moderation, interrupts, events, QP errors
============  ==============  ====================================================

2. Channel conventions
======================

Units talk only through the channels of section 3. Each channel has one of four
forms, and its port names follow from the channel name ``ch`` as listed below.

===========  ==================================  ==================================
Form         Producer or client ports            Consumer or server ports
===========  ==================================  ==================================
Stream       ``m_ch_valid``, ``m_ch_ready``,     ``s_ch_valid``, ``s_ch_ready``,
             ``m_ch_data``                       ``s_ch_data``
Lookup       request as a stream on ``m_ch_*``,  request on ``s_ch_*``, response
             response on ``s_ch_rsp_valid``,     on ``m_ch_rsp_valid``,
             ``s_ch_rsp_data``                   ``m_ch_rsp_data``
Notice       ``m_ch_valid``, ``m_ch_data``       ``s_ch_valid``, ``s_ch_data``
Broadcast    ``m_ch_valid``, ``m_ch_data``       ``s_ch_valid``, ``s_ch_data`` on
                                                 every listed consumer
===========  ==================================  ==================================

A stream moves one payload when valid and ready are both high at a rising edge.
Valid never waits for ready, and valid and data hold until the transfer. A
lookup response and a notice have no ready, so their receiver takes one every
cycle. A lookup answers in request order unless its row says out of order, in
which case the response carries the request's tag. A fixed-latency lookup has
its request ready tied high and answers exactly the stated number of cycles
later.

Configuration reaches every unit as the ``cfg`` bundle (``DN_CFG_*``), which
changes only by register write. Each unit drives ``init_done`` high once its
RAM-resident tables are cleared after reset. Counter events are single-cycle
pulses on ``cnt_event`` (``DN_NUM_CNT`` bits), and each counter index has
exactly one driving unit.

3. Channels
===========

The channels are listed in the following table. Ordering is per channel unless
stated.

==================  =========  ==========  ==============  ======================  ==============================================
Channel             Form       From        To              Payload                 Notes
==================  =========  ==========  ==============  ======================  ==============================================
``dbell``           Stream     csr         db              ``DN_DBELL``            SQ, RQ and SRQ doorbells in write order
``cqdb``            Stream     csr         cqe             ``DN_CQDB``             CQ consumer index and arm
``cmd``             Broadcast  csr         db, qpc, key,   ``DN_CMD``              Each target pulses ``cmd_done`` with
                                           cqe, resp                               ``cmd_status``; csr waits for every target
``vec``             Lookup     cqe         csr             6-bit index, 96-bit     Interrupt vector, fixed latency 2
                                                           address and data
``act``             Stream     db          wqe             ``DN_ACT``              Active QPs in round-robin order
``actreq``          Stream     wqe         db              ``DN_ACTREQ``           Compare-and-clear and set, one ordered channel
``rqpi``            Lookup     rxp         db              ``DN_PIREQ``,           Take the next RQ or SRQ index, or empty,
                                                           ``DN_PIRSP``            with the producer index, fixed latency 2
``rqflush``         Stream     db          cqe             ``DN_RQFL``             Receive WQEs to flush for a QP in ERROR,
                                                                                   one range per error, which may be empty
``rqnote``          Stream     resp        db              ``DN_RQNOTE``           RQ WQEs whose CQEs resp has handed on,
                                                                                   and each ``qperr`` notice after them
``rxcut``           Stream     rxp         resp            ``DN_RXCUT``            SRQ WQE of a SEND that a ``qperr``
                                                                                   notice cut, with its ``EPSN``, offset and
                                                                                   the notice's receive CQ, SRQN and PMTU
``wctx``            Lookup     wqe         qpc             ``DN_CTXREQ``,          Long pin, out of order by tag
                                                           ``DN_CTXRSP``
``sctx``            Lookup     sched       qpc             as ``wctx``             Short pin for responses, no pin for a
                                                                                   request QP's settings, out of order
``rctx``            Lookup     rxp         qpc             as ``wctx``             Short pin per received packet, out of order
``cctx``            Lookup     cqe         qpc             as ``wctx``             Short pin for an error, no pin for a
                                                                                   flush, out of order
``wunpin``          Notice     wqe         qpc             ``DN_UNPIN``            Long pin released
``bunpin``          Notice     build       qpc             ``DN_UNPIN``            Short pin released after the last beat
``sent``            Notice     build       rel             ``DN_SENT_W`` bits      Cache slot of a request frame, after its
                                                           of cache slot           last beat
``xunpin``          Notice     rxp         qpc             ``DN_UNPIN``            Short pin of a dropped packet, of a
                                                                                   response packet once rel is done, or of
                                                                                   a ``qperr`` notice once read
``punpin``          Notice     resp        qpc             ``DN_UNPIN``            Short pin after placement
``cunpin``          Notice     cqe         qpc             ``DN_UNPIN``            Short pin after error handling
``bconn``           Lookup     build       qpc             slot, 512 bits          Connection segment, fixed latency 2
``rconn``           Lookup     resp        qpc             slot, 512 bits          Connection segment, fixed latency 2
``dynfill``         Broadcast  qpc         wqe, sched,     slot, 512 bits          Dynamic half of a filled line, which
                                           rel, rxp        and requester-only      rxp skips when it is marked
                                                           mark                    requester-only
``dyngather``       Broadcast  qpc         wqe, sched,     slot                    Each owner returns its fields on
                                           rel, rxp                                ``m_gather_data`` after
                                                                                   ``DN_DYN_GATHER_LAT`` cycles, other bits zero
``commit_held``     Level      rxp         qpc             slot and valid bit      Commit state write put off by a fill
``qpst``            Stream     cqe         qpc             ``DN_QPST``             QP state change
``qperr``           Broadcast  cqe         db, wqe,        ``DN_QPERR``            QP has entered ERROR, drop its work. At
                                           sched, rxp,                             most one notice in any 16 cycles, its
                                           resp, rel                               slot pinned until rxp has read it.
                                                                                   Every receiver but wqe returns its
                                                                                   queue room on ``qperr_room``
``wqev``            Stream     wqe         sched           ``DN_WQEV``             Fetched WQEs, post order per QP
``swrd``            Lookup     sched       wqe             9-bit slot,             WQE body, in order
                                                           ``DN_WQE_W``
``lwrd``            Lookup     rel         wqe             9-bit slot,             WQE body, in order
                                                           ``DN_WQE_W``
``wfree``           Stream     sched       wqe             ``DN_WFREE``            Slot free once nothing staged uses it, park
                                                                                   and unpark of a released QP (section 17)
``skey``            Lookup     sched       key             ``DN_KREQ``,            lkey and rkey checks, out of order by tag
                                                           ``DN_KRSP``
``pkey``            Lookup     resp        key             as ``skey``             rkey and lkey checks for placement
``lkey``            Lookup     rel         key             as ``skey``             lkey checks for READ response placement
``keyrd``           Lookup     key         dma             ``DN_RDREQ``,           MPT and MTT fills, control tags
                                                           ``DN_RDDAT``
``ctxrd``           Lookup     qpc         dma             as ``keyrd``            Context fills, control tags
``wqerd``           Lookup     wqe         dma             as ``keyrd``            WQE fetches, control tags
``rsprd``           Lookup     resp        dma             as ``keyrd``            Receive WQE, RRE and atomic reads
``prd``             Stream     sched       dma             ``DN_PRDREQ``           Payload reads by class, data to pbuf rows
``prddone``         Notice     dma         sched           ``DN_PRDDONE``          Payload read landed
``prow``            Notice     dma         pbuf            ``DN_PROW``             Payload row write
``ctxwr``           Lookup     qpc         dma             ``DN_WRBEAT``,          Context write-back, done in issue order
                                                           ``DN_WRDONE``
``rspwr``           Lookup     resp        dma             as ``ctxwr``            Placement, RRE and atomic writes
``relwr``           Lookup     rel         dma             as ``ctxwr``            READ response placement
``cqewr``           Lookup     cqe         dma             as ``ctxwr``            CQE, EQE and interrupt writes
``pkt``             Stream     sched       build           ``DN_PKT``              Packet descriptors
``pbrd``            Lookup     build       pbuf            ``DN_PBRD``,            Payload row read, fixed latency 2
                                                           ``DN_DATA_W``
``pbfree``          Notice     build       pbuf            ``DN_CELL_W``           Cell returned after its last row is read
``rxreq``           Stream     rxp         resp            ``DN_RXPKT``            Committed request packets, arrival order
``rxrsp``           Stream     rxp         rel             ``DN_RXPKT``            Response packets, arrival order
``rspev``           Stream     rxp         resp            ``DN_RSPEV``            ACK, NAK and job events, PSN order per
                                                                                   QP, each after the request it covers
``rxrd_resp``       Lookup     resp        rxp             ``DN_RXRD``,            RX buffer row read, in order
                                                           ``DN_DATA_W``
``rxrd_rel``        Lookup     rel         rxp             as ``rxrd_resp``        RX buffer row read, in order
``rxdone_resp``     Notice     resp        rxp             8-bit packet            Packet's cells released
``rxdone_rel``      Notice     rel         rxp             8-bit packet            Packet's cells released
``rjob``            Stream     resp        sched           ``DN_RJOB``             Response jobs, PSN order per QP, one job
                                                                                   per QP until its last ``rjdone``
``rjdone``          Notice     sched       resp            ``DN_RJDONE``           Response job handed to the builder
``rrefuse``         Stream     sched       resp            QPN                     READ refused by its key at staging
``wpsn``            Stream     sched       rel             ``DN_WPSN``             WQE PSN ranges, post order per QP
``rcmd``            Stream     rel         sched           ``DN_RCMD``             Rewind, ack advance, retire, pause, credit,
                                                                                   drop and refetch (section 17)
``rdfail``          Notice     sched       rel             WQE slot                WQE of a request packet whose payload read
                                                                                   failed
``scpl``            Stream     rel         cqe             ``DN_CPL``              Send completions, post order per QP
``rcpl``            Stream     resp        cqe             ``DN_CPL``              Receive completions, post order per QP
``relerr``          Stream     rel         cqe             ``DN_CPL``              Error that moves a QP to ERROR
``rsperr``          Stream     resp        cqe             ``DN_CPL``              Error that moves a QP to ERROR
``rspknown``        Notice     cqe         resp            QPN                     ``rsperr`` error without a CQE of a QP
                                                                                   already in ERROR, after every earlier
                                                                                   ``qperr`` notice
``dupdrop``         Notice     resp        rxp             None                    Duplicate READ or atomic dropped for a
                                                                                   full set of duplicate slots, counted in
                                                                                   ``RX_PARK_DROP``
``dmaerr``          Stream     dma         cqe             ``DN_DMAERR``           Error response on a transfer, with its
                                                                                   owner (a QP, its client, or fatal)
``prd_room``        Level      dma         sched           9 bits, one per class   Class's payload read queue has room
``alloc``           Lookup     sched       pbuf            ``DN_ALLOC``,           Whole-packet cell request and grant
                                                           ``DN_ALLOCRSP``
``dfree``           Stream     sched       pbuf            ``DN_CELL_W``           Cells of discarded staged packets
``class_room``      Level      pbuf        sched           9 bits, one per class   Class can take a full-size packet
``wqe_short``       Level      wqe         rel             8 bits, one per class   Class has fewer than 16 WQE slots of room
``sched_sending``   Level      sched       rel             1,040 bits, one per     QP in the cache slot has WQEs still to stage
                                                           cache slot
``frame_room``      Level      pbuf        build           1 bit                   Row skids can take a whole frame's row reads
==================  =========  ==========  ==============  ======================  ==============================================

The DMA engine also exports two write number counters, ``wr_issued`` and
``wr_done`` (``DN_WRNUM_W`` bits, compared as signed differences). A write is
numbered when the DMA engine accepts its first beat, and ``wr_done`` passes it
when its response has returned. A READ or atomic job records ``wr_issued``
when it becomes ready and issues its host read only once ``wr_done`` has
reached it.

Host writes are taken one burst at a time, round robin over the context
cache, the responder, reliability and the completion engine, except that a
responder or completion write waits while reliability has a write beat ready.
A READ response is placed within a bound counted from its first beat, while
the responder's bound has slack, and reliability writes no faster than its
responses arrive. A 64-byte CQE takes a whole beat, and the completion engine
can queue its writes. A burst keeps the write path from its first beat to its
last, so reliability can still wait for the rest of a responder burst. The
responder offers a burst's first beat only once the rows of all its beats are
queued (section 11), which keeps that wait to at most three cycles.

Each class (the eight request classes and the response class) has its own
payload read queue of four requests in the DMA engine. ``prd_room`` carries
one registered bit per class, in class order with the response class as bit 8.
A bit is high while its queue holds at most two requests, counting the one
accepted in the same cycle. The pop of that cycle is not counted, so room
returns one cycle after a request leaves. The scheduler presents a payload
read only for a class whose bit is high and holds at most one started read in
its output register, so a read is never refused for a full class queue and a
full class queue never holds up another class at the channel. The bit is low
during reset and until the DMA engine is enabled.

The response class is served first. The request classes share the read
address channel by deficit round robin on beats, each with its
``CLASS_WEIGHT`` over 128 as its quantum. When no backlogged class has credit
left, every class is refilled and the arbiter grants on the refilled credits
in the same cycle, so a round costs no idle cycle. A request class read needs
a free tag from the shared pool, and a response read takes one of its own tags
first. Control reads and payload reads take turns when both wait.

Payload reads are paced to the read data channel, which returns one beat a
cycle. A beat credit gains one each cycle up to four and loses the beats of
every read issued, control reads included, down to a floor of minus 16. A
payload read is issued only while the credit is zero or more, and a control
read is never held. Reads issued in a burst would come due at the host
together and have their beats interleaved, so every packet of the burst would
land as late as the last. Paced reads come due in about the order they were
issued, and a 4 KB packet lands in about 36 cycles instead of 73 at a
400-cycle host.

A transfer that belongs to one QP carries that QP in the owner field of its
user bits (``DN_RDUSER_QPV`` and ``DN_RDUSER_QPN`` for reads,
``DN_WRUSER_QPV`` and ``DN_WRUSER_QPN`` for writes), and a client keeps its
own tag below that field. The DMA engine keeps the user bits with the tag, and
on an error response it names the owner in the ``dmaerr`` notice. Key fills
are always fatal. Errors on the responder's reads that name no QP, on the
responder's writes and on reliability's READ response writes are reported by
those units themselves. The completion engine takes every notice as soon as it is initialized, and marks
the QP of a notice that names one in a pending bitmap, which feeds its error
pipeline. Taking a notice therefore never waits on host memory. Read and write
errors can come together at two a cycle, so the DMA engine holds
``m_axi_rready`` or ``m_axi_bready`` low while its error queue could not take
every error in flight, and no error is lost.

4. Cache slots and dynamic state
================================

A QP that is on chip is named by its cache slot (``DN_CSLOT_W`` bits, 1,024 set
slots and 16 overflow slots). Each unit that owns part of the dynamic half of
the context keeps it in its own per-slot RAM. On a fill the context cache
broadcasts the dynamic half on ``dynfill``, and each owner writes its fields. On
an eviction it broadcasts the slot on ``dyngather``, each owner returns its
fields, and the context cache ORs the returns into the write-back line. A slot
is evicted only when its pin count is zero, so no owner is working on it.
A slot can be evicted in the cycle after its fill is broadcast, before any
client has used it. An owner that applies a fill later than the cycle it
arrives must still answer a gather of that slot with the filled fields.
The receive commit stage writes its segment RAM through one port, and a fill
goes first. A state write that meets a fill waits in a one-entry buffer, and a
decision that arrives while it waits is held in the stage's third register
until the buffered write is done. The packet's pin can be released while the
write waits, and a gather would then read the state from before it. The commit
stage therefore reports the waiting write's slot on ``commit_held``, and the
context cache counts that slot as pinned, so no eviction takes it. A command
gather waits while any write is held or a fill is broadcast, because the fill
can put off a write of the command's own QP.
The RQ and SRQ consumer indices are not in the line. The doorbell manager
keeps them beside the producer indices for every queue, so the commit stage
takes receive WQEs in queue order and a QP in ERROR can be flushed without
its context. For an RQ it also keeps the index past the last WQE whose CQE
the responder has handed to the completion engine, named on ``rqnote``. The
responder holds each ``qperr`` notice until every completion queued before
it has left and the QP's slot holds no parked work, sends it on ``rqnote``
after the WQEs named by then, and hands over no RQ CQE of the QP after it. The error's flush range therefore starts
past every message that the responder acknowledged before the error, covers
a WQE that a request took but never completed, and is written after the
QP's receive CQEs. An SRQ WQE has no such range, because other QPs
take the later WQEs of the same SRQ. The responder's release stage therefore
completes it on the QP that took it (section 11). The
owners are listed in the following table.

=================================  ==========
Fields                             Owner
=================================  ==========
SQ fetch index                     wqe
SQ send PSN, send index, tokens    sched
UNA PSN, retry and RNR counters,   rel
SQ retire index, READ response
PSN, READ and atomic count,
requester flags
Expected PSN, MSN, RRE ring        rxp
indices, receive WQE index of the
message in progress, ACK state
QP state                           qpc
=================================  ==========

5. Counter owners
=================

Each counter index is driven by one unit, as listed in the following table.

====================================================  ==========
Counters                                              Unit
====================================================  ==========
TX frames                                             build
RX frames, all RX drops, duplicates, sequence NAKs,   rxp
RNR NAKs sent
Retransmissions, timeouts                             rel
CQ overflow, CQEs, interrupts                         cqe
DMA errors                                            dma
====================================================  ==========

6. Payloads without a channel macro
===================================

The payloads that the table gives as a slot, a number or a width use the
macros listed in the following table.

=========================  ===============================================
Channel                    Payload
=========================  ===============================================
``dynfill``                ``DN_DYNFILL`` (slot and dynamic half)
``dyngather``, ``bconn``,  ``DN_SLOTREQ_W`` bits of cache slot; the
``rconn`` requests         connection read answers ``DN_QPC_CONN_W`` bits
``vec``                    6-bit vector number, answer ``DN_VECRSP``
``swrd``, ``lwrd``         ``DN_WRDREQ_W`` bits of WQE slot, answer
                           ``DN_WQE_W`` bits
``rxdone_*``, ``pbfree``   ``DN_RXDONE_W`` packet id, ``DN_PBFREE_W`` cell
``cmd`` completion         ``cmd_done`` pulse and 8-bit ``cmd_status`` per
                           target; the register file takes them as
                           ``DN_CMD_UNITS``-bit vectors in ``DN_CMDU_*`` order
=========================  ===============================================

7. Requester pipeline rules
===========================

The scheduler and requester reliability follow the rules below, which were
decided while the requester pipeline was model-checked. The numbers continue
those of the interface specification, section 8.6.

R16. Reliability sends the new una to the scheduler as an ``ACK_ADVANCE``
command on ``rcmd`` whenever una moves. When the send pointer is behind it,
the scheduler restarts at una exactly as for a rewind. It discards the QP's
staged packets, frees their cells and moves to the next generation.

R17. A rewind command stays pending until the scheduler takes it, and a later
rewind replaces its target.

R18. A restart waits while any payload read of the QP's previous generation is
still in flight. With that rule a one-bit generation is enough. Without it a
restart can bring the generation of an old read round again.

R19. The scheduler frees a WQE slot when reliability has retired its WQE and
no staged packet, packet in the builder or payload read refers to it. A slot
freed in a cycle is fetched into from the next cycle.

R20. A packet already in the builder at a restart is sent. Staged packets
below una that a restart did not discard (the send pointer was not behind)
are sent as duplicates, which the responder acknowledges.

R21. After ERROR, returning payload reads are dropped and staged packets are
discarded.

R23. A READ or atomic whose range reliability drops, at a release or as a
range of an earlier release generation, returns its READ credit after its
drop, exactly as a retired one does after its ``RETIRE``. A READ response or
atomic acknowledgement that arrives while the QP has no READ or atomic open
is out of sequence and asks a rewind, like any other.

8. Notes on the response and reliability channels
=================================================

A response job's cache slot is a hint only. Responses hold no pin, so the slot
may be stale, and the scheduler pins the QP by QPN through ``sctx`` before it
stages the job. The responder sends a QP's next job only after the last
``rjdone`` of the previous one.

An ``ACK_ADVANCE`` or ``REWIND`` command names in ``DN_RCMD_WSLOT`` the WQE
that holds its PSN. When every WQE of the QP has retired, it names the last one
retired, and reliability sends the command no later than that WQE's
``RETIRE``, so the slot is still held when the scheduler reads it. When the PSN
lies past the named WQE's last PSN, the scheduler moves on to its successor,
so a slot that is retiring is never read again. A ``RETIRE`` of the QP's
current WQE moves the scheduler on in the same way, because the slot is
freed once no packet uses it and may then hold another QP's WQE. Such a
``RETIRE`` comes when an error or a flush ends a WQE whose first packet has
been staged and whose last has not. The QP goes to the successor at offset
zero, and its send PSN to the PSN after the WQE's range if it lies below.
The staging generation is raised, so a context that still holds the retired
slot loses its commit. A flushed WQE,
and one that the scheduler fails with a local error, travels on ``wpsn``
with its first and last PSN equal to the current send PSN and consumes no
PSN.

9. Memory key and translation cache
===================================

``dn_key`` answers the ``skey``, ``pkey`` and ``lkey`` lookups from two
caches, and takes touches from the receive parser and the WQE prefetcher that
only warm them (section 9.4). The key cache is direct-mapped and holds 2,048
MPT entries, placed by key index bits 10:0 and tagged with bits 23:11. The
translation cache holds 256 lines of 16 MTT entries, which is one 128-byte
host beat, in 64 sets of four ways. A line is named by its place in the
translation table and not by a key, so regions whose entries share a line
share one copy of it. The set of a line is bits 5:0 of its line number (the
MTT index divided by 16) XOR bits 11:6, and the tag is bits 27:6. Folding in
bits 11:6 spreads regions that lie a multiple of 64 lines (4 MB of 4 KB
pages) apart over the sets, where the low bits alone would place the lines
that their streams use at one time in one set.

Each way has its own line RAM, and the tags, valid bits and order of use are
kept in flops. A lookup reads the set in all four ways and compares the four
tags in the next stage. Every set keeps the order of use of its ways. A hit makes its way the
most recent, and a fill takes the way that already holds its line, else an
empty way, else the least recently used one. A line is therefore evicted only
after four other lines of its set have been used since its own last use,
whatever the layout of the regions. The ``key`` unit test checks that a line
used after every three other lines of its set is never read again.

9.1 Lookups
-----------

A lookup passes seven stages: arbitration and key read, key tag check,
key, PD and access checks, range check, line read, line check with word
select, and the answer. The three ports and the replays of the miss table
share one round-robin arbiter, and answers return out of order by tag.
Reliability's lookups go ahead of the others whenever they wait, except in
the cycle after one of them was taken while another port waited, so the
scheduler, the responder and the replays keep at least every second cycle. The
figures that the unit test checks are listed in the following table.

=====================================  ======================================
Figure                                 Value
=====================================  ======================================
Hit latency, request taken to answer   7 cycles, plus 1 for each
                                       translation fill installed meanwhile
Lookups taken, all ports together      1 per cycle, less 1 cycle for each
                                       fill installed
Miss table entries                     8 shared by the three ports, and
                                       2 kept for the responder's port
=====================================  ======================================

Outstanding misses never hold up a hit. A hit taken while eight misses wait
is answered at the latency above.

9.2 Misses and fills
--------------------

A lookup that misses the key entry or the translation line takes a miss table
entry and waits there until its fill lands. It is then replayed through the
pipeline with the filled data, so a key miss that is followed by a line miss
waits for two host reads in turn. A miss joins a read already in flight for
the same key index or the same translation line instead of issuing its own.

A new lookup that misses while no entry open to its port is free is answered
with ``DN_KS_RETRY``, and no other lookup is. The responder's port takes the
shared entries first and the two kept for it after them, so misses of the
requester never leave the receive path without an entry. Line checks
(section 9.5) hold at most six shared entries and take one only while three
or more are free, as touches do, so the piece checks of packets and the
first checks of other QPs find an entry whatever the whole-WQE walks ask
for. The requester issues a retried check again later and parks only the QP
that made the check.

A key fill is written into its cache in the cycle after it lands and keeps
the arbiter idle for that cycle. A translation fill picks its way in the
cycle after it lands and is written in the cycle after that. The write takes
the line RAM port from the line read, so the first five stages hold for that
cycle. A fill is never dropped. A fill with a host error is not installed,
and its waiters are answered with ``DN_KS_HOST_ERR``. After a fatal error the
DMA engine starts no fill, so a lookup that misses then is answered with
``DN_KS_HOST_ERR`` at once instead of taking an entry.

9.3 Invalid entries and invalidation
------------------------------------

Software writes the translation entries of a new region without an
invalidate, while a cached line, or a read issued before the write, may still
hold them with the valid bit clear. An invalid translation word is therefore
answered with ``DN_KS_BAD_KEY`` only when it comes from a host read issued for
that lookup. A lookup that finds an invalid word in the cache or in a read it
joined reads the line again on its own.

``KEY_INVALIDATE`` holds new lookups for seven cycles. The first marks every
translation read in flight and every key read of the named key, and a marked
read is not installed when it lands. It also reads the key's cached entry,
from which the next four cycles work out the translation lines the key uses,
from the line of its translation base to the line of the entry for its last
byte. The sixth compares the line number of every line, rebuilt from its tag
and set, with that range, and the seventh clears the key's entry and the
lines inside the range. A line install between the first and the seventh
cycle drops its line instead, because it may carry a line read before the
command. When the key's entry is not cached, or its range passes the 32-bit
entry index, every line is cleared. Lookups that wait on a marked read are
still answered from its data, because they were taken before the command
completed, and later misses do not join it.

9.4 Touches
-----------

The receive parser sends a touch for every WRITE, READ and atomic request in
the cycle after it parses the request's first beat, before the ICRC is known
and before the QP's context is looked up. A touch carries the rkey, the
address and the DMA length (8 bytes for an atomic) and has no tag, PD or
rights. It passes the same seven stages as a lookup, skips the PD and access
checks, and is never answered. A touch that misses the key entry or the
translation line takes a miss table entry like a lookup, so the fill is
installed and the touch is replayed until both are cached, after which its
entry is freed. A touch therefore leaves the caches as a lookup of the same
key and address would, and changes nothing else.

The WQE prefetcher sends a touch in the cycle after a SEND or WRITE WQE lands
in its slot buffer, when the WQE's first SGE has a nonzero length. The touch
carries that SGE's lkey, address and length, so the key check that staging
makes for the WQE's first packet finds the key entry and the translation line
cached. A WQE whose lkey and 64 KB window of addresses are those of the
previous touch is not touched again, because the earlier touch already warms
them. READs and atomics are touched by requester reliability instead (section
10.3).

Each source has its own touch queue. In an idle cycle the key cache takes the
head of one queue, and when both hold a touch it takes them in turn, so
neither source can keep the other's touches out. Both sources share the miss
entries that touches may hold. The touch port has the figures listed in the
following table.

=====================================  ======================================
Figure                                 Value
=====================================  ======================================
Touch queues                           4 entries for the receive parser and
                                       4 for the prefetcher, a touch that
                                       finds its queue full is dropped
Arbitration                            Taken only in a cycle that no port
                                       and no replay asks for, the two
                                       queues in turn
Miss entries held by touches           At most 4, all of them shared
Shared entries a new touch leaves      At least 2
free
Touch whose miss meets a read in       Ended at once, without an entry
flight for the same key or line
=====================================  ======================================

Because a touch waits for an idle cycle and never holds the parser or the
prefetcher, neither the receive stream nor the WQE fetch ever waits for the
key cache, and the hit latency and the lookup rate of the ports are those of
section 9.1. A touch that is dropped or told that no entry is free only leaves
its key cold, and the key check at placement or staging then makes the fill
itself. A request whose touch came before a
``KEY_INVALIDATE`` is checked after the command against the host tables,
because the command marks the touch's reads in flight as it marks any other.

The touch overlaps the key and translation fills of a cold rkey with the
context load that the request waits for in the park list. At a 400-cycle host
the context load takes about 400 cycles and the key fill and translation fill
about 770, so the first WRITE of a cold QP with a cold rkey is placed about
770 cycles after it arrives instead of about 1,170. The touches of the later
WRITEs of that QP meet the reads of the first and end at once. Four miss
entries let the rkeys of four QPs be filled at once. At line rate a
4,096-byte WRITE arrives every 53 cycles, so about 14 WRITEs arrive within
one fill time, and when more than four of them are the first WRITEs of QPs
with cold rkeys, the touches beyond the four find no entry and leave their
keys to the check at placement, as without touches.

Staging holds a QP in one context until its packet commits (section 14), so
the key checks of one QP's WQEs are made one after another. Without the
prefetcher's touch, every WQE with a cold lkey waits for a key fill at
staging, and a QP whose SENDs each carry a new lkey sends one packet per fill
time instead of one per doorbell. The touch starts the fill when the WQE is
fetched, which is normally several hundred cycles before staging checks the
key. The figures of ``top_set_pins`` for the last of the small QP's 16 SENDs
on A, each with a new lkey, are listed in the following table against the end
of the long WRITEs of the same context set.

=============================  ==================  ==================
Case                           Seed 1              Seed 2
=============================  ==================  ==================
Last small SEND, no touch      Cycle 20,728        Cycle 20,742
Last small SEND, touched       Cycle 18,576        Cycle 18,521
Last long WRITE, no touch      Cycle 19,732        Cycle 18,766
Last long WRITE, touched       Cycle 20,953        Cycle 18,981
=============================  ==================  ==================

The rows without a touch were measured with a direct-mapped translation
cache of 256 lines. In the touched run of seed 1, B refused a third
WRITE for room and the long QPs resent it after the RNR delay, which ends
their WRITEs later.

Touches hold at most four of the eight shared entries and never take one of
the last two that are free, so the scheduler's and reliability's ports always
have at least four of them, and the responder keeps its own two. A port's
check that was told to retry found no shared entry free, and the first entries
to free after it are never taken by a touch, so the bound of section 10.3 for
a retried lkey check holds with touches.

Touches share the eight entries and have none of their own. The figures of
``top_rx_cold_bidir`` (seed 1) for three choices are listed in the following
table. With four entries kept for touches, more touches found an entry and
WRITE frames were held for less time, but the requests were then placed while
READ responses were, which lengthened the READ response wait beyond the
version without touches.

=======================  ==============  ==================  ==================
Touch entries            Touches with    Mean WRITE frame    READ response wait
                         an entry        hold, A and B       max (99th pct.)
=======================  ==============  ==================  ==================
No touches               None            715 and 720         679 (552)
Up to 4 shared           40 of 96        704 and 721         647 (602)
4 of their own           72 of 96        613 and 615         1,089 (928)
=======================  ==============  ==================  ==================

With the prefetcher's touches added to the shared entries, the same test
gave a mean WRITE frame hold of 723 and 723 cycles and a READ response wait of
at most 596 cycles (564 at the 99th percentile).

9.5 Line checks
---------------

A lookup with ``DN_KREQ_LINE_CHECK`` set checks every translation entry of
its range that lies in one translation line, so a range of many pages is
checked with one lookup a line instead of one a page. Its key, PD, access
and range checks are those of any lookup. Stage D forms three entry indices:
the first entry of the range, the last entry (that of the range's last byte)
and the read entry, which is the first entry plus 16 times ``DN_KREQ_STEP``
or the last entry, whichever is lower. Stage E reads the line of the read
entry and marks the entries of that line that lie between the first and the
last. Stage F takes the valid bits of all 16 entries of the line, from the
line store or from the fill that a replay carries, and the lookup passes
only when every marked bit is set. A marked entry with its valid bit clear is
handled as an invalid word (section 9.3), so it is read again on its own
before the lookup is answered with ``DN_KS_BAD_KEY``. The address and page
room of the answer are those of the read entry. A lookup without the bit
marks its first entry only.

A range is covered by steps 0 to *S*, where *S* is the number of 4 KB pages
that the range reaches past its first page, divided by 16 and rounded up.
The read entries of two steps in a row are at most 16 apart, so every line
from that of the first entry to that of the last is read. The count does not
depend on where a region's entries start within a line, which the requester
does not know, so a range inside one line may take two steps. In a region of
2 MB pages the later steps read the last entry's line again. The numbers of
steps are listed in the following table.

==================================  =====
Range, 4 KB pages                   Steps
==================================  =====
Inside one page                     1
32 KB from a page boundary          2
1 MiB from a page boundary          17
==================================  =====

The prefetcher's touch (section 9.4) warms only the line of an SGE's first
page, so the steps of a cold SGE's later lines fill their lines themselves.
A line filled for a step past step 0 is installed as the oldest way of its
set, and a hit of such a step leaves the order of use as it was. Packets
reach those lines many thousand cycles later, so the walks never push out
lines that packets of other QPs are using, and a walk's line is the first to
go when its set takes the next fill.

10. Requester reliability pipeline
==================================

Requester reliability (``dn_rel``) is built as four stages joined by queues,
so a long retirement or a slow placement holds back only the work queued
behind it, and a fifth loads the key cache ahead of placement. The stages are
listed in the following table.

=================  ==========================  ==============================================
Stage              Modules                     Work
=================  ==========================  ==============================================
Event              ``dn_rel_event``,           Takes one WQE range, response, timer expiry or
                   ``dn_rel_rule``             QP error every two cycles, rules on it and
                                               writes the QP's state back
Retire             ``dn_rel_retire``           Appends WQE ranges and retires WQEs in post
                                               order, sends the scheduler its commands
Placement          ``dn_rel_place``,           Splits READ responses and atomic
                   ``dn_rel_jobs``,            acknowledgements into pieces, parks each in
                   ``dn_rel_piece``,           its QP's list until its lkey is answered and
                   ``dn_rel_pool``             writes host memory
Hold               ``dn_rel_hold``             Holds a READ's or atomic's ``RETIRE``, credit
                                               and completion until its writes are back
Touch              ``dn_rel_touch``            Checks a READ's or atomic's first lkey once
                                               as its PSN range arrives, to load the key
                                               cache ahead of the responses
=================  ==========================  ==============================================

10.1 Event stage
----------------

The event stage registers the event it takes, reads the QP's state word in
the next cycle from that registered slot, and decides in the cycle after. The
read address and the write of the state RAM come from registers, because
they drive every tile of the RAM. The rulings of the deciding cycle are in
``dn_rel_rule``, and the layout of the state word is defined in
``dn_defs.vh``. The word it writes back reaches the RAM one cycle later, and
an event of the same QP that reads it in that cycle takes the written word
through a bypass. The next event is taken while one decides, so the stage
still takes one event every two cycles. A fill takes the write port first and
a gather the read port, and the read waits for them. A gather reads the slot
in the cycle after its request, and its fields leave for the top's register
in the cycle after that. An event leaves the decision only when the retire
request queue, the placement job queue and the packet release queue it needs
have room.

The state word keeps the oldest unfinished READ or atomic of the QP and the
one after it, and a link RAM indexed by WQE slot holds the rest in post order.
Only a READ or atomic that is sent while the QP has not stopped joins the
list. A flushed or failed one may give its slot back while a link written
there would still be read, and the slot may then hold another QP's READ.
Every WQE ahead of the oldest unfinished READ is a SEND or WRITE that ends
before it, so an acknowledgement that reaches that READ moves una to its first
PSN without a walk of the WQE list. When a READ's last response arrives in
sequence, the next READ moves up and the one after it is read from the link
RAM in time for the write-back.

Reliability has two timer wheels, one for retransmit deadlines and one for
RNR wakes. Rate limiter wakes are on a third wheel in the scheduler (section
16). Each of the two wheels registers an insert before it files the slot, and
turns the delay in ticks into a bucket from its own time in that cycle, which
keeps the bucket arithmetic out of the deciding cycle.

The builder sends the cache slot of every request frame on ``sent`` as its
last beat leaves. The event stage writes the time into a RAM of its own, one
entry per slot, and reads it only for a timer expiry. An expiry less than one
timeout after the QP's last frame is put off until one timeout after that
frame, which restarts the timer with every packet sent (rule R11) without an
event per frame.

Every event that moves una, ends the QP, asks for a command or appends a WQE
range sends one retire request (``DN_RELREQ``) to an eight-entry queue. The
request carries the new una, the flush and forced-error state and the
commands, which the retire stage sends in the order ``ACK_ADVANCE``,
``REWIND``, ``PAUSE``, ``RESUME``.

10.2 Retire stage
-----------------

The retire stage keeps each QP's WQE list (head, tail, count, retire index)
and one record per WQE slot. Its list RAM and the event stage's state RAM are
each a ``dn_rel_ram``, which passes a word written in a read's cycle to that
read. The state RAM's instance also registers each write before the array
and passes the registered word to a read as well. It loads a request's list word, reads the head record in the next cycle
and then retires one WQE per cycle. Requests of different QPs overlap, so a
request that retires one WQE takes two cycles. A request of the QP whose list
is being written waits for that write.

The head WQE is retired as a flush when the QP is flushing or the WQE came
flushed, is held when the QP has stopped on an error, fails with its own
status when the scheduler marked it with an error, retires successfully when
una is past its last PSN, and otherwise takes the request's forced error once.
A retired READ or atomic also sends a marker to placement, which tells the
hold queue when its last write was issued.

The scheduler names on ``rdfail`` the WQE slot of each request packet whose
payload read failed, and the retire stage keeps one mark per WQE slot. The
read error moves the QP to ERROR through the completion engine, so a marked
WQE is reached as its QP flushes, and it retires with status 6 in place of 4.
Every retirement clears the slot's mark. A packet already discarded names no
slot, because its WQE may have retired and its slot may hold a new WQE.

A key check that fails on a later packet of a WQE, after its first packet
left, reaches the retire stage as a failed range in the slot of the list's
last WQE. That range is not appended. Its error is written into the record
the list already holds, so the WQE completes once, with that status, when it
reaches the head, and the QP then stops as for any failed WQE.

After an error of a slot has left the hold queue, every later completion of
the slot leaves as a flush, errors included, so a READ whose placement failed
and a later WQE that failed in staging give one error CQE.

10.3 Placement
--------------

The piece walker is a pipeline of three stages. The first takes a job with its
WQE body and adds up the SGE lengths, the second finds the SGE that holds the
job's message offset and picks that SGE's address and length left from those
formed for every SGE beside the search, and the third walks the SGEs and pages
and sends one piece a cycle. It takes the next job in the cycle it sends the
last piece of the current one, so a one-piece job costs one cycle. The last
piece of a job carries the job's end, and a job without pieces sends an end
record. A WQE body that arrives while the walker can take it goes to the
first stage at once, and waits in the four-entry body queue only otherwise.

Pieces then wait in the placement pool (``dn_rel_pool``), a park list
(``dn_park``) of 64 entries with one list for each cache slot. The lists keep
the order, and each piece's record and lkey answer are kept in RAMs indexed
by its entry. A piece takes an entry as it leaves the walker, and its lkey
check carries the entry number as its tag. A piece that finds no check
waiting asks the key cache in the cycle it enters the pool. Checks are asked
in the order the pieces arrive and answered in any order, so several are
outstanding. A check answered with ``DN_KS_RETRY`` is asked again when no new
check waits. End records and pieces that failed in the walker need no check.

The head of a list is ready once its check is answered, from the cycle the
answer arrives. One ready head is picked a cycle, round robin over the pool.
The pick reads the piece's record and answer, and the piece enters an
eight-entry issue queue in the next cycle, as its list is popped. The answer
of the pick's own cycle is taken from a register in place of the RAM read,
which misses it. The next piece of that QP can be picked two cycles after the
last. A piece that waits for a key fill, a translation fill or a retried check
holds back only the later pieces of its own QP, and the pieces of one QP leave
the pool in the order they arrived, which is PSN order. Picks stop while the
issue queue could not take the pick in flight.

The head of the issue queue goes to the row writer (``dn_resp_beats``, shared
with the responder's host writer), which reads the rows of the next piece while
the beats of earlier ones are still being sent. A one-row piece takes one cycle
in the writer. Row reads of one RX buffer bank are at least two cycles apart.
The one row of a small response always lies in the even bank, so a run of
small responses leaves that bank to the responder's reads in between. The
rows of a larger piece alternate banks and are still read one a cycle. A row
read never takes the bank of the row that the receive port writes next
(section 18.2), so a response frame arrives at one beat a cycle while both
readers work.

A packet is released once every piece loaded before its end has sent its last
beat. The release waits in an eight-entry queue, tagged with the count of
pieces loaded before it. Data jobs are numbered as placement takes them. The
marker of a retired READ or atomic skips the pieces and waits in a queue of one
entry for each WQE slot, tagged with the number of jobs taken before it, until
every one of those jobs has released its packet and the atomic writer is idle.
The write number read then counts the last write of its WQE. Jobs of different
QPs release out of order, so a bit for each job number marks the released
ones, and the count of jobs released in order moves over them one a cycle.
Job numbers are ten bits wide, and placement stops taking jobs while 511 are
past that count.

The hold queue keeps one retirement for each WQE slot (512) and 16 refetch
notices. A held retirement is a WQE whose slot the scheduler frees only once
it has taken the ``RETIRE``. A notice holds no slot, so the retire stage sends
one only while fewer than 16 are queued, and it waits otherwise. A release
sends one notice, and the QP's next release needs a range that the scheduler
staged after taking it, so each QP has at most one notice queued. The queue
therefore never fills (the checker asserts this and both notice bounds), and
a slow command channel backs up into the hold queue instead of the retire
stage. Because the queue drains without the retire stage, a retire stage
that waits for a notice entry only delays the requests behind it. Send
completions and reliability errors leave the hold queue through a queue
each, and only one of the two holds entries at a time, so an error keeps
its place among its QP's completions. A reliability error that waits
therefore holds every later completion, and the completion engine takes
one in any state of its error entries (section 15).

The walker sends pieces in job order, so a piece that found the pool full
would hold the pieces of every QP behind it. While 24 or fewer of the 64
entries are free, the job of a QP that holds 16 or more entries therefore
waits before the walker (``dn_rel_jobs``), and its response keeps its RX
cells. The pool answers for the QP of the event being read, from a register
of the QP that each entry holds, so the answer lags the pool by one cycle.
A QP whose job is parked takes one of eight slots and keeps it until its
last parked job has left for the walker, so every later job of that QP is
parked behind it and the QP's jobs stay in PSN order. The park list has one
entry for each RX cell, and every parked job holds the cells of its
response, so it never refuses a job. One slot with parked jobs is asked
about each cycle, round robin, and pops one job in the next cycle when the
pool answers that its QP is under its share. Jobs that were not parked go
to the walker ahead of popped ones, because a QP's jobs that passed are
older than any of its parked jobs. A crowded QP that finds all eight
slots taken has its jobs sent to the walker as if it were under its share.
Jobs that have passed the park (at most four in the queue of jobs that were
not parked, eight popped jobs, four in the body read queue and three in the
walker) still bring their pieces, one for each job when each response falls
into one SGE and page.

A READ response or atomic acknowledgement at the PSN its oldest unfinished
WQE expects is checked against that WQE in the event stage. An atomic WQE
takes only an atomic acknowledgement. A READ takes FIRST or MIDDLE before
its last PSN and LAST or ONLY at it, and FIRST at its first PSN, since a READ
resent from its middle is answered from a FIRST or ONLY response. A READ
response before the last PSN must carry one PMTU. A response that fails
these checks acknowledges the SEND and WRITE WQEs before it, takes no job
and ends the QP on its WQE with status 5 for the opcode or 1 for the
length. The walker checks the last response of a READ against the message
length from the SGE sums, and one that does not end the message exactly is
failed whole with status 1, so none of its bytes are written.

The touch stage reads the WQE body of every READ and atomic whose PSN range
arrives and asks the key cache to check the first SGE's lkey for one byte.
The answer is dropped, and a miss leaves the key and its page loaded by the
time the first response is placed, one round trip later. Placement keeps the
body read port and the lkey port whenever it asks, and a touch waits. A
touch is a hint, so a WQE that finds the eight-entry touch queue full is not
touched, and one whose lkey was among the last eight touched is dropped after
its body read. At most four touches wait for answers (tags with bit 15 set),
which leaves most of the key cache's shared miss entries to the scheduler.

The wait of a READ response or atomic acknowledgement, from its first beat at
the receive port until placement releases its packet, is the sum of the terms
listed in the following table. The terms hold for a 4,096-byte response whose
QP context is cached, with a host read latency H and a host write channel that
takes placement's beats as they come. Each figure is the longest seen for
such a response that met no write or row read of the responder. A response
waits for the lkey or translation fills of its own QP only, as long as the
placement pool has a free entry, which the share rule above keeps for a QP
that is not itself over its share.

======================================  ========  ============================================
Term                                    Cycles    Derivation
======================================  ========  ============================================
Frame beats                             32        33 beats of 128 bytes, one a cycle at the
                                                  receive port of ``top_read_cached_wait``
Receive path to the event stage         7         From the last beat, the ICRC check and the
                                                  commit stage's response queue, in
                                                  ``top_read_cached_wait``, whose context
                                                  lookup and commit overlap the frame (13 for
                                                  every single-beat response of
                                                  ``top_read64_burst``)
Event stage to the pick of the first    17        Job, WQE body read and walker (9), the key
piece, lkey and translation cached                cache's hit (7) and the pick (1), in
                                                  ``top_read_cached_wait`` and the cached case
                                                  of ``rel_read_rate``
Row reads and write channel             9         From the pick to the last write beat, less
                                                  the write beats, in
                                                  ``top_read_cached_wait``
Write beats                             32        4,096 bytes in beats of 128 bytes, one a
                                                  cycle
Release                                 2         From the last write beat, in
                                                  ``top_read_cached_wait``
Rest of a responder write burst         3         Three beats of a four-beat burst, whose
                                                  rows are all queued before its first
                                                  beat (section 11)
Key fill, then translation fill         2H + 16   Two host reads in turn, each installed in
                                                  one cycle and replayed in seven
Check retried for want of a miss        2H + 16   The shared miss entry it waits for is freed
entry                                             once its own two fills land
======================================  ========  ============================================

A 4,096-byte response whose lkey and translation are cached is therefore
released within 99 cycles of its first beat when it meets no responder write,
and within 102 when it does, against the bound of 108 cycles of the
specification, section 10.4. At a 400-cycle host it is released within
914 cycles when both must be loaded, and within 1,730 cycles when its check is
also retried. A 64-byte response has one frame beat and one write beat and
reaches the event stage 13 cycles after its beat, so its cached figure is 41
cycles. Of the bound of 108 cycles, placement is allotted 68 from the event
stage's take to the release of a 4,096-byte response, which leaves 32 cycles
for the frame's beats and 8 for the receive path after its last beat.

At the rated load of one 64-byte response every two cycles, responses also
wait for each other. ``rel_read_rate`` releases every response within 69
cycles of the event stage's take, with lkey answers after 3 to 14 cycles in
any order, and in ``top_read64_burst`` (a 60-cycle host) the longest wait from
the event stage to the release is 27 cycles. A response that meets the
responder's host writes waits for the rest of a responder burst (section 3),
and its row reads go ahead of the responder's.

The responses of ``top_read_cached_sweep`` are timed from their first beat at
the receive port to their last write beat. Its results are listed in the
following table.

=========================================  ======  ===========  ================
Load                                       Seed    Responses    Longest (median)
=========================================  ======  ===========  ================
Four QPs, PMTU 4,096, READs alone          1       47           99 (94)
One QP, PMTU 2,048, READs alone            2       12           66 (64)
Three QPs, PMTU 4,096, beside a QP that    3       35           99 (95)
receives 16 to 64 KB SENDs through cold
receive WQEs
Two QPs, PMTU 1,024, beside the SENDs      4       27           50 (49)
=========================================  ======  ===========  ================

In seed 3 the test reports the slowest response (QP 302, PSN 002730) with
its last frame beat 32 cycles after its first, its first write beat at 67
and its last at 99. The receive port kept ``tready`` high for every beat of
the run, since no row read takes the bank of the row being written.
``top_read_flood_port`` places the READ responses of two to four warm QPs
beside 24 SENDs of 16 to 64 KB into a fresh 8 MB region through cold receive
WQEs, and it fails when the receive port holds any
beat of a READ response frame or a response is placed later than 108 cycles.
Seeds 1 and 2 hold no beat and place every response within 99 and 67
cycles. ``top_read_cached_wait`` places its
responses within 100 and 67 cycles (seeds 1 and 2).

10.4 Rates
----------

The unit test (``dv/unit/rel``) measures the rates listed in the following
table. Every output of reliability is ready in every cycle, and the
testbench's WQE body, lkey, RX row and host write models answer after 2 to 40
cycles. The test fails when the first figure exceeds two cycles per event, or
when the second exceeds two cycles per acknowledgement. The third is checked
against two cycles per event by ``rel_read_rate``. The fourth fails above two
cycles per event, or when a response of another QP is still held as the cold
lkey is answered. The fifth fails on the same terms, when a response of the
cold QP is released before its answer, or when the cold QP rewinds or spends
a retry.

=============================================  ===========================================
Measurement                                    Figure
=============================================  ===========================================
ACKs of eight QPs offered back to back, each   2.00 cycles per event over 192 events
retiring one SEND
Seven ACKs of other QPs behind one ACK that    Taken in 14 cycles
retires 40 WQEs
64-byte READ responses of eight QPs offered    2.00 cycles per event over 64 events
back to back
The same, with one QP's lkey answered only     2.00 cycles per event over 64 events, the
after 1,500 cycles                             56 responses of the other QPs released
                                               before the answer
A 64-packet READ on an lkey answered only      2.00 cycles per event over 128 events, the
after 3,000 cycles, then 64 64-byte READ       cold QP waiting with all 64 responses and
responses of four other QPs                    none refused, the 64 other responses
                                               released before the answer
=============================================  ===========================================

The unit test also places READ responses of 4,096 and 64 bytes of one QP, one
at a time, with every port ready and every lkey answered 7 cycles after its
check is taken, as a key cache hit does. It fails when a response is released
more than 68 cycles after the event stage's take (section 10.3). In
``rel_read_rate`` a 4,096-byte response asks for its lkey 10 cycles after the
take, has its answer at 17, sends its write beats from cycle 28 to cycle 59
and is released at 63. A 64-byte response is released at 31.

11. Responder placement
=======================

The responder places committed requests in sixteen placement lanes. Each lane
holds one request from its connection read to its release. A request leaves
its QP's park list when a lane takes it, and up to two lanes hold requests of
one QP at once. The later of the two follows the earlier one. It reads its
connection segment, receive WQE and keys at once, but issues no write, ring
entry or atomic and releases nothing until the earlier lane has released and
the drop set has taken in its outcome (two cycles). Requests of a QP are
therefore placed and released in PSN order, while the checks of the next
request overlap the writes of the current one. Key checks carry the lane
number as their tag and may be answered in any order, so a lane whose key
check misses or is told to retry holds only its own QP.

A READ checks its rkey over its whole length, with remote read access, before
it writes its ring entry, so a READ whose check fails sends no response and
is released with a remote access error like a WRITE or atomic. A request that
the commit stage found invalid (an unknown opcode, an opcode out of order or
a length over 2^31) carries the class ``DN_RXC_INVALID``. It takes no receive
WQE and leaves ``EPSN`` as it was, and its lane releases it without a write.
The release stage answers both with a NAK at the request's PSN and sends the
error to the completion engine, which moves the QP to ERROR (section 15).

Each active QP has one turn to look up its list head, held by the wake queue
or by one lane. A lane that takes a request passes the turn back to the wake
queue at once, or after the release of the lane it follows. A lane that finds
the list empty while the earlier lane still holds a request gives the turn to
that lane, which looks again after its release, so a QP waiting for packets
holds no second lane.

A SEND needs its receive WQE to find where its bytes go. The lanes keep the
WQEs of messages in progress in a table of 256 entries. An RQ's WQE goes to
the entry named by the low six bits of the QPN and the low two bits of the
WQE index, so each QP has four entries, and an SRQ's WQE to the entry named
by the low eight bits of its index. An entry is tagged with the queue, the
WQE index and the WQE's line address. Every packet of a message looks in the
table first, and a miss reads the WQE from the host and fills the entry. The
last packet of the message clears its entry when the entry still holds its
WQE, judged by the low four bits of the WQE index. A QP error clears the
whole table, because the QP's queue memory may be freed after it.

The WQEs of the next two messages are read ahead. In the cycle after a take
the commit stage looks at the same queue again without taking. The answer
gives the consumer and producer indices, and when a WQE is posted the stage
sends the queue, the first index, the number of posted WQEs (at most two) and
the cache slot to the responder. Two is the limit because two of a QP's four
table entries may still hold the messages of its two lanes. The read-ahead
unit reads the QP's connection segment, forms each WQE address from the RQ
base (or from the SRQ table), and reads the WQEs one every two cycles with up
to four reads in flight. Consecutive hints of one queue overlap by one WQE,
so the unit leaves out the WQEs that the previous hint already read. Its fill
takes only a free entry, so it never replaces the WQE of a message in
progress. A hint that finds the unit's queue of four full is dropped. Because
the tag holds the WQE address, a WQE read through a cache slot that has since
been given to another QP is never taken.

Placement pieces go to one write engine in two stages. The first stage reads
the piece's RX buffer rows, and the second stage shifts them into write beats.
The rows of the next piece are read while the beats of the current one are
sent, so the engine sends one beat a cycle across pieces, and a lane may
release its request the cycle after the last beat of its last piece is taken.
A burst is started only once the rows of all its beats are in the row queue:
one for each beat up to the next 512-byte boundary, one more when the piece's
bytes are shifted across rows, and one less when a row is already held. At
least three rows are asked for, with the same adjustments, because a row
reaches the head of the queue three cycles after it arrives, or else every
row left in the piece, each queued at least that long. Reliability's row
reads go ahead of the responder's, so a burst that started with rows still
unread would hold the host write channel while those reads waited. Without this rule, the READ
responses of ``top_read_cached_sweep`` (seed 3) waited up to 11 cycles in a
row behind such bursts, and two of 35 were placed 109 and 112 cycles after
their first beat.
The beats leave the engine through a two-entry register slice, so the host
write ready ends at the slice. A beat's QP is named before the slice, and a
piece counts as done only once its last beat leaves the slice.

Atomics are numbered in commit order when they enter the park list. An atomic
that has its address waits for every older atomic whose key check is still
outstanding, and for every older or already started atomic to the same 8
bytes, until that one is freed after its write response.

An atomic that is still in its QP's park list is seen through tickets. Every
new atomic takes the next ticket as the park list takes it, and
``dn_resp_atomic`` counts the requests taken, so it knows each atomic's
commit number without a field of the park list. A table indexed by the low
10 bits of the commit number returns the ticket when a lane takes the atomic.
The head ticket moves past tickets whose atomics lanes have taken, one a
cycle, and a lane's atomic whose ticket is past the head waits. The intake
marks each lane whose request was committed after the head atomic, and it
refuses a list head committed after the head atomic while every other lane is
marked, unless the head's QP is in the drop set, whose requests a lane drops
without waiting. The refused head stays in the list, and its turn goes back to the wake
queue, or to the lane ahead as for an empty list. The oldest request in a
lane is then never later than the head atomic and waits for nothing that
needs a lane, so the lanes never all wait for an atomic that needs a lane
itself. The park list takes no request while 1,008 requests have been committed since the
head atomic, or while 112 later atomics hold tickets, so the table never
returns another atomic's ticket and a ticket's age can be read from its
sign.

A receive CQE leaves the release stage once every host write issued before
its packet's release has its response. The responder reads the error flag of
its own write responses, and the DMA engine only counts those errors. A
failed write names its QP in its user bits, and a queue holding the packet of
each write in flight gives the PSN. ``dn_resp_fail`` handles the failure in
the following steps.

1. In the cycle after the response it marks every queued receive CQE of the
   QP that waited for the failed write. It keeps the QP and write number of
   each of the 16 completion queue slots for this. The first of these CQEs
   in queue order is marked as the QP's error, unless the QP has failed
   already. The release stage reads write numbers two cycles late, so none
   of them is ripe before it is marked.
2. At the queue head the CQE marked as the error leaves with status 6 (local
   access error) and moves the QP to ERROR. The other marked CQEs are
   dropped, and the doorbell manager flushes their receive WQEs.
3. The failure waits in a queue for one of four entries, unless its QP holds
   an entry already. No release is taken while a failure waits, so no CQE of
   a waiting QP is queued unmarked. Writes in flight and waiting failures
   share the 128 places of the write queue, so a failure never finds the
   queue full.
4. The entry sends a NAK remote operational error for the PSN and an error
   marker through the completion queue once stage 1 is empty. From then on
   it drops the QP's releases. The marker always leaves as an error, so the
   completion engine answers every entry with the QP error notice or, for a
   QP already in ERROR, on ``rspknown`` (section 15).
5. The entry is freed by that answer, by a drop set entry of the QP, or by a
   command that creates, destroys or resets the QP. None of these waits for
   the release stage, so a waiting failure always gets an entry.

When no queued CQE waited for the failed write, the marker is the QP's
error, and the message that issued the write has not released its last
packet. Every later release of the QP is dropped, so that message gets no
CQE of its own. When it took an RQ WQE, the write queue's record names the
WQE, the failure entry passes the index on ``rqnote`` with the QP's
``qperr`` notice, and the doorbell manager marks the error's flush range if
it starts at that WQE. The completion engine then writes the range's first
flush CQE with status 6, ahead of the QP error event.

A READ checks its rkey over its whole length at placement, but only the
translation of its first page. Response staging checks the translation of
every packet, so a later page whose entry is invalid, or a key invalidated
while the READ waits, is found there. Staging then hands the QP to the
responder on ``rrefuse``, waits until it is taken, and sends a NAK remote
access error at the packet's PSN. The responder holds one refused READ at a
time and treats it as a failure that sends no NAK of its own. It takes an
entry and sends a marker with status 8 (remote access error), so the QP moves
to ERROR with its event and receive flush.

An SRQ WQE left its queue for good when the commit stage took it, so it is
never dropped without a CQE. When the last packet of a message that took an
SRQ WQE is released dropped (its QP is in the drop set, its lane dropped it
or an earlier write of the QP failed), the release stage queues a flush CQE
for the WQE in place of its receive CQE. A lane reads the connection segment
of a packet that it drops as of any other, because that CQE takes the
receive CQ, SRQN and PMTU from the lane and the lane's previous packet may
belong to another QP. A queued CQE of an SRQ WQE that waited for a failed
write, and is not the QP's error, leaves as a flush CQE too. A success that
is still queued when its QP's error notice comes keeps its form when the
answer that acknowledges its message leaves, and is flushed otherwise, as
the response state decides at the notice (below). A flush CQE of an SRQ WQE
has status 4, opcode 0x80, the SRQ flag and SRQN, and ``BYTE_LEN`` and
``IMM`` of zero. The drop entry that a
QP's own error opens keeps the SRQ index of the error CQE when the error came
before the message's last packet, so that the last packet adds no second CQE.

A SEND of several packets takes its SRQ WQE with its first packet, and after
a QP error its later packets may never come. The commit stage therefore
queues every ``qperr`` notice (four entries) and sends it through its issue
stage like a packet, ahead of the picks, so that it reads the QP's segment
after every decision before it. When ``IN_SEND`` and ``SRQ_WQE`` are set
(``SRQ_WQE`` is the responder flag, bit 5, written with each take), the
decision clears ``IN_SEND`` and sends the WQE index, ``EPSN`` and
``RCV_OFFSET`` on ``rxcut``. A later packet of the message is then out of
order and takes no WQE, and a last packet committed before the notice has
already cleared ``IN_SEND``, so each WQE gets either the cut or its last
packet's CQE. RQ WQEs are left to the doorbell manager's flush range.

The segment is read from the cache slot that the notice names. The
completion engine's context lookup for the error takes a short pin, so that
slot is never evicted before the commit stage has read it. The commit stage
releases the pin on ``xunpin`` when it decides the notice, in a cycle in which
the release engine starts no packet, and a build without SRQs releases it as
the notice arrives. The notice also carries the receive CQ, SRQN and PMTU of
that lookup, and the cut hands them on, because the slot may hold another QP
by the time the responder builds the CQE. ``dn_resp_cut`` hands the flush
CQE to the release stage. Packets of the QP committed before the cut may
still wait in the intake or a lane, so the cut waits until the QP's drop
entry finds its slot without parked work or a lane and its drain count has
run out, and then enters while stage 1 is empty. Releases go on meanwhile.
The QP's notice waits for the same condition. The commit stage's notice
queue holds four notices, and the completion engine sends a notice only
while it has room (section 15).
The cut is dropped there when a drop entry holds the WQE's index as that of
the QP's error CQE, and a drop entry is kept while a cut of its QP is on its
way. A drop entry
waits for the completions queued before its notice by the queue's pop count,
and marks its tail passed once the count reaches it, so that the cut's own
CQE and later ones do not hold it. Every notice opens a drop entry or finds
its QP's entry. A release that reports an error is taken only while two
entries are free, so a notice that arrives as the error enters takes the
second one, or joins the error's entry when both name one QP. An error of a
QP that already holds an entry is dropped and needs no free entry.

A drop entry is freed only once its QP's parked work has passed a lane, so
the lanes must never all wait for entries. The release stage passes the turn
of a lane whose error waits for entries on to the other lanes. While the drop
set holds a QP, the intake keeps one lane for the QPs in it. It refuses the
list head of any other QP while every other lane holds the head of such a QP,
and the turn goes back to the wake queue as for a head behind an atomic.
That lane drains the dropped QPs one packet at a time, their entries are
freed and their notices pass, so the errors that wait get their entries.

Each failure entry keeps the PSN of its QP's latest failed placement write
and hands it to the QP's drop entry with the ``qperr`` notice. A failure of
a QP that already holds a drop entry updates that entry. A QP's writes are
issued in PSN order, and a message is released before the next one writes,
so the latest failure lies in the latest message with writes. A flush CQE of
an SRQ WQE carries status 6 in place of 4 when that PSN lies in the WQE's
message. For a dropped last packet the message starts ``MSG_OFFSET`` divided
by the PMTU packets before it, and for a cut it spans the packets before
``EPSN`` that ``RCV_OFFSET`` counts.

Answers leave the responder's state (``dn_resp_state``) one job per QP at a
time. Each QP's state word holds its pending ACK or NAK, its count of ring
entries to answer and a chain of duplicate jobs, and a pending bitmap names
the QPs with work. An issue answers a QP's duplicate jobs first, then its ring
entries, then its ACK. A ``qperr`` notice drops the QP's duplicate jobs, and
its ring entries and pending ACK or NAK as the following paragraphs give.
Duplicate jobs and ACKs go to a job
queue of four, and ring entries to a ring queue of four, whose entries are read and turned into
READ responses or atomic acknowledgements one at a time. Updates from the
release stage take the state before issues and never wait. An update whose
duplicate job finds the four duplicate slots full drops the job, sends no
answer and counts the request in ``RX_PARK_DROP`` (specification, rule R15).
The slots are freed only by issues, and an issue waits for room in the job
queue, which response staging empties. Staging can wait for a short pin of a
crowded context set whose entries are held by packets parked behind the
commit stage. The intake in turn stops the commit stage while all eight
duplicates in flight wait for their updates, so an update that waited for a
slot would close that loop. An issue needs room in the job
queue only. A QP whose next answer is a ring entry while the ring queue is
full keeps its state and is found again on the next pass of the bitmap, so
duplicate jobs and ACKs of other QPs never wait behind ring answers that wait
for response staging.

The response state and the release stage decide a QP error from one record.
Every release that completes a receive WQE sends the state an update with
the message's last PSN. Each QP's state word holds the last PSN of the oldest
such message queued since every receive completion of the QP was last
covered by an issued answer, and a loose flag. An issued ACK or NAK clears
the record, and so does the QP's last ring entry when it is issued with no
ACK pending. A ring entry issued with more ring entries or an ACK behind it
sets the loose flag, because its READ response acknowledges the messages
before that READ, which the record cannot tell apart.

The release stage hands each ``qperr`` notice to the state through a queue
of four, once the state has taken every update queued up to the notice's
cycle, so the state judges every packet of the QP released before the
notice. The drop names the PSN of the QP's oldest receive completion still
in the completion queue, which the failure block's shadow of the queue gives.
A completion already offered to the completion engine counts as gone. From
the notice until the state's verdict, two cycles after it takes the drop,
the QP's receive successes wait at the queue head unless offered already,
and the QP's drop entry stays. The state then acts as the following table
gives.

=============================================  ===============================  ==============================
State at the drop                              Ring entries and ACK or NAK      Receive successes queued
=============================================  ===============================  ==============================
No ring entry counted, a NAK pending, or no    Ring entries dropped, pending    Complete
record                                         ACK or NAK kept
Ring entries counted, the record's message     Ring entries and the ACK         Flushed from the record's PSN
still queued and the record not loose          behind them dropped              on
Ring entries counted, and the record's         Kept, and answered after the     Complete
message gone or the record loose               error
=============================================  ===============================  ==============================

In the last case a completion that has left may depend on those answers and
cannot be withdrawn, so they are sent. A flushed RQ success is dropped from
the completion queue unnamed, so the doorbell manager's range starts at its
WQE, and a flushed SRQ success leaves as a flush CQE. Ring entries issued
before the drop are answered in every case, and an ACK pending behind them
follows.

The figures measured by the responder's own tests are listed in the following
table (4,096-byte packets arriving at 78.125 frame bytes per cycle, 400-cycle
host).

=====================================  ==============================  ================================
Test                                   Placement                       Peak RX cells held
=====================================  ==============================  ================================
``resp_line_rate`` (WRITEs to 64 QPs,  78.10 frame bytes per cycle     119 of the 224 request cells,
a tenth of key checks miss to the      (seeds 1 and 2)                 17 of one QP
host)
``resp_line_rate_send`` (SENDs of      78.12 frame bytes per cycle     187 and 170 of 224, 17 of one
four packets to 64 QPs, no key         (seeds 1 and 2)                 QP
misses)
``resp_line_rate_one_qp`` (WRITEs to   78.12 frame bytes per cycle     68 and 51 of one QP
one QP, no key misses)                 (seeds 1 and 2)
``resp_line_rate_one_qp_send`` (SENDs  78.12 frame bytes per cycle     170 of one QP, while the first
of four packets to one QP, two WQEs    (seeds 1 and 2)                 message waits for its receive
posted ahead)                                                          WQE, then 34 to 51
=====================================  ==============================  ================================

12. Context cache and prefetcher structure
==========================================

The context cache handles one transmit-side and one receive-side lookup per
cycle. A lookup is selected, probes the way tags and slot state of its set in
the tag stage, and then either answers, parks on a miss entry or parks until a
slot, miss entry or write-back entry frees. The modules of ``dn_qpc`` are
listed in the following table. ``dn_qpc_lookup`` holds ``dn_qpc_decide``,
``dn_qpc_ways`` and ``dn_qpc_miss``, and ``dn_qpc_answer`` holds both
response stages and ``dn_qpc_conn``.

==================  ===========================================================
Module              Function
==================  ===========================================================
``dn_qpc_select``   Round robin over the clients and parked requests, tag
                    stage registers
``dn_qpc_ways``     Slot valid, reserved, kept and state bits, way tags,
                    recently used ways, contended sets and the set views of
                    both sides
``dn_qpc_decide``   Both probes, the grant between them and the granted
                    allocation and eviction
``dn_qpc_probe``    Hit, miss, merge, park and victim decision of one side
``dn_qpc_miss``     Miss entries, context reads, fills and ``dynfill``
``dn_qpc_gather``   ``dyngather`` for evictions and commands, line capture
``dn_qpc_wb``       Write-back buffer, context writes and reloads of kept
                    lines
``dn_qpc_wait``     Parked requests of one side
``dn_qpc_pins``     Short and long pin counts per slot
``dn_qpc_cmd``      ``QP_CREATE``, ``QP_MODIFY`` and ``QP_DESTROY``
``dn_qpc_valid``    Created-QP bitmap
``dn_qpc_lookup``   Probe decisions, slot state and misses
``dn_qpc_answer``   Answers of both sides and connection segment reads
``dn_qpc_rsp``      Response stage of one side
``dn_qpc_conn``     Connection segments per slot and the ``bconn`` and
                    ``rconn`` reads
==================  ===========================================================

Pin releases are registered before ``dn_qpc_pins`` sums them, so a slot stays
pinned for one cycle after its last release notice.

A miss is placed in a way of its QP's set when one is free or unpinned. A long
pin may hold at most three ways of a set, so the fourth way is only ever
short-pinned. A miss that its set cannot place, or a long pin beyond the three
ways, takes an overflow entry, and is answered ``RETRY`` when every overflow
entry is pinned, reserved or kept. A short pin therefore finds a slot while
any way of its set or any overflow entry is unpinned. Among unpinned ways the
victim is an empty way, then one not recently used. Overflow entries have no
recency, and the lowest-numbered candidate is taken.

Long pins may hold at most 13 of the 16 overflow entries, counted over every
set from the registered pin counts. A long miss is not placed in the overflow
while 13 entries are held long, and a long pin that hits an overflow entry not
yet held long is answered ``RETRY`` in that case. Three overflow entries and
the fourth way of each set are therefore free of long pins, and a short pin
never waits for long pins alone. The requester QPs of one crowded set keep
their long pins for as long as they have WQEs in flight, and without the limit
they could hold every entry that a receiving QP of the set can load into, while
that QP's packets fill the RX buffer.

A set is marked contended by the first long pin that it refuses for want of a
way or an overflow entry, or for the overflow limit, and the mark holds that
QP's tag. While the mark
stands, a long pin of any other QP of the set is answered ``RETRY``, hit or
miss, so long-pinned ways drain and the waiting QP takes the next one. The
mark is cleared when the waiting QP's long pin is granted or the QP is
destroyed. Short pins ignore the mark. Each lasts one packet, so a way or
overflow entry that short pins hold frees as soon as its QP pauses.

A slot whose fill has completed is kept from the victims until a lookup of its
QP hits it. With more busy QPs in a set than slots, a miss of another QP could
otherwise evict the slot before the parked request that loaded it replays, and
that QP would never be answered. The request that caused the fill waits in the
cache's own wait pool and normally replays within tens of cycles. The keep
also lapses at the second tick of a free-running 1,024-cycle counter after the
fill, so a slot is kept for at most 2,048 cycles even when no lookup of its QP
follows.

A ``QP_MODIFY`` reads the slot's state after its lookup and refuses the
command, with its short pin released, unless section 8.1 of the specification
allows the change, a reload in the same state included. A PSN bit is refused
unless the change is INIT to RTR for the expected PSN or RTR to RTS for the SQ
PSN. An accepted modify without PSN bits only reloads the connection segment
and writes the state. An accepted one with a PSN bit gathers the dynamic half,
reads the connection segment and broadcasts the gathered half with the new
PSNs on ``dynfill``. The receive commit stage keeps taking requests of a QP in
RTR during that read, so the fill of a new SQ PSN is marked requester-only and
the commit stage keeps its own segment. The requester owners take it whole,
since a QP in RTR sends nothing. The fill of a new expected PSN is taken by
every owner, because a QP in INIT neither sends nor receives.

A ``QP_CREATE`` is refused with status 2 when the QP's valid bit is set or
the QP holds a slot, a miss entry or a write-back entry. Otherwise it loads
the line through a miss entry whose read names no QP, so the DMA engine only
counts an error on it, and it replays when that fill lands. The replay is
answered from the fill's result. The valid bit is set only after a fill
without error, and a failed fill answers status 3 with nothing left behind.
The doorbell manager resets the QP's producer indices only after the cache
has answered the create with status 0, and it treats an ``SRQ_CREATE`` the
same way with the responder's answer. The responder keeps a valid bit per
SRQ and refuses a create of an SRQ that exists and a destroy of one that
does not, and the completion engine refuses a ``CQ_CREATE`` of a valid CQ.

A write-back entry is freed when its write response arrives. An entry whose
write is answered with an error holds the only good copy of the dynamic half,
so it is kept and serves the QP's misses. An entry whose data a fill has
already taken without error is freed at its response whatever the response
says, because the line is back on chip. A kept entry is freed after a fill has
taken its data without error, when a newer eviction of the QP hides it, or
when the QP is destroyed, in which case the destroy drops it instead of
waiting. The error response wakes the parked requests, so a destroy parked on
the entry sees it.

A kept entry does not wait for a client to look up its QP. At its error
response, and again every 1,024 cycles while it is kept, it asks for a lookup
of its QP without a pin. The lookup shares the turn of ``qpst`` state changes
and yields to them, and its answer goes to no client. Its miss loads the line
from the entry, which frees it. The last free entry is kept for the victims of
misses that load a kept line. Other evictions, the refused long pins
included, need two free entries, and a destroy needs one. Ordinary evictions
therefore use at most seven entries, and a miss that loads a kept line finds
an entry for its victim once every such miss before it has filled. A QP whose line can never be written is loaded again after each of
its evictions, at the cost of one context read and one write each time.

The prefetcher visits a QP once for every ``act`` entry. Context answers come
back out of order, so a visit can carry an older producer index than the fetch
index the QP has already reached, and such a visit fetches nothing. A producer
index is taken as behind when it is more than the ring size ahead of the fetch
index, modulo 2^16. The fetch index of every slot is kept in ``dn_wqe_index``,
whose writes are registered before its two copies. A read in the cycle of such a
write takes the index from the decision stage's bypass.

A visit fetches only for a QP in RTS or in ERROR, whose WQEs are fetched to be
flushed. A visit of a QP in another state fetches nothing, releases its pin
and asks the doorbell manager to clear the active bit. The doorbell manager
keeps a fetch bit beside each SQ producer index, and the clear is done only
when the fetch bit is clear and the producer index is still the one the visit
carried. The fetch bit is written when the context cache answers a
``QP_MODIFY`` with status 0 or 3, the two answers after which the cache has
written the new state. It is set for RTS and ERROR and cleared for any other
state, and ``QP_CREATE`` clears it. A change to RTS or ERROR also sets the
active bit, so the WQEs of doorbells rung before it are fetched without a new
doorbell. Because the fetch bit is set first, a visit answered with the old
state just before the change cannot clear the active bit after it has been
set. A ``qperr`` notice sets both bits as a change to ERROR does, ahead of a
modify's answer that waits at the same time, because a QP that an error moves
to ERROR would keep the fetch bit of its old state. The visit then finds the
QP in ERROR and flushes the WQEs rung before the error, and a clear sent by a
visit that read the old state finds the fetch bit set. A QP with nothing to
fetch is visited once more, and the producer index compare then clears its
bit. The notices wait for the doorbell pipeline in a queue of four, and the
completion engine sends a notice only while that queue has room.

The ``actreq`` operations are listed in the following table.

================  =============================================================
Operation         Effect on the active bit
================  =============================================================
``CLEAR_IF_PI``   Cleared if the producer index equals the one carried
``CLEAR_BUDGET``  Cleared
``SET``           Set
``CLEAR_IDLE``    Cleared if the producer index equals the one carried and
                  the fetch bit is clear
================  =============================================================

The room of each class is registered from the class counts of the cycle before.
The decision takes the previous decision's count off that room, whatever its
class, so a class never goes past its reserve or its cap. A free that the
registered room has not seen yet only leaves the room short until the next
visit of the QP.
Free WQE slots are searched out one a cycle into a four-entry queue, and each
landing WQE beat takes the head of that queue.

13. Payload buffer
==================

The payload buffer holds each cell as two rows of ``DN_DATA_W`` bits, with even
rows in one single-port bank and odd rows in the other. A row read from the
builder that is taken always wins its bank, so its answer comes exactly two
cycles later. A row write on ``prow`` cannot wait, and the DMA engine takes
every read beat, so a write that meets a read of its own bank, or older writes
still queued for it, is placed in that bank's skid of 32 entries. A queued
write leaves its skid in the next cycle in which the bank is not read. A read
of a row that is still queued takes the queued data.

A skid gains an entry only in a cycle in which a taken read holds its bank,
and a frame reads each of its rows once, so it reads at most 20 rows of each
bank (one per cell). The builder starts a frame's row reads only while
``frame_room`` is high, which is while both skids hold at most 11
entries. A skid therefore never holds more than 31 entries, the builder's
later row reads are never refused, and a frame never waits for a row once its
first beat has left. Interleaved read beats that aim many writes at one bank
delay the start of the next frame instead.

A writer that outran this bound would still lose no row. ``s_pbrd_ready`` is
deasserted in any cycle in which a write arrives for a bank whose skid is
full, and that bank then writes its oldest queued row. The condition uses only
the skid counts and the registered ``prow`` beat, not the read address.

The skid limits that verification relies on are listed in the following table.

===============================  ==========================================
Quantity                         Value
===============================  ==========================================
Skid entries per bank            32
Read latency after acceptance    2 cycles
``frame_room`` high when         both skids hold at most 11 entries
Read refused when                a write arrives for a bank with 32 entries
===============================  ==========================================

The 512 cells of 256 bytes are divided as listed in the following table, with
16 reserved cells for each request class. A request class takes its own
reserve first and then shared cells, up to its ``CLASS_LIMIT``, and one QP
holds at most ``QP_CELL_CAP`` cells. The response class takes its reserve and
then shared cells, up to 192, with no per-QP cap.

======================  =====  ===========
Part                    Cells  Bytes
======================  =====  ===========
Request class reserves  128    32,768
Response reserve        64     16,384
Shared pool             320    81,920
Whole buffer            512    131,072
======================  =====  ===========

The default cap of 176 cells lets one QP of 4,096-byte-MTU WRITEs reach line
rate at a 400-cycle host. Each packet takes 16 cells, which are held about
540 cycles from grant to release, so the QP holds about 162 cells at 78 frame
bytes a cycle, and the cap rounds this up to 11 packets. The cap is below the
default class limit of 192, and no request class takes a cell of the response
reserve, so a QP at its cap leaves that reserve intact.

Each admission class keeps one waiter, which is the first QP refused for room
while no other QP of the class waits, and the size of its request. Later
requests of the class may pass the waiter ``PASS_LIMIT`` times, after which a
request other than the waiter's is refused. A grant counts as a pass only
while the waiter's request would not fit the class, so requests of the
waiter's size never hold the class's free cells for a waiter that is not
asking. The waiter is
cleared when its own request is granted or withdrawn. A waiter whose QP never
asks again, for example after an abandoned scheduler step or a rewind, would
otherwise hold its class for good. For this reason a request decided while its
class holds no cells ignores and clears a waiter of another QP. An empty class
can normally take the waiter's request, so a waiter that does ask again loses
little. Every class that holds cells returns them as its packets are sent or
discarded, so a waiter can hold its class only until that happens.

A request refused only for want of shared cells becomes the pool waiter, and
no request of another QP that needs shared cells passes it. The pool waiter is
released by the same kind of rule. A request decided while the shared pool
holds no cells ignores and clears a pool waiter of another QP, and
``class_room`` ignores the pool waiter while the pool, counting grants in
flight, holds no cells.

14. Request staging
===================

The scheduler stages request packets in a table of 16 contexts
(``dn_sched_stage``). A context holds one packet of one QP from the moment the
QP leaves its staging ring until the packet's table entry is created, and its
index is the tag of every request it makes. A QP is in at most one context,
because its ``QUEUED`` state keeps it off the rings while it is staged, so the
PSN, offset and WQE advance of one QP stay in order while many QPs are staged
at once. A QP goes back to its ring when its packet commits, so it can have
several packets in the packet table, up to ``QP_CELL_CAP`` cells. Each shared
port has its own round-robin arbiter over the contexts that wait for it, so a
context that waits on one port never holds another.

14.1 Steps of a context
-----------------------

The steps of a context are listed in the following table, in the order of a
packet that is sent.

==================  =====================================================  ==============================
Step                Work                                                   Port
==================  =====================================================  ==============================
Load                ``LOAD_QP`` on the operation port, then the            op, ``sctx``
                    connection fields through ``sctx`` and ``CONN`` when
                    ``CONN_VALID`` is clear
WQE                 ``LOAD_WQE``, then the readiness checks (error and     op
                    flush, fence, READ and atomic credit)
Body                WQE body read, answered in order                       ``swrd``
Plan                Length, opcode, PSN span and pieces, six pipeline      none
                    stages in ``dn_sched_plan``
WQE keys            Whole SGE checks for a WQE's first packet, beside the  ``skey``
                    cells and keys steps
Cells               Packet table entry held and cells requested            ``alloc``
Keys                One check per piece and per page part of a piece       ``skey``
Commit              ``COMMIT`` with the generation check                   op
Create              Packet table entry, WQE range for a first packet,      ``wpsn``, read queue
                    payload read job
==================  =====================================================  ==============================

Committed contexts create their packets and send their WQE ranges in commit
order through one queue, so the packets and ranges of a QP keep their PSN
order whatever the context numbers. A discard of the QP (rewind, acknowledge
advance or error) that meets a committed packet still waiting in that queue
marks it, and the packet is created already discarded. Its WQE range is still
sent, because the range belongs to the WQE and not to the packet.

A QP that is parked, waits for credit or is refused cells or a table entry
leaves its context at once through ``PARK``, ``CREDIT_PARK`` or ``REQUEUE``,
so it never waits inside the pipeline. A WQE, resume, credit, rewind or error
that arrives while the QP is staged finds it queued and does not push it, so
``PARK`` and ``CREDIT_PARK`` check again whether the park is still due and
otherwise put the QP back in its ring. ``CREDIT_PARK`` carries in its offset
field the READ count that the context saw. A rewind or acknowledge advance
that moves the QP clears its credit wait (``SQ_CREDIT_WAIT``) and puts it in
its ring unless it is queued or paused. The wait belongs to a later WQE that
was never sent, and its credit can come back only once the WQEs sent again
retire. That WQE meets the credit check again when it is staged, while a
READ or atomic already sent needs none (rule R10). A commit that loses to a rewind
returns its cells and requeues the QP. A flushed, failed or skipped WQE
commits without a packet, and the first two send their range on ``wpsn``. A
WQE flushed after its first packet was staged is skipped instead, because
reliability already holds its range and completes it from there. If its
``RETIRE`` is taken first, the QP has already moved past it (section 8). A
failed or flushed WQE records a first PSN with an empty range as it commits,
so a rewind that walks it again skips it. A WQE that fails in staging marks its QP failed
(``SQ_FAILED``), not in error. Later WQEs that have not started are then
flushed, but a rewind still sends the earlier WQEs again, because they
complete before the failed one. A release clears the mark, and the failed WQE
fails again when it is refetched. A commit that ends a WQE, with or without a
packet, sets the QP's send index (``SQ_SEND``) to the SQ index after that WQE,
which it reads from the WQE's slot record. A ``RETIRE`` of the current WQE
sets it from the SQ index that the command carries. A rewind leaves the send
index as it was.

14.2 Tags and answers
---------------------

The answers of the shared ports are matched to contexts as listed in the
following table.

=========  ==================================================  ==================
Port       Match                                               Order
=========  ==================================================  ==================
op         Context of the operation taken two cycles earlier   Fixed latency
``sctx``   ``DN_CTXREQ_TAG`` bits 3:0 hold the context         Any
``swrd``   Queue of contexts in request order                  In order
``skey``   ``DN_KREQ_TAG`` bits 3:0 hold the context, bits     Any
           6:4 the check number within the packet, or bit 7
           is set, bits 5:4 hold the SGE and bits 10:8 the
           step tag of a whole-WQE check
``alloc``  Queue of contexts in request order                  In order
=========  ==================================================  ==================

A context has one key check out at a time and at most eight per packet, so 16
checks can be outstanding and answered in any order. The checks start once the
cells are granted, so a refused step costs no checks. A check still out 24
cycles after it was sent has missed in the key cache, so the context returns
its cells and its table entry, waits for the answer without them and then asks
for cells again. A miss therefore holds only its own context.
``DN_KS_RETRY`` returns the cells and requeues the QP, and an error status
returns the cells and commits the WQE with its error. A packet whose WQE is
checked whole (below) keeps its context instead. A retried piece check
returns its cells and is sent again after 63 cycles, and a refused cell or
table request is made again after 63 cycles, because a requeued QP would
walk its whole WQE again.

The checks of a packet's pieces cover only the part of the WQE that the packet
gathers, and a READ or atomic has no pieces. The plan therefore also lists the
SGEs of nonzero length to be checked whole, with their full length, for the
first packet of a message longer than one packet and for every READ or
atomic, whose checks ask for local write. The module ``dn_sched_wqe_keys``
holds these lists in one job slot for each context and checks each SGE by
the line checks of section 9.5, sending its steps in order from the first to
the last. A context has at most one list, so a plan always finds its slot
free and the plan pipeline and the body reads never wait for room.

The oldest slot with a step ready takes the ``skey`` port, in cycles that no
piece check uses, and an age matrix keeps the order of the slots' plans. A
slot keeps at most four steps out, each under a step tag of its own, and
works out the last steps of its SGEs when it takes its WQE. A slot whose
steps wait on fills therefore holds neither the port nor any other WQE, and
a WQE of one step never waits behind a long walk. Line checks have only a
few miss entries (section 9.2), so walks served in turn would share the
fills and all finish late together. Served by age, the oldest walk finishes
first and its QP sends while the younger walks still fill. A slot is
freed once its last step is answered, or at once when a step of its WQE
fails.

The slots together keep at most six steps out, the number of miss entries
that line checks may hold, so a fill that frees an entry lets the oldest
walk send its next step and the younger ones are not sent only to be
retried. A step answered with ``DN_KS_RETRY`` found no miss entry free for
line checks. Its slot goes back to that step, keeps the steps before it as
passed, and sends again after 64 cycles, so a walk never starts over. The
context is counted as late from the first retry on, so it returns its cells
while the walk waits. A job of at most two steps for each SGE whose first
step is retried has passed nothing and costs little to redo. It is dropped
instead, and its QP is requeued, so the context goes to a QP that can send.
A longer job keeps its context and its place in the age order.

The whole checks run beside the cell request and the piece checks, and the
packet commits only once every step has passed. Their outcome is taken like a
piece check's. A context whose steps have been out for 24 cycles without an
answer has missed, so it returns its cells. A failed step commits the WQE
with status 3 (status 12 for a host error), so nothing of it is sent. A
later packet of the WQE is staged only after the first one committed, so it
needs no further whole check.

14.3 Class choice and rings
---------------------------

The class choice (``dn_sched_class``) keeps a count of staged-ahead bytes for
each request class. A ring pop adds a full frame of 4,160 bytes, the commit
gives back what the plan did not use (all of it for a WQE without a packet),
and ``PARK``, ``CREDIT_PARK`` and ``REQUEUE`` give back the whole frame. The
packet table reports each request packet that leaves it, sent or discarded,
and its frame bytes are taken off. The count of a class therefore covers its
contexts and its packets in the table, whose payload may still be on its way.

The class served next is the one with a QP on its ring whose count per unit
of ``CLASS_WEIGHT`` is lowest. Ratios are compared as cross products of the
counts in 64-byte units and the weights, so no divide is needed. Equal ratios
go to the class after the one served last. A class is active while it has a
QP on its ring or a count above zero. It is eligible while its count times the
sum of the active weights is below ``STAGE_LIMIT`` times its own weight, or
while the counts of all classes together leave room for three more frames
under ``STAGE_LIMIT``. The second rule lets a class stream at line rate beside
a class that stages a small SEND now and then, which is active most of the
time but holds little of its part. While every class needs its part, the
counts fill the limit and each class is held to its own part. A context
parked on a key miss (section 14.2) is left out of its class's count, so a
class whose only QP waits on a cold key is not active and does not shrink the
parts of the others.

The choice is pipelined over three register stages after the count. The
first subtracts the parked contexts. The second forms the 56 cross products,
the sums of the active weights and of all counts, each count times the sum of
the active weights in two halves, and each limit product less the room of
three frames. The third adds the halves within its compares. The order is
therefore three cycles old when a pop uses it, which leads to the two rules
listed in the following table.

=====================================  ==============================================
Rule                                   Reason
=====================================  ==============================================
A class popped in the last 4 cycles    Its own pops are not yet in the order, so it
gives way to any other eligible class  would otherwise be served several times in a row
A class popped in the last 3 cycles    Those pops are not yet in its limit check, so it
stays eligible only while its count    passes its part by at most one frame
leaves room for 3 more frames
=====================================  ==============================================

The weights and ``STAGE_LIMIT`` are copied into registers of the class choice,
so every product starts at a register. Because they change only by register
writes, each limit product is formed over two cycles from the two bytes of its
weight. A write therefore reaches the cross products one cycle later and the
limit products three cycles later. The ring bits arrive
late in the cycle, so the sum of the active weights takes a class's ring one
cycle after its count. A class that wakes or goes idle therefore moves the
other parts one cycle late.

A backlogged class is normally held at its part of the limit, which the class
arbiter's turns drain and the choice refills. The default limit of 64 KB
covers line rate for about 840 cycles, which leaves room for the staging steps
and the queue of ready packets beside a 400-cycle payload read.

The last two free contexts are kept for QPs from a class's first ring, which
holds QPs that have just woken with a new WQE. A QP refused cells or a table
entry for the first packet of a WQE is requeued into the first ring again,
unless the packet's WQE is checked whole (section 14.2), and contexts of QPs
from the first ring ask for cells first.

14.4 Packet table entries
-------------------------

The table has 256 entries. Each class, the response class included, keeps
four, and the rest are shared. An entry is held from the cell request until
the packet goes to the builder, which is about 450 cycles for a small packet
at a 400-cycle host, so one class needs about 225 entries to stage one packet
every two cycles.

A context holds a table entry from its cell request until its packet is
created, and the class counts include held entries, so a created packet always
finds a free entry. Within a class the table serves in rounds. An entry that
becomes ready joins the next round, so every QP with a ready packet is sent
once before any QP is sent twice.

The table sends at most one packet every two cycles, and its pick is spread
over both cycles, so no search spans all 256 entries in one cycle. The two
steps are listed in the following table.

========  ==================================================================
Cycle     Work
========  ==================================================================
First     Each class registers, for each group of 16 entries, the lowest
          entry of its pool, and for the group that holds its turn the
          lowest entry at or after the turn
Second    Each class takes the first winner from its turn on, the class
          arbiter chooses a class, the chosen entry's readiness is checked
          and the descriptor RAM is read
========  ==================================================================

The pool of a class is its current round, or every ready entry once the round
is empty. A pick is always followed by a cycle without one, so the winners in
use always include the previous pick, and an entry can be picked from the
cycle after it became ready. An entry that a discard or a pause took out after
its group registered it fails the check, and the pick is made again in the
next cycle from new winners. The byte credits of the class arbiter are charged
in the cycle after the pick, in which neither a pick nor a refill reads them.
The free entry for a new packet and the next discarded entry are each found
in one cycle by the same search in groups of 16.

Discarded packets and contexts that return their cells share the ``dfree``
port of the payload buffer, which takes one cell a cycle and only in cycles
without a ``pbfree`` return. A source whose cell waits keeps the port until
the cell is taken.

Every other packet with an odd number of rows starts on the second row of its
first cell, which costs no cell. Even and odd rows are separate payload buffer
banks, and runs of one-row packets would otherwise write and read one bank
only.

14.5 Payload reads
------------------

A created packet's translations and cells go to a read queue of four jobs
(``dn_sched_read``), which sends one ``prd`` request a cycle. The reads of a
first packet wait until its WQE range has left on ``wpsn``, so reliability
knows the range before the packet can be sent. Reads of many packets are in
flight at once and land in any order, counted per entry.

Every payload read carries its QP in ``DN_RDUSER_QPV`` and ``DN_RDUSER_QPN``
and its packet table entry in user bits 7:0, so a host memory error on the
read moves that QP alone to ERROR. This holds for request packets and for
READ responses. A read answered with an error also marks every request packet
of its QP in the packet table as discarded, so no frame leaves with data that
was never read, and a request packet's failed read names its WQE slot to
reliability on ``rdfail`` (section 10.2). A response packet whose read failed
returns its cells through the discard path and is then sent as a NAK remote
operational error at its own PSN, without payload. Every later packet of the
same response job is discarded, also those staged after the error, because
the NAK keeps its entry until the job's last packet is staged and each new
packet behind a failed one is created discarded. The response job's done notice is sent by whichever
packet ends the job, sent or discarded. A read is started only for a class whose ``prd_room`` bit is
high. The scheduler holds one started read in its output register, so a
class's bit must be low once its queue has room for fewer than two reads.

The per-QP state module keeps its rings in ``dn_sched_ring``, its WQE slot
uses, retirement and free slot search in ``dn_sched_slots``, its WQE tables in
``dn_sched_qp_tables`` and its queue of ring pushes in ``dn_sched_qp_push``.
Its record banks with the forwarding between lanes are placed in
``dn_sched_qp_banks``, the next records of its three lanes in
``dn_sched_qp_lanes``, and the gathered dynamic fields with the bypass of
queued fills in ``dn_sched_qp_gather``.

The staging module is split along its stages, as the following table shows.

==========================  ====================================================
Module                      Contains
==========================  ====================================================
``dn_sched_stage``          Ports and the connections between the stages
``dn_sched_stage_ctx``      Context table and the steps of every context
``dn_sched_stage_cells``    Class choice, cell requests, cell returns and
                            commit answers
``dn_sched_stage_issue``    State operations, connection segments, WQE bodies,
                            packet plans and key checks
``dn_sched_stage_finish``   WQE PSN ranges, packet creation and payload reads
==========================  ====================================================

14.6 Per-slot send state
------------------------

The per-slot records are split into four banks by the low two bits of the
slot, and three lanes take operations on them. A 64-byte SEND costs six
operations (load, WQE load and commit on the engine lane, acknowledge and
retirement on the command lane, and its arrival), so the lanes together take
the three operations a cycle that one packet every two cycles needs. The
lanes are listed in the following table.

=============  ===============================================  ========
Lane           Operations                                       Priority
=============  ===============================================  ========
Command        Fills                                            1
Engine         Operations of the staging engine and the rate    2
               limiter's wakes
Command        QP errors and reliability commands               3
Arrival        New WQEs                                         4
=============  ===============================================  ========

Each bank takes one operation a cycle, and a lane whose bank is taken by a
lane of higher priority or by a gather waits. An operation reads its record
in its first cycle and writes it in its second. The record written by any
lane ahead is forwarded, so operations on one QP follow each other without a
gap. An operation waits one cycle only when a lane ahead writes a WQE table
word that it reads: the link written for a new WQE, which only its own QP
reads, or the range and information of the same WQE slot.

The valid bits of the WQE ranges and links are flops, so a new WQE clears
them without a RAM write. Ranges are then written only by commits and links
only by arrivals, and each of the two tables has one copy read by the engine
lane and one read by the command lane. The owner QP of each WQE slot is kept
in ``dn_sched_slots``, so freeing a slot takes no operation.

The lanes can push three QPs into the rings in one cycle, and the rings take
one a cycle. An empty queue of eight entries passes the first push straight
on and keeps the others, and the lanes take new operations only while it
holds two or fewer.

QP errors wait in a queue of two for the command lane, which may be held by
fills, gathers, the engine lane and ring room for longer than the notice
spacing. The completion engine therefore sends a notice only while that queue
has room (section 15).

The context cache has no ready on ``dynfill``, so a fill must be taken in the
cycle after it is queued. A fill writes its three fields without reading the
slot's record. It therefore needs neither a read port nor the hazard wait,
and it is taken in every cycle after initialization, even when a gather holds
its bank's read port. The fill queue never holds more than one fill, and its
two entries are the gather's bypass for fills not yet written. The rate limiter takes fills the same way (section 16).

15. Errors and flush
====================

The completion engine moves QPs to ERROR in ``dn_cqe_error``. Reliability and
responder errors enter through the completion intake, so the failing WQE's
CQE is queued behind every earlier completion of its QP. Host memory errors
that name a QP mark it in a pending bitmap, and ``QP_MODIFY`` to ERROR comes
from the command stream. Every error passes a per-QP error bit, so an error of
a QP already in ERROR starts nothing. Such an error from the responder that
carries no CQE is named back to it on ``rspknown``, once no error taken
before it still waits to send its notice or to find its context. Every new
error takes a seven-bit ticket in pipeline order, and each answer keeps the
next ticket, so the answer waits only for the queued and unanswered errors
with earlier tickets. Answers wait in a queue of eight, so the intake keeps
taking responder errors meanwhile, and an answer for a QP that already has
one there is merged into it with the later ticket.

A new error takes one of four error entries. It sends the state change on
``qpst``, looks up the context on ``cctx`` with a short pin and then sends the
``qperr`` notice, at most one in any 16 cycles and only while every unit
that queues notices has room for one (the doorbell manager, the scheduler's
per-slot state and rate limiter, the receive commit stage, the responder and
reliability), because each can hold a notice for longer than that. The
scheduler's lanes, the rate limiter's events and the doorbell manager's
pipeline drain their queues without waiting on the completion engine. The
responder's notices and the commit stage's cuts drain only as the
responder's completion queue does, so an error CQE there that waits for the
work queue can hold them (known issues). The receive commit stage
releases the pin once it has read the notice's slot (section 11). The doorbell manager answers every
notice, as the responder passes it on, with one receive flush range, which
may be empty, and sends a further
range for each receive doorbell of a QP in ERROR. It also sets the QP's fetch
and active bits, so the prefetcher visits the QP and flushes its send WQEs. Ranges take one of four
flush entries, which look up the receive CQ and release the ranges in arrival
order as one flush CQE a cycle. The first CQE of a range that the doorbell
manager marked failed carries status 6 (section 11).

New errors wait for an error entry in one of two work queues, and the
entries take the queue heads in turn. The work queues drain only as error
entries are freed by the flush ranges of earlier notices. The responder
passes a notice on only once every completion and error queued before it
there has been taken, whatever its QP (section 11), so a responder error
that waited for an entry could hold the very notices that free the entries.
Responder errors therefore have a work queue of their own, and the intake
takes them without regard to the other work queue or a pending
``QP_MODIFY``. The responder keeps a drop entry (at most seven) or a failure
entry (four) for each QP whose error it has sent until the QP's notice comes
back. The receive CQEs that become the errors of placement write failures
still waiting for a failure entry are among the 16 that its completion queue
holds.
At most 27 responder errors therefore wait for an entry, and the queue
holds 32. The checker asserts that no responder error ever waits for room in
this queue or in the answer queue. Reliability and host memory errors and
``QP_MODIFY`` share a queue of three, which takes errors while it holds
fewer than three with the error in the pipeline counted.

The completion engine is a target of ``QP_CREATE`` and ``QP_MODIFY``. It
holds one of them at a time, a ``QP_CREATE`` or a move to RESET to clear the
QP's error bit and a move to ERROR to set it, and answers with status 0 once
the error bit pipeline has taken the command. A move to ERROR that finds the
shared queue full therefore keeps the command register busy, and no later
command can replace it. Other ``QP_MODIFY`` commands and QPNs out of range
are answered at once, so the context cache's status decides the result.
Nothing that frees the shared queue waits for a command, because its
entries leave as the error entries are freed by context lookups, notices,
flush ranges and the completion intake. While the command waits, host
memory errors wait with it, and reliability and responder errors are still
taken.

Reliability passes no send completion behind an error that waits (section
10.3), so its hold queue, then its retire and event stages and in the end its
notice queue would stop behind a reliability error that waited for an
entry. The intake therefore takes reliability errors without regard to the
other work queue or a pending ``QP_MODIFY``, and parks one that finds no
room there. A parked error sets its QP's error bit as usual and keeps its
status in the owed RAM, which holds four bits for each QP. Its QP then
waits in the pending bitmap of the host memory errors, which it reaches
through a park queue of two in a cycle without a host memory notice.
Because the error bit is set, a ``QP_MODIFY`` to ERROR or a further
reliability error of the QP meanwhile starts nothing. The bitmap's pop
claims the owed status and starts the transition, which takes its ticket
then, and the QP error event carries the parked status. A responder error of a parked QP claims the status in
the same way, so its transition stays in the responder's work queue and an
error without a CQE is not answered on ``rspknown`` ahead of the QP's
notice. Every transition clears the owed status, so a QP moves to ERROR
once. The checker asserts that a reliability error waits only for a
``QP_MODIFY`` that enters the pipeline in that cycle or for room in the park
queue, which never overflows.

The states of an error entry are listed in the following table.

=========  ====================================================================
State      Left when
=========  ====================================================================
Issue      The context lookup is sent
Wait       The lookup is answered, or asked again after a retry
Done       The ``qperr`` notice is sent
Held       The QP's receive flush range has entered the intake as flush CQEs,
           or was empty or dropped
Event      The QP error event has entered the intake
=========  ====================================================================

The first range of a QP after its notice is the error's own range, because
the doorbell manager sends the ranges of later posts after it. The event
therefore follows the error CQE, every earlier completion and the receive
flush CQEs of the QP in the intake, which writes in arrival order. A QP whose
context lookup failed gets no notice and no range, and its event leaves at
once. Send flush CQEs come from reliability after its notice and can be
written before or after the event.

A success that reliability retired before the notice may still wait in its
hold queue behind other QPs' READs, and it is then written after the event,
which specification, section 8.5, allows. Every event is followed by an interrupt message on the event
queue's vector.

16. Rate limiters
=================

The rate limiters (``dn_sched_rate``) sit between the staging rings of
``dn_sched_qp`` and the staging contexts. Each cache slot has a record of its
token count, the tick at which the count was last brought up to date, its rate
and its IPv6 flag. The count is not refilled every tick. Whenever the record is
used, the ticks since its stamp are multiplied by the rate and added, up to 16
ticks' worth, and the stamp moves to the current tick. The limiter keeps its
own tick counter on ``TIMER_TICK``.

The rate and the flag come from the connection segment that staging reads
through ``sctx`` after each context load, and a QP whose ``FLAGS`` bit 5 is
clear or whose ``RATE`` is zero is unlimited. The settings therefore reach the
limiter only when the first packet after a load is staged, so that packet is
sent whatever the count. Its bytes are still charged.

16.1 Charges, holds and wakes
-----------------------------

Staging reports each committed packet of a limited QP, and the limiter charges
its frame bytes (headers, payload, pad and ICRC, from the opcode, the payload
length and the IPv6 flag). From that commit until the charge has been taken
the QP is stopped, and it stays stopped while its count is zero or negative. A
stopped QP that reaches the head of its ring is hidden from staging and taken
off the ring by the limiter, which holds it still queued. It therefore holds
neither a ring head nor a staging context while it waits. The commit answer
and the QP's return to its ring land in one cycle, so a charge of a ring head
stops that head in the same cycle.

A QP whose charge leaves no tokens is put on the limiter's wake wheel, which
is the reliability unit's wheel module (one link per slot, 256 buckets) used
on its own. Rate wakes therefore never wait behind a retransmit deadline or an
RNR delay. The wait is rounded up with the rate cut to its leading power of
two, so a QP never wakes before its count turns positive. A late wake loses no
tokens, because even the longest wait stays below the 16-tick burst. When its
bucket comes round the QP's count is computed again. A positive count clears
the stop and, for a held QP, sends a ``REQUEUE`` on the operation port ahead
of staging's own operations, which puts the QP at the tail of its class's
second ring. A count that is still not positive puts the QP back on the wheel.
A QP error releases a held QP at once, so its WQEs are flushed without delay.
QP errors wait for their turn in a queue of four, and the completion engine
sends a notice only while that queue has room.

The limiter's events are listed in the following table. They pass one
three-stage pipeline (record read, refill, write and decision), and an event
waits while an earlier event of the same slot is still on its way to the
record. Fills take a lane of their own beside this pipeline. A fill is taken
in every cycle after initialization, and no other event starts in that cycle,
so the fill's record write in the third stage never meets an event's write.
The wake time of a parked QP is computed in a fourth stage and the
QP enters the wheel in a fifth. A QP released in the cycle in which the
limiter takes its head off the ring is left held and is checked again at
once, like a wheel event, which requeues it. The pop therefore never reaches
the wake queue or the flags of the released slot in the same cycle.

=================  ===========================================================
Event              Effect
=================  ===========================================================
Gather             Returns the refilled count as ``TOKENS``, three cycles
                   later, or the count of a fill not yet written
Fill               Writes the count from ``TOKENS``, clears the settings,
                   the stop and the hold
Settings           Writes the rate and the IPv6 flag from the connection
                   segment
Charge             Subtracts the frame bytes, releases or parks the QP
Wheel              Releases or parks a stopped QP again
QP error           Releases a stopped QP
=================  ===========================================================

16.2 Build option
-----------------

With ``RATE_LIMIT_EN`` = 0 (``rtl/dn_rnic_no_rate_limit.f``) the limiter is
not instantiated. The rings, the pops and the operations pass straight
through, and ``TOKENS`` is written back as it was loaded.

16.3 Limits
-----------

The stamp has 24 bits, so a QP left idle on chip for 2^24 ticks may see fewer
ticks than have passed and start with less than a full burst. The count
never exceeds what the rate allows. A rewound packet is charged again when it
is committed again.

Synthesized alone at the slow corner with the unit budget for its ports, the
limiter takes 47,228 cells and 8,175 registers in 13,860 um2. Every register
path meets 320 MHz. The combinational path from a ring head through the stop
flags to the ring pop and to the heads shown to staging misses its port budget
by 208 ps, and it lies on the path from the rings to the class pick in
staging.

17. WQE slot release
====================

A QP whose peer has stopped answering keeps its WQEs on chip until its retries
run out, which takes several retransmit timeouts. When the WQE buffer runs
short, reliability releases the slots of such a QP. The QP keeps what it needs
to resume in its context: the send PSN of the scheduler is set back to the
first PSN of its oldest unretired WQE, and reliability keeps that WQE's index
as the retire index. Its WQEs are fetched again when an acknowledgement, a NAK,
a timeout or an error needs them, and sending resumes at ``UNA_PSN``.

17.1 Release
------------

Reliability watches the QPs whose retransmit timer is armed while the
prefetcher reports a class short of slots. A class is short while its room is
below 16 slots, and the prefetcher sends the shortage as a level with one bit
per class (``wqe_short``). Reliability acts on any bit, because its QP word
does not hold the class. While a class is short, a QP that is not paused,
failed, flushing or released and has no READ or atomic outstanding is filed
in the wheel at most ``RELEASE_TICKS`` (16) ticks ahead. An early expiry
releases it when all of the following hold.

* No frame of the QP has left for 16 ticks, and its timer was set at least 16
  ticks before.
* A frame has left since the timer was set, so a resend still on its way is
  not thrown away.
* The scheduler has staged every WQE it holds for the QP. The scheduler sends
  the valid bit of each cache slot's current WQE as a level
  (``sched_sending``). A QP that has staged everything has an acknowledgement
  request on its last packet, which the release keeps, so a response or a
  timeout is certain to fetch its WQEs again.

A QP in recovery after a rewind can be released, because its resend has left
and it waits again.

A release sets the ``RELEASED`` flag of the QP, turns its release generation
and sends a retire request with its release bit. The retire stage walks the
QP's list as it retires WQEs, but without completions and without moving the
retire index. It sends one ``RETIRE`` command with the drop bit
(``DN_RCMD_DROP``) per WQE through the hold queue, each carrying the first PSN
of its WQE and the new generation (``DN_RCMD_RGEN``), and leaves the list
empty. A drop whose generation differs from the one in the scheduler's slot
record is the restart. The scheduler takes its generation, moves to the next
staging generation, clears its current WQE, sets its send PSN to the command's
PSN and queues a park notice on ``wfree``. Packets already staged are kept and
leave as usual, because a packet that was staged but not sent would otherwise
leave nothing on the wire to bring a response. Every drop marks its slot
retired, so the slot is freed once no packet uses it.

WQEs that had not started when the QP was released have no range in
reliability. The restart therefore walks the scheduler's list from the current
WQE to the tail, one WQE every two cycles, and retires each WQE whose first
packet was never staged. Reliability drops the others, because their ranges
have reached it or are on their way.

A parked QP keeps its long pin, because the reliability state and the timer
wheel entry of a QP are kept per cache slot. Its visits fetch nothing and
clear its active bit. WQE fetches still in flight when the park arrives are
delivered marked stale, and the scheduler frees a stale WQE's slot without
linking it. It does the same with any WQE that reaches a released QP.

17.2 Release generations
------------------------

A range or a WQE that was on its way when the QP was released can arrive after
the refetch has begun, because the drops wait in the hold queue behind other
retirements and an announcement can wait at the scheduler's arrival lane. Each
is therefore tagged with the release generation it was made in, and one of an
earlier generation is dropped where it arrives. The three copies of the
generation are listed in the following table. Each is one bit per cache slot
and is cleared when the slot is filled.

==================  =============================  ==============================================
Copy                Turned                         Use
==================  =============================  ==============================================
Reliability         When the release is decided    Checked against ``DN_WPSN_RGEN`` of each range
Scheduler           By the restart drop            Checked against ``DN_RCMD_RGEN`` of each drop
                                                   and ``DN_WQEV_RGEN`` of each announcement
Prefetcher          By the park notice             Copied into each fetch as it is issued and
                                                   sent as ``DN_WQEV_RGEN``
==================  =============================  ==============================================

A range is staged with the scheduler's generation, so every range staged
before the restart carries the old one. Reliability appends such a range and
drops it at once, with a drop of the current generation that only frees its
slot. It moves ``NEXT`` past its PSNs as any range does, but it joins no READ
list and does not end the refetching state. An announcement made before the
park carries the old generation and is freed unseen, even if the refetch has
already cleared ``RELEASED`` in the scheduler.

A range staged between the release decision and the restart drop is one of
these, and its packets are sent, because the restart keeps staged packets. A
READ or atomic among them was counted against the QP's READ credit at its
commit, so its drop returns the credit (rule R23). Its response finds no READ
open, since a QP is released only without one and no later range joins the
READ list until the refetch, so it is out of sequence and costs a rewind and
a retry. The refetch sends the READ again with the same PSN, and a response
to the first copy that arrives once the refetched range is appended is taken
as the response to the second. A stale range also stretches the QP's
recovery (rule R5) to its last PSN, so a response beyond the first copy's
lost response asks no second rewind. Dropping the response without a rewind
was tried, and in ``top_release_read_restart`` (seed 1) the resent READs of
four QPs were then never answered in time and reached ERROR with status 10.

One bit is enough, because each path keeps its order. Ranges leave the
scheduler in commit order and announcements leave the prefetcher in fetch
order, so every item of one generation arrives before the first item of the
next. A second release needs the first refetched range to be appended, and
that range follows every range of the generation before it.

17.3 Refetch
------------

Every later event of a released QP that asks for a retire request clears
``RELEASED`` and refetches. The request then carries its refetch bit. Its
``REWIND`` and ``ACK_ADVANCE`` are dropped, and the retire stage sends one
``REFETCH`` command with the retire index and ``UNA_PSN`` through the hold
queue, behind the drops. The scheduler queues an unpark notice with that
index on ``wfree``, and it records ``UNA_PSN`` as the QP's resend floor when
the floor lies past its send PSN. The prefetcher sets the QP's fetch index to
the retire index, sets its active bit and fetches the WQEs again, holding the
pin until the first of them is fetched. The scheduler links them and stages
them from the restored send PSN. A packet below the floor is created
discarded, so it takes no payload read and never leaves, while its WQE's range
still reaches reliability on ``wpsn``. Sending therefore resumes at
``UNA_PSN``, mid message, with the WQE's byte offset derived from the PSN as
a rewind derives it. The floor is dropped by the first commit that reaches
it, and every restart clears it. A range appended below ``NEXT`` leaves
``NEXT`` where it is.

A refetched WQE whose last PSN lies below ``UNA_PSN`` retires as its range is
appended, while the scheduler may still be creating its discarded packets.
Its request therefore also sends an ``ACK_ADVANCE`` to the PSN after the
range, ahead of the ``RETIRE``. The scheduler moves to the next WQE at its
first PSN and never reads the retired slot again, which could otherwise be
freed and filled with another QP's WQE while it is still the current one.

Until the rest of the refetched WQEs are appended, the list can be empty
while una lies below ``NEXT``. A ``REWIND`` or ``ACK_ADVANCE`` asked for in
that time would name a slot retired by an earlier request, and the scheduler
has not yet reached una, so the retire stage leaves the command out.

Until the first refetched range is appended the QP is marked refetching. Its
requests name no WQE, so they carry no ``REWIND`` or ``ACK_ADVANCE``, and a
forced error is kept in the list word until a WQE arrives. An event in that
time that moves ``UNA_PSN`` sends no command. The floor is kept in
reliability as ``UNA_PSN`` instead, so the ``REFETCH`` is the only notice of
a release. A refetched range whose first PSN lies below ``UNA_PSN`` and whose
last PSN does not takes an ``ACK_ADVANCE`` to ``UNA_PSN`` as it is appended,
which moves the scheduler past the packets acknowledged since the
``REFETCH``. Packets between the two that were staged before the advance
arrives leave as duplicates. Its retransmit timer is filed again for a whole timeout
instead of expiring, because the resend it would count has not left while
the WQEs wait for slots. The refetch also starts recovery up to ``NEXT``
(rule R5), so an acknowledgement that overtakes the resend moves the send
point with ``ACK_ADVANCE`` once the list holds a WQE again. Such an
acknowledgement can take una past the last WQE in the list while later
refetched ranges are still on their way. The scheduler starts the successor
of the WQE that a command names at the command's PSN, so a command that
empties the list goes to the end of that WQE instead of to una. The
successor's range then takes the advance to una as it is appended.

The cases are listed in the following table.

==========================  ===================================================
Event on a released QP      Effect
==========================  ===================================================
Timeout with retries left   Retry counted as for any timeout, WQEs refetched
                            and resent from ``UNA_PSN``
ACK that moves una          WQEs refetched, sending resumes at the new una,
                            WQEs below it retired on append without a packet
Sequence NAK                WQEs refetched and resent from the NAKed PSN,
                            which the NAK's cumulative part makes una
RNR NAK                     Pause as usual, WQEs refetched and held until the
                            wake
Retries exhausted           ``REFETCH`` with its fail bit, the scheduler fails
                            the refetched WQEs without sending, and the retire
                            stage completes the head with the pending status
QP error                    WQEs refetched flushed and completed as flushes
==========================  ===================================================

A QP that is not released is rewound as before, mid message and without
refetching earlier payload.

18. Receive intake and RX buffer
================================

The intake takes one beat a cycle from the receive stream into a register and
parses the headers of a frame's first beat in the cycle it sits there. The
rkey touch of a WRITE, READ or atomic request leaves the intake in the next
cycle, whether the frame is stored, refused or dropped (section 9.4). The
frame's admission is decided on that beat from the free-cell count of the cell
allocator and the frame's length in cells. The ICRC is computed over every
RoCEv2 frame that is admitted or refused. A stored frame is parked at its first
beat, so its context lookup overlaps the rest of the frame, and its frame end
marks the parked packet checked once the ICRC result is known, five cycles
after the last beat.

18.1 Admission
--------------

Every RoCEv2 frame is admitted as listed in the following table, where
*cells* is the frame length rounded up to whole 512-byte cells.

==================  ==================================  ===========================================
Frame               Free cells at its first beat         Result
==================  ==================================  ===========================================
Response            At least *cells* + 1                 Stored
Response            Fewer                                First beat waits, ``tready`` low
Request             At least *cells* + 25                Stored
Request             At least 18, fewer than above        Refused: first cell stored, later beats
                                                         taken for the ICRC only, parked as refused
Request             Fewer than 18                        Dropped at once, ``RX_PARK_DROP``
==================  ==================================  ===========================================

A request never makes the intake wait, so the 16 cells that requests leave
free are there for responses, and the 8 cells between 17 and 25 free cells
are there for the header cells of refused requests. A refused request keeps
only its first cell, whose descriptor carries a payload length of zero, and
is parked with a refused mark. The commit stage then drops a new request with
the RNR NAK of rule R22 and answers a refused duplicate as usual.

18.2 Buffer
-----------

The buffer holds 256 cells of 512 bytes in two single-port banks of
128-byte rows. Row *r* of a frame is in bank *r* mod 2 at the address formed
by the frame's cell for that row and bit 1 of *r*. The intake writes a row
through a one-row hold register, and the two readers share one read a cycle.
Reliability's reads go first, because they place READ responses under a
latency bound, and they are never more than the response rows that arrive.
The responder takes the other cycles. A row that the intake offers is
written from the hold register in the next cycle, when a read granted in the
same cycle as the offer is in its bank stage, so no read is granted on the
offered row's bank. The intake therefore never waits for the buffer, and
neither reader holds the receive port. A
frame's cell list (up to 10 cells) is written in one entry of the
list RAM at the frame's end, and each cell links to the next for the release
walk, which frees one cell a cycle.

18.3 Sizing
-----------

The buffer is sized so that a stream of 4,096-byte WRITEs at line rate fits
while its first packet waits for the longest chain it can meet before it is
placed. That chain is a context load followed by a key fill and a translation
fill, about 400 + 770 cycles at a 400-cycle host. The receive WQE is read by
the same placement lane at the time of its key check, so it adds no time to
the chain. The cells are split as listed in the following table.

==================  =====  ===========  ==========================================
Part                Cells  Bytes        Line-rate time (4,096-byte WRITEs)
==================  =====  ===========  ==========================================
Response reserve    16     8,192        About 95 cycles
Refusal cells       8      4,096        Not used for stored requests
Request cells       232    118,784      About 1,370 cycles
Whole buffer        256    131,072      About 1,510 cycles
==================  =====  ===========  ==========================================

The response reserve holds a READ response of the largest MTU (9 cells) and
the acknowledgements behind it, as many bytes as the 32 cells of 256 bytes
that the buffer kept before. A 4,096-byte WRITE frame of 4,154 bytes takes 9 cells (4,608 bytes) and
arrives every 53 cycles at line rate, so requests bring in 0.17 cells a cycle
and the 232 request cells hold about 1,370 cycles. With cells of 256 bytes the
same frame took 17 cells, and the 224 request cells of that buffer held about
700 cycles, less than the chain above. A frame of at most 512 bytes takes one
cell whatever its length, so a flood of 64-byte SENDs (122-byte frames, 0.64 a
cycle) fills the request cells in about 360 cycles. Such a flood to one QP is
bounded by its receive WQE reads, and its requests beyond the buffer are
refused and resent after the RNR NAK.

The rkey touch (section 9.4) overlaps a WRITE's key and translation fills with
its context load, so the chain of a WRITE whose touch found a miss entry is
about 770 cycles, the longer of the two. The request cells are still sized for
the chain without the touch, because a touch may be dropped and because a
SEND's lkey is known only from its receive WQE, so a cold SEND waits for its
context load, its WQE read and then its key and translation fills (about
1,200 cycles from commit, design review finding RX-1). No QP has a cap on
request cells. One QP's WRITE stream at line rate holds the cells that arrive
during its chain, as listed in the following table.

======================================  ==============  ===================
Chain at a 400-cycle host               Cycles          Cells of one QP
======================================  ==============  ===================
Key and translation fills, touched      About 770       About 131 (67 KB)
Context load, then both fills           About 1,170     About 199 (102 KB)
Request cells of the buffer             About 1,370     232 (118,784 bytes)
======================================  ==============  ===================

In ``top_rx_cold_qp`` (seed 1) engine A takes B's WRITEs through cold rkeys
beside B's READs. The touch lowers the mean hold of a WRITE frame from parse
to release from 326 to 258 cycles, the longest from 494 to 433, and the peak
of cells held by WRITEs from 46 to 36.

18.4 Park list
--------------

The park list (``dn_rxp_window``) holds every stored or refused packet from
its first beat to its commit. A frame whose QPN is out of range is not parked
and is dropped at its frame end. Its 256 entries are named by the packet's first
RX cell, so the cell allocator serves as its free list and a packet always
finds its entry free. The entries of one QP form a list in arrival order,
linked through a successor RAM, and each entry keeps the flags listed in the
following table.

==========  ===========================================================
Flag        Set while
==========  ===========================================================
Valid       The entry holds a packet
Head        The packet is the oldest parked packet of its QP
Tail        The packet is the newest parked packet of its QP
Next        The entry's successor pointer has been written
Pending     The context lookup is still to be issued
Ready       The context answer has arrived
Checked     The frame end has been checked
Bad         The frame end failed (ICRC, MAC error or length)
==========  ===========================================================

A first beat finds its QP's tail by comparing its QPN with the QPN of every
tail entry in one cycle, and writes its entry number into the tail's successor
pointer. A packet that finds no tail is the head of its QP. The QPN and the
response and refused marks are written to a record RAM at the first beat, and
the status, state, slot, MTU, flags, SRQN and RNR delay of the context answer
to a second RAM when the answer arrives. A ``RETRY`` answer sets Pending
again.

Lookups are issued round robin over the pending entries, one a cycle, with the
entry number as the tag. Picks go round robin over the entries that are head,
ready and checked. When there is none, a response that is head and ready is
picked before its frame end, because the commit stage changes no state for a
response. A request is never picked before its frame end. Each choice is made
by a two-level arbiter (``dn_rxp_arb``), round robin over 16 groups of 16
entries and within each group, so that no arbitration spans all 256 entries in
one carry chain.

A pick reads the two record RAMs and the successor pointer, and the packet
reaches the commit stage from a register two cycles later, so the list makes
one pick every two cycles, the commit stage's own rate. The successor becomes
the head in the cycle after the pick, once its pointer has been read. A pick
that takes a QP's last entry in the cycle of a new arrival of that QP makes
the new entry the head.

A bad packet is counted at its frame end and leaves the list in its turn. Its
context lookup has changed nothing but the contents of the context cache, and
its short pin is released when its cells are freed. The commit stage frees a
bad request without a decision, so it changes no QP state. Every response goes into the commit stage's response queue of seven
entries, which holds its head until the head's frame end is checked. A good
response of a QP in RTR or RTS then goes to reliability, and any other is
freed there and, when its frame was good, counted in ``RX_QP_DROP``. No cell of
a packet is freed before its frame end, because the intake may still be
writing it. A head picked after its frame end carries the result, and one
picked earlier reads it from the park list one cycle after reaching the head.
The time from a response's last beat to reliability's event stage is a term of
the wait in section 10.3.
