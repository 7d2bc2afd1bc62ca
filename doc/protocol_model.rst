==========================================
Dulnain-RNIC Reliable-Connection Models
==========================================

1 Models
========

The reliable-connection protocol and the requester pipeline are model-checked
in Murphi before the reliability RTL is written. There are two models in
``dv/murphi``. The message model (``dn_rc_msg.m``) holds one requester and one
responder joined by a link that drops, reorders and duplicates packets. The
pipeline model (``dn_req_pipe.m``) holds the requester of one QP cycle by
cycle, from the WQE slots to the wire, and the reliability unit that reads the
protocol state and writes it back through the scheduler.

Both models are checked by ``make model``. It generates each verifier with
rumur on one thread, compiles it with ``-O2 -mcx16`` into ``build/murphi``,
runs it with a limit of 300 s, and fails when a model reports an error, a
deadlock or a violated liveness property, runs past the limit, or ends
without the ``No error found`` line. ``make model`` runs outside CI.

Deadlock detection is set to states with no enabled rule. Every model also has
a liveness property (from every reachable state, a state in which every WQE
has completed, successfully or by flush, is reachable), which finds livelock
and a QP that waits with its timer disarmed.

2 Message model
===============

2.1 Contents
------------

The requester posts two WQEs, each chosen from seven shapes (SEND of one or
two packets, WRITE of one or two packets, READ of one or two response packets,
and FETCH_ADD), so the model starts from 49 start states. It keeps the oldest
unacknowledged PSN (una), the send pointer, the highest PSN sent, the recovery
state, the RNR pause, the retry and RNR retry counters and the retire pointer.
It sends the packet at the send pointer, retires WQEs in post order, and
handles coalesced ACKs, sequence-error NAKs, RNR NAKs, READ responses, atomic
acknowledges, the retransmit timer and the RNR delay. A READ that is rewound
in its middle is re-requested from the first missing response PSN with the
remaining length.

The responder keeps the expected PSN, the one-NAK-per-error flag, one
coalesced ACK or NAK slot, the receive queue (posted and used counts, with a
rule for software posting), the responder resource ring with its pending
responses, and the atomic's target value. It commits a request only at the
expected PSN, answers a duplicate SEND or WRITE with an ACK, and answers a
duplicate READ or atomic from the ring entry that holds its PSN.

A committed request is placed at once, except that the first request of a
run may be placed by a later rule. No ACK, NAK or response leaves while it is
not yet placed. The receive cap is one committed request that is not yet
placed, so a new request that arrives meanwhile is dropped and sends an RNR
NAK (rule R22). The first request may itself be a resend after a fault, so a
cap drop also meets a recovery in progress. A request at the expected PSN may
also be refused for RX room, since the buffer can be full of other QPs'
requests, and is then dropped with the same RNR NAK. Outside a recovery such
a refusal does what a cap drop does, so the model refuses for room only a
request that arrives while the requester recovers from a fault. A refused
duplicate, or a refused request beyond the expected PSN, is handled as if it
had been stored, so it needs no rule of its own. Neither kind of refusal is a
fault, and they share one budget.

The link is one FIFO in each direction. Drops, duplicates, reorders and early
timeouts are faults, and each run may inject at most the fault budget of them.
A timeout is due (not a fault) when nothing is in flight anywhere and the
requester has nothing left that it may send. The PSN is four bits, starting at
14, so every run wraps through zero.

A message that the receiving state does not expect stops the check with an
error. Examples are a response for a PSN never sent, a READ response for a
PSN of a SEND, a READ request that is new at the responder but starts
mid-message, a SEND middle packet without a receive WQE, and a duplicate READ
whose length does not end where its ring entry ends.

2.2 Sizes
---------

The following table gives the sizes that ``make model`` checks.

=====================================  ======================================
Parameter                              Value
=====================================  ======================================
PSN space                              16 (4 bits), first PSN 14
WQEs per run                           2, every pair of the 7 shapes
Packets per message                    1 or 2
Link capacity                          2 packets in each direction
Responder resource ring                1 entry, READ and atomic credit 1
Retry count                            1
RNR retry count                        1
Fault budget                           3 per run
Receive cap                            1 committed request not yet placed
Requests placed late                   The first of a run
Cap drops and room refusals            1 per run, either kind
=====================================  ======================================

2.3 Checks
----------

The following table lists what the message model checks.

========================================  ====================================================
Property                                  How it is checked
========================================  ====================================================
In-order, exactly-once delivery           The responder's execution record must match the
                                          WQE and offset carried by every committed packet.
Exactly-once completion in post order     The retire pointer only moves forward, and a WQE
                                          completes only after the responder executed it.
READ data                                 Every READ response must carry the WQE and offset of
                                          its PSN, and a READ completes only with all its data.
Atomic executed once                      A second execution of one atomic is an error, the
                                          target value counts the executions, and the result
                                          returned must equal the value before the atomic.
Once-per-loss rewind                      Every rewind must be paid for by a distinct fault.
Refusals cost no retry                    A cap drop or room refusal is not a fault, so the
                                          rewind check shows that it never costs a retry. An
                                          RNR NAK sent for a refusal may find the RNR retries
                                          spent only after a fault.
PSN window                                No compared PSN pair is half the PSN space apart.
Send pointer                              una, send pointer and highest PSN sent stay ordered.
Deadlock and livelock                     No state without an enabled rule, and completion
                                          reachable from every state.
========================================  ====================================================

Each corner case of the review list is reached in the checked state space.
This was shown by replacing the corresponding statement by an error, one at a
time, which the checker then reported. The cases were a rewind across the PSN
wrap, a sequence NAK inside a retransmitted message, an implied NAK, a
duplicate atomic answered from the ring, retry exhaustion, RNR retry
exhaustion and an ACK that passes the send pointer.

3 Pipeline model
================

3.1 Contents
------------

The pipeline model is one rule per clock cycle for the requester of one QP,
with the environment's choices of the cycle as rule parameters (which payload
read returns, whether a response is taken, whether the timer expires and
whether a WQE fetch completes). The responder and the link run as separate
rules, since they are not clocked with the requester. The model holds the
following tables and registers.

===============================  ============================================================
Unit                             State
===============================  ============================================================
WQE prefetcher and buffer        Next WQE to fetch, WQE slots (valid, WQE, retired)
Scheduler                        Send pointer, generation, staging rest bit, staged packet
                                 queue (PSN, slot, offset, cell, landed)
Payload buffer                   Cells (busy, identity of the payload written)
Host DMA                         Read tags (generation, cell, slot, WQE, offset)
Builder                          Input register, highest PSN sent
Requester reliability            una, retire pointer, recovery state, retry count, ERROR
Reliability to scheduler         Rewind command register, una copy (both registered)
Responder                        Expected PSN, NAK flag, coalesced ACK or NAK slot
===============================  ============================================================

Each cycle is evaluated in a fixed order, from registered inputs. The builder
sends the packet it took in the previous cycle (header fields from the WQE
slot, payload from the cell, and it frees the cell) or, when empty, takes the
head staged packet if that packet's read has landed. A returning read of the
current generation writes its cell and marks its packet landed, and one of an
older generation is dropped. The scheduler then either restarts staging (on a
rewind command, or when the send pointer is behind the una copy) or stages one
packet, taking a cell and a read tag at once, and rests for one cycle after
staging. A retired slot that nothing refers to is freed and can be fetched
into from the next cycle. Reliability last takes one response or the timer
expiry, and writes its registered outputs.

Only the stalls that the architecture states are modelled. The builder takes
one packet every two cycles and stalls on transmit backpressure, the scheduler
stages one packet every two cycles, staging stalls on a missing WQE, cell, tag
or staged-queue entry, and a restart waits for old-generation reads as given
in section 5. No bypass is modelled.

3.2 Sizes
---------

The following table gives the sizes that ``make model`` checks. The posted
work is two WRITEs of one or two packets each, in all four combinations.

=====================================  ======================================
Parameter                              Value
=====================================  ======================================
PSN space                              16 (4 bits), first PSN 14
WQEs per run                           2 WRITEs of 1 or 2 packets
WQE slots                              1
Payload cells                          2 (one per packet)
Read tags                              2
Staged packets per QP                  2
Generation                             1 bit
Link capacity                          2 packets in each direction
Retry count                            1
Fault budget                           3 per run
=====================================  ======================================

3.3 Checks
----------

The pipeline model checks the message model's delivery, completion,
once-per-loss and liveness properties in the same way. In addition it checks
the following properties of the pipeline.

========================================  ====================================================
Property                                  How it is checked
========================================  ====================================================
Header and payload of every frame         The builder's WQE slot must hold the WQE of the
                                          frame's PSN, and the cell the payload of that PSN.
Slot ownership                            The builder never reads a free WQE slot, and a
                                          retired WQE still holds its slot.
Generation                                A read of the current generation always finds its
                                          staged packet, and no two staged packets share a cell.
Cell conservation                         Busy cells equal the staged packets plus the
                                          builder's packet, and no cell is freed twice.
Staging order                             Staged packets run up to the send pointer in PSN
                                          order.
========================================  ====================================================

The late-ACK case of the review list is reached. An ACK passes the send
pointer, including with packets staged or in the builder, and a retired slot
is held while a staged packet or read still refers to it.

4 Results
=========

The following table gives the results measured by ``make model`` on one core
(the verifiers are generated with one thread).

=================  =============  ==============  ========  ========
Model              States         Rules fired     Time      Result
=================  =============  ==============  ========  ========
``dn_rc_msg``      7,206,145      27,479,317      226 s     No error
``dn_req_pipe``    187,080        878,821         15 s      No error
=================  =============  ==============  ========  ========

The message model includes the receive cap and the room refusals of rule
R22. Without the room refusals it had 4,209,544 states and ran in 129 s, and
without the cap 2,337,801 states in 62 s. On a machine whose load average was
near 80 on eight cores the same run needed 497 s, past the 300 s limit of
``make model``.

Larger sizes were also run once, from copies with edited constants, outside
``make model``. They are listed in the following table.

=================  ==============================================  =============  ========  ========
Model              Change                                          States         Time      Result
=================  ==============================================  =============  ========  ========
``dn_rc_msg``      Ring 2, retry count 2                           3,332,319      88 s      No error
``dn_rc_msg``      Two cap drops or room refusals a run            11,738,282     364 s     No error
``dn_req_pipe``    3 cells, 3 tags, 3 staged packets               227,665        15 s      No error
``dn_req_pipe``    3 WQEs, 1 slot, fault budget 2                  152,184        10 s      No error
``dn_req_pipe``    3 WQEs, 2 slots, fault budget 2                 about 9.8 M    600 s     Stopped
=================  ==============================================  =============  ========  ========

The run with two slots explored about 9.8 million states without an error in
about 400 s, but its liveness pass did not finish within 600 s. It is not a
result, and two-slot interleavings (a second WQE staged while the first
retires) are not covered.

The sensitivity of the checks was measured by changing one rule of a model
at a time. Each change in the following table was reported by the checker
(message model at the sizes of section 2.2, pipeline model at those of
section 3.2).

=====================================================  ====================================================
Change                                                 Reported as
=====================================================  ====================================================
No send pointer skip on a late ACK (message)           Send pointer invariant
No once-per-loss filter (message)                      Retry spent without a fault
Recovery ends at the first progress (message)          Retry spent without a fault
Duplicate atomic executed again                        Atomic value invariant
ACK sent ahead of a pending READ response              Retry spent without a fault
RNR NAK advances the expected PSN                      Response for a PSN never sent
No implied NAK                                         READ completed without its data
Timer disarmed during recovery                         Deadlock
No READ and atomic credit                              Retry spent without a fault
A NAK for every out-of-sequence packet                 Retry spent without a fault
No send pointer skip (pipeline)                        Liveness violated
Slot freed while still referred to                     Builder read a free WQE slot
Restart not waiting for old-generation reads           Read of the current generation has no packet
Restart without a new generation                       Read of the current generation has no packet
=====================================================  ====================================================

5 Rules decided while writing the models
========================================

The architecture (sections 5 to 7) left several rules open or stated them
loosely. The rules decided while writing the models are carried by the
interface specification, section 8.6 (R1 to R15 and R22), and by the microarchitecture,
section 7 (R16 to R21), under the same numbers, and the RTL and the
transaction-level model both follow them.

6 Counterexamples and directed tests
====================================

Each counterexample below showed a fault in a rule of the architecture. The
model now holds the fixed rule, and each case must become a directed
two-instance test. They are given as stimulus, expected result, and what the
unfixed rule produced.

CE-1. One lost READ response rewinds the QP twice (message model).

* Stimulus: post a one-packet WRITE (PSN 14) and a two-packet READ (PSNs 15
  and 0). The responder commits both and sends READ responses 15 and 0, then
  the coalesced ACK, which now carries PSN 0. Drop READ response 15.
* Expected: READ response 0 is out of sequence and rewinds the QP to 14 (one
  retry). The ACK for PSN 0 acknowledges the WRITE and reports an implied NAK
  for the READ, which is ignored because una has not reached the highest PSN
  sent at the rewind. The resent READ completes. One retry is spent.
* Seen: recovery ended when the ACK moved una from 14 to 15, and the implied
  NAK rewound the QP a second time. With a retry count of 1 the QP went to
  ERROR after a single lost packet.
* Fix: rule R5.

CE-2. A late ACK brings an old read's generation round again (pipeline
model, one-bit generation).

* Stimulus: post a two-packet WRITE (PSNs 14 and 15) and a one-packet WRITE.
  Stage PSN 14 and let its read land, then stage PSN 15 and hold its read.
  Send PSN 14, then expire the timer early, so the QP rewinds to 14 (the
  generation advances and PSN 15's cell is freed). Deliver the original ACK
  for PSN 14, which moves una to 15, past the send pointer.
* Expected: the restart at 15 waits until the held read returns and is
  dropped, then restages PSN 15 in the new generation.
* Seen: the restart at 15 brought the generation back to the value of the
  held read, which then landed as a current read. Its cell belonged to no
  staged packet, and had the cell been reused the payload of another packet
  would have been overwritten.
* Fix: rule R18.

CE-3. A response and a timer expiry in the same cycle (pipeline model).

* Stimulus: expire the retransmit timer in the cycle in which reliability
  takes the ACK that acknowledges the last outstanding PSN.
* Expected: no rewind, and no retry spent.
* Seen: the expiry was evaluated on the state before the ACK and rewound the
  QP with nothing outstanding.
* Fix: rule R11.

CE-4. A sequence NAK for a cap drop rewinds the QP twice for one reordered
request (message model, with a trial rule that acted on a sequence NAK that
moves una during a recovery).

* Stimulus: post a one-packet WRITE (PSN 14) and a two-packet SEND (PSNs 15
  and 0), and reorder 14 and 15 on the link. The responder drops 15 as out
  of sequence and sends a sequence NAK for 14, then commits 14, and when 0
  arrives it finds 15 missing and sends a sequence NAK for 15.
* Expected: one rewind for the one reorder.
* Seen: the first NAK rewound the QP to 14, and the second NAK moved una to
  15 and rewound the QP again during the recovery, which the once-per-loss
  check reported. With rule R5 unchanged the second NAK is ignored, but then
  a sequence NAK for a cap drop during a recovery is ignored too and only the
  timer recovers the drop.
* Fix: rule R22 sends an RNR NAK for a cap drop, which rule R7 acts on during
  a recovery without spending a retry.

7 What the models leave out
===========================

The message model leaves out the following. It has one QP and two WQEs. It
has no fences, several SGEs or MTU segmentation. READ data is an identity
(WQE and offset), not memory contents, so a READ of data written by an
earlier WRITE is not checked. A corrupted frame is the same as a dropped one.
The responder may place the first request of a run late and places every
other request at its commit. At most one cap drop or room refusal happens
per run in ``make model``, so a resend refused again, which draws an RNR NAK
of its own, is exercised only by the run with two refusals in section 4, and
a room refusal of the resend that
follows an RNR NAK for an empty receive queue is left out. That refusal can
spend the last RNR retry, as a first run of the model showed. It has no
park list, no access errors and no QP states other than RTS and ERROR. The timers are
nondeterministic, and at most three faults are injected per run. Two atomics
from two QPs to one address (the host-memory ordering of architecture
section 8) are not modelled. They are left to the two-instance test with slow
host writes.

The pipeline model leaves out the following. It has one QP, one WQE slot and
WRITEs only, so READ and atomic requests, their credit and the READ response
path are not in it. Each packet uses one cell and one read. The class and QP
arbiters, admission, the context cache and its pins are not in it. The
responder is an ideal in-order receiver with coalesced ACKs and one NAK per
gap, without RNR.

Two sensitivity changes found nothing, and the reasons are worth knowing. A
slot free that ignores in-flight reads and checks staged packets only passed,
because every read of the current generation belongs to a staged packet and
older ones are dropped. The read condition of R19 is therefore implied, and
is kept only as a safety margin. Removing the once-per-loss filter from the
pipeline model passed too, because its responder sends no READ responses and
one NAK per gap, so a repeated NAK there can only come from a duplicated
packet, which is itself a fault. That rule is checked by the message model.
