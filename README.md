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
  response port whose ready only holds its output register.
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
- A scheduler with control, retransmission, staging, pure-ACK, data and probe
  classes, round-robin across 64 sessions, a send window of
  min(peer window, cwnd), and commits at the last unaborted beat.
- Segments built from header fields with both checksums, and payload sums from
  16-bit prefix sums per 32-byte row of the retransmission buffer.
- A 256 KiB retransmission buffer with 4 KiB to 256 KiB partitions, ACKs at
  any byte, RFC 6298 timers with Karn's rule and backoff, an RTO floor from
  10 µs to 1 s and a retry limit that resets the session. After an RTO one
  segment is resent and the rest waits for an ACK that moves una. Our FIN is
  covered by the same timer in FIN-WAIT-1, CLOSING and LAST-ACK.
- NewReno fast recovery (RFC 6582 with RFC 5681): fast retransmit on the third
  duplicate ACK, one resend per partial ACK from any byte, cwnd set to
  ssthresh on the full ACK, and an RTO that ends recovery with a cwnd of one
  segment. A session can turn congestion control off.
- A receive path whose frames become visible only after the FCS, both
  checksums and the 4-tuple match pass, with a 32 KiB receive ring that takes
  a second 9,000-byte segment while the first drains, 128 descriptors for the
  minimum-size frames that arrive meanwhile, and per-session receive
  state with duplicate-ACK counting, window updates, and delayed and
  piggybacked ACKs.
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
  port. Two are held at a time, a pending retransmission goes first and aborts
  one already in the segment builder, and RX_UNMATCHED counts every such
  segment.
- Venue messages reframed across segments and routed to their users, and
  host-injected session messages that bypass the throttles.
- A 25G MAC with the shared-register CRC and async FIFOs. The flush handshake
  between the clock domains (bk_mac_flush) restarts in both domains on a reset
  of either, and a frame cut by either reset is padded to 60 bytes and ends
  with a poisoned FCS and its terminate, as does a transmit underrun. After
  a MAC reset a frame whose start character arrives from the third MAC cycle
  on is received, and one that started earlier is dropped and counted once in
  MAC_RX_OVERFLOW.
- A register block with counters, interrupts and indirect table access, and a
  C header in `sw/bk_toe_regs.h`.

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing the
packages it needs. It runs:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped file list `rtl/bk_toe.f` |
| `make test` | the unit testbenches, then the top-level harness with its measurements |
| `make elab` | the synthesis front end reads the design under chip rules: no latch, loop, undriven or multiply driven net |
| `make coverage` | the unit and top-level tests again with line and branch coverage, merged, and the cover points |
| `make formal` | proofs of the async FIFO, with and without resets (unbounded with resets on two entries, bounded at 48 steps on four), and of the counter pipeline at small sizes |
| `make mutants` | the drawn deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree |

On 8 cores `.ci/run` took 31.5 minutes on commit `46cda9f`, with the four
formal proofs running side by side.

The top-level tests are grouped by area in `dv/top.mk` (core, fast path, loss
recovery, link and connections, scale and range ends). Tests that fail on the
design as it stands are in the `KNOWN_*` lists there and in the known issues
below. They run in every CI run and are reported, but do not fail it.

Outside CI: `make soak SEEDS="1 2 3 ..."` runs the random soak on more seeds,
`make model` runs the protocol models, `make synth` and `make synth-units`
synthesize the design, `make synth-paths` groups the failing endpoints of
`make synth` by unit, `make pnr` lays out each unit and proves its routed
netlist equal to the RTL, `make gate-reset` and `make gate-test` run the
synthesized netlist from unknown values and in a top-level test,
`make test-top-sim` runs the top-level harness in the
team's simulator and `make formal-sim` runs the proofs' properties as
concurrent assertions in it. Which tool runs each step, and the tool
versions, are in `tools/README.rst`.

The documents are in `doc/`: `interface.rst` specifies the ports, messages and
registers, `microarchitecture.rst` the units, the signals between them and the
order-to-wire cycle budget, `verification.rst` the testbenches, top-level
tests, protocol models, proofs and deliberate test bugs, `implementation.rst`
the synthesis and layout results, and `design_review.rst` the reviews of the plan and of
the order-to-wire path.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Order latency, speculation off | at most 45 ns | 42.32 ns worst over 24 orders, 12 in each phase of the decision cycle (24.3 core cycles), met | `make measure-latency` |
| Order latency, speculation on | at most 32 ns | 26.41 ns worst over 24 orders (15.2 core cycles), met | `make measure-latency` |
| Line utilization, 64-byte orders saturating 64 sessions, MSS 1,460 | at least 98% | 98.43% (80 frames in 40 µs) | `make measure-line` |
| Retransmission start after the third duplicate ACK or RTO expiry | within 100 ns | worst 162.56 ns after an RTO behind a staging frame of another session and 161.28 ns after the third duplicate ACK behind one, missed; over the 126 samples 97.28 ns behind a new-data frame, 85.76 ns behind a control frame, 81.92 ns on an idle line and 75.52 ns after an RTO on an idle line | `make measure-retx` |
| Bucket bound, 1 to 10^7 orders/s, bursts 1 to 65,535, up to 1,000 s of time base | short by at most one order | worst 1.09 orders at 10^7 orders/s with a burst of 65,535, missed (`measure-bucket-range`); 1.00 order over the original cases (`measure-bucket`) | `make measure-bucket`, `make test-top` (measure-bucket-range) |
| Core clock, synthesis at the slow corner | 575 MHz, no negative slack | -153.7 ps on the full design at commit `313999a` (-153.7 ps between registers, -107.3 ps from the inputs, 661 failing endpoints), missed; -518.9 ps and -458.8 ps at the two runs before it | `make synth` |
| MAC clock, synthesis at the slow corner | 390.625 MHz, no negative slack | +455.6 ps at commit `313999a`, met | `make synth` |
| Batch deadline to start character with early header emission | no figure given | 33.73 to 36.09 ns worst per test over the batches of the early-emit tests (at most 20.8 core cycles), against about 38 to 42 ns through the partition route | `make test-top` (early-emit-after-latch, -mss, -count, -flush) |
| Layout unit by unit at both corners, each routed netlist proved equal to its RTL | every net routed, no DRC violation from the router, no negative setup or hold slack at WC and BC | bk_tx and bk_vrx pass; bk_mac meets every layout check but its equivalence gave no answer; bk_bat (-72.3 ps), bk_con (-35.4 ps) and bk_trx (-16.6 ps) miss setup at WC from their inputs; bk_ing and bk_csr leave 572 and 686 routing violations; bk_rxp's routing was stopped unfinished, bk_con's second run left one short, and three units were not laid out; missed (Layout in `doc/implementation.rst`) | `make pnr-UNIT` |
| Synthesized netlist started from unknown values | every control output known after reset | 10 of 10 control outputs known (stream valid, ready and last, register port valids and readies, interrupt, 25GMII control) on the netlist of commit `a001370` | `make gate-reset` |
| Synthesized netlist in a top-level test | one test passes | `first`, `measure-latency-on` (24.39 ns, as on the RTL) and `resets` pass on the netlist of commit `a001370` with the project's macro models | `make gate-test` |
| Line and branch coverage | at least 90% | 99.5% of lines, 98.2% of branches, no exclusions | `make coverage` |
| Cover points, including the range ends | every one hit | 48 of 49, missed: the carry out of the time base's low word (`c_tb_low_carry`) is not hit by the coverage run's tests | `make coverage` |
| Deliberate test bugs | every one caught, at most two waived | 27 of 32 caught, 4 proved equivalent, 1 waived | `make mutants` |
| Random soak, 64 sessions, faults both ways, resets of each domain | no failure | seeds 1 to 3 pass in CI; seeds 4 to 8 passed on the RTL before the closing timing changes and were not run again, and seeds 9 to 16 were not run | `make test-top`, `make soak` |

Each figure was measured on seed 1 by `.ci/run` on commit `46cda9f`, except
the synthesis figures, which name their commit, the layout figures, which
`doc/implementation.rst` ties to the RTL they were taken on, the netlist
simulation, taken on the netlist of commit `a001370`, and the soak seeds
outside CI. The unit testbenches print their own figures, for example the
MAC's transmit latency of 4.70 to 5.66 MAC cycles (`make test-mac`) and 7.76
bytes a cycle through `bk_vrx` (`make test-vrx`).

## Release status

Release 1.0 is not declared. The core clock misses 575 MHz in synthesis by
153.7 ps, the layout has not passed for every unit, the retransmission start
misses 100 ns behind a staging frame, the bucket bound misses by 0.09 order
at one range corner, and two other top-level tests fail. The release
runs (`.ci/run`, `make soak` on seeds 1 to 16, `make model`, `make synth`
and `make pnr` on one commit) have not been made together. Each miss is in the known issues below.

## Known issues

Each line is a test that fails, a target that is missed, a feature that is
not built or a weakness found by a test or a review. The failing top-level
tests are in the `KNOWN_*` lists of `dv/top.mk`.

- Synthesis at 575 MHz misses by 153.7 ps on the full design (`make synth`,
  sixth run, commit `313999a`), after two closing runs in which it missed by
  518.9 ps and then 153.7 ps (458.8 ps before them). 661 endpoints fail, in
  these groups: the timer action of bk_rtx into its probe and retry state
  (-153.7 ps), `m_rsp_tready` into the output register of bk_vrx (-107.3 ps),
  bk_ing into the latched length of bk_bat's early frame (-95.5 ps), bk_con's
  command and event FIFO pointers (-60.9 ps), bk_rxp's option walker start
  (-50.8 ps), bk_sch's first pick level (-50.2 ps), bk_con, bk_bat and bk_ing
  into the grant sequence number of bk_sch (-38.6, -22.3 and -6.2 ps),
  bk_trx's deflated cwnd (-31.4 ps) and bk_csr's counter RAM read (-9.6 ps).
  `make synth-paths` lists every endpoint. The MAC clock meets with 455.6 ps
  to spare. Between registers alone (`make synth-units`, core runs, each on
  the RTL its designer changed last) bk_thr, bk_trx, bk_rxp, bk_tx, bk_bat,
  bk_vrx, bk_sch and bk_ing meet (by 12.8 to 104.1 ps), bk_con misses by
  26.0 ps in its event FIFO read pointer, and bk_rtx and bk_csr were not
  timed alone on their final RTL.
- Layout, unit by unit (`make pnr-UNIT`): bk_tx and bk_vrx pass every
  check, bk_vrx with its equivalence proved in the checker's replace mode,
  because an unreset write buffer bit that no output shows is a constant in
  the netlist. bk_mac meets every layout check, but its equivalence check
  gave no answer within 1,800 s. bk_bat, bk_con and bk_trx are routed cleanly
  and meet hold, but miss setup at the slow corner on paths from their inputs
  (-72.3 ps, -35.4 ps and -16.6 ps) and meet between registers. bk_ing leaves
  572 routing violations at the pins of its user table macros after two runs,
  and bk_csr leaves 686, mostly at its port pins on M4. The routing of bk_rxp
  was stopped with about 2,550 violations left, the second run of bk_con
  left one short between port wires, and bk_sch, bk_thr and bk_rtx were not laid out, for
  lack of time.
- The unbounded formal proof of the async FIFO with resets of either side is
  decided on a FIFO of two entries, which `doc/verification.rst` argues is
  enough. On the shipped four entries it was not decided in 45 minutes, and
  the bounded proof covers it to 48 steps (`make formal`).
- MAC_TX_UNDERRUN and the TX_UNDERRUN interrupt cause cannot move at the
  stated clocks, and a receive FIFO overflow happens only at a MAC reset. A
  bound checker asserts both in every top-level test, and
  `mac-overflow-underrun` saturates both directions, but neither is proved.
  An underrun below the stated clock ends its frame as an abort does (padded,
  poisoned FCS, terminate), which `make test-mac` checks with the core side
  starved. The frame has already committed, so its bytes go again only by
  the peer's duplicate ACKs or the RTO.
- `measure-retx` misses the 100 ns retransmission start behind a staging
  frame. A retransmission does not preempt a staging frame and waits for it
  to end, so a 256-byte order's frame granted just before the resend request
  puts the resend 161.28 ns after the third duplicate ACK and 162.56 ns after
  the RTO deadline (seed 1). In the same test the bound checker
  `a_abort_busy` of bk_sch fires when a resend or rewind request comes just
  after the done of the last frame out.
- `early-cutoff-1ns` fails since the two-level pick of bk_sch was merged (it
  passed before). With a cutoff of 1 ns, in 2 of 16 rounds an order that
  arrives after its batch's deadline leaves in the same segment as that
  batch. Every byte still reaches the peer once and in order. The cause was
  not found. A likely one is that a closed batch on an idle session is now
  granted 4 cycles after its close notice instead of 2, so a second batch
  that closes meanwhile goes out with it.
- `measure-bucket-range` fails: at 10^7 orders/s with a burst of 65,535 the
  shortfall is 1.09 orders against at most one. It was 0.74 before the last
  merges (the scheduler's two-level pick, the batch unit's deadline
  distances, the connection unit's timing and the time base in 16-bit
  pieces), and stays 1.09 with the time base change taken out. The engine
  admits the same 80,536 orders as before, while fewer orders meet a full
  queue (30 against 60) and the bound the harness computes is 0.35 order
  higher. The cause was not found.
- `rst-retx-abort` fails. Over 37 rounds that sweep the end of a long frame,
  with a RST for no session waiting behind it, across an RTO deadline in 1 ns
  steps, no RST ends on the line with a poisoned FCS. The RST goes whole
  before the resend or waits behind it, and every SYN draws one RST. A
  new-data frame whose last beat has just gone when the rewind comes is not
  aborted, and the resend then starts 101.76 ns after the deadline as the
  harness takes it (the original's start character plus the RTO, a few
  nanoseconds before the timer's own deadline). `a_abort_busy` fires here as
  in `measure-retx`.
- Findings R-31 to R-35 of the review of retransmission preemption are not
  fixed, because that preemption is not built: a staging frame of the
  resending session itself is not aborted (R-31), a retransmission never
  aborts another one (R-32), and three wording cases of aborted frames around
  resets (R-33 to R-35).
- Once the engine has dropped a segment while it sends data, its ACKs ride on
  that data, so the peer sees no pure duplicate ACKs and recovers by its RTO.
- The 128 receive descriptors cover the minimum-size frames that arrive while
  one 9,000-byte segment is copied. With the response stream held back
  longer, segments can still be dropped, and RX_RING_FULL counts them
  (`ring-full`).
- When bk_con cancels a clear at write-back, the timer stop that the clear
  asked for still goes through.
- bk_sch.v has about 1,190 lines, past the split that the RTL rules ask for
  at about 600 lines of logic.
- Synthesis turns 239 register bits into constants (for example unused read
  data bits of a RAM wrapper), taking a power-up value for those that no
  reset sets. A simulation of the netlist from unknown values does not show
  such a bit (`make gate-reset` checks only the control outputs).
- The cover point `c_tb_low_carry` (the carry out of the time base's low
  32 bits, outside a load) is not hit by the tests of `make coverage`, whose
  list does not include `range-timebase`.
- The user table and the user buckets are RAMs that a reset leaves as they
  were. Software must write every entry it uses before it opens a session.
- One deliberate test bug is waived: a reset value that bk_sch_win shows for
  one clock after reset, when no session can be open. The waived row of the
  IP ID count left the table when its line was rewritten.
- Gaps in the top-level tests: 10^7 orders/s with a burst of 65,535 runs over
  1.5 ms rather than 1,000 s of time base, and the mix of partition sizes that
  fills 256 KiB uses 8 sessions, because 64 sessions of at least 4 KiB each
  can only fill it at 4 KiB each, which `sessions64` and the soak run.
