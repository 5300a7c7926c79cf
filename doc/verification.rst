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

Coverage
--------

``make coverage`` runs the unit testbenches and seven top-level tests with
line and branch coverage, merges the data and fails below 90 percent of
either. It also lists every cover statement of ``dv/sva`` with its hits, and
fails when a cover statement is compiled into no run.

The range ends of the specification are cover points of
``dv/sva/bk_toe_cover_sva.sv``, bound to the top:

================ ===============================================================
Cover point      Event
================ ===============================================================
c_mss_88         a data segment of 88 bytes on a session whose MSS is 88
c_mss_9000       a data segment of 9,000 bytes on a session whose MSS is 9,000
c_cutoff_0       an order batched on a session with a cutoff of 0
c_cutoff_1ms     an order batched on a session with a cutoff of 1,000,000 ns
c_wscale_0       a session opened with a receive window scale of 0
c_wscale_14      a session opened with a receive window scale of 14
c_min_rto_10us   a session opened with an RTO floor of 10,000 ns
c_min_rto_1s     a session opened with an RTO floor of 1,000,000,000 ns
c_part_4k        a session opened with a partition of 4 KiB
c_part_256k      a session opened with a partition of 256 KiB
c_msg_32         an order of 32 bytes batched
c_msg_256        an order of 256 bytes batched
================ ===============================================================

Deliberate test bugs
--------------------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults drawn
with shuf across the units, half in control logic, each with its old and new
text and the test that must catch it. ``make mutants`` applies each fault to a
copy of the tree and runs that test. A fault counts as caught only when the
test reports a failure or a checker fires. A build error or a time-out is not
a catch, and a row whose fault does not build leaves the table.

bk_csr has no unit testbench, so its rows run ``make test-csr``, which runs
the top-level tests ``registers`` and ``resets``. Its three rows were drawn
with ``draw.py --seed 33 --count 33 --unit csr test-csr 'rtl/bk_csr*.v'``.
One of them turned an assignment into a comparison and did not build, so it
left the table and row 35 was drawn in its place with seed 34. Rows 32, 33
and 35 are caught.

A fault that survives its test gets a new test, an equivalence proof or a
waiver, and at most two are waived:

=============================== ================================================
Table                           Meaning
=============================== ================================================
``dv/mutants/proofs.tsv``       rows proved equivalent from reset instead of
                                tested, with the module of the proof
``dv/mutants/waivers.tsv``      rows that no test can catch, with the reason
``dv/mutants/open.tsv``         survivors still waiting for a test or a proof
=============================== ================================================

For a proof row, ``make mutants`` synthesizes the faulty copy of the module
and checks it against the original RTL from a reset held for one clock, with
the RAM wrappers compared at their pins. Only an equivalent verdict counts.
The same check on a caught fault of bk_ing (row 6) reports a difference.

==== ============ =========================================================
Row  Outcome      Reason
==== ============ =========================================================
12   waived       reset value seen at one output of bk_sch_win for one clock
13   proved       reset value of a bk_ing stage-2 register (``bk_ing``)
15   proved       reset value of a drain register (``bk_ing_drain``)
17   proved       reset value of a bk_ing stage-1 register (``bk_ing``)
18   caught       ``test-rtx``, zero window with nothing queued
22   proved       tie of the queue limit and the partition size (``bk_ing``)
28   waived       the IPv4 identification is free under the specification
31   caught       ``test-vrx``, reject and event first after a reset
==== ============ =========================================================

Not built yet
-------------

Formal proofs and runs of the harness in the team's simulator are not part of
the suite yet.

Test plan for parts not built
-----------------------------

When the speculative fast path is built, its tests add: an order for an idle
session while another session sends a 9,000-byte segment, where the frame must
not wait for the line and the stream must carry the order's own bytes; a
speculative order during a burst of 32-byte orders on other sessions, with no
MAC underrun; MSS 88 with 256-byte orders; a reject with a delayed ACK pending;
and an RTO expiry during an unresolved speculative frame.
