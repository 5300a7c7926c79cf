// Scheduler control frames

module bk_sch_ctrl (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          sch_run_q,
    // control frames from bk_con
    input  wire          con_sch_ctrl_valid,
    output reg           sch_con_ctrl_ready,
    input  wire [   5:0] con_sch_ctrl_session,
    input  wire [   2:0] con_sch_ctrl_kind,
    input  wire          con_sch_ctrl_seq_set,
    input  wire [2047:0] trx_rcv_nxt,
    input  wire [ 255:0] con_state,
    input  wire          con_init_valid,
    input  wire [   5:0] con_init_session,
    input  wire          con_clear_valid,
    input  wire [   5:0] con_clear_session,
    // session state
    input  wire [2047:0] sch_nxt,
    input  wire [2047:0] sch_closed,
    input  wire [  63:0] sch_fin_sent,
    input  wire [  63:0] sch_rewind,
    input  wire [  63:0] sch_resend,
    input  wire [  63:0] sch_fresh,
    input  wire [  63:0] sch_fresh_next,
    input  wire [  63:0] sch_idle,
    input  wire [  63:0] sch_held,
    input  wire [  63:0] sch_touched,
    input  wire [  63:0] sch_win_drained,
    input  wire [  63:0] sch_win_below_una,
    // grant of the control frame, of the FIN or keepalive probe sent again, and of the probe
    input  wire          sch_ctrl_taken,
    input  wire          sch_fin_taken,
    input  wire          sch_kap_taken,
    input  wire [   5:0] sch_tx_session,
    // commits toward bk_rtx
    input  wire          sch_rtx_commit_valid,
    input  wire [   5:0] sch_rtx_commit_session,
    input  wire          sch_rtx_commit_fin,
    // aborted keepalive probe
    input  wire          sch_done_kap_abort,
    input  wire [   5:0] sch_done_session_d1,
    // bk_con's frame
    output wire          sch_ctrl_req,
    output wire          sch_ctrl_uses_rd,
    output reg  [  31:0] sch_ctrl_seq_q,
    // FIN or keepalive probe sent again
    output wire          sch_fin_cand,
    output reg           sch_fin_kap_f2,
    output reg  [   5:0] sch_fin_ses_f2,
    output reg  [  31:0] sch_fin_seq_q,
    output reg  [  31:0] sch_fin_ack_q,
    // our FIN committed
    output reg  [  63:0] sch_trx_fin_done
);

  `include "bk_defs.vh"
  `include "bk_pick.vh"

  localparam integer N = BK_SESSIONS;

  // Control frames use rd unless bk_con sets the seq. A FIN is taken at once and sent later as
  // a request of its session, so that no other session's frame waits behind it.
  wire [5:0] sch_ctrl_session = con_sch_ctrl_session;
  wire sch_ctrl_fin = (con_sch_ctrl_kind == BK_CTRL_FIN);
  // ARP frames carry no sequence number and go out before the session opens
  wire sch_ctrl_arp = (con_sch_ctrl_kind == BK_CTRL_ARP_REQ) ||
      (con_sch_ctrl_kind == BK_CTRL_ARP_REPLY);
  assign sch_ctrl_uses_rd = !con_sch_ctrl_seq_set && !sch_ctrl_arp;
  wire [31:0] sch_ctrl_nxt = sch_nxt[32*sch_ctrl_session+:32];

  // Pick the sequence number and the settled session of a control frame a cycle ahead, off the
  // path from bk_con to the decision register. They are used only if the request was held and
  // the session's rd was left alone since, so a request that uses rd waits one more cycle. A
  // session settled in the next cycle is settled now, because it was not touched. No frame here
  // reads the closed boundary, so a close notice does not hold it.
  reg sch_ctrl_seq_ok_q;
  reg [31:0] sch_ctrl_seq_d;
  reg sch_ctrl_ready_q;

  always @(*) begin
    if (con_sch_ctrl_kind == BK_CTRL_KEEPALIVE) begin
      sch_ctrl_seq_d = sch_ctrl_nxt - 32'd1;
    end else begin
      sch_ctrl_seq_d = sch_ctrl_nxt;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ctrl_seq_q <= 32'd0;
      sch_ctrl_seq_ok_q <= 1'b0;
    end else begin
      sch_ctrl_seq_q <= sch_ctrl_seq_d;
      sch_ctrl_seq_ok_q <= con_sch_ctrl_valid && !sch_ctrl_taken && !sch_ctrl_ready_q &&
          !sch_touched[sch_ctrl_session] && sch_fresh_next[sch_ctrl_session];
    end
  end

  assign sch_ctrl_req = con_sch_ctrl_valid && !sch_ctrl_fin && sch_run_q && !sch_ctrl_ready_q &&
      (!sch_ctrl_uses_rd || sch_ctrl_seq_ok_q);

  // Take bk_con's FIN in the first cycle it is shown
  wire sch_fin_take = con_sch_ctrl_valid && sch_ctrl_fin && sch_run_q && !sch_ctrl_ready_q;

  // Tell bk_con from a flop in the cycle after the grant or the take, and take no control frame
  // meanwhile
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ctrl_ready_q <= 1'b0;
    end else begin
      sch_ctrl_ready_q <= sch_ctrl_taken || sch_fin_take;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_con_ctrl_ready <= 1'b0;
    end else begin
      sch_con_ctrl_ready <= sch_ctrl_taken || sch_fin_take;
    end
  end

  // Keep the FIN that bk_con has handed over until its grant sets the FIN-sent flag
  reg [N-1:0] sch_fin_owed_q;
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fin_owed_q <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if ((con_init_valid && (con_init_session == i[5:0])) ||
            (con_clear_valid && (con_clear_session == i[5:0]))) begin
          sch_fin_owed_q[i] <= 1'b0;
        end else if (sch_fin_take && (sch_ctrl_session == i[5:0])) begin
          sch_fin_owed_q[i] <= 1'b1;
        end else if (sch_fin_sent[i]) begin
          sch_fin_owed_q[i] <= 1'b0;
        end
      end
    end
  end

  // Mark our FIN committed at its commit toward bk_rtx, one cycle after snd_max counts it, so
  // that bk_trx's copy of snd_max and the flag change in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_trx_fin_done <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if ((con_init_valid && (con_init_session == i[5:0])) ||
            (con_clear_valid && (con_clear_session == i[5:0]))) begin
          sch_trx_fin_done[i] <= 1'b0;
        end else if (sch_rtx_commit_valid && sch_rtx_commit_fin &&
                     (sch_rtx_commit_session == i[5:0])) begin
          sch_trx_fin_done[i] <= 1'b1;
        end
      end
    end
  end

  // Hold a keepalive probe that a retransmission aborted, since bk_con has let it go
  reg [N-1:0] sch_kap_again_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_kap_again_q <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if ((con_init_valid && (con_init_session == i[5:0])) ||
            (con_clear_valid && (con_clear_session == i[5:0]))) begin
          sch_kap_again_q[i] <= 1'b0;
        end else if (sch_done_kap_abort && (sch_done_session_d1 == i[5:0])) begin
          sch_kap_again_q[i] <= 1'b1;
        end else if (sch_kap_taken && (sch_tx_session == i[5:0])) begin
          sch_kap_again_q[i] <= 1'b0;
        end
      end
    end
  end

  // Send the FIN owed or sent once rd is at the end of the data, also after a rewind or a
  // rollback, and the held probe while the session is ESTABLISHED
  reg [N-1:0] sch_fin_req;
  reg [N-1:0] sch_kap_req;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_fin_req[i] = (sch_fin_sent[i] || sch_fin_owed_q[i]) && sch_fresh[i] && sch_idle[i] &&
          !sch_held[i] && sch_win_drained[i] && !sch_win_below_una[i] && !sch_rewind[i] &&
          !sch_resend[i];
      sch_kap_req[i] = sch_kap_again_q[i] && (con_state[4*i+:4] == BK_ST_ESTABLISHED) &&
          sch_fresh[i] && sch_idle[i] && !sch_held[i] && !sch_rewind[i] && !sch_resend[i];
    end
  end

  // Pick in round robin from the session after the one granted last, so that a probe aborted
  // again and again cannot keep a FIN waiting
  reg [N-1:0] sch_fin_upper_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fin_upper_q <= {N{1'b1}};
    end else if (sch_fin_taken) begin
      sch_fin_upper_q <= ~(({{(N - 1) {1'b0}}, 1'b1} << sch_tx_session) |
          (({{(N - 1) {1'b0}}, 1'b1} << sch_tx_session) - {{(N - 1) {1'b0}}, 1'b1}));
    end
  end

  // Pick from the requests of the cycle before, so that the session flags drive a register here and
  // not the two pick encoders. The candidate checks the live request again.
  reg [N-1:0] sch_fin_req_q;
  reg [N-1:0] sch_kap_req_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fin_req_q <= {N{1'b0}};
      sch_kap_req_q <= {N{1'b0}};
    end else begin
      sch_fin_req_q <= sch_fin_req;
      sch_kap_req_q <= sch_kap_req;
    end
  end

  // Look up the sequence number and ack a cycle ahead of the pick
  wire [N-1:0] sch_fin_any = sch_fin_req_q | sch_kap_req_q;
  wire [6:0] sch_pick_upper = bk_first_set(sch_fin_any & sch_fin_upper_q);
  wire [6:0] sch_pick_lower = bk_first_set(sch_fin_any);
  wire [6:0] sch_pick_fin = sch_pick_upper[6] ? sch_pick_upper : sch_pick_lower;
  reg sch_fin_v_q;
  reg sch_fin_kap_q;
  reg [5:0] sch_fin_ses_q;
  reg sch_fin_ok_q;
  wire [31:0] sch_fin_nxt = sch_nxt[32*sch_fin_ses_q+:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fin_v_q <= 1'b0;
      sch_fin_kap_q <= 1'b0;
      sch_fin_ses_q <= 6'd0;
      sch_fin_ok_q <= 1'b0;
      sch_fin_kap_f2 <= 1'b0;
      sch_fin_ses_f2 <= 6'd0;
      sch_fin_seq_q <= 32'd0;
      sch_fin_ack_q <= 32'd0;
    end else begin
      sch_fin_v_q <= sch_pick_fin[6];
      sch_fin_kap_q <= !sch_fin_req_q[sch_pick_fin[5:0]];
      sch_fin_ses_q <= sch_pick_fin[5:0];
      sch_fin_ok_q <= sch_fin_v_q && !sch_touched[sch_fin_ses_q];
      sch_fin_kap_f2 <= sch_fin_kap_q;
      sch_fin_ses_f2 <= sch_fin_ses_q;
      sch_fin_seq_q <= sch_fin_kap_q ? (sch_fin_nxt - 32'd1) : sch_closed[32*sch_fin_ses_q+:32];
      sch_fin_ack_q <= trx_rcv_nxt[32*sch_fin_ses_q+:32];
    end
  end

  assign sch_fin_cand = sch_fin_ok_q &&
      (sch_fin_kap_f2 ? sch_kap_req[sch_fin_ses_f2] : sch_fin_req[sch_fin_ses_f2]);

endmodule
