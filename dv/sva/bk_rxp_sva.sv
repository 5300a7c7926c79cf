// Receive parser bound checker

module bk_rxp_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        mac_rx_valid,
    input wire        mac_rx_last,
    input wire [ 3:0] mac_rx_bytes,
    input wire        rxp_trx_valid,
    input wire        trx_rxp_ready,
    input wire [ 5:0] rxp_trx_session,
    input wire [31:0] rxp_trx_seq,
    input wire [31:0] rxp_trx_ack,
    input wire [13:0] rxp_trx_len,
    input wire [14:0] rxp_trx_ptr,
    input wire        vrx_rxp_free_valid,
    input wire [14:0] vrx_rxp_free_ptr,
    input wire        rxp_err_ip_checksum,
    input wire        rxp_err_tcp_checksum,
    input wire        rxp_err_unmatched,
    input wire        rxp_err_fragment,
    input wire        rxp_err_malformed,
    input wire        rxp_err_ring_full,
    input wire        rxp_sch_rst_valid,
    input wire        sch_rxp_rst_ready,
    input wire        sch_rxp_rst_done,
    input wire        sch_rxp_rst_commit,
    input wire [31:0] rxp_sch_rst_seq,
    input wire        rxp_sch_rst_ack_en,
    input wire [31:0] rxp_sch_rst_ack,
    input wire [47:0] rxp_tx_rst_mac,
    input wire [31:0] rxp_tx_rst_ip,
    input wire [15:0] rxp_tx_rst_local_port,
    input wire [15:0] rxp_tx_rst_remote_port,
    // Internal
    input wire        rxp_ring_we,
    input wire [12:0] rxp_ring_wr_q,
    input wire [12:0] rxp_ring_valwr_q,
    input wire [12:0] rxp_ring_rd_q,
    input wire        rxp_wr_en_s2,
    input wire        rxp_tail_en_s3,
    input wire        rxp_end_v,
    input wire        rxp_good_v,
    input wire        rxp_desc_full_v,
    input wire        rxp_reply_take_v,
    input wire [ 1:0] rxp_reply_count_q,
    input wire        rxp_reply_granted_q,
    input wire        rxp_reply_sent_q,
    input wire        rxp_reply_pop,
    input wire        mac_rxp_mark_taken,
    input wire        mac_rxp_mark_lost,
    input wire        rxp_valid_s1,
    input wire        rxp_opt_start_s1,
    input wire        rxp_opt_pending_q,
    input wire [10:0] rxp_beat_s1,
    input wire [ 4:0] rxp_opt_end_beat_q
);

  `include "bk_defs.vh"
  `include "bk_rxp_defs.vh"

  wire [12:0] ring_used = rxp_ring_wr_q - rxp_ring_rd_q;
  wire [12:0] ring_valid = rxp_ring_valwr_q - rxp_ring_rd_q;
  wire [11:0] free_word = vrx_rxp_free_ptr[14:3];

  // Input beats follow the contract
  a_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_rx_valid && mac_rx_last |-> mac_rx_bytes >= 4'd1 && mac_rx_bytes <= 4'd8);

  // The ring never overflows and the validated pointer stays behind the write pointer
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= BK_RING_CAPACITY);
  a_ring_validated :
  assert property (@(posedge clk) disable iff (!rst_n) ring_valid <= ring_used);

  // The descriptor FIFO is never written when full
  a_desc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_end_v && rxp_good_v |-> !rxp_desc_full_v);

  // Nothing becomes visible except through a good verdict
  a_ring_validate_only_good :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_ring_valwr_q != $past(
      rxp_ring_valwr_q
  ) |-> $past(
      rxp_end_v && rxp_good_v
  ));

  // A verdict never meets a payload write, so a rollback loses no later frame
  a_verdict_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(rxp_end_v && rxp_ring_we));
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(rxp_wr_en_s2 && rxp_tail_en_s3));

  // Frees stay inside validated data
  a_free_validated :
  assert property (@(posedge clk) disable iff (!rst_n)
      vrx_rxp_free_valid |-> 13'(free_word - rxp_ring_rd_q[11:0]) % 13'd4096 <= ring_valid);

  // One error pulse a cycle
  a_one_error :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        rxp_err_ip_checksum,
        rxp_err_tcp_checksum,
        rxp_err_unmatched,
        rxp_err_fragment,
        rxp_err_malformed,
        rxp_err_ring_full
      }
  ));

  // Descriptor handshake holds until taken
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_trx_valid && !trx_rxp_ready |=> rxp_trx_valid && $stable(
      rxp_trx_session
  ) && $stable(
      rxp_trx_seq
  ) && $stable(
      rxp_trx_ack
  ) && $stable(
      rxp_trx_len
  ) && $stable(
      rxp_trx_ptr
  ));
  a_desc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_trx_valid |-> rxp_trx_ptr[2:0] == 3'd0);

  // A reply holds its fields until granted, is taken only for an unmatched segment, and is
  // done only after its grant
  a_reply_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_sch_rst_valid && !sch_rxp_rst_ready |=> rxp_sch_rst_valid && $stable(
      rxp_sch_rst_seq
  ) && $stable(
      rxp_sch_rst_ack_en
  ) && $stable(
      rxp_sch_rst_ack
  ) && $stable(
      rxp_tx_rst_mac
  ) && $stable(
      rxp_tx_rst_ip
  ) && $stable(
      rxp_tx_rst_local_port
  ) && $stable(
      rxp_tx_rst_remote_port
  ));
  a_reply_unmatched :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_reply_take_v |=> rxp_err_unmatched);
  a_reply_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_reply_take_v |-> rxp_reply_count_q != 2'd2 || rxp_reply_pop);
  a_reply_mark_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_rxp_mark_taken || mac_rxp_mark_lost |-> rxp_reply_granted_q || rxp_reply_sent_q);
  a_reply_sent_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_reply_sent_q |-> !rxp_reply_granted_q && rxp_reply_count_q != 2'd0);
  a_reply_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) sch_rxp_rst_done |-> rxp_reply_granted_q);
  a_reply_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sch_rxp_rst_ready |-> rxp_sch_rst_valid);
  a_reply_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_sch_rst_valid |-> (rxp_sch_rst_ack_en ? rxp_sch_rst_seq == 32'd0 : rxp_sch_rst_ack == 32'd0) &&
      !rxp_tx_rst_mac[0] && rxp_tx_rst_ip[31:28] != 4'hE && rxp_tx_rst_ip != 32'hFFFF_FFFF &&
      rxp_tx_rst_ip != 32'd0);

  // The option walk starts from a flag registered a cycle ahead, exactly on the valid beat of
  // the last option byte while the walk is pending
  a_opt_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_opt_start_s1 |-> rxp_valid_s1);
  a_opt_start_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_opt_start_s1 == (rxp_opt_pending_q && rxp_beat_s1 == {6'd0, rxp_opt_end_beat_q}));

  c_reply_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      rxp_err_unmatched && $past(rxp_reply_count_q == 2'd2 && !rxp_reply_take_v));
  c_reply_take_at_done :
  cover property (@(posedge clk) disable iff (!rst_n) rxp_reply_take_v && rxp_reply_count_q == 2'd2);
  c_reply_second :
  cover property (@(posedge clk) disable iff (!rst_n) rxp_reply_take_v && rxp_reply_count_q == 2'd1);
  c_reply_lost :
  cover property (@(posedge clk) disable iff (!rst_n) rxp_reply_sent_q && mac_rxp_mark_lost);
  c_reply_taken_early :
  cover property (@(posedge clk) disable iff (!rst_n) rxp_reply_granted_q && mac_rxp_mark_taken);
  c_reply_again :
  cover property (@(posedge clk) disable iff (!rst_n) sch_rxp_rst_done && !sch_rxp_rst_commit);
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) rxp_err_ring_full);
  c_rollback_with_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      rxp_end_v && !rxp_good_v && rxp_ring_wr_q != rxp_ring_valwr_q);
  c_desc_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) rxp_trx_valid && !trx_rxp_ready);

endmodule

bind bk_rxp bk_rxp_sva u_bk_rxp_sva (.*);
