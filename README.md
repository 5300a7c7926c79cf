# Balchik-TOE

Balchik-TOE is a 25 Gb/s Ethernet order-entry TCP engine for a trading ASIC.
It takes the orders of 16,384 users from a 256-bit AXI4-Stream, throttles each
user with a token bucket, batches orders per session under a cutoff timer,
sends them on up to 64 client TCP sessions (RFC 9293, IPv4) through its own
25G MAC, keeps every unacknowledged byte in a 256 KiB shared retransmission
buffer, and returns the venue's responses to each user. The RTL is
Verilog-2005, written for a 575 MHz core clock and a 390.625 MHz MAC clock.

```
              order ingress (AXI4-Stream 256)          response egress (AXI4-Stream 256)
                      |                                          ^
                      v                                          |
   +--------+    +--------+    +--------+               +--------+
   | bk_csr |    | bk_ing |<-->| bk_thr |               | bk_vrx |<--- local rejects, events
   +--------+    +--------+    +--------+               +--------+
   AXI4-Lite,      |    | written orders                     ^ in-order payload
   irq             |    v                                    |
                   | +--------+    +--------+   ACKs   +--------+    +--------+
       staging     | | bk_bat |--->| bk_sch |<---------| bk_trx |<---| bk_rxp |
       frames      | +--------+    +--------+          +--------+    +--------+
                   |     payload      | grants            |  una         ^
                   | +--------+    +--------+              v              |
    partitions --> | | bk_rtx |--->| bk_tx  |         +--------+          |
                   | +--------+    +--------+         | bk_con |  ARP, SYN-ACK, FIN, RST
                   +------------------>|              +--------+          |
                                       v                                  |
                              +-----------------------------------------+
                              |   bk_mac: TX and RX, FCS, async FIFOs   |
                              +-----------------------------------------+
                                         25GMII TX / RX (64-bit)
```

## Features

Each feature below passes its unit testbench and its top-level tests, except
where the known issues say otherwise.

- A register slice at the order port, whose ready comes from a flop, and a
  response port with a two-entry output buffer, so that its ready reaches
  only the buffer's read select.
- Ingress checks of every message against the user table and the venue
  profiles, local rejects with reason codes, per-session bounded queues that
  never hold up other sessions, and a 4 KiB staging buffer.
- Per-user and per-session token buckets in 2^-40 token/ns fixed point with a
  pipelined, shared refill multiply and forwarding between back-to-back orders.
- Batches closed by the cutoff timer, the MSS, an order-count limit or a flush.
- Early header emission: on an idle line and session with an MSS of window, a
  batch with a non-zero cutoff is granted two or three cycles before its
  deadline and sends beat 0 at once. Its IP length is latched in the cycle the
  batch closes (the deadline, or an earlier MSS, order-limit or flush close),
  and exactly that length is read from its partition. A batch that no longer
  fits the window at the latch ends after beat 0 with a poisoned FCS, uses no
  sequence space and is sent from its partition.
- Staging frames: an order on an idle session with a zero cutoff is sent from
  the staging buffer as a frame of its own, one cycle after its admitting
  verdict.
- The speculative fast path: with speculation enabled for its session, the
  staging frame starts before the verdict. A rejected order's frame ends with
  a poisoned FCS, consumes no sequence space, leaves a pending ACK pending and
  is counted in `SPEC_ABORTS`, and the reject reaches its user.
- A scheduler with retransmission, control, RST-reply, staging, pure-ACK,
  data and probe classes, round-robin across 64 sessions in a two-level pick,
  a send window of min(peer window, cwnd), and commits at the last unaborted
  beat. Retransmissions rank above every other class. Nothing of a session
  that is being reset is granted but its RST, no frame of a session starts
  beyond one that a retransmission aborted until the bytes between have gone,
  and every segment without data carries snd_nxt, also after a rewind, or
  snd_una while the venue's window is 0 and only the zero-window probe byte
  lies beyond it. New
  data that the sender's silly-window rule holds back goes after 14.2 to
  28.5 us.
- Retransmission preemption: a resend or rewind request aborts a new-data,
  early, staging or window-probe frame, a keepalive probe and a RST for a
  segment of no session on its way to the line, the resending session's own
  staging frame included. The aborted frame ends with a poisoned FCS and its
  terminate and consumes no sequence space. Its bytes leave later from the
  partition in stream order, and an aborted probe or RST is sent again. A
  retransmission never aborts another one.
- Segments built from header fields with both checksums, and payload sums from
  16-bit prefix sums per 32-byte row of the retransmission buffer.
- A 256 KiB retransmission buffer with 4 KiB to 256 KiB partitions, ACKs at
  any byte, RFC 6298 timers with Karn's rule and backoff, an RTO floor from
  10 µs to 1 s and a retry limit that resets the session. After an RTO one
  segment is resent, cut to the usable window however small, and the rest
  waits for an ACK that moves una. A resent segment that an ACK passes before
  it starts on the line is dropped. A written RTO range applies to a running
  timer at once. Our FIN is covered by the same timer in FIN-WAIT-1, CLOSING
  and LAST-ACK.
- NewReno fast recovery (RFC 6582 with RFC 5681): fast retransmit on the third
  duplicate ACK, one resend per partial ACK from any byte, cwnd set to
  ssthresh on the full ACK, and an RTO that ends recovery with a cwnd of one
  segment. A session can turn congestion control off.
- A receive path whose frames become visible only after the FCS, both
  checksums and the 4-tuple match pass, with a 32 KiB receive ring that takes
  a second 9,000-byte segment while the first drains, 128 descriptors for the
  minimum-size frames that arrive meanwhile, and per-session receive
  state with duplicate-ACK counting, window updates, and delayed and
  piggybacked ACKs. The delayed-ACK timer runs from the segment's arrival,
  and due ACKs ride on their sessions' data oldest first. Every out-of-order segment is dropped with a duplicate
  ACK of its own that carries no data (RFC 5681 section 2), sent ahead of the
  session's new data whatever it has waiting, with up to 127 owed per
  session.
- Active open with MSS and window-scale options and a static or ARP-resolved
  next hop (a request at open, retries every ARP_TIMEOUT, a close with cause 7
  when none answers, and every later reply or gratuitous ARP from the next hop
  followed), requests for the station's address answered from a queue of four
  requesters (ARP_DROPS counts requests that find it full), and orderly close
  through TIME-WAIT, abort and peer reset.
- Keepalive probes (RFC 9293 section 3.8.4) after an idle time that every
  segment from the peer restarts, held while data is unacknowledged, and a
  reset with cause 5 after the configured number of unanswered probes. After
  a reset the session's CLOSED event follows the hand-over of its RST to the
  MAC, and the RST is on the line at most 300 ns after the event.
- A RST for every TCP segment that matches no session and carries no RST
  (RFC 9293 section 3.10.7.1), sent to the segment's source MAC, address and
  port. Two are held at a time, both ahead of new data, pure ACKs, staging
  frames and early starts, a pending retransmission goes first and aborts
  one on its way to the line, which is then sent again, and RX_UNMATCHED
  counts every such segment.
- Venue messages reframed across segments and routed to their users, and
  host-injected session messages that bypass the throttles.
- A 25G MAC with the shared-register CRC and async FIFOs. The flush handshake
  between the clock domains (bk_mac_flush) restarts in both domains on a reset
  of either, and a frame cut by either reset is padded to 60 bytes and ends
  with a poisoned FCS and its terminate, as does a transmit underrun. The
  transmit FIFO takes at most 8 beats ahead of the line, the pointer round
  trip at the stated clocks, so an abort waits for 20.48 ns of line. After
  a MAC reset a frame whose start character arrives from the third MAC cycle
  on is received, and one that started earlier is dropped and counted once in
  MAC_RX_OVERFLOW.
- A register block with counters, interrupts and indirect table access, and a
  C header in `sw/bk_toe_regs.h`. A CMD write is held until the engine has
  room for the command.

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing the
packages it needs. It runs lint, the elaboration check and the equivalence
proofs of deliberate test bugs first, then the rest side by side:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file list `rtl/bk_toe.f` |
| `make test` | the unit testbenches, then the top-level harness with its measurements |
| `make elab` | the synthesis front end reads the design under chip rules: no latch, loop, undriven or multiply driven net |
| `make coverage` | the unit and top-level tests again with line and branch coverage, merged, and the cover points |
| `make formal` | proofs of the async FIFO, with and without resets (unbounded with resets on two entries, bounded at 48 steps on four) and with the writer's fill limit, of the counter pipeline at small sizes, and of the checksum add |
| `make mutants` | the drawn deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree (`make mutant-proofs` and `make mutant-tests` run the proved and the tested rows apart) |

On 8 cores `.ci/run` took 24.8 minutes on commit `01f5ea6`, with the four
formal proofs running side by side, within the aim of about half an hour.
With the tests added since, it took 81 minutes on commit `2ffad7b` and
57 minutes on commit `a796571`, with the proofs of deliberate test bugs first.
That run passed every step but the top level, where `early-emit-flush` failed
(a batch 0.31 ns past its 37 ns bound, because the ISS floor's added cycle
moved the phase of every later frame). Commit `9244c46` takes that cycle only
when a floor applies. On it `make test-top` ran every top-level test but
`delack-range` (known failing, still running when the run was stopped), and
none failed outside the known lists, but the whole `.ci/run` was not
repeated.

The top-level tests are grouped by area in `dv/top.mk` (core, fast path, loss
recovery, link and connections, scale and range ends). Tests that fail on the
design as it stands are in the `KNOWN_*` lists there and in the known issues
below. They run in every CI run and are reported, but do not fail it.

Outside CI: `make soak SEEDS="1 2 3 ..."` runs the random soak on more seeds,
`make model` runs the protocol models, `make synth` and `make synth-units`
synthesize the design, `make synth-paths` groups the failing endpoints of
`make synth` by unit, `make pnr` lays out the design block by block at full
size (the twelve units, the time base and the reset synchronizer, several at
once) and proves each routed netlist equal to its RTL, `make gate-reset` and `make gate-test` run the
synthesized netlist from unknown values and in a top-level test,
`make test-top-sim` runs the top-level harness in the
team's simulator and `make formal-sim` runs the proofs' properties as
concurrent assertions in it. Which tool runs each step, and the tool
versions, are in `tools/README.rst`.

The documents are in `doc/`: `interface.rst` specifies the ports, messages and
registers, `microarchitecture.rst` the units, the signals between them and the
order-to-wire cycle budget, `verification.rst` the testbenches, top-level
tests, protocol models, proofs and deliberate test bugs, `implementation.rst`
the synthesis and layout results, and `design_review.rst` the reviews of the plan, the
order-to-wire path and the retransmission start.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Order latency, speculation off | at most 45 ns | 42.18 ns worst over 24 orders, 12 in each phase of the decision cycle (24.3 core cycles), met | `make measure-latency` |
| Order latency, speculation on | at most 32 ns | 26.08 ns worst over 24 orders (15.0 core cycles), met | `make measure-latency` |
| Line utilization, 64-byte orders saturating 64 sessions, MSS 1,460 | at least 98% | 98.43% (80 frames in 40 µs), met | `make measure-line` |
| Retransmission start after the third duplicate ACK or RTO expiry | within 100 ns | worst 89.60 ns on seed 1 (126 samples), after the third duplicate ACK behind a new-data frame. The test does not sample the placements that miss, up to about 118 ns by the cycle table and 102.40 ns in `retx-own-next-frame` (known issues); missed | `make measure-retx` |
| Bucket bound, 1 to 10^7 orders/s, bursts 1 to 65,535, up to 1,000 s of time base | short by at most one order | worst 1.00 order over the original cases (`measure-bucket`) and 0.54 order at 10^7 orders/s with a burst of 65,535 (`measure-bucket-range`), met | `make measure-bucket`, `make test-top` (measure-bucket-range) |
| Core clock, synthesis at the slow corner | 575 MHz, no negative slack | -142.3 ps on the full design on the RTL of this commit, all between registers, worst in bk_sch; missed | `make synth` |
| MAC clock, synthesis at the slow corner | 390.625 MHz, no negative slack | +99.2 ps on the full design on the RTL of this commit, met | `make synth` |
| Batch deadline to start character with early header emission | no figure given | 33.73 to 36.09 ns worst per test over the batches of the early-emit tests (at most 20.8 core cycles), against about 38 to 42 ns through the partition route | `make test-top` (early-emit-after-latch, -mss, -count, -flush) |
| Layout block by block at both corners, each routed netlist proved equal to its RTL | every net routed, no DRC violation from the router, no negative setup or hold slack at WC and BC | Every block routes every net and is proved equal to its RTL, and all but bk_ing with no router violation. bk_mac, bk_tx, bk_vrx, bk_timebase, bk_rst_sync, bk_thr, bk_rxp and bk_bat pass every check. bk_csr (-103.4 ps), bk_con (-58.2 ps), bk_trx (-100.6 ps), bk_ing (-41.5 ps, and one router violation on a VDD shape), bk_sch (-176.9 ps, and hold -8.9 ps at WC and -18.4 ps at BC) and bk_rtx (-339.7 ps) miss setup at WC, and bk_sch, bk_rtx and bk_csr recovery at WC; `make pnr` was not run on the whole list, and the rows and their commits are in Layout of the final RTL in `doc/implementation.rst`; missed | `make pnr`, `make pnr-UNIT` |
| Synthesized netlist started from unknown values | every control output known after reset | 10 of 10 control outputs known for 1,200 core cycles after reset (stream valid, ready and last, register port valids and readies, interrupt, 25GMII control) on the netlist of commit `2ffad7b`, met | `make gate-reset` |
| Synthesized netlist in a top-level test | one test passes | `first` passes on the netlist of commit `76f8b4d` with the project's macro models (2,280 s on a loaded machine), met | `make gate-test` |
| Line and branch coverage | at least 90% | 99.4% of lines, 98.3% of branches, no exclusions, in `.ci/run` on commit `13125a7`, met | `make coverage` |
| Cover points, including the range ends | every one hit | 58 of 58 in `.ci/run` on `13125a7`, met | `make coverage` |
| Deliberate test bugs | every one caught, at most two waived | 27 of 32 caught, 4 proved equivalent and 1 waived in `.ci/run` on `b5eb630`, with the proofs run first beside lint and elaboration (`make mutant-proofs`); the proof of mutant 13 had run out of its search twice while the tests ran beside it, met | `make mutants` |
| Random soak, 64 sessions, faults both ways, resets of each domain | no failure | seeds 1 to 16 pass on commit `13bda74` (`make soak`), and seeds 1 to 3 in CI | `make test-top`, `make soak` |

The latency, line, bucket and retransmission figures were measured again on
seed 1 by the top-level tests of the make targets named, in `.ci/run` on
commit `13125a7`, whose RTL is that of `76f8b4d`; `measure-line` and
`measure-bucket` give the figures of before, and `measure-bucket-range` is
from `.ci/run` on `7223f8b`. The soak seeds beyond 3 were run on `13bda74`. The
coverage and cover points are those of the same `.ci/run`, which also
passed `make formal`. The deliberate test bugs are from `.ci/run` on
`7223f8b`, because the run on `13125a7` had not finished them when this was
written. The synthesis, netlist and layout figures name their commits (see
`doc/implementation.rst`).
The unit testbenches print their own figures, for
example the MAC's transmit latency of 4.70 to 5.66 MAC cycles
(`make test-mac`) and 7.76 bytes a cycle through `bk_vrx` (`make test-vrx`).

## Release status

Release 1.0 is not declared. The release runs were made on the RTL of commit
`13bda74`. Since then the faults found at the ports have been repaired, among
them every one that lost or misordered data: segments after a session's RST,
commands dropped by a full queue, a sequence hole after an aborted frame,
go-back segments below una, venue messages lost after a reset for a
forbidden length, the sequence numbers of RSTs and ACKs after an RTO and in
a window of 0, a staging frame that underran the MAC behind a held response
stream, a RST for no session lost at a MAC reset, zero-window probes not
sent again, and events of the receive path lost when closes were written
back to back behind a held response stream. Each has a top-level test.

On the RTL of this release candidate a FIN no longer holds up the control
frames of other sessions, so the receive path cannot stop behind it
(`fin-behind-rewind`, `control-fin-held`), a venue that answers every
zero-window probe keeps its session (`zero-window-answered`,
`zero-window-update-sweep`), and a session whose window opened after an
answered probe is reset at exactly its retry limit
(`zero-window-answer-reopen`). A close or abort that meets a SYN-ACK in
SYN_SENT always leaves the venue a RST or a FIN (`synack-abort-sweep`,
`synack-close-sweep`). A reopened session's ISS lies above every sequence
number of its previous connection, so a RST for a late venue segment of the
old connection can no longer reset the new one (`abort-under-traffic` on
seeds 1 to 5, `reopen-stale-rst`), and opens no longer hold back counter
events, which back-to-back opens had made bk_csr drop. A retransmission
withdraws a frame that it cut before the frame started on the line, and
aborts pure ACKs, so a resend behind a pure ACK starts within 100 ns
(`retx-behind-ack`, 89.60 ns, `preempt-ack`, `preempt-ack-own-delack`,
`preempt-ack-dup-owed`). SYN, FIN and RST frames of a session and ARP frames
are still not aborted, and a resend that cuts a frame that has started behind
a long frame's tail, or waits for the session's own frame through the
transmit FIFO's gap stall, still misses 100 ns (`retx-own-next-frame` and
`retx-header-stall-sweep`, 102.40 ns). Delayed ACKs are late under load and
when due just before a full frame starts (`delack-under-load`,
`delack-load-sweep`, `delack-range`, `delack-frame-edge`), and behind a
carrier that a resend cut a younger due ACK went first once
(`delack-aborted-carrier`, seed 3). In SYN_SENT a segment with an
unacceptable ACK other than a SYN-ACK draws no RST (`syn-sent-bad-ack`).

Every output of bk_sch, bk_ing, bk_rxp and bk_con leaves a flop, bk_rtx
routes with its settings sampled at the falling edge, and eight of the
fourteen blocks that `make pnr` lays out pass every check. The full design
still misses the core clock, and six blocks miss timing in layout (known
issues).

A venue that took the zero-window probe byte drops the RST of an abort
(`zero-window-probe-taken-abort`). No other run shows order or response data
corrupted, lost or stopped. Each miss is in the known issues below.

## Known issues

Each line is a test that fails, a target that is missed, a feature that is
not built or a weakness found by a test or a review. The failing top-level
tests are in the `KNOWN_*` lists of `dv/top.mk`.

- Synthesis at 575 MHz misses on the full design by 142.3 ps on the RTL of
  this commit (`make synth`, 977,064 cells), every failing path between
  registers inside one unit (inputs +260.9 ps, outputs +337.6 ps). The worst
  ends are in bk_sch: its FIN bounds (`sch_fin_upper_q`, from the decided
  session, -142.3 ps) and its offer and grants (from `sch_block_new_q`,
  -122.1 ps), then bk_con's write-back event (-111.7 ps) and bk_bat's asked
  flags from the time base (-101.2 ps). The MAC clock meets by 99.2 ps.
  `make synth-paths` was not run on this RTL.
- The constraints split the period between two units into 30 percent for
  the driving unit's output, 10 percent for the wire and 60 percent for the
  receiving unit's input, with an output held 50 ps after the edge to match
  the input's hold budget. `make synth-units` was not run on the RTL of this
  commit. In the units' own ports runs of this round, bk_sch misses from its
  inputs by 210.1 ps (`ing_sch_stg_session` into `sch_offer_q`) and between
  registers by 5.8 ps, and bk_ing from its inputs by 138.9 ps, while their
  outputs meet, and bk_rxp meets (+141.7 ps). On `74c8953` bk_rtx missed
  from its inputs by 110.2 ps and between registers by 55.7 ps, bk_bat from
  its inputs by 170.8 ps before its changes, and bk_con, bk_csr, bk_thr and
  bk_trx met.
- Layout (`make pnr`, block by block at full size): bk_csr, bk_con, bk_trx,
  bk_ing, bk_sch and bk_rtx miss, so `make pnr` fails. Each block routes
  and is proved equal to its RTL. A unit laid out
  alone times its ports against the ideal clock edge, while its registers
  see a clock tree of 300 to 580 ps, so a flop-driven output, due 471.7 ps
  after the edge, misses unless its flop sees the clock early, and every
  input needs hold delay. Best figures at `WC` (Layout of the final RTL in
  `doc/implementation.rst`): bk_csr setup -103.4 ps at its `cfg_*` outputs
  and recovery -53.1 ps; bk_con -58.2 ps at flop-driven outputs and -9.4 ps
  between registers; bk_trx -100.6 ps at `trx_rcv_nxt`; bk_ing -41.5 ps
  from the input `rtx_ing_free_seq` with one router violation on a VDD shape
  of M5 (-26.0 ps and no violation on `df4c375`, before its last changes);
  bk_sch -176.9 ps at flop-driven outputs,
  -51.8 ps between registers, hold -8.9 ps (`BC` -18.4 ps) on inputs of
  `trx_snd_una` and recovery -24.4 ps; bk_rtx -339.7 ps at its outputs
  (clock 555 to 581 ps), -51.8 ps between registers and recovery -50.6 ps.
  The early clocks of `syn/pnr/early_clocks.tcl`, which make bk_thr pass,
  did not finish their search within 30 minutes on bk_con and bk_sch, cost
  bk_ing more hold padding than they saved, and were not tried on bk_rtx and
  bk_csr. bk_con and bk_trx were not changed in this round.
- bk_rtx's unit testbench changes the settings and send windows that bk_rtx
  samples at the falling edge at or just after that edge, not after the
  rising edge as the chip does, so a change can race the sample or be seen
  a cycle late (R-114 in `doc/design_review.rst`, not yet covered).
- The user table acknowledge now comes two cycles after the access, so
  USER_CMD reads busy for up to 6 cycles (3 without lookups), one more than
  before. No test checks that bound, nor a read right behind another read at
  the ports (R-118, R-120).
- The retransmission start does not hold 100 ns by construction after the
  third duplicate ACK in two placements (Retransmission start in
  `doc/microarchitecture.rst`), both with a frame padded to 60 bytes behind
  the tail of a long frame that the abort cannot shorten. An abortable frame
  cut behind such a tail (a RST for no session, a keepalive probe, a pure
  ACK, or a new-data, staging or early frame) carries the withdraw mark on
  its poisoned beat, and bk_mac drops it when it sees that beat before the
  frame's start, which always holds for a frame cut after its first beat.
  One cut after a later beat can start first and puts the resend at up to
  105.64 ns. A control or ARP frame queued behind the tail, which is not
  aborted, puts it at up to 109.94 ns, and at about 118 ns when the long
  frame ahead of it is cut while the transmit FIFO is held at its write
  limit. A frame or pure ACK of the
  resending session whose poisoned beat waits while the transmit FIFO is
  held at its write limit through the gap and start character of the frame
  ahead puts it at up to 105.60 ns, because the resend's grant waits for
  that frame's done. A review found that a frame of the resending session
  that the pulse does not end, because it left bk_tx in the request cycle or
  was granted in it, delays the resend by the stale mask: a long frame to
  100.38 to 102.12 ns, and the session's own FIN to about 110.81 ns, worked
  by hand and not sampled by any test (Design review, R-110). After the RTO
  deadline every placement holds, the worst at about 85 ns. `retx-own-next-frame` samples the
  first placement (known issue below). `retx-behind-ack` now passes, with
  the worst resend 89.60 ns after the third duplicate ACK on each of seeds 1
  to 3 (26 rounds each), against 104.96 to 107.52 ns before pure ACKs were
  aborted. `rst-retx-abort` passes on seeds 1 to 3, its worst resend 78.72
  to 81.28 ns after the RTO deadline as the harness takes it (the
  original's start character plus the RTO), and is off the known list. An
  early or staging frame that its own latch or verdict cut
  keeps its poisoned FCS on the line, as the interface states
  (`early-emit-window` and `spec-rejects` pass on seeds 1 to 3).
- A retransmission never aborts another one, so when two sessions retransmit
  within a few nanoseconds of each other the second starts up to about 560 ns
  after its trigger behind a first resend of 1,460 bytes. The interface gives
  this case and the placements above, but for the session's own committed
  frame and FIN, as the
  ones in which the 100 ns does not hold.
- Five `preempt-*` tests fail (`preempt-syn`, `preempt-fin`, `preempt-rst`,
  `preempt-arp-request`, `preempt-arp-reply`), because a retransmission does
  not yet abort a SYN, FIN or RST of a session, or an ARP request or reply on
  its way to the line: such a frame granted before the resend request goes
  whole, and no round of the sweep cuts one (27 rounds each on seed 1).
  Every other check of these tests passes. Each kind needs a rule for
  queueing it again once, which is not written yet. `preempt-ack` passes on
  seeds 1 to 3, with the pure ACK cut on the line in 2 to 4 of 25 rounds and
  sent again once in each.
- `delack-under-load` fails: with 64 sessions sending short frames in turn,
  1 of 148 delayed ACKs goes later than DELACK + 1 us, 3.28 us after the
  venue's data with DELACK 2 us (seed 1), against 6 of 148 and 6.85 us
  before the timer ran from the segment's arrival and due ACKs were served
  oldest first. The late ones fall in the heaviest round, where 8 to 11
  sessions have a due ACK and new data at once. Each ACK rides on its
  session's own frame, of up to 1,460 bytes, so the last of them waits for
  the frames of the ACKs that fell due before it, and no order of data frames
  holds the bound there. Two rules that offered such a crowded ACK as a pure
  ACK met the bound (146 measured, none late, worst 2.58 us) but sent up to
  640 pure ACKs in `scale-users` against 295, many right ahead of their
  session's data with the same ack, and left 81 and 294 users turned away
  there after four passes (review row R-62). Carriers cut to 256 bytes while
  two or more sessions had a waiting ACK met the bound on seed 1 (146
  measured, none late, worst 2.64 us; 1 of 145 late on seed 2) but left 77
  users turned away in `scale-users` and cut order payload on the line by
  about 2.3 percent, and were backed out. At MSS 1,460 the frame on the line
  and the one in bk_tx's next slot already take about 984 ns, so a due ACK
  can miss DELACK + 1 us by construction even when it falls due alone.
- `delack-frame-edge` fails (`KNOWN_PLACE`). When a delayed ACK falls due
  2 to 20 ns before a 1,460-byte frame of another session starts on an
  otherwise idle line, the ACK waits behind that frame and the next one and
  starts up to 1,008 ns after its deadline, 300 ns past the delayed-ACK bound
  of the test plan, in 9 of 21 rounds on each of seeds 1 to 3 (review row
  R-90). A deadline that falls after the frame's start is met.
- A keepalive probe that a MAC reset flushes from the MAC before the line
  takes it is not sent again and counts as unanswered, so with one allowed
  probe (KEEPALIVE bits 31:28 = 1) a session can be reset without a probe
  reaching the peer. Sending it again needs bk_sch to mark the probe as owed.
- A RST for no session that waits for bk_mac's report of its first beat
  still counts as one of the two held, so a third segment for no session
  that arrives in that time gets no RST and is only counted.
- A fast-retransmit resend that an ACK passes while it waits in bk_tx is
  still sent. Only a segment sent again after an RTO is dropped there,
  because dropping a resend would roll rd back to the old una and send every
  byte in flight again.
- A CMD close or abort in SYN_SENT closes the session only once the
  segments matched before it have been handled, 12 to 75 cycles after the
  command, and no later command is taken meanwhile. After the last SYN
  timeout the session closes 64 to 131 cycles after the deadline. Both take
  longer while a segment of the session is still in the receive path.
- `zero-window-probe-taken-abort` fails. While only the zero-window probe
  byte lies beyond snd_una, the RST of an abort carries snd_una. A venue
  whose window update was lost, and which took the probe byte, drops that
  RST as below its window, and its side stays open until it sends again.
  No single sequence number suits both a venue that dropped the probe byte
  and one that took it (review row R-59).
- The sender's silly-window override releases held-back new data after 14.2
  to 28.5 us, far below the 0.1 to 1 s that RFC 9293 section 3.8.6.2.1
  suggests, so that a window smaller than the MSS and half the largest window
  seen holds a stream for at most about three RTOs at the shortest RTO. The
  interface gives no override time, and no test measures it.
- The transmit engine of bk_mac is reset by the last of 12 flops that delay
  `mac_rst_n` and have no reset of their own, so after a MAC reset of fewer
  than 12 `mac_clk` cycles at power-up the engine's state is unknown for up
  to 12 cycles. The underrun event is known from reset.
- The unbounded formal proof of the async FIFO with resets of either side is
  decided on a FIFO of two entries, which `doc/verification.rst` argues is
  enough. On the shipped four entries it was not decided in 45 minutes, and
  the bounded proof covers it to 48 steps (`make formal`).
- `delack-load-sweep` fails and is listed in `KNOWN_PROBE`. It finds delayed
  ACKs later than its bound under every load but the lightest (106 of 287 on
  seed 1, against 116 of 294 before the timer ran from the segment's arrival
  and due ACKs were served oldest first), each behind data frames that other
  sessions with due ACKs started after its deadline. The test allows no such
  frame, while an ACK that rides on its session's data waits for the
  carriers of the ACKs that fell due before it. `delack-range`
  (`KNOWN_PROBE`) fails the same way at DELACK 0 with all 64 sessions
  sending: 247 of 502 venue data segments are acknowledged past the bound,
  the worst 24.4 us after the segment's last byte (seed 1, against 252 of
  495 and 22.4 us before). Its half at the largest DELACK was not run on
  this RTL.
  `staging-rsp-sweep` and `rst-mac-reset-sweep` pass.
- At the stated clocks MAC_TX_UNDERRUN and the TX_UNDERRUN interrupt cause
  stay 0, and a receive FIFO overflow happens only at a MAC reset. A bound
  checker asserts both in every top-level test, and `mac-overflow-underrun`
  saturates both directions, but neither is proved.
  An underrun below the stated clock ends its frame as an abort does (padded,
  poisoned FCS, terminate), which `make test-mac` checks with the core side
  starved. The frame has already committed, so its bytes go again only by
  the peer's duplicate ACKs or the RTO.
- The 128 receive descriptors cover the minimum-size frames that arrive while
  one 9,000-byte segment is copied. With the response stream held back
  longer, segments can still be dropped, and RX_RING_FULL counts them
  (`ring-full`).
- While a session owes duplicate ACKs for dropped segments, none of its new
  data is granted, so its next order waits for up to 127 ACKs of 64 bytes
  (about 3.4 us of line at the worst).
- Synthesis turns 181 register bits into constants (for example unused
  read data bits of a RAM wrapper), taking a power-up value for those that no
  reset sets. A simulation of the netlist from unknown values does not show
  such a bit (`make gate-reset` checks only the control outputs).
- A review of bk_csr found that an open does not clear TX_BYTES or
  RX_BYTES when a byte add of the same session falls in the open's cycle,
  because the add is written after the clear (Design review, R-111, seen in
  a simulation of bk_csr alone). Software meets it only with an open written
  in the first cycle in which the session is CLOSED. Events still queued at
  an open count for the new connection, which the interface does not say
  (R-112).
- The user table and the user buckets are RAMs that a reset leaves as they
  were. Software must write every entry it uses before it opens a session.
- One deliberate test bug is waived: a reset value that bk_sch_win shows for
  one clock after reset, when no session can be open.
- Gaps in the top-level tests: 10^7 orders/s with a burst of 65,535 runs over
  1.5 ms rather than 1,000 s of time base, and the mix of partition sizes that
  fills 256 KiB uses 8 sessions, because 64 sessions of at least 4 KiB each
  can only fill it at 4 KiB each, which `sessions64` and the soak run.
- `retx-own-next-frame` fails. In 1, 2 and 3 of its 72 rounds on seeds 1,
  2 and 3, the third duplicate ACK arrives 48 ns before the end of a
  1,460-byte frame whose tail is already in the MAC, the resend cuts the
  session's next frame after 76 bytes, once it has started on the line, and
  starts 102.40 ns after the ACK's last byte. The withdraw mark does not help
  a frame that has started. Before the mark the same test failed in 1 round
  on each seed, at the same 102.40 ns (on seed 2 in round 57, with the ACK
  45.4 ns before the end and the frame cut after 84 bytes). With the mark the
  ACK of the same rounds lands up to 5 ns from where it landed before, and
  the cause of that shift was not traced. A trace of round 54 on seed 1
  shows that the resend's own path sets the start, not the line: the FIFO,
  held at its write limit through the gap and start character, took the
  cut frame's poisoned beat only in R+7, the dones came in R+8 and R+9 and
  the resend's first beat in R+23 (Retransmission start in
  `doc/microarchitecture.rst`). Reporting the done of a frame cut in bk_tx's
  payload slot at the cut made the test pass on seeds 1 to 3 but let the
  random traffic of `make test-schtx` abort frames without end, so it was
  not kept. A second form (`240f986`, recorded in main's history by
  `2a310b0` without its changes) also holds bk_sch's wait between abort
  pulses on a registered cut-wait level from bk_tx. With it
  `retx-own-next-frame` passed on seeds 1 to 3 (92.16 ns in the placement,
  99.84 ns over all rounds on seed 1), `make test-schtx` passed and 24 of 25
  related top-level tests passed on seed 1 (`retx-header-stall-sweep` failed
  as here), but the full suite was not run on it, bk_tx's ports run fell
  from +4.5 to -42.0 ps, and a resend behind its own frame that commits in
  the request cycle has 0.16 ns of margin, so it was not taken.
- `retx-header-stall-sweep` fails on seeds 1 and 3 (`KNOWN_PLACE`) and
  passes on seed 2. With session 1 streaming, session 2's owed duplicate ACK
  right behind a long frame's tail and session 0's own delayed ACK waiting
  behind it, a third duplicate ACK for session 0 that ends 53.76 ns before
  session 2's ACK starts puts the resend 102.40 ns after it, in 1 or 2 of 43
  rounds. Session 2's ACK goes whole ahead of the resend and no frame is cut
  on the line. This looks like the placement that the interface now lists
  among those that miss 100 ns (the resending session's own pure ACK waiting
  while the transmit FIFO is full across a gap, up to 106 ns), but the round
  was not traced.
- A weakness found by review is left in the ISS floor of a reopened
  session. The floor belongs to the session, so a 4-tuple aborted on one
  session and opened at once on another keeps the hash ISS, and a late venue
  segment of the old connection can still draw a RST into the new window
  (Design review, R-101). The interface asks you to wait one maximum segment
  lifetime before you move a 4-tuple to another session.
- A weakness found by review is left in SYN_SENT. Only a SYN-ACK with an
  unacceptable ACK draws <SEQ=SEG.ACK><CTL=RST>, and any other segment is
  dropped. A venue whose old connection survived an inexact RST, for example
  after the engine's last data frame was lost, answers each new SYN with a
  challenge ACK, and the open ends with cause 3 (Design review, R-102).
  `syn-sent-bad-ack` (`KNOWN_PLACE`) fails on seeds 1 to 3 for this. A
  repair (`67b94a8`, recorded in main's history by `9823041` without its
  changes) passed it on seeds 1 to 3 with the unit testbenches of bk_con and
  bk_rxp/bk_trx, but was not taken because lint, most top-level tests and
  bk_tx's synthesis were not run on it.
- `delack-aborted-carrier` fails on seed 3 and is listed in `KNOWN_REVIEW`.
  In 1 of its 5 rounds the third duplicate ACK of session 0 arrives
  394.2 ns into the 1,440-byte carrier of the older due ACK, the resend cuts
  the carrier, and the ACK of session 2, due 1.78 us later, then starts
  46.1 ns ahead of the older one. Both stay within the delayed-ACK bound.
  Seeds 1 and 2 keep the order in every round, and so did a trial sweep of
  15 cut carriers on seed 3, so the pick after the resend loses the order
  only at some phases, perhaps in the cycle after a tick of the age (next
  item).
- A weakness found by review is left. The oldest-first order of due ACKs
  is lost for about one cycle in 64, right after each tick of the age.
