// Receive parser

module bk_rxp (
    input wire clk,
    input wire rst_n,

    // Frames from bk_mac
    input wire        mac_rx_valid,
    input wire [63:0] mac_rx_data,
    input wire        mac_rx_last,
    input wire [ 3:0] mac_rx_bytes,
    input wire [ 3:0] mac_rx_status,
    input wire [31:0] time_clock_low,

    // Settings and session states
    input  wire [   47:0] cfg_mac_addr,
    input  wire [   31:0] cfg_ip_addr,
    input  wire [64*32-1:0] cfg_ses_remote_ip,
    input  wire [64*16-1:0] cfg_ses_local_port,
    input  wire [64*16-1:0] cfg_ses_remote_port,
    input  wire [ 64*4-1:0] con_state,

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
    output wire [31:0] rxp_trx_stamp,

    // Receive ring reads and frees from bk_vrx
    input  wire        vrx_rxp_rd_valid,
    input  wire [11:0] vrx_rxp_rd_addr,
    output wire [63:0] rxp_vrx_rd_data,
    input  wire        vrx_rxp_free_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Frees fall on payload starts, so the byte bits are always zero
    input  wire [14:0] vrx_rxp_free_ptr,
    /* verilator lint_on UNUSEDSIGNAL */

    // ARP to bk_con
    output reg        rxp_con_arp_valid,
    output reg [ 1:0] rxp_con_arp_op,
    output reg [47:0] rxp_con_arp_sha,
    output reg [31:0] rxp_con_arp_spa,
    output reg [31:0] rxp_con_arp_tpa,

    // Segments queued for bk_trx
    output reg        rxp_con_seg_valid,
    output reg [ 5:0] rxp_con_seg_session,

    // RST for a segment of no session
    output wire        rxp_sch_rst_valid,
    output wire        rxp_sch_rst_wait,
    input  wire        sch_rxp_rst_ready,
    input  wire        sch_rxp_rst_done,
    input  wire        sch_rxp_rst_commit,
    input  wire        mac_rxp_mark_taken,
    input  wire        mac_rxp_mark_lost,
    output wire [31:0] rxp_sch_rst_seq,
    output wire        rxp_sch_rst_ack_en,
    output wire [31:0] rxp_sch_rst_ack,
    output wire [47:0] rxp_tx_rst_mac,
    output wire [31:0] rxp_tx_rst_ip,
    output wire [15:0] rxp_tx_rst_local_port,
    output wire [15:0] rxp_tx_rst_remote_port,

    // Error pulses
    output reg rxp_err_ip_checksum,
    output reg rxp_err_tcp_checksum,
    output reg rxp_err_unmatched,
    output reg rxp_err_fragment,
    output reg rxp_err_malformed,
    output reg rxp_err_ring_full,
    output reg rxp_err_arp
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_rxp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = 11;
  localparam integer WORD_IDX_W = 16;
  localparam integer OPT_SLOTS = 7;
  localparam [BEAT_W-1:0] BEAT_MAX = {BEAT_W{1'b1}};
  localparam [47:0] MAC_BROADCAST = 48'hFFFF_FFFF_FFFF;
  localparam integer RING_PTR_W = BK_RING_WORD_W + 1;

  function [7:0] beat_byte;
    input [63:0] data;
    input integer index;
    begin
      beat_byte = data[index*8+:8];
    end
  endfunction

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

  // Input register
  reg              rxp_valid_s1;
  reg              rxp_last_s1;
  reg [BEAT_W-1:0] rxp_beat_s1;
  reg              rxp_in_frame_q;
  reg [      63:0] rxp_data_s1;
  reg [      63:0] rxp_prev_s1;
  reg [       3:0] rxp_bytes_s1;
  reg [       3:0] rxp_status_s1;
  reg              rxp_mac_hit_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_valid_s1 <= 1'b0;
      rxp_last_s1 <= 1'b0;
      rxp_beat_s1 <= {BEAT_W{1'b0}};
      rxp_in_frame_q <= 1'b0;
    end else begin
      rxp_valid_s1 <= mac_rx_valid;
      if (mac_rx_valid) begin
        rxp_last_s1 <= mac_rx_last;
        rxp_in_frame_q <= !mac_rx_last;
        if (!rxp_in_frame_q) begin
          rxp_beat_s1 <= {BEAT_W{1'b0}};
        end else if (rxp_beat_s1 != BEAT_MAX) begin
          rxp_beat_s1 <= rxp_beat_s1 + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mac_rx_valid) begin
      rxp_data_s1   <= mac_rx_data;
      rxp_prev_s1   <= rxp_data_s1;
      rxp_bytes_s1  <= mac_rx_bytes;
      rxp_status_s1 <= mac_rx_status;
      rxp_mac_hit_s1 <= mac_rx_data[47:0] == cfg_mac_addr;
    end
  end

  wire        rxp_beat0_s1 = rxp_valid_s1 && rxp_beat_s1 == 0;
  wire        rxp_beat1_s1 = rxp_valid_s1 && rxp_beat_s1 == 1;
  wire        rxp_beat2_s1 = rxp_valid_s1 && rxp_beat_s1 == 2;
  wire        rxp_beat3_s1 = rxp_valid_s1 && rxp_beat_s1 == 3;
  wire        rxp_beat4_s1 = rxp_valid_s1 && rxp_beat_s1 == 4;
  wire        rxp_beat5_s1 = rxp_valid_s1 && rxp_beat_s1 == 5;

  // Ethernet, ARP and IPv4 fields at fixed offsets
  reg         rxp_mac_ours_q;
  reg         rxp_mac_bcast_q;
  reg  [47:0] rxp_src_mac_q;
  reg  [15:0] rxp_ethertype_q;
  reg  [ 3:0] rxp_ip_ver_q;
  reg  [ 3:0] rxp_ihl_q;
  reg         rxp_ipv4_hdr_q;
  reg  [ 3:0] rxp_tcp_beat0_q;
  reg         rxp_tcp_shift6_q;
  reg  [15:0] rxp_ip_end_word_q;
  reg  [15:0] rxp_totlen_q;
  reg  [16:0] rxp_frame_end_q;
  reg  [15:0] rxp_end_word_q;
  reg         rxp_end_odd_q;
  reg         rxp_frag_q;
  reg  [ 7:0] rxp_proto_q;
  reg  [31:0] rxp_src_ip_q;
  reg  [31:0] rxp_dst_ip_q;
  reg  [15:0] rxp_tcp_len_q;
  reg  [15:0] rxp_tcp_len_round_q;
  reg         rxp_arp_htype_ok_q;
  reg         rxp_arp_format_ok_q;
  reg  [15:0] rxp_arp_op_q;
  reg  [47:0] rxp_arp_sha_q;
  reg  [31:0] rxp_arp_spa_q;
  reg  [31:0] rxp_arp_tpa_q;

  wire [ 6:0] rxp_tcp_start_s1 = 7'd14 + {1'b0, rxp_data_s1[51:48], 2'b00};
  wire [15:0] rxp_totlen_s1 = {beat_byte(rxp_data_s1, 0), beat_byte(rxp_data_s1, 1)};
  wire [15:0] rxp_tcp_len_s1 = rxp_totlen_q - {10'd0, rxp_ihl_q, 2'b00};

  always @(posedge clk) begin
    if (rxp_beat0_s1) begin
      rxp_mac_ours_q  <= rxp_mac_hit_s1;
      rxp_mac_bcast_q <= rxp_data_s1[47:0] == MAC_BROADCAST;
      rxp_src_mac_q[15:0] <= rxp_data_s1[63:48];
    end

    if (rxp_beat1_s1) begin
      rxp_ethertype_q <= {beat_byte(rxp_data_s1, 4), beat_byte(rxp_data_s1, 5)};
      rxp_src_mac_q[47:16] <= rxp_data_s1[31:0];
      rxp_ip_ver_q <= rxp_data_s1[55:52];
      rxp_ihl_q <= rxp_data_s1[51:48];
      rxp_ipv4_hdr_q <= {beat_byte(
          rxp_data_s1, 4
      ), beat_byte(
          rxp_data_s1, 5
      )} == BK_ETH_IPV4 && rxp_data_s1[55:52] == 4'd4 && rxp_data_s1[51:48] >= 4'd5;
      rxp_tcp_beat0_q <= rxp_tcp_start_s1[6:3] + 4'd1;
      rxp_tcp_shift6_q <= !rxp_data_s1[48];
      rxp_ip_end_word_q <= 16'd7 + {11'd0, rxp_data_s1[51:48], 1'b0};
      rxp_arp_htype_ok_q <= {beat_byte(
          rxp_data_s1, 6
      ), beat_byte(
          rxp_data_s1, 7
      )} == BK_ARP_HTYPE_ETH;
    end

    if (rxp_beat2_s1) begin
      rxp_totlen_q <= rxp_totlen_s1;
      rxp_frame_end_q <= 17'd14 + {1'b0, rxp_totlen_s1};
      rxp_end_word_q <= 16'd7 + {1'b0, rxp_totlen_s1[15:1]};
      rxp_end_odd_q <= rxp_totlen_s1[0];
      rxp_frag_q <= rxp_data_s1[37] || rxp_data_s1[36:32] != 5'd0 || beat_byte(
          rxp_data_s1, 5
      ) != 8'd0;
      rxp_proto_q <= beat_byte(rxp_data_s1, 7);
      rxp_arp_format_ok_q <= rxp_totlen_s1 == BK_ETH_IPV4 && beat_byte(
          rxp_data_s1, 2
      ) == BK_ARP_HLEN && beat_byte(
          rxp_data_s1, 3
      ) == BK_ARP_PLEN;
      rxp_arp_op_q <= {beat_byte(rxp_data_s1, 4), beat_byte(rxp_data_s1, 5)};
      rxp_arp_sha_q[15:0] <= rxp_data_s1[63:48];
    end

    if (rxp_beat3_s1) begin
      rxp_src_ip_q <= {
        beat_byte(rxp_data_s1, 2),
        beat_byte(rxp_data_s1, 3),
        beat_byte(rxp_data_s1, 4),
        beat_byte(rxp_data_s1, 5)
      };
      rxp_dst_ip_q[31:16] <= {beat_byte(rxp_data_s1, 6), beat_byte(rxp_data_s1, 7)};
      rxp_tcp_len_q <= rxp_tcp_len_s1;
      rxp_arp_sha_q[47:16] <= rxp_data_s1[31:0];
      rxp_arp_spa_q <= {
        beat_byte(rxp_data_s1, 4),
        beat_byte(rxp_data_s1, 5),
        beat_byte(rxp_data_s1, 6),
        beat_byte(rxp_data_s1, 7)
      };
    end

    if (rxp_beat4_s1) begin
      rxp_dst_ip_q[15:0]   <= {beat_byte(rxp_data_s1, 0), beat_byte(rxp_data_s1, 1)};
      rxp_tcp_len_round_q  <= rxp_tcp_len_q + 16'd7;
      rxp_arp_tpa_q[31:16] <= {beat_byte(rxp_data_s1, 6), beat_byte(rxp_data_s1, 7)};
    end

    if (rxp_beat5_s1) begin
      rxp_arp_tpa_q[15:0] <= {beat_byte(rxp_data_s1, 0), beat_byte(rxp_data_s1, 1)};
    end
  end

  // TCP header through the realigned view
  reg [6:0] rxp_tcp_start_q;
  wire [63:0] rxp_tcp_view_s1 = realign(rxp_data_s1, rxp_prev_s1, rxp_tcp_shift6_q);

  // Only an IPv4 header of at least 20 bytes starts the TCP parse, so its
  // fields are never overwritten before the previous frame's verdict
  wire rxp_tcp_hdr0_s1 = rxp_valid_s1 && rxp_ipv4_hdr_q && rxp_beat_s1 == {7'd0, rxp_tcp_beat0_q};
  wire rxp_tcp_hdr1_s1 = rxp_valid_s1 && rxp_ipv4_hdr_q &&
                         rxp_beat_s1 == {7'd0, rxp_tcp_beat0_q} + 1'b1;
  wire [3:0] rxp_do_s1 = rxp_tcp_view_s1[39:36];
  wire [7:0] rxp_pay_start_s1 = {1'b0, rxp_tcp_start_q} + {2'b00, rxp_do_s1, 2'b00};
  wire [15:0] rxp_pay_len_s1 = rxp_tcp_len_q - {10'd0, rxp_do_s1, 2'b00};
  /* verilator lint_off UNUSEDSIGNAL */

  // Only the word count and the beat of the last option byte are kept
  wire [15:0] rxp_pay_round_s1 = rxp_tcp_len_round_q - {10'd0, rxp_do_s1, 2'b00};
  wire [7:0] rxp_opt_last_s1 = rxp_pay_start_s1 - 8'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [15:0] rxp_sport_q;
  reg [15:0] rxp_dport_q;
  reg [31:0] rxp_seq_q;
  reg [31:0] rxp_ack_q;
  reg [3:0] rxp_do_q;
  reg [7:0] rxp_flags_q;
  reg [15:0] rxp_wnd_q;
  reg [13:0] rxp_pay_len_q;
  reg [11:0] rxp_pay_words_q;
  reg [4:0] rxp_pay_beat0_q;
  reg rxp_pay_shift6_q;
  reg [4:0] rxp_opt_end_beat_q;
  reg [5:0] rxp_opt_len_q;
  reg rxp_do_seen_q;
  reg rxp_pay_en_q;
  reg rxp_pay_neg_q;
  reg rxp_opt_pending_q;

  always @(posedge clk) begin
    if (rxp_beat1_s1) begin
      rxp_tcp_start_q <= rxp_tcp_start_s1;
    end

    if (rxp_tcp_hdr0_s1) begin
      rxp_sport_q <= {beat_byte(rxp_tcp_view_s1, 0), beat_byte(rxp_tcp_view_s1, 1)};
      rxp_dport_q <= {beat_byte(rxp_tcp_view_s1, 2), beat_byte(rxp_tcp_view_s1, 3)};
      rxp_seq_q <= {
        beat_byte(rxp_tcp_view_s1, 4),
        beat_byte(rxp_tcp_view_s1, 5),
        beat_byte(rxp_tcp_view_s1, 6),
        beat_byte(rxp_tcp_view_s1, 7)
      };
    end

    if (rxp_tcp_hdr1_s1) begin
      rxp_ack_q <= {
        beat_byte(rxp_tcp_view_s1, 0),
        beat_byte(rxp_tcp_view_s1, 1),
        beat_byte(rxp_tcp_view_s1, 2),
        beat_byte(rxp_tcp_view_s1, 3)
      };
      rxp_do_q <= rxp_do_s1;
      rxp_flags_q <= beat_byte(rxp_tcp_view_s1, 5);
      rxp_wnd_q <= {beat_byte(rxp_tcp_view_s1, 6), beat_byte(rxp_tcp_view_s1, 7)};
      rxp_pay_len_q <= rxp_pay_len_s1[13:0];
      rxp_pay_words_q <= rxp_pay_round_s1[14:3];
      rxp_pay_beat0_q <= rxp_pay_start_s1[7:3] + 5'd1;
      rxp_pay_shift6_q <= rxp_pay_start_s1[2];
      rxp_opt_end_beat_q <= rxp_opt_last_s1[7:3];
      rxp_opt_len_q <= {rxp_do_s1, 2'b00} - 6'd20;
    end
  end

  // Frame flags, cleared on the first beat
  reg rxp_opt_start_q;
  wire rxp_opt_start_s1 = rxp_opt_start_q;

  // Register the walker start a cycle ahead: the next beat is the beat of the last option
  // byte while the walk is pending. That beat always follows the beat that sets the pending
  // flag, so a start is always on a valid beat.
  wire [BEAT_W-1:0] rxp_beat_inc_s1 = rxp_beat_s1 + 1'b1;
  wire rxp_opt_due_hdr_s1 = rxp_do_s1 > 4'd5 && rxp_beat_inc_s1 == {6'd0, rxp_opt_last_s1[7:3]};
  wire rxp_opt_due_wait_s1 = !rxp_beat0_s1 && rxp_opt_pending_q && !rxp_opt_start_s1 &&
                             rxp_beat_inc_s1 == {6'd0, rxp_opt_end_beat_q};
  wire rxp_opt_due_s1 = rxp_tcp_hdr1_s1 ? rxp_opt_due_hdr_s1 : rxp_opt_due_wait_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_opt_start_q <= 1'b0;
    end else begin
      rxp_opt_start_q <= mac_rx_valid && rxp_in_frame_q && rxp_opt_due_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_do_seen_q <= 1'b0;
      rxp_pay_en_q <= 1'b0;
      rxp_pay_neg_q <= 1'b0;
      rxp_opt_pending_q <= 1'b0;
    end else if (rxp_beat0_s1) begin
      rxp_do_seen_q <= 1'b0;
      rxp_pay_en_q <= 1'b0;
      rxp_pay_neg_q <= 1'b0;
      rxp_opt_pending_q <= 1'b0;
    end else if (rxp_tcp_hdr1_s1) begin
      rxp_do_seen_q <= 1'b1;
      rxp_pay_neg_q <= rxp_pay_len_s1[15] || rxp_pay_len_s1[15:14] != 2'b00;
      rxp_pay_en_q <= rxp_ethertype_q == BK_ETH_IPV4 && rxp_pay_len_s1 != 16'd0 &&
                      rxp_pay_len_s1[15:14] == 2'b00 && rxp_do_s1 >= 4'd5;
      rxp_opt_pending_q <= rxp_do_s1 > 4'd5;
    end else if (rxp_opt_start_s1) begin
      rxp_opt_pending_q <= 1'b0;
    end
  end

  // Options: capture the beats that hold them, then walk them
  reg  [OPT_SLOTS*64-1:0] rxp_opt_raw_q;
  reg  [   OPT_SLOTS-1:0] rxp_opt_slot_q;
  wire [            15:0] rxp_opt_mss;
  wire                    rxp_opt_mss_ok;
  wire [             3:0] rxp_opt_wscale;
  wire                    rxp_opt_wscale_ok;

  reg  [OPT_SLOTS*64-1:0] rxp_opt_raw_d;
  reg  [OPT_SLOTS*64-1:0] rxp_opt_raw_next;

  // Mark the slot of the next beat in a one-hot register, so that the
  // capture and the option walk behind it need no beat arithmetic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_opt_slot_q <= {OPT_SLOTS{1'b0}};
    end else if (rxp_valid_s1) begin
      if (rxp_last_s1) begin
        rxp_opt_slot_q <= {OPT_SLOTS{1'b0}};
      end else if (rxp_beat_s1 == {7'd0, rxp_tcp_beat0_q}) begin
        rxp_opt_slot_q <= {{(OPT_SLOTS - 1) {1'b0}}, 1'b1};
      end else begin
        rxp_opt_slot_q <= {rxp_opt_slot_q[OPT_SLOTS-2:0], 1'b0};
      end
    end
  end

  integer slot;

  always @* begin
    rxp_opt_raw_d = rxp_opt_raw_q;
    for (slot = 0; slot < OPT_SLOTS; slot = slot + 1) begin
      if (rxp_valid_s1 && rxp_opt_slot_q[slot]) begin
        rxp_opt_raw_d[slot*64+:64] = rxp_data_s1;
      end
    end
  end

  // Show the walker the beat in s1 in its slot whether or not it is valid. They differ only
  // in the slot of a beat yet to come, which holds no option byte once the walk has started.
  always @* begin
    rxp_opt_raw_next = rxp_opt_raw_q;
    for (slot = 0; slot < OPT_SLOTS; slot = slot + 1) begin
      if (rxp_opt_slot_q[slot]) begin
        rxp_opt_raw_next[slot*64+:64] = rxp_data_s1;
      end
    end
  end

  always @(posedge clk) begin
    rxp_opt_raw_q <= rxp_opt_raw_d;
  end

  bk_rxp_opt u_opt (
      .clk              (clk),
      .rst_n            (rst_n),
      .rxp_opt_clear    (rxp_tcp_hdr1_s1),
      .rxp_opt_start    (rxp_opt_start_s1),
      .rxp_opt_shift6   (rxp_tcp_shift6_q),
      .rxp_opt_len      (rxp_opt_len_q),
      .rxp_opt_raw      (rxp_opt_raw_next),
      .rxp_opt_mss      (rxp_opt_mss),
      .rxp_opt_mss_ok   (rxp_opt_mss_ok),
      .rxp_opt_wscale   (rxp_opt_wscale),
      .rxp_opt_wscale_ok(rxp_opt_wscale_ok)
  );

  // Payload into the ring, realigned to a word boundary
  reg [RING_PTR_W-1:0] rxp_ring_wr_q;
  reg [RING_PTR_W-1:0] rxp_ring_valwr_q;
  reg [RING_PTR_W-1:0] rxp_ring_rd_q;
  reg [11:0] rxp_ring_free_q;
  reg [11:0] rxp_pay_left_q;
  reg rxp_ring_full_q;
  reg rxp_wr_en_s2;
  reg [63:0] rxp_wr_data_s2;
  reg rxp_tail_en_s2;
  reg [63:0] rxp_tail_data_s2;
  reg rxp_tail_en_s3;
  reg [63:0] rxp_tail_data_s3;

  wire rxp_pay_zone_s1 = rxp_pay_en_q && rxp_beat_s1 >= {6'd0, rxp_pay_beat0_q};
  wire rxp_pay_first_s1 = rxp_beat_s1 == {6'd0, rxp_pay_beat0_q};
  wire rxp_fits_s1 = rxp_ring_free_q >= rxp_pay_words_q;
  wire rxp_write_s1 = rxp_valid_s1 && rxp_pay_zone_s1 && rxp_pay_left_q != 12'd0 &&
                      (rxp_pay_first_s1 ? rxp_fits_s1 : !rxp_ring_full_q);
  wire [11:0] rxp_left_after_s1 = rxp_pay_left_q - {11'd0, rxp_write_s1};
  wire rxp_tail_first_s1 = rxp_beat_s1 + 1'b1 == {6'd0, rxp_pay_beat0_q};
  wire rxp_tail_s1 = rxp_valid_s1 && rxp_last_s1 && rxp_pay_en_q &&
                     rxp_beat_s1 + 1'b1 >= {6'd0, rxp_pay_beat0_q} && rxp_left_after_s1 != 12'd0 &&
                     (rxp_tail_first_s1 ? rxp_fits_s1 : !rxp_ring_full_q);
  wire rxp_full_hit_s1 = rxp_valid_s1 && rxp_pay_en_q && rxp_pay_left_q != 12'd0 && !rxp_fits_s1 &&
                         (rxp_pay_first_s1 || (rxp_last_s1 && rxp_tail_first_s1));
  wire rxp_ring_we = rxp_wr_en_s2 || rxp_tail_en_s3;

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
      rxp_tail_en_s3 <= rxp_tail_en_s2;
      if (rxp_beat0_s1) begin
        rxp_ring_full_q <= 1'b0;
      end else if (rxp_full_hit_s1) begin
        rxp_ring_full_q <= 1'b1;
      end
      if (rxp_tcp_hdr1_s1) begin
        rxp_pay_left_q <= rxp_pay_round_s1[14:3];
      end else if (rxp_beat0_s1) begin
        rxp_pay_left_q <= 12'd0;
      end else begin
        rxp_pay_left_q <= rxp_left_after_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (rxp_write_s1) begin
      rxp_wr_data_s2 <= realign(rxp_data_s1, rxp_prev_s1, rxp_pay_shift6_q);
    end
    if (rxp_tail_s1) begin
      rxp_tail_data_s2 <= realign(64'd0, rxp_data_s1, rxp_pay_shift6_q);
    end
    rxp_tail_data_s3 <= rxp_tail_data_s2;
  end

  // Checksums: IP header and TCP with its pseudo-header
  reg     [          63:0] rxp_ipw_s2;
  reg     [          63:0] rxp_tcpw_s2;
  reg                      rxp_cks_valid_s2;
  reg                      rxp_cks_first_s2;
  reg     [          33:0] rxp_ipp_s3;
  reg     [          33:0] rxp_tcpp_s3;
  reg                      rxp_cks_valid_s3;
  reg                      rxp_cks_first_s3;
  reg     [          17:0] rxp_ips_s4;
  reg     [          17:0] rxp_tcps_s4;
  reg                      rxp_cks_valid_s4;
  reg                      rxp_cks_first_s4;
  reg     [          15:0] rxp_ip_acc_lo_q;
  reg     [          15:0] rxp_ip_acc_hi_q;
  reg                      rxp_ip_acc_carry_q;
  reg     [          15:0] rxp_tcp_acc_lo_q;
  reg     [          15:0] rxp_tcp_acc_hi_q;
  reg                      rxp_tcp_acc_carry_q;
  reg     [          16:0] rxp_ip_fold_s6;
  reg     [          16:0] rxp_tcp_fold_s6;
  reg                      rxp_ip_ok_s7;
  reg                      rxp_tcp_ok_s7;

  reg     [          63:0] rxp_ipw_s1;
  reg     [          63:0] rxp_tcpw_s1;
  reg     [WORD_IDX_W-1:0] rxp_word_index;
  reg     [          15:0] rxp_word;
  integer                  w;

  // Mask each 16-bit word of the beat into the sums it belongs to
  always @* begin
    rxp_ipw_s1  = 64'd0;
    rxp_tcpw_s1 = 64'd0;
    for (w = 0; w < 4; w = w + 1) begin
      rxp_word_index = {3'd0, rxp_beat_s1, w[1:0]};
      rxp_word = {beat_byte(rxp_data_s1, 2 * w), beat_byte(rxp_data_s1, 2 * w + 1)};
      if ((rxp_beat_s1 == 1 && w == 3) || (rxp_beat_s1 >= 2 && rxp_word_index < rxp_ip_end_word_q)) begin
        rxp_ipw_s1[w*16+:16] = rxp_word;
      end
      if (rxp_beat_s1 == 2 && w == 0) begin
        rxp_tcpw_s1[w*16+:16] = {8'd0, BK_IP_PROTO_TCP};
      end else if (rxp_beat_s1 == 3 && w == 0) begin
        rxp_tcpw_s1[w*16+:16] = rxp_tcp_len_s1;
      end else if (rxp_word_index >= 16'd13 && rxp_word_index <= 16'd16) begin
        rxp_tcpw_s1[w*16+:16] = rxp_word;
      end else if (rxp_beat_s1 >= 3 && rxp_word_index >= rxp_ip_end_word_q) begin
        if (rxp_word_index < rxp_end_word_q) begin
          rxp_tcpw_s1[w*16+:16] = rxp_word;
        end else if (rxp_end_odd_q && rxp_word_index == rxp_end_word_q) begin
          rxp_tcpw_s1[w*16+:16] = {rxp_word[15:8], 8'd0};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_cks_valid_s2 <= 1'b0;
      rxp_cks_valid_s3 <= 1'b0;
      rxp_cks_valid_s4 <= 1'b0;
    end else begin
      rxp_cks_valid_s2 <= rxp_valid_s1;
      rxp_cks_valid_s3 <= rxp_cks_valid_s2;
      rxp_cks_valid_s4 <= rxp_cks_valid_s3;
    end
  end

  always @(posedge clk) begin
    rxp_ipw_s2 <= rxp_ipw_s1;
    rxp_tcpw_s2 <= rxp_tcpw_s1;
    rxp_cks_first_s2 <= rxp_beat_s1 == 0;

    rxp_ipp_s3 <= {
      {1'b0, rxp_ipw_s2[63:48]} + {1'b0, rxp_ipw_s2[47:32]},
      {1'b0, rxp_ipw_s2[31:16]} + {1'b0, rxp_ipw_s2[15:0]}
    };
    rxp_tcpp_s3 <= {
      {1'b0, rxp_tcpw_s2[63:48]} + {1'b0, rxp_tcpw_s2[47:32]},
      {1'b0, rxp_tcpw_s2[31:16]} + {1'b0, rxp_tcpw_s2[15:0]}
    };
    rxp_cks_first_s3 <= rxp_cks_first_s2;

    rxp_ips_s4 <= {1'b0, rxp_ipp_s3[33:17]} + {1'b0, rxp_ipp_s3[16:0]};
    rxp_tcps_s4 <= {1'b0, rxp_tcpp_s3[33:17]} + {1'b0, rxp_tcpp_s3[16:0]};
    rxp_cks_first_s4 <= rxp_cks_first_s3;

    // Accumulate in two 16-bit halves. The low half's carry is registered
    // and added to the high half with the next beat, and a carry still
    // pending after the last beat goes into the fold.
    if (rxp_cks_valid_s4) begin
      {rxp_ip_acc_carry_q, rxp_ip_acc_lo_q} <= {1'b0, rxp_cks_first_s4 ? 16'd0 : rxp_ip_acc_lo_q} +
          {1'b0, rxp_ips_s4[15:0]};
      rxp_ip_acc_hi_q <= (rxp_cks_first_s4 ? 16'd0 : rxp_ip_acc_hi_q) + {14'd0, rxp_ips_s4[17:16]} +
          {15'd0, rxp_ip_acc_carry_q && !rxp_cks_first_s4};
      {rxp_tcp_acc_carry_q, rxp_tcp_acc_lo_q} <= {1'b0, rxp_cks_first_s4 ? 16'd0 : rxp_tcp_acc_lo_q} +
          {1'b0, rxp_tcps_s4[15:0]};
      rxp_tcp_acc_hi_q <= (rxp_cks_first_s4 ? 16'd0 : rxp_tcp_acc_hi_q) + {14'd0, rxp_tcps_s4[17:16]} +
          {15'd0, rxp_tcp_acc_carry_q && !rxp_cks_first_s4};
    end

    rxp_ip_fold_s6 <= {1'b0, rxp_ip_acc_lo_q} + {1'b0, rxp_ip_acc_hi_q} + {16'd0, rxp_ip_acc_carry_q};
    rxp_tcp_fold_s6 <= {1'b0, rxp_tcp_acc_lo_q} + {1'b0, rxp_tcp_acc_hi_q} + {16'd0, rxp_tcp_acc_carry_q};

    // Fold the last carry by matching both forms of negative zero
    rxp_ip_ok_s7 <= rxp_ip_fold_s6 == 17'h0FFFF || rxp_ip_fold_s6 == 17'h1FFFE;
    rxp_tcp_ok_s7 <= rxp_tcp_fold_s6 == 17'h0FFFF || rxp_tcp_fold_s6 == 17'h1FFFE;
  end

  // Four-tuple match against every open session
  reg     [63:0] rxp_hits_q;
  reg            rxp_match_hit_q;
  reg     [ 5:0] rxp_match_session_q;
  integer        s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_hits_q <= 64'd0;
      rxp_match_hit_q <= 1'b0;
      rxp_match_session_q <= 6'd0;
    end else begin
      for (s = 0; s < BK_SESSIONS; s = s + 1) begin
        rxp_hits_q[s] <= con_state[s*BK_STATE_W+:BK_STATE_W] != BK_ST_CLOSED &&
                         cfg_ses_remote_ip[s*32+:32] == rxp_src_ip_q &&
                         cfg_ses_remote_port[s*16+:16] == rxp_sport_q &&
                         cfg_ses_local_port[s*16+:16] == rxp_dport_q;
      end
      rxp_match_hit_q <= |rxp_hits_q;
      rxp_match_session_q <= 6'd0;
      for (s = BK_SESSIONS - 1; s >= 0; s = s - 1) begin
        if (rxp_hits_q[s]) begin
          rxp_match_session_q <= s[5:0];
        end
      end
    end
  end

  // Frame checks known at the last beat, delayed to the checksum results
  localparam integer CHK_SILENT = 0;
  localparam integer CHK_ARP = 1;
  localparam integer CHK_MALFORMED = 2;
  localparam integer CHK_IPV4 = 3;
  localparam integer CHK_IP_HDR_BAD = 4;
  localparam integer CHK_FRAGMENT = 5;
  localparam integer CHK_PROTO_BAD = 6;
  localparam integer CHK_DST_BAD = 7;
  localparam integer CHK_TCP_BAD = 8;
  localparam integer CHK_RING_FULL = 9;
  localparam integer CHK_W = 10;

  wire [14:0] rxp_frame_len_s1 = {1'b0, rxp_beat_s1, 3'b000} + {11'd0, rxp_bytes_s1};

  // A one-beat frame is checked against its own destination, not the last frame's
  wire rxp_eth_ours_s1 = (rxp_beat_s1 == 0) ? rxp_mac_hit_s1 : rxp_mac_ours_q;
  wire rxp_is_ipv4_s1 = rxp_beat_s1 >= 1 && rxp_ethertype_q == BK_ETH_IPV4;
  wire rxp_is_arp_s1 = rxp_beat_s1 >= 1 && rxp_ethertype_q == BK_ETH_ARP;
  wire        rxp_arp_good_s1 = rxp_beat_s1 >= 5 && rxp_frame_len_s1 >= 15'd42 &&
                                rxp_arp_htype_ok_q && rxp_arp_format_ok_q &&
                                (rxp_arp_op_q == 16'd1 || rxp_arp_op_q == 16'd2);
  wire rxp_status_bad_s1 = rxp_status_s1 != 4'd0;
  reg [CHK_W-1:0] rxp_chk_s1;

  always @* begin
    rxp_chk_s1 = {CHK_W{1'b0}};
    rxp_chk_s1[CHK_SILENT] = rxp_status_bad_s1 ||
                             !(rxp_eth_ours_s1 || (rxp_mac_bcast_q && rxp_is_arp_s1));
    rxp_chk_s1[CHK_ARP] = rxp_is_arp_s1 && rxp_arp_good_s1;
    rxp_chk_s1[CHK_MALFORMED] = !rxp_is_ipv4_s1 && !(rxp_is_arp_s1 && rxp_arp_good_s1);
    rxp_chk_s1[CHK_IPV4] = rxp_is_ipv4_s1;
    rxp_chk_s1[CHK_IP_HDR_BAD] = rxp_beat_s1 < 4 || rxp_ip_ver_q != 4'd4 || rxp_ihl_q < 4'd5 ||
                                 {2'b00, rxp_frame_len_s1} < rxp_frame_end_q ||
                                 rxp_totlen_q < {10'd0, rxp_ihl_q, 2'b00};
    rxp_chk_s1[CHK_FRAGMENT] = rxp_frag_q;
    rxp_chk_s1[CHK_PROTO_BAD] = rxp_proto_q != BK_IP_PROTO_TCP;
    rxp_chk_s1[CHK_DST_BAD] = rxp_dst_ip_q != cfg_ip_addr;
    rxp_chk_s1[CHK_TCP_BAD] = !rxp_do_seen_q || rxp_do_q < 4'd5 || rxp_pay_neg_q;
    rxp_chk_s1[CHK_RING_FULL] = rxp_ring_full_q || rxp_full_hit_s1;
  end

  reg [BK_RXP_VERDICT_DELAY-1:0] rxp_end_pipe_q;
  reg [CHK_W-1:0] rxp_chk_pipe_q[1:BK_RXP_VERDICT_DELAY];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_end_pipe_q <= {BK_RXP_VERDICT_DELAY{1'b0}};
    end else begin
      rxp_end_pipe_q <= {rxp_end_pipe_q[BK_RXP_VERDICT_DELAY-2:0], rxp_valid_s1 && rxp_last_s1};
    end
  end

  always @(posedge clk) begin
    rxp_chk_pipe_q[1] <= rxp_chk_s1;
    for (stage = 2; stage <= BK_RXP_VERDICT_DELAY; stage = stage + 1) begin
      rxp_chk_pipe_q[stage] <= rxp_chk_pipe_q[stage-1];
    end
  end

  // Verdict: publish the frame, or return the write pointer to the validated
  // one as the receive buffers of the HyperTransport 3 Core paper do (section 4.3)
  wire rxp_end_v = rxp_end_pipe_q[BK_RXP_VERDICT_DELAY-1];

  // Delay the time by the verdict pipeline, so that a frame's verdict finds the time of its last
  // beat in the first stage
  reg [31:0] rxp_time_d[0:BK_RXP_VERDICT_DELAY-1];
  integer d;
  always @(posedge clk) begin
    rxp_time_d[0] <= time_clock_low;
    for (d = 1; d < BK_RXP_VERDICT_DELAY; d = d + 1) begin
      rxp_time_d[d] <= rxp_time_d[d-1];
    end
  end
  wire [CHK_W-1:0] rxp_chk_v = rxp_chk_pipe_q[BK_RXP_VERDICT_DELAY];
  wire rxp_desc_full_v;

  wire rxp_ipv4_v = rxp_end_v && !rxp_chk_v[CHK_SILENT] && rxp_chk_v[CHK_IPV4];
  wire rxp_bad_malformed_v = rxp_end_v && !rxp_chk_v[CHK_SILENT] &&
                             (rxp_chk_v[CHK_MALFORMED] ||
                              (rxp_chk_v[CHK_IPV4] && rxp_chk_v[CHK_IP_HDR_BAD]));
  wire rxp_ip_pass_v = rxp_ipv4_v && !rxp_chk_v[CHK_IP_HDR_BAD];
  wire rxp_bad_ip_cks_v = rxp_ip_pass_v && !rxp_ip_ok_s7;
  wire rxp_frag_pass_v = rxp_ip_pass_v && rxp_ip_ok_s7;
  wire rxp_bad_fragment_v = rxp_frag_pass_v && rxp_chk_v[CHK_FRAGMENT];
  wire rxp_proto_pass_v = rxp_frag_pass_v && !rxp_chk_v[CHK_FRAGMENT];
  wire rxp_bad_proto_v = rxp_proto_pass_v && rxp_chk_v[CHK_PROTO_BAD];
  wire rxp_dst_pass_v = rxp_proto_pass_v && !rxp_chk_v[CHK_PROTO_BAD];
  wire rxp_bad_dst_v = rxp_dst_pass_v && rxp_chk_v[CHK_DST_BAD];
  wire rxp_tcp_pass_v = rxp_dst_pass_v && !rxp_chk_v[CHK_DST_BAD];
  wire rxp_bad_tcp_hdr_v = rxp_tcp_pass_v && rxp_chk_v[CHK_TCP_BAD];
  wire rxp_cks_pass_v = rxp_tcp_pass_v && !rxp_chk_v[CHK_TCP_BAD];
  wire rxp_bad_tcp_cks_v = rxp_cks_pass_v && !rxp_tcp_ok_s7;
  wire rxp_match_pass_v = rxp_cks_pass_v && rxp_tcp_ok_s7;
  wire rxp_bad_unmatched_v = rxp_match_pass_v && !rxp_match_hit_q;
  wire rxp_room_pass_v = rxp_match_pass_v && rxp_match_hit_q;
  wire rxp_bad_full_v = rxp_room_pass_v && (rxp_chk_v[CHK_RING_FULL] || rxp_desc_full_v);
  wire rxp_good_v = rxp_room_pass_v && !rxp_chk_v[CHK_RING_FULL] && !rxp_desc_full_v;

  wire [BK_RXD_W-1:0] rxp_desc_v;
  assign rxp_desc_v[BK_RXD_STAMP_LSB+:32] = rxp_time_d[BK_RXP_VERDICT_DELAY-1];
  assign rxp_desc_v[BK_RXD_SESSION_LSB+:6] = rxp_match_session_q;
  assign rxp_desc_v[BK_RXD_SEQ_LSB+:32] = rxp_seq_q;
  assign rxp_desc_v[BK_RXD_ACK_LSB+:32] = rxp_ack_q;
  assign rxp_desc_v[BK_RXD_FLAGS_LSB+:8] = rxp_flags_q;
  assign rxp_desc_v[BK_RXD_WND_LSB+:16] = rxp_wnd_q;
  assign rxp_desc_v[BK_RXD_LEN_LSB+:14] = rxp_pay_len_q;
  assign rxp_desc_v[BK_RXD_PTR_LSB+:BK_RING_PTR_W] = {rxp_ring_valwr_q[BK_RING_WORD_W-1:0], 3'b000};
  assign rxp_desc_v[BK_RXD_MSS_LSB+:16] = rxp_opt_mss;
  assign rxp_desc_v[BK_RXD_MSS_OK_BIT] = rxp_opt_mss_ok && (rxp_flags_q & BK_TCP_SYN) != 8'd0;
  assign rxp_desc_v[BK_RXD_WSCALE_LSB+:4] = rxp_opt_wscale;
  assign rxp_desc_v[BK_RXD_WSCALE_OK_BIT] = rxp_opt_wscale_ok && (rxp_flags_q & BK_TCP_SYN) != 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_err_ip_checksum <= 1'b0;
      rxp_err_tcp_checksum <= 1'b0;
      rxp_err_unmatched <= 1'b0;
      rxp_err_fragment <= 1'b0;
      rxp_err_malformed <= 1'b0;
      rxp_err_ring_full <= 1'b0;
    end else begin
      rxp_err_ip_checksum <= rxp_bad_ip_cks_v;
      rxp_err_tcp_checksum <= rxp_bad_tcp_cks_v;
      rxp_err_unmatched <= rxp_bad_dst_v || rxp_bad_unmatched_v;
      rxp_err_fragment <= rxp_bad_fragment_v;
      rxp_err_malformed <= rxp_bad_malformed_v || rxp_bad_proto_v || rxp_bad_tcp_hdr_v;
      rxp_err_ring_full <= rxp_bad_full_v;
    end
  end

  // Hold the source addresses for a reply. The next frame's Ethernet and IP
  // fields can land before this frame's verdict, its TCP fields cannot.
  reg [47:0] rxp_reply_mac_q;
  reg [31:0] rxp_reply_ip_q;
  reg        rxp_reply_src_ok_q;

  always @(posedge clk) begin
    if (rxp_tcp_hdr0_s1) begin
      rxp_reply_mac_q <= rxp_src_mac_q;
      rxp_reply_ip_q <= rxp_src_ip_q;
      rxp_reply_src_ok_q <= !rxp_src_mac_q[0] && rxp_src_ip_q != 32'd0 &&
                            rxp_src_ip_q != 32'hFFFF_FFFF && rxp_src_ip_q[31:28] != 4'hE;
    end
  end

  // Reply to an unmatched segment that carries no RST
  localparam integer REPLY_W = 177;

  wire rxp_seg_ack_v = (rxp_flags_q & BK_TCP_ACK) != 8'd0;
  reg [31:0] rxp_seg_end_q;
  reg [16:0] rxp_seg_end_low_q;
  reg [14:0] rxp_seg_len_q;

  // Add SEG.SEQ and SEG.LEN in three steps ahead of the verdict: the length, the low half with
  // its carry, then the high half. The TCP fields settle at least five cycles before the
  // verdict, and the next frame's land after it.
  always @(posedge clk) begin
    rxp_seg_len_q <= {1'b0, rxp_pay_len_q} + {14'd0, (rxp_flags_q & BK_TCP_SYN) != 8'd0} +
                     {14'd0, (rxp_flags_q & BK_TCP_FIN) != 8'd0};
    rxp_seg_end_low_q <= {1'b0, rxp_seq_q[15:0]} + {2'b00, rxp_seg_len_q};
    rxp_seg_end_q <= {rxp_seq_q[31:16] + {15'd0, rxp_seg_end_low_q[16]}, rxp_seg_end_low_q[15:0]};
  end
  wire [REPLY_W-1:0] rxp_reply_new_v = {
    rxp_reply_mac_q,
    rxp_reply_ip_q,
    rxp_dport_q,
    rxp_sport_q,
    rxp_seg_ack_v ? rxp_ack_q : 32'd0,
    !rxp_seg_ack_v,
    rxp_seg_ack_v ? 32'd0 : rxp_seg_end_q
  };

  // Keep two replies, the head until the MAC has taken its beat 0 after a done with commit. An
  // aborted head, or one that a MAC reset flushed, is offered again.
  // The queue has three entries and the new reply goes to the one at the write pointer,
  // which is always free, so that the done event reaches only the pointers and the count.
  // Both pointers are one-hot.
  reg [REPLY_W-1:0] rxp_reply_q[0:2];
  reg [        2:0] rxp_reply_rd_q;
  reg [        2:0] rxp_reply_wr_q;
  reg [        1:0] rxp_reply_count_q;
  reg               rxp_reply_granted_q;
  reg               rxp_reply_sent_q;
  reg               rxp_reply_taken_q;
  reg               rxp_reply_lost_q;

  // Hold a report of the mark that comes before the done, because the line can take beat 0
  // while bk_tx still holds later beats
  wire rxp_reply_taken_v = mac_rxp_mark_taken || rxp_reply_taken_q;
  wire rxp_reply_lost_v = mac_rxp_mark_lost || rxp_reply_lost_q;
  wire rxp_reply_commit_v = sch_rxp_rst_done && sch_rxp_rst_commit;
  wire rxp_reply_pop = (rxp_reply_sent_q && mac_rxp_mark_taken) ||
                       (rxp_reply_commit_v && rxp_reply_taken_v);
  wire rxp_reply_cand_v = rxp_bad_unmatched_v && (rxp_flags_q & BK_TCP_RST) == 8'd0 &&
                          rxp_reply_src_ok_q;
  wire rxp_reply_take_v = rxp_reply_cand_v && (rxp_reply_count_q != 2'd2 || rxp_reply_pop);

  // Next queue state, from which the outputs are registered
  wire [2:0] rxp_reply_rd_next = rxp_reply_pop ? {rxp_reply_rd_q[1:0], rxp_reply_rd_q[2]} :
                                                 rxp_reply_rd_q;
  wire [1:0] rxp_reply_count_next = rxp_reply_count_q + {1'b0, rxp_reply_take_v} -
                                    {1'b0, rxp_reply_pop};
  wire rxp_reply_granted_next = sch_rxp_rst_ready || (rxp_reply_granted_q && !sch_rxp_rst_done);

  // Wait for the mark after a done with commit
  wire rxp_reply_sent_next = rxp_reply_sent_q ? !mac_rxp_mark_taken && !mac_rxp_mark_lost :
                             rxp_reply_commit_v && !rxp_reply_taken_v && !rxp_reply_lost_v;
  wire rxp_reply_open_next = !rxp_reply_granted_next && !rxp_reply_sent_next;

  reg rxp_reply_valid_q;
  reg rxp_reply_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_reply_rd_q <= 3'b001;
      rxp_reply_wr_q <= 3'b001;
      rxp_reply_count_q <= 2'd0;
      rxp_reply_granted_q <= 1'b0;
      rxp_reply_sent_q <= 1'b0;
      rxp_reply_taken_q <= 1'b0;
      rxp_reply_lost_q <= 1'b0;
      rxp_reply_valid_q <= 1'b0;
      rxp_reply_wait_q <= 1'b0;
    end else begin
      rxp_reply_rd_q <= rxp_reply_rd_next;
      if (rxp_reply_take_v) begin
        rxp_reply_wr_q <= {rxp_reply_wr_q[1:0], rxp_reply_wr_q[2]};
      end
      rxp_reply_count_q <= rxp_reply_count_next;
      rxp_reply_granted_q <= rxp_reply_granted_next;
      rxp_reply_sent_q <= rxp_reply_sent_next;
      rxp_reply_taken_q <= rxp_reply_granted_q && !sch_rxp_rst_done && rxp_reply_taken_v;
      rxp_reply_lost_q <= rxp_reply_granted_q && !sch_rxp_rst_done && rxp_reply_lost_v;

      // A reply that no grant covers: the head before its grant, or the second one behind it
      rxp_reply_valid_q <= rxp_reply_count_next != 2'd0 && rxp_reply_open_next;
      rxp_reply_wait_q <= rxp_reply_count_next[1] || (rxp_reply_count_next[0] && rxp_reply_open_next);
    end
  end

  integer entry;
  reg [REPLY_W-1:0] rxp_reply_head_next;
  reg [REPLY_W-1:0] rxp_reply_head_q;

  always @(posedge clk) begin
    for (entry = 0; entry < 3; entry = entry + 1) begin
      if (rxp_reply_cand_v && rxp_reply_wr_q[entry]) begin
        rxp_reply_q[entry] <= rxp_reply_new_v;
      end
    end
  end

  // Pick the head from the next pointer and entries, so that a flop drives every reply output
  always @* begin
    rxp_reply_head_next = {REPLY_W{1'b0}};
    for (entry = 0; entry < 3; entry = entry + 1) begin
      if (rxp_reply_rd_next[entry]) begin
        rxp_reply_head_next = rxp_reply_head_next |
            ((rxp_reply_cand_v && rxp_reply_wr_q[entry]) ? rxp_reply_new_v : rxp_reply_q[entry]);
      end
    end
  end

  always @(posedge clk) begin
    rxp_reply_head_q <= rxp_reply_head_next;
  end

  assign rxp_sch_rst_valid = rxp_reply_valid_q;
  assign rxp_sch_rst_wait = rxp_reply_wait_q;
  assign {rxp_tx_rst_mac, rxp_tx_rst_ip, rxp_tx_rst_local_port, rxp_tx_rst_remote_port,
          rxp_sch_rst_seq, rxp_sch_rst_ack_en, rxp_sch_rst_ack} = rxp_reply_head_q;

  // Ring pointers; a frame never writes in its own verdict cycle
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
      if (rxp_end_v && !rxp_good_v) begin
        rxp_ring_wr_q <= rxp_ring_valwr_q;
      end else if (rxp_ring_we) begin
        rxp_ring_wr_q <= rxp_ring_wr_q + 1'b1;
      end
      if (vrx_rxp_free_valid) begin
        rxp_ring_rd_q <= rxp_ring_rd_next;
      end
      rxp_ring_free_q <= BK_RING_CAPACITY - rxp_ring_used[BK_RING_WORD_W-1:0];
    end
  end

  // Ring and descriptor FIFO
  wire [BK_RXD_W-1:0] rxp_desc_rd_data;

  bk_rxp_buf u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .rxp_ring_we     (rxp_ring_we),
      .rxp_ring_addr   (rxp_ring_wr_q[BK_RING_WORD_W-1:0]),
      .rxp_ring_data   (rxp_wr_en_s2 ? rxp_wr_data_s2 : rxp_tail_data_s3),
      .vrx_rxp_rd_valid(vrx_rxp_rd_valid),
      .vrx_rxp_rd_addr (vrx_rxp_rd_addr),
      .rxp_vrx_rd_data (rxp_vrx_rd_data),
      .rxp_desc_we     (rxp_end_v && rxp_good_v),
      .rxp_desc_data   (rxp_desc_v),
      .rxp_desc_full   (rxp_desc_full_v),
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
  assign rxp_trx_stamp = rxp_desc_rd_data[BK_RXD_STAMP_LSB+:32];

  // Report each segment queued for a session
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_con_seg_valid <= 1'b0;
      rxp_con_seg_session <= 6'd0;
    end else begin
      rxp_con_seg_valid <= rxp_end_v && rxp_good_v;
      rxp_con_seg_session <= rxp_match_session_q;
    end
  end

  // ARP, passed on at the last beat
  wire rxp_arp_s1 = rxp_valid_s1 && rxp_last_s1 && !rxp_chk_s1[CHK_SILENT] && rxp_chk_s1[CHK_ARP];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_con_arp_valid <= 1'b0;
      rxp_err_arp <= 1'b0;
    end else begin
      rxp_con_arp_valid <= rxp_arp_s1;
      rxp_err_arp <= rxp_arp_s1;
    end
  end

  always @(posedge clk) begin
    if (rxp_arp_s1) begin
      rxp_con_arp_op  <= rxp_arp_op_q[1:0];
      rxp_con_arp_sha <= rxp_arp_sha_q;
      rxp_con_arp_spa <= rxp_arp_spa_q;
      rxp_con_arp_tpa <= rxp_arp_tpa_q;
    end
  end

endmodule
