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
    output wire          sch_rxp_rst_ready,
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
    // receive state
    input  wire [2047:0] trx_snd_una,
    input  wire [2047:0] trx_snd_wnd,
    input  wire [2047:0] trx_cwnd,
    input  wire [2047:0] trx_rcv_nxt,
    input  wire [  63:0] trx_ack_pend,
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
    input  wire          ing_sch_stg_spec,
    input  wire [   5:0] ing_sch_stg_session,
    input  wire [   8:0] ing_sch_stg_len,
    output wire          sch_ing_stg_grant,
    input  wire          tx_idle,
    // early header emission
    input  wire          bat_sch_erl_valid,
    input  wire [   5:0] bat_sch_erl_session,
    output wire          sch_bat_erl_grant,
    input  wire          bat_sch_lat_valid,
    input  wire [   5:0] bat_sch_lat_session,
    input  wire [  13:0] bat_sch_lat_len,
    output reg           sch_tx_lat_valid,
    output reg           sch_tx_lat_ok,
    output reg  [  13:0] sch_tx_lat_len,
    // grants to bk_tx
    output wire          sch_tx_valid,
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
    // commits
    output reg           sch_rtx_commit_valid,
    output reg  [   5:0] sch_rtx_commit_session,
    output reg  [  31:0] sch_rtx_commit_seq,
    output reg  [  13:0] sch_rtx_commit_len,
    output reg           sch_rtx_commit_retx,
    output reg           sch_rtx_commit_fin,
    output reg           sch_trx_ackd_valid,
    output reg  [   5:0] sch_trx_ackd_session,
    output reg  [  31:0] sch_trx_ackd_ack,
    output reg  [  31:0] sch_trx_ackd_stamp,
    // counters
    output reg           sch_cnt_valid,
    output reg  [   5:0] sch_cnt_session,
    output reg  [   3:0] sch_cnt_id,
    output reg  [  13:0] sch_cnt_amount,

    // Published per-session state
    output wire [2047:0] sch_snd_max
);

  `include "bk_defs.vh"
  `include "bk_tx_defs.vh"

  localparam integer N = BK_SESSIONS;
  localparam [2:0] STALE = BK_SCH_STALE[2:0];
  localparam [2:0] HOLD = BK_SCH_HOLD[2:0];

  // Classes of the decided frame
  localparam [3:0] CL_CTRL = 4'd0;
  localparam [3:0] CL_RESEND = 4'd1;
  localparam [3:0] CL_GOBACK = 4'd2;
  localparam [3:0] CL_ACK = 4'd3;
  localparam [3:0] CL_DATA = 4'd4;
  localparam [3:0] CL_PROBE = 4'd5;
  localparam [3:0] CL_FIN = 4'd6;
  localparam [3:0] CL_STAGE = 4'd7;
  localparam [3:0] CL_EARLY = 4'd8;
  localparam [3:0] CL_REPLY = 4'd9;

  // Classes of the two-level pick
  localparam [1:0] PK_RETX = 2'd0;
  localparam [1:0] PK_ACK = 2'd1;
  localparam [1:0] PK_DATA = 2'd2;
  localparam [1:0] PK_PROBE = 2'd3;
  localparam integer GROUPS = N / 8;
  localparam integer CNT_DEPTH = 4;

  // Lowest set bit at or above a start index, else the lowest set bit
  function automatic [6:0] rr_pick;
    input [N-1:0] request;
    input [5:0] start;
    reg [N-1:0] upper;
    integer b;
    begin
      upper   = request & ({N{1'b1}} << start);
      rr_pick = 7'd0;
      for (b = N - 1; b >= 0; b = b - 1) begin
        if (request[b]) begin
          rr_pick = {1'b1, b[5:0]};
        end
      end
      for (b = N - 1; b >= 0; b = b - 1) begin
        if (upper[b]) begin
          rr_pick = {1'b1, b[5:0]};
        end
      end
    end
  endfunction

  // Lowest set bit of a group of eight
  function automatic [2:0] low8;
    input [7:0] request;
    integer b;
    begin
      low8 = 3'd0;
      for (b = 7; b >= 0; b = b - 1) begin
        if (request[b]) begin
          low8 = b[2:0];
        end
      end
    end
  endfunction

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
  reg  [N-1:0] sch_stage_q;
  reg  [N-1:0] sch_spec_q;
  reg  [N-1:0] sch_stg_done_q;
  reg  [ 31:0] sch_rd_q            [0:N-1];
  reg  [ 31:0] sch_max_q           [0:N-1];
  reg  [ 31:0] sch_closed_q        [0:N-1];
  reg  [ 31:0] sch_una_q           [0:N-1];
  reg  [  2:0] sch_frames_q        [0:N-1];
  reg  [  2:0] sch_pframes_q       [0:N-1];
  reg  [  2:0] sch_stale_q         [0:N-1];
  reg  [  2:0] sch_hold_q          [0:N-1];
  reg  [N-1:0] sch_open_q;
  reg  [N-1:0] sch_rewind_q;
  reg  [N-1:0] sch_resend_q;
  reg  [N-1:0] sch_rto_one_q;
  reg  [N-1:0] sch_rto_sent_q;
  reg  [N-1:0] sch_una_moved_q;
  reg  [ 13:0] sch_mss_q           [0:N-1];
  reg  [N-1:0] sch_ack_pend_q;
  reg  [N-1:0] sch_probe_q;

  // Decided frame
  reg          sch_dec_valid_s5;
  reg          sch_dec_stale_s5;
  reg  [  3:0] sch_dec_class_s5;
  reg          sch_dec_spec_s5;

  // Done stage
  reg          sch_done_valid_d1;
  reg          sch_done_commit_d1;
  reg  [  5:0] sch_done_session_d1;
  reg  [  2:0] sch_done_kind_d1;
  reg  [  2:0] sch_done_ctrl_d1;
  reg  [ 31:0] sch_done_seq_d1;
  reg  [ 13:0] sch_done_len_d1;
  reg  [ 31:0] sch_done_ack_d1;
  reg  [ 31:0] sch_done_stamp_d1;
  reg  [ 14:0] sch_done_low_sum_d1;
  reg  [ 14:0] sch_done_low_inc_d1;
  reg  [ 17:0] sch_done_high_inc_d1;
  reg          sch_done_one_d1;

  // Window pipelines
  wire [N-1:0] sch_win_data_ok;
  wire [N-1:0] sch_win_below_max;
  wire [N-1:0] sch_win_below_una;
  wire [N-1:0] sch_win_probe_ok;
  wire [N-1:0] sch_win_drained;
  wire [ 13:0] sch_win_len         [0:N-1];
  wire [ 13:0] sch_win_resend_len  [0:N-1];
  wire [ 13:0] sch_win_cap         [0:N-1];

  genvar s;
  generate
    for (s = 0; s < N; s = s + 1) begin : g_win
      assign sch_snd_max[32*s+:32] = sch_max_q[s];

      bk_sch_win #(
          .SPAN_W(BK_SCH_SPAN_W)
      ) u_win (
          .clk                  (clk),
          .rst_n                (rst_n),
          .sch_win_init         (con_init_valid && (con_init_session == s)),
          .sch_win_rd           (sch_rd_q[s][BK_SCH_SPAN_W-1:0]),
          .sch_win_snd_max      (sch_max_q[s][BK_SCH_SPAN_W-1:0]),
          .sch_win_closed       (sch_closed_q[s][BK_SCH_SPAN_W-1:0]),
          .sch_win_closing      (bat_sch_valid && (bat_sch_session == s)),
          .sch_win_una          (sch_una_q[s][BK_SCH_SPAN_W-1:0]),
          .sch_win_snd_wnd      (trx_snd_wnd[32*s+:32]),
          .sch_win_cwnd         (trx_cwnd[32*s+:32]),
          .sch_win_cc_en        (cfg_ses_cc_en[s]),
          .sch_win_mss          (sch_mss_q[s]),
          .sch_win_data_ok_s4   (sch_win_data_ok[s]),
          .sch_win_len_s4       (sch_win_len[s]),
          .sch_win_below_max_s4 (sch_win_below_max[s]),
          .sch_win_below_una_s4 (sch_win_below_una[s]),
          .sch_win_probe_ok_s4  (sch_win_probe_ok[s]),
          .sch_win_resend_len_s4(sch_win_resend_len[s]),
          .sch_win_drained_s4   (sch_win_drained[s]),
          .sch_win_cap_s3       (sch_win_cap[s])
      );
    end
  endgenerate

  // Per-session flags for the pick
  reg [N-1:0] sch_fresh;
  reg [N-1:0] sch_fresh_next;
  reg [N-1:0] sch_idle;
  reg [N-1:0] sch_held;
  reg [N-1:0] sch_held_next;
  reg [N-1:0] sch_stage_end;
  reg [N-1:0] sch_resend_empty;
  reg [N-1:0] sch_rewind_now;
  reg [N-1:0] sch_lift_now;
  reg [N-1:0] sch_touched;
  integer i;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_stage_end[i] = sch_stg_done_q[i] && !seq_before(sch_closed_q[i], sch_rd_q[i]);
      sch_fresh[i] = sch_open_q[i] && (sch_stale_q[i] == 3'd0) && !sch_stage_q[i];
      sch_fresh_next[i] = sch_open_q[i] && (sch_stale_q[i] <= 3'd1) &&
          (!sch_stage_q[i] || sch_stage_end[i]);
      sch_idle[i] = (sch_frames_q[i] == 3'd0);
      sch_held[i] = (sch_hold_q[i] != 3'd0);
      sch_held_next[i] = (sch_hold_q[i] > 3'd1);
      sch_resend_empty[i] = (sch_win_resend_len[i] == 14'd0);
    end
  end

  // A move of una in the grant cycle itself still withdraws the grant, as the registered
  // move covers only the cycles after it
  reg [N-1:0] sch_una_moving;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_una_moving[i] = (trx_snd_una[32*i+:32] != sch_una_q[i]);
    end
  end

  // Register the level requests of bk_trx and bk_rtx where they enter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ack_pend_q <= {N{1'b0}};
      sch_probe_q <= {N{1'b0}};
    end else begin
      sch_ack_pend_q <= trx_ack_pend;
      sch_probe_q <= rtx_sch_probe;
    end
  end

  // Preemption: a pending retransmission stops new data and aborts what bk_tx holds
  wire [N-1:0] sch_retx_wait = (sch_resend_q | sch_rewind_q) & sch_open_q;
  wire sch_block_new = |sch_retx_wait;

  // Candidates of each class
  wire [N-1:0] sch_resend_req = sch_resend_q & sch_fresh & sch_idle & ~sch_resend_empty;
  wire [N-1:0] sch_goback_req = sch_win_data_ok & sch_win_below_max & sch_fresh & ~sch_rewind_q &
      ~sch_rto_sent_q;
  wire [N-1:0] sch_ack_req = sch_ack_pend_q & sch_fresh & sch_idle & ~sch_held & ~sch_win_data_ok;
  wire [N-1:0] sch_new_ok = {N{!sch_block_new}};
  wire [N-1:0] sch_data_req = sch_win_data_ok & ~sch_win_below_max & sch_fresh & ~sch_rewind_q &
      ~sch_resend_q & sch_new_ok;
  wire [N-1:0] sch_probe_req = sch_win_probe_ok & sch_probe_q & sch_fresh & sch_idle & ~sch_held &
      sch_new_ok;

  // Candidates of the next cycle, for the first level of the pick. They take a session in the
  // last cycle of its stale count, and the second level checks the picked session against this
  // cycle's candidates.
  wire [N-1:0] sch_resend_next = sch_resend_q & sch_fresh_next & sch_idle & ~sch_resend_empty;
  wire [N-1:0] sch_goback_next = sch_win_data_ok & sch_win_below_max & sch_fresh_next &
      ~sch_rewind_q & ~sch_rto_sent_q;
  wire [N-1:0] sch_ack_next = trx_ack_pend & sch_fresh_next & sch_idle & ~sch_held_next &
      ~sch_win_data_ok;
  wire [N-1:0] sch_data_next = sch_win_data_ok & ~sch_win_below_max & sch_fresh_next &
      ~sch_rewind_q & ~sch_resend_q & sch_new_ok;
  wire [N-1:0] sch_probe_next = sch_win_probe_ok & rtx_sch_probe & sch_fresh_next & sch_idle &
      ~sch_held_next & sch_new_ok;

  // Control frames: FIN waits for the session to drain, the others use rd unless bk_con sets the seq
  reg [N-1:0] sch_fin_sent_q;
  wire [5:0] sch_ctrl_session = con_sch_ctrl_session;
  // ARP frames carry no sequence number and go out before the session opens
  wire sch_ctrl_arp = (con_sch_ctrl_kind == BK_CTRL_ARP_REQ) ||
      (con_sch_ctrl_kind == BK_CTRL_ARP_REPLY);
  wire sch_ctrl_uses_rd = !con_sch_ctrl_seq_set && !sch_ctrl_arp;
  wire [31:0] sch_ctrl_closed = sch_closed_q[sch_ctrl_session];
  wire sch_ctrl_fin_again = sch_fin_sent_q[sch_ctrl_session] &&
      (sch_rd_q[sch_ctrl_session] == sch_ctrl_closed + 32'd1);
  wire sch_ctrl_drained = (sch_win_drained[sch_ctrl_session] || sch_ctrl_fin_again) &&
      sch_idle[sch_ctrl_session];

  // Pick the sequence number of a control frame a cycle ahead. The candidate
  // is used only if the request was held and the session's rd and closed were
  // left alone since, so a request that uses rd waits one more cycle.
  reg [31:0] sch_ctrl_seq_q;
  reg sch_ctrl_seq_ok_q;
  reg [31:0] sch_ctrl_seq_d;

  // A FIN always sits at the end of the data, also when it is sent again
  always @(*) begin
    if (con_sch_ctrl_kind == BK_CTRL_FIN) begin
      sch_ctrl_seq_d = sch_ctrl_closed;
    end else if (con_sch_ctrl_kind == BK_CTRL_KEEPALIVE) begin
      sch_ctrl_seq_d = sch_rd_q[sch_ctrl_session] - 32'd1;
    end else begin
      sch_ctrl_seq_d = sch_rd_q[sch_ctrl_session];
    end
  end

  wire sch_ctrl_closing = bat_sch_valid && (bat_sch_session == sch_ctrl_session);
  wire sch_ctrl_taken = sch_tx_valid && (sch_dec_class_s5 == CL_CTRL);
  reg sch_ctrl_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ctrl_seq_q <= 32'd0;
      sch_ctrl_seq_ok_q <= 1'b0;
    end else begin
      sch_ctrl_seq_q <= sch_ctrl_seq_d;
      sch_ctrl_seq_ok_q <= con_sch_ctrl_valid && !sch_ctrl_taken && !sch_ctrl_ready_q &&
          !sch_touched[sch_ctrl_session] && !sch_ctrl_closing;
    end
  end

  wire sch_ctrl_req = con_sch_ctrl_valid && sch_run_q && !sch_ctrl_ready_q &&
      (!sch_ctrl_uses_rd || (sch_fresh[sch_ctrl_session] && sch_ctrl_seq_ok_q)) &&
      ((con_sch_ctrl_kind != BK_CTRL_FIN) || sch_ctrl_drained);

  // Send the FIN again once rd is back at the end of the data, after a rewind or a rollback
  reg [N-1:0] sch_fin_req;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_fin_req[i] = sch_fin_sent_q[i] && sch_fresh[i] && sch_idle[i] && !sch_held[i] &&
          sch_win_drained[i] && !sch_win_below_una[i] && !sch_rewind_q[i] && !sch_resend_q[i];
    end
  end

  // Look up the FIN's sequence number and ack a cycle ahead of the pick
  wire [6:0] sch_pick_fin = rr_pick(sch_fin_req, 6'd0);
  reg sch_fin_v_q;
  reg [5:0] sch_fin_ses_q;
  reg sch_fin_ok_q;
  reg [5:0] sch_fin_ses_f2;
  reg [31:0] sch_fin_seq_q;
  reg [31:0] sch_fin_ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fin_v_q <= 1'b0;
      sch_fin_ses_q <= 6'd0;
      sch_fin_ok_q <= 1'b0;
      sch_fin_ses_f2 <= 6'd0;
      sch_fin_seq_q <= 32'd0;
      sch_fin_ack_q <= 32'd0;
    end else begin
      sch_fin_v_q <= sch_pick_fin[6];
      sch_fin_ses_q <= sch_pick_fin[5:0];
      sch_fin_ok_q <= sch_fin_v_q && !sch_touched[sch_fin_ses_q];
      sch_fin_ses_f2 <= sch_fin_ses_q;
      sch_fin_seq_q <= sch_closed_q[sch_fin_ses_q];
      sch_fin_ack_q <= trx_rcv_nxt[32*sch_fin_ses_q+:32];
    end
  end

  wire sch_fin_cand = sch_fin_ok_q && sch_fin_req[sch_fin_ses_f2];

  // Round-robin pointers, one per class
  reg [5:0] sch_ptr_retx_q;
  reg [5:0] sch_ptr_ack_q;
  reg [5:0] sch_ptr_data_q;
  reg [5:0] sch_ptr_probe_q;

  // First level: choose the class of the next cycle and one session in each group of eight
  wire [N-1:0] sch_retx_next = sch_resend_next | sch_goback_next;
  reg [1:0] sch_l1_class;
  reg [N-1:0] sch_l1_req;
  reg [5:0] sch_l1_ptr;
  always @(*) begin
    if (|sch_retx_next) begin
      sch_l1_class = PK_RETX;
      sch_l1_req = sch_retx_next;
      sch_l1_ptr = sch_ptr_retx_q;
    end else if (|sch_ack_next) begin
      sch_l1_class = PK_ACK;
      sch_l1_req = sch_ack_next;
      sch_l1_ptr = sch_ptr_ack_q;
    end else if (|sch_data_next) begin
      sch_l1_class = PK_DATA;
      sch_l1_req = sch_data_next;
      sch_l1_ptr = sch_ptr_data_q;
    end else begin
      sch_l1_class = PK_PROBE;
      sch_l1_req = sch_probe_next;
      sch_l1_ptr = sch_ptr_probe_q;
    end
  end

  reg [1:0] sch_l1_class_q;
  reg [GROUPS-1:0] sch_l1_valid_q;
  reg [GROUPS-1:0] sch_l1_upper_q;
  reg [2:0] sch_l1_idx_q[0:GROUPS-1];

  // Bits at or above the pointer count first, as in a round robin over all sessions
  wire [GROUPS-1:0] sch_l1_at = {{(GROUPS - 1) {1'b0}}, 1'b1} << sch_l1_ptr[5:3];
  wire [GROUPS-1:0] sch_l1_after = ~((sch_l1_at << 1) - {{(GROUPS - 1) {1'b0}}, 1'b1});

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_l1
      wire [7:0] sch_grp_req = sch_l1_req[8*g+:8];
      wire [7:0] sch_grp_upper = sch_l1_after[g] ? sch_grp_req :
          (sch_l1_at[g] ? (sch_grp_req & (8'hff << sch_l1_ptr[2:0])) : 8'd0);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sch_l1_valid_q[g] <= 1'b0;
          sch_l1_upper_q[g] <= 1'b0;
          sch_l1_idx_q[g] <= 3'd0;
        end else begin
          sch_l1_valid_q[g] <= (sch_grp_req != 8'd0);
          sch_l1_upper_q[g] <= (sch_grp_upper != 8'd0);
          sch_l1_idx_q[g] <= (sch_grp_upper != 8'd0) ? low8(sch_grp_upper) : low8(sch_grp_req);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_l1_class_q <= PK_RETX;
    end else begin
      sch_l1_class_q <= sch_l1_class;
    end
  end

  // Take a resend request as it arrives beside the groups, so that it is decided in the next cycle
  wire [5:0] sch_rin_ses = trx_sch_resend_session;
  wire sch_rin_ok = trx_sch_resend_valid && sch_open_q[sch_rin_ses] && sch_fresh_next[sch_rin_ses] &&
      sch_idle[sch_rin_ses] && !sch_resend_empty[sch_rin_ses];
  reg sch_rin_q;
  reg [5:0] sch_rin_ses_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rin_q <= 1'b0;
      sch_rin_ses_q <= 6'd0;
    end else begin
      sch_rin_q <= sch_rin_ok;
      sch_rin_ses_q <= sch_rin_ses;
    end
  end

  // Second level: check each group's session against this cycle's candidates
  reg [N-1:0] sch_l2_req;
  always @(*) begin
    case (sch_l1_class_q)
      PK_RETX: sch_l2_req = sch_resend_req | sch_goback_req;
      PK_ACK: sch_l2_req = sch_ack_req;
      PK_DATA: sch_l2_req = sch_data_req;
      default: sch_l2_req = sch_probe_req;
    endcase
  end

  wire [GROUPS-1:0] sch_l2_ok;
  wire [GROUPS-1:0] sch_l2_resend;
  wire [31:0] sch_l2_seq[0:GROUPS-1];
  wire [13:0] sch_l2_len[0:GROUPS-1];
  wire [GROUPS-1:0] sch_l2_touched;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_l2
      localparam [2:0] GROUP = g;
      wire [5:0] sch_ses = {GROUP, sch_l1_idx_q[g]};
      assign sch_l2_ok[g] = sch_l1_valid_q[g] && sch_l2_req[sch_ses];
      assign sch_l2_resend[g] = sch_resend_req[sch_ses];
      assign sch_l2_seq[g] = ((sch_l1_class_q == PK_RETX) && sch_resend_req[sch_ses]) ?
          sch_una_q[sch_ses] : sch_rd_q[sch_ses];
      assign sch_l2_len[g] = (sch_l1_class_q == PK_PROBE) ? 14'd1 :
          ((sch_l1_class_q == PK_ACK) ? 14'd0 : (((sch_l1_class_q == PK_RETX) &&
          sch_resend_req[sch_ses]) ? sch_win_resend_len[sch_ses] : sch_win_len[sch_ses]));
      assign sch_l2_touched[g] = sch_touched[sch_ses];
    end
  endgenerate

  // Pick the lowest group with a session at or above the pointer, else the lowest group
  wire [GROUPS-1:0] sch_l2_upper = sch_l2_ok & sch_l1_upper_q;
  wire [GROUPS-1:0] sch_l2_pool = (sch_l2_upper != {GROUPS{1'b0}}) ? sch_l2_upper : sch_l2_ok;
  wire [GROUPS-1:0] sch_l2_sel = sch_l2_pool & ~(sch_l2_pool - {{(GROUPS - 1) {1'b0}}, 1'b1});
  wire sch_l2_found = (sch_l2_ok != {GROUPS{1'b0}});
  wire sch_l2_group_retx = sch_l2_found && (sch_l1_class_q == PK_RETX);
  wire sch_l2_rin = sch_rin_q && sch_resend_req[sch_rin_ses_q];
  wire sch_l2_retx = sch_l2_group_retx || sch_l2_rin;

  reg [5:0] sch_l2_session;
  reg [31:0] sch_l2_pick_seq;
  reg [13:0] sch_l2_pick_len;
  reg sch_l2_pick_resend;
  reg sch_l2_pick_touched;
  always @(*) begin
    sch_l2_session = 6'd0;
    sch_l2_pick_seq = 32'd0;
    sch_l2_pick_len = 14'd0;
    sch_l2_pick_resend = 1'b0;
    sch_l2_pick_touched = 1'b0;
    for (i = 0; i < GROUPS; i = i + 1) begin
      if (sch_l2_sel[i]) begin
        sch_l2_session = sch_l2_session | {i[2:0], sch_l1_idx_q[i]};
        sch_l2_pick_seq = sch_l2_pick_seq | sch_l2_seq[i];
        sch_l2_pick_len = sch_l2_pick_len | sch_l2_len[i];
        sch_l2_pick_resend = sch_l2_pick_resend | sch_l2_resend[i];
        sch_l2_pick_touched = sch_l2_pick_touched | sch_l2_touched[i];
      end
    end
  end

  // Choose the class and build the frame
  reg sch_found;
  reg [3:0] sch_pick_class;
  reg [5:0] sch_pick_session;
  reg [2:0] sch_pick_kind;
  reg [31:0] sch_pick_seq;
  reg [13:0] sch_pick_len;
  reg sch_pick_touched;
  always @(*) begin
    sch_found = 1'b1;
    sch_pick_class = CL_CTRL;
    sch_pick_session = sch_ctrl_session;
    sch_pick_kind = BK_FR_CTRL;
    sch_pick_seq = con_sch_ctrl_seq;
    sch_pick_len = 14'd0;
    sch_pick_touched = sch_touched[sch_ctrl_session];
    if (sch_ctrl_req) begin
      if (sch_ctrl_uses_rd) begin
        sch_pick_seq = sch_ctrl_seq_q;
      end
    end else if (sch_l2_group_retx) begin
      sch_pick_class = sch_l2_pick_resend ? CL_RESEND : CL_GOBACK;
      sch_pick_session = sch_l2_session;
      sch_pick_kind = BK_FR_RETX;
      sch_pick_seq = sch_l2_pick_seq;
      sch_pick_len = sch_l2_pick_len;
      sch_pick_touched = sch_l2_pick_touched;
    end else if (sch_l2_rin) begin
      sch_pick_class = CL_RESEND;
      sch_pick_session = sch_rin_ses_q;
      sch_pick_kind = BK_FR_RETX;
      sch_pick_seq = sch_una_q[sch_rin_ses_q];
      sch_pick_len = sch_win_resend_len[sch_rin_ses_q];
      sch_pick_touched = sch_touched[sch_rin_ses_q];
    end else if (sch_fin_cand) begin
      sch_pick_class = CL_FIN;
      sch_pick_session = sch_fin_ses_f2;
      sch_pick_seq = sch_fin_seq_q;
      sch_pick_touched = sch_touched[sch_fin_ses_f2];
    end else if (sch_l2_found) begin
      sch_pick_session = sch_l2_session;
      sch_pick_seq = sch_l2_pick_seq;
      sch_pick_len = sch_l2_pick_len;
      sch_pick_touched = sch_l2_pick_touched;
      case (sch_l1_class_q)
        PK_ACK: begin
          sch_pick_class = CL_ACK;
          sch_pick_kind  = BK_FR_ACK;
        end
        PK_DATA: begin
          sch_pick_class = CL_DATA;
          sch_pick_kind  = BK_FR_DATA;
        end
        default: begin
          sch_pick_class = CL_PROBE;
          sch_pick_kind  = BK_FR_PROBE;
        end
      endcase
    end else begin
      sch_found = 1'b0;
    end
  end

  // Put a reply RST behind bk_con's frame and any retransmission. Session 0 is only its
  // channel: its grant and done leave every session's frame counts alone. The grant ignores
  // the stale flag for a reply, which reads no session state.
  wire sch_pick_reply = rxp_sch_rst_valid && sch_run_q && !sch_ctrl_req && !sch_l2_retx &&
      !sch_block_new;
  wire sch_pick_fin_again = !sch_ctrl_req && !sch_l2_retx && !sch_pick_reply && sch_fin_cand;
  wire sch_done_reply = (sch_done_kind_d1 == BK_FR_REPLY);

  // Events that change a session's state this cycle
  wire sch_done_ev = sch_done_valid_d1;
  wire sch_init_ev = con_init_valid;
  wire sch_clear_ev = con_clear_valid;
  wire sch_dec_new = (sch_dec_class_s5 == CL_DATA) || (sch_dec_class_s5 == CL_PROBE) ||
      (sch_dec_class_s5 == CL_STAGE) || (sch_dec_class_s5 == CL_EARLY);
  wire       sch_dec_hit = (sch_done_ev && (sch_done_session_d1 == sch_tx_session)) ||
      (sch_init_ev && (con_init_session == sch_tx_session)) ||
      (sch_clear_ev && (con_clear_session == sch_tx_session)) ||
      ((sch_dec_class_s5 != CL_CTRL) && (sch_dec_class_s5 != CL_REPLY) &&
          (sch_una_moved_q[sch_tx_session] || sch_una_moving[sch_tx_session])) ||
      (sch_dec_new && sch_block_new);
  // Offer the grant only while bk_tx is ready, so that the decision can be revised every cycle
  // without withdrawing a valid that was already shown.
  assign sch_tx_valid = sch_dec_valid_s5 && (!sch_dec_stale_s5 || (sch_dec_class_s5 == CL_REPLY)) &&
      !sch_dec_hit && tx_sch_ready && sch_run_q;
  wire sch_grant = sch_tx_valid;
  wire sch_grant_reply = sch_grant && (sch_dec_class_s5 == CL_REPLY);

  // Tell bk_con from a flop in the cycle after the grant, and take no control frame meanwhile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ctrl_ready_q <= 1'b0;
    end else begin
      sch_ctrl_ready_q <= sch_ctrl_taken;
    end
  end

  assign sch_con_ctrl_ready = sch_ctrl_ready_q;
  assign sch_rxp_rst_ready = sch_grant_reply;
  assign sch_rxp_rst_done = sch_done_valid_d1 && sch_done_reply;
  assign sch_rxp_rst_commit = sch_done_commit_d1;
  assign sch_ing_stg_grant = sch_grant && (sch_dec_class_s5 == CL_STAGE);
  assign sch_bat_erl_grant = sch_grant && (sch_dec_class_s5 == CL_EARLY);

  // Take a staging frame only when it can be granted in the next cycle, else it is withdrawn
  // Every term comes from registers or the window pipeline, so that the choice does not sit
  // behind the round-robin picks. rd at the closed boundary is the window's drained flag, which
  // lags a close notice by a cycle, so a notice of the session in this cycle also refuses.
  wire [5:0] sch_stg_ses = ing_sch_stg_session;
  wire [31:0] sch_stg_rd = sch_rd_q[sch_stg_ses];
  wire [13:0] sch_stg_cap = sch_win_cap[sch_stg_ses];
  wire sch_stg_ok = ing_sch_stg_valid && sch_run_q && tx_idle && !sch_dec_valid_s5 &&
      !con_sch_ctrl_valid && !sch_block_new && !con_init_valid && !con_clear_valid &&
      sch_fresh[sch_stg_ses] && sch_idle[sch_stg_ses] && !sch_una_moved_q[sch_stg_ses] &&
      !sch_rewind_q[sch_stg_ses] && !sch_resend_q[sch_stg_ses] && sch_win_drained[sch_stg_ses] &&
      !(bat_sch_valid && (bat_sch_session == sch_stg_ses)) && bat_con_empty[sch_stg_ses] &&
      (cfg_ses_cutoff_ns[BK_CUTOFF_W*sch_stg_ses+:BK_CUTOFF_W] == {BK_CUTOFF_W{1'b0}}) &&
      ({5'd0, ing_sch_stg_len} <= sch_stg_cap) && (ing_sch_stg_len != 9'd0);

  // Take an early start on the same terms with a full MSS of window. A staging frame granted in
  // the same cycle takes precedence in the decision register.
  wire [5:0] sch_erl_ses = bat_sch_erl_session;
  wire [13:0] sch_erl_mss = sch_mss_q[sch_erl_ses];
  wire sch_erl_ok = bat_sch_erl_valid && !rxp_sch_rst_valid && sch_run_q &&
      tx_idle && !sch_dec_valid_s5 && !con_sch_ctrl_valid && !con_init_valid &&
      !con_clear_valid && sch_fresh[sch_erl_ses] && sch_idle[sch_erl_ses] &&
      !sch_una_moved_q[sch_erl_ses] && !sch_rewind_q[sch_erl_ses] && !sch_resend_q[sch_erl_ses] &&
      sch_win_drained[sch_erl_ses] && !(bat_sch_valid && (bat_sch_session == sch_erl_ses)) &&
      (sch_win_cap[sch_erl_ses] == sch_erl_mss) && (sch_erl_mss != 14'd0);

  // Latch the early frame of a session, also in the cycle of its grant
  reg [N-1:0] sch_erl_wait_q;
  wire [5:0] sch_lat_ses = bat_sch_lat_session;
  wire sch_lat_grant = sch_grant && (sch_dec_class_s5 == CL_EARLY) && (sch_tx_session == sch_lat_ses);
  // A latch that meets the done of its aborted frame is dropped, since no rollback follows it
  wire sch_lat_done = sch_done_valid_d1 && (sch_done_kind_d1 == BK_FR_EARLY) &&
      (sch_done_session_d1 == sch_lat_ses);
  wire sch_lat_hit = bat_sch_lat_valid && (sch_erl_wait_q[sch_lat_ses] || sch_lat_grant) &&
      !sch_lat_done;
  wire sch_lat_fit = (bat_sch_lat_len != 14'd0) && (bat_sch_lat_len <= sch_win_cap[sch_lat_ses]);
  // A clear drops the batch before its latch, so end the waiting frame as a failed latch
  wire sch_lat_kill = con_clear_valid && sch_erl_wait_q[con_clear_session];

  // Move rd past the batch a cycle after the latch, from registered rd and length, to keep the
  // window check and the session mux off the path into rd. Nothing else moves the session's rd
  // meanwhile.
  reg [5:0] sch_lat_ses_q;
  reg [31:0] sch_lat_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tx_lat_valid <= 1'b0;
      sch_tx_lat_ok <= 1'b0;
      sch_tx_lat_len <= {BK_LEN_W{1'b0}};
      sch_lat_ses_q <= 6'd0;
      sch_lat_rd_q <= 32'd0;
    end else begin
      sch_tx_lat_valid <= sch_lat_hit || sch_lat_kill;
      sch_tx_lat_ok <= sch_lat_fit && !sch_lat_kill;
      sch_tx_lat_len <= bat_sch_lat_len;
      sch_lat_ses_q <= sch_lat_ses;
      sch_lat_rd_q <= sch_rd_q[sch_lat_ses];
    end
  end

  // A done of the aborted frame in the same cycle drops the move, since no rollback follows it
  wire sch_lat_move = sch_tx_lat_valid && sch_tx_lat_ok && !(sch_done_valid_d1 &&
      (sch_done_kind_d1 == BK_FR_EARLY) && (sch_done_session_d1 == sch_lat_ses_q));

  // Rewind once nothing of the session is in flight, and lift rd back to una after late ACKs
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_rewind_now[i] = sch_rewind_q[i] && sch_open_q[i] && sch_idle[i] &&
          !(sch_dec_valid_s5 && (sch_tx_session == i[5:0]));
      sch_lift_now[i] = !sch_rewind_now[i] && sch_fresh[i] && sch_idle[i] && sch_win_below_una[i] &&
          !(sch_dec_valid_s5 && (sch_tx_session == i[5:0]));
      sch_touched[i] = sch_rewind_now[i] || sch_lift_now[i] || sch_una_moved_q[i] ||
          (sch_grant && !sch_grant_reply && (sch_tx_session == i[5:0])) ||
          (sch_lat_move && (sch_lat_ses_q == i[5:0])) ||
          (sch_done_ev && !sch_done_reply && (sch_done_session_d1 == i[5:0])) ||
          (sch_init_ev && (con_init_session == i[5:0])) ||
          (sch_clear_ev && (con_clear_session == i[5:0]));
    end
  end

  // Decision register, revised every cycle until bk_tx takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_dec_valid_s5 <= 1'b0;
      sch_dec_stale_s5 <= 1'b0;
      sch_dec_class_s5 <= CL_CTRL;
      sch_dec_spec_s5 <= 1'b0;
      sch_tx_kind <= BK_FR_DATA;
      sch_tx_session <= {BK_SESSION_W{1'b0}};
      sch_tx_seq <= 32'd0;
      sch_tx_len <= {BK_LEN_W{1'b0}};
      sch_tx_ctrl <= BK_CTRL_SYN;
      sch_tx_ctrl_ack <= 32'd0;
      sch_tx_arp_mac <= 48'd0;
      sch_tx_arp_ip <= 32'd0;
    end else begin
      if (sch_stg_ok) begin
        sch_dec_valid_s5 <= 1'b1;
        sch_dec_stale_s5 <= 1'b0;
        sch_dec_class_s5 <= CL_STAGE;
        sch_dec_spec_s5 <= ing_sch_stg_spec;
        sch_tx_kind <= BK_FR_SPEC;
        sch_tx_session <= sch_stg_ses;
        sch_tx_seq <= sch_stg_rd;
        sch_tx_len <= {5'd0, ing_sch_stg_len};
      end else if (sch_erl_ok) begin
        sch_dec_valid_s5 <= 1'b1;
        sch_dec_stale_s5 <= 1'b0;
        sch_dec_class_s5 <= CL_EARLY;
        sch_dec_spec_s5 <= 1'b0;
        sch_tx_kind <= BK_FR_EARLY;
        sch_tx_session <= sch_erl_ses;
        sch_tx_seq <= sch_rd_q[sch_erl_ses];
        sch_tx_len <= {BK_LEN_W{1'b0}};
      end else if (sch_pick_reply) begin
        sch_dec_valid_s5 <= !sch_grant;
        sch_dec_stale_s5 <= 1'b0;
        sch_dec_class_s5 <= CL_REPLY;
        sch_dec_spec_s5 <= 1'b0;
        sch_tx_kind <= BK_FR_REPLY;
        sch_tx_session <= {BK_SESSION_W{1'b0}};
        sch_tx_seq <= rxp_sch_rst_seq;
        sch_tx_len <= {BK_LEN_W{1'b0}};
      end else begin
        sch_dec_valid_s5 <= sch_found && !sch_grant && sch_run_q;
        sch_dec_stale_s5 <= sch_pick_touched;
        sch_dec_class_s5 <= sch_pick_class;
        sch_dec_spec_s5 <= 1'b0;
        sch_tx_kind <= sch_pick_kind;
        sch_tx_session <= sch_pick_session;
        sch_tx_seq <= sch_pick_seq;
        sch_tx_len <= sch_pick_len;
      end
      if (sch_pick_reply) begin
        sch_tx_ctrl <= rxp_sch_rst_ack_en ? BK_CTRL_RST_ACK : BK_CTRL_RST;
        sch_tx_ctrl_ack <= rxp_sch_rst_ack;
      end else begin
        sch_tx_ctrl <= sch_pick_fin_again ? BK_CTRL_FIN : con_sch_ctrl_kind;
        sch_tx_ctrl_ack <= sch_pick_fin_again ? sch_fin_ack_q : con_sch_ctrl_ack;
      end
      sch_tx_arp_mac <= con_sch_ctrl_arp_mac;
      sch_tx_arp_ip <= con_sch_ctrl_arp_ip;
    end
  end

  // Round-robin pointers move past the granted session
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ptr_retx_q  <= 6'd0;
      sch_ptr_ack_q   <= 6'd0;
      sch_ptr_data_q  <= 6'd0;
      sch_ptr_probe_q <= 6'd0;
    end else if (sch_grant) begin
      case (sch_dec_class_s5)
        CL_RESEND, CL_GOBACK: sch_ptr_retx_q <= sch_tx_session + 6'd1;
        CL_ACK: sch_ptr_ack_q <= sch_tx_session + 6'd1;
        CL_DATA: sch_ptr_data_q <= sch_tx_session + 6'd1;
        CL_PROBE: sch_ptr_probe_q <= sch_tx_session + 6'd1;
        default: ;
      endcase
    end
  end

  // Register each done and compute the end of its sequence space
  wire sch_done_one = (tx_sch_done_kind == BK_FR_PROBE) ||
      ((tx_sch_done_kind == BK_FR_CTRL) && (tx_sch_done_ctrl == BK_CTRL_FIN));
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_done_valid_d1 <= 1'b0;
      sch_done_commit_d1 <= 1'b0;
      sch_done_session_d1 <= {BK_SESSION_W{1'b0}};
      sch_done_kind_d1 <= BK_FR_DATA;
      sch_done_ctrl_d1 <= BK_CTRL_SYN;
      sch_done_seq_d1 <= 32'd0;
      sch_done_len_d1 <= {BK_LEN_W{1'b0}};
      sch_done_ack_d1 <= 32'd0;
      sch_done_stamp_d1 <= 32'd0;
      sch_done_low_sum_d1 <= 15'd0;
      sch_done_low_inc_d1 <= 15'd0;
      sch_done_high_inc_d1 <= 18'd0;
      sch_done_one_d1 <= 1'b0;
    end else begin
      sch_done_valid_d1 <= tx_sch_done_valid;
      sch_done_commit_d1 <= tx_sch_done_commit;
      sch_done_session_d1 <= tx_sch_done_session;
      sch_done_kind_d1 <= tx_sch_done_kind;
      sch_done_ctrl_d1 <= tx_sch_done_ctrl;
      sch_done_seq_d1 <= tx_sch_done_seq;
      sch_done_len_d1 <= tx_sch_done_len;
      sch_done_ack_d1 <= tx_sch_done_ack;
      sch_done_stamp_d1 <= tx_sch_done_stamp;
      sch_done_low_sum_d1 <= {1'b0, tx_sch_done_seq[13:0]} + {1'b0, tx_sch_done_len};
      sch_done_low_inc_d1 <= {1'b0, tx_sch_done_seq[13:0]} + 15'd1;
      sch_done_high_inc_d1 <= tx_sch_done_seq[31:14] + 18'd1;
      sch_done_one_d1 <= sch_done_one;
    end
  end

  // Sum the end in two parts at the port, so that neither the kind nor a 32-bit carry sits
  // between bk_tx and the register
  wire [14:0] sch_done_low = sch_done_one_d1 ? sch_done_low_inc_d1 : sch_done_low_sum_d1;
  wire [31:0] sch_done_end = {sch_done_low[14] ? sch_done_high_inc_d1 : sch_done_seq_d1[31:14],
                              sch_done_low[13:0]};
  wire [5:0] sch_done_ses = sch_done_session_d1;
  wire sch_done_spec = (sch_done_kind_d1 == BK_FR_SPEC);
  wire sch_done_early = (sch_done_kind_d1 == BK_FR_EARLY);
  wire sch_done_pre = (sch_done_kind_d1 == BK_FR_DATA) || (sch_done_kind_d1 == BK_FR_PROBE) ||
      sch_done_early;
  wire       sch_done_pay = (sch_done_kind_d1 == BK_FR_DATA) || (sch_done_kind_d1 == BK_FR_RETX) ||
      (sch_done_kind_d1 == BK_FR_PROBE) || sch_done_spec || sch_done_early;
  wire sch_done_fin = (sch_done_kind_d1 == BK_FR_CTRL) && (sch_done_ctrl_d1 == BK_CTRL_FIN);
  wire       sch_done_arp = (sch_done_kind_d1 == BK_FR_CTRL) &&
      ((sch_done_ctrl_d1 == BK_CTRL_ARP_REQ) || (sch_done_ctrl_d1 == BK_CTRL_ARP_REPLY));
  wire       sch_done_no_ack = (sch_done_kind_d1 == BK_FR_CTRL) &&
      ((sch_done_ctrl_d1 == BK_CTRL_SYN) || (sch_done_ctrl_d1 == BK_CTRL_RST) || sch_done_arp);
  wire sch_end_below_max = seq_before(sch_done_end, sch_max_q[sch_done_ses]);
  wire sch_seq_below_max = seq_before(sch_done_seq_d1, sch_max_q[sch_done_ses]);
  wire sch_seq_below_rd = seq_before(sch_done_seq_d1, sch_rd_q[sch_done_ses]);
  wire sch_done_live = sch_done_ev && sch_open_q[sch_done_ses] && !sch_done_reply;
  wire sch_commit_ev = sch_done_live && sch_done_commit_d1;
  wire sch_rollback_ev = sch_done_live && !sch_done_commit_d1 && sch_seq_below_rd;
  wire sch_advance_max = sch_commit_ev && (sch_done_pay || sch_done_fin) && !sch_end_below_max;

  // Per-session state updates
  wire sch_grant_advance = sch_grant && ((sch_dec_class_s5 == CL_GOBACK)
      || (sch_dec_class_s5 == CL_DATA) || (sch_dec_class_s5 == CL_STAGE));
  wire sch_grant_fin = sch_grant && (((sch_dec_class_s5 == CL_CTRL) && (sch_tx_ctrl == BK_CTRL_FIN)) ||
      (sch_dec_class_s5 == CL_FIN));
  // A retransmission waits for a staging frame rather than aborting it
  wire sch_grant_pre = sch_grant && sch_dec_new && (sch_dec_class_s5 != CL_STAGE);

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
          sch_hold_q[t] <= 3'd0;
          sch_open_q[t] <= 1'b0;
          sch_rewind_q[t] <= 1'b0;
          sch_resend_q[t] <= 1'b0;
          sch_fin_sent_q[t] <= 1'b0;
          sch_rto_one_q[t] <= 1'b0;
          sch_rto_sent_q[t] <= 1'b0;
          sch_stage_q[t] <= 1'b0;
          sch_spec_q[t] <= 1'b0;
          sch_stg_done_q[t] <= 1'b0;
          sch_erl_wait_q[t] <= 1'b0;
        end else begin
          sch_una_q[t] <= trx_snd_una[32*t+:32];
          sch_mss_q[t] <= con_mss[14*t+:14];
          // A rewind takes una as it is in its own cycle, so a move in that cycle is spent
          sch_una_moved_q[t] <= sch_una_moving[t] && !sch_rewind_now[t];
          sch_frames_q[t] <= sch_frames_q[t] + sch_frames_up - sch_frames_down;
          sch_pframes_q[t] <= sch_pframes_q[t] + sch_pframes_up - sch_pframes_down;

          // Track the session's staging frame until its done, and after an admit until the
          // order's close notice has brought the closed boundary up to rd
          if (sch_me_grant && ((sch_dec_class_s5 == CL_STAGE) || (sch_dec_class_s5 == CL_EARLY))) begin
            sch_stage_q[t] <= 1'b1;
            sch_spec_q[t] <= sch_dec_spec_s5;
            sch_stg_done_q[t] <= 1'b0;
          end else if (sch_me_done && (sch_done_spec || sch_done_early)) begin
            sch_spec_q[t] <= 1'b0;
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
          end else if (sch_me_grant && (sch_dec_class_s5 == CL_EARLY)) begin
            sch_erl_wait_q[t] <= 1'b1;
          end

          // Mask the session while its window pipeline catches up
          if (sch_touched[t]) begin
            sch_stale_q[t] <= STALE;
          end else if (sch_stale_q[t] != 3'd0) begin
            sch_stale_q[t] <= sch_stale_q[t] - 3'd1;
          end

          // Hold level requests until bk_trx and bk_rtx have seen the commit
          if (sch_me_done && sch_done_commit_d1) begin
            sch_hold_q[t] <= HOLD;
          end else if (sch_hold_q[t] != 3'd0) begin
            sch_hold_q[t] <= sch_hold_q[t] - 3'd1;
          end

          if (bat_sch_valid && (bat_sch_session == t)) begin
            sch_closed_q[t] <= bat_sch_closed_seq;
          end

          if (sch_me_init) begin
            sch_open_q[t] <= 1'b1;
            sch_rd_q[t] <= con_init_iss1;
            sch_max_q[t] <= con_init_iss1;
            sch_closed_q[t] <= con_init_iss1;
            sch_rewind_q[t] <= 1'b0;
            sch_resend_q[t] <= 1'b0;
            sch_fin_sent_q[t] <= 1'b0;
            sch_rto_one_q[t] <= 1'b0;
            sch_rto_sent_q[t] <= 1'b0;
            sch_stage_q[t] <= 1'b0;
            sch_spec_q[t] <= 1'b0;
            sch_stg_done_q[t] <= 1'b0;
            sch_erl_wait_q[t] <= 1'b0;
          end else if (sch_me_clear) begin
            sch_erl_wait_q[t] <= 1'b0;
            sch_stage_q[t] <= 1'b0;
            sch_spec_q[t] <= 1'b0;
            sch_stg_done_q[t] <= 1'b0;
            sch_fin_sent_q[t] <= 1'b0;
            sch_open_q[t] <= 1'b0;
            sch_rewind_q[t] <= 1'b0;
            sch_resend_q[t] <= 1'b0;
            sch_rto_one_q[t] <= 1'b0;
            sch_rto_sent_q[t] <= 1'b0;
          end else begin
            // Move rd: rewind, lift, rollback or advance at the grant
            if (sch_rewind_now[t] || sch_lift_now[t]) begin
              sch_rd_q[t] <= trx_snd_una[32*t+:32];
            end else if (sch_me_done && sch_rollback_ev) begin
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

            if (sch_me_done && sch_advance_max) begin
              sch_max_q[t] <= sch_done_end;
            end

            // Retransmission requests
            if (rtx_sch_rewind_valid && (rtx_sch_rewind_session == t) && sch_open_q[t]) begin
              sch_rewind_q[t] <= 1'b1;
            end else if (sch_rewind_now[t]) begin
              sch_rewind_q[t] <= 1'b0;
            end

            // After a rewind, send one go-back segment and wait for una to move
            if (sch_rewind_now[t]) begin
              sch_rto_one_q[t] <= 1'b1;
              sch_rto_sent_q[t] <= 1'b0;
            end else if (sch_una_moved_q[t]) begin
              sch_rto_one_q[t] <= 1'b0;
              sch_rto_sent_q[t] <= 1'b0;
            end else if (sch_me_grant && (sch_dec_class_s5 == CL_GOBACK) && sch_rto_one_q[t]) begin
              sch_rto_sent_q[t] <= 1'b1;
            end

            if (trx_sch_resend_valid && (trx_sch_resend_session == t) && sch_open_q[t]) begin
              sch_resend_q[t] <= 1'b1;
            end else if (sch_rewind_now[t] || (sch_me_grant && (sch_dec_class_s5 == CL_RESEND)) ||
                         (sch_resend_q[t] && sch_fresh[t] && sch_idle[t]
                             && sch_resend_empty[t])) begin
              sch_resend_q[t] <= 1'b0;
            end
          end
        end
      end
    end
  endgenerate

  // Abort what bk_tx holds once, then wait for those frames to come back. A request arriving
  // now counts at once, a cycle before its flag is set, for the retransmission start.
  wire [N-1:0] sch_retx_in = ({{(N - 1) {1'b0}}, trx_sch_resend_valid} << trx_sch_resend_session) |
      ({{(N - 1) {1'b0}}, rtx_sch_rewind_valid} << rtx_sch_rewind_session);
  wire [N-1:0] sch_retx_gone = ({{(N - 1) {1'b0}}, con_init_valid} << con_init_session) |
      ({{(N - 1) {1'b0}}, con_clear_valid} << con_clear_session);
  wire [N-1:0] sch_retx_soon = sch_retx_wait | (sch_retx_in & sch_open_q & ~sch_retx_gone);
  reg [N-1:0] sch_preempt_ready;
  reg         sch_any_pframes;
  always @(*) begin
    sch_any_pframes = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      sch_preempt_ready[i] = sch_retx_soon[i] && (sch_frames_q[i] == sch_pframes_q[i]);
      sch_any_pframes = sch_any_pframes || (sch_pframes_q[i] != 3'd0);
    end
  end

  reg sch_abort_wait_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tx_abort <= 1'b0;
      sch_abort_wait_q <= 1'b0;
    end else begin
      sch_tx_abort <= !sch_abort_wait_q && sch_any_pframes && (|sch_preempt_ready) && !sch_tx_abort;
      if (sch_tx_abort) begin
        sch_abort_wait_q <= 1'b1;
      end else if (!sch_any_pframes) begin
        sch_abort_wait_q <= 1'b0;
      end
    end
  end

  // Commits, carried ACKs and counters
  wire sch_spab_ev = sch_done_live && !sch_done_commit_d1 && sch_done_spec && sch_spec_q[sch_done_ses];
  wire sch_retx_ev = sch_commit_ev && (sch_done_pay || sch_done_fin) && sch_seq_below_max;
  wire sch_seg_cnt = sch_commit_ev && !sch_done_arp;

  // Queue the counts of one, retransmissions and speculative aborts, behind the segment counts
  reg [BK_SESSION_W-1:0] sch_cq_session_q[0:CNT_DEPTH-1];
  reg [CNT_DEPTH-1:0] sch_cq_spab_q;
  reg [1:0] sch_cq_wr_q;
  reg [1:0] sch_cq_rd_q;
  reg [2:0] sch_cq_count_q;
  wire sch_cq_push = sch_retx_ev || sch_spab_ev;
  wire sch_cq_pop = (sch_cq_count_q != 3'd0) && !sch_seg_cnt;
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cq_wr_q <= 2'd0;
      sch_cq_rd_q <= 2'd0;
      sch_cq_count_q <= 3'd0;
      sch_cq_spab_q <= {CNT_DEPTH{1'b0}};
      for (q = 0; q < CNT_DEPTH; q = q + 1) begin
        sch_cq_session_q[q] <= {BK_SESSION_W{1'b0}};
      end
    end else begin
      if (sch_cq_push) begin
        sch_cq_session_q[sch_cq_wr_q] <= sch_done_ses;
        sch_cq_spab_q[sch_cq_wr_q] <= sch_spab_ev;
        sch_cq_wr_q <= sch_cq_wr_q + 2'd1;
      end
      if (sch_cq_pop) begin
        sch_cq_rd_q <= sch_cq_rd_q + 2'd1;
      end
      sch_cq_count_q <= sch_cq_count_q + {2'd0, sch_cq_push} - {2'd0, sch_cq_pop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rtx_commit_valid <= 1'b0;
      sch_rtx_commit_fin <= 1'b0;
      sch_rtx_commit_session <= {BK_SESSION_W{1'b0}};
      sch_rtx_commit_seq <= 32'd0;
      sch_rtx_commit_len <= {BK_LEN_W{1'b0}};
      sch_rtx_commit_retx <= 1'b0;
      sch_trx_ackd_valid <= 1'b0;
      sch_trx_ackd_session <= {BK_SESSION_W{1'b0}};
      sch_trx_ackd_ack <= 32'd0;
      sch_trx_ackd_stamp <= 32'd0;
      sch_cnt_valid <= 1'b0;
      sch_cnt_session <= {BK_SESSION_W{1'b0}};
      sch_cnt_id <= BK_CNT_TX_SEGMENTS;
      sch_cnt_amount <= {BK_CNT_AMOUNT_W{1'b0}};
    end else begin
      sch_rtx_commit_valid <= sch_commit_ev && (sch_done_pay || sch_done_fin);
      sch_rtx_commit_fin <= sch_done_fin;
      sch_rtx_commit_session <= sch_done_ses;
      sch_rtx_commit_seq <= sch_done_seq_d1;
      sch_rtx_commit_len <= sch_done_len_d1;
      sch_rtx_commit_retx <= sch_seq_below_max;
      sch_trx_ackd_valid <= sch_commit_ev && !sch_done_no_ack;
      sch_trx_ackd_session <= sch_done_ses;
      sch_trx_ackd_ack <= sch_done_ack_d1;
      sch_trx_ackd_stamp <= sch_done_stamp_d1;

      // Segments first, then the queued counts of one
      if (sch_seg_cnt) begin
        sch_cnt_valid <= 1'b1;
        sch_cnt_session <= sch_done_ses;
        sch_cnt_id <= BK_CNT_TX_SEGMENTS;
        sch_cnt_amount <= sch_done_len_d1;
      end else if (sch_cq_pop) begin
        sch_cnt_valid <= 1'b1;
        sch_cnt_session <= sch_cq_session_q[sch_cq_rd_q];
        sch_cnt_id <= sch_cq_spab_q[sch_cq_rd_q] ? BK_CNT_SPEC_ABORTS : BK_CNT_RETRANSMITS;
        sch_cnt_amount <= {{(BK_CNT_AMOUNT_W - 1) {1'b0}}, 1'b1};
      end else begin
        sch_cnt_valid <= 1'b0;
      end
    end
  end

  // Status toward bk_con
  genvar u;
  generate
    for (u = 0; u < N; u = u + 1) begin : g_status
      assign sch_con_busy[u] = !sch_idle[u];
      assign sch_con_drained[u] = sch_open_q[u] && sch_win_drained[u] && sch_idle[u] &&
          (sch_stale_q[u] == 3'd0);
    end
  endgenerate

endmodule
