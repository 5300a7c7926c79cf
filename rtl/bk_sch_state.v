// Scheduler per-session state

module bk_sch_state (
    input  wire          clk,
    input  wire          rst_n,
    // closed batches
    input  wire          bat_sch_valid,
    input  wire [   5:0] bat_sch_session,
    input  wire [  31:0] bat_sch_closed_seq,
    // session events from bk_con
    input  wire          con_init_valid,
    input  wire [   5:0] con_init_session,
    input  wire [  31:0] con_init_iss1,
    input  wire          con_clear_valid,
    input  wire [   5:0] con_clear_session,
    input  wire [ 895:0] con_mss,
    // receive state and retransmission requests
    input  wire [2047:0] trx_snd_una,
    input  wire          trx_sch_resend_valid,
    input  wire [   5:0] trx_sch_resend_session,
    input  wire          rtx_sch_rewind_valid,
    input  wire [   5:0] rtx_sch_rewind_session,
    // window pipelines
    input  wire [  63:0] sch_win_below_una,
    input  wire [  63:0] sch_win_drained,
    input  wire [  63:0] sch_win_drained_s3,
    input  wire [ 895:0] sch_win_resend_len,
    input  wire [  63:0] sch_win_goback_ok_s3,
    input  wire [  63:0] sch_win_below_max_s3,
    // decided frame and its grant
    input  wire          sch_dec_valid_s5,
    input  wire [   3:0] sch_dec_class_s5,
    input  wire [   5:0] sch_tx_session,
    input  wire [  13:0] sch_tx_len,
    input  wire          sch_grant,
    input  wire          sch_grant_reply,
    input  wire          sch_grant_advance,
    input  wire          sch_grant_fin,
    input  wire          sch_grant_one,
    // registered done
    input  wire          sch_done_valid_d1,
    input  wire          sch_done_commit_d1,
    input  wire [   5:0] sch_done_session_d1,
    input  wire [  31:0] sch_done_seq_d1,
    input  wire [  31:0] sch_done_end,
    input  wire          sch_done_reply,
    input  wire          sch_done_spec,
    input  wire          sch_grant_pre,
    input  wire          sch_done_pre,
    input  wire          sch_done_early,
    input  wire          sch_done_back,
    input  wire          sch_done_advance,
    // early frame latch
    input  wire          sch_lat_hit,
    input  wire [   5:0] sch_lat_ses,
    input  wire          sch_lat_move,
    input  wire [   5:0] sch_lat_ses_q,
    input  wire [  31:0] sch_lat_rd_q,
    input  wire [  13:0] sch_tx_lat_len,
    // session state
    output wire [2047:0] sch_rd,
    output wire [2047:0] sch_max,
    output wire [2047:0] sch_closed,
    output wire [2047:0] sch_una,
    output wire [ 895:0] sch_mss,
    output wire [ 191:0] sch_frames,
    output wire [ 191:0] sch_pframes,
    output wire [ 191:0] sch_resend_stale,
    output wire [  63:0] sch_open,
    output wire [  63:0] sch_rewind,
    output wire [  63:0] sch_resend,
    output wire [  63:0] sch_fin_sent,
    output wire [  63:0] sch_rto_sent,
    output wire [  63:0] sch_rto_one,
    output wire [  63:0] sch_rewind_settling,
    output wire [  63:0] sch_erl_wait,
    output wire [  63:0] sch_una_moved,
    // status toward bk_con and snd_max, each from flops of its own
    output reg  [  63:0] sch_busy_q,
    output reg  [  63:0] sch_drained_q,
    output wire [2047:0] sch_snd_max,
    output wire [  63:0] sch_una_moved_next,
    output wire [  63:0] sch_retx_due_next,
    // flags for the pick
    output reg  [  63:0] sch_fresh,
    output reg  [  63:0] sch_fresh_next,
    output reg  [  63:0] sch_idle,
    output reg  [  63:0] sch_held,
    output reg  [  63:0] sch_held_next,
    output reg  [  63:0] sch_resend_empty,
    output reg  [  63:0] sch_una_moving,
    output reg  [  63:0] sch_touched
);

  `include "bk_defs.vh"
  `include "bk_tx_defs.vh"

  localparam integer N = BK_SESSIONS;
  localparam [2:0] STALE = BK_SCH_STALE[2:0];
  localparam [2:0] HOLD = BK_SCH_HOLD[2:0];

  // Sequence order modulo 2^32
  function automatic seq_before;
    input [31:0] a;
    input [31:0] b;
    // Only the sign of the difference is used
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] diff;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      diff = a - b;
      seq_before = diff[31];
    end
  endfunction

  // Session state
  reg [N-1:0] sch_stage_q;
  reg [N-1:0] sch_stg_done_q;
  reg [ 31:0] sch_rd_q             [0:N-1];
  reg [ 31:0] sch_max_q            [0:N-1];
  reg [ 31:0] sch_closed_q         [0:N-1];
  reg [ 31:0] sch_una_q            [0:N-1];
  reg [  2:0] sch_frames_q         [0:N-1];
  reg [  2:0] sch_pframes_q        [0:N-1];
  reg [  2:0] sch_stale_q          [0:N-1];
  reg [  2:0] sch_resend_stale_q   [0:N-1];
  reg [N-1:0] sch_resend_touched;
  reg [  2:0] sch_hold_q           [0:N-1];
  reg [N-1:0] sch_open_q;
  reg [N-1:0] sch_rewind_q;
  reg [N-1:0] sch_resend_q;
  reg [N-1:0] sch_fin_sent_q;
  reg [N-1:0] sch_rto_one_q;
  reg [N-1:0] sch_rto_sent_q;
  reg [N-1:0] sch_rewind_settling_q;
  reg [N-1:0] sch_una_moved_q;
  reg [ 13:0] sch_mss_q            [0:N-1];
  reg [N-1:0] sch_erl_wait_q;
  reg [N-1:0] sch_closed_reached_q;
  reg [N-1:0] sch_alone_q;
  reg [N-1:0] sch_later_q;
  reg [ 31:0] sch_later_closed_q   [0:N-1];
  reg [ 31:0] sch_snd_max_q        [0:N-1];

  // Publish the state
  genvar s;
  generate
    for (s = 0; s < N; s = s + 1) begin : g_out
      assign sch_rd[32*s+:32] = sch_rd_q[s];
      assign sch_max[32*s+:32] = sch_max_q[s];
      assign sch_snd_max[32*s+:32] = sch_snd_max_q[s];
      assign sch_closed[32*s+:32] = sch_closed_q[s];
      assign sch_una[32*s+:32] = sch_una_q[s];
      assign sch_mss[14*s+:14] = sch_mss_q[s];
      assign sch_frames[3*s+:3] = sch_frames_q[s];
      assign sch_pframes[3*s+:3] = sch_pframes_q[s];
      assign sch_resend_stale[3*s+:3] = sch_resend_stale_q[s];
    end
  endgenerate

  assign sch_open = sch_open_q;
  assign sch_rewind = sch_rewind_q;
  assign sch_resend = sch_resend_q;
  assign sch_fin_sent = sch_fin_sent_q;
  assign sch_rto_sent = sch_rto_sent_q;
  assign sch_rto_one = sch_rto_one_q;
  assign sch_rewind_settling = sch_rewind_settling_q;
  assign sch_erl_wait = sch_erl_wait_q;
  assign sch_una_moved = sch_una_moved_q;

  // Per-session flags for the pick
  reg [N-1:0] sch_stage_end;
  reg [N-1:0] sch_rewind_now;
  reg [N-1:0] sch_lift_now;
  integer i;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_stage_end[i] = sch_stg_done_q[i] && sch_closed_reached_q[i];
      sch_fresh[i] = sch_open_q[i] && (sch_stale_q[i] == 3'd0) && !sch_stage_q[i];
      sch_fresh_next[i] = sch_open_q[i] && (sch_stale_q[i] <= 3'd1) &&
          (!sch_stage_q[i] || sch_stage_end[i]);
      sch_idle[i] = (sch_frames_q[i] == 3'd0);
      sch_held[i] = (sch_hold_q[i] != 3'd0);
      sch_held_next[i] = (sch_hold_q[i] > 3'd1);
      sch_resend_empty[i] = (sch_win_resend_len[14*i+:14] == 14'd0);
    end
  end

  // Find a move of una as it enters
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_una_moving[i] = (trx_snd_una[32*i+:32] != sch_una_q[i]);
    end
  end

  // A rewind takes una as it is in its own cycle, so a move in that cycle is spent
  assign sch_una_moved_next = sch_una_moving & ~sch_rewind_now;

  // Events that change a session's state this cycle
  wire sch_done_ev = sch_done_valid_d1;
  wire [5:0] sch_done_ses = sch_done_session_d1;
  wire sch_init_ev = con_init_valid;
  wire sch_clear_ev = con_clear_valid;

  // Rewind once nothing of the session is in flight, and lift rd back to una after late ACKs
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_rewind_now[i] = sch_rewind_q[i] && sch_open_q[i] && sch_idle[i] &&
          !(sch_dec_valid_s5 && (sch_tx_session == i[5:0]));
      sch_lift_now[i] = !sch_rewind_now[i] && sch_fresh[i] && sch_idle[i] && sch_win_below_una[i] &&
          !(sch_dec_valid_s5 && (sch_tx_session == i[5:0]));
      // Leave out the done of an aborted frame, which moves rd but neither una nor snd_max
      sch_resend_touched[i] = sch_rewind_now[i] || sch_lift_now[i] || sch_una_moved_q[i] ||
          (sch_grant && !sch_grant_reply && (sch_tx_session == i[5:0])) ||
          (sch_lat_move && (sch_lat_ses_q == i[5:0])) ||
          (sch_done_ev && !sch_done_reply && sch_done_commit_d1 && (sch_done_session_d1 == i[5:0])) ||
          (sch_init_ev && (con_init_session == i[5:0])) ||
          (sch_clear_ev && (con_clear_session == i[5:0]));
      sch_touched[i] = sch_resend_touched[i] ||
          (sch_done_ev && !sch_done_reply && !sch_done_commit_d1 && (sch_done_session_d1 == i[5:0]));
    end
  end

  // Per-session state updates
  genvar t;
  generate
    for (t = 0; t < N; t = t + 1) begin : g_state
      wire sch_me_grant = sch_grant && !sch_grant_reply && (sch_tx_session == t);
      wire sch_me_done = sch_done_ev && !sch_done_reply && (sch_done_ses == t);
      wire sch_me_init = sch_init_ev && (con_init_session == t);
      wire sch_me_clear = sch_clear_ev && (con_clear_session == t);
      wire [2:0] sch_frames_up = {2'b00, sch_me_grant};
      wire [2:0] sch_frames_down = {2'b00, sch_me_done};
      wire [2:0] sch_pframes_up = {2'b00, sch_me_grant && sch_grant_pre};
      wire [2:0] sch_pframes_down = {2'b00, sch_me_done && sch_done_pre};
      wire sch_me_closing = bat_sch_valid && (bat_sch_session == t);
      wire sch_alone_end = sch_me_grant || sch_rewind_now[t] || sch_lift_now[t];
      wire sch_me_back = sch_me_done && sch_done_back && seq_before(sch_done_seq_d1, sch_rd_q[t]);
      wire sch_me_advance = sch_me_done && sch_done_advance &&
          !seq_before(sch_done_end, sch_max_q[t]);
      wire [2:0] sch_frames_next = sch_frames_q[t] + sch_frames_up - sch_frames_down;
      wire sch_stale_ends = !sch_touched[t] && (sch_stale_q[t] <= 3'd1);

      // Compute the next state of the flags that hold back new data, first as if the session
      // were neither opened nor cleared in this cycle
      reg sch_rewind_kept;
      reg sch_resend_kept;
      reg sch_rto_one_kept;
      reg sch_rto_sent_kept;
      reg sch_settling_kept;
      always @(*) begin
        sch_rewind_kept = sch_rewind_q[t];
        sch_resend_kept = sch_resend_q[t];
        sch_rto_one_kept = sch_rto_one_q[t];
        sch_rto_sent_kept = sch_rto_sent_q[t];
        sch_settling_kept = sch_rewind_settling_q[t];

        // Flag the stale count that a rewind starts, up to its last cycle
        if (sch_rewind_now[t]) begin
          sch_settling_kept = 1'b1;
        end else if (sch_stale_q[t] <= 3'd1) begin
          sch_settling_kept = 1'b0;
        end

        // Retransmission requests
        if (rtx_sch_rewind_valid && (rtx_sch_rewind_session == t) && sch_open_q[t]) begin
          sch_rewind_kept = 1'b1;
        end else if (sch_rewind_now[t]) begin
          sch_rewind_kept = 1'b0;
        end

        // After a rewind, send one go-back segment and wait for una to move
        if (sch_rewind_now[t]) begin
          sch_rto_one_kept = 1'b1;
          sch_rto_sent_kept = 1'b0;
        end else if (sch_una_moved_q[t]) begin
          sch_rto_one_kept = 1'b0;
          sch_rto_sent_kept = 1'b0;
        end else if (sch_me_grant && sch_grant_one) begin
          // The probe byte sent again leaves the session as the first probe did
          sch_rto_one_kept = 1'b0;
        end else if (sch_me_grant && (sch_dec_class_s5 == BK_SCH_CL_GOBACK) &&
                     sch_rto_one_q[t]) begin
          sch_rto_sent_kept = 1'b1;
        end

        if (trx_sch_resend_valid && (trx_sch_resend_session == t) && sch_open_q[t]) begin
          sch_resend_kept = 1'b1;
        end else if (sch_rewind_now[t] || (sch_me_grant &&
                     (sch_dec_class_s5 == BK_SCH_CL_RESEND)) ||
                     (sch_resend_q[t] && sch_fresh[t] && sch_idle[t]
                         && sch_resend_empty[t])) begin
          sch_resend_kept = 1'b0;
        end
      end

      // Clear every flag at an open or a clear
      wire sch_me_reset = sch_me_init || sch_me_clear;
      wire sch_open_next = sch_me_reset ? sch_me_init : sch_open_q[t];
      wire sch_rewind_next = sch_rewind_kept && !sch_me_reset;
      wire sch_resend_next = sch_resend_kept && !sch_me_reset;
      wire sch_rto_one_next = sch_rto_one_kept && !sch_me_reset;
      wire sch_rto_sent_next = sch_rto_sent_kept && !sch_me_reset;
      wire sch_settling_next = sch_settling_kept && !sch_me_reset;

      // Form the hold of new data from the next state. bk_sch registers its reduction over every
      // session, which then sits on no grant. An open or a clear ends the hold, so it is applied
      // last, after the slower terms of the grant and the requests.
      assign sch_retx_due_next[t] = !sch_me_reset && sch_open_q[t] && (sch_resend_kept ||
          sch_rewind_kept || (sch_rto_one_kept && !sch_rto_sent_kept &&
              ((sch_win_below_max_s3[t] && sch_win_goback_ok_s3[t]) || sch_settling_kept)));

      // Copy snd_max for the port, and register the status toward bk_con from the next state
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sch_snd_max_q[t] <= 32'd0;
          sch_busy_q[t] <= 1'b0;
          sch_drained_q[t] <= 1'b0;
        end else begin
          if (sch_me_init) begin
            sch_snd_max_q[t] <= con_init_iss1;
          end else if (!sch_me_clear && sch_me_advance) begin
            sch_snd_max_q[t] <= sch_done_end;
          end
          sch_busy_q[t] <= (sch_frames_next != 3'd0);
          sch_drained_q[t] <= sch_open_next && sch_win_drained_s3[t] && (sch_frames_next == 3'd0) &&
              sch_stale_ends;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sch_rd_q[t] <= 32'd0;
          sch_max_q[t] <= 32'd0;
          sch_closed_q[t] <= 32'd0;
          sch_una_q[t] <= 32'd0;
          sch_una_moved_q[t] <= 1'b0;
          sch_mss_q[t] <= 14'd0;
          sch_frames_q[t] <= 3'd0;
          sch_pframes_q[t] <= 3'd0;
          sch_stale_q[t] <= 3'd0;
          sch_resend_stale_q[t] <= 3'd0;
          sch_hold_q[t] <= 3'd0;
          sch_open_q[t] <= 1'b0;
          sch_rewind_q[t] <= 1'b0;
          sch_resend_q[t] <= 1'b0;
          sch_fin_sent_q[t] <= 1'b0;
          sch_rto_one_q[t] <= 1'b0;
          sch_rto_sent_q[t] <= 1'b0;
          sch_rewind_settling_q[t] <= 1'b0;
          sch_stage_q[t] <= 1'b0;
          sch_stg_done_q[t] <= 1'b0;
          sch_erl_wait_q[t] <= 1'b0;
          sch_closed_reached_q[t] <= 1'b0;
          sch_alone_q[t] <= 1'b0;
          sch_later_q[t] <= 1'b0;
          sch_later_closed_q[t] <= 32'd0;
        end else begin
          sch_una_q[t] <= trx_snd_una[32*t+:32];
          sch_mss_q[t] <= con_mss[14*t+:14];
          sch_una_moved_q[t] <= sch_una_moved_next[t];
          sch_frames_q[t] <= sch_frames_next;
          sch_pframes_q[t] <= sch_pframes_q[t] + sch_pframes_up - sch_pframes_down;

          // Track the session's staging frame until its done, and after an admit until the
          // order's close notice has brought the closed boundary up to rd
          if (sch_me_grant && ((sch_dec_class_s5 == BK_SCH_CL_STAGE) ||
                               (sch_dec_class_s5 == BK_SCH_CL_EARLY))) begin
            sch_stage_q[t] <= 1'b1;
            sch_stg_done_q[t] <= 1'b0;
          end else if (sch_me_done && (sch_done_spec || sch_done_early)) begin
            sch_stg_done_q[t] <= 1'b1;
          end else if (sch_stage_end[t]) begin
            sch_stage_q[t] <= 1'b0;
            sch_stg_done_q[t] <= 1'b0;
          end

          // Wait for the latch of an early frame until it comes or the frame is done
          if (sch_me_done && sch_done_early) begin
            sch_erl_wait_q[t] <= 1'b0;
          end else if (sch_lat_hit && (sch_lat_ses == t)) begin
            sch_erl_wait_q[t] <= 1'b0;
          end else if (sch_me_grant && (sch_dec_class_s5 == BK_SCH_CL_EARLY)) begin
            sch_erl_wait_q[t] <= 1'b1;
          end

          // Compare the closed boundary with rd a cycle ahead of the stage end, to keep the
          // 32-bit compare off the pick. A session touched in this cycle may move rd, so it
          // waits a cycle for the compare of its new rd.
          sch_closed_reached_q[t] <= !seq_before(sch_closed_q[t], sch_rd_q[t]) && !sch_touched[t];

          // Mask the session while its window pipeline catches up
          if (sch_touched[t]) begin
            sch_stale_q[t] <= STALE;
          end else if (sch_stale_q[t] != 3'd0) begin
            sch_stale_q[t] <= sch_stale_q[t] - 3'd1;
          end

          sch_rewind_settling_q[t] <= sch_settling_next;
          sch_open_q[t] <= sch_open_next;
          sch_rewind_q[t] <= sch_rewind_next;
          sch_resend_q[t] <= sch_resend_next;
          sch_rto_one_q[t] <= sch_rto_one_next;
          sch_rto_sent_q[t] <= sch_rto_sent_next;

          // Mask the session's resend length the same way, past aborted dones only
          if (sch_resend_touched[t]) begin
            sch_resend_stale_q[t] <= STALE;
          end else if (sch_resend_stale_q[t] != 3'd0) begin
            sch_resend_stale_q[t] <= sch_resend_stale_q[t] - 3'd1;
          end

          // Hold level requests until bk_trx and bk_rtx have seen the commit
          if (sch_me_done && sch_done_commit_d1) begin
            sch_hold_q[t] <= HOLD;
          end else if (sch_hold_q[t] != 3'd0) begin
            sch_hold_q[t] <= sch_hold_q[t] - 3'd1;
          end

          // Send a batch that closes on a drained, idle session as a segment of its own. Hold
          // the session's later notices apart until its next grant, rewind or lift, where
          // they move the closed boundary together.
          if (sch_me_grant || sch_rewind_now[t] || sch_lift_now[t]) begin
            sch_alone_q[t] <= 1'b0;
          end else if (sch_me_closing && sch_open_q[t] && sch_win_drained[t] && sch_idle[t]) begin
            sch_alone_q[t] <= 1'b1;
          end

          if (sch_me_closing && sch_alone_q[t] && !sch_alone_end) begin
            sch_later_q[t] <= 1'b1;
            sch_later_closed_q[t] <= bat_sch_closed_seq;
          end else if (sch_alone_end) begin
            sch_later_q[t] <= 1'b0;
          end

          if (sch_me_closing && (!sch_alone_q[t] || sch_alone_end)) begin
            sch_closed_q[t] <= bat_sch_closed_seq;
          end else if (sch_alone_end && sch_later_q[t]) begin
            sch_closed_q[t] <= sch_later_closed_q[t];
          end

          if (sch_me_init) begin
            sch_rd_q[t] <= con_init_iss1;
            sch_max_q[t] <= con_init_iss1;
            sch_closed_q[t] <= con_init_iss1;
            sch_fin_sent_q[t] <= 1'b0;
            sch_stage_q[t] <= 1'b0;
            sch_stg_done_q[t] <= 1'b0;
            sch_erl_wait_q[t] <= 1'b0;
            sch_alone_q[t] <= 1'b0;
            sch_later_q[t] <= 1'b0;
          end else if (sch_me_clear) begin
            sch_alone_q[t] <= 1'b0;
            sch_later_q[t] <= 1'b0;
            sch_erl_wait_q[t] <= 1'b0;
            sch_stage_q[t] <= 1'b0;
            sch_stg_done_q[t] <= 1'b0;
            sch_fin_sent_q[t] <= 1'b0;
          end else begin
            // Move rd: rewind, lift, rollback or advance at the grant
            if (sch_rewind_now[t] || sch_lift_now[t]) begin
              sch_rd_q[t] <= trx_snd_una[32*t+:32];
            end else if (sch_me_back) begin
              sch_rd_q[t] <= sch_done_seq_d1;
            end else if (sch_lat_move && (sch_lat_ses_q == t)) begin
              sch_rd_q[t] <= sch_lat_rd_q + {18'd0, sch_tx_lat_len};
            end else if (sch_me_grant && sch_grant_advance) begin
              sch_rd_q[t] <= sch_rd_q[t] + {18'd0, sch_tx_len};
            end else if (sch_me_grant && sch_grant_fin) begin
              sch_rd_q[t] <= sch_closed_q[t] + 32'd1;
            end

            if (sch_me_grant && sch_grant_fin) begin
              sch_fin_sent_q[t] <= 1'b1;
            end

            if (sch_me_advance) begin
              sch_max_q[t] <= sch_done_end;
            end
          end
        end
      end
    end
  endgenerate

endmodule
