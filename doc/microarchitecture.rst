Microarchitecture
=================

Orders enter bk_ing on the 256-bit ingress stream, are checked against the
user table and throttled by bk_thr, and are written into their session's
partition of the retransmission buffer in bk_rtx. bk_bat groups written orders
into batches, bk_sch grants frames, and bk_tx builds each TCP segment from the
session's header fields and a payload read back from bk_rtx. bk_mac adds the
preamble and FCS and drives the 25GMII. Frames from the venue come back
through bk_mac and bk_rxp, become visible only after every check passes, and
are applied by bk_trx, which moves snd_una and hands in-order payload to bk_vrx.
bk_vrx reframes the venue's messages and returns them to their users. bk_con
opens and closes sessions, and bk_csr holds the registers.

Conventions
-----------

Every unit runs on ``clk`` with the synchronized active-low reset ``rst_n``,
except the 25GMII side of bk_mac, which runs on ``mac_clk`` and ``mac_rst_n``.
Signals between units are named ``<source>_<destination>_<field>``, or
``<source>_<field>`` when several units listen. A channel with ``valid`` and
``ready`` transfers in a cycle where both are high, and ``valid`` with its
fields is held until then. The grant channel from bk_sch to bk_tx is the one
exception: its ``valid`` and fields can change or be withdrawn in any cycle
before the transfer. A channel with ``valid`` only is a one-cycle
event that the receiver must take.

Sequence numbers are 32-bit and compared modulo 2^32. A session's byte stream
starts at ``ISS + 1``. Stream offset ``k`` is the byte with sequence number
``ISS + 1 + k``, and it sits at partition offset ``k mod size``. Bytes of the
stream are little-endian in every data bus: byte ``j`` of a beat or row is bits
``8j+7:8j``. Ones'-complement sums are the TCP sum of 16-bit words whose first
byte is the high byte, taken from the first byte of the range.

Per-session values that several units read are flat vectors of 64 entries,
entry ``s`` at bits ``W*s +: W``.

Settings from bk_csr
--------------------

========================= ========== =============================================
Signal                    Width      Meaning
========================= ========== =============================================
cfg_mac_addr              48         station MAC, byte 0 of the address in bits 7:0
cfg_ip_addr               32         station IPv4 address, first octet in bits 31:24
cfg_ip_tos, cfg_ip_ttl    8, 8       IP header fields
cfg_profile_len           16x32x6    length / 8 of type t in profile p at (32p+t)*6
cfg_iss_key               128        ISS hash key
cfg_syn_rto_ns            32         first SYN timeout
cfg_syn_retries           4          SYN retries before giving up
cfg_arp_retries           4          ARP requests before giving up
cfg_data_retries          8          RTO expiries in a row before reset
cfg_time_wait_ns          32         TIME-WAIT duration
cfg_arp_timeout_ns        32         ARP request timeout
cfg_ses_cc_en             64x1       congestion control enabled
cfg_ses_spec_en           64x1       speculation enabled
cfg_ses_ka_en             64x1       keepalive enabled
cfg_ses_remote_ip         64x32      peer address
cfg_ses_local_port        64x16      local TCP port
cfg_ses_remote_port       64x16      peer TCP port
cfg_ses_nexthop_mac       64x48      static next-hop MAC
cfg_ses_nexthop_static    64x1       next hop is static, no ARP
cfg_ses_mss_cap           64x14      our MSS, 88 to 9,000
cfg_ses_rcv_wscale        64x4       window scale we offer, 0 to 14
cfg_ses_profile           64x4       venue profile of received messages
cfg_ses_rcv_wnd           64x32      receive window we advertise, in bytes
cfg_ses_cutoff_ns         64x20      batch cutoff, 0 to 1,000,000
cfg_ses_order_limit       64x16      orders per batch, 0 for no limit
cfg_ses_queue_limit       64x19      unsent bytes allowed
cfg_ses_part_base         64x6       partition base in 4 KiB units
cfg_ses_part_size         64x7       partition size in 4 KiB units, 1 to 64
cfg_ses_min_rto_ns        64x32      RTO floor
cfg_ses_max_rto_ns        64x32      RTO ceiling
cfg_ses_delack_ns         64x24      delayed-ACK timeout
cfg_ses_ka_idle_us        64x28      keepalive idle time in microseconds
cfg_ses_ka_count          64x4       unanswered keepalives before reset
csr_cmd_valid             1          session command event
csr_cmd_session           6          its session
csr_cmd_code              3          open, close, abort or flush
========================= ========== =============================================

The session commands have a ready from bk_con. ``con_cmd_ready`` is high in a
cycle where a command on ``csr_cmd_valid`` is taken, so bk_csr issues a CMD
write only with ``con_cmd_ready`` high and no command of its own in the
``csr_cmd_*`` register. Until then it holds the write and its B response, and
``s_axil_awready`` and ``s_axil_wready`` stay low for the next write. bk_con
keeps four commands, and the ready counts this cycle's command but not the
head that leaves, so a full queue holds the next write for a cycle longer than
needed. The ready is low in reset.

Settings that define a connection (remote address, ports, next hop, MSS cap,
window, profile, partition) are locked while the session is not CLOSED, so
units may sample them at any time. The others apply from the cycle after the
register write. bk_csr registers a closed flag per session where
``con_state`` enters, and the lock check of a write reads that flag, so it
sees the state of the cycle before.

Time
----

``time_clock_ns`` (64 bits) is the free-running clock. Every protocol timer,
cutoff deadline, RTT sample and the ISS use it. ``time_base_ns`` (64 bits) is the
loadable time base, read by bk_thr alone. Both advance each cycle by the 32.32
increment of the TIME_INC registers.

Counters and errors
-------------------

Each counting unit has one event port: ``<u>_cnt_valid``, ``<u>_cnt_session``
(6), ``<u>_cnt_id`` (4) and ``<u>_cnt_amount`` (14). bk_csr adds the amount to
counter ``id`` of the session, except that ``TX_SEGMENTS`` and ``RX_SEGMENTS``
add one to the segment counter and the amount to the matching byte counter.
Global errors are one-cycle pulses ``<u>_err_<name>`` counted by bk_csr.
bk_csr registers each event port where it enters, one cycle ahead of its
counter FIFOs and byte counters. The counter pipeline registers the word read
from the counter RAM before the add and forwards the two writes ahead of it.
An update is written three cycles after it is picked, and a counter read over
the register port has its word four cycles after it is picked.

An open clears its session's 16 counters by marking them stale in a flag per
counter (1,024 flags) and writes nothing to the counter RAM. The first update
of a stale counter adds its amount to 0 and clears the flag, and a read of a
stale counter returns 0. The flag is looked up in the cycle after the pick, so
an update picked before the cycle of the open is still written and then reads
as 0, and an event still queued at the open counts for the new connection. The
RAM cycles that events can lose are the register reads and the sweep that
clears every counter after a core reset, which ends before the register port
opens. Writing the 16 words at each open would take RAM cycles from the
events, and opens written back to back would overflow the event FIFOs of eight
entries.

Order path
----------

User table (bk_ing, indirect access from bk_csr). The request is a level held
until the acknowledge.

=================== ===== ====================================================
csr_ut_req          1     request pending
csr_ut_we           1     write
csr_ut_index        14    user tag
csr_ut_wdata        11    {enable, profile[3:0], session[5:0]}
ing_ut_ack          1     one-cycle acknowledge
ing_ut_rdata        11    entry read, with the acknowledge
=================== ===== ====================================================

bk_ing to bk_thr. bk_ing offers a decision on ``ing_thr_start`` once an
order's last beat has been accepted, and holds the offer and ``ing_thr_user``
until a cycle where ``thr_ing_slot`` is high. The decision starts in that
cycle, so a start is ``ing_thr_start`` and ``thr_ing_slot`` together. The offer
comes from registers alone, because a start that waited for the slot in the
same cycle would be a path from a unit input to a unit output. The check result
follows exactly ``BK_THR_CHK_DELAY`` cycles after the start, and the verdict
exactly ``BK_THR_LATENCY`` cycles after it. Verdicts come in start order.

=================== ===== ====================================================
thr_ing_slot        1     a decision may start this cycle
ing_thr_start       1     decision offered, taken with thr_ing_slot
ing_thr_user        14    user tag
ing_thr_chk_valid   1     BK_THR_CHK_DELAY cycles after the start
ing_thr_chk_ok      1     every bk_ing check passed; 0 charges nothing
ing_thr_chk_session 6     session of the order
thr_vrd_valid       1     verdict, BK_THR_LATENCY cycles after the start
thr_vrd_admit       1     both buckets conform and bk_ing's checks passed
thr_vrd_user_ok     1     user bucket conforms
thr_vrd_venue_ok    1     session venue bucket conforms
thr_vrd_session     6     session
thr_vrd_user        14    user tag
=================== ===== ====================================================

Bucket table (bk_thr, indirect access from bk_csr). A write sets rate and
burst, fills the bucket to its burst and sets last to the current time base. It
takes the next decision slot.

bk_csr registers the acknowledge and the read results where they enter, and
BKT_CMD reads busy until the results are in the rate, burst and token
registers, one cycle after the acknowledge.

=================== ===== ====================================================
csr_bkt_req         1     request pending, held until the acknowledge
csr_bkt_we          1     write
csr_bkt_venue       1     0 user bucket, 1 session venue bucket
csr_bkt_index       14    user tag or session
csr_bkt_rate        34    rate in 2^-40 tokens per ns
csr_bkt_burst       16    burst in tokens
thr_bkt_ack         1     one-cycle acknowledge
thr_bkt_rate        34    rate read
thr_bkt_burst       16    burst read
thr_bkt_tokens      16    whole tokens read, after refill to now
=================== ===== ====================================================

bk_ing to bk_rtx, admitted payload. One write carries up to four 8-byte words
in stream order. Word ``k`` is at data bits ``64k+63:64k``, goes to lane
``(lane + k) mod 4``, and to row ``row`` while that lane is at or above ``lane``,
else to ``next_row``. Rows are absolute (0 to 8,191). A session's writes arrive
in stream order.

=================== ===== ====================================================
ing_rtx_wr_valid    1
rtx_ing_wr_ready    1     low while a read uses the lanes
ing_rtx_wr_session  6
ing_rtx_wr_row      13    row of word 0
ing_rtx_wr_next_row 13    following row of the partition, wrapped
ing_rtx_wr_lane     2     lane of word 0
ing_rtx_wr_words    3     1 to 4
ing_rtx_wr_data     256
=================== ===== ====================================================

bk_rtx to bk_ing, free space. Sent whenever a session's free base moves.

==================== ===== ===================================================
rtx_ing_free_valid   1
rtx_ing_free_session 6
rtx_ing_free_seq     32    una, or the start of a frame still reading if lower,
                           rounded down to its 32-byte row
==================== ===== ===================================================

bk_ing to bk_bat, written orders. One event per order or session message, in
the cycle after its last write handshake, and per flush in stream order. Every
signal comes from a register in bk_ing.

=================== ===== ====================================================
ing_bat_valid       1
ing_bat_session     6
ing_bat_flush       1     a flush, with no bytes
ing_bat_len         9     bytes
ing_bat_arrival_ns  64    free-running clock when its last beat was accepted
=================== ===== ====================================================

bk_ing to bk_vrx, local rejects (valid, ready): ``ing_vrx_rej_valid``,
``vrx_ing_rej_ready``, ``ing_vrx_rej_user`` (14), ``ing_vrx_rej_coid`` (64),
``ing_vrx_rej_reason`` (4), ``ing_vrx_rej_session`` (6), ``ing_vrx_rej_type`` (8).

bk_ing to bk_con: ``ing_con_idle`` (64), high for a session with no order in
the throttle, the staging buffer or the write port. A message counts from the
cycle it enters stage 1 of the check, rejected ones included, until the drain
is done with it.
bk_con to bk_ing: ``con_ing_accept`` (64), high while admissions are allowed.

bk_bat to bk_sch, closed batches.

==================== ===== ===================================================
bat_sch_valid        1
bat_sch_session      6
bat_sch_closed_seq   32    new closed boundary (end of the closed batch)
==================== ===== ===================================================

``bat_con_empty`` (64) is high for a session with no open batch.

Transmit path
-------------

bk_sch to bk_tx, grants. ``tx_sch_ready`` is high when bk_tx can take the next
grant, which it does while the current frame is still going out. bk_tx takes a
frame in a cycle where ``sch_tx_valid`` and ``tx_sch_ready`` are both high.
Until then bk_sch can change or withdraw its offer in any cycle.

=================== ===== ====================================================
sch_tx_valid        1
tx_sch_ready        1
sch_tx_kind         3     BK_FR_DATA, RETX, ACK, PROBE, CTRL, SPEC or REPLY
sch_tx_session      6
sch_tx_seq          32    sequence number of the first byte or flag
sch_tx_len          14    payload bytes
sch_tx_ctrl         3     BK_CTRL kind, for CTRL frames
sch_tx_ctrl_ack     32    ack field of a CTRL frame
sch_tx_arp_mac      48    target hardware address of an ARP frame
sch_tx_arp_ip       32    target protocol address of an ARP frame
=================== ===== ====================================================

bk_tx to bk_sch, frame done. One event per granted frame, when its last beat
has been handed to bk_mac.

==================== ===== ===================================================
tx_sch_done_valid    1
tx_sch_done_commit   1     1 sent, 0 aborted (poisoned FCS)
tx_sch_done_session  6
tx_sch_done_kind     3
tx_sch_done_ctrl     3
tx_sch_done_seq      32
tx_sch_done_len      14
tx_sch_done_ack      32    ack field the frame carried
==================== ===== ===================================================

bk_tx to bk_sch, reject of a speculative staging frame: ``tx_sch_rej_valid``
(one cycle, registered in the cycle after the verdict) and
``tx_sch_rej_session`` (6). bk_sch counts it in ``SPEC_ABORTS``. bk_con to bk_sch: ``con_state`` (64 x 4), for the keepalive
probe sent again.

bk_sch to bk_rtx, commits: ``sch_rtx_commit_valid``, ``sch_rtx_commit_session``,
``sch_rtx_commit_seq``, ``sch_rtx_commit_len``, ``sch_rtx_commit_retx`` (the
segment starts below snd_max) and ``sch_rtx_commit_fin`` (our FIN, with length
0 and the sequence number of the FIN). bk_sch to bk_trx, carried ACKs:
``sch_trx_ackd_valid``, ``sch_trx_ackd_session``, ``sch_trx_ackd_ack`` and
``sch_trx_ackd_pure`` (the frame was a pure ACK, ``BK_FR_ACK``).
bk_trx clears the session's pending ACK only when that value equals rcv_nxt and
no ACK was requested after the frame's header was built. A pure ACK whose ack
equals rcv_nxt also pays off one owed duplicate ACK, whatever its age.

bk_sch to bk_con: ``sch_con_busy`` (64), a granted or uncommitted frame, and
``sch_con_drained`` (64), rd at the closed boundary and nothing in flight.
``con_sch_ctrl_valid``, ``sch_con_ctrl_ready``, ``con_sch_ctrl_session``,
``con_sch_ctrl_kind`` (3), ``con_sch_ctrl_seq`` (32), ``con_sch_ctrl_ack`` (32),
``con_sch_ctrl_arp_mac`` (48), ``con_sch_ctrl_arp_ip`` (32) carry control
frames. bk_sch takes a FIN from this channel in the cycle bk_con shows it,
with ``sch_con_ctrl_ready`` high in the next cycle, and sends it later as a
request of its session (see bk_sch and bk_tx), so ``con_sch_ctrl_ack`` of a
FIN is not used. The FIN takes the closed boundary
as its sequence number and advances rd and snd_max by one when it commits.

bk_tx to bk_rtx, segment reads. bk_rtx returns the payload sum within
``BK_RTX_SUM_LATENCY`` cycles, then streams the rows that hold the segment.
``rtx_tx_row_skip`` gives the byte of the first row where the segment starts.
A cancel ends the read, for an aborted frame.

==================== ===== ===================================================
tx_rtx_seg_valid     1
rtx_tx_seg_ready     1
tx_rtx_seg_session   6
tx_rtx_seg_seq       32
tx_rtx_seg_len       14    1 to 9,000
tx_rtx_seg_cancel    1     drop the rest of the current read
rtx_tx_sum_valid     1
rtx_tx_sum           16    ones'-complement sum of the segment's bytes
rtx_tx_row_valid     1
tx_rtx_row_ready     1
rtx_tx_row_data      256
rtx_tx_row_skip      5     valid with the first row
rtx_tx_row_last      1
==================== ===== ===================================================

bk_tx to bk_mac, frames from the destination MAC on, without FCS.

=================== ===== ====================================================
tx_mac_valid        1
mac_tx_ready        1
tx_mac_data         64    byte 0 in bits 7:0
tx_mac_last         1
tx_mac_bytes        4     valid bytes, 1 to 8, on the last beat (8 otherwise)
tx_mac_abort        1     with the last beat: poison the FCS
tx_mac_withdraw     1     with a poisoned last beat: drop the frame if it has
                          not started on the line
tx_mac_mark         1     with beat 0 of a RST for a segment of no session
=================== ===== ====================================================

Receive path
------------

bk_mac to bk_rxp, frames without preamble and FCS, one beat a cycle at most,
with no backpressure. The status is valid on the last beat.

=================== ===== ====================================================
mac_rx_valid        1
mac_rx_data         64
mac_rx_last         1
mac_rx_bytes        4
mac_rx_status       4     FCS, length, error character, overflow
=================== ===== ====================================================

bk_mac also drives ``mac_up`` (high once the MAC domain is out of reset and
both FIFOs are flushed; ``mac_tx_ready`` is low while it is low) and the
one-cycle core-domain pulses ``mac_err_rx_fcs``, ``mac_err_rx_length``,
``mac_err_rx_char``, ``mac_err_rx_overflow`` and ``mac_err_tx_underrun``. A
transmit frame starts on the line once the MAC side holds two beats or a last
beat, about five MAC cycles after the core's first beat. Before a start the
transmit engine looks for the frame's last beat among the first 8 beats of the
FIFO (``BK_MAC_TX_PEEK_BEATS``). If that beat carries ``tx_mac_withdraw``, the
engine reads the frame off the FIFO at one beat per MAC cycle and sends
nothing of it, also while the gap after the previous frame runs. A withdrawn
frame whose last beat is not yet seen at the start is sent and ends with a
poisoned FCS like any other cut frame. Because the engine never starts on a
single beat that is not a last beat, a frame withdrawn right after its beat 0
is always dropped. The FIFO keeps a copy of the withdraw and last bits of the
8 entries from its head, prefetched like the head entry, and the engine uses
only the entries below the count it sees. The only crossings are
the two FIFOs' Gray pointers, the flush handshake and a toggle that carries
the underrun event.

The flush handshake is the module bk_mac_flush, which the formal proof of the
FIFOs also instantiates. The core side raises a request as soon as its own
ends of the FIFOs are held flushed, unless it still sees the MAC side running,
and it runs once it sees the MAC side running. The MAC side runs from the
cycle in which it sees the request while ready. Either side stops, and
flushes its ends of both FIFOs, as soon as it sees the other side leave that
state. A reset of either domain clears the handshake registers and their
synchronizers in both domains at once, through a reset synchronizer in each
domain fed by both resets. Without this, a side could act on a state that the
other side held before its reset, and a pointer from before a flush could
arrive after the reading side had started again. The transmit engine is held
out of a MAC reset for 12 MAC cycles (``BK_MAC_TX_RST_DELAY``), in which it
pads an open frame to 60 bytes if it is shorter and ends it with a poisoned FCS
and its terminate. The underrun toggle is kept out of that delayed reset. The
toggle and its copies in the core domain are cleared by a reset of either
domain, through a reset synchronizer in each domain fed by both resets, so
the clear is never taken for an underrun and ``mac_err_tx_underrun`` is known
from the first reset on. The engine raises no underrun while the MAC side is
not running.

After a MAC reset the receive engine watches the line at once, before the
flush ends, and a frame whose start character it sees is received whole,
because its first beat reaches the receive FIFO after the FIFO opens. A frame
whose start character came while the engine was still in reset cannot be
received. If it is still on the line in the engine's first cycle, the engine
pushes one marker beat (8 zero bytes, overflow status) once the FIFO opens, so
that bk_rxp drops it and MAC_RX_OVERFLOW counts it once. A frame that the core
side cuts when its side of the handshake stops is closed with the overflow
status but without an error pulse, to avoid counting the same frame twice.

bk_mac to bk_rxp, the fate of a marked frame (valid only, core domain). bk_mac
holds at most one mark, the FIFO position of a beat 0 written with
``tx_mac_mark``, and reports it once:

====================== ===== =================================================
mac_rxp_mark_taken     1     the MAC side has popped the marked beat, so the
                             frame is on the line, whole or cut
mac_rxp_mark_lost      1     a flush dropped the marked beat before that, so
                             nothing of the frame reached the line
====================== ===== =================================================

The core side sees the MAC side's pops through the synchronized read pointer.
When the core side stops, that pointer is the one sampled at the last core
clock edge before ``mac_rst_n`` fell. The MAC side pops beat 0 at the edge
that puts the start character on the line, so a marked frame whose start
character went out less than one core cycle (1.74 ns) before the fall, or
after it, is reported lost after a cut copy has gone out. A marked frame whose
last beat comes with ``tx_mac_abort`` clears the mark without a report,
because its done already has ``commit`` low. This also keeps a withdrawn frame
from being reported taken when bk_mac pops its beat 0 in a drop. The clear
comes with the write of the withdrawn beat, and bk_mac can drop the frame only
after it sees that beat, so the clear must stay at the write.

bk_rxp to bk_trx, validated TCP segments (valid, ready). The payload is in the
receive ring from ``ptr``, which is 8-byte aligned.

==================== ===== ===================================================
rxp_trx_valid        1
trx_rxp_ready        1
rxp_trx_session      6
rxp_trx_seq          32
rxp_trx_ack          32
rxp_trx_flags        8
rxp_trx_wnd          16    unscaled window field
rxp_trx_len          14    payload bytes
rxp_trx_ptr          15    ring byte pointer of the payload
rxp_trx_mss          16    MSS option
rxp_trx_mss_ok       1
rxp_trx_wscale       4     window-scale option
rxp_trx_wscale_ok    1
rxp_trx_stamp        32    ``time_clock_ns`` bits 31:0 when the frame's last
                           beat was in bk_rxp's first stage
==================== ===== ===================================================

Receive ring reads: ``vrx_rxp_rd_valid``, ``vrx_rxp_rd_addr`` (12, word),
``rxp_vrx_rd_data`` (64) ``BK_RING_RD_LATENCY`` cycles later. Space is returned
in order by ``vrx_rxp_free_valid`` and ``vrx_rxp_free_ptr`` (15), the new read
pointer.

bk_rxp to bk_con, ARP (valid only): ``rxp_con_arp_valid``, ``rxp_con_arp_op``
(2, 1 request, 2 reply), ``rxp_con_arp_sha`` (48), ``rxp_con_arp_spa`` (32),
``rxp_con_arp_tpa`` (32).

bk_rxp to bk_sch and bk_tx, the RST for a segment that matches no session
(valid, ready, then done). bk_sch puts the sequence number, the ack field and
the flags into its grant, as for a control frame of bk_con, and bk_tx loads
the addresses and ports in the grant cycle. The fields are held until the
RST's done event. After a done with ``commit`` low, bk_rxp offers the same RST
again. After a done with ``commit`` high, it keeps the RST until bk_mac reports
the frame's mark, and offers it again when the mark was lost.

====================== ===== =================================================
rxp_sch_rst_valid      1     a RST is waiting for its grant
rxp_sch_rst_wait       1     a RST no grant covers is held, also the second
                             one behind a granted RST or one that waits for
                             its mark
sch_rxp_rst_ready      1     the RST was granted in the cycle before, one cycle
sch_rxp_rst_done       1     the granted RST's done event, one cycle
sch_rxp_rst_commit     1     with the done: 1 sent whole, 0 aborted
rxp_sch_rst_seq        32    SEG.ACK, or 0 when the segment has no ACK
rxp_sch_rst_ack_en     1     the segment has no ACK, so the RST carries one
rxp_sch_rst_ack        32    SEG.SEQ + SEG.LEN when ``ack_en`` is set, else 0
rxp_tx_rst_mac         48    destination MAC, the segment's source MAC, byte 0
                             in bits 7:0
rxp_tx_rst_ip          32    destination IP, the segment's source IP
rxp_tx_rst_local_port  16    source port, the segment's destination port
rxp_tx_rst_remote_port 16    destination port, the segment's source port
====================== ===== =================================================

bk_trx to bk_vrx, every segment in order (valid, ready), so that ring space is
freed in order. ``len`` is 0 for a dropped segment.

==================== ===== ===================================================
trx_vrx_valid        1
vrx_trx_ready        1
trx_vrx_session      6
trx_vrx_ptr          15    ring pointer of the first in-order byte
trx_vrx_len          14    bytes delivered
trx_vrx_end          15    ring pointer after the segment's payload
==================== ===== ===================================================

bk_trx to bk_sch and bk_tx, per-session vectors: ``trx_snd_una``,
``trx_snd_wnd`` (scaled), ``trx_cwnd``, ``trx_rcv_nxt`` (each 64x32),
``trx_ack_pend`` (64) and ``trx_dupack_pend`` (64, a duplicate ACK is owed
for a dropped out-of-order segment). bk_sch sends a pure ACK for
``trx_ack_pend`` unless the session's next new-data or go-back segment is a
candidate of the pick to carry it, and for ``trx_dupack_pend`` in every case.
A new-data segment of a session with ``trx_ack_pend`` set ranks above the
new data of sessions without it, and among those sessions the one whose ACK
has been due longest goes first (see bk_sch and bk_tx). The ACK therefore
waits neither for the session's turn in the round robin nor for the ACKs that
fell due after it. A session whose go-back is held after a rewind, or
whose window stops its data, sends the ACK alone. While ``trx_dupack_pend`` is
set, bk_sch grants the session no data, probe, staging or early frame, so the
pure ACK is taken as soon as the session's frames in flight are done. With nothing else
to send it is granted in the third cycle after bk_trx's write-back.
bk_sch publishes ``sch_snd_max`` (64x32) for
bk_trx's duplicate-ACK rule and bk_con's keepalive and ISS floor, and sends ``sch_trx_fin_done`` (64), set from a
flop once our FIN has committed. The flag rises one cycle after
``sch_snd_max`` first counts the FIN and falls at an init or clear of the
session. ``trx_sch_resend_valid`` with ``trx_sch_resend_session``
asks for one segment from una (third duplicate ACK or partial ACK).

bk_trx to bk_rtx, new ACKs: ``trx_rtx_ack_valid``, ``trx_rtx_ack_session``,
``trx_rtx_ack_seq``, and zero-window answers: ``trx_rtx_zero_valid``, a
one-cycle event whose session is in ``trx_rtx_ack_session``. A segment raises
at most one of the two valids. bk_rtx to bk_sch: ``rtx_sch_rewind_valid`` and
``rtx_sch_rewind_session`` (RTO expiry, also taken by bk_trx), and
``rtx_sch_probe`` (64, persist probe due). bk_rtx to bk_con: ``rtx_con_giveup_valid``,
``rtx_con_giveup_session``.

bk_trx to bk_con, connection events (valid only): ``trx_con_evt_valid``,
``trx_con_evt_session``, ``trx_con_evt_code`` (3: SYN-ACK, FIN, RST, FIN
acknowledged, challenge), ``trx_con_evt_seq``, ``trx_con_evt_ack``,
``trx_con_evt_wnd`` (16), ``trx_con_evt_mss`` (16), ``trx_con_evt_mss_ok``,
``trx_con_evt_wscale`` (4), ``trx_con_evt_wscale_ok``. In SYN-SENT bk_trx passes
every segment to bk_con this way. The channel has no ready. Instead bk_con
drives ``con_trx_room`` from a flop, and bk_trx sends an event only in the
cycle after it saw ``con_trx_room`` high (see bk_con and bk_vrx).

bk_rxp and bk_trx to bk_con, segment counts (valid only): ``rxp_con_seg_valid``
and ``rxp_con_seg_session`` for every segment that bk_rxp queues for bk_trx,
and ``trx_con_done_valid`` and ``trx_con_done_session`` for every segment at
the end of its bk_trx pass, killed passes included. bk_rxp matches segments
against ``con_rx_state`` (64x4) from bk_con, which is ``con_state`` except for
a session in SYN_SENT whose last SYN has timed out, or which a close or abort
command has closed, shown as CLOSED. A session whose SYN-ACK was matched
before the timeout or the command still opens, and from then on
``con_rx_state`` follows ``con_state`` again.

bk_vrx to bk_con: ``vrx_con_bad_valid``, ``vrx_con_bad_session``, a message
length that the profile forbids.

Connections
-----------

bk_con owns the connection state and publishes ``con_state`` (64x4),
``con_gen`` (64), ``con_mss`` (64x14, negotiated), ``con_snd_wscale`` (64x4,
the peer's), ``con_rcv_wscale`` (64x4, ours) and ``con_nexthop_mac`` (64x48).
When a session reaches ESTABLISHED it sends one init event to every unit:

===================== ===== ==================================================
con_init_valid        1
con_init_session      6
con_init_iss1         32    ISS + 1, first sequence number of the stream
con_init_irs1         32    IRS + 1, first expected sequence number
con_init_snd_wnd      16    the peer's window field from the SYN-ACK
===================== ===== ==================================================

``con_clear_valid`` with ``con_clear_session`` tells every unit to drop the
session's state after an abort, a reset or the end of a close. bk_con sends a
clear only while its control queue and output register are empty, because
bk_sch grants no control frame to a cleared session and the RST of an abort
would otherwise stay at the head of the queue.
Session events go to bk_vrx (``con_vrx_evt_valid``, ``vrx_con_evt_ready``,
``con_vrx_evt_session``, ``con_vrx_evt_state``, ``con_vrx_evt_cause``) and to
bk_csr (``con_irq_valid``, ``con_irq_session``).

Units
-----

This section gives, for each unit, the pipeline and the rules that its
neighbours rely on beyond the signal tables above.

bk_ing
~~~~~~

A message's throttle decision starts in the first decision slot after its
last beat leaves the register slice at the port (2 to 11 cycles after the port
accepts it, 2.76 on average under load in the unit testbench), so a paused
multi-beat order is never admitted before it has arrived. The user
table is read with beat 0's user tag. Its check result reaches bk_thr
exactly ``BK_THR_CHK_DELAY`` cycles after the start. Reservations are taken
at the check and returned when a verdict rejects. Stage 3 adds a message's
length to its session's reservation as read in stage 2, with the
reservation, return, clear or init that lands on that session at the end of
stage 2 forwarded, so the 64-session select is a cycle ahead of the add. The generation bit is
checked at the verdict and again when an admitted message starts to drain,
and a message whose first row passed that check is written whole.
``ing_bat_valid`` rises in the cycle after the message's last write
handshake, four cycles after the verdict when the write port is free. The rows of a
granted staging frame are read from the staging buffer ahead of the drain, and
the buffer accepts no message into those rows until they have been read. Admission counters
and error pulses fire when a message drains. ``ing_vrx_rej_session_msg``
marks the reject of a session message or a flush, which bk_vrx routes by
session.

The staging data RAM has one read port, shared by the drain and by staging
frames, and a staging read takes it first. While the drain's stage 1 waits
(the write port is busy, or the reject queue is full behind a held response
stream), its row is copied from the RAM output into a register in the first
cycle of the wait and taken from there. A staging read therefore never waits
for the drain, and once bk_tx has the first beat of a staging frame its rows
follow at the rate bk_tx takes them, whatever holds the drain.

The decision offer comes from registers, so ``ing_thr_start`` does not follow
``thr_ing_slot``. The written-message event (``ing_bat_valid`` and its fields)
is registered at the output of bk_ing on the last write handshake, so no output
of bk_ing follows an input. This register takes the place of the one that bk_bat
had at its input, and the number of cycles from an order to its batch state is
unchanged.

The drain selects a row's write offset and partition as the row enters stage
2, with the offset written by the row ahead and the clear of an init
forwarded, and stage 1 registers the message's session as it loads, so no
cycle is added. The write offset advances
for every admitted row ahead of the second generation check. A row that fails
that check belongs to a closed session, whose next init clears the offset, and
a staging-frame message, which is written after a close, never has another
message of its session ahead of it. The figures of ``make synth-units`` for
bk_ing, before and after the written-message event was registered at its
output, were these:

========= ========================= ============ ============
Run       Slack                     Before (ps)  After (ps)
========= ========================= ============ ============
ports     between registers         +11.0        -31.7
ports     from inputs               -317.5       -199.8
ports     to outputs                -317.5       +57.8
ports     from an input to output   -317.5       none
core      between registers         +54.2        +64.5
========= ========================= ============ ============

The worst input path runs from ``con_gen`` through the generation check at the
verdict to the staging hold. The worst path between registers in the ports
run (``ing_ses_s1`` through the queue limit select to ``ing_efflim_s2``) is
logic that the change did not touch.

bk_thr
~~~~~~

A decision takes a pair of cycles. The user bucket is read from its RAM in the
start cycle, dt takes two stages and the shared multiplier takes the user
operands in odd cycles and the venue operands in even ones. The operands are
selected into registers a cycle ahead of the multiply. The venue bucket
is read from flip-flops when the session arrives in cycle 4, its dt takes
cycle 5 and its multiply cycles 6 and 7. The add, cap and compare of both
buckets take cycles 8 and 9, and the verdict is registered for cycle 10. The
user RAM is written in cycle 11. Forwarding covers a following decision of
the same user 2 to 10 cycles later, and of the same session 2 to 6 cycles
later. A register access takes the next decision slot, waits at most two
cycles for it and is acknowledged ten cycles after it. A core reset clears the
venue buckets to rate 0 and burst 0 and leaves the user RAM as it was.

bk_bat
~~~~~~

One close notice leaves per cycle, the lowest session first, and several
closes of one session before its notice merge into one with the latest
boundary. A batch that fills the MSS exactly closes at once. An order longer
than the MSS is split into at most two pieces, which holds for an MSS of 86
bytes or more. A flush command in the same cycle as an order of its session
applies after the order.

bk_bat has no input register for the written-message event. It acts on the
event in the cycle it arrives, because bk_ing registers it, and the batch
state, the close notice and the early latch see an order in the same cycle as
before the register moved. The session's MSS, cutoff and order limit are
selected from the registered session in that cycle. The MSS compares give the
whole part and the remainder. An order joins its batch when the batch's bytes
fit in the room the order leaves below the MSS, which is compared beside the
sum rather than after it.

bk_bat keeps the distance of every deadline from the clock of the cycle
before and adds the clock's step, taken from the low 16 bits of the clock, to
find the deadlines that are due. The compare is exact while the increment
stays below 65,536 ns per cycle, which covers the 1.739 ns of the core clock
and the 20,000 ns a cycle at which ``rto-min-1s`` runs the clock.

The figures of ``make synth-units`` for bk_bat, before and after its input
register moved into bk_ing, were these:

========= ========================= ============ ============
Run       Slack                     Before (ps)  After (ps)
========= ========================= ============ ============
ports     between registers         +17.5        +136.7
ports     from inputs               -164.0       -170.8
ports     to outputs                +279.6       +276.3
ports     from an input to output   none         none
core      between registers         +14.0        +3.5
========= ========================= ============ ============

The worst input paths run from ``time_clock_ns`` through the clock's step to
the early candidates, before and after. The path from ``ing_bat_session``
through the MSS select and the join to ``bat_closed_q`` is met with 1.6 ps to
spare by the layout estimate of the ports run.

bk_rtx
~~~~~~

A segment read is accepted at most every other cycle, with two outstanding.
The payload sum comes exactly ``BK_RTX_SUM_LATENCY`` cycles after acceptance,
and the rows follow it. A cancel drops the oldest read not yet cancelled, whose
sum is still returned. ``rtx_ing_wr_ready`` is low for three cycles after each
accepted read and for one cycle per row read. A free-space event is sent at
init, on every ACK that moves una and when a read finishes, and may repeat a
value. The timers of 16 sessions are checked per cycle, so every expiry is
acted on within eight cycles. On the expiry that reaches the retry limit,
``rtx_con_giveup`` is pulsed instead of a rewind. ``rtx_sch_probe`` rises only
when data is queued, and stays high until a commit of the session or until the
window opens. An ACK beyond snd_max is clamped to it.

A timer action is decided from a scan in four registered steps (compare,
decide, pick, act). The start times of a group are read one cycle before its
compare, and the other timer state in the compare cycle. An action is dropped
when an ACK, a commit, a sample or a session event touches its session in the
four cycles before it or in its own cycle, and the session is scanned again
four cycles later, so an ACK that arrives in the cycle of an expiry is always
applied first.

The rewind, the give-up and the expiry count leave from the act step. The
session's own timer state (mode, RTO, retry count, probe flag, give-up flag and
start time) is written one cycle after it, from registers, with the time of
the act step as the new start. That write counts as a touch of the session, so
the scan that reads the state in the cycle of the write is dropped. An event of
the session in the cycle of the write is applied after the action, as it was
when the action wrote in its own cycle, and a commit in that cycle sees the
mode the action writes. ``rtx_sch_probe`` therefore rises and falls one cycle
later than the act step, and no other outcome moves.

The compare step uses the stored RTO clamped to the session's MIN_RTO and
MAX_RTO as they stand, so a written range reaches a running timer at once and
no RTT sample is needed to apply it. The stored RTO of the next group is
compared with its range in 16-bit halves a cycle before the compare, beside
the start times, and the compare step only selects the floor, the ceiling or
the stored RTO. The floor takes precedence, so MIN_RTO holds also when it is
above MAX_RTO, as it is for a moment when you raise the range by writing
MIN_RTO first. An RTO written in that cycle touches its session and drops the
scan, and a range written in that cycle is seen a cycle late. An expiry
doubles the clamped RTO and clamps the result again.

An RTT sample takes eight registered stages from the ACK to the estimate
write, so that every stage holds at most one 16-bit carry chain.

bk_rtx registers ``time_clock_ns`` where it enters the timer. Every start
time, deadline compare and RTT sample takes that copy, so all of them lag the
clock by the same cycle and no deadline or sample moves. The retry limit, the
compare of each session's RTO range with the initial RTO and the partition
size of the lap step are registered a cycle ahead of their use, so a change
of these settings in the cycle before a session open or an ACK is seen one
cycle late.

bk_rtx samples the per-session partition (``cfg_ses_part_base``,
``cfg_ses_part_size``), the RTO range (``cfg_ses_min_rto_ns``,
``cfg_ses_max_rto_ns``) and the send window (``trx_snd_wnd``) at the falling
edge of ``clk`` into registers without reset, and its logic reads only that
copy. These inputs arrive by 40 percent of the period and hold until 50 ps after
the next rising edge, as every unit input does, so the copy equals what the
rising edge would take and no cycle moves. The paths behind the copy have half a
period. The copy meets hold without delay cells while bk_rtx's clock tree is
less than about half a period later than that of the driving unit. A testbench
must change these inputs after the rising edge, as bk_csr and bk_trx do. A
change after the falling edge is seen a cycle late, and a change in the time
step of the falling edge races the copy.

bk_rtx's snd_max is the end of the data and never counts the FIN. Once a FIN
commit has been seen, an ACK equal to snd_max leaves the timer running, and
only an ACK beyond it (the FIN's ACK) stops it. The first FIN commit starts
the timer if it is not running, a FIN sent again restarts it, and neither
gives an RTT sample. A commit starts or restarts the timer only while some of
its bytes, or its FIN, are unacknowledged, so a resend that completes after
the ACK covering it leaves the timer stopped.

Retry count
~~~~~~~~~~~

The retry count of a session is the number of unanswered RTO expiries in a
row, and the expiry that brings it to ``cfg_data_retries`` gives up. An ACK
that moves una sets it to 0. In a window of 0 every expiry sends the byte at
una again as the probe (see Retransmission start), and a venue that answers
the probes must keep the session open (RFC 9293 section 3.8.6.1). A
zero-window answer (``trx_rtx_zero_valid``) that arrives while the session's
retransmission timer runs therefore sets the count to 0 and sets the
session's answered flag. The next expiry sees the flag, clears it, leaves the
count at 0 and never gives up, because the probe it follows was answered.
The limit thus counts unanswered probes for every setting, 1 included. This
holds whether the byte at una is the first probe's or old data that was
outstanding when the window closed. A commit of the session clears the
flag, ahead of an answer of the same cycle, because the next expiry is then
one of the committed segment and counts. The probe that follows an answered
expiry is committed after that expiry has cleared the flag, and a window that
opens keeps the flag until its first segment is committed, so an expiry that
comes before that segment is still one of the answered probe. A duplicate
ACK, or an ACK of nothing new with a window above 0, changes neither the
count nor the flag, so a venue that stops answering, or answers only with an
open window, is still reset at the limit. The answer changes neither the RTO nor the start time, so the next
probe follows one backed-off RTO after the last. A session that has given up
keeps its count and flag, and an ACK that moves una clears the flag.

The timer registers the answer and its session where they enter (stage z1). In
z1 the answer touches its session as an ACK does, so a scanned action of the
session is dropped when z1 falls in the four cycles before its act step or in
that step, and the session is scanned again four cycles later. The compare
step decides the give-up from the count alone, and the act step reads the flag
and drops the give-up when it is set, which keeps the flag off the scan. The
state write of an expiry takes the count and the flag from the act step. Every
writer of either touches the session, so an expiry never acts on a count or
flag that was written after its compare, except a commit of new data while
the timer runs, which does not touch it. Its clear can then fall between the
compare and the act step, and the expiry counts, as it would have a few
cycles later. An answer whose z1 is the cycle of an
action's state write comes after the action, so the expiry has already left
and the answer's count and flag stand. The count and the flag have these
writes, later ones winning:

=================== ============================= ================================
Write               Cycle                         Count and flag
=================== ============================= ================================
scanner expiry      after the act step            0 if the flag was set, else count
                                                  + 1, both read in the act step,
                                                  and the flag cleared
ACK moving una      second after the ACK enters   0, flag cleared
commit              of the commit                 flag cleared
zero-window answer  z1                            0, flag set, while the timer runs
                                                  and the session has not given up
session clear       of the clear                  0, flag cleared
session open        of the open                   0, flag cleared
=================== ============================= ================================

The figures of ``make synth-units`` before and after the answer was added
were these (slack in ps):

====== ===== ========================= ======== ========
Block  Run   Slack                     Before   After
====== ===== ========================= ======== ========
bk_rtx ports from inputs               -283.3   -193.1
bk_rtx ports between registers         -222.5   -216.9
bk_rtx core  between registers         -11.7    -44.3
bk_trx ports between registers         -51.4    -43.3
bk_trx core  between registers         +9.1     +43.9
====== ===== ========================= ======== ========

The worst core path of bk_rtx after the change is the row sum of bk_rtx_rd
that follows the lane RAM read (``rtx_part_e_s6``), which the change does not
touch and whose slack moves by about 80 ps between runs.

Retransmission start
~~~~~~~~~~~~~~~~~~~~

The retransmission target counts from the third duplicate ACK (its last byte
on the receive 25GMII) or from the RTO deadline to the start character of the
resent frame on the transmit 25GMII, and it is 100 ns. Cycle R below is the
core cycle in which the resend request (``trx_sch_resend_valid``) or the
rewind (``rtx_sch_rewind_valid``) is high at bk_sch. Core cycles are 1.739 ns
and MAC cycles 2.560 ns.

From the trigger to the request:

.. list-table::
   :header-rows: 1
   :widths: 50 25 15

   * - Step
     - Cycles
     - Worst
   * - last byte on the receive 25GMII (the edge that samples its word) to
       the last beat written into the receive FIFO
     - 4 MAC
     - 10.24 ns
   * - receive FIFO crossing and bk_mac's output register
     - 4 to 5 core
     - 8.70 ns
   * - bk_rxp, last beat to the segment at bk_trx
     - 10 core
     - 17.39 ns
   * - bk_trx, segment taken to the resend request
     - 6 core
     - 10.43 ns
   * - third duplicate ACK to R
     - 20 to 21 core and 4 MAC
     - 46.76 ns
   * - phase of the RTO deadline within its core cycle
     - up to 1 core
     - 1.74 ns
   * - bk_rtx, clock at the deadline to the rewind
     - 4 to 7 core
     - 12.17 ns
   * - RTO deadline to R
     - 4 to 8 core
     - 13.91 ns

The crossing takes 3 or 4 core cycles through the three pointer stages of the
FIFO, depending on where the write falls against the core clock, and one more
for the output register. ``make measure-retx`` (seed 1) puts R 42.47 to
44.18 ns after its trigger for the third duplicate ACK, which it takes at the
edge that samples the word after the last byte (the terminate of a 64-byte
frame), one MAC cycle late. It takes the RTO trigger as the
original's start character plus the RTO, which is earlier than the timer's
deadline by the time from that start to the commit that starts the timer, and
puts R 21.4 to 27.3 ns after it. In traces of two rounds of
``rst-retx-abort`` (seed 1) the timer's deadline falls 14.4 and 15.3 ns after
the original's start character plus the RTO, and R 12.3 and 13.1 ns after the
timer's deadline.

From R to the resend's first beat at bk_mac (``tx_mac_valid``):

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Step
     - Core cycles
     - Signal at its end
   * - resend request to the grant, session idle
     - 2
     - ``sch_tx_valid``
   * - rewind to the first go-back grant, session idle
     - 8
     - ``sch_tx_valid``
   * - request to the abort
     - 1
     - ``sch_tx_abort``
   * - abort to the poisoned last beat at bk_mac, when bk_mac takes the
       beat held in the cycle of the abort
     - 1
     - ``tx_mac_abort``
   * - registered done of the session's own aborted frame to the resend's
       grant
     - 2
     - ``sch_tx_valid``
   * - grant of a frame read from bk_rtx to its first beat
     - 11
     - ``tx_mac_valid``

On the transmit side, the resend's first beat at bk_mac is followed by its
second beat one core cycle later, which crosses the transmit FIFO in 3 to 4
MAC cycles, and the start character follows 2 MAC cycles after that: 14.5 to
17.1 ns (``make measure-retx`` gave 14.8 to 16.9 ns on an idle line). A frame
ahead of the resend holds the line until its end, and the start character of
the next frame comes at the earliest after the frame's FCS, its terminate and
12 idle characters. Two bounds follow from this:

* A long frame fills the transmit FIFO up to its write limit of 8 beats (see
  bk_mac), because bk_tx writes a beat every core cycle and the MAC reads one
  every MAC cycle. Its last beat, presented to bk_mac in cycle P, is written
  within one MAC cycle, has at most 8 beats of the FIFO to leave ahead of and
  with it, and the FCS, terminate and gap take 3 MAC cycles more. The next
  start character is at most 12 MAC cycles (30.72 ns) after cycle P begins.
  bk_tx holds a beat that bk_mac has not taken unchanged, so when the FIFO is
  at its limit in the cycle of the abort, the poisoned beat follows the held
  beat k instead. k is written at most one MAC cycle after R+1 begins, and the
  poisoned beat is read right after it, at most 9 reads later, so the line is
  free at most R + 1.74 + 2.56 + 30.72 = R + 35.02 ns. This is the bound of
  the long-frame rows.
* A short frame of at most 62 bytes, whose first beat is presented in cycle
  F, starts at most 17.1 ns after cycle F, and with its FCS, preamble and
  gap holds the line for 11 MAC cycles (28.16 ns), so the next start
  character is at most 45.26 ns after cycle F.

The resend starts at the later of the two times: its own first beat plus
17.1 ns, and the end of the line held by the frame ahead. The table gives
each kind of frame that can hold the line at R in its worst placement, with
the request at its worst (46.76 ns after the third duplicate ACK, 13.91 ns
after the RTO deadline).

.. list-table::
   :header-rows: 1
   :widths: 22 38 10 10 10 10

   * - Frame held at R
     - What the resend waits for
     - First beat of the resend
     - Line free (ns after R)
     - After the third duplicate ACK (ns)
     - After the RTO deadline (ns)
   * - none
     - its grant and read
     - R+13, R+19 after a rewind
     -
     - 86.47
     - 64.05
   * - new data, early frame after its latch or zero-window probe of another
       session
     - the FIFO: the frame is aborted, its poisoned beat is at bk_mac in R+2
       or behind the held beat, and its read is cancelled (R+4) before the
       resend's read
     - R+16, R+19 after a rewind
     - 35.02
     - 91.68
     - 64.05
   * - staging frame of another session
     - the FIFO: aborted as new data, its staging rows drain beside the
       resend's read
     - R+13, R+19 after a rewind
     - 35.02
     - 86.47
     - 64.05
   * - new-data, staging or early frame of the resending session
     - the FIFO, and the frame's done when bk_mac takes its poisoned beat,
       at most R+5 on a steady line and at most R+10 through the FIFO stall
       (below), then a grant two cycles after the registered done, or the
       rewind in the cycle after it
     - R+19 to R+24, R+25 to R+30 after a rewind
     - 35.02
     - 96.90 to 105.60
     - 74.49 to 83.18
   * - early frame of another session before its latch
     - nothing: the poisoned beat is withdrawn behind its beat 0 in the
       FIFO, so bk_mac drops the frame
     - R+13, R+19 after a rewind
     -
     - 86.47
     - 64.05
   * - early frame cut at its latch in R, or staging frame rejected by its
       verdict in R, of another session
     - the frame, which keeps its unmarked poisoned beat: the beat is
       presented in R+2 and bk_mac pads the frame to 60 bytes
     - R+13, R+19 after a rewind
     - 47.00
     - 93.76
     - 64.05
   * - control frame of bk_con or ARP (up to 62 bytes, 8 beats)
     - granted in R at the latest, its last beat leaves the header slot in
       R+9
     - R+20
     - 48.74
     - 98.64
     - 65.79
   * - RST for a segment of no session, keepalive probe, pure ACK (54
       bytes, 7 beats)
     - aborted, it leaves the header slot by R+2 without a beat or with a
       withdrawn poisoned one, or by R+8 through the FIFO stall. A frame cut
       after its beat 0 is dropped, and one whose beat 1 was presented in
       R+1 can start, padded to 60 bytes. The resend waits for the done of
       the resending session's own ACK.
     - R+13 to R+19, R+19 after a rewind, R+19 to R+24 and R+25 to R+30
       behind the session's own ACK
     - 45.26
     - 92.02 to 96.90, up to 105.60 behind the session's own ACK
     - 64.05, up to 83.18 behind the session's own ACK
   * - RST for a segment of no session, keepalive probe, pure ACK, new-data,
       staging or early frame whose beat 0 follows a long frame whose last
       beat bk_mac takes in R at the latest
     - the long frame's tail, which is not aborted. The cut frame waits
       behind it in the FIFO and is dropped when cut after its beat 0. One
       cut after a later beat can start before bk_mac sees the withdrawn
       beat, and is then padded to 60 bytes and holds the line for 11 MAC
       cycles.
     - R+13 to R+19, R+19 to R+25 after a rewind
     - 30.72 when dropped, 58.88 when it starts
     - 96.90 when dropped, 105.64 when it starts
     - 74.49
   * - control frame or ARP frame, of the resending session or another, in
       bk_tx's next slot behind a long abortable frame, or in the FIFO behind
       a long frame's tail
     - the long frame's line time as above, then the short frame, which is
       not aborted and holds the line for 11 MAC cycles
     - R+20, about R+31 through the FIFO stall
     - 63.18, about 71 through the FIFO stall
     - 109.94, about 118 through the FIFO stall
     - 77.09, about 85 through the FIFO stall
   * - retransmission of another session
     - not aborted (R-32)
     - after it
     - see below
     - see below
     - see below

The line-free column is measured from the start of cycle R. The long-frame
rows come to R + 35.02 ns, as derived above, which is earlier than the
resend's own first beat plus 17.1 ns in every such row, so these rows are set
by the resend's own path. A short frame granted in cycle R presents its first
beat in R+2 (R + 3.48 ns + 45.26 ns). An aborted RST, keepalive probe or
pure ACK whose beat 0 is presented in R+1 has the withdrawn beat right behind
it and never starts. One whose beat 1 is presented in R+1 can start before
bk_mac sees the withdrawn beat, and is then padded to 60 bytes, so its beat 0
in R gives the bound R + 45.26 ns. No frame but a retransmission is granted from R+1 on while a
retransmission is pending (see below), so the short frames can be granted in
cycle R at the latest, because their decision was made in R-1 before the
request was seen. After a rewind the resend's own first beat comes in R+19,
so no row is below 64.05 ns after the RTO deadline.

An abortable frame whose beat 0 follows a long frame in bk_tx's output is not
always aborted before it starts. This holds for a RST or keepalive probe in
bk_tx's header slot, a new-data frame there, and a staging or early frame,
whose beat 0 leaves from its grant once bk_tx holds no frame while the FIFO
may still hold the long frame's tail. When bk_mac takes the long frame's last
beat in cycle R or earlier, bk_tx has registered the frame's beat 0 before
``sch_tx_abort`` comes in R+1, and holds it while the FIFO is at its limit.
The abort poisons the beat after it and withdraws the frame, and the long
frame has no beat left to abort. The long frame's last beat is presented in R
at the latest, so its tail frees the line at most R + 30.72 ns. The cut
frame's beats wait behind the tail in the FIFO, and bk_mac drops the frame
when it sees the withdrawn beat before the start. This always holds for a
frame cut after its beat 0, because bk_mac never starts on one beat that is
not a last beat. A frame cut after a later beat had its first beats taken
while the tail drained, and bk_mac can start it before the withdrawn beat is
seen. It is then padded to 60 bytes and holds the line up to R + 58.88 ns, as
before the mark. When bk_mac takes the long frame's last beat in R+1 or
later, beat 0 would be sent in the cycle of the abort, so the frame leaves
without a beat. ``rst-retx-abort`` meets this placement with a RST and
``retx-behind-ack`` with a pure ACK. The resending session's own next
new-data frame behind its long frame is one of these frames too, and its
resend waits for both dones. It starts 96.90 ns after the third duplicate
ACK at the worst when the frame is dropped and up to 105.64 ns when the frame
has started, and ``retx-own-next-frame`` measures 102.40 ns for a frame cut
after 76 to 84 bytes. ``retx-own-data`` places the ACK only inside a frame
that had started on the line, so it does not sample this case.

The 102.40 ns of ``retx-own-next-frame`` is set by the resend's own path and
not by the line. In round 54 on seed 1, N+1 (cut after 76 bytes) was in
bk_tx's payload slot and N+2 in its header slot at R. bk_tx loaded the
poisoned beat in R+1, and the FIFO, held at its write limit while bk_mac
sent N's gap and N+1's start character, took it only in R+7. The dones of
N+1 and N+2 followed in R+8 and R+9, the resend was granted in R+12 and its
first beat reached bk_mac in R+23. bk_mac could have started the resend 7
MAC cycles (17.92 ns) before it did.

This FIFO stall holds for every frame whose done waits for bk_mac to take its
poisoned beat. bk_mac pops nothing for 3 MAC cycles between the last beat of
one frame and beat 0 of the next (two gap cycles and the start character),
and the core side sees the next pop about two cycles later, so a beat that
bk_tx holds in its output register while the FIFO is at its write limit can
wait until R+7. The poisoned beat follows that beat, so it is taken by R+9
and the cut frame is done by R+10. For another session's frame this only
delays the release of the header slot to R+8 and the resend's first beat to
R+19. For the resending session's own frame, or its own pure ACK, the grant
waits for the done, and the first beat comes as late as R+24 (105.60 ns
after the third duplicate ACK, 83.18 ns after the RTO deadline). A control or
ARP frame in the header slot behind a long abortable frame in its stall fares
worse. The long frame's poisoned beat waits in the output register until
about R+9, so the line is free about R + 41 ns rather than R + 35.02 ns, and
the control frame's beats enter the FIFO at the MAC's rate behind it. It
leaves the header slot about R+20, the resend's first beat comes about R+31,
and the control frame holds the line until about R + 68 ns. The resend then
starts about 118 ns after the third duplicate ACK, or about 85 ns after the
RTO deadline. These figures are worked by hand from bk_mac's gap and the
stall of round 54, and they depend on the phase of the two clocks.

Reporting the done of a frame cut in the payload slot at the cut, and
dropping a frame without a beat behind it in the next cycle, puts the dones
of round 54 in R+2 and R+3 and the first beat in R+17. With that change
``retx-own-next-frame`` passed on seeds 1 to 3 (worst 92.16 ns in the
placement) and ``make test-schtx`` sent its resend behind a 9,000-byte frame
7 cycles sooner, but the random traffic of ``make test-schtx`` then ended
1,037 frames by aborts against 98, and one session's stream was not
acknowledged within the test's 60,000 cycles because its new-data frame was
aborted again and again. The likely cause is bk_sch's wait between two abort
pulses, which ends at the dones of the ended frames, so the early done lets
the pulses follow each other while the cut frames are still in bk_tx. The
change is therefore not part of the design. A version of it needs a wait
that lasts until bk_mac has taken the poisoned beats.

The 100 ns holds by construction after the third duplicate ACK for every
frame that is alone at R, including a long frame of the resending session or
of another (96.90 ns and 91.68 ns), and for every abortable frame that bk_mac
drops behind a long frame (96.90 ns). It does not hold for an abortable frame
cut behind a long frame after it has started (105.64 ns), for a frame or pure
ACK of the resending session whose poisoned beat waits out the FIFO stall
(105.60 ns), and for a control or ARP frame, which is not aborted, queued
behind a long one (109.94 ns, about 118 ns through the FIFO stall). Of
these figures, 46.76 ns lie in the receive path, 30.72 ns in the long frame's
tail in the transmit FIFO and the MAC, and 28.16 ns in the frame behind it,
which is padded to 60 bytes once it has started. Such a frame would have to
wait to be granted, or to leave bk_tx, until the long frame's tail has left
the FIFO, and a control or ARP frame would also have to be aborted and
queued again. After the RTO deadline every row holds, the worst being
about 85 ns. ``make measure-retx`` samples neither worst placement, because its
new-data frames are early frames of one length and its short frames come
alone. The rows that hold with the least margin are 98.64 ns (a control frame
of bk_con alone at R), 96.90 ns (the resending session's own frame or pure
ACK on a steady line), 93.76 ns (an early or staging frame that its latch or verdict cut in R)
and 86.47 ns on an idle line.

bk_sch and bk_tx make two cuts on these paths. bk_tx applies the abort to the
beat it sends in the cycle of ``sch_tx_abort`` rather than a cycle later,
which saves a core cycle whenever bk_mac takes the beat held in that cycle.
For the resending session's own aborted frame, the resend no longer waits the
7 cycles of the stale mask after the done: the registered done of the
session's aborted frame makes its pending resend a candidate of the next
cycle, as a resend request is in the cycle it arrives, because the resend
reads una and snd_max, which the aborted frame leaves alone. Without it the
resend's own first beat would come at R+23 (103.86 ns). The rows of the short
frames alone at R rely on the hold of every grant but a retransmission's from
R+1 on: without it a control frame decided in R would be granted in R+1 and
put the resend at 100.38 ns. A staging frame of another session relies on
bk_tx taking the rows of an aborted staging frame beside the read port, so
that the resend's read does not wait for them.

A retransmission never aborts another one. When two sessions ask within a few
cycles of each other, the second resend starts after the first has left the
line, up to about 560 ns after its trigger for a first resend of 1,514 bytes
at MSS 1,460. This is the one case in which the 100 ns does not hold.

bk_trx drives the resend request from its write-back stage rather than from a
register behind it, and bk_sch counts a resend or rewind request toward
``sch_tx_abort`` in the cycle it arrives.

bk_sch picks a session of each class in two registered levels. The first
level picks one session in each group of eight and registers it, and the
second picks among the eight groups, checks the session's request again and
reads its sequence number and length into the decision register. The first
level works one cycle ahead: it takes a session whose stale count is in its
last cycle, and a resend request in the cycle it arrives, so a resend is
decided in the same cycle as with a one-level pick and no cycle is added on
this path. ``make test-schrtx`` sends the first go-back segment eight cycles
after the rewind pulse, for every offset of the ACK up to the rewind's first
cycle.

bk_sch and bk_tx
~~~~~~~~~~~~~~~~

bk_sch is built from the modules below, which pass per-session state to each
other as flat vectors.

================ ==============================================================
Module           Contents
================ ==============================================================
bk_sch           decision register and grant, staging and early-start grants,
                 early-frame latch, abort, status toward bk_con
bk_sch_pick      registered level requests, candidates, the two-level pick and
                 the choice of class, round-robin pointers
bk_sch_ctrl      sequence numbers of bk_con's control frames, the FIN owed and
                 the FIN committed of each session, the round robin of the FIN
                 and keepalive probe sent again
bk_sch_state     per-session state (rd, snd_max, closed boundary, counts and
                 flags) and the flags the pick reads
bk_sch_done      registered done event, commits, carried ACKs and counters
bk_sch_win       send window of one session, one instance per session
================ ==============================================================

bk_sch offers its decision on ``sch_tx_valid`` whether or not bk_tx is ready,
and the frame is granted in a cycle where ``tx_sch_ready`` is also high. No
input of bk_sch reaches ``sch_tx_valid`` or one of its other outputs through
logic alone. The decision is withdrawn by registered terms only, so an event
at the ports acts on the grant from the next cycle on, as it acts on the
decision. A staging frame or an early start is decided only while bk_tx is
idle and no decision is shown, so bk_tx is ready whenever one is offered, and
``sch_ing_stg_grant`` and ``sch_bat_erl_grant`` are the offer of that class
without ``tx_sch_ready``. bk_sch raises ``sch_rxp_rst_ready`` from a flop in
the cycle after the RST's grant and picks no RST in that cycle, because bk_rxp
still offers the granted one. None of this adds a cycle to the order path or
to the retransmission start. A closed batch on an idle session
is granted four cycles after its notice: the notice is registered where it
enters bk_sch, the window needs one more cycle, and the pick takes two. The
window turns ``sch_con_drained`` and the drained terms of the FIN, staging and
early-start checks low for the cycle after a notice of the session, because
they lag the new closed boundary by that cycle. A notice that finds its
session drained and idle marks the batch to be sent alone. Until the session's
next grant, rewind or lift, later notices of the session are held in a
boundary register of their own, where they merge, and the closed boundary
moves to that register's value at that event. A batch that closes before the
first one is granted therefore does not join it. bk_sch registers
``trx_snd_una``, ``trx_snd_wnd``, ``trx_cwnd``, ``trx_ack_pend``,
``trx_dupack_pend`` and ``rtx_sch_probe`` where they enter, so each acts one
cycle after bk_trx or
bk_rtx changes it. A move of una masks the session from the next cycle until
its window has caught up. A resend or go-back segment granted in the cycle of
the move therefore starts at or above una as it was a cycle before. A go-back
segment that the move passes is dropped from bk_tx's header slot as described
below, and a resend sends again at most the bytes that the move acknowledged. A rewind or a lift of rd takes una as it is in its own cycle, so an
ACK that arrives in the cycle a rewind starts is applied first, as before. A control frame takes its sequence
number from bk_con when ``con_sch_ctrl_seq_set`` is set (SYN, the ACK of the
SYN-ACK, the RST to a bad SYN-ACK). Otherwise bk_sch fills it: snd_nxt for the
RST of every reset cause (abort, RTO retries, bad length, keepalive), one less
than snd_nxt for a keepalive, and the end of the data for a FIN, also when the
FIN is sent again. snd_nxt is the larger of rd and snd_max, because a rewind
sets rd back to una. The pure ACKs and duplicate ACKs of the pick and the
keepalive probe sent again take the same snd_nxt. The choice between rd and
snd_max uses the window's registered rd-below-snd_max flag, which is settled
once the session is. A control frame that takes snd_nxt waits until its
session is open and settled.

Sessions whose delayed ACK is due are served in the order in which their
ACKs fell due, to within a tick of 64 cycles (111.3 ns). bk_sch_pick keeps a
5-bit age for each session. It is 0 while the session's registered
``trx_ack_pend`` is low and otherwise counts the ticks of a free-running
6-bit counter up to 31 (3.45 us). A frame of the session granted while its
ACK is due marks the session as the ACK's carrier. The mark stays until the
session's frames are all done, and the session is left out of the order
while it is marked and during the hold after a commit (``BK_SCH_HOLD``), so
an ACK that is being paid off is not taken for one that still waits. An ACK
whose carrier was aborted keeps its age, and so does one that stays due after
a committed carrier because rcv_nxt moved after the header was built. A
registered mask marks the oldest of the waiting ACKs whose session has new
data to carry it (data in the window, no rewind, resend or owed duplicate
ACK, also while the session's stale count runs). It is built in three
registered steps (the waiting ACKs, the ages present among them, and the
sessions at the highest one), so it lags the session state by three cycles.
At a tick the ages move one step ahead of the ages present, and the mask is
empty for that one cycle. The first level of the pick takes the new-data class from these rows, in this
order:

* the sessions with a due ACK and a new-data candidate that the mask marks,
* when the mask marked no such candidate in the cycle before, every session
  with a due ACK and a new-data candidate,
* the new data of every session.

All three use the data pointer, and the pure-ACK class still ranks above
them. A session with a due ACK and a new-data candidate sends the ACK on that
data, and one without such a candidate sends it alone, exactly as without the
ages, so the ages change the order of the frames and not their number. With
the round robin alone, a session whose ACK fell due just behind the data
pointer waited for every other session whose ACK fell due later, up to a full
turn (43 frames and 4.7 us in ``delack-under-load``). With the ages it waits
for the frame on the line, the frame already granted to bk_tx, and one frame
for each ACK that fell due at least one tick before its own, while the waits
stay below 3.45 us. Whether the mask marks a candidate is registered a cycle
ahead, leaving out the session granted in that cycle, so that no reduction
is added in front of the request vector. When a marked session stops being a
candidate in that cycle for another reason, the first row is empty and the
cycle gives no decision. A mark can outlive its ACK by up to four cycles,
which gives that session one grant at most ahead of its turn and sends no
extra frame. The ages and the mask come from registers, and the first level
gains one input on the AND that forms its request vector, so the pick keeps
its two cycles.

While the peer's window is 0 and the zero-window probe is the only byte beyond
una, snd_nxt is una instead. A peer with a window of 0 drops the probe byte and
keeps its RCV.NXT at una. RFC 9293 section 3.10.7.4 accepts a segment of length
0 in a window of 0 only at SEG.SEQ = RCV.NXT, and RFC 5961 section 3 resets
only on a RST there, so a pure ACK or RST at una + 1 would be dropped. 4.4BSD
pulls snd_nxt back to snd_una in the same way while the window is closed. The
rule holds exactly while all of these are true for the session:

* the peer's window (``trx_snd_wnd``) is 0,
* snd_max is una + 1,
* no FIN has been sent.

The byte beyond una is then the probe, or a segment of one byte that the peer
has dropped like the probe. A FIN sent into a window of 0 is left out, because
a peer can take it there, and its RCV.NXT is then beyond the FIN. The probe
itself, new data and retransmissions still start at rd or una as before, and
rd and snd_max are not moved, so the rule ends by itself. An ACK of the probe
byte brings una up to snd_max, and a window update makes the window nonzero.
After either, snd_nxt is again the larger of rd and snd_max. A rewind sets rd
to una and leaves the rule as it was.

The window pipeline of each session registers the rule as
``sch_win_probe_only_s1``, from the window registered where it enters,
snd_max, una and the FIN-sent flag of bk_sch_state. No other state is kept.
The flag lags snd_max and una by one cycle, as the rd-below-snd_max flag lags
rd, so it is settled once the session is. A change of the window alone does
not mask the session, so a pure ACK or RST granted up to three cycles after
``trx_snd_wnd`` changes can still carry the earlier choice, as if the window
update had arrived those few nanoseconds later.

An ARP request or reply has no sequence number and is granted whatever the state of its session, because a request goes out
before the session opens and a reply uses session 0 only as its channel.
bk_tx starts a frame without payload two cycles after its
grant. A frame with payload from bk_rtx starts once its payload sum is in, two
cycles after the sum, so that the MAC is never left without a beat between the
header and the payload. A staging frame starts at its grant, as described under
the order-to-wire path, and holds its last beat until its verdict is in. The
done event of a frame comes one cycle after its last beat and carries the ack
field and its time stamp.

bk_sch raises ``sch_con_ctrl_ready`` from a flop in the cycle after it grants
a control frame or takes a FIN, and takes no control frame in that cycle, so
bk_con holds each frame for one cycle after its grant or take. A FIN is never
granted from the channel. bk_sch takes it in the cycle it is first shown,
whatever the state of its session or of any other, and sets the session's
FIN-owed flag (see the FIN below). A control frame that uses rd is granted at
the earliest two cycles after bk_con presents it. Its sequence number and the
settled state of its session are taken in the cycle before, so the frame of
bk_con reaches the decision register through its kind and valid only. A close
notice of the session does not hold the frame, because none of these frames
reads the closed boundary.

A retransmission preempts the frames that bk_tx holds for other purposes.
``sch_tx_abort`` is a one-cycle pulse that ends every frame of these kinds that
bk_tx holds in either slot, in the cycle of the pulse:

* new data, a zero-window probe and an early frame, before or after its latch,
* a staging frame, of the resending session or another,
* a RST for a segment of no session, a keepalive probe and a pure ACK.

Retransmissions, ARP frames and the other control frames of bk_con are never
aborted, although a go-back frame can be dropped (see below). bk_tx sends a
poisoned last beat in place of the beat that the frame would have sent in that
cycle, or drops a frame that has not sent its beat 0 without a beat, so the
poisoned beat is at bk_mac in the cycle after the pulse. A frame whose last
beat has already gone is not touched and commits. An aborted pure ACK rolls
nothing back, because it may carry a sequence number below rd in a window of
0. Its done leaves rd alone and the session's pending ACK set, so the ACK is
decided again once no retransmission is pending.

bk_tx sets ``tx_mac_withdraw`` with the poisoned beat of a frame that the pulse
ends, and bk_mac drops such a frame whole when it sees that beat before the
frame's start (see the paragraph on bk_mac under the receive path). The mark
is set only when the pulse is the first cut of the frame. These cuts poison
the frame without the mark, so it goes to the line padded to 60 bytes as
before:

* an early frame whose batch no longer fits the window at the latch,
* a speculative staging frame that its verdict rejects,
* a go-back frame dropped by ``sch_tx_drop``.

A frame already ended by one of these keeps its unmarked poisoned beat when a
pulse follows. A reject or a latch in the cycle of the pulse comes second, so
that frame is withdrawn. An underrun, a flush and a MAC reset end a
frame inside bk_mac and are not affected. The mark travels with the poisoned
beat through bk_tx's output register and the transmit FIFO, so it adds no
cycle on any path, and the drop costs bk_mac one MAC cycle per beat of the
withdrawn frame, which lies in the FIFO before the resend's first beat.

bk_sch raises the pulse in the cycle after a resend or rewind request arrives,
or in any later cycle while one is pending, when bk_tx holds an abortable frame
that no earlier pulse has ended. It does so also when the requesting session
waits for a frame of its own that an abort does not end (its FIN or another
control frame), so that such a frame never lets a long frame of
another session go whole ahead of the resend. It counts the abortable frames from
their grant to their done at its port, before the done's own register, and
the ones already ended, so it never raises the pulse while bk_tx holds none.
After a pulse it raises no other until bk_tx holds no abortable frame.
Without that wait, the random traffic of ``make test-schtx`` with 3 percent
loss was resent without end, because every resend also ended the frames
granted since the one before. From the
cycle after a request arrives until no request is pending, bk_sch grants
retransmissions only. A rewind stays pending until its first go-back segment
is granted, also when the peer's window is 0 and that segment is one byte, so
that no staging or new-data frame is granted in the cycles between the rewind
and the go-back. After the rewind, the session owes its go-back segment while
``sch_rto_one`` is set and no go-back segment of that rewind has been granted.
The owed segment counts as pending while the stale count that the rewind
starts runs, because the window flags still show rd as it was before the
rewind, and afterwards while the window offers the segment (rd below snd_max
and ``sch_win_goback_ok_s4``). Later stale counts of the session do not make
it pending, so a session whose settled window offers no go-back segment sends
its new data, FIN and pure ACKs as usual. During the count only a
retransmission of the session, a move of una, an init or a clear can touch
it, so the count lasts ``BK_SCH_STALE`` (4) cycles unless one of them
restarts it. Every other frame, a control frame of
bk_con or a pure ACK included, waits, and one that was decided in the arrival
cycle is withdrawn at its grant. The pulse therefore ends exactly the frames
that were granted before it, and a new-data frame in bk_tx's next slot cannot
go whole ahead of the resend.

A resend or rewind of a session that has a frame in bk_tx waits for that
frame's done, as before, so a frame that rolls back never has bytes sent
behind it. When the session's last frame is an aborted one and a resend is
pending, its registered done makes the resend a candidate of the next cycle,
as an arriving request is, and the stale mask is not waited for, because the
resend reads una and snd_max, which the aborted frame leaves alone. This also
holds when the abort ends two frames of the session (a long frame and the
next one behind it in the header slot), whose dones come in consecutive
cycles. bk_sch keeps a second stale count per session for this test, which
every change of the session restarts except the done of an aborted frame, so
the first done's mask does not hold back the resend at the second. A rewind
still starts in the cycle after the done.

No frame of a session starts beyond one of its frames that an abort ended.
A session that holds an abortable frame in bk_tx at the pulse gets no grant
but a resend until its count of abortable frames is back at zero, that is
until the ended frames are done and rd has rolled back. The hold also covers
bk_con's control frames of the session, whose sequence number comes from rd.
It starts in the cycle after the pulse, which is the first cycle in which an
ended frame's done can reach bk_sch's port and free bk_tx's header slot, and
it ends after the registered done that moves rd.

``sch_tx_drop`` is a one-cycle pulse that ends the frame in bk_tx's header
slot, of any kind, as an abort does: without a beat if it has not sent beat 0,
else with a poisoned beat. From the cycle after the pulse the session gets no
grant but a resend until all its frames are done, in the same way as after an
abort. bk_sch raises it for a go-back frame that still
waits in the header slot when una has passed its first byte, two cycles after
bk_trx moves una at the earliest. Its done rolls rd back to the frame's start,
and rd is then lifted to una, so no byte below the new una goes on the line
after the ACK. A resend is not dropped, because the rollback would set rd back
to the old una and send every byte in flight again. A go-back frame whose last
beat has left bk_tx by the pulse is sent whole. Measured from the last byte of
the ACK that covers its first byte, una moves at bk_trx after at most
46.76 ns, the pulse comes two cycles (3.48 ns) later, and a frame of 7 beats
whose last beat was handed to bk_mac just before it can wait 13 MAC cycles
(33.28 ns) behind the tail of another frame, so such a frame can start on the
line up to about 84 ns after that ACK. ``goback-above-una`` allows 100 ns.

A session that ``con_state`` shows in CLEARING is registered as resetting, and
from the next cycle on bk_sch offers none of its frames but the control frames
of bk_con: no new-data, staging or early frame, go-back, resend, probe or pure
ACK, no FIN, whether owed or sent again, and no keepalive probe sent again. A
decision of the session is withdrawn at its grant. The state leads the RST
through bk_con's control queue by at least two cycles, so every frame of the
session granted before that goes ahead of the RST, and none follows it. A pending retransmission of
a resetting session holds no other grant and raises no abort. Orders already
admitted into the partition stay there and are lost with the session at the
clear.

An aborted keepalive probe is sent again by bk_sch, because bk_con has already
let it go. The done of the aborted probe sets a flag of the session, and the
probe is offered again once the session is fresh and idle with no
retransmission pending, as the FIN is sent again, with snd_nxt - 1 as its
sequence number and rcv_nxt as its ack. The flag is offered only while
``con_state`` shows the session ESTABLISHED, and a grant of the probe or an
init or clear of the session clears it (R-34). An aborted RST for a segment
of no session is offered again by bk_rxp.

A RST for a segment that matches no session is granted as a frame of kind
``BK_FR_REPLY`` under a scheduler class of its own. It ranks below the
retransmission classes (resend and go-back) and below a frame of bk_con that
can be granted in the same cycle, and above the FIN and keepalive probe sent
again, pure ACKs, data and probes. The retransmission classes rank above the
control frames of bk_con, which wait while a retransmission is pending. It waits behind
retransmissions because a RST for a stranger has no deadline, while a
retransmission must start within 100 ns. A resend or a go-back after a rewind
is one segment per request, so the RST cannot starve. With nothing else
to send, the grant comes in the cycle after ``rxp_sch_rst_valid`` rises. The
grant carries session 0, ``sch_tx_seq`` = ``rxp_sch_rst_seq``,
``sch_tx_ctrl_ack`` = ``rxp_sch_rst_ack`` and ``sch_tx_ctrl`` =
``BK_CTRL_RST_ACK`` when ``rxp_sch_rst_ack_en`` is set, else ``BK_CTRL_RST``.
Session 0 is only the number the grant carries. The RST's grant and done leave
every session's frame counts, stale and hold timers alone, and its done
changes no session's state, sends no commit or carried ACK and counts nothing.

bk_rxp offers one RST at a time, the second only after the first one's done.
While ``rxp_sch_rst_wait`` is set, bk_sch decides and grants nothing that the
RST ranks above, and takes no staging frame or early start, so that both RSTs
held go ahead of every new-data frame and pure ACK decided after them. bk_sch
registers ``rxp_sch_rst_wait`` for the grant, so a decision made before the
RST was held can still be granted in the cycle it is held, and one made in
that cycle is withdrawn.

A RST is not picked while any session has a resend or rewind pending, and
``sch_tx_abort`` aborts a RST that bk_tx holds, like a new-data frame. A RST
that was granted into bk_tx's next slot behind a new-data frame therefore
never goes to the line ahead of the retransmission that preempts that frame.
A RST that bk_mac cuts at a MAC reset while bk_tx still holds its later beats,
and that a retransmission then aborts, has a done with ``commit`` low and is
offered again once the MAC is up (R-35). bk_tx marks beat 0 of every RST with
``tx_mac_mark``, so a RST that a MAC reset flushes from the transmit FIFO
before the line takes its beat 0 is reported lost by bk_mac and offered again
by bk_rxp, also when its done had ``commit`` high.
bk_sch passes the RST's done event to bk_rxp as ``sch_rxp_rst_done``.

bk_tx builds the RST like a control frame of bk_con without payload, with the
addresses and ports of bk_rxp in place of the session's settings. It is 54
bytes long and its first beat leaves two cycles after its grant.

========================= ====================================================
Field                     Value
========================= ====================================================
Ethernet destination      ``rxp_tx_rst_mac``
Ethernet source, type     station MAC, 0x0800
IP header                 as for a session's segment (TOS, TTL, ID, DF), IP
                          length 40
IP source, destination    ``cfg_ip_addr``, ``rxp_tx_rst_ip``
TCP ports                 ``rxp_tx_rst_local_port`` to ``rxp_tx_rst_remote_port``
Sequence, ack             ``rxp_sch_rst_seq``, ``rxp_sch_rst_ack``
Flags                     RST, with ACK when ``rxp_sch_rst_ack_en`` is set
Data offset, window       5, 0
Checksums                 IP header, and TCP with its pseudo-header
========================= ====================================================

After a rewind, bk_sch grants one go-back segment and then holds the session's
go-back until una moves, so that bytes the peer already holds are not sent
again before its ACK arrives. The hold applies with congestion control on or
off. A go-back segment is offered whenever the usable window is positive and
is cut to it (and to the MSS), because the silly-window rule of the sender
(RFC 9293 section 3.8.6.2.1) holds back new data only. Old data from una
therefore goes again into a window smaller than the MSS or half the largest
window seen. New data that the silly-window rule holds back (the usable window
is positive but holds neither all the queued bytes, nor a full MSS, nor half
the largest window seen) is let go after an override time, so that a peer
whose window stays small still gets the stream. A counter shared by every
session ticks every 2^13 cycles (14.2 us), and a session's wait is overridden
at its second tick, after 14.2 to 28.5 us. The segment is then cut to the
usable window. The override time is far below the 0.1 to 1 s that
RFC 9293 section 3.8.6.2.1 suggests, because the engine's RTO runs from 10 us
and a venue session must not stall for many RTOs. It is still longer than an
RTO below 28.5 us, so a session with MIN_RTO and MAX_RTO of 10 us can wait up
to about three RTOs for the override.

When the peer's window is 0 at a rewind, the first go-back segment is cut to
one byte at una, which sends the zero-window probe again. Once the probe has
committed, its byte is covered by the RTO timer, and the timer's persist step,
the only source of ``rtx_sch_probe``, does not run while the byte is
outstanding. Every later expiry rewinds instead, and without this segment no
further probe would go. The window pipeline of the session takes
``sch_rto_one`` and, while it is set, raises its go-back flag
(``sch_win_goback_ok_s4``) for a window of 0 as well, with a length of one
byte where the usable window is 0. The pick marks such a decision from the
session's zero-window flag (``sch_win_probe_ok_s4``). Its grant leaves rd at
una and clears ``sch_rto_one``, so the session is left as the first probe left
it: the byte at una goes first once the window opens, and nothing more goes
into a window of 0 until the next expiry. A go-back segment after a partial
ACK still needs a positive usable window. The flag lags ``sch_rto_one`` by a
cycle. Every change of ``sch_rto_one`` (rewind, grant, move of una, init and
clear) touches the session, and the stale mask that follows covers the lag.

The segment is otherwise a go-back frame. It preempts and aborts other frames,
its commit counts in RETRANSMITS, restarts the timer and takes no RTT sample,
and the expiry before it counts in RTO_EXPIRIES and toward the retry limit. It
carries the byte at una, so snd_max does not move, and while that byte is the
only one beyond una the zero-window rule for segments without data keeps
holding. Its done pays off no ACK: bk_sch sends no carried ACK to bk_trx for a
committed one-byte frame of kind ``BK_FR_RETX`` while the rule holds for its
session. A delayed ACK that falls due meanwhile therefore still goes as a
pure ACK at una, which the peer accepts in its window of 0, while it takes the
ack field of the probe copy, a segment with data beyond that window, only by
the special allowance of RFC 9293 section 3.10.7.4. The first probe keeps its
carried ACK as before.

bk_sch sends our FIN as a request of its session, never from the head of
bk_con's control queue, so that a FIN that must wait for its session holds up
no control frame of another. The take of bk_con's FIN sets the session's
FIN-owed flag, and the FIN-sent flag that its grant sets clears it in the
next cycle, as do an init and a clear of the session. A session requests its
FIN while it owes one or has sent one, in every cycle in which all of these
hold:

* rd is at the closed boundary and is not below una,
* the session is fresh, idle and not held, and not in CLEARING,
* no rewind or resend of the session is pending.

A FIN owed is therefore first sent once the last data byte has been granted
and its frame is done, also when a rewind has set rd back to una after bk_con
queued the FIN. A FIN already sent is sent again whenever rd is back at the
closed boundary, after an RTO rewind has resent the data from una or after a
MAC reset cut the FIN frame. The FIN and the keepalive probe sent again
share one class, picked in round robin from the session after the one the
class granted last, so a waiting request is granted within 64 grants of the
class however often another session's request comes back. The pick takes
the requests registered a cycle earlier, so that the session flags drive a
register rather than the two encoders of the round robin, and the candidate
checks the live request again. The sequence number and ack of the pick are
looked up two cycles before the grant, with the closed boundary as the FIN's
sequence number and the session's rcv_nxt as its ack. It is offered after
the retransmission classes, bk_con's control frames and the RST for a
segment of no session, and ahead of pure ACKs, data and probes. The grant
moves rd past the FIN, so the request drops. bk_con requests the FIN
once and leaves every sending to bk_sch. On a drained, idle session the FIN
is granted at the earliest five cycles after bk_con shows it, three cycles
later than a control frame, and a keepalive probe sent again one cycle later
than before. No latency target covers either.

Every entry of bk_con's control queue is therefore taken within a bounded
time, on which the receive path relies (see bk_con and bk_vrx). A FIN is
taken in the cycle it is shown. The other entries wait only for these:

* Every entry waits while a retransmission of any session is pending, for
  higher-ranked grants and for ``tx_sch_ready``. A resend or a go-back after
  a rewind is one segment per request and waits only for its own session's
  frames in bk_tx, and bk_tx waits only for the line.
* A SYN, the ACK of a SYN-ACK, the RST for an unacceptable SYN-ACK and the
  ARP frames read no state of their session and wait for nothing more.
* The RST of a reset cause and a keepalive probe take snd_nxt, so they also
  wait until their session is settled (a stale count of at most one and no
  touch in the cycle before). Once it is, the frame outranks every class of
  the session but the retransmissions. A touch in the cycle before would
  leave the session stale for its data, ACK and probe classes too, so only
  the first cycle of the frame can lose a grant to the session's own new
  data. The session's touches then come from frames already granted (at
  most seven in flight), from ACKs of bytes already sent, from
  retransmissions, and from an init or clear, so they end without help from
  other sessions or from the receive path, which can only add touches.

bk_rxp and bk_trx
~~~~~~~~~~~~~~~~~

The option walker reads eight bytes of TCP options per cycle and finishes in
at most five cycles, before the next minimum frame's options arrive. Its
start flag is registered a cycle ahead, when the beat entering s1 is the beat
of the last option byte and the walk is pending. That beat always follows the
header beat that sets the pending flag, so the start falls on the same beat as
a start decoded in s1. The walker sees the beat in s1 in its slot whether or
not the beat is valid, which changes only bytes past the options. The bytes of
each step after the first are chosen by a one-hot select of the step and the
option start's lane shift, registered with the step, because a single shift
flag in front of the step's mux was the unit's worst path in unit synthesis. The station
MAC address is compared as a beat enters s1. Frames
with a bad MAC status, for another MAC address, or broadcast frames that are
not ARP are dropped without a count. Every well-formed ARP frame goes to
bk_con. bk_trx takes one segment at a time, in at most eight cycles, and
writes the session's state back before it reads the next. Its events to bk_con
are SYN-ACK (0), FIN (1), RST (2), FIN acknowledged (3), challenge (4) and any
other segment in SYN-SENT (5). It raises the challenge ACK itself. The initial
send window is the SYN-ACK's window field unscaled (RFC 7323 section 2.2).
``trx_vrx_end`` is the segment's end rounded up to eight bytes, the next
payload's pointer. The delayed-ACK timers of eight sessions are checked per
cycle.

The delayed-ACK timer runs from the arrival of the segment, not from its pass
through bk_trx, because a segment can wait in the descriptor FIFO while bk_vrx
drains the one before it. bk_rxp takes ``time_clock_ns`` bits 31:0 in the
cycle in which a frame's last beat is in its first stage, delays that value
by the six cycles of the verdict pipeline, and writes it into the descriptor
as ``rxp_trx_stamp``. The pass that delivers the first unacknowledged data of
a session arms its timer with a deadline of the stamp plus DELACK. The sum
and the stamp's age (the time less the stamp) are registered in the cycle
after the session read, and the deadline is chosen from them in the next
cycle, both ahead of the write-back. A stamp
whose age is 2^24 ns or more, which only a descriptor held that long in the
FIFO can have, gives the current time as the deadline, so the ACK falls due
at the next check. Every other deadline lies less than 2^24 ns behind the
time, well inside the 26 bits of the compare. Neither step adds a cycle to
the pass. ``trx_ack_pend`` rises 4 to 11 cycles (7.0 to 19.1 ns) after the
first cycle in which the clock reaches the deadline, because the compare
takes the time two cycles late, the session's group is compared one cycle in
eight, and both the result and the pending flag are registered. bk_sch
registers the flag once more where it enters.

bk_trx counts the duplicate ACKs that each session owes, up to
``BK_DUPACK_MAX`` (127). The write-back of a dropped out-of-order segment adds
one, a carried ACK with ``sch_trx_ackd_pure`` and the current rcv_nxt takes
one off, and a write-back that moves rcv_nxt, an init or a clear sets the
count to 0. ``trx_dupack_pend`` is a flop set when the new count is not 0, so
it follows the carried ACK as ``trx_ack_pend`` does. bk_trx registers the
carried ACK, compares it with rcv_nxt and takes the lower half of its age in
one cycle and the upper half in the next, so both flags change four cycles
after ``sch_trx_ackd_valid``, two later than before and still inside
``BK_SCH_HOLD``. The segment also raises ``trx_ack_pend`` as
before, and a pure ACK that pays off the count clears it under the usual
rule, so one dropped segment gives one ACK.

bk_rxp holds the RSTs for up to two segments that match no session in a
reply queue. It takes a segment in its verdict cycle when all of these hold:

* the frame passed every check up to the match (station MAC and IP, IP and TCP
  checksums, no fragment, a well-formed TCP header) and matched no session
  that is not CLOSED, so ``rxp_err_unmatched`` is raised for it,
* the segment has no RST flag,
* its source MAC has bit 0 of its first byte clear, and its source IP is not
  0.0.0.0, 255.255.255.255 or in 224.0.0.0/4,
* the queue holds fewer than two RSTs, or its head leaves in the same cycle.
  A head that waits for the report of its mark is still held.

A segment that finds the queue full is only counted. The head is offered to
bk_sch and stays until its done event with ``commit`` high and the report
``mac_rxp_mark_taken`` of its frame, so a RST that a retransmission aborts or
a MAC reset flushes is offered again. Between the done and the report the
head is not offered and counts as covered in ``rxp_sch_rst_wait``. A report
that comes before the done, because the line took beat 0 while bk_tx still
held later beats, is kept until the done. The head leaves once both are in,
and it is offered again when the done has ``commit`` low or the report is
``mac_rxp_mark_lost``. A second RST is therefore offered a few cycles later
than the first one's done, once the line has taken the first one's beat 0. The queue is built of three entries
with read and write pointers. A new RST goes to the entry at the write
pointer, which is free even when the head leaves in the same cycle, so the
done event reaches only the pointers and the count. Two segments back to back are both
answered, because the second is taken while the first is on the line. The
source MAC and source IP are copied
into holding registers when the TCP header starts, because the next frame's
Ethernet and IP fields can overwrite the parser's own registers before the
verdict, while its TCP fields cannot. SEG.LEN is summed from the payload
length and the SYN and FIN flags, and SEG.SEQ + SEG.LEN is added in the next
two cycles, the low 16 bits with their carry and then the high 16 bits. All
three steps take TCP fields that have settled at least five cycles before the
verdict, so that no add is behind the verdict's checks. The add took a single
cycle until unit synthesis (``make synth-units``) showed it as bk_rxp's worst
path between registers.

The logic added for these RSTs was timed by synthesis of each unit alone
(``make synth-units``, core runs at the slow corner). bk_tx meets the clock
with 2.3 ps to spare, on the final add of the TCP checksum. bk_sch misses by
0.1 ps on ``sch_dec_stale_s5``, whose logic the RSTs leave as it was. The same
run on bk_sch before the RSTs gave 4.8 ps to spare on that endpoint, and two
earlier versions of the RST logic gave -10.1 ps and +54.4 ps. bk_rxp misses
by 81.1 ps, and its ten worst endpoints all lie in the option walker, which the
RSTs do not touch.

The receive ring holds 32 KiB (4,096 words of 64 bits, one word always kept
free), so that a second 9,000-byte segment is taken while bk_vrx still drains
the first. Ring pointers are 15-bit byte addresses (``BK_RING_PTR_W``). The
descriptor FIFO holds 128 entries of 177 bits. bk_trx hands every segment to
bk_vrx and waits for it, so while bk_vrx copies a 9,000-byte segment (1,125
cycles) every frame behind it waits in the FIFO, and the line can deliver 73
minimum-size frames in that time. With 16 entries a segment inside the
advertised window was dropped as RX_RING_FULL after a 3,168-byte segment,
because the pure ACKs and small segments of two other sessions arrived during
its copy.

bk_trx copies ``sch_snd_max`` and ``con_mss`` into registers a cycle late, so
a segment is judged against snd_max as it was a cycle before its session is
read, long before any ACK of a new commit can arrive. It reads
``sch_trx_fin_done`` with the session, so the flag and the copy of snd_max
are of the same cycle. FIN acknowledged needs the flag as well as an ACK that
advances to snd_max in FIN_WAIT_1, CLOSING or LAST_ACK. bk_con moves to one
of these states when it queues the FIN, and bk_sch may send the FIN well
after that, behind a rewind. Until the FIN has committed, an ACK equal to
snd_max acknowledges only data and is an ordinary new ACK. A clear resets the
session's state a cycle after ``con_clear_valid``, while ``trx_rcv_nxt``
already reads 0 and ``trx_ack_pend`` drops in the cycle after the clear, as
before. The compare of the delayed-ACK deadlines takes the time two cycles
late, to keep the time port off the compare.

bk_trx raises ``trx_rtx_zero_valid`` for a segment that answers a
zero-window probe. That is a segment in a synchronized state that passes the
acceptability test and has the ACK bit, whose SEG.ACK equals snd_una, whose
window update is taken under the SND.WL1 and SND.WL2 rule, and whose scaled
window is 0. It may carry data. The event is registered from the write-back
flags and the registered scaled window in the cycle that
``trx_rtx_ack_valid`` would be, and a pass that is killed, an RTO pass and a
pass whose session is opened or cleared under it raise neither.

The read stage of bk_trx also takes bits 15 to 10 of three differences
(SEG.ACK less snd_una, SEG.SEQ less rcv_nxt and SEG.SEQ less snd_wl1), each
with its own borrow and an equal flag, so the next stage adds only the upper
16 bits. The check for a session reopened under the pass is made for the
resend request from the init stage a cycle ahead, so the request is an AND of
flops and leaves in the same cycle as before.

An RTO rewind (``rtx_sch_rewind_valid``) is noted per session and passes
through the segment pipeline as an empty segment ahead of the next segment
from bk_rxp. It writes ssthresh = max(FlightSize / 2, 2 SMSS), cwnd = 1 SMSS
(unlimited with congestion control off), recover = snd_max, clears the
duplicate-ACK count and ends recovery. It gives no event, counter or hand-off
to bk_vrx. The new cwnd is published 8 cycles after the rewind when bk_trx is
idle, or 7 cycles after the hand-off of the segment that holds the pipeline.

bk_con and bk_vrx
~~~~~~~~~~~~~~~~~

bk_con handles one command, bk_trx event, ARP frame or timer expiry at a time
through a select, execute and write-back pipeline. Its timers are scanned one
session per cycle, and the deadline read and the two halves of its compare
take a stage each, so an expiry is found within 67 cycles of its deadline. An
open waits for the done pulse of the ISS hash rather than for a fixed count.
ARP and SYN give up after 1 + the configured retries. Our FIN has no timer in
bk_con, and a give-up from bk_rtx resets the session in FIN_WAIT_1, CLOSING
and LAST_ACK as in ESTABLISHED. Admissions stop whenever a session leaves ESTABLISHED.

A FIN and a clear are decided in the execute stage on ``ing_con_idle`` (and
for a FIN on ``bat_con_empty`` and ``sch_con_drained``, for a clear on
``sch_con_busy``), and the write-back checks the same inputs again, because
an order can enter stage 1 of bk_ing's check, and a pure ACK or an ACK that
leaves the session stale can take ``sch_con_drained`` away, between the two
cycles. When the session is no longer idle at write-back, the state, control
entry and event are dropped, and the session is picked again once it is idle.

The select stage picks from registered copies of ``ing_con_idle``,
``sch_con_busy``, ``bat_con_empty``, ``sch_con_drained`` and the session
settings it reads (keepalive enable and count, static next hop, partition,
whether a remote address is set), so a FIN or a clear is picked one cycle
after its session's order path is empty, and a setting written by software
reaches bk_con one cycle later. Execute and write-back check the live
inputs as before, so a stale pick only costs a pass through the pipeline. The
write-back selects the session's status bits by a one-hot mask registered in
execute. A dropped control entry or event is still written into its queue,
past the tail, and only the tail pointer stays. The peer FIN, the generation
and the activity mark are written without the cancel, because a FIN or a
clear leaves them as they are. Each input queue keeps its
head entry in a register, so the select stage reads the head session from a
flop.

Every output of bk_con is driven by a flop with no logic behind it.
``con_ing_accept`` and ``con_rx_state`` are loaded at write-back with the
values that the session's state, held command and receive match take at the
same edge, so they change in the same cycle as ``con_state``. The write-back
cancel is formed for each session from its own bits of the order-path
inputs, which keeps those inputs off the enables of the other sessions. Each
queue keeps its empty flag in a flop, and ``con_vrx_evt_valid`` is that flag
of the event queue.

The sender IP of an ARP frame is compared with every session's remote
address in the cycle after the frame is registered, and the next hops follow
it one cycle later than before. The timers compare and arm with the clock of
two cycles before, which is the same clock for both, so no deadline moves.
The clock and the duration's low half are summed one stage ahead of the
keepalive term, and every later sum of the arm is taken in 12-bit pieces, so
an arm writes its deadline six cycles after the write-back that asked for it.

The last SYN of a session times out in two steps, so that a SYN-ACK is
either taken or answered as a segment for no session. At the first expiry
with the retries used up, bk_con shows the session CLOSED on ``con_rx_state``
and leaves the timer running, and bk_rxp matches no new segment to it from
the second cycle on. bk_con counts each session's segments from bk_rxp's
queue to the end of the bk_trx pass (``rxp_con_seg_valid``,
``trx_con_done_valid``), and the expiry comes back on the next lap of the
timer scan, 64 cycles later. The session closes (cause 3) at the first lap on
which none of its segments is counted and bk_con's event queue from bk_trx is
empty, and until then it stays in SYN_SENT, where a SYN-ACK that was matched
before the first expiry opens it. A SYN-ACK that arrives later draws the RST
of bk_rxp and counts in RX_UNMATCHED. The close therefore comes 64 to 131
cycles after the deadline, later still while bk_trx holds a segment of the
session. Each session's count plus one, minus one and the busy flag for
either step are formed from the count alone, so the session numbers from
bk_rxp and bk_trx only select among them.

A close or abort command in SYN_SENT takes the same two steps, so that a
SYN-ACK matched before the command either opens the session or draws a RST.
The command shows the session CLOSED on ``con_rx_state``, keeps it in SYN_SENT
with no event, and notes the command as the session's held command. It
restarts the session's timer with a deadline of now, so no further SYN is
sent and the expiry comes on the next lap of the scan. Each expiry of a
session that holds a command in SYN_SENT closes it (cause 0) once none of its
segments is counted and bk_con's event queue from bk_trx is empty, and leaves
the timer running otherwise. A SYN-ACK matched before the command opens the
session as usual (the ACK, the init and ESTABLISHED with cause 1), but arms
the timer with a deadline of now instead of the keepalive. That expiry runs the held command as a command in the
session's present state, so an abort sends the RST at snd_nxt and ends in
CLEARING, and a close moves the session to DRAINING. ``con_ing_accept`` stays
low while a session holds a command, so no order is admitted between the
SYN-ACK and the held command, and the generation does not flip when the held
command takes the session out of ESTABLISHED. The keepalive restart picks
only sessions that accept orders, so nothing else rearms the timer.
Every write-back into CLOSED or CLEARING drops the held command, so a peer
reset, a give-up or a bad length in the meantime ends it as well. A SYN-ACK
that arrives after the command draws the RST of bk_rxp. With the expiry taken
at once, the session closes 12 to 75 cycles after the command's write-back,
and later while bk_trx holds a segment of the session.

While any session holds a command, the select stage takes no command from
the queue. The wait is a single flop, high from the cycle after the
write-back that notes the command and low again from the second cycle after
the write-back that drops it, so the queue head stays out of a 64:1 select. A command picked before
that first write-back, which can only be one of another session, is executed
at once. The wait ends when the held command has run, not when the session
reaches CLOSED, because a close can take a whole TIME_WAIT and every command
would wait behind it. An open written right after the command therefore
finds the session CLOSED when no SYN-ACK was matched, after every segment of
the old connection has been handled, and the timer's tag drops any expiry of
the old connection. When a SYN-ACK opened the session, the open meets
CLEARING or a closing state and is ignored, as an open written right after
an abort of an ESTABLISHED session is. Software therefore waits for the
CLOSED event before it opens the session again, and a partition is free for
another session only from that event. A close or abort in ARP_WAIT closes
the session at once, because no SYN has been sent.

With the held command, unit synthesis of bk_con (``make synth-units``, slow
corner) meets the clock with 44.4 ps to spare between registers and 14.1 ps
with the ports timed, against 46.9 ps and 40.7 ps before, and finds no path
from an input to an output. The worst path with the ports timed runs from
``trx_con_done_session`` into the segment count, which the change leaves as
it was. The receive match is written back without the late cancel, because a
cancelled FIN or clear leaves it as it was, which keeps ``ing_con_idle`` off
its 64 enables.

A clear changes only the state and sends ``con_clear_valid``. The session's
timer has been stopped since it entered CLEARING, because every way in (an
abort, a peer reset, a keepalive, give-up or bad-length reset) stops it, and
no work item arms a timer in CLEARING. A clear that the write-back drops
therefore leaves the timer as it was. At the ports this case is reached when
a session is in CLEARING (an abort command while ``sch_con_busy`` of the
session is high), ``sch_con_busy`` falls with ``ing_con_idle`` high and no
control frame waiting in bk_con, and ``sch_con_busy`` rises again, or
``ing_con_idle`` falls, exactly three cycles later, in the write-back cycle of
the clear. With nothing else to do, bk_con picks the clear in the cycle after
``sch_con_busy`` falls and executes it in the cycle after that. The session
then stays in CLEARING with no clear and no event, and is cleared once the
order path is empty again. Before this change the clear also stopped the
timer, and that stop went through at a dropped clear. It bumped the timer's
tag of a session whose timer was already stopped, so no session was left
waiting on a stopped timer. A bound assertion checks that every session in
CLEARING has its timer stopped and that the write-back never drops an item
that stops or arms a timer.

ARP replies wait in a four-entry queue of flops, shifted toward entry 0 as the
head is taken, so the entries are always packed from the head. A request for
the station's address is compared with every entry's sender IP in the cycle
after ``rxp_con_arp_valid``. When the head leaves in that cycle, the match
vector is shifted with the queue, so a requester whose reply has just left
takes a new entry. A hit rewrites that entry's MAC in place, a miss takes the
first free entry, and a miss with no free entry pulses ``con_arp_drop`` to
bk_csr, which counts it in ARP_DROPS. The select stage takes the head as its
lowest-priority work item. The head leaves the queue in the execute cycle,
when its MAC and IP are read into the control entry, and the select stage
skips the queue in that cycle. The pop therefore starts at a flop rather than
behind the select stage's 64-session picks.

Every segment that bk_trx takes (``trx_con_rx_valid``) marks its session, and
a marked ESTABLISHED session with keepalive enabled becomes a work item, below
the timer expiries, that restarts its keepalive timer. At a keepalive expiry,
bk_con compares ``trx_snd_una`` with ``sch_snd_max`` of the expiring session,
registered in the select stage, and sends no probe while they differ.

The ISS of a session's new connection starts above the sequence space of the
session's previous connection (RFC 9293 section 3.4.1). A venue segment of the
old connection that reaches the engine after the CLOSED event is answered as a
segment for no session with <SEQ=SEG.ACK><CTL=RST>, and a SYN-ACK of the old
connection that meets the new one in SYN_SENT draws the same RST from the
unacceptable-ACK rule. Any other segment that meets SYN_SENT reaches bk_con as
an event that it ignores, so it draws no answer. Either RST can leave after
the new SYN, because a RST for no session ranks below bk_con's control frames.
The hash ISS of a reopened 4-tuple differs from the old one only by the clock
term, so after a connection that sent more bytes than the tick advanced, such
a RST could fall inside the venue's new window and reset the new connection.
bk_con therefore keeps the hash ISS only when it is after a floor F of the
session:

========================================== ====================================
Previous connection of the session         F
========================================== ====================================
None since reset                           none, the hash ISS is kept
Synchronized (its SYN-ACK was taken)       its final ``sch_snd_max``, the
                                           number after the last one it sent,
                                           our FIN included
Not synchronized (ARP request or SYN only) its ISS
========================================== ====================================

The hash ISS is after F when 0 < ISS - F < 2^31 modulo 2^32, the compare of
RFC 9293 section 3.4. Otherwise the new ISS is F + 1. The venue's new RCV.NXT
is then at least F + 2, above every SEG.ACK the venue can have sent on the old
connection (at most snd_max, or ISS + 1 for a SYN that was never
synchronized). The new SYN also lies after the venue's old RCV.NXT, which a
venue in TIME-WAIT commonly needs in order to accept it (RFC 6191 section 2).
The rule follows the session rather than the 4-tuple. The ISS steps above the
old one when software has changed the session's address or ports in between,
and a 4-tuple opened on another session gets no floor from its old connection,
which the interface leaves to software (Initial sequence number).

bk_con already reads ``sch_snd_max`` for the keepalive, so the rule needs no
new signal. A CLOSED session's ``sch_snd_max`` holds the final value of its
last synchronized connection, because bk_sch moves it only at a commit, which
the clear waits for, and at an init, and the clear leaves it alone. Each
session keeps two flags. One is set when an ISS is written, and marks a
connection since the last core reset (a MAC reset keeps both flags). The other
is set at the init and cleared when the next ISS is written, and marks that
connection as synchronized. Only one open is in progress at a time, so one F
register serves every session. It is loaded in the write-back cycle that
starts the hash, from ``sch_snd_max`` or the stored ISS of the session, and
F + 1 is formed from it while the hash runs. The cycle of the hash's done pulse
registers the borrow of the low halves, whether they are equal, and the sign
and zero flags of the high halves both without and with that borrow, so no
carry chain reaches the choice. The next cycle selects the flags by the borrow
and writes the ISS or F + 1. When a floor applies, the ISS is therefore
written one cycle later, and an open's SYN or ARP request is pushed into the
control queue 19 cycles after the hash starts instead of 18. The first open of
a session after a core reset writes the hash ISS in the cycle of the done
pulse, as an open without a floor did, so its SYN keeps the 18 cycles and the
timing of every test that opens each session once is unchanged. A bound
assertion checks every ISS
written against a floor that the checker keeps from the init events and the
ISS writes.

The compare covers half of the sequence space. With the new ISS at most
2^31 - 1 after F, a venue window of W bytes for the new connection lies above every
number from F - (2^31 - W) to F, and W is at most 2^30. A connection that
moved fewer than 2^31 - W bytes therefore has its whole sequence space below
the new window. The numbers that a late RST or segment carries in practice,
SEG.ACK of a venue segment in flight at the abort or the engine's last
unacknowledged data, lie within the session's partition (at most 256 KiB)
below F and are always covered. When a connection moved more than 2^31 - W
bytes, older numbers of it can fall inside the new window, and the rule does
not detect that. A segment that carries them would have been sent at least the
line time of those bytes earlier, 0.34 s at 25 Gb/s with the largest window
and about 0.69 s with a small one.

With the floor, unit synthesis of bk_con (``make synth-units``, slow corner)
gives -28.0 ps between registers and -24.5 ps with the ports timed, against
48.5 ps and 0.1 ps on the RTL before, and finds no path from an input to an
output. Every path into the registers of the floor and the ISS has at least
171.6 ps to spare. Both misses end in the ARP reply queue (``arpq_mac_q``
from ``arp_spa_q`` and ``ex_src_q``), whose logic did not change and which
had 119.2 ps and 53.5 ps to spare in the runs before. A trial with the data
registers of the floor left without reset gave 94.5 ps between registers and
-34.6 ps with the ports timed, again in that queue (``arpq_ip_q``), so the
sender-IP compare of the queue moves by up to 150 ps with logic elsewhere in
the unit.

Events from bk_trx wait in an eight-entry queue (``CON_TRX_DEPTH``) until the
select stage takes them. bk_con owns the count of that queue and drives
``con_trx_room`` from a flop, high while the queue holds at most
``CON_TRX_DEPTH - CON_TRX_SLACK`` entries (5 with a slack of 3). bk_trx
decides in each cycle from the live ``con_trx_room`` whether its event
registers go out in the next cycle. The count behind ``con_trx_room`` is one
cycle old at that decision, so at most two events sent in the two cycles
before can be missing from it, and the third is the one decided. The queue
therefore never holds more than eight, whatever the select stage does, and a
bound assertion checks both the hand-over rule and the queue.

An event that cannot go out stays in bk_trx's event registers, and the FIN
event that follows a FIN acknowledged stays behind it. While either waits,
bk_trx takes no segment from bk_rxp, so later segments of every session wait
in bk_rxp's descriptor queue, as they do behind venue data that bk_vrx cannot
deliver, and a segment that finds that queue or the ring full is dropped and
counted in RX_RING_FULL. An RTO pass gives no event and still starts while an
event waits, and it leaves the event registers alone. The ready to bk_rxp
stays an AND of flops. bk_trx never waits on the room while it holds no event,
so segments that give no event (every ACK and data segment of a synchronized
session that neither acknowledges our FIN nor carries SYN, FIN or RST) are
applied at the usual rate until an event finds no room.

The select stage takes the head event while the session event queue toward
bk_vrx has room, also when the control queue is full, unless the head is a
SYN-ACK. With the control queue full it passes over an ISS, a command or any
other item that waits for control room to take that event. A SYN-ACK is the only receive event that can queue a control frame
(the ACK that opens the session, or the RST for an unacceptable ACK in
SYN-SENT), so it waits for room in both queues like every other work item.
Every other receive event changes only the state, the timer and the session
event queue.

Unit synthesis of both units (``make synth-units``, slow corner) shows no path
from an input to an output. Between registers bk_con meets the clock with
46.9 ps to spare and bk_trx with 9.1 ps. In the run with the ports timed
bk_trx misses by 51.4 ps on ``trx_ackd_age_lo_d1``, which the room does not
touch and which missed by 16.1 ps in the same run before the change, and its
worst path from an input (``rxp_trx_valid`` through the ready) has 329.9 ps
to spare.

Through the session event queue no wait can close on itself, because of
these dependencies:

* The session event queue drains only through the response stream. bk_vrx
  takes an event into its own buffer whenever that buffer's spare entry is
  free, which waits on the response stream and on nothing in bk_trx or
  bk_con.
* The receive event queue drains whenever the session event queue has room,
  or, for a SYN-ACK at the head, when the control queue has room too, which
  bk_sch gives within a bounded time.
* bk_trx waits only on bk_vrx and on the receive event queue, and bk_rxp
  only on bk_trx.

While ``m_rsp_tready`` is held, the session events fill their 20 places (see
the interface, Ports), the select stage stops, and
commands, timer expiries, aborts from bk_rtx and receive events all wait in
their queues, as before. The receive event queue then fills past five and bk_trx
stops at its next event, so the receive path waits with at most eight events
queued and two held, and nothing is dropped but segments that find bk_rxp's
queue or ring full, which the peer sends again. The transmit side keeps
running: bk_sch grants the frames already queued and the ones from bk_bat,
bk_rtx retransmits on its timers, and RTO passes still reach bk_trx. Once the
stream moves, the session event queue drains, the select stage takes the
receive events in order, ``con_trx_room`` rises and bk_trx sends its held
events and takes segments again.

The control queue does not stop the receive path. It is served in order,
and bk_sch takes each entry within a bounded time that waits on nothing in
the receive path (see bk_sch and bk_tx). A FIN is taken in the cycle it is
shown and becomes a request of its session, and every other entry
waits only for retransmissions, for bk_tx and for its own session to
settle. A SYN-ACK at the head of the receive event queue therefore gets
control room in a bounded time, behind at most the ISS results and commands
that the select stage ranks above it, and so do the events queued behind
it. A session whose FIN waits for the peer's ACKs after a rewind holds up no
frame of another session.

bk_vrx keeps each session's partial message in a 512 x 256 one-port RAM,
loaded and written back when the session changes, which costs up to 16 cycles
per switch.

bk_vrx takes a segment from bk_trx into a descriptor register, and its
segment control starts from that register one cycle after the handshake. The
ring read starts from the port in the handshake cycle as before, so the first
ring word reaches the aligner in the same cycle and a segment of the buffered
session leaves no later. The register adds one cycle to these cases:

* a segment of another session starts its writeback or reload one cycle
  later,
* an empty segment, one of a session marked bad or one of an ended
  connection frees its ring space two cycles after the handshake instead of
  one. Its ring read, already started, is cancelled before its first word is
  tagged.

A connection ends at the clear of its session or at the init of the
session's next connection, and bk_vrx handles both alike. It drops the
session's partial message and bad mark, and every segment of the session it
holds: the one under way, the one in the descriptor register, and the one
offered at the port, which is marked stale and later freed without being
framed. The next connection therefore starts with an empty reassembly, and a
forbidden message is counted once. The ready to bk_trx comes from flops and
bk_vrx still takes one segment at a time.

The response output is a two-entry buffer. The arbiter writes the entry that
is free at the start of the cycle, and the port shows the entry at a
registered read pointer, so ``m_rsp_tready`` reaches only the two valid flags
and the read pointer. A beat reaches the port in the cycle after the arbiter
picks it, as before, and one beat leaves every cycle.

bk_mac
~~~~~~

See the paragraph on bk_mac under the receive path. An RX FIFO overflow at a
frame's last beat loses that frame without a status.

Each FIFO registers its full flag from the next values of both pointers, so
``mac_tx_ready`` comes from two flops and bk_tx's output stage no longer sits
behind the pointer subtraction. The flag is the same in every cycle as one
taken from the registered pointers, so no latency changes. In the ``ports``
run of bk_mac (``make synth-units``) the slack at ``mac_tx_ready`` went from
+258.8 ps to +396.9 ps.

The write side of the transmit FIFO takes a beat only while it counts fewer
than 8 beats in the FIFO (``BK_MAC_TX_FILL_MAX``), against the read pointer
it sees, so at most 8 beats (20.48 ns of line) lie ahead of an abort. The
FIFO keeps its 16 entries, so both FIFOs, the flush and the RST mark work on
the same pointers, and the limit only changes the compare behind the
registered full flag. The receive FIFO fills all 16 entries.

The limit is the pointer round trip at the stated clocks, so the line stays
full while bk_tx presents a frame's beats in consecutive core cycles. The
table follows a read of the MAC side at MAC edge m to the read of the beat
that the freed entry takes. Each crossing is allowed up to the core period by
the constraints, which can cost one more edge of the receiving clock.

========================================= =============== ===============
Step                                      Ideal crossings Full period
========================================= =============== ===============
read pointer sampled on the core side     1 core edge     2 core edges
full flag low (second stage and flag)     2 core edges    2 core edges
held beat written                         1 core edge     1 core edge
write lands after m                       at most 6.96 ns at most 8.70 ns
write pointer counted on the MAC side     3 MAC edges     3 MAC edges,
                                                          1.74 ns later
beat read after m                         6 MAC cycles    8 MAC cycles
========================================= =============== ===============

With 8 beats in hand the MAC reads the beat written for a read's entry 8
reads later, which is the full-period round trip, so the MAC side never finds
the FIFO empty inside a frame. With ideal crossings it has 2 MAC cycles to
spare, and with both crossings at the full period none. The crossing delay is
taken from the launching flop to the sampling flop, as the constraints hold
it. Clock latency is left out because the two clocks have no phase relation,
so a latency only shifts a phase that the table already takes at its worst.
A crossing slower than the core period can underrun a long frame. The beats up to beat 6 can come with gaps (beat 0 of a staging or
early frame from the grant, the hand-over from the header slot to the payload
slot), and the rule needs no beat in hand for them. The last read of the
previous frame lies at least 4 MAC cycles (FCS, terminate, gap and start
character) before the first read of a frame, and the core side has seen it
after at most 8.70 ns, so while a frame is on the line the write side counts
only its beats. The limit therefore holds bk_tx back only after beat 7, from
where bk_tx presents a beat in every core cycle.

Order-to-wire path
------------------

An order on an idle session with a zero cutoff reaches the line as a
single-order frame sent from the staging buffer (a staging frame). With
speculation off, the frame is requested in the cycle after the order's admitting
verdict. With speculation on, it is requested as soon as the order's decision
has started, and the verdict arrives while the frame is on its way. An order
that does not take this route is written into its partition, closed into a
batch by bk_bat and read back from bk_rtx.

The table counts core cycles for a 64-byte order (two staging rows). Cycle 0 is
the cycle in which the order's last beat is accepted at the port, and each entry
is the cycle in which the step's signal is first high, best and worst case.
bk_ing takes every beat into a register slice at the port before it checks it,
which adds one cycle to every step. bk_mac adds about 5 MAC cycles (12.8 ns)
from the first beat to the start character.

==================================== ====== ================= ================
Step                                 Unit   Speculation off   Speculation on
==================================== ====== ================= ================
last beat out of the slice           bk_ing 1                 1
decision start (``ing_thr_start``)   bk_ing 2 to 3            2 to 3
message sum filed (``ing_iq_sum_q``) bk_ing 5                 5
staging-frame request                bk_ing 13 to 14          4 to 5
grant (``sch_tx_valid``)             bk_sch 14 to 15          5 to 6
first beat to bk_mac                 bk_tx  15 to 16          6 to 7
verdict (``thr_vrd_valid``)          bk_thr 12 to 13          12 to 13
verdict at bk_tx                     bk_ing 14 to 15          13 to 14
last row written to the partition    bk_ing 16 to 17          16 to 17
close notice (``bat_sch_valid``)     bk_bat 19 to 20          19 to 20
==================================== ====== ================= ================

The worst cases are 16 core cycles with speculation off and 7 with speculation
on. With the MAC side of up to 5.7 MAC cycles (14.6 ns, ``make test-mac``) they
come to 42.4 ns and 26.8 ns, against requirements of 45 ns and 32 ns.
``make measure-latency`` measured a worst case of 42.32 ns with speculation off
and 26.51 ns with speculation on (24 orders each, seed 1), against 39.71 ns and
24.39 ns before the register slice.
The two-level pick and the registered inputs of bk_sch keep the staging
grant one cycle after the request (``make test-schtx``), so every step of the
table keeps its cycle.

A staging frame is granted with kind ``BK_FR_SPEC``. bk_tx sends its beat 0
from the grant itself, so the first beat reaches bk_mac one cycle after the
grant, and it needs no read of bk_rtx. Its payload sum comes from bk_ing three
cycles after the grant at the latest, well before the TCP checksum is needed,
and its rows come from the staging buffer, whose read port serves them ahead of
the drain and never waits for it. Beat 6, which holds the TCP checksum and the first payload bytes,
leaves seven cycles after the grant.

The logic added for staging frames was timed by synthesis of each unit alone
(``make synth-units``, core runs at the slow corner): bk_sch meets the clock
with 40.7 ps to spare and bk_tx with 6.3 ps, and bk_ing misses by 19.2 ps on
its reservation-return path, which the staging-request terms load.

bk_ing registers each beat that leaves the slice and sums it in the next
cycle, in 16-bit words whose first byte is the high byte. The message sum is
filed with the message four cycles after its last beat leaves the slice. Stage
3 of the check reads the filed sum and folds it in the same cycle, so a message
whose decision starts in cycle 2 finds its sum in place, and the beat register
adds no cycle to the other steps of the table.

Staging frames
~~~~~~~~~~~~~~

=================== ===== ====================================================
ing_sch_stg_valid   1     request, one cycle
ing_sch_stg_spec    1     made before the verdict
ing_sch_stg_session 6
ing_sch_stg_len     9     bytes
sch_ing_stg_grant   1     the request was granted, one cycle after it
ing_tx_sum_valid    1     payload sum of the granted frame, one event
ing_tx_sum          16    ones'-complement sum of the message
ing_tx_row_valid    1     staging rows of the granted frame, from row 0
tx_ing_row_ready    1
ing_tx_row_data     256
ing_tx_row_last     1
ing_tx_vrd_valid    1     verdict of the granted frame's message
ing_tx_vrd_admit    1
tx_idle             1     bk_tx holds no frame
=================== ===== ====================================================

bk_ing requests a staging frame for an order (``tuser`` 0) or a session
message when bk_ing holds no other message of its session from the check to
the end of the drain, and when the reject queue has a free entry for every
message ahead of it in the drain (past its verdict, with its first row not yet
out of the drain's output stage). Any of those messages may still end as a
local reject, and a reject that finds the queue full holds the drain until
bk_vrx takes one, which the user can put off for as long as it holds
``m_rsp_tready`` low. Without this rule the venue could acknowledge the frame
before its message is written into the partition. A message refused for this
reason takes the partition route. bk_sch grants the request only when all of
these hold in the cycle of the request:

* the session's cutoff is 0 and bk_bat holds no open or unannounced batch of it,
* rd is at the closed boundary, and the session has no granted or uncommitted
  frame and no rewind or resend pending,
* the message fits both the session's MSS and its usable window, so a 256-byte
  order at MSS 88 is never sent this way,
* bk_tx holds no frame (``tx_idle``) and bk_sch has no other frame to grant.

With speculation off the request is made in the cycle after an admitting
verdict. With speculation on (``cfg_ses_spec_en``) it is made two cycles after
the decision start, before the verdict, and only when no earlier decision is
in flight in the throttle. Because the decision has started, the verdict comes
exactly ``BK_THR_LATENCY`` cycles after the start, which is at least three
cycles before the shortest frame (11 beats, a 32-byte order) can reach its last
beat. A bound assertion in bk_tx checks that every staging frame has its
verdict before its last beat.

bk_sch grants the request in the next cycle or not at all. A request that is
not granted is withdrawn, and the message takes the partition route after its
verdict. A request is never kept waiting, because the staging rows of a
waiting frame could be reused by later messages. While a staging frame is
granted, bk_ing keeps its rows from being overwritten.

An admitted speculative frame commits like any data frame: rd moves at the
grant, snd_max and the pending ACK at the commit, and the order is written into
its partition so that a retransmission can read it. Once an order has an
admitting verdict and a staging frame has been requested for it after the
verdict or granted before it, the order is written into its partition even if
its session is closed or reset afterwards, so the frame on the line and the
partition always agree. Such an order counts as admitted, not as a reject 7. A rejected one (user rate,
venue rate, a failed ingress check, the session closed meanwhile) ends with a
poisoned FCS. Its rd rolls back to the frame's sequence number, snd_max and
the pending ACK stay, and the reject reaches its user with its reason code.
bk_sch counts it in ``SPEC_ABORTS``, from bk_tx's reject event
(``tx_sch_rej_valid`` with ``tx_sch_rej_session``), which bk_tx raises when the
verdict of a granted staging frame rejects its order. A retransmission aborts
a staging frame like new data. Its rd rolls back at the done, and an admitted
order then leaves from its partition after the resend, in stream order. An
aborted frame whose order is admitted is not counted in ``SPEC_ABORTS``, and
one whose order is rejected is counted once, whichever ended it first. bk_tx
takes the rest of an aborted staging frame's rows from bk_ing beside its read
port, so the next read of bk_rtx is issued at once. It keeps waiting for the
aborted frame's verdict, which comes as for any staging frame, and grants no
staging or early frame until it is in. A reject then raises the reject event
and poisons nothing else, because the poisoning applies only to a slot that
still holds the staging frame, so a resend that bk_tx holds meanwhile is left
alone.

Until a staging frame of a session is done, bk_sch grants nothing else of that
session, and a rewind or a resend of it aborts the frame and waits for its
done, so a frame that later rolls back never has bytes sent behind it (R-31). After an admitted frame is done, rd lies past
the closed boundary until the order is written and its close notice arrives,
which can take tens of cycles while reads hold the partition's write port.
bk_sch keeps holding the session's other grants until the closed boundary has
reached rd. It compares the two a cycle ahead, so the hold ends one cycle after
the notice that brings the boundary up to rd, and after a frame done it ends
within the stale count that the done starts.

Early header emission
~~~~~~~~~~~~~~~~~~~~~

A batch with a non-zero cutoff can have its frame granted a few cycles before
its deadline, so that the grant, the header fields and beat 0 are done when
the batch closes. The IP total length is latched in the cycle the batch
closes, and the payload is read from the partition for exactly that length.
Early emission is always on for a batch that qualifies, and no register
switches it. A batch that does not qualify is closed at its deadline and sent
through the partition route as before.

The deadline cycle D is the first core cycle in which the free-running clock
is at or past the batch's deadline (the first order's ``ing_bat_arrival_ns``
plus the cutoff). The latch is in the cycle in which bk_bat closes the batch.
This is D for the timer, the cycle of a flush command, and the cycle of the
``ing_bat_valid`` of a flush message or of an order that fills the MSS, does
not fit it or reaches the order-count limit, if that is earlier than D. The
event is registered in bk_ing, so that cycle is the one after the last write
handshake. An order whose ``ing_bat_valid`` is high in or before the latch
cycle is in the batch, including the order that fills the MSS or reaches the
limit. The exception is an order that does not fit the MSS, which closes the
batch without itself and opens the next one. An order that is high after the
latch cycle goes into the next batch. These are the rules of the normal close as well. A timer
close and an MSS or count close in the same cycle are one close and one
latch.

bk_bat registers every session whose deadline is more than 0 and at most
``BK_BAT_EARLY_NS`` plus 1 ns (7 ns) ahead of the clock, picks one of them in
the next cycle and raises the early-start request in the cycle after the pick.
A session that is due in the pick cycle is not requested. The window is 1 ns
wider than ``BK_BAT_EARLY_NS`` because the registered candidates cost a cycle.
At the default increment of 1.739 ns the request is L = 2 or 3 cycles before
D, depending on the phase of the clock, and fewer when the batch opens less
than 7 ns before its deadline. L was chosen as the shortest
distance that always puts the grant and beat 0 ahead of D. A longer L gains
nothing, because the rest of the frame waits for the payload read, which
starts after the latch, and every cycle of L is a cycle in which bk_tx holds
the early frame and takes no other grant.

================================== ======== ============== ==============================
Step                               Unit     Cycle          Signal
================================== ======== ============== ==============================
early-start request                bk_bat   D-L            ``bat_sch_erl_valid``
grant                              bk_sch   D-L+1          ``sch_tx_valid``, ``sch_bat_erl_grant``
beat 0 to bk_mac                   bk_tx    D-L+2          ``tx_mac_valid``
latch (timer close)                bk_bat   D
latch event                        bk_bat   D+1            ``bat_sch_lat_valid``
window check, latch at bk_tx       bk_sch   D+2            ``sch_tx_lat_valid``
segment read accepted              bk_tx    D+3            ``tx_rtx_seg_valid``
payload sum                        bk_rtx   D+11           ``rtx_tx_sum_valid``
beat 1 to bk_mac                   bk_tx    D+13           ``tx_mac_valid``
beats 2 to 5 to bk_mac             bk_tx    D+14 to D+17   ``tx_mac_valid``
beat 6 to bk_mac                   bk_tx    D+20           ``tx_mac_valid``
================================== ======== ============== ==============================

For a close before D the latch event and every later step move with the close
cycle. The read is accepted at D+3 when bk_rtx is ready, which it is because
the line was free at the request and bk_tx has no other read open.

Beat 0 (the destination MAC and two bytes of the source MAC) waits in the MAC's
transmit FIFO until beat 1 arrives, because bk_mac starts a frame only with
two beats or a last beat in its FIFO. From beat 1 on, the beats follow each
other as in a frame sent from the partition, so bk_mac sees the same gaps as
there and cannot underrun. Beat 2 holds the IP total length and the IP ID,
beat 3 the IP header checksum and beat 6 the TCP checksum and the first two
payload bytes. bk_tx takes the length and the IP ID at the latch and starts
both header sums again from them.

The payload sum comes from the prefix lookup of the segment read, not from a
sum kept by bk_bat. Beat 6 needs the first payload row as well as the TCP
checksum, and bk_rtx returns the rows after the sum, so a sum from bk_bat
would not let beat 6 leave any earlier. The TCP checksum is ready in D+12,
several cycles before beat 6.

bk_bat requests the early start for a batch when all of these hold:

* the batch is open, its deadline was ahead of the clock and at most 7 ns
  away two cycles before the request and was not yet due in the cycle
  before, and the batch has not been requested before,
* no order or flush of the session is taken and no flush command or clear
  of it arrives in that cycle,
* bk_bat has no unannounced close of the session, so the batch starts at the
  closed boundary,
* no other early frame is requested or open.

The lowest session that meets the other conditions is picked first, and the
flush command, the clear and the deadline of that cycle are checked on the
picked session only, which keeps ``csr_cmd_*`` and ``con_clear_*`` off the
pick. When one of them hits the picked session, nothing is requested in that
cycle and the next candidate is picked in the next one. The latched length
and the close that ends the wait are taken from the batch of
``bat_sch_erl_session``, and the session of an order in that cycle enters
them through one compare with it.

bk_sch grants the request in the next cycle or not at all, when all of these
hold in the cycle of the request:

* rd is at the closed boundary, no close notice of the session is in this
  cycle, and the session has no granted or uncommitted frame, no staging
  frame and no rewind or resend pending (DR-5),
* the session is open and no init or clear event is in this cycle,
* the session's usable window is at least the MSS,
* bk_tx holds no frame (``tx_idle``), no decision of bk_sch is waiting or
  being granted in this cycle, no control frame is requested and no staging
  frame is granted in the same cycle.

A staging request that bk_sch refuses, such as the one bk_ing makes for every
admitted order of a session with a non-zero cutoff, does not hold up the early
start.

A request that is not granted is dropped, and the batch closes at its deadline
and takes the partition route. The grant is withdrawn like any other from the
cycle after a retransmission request, a done, an init or a clear of the
session, or a move of its una.

=================== ===== ====================================================
bat_sch_erl_valid   1     early-start request, one cycle
bat_sch_erl_session 6
sch_bat_erl_grant   1     the request was granted, one cycle after it
bat_sch_lat_valid   1     latch of a requested batch, the cycle after its close
bat_sch_lat_session 6
bat_sch_lat_len     14    bytes of the batch at the latch, 1 to the MSS
sch_tx_lat_valid    1     latch at bk_tx, the cycle after bk_bat's
sch_tx_lat_ok       1     the batch fits the usable window; 0 aborts the frame
sch_tx_lat_len      14    payload bytes of the frame
=================== ===== ====================================================

The grant has kind ``BK_FR_EARLY``, the session's rd as its sequence number and
a length of 0. rd does not move at the grant. At the latch event bk_sch
compares the length with the session's usable window, and if it fits it passes
the latch to bk_tx with ``sch_tx_lat_ok`` set and moves rd past the batch in the
same cycle (D+2). bk_tx then issues the segment read for the latched length,
fills in the IP length and the IP ID, and sends beats 1 onward once the
payload sum is in. The frame commits like a data frame. The batch's close notice reaches bk_sch as for
any batch and moves the closed boundary to the batch's end. If an MSS close
also closes whole MSS pieces of the order that did not fit, those pieces lie
beyond the latched length and are sent as data frames after the early frame.

These rules hold while an early frame is open:

* The segment read is issued at the latch for the latched length, so no row is
  taken before the orders of the batch are written (R-8).
* Nothing else of the session is granted from the grant until the frame is
  done and the closed boundary has reached rd, and a rewind or a resend of the
  session waits (R-9).
* A flush, whether a flush message or the flush command, and an MSS or
  order-count close between the request and D are the latch. The batch is
  closed once, and its bytes go out in the early frame only (R-9).
* A batch whose deadline has passed when its first order is written closes at
  once and takes the partition route, so it is never requested (R-12). This
  includes every batch with a cutoff of 1 ns.
* A close in the request cycle itself is still the latch when the request is
  granted in the next cycle, and is a normal close when it is not.

If at the latch the batch no longer fits the usable window (the peer's window
or cwnd has shrunk since the grant), bk_sch leaves rd where it is and sends the
latch with ``sch_tx_lat_ok`` low. bk_tx then ends the frame after beat 0 with a
poisoned FCS, bk_mac pads it to 60 bytes, and no read is issued. The frame
consumes no sequence space and is not counted in any counter. Once it is done,
the batch is sent from its partition as window-limited data.

A retransmission aborts an early frame like a new-data frame, before or after
the latch, whether it is of the same session or another. bk_sch moves rd only while the frame still
waits for its latch. A latch that meets the aborted frame's done in D+1 or D+2,
or comes after it, leaves rd where it is, and a done after D+2 rolls rd back to
the frame's sequence number. bk_tx applies a latch only to an early frame that
it still holds unaborted and unlatched, so a frame granted after the abort
never takes the early frame's length. The batch of an aborted early frame is
sent from its partition once the frame is done.

A clear of the session while its early frame waits for the latch drops the
batch in bk_bat. bk_sch then sends bk_tx a latch with ``sch_tx_lat_ok`` low, so
the frame ends with a poisoned FCS and bk_tx is free again.

From the deadline to the start character, an early frame takes 13 core cycles
to beat 1 at bk_mac, plus up to one cycle for the phase of the deadline within
D. bk_mac starts the frame on beat 1, because beat 0 is already in its FIFO, so
its side is one core cycle shorter than the 4.69 to 5.67 MAC cycles that
``make test-mac`` counts from a first beat with the second one behind it, which
leaves 10.3 to 12.8 ns. This comes to 33 to 37 ns, against 38 to 42 ns for the
same batch sent through the partition route, a gain of 3 core cycles. The
top-level tests early-emit-after-latch and early-emit-mss measured 33.6 to
36.1 ns over 115 batches on seed 1 (``make test-top``). The
early frame holds bk_tx from D-L+1 to its end, about 14 cycles longer than the
same frame sent through the partition route would.

The logic added for early emission was timed by synthesis of each unit alone
(``make synth-units``, core runs at the slow corner). bk_tx meets the clock
with 42.7 ps to spare, bk_bat with 21.6 ps and bk_sch, with the reply RSTs
merged in as well, with 0.8 ps on the pick into ``sch_tx_seq``. To get there,
bk_sch moves rd from a sum registered in D+1 rather than adding the length into
rd directly, and leaves a waiting retransmission to withdraw the grant rather
than refuse the request. Neither changes a step of the cycle table.
