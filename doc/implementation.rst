Implementation
==============

Balchik-TOE is synthesized for the ASAP7 PDK at the slow corner (RVT cells,
SS, 0.63 V, 100 C) with the core clock ``clk`` at 1,739 ps and the 25GMII
clock ``mac_clk`` at 2,560 ps. Every RAM sits behind ``bk_ram_1p`` or
``bk_ram_1w1r``. In synthesis (``SYNTHESIS`` defined) an array of more than
4,096 bits is built from the PDK's memory macros, and a smaller one from
flip-flops. Simulation always uses the behavioral model in the wrapper. The
tools that run each step are listed in ``tools/README.rst``.

Memory mapping
--------------

The one-port arrays use the fakeram macros and the one-write one-read arrays
use the fakeregfile macros. For each array the wrapper picks the macro whose
tiling covers it in the least placed area, where every macro is counted with a
2 um halo on each side. Macros are tiled in width, and stacked in depth with a
read multiplexer that a registered row number drives. An instance can ask for
the depth of its macros instead (``MACRO_DEPTH``). bk_rtx asks for 2,048
words, because the halos of 160 small macros would set its die.

====== =================== ======== ================ ================== =====
Unit   Instance            Type     Words x bits     Macro              Count
====== =================== ======== ================ ================== =====
bk_thr u_bucket_ram        one-port 16,384 x 170     fakeram7_2048x39   40
bk_ing u_user_table        one-port 16,384 x 11      fakeram_512x8      64
bk_ing u_stage_data        1w1r     128 x 256        fakeregfile_128x64 4
bk_ing u_stage_time        1w1r     128 x 64         fakeregfile_128x64 1
bk_rtx g_lane[0..3].u_lane one-port 4 x (8,192 x 64) fakeram7_2048x39   32
bk_rtx u_side              one-port 8,192 x 16       fakeram7_2048x39   4
bk_rxp u_ring              1w1r     4,096 x 64       fakeregfile_128x64 32
bk_rxp u_desc              1w1r     128 x 145        fakeregfile_128x64 3
bk_vrx u_partial_ram       one-port 512 x 256        fakeram7_256x256   2
bk_vrx u_beat_ram          1w1r     16 x 305         fakeregfile_32x46  7
bk_csr u_counter_ram       1w1r     1,024 x 32       fakeregfile_128x64 8
====== =================== ======== ================ ================== =====

``u_stage_meta`` of bk_ing (128 x 29) and the other small arrays are built
from flip-flops. The design holds 197 macros.

No register file is deeper than 128 words, so the 1,024 x 32 counters and the
4,096 x 64 receive ring are stacks of 8 and 32 fakeregfile_128x64 with a read
multiplexer. One-port macros cannot serve these arrays, because bk_csr and
bk_rxp write and read them in the same clock. The counters use 32 of the 64
bits of each register file, which still takes less area than 32
fakeregfile_32x46.

One-port wrapper
~~~~~~~~~~~~~~~~

The macros drive their read port on a write (with the old word) and leave it
unknown while ``ce_in`` is low, unlike the wrapper, whose read data changes
only in the clock after an enabled read. The wrapper therefore registers a read
flag and the row number, and a hold register keeps the last word read. The read
data is the macro output in the clock after a read and the hold register
otherwise.

One-write one-read wrapper
~~~~~~~~~~~~~~~~~~~~~~~~~~

A write is buffered for one clock before it reaches the register files. A read
of the address that the register files take in the same clock is answered from
a register that holds the committed word, so the wrapper returns the old word
on a read of the address being written without relying on what a register file
reads in a collision. The write mask is driven to all ones on the used bits,
and the read data is held between reads as in the one-port wrapper.

PDK caveats
~~~~~~~~~~~

* The Liberty files of the macros have one corner (0.7 V, 25 C), which is used
  at both corners.
* The Liberty files give no function for ``wen_in``, ``ren_in`` and
  ``wmask_in`` of the register files. They are taken as active high.
* The PDK's Verilog models of the fakeregfile macros have the one-port pins
  ``addr_in``, ``we_in`` and ``wd_in``, unlike their LEF and Liberty views. The
  fakeram models OR the write data into the old word. A simulation of the
  netlist therefore needs models of its own for the macros (see Macro models).

Macro models
~~~~~~~~~~~~

``dv/gate`` holds simulation models of the macros, written from the pin lists
of their LEF and Liberty views, for every size in the wrappers' tables. They
behave as the wrappers expect and are as pessimistic as the macros allow, so
that a netlist which relies on a value the macro does not give shows unknown
data in a four-state simulator:

=============================== ============================= ==============================
Case                            fakeram (one port)            fakeregfile (one write, one
                                                              read)
=============================== ============================= ==============================
Enabled read                    word on ``rd_out`` after the  word on ``rdata_out`` after
                                clock                         the clock
Write                           word written, ``rd_out``      bits under ``wmask_in``
                                gives the old word            written
Read port disabled              ``rd_out`` unknown            ``rdata_out`` unknown
Read of the word written at the not possible                  ``rdata_out`` unknown
same edge
Enable or address unknown       read data unknown, and the    the words that the write can
                                words that the write can      reach unknown
                                reach unknown
=============================== ============================= ==============================

The register file model compares the two addresses at the read clock, so it
assumes that both ports share one clock, as every instance does. The models
start with every word unknown, as the RAMs start in the RTL.

Constraints
-----------

``syn/bk_toe.sdc`` times the top and every unit alone. Ports that a unit lacks
are skipped.

========================== ===============================================
Item                       Value
========================== ===============================================
``clk``                    1,739 ps
``mac_clk``                2,560 ps
Clock uncertainty          50 ps setup, 10 ps hold
Top-level ports            60 percent of the period outside, changes
                           from 50 ps after the edge
Ports between units        outputs by 30 percent of the period, 10
                           percent for the wire, inputs at 40 percent,
                           changes from 50 ps after the edge
25GMII ports               50 percent of the ``mac_clk`` period outside
Port drive and load        BUFx2_ASAP7_75t_R, 2 fF
Fan-out limit              20
Clock crossings            1,739 ps without clock latency, no hold check
Resets at the top          ``rst_n`` and ``mac_rst_n`` false paths into
                           their synchronizers
Resets of a unit alone     the synchronized release, at 40 percent of its
                           domain's period, timed to every clear pin
========================== ===============================================

The top's own ports (the streams, the register port and the interrupt) give
the logic outside 60 percent of the period each way. A port between two units
follows the registered boundaries that the units are to have. The period is
split so that the two units and the wire between them add up to one period:
a unit output leaves a flop and must be at its port by 30 percent of the
period, the wire takes 10 percent, and a unit input arrives at 40 percent.
A path from an input straight to an output has no time left. Each synthesis
run reports such paths on their own (``in_out`` in its summary,
``slack_through.txt``), and ``make synth-units`` fails when a unit has one.
For hold, every port changes no earlier than 50 ps after the clock edge: an
input may count on that (a minimum input delay of 50 ps), and an output must
hold that long (a minimum output delay of -50 ps), so the two budgets of a
connection between two units meet.

Each unit alone is timed against the edge at its own clock port, and its own
clock tree's latency falls inside its budgets: it delays the output of the
driving unit and the capture of the receiving one. The two budgets therefore
add up whatever the latencies of the two trees, as long as the top brings the
clock to both units' clock ports together. Taking the uncertainties into
account, the receiving unit's clock port may see the edge up to 20 ps after
the driving unit's (the 10 ps by which an output holds longer than an input
expects, and the receiver's own 10 ps of hold uncertainty) and up to 100 ps
before it (the 50 ps of setup uncertainty that each side keeps).

The unit runs recorded under Layout results were made with earlier budgets,
which gave every port 60 percent outside, and then unit inputs 40 percent with
outputs at 40 percent and no wire, except the runs under "Split port budget",
which use the budgets above.

Because every crossing goes through a Gray-coded FIFO or a synchronizer, it
is held to one core period so that a Gray pointer settles before the next
edge of either clock. At the top, each reset port is asynchronous and enters
a synchronizer, so it is a false path. A unit laid out alone gets the
synchronized release of its own domain's reset instead, which drives every
clear pin of the unit. Its reset port therefore gets an input delay like a
unit input, and the layout reports and checks recovery and removal at both
corners. The other domain's reset reaches a unit only through a
synchronizer and is not timed against that domain's clock. The reset paths
are judged in the layout, which buffers the resets.

Running synthesis
-----------------

=================== ============================================================
Target              What it does
=================== ============================================================
make synth          synthesizes ``bk_toe`` into ``build/syn/bk_toe``
make synth-units    synthesizes each unit twice into ``build/syn/units``
make synth-paths    times the netlist of ``make synth`` again and groups every
                    failing endpoint by clock, kind, start unit and end unit
=================== ============================================================

The ``ports`` run of a unit times its ports at the budget above. The ``core``
run leaves the ports untimed. It shows the logic between registers alone,
because when a port path is far out of reach, synthesis aims the whole clock
lower and the logic between registers misses too. Each run writes the
netlist, ``summary.txt`` (one line), ``worst10.txt`` (end, slack and start of
the ten worst paths), ``paths.txt`` (the same paths in full) and
``slack_CLOCK*.txt``. Use ``make -j4`` to run the units in parallel. The slacks
below are those of the synthesized netlist under ideal clocks with wires
estimated by fan-out. The synthesis tool's own layout estimate, by which it
builds, is listed beside them.

Results
-------

The slacks below are those of the synthesized netlist under ideal clocks with
wires estimated by fan-out. The estimate column is the slack of ``clk`` by the
layout estimate of the synthesis tool. Area is in um2 and includes the macros.
A ``none`` means that no path of that kind is timed, and ``-`` that the block
has no such clock. Each figure names the RTL it was measured on.

Full design
~~~~~~~~~~~

``make synth`` on the whole of ``bk_toe``, ports timed:

======================== ====== ====== ====== ======== ====== ======= ====== ======= ======= =========== ========
RTL                      Cells  Flops  Macros Area um2 clk    clk reg clk in clk out mac_clk mac_clk reg Estimate
======================== ====== ====== ====== ======== ====== ======= ====== ======= ======= =========== ========
Before the re-timing     824686 191889 302    384964.1 -802.2 -802.2  -421.0 204.8   -44.3   -44.3       -737
After the re-timing      829785 193124 302    385971.6 -814.8 -814.8  -487.1 252.7   96.9    96.9        -789
Second run               844520 194968 302    387925.7 -661.2 -572.3  -661.2 239.0   96.9    96.9        -661
Third run                860108 196166 318    394464.5 -383.1 -383.1  -223.1 255.0   -80.1   -80.1       -383
Fourth run (a001370)     860838 196407 318    394741.6 -458.8 -458.8  -422.4 280.8   -36.3   -36.3       -459
Fifth run (4346637)      865791 197911 318    395570.2 -518.9 -518.9  -139.1 259.4   388.7   388.7       -438
Sixth run (313999a)      876711 202849 321    398884.9 -153.7 -153.7  -107.3 313.4   455.6   455.6       -22
Seventh run (c5fd93e)    910324 214030 321    404886.1 -254.1 -254.1  271.4  275.9   573.0   573.0       -159
Eighth run (13bda74)     910157 214030 321    404928.7 -169.2 -169.2  229.5  293.2   528.4   528.4       -158
Ninth run (630108a)      934422 215706 321    407836.5 -145.1 -145.1  212.2  256.4   377.9   377.9       -154
Tenth run (f6a8267)      931855 215590 321    407620.1 -170.0 -170.0  259.1  261.0   351.9   351.9       -182
Eleventh run (7d48ced)   935301 215435 321    407932.6 -177.6 -177.6  299.8  292.0   470.1   470.1       -167
Twelfth run (ec7d640)    935966 215553 321    408283.3 -103.1 -103.1  270.4  303.8   469.2   469.2       -165
Thirteenth run (2ffad7b) 945945 217620 321    409607.0 -138.7 -138.7  338.2  302.5   171.9   171.9       -170
Fourteenth run (38b7506) 958542 218119 321    410847.4 -109.0 -109.0  332.2  315.4   2.6     2.6         -182
======================== ====== ====== ====== ======== ====== ======= ====== ======= ======= =========== ========

The fourth to eighth rows are the closing runs, described under "Closing
runs" below. The last two are the RTL with the repairs of the faults found at
the ports, described under "Repaired RTL".

The second row is the design after the re-timing of bk_rtx, bk_sch, bk_con,
bk_rxp, bk_trx and bk_vrx and the top-level test split (commit ``e1a5d53``),
before the counter input registers of bk_csr and the output skid register of
bk_vrx. On it, ``mac_clk`` meets with 96.9 ps to spare at every path group
(1,192.3 ps from its inputs and 1,114.1 ps to its outputs), so the MAC and its
FCS need no change. ``clk`` misses by 814.8 ps between registers and by
487.1 ps from the inputs.

The second run is the merge of main at ``c872c10``, which adds the timing
fixes of bk_csr and bk_vrx, the RTT and segment arithmetic splits of bk_rtx
and bk_trx, the staging frames of bk_ing, bk_sch and bk_tx, and the flush
handshake of bk_mac. Between registers it misses by 572.3 ps, 242.5 ps less
than the run before, and its worst path is now an input, ``s_ord_tkeep`` into
the group sums of bk_ing (-661.2 ps). ``mac_clk`` is unchanged.

The third run is ``make synth`` on commit ``fc40965``, a merge of main that
adds the ingress beat register of bk_ing, the ACK lookup ahead in bk_rtx, the
shared group sum, the timing changes of bk_con, the RST for segments of no
session and the MAC changes of the day. It misses by 383.1 ps, 278.1 ps less
than the second run, and the path from ``s_ord_tkeep`` no longer fails. Its
worst path runs between registers of bk_rtx, from ``rtx_free_una_f2`` to the
free-space compare ``rtx_free_below_f3``. The worst input is now
``s_ord_tvalid`` into ``ing_rdy_q`` (-223.1 ps). ``mac_clk`` misses for the
first time, by 80.1 ps, inside the RX CRC of bk_mac (``u_rx.lane4_q`` to
``u_rx.u_crc.h_s1_q``), and that is the only ``mac_clk`` group. The earlier
abort for a retransmission (commit ``24f76ad``) came after this run and is not
in its netlist.

Because the worst path is far out of reach, synthesis aims the whole clock
lower: at about 1,976 ps in the first run after the re-timing, 2,144 ps in
the second and 2,122 ps in the third, instead of 1,739 ps. Paths that miss by less than the difference
may therefore meet once the worst paths are fixed, while those that miss by
more are too long in the RTL.

Closing runs
~~~~~~~~~~~~

The fourth run is ``make synth`` on commit ``a001370``, the design as it was
before the closing changes. It misses by 458.8 ps, and its latest path is the
venue bucket's time difference in bk_thr (``thr_now_p`` to ``thr_vdt_s6``).
``mac_clk`` misses by 36.3 ps at the 25GMII output of bk_mac.

The fifth run (commit ``4346637``) adds the splits of bk_thr, bk_trx, bk_rxp,
bk_con and bk_tx_hdr, the register slice at the ingress port, the flop-driven
output select of bk_vrx and the receive CRC of bk_mac. ``mac_clk`` now meets
with 388.7 ps to spare, and the worst input path improves from -422.4 ps to
-139.1 ps. The whole clock still misses by 518.9 ps, because the time base
into the deadline compares of bk_bat (-435.3 ps) and the RTTVAR update of
bk_rtx (-518.9 ps) were not changed yet and synthesis aims every path at what
those reach.

The sixth run (commit ``313999a``) adds the two-level pick and registered
inputs of bk_sch, the registered deadline distances of bk_bat, the time base
in 16-bit pieces with registered carries, the pipelined counter RAM of bk_csr,
the split ISS hash and the ARP reply queue of bk_con. It misses by 153.7 ps,
with 661 failing endpoints against 11,669 in the third run, and its estimate
misses by 22 ps (1.3 percent). ``mac_clk`` meets with 455.6 ps to spare.
``make synth-paths`` on it gives these groups:

======= ==== ======== ======== ========= ====== ============================================================
Clock   Kind Start    End      Endpoints Slack  Worst path (start, end)
======= ==== ======== ======== ========= ====== ============================================================
clk     reg  bk_rtx   bk_rtx   132       -153.7 ``u_tmr.rtx_act_ses_t4[2]``, ``u_tmr.rtx_probe_q[28]``
clk     in   port     bk_vrx   195       -107.3 ``m_rsp_tready``, ``m_rsp_tdata[32]``
clk     reg  bk_ing   bk_bat   285       -95.5  ``u_drain.ing_cnt_session[1]``, ``bat_sch_lat_len[9]``
clk     reg  bk_con   bk_con   7         -60.9  ``u_cmd_fifo.rd_q[0]``, ``u_trx_fifo.rd_q[2]``
clk     reg  bk_rxp   bk_rxp   4         -50.8  ``rxp_valid_s1``, ``u_opt.rxp_opt_past_at_q[1]``
clk     reg  bk_sch   bk_sch   18        -50.2  ``sch_closed_q[31][0]``, ``sch_l1_idx_q[1][0]``
clk     reg  bk_con   bk_sch   7         -38.6  ``ctrl_out_q[150]``, ``sch_tx_seq[15]``
clk     reg  bk_trx   bk_trx   4         -31.4  ``u_seg.trx_cw_s4[0]``, ``u_seg.trx_cw_deflate_mss_s5[27]``
clk     reg  bk_bat   bk_sch   5         -22.3  ``bat_sch_erl_session[3]``, ``sch_tx_seq[23]``
clk     reg  bk_csr   bk_csr   3         -9.6   counter RAM ``read_row_q[1]``, ``u_counters.cnt_last_wr_data_q[15]``
clk     reg  bk_ing   bk_sch   1         -6.2   ``ing_sch_stg_session[3]``, ``sch_tx_seq[16]``
======= ==== ======== ======== ========= ====== ============================================================

The worst group is the timer action of bk_rtx, which selects a session's
state by the acting session and writes the probe and retry state in the same
cycle. That state is now written from flops a cycle after the action, while
the rewind still leaves in the action's cycle (see "Timer action and long adds
of bk_rtx" below).
The input path from ``m_rsp_tready`` now ends at the output register's load
of bk_vrx, and the bk_ing to bk_bat group at the latched length of an early
frame. The batch timers' clock step was widened from 8 to 16 bits after this
run (commit ``14cbffa``), which was timed only in the unit test, not by
synthesis.

The seventh run is ``make synth`` on commit ``c5fd93e``, the first release
candidate, whose RTL and constraints are those of the merge ``9ca5edd``. It
holds the changes kept in the sections below. It misses by 254.1 ps, all of it
between registers, and its inputs and outputs meet by 271.4 ps and 275.9 ps.
``mac_clk`` meets with 573.0 ps to spare, 1,144.5 ps from its inputs and
1,114.1 ps to its outputs. The netlist has 33,613 cells and 11,181 flops more
than the sixth run. The estimate of the synthesis tool misses by 159 ps (9.2
percent of the period). Its latest path is the response output of bk_vrx, from
the read pointer of the two-entry buffer (``u_vrx.out_rd_q``) to
``m_rsp_tuser``, where the estimate counts the clock tree ahead of the pointer
and a buffer at the port. Timed with ideal clocks, that output meets. The run
took 21 minutes on two threads.

``make synth-paths`` on the seventh run finds 6,963 failing endpoints of
``clk`` and none of ``mac_clk``. Every group runs between registers:

======= ==== ======== ======== ========= ====== ============================================================
Clock   Kind Start    End      Endpoints Slack  Worst path (start, end)
======= ==== ======== ======== ========= ====== ============================================================
clk     reg  bk_sch   bk_sch   2101      -254.1 ``u_done.sch_done_session_d1[1]``, ``u_state.sch_rd_q[27][12]``
clk     reg  bk_con   bk_sch   11        -143.6 ``ctrl_out_q[153]``, ``u_ctrl.sch_ctrl_seq_q[28]``
clk     reg  bk_ing   bk_bat   2888      -139.1 ``u_drain.ing_cnt_session[3]``, ``bat_closed_q[15][31]``
clk     reg  bk_rtx   bk_rtx   1690      -108.5 ``rtx_cmt_session_e[2]``, ``u_tmr.rtx_start_q[29][58]``
clk     reg  bk_ing   bk_sch   24        -102.9 ``ing_sch_stg_session[0]``, ``sch_tx_seq[31]``
clk     reg  bk_thr   bk_thr   9         -97.5  ``thr_res_vtok_s10[32]``, ``u_venue_fin.thr_mid1_y[23]``
clk     reg  bk_con   bk_con   121       -94.7  ``ctrl_quiet_q``, ``u_trx_fifo.head_q[10]``
clk     reg  bk_bat   bk_bat   3         -68.4  ``bat_sch_erl_session[4]``, ``bat_sch_lat_len[13]``
clk     reg  bk_vrx   bk_vrx   31        -65.7  ``ctx_hc_q[0]``, ``msg_buf_q[2][148]``
clk     reg  bk_trx   bk_sch   1         -59.2  ``trx_snd_una_q[45][15]``, ``u_state.sch_rd_q[12][12]``
clk     reg  bk_trx   bk_trx   3         -53.9  ``trx_ackd_session_q[5]``, ``trx_ackd_age_lo_d1[15]``
clk     reg  bk_csr   bk_csr   10        -37.0  ``csr_cnt_session_q[21]``, ``csr_rx_add_old_q[24]``
clk     reg  bk_bat   bk_sch   1         -24.0  ``bat_sch_erl_session[4]``, ``sch_tx_seq[10]``
clk     reg  bk_ing   bk_ing   70        -20.8  ``u_drain.ing_meta_p2[10]``, ``u_drain.ing_woff_q[1][16]``
======= ==== ======== ======== ========= ====== ============================================================

The listing took 11 minutes. Against the sixth run, the inputs into bk_vrx
and the option walker of bk_rxp no longer fail. The group inside bk_rtx
improves from -153.7 ps to -108.5 ps, and its worst path is now the commit's
session into the start times of the timer instead of the timer action. The
worst group is the done of bk_sch into rd, whose path passes nets of 14 to 25
loads, each driven by a cell of size x1 or x2. It grew from 18 endpoints at
-50.2 ps to 2,101 at -254.1 ps. The groups from bk_con and bk_ing into bk_sch
and from bk_ing into bk_bat miss by more than in the sixth run, and the group
from bk_trx into bk_sch is new.

Seven groups lie inside a unit whose ``core`` run on the same RTL meets
(bk_thr, bk_con, bk_bat, bk_vrx, bk_trx, bk_csr and bk_ing, see "Units
alone"), so that logic misses only in the full build. bk_sch and bk_rtx miss
in their ``core`` runs too, by 42.2 ps and 57.1 ps. The netlist of
``c5fd93e`` does not meet ``clk`` at the slow corner.

The eighth run is ``make synth`` on commit ``13bda74``, the RTL frozen for
the release. It differs from ``c5fd93e`` in bk_vrx alone, where the response
output entry that loads while no source is picked gets its last flag cleared
(commit ``d35e811``). It ran in 10 minutes on four threads, with 5.4 GB at
peak. It misses ``clk`` by 169.2 ps, all of it between registers, and its
inputs and outputs meet by 229.5 ps and 293.2 ps. ``mac_clk`` meets with
528.4 ps to spare, 1,144.2 ps from its inputs and 1,114.1 ps to its outputs.
The netlist has 167 cells fewer than the seventh run, the same flops and
macros, and 42.6 um2 more area. The total negative slack of ``clk`` is
-190,119.6 ps, against -502,514.4 ps in the seventh run. The estimate of the
synthesis tool misses by 158 ps, again at the response output of bk_vrx
(``u_vrx.out_rd_q`` to ``m_rsp_tdest[4]``), which meets with ideal clocks.

``make synth-paths`` on the eighth run took 3 minutes. It finds 5,110 failing
endpoints of ``clk``, against 6,963, and none of ``mac_clk``. Every group runs
between registers:

======= ==== ======== ======== ========= ====== =================================================================
Clock   Kind Start    End      Endpoints Slack  Worst path (start, end)
======= ==== ======== ======== ========= ====== =================================================================
clk     reg  bk_con   bk_sch   7         -169.2 ``ctrl_out_q[151]``, ``u_ctrl.sch_ctrl_seq_q[30]``
clk     reg  bk_rtx   bk_rtx   2124      -153.6 ``rtx_ack_ses_k1[3]``, ``rtx_cmt_una_m2[0]``
clk     reg  bk_sch   bk_sch   657       -122.6 ``u_state.sch_resend_q[59]``, ``u_pick.sch_l1_idx_q[1][1]``
clk     reg  bk_rtx   bk_sch   14        -106.7 ``rtx_active_q[26]``, ``u_pick.sch_l1_idx_q[6][0]``
clk     reg  bk_con   bk_rtx   18        -104.7 ``u_timer.now1_q[35]``, ``u_tmr.rtx_high_eq1_t2[0]``
clk     reg  bk_ing   bk_bat   2057      -78.4  ``u_drain.ing_cnt_session[2]``, ``bat_closed_q[41][11]``
clk     reg  bk_ing   bk_ing   102       -67.1  ``ing_held_s3[3]``, ``ing_resv_q[13][3]``
clk     reg  bk_trx   bk_trx   3         -47.8  ``trx_ackd_session_q[3]``, ``trx_ackd_age_lo_d1[15]``
clk     reg  bk_con   bk_con   66        -45.0  ``ex_session_q[0]``, ``u_cmd_fifo.head_q[0]``
clk     reg  bk_thr   bk_thr   9         -41.5  ``thr_umatch_p[8][1]``, ``u_user_fin.thr_high0_y``
clk     reg  bk_vrx   bk_vrx   32        -37.3  ``skid_head_q[64]``, ``msg_buf_q[6][212]``
clk     reg  bk_csr   bk_csr   6         -34.9  ``u_counters.cnt_fifo_rd_q[0][2]``, ``u_counters.cnt_index_r[4]``
clk     reg  bk_ing   bk_sch   2         -33.8  ``ing_sch_stg_session[0]``, ``sch_tx_seq[20]``
clk     reg  timebase bk_bat   11        -22.6  ``u_clock.tb_low_lo_out_q[0]``, ``bat_asked_q[42]``
clk     reg  bk_tx    bk_tx    2         -8.3   ``tx_head_spec``, ``u_hdr.tx_tcp_csum[15]``
======= ==== ======== ======== ========= ====== =================================================================

The worst group is now the control output of bk_con into the sequence state of
bk_sch, with 7 endpoints at -169.2 ps against 11 at -143.6 ps. The group
inside bk_sch shrinks from 2,101 endpoints at -254.1 ps to 657 at -122.6 ps,
and its worst path now ends at the pick. Its paths from the done into rd, the
worst of the seventh run, still miss, by up to 92.1 ps at 565 endpoints.
bk_rtx gets worse, from 1,690 endpoints at -108.5 ps to 2,124 at -153.6 ps,
with its worst path from the session of an ACK into the commit's
``rtx_cmt_una_m2``. The groups from bk_rtx into bk_sch, from bk_con into
bk_rtx, from the time base into bk_bat and inside bk_tx are new, and those
inside bk_bat and from bk_bat and bk_trx into bk_sch are gone. The RTL of the
other eleven units is that of the seventh run, so these shifts come from
synthesis and not from a change in those units. The two runs also differ in
their thread count (four against two), and these runs do not show which
difference moved the groups. The netlist of ``13bda74`` does not meet ``clk``
at the slow corner.

Seventh run in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of the seventh run was run in the simulator as described in the
verification document, section "Synthesized netlist", with the ``ports``
netlists of bk_mac and bk_vrx from ``make synth-units`` on the same commit.
``measure-latency-on`` and ``resets`` ran in one call through
``GATE_TEST_NAMES``. These runs check function and reset, not timing:

====================================== ================================ =========
Run                                    Result                           Wall time
====================================== ================================ =========
make gate-reset                        fails, ``m_rsp_tlast`` unknown   133 s
                                       2 core cycles after reset, the
                                       other 9 outputs known
make gate-reset GATE_BLOCK=bk_mac      passes, 10 of 10 outputs known   2 s
make gate-unit GATE_BLOCK=bk_vrx       passes, 61,413 checks passed,    64 s
                                       0 failed
make gate-test, build                  built, 7.0 GB at peak            466 s
make gate-test, ``first``              passes, 262,883 core cycles      1,028 s
                                       (457 us)
make gate-test, ``measure-latency-on`` passes, worst 26.41 ns as on the 670 s for
                                       RTL, 147,122 core cycles         both, side
make gate-test, ``resets``             passes, 141,171 core cycles      by side
====================================== ================================ =========

``m_rsp_tlast`` is unknown while ``m_rsp_tvalid`` is low. The two-entry
output buffer of bk_vrx (``1bbaa4a``) loads a free entry in every cycle,
whether or not a source is picked. With no source valid the arbiter's pick
stays at the venue stream, whose last flag is read from the beat RAM, and the
RAM's read data is unknown until the first read. The reset testbench, run by
hand on the RTL of the same commit with the wrappers' own RAM models, gives
the same result, so the netlist is not at fault. The stream protocol ignores TLAST
while TVALID is low, but the check counts ``m_rsp_tlast`` among the control
outputs, and it passed on the netlist of ``a001370``. The RTL of ``c5fd93e`` was
not changed for this, so ``make gate-reset`` fails on it. Loading an entry only
when a beat is written into it (``out_fire``) would give a known flag after
reset, and needs a new synthesis run.

Eighth run in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

The release clears the entry's last flag instead (commit ``d35e811``). An
entry that loads while the arbiter picks no source (``arb_any`` low) takes a
last flag of zero, so ``m_rsp_tlast`` no longer follows the beat RAM's unknown
read data, and every other field still loads as before. This is the only
change of the RTL after ``c5fd93e``. The netlist of the eighth run and the
``ports`` netlist of bk_vrx on ``13bda74`` were run in the simulator as for
the seventh run:

====================================== ================================ =========
Run                                    Result                           Wall time
====================================== ================================ =========
make gate-reset                        passes, 10 of 10 outputs known   34 s
                                       for 1,200 core cycles after
                                       reset, ``m_rsp_tlast`` included
make gate-unit GATE_BLOCK=bk_vrx       passes, 61,413 checks passed,    30 s
                                       0 failed
make gate-test, build                  built, 7.2 GB at peak            163 s
make gate-test, ``first``              passes, 262,883 core cycles      1,086 s
                                       (457 us)
make gate-test, ``measure-latency-on`` passes, worst 26.41 ns as on the 542 s for
                                       RTL, 147,122 core cycles         both, side
make gate-test, ``resets``             passes, 141,171 core cycles      by side
====================================== ================================ =========

``make gate-reset``, which failed on the netlist of ``c5fd93e``, passes on
that of ``13bda74``. The other runs above give the same figures as on the
seventh netlist. The build ran on two compile jobs.

Timer action and long adds of bk_rtx
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timer action of bk_rtx registers its checked code, its session decoded
to one flop per session, the backoff, the next retry count and the time of the
act step, and writes the session's timer state from those flops a cycle
later. The rewind, the give-up and the expiry count still leave from the act
step, so the deadline-to-rewind step keeps its 4 to 7 cycles. The hazards
were checked as follows:

* A second deadline of the same session cannot act in the cycle of the write,
  because the write counts as a touch and drops the scan that read the old
  state. The session is scanned again four cycles later.
* An ACK, commit, sample, open or clear of the session in the cycle of the
  write is applied after the action, as it was when the action wrote a cycle
  earlier. A commit in that cycle sees the mode that the action writes, and a
  start time written by an event wins over the action's.
* ``rtx_sch_probe`` rises and falls one cycle later. ``make test-rtx`` allows
  the probe eight cycles after its deadline, and ``keepalive`` and
  ``zero-window`` pass unchanged.

The long adds of bk_rtx are taken apart so that no carry chain longer than
16 bits is left in a cycle:

* The timer scan reads the start times one cycle ahead, registers the lower
  word's difference as a lower half and two upper halves (one for each
  borrow), and keeps only whether the upper word differs by zero or one. The
  session touches that the earlier read needs are kept one cycle longer.
* The RTT sample decides its saturation from a 32-bit compare in its first
  stage, reads RTTVAR a stage early and takes its quarter off in halves, and
  adds the upper halves of the SRTT, RTTVAR and RTO sums a stage after the
  lower ones. The estimate is written eight cycles after the ACK instead of
  six.
* The free-space compare keeps the borrow of each lower half and the signs of
  both upper halves, and orders two reads below una by their own difference.
* The commit reads una and snd_max, and the write path the running sum, a
  stage ahead with the writes of that cycle forwarded. The write sums take
  their words' carries above bit 15 apart and join them in the fold.

``make synth-units`` runs of bk_rtx before (``726ae09``) and after:

====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
bk_rtx core  726ae09 164456 34253 119130.2 -67.8  -67.8   none   none    +15
bk_rtx ports 726ae09 165813 34253 119402.5 -305.1 -234.9  -305.1 281.1   -68
bk_rtx core  69d26e2 169527 35613 119935.7 -18.5  -18.5   none   none    +44
bk_rtx ports 69d26e2 171486 35613 120246.1 -302.6 -176.1  -302.6 247.9   -75
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========

Between registers bk_rtx misses by 18.5 ps at three endpoints, all of them
the una select of the free-space event (``rtx_ack_ses_k1`` to
``rtx_free_una_f2``, -18.5 ps), which the changes above did not touch. None of
the ten worst paths is in the timer any more. Taking the ACK's una for that
select from the ACK's own registers cut that path, but the run then missed by
64.2 ps in the read sums of ``bk_rtx_rd`` (``u_side`` read data to
``rtx_wide_s7``). With the sample's session decoded a stage ahead as well it
missed by 80.9 ps, in the row sum ``rtx_part_a_s5``. Neither change was
kept. These read sums follow the RAM read in the same cycle, their slack
moves by about 80 ps from run to run with unrelated changes, and the estimate
of the synthesis tool rates them as met.

With its ports timed, the worst paths of bk_rtx are inputs at the budget of a
top-level port: the write data into the word sums (``ing_rtx_wr_data`` to
``rtx_wr_word_sum_w1``, -302.6 ps), the time into the scan subtract
(``time_clock_ns`` to ``rtx_low_lo_t2``) and ``con_init_session`` into the
initial RTO. In the full design these come from registers of bk_ing, the time
base and bk_con. Between registers the ``ports`` run misses by 176.1 ps, at
the running-sum write (``rtx_wr_run_w3`` to ``rtx_run_q``), under the aim
that the input paths lower. The full design was not synthesized with these
changes.

Receive state alone
~~~~~~~~~~~~~~~~~~~

The sixth run misses in bk_trx only at the deflated cwnd of a partial ACK,
cwnd - acked + MSS summed in one cycle. Timed alone on commit ``726ae09``,
bk_trx meets between registers but misses with its ports timed, by 19.0 ps
at the same sum and by up to 189.9 ps from its inputs: ``con_mss`` into the
initial window, ``cfg_ses_delack_ns`` and ``time_clock_ns`` into the
delayed-ACK deadlines and their compare, ``sch_snd_max`` into the difference
taken with the session read, ``con_clear_valid`` and ``con_clear_session``
into the session state, and the segment's flags and length into its span.
These changes close it, and no cycle is added on the resend request:

* The deflated window is the split difference of cwnd + MSS, which is ready a
  stage earlier. The acked bytes' sums into the slow-start cwnd and the byte
  count, and the congestion-avoidance subtract, are split in the same way.
  The differences taken with the session read split at bit 10 instead of 16.
* ``sch_snd_max`` and ``con_mss`` are copied into registers a cycle late. The
  span is summed from the held segment fields, and its sign is a flag.
* The delayed-ACK deadline and its compare both take the time two cycles
  late, and the next group's deadlines are selected a cycle ahead.
* A clear resets the session state a cycle later, the timeout drop is
  registered, and the resend request and the timeout flag start at short
  paths.
* The carried-ACK compare takes the age in two halves over two cycles.

``make synth-units`` runs of bk_trx (slack in ps), before and after, the
later ones with the count of owed duplicate ACKs:

====== ======= ===== ====== ===== ======== ====== ======= ====== ======= ========
Block  RTL     Run   Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ======= ===== ====== ===== ======== ====== ======= ====== ======= ========
bk_trx 726ae09 core  103982 25390 16997.3  60.9   60.9    none   none    +25
bk_trx 726ae09 ports 105129 25390 17100.0  -189.9 -19.0   -189.9 303.1   +1
bk_trx f27fba8 core  112831 29404 18672.5  34.0   34.0    none   none    +4
bk_trx f27fba8 ports 113131 29404 18697.8  37.8   37.8    139.9  291.5   +4
====== ======= ===== ====== ===== ======== ====== ======= ====== ======= ========

After the change the worst path between registers is the upper part of
SEG.SEQ - SND.WL1 in the core run (``trx_seg_seq_q`` to
``u_seg.trx_seq_wl1_s3``, +34.0 ps) and the recovery window in the ports run
(``u_seg.trx_mss_s4`` to ``u_seg.trx_cw_enter_s5``, +37.8 ps). The worst
input is ``con_init_valid`` into the registered timeout drop (+139.9 ps). The
4,014
flops more are mostly the copies of snd_max and the MSS (2,944) and the owed
counts (512). Runs between these, with other splits, moved single paths by
20 to 40 ps, so the margin of about 35 ps is that of one run. The full design
was not synthesized with these changes.

Segment end and carried-ACK age
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On main at ``8a0b23d`` bk_trx missed between registers at the upper half of
the segment's end offset (``trx_seg_seq_q`` to ``u_seg.trx_end_high_s3``),
which summed SEG.SEQ, the span's sign and the lower half's carry and took
rcv_nxt off in one cycle. The carried-ACK age (``trx_ackd_session_q`` to
``trx_ackd_age_lo_d1``) came next, because the binary select of the held
stamp among 64 sessions took half the cycle. Four changes close both, and
none of them moves a cycle at the ports:

* The upper half of the segment end is formed with the session read for
  both carries of the lower half, so the compare stage selects one and
  subtracts rcv_nxt.
* The carried ACK's session is decoded into a one-hot register as it is
  taken, and the held stamp is an AND-OR of the 64 stamps.
* The new rcv_nxt adds the delivered bytes to its lower half only. The carry
  picks the upper half or its increment, which is formed a stage earlier.
* The delayed-ACK deadline adds DELACK to the lower 24 bits of the stamp and
  carries into the upper byte where the deadline is chosen.

The last two came up in the first run after the others, at +26.5 ps (core)
and -44.4 ps (ports) at rcv_nxt and +17.3 ps (core) at the deadline sum.
``make synth-units SYNTH_UNITS=bk_trx`` gives these slacks in ps:

====== ======= ===== ====== ===== ======== ====== ======= ====== ======= ========
Block  RTL     Run   Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ======= ===== ====== ===== ======== ====== ======= ====== ======= ========
bk_trx 8a0b23d core  113508 29535 18756.2  -39.1  -39.1   none   none    +19
bk_trx 8a0b23d ports 113872 29535 18906.3  -84.8  -84.8   481.7  256.8   -46
bk_trx 6667a5e core  113602 29646 18790.5  34.9   34.9    none   none    +15
bk_trx 6667a5e ports 114143 29646 18918.7  49.3   49.3    357.6  246.2   -43
====== ======= ===== ====== ===== ======== ====== ======= ====== ======= ========

After the change the worst path of the ``core`` run is the initial window
(``trx_init_session_s1`` to ``trx_init_cwnd_s2``) and that of the ``ports``
run the recovery window (``u_seg.trx_mss_s4`` to ``u_seg.trx_cw_enter_s5``).
The estimate of the ``ports`` runs misses on both commits at the same
output path, from ``trx_clear_mask_d1`` to ``trx_rcv_nxt``, which the change
does not touch. The worst input moved from ``con_clear_session`` (+481.7 ps) to
``rxp_trx_valid`` into ``trx_kill_q`` (+357.6 ps), a path that the change
does not touch. The full design was not synthesized with these changes.

Registered inputs of bk_rtx
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The input paths of bk_rtx that ran into the port budget now start at
registers inside the unit, and no cycle is added on any path of the cycle
tables in the design description:

* The write is registered at the port every cycle, without its valid, and its
  sums start from those flops. Stage w1 sums the first one, two, three and
  four words, with the high and the low bytes of each 16-bit half apart so
  that no carry chain is longer than 12 bits. Stage w2 picks the part ahead
  of lane 0 and the whole write by count, joins the bytes and folds the
  result. The fold adds only the low four bits and increments the upper
  twelve by their carry. The prefix and running sums are written in w3 as
  before, so the prefix RAM keeps its slot against the reads.
* The timer registers ``time_clock_ns`` and ``cfg_data_retries``. Every start
  time, deadline compare and RTT sample takes the registered clock, so all of
  them lag by the same cycle and no deadline moves.
* Each session's RTO range is compared with the initial RTO a cycle ahead (the
  range compare in 16-bit halves), and an open writes its session from its
  own floor, ceiling or the constant, without a select by ``con_init_session``.
* The segment read registers its request every cycle and selects the
  partition base and size from the registered session in s1. The lap step
  selects the partition size from the ACK's session a stage ahead.
* The free-space event marks an ACK of its session in the cycle of the una
  select and takes the ACK's una from the ACK's own registers in f2.

A setting (``cfg_data_retries``, ``cfg_ses_min_rto_ns``,
``cfg_ses_max_rto_ns``, ``cfg_ses_part_size``) changed in the cycle before a
session open or an ACK is seen one cycle late.

``make synth-units`` runs of bk_rtx before (``69d26e2``) and after:

====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
bk_rtx core  69d26e2 169527 35613 119935.7 -18.5  -18.5   none   none    +44
bk_rtx ports 69d26e2 171486 35613 120246.1 -302.6 -176.1  -302.6 247.9   -75
bk_rtx core  65e40fa 172798 35948 120340.2 -57.1  -57.1   none   none    +6
bk_rtx ports 65e40fa 174280 35948 120474.4 -148.6 -110.8  -148.6 278.2   -67
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========

Neither run meets. Between registers the worst paths are the row sums of
``bk_rtx_rd`` that follow the lane RAM read in the same cycle
(``rtx_part_e_s6``, -57.1 ps, and ``rtx_part_a_s5``), which were not changed.
In the run before the last three changes (the registered retry limit, the
split range compare and the lap step's size select) they met, and the write
sums missed by 14.3 ps. The una select of the free-space event and the write sums
are no longer among the ten worst paths.

``make synth-inputs SYNTH_BLOCK=bk_rtx`` gives the worst path of each input
bus in the ``ports`` run. The buses that still miss are these:

====================== ======= =============================================
Input bus              Slack   End of the worst path
====================== ======= =============================================
``con_clear_session``  -148.6  ``rtx_cmt_max_m2``, the commit's read ahead
``con_init_session``   -134.8  ``rtx_cmt_una_m2``, the commit's read ahead
``con_init_valid``     -100.1  ``u_tmr.rtx_rto_q``
``tx_rtx_seg_cancel``  -97.2   ``u_rd.rtx_rowq_data_q``
``con_clear_valid``    -88.1   ``u_tmr.rtx_excl_t3``
``tx_rtx_seg_session`` -64.7   ``u_rd.rtx_lap_s1``, the lap start select
``tx_rtx_seg_seq``     -55.2   ``rtx_free_order_neg0_f3``, the free compare
``cfg_ses_part_base``  -44.3   ``u_rd.rtx_hi_row_s2``
``cfg_ses_max_rto_ns`` -34.7   ``u_tmr.rtx_range_high_eq_q``
``cfg_ses_part_size``  -33.1   ``u_rd.rtx_hi_row_s2``
``cfg_ses_min_rto_ns`` -10.5   ``u_tmr.rtx_range_high_eq_q``
====================== ======= =============================================

``ing_rtx_wr_data``, ``ing_rtx_wr_valid``, ``time_clock_ns``,
``cfg_data_retries`` and ``tx_rtx_seg_valid`` now meet. The session events of
bk_con reach the session state of bk_rtx through a decode of the incoming
session, and the segment read compares its sequence number with una in the
cycle it waits at the port, so that no free-space event passes it. Both need
the event or the request registered at the port and the hazards of the later
cycle checked, which was not done.

Lap step, persist scan and flop outputs of bk_rtx
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These changes take the worst paths of bk_rtx out of the full design, the unit
runs and its layout, and no cycle moves at any port:

* The lap step reads the session's lap start a stage ahead, in k1, with the
  lap write, open and clear of that cycle forwarded. The una that k2 compares
  is the one the same ACK wrote in k1, so it is taken from ``rtx_ack_una_e``.
  Neither add of k2 passes a 64:1 select any more.
* The persist condition of the timer scan takes wr - snd_max in 16-bit halves
  in t1, the upper half for either borrow, and keeps only whether each is
  above zero. The lower borrow picks one of them in t2.
* The row queue of ``bk_rtx_rd`` keeps a copy of its head in flops. A pop
  loads the entry behind the head, and a push into a queue that is empty after
  the pop of that cycle loads the pushed row. ``rtx_tx_row_data``,
  ``rtx_tx_row_skip``, ``rtx_tx_row_last`` and ``rtx_tx_row_valid`` now leave
  from registers.
* ``rtx_ing_wr_ready`` and ``rtx_tx_seg_ready`` are flops, set from the slot
  fields that the row issue reads as they are written in the cycle before.
* The una, snd_max, lap and FIN writes of an ACK or a commit, the commit's
  forwards and the RTT estimate write no longer wait for an open or clear of
  their session in the same cycle. That open or clear writes the same state
  after them and touches the session, so the result is the same, and the
  decode of the incoming session of bk_con leaves these write enables.

Bound checkers hold every split to the value it replaces in each cycle of
each test: ``bk_rtx_lap_sva`` (lap start and una of k2),
``bk_rtx_scan_sva`` (the persist condition against the whole 32-bit
compare) and ``bk_rtx_rd_sva`` (head copy, row valid and both readies).
On seed 1 the test logs and line captures of ``rto-karn``,
``rto-backoff-limit``, ``rto-min-10us``, ``rto-min-1s``, ``range-rto``,
``retx-own-data``, ``newreno``, ``newreno-cc-off``, ``zero-window-answered``,
``zero-window-answered-limit1``, ``zero-window-persist`` and
``zero-window-rto-limit`` on ``5b54f0a`` are identical byte for byte to those
of ``2ffad7b``.

``make synth-units SYNTH_UNITS=bk_rtx`` gives these figures (slack in ps,
estimate of the layout from the synthesis log):

====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
bk_rtx core  2ffad7b 181091 36115 121248.2 -44.3  -44.3   none   none    +10
bk_rtx ports 2ffad7b 183495 36115 121469.5 -216.9 -216.9  -193.1 102.9   -270
bk_rtx core  24f7688 178791 36458 121236.3 31.6   31.6    none   none    +31
bk_rtx ports 24f7688 182467 36458 121450.8 -101.0 -101.0  -71.7  106.6   -250
bk_rtx core  5b54f0a 179592 36460 121259.5 -59.2  -59.2   none   none    +5
bk_rtx ports 5b54f0a 181413 36460 121357.1 -149.7 -118.3  -149.7 309.5   +4
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========

On ``2ffad7b`` the ``ports`` run missed between registers at the running-sum
write (``rtx_wr_run_w3`` to ``rtx_run_q``) and from ``con_init_session`` into
``u_tmr.rtx_rto_q`` through the kill of the estimate write, and its estimate
missed at ``rtx_tx_row_data`` from ``u_rd.rtx_rowq_rd_q``. On ``24f7688``
(lap step, persist split, head copy and the kills) the ``core`` run meets,
and the lap registers and the write into ``u_tmr.rtx_rto_q`` are no longer
among the worst paths. The estimate of its ``ports`` run still missed, at
``rtx_ing_wr_ready``, and the synthesis aimed lower.

On ``5b54f0a`` (both readies from flops) the estimate meets in both runs and
every output meets by 309.5 ps, but ``report_checks`` misses in both. The
``core`` run misses at the byte sums of the write (``rtx_wr_data_w1`` to
``rtx_wr_high_w2``, -59.2 ps) and by less than 11 ps at the persist halves
and the segment end. The ``ports`` run misses from ``tx_rtx_seg_seq`` into
the free-space compare (``rtx_free_neg0_f3``, -149.7 ps), which the synthesis
builds as a ripple chain, and between registers at the restart times
(``rtx_cmt_session_e`` to ``u_tmr.rtx_start_q``, -118.3 ps). None of these
paths changed between the last two commits, and the previous runs of bk_rtx
moved such paths by about 80 ps with unrelated changes. The restart time is
written from a select of ``rtx_start_set`` by ``rtx_act_ses_t5``, which can
be taken per session instead without a change of behavior. That was not done.

``make synth`` on ``24f7688`` misses by 143.1 ps, between registers (inputs
+266.3 ps, outputs +318.0 ps, MAC clock +481.1 ps). Its worst path is again in
bk_rtx, but in the restart times of the timer
(``u_rtx.rtx_ack_session_e`` to ``u_rtx.u_tmr.rtx_start_q``, -143.1 ps) and
the running-sum read ahead (``u_rtx.rtx_wr_run_w3``, -132.4 ps), followed by
the closed-batch registers of bk_bat from ``u_ing.u_drain.ing_cnt_session``
(-129.4 ps). The RTT lap registers are not among the ten worst endpoints.

``make synth`` on ``5b54f0a`` misses by 134.4 ps, between registers (inputs
+312.4 ps, outputs +328.8 ps, MAC clock +589.9 ps). Its worst path is in
bk_tx (``u_tx.u_hdr.tx_psum_ok`` to ``u_tx.u_hdr.tx_tcp_csum``, -134.4 ps),
which these changes do not touch, followed by the running-sum write of bk_rtx
(``u_rtx.rtx_wr_run_w3`` to ``u_rtx.rtx_run_q``, -125.0 ps) on the other
seven of the ten worst endpoints. The restart times of the timer are no
longer among them. ``make synth-paths`` was run on neither netlist.

Checksum adds of bk_tx and bk_rtx
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis builds every add as a ripple chain of full adders. The final add of
the TCP checksum in bk_tx and the running-sum add of bk_rtx were 16-bit
ones'-complement adds, a chain through all 16 bits followed by the select of
the end-around carry, and they were the two worst paths of the full design on
``5b54f0a``. Both now use ``bk_csum_add`` of the checksum include. It sums
each nibble for a carry in of zero and of one, and takes the carry into each
nibble from the other three around the ring, so that no chain is longer than
four bits. ``make formal`` proves it equal to the plain select for every pair
of words, 0xFFFF included.

The settings of bk_tx reach its header sums from the ports. The station
address, and the TOS and TTL word, are each summed by one such add in the
first stage, the remote address words are summed on their own, and the
pseudo-header takes the station address sum in its second stage. A
ones'-complement sum does not depend on how its words are grouped, so both
checksums are unchanged. No cycle count changes, and the payload sum still
reaches the checksum register in the cycle it arrives. ``make test-schtx`` and
``make test-rtx`` pass, and so do the sixteen top-level tests of the resend
and checksum paths on seed 1. The logs and line captures of ``first``,
``measure-retx``, ``spec-abort-retx``, ``early-emit-retx`` and ``mss88`` are
identical byte for byte to those of ``38b7506``.

``make synth-units SYNTH_UNITS="bk_tx bk_rtx"`` before (``38b7506``) and after
(``65f77a9``), slack in ps:

====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
bk_tx  core  38b7506 15947  1980  2339.2   8.8    8.8     none   none    +27
bk_tx  ports 38b7506 15853  1980  2335.4   -113.4 187.1   -113.4 223.9   +17
bk_tx  core  65f77a9 16058  1974  2342.6   98.8   98.8    none   none    +8
bk_tx  ports 65f77a9 15824  1974  2333.3   4.5    204.8   4.5    230.8   +22
bk_rtx core  38b7506 178980 36460 121181.8 -83.7  -83.7   none   none    +4
bk_rtx ports 38b7506 184183 36460 121450.5 -130.0 -98.3   -130.0 309.5   +8
bk_rtx core  65f77a9 180013 36460 121276.0 26.4   26.4    none   none    +34
bk_rtx ports 65f77a9 180897 36460 121277.4 -110.2 -55.7   -110.2 309.5   +9
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========

The changed paths, timed again on the same netlists (inputs by
``make synth-inputs SYNTH_BLOCK=bk_tx``):

=============================================== ===== ====== ======
Path (start, end)                               Run   Before After
=============================================== ===== ====== ======
``u_hdr.tx_psum_ok``, ``u_hdr.tx_tcp_csum``     core  8.8    487.5
``rtx_tx_sum``, ``u_hdr.tx_tcp_csum``           ports -111.9 157.4
``ing_tx_sum``, ``u_hdr.tx_tcp_csum``           ports -113.4 159.6
``cfg_ip_addr``, IP and pseudo-header sums      ports -95.5  269.1
``cfg_ip_tos``, IP header sum                   ports -11.6  594.2
``rtx_wr_run_w3``, ``rtx_run_q``                core  24.4   573.1
``rtx_wr_run_w3``, ``rtx_run_q``                ports -36.7  495.3
=============================================== ===== ====== ======

The checksum register of bk_tx is no longer among its worst paths in either
run. Between registers bk_tx is now worst in ``tx_emit_data`` (core) and the
pseudo-header's second stage (+204.8 ps, ports), and from its inputs at
``sch_tx_valid`` into ``tx_mac_data``, which these changes did not touch.
The worst paths of bk_rtx are also outside the running sum. Its ``core`` run
missed before at the row sums of ``bk_rtx_rd`` after the lane RAM read
(``rtx_part_a_s5``, -83.7 ps) and meets after the change with the restart
times of the timer worst (+26.4 ps). Neither path was changed, and such paths
move by about 80 ps from run to run. Its ``ports`` run misses from
``tx_rtx_seg_seq`` into the free-space compare (-110.2 ps), from
``con_clear_session`` into the commit's read ahead (-101.2 ps) and between
registers at the timer's RTO write (``u_tmr.rtx_act_code_t5`` to
``u_tmr.rtx_rto_q``, -55.7 ps). ``make synth`` was not run on ``65f77a9``.

Worst paths by unit
~~~~~~~~~~~~~~~~~~~

``make synth-paths`` times the netlist again, lists every failing endpoint
and keeps the worst of each group. On the third run it found 11,669 failing
endpoints of ``clk`` and 10 of ``mac_clk`` in these groups:

======= ==== ======== ======== ========= ====== ============================================================
Clock   Kind Start    End      Endpoints Slack  Worst path (start, end)
======= ==== ======== ======== ========= ====== ============================================================
clk     reg  bk_rtx   bk_rtx   8070      -383.1 ``rtx_free_una_f2[0]``, ``rtx_free_below_f3[2]``
clk     reg  timebase timebase 16        -343.1 ``u_clock.tb_low_q[0]``, ``u_clock.tb_low_q[31]``
clk     reg  bk_csr   timebase 12        -285.1 ``csr_time_inc_frac_q[0]``, ``u_base.tb_frac_carry_q``
clk     reg  bk_sch   bk_sch   1204      -282.6 ``sch_stale_q[63][0]``, ``sch_tx_seq[29]``
clk     reg  bk_thr   bk_thr   103       -245.3 user bucket RAM ``read_row_q[0]``, ``u_user_dt.thr_neg0_b``
clk     reg  bk_trx   bk_trx   42        -240.5 ``u_seg.trx_ca_step_s5``, ``u_seg.trx_bacc_new_s6[31]``
clk     reg  bk_con   bk_con   409       -235.6 ``u_hash.y_q[0][0]``, ``u_hash.y_q[1][31]``
clk     reg  bk_csr   bk_csr   415       -228.8 ``u_counters.cnt_fifo_rd_q[0][2]``, counter RAM read enable
clk     in   port     bk_ing   400       -223.1 ``s_ord_tvalid``, ``ing_rdy_q``
clk     reg  bk_rxp   bk_rxp   74        -222.8 ``u_opt.rxp_opt_next_q[6]``, ``u_opt.rxp_opt_wscale[0]``
clk     reg  bk_bat   bk_sch   315       -187.2 ``bat_sch_valid``, ``g_win[1].u_win.sch_win_data_ok_s4``
clk     reg  bk_con   bk_sch   1         -158.8 ``ctrl_out_q[153]``, ``sch_dec_stale_s5``
clk     in   port     bk_vrx   281       -141.9 ``m_rsp_tready``, ``m_rsp_tdata[72]``
clk     reg  bk_tx    bk_sch   4         -120.8 ``tx_sch_done_ctrl[0]``, ``sch_done_end_d1[31]``
clk     reg  bk_ing   bk_bat   87        -119.3 ``u_drain.ing_rtx_wr_session[2]``, ``bat_fullm_e1[8]``
clk     reg  bk_con   bk_rtx   31        -94.0  ``con_init_session[0]``, ``u_tmr.rtx_rto_q[53][25]``
clk     reg  bk_trx   bk_sch   200       -94.0  ``trx_cwnd_q[17][20]``, ``g_win[17].u_win.sch_wnd_s1[2]``
mac_clk reg  bk_mac   bk_mac   10        -80.1  ``u_rx.lane4_q``, ``u_rx.u_crc.h_s1_q[18]``
clk     reg  bk_trx   bk_tx    2         -30.3  ``trx_snd_una_q[4][17]``, ``u_hdr.tx_ip_id_next[15]``
clk     reg  timebase bk_rtx   2         -18.9  ``u_clock.tb_low_out_q[0]``, ``u_tmr.rtx_smp_low_p2[32]``
clk     reg  bk_rtx   bk_con   1         -2.1   ``u_tmr.rtx_group_q[1]``, ``u_timer.scan1_borrow_q``
======= ==== ======== ======== ========= ====== ============================================================

With the aim 22 ps closer to the clock than in the second run, most groups of
the second run fail by less or not at all. The give-up decode of bk_con, the
keep bits into bk_ing, bk_tx to bk_rtx and bk_mac to bk_tx no longer fail. The
paths that still miss by more than 200 ps are single long adds or compares in
one cycle: the free-space compare of bk_rtx, the time-base add and its
increment from bk_csr, the 64-session pick of bk_sch into the grant sequence
number, the dt of the user bucket, the cwnd update of bk_trx and the ISS hash
of bk_con.

On the second run it found 29,416 failing endpoints of ``clk`` in these
groups (``mac_clk`` has none):

====== ========== ========== ========= ====== =============================================================
Kind   Start      End        Endpoints Slack  Worst path (start, end)
====== ========== ========== ========= ====== =============================================================
in     port       bk_ing     733       -661.2 ``s_ord_tkeep[1]``, ``ing_grp_a[0][16]``
reg    bk_sch     bk_sch     4150      -572.3 ``sch_rewind_q[20]``, ``sch_tx_seq[2]``
reg    bk_con     bk_con     557       -531.1 ``u_cmd_fifo.rd_q[0]``, ``giveup_pend_q[21]``
reg    bk_trx     bk_trx     1554      -498.5 ``u_seg.trx_grow_ok_s5``, ``u_seg.trx_cw_new_s6[31]``
reg    bk_con     bk_sch     49        -490.6 ``ctrl_out_q[151]``, ``sch_ctrl_seq_q[31]``
reg    bk_csr     timebase   32        -489.5 ``csr_time_inc_frac_q[0]``, ``u_base.tb_frac_carry_q``
reg    bk_rtx     bk_rtx     10682     -488.2 ``u_tmr.rtx_group_q[0]``, ``u_tmr.rtx_low_t2[96]``
reg    bk_csr     bk_con     30        -448.9 ``csr_iss_key_q[2][15]``, ``u_hash.y_q[3][31]``
reg    bk_ing     bk_bat     6289      -428.4 ``u_drain.ing_rtx_wr_session[2]``, ``bat_fullm_e1[7]``
reg    bk_csr     bk_csr     1120      -394.2 ``u_counters.cnt_fifo_rd_q[3][2]``, counter RAM read address
reg    bk_bat     bk_sch     870       -389.8 ``bat_sch_session[4]``, ``g_win[25].u_win.sch_win_data_ok_s4``
reg    bk_tx      bk_rtx     8         -389.2 ``tx_rtx_seg_seq[0]``, ``rtx_free_below_f3[2]``
reg    bk_thr     bk_thr     140       -378.2 ``thr_vlast_s5[1]``, ``thr_vdt_s6[41]``
reg    bk_bat     bk_bat     33        -287.2 ``bat_pend_q[1]``, ``bat_sch_closed_seq[7]``
reg    bk_rxp     bk_rxp     136       -282.5 ``rxp_beat_s1[3]``, ``u_opt.rxp_opt_past_at_q[5]``
reg    bk_tx      bk_tx      10        -250.3 ``u_hdr.tx_hdr_kind[1]``, ``u_hdr.tx_tcp_csum[14]``
reg    bk_con     bk_rtx     89        -211.1 ``con_init_session[4]``, ``u_tmr.rtx_rto_q[45][17]``
reg    bk_trx     bk_sch     405       -208.1 ``trx_snd_wnd_q[9][28]``, ``g_win[9].u_win.sch_wnd_s1[2]``
reg    bk_vrx     bk_vrx     832       -197.8 ``ctx_hc_q[0]``, ``msg_buf_q[7][205]``
reg    timebase   bk_rtx     16        -185.8 ``u_clock.tb_high_q[0]``, ``u_tmr.rtx_smp_high_p2[31]``
in     port       bk_vrx     422       -166.0 ``m_rsp_tready``, ``rsp_skid_tlast_q``
reg    bk_ing     bk_ing     1094      -152.7 ``ing_ses_s[3][3]``, ``ing_resv_q[12][18]``
reg    bk_tx      bk_sch     5         -147.5 ``tx_sch_done_ctrl[0]``, ``sch_done_end_d1[31]``
reg    bk_mac     bk_tx      105       -104.3 ``u_tx_fifo.wr_bin_q[3]``, ``tx_emit_data[82]``
reg    timebase   bk_con     3         -96.0  ``u_clock.tb_low_out_q[0]``, ``u_timer.arm4_lo_q[23]``
reg    bk_trx     bk_tx      42        -66.6  ``trx_snd_una_q[19][11]``, ``tx_mac_data[58]``
reg    bk_rtx     bk_ing     9         -50.5  ``u_rd.rtx_head_q``, ``u_stage_data`` read address
reg    timebase   timebase   1         -17.3  ``u_base.tb_high_q[0]``, ``u_base.tb_high_q[31]``
====== ========== ========== ========= ====== =============================================================

The groups from bk_sch and bk_trx into the bk_csr byte counters (639 and
1,021 failing endpoints before) are gone, and the input path from
``m_rsp_tready`` went from -487.1 ps to -166.0 ps. It now ends at the skid
register's load enable, whose fan-out of about 300 flops is built under the
lowered aim. The bk_csr counter RAM address path (-394.2 ps) meets by 22.5 ps
in the ``core`` run of bk_csr, so it fails here only under the lowered aim.

On the run before (the design after the re-timing) the listing was cut at
20,000 endpoints, so the counts of its larger groups are lower bounds:

====== ========== ========== ========= ====== =============================================================
Kind   Start      End        Endpoints Slack  Worst path (start, end)
====== ========== ========== ========= ====== =============================================================
reg    bk_con     bk_con     334       -814.8 ``u_timer.arm2_ka_q``, ``u_timer.arm3_dur_q[46]``
reg    bk_rtx     bk_rtx     11900     -704.2 ``u_tmr.rtx_smp_above_p4[32]``, ``u_tmr.rtx_smp_var_p5[31]``
reg    bk_sch     bk_sch     1341      -675.9 ``sch_stale_q[51][0]``, ``sch_tx_seq[18]``
reg    bk_trx     bk_trx     340       -592.1 ``trx_seg_seq_q[0]``, ``u_seg.trx_seq_wl1_s3[30]``
reg    bk_thr     bk_thr     136       -568.9 ``thr_op_p[5][0]``, ``u_mul.thr_pp11_m1[32]``
reg    bk_csr     timebase   23        -516.9 ``csr_time_inc_frac_q[0]``, ``u_base.tb_frac_q[31]``
reg    bk_ing     bk_bat     2424      -495.6 ``u_drain.ing_rtx_wr_session[3]``, ``bat_dl_e1[22]``
in     port       bk_vrx     133       -487.1 ``m_rsp_tready``, ``rej_spare_kind_q[0]``
reg    timebase   bk_rtx     7         -482.3 ``u_clock.tb_high_q[0]``, ``u_tmr.rtx_smp_high_p2[31]``
reg    bk_bat     bk_sch     290       -481.5 ``bat_sch_session[3]``, ``g_win[8].u_win.sch_sent_end_s1[1]``
reg    bk_csr     bk_csr     67        -475.2 counter RAM ``read_row_q[1]``, ``cnt_last_wr_data_q[31]``
reg    bk_con     bk_sch     9         -467.2 ``ctrl_out_q[151]``, ``sch_ctrl_seq_q[31]``
reg    bk_ing     bk_ing     603       -454.0 ``ing_ses_s[3][2]``, ``ing_resv_q[59][19]``
reg    bk_rxp     bk_rxp     73        -416.2 ``rxp_cks_first_s4``, ``rxp_tcp_acc_q[31]``
reg    bk_csr     bk_con     18        -394.6 ``csr_iss_key_q[3][23]``, ``u_hash.x_q[4][31]``
reg    bk_bat     bk_bat     32        -386.0 ``bat_pend_q[0]``, ``bat_sch_closed_seq[26]``
reg    bk_sch     bk_csr     639       -366.5 ``sch_cnt_session[1]``, ``csr_tx_bytes_q[33][31]``
reg    bk_trx     bk_csr     1021      -362.3 ``trx_cnt_session[0]``, ``csr_rx_bytes_q[14][31]``
in     port       bk_ing     130       -277.4 ``s_ord_tvalid``, ``ing_rdy_q``
reg    bk_vrx     bk_vrx     477       -265.6 ``ctx_hc_q[0]``, ``ses_fill_q[51][5]``
reg    bk_tx      bk_tx      3         -248.3 ``u_hdr.tx_psum_ok``, ``u_hdr.tx_tcp_csum[15]``
====== ========== ========== ========= ====== =============================================================

The paths fall into four kinds. Long carry chains in one cycle (the keepalive
subtract of bk_con, the RTTVAR update of bk_rtx, the time base add) need a
second stage or a split add. A select among 64 sessions followed by arithmetic
in the same cycle (bk_sch, the bk_rtx timer scan, bk_ing and the bk_csr byte
counters) needs the session picked one cycle ahead or a registered lookup.
Inputs from another unit that enter such a select (bk_ing to bk_bat, bk_bat to
bk_sch, bk_con to bk_sch) need a register at the receiving unit. Ready paths
from the top-level ports (``m_rsp_tready``, ``s_ord_tvalid``) need a skid
register, so that the port drives only a load select.

The bk_csr and bk_vrx paths are fixed in the RTL. bk_csr registers the five
counter event inputs and the error pulses where they enter, so the wires from
the other units end at a flop, and reads each byte counter one cycle ahead of
its add, forwarding a count still being written. Counters, error counters and
the error interrupts therefore move one or two cycles later. bk_vrx has a skid
register behind its response output, so that ``m_rsp_tready`` selects only
what the output register loads. Neither unit adds a cycle to a path of the
cycle tables. The path from the bk_csr time increment into the time base is a
32-bit add that meets in the unit runs and misses here only under the lowered
aim.

``make synth-units`` on the fixed RTL (the merge of main at ``7f0f938`` with
these changes) gives:

====== ===== ====== ===== ======== ====== ======= ====== ======= ========
Block  Run   Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ====== ===== ======== ====== ======= ====== ======= ========
bk_csr core  127606 33380 23276.0  22.5   22.5    none   none    +20
bk_csr ports 128085 33380 23331.4  -200.4 -20.2   -200.4 307.2   +5
bk_vrx core  25069  5793  9845.7   63.2   63.2    none   none    +1
bk_vrx ports 25657  5793  9891.1   -154.8 77.7    -154.8 347.5   +3
====== ===== ====== ===== ======== ====== ======= ====== ======= ========

Between registers both units now meet. With ports timed, the worst inputs are
``con_state`` into the lock check of the bk_csr session registers and
``trx_vrx_session`` into the profile lookup of bk_vrx, both at the budget of a
top-level port. In the full design these come from registers of bk_con and
bk_trx, and in the second run of ``make synth`` neither of them fails.

Ingress beat register and ACK lookup
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst path of the second run, from ``s_ord_tkeep`` into the group sums of
bk_ing, is cut by a register for the accepted beat (``ing_bt_data_q`` and
``ing_bt_keep_q``) ahead of the sums. The message sum is filed one cycle later,
and stage 3 of the check now reads and folds it in one cycle, so no step of
the order-to-wire cycle table moves. ``make measure-latency`` still gives
39.71 ns with speculation off and 24.39 ns with it on.

The worst group between registers of bk_rtx ran from the ACK's session through
a 64:1 select of ``rtx_timed_seq_q`` and a 32-bit compare into the timing flag
``rtx_timed_q``. The select is now made from the session one cycle ahead into
``rtx_ack_timed_seq_e``, and a commit that starts timing the same session in
that cycle is forwarded to it. ``make test-rtx`` has a case for that cycle.

``make synth-units`` on these two units gives:

====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
bk_ing core  dedf10b 53257  12289 20717.2  15.9   15.9    none   none    +14
bk_ing ports dedf10b 53798  12289 20761.5  -445.4 -35.9   -445.4 -445.4  -439
bk_rtx core  51bd4cb 164068 34221 119131.7 -90.1  -90.1   none   none    +9
bk_rtx core  0bafe21 164456 34253 119130.2 -67.8  -67.8   none   none    +15
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========

bk_ing now meets between registers, where it missed by 19.2 ps. With its ports
timed, ``make synth-inputs SYNTH_BLOCK=bk_ing`` gives +115.0 ps from
``s_ord_tkeep``, whose worst path now ends at the keep check. Two inputs of the
ingress stream still miss at the port budget:

* ``s_ord_tdata`` into the header length check that sets ``ing_iq_bad_q``
  (-73.4 ps),
* ``s_ord_tvalid`` into the address of the user table (-20.5 ps).

The worst figure of the ``ports`` run, -445.4 ps, is a path from port to port
(``rtx_ing_wr_ready`` to ``ing_bat_valid``). In the full design it runs between
registers of other units, and it was not among the failing groups of the
second run.

bk_rtx misses by 67.8 ps, 22.3 ps less than before, and the group into
``rtx_timed_q`` has left its ten worst paths. Its worst paths are now the
RTTVAR update (``rtx_smp_above_p4`` to ``rtx_smp_var_p5``, -67.8 ps), the gap
to the partition's free space (``rtx_free_una_f2`` to ``rtx_free_gap_f3``,
-56.6 ps), the RTO sum (``rtx_smp_srtt_p5`` to ``rtx_smp_raw_p6``, -56.0 ps)
and the timer scan (``rtx_group_q`` to ``rtx_high_t2``, -49.1 ps). Because the
estimate of the synthesis tool shows the unit meeting, these adders are built
small. Taking RTTVAR's own quarter off one stage earlier left the unit at
-83.6 ps, with its worst path moved to the free-space compare, and that change
was not kept.

Retransmission request and abort
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The resend request of bk_trx now leaves its write-back stage through a few
gates instead of a flop, and it reaches the abort flop of bk_sch in the same
cycle. The ``ports`` runs of ``make synth-units`` on commit ``24f76ad`` time
both halves at the budget of a port between units:

====== ===== ====== ===== ======== ====== ======= ====== ======= ========
Block  Run   Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ====== ===== ======== ====== ======= ====== ======= ========
bk_sch ports 171868 37741 28127.5  -848.2 -259.4  -848.2 -848.2  -799
bk_trx ports 104691 25291 17031.6  -210.3 -49.7   -210.3 284.5   -3
====== ===== ====== ===== ======== ====== ======= ====== ======= ========

``make synth-inputs SYNTH_BLOCK=bk_sch`` gives +93.2 ps from
``trx_sch_resend_valid`` and +50.1 ps from ``trx_sch_resend_session`` to
``sch_tx_abort``, and +55.5 ps and +30.4 ps from the rewind request. In bk_trx
the output ``trx_sch_resend_valid`` has +284.5 ps by ``report_checks``, while
the estimate of the synthesis tool puts it 3 ps short, as the latest path of
the unit. The worst figures of both runs are other port paths: ports to ports
through bk_sch (``trx_snd_una`` to ``sch_con_ctrl_ready``), and ``con_mss``
and ``cfg_ses_delack_ns`` into registers of bk_trx. Neither unit was run in
its ``core`` mode after the change, and the full design has not been
synthesized with it.

Scheduler paths of the sixth run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sixth run fails in the first pick level of bk_sch and from bk_con, bk_bat
and bk_ing into the grant's sequence number. bk_sch now takes these off the
paths, and no step of the cycle tables moves:

* The compare of the closed boundary with rd that ends a staging frame's hold
  is registered, so the 32-bit compare no longer feeds the first pick level.
* The settled state of the session of a control frame and the drained check of
  a FIN are taken in the cycle before, like its sequence number, so the frame of
  bk_con no longer selects rd and the closed boundary ahead of the decision
  register.
* The session terms of the staging and early-start checks, including the MSS
  compare of the early start, are combined for every session before the
  session select, and a staging frame's length is compared with the low nine
  bits of the window only.

``make synth-units`` on bk_sch alone gives these figures on commit
``abb6798``, before the changes, and on commit ``869243a``, with them:

====== ===== ======= ====== ===== ======== ====== ======= ====== =======
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out
====== ===== ======= ====== ===== ======== ====== ======= ====== =======
bk_sch core  abb6798 179700 43010 30240.5  -34.2  -34.2   none   none
bk_sch ports abb6798 180989 43010 30489.0  -785.1 -257.3  -785.1 -785.1
bk_sch core  869243a 179119 43075 30131.6  -64.4  -64.4   none   none
bk_sch ports 869243a 178686 43075 30236.4  -790.3 -104.0  -790.3 -790.3
bk_sch core  2f53b68 188124 45251 31540.2  -49.4  -49.4   none   none
bk_sch ports 2f53b68 188145 45251 31636.0  -776.2 -115.4  -776.2 -776.2
====== ===== ======= ====== ===== ======== ====== ======= ====== =======

Commit ``2f53b68`` adds the held boundary of a batch sent alone (2,176
flops). In its core run all ten worst paths end in rd, from the closed
boundary of the same session through the FIN's and the data grant's new rd
(-49.4 ps), and the second pick level is not among them. On ``869243a`` the
first pick level has left the ten worst paths. The worst
are now the second level into ``sch_tx_seq`` (-64.4 ps) and the rd of a FIN's
grant from the closed boundary (-58.5 ps). Both ran unchanged in the run
before, where they were not among the ten worst, so the netlist's shift with
the changed logic accounts for most of the difference. In the ports run,
``make synth-inputs SYNTH_BLOCK=bk_sch`` gives -389.2 ps from
``ing_sch_stg_session`` (-478.7 ps before), -302.3 ps from
``bat_sch_erl_session`` (-431.2 ps) and -380.1 ps from
``con_sch_ctrl_session``, which now ends in the register of the control
frame's sequence number (-435.5 ps into ``sch_tx_seq`` before). The worst
figure of the ports run is a path from port to port (``trx_snd_una`` to
``sch_tx_valid``), which the grant's dependence on ``tx_sch_ready`` and on a
move of una in the grant cycle keeps. bk_sch does not meet alone, and the full
design has not been synthesized with these changes.

Long single-cycle paths
~~~~~~~~~~~~~~~~~~~~~~~

Six groups of the third run that end in bk_thr, bk_trx, bk_con, bk_rxp and
bk_tx are long adds or selects in one cycle. They are cut as follows, and no
step of the cycle tables moves:

* bk_thr subtracts the bucket time in 8-bit chunks, each for either borrow,
  and ripples the borrows through the chunks in the second dt stage. The read
  of the user bucket RAM is then followed by an 8-bit subtract instead of a
  32-bit one. The refill multiplier registers its operands once for every
  17 x 8 partial product, marked to be kept apart in synthesis, and keeps each
  product as a sum and a carry, so that its first stage holds no carry chain.
* bk_trx takes the congestion-avoidance step and the bytes it leaves from one
  subtract in stage 4, and the slow-start sum, the recovery window and the
  deflated window a stage ahead of their select. The segment's span (length,
  SYN and FIN less one) is summed at the accept. The lower half of
  SEG.SEQ - RCV.NXT comes with the session read, and the upper half of the
  segment end goes straight into the upper half of its offset.
* The timer scan of bk_con reads the deadline into a register before the
  compare, the keepalive scaling add is split over two stages, and the expiry
  take gates only the valid flag of the held expiry. The ISS hash is left as
  it was. A hash that took each add in two 16-bit stages, ready 15 cycles
  after its start instead of 7, met in the core run (``93e65b6``) but failed
  ``range-mss`` with 147 resends and two venue messages lost, as a slower hash
  did before (see the known issues in the README), although bk_con waits for
  the hash's done pulse. A carry-select form at the old latency was joined
  back into one carry chain by synthesis and missed by 62.6 ps.
* The option walker of bk_rxp decodes the first step and the step after the
  current one side by side, so that the late start only picks between them.
  The option starts of a window are found from the closure of the one-hop
  matrix, which the carried pointer only indexes, and the window scale is
  clamped at every position ahead of the select.
* bk_tx counts the IP ID a cycle after a frame takes it, so that the grant
  from bk_sch only sets a step flag, and takes the end-around carry of the TCP
  checksum by a select between the sum and the sum plus one.

``make synth-units`` core runs, before (``a001370``) and after:

====== ======= ====== ===== ======== ===== ======== ================================================
Block  RTL     Cells  Flops Area um2 clk   Estimate Worst path (start, end)
====== ======= ====== ===== ======== ===== ======== ================================================
bk_thr a001370 55772  14774 143241.8 1.6   +9       ``thr_mul_user_q``, ``u_mul.thr_pp12_m1``
bk_thr 9e16da8 58331  15394 143570.3 104.1 +38      ``thr_res_utok_s10``, ``u_user_fin.thr_high0_y``
bk_trx a001370 104005 25291 16987.0  -24.2 0        ``trx_rn_s2``, ``u_seg.trx_seq_off_s3``
bk_trx 88f4029 103982 25390 16997.3  60.9  +25      ``u_seg.trx_cw_s4``, ``u_seg.trx_cw_slow_s5``
bk_rxp a001370 27380  5239  12635.2  -81.1 +2       ``rxp_beat_s1``, ``u_opt.rxp_opt_leaves_q``
bk_rxp cf42118 26484  5239  12647.5  37.7  +40      ``rxp_pay_len_q``, ``rxp_seg_end_q``
bk_con a001370 68143  14817 10801.0  14.2  +54      ``u_hash.key_q``, ``u_hash.x_q[4]``
bk_con 93e65b6 69377  15738 11075.2  22.3  +10      ``u_timer.arm3_neg_q``, ``u_timer.arm4_carry_q``
bk_con cde9e7b 68465  14875 10824.0  -31.2 +11      ``u_hash.tick_q[5]``, ``u_hash.hash_iss``
bk_tx  a001370 15983  1960  2331.7   -7.3  +8       ``u_hdr.tx_psum_ok``, ``u_hdr.tx_tcp_csum``
bk_tx  cbd6586 15933  1961  2327.9   76.6  +40      ``tx_head_spec``, ``u_hdr.tx_tcp_csum``
====== ======= ====== ===== ======== ===== ======== ================================================

The macro count is 40 for bk_thr and 32 for bk_rxp in every run. The worst
path of bk_rxp now lies in bk_rxp itself, outside the option walker, which has
99 ps or more to spare. bk_thr, bk_trx, bk_rxp and bk_tx meet with more than
the aim of 30 ps.

bk_con does not. The ``93e65b6`` row has the 15-cycle hash, and its worst
path is the low-half deadline add of the timer, a 24-bit sum that synthesis
builds as a ripple of full adders while its estimate shows the unit meeting.
With the hash back at 7 cycles (``cde9e7b``), the unit misses by 31.2 ps on
the last add of the hash, 45.4 ps worse than before on the same hash RTL, and
the select into ``wb_event_q`` in bk_con itself misses by 21.0 ps. The adds
of the hash are built as ripples, as the timer's is, and the slack of such
adds moves by tens of ps between runs as the rest of the unit changes.
Summing key word 0 and the tick ahead, so that the last add of the hash takes
two stages at the same latency, moved the miss to the first add of the hash
(-31.7 ps) and to that new sum, a plain 32-bit add between flops (-28.4 ps),
and was not kept. The hash can take two stages per add once the fault behind
the ``range-mss`` failure is found.

With the deeper receive descriptor FIFO, ``range-mss`` passes with the
15-cycle hash, so the split hash is back (``a86a30f``). On that tree the core
run of bk_rxp meets by 61.0 ps (estimate +11 ps), its worst path running from
``rxp_ihl_q`` to ``rxp_pay_left_q``, and the option walker's worst end
(``u_opt.rxp_opt_end_q``) has 64.2 ps to spare, so bk_rxp is left as it is.
The core run of bk_con misses by 40.8 ps (``eb4f116``, estimate +3 ps). Its
worst path is the high half of the timer's deadline add, a 24-bit ripple that
then drives the write into all 64 deadlines. With that half summed in two
12-bit stages and the deadline written from flops (``4433805``), the arm takes
one cycle more and the unit misses by 26.0 ps (estimate +7 ps). The worst
paths are then the read pointer of the bk_trx event FIFO (-26.0 ps, through
the select stage's pick and pop), the high half of the duration sum in the
timer (-6.0 ps) and the write-back session into the select stage (-2.4 ps).
bk_con does not yet meet the aim of 30 ps.

====== ======= ====== ===== ======== ===== ======== ================================================
Block  RTL     Cells  Flops Area um2 clk   Estimate Worst path (start, end)
====== ======= ====== ===== ======== ===== ======== ================================================
bk_rxp a86a30f 19568  3285  12436.7  61.0  +11      ``rxp_ihl_q``, ``rxp_pay_left_q``
bk_con eb4f116 70395  15983 11245.4  -40.8 +3       ``u_timer.scan1_now_hi_q``, ``u_timer.deadline_q``
bk_con 4433805 70683  16054 11270.5  -26.0 +7       ``u_trx_fifo.rd_q``, ``u_trx_fifo.rd_q``
====== ======= ====== ===== ======== ===== ======== ================================================

The ``eb4f116`` path starts at ``u_timer.scan1_now_hi_q`` but runs through
the arm's add, because that flop holds the same clock bits as
``u_timer.arm4_now_hi_q`` and synthesis appears to have merged the two.

Two of the six groups cross units (bk_trx into the IP ID of bk_tx, bk_rtx
into the timer scan of bk_con) and are not timed by a core run. In the
``ports`` run of bk_tx, ``make synth-inputs SYNTH_BLOCK=bk_tx`` gives the
worst slack and end of the grant inputs from bk_sch:

==================== ======================== =============================
Input                ``a001370``              ``cbd6586``
==================== ======================== =============================
``sch_tx_valid``     -76.0, ``tx_ip_id_next`` -51.1, ``tx_hdr_remote_port``
``sch_tx_lat_valid`` -62.0, ``tx_ip_id_next`` -22.4, ``tx_hdr_last_beat``
``sch_tx_ctrl``      -23.1, ``tx_ip_id_next`` +16.1, ``tx_hdr_last_beat``
``sch_tx_lat_ok``    -19.5, ``tx_ip_id_next`` +16.0, ``tx_hdr_last_bytes``
==================== ======================== =============================

No input ends at the IP ID any more. The worst inputs of both runs are the
payload sums into the TCP checksum (-105.7 and -105.3 ps), at the budget of a
top-level port. The full design has not been synthesized with these changes.

The top-level tests ``first``, ``measure-bucket``, ``measure-bucket-range``,
``measure-latency-off``, ``measure-latency-on``, ``measure-retx``,
``newreno``, ``newreno-cc-off``, ``loss``, ``range-wscale``, ``range-mss``,
``range-rto``, ``mss88``, ``mss9000``, ``sessions64``, ``peer-reset`` and
``zero-window`` pass on these changes, run with the ISS hash in a
carry-select form that computes the same sums in the same cycles as
``cde9e7b``.
``make measure-latency`` gives 39.71 ns with speculation off and 24.39 ns with
it on, and ``make measure-retx`` 97.28 ns, as before. With the 15-cycle hash
the worst case with speculation off was 40.57 ns, and it returns to 39.71 ns
with the hash at 7 cycles, so the later SYN only shifted the orders against
``mac_clk``.

Stream ports, batch split and receive CRC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four groups of the third run are fixed in the RTL:

* bk_ing takes every ingress beat into a two-entry register slice before any
  check (commit ``b98a619``). ``s_ord_tready`` comes from a flop, and
  ``s_ord_*`` reach only the slice registers. The slice adds one cycle to the
  order-to-wire path (see the cycle table in the microarchitecture).
* bk_vrx loads its response output from the skid entry or the arbiter by a
  select of its own flops, so ``m_rsp_tready`` only holds the output
  (``fbadff2``).
* bk_bat takes the whole-MSS part of an order from two compares made in
  parallel, so the session's MSS no longer runs through a subtract chain into
  ``bat_fullm_e1`` (``05ff601``). Its two lowest-set-bit picks share one
  function that returns the one-hot pick and its index (``6cb8d31``).
* The CRC of bk_mac writes each formula as constant XOR rows per byte count
  (``0720cf0``), and the receive beat is registered from the next alignment
  (``82eea17``). Synthesis had built the bit-serial recurrence of the formulas
  as long chains. Both the data term and the receive status now meet with
  over 690 ps to spare.

``make synth-units`` on these units gives (the first row of each unit is the
RTL before the changes, ``a001370``. Its bk_mac, bk_vrx and bk_ing runs were
made on ``05ff601``, which differs from it only in bk_bat, and bk_tx is
unchanged since):

====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ======= ========
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out mac_clk Estimate
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ======= ========
bk_mac core  a001370 15125  3451  2240.1   509.5  509.5   none   none    103.9   +1
bk_mac core  0720cf0 17725  3452  2588.9   547.9  547.9   none   none    690.8   +492
bk_vrx ports a001370 25628  5797  9889.2   -185.4 105.2   -185.4 350.6   -       +1
bk_vrx ports fbadff2 25359  5797  9851.5   -184.0 45.7    -184.0 342.5   -       +0
bk_vrx core  fbadff2 24942  5797  9819.1   61.8   61.8    none   none    -       +2
bk_ing ports a001370 53819  12289 20753.1  -445.8 -0.3    -445.8 -445.8  -       -441
bk_ing ports b98a619 56897  13014 21170.5  -445.6 6.3     -445.6 -445.6  -       -441
bk_ing core  b98a619 55414  13014 21115.1  -20.8  -20.8   none   none    -       +5
bk_ing core  db2bb47 55593  13014 21125.3  12.8   12.8    none   none    -       +2
bk_bat core  a001370 43788  7901  6581.6   21.6   21.6    none   none    -       +41
bk_bat core  b98a619 42466  7901  6508.1   -25.6  -25.6   none   none    -       +15
bk_bat core  6cb8d31 43145  7901  6543.5   26.4   26.4    none   none    -       +35
bk_tx  core  a001370 15983  1960  2331.7   -7.3   -7.3    none   none    -       +8
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ======= ========

``make synth-inputs`` gives the worst path from each stream input at the port
budget:

============== ======= ====== ===================================================
Input          RTL     Slack  End
============== ======= ====== ===================================================
s_ord_tdata    a001370 -44.9  ``ing_iq_bad_q`` (header length check)
s_ord_tvalid   a001370 5.7    user table address
s_ord_tdata    b98a619 510.9  slice register ``ing_pipe_q``
s_ord_tvalid   b98a619 531.7  ``ing_in_rdy_q``
m_rsp_tready   a001370 -39.9  ``rsp_skid_tlast_q``
m_rsp_tready   fbadff2 97.1   ``m_rsp_tkeep``
============== ======= ====== ===================================================

Every input of the ingress stream now meets with more than 500 ps, and
``m_rsp_tready`` with 97.1 ps. The worst figures of the two ``ports`` runs are
paths between other units' ports (``rtx_ing_wr_ready`` to ``ing_bat_valid`` in
bk_ing, ``trx_vrx_session`` in bk_vrx), as before.

Between registers bk_ing meets by 12.8 ps after the first-beat select of its
sum accumulator moved behind the add. Its worst path is now the reservation
update (``ing_ses_s[3]`` to ``ing_resv_q``). bk_bat meets by 26.4 ps, and its
worst path is the early-start pick into ``bat_sch_erl_session``. bk_tx was not
changed, and it misses by 7.3 ps on its TCP checksum (``u_hdr.tx_psum_ok`` to
``u_hdr.tx_tcp_csum``), a path that met by 2.0 ps in an earlier run. None of
the three reaches the aim of 30 ps.

In the ``ports`` run of bk_bat, ``ing_bat_session`` still misses at the port
budget: by 173.0 ps into ``bat_fullm_e1``, 191.4 ps into ``bat_rem_e1`` and
194.5 ps into the cutoff add of ``bat_dl_e1``, while the MSS select alone
(``bat_mss_e1``) meets by 40.0 ps. A register for the event at the input of
bk_bat, one cycle on the batch path, is the fix that remains. ``make synth``
was not run on these changes, so the full-design figures of this group and of
``mac_clk`` are not measured.

Scheduler pick and inputs
~~~~~~~~~~~~~~~~~~~~~~~~~

The groups of bk_sch in the third run are fixed in the RTL. The pick runs in
two registered levels: the first level picks one session in each group of
eight a cycle ahead, and the second checks it against the current candidates
and reads its sequence number and length. The closed boundary from bk_bat,
una, the windows, the pending ACKs and probes, and the MSS are registered
where they enter. The end of a done is summed at the port in a 14-bit low part
and an incremented high part, without the kind in front of the adder. The
stale flag of the decision is taken from each source (control frame, FIN,
group or resend) rather than through the picked session, and
``sch_con_ctrl_ready`` comes from a flop. ``make synth-units`` on the unit
alone gave:

====== ===== =========== ====== ===== ======== ====== ======= ====== =======
Block  Run   Commit      Cells  Flops Area um2 clk    clk reg clk in clk out
====== ===== =========== ====== ===== ======== ====== ======= ====== =======
bk_sch core  ``a001370`` 170227 37860 28000.2  -9.8   -9.8    none   none
bk_sch core  ``176c446`` 177922 43010 30211.4  23.5   23.5    none   none
bk_sch ports ``7af2739`` 179181 42123 30094.5  -598.7 -54.2   -598.7 -598.7
bk_sch ports ``176c446`` 185238 43010 30826.9  -594.1 -105.3  -594.1 -594.1
====== ===== =========== ====== ===== ======== ====== ======= ====== =======

The first row is the unit before the change, whose worst path runs from the
round-robin pointer of the ACK class to ``sch_dec_stale_s5``. On ``176c446``
the worst paths between registers are the grant into rd
(``sch_tx_session`` to ``sch_rd_q``, +23.5 ps) and the second level into
``sch_tx_seq`` (from ``sch_l1_class_q``, +29.9 ps), short of the aim of
+30 ps. The synthesis log of that run reports that a build for speed would
have some 590 ps to spare and that the tool trades spare time for area, until
its layout estimate meets the clock with about 21 ps, so the last few ps are
set by that trade rather than by the depth of the logic. One adder on the
decision register in place of the 64 adders of rd's advance (the grant starts
at rd) gave -8.7 ps in the same run, and that change was not kept.

In the ``ports`` runs the worst figures are paths from port to port: an init
or clear event of bk_con withdraws the grant in its own cycle
(``con_init_session`` to ``sch_tx_valid`` and ``sch_rxp_rst_ready``), and
``tx_sch_ready`` reaches the grant outputs (worst at ``sch_bat_erl_grant``,
-550.3 ps), because a grant is offered only while bk_tx is ready and the
staging and early grants are answered in the same cycle. A move of una in the grant
cycle withdraws the grant as well, so ``trx_snd_una`` keeps a path to
``sch_tx_valid`` through the compare that also feeds ``sch_una_moved_q``. That
compare was added after these runs, which therefore lack the path. Because these miss by
far, the run aims the whole clock lower, and its register figure is not
comparable with the ``core`` run. ``make synth-inputs SYNTH_BLOCK=bk_sch`` on
``176c446`` gives these inputs into registers that miss at the port budget:

============================ ====== ==========================================
Input                        Slack  End
============================ ====== ==========================================
``ing_sch_stg_session``      -407.1 ``sch_tx_seq`` (staging check)
``con_sch_ctrl_session``     -391.3 ``sch_tx_seq`` (control request)
``bat_sch_erl_session``      -372.5 ``sch_tx_seq`` (early-start check)
``bat_sch_session``          -298.4 ``sch_tx_seq`` (notice in the same cycle)
``tx_sch_done_seq``          -256.6 ``sch_done_low_sum_d1``
``con_sch_ctrl_kind``        -240.6 ``sch_tx_len``
``bat_sch_lat_session``      -233.3 ``sch_erl_wait_q``
``trx_ack_pend``             -86.3  ``sch_l1_idx_q``
``trx_sch_resend_session``   -34.2  ``sch_rin_q``
============================ ====== ==========================================

The inputs that were registered (``trx_snd_una``, ``trx_snd_wnd``,
``trx_cwnd``, ``bat_sch_closed_seq``, ``rtx_sch_probe``) now meet with 216 ps
or more, and ``trx_sch_resend_valid`` and ``rtx_sch_rewind_valid`` reach
``sch_tx_abort`` with 67.4 ps and 88.8 ps. The staging, early-start and
control checks still select among 64 sessions with the requesting unit's
session in the cycle of the request, which the one-cycle grant of the
order-to-wire path needs. A register that copied bk_con's control frame at the
port took ``con_sch_ctrl_session`` and ``con_sch_ctrl_kind`` off that list (608.3
ps in its ``ports`` run), but a reply RST that arrived in the same cycle was
then granted ahead of bk_con's frame, against the order of the classes, and
that change was not kept. The full design was not synthesized with these
changes.

Batch assembly against the time base
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``make synth`` on the integrated design, bk_bat held four failing groups:
the time base into bk_bat (-435.3 ps, 2,249 endpoints, ending at
``bat_sch_erl_session`` and ``bat_closed_q``), bk_ing into bk_bat (-211.1 ps,
ending at ``bat_dl_q`` and the split of the order by the MSS), bk_bat into
bk_sch (-334.0 ps) and ``bat_pend_q`` to ``bat_sch_closed_seq`` (-3.8 ps). The
clock went through 64 deadline subtracts, the 64-way early-start pick and the
close logic in one cycle. bk_bat now works as follows:

* Every session's distance from the clock of the cycle before is registered
  (``bat_since_q``) and advanced by the clock's step, which is taken from the
  low 8 bits of the clock. The upper bits are selected from their increment
  by the carry of the low add. A new batch gets its distance from the event
  stage (``6c9b6dc`` to ``c1c2317``).
* The early-start candidates are registered before the pick, and the window
  is 1 ns wider, so the request stays 2 or 3 cycles ahead of D
  (``2fee6d2``).
* The cutoff is selected by the incoming session and registered without its
  add, which moves to the event stage (``2fee6d2``).
* Both lowest-set picks work in groups of eight, and the event's session is
  registered as a one-hot for the pick (``8e05e64``, ``c1c2317``).

No cycle of a close, a close notice or the latch changes, and the outputs
to bk_sch still come straight from flops. ``make synth-units`` gives:

====== ===== ======= ====== ===== ======== ====== ======= ====== =======
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out
====== ===== ======= ====== ===== ======== ====== ======= ====== =======
bk_bat core  832baa8 43145  7901  6543.5   26.4   26.4    none   none
bk_bat core  c1c2317 41759  8073  6394.3   68.7   68.7    none   none
bk_bat ports c1c2317 41474  8073  6546.6   -159.6 44.4    -159.6 404.5
====== ===== ======= ====== ===== ======== ====== ======= ====== =======

The ``core`` run meets by 68.7 ps, and its worst path runs from the
registered clock to ``bat_closed_q``. The flops of ``bat_dl_q`` are no
longer read, so synthesis removes them, and the distances take their place.
``make synth-inputs`` on ``c1c2317`` gives the worst path from these inputs
at the port budget:

===================== ====== ===================================
Input                 Slack  End
===================== ====== ===================================
``time_clock_ns``     -159.6 ``bat_erl_cand_q`` (early window)
``csr_cmd_session``   -150.6 ``bat_sch_erl_session`` (pick mask)
``ing_bat_session``   -146.7 ``bat_rem_e1`` (split by the MSS)
``con_clear_session`` -139.2 ``bat_sch_erl_session`` (pick mask)
``con_mss``           7.5    ``bat_rem_e1``
``cfg_ses_cutoff_ns`` 314.9  ``bat_cut_e1``
===================== ====== ===================================

``time_clock_ns`` was at -395.0 ps before the distances were advanced by the
step alone. It and ``ing_bat_session`` still miss the port budget. The early
window can be taken from the registered distance, one cycle earlier, with a
window one step wider, and the split by the MSS can move behind the event
register. The exact fix for the time base is a port of the clock's next value
from bk_timebase (its ``tb_low_q``, which the clock output follows by one
cycle), so bk_bat can register a due flag per session one cycle ahead. That
port is a change outside bk_bat. ``make synth`` was not run on these changes.

Response egress, receive parser and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sixth run left three small groups in bk_vrx, bk_rxp and bk_csr:
``m_rsp_tready`` into the output register of bk_vrx (-107.3 ps, 195
endpoints), the start of the option walker of bk_rxp (``rxp_valid_s1`` to
``u_opt.rxp_opt_past_at_q``, -50.8 ps) and the counter RAM read of bk_csr
(-9.6 ps). On the same RTL the ``core`` runs of the three units meet, but each
``ports`` run misses, by inputs that pass a 64-way select or a wide load enable
before their first flop: ``trx_vrx_session`` into the segment control of bk_vrx
(-184.0 ps), ``sch_rxp_rst_done`` into the reply queue of bk_rxp (-98.7 ps) and
``con_state`` into the lock check of bk_csr (-236.8 ps). At the port budget an
input has about 600 ps, which is seven or eight gates of the slow corner once
its fan-out is buffered. The units were changed as follows:

* bk_vrx registers the segment descriptor at its port, and its control starts
  from that register one cycle later. The ring read still starts from the port.
  The response output is a two-entry buffer. An entry is written only when it
  is free at the start of the cycle, and the port shows the entry at a
  registered read pointer, so ``m_rsp_tready`` reaches three flops
  (``1bbaa4a``).
* bk_rxp keeps its RSTs in three entries with one-hot pointers, so the done
  event reaches only the pointers and the count. The station MAC is compared as
  a beat enters s1, and SEG.LEN is summed a cycle ahead of SEG.SEQ + SEG.LEN.
  The start of the option walker is a flag registered a cycle ahead, and
  ``rxp_valid_s1`` no longer selects the beats that the walker decodes
  (``26c7d4a``, ``5e143fd``, ``ce9e098``).
* bk_csr registers a closed flag per session where ``con_state`` enters, and
  the bucket acknowledge and read results. The word read from the counter RAM
  is registered before the add, and the two writes ahead of it are forwarded
  by selects worked out a cycle early (``d75d4ac``).

The cycles these add are listed in the microarchitecture, under bk_con and
bk_vrx, bk_rxp and bk_trx, and Counters and errors. ``make test-vrx`` still
gives 7.76 bytes a cycle. The first row of each unit is ``726ae09``, the RTL
before the changes, and the second is ``ce9e098``:

====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
Block  Run   RTL     Cells  Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========
bk_vrx core  726ae09 24942  5797  9819.1   61.8   61.8    none   none    +2
bk_vrx core  ce9e098 25900  5892  9921.2   129.0  129.0   none   none    +9
bk_vrx ports 726ae09 25359  5797  9851.5   -184.0 45.7    -184.0 342.5   +0
bk_vrx ports ce9e098 25966  5892  9930.1   27.6   54.6    27.6   267.3   +10
bk_rxp core  726ae09 19568  3285  12436.7  61.0   61.0    none   none    +11
bk_rxp core  ce9e098 20611  3485  12590.1  26.7   26.7    none   none    +50
bk_rxp ports 726ae09 19465  3285  12437.0  -98.7  -38.3   -98.7  222.1   +2
bk_rxp ports ce9e098 20500  3485  12595.7  52.5   52.5    167.4  245.1   +18
bk_csr core  726ae09 128422 33573 23380.1  56.8   56.8    none   none    +12
bk_csr core  ce9e098 129090 33798 23515.9  78.6   78.6    none   none    +10
bk_csr ports 726ae09 129148 33573 23450.6  -236.8 85.5    -236.8 286.6   +3
bk_csr ports ce9e098 129318 33798 23519.2  64.2   64.2    175.1  309.8   +11
====== ===== ======= ====== ===== ======== ====== ======= ====== ======= ========

Every run of the three units now meets. The worst paths of the ``core`` runs
are the aligner of bk_vrx (``ctx_hc_q`` to ``msg_buf_q``), the TCP header
checks of bk_rxp behind the realignment select (``rxp_ihl_q``, which synthesis
merges with ``rxp_tcp_shift6_q``, to ``rxp_pay_neg_q``) and the counter pick
of bk_csr (``cnt_fifo_rd_q`` to ``cnt_amount_r``). The core run of bk_rxp gave
+74.9 ps on ``5e143fd``, before the registered walker start, whose compare on
the header beat also reads the data offset. The counter RAM read now ends at
the word register with 744.0 ps to spare, the walker start leaves its flop
with 333.7 ps to spare, and ``rxp_valid_s1`` no longer reaches the option
walker. ``make synth-inputs`` gives the worst path from
these inputs:

=================== ======= ====== ============================================
Input               RTL     Slack  End
=================== ======= ====== ============================================
m_rsp_tready        726ae09 97.1   ``m_rsp_tkeep``
m_rsp_tready        ce9e098 494.9  ``out_valid_q``
trx_vrx_session     726ae09 -184.0 ``xfer_row_q``
trx_vrx_session     ce9e098 568.2  ``desc_session_q``
con_clear_session   ce9e098 27.6   ``xfer_row_q``, the worst input of bk_vrx
sch_rxp_rst_done    726ae09 -98.7  ``rxp_reply_next_q``
sch_rxp_rst_done    ce9e098 285.3  ``rxp_reply_count_q``
cfg_mac_addr        726ae09 -29.2  ``rxp_con_arp_sha``
cfg_mac_addr        ce9e098 317.5  ``rxp_mac_hit_s1``
con_state           726ae09 -236.8 ``csr_timebase_stage_q`` (write enables)
con_state           ce9e098 307.0  ``csr_rd_status_q``
thr_bkt_ack         726ae09 -66.5  ``csr_bkt_rate_q``
thr_bkt_ack         ce9e098 561.8  ``csr_bkt_done_q``
=================== ======= ====== ============================================

``make synth`` was not run on these changes, so the three groups of the full
design are not measured on them.

State per session
~~~~~~~~~~~~~~~~~

Of the 193,124 flops of the design after the re-timing, 148,288 hold state of
the 64 sessions, and the second run has the same number in 194,968 flops. The
counts below are the flops of the netlist of ``make synth`` (the run after the
re-timing) whose names carry an index that runs over all 64 sessions.

====== ======== =========== =========================================================
Unit   Flops    Per session Largest arrays
====== ======== =========== =========================================================
bk_sch 37268    36736       ``g_win`` (28,928), ``sch_closed_q``, ``sch_rd_q``, ``sch_max_q``
bk_rtx 33886    27136       ``rtx_timed_at_q``, ``rtx_start_q`` (4,096 each), ``rtx_lap_q``, ``rtx_srtt_q``
bk_csr 32704    27136       session registers, 2,048 each (``REMOTE_IP``, ``PORTS``, ``NEXTHOP``, ``RCV_WND``)
bk_trx 25521    22848       ``trx_rcv_nxt_q``, ``trx_snd_una_q``, ``trx_cwnd_q``, ``trx_ssthresh_q``
bk_con 14651    11008       ``nexthop_q``, ``deadline_q`` (3,072 each), ``iss_q``, ``mss_q``
bk_thr 14772    11008       ``thr_vb_last_q`` (4,096), ``thr_vb_tokens_q`` (3,584), ``thr_vb_rate_q``
bk_bat 7802     7680        ``bat_closed_q``, ``bat_end_q``, ``bat_dl_q``, ``bat_orders_q``
bk_ing 10764    4160        ``ing_free_q``, ``ing_resv_q`` (1,280 each), ``ing_woff_q``
bk_vrx 5478     576         ``ses_fill_q`` (512), ``ses_bad_q``
====== ======== =========== =========================================================

An array can move to a RAM only where one session is read at a time. The
others are read for all sessions in the same cycle, and a RAM would need a
scan that visits the sessions in turn.

====== ====================================== ===================================================
Unit   Arrays                                 Read pattern and cost in a RAM
====== ====================================== ===================================================
bk_csr session registers                      Read by the register port one at a time, but every
                                              unit reads them as parallel ``cfg_ses_*`` buses. A
                                              RAM needs each reader to look its session up a
                                              cycle ahead, one cycle on each such path.
bk_thr venue buckets (``thr_vb_*``)           One session per order. A registered lookup adds
                                              one cycle to the throttle, which is on the order
                                              path.
bk_rtx timer arrays                           Scanned a group of sessions per cycle. A RAM read
                                              one group a cycle adds one cycle to an RTO expiry,
                                              which the retransmission start has no margin for
                                              (99.84 ns measured against 100 ns).
bk_con ``nexthop_q``, ``iss_q``, ``mss_q``    One session per control frame. A RAM adds one
                                              cycle to control frames, which have no latency
                                              target.
bk_ing ``ing_resv_q``, ``ing_free_q``         One session per message in stage 1. A RAM read
                                              from the stage-0 session adds no cycle.
bk_sch ``g_win``, ``sch_*_q``                 Every session each cycle for the round robin.
                                              These stay in flops.
bk_trx ``trx_cwnd_q``, ``trx_snd_*_q``        One session per segment inside bk_trx, but
                                              exported to bk_sch and bk_rtx for all sessions.
                                              These stay in flops.
====== ====================================== ===================================================

These costs are read from the RTL. None of the moves was made or synthesized.

Early latch, connection picks and ingress reservations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two groups of the sixth run are fixed in the RTL of bk_bat and bk_con, and
the unit runs of bk_ing led to a third change. No step of the order-to-wire
table or of the early header emission table moves, and the IP length is
still latched in the deadline cycle.

* The group from bk_ing into ``bat_sch_lat_len`` starts at
  ``u_drain.ing_cnt_session``, a flop that synthesis merged with
  ``bat_ses_e1`` because both load ``ing_rtx_wr_session``. The latch now
  reads the batch of ``bat_sch_erl_session``, and the event session reaches
  it through one 6-bit compare. The join test compares the batch's bytes with
  the room the order leaves below the MSS instead of comparing the sum, and
  the split of an order at the MSS keeps only its two compares ahead of the
  event register. The flush command and the clear are checked on the early
  pick's session after the pick.
* The queue pointer group of bk_con ran from the read pointer through the
  8-entry head select, a 64:1 select of the busy-session mask and the
  priority of the select stage back into the pointer. Each bk_con queue now
  keeps its head in a register, the head session is compared with the two
  sessions in execute and write-back, and the picks read registered copies
  of the order path status and of the session settings. The timer arm takes
  its sums in 12-bit pieces and one more stage, from the clock of two cycles
  before, which the scan uses too.
* bk_ing reads the stage-3 reservation one cycle ahead, with the writes of
  that cycle to its session forwarded.

``make synth-units`` runs of the three units, on main (``726ae09``) and on the
changed RTL (bk_ing has 69 macros in both):

====== ===== ======= ===== ===== ======== ====== ======= ====== ======= ========
Block  Run   RTL     Cells Flops Area um2 clk    clk reg clk in clk out Estimate
====== ===== ======= ===== ===== ======== ====== ======= ====== ======= ========
bk_bat core  726ae09 42941 8073  6543.4   15.0   15.0    none   none    0
bk_bat ports 726ae09 43796 8073  6880.2   -188.0 28.4    -188.0 425.2   0
bk_bat core  1c7b3ad 43030 8057  6583.4   14.0   14.0    none   none    0
bk_bat ports 1c7b3ad 44969 8057  6989.2   -314.1 -63.3   -314.1 431.4   -147
bk_con core  726ae09 70683 16054 11270.5  -26.0  -26.0   none   none    +7
bk_con ports 726ae09 71196 16054 11363.6  -158.1 -22.1   -158.1 274.9   +13
bk_con core  6fb7d83 75645 18808 12477.4  38.8   38.8    none   none    +6
bk_con ports 6fb7d83 75897 18808 12505.5  -48.7  12.5    -48.7  317.1   +8
bk_ing core  726ae09 56147 13014 21158.8  -46.8  -46.8   none   none    +2
bk_ing ports 726ae09 56900 13014 21174.7  -446.1 88.4    -446.1 -446.1  -442
bk_ing core  a38a189 56658 13034 21240.3  64.8   64.8    none   none    +6
bk_ing ports a38a189 57148 13034 21283.1  -445.5 38.7    -445.5 -445.5  -441
====== ===== ======= ===== ===== ======== ====== ======= ====== ======= ========

Between registers all three units now meet, bk_con and bk_ing by more than
the aim of 30 ps. The worst path of bk_bat (+14.0 ps) runs from
``bat_now_q`` through the clock step, the due test and the early request
into ``bat_asked_q``, and the latched length has left its ten worst paths.
bk_con's worst path is the write of the trx queue's head (+38.8 ps), and its
queue pointers no longer appear. The old worst path of bk_ing, from
``ing_ses_s[3]`` into ``ing_resv_q``, is gone, and its worst path is now the
beat sums (+64.8 ps).

None of the three meets with its ports timed. ``make synth-inputs`` on the
changed RTL gives these inputs below zero:

====== ========================== ======= ====================================
Block  Input                      Slack   End
====== ========================== ======= ====================================
bk_bat ``time_clock_ns``          -314.1  ``bat_asked_q``, ``bat_erl_cand_q``
bk_bat ``csr_cmd_*``              -221.5  ``bat_asked_q``, batch closes
bk_bat ``ing_bat_session``        -218.7  ``bat_one_e1``
bk_bat ``con_clear_*``            -114.2  ``bat_sch_erl_session``
bk_bat ``con_init_*``             -113.8  ``bat_closed_q``
bk_con ``sch_con_busy``           -48.7   ``cause_q``, ``state_q``
bk_con ``ing_con_idle``           -42.5   ``cause_q``, ``state_q``
bk_con ``sch_con_ctrl_ready``     -37.9   ``u_ctrl_fifo.head_q``
bk_con ``sch_con_drained``        -11.5   ``wb_event_q``
bk_ing ``rtx_ing_wr_ready``       -445.5  ``ing_bat_valid`` (port to port)
bk_ing ``thr_ing_slot``           -438.6  ``ing_thr_start`` (port to port)
bk_ing ``con_gen``                -177.3  ``ing_hold_q``
bk_ing ``cfg_ses_part_base``      -155.5  ``u_drain.ing_rtx_wr_next_row``
bk_ing ``cfg_ses_part_size``      -135.4  ``u_drain.ing_woff_q``
bk_ing ``cfg_ses_profile``        -129.0  ``ing_prow_s2``
bk_ing ``con_clear_*``            -121.4  ``ing_resv_q``
bk_ing ``con_init_*``             -102.4  ``ing_resv_rd_s3``
bk_ing ``thr_vrd_*``              -99.3   ``ing_hold_q``
bk_ing ``cfg_ses_queue_limit``    -98.8   ``ing_efflim_s2``
bk_ing ``cfg_ses_spec_en``        -34.8   ``ing_hold_q``
====== ========================== ======= ====================================

Every bk_bat port path above got worse than on main, although the same
logic got shorter, because the time base path sets the aim of that run. The
time base reaches the deadline test of all 64 sessions through the 16-bit
step, and the test must see the clock of its own cycle, or the latch would
move off the deadline cycle. The two bk_ing ports feed an output in the
same cycle by design (``ing_bat_valid`` follows ``rtx_ing_wr_ready``), which
no budget of 60 percent on each side can meet. In bk_con, the live status
selects the write-back's cancel, which then gates the state write of the
session. Registering an init at the input of bk_bat took ``con_init_*`` off
the boundary registers, but ``make test-ingbat`` checks the batch state of
every session in every cycle against a model that applies the init at once,
so that change was not kept.

The slack of a path that none of these changes touched moves by tens of ps
from run to run of bk_con. Writing the cause and the retry count without the
cancel moved the ``ports`` worst input to ``sch_con_drained`` (-51.2 ps), and
the ``core`` run then missed by 60.1 ps in the ARP queue, from ``arp_spa_q``
into ``arpq_mac_q``, which met by 36.0 ps in an earlier run of the same
logic. That change was not kept. The full design has not been synthesized
with any of these changes.

Repaired RTL
~~~~~~~~~~~~

The ninth run is ``make synth`` on commit ``630108a``, which adds the repairs
of the faults found at the ports, a scheduler without paths from its inputs
to its outputs and the change of bk_tx that registers its reject report. The
tenth run (``f6a8267``) also moves the register of the written-message event
from the input of bk_bat to the output of bk_ing. The scheduler change was
then backed out, because ``scale-users`` failed with it (81 of 16,384 users
still turned away after four passes), so the RTL of the release
(``7d48ced``) has the bk_sch of ``fe3d177`` and otherwise that of the tenth
run. ``make synth`` on it, the eleventh run, misses by 177.6 ps between
registers, and its netlist passes ``make gate-reset`` (10 of 10 control
outputs known for 1,200 core cycles).

The twelfth run is the RTL of ``ec7d640``, which adds to the release the
scheduler's grant without input-to-output paths, segments without data
numbered at una while only the zero-window probe byte lies beyond it, the
probe byte sent again at each RTO expiry in a window of 0, and the room
signal from bk_con to bk_trx for receive events. ``make synth`` on it misses
by 103.1 ps, every failing path between registers. The worst end in the timer
starts of bk_rtx, from its commit session register, and in the rd registers
of bk_sch after a done.

The thirteenth run is the RTL of ``2ffad7b``. It was synthesized to give
``make gate-reset`` its netlist, and took about 15 minutes on two threads on
a loaded machine. It misses the core clock by 138.7 ps, every failing path
between registers, worst in the run registers of bk_rtx
(``u_rtx.rtx_run_q[36][14]`` from ``u_rtx.rtx_wr_run_w3[0]``). The MAC clock
meets by 171.9 ps, against 469.2 ps in the twelfth run, worst from the CRC
byte count of the transmit engine (``u_mac.u_tx.u_crc.bytes_s1_q[0]``) to its
spill register (``u_mac.u_tx.spill_data_q[33]``). ``make synth-paths`` was
not run on it. Its netlist passes ``make gate-reset`` in 51 s, with 10 of 10
control outputs known for 1,200 core cycles after reset (2,016 checks), and
the ``ports`` netlist of bk_mac on the same commit passes
``make gate-reset GATE_BLOCK=bk_mac`` in 1 s, also with 10 of 10 known.

In ``b343c7f`` bk_thr compares the token-free high word of the bucket sum
(bits 80:56) with 0, -1 and -2, and the one carry bit from the tokens picks
the answer, so the high flags of the user and venue buckets no longer wait on
a 25-bit add. ``make synth-units SYNTH_UNITS=bk_thr`` gives +62.6 ps in the
``ports`` run (+116.7 ps between registers, inputs +62.6 ps, outputs
+325.3 ps) and +73.1 ps in the ``core`` run, against -44.7 and +104.1 ps on
``2ffad7b``. The logs and line captures of 37 top-level tests on seed 1 are
the same before and after.

The fourteenth run is ``make synth`` on ``38b7506``. Against the thirteenth
run it adds the bk_thr change above, the grant, staging select and rollback
timing of bk_sch (see "Scheduler grant and staging select"), the cut lap step,
persist scan and row output paths of bk_rtx with its readies driven from
flops, the zero-window answer flag of the bk_rtx timer cleared at the
session's next commit, the abort of pure ACKs for a retransmission, and the
drop in bk_mac of a frame that a retransmission cut before its start, which
bk_tx marks. It took 4.9 minutes on two
threads beside other jobs. It misses the core clock by 109.0 ps, every
failing path between registers (inputs +332.2 ps, outputs +315.4 ps). Eight
of the ten worst endpoints lie in bk_sch, the worst from
``u_sch.u_state.sch_closed_q[16][0]`` through a chain of full adders into
``u_sch.sch_block_new_q``, and the other two in the counter index of bk_csr
(``u_csr.u_counters.cnt_index_r``, -104.5 ps). The layout estimate misses by
182 ps, at the output ``m_rsp_tkeep`` from ``u_vrx.out_rd_q``. The MAC clock
meets by 2.6 ps, against 171.9 ps in the thirteenth run, worst in the read
side of the transmit FIFO (``u_mac.u_tx_fifo.rd_bin_q[0]`` to
``u_mac.u_tx_fifo.rd_head_q[70]``).

``make synth-paths`` on the fourteenth run took 41 s. It finds 267 failing
endpoints of ``clk`` and none of ``mac_clk``, and every group starts and ends
in the same unit:

======= ==== ======== ======== ========= ====== ==============================================================
Clock   Kind Start    End      Endpoints Slack  Worst path (start, end)
======= ==== ======== ======== ========= ====== ==============================================================
clk     reg  bk_sch   bk_sch   93        -109.0 ``u_state.sch_closed_q[16][0]``, ``sch_block_new_q``
clk     reg  bk_csr   bk_csr   19        -104.5 ``u_counters.cnt_fifo_rd_q[3][2]``, ``u_counters.cnt_index_r[8]``
clk     reg  bk_rtx   bk_rtx   106       -63.4  side RAM ``read_q``, ``u_rd.rtx_pref_a_s6[19]``
clk     reg  bk_trx   bk_trx   1         -34.4  ``trx_init_session_s1[4]``, ``trx_init_cwnd_s2[13]``
clk     reg  bk_con   bk_con   48        -18.5  ``arp_spa_q[24]``, ``arpq_mac_q[3][0]``
======= ==== ======== ======== ========= ====== ==============================================================

The backed-out branch held two changes of bk_sch: the grant without paths
from its inputs to its outputs, and a pick that offers a due ACK as a pure
ACK once it is late or while more than one session has a due ACK and data.
The grant change was then brought back alone (``3ad817a``), and the
twelfth run holds it. ``scale-users`` on it (seed 1) runs
exactly as on ``7d48ced``: 16,384, 8,332, 3,230 and 302 users in the four
passes, none left, 1,940 good frames and 11,864 queue-full rejects in
2,636.667 us. With the pick of the backed-out branch (``d2de0a7``) on top,
the same run sends 2,287 good frames and leaves 81 users turned away after
the fourth pass (8,575, 3,561 and 888 users in passes 1 to 3), as the
backed-out branch did. The failure therefore came with that pick and not
with the grant change.

The ninth and tenth runs differ only in bk_ing and bk_bat, yet their worst
paths lie elsewhere (the venue bucket of bk_thr in the ninth, the read pointer
of bk_sch after a done in the tenth), so a difference of about 25 ps between
runs is within what synthesis moves on its own. Both miss the core clock
between registers, by 145.1 and 170.0 ps, and meet at the inputs and outputs.

``make synth-units`` on ``f6a8267`` finds no path from an input to an output
in any unit, and the figures below are those of its units. Every unit but
bk_sch has the RTL of the release. The bk_sch row is from
``make synth-units SYNTH_UNITS=bk_sch`` on ``c353d1e``, whose bk_sch is that
of the release. On ``7d48ced``, the same target gives bk_sch 198,499 cells,
-80.5 ps between registers and a path from an input to an output at
-656.0 ps. The bk_mac rows are from the same target on ``857e88f``, where the
RST mark takes its pointers from the transmit FIFO. Logic between registers
alone (``core`` runs):

====== ====== ===== ====== ======== ====== ======= ======= ===========
Block  Cells  Flops Macros Area um2 clk    clk reg mac_clk mac_clk reg
====== ====== ===== ====== ======== ====== ======= ======= ===========
bk_mac 17854  3469  0      2601.9   372.9  372.9   634.1   634.1
bk_thr 58331  15394 40     143570.3 104.1  104.1   -       -
bk_ing 58798  13405 69     21458.1  64.5   64.5    -       -
bk_bat 42007  7900  0      6468.9   3.5    3.5     -       -
bk_rtx 180025 36044 160    121125.0 -11.7  -11.7   -       -
bk_sch 198319 45802 0      32916.7  -6.8   -6.8    -       -
bk_tx  15945  1977  0      2335.1   15.8   15.8    -       -
bk_rxp 20751  3519  35     12603.8  97.5   97.5    -       -
bk_trx 113158 29429 0      18694.2  -42.2  -42.2   -       -
bk_vrx 25937  5894  9      9928.7   33.0   33.0    -       -
bk_con 79385  19450 0      12992.0  17.9   17.9    -       -
bk_csr 129325 33798 8      23519.6  4.3    4.3     -       -
====== ====== ===== ====== ======== ====== ======= ======= ===========

Ports timed at the split budget (``ports`` runs):

====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ======
Block  Cells  Flops Macros Area um2 clk    clk reg clk in clk out mac_clk mac_clk reg in-out
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ======
bk_mac 17855  3469  0      2601.8   225.3  395.2   268.8  225.3   644.9   644.9       none
bk_thr 58378  15394 40     143577.0 -44.7  -44.7   -15.1  326.1   -       -           none
bk_ing 59127  13405 69     21506.1  -199.8 -31.7   -199.8 57.8    -       -           none
bk_bat 46821  7900  0      6996.7   -170.8 136.7   -170.8 276.3   -       -           none
bk_rtx 183201 36044 160    121359.6 -283.3 -222.5  -283.3 95.1    -       -           none
bk_sch 199417 45802 0      33089.6  -263.2 -107.7  -263.2 -25.6   -       -           none
bk_tx  16216  1977  0      2342.1   -81.2  182.2   -81.2  224.9   -       -           none
bk_rxp 20770  3519  35     12633.1  24.6   24.6    418.5  109.2   -       -           none
bk_trx 113468 29429 0      18828.9  -16.1  -16.1   475.3  260.8   -       -           none
bk_vrx 25812  5894  9      9928.9   54.8   54.8    235.2  259.3   -       -           none
bk_con 79475  19450 0      13053.9  39.4   39.4    55.4   251.7   -       -           none
bk_csr 129018 33798 8      23488.5  10.1   10.1    33.4   306.2   -       -           none
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ======

bk_tx and bk_ing no longer have a path from an input to an output. bk_tx
registers the reject report of a staging frame. bk_ing offers the throttle's
start from registers until bk_thr's slot takes it, and registers the
written-message event at its output, where bk_bat had its input register. No
cycle was added on the order path or the retransmission path
(``make measure-latency`` 42.32 and 26.41 ns, ``make measure-retx``
99.84 ns on seed 1, as before). What the paths hid now shows: bk_tx misses
by 81.2 ps from ``rtx_tx_sum`` to its TCP checksum register, and bk_ing by
199.8 ps from ``con_gen`` through the generation check. bk_sch offers its
decision whatever ``tx_sch_ready``, withdraws it on registered terms only and
raises ``sch_rxp_rst_ready`` from a flop, so ``trx_snd_una``, bk_tx's done,
the session inits and clears and ``rxp_sch_rst_wait`` no longer reach its
grants, which missed by 656.0 ps. Its worst input path now runs from
``con_sch_ctrl_session`` to the control sequence register (-263.2 ps), and
its worst output path from a session's resend flag through the withdrawal to
``sch_ing_stg_grant`` (-25.6 ps). The ``ports`` run misses by 107.7 ps
between registers while the ``core`` run misses by 6.8 ps, because synthesis
aims at the port paths when the clock is out of reach. The grant change
adds no cycle (``measure-latency-off`` 42.32 ns, ``measure-latency-on``
26.41 ns, ``measure-line`` 98.43 %, ``measure-retx`` 99.84 ns on seed 1, as
on ``7d48ced``). bk_con meets its inputs again (-114.9 ps before its
segment count steps were formed from the count alone), and bk_rxp meets
between registers (-29.0 ps before the option walker's one-hot select).

Units alone
~~~~~~~~~~~

``make synth-units`` on commit ``c5fd93e``, the RTL of the seventh run, gives
the two tables below. The 24 runs took 33 minutes, one at a time on two
threads beside the full run, with the 12 ``core`` runs first (13 minutes).

Logic between registers alone (``core`` runs, ``c5fd93e``):

====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========
Block  Cells  Flops Macros Area um2 clk    clk reg clk in clk out mac_clk mac_clk reg Estimate
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========
bk_mac 17725  3452  0      2588.9   547.9  547.9   none   none    690.8   690.8       +492
bk_thr 58331  15394 40     143570.3 104.1  104.1   none   none    -       -           +38
bk_ing 56658  13034 69     21240.3  64.8   64.8    none   none    -       -           +6
bk_bat 43030  8057  0      6583.4   14.0   14.0    none   none    -       -           0
bk_rtx 172798 35948 160    120340.2 -57.1  -57.1   none   none    -       -           +6
bk_sch 190461 45329 0      31876.8  -42.2  -42.2   none   none    -       -           +5
bk_tx  15914  1969  0      2332.8   31.7   31.7    none   none    -       -           +45
bk_rxp 20611  3485  35     12590.1  26.7   26.7    none   none    -       -           +50
bk_trx 112831 29404 0      18672.5  34.0   34.0    none   none    -       -           +4
bk_vrx 25900  5892  9      9921.2   129.0  129.0   none   none    -       -           +9
bk_con 75536  18808 0      12471.6  23.2   23.2    none   none    -       -           +7
bk_csr 129090 33798 8      23515.9  78.6   78.6    none   none    -       -           +10
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========

Ports timed at the budget of the constraints (``ports`` runs, ``c5fd93e``):

====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========
Block  Cells  Flops Macros Area um2 clk    clk reg clk in clk out mac_clk mac_clk reg Estimate
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========
bk_mac 17756  3452  0      2590.1   85.5   383.3   85.5   405.1   686.7   686.7       +172
bk_thr 58500  15394 40     143614.1 -117.9 9.5     -117.9 428.8   -       -           +37
bk_ing 57148  13034 69     21283.1  -445.5 38.7    -445.5 -445.5  -       -           -441
bk_bat 44969  8057  0      6989.2   -314.1 -63.3   -314.1 431.4   -       -           -147
bk_rtx 174280 35948 160    120474.4 -148.6 -110.8  -148.6 278.2   -       -           -67
bk_sch 191615 45329 0      32026.0  -801.6 -234.9  -801.6 -801.6  -       -           -801
bk_tx  16186  1969  0      2341.8   -439.6 305.1   -439.6 -439.6  -       -           -435
bk_rxp 20500  3485  35     12595.7  52.5   52.5    167.4  245.1   -       -           +18
bk_trx 113131 29404 0      18697.8  37.8   37.8    139.9  291.5   -       -           +4
bk_vrx 25966  5892  9      9930.1   27.6   54.6    27.6   267.3   -       -           +10
bk_con 75936  18808 0      12507.6  -74.9  -3.2    -74.9  286.4   -       -           +6
bk_csr 129318 33798 8      23519.2  64.2   64.2    175.1  309.8   -       -           +11
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========

The worst path of each run:

====== ===== ====================================== ====================================== =======
Block  Run   Start                                  End                                    Slack
====== ===== ====================================== ====================================== =======
bk_mac core  ``u_rx_fifo.rd_bin_q``                 ``u_rx_fifo.rd_head_q``                547.9
bk_thr core  ``thr_res_utok_s10``                   ``u_user_fin.thr_high0_y``             104.1
bk_ing core  ``ing_grp_a``                          ``ing_beat_b``                         64.8
bk_bat core  ``bat_now_q``                          ``bat_asked_q``                        14.0
bk_rtx core  lane RAM ``read_row_q``                ``u_rd.rtx_part_e_s6``                 -57.1
bk_sch core  ``u_state.sch_closed_q``               ``u_state.sch_rd_q``                   -42.2
bk_tx  core  ``u_hdr.tx_psum_ok``                   ``u_hdr.tx_tcp_csum``                  31.7
bk_rxp core  ``rxp_ihl_q``                          ``rxp_pay_neg_q``                      26.7
bk_trx core  ``trx_seg_seq_q``                      ``u_seg.trx_seq_wl1_s3``               34.0
bk_vrx core  ``ctx_hc_q``                           ``msg_buf_q``                          129.0
bk_con core  ``wb_session_q``                       ``u_trx_fifo.head_q``                  23.2
bk_csr core  ``u_counters.cnt_fifo_rd_q``           ``u_counters.cnt_amount_r``            78.6
bk_mac ports ``tx_mac_valid``                       ``u_tx_fifo.mem_q``                    85.5
bk_thr ports ``ing_thr_chk_session``                ``thr_vburst_p``                       -117.9
bk_ing ports ``rtx_ing_wr_ready``                   ``ing_bat_valid`` (port to port)       -445.5
bk_bat ports ``time_clock_ns``                      ``bat_asked_q``                        -314.1
bk_rtx ports ``con_clear_session``                  ``rtx_cmt_max_m2``                     -148.6
bk_sch ports ``trx_snd_una``                        ``sch_ing_stg_grant`` (port to port)   -801.6
bk_tx  ports ``ing_tx_vrd_valid``                   ``tx_sch_rej_valid`` (port to port)    -439.6
bk_rxp ports ``rxp_ihl_q``                          ``u_opt.rxp_opt_end_q``                52.5
bk_trx ports ``u_seg.trx_mss_s4``                   ``u_seg.trx_cw_enter_s5``              37.8
bk_vrx ports ``con_clear_session``                  ``xfer_row_q``                         27.6
bk_con ports ``ing_con_idle``                       ``cause_q``                            -74.9
bk_csr ports ``csr_bkt_done_q``                     ``csr_ses_delack_q``                   64.2
====== ===== ====================================== ====================================== =======

Between registers ten units meet. bk_rtx misses in the row sums of
``bk_rtx_rd`` that follow the lane RAM read, and bk_sch in rd from the closed
boundary of the same session, as in the runs of those units described above.
bk_bat, bk_con and bk_rxp meet with less than the aim of 30 ps.

With ports timed, bk_mac, bk_rxp, bk_trx, bk_vrx and bk_csr meet, and
``mac_clk`` of bk_mac has 1,149.3 ps from its inputs and 1,118.3 ps to its
outputs. bk_ing, bk_sch and bk_tx miss by 440 to 800 ps on paths from port to
port, which no budget of 60 percent on each side can meet. The path of bk_tx,
from ``ing_tx_vrd_valid`` to ``tx_sch_rej_valid``, passes the verdict of
bk_ing to bk_sch in the same cycle and came with the preemption of staging
frames (``bed8a2f``). bk_thr, bk_bat, bk_rtx and bk_con miss from inputs that in the
full design come from registers of other units.

On commit ``13bda74`` only bk_vrx was synthesized alone again, because no
other unit changed. ``make synth-units SYNTH_UNITS=bk_vrx`` ran both runs in
39 seconds on two threads:

====== ===== ======= ====== ===== ====== ======== ====== ======= ====== ======= ========
Block  Run   RTL     Cells  Flops Macros Area um2 clk    clk reg clk in clk out Estimate
====== ===== ======= ====== ===== ====== ======== ====== ======= ====== ======= ========
bk_vrx core  13bda74 25978  5892  9      9924.4   98.6   98.6    none   none    +10
bk_vrx ports 13bda74 25947  5892  9      9927.7   22.1   53.5    22.1   260.0   +1
====== ===== ======= ====== ===== ====== ======== ====== ======= ====== ======= ========

Both runs meet. The worst path of the ``core`` run runs from ``skid_head_q``
to ``msg_buf_q`` and that of the ``ports`` run from the input
``ing_vrx_rej_valid`` to ``rej_spare_data_q``. Both have less to spare than
on ``c5fd93e`` (129.0 ps and 27.6 ps), although neither path passes the output
buffer that the change touches.

The tables after these were measured before the re-timing of bk_rtx, bk_sch,
bk_con, bk_rxp, bk_trx and bk_vrx. After it, ``make synth-units`` gave these
slacks between registers, in ps: bk_rtx -96.3, bk_sch +46.0, bk_con -2.5,
bk_rxp -44.6, bk_trx -33.0 and bk_vrx +49.4. On the design after the
re-timing, the ``core`` run of bk_csr meets with 42.1 ps to spare (127,629
cells, 33,133 flops), its worst path running from ``cnt_fifo_rd_q`` to the
counter RAM read address.

Logic between registers alone (``core`` runs of ``make synth-units``, before the re-timing):

====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========
Block  Cells  Flops Macros Area um2 clk    clk reg clk in clk out mac_clk mac_clk reg Estimate
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========
bk_mac 14986  3427  0      2219.0   431.5  431.5   none   none    32.3    32.3        +44
bk_thr 57562  14773 40     143396.9 -126.2 -126.2  none   none    -       -           +7
bk_ing 49638  10965 69     19888.2  9.8    9.8     none   none    -       -           +30
bk_bat 36497  7808  0      5834.8   3.9    3.9     none   none    -       -           +2
bk_rtx 162430 33863 160    119025.2 -248.9 -248.9  none   none    -       -           -143
bk_sch 154867 37236 0      26073.4  32.7   32.7    none   none    -       -           +40
bk_tx  15098  1827  0      2204.6   2.0    2.0     none   none    -       -           +3
bk_rxp 23530  4479  16     7754.7   -39.1  -39.1   none   none    -       -           +45
bk_trx 104378 25475 0      17099.7  -36.6  -36.6   none   none    -       -           +3
bk_vrx 23261  5299  9      9559.9   -24.0  -24.0   none   none    -       -           +13
bk_con 65596  14471 0      10388.7  -33.1  -33.1   none   none    -       -           +29
bk_csr 127586 33132 8      23172.9  -38.3  -38.3   none   none    -       -           +17
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========

Ports timed at the budget of the constraints (``ports`` runs, before the re-timing):

====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========
Block  Cells  Flops Macros Area um2 clk    clk reg clk in clk out mac_clk mac_clk reg Estimate
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========
bk_mac 15083  3427  0      2225.1   -36.3  458.3   -36.3  240.5   46.9    46.9        +26
bk_thr 55492  14773 40     143255.6 -191.2 -191.2  -160.3 423.2   -       -           +7
bk_ing 48833  10965 69     19922.3  -445.6 26.3    -445.6 -445.6  -       -           -441
bk_bat 38774  7808  0      6076.6   -209.5 46.0    -209.5 460.0   -       -           -20
bk_rtx 165258 33863 160    119445.9 -691.5 -529.3  -691.5 95.7    -       -           -366
bk_sch 159797 37236 0      26664.1  -830.6 -279.4  -830.6 -830.6  -       -           -786
bk_tx  15141  1827  0      2206.1   -135.9 258.7   -135.9 396.8   -       -           -1
bk_rxp 23442  4479  16     7753.5   -61.3  -53.2   -61.3  484.5   -       -           +2
bk_trx 105529 25475 0      17156.6  -445.8 -61.3   -445.8 -445.8  -       -           -441
bk_vrx 23670  5299  9      9578.4   -537.9 -18.8   -537.9 -537.9  -       -           -526
bk_con 66128  14471 0      10477.9  -158.5 -22.4   -158.5 268.5   -       -           +9
bk_csr 128428 33132 8      23297.5  -229.1 19.8    -229.1 309.7   -       -           +5
====== ====== ===== ====== ======== ====== ======= ====== ======= ======= =========== ========

The worst path between registers of each unit that misses in its ``core``
run is listed below.

====== ============================== ============================== =======
Unit   Start                          End                            Slack
====== ============================== ============================== =======
bk_rtx u_tmr.rtx_smp_at_p1            u_tmr.rtx_smp_low_p2           -248.9
bk_thr thr_op_p[5]                    u_mul.thr_pp11_m1              -126.2
bk_rxp u_opt.rxp_opt_shift6_q         u_opt.rxp_opt_busy             -39.1
bk_csr u_counters.cnt_fifo_rd_q       counter RAM read address       -38.3
bk_trx u_seg.trx_cw_s3                u_seg.trx_cw_minus_acked_s4    -36.6
bk_con u_timer.arm1_session_q         u_timer.arm2_ka_sub_q          -33.1
bk_vrx skid_rd_q                      ses_fill_q                     -24.0
====== ============================== ============================== =======

With ports timed, the misses of 400 to 830 ps are combinational paths from an
input port to an output port (ready signals in bk_ing, bk_sch, bk_trx and
bk_vrx), which a budget of 60 percent outside on each side cannot meet, and
inputs that select among 64 sessions in the same clock (bk_rtx, bk_sch).


Scheduler grant and staging select
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

bk_sch offers its decision from flops and a few gates. The hold of new data
while a retransmission is pending (``sch_block_new_q``) is registered a cycle
ahead from the next state of its terms, which bk_sch_state and the window
pipelines publish (``sch_retx_due_next``, ``sch_win_goback_ok_s3``,
``sch_win_below_max_s3``), so the reduction over every session no longer sits
between the flops and ``sch_tx_valid``. The class of the decision is decoded
into flops as it is registered, and the session into a one-hot copy
(``sch_tx_hot_s5``) that selects the session's stop and cut terms without a
decoder.

The staging request no longer selects the decision's sequence number.
rd of the sessions named by bk_ing and bk_bat is copied every cycle into
``sch_stg_seq_s5`` and ``sch_erl_seq_s5``, and the registered class picks
``sch_tx_seq`` among these and the decision's own register at the port. The
staging length is compared with every session's window before the select of
bk_ing's session. A done is compared with rd and snd_max in each session
rather than through a mux on its session, so the rollback and the advance of
snd_max are decided next to the registers they load.

No cycle moved at any port. On seed 1 every top-level test that was run
before and after the change wrote the same log, among them the tests of
``make measure-latency`` (42.18 ns with speculation off, 26.08 ns with it on)
and ``make measure-retx`` (92.16 ns). Bound assertions in bk_sch check that the
registered hold equals the reduction of the cycle's pending retransmissions,
that the class flags and the one-hot session match the decision, and that a
staging or early decision carries rd of its session from the cycle of the
request.

``make synth-units SYNTH_UNITS=bk_sch`` before (``2ffad7b``) and after
(``a88652b``) gives, in ps:

====== ===== =========== ====== ===== ======== ====== ======= ====== =======
Block  Run   Commit      Cells  Flops Area um2 clk    clk reg clk in clk out
====== ===== =========== ====== ===== ======== ====== ======= ====== =======
bk_sch core  ``2ffad7b`` 206651 47050 34161.5  -18.8  -18.8   none   none
bk_sch core  ``a88652b`` 211338 47185 34634.4  -33.6  -33.6   none   none
bk_sch ports ``2ffad7b`` 205211 47050 34123.0  -310.4 -83.1   -310.4 -65.3
bk_sch ports ``a88652b`` 211465 47185 34685.6  -236.6 -55.6   -236.6 39.0
====== ===== =========== ====== ===== ======== ====== ======= ====== =======

The outputs now meet. Their worst path runs from ``sch_dec_own_s5`` to
``sch_ing_stg_grant``. The unit still misses the core clock. Between
registers the worst path of both runs after the change is the FIN's move of
rd (``sch_closed_q`` plus one into ``sch_rd_q``), which synthesis builds as a
ripple increment. It was at -36.4 ps in the ``ports`` run before the change,
and the 15 ps that the ``core`` run lost are within what synthesis moves on
its own. The rd registers no longer end a path from the done's session.
``make synth-inputs SYNTH_BLOCK=bk_sch`` on the ``ports`` runs gives these
inputs (slack in ps):

=========================== ======== ======= =================================
Input                       Before   After   End after the change
=========================== ======== ======= =================================
``tx_sch_ready``            -49.3    -236.6  ``sch_rd_q`` (grant into rd)
``con_init_session``        -240.1   -213.6  ``sch_rd_q`` (init)
``con_sch_ctrl_session``    -182.9   -191.9  ``sch_ctrl_seq_q``
``bat_sch_lat_session``     -164.1   -177.7  ``sch_tx_lat_ok``
``ing_sch_stg_session``     -310.4   -176.8  ``sch_tx_hot_s5``
``con_init_valid``          -202.9   -164.2  ``sch_rd_q`` (init)
``bat_sch_erl_session``     -200.7   -151.5  ``sch_tx_hot_s5``
``trx_dupack_pend``         -157.5   -117.2  ``sch_l1_idx_q``
``trx_ack_pend``            -134.7   -117.1  ``sch_l1_idx_q``
``bat_sch_session``         3.7      -106.7  ``sch_tx_hot_s5``
``con_clear_session``       -88.8    6.2     ``sch_dec_stale_s5``
=========================== ======== ======= =================================

The input paths that still miss pass nets of 16 to 21 loads driven by the
smallest inverters, with slews above 190 ps. Synthesis sizes them only up to
its own aim. Its layout estimate counts the clock tree at the output ports
and finds the worst path at the select of ``sch_tx_seq``, 209 ps short, so it
builds every path to that aim. A trial that cleared the unused sequence
registers and joined them with an OR at the port gave -265.1 ps at the
inputs, -35.9 ps between registers and -7.9 ps at the outputs, and it was not
kept. The full design was not synthesized with this change.

Layout
------

The full design (about 860,000 cells and 318 macros) is too large for one
layout, so it is laid out block by block at full size. Each of the twelve
units is a block with its own macros, and so are the two blocks that the top
holds besides them: the time base (``bk_timebase``) and the reset
synchronizer (``bk_rst_sync``). The top instantiates the synchronizer once per
clock, and its layout on the core clock covers the instance on ``mac_clk``,
whose period is longer. The top itself holds no logic of its own, only the
wires between the blocks. bk_mac is laid out with both of its clocks. A block
is taken from the netlist of its ``ports`` synthesis run and routed under the
stock OpenROAD-flow-scripts on ASAP7 with ``syn/config.mk`` and
``syn/bk_toe.sdc``, the same files for every block. The routed netlist is then
proved equal to the block's RTL, and a report check reads the flow's reports.

===================== =========================================================
Target                What it does
===================== =========================================================
make pnr              lays out, proves and checks every block of
                      ``PNR_UNITS``, several side by side, and fails if any
                      block fails
make pnr-UNIT         the same for one block (for example ``make pnr-bk_tx``)
make pnr-layout-UNIT  the layout alone, in ``build/pnr/UNIT``
make pnr-equiv-UNIT   the equivalence check of the routed netlist
make pnr-check-UNIT   the report check, which prints the block's row
===================== =========================================================

``make pnr`` runs outside the per-landing CI. It runs ``PNR_JOBS`` blocks at
once (4), each layout with ``PNR_CORES`` cores (2), so that the whole list
fits 8 cores. The longest layouts (bk_rtx, bk_sch, bk_trx) start first. Each
block writes its own log, ``build/pnr/UNIT.log``, and ``make pnr`` prints a
line as each block starts and ends, then the rows of the blocks that passed,
and fails if any block failed. It synthesizes a block first where its
``ports`` run is missing, so ``make synth`` followed by ``make pnr`` needs no
other step. On a machine shared with other jobs, run ``make pnr-UNIT`` one
block at a time instead. The tools that run each step are listed in
``tools/README.rst``.

Settings
~~~~~~~~

========================== ===================================================
Setting                    Value
========================== ===================================================
Corners                    ``WC`` for repair, ``WC`` and ``BC`` for sign-off
Macros                     fakeram and fakeregfile LEF and Liberty files,
                           read at both corners, the fakeregfile LEF files
                           with a widened M4 obstruction
Macro halo                 6 um on each side, 10 um for bk_ing
Pins                       every track of M4 and M6 (horizontal) and of M5 and
                           M7 (vertical), 64 nm apart for bk_con, bk_sch and
                           bk_trx
Core utilization           40 percent, 30 for bk_ing, bk_rxp and bk_sch, 25
                           for bk_csr, 20 for bk_tx, 15 for bk_con and 50
                           for bk_rtx
Die                        16.2 um square for bk_rst_sync, set by hand
Placement density          0.55
Port buffers               on every port, none for bk_bat, bk_ing, bk_rtx and
                           bk_trx
Clock tree                 balanced, with no skew spent on purpose
Early clocks               none, unless a unit takes
                           ``syn/pnr/early_clocks.tcl`` as its hook before
                           clock tree synthesis
Hold margin                10 ps
Input hold repair          delay cells at the ports behind the clock tree, for
                           bk_con and bk_rtx
Clear pins                 untimed until clock tree synthesis
========================== ===================================================

The units have thousands of ports (bk_con 23,501 bits, bk_tx 13,914), far
more than one layer on every second track of the die's edge can hold, so the
pins take every track of two layers each way, and bk_con and bk_tx get a
lower utilization for more perimeter, as does bk_csr (27,348 bits). bk_rxp
gets a lower utilization to hold the halos of its 35 register files. A unit
that needs settings of its own has them in ``syn/pnr/UNIT.mk``, which
``syn/config.mk`` reads.

The macro placer packs macros as close together as the halo allows, and every
fakeram and fakeregfile macro has its signal pins on M4 along one edge, beside
an M4 obstruction over the rest of the macro. Such a pin can only be reached
by an M4 wire from outside that edge. With a 2 um halo, 23 of the 40 macros of
bk_thr had their pin edge 2.1 um from the next macro on the floorplan, and the
router's faults in bk_ing lay at these pins. With 6 um, no pin edge of bk_thr
is closer than 4 um to another macro, and bk_thr routes without a fault. Every
pin of a placed macro lies on an M4 track in both floorplans, so the track
grid is not the cause. bk_ing takes 10 um and a larger die (see Layout
results).

The fakeregfile views of the platform leave a strip of 0.1 um along the pin
edge open in their M4 obstruction, unlike the fakeram views, and their pins
lie on every third M4 track (210 on the 33.6 um edge of fakeregfile_128x64).
The router puts jogs into that strip and leaves spacing faults against the
obstruction and the macro's own supply straps beside them, which were nearly
all the faults of bk_rxp, bk_csr and the fourth run of bk_ing.
``syn/pnr/macro_lef.py`` therefore writes copies of the register file views
into the unit's work folder with the M4 obstruction widened over the whole
macro, and ``syn/config.mk`` hands these to the flow. The copies only block
more, so a layout that is clean against them is clean against the originals.

bk_con repairs hold behind the clock tree in a hook of its own
(``syn/pnr/hold_repair.tcl``, set as its ``POST_CTS_TCL``). Its tree puts the
clock 411 to 421 ps after the edge at ``WC``, against an input hold budget of
50 ps, and the flow's repair stopped at its limit of 20 percent of the cells
as buffers with 3,433 inputs short of hold at ``WC`` and 6,376 at ``BC``.
Repair at the registers also took the setup slack of paths between registers
that share the inputs' logic. The hook times each input at both corners and
puts a chain of delay cells (``HB4xp67``, about 72 ps at ``WC`` and 36 ps at
``BC``) at its port, enough for the hold margin plus 20 ps, while 150 ps of
setup slack stays on the input's own paths. The delay cells are allowed only
while the hook places them. The flow's repair then runs with a limit of 60
percent for what is left. bk_rtx takes the same hook (``syn/pnr/bk_rtx.mk``),
because without it the stock repair stopped at its limit both in clock tree
synthesis and after global routing.

The clock tree is built balanced, so that every register sees the clock at
about the same time after the edge, and no skew is spent on purpose. The
router's option for this is set in ``tools/pnr.mk``. Left to itself, the
tree builder spends skew where it judges that timing gains. In bk_thr it put
the macros' clock pins 145 to 400 ps after the edge at ``WC`` and delayed
every register behind them to 487 to 516 ps, through chains of up to seven
buffers of fan-out one. The constraints time every port against the ideal
edge, so a flop-driven output loses the register's clock latency from its
472 ps, and an input that reaches a register needs that latency less 50 ps
as hold delay. Balanced, the registers of bk_thr see the clock 349 to 379 ps
after the edge at ``WC`` (194 to 223 ps at ``BC``), the worst setup slack
rises from -244.9 to -101.9 ps, recovery meets (+27.1 ps, from -45.0 ps), the
worst slack between registers rises from 32.6 to 128.0 ps, and hold repair
adds 3,790 buffers instead of 7,465. The tree of a unit without macros, such
as bk_con, was balanced already (297 to 333 ps at ``WC``).

Even a balanced tree leaves a flop-driven output short, because the clock
reaches a register 350 ps or more after the edge and the flop takes about
100 ps more, against 472 ps for the whole path. A unit can therefore take
``syn/pnr/early_clocks.tcl`` as its hook before clock tree synthesis
(``PRE_CTS_TCL`` in its own settings). The hook asks for the clock 250 ps
early at each register that starts one of the worst paths to an output with
less than 470 ps of slack at the ideal clock, where every path into that
register keeps 100 ps of setup slack after the change. The tree builds these
latencies as skew and removes them, so the routed constraints carry none,
and the report check fails a unit whose routed constraints still hold a clock
latency. The registers given an early clock launch their other paths earlier
too, so hold repair pads those paths. In bk_thr 92 registers take the early
clock, and the unit meets every check (setup +24.1 ps at ``WC``). A core
under 200 um on its shorter side gets no early clocks. Its tree takes about
100 ps, so the tree builder can bring no register earlier and delays all the
others instead, which in bk_tx cost a flop-driven output 39.2 ps at ``WC``.
The hook is not set for every unit, because its timing search over all
outputs had not finished after 30 minutes on bk_con, whose ports have 23,000
bits.

Until the clock tree is built, the clear pins of the registers are left
untimed (``syn/pnr/data_pins.tcl`` before the floorplan, taken back by
``syn/pnr/all_pins.tcl`` before clock tree synthesis). The reset nets are not
buffered before placement, and their recovery checks would otherwise steer the
floorplan and placement repairs. From the clock tree on, every pin is timed.

Sign-off check
~~~~~~~~~~~~~~

After the final report, ``syn/pnr/corners.tcl`` writes ``6_corners.rpt``
beside the flow's reports: the worst and total negative setup and hold slack
at each corner, the same for recovery and removal at the clear pins alone,
the worst setup slack between registers, the number of clear pins that a
signal drives and how many of them no timed path reaches, the port count, the
signal nets that have pins but no wire, and the cell and macro counts. The
setup and hold figures cover every endpoint, so a clear pin that sets the
worst removal slack sets the worst hold slack too. Clear pins tied to a
constant (the unused set or reset of a flop) are not counted.
``syn/pnr/check_reports.py`` then fails the unit on any of these:

* a missing report, section or figure, or a line it cannot parse,
* a signal net left without wire,
* a violation left by the detailed router, or any entry in its DRC report,
* negative setup, hold, recovery or removal slack at ``WC`` or ``BC``, or no
  timed path for one of them,
* a clear pin driven by a signal that no timed path reaches,
* a clock at another period than 1,739 ps (``clk``) or 2,560 ps
  (``mac_clk``), or a clock latency left in the routed constraints,
* a port of the routed netlist, other than a clock, without a minimum and a
  larger maximum delay in the routed constraints. The reset ports are
  included, so the check fails a unit whose reset is a false path.

It prints the unit's row, and ``make pnr`` collects the rows of the units that
pass in ``build/pnr/rows.txt``. Run time is the sum of the elapsed times of
the flow's steps, on a machine shared with other jobs.

Equivalence
~~~~~~~~~~~

The equivalence check compares the routed netlist (``6_final.v``) with a
reference written from the RTL with ``SYNTHESIS`` defined, so that the RAM
wrappers become the same macros, which are compared at their pins. Every reset
is held low for one clock (16 for bk_mac) and registers may be merged or
split. Every clock of the unit is listed, and for bk_mac, which has two, the
guard against pulses on clocks and clears is off, so its clock crossings are
not checked by this step. bk_vrx, bk_trx, bk_mac, bk_thr, bk_rxp and bk_csr
are checked one way instead (see Layout results), so that each power-up of the
routed netlist must act as one of the RTL. The stages of the unit's synthesis guide the search.
Only a proof passes. A run that ends without an answer within its budget
(1,800 s) fails.

Layout results
~~~~~~~~~~~~~~

The first runs of bk_trx and bk_csr and the second of bk_con are on the RTL
of commit ``832baa8``, each from a ``ports`` netlist synthesized again on that
commit. The other runs before the second of bk_mac are on the RTL of commit
``a001370``, which their later commits do not change, and differ in the
layout settings and scripts. From the second run of bk_mac on, the Commit column names the RTL
from which the run's ``ports`` netlist was synthesized, and the runs use the
6 um macro halo.
Each unit ran through the steps of ``make pnr-UNIT`` (``pnr-layout-UNIT``,
``pnr-equiv-UNIT`` and ``pnr-check-UNIT``). Area is in um2 and includes the
macros, run time is in minutes, and DRC is the count that the detailed router
leaves.

====== === ======= ======= ====== ======= ==== ===== ======= ============
Unit   Run Commit  Cells   Macros Area    Util DRC   Minutes Equivalence
====== === ======= ======= ====== ======= ==== ===== ======= ============
bk_mac 1   4c4559e 16,573  0      2,401   43 % 0     1.8     no answer
bk_tx  1   a001370 33,309  0      3,702   32 % 0     5.9     proved
bk_bat 1   dee07d2 61,324  0      8,292   46 % 0     9.1     proved
bk_bat 2   1c70ecf 59,767  0      8,187   46 % 0     11.4    proved
bk_ing 1   dee07d2 none    69     25,308  48 % 586   11.5    not run
bk_ing 2   94663c6 none    69     24,501  47 % 572   11.6    not finished
bk_con 1   3b8e696 137,771 0      17,006  47 % 0     17.5    proved
bk_vrx 1   4c4559e 39,229  9      11,385  45 % 0     9.7     proved
bk_rxp 1   403b341 none    32     none    none 2,547 none    not run
bk_trx 1   832baa8 142,517 0      20,250  47 % 0     31.0    proved
bk_csr 1   832baa8 none    8      27,483  47 % 686   31.8    no answer
bk_con 2   83ca05e none    0      15,011  41 % 1     19.4    not run
bk_mac 2   726ae09 19,767  0      2,796   43 % 0     1.1     proved
bk_thr 1   726ae09 81,842  40     148,920 41 % 0     6.6     proved
bk_thr 2   726ae09 81,842  40     148,920 41 % 0     9.4     not run
bk_ing 3   726ae09 none    69     23,267  43 % none  10.5    not run
bk_ing 4   726ae09 102,324 69     26,427  37 % 318   18.9    not run
bk_csr 2   726ae09 none    8      27,921  30 % 355   39.8    not run
bk_rxp 2   726ae09 none    35     14,117  34 % 2,850 35      not run
bk_rxp 3   726ae09 33,293  35     14,090  34 % 0     2.9     not run
bk_vrx 2   4f30869 36,313  9      11,090  44 % 0     4.6     proved
bk_csr 3   4f30869 183,439 8      28,226  30 % 0     12.1    proved
bk_rxp 4   4f30869 33,852  35     14,237  33 % 0     2.5     proved
bk_bat 3   6eccf11 56,020  0      8,023   46 % 0     7.9     proved
bk_vrx 3   13bda74 35,245  9      11,044  44 % 0     4.7     proved
bk_sch 1   c5fd93e 352,580 0      46,924  44 % 0     42.3    proved
bk_tx  2   c5fd93e 33,129  0      3,697   32 % 0     3.9     proved
bk_ing 5   c5fd93e 103,738 69     26,442  37 % 0     13.6    proved
bk_rtx 1   c5fd93e 329,302 160    139,055 23 % 0     57.1    proved
bk_bat 4   c5fd93e 56,020  0      8,023   46 % 0     8.3     proved
bk_con 3   c5fd93e 124,048 0      17,362  42 % 0     14.6    no answer
bk_trx 2   c5fd93e 190,894 0      25,710  55 % 0     26.7    proved
bk_con 4   c5fd93e 157,679 0      19,977  48 % 0     12.5    proved
====== === ======= ======= ====== ======= ==== ===== ======= ============

Slack at the two corners, in ps. Both clocks of bk_mac are included. The last
column is the worst setup slack between registers alone at ``WC``, which the
first runs of bk_tx and bk_bat did not report yet.

====== === ======== ========== ======= ========== ======== ======== ======= ========== ======
Unit   Run WC setup WC setup   WC hold WC hold    BC setup BC setup BC hold BC hold    WC reg
           WNS      TNS        WNS     TNS        WNS      TNS      WNS     TNS        WNS
====== === ======== ========== ======= ========== ======== ======== ======= ========== ======
bk_mac 1   278.8    0          36.7    0          464.9    0        12.5    0          397.0
bk_tx  1   50.8     0          22.6    0          354.5    0        15.4    0          none
bk_bat 1   -80.9    -46,887.6  21.6    0          296.3    0        12.5    0          none
bk_bat 2   -72.3    -29,981.8  15.3    0          299.0    0        12.4    0          97.2
bk_con 1   -35.4    -5,111.5   43.9    0          282.4    0        12.2    0          56.6
bk_vrx 1   13.1     0          30.8    0          342.7    0        10.3    0          186.5
bk_trx 1   -16.6    -97.0      38.7    0          318.2    0        12.0    0          61.2
bk_mac 2   199.2    0          38.7    0          446.5    0        11.5    0          546.1
bk_thr 1   -178.8   -34,859.9  39.9    0          170.4    0        12.2    0          127.3
bk_thr 2   -178.8   -34,859.9  39.9    0          170.4    0        12.2    0          127.3
bk_ing 4   -443.2   -122,670.1 -174.7  -140,837.0 -418.8   -836.8   -112.4  -151,462.3 -186.8
bk_rxp 3   -157.8   -22,562.7  36.6    0          151.3    0        10.8    0          16.2
bk_vrx 2   85.1     0          53.1    0          369.1    0        16.5    0          154.6
bk_csr 3   -74.5    -1,895.6   52.3    0          289.8    0        16.0    0          36.4
bk_rxp 4   -211.8   -44,328.2  47.2    0          157.7    0        15.0    0          13.9
bk_bat 3   -143.3   -257,485.1 34.1    0          256.6    0        16.8    0          -6.8
bk_vrx 3   136.1    0          46.4    0          381.1    0        13.7    0          166.8
bk_sch 1   -1,108.9 -825,284.0 -324.5  -195,985.3 -751.9   -3,010.2 -179.7  -132,424.8 -846.0
bk_tx  2   -477.9   -477.9     28.2    0          -436.6   -436.6   16.5    0          181.0
bk_ing 5   -452.9   -120,328.0 -269.0  -308,769.9 -424.1   -846.7   -144.6  -202,188.8 -141.4
bk_rtx 1   -453.0   -498,344.4 -279.8  -408,545.2 39.4     0        -190.7  -523,061.1 -289.0
bk_bat 4   -143.3   -257,485.1 34.1    0          256.6    0        16.8    0          -6.8
bk_con 3   42.0     0          -197.0  -327,554.7 367.3    0        -96.7   -162,270.6 133.0
bk_trx 2   20.7     0          32.1    0          315.5    0        7.8     0          88.2
bk_con 4   -31.1    -329.1     27.8    0          342.5    0        6.4     0          95.4
====== === ======== ========== ======= ========== ======== ======== ======= ========== ======

bk_mac, bk_vrx and bk_trx meet every layout check on the release RTL: every
net is routed, the router leaves no violation, and setup and hold are met at
both corners. bk_tx met them on the RTL of ``a001370`` and misses on the release
RTL (run 2, below).

bk_bat and bk_con are routed cleanly and meet hold, but miss setup at ``WC``
on paths from their inputs, which start at 60 percent of the period. Between
registers both meet. The second run of bk_bat leaves the ports unbuffered,
which took it from -80.9 ps to -72.3 ps. The second run of bk_con, with the
same change, is described below, and its sign-off figures are those of the
first run. These misses follow those of the
``ports`` synthesis runs (-209.5 ps for bk_bat and -169.8 ps for bk_con, which
synthesis times without wires). In the full design the inputs come from registers of
other units, and whether those paths meet there is not known from a layout of
one unit.

The first run of bk_ing left 586 violations, most of them shorts and spacing
faults on M4 at the pins of the user table macros, which the router reports as
hemmed in by the macros' obstructions and the supply wires. The extraction of
the final report then refused the layout (149 faults), so no sign-off timing
was taken. After clock tree synthesis its worst setup slack was -486.1 ps, on
the path from port to port (``rtx_ing_wr_ready`` to ``ing_bat_valid``) that
already misses in synthesis (-445.4 ps). The second run keeps the rows 4 um
off the macros and leaves the ports unbuffered. Its macros were placed as in
the first run, and it left 572 violations at the same pins, so the extraction
refused it again (148 faults). Its setup slack after clock tree synthesis was
+5.1 ps, so the port-to-port miss of the first run came from the port
buffers. A third run would have to move the macros or their pins away from the
supply straps.

Under the reset mode, the equivalence check of bk_vrx finds a difference at
a write data pin of the beat RAM's last register file (``wdata_in[27]`` of
column 6) in the first clock after reset, and its synthesized netlist shows
the same difference. That pin carries bit 303 of the beat, which is bit 0 of
``copy_user_q``. The register is reset to zero and only ever loads
``BK_OUT_VENUE`` (0) or ``BK_OUT_SESSION_MSG`` (2), so its bit 0 is always
zero, and synthesis turns the matching bit of the wrapper's write buffer into
a constant zero. That buffer has no reset, so in the reference the bit holds
its power-up value until the first write is taken. It reaches the macro only
while the write enable is low, because the enable is the buffer's own valid
bit, which loads in the same clock as the data. No output can show the
difference. The check of bk_vrx therefore runs in the checker's replace mode,
which asks that every power-up of the netlist behave as some power-up of the
reference, and it proved the routed netlist of run 1 equal to the RTL of
``a001370`` in about 2 minutes. The same check (``make pnr-equiv-bk_vrx``
with the unit's synthesized ``ports`` netlist in place of the routed one) also
proved the netlist of the RTL of commit ``832baa8``. The settings that let registers without reset
power up coupled or unseen in the reset mode still find the same difference.

The check of bk_mac gave no answer within its budget of 1,800 s in run 1,
and no relation between the registers was found. Two things stood in the way.
The transmit engine is reset by the last of 12 flops that delay ``mac_rst_n``
(``tx_rst_delay_q``), which have no reset of their own. A reset held for one
clock therefore left the engine unset: the checker counts 269 registers set by
the reset after one clock and 579 after 16, the rest being FIFO words and data
registers without reset. The check now holds the reset for 16 clocks, which
the RTL asks for anyway (``mac_clk`` has to run for 12 clocks after
``mac_rst_n`` falls). From reset, with 16 clocks, the check still found no
relation between the registers within 900 s, nor did it with free registers
paired across the clock crossings. Checked one way, as bk_vrx and bk_trx are,
the routed netlist of run 2 was proved equal to the RTL of ``726ae09`` in
under a minute.

The first run of bk_rxp was stopped in detailed routing for lack of time.
After its first passes the router still left about 2,550 violations and the
count fell slowly. Its setup slack
after clock tree synthesis was +29.0 ps.

bk_trx is routed cleanly and meets hold at both corners, but misses setup
at ``WC`` by 16.6 ps on 37 endpoints, on paths from its inputs (the worst
from ``time_clock_ns``). Between registers it meets by 61.2 ps. Its ``ports``
synthesis run missed by 189.9 ps. Its counter event code (``trx_cnt_id``) has no reset,
and bit 2 is set in every code it loads, so synthesis ties that output to
one. Under the reset mode the check finds the difference at that port in the
third clock after reset, while ``trx_cnt_valid`` is still low, so bk_trx is
checked in the replace mode like bk_vrx, and its routed netlist was proved
in about 3 minutes.

The first run of bk_csr left 686 violations after detailed routing, 584 of
them on M4, most of them spacing faults between port pins at the die's edge
and between signal wires and the supply straps. The extraction of the final
report then refused the layout (17 faults), so no sign-off timing was taken.
After global routing its setup slack was -9.5 ps. Its ``ports`` synthesis
run missed by 228.5 ps. The equivalence check of its routed netlist, which the
extraction does not need, gave no answer within its budget and found no
relation between the registers.

The layouts of bk_trx and bk_csr ran at the same time, each on three cores,
for about half an hour, so their run times are longer than those of a layout
run alone.

The second run of bk_con leaves the ports unbuffered and starts from a
``ports`` netlist synthesized again on ``832baa8`` (69,628 cells, against
137,771 in the layout of run 1). The detailed router left one violation, a
short on M6 between two port wires at the die's edge
(``cfg_ses_nexthop_mac`` and ``trx_rcv_nxt``), and the extraction of the
final report refused the layout (2 faults), so no sign-off timing was taken
and its equivalence was not checked. After global routing its setup slack
was -9.1 ps.

Run 2 of bk_mac, runs 1 and 2 of bk_thr, runs 3 and 4 of bk_ing, run 2 of bk_csr and
run 2 of bk_rxp are on the RTL of commit ``726ae09``, each from a ``ports``
netlist synthesized on that commit, with the 6 um macro halo. They ran on one
or two cores each, beside other layouts and checks.

bk_mac meets every layout check and its routed netlist is proved equal to the
RTL, so it passes.

bk_thr routes without a fault with its 40 macros and meets hold at both
corners, but misses setup at ``WC`` by 178.8 ps on 580 endpoints. Between
registers it meets by 127.3 ps. The worst paths run from registers to output
ports (``thr_bkt_rate``), which met by 428.8 ps in synthesis. The output delay
of 60 percent of the period counts from the ideal clock edge, while the
launching register's clock comes through a tree of 372 to 639 ps on a die of
604 um square, which the 40 macros of the bucket RAM set. The routed netlist
has 4,499 registers without reset, 3,970 of which a port can show within 32
clocks. From reset the check found no relation between the registers within
1,800 s, also with those registers chosen after the reset, so bk_thr is
checked one way like bk_vrx, and its routed netlist was proved equal to the RTL
in about 2 minutes. Run 2 let clock tree synthesis spend up to 200 ps of
useful skew (``CTS_ARGS``). It built the same tree and gave the same figures,
so that setting was not kept, and its equivalence was not checked.

Run 3 of bk_ing, with the 6 um halo, stopped in global routing. About 1,000
nets had to pass a strip 9 um wide between a user table macro, whose pins
faced the die's right edge, and the ports on that edge. Run 4 takes a 10 um
halo and 30 percent utilization. It routes with 318 violations, all on M4 at
the pins of one register file of ``u_stage_data``, whose pin edge faces the
die's right edge 10 um away. They are spacing faults between the wires into
its pins and the ends of the macro's own M4 supply straps, which stop 48 nm
inside that edge. The pins of the user table are clean. The timing of run 4
is far off. Every input that reaches a register misses hold by about the
clock tree's latency (275 to 545 ps) less the port's 50 ps, and hold repair
stopped at its limit after 16,826 buffers, leaving -174.7 ps at ``WC`` and
-112.4 ps at ``BC``. The buffers also cost setup (-443.2 ps at ``WC``, and
-186.8 ps between registers). bk_ing is recorded as a miss after these two
runs, and its equivalence was not checked.

Run 2 of bk_csr, at 25 percent utilization, left 355 violations, 328 of them
on M4 at the pin edge of one counter RAM register file, and the extraction of
the final report refused two shorts, so no sign-off timing was taken. Run 2
of bk_rxp, at 30 percent, still had about 2,850 violations after 15 minutes
of detailed routing, nearly all of them spacing faults on M4 against the
obstruction at the pin edges of its register files, and it was stopped. With
the widened register file views, run 3 of bk_rxp routes without a violation
in 2.9 minutes. It meets hold at both corners and meets by 16.2 ps between
registers, but misses setup at ``WC`` by 157.8 ps on 200 endpoints, the worst
from the descriptor RAM's commit address to the output ``rxp_trx_mss``. Its
tree takes 204 to 420 ps. The equivalence of run 3 was not checked, because
the RTL of bk_rxp changed on main while it ran.

Run 2 of bk_vrx is on the RTL of ``4f30869``, which adds the output buffer
of the response stream. It meets every layout check, with 85.1 ps of setup
slack at ``WC``, and its routed netlist is proved equal to the RTL, so it
passes.

Run 3 of bk_csr and run 4 of bk_rxp are on the RTL of ``4f30869``, which
adds the counter read fix of bk_csr and the registered walker start of bk_rxp,
with the widened register file views. Both route without a violation and
meet hold at both corners, and both are proved equal to the RTL one way.
bk_csr misses setup at ``WC`` by 74.5 ps on 61 endpoints, the worst from the
input ``ing_ut_ack`` into ``csr_user_data_q``, after 5,518 hold buffers on its
input paths, and meets by 36.4 ps between registers. bk_rxp misses by 211.8 ps
on 375 endpoints, the worst from the descriptor RAM's read address to the
output ``rxp_trx_seq``, and meets by 13.9 ps between registers. The check of
bk_rxp from reset finds a difference at a write data pin of the descriptor
RAM in the first clock, for the same reason as in bk_vrx. The wrapper's
write buffer has no reset, and synthesis turns its bits 22 to 24, which only
ever load zero, into constants. bk_csr is checked one way because the check from
reset gave no answer, in 1,800 s on run 1 and in 1,200 s on run 3.

Run 3 of bk_bat is on the RTL of ``6eccf11``, which adds its early latch
change. It routes without a violation, meets hold at both corners and is
proved equal to the RTL from reset, but misses setup at ``WC`` by 143.3 ps on
2,372 endpoints, the worst from the input ``time_clock_ns`` into
``bat_closed_q``, and by 6.8 ps between registers. Its ``ports`` synthesis
run on that commit already missed by 314.1 ps from the inputs and by 63.3 ps
between registers.

Run 3 of bk_vrx is on the RTL of ``13bda74``, the release, which clears the
last flag of a response output entry loaded with no source picked. It starts
from the ``ports`` netlist of that commit (see "Units alone") and ran with
``make PNR_CORES=2 pnr-bk_vrx`` on two cores, beside the netlist simulation
and ``make synth-paths`` of the eighth run. It meets every layout check, with
136.1 ps of setup slack at ``WC`` and 166.8 ps between registers, and its
routed netlist was proved equal to the RTL one way in 42 seconds, so it
passes. The whole target took 7 minutes.

The runs on the release RTL are on commit ``c5fd93e``, whose unit RTL is that
of the release (``13bda74``) for every unit but bk_vrx, and the run of bk_vrx
is on ``13bda74`` itself. They ran side by side on a machine loaded to about
twice its cores, so their run times are longer than those of a layout run
alone.

Run 1 of bk_sch is its first layout. With 13,966 port bits it takes a
utilization of 30 percent, as bk_con does (``syn/pnr/bk_sch.mk``), on a die of
328.7 um. The router leaves no violation and the routed netlist is proved
equal to the RTL from reset, but the unit misses setup and hold at both
corners. The worst setup path at ``WC`` (-1,108.9 ps) runs from port to port,
``trx_snd_una`` to ``sch_bat_erl_grant``, which the constraints give 60
percent of the period on each side, so it misses by 397.8 ps before any logic,
as in its ``ports`` synthesis run (-801.6 ps). Between registers it misses by
846.0 ps, in the first pick level (``u_pick.sch_l1_idx_q`` to ``sch_tx_len``),
which already missed by 784 ps after placement and by 234.9 ps in synthesis.
Hold misses on the inputs (-324.5 ps at ``WC``, ``trx_snd_una`` into
``u_state.sch_una_q``), where the clock tree's 300 to 382 ps of latency meets
a 50 ps input hold budget, and hold repair stopped at its buffer limit after
106,452 buffers.

Run 2 of bk_tx is on the release RTL. Every endpoint meets but one: the reject
event of a speculative order, ``tx_sch_rej_valid``, is driven from the input
``ing_tx_vrd_valid`` through a gate, so the path runs from port to port and
misses by 477.9 ps at ``WC`` and 436.6 ps at ``BC`` however short its logic.
In the full design it runs between the verdict register of bk_ing and the
counter of bk_sch. Hold meets at both corners and the netlist is proved equal
from reset.

Run 5 of bk_ing is its first with the widened register file views, and the
router leaves no violation at the pins of its 69 macros (run 4 left 318). It
misses setup by 452.9 ps at ``WC`` on its two paths from port to port
(``thr_ing_slot`` to ``ing_thr_start`` and ``rtx_ing_wr_ready`` to
``ing_bat_valid``), by 376.5 ps to its outputs, 94.4 ps from its inputs and
141.4 ps between registers, in the ripple adders of the group sum, which meet
by 38.7 ps in synthesis. Hold misses on the inputs (-269.0 ps at ``WC``) after
hold repair stopped at its buffer limit. The check from reset gave no answer
within its budget and found no relation for 354 registers, so bk_ing is now
checked one way, and that check proves it.

Run 1 of bk_rtx is its first layout, with a 10 um macro halo for the one pin
edge of each of its 160 macros, a utilization of 20 percent and unbuffered
ports (``syn/pnr/bk_rtx.mk``), on a die of 784 um. The detailed router clears
36,200 violations, most at the bottom edge among the RTO floor ports and their
hold buffers, to none. It meets setup at ``BC`` but misses at ``WC`` by 453.0 ps
to its outputs (``u_rd.rtx_rowq_rd_q`` to ``rtx_tx_row_data``), where the
clock tree takes 594 to 631 ps, and by 289.0 ps between registers, in a long
add of the timer (``u_tmr.rtx_group_q`` to ``u_tmr.rtx_persist_ok_t2``). Hold
misses at both corners on the inputs (``cfg_ses_min_rto_ns`` into
``u_tmr.rtx_rto_q``), after hold repair stopped at its buffer limit with
68,730 buffers. The check from reset gave no answer, with 284 registers
unpaired, and the one-way check proves it.

Run 4 of bk_bat gives the figures of run 3, as its only RTL change since is
the removal of an unused pick. It still misses setup at ``WC`` by 143.3 ps from
the input ``time_clock_ns`` and by 6.8 ps between registers
(``bat_sch_erl_session`` to ``bat_sch_lat_len``), which its ``ports``
synthesis run already misses by 314.1 ps and 63.3 ps.

Run 2 of bk_trx, with the default settings, meets every check at both
corners, with 20.7 ps of setup slack at ``WC`` (``con_mss`` into
``trx_mss_s2``) and 88.2 ps between registers, and is proved equal one way,
so it passes on the release RTL.

Run 3 of bk_con, with unbuffered ports, meets setup at both corners but misses
hold by 197.0 ps at ``WC`` on 1,876 inputs (``cfg_ses_nexthop_mac`` into
``nexthop_q``, through one cell), because hold repair stopped at its buffer
limit. Run 4 buffers the ports again and meets hold at both corners, but
misses setup at ``WC`` by 31.1 ps on 24 inputs (``cfg_ses_part_base`` into
``part_end_q``), whose paths now carry the port buffer and two hold buffers.
The checks from reset of both gave no answer within the budget, and the
netlist of run 4 is proved equal to the RTL one way, as bk_con is now checked.

The constraints time every port against the ideal edge of its clock, while
from clock tree synthesis on the registers see the tree's latency. On a unit
laid out alone, an output therefore loses the whole latency from its setup
budget, and an input that reaches a register needs about that much hold
delay. On the larger dies the trees take 275 to 640 ps, a sixth to a third of
the period, which sets the worst slack of bk_thr and the hold repair of bk_ing
and bk_csr. In the full design both ends of such a path lie under trees of
similar latency. The layout settings cannot take this out, and the
constraints are not eased here.

Split port budget
~~~~~~~~~~~~~~~~~

These runs use the budgets of the Constraints section: a unit output is due at
its port by 30 percent of the period and held until 50 ps after the edge, a
unit input arrives at 40 percent, and the release of the unit's own reset is
timed to its clear pins. Their netlists are synthesized from the RTL of the
release, bk_mac from commit ``1e1dea1`` and bk_vrx and bk_trx from
``9763764``, whose RTL and constraints are those of ``1e1dea1``. Run 3 of
bk_mac was laid out on ``1e1dea1``, and run 4 laid out the same netlist again
on ``9763764``, whose report also counts the clear pins that no timed path
reaches. Both gave the same figures, so the table shows run 4. Each ran as
``make pnr-UNIT PNR_CORES=2``, one layout at a time, beside other jobs.

====== === ======= ======= ====== ====== ==== === ======= ===========
Unit   Run Commit  Cells   Macros Area   Util DRC Minutes Equivalence
====== === ======= ======= ====== ====== ==== === ======= ===========
bk_mac 4   1e1dea1 19,624  0      2,784  43 % 0   1.2     proved
bk_vrx 4   9763764 35,434  9      11,040 44 % 0   1.9     proved
bk_trx 3   9763764 184,497 0      25,280 54 % 0   15.9    proved
====== === ======= ======= ====== ====== ==== === ======= ===========

Worst slack in ps. The total negative slack is zero wherever the worst slack
is positive.

====== === ====== ==== ======== ======= ====== ==== ======== ======= ======
Unit   Run WC     WC   WC       WC      BC     BC   BC       BC      WC reg
           setup  hold recovery removal setup  hold recovery removal
====== === ====== ==== ======== ======= ====== ==== ======== ======= ======
bk_mac 4   154.6  42.4 854.2    42.4    314.5  14.3 937.3    16.5    497.3
bk_vrx 4   70.5   51.6 240.5    86.7    256.7  11.3 654.7    46.0    288.2
bk_trx 3   -106.9 37.6 10.2     102.8   162.0  11.5 508.9    62.2    25.4
====== === ====== ==== ======== ======= ====== ==== ======== ======= ======

bk_mac and bk_vrx pass every check of the report, and their routed netlists
are proved equal to the RTL one way. Every clear pin that a signal drives has a
timed recovery path (497 in bk_mac, 2,081 in bk_vrx). In bk_mac, ``rst_n``
reaches the clear pins of 72 ``clk`` registers and of the two stages of the
``mac_clk`` reset synchronizer of the flush handshake, and ``mac_rst_n``
reaches those of 185 ``mac_clk`` registers and of the two stages of the
``clk`` synchronizer, so the false path of each reset to the other clock
covers exactly those synchronizers. The worst setup path of both units at
``WC`` now ends at an output, whose budget fell from 40 to 30 percent of the
period (``u_flush.core_run_q[1]`` to ``mac_tx_ready`` in bk_mac,
``vrx_run_q`` to ``vrx_trx_ready`` in bk_vrx). bk_vrx had 136.1 ps in run 3.
The worst removal slack of bk_mac at ``WC`` is also its worst hold slack, from
``rst_n`` into ``underrun_seen_q``.

bk_trx routes without a violation, meets hold, recovery and removal at both
corners with a timed path to all of its 23,311 driven clear pins, and is proved
equal one way, but it misses setup at ``WC`` by 106.9 ps on 3,160 endpoints
(-162,520.4 ps in all), so it fails. Every failing endpoint is an output
port, in 11 buses, 2,048 of them bits of ``trx_rcv_nxt``. The worst path runs
from ``trx_seg_session_q[5]`` through five gates to ``trx_sch_resend_valid``.
Its register sees the clock 286 ps after the edge, and the output is due by
471.7 ps (30 percent of the period less the setup uncertainty), which leaves
186 ps for the register and the gates. Due at 40 percent, as under the
earlier budgets, the same path would meet by about 67 ps. Between registers
bk_trx meets by 25.4 ps, and its synthesis run already estimated a miss of
86 ps at the same output. Its recovery slack at ``WC`` (10.2 ps, from
``rst_n`` into ``trx_snd_wnd_q[47][25]``) is the least of the three units.
The whole target took 1,121 s.

Layout of the repaired RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit whose RTL the repairs changed, and every unit that had not been
laid out with the split port budget, ran through ``make pnr-UNIT`` again,
from its ``ports`` netlist of ``make synth-units``. The Commit column names
the RTL of that netlist. For every unit in the tables but bk_mac it equals
the unit's RTL in the release (``7d48ced``): bk_thr, bk_rtx, bk_vrx and bk_csr
did not change after ``fe3d177``, bk_tx, bk_rxp and bk_trx did not change
after ``630108a``, and bk_ing and bk_bat did not change after ``f6a8267``
(the run of bk_bat names ``42a3190``, whose RTL is that of ``f6a8267``). The
runs of bk_csr, bk_vrx, bk_thr and bk_bat on ``fe3d177`` and of bk_ing on
``630108a`` are left out, because those units changed after them or a later
run replaces them. Two to four layouts ran side by side with two or three
cores each, beside simulation and synthesis jobs. The bk_mac row is from
``857e88f``, where the RST mark takes its pointers from the transmit FIFO.
Its run on ``630108a`` gave 183.0 ps of setup slack at ``WC`` and passed every
check as well.

====== ======= ======= ====== ======= ==== === ======= ===========
Unit   Commit  Cells   Macros Area    Util DRC Minutes Equivalence
====== ======= ======= ====== ======= ==== === ======= ===========
bk_mac 857e88f 19,921  0      2,808   43 % 0   4.8     one way
bk_thr fe3d177 82,503  40     148,896 41 % 0   8.1     one way
bk_ing f6a8267 103,653 69     26,575  37 % 0   15.5    one way
bk_bat 42a3190 53,537  0      7,752   44 % 0   11.1    from reset
bk_rtx fe3d177 337,776 160    139,518 23 % 0   15.2    one way
bk_tx  630108a 32,629  0      3,626   31 % 0   3.5     from reset
bk_rxp 630108a 33,112  35     14,174  33 % 0   3.8     one way
bk_trx 630108a 187,912 0      25,581  54 % 0   7.5     one way
bk_vrx fe3d177 35,846  9      11,084  44 % 0   3.0     one way
bk_csr fe3d177 183,525 8      28,297  30 % 0   5.1     one way
====== ======= ======= ====== ======= ==== === ======= ===========

Worst slack in ps.

====== ====== ====== ======== ======= ====== ====== ======== ======= ======
Unit   WC     WC     WC       WC      BC     BC     BC       BC      WC reg
       setup  hold   recovery removal setup  hold   recovery removal
====== ====== ====== ======== ======= ====== ====== ======== ======= ======
bk_mac 159.6  40.2   728.4    40.2    311.6  13.2   877.9    13.5    702.7
bk_thr -387.7 40.3   353.6    255.0   -26.7  13.2   687.1    113.3   116.2
bk_ing -517.7 -44.4  -19.8    129.9   -104.7 -40.0  551.3    59.2    -517.7
bk_bat -35.4  70.2   237.0    86.8    238.0  29.6   648.6    47.7    188.3
bk_rtx -746.4 -421.2 -143.3   15.1    -245.9 -281.8 511.0    -43.7   -607.3
bk_tx  59.3   33.9   375.0    62.9    259.2  20.1   717.2    37.6    358.7
bk_rxp -295.6 37.7   376.3    291.6   16.9   12.4   723.4    138.3   66.0
bk_trx -71.5  34.7   187.3    99.8    178.2  8.8    619.1    47.0    41.3
bk_vrx 43.4   51.7   373.3    109.2   243.4  11.9   719.0    56.9    203.3
bk_csr -108.3 49.9   -5.5     165.1   143.1  11.0   474.3    88.2    1.4
====== ====== ====== ======== ======= ====== ====== ======== ======= ======

Every unit in the tables routes every net with no router violation, and its
routed netlist is proved equal to the RTL (bk_bat and bk_tx from reset, the
others one way, as the Equivalence section gives). bk_mac, bk_tx and bk_vrx
pass every check of the report. bk_bat passed on ``fe3d177`` (WC setup
+7.7 ps) and misses setup at ``WC`` by 35.4 ps on 2,084 endpoints since its
input register moved into bk_ing. bk_trx (-71.5 ps), bk_csr (-108.3 ps),
bk_rxp (-295.6 ps) and bk_thr (-387.7 ps) miss setup at ``WC`` but meet
between registers, so their misses are at the ports. bk_csr also misses
recovery at ``WC`` by 5.5 ps on 24 clear pins. bk_ing misses by 517.7 ps
between registers, and bk_rtx by 607.3 ps between registers and by
421.2 ps of hold at ``WC``, with recovery and removal misses at both
corners.

bk_con and bk_sch did not reach the report at first. In both, on the
netlists of ``630108a``, the router reported no violation, but extraction in
the final report stopped with two nets touching another net's metal (port
nets such as ``con_nexthop_mac`` and ``cfg_ses_nexthop_mac`` in bk_con,
``con_mss`` and ``sch_snd_max`` in bk_sch), so no timing or equivalence
figure was written. A second run of bk_con at 27 percent utilization stopped
the same way with four such nets, and was backed out. The bk_sch run was on
the scheduler RTL that was later backed out.

A run of bk_con on the RTL of ``7d48ced`` at 30 percent, with those settings,
shows the cause. Its 23,773 pins filled 78 percent of the 30,472 places on a
die of 210.6 um, with a pin on every track of M4 and M6 at the left and right
edges and of M5 and M7 at the top and bottom. No pin overlaps another pin, and
the M6 straps stop at the core, 1 um inside the die. The pin of
``con_nexthop_mac[73]`` was placed 4.2 um along the left edge from its output
buffer, so its wire left the pin on M6, ran down the edge on M7 in the strip
between the die edge and the core, and came back down through M6 on the track
of ``cfg_ses_nexthop_mac[635]``, whose own wire leaves its pin on that track.
Each M4 and M6 track of the strip carries the wire of a pin, so such a wire
has no track of its own on which to turn into the core. This time the router
kept the short as its one violation, and extraction again refused both nets.

The pins of bk_con and bk_sch are therefore spaced 64 nm apart
(``PLACE_PINS_ARGS`` in ``syn/pnr/bk_con.mk`` and ``syn/pnr/bk_sch.mk``).
M6 and M7, whose pitch is 64 nm, keep a pin on every track, while M4 and M5,
at 48 nm, take one on every second track, so a wire from a pin placed away
from its cells always finds a free track beside the pins to turn in on. An
edge then holds about 26 pins per micron instead of 36, so bk_con is laid out
at 15 percent utilization. bk_sch keeps 30 percent. The other units keep the
shared settings, which are unchanged, so they were not laid out again.

Both runs below are on the RTL of ``7d48ced`` (the branch at ``ffda213``,
whose RTL is that of ``7d48ced``) with the settings of ``978f781``, each
through the steps of ``make pnr-UNIT PNR_CORES=3``, side by side on a
machine loaded to three to four times its cores.

====== ======= ======= ====== ======= ==== ====== === ======= ===========
Unit   Commit  Cells   Macros Area    Util Die    DRC Minutes Equivalence
====== ======= ======= ====== ======= ==== ====== === ======= ===========
bk_con 7d48ced 166,073 0      21,232  24 % 297.0  0   35.8    one way
bk_sch 7d48ced 375,161 0      49,478  45 % 334.1  0   52.7    from reset
====== ======= ======= ====== ======= ==== ====== === ======= ===========

Worst slack in ps.

====== ====== ====== ======== ======= ====== ====== ======== ======= ======
Unit   WC     WC     WC       WC      BC     BC     BC       BC      WC reg
       setup  hold   recovery removal setup  hold   recovery removal
====== ====== ====== ======== ======= ====== ====== ======== ======= ======
bk_con -99.1  16.1   134.3    55.9    154.9  -14.0  587.7    15.9    -3.9
bk_sch -891.2 -332.1 -79.6    106.0   -566.1 -187.7 470.0    38.6    -553.1
====== ====== ====== ======== ======= ====== ====== ======== ======= ======

bk_con now routes with no violation, its extraction takes every net, and its
routed netlist is proved equal to the RTL one way in under 3 minutes. Every
one of its 15,797 driven clear pins has a timed path. It fails on timing. It
misses setup at ``WC`` by 99.1 ps on 1,888 endpoints, the worst from
``u_evq_fifo.rd_q[0]`` through three gates and the port buffer to the output
``con_vrx_evt_valid``, the path that synthesis also names as its latest. The
register sees the clock 307 ps after the edge, and the output is due by
471.7 ps. Between registers it misses by 3.9 ps. Hold meets at ``WC``, but
at ``BC`` it misses by 14.0 ps on 692 endpoints (``trx_snd_una[1614]`` into
``ex_outstanding_q``), because hold repair stopped at its buffer limit after
29,191 buffers. Run 4, on the RTL of ``c5fd93e`` at 30 percent, had missed
setup by 31.1 ps and met hold.

bk_sch, whose 13,968 pins take 40 percent of the 34,628 places at the new
spacing, also routes with no violation and its extraction takes every net. Its
routed netlist is proved equal to the RTL from reset in about 3 minutes. It
fails on timing at both corners, as its first layout on the RTL of ``c5fd93e``
did. The worst setup path at ``WC`` (-891.2 ps, 5,931 endpoints) runs from
port to port, ``trx_snd_una[734]`` to ``sch_bat_erl_grant``, which its
``ports`` synthesis run also names. Between registers it misses by 553.1 ps
(``sch_clearing_q[13]`` to ``sch_tx_len[7]``), against 846.0 ps in the first
layout. Hold misses by 332.1 ps at ``WC`` (``trx_snd_una[735]`` into
``u_state.sch_una_q``) and by 187.7 ps at ``BC``, on 495 and 620 endpoints,
after hold repair stopped at its buffer limit (62,311 buffers), and recovery
misses at ``WC`` by 79.6 ps on 16 clear pins (``rst_n`` into
``u_state.sch_later_closed_q``). At ``BC``, setup misses on 5 endpoints by up
to 566.1 ps.

Two changes of the scheduler followed the release. Its grant was taken off
every path from an input (``3ad817a``), and its segments without data carry
una while only the zero-window probe byte lies beyond it (``0bc6ab7``).
bk_sch was laid out on ``69d37be``, which holds both, with the settings
above. The final RTL (``ec7d640``) adds two more changes. Receive events wait
in bk_trx until bk_con's queue has room for them, which changes bk_trx,
bk_con and their wiring in the top, and an RTO expiry in a window of 0 sends
the probe byte again as a one-byte go-back segment at una, which changes
bk_sch. bk_sch, bk_con and bk_trx were laid out on it. bk_rtx did not change,
and the other units have the RTL of their rows above (bk_mac that of
``857e88f``, the rest that of ``7d48ced``). The runs of bk_sch and bk_trx on
``ec7d640`` record commit ``2888b8e``, which differs from it in this document
alone.

Each run went through ``make pnr-UNIT PNR_CORES=3``, at most two side by
side, beside other jobs, with a load of 10 to 15 on the machine's 8 cores.
Minutes count the layout steps alone, without the unit synthesis and the
equivalence check. The worst paths were read from each routed layout with
the queries of ``syn/pnr/worst_paths.tcl``, which ``make pnr-UNIT`` has run
since as ``make pnr-paths-UNIT``, after the equivalence check. To try that step, bk_mac
was laid out again by ``make pnr-bk_mac`` on the RTL of ``ec7d640``. It passes
every check with exactly the slacks of its row on ``857e88f``, and its worst
setup path at ``WC`` runs from ``u_flush.core_run_q[1]`` to
``mac_tx_ready``.

====== ======= ======= ====== ======= ==== ====== === ======= ===========
Unit   Commit  Cells   Macros Area    Util Die    DRC Minutes Equivalence
====== ======= ======= ====== ======= ==== ====== === ======= ===========
bk_sch 69d37be 386,552 0      50,950  45 % 336.9  0   24.8    from reset
bk_sch ec7d640 389,212 0      51,214  46 % 336.6  0   31.4    from reset
bk_con ec7d640 167,665 0      21,600  25 % 297.1  0   9.5     one way
bk_trx ec7d640 190,781 0      25,892  55 % 218.7  0   11.8    one way
====== ======= ======= ====== ======= ==== ====== === ======= ===========

Worst slack in ps.

====== ======= ====== ====== ======== ======= ====== ====== ======== ======= ======
Unit   Commit  WC     WC     WC       WC      BC     BC     BC       BC      WC reg
               setup  hold   recovery removal setup  hold   recovery removal
====== ======= ====== ====== ======== ======= ====== ====== ======== ======= ======
bk_sch 69d37be -518.3 34.3   -44.0    130.9   -50.2  9.6    505.1    53.3    -59.5
bk_sch ec7d640 -563.8 37.4   -51.7    166.6   -86.1  4.9    446.7    81.7    -74.5
bk_con ec7d640 -137.6 -311.5 205.3    172.7   133.7  -180.7 636.1    72.0    99.4
bk_trx ec7d640 -119.4 34.3   144.6    85.8    145.1  11.7   538.8    45.3    43.6
====== ======= ====== ====== ======== ======= ====== ====== ======== ======= ======

Worst path of each failing check, and between registers at ``WC`` where that
misses. Slack in ps.

====== ======= =========== ====== ======================================== ====================================
Unit   Commit  Check       Slack  Start                                    End
====== ======= =========== ====== ======================================== ====================================
bk_sch 69d37be WC setup    -518.3 ``sch_tx_session[3]``                    ``sch_ing_stg_grant``
bk_sch 69d37be WC reg      -59.5  ``u_state.sch_rd_q[21][0]``              ``u_state.sch_closed_reached_q[21]``
bk_sch 69d37be WC recovery -44.0  ``rst_n``                                ``g_win[4].u_win.sch_half_s1[12]``
bk_sch 69d37be BC setup    -50.2  ``sch_tx_session[0]``                    ``sch_tx_valid``
bk_sch ec7d640 WC setup    -563.8 ``sch_tx_session[4]``                    ``sch_ing_stg_grant``
bk_sch ec7d640 WC reg      -74.5  ``g_win[57].u_win.sch_win_below_max_s4`` ``u_pick.sch_l1_idx_q[2][1]``
bk_sch ec7d640 WC recovery -51.7  ``rst_n``                                ``sch_gb_una_q[25]``
bk_sch ec7d640 BC setup    -86.1  ``sch_tx_session[2]``                    ``sch_ing_stg_grant``
bk_con ec7d640 WC setup    -137.6 ``u_evq_fifo.rd_q[2]``                   ``con_vrx_evt_valid``
bk_con ec7d640 WC hold     -311.5 ``ing_con_idle[44]``                     ``idle_q[44]``
bk_con ec7d640 BC hold     -180.7 ``bat_con_empty[29]``                    ``empty_q[29]``
bk_trx ec7d640 WC setup    -119.4 ``trx_clear_mask_d1[60]``                ``trx_rcv_nxt[1942]``
====== ======= =========== ====== ======================================== ====================================

Every run routes every net with no router violation, its extraction takes
every net and a timed path reaches every clear pin that a signal drives. Its
routed netlist is proved equal to the RTL (bk_sch from reset, bk_con and
bk_trx one way, as the Equivalence section gives). No unit passes, because
each misses timing.

On ``69d37be`` the path from ``trx_snd_una`` to ``sch_bat_erl_grant`` is gone,
and the setup miss of bk_sch at ``WC`` fell from 891.2 to 518.3 ps, on 3,037
endpoints. Its ``ports`` synthesis run there has no path from an input to an
output and misses by 44.4 ps at the outputs and 108.9 ps between registers.
The worst path now runs from the register ``sch_tx_session[3]`` through
12 gates and the port buffer to the output ``sch_ing_stg_grant``. The register
sees the clock 395 ps after the edge, and the output is due by 471.7 ps.
Between registers the miss fell from 553.1 to 59.5 ps. Hold meets at both
corners, although hold repair again stopped at its buffer limit in clock tree
synthesis (55,940 buffers). Recovery misses at ``WC`` by 44.0 ps on 51 clear
pins, on paths from ``rst_n`` that carry 14 hold buffers, and setup misses at
``BC`` on 3 endpoints.

On ``ec7d640`` bk_sch misses by a little more. Setup at ``WC`` misses by
563.8 ps on 4,692 endpoints, again worst at ``sch_ing_stg_grant``, from
``sch_tx_session[4]`` through 12 cells and the port buffer with the register's
clock 388 ps after the edge. Its ``ports`` synthesis run misses that output by
53.5 ps, the inputs by 302.0 ps (263.5 ps on ``69d37be``) and 67.3 ps between
registers. In the layout the worst path between registers (-74.5 ps) runs
from the window pipeline of session 57 to the first pick level. Hold meets at
both corners after hold repair stopped at its limit (56,207 buffers).
Recovery misses at ``WC`` by 51.7 ps on 278 clear pins, on paths from
``rst_n`` that carry 13 hold buffers, and setup at ``BC`` by 86.1 ps on 3
endpoints, the worst at ``sch_ing_stg_grant``.

bk_con misses setup at ``WC`` by 137.6 ps on 5,409 endpoints, the worst again
from ``u_evq_fifo.rd_q[2]`` through three gates and the port buffer to
``con_vrx_evt_valid``. Its register now sees the clock 363 ps after the edge,
against 307 ps on ``7d48ced``. Between registers it meets by 99.4 ps, and its
``ports`` synthesis run meets everywhere (40.7 ps, 52.2 ps at the inputs). Hold
misses by 311.5 ps at ``WC`` on 3,433 endpoints and by 180.7 ps at ``BC`` on
6,376, the worst from an input through its port buffer straight into a
register, whose clock comes 368 ps (``WC``) and 229 ps (``BC``) after the
edge. Hold repair stopped at its buffer limit both in clock tree synthesis
(24,390 buffers) and after global routing (29,458 buffers). On ``7d48ced``
hold met at ``WC`` and missed by 14.0 ps at ``BC``.

bk_trx meets hold, recovery and removal at both corners and setup at ``BC``,
but misses setup at ``WC`` by 119.4 ps on 6,450 endpoints, against 71.5 ps on
``630108a``. The worst path runs from ``trx_clear_mask_d1[60]`` through a
buffer, three inverters and a NOR gate to the port buffer of
``trx_rcv_nxt[1942]``, with the register's clock 295 ps after the edge.
Between registers it meets by 43.6 ps. Its ``ports`` synthesis run meets at
the outputs by 260.6 ps and misses by 51.4 ps between registers.

Layout of the release candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

bk_con ran through ``make pnr-bk_con`` on ``89b10b5``, whose bk_con files
equal those of the release candidate (``76f8b4d``), with the hold repair at
its inputs of Settings. The run took 21.7 minutes with two cores, beside
simulation and synthesis jobs.

====== ======= ======= ====== ======= ==== === =========== ======
Unit   Commit  Cells   Macros Area    Util DRC Equivalence WC reg
====== ======= ======= ====== ======= ==== === =========== ======
bk_con 89b10b5 165,826 0      20,977  24 % 0   one way     -6.0
bk_con 040dcce 169,181 0      21,407  24 % 0   one way     20.5
bk_rxp 8a0b23d 35,242  35     14,427  34 % 0   one way     96.2
bk_rtx 8a0b23d 340,010 160    140,371 23 % 0   one way     -593.0
====== ======= ======= ====== ======= ==== === =========== ======

Worst slack in ps.

====== ======= ====== ====== ======== ======= ====== ====== ======== =======
Unit   Commit  WC     WC     WC       WC      BC     BC     BC       BC
               setup  hold   recovery removal setup  hold   recovery removal
====== ======= ====== ====== ======== ======= ====== ====== ======== =======
bk_con 89b10b5 -98.7  35.4   105.1    177.5   155.3  8.5    575.4    75.6
bk_con 040dcce -25.0  31.6   207.0    105.7   200.7  10.3   643.6    45.9
bk_rxp 8a0b23d -358.2 32.9   194.5    294.0   -15.2  13.6   634.3    136.2
bk_rtx 8a0b23d -765.6 -175.4 -84.5    -69.0   -239.4 -135.4 526.2    -71.4
====== ======= ====== ====== ======== ======= ====== ====== ======== =======

bk_con now meets hold at both corners. Its worst setup path at ``WC`` runs from
``state_q[59]`` through the admission term of a held command to the output
``con_ing_accept[59]`` (825 endpoints, -29,645 ps in all). Between registers
the worst path misses by 6.0 ps, from ``ex_session_q`` to ``wb_event_q``. The
BC hold slack of 8.5 ps, between ``u_timer.now1_q`` and ``u_timer.now_q``, is
below the repair margin of 10 ps but positive.

On ``040dcce`` every output of bk_con is driven by a flop, and the write-back
cancel is taken per session. The run took 13.9 minutes with two cores, and
its ``ports`` synthesis run meets by 0.1 ps (59.5 ps at the inputs, 298.8 ps
at the outputs, 48.5 ps between registers in the ``core`` run). Setup at
``WC`` still misses, by 25.0 ps on 717 endpoints (-5,638.5 ps in all), and
meets between registers by 20.5 ps. The worst path runs from ``state_q[54]``
through an inverter and the port buffer to ``con_state[216]``, an output that
was already driven by a flop. Its register sees the clock 319 ps after the
edge and the output is due by 471.7 ps, so a flop-driven output of this
layout has about 25 ps too little for its clock-to-output delay and port
buffer. Hold, recovery and removal meet at both corners.

bk_rxp routes with no violation on a die of 209.7 um, a timed path reaches
each of its 480 driven clear pins, and its routed netlist is proved equal to
the RTL one way. It meets hold, recovery and removal at both corners, and
between registers it meets by 96.2 ps at ``WC`` and 887.3 ps at ``BC``. It
fails on setup, nearly all at the outputs. At ``WC`` it misses by 358.2 ps on
552 endpoints (-115,667.4 ps in all), 550 of them outputs, the worst from the
descriptor RAM's commit address
(``u_buf.u_desc.g_macro.u_macro.commit_addr_q[3]``) through nine gates and the
port buffer to ``rxp_trx_wnd[2]``. That register sees the clock 399 ps after
the edge, and the output is due by 471.7 ps. The other two are registers
reached from the input ``mac_rxp_mark_taken``, which miss by up to 40.6 ps
(``rxp_reply_count_q[1]``). At ``BC`` it misses by 15.2 ps on 12 outputs, the
worst from a read data pin of the descriptor RAM to ``rxp_trx_len[9]``. Its
``ports`` synthesis run meets by 32.0 ps (92.0 ps at the outputs). On
``630108a``, with the RTL of ``7d48ced``, the layout missed by 295.6 ps at
``WC`` and met at ``BC``.

bk_rtx routes with no violation on a die of 787.5 um, a timed path reaches
each of its 28,218 driven clear pins, and its routed netlist is proved equal
to the RTL one way. It misses every check but recovery at ``BC``. The worst
setup path at ``WC`` (-765.6 ps, 4,000 endpoints, -524,666.8 ps in all) runs
from ``u_rd.rtx_rowq_rd_q[0]`` to the output ``rtx_tx_row_last``. Its register
sees the clock 538 ps after the edge, later than the 471.7 ps by which the
output is due. The same path misses by 239.4 ps at ``BC`` (265 endpoints).
Between registers it misses by 593.0 ps at ``WC``, in the long add of the
timer (``u_tmr.rtx_group_q`` to ``u_tmr.rtx_persist_ok_t2``), and meets by
570.1 ps at ``BC``. Of the 4,000 endpoints that miss at ``WC``, 406 are
outputs and 3,594 are registers, and from the inputs the worst path misses by
265.4 ps (``con_init_session[1]`` into ``u_tmr.rtx_rto_q``). Hold misses by
175.4 ps at ``WC`` on 2,176 endpoints and by 135.4 ps at ``BC`` on 3,761, the
worst from the input ``tx_rtx_seg_seq[16]`` through seven gates and two hold
buffers into ``rtx_free_neg0_f3[2]``, whose clock comes 519 ps after the edge.
All 2,176 hold misses at ``WC`` and 3,760 of the 3,761 at ``BC`` start at an
input. The stock hold repair stopped at its buffer limit in clock tree
synthesis (58,790 buffers, with 36,258 endpoints short of hold before it) and
after global routing (70,712 buffers). Recovery misses by 84.5 ps at ``WC`` on
242 clear pins, and removal by 69.0 ps at ``WC`` and 71.4 ps at ``BC`` on 43
and 69, all from ``rst_n``. Its ``ports`` synthesis run misses by 193.1 ps
from the inputs and 216.9 ps between registers. On ``fe3d177``, with the RTL
of ``7d48ced``, the layout missed setup by 746.4 ps and hold by 421.2 ps.

bk_rtx now takes the hold repair of bk_con at its inputs
(``POST_CTS_TCL`` in ``syn/pnr/bk_rtx.mk``, commit ``27d2cfd``). Its run on
that commit, on one core, had reached global routing when these figures were
written. After clock tree synthesis, with wires estimated from the placement,
the hook had put 47,941 delay cells on 5,579 inputs, and the repair behind it
left +2.1 ps of hold slack after 93,010 buffers, below its limit. Setup then
stood at -1,070.6 ps, against -1,088.6 ps at the same step of the run without
the hook. These are not sign-off figures.

bk_trx on ``76f8b4d`` routed with no router violation, but extraction refused
it, because two port wires of ``cfg_ses_delack_ns`` touched another net's
metal with a pin on every track. Its pins are now spaced 64 nm apart as for
bk_con and bk_sch. Its run with that spacing, and the run of bk_sch on
``76f8b4d``, were stopped at clock tree synthesis and global routing, to free
the machine for the continuous-integration run, so neither has figures on this
RTL.

Layout on 2ffad7b
~~~~~~~~~~~~~~~~~

bk_trx and bk_mac changed after their last layouts. bk_trx now splits the
segment end and ``rcv_nxt`` sums of its receive state at the half, and selects
the held stamp of the carried ACK one-hot with its deadline sum split. bk_mac
stops its transmit FIFO writer at 8 beats of the 16 entries, and its
asynchronous FIFO compares both outcomes of a write ahead for the full flag.
Both units were laid out on ``2ffad7b`` by ``make pnr-bk_trx`` and
``make pnr-bk_mac`` with ``PNR_CORES=3``, one after the other, each from a
``ports`` netlist synthesized on that commit and with the settings above. The
machine carried a load of 15 to 27 on its 8 cores. The whole target took 32.5
minutes for bk_trx and 4.1 minutes for bk_mac. The Minutes column counts the
layout steps alone, Die is the edge of the square die in um, and Ports tells
whether the flow put a buffer on every port.

====== ======= ========== ======= ====== ====== ==== ===== === ======= ===========
Unit   Commit  Ports      Cells   Macros Area   Util Die   DRC Minutes Equivalence
====== ======= ========== ======= ====== ====== ==== ===== === ======= ===========
bk_trx 2ffad7b buffered   187,041 0      25,700 54 % 219.5 0   27.6    one way
bk_trx 2ffad7b unbuffered 174,210 0      24,747 52 % 219.5 0   30.7    one way
bk_mac 2ffad7b buffered   19,753  0      2,800  43 % 82.7  0   2.4     one way
====== ======= ========== ======= ====== ====== ==== ===== === ======= ===========

Worst slack in ps. The total negative slack is zero wherever the worst slack
is positive.

====== ========== ====== ====== ======== ======= ====== ====== ======== ======= ======
Unit   Ports      WC     WC     WC       WC      BC     BC     BC       BC      WC reg
                  setup  hold   recovery removal setup  hold   recovery removal
====== ========== ====== ====== ======== ======= ====== ====== ======== ======= ======
bk_trx buffered   -118.9 37.7   81.8     182.9   149.2  10.9   546.8    88.4    42.4
bk_trx unbuffered -100.6 35.6   124.5    135.2   150.0  11.7   574.5    56.3    7.9
bk_mac buffered   154.0  38.6   499.0    38.6    306.3  12.4   769.3    12.8    386.8
====== ========== ====== ====== ======== ======= ====== ====== ======== ======= ======

bk_mac passes every check of the report. Every net is routed, the router
leaves no violation, and a timed path reaches each of its 514 driven clear
pins. Its routed netlist is proved equal to the RTL one way. That proof starts
with ``rst_n`` and ``mac_rst_n`` low together and counts no clock edge while
they are held, although the check asks for 16. Against its run on ``857e88f``
the setup, hold and removal slacks moved by less than 6 ps, while recovery
fell from 728.4 to 499.0 ps at ``WC`` and from 877.9 to 769.3 ps at ``BC``,
and the worst path between registers from 702.7 to 386.8 ps. The worst setup
path at ``WC`` again runs from ``u_flush.core_run_q[1]`` to ``mac_tx_ready``,
and the worst path between registers now ends in the receive FIFO
(``u_rx_fifo.rd_head_q[39]``).

bk_trx routes every net with no router violation, a timed path reaches each of
its 23,354 driven clear pins, and its routed netlist is proved equal to the RTL
one way. It meets hold, recovery and removal at both corners and setup at
``BC``, and between registers it meets by 42.4 ps at ``WC``. Hold needed no
hook. The stock repair in clock tree synthesis stopped at its buffer limit
(30,056 buffers, 6,904 ends short of hold before it) with hold still short by
209.0 ps at ``trx_stamp_q[4][20]``, and the repair after global routing met
hold with 11,520 more buffers.

bk_trx fails on setup at ``WC``, by 118.9 ps on 8,375 endpoints
(-368,717.5 ps in all), against 119.4 ps on 6,450 endpoints on ``ec7d640``.
Every failing endpoint is an output port, and every failing path starts at a
register. Those registers see the clock 312 to 325 ps after the edge, and an
output is due by 471.7 ps. That leaves under 160 ps for the flop (84 to 150 ps
from clock to its inverted output, by its load), the inverter behind it and
the port buffer (32 to 86 ps). Of the failing ends, 6,325 are driven by a flop
with nothing but that inverter, buffers and the port buffer in between, and
they miss by up to 75.8 ps. A change of the logic cannot clear those, because
they have none. The other 2,050 ends have logic between the register and the
port: the clear mask on the 2,048 bits of ``trx_rcv_nxt``, and
``trx_rxp_ready`` and ``trx_sch_resend_valid``. Its ``ports`` synthesis run
meets by 49.3 ps (357.6 ps at the inputs, 246.2 ps at the outputs) and
estimates the layout to miss by 43 ps, at ``trx_rcv_nxt`` from
``trx_clear_mask_d1``.

The failing outputs, with the worst path of each. Slack in ps.

====================== ========= ====== ========================= =====================================
Output                 Endpoints Slack  Start                     Cells to the port
====================== ========= ====== ========================= =====================================
trx_rcv_nxt            2,048     -118.9 ``trx_clear_mask_d1[57]`` buffer, inverter (fanout 10), NOR2,
                                                                  port buffer
trx_rxp_ready          1         -102.2 ``trx_vrx_valid``         NAND3, NOR3, AND2, port buffer
trx_sch_resend_valid   1         -78.6  ``trx_kill_q``            buffer, AND3, port buffer
trx_snd_wnd            1,983     -75.8  ``trx_snd_wnd_q[54][27]`` inverter, port buffer
trx_sch_resend_session 6         -70.2  ``trx_seg_session_q[1]``  buffer, inverter (fanout 5), port
                                                                  buffer
trx_cwnd               2,048     -66.8  ``trx_cwnd_q[25][14]``    inverter, port buffer
trx_snd_una            2,048     -56.4  ``trx_snd_una_q[27][16]`` inverter, port buffer
trx_dupack_pend        27        -53.7  ``trx_dupack_pend_q[5]``  inverter, buffer
trx_rtx_ack_seq        22        -43.8  ``trx_rtx_ack_seq[3]``    inverter, port buffer
trx_rtx_ack_session    6         -40.5  ``trx_cnt_session_q[5]``  inverter, port buffer
trx_ack_pend           64        -31.3  ``trx_ack_pend_q[17]``    inverter, port buffer
19 others              121       -40.8  a flop each               flop-driven
====================== ========= ====== ========================= =====================================

For nine bits of ``trx_rcv_nxt`` the worst path starts at ``trx_rcv_nxt_q``
and misses by up to 89.3 ps through the NOR2 of the mask. The 19 other
outputs go to bk_con, bk_vrx, bk_rtx and the counters, each driven by a flop,
and miss by 5.7 to 40.8 ps.

bk_trx was then laid out again from the same netlist with its ports
unbuffered (``DONT_BUFFER_PORTS`` in ``syn/pnr/bk_trx.mk``), as bk_bat, bk_ing
and bk_rtx are. The setting was committed after the run, so its report names
``2d1b846`` with the settings marked as changed. That commit differs from
``2ffad7b`` in the documents alone. The whole target took 33.9 minutes. The
run routes every net with no violation, a timed path reaches each of the
23,354 driven clear pins, and its routed netlist is proved equal to the RTL
one way. Hold, recovery and removal are met at both corners. The hold repair
in clock tree synthesis again stopped at its buffer limit (26,574 buffers,
299.6 ps short), and the repair after global routing met hold with 18,771
more.

Setup at ``WC`` misses by 100.6 ps on 6,232 endpoints (-193,155.2 ps in all),
every one of them an output. The outputs with logic in front of the port miss
about as before: the 2,048 bits of ``trx_rcv_nxt`` by up to 100.6 ps, now
through four buffers and inverters and the NOR2 of the mask,
``trx_sch_resend_valid`` by 76.5 ps and ``trx_rxp_ready`` by 70.2 ps. Of the
flop-driven outputs, 4,182 still miss, by up to 65.4 ps (``trx_snd_wnd``,
48.9 ps on ``trx_snd_una`` and 48.0 ps on ``trx_cwnd``). The worst of them
sees the clock 325.8 ps after the edge, and its flop takes 113.5 ps to the
inverted output, which leaves 32.4 ps for the inverter and the buffer that
repair put before the port. Between registers the margin fell from 42.4 to 7.9 ps, on the path
from ``trx_seg_session_q[2]`` to ``trx_delack_s2[14]``. The unbuffered ports
are kept for bk_trx, because every failing figure improved and every other
check still passes.

Layout on 38b7506
~~~~~~~~~~~~~~~~~

bk_thr, bk_sch and bk_rtx changed after their last layouts. bk_thr tests the
high word of its bucket sums against zero without a carry chain. bk_sch has
changed in several steps since its layout on ``ec7d640``, the last of them the
grant, staging select and rollback timing of "Scheduler grant and staging
select" and the abort of a pure ACK for a retransmission. Since its layout on
``8a0b23d``, bk_rtx has had its lap step, persist scan and row output paths
cut, its readies driven from flops and its zero-window answer flag cleared at
the session's next commit. bk_mac and bk_tx changed too, for the drop in
bk_mac of a frame that a retransmission cut before its start, which bk_tx
marks. The other units and the include files that they read did not change
after their layouts in the tables above.

The five units were laid out on ``38b7506`` by ``make pnr-UNIT`` with
``PNR_CORES=3``, one after the other in the order bk_thr, bk_sch, bk_rtx,
bk_mac and bk_tx, each from a ``ports`` netlist synthesized on that commit and
with the settings above. The fourteenth run of ``make synth`` shared the
machine with the first of them, and the machine carried a load of 4 to 8 on
its 8 cores. The whole target took 4.8 minutes for bk_thr, 20.0 for bk_sch,
1.3 for bk_mac and 1.6 for bk_tx. The Minutes column counts the layout steps
alone, and Die is the edge of the square die in um. bk_rtx stopped in global
routing and has no row (see below).

====== ======= ======= ====== ======= ==== ===== === ======= ===========
Unit   Commit  Cells   Macros Area    Util Die   DRC Minutes Equivalence
====== ======= ======= ====== ======= ==== ===== === ======= ===========
bk_thr 38b7506 73,054  40     148,154 41 % 603.9 0   3.6     one way
bk_sch 38b7506 394,013 0      51,895  45 % 341.7 0   16.7    from reset
bk_mac 38b7506 20,063  0      2,836   43 % 83.2  0   0.5     one way
bk_tx  38b7506 32,405  0      3,626   31 % 110.1 0   0.9     from reset
====== ======= ======= ====== ======= ==== ===== === ======= ===========

Worst slack in ps. The total negative slack is zero wherever the worst slack
is positive.

====== ====== ====== ======== ======= ====== ====== ======== ======= ======
Unit   WC     WC     WC       WC      BC     BC     BC       BC      WC reg
       setup  hold   recovery removal setup  hold   recovery removal
====== ====== ====== ======== ======= ====== ====== ======== ======= ======
bk_thr -244.9 37.7   -45.0    420.0   72.8   11.5   485.0    205.8   32.6
bk_sch -496.2 30.6   -11.0    139.5   -48.9  8.3    472.8    75.8    -39.2
bk_mac 188.2  43.5   686.2    49.2    318.3  11.8   857.1    11.8    492.0
bk_tx  50.8   22.7   444.4    29.6    261.3  18.1   749.4    27.2    351.8
====== ====== ====== ======== ======= ====== ====== ======== ======= ======

The failing checks, with the worst path of each. Slack and total negative
slack in ps.

====== =========== ========= ========== ====== ==================== ===================================
Unit   Check       Endpoints TNS        Slack  Start                End
====== =========== ========= ========== ====== ==================== ===================================
bk_thr WC setup    287       -21,593.7  -244.9 ``thr_bkt_ack`` flop ``thr_bkt_ack``
bk_thr WC recovery 26        -1,005.4   -45.0  ``rst_n``            ``thr_vb_last_q[20][16]``
bk_sch WC setup    3,330     -302,470.1 -496.2 ``sch_dec_own_s5``   ``sch_tx_valid``
bk_sch WC recovery 42        -296.8     -11.0  ``rst_n``            ``g_win[3].u_win.sch_cwnd_s0[10]``
bk_sch BC setup    3         -118.4     -48.9  ``sch_dec_own_s5``   ``sch_tx_valid``
====== =========== ========= ========== ====== ==================== ===================================

The setup figures cover every endpoint, the clear pins included. The failing
endpoints of setup at ``WC`` fall into these kinds, each counted by its own
worst path:

====== ======= ====================== ================= ========== =====
Unit   Outputs Registers after inputs Between registers Clear pins All
====== ======= ====================== ================= ========== =====
bk_thr 92      169                    0                 26         287
bk_sch 2,586   690                    12                42         3,330
====== ======= ====================== ================= ========== =====

An endpoint whose worst path starts at an input counts as such even where a
path between registers to it also misses, as at ``sch_tx_ctrl_ack[17]``, so
the worst path between registers of bk_sch (-39.2 ps) is not among the 12.

Each of the four units routes every net with no router violation, its
extraction takes every net, a timed path reaches every clear pin that a signal
drives, and its routed netlist is proved equal to the RTL (bk_sch and bk_tx
from reset, bk_thr and bk_mac one way, as the Equivalence section gives).
bk_mac and bk_tx pass every check of the report. bk_thr and bk_sch fail on
timing.

bk_thr misses setup at ``WC`` by 244.9 ps, against 387.7 ps on ``fe3d177``,
and setup at ``BC`` now meets by 72.8 ps (-26.7 ps before). Between registers
it meets by 32.6 ps, down from 116.2 ps. The worst failing end is the output
``thr_bkt_ack``, driven from the flop of the same name through a buffer, an
inverter and the port buffer. That flop sees the clock 507.4 ps after the edge, later than
the 471.7 ps by which the output is due, because the tree takes 242 to 516 ps
at ``WC`` on a die that the 40 macros of the bucket RAM set. The inputs
``ing_thr_chk_session``, ``ing_thr_user`` and ``csr_bkt_venue`` miss by up to
41.6 ps into 169 registers. The worst of these paths
(``ing_thr_chk_session[2]`` into ``thr_vburst_p[5][6]``) carries 20 hold
buffers. Recovery at ``WC``,
which met by 353.6 ps on ``fe3d177``, now misses by 45.0 ps on 26 clear pins,
from ``rst_n`` through 27 hold buffers into ``thr_vb_last_q[20][16]``. The
stock hold repair needed no hook and stayed under its limit, with 3,127
buffers in clock tree synthesis and 4,338 after global routing. The routed
netlist was proved in 17 s. Its ``ports`` synthesis run meets by 62.6 ps
(116.7 ps between registers, 325.3 ps at the outputs) and estimates the
layout to meet by 34 ps.

bk_sch misses setup at ``WC`` by 496.2 ps, against 563.8 ps on ``ec7d640``.
The worst path runs from ``sch_dec_own_s5`` through 11 cells and the port
buffer to ``sch_tx_valid``, and the register sees the clock 385.9 ps after the
edge. ``sch_bat_erl_grant`` (-467.7 ps) and ``sch_ing_stg_grant``
(-467.3 ps) follow, and the same three outputs miss at ``BC`` by up to
48.9 ps. Every bit of ``sch_snd_max`` misses, by up to 205.1 ps. The worst
input path misses by 150.2 ps (``trx_snd_una[222]`` into
``u_pick.sch_rin_done_q``). Between registers it misses by 39.2 ps, from
``sch_block_new_q`` to ``sch_tx_ctrl_ack[17]``, against 74.5 ps before.
Recovery at ``WC`` misses by 11.0 ps on 42 clear pins (51.7 ps on 278 before),
from ``rst_n`` through six hold buffers into
``g_win[3].u_win.sch_cwnd_s0[10]``. Hold meets at both corners, although the
repair in clock tree synthesis stopped at its buffer limit (56,190 buffers,
14,318 ends short of hold before it). The repair after global routing then
met hold with 67,300 more buffers. The tree takes 325 to 397 ps at ``WC``.
The routed netlist was proved from reset in 2 minutes. Its ``ports``
synthesis run misses by 265.6 ps at the inputs and 100.1 ps between
registers, meets at the outputs by 10.6 ps, and estimates the layout to miss
by 206 ps.

bk_rtx did not finish its layout. The stock hold repair in clock tree
synthesis stopped at its buffer limit (59,282 buffers, with 34,369 ends short
of hold before it). The hook then put 42,775 delay cells on 5,412 inputs, and
the repair behind it added 60,052 buffers for the 10,741 ends still short.
The first global route left 10,872 tracks of overflow, and after the repair of
the design the router routed every net anew. The repair of setup and hold
after it ran for 25 minutes, inserted 19,479 hold buffers, and
stopped with hold short at some ends and setup missing on 1,847 ends (worst
-758.6 ps, from ``cfg_ses_max_rto_ns[307]`` into
``u_tmr.rtx_range_high_lt_q[9]``). Routing again after that left 279,862
tracks of overflow, up to 270 percent of the capacity near (377.3, 751.3) um
on a die of 787.5 um, and global routing stopped with a congestion error,
44.4 minutes after the target started. ``make pnr-bk_rtx`` therefore ran
neither its equivalence check, nor its worst paths, nor its report check, and
bk_rtx has no sign-off figure on this RTL. Its ``ports`` synthesis run misses by 130.0 ps
at the inputs and 98.3 ps between registers, meets at the outputs by
309.5 ps, and estimates the layout to meet by 8 ps.

bk_mac meets every check, with 188.2 ps of setup slack at ``WC`` against
154.0 ps on ``2ffad7b``, worst again from ``u_flush.core_run_q[1]`` to
``mac_tx_ready``. Its routed netlist is proved
one way in 9 s, and that proof again counts no clock edge while ``rst_n`` and
``mac_rst_n`` are held low. bk_tx meets every check with 50.8 ps of setup
slack at ``WC``, from ``tx_read_id[0]`` to ``tx_ing_row_ready``, against
59.3 ps on ``630108a``, and its routed netlist is proved from reset in 7 s.
Its ``ports`` synthesis run misses by 113.4 ps at the inputs, which the
routed layout meets.

What was not run
----------------

* Layouts of bk_mac, bk_tx and bk_vrx with the pin spacing of bk_con and
  bk_sch, which is set in those two units' own settings alone.
* ``make pnr`` on the whole list in one call. The units ran through the steps
  of ``make pnr-UNIT``, several side by side (see Layout results).
* The equivalence check of a netlist of the whole design against its RTL.
  Routed netlists were checked unit by unit.
* ``make synth-units`` on the whole list between the second full run and the
  seventh. In between, only bk_csr, bk_vrx, bk_ing and bk_rtx were
  synthesized alone again, and bk_rtx only in its ``core`` run.
* ``make synth-inputs`` on the ``ports`` runs of ``c5fd93e``.
* The checks from reset of bk_thr, bk_mac, bk_csr, bk_ing, bk_rtx and bk_con
  with a budget above 1,800 s.
* The top-level tests other than ``first``, ``measure-latency-on`` and
  ``resets`` on the netlist of the seventh run. The harness runs it at about
  256 core cycles a second, so most tests would take hours.
* ``make synth-units`` and ``make synth-inputs`` on ``13bda74`` for every
  unit but bk_vrx. Their RTL is that of ``c5fd93e``.
* ``make gate-reset GATE_BLOCK=bk_mac`` on ``13bda74``, because bk_mac did not
  change after ``c5fd93e``.
* The top-level tests other than ``first``, ``measure-latency-on`` and
  ``resets`` on the netlist of the eighth run.
* Layouts on the split port budget of every unit but bk_mac, bk_vrx and
  bk_trx. The figures of the other units are from the earlier budgets.
* A layout of the top with the report check. The top's reset ports are
  false paths, which the check, written for units, would count as ports
  without delays.
* Layouts on ``13bda74`` of every unit but bk_vrx. The layouts of the other
  units are on RTL that equals that of ``13bda74`` (``c5fd93e`` for bk_sch,
  bk_tx, bk_ing, bk_rtx, bk_bat, bk_con and bk_trx, ``726ae09`` for bk_mac and
  bk_thr, and ``4f30869`` for bk_csr and bk_rxp, whose files and the include files
  they read did not change since).
* On the RTL of the release (``7d48ced``): ``make gate-test``, which was
  started on the netlist of the tenth run and stopped when the scheduler
  change was backed out, and ``make synth-paths``.
* Layouts on ``ec7d640`` of the units other than bk_sch, bk_con, bk_trx and
  bk_mac. Their RTL did not change after the runs in the tables (those of
  ``7d48ced``).
* A layout of bk_trx on ``69d37be``, whose bk_trx is that of ``7d48ced``.
  Its figures on the release RTL are those of its run on ``630108a``.
* Layouts on ``76f8b4d`` of bk_sch, bk_trx and bk_mac, whose RTL changed
  after their last layouts (bk_sch and bk_trx were started and stopped, see
  Layout of the release candidate), and therefore the sign-off of those units
  on this RTL.
* A finished layout of bk_rtx with the hold repair at its inputs. Its run on
  ``27d2cfd`` had not finished when these figures were written, and its run
  on ``38b7506`` stopped in global routing.
* A layout of bk_sch on ``2ffad7b``. Its next layout is on ``38b7506``.
* ``make synth-paths`` and the top-level tests other than ``first`` on the
  netlist of ``76f8b4d``.
* The equivalence check, worst paths and report check of bk_rtx on
  ``38b7506``, because its layout stopped in global routing, and therefore a
  sign-off of bk_rtx on that RTL. Its last finished layout is on ``8a0b23d``.
* ``make pnr`` on the whole list on ``38b7506``, and layouts on it of the
  units other than bk_thr, bk_sch, bk_rtx, bk_mac and bk_tx, whose RTL did
  not change.
* The top-level tests and ``make gate-reset`` on the netlist of the
  fourteenth run.

bk_tx on ecf1f49
----------------

bk_tx was laid out again on commit ``ecf1f49``, whose bk_tx has the four-bit
end-around adds of the checksum (``make pnr-bk_tx`` with ``PNR_CORES=2``,
14.9 minutes on a loaded machine). It passes every check of the report.

========================= ============ ============
Check                     WC (ps)      BC (ps)
========================= ============ ============
Setup                     +52.8        +257.6
Hold                      +33.8        +17.1
Recovery                  +411.7       +748.8
Removal                   +62.3        +34.8
Between registers         +244.6
========================= ============ ============

It has 32,616 cells on 3,657 um2 at 31 percent utilization, no router
violation, and the routed netlist is proved equal to the RTL from reset.

Clock tree settings on 74c8953
------------------------------

These runs took the RTL of ``74c8953`` with the balanced clock tree, each by
``make pnr-UNIT`` with ``PNR_CORES=2``, one after another on a machine with a
load of 9 to 40 on its 8 cores. bk_thr ran once with the early clocks of
``syn/pnr/early_clocks.tcl`` and once without, and bk_tx once with the early
clocks before small cores were left out. The Minutes column counts the layout
steps alone. Every run routes with no router violation, and every routed
netlist is proved equal to the RTL, one way for bk_thr, bk_mac and bk_vrx as
the Equivalence section gives.

=========== ======== ======= ====== ==== ====== ======= ===== ==== ======= ======= =======
Unit        Early    Cells   WC     WC   WC     WC      BC    BC   WC reg  Tree    Minutes
            clocks           setup  hold recov. removal setup hold         (WC)
=========== ======== ======= ====== ==== ====== ======= ===== ==== ======= ======= =======
bk_thr      none     69,188  -101.9 39.8 27.1   399.2   142.1 11.5 128.0   349-379 5.2
bk_thr      92 regs  70,509  24.1   43.5 56.4   403.0   257.8 12.7 122.3   387-414 7.3
bk_con      none     178,277 -58.2  35.7 231.9  154.6   177.2 9.2  -9.4    367-384 14.5
bk_tx       255 regs 39,338  -39.2  24.3 141.4  98.7    211.2 20.2 204.6   104-358 4.6
bk_tx       none     32,616  52.8   33.8 411.7  62.3    257.6 17.1 244.6           2.8
bk_vrx      none     35,846  43.4   51.7 373.3  109.2   243.4 11.9 203.3           4.4
bk_mac      none     20,063  188.2  43.5 686.2  49.2    318.3 11.8 492.0           1.5
bk_timebase none     1,760   213.4  26.7 577.0  35.5    346.8 18.3 374.0           0.3
bk_rst_sync none     11      311.6  38.4 978.7  38.4    397.4 10.6 1,558.3         0.3
=========== ======== ======= ====== ==== ====== ======= ===== ==== ======= ======= =======

Slack in ps. The Tree column gives the clock latency at the registers of
bk_thr at ``WC`` (for the run with early clocks that of the other
registers, while the 92 see it 180 to 196 ps after the edge), and for bk_tx
with early clocks and for bk_con the range that the tree builder reported.
bk_thr with early clocks, and bk_vrx, bk_mac, bk_tx, bk_timebase and
bk_rst_sync without them, pass every check. bk_mac and bk_tx give the
same figures as their runs on ``38b7506`` and ``ecf1f49``, whose trees were
balanced already.

bk_con loses by the balanced tree. Its tree was balanced before, and now has
one level more and reaches the registers 15 to 20 ps later by the tree
builder's estimate (367 to 384 ps against 352 to 364 ps at ``WC``). Setup at
``WC`` misses by 58.2 ps on 5,135 endpoints, against 46.3 ps on 1,785 on the
stock tree, worst at the flop-driven output ``con_state[23]``, while between
registers it misses by 9.4 ps against 22.9 ps. The input hook placed 34,742
delay cells (32,055 before) and hold repair 35,509 buffers (32,968 before).
Hold, recovery and removal meet at both corners.

bk_rxp, bk_thr and bk_csr on the balanced tree
----------------------------------------------

bk_rxp now drives every output from a flop. The descriptor FIFO takes the
word that the RAM reads into a register of its own as ``rxp_trx_valid``
rises, so no read data pin of the descriptor RAM reaches a port, and the
reply queue registers its head, ``rxp_sch_rst_valid`` and
``rxp_sch_rst_wait`` from its next state. The segment fields therefore change
as valid rises rather than a cycle earlier, which bk_trx does not see,
because it reads them only when it takes a segment. The RTL of bk_thr and
bk_csr is unchanged.

Each unit was laid out by ``make pnr-UNIT`` with ``PNR_CORES=2`` and the
balanced clock tree, one at a time, on a machine shared with other layouts.
bk_rxp and bk_thr have their ports unbuffered (``syn/pnr/bk_rxp.mk``,
``syn/pnr/bk_thr.mk``). bk_csr ran once unbuffered and once with the settings
above.

====== ======= ========== ======= ====== ===== === ======= ===========
Unit   Commit  Ports      Cells   Macros Die   DRC Minutes Equivalence
====== ======= ========== ======= ====== ===== === ======= ===========
bk_rxp ef45763 unbuffered 29,165  35     210.6 0   4.6     one way
bk_thr bf0785e unbuffered 68,791  40     603.9 0   5.5     one way
bk_csr 14a7825 unbuffered 163,500 8      313.0 0   22.2    one way
bk_csr 6b36b81 buffered   193,653 8      313.0 0   13.4    one way
====== ======= ========== ======= ====== ===== === ======= ===========

Worst slack in ps.

====== ========== ====== ====== ======== ======= ====== ====== ======== ======= ======
Unit   Ports      WC     WC     WC       WC      BC     BC     BC       BC      WC reg
                  setup  hold   recovery removal setup  hold   recovery removal
====== ========== ====== ====== ======== ======= ====== ====== ======== ======= ======
bk_rxp unbuffered 112.5  44.5   358.6    203.4   275.0  12.3   709.6    95.5    279.7
bk_thr unbuffered -66.3  38.5   68.5     307.1   163.0  9.6    558.2    146.4   99.9
bk_csr unbuffered -140.7 51.2   244.6    119.3   119.1  11.2   663.8    67.0    -11.5
bk_csr buffered   -103.4 45.6   -53.1    236.6   144.8  16.7   527.3    111.6   29.3
====== ========== ====== ====== ======== ======= ====== ====== ======== ======= ======

bk_rxp passes every check of the report. Its tree takes 220 to 236 ps at
``WC``, and the worst setup path runs from the valid flop of the descriptor
FIFO to ``rxp_trx_valid``.

bk_thr misses setup at ``WC`` by 66.3 ps on 91 endpoints, every one an output
driven by a flop. The worst runs from ``thr_vrd_session[5]``, whose clock
arrives at 333.6 ps, over about 120 ps of wire and buffers from the register
cluster between the macros to the pin. Its recovery now meets. An earlier
run, with the die shrunk to 45 percent utilization and the venue buckets
taken off the reset, put the tree later (the worst output flop at 429.9 ps)
and missed by 187.7 ps, so the die stays at 40 percent and the RTL stays as
it was.

bk_csr misses setup at ``WC`` on the ``cfg_*`` outputs with either setting,
by 103.4 ps with buffered ports, where the configuration flop sees the clock
at 327.0 ps. Buffered ports also miss recovery at ``WC`` by 53.1 ps on 164
clear pins, in the hold buffers on ``rst_n``. Unbuffered ports meet recovery,
but miss setup by 140.7 ps and between registers by 11.5 ps, on the register
read select (``csr_rd_addr_q`` to ``csr_rd_global_q``), so the ports of
bk_csr stay buffered.

With the early clocks before outputs, and the hook named in
``syn/pnr/bk_thr.mk`` with its ports buffered again, bk_thr passes every check
of the report (commit ``05d0ebb``, 70,509 cells, 7.2 minutes). The hook gives
92 registers an early clock. Setup meets by 24.1 ps at ``WC`` and 257.8 ps at
``BC``, hold by 43.5 and 12.7 ps, recovery by 56.4 and 554.6 ps, removal by
403.0 and 187.6 ps, and the paths between registers by 122.3 ps at ``WC``. The
routed netlist is proved equal to the RTL one way.

bk_rxp, laid out again on ``05d0ebb`` with main's early clocks (549
registers) and its ports unbuffered, passes every check as well: setup meets
by 74.4 ps at ``WC`` (``mac_rx_valid`` into ``rxp_mac_hit_s1``) and 290.8 ps
at ``BC``, hold by 45.6 and 15.0 ps, recovery by 254.0 and 651.7 ps, removal
by 313.2 and 154.5 ps, and the paths between registers by 139.9 ps. It has
31,987 cells, and its routed netlist is proved equal to the RTL one way.
bk_csr was not laid out again with the early clocks.

A flop-driven output of these dies is due 471.7 ps after the edge and takes
85 to 113 ps from the clock to the flop's output, so it meets only with its
flop's clock near 330 ps or less and the flop close to its pin. Every output
of bk_thr and bk_csr that fails is of that kind.

Layout of the final RTL
-----------------------

This section gives, for each block that ``make pnr`` lays out, the layout
that stands for the RTL and settings of this commit. ``make pnr`` itself was
not run on the whole list. Each row is the last ``make pnr-UNIT`` run on the
block's present RTL with its present settings, on a machine shared with other
layouts. Every block is laid out on the balanced clock tree
(``-max_skew 0``). Runs made before ``-latency_as_skew`` joined that setting
are counted as the same settings, because that option changes nothing where
no register asks for an early clock. bk_thr is the only block that takes the
early clocks of ``syn/pnr/early_clocks.tcl``.

=========== ======= ====== ====== ======== ====== ====== ====== === ============ ======
Block       Commit  WC     WC     WC       BC     BC     WC reg DRC Equivalence  Result
                    setup  hold   recovery setup  hold
=========== ======= ====== ====== ======== ====== ====== ====== === ============ ======
bk_mac      74c8953 188.2  43.5   686.2    318.3  11.8   492.0  0   one way      pass
bk_tx       74c8953 52.8   33.8   411.7    257.6  17.1   244.6  0   from reset   pass
bk_vrx      74c8953 43.4   51.7   373.3    243.4  11.9   203.3  0   one way      pass
bk_timebase 74c8953 213.4  26.7   577.0    346.8  18.3   374.0  0   from reset   pass
bk_rst_sync 74c8953 311.6  38.4   978.7    397.4  10.6   1558.3 0   from reset   pass
bk_thr      05d0ebb 24.1   43.5   56.4     257.8  12.7   122.3  0   one way      pass
bk_rxp      ef45763 112.5  44.5   358.6    275.0  12.3   279.7  0   one way      pass
bk_bat      df4c375 5.1    84.9   154.8    247.3  31.4   52.8   0   from reset   pass
bk_csr      6b36b81 -103.4 45.6   -53.1    144.8  16.7   29.3   0   one way      miss
bk_con      74c8953 -58.2  35.7   231.9    177.2  9.2    -9.4   0   one way      miss
bk_trx      74c8953 -100.6 35.6   124.5    150.0  11.7   7.9    0   one way      miss
bk_ing      7c84f92 -41.5  35.9   79.4     197.8  8.1    8.4    1   one way      miss
bk_sch      2cec606 -176.9 -8.9   -24.4    104.3  -18.4  -51.8  0   from reset   miss
bk_rtx      433d578 -339.7 39.7   -50.6    12.9   12.1   -51.8  0   one way      miss
=========== ======= ====== ====== ======== ====== ====== ====== === ============ ======

Worst slack in ps. Removal meets at both corners on every block. Every
block routes every net and its routed netlist is proved equal to its RTL. bk_trx was not laid out on the
balanced tree, so its row is the run on the tree of before, which for bk_trx
was balanced already (333 to 341 ps at ``WC``).

Which rows are not of the present RTL and settings:

* bk_ing: the row is its final RTL with the present settings (84,694 cells),
  which misses setup at ``WC`` by 41.5 ps on 318 ends, from the input
  ``rtx_ing_free_seq`` into ``ing_free_q``, and has one router violation, a
  rectangle of the VDD net on M5 at (83.0, 144.1) um. Its best layout was
  on ``df4c375``, before the one-hot profile selects and the rows 5 um off
  the macros: -26.0 ps at ``WC`` on 6 ends (``cfg_ses_profile`` into
  ``ing_plen_s2``), with no violation.
* bk_con and bk_trx: their RTL is that of ``74c8953``.
* bk_rxp: the row is on ``ef45763``, whose RTL of bk_rxp is the present one,
  with its ports unbuffered. A later run with early clocks on every unit
  passed too (+74.4 ps at ``WC``).

The blocks that miss do so at flop-driven outputs and at the paths that hold
repair lengthens. Each register of a die over 200 um sees the clock 300 to
580 ps after the edge, a flop takes 85 to 113 ps from clock to output, and an
output is due 471.7 ps after the edge. The early clocks mend this on bk_thr,
but their search for the registers before outputs did not finish within
30 minutes on bk_con and bk_sch, whose ports number 23,773 and 14,032 bits,
and on bk_ing they cost more hold padding than they saved. On bk_rtx (555 to
581 ps) and bk_csr they were not tried. bk_sch also misses hold at both
corners on inputs of ``trx_snd_una`` and recovery on 44 clear pins, and bk_rtx
and bk_csr miss recovery at ``WC`` through hold buffers on ``rst_n``.

Changes of this round, unit by unit:

* bk_sch drives every output from a flop of its own, the offer and the
  staging and early grants registered from the next state of their terms,
  and two input paths are shorter. Its ports synthesis went from -265.6 to
  -210.1 ps at the inputs, from -100.1 to -5.8 ps between registers and from
  +10.6 to +351.6 ps at the outputs. Its layout runs at 40 percent
  utilization with only its inputs buffered. The change was not proved
  equal to the earlier RTL (no answer within 1,800 s).
* bk_rtx tiles its lanes and prefix sums with 36 macros of 2,048 words in
  place of 160, which takes its die from 787 to 550 um, samples the
  per-session settings and send windows at the falling edge (bk_rtx in
  ``doc/microarchitecture.rst``), which took its input delay cells
  from 31,277 to 370 and let it route, and takes the signs of the free-space
  compare from compares. It now routes at 50 percent utilization. The
  partition end added in s2 was not proved equal to the earlier RTL.
* bk_ing and bk_bat: the outputs of bk_ing are loaded from next state and
  its user table word is registered (Order path in
  ``doc/microarchitecture.rst``), and bk_bat's input paths are shorter. Every
  change but the user table word was proved equal to the earlier RTL from
  reset.
* bk_rxp registers its descriptor word and its reply outputs, so every output
  leaves a flop.

Not run on the final RTL:

* ``make pnr`` on the whole list in one call, and a clean checkout's
  ``make synth`` followed by ``make pnr``.
* ``make synth-units`` and ``make synth-paths``. ``make synth`` was run
  (-142.3 ps at the core clock, +99.2 ps at the MAC clock).
* ``make gate-reset`` and ``make gate-test``.
* Layouts of bk_csr and bk_rtx with the early clocks, and of bk_sch with the
  input hold hook of bk_con.
* A proof that the RTL of bk_sch, bk_rtx and bk_rxp acts at their ports as
  the RTL of ``74c8953`` did. For bk_sch, and for bk_rtx's partition end,
  the check gave no answer, and bk_rtx's falling-edge copy cannot be put
  against the earlier RTL in that check. bk_rxp's descriptor word changes
  what its segment ports show while their valid is low. These rest on the
  unit and top-level tests.
