Verification
============

The block is verified at three levels. Protocol models check the connection
and retransmission machines before and beside the RTL. The hardest units have
testbenches of their own. A C++ harness runs the whole block against a host
model, a 25GMII PHY model and a venue-gateway TCP peer, and compares what
leaves the block with a transaction-level reference model. Expected values
come from the models and from independent implementations (zlib's crc32 for
every FCS, tshark for the checksums), never from the design.

Protocol models
---------------

``make model`` runs two rumur models. Each must finish within five minutes.
They are not part of CI.

The connection model (``dv/model/bk_con_msg.m``) plays the engine's active
open, data transfer and orderly close against a peer's passive open and close,
over a channel that loses, duplicates and reorders up to three messages. The
sequence space has 8 values and the engine's ISS is 6, so the stream wraps.
Every message that a state does not expect is an error. The model checks that
each byte reaches the peer once and in order, that an acknowledged FIN means
the whole stream arrived, that una never passes snd_max, and that from every
state both ends can still finish (a liveness property, which also rules out
deadlock). It explores about 260,000 states in a few seconds.

The pipeline model (``dv/model/bk_rtx_pipe.m``) follows one session cycle by
cycle through bk_trx's ACK processing, bk_rtx's RTO, bk_sch's grants, rewinds
and resends, bk_tx's reads of the partition, the commit at the last beat and
bk_ing's writes into a 4-byte partition of 2-byte rows. Each cycle chooses
freely whether an ACK is taken, an RTO fires, the host writes, the committed
segment is lost and a new-data frame is preempted. The model checks that a
frame never reads a byte that was overwritten, that rd is never below una, and
that every byte can still be acknowledged.

What the models found or made the writer decide:

============================== ============================================== ==================
Finding                        Rule in the specification                      Test
============================== ============================================== ==================
An aborted frame rolled rd     An abort rolls rd back to the frame's start,   ``make model``
back below an una that an ACK  or to una if an ACK has moved it past that
had moved meanwhile            start.
A peer whose last ACK was lost Segments that match no open session are        listed as a known
stays in LAST-ACK, because a   dropped and counted with no RST, so such a     issue
closed engine session does not peer stays in LAST-ACK until its own retry
answer its FIN with RST        limit. The model answers with RST.
A frame that was resending     The free base includes the start of a frame    ``make test-rtx``
rows was overtaken by bk_ing's still reading the partition (DR-6).
writes once an ACK moved una
============================== ============================================== ==================

Each model was also run with a planted fault to show that its checks can fail:
accepting an out-of-order byte, dropping the RST from a closed engine, and
rewinding one byte past una in the connection model, and leaving the reading
frame out of the free base in the pipeline model. Each was caught.

What the models leave out: more than one session, the window scale and MSS
options, keepalive, NewReno's partial ACKs, the delayed-ACK timer, the prefix
sums and the throttle. The pipeline model moves one byte per beat and does not
model the speculative or early-start frames, which are not built.

Unit testbenches
----------------

Each testbench is self-checking against a model written in the testbench,
runs on a fixed seed from a random initial state with the bound checkers of
``dv/sva`` compiled in, and resets its unit in mid-traffic.

============== ==================== ===============================================
Target         Units                Main checks
============== ==================== ===============================================
test-mac       bk_mac               every FCS against zlib's crc32, byte counts 1 to
                                    8, lengths 64 to 9,058, aborts, lane-4 starts,
                                    error characters, minimum gap, either reset
test-thr       bk_thr               every decision against exact integer arithmetic,
                                    the bucket bound at both ends of the rate and
                                    burst ranges with time-base jumps, forwarding at
                                    every spacing, table access during traffic
test-ingbat    bk_ing, bk_bat       every reject reason, malformed shapes, queue
                                    limits, written-before-visible, generation
                                    changes, every batch-close cause
test-rtx       bk_rtx               range sums, partition and sequence wraps, free
                                    base during resends, RFC 6298 samples and backoff
test-schtx     bk_sch, bk_tx        every header field and both checksums, payload
                                    bytes, window and silly-window rules, rewinds,
                                    resends, probes, preemption, control frames
test-rxptrx    bk_rxp, bk_trx       parsing and checksum errors, the validated ring,
                                    sequence acceptance, duplicate ACKs, NewReno,
                                    delayed ACKs, RST and SYN handling
test-con       bk_con               open with ARP and static next hop, SYN retries,
                                    options, ISS, close from both ends, abort, reset
test-vrx       bk_vrx               reframing at every split, 64 sessions, bad
                                    lengths, rejects and events under backpressure
============== ==================== ===============================================

Top level
---------

``make test-top`` builds the block with its checkers and runs the C++ harness
(``dv/tb``): a host model on both streams and the register port, a 25GMII PHY
model that checks every FCS with zlib's crc32 and writes pcap files, and a
venue-gateway peer written from RFC 9293 that drops, duplicates, reorders and
corrupts segments. A reference model gives admissions, reject reasons, each
session's byte stream and response routing. At the end of each test tshark
reads the capture and must find no checksum error, and retransmissions only
where faults were injected. The tests run in parallel, one process each.

Tests that fail on the design as it stands are named in ``TOP_KNOWN_FAILING``
in ``dv/top.mk`` and in the README's known issues. They run in every CI run,
and their failures are printed but do not fail it.

Deliberate test bugs
--------------------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults drawn
once with shuf across the units, half in control logic, each with its old and
new text and the test that must catch it. ``make mutants`` applies each fault
to a copy of the tree and runs that test. A fault counts as caught only when
the test reports a failure or a checker fires. A build error or a time-out is
not a catch. Rows for bk_csr are not drawn yet, because its only test is the
top-level harness.

Not built yet
-------------

Line and branch coverage, formal proofs and runs of the harness in the team's
simulator are not part of the suite yet.

Fast path and early emission
----------------------------

These top-level tests (``dv/tb/tb_tests_fast.cpp``) cover the three routes from
an order to the line: the staging frame after the verdict, the speculative
staging frame before it, and early header emission. Every engine frame is
logged with its start character, and a frame counts as aborted when its FCS is
the complement of the crc32 that zlib computes. A frame is matched to the
orders whose headers it carries. To run one test, give its name to the harness
binary, for example ``$BUILD/top/obj/Vbk_toe --seed 1 --out $BUILD/top
spec-rejects``. ``make measure-latency`` runs the two latency tests.

=================== ================================================ ==============================================
Test                Stimulus                                         Checks
=================== ================================================ ==============================================
measure-latency-off Single 64-byte orders on an idle session with    Latency from the last beat to the start
measure-latency-on  cutoff 0, speculation off or on, at least 8      character per order and per phase, at most
                    orders in each phase of the decision pair        45 ns off and 32 ns on, no aborted frame
spec-rejects        Speculative admits, then rejects for user rate,  Each reject has its reason and user, no good
                    venue rate, length, disabled user, queue full,   frame carries it, rate rejects end a frame
                    and an abort or close at every second cycle      with a poisoned FCS, SPEC_ABORTS moves by the
                    from 6 before to 30 after the order              aborted frames, the next data frame reuses the
                                                                     aborted sequence number
spec-rto            A lost segment, then a speculative order placed  The stream has no gap, the resend follows the
spec-abort-retx     every 4 ns around the RTO resend, admitted or    speculative frame, and at least one round
                    rejected                                         puts the two side by side
spec-jumbo          A session 0 order at 5% to 99% of session 1's    The order leaves after the long frame in its
                    9,000-byte segment, then 16 more orders on       own frame with its own bytes, no abort
                    session 1
spec-write-blocked  A session 0 order at every second cycle around  Both leave with their own bytes, no abort
                    the deadline of session 1's 1,280-byte batch
spec-delack         A rejected speculative order while the venue's   One aborted frame, the ACK still reaches the
                    data waits for a delayed ACK of 50 us            peer, which retransmits nothing
spec-mss88          256-byte and 32-byte orders at MSS 88            No segment over 88 bytes, no abort
spec-burst          Speculative orders of session 0 inside bursts    No underrun (checker and MAC_TX_UNDERRUN),
                    of 240 32-byte orders on seven sessions          no abort
early-window        Orders under a 2,000 ns cutoff while the         Stream in order, aborted bytes sent again
                    peer's window closes and opens
early-timer-mss     The order that fills the MSS placed at every     An order after the deadline is in a later
early-after-latch   cycle around the deadline, and a late order      segment, one 100 ns before it is in the batch,
                    in half a row at every cycle around it           the batch starts by the deadline plus 100 ns
early-flush         A flush at every cycle from 16 before to 4       One frame for the batch, no duplicate
                    after the deadline
early-cutoff-1ns    Cutoff 1 ns and 1 ms, orders inside and past     Orders inside the cutoff share the batch,
early-cutoff-1ms    the deadline                                     later ones do not, start by the cutoff plus
                                                                     100 ns
=================== ================================================ ==============================================

Each test ends with the harness's final checks and runs tshark on both
captures. In the capture of good frames, the engine's payload bytes that tshark
counts as first transmissions must equal those of the good frames on the line,
so an aborted frame is never counted as data. Every frame in the capture of
aborted frames must have a bad FCS.

The ports show the last ingress beat and the start character, but not the first
beat into the MAC. The latency tests therefore report the total in core and MAC
cycles, and derive the core part by taking off the MAC side of about 5 MAC
cycles that the microarchitecture gives.
