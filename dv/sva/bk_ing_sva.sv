// bk_ing bound checker

module bk_ing_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [255:0] s_ord_tdata,
    input logic [ 31:0] s_ord_tkeep,
    input logic         s_ord_tlast,
    input logic         s_ord_tvalid,
    input logic         s_ord_tready,
    input logic [  1:0] s_ord_tuser,
    input logic [  5:0] s_ord_tdest,
    input logic         thr_ing_slot,
    input logic         ing_thr_start,
    input logic [ 13:0] ing_thr_user,
    input logic         ing_thr_chk_valid,
    input logic [  5:0] ing_thr_chk_session,
    input logic         thr_vrd_valid,
    input logic [  5:0] thr_vrd_session,
    input logic [ 13:0] thr_vrd_user,
    input logic         ing_rtx_wr_valid,
    input logic         rtx_ing_wr_ready,
    input logic [  5:0] ing_rtx_wr_session,
    input logic [ 12:0] ing_rtx_wr_row,
    input logic [ 12:0] ing_rtx_wr_next_row,
    input logic [  1:0] ing_rtx_wr_lane,
    input logic [  2:0] ing_rtx_wr_words,
    input logic [255:0] ing_rtx_wr_data,
    input logic         ing_vrx_rej_valid,
    input logic         vrx_ing_rej_ready,
    input logic [ 63:0] ing_vrx_rej_coid,
    input logic [  3:0] ing_vrx_rej_reason,
    input logic [  5:0] ing_vrx_rej_session,
    input logic [  7:0] ing_wp_q,
    input logic [  7:0] ing_rp,
    input logic [  7:0] ing_vp_q,
    input logic         ing_chk_v_s2,
    input logic         ing_vrd_v,
    input logic [  6:0] ing_vrd_start,
    input logic         ing_held_neg_s2,
    input logic         ing_issued_q,
    input logic         ing_issue,
    input logic         ing_rdy_q,
    input logic         ing_pipe_v_q,
    input logic         ing_skid_v_q,
    input logic [360:0] ing_pipe_q,
    input logic [360:0] ing_skid_q,
    input logic [ 19:0] ing_resv_rd_s3,
    input logic [ 19:0] ing_resv_s3_now,
    input logic         ing_tx_row_valid,
    input logic         tx_ing_row_ready,
    input logic         ing_tx_row_last,
    input logic         ing_drn_wr_p2,
    input logic [ 18:0] ing_drn_woff_p2,
    input logic [ 18:0] ing_drn_woff_now,
    input logic [  5:0] ing_drn_base_p2,
    input logic [  5:0] ing_drn_base_now,
    input logic [  6:0] ing_drn_size_p2,
    input logic [  6:0] ing_drn_size_now
);

  `include "bk_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold the ingress stream while stalled
  a_ord_stable :
  assert property (s_ord_tvalid && !s_ord_tready |=> s_ord_tvalid && $stable(
      s_ord_tdata
  ) && $stable(
      s_ord_tkeep
  ) && $stable(
      s_ord_tlast
  ) && $stable(
      s_ord_tuser
  ) && $stable(
      s_ord_tdest
  ));

  // Hold the write port while stalled
  a_wr_stable :
  assert property (ing_rtx_wr_valid && !rtx_ing_wr_ready |=> ing_rtx_wr_valid && $stable(
      ing_rtx_wr_session
  ) && $stable(
      ing_rtx_wr_row
  ) && $stable(
      ing_rtx_wr_next_row
  ) && $stable(
      ing_rtx_wr_lane
  ) && $stable(
      ing_rtx_wr_words
  ) && $stable(
      ing_rtx_wr_data
  ));
  a_wr_words :
  assert property (ing_rtx_wr_valid |-> ing_rtx_wr_words inside {[3'd1 : 3'd4]});

  // Hold the reject port while stalled
  a_rej_stable :
  assert property (ing_vrx_rej_valid && !vrx_ing_rej_ready |=> ing_vrx_rej_valid && $stable(
      ing_vrx_rej_coid
  ) && $stable(
      ing_vrx_rej_reason
  ) && $stable(
      ing_vrx_rej_session
  ));
  a_rej_reason :
  assert property (ing_vrx_rej_valid |-> ing_vrx_rej_reason inside {[4'd1 : 4'd7]});

  // Keep staging within its rows and verdicts between the pointers
  a_stage_room :
  assert property (8'(ing_wp_q - ing_rp) <= 8'd128);
  a_stage_order :
  assert property (8'(ing_vp_q - ing_rp) <= 8'(ing_wp_q - ing_rp));

  // Take verdicts in staging order
  a_vrd_row :
  assert property (ing_vrd_v |-> ing_vrd_start == ing_vp_q[6:0]);

  // Never hold negative bytes
  a_held :
  assert property (ing_chk_v_s2 |-> !ing_held_neg_s2);

  // Keep an offered decision until its slot, and start one every two cycles
  wire ing_thr_take = ing_thr_start && thr_ing_slot;

  a_start_hold :
  assert property (ing_thr_start && !thr_ing_slot |=> ing_thr_start && $stable(ing_thr_user));
  a_start_issue :
  assert property (ing_thr_take |-> ing_issue);
  a_issue_rate :
  assert property (ing_issued_q |-> !ing_issue);

  // Check result and verdict follow at fixed delays, in start order
  a_chk_delay :
  assert property (ing_thr_take |-> ##BK_THR_CHK_DELAY ing_thr_chk_valid);
  a_chk_only :
  assert property (ing_thr_chk_valid |-> $past(ing_thr_take, BK_THR_CHK_DELAY));
  a_vrd_delay :
  assert property (ing_thr_take |-> ##BK_THR_LATENCY thr_vrd_valid && thr_vrd_user == $past(
      ing_thr_user, BK_THR_LATENCY
  ));
  a_vrd_only :
  assert property (thr_vrd_valid |-> $past(ing_thr_take, BK_THR_LATENCY));
  a_vrd_session :
  assert property (thr_vrd_valid |-> thr_vrd_session == $past(
      ing_thr_chk_session, BK_THR_LATENCY - BK_THR_CHK_DELAY
  ));

  // Keep the port's register slice in order: ready only with the skid entry
  // free, and a held beat or skid entry kept until the logic takes it
  a_slice_ready :
  assert property (s_ord_tready |-> !ing_skid_v_q);
  a_slice_skid_full :
  assert property (ing_skid_v_q |-> ing_pipe_v_q);
  a_slice_pipe_hold :
  assert property (ing_pipe_v_q && !ing_rdy_q |=> ing_pipe_v_q && $stable(ing_pipe_q));
  a_slice_skid_hold :
  assert property (ing_skid_v_q && !ing_rdy_q |=> ing_skid_v_q && $stable(ing_skid_q));
  a_slice_skid_next :
  assert property (ing_skid_v_q && ing_rdy_q |=> ing_pipe_v_q && ing_pipe_q == $past(ing_skid_q));
  a_slice_port_beat :
  assert property (s_ord_tvalid && s_ord_tready && !(ing_pipe_v_q && !ing_rdy_q) && !ing_skid_v_q
                   |=> ing_pipe_v_q && ing_pipe_q[296:0] == $past(
      {s_ord_tdest, s_ord_tuser, s_ord_tlast, s_ord_tkeep, s_ord_tdata}
  ));

  // Stage 3 holds its session's reservation as it stands
  a_resv_ahead :
  assert property (ing_resv_rd_s3 == ing_resv_s3_now);

  // Follow each staging row taken by bk_tx with the next within three cycles,
  // whatever holds the drain
  a_stg_follow :
  assert property (ing_tx_row_valid && tx_ing_row_ready && !ing_tx_row_last |->
                   ##[1:3] ing_tx_row_valid);

  // The drain's stage 2 holds its session's write offset, and the partition of a row it writes, as they stand
  a_drn_woff :
  assert property (ing_drn_woff_p2 == ing_drn_woff_now);
  a_drn_part :
  assert property (ing_drn_wr_p2 |-> ing_drn_base_p2 == ing_drn_base_now &&
                   ing_drn_size_p2 == ing_drn_size_now);

  // Refuse transfers in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_ord_tready);

endmodule

bind bk_ing bk_ing_sva u_bk_ing_sva (
    .ing_chk_v_s2(ing_v_s[2]),
    .ing_vrd_v(ing_v_s[V]),
    .ing_vrd_start(ing_start_s[V]),
    .ing_held_neg_s2(ing_held_s2[19]),
    .ing_resv_s3_now(ing_resv_q[ing_ses_s[3]]),
    .ing_drn_wr_p2(u_drain.ing_v_p2 && u_drain.ing_wr_p2),
    .ing_drn_woff_p2(u_drain.ing_woff_p2),
    .ing_drn_woff_now(u_drain.ing_woff_q[u_drain.ing_ses_m]),
    .ing_drn_base_p2(u_drain.ing_base_p2),
    .ing_drn_base_now(cfg_ses_part_base[u_drain.ing_ses_m*6+:6]),
    .ing_drn_size_p2(u_drain.ing_size_p2),
    .ing_drn_size_now(cfg_ses_part_size[u_drain.ing_ses_m*7+:7]),
    .*
);
