// Staging drain into the partitions

module bk_ing_drain (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] ing_vp,
    input  wire         ing_byp_valid,
    input  wire [ 29:0] ing_byp_meta,
    output wire [  7:0] ing_rp,
    output wire         ing_drn_rd_en,
    input  wire         ing_drn_hold,
    output reg          ing_drn_rej_room,
    output wire [  6:0] ing_drn_rd_addr,
    input  wire [255:0] ing_drn_row,
    input  wire [ 29:0] ing_drn_meta,
    input  wire [ 63:0] ing_drn_arrival,
    input  wire [ 63:0] con_gen,
    input  wire         con_init_valid,
    input  wire [  5:0] con_init_session,
    input  wire [383:0] cfg_ses_part_base,
    input  wire [447:0] cfg_ses_part_size,
    output wire         ing_rtx_wr_valid,
    input  wire         rtx_ing_wr_ready,
    output wire [  5:0] ing_rtx_wr_session,
    output wire [ 12:0] ing_rtx_wr_row,
    output wire [ 12:0] ing_rtx_wr_next_row,
    output wire [  1:0] ing_rtx_wr_lane,
    output wire [  2:0] ing_rtx_wr_words,
    output wire [255:0] ing_rtx_wr_data,
    output wire         ing_bat_valid,
    output wire [  5:0] ing_bat_session,
    output wire         ing_bat_flush,
    output wire [  8:0] ing_bat_len,
    output wire [ 63:0] ing_bat_arrival_ns,
    output wire         ing_vrx_rej_valid,
    input  wire         vrx_ing_rej_ready,
    output wire [ 13:0] ing_vrx_rej_user,
    output wire [ 63:0] ing_vrx_rej_coid,
    output wire [  3:0] ing_vrx_rej_reason,
    output wire [  5:0] ing_vrx_rej_session,
    output wire [  7:0] ing_vrx_rej_type,
    output wire         ing_vrx_rej_session_msg,
    output wire         ing_cnt_valid,
    output wire [  5:0] ing_cnt_session,
    output wire [  3:0] ing_cnt_id,
    output wire [ 13:0] ing_cnt_amount,
    output wire         ing_err_in_malformed,
    output wire         ing_err_in_user_disabled,
    output wire         ing_err_in_session_down,
    output reg          ing_done_valid,
    output reg  [  5:0] ing_done_session
);

  // verilator lint_off UNUSEDPARAM
  // Shared include files hold more names than one unit uses
  `include "bk_defs.vh"
  `include "bk_msg.vh"
  `include "bk_ing_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer REJ_W = 1 + 14 + 64 + 4 + 6 + 8;

  integer i;

  // Hold each output flop inverted, so that the flop's inverted output
  // drives the port without an inverter behind it
  reg [  5:0] ing_rtx_wr_session_n;
  reg [ 12:0] ing_rtx_wr_row_n;
  reg [ 12:0] ing_rtx_wr_next_row_n;
  reg [  1:0] ing_rtx_wr_lane_n;
  reg [  2:0] ing_rtx_wr_words_n;
  reg [255:0] ing_rtx_wr_data_n;
  reg ing_bat_valid_n;
  reg [  5:0] ing_bat_session_n;
  reg ing_bat_flush_n;
  reg [  8:0] ing_bat_len_n;
  reg [ 63:0] ing_bat_arrival_ns_n;
  reg ing_cnt_valid_n;
  reg [  5:0] ing_cnt_session_n;
  reg [  3:0] ing_cnt_id_n;
  reg ing_err_in_malformed_n;
  reg ing_err_in_user_disabled_n;
  reg ing_err_in_session_down_n;

  // Hand off from the output stage
  reg ing_v_p3;
  reg ing_wr_p3;
  reg ing_rej_p3;
  reg [BK_ING_REJ_PTR_W:0] ing_rq_cnt_q;
  wire ing_done_p3 = ing_v_p3 & (!ing_wr_p3 | rtx_ing_wr_ready) &
      (!ing_rej_p3 | (ing_rq_cnt_q < BK_ING_REJ_DEPTH[BK_ING_REJ_PTR_W:0]));
  wire ing_adv = !ing_v_p3 | ing_done_p3;

  // Read the next row with a verdict. When caught up, read the row whose verdict arrives
  // now and take its record from the pipeline, since the record RAM is written this cycle.
  // A staging-frame read takes the data port first.
  reg [BK_ING_PTR_W-1:0] ing_rp_q;
  wire ing_caught = ing_rp_q == ing_vp;
  wire ing_rd = ing_adv & !ing_drn_hold & (!ing_caught | ing_byp_valid);
  wire ing_rd_byp = ing_rd & ing_caught;

  assign ing_rp          = ing_rp_q;
  assign ing_drn_rd_en   = ing_rd;
  assign ing_drn_rd_addr = ing_rp_q[BK_ING_ROW_W-1:0];

  // Decode the RAM outputs, a row starts a message when no rows remain
  reg                      ing_v_p1;
  reg                      ing_byp_p1;

  // Copy the data row out of the RAM while stage 1 waits. A staging-frame read may
  // then take the shared data port at once, so its rows never wait for the drain.
  reg                      ing_kept_q;
  reg  [  BK_STREAM_W-1:0] ing_keep_q;
  wire [  BK_STREAM_W-1:0] ing_row_p1 = ing_kept_q ? ing_keep_q : ing_drn_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_kept_q <= 1'b0;
      ing_keep_q <= {BK_STREAM_W{1'b0}};
    end else begin
      ing_kept_q <= ing_v_p1 & !ing_adv;
      if (!ing_kept_q) begin
        ing_keep_q <= ing_drn_row;
      end
    end
  end

  reg  [BK_ING_META_W-1:0] ing_bmeta_q;
  wire [BK_ING_META_W-1:0] ing_meta_in = ing_byp_p1 ? ing_bmeta_q : ing_drn_meta;
  reg  [BK_ING_BEAT_W-1:0] ing_rem_q;
  reg  [BK_ING_META_W-1:0] ing_meta_q;
  reg  [             63:0] ing_arr_q;
  wire                     ing_start_p1 = ing_rem_q == {BK_ING_BEAT_W{1'b0}};
  wire [BK_ING_META_W-1:0] ing_meta_p1 = ing_start_p1 ? ing_meta_in : ing_meta_q;
  wire [             63:0] ing_arr_p1 = ing_start_p1 ? ing_drn_arrival : ing_arr_q;
  wire [BK_ING_BEAT_W-1:0] ing_rows_p1 = ing_meta_p1[BK_ING_META_ROWS+:BK_ING_BEAT_W];
  wire [BK_ING_BEAT_W-1:0] ing_rem_p1 = (ing_start_p1 ? ing_rows_p1 : ing_rem_q) - 1'b1;

  // Register stage 2
  reg                      ing_v_p2;
  reg                      ing_start_p2;
  reg                      ing_last_p2;
  reg  [BK_ING_META_W-1:0] ing_meta_p2;
  reg  [             63:0] ing_arr_p2;
  reg  [  BK_STREAM_W-1:0] ing_row_p2;
  reg                      ing_stale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rp_q     <= {BK_ING_PTR_W{1'b0}};
      ing_v_p1     <= 1'b0;
      ing_byp_p1   <= 1'b0;
      ing_bmeta_q  <= {BK_ING_META_W{1'b0}};
      ing_rem_q    <= {BK_ING_BEAT_W{1'b0}};
      ing_meta_q   <= {BK_ING_META_W{1'b0}};
      ing_arr_q    <= 64'd0;
      ing_v_p2     <= 1'b0;
      ing_start_p2 <= 1'b0;
      ing_last_p2  <= 1'b0;
      ing_meta_p2  <= {BK_ING_META_W{1'b0}};
      ing_arr_p2   <= 64'd0;
      ing_row_p2   <= {BK_STREAM_W{1'b0}};
    end else if (ing_adv) begin
      ing_rp_q <= ing_rp_q + {{(BK_ING_PTR_W - 1) {1'b0}}, ing_rd};
      ing_v_p1 <= ing_rd;
      ing_byp_p1 <= ing_rd_byp;
      ing_bmeta_q <= ing_byp_meta;
      if (ing_v_p1) begin
        ing_rem_q  <= ing_rem_p1;
        ing_meta_q <= ing_meta_p1;
        ing_arr_q  <= ing_arr_p1;
      end
      ing_v_p2     <= ing_v_p1;
      ing_start_p2 <= ing_start_p1;
      ing_last_p2  <= ing_rem_p1 == {BK_ING_BEAT_W{1'b0}};
      ing_meta_p2  <= ing_meta_p1;
      ing_arr_p2   <= ing_arr_p1;
      ing_row_p2   <= ing_row_p1;
    end
  end

  // Check the generation again before writing
  wire ing_admit_m = ing_meta_p2[BK_ING_META_ADMIT];
  wire [3:0] ing_rsn_m = ing_meta_p2[BK_ING_META_REASON+:4];
  wire [1:0] ing_kind_m = ing_meta_p2[BK_ING_META_KIND+:2];
  wire [5:0] ing_ses_m = ing_meta_p2[BK_ING_META_SES+:6];
  wire ing_hasses_m = ing_meta_p2[BK_ING_META_HASSES];
  wire ing_gen_m = ing_meta_p2[BK_ING_META_GEN];
  wire [8:0] ing_len_m = ing_meta_p2[BK_ING_META_LEN+:9];
  wire ing_hdr_m = ing_meta_p2[BK_ING_META_HDR];
  wire ing_flush_m = ing_kind_m == BK_IN_FLUSH;

  wire ing_final_m = ing_meta_p2[BK_ING_META_FINAL];
  wire ing_stale_p2 = ing_start_p2 ? (ing_admit_m & !ing_flush_m & !ing_final_m &
      (ing_gen_m != con_gen[ing_ses_m])) : ing_stale_q;
  wire ing_admit_p2 = ing_admit_m & !ing_stale_p2;
  wire [3:0] ing_rsn_p2 = ing_stale_p2 ? BK_RSN_SESSION_CLOSED : ing_rsn_m;
  wire ing_wr_p2 = ing_admit_p2 & !ing_flush_m;

  // Advance the write offset for an admitted row before the generation check, to keep
  // con_gen off the offset path. A row that fails the check belongs to a closed session,
  // which writes nothing more until its init clears the offset, and a staging-frame
  // message, written after a close, is never behind another message of its session.
  wire ing_woff_move_p2 = ing_admit_m & !ing_flush_m;
  wire ing_rej_p2 = !ing_admit_p2 & ing_start_p2;

  // Place the row at the session's write offset
  reg [BK_ING_WOFF_W-1:0] ing_woff_q[0:BK_SESSIONS-1];
  reg  [BK_ING_WOFF_W-1:0] ing_woff_p2;
  reg  [BK_PART_BASE_W-1:0] ing_base_p2;
  reg  [BK_PART_SIZE_W-1:0] ing_size_p2;
  wire [5:0] ing_unit_p2 = ing_base_p2 + ing_woff_p2[17:12];
  wire [6:0] ing_unit1_p2 = {1'b0, ing_woff_p2[17:12]} + 7'd1;
  wire [BK_RTX_ROW_W-1:0] ing_row_abs_p2 = {ing_unit_p2, ing_woff_p2[11:5]};
  wire [          BK_RTX_ROW_W-1:0] ing_next_p2 = (&ing_woff_p2[11:5]) ?
      ((ing_unit1_p2 == ing_size_p2) ? {ing_base_p2, 7'd0} : {ing_unit_p2 + 6'd1, 7'd0}) :
      ing_row_abs_p2 + 1'b1;
  wire [                  2:0] ing_words_p2 = (ing_last_p2 & (ing_len_m[4:3] != 2'd0)) ?
      {1'b0, ing_len_m[4:3]} : 3'd4;
  wire [BK_ING_WOFF_W-1:0] ing_wsum_p2 = ing_woff_p2 + {13'd0, ing_words_p2, 3'd0};
  wire [     BK_ING_WOFF_W-1:0] ing_wnext_p2 = (ing_wsum_p2[18:12] == ing_size_p2) ?
      {7'd0, ing_wsum_p2[11:0]} : ing_wsum_p2;

  // Select the session's offset and partition as the row enters stage 2, so that
  // the offset update starts from a register. The offset written by the row ahead
  // and the clear of an init are forwarded, which keeps ing_woff_p2 equal to the
  // stored offset of the stage 2 session in every cycle.
  wire [5:0] ing_ses_p1 = ing_meta_p1[BK_ING_META_SES+:6];
  wire ing_wfwd_p1 = ing_v_p2 & ing_woff_move_p2 & (ing_ses_m == ing_ses_p1);
  wire ing_init_p1 = con_init_valid & (con_init_session == ing_ses_p1);
  wire ing_init_p2 = con_init_valid & (con_init_session == ing_ses_m);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_woff_p2 <= {BK_ING_WOFF_W{1'b0}};
      ing_base_p2 <= {BK_PART_BASE_W{1'b0}};
      ing_size_p2 <= {BK_PART_SIZE_W{1'b0}};
    end else if (ing_adv) begin
      ing_woff_p2 <= ing_init_p1 ? {BK_ING_WOFF_W{1'b0}} :
                     ing_wfwd_p1 ? ing_wnext_p2 : ing_woff_q[ing_ses_p1];
      ing_base_p2 <= cfg_ses_part_base[ing_ses_p1*BK_PART_BASE_W+:BK_PART_BASE_W];
      ing_size_p2 <= cfg_ses_part_size[ing_ses_p1*BK_PART_SIZE_W+:BK_PART_SIZE_W];
    end else if (ing_init_p2) begin
      ing_woff_p2 <= {BK_ING_WOFF_W{1'b0}};
    end
  end

  // Take reject fields from the header row
  wire [63:0] ing_coid_p2 = ing_hdr_m ? ing_row_p2[BK_MSG_COID_LSB+:64] : 64'd0;
  wire ing_smsg_p2 = (ing_kind_m == BK_IN_SESSION_MSG) | ing_flush_m;
  wire [REJ_W-1:0] ing_rej_rec_p2 = {
    ing_smsg_p2,
    (ing_smsg_p2 | !ing_hdr_m) ? 14'd0 : ing_row_p2[BK_MSG_USER_LSB+:14],
    ing_coid_p2,
    ing_rsn_p2,
    ing_hasses_m ? ing_ses_m : 6'd0,
    ing_hdr_m ? ing_row_p2[BK_MSG_TYPE_LSB+:8] : 8'd0
  };

  // Register stage 3
  reg ing_start_p3;
  reg ing_last_p3;
  reg ing_admit_p3;
  reg ing_flush_p3;
  reg ing_hasses_p3;
  reg [3:0] ing_rsn_p3;
  reg [8:0] ing_len_p3;
  reg [63:0] ing_arr_p3;
  reg [REJ_W-1:0] ing_rej_rec_p3;

  // Register the write valid from stage 3's next state, so that it leaves a flop
  reg ing_rtx_valid_q_n;
  wire ing_rtx_valid_q = ~ing_rtx_valid_q_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rtx_valid_q_n <= ~(1'b0);
    end else begin
      ing_rtx_valid_q_n <= ~(ing_adv ? (ing_v_p2 & ing_wr_p2) : (ing_v_p3 & ing_wr_p3));
    end
  end

  assign ing_rtx_wr_valid = ing_rtx_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_stale_q         <= 1'b0;
      ing_v_p3            <= 1'b0;
      ing_wr_p3           <= 1'b0;
      ing_rej_p3          <= 1'b0;
      ing_start_p3        <= 1'b0;
      ing_last_p3         <= 1'b0;
      ing_admit_p3        <= 1'b0;
      ing_flush_p3        <= 1'b0;
      ing_hasses_p3       <= 1'b0;
      ing_rsn_p3          <= 4'd0;
      ing_len_p3          <= 9'd0;
      ing_arr_p3          <= 64'd0;
      ing_rej_rec_p3      <= {REJ_W{1'b0}};
      ing_rtx_wr_session_n  <= ~(6'd0);
      ing_rtx_wr_row_n      <= ~({BK_RTX_ROW_W{1'b0}});
      ing_rtx_wr_next_row_n <= ~({BK_RTX_ROW_W{1'b0}});
      ing_rtx_wr_lane_n     <= ~(2'd0);
      ing_rtx_wr_words_n    <= ~(3'd0);
      ing_rtx_wr_data_n     <= ~({BK_STREAM_W{1'b0}});
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        ing_woff_q[i] <= {BK_ING_WOFF_W{1'b0}};
      end
    end else begin
      if (ing_adv) begin
        ing_v_p3 <= ing_v_p2;
        if (ing_v_p2) begin
          if (ing_start_p2) begin
            ing_stale_q <= ing_stale_p2;
          end
          ing_wr_p3           <= ing_wr_p2;
          ing_rej_p3          <= ing_rej_p2;
          ing_start_p3        <= ing_start_p2;
          ing_last_p3         <= ing_last_p2;
          ing_admit_p3        <= ing_admit_p2;
          ing_flush_p3        <= ing_flush_m;
          ing_hasses_p3       <= ing_hasses_m;
          ing_rsn_p3          <= ing_rsn_p2;
          ing_len_p3          <= ing_len_m;
          ing_arr_p3          <= ing_arr_p2;
          ing_rej_rec_p3      <= ing_rej_rec_p2;
          ing_rtx_wr_session_n  <= ~(ing_ses_m);
          ing_rtx_wr_row_n      <= ~(ing_row_abs_p2);
          ing_rtx_wr_next_row_n <= ~(ing_next_p2);
          ing_rtx_wr_lane_n     <= ~(ing_woff_p2[4:3]);
          ing_rtx_wr_words_n    <= ~(ing_words_p2);
          ing_rtx_wr_data_n     <= ~(ing_row_p2);
          if (ing_woff_move_p2) begin
            ing_woff_q[ing_ses_m] <= ing_wnext_p2;
          end
        end
      end
      if (con_init_valid) begin
        ing_woff_q[con_init_session] <= {BK_ING_WOFF_W{1'b0}};
      end
    end
  end

  // Report a message when its last row leaves
  wire ing_end_p3 = ing_done_p3 & ing_last_p3;

  assign ing_cnt_amount     = 14'd1;

  // Register the written-message event
  // bk_bat acts on it without a register of its own, so the batch sees the order in
  // the same cycle as when bk_bat held the input register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_bat_valid_n      <= ~(1'b0);
      ing_bat_session_n    <= ~(6'd0);
      ing_bat_flush_n      <= ~(1'b0);
      ing_bat_len_n        <= ~(9'd0);
      ing_bat_arrival_ns_n <= ~(64'd0);
    end else begin
      ing_bat_valid_n      <= ~(ing_end_p3 & ing_admit_p3);
      ing_bat_session_n    <= ~(ing_rtx_wr_session);
      ing_bat_flush_n      <= ~(ing_flush_p3);
      ing_bat_len_n        <= ~(ing_flush_p3 ? 9'd0 : ing_len_p3);
      ing_bat_arrival_ns_n <= ~(ing_arr_p3);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cnt_valid_n            <= ~(1'b0);
      ing_cnt_session_n          <= ~(6'd0);
      ing_cnt_id_n               <= ~(4'd0);
      ing_err_in_malformed_n     <= ~(1'b0);
      ing_err_in_user_disabled_n <= ~(1'b0);
      ing_err_in_session_down_n  <= ~(1'b0);
      ing_done_valid           <= 1'b0;
      ing_done_session         <= 6'd0;
    end else begin
      ing_cnt_valid_n            <= ~(ing_end_p3 & ((ing_admit_p3 & !ing_flush_p3) |
                                                (ing_rsn_p3 >= BK_RSN_QUEUE_FULL)));
      ing_cnt_session_n <= ~(ing_rtx_wr_session);
      ing_err_in_malformed_n <= ~(ing_end_p3 & (ing_rsn_p3 == BK_RSN_MALFORMED));
      ing_err_in_user_disabled_n <= ~(ing_end_p3 & (ing_rsn_p3 == BK_RSN_USER_DISABLED));
      ing_err_in_session_down_n <= ~(ing_end_p3 & (ing_rsn_p3 == BK_RSN_SESSION_DOWN));
      ing_done_valid <= ing_end_p3 & ing_hasses_p3;
      ing_done_session <= ing_rtx_wr_session;
      case (ing_rsn_p3)
        BK_RSN_QUEUE_FULL:     ing_cnt_id_n <= ~(BK_CNT_REJ_QUEUE);
        BK_RSN_USER_RATE:      ing_cnt_id_n <= ~(BK_CNT_REJ_USER_RATE);
        BK_RSN_VENUE_RATE:     ing_cnt_id_n <= ~(BK_CNT_REJ_VENUE_RATE);
        BK_RSN_SESSION_CLOSED: ing_cnt_id_n <= ~(BK_CNT_REJ_CLOSED);
        default:               ing_cnt_id_n <= ~(BK_CNT_ADMITTED);
      endcase
    end
  end

  // Queue local rejects
  reg [REJ_W-1:0] ing_rq_q[0:BK_ING_REJ_DEPTH-1];
  reg [BK_ING_REJ_PTR_W-1:0] ing_rq_wr_q;
  reg [BK_ING_REJ_PTR_W-1:0] ing_rq_rd_q;
  wire ing_rq_push = ing_done_p3 & ing_rej_p3;
  wire ing_rq_pop = ing_vrx_rej_valid & vrx_ing_rej_ready;
  reg ing_rq_valid_q_n;
  wire ing_rq_valid_q = ~ing_rq_valid_q_n;
  reg [REJ_W-1:0] ing_rq_head_n;
  wire [REJ_W-1:0] ing_rq_head = ~ing_rq_head_n;

  assign ing_vrx_rej_valid       = ing_rq_valid_q;
  assign ing_vrx_rej_session_msg = ing_rq_head[REJ_W-1];
  assign ing_vrx_rej_user        = ing_rq_head[REJ_W-2-:14];
  assign ing_vrx_rej_coid        = ing_rq_head[REJ_W-16-:64];
  assign ing_vrx_rej_reason      = ing_rq_head[17:14];
  assign ing_vrx_rej_session     = ing_rq_head[13:8];
  assign ing_vrx_rej_type        = ing_rq_head[7:0];

  // Count messages past their verdict whose first row has not left stage 3, any
  // of which may still need a reject entry. While they all fit in the free entries
  // the drain cannot wait on the response stream before it reaches the next message.
  reg [BK_ING_PTR_W-1:0] ing_ahead_q;
  wire ing_first_out = ing_done_p3 & ing_start_p3;
  wire [BK_ING_PTR_W-1:0] ing_ahead_next = ing_ahead_q +
      {{(BK_ING_PTR_W - 1) {1'b0}}, ing_byp_valid} - {{(BK_ING_PTR_W - 1) {1'b0}}, ing_first_out};
  wire [BK_ING_REJ_PTR_W:0] ing_rq_cnt_next = ing_rq_cnt_q +
      {{BK_ING_REJ_PTR_W{1'b0}}, ing_rq_push} - {{BK_ING_REJ_PTR_W{1'b0}}, ing_rq_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ahead_q      <= {BK_ING_PTR_W{1'b0}};
      ing_drn_rej_room <= 1'b1;
    end else begin
      ing_ahead_q      <= ing_ahead_next;
      ing_drn_rej_room <= ({1'b0, ing_ahead_next} + {{(BK_ING_PTR_W - BK_ING_REJ_PTR_W) {1'b0}},
          ing_rq_cnt_next}) <= BK_ING_REJ_DEPTH[BK_ING_PTR_W:0];
    end
  end

  // Load the head from the queue's next state, so that the outputs leave flops
  wire [BK_ING_REJ_PTR_W-1:0] ing_rq_rd_next = ing_rq_rd_q + {{(BK_ING_REJ_PTR_W - 1) {1'b0}}, ing_rq_pop};
  wire ing_rq_wr_head = ing_rq_push & (ing_rq_wr_q == ing_rq_rd_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rq_valid_q_n <= ~(1'b0);
      ing_rq_head_n    <= ~({REJ_W{1'b0}});
    end else begin
      ing_rq_valid_q_n <= ~(ing_rq_cnt_next != {(BK_ING_REJ_PTR_W + 1) {1'b0}});
      ing_rq_head_n    <= ~(ing_rq_wr_head ? ing_rej_rec_p3 : ing_rq_q[ing_rq_rd_next]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BK_ING_REJ_DEPTH; i = i + 1) begin
        ing_rq_q[i] <= {REJ_W{1'b0}};
      end
      ing_rq_wr_q  <= {BK_ING_REJ_PTR_W{1'b0}};
      ing_rq_rd_q  <= {BK_ING_REJ_PTR_W{1'b0}};
      ing_rq_cnt_q <= {(BK_ING_REJ_PTR_W + 1) {1'b0}};
    end else begin
      if (ing_rq_push) begin
        ing_rq_q[ing_rq_wr_q] <= ing_rej_rec_p3;
        ing_rq_wr_q           <= ing_rq_wr_q + 1'b1;
      end
      if (ing_rq_pop) begin
        ing_rq_rd_q <= ing_rq_rd_q + 1'b1;
      end
      ing_rq_cnt_q <= ing_rq_cnt_next;
    end
  end

  // Drive the outputs from their inverted flops
  assign ing_rtx_wr_session = ~ing_rtx_wr_session_n;
  assign ing_rtx_wr_row = ~ing_rtx_wr_row_n;
  assign ing_rtx_wr_next_row = ~ing_rtx_wr_next_row_n;
  assign ing_rtx_wr_lane = ~ing_rtx_wr_lane_n;
  assign ing_rtx_wr_words = ~ing_rtx_wr_words_n;
  assign ing_rtx_wr_data = ~ing_rtx_wr_data_n;
  assign ing_bat_valid = ~ing_bat_valid_n;
  assign ing_bat_session = ~ing_bat_session_n;
  assign ing_bat_flush = ~ing_bat_flush_n;
  assign ing_bat_len = ~ing_bat_len_n;
  assign ing_bat_arrival_ns = ~ing_bat_arrival_ns_n;
  assign ing_cnt_valid = ~ing_cnt_valid_n;
  assign ing_cnt_session = ~ing_cnt_session_n;
  assign ing_cnt_id = ~ing_cnt_id_n;
  assign ing_err_in_malformed = ~ing_err_in_malformed_n;
  assign ing_err_in_user_disabled = ~ing_err_in_user_disabled_n;
  assign ing_err_in_session_down = ~ing_err_in_session_down_n;

endmodule
