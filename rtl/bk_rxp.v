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

    // Settings and session states
    input wire [     47:0] cfg_mac_addr,
    input wire [     31:0] cfg_ip_addr,
    input wire [64*32-1:0] cfg_ses_remote_ip,
    input wire [64*16-1:0] cfg_ses_local_port,
    input wire [64*16-1:0] cfg_ses_remote_port,
    input wire [ 64*4-1:0] con_state,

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
    input  wire [14:0] vrx_rxp_free_ptr,
    /* verilator lint_on UNUSEDSIGNAL */

    // ARP to bk_con
    output wire        rxp_con_arp_valid,
    output wire [ 1:0] rxp_con_arp_op,
    output wire [47:0] rxp_con_arp_sha,
    output wire [31:0] rxp_con_arp_spa,
    output wire [31:0] rxp_con_arp_tpa,

    // RST for a segment of no session
    output wire        rxp_sch_rst_valid,
    input  wire        sch_rxp_rst_ready,
    input  wire        sch_rxp_rst_done,
    input  wire        sch_rxp_rst_commit,
    output wire [31:0] rxp_sch_rst_seq,
    output wire        rxp_sch_rst_ack_en,
    output wire [31:0] rxp_sch_rst_ack,
    output wire [47:0] rxp_tx_rst_mac,
    output wire [31:0] rxp_tx_rst_ip,
    output wire [15:0] rxp_tx_rst_local_port,
    output wire [15:0] rxp_tx_rst_remote_port,

    // Error pulses
    output wire rxp_err_ip_checksum,
    output wire rxp_err_tcp_checksum,
    output wire rxp_err_unmatched,
    output wire rxp_err_fragment,
    output wire rxp_err_malformed,
    output wire rxp_err_ring_full,
    output wire rxp_err_arp
);

  // Wires between the stages. Some of them only reach the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        rxp_valid_s1;
  wire        rxp_last_s1;
  wire [10:0] rxp_beat_s1;
  wire [63:0] rxp_data_s1;
  wire [63:0] rxp_prev_s1;
  wire [ 3:0] rxp_bytes_s1;
  wire [ 3:0] rxp_status_s1;
  wire        rxp_mac_hit_s1;
  wire        rxp_mac_ours_q;
  wire        rxp_mac_bcast_q;
  wire [47:0] rxp_src_mac_q;
  wire [15:0] rxp_ethertype_q;
  wire [ 3:0] rxp_ip_ver_q;
  wire [ 3:0] rxp_ihl_q;
  wire [15:0] rxp_ip_end_word_q;
  wire [15:0] rxp_end_word_q;
  wire        rxp_end_odd_q;
  wire [13:0] rxp_frame_end_beat_q;
  wire [ 2:0] rxp_frame_end_byte_q;
  wire        rxp_totlen_short_q;
  wire        rxp_frag_q;
  wire [ 7:0] rxp_proto_q;
  wire [31:0] rxp_src_ip_q;
  wire [31:0] rxp_dst_ip_q;
  wire [15:0] rxp_tcp_len_q;
  wire        rxp_arp_htype_ok_q;
  wire        rxp_arp_format_ok_q;
  wire [15:0] rxp_arp_op_q;
  wire [47:0] rxp_arp_sha_q;
  wire [31:0] rxp_arp_spa_q;
  wire [31:0] rxp_arp_tpa_q;
  wire        rxp_tcp_hdr0_s1;
  wire        rxp_tcp_hdr1_s1;
  wire [63:0] rxp_tcp_view_s1;
  wire [11:0] rxp_pay_words_s1;
  wire [15:0] rxp_sport_q;
  wire [15:0] rxp_dport_q;
  wire [31:0] rxp_seq_q;
  wire [31:0] rxp_ack_q;
  wire [ 3:0] rxp_do_q;
  wire [ 7:0] rxp_flags_q;
  wire [15:0] rxp_wnd_q;
  wire [13:0] rxp_pay_len_q;
  wire [11:0] rxp_pay_words_q;
  wire [ 4:0] rxp_pay_beat0_q;
  wire        rxp_pay_shift6_q;
  wire        rxp_do_seen_q;
  wire        rxp_pay_en_q;
  wire        rxp_pay_neg_q;
  wire        rxp_opt_start_s1;
  wire        rxp_opt_pending_q;
  wire [ 4:0] rxp_opt_end_beat_q;
  wire        rxp_opt_walking;
  wire [15:0] rxp_opt_mss;
  wire        rxp_opt_mss_ok;
  wire [ 3:0] rxp_opt_wscale;
  wire        rxp_opt_wscale_ok;
  wire        rxp_end_v;
  wire        rxp_good_v;
  wire        rxp_bad_unmatched_v;
  wire        rxp_match_hit;
  wire [ 5:0] rxp_match_session;
  wire        rxp_ring_full_q;
  wire        rxp_full_hit_s1;
  wire        rxp_ring_alloc_s1;
  wire        rxp_ring_we;
  wire [12:0] rxp_ring_wr_q;
  wire [12:0] rxp_ring_valwr_q;
  wire [12:0] rxp_ring_rd_q;
  wire        rxp_wr_en_s2;
  wire        rxp_tail_en_s3;
  wire        rxp_syn_wait_v;
  wire        rxp_hold_q;
  wire        rxp_desc_we;
  wire        rxp_desc_full_q;
  wire        rxp_reply_cand_v;
  wire        rxp_reply_take_v;
  wire [ 1:0] rxp_reply_count_q;
  wire        rxp_reply_granted_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Input register and header fields
  bk_rxp_parse u_parse (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mac_rx_valid        (mac_rx_valid),
      .mac_rx_data         (mac_rx_data),
      .mac_rx_last         (mac_rx_last),
      .mac_rx_bytes        (mac_rx_bytes),
      .mac_rx_status       (mac_rx_status),
      .cfg_mac_addr        (cfg_mac_addr),
      .rxp_valid_s1        (rxp_valid_s1),
      .rxp_last_s1         (rxp_last_s1),
      .rxp_beat_s1         (rxp_beat_s1),
      .rxp_data_s1         (rxp_data_s1),
      .rxp_prev_s1         (rxp_prev_s1),
      .rxp_bytes_s1        (rxp_bytes_s1),
      .rxp_status_s1       (rxp_status_s1),
      .rxp_mac_hit_s1      (rxp_mac_hit_s1),
      .rxp_mac_ours_q      (rxp_mac_ours_q),
      .rxp_mac_bcast_q     (rxp_mac_bcast_q),
      .rxp_src_mac_q       (rxp_src_mac_q),
      .rxp_ethertype_q     (rxp_ethertype_q),
      .rxp_ip_ver_q        (rxp_ip_ver_q),
      .rxp_ihl_q           (rxp_ihl_q),
      .rxp_ip_end_word_q   (rxp_ip_end_word_q),
      .rxp_end_word_q      (rxp_end_word_q),
      .rxp_end_odd_q       (rxp_end_odd_q),
      .rxp_frame_end_beat_q(rxp_frame_end_beat_q),
      .rxp_frame_end_byte_q(rxp_frame_end_byte_q),
      .rxp_totlen_short_q  (rxp_totlen_short_q),
      .rxp_frag_q          (rxp_frag_q),
      .rxp_proto_q         (rxp_proto_q),
      .rxp_src_ip_q        (rxp_src_ip_q),
      .rxp_dst_ip_q        (rxp_dst_ip_q),
      .rxp_tcp_len_q       (rxp_tcp_len_q),
      .rxp_arp_htype_ok_q  (rxp_arp_htype_ok_q),
      .rxp_arp_format_ok_q (rxp_arp_format_ok_q),
      .rxp_arp_op_q        (rxp_arp_op_q),
      .rxp_arp_sha_q       (rxp_arp_sha_q),
      .rxp_arp_spa_q       (rxp_arp_spa_q),
      .rxp_arp_tpa_q       (rxp_arp_tpa_q),
      .rxp_tcp_hdr0_s1     (rxp_tcp_hdr0_s1),
      .rxp_tcp_hdr1_s1     (rxp_tcp_hdr1_s1),
      .rxp_tcp_view_s1     (rxp_tcp_view_s1),
      .rxp_pay_words_s1    (rxp_pay_words_s1),
      .rxp_sport_q         (rxp_sport_q),
      .rxp_dport_q         (rxp_dport_q),
      .rxp_seq_q           (rxp_seq_q),
      .rxp_ack_q           (rxp_ack_q),
      .rxp_do_q            (rxp_do_q),
      .rxp_flags_q         (rxp_flags_q),
      .rxp_wnd_q           (rxp_wnd_q),
      .rxp_pay_len_q       (rxp_pay_len_q),
      .rxp_pay_words_q     (rxp_pay_words_q),
      .rxp_pay_beat0_q     (rxp_pay_beat0_q),
      .rxp_pay_shift6_q    (rxp_pay_shift6_q),
      .rxp_do_seen_q       (rxp_do_seen_q),
      .rxp_pay_en_q        (rxp_pay_en_q),
      .rxp_pay_neg_q       (rxp_pay_neg_q),
      .rxp_opt_start_s1    (rxp_opt_start_s1),
      .rxp_opt_pending_q   (rxp_opt_pending_q),
      .rxp_opt_end_beat_q  (rxp_opt_end_beat_q),
      .rxp_opt_walking     (rxp_opt_walking),
      .rxp_opt_mss         (rxp_opt_mss),
      .rxp_opt_mss_ok      (rxp_opt_mss_ok),
      .rxp_opt_wscale      (rxp_opt_wscale),
      .rxp_opt_wscale_ok   (rxp_opt_wscale_ok)
  );

  // Frame checks, checksums and the verdict
  bk_rxp_chk u_chk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rxp_valid_s1        (rxp_valid_s1),
      .rxp_last_s1         (rxp_last_s1),
      .rxp_beat_s1         (rxp_beat_s1),
      .rxp_data_s1         (rxp_data_s1),
      .rxp_bytes_s1        (rxp_bytes_s1),
      .rxp_status_s1       (rxp_status_s1),
      .rxp_mac_hit_s1      (rxp_mac_hit_s1),
      .rxp_mac_ours_q      (rxp_mac_ours_q),
      .rxp_mac_bcast_q     (rxp_mac_bcast_q),
      .rxp_ethertype_q     (rxp_ethertype_q),
      .rxp_ip_ver_q        (rxp_ip_ver_q),
      .rxp_ihl_q           (rxp_ihl_q),
      .rxp_ip_end_word_q   (rxp_ip_end_word_q),
      .rxp_end_word_q      (rxp_end_word_q),
      .rxp_end_odd_q       (rxp_end_odd_q),
      .rxp_frame_end_beat_q(rxp_frame_end_beat_q),
      .rxp_frame_end_byte_q(rxp_frame_end_byte_q),
      .rxp_totlen_short_q  (rxp_totlen_short_q),
      .rxp_frag_q          (rxp_frag_q),
      .rxp_proto_q         (rxp_proto_q),
      .rxp_dst_ip_q        (rxp_dst_ip_q),
      .rxp_tcp_len_q       (rxp_tcp_len_q),
      .rxp_arp_htype_ok_q  (rxp_arp_htype_ok_q),
      .rxp_arp_format_ok_q (rxp_arp_format_ok_q),
      .rxp_arp_op_q        (rxp_arp_op_q),
      .rxp_arp_sha_q       (rxp_arp_sha_q),
      .rxp_arp_spa_q       (rxp_arp_spa_q),
      .rxp_arp_tpa_q       (rxp_arp_tpa_q),
      .rxp_do_q            (rxp_do_q),
      .rxp_do_seen_q       (rxp_do_seen_q),
      .rxp_pay_neg_q       (rxp_pay_neg_q),
      .cfg_ip_addr         (cfg_ip_addr),
      .rxp_match_hit       (rxp_match_hit),
      .rxp_ring_full_q     (rxp_ring_full_q),
      .rxp_full_hit_s1     (rxp_full_hit_s1),
      .rxp_desc_full_q     (rxp_desc_full_q),
      .rxp_end_v           (rxp_end_v),
      .rxp_good_v          (rxp_good_v),
      .rxp_bad_unmatched_v (rxp_bad_unmatched_v),
      .rxp_con_arp_valid   (rxp_con_arp_valid),
      .rxp_con_arp_op      (rxp_con_arp_op),
      .rxp_con_arp_sha     (rxp_con_arp_sha),
      .rxp_con_arp_spa     (rxp_con_arp_spa),
      .rxp_con_arp_tpa     (rxp_con_arp_tpa),
      .rxp_err_ip_checksum (rxp_err_ip_checksum),
      .rxp_err_tcp_checksum(rxp_err_tcp_checksum),
      .rxp_err_unmatched   (rxp_err_unmatched),
      .rxp_err_fragment    (rxp_err_fragment),
      .rxp_err_malformed   (rxp_err_malformed),
      .rxp_err_ring_full   (rxp_err_ring_full),
      .rxp_err_arp         (rxp_err_arp)
  );

  // 4-tuple match
  bk_rxp_match u_match (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_ses_remote_ip  (cfg_ses_remote_ip),
      .cfg_ses_local_port (cfg_ses_local_port),
      .cfg_ses_remote_port(cfg_ses_remote_port),
      .con_state          (con_state),
      .rxp_tcp_hdr0_s1    (rxp_tcp_hdr0_s1),
      .rxp_src_ip_q       (rxp_src_ip_q),
      .rxp_sport_q        (rxp_sport_q),
      .rxp_dport_q        (rxp_dport_q),
      .rxp_match_hit      (rxp_match_hit),
      .rxp_match_session  (rxp_match_session)
  );

  // Payload ring and descriptor write
  bk_rxp_ring u_ring (
      .clk               (clk),
      .rst_n             (rst_n),
      .rxp_valid_s1      (rxp_valid_s1),
      .rxp_last_s1       (rxp_last_s1),
      .rxp_beat_s1       (rxp_beat_s1),
      .rxp_data_s1       (rxp_data_s1),
      .rxp_prev_s1       (rxp_prev_s1),
      .rxp_tcp_hdr1_s1   (rxp_tcp_hdr1_s1),
      .rxp_pay_words_s1  (rxp_pay_words_s1),
      .rxp_pay_words_q   (rxp_pay_words_q),
      .rxp_pay_beat0_q   (rxp_pay_beat0_q),
      .rxp_pay_shift6_q  (rxp_pay_shift6_q),
      .rxp_pay_en_q      (rxp_pay_en_q),
      .rxp_seq_q         (rxp_seq_q),
      .rxp_ack_q         (rxp_ack_q),
      .rxp_flags_q       (rxp_flags_q),
      .rxp_wnd_q         (rxp_wnd_q),
      .rxp_pay_len_q     (rxp_pay_len_q),
      .rxp_match_session (rxp_match_session),
      .rxp_opt_pending_q (rxp_opt_pending_q),
      .rxp_opt_start_s1  (rxp_opt_start_s1),
      .rxp_opt_walking   (rxp_opt_walking),
      .rxp_opt_mss       (rxp_opt_mss),
      .rxp_opt_mss_ok    (rxp_opt_mss_ok),
      .rxp_opt_wscale    (rxp_opt_wscale),
      .rxp_opt_wscale_ok (rxp_opt_wscale_ok),
      .rxp_end_v         (rxp_end_v),
      .rxp_good_v        (rxp_good_v),
      .rxp_ring_full_q   (rxp_ring_full_q),
      .rxp_full_hit_s1   (rxp_full_hit_s1),
      .rxp_ring_alloc_s1 (rxp_ring_alloc_s1),
      .rxp_ring_we       (rxp_ring_we),
      .rxp_ring_wr_q     (rxp_ring_wr_q),
      .rxp_ring_valwr_q  (rxp_ring_valwr_q),
      .rxp_ring_rd_q     (rxp_ring_rd_q),
      .rxp_wr_en_s2      (rxp_wr_en_s2),
      .rxp_tail_en_s3    (rxp_tail_en_s3),
      .rxp_syn_wait_v    (rxp_syn_wait_v),
      .rxp_hold_q        (rxp_hold_q),
      .rxp_desc_we       (rxp_desc_we),
      .rxp_desc_full_q   (rxp_desc_full_q),
      .rxp_trx_valid     (rxp_trx_valid),
      .trx_rxp_ready     (trx_rxp_ready),
      .rxp_trx_session   (rxp_trx_session),
      .rxp_trx_seq       (rxp_trx_seq),
      .rxp_trx_ack       (rxp_trx_ack),
      .rxp_trx_flags     (rxp_trx_flags),
      .rxp_trx_wnd       (rxp_trx_wnd),
      .rxp_trx_len       (rxp_trx_len),
      .rxp_trx_ptr       (rxp_trx_ptr),
      .rxp_trx_mss       (rxp_trx_mss),
      .rxp_trx_mss_ok    (rxp_trx_mss_ok),
      .rxp_trx_wscale    (rxp_trx_wscale),
      .rxp_trx_wscale_ok (rxp_trx_wscale_ok),
      .vrx_rxp_rd_valid  (vrx_rxp_rd_valid),
      .vrx_rxp_rd_addr   (vrx_rxp_rd_addr),
      .rxp_vrx_rd_data   (rxp_vrx_rd_data),
      .vrx_rxp_free_valid(vrx_rxp_free_valid),
      .vrx_rxp_free_ptr  (vrx_rxp_free_ptr)
  );

  // RST for a segment of no session
  bk_rxp_rst u_rst (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_tcp_hdr0_s1       (rxp_tcp_hdr0_s1),
      .rxp_src_mac_q         (rxp_src_mac_q),
      .rxp_src_ip_q          (rxp_src_ip_q),
      .rxp_sport_q           (rxp_sport_q),
      .rxp_dport_q           (rxp_dport_q),
      .rxp_seq_q             (rxp_seq_q),
      .rxp_ack_q             (rxp_ack_q),
      .rxp_flags_q           (rxp_flags_q),
      .rxp_pay_len_q         (rxp_pay_len_q),
      .rxp_bad_unmatched_v   (rxp_bad_unmatched_v),
      .rxp_reply_cand_v      (rxp_reply_cand_v),
      .rxp_reply_take_v      (rxp_reply_take_v),
      .rxp_reply_count_q     (rxp_reply_count_q),
      .rxp_reply_granted_q   (rxp_reply_granted_q),
      .rxp_sch_rst_valid     (rxp_sch_rst_valid),
      .sch_rxp_rst_ready     (sch_rxp_rst_ready),
      .sch_rxp_rst_done      (sch_rxp_rst_done),
      .sch_rxp_rst_commit    (sch_rxp_rst_commit),
      .rxp_sch_rst_seq       (rxp_sch_rst_seq),
      .rxp_sch_rst_ack_en    (rxp_sch_rst_ack_en),
      .rxp_sch_rst_ack       (rxp_sch_rst_ack),
      .rxp_tx_rst_mac        (rxp_tx_rst_mac),
      .rxp_tx_rst_ip         (rxp_tx_rst_ip),
      .rxp_tx_rst_local_port (rxp_tx_rst_local_port),
      .rxp_tx_rst_remote_port(rxp_tx_rst_remote_port)
  );

endmodule
