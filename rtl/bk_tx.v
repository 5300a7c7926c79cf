// Segment builder

module bk_tx (
    input  wire          clk,
    input  wire          rst_n,
    // grants from bk_sch
    input  wire          sch_tx_valid,
    output wire          tx_sch_ready,
    input  wire [   2:0] sch_tx_kind,
    input  wire [   5:0] sch_tx_session,
    input  wire [  31:0] sch_tx_seq,
    input  wire [  13:0] sch_tx_len,
    input  wire [   2:0] sch_tx_ctrl,
    input  wire [  31:0] sch_tx_ctrl_ack,
    input  wire [  47:0] sch_tx_arp_mac,
    input  wire [  31:0] sch_tx_arp_ip,
    input  wire          sch_tx_abort,
    input  wire          sch_tx_lat_valid,
    input  wire          sch_tx_lat_ok,
    input  wire [  13:0] sch_tx_lat_len,
    // fields of a reply RST
    input  wire [  47:0] rxp_tx_rst_mac,
    input  wire [  31:0] rxp_tx_rst_ip,
    input  wire [  15:0] rxp_tx_rst_local_port,
    input  wire [  15:0] rxp_tx_rst_remote_port,
    // frame done
    output wire          tx_sch_done_valid,
    output wire          tx_sch_done_commit,
    output wire [   5:0] tx_sch_done_session,
    output wire [   2:0] tx_sch_done_kind,
    output wire [   2:0] tx_sch_done_ctrl,
    output wire [  31:0] tx_sch_done_seq,
    output wire [  13:0] tx_sch_done_len,
    output wire [  31:0] tx_sch_done_ack,
    output wire [  31:0] tx_sch_done_stamp,
    // segment reads from bk_rtx
    output wire          tx_rtx_seg_valid,
    input  wire          rtx_tx_seg_ready,
    output wire [   5:0] tx_rtx_seg_session,
    output wire [  31:0] tx_rtx_seg_seq,
    output wire [  13:0] tx_rtx_seg_len,
    output wire          tx_rtx_seg_cancel,
    input  wire          rtx_tx_sum_valid,
    input  wire [  15:0] rtx_tx_sum,
    input  wire          rtx_tx_row_valid,
    output wire          tx_rtx_row_ready,
    input  wire [ 255:0] rtx_tx_row_data,
    input  wire [   4:0] rtx_tx_row_skip,
    input  wire          rtx_tx_row_last,
    // staging frames from bk_ing
    input  wire          ing_tx_row_valid,
    output wire          tx_ing_row_ready,
    input  wire [ 255:0] ing_tx_row_data,
    input  wire          ing_tx_row_last,
    input  wire          ing_tx_sum_valid,
    input  wire [  15:0] ing_tx_sum,
    input  wire          ing_tx_vrd_valid,
    input  wire          ing_tx_vrd_admit,
    output wire          tx_idle,
    output wire          tx_sch_rej_valid,
    output wire [   5:0] tx_sch_rej_session,
    // frames to bk_mac
    output wire          tx_mac_valid,
    input  wire          mac_tx_ready,
    output wire [  63:0] tx_mac_data,
    output wire          tx_mac_last,
    output wire [   3:0] tx_mac_bytes,
    output wire          tx_mac_abort,
    // settings
    input  wire [  47:0] cfg_mac_addr,
    input  wire [  31:0] cfg_ip_addr,
    input  wire [   7:0] cfg_ip_tos,
    input  wire [   7:0] cfg_ip_ttl,
    input  wire [2047:0] cfg_ses_remote_ip,
    input  wire [1023:0] cfg_ses_local_port,
    input  wire [1023:0] cfg_ses_remote_port,
    input  wire [ 895:0] cfg_ses_mss_cap,
    input  wire [ 255:0] cfg_ses_rcv_wscale,
    input  wire [2047:0] cfg_ses_rcv_wnd,
    input  wire [3071:0] con_nexthop_mac,
    input  wire [ 255:0] con_rcv_wscale,
    input  wire [2047:0] trx_rcv_nxt,

    // Free-running clock, low word stamps each ack field
    input wire [31:0] time_clock_low
);

  `include "bk_defs.vh"
  `include "bk_tx_defs.vh"

  // Leave reset before taking grants
  reg tx_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_run_q <= 1'b0;
    end else begin
      tx_run_q <= 1'b1;
    end
  end

  // Header slot
  reg                   tx_head_valid;
  reg  [BK_TX_ID_W-1:0] tx_head_id;
  reg  [           2:0] tx_head_beat;
  reg                   tx_head_abort;
  reg  [BK_TX_ID_W-1:0] tx_next_id;
  reg                   tx_head_spec;
  reg                   tx_head_early;
  reg                   tx_head_lat_q;

  wire                  tx_grant = sch_tx_valid && tx_sch_ready;
  wire                  tx_grant_spec = tx_grant && (sch_tx_kind == BK_FR_SPEC);
  wire                  tx_grant_early = tx_grant && (sch_tx_kind == BK_FR_EARLY);
  wire                  tx_abort_req = sch_tx_abort && tx_run_q;
  assign tx_sch_ready = tx_run_q && !tx_head_valid;

  wire [2:0] tx_hdr_kind;
  wire [2:0] tx_hdr_ctrl;
  wire [5:0] tx_hdr_session;
  wire [31:0] tx_hdr_seq;
  wire [13:0] tx_hdr_len;
  wire [31:0] tx_hdr_ack;
  wire [31:0] tx_hdr_stamp;
  wire tx_hdr_has_pay;
  wire tx_hdr_abortable;
  wire [BK_TX_BEAT_IDX_W-1:0] tx_hdr_last_beat;
  wire [3:0] tx_hdr_last_bytes;
  wire [63:0] tx_hdr_beat_data;
  wire [47:0] tx_hdr_pay_lead;
  wire tx_hdr_ip_ok;
  wire tx_hdr_csum_ok;
  wire tx_hdr_psum_valid;
  wire [15:0] tx_psum_in;

  // Payload slot
  wire tx_pay_valid;
  wire tx_emit_pay;
  wire tx_pay_end;
  wire tx_pay_poison;
  wire [63:0] tx_pay_data;
  wire tx_pay_idle;
  wire [2:0] tx_pay_kind;
  wire [2:0] tx_pay_ctrl;
  wire [5:0] tx_pay_session;
  wire [31:0] tx_pay_seq;
  wire [13:0] tx_pay_len;
  wire [31:0] tx_pay_ack;
  wire [31:0] tx_pay_stamp;
  wire [3:0] tx_pay_last_bytes;
  wire [5:0] tx_stg_session_q;
  wire tx_head_read_accept;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire tx_pay_hold;
  wire tx_vrd_wait_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output register
  wire tx_out_commit;
  wire [5:0] tx_out_session;
  wire [2:0] tx_out_kind;
  wire [2:0] tx_out_ctrl;
  wire [31:0] tx_out_seq;
  wire [13:0] tx_out_len;
  wire [31:0] tx_out_ack;
  wire [31:0] tx_out_stamp;

  // Apply an abort to the beat sent in the cycle of the request, which saves a cycle on the
  // retransmission start
  wire tx_head_abort_now = tx_head_abort || (tx_abort_req && tx_hdr_abortable);

  // Take the latched length of an early frame that is still live
  wire tx_lat_take = sch_tx_lat_valid && tx_head_valid && tx_head_early && !tx_head_lat_q &&
      !tx_head_abort_now;
  wire tx_lat_set = tx_lat_take && sch_tx_lat_ok;
  wire tx_lat_kill = tx_lat_take && !sch_tx_lat_ok;
  wire tx_vrd_kill = ing_tx_vrd_valid && !ing_tx_vrd_admit;

  // Count from the acceptance of the header frame's read to its beat 1
  localparam [3:0] BEAT1_WAIT = BK_TX_BEAT1_WAIT[3:0];
  reg [3:0] tx_head_wait_q;
  wire tx_head_rtx = tx_hdr_has_pay && !tx_head_spec;
  wire tx_head_go = (tx_head_wait_q == BEAT1_WAIT);

  bk_tx_hdr u_hdr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tx_hdr_load           (tx_grant),
      .tx_hdr_latch          (tx_lat_set),
      .tx_hdr_latch_len      (sch_tx_lat_len),
      .sch_tx_kind           (sch_tx_kind),
      .sch_tx_session        (sch_tx_session),
      .sch_tx_seq            (sch_tx_seq),
      .sch_tx_len            (sch_tx_len),
      .sch_tx_ctrl           (sch_tx_ctrl),
      .sch_tx_ctrl_ack       (sch_tx_ctrl_ack),
      .sch_tx_arp_mac        (sch_tx_arp_mac),
      .sch_tx_arp_ip         (sch_tx_arp_ip),
      .rxp_tx_rst_mac        (rxp_tx_rst_mac),
      .rxp_tx_rst_ip         (rxp_tx_rst_ip),
      .rxp_tx_rst_local_port (rxp_tx_rst_local_port),
      .rxp_tx_rst_remote_port(rxp_tx_rst_remote_port),
      .cfg_mac_addr          (cfg_mac_addr),
      .cfg_ip_addr           (cfg_ip_addr),
      .cfg_ip_tos            (cfg_ip_tos),
      .cfg_ip_ttl            (cfg_ip_ttl),
      .cfg_ses_remote_ip     (cfg_ses_remote_ip),
      .cfg_ses_local_port    (cfg_ses_local_port),
      .cfg_ses_remote_port   (cfg_ses_remote_port),
      .cfg_ses_mss_cap       (cfg_ses_mss_cap),
      .cfg_ses_rcv_wscale    (cfg_ses_rcv_wscale),
      .cfg_ses_rcv_wnd       (cfg_ses_rcv_wnd),
      .con_nexthop_mac       (con_nexthop_mac),
      .con_rcv_wscale        (con_rcv_wscale),
      .trx_rcv_nxt           (trx_rcv_nxt),
      .tx_hdr_psum_valid     (tx_hdr_psum_valid),
      .tx_hdr_psum           (tx_psum_in),
      .tx_hdr_beat_idx       (tx_head_beat),
      .tx_hdr_beat_data      (tx_hdr_beat_data),
      .tx_hdr_pay_lead       (tx_hdr_pay_lead),
      .tx_hdr_ip_ok          (tx_hdr_ip_ok),
      .tx_hdr_csum_ok        (tx_hdr_csum_ok),
      .tx_hdr_kind           (tx_hdr_kind),
      .tx_hdr_ctrl           (tx_hdr_ctrl),
      .tx_hdr_session        (tx_hdr_session),
      .tx_hdr_seq            (tx_hdr_seq),
      .tx_hdr_len            (tx_hdr_len),
      .tx_hdr_ack            (tx_hdr_ack),
      .tx_hdr_stamp          (tx_hdr_stamp),
      .tx_time_low           (time_clock_low),
      .tx_hdr_has_pay        (tx_hdr_has_pay),
      .tx_hdr_abortable      (tx_hdr_abortable),
      .tx_hdr_last_beat      (tx_hdr_last_beat),
      .tx_hdr_last_bytes     (tx_hdr_last_bytes)
  );

  // Emit from the header slot once the payload slot is empty
  reg tx_head_ok;
  reg tx_head_poison;
  always @(*) begin
    tx_head_ok = 1'b0;
    tx_head_poison = 1'b0;
    if (tx_head_valid && !tx_pay_valid) begin
      if (tx_head_abort_now) begin
        tx_head_ok = (tx_head_beat != 3'd0);
        tx_head_poison = 1'b1;
      end else if (tx_head_rtx && (tx_head_beat != 3'd0) && !tx_head_go) begin
        // Hold beat 1 of a frame read from bk_rtx until its read has been accepted for
        // BK_TX_BEAT1_WAIT cycles, so that beat 6 follows within what bk_mac's FIFO covers.
        // bk_mac does not start a frame on one beat, so beat 0 waits in its FIFO meanwhile.
        tx_head_ok = 1'b0;
      end else if (tx_head_beat <= 3'd2) begin
        tx_head_ok = 1'b1;
      end else if (tx_head_beat <= 3'd5) begin
        tx_head_ok = tx_hdr_ip_ok;
      end else begin
        tx_head_ok = !tx_hdr_has_pay && tx_hdr_csum_ok;
      end
    end
  end
  wire tx_head_end = tx_head_poison || (!tx_hdr_has_pay && ({{(BK_TX_BEAT_IDX_W-3){1'b0}},
      tx_head_beat} == tx_hdr_last_beat));
  // An aborted frame that never started leaves no beat, so its done waits for the previous
  // frame's last beat to be taken to keep dones in grant order.
  wire tx_head_drop = tx_head_valid && tx_head_abort_now && (tx_head_beat == 3'd0) && !tx_pay_valid
      && !tx_mac_valid;

  wire tx_out_free = !tx_mac_valid || mac_tx_ready;

  // Send beat 0 of a staging frame from the grant itself
  wire tx_beat0_now = (tx_grant_spec || tx_grant_early) && tx_out_free && !tx_pay_valid;
  wire [47:0] tx_beat0_dst = con_nexthop_mac[48*sch_tx_session+:48];
  wire tx_emit_head = tx_out_free && tx_head_ok;
  wire tx_head_retire = (tx_emit_head && tx_head_end) || tx_head_drop;

  // Hand a frame read from bk_rtx over with its beat 5, a staging frame after it
  wire tx_head_handover = tx_head_valid && !tx_head_abort_now && !tx_pay_valid && tx_hdr_has_pay
      && tx_hdr_csum_ok && ((tx_head_beat == 3'd6) || (tx_head_rtx && (tx_head_beat == 3'd5) &&
      tx_emit_head));

  // Header slot control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_head_valid <= 1'b0;
      tx_head_spec <= 1'b0;
      tx_head_early <= 1'b0;
      tx_head_lat_q <= 1'b0;
      tx_head_id <= {BK_TX_ID_W{1'b0}};
      tx_head_beat <= 3'd0;
      tx_head_abort <= 1'b0;
      tx_next_id <= {BK_TX_ID_W{1'b0}};
    end else begin
      if (tx_grant) begin
        tx_head_spec <= sch_tx_kind == BK_FR_SPEC;
        tx_head_early <= sch_tx_kind == BK_FR_EARLY;
        tx_head_lat_q <= 1'b0;
        tx_head_valid <= 1'b1;
        tx_head_id <= tx_next_id;
        tx_head_beat <= tx_beat0_now ? 3'd1 : 3'd0;
        tx_head_abort <= 1'b0;
        tx_next_id <= tx_next_id + 1'b1;
      end else if (tx_head_retire || tx_head_handover) begin
        tx_head_valid <= 1'b0;
        tx_head_abort <= 1'b0;
      end else begin
        if (tx_emit_head) begin
          tx_head_beat <= tx_head_beat + 3'd1;
        end
        if ((tx_abort_req && tx_head_valid && tx_hdr_abortable) ||
            (tx_vrd_kill && tx_head_valid && tx_head_spec) || tx_lat_kill) begin
          tx_head_abort <= 1'b1;
        end
        if (tx_lat_set) begin
          tx_head_lat_q <= 1'b1;
        end
      end
    end
  end

  // Start the count when bk_rtx accepts the header frame's read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_head_wait_q <= 4'd0;
    end else if (tx_grant) begin
      tx_head_wait_q <= 4'd0;
    end else if (tx_head_read_accept) begin
      tx_head_wait_q <= 4'd1;
    end else if ((tx_head_wait_q != 4'd0) && !tx_head_go) begin
      tx_head_wait_q <= tx_head_wait_q + 4'd1;
    end
  end

  bk_tx_pay u_pay (
      .clk                (clk),
      .rst_n              (rst_n),
      .tx_grant           (tx_grant),
      .tx_grant_spec      (tx_grant_spec),
      .sch_tx_kind        (sch_tx_kind),
      .sch_tx_session     (sch_tx_session),
      .sch_tx_seq         (sch_tx_seq),
      .sch_tx_len         (sch_tx_len),
      .sch_tx_lat_len     (sch_tx_lat_len),
      .tx_lat_set         (tx_lat_set),
      .tx_abort_req       (tx_abort_req),
      .tx_next_id         (tx_next_id),
      .tx_head_valid      (tx_head_valid),
      .tx_head_id         (tx_head_id),
      .tx_head_abort      (tx_head_abort),
      .tx_head_abort_now  (tx_head_abort_now),
      .tx_head_spec       (tx_head_spec),
      .tx_head_early      (tx_head_early),
      .tx_head_lat_q      (tx_head_lat_q),
      .tx_head_handover   (tx_head_handover),
      .tx_hdr_kind        (tx_hdr_kind),
      .tx_hdr_ctrl        (tx_hdr_ctrl),
      .tx_hdr_session     (tx_hdr_session),
      .tx_hdr_seq         (tx_hdr_seq),
      .tx_hdr_len         (tx_hdr_len),
      .tx_hdr_ack         (tx_hdr_ack),
      .tx_hdr_stamp       (tx_hdr_stamp),
      .tx_hdr_has_pay     (tx_hdr_has_pay),
      .tx_hdr_abortable   (tx_hdr_abortable),
      .tx_hdr_last_beat   (tx_hdr_last_beat),
      .tx_hdr_last_bytes  (tx_hdr_last_bytes),
      .tx_hdr_pay_lead    (tx_hdr_pay_lead),
      .tx_hdr_psum_valid  (tx_hdr_psum_valid),
      .tx_hdr_psum        (tx_psum_in),
      .tx_head_read_accept(tx_head_read_accept),
      .tx_rtx_seg_valid   (tx_rtx_seg_valid),
      .rtx_tx_seg_ready   (rtx_tx_seg_ready),
      .tx_rtx_seg_session (tx_rtx_seg_session),
      .tx_rtx_seg_seq     (tx_rtx_seg_seq),
      .tx_rtx_seg_len     (tx_rtx_seg_len),
      .tx_rtx_seg_cancel  (tx_rtx_seg_cancel),
      .rtx_tx_sum_valid   (rtx_tx_sum_valid),
      .rtx_tx_sum         (rtx_tx_sum),
      .rtx_tx_row_valid   (rtx_tx_row_valid),
      .tx_rtx_row_ready   (tx_rtx_row_ready),
      .rtx_tx_row_data    (rtx_tx_row_data),
      .rtx_tx_row_skip    (rtx_tx_row_skip),
      .rtx_tx_row_last    (rtx_tx_row_last),
      .ing_tx_row_valid   (ing_tx_row_valid),
      .tx_ing_row_ready   (tx_ing_row_ready),
      .ing_tx_row_data    (ing_tx_row_data),
      .ing_tx_row_last    (ing_tx_row_last),
      .ing_tx_sum_valid   (ing_tx_sum_valid),
      .ing_tx_sum         (ing_tx_sum),
      .ing_tx_vrd_valid   (ing_tx_vrd_valid),
      .ing_tx_vrd_admit   (ing_tx_vrd_admit),
      .tx_vrd_wait_q      (tx_vrd_wait_q),
      .tx_stg_session_q   (tx_stg_session_q),
      .tx_out_free        (tx_out_free),
      .tx_pay_valid       (tx_pay_valid),
      .tx_emit_pay        (tx_emit_pay),
      .tx_pay_hold        (tx_pay_hold),
      .tx_pay_end         (tx_pay_end),
      .tx_pay_poison      (tx_pay_poison),
      .tx_pay_data        (tx_pay_data),
      .tx_pay_idle        (tx_pay_idle),
      .tx_pay_kind        (tx_pay_kind),
      .tx_pay_ctrl        (tx_pay_ctrl),
      .tx_pay_session     (tx_pay_session),
      .tx_pay_seq         (tx_pay_seq),
      .tx_pay_len         (tx_pay_len),
      .tx_pay_ack         (tx_pay_ack),
      .tx_pay_stamp       (tx_pay_stamp),
      .tx_pay_last_bytes  (tx_pay_last_bytes)
  );

  bk_tx_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .tx_emit_pay      (tx_emit_pay),
      .tx_pay_data      (tx_pay_data),
      .tx_pay_end       (tx_pay_end),
      .tx_pay_poison    (tx_pay_poison),
      .tx_pay_last_bytes(tx_pay_last_bytes),
      .tx_pay_session   (tx_pay_session),
      .tx_pay_kind      (tx_pay_kind),
      .tx_pay_ctrl      (tx_pay_ctrl),
      .tx_pay_seq       (tx_pay_seq),
      .tx_pay_len       (tx_pay_len),
      .tx_pay_ack       (tx_pay_ack),
      .tx_pay_stamp     (tx_pay_stamp),
      .tx_beat0_now     (tx_beat0_now),
      .tx_beat0_data    ({cfg_mac_addr[15:0], tx_beat0_dst}),
      .tx_emit_head     (tx_emit_head),
      .tx_hdr_beat_data (tx_hdr_beat_data),
      .tx_head_end      (tx_head_end),
      .tx_head_poison   (tx_head_poison),
      .tx_hdr_last_bytes(tx_hdr_last_bytes),
      .tx_hdr_session   (tx_hdr_session),
      .tx_hdr_kind      (tx_hdr_kind),
      .tx_hdr_ctrl      (tx_hdr_ctrl),
      .tx_hdr_seq       (tx_hdr_seq),
      .tx_hdr_len       (tx_hdr_len),
      .tx_hdr_ack       (tx_hdr_ack),
      .tx_hdr_stamp     (tx_hdr_stamp),
      .tx_mac_valid     (tx_mac_valid),
      .mac_tx_ready     (mac_tx_ready),
      .tx_mac_data      (tx_mac_data),
      .tx_mac_last      (tx_mac_last),
      .tx_mac_bytes     (tx_mac_bytes),
      .tx_mac_abort     (tx_mac_abort),
      .tx_out_commit    (tx_out_commit),
      .tx_out_session   (tx_out_session),
      .tx_out_kind      (tx_out_kind),
      .tx_out_ctrl      (tx_out_ctrl),
      .tx_out_seq       (tx_out_seq),
      .tx_out_len       (tx_out_len),
      .tx_out_ack       (tx_out_ack),
      .tx_out_stamp     (tx_out_stamp)
  );

  bk_tx_done u_done (
      .clk                (clk),
      .rst_n              (rst_n),
      .tx_mac_valid       (tx_mac_valid),
      .mac_tx_ready       (mac_tx_ready),
      .tx_mac_last        (tx_mac_last),
      .tx_out_commit      (tx_out_commit),
      .tx_out_session     (tx_out_session),
      .tx_out_kind        (tx_out_kind),
      .tx_out_ctrl        (tx_out_ctrl),
      .tx_out_seq         (tx_out_seq),
      .tx_out_len         (tx_out_len),
      .tx_out_ack         (tx_out_ack),
      .tx_out_stamp       (tx_out_stamp),
      .tx_head_drop       (tx_head_drop),
      .tx_hdr_session     (tx_hdr_session),
      .tx_hdr_kind        (tx_hdr_kind),
      .tx_hdr_ctrl        (tx_hdr_ctrl),
      .tx_hdr_seq         (tx_hdr_seq),
      .tx_hdr_len         (tx_hdr_len),
      .tx_hdr_ack         (tx_hdr_ack),
      .tx_hdr_stamp       (tx_hdr_stamp),
      .ing_tx_vrd_valid   (ing_tx_vrd_valid),
      .ing_tx_vrd_admit   (ing_tx_vrd_admit),
      .tx_stg_session_q   (tx_stg_session_q),
      .tx_sch_done_valid  (tx_sch_done_valid),
      .tx_sch_done_commit (tx_sch_done_commit),
      .tx_sch_done_session(tx_sch_done_session),
      .tx_sch_done_kind   (tx_sch_done_kind),
      .tx_sch_done_ctrl   (tx_sch_done_ctrl),
      .tx_sch_done_seq    (tx_sch_done_seq),
      .tx_sch_done_len    (tx_sch_done_len),
      .tx_sch_done_ack    (tx_sch_done_ack),
      .tx_sch_done_stamp  (tx_sch_done_stamp),
      .tx_sch_rej_valid   (tx_sch_rej_valid),
      .tx_sch_rej_session (tx_sch_rej_session)
  );

  assign tx_idle = tx_run_q && !tx_head_valid && !tx_mac_valid && tx_pay_idle;

endmodule
