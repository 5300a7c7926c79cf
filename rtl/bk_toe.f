rtl/bk_toe.v
rtl/bk_rst_sync.v
rtl/bk_sync2.v
rtl/bk_ram_1p.v
rtl/bk_ram_1w1r.v
rtl/bk_async_fifo.v
rtl/bk_timebase.v
rtl/bk_timebase_counter.v
rtl/bk_csr.v
rtl/bk_csr_counters.v
rtl/bk_mac.v
rtl/bk_mac_flush.v
rtl/bk_mac_tx.v
rtl/bk_mac_rx.v
rtl/bk_mac_crc.v
rtl/bk_ing.v
rtl/bk_ing_drain.v
rtl/bk_thr.v
rtl/bk_thr_dt.v
rtl/bk_thr_mul.v
rtl/bk_thr_fin.v
rtl/bk_bat.v
rtl/bk_sch.v
rtl/bk_sch_win.v
rtl/bk_sch_state.v
rtl/bk_sch_pick.v
rtl/bk_sch_ctrl.v
rtl/bk_sch_done.v
rtl/bk_tx.v
rtl/bk_tx_hdr.v
rtl/bk_rtx.v
rtl/bk_rtx_rd.v
rtl/bk_rtx_tmr.v
rtl/bk_rxp.v
rtl/bk_rxp_opt.v
rtl/bk_rxp_buf.v
rtl/bk_trx.v
rtl/bk_trx_seg.v
rtl/bk_vrx.v
rtl/bk_con.v
rtl/bk_con_fifo.v
rtl/bk_con_hash.v
rtl/bk_con_timer.v
rtl/bk_con_next.v
