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
read multiplexer that a registered row number drives.

====== =================== ======== ================ ================== =====
Unit   Instance            Type     Words x bits     Macro              Count
====== =================== ======== ================ ================== =====
bk_thr u_bucket_ram        one-port 16,384 x 170     fakeram7_2048x39   40
bk_ing u_user_table        one-port 16,384 x 11      fakeram_512x8      64
bk_ing u_stage_data        1w1r     128 x 256        fakeregfile_128x64 4
bk_ing u_stage_time        1w1r     128 x 64         fakeregfile_128x64 1
bk_rtx g_lane[0..3].u_lane one-port 4 x (8,192 x 64) fakeram_256x64     128
bk_rtx u_side              one-port 8,192 x 16       fakeram_512x8      32
bk_rxp u_ring              1w1r     2,048 x 64       fakeregfile_128x64 16
bk_vrx u_partial_ram       one-port 512 x 256        fakeram7_256x256   2
bk_vrx u_beat_ram          1w1r     16 x 305         fakeregfile_32x46  7
bk_csr u_counter_ram       1w1r     1,024 x 32       fakeregfile_128x64 8
====== =================== ======== ================ ================== =====

``u_stage_meta`` of bk_ing (128 x 29), ``u_desc`` of bk_rxp (16 x 144) and the
other small arrays are built from flip-flops. In all, 302 macros are placed.

No register file is deeper than 128 words, so the 1,024 x 32 counters and the
2,048 x 64 receive ring are stacks of 8 and 16 fakeregfile_128x64 with a read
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
  netlist therefore needs models of its own for the macros.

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
Core ports                 60 percent of the period outside, 50 ps hold
25GMII ports               50 percent of the ``mac_clk`` period outside
Port drive and load        BUFx2_ASAP7_75t_R, 2 fF
Fan-out limit              20
Clock crossings            1,739 ps without clock latency, no hold check
Resets                     ``rst_n`` and ``mac_rst_n`` false paths
========================== ===============================================

A port between two units gets the budget of a top-level port, so two units
that meet there leave a fifth of the period to the wire. Because every
crossing goes through a Gray-coded FIFO or a synchronizer, it is held to one
core period so that a Gray pointer settles before the next edge of either
clock. Reset paths are left to the layout, which buffers the resets.

Running synthesis
-----------------

=================== ============================================================
Target              What it does
=================== ============================================================
make synth          synthesizes ``bk_toe`` into ``build/syn/bk_toe``
make synth-units    synthesizes each unit twice into ``build/syn/units``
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

The figures in this section were measured before the RTL of bk_rtx, bk_sch,
bk_con, bk_rxp, bk_trx and bk_vrx was re-timed. After it, ``make synth-units``
gave these slacks between registers, in ps: bk_rtx -96.3, bk_sch +46.0,
bk_con -2.5, bk_rxp -44.6, bk_trx -33.0 and bk_vrx +49.4. The full design was
not synthesized again.

The tables give the worst setup slack in ps for all paths of a clock, for
paths between registers and macros (reg), from input ports (in) and to output
ports (out), then the slack of ``clk`` by the layout estimate of the synthesis
tool. A
``none`` means that no path of that kind is timed, and ``-`` that the block
has no such clock. Area is in um2 and includes the macros.

Full-size top (``make synth``, ports timed):

====== ====== ====== ====== ======== ====== ======= ====== ======= ======= =========== ========
Block  Cells  Flops  Macros Area um2 clk    clk reg clk in clk out mac_clk mac_clk reg Estimate
====== ====== ====== ====== ======== ====== ======= ====== ======= ======= =========== ========
bk_toe 824686 191889 302    384964.1 -802.2 -802.2  -421.0 204.8   -44.3   -44.3       -737
====== ====== ====== ====== ======== ====== ======= ====== ======= ======= =========== ========

The top misses ``clk`` by far, so synthesis aims the whole clock lower and
many paths miss by up to the worst. Its ten worst paths end at
``u_sch.sch_tx_seq`` (from ``u_con.u_ctrl_fifo.rd_q``, ``u_sch.sch_frames_q``
and ``u_sch.g_win[*].u_win.sch_win_resend_len_s4``) and at
``u_rtx.rtx_free_below_f3`` (from ``u_rtx.rtx_free_ses_f2``).

Logic between registers alone (``core`` runs of ``make synth-units``):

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

Ports timed at the budget of the constraints (``ports`` runs):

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


What was not run
----------------

* ``make pnr`` (place and route), the fast corner and hold timing.
* The equivalence check of any netlist against its RTL.
* A simulation of a synthesized netlist. It needs macro models (see PDK
  caveats).
* ``syn/config.mk`` (layout settings) has not been run.
