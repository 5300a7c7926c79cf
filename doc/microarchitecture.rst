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
fields is held until then. A channel with ``valid`` only is a one-cycle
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

bk_ing to bk_thr. A decision starts when an order's last beat has been
accepted, and only in a cycle where ``thr_ing_slot`` is high. The check result
follows exactly ``BK_THR_CHK_DELAY`` cycles after the start, and the verdict
exactly ``BK_THR_LATENCY`` cycles after it. Verdicts come in start order.

=================== ===== ====================================================
thr_ing_slot        1     a decision may start this cycle
ing_thr_start       1     decision start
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

bk_ing to bk_bat, written orders. One event per order or session message when
its last word is written, and per flush in stream order.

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
grant, which it does while the current frame is still going out.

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
(one cycle, with the verdict) and ``tx_sch_rej_session`` (6). bk_sch counts it
in ``SPEC_ABORTS``. bk_con to bk_sch: ``con_state`` (64 x 4), for the keepalive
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
frames. A FIN takes its sequence number from bk_sch's rd and advances rd and
snd_max by one when it commits.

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

bk_mac also drives ``mac_up`` to bk_csr and bk_sch (high once the MAC domain
is out of reset and both FIFOs are flushed; ``mac_tx_ready`` is low while it is
low) and the
one-cycle core-domain pulses ``mac_err_rx_fcs``, ``mac_err_rx_length``,
``mac_err_rx_char``, ``mac_err_rx_overflow`` and ``mac_err_tx_underrun``. A
transmit frame starts on the line once the MAC side holds two beats or a last
beat, about five MAC cycles after the core's first beat, and a frame whose
abort shows by then is dropped without reaching the line (see bk_mac under
Units). The only crossings are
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
and its terminate.

After a MAC reset the receive engine watches the line at once, before the
flush ends, and a frame whose start character it sees is received whole,
because its first beat reaches the receive FIFO after the FIFO opens. A frame
whose start character came while the engine was still in reset cannot be
received. If it is still on the line in the engine's first cycle, the engine
pushes one marker beat (8 zero bytes, overflow status) once the FIFO opens, so
that bk_rxp drops it and MAC_RX_OVERFLOW counts it once. A frame that the core
side cuts when its side of the handshake stops is closed with the overflow
status but without an error pulse, to avoid counting the same frame twice.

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
again.

====================== ===== =================================================
rxp_sch_rst_valid      1     a RST is waiting for its grant
sch_rxp_rst_ready      1     the RST was granted, one cycle
sch_rxp_rst_done       1     the granted RST's done event, one cycle
sch_rxp_rst_commit     1     with the done: 1 sent whole, 0 aborted or lost
                             at a MAC reset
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
``trx_ack_pend`` only while the session has no data to carry it, and for
``trx_dupack_pend`` in every case. While ``trx_dupack_pend`` is set, bk_sch
grants the session no data, probe, staging or early frame, so the pure ACK is
taken as soon as the session's frames in flight are done. With nothing else
to send it is granted in the third cycle after bk_trx's write-back.
bk_sch publishes ``sch_snd_max`` (64x32) for
bk_trx's duplicate-ACK rule. ``trx_sch_resend_valid`` with ``trx_sch_resend_session``
asks for one segment from una (third duplicate ACK or partial ACK).

bk_trx to bk_rtx, new ACKs: ``trx_rtx_ack_valid``, ``trx_rtx_ack_session``,
``trx_rtx_ack_seq``. bk_rtx to bk_sch: ``rtx_sch_rewind_valid`` and
``rtx_sch_rewind_session`` (RTO expiry, also taken by bk_trx), and
``rtx_sch_probe`` (64, persist probe due). bk_rtx to bk_con: ``rtx_con_giveup_valid``,
``rtx_con_giveup_session``.

bk_trx to bk_con, connection events (valid only): ``trx_con_evt_valid``,
``trx_con_evt_session``, ``trx_con_evt_code`` (3: SYN-ACK, FIN, RST, FIN
acknowledged, challenge), ``trx_con_evt_seq``, ``trx_con_evt_ack``,
``trx_con_evt_wnd`` (16), ``trx_con_evt_mss`` (16), ``trx_con_evt_mss_ok``,
``trx_con_evt_wscale`` (4), ``trx_con_evt_wscale_ok``. In SYN-SENT bk_trx passes
every segment to bk_con this way.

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
``ing_bat_valid`` rises in the cycle of the message's last write handshake,
three cycles after the verdict when the write port is free. The rows of a
granted staging frame are read from the staging buffer ahead of the drain, and
the buffer accepts no message into those rows until they have been read. Admission counters
and error pulses fire when a message drains. ``ing_vrx_rej_session_msg``
marks the reject of a session message or a flush, which bk_vrx routes by
session.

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

bk_bat registers an order's MSS compares with the order and takes the whole
part and the remainder from them after the register. It decides whether an
order joins its batch by comparing the batch's bytes with the room the order
leaves below the MSS, beside the sum rather than after it.

bk_bat keeps the distance of every deadline from the clock of the cycle
before and adds the clock's step, taken from the low 16 bits of the clock, to
find the deadlines that are due. The compare is exact while the increment
stays below 65,536 ns per cycle, which covers the 1.739 ns of the core clock
and the 20,000 ns a cycle at which ``rto-min-1s`` runs the clock.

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
the stored RTO. An RTO written in that cycle touches its session and drops the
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

bk_rtx's snd_max is the end of the data and never counts the FIN. Once a FIN
commit has been seen, an ACK equal to snd_max leaves the timer running, and
only an ACK beyond it (the FIN's ACK) stops it. The first FIN commit starts
the timer if it is not running, a FIN sent again restarts it, and neither
gives an RTT sample. A commit starts or restarts the timer only while some of
its bytes, or its FIN, are unacknowledged, so a resend that completes after
the ACK covering it leaves the timer stopped.

Retransmission start
~~~~~~~~~~~~~~~~~~~~

The retransmission target counts from the third duplicate ACK (its last byte
on the receive 25GMII) or from the RTO deadline to the start character of the
resent frame on the transmit 25GMII, and it is 100 ns. The figures in this
section are budgets that the RTL is built to, not measurements. Each is a
bound counted in cycles at the worst placement against both clocks (core
cycles of 1.739 ns, MAC cycles of 2.560 ns), and every row of the table below
must come to at most 95 ns, which leaves room for one stage that timing may
add. Cycle R is the core cycle in which the resend request
(``trx_sch_resend_valid``) or the rewind (``rtx_sch_rewind_valid``) is high at
bk_sch, and times after R count from the start of that cycle.

Crossings
^^^^^^^^^

Both async FIFOs of bk_mac carry each pointer across in three stages. The
first stage takes a new pointer at the first edge of the reading clock after
the write, which can come up to one cycle later, or at the edge after that
when the first one falls inside its setup window. The reader can use the entry
in the cycle in which the third stage holds it, which begins at most four
cycles of the reading clock after the write edge.

The transmit FIFO holds 8 beats. A slot is refilled through both crossings.
bk_mac pops a beat at a MAC edge t, the core side sees the new read pointer
through its two synchronizer stages and its registered full flag and writes
the freed slot, and the MAC side sees the new write pointer through its two
stages and its seen register before it pops the beat. With short pointer
paths the slot is popped again 6 MAC cycles after t, with a margin of 0.72 ns
(four core cycles, 6.96 ns, against three MAC cycles, 7.68 ns). The
constraints allow each crossing a full core period, and with both pointer
paths that long the freed slot is written by t + 8.70 ns and popped again at
t + 20.48 ns, 8 MAC cycles after t. A FIFO of 6 beats would then run empty
in a long frame, so the FIFO holds 8.

Eight beats could hold the tails of three frames ahead of an abort: the last
beat of a 6-beat frame, a whole ARP frame and the first beat of a pure ACK
cut behind it, which would put the resend 108.83 ns after the third duplicate
ACK. bk_mac therefore takes a frame's first beat only while at most 5 beats
wait in the FIFO. Every frame that bk_tx builds has at least 6 beats, so the
beats ahead of a first beat belong to one frame, which has already started,
and at most two frames take part in an abort: that frame's tail and the cut
frame. The counts below use these rules. A slot is reused at most 8 MAC
cycles after its pop, which only moves the row of a long frame already on
the line.

Trigger to request
^^^^^^^^^^^^^^^^^^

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
     - up to 5 core
     - 8.70 ns
   * - bk_rxp, last beat out of bk_mac to the segment's descriptor at bk_trx
     - 3 core
     - 5.22 ns
   * - bk_trx, descriptor to the resend request
     - 4 core
     - 6.96 ns
   * - third duplicate ACK to R
     - 12 core and 4 MAC
     - 31.11 ns
   * - RTO deadline to the rewind, with the phase of the deadline within its
       core cycle
     - up to 8 core
     - 13.91 ns

``make measure-retx`` takes the third duplicate ACK at the edge that samples
its last byte, as this table counts. It takes the RTO trigger as the
original's start character plus the RTO, which is earlier than the timer's
deadline by the time from that start to the commit that starts the timer, so
its RTO samples are longer than the counts of this section by that time.

Request to the resend's first beat
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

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
   * - grant to the first beat at bk_mac, with the header beats taken from
       the template while the payload read is in flight
     - 3
     - ``tx_mac_valid``
   * - request to the abort
     - 1
     - ``sch_tx_abort``
   * - abort to the poisoned last beat at bk_mac, when bk_mac takes the beat
       held in the cycle of the abort
     - 1
     - ``tx_mac_abort``
   * - registered done of the session's own aborted frame to the resend's
       grant
     - 2
     - ``sch_tx_valid``

The transmit side is counted with these rules:

* bk_tx presents at most one beat a core cycle, and a beat presented in core
  cycle P is written into the transmit FIFO at the edge that ends P when the
  FIFO has room. A beat that waits for room can be used by bk_mac at most
  6 MAC cycles after the pop that frees its slot, by the loop above.
* bk_mac starts a frame once it can use the frame's second beat or its last.
  The start character is on the line two MAC cycles after the cycle in which
  bk_mac starts the frame, so a frame whose second beat is presented in cycle
  P starts at most 1.739 + 6 x 2.56 = 17.10 ns after P begins.
* A frame of at most 8 beats, padded to 60 bytes where it is shorter, holds
  the line for 11 MAC cycles (28.16 ns) from its start character to the next
  one. When the last beat of a longer frame is popped in MAC cycle Q, the
  next start character is on the line 5 MAC cycles after Q begins (FCS,
  terminate, 12 idle characters and the start).
* The abort reaches bk_tx in R+1. The beat presented in R+1 leaves
  unpoisoned, and the poisoned last beat follows in R+2, or right after the
  beat held in R+1 when bk_mac does not take it. A frame that has presented
  no beat by R+1 leaves without one, and a frame that has presented only its
  first beat is dropped whole by bk_mac and never reaches the line. A frame
  that has presented its second beat is sent with a poisoned FCS.
* bk_mac pops a beat in every MAC cycle from a frame's first beat to its
  last, and at the start of R+2 the FIFO holds at most 8 beats ahead of the
  held beat and the poisoned one.

The resend's own start follows from its first beat:

* A resend on an idle session presents its first beat in R+5 and its second
  in R+6, and starts 6 x 1.739 + 17.10 = 27.53 ns after R.
* After a rewind the first go-back beat comes in R+11, and the frame starts
  12 x 1.739 + 17.10 = 37.97 ns after R.
* When the resending session has an aborted frame of its own, bk_mac takes
  that frame's poisoned beat by R+4, its done is registered in R+5 and the
  resend is granted in R+7, so the resend's first beat comes in R+10 and it
  starts 11 x 1.739 + 17.10 = 36.23 ns after R. A rewind is taken in the cycle
  after the registered done, its first go-back beat comes in R+17 and it
  starts 18 x 1.739 + 17.10 = 48.40 ns after R.

A frame ahead of the resend frees the line at these times after R:

* A frame cut after its first beat has its poisoned beat written at the end of
  R+2 (5.22 ns). bk_mac can use it 4 MAC cycles later, pops both beats by the
  next cycle and keeps the gap after them, so the next start character comes
  at most 5.22 + 10 x 2.56 = 30.82 ns after R.
* A frame whose second beat is presented in R+1 starts at most
  1.739 + 17.10 = 18.84 ns after R, is cut behind that beat and padded, and
  holds the line up to 18.84 + 28.16 = 47.00 ns after R. This is the worst
  placement of every kind of frame alone, because a frame that started earlier
  frees the line earlier and a frame that starts later is dropped.
* A long frame already on the line has at most 8 beats in the FIFO at the
  start of R+2, then the held beat and the poisoned one. With each slot
  refilled 8 MAC cycles after its pop, the poisoned beat is popped and the
  line is free at most 39.32 ns after R.
* A frame cut behind the tail of a long frame has its first beat in the FIFO
  at the start of R+2 behind at most 5 beats of the tail, and its second beat
  held. The tail's last beat is popped in a cycle that begins at most
  3.48 + 4 x 2.56 = 13.72 ns after R, the cut frame starts 12.80 ns later at
  26.52 ns and holds the line up to 26.52 + 28.16 = 54.68 ns.
* A frame cut behind the tail of a frame of at most 8 beats has, in the worst
  placement, 5 beats of a 6-beat frame ahead of it. Their frame pads to 8 beat
  cycles, which end in a cycle that begins at most 3.48 + 6 x 2.56 = 18.84 ns
  after R. The cut frame starts at 18.84 + 12.80 = 31.64 ns and holds the line
  up to 31.64 + 28.16 = 59.80 ns.
* A whole frame of 6 or more beats that has not started fills the FIFO, so the
  frame behind it has no beat there at R+2 and is dropped. The whole frame
  frees the line no later than a frame cut after its second beat.

The resend starts at the later of its own start and the time the line is
free. After the third duplicate ACK R comes at most 31.11 ns after the
trigger, and after the RTO deadline at most 13.91 ns after it. The table gives
every kind of frame that can hold the line at its worst placement.

.. list-table::
   :header-rows: 1
   :widths: 24 36 16 12 12

   * - Frame ahead of the resend
     - Worst placement
     - Line free or resend start (ns after R)
     - After the third duplicate ACK (ns)
     - After the RTO deadline (ns)
   * - none
     - the resend's own beats
     - 27.53, 37.97 after a rewind
     - 58.64
     - 51.88
   * - new data of another session
     - second beat presented in R+1, cut behind it and padded
     - 47.00
     - 78.11
     - 60.91
   * - early frame of another session before its latch
     - only its first beat presented, dropped whole
     - 30.82
     - 61.93
     - 51.88
   * - early frame of another session after its latch
     - as new data
     - 47.00
     - 78.11
     - 60.91
   * - staging frame of another session
     - as new data, with its rows drained beside the resend's read
     - 47.00
     - 78.11
     - 60.91
   * - staging or early frame of the resending session
     - as new data, with the resend granted two cycles after the frame's
       registered done, or the rewind taken in the cycle after it
     - 47.00, own start 36.23 or 48.40 after a rewind
     - 78.11
     - 62.31
   * - window probe (55 bytes) or keepalive probe (54 or 55 bytes)
     - as new data
     - 47.00
     - 78.11
     - 60.91
   * - pure ACK (54 bytes)
     - as new data
     - 47.00
     - 78.11
     - 60.91
   * - SYN (62 bytes), FIN or RST of a session (54 bytes)
     - as new data
     - 47.00
     - 78.11
     - 60.91
   * - ARP request or reply (42 bytes)
     - as new data
     - 47.00
     - 78.11
     - 60.91
   * - RST for a segment of no session (54 bytes)
     - as new data
     - 47.00
     - 78.11
     - 60.91
   * - any frame cut after its first beat
     - first beat presented in R+1 or earlier, poisoned beat in R+2,
       dropped whole
     - 30.82
     - 61.93
     - 51.88
   * - a long frame already on the line
     - 8 beats in the FIFO at R+2 and one held, each slot refilled 8 MAC
       cycles after its pop
     - 39.32
     - 70.43
     - 51.88
   * - any frame queued behind a long one
     - 5 beats of the long frame's tail and the frame's first beat in the
       FIFO at R+2, its second beat held, cut behind it and padded
     - 54.68
     - 85.79
     - 68.59
   * - any frame queued behind a frame of at most 8 beats
     - 5 beats of a 6-beat frame and the frame's first beat in the FIFO at
       R+2, its second beat held, cut behind it and padded
     - 59.80
     - 90.91
     - 73.71
   * - retransmission of another session
     - not aborted
     - see below
     - see below
     - see below

The worst row is a frame queued behind a short one, 90.91 ns after the third
duplicate ACK, of which 31.11 ns lie in the receive path, 3.48 ns in bk_sch
and bk_tx, and the rest in the transmit FIFO, two padded frames and the
MAC's gaps.

bk_tx as built presents the second beat of a frame read from bk_rtx seven
cycles after bk_rtx accepts its read (grant plus 9 cycles, where the counts
above take grant plus 4), so that beat 6 follows it within what the transmit
FIFO covers. The resend's own start therefore comes 8.70 ns later than
counted above: 36.23 ns after R on an idle session (67.34 ns after the third
duplicate ACK, 60.57 ns after the RTO deadline) and up to 47.00 ns after R
behind the resending session's own staging or early frame (78.11 and
71.01 ns). The rows in which a frame ahead decides the start are unchanged,
and no row passes 95 ns (review row R-47).

A retransmission never aborts another one. When two sessions ask within a few
cycles of each other, the second resend waits until the first has left the
line. A first resend of 1,514 bytes (MSS 1,460) is 190 beats and holds the
line for 193 MAC cycles (494.08 ns), so the second starts up to
58.64 + 494.08 = 552.72 ns after its trigger. This is the one placement in
which the 100 ns does not hold, and the specification names it.

These budgets rely on the following:

* bk_sch counts a resend or rewind request toward ``sch_tx_abort`` in the
  cycle it arrives, and grants nothing but a retransmission while the request
  waits, so a frame aborted for it cannot go out again ahead of it.
* The registered done of the resending session's own aborted frame makes its
  pending resend a candidate of the next cycle, because the resend reads una
  and snd_max, which the aborted frame leaves alone.
* bk_tx takes the rows of an aborted staging frame beside the read port, so
  the resend's read does not wait for them.
* bk_tx sends a resend's header beats from the template while the payload
  read and its prefix sum are in flight, and then keeps one beat a core cycle
  until the frame's end, because bk_mac starts the frame at its second beat.
* bk_mac drops a frame cut after its first beat, its transmit FIFO holds
  8 beats, and it takes a frame's first beat only while at most 5 wait.

``make measure-retx`` samples the rows of an idle line, new data of another
session, a staging frame of another session, a pure ACK and an ARP reply, at
the placements its stimulus gives rather than at each row's worst. ``make
measure-retx-rows`` samples every row of the table from both triggers.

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
bk_sch_ctrl      sequence numbers of bk_con's control frames, the FIN sent again,
                 the copy of the last control frame granted
bk_sch_state     per-session state (rd, snd_max, closed boundary, counts and
                 flags) and the flags the pick reads
bk_sch_done      registered done event, commits, carried ACKs and counters
bk_sch_win       send window of one session, one instance per session
================ ==============================================================

``sch_tx_valid`` rises only in a cycle where ``tx_sch_ready`` is high, so a
grant transfers in the cycle it is offered. A closed batch on an idle session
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
bk_rtx changes it. A move of una still masks the session until its window has
caught up. A rewind or a lift of rd takes una as it is in its own cycle, so an
ACK that arrives in the cycle a rewind starts is applied first, as before. A control frame takes its sequence
number from bk_con when ``con_sch_ctrl_seq_set`` is set (SYN, the ACK of the
SYN-ACK, the RST to a bad SYN-ACK). Otherwise bk_sch fills it: rd for an abort
RST and a pure ACK, rd - 1 for a keepalive, and the end of the data for a FIN,
also when the FIN is sent again. A control frame that takes rd waits until
its session is open and settled. An ARP request or reply has no sequence number
and is granted whatever the state of its session, because a request goes out
before the session opens and a reply uses session 0 only as its channel.
bk_tx starts a frame without payload two cycles after its grant. A staging
frame starts at its grant, as described under the order-to-wire path, and holds
its last beat until its verdict is in. A frame read from bk_rtx (new data, a
retransmission, a zero-window probe) also sends its beat 0 two cycles after its
grant, and sends its header beats while the segment read and its payload sum
are in flight, as described below. The done event of a frame comes one cycle
after its last beat and carries the ack field and its time stamp.

bk_tx is built from the modules below, one for each stage of a frame.

================ ==============================================================
Module           Contents
================ ==============================================================
bk_tx            header slot, grant, abort and latch, the stage modules
bk_tx_hdr        header fields of the granted frame, both header sums, the
                 header beats
bk_tx_pay        payload slot, segment read of bk_rtx, staging rows, row
                 alignment and the emitter row
bk_tx_out        output register toward bk_mac and the fields of the frame
                 whose beat it holds
bk_tx_done       done event and reject event toward bk_sch
================ ==============================================================

The table gives the stages of a frame read from bk_rtx on an idle bk_rtx,
which accepts the read in the cycle after the grant. Cycle G is the grant.

================================== ======== ============== ==========================
Step                               Unit     Cycle          Signal
================================== ======== ============== ==========================
grant, header fields and read      bk_sch   G              ``sch_tx_valid``
registered
segment read accepted              bk_rtx   G+1            ``tx_rtx_seg_valid``
beat 0 to bk_mac                   bk_tx    G+2            ``tx_mac_valid``
IP header checksum ready           bk_tx    G+4
payload sum                        bk_rtx   G+9            ``rtx_tx_sum_valid``
beat 1 to bk_mac                   bk_tx    G+9            ``tx_mac_valid``
TCP checksum ready                 bk_tx    G+11
beats 2 to 5 to bk_mac             bk_tx    G+10 to G+13   ``tx_mac_valid``
first row at bk_tx                 bk_rtx   G+12           ``rtx_tx_row_valid``
beat 5 registered, payload slot    bk_tx    G+12
loaded
beat 6 to bk_mac                   bk_tx    G+15 to G+16   ``tx_mac_valid``
================================== ======== ============== ==========================

bk_tx holds beat 1 until ``BK_TX_BEAT1_WAIT`` (7) cycles after bk_rtx has
accepted the read. The count starts at the acceptance, so a read that bk_rtx
accepts late delays beat 1 with it. bk_rtx returns the sum exactly
``BK_RTX_SUM_LATENCY`` (8) cycles after the acceptance and issues the first
row read in the same cycle. The row leaves the lane RAM one cycle later and
the row queue one more, so it is at bk_tx three cycles after the sum. These
cycles are the same for every start byte and length, because bk_rtx reads the
two rows of the sum and swaps the bytes of an odd start in fixed stages.

Beat 6 holds the TCP checksum (frame bytes 50 and 51) and the first two payload
bytes (frame bytes 54 and 55). The sum is at bk_tx in G+9 and is registered
before it is added, so the TCP checksum is ready in G+11, one cycle before the
payload slot takes the frame over with beat 5 in G+12. The first row arrives
in G+12 and is loaded into the emitter row in G+13, the cycle after it
arrives, with no cycle to spare, so beat 6 is at bk_mac in G+15. The slowest
case is a payload that starts at byte 31 of its row, an odd byte: beat 6 then
needs the second row too, which bk_tx takes in G+14, one cycle after the first
row leaves its waiting register, and beat 6 is at bk_mac in G+16. A partial
last row changes no cycle, and a payload of one byte has a single row.

The line does not wait for beat 6. bk_mac starts a frame once its FIFO holds
two beats and then reads one beat per MAC cycle, and the crossing of two beats
differs by at most one MAC cycle, so beat k must be at bk_mac at most k MAC
cycles after beat 1. For beat 6 that is 15.36 ns. Beat 6 follows beat 1 by 6
core cycles (10.43 ns), or by 7 (12.17 ns) for a payload from byte 31 of its
row, which leaves 3.19 ns in the slowest case. Beat 1 is held for this reason:
sent right after beat 0, it would come 12 or 13 core cycles (up to 22.6 ns)
ahead of beat 6, and bk_mac would run out of beats. A row one cycle late moves
beat 6 by one cycle, which still leaves 1.45 ns in the slowest case. From beat
6 on, the payload beats follow at one per core cycle, faster than the line
reads them.

An early frame keeps its beat 0 at the grant and takes the same wait for beat
1 from its read at the latch (see Early header emission). A frame read from
bk_rtx that is aborted after beat 0 ends with a poisoned beat 1, and bk_mac
sends it padded to 60 bytes, as it does an early frame cut before its latch.

No path runs from an input of bk_tx to one of its outputs. Every output is a
flop, except ``tx_sch_ready``, ``tx_idle``, ``tx_rtx_seg_cancel``,
``tx_rtx_row_ready`` and ``tx_ing_row_ready``, which are gates of flops only.
The reject event of a staging frame (``tx_sch_rej_valid`` with
``tx_sch_rej_session``) is registered, so it reaches bk_sch one cycle after
the verdict is at bk_tx. It only feeds the
``SPEC_ABORTS`` count, and the frame is still poisoned by the verdict in its
own cycle, so no step of the order-to-wire table moves.

These stages were timed by synthesis of bk_tx alone (``make synth-units``, core
and ports runs at the slow corner). bk_tx meets the clock between registers
with 182.4 ps to spare, and its outputs with 205.4 ps, where the reject event
missed by 439.6 ps before it was registered. From its inputs it misses by
94.9 ps, on the rotation of a first row by ``rtx_tx_row_skip``, which these
stages leave as it was.

bk_sch raises ``sch_con_ctrl_ready`` from a flop in the cycle after it grants
a control frame, and takes no control frame in that cycle, so bk_con holds
each frame one cycle longer than before. A control frame that uses rd is
granted at the earliest two cycles after bk_con presents it, as before. Its
sequence number, the settled state of its session and, for a FIN, the drained
check are taken in the cycle before, so the frame of bk_con reaches the
decision register through its kind and valid only. A FIN whose session
receives a close notice is therefore granted a cycle later than before.

A retransmission preempts every other frame that bk_tx holds.
``sch_tx_abort`` is a one-cycle pulse that ends every frame that bk_tx holds
in either slot, in the cycle of the pulse, except a retransmission:

* new data, a zero-window probe and an early frame, before or after its latch,
* a staging frame, of the resending session or another,
* a pure ACK, a duplicate ACK included,
* a control frame of a session (SYN, the ACK of the SYN-ACK, FIN, RST and
  keepalive probe),
* an ARP request or reply,
* a RST for a segment of no session.

bk_tx decides which of the frames it holds the pulse ends
(``tx_hdr_abortable``), and bk_sch counts the same kinds. A retransmission is
never aborted. bk_tx sends a poisoned last beat in place of the beat that the
frame would have sent in that cycle, or drops a frame that has not sent its
beat 0 without a beat, so the poisoned beat is at bk_mac in the cycle after
the pulse. A frame whose last beat has already gone is not touched and
commits.

An aborted frame consumes no sequence space and leaves no commit, so nothing
that a commit clears or moves is touched. Each kind is queued again as
follows:

================================ ==============================================
Aborted frame                    Queued again by
================================ ==============================================
new data, probe, staging, early  rollback of rd, the bytes leave from the
                                 partition
pure or duplicate ACK            bk_trx, whose pending ACK or duplicate ACK
                                 count stays as it was, so the pick offers the
                                 ACK again
FIN                              bk_sch, the FIN sent again at the closed
                                 boundary with the same sequence number
keepalive probe                  bk_sch, the probe sent again (R-34)
SYN, ACK of the SYN-ACK, RST,    bk_sch, from a copy of the frame taken at its
ARP request, ARP reply           grant
RST for a segment of no session  bk_rxp, which offers it until a commit
================================ ==============================================

bk_con lets a control frame go at its grant, so bk_sch keeps a copy of the
last control frame that it granted (kind, session, sequence number, ack,
and the ARP target's MAC and IP address). Only the newest grant can be in
bk_tx's header slot, and a control frame carries no payload, so the frame
that an abort ends is always the one in the copy. The done of an aborted
SYN, ACK, RST or ARP frame marks the copy pending, and the pending copy is
offered as a control frame ahead of bk_con's next one, with its sequence
number, ack and ARP target unchanged. An ARP reply therefore goes to its
requester, and a SYN sent again is not a retry of bk_con, whose timer and
retry count run from the first grant. A pending copy of a session keeps
``sch_con_busy`` of that session high and ``sch_con_drained`` low, so bk_con
does not clear the session before its RST has left. A clear of the session
drops a pending copy of a SYN, an ACK, a RST or an ARP request, and a pending
ARP reply, which uses session 0 only as its channel, is never dropped.

bk_sch raises the pulse in the cycle after a resend or rewind request arrives,
or in any later cycle while one is pending, when bk_tx holds an abortable frame
that no earlier pulse has ended and the requesting session waits for no frame
of its own that an abort does not end. It counts the abortable frames from
their grant to their done at its port, before the done's own register, and
the ones already ended, so it never raises the pulse while bk_tx holds none.
After a pulse it raises no other until bk_tx holds no abortable frame.
Without that wait, the random traffic of ``make test-schtx`` with 3 percent
loss was resent without end, because every resend also ended the frames
granted since the one before.

Retransmissions rank first. From the cycle after a request arrives until no
request is pending, bk_sch grants retransmissions only. A rewind stays
pending until its first go-back segment is granted, as long as the window
lets that segment go, so that no staging or new-data frame is granted in the
cycles between the rewind and the go-back. Every other frame waits: a
control frame of bk_con, a pending copy, the FIN and keepalive probe sent
again, a RST for a segment of no session, a pure ACK, and staging and early
frames. One that was decided in the arrival cycle is withdrawn at its grant.
The pulse therefore ends exactly the frames that were granted before it, a
frame in bk_tx's next slot cannot go whole ahead of the resend, and an
aborted SYN or ARP reply cannot go out again ahead of it.

A resend or rewind of a session that has a frame in bk_tx waits for that
frame's done, as before, so a frame that rolls back never has bytes sent
behind it. When the session's last frame is an aborted one and a resend is
pending, its registered done makes the resend a candidate of the next cycle,
as an arriving request is, and the stale mask is not waited for, because the
resend reads una and snd_max, which the aborted frame leaves alone. A rewind
still starts in the cycle after the done.

An aborted keepalive probe is sent again by bk_sch, because bk_con has already
let it go. The done of the aborted probe sets a flag of the session, and the
probe is offered again once the session is fresh and idle with no
retransmission pending, as the FIN is sent again, with rd - 1 as its
sequence number and rcv_nxt as its ack. The flag is offered only while
``con_state`` shows the session ESTABLISHED, and a grant of the probe or an
init or clear of the session clears it (R-34). An aborted RST for a segment
of no session is offered again by bk_rxp.

A RST for a segment that matches no session is granted as a frame of kind
``BK_FR_REPLY`` under a scheduler class of its own. It ranks below the
retransmission classes (resend and go-back) and below a pending copy or a
frame of bk_con that can be granted in the same cycle, and above the FIN and keepalive probe sent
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

A RST is not picked while any session has a resend or rewind pending, and
``sch_tx_abort`` aborts a RST that bk_tx holds, like a new-data frame. A RST
that was granted into bk_tx's next slot behind a new-data frame therefore
never goes to the line ahead of the retransmission that preempts that frame.
A RST that bk_mac cuts at a MAC reset while bk_tx still holds its later beats,
and that a retransmission then aborts, has a done with ``commit`` low and is
offered again once the MAC is up (R-35).

bk_sch passes the RST's done event to bk_rxp as ``sch_rxp_rst_done``, from a
register. A done with ``commit`` low goes on in the cycle after it reaches
bk_sch. bk_mac can drop a RST at a MAC reset while bk_tx still reports a
commit, in two ways. The flush of the transmit FIFO drops the beats that
bk_mac took before ``mac_up`` fell, and bk_mac drops the rest of a frame cut
this way when the MAC is up again. bk_sch therefore hands a committed RST
back as aborted in these cases:

* ``mac_up`` fell before the RST's done but at least four cycles after its
  grant and after the done of every frame granted ahead of it, by which time
  bk_mac holds its beat 0,
* ``mac_up`` falls in the ``BK_SCH_RST_SETTLE`` (10) cycles after its done.

Otherwise the done goes on with ``commit`` high after those 10 cycles. bk_rxp
offers a RST handed back as aborted again, and bk_sch grants it once a resend
allows and bk_tx sends it once the MAC is up. A RST granted while the MAC is
down, or still waiting in bk_tx behind a frame that the reset cuts, goes
whole once the MAC is up and is not handed back. In
``rst-mac-reset-retx`` (seed 1) a RST whose done came up to 10 cycles before
``mac_up`` fell was never on the line, one whose done came 10 to 12 cycles
before was cut, and one whose done came 12 or more cycles before was sent
whole, so the hold of 10 cycles sends no RST twice whole. A RST that waits in
the FIFO behind another frame starts later than this and can still be lost.
The next RST of bk_rxp waits for the hold, so two RSTs back to back leave 10
cycles further apart than before.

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
off.

After our FIN has been granted, bk_sch sends it again by itself whenever rd is
back at the closed boundary, which happens after an RTO rewind has resent the
data from una or after the FIN frame was aborted. The FIN is offered after the
retransmission classes and ahead of pure ACKs, with the closed boundary as its
sequence number and the session's rcv_nxt as its ack, both looked up two cycles
before the grant. It waits while the session has a frame in flight or a rewind
or resend pending. bk_con requests the FIN once and leaves every resend to
bk_sch.

bk_rxp and bk_trx
~~~~~~~~~~~~~~~~~

bk_rxp is built of five stages, one module each: the parser (input register,
header fields, option capture and ARP), the checks (frame checks and both
checksums), the match, the ring and descriptor write, and the RST reply. Every
output comes from a register, and every input goes into a register or into
the first stage's logic.

The work of a frame is spread over its beats, so that little is left when its
last beat arrives. Both checksums are accumulated beat by beat in carry-save
form, ones'-complement, with the carry out of bit 15 rotated into bit 0, so
the accumulator needs no carry chain. The sum is zero modulo 65,535 exactly
when the two halves are complements of each other or both all ones, which is
a compare without an add. The pseudo-header words take the place of the total
length and the IP checksum in the TCP sum. The source IP is compared with every
session as soon as it has landed, and the ports in the cycle after the TCP
header's first beat, from their registers. The header's first beat comes
before the last beat, so these hits are registered by cycle T+1, and the
verdict takes the hit and its session from them and the sessions that are not
CLOSED. The end of the
frame's IP datagram is kept as a beat index and a byte index, so the length
check needs no add on the last beat. Payload words take their ring address
when their beat is in s1, so the write pointer already counts every word of
the frame, its tail included, when the verdict comes.

Cycle T is the cycle in which bk_rxp takes a frame's last beat at its port.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - T
     - The last beat enters the input register (s1).
   * - T+1
     - The last beat's words go into both checksum accumulators. The frame
       checks (MAC status, length, headers, fragment, protocol, destination,
       TCP header, ring space) are registered. The 4-tuple hits are
       registered. The ring write pointer takes the last payload word and the
       tail word.
   * - T+2
     - The verdict: both checksum compares, the frame checks, the match of
       an open session and the descriptor FIFO's room. A good segment's descriptor is loaded into
       the output register when that register and the FIFO behind it are
       empty, and waits in the FIFO otherwise. The validated ring pointer moves to the write pointer. A bad
       frame returns the write pointer to the validated one and cancels its
       tail word.
   * - T+3
     - ``rxp_trx_valid`` is high with the descriptor, and the error pulse of
       a bad frame is out. The tail word is written into the ring.

A descriptor is therefore visible to bk_trx at most 3 cycles after its last
beat is taken, unless descriptors ahead of it are still waiting. The option
walker is the exception to this. It starts on the beat of the last option
byte and takes up to five cycles, so the options of a segment can still be in
the walk at its verdict. A segment with SYN set, whose MSS and window scale
bk_trx uses, is then held until the walk ends and is published in cycle T+7
at the latest. A segment without SYN is never held, because bk_trx ignores
its option fields.

The descriptor FIFO keeps its entries in a RAM behind the output register.
A read of the RAM is issued when the output register is empty, and the word
read is loaded into the output register in the next cycle, so a waiting
descriptor follows the one taken by three cycles. A new descriptor goes
straight into the output register only while the register is empty and the
RAM holds no entry and no read is in flight, which keeps the order. Every
descriptor is also written into the RAM, and the read pointer skips one that
went straight to the output register. bk_trx's ready, which arrives late in
the cycle, then only clears the output's valid. The FIFO's full
flag is registered, which is safe because two descriptors are never written
less than two cycles apart.

The option walker reads eight bytes of TCP options per cycle and finishes in
at most five cycles, before the next minimum frame's options arrive. Its
start flag is registered a cycle ahead, when the beat entering s1 is the beat
of the last option byte and the walk is pending. That beat always follows the
header beat that sets the pending flag, so the start falls on the same beat as
a start decoded in s1. The walker sees the beat in s1 in its slot whether or
not the beat is valid, which changes only bytes past the options. The station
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
reply queue. It takes a segment two cycles after its verdict when all of
these hold:

* the frame passed every check up to the match (station MAC and IP, IP and TCP
  checksums, no fragment, a well-formed TCP header) and matched no session
  that is not CLOSED, so ``rxp_err_unmatched`` is raised for it,
* the segment has no RST flag,
* its source MAC has bit 0 of its first byte clear, and its source IP is not
  0.0.0.0, 255.255.255.255 or in 224.0.0.0/4,
* the queue holds fewer than two RSTs, or its head is done with ``commit``
  in the same cycle.

A segment that finds the queue full is only counted. The head is offered to
bk_sch and stays until its done event with ``commit`` high, so a RST that a
retransmission aborts is offered again. The queue is built of three entries
with read and write pointers. A new RST goes to the entry at the write
pointer, which is free even when the head leaves in the same cycle, so the
done event reaches only the pointers and the count. Two segments back to back are both
answered, because the second is taken while the first is on the line. The
source MAC and source IP are copied
into holding registers when the TCP header starts, because the next frame's
Ethernet and IP fields can overwrite the parser's own registers before the
verdict, while its TCP fields cannot. The TCP header's last fields can
arrive with the last beat, so SEG.LEN is summed from the payload length and
the SYN and FIN flags in the cycle after the verdict, and SEG.SEQ + SEG.LEN is
added in the next, when the queue takes the segment. The next frame's TCP
fields land five cycles after the verdict at the earliest.

The logic added for these RSTs was timed by synthesis of each unit alone
(``make synth-units``, core runs at the slow corner). bk_tx meets the clock
with 2.3 ps to spare, on the final add of the TCP checksum. bk_sch misses by
0.1 ps on ``sch_dec_stale_s5``, whose logic the RSTs leave as it was. The same
run on bk_sch before the RSTs gave 4.8 ps to spare on that endpoint, and two
earlier versions of the RST logic gave -10.1 ps and +54.4 ps.

bk_rxp with its three-cycle path to bk_trx meets the clock in both runs of
its unit synthesis at the slow corner: 0.7 ps to spare between registers,
on the option walker's decode, and 63.6 ps with the ports timed, where the
worst path runs from ``sch_rxp_rst_done`` to the RST head register. The
outputs have 311.2 ps to spare.

The receive ring holds 32 KiB (4,096 words of 64 bits, one word always kept
free), so that a second 9,000-byte segment is taken while bk_vrx still drains
the first. Ring pointers are 15-bit byte addresses (``BK_RING_PTR_W``). The
descriptor FIFO holds 128 entries of 145 bits. bk_trx hands every segment to
bk_vrx and waits for it, so while bk_vrx copies a 9,000-byte segment (1,125
cycles) every frame behind it waits in the FIFO, and the line can deliver 73
minimum-size frames in that time. With 16 entries a segment inside the
advertised window was dropped as RX_RING_FULL after a 3,168-byte segment,
because the pure ACKs and small segments of two other sessions arrived during
its copy.

bk_trx copies ``sch_snd_max`` and ``con_mss`` into registers a cycle late, so
a segment is judged against snd_max as it was a cycle before its session is
read, long before any ACK of a new commit can arrive. A clear resets the
session's state a cycle after ``con_clear_valid``, while ``trx_rcv_nxt``
already reads 0 and ``trx_ack_pend`` drops in the cycle after the clear, as
before. The delayed-ACK deadline and its compare both take the time two cycles
late, so the timer fires as before.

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
for a clear on ``sch_con_busy``), and the write-back checks the same inputs
again, because an order can enter stage 1 of bk_ing's check between the two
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
flop. The sender IP of an ARP frame is compared with every session's remote
address in the cycle after the frame is registered, and the next hops follow
it one cycle later than before. The timers compare and arm with the clock of
two cycles before, which is the same clock for both, so no deadline moves.
The clock and the duration's low half are summed one stage ahead of the
keepalive term, and every later sum of the arm is taken in 12-bit pieces, so
an arm writes its deadline six cycles after the write-back that asked for it.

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
* an empty segment, or one of a session marked bad, frees its ring space two
  cycles after the handshake instead of one. Its ring read, already started,
  is cancelled before its first word is tagged.

A clear of the segment's session in the handshake cycle acts as a clear
before the segment, and one in the next cycle drops the segment, as a clear
while it runs does. The ready to bk_trx comes from flops and bk_vrx still
takes one segment at a time.

The response output is a two-entry buffer. The arbiter writes the entry that
is free at the start of the cycle, and the port shows the entry at a
registered read pointer, so ``m_rsp_tready`` reaches only the two valid flags
and the read pointer. A beat reaches the port in the cycle after the arbiter
picks it, as before, and one beat leaves every cycle.

bk_mac
~~~~~~

See the paragraph on bk_mac under the receive path. An RX FIFO overflow at a
frame's last beat loses that frame without a status.

The transmit FIFO holds 8 beats (``BK_MAC_TX_FIFO_DEPTH``), the fewest that
keep the line full across the crossing. In a long frame the core writes
faster than the line reads (575 MHz against 390.625 MHz), so the FIFO runs
full and every beat that leaves must be replaced before the reader runs out.
The replacement takes one round trip of the Gray pointers:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step, from the MAC edge that moves the read pointer
     - Edges
   * - read pointer through the two synchronizer flops in the core domain,
       then the registered full flag, then the write
     - 4 core, the first within one core cycle
   * - write pointer through the two synchronizer flops in the MAC domain,
       then the seen register, then the read of the new beat
     - 4 MAC, the first within one MAC cycle of the write

Four core edges are at most 6.96 ns, which ends inside the third MAC cycle
after the read, so the new beat is read at most 6 MAC cycles after the one it
replaces. A synchronizer whose first flop samples a changing bit can resolve
to the old value, so each crossing can take one edge more. The write then
lands at most 8.70 ns after the read, inside the fourth MAC cycle, and the new
beat is read at most 8 MAC cycles after the old one. The reader takes a beat
every MAC cycle, so the FIFO must hold as many beats as the round trip has MAC
cycles, and a Gray pointer must wrap at a power of two. Both give 8. The
receive FIFO keeps 16 entries, because the core empties it faster than the
line fills it and its depth sets no latency.

bk_mac starts a frame (its start character) only once the MAC side sees the
frame's second beat or its last one. The FIFO keeps the entry behind its head
in a second prefetch register, so the engine sees the second beat's last and
abort flags in the same cycle as the head. A frame whose visible last beat
carries the abort flag (a one-beat frame, or a frame cut after its first beat)
is dropped whole: the engine pops its beats without sending a character, and
the line stays idle. A frame cut after its second beat or later has already
started and ends with a poisoned FCS, padded to 60 bytes. Normal frames start
in the same cycle as before, because the engine already waited for two beats.
An underrun still needs a frame on the line, so MAC_TX_UNDERRUN and the bound
checker's claim that it never happens at the stated clocks are unchanged.

The write side takes a frame's first beat (the first beat after a last beat,
or the first after a reset or flush) only while it counts at most 5 beats in
the FIFO (``BK_MAC_TX_START_MAX``). Every other beat may fill all 8 entries,
so a long frame still keeps the line full. ``mac_tx_ready`` stays a
registered flag: the flop takes the full test of the next pointer values
inside a frame and the test against 5 between frames, and bk_tx already holds
a beat while the flag is low.

Every frame that bk_tx builds has at least 6 beats (an ARP frame of 42
bytes). The 5 beats that a first beat may find ahead of it are therefore the
tail of one frame that has already been read from, and so already started on
the line. Ahead of an abort lie at most that tail and the cut frame's own
beats, two frames in all. Without the rule the FIFO could hold the last beat
of a 6-beat frame, a whole ARP frame and the first beat of a pure ACK that is
then cut after its second beat, so the resend waited for three frames and
started at R + 77.72 ns, 108.83 ns after the third duplicate ACK. With the
rule the ACK's first beat is written only once the ARP frame is on the line,
so one padded frame (11 MAC cycles, 28.16 ns) drops out of that placement,
which then frees the line at R + 49.56 ns. That is before the resend's own
first beat has crossed, so the resend starts as on an idle line, 86.47 ns
after the third duplicate ACK.

The rule costs no line time between back-to-back frames at the 6-cycle loop
of the table above. A first beat waits for the read that brings the count to
5 and is then read at most 6 MAC cycles after that read, and the frame's
second beat, written one core cycle later, at most 7. The engine starts the
next frame 3 MAC cycles after a frame's last beat, popped or padded (two gap
cycles, then the start character). The table gives the cycle, counted from the pop of
beat 0 of a frame of N beats in cycle 0, in which the next frame's second
beat is first seen and in which its start character is due:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Frame ahead
     - Read that leaves 5 beats
     - Next frame's second beat seen
     - Start due
   * - 6 beats or fewer
     - none or 0
     - 7 at the latest
     - 10 (padded to 8 beats)
   * - 7 beats
     - 1
     - 8
     - 10 (padded to 8 beats)
   * - N of 8 or more
     - N - 6
     - N + 1
     - N + 2

Short frames (a 64-byte frame is 8 beats) and long frames alike leave at
least one MAC cycle to spare, so the line idles between back-to-back frames
exactly as long as without the rule. The order frames of ``measure-line``
(1,466 bytes, 184 beats) are the last row. Only when both crossings take
their extra edge (8 MAC cycles) does the start behind a frame of 8 beats or
more slip by one MAC cycle.

With 8 beats the FIFO holds at most 20.48 ns of line ahead of an abort,
against 40.96 ns with the 16 entries it had before. Synthesis of bk_mac alone
(``make synth-units``, slow corner) meets both clocks. Between registers
``clk`` has 319.3 ps to spare and ``mac_clk`` 594.3 ps. With the ports timed
``clk`` has 75.9 ps, on the path from ``tx_mac_valid`` to the FIFO's entries,
and ``mac_clk`` 650.0 ps. The FIFO's write enable takes a second copy of the
ready flag with the skipped tail of a flushed frame already folded in, so
``tx_mac_valid`` meets one gate before the entry decode. With the ready flag
and the skip term combined there, the same path missed by 29.8 ps.

Each FIFO registers its full flag from the next values of both pointers, so
``mac_tx_ready`` comes from two flops and bk_tx's output stage no longer sits
behind the pointer subtraction. The flag is the same in every cycle as one
taken from the registered pointers, so no latency changes. In the ``ports``
run of bk_mac (``make synth-units``) the slack at ``mac_tx_ready`` went from
+258.8 ps to +396.9 ps.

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
the drain. Beat 6, which holds the TCP checksum and the first payload bytes,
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
the end of the drain. bk_sch grants it only when all of these hold in the
cycle of the request:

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
This is D for the timer, the cycle of a flush command, and the cycle after the
``ing_bat_valid`` of a flush message or of an order that fills the MSS, does
not fit it or reaches the order-count limit, if that is earlier than D. An
order whose ``ing_bat_valid`` is high before the latch cycle is in the batch,
including the order that fills the MSS or reaches the limit. The exception is
an order that does not fit the MSS, which closes the batch without itself and
opens the next one. An order that is high in the latch cycle or later goes
into the next batch. These are the rules of the normal close as well. A timer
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
beat 1 to bk_mac                   bk_tx    D+11           ``tx_mac_valid``
beats 2 to 5 to bk_mac             bk_tx    D+12 to D+15   ``tx_mac_valid``
beat 6 to bk_mac                   bk_tx    D+17 to D+18   ``tx_mac_valid``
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
would not let beat 6 leave any earlier. The TCP checksum is ready in D+13,
the cycle before the payload slot takes the frame over with beat 5.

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
and takes the partition route. The grant is withdrawn like any other when a
retransmission is waiting in the grant cycle, or when a done, an init or a
clear of the session, or a move of its una, falls in it.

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
poisoned FCS, and no read is issued. bk_mac drops the frame without sending
it, because it has not started a frame that holds only beat 0. The frame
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

From the deadline to the start character, an early frame takes 11 core cycles
to beat 1 at bk_mac, plus up to one cycle for the phase of the deadline within
D. bk_mac starts the frame on beat 1, because beat 0 is already in its FIFO, so
its side is one core cycle shorter than the 4.69 to 5.67 MAC cycles that
``make test-mac`` counts from a first beat with the second one behind it, which
leaves 10.3 to 12.8 ns. This comes to 29.5 to 33.5 ns, against 32.8 to 36.8 ns
for the same batch sent through the partition route, a gain of 2 core cycles. The
top-level tests early-emit-after-latch and early-emit-mss measured 23.6 to
34.2 ns over 117 batches on seed 1 (``make test-top``). The
early frame holds bk_tx from D-L+1 to its end, about 14 cycles longer than the
same frame sent through the partition route would.

The logic added for early emission was timed by synthesis of each unit alone
(``make synth-units``, core runs at the slow corner). bk_tx meets the clock
with 42.7 ps to spare, bk_bat with 21.6 ps and bk_sch, with the reply RSTs
merged in as well, with 0.8 ps on the pick into ``sch_tx_seq``. To get there,
bk_sch moves rd from a sum registered in D+1 rather than adding the length into
rd directly, and leaves a waiting retransmission to withdraw the grant rather
than refuse the request. Neither changes a step of the cycle table.
