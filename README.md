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

- Ingress checks of every message against the user table and the venue
  profiles, local rejects with reason codes, per-session bounded queues that
  never hold up other sessions, and a 4 KiB staging buffer.
- Per-user and per-session token buckets in 2^-40 token/ns fixed point with a
  pipelined, shared refill multiply and forwarding between back-to-back orders.
- Batches closed by the cutoff timer, the MSS, an order-count limit or a flush.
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
  a second 9,000-byte segment while the first drains, and per-session receive
  state with duplicate-ACK counting, window updates, and delayed and
  piggybacked ACKs.
- Active open with MSS and window-scale options and a static next hop,
  orderly close through TIME-WAIT, abort and peer reset.
- Venue messages reframed across segments and routed to their users, and
  host-injected session messages that bypass the throttles.
- A 25G MAC with the shared-register CRC and async FIFOs. The flush handshake
  between the clock domains (bk_mac_flush) restarts in both domains on a reset
  of either, and a frame cut by either reset is padded to 60 bytes and ends
  with a poisoned FCS and its terminate.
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
| `make formal` | proofs of the async FIFO, with and without resets, and of the counter pipeline at small sizes |
| `make mutants` | the drawn deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree |

The top-level tests are grouped by area in `dv/top.mk` (core, fast path, loss
recovery, link and connections, scale and range ends). Tests that fail on the
design as it stands are in the `KNOWN_*` lists there and in the known issues
below. They run in every CI run and are reported, but do not fail it.

Outside CI: `make soak SEEDS="1 2 3 ..."` runs the random soak on more seeds,
`make model` runs the protocol models, `make synth` and `make synth-units`
synthesize the design, `make synth-paths` groups the failing endpoints of
`make synth` by unit, `make test-top-sim` runs the top-level harness in the
team's simulator and `make formal-sim` runs the proofs' properties as
concurrent assertions in it. Which tool runs each step, and the tool
versions, are in `tools/README.rst`.

The documents are in `doc/`: `interface.rst` specifies the ports, messages and
registers, `microarchitecture.rst` the units, the signals between them and the
order-to-wire cycle budget, `verification.rst` the testbenches, top-level
tests, protocol models, proofs and deliberate test bugs, `implementation.rst`
the synthesis results, and `design_review.rst` the reviews of the plan and of
the order-to-wire path.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Order latency, speculation off | at most 45 ns | 39.71 ns worst over 24 orders, 12 in each phase of the decision cycle (22.8 core cycles), met | `make measure-latency` |
| Order latency, speculation on | at most 32 ns | 24.39 ns worst over 24 orders (14.0 core cycles), met | `make measure-latency` |
| Line utilization, 64-byte orders saturating 64 sessions, MSS 1,460 | at least 98% | 98.43% (80 frames in 40 µs) | `make measure-line` |
| Retransmission start after the third duplicate ACK or RTO expiry | within 100 ns | worst 99.84 ns behind a new-data frame (57.4 core and 39.0 MAC cycles), 81.92 ns on an idle line, 76.80 ns after an RTO, met | `make measure-retx` |
| Bucket bound, 1 to 10^7 orders/s, bursts 1 to 65,535, up to 1,000 s of time base | short by at most one order | worst 1.00 order, met | `make measure-bucket` |
| Core clock, synthesis at the slow corner | 575 MHz, no negative slack | -661.2 ps on the full design (-572.3 ps between registers), missed; -814.8 ps at the first attempt | `make synth` |
| MAC clock, synthesis at the slow corner | 390.625 MHz, no negative slack | +96.9 ps, met | `make synth` |
| Line and branch coverage | at least 90% | 99.8% of lines, 98.1% of branches, no exclusions | `make coverage` |
| Cover points, including the range ends | every one hit | 42 of 42 | `make coverage` |
| Deliberate test bugs | every one caught, at most two waived | 27 of 33 caught, 4 proved equivalent, 2 waived | `make mutants` |
| Random soak, 64 sessions, faults both ways, resets of each domain | no failure | seeds 1 to 3 pass in CI, seeds 1 to 8 pass | `make test-top`, `make soak` |

Each figure was measured on seed 1 on the design as it is committed, except
the synthesis figures, which `doc/implementation.rst` ties to the RTL they
were taken on, and `make soak` on seeds 4 to 8, which ran on the design
before its last merges. The unit testbenches print their own figures, for
example the MAC's transmit latency of 4.69 to 5.67 MAC cycles
(`make test-mac`) and 7.76 bytes a cycle through `bk_vrx` (`make test-vrx`).

## Known issues

Each line is a test that fails, a target that is missed or a feature that is
not built. The failing top-level tests are in the `KNOWN_*` lists of
`dv/top.mk`.

- Early header emission is not built. A batch with a non-zero cutoff closes
  at its deadline and is sent from its partition, so its frame starts after
  the deadline instead of latching its length there. The rules it must follow
  are in `doc/microarchitecture.rst` and rows R-8, R-9 and R-12 of the design
  review, and the `early-*` tests check the normal close today.
- Synthesis at 575 MHz misses by 661.2 ps on the full design after two
  attempts (`make synth`). The worst groups are the ingress keep bits into
  bk_ing's message sums (-661 ps), bk_sch's 64-session pick into the grant
  sequence number, bk_con's give-up decode, bk_trx's window update, the bk_con
  to bk_sch control path, the time-base add and bk_rtx's timer scan.
  `make synth-paths` lists every failing endpoint by unit. Between registers alone
  (`make synth-units`, core runs, each taken on the unit as last changed,
  before the final merge) bk_thr, bk_sch, bk_tx, bk_trx, bk_csr and bk_vrx
  meet, while bk_rtx misses by 90.1 ps, bk_rxp by 98.3 ps (its option walker),
  bk_ing by 19.2 ps and bk_con by 6.8 ps. `make pnr` and the equivalence check
  of the routed netlist were not run.
- Top-level test `rto-backoff-limit`: at the data retry limit the session
  closes with cause 4 and raises its interrupt, and the RST follows on the
  line, but the CLOSED event reaches the host about 9 ns before the RST has
  fully arrived, and the test looks for the RST at the event. The
  specification does not yet say whether the event may precede the RST on the
  line. The RST carries snd_max, which a peer that follows RFC 5961 answers
  with a challenge ACK when data was lost.
- Top-level test `rst-unmatched`: segments that match no open session get no
  RST (RFC 9293 section 3.10.7.1), so a peer whose last ACK was lost after
  TIME-WAIT ends stays in LAST-ACK until its own retry limit.
- Top-level test `arp-next-hop`: bk_sch holds an ARP frame until its session
  is open, as if it took its sequence number from rd, so the frame never
  leaves and blocks every control frame queued behind it. No ARP request or
  reply is sent, and sessions with a static next hop cannot open once an ARP
  frame is queued. A dynamic session also takes a new next-hop MAC only while
  it waits for ARP, not from a later reply or a gratuitous ARP. Sessions must
  use static next-hop entries.
- Top-level test `keepalive`: a segment from the peer does not restart the
  idle time, so with an idle time of 30 µs the probes come 50 to 60 µs after
  the peer's last segment. Unanswered probes close the session with cause 5
  as specified.
- Top-level test `link-resets`: a frame that starts within about ten MAC
  cycles after `mac_rst_n` rises, while the FIFOs are flushed, is dropped
  without a count, and the peer resends it after its RTO.
- bk_con still runs its own FIN retry timer beside the RTO, so a lost FIN can
  be sent once more than needed.
- The unbounded formal proof of the async FIFO with a reset of either side is
  not decided within its ten minutes (`make formal`). The same proof bounded
  at depth 48 passes.
- The counters MAC_RX_OVERFLOW and MAC_TX_UNDERRUN and the TX_UNDERRUN
  interrupt cause are not moved by any top-level test, because no stimulus at
  the ports forces them. `make test-mac` checks the MAC's overflow and
  underrun events that feed them, but not the counters.
- The user table and the user buckets are RAMs that a reset leaves as they
  were. Software must write every entry it uses before it opens a session.
- Two deliberate test bugs are waived: a reset value that bk_sch_win shows for
  one clock after reset, when no session can be open, and the IP ID sequence,
  which the specification leaves free.
- Gaps in the top-level tests: a peer window whose right edge moves back is
  not tested (the tests narrow it by reading slowly), 10^7 orders/s with a
  burst of 65,535 runs over 1.5 ms rather than 1,000 s of time base, and the
  mix of partition sizes that fills 256 KiB uses 8 sessions, because 64
  sessions of at least 4 KiB each can only fill it at 4 KiB each, which
  `sessions64` and the soak run.
