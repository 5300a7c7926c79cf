// Ingress validation and queue check

module bk_ing (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  63:0] time_clock_ns,
    input  wire [ 255:0] s_ord_tdata,
    input  wire [  31:0] s_ord_tkeep,
    input  wire          s_ord_tlast,
    input  wire          s_ord_tvalid,
    output wire          s_ord_tready,
    input  wire [   1:0] s_ord_tuser,
    input  wire [   5:0] s_ord_tdest,
    input  wire          csr_ut_req,
    input  wire          csr_ut_we,
    input  wire [  13:0] csr_ut_index,
    input  wire [  10:0] csr_ut_wdata,
    output wire          ing_ut_ack,
    output wire [  10:0] ing_ut_rdata,
    input  wire          thr_ing_slot,
    output wire          ing_thr_start,
    output wire [  13:0] ing_thr_user,
    output wire          ing_thr_chk_valid,
    output wire          ing_thr_chk_ok,
    output wire [   5:0] ing_thr_chk_session,
    input  wire          thr_vrd_valid,
    input  wire          thr_vrd_admit,
    input  wire          thr_vrd_user_ok,
    input  wire          thr_vrd_venue_ok,
    // verilator lint_off UNUSEDSIGNAL
    // Checked against the order by the bound checker only
    input  wire [   5:0] thr_vrd_session,
    input  wire [  13:0] thr_vrd_user,
    // verilator lint_on UNUSEDSIGNAL
    output wire          ing_rtx_wr_valid,
    input  wire          rtx_ing_wr_ready,
    output wire [   5:0] ing_rtx_wr_session,
    output wire [  12:0] ing_rtx_wr_row,
    output wire [  12:0] ing_rtx_wr_next_row,
    output wire [   1:0] ing_rtx_wr_lane,
    output wire [   2:0] ing_rtx_wr_words,
    output wire [ 255:0] ing_rtx_wr_data,
    input  wire          rtx_ing_free_valid,
    input  wire [   5:0] rtx_ing_free_session,
    // verilator lint_off UNUSEDSIGNAL
    // Held bytes never reach 2^20, so the low bits of sequence numbers suffice
    input  wire [  31:0] rtx_ing_free_seq,
    // verilator lint_on UNUSEDSIGNAL
    output wire          ing_bat_valid,
    output wire [   5:0] ing_bat_session,
    output wire          ing_bat_flush,
    output wire [   8:0] ing_bat_len,
    output wire [  63:0] ing_bat_arrival_ns,
    output wire          ing_vrx_rej_valid,
    input  wire          vrx_ing_rej_ready,
    output wire [  13:0] ing_vrx_rej_user,
    output wire [  63:0] ing_vrx_rej_coid,
    output wire [   3:0] ing_vrx_rej_reason,
    output wire [   5:0] ing_vrx_rej_session,
    output wire [   7:0] ing_vrx_rej_type,
    output wire          ing_vrx_rej_session_msg,
    output wire [  63:0] ing_con_idle,
    input  wire [  63:0] con_ing_accept,
    input  wire [  63:0] con_gen,
    input  wire          con_init_valid,
    input  wire [   5:0] con_init_session,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  31:0] con_init_iss1,
    // verilator lint_on UNUSEDSIGNAL
    input  wire          con_clear_valid,
    input  wire [   5:0] con_clear_session,
    input  wire [3071:0] cfg_profile_len,
    input  wire [ 255:0] cfg_ses_profile,
    input  wire [ 383:0] cfg_ses_part_base,
    input  wire [ 447:0] cfg_ses_part_size,
    input  wire [1215:0] cfg_ses_queue_limit,
    output wire          ing_cnt_valid,
    output wire [   5:0] ing_cnt_session,
    output wire [   3:0] ing_cnt_id,
    output wire [  13:0] ing_cnt_amount,
    output wire          ing_err_in_malformed,
    output wire          ing_err_in_user_disabled,
    output wire          ing_err_in_session_down,
    input  wire [  63:0] cfg_ses_spec_en,
    output wire          ing_sch_stg_valid,
    output wire          ing_sch_stg_spec,
    output wire [   5:0] ing_sch_stg_session,
    output wire [   8:0] ing_sch_stg_len,
    input  wire          sch_ing_stg_grant,
    output wire          ing_tx_row_valid,
    input  wire          tx_ing_row_ready,
    output wire [ 255:0] ing_tx_row_data,
    output wire          ing_tx_row_last,
    output wire          ing_tx_sum_valid,
    output wire [  15:0] ing_tx_sum,
    output wire          ing_tx_vrd_valid,
    output wire          ing_tx_vrd_admit
);

  // verilator lint_off UNUSEDPARAM
  // Shared include files hold more names than one unit uses
  `include "bk_defs.vh"
  `include "bk_msg.vh"
  `include "bk_ing_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "bk_csum.vh"

  localparam integer UT_W = 11;
  localparam integer PROF_ROW_W = BK_MSG_TYPES * 6;

  integer i;

  // Hold each output flop inverted, so that the flop's inverted output
  // drives the port without an inverter behind it
  reg ing_ut_ack_n;
  reg ing_sch_stg_valid_n;
  reg ing_sch_stg_spec_n;
  reg [   5:0] ing_sch_stg_session_n;
  reg [   8:0] ing_sch_stg_len_n;
  reg ing_tx_sum_valid_n;
  reg [  15:0] ing_tx_sum_n;
  reg ing_tx_vrd_valid_n;
  reg ing_tx_vrd_admit_n;

  // Take each beat into a register slice at the port. The slice's ready comes
  // from a flop, and the checks below see only its registered beat.
  localparam integer IN_W = 64 + BK_STREAM_W + BK_STREAM_KEEP_W + 1 + 2 + 6;

  reg ing_rdy_q;
  reg ing_in_rdy_q;
  reg ing_pipe_v_q;
  reg ing_skid_v_q;
  reg [IN_W-1:0] ing_pipe_q;
  reg [IN_W-1:0] ing_skid_q;
  wire [IN_W-1:0] ing_port_beat = {
    time_clock_ns, s_ord_tdest, s_ord_tuser, s_ord_tlast, s_ord_tkeep, s_ord_tdata
  };
  wire ing_port_take = s_ord_tvalid & ing_in_rdy_q;
  wire ing_pipe_free = !ing_pipe_v_q | ing_rdy_q;
  wire ing_skid_v_next = ing_pipe_free ? 1'b0 : (ing_skid_v_q | ing_port_take);

  assign s_ord_tready = ing_in_rdy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_in_rdy_q <= 1'b0;
      ing_pipe_v_q <= 1'b0;
      ing_skid_v_q <= 1'b0;
    end else begin
      ing_in_rdy_q <= !ing_skid_v_next;
      ing_skid_v_q <= ing_skid_v_next;
      if (ing_pipe_free) begin
        ing_pipe_v_q <= ing_skid_v_q | ing_port_take;
      end
    end
  end

  // Load data without the valid, which only the flags above follow
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pipe_q <= {IN_W{1'b0}};
      ing_skid_q <= {IN_W{1'b0}};
    end else begin
      if (ing_pipe_free) begin
        ing_pipe_q <= ing_skid_v_q ? ing_skid_q : ing_port_beat;
      end
      if (!ing_skid_v_q) begin
        ing_skid_q <= ing_port_beat;
      end
    end
  end

  wire [BK_STREAM_W-1:0] ing_in_tdata = ing_pipe_q[0+:BK_STREAM_W];
  wire [BK_STREAM_KEEP_W-1:0] ing_in_tkeep = ing_pipe_q[BK_STREAM_W+:BK_STREAM_KEEP_W];
  wire ing_in_tlast = ing_pipe_q[BK_STREAM_W+BK_STREAM_KEEP_W];
  wire [1:0] ing_in_tuser = ing_pipe_q[BK_STREAM_W+BK_STREAM_KEEP_W+1+:2];
  wire [5:0] ing_in_tdest = ing_pipe_q[BK_STREAM_W+BK_STREAM_KEEP_W+3+:6];
  wire [63:0] ing_in_time = ing_pipe_q[BK_STREAM_W+BK_STREAM_KEEP_W+9+:64];

  // Accept beats from the slice
  wire ing_acc = ing_pipe_v_q & ing_rdy_q;

  // Track the message being received
  reg ing_first_q;
  reg [BK_ING_BEAT_W-1:0] ing_beat_q;
  reg [1:0] ing_kind_q;
  reg [5:0] ing_dest_q;
  reg [8:0] ing_len_q;
  reg ing_lenok_q;
  reg [4:0] ing_type_q;
  reg [13:0] ing_user_q;
  reg ing_hdr_q;
  reg ing_bad_q;
  reg [BK_ING_ROW_W-1:0] ing_start_q;
  reg [BK_ING_PTR_W-1:0] ing_wp_q;
  wire [BK_ING_PTR_W-1:0] ing_rp;

  // Decode the header of beat 0
  wire [15:0] ing_hlen = ing_in_tdata[15:0];
  wire [7:0] ing_htype = ing_in_tdata[23:16];
  wire ing_hhdr = &ing_in_tkeep[15:0];
  wire ing_hlenok = ing_hhdr & (ing_hlen >= 16'd32) & (ing_hlen <= 16'd256) &
      (ing_hlen[2:0] == 3'd0) & (ing_htype[7:4] == 4'd0);

  wire [1:0] ing_kind_c = ing_first_q ? ing_in_tuser : ing_kind_q;
  wire [5:0] ing_dest_c = ing_first_q ? ing_in_tdest : ing_dest_q;
  wire [8:0] ing_len_c = ing_first_q ? ing_hlen[8:0] : ing_len_q;
  wire ing_lenok_c = ing_first_q ? ing_hlenok : ing_lenok_q;
  wire [4:0] ing_type_c = ing_first_q ? ing_htype[4:0] : ing_type_q;
  wire [13:0] ing_user_c = ing_first_q ? ing_in_tdata[BK_MSG_USER_LSB+:14] : ing_user_q;
  wire ing_hdr_c = ing_first_q ? ing_hhdr : ing_hdr_q;
  wire [BK_ING_BEAT_W-1:0] ing_idx_c = ing_first_q ? {BK_ING_BEAT_W{1'b0}} : ing_beat_q;
  wire [BK_ING_ROW_W-1:0] ing_start_c = ing_first_q ? ing_wp_q[BK_ING_ROW_W-1:0] : ing_start_q;

  // Check tkeep and tlast against the length
  wire [4:0] ing_exp_c = {1'b0, ing_len_c[8:5]} + {4'd0, |ing_len_c[4:0]};
  wire ing_at_end = ({1'b0, ing_idx_c} + 5'd1) == ing_exp_c;
  reg [31:0] ing_lastkeep_c;

  always @(*) begin
    case (ing_len_c[4:3])
      2'd1: ing_lastkeep_c = 32'h0000_00FF;
      2'd2: ing_lastkeep_c = 32'h0000_FFFF;
      2'd3: ing_lastkeep_c = 32'h00FF_FFFF;
      default: ing_lastkeep_c = 32'hFFFF_FFFF;
    endcase
  end

  wire ing_data_bad = !ing_lenok_c | (ing_in_tlast ?
      (!ing_at_end | (ing_in_tkeep != ing_lastkeep_c)) : (!(&ing_in_tkeep) | ing_at_end));
  wire ing_beat_bad = (ing_kind_c == BK_IN_RESERVED) |
      ((ing_kind_c == BK_IN_FLUSH) ? !ing_in_tlast : ing_data_bad);
  wire ing_msg_bad = (!ing_first_q & ing_bad_q) | ing_beat_bad;

  // Write beats to staging, dropping those past the eighth
  wire ing_idx_row = !ing_idx_c[BK_ING_BEAT_W-1];
  wire ing_stage_we = ing_acc & ing_idx_row;
  wire [BK_ING_PTR_W-1:0] ing_wp_next = ing_wp_q + {{(BK_ING_PTR_W - 1) {1'b0}}, ing_stage_we};
  wire [BK_ING_BEAT_W-1:0] ing_rows_c = ing_idx_row ? ing_idx_c + 1'b1 :
      BK_ING_MSG_ROWS[BK_ING_BEAT_W-1:0];
  wire ing_push = ing_acc & ing_in_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_first_q <= 1'b1;
      ing_beat_q  <= {BK_ING_BEAT_W{1'b0}};
      ing_kind_q  <= 2'd0;
      ing_dest_q  <= 6'd0;
      ing_len_q   <= 9'd0;
      ing_lenok_q <= 1'b0;
      ing_type_q  <= 5'd0;
      ing_user_q  <= 14'd0;
      ing_hdr_q   <= 1'b0;
      ing_bad_q   <= 1'b0;
      ing_start_q <= {BK_ING_ROW_W{1'b0}};
      ing_wp_q    <= {BK_ING_PTR_W{1'b0}};
    end else begin
      ing_wp_q <= ing_wp_next;
      if (ing_acc) begin
        ing_first_q <= ing_in_tlast;
        ing_beat_q  <= (&ing_idx_c) ? ing_idx_c : ing_idx_c + 1'b1;
        ing_kind_q  <= ing_kind_c;
        ing_dest_q  <= ing_dest_c;
        ing_len_q   <= ing_len_c;
        ing_lenok_q <= ing_lenok_c;
        ing_type_q  <= ing_type_c;
        ing_user_q  <= ing_user_c;
        ing_hdr_q   <= ing_hdr_c;
        ing_bad_q   <= ing_msg_bad;
        ing_start_q <= ing_start_c;
      end
    end
  end

  // Look up the user table, lookups win the port
  wire            ing_ut_look = ing_acc & ing_first_q;
  reg             ing_ut_csr_q;
  reg  [UT_W-1:0] ing_ut_rdata_q_n;
  wire  [UT_W-1:0] ing_ut_rdata_q = ~ing_ut_rdata_q_n;
  wire            ing_ut_csr = csr_ut_req & !ing_ut_csr_q & !ing_ut_ack & !ing_ut_look;
  wire [UT_W-1:0] ing_ut_q;

  bk_ram_1p #(
      .WIDTH (UT_W),
      .DEPTH (BK_USERS),
      .ADDR_W(BK_USER_W)
  ) u_user_table (
      .clk      (clk),
      .ram_en   (ing_ut_look | ing_ut_csr),
      .ram_we   (ing_ut_csr & csr_ut_we),
      .ram_addr (ing_ut_look ? ing_in_tdata[BK_MSG_USER_LSB+:14] : csr_ut_index),
      .ram_wdata(csr_ut_wdata),
      .ram_rdata(ing_ut_q)
  );

  // Register the word read before the acknowledge, because the RAM's read
  // data comes too late in its cycle to reach the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ut_csr_q   <= 1'b0;
      ing_ut_rdata_q_n <= ~({UT_W{1'b0}});
      ing_ut_ack_n     <= ~(1'b0);
    end else begin
      ing_ut_csr_q <= ing_ut_csr;
      if (ing_ut_csr_q) begin
        ing_ut_rdata_q_n <= ~(ing_ut_q);
      end
      ing_ut_ack_n <= ~(ing_ut_csr_q);
    end
  end

  assign ing_ut_rdata = ing_ut_rdata_q;

  // Store staging data and arrival times
  wire                     ing_stg_rd;
  reg  [ BK_ING_ROW_W-1:0] ing_stg_row_q;
  wire                     ing_drn_rd_en;
  wire [ BK_ING_ROW_W-1:0] ing_drn_rd_addr;
  wire [  BK_STREAM_W-1:0] ing_drn_row;
  wire [             63:0] ing_drn_arrival;
  wire [BK_ING_META_W-1:0] ing_drn_meta;

  bk_ram_1w1r #(
      .WIDTH (BK_STREAM_W),
      .DEPTH (BK_ING_ROWS),
      .ADDR_W(BK_ING_ROW_W)
  ) u_stage_data (
      .clk        (clk),
      .ram_wr_en  (ing_stage_we),
      .ram_wr_addr(ing_wp_q[BK_ING_ROW_W-1:0]),
      .ram_wr_data(ing_in_tdata),
      .ram_rd_en  (ing_drn_rd_en | ing_stg_rd),
      .ram_rd_addr(ing_stg_rd ? ing_stg_row_q : ing_drn_rd_addr),
      .ram_rd_data(ing_drn_row)
  );

  bk_ram_1w1r #(
      .WIDTH (64),
      .DEPTH (BK_ING_ROWS),
      .ADDR_W(BK_ING_ROW_W)
  ) u_stage_time (
      .clk        (clk),
      .ram_wr_en  (ing_push),
      .ram_wr_addr(ing_start_c),
      .ram_wr_data(ing_in_time),
      .ram_rd_en  (ing_drn_rd_en),
      .ram_rd_addr(ing_drn_rd_addr),
      .ram_rd_data(ing_drn_arrival)
  );

  // Sum each message as its beats arrive
  reg [255:0] ing_bt_data_q;
  reg [31:0] ing_bt_keep_q;
  reg ing_bt_v;
  reg ing_bt_first;
  reg ing_bt_last;
  reg ing_bt_slot;
  reg [17:0] ing_grp_a[0:3];
  reg ing_sa_v;
  reg ing_sa_first;
  reg ing_sa_last;
  reg ing_sa_slot;
  reg [19:0] ing_beat_b;
  reg ing_sb_v;
  reg ing_sb_first;
  reg ing_sb_last;
  reg ing_sb_slot;
  reg [23:0] ing_acc_q;
  reg [23:0] ing_iq_sum_q[0:1];
  // Select the first beat after the add, so the flag's fan-out is not ahead of the carry chain
  wire [23:0] ing_acc_sum = ing_acc_q + {4'd0, ing_beat_b};
  wire [23:0] ing_acc_next = ing_sb_first ? {4'd0, ing_beat_b} : ing_acc_sum;
  wire ing_iq_wr_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_bt_data_q <= 256'd0;
      ing_bt_keep_q <= 32'd0;
      ing_bt_v      <= 1'b0;
      ing_bt_first  <= 1'b0;
      ing_bt_last   <= 1'b0;
      ing_bt_slot   <= 1'b0;
      for (i = 0; i < 4; i = i + 1) begin
        ing_grp_a[i] <= 18'd0;
      end
      ing_sa_v     <= 1'b0;
      ing_sa_first <= 1'b0;
      ing_sa_last  <= 1'b0;
      ing_sa_slot  <= 1'b0;
      ing_beat_b   <= 20'd0;
      ing_sb_v     <= 1'b0;
      ing_sb_first <= 1'b0;
      ing_sb_last  <= 1'b0;
      ing_sb_slot  <= 1'b0;
      ing_acc_q    <= 24'd0;
      ing_iq_sum_q[0] <= 24'd0;
      ing_iq_sum_q[1] <= 24'd0;
    end else begin
      // Register each beat at the port, so that tkeep drives no adder in its own cycle
      ing_bt_data_q <= ing_in_tdata;
      ing_bt_keep_q <= ing_in_tkeep;
      ing_bt_v      <= ing_acc;
      ing_bt_first  <= ing_first_q;
      ing_bt_last   <= ing_in_tlast;
      ing_bt_slot   <= ing_iq_wr_now;

      // Add the groups of each accepted beat
      for (i = 0; i < 4; i = i + 1) begin
        ing_grp_a[i] <= bk_group_sum(ing_bt_data_q[64*i+:64], ing_bt_keep_q[8*i+:8]);
      end
      ing_sa_v     <= ing_bt_v;
      ing_sa_first <= ing_bt_first;
      ing_sa_last  <= ing_bt_last;
      ing_sa_slot  <= ing_bt_slot;

      // Add the beat's groups
      ing_beat_b   <= ({2'b00, ing_grp_a[0]} + {2'b00, ing_grp_a[1]}) +
                      ({2'b00, ing_grp_a[2]} + {2'b00, ing_grp_a[3]});
      ing_sb_v     <= ing_sa_v;
      ing_sb_first <= ing_sa_first;
      ing_sb_last  <= ing_sa_last;
      ing_sb_slot  <= ing_sa_slot;

      // Accumulate the message and file it with its queue entry
      if (ing_sb_v) begin
        ing_acc_q <= ing_acc_next;
        if (ing_sb_last) begin
          ing_iq_sum_q[ing_sb_slot] <= ing_acc_next;
        end
      end
    end
  end

  // Queue received messages for issue, two deep
  reg [1:0] ing_iq_kind_q[0:1];
  reg ing_iq_bad_q[0:1];
  reg [8:0] ing_iq_len_q[0:1];
  reg [4:0] ing_iq_type_q[0:1];
  reg [13:0] ing_iq_user_q[0:1];
  reg [5:0] ing_iq_dest_q[0:1];
  reg ing_iq_hdr_q[0:1];
  reg [BK_ING_ROW_W-1:0] ing_iq_start_q[0:1];
  reg [BK_ING_BEAT_W-1:0] ing_iq_rows_q[0:1];
  reg [UT_W-1:0] ing_iq_ut_q[0:1];
  reg ing_iq_wr_q;
  reg ing_iq_rd_q;
  reg [1:0] ing_iq_cnt_q;
  reg ing_ut_pend_q;
  reg ing_ut_idx_q;
  reg ing_issued_q;

  assign ing_iq_wr_now = ing_iq_wr_q;

  wire ing_head_v = ing_iq_cnt_q != 2'd0;
  wire ing_head_thr = (ing_iq_kind_q[ing_iq_rd_q] == BK_IN_ORDER) & !ing_iq_bad_q[ing_iq_rd_q];
  // A one-beat message can issue in the cycle its entry leaves the RAM, so bypass the queue
  wire [          UT_W-1:0] ing_head_ut = (ing_ut_pend_q & (ing_ut_idx_q == ing_iq_rd_q)) ?
      ing_ut_q : ing_iq_ut_q[ing_iq_rd_q];
  wire ing_issue = ing_head_v & !ing_issued_q & (!ing_head_thr | thr_ing_slot);

  // Find the session of the head, which stage 1 takes on issue
  wire ing_head_order = ing_iq_kind_q[ing_iq_rd_q] == BK_IN_ORDER;
  wire [5:0] ing_head_ses = ing_head_order ? ing_head_ut[5:0] : ing_iq_dest_q[ing_iq_rd_q];
  wire ing_head_hasses = ing_head_order ? (ing_iq_hdr_q[ing_iq_rd_q] & ing_head_ut[UT_W-1]) :
      (ing_iq_kind_q[ing_iq_rd_q] != BK_IN_RESERVED);
  wire [1:0] ing_iq_cnt_next = ing_iq_cnt_q + {1'b0, ing_push} - {1'b0, ing_issue};
  // A granted staging frame keeps its rows from being overwritten
  reg ing_stg_busy_q;
  reg [BK_ING_PTR_W-1:0] ing_hold_q;
  wire [BK_ING_PTR_W-1:0] ing_free_ptr = ing_stg_busy_q ? ing_hold_q : ing_rp;
  wire [BK_ING_PTR_W-1:0] ing_used_next = ing_wp_next - ing_free_ptr;

  // Offer the head from registers and let bk_thr take it in its slot, so that no
  // output of the unit follows thr_ing_slot. The offer and the user are loaded
  // from the queue's next state, so that each output leaves a flop.
  wire ing_iq_rd_next = ing_iq_rd_q ^ ing_issue;
  wire ing_iq_wr_head = ing_push & (ing_iq_wr_q == ing_iq_rd_next);
  wire [1:0] ing_head_kind_next = ing_iq_wr_head ? ing_kind_c : ing_iq_kind_q[ing_iq_rd_next];
  wire ing_head_bad_next = ing_iq_wr_head ? ing_msg_bad : ing_iq_bad_q[ing_iq_rd_next];
  wire [13:0] ing_head_user_next = ing_iq_wr_head ? ing_user_c : ing_iq_user_q[ing_iq_rd_next];
  reg ing_thr_start_q_n;
  wire ing_thr_start_q = ~ing_thr_start_q_n;
  reg [13:0] ing_thr_user_q_n;
  wire [13:0] ing_thr_user_q = ~ing_thr_user_q_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_thr_start_q_n <= ~(1'b0);
      ing_thr_user_q_n  <= ~(14'd0);
    end else begin
      ing_thr_start_q_n <= ~((ing_iq_cnt_next != 2'd0) & !ing_issue &
          (ing_head_kind_next == BK_IN_ORDER) & !ing_head_bad_next);
      ing_thr_user_q_n  <= ~(ing_head_user_next);
    end
  end

  assign ing_thr_start = ing_thr_start_q;
  assign ing_thr_user  = ing_thr_user_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 2; i = i + 1) begin
        ing_iq_kind_q[i]  <= 2'd0;
        ing_iq_bad_q[i]   <= 1'b0;
        ing_iq_len_q[i]   <= 9'd0;
        ing_iq_type_q[i]  <= 5'd0;
        ing_iq_user_q[i]  <= 14'd0;
        ing_iq_dest_q[i]  <= 6'd0;
        ing_iq_hdr_q[i]   <= 1'b0;
        ing_iq_start_q[i] <= {BK_ING_ROW_W{1'b0}};
        ing_iq_rows_q[i]  <= {BK_ING_BEAT_W{1'b0}};
        ing_iq_ut_q[i]    <= {UT_W{1'b0}};
      end
      ing_iq_wr_q   <= 1'b0;
      ing_iq_rd_q   <= 1'b0;
      ing_iq_cnt_q  <= 2'd0;
      ing_ut_pend_q <= 1'b0;
      ing_ut_idx_q  <= 1'b0;
      ing_issued_q  <= 1'b0;
      ing_rdy_q     <= 1'b0;
    end else begin
      if (ing_push) begin
        ing_iq_kind_q[ing_iq_wr_q]  <= ing_kind_c;
        ing_iq_bad_q[ing_iq_wr_q]   <= ing_msg_bad;
        ing_iq_len_q[ing_iq_wr_q]   <= ing_len_c;
        ing_iq_type_q[ing_iq_wr_q]  <= ing_type_c;
        ing_iq_user_q[ing_iq_wr_q]  <= ing_user_c;
        ing_iq_dest_q[ing_iq_wr_q]  <= ing_dest_c;
        ing_iq_hdr_q[ing_iq_wr_q]   <= ing_hdr_c;
        ing_iq_start_q[ing_iq_wr_q] <= ing_start_c;
        ing_iq_rows_q[ing_iq_wr_q]  <= ing_rows_c;
        ing_iq_wr_q                 <= !ing_iq_wr_q;
      end
      if (ing_ut_pend_q) begin
        ing_iq_ut_q[ing_ut_idx_q] <= ing_ut_q;
      end
      if (ing_issue) begin
        ing_iq_rd_q <= !ing_iq_rd_q;
      end
      ing_iq_cnt_q  <= ing_iq_cnt_next;
      ing_ut_pend_q <= ing_ut_look;
      if (ing_ut_look) begin
        ing_ut_idx_q <= ing_iq_wr_q;
      end
      ing_issued_q <= ing_issue;
      // Leave room for one more beat and one more message
      ing_rdy_q <= (ing_iq_cnt_next < 2'd2) & (ing_used_next < BK_ING_ROWS[BK_ING_PTR_W-1:0]);
    end
  end

  // Hold each message k cycles after its start in stage k
  reg ing_v_s[1:BK_ING_CHK_STAGES];
  reg ing_thr_s[1:BK_ING_CHK_STAGES];
  reg [1:0] ing_kind_s[1:BK_ING_CHK_STAGES];
  reg [8:0] ing_len_s[1:BK_ING_CHK_STAGES];
  reg ing_hdr_s[1:BK_ING_CHK_STAGES];
  reg [BK_ING_ROW_W-1:0] ing_start_s[1:BK_ING_CHK_STAGES];
  reg [BK_ING_BEAT_W-1:0] ing_rows_s[1:BK_ING_CHK_STAGES];
  reg [5:0] ing_ses_s[2:BK_ING_CHK_STAGES];
  reg ing_hasses_s[2:BK_ING_CHK_STAGES];
  reg ing_gen_s[2:BK_ING_CHK_STAGES];
  reg [3:0] ing_rsn_s[3:BK_ING_CHK_STAGES];
  reg ing_res_s[4:BK_ING_CHK_STAGES];

  // Carry the message sum and the staging-frame flags
  reg ing_slot_s1;
  reg ing_slot_s2;
  reg ing_slot_s3;
  reg [16:0] ing_fold_s4;
  reg [15:0] ing_sum_s[5:BK_ING_CHK_STAGES];
  reg ing_sq_s[2:3];
  wire ing_req_spec;
  wire ing_final_sv;
  reg ing_sg_s[4:BK_ING_CHK_STAGES];

  // Keep stage 1 fields
  reg [5:0] ing_ses_s1;
  reg ing_bad_s1;
  reg [4:0] ing_type_s1;
  reg [5:0] ing_dest_s1;
  reg [UT_W-1:6] ing_ut_s1;

  // Keep reservation state per session
  reg [BK_ING_RESV_W-1:0] ing_resv_q[0:BK_SESSIONS-1];
  reg [BK_ING_RESV_W-1:0] ing_free_q[0:BK_SESSIONS-1];

  // Select session, profile and queue state in stage 1
  wire ing_order_s1 = ing_kind_s[1] == BK_IN_ORDER;
  wire ing_hasses_s1 = ing_order_s1 ? (ing_hdr_s[1] & ing_ut_s1[10]) :
      (ing_kind_s[1] != BK_IN_RESERVED);
  wire [   BK_PART_SIZE_W-1:0] ing_size_s1 = cfg_ses_part_size[ing_ses_s1*BK_PART_SIZE_W+:BK_PART_SIZE_W];
  wire [BK_QLIMIT_W-1:0] ing_lim_s1 = cfg_ses_queue_limit[ing_ses_s1*BK_QLIMIT_W+:BK_QLIMIT_W];
  wire [BK_QLIMIT_W-1:0] ing_sizeb_s1 = {ing_size_s1, 12'd0};
  wire [      BK_QLIMIT_W-1:0] ing_efflim_s1 = ((ing_lim_s1 == {BK_QLIMIT_W{1'b0}}) |
      (ing_lim_s1 > ing_sizeb_s1)) ? ing_sizeb_s1 : ing_lim_s1;
  wire ing_res_s3;
  // The reservation two cycles ahead lands after this read, so add its length here.
  // A return landing now is missed for a cycle, which only rejects early.
  wire ing_fwd_s1 = ing_res_s3 & (ing_ses_s[3] == ing_ses_s1);
  wire [9:0] ing_need_s1 = {1'b0, ing_len_s[1]} + (ing_fwd_s1 ? {1'b0, ing_len_s[3]} : 10'd0);

  // Take the type's length from every profile, then the profile's, so that no
  // 192-bit row is registered. The destination's profile is decoded in every
  // session before the session select, because a decode behind that select
  // left cfg_ses_profile short of setup.
  reg [5:0] ing_type_len_s1[0:BK_PROFILES-1];
  reg [BK_PROFILES-1:0] ing_prof_oh_s1;
  reg [5:0] ing_plen_s1;
  wire [BK_SESSIONS-1:0] ing_dest_oh_s1 = {{(BK_SESSIONS - 1) {1'b0}}, 1'b1} << ing_dest_s1;
  wire [BK_PROFILES-1:0] ing_ut_prof_oh_s1 = {{(BK_PROFILES - 1) {1'b0}}, 1'b1} << ing_ut_s1[9:6];
  integer p;

  always @(*) begin
    for (p = 0; p < BK_PROFILES; p = p + 1) begin
      ing_type_len_s1[p] = cfg_profile_len[p*PROF_ROW_W+ing_type_s1*6+:6];
      ing_prof_oh_s1[p] = 1'b0;
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        ing_prof_oh_s1[p] = ing_prof_oh_s1[p] | (ing_dest_oh_s1[i] &
            (cfg_ses_profile[i*BK_PROFILE_W+:BK_PROFILE_W] == p[BK_PROFILE_W-1:0]));
      end
    end
    if (ing_order_s1) begin
      ing_prof_oh_s1 = ing_ut_prof_oh_s1;
    end
    ing_plen_s1 = 6'd0;
    for (p = 0; p < BK_PROFILES; p = p + 1) begin
      ing_plen_s1 = ing_plen_s1 | ({6{ing_prof_oh_s1[p]}} & ing_type_len_s1[p]);
    end
  end

  reg ing_bad_s2;
  reg ing_uten_s2;
  reg ing_accept_s2;
  reg [5:0] ing_plen_s2;
  reg [BK_ING_RESV_W-1:0] ing_resv_s2;
  reg [BK_ING_RESV_W-1:0] ing_free_s2;
  reg [BK_QLIMIT_W-1:0] ing_efflim_s2;
  reg [9:0] ing_need_s2;

  // Compute profile length, held bytes and budget in stage 2
  wire ing_lenok_s2 = (ing_kind_s[2] == BK_IN_FLUSH) | ((ing_plen_s2 >= 6'd4) &
      (ing_plen_s2 <= 6'd32) & ({ing_plen_s2, 3'd0} == ing_len_s[2]));
  wire [BK_ING_RESV_W-1:0] ing_held_s2 = ing_resv_s2 - ing_free_s2;
  wire [BK_ING_RESV_W:0] ing_budget_s2 = {2'b00, ing_efflim_s2} - {11'd0, ing_need_s2};
  reg [3:0] ing_rsn_pre_s2;

  always @(*) begin
    if (ing_bad_s2 | !ing_lenok_s2) begin
      ing_rsn_pre_s2 = BK_RSN_MALFORMED;
    end else if ((ing_kind_s[2] == BK_IN_ORDER) & !ing_uten_s2) begin
      ing_rsn_pre_s2 = BK_RSN_USER_DISABLED;
    end else if ((ing_kind_s[2] != BK_IN_FLUSH) & !ing_accept_s2) begin
      ing_rsn_pre_s2 = BK_RSN_SESSION_DOWN;
    end else begin
      ing_rsn_pre_s2 = BK_RSN_NONE;
    end
  end

  reg [BK_ING_RESV_W-1:0] ing_held_s3;
  reg [BK_ING_RESV_W:0] ing_budget_s3;

  // Decide queue room and reserve in stage 3
  wire ing_room_s3 = !ing_budget_s3[BK_ING_RESV_W] &
      (ing_held_s3 <= ing_budget_s3[BK_ING_RESV_W-1:0]);
  wire ing_flush_s3 = ing_kind_s[3] == BK_IN_FLUSH;
  wire ing_ok_s3 = (ing_rsn_s[3] == BK_RSN_NONE) & (ing_room_s3 | ing_flush_s3);
  wire [3:0] ing_rsnq_s3 = ((ing_rsn_s[3] == BK_RSN_NONE) & !ing_ok_s3) ? BK_RSN_QUEUE_FULL :
      ing_rsn_s[3];
  reg ing_ok_s4_n;
  wire ing_ok_s4 = ~ing_ok_s4_n;

  assign ing_res_s3          = ing_v_s[3] & ing_ok_s3 & !ing_flush_s3;

  // Register the check's valid one stage early, so that the output leaves a flop
  reg ing_chk_valid_q_n;
  wire ing_chk_valid_q = ~ing_chk_valid_q_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_chk_valid_q_n <= ~(1'b0);
    end else begin
      ing_chk_valid_q_n <= ~(ing_v_s[BK_THR_CHK_DELAY-1] & ing_thr_s[BK_THR_CHK_DELAY-1]);
    end
  end

  assign ing_thr_chk_valid   = ing_chk_valid_q;
  assign ing_thr_chk_ok      = ing_ok_s4;
  assign ing_thr_chk_session = ing_ses_s[BK_THR_CHK_DELAY];

  // Merge the verdict
  localparam integer V = BK_ING_CHK_STAGES;
  wire ing_vrd_admit = ing_thr_s[V] ? (thr_vrd_valid & thr_vrd_admit) : (ing_rsn_s[V] == BK_RSN_NONE);
  reg [3:0] ing_vrd_rsn;

  always @(*) begin
    if (ing_rsn_s[V] != BK_RSN_NONE) begin
      ing_vrd_rsn = ing_rsn_s[V];
    end else if (!ing_thr_s[V] | ing_vrd_admit) begin
      ing_vrd_rsn = BK_RSN_NONE;
    end else if (!thr_vrd_user_ok | thr_vrd_venue_ok) begin
      ing_vrd_rsn = BK_RSN_USER_RATE;
    end else begin
      ing_vrd_rsn = BK_RSN_VENUE_RATE;
    end
  end

  // A verdict for an old generation becomes a close reject and returns nothing
  wire ing_stale_sv = ing_res_s[V] & (ing_gen_s[V] != con_gen[ing_ses_s[V]]);
  wire ing_ret_sv = ing_v_s[V] & ing_res_s[V] & !ing_stale_sv & !ing_vrd_admit;
  wire [BK_ING_META_W-1:0] ing_meta_sv = {
    ing_final_sv,
    ing_hdr_s[V],
    ing_rows_s[V],
    ing_len_s[V],
    ing_gen_s[V],
    ing_hasses_s[V],
    ing_ses_s[V],
    ing_kind_s[V],
    ing_stale_sv ? BK_RSN_SESSION_CLOSED : ing_vrd_rsn,
    ing_vrd_admit & !ing_stale_sv
  };
  reg [BK_ING_PTR_W-1:0] ing_vp_q;

  bk_ram_1w1r #(
      .WIDTH (BK_ING_META_W),
      .DEPTH (BK_ING_ROWS),
      .ADDR_W(BK_ING_ROW_W)
  ) u_stage_meta (
      .clk        (clk),
      .ram_wr_en  (ing_v_s[V]),
      .ram_wr_addr(ing_start_s[V]),
      .ram_wr_data(ing_meta_sv),
      .ram_rd_en  (ing_drn_rd_en),
      .ram_rd_addr(ing_drn_rd_addr),
      .ram_rd_data(ing_drn_meta)
  );

  // Update reservations, combining a return and a reservation of one session.
  // Stage 3 adds to its session's reservation read a cycle ahead, with this
  // cycle's writes to that session forwarded in the order in which they land.
  reg [BK_ING_RESV_W-1:0] ing_resv_rd_s3;
  wire ing_same_s3 = ing_ret_sv & (ing_ses_s[V] == ing_ses_s[3]);
  wire [BK_ING_RESV_W-1:0] ing_resv_add_s3 = ing_resv_rd_s3 + {11'd0, ing_len_s[3]} -
      (ing_same_s3 ? {11'd0, ing_len_s[V]} : {BK_ING_RESV_W{1'b0}});
  wire [BK_ING_RESV_W-1:0] ing_resv_sub_sv = ing_resv_q[ing_ses_s[V]] - {11'd0, ing_len_s[V]};
  wire [5:0] ing_ses_s2 = ing_ses_s[2];
  reg [BK_ING_RESV_W-1:0] ing_resv_rd_s2;

  always @(*) begin
    ing_resv_rd_s2 = ing_resv_q[ing_ses_s2];
    if (ing_ret_sv && (ing_ses_s[V] == ing_ses_s2)) begin
      ing_resv_rd_s2 = ing_resv_sub_sv;
    end
    if (ing_res_s3 && (ing_ses_s[3] == ing_ses_s2)) begin
      ing_resv_rd_s2 = ing_resv_add_s3;
    end
    if (con_clear_valid && (con_clear_session == ing_ses_s2)) begin
      ing_resv_rd_s2 = ing_free_q[ing_ses_s2];
    end
    if (con_init_valid && (con_init_session == ing_ses_s2)) begin
      ing_resv_rd_s2 = con_init_iss1[BK_ING_RESV_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_resv_rd_s3 <= {BK_ING_RESV_W{1'b0}};
    end else begin
      ing_resv_rd_s3 <= ing_resv_rd_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        ing_resv_q[i] <= {BK_ING_RESV_W{1'b0}};
        ing_free_q[i] <= {BK_ING_RESV_W{1'b0}};
      end
    end else begin
      if (rtx_ing_free_valid) begin
        ing_free_q[rtx_ing_free_session] <= rtx_ing_free_seq[BK_ING_RESV_W-1:0];
      end
      if (ing_ret_sv) begin
        ing_resv_q[ing_ses_s[V]] <= ing_resv_sub_sv;
      end
      if (ing_res_s3) begin
        ing_resv_q[ing_ses_s[3]] <= ing_resv_add_s3;
      end
      if (con_clear_valid) begin
        ing_resv_q[con_clear_session] <= ing_free_q[con_clear_session];
      end
      if (con_init_valid) begin
        ing_resv_q[con_init_session] <= con_init_iss1[BK_ING_RESV_W-1:0];
        ing_free_q[con_init_session] <= con_init_iss1[BK_ING_RESV_W-1:0];
      end
    end
  end

  // Advance the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_v_s[i]     <= 1'b0;
        ing_thr_s[i]   <= 1'b0;
        ing_kind_s[i]  <= 2'd0;
        ing_len_s[i]   <= 9'd0;
        ing_hdr_s[i]   <= 1'b0;
        ing_start_s[i] <= {BK_ING_ROW_W{1'b0}};
        ing_rows_s[i]  <= {BK_ING_BEAT_W{1'b0}};
      end
      for (i = 2; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_ses_s[i]    <= 6'd0;
        ing_hasses_s[i] <= 1'b0;
        ing_gen_s[i]    <= 1'b0;
      end
      for (i = 3; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_rsn_s[i] <= 4'd0;
      end
      for (i = 4; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_res_s[i] <= 1'b0;
      end
      ing_bad_s1    <= 1'b0;
      ing_type_s1   <= 5'd0;
      ing_dest_s1   <= 6'd0;
      ing_ses_s1    <= 6'd0;
      ing_ut_s1     <= {(UT_W - 6) {1'b0}};
      ing_bad_s2    <= 1'b0;
      ing_uten_s2   <= 1'b0;
      ing_accept_s2 <= 1'b0;
      ing_plen_s2   <= 6'd0;
      ing_resv_s2   <= {BK_ING_RESV_W{1'b0}};
      ing_free_s2   <= {BK_ING_RESV_W{1'b0}};
      ing_efflim_s2 <= {BK_QLIMIT_W{1'b0}};
      ing_need_s2   <= 10'd0;
      ing_held_s3   <= {BK_ING_RESV_W{1'b0}};
      ing_budget_s3 <= {(BK_ING_RESV_W + 1) {1'b0}};
      ing_ok_s4_n     <= ~(1'b0);
      ing_vp_q      <= {BK_ING_PTR_W{1'b0}};
      ing_slot_s1   <= 1'b0;
      ing_slot_s2   <= 1'b0;
      ing_slot_s3   <= 1'b0;
      ing_fold_s4   <= 17'd0;
      for (i = 5; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_sum_s[i] <= 16'd0;
      end
      for (i = 4; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_sg_s[i] <= 1'b0;
      end
      ing_sq_s[2] <= 1'b0;
      ing_sq_s[3] <= 1'b0;
    end else begin
      // Load stage 1 from the queue head
      ing_v_s[1]     <= ing_issue;
      ing_thr_s[1]   <= ing_issue & ing_head_thr;
      ing_kind_s[1]  <= ing_iq_kind_q[ing_iq_rd_q];
      ing_len_s[1]   <= ing_iq_len_q[ing_iq_rd_q];
      ing_hdr_s[1]   <= ing_iq_hdr_q[ing_iq_rd_q];
      ing_start_s[1] <= ing_iq_start_q[ing_iq_rd_q];
      ing_rows_s[1]  <= ing_iq_rows_q[ing_iq_rd_q];
      ing_bad_s1     <= ing_iq_bad_q[ing_iq_rd_q];
      ing_type_s1    <= ing_iq_type_q[ing_iq_rd_q];
      ing_dest_s1    <= ing_iq_dest_q[ing_iq_rd_q];
      // Select the session as stage 1 loads, so that its 64-way selects start from a register
      ing_ses_s1     <= ing_head_ses;
      ing_ut_s1      <= ing_head_ut[UT_W-1:6];
      ing_slot_s1    <= ing_iq_rd_q;

      // Fold the message sum, which is filed at least four cycles after the last beat.
      // Stage 3 reads and folds it in one cycle, so the registered beat costs no stage here.
      ing_slot_s2    <= ing_slot_s1;
      ing_slot_s3    <= ing_slot_s2;
      ing_fold_s4    <= {1'b0, ing_iq_sum_q[ing_slot_s3][15:0]} +
                        {9'd0, ing_iq_sum_q[ing_slot_s3][23:16]};
      ing_sum_s[5]   <= ing_fold_s4[15:0] + {15'd0, ing_fold_s4[16]};
      for (i = 6; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_sum_s[i] <= ing_sum_s[i-1];
      end

      // Mark a speculative request and its grant
      ing_sq_s[2] <= ing_req_spec;
      ing_sq_s[3] <= ing_sq_s[2];
      ing_sg_s[4] <= ing_sq_s[3] & sch_ing_stg_grant;
      for (i = 5; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_sg_s[i] <= ing_sg_s[i-1];
      end

      // Shift the common fields
      for (i = 2; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_v_s[i]     <= ing_v_s[i-1];
        ing_thr_s[i]   <= ing_thr_s[i-1];
        ing_kind_s[i]  <= ing_kind_s[i-1];
        ing_len_s[i]   <= ing_len_s[i-1];
        ing_hdr_s[i]   <= ing_hdr_s[i-1];
        ing_start_s[i] <= ing_start_s[i-1];
        ing_rows_s[i]  <= ing_rows_s[i-1];
      end
      for (i = 3; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_ses_s[i]    <= ing_ses_s[i-1];
        ing_hasses_s[i] <= ing_hasses_s[i-1];
        ing_gen_s[i]    <= ing_gen_s[i-1];
      end
      for (i = 5; i <= BK_ING_CHK_STAGES; i = i + 1) begin
        ing_rsn_s[i] <= ing_rsn_s[i-1];
        ing_res_s[i] <= ing_res_s[i-1];
      end

      // Load stage 2
      ing_ses_s[2]    <= ing_ses_s1;
      ing_hasses_s[2] <= ing_hasses_s1;
      ing_gen_s[2]    <= con_gen[ing_ses_s1];
      ing_bad_s2      <= ing_bad_s1;
      ing_uten_s2     <= ing_ut_s1[10];
      ing_accept_s2   <= con_ing_accept[ing_ses_s1];
      ing_plen_s2     <= ing_plen_s1;
      ing_resv_s2     <= ing_resv_q[ing_ses_s1];
      ing_free_s2     <= ing_free_q[ing_ses_s1];
      ing_efflim_s2   <= ing_efflim_s1;
      ing_need_s2     <= ing_need_s1;

      // Load stage 3
      ing_rsn_s[3]    <= ing_rsn_pre_s2;
      ing_held_s3     <= ing_held_s2;
      ing_budget_s3   <= ing_budget_s2;

      // Load stage 4
      ing_rsn_s[4]    <= ing_rsnq_s3;
      ing_res_s[4]    <= ing_res_s3;
      ing_ok_s4_n       <= ~(ing_ok_s3);

      if (ing_v_s[V]) begin
        ing_vp_q <= ing_vp_q + {{(BK_ING_PTR_W - BK_ING_BEAT_W) {1'b0}}, ing_rows_s[V]};
      end
    end
  end

  // Count messages per session from the check to the end of the drain
  reg [BK_ING_BUSY_W-1:0] ing_busy_q[0:BK_SESSIONS-1];
  wire ing_done_valid;
  wire [5:0] ing_done_session;
  wire ing_inc_s1 = ing_v_s[1] & ing_hasses_s1;
  wire [BK_SESSIONS-1:0] ing_inc_oh = {{(BK_SESSIONS - 1) {1'b0}}, ing_inc_s1} << ing_ses_s1;
  wire [  BK_SESSIONS-1:0] ing_dec_oh = {{(BK_SESSIONS - 1) {1'b0}}, ing_done_valid} << ing_done_session;
  reg  [BK_ING_BUSY_W-1:0] ing_busy_next[0:BK_SESSIONS-1];

  always @(*) begin
    for (i = 0; i < BK_SESSIONS; i = i + 1) begin
      ing_busy_next[i] = ing_busy_q[i];
      if (ing_inc_oh[i] & !ing_dec_oh[i]) begin
        ing_busy_next[i] = ing_busy_q[i] + 1'b1;
      end else if (!ing_inc_oh[i] & ing_dec_oh[i]) begin
        ing_busy_next[i] = ing_busy_q[i] - 1'b1;
      end
    end
  end

  wire [BK_SESSIONS-1:0] ing_inc_oh_next = {{(BK_SESSIONS - 1) {1'b0}}, ing_issue & ing_head_hasses} <<
      ing_head_ses;

  // Report a session busy from stage 1 on, in the cycle its count is taken,
  // so that bk_con sees the message one cycle before the count shows it.
  // The flag is registered from the next count and the next stage 1, because
  // the output must leave a flop.
  reg [BK_SESSIONS-1:0] ing_idle_q_n;
  wire [BK_SESSIONS-1:0] ing_idle_q = ~ing_idle_q_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        ing_busy_q[i] <= {BK_ING_BUSY_W{1'b0}};
      end
      ing_idle_q_n <= ~({BK_SESSIONS{1'b1}});
    end else begin
      for (i = 0; i < BK_SESSIONS; i = i + 1) begin
        ing_busy_q[i] <= ing_busy_next[i];
        ing_idle_q_n[i] <= !((ing_busy_next[i] == {BK_ING_BUSY_W{1'b0}}) & !ing_inc_oh_next[i]);
      end
    end
  end

  assign ing_con_idle = ing_idle_q;

  // Request a speculative frame in stage 1, with no decision ahead in the throttle
  reg ing_ahead_s1;
  always @(*) begin
    ing_ahead_s1 = 1'b0;
    for (i = 2; i <= BK_ING_CHK_STAGES; i = i + 1) begin
      ing_ahead_s1 = ing_ahead_s1 | ing_v_s[i];
    end
  end

  wire ing_spec_s1 = ing_v_s[1] & ing_thr_s[1] & ing_hasses_s1 & cfg_ses_spec_en[ing_ses_s1] &
      (ing_busy_q[ing_ses_s1] == {BK_ING_BUSY_W{1'b0}}) & !ing_ahead_s1;

  // Request a staging frame after an admitting verdict when the message is its session's only one
  wire ing_payload_sv = (ing_kind_s[V] == BK_IN_ORDER) | (ing_kind_s[V] == BK_IN_SESSION_MSG);
  wire ing_late_sv = ing_v_s[V] & ing_vrd_admit & !ing_stale_sv & ing_payload_sv &
      ing_hasses_s[V] & !ing_sg_s[V] &
      (ing_busy_q[ing_ses_s[V]] == {{(BK_ING_BUSY_W - 1) {1'b0}}, 1'b1});

  // Request only while the reject queue can take every message ahead in the drain,
  // so that a held response stream never keeps the message out of its partition
  // after its frame has gone out
  reg ing_stg_wait_q;
  wire ing_drn_rej_room;
  wire ing_req_late = ing_late_sv & !ing_stg_busy_q & ing_drn_rej_room;
  assign ing_req_spec = ing_spec_s1 & !ing_stg_busy_q & !ing_req_late & ing_drn_rej_room;
  wire ing_req = ing_req_late | ing_req_spec;

  // A message whose staging frame may go out on its admit is written whatever happens after
  // the verdict, so that the frame and the partition agree
  assign ing_final_sv = ing_vrd_admit & !ing_stale_sv & (ing_req_late | ing_sg_s[V]);

  // Hold the first row of the message, which the drain may already have passed.
  // Form the hold for both requests and select it last, because the late request
  // settles after the generation check.
  wire [BK_ING_ROW_W-1:0] ing_req_row = ing_req_late ? ing_start_s[V] : ing_start_s[1];
  wire [BK_ING_ROW_W-1:0] ing_behind_sv = ing_rp[BK_ING_ROW_W-1:0] - ing_start_s[V];
  wire [BK_ING_ROW_W-1:0] ing_behind_s1 = ing_rp[BK_ING_ROW_W-1:0] - ing_start_s[1];
  wire [BK_ING_PTR_W-1:0] ing_hold_sv = (ing_behind_sv < 7'd16) ?
      ing_rp - {1'b0, ing_behind_sv} : ing_rp;
  wire [BK_ING_PTR_W-1:0] ing_hold_s1 = (ing_behind_s1 < 7'd16) ?
      ing_rp - {1'b0, ing_behind_s1} : ing_rp;
  wire [BK_ING_PTR_W-1:0] ing_req_hold = ing_req_late ? ing_hold_sv : ing_hold_s1;

  // Read the granted frame's rows ahead of the drain
  reg [BK_ING_BEAT_W-1:0] ing_stg_left_q;
  reg ing_stg_run_q;
  reg ing_stg_late_q;
  reg ing_stg_vpend_q;
  reg [15:0] ing_stg_sum_q;
  reg ing_stg_rd_q;
  reg ing_stg_rd_last_q;
  reg [255:0] ing_ob_data_q[0:1];
  reg ing_ob_last_q[0:1];
  reg ing_ob_wr_q;
  reg ing_ob_rd_q;
  reg [1:0] ing_ob_cnt_q;
  wire ing_ob_pop = ing_tx_row_valid & tx_ing_row_ready;
  wire [1:0] ing_ob_claim = ing_ob_cnt_q + {1'b0, ing_stg_rd_q};

  assign ing_stg_rd = ing_stg_run_q & (ing_stg_left_q != {BK_ING_BEAT_W{1'b0}}) &
      (ing_ob_claim < 2'd2);
  // Load the row offered to bk_tx from the buffer's next state, so that the
  // outputs leave flops rather than the buffer's read select
  wire [1:0] ing_ob_cnt_next = ing_ob_cnt_q + {1'b0, ing_stg_rd_q} - {1'b0, ing_ob_pop};
  wire ing_ob_rd_next = ing_ob_rd_q ^ ing_ob_pop;
  wire ing_ob_wr_head = ing_stg_rd_q & (ing_ob_wr_q == ing_ob_rd_next);
  reg ing_ob_valid_q_n;
  wire ing_ob_valid_q = ~ing_ob_valid_q_n;
  reg [255:0] ing_ob_head_q_n;
  wire [255:0] ing_ob_head_q = ~ing_ob_head_q_n;
  reg ing_ob_head_last_q_n;
  wire ing_ob_head_last_q = ~ing_ob_head_last_q_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ob_valid_q_n     <= ~(1'b0);
      ing_ob_head_q_n      <= ~(256'd0);
      ing_ob_head_last_q_n <= ~(1'b0);
    end else begin
      ing_ob_valid_q_n     <= ~(ing_ob_cnt_next != 2'd0);
      ing_ob_head_q_n      <= ~(ing_ob_wr_head ? ing_drn_row : ing_ob_data_q[ing_ob_rd_next]);
      ing_ob_head_last_q_n <= ~(ing_ob_wr_head ? ing_stg_rd_last_q : ing_ob_last_q[ing_ob_rd_next]);
    end
  end

  assign ing_tx_row_valid = ing_ob_valid_q;
  assign ing_tx_row_data = ing_ob_head_q;
  assign ing_tx_row_last = ing_ob_head_last_q;

  wire ing_grant_now = ing_stg_wait_q & sch_ing_stg_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_sch_stg_valid_n   <= ~(1'b0);
      ing_sch_stg_spec_n    <= ~(1'b0);
      ing_sch_stg_session_n <= ~(6'd0);
      ing_sch_stg_len_n     <= ~(9'd0);
      ing_stg_wait_q      <= 1'b0;
      ing_stg_busy_q      <= 1'b0;
      ing_hold_q          <= {BK_ING_PTR_W{1'b0}};
      ing_stg_row_q       <= {BK_ING_ROW_W{1'b0}};
      ing_stg_left_q      <= {BK_ING_BEAT_W{1'b0}};
      ing_stg_run_q       <= 1'b0;
      ing_stg_late_q      <= 1'b0;
      ing_stg_vpend_q     <= 1'b0;
      ing_stg_sum_q       <= 16'd0;
      ing_stg_rd_q        <= 1'b0;
      ing_stg_rd_last_q   <= 1'b0;
      ing_ob_data_q[0]    <= 256'd0;
      ing_ob_data_q[1]    <= 256'd0;
      ing_ob_last_q[0]    <= 1'b0;
      ing_ob_last_q[1]    <= 1'b0;
      ing_ob_wr_q         <= 1'b0;
      ing_ob_rd_q         <= 1'b0;
      ing_ob_cnt_q        <= 2'd0;
      ing_tx_sum_valid_n    <= ~(1'b0);
      ing_tx_sum_n          <= ~(16'd0);
      ing_tx_vrd_valid_n    <= ~(1'b0);
      ing_tx_vrd_admit_n    <= ~(1'b0);
    end else begin
      // Offer the request for one cycle
      ing_sch_stg_valid_n   <= ~(ing_req);
      ing_sch_stg_spec_n    <= ~(!ing_req_late);
      ing_sch_stg_session_n <= ~(ing_req_late ? ing_ses_s[V] : ing_ses_s1);
      ing_sch_stg_len_n     <= ~(ing_req_late ? ing_len_s[V] : ing_len_s[1]);
      ing_stg_wait_q      <= ing_sch_stg_valid;

      if (ing_req) begin
        ing_stg_busy_q <= 1'b1;
        ing_hold_q     <= ing_req_hold;
        ing_stg_row_q  <= ing_req_row;
        ing_stg_left_q <= ing_req_late ? ing_rows_s[V] : ing_rows_s[1];
        ing_stg_late_q <= ing_req_late;
        ing_stg_sum_q  <= ing_sum_s[V];
      end else if (ing_stg_wait_q & !sch_ing_stg_grant) begin
        ing_stg_busy_q <= 1'b0;
      end else if (ing_grant_now) begin
        ing_stg_run_q <= 1'b1;
      end else if (ing_stg_run_q & (ing_stg_left_q == {BK_ING_BEAT_W{1'b0}}) & !ing_stg_rd_q) begin
        ing_stg_run_q <= 1'b0;
      end else if (!ing_stg_run_q & !ing_sch_stg_valid & !ing_stg_wait_q & !ing_stg_vpend_q &
                   (ing_ob_cnt_q == 2'd0)) begin
        // Stay busy until bk_tx has taken the last row, so that no request meets an open frame
        ing_stg_busy_q <= 1'b0;
      end

      // Keep a speculative frame's verdict owed until it is sent
      if (ing_grant_now & !ing_stg_late_q) begin
        ing_stg_vpend_q <= 1'b1;
      end else if (ing_v_s[V] & ing_sg_s[V]) begin
        ing_stg_vpend_q <= 1'b0;
      end

      // Step through the rows
      if (ing_stg_rd) begin
        ing_stg_row_q  <= ing_stg_row_q + 1'b1;
        ing_stg_left_q <= ing_stg_left_q - 1'b1;
      end
      ing_stg_rd_q      <= ing_stg_rd;
      ing_stg_rd_last_q <= ing_stg_left_q == {{(BK_ING_BEAT_W - 1) {1'b0}}, 1'b1};

      // Keep the rows until bk_tx takes them
      if (ing_stg_rd_q) begin
        ing_ob_data_q[ing_ob_wr_q] <= ing_drn_row;
        ing_ob_last_q[ing_ob_wr_q] <= ing_stg_rd_last_q;
        ing_ob_wr_q                <= !ing_ob_wr_q;
      end
      if (ing_ob_pop) begin
        ing_ob_rd_q <= !ing_ob_rd_q;
      end
      ing_ob_cnt_q <= ing_ob_cnt_next;

      // Pass the payload sum and the verdict to bk_tx
      ing_tx_sum_valid_n <= ~(1'b0);
      if (ing_grant_now & ing_stg_late_q) begin
        ing_tx_sum_valid_n <= ~(1'b1);
        ing_tx_sum_n       <= ~(ing_stg_sum_q);
      end else if (ing_v_s[5] & ing_sg_s[5]) begin
        ing_tx_sum_valid_n <= ~(1'b1);
        ing_tx_sum_n       <= ~(ing_sum_s[5]);
      end
      ing_tx_vrd_valid_n <= ~(1'b0);
      if (ing_grant_now & ing_stg_late_q) begin
        ing_tx_vrd_valid_n <= ~(1'b1);
        ing_tx_vrd_admit_n <= ~(1'b1);
      end else if (ing_v_s[V] & ing_sg_s[V]) begin
        ing_tx_vrd_valid_n <= ~(1'b1);
        ing_tx_vrd_admit_n <= ~(ing_vrd_admit & !ing_stale_sv);
      end
    end
  end

  // Drain into the partitions
  bk_ing_drain u_drain (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ing_vp                  (ing_vp_q),
      .ing_byp_valid           (ing_v_s[V]),
      .ing_byp_meta            (ing_meta_sv),
      .ing_rp                  (ing_rp),
      .ing_drn_rd_en           (ing_drn_rd_en),
      .ing_drn_hold            (ing_stg_rd),
      .ing_drn_rej_room        (ing_drn_rej_room),
      .ing_drn_rd_addr         (ing_drn_rd_addr),
      .ing_drn_row             (ing_drn_row),
      .ing_drn_meta            (ing_drn_meta),
      .ing_drn_arrival         (ing_drn_arrival),
      .con_gen                 (con_gen),
      .con_init_valid          (con_init_valid),
      .con_init_session        (con_init_session),
      .cfg_ses_part_base       (cfg_ses_part_base),
      .cfg_ses_part_size       (cfg_ses_part_size),
      .ing_rtx_wr_valid        (ing_rtx_wr_valid),
      .rtx_ing_wr_ready        (rtx_ing_wr_ready),
      .ing_rtx_wr_session      (ing_rtx_wr_session),
      .ing_rtx_wr_row          (ing_rtx_wr_row),
      .ing_rtx_wr_next_row     (ing_rtx_wr_next_row),
      .ing_rtx_wr_lane         (ing_rtx_wr_lane),
      .ing_rtx_wr_words        (ing_rtx_wr_words),
      .ing_rtx_wr_data         (ing_rtx_wr_data),
      .ing_bat_valid           (ing_bat_valid),
      .ing_bat_session         (ing_bat_session),
      .ing_bat_flush           (ing_bat_flush),
      .ing_bat_len             (ing_bat_len),
      .ing_bat_arrival_ns      (ing_bat_arrival_ns),
      .ing_vrx_rej_valid       (ing_vrx_rej_valid),
      .vrx_ing_rej_ready       (vrx_ing_rej_ready),
      .ing_vrx_rej_user        (ing_vrx_rej_user),
      .ing_vrx_rej_coid        (ing_vrx_rej_coid),
      .ing_vrx_rej_reason      (ing_vrx_rej_reason),
      .ing_vrx_rej_session     (ing_vrx_rej_session),
      .ing_vrx_rej_type        (ing_vrx_rej_type),
      .ing_vrx_rej_session_msg (ing_vrx_rej_session_msg),
      .ing_cnt_valid           (ing_cnt_valid),
      .ing_cnt_session         (ing_cnt_session),
      .ing_cnt_id              (ing_cnt_id),
      .ing_cnt_amount          (ing_cnt_amount),
      .ing_err_in_malformed    (ing_err_in_malformed),
      .ing_err_in_user_disabled(ing_err_in_user_disabled),
      .ing_err_in_session_down (ing_err_in_session_down),
      .ing_done_valid          (ing_done_valid),
      .ing_done_session        (ing_done_session)
  );

  // Drive the outputs from their inverted flops
  assign ing_ut_ack = ~ing_ut_ack_n;
  assign ing_sch_stg_valid = ~ing_sch_stg_valid_n;
  assign ing_sch_stg_spec = ~ing_sch_stg_spec_n;
  assign ing_sch_stg_session = ~ing_sch_stg_session_n;
  assign ing_sch_stg_len = ~ing_sch_stg_len_n;
  assign ing_tx_sum_valid = ~ing_tx_sum_valid_n;
  assign ing_tx_sum = ~ing_tx_sum_n;
  assign ing_tx_vrd_valid = ~ing_tx_vrd_valid_n;
  assign ing_tx_vrd_admit = ~ing_tx_vrd_admit_n;

endmodule
