// Scheduler done stage

module bk_sch_done (
    input  wire          clk,
    input  wire          rst_n,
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
    // session state
    input  wire [2047:0] sch_max,
    input  wire [  63:0] sch_open,
    input  wire [  63:0] sch_probe_only,
    // reject of a speculative staging frame
    input  wire          tx_sch_rej_valid,
    input  wire [   5:0] tx_sch_rej_session,
    // registered done
    output reg           sch_done_valid_d1,
    output reg           sch_done_commit_d1,
    output reg  [   5:0] sch_done_session_d1,
    output reg  [  31:0] sch_done_seq_d1,
    output wire [  31:0] sch_done_end,
    output wire          sch_done_reply,
    output wire          sch_done_spec,
    output wire          sch_done_early,
    output wire          sch_done_back,
    output wire          sch_done_advance,
    output wire          sch_done_kap_abort,
    output wire          sch_done_pre,
    // reply RST done
    output reg           sch_rxp_rst_done,
    output reg           sch_rxp_rst_commit,
    // commits
    output reg           sch_rtx_commit_valid,
    output reg  [   5:0] sch_rtx_commit_session,
    output reg  [  31:0] sch_rtx_commit_seq,
    output reg  [  13:0] sch_rtx_commit_len,
    output reg           sch_rtx_commit_retx,
    output reg           sch_rtx_commit_fin,
    // copies of the commit's valid, session and FIN flag for the scheduler's own logic
    output reg           sch_cmt_valid_q,
    output reg  [   5:0] sch_cmt_session_q,
    output reg           sch_cmt_fin_q,
    output reg           sch_trx_ackd_valid,
    output reg  [   5:0] sch_trx_ackd_session,
    output reg  [  31:0] sch_trx_ackd_ack,
    output reg  [  31:0] sch_trx_ackd_stamp,
    output reg           sch_trx_ackd_pure,
    // counters
    output reg           sch_cnt_valid,
    output reg  [   5:0] sch_cnt_session,
    output reg  [   3:0] sch_cnt_id,
    output reg  [  13:0] sch_cnt_amount
);

  `include "bk_defs.vh"
  `include "bk_tx_defs.vh"

  localparam integer CNT_DEPTH = 4;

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

  reg [2:0] sch_done_kind_d1;
  reg [2:0] sch_done_ctrl_d1;
  reg [13:0] sch_done_len_d1;
  reg [31:0] sch_done_ack_d1;
  reg [31:0] sch_done_stamp_d1;
  reg [14:0] sch_done_low_sum_d1;
  reg [14:0] sch_done_low_inc_d1;
  reg [17:0] sch_done_high_inc_d1;
  reg sch_done_one_d1;

  // Register each done and compute the end of its sequence space
  wire        sch_done_one = (tx_sch_done_kind == BK_FR_PROBE) ||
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
  assign sch_done_end = {
    sch_done_low[14] ? sch_done_high_inc_d1 : sch_done_seq_d1[31:14], sch_done_low[13:0]
  };
  wire [5:0] sch_done_ses = sch_done_session_d1;
  assign sch_done_spec  = (sch_done_kind_d1 == BK_FR_SPEC);
  assign sch_done_early = (sch_done_kind_d1 == BK_FR_EARLY);
  wire       sch_done_pay = (sch_done_kind_d1 == BK_FR_DATA) || (sch_done_kind_d1 == BK_FR_RETX) ||
      (sch_done_kind_d1 == BK_FR_PROBE) || sch_done_spec || sch_done_early;
  wire sch_done_fin = (sch_done_kind_d1 == BK_FR_CTRL) && (sch_done_ctrl_d1 == BK_CTRL_FIN);
  wire       sch_done_arp = (sch_done_kind_d1 == BK_FR_CTRL) &&
      ((sch_done_ctrl_d1 == BK_CTRL_ARP_REQ) || (sch_done_ctrl_d1 == BK_CTRL_ARP_REPLY));
  wire       sch_done_no_ack = (sch_done_kind_d1 == BK_FR_CTRL) &&
      ((sch_done_ctrl_d1 == BK_CTRL_SYN) || (sch_done_ctrl_d1 == BK_CTRL_RST) || sch_done_arp);
  assign sch_done_reply = (sch_done_kind_d1 == BK_FR_REPLY);
  wire sch_seq_below_max = seq_before(sch_done_seq_d1, sch_max[32*sch_done_ses+:32]);
  wire sch_done_live = sch_done_valid_d1 && sch_open[sch_done_ses] && !sch_done_reply;
  wire sch_commit_ev = sch_done_live && sch_done_commit_d1;
  // A copy of the probe byte sent again into a window of 0 pays off no ACK, so a delayed ACK still
  // goes alone at una, where the peer takes it without the special allowance for a closed window
  wire sch_done_probe_again = (sch_done_kind_d1 == BK_FR_RETX) && (sch_done_len_d1 == 14'd1) &&
      sch_probe_only[sch_done_ses];
  // An aborted keepalive probe sits below rd by design and rolls nothing back
  wire sch_done_kap = (sch_done_kind_d1 == BK_FR_CTRL) && (sch_done_ctrl_d1 == BK_CTRL_KEEPALIVE);
  assign sch_done_kap_abort = sch_done_live && !sch_done_commit_d1 && sch_done_kap;
  // An aborted pure ACK may carry una below rd in a window of 0 and rolls nothing back either
  wire sch_done_ack = (sch_done_kind_d1 == BK_FR_ACK);
  assign sch_done_pre = (sch_done_kind_d1 == BK_FR_DATA) || (sch_done_kind_d1 == BK_FR_PROBE) ||
      sch_done_spec || sch_done_early || sch_done_kap || sch_done_ack;
  // Leave the compares with rd and snd_max to each session, so that no session mux sits on the
  // path into rd and snd_max
  assign sch_done_back = sch_done_live && !sch_done_commit_d1 && !sch_done_kap && !sch_done_ack;
  assign sch_done_advance = sch_commit_ev && (sch_done_pay || sch_done_fin);

  // Register the reply's done and commit for bk_rxp where they enter
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rxp_rst_done <= 1'b0;
      sch_rxp_rst_commit <= 1'b0;
    end else begin
      sch_rxp_rst_done <= tx_sch_done_valid && (tx_sch_done_kind == BK_FR_REPLY);
      sch_rxp_rst_commit <= tx_sch_done_commit;
    end
  end


  // Commits, carried ACKs and counters
  wire sch_retx_ev = sch_commit_ev && (sch_done_pay || sch_done_fin) && sch_seq_below_max;
  // Count every committed segment of a session, also the SYNs sent before it opens
  wire sch_seg_cnt = sch_done_valid_d1 && sch_done_commit_d1 && !sch_done_reply && !sch_done_arp;

  // Hold a reject of a speculative frame of an open session until the queue is free of a
  // retransmission count in the same cycle. One staging frame is out at a time.
  reg sch_rej_pend_q;
  reg [5:0] sch_rej_ses_q;
  wire sch_spab_ev = sch_rej_pend_q && !sch_retx_ev;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rej_pend_q <= 1'b0;
      sch_rej_ses_q  <= 6'd0;
    end else if (tx_sch_rej_valid) begin
      sch_rej_pend_q <= sch_open[tx_sch_rej_session];
      sch_rej_ses_q  <= tx_sch_rej_session;
    end else if (sch_spab_ev) begin
      sch_rej_pend_q <= 1'b0;
    end
  end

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
        sch_cq_session_q[sch_cq_wr_q] <= sch_retx_ev ? sch_done_ses : sch_rej_ses_q;
        sch_cq_spab_q[sch_cq_wr_q] <= sch_spab_ev;
        sch_cq_wr_q <= sch_cq_wr_q + 2'd1;
      end
      if (sch_cq_pop) begin
        sch_cq_rd_q <= sch_cq_rd_q + 2'd1;
      end
      sch_cq_count_q <= sch_cq_count_q + {2'd0, sch_cq_push} - {2'd0, sch_cq_pop};
    end
  end

  // Copy the commit for the FIN flags, apart from its port
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cmt_valid_q <= 1'b0;
      sch_cmt_session_q <= {BK_SESSION_W{1'b0}};
      sch_cmt_fin_q <= 1'b0;
    end else begin
      sch_cmt_valid_q <= sch_commit_ev && (sch_done_pay || sch_done_fin);
      sch_cmt_session_q <= sch_done_ses;
      sch_cmt_fin_q <= sch_done_fin;
    end
  end

  (* keep *)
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
      sch_trx_ackd_pure <= 1'b0;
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
      sch_trx_ackd_valid <= sch_commit_ev && !sch_done_no_ack && !sch_done_probe_again;
      sch_trx_ackd_session <= sch_done_ses;
      sch_trx_ackd_ack <= sch_done_ack_d1;
      sch_trx_ackd_stamp <= sch_done_stamp_d1;
      sch_trx_ackd_pure <= sch_done_kind_d1 == BK_FR_ACK;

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

endmodule
