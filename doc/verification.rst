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

Full scale, range ends and the random soak
------------------------------------------

These top-level tests run the block at its full size and at the ends of each
setting's range, and a random soak looks for what no directed test names. Each
ends with the harness's final checks: every session's stream reaches the peer
once and in order, resent bytes equal the originals, no user passes its bucket
bound, an aborted frame consumes no sequence space, tshark and zlib's crc32
pass the capture, and every venue response reaches its user.

===================== ==========================================================
Test                  Stimulus and checks
===================== ==========================================================
soak-1 to soak-3      The soak on fixed seeds 1, 2 and 3 (below), six rounds of
                      300 messages each
scale-users           All 16,384 users and their buckets written through the
                      register port over three profiles and 64 sessions, one
                      order from each user, sent again while a full queue
                      turns it away, and a venue response for every user
range-cutoff          CUTOFF 0, 1 ns and 1 ms on an idle session, and a flush
                      10 µs into a 1 ms batch
range-rto             MIN_RTO 10 µs resends a lost segment after 10 to 15 µs.
                      MIN_RTO 1 s sends nothing for 100 µs and recovers by fast
                      retransmit with no RTO expiry
range-timebase        Time-base jumps of ±1,000 s with data in flight and the
                      peer holding its ACKs leave the cutoff within 10 ns of a
                      run without a jump, with no RTO expiry and no resend
range-wscale          Window scale 0 and 14 on both sides, a peer window above
                      64 KiB, and a peer window that narrows to under a quarter
                      while the peer stops reading
range-partitions      Partitions of 128, 64, 32, 16 and four of 4 KiB that fill
                      the 256 KiB, then one of 256 KiB, each sent 25 % past its
                      wrap
range-limits          ORDER_LIMIT 1 and 65,535 with 32- and 256-byte orders, and
                      QUEUE_LIMIT 32 and 0x7FFFF while the peer holds its ACKs
measure-bucket-range  The bucket bound at 1 and 10^7 orders per second with
                      bursts of 1 and 65,535, over 1,000 s of time base by
                      jumps at one order per second
===================== ==========================================================

The soak opens 64 sessions with random MSS, window scale, cutoff, order limit,
RTO floor and delayed-ACK settings, 384 users over three venue profiles, tight
buckets on one user of each session and on one venue, and small receive
buffers on every eighth session. Each round offers a random mix of orders,
session messages and flushes while it draws random faults both ways (drop,
duplicate, reorder, bad checksum, bad FCS), a zero window on one session, a
forward or backward time-base jump, backpressure on both streams and register
traffic beside the data. Each round also takes one of a peer reset, a close and
reopen, a MAC reset or nothing, and the middle round takes a core reset with
orders in flight, after which the whole setup is written again. Random faults
spare the session that is reset or closed, because its lost bytes are never
resent.

You can run more seeds outside CI with ``make soak SEEDS="4 5 6"``. Each seed
runs ten rounds of 400 messages and writes its logs and captures to
``soak-seed<N>`` in the build folder. A seed that fails stays in the suite as a
known issue until it is fixed.

Note that the harness's core clock period is 1,739 ps while the engine's clock
counts 1.7391304 ns a cycle, so a time measured on the engine's clock runs
75 ppm ahead of simulated time. range-cutoff converts its delays to the
engine's clock for that reason.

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

Test plan for parts not built
-----------------------------

When the speculative fast path is built, its tests add: an order for an idle
session while another session sends a 9,000-byte segment, where the frame must
not wait for the line and the stream must carry the order's own bytes; a
speculative order during a burst of 32-byte orders on other sessions, with no
MAC underrun; MSS 88 with 256-byte orders; a reject with a delayed ACK pending;
and an RTO expiry during an unresolved speculative frame.
