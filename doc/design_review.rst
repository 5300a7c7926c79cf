Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second review of the plan added the cases
R-1 to R-6, and a review of the order-to-wire path as it was written
added R-7 to R-12. A review of early header emission as designed added R-13 to
R-16, and a review of the RST for segments that match no session added R-20 to
R-24. The stages added for timing in the scheduler, the ingress port, the
connection unit and the throttle, worked against the retransmission-start and
order-to-wire budgets with top-level runs, added R-25 to R-30. A review of the
preemption of staging frames, RSTs and keepalive probes by a retransmission,
as proposed, added R-31 to R-35, a review of the pipelined deadline compares
of the batch unit added R-36 and R-37, and a review of the cycle table of the
retransmission start, worked before the preemption was built, added R-38 to
R-43. A trace of the failing rounds of the top-level test ``rst-retx-abort``
added R-44. A review of the repairs to command flow control, the SYN-retries
close, the scheduler and the reassembly reset worked five cases in full
through the RTL and the
microarchitecture (a CMD write held at a full command queue across a core
reset, an ACK and a batch of a session in the cycle it enters CLEARING, a due
ACK beside new data held by the silly-window rule up to the override, a
SYN-ACK still queued at the last SYN timeout with an abort in the same cycle,
and a session cleared and opened again while bk_vrx loads a descriptor of the
old connection).
Each came out as the interface requires, so it added no row. A review of the
constraints of the units laid out alone, worked through the timing of routed
units, added DR-21. A second review of the plan changes of those repairs,
worked case by case against the interface, added R-45 to R-50 and R-55. Three more of
its cases came out as the interface requires and added no row: at most 141
rejects behind a held response stream (140 in ``rejects-held-count``), a
session opened again with its SYN lost after a peer reset whose pure ACKs were
still in the receive path, which closes at the SYN timeout
(``syn-timeout-after-reset``), and the RST for a stranger's SYN while session
0, whose number the RST's grant carries, is held in CLEARING behind a held
response stream (``stranger-rst-clearing``). A review of the plan changes that followed on
the scheduler, MAC, ingress and batch branches added R-51 to R-54 and R-56 to
R-58, and those on the connection branch added no row. A review of the plan
changes of three scheduler branches (the sequence number of segments without
data in a window of 0, the late delayed ACK, and the grant without a path from
an input to an output) added R-59 to R-62. The last of these changes came out
as the interface requires in every case worked, and its row R-61 gives them
with the timing it leaves. A review of the receive event room between bk_trx
and bk_con and of the zero-window probe sent again added R-70 to R-73. A review of the
repairs of the zero-window retry limit and of a close or abort that meets a
SYN-ACK added R-74 to R-78, and a review of the write limit of bk_mac's
transmit FIFO and of the resend path added R-79 to R-81. A review of the FIN
taken as a request of its session added R-82 and R-83 (and closed R-71), and
one of the delayed-ACK timer started at arrival with due ACKs served oldest
first added R-84 to R-87. A review of the hold of new data while a rewound
session settles added R-88 and R-89, and one of carrier frames cut short
while delayed ACKs wait, a rule that was backed out, added R-90 and R-91.
A review of the withdraw mark and of the abort of pure ACKs, with a sweep of
bk_mac over the MAC clock phase, added R-92 to R-97, and one of the answered
flag cleared after a window opens added R-98 to R-100. A review of the ISS
floor of a session opened again added R-101 to R-105, and one of an
early done for a frame cut in bk_tx, which was not kept, added R-106 and
R-107. A trace of counter events held back by opens added R-108, and a
second form of the early done, recorded but not taken, added R-109 and
R-110. The review of the stale flags added R-111 and R-112. A review of
bk_rtx's falling-edge copy of its settings and send windows added R-113 to
R-117, and its cases of a settings write or a window update in the cycle of a
compare, and of the latency targets, came out as before. A review of the
registered word of the user table added R-118 to R-122, and its case of a
core reset in the middle of a table write came out as the interface requires.
Each row gives the failing
case, its severity, the fix and the test or run that covers it. A row that
says "not yet covered" has no test in the suite yet, and the known-issues
list in the README names it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-0
     - A store-and-forward checksum of a repacketized segment takes 80 ns at
       MSS 1,460 and 490 ns at MSS 9,000 before the header can leave, so the
       100 ns retransmission target fails.
     - decision
     - A 16-bit prefix sum per 32-byte row gives any range's sum in a fixed few
       cycles.
     - ``make test-rtx``: range sums from odd and even bytes across partition and sequence wraps
   * - DR-1
     - A resend ending at the written end on a row boundary read the prefix of
       a row not yet written in this lap, and a full partition with una in
       mid-row let a new message rewrite una's row.
     - serious
     - P(b) is taken from row(b - 1), and the free base is una rounded down to
       its row.
     - ``make test-rtx``: both cases
   * - DR-2
     - With the staging buffer backed up, a cutoff-0 batch was granted before
       its payload was written, so old bytes went out under the new sum.
     - serious
     - bk_bat learns of an order only when its last word is written.
     - ``make test-ingbat``: a cutoff-0 session while other sessions back up the staging buffer
   * - DR-3
     - A speculative frame started with five decisions queued reached its last
       beat with no verdict.
     - serious
     - Speculate only with nothing queued ahead in the throttle.
     - top-level test ``spec-burst``: speculative orders on one session during
       bursts of 32-byte orders on seven others, no underrun
   * - DR-4
     - After an RTO with three segments in flight the usable window was
       negative, so nothing was sent until the session was reset.
     - serious
     - usable = min(snd_wnd, cwnd) - (rd - una), and the one-segment resend is
       not limited by the window.
     - ``make test-schtx``: RTO with six segments in flight, resend with eight
   * - DR-5
     - An early-started batch overtook its own session's queued data.
     - serious
     - Early start only when the batch starts at rd and nothing of the session
       is uncommitted.
     - top-level test ``early-window``: the peer's window closes and opens under
       a 2,000 ns cutoff, stream checked in order (early emission is not built,
       so it runs the normal close today)
   * - DR-6
     - An ACK that arrived during a resend freed rows that the resend was
       still reading, and new orders overwrote them.
     - serious
     - Space returns to bk_ing only up to the start of any frame still reading
       the partition.
     - ``make test-rtx``: free base held while a resend reads; ``make model``
   * - DR-7
     - An order in the throttle when a peer RST cleared its session was written
       at offset 0 of the next connection, and an orderly close under steady
       orders never sent its FIN.
     - serious
     - Admissions stop at once, a generation bit turns stale verdicts into
       "session closed", the FIN follows the last admitted byte, and clearing
       waits for the order path to empty.
     - ``make test-ingbat``: generation change with orders in flight; ``make test-con``: clearing waits
   * - DR-8
     - Protocol timers on the loadable time base fired or stalled when the
       harness jumped it.
     - serious
     - A free-running clock drives every protocol timer, and the time base
       feeds the throttle alone.
     - top-level test ``range-timebase``: jumps of 1,000 s forward and back
       with data in flight, no RTO expiry or resend, cutoff held
   * - DR-9
     - A 9,058-byte frame at MSS 9,000 was dropped by a 9,018-byte receive
       limit.
     - serious
     - The receive limit is 9,058 bytes.
     - ``make test-mac``: 9,058 and 9,059-byte frames
   * - DR-10
     - A third duplicate ACK during a long frame waited up to 5.8 us for the
       line.
     - serious
     - A retransmission aborts an in-flight new-data, probe or keepalive frame
       with a poisoned FCS.
     - ``make test-schtx``: preemption of a 9,000-byte frame; ``make measure-retx``: worst 99.84 ns
   * - DR-11
     - The speculation-off order latency added up to 45.8 ns.
     - serious
     - The bucket decision starts in parallel with bk_ing's lookup, and the
       verdict goes straight to bk_bat.
     - ``make measure-latency``: orders in both phases of the decision cycle,
       worst 39.71 ns
   * - DR-12
     - A speculative reject cleared the pending delayed ACK, which never
       reached the peer.
     - moderate
     - The pending ACK clears only when a frame commits.
     - ``make test-rxptrx``: the carried-ACK rule
   * - DR-13
     - An RTO rewind during an unresolved speculative frame was overtaken by
       the frame's admit, which skipped bytes.
     - moderate
     - A rewind or a one-segment resend waits until its session has no
       uncommitted frame.
     - ``make model``: the pipeline model; top-level tests ``spec-rto`` and
       ``spec-abort-retx``: a speculative order placed at every 4 ns around
       the RTO resend
   * - DR-14
     - At MSS 88 the fast path sent a 256-byte order as one segment.
     - moderate
     - The fast path requires the order to fit the MSS.
     - top-level test ``spec-mss88``: 256-byte and 32-byte orders at MSS 88 with
       speculation on
   * - DR-15
     - A register access to the bucket RAM starved at the full decision rate.
     - moderate
     - A pending register access takes the next decision slot.
     - ``make test-thr``: table writes in saturated traffic, wait of at most 12 cycles
   * - DR-16
     - The staging buffer's write share was stated wrongly.
     - moderate
     - The plan states the read share only, and no target depends on it.
     - no test needed
   * - DR-18
     - An RTO in NewReno recovery rewound the read pointer, but cwnd,
       ssthresh and recover changed only on the next segment, so the whole
       window went out again and later ACKs drew resends with no loss.
     - serious
     - Each expiry reaches the owner of cwnd as an event that ends recovery
       with cwnd of one MSS, and the first go-back grant waits for it.
     - top-level test ``newreno``: an RTO during recovery, where the RTO resend
       is the only data segment until the next ACK and tshark finds
       retransmissions only at the injected losses
   * - DR-19
     - The units' copies of the session settings kept the values of a
       session from before a core reset, because only register writes went
       out as events.
     - serious
     - The open command sends the session's whole settings row first,
       defaults included.
     - top-level test ``reset-defaults``: a session opened after a core reset
       with its cutoff, order limit, queue limit, RTO floor and delayed-ACK
       timeout left at their reset value acts at those values
   * - DR-20
     - A commit cleared an ACK that its frame did not carry, when a venue
       message was taken while the session's long frame was on the line.
     - serious
     - The commit returns the frame's ACK number, and the pending ACK clears
       only if it still equals rcv_nxt (as R-2).
     - top-level test ``delack-long-frame``: a venue message during the
       session's 8,960-byte segment, then nothing more to send, is
       acknowledged within the delayed-ACK timeout
   * - DR-21
     - Units laid out alone met a port budget with only a maximum arrival
       time at 40 percent on both sides of a connection and hold checked at
       one side, and the reset release untimed. A short path from one
       unit's output flop into the next unit's first stage, between two
       clock trees built apart, could fail hold at WC and pass every run.
     - serious
     - A unit output must reach its port by 30 percent of the period and
       hold until 50 ps after the edge, the wire between two units gets 10
       percent, and a unit input arrives at 40 percent and no earlier than
       50 ps after the edge. A unit alone times the release of its own
       domain's reset like a unit input, to every clear pin, and leaves the
       other domain's reset, which reaches it only through a synchronizer,
       untimed against that clock. The top keeps both resets as false paths
       into its synchronizers. The two budgets of a connection then add up
       whatever the latency of each unit's own tree, as long as the top
       brings the clock to the receiving unit no more than 20 ps after the
       driving one.
     - The report check of ``make pnr-UNIT``, which fails a unit that lacks
       a minimum and a larger maximum delay on any port but the clocks, or
       a timed recovery and removal path at WC and BC, or that leaves a
       driven clear pin untimed. ``make pnr-bk_mac``,
       ``make pnr-bk_vrx`` and ``make pnr-bk_trx`` on the split budget (see
       Implementation, Layout results): bk_mac meets setup, hold, recovery
       and removal with 154.6, 42.4, 854.2 and 42.4 ps at WC and 314.5,
       14.3, 937.3 and 16.5 ps at BC, and bk_vrx with 70.5, 51.6, 240.5 and
       86.7 ps at WC and 256.7, 11.3, 654.7 and 46.0 ps at BC. bk_trx meets
       hold, recovery and removal at both corners (37.6, 10.2 and 102.8 ps
       at WC, 11.5, 508.9 and 62.2 ps at BC) but misses setup at WC by
       106.9 ps on 3,160 outputs, which are now due at 30 percent of the
       period, and fails.
   * - R-1
     - A speculative frame that waited for the line read a staging slot that
       other orders had reused.
     - serious
     - A speculative frame is requested only when the line is free and the
       grant immediate, else the order goes out from the partition after its
       verdict.
     - top-level test ``spec-jumbo``: a speculative order while another
       session sends a 9,000-byte segment
   * - R-2
     - A data frame's commit cleared an ACK request raised during its payload,
       so a later rcv_nxt was never acknowledged.
     - serious
     - The commit carries the ack value the frame sent, and the pending ACK
       clears only if it still equals rcv_nxt with no request since.
     - ``make test-rxptrx``: the carried-ACK stamp rule; ``make test-schtx``: stamps in order
   * - R-3
     - A throttle verdict that started at beat 0 fell due before a paused
       multi-beat order had arrived, so the order was admitted unchecked.
     - serious
     - The decision starts when the order's last beat is accepted.
     - ``make test-ingbat``: multi-beat orders with tvalid gaps
   * - R-4
     - A frame still being sent when a peer reset cleared its session later
       committed into the cleared partition.
     - serious
     - Clearing also waits until the session has no granted or uncommitted
       frame.
     - ``make test-con``: peer reset while frames are in flight
   * - R-5
     - A refused zero-window probe left a hole in the stream, and its replies
       counted as duplicate ACKs and started false recovery.
     - serious
     - A committed probe advances snd_max but leaves rd at the probed byte, and
       no duplicate ACK is counted while the persist timer runs.
     - ``make test-schtx``: probes leave rd at the probed byte; ``make test-rxptrx``: the persist-timer rule
   * - R-6
     - A core reset alone left the FIFO pointers between the clock domains
       inconsistent, so old beats were sent as a frame with a good FCS.
     - serious
     - Either reset flushes both sides of both FIFOs through a synchronized,
       acknowledged handshake that restarts in both domains on a reset of
       either, and beats up to the next frame start are
       discarded.
     - ``make test-mac``: either reset alone in mid-frame and just after a
       start character; ``make formal``: the proof with resets of either side
       passes bounded at depth 48, and is not decided unbounded within its
       ten-minute limit (known issue)
   * - R-7
     - A speculative frame told "admit" at cycle 12 committed, while an abort at
       cycle 13 made the drain's generation check reject the same order with
       reason 7, so the venue got an order that its user was told was rejected.
     - serious
     - Once a staging frame's verdict reaches bk_tx the outcome is final, and an
       admitted staging order is always written to its partition.
     - top-level test ``spec-rejects``: abort and close at every second or
       fourth cycle around the verdict
   * - R-8
     - An early-started frame took row 0 at D-6, and a 32-byte order written into
       the same row at D-3 was still counted in the batch, so the frame carried
       stale bytes under a correct sum.
     - serious
     - A frame takes no row beyond the written end as it was when the row was
       read. The session's partition writes wait from the read's acceptance to
       the latch.
     - top-level tests ``early-timer-mss`` and ``early-after-latch``: orders at
       every cycle around the deadline (early emission is not built, so they
       run the normal close today)
   * - R-9
     - A flush that arrived between the early-start request and the deadline
       closed the batch again, and bk_sch granted its bytes as a second frame.
     - serious
     - Nothing else of a session is granted while its early frame is open, and a
       flush or close in that time merges into the latch like an MSS close.
     - top-level test ``early-flush``: a flush at every cycle from D-16 to D+4
       (early emission is not built, so it runs the normal close today)
   * - R-10
     - After an admitted staging frame was done and before its order was written,
       rd lay past the closed boundary, so a modular distance showed data to send
       where none was written.
     - moderate
     - New data, probes and keepalives of a session are sent only while rd is at
       or below its closed boundary.
     - top-level test ``spec-write-blocked``: a speculative order at every
       second cycle around another session's 1,280-byte batch
   * - R-11
     - The cycle tables start a frame one cycle after its grant, and the early
       table puts beat 3 at D+3 and beat 6 at D+5, against bk_tx's rule of two
       cycles after the payload sum. With that rule and the MAC side measured
       at up to 5.7 MAC cycles the worst latency is 42.4 ns off and 26.8 ns on.
     - low
     - The tables and bk_tx's start rule are aligned. Both targets still hold.
     - ``make measure-latency``
   * - R-12
     - With a cutoff of 1 ns the deadline passed before the first order was
       written, and no rule said how that batch closes.
     - low
     - A batch whose deadline has passed when its first order is written closes
       at once.
     - top-level test ``early-cutoff-1ns`` (early emission is not built)
   * - R-13
     - An RTO resend of another session asked for in D-1 aborted the early
       frame before its latch. Its done and the latch's window check met in
       D+2, so rd could move past a batch that never left, and bk_tx got a
       latch for a frame it no longer held.
     - serious
     - bk_sch moves rd at the latch only while the frame still waits for it, a
       latch that meets the aborted frame's done or comes after it leaves rd
       alone, and bk_tx applies a latch only to an early frame it still holds
       unaborted and unlatched.
     - ``make test-schtx``: the latch 0 to 8 cycles after another session's
       resend; top-level test ``early-emit-retx``: a resend of session 1 at
       every cycle around session 0's deadline, every round aborts session 0's
       frame and its batch then leaves once
   * - R-14
     - A clear of the session in the request cycle, which R-4 does not hold
       back because nothing is granted yet, dropped the open batch while bk_sch
       still granted its early frame, so bk_tx waited for a latch that never
       came and no frame left the engine again.
     - serious
     - No grant with a clear or init of the session in the request cycle, the
       grant is withdrawn for one in the grant cycle, and a clear while the
       frame waits for its latch ends the frame with a poisoned FCS.
     - ``make test-schtx``: a clear two cycles after the grant; top-level test
       ``early-emit-reset``: a peer RST whose close falls at every cycle or two
       around the deadline never holds the line, and no early start is asked
       for a session whose clear is in the request cycle
   * - R-15
     - The latch rule put the order that fills the MSS, or reaches the order
       limit, into the next batch, while the close notice included it.
     - low
     - The latch is the cycle of that order's ``ing_bat_valid``, one cycle
       after its last write handshake, and the order is in the batch. An order that does not fit the MSS closes the
       batch without itself.
     - ``make test-ingbat``; top-level tests ``early-emit-mss`` and
       ``early-emit-count``: the filling order at every cycle around the
       deadline
   * - R-16
     - The time from the deadline to the start character counted one core
       cycle of the MAC side twice, because the MAC starts on beat 1 with
       beat 0 already waiting. It is 32.9 to 37.1 ns, not 35 to 39 ns.
     - low
     - The design states 33 to 37 ns.
     - every ``early-emit-*`` test prints the time per batch and checks 37 ns,
       or 42 ns for a batch sent by the partition route
   * - R-20
     - A RST for a stranger was granted into bk_tx's next slot behind another
       session's new-data frame, one cycle before a third duplicate ACK. The
       abort for the resend ended the data frame, but the RST cannot be
       aborted, so its 84 byte times (26.9 ns) went to the line ahead of a
       resend that takes up to 99.84 ns without it.
     - moderate
     - The RST is not picked while any resend or rewind is pending, can be
       aborted like new data, and stays in bk_rxp until its done event with
       commit, so that it is granted again after the resend. bk_rxp holds two
       RSTs, so two back-to-back segments are still answered.
     - top-level test ``rst-before-retx``: a SYN for no session one to five
       frames before the third duplicate ACK and none, resend within 100 ns
       each time
   * - R-21
     - A RST waiting behind a long frame was granted while the MAC was in
       reset. Frames granted then are aborted, and the reply register was
       already empty, so the RST was lost, while the specification said it is
       sent once the MAC is up.
     - low
     - The fix of R-20. A RST that the reset aborts is offered again once the
       MAC is up, and only one whose first beat had reached the MAC is cut and
       not sent again.
     - top-level test ``rst-unmatched``: a MAC reset with two RSTs waiting
       behind a 9,000-byte frame
   * - R-22
     - The RST counted as a frame of session 0, so a resend of session 0 waited
       for its done event by the rule of DR-13, about ten core cycles longer
       than a resend of any other session, and a clear of session 0 waited for
       it by R-4, although the RST commits nothing.
     - low
     - Session 0 is only the number that the RST's grant carries. Its grant
       and done leave every session's frame counts and timers alone.
     - top-level test ``rst-before-retx``, whose resending session is
       session 0
   * - R-23
     - After a core reset the peer's next segment for a session that was open
       matches nothing and draws a RST, which is right by RFC 9293, while the
       specification said that a core reset sends no RST.
     - low
     - The specification says that segments the peers send after a core
       reset match no session and are answered with a RST.
     - top-level test ``link-resets``: frames in the 20 us after a core reset
   * - R-24
     - A segment for another IP address, or from a group or broadcast source,
       counted in RX_UNMATCHED by the new text, while the counter's row named
       only segments matching no open session.
     - low
     - The counter's row names segments for another IP address and those
       matching no session, answered or not.
     - top-level test ``rst-unmatched``: the error counters after each single
       segment
   * - R-25
     - The retransmission-start budget has no step for a staging frame that
       bk_tx holds, and a retransmission does not preempt one. With a
       256-byte order of session 2 granted as a staging frame just before
       session 0's resend request, the resend starts 161.28 ns after the third
       duplicate ACK (157.44 ns after the RTO deadline), 166.40 ns with the
       two-level pick of the scheduler, and 168.96 ns with the ingress
       register slice and the timing splits merged.
     - serious
     - A retransmission aborts a staging frame like new data, rolling rd
       back as for a rejected order, so that the admitted order leaves from
       its partition after the resend (R-31 to R-35). ``make measure-retx``
       now gives 99.84 ns at worst on seed 1.
     - ``make measure-retx``: staging frames due from 40 ns before to 80 ns
       after the trigger
   * - R-26
     - DR-10 says a retransmission aborts a keepalive probe. When session
       1's RTO rewind aborts an early frame of session 2, a probe of session
       0 due at the same time is not aborted and goes out whole ahead of the
       resend, which starts 109.44 ns after the deadline as the harness takes
       it (the original's start character plus the RTO). No probe was aborted
       in 37 rounds of 1 ns steps.
     - moderate
     - A retransmission aborts a keepalive probe that has a beat left, like
       a RST, and the probe is offered again after the resend. The test's
       first sweep never had a probe started when the rewind came, so it
       now places the RTO deadline across the probe's start in core-cycle
       steps. On seeds 1 to 3, 13 of its 36 rounds cut the probe, and the
       worst resend is 83.84 ns after the deadline.
     - top-level tests ``keepalive-retx-abort`` and
       ``keepalive-retx-reset``
   * - R-27
     - The bound checker ``a_abort_busy`` (an abort only while a session's
       frame is out) fails when a resend or rewind request arrives just after
       the done of the last frame out: in ``measure-retx`` a session 1 frame
       ending about 80 ns after the third duplicate ACK (571.56 us, seed 1)
       and one ending near the RTO deadline (2,251.38 us), and in
       ``rst-retx-abort`` with only a RST for no session held (433.54 us).
       A RST counts as no session's frame (R-22), so the checker cannot hold
       for the abort of a RST either.
     - low
     - Both sides were wrong. bk_sch raises ``sch_tx_abort`` only while
       bk_tx holds a frame that it can abort, and the checker counts a held
       RST of no session as a frame out.
     - top-level tests ``measure-retx`` and ``rst-retx-abort``, whose
       checker no longer fires (``rst-retx-abort`` still fails on its
       resend time, a known issue)
   * - R-28
     - The order-to-wire table with the register slice at the ingress port
       has a worst case of 16 core cycles to the first beat, which with the
       MAC side of at least 4.69 MAC cycles is at least 39.83 ns, while the
       text below it still quotes 39.71 ns measured with speculation off, a
       figure of the design without the slice.
     - low
     - The text quotes the figure of the RTL with the slice, 42.32 ns with
       speculation off and 26.51 ns with it on (seed 1), which a run of the
       same RTL (commit ``1d26034``) confirms. Both targets still hold, with
       2.68 ns to spare off.
     - ``make measure-latency``
   * - R-29
     - With every add of the ISS hash split into two 16-bit stages and the
       timer deadline read a stage ahead (connection unit, commit
       ``93e65b6``), ``range-mss`` fails on seed 1 as it did in the earlier
       trial with a slower hash: session 0 (MSS cap 88, peer MSS 9,000)
       resends 147 segments of 88 bytes with no loss injected, two venue
       messages never reach the response stream, and the line does not go
       quiet within 3 ms.
     - serious
     - The hash is back at single-stage adds and 7 cycles. The later timing
       of the open exposes a fault on the receive or resend path rather than
       causing it. The receive descriptor FIFO held 16 entries, and the
       pure ACKs and small segments that arrived while bk_vrx copied a
       3,168-byte segment filled it, so an in-window segment was dropped as
       RX_RING_FULL and every later one as out of order, and the peer
       recovered only by its RTO. The FIFO now holds 128 descriptors, the
       hash is back at two stages per add and 15 cycles, and ``range-mss``
       passes.
     - top-level tests ``range-mss`` and ``phase-syn-ack`` (the peer's
       SYN-ACK held 0 to 15 core cycles, RX_RING_FULL must stay 0)
   * - R-30
     - The entry register for the scheduler's control frames adds a cycle,
       and the text says control frames have no latency target. The
       specification bounds two of them: a keepalive probe leaves at most
       0.5 us after the idle time on an idle line, and the RST of a reset is
       on the line at most 300 ns after the session's CLOSED event.
     - low
     - Both still hold by the numbers: the cycle is 1.74 ns against 0.5 us,
       and the RST's bound counts from an event that follows its hand-over
       to the MAC. The text should say so instead.
     - top-level tests ``keepalive`` and ``rto-backoff-limit``
   * - R-31
     - A staging frame of the session that is itself retransmitting is not
       aborted, and its request waits for the done. Session 0 (speculation
       on) has a lost segment, and a 256-byte order of session 0 is granted
       as a staging frame in the cycle before its third duplicate ACK raises
       the resend request. The frame's 39 beats leave up to 39 cycles after
       the grant, its done comes a cycle later, the grant follows 7 cycles
       after that, and the frame read from bk_rtx starts 11 cycles after its
       grant. The first beat is 57 cycles (99.1 ns) after the request and
       the start character at least 4.69 MAC cycles (12.0 ns) later, so with
       bk_trx's 6 cycles the resend starts at least 121.5 ns after the
       third duplicate ACK. The same holds for an RTO of session 0. Also,
       ``sch_tx_abort`` carries no session and the count includes the
       frame, so with a new-data frame of session 1 in bk_tx's next slot
       bk_tx either aborts session 0's staging frame or sends session 1's
       frame whole ahead of the resend.
     - serious
     - Abort the staging frame of the resending session too, as an early
       frame of that session already is, and keep its request waiting for
       the done (DR-13). The order then leaves from its partition after the
       resend, in stream order.
     - top-level test ``preempt-own-staging``
   * - R-32
     - A retransmission aborts no other retransmission. With session 1's
       RTO rewind and session 2's resend request in consecutive cycles on
       an idle line at MSS 1,460, session 1's 1,514-byte segment starts
       about 73 ns after its deadline and holds the line for 492 ns with
       its FCS, preamble and gap, so session 2's resend starts at least
       560 ns after its trigger, and at least 116 ns after it when session
       1's segment carries 64 bytes. The change leaves this as it was.
     - moderate
     - None in the design, because one line cannot start both frames
       within 100 ns once the first is longer than a few dozen bytes, and
       aborting a retransmission could starve one of them. The known
       issues and the interface name the case.
     - not covered by a test; the known issues name the case
   * - R-33
     - Session 0 (speculation on, cutoff 0) has a 64-byte order whose
       staging frame is granted in cycle 6 and aborted in cycle 8 by
       session 1's resend. The verdict admits it in cycle 13, and the peer's
       RST for session 0 is taken in cycle 15. The clear waits only for the
       drain (cycle 17) and for no granted frame, so it can drop the
       partition before the close notice of cycle 19 or 20 lets the order
       leave. The interface's "Meeting requests" says an order that was
       admitted and whose own segment had started is sent, but this one is
       counted as admitted, gets no reject and never reaches the line with
       a good FCS.
     - low
     - The row should say that an admitted order whose segment was aborted
       is held in its partition like any unsent byte, and is lost with the
       session when it is reset before it leaves.
     - top-level test ``preempt-staging-reset``
   * - R-34
     - bk_sch sends an aborted keepalive probe again from a flag of its own
       once the session is fresh and idle and no retransmission is pending,
       and no rule drops the flag when the session leaves ESTABLISHED or is
       cleared. When the peer's RST for session 0 is taken between the done
       of its aborted probe and the grant of session 1's go-back segment,
       seven cycles later, the probe is still sent after the reset, while
       the interface has only an ESTABLISHED session probe its peer.
     - low
     - Clear the flag on a clear or init of the session, and offer the probe
       only while the session is ESTABLISHED.
     - top-level test ``keepalive-retx-reset``
   * - R-35
     - A RST for a segment of no session has its first beat at the MAC when
       ``mac_rst_n`` falls, and a resend request aborts it in the next
       cycles while bk_tx still holds its later beats. The interface says
       such a RST is cut by the MAC reset and not sent again, and also that
       a RST that a retransmission aborts is sent again. bk_rxp sees only
       the done with ``commit`` low and offers it again.
     - low
     - The interface gives one outcome. A RST for no session that a MAC
       reset or a retransmission stops before the line has taken its first
       beat is sent again once the MAC is up. One whose start character went
       out 2 ns or more before ``mac_rst_n`` fell is cut and not sent again,
       and one that started later can be sent again after its cut copy.
       bk_mac reports whether the line took the RST's first beat.
     - top-level tests ``rst-mac-reset-retx`` and ``rst-mac-reset-sweep``
   * - R-36
     - bk_bat takes the clock's step from the difference of its low 8 bits,
       which is exact only below 256 ns a cycle, while TIME_INC_INT has no
       range in the interface and ``rto-min-1s`` runs the clock at 20,000 ns
       a cycle. At that increment (fraction 0) with a cutoff of 1 ms, a
       64-byte order's batch opens about 17 cycles (340,000 ns) after its
       arrival, and the timer should close it 33 cycles later. The step
       taken is 20,000 mod 256 = 32 ns, so the batch closes after about
       20,600 cycles, 412 ms of clock time. At 256 ns a cycle the step is 0
       and the batch never closes on its timer.
     - moderate
     - The step is taken from the low 16 bits of the clock, and the
       interface bounds TIME_INC_INT below 65,536 ns a cycle, which the
       checker ``a_clock_step`` of bk_bat asserts. A batch timer at a large
       increment is not tested.
     - top-level test ``rto-min-1s`` (20,000 ns a cycle, checker on); the
       batch timer at that increment is not yet covered
   * - R-37
     - The text compares the 7 ns window in cycle t, picks in t+1 and
       requests in t+2, while the list of conditions asks for the deadline
       to be within 7 ns in the cycle before the request. With a deadline
       of 1,007 ns and the clock at 998, 1,000, 1,002, 1,004, 1,005 and
       1,007 ns from cycle t-1 on, the text requests in t+2 (L = 2) and the
       list in t+1 (L = 3). At 1.739 ns a cycle the text gives L = 2 or 3,
       as stated, and the list 3 or 4.
     - low
     - The list now asks for the deadline to be within 7 ns two cycles
       before the request and not yet due in the cycle before, as the text
       and the RTL do.
     - the early-emit tests, whose requests come 2 or 3 cycles before D
   * - R-38
     - The receive budget of the retransmission start counted 3 MAC cycles
       from the last byte of the third duplicate ACK, while the figure
       quoted for it (R 42.47 to 44.18 ns) was measured from the edge that
       samples the word after the last byte, one MAC cycle later. From the
       last byte R is up to 46.76 ns, and the long-frame rows come to
       101.42 ns.
     - serious
     - The table counts 4 MAC cycles to the write of the last beat and
       says where ``make measure-retx`` takes its trigger. With the held
       beat of R-40 the long-frame rows come to 102.26 ns, which the text
       gives as a miss by construction. ``make measure-retx`` and
       ``rst-before-retx`` now take the trigger at the last byte.
     - ``make measure-retx`` and top-level test ``rst-before-retx``, both
       counting from the last byte of the third duplicate ACK; the long
       frame of the miss by construction is not sampled
   * - R-39
     - A pure ACK or a control frame of bk_con granted into bk_tx's next
       slot behind a long new-data frame, before R, is not aborted. The
       long frame is, the line is free at R + 54.68 ns, and the short frame
       then holds it for 11 MAC cycles, so the resend starts 127.04 ns after
       the third duplicate ACK (96.75 ns after the RTO deadline). A short
       frame queued in the FIFO behind a long frame's tail gives the same.
     - serious
     - Fixed for pure ACKs, which a retransmission now aborts. The cut ACK
       carries the withdraw mark, and bk_mac drops it when it sees the
       marked beat before the start. A control or ARP frame in that place is
       still not aborted (109.94 ns by the cycle table, R-93).
     - top-level test ``retx-behind-ack`` (worst 89.60 ns on seeds 1 to 3)
   * - R-40
     - The table took the poisoned beat to be at bk_mac one cycle after
       ``sch_tx_abort``, but with the transmit FIFO full bk_tx holds a beat
       that bk_mac has not taken, unchanged, as the interface and the
       checkers of bk_tx and bk_mac require. The poisoned beat then comes
       behind it, and the long-frame rows came to 100.62 ns.
     - moderate
     - bk_tx never changes a held beat and applies the abort to the beat it
       sends in the cycle of the abort. The long-frame bound counts from the
       write of the held beat, R + 55.50 ns.
     - ``make test-schtx`` and the top-level tests with the checker
       ``a_mac_hold`` of bk_tx on
   * - R-41
     - The outcome of a speculative staging frame that a retransmission
       aborts before its verdict was not given: a verdict after the abort
       could fire ``a_spec_one_verdict``, or poison the resend that bk_tx
       holds, and its count in SPEC_ABORTS was open.
     - moderate
     - bk_tx keeps waiting for the verdict, which poisons only a slot that
       still holds the staging frame, and raises a reject event that
       bk_sch counts in SPEC_ABORTS. An aborted frame whose order is
       admitted is not counted.
     - ``make test-schtx`` (the speculative frames of the staging phase)
       and top-level test ``preempt-own-staging`` (SPEC_ABORTS unchanged)
   * - R-42
     - The staging rows of the cycle table contradicted the text of the
       staging frames and the interface at the same commit, and the test
       ``spec-rto`` fails a round whose admitted speculative frame is
       aborted, which the abort of the resending session's own staging
       frame (R-31) now does.
     - moderate
     - The text and the interface give the preemption of staging frames
       and the outcomes of R-33 to R-35. The check of ``spec-rto`` that an
       admitted speculative frame is never aborted belongs to the design
       before R-31. The test now accepts an aborted admitted frame whose
       order leaves again from the partition, and counts good copies only
       for an aborted order.
     - top-level test ``spec-rto``
   * - R-43
     - The text gave 94.34 ns for the resending session's own staging frame,
       the resend's own first beat with the line free, while the table gave
       98.88 ns, where the aborted frame's tail holds the line.
     - low
     - The text gives the table's figure.
     - review of the cycle table
   * - R-44
     - A RST for no session waits in bk_tx's header slot behind a long
       frame of another session whose last beat bk_mac takes in cycle R or
       just before. bk_tx has registered the RST's beat 0 before
       ``sch_tx_abort`` comes in R+1, so the abort cuts the RST after that
       beat, and the long frame has no beat left to abort. The cut RST,
       padded to 60 bytes, holds the line for 11 MAC cycles after the long
       frame's tail. The cycle table gave no row for this placement and took
       every RST as aborted by R+2, line free at R + 47.00 ns. In
       ``rst-retx-abort`` (seed 1, rounds 28 and 33) the resend starts
       R + 75.08 and R + 73.33 ns, 87.4 and 86.4 ns after the timer's
       deadline, and 101.76 ns after the test's deadline (the original's
       start character plus the RTO), which lies 14.4 and 15.3 ns earlier.
       The test counts the cut RST, whose only data is its beat 0, as a RST
       that waited behind the resend.
     - moderate
     - No change to the RTL, which follows the table's steps. The table
       gains the row, line free at R + 79.36 ns, 93.27 ns after the RTO
       deadline and 126.12 ns after the third duplicate ACK, a miss of the
       same cause as R-39. The RST and early-frame rows after the RTO
       deadline now take the resend's first beat after a rewind (R+19),
       64.05 ns instead of 60.91 and 62.65 ns.
     - top-level test ``rst-retx-abort`` (known to fail)
   * - R-45
     - The interface says that once a session's last SYN has timed out its
       4-tuple matches nothing and the session closes with cause 3, and also
       that a SYN-ACK that reached the engine before the timeout opens the
       session. The plan defined ``con_rx_state`` as CLOSED for every session
       whose last SYN has timed out. Read as written, a session opened by a
       SYN-ACK that was matched just before the first expiry (about 3 us
       after the SYN with SYN_RTO 3 us and no SYN retry) would then answer
       each venue segment with a RST and never deliver a message. The design delivers them, and a session closed at its SYN
       timeout opens again normally.
     - low
     - The plan now shows CLOSED only for a session in SYN_SENT whose last
       SYN has timed out, and ``con_rx_state`` follows ``con_state`` once the
       session opens. The interface says the same.
     - top-level test ``syn-timeout-reopen``: 16 sessions opened across the
       timeout each take a venue message with no RST, and 15 closed with
       cause 3 open again and do the same
   * - R-46
     - The compare step of the RTO selects the floor, the ceiling or the
       stored RTO, and the plan did not say which bound wins when MIN_RTO is
       above MAX_RTO, although the interface holds MIN_RTO as a floor in
       every case. With MIN_RTO 40 us on a fresh connection (stored RTO above
       MAX_RTO) and MAX_RTO written to 20 us before the loss or while the
       timer runs, a ceiling-first select resends after 20 us.
     - low
     - No change to the design, which resends after 40.07 us both times. The
       plan now states that the floor takes precedence.
     - top-level test ``rto-floor-above-ceiling``
   * - R-47
     - The plan gave the silly-window override (14.2 to 28.5 us) a reason
       that its own figures contradict: a venue session must not stall for
       longer than its RTO, which runs from 10 us. With MIN_RTO and MAX_RTO
       of 10 us, a 512-byte peer window, an MSS of 1,460 and 2 KiB queued
       with nothing in flight, the data waits up to 28.5 us, about three
       RTOs. The interface gives no override time, so a test cannot tell a
       late override from a lost one.
     - low
     - The plan now says the override can take up to about three RTOs at the
       shortest RTO, and so does the known-issues line of the README. The
       interface gives no override time.
     - top-level test ``rto-small-window``, whose stream completes in a
       512-byte window only through the override; the override time is not
       measured
   * - R-48
     - The interface says that a segment sent again after an expiry that has
       not started on the line when an ACK covers its first byte is not sent.
       The plan drops such a go-back frame only while it is in bk_tx's header
       slot, two cycles after bk_trx moves una, which is up to 46.76 ns after
       the ACK's last byte. A 7-beat go-back frame whose last beat reaches
       bk_mac just before the pulse, behind the tail of another frame, starts
       on the line up to about 84 ns after that ACK and is sent whole.
     - low
     - The plan now gives the 84 ns bound. The interface should give the
       margin that verification uses, 100 ns after the ACK's last byte, as
       ``goback-above-una`` checks, and now does.
     - top-level test ``goback-above-una``
   * - R-49
     - The interface clears a session's counters "when the open command is
       taken", and ignores an open command that the session's state does not
       allow. An open written to an ESTABLISHED session after traffic, read
       literally, clears TX_SEGMENTS, TX_BYTES, ADMITTED and RX_SEGMENTS. The
       design leaves them, as "ignored" requires.
     - low
     - No change to the design or the plan. The interface now says that an
       open command that the session's state allows clears the counters and an
       ignored one leaves them.
     - top-level test ``open-ignored-counters``
   * - R-50
     - With ``m_rsp_tready`` held low, CMD opens of sessions 8 to 47, which
       have no partition, are each refused with an event that cannot leave.
       bk_con stops taking commands once its undelivered events fill up, its
       four-command queue stays full, and bk_csr holds the next CMD write
       with awready and wready low. A later write to IP_CONFIG waits with it:
       after 20 us 24 of the 40 CMD writes were answered and the IP_CONFIG
       write was not. The interface lets you hold the response stream for any
       time and names what waits then, but not the register write channel,
       so software that opens its sessions before it reads the response
       stream hangs on a register write.
     - serious
     - Answered in the interface (Ports): 20 events wait and four commands
       behind them, so a refused open holds the 25th CMD write, and an open,
       an abort or a close, whose later events take places too, an earlier
       one. Closes written back to back overflowed bk_con's queue of receive
       events, and some sessions stayed in FIN_WAIT_1. bk_con now drives a
       registered room signal to bk_trx, which holds an event that finds no
       room and takes no segment meanwhile, so later segments wait in
       bk_rxp's queue.
     - top-level tests ``cmd-responses-held`` and ``cmd-close-held``
   * - R-51
     - The plan of the MAC branch marks beat 0 of every RST for no session,
       and bk_rxp offers again a RST that a MAC reset flushed from the
       transmit FIFO before the line took its beat 0, and also one whose
       beat 0 the line took in the last two MAC cycles before
       ``mac_rst_n`` fell, after its cut copy. The interface still says that
       a RST whose first beat had been handed to the MAC ends with a poisoned
       FCS and is not sent again.
     - low
     - Answered on the MAC branch (``7b9a0ca``): the interface says that a
       RST held at a MAC reset is sent once the MAC is up, also one that waited in the
       MAC and had not started on the 25GMII, that one that had started ends
       poisoned and is not sent again unless a retransmission aborts it while
       the engine holds its later beats, and that one that started less than
       5 ns before ``mac_rst_n`` fell can be sent again after its cut copy.
       R-35 now gives the same outcome.
     - top-level test ``rst-mac-reset-retx``, whose RSTs due
       7.5 to 13 ns after the fall must be sent whole once the MAC is up
   * - R-52
     - The plan of the scheduler branch withdraws a decision by registered
       terms only, so an event at the ports acts on the grant from the next
       cycle on, while the text of early header emission still withdraws the
       early grant when a retransmission is waiting in the grant cycle, or a
       done, an init, a clear or a move of una falls in it. An early-start
       request in cycle t and another session's resend request at bk_sch in
       t+1 give a grant by the first text and none by the second.
     - low
     - Answered on the scheduler branch (``eb78351``): the early grant is
       withdrawn from the cycle after a retransmission request, a done, an
       init or a clear of the session, or a move of its una. The scheduler
       change was backed out with the delayed-ACK change of its branch and
       then brought back alone (``53c2554``) with this text.
     - top-level test ``early-emit-retx``, whose resend falls at every cycle
       around session 0's deadline
   * - R-53
     - The plan of the scheduler branch lets bk_sch change or withdraw its
       offer on ``sch_tx_valid`` before bk_tx takes it, while Conventions
       still holds every valid and its fields until the transfer. A pure ACK
       offered with ``tx_sch_ready`` low and withdrawn a cycle later for a
       resend breaks a checker written from Conventions.
     - low
     - Answered on the scheduler branch (``eb78351``): Conventions named the
       grant channel as the one exception. The text came back with the
       scheduler change (``53c2554``).
     - top-level test ``early-emit-retx`` with the checkers of bk_sch and
       bk_tx bound
   * - R-54
     - The plan of the scheduler branch offers a due ACK as a pure ACK once a
       frame of another session has been granted after it became due, and
       says the ACK then goes at most one frame after its session's data
       could have taken it. With 64 sessions that each have data waiting and
       an ACK due in the same cycle, session 0's data carries its own ACK and
       the other 63 ACKs are late together. The pure-ACK class serves them in
       its own round robin, so the last goes after 62 pure ACKs of 28.16 ns
       each, about 1.75 us after the first late frame.
     - low
     - Answered on the scheduler branch (``33a8053``): the bound counted
       the session's frames in flight, the frames bk_tx already holds and the
       pure ACKs ahead in the round robin of the class, which covers the 62
       pure ACKs of this case. The late-ACK change was backed out with the
       scheduler change it was built on, so the row has no fix in the
       release.
     - top-level test ``delack-under-load`` (known to fail), 64 sessions with
       each venue message acknowledged within DELACK + 1 us
   * - R-55
     - Pure ACKs and the RST of an abort carry snd_nxt, the larger of rd and
       snd_max. Take a venue whose receive window has closed and which has
       not taken the engine's zero-window probe byte, so its RCV.NXT is una
       and snd_nxt is una + 1. RFC 9293 section 3.10.7.4 accepts a segment
       of length 0 in a window of 0 only at SEG.SEQ = RCV.NXT, and RFC 5961
       section 3 resets only on a RST there. In ``zero-window-ack-seq``
       (MIN_RTO 20 us, a venue buffer of 1,024 bytes and reading paused)
       the three pure ACKs of the venue's messages carry una + 1, and after
       an abort the venue's connection stays open, because the RST carries
       una + 1 too. Before the rule, rd was back at una only between an RTO
       rewind and the probe's resend.
     - moderate
     - Fixed. While the peer's window is 0, snd_max is una + 1 and no FIN
       has been sent, every segment without data that bk_sch numbers (pure
       and duplicate ACKs, the RST of every reset cause, the keepalive
       probe) takes una as snd_nxt, as 4.4BSD pulls snd_nxt back to
       snd_una when the window closes. A FIN sent into a window of 0 is
       left out, because a peer can take it there. The interface rule needs
       the same exception.
     - top-level tests ``zero-window-ack-seq`` and
       ``zero-window-dupack-rst``
   * - R-56
     - The interface of the MAC branch lets a RST that started on the 25GMII
       less than 5 ns before ``mac_rst_n`` fell be sent again after its cut
       copy, while its plan reports as lost a marked frame that the MAC
       started in the last two MAC cycles (5.12 ns) before the fall, and
       bases that on a pointer "of about one core cycle" before the fall. A
       RST whose start character is 5.06 ns before the fall is not sent again
       by the interface and can be by the plan.
     - low
     - Answered on the MAC branch (``22abb9c``): both texts give one limit.
       The plan reports as lost a marked frame whose start character went
       out less than one core cycle (1.74 ns) before the fall, or after it,
       and the interface lets a RST that started less than 2 ns before the
       fall, or after it, be sent again after its cut copy. A RST that
       started 2 ns or more before the fall is never sent again. No test
       holds the exact edge yet.
     - top-level tests ``rst-mac-reset-retx``, whose RSTs are placed from
       20 ns before to 30 ns after the fall, and ``rst-mac-reset-sweep``
   * - R-57
     - The plan of the ingress branch keeps ``ing_bat_valid`` in the cycle of
       the last write's handshake, so that it follows ``rtx_ing_wr_ready``,
       and calls it the one path from an input to an output of bk_ing. Its
       table of unit synthesis figures, from the version that registered the
       event, still gives no such path, while the unit check of
       ``make synth-units`` fails a unit that has one.
     - low
     - Answered on the ingress branch (``e86a782``, ``1f2b3fa``): the table
       gives a ports run on the RTL that keeps the path, between registers
       +11.0 ps and -317.5 ps from inputs, to outputs and from an input to an
       output, all on ``rtx_ing_wr_ready`` to ``ing_bat_valid``, and the
       text says the unit check fails bk_ing on it until bk_bat takes a
       registered event. The batch branch then moved the register (R-58),
       and the path is gone.
     - ``make synth-units``: bk_ing has no path from an input to an output
   * - R-58
     - The plan of the batch branch registers the written-message event in
       bk_ing and removes bk_bat's input register, so bk_bat now selects the
       session's MSS, cutoff and order limit, makes the MSS compares, forms
       the whole part and the remainder and decides the join in the cycle the
       event arrives. The earlier text made the compares ahead of the register
       for timing, and the plan gives no synthesis figure for bk_bat on the
       new RTL.
     - low
     - Answered on the batch branch with the figures of ``make synth-units``
       for bk_bat, before and after the move: between registers +17.5 and
       +136.7 ps, from inputs -164.0 and -170.8 ps (both from
       ``time_clock_ns``), to outputs +279.6 and +276.3 ps, and +14.0 and
       +3.5 ps in the run of the logic between registers alone. The event
       path through the MSS select and the join to ``bat_closed_q`` meets.
     - ``make synth-units``; top-level tests ``early-emit-mss``,
       ``early-emit-count`` and ``early-emit-flush`` for the cycle count
   * - R-59
     - The plan of the zero-window branch numbers pure ACKs and the RST of
       every reset cause at una while the peer's window is 0, snd_max is
       una + 1 and no FIN has been sent, and says that the byte beyond una is
       then one the peer has dropped. The engine's view of the window is
       only as recent as the venue's last segment that arrived. In
       ``zero-window-probe-taken-abort`` the engine sees the window of 0 with every
       byte acknowledged, then every segment of the venue is lost and its
       window opens. The probe goes one RTO later, the venue takes its byte
       (RCV.NXT una + 1) and its ACK is lost. A CMD abort then sends the RST
       at una, below the venue's window, which RFC 5961 section 3 drops, so
       the venue's side stays open until it sends again. The RST at snd_nxt
       of the interface resets it. Pure ACKs in that state are dropped too.
     - low
     - Open. No sequence number suits both a venue that dropped the probe
       byte and one that took it. The plan and the interface should give
       this case as the price of the rule, or the RST of a reset should go
       at una and again at una + 1 while the rule holds, so that an RFC 5961
       venue takes one and drops the other.
     - top-level test ``zero-window-probe-taken-abort``, which passes on the RTL of
       the release (RST at una + 1, the venue reset) and fails on that of the
       zero-window branch (RST at una, one below the venue's RCV.NXT, the
       venue's connection still open), on seeds 1 to 3 for the former and
       seeds 1 and 2 for the latter. ``zero-window-ack-seq`` passes on the latter.
       The run of bk_sch's logic between registers of ``make synth-units``
       gives -54.2 ps on that RTL and -80.5 ps on the release, the worst in
       the first pick level in both, so the added select of the sequence
       number is not on the worst path
   * - R-60
     - Found while the case of two probes was worked through the plan of the
       zero-window branch, and a fault of the design as released. The
       interface has later zero-window probes follow the backed-off RTO,
       each sending the probe byte again. After the first probe the design
       sends none. As the RTL reads, the probe's commit puts the timer in RTO
       mode, an expiry rewinds rd to una, the go-back segment needs a
       positive usable window, and ``rtx_sch_probe`` is set only by the
       persist action of an idle timer.
       In ``zero-window-persist`` (window kept at 0 for 600 us, MIN_RTO 20 us,
       MAX_RTO 80 us) one probe went and then none for 569.8 us, while
       RTO_EXPIRIES counted 7. When the
       window update that follows the first probe is lost, the session
       therefore never learns that the window opened and sends nothing until
       the venue sends on its own.
     - serious
     - Fixed. After an expiry in a window of 0 the first go-back segment
       goes as one byte at una. Its grant leaves rd at una as the probe does,
       and its done pays off no ACK, so a delayed ACK still goes alone at una.
     - top-level tests ``zero-window-persist`` (a probe every 80 us for
       600 us), ``zero-window-rto-limit``, ``zero-window-probe-resent`` and
       ``zero-window-probe-taken``, which failed without the fix (seed 1)
       and pass with it on seeds 1 to 3
   * - R-61
     - The plan of the scheduler branch offers the decision whatever bk_tx's
       ready, withdraws it by registered terms only, holds a session from an
       abort or a drop pulse until its frames are done, and raises the RST's
       ready from a flop. Five cases were worked through it and its RTL and
       came out as the interface requires. An abort in the cycle of a grant:
       the request in R holds every grant but a retransmission's from R+1,
       the pulse comes at R+1 at the earliest, and an ended frame's done
       reaches the port at the pulse plus one at the earliest, from when the
       hold applies. Aborted dones that no pulse causes (a speculative
       reject, a failed early latch) belong to staging and early frames,
       which keep their session out of the pick until the done. A drop pulse
       that finds the go-back frame already out of the header slot misses the
       next grant, which loads a cycle later. With ready low for many cycles
       no staging or early offer is shown, because both need bk_tx idle and no
       decision in the cycle before. The RST's ready (grant plus one) and its
       earliest done (grant plus three) never meet in bk_rxp. The change
       alone leaves ``scale-users`` as it was (8,332, 3,230 and 302 users in
       passes 1 to 3, none left, 1,940 frames on both RTLs), so it was not
       the cause of that test's failure when the scheduler change was backed
       out. The fault left is one of timing. The ports run of bk_sch in
       ``make synth-units`` finds no path from an input to an output (the
       release has -656.0 ps, ``trx_snd_una`` to ``sch_bat_erl_grant``), but
       the grants still miss the output budget of 30 percent of the period
       by 25.6 ps, from a session's resend flag through the OR of the pending
       retransmissions and the session select of the withdrawal terms to
       ``sch_tx_valid`` and ``sch_ing_stg_grant``. Inputs miss by 263.2 ps
       (``con_sch_ctrl_session`` to the control sequence register) and the
       logic between registers by 107.7 ps.
     - low
     - Open. The branch lists the three misses among the known issues. The
       withdrawal of the shown decision should come from a few flops, for
       example by registering, with the decision, the masks of its own
       session and the pending-retransmission flag of the next cycle.
     - ``make synth-units`` (ports run of bk_sch) on the RTL of the
       scheduler branch and of the release. Top-level tests ``scale-users``,
       ``early-emit-retx``, ``goback-above-una``, ``rst-two-held``,
       ``rst-before-retx``, ``rst-mac-reset-retx``, ``rst-unmatched``,
       ``spec-abort-retx``, ``stranger-rst-clearing``,
       ``preempt-own-staging``, ``abort-no-skip-placed``,
       ``keepalive-retx-abort`` and ``ack-at-rewind``, which pass on the RTL
       of the scheduler branch, and ``measure-latency`` and
       ``measure-retx``, which give 42.32 and 26.41 ns and a worst resend
       start of 99.84 ns there, as on the RTL of the release
   * - R-62
     - The plan of the delayed-ACK branch offers a due ACK as a pure ACK once
       another session's frame is granted after it, or while more than one
       session has a due ACK and data. The pure-ACK class ranks above data,
       so the pure ACK goes first and the session's own data frame, which
       carries the same ack, follows it on the line. On ``scale-users``
       the engine sent 640 pure ACKs instead of 295, 165 of them within 2 us
       (median 28 ns) ahead of their session's data with the same ack
       against none before, and 81 users were still turned away after four
       passes, the failure for which the merged scheduler change was backed
       out (the change of R-61 alone passes). In ``measure-line`` 128 frames
       went in the 40 us window instead of 80, 98.17 instead of 98.43
       percent. ``delack-under-load`` passes with the change.
     - serious
     - Answered on the delayed-ACK branch (``63f63ae``, ``057eb60``): the
       rule is backed out, plan and RTL as released. A variant that let the
       last session of such a group ride on its data and made an ACK late
       only behind a frame with data (``d7b3480``) sent 560 pure ACKs, 212
       of them ahead of their own data, and left 294 users turned away by
       that branch's run, and was backed out too. ``delack-under-load``
       stays a known failure, and the README gives both sets of figures. A late or crowded ACK must ride
       on its session's data whenever that data is the next grant that can
       carry it, and go alone only when it cannot.
     - top-level test ``delack-rides-data``, which passes on the RTL of the
       release (18 pure ACKs, none followed by its data) and fails on that
       of the delayed-ACK branch (102 pure ACKs, 29 followed 28 ns later by
       their session's data with the same ack), and ``scale-users``, which
       fails on the latter
   * - R-70
     - The plan of the persist branch sends the probe byte again at every RTO
       expiry in a window of 0 and counts each expiry toward the retry limit,
       as the interface says for probes. The count is cleared only by an ACK
       that moves una, and a venue that keeps its window at 0 drops the byte
       and answers with ack = una. RFC 9293 section 3.8.6.1 requires the
       connection to stay open while the probes are answered. In
       ``zero-window-answered`` (MIN_RTO 20 us, MAX_RTO 80 us, RETRIES
       as at reset, window kept at 0 for 1,500 us) the eighth expiry, about
       620 us after the first probe, gives RST and CLOSED with cause 4 on the
       plan, while the venue answers every probe. The release RTL, which
       sends no probe after the first (R-60), gave 8 expiries, one RST and
       CLOSED within 600 us.
     - serious
     - Fixed. bk_trx reports an acceptable ACK at una that leaves the send
       window at 0, and bk_rtx then sets the retry count to 0 and lets the
       next expiry pass uncounted, so the limit counts unanswered probes for
       every RETRIES setting (Microarchitecture, bk_rtx, Retry count). The
       interface gives the same rule (Retransmission and congestion control).
       ``zero-window-rto-limit`` now loses the venue's answers after
       the first probe, because with every probe answered its reset
       contradicts the rule.
     - top-level tests ``zero-window-answered`` (fails on the release RTL,
       passes on the repair), ``zero-window-answered-limit1`` and
       ``zero-window-rto-limit``
   * - R-71
     - The plan of the receive event room lets bk_trx stop taking segments
       while it holds an event. A FIN at the head of bk_con's in-order
       control queue waits for its session to drain, and after an RTO rewind
       that needs the venue's ACK. With four control frames behind the FIN, a
       SYN-ACK at the head of the receive event queue waits for control room,
       five events behind it fill the queue and bk_trx holds the next one, so
       the ACK waits in bk_rxp and every session stops until a core reset.
       A command at the head of the command queue was a second way in if the
       select stage did not pass over it.
     - serious
     - The select stage passes over every item that waits for control room
       to take a receive event other than a SYN-ACK, which closes the
       command case. bk_sch takes a FIN from the control queue in the cycle
       it is shown and sends it as a request of its session, and every other
       control entry waits only on retransmissions, bk_tx and its own
       session settling, which closes the SYN-ACK case. FIN acknowledged now
       needs our FIN committed, because the FIN can go well after the state
       has moved.
     - unit testbench of bk_con for the pass over a full control queue;
       unit testbench of bk_sch (``make test-schrtx``) for a FIN owed behind
       a rewind with a SYN of another session granted meanwhile, and of bk_trx
       for an ACK of the data while the FIN is owed; top-level test
       ``fin-behind-rewind`` with the inputs of the case
   * - R-72
     - Cases of the receive-event room that came out as the plan says. The
       room at cycle t reflects the pushes up to t - 2 and the event decided
       at t is pushed at t + 1, so at most three pushes are missing and
       5 + 3 = 8. Segments pass bk_trx at least seven cycles apart, so only
       the FIN acknowledged and FIN pair pushes in adjacent cycles, and it
       also stays within 8. The room falling in the cycle of a decision leaves
       the event in its registers. With ``m_rsp_tready`` held for a long time
       bk_vrx starts a venue message only once it is whole, so a session event
       never waits on bk_trx, and RTO passes, retry limits and a core reset
       find no loop. With nothing held, the room falls only when the select
       stage stops, and receive events, ACK processing and the order path
       keep their cycle counts. A held event implies more than five events
       queued, so the close of a session at its last SYN timeout keeps waiting
       for it.
     - none
     - No fault found in these cases. The branch's RTL (``9c3fe2b``) was read
       for the same cases. It holds the FIN acknowledged and FIN pair in
       order with their codes whether the room falls before, between or
       after them, loads the event fields only in a pass that is not an RTO
       pass, and keeps the ready to bk_rxp an AND of flops.
     - top-level tests ``cmd-close-held`` (fails on the release, passes on
       the branch's RTL on seeds 1 to 3) and ``cmd-responses-held`` (passes
       there on seed 1), ``measure-latency-on`` (26.41 ns worst) and
       ``measure-retx`` (99.84 ns worst over 126 samples), both as on the
       release
   * - R-73
     - Cases of the resent zero-window probe that came out as the plan says.
       A window that opens in the cycle of the expiry, also with an ACK that
       moves una, leaves ``sch_rto_one`` set and cuts the go-back to the
       window. An ACK of the probe byte while the one-byte go-back is granted
       clears ``sch_rto_one`` and leaves a byte below una, as for any
       go-back. An abort's RST queued while probing withdraws the go-back at
       its grant and carries una. The resent byte is the byte at una, so
       snd_max stays una + 1 and pure ACKs and RSTs keep carrying una. The
       venue's answers to the probes count as duplicate ACKs, but each RTO
       pass of bk_trx clears the count and sets recover to snd_max, so no
       fast retransmit starts. A window that opens to less than one MSS is a
       window update, and the data from una + 1 waits under the silly-window
       rule as before. The later text (``a0b2d81``), whose grant of the copy
       leaves rd at una and clears ``sch_rto_one``, was worked for the same
       cases and for a window of 0 after the grant (nothing goes until the
       next expiry), a window that opens in the cycle of the grant (the copy
       goes as one byte and the go-back from una follows) and an ACK of the
       copy (rd is lifted to una).
     - none
     - No fault found in these cases. The retry limit of R-70 is unchanged
       by the later text.
     - top-level tests ``zero-window-ack-seq``, ``zero-window-dupack-rst``,
       ``zero-window-persist``, ``zero-window-rto-limit``,
       ``zero-window-probe-resent`` and ``zero-window-probe-taken``
   * - R-74
     - With the retry count set to 0 by each answer, a retry limit of 1 still
       reset a venue that answered every probe. The answer clears the count,
       the next expiry computes 0 + 1 and reaches the limit, so the RST went
       at the first expiry although no probe went unanswered.
     - low
     - Fixed. The answer also sets a per-session answered flag, and the next
       expiry consumes it with the count left at 0, so the limit counts
       unanswered probes in a row at every setting.
     - top-level test ``zero-window-answered-limit1`` (RETRIES bits 15:8 =
       1), unit testbench of bk_rtx (limits 3 and 1, an answer moved across
       an expiry)
   * - R-75
     - A close or abort held in SYN_SENT while a SYN-ACK matched before it is
       handled let the session open for the 11 to 74 cycles until the held
       command ran. ``con_ing_accept`` followed ESTABLISHED alone, so an
       order of the session accepted at the port in that window was admitted
       and, with a cutoff of 0, went ahead of the RST or FIN.
     - serious
     - Fixed. ``con_ing_accept`` stays low while the session holds a
       command, and the generation does not change on that exit from
       ESTABLISHED.
     - unit testbench of bk_con (no order admitted between the SYN-ACK and a
       held abort); top-level ``synack-abort-sweep`` and
       ``synack-close-sweep``, and ``synack-abort-orders`` with orders
       offered in every cycle of the window
   * - R-76
     - An open written right after a close or abort in SYN_SENT met the
       session in CLEARING, DRAINING or FIN_WAIT_1 when a SYN-ACK had been
       matched first, and was ignored with no event, as the interface says
       for an open of a session that is not CLOSED.
     - medium
     - No RTL change, because holding every later command until CLOSED would
       hold all commands through a TIME_WAIT. The interface now says to write
       the next open of a session once it has reported CLOSED (Session
       settings).
     - unit testbench of bk_con (an open behind an abort with no SYN-ACK);
       top-level ``synack-abort-reopen`` (open after CLOSED) and
       ``synack-open-early`` (open right behind the abort)
   * - R-77
     - After a close or abort of session A in SYN_SENT, an open of session B
       on A's partition was refused with cause 9 while A still waited for
       its segments, where it had been accepted when A closed at once.
     - low
     - No RTL change. The interface says that the partition of a closed or
       aborted session is free from its CLOSED event.
     - unit testbench of bk_con (B refused, then opened after A's CLOSED
       event)
   * - R-78
     - The plan let an abort replace a held close, while it also said that
       every later command of the session waits until the held one is done.
     - low
     - One rule kept: every command waits while any session holds a close
       or abort, and the abort then resets the session from the state that
       the close left.
     - top-level ``synack-close-sweep``, unit testbench of bk_con
   * - R-79
     - A session streams frames of one MSS back to back, and the third
       duplicate ACK puts R where bk_mac has taken the last beat of frame N
       and holds beat 0 of N+1 in bk_tx behind the FIFO's limit. The abort
       poisons the beat after it, N+1 is padded to 60 bytes behind N's tail,
       and the resend, which waits for both dones, starts 105.64 ns after the
       ACK. The plan's new row named this placement only for other kinds of
       frame.
     - serious
     - Partly fixed. N+1 cut after its beat 0 carries the withdraw mark and
       bk_mac drops it, because it never starts on one beat that is not a
       last beat. N+1 cut after a later beat can start before bk_mac sees
       the mark, so such a frame must still be kept off the line until the
       long frame's tail has left the FIFO. The 102.40 ns that the test
       measures is set by the resend's own path, because the dones of N+1
       and N+2 wait for the FIFO to take N+1's poisoned beat through the
       gap and start character (first beat in R+23).
     - top-level ``retx-own-next-frame``, known failing (102.40 ns with N+1
       cut at 76 bytes, in 1, 2 and 3 of 72 rounds on seeds 1, 2 and 3)
   * - R-80
     - With both pointer crossings at the full core period, a write limit of
       8 beats leaves no beat spare at a read inside a long frame, against 2
       with ideal crossings.
     - low
     - No change to the limit, which is the full-period round trip. A limit
       of 10 would add 5.12 ns to every placement behind a long frame's tail.
       The plan states the margin, and that clock latency does not enter,
       because the two clocks have no phase relation and the round trip is
       taken at its worst phase.
     - ``make formal`` (``limited``) for the limited full flag, and the MAC's
       checker in every top-level test with ideal crossings
   * - R-81
     - A session with a pure ACK, its FIN or another control frame of its own
       in bk_tx raised no abort for its resend or rewind, so a new-data frame
       of another session of up to 9,058 bytes went whole ahead of the
       resend, about 2.85 us after an RTO expiry.
     - serious
     - bk_sch raises the abort for every pending retransmission while bk_tx
       holds an abortable frame, whatever frames of its own the session
       waits for. The case then comes under the row of a short frame behind
       a long abortable one (109.94 ns).
     - ``make test-schtx``; the top-level test ``control-fin-held`` of the
       verification tests was not run on this change
   * - R-82
     - With the FIN owed rather than sent, an ACK of the data alone could
       count as the ACK of our FIN. A session in CLOSE_WAIT with every data
       byte sent and unacknowledged is closed, bk_con moves it to LAST_ACK,
       and an RTO rewind or a late ACK of the data comes before the FIN has
       committed. The ACK equals snd_max, bk_trx gives FIN acknowledged, the
       session closes and the clear drops the owed FIN, so the venue stays in
       FIN-WAIT-2.
     - medium
     - Fixed. bk_sch tells bk_trx per session that our FIN has committed
       (``sch_trx_fin_done``), and FIN acknowledged needs it.
     - unit testbench of bk_trx (``make test-rxptrx``, an ACK of the data
       while the FIN is owed) and the bound checker of bk_trx; top-level
       ``fin-owed-data-ack``
   * - R-83
     - The FIN and the keepalive probe sent again were picked lowest session
       first. A keepalive probe of session 0 that resends of other sessions
       abort again and again wins every grant of the class, and the owed FIN
       of session 63 waits for as long as the losses last.
     - low
     - Fixed. The class is picked in round robin from the session after the
       one granted last. The plan gives the FIN's take in one cycle, with
       ``sch_con_ctrl_ready`` high in the next.
     - unit testbench of bk_sch (``make test-schrtx``); top-level
       ``fin-behind-rewind`` and ``control-fin-held``
   * - R-84
     - The age of a due delayed ACK saturated at 7 ticks of 111.3 ns, so
       every ACK due for longer than about 0.7 us had the same age and the
       data pointer ordered them as before. An ACK that misses the bound of
       ``delack-under-load`` always has a saturated age.
     - medium
     - Fixed. The age has 5 bits on a tick of 64 cycles and saturates after
       3.45 us.
     - top-level ``delack-under-load`` and ``delack-load-sweep`` (both
       still known failing, with fewer late ACKs), and
       ``delack-jumbo-order`` for two ACKs due under a jumbo frame
   * - R-85
     - An aborted carrier sent its session's due ACK to the back of the
       order, because the grant set the age to 0 and the ACK counted as newly
       due after the abort.
     - low
     - Fixed differently from the proposal. The age keeps running, and the
       session is left out of the order only while its carrier is in flight
       or held after its done, so an aborted carrier's ACK keeps its age.
     - top-level ``delack-aborted-carrier`` (known failing, the younger
       ACK first in 1 of 5 rounds on seed 3)
   * - R-86
     - The plan gave the fire of a due delayed ACK as at most 10 cycles after
       its deadline, one or two short of the compare, group and register
       stages of bk_trx.
     - low
     - The plan gives 4 to 11 cycles (7.0 to 19.1 ns) after the cycle in
       which the clock reaches the deadline, stage by stage.
     - unit testbench of bk_trx (``make test-rxptrx``, a segment held 1,000
       ns behind another falls due DELACK after its arrival), and top-level
       ``delack-deadline-sweep`` for the deadline swept over 16 cycles
   * - R-87
     - The new row of the first pick level was built from the raw input
       ``trx_ack_pend``, on a unit that already misses from its inputs.
     - low
     - The request of bk_trx enters no new reduction. Whether the mark holds
       a candidate is registered a cycle ahead, and the mark adds one input
       to the existing AND, so a row can be empty for one cycle.
     - ``make synth-units`` of bk_sch on the RTL of this change alone
       (inputs -242.1 ps against -302.0 ps before, between registers
       -79.2 ps against -67.3 ps)
   * - R-88
     - The first form of the hold counted every stale run of the session. A
       rewind whose ACK of snd_max arrives in the cycle of the rewind or the
       one before leaves ``sch_rto_one`` set with nothing to send again, and
       every later grant of the session's own new data restarts the stale
       count and aborts that frame two cycles later, so the session's stream
       stops for good.
     - serious
     - Fixed. Only the stale run that the rewind starts holds new data
       (``sch_rewind_settling_q``, set at the rewind and cleared in the last
       cycle of that run).
     - ``make test-schrtx`` (una moved to snd_max in the cycle of the rewind
       and in the one before, then a batch that must be granted once and
       commit with no abort); top-level ``control-fin-held``
   * - R-89
     - With the same first form, after an RTO of our FIN every grant and done
       of the FIN and of the session's pure ACKs raised the abort, and cut
       other sessions' frames, staging frames among them, with no resend
       behind them.
     - medium
     - Removed by the fix of R-88.
     - ``make test-schrtx`` as for R-88, and top-level
       ``fin-retx-streaming``, whose FIN is dropped once while a second
       session streams and every frame of that session cut by the FIN's
       resend is sent again (seeds 1 to 3)
   * - R-90
     - At MSS 1,460 the frame on the line and the one in bk_tx's next slot
       take about 984 ns together, so a delayed ACK that falls due alone can
       reach DELACK + 1.03 us by construction, whatever the pick does.
     - medium
     - Not fixed. The README lists the delayed-ACK bound as missed under
       load.
     - top-level ``delack-under-load`` and ``delack-frame-edge`` (both known
       failing). The second places one segment's deadline from 20 ns before
       to 20 ns after a 1,460-byte frame's start in 2 ns steps, and an ACK
       whose deadline falls just before the start comes up to 1,008 ns after
       it, behind two frames (seeds 1 to 3).
   * - R-91
     - Carrier frames cut to 256 bytes while two or more ACKs wait spend 78
       bytes of line on every extra frame, so a full line loses order
       payload.
     - medium
     - The rule was backed out. On seed 1 it met the bound in
       ``delack-under-load`` but left 77 users turned away in
       ``scale-users`` and cut order payload by about 2.3 percent.
     - top-level ``scale-users`` and ``delack-under-load``
   * - R-92
     - An early frame whose batch no longer fits the window at a latch in
       cycle R, or a staging frame rejected by its verdict in R, keeps its
       unmarked poisoned beat when the pulse follows in R+1. bk_mac then
       starts and pads it, so the resend starts 93.76 ns after the third
       duplicate ACK, where the table gave 86.47 ns with the frame dropped.
     - medium
     - Row added to the table of the retransmission start (93.76 ns), and the
       least-margin rows name it. No RTL change, because the interface keeps
       the poisoned FCS for a frame cut first by its latch or verdict.
     - top-level ``early-latch-retx-sweep``, another session's third
       duplicate ACK swept in 1 ns steps across the latch of an early frame
       cut by a shrunk window, the resend at most 84.48 ns after the ACK and
       the cut frame poisoned or absent (seeds 1 to 3). The top level cannot
       place the trigger exactly one cycle after the latch, and the directed
       test-schtx case with the latch kill in the cycle before
       ``sch_tx_abort`` is not yet covered. The bound checker of bk_tx checks in every run that the
       mark follows the first cut (``a_head_withdraw``, ``a_pay_withdraw``).
   * - R-93
     - A SYN, FIN or RST of a session, or an ARP request or reply, is still
       not aborted, so behind a long frame's tail the resend starts up to
       109.94 ns after the third duplicate ACK, while the interface named two
       resends together as the only miss.
     - serious
     - Not fixed in the RTL. Each kind needs a rule for queueing it again
       once (no retry counted for a SYN or ARP request, snd_max unmoved for a
       FIN until it commits, no frame of the session after its RST, one more
       ARP reply). The interface now names this placement with the others
       that miss 100 ns, and the README lists it.
     - top-level ``preempt-syn``, ``preempt-fin``, ``preempt-rst``,
       ``preempt-arp-request`` and ``preempt-arp-reply`` (known failing)
   * - R-94
     - The pulse paragraph still counted a pure ACK among the frames of the
       requesting session that an abort does not end.
     - low
     - Text fixed. The list reads "its FIN or another control frame".
     - top-level ``preempt-ack``
   * - R-95
     - The interface said an aborted pure ACK is always sent again. When the
       resend of its own session carries the same ack, the resend pays off
       the pending ACK and no pure ACK follows, which RFC 9293 allows. An
       owed duplicate ACK is not paid off by the resend and still follows.
     - low
     - Text fixed in the interface (Retransmission). No RTL change.
     - top-level ``preempt-ack-own-delack`` (a cut delayed ACK paid off by
       its own session's resend) and ``preempt-ack-dup-owed`` (the owed
       duplicate ACK goes whole once after the resend), seeds 1 to 3
   * - R-96
     - The Speculation and Out-of-order segments sections still promised a
       poisoned copy on the line for a rejected speculative frame and an
       owed ACK, which a retransmission can now withdraw.
     - low
     - Text fixed in both sections. The harness's count of poisoned
       speculative frames in ``spec-rejects`` was not changed, and it passes
       on seeds 1 to 3.
     - top-level ``spec-abort-retx-sweep``, a rejected speculative frame
       moved from 100 ns before to 30 ns after another session's resend in
       32 rounds, poisoned or absent and never good, with the resend within
       87.04 ns (seeds 1 to 3)
   * - R-97
     - A withdrawn RST for a segment of no session is never reported taken
       only because its last beat clears the mark at the write, before
       bk_mac can pop beat 0 in a drop. The text did not say so.
     - low
     - The bk_mac paragraph on the mark states the dependence.
     - ``make test-mac`` (marked frames among the withdrawn ones, every mark
       reported once) and top-level ``rst-retx-abort`` (seeds 1 to 3)
   * - R-98
     - A first form of the repair cleared the answered flag in every cycle
       in which the session's window was above 0. The window can open just
       before the answered probe's timer runs out, and until the first
       segment from una restarts the timer (0.2 to 1 us, longer behind other
       sessions' frames) that expiry then counted. At RETRIES 1 it reset a
       venue that had answered every probe.
     - medium
     - Changed before it landed. The flag is cleared by the session's next
       commit, so an expiry before the first segment in the opened window is
       still one of the answered probe, and the 64 window compares are gone.
     - top-level ``zero-window-answer-reopen`` (seeds 1 to 3) and
       ``zero-window-answered-limit1``, and ``zero-window-update-sweep``,
       the window update placed from 2 us before to 2 us after the answered
       probe's next expiry at RETRIES 1 in 18 rounds (seeds 1 to 3)
   * - R-99
     - The first form broke the bk_rtx unit testbench, whose zero-window case
       expected the expiry after a window update to pass uncounted.
     - high
     - With the commit rule that expiry has no commit before it and passes
       uncounted again, so the testbench is unchanged. ``make test-rtx``
       passes (37,832 checks).
     - unit testbench of bk_rtx (limits 3 and 1)
   * - R-100
     - The bound checker of bk_rtx modelled the answered flag without the new
       writer, so it could not catch the old fault returning, and the retry
       count text of the microarchitecture still said that every writer of
       the flag touches the session.
     - low
     - The checker's flag is cleared at each commit, as the timer's is, and
       the text says that a commit of new data while the timer runs does not
       touch the session, so its clear can fall between compare and act.
     - every top-level and bk_rtx unit test (``a_rewind_below_limit``,
       ``a_giveup_after_limit``)
   * - R-101
     - The floor belongs to the session. A 4-tuple aborted on one session and
       opened at its CLOSED event on another session, never opened since reset
       or last used for another venue, keeps the hash ISS, and a venue segment
       of the old connection then draws the same RST into the new window as
       before the floor.
     - medium
     - The interface states that F belongs to the session and that a 4-tuple
       moved to another session must wait one maximum segment lifetime. No
       hardware keeps a floor per 4-tuple.
     - not yet covered: ``abort-under-traffic`` with the open on another
       session
   * - R-102
     - The text said that a segment of the old connection that meets the new
       one in SYN_SENT draws <SEQ=SEG.ACK><CTL=RST>. Only a SYN-ACK does, and
       any other segment is dropped, so a venue whose old connection survived
       an inexact RST answers every new SYN with a challenge ACK that the
       engine drops, and the open ends with cause 3.
     - medium
     - Text corrected. The RST for an unacceptable ACK of a segment other
       than a SYN-ACK in SYN_SENT (RFC 9293 section 3.10.7.3) is not built.
     - top-level ``syn-sent-bad-ack`` (known failing), unacceptable ACKs in
       SYN_SENT and a challenge ACK from the venue's surviving connection
       after a lost abort RST (seeds 1 to 3)
   * - R-103
     - The interface did not define F exactly. snd_max is not defined there,
       and bk_rtx's snd_max leaves out the FIN, so a reopen within one tick
       after a close could be expected at FIN + 1 where the engine gives
       FIN + 2. Reset meant only the core reset.
     - low
     - The interface defines F as the sequence number after the last one the
       connection sent, our FIN included, and names the core reset.
     - bound assertion ``a_iss_after`` against ``sch_snd_max``, unit
       testbench of bk_con, and top-level ``abort-under-traffic``, which
       checks every new ISS against the last number of the old connection
       on the line, and ``reopen-stale-rst``, which places the hash ISS from
       64 KiB below to 1 above the old connection's end and requires the
       hash where it is after F and exactly F + 1 otherwise, with no venue
       reset (seeds 1 to 3)
   * - R-104
     - The text gave two added cycles and an ARP request or SYN 17 cycles
       after the hash start. The RTL adds one cycle and pushes the frame 19
       cycles after the start, against 18 before.
     - low
     - Text set to the RTL, which registers the flags of both high halves
       so that the choice needs no carry chain. The added cycle moved the
       phase of every later frame and put one batch of ``early-emit-flush``
       0.31 ns past its 37 ns bound, so the first open after a core reset,
       which has no floor, writes the hash ISS in the cycle of the done
       pulse as before, and only an open with a floor takes the cycle.
     - unit synthesis of bk_con (``make synth-units``), top-level
       ``early-emit-flush`` and the reopen tests
   * - R-105
     - The line time given for the wrap limit was that of 2^31 bytes, not of
       2^31 - W with W up to 2^30, and the acceptance of a new SYN in
       TIME-WAIT was cited to RFC 1122.
     - low
     - The text gives 0.34 s with the largest window and cites RFC 6191.
     - text only
   * - R-106
     - The plan gave the resending session's own frame cut in bk_tx's header
       slot, and its own pure ACK, a done by R+5. While bk_mac ends one frame
       and starts the next, the transmit FIFO stays at its write limit for up
       to 6 cycles, so the poisoned beat is taken and the done comes only by
       R+10, and the resend's first beat in up to R+24 (105.60 ns after the
       third duplicate ACK).
     - medium
     - Text set to the design, and the interface lists the placement among
       those that miss 100 ns. An early done for a frame cut in the payload
       slot made ``retx-own-next-frame`` pass but let ``make test-schtx``
       abort frames without end, and was not kept. The same for the header
       slot is not built.
     - top-level ``retx-header-stall-sweep`` (known failing, 102.40 ns on
       seeds 1 and 3) and ``retx-own-next-frame`` (known failing)
   * - R-107
     - The control-frame row behind a long frame assumed the long frame's
       held beat written by R+2 and the control frame's beats taken one per
       core cycle. Through the FIFO stall both move, so the line frees about
       R + 71 ns and the resend starts about 118 ns after the third
       duplicate ACK.
     - medium
     - Text set to the worked figures, marked as worked by hand, and the
       interface gives up to about 118 ns. Aborting control and ARP frames
       (R-93) is the fix.
     - not yet covered: a sweep of the third duplicate ACK against a control
       frame behind a long frame in its gap. ``preempt-syn``, ``preempt-fin``
       and ``preempt-rst`` (known failing) sweep an RTO deadline across such
       frames on an otherwise idle line.
   * - R-108
     - Each open took bk_csr's counter RAM for a 16-cycle clear ahead of every
       counter event, and an open written meanwhile restarted the clear on its
       own session. Eight opens within 70 cycles after back-to-back aborts
       filled bk_vrx's eight-entry event FIFO and dropped an event, and the
       clears cut short left counters of the earlier sessions at the old
       connection's counts.
     - medium
     - Fixed. An open marks its session's 16 counters stale in a flag each
       and writes no RAM word. A stale counter reads as 0 and its first
       update adds to 0 and clears the flag, so opens take no RAM cycles.
     - top-level ``abort-under-traffic`` on seeds 1 to 5 (its bound
       assertion ``a_no_counter_overflow`` fired on seed 5 before), and the
       formal proof of the counter pipeline, which checks a chosen counter
       against its events since its last open for any sequence of opens
       (``make formal``). No top-level test reads a reopened session's
       counters after back-to-back opens.
   * - R-109
     - Reporting the done of a frame cut in bk_tx's payload slot at the cut
       ended bk_sch's wait between abort pulses while the poisoned beat was
       still in bk_tx. In the random traffic of ``make test-schtx`` that gave
       1,037 aborts against 98, one session's stream never acknowledged, and
       a resend below una.
     - high
     - Not taken. A form in which bk_tx drives a registered cut-wait level
       from the cut until bk_mac takes the poisoned beat, and bk_sch ends its
       wait only when that level is low, passed ``make test-schtx`` and
       ``retx-own-next-frame`` on seeds 1 to 3, but was not run through the
       full suite, and bk_tx's ports run fell to -42.0 ps. The README names
       its commit.
     - ``make test-schtx`` (with ``a_abort_waits_cut`` on that form) and
       top-level ``retx-own-next-frame`` (known failing)
   * - R-110
     - A frame of the resending session that the pulse does not end, because
       its last beat left bk_tx's payload slot in the request cycle or it was
       granted in that cycle, commits, and the resend waits out the stale
       mask and the pick. A long frame puts the first beat in R+21 or R+22
       (100.38 to 102.12 ns), and the session's own FIN granted in R puts it
       in R+27 (110.81 ns), which row R-81 placed under the 109.94 ns row.
     - medium
     - Not fixed. The bounds are worked by hand and no test places the FIN
       in that cycle. ``retx-own-next-frame`` measured 97.28 ns in the
       committed placement on seed 1.
     - not yet covered: a sweep of the third duplicate ACK against the
       session's own FIN grant behind a long frame
   * - R-111
     - An open does not always clear TX_BYTES and RX_BYTES. These byte
       counters bypass the counter queues, and a byte add of the same
       session in the cycle of the open is written after the clear and wins.
       A simulation of bk_csr alone left TX_BYTES at 100 after an open whose
       cycle held a segment event of that session, where one cycle earlier or
       later gave 0, and TX_SEGMENTS counted the same event for the new
       connection.
     - medium
     - Not fixed. In the open cycle the add should write 0 plus the amount.
       Software meets it only with an open written in the first cycle in
       which the session is CLOSED, which the interface allows.
     - not yet covered: an open swept against a segment event of the same
       session from 3 cycles before to 3 after, with both byte counters and
       the segment counter read
   * - R-112
     - The interface says only that session counters are cleared when an
       open is taken. Events still queued at the open (REJ_CLOSED, RX_DROPPED
       in CLEARING, the TX_SEGMENTS of a RST) then count for the new
       connection, and with a backlog the segment and byte counters can count
       one segment for different connections. Found by cycle counting, not
       simulated.
     - low
     - Not fixed. The interface should state it, or events of a previous
       connection should be dropped.
     - not yet covered: a top-level reopen under load whose model allows for
       the queued events
   * - R-113
     - The text said the falling-edge copy of bk_rtx's per-session settings and
       send windows holds however late the clock tree brings the edge. The
       copy samples at half a period plus bk_rtx's tree latency, so it holds
       only while that tree is less than about half a period later than the
       tree of the driving unit (bk_csr or bk_trx), less the flop's hold time.
     - medium
     - The text gives the bound. The layouts of bk_rtx put its tree 555 to
       581 ps after the edge at ``WC``.
     - ``make pnr-bk_rtx``: hold at ``BC`` met on every endpoint, the copy
       registers included (+12.1 ps on the final RTL)
   * - R-114
     - The unit testbench of bk_rtx changes these inputs at or just after the
       falling edge, while the chip changes them after the rising edge. A
       change in the falling edge's own time step races the copy, and one just
       after it is seen a cycle later than at the chip. The exact-cycle checks
       of the bench are loose enough to hide that cycle.
     - medium
     - The text says that a testbench must change these inputs after the
       rising edge. The bench still drives them at the falling edge. Only its
       RTO floor test waits a cycle before the open.
     - not yet covered: the bench driving the settings and windows after the
       rising edge, with the cycle in which ``rtx_sch_probe`` falls checked
       exactly against the top level
   * - R-115
     - The paths behind the copy have half a period, and the text gave no
       slack for them (RTO range compares, free-space compare, window
       compares, partition end).
     - medium
     - The partition end is added in s2 from registered base and size, off the
       half period. In the layout before that change these paths missed by up
       to 57.3 ps at ``WC``; on the final RTL none is among the worst paths of
       bk_rtx, which misses between registers by 51.8 ps elsewhere.
     - ``make pnr-bk_rtx`` (worst paths of the final RTL)
   * - R-116
     - The text did not say whether the copy registers are reset, which sets
       whether their clear pins have half a period of recovery.
     - low
     - The copy registers have no reset and take the inputs at every falling
       edge, also in reset. The text says so.
     - not yet covered: ``make gate-reset`` was not run on this RTL
   * - R-117
     - The early clocks of ``syn/pnr/early_clocks.tcl`` give a register that
       launches an output path its clock 250 ps early, which a register
       behind the copy would take from its half period.
     - low
     - bk_rtx does not take that hook, and the report check times every path
       with the skew that the tree builds.
     - ``make pnr-bk_rtx``
   * - R-118
     - bk_ing acknowledges a user table access two cycles after it. The text
       did not say that it takes a held request once. Read literally, a
       request still high in the cycles after the access would be taken
       again, and a late acknowledge could complete the next USER_CMD with the
       previous entry.
     - high
     - The text states one access in flight: bk_ing takes no request in the
       two cycles after an access for bk_csr, and bk_csr drops ``csr_ut_req``
       in the cycle after ``ing_ut_ack``.
     - ``a_ut_ack_has_req`` and ``a_ut_req_drops`` in bk_csr's checker, in
       every top-level test; ``registers`` (two user commands back to back).
       Not yet covered: a read of user 78 right behind a read of user 77 at
       the ports, and a unit case holding the request past the acknowledge
   * - R-119
     - The text did not say whether the order lookup also reads through the
       new register, which would move the check by a cycle and take 1.74 ns
       from the order latency.
     - medium
     - The lookups read the RAM as before, and the text says so. The check
       keeps its cycle.
     - ``measure-latency-on``; ``make test-ingbat`` checks the check's cycle
       on every order
   * - R-120
     - The busy bounds of USER_CMD in the interface could not be derived from
       the microarchitecture.
     - medium
     - The text gives the chain: request in the cycle after the write, access
       in the first free cycle, acknowledge two cycles later, request down in
       the next. USER_CMD reads busy for at most 6 cycles (3 without lookups),
       one more than before.
     - not yet covered: USER_CMD read in every cycle after the write, idle and
       behind back-to-back orders
   * - R-121
     - The text did not say what ``ing_ut_rdata`` carries with a write's
       acknowledge, nor whether a write changes USER_DATA.
     - medium
     - bk_csr loads USER_DATA only on the acknowledge of a read, as before,
       and the text says what the word carries after a write.
     - ``registers`` (user 77 written, USER_DATA cleared, then read back)
   * - R-122
     - bk_ing's two-cycle block is enough only if bk_csr drops the request in
       the cycle after the acknowledge, without registering the acknowledge
       first.
     - medium
     - bk_csr clears its request register from ``ing_ut_ack`` itself, and a
       checker now asserts that the request is low in the next cycle.
     - ``a_ut_req_drops`` in bk_csr's checker, in every top-level test
