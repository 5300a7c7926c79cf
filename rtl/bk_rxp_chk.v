// Receive checks and verdict

module bk_rxp_chk (
    input wire clk,
    input wire rst_n,

    // Input register and fields from the parser
    input wire        rxp_valid_s1,
    input wire        rxp_last_s1,
    input wire [10:0] rxp_beat_s1,
    input wire [63:0] rxp_data_s1,
    input wire [ 3:0] rxp_bytes_s1,
    input wire [ 3:0] rxp_status_s1,
    input wire        rxp_mac_hit_s1,
    input wire        rxp_mac_ours_q,
    input wire        rxp_mac_bcast_q,
    input wire [15:0] rxp_ethertype_q,
    input wire [ 3:0] rxp_ip_ver_q,
    input wire [ 3:0] rxp_ihl_q,
    input wire [15:0] rxp_ip_end_word_q,
    input wire [15:0] rxp_end_word_q,
    input wire        rxp_end_odd_q,
    input wire [13:0] rxp_frame_end_beat_q,
    input wire [ 2:0] rxp_frame_end_byte_q,
    input wire        rxp_totlen_short_q,
    input wire        rxp_frag_q,
    input wire [ 7:0] rxp_proto_q,
    input wire [31:0] rxp_dst_ip_q,
    input wire [15:0] rxp_tcp_len_q,
    input wire        rxp_arp_htype_ok_q,
    input wire        rxp_arp_format_ok_q,
    input wire [15:0] rxp_arp_op_q,
    input wire [47:0] rxp_arp_sha_q,
    input wire [31:0] rxp_arp_spa_q,
    input wire [31:0] rxp_arp_tpa_q,
    input wire [ 3:0] rxp_do_q,
    input wire        rxp_do_seen_q,
    input wire        rxp_pay_neg_q,
    input wire [31:0] cfg_ip_addr,

    // Match, ring and descriptor room
    input wire rxp_match_hit,
    input wire rxp_ring_full_q,
    input wire rxp_full_hit_s1,
    input wire rxp_desc_full_q,

    // Verdict
    output reg  rxp_end_v,
    output wire rxp_good_v,
    output wire rxp_bad_unmatched_v,

    // ARP to bk_con
    output reg        rxp_con_arp_valid,
    output reg [ 1:0] rxp_con_arp_op,
    output reg [47:0] rxp_con_arp_sha,
    output reg [31:0] rxp_con_arp_spa,
    output reg [31:0] rxp_con_arp_tpa,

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

  localparam integer WORD_IDX_W = 16;
  localparam [15:0] ONES = 16'hFFFF;

  function [7:0] beat_byte;
    input [63:0] data;
    input integer index;
    begin
      beat_byte = data[index*8+:8];
    end
  endfunction

  // Add three words modulo 65,535 in carry-save form. The carry out of bit 15
  // is worth one, so it goes round into bit 0.
  function [31:0] csa;
    input [15:0] a;
    input [15:0] b;
    input [15:0] c;
    reg [15:0] carry;
    begin
      carry = (a & b) | (a & c) | (b & c);
      csa   = {carry[14:0], carry[15], a ^ b ^ c};
    end
  endfunction

  // Reduce the accumulator pair and four words to a pair
  function [31:0] csa_beat;
    input [31:0] acc;
    input [63:0] words;
    reg [31:0] left;
    reg [31:0] right;
    reg [31:0] mid;
    begin
      left = csa(acc[15:0], acc[31:16], words[15:0]);
      right = csa(words[31:16], words[47:32], words[63:48]);
      mid = csa(left[15:0], left[31:16], right[15:0]);
      csa_beat = csa(mid[15:0], mid[31:16], right[31:16]);
    end
  endfunction

  // Mask each 16-bit word of the beat into the sums it belongs to
  reg     [          63:0] rxp_ipw_s1;
  reg     [          63:0] rxp_tcpw_s1;
  reg     [WORD_IDX_W-1:0] rxp_word_index;
  reg     [          15:0] rxp_word;
  integer                  w;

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
        rxp_tcpw_s1[w*16+:16] = rxp_tcp_len_q;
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

  // Accumulate both sums beat by beat, restarting on the first beat
  reg [31:0] rxp_ip_acc_q;
  reg [31:0] rxp_tcp_acc_q;

  always @(posedge clk) begin
    if (rxp_valid_s1) begin
      rxp_ip_acc_q  <= csa_beat(rxp_beat_s1 == 0 ? 32'd0 : rxp_ip_acc_q, rxp_ipw_s1);
      rxp_tcp_acc_q <= csa_beat(rxp_beat_s1 == 0 ? 32'd0 : rxp_tcp_acc_q, rxp_tcpw_s1);
    end
  end

  // The sum is negative zero when the halves add to 0xFFFF or 0x1FFFE
  wire rxp_ip_ok_v = (rxp_ip_acc_q[15:0] ^ rxp_ip_acc_q[31:16]) == ONES ||
      (rxp_ip_acc_q[15:0] & rxp_ip_acc_q[31:16]) == ONES;
  wire rxp_tcp_ok_v = (rxp_tcp_acc_q[15:0] ^ rxp_tcp_acc_q[31:16]) == ONES ||
      (rxp_tcp_acc_q[15:0] & rxp_tcp_acc_q[31:16]) == ONES;

  // Frame checks on the last beat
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

  // A one-beat frame is checked against its own destination, not the last frame's
  wire rxp_eth_ours_s1 = (rxp_beat_s1 == 0) ? rxp_mac_hit_s1 : rxp_mac_ours_q;
  wire rxp_is_ipv4_s1 = rxp_beat_s1 >= 1 && rxp_ethertype_q == BK_ETH_IPV4;
  wire rxp_is_arp_s1 = rxp_beat_s1 >= 1 && rxp_ethertype_q == BK_ETH_ARP;

  // ARP needs 42 bytes, which ends in beat 5 with 2 bytes
  wire rxp_arp_len_ok_s1 = rxp_beat_s1 > 5 || (rxp_beat_s1 == 5 && rxp_bytes_s1 >= 4'd2);
  wire rxp_arp_good_s1 = rxp_arp_len_ok_s1 && rxp_arp_htype_ok_q && rxp_arp_format_ok_q &&
      (rxp_arp_op_q == 16'd1 || rxp_arp_op_q == 16'd2);
  wire rxp_len_ok_s1 = {3'd0, rxp_beat_s1} > rxp_frame_end_beat_q ||
      ({3'd0, rxp_beat_s1} == rxp_frame_end_beat_q && rxp_bytes_s1 > {1'b0, rxp_frame_end_byte_q});
  reg [CHK_W-1:0] rxp_chk_s1;

  always @* begin
    rxp_chk_s1 = {CHK_W{1'b0}};
    rxp_chk_s1[CHK_SILENT] = rxp_status_s1 != 4'd0 ||
        !(rxp_eth_ours_s1 || (rxp_mac_bcast_q && rxp_is_arp_s1));
    rxp_chk_s1[CHK_ARP] = rxp_is_arp_s1 && rxp_arp_good_s1;
    rxp_chk_s1[CHK_MALFORMED] = !rxp_is_ipv4_s1 && !(rxp_is_arp_s1 && rxp_arp_good_s1);
    rxp_chk_s1[CHK_IPV4] = rxp_is_ipv4_s1;
    rxp_chk_s1[CHK_IP_HDR_BAD] = rxp_beat_s1 < 4 || rxp_ip_ver_q != 4'd4 || rxp_ihl_q < 4'd5 ||
        !rxp_len_ok_s1 || rxp_totlen_short_q;
    rxp_chk_s1[CHK_FRAGMENT] = rxp_frag_q;
    rxp_chk_s1[CHK_PROTO_BAD] = rxp_proto_q != BK_IP_PROTO_TCP;
    rxp_chk_s1[CHK_DST_BAD] = rxp_dst_ip_q != cfg_ip_addr;
    rxp_chk_s1[CHK_TCP_BAD] = !rxp_do_seen_q || rxp_do_q < 4'd5 || rxp_pay_neg_q;
    rxp_chk_s1[CHK_RING_FULL] = rxp_ring_full_q || rxp_full_hit_s1;
  end

  reg [CHK_W-1:0] rxp_chk_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_end_v <= 1'b0;
    end else begin
      rxp_end_v <= rxp_valid_s1 && rxp_last_s1;
    end
  end

  always @(posedge clk) begin
    rxp_chk_v <= rxp_chk_s1;
  end

  // Verdict, two cycles after the last beat is taken
  wire rxp_ipv4_v = rxp_end_v && !rxp_chk_v[CHK_SILENT] && rxp_chk_v[CHK_IPV4];
  wire rxp_bad_malformed_v = rxp_end_v && !rxp_chk_v[CHK_SILENT] &&
      (rxp_chk_v[CHK_MALFORMED] || (rxp_chk_v[CHK_IPV4] && rxp_chk_v[CHK_IP_HDR_BAD]));
  wire rxp_ip_pass_v = rxp_ipv4_v && !rxp_chk_v[CHK_IP_HDR_BAD];
  wire rxp_bad_ip_cks_v = rxp_ip_pass_v && !rxp_ip_ok_v;
  wire rxp_frag_pass_v = rxp_ip_pass_v && rxp_ip_ok_v;
  wire rxp_bad_fragment_v = rxp_frag_pass_v && rxp_chk_v[CHK_FRAGMENT];
  wire rxp_proto_pass_v = rxp_frag_pass_v && !rxp_chk_v[CHK_FRAGMENT];
  wire rxp_bad_proto_v = rxp_proto_pass_v && rxp_chk_v[CHK_PROTO_BAD];
  wire rxp_dst_pass_v = rxp_proto_pass_v && !rxp_chk_v[CHK_PROTO_BAD];
  wire rxp_bad_dst_v = rxp_dst_pass_v && rxp_chk_v[CHK_DST_BAD];
  wire rxp_tcp_pass_v = rxp_dst_pass_v && !rxp_chk_v[CHK_DST_BAD];
  wire rxp_bad_tcp_hdr_v = rxp_tcp_pass_v && rxp_chk_v[CHK_TCP_BAD];
  wire rxp_cks_pass_v = rxp_tcp_pass_v && !rxp_chk_v[CHK_TCP_BAD];
  wire rxp_bad_tcp_cks_v = rxp_cks_pass_v && !rxp_tcp_ok_v;
  wire rxp_match_pass_v = rxp_cks_pass_v && rxp_tcp_ok_v;
  wire rxp_room_pass_v = rxp_match_pass_v && rxp_match_hit;
  wire rxp_bad_full_v = rxp_room_pass_v && (rxp_chk_v[CHK_RING_FULL] || rxp_desc_full_q);

  assign rxp_bad_unmatched_v = rxp_match_pass_v && !rxp_match_hit;
  assign rxp_good_v = rxp_room_pass_v && !rxp_chk_v[CHK_RING_FULL] && !rxp_desc_full_q;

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
