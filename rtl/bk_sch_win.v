// Scheduler send window of one session

module bk_sch_win #(
    parameter integer SPAN_W = 21
) (
    input  wire              clk,
    input  wire              rst_n,
    // session state
    input  wire              sch_win_init,
    input  wire [SPAN_W-1:0] sch_win_rd,
    input  wire [SPAN_W-1:0] sch_win_snd_max,
    input  wire [SPAN_W-1:0] sch_win_closed,
    input  wire              sch_win_closing,
    input  wire [SPAN_W-1:0] sch_win_una,
    input  wire [      31:0] sch_win_snd_wnd,
    input  wire [      31:0] sch_win_cwnd,
    input  wire              sch_win_cc_en,
    input  wire [      13:0] sch_win_mss,
    input  wire              sch_win_sws_tick,
    input  wire              sch_win_fin_sent,
    input  wire              sch_win_rto_one,
    // eligibility, one cycle after the closed boundary
    output reg               sch_win_data_ok_s4,
    output reg               sch_win_goback_ok_s4,
    output reg  [      13:0] sch_win_len_s4,
    output reg               sch_win_below_max_s4,
    output reg               sch_win_below_una_s4,
    output reg               sch_win_probe_ok_s4,
    output reg  [      13:0] sch_win_resend_len_s4,
    output reg               sch_win_drained_s4,
    // drained flag of the next cycle, for the registered status toward bk_con
    output wire              sch_win_drained_s3,
    // largest segment the window and the MSS allow, for an immediate grant
    output wire [      13:0] sch_win_cap_s3,
    // go-back flags of the next cycle, for the registered hold of new data
    output wire              sch_win_goback_ok_s3,
    output wire              sch_win_below_max_s3,
    // rd below snd_max, one cycle behind rd
    output wire              sch_win_below_max_s1,
    // zero window with only the probe byte beyond una, one cycle behind una and snd_max
    output wire              sch_win_probe_only_s1
);

  `include "bk_tx_defs.vh"

  localparam integer W = SPAN_W;
  localparam [W-1:0] SPAN_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam [W-1:0] ZERO = {W{1'b0}};
  localparam [W-1:0] ONE = {{(W - 1) {1'b0}}, 1'b1};

  // Clamp a window to the span, which is far above any partition
  function automatic [W-1:0] clamp_span;
    input [31:0] value;
    begin
      if (value[31:W-1] != {(33 - W) {1'b0}}) begin
        clamp_span = SPAN_MAX;
      end else begin
        clamp_span = value[W-1:0];
      end
    end
  endfunction

  // Stage 0: register the windows of bk_trx where they enter
  reg  [W-1:0] sch_wnd_s0;
  reg  [W-1:0] sch_cwnd_s0;
  reg          sch_wnd_zero_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_wnd_s0 <= ZERO;
      sch_cwnd_s0 <= ZERO;
      sch_wnd_zero_s0 <= 1'b0;
    end else begin
      sch_wnd_s0 <= clamp_span(sch_win_snd_wnd);
      sch_cwnd_s0 <= clamp_span(sch_win_cwnd);
      sch_wnd_zero_s0 <= (sch_win_snd_wnd == 32'd0);
    end
  end

  // Stage 1: offsets from rd, window and largest window seen
  wire [W-1:0] sch_rd_w = sch_win_rd;
  wire [W-1:0] sch_mss_w = {{(W - 14) {1'b0}}, sch_win_mss};
  wire [W-1:0] sch_wnd_w = sch_wnd_s0;
  wire [W-1:0] sch_cwnd_w = sch_cwnd_s0;
  wire [W-1:0] sch_max_minus_closed = sch_win_snd_max - sch_win_closed;
  wire [W-1:0] sch_rd_minus_max = sch_rd_w - sch_win_snd_max;
  wire [W-1:0] sch_infl = sch_rd_w - sch_win_una;
  wire [W-1:0] sch_max_minus_una = sch_win_snd_max - sch_win_una;
  wire [W-1:0] sch_wnd_half = (sch_wnd_w + 1'b1) >> 1;

  reg  [W-1:0] sch_rd_mss_s1;
  reg  [W-1:0] sch_rd_half_s1;
  reg  [W-1:0] sch_wnd_s1;
  reg  [W-1:0] sch_infl_s1;
  reg  [W-1:0] sch_una_s1;
  reg  [W-1:0] sch_sent_end_s1;
  reg  [W-1:0] sch_half_s1;
  reg  [W-1:0] sch_max_half;
  reg  [ 13:0] sch_mss_s1;
  reg          sch_below_max_s1;
  reg          sch_wnd_zero_s1;
  reg          sch_probe_only_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rd_mss_s1 <= ZERO;
      sch_rd_half_s1 <= ZERO;
      sch_wnd_s1 <= ZERO;
      sch_infl_s1 <= ZERO;
      sch_una_s1 <= ZERO;
      sch_sent_end_s1 <= ZERO;
      sch_half_s1 <= ZERO;
      sch_mss_s1 <= 14'd0;
      sch_below_max_s1 <= 1'b0;
      sch_wnd_zero_s1 <= 1'b0;
      sch_probe_only_s1 <= 1'b0;
    end else begin
      sch_rd_mss_s1 <= sch_rd_w + sch_mss_w;
      sch_rd_half_s1 <= sch_rd_w + sch_max_half;
      sch_wnd_s1 <= (sch_win_cc_en && (sch_cwnd_w < sch_wnd_w)) ? sch_cwnd_w : sch_wnd_w;
      sch_infl_s1 <= sch_infl;
      sch_una_s1 <= sch_win_una;
      sch_sent_end_s1 <= sch_max_minus_closed[W-1] ? sch_win_snd_max : sch_win_closed;
      sch_half_s1 <= sch_wnd_half;
      sch_mss_s1 <= sch_win_mss;
      sch_below_max_s1 <= sch_rd_minus_max[W-1];
      sch_wnd_zero_s1 <= sch_wnd_zero_s0;
      sch_probe_only_s1 <= sch_wnd_zero_s0 && (sch_max_minus_una == ONE) && !sch_win_fin_sent;
    end
  end

  assign sch_win_below_max_s1  = sch_below_max_s1;
  assign sch_win_probe_only_s1 = sch_probe_only_s1;

  // Track half the largest window for the silly-window rule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_max_half <= ZERO;
    end else if (sch_win_init) begin
      sch_max_half <= ZERO;
    end else if (sch_half_s1 > sch_max_half) begin
      sch_max_half <= sch_half_s1;
    end
  end

  // Stage 2: right window edge, usable window and resend span
  reg [W-1:0] sch_edge_s2;
  reg [W-1:0] sch_usable_s2;
  reg [W-1:0] sch_resend_s2;
  reg [W-1:0] sch_rd_mss_s2;
  reg [W-1:0] sch_rd_half_s2;
  reg [W-1:0] sch_half_s2;
  reg [ 13:0] sch_mss_s2;
  reg         sch_below_max_s2;
  reg         sch_below_una_s2;
  reg         sch_wnd_zero_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_edge_s2 <= ZERO;
      sch_usable_s2 <= ZERO;
      sch_resend_s2 <= ZERO;
      sch_rd_mss_s2 <= ZERO;
      sch_rd_half_s2 <= ZERO;
      sch_half_s2 <= ZERO;
      sch_mss_s2 <= 14'd0;
      sch_below_max_s2 <= 1'b0;
      sch_below_una_s2 <= 1'b0;
      sch_wnd_zero_s2 <= 1'b0;
    end else begin
      sch_edge_s2 <= sch_una_s1 + sch_wnd_s1;
      sch_usable_s2 <= sch_wnd_s1 - sch_infl_s1;
      sch_resend_s2 <= sch_sent_end_s1 - sch_una_s1;
      sch_rd_mss_s2 <= sch_rd_mss_s1;
      sch_rd_half_s2 <= sch_rd_half_s1;
      sch_half_s2 <= sch_max_half;
      sch_mss_s2 <= sch_mss_s1;
      sch_below_max_s2 <= sch_below_max_s1;
      sch_below_una_s2 <= sch_infl_s1[W-1];
      sch_wnd_zero_s2 <= sch_wnd_zero_s1;
    end
  end

  // Stage 3: segment limit and the thresholds against the closed boundary
  wire [W-1:0] sch_mss_w2 = {{(W - 14) {1'b0}}, sch_mss_s2};
  wire [W-1:0] sch_edge_minus_mss = sch_edge_s2 - sch_rd_mss_s2;
  wire         sch_usable_pos = !sch_usable_s2[W-1] && (sch_usable_s2 != ZERO);
  wire         sch_usable_ge_mss = !sch_usable_s2[W-1] && (sch_usable_s2 >= sch_mss_w2);
  wire         sch_usable_ge_half = !sch_usable_s2[W-1] && (sch_usable_s2 >= sch_half_s2);
  wire         sch_resend_neg = sch_resend_s2[W-1];

  reg  [W-1:0] sch_limit_s3;
  reg  [W-1:0] sch_rd_mss_s3;
  reg  [W-1:0] sch_rd_half_s3;
  reg  [ 13:0] sch_cap_s3;
  reg          sch_full_s3;
  reg          sch_half_ok_s3;
  reg  [ 13:0] sch_resend_len_s3;
  reg          sch_below_max_s3;
  reg          sch_below_una_s3;
  reg          sch_wnd_zero_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_limit_s3 <= ZERO;
      sch_rd_mss_s3 <= ZERO;
      sch_rd_half_s3 <= ZERO;
      sch_cap_s3 <= 14'd0;
      sch_full_s3 <= 1'b0;
      sch_half_ok_s3 <= 1'b0;
      sch_resend_len_s3 <= 14'd0;
      sch_below_max_s3 <= 1'b0;
      sch_below_una_s3 <= 1'b0;
      sch_wnd_zero_s3 <= 1'b0;
    end else begin
      sch_limit_s3 <= sch_edge_minus_mss[W-1] ? sch_edge_s2 : sch_rd_mss_s2;
      sch_rd_mss_s3 <= sch_rd_mss_s2;
      sch_rd_half_s3 <= sch_rd_half_s2;
      sch_cap_s3 <= !sch_usable_pos ? 14'd0 : (sch_usable_ge_mss ? sch_mss_s2
          : sch_usable_s2[13:0]);
      sch_full_s3 <= sch_usable_ge_mss;
      sch_half_ok_s3 <= sch_usable_ge_half;
      sch_resend_len_s3 <= sch_resend_neg ? 14'd0 : ((sch_resend_s2 >= sch_mss_w2) ? sch_mss_s2
          : sch_resend_s2[13:0]);
      sch_below_max_s3 <= sch_below_max_s2;
      sch_below_una_s3 <= sch_below_una_s2;
      sch_wnd_zero_s3 <= sch_wnd_zero_s2;
    end
  end

  assign sch_win_cap_s3 = sch_cap_s3;

  // Stage 4: queued bytes against the registered closed boundary
  wire [W-1:0] sch_queued = sch_win_closed - sch_rd_w;
  wire [W-1:0] sch_limit_minus_closed = sch_limit_s3 - sch_win_closed;
  wire [W-1:0] sch_closed_minus_mss = sch_win_closed - sch_rd_mss_s3;
  wire [W-1:0] sch_closed_minus_half = sch_win_closed - sch_rd_half_s3;
  wire         sch_queued_pos = !sch_queued[W-1] && (sch_queued != ZERO);
  wire         sch_fits_all = !sch_limit_minus_closed[W-1];
  wire         sch_full_seg = sch_full_s3 && !sch_closed_minus_mss[W-1];
  wire         sch_half_seg = sch_half_ok_s3 && !sch_closed_minus_half[W-1];

  // Let new data into a short window once it has waited two override ticks, so that a peer whose
  // window stays below both thresholds still gets the data (RFC 9293 section 3.8.6.2.1)
  wire         sch_sws_wait = sch_queued_pos && (sch_cap_s3 != 14'd0) && !sch_below_una_s3 &&
      !(sch_fits_all || sch_full_seg || sch_half_seg);
  reg  [  1:0] sch_sws_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_sws_age_q <= 2'd0;
    end else if (sch_win_init || !sch_sws_wait) begin
      sch_sws_age_q <= 2'd0;
    end else if (sch_win_sws_tick && (sch_sws_age_q != 2'd2)) begin
      sch_sws_age_q <= sch_sws_age_q + 2'd1;
    end
  end

  wire sch_sws_over = (sch_sws_age_q == 2'd2);

  // A notice in this cycle is not yet in the closed boundary, so drained waits a cycle
  assign sch_win_drained_s3 = (sch_queued == ZERO) && !sch_win_closing;

  // Send old data again into any usable window, which the silly-window rule does not hold.
  // The first go-back after a rewind also goes into a window of 0, as one byte, so that the
  // zero-window probe is sent again at every expiry.
  assign sch_win_goback_ok_s3 = sch_queued_pos && !sch_below_una_s3 &&
      ((sch_cap_s3 != 14'd0) || (sch_wnd_zero_s3 && sch_win_rto_one));
  assign sch_win_below_max_s3 = sch_below_max_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_win_data_ok_s4 <= 1'b0;
      sch_win_goback_ok_s4 <= 1'b0;
      sch_win_len_s4 <= 14'd0;
      sch_win_below_max_s4 <= 1'b0;
      sch_win_below_una_s4 <= 1'b0;
      sch_win_probe_ok_s4 <= 1'b0;
      sch_win_resend_len_s4 <= 14'd0;
      sch_win_drained_s4 <= 1'b0;
    end else begin
      sch_win_data_ok_s4 <= sch_queued_pos && (sch_cap_s3 != 14'd0) && !sch_below_una_s3 &&
          (sch_fits_all || sch_full_seg || sch_half_seg || sch_sws_over);
      sch_win_goback_ok_s4 <= sch_win_goback_ok_s3;
      sch_win_len_s4 <= sch_fits_all ? sch_queued[13:0] :
          {sch_cap_s3[13:1], sch_cap_s3[0] || (sch_cap_s3 == 14'd0)};
      sch_win_below_max_s4 <= sch_below_max_s3;
      sch_win_below_una_s4 <= sch_below_una_s3;
      sch_win_probe_ok_s4 <= sch_wnd_zero_s3 && sch_queued_pos && !sch_below_una_s3;
      sch_win_resend_len_s4 <= sch_resend_len_s3;
      sch_win_drained_s4 <= sch_win_drained_s3;
    end
  end

endmodule
