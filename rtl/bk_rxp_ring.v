// Receive ring and descriptor write

module bk_rxp_ring (
    input wire clk,
    input wire rst_n,

    // Input register and payload fields from the parser
    input wire        rxp_valid_s1,
    input wire        rxp_last_s1,
    input wire [10:0] rxp_beat_s1,
    input wire [63:0] rxp_data_s1,
    input wire [63:0] rxp_prev_s1,
    input wire        rxp_tcp_hdr1_s1,
    input wire [11:0] rxp_pay_words_s1,
    input wire [11:0] rxp_pay_words_q,
    input wire [ 4:0] rxp_pay_beat0_q,
    input wire        rxp_pay_shift6_q,
    input wire        rxp_pay_en_q,

    // Descriptor fields
    input wire [31:0] rxp_seq_q,
    input wire [31:0] rxp_ack_q,
    input wire [ 7:0] rxp_flags_q,
    input wire [15:0] rxp_wnd_q,
    input wire [13:0] rxp_pay_len_q,
    input wire [ 5:0] rxp_match_session,
    input wire        rxp_opt_pending_q,
    input wire        rxp_opt_start_s1,
    input wire        rxp_opt_walking,
    input wire [15:0] rxp_opt_mss,
    input wire        rxp_opt_mss_ok,
    input wire [ 3:0] rxp_opt_wscale,
    input wire        rxp_opt_wscale_ok,

    // Verdict
    input wire rxp_end_v,
    input wire rxp_good_v,

    // Ring state for the checks and the checker
    output reg         rxp_ring_full_q,
    output wire        rxp_full_hit_s1,
    output wire        rxp_ring_alloc_s1,
    output wire        rxp_ring_we,
    output reg  [12:0] rxp_ring_wr_q,
    output reg  [12:0] rxp_ring_valwr_q,
    output reg  [12:0] rxp_ring_rd_q,
    output reg         rxp_wr_en_s2,
    output reg         rxp_tail_en_s3,
    output wire        rxp_syn_wait_v,
    output reg         rxp_hold_q,
    output wire        rxp_desc_we,
    output wire        rxp_desc_full_q,

    // Validated segments to bk_trx
    output wire        rxp_trx_valid,
    input  wire        trx_rxp_ready,
    output wire [ 5:0] rxp_trx_session,
    output wire [31:0] rxp_trx_seq,
    output wire [31:0] rxp_trx_ack,
    output wire [ 7:0] rxp_trx_flags,
    output wire [15:0] rxp_trx_wnd,
    output wire [13:0] rxp_trx_len,
    output wire [14:0] rxp_trx_ptr,
    output wire [15:0] rxp_trx_mss,
    output wire        rxp_trx_mss_ok,
    output wire [ 3:0] rxp_trx_wscale,
    output wire        rxp_trx_wscale_ok,

    // Receive ring reads and frees from bk_vrx
    input  wire        vrx_rxp_rd_valid,
    input  wire [11:0] vrx_rxp_rd_addr,
    output wire [63:0] rxp_vrx_rd_data,
    input  wire        vrx_rxp_free_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Frees fall on payload starts, so the byte bits are always zero
    input  wire [14:0] vrx_rxp_free_ptr
    /* verilator lint_on UNUSEDSIGNAL */
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_rxp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RING_PTR_W = BK_RING_WORD_W + 1;

  // Shift a pair of beats so a region starting at byte 2 or 6 of prev is byte 0
  /* verilator lint_off UNUSEDSIGNAL */
  function [63:0] realign;
    input [63:0] cur;
    input [63:0] prev;
    input shift6;
    begin
      realign = shift6 ? {cur[47:0], prev[63:48]} : {cur[15:0], prev[63:16]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Payload into the ring, realigned to a word boundary. Each word takes its
  // address in s1, so the write pointer holds the whole frame at the verdict.
  reg [11:0] rxp_ring_free_q;
  reg [11:0] rxp_pay_left_q;
  reg [BK_RING_WORD_W-1:0] rxp_wr_addr_s2;
  reg [63:0] rxp_wr_data_s2;
  reg rxp_tail_en_s2;
  reg [BK_RING_WORD_W-1:0] rxp_tail_addr_s2;
  reg [63:0] rxp_tail_data_s2;
  reg [BK_RING_WORD_W-1:0] rxp_tail_addr_s3;
  reg [63:0] rxp_tail_data_s3;

  wire rxp_beat0_s1 = rxp_valid_s1 && rxp_beat_s1 == 0;
  wire rxp_pay_zone_s1 = rxp_pay_en_q && rxp_beat_s1 >= {6'd0, rxp_pay_beat0_q};
  wire rxp_pay_first_s1 = rxp_beat_s1 == {6'd0, rxp_pay_beat0_q};
  wire rxp_fits_s1 = rxp_ring_free_q >= rxp_pay_words_q;
  wire rxp_write_s1 = rxp_valid_s1 && rxp_pay_zone_s1 && rxp_pay_left_q != 12'd0 &&
      (rxp_pay_first_s1 ? rxp_fits_s1 : !rxp_ring_full_q);
  wire [11:0] rxp_left_after_s1 = rxp_pay_left_q - {11'd0, rxp_write_s1};
  wire rxp_left_more_s1 = rxp_write_s1 ? rxp_pay_left_q[11:1] != 11'd0 : rxp_pay_left_q != 12'd0;
  wire rxp_tail_first_s1 = rxp_beat_s1 + 1'b1 == {6'd0, rxp_pay_beat0_q};
  wire rxp_tail_s1 = rxp_valid_s1 && rxp_last_s1 && rxp_pay_en_q &&
      rxp_beat_s1 + 1'b1 >= {6'd0, rxp_pay_beat0_q} && rxp_left_more_s1 &&
      (rxp_tail_first_s1 ? rxp_fits_s1 : !rxp_ring_full_q);

  assign rxp_full_hit_s1 = rxp_valid_s1 && rxp_pay_en_q && rxp_pay_left_q != 12'd0 &&
      !rxp_fits_s1 && (rxp_pay_first_s1 || (rxp_last_s1 && rxp_tail_first_s1));
  assign rxp_ring_alloc_s1 = rxp_write_s1 || rxp_tail_s1;
  assign rxp_ring_we = rxp_wr_en_s2 || rxp_tail_en_s3;

  wire rxp_reject_v = rxp_end_v && !rxp_good_v;

  // Add to the write pointer ahead of the write decisions, which come late
  wire [RING_PTR_W-1:0] rxp_ring_wr_inc1 = rxp_ring_wr_q + {{(RING_PTR_W - 1) {1'b0}}, 1'b1};
  wire [RING_PTR_W-1:0] rxp_ring_wr_inc2 = rxp_ring_wr_q + {{(RING_PTR_W - 2) {1'b0}}, 2'd2};
  wire [BK_RING_WORD_W-1:0] rxp_tail_addr_s1 = rxp_write_s1 ?
      rxp_ring_wr_inc1[BK_RING_WORD_W-1:0] : rxp_ring_wr_q[BK_RING_WORD_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_pay_left_q <= 12'd0;
      rxp_ring_full_q <= 1'b0;
      rxp_wr_en_s2 <= 1'b0;
      rxp_tail_en_s2 <= 1'b0;
      rxp_tail_en_s3 <= 1'b0;
    end else begin
      rxp_wr_en_s2   <= rxp_write_s1;
      rxp_tail_en_s2 <= rxp_tail_s1;
      rxp_tail_en_s3 <= rxp_tail_en_s2 && !rxp_reject_v;
      if (rxp_beat0_s1) begin
        rxp_ring_full_q <= 1'b0;
      end else if (rxp_full_hit_s1) begin
        rxp_ring_full_q <= 1'b1;
      end
      if (rxp_tcp_hdr1_s1) begin
        rxp_pay_left_q <= rxp_pay_words_s1;
      end else if (rxp_beat0_s1) begin
        rxp_pay_left_q <= 12'd0;
      end else begin
        rxp_pay_left_q <= rxp_left_after_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (rxp_write_s1) begin
      rxp_wr_addr_s2 <= rxp_ring_wr_q[BK_RING_WORD_W-1:0];
      rxp_wr_data_s2 <= realign(rxp_data_s1, rxp_prev_s1, rxp_pay_shift6_q);
    end
    if (rxp_tail_s1) begin
      rxp_tail_addr_s2 <= rxp_tail_addr_s1;
      rxp_tail_data_s2 <= realign(64'd0, rxp_data_s1, rxp_pay_shift6_q);
    end
    rxp_tail_addr_s3 <= rxp_tail_addr_s2;
    rxp_tail_data_s3 <= rxp_tail_data_s2;
  end

  // Ring pointers. A bad frame returns the write pointer to the validated one
  // and cancels its tail word, which is still to be written.
  wire [RING_PTR_W-1:0] rxp_ring_rd_next = {
    rxp_ring_rd_q[BK_RING_WORD_W] ^ (vrx_rxp_free_ptr[14:3] < rxp_ring_rd_q[BK_RING_WORD_W-1:0]),
    vrx_rxp_free_ptr[14:3]
  };

  // One word is always kept free, so the count fits the word index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RING_PTR_W-1:0] rxp_ring_used = rxp_ring_wr_q - rxp_ring_rd_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_ring_wr_q <= {RING_PTR_W{1'b0}};
      rxp_ring_valwr_q <= {RING_PTR_W{1'b0}};
      rxp_ring_rd_q <= {RING_PTR_W{1'b0}};
      rxp_ring_free_q <= 12'd0;
    end else begin
      if (rxp_end_v && rxp_good_v) begin
        rxp_ring_valwr_q <= rxp_ring_wr_q;
      end
      if (rxp_reject_v) begin
        rxp_ring_wr_q <= rxp_ring_valwr_q;
      end else if (rxp_write_s1 && rxp_tail_s1) begin
        rxp_ring_wr_q <= rxp_ring_wr_inc2;
      end else if (rxp_write_s1 || rxp_tail_s1) begin
        rxp_ring_wr_q <= rxp_ring_wr_inc1;
      end
      if (vrx_rxp_free_valid) begin
        rxp_ring_rd_q <= rxp_ring_rd_next;
      end
      rxp_ring_free_q <= BK_RING_CAPACITY - rxp_ring_used[BK_RING_WORD_W-1:0];
    end
  end

  // Hold a segment with SYN until its option walk is over, keeping the
  // fields that the verdict moves on
  wire rxp_syn_v = (rxp_flags_q & BK_TCP_SYN) != 8'd0;
  wire rxp_walk_v = rxp_opt_pending_q || rxp_opt_start_s1 || rxp_opt_walking;
  reg [BK_RING_WORD_W-1:0] rxp_hold_ptr_q;
  reg [5:0] rxp_hold_session_q;

  assign rxp_syn_wait_v = rxp_end_v && rxp_good_v && rxp_syn_v && rxp_walk_v;

  wire rxp_hold_done = rxp_hold_q && !rxp_walk_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_hold_q <= 1'b0;
    end else if (rxp_syn_wait_v) begin
      rxp_hold_q <= 1'b1;
    end else if (rxp_hold_done) begin
      rxp_hold_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rxp_syn_wait_v) begin
      rxp_hold_ptr_q <= rxp_ring_valwr_q[BK_RING_WORD_W-1:0];
      rxp_hold_session_q <= rxp_match_session;
    end
  end

  // Descriptor of the segment at its verdict, or of the held one
  wire [BK_RING_WORD_W-1:0] rxp_desc_word = rxp_hold_q ? rxp_hold_ptr_q :
      rxp_ring_valwr_q[BK_RING_WORD_W-1:0];
  wire [BK_RXD_W-1:0] rxp_desc_v;

  assign rxp_desc_we = (rxp_end_v && rxp_good_v && !rxp_syn_wait_v) || rxp_hold_done;
  assign rxp_desc_v[BK_RXD_SESSION_LSB+:6] = rxp_hold_q ? rxp_hold_session_q : rxp_match_session;
  assign rxp_desc_v[BK_RXD_SEQ_LSB+:32] = rxp_seq_q;
  assign rxp_desc_v[BK_RXD_ACK_LSB+:32] = rxp_ack_q;
  assign rxp_desc_v[BK_RXD_FLAGS_LSB+:8] = rxp_flags_q;
  assign rxp_desc_v[BK_RXD_WND_LSB+:16] = rxp_wnd_q;
  assign rxp_desc_v[BK_RXD_LEN_LSB+:14] = rxp_pay_len_q;
  assign rxp_desc_v[BK_RXD_PTR_LSB+:BK_RING_PTR_W] = {rxp_desc_word, 3'b000};
  assign rxp_desc_v[BK_RXD_MSS_LSB+:16] = rxp_opt_mss;
  assign rxp_desc_v[BK_RXD_MSS_OK_BIT] = rxp_opt_mss_ok && rxp_syn_v;
  assign rxp_desc_v[BK_RXD_WSCALE_LSB+:4] = rxp_opt_wscale;
  assign rxp_desc_v[BK_RXD_WSCALE_OK_BIT] = rxp_opt_wscale_ok && rxp_syn_v;

  // Ring and descriptor FIFO
  wire [BK_RXD_W-1:0] rxp_desc_rd_data;

  bk_rxp_buf u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .rxp_ring_we     (rxp_ring_we),
      .rxp_ring_addr   (rxp_wr_en_s2 ? rxp_wr_addr_s2 : rxp_tail_addr_s3),
      .rxp_ring_data   (rxp_wr_en_s2 ? rxp_wr_data_s2 : rxp_tail_data_s3),
      .vrx_rxp_rd_valid(vrx_rxp_rd_valid),
      .vrx_rxp_rd_addr (vrx_rxp_rd_addr),
      .rxp_vrx_rd_data (rxp_vrx_rd_data),
      .rxp_desc_we     (rxp_desc_we),
      .rxp_desc_data   (rxp_desc_v),
      .rxp_desc_full   (rxp_desc_full_q),
      .rxp_desc_valid  (rxp_trx_valid),
      .rxp_desc_ready  (trx_rxp_ready),
      .rxp_desc_out    (rxp_desc_rd_data)
  );

  assign rxp_trx_session = rxp_desc_rd_data[BK_RXD_SESSION_LSB+:6];
  assign rxp_trx_seq = rxp_desc_rd_data[BK_RXD_SEQ_LSB+:32];
  assign rxp_trx_ack = rxp_desc_rd_data[BK_RXD_ACK_LSB+:32];
  assign rxp_trx_flags = rxp_desc_rd_data[BK_RXD_FLAGS_LSB+:8];
  assign rxp_trx_wnd = rxp_desc_rd_data[BK_RXD_WND_LSB+:16];
  assign rxp_trx_len = rxp_desc_rd_data[BK_RXD_LEN_LSB+:14];
  assign rxp_trx_ptr = rxp_desc_rd_data[BK_RXD_PTR_LSB+:BK_RING_PTR_W];
  assign rxp_trx_mss = rxp_desc_rd_data[BK_RXD_MSS_LSB+:16];
  assign rxp_trx_mss_ok = rxp_desc_rd_data[BK_RXD_MSS_OK_BIT];
  assign rxp_trx_wscale = rxp_desc_rd_data[BK_RXD_WSCALE_LSB+:4];
  assign rxp_trx_wscale_ok = rxp_desc_rd_data[BK_RXD_WSCALE_OK_BIT];

endmodule
