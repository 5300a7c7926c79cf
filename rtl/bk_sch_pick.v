// Scheduler two-level pick

module bk_sch_pick (
    input  wire          clk,
    input  wire          rst_n,
    // level requests and resends
    input  wire [  63:0] trx_ack_pend,
    input  wire [  63:0] trx_dupack_pend,
    input  wire [  63:0] rtx_sch_probe,
    input  wire          trx_sch_resend_valid,
    input  wire [   5:0] trx_sch_resend_session,
    // registered done
    input  wire          sch_done_valid_d1,
    input  wire          sch_done_commit_d1,
    input  wire [   5:0] sch_done_session_d1,
    input  wire          sch_done_reply,
    // session state
    input  wire [2047:0] sch_rd,
    input  wire [2047:0] sch_nxt,
    input  wire [2047:0] sch_una,
    input  wire [  63:0] sch_open,
    input  wire [  63:0] sch_rewind,
    input  wire [  63:0] sch_resend,
    input  wire [  63:0] sch_rto_sent,
    input  wire [  63:0] sch_fresh,
    input  wire [  63:0] sch_fresh_next,
    input  wire [  63:0] sch_idle,
    input  wire [  63:0] sch_held,
    input  wire [  63:0] sch_held_next,
    input  wire [  63:0] sch_resend_empty,
    input  wire [  63:0] sch_touched,
    input  wire [ 191:0] sch_frames,
    input  wire [ 191:0] sch_resend_stale,
    input  wire [  63:0] sch_una_moved,
    input  wire [  63:0] sch_una_moving,
    input  wire          sch_block_new,
    // window pipelines
    input  wire [  63:0] sch_win_data_ok,
    input  wire [  63:0] sch_win_goback_ok,
    input  wire [  63:0] sch_win_below_max,
    input  wire [  63:0] sch_win_probe_ok,
    input  wire [ 895:0] sch_win_len,
    input  wire [ 895:0] sch_win_resend_len,
    // bk_con's frame and the FIN sent again, ahead of the pick
    input  wire          sch_ctrl_req,
    input  wire          sch_ctrl_uses_rd,
    input  wire [   5:0] con_sch_ctrl_session,
    input  wire [  31:0] con_sch_ctrl_seq,
    input  wire [  31:0] sch_ctrl_seq_q,
    input  wire          sch_fin_cand,
    input  wire [   5:0] sch_fin_ses_f2,
    input  wire [  31:0] sch_fin_seq_q,
    // grant
    input  wire          sch_grant,
    input  wire [   3:0] sch_dec_class_s5,
    input  wire [   5:0] sch_tx_session,
    // per-session terms looked up at the picked session
    input  wire [ 191:0] sch_look,
    // picked frame
    output reg           sch_found,
    output reg  [   3:0] sch_pick_class,
    output reg  [   5:0] sch_pick_session,
    output reg  [   2:0] sch_pick_kind,
    output reg  [  31:0] sch_pick_seq,
    output reg  [  13:0] sch_pick_len,
    output reg           sch_pick_touched,
    output reg  [   2:0] sch_pick_look,
    output reg           sch_pick_one,
    output wire          sch_l2_retx
);

  `include "bk_defs.vh"
  `include "bk_pick.vh"
  `include "bk_tx_defs.vh"

  localparam integer N = BK_SESSIONS;
  localparam integer GROUPS = N / 8;

  // Classes of the two-level pick
  localparam [1:0] PK_RETX = 2'd0;
  localparam [1:0] PK_ACK = 2'd1;
  localparam [1:0] PK_DATA = 2'd2;
  localparam [1:0] PK_PROBE = 2'd3;

  // Register the level requests of bk_trx and bk_rtx where they enter
  reg [N-1:0] sch_ack_pend_q;
  reg [N-1:0] sch_dupack_pend_q;
  reg [N-1:0] sch_probe_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ack_pend_q <= {N{1'b0}};
      sch_dupack_pend_q <= {N{1'b0}};
      sch_probe_q <= {N{1'b0}};
    end else begin
      sch_ack_pend_q <= trx_ack_pend;
      sch_dupack_pend_q <= trx_dupack_pend;
      sch_probe_q <= rtx_sch_probe;
    end
  end

  // Candidates of each class
  wire [N-1:0] sch_resend_req = sch_resend & sch_fresh & sch_idle & ~sch_resend_empty;
  wire [N-1:0] sch_goback_req = sch_win_goback_ok & sch_win_below_max & sch_fresh & ~sch_rewind &
      ~sch_rto_sent;
  wire [N-1:0] sch_new_ok = {N{!sch_block_new}} & ~sch_dupack_pend_q;
  wire [N-1:0] sch_data_req = sch_win_data_ok & ~sch_win_below_max & sch_fresh & ~sch_rewind &
      ~sch_resend & sch_new_ok;

  // A due ACK rides on the session's data only while that data is a candidate, and such a data
  // frame ranks above the other sessions' data. An owed duplicate ACK never rides, and holds back
  // the session's new data until it has gone.
  wire [N-1:0] sch_ack_want = (sch_ack_pend_q & ~(sch_data_req | sch_goback_req)) |
      sch_dupack_pend_q;
  // Offer nothing but retransmissions while one is pending, so that no decision that would be
  // withdrawn keeps a session from its rewind.
  wire [N-1:0] sch_ack_req = sch_ack_want & sch_fresh & sch_idle & ~sch_held & {N{!sch_block_new}};
  wire [N-1:0] sch_probe_req = sch_win_probe_ok & sch_probe_q & sch_fresh & sch_idle & ~sch_held &
      sch_new_ok;

  // Candidates of the next cycle, for the first level of the pick. They take a session in the
  // last cycle of its stale count, and the second level checks the picked session against this
  // cycle's candidates.
  wire [N-1:0] sch_resend_next = sch_resend & sch_fresh_next & sch_idle & ~sch_resend_empty;
  wire [N-1:0] sch_goback_next = sch_win_goback_ok & sch_win_below_max & sch_fresh_next &
      ~sch_rewind & ~sch_rto_sent;
  // The classes that a pending retransmission holds are formed without sch_block_new, which
  // comes late through a reduction over every session. The first level applies it at its
  // registers, where it leaves only the retransmission class.
  wire [N-1:0] sch_data_open = sch_win_data_ok & ~sch_win_below_max & sch_fresh_next &
      ~sch_rewind & ~sch_resend & ~trx_dupack_pend;
  wire [N-1:0] sch_data_next = sch_data_open & {N{!sch_block_new}};
  wire [N-1:0] sch_ack_want_next = (trx_ack_pend & ~(sch_data_open | sch_goback_next)) |
      trx_dupack_pend;
  wire [N-1:0] sch_ack_open = sch_ack_want_next & sch_fresh_next & sch_idle & ~sch_held_next;
  wire [N-1:0] sch_ack_data_open = trx_ack_pend & sch_data_open;
  wire [N-1:0] sch_probe_open = sch_win_probe_ok & rtx_sch_probe & sch_fresh_next & sch_idle &
      ~sch_held_next & ~trx_dupack_pend;

  // Age each due ACK in ticks of 64 cycles from the cycle it fell due
  reg [5:0] sch_tick_q;
  reg [4:0] sch_ack_age_q[0:N-1];
  reg [N-1:0] sch_carrier_q;
  wire sch_tick = (sch_tick_q == 6'd63);
  wire sch_grant_own = sch_grant && (sch_dec_class_s5 != BK_SCH_CL_CTRL) &&
      (sch_dec_class_s5 != BK_SCH_CL_REPLY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tick_q <= 6'd0;
    end else begin
      sch_tick_q <= sch_tick_q + 6'd1;
    end
  end

  // Note a frame granted while the session's ACK is due, because it carries the ACK. The session
  // stays out of the order until its frames are done and the hold after a commit has passed, so
  // an ACK being paid off is not taken for a waiting one, and one whose carrier was aborted keeps
  // its age.
  genvar a;
  generate
    for (a = 0; a < N; a = a + 1) begin : g_ack_age
      localparam [5:0] SESSION = a;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sch_ack_age_q[a] <= 5'd0;
          sch_carrier_q[a] <= 1'b0;
        end else begin
          if (!sch_ack_pend_q[a]) begin
            sch_ack_age_q[a] <= 5'd0;
          end else if (sch_tick && (sch_ack_age_q[a] != 5'd31)) begin
            sch_ack_age_q[a] <= sch_ack_age_q[a] + 5'd1;
          end
          if (!sch_ack_pend_q[a]) begin
            sch_carrier_q[a] <= 1'b0;
          end else if (sch_grant_own && (sch_tx_session == SESSION)) begin
            sch_carrier_q[a] <= 1'b1;
          end else if (sch_idle[a]) begin
            sch_carrier_q[a] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Mark the waiting ACKs of the highest age among those that will ride on new data. A short
  // stale mask of the session does not take it out. The mark is built in three registered steps
  // (the waiting ACKs, the ages present, the highest age), because in one cycle it was the
  // unit's worst path. At a tick the ages move a step ahead of the ages present, so the mark is
  // empty for that cycle.
  wire [N-1:0] sch_ack_waits = sch_ack_pend_q & ~sch_carrier_q & ~sch_held & sch_win_data_ok &
      ~sch_win_below_max & ~sch_rewind & ~sch_resend & sch_new_ok;
  reg [N-1:0] sch_ack_waits_q;
  reg [N-1:0] sch_ack_waits_d1;
  reg [31:0] sch_age_seen;
  reg [31:0] sch_age_seen_q;
  reg [4:0] sch_age_top;
  reg [N-1:0] sch_ack_top_q;
  integer j;
  genvar v;
  generate
    for (v = 0; v < 32; v = v + 1) begin : g_age_seen
      localparam [4:0] AGE = v;
      wire [N-1:0] sch_at_age;
      for (a = 0; a < N; a = a + 1) begin : g_at
        assign sch_at_age[a] = sch_ack_waits_q[a] && (sch_ack_age_q[a] == AGE);
      end
      always @(*) begin
        sch_age_seen[v] = |sch_at_age;
      end
    end
  endgenerate

  always @(*) begin
    sch_age_top = 5'd0;
    for (j = 1; j < 32; j = j + 1) begin
      if (sch_age_seen_q[j]) begin
        sch_age_top = j[4:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ack_waits_q <= {N{1'b0}};
      sch_ack_waits_d1 <= {N{1'b0}};
      sch_age_seen_q <= 32'd0;
      sch_ack_top_q <= {N{1'b0}};
    end else begin
      sch_ack_waits_q <= sch_ack_waits;
      sch_ack_waits_d1 <= sch_ack_waits_q;
      sch_age_seen_q <= sch_age_seen;
      for (j = 0; j < N; j = j + 1) begin
        sch_ack_top_q[j] <= sch_ack_waits_d1[j] && (sch_ack_age_q[j] == sch_age_top);
      end
    end
  end

  // Take the data of the oldest waiting ACKs first, else of every due ACK. Whether a marked
  // session has a candidate is registered a cycle ahead, leaving out the session just granted,
  // so that no reduction sits on the request vector. A marked session that stops being a
  // candidate in between leaves the row empty for that cycle.
  reg sch_ack_first_q;
  wire [N-1:0] sch_grant_self = {{(N - 1) {1'b0}}, sch_grant_own} << sch_tx_session;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ack_first_q <= 1'b0;
    end else begin
      sch_ack_first_q <= |(sch_ack_top_q & sch_data_next & ~sch_grant_self);
    end
  end

  wire [N-1:0] sch_ack_rows_next = sch_ack_data_open & (sch_ack_top_q | {N{!sch_ack_first_q}});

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
      sch_l1_req   = sch_retx_next;
      sch_l1_ptr   = sch_ptr_retx_q;
    end else if (|sch_ack_open) begin
      sch_l1_class = PK_ACK;
      sch_l1_req   = sch_ack_open;
      sch_l1_ptr   = sch_ptr_ack_q;
    end else if (|sch_ack_data_open) begin
      sch_l1_class = PK_DATA;
      sch_l1_req   = sch_ack_rows_next;
      sch_l1_ptr   = sch_ptr_data_q;
    end else if (|sch_data_open) begin
      sch_l1_class = PK_DATA;
      sch_l1_req   = sch_data_open;
      sch_l1_ptr   = sch_ptr_data_q;
    end else begin
      sch_l1_class = PK_PROBE;
      sch_l1_req   = sch_probe_open;
      sch_l1_ptr   = sch_ptr_probe_q;
    end
  end

  // Leave the first level empty in the probe class while a retransmission is pending and none
  // is a candidate, as the held classes would have left it
  wire sch_l1_shut = sch_block_new && !(|sch_retx_next);

  reg [1:0] sch_l1_class_q;
  reg [GROUPS-1:0] sch_l1_valid_q;
  reg [GROUPS-1:0] sch_l1_upper_q;
  reg [2:0] sch_l1_idx_q[0:GROUPS-1];

  // Bits at or above the pointer count first, as in a round robin over all sessions
  wire [GROUPS-1:0] sch_l1_at = {{(GROUPS - 1) {1'b0}}, 1'b1} << sch_l1_ptr[5:3];
  wire [GROUPS-1:0] sch_l1_after = ~((sch_l1_at << 1) -{{(GROUPS - 1) {1'b0}}, 1'b1});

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
          sch_l1_idx_q[g]   <= 3'd0;
        end else begin
          sch_l1_valid_q[g] <= (sch_grp_req != 8'd0) && !sch_l1_shut;
          sch_l1_upper_q[g] <= (sch_grp_upper != 8'd0) && !sch_l1_shut;
          sch_l1_idx_q[g] <= sch_l1_shut ? bk_low8(
              8'd0
          ) : ((sch_grp_upper != 8'd0) ? bk_low8(
              sch_grp_upper
          ) : bk_low8(
              sch_grp_req
          ));
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_l1_class_q <= PK_RETX;
    end else begin
      sch_l1_class_q <= sch_l1_shut ? PK_PROBE : sch_l1_class;
    end
  end

  // Take a resend request as it arrives beside the groups, so that it is decided in the next cycle
  wire [5:0] sch_rin_ses = trx_sch_resend_session;
  wire sch_rin_ok = trx_sch_resend_valid && sch_open[sch_rin_ses] && sch_fresh_next[sch_rin_ses] &&
      sch_idle[sch_rin_ses] && !sch_resend_empty[sch_rin_ses];

  // Take a pending resend the same way at the registered done of its session's last frame, when
  // that frame was aborted. The resend reads una and snd_max, which aborted frames leave alone,
  // so neither the stale mask that the done starts nor one that an earlier aborted done of the
  // session started is waited for.
  wire [5:0] sch_rdn_ses = sch_done_session_d1;
  wire sch_rdn_ok = sch_done_valid_d1 && !sch_done_commit_d1 && !sch_done_reply && !sch_rin_ok &&
      sch_resend[sch_rdn_ses] && sch_open[sch_rdn_ses] && !sch_rewind[sch_rdn_ses] &&
      (sch_frames[3*sch_rdn_ses+:3] == 3'd1) && (sch_resend_stale[3*sch_rdn_ses+:3] <= 3'd1) &&
      !sch_resend_empty[sch_rdn_ses] && !sch_una_moved[sch_rdn_ses] &&
      !sch_una_moving[sch_rdn_ses];

  reg sch_rin_q;
  reg sch_rin_done_q;
  reg [5:0] sch_rin_ses_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rin_q <= 1'b0;
      sch_rin_done_q <= 1'b0;
      sch_rin_ses_q <= 6'd0;
    end else begin
      sch_rin_q <= sch_rin_ok || sch_rdn_ok;
      sch_rin_done_q <= sch_rdn_ok;
      sch_rin_ses_q <= sch_rin_ok ? sch_rin_ses : sch_rdn_ses;
    end
  end

  // Second level: check each group's session against this cycle's candidates
  reg [N-1:0] sch_l2_req;
  always @(*) begin
    case (sch_l1_class_q)
      PK_RETX: sch_l2_req = sch_resend_req | sch_goback_req;
      PK_ACK:  sch_l2_req = sch_ack_req;
      PK_DATA: sch_l2_req = sch_data_req;
      default: sch_l2_req = sch_probe_req;
    endcase
  end

  wire [GROUPS-1:0] sch_l2_ok;
  wire [GROUPS-1:0] sch_l2_resend;
  wire [31:0] sch_l2_seq[0:GROUPS-1];
  wire [13:0] sch_l2_len[0:GROUPS-1];
  wire [GROUPS-1:0] sch_l2_touched;
  wire [2:0] sch_l2_look[0:GROUPS-1];
  wire [GROUPS-1:0] sch_l2_one;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_l2
      localparam [2:0] GROUP = g;
      wire [5:0] sch_ses = {GROUP, sch_l1_idx_q[g]};
      assign sch_l2_ok[g] = sch_l1_valid_q[g] && sch_l2_req[sch_ses];
      assign sch_l2_resend[g] = sch_resend_req[sch_ses];
      assign sch_l2_seq[g] = ((sch_l1_class_q == PK_RETX) && sch_resend_req[sch_ses]) ?
          sch_una[32*sch_ses+:32] : ((sch_l1_class_q == PK_ACK) ? sch_nxt[32*sch_ses+:32] :
          sch_rd[32*sch_ses+:32]);
      assign sch_l2_len[g] = (sch_l1_class_q == PK_PROBE) ? 14'd1 :
          ((sch_l1_class_q == PK_ACK) ? 14'd0 : (((sch_l1_class_q == PK_RETX) &&
          sch_resend_req[sch_ses]) ? sch_win_resend_len[14*sch_ses+:14] :
          sch_win_len[14*sch_ses+:14]));
      assign sch_l2_touched[g] = sch_touched[sch_ses];
      assign sch_l2_look[g] = sch_look[3*sch_ses+:3];
      assign sch_l2_one[g] = sch_win_probe_ok[sch_ses];
    end
  endgenerate

  // Pick the lowest group with a session at or above the pointer, else the lowest group
  wire [GROUPS-1:0] sch_l2_upper = sch_l2_ok & sch_l1_upper_q;
  wire [GROUPS-1:0] sch_l2_pool = (sch_l2_upper != {GROUPS{1'b0}}) ? sch_l2_upper : sch_l2_ok;
  wire [GROUPS-1:0] sch_l2_sel = sch_l2_pool & ~(sch_l2_pool -{{(GROUPS - 1) {1'b0}}, 1'b1});
  wire sch_l2_found = (sch_l2_ok != {GROUPS{1'b0}});
  wire sch_l2_group_retx = sch_l2_found && (sch_l1_class_q == PK_RETX);
  wire sch_rdn_still = sch_resend[sch_rin_ses_q] && sch_open[sch_rin_ses_q] &&
      sch_idle[sch_rin_ses_q] && !sch_resend_empty[sch_rin_ses_q] && !sch_rewind[sch_rin_ses_q] &&
      !sch_una_moved[sch_rin_ses_q];
  wire sch_l2_rin = sch_rin_q && (sch_rin_done_q ? sch_rdn_still : sch_resend_req[sch_rin_ses_q]);
  assign sch_l2_retx = sch_l2_group_retx || sch_l2_rin;

  reg [5:0] sch_l2_session;
  reg [31:0] sch_l2_pick_seq;
  reg [13:0] sch_l2_pick_len;
  reg sch_l2_pick_resend;
  reg sch_l2_pick_touched;
  reg [2:0] sch_l2_pick_look;
  reg sch_l2_pick_one;
  integer i;
  always @(*) begin
    sch_l2_session = 6'd0;
    sch_l2_pick_seq = 32'd0;
    sch_l2_pick_len = 14'd0;
    sch_l2_pick_resend = 1'b0;
    sch_l2_pick_touched = 1'b0;
    sch_l2_pick_look = 3'd0;
    sch_l2_pick_one = 1'b0;
    for (i = 0; i < GROUPS; i = i + 1) begin
      if (sch_l2_sel[i]) begin
        sch_l2_session = sch_l2_session | {i[2:0], sch_l1_idx_q[i]};
        sch_l2_pick_seq = sch_l2_pick_seq | sch_l2_seq[i];
        sch_l2_pick_len = sch_l2_pick_len | sch_l2_len[i];
        sch_l2_pick_resend = sch_l2_pick_resend | sch_l2_resend[i];
        sch_l2_pick_touched = sch_l2_pick_touched | sch_l2_touched[i];
        sch_l2_pick_look = sch_l2_pick_look | sch_l2_look[i];
        sch_l2_pick_one = sch_l2_pick_one | sch_l2_one[i];
      end
    end
  end

  // Choose the class and build the frame
  always @(*) begin
    sch_found = 1'b1;
    sch_pick_class = BK_SCH_CL_CTRL;
    sch_pick_session = con_sch_ctrl_session;
    sch_pick_kind = BK_FR_CTRL;
    sch_pick_seq = con_sch_ctrl_seq;
    sch_pick_len = 14'd0;
    sch_pick_touched = sch_touched[con_sch_ctrl_session];
    sch_pick_look = sch_look[3*con_sch_ctrl_session+:3];
    sch_pick_one = 1'b0;
    if (sch_ctrl_req) begin
      if (sch_ctrl_uses_rd) begin
        sch_pick_seq = sch_ctrl_seq_q;
      end
    end else if (sch_l2_group_retx) begin
      sch_pick_class = sch_l2_pick_resend ? BK_SCH_CL_RESEND : BK_SCH_CL_GOBACK;
      sch_pick_session = sch_l2_session;
      sch_pick_kind = BK_FR_RETX;
      sch_pick_seq = sch_l2_pick_seq;
      sch_pick_len = sch_l2_pick_len;
      sch_pick_touched = sch_l2_pick_touched;
      sch_pick_look = sch_l2_pick_look;
      sch_pick_one = !sch_l2_pick_resend && sch_l2_pick_one;
    end else if (sch_l2_rin) begin
      sch_pick_class = BK_SCH_CL_RESEND;
      sch_pick_session = sch_rin_ses_q;
      sch_pick_kind = BK_FR_RETX;
      sch_pick_seq = sch_una[32*sch_rin_ses_q+:32];
      sch_pick_len = sch_win_resend_len[14*sch_rin_ses_q+:14];
      sch_pick_touched = sch_touched[sch_rin_ses_q];
      sch_pick_look = sch_look[3*sch_rin_ses_q+:3];
    end else if (sch_fin_cand) begin
      sch_pick_class = BK_SCH_CL_FIN;
      sch_pick_session = sch_fin_ses_f2;
      sch_pick_seq = sch_fin_seq_q;
      sch_pick_touched = sch_touched[sch_fin_ses_f2];
      sch_pick_look = sch_look[3*sch_fin_ses_f2+:3];
    end else if (sch_l2_found) begin
      sch_pick_session = sch_l2_session;
      sch_pick_seq = sch_l2_pick_seq;
      sch_pick_len = sch_l2_pick_len;
      sch_pick_touched = sch_l2_pick_touched;
      sch_pick_look = sch_l2_pick_look;
      case (sch_l1_class_q)
        PK_ACK: begin
          sch_pick_class = BK_SCH_CL_ACK;
          sch_pick_kind  = BK_FR_ACK;
        end
        PK_DATA: begin
          sch_pick_class = BK_SCH_CL_DATA;
          sch_pick_kind  = BK_FR_DATA;
        end
        default: begin
          sch_pick_class = BK_SCH_CL_PROBE;
          sch_pick_kind  = BK_FR_PROBE;
        end
      endcase
    end else begin
      sch_found = 1'b0;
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
        BK_SCH_CL_RESEND, BK_SCH_CL_GOBACK: sch_ptr_retx_q <= sch_tx_session + 6'd1;
        BK_SCH_CL_ACK: sch_ptr_ack_q <= sch_tx_session + 6'd1;
        BK_SCH_CL_DATA: sch_ptr_data_q <= sch_tx_session + 6'd1;
        BK_SCH_CL_PROBE: sch_ptr_probe_q <= sch_tx_session + 6'd1;
        default: ;
      endcase
    end
  end

endmodule
