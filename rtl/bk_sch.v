// Transmit scheduler

module bk_sch (
    input  wire          clk,
    input  wire          rst_n,
    // closed batches
    input  wire          bat_sch_valid,
    input  wire [   5:0] bat_sch_session,
    input  wire [  31:0] bat_sch_closed_seq,
    // control frames from bk_con
    input  wire          con_sch_ctrl_valid,
    output wire          sch_con_ctrl_ready,
    input  wire [   5:0] con_sch_ctrl_session,
    input  wire [   2:0] con_sch_ctrl_kind,
    input  wire [  31:0] con_sch_ctrl_seq,
    input  wire          con_sch_ctrl_seq_set,
    input  wire [  31:0] con_sch_ctrl_ack,
    input  wire [  47:0] con_sch_ctrl_arp_mac,
    input  wire [  31:0] con_sch_ctrl_arp_ip,
    output wire [  63:0] sch_con_busy,
    output wire [  63:0] sch_con_drained,
    // RST for a segment of no session, from bk_rxp
    input  wire          rxp_sch_rst_valid,
    input  wire          rxp_sch_rst_wait,
    output reg           sch_rxp_rst_ready,
    input  wire [  31:0] rxp_sch_rst_seq,
    input  wire          rxp_sch_rst_ack_en,
    input  wire [  31:0] rxp_sch_rst_ack,
    output wire          sch_rxp_rst_done,
    output wire          sch_rxp_rst_commit,
    // session events from bk_con
    input  wire          con_init_valid,
    input  wire [   5:0] con_init_session,
    input  wire [  31:0] con_init_iss1,
    input  wire          con_clear_valid,
    input  wire [   5:0] con_clear_session,
    input  wire [ 895:0] con_mss,
    input  wire [ 255:0] con_state,
    // receive state
    input  wire [2047:0] trx_snd_una,
    input  wire [2047:0] trx_snd_wnd,
    input  wire [2047:0] trx_cwnd,
    input  wire [2047:0] trx_rcv_nxt,
    input  wire [  63:0] trx_ack_pend,
    input  wire [  63:0] trx_dupack_pend,
    input  wire          trx_sch_resend_valid,
    input  wire [   5:0] trx_sch_resend_session,
    input  wire          rtx_sch_rewind_valid,
    input  wire [   5:0] rtx_sch_rewind_session,
    input  wire [  63:0] rtx_sch_probe,
    input  wire [  63:0] cfg_ses_cc_en,
    input  wire [1279:0] cfg_ses_cutoff_ns,
    input  wire [  63:0] bat_con_empty,
    // staging frames from bk_ing
    input  wire          ing_sch_stg_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // SPEC_ABORTS counts from bk_tx's reject event
    input  wire          ing_sch_stg_spec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   5:0] ing_sch_stg_session,
    input  wire [   8:0] ing_sch_stg_len,
    output reg           sch_ing_stg_grant,
    input  wire          tx_idle,
    // early header emission
    input  wire          bat_sch_erl_valid,
    input  wire [   5:0] bat_sch_erl_session,
    output reg           sch_bat_erl_grant,
    input  wire          bat_sch_lat_valid,
    input  wire [   5:0] bat_sch_lat_session,
    input  wire [  13:0] bat_sch_lat_len,
    output reg           sch_tx_lat_valid,
    output reg           sch_tx_lat_ok,
    output reg  [  13:0] sch_tx_lat_len,
    // grants to bk_tx
    output reg           sch_tx_valid,
    input  wire          tx_sch_ready,
    output reg  [   2:0] sch_tx_kind,
    output reg  [   5:0] sch_tx_session,
    output reg  [  31:0] sch_tx_seq,
    output reg  [  13:0] sch_tx_len,
    output reg  [   2:0] sch_tx_ctrl,
    output reg  [  31:0] sch_tx_ctrl_ack,
    output reg  [  47:0] sch_tx_arp_mac,
    output reg  [  31:0] sch_tx_arp_ip,
    output reg           sch_tx_abort,
    output reg           sch_tx_drop,
    // frame done from bk_tx
    input  wire          tx_sch_done_valid,
    input  wire          tx_sch_done_commit,
    input  wire [   5:0] tx_sch_done_session,
    input  wire [   2:0] tx_sch_done_kind,
    input  wire [   2:0] tx_sch_done_ctrl,
    input  wire [  31:0] tx_sch_done_seq,
    input  wire [  13:0] tx_sch_done_len,
    input  wire [  31:0] tx_sch_done_ack,
    input  wire [  31:0] tx_sch_done_stamp,
    input  wire          tx_sch_rej_valid,
    input  wire [   5:0] tx_sch_rej_session,
    // commits
    output wire          sch_rtx_commit_valid,
    output wire [   5:0] sch_rtx_commit_session,
    output wire [  31:0] sch_rtx_commit_seq,
    output wire [  13:0] sch_rtx_commit_len,
    output wire          sch_rtx_commit_retx,
    output wire          sch_rtx_commit_fin,
    output wire          sch_trx_ackd_valid,
    output wire [   5:0] sch_trx_ackd_session,
    output wire [  31:0] sch_trx_ackd_ack,
    output wire [  31:0] sch_trx_ackd_stamp,
    output wire          sch_trx_ackd_pure,
    // counters
    output wire          sch_cnt_valid,
    output wire [   5:0] sch_cnt_session,
    output wire [   3:0] sch_cnt_id,
    output wire [  13:0] sch_cnt_amount,

    // Published per-session state
    output wire [2047:0] sch_snd_max,
    output wire [  63:0] sch_trx_fin_done
);

  `include "bk_defs.vh"
  `include "bk_tx_defs.vh"

  localparam integer N = BK_SESSIONS;

  // Kinds of frame that an abort ends
  function automatic abortable;
    input [2:0] kind;
    input [2:0] ctrl;
    begin
      abortable = (kind == BK_FR_DATA) || (kind == BK_FR_PROBE) || (kind == BK_FR_SPEC) ||
          (kind == BK_FR_EARLY) || (kind == BK_FR_REPLY) || (kind == BK_FR_ACK) ||
          ((kind == BK_FR_CTRL) && (ctrl == BK_CTRL_KEEPALIVE));
    end
  endfunction

  // Leave reset before taking requests
  reg sch_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_run_q <= 1'b0;
    end else begin
      sch_run_q <= 1'b1;
    end
  end

  // Session state
  wire [32*N-1:0] sch_rd;
  wire [32*N-1:0] sch_max;
  wire [32*N-1:0] sch_closed;
  wire [32*N-1:0] sch_una;
  wire [14*N-1:0] sch_mss;
  wire [ 3*N-1:0] sch_frames;
  wire [ 3*N-1:0] sch_pframes;
  wire [ 3*N-1:0] sch_resend_stale;
  wire [   N-1:0] sch_open;
  wire [   N-1:0] sch_rewind;
  wire [   N-1:0] sch_resend;
  wire [   N-1:0] sch_fin_sent;
  wire [   N-1:0] sch_rto_sent;
  wire [   N-1:0] sch_rto_one;
  wire [   N-1:0] sch_rewind_settling;
  wire [   N-1:0] sch_erl_wait;
  wire [   N-1:0] sch_una_moved;
  wire [   N-1:0] sch_fresh;
  wire [   N-1:0] sch_fresh_next;
  wire [   N-1:0] sch_idle;
  wire [   N-1:0] sch_held;
  wire [   N-1:0] sch_held_next;
  wire [   N-1:0] sch_resend_empty;
  wire [   N-1:0] sch_una_moving;
  wire [   N-1:0] sch_touched;

  // Decided frame
  reg             sch_dec_valid_s5;
  reg  [     3:0] sch_dec_class_s5;
  reg             sch_dec_one_s5;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  reg             sch_dec_retx_s5;
  reg             sch_dec_own_s5;
  reg             sch_dec_cut_s5;
  reg             sch_dec_reply_s5;
  reg             sch_dec_stage_s5;
  reg             sch_dec_early_s5;
  reg  [   N-1:0] sch_tx_hot_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   N-1:0] sch_cut_q;
  reg  [   N-1:0] sch_drop_cut_q;
  reg  [     5:0] sch_gb_ses_q;
  reg  [     2:0] sch_dec_kind_s5;
  reg  [     5:0] sch_dec_session_s5;
  reg  [    13:0] sch_dec_len_s5;
  reg  [     2:0] sch_dec_ctrl_s5;
  reg             sch_abort_q;
  reg             sch_drop_q;
  reg             sch_rst_ready_q;
  reg  [   N-1:0] sch_cut_next;
  reg  [   N-1:0] sch_drop_cut_next;
  wire [ 3*N-1:0] sch_look;

  // Done stage
  wire            sch_cmt_valid_q;
  wire [     5:0] sch_cmt_session_q;
  wire            sch_cmt_fin_q;
  wire            sch_done_valid_d1;
  wire            sch_done_commit_d1;
  wire [     5:0] sch_done_session_d1;
  wire [    31:0] sch_done_seq_d1;
  wire [    31:0] sch_done_end;
  wire            sch_done_reply;
  wire            sch_done_spec;
  wire            sch_done_pre;
  wire            sch_done_early;
  wire            sch_done_back;
  wire            sch_done_advance;

  // Window pipelines
  wire [   N-1:0] sch_win_data_ok;
  wire [   N-1:0] sch_win_goback_ok;
  wire [   N-1:0] sch_win_below_max_s1;
  wire [   N-1:0] sch_win_probe_only_s1;
  wire [   N-1:0] sch_win_below_max;
  wire [   N-1:0] sch_win_below_una;
  wire [   N-1:0] sch_win_probe_ok;
  wire [   N-1:0] sch_win_drained;
  wire [   N-1:0] sch_win_drained_next;
  wire [14*N-1:0] sch_win_len;
  wire [14*N-1:0] sch_win_resend_len;
  wire [14*N-1:0] sch_win_cap;
  wire [   N-1:0] sch_win_goback_ok_s3;
  wire [   N-1:0] sch_win_below_max_s3;
  wire [   N-1:0] sch_retx_due_next;


  // Register the sessions that bk_con is resetting. The state leads the RST through bk_con's
  // control queue by at least two cycles.
  reg [N-1:0] sch_clearing_q;
  reg [N-1:0] sch_clearing_next;
  integer c;
  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      sch_clearing_next[c] = (con_state[4*c+:4] == BK_ST_CLEARING);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_clearing_q <= {N{1'b0}};
    end else begin
      sch_clearing_q <= sch_clearing_next;
    end
  end

  // Offer nothing of a resetting session but bk_con's own frames, its RST among them
  wire [N-1:0] sch_live = sch_open & ~sch_clearing_q;
  wire [N-1:0] sch_live_fresh = sch_fresh & ~sch_clearing_q;
  wire [N-1:0] sch_live_fresh_next = sch_fresh_next & ~sch_clearing_q;

  // Tick the silly-window override of every session
  reg [BK_SCH_SWS_TICK_W-1:0] sch_sws_count_q;
  reg sch_sws_tick_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_sws_count_q <= {BK_SCH_SWS_TICK_W{1'b0}};
      sch_sws_tick_q <= 1'b0;
    end else begin
      sch_sws_count_q <= sch_sws_count_q + {{(BK_SCH_SWS_TICK_W - 1) {1'b0}}, 1'b1};
      sch_sws_tick_q <= &sch_sws_count_q;
    end
  end

  genvar s;
  generate
    for (s = 0; s < N; s = s + 1) begin : g_win
      bk_sch_win #(
          .SPAN_W(BK_SCH_SPAN_W)
      ) u_win (
          .clk                  (clk),
          .rst_n                (rst_n),
          .sch_win_init         (con_init_valid && (con_init_session == s)),
          .sch_win_rd           (sch_rd[32*s+:BK_SCH_SPAN_W]),
          .sch_win_snd_max      (sch_max[32*s+:BK_SCH_SPAN_W]),
          .sch_win_closed       (sch_closed[32*s+:BK_SCH_SPAN_W]),
          .sch_win_closing      (bat_sch_valid && (bat_sch_session == s)),
          .sch_win_una          (sch_una[32*s+:BK_SCH_SPAN_W]),
          .sch_win_snd_wnd      (trx_snd_wnd[32*s+:32]),
          .sch_win_cwnd         (trx_cwnd[32*s+:32]),
          .sch_win_cc_en        (cfg_ses_cc_en[s]),
          .sch_win_mss          (sch_mss[14*s+:14]),
          .sch_win_sws_tick     (sch_sws_tick_q),
          .sch_win_fin_sent     (sch_fin_sent[s]),
          .sch_win_rto_one      (sch_rto_one[s]),
          .sch_win_data_ok_s4   (sch_win_data_ok[s]),
          .sch_win_goback_ok_s4 (sch_win_goback_ok[s]),
          .sch_win_len_s4       (sch_win_len[14*s+:14]),
          .sch_win_below_max_s4 (sch_win_below_max[s]),
          .sch_win_below_una_s4 (sch_win_below_una[s]),
          .sch_win_probe_ok_s4  (sch_win_probe_ok[s]),
          .sch_win_resend_len_s4(sch_win_resend_len[14*s+:14]),
          .sch_win_drained_s4   (sch_win_drained[s]),
          .sch_win_drained_s3   (sch_win_drained_next[s]),
          .sch_win_cap_s3       (sch_win_cap[14*s+:14]),
          .sch_win_goback_ok_s3 (sch_win_goback_ok_s3[s]),
          .sch_win_below_max_s3 (sch_win_below_max_s3[s]),
          .sch_win_below_max_s1 (sch_win_below_max_s1[s]),
          .sch_win_probe_only_s1(sch_win_probe_only_s1[s])
      );
    end
  endgenerate

  // Choose snd_nxt of each session for its segments without data: the larger of rd and snd_max,
  // because a rewind leaves rd below snd_max. A peer whose window is 0 has dropped the probe
  // byte, so while that is the only byte beyond una, snd_nxt is una.
  wire [32*N-1:0] sch_nxt;
  generate
    for (s = 0; s < N; s = s + 1) begin : g_nxt
      assign sch_nxt[32*s+:32] = sch_win_probe_only_s1[s] ? sch_una[32*s+:32] :
          (sch_win_below_max_s1[s] ? sch_max[32*s+:32] : sch_rd[32*s+:32]);
    end
  endgenerate

  // Preemption: a pending retransmission holds every other grant and aborts what bk_tx holds. A
  // rewind stays pending until its first go-back segment is granted, while that one can go.
  // The window flags show the rd of before the rewind until the stale count that the rewind
  // starts has run out, so the owed go-back is held pending over that count whatever they show.
  // Later stale counts of the session are left out, because a session with nothing to send
  // again would then abort its own new data at every grant.
  wire [N-1:0] sch_goback_owed = sch_rto_one & ~sch_rto_sent &
      ((sch_win_below_max & sch_win_goback_ok) | sch_rewind_settling);
  wire [N-1:0] sch_retx_wait = (sch_resend | sch_rewind | sch_goback_owed) & sch_live;

  // Register the hold a cycle ahead from the next state of its terms. The reduction over every
  // session would otherwise sit on the grant at the port.
  reg sch_block_new_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_block_new_q <= 1'b0;
    end else begin
      sch_block_new_q <= |(sch_retx_due_next & ~sch_clearing_next);
    end
  end

  wire sch_block_new = sch_block_new_q;

  // Control frames and the FIN sent again
  wire sch_ctrl_taken;
  wire sch_ctrl_req;
  wire sch_ctrl_uses_rd;
  wire [31:0] sch_ctrl_seq_q;
  wire sch_fin_cand;
  wire sch_fin_kap_f2;
  wire [5:0] sch_fin_ses_f2;
  wire sch_kap_taken;
  wire sch_fin_taken;
  wire sch_done_kap_abort;
  wire [31:0] sch_fin_seq_q;
  wire [31:0] sch_fin_ack_q;

  bk_sch_ctrl u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sch_run_q           (sch_run_q),
      .con_sch_ctrl_valid  (con_sch_ctrl_valid),
      .sch_con_ctrl_ready  (sch_con_ctrl_ready),
      .con_sch_ctrl_session(con_sch_ctrl_session),
      .con_sch_ctrl_kind   (con_sch_ctrl_kind),
      .con_sch_ctrl_seq_set(con_sch_ctrl_seq_set),
      .trx_rcv_nxt         (trx_rcv_nxt),
      .con_state           (con_state),
      .con_init_valid      (con_init_valid),
      .con_init_session    (con_init_session),
      .con_clear_valid     (con_clear_valid),
      .con_clear_session   (con_clear_session),
      .sch_nxt             (sch_nxt),
      .sch_closed          (sch_closed),
      .sch_fin_sent        (sch_fin_sent),
      .sch_rewind          (sch_rewind),
      .sch_resend          (sch_resend),
      .sch_fresh           (sch_live_fresh),
      .sch_fresh_next      (sch_fresh_next),
      .sch_idle            (sch_idle),
      .sch_held            (sch_held),
      .sch_touched         (sch_touched),
      .sch_win_drained     (sch_win_drained),
      .sch_win_below_una   (sch_win_below_una),
      .sch_ctrl_taken      (sch_ctrl_taken),
      .sch_fin_taken       (sch_fin_taken),
      .sch_kap_taken       (sch_kap_taken),
      .sch_tx_session      (sch_dec_session_s5),
      .sch_rtx_commit_valid(sch_cmt_valid_q),
      .sch_rtx_commit_session(sch_cmt_session_q),
      .sch_rtx_commit_fin  (sch_cmt_fin_q),
      .sch_done_kap_abort  (sch_done_kap_abort),
      .sch_done_session_d1 (sch_done_session_d1),
      .sch_ctrl_req        (sch_ctrl_req),
      .sch_ctrl_uses_rd    (sch_ctrl_uses_rd),
      .sch_ctrl_seq_q      (sch_ctrl_seq_q),
      .sch_fin_cand        (sch_fin_cand),
      .sch_fin_kap_f2      (sch_fin_kap_f2),
      .sch_fin_ses_f2      (sch_fin_ses_f2),
      .sch_fin_seq_q       (sch_fin_seq_q),
      .sch_fin_ack_q       (sch_fin_ack_q),
      .sch_trx_fin_done    (sch_trx_fin_done)
  );

  // Two-level pick of the next frame
  wire sch_grant;
  wire sch_found;
  wire [3:0] sch_pick_class;
  wire [5:0] sch_pick_session;
  wire [2:0] sch_pick_kind;
  wire [31:0] sch_pick_seq;
  wire [13:0] sch_pick_len;
  wire sch_pick_touched;
  wire [2:0] sch_pick_look;
  wire sch_pick_one;
  wire sch_l2_retx;

  // A retransmission ranks above bk_con's control frames, which wait while one is pending
  wire sch_ctrl_go = sch_ctrl_req && !sch_block_new;
  wire sch_fin_go = sch_fin_cand && !sch_block_new;

  bk_sch_pick u_pick (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trx_ack_pend          (trx_ack_pend),
      .trx_dupack_pend       (trx_dupack_pend),
      .rtx_sch_probe         (rtx_sch_probe),
      .trx_sch_resend_valid  (trx_sch_resend_valid),
      .trx_sch_resend_session(trx_sch_resend_session),
      .sch_done_valid_d1     (sch_done_valid_d1),
      .sch_done_commit_d1    (sch_done_commit_d1),
      .sch_done_session_d1   (sch_done_session_d1),
      .sch_done_reply        (sch_done_reply),
      .sch_rd                (sch_rd),
      .sch_nxt               (sch_nxt),
      .sch_una               (sch_una),
      .sch_open              (sch_live),
      .sch_rewind            (sch_rewind),
      .sch_resend            (sch_resend),
      .sch_rto_sent          (sch_rto_sent),
      .sch_fresh             (sch_live_fresh),
      .sch_fresh_next        (sch_live_fresh_next),
      .sch_idle              (sch_idle),
      .sch_held              (sch_held),
      .sch_held_next         (sch_held_next),
      .sch_resend_empty      (sch_resend_empty),
      .sch_touched           (sch_touched),
      .sch_frames            (sch_frames),
      .sch_resend_stale      (sch_resend_stale),
      .sch_una_moved         (sch_una_moved),
      .sch_una_moving        (sch_una_moving),
      .sch_block_new         (sch_block_new),
      .sch_win_data_ok       (sch_win_data_ok),
      .sch_win_goback_ok     (sch_win_goback_ok),
      .sch_win_below_max     (sch_win_below_max),
      .sch_win_probe_ok      (sch_win_probe_ok),
      .sch_win_len           (sch_win_len),
      .sch_win_resend_len    (sch_win_resend_len),
      .sch_ctrl_req          (sch_ctrl_go),
      .sch_ctrl_uses_rd      (sch_ctrl_uses_rd),
      .con_sch_ctrl_session  (con_sch_ctrl_session),
      .con_sch_ctrl_seq      (con_sch_ctrl_seq),
      .sch_ctrl_seq_q        (sch_ctrl_seq_q),
      .sch_fin_cand          (sch_fin_go),
      .sch_fin_ses_f2        (sch_fin_ses_f2),
      .sch_fin_seq_q         (sch_fin_seq_q),
      .sch_grant             (sch_grant),
      .sch_dec_class_s5      (sch_dec_class_s5),
      .sch_tx_session        (sch_dec_session_s5),
      .sch_found             (sch_found),
      .sch_pick_class        (sch_pick_class),
      .sch_pick_session      (sch_pick_session),
      .sch_pick_kind         (sch_pick_kind),
      .sch_pick_seq          (sch_pick_seq),
      .sch_pick_len          (sch_pick_len),
      .sch_pick_touched      (sch_pick_touched),
      .sch_look              (sch_look),
      .sch_pick_look         (sch_pick_look),
      .sch_pick_one          (sch_pick_one),
      .sch_l2_retx           (sch_l2_retx)
  );

  // Put a reply RST behind bk_con's frame and any retransmission. Session 0 is only its
  // channel: its grant and done leave every session's frame counts alone. The grant ignores
  // the stale flag for a reply, which reads no session state.
  wire sch_pick_reply = rxp_sch_rst_valid && !sch_rst_ready_q && sch_run_q && !sch_ctrl_go &&
      !sch_l2_retx && !sch_block_new;
  // Hold every other pick while a reply waits behind the one granted, so that both go ahead
  // of the new data and pure ACKs decided after them
  wire sch_reply_wait = rxp_sch_rst_wait && !sch_ctrl_go && !sch_l2_retx && !sch_block_new;
  wire sch_pick_fin_again = !sch_ctrl_go && !sch_l2_retx && !sch_pick_reply && sch_fin_go;

  reg sch_offer_q;
  assign sch_grant = sch_offer_q && tx_sch_ready;
  wire sch_grant_reply = sch_grant && (sch_dec_class_s5 == BK_SCH_CL_REPLY);
  assign sch_ctrl_taken = sch_grant && (sch_dec_class_s5 == BK_SCH_CL_CTRL);

  // Tell bk_rxp of the reply's grant from a flop, and pick no reply in that cycle, since bk_rxp
  // still offers the granted one
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rst_ready_q <= 1'b0;
    end else begin
      sch_rst_ready_q <= sch_grant_reply;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rxp_rst_ready <= 1'b0;
    end else begin
      sch_rxp_rst_ready <= sch_grant_reply;
    end
  end

  // A session that owes a duplicate ACK takes no staging frame or early start until it has gone
  reg [N-1:0] sch_dupack_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_dupack_q <= {N{1'b0}};
    end else begin
      sch_dupack_q <= trx_dupack_pend;
    end
  end

  // Take a staging frame only when it can be granted in the next cycle, else it is withdrawn
  // Every term comes from registers or the window pipeline, so that the choice does not sit
  // behind the round-robin picks. rd at the closed boundary is the window's drained flag, which
  // lags a close notice by a cycle, so a notice of the session in this cycle also refuses.
  // Combine the session terms of both checks before the session select, so that the requests
  // of bk_ing and bk_bat pass one select each rather than a select and a compare.
  wire [N-1:0] sch_quiet = sch_live_fresh & sch_idle & ~sch_una_moved & ~sch_rewind & ~sch_resend &
      ~sch_dupack_q & sch_win_drained;
  // Fit the staging length to every session's window before the select, so that the select
  // of bk_ing's session is the last step
  reg [N-1:0] sch_stg_fit;
  reg [N-1:0] sch_erl_fit;
  integer k;
  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      sch_stg_fit[k] = sch_quiet[k] && bat_con_empty[k] &&
          (cfg_ses_cutoff_ns[BK_CUTOFF_W*k+:BK_CUTOFF_W] == {BK_CUTOFF_W{1'b0}}) &&
          !(bat_sch_valid && (bat_sch_session == k[5:0])) &&
          ((sch_win_cap[14*k+9+:5] != 5'd0) || (ing_sch_stg_len <= sch_win_cap[14*k+:9]));
      sch_erl_fit[k] = sch_quiet[k] && (sch_win_cap[14*k+:14] == sch_mss[14*k+:14]) &&
          (sch_mss[14*k+:14] != 14'd0) && !(bat_sch_valid && (bat_sch_session == k[5:0]));
    end
  end

  wire [5:0] sch_stg_ses = ing_sch_stg_session;
  wire [31:0] sch_stg_rd = sch_rd[32*sch_stg_ses+:32];
  wire sch_stg_ok = ing_sch_stg_valid && !rxp_sch_rst_wait && sch_run_q && tx_idle &&
      !sch_dec_valid_s5 && !con_sch_ctrl_valid && !sch_block_new && !con_init_valid &&
      !con_clear_valid && sch_stg_fit[sch_stg_ses] && (ing_sch_stg_len != 9'd0);

  // Take an early start on the same terms with a full MSS of window. A staging frame granted in
  // the same cycle takes precedence in the decision register.
  wire [5:0] sch_erl_ses = bat_sch_erl_session;
  wire sch_erl_ok = bat_sch_erl_valid && !rxp_sch_rst_wait && sch_run_q &&
      tx_idle && !sch_dec_valid_s5 && !con_sch_ctrl_valid && !con_init_valid &&
      !con_clear_valid && sch_erl_fit[sch_erl_ses];

  // Latch the early frame of a session, also in the cycle of its grant
  wire [5:0] sch_lat_ses = bat_sch_lat_session;
  wire sch_lat_grant = sch_grant && (sch_dec_class_s5 == BK_SCH_CL_EARLY) &&
      (sch_dec_session_s5 == sch_lat_ses);
  // A latch that meets the done of its aborted frame is dropped, since no rollback follows it
  wire sch_lat_done = sch_done_valid_d1 && sch_done_early && (sch_done_session_d1 == sch_lat_ses);
  wire sch_lat_hit = bat_sch_lat_valid && (sch_erl_wait[sch_lat_ses] || sch_lat_grant) &&
      !sch_lat_done;
  // Fit the latched length to every session's window before the select, as for staging
  reg [N-1:0] sch_lat_fits;
  integer f;
  always @(*) begin
    for (f = 0; f < N; f = f + 1) begin
      sch_lat_fits[f] = (bat_sch_lat_len <= sch_win_cap[14*f+:14]);
    end
  end
  wire sch_lat_fit = (bat_sch_lat_len != 14'd0) && sch_lat_fits[sch_lat_ses];
  // A clear drops the batch before its latch, so end the waiting frame as a failed latch
  wire sch_lat_kill = con_clear_valid && sch_erl_wait[con_clear_session];

  // Move rd past the batch a cycle after the latch, from registered rd and length, to keep the
  // window check and the session mux off the path into rd. Nothing else moves the session's rd
  // meanwhile.
  reg [5:0] sch_lat_ses_q;
  reg [31:0] sch_lat_rd_q;

  reg sch_lat_valid_q;
  reg sch_lat_ok_q;
  reg [13:0] sch_lat_len_q;
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_lat_valid_q <= 1'b0;
      sch_lat_ok_q <= 1'b0;
      sch_lat_len_q <= {BK_LEN_W{1'b0}};
      sch_lat_ses_q <= 6'd0;
      sch_lat_rd_q <= 32'd0;
    end else begin
      sch_lat_valid_q <= sch_lat_hit || sch_lat_kill;
      sch_lat_ok_q <= sch_lat_fit && !sch_lat_kill;
      sch_lat_len_q <= bat_sch_lat_len;
      sch_lat_ses_q <= sch_lat_ses;
      sch_lat_rd_q <= sch_rd[32*sch_lat_ses+:32];
    end
  end

  // Give bk_tx copies of its own
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tx_lat_valid <= 1'b0;
      sch_tx_lat_ok <= 1'b0;
      sch_tx_lat_len <= {BK_LEN_W{1'b0}};
    end else begin
      sch_tx_lat_valid <= sch_lat_hit || sch_lat_kill;
      sch_tx_lat_ok <= sch_lat_fit && !sch_lat_kill;
      sch_tx_lat_len <= bat_sch_lat_len;
    end
  end

  // A done of the aborted frame in the same cycle drops the move, since no rollback follows it
  wire sch_lat_move = sch_lat_valid_q && sch_lat_ok_q && !(sch_done_valid_d1 &&
      sch_done_early && (sch_done_session_d1 == sch_lat_ses_q));

  // Choose the class and session of the next decision
  wire [3:0] sch_dec_class_next = sch_stg_ok ? BK_SCH_CL_STAGE : (sch_erl_ok ? BK_SCH_CL_EARLY :
      (sch_pick_reply ? BK_SCH_CL_REPLY : sch_pick_class));
  wire [5:0] sch_tx_session_next = sch_stg_ok ? sch_stg_ses : (sch_erl_ok ? sch_erl_ses :
      (sch_pick_reply ? {BK_SESSION_W{1'b0}} : sch_pick_session));

  // Decode the class of the next decision, for the registered offer
  wire sch_dec_retx_next = (sch_dec_class_next == BK_SCH_CL_RESEND) ||
      (sch_dec_class_next == BK_SCH_CL_GOBACK);
  wire sch_dec_own_next = (sch_dec_class_next != BK_SCH_CL_CTRL) &&
      (sch_dec_class_next != BK_SCH_CL_REPLY);
  wire sch_dec_cut_next = (sch_dec_class_next != BK_SCH_CL_RESEND) &&
      (sch_dec_class_next != BK_SCH_CL_REPLY);
  wire sch_dec_reply_next = (sch_dec_class_next == BK_SCH_CL_REPLY);

  // Keep the decoded class and the session's one-hot copy for the bound checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_dec_retx_s5 <= 1'b0;
      sch_dec_own_s5 <= 1'b0;
      sch_dec_cut_s5 <= 1'b1;
      sch_dec_reply_s5 <= 1'b0;
      sch_dec_stage_s5 <= 1'b0;
      sch_dec_early_s5 <= 1'b0;
      sch_tx_hot_s5 <= {{(N - 1) {1'b0}}, 1'b1};
    end else begin
      sch_dec_retx_s5 <= sch_dec_retx_next;
      sch_dec_own_s5 <= sch_dec_own_next;
      sch_dec_cut_s5 <= sch_dec_cut_next;
      sch_dec_reply_s5 <= sch_dec_reply_next;
      sch_dec_stage_s5 <= sch_stg_ok;
      sch_dec_early_s5 <= !sch_stg_ok && sch_erl_ok;
      sch_tx_hot_s5 <= {{(N - 1) {1'b0}}, 1'b1} << sch_tx_session_next;
    end
  end

  // Choose the sequence number before its register, so that the port reads a flop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tx_seq <= 32'd0;
    end else if (sch_stg_ok) begin
      sch_tx_seq <= sch_stg_rd;
    end else if (sch_erl_ok) begin
      sch_tx_seq <= sch_rd[32*sch_erl_ses+:32];
    end else begin
      sch_tx_seq <= sch_pick_reply ? rxp_sch_rst_seq : sch_pick_seq;
    end
  end

  // Decide whether the next decision is valid and stale
  reg sch_dec_valid_next;
  reg sch_dec_stale_next;
  always @(*) begin
    if (sch_stg_ok || sch_erl_ok) begin
      sch_dec_valid_next = 1'b1;
      sch_dec_stale_next = 1'b0;
    end else if (sch_pick_reply) begin
      sch_dec_valid_next = !sch_grant;
      sch_dec_stale_next = 1'b0;
    end else begin
      sch_dec_valid_next = sch_found && !sch_grant && sch_run_q && !sch_reply_wait;
      sch_dec_stale_next = sch_pick_touched;
    end
  end

  // Build the next decided frame
  reg [2:0] sch_dec_kind_next;
  reg [13:0] sch_dec_len_next;
  reg [2:0] sch_dec_ctrl_next;
  always @(*) begin
    if (sch_stg_ok) begin
      sch_dec_kind_next = BK_FR_SPEC;
      sch_dec_len_next = {5'd0, ing_sch_stg_len};
    end else if (sch_erl_ok) begin
      sch_dec_kind_next = BK_FR_EARLY;
      sch_dec_len_next = {BK_LEN_W{1'b0}};
    end else if (sch_pick_reply) begin
      sch_dec_kind_next = BK_FR_REPLY;
      sch_dec_len_next = {BK_LEN_W{1'b0}};
    end else begin
      sch_dec_kind_next = sch_pick_kind;
      sch_dec_len_next = sch_pick_len;
    end
    if (sch_pick_reply) begin
      sch_dec_ctrl_next = rxp_sch_rst_ack_en ? BK_CTRL_RST_ACK : BK_CTRL_RST;
    end else begin
      sch_dec_ctrl_next = !sch_pick_fin_again ? con_sch_ctrl_kind :
          (sch_fin_kap_f2 ? BK_CTRL_KEEPALIVE : BK_CTRL_FIN);
    end
  end

  // Decision register, revised every cycle until bk_tx takes it. The grant and session logic
  // read copies of their own, so that the port flops are placed at their pins.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_dec_valid_s5 <= 1'b0;
      sch_dec_class_s5 <= BK_SCH_CL_CTRL;
      sch_dec_kind_s5 <= BK_FR_DATA;
      sch_dec_session_s5 <= {BK_SESSION_W{1'b0}};
      sch_dec_len_s5 <= {BK_LEN_W{1'b0}};
      sch_dec_ctrl_s5 <= BK_CTRL_SYN;
    end else begin
      sch_dec_valid_s5 <= sch_dec_valid_next;
      sch_dec_class_s5 <= sch_dec_class_next;
      sch_dec_kind_s5 <= sch_dec_kind_next;
      sch_dec_session_s5 <= sch_tx_session_next;
      sch_dec_len_s5 <= sch_dec_len_next;
      sch_dec_ctrl_s5 <= sch_dec_ctrl_next;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tx_kind <= BK_FR_DATA;
      sch_tx_session <= {BK_SESSION_W{1'b0}};
      sch_tx_len <= {BK_LEN_W{1'b0}};
      sch_tx_ctrl <= BK_CTRL_SYN;
      sch_tx_ctrl_ack <= 32'd0;
      sch_tx_arp_mac <= 48'd0;
      sch_tx_arp_ip <= 32'd0;
    end else begin
      sch_tx_kind <= sch_dec_kind_next;
      sch_tx_session <= sch_tx_session_next;
      sch_tx_len <= sch_dec_len_next;
      sch_tx_ctrl <= sch_dec_ctrl_next;
      if (sch_pick_reply) begin
        sch_tx_ctrl_ack <= rxp_sch_rst_ack;
      end else begin
        sch_tx_ctrl_ack <= sch_pick_fin_again ? sch_fin_ack_q : con_sch_ctrl_ack;
      end
      sch_tx_arp_mac <= con_sch_ctrl_arp_mac;
      sch_tx_arp_ip  <= con_sch_ctrl_arp_ip;
    end
  end

  // Mark a go-back decision of one byte into a window of 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_dec_one_s5 <= 1'b0;
    end else begin
      sch_dec_one_s5 <= !sch_stg_ok && !sch_erl_ok && !sch_pick_reply && sch_pick_one;
    end
  end

  // Hold back a session whose frame an abort ended until that frame is done, so that no later
  // frame of it starts beyond the hole. A resend starts at una and may go.
  integer h;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cut_q <= {N{1'b0}};
    end else begin
      sch_cut_q <= sch_cut_next;
    end
  end

  // Withdraw a decision from registered terms only, so that no input of the unit reaches a
  // grant. An event at the ports acts from the next cycle on, and the frames an abort or a drop
  // ends are covered by the cut masks from the cycle their done can reach the port. The offer
  // and both staging grants are registered from the next state of every term, so the terms of
  // the next decided session are looked up beside each session that the pick may choose.
  wire [N-1:0] sch_una_moved_next;
  always @(*) begin
    for (h = 0; h < N; h = h + 1) begin
      sch_cut_next[h] = (sch_abort_q || sch_cut_q[h]) && (sch_pframes[3*h+:3] != 3'd0);
      sch_drop_cut_next[h] = ((sch_drop_q && (sch_gb_ses_q == h[5:0])) || sch_drop_cut_q[h]) &&
          (sch_frames[3*h+:3] != 3'd0);
    end
  end
  wire [N-1:0] sch_done_hot_next = {{(N - 1) {1'b0}}, tx_sch_done_valid} << tx_sch_done_session;
  wire [N-1:0] sch_stop_next = sch_una_moved_next | sch_clearing_next;
  wire [N-1:0] sch_hold_cut_next = sch_cut_next | sch_drop_cut_next;
  genvar l;
  generate
    for (l = 0; l < N; l = l + 1) begin : g_look
      assign sch_look[3*l+:3] = {sch_done_hot_next[l], sch_stop_next[l], sch_hold_cut_next[l]};
    end
  endgenerate

  wire [2:0] sch_look_next = sch_stg_ok ? sch_look[3*sch_stg_ses+:3] :
      (sch_erl_ok ? sch_look[3*sch_erl_ses+:3] : (sch_pick_reply ? sch_look[2:0] : sch_pick_look));
  wire sch_block_new_next = |(sch_retx_due_next & ~sch_clearing_next);
  wire sch_dec_hit_next = sch_look_next[2] || (sch_dec_own_next && sch_look_next[1]) ||
      (sch_dec_cut_next && sch_look_next[0]) || (!sch_dec_retx_next && sch_block_new_next) ||
      (!sch_dec_retx_next && sch_dec_own_next && rxp_sch_rst_wait);
  wire sch_offer_next = sch_dec_valid_next && (!sch_dec_stale_next || sch_dec_reply_next) &&
      !sch_dec_hit_next;

  // Offer the decision whether or not bk_tx is ready, and revise it freely until bk_tx takes it.
  // The port and the grant logic take copies of their own, so that the port flop is placed at
  // its pin. A staging or early decision is made only on an idle bk_tx with no decision shown,
  // so bk_tx is ready whenever one is offered, and its grant goes out without ready.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_offer_q <= 1'b0;
    end else begin
      sch_offer_q <= sch_offer_next;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tx_valid <= 1'b0;
      sch_ing_stg_grant <= 1'b0;
      sch_bat_erl_grant <= 1'b0;
    end else begin
      sch_tx_valid <= sch_offer_next;
      sch_ing_stg_grant <= sch_offer_next && sch_stg_ok;
      sch_bat_erl_grant <= sch_offer_next && !sch_stg_ok && sch_erl_ok;
    end
  end

  // Grants that move a session's state. The one-byte go-back into a window of 0 leaves rd at
  // una, as the probe does, so that the byte goes first once the window opens.
  wire sch_grant_one = sch_grant && (sch_dec_class_s5 == BK_SCH_CL_GOBACK) && sch_dec_one_s5;
  wire sch_grant_advance = sch_grant && (
      ((sch_dec_class_s5 == BK_SCH_CL_GOBACK) && !sch_dec_one_s5) ||
      (sch_dec_class_s5 == BK_SCH_CL_DATA) || (sch_dec_class_s5 == BK_SCH_CL_STAGE));
  wire sch_grant_fin = sch_grant && ((sch_dec_class_s5 == BK_SCH_CL_CTRL) ||
      (sch_dec_class_s5 == BK_SCH_CL_FIN)) && (sch_dec_ctrl_s5 == BK_CTRL_FIN);
  assign sch_fin_taken = sch_grant && (sch_dec_class_s5 == BK_SCH_CL_FIN);
  assign sch_kap_taken = sch_grant && (sch_dec_class_s5 == BK_SCH_CL_FIN) &&
      (sch_dec_ctrl_s5 == BK_CTRL_KEEPALIVE);
  wire sch_grant_pre = sch_grant && !sch_grant_reply && abortable(sch_dec_kind_s5, sch_dec_ctrl_s5);

  bk_sch_state u_state (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bat_sch_valid         (bat_sch_valid),
      .bat_sch_session       (bat_sch_session),
      .bat_sch_closed_seq    (bat_sch_closed_seq),
      .con_init_valid        (con_init_valid),
      .con_init_session      (con_init_session),
      .con_init_iss1         (con_init_iss1),
      .con_clear_valid       (con_clear_valid),
      .con_clear_session     (con_clear_session),
      .con_mss               (con_mss),
      .trx_snd_una           (trx_snd_una),
      .trx_sch_resend_valid  (trx_sch_resend_valid),
      .trx_sch_resend_session(trx_sch_resend_session),
      .rtx_sch_rewind_valid  (rtx_sch_rewind_valid),
      .rtx_sch_rewind_session(rtx_sch_rewind_session),
      .sch_win_below_una     (sch_win_below_una),
      .sch_win_drained       (sch_win_drained),
      .sch_win_drained_s3    (sch_win_drained_next),
      .sch_win_resend_len    (sch_win_resend_len),
      .sch_win_goback_ok_s3  (sch_win_goback_ok_s3),
      .sch_win_below_max_s3  (sch_win_below_max_s3),
      .sch_dec_valid_s5      (sch_dec_valid_s5),
      .sch_dec_class_s5      (sch_dec_class_s5),
      .sch_tx_session        (sch_dec_session_s5),
      .sch_tx_len            (sch_dec_len_s5),
      .sch_grant             (sch_grant),
      .sch_grant_reply       (sch_grant_reply),
      .sch_grant_advance     (sch_grant_advance),
      .sch_grant_fin         (sch_grant_fin),
      .sch_grant_one         (sch_grant_one),
      .sch_done_valid_d1     (sch_done_valid_d1),
      .sch_done_commit_d1    (sch_done_commit_d1),
      .sch_done_session_d1   (sch_done_session_d1),
      .sch_done_seq_d1       (sch_done_seq_d1),
      .sch_done_end          (sch_done_end),
      .sch_done_reply        (sch_done_reply),
      .sch_grant_pre         (sch_grant_pre),
      .sch_done_pre          (sch_done_pre),
      .sch_done_spec         (sch_done_spec),
      .sch_done_early        (sch_done_early),
      .sch_done_back         (sch_done_back),
      .sch_done_advance      (sch_done_advance),
      .sch_lat_hit           (sch_lat_hit),
      .sch_lat_ses           (sch_lat_ses),
      .sch_lat_move          (sch_lat_move),
      .sch_lat_ses_q         (sch_lat_ses_q),
      .sch_lat_rd_q          (sch_lat_rd_q),
      .sch_tx_lat_len        (sch_lat_len_q),
      .sch_rd                (sch_rd),
      .sch_max               (sch_max),
      .sch_closed            (sch_closed),
      .sch_una               (sch_una),
      .sch_mss               (sch_mss),
      .sch_frames            (sch_frames),
      .sch_pframes           (sch_pframes),
      .sch_resend_stale      (sch_resend_stale),
      .sch_open              (sch_open),
      .sch_rewind            (sch_rewind),
      .sch_resend            (sch_resend),
      .sch_fin_sent          (sch_fin_sent),
      .sch_rto_one           (sch_rto_one),
      .sch_rewind_settling   (sch_rewind_settling),
      .sch_rto_sent          (sch_rto_sent),
      .sch_erl_wait          (sch_erl_wait),
      .sch_una_moved         (sch_una_moved),
      .sch_una_moved_next    (sch_una_moved_next),
      .sch_busy_q            (sch_con_busy),
      .sch_drained_q         (sch_con_drained),
      .sch_snd_max           (sch_snd_max),
      .sch_retx_due_next     (sch_retx_due_next),
      .sch_fresh             (sch_fresh),
      .sch_fresh_next        (sch_fresh_next),
      .sch_idle              (sch_idle),
      .sch_held              (sch_held),
      .sch_held_next         (sch_held_next),
      .sch_resend_empty      (sch_resend_empty),
      .sch_una_moving        (sch_una_moving),
      .sch_touched           (sch_touched)
  );

  bk_sch_done u_done (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tx_sch_done_valid     (tx_sch_done_valid),
      .tx_sch_done_commit    (tx_sch_done_commit),
      .tx_sch_done_session   (tx_sch_done_session),
      .tx_sch_done_kind      (tx_sch_done_kind),
      .tx_sch_done_ctrl      (tx_sch_done_ctrl),
      .tx_sch_done_seq       (tx_sch_done_seq),
      .tx_sch_done_len       (tx_sch_done_len),
      .tx_sch_done_ack       (tx_sch_done_ack),
      .tx_sch_done_stamp     (tx_sch_done_stamp),
      .sch_max               (sch_max),
      .sch_open              (sch_open),
      .sch_probe_only        (sch_win_probe_only_s1),
      .tx_sch_rej_valid      (tx_sch_rej_valid),
      .tx_sch_rej_session    (tx_sch_rej_session),
      .sch_done_valid_d1     (sch_done_valid_d1),
      .sch_done_commit_d1    (sch_done_commit_d1),
      .sch_done_session_d1   (sch_done_session_d1),
      .sch_done_seq_d1       (sch_done_seq_d1),
      .sch_done_end          (sch_done_end),
      .sch_done_reply        (sch_done_reply),
      .sch_done_spec         (sch_done_spec),
      .sch_done_early        (sch_done_early),
      .sch_done_back         (sch_done_back),
      .sch_done_advance      (sch_done_advance),
      .sch_done_kap_abort    (sch_done_kap_abort),
      .sch_done_pre          (sch_done_pre),
      .sch_rxp_rst_done      (sch_rxp_rst_done),
      .sch_rxp_rst_commit    (sch_rxp_rst_commit),
      .sch_rtx_commit_valid  (sch_rtx_commit_valid),
      .sch_rtx_commit_session(sch_rtx_commit_session),
      .sch_rtx_commit_seq    (sch_rtx_commit_seq),
      .sch_rtx_commit_len    (sch_rtx_commit_len),
      .sch_rtx_commit_retx   (sch_rtx_commit_retx),
      .sch_rtx_commit_fin    (sch_rtx_commit_fin),
      .sch_cmt_valid_q       (sch_cmt_valid_q),
      .sch_cmt_session_q     (sch_cmt_session_q),
      .sch_cmt_fin_q         (sch_cmt_fin_q),
      .sch_trx_ackd_valid    (sch_trx_ackd_valid),
      .sch_trx_ackd_session  (sch_trx_ackd_session),
      .sch_trx_ackd_ack      (sch_trx_ackd_ack),
      .sch_trx_ackd_stamp    (sch_trx_ackd_stamp),
      .sch_trx_ackd_pure     (sch_trx_ackd_pure),
      .sch_cnt_valid         (sch_cnt_valid),
      .sch_cnt_session       (sch_cnt_session),
      .sch_cnt_id            (sch_cnt_id),
      .sch_cnt_amount        (sch_cnt_amount)
  );

  // Count the frames bk_tx holds that an abort ends, from the grant to the done at the port, and
  // those that an abort has already ended. Dones come in grant order, so the ended ones are done
  // first. A request arriving now counts at once, a cycle before its flag is set. After an abort,
  // wait until bk_tx holds none of these frames before the next. Without the wait, the random
  // traffic of the unit testbench with 3 percent loss was resent without end.
  wire [N-1:0] sch_retx_in = ({{(N - 1) {1'b0}}, trx_sch_resend_valid} << trx_sch_resend_session) |
      ({{(N - 1) {1'b0}}, rtx_sch_rewind_valid} << rtx_sch_rewind_session);
  wire [N-1:0] sch_retx_gone = ({{(N - 1) {1'b0}}, con_init_valid} << con_init_session) |
      ({{(N - 1) {1'b0}}, con_clear_valid} << con_clear_session);
  wire [N-1:0] sch_retx_soon = sch_retx_wait | (sch_retx_in & sch_live & ~sch_retx_gone);

  wire sch_abt_grant = sch_grant && abortable(sch_dec_kind_s5, sch_dec_ctrl_s5);
  wire sch_abt_done = tx_sch_done_valid && abortable(tx_sch_done_kind, tx_sch_done_ctrl);
  reg sch_abt_wait_q;
  reg [1:0] sch_abt_held_q;
  reg [1:0] sch_abt_ended_q;
  wire [1:0] sch_abt_held = sch_abt_held_q + {1'b0, sch_abt_grant} - {1'b0, sch_abt_done};
  wire [1:0] sch_abt_ended = sch_abort_q ? sch_abt_held :
      (sch_abt_ended_q - {1'b0, sch_abt_done && (sch_abt_ended_q != 2'd0)});
  wire sch_abt_live = (sch_abt_held != sch_abt_ended);

  // Abort for every pending retransmission, also one whose session waits for a frame of its
  // own that no abort ends, so that such a frame never lets another session's long frame go
  // whole ahead of the resend
  wire sch_abort_next = (|sch_retx_soon) && sch_abt_live && !sch_abt_wait_q && !sch_abort_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_abort_q <= 1'b0;
      sch_abt_wait_q <= 1'b0;
      sch_abt_held_q <= 2'd0;
      sch_abt_ended_q <= 2'd0;
    end else begin
      sch_abort_q <= sch_abort_next;
      if (sch_abort_q) begin
        sch_abt_wait_q <= 1'b1;
      end else if (sch_abt_held == 2'd0) begin
        sch_abt_wait_q <= 1'b0;
      end
      sch_abt_held_q  <= sch_abt_held;
      sch_abt_ended_q <= sch_abt_ended;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tx_abort <= 1'b0;
    end else begin
      sch_tx_abort <= sch_abort_next;
    end
  end

  // Watch a go-back frame while it waits in bk_tx's header slot, and end it there once an ACK has
  // passed its first byte, so that no byte below the new una goes on the line. Its done rolls rd
  // back, and rd is then lifted to una. A resend is left to go, because a rollback to the old una
  // would send every byte in flight again.
  reg sch_gb_held_q;
  reg sch_gb_armed_q;
  reg [31:0] sch_gb_seq_q;
  reg [31:0] sch_gb_una_q;
  // Only the sign of the difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] sch_gb_ahead = sch_gb_seq_q - sch_gb_una_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire sch_drop_next = sch_gb_held_q && sch_gb_armed_q && !tx_sch_ready && !sch_drop_q &&
      sch_gb_ahead[31];

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_gb_held_q <= 1'b0;
      sch_gb_armed_q <= 1'b0;
      sch_gb_ses_q <= 6'd0;
      sch_gb_seq_q <= 32'd0;
      sch_gb_una_q <= 32'd0;
      sch_drop_q <= 1'b0;
    end else begin
      if (sch_grant) begin
        sch_gb_held_q <= (sch_dec_class_s5 == BK_SCH_CL_GOBACK);
        sch_gb_ses_q <= sch_dec_session_s5;
        sch_gb_seq_q <= sch_tx_seq;
      end else if (tx_sch_ready || sch_drop_q) begin
        sch_gb_held_q <= 1'b0;
      end
      sch_gb_armed_q <= sch_gb_held_q && !sch_grant;
      sch_gb_una_q <= trx_snd_una[32*sch_gb_ses_q+:32];
      sch_drop_q <= sch_drop_next;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tx_drop <= 1'b0;
    end else begin
      sch_tx_drop <= sch_drop_next;
    end
  end

  // Hold back the session of a dropped go-back frame until all its frames are done. The drop
  // frees bk_tx's header slot in the cycle its done reaches the port, so without the hold a
  // frame of the session could be granted from rd before the rollback.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_drop_cut_q <= {N{1'b0}};
    end else begin
      sch_drop_cut_q <= sch_drop_cut_next;
    end
  end

  // Track a granted RST of no session until its done, for the checker of the abort, since it is
  // no session's frame
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  reg sch_reply_held_q;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reply_held_q <= 1'b0;
    end else if (sch_grant_reply) begin
      sch_reply_held_q <= 1'b1;
    end else if (tx_sch_done_valid && (tx_sch_done_kind == BK_FR_REPLY)) begin
      sch_reply_held_q <= 1'b0;
    end
  end

endmodule
