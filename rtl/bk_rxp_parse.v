// Receive parser, header fields

module bk_rxp_parse (
    input wire clk,
    input wire rst_n,

    // Frames from bk_mac
    input wire        mac_rx_valid,
    input wire [63:0] mac_rx_data,
    input wire        mac_rx_last,
    input wire [ 3:0] mac_rx_bytes,
    input wire [ 3:0] mac_rx_status,
    input wire [47:0] cfg_mac_addr,

    // Input register
    output reg        rxp_valid_s1,
    output reg        rxp_last_s1,
    output reg [10:0] rxp_beat_s1,
    output reg [63:0] rxp_data_s1,
    output reg [63:0] rxp_prev_s1,
    output reg [ 3:0] rxp_bytes_s1,
    output reg [ 3:0] rxp_status_s1,
    output reg        rxp_mac_hit_s1,

    // Ethernet, ARP and IPv4 fields
    output reg        rxp_mac_ours_q,
    output reg        rxp_mac_bcast_q,
    output reg [47:0] rxp_src_mac_q,
    output reg [15:0] rxp_ethertype_q,
    output reg [ 3:0] rxp_ip_ver_q,
    output reg [ 3:0] rxp_ihl_q,
    output reg [15:0] rxp_ip_end_word_q,
    output reg [15:0] rxp_end_word_q,
    output reg        rxp_end_odd_q,
    output reg [13:0] rxp_frame_end_beat_q,
    output reg [ 2:0] rxp_frame_end_byte_q,
    output reg        rxp_totlen_short_q,
    output reg        rxp_frag_q,
    output reg [ 7:0] rxp_proto_q,
    output reg [31:0] rxp_src_ip_q,
    output reg [31:0] rxp_dst_ip_q,
    output reg [15:0] rxp_tcp_len_q,
    output reg        rxp_arp_htype_ok_q,
    output reg        rxp_arp_format_ok_q,
    output reg [15:0] rxp_arp_op_q,
    output reg [47:0] rxp_arp_sha_q,
    output reg [31:0] rxp_arp_spa_q,
    output reg [31:0] rxp_arp_tpa_q,

    // TCP header
    output wire        rxp_tcp_hdr0_s1,
    output wire        rxp_tcp_hdr1_s1,
    output wire [63:0] rxp_tcp_view_s1,
    output wire [11:0] rxp_pay_words_s1,
    output reg  [15:0] rxp_sport_q,
    output reg  [15:0] rxp_dport_q,
    output reg  [31:0] rxp_seq_q,
    output reg  [31:0] rxp_ack_q,
    output reg  [ 3:0] rxp_do_q,
    output reg  [ 7:0] rxp_flags_q,
    output reg  [15:0] rxp_wnd_q,
    output reg  [13:0] rxp_pay_len_q,
    output reg  [11:0] rxp_pay_words_q,
    output reg  [ 4:0] rxp_pay_beat0_q,
    output reg         rxp_pay_shift6_q,
    output reg         rxp_do_seen_q,
    output reg         rxp_pay_en_q,
    output reg         rxp_pay_neg_q,

    // Options
    output reg         rxp_opt_start_s1,
    output reg         rxp_opt_pending_q,
    output reg  [ 4:0] rxp_opt_end_beat_q,
    output wire        rxp_opt_walking,
    output wire [15:0] rxp_opt_mss,
    output wire        rxp_opt_mss_ok,
    output wire [ 3:0] rxp_opt_wscale,
    output wire        rxp_opt_wscale_ok
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_rxp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = 11;
  localparam integer OPT_SLOTS = 7;
  localparam [BEAT_W-1:0] BEAT_MAX = {BEAT_W{1'b1}};
  localparam [47:0] MAC_BROADCAST = 48'hFFFF_FFFF_FFFF;

  function [7:0] beat_byte;
    input [63:0] data;
    input integer index;
    begin
      beat_byte = data[index*8+:8];
    end
  endfunction

  // Input register
  reg rxp_in_frame_q;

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
    end
  end

  // Compare the station address in every cycle, without the valid's enable,
  // to keep the input path short. It is read only with a valid beat in s1.
  always @(posedge clk) begin
    rxp_mac_hit_s1 <= mac_rx_data[47:0] == cfg_mac_addr;
  end

  wire        rxp_beat0_s1 = rxp_valid_s1 && rxp_beat_s1 == 0;
  wire        rxp_beat1_s1 = rxp_valid_s1 && rxp_beat_s1 == 1;
  wire        rxp_beat2_s1 = rxp_valid_s1 && rxp_beat_s1 == 2;
  wire        rxp_beat3_s1 = rxp_valid_s1 && rxp_beat_s1 == 3;
  wire        rxp_beat4_s1 = rxp_valid_s1 && rxp_beat_s1 == 4;
  wire        rxp_beat5_s1 = rxp_valid_s1 && rxp_beat_s1 == 5;

  // Ethernet, ARP and IPv4 fields at fixed offsets
  reg         rxp_ipv4_hdr_q;
  reg  [ 3:0] rxp_tcp_beat0_q;
  reg         rxp_tcp_shift6_q;
  reg  [15:0] rxp_tcp_len_round_q;

  wire [ 6:0] rxp_tcp_start_s1 = 7'd14 + {1'b0, rxp_data_s1[51:48], 2'b00};
  wire [15:0] rxp_totlen_s1 = {beat_byte(rxp_data_s1, 0), beat_byte(rxp_data_s1, 1)};
  wire [15:0] rxp_ip_hdr_len = {10'd0, rxp_ihl_q, 2'b00};

  // Keep the index of the datagram's last byte as a beat and a byte, so the
  // length check on the last beat is a compare
  wire [16:0] rxp_frame_last_s1 = 17'd13 + {1'b0, rxp_totlen_s1};

  always @(posedge clk) begin
    if (rxp_beat0_s1) begin
      rxp_mac_ours_q <= rxp_mac_hit_s1;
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
      rxp_frame_end_beat_q <= rxp_frame_last_s1[16:3];
      rxp_frame_end_byte_q <= rxp_frame_last_s1[2:0];
      rxp_totlen_short_q <= rxp_totlen_s1 < rxp_ip_hdr_len;
      rxp_tcp_len_q <= rxp_totlen_s1 - rxp_ip_hdr_len;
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
      rxp_tcp_len_round_q <= rxp_tcp_len_q + 16'd7;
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
      rxp_arp_tpa_q[31:16] <= {beat_byte(rxp_data_s1, 6), beat_byte(rxp_data_s1, 7)};
    end

    if (rxp_beat5_s1) begin
      rxp_arp_tpa_q[15:0] <= {beat_byte(rxp_data_s1, 0), beat_byte(rxp_data_s1, 1)};
    end
  end

  // TCP header through the realigned view, the two beats shifted so the
  // header starts at byte 0
  reg [6:0] rxp_tcp_start_q;

  assign rxp_tcp_view_s1 = rxp_tcp_shift6_q ? {rxp_data_s1[47:0], rxp_prev_s1[63:48]} :
      {rxp_data_s1[15:0], rxp_prev_s1[63:16]};

  // Only an IPv4 header of at least 20 bytes starts the TCP parse, so its
  // fields are never overwritten before the previous frame's verdict
  assign rxp_tcp_hdr0_s1 = rxp_valid_s1 && rxp_ipv4_hdr_q && rxp_beat_s1 == {7'd0, rxp_tcp_beat0_q};
  assign rxp_tcp_hdr1_s1 = rxp_valid_s1 && rxp_ipv4_hdr_q &&
      rxp_beat_s1 == {7'd0, rxp_tcp_beat0_q} + 1'b1;

  wire [ 3:0] rxp_do_s1 = rxp_tcp_view_s1[39:36];
  wire [ 7:0] rxp_pay_start_s1 = {1'b0, rxp_tcp_start_q} + {2'b00, rxp_do_s1, 2'b00};
  wire [15:0] rxp_pay_len_s1 = rxp_tcp_len_q - {10'd0, rxp_do_s1, 2'b00};

  // Only the word count and the beat of the last option byte are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] rxp_pay_round_s1 = rxp_tcp_len_round_q - {10'd0, rxp_do_s1, 2'b00};
  wire [ 7:0] rxp_opt_last_s1 = rxp_pay_start_s1 - 8'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rxp_pay_words_s1 = rxp_pay_round_s1[14:3];

  reg [5:0] rxp_opt_len_q;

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
      rxp_pay_words_q <= rxp_pay_words_s1;
      rxp_pay_beat0_q <= rxp_pay_start_s1[7:3] + 5'd1;
      rxp_pay_shift6_q <= rxp_pay_start_s1[2];
      rxp_opt_end_beat_q <= rxp_opt_last_s1[7:3];
      rxp_opt_len_q <= {rxp_do_s1, 2'b00} - 6'd20;
    end
  end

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
      rxp_opt_start_s1 <= 1'b0;
    end else begin
      rxp_opt_start_s1 <= mac_rx_valid && rxp_in_frame_q && rxp_opt_due_s1;
    end
  end

  // Frame flags, cleared on the first beat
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
  reg [OPT_SLOTS*64-1:0] rxp_opt_raw_q;
  reg [   OPT_SLOTS-1:0] rxp_opt_slot_q;
  reg [OPT_SLOTS*64-1:0] rxp_opt_raw_d;
  reg [OPT_SLOTS*64-1:0] rxp_opt_raw_next;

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
      .rxp_opt_walking  (rxp_opt_walking),
      .rxp_opt_mss      (rxp_opt_mss),
      .rxp_opt_mss_ok   (rxp_opt_mss_ok),
      .rxp_opt_wscale   (rxp_opt_wscale),
      .rxp_opt_wscale_ok(rxp_opt_wscale_ok)
  );

endmodule
