=======================================
Dulnain-RNIC Interface Specification
=======================================

1. Design
=========

Dulnain-RNIC is a RoCEv2 reliable-connection (RC) transport engine for 16,384
queue pairs (QPs) at 200 Gb/s. It sits between a host memory port, a register
port and a 200 GbE MAC. Software posts work queue entries (WQEs) in host
memory, rings a doorbell, and reads completion queue entries (CQEs) that the
engine writes back. The engine segments messages into frames, retransmits lost
frames with go-back-N, and places received data in host memory.

Requester traffic is arbitrated in eight weighted traffic classes. Responses
(ACK, NAK, READ response, atomic acknowledge) form a ninth class with reserved
payload cells, reserved host read tags and a reserved share of the link, so
requester traffic can never block them. A WQE that is not ready to send (key
miss, payload read, fence) never holds a shared queue head, so one QP's large
transfers do not stall another QP's small messages.

This document specifies everything that is visible at the ports: signals,
registers, host memory formats, wire formats, error behaviour and ordering. A
verification engineer can build a reference model from it without reading the
RTL.

1.1 Conventions
---------------

All multi-byte fields in host memory are little-endian, and bit *n* of a
structure is bit *n mod 8* of byte *n div 8*. All header fields on the wire are
big-endian, as RoCEv2 requires. Sizes are in bytes unless stated. PSNs and MSNs
are 24-bit values. Two PSNs *a* and *b* are compared as the signed 24-bit
difference *a - b*. "Cycle" means one period of ``clk``.

2. Ports
========

The engine runs on one clock ``clk`` (320 MHz) with one synchronous active-high
reset ``rst``. Every port samples and drives on the rising edge of ``clk``. The
port groups are listed in the following table.

==================  ============  =============================================
Group               Protocol      Use
==================  ============  =============================================
``clk``, ``rst``    Clock, reset  Core clock and synchronous reset
``s_axil_*``        AXI4-Lite     Registers, commands and doorbells
``m_axi_*``         AXI4          Host memory
``m_axis_tx_*``     AXI4-Stream   Frames toward the MAC, without FCS
``s_axis_rx_*``     AXI4-Stream   Frames from the MAC, FCS removed
==================  ============  =============================================

Synthesis and layout time the engine against the port timing in the
following table, and the logic outside must keep within it. Times are measured
at the engine's pins from the rising edge of ``clk`` (period 3,125 ps), with no
skew between the engine's clock and that of the logic outside.

==================  ==============  ==============  ==============  ==============
Group               Latest input    Earliest input  Output setup    Output hold
                    arrival         change          before the      the far side
                                                    next edge       needs
==================  ==============  ==============  ==============  ==============
``rst``             1,562 ps        0 ps            n/a             n/a
``s_axil_*``        1,250 ps        0 ps            1,250 ps        0 ps
``m_axi_*``         1,250 ps        0 ps            1,250 ps        0 ps
``m_axis_tx_*``     1,250 ps        0 ps            1,250 ps        0 ps
``s_axis_rx_*``     1,250 ps        0 ps            1,250 ps        0 ps
==================  ==============  ==============  ==============  ==============

2.1 Register port
-----------------

The register port is an AXI4-Lite slave with a 20-bit byte address and 32-bit
data. Only aligned 32-bit accesses are defined; write strobes other than
``4'b1111`` write the selected bytes of a read-write register and are treated as
a full write for doorbells and command registers. The signals are listed in the
following table.

====================  =====  =========  ===========================================
Signal                Width  Direction  Description
====================  =====  =========  ===========================================
``s_axil_awvalid``    1      in         Write address valid
``s_axil_awready``    1      out        Write address ready
``s_axil_awaddr``     20     in         Write byte address
``s_axil_wvalid``     1      in         Write data valid
``s_axil_wready``     1      out        Write data ready
``s_axil_wdata``      32     in         Write data
``s_axil_wstrb``      4      in         Write byte strobes
``s_axil_bvalid``     1      out        Write response valid
``s_axil_bready``     1      in         Write response ready
``s_axil_bresp``      2      out        Always OKAY (``2'b00``)
``s_axil_arvalid``    1      in         Read address valid
``s_axil_arready``    1      out        Read address ready
``s_axil_araddr``     20     in         Read byte address
``s_axil_rvalid``     1      out        Read data valid
``s_axil_rready``     1      in         Read data ready
``s_axil_rdata``      32     out        Read data
``s_axil_rresp``      2      out        Always OKAY (``2'b00``)
====================  =====  =========  ===========================================

The port accepts one write per cycle when ``bready`` is held high, and one read
every cycle when ``rready`` is held high. Writes take effect in the order their
address and data are both accepted. A read returns the register value one cycle
after acceptance. Reads of unmapped addresses return zero, and writes to them
are ignored. Both still complete with OKAY.

2.2 Host memory port
--------------------

The host memory port is an AXI4 master with 1,024-bit data, a 64-bit address and
an 8-bit ID. The signals are listed in the following table.

====================  =====  =========  ===========================================
Signal                Width  Direction  Description
====================  =====  =========  ===========================================
``m_axi_awvalid``     1      out        Write address valid
``m_axi_awready``     1      in         Write address ready
``m_axi_awid``        8      out        Always 0
``m_axi_awaddr``      64     out        Write address, 128-byte aligned
``m_axi_awlen``       8      out        Beats minus one, 0 to 3
``m_axi_awsize``      3      out        Always 7 (128 bytes)
``m_axi_awburst``     2      out        Always INCR (``2'b01``)
``m_axi_wvalid``      1      out        Write data valid
``m_axi_wready``      1      in         Write data ready
``m_axi_wdata``       1024   out        Write data
``m_axi_wstrb``       128    out        Byte strobes
``m_axi_wlast``       1      out        Last beat of the burst
``m_axi_bvalid``      1      in         Write response valid
``m_axi_bready``      1      out        Write response ready
``m_axi_bid``         8      in         Write response ID (always 0)
``m_axi_bresp``       2      in         Write response
``m_axi_arvalid``     1      out        Read address valid
``m_axi_arready``     1      in         Read address ready
``m_axi_arid``        8      out        Read tag, 0 to 127
``m_axi_araddr``      64     out        Read address, 128-byte aligned
``m_axi_arlen``       8      out        Beats minus one, 0 to 3
``m_axi_arsize``      3      out        Always 7 (128 bytes)
``m_axi_arburst``     2      out        Always INCR (``2'b01``)
``m_axi_rvalid``      1      in         Read data valid
``m_axi_rready``      1      out        Read data ready
``m_axi_rid``         8      in         Read data ID
``m_axi_rdata``       1024   in         Read data
``m_axi_rresp``       2      in         Read response
``m_axi_rlast``       1      in         Last beat of the burst
====================  =====  =========  ===========================================

Byte *k* of a 128-byte beat is ``data[8k+7:8k]``. No burst crosses a 512-byte
boundary, so a burst is one to four beats. ``ARID`` is a tag from 0 to 127, and a
tag is never reused before the last beat of its burst has arrived. Read data of
different IDs may interleave at beat granularity and may return in any order.
``m_axi_rready`` is held high after initialization, except while the
engine's own error reports back up after a burst of error responses.
``m_axi_bready`` is high whenever a write response is due. All writes use
``AWID`` 0, so write responses return in issue order. Write data of a burst
may be presented before, with or after its address. The engine keeps at most
128 reads outstanding. A response other than OKAY is handled as section 9 states.

2.3 Transmit stream
-------------------

The transmit stream carries one Ethernet frame per packet, from the destination
MAC address to the last ICRC byte, without FCS. The signals are listed in the
following table.

========================  =====  =========  =====================================
Signal                    Width  Direction  Description
========================  =====  =========  =====================================
``m_axis_tx_tvalid``      1      out        Beat valid
``m_axis_tx_tready``      1      in         MAC ready
``m_axis_tx_tdata``       1024   out        Frame bytes, byte 0 in bits 7:0
``m_axis_tx_tkeep``       128    out        Valid bytes
``m_axis_tx_tlast``       1      out        Last beat of the frame
========================  =====  =========  =====================================

``tkeep`` is all ones on every beat but the last, and contiguous from lane 0 on
the last. Once a frame has started, ``tvalid`` stays high until its last beat,
so the MAC never sees an underrun. Frames follow each other with no idle cycle
when ``tready`` stays high.

2.4 Receive stream
------------------

The receive stream carries frames from the MAC with the FCS removed. The
signals are listed in the following table.

========================  =====  =========  =========================================
Signal                    Width  Direction  Description
========================  =====  =========  =========================================
``s_axis_rx_tvalid``      1      in         Beat valid
``s_axis_rx_tready``      1      out        Engine ready
``s_axis_rx_tdata``       1024   in         Frame bytes, byte 0 in bits 7:0
``s_axis_rx_tkeep``       128    in         Valid bytes, rules as for transmit
``s_axis_rx_tlast``       1      in         Last beat of the frame
``s_axis_rx_tuser``       1      in         MAC error, sampled with ``tlast``
========================  =====  =========  =========================================

The engine takes a beat in every cycle except for short stalls of its RX
buffer write, and never holds ``tready`` low for a per-QP condition, a full
completion queue, a transmit resource or a lack of RX buffer room for a
request. Outside reset and a fatal error, ``tready`` stays low for at most 4
consecutive cycles while ``tvalid`` is high (``DN_RX_STALL_MAX``), so the MAC
must be able to hold 4 beats beyond its own latency. The one exception is a
response frame that finds its reserved cells taken by earlier responses. Its
first beat is the last beat the engine took, and the wait ends when
reliability has placed enough of those responses (section 10.4).

3. Reset and initialization
===========================

``rst`` is sampled on the rising edge of ``clk`` and must be held for at least
two cycles. There is one clock domain, so a reset always resets the whole
engine, and the host memory and its interconnect are expected to be reset with
it. While ``rst`` is high every ``valid`` and ``ready`` output is low.

After ``rst`` falls the engine clears its RAM-resident tables and free lists.
This takes at most 2,048 cycles (``DN_INIT_CYCLES``), after which
``STATUS.INIT_DONE`` reads 1. Until then no port accepts a transfer: the
register port holds ``awready``, ``wready`` and ``arready`` low, the receive
stream holds ``tready`` low, and no host memory request or frame is issued. A
register access presented during initialization is held and is accepted in the
first cycle after initialization ends. In that first cycle every port behaves
as in normal operation.

After reset every register holds the reset value given in section 4, every QP
is in RESET and not created, every CQ and SRQ is destroyed, every counter is
zero and the engine is disabled (``CTRL.ENABLE`` = 0). A reset in mid-traffic
discards all work in flight without writing to host memory after ``rst`` rises.
Frames that were partly sent are cut without ``tlast``, and the MAC must drop
them. The register master and the MAC's transmit side must be reset with the
engine.

4. Registers
============

The register map occupies 12 KB of the 1 MB register space. Registers are 32
bits wide. The registers are listed in the following table (RW read-write, RO
read-only, WO write-only, which reads as zero).

=========  ======================  ====  ============  ===================================================
Offset     Name                    Type  Reset         Description
=========  ======================  ====  ============  ===================================================
0x00000    ``ID``                  RO    0x444E0100    Block identifier and version
0x00004    ``CTRL``                RW    0             Bit 0 ``ENABLE``: engine sends and receives
0x00008    ``STATUS``              RO    0             Bit 0 ``INIT_DONE``, bit 1 ``FATAL``
0x00010    ``QPC_BASE_LO``         RW    0             QP context table base, bits 31:0 (128-byte aligned)
0x00014    ``QPC_BASE_HI``         RW    0             QP context table base, bits 63:32
0x00018    ``MPT_BASE_LO``         RW    0             Memory key table base, bits 31:0 (32-byte aligned)
0x0001C    ``MPT_BASE_HI``         RW    0             Memory key table base, bits 63:32
0x00020    ``MTT_BASE_LO``         RW    0             Translation table base, bits 31:0 (128-byte aligned)
0x00024    ``MTT_BASE_HI``         RW    0             Translation table base, bits 63:32
0x00028    ``RRE_BASE_LO``         RW    0             Responder resource ring base, bits 31:0 (128-byte aligned)
0x0002C    ``RRE_BASE_HI``         RW    0             Responder resource ring base, bits 63:32
0x00030    ``EQ_BASE_LO``          RW    0             Event queue base, bits 31:0 (16-byte aligned)
0x00034    ``EQ_BASE_HI``          RW    0             Event queue base, bits 63:32
0x00038    ``EQ_CTRL``             RW    0             Bits 3:0 log2 entries, bits 9:4 vector, bit 16 enable
0x0003C    ``EQ_CI``               RW    0             Event queue consumer index, bits 15:0
0x00040    ``MAC_LO``              RW    0             Local MAC address, first four octets, first in bits 7:0
0x00044    ``MAC_HI``              RW    0             Local MAC address, last two octets in bits 15:0
0x00048    ``IPV4``                RW    0             Local IPv4 address, first octet in bits 7:0
0x00050    ``IPV6_0`` to ``_3``    RW    0             Local IPv6 address, 16 octets, first in bits 7:0
0x00060    ``CLASS_WEIGHT`` 0-7    RW    4096          Class *c* at 0x60 + 4c: DRR quantum in bytes, 16 bits
0x00080    ``RESP_SHARE``          RW    128           Response class share of the link in 1/256, 8 bits
0x00084    ``QP_CELL_CAP``         RW    176           Per-QP cap on shared payload cells, 10 bits
0x00088    ``PASS_LIMIT``          RW    4             Admission passes allowed, 8 bits
0x0008C    ``ACK_REQ_INTV``        RW    16            Requester sets AckReq every this many packets, 8 bits
0x00090    ``TIMER_TICK``          RW    1024          Cycles per timer tick, 16 bits
0x00094    ``ACK_COALESCE``        RW    8             Responder ACKs at least every this many packets, 8 bits
0x0009C    ``STAGE_LIMIT``         RW    1024          Staging limit of the active classes in 64-byte units, 16 bits
0x000A0    ``CLASS_LIMIT`` 0-7     RW    192           Class *c* at 0xA0 + 4c: staging limit in cells, 10 bits
0x00100    ``CMD_ARG0`` to ``5``   RW    0             Command arguments at 0x100 + 4n
0x00118    ``CMD_OP``              WO                  Writing bits 3:0 starts a command
0x0011C    ``CMD_STATUS``          RO    0             Bit 0 busy, bits 15:8 status of the last command
0x00200    ``COUNTER`` 0-15        RO    0             Counter *n* at 0x200 + 4n (section 4.3)
0x01000    ``DB_SQ``               WO                  Send queue doorbell
0x01004    ``DB_RQ``               WO                  Receive queue doorbell
0x01008    ``DB_SRQ``              WO                  Shared receive queue doorbell
0x0100C    ``DB_CQ``               WO                  CQ consumer index
0x01010    ``DB_CQ_ARM``           WO                  CQ consumer index and arm
0x02000    ``VECTOR`` 0-63         RW    0             Interrupt vector table (section 4.4)
=========  ======================  ====  ============  ===================================================

Bits outside a register's fields read as zero and ignore writes.
Configuration registers may be written at any time, and a new value applies
from the next packet that uses it. The table bases, the local addresses and
``TIMER_TICK`` must be written before ``CTRL.ENABLE`` is set.

4.1 Doorbells
-------------

A doorbell is one 32-bit write that carries the queue number in bits 13:0 and
the new producer index in bits 31:16. The index is absolute, modulo 2^16, and
counts WQEs posted since the queue was created. A later doorbell for the same
queue replaces the index of an earlier one that has not yet been acted on,
which is how doorbells are coalesced. Software must write indices that never
move backwards and never run more than the ring size ahead of the engine's
consumer index. For ``DB_SRQ`` the queue number is the SRQ number. For
``DB_CQ`` the queue number is the CQ number and bits 31:16 are the new consumer
index. ``DB_CQ_ARM`` also arms the CQ for one interrupt, for any completion or,
with bit 14 set, only for a solicited receive completion or an error. An
arming is used up when the CQE that fires its interrupt is written. A second
arming before that only sets whether the CQ waits for a solicited completion,
and an arming after that CQE, even before its interrupt message has left, arms
the CQ for a further interrupt.

4.2 Commands
------------

Commands create, change and destroy the objects the engine caches. Software
writes the arguments, then writes the operation to ``CMD_OP``. ``CMD_STATUS``
reads busy until the command has taken effect in every unit, then shows its
status. A ``QP_MODIFY`` to ERROR takes effect once the engine has queued the
QP's flush (section 8.5), which can take longer while many QPs fail at once.
A write to ``CMD_OP`` while busy is ignored. The commands are listed in
the following table.

====  ==================  ============================================================
Op    Command             Arguments
====  ==================  ============================================================
1     ``QP_CREATE``       ARG0 QPN. Loads the whole 128-byte context line from the
                          QP table and resets the QP's SQ and RQ producer indices to 0
2     ``QP_MODIFY``       ARG0 QPN, ARG1 bits 2:0 new state, bit 8 set SQ PSN from
                          ARG2, bit 9 set expected PSN from ARG3. Reloads the
                          connection segment from the QP table
3     ``QP_DESTROY``      ARG0 QPN. Writes back the engine's segments and forgets the QP
4     ``KEY_INVALIDATE``  ARG0 key index (key bits 31:8). Drops the cached key and
                          the cached translations of the table positions the key
                          uses, or every cached translation when the key is not
                          cached
5     ``CQ_CREATE``       ARG0 CQN, ARG1 and ARG2 ring base (64-byte aligned), ARG3
                          bits 3:0 log2 entries, bits 9:4 vector, bits 23:16
                          moderation count, ARG4 bits 15:0 moderation time in ticks
6     ``CQ_DESTROY``      ARG0 CQN
7     ``SRQ_CREATE``      ARG0 SRQN, ARG1 and ARG2 ring base (64-byte aligned), ARG3
                          bits 3:0 log2 entries, and resets the SRQ producer index to 0
8     ``SRQ_DESTROY``     ARG0 SRQN
====  ==================  ============================================================

The status codes are 0 success, 1 unknown operation, 2 bad argument (a number
out of range, an object that does not exist, or an object that already exists
for its create command), 3 host memory error while loading, 4 busy. A create
that ends with status 2 or 3 changes nothing. The producer indices keep their
values, and a ``QP_CREATE`` whose load meets a host memory error leaves the QP
uncreated and writes no event. Busy is given to a ``QP_DESTROY`` of a QP whose
context is still in use by a packet or WQE in flight, and software repeats the
command. A QP state change that section 8.1 does not allow gives status 2 and
leaves the QP unchanged.
A ``QP_MODIFY`` whose reload of the connection segment meets a host memory
error gives status 3. Its new state is still written, so a move to RTS fetches
the WQEs rung before it, but the connection segment and the PSNs of bits 8 and
9 keep their old values. The error then moves the QP to ERROR (section 9.2).

The PSN bits of ``QP_MODIFY`` are taken only on the changes of section 8.1
that allow them. Bit 9 is accepted only from INIT to RTR, and it sets
``EPSN`` to ARG3 and ``ACK_PSN`` to one below it. Bit 8 is accepted only from
RTR to RTS, and it sets ``SQ_PSN``, ``UNA_PSN`` and ``RD_RESP_PSN`` to ARG2. A
``QP_MODIFY`` that sets either bit on any other change, including one that
keeps the state, completes with status 2 and leaves the QP unchanged. The
fields a bit sets are at rest during the command, because a QP in INIT
neither sends nor receives and a QP in RTR does not send, so requests that
arrive at a QP in RTR during the command are kept.

4.3 Counters
------------

Counters are 32-bit, wrap at 2^32, and are cleared only by reset. They are
listed in the following table.

=====  =========================  ==============================================
Index  Name                       Counts
=====  =========================  ==============================================
0      ``TX_FRAMES``              Frames sent
1      ``RX_FRAMES``              Frames received, including dropped ones
2      ``RX_ICRC_DROP``           Frames dropped for a bad ICRC
3      ``RX_MAC_DROP``            Frames dropped for a MAC error
4      ``RX_NONROCE_DROP``        Frames dropped as not RoCEv2 on UDP port 4791
5      ``RX_QP_DROP``             Frames dropped for a QP not in RTR or RTS
6      ``RX_PARK_DROP``           Requests dropped for lack of RX room or of a
                                  duplicate answer slot (rule R15)
7      ``RX_DUP``                 Duplicate requests answered again
8      ``RX_SEQ_NAK``             Sequence-error NAKs sent
9      ``RNR_NAK_SENT``           RNR NAKs sent
10     ``RETRANSMIT``             Rewinds (go-back-N restarts), the resend after
                                  an RNR delay included
11     ``TIMEOUT``                Retransmission timer expiries
12     ``CQ_OVERFLOW``            Completions dropped on a full CQ
13     ``CQE``                    CQEs written
14     ``INTERRUPT``              Interrupt messages sent
15     ``DMA_ERROR``              Host memory error responses
=====  =========================  ==============================================

4.4 Interrupt vector table
--------------------------

The vector table has 64 entries of 16 bytes at 0x02000 + 16v. Each entry is a
message address (two words, 4-byte aligned), a 32-bit message value and a
control word whose bit 0 masks the vector. The control word keeps bits 31:1 as
written, and they have no effect. An interrupt message is a 4-byte host
write of the value to the address. A masked vector sends nothing, and the
interrupt is lost.

5. Host memory formats
======================

The host structures are listed in the following table. The formats are fixed,
and every reserved field must be written as zero.

==========================  ==============================  ======  =================
Structure                   Location                        Entry   Count
==========================  ==============================  ======  =================
QP context                  ``QPC_BASE`` + 128 QPN          128     16,384
Send WQE                    SQ base + 128 index             128     2^n, n up to 15
Receive WQE                 RQ or SRQ base + 64 index       64      2^n, n up to 15
CQE                         CQ base + 64 index              64      2^n, n up to 15
Responder resource entry    ``RRE_BASE`` + 512 QPN + 32 i   32      16 per QP
Memory key entry (MPT)      ``MPT_BASE`` + 32 key index     32      2^20
Translation entry (MTT)     ``MTT_BASE`` + 8 entry index    8       2^32
Event queue entry           ``EQ_BASE`` + 16 index          16      2^n, n up to 15
==========================  ==============================  ======  =================

5.1 QP context
--------------

The 128-byte QP context line has a connection segment (bytes 0 to 63), which
software owns, and the requester segment (bytes 64 to 95) and responder segment
(bytes 96 to 127), which the engine owns. Software writes the whole line before
``QP_CREATE``, including the initial PSNs, and afterwards changes the
connection segment only in host memory followed by ``QP_MODIFY``. The engine
writes back only bytes 64 to 127, with byte strobes, when it evicts or
destroys the QP. The connection segment is listed in the following table.

=========  ====================  =========================================================
Bits       Field                 Meaning
=========  ====================  =========================================================
63:0       ``SQ_BASE``           SQ ring address, 128-byte aligned, bits 3:0 hold log2 entries
127:64     ``RQ_BASE``           RQ ring address, 64-byte aligned, bits 67:64 hold log2 entries
255:128    ``DIP``               Destination IP, network order, IPv4 in bytes 16 to 19
303:256    ``DMAC``              Destination MAC, network order
319:304    ``UDP_SPORT``         UDP source port
343:320    ``DQPN``              Destination QPN
351:344    ``FLAGS``             Bit 0 IPv6, 1 remote write, 2 remote read, 3 remote
                                 atomic, 4 uses SRQ, 5 rate limited
354:352    ``PMTU``              Path MTU: 3 = 1,024, 4 = 2,048, 5 = 4,096 bytes
362:360    ``CLASS``             Traffic class 0 to 7
367:364    ``PREFETCH``          WQEs fetched ahead, 1 to 15 (0 means 1)
375:368    ``TCLASS``            IPv4 TOS or IPv6 traffic class byte
383:376    ``HOP_LIMIT``         IPv4 TTL or IPv6 hop limit
399:384    ``PKEY``              Partition key
409:400    ``SCQN``              Send CQ number
425:416    ``RCQN``              Receive CQ number
439:432    ``SRQN``              SRQ number when bit 4 of ``FLAGS`` is set
442:440    ``RETRY_CNT``         Transport retries, 0 to 7
446:444    ``RNR_RETRY``         RNR retries, 7 means unlimited
452:448    ``TIMEOUT``           Retransmit timeout of 2^TIMEOUT timer ticks, 0 disables.
                                 2^TIMEOUT x ``TIMER_TICK`` must be at least 256
                                 cycles, or the retries run out before a resend leaves
460:456    ``MIN_RNR``           RNR delay code sent in RNR NAKs
467:464    ``MAX_RD_ATOM``       READ and atomic requests outstanding, 0 means 1
479:472    ``SLOT_BUDGET``       WQE buffer slots this QP may hold, 0 means 1
495:480    ``PD``                Protection domain
511:496    ``RATE``              Rate limit in 64-byte units per timer tick, 0 unlimited
=========  ====================  =========================================================

The requester and responder segments are listed in the following table, with
bit positions counted from byte 64. Software initializes them before
``QP_CREATE``, normally to zero except the PSNs and ``STATE``, and may read
them after ``QP_DESTROY``. ``RETRY_LEFT`` and ``RNR_LEFT`` are taken from the
line at every context load, and reloaded from ``RETRY_CNT`` and ``RNR_RETRY``
when a WQE is sent on a QP with nothing unacknowledged and whenever
``UNA_PSN`` advances.

=========  ====================  =========================================================
Bits       Field                 Meaning
=========  ====================  =========================================================
23:0       ``SQ_PSN``            Next new PSN to send
26:24      ``RETRY_LEFT``        Transport retries left
30:28      ``RNR_LEFT``          RNR retries left
55:32      ``UNA_PSN``           Oldest unacknowledged PSN
63:56      ``RD_OUTST``          READ and atomic requests outstanding
79:64      ``SQ_FETCH``          Next SQ index to fetch
95:80      ``SQ_RETIRE``         Next SQ index to complete (SQ consumer index)
119:96     ``RD_RESP_PSN``       Expected READ response PSN
127:120    ``REQ_FLAGS``         Requester flags, engine private
159:128    ``TOKENS``            Rate limiter tokens, engine private
175:160    ``SQ_SEND``           Next SQ index to send
279:256    ``EPSN``              Expected request PSN
282:280    ``STATE``             QP state (section 8.1)
311:288    ``MSN``               Message sequence number
315:312    ``RRE_HEAD``          Responder resource ring head
319:316    ``RRE_TAIL``          Responder resource ring tail
335:320    ``RCV_WQE``           Receive WQE index of the message in progress
343:336    ``RESP_FLAGS``        Responder flags, engine private
351:344    ``ACK_CNT``           Packets since the last ACK
375:352    ``ACK_PSN``           PSN of the last ACK sent
415:384    ``RCV_OFFSET``        Byte offset within the current receive WQE
479:416    ``WR_VA``             Address of the next byte of the current WRITE
511:480    ``WR_RKEY``           rkey of the current WRITE
=========  ====================  =========================================================

5.2 Send WQE
------------

A send WQE is 128 bytes. Its fields are listed in the following table.

=========  ==============  ===============================================================
Bits       Field           Meaning
=========  ==============  ===============================================================
7:0        ``OP``          0 SEND, 1 SEND with immediate, 2 WRITE, 3 WRITE with
                           immediate, 4 READ, 5 compare and swap, 6 fetch and add
15:8       ``FLAGS``       Bit 0 signaled, bit 1 fence, bit 2 solicited event
23:16      ``NUM_SGE``     Number of SGEs, 0 to 4
63:32      ``IMM``         Immediate data, sent big-endian as ImmDt
127:64     ``RADDR``       Remote virtual address
159:128    ``RKEY``        Remote key
255:192    ``CMP``         Compare value of compare and swap
319:256    ``SWAP_ADD``    Swap value, or the value to add
511:320    reserved
639:512    ``SGE0``        First SGE
1023:640   ``SGE1-3``      Further SGEs at 128-bit steps
=========  ==============  ===============================================================

An SGE is 16 bytes: a 64-bit local address (bits 63:0), a 32-bit length (bits
95:64) and a 32-bit lkey (bits 127:96). The lkey of an SGE of length 0 is not
checked. The message length is the sum of the SGE
lengths and may be 0 to 2^31 bytes. A READ places the response data into its
SGEs. An atomic has one SGE of 8 bytes, which receives the original remote
value, and ``RADDR`` must be 8-byte aligned. An unsignaled WQE that completes
successfully writes no CQE, while an unsuccessful one always does.

5.3 Receive WQE
---------------

A receive WQE is 64 bytes holding four SGEs in the format above. An SGE with
length 0 ends the list. A SEND is placed into the SGEs in order.

5.4 CQE
-------

A CQE is 64 bytes. Its fields are listed in the following table.

=========  ==============  ===============================================================
Bits       Field           Meaning
=========  ==============  ===============================================================
23:0       ``QPN``         Local QP number
39:32      ``OPCODE``      Send completions: the WQE ``OP``. Receive completions: 0x80
                           SEND, 0x81 SEND with immediate, 0x82 WRITE with immediate
47:40      ``STATUS``      Completion status (section 9.2)
63:48      ``WQE_IDX``     Queue index of the completed WQE (SQ, RQ or SRQ index)
71:64      ``FLAGS``       Bit 0 send queue, bit 1 immediate valid, bit 2 SRQ
127:96     ``BYTE_LEN``    Bytes received (receive) or message length (READ), 0 in
                           other send completions
159:128    ``IMM``         Immediate data, host order
199:192    ``SRQN``        SRQ number when bit 2 of ``FLAGS`` is set
511        ``PHASE``       1 on the first pass through the ring, inverted each wrap
=========  ==============  ===============================================================

A CQE is written as one 64-byte write with every byte strobed, and its
reserved bits are zero. A CQE names its WQE by queue index, never by contents, so software keeps its own
table of work request identifiers. The ring must be zeroed before
``CQ_CREATE``. Software finds new CQEs by the phase bit and returns them with
``DB_CQ``.

5.5 Memory key entry and translation entry
------------------------------------------

A key is 32 bits: bits 31:8 are the MPT index and bits 7:0 a tag that must match
the entry's ``KEY_TAG``. The lkey and the rkey of a region are the same key. The
32-byte MPT entry is listed in the following table.

=========  ==============  ===============================================================
Bits       Field           Meaning
=========  ==============  ===============================================================
63:0       ``BASE_VA``     Virtual address of the first byte
127:64     ``LENGTH``      Region length in bytes
135:128    ``KEY_TAG``     Tag the key must carry
143:136    ``ACCESS``      Bit 0 local write, 1 remote read, 2 remote write, 3 remote
                           atomic, 7 valid
144        ``PAGE_2M``     Pages are 2 MB when set, 4 KB when clear
175:160    ``PD``          Protection domain
223:192    ``MTT_BASE``    Index of the region's first translation entry
=========  ==============  ===============================================================

Translation entry *i* of a region maps its page *i*, counted from the page that
contains ``BASE_VA``. An entry is the page's physical address with bit 0 set as
valid. A local access needs the valid bit, a matching tag and PD, the range
inside the region, and local write access for data the engine writes. A remote
access also needs the remote right. Changing an entry in host memory requires
``KEY_INVALIDATE`` before the change is seen. The one exception is a
translation entry whose valid bit was clear, which may be written valid for a
new region without a command.

5.6 Responder resource entry
----------------------------

Each QP has a ring of 16 responder resource entries of 32 bytes, which the
engine owns. An entry holds one READ or atomic request (type, PSN, address,
rkey, length) and an atomic's original value, so a duplicate atomic is answered
from the ring and never executed twice. Software allocates the ring and never
reads or writes it.

5.7 Event queue entry
---------------------

An event queue entry is 16 bytes: bits 7:0 event type (1 CQ error, 2 QP error,
3 fatal error), bits 15:8 a syndrome (the CQE status for a QP error), bits 55:32
the QP or CQ number, and bit 127 the phase bit with the same rule as the CQE. An
event is followed by an interrupt message on the ``EQ_CTRL`` vector. A QP error
event carries the status of the error that moved the QP to ERROR: 4 for
``QP_MODIFY``, the CQE status of the row of section 9.1 for an error found by
the responder, and that of section 9.2 otherwise. Events wait while the event
queue is full, and none is written over an entry that ``EQ_CI`` has not
passed.

6. Wire formats
===============

Every frame is Ethernet II without VLAN, then IPv4 (20 bytes, no options) or
IPv6 (40 bytes, no extension headers), then UDP with destination port 4791,
then the transport headers, the payload, 0 to 3 pad bytes and the 4-byte ICRC.
The header layouts and opcodes follow scapy's RoCE layers (``BTH``, ``AETH``)
and, where those lack a header, the InfiniBand dissector of Wireshark (RETH,
ImmDt, AtomicETH, AtomicAckETH). The header sizes are listed in the following
table.

==================  =====  =============================================================
Header              Bytes  Fields
==================  =====  =============================================================
BTH                 12     opcode 8, solicited 1, migreq 1, pad count 2, version 4,
                           P_Key 16, FECN 1, BECN 1, reserved 6, destination QP 24,
                           AckReq 1, reserved 7, PSN 24
RETH                16     virtual address 64, rkey 32, DMA length 32
AETH                4      syndrome 8, MSN 24
ImmDt               4      immediate data 32
AtomicETH           28     virtual address 64, rkey 32, swap or add 64, compare 64
AtomicAckETH        8      original remote data 64
==================  =====  =============================================================

The engine sends the following field values. Ethernet source is ``MAC``,
destination is ``DMAC``. IPv4 has version 4, IHL 5, TOS ``TCLASS``,
identification 0, DF set, TTL ``HOP_LIMIT``, protocol 17 and a correct header
checksum. IPv6 has traffic class ``TCLASS``, flow label 0, next header 17 and
hop limit ``HOP_LIMIT``. UDP has source port ``UDP_SPORT`` and checksum 0. BTH
has migreq 1, version 0, FECN and BECN 0, P_Key ``PKEY`` and destination QP
``DQPN``. The pad count makes the payload a multiple of 4 bytes, and pad bytes
are zero. ACK syndromes carry credit code 0x1F (no end-to-end credit). The
ICRC is the CRC-32 of the RoCEv2 annex over the frame from the IP header to
the last pad byte, with 64 bits of ones prepended and the IPv4 TOS, TTL and
checksum, the IPv6 traffic class, flow label and hop limit, the UDP checksum
and the BTH reserved byte after P_Key (with FECN and BECN) replaced by ones. It
is sent least significant byte first, as the FCS is.

6.1 Opcodes
-----------

The engine sends and accepts the RC opcodes listed in the following table. Any
other opcode is an invalid request (section 9).

===============  ======================  ========================================
Opcode           Name                    Headers after BTH
===============  ======================  ========================================
0x00 to 0x02     SEND first, middle,     none
                 last
0x03             SEND last with imm      ImmDt
0x04             SEND only               none
0x05             SEND only with imm      ImmDt
0x06             WRITE first             RETH
0x07, 0x08       WRITE middle, last      none
0x09             WRITE last with imm     ImmDt
0x0A             WRITE only              RETH
0x0B             WRITE only with imm     RETH, ImmDt
0x0C             READ request            RETH
0x0D             READ response first     AETH
0x0E             READ response middle    none
0x0F             READ response last      AETH
0x10             READ response only      AETH
0x11             ACK                     AETH
0x12             Atomic ACK              AETH, AtomicAckETH
0x13             Compare and swap        AtomicETH
0x14             Fetch and add           AtomicETH
===============  ======================  ========================================

6.2 AETH syndromes
------------------

The syndrome's top three bits are 000 for an ACK, 001 for an RNR NAK (low five
bits the delay code) and 011 for a NAK, whose low five bits are 0 PSN sequence
error, 1 invalid request, 2 remote access error and 3 remote operational error.
The MSN counts the messages the responder has completed, modulo 2^24.

7. Transmit operation
=====================

7.1 Posting and fetching
------------------------

A QP's send queue is served in RTS, and in ERROR (where every WQE is flushed).
After ``DB_SQ`` the engine fetches WQEs from ``SQ_FETCH`` up to the producer
index, at most ``PREFETCH`` ahead and within ``SLOT_BUDGET`` slots of the
512-slot WQE buffer. Each WQE holds its slot until it completes, except that
while a class runs short of slots a QP that has sent its WQEs and only waits
for responses gives its slots back. It keeps the index and first PSN of its
oldest unfinished WQE, and its WQEs are fetched again when an acknowledgement,
a NAK, a timeout or an error needs them. Each class keeps 8 slots of its own
and may hold at most 384, so QPs of one class that wait on a dead peer cannot
stop the other classes. WQEs of one QP execute, are sent
and complete in post order.

7.2 Segmentation
----------------

A message is cut into packets of the path MTU, the last one shorter. A message
of 0 bytes is one packet with no payload. Each packet takes the next PSN, and a
READ request takes as many PSNs as its response has packets, so the next
request's PSN follows the READ's last response PSN. An atomic takes one PSN.
The requester sets AckReq on the last packet of every message and on every
``ACK_REQ_INTV`` packets. Immediate data travels on the last packet of the
message. The solicited bit is set on the last packet of a SEND whose WQE asks
for a solicited event, and never on a WRITE with immediate.

7.3 Readiness and fences
------------------------

Before a WQE's first packet is sent, the lkey of every SGE of nonzero length
is checked for the PD, range and access over the SGE's whole length, and the
local buffer of a READ or atomic needs local write. An SGE of length 0 is not
checked. A WQE that fails the check sends nothing. A READ or atomic also waits
for a free READ/atomic credit (``MAX_RD_ATOM``). A
fenced WQE waits until every earlier READ and atomic of its QP has completed.
None of these waits holds up another QP.

7.4 Scheduling
--------------

Requester classes 0 to 7 share the link by deficit round robin on frame bytes,
each class adding ``CLASS_WEIGHT`` bytes a round. Within a class, QPs with a
packet ready are served round robin, one packet each. The response class is
served first whenever it has a packet and has used less than ``RESP_SHARE``/256
of the recent link bytes. Each QP stages at most ``QP_CELL_CAP`` cells of the
shared payload pool and each class at most its ``CLASS_LIMIT``.

Packets are staged ahead of the link so that every backlogged class has a
packet ready when its turn comes. Each class counts its staged-ahead bytes,
which are the frame bytes of its packets that are planned, being read or ready
and not yet sent. A packet being planned counts 4,160 bytes until its size is
known. Among the classes with a QP waiting to be staged, the one with the
fewest staged-ahead bytes per unit of ``CLASS_WEIGHT`` is staged next, so each
backlogged class holds a depth in proportion to its weight and is refilled as
fast as the link drains it. A class is active while it has a QP waiting or
staged-ahead bytes. A class stages while its bytes are below its part of
``STAGE_LIMIT`` × 64 bytes, in proportion to its weight among the active
classes, or while the bytes of all classes together are below that limit,
so a class that uses little of its part leaves the rest to the others. The
default of 64 KB covers the bandwidth-delay product of line rate at a
400-cycle host (about 39 KB), so each class's part covers its weighted part
of it. A QP may have several packets staged at once, within
``QP_CELL_CAP``. A cell is held about 540 cycles from its grant to its
release at a 400-cycle host, so one QP of 4,096-byte-MTU WRITEs at 78 frame
bytes a cycle holds about 162 cells. The default cap of 176 cells (44 KB) is
that figure rounded up to whole packets of 16 cells, and it is below the
default ``CLASS_LIMIT`` of 192 cells. ``QP_CELL_CAP`` and ``CLASS_LIMIT`` must be at least 20 cells, the most one
packet takes. A QP at its cap uses only its class's
cells and the shared pool, so the reserved cells of the response class stay
free. A class whose QPs all wait (for a cold key, a fence, READ
credit or a rate limiter) stages nothing and stops being active once its
staged packets are sent. A packet whose key check waits for a host read is
not counted while it waits.

7.5 Rate limiters
-----------------

When ``FLAGS`` bit 5 is set and ``RATE`` is non-zero, a QP gains ``RATE`` × 64
bytes of tokens every timer tick, up to 16 times that, and sends a packet only
while its token count is positive. A QP that has run out of tokens waits on a
wake wheel of the limiter's own and sends again once its count is positive.
Because that wheel holds nothing else, a rate wake never waits behind a
retransmit deadline or an RNR delay. The limiter is left out of the build with
``RATE_LIMIT_EN`` = 0, and ``FLAGS`` bit 5 is then ignored.

8. Reliability and completion
=============================

8.1 QP states
-------------

The QP states are RESET (0), INIT (1), RTR (2), RTS (3) and ERROR (6). The
allowed ``QP_MODIFY`` changes are RESET to INIT, INIT to RTR, RTR to RTS, and
any state to ERROR or RESET. A ``QP_MODIFY`` that names the QP's present state
is allowed as well, without the PSN bits, and only reloads the connection
segment. Every other change, and a new state that is not one of the five,
completes with status 2 and changes nothing. A new expected PSN is taken only
with the change from INIT to RTR, and a new SQ PSN only with the change from
RTR to RTS (section 4.2). A QP receives requests in RTR and RTS, and sends in
RTS. Send doorbells rung for a QP that is not in RTS are kept, and its WQEs are
fetched when it enters RTS, or flushed when it enters ERROR. A frame for a QP
in RESET or INIT, or not created, is dropped and counted. A QP in ERROR
receives nothing and sends nothing new, and flushes every WQE. Packets that
were already staged when it entered ERROR may still be sent, and so may the
answers that section 8.5 keeps.

8.2 Responder
-------------

The responder classifies each request against ``EPSN``. A request with the
expected PSN is new and is executed. A request with a PSN up to 2^23 behind
``EPSN`` is a duplicate: a SEND or WRITE is acknowledged again and not placed
again, a READ is answered again from its ring entry, and an atomic is answered
with its stored original value (rule R15 gives the one case in which a
duplicate READ or atomic is dropped instead). A request ahead of ``EPSN`` is out of sequence:
the first one sends a sequence-error NAK carrying ``EPSN``, and it and every
later one is dropped until the expected PSN arrives.

A SEND or WRITE with immediate that starts a message takes the next receive WQE
of the RQ, or of the SRQ when the QP uses one. If the queue is empty the
responder sends an RNR NAK with ``MIN_RNR`` and leaves ``EPSN`` unchanged. The
responder sends an ACK for the last packet of every message whose packet had
AckReq set, for any packet with AckReq set, and at least every
``ACK_COALESCE`` new packets. An ACK covers only packets whose placement writes
have been issued, which means that their write addresses have been accepted
at the host memory port. An ACK is never sent ahead of an earlier READ response of
the same QP.

The RQ and SRQ consumer indices are kept on chip for every queue, beside the
producer indices, so receive WQEs are taken in queue order and an SRQ WQE is
never held for one QP.

Receive completions are written in receive post order after the data they
cover is in host memory. A WRITE with immediate consumes a receive WQE and
writes a receive completion with opcode 0x82 and ``BYTE_LEN`` the message
length.

8.3 Requester
-------------

An ACK with PSN *p* acknowledges every packet up to *p*. It completes every
SEND and WRITE whose last PSN it covers, in post order. A READ or atomic
completes only on its own response, after the response data is in host memory.
An ACK beyond an unfinished READ or atomic is an implied NAK and restarts from
that READ's next expected response PSN.

A sequence-error NAK, a retransmit timeout, or a READ response beyond the
expected PSN restarts sending at the NAKed PSN, or at the older of the oldest
unacknowledged PSN and the expected READ response PSN. Sending resumes mid
message at that PSN without refetching earlier payload. A QP whose slots were
given back (section 7.1) fetches its WQEs again first and then resumes in the
same way, so no packet below ``UNA_PSN`` goes out again. Packets it had staged
but not sent when it gave its slots back are sent as usual. A QP
restarts once per loss, and then ignores out-of-sequence responses and NAKs
until ``UNA_PSN`` reaches the highest PSN sent before the restart (rule R5),
while its timer stays armed. An ACK that arrives during a restart and
acknowledges PSNs the restart has not yet resent moves the send point past
them. Packets staged before an ACK that covers them may still be sent until
the scheduler has taken the new ``UNA_PSN``, and a packet already in the
builder is always sent. The responder acknowledges them as duplicates.

Each restart that does not follow progress costs one of ``RETRY_CNT`` retries,
and any ACK that moves ``UNA_PSN`` forward refills them. An RNR NAK pauses the
QP for 2^code timer ticks, costs one of ``RNR_RETRY`` retries (7 is unlimited)
and then resends from the NAKed PSN. Exhausted retries complete the oldest WQE
with status 10 (transport retry exceeded) or 11 (RNR retry exceeded), and the
QP goes to ERROR.

The retransmit timer of a QP runs while it has unacknowledged packets and
expires 2^``TIMEOUT`` ticks after the last progress. The RNR delay uses a
second timer wheel, so a short wake is never held behind a long retransmit
deadline. Rate limiter wakes use the limiter's own wheel (section 7.5).

8.4 Completion queues
---------------------

CQEs are written in order per CQ, with phase bits as section 5.4 states. A send
completion is written only after the write responses of all host writes it
covers have returned. An interrupt message is sent when the CQ is armed and
either the moderation count of CQEs has been written since the last interrupt
or the moderation time has passed since the first of them, and only after that
CQE's write response. Arming covers one interrupt. The moderation time is checked by a sweep
that visits one CQ at least every 16 cycles, so its interrupt may come up to
one timer tick plus 16,384 cycles after the time has passed. A CQE that finds
the CQ full
(producer index minus ``DB_CQ`` index equal to the ring size) is dropped and
counted, the CQ goes into error and stays there until destroyed, and a CQ error
event is written. Later CQEs to a CQ in error are dropped and counted in
``CQ_OVERFLOW`` as well.

8.5 Errors and flush
--------------------

When a QP goes to ERROR, by an error in section 9 or by ``QP_MODIFY``, the
engine writes, in post order, the error CQE of the WQE that failed, if any,
and a flush CQE (status 4) for every other outstanding send WQE up to the SQ
producer index, and for every posted receive WQE up to the RQ producer index,
including WQEs posted after the error. A receive WQE taken by a message that
the engine has acknowledged is not flushed, and completes with its own status.
A message counts as acknowledged once the ACK, NAK, READ response or atomic
acknowledge that covers it has left the engine. At the error the engine can
drop the QP's READ responses and atomic acknowledges that it has not begun to
stage, together with an ACK that would follow them, and then flushes the
receive WQEs that only those answers would acknowledge. It can instead send
those answers after the error, and then every receive WQE that they
acknowledge completes with its own status. It always sends them when a
receive WQE that they acknowledge has already completed. The engine also
writes a QP error event, which can be written before or after the QP's CQEs.
Other QPs keep running at full rate.

8.6 Protocol rules
------------------

The following rules complete sections 8.2 and 8.3. They were decided while the
protocol was model-checked, and the protocol model document gives the cases
behind them.

Requester rules
~~~~~~~~~~~~~~~

R1. PSNs are compared as signed differences modulo 2^24. The span from the
oldest PSN that any packet in flight may carry to the highest PSN sent must
stay below 2^23. 

R2. The cumulative part of a sequence NAK, an RNR NAK or an implied NAK is
applied first (it retires what it covers), and the rewind then goes to the
oldest unacknowledged PSN. This is always the NAKed PSN or the expected
READ-response PSN, whichever is older.

R3. An ACK, NAK or response whose PSN is older than una is a duplicate and is
ignored. One for a PSN at or beyond the highest PSN sent is an error.

R4. An ACK whose PSN is at or beyond the send pointer moves the send pointer
to ack+1 (the new una), so acknowledged packets are not sent again.

R5. A rewind records the highest PSN sent. Until una reaches that PSN,
out-of-sequence responses, sequence NAKs (repeated or not) and implied NAKs
are ignored. The timer stays armed and a timeout rewinds again.

R6. A rewind (sequence NAK, implied NAK, out-of-sequence response or timeout)
costs one retry. The retry and RNR retry counts are reloaded whenever una
advances. Exhausting either moves the QP to ERROR, and the remaining WQEs are
flushed in post order.

R7. An RNR NAK is acted on unless the QP is already paused for RNR, and the
filter of R5 does not apply to it. Otherwise an RNR repeated after the pause
would be ignored and turned into timeouts. An RNR NAK whose cumulative part
stops at an unfinished READ or atomic is handled as an implied NAK only. The
pause also starts recovery as in R5.

R8. A READ response or atomic acknowledge is in sequence when its PSN is una,
or when it is the first response of a READ or atomic and every PSN between una
and it belongs to a SEND or WRITE, which it then acknowledges. Any other
response beyond una is out of sequence.

R9. A READ rewound in its middle is re-requested with the PSN of the first
missing response and the remaining length.

R10. A new READ or atomic is sent only while fewer unretired READ and atomic
WQEs precede it than the responder has ring entries. Resending a READ or
atomic already sent needs no further credit.

R11. The retransmit timer restarts with every packet sent. A packet counts as
sent when it is handed to the builder, so the timer may expire before the
frame reaches the MAC. A response that
moves una in the same cycle as a timer expiry cancels that expiry.

Responder rules
~~~~~~~~~~~~~~~

R12. The responder sends one sequence NAK per sequence error. The flag is
cleared by the expected PSN. An RNR NAK sets the same flag, so the packets
behind the refused SEND are dropped without a second NAK.

R13. RNR is decided on the first packet of a SEND and leaves the expected PSN
unchanged. Middle and last packets use the receive WQE that the first took.

R14. The coalesced ACK or NAK is sent only when no READ or atomic response of
the QP is pending. An ACK carries the expected PSN minus one at the time it is
sent, a NAK the expected PSN. A pending NAK becomes an ACK when the expected
PSN arrives, and an in-order READ or atomic clears it. A duplicate READ or atomic has its response pending from the
moment the responder takes it, so an ACK or NAK that is still pending then
waits until the duplicate has been answered.

R15. A duplicate SEND or WRITE is answered with an ACK unless a NAK is
pending. A duplicate READ or atomic is answered from the ring entry holding
its PSN, from that PSN to the end of the entry. A duplicate that matches no
entry (the entry was reused) is dropped silently, since R10 guarantees that
the requester has already retired it. A duplicate READ or atomic that arrives
while four duplicate answers of the engine still wait for response staging is
dropped without an answer and counted in ``RX_PARK_DROP``. The requester's
retransmit timer sends it again, and an ACK or NAK of its QP is not held for
it (R14).

R22. A new request that is refused for RX room (section 10.4) is dropped
before any state change. Every such drop at the expected PSN sends an RNR NAK
for that PSN with ``MIN_RNR`` and sets the flag of R12, so the requests behind
it are dropped without a sequence NAK, and a resend that is refused again
draws a NAK of its own instead of waiting for the retransmit timer. Like every
NAK it leaves only after the requests committed before it are placed. An RNR
NAK is used because a requester still recovering from an earlier loss ignores
a sequence NAK (R5) but acts on an RNR NAK (R7). Each NAK that the requester
acts on costs one RNR retry, and the count is reloaded when una advances (R6).
The NAK acknowledges every request placed before it, so refusals spread over a
QP's messages never exhaust the count. Only the same PSN refused more than
``RNR_RETRY`` times with nothing of its QP acknowledged in between can, which
needs the buffer to stay full of other QPs' requests at each of that many
resends, and ``RNR_RETRY`` of 7 rules it out. Recovery by the retransmit timer
would instead spend transport retries, whose count has no unlimited value. Two
copies of the expected PSN refused within one RNR delay each draw a NAK, and
the requester ignores one that reaches it while it is paused (R7). A refused
duplicate is answered as if it had been stored (R15).

9. Errors
=========

9.1 Received frames
-------------------

Every error on a received frame is handled as listed in the following table.
"Dropped" means the frame has no effect other than the counter.

================================================  =============================================
Condition                                         Result
================================================  =============================================
MAC error (``tuser``)                             Dropped, ``RX_MAC_DROP``
Not IPv4 or IPv6, not UDP port 4791, BTH version  Dropped, ``RX_NONROCE_DROP``
not 0, or shorter than its headers
Bad ICRC                                          Dropped, ``RX_ICRC_DROP``
QP not created or not in RTR, RTS                 Dropped, ``RX_QP_DROP``
Request without RX room                           Dropped, ``RX_PARK_DROP``, RNR NAK (rule R22)
Request out of sequence                           First one NAK PSN sequence error, all dropped
Duplicate request                                 Answered again, ``RX_DUP``
Duplicate READ or atomic while four duplicate     Dropped, ``RX_DUP`` and ``RX_PARK_DROP``
answers wait                                      (rule R15)
Receive queue empty                               RNR NAK, ``EPSN`` unchanged
Invalid opcode or opcode order, WRITE or READ     NAK invalid request, QP to ERROR, CQE 7 on
longer than 2^31                                  the receive WQE if one was taken
SEND longer than its receive WQE                  NAK invalid request, QP to ERROR, CQE 1 on
                                                  the receive WQE
rkey, PD, range or access fails, or the QP's      NAK remote access error, QP to ERROR, CQE 8
remote write, read or atomic enable is clear      on the receive WQE if one was taken
lkey, PD, range or access of a SEND's receive     NAK remote access error, QP to ERROR, CQE 3
WQE fails                                         on the receive WQE
Host memory error while placing                   NAK remote operational error, QP to ERROR,
                                                  CQE 6 on the receive WQE if one was taken
Response with unexpected PSN                      Ignored, or implied NAK (section 8.3)
================================================  =============================================

A request that breaks several rows is answered by the check that is made
first. The commit stage checks the opcode, the opcode order and the length
against 2^31, placement then checks the QP's remote enables, for a SEND the
length against its receive WQE, and then the keys piece by piece in address
order. A host memory error ends the request where it occurs.

An invalid opcode, an opcode out of order and a length over 2^31 are judged
only at the expected PSN. Such a request ahead of it is out of sequence, and
one behind it is a duplicate (section 8.2), so an unknown opcode there is
acknowledged again as a SEND or WRITE would be.

9.2 Completion status
---------------------

Errors found on the requester complete the WQE with one of the statuses listed
in the following table, and move the QP to ERROR.

======  ==============================  ===================================================
Status  Name                            Cause
======  ==============================  ===================================================
0       Success
1       Local length error              SGE lengths do not fit the message, or a READ's
                                        responses carry more or fewer bytes than it
2       Local QP operation error        Unknown ``OP`` or more than 4 SGEs
3       Local protection error          lkey, PD, range or access check fails
4       Flushed                         QP in ERROR
5       Bad response                    Response opcode not expected for the WQE and
                                        PSN it answers
6       Local access error              Host memory error on a local buffer
7       Remote invalid request          NAK invalid request
8       Remote access error             NAK remote access error
9       Remote operation error          NAK remote operational error
10      Transport retry exceeded        Retries exhausted
11      RNR retry exceeded              RNR retries exhausted
12      Fatal error                     Host memory error on a global table
======  ==============================  ===================================================

A READ response or atomic acknowledge at the PSN that its WQE expects next is
checked against that WQE. An atomic acknowledge for a READ, a READ response
for an atomic, and a READ response whose opcode does not fit its PSN's place
in the READ give status 5. A READ response before the READ's last PSN that
does not carry one PMTU, and a last response that does not end the message
exactly, give status 1. The response is not written in either case. A READ
resent from its middle is answered from a FIRST or ONLY response at that
PSN (rule R9).

A host memory error response on a QP's context fill or write-back, WQE fetch,
payload read or CQE write moves that QP to ERROR, and its QP error event
carries syndrome 6. The load of a ``QP_CREATE`` is the exception of section
4.2. After an error on a write-back the engine keeps the line it could not
write and loads the QP from that copy, never from the stale one in the QP
table, until the line is back on chip or the QP is destroyed. A send WQE whose
fetch is answered with an error response was never read, so its CQE carries
status 4 and ``OPCODE`` 0. When the failed payload read is a READ response's,
a NAK remote operational error at that response's PSN is sent in its place,
and no later response packet of that READ is sent. An error while placing
received data or a READ response is handled by the rules of section 9.1 and
the local access error above.

An error on a global table (any MPT or MTT fill, whether or not several QPs
share the key, an event queue entry or an interrupt message) is fatal.
``STATUS.FATAL`` is set and stays set until reset, and one fatal event is
written if the event queue still works. The engine then stops. The receive
stream holds ``tready`` low, and no host memory request is started other than
the completion engine's CQE, event and interrupt writes. Transfers already started complete, and the
register port stays open. A key or translation lookup that misses after the
error is answered as a host memory error, so a WQE whose lkey check meets it
completes with status 12. Packets already staged may still be sent, and other
WQEs in flight may be left without a completion. Requests received before the
stop may be answered with a NAK remote operational error. Software must reset the
engine to recover.

10. Ordering
============

This section states the outcome wherever requests can meet on one address or
resource, and says where the order is free.

10.1 Register port
------------------

Register writes take effect in acceptance order. A doorbell written after a
command's status reads not busy sees the command's result. Two doorbells to
one queue leave the later index. A doorbell and a ``QP_CREATE`` of the same QP
issued together have no defined order, so software must wait for the command.
A read of a counter that changes in the same cycle returns the old or the new
value.

10.2 Send queue
---------------

WQEs of one QP are sent and completed in post order. A WRITE followed by a READ
on one QP sees the WRITE's data at the remote side. A WQE after a fenced WQE
waits for it. A send completion follows every host write of the WQE (READ
data, atomic result). Between QPs the order of packets on the wire and of
completions is free, subject to section 7.4.

10.3 Remote memory
------------------

Requests of one QP are placed in PSN order. A READ or atomic executes only
after every earlier WRITE of its QP has reached host memory. Atomics from any
QPs to the same 8 bytes execute one at a time in commit order, each reading the
previous one's result. This holds for an atomic that waits behind earlier
requests of its QP as well. Requests committed after such an atomic never take
the last of the responder's 16 placement lanes, so the requests it waits
behind always find a lane. WRITEs of different QPs to the same bytes land in a
free order. A receive completion follows the data it covers, and an interrupt
follows its CQE.

10.4 Receive path
-----------------

The receive stream never waits on one QP's condition or on RX buffer room for
a request. The RX buffer holds 256 cells of 512 bytes, and a frame takes
whole cells. Response packets have 16 reserved cells, 8 cells carry refused
requests to the commit stage, and the other 232 cells (118,784 bytes, about
1,370 cycles of 4,096-byte WRITEs at line rate) are shared by the requests of
every QP without a per-QP cap. A request that has been committed is never
dropped. A committed SEND or WRITE waits only for its key checks, its receive
WQE and its host writes, each of which ends after at most two host reads, so
a QP holds many cells only for a short time (for example about 43 KB while its
first SEND at line rate reads its receive WQE, or about 51 KB while a WRITE
stream waits for a cold key and its translation).

The rkey of every WRITE, READ and atomic request is touched in the key cache
as soon as the request's headers are parsed, before its ICRC is checked and
before its QP's context is looked up. A touch starts the fill of the key entry
and of the translation entries of the request's first address, so the key
check made at placement finds them cached. A touch changes nothing but the
contents of the key and translation caches. A request of a QP that is not in
RTR or RTS, a frame with a bad ICRC, a request refused or dropped for room and
a duplicate change no QP state, counter, answer or completion through their
touch, and every request is decided by the key check at placement, which
checks the PD and the access rights. That check is made page by page as the request is
placed, so a request that meets ``KEY_INVALIDATE`` between its pages is placed
in part before its NAK. A touch is a hint that the engine may
drop at any time, so no result depends on it.

The lkey of the first SGE of a SEND or WRITE WQE is touched in the same way
when the WQE is fetched, unless the prefetcher's previous touch named the same
key and 64 KB window of addresses. The lkey check made when the WQE is staged
then finds the key and its translation cached. The receive parser's touches and
the WQE prefetcher's wait in queues of their own, which the key cache takes in
turn and only in cycles in which no lookup asks. Together the touches hold at
most four of the key cache's miss entries and never one of the last two that
are free. Neither the receive stream nor the WQE fetch ever waits for a touch,
and a touch that finds its queue full is dropped. A QP whose SENDs each carry
a new lkey is therefore not held to one SEND per key fill (figures in the
microarchitecture, section 9.4).

The touch shortens the wait of a WRITE whose context, key and translation are
all cold from about 1,170 cycles (a context load, then a key fill and a
translation fill, at a 400-cycle host) to about 770, because the fills overlap
the context load. The request cells are still sized for the whole 1,170
cycles, in which one QP's stream of 4,096-byte WRITEs at line rate brings
about 199 cells (102 KB) of the 232, so one QP's stream still fits when its
touch is dropped.

At up to one response every two cycles, requester reliability places a READ
response or atomic acknowledgement and releases its cells within 108 cycles of
its first beat at the receive port when its QP context, lkey and translation
are cached. When the lkey and its translation must be loaded from a host with
a 400-cycle read latency, the bound is 924 cycles, and 1,740 cycles when the
check must also wait for a free miss entry of the key cache (derivation in the
microarchitecture, section 10.3). Each of these bounds grows by the cycles in
which the MAC holds tvalid low within the response's frame. A response that
waits for its lkey or translation holds back only the later responses of its
own QP, which are placed in PSN order.

A request frame whose first beat finds fewer free cells than its own length
plus the 16 reserved and 8 refusal cells is refused for room. Its first cell,
which holds its headers, is stored in a refusal cell, the rest of its beats
are taken and discarded, and its ICRC is checked over the whole frame as for
any other frame. The refused request is parked like a stored one (below) and
is dropped at the commit stage before any state change, with the RNR NAK of
rule R22 when it carries the expected PSN. A refused duplicate or
out-of-sequence request is handled and counted as if it had been stored,
because its answer needs no payload. A request that finds every refusal cell
in use is dropped at once. Each refused request that is dropped, at once or at
the commit stage, is counted once in ``RX_PARK_DROP``.

A response frame may take any free cell and is never dropped for room. A
response that finds fewer free cells than its length waits at the receive
stream, with ``tready`` low, until reliability frees cells of earlier
responses. Reliability's placement waits only on host memory (its lkey checks
and its data writes), never on a request or on the transmit side, so the wait
lasts at most as long as reliability takes to place 16 cells of responses.
That is 64 host write beats behind one key and translation fill, about 850
cycles at a 400-cycle host whose write channel takes a beat every cycle.
Because requests always leave the 16 reserved cells free, the wait happens
only when responses themselves arrive faster than they are placed.

Before the commit stage a packet waits for its QP's context in the park list.
The list has an entry for each of the 256 RX cells, and a stored or refused
packet takes the entry of its first cell, which it holds until after its
commit. The park list therefore never refuses a packet, and one QP may hold
any number of its entries. Each packet's context lookup is made on its own,
and the packets of one QP are handed to the commit stage in arrival order.
Context lookups and the handover go round robin over the entries, so a lookup
that is retried never holds up the others, and a packet that waits for its
context holds back only the later packets of its own QP.

10.5 Context and commands
-------------------------

A ``QP_MODIFY`` applies to packets built after the command completes, and
packets staged before it may use either value. ``KEY_INVALIDATE`` applies to
checks made after it completes. A ``QP_DESTROY`` of a QP that still has work
in flight is undefined, so software moves the QP to ERROR and waits for its
flush CQEs first.

10.6 Context sets
-----------------

The engine keeps the contexts of the QPs it works on in a cache of 256 sets of
four ways, selected by QPN bits 7:0, and 16 overflow entries that every set
shares. A QP holds its entry for as long as it has send WQEs in flight (a long
hold), and for the life of each packet it receives and each response it sends
(a short hold). Contexts are shared by QPs of one set by the following rules.

* At most three ways of a set are held long. A further long hold takes an
  overflow entry, and at most 13 of the 16 overflow entries are held long.
* Any context load that its set cannot place takes an overflow entry, so a
  short hold waits only while all four ways of its set and all 16 overflow
  entries are held. At least the fourth way and three overflow entries are
  then held short.
* A long hold that finds neither a way nor an overflow entry that it may hold
  long marks the set as contended. Until that QP has its entry, no other QP
  of the set starts a long hold, so QPs of a crowded set start sending in
  turn and none waits for good.
* A loaded context is kept for the QP that asked for it until the QP uses it,
  for at most 2,048 cycles.

With all 16 QPs of each of two engines in one set, the isolation targets of
section 12 are met.

10.7 Progress between two engines
---------------------------------

Two engines joined by a link form a cycle: each transmit stream ends in the
other engine's receive stream, and a committed READ or atomic waits for its
response to leave on its own engine's transmit stream. The reservations
alone keep that cycle moving, and no timer or bounded wait is needed for it:

1. A receive stream never waits for room for a request (section 10.4). It
   stalls only for its buffer write, at most 4 cycles, or for a response whose
   reserved cells are still held by earlier responses, which reliability frees
   using host memory alone.
2. Each engine's transmit stream therefore drains into its peer without
   depending on the peer's requests, and the payload cells and context pins of
   the frames it sends are released.
3. A READ or atomic response is staged from payload cells, host read tags and
   a link share that the response class keeps for itself (section 7.4), so by
   step 2 it is built and sent whatever the requests of either engine hold.
4. A committed request then ends after host memory operations and, for a READ
   or atomic, the sending of its response, so its RX cells are freed and the
   later requests of its QP follow it through the placement lanes.
5. A parked packet whose context load waits for a way pinned by staging gets
   it when that packet is sent, which step 2 ensures.

11. Build options
=================

Three top-level parameters leave features out. Each shipped combination has its
own file list in ``rtl/``. The options are listed in the following table.

==================  =======  ==============================================================
Parameter           Default  Effect when 0
==================  =======  ==============================================================
``ATOMIC_EN``       1        Atomic requests are answered with NAK invalid request, and an
                             atomic WQE completes with status 2
``SRQ_EN``          1        ``SRQ_CREATE`` gives status 1, and ``FLAGS`` bit 4 is ignored
``RATE_LIMIT_EN``   1        ``FLAGS`` bit 5 is ignored
==================  =======  ==============================================================

12. Performance
===============

The engine is specified to meet the figures listed in the following table,
measured at the top level by the tests named in the project README, with the
MAC taking frames at line rate, 78.125 bytes a cycle on average. A share
is within 3% of its own weight, so a class weighted 1 of 8 takes 12.5 ±0.375
percent of the bytes. The isolation latency is the nearest-rank 99th
percentile of 100 SENDs under load, against the median of 40 idle SENDs.

==========================================  ==============================================
Target                                      Figure
==========================================  ==============================================
Line rate, 4,096-byte-MTU WRITEs over 64    At least 78 frame bytes per cycle over 100,000
QPs, 400-cycle host latency                 cycles
Isolation across classes, 15 QPs of 1 MiB   Small QP's 99th percentile doorbell-to-first-
WRITEs in class 0, one QP of 64-byte SENDs  frame-byte latency within 1.5 times idle,
in class 1                                  throughput at least 95% of line rate
Isolation within one class, same load in    Within 2 times idle
one class
Weighted shares 4:2:1:1, all backlogged     Byte shares within 3% of the weights over
                                            200,000 cycles
==========================================  ==============================================
