// Retransmission buffer

module bk_rtx (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  63:0] time_clock_ns,
    // settings
    input  wire [ 383:0] cfg_ses_part_base,
    input  wire [ 447:0] cfg_ses_part_size,
    input  wire [2047:0] cfg_ses_min_rto_ns,
    input  wire [2047:0] cfg_ses_max_rto_ns,
    input  wire [   7:0] cfg_data_retries,
    input  wire [2047:0] trx_snd_wnd,
    // admitted payload
    input  wire          ing_rtx_wr_valid,
    output wire          rtx_ing_wr_ready,
    input  wire [   5:0] ing_rtx_wr_session,
    input  wire [  12:0] ing_rtx_wr_row,
    input  wire [  12:0] ing_rtx_wr_next_row,
    input  wire [   1:0] ing_rtx_wr_lane,
    input  wire [   2:0] ing_rtx_wr_words,
    input  wire [ 255:0] ing_rtx_wr_data,
    // free space
    output reg           rtx_ing_free_valid,
    output reg  [   5:0] rtx_ing_free_session,
    output reg  [  31:0] rtx_ing_free_seq,
    // segment reads
    input  wire          tx_rtx_seg_valid,
    output wire          rtx_tx_seg_ready,
    input  wire [   5:0] tx_rtx_seg_session,
    input  wire [  31:0] tx_rtx_seg_seq,
    input  wire [  13:0] tx_rtx_seg_len,
    input  wire          tx_rtx_seg_cancel,
    output wire          rtx_tx_sum_valid,
    output wire [  15:0] rtx_tx_sum,
    output wire          rtx_tx_row_valid,
    input  wire          tx_rtx_row_ready,
    output wire [ 255:0] rtx_tx_row_data,
    output wire [   4:0] rtx_tx_row_skip,
    output wire          rtx_tx_row_last,
    // commits
    input  wire          sch_rtx_commit_valid,
    input  wire [   5:0] sch_rtx_commit_session,
    input  wire [  31:0] sch_rtx_commit_seq,
    input  wire [  13:0] sch_rtx_commit_len,
    input  wire          sch_rtx_commit_retx,
    input  wire          sch_rtx_commit_fin,
    // new ACKs
    input  wire          trx_rtx_ack_valid,
    input  wire [   5:0] trx_rtx_ack_session,
    input  wire [  31:0] trx_rtx_ack_seq,
    input  wire          trx_rtx_zero_valid,
    // timer events
    output wire          rtx_sch_rewind_valid,
    output wire [   5:0] rtx_sch_rewind_session,
    output wire [  63:0] rtx_sch_probe,
    output wire          rtx_con_giveup_valid,
    output wire [   5:0] rtx_con_giveup_session,
    // session life
    input  wire          con_init_valid,
    input  wire [   5:0] con_init_session,
    input  wire [  31:0] con_init_iss1,
    input  wire          con_clear_valid,
    input  wire [   5:0] con_clear_session,
    // counters
    output wire          rtx_cnt_valid,
    output wire [   5:0] rtx_cnt_session,
    output wire [   3:0] rtx_cnt_id,
    output wire [  13:0] rtx_cnt_amount
);

  // Shared constants, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_rtx_defs.vh"
  `include "bk_csum.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LaneW = 64;
  localparam integer SumW = 16;
  localparam integer ByteSumW = 12;
  localparam integer PartW = 20;
  localparam integer NibbleW = 4;
  localparam integer HalfW = BK_SEQ_W / 2;

  // Settings and windows at the falling edge
  // The per-session settings and send windows arrive by 40 percent of the period and hold until
  // after the next rising edge, so a falling-edge sample equals what the rising edge would take.
  // Their paths into registers then meet hold without delay cells behind a clock tree of up to
  // half a period, where some 7,000 inputs needed about 15 each.
  reg [BK_SESSIONS*BK_PART_BASE_W-1:0] rtx_part_base_fq;
  reg [BK_SESSIONS*BK_PART_SIZE_W-1:0] rtx_part_size_fq;
  reg [     BK_SESSIONS*BK_RTO_W-1:0] rtx_min_rto_fq;
  reg [     BK_SESSIONS*BK_RTO_W-1:0] rtx_max_rto_fq;
  reg [     BK_SESSIONS*BK_WND_W-1:0] rtx_snd_wnd_fq;

  always @(negedge clk) begin
    rtx_part_base_fq <= cfg_ses_part_base;
    rtx_part_size_fq <= cfg_ses_part_size;
    rtx_min_rto_fq   <= cfg_ses_min_rto_ns;
    rtx_max_rto_fq   <= cfg_ses_max_rto_ns;
    rtx_snd_wnd_fq   <= trx_snd_wnd;
  end

  // Session pointers. Each partition is the TX buffer of the HyperTransport 3 Core paper
  // (section 4.3) with una as its unacknowledged read pointer, while the read pointer itself
  // (snd_nxt) is kept by the scheduler.
  reg  [         BK_SESSIONS-1:0] rtx_active_q;
  reg  [            BK_SEQ_W-1:0] rtx_una_q       [0:BK_SESSIONS-1];
  reg  [            BK_SEQ_W-1:0] rtx_max_q       [0:BK_SESSIONS-1];
  reg  [            BK_SEQ_W-1:0] rtx_wr_q        [0:BK_SESSIONS-1];
  reg  [            BK_SEQ_W-1:0] rtx_lap_q       [0:BK_SESSIONS-1];
  reg  [                     4:0] rtx_iss1_low_q  [0:BK_SESSIONS-1];
  reg  [                SumW-1:0] rtx_run_q       [0:BK_SESSIONS-1];
  reg  [         BK_SESSIONS-1:0] rtx_dirty_q;
  reg  [         BK_SESSIONS-1:0] rtx_fin_q;
  reg  [         BK_SESSIONS-1:0] rtx_fin_acked_q;

  wire [BK_SESSIONS*BK_SEQ_W-1:0] rtx_ses_una;
  wire [BK_SESSIONS*BK_SEQ_W-1:0] rtx_ses_snd_max;
  wire [BK_SESSIONS*BK_SEQ_W-1:0] rtx_ses_wr;
  wire [BK_SESSIONS*BK_SEQ_W-1:0] rtx_ses_lap;

  genvar g;
  generate
    for (g = 0; g < BK_SESSIONS; g = g + 1) begin : g_ses
      assign rtx_ses_una[BK_SEQ_W*g+:BK_SEQ_W] = rtx_una_q[g];
      assign rtx_ses_snd_max[BK_SEQ_W*g+:BK_SEQ_W] = rtx_max_q[g];
      assign rtx_ses_wr[BK_SEQ_W*g+:BK_SEQ_W] = rtx_wr_q[g];
      assign rtx_ses_lap[BK_SEQ_W*g+:BK_SEQ_W] = rtx_lap_q[g];
    end
  endgenerate

  // Fold a write sum of up to sixteen halves into 16 bits. The bits above bit 15 come to at
  // most 15, so only the low four bits take an add, and the upper twelve are kept or incremented
  // by its carry.
  function automatic [SumW-1:0] rtx_write_fold;
    input [PartW-1:0] part;
    reg [NibbleW:0] nibble;
    reg [SumW-NibbleW-1:0] top;
    begin
      nibble = {1'b0, part[NibbleW-1:0]} + {1'b0, part[PartW-1:SumW]};
      top    = part[SumW-1:NibbleW];
      if (nibble[NibbleW] && (&top)) begin
        // Wrap past 0xFFFF and add the end-around carry
        rtx_write_fold = {{(SumW - NibbleW) {1'b0}}, nibble[NibbleW-1:0] + 4'd1};
      end else if (nibble[NibbleW]) begin
        rtx_write_fold = {top + 12'd1, nibble[NibbleW-1:0]};
      end else begin
        rtx_write_fold = {top, nibble[NibbleW-1:0]};
      end
    end
  endfunction

  // Read port and lanes
  wire                    rtx_rd_lane_en;
  wire [BK_RTX_ROW_W-1:0] rtx_rd_lane_row;
  wire [ BK_STREAM_W-1:0] rtx_rd_lane_data;
  wire                    rtx_rd_side_en;
  wire [BK_RTX_ROW_W-1:0] rtx_rd_side_row;
  wire [        SumW-1:0] rtx_rd_side_data;
  wire                    rtx_rd_wr_ready;
  wire [             1:0] rtx_rd_slot_valid;
  wire [            11:0] rtx_rd_slot_session;
  wire [            63:0] rtx_rd_slot_seq;
  wire                    rtx_rd_retire_valid;
  wire [             5:0] rtx_rd_retire_session;

  // Write pipeline: lanes and word sums in w1, write sums in w2, prefix and running sum in w3
  reg                     rtx_wr_v_w1;
  reg  [BK_SESSION_W-1:0] rtx_wr_ses_w1;
  reg  [BK_RTX_ROW_W-1:0] rtx_wr_row_w1;
  reg  [BK_RTX_ROW_W-1:0] rtx_wr_next_w1;
  reg  [             1:0] rtx_wr_lane_w1;
  reg  [             2:0] rtx_wr_words_w1;
  reg  [ BK_STREAM_W-1:0] rtx_wr_data_w1;
  reg                     rtx_wr_v_w2;
  reg  [BK_SESSION_W-1:0] rtx_wr_ses_w2;
  reg  [ByteSumW*BK_RTX_LANES-1:0] rtx_wr_high_w2;
  reg  [ByteSumW*BK_RTX_LANES-1:0] rtx_wr_low_w2;
  reg  [             1:0] rtx_wr_zero_word_w2;
  reg                     rtx_wr_side_w2;
  reg  [BK_RTX_ROW_W-1:0] rtx_wr_side_row_w2;
  reg  [             2:0] rtx_wr_words_w2;
  reg                     rtx_wr_v_w3;
  reg  [BK_SESSION_W-1:0] rtx_wr_ses_w3;
  reg  [        SumW-1:0] rtx_wr_pre_w3;
  reg  [        SumW-1:0] rtx_wr_all_w3;
  reg                     rtx_wr_side_w3;
  reg  [BK_RTX_ROW_W-1:0] rtx_wr_side_row_w3;
  reg  [             2:0] rtx_wr_words_w3;

  assign rtx_ing_wr_ready = rtx_rd_wr_ready;
  wire rtx_wr_accept = ing_rtx_wr_valid && rtx_ing_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_wr_v_w1 <= 1'b0;
      rtx_wr_v_w2 <= 1'b0;
      rtx_wr_v_w3 <= 1'b0;
    end else begin
      rtx_wr_v_w1 <= rtx_wr_accept;
      rtx_wr_v_w2 <= rtx_wr_v_w1;
      rtx_wr_v_w3 <= rtx_wr_v_w2;
    end
  end

  // Take the write every cycle. Nothing of w1 is used without rtx_wr_v_w1, and the valid would
  // otherwise gate some 280 flops late in the cycle.
  always @(posedge clk) begin
    rtx_wr_ses_w1   <= ing_rtx_wr_session;
    rtx_wr_row_w1   <= ing_rtx_wr_row;
    rtx_wr_next_w1  <= ing_rtx_wr_next_row;
    rtx_wr_lane_w1  <= ing_rtx_wr_lane;
    rtx_wr_words_w1 <= ing_rtx_wr_words;
    rtx_wr_data_w1  <= ing_rtx_wr_data;
  end

  // Route word k to lane (lane + k) mod 4
  reg [BK_RTX_LANES-1:0] rtx_lane_we_w1;
  reg [BK_RTX_ROW_W*BK_RTX_LANES-1:0] rtx_lane_addr_w1;
  reg [LaneW*BK_RTX_LANES-1:0] rtx_lane_wdata_w1;
  reg [1:0] lane_word;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < BK_RTX_LANES; lane = lane + 1) begin
      lane_word = lane[1:0] - rtx_wr_lane_w1;
      rtx_lane_we_w1[lane] = rtx_wr_v_w1 && ({1'b0, lane_word} < rtx_wr_words_w1);
      rtx_lane_addr_w1[BK_RTX_ROW_W*lane+:BK_RTX_ROW_W] = (lane[1:0] >= rtx_wr_lane_w1) ?
          rtx_wr_row_w1 : rtx_wr_next_w1;
      rtx_lane_wdata_w1[LaneW*lane+:LaneW] = rtx_wr_data_w1[LaneW*lane_word+:LaneW];
    end
  end

  // Sum the first one to four words of the registered write, the high and the low bytes of
  // each half apart, so that no carry chain is longer than 12 bits. Both sums of w2, the part
  // ahead of lane 0 and the whole write, are such first words. The data is taken into flops at
  // the port first because the input budget leaves no room for an add.
  wire [1:0] rtx_wr_zero_word_w1 = 2'd0 - rtx_wr_lane_w1;
  wire rtx_wr_side_w1 = {1'b0, rtx_wr_zero_word_w1} < rtx_wr_words_w1;
  reg [ByteSumW*BK_RTX_LANES-1:0] rtx_wr_high_w1;
  reg [ByteSumW*BK_RTX_LANES-1:0] rtx_wr_low_w1;
  reg [ByteSumW-1:0] high_sum;
  reg [ByteSumW-1:0] low_sum;
  integer first;
  integer half;
  always @(*) begin
    for (first = 0; first < BK_RTX_LANES; first = first + 1) begin
      high_sum = {ByteSumW{1'b0}};
      low_sum  = {ByteSumW{1'b0}};
      for (half = 0; half < 4 * (first + 1); half = half + 1) begin
        high_sum = high_sum + {4'd0, rtx_wr_data_w1[16*half+:8]};
        low_sum  = low_sum + {4'd0, rtx_wr_data_w1[16*half+8+:8]};
      end
      rtx_wr_high_w1[ByteSumW*first+:ByteSumW] = high_sum;
      rtx_wr_low_w1[ByteSumW*first+:ByteSumW]  = low_sum;
    end
  end

  always @(posedge clk) begin
    rtx_wr_high_w2      <= rtx_wr_high_w1;
    rtx_wr_low_w2       <= rtx_wr_low_w1;
    rtx_wr_zero_word_w2 <= rtx_wr_zero_word_w1;
    rtx_wr_ses_w2       <= rtx_wr_ses_w1;
    rtx_wr_side_w2      <= rtx_wr_side_w1;
    rtx_wr_side_row_w2  <= (rtx_wr_lane_w1 == 2'd0) ? rtx_wr_row_w1 : rtx_wr_next_w1;
    rtx_wr_words_w2     <= rtx_wr_words_w1;
  end

  // Pick the sums of the first n words and join their bytes
  function automatic [PartW-1:0] rtx_write_join;
    input [ByteSumW*BK_RTX_LANES-1:0] high;
    input [ByteSumW*BK_RTX_LANES-1:0] low;
    input [2:0] words;
    reg [ByteSumW-1:0] high_pick;
    reg [ByteSumW-1:0] low_pick;
    begin
      case (words)
        3'd0: begin
          high_pick = {ByteSumW{1'b0}};
          low_pick  = {ByteSumW{1'b0}};
        end
        3'd1: begin
          high_pick = high[0+:ByteSumW];
          low_pick  = low[0+:ByteSumW];
        end
        3'd2: begin
          high_pick = high[ByteSumW+:ByteSumW];
          low_pick  = low[ByteSumW+:ByteSumW];
        end
        3'd3: begin
          high_pick = high[2*ByteSumW+:ByteSumW];
          low_pick  = low[2*ByteSumW+:ByteSumW];
        end
        default: begin
          high_pick = high[3*ByteSumW+:ByteSumW];
          low_pick  = low[3*ByteSumW+:ByteSumW];
        end
      endcase
      rtx_write_join = {high_pick + {8'd0, low_pick[ByteSumW-1:8]}, low_pick[7:0]};
    end
  endfunction

  wire [PartW-1:0] rtx_wr_pre_w2 = rtx_write_join(
      rtx_wr_high_w2, rtx_wr_low_w2, {1'b0, rtx_wr_zero_word_w2}
  );
  wire [PartW-1:0] rtx_wr_all_w2 = rtx_write_join(rtx_wr_high_w2, rtx_wr_low_w2, rtx_wr_words_w2);

  always @(posedge clk) begin
    rtx_wr_ses_w3 <= rtx_wr_ses_w2;
    rtx_wr_pre_w3 <= rtx_write_fold(rtx_wr_pre_w2);
    rtx_wr_all_w3 <= rtx_write_fold(rtx_wr_all_w2);
    rtx_wr_side_w3 <= rtx_wr_side_w2;
    rtx_wr_side_row_w3 <= rtx_wr_side_row_w2;
    rtx_wr_words_w3 <= rtx_wr_words_w2;
  end

  // Read the running sum a stage ahead, taking the write of w3 and a session open or clear of
  // that cycle, so the sums of w3 start at flops
  reg  [SumW-1:0] rtx_wr_run_w3;
  wire [SumW-1:0] rtx_run_next_w3 = bk_csum_add(rtx_wr_run_w3, rtx_wr_all_w3);

  always @(posedge clk) begin
    if ((con_init_valid && con_init_session == rtx_wr_ses_w2) ||
        (con_clear_valid && con_clear_session == rtx_wr_ses_w2)) begin
      rtx_wr_run_w3 <= {SumW{1'b0}};
    end else if (rtx_wr_v_w3 && rtx_wr_ses_w3 == rtx_wr_ses_w2) begin
      rtx_wr_run_w3 <= rtx_run_next_w3;
    end else begin
      rtx_wr_run_w3 <= rtx_run_q[rtx_wr_ses_w2];
    end
  end

  wire [SumW-1:0] rtx_side_wdata_w3 = bk_csum_add(rtx_wr_run_w3, rtx_wr_pre_w3);
  wire rtx_side_we_w3 = rtx_wr_v_w3 && rtx_wr_side_w3;

  // Data lanes
  // Tile the lanes and the prefix sums with 2,048-word macros, 36 in all
  // against 160 of the smallest tiling. Each small macro needs a wide halo
  // for the pins on its short edge, and those halos set the die, its clock
  // tree latency and the hold delay at the inputs.
  generate
    for (g = 0; g < BK_RTX_LANES; g = g + 1) begin : g_lane
      bk_ram_1p #(
          .WIDTH      (LaneW),
          .DEPTH      (BK_RTX_ROWS),
          .ADDR_W     (BK_RTX_ROW_W),
          .MACRO_DEPTH(2048)
      ) u_lane (
          .clk(clk),
          .ram_en(rtx_rd_lane_en || rtx_lane_we_w1[g]),
          .ram_we(!rtx_rd_lane_en),
          .ram_addr (rtx_rd_lane_en ? rtx_rd_lane_row : rtx_lane_addr_w1[BK_RTX_ROW_W*g+:BK_RTX_ROW_W]),
          .ram_wdata(rtx_lane_wdata_w1[LaneW*g+:LaneW]),
          .ram_rdata(rtx_rd_lane_data[LaneW*g+:LaneW])
      );
    end
  endgenerate

  // Prefix sums
  bk_ram_1p #(
      .WIDTH      (SumW),
      .DEPTH      (BK_RTX_ROWS),
      .ADDR_W     (BK_RTX_ROW_W),
      .MACRO_DEPTH(2048)
  ) u_side (
      .clk      (clk),
      .ram_en   (rtx_rd_side_en || rtx_side_we_w3),
      .ram_we   (!rtx_rd_side_en),
      .ram_addr (rtx_rd_side_en ? rtx_rd_side_row : rtx_wr_side_row_w3),
      .ram_wdata(rtx_side_wdata_w3),
      .ram_rdata(rtx_rd_side_data)
  );

  // Segment reads
  bk_rtx_rd u_rd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tx_rtx_seg_valid     (tx_rtx_seg_valid),
      .rtx_tx_seg_ready     (rtx_tx_seg_ready),
      .tx_rtx_seg_session   (tx_rtx_seg_session),
      .tx_rtx_seg_seq       (tx_rtx_seg_seq),
      .tx_rtx_seg_len       (tx_rtx_seg_len),
      .tx_rtx_seg_cancel    (tx_rtx_seg_cancel),
      .rtx_tx_sum_valid     (rtx_tx_sum_valid),
      .rtx_tx_sum           (rtx_tx_sum),
      .rtx_tx_row_valid     (rtx_tx_row_valid),
      .tx_rtx_row_ready     (tx_rtx_row_ready),
      .rtx_tx_row_data      (rtx_tx_row_data),
      .rtx_tx_row_skip      (rtx_tx_row_skip),
      .rtx_tx_row_last      (rtx_tx_row_last),
      .cfg_ses_part_base    (rtx_part_base_fq),
      .cfg_ses_part_size    (rtx_part_size_fq),
      .rtx_ses_lap          (rtx_ses_lap),
      .rtx_rd_lane_en       (rtx_rd_lane_en),
      .rtx_rd_lane_row      (rtx_rd_lane_row),
      .rtx_rd_lane_data     (rtx_rd_lane_data),
      .rtx_rd_side_en       (rtx_rd_side_en),
      .rtx_rd_side_row      (rtx_rd_side_row),
      .rtx_rd_side_data     (rtx_rd_side_data),
      .rtx_rd_wr_ready      (rtx_rd_wr_ready),
      .rtx_rd_slot_valid    (rtx_rd_slot_valid),
      .rtx_rd_slot_session  (rtx_rd_slot_session),
      .rtx_rd_slot_seq      (rtx_rd_slot_seq),
      .rtx_rd_retire_valid  (rtx_rd_retire_valid),
      .rtx_rd_retire_session(rtx_rd_retire_session)
  );

  // ACK pipeline: una in k1, lap start in k2 and k3
  reg                    rtx_ack_v_k1;
  reg [BK_SESSION_W-1:0] rtx_ack_ses_k1;
  reg [    BK_SEQ_W-1:0] rtx_ack_seq_k1;
  reg                    rtx_lap_v_k2;
  reg [BK_SESSION_W-1:0] rtx_lap_ses_k2;
  reg                    rtx_lap_v_k3;
  reg [BK_SESSION_W-1:0] rtx_lap_ses_k3;
  reg [    BK_SEQ_W-1:0] rtx_lap_dist_k3;
  reg [    BK_SEQ_W-1:0] rtx_lap_one_k3;
  reg [    BK_SEQ_W-1:0] rtx_lap_size_k3;
  wire                   rtx_lap_step_k3;
  reg                    rtx_ack_valid_e;
  reg [BK_SESSION_W-1:0] rtx_ack_session_e;
  reg [    BK_SEQ_W-1:0] rtx_ack_una_e;
  reg                    rtx_ack_all_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_ack_v_k1 <= 1'b0;
    end else begin
      rtx_ack_v_k1 <= trx_rtx_ack_valid;
    end
  end

  always @(posedge clk) begin
    if (trx_rtx_ack_valid) begin
      rtx_ack_ses_k1 <= trx_rtx_ack_session;
      rtx_ack_seq_k1 <= trx_rtx_ack_seq;
    end
  end

  // Move una, never past snd_max
  wire [BK_SEQ_W-1:0] rtx_ack_over_una_k1 = rtx_ack_seq_k1 - rtx_una_q[rtx_ack_ses_k1];
  wire [BK_SEQ_W-1:0] rtx_ack_over_max_k1 = rtx_ack_seq_k1 - rtx_max_q[rtx_ack_ses_k1];
  wire rtx_ack_beyond_k1 = !rtx_ack_over_max_k1[BK_SEQ_W-1] && (rtx_ack_over_max_k1 != 0);
  wire rtx_ack_move_k1 = rtx_ack_v_k1 && rtx_active_q[rtx_ack_ses_k1] &&
      !rtx_ack_over_una_k1[BK_SEQ_W-1] && (rtx_ack_over_una_k1 != 0);
  wire rtx_ack_adv_k1 = rtx_ack_move_k1 &&
      !(con_clear_valid && con_clear_session == rtx_ack_ses_k1) &&
      !(con_init_valid && con_init_session == rtx_ack_ses_k1);
  wire [BK_SEQ_W-1:0] rtx_ack_una_k1 = rtx_ack_beyond_k1 ? rtx_max_q[rtx_ack_ses_k1] : rtx_ack_seq_k1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_ack_valid_e   <= 1'b0;
      rtx_ack_session_e <= {BK_SESSION_W{1'b0}};
      rtx_ack_una_e     <= {BK_SEQ_W{1'b0}};
      rtx_ack_all_e     <= 1'b0;
      rtx_lap_v_k2      <= 1'b0;
      rtx_lap_ses_k2    <= {BK_SESSION_W{1'b0}};
    end else begin
      rtx_ack_valid_e   <= rtx_ack_adv_k1;
      rtx_ack_session_e <= rtx_ack_ses_k1;
      rtx_ack_una_e     <= rtx_ack_una_k1;
      rtx_ack_all_e     <= rtx_ack_beyond_k1 || ((rtx_ack_over_max_k1 == 0) && !rtx_fin_q[rtx_ack_ses_k1]);
      rtx_lap_v_k2      <= rtx_ack_adv_k1;
      rtx_lap_ses_k2    <= rtx_ack_ses_k1;
    end
  end

  // Step the lap start by one partition once una has passed it. The step is added to the lap
  // start as it stands in k2, so of two ACKs of one session in flight the later one, which saw
  // the newer una, writes last.
  // Select the partition size a stage ahead, so the add of k2 starts at flops
  reg [BK_RTX_SIZE_W-1:0] rtx_lap_bytes_k2;
  always @(posedge clk) begin
    rtx_lap_bytes_k2 <= {
      rtx_part_size_fq[BK_PART_SIZE_W*rtx_ack_ses_k1+:BK_PART_SIZE_W], {BK_PART_UNIT_W{1'b0}}
    };
  end

  // Read the lap start a stage ahead, taking the writes of that cycle in the order the pointer
  // state takes them. The una of k2 is the one this ACK wrote in k1, so it comes from
  // rtx_ack_una_e, and neither operand of the k2 adds passes a 64:1 select.
  reg [BK_SEQ_W-1:0] rtx_lap_start_k2;
  always @(posedge clk) begin
    if (con_init_valid && con_init_session == rtx_ack_ses_k1) begin
      rtx_lap_start_k2 <= con_init_iss1;
    end else if (con_clear_valid && con_clear_session == rtx_ack_ses_k1) begin
      rtx_lap_start_k2 <= {BK_SEQ_W{1'b0}};
    end else if (rtx_lap_step_k3 && rtx_lap_ses_k3 == rtx_ack_ses_k1) begin
      rtx_lap_start_k2 <= rtx_lap_one_k3;
    end else begin
      rtx_lap_start_k2 <= rtx_lap_q[rtx_ack_ses_k1];
    end
  end

  wire rtx_lap_kill_k2 = (con_init_valid && con_init_session == rtx_lap_ses_k2) ||
      (con_clear_valid && con_clear_session == rtx_lap_ses_k2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_lap_v_k3 <= 1'b0;
    end else begin
      rtx_lap_v_k3 <= rtx_lap_v_k2 && !rtx_lap_kill_k2;
    end
  end

  always @(posedge clk) begin
    rtx_lap_ses_k3 <= rtx_lap_ses_k2;
    rtx_lap_dist_k3 <= rtx_ack_una_e - rtx_lap_start_k2;
    rtx_lap_one_k3  <= rtx_lap_start_k2 + {{(BK_SEQ_W - BK_RTX_SIZE_W) {1'b0}}, rtx_lap_bytes_k2};
    rtx_lap_size_k3 <= {{(BK_SEQ_W - BK_RTX_SIZE_W) {1'b0}}, rtx_lap_bytes_k2};
  end

  // An open or clear of the session in k3 writes the lap start after the step, so the step's own
  // write needs no kill
  wire rtx_lap_past_one_k3 = rtx_lap_dist_k3 >= rtx_lap_size_k3;
  assign rtx_lap_step_k3 = rtx_lap_v_k3 && rtx_lap_past_one_k3;

  // Commit pipeline: end in m1, snd_max in m2
  reg rtx_cmt_v_m1;
  reg [BK_SESSION_W-1:0] rtx_cmt_ses_m1;
  reg [BK_SEQ_W-1:0] rtx_cmt_seq_m1;
  reg [BK_LEN_W-1:0] rtx_cmt_len_m1;
  reg rtx_cmt_retx_m1;
  reg rtx_cmt_fin_m1;
  reg rtx_cmt_v_m2;
  reg [BK_SESSION_W-1:0] rtx_cmt_ses_m2;
  reg [BK_SEQ_W-1:0] rtx_cmt_end_m2;
  reg [BK_SEQ_W-1:0] rtx_cmt_una_m2;
  reg [BK_SEQ_W-1:0] rtx_cmt_max_m2;
  reg rtx_cmt_retx_m2;
  reg rtx_cmt_fin_m2;
  reg rtx_cmt_valid_e;
  reg [BK_SESSION_W-1:0] rtx_cmt_session_e;
  reg [BK_SEQ_W-1:0] rtx_cmt_end_e;
  reg rtx_cmt_ext_e;
  reg rtx_cmt_retx_e;
  reg rtx_cmt_fin_e;
  reg rtx_cmt_live_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_cmt_v_m1 <= 1'b0;
      rtx_cmt_v_m2 <= 1'b0;
    end else begin
      rtx_cmt_v_m1 <= sch_rtx_commit_valid;
      rtx_cmt_v_m2 <= rtx_cmt_v_m1;
    end
  end

  always @(posedge clk) begin
    if (sch_rtx_commit_valid) begin
      rtx_cmt_ses_m1  <= sch_rtx_commit_session;
      rtx_cmt_seq_m1  <= sch_rtx_commit_seq;
      rtx_cmt_len_m1  <= sch_rtx_commit_len;
      rtx_cmt_retx_m1 <= sch_rtx_commit_retx;
      rtx_cmt_fin_m1  <= sch_rtx_commit_fin;
    end
    rtx_cmt_ses_m2  <= rtx_cmt_ses_m1;
    rtx_cmt_end_m2  <= rtx_cmt_seq_m1 + {{(BK_SEQ_W - BK_LEN_W) {1'b0}}, rtx_cmt_len_m1};
    rtx_cmt_retx_m2 <= rtx_cmt_retx_m1;
    rtx_cmt_fin_m2  <= rtx_cmt_fin_m1;
  end

  wire [BK_SEQ_W-1:0] rtx_cmt_over_m2 = rtx_cmt_end_m2 - rtx_cmt_max_m2;
  wire rtx_cmt_ext_m2 = !rtx_cmt_over_m2[BK_SEQ_W-1] && (rtx_cmt_over_m2 != 0);

  // A commit whose bytes, or whose FIN, are all acknowledged already must not start the timer
  wire [BK_SEQ_W-1:0] rtx_cmt_past_una_m2 = rtx_cmt_end_m2 - rtx_cmt_una_m2;
  wire rtx_cmt_live_m2 = rtx_cmt_fin_m2 ? !rtx_fin_acked_q[rtx_cmt_ses_m2] :
      (!rtx_cmt_past_una_m2[BK_SEQ_W-1] && (rtx_cmt_past_una_m2 != 0));

  // Take the commit without an open or clear of its session for the pointer writes and the
  // forward below. That open or clear writes the same state after it, and the session events of
  // bk_con stay off the long selects. The ACK's una write does the same.
  wire rtx_cmt_keep_m2 = rtx_cmt_v_m2 && rtx_active_q[rtx_cmt_ses_m2];
  wire rtx_cmt_take_m2 = rtx_cmt_keep_m2 &&
      !(con_clear_valid && con_clear_session == rtx_cmt_ses_m2) &&
      !(con_init_valid && con_init_session == rtx_cmt_ses_m2);

  // Read una and snd_max of the session a stage ahead, taking the writes of that cycle in the
  // order the pointer state takes them, so the compares of m2 start at flops
  always @(posedge clk) begin
    if (con_init_valid && con_init_session == rtx_cmt_ses_m1) begin
      rtx_cmt_una_m2 <= con_init_iss1;
      rtx_cmt_max_m2 <= con_init_iss1;
    end else if (con_clear_valid && con_clear_session == rtx_cmt_ses_m1) begin
      rtx_cmt_una_m2 <= {BK_SEQ_W{1'b0}};
      rtx_cmt_max_m2 <= {BK_SEQ_W{1'b0}};
    end else begin
      rtx_cmt_una_m2 <= (rtx_ack_move_k1 && rtx_ack_ses_k1 == rtx_cmt_ses_m1) ? rtx_ack_una_k1 :
          rtx_una_q[rtx_cmt_ses_m1];
      rtx_cmt_max_m2 <= (rtx_cmt_keep_m2 && rtx_cmt_ext_m2 && rtx_cmt_ses_m2 == rtx_cmt_ses_m1) ?
          rtx_cmt_end_m2 : rtx_max_q[rtx_cmt_ses_m1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_cmt_valid_e   <= 1'b0;
      rtx_cmt_session_e <= {BK_SESSION_W{1'b0}};
      rtx_cmt_end_e     <= {BK_SEQ_W{1'b0}};
      rtx_cmt_ext_e     <= 1'b0;
      rtx_cmt_retx_e    <= 1'b0;
      rtx_cmt_fin_e     <= 1'b0;
      rtx_cmt_live_e    <= 1'b0;
    end else begin
      rtx_cmt_valid_e   <= rtx_cmt_take_m2;
      rtx_cmt_session_e <= rtx_cmt_ses_m2;
      rtx_cmt_end_e     <= rtx_cmt_end_m2;
      rtx_cmt_ext_e     <= rtx_cmt_ext_m2 || (rtx_cmt_fin_m2 && !rtx_cmt_retx_m2);
      rtx_cmt_retx_e    <= rtx_cmt_retx_m2;
      rtx_cmt_fin_e     <= rtx_cmt_fin_m2;
      rtx_cmt_live_e    <= rtx_cmt_live_m2;
    end
  end

  // Session pointer state; later statements win
  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_active_q <= {BK_SESSIONS{1'b0}};
      rtx_fin_q    <= {BK_SESSIONS{1'b0}};
      rtx_fin_acked_q <= {BK_SESSIONS{1'b0}};
      for (s = 0; s < BK_SESSIONS; s = s + 1) begin
        rtx_una_q[s]      <= {BK_SEQ_W{1'b0}};
        rtx_max_q[s]      <= {BK_SEQ_W{1'b0}};
        rtx_wr_q[s]       <= {BK_SEQ_W{1'b0}};
        rtx_lap_q[s]      <= {BK_SEQ_W{1'b0}};
        rtx_iss1_low_q[s] <= 5'd0;
        rtx_run_q[s]      <= {SumW{1'b0}};
      end
    end else begin
      if (rtx_wr_v_w3) begin
        rtx_run_q[rtx_wr_ses_w3] <= rtx_run_next_w3;
        rtx_wr_q[rtx_wr_ses_w3]  <= rtx_wr_q[rtx_wr_ses_w3] + {{(BK_SEQ_W - 6) {1'b0}}, rtx_wr_words_w3, 3'd0};
      end
      if (rtx_ack_move_k1) begin
        rtx_una_q[rtx_ack_ses_k1] <= rtx_ack_una_k1;
      end
      if (rtx_ack_move_k1 && rtx_ack_beyond_k1 && rtx_fin_q[rtx_ack_ses_k1]) begin
        rtx_fin_acked_q[rtx_ack_ses_k1] <= 1'b1;
      end
      if (rtx_lap_step_k3) begin
        rtx_lap_q[rtx_lap_ses_k3] <= rtx_lap_one_k3;
      end
      if (rtx_cmt_keep_m2 && rtx_cmt_ext_m2) begin
        rtx_max_q[rtx_cmt_ses_m2] <= rtx_cmt_end_m2;
      end
      if (rtx_cmt_keep_m2 && rtx_cmt_fin_m2) begin
        rtx_fin_q[rtx_cmt_ses_m2] <= 1'b1;
      end
      if (con_clear_valid) begin
        rtx_active_q[con_clear_session]   <= 1'b0;
        rtx_fin_q[con_clear_session]      <= 1'b0;
        rtx_fin_acked_q[con_clear_session] <= 1'b0;
        rtx_una_q[con_clear_session]      <= {BK_SEQ_W{1'b0}};
        rtx_max_q[con_clear_session]      <= {BK_SEQ_W{1'b0}};
        rtx_wr_q[con_clear_session]       <= {BK_SEQ_W{1'b0}};
        rtx_lap_q[con_clear_session]      <= {BK_SEQ_W{1'b0}};
        rtx_iss1_low_q[con_clear_session] <= 5'd0;
        rtx_run_q[con_clear_session]      <= {SumW{1'b0}};
      end
      if (con_init_valid) begin
        rtx_active_q[con_init_session]   <= 1'b1;
        rtx_fin_q[con_init_session]      <= 1'b0;
        rtx_fin_acked_q[con_init_session] <= 1'b0;
        rtx_una_q[con_init_session]      <= con_init_iss1;
        rtx_max_q[con_init_session]      <= con_init_iss1;
        rtx_wr_q[con_init_session]       <= con_init_iss1;
        rtx_lap_q[con_init_session]      <= con_init_iss1;
        rtx_iss1_low_q[con_init_session] <= con_init_iss1[4:0];
        rtx_run_q[con_init_session]      <= {SumW{1'b0}};
      end
    end
  end

  // Free base: una, or an open read's start if lower, rounded down to its row
  reg                        rtx_free_v_f2;
  reg     [BK_SESSION_W-1:0] rtx_free_ses_f2;
  reg     [    BK_SEQ_W-1:0] rtx_free_una_f2;
  reg                        rtx_free_v_f3;
  reg     [BK_SESSION_W-1:0] rtx_free_ses_f3;
  reg     [    BK_SEQ_W-1:0] rtx_free_una_f3;
  reg     [             4:0] rtx_free_iss1_f3;
  reg     [             2:0] rtx_free_open_f3;
  reg     [             2:0] rtx_free_borrow_f3;
  reg     [             2:0] rtx_free_neg0_f3;
  reg     [             2:0] rtx_free_neg1_f3;
  reg     [             2:0] rtx_free_order_borrow_f3;
  reg     [             2:0] rtx_free_order_neg0_f3;
  reg     [             2:0] rtx_free_order_neg1_f3;
  reg     [  3*BK_SEQ_W-1:0] rtx_free_start_f3;
  reg                        rtx_free_v_f4;
  reg     [BK_SESSION_W-1:0] rtx_free_ses_f4;
  reg     [    BK_SEQ_W-1:0] rtx_free_pos_f4;
  reg     [             4:0] rtx_free_iss1_f4;

  // Pick the lowest dirty session
  integer                    dirty_ses;
  reg                        rtx_pick_v_f1;
  reg     [BK_SESSION_W-1:0] rtx_pick_f1;
  always @(*) begin
    rtx_pick_v_f1 = 1'b0;
    rtx_pick_f1   = {BK_SESSION_W{1'b0}};
    for (dirty_ses = BK_SESSIONS - 1; dirty_ses >= 0; dirty_ses = dirty_ses - 1) begin
      if (rtx_dirty_q[dirty_ses]) begin
        rtx_pick_v_f1 = 1'b1;
        rtx_pick_f1   = dirty_ses[BK_SESSION_W-1:0];
      end
    end
  end

  wire [BK_SESSIONS-1:0] rtx_dirty_set = ({{(BK_SESSIONS - 1) {1'b0}}, rtx_ack_adv_k1} << rtx_ack_ses_k1) |
      ({{(BK_SESSIONS - 1) {1'b0}}, rtx_rd_retire_valid} << rtx_rd_retire_session) |
      ({{(BK_SESSIONS - 1) {1'b0}}, con_init_valid} << con_init_session);
  wire [BK_SESSIONS-1:0] rtx_dirty_take = {{(BK_SESSIONS - 1) {1'b0}}, rtx_pick_v_f1} << rtx_pick_f1;

  // Select una a stage ahead of the compares, taking a write in the same cycle as the pointer
  // state does, so the value equals a read of rtx_una_q in f2. An ACK of that cycle is only
  // marked here and taken from its own registers in f2, because its una is decided too late.
  reg [BK_SEQ_W-1:0] rtx_free_kept_f2;
  reg rtx_free_ack_f2;
  always @(posedge clk) begin
    if (con_init_valid && con_init_session == rtx_pick_f1) begin
      rtx_free_kept_f2 <= con_init_iss1;
    end else if (con_clear_valid && con_clear_session == rtx_pick_f1) begin
      rtx_free_kept_f2 <= {BK_SEQ_W{1'b0}};
    end else begin
      rtx_free_kept_f2 <= rtx_una_q[rtx_pick_f1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_free_ack_f2 <= 1'b0;
    end else begin
      rtx_free_ack_f2 <= rtx_ack_v_k1 && rtx_ack_ses_k1 == rtx_pick_f1 &&
          !(con_init_valid && con_init_session == rtx_pick_f1) &&
          !(con_clear_valid && con_clear_session == rtx_pick_f1);
    end
  end

  always @(*) begin
    rtx_free_una_f2 = (rtx_free_ack_f2 && rtx_ack_valid_e) ? rtx_ack_una_e : rtx_free_kept_f2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_dirty_q     <= {BK_SESSIONS{1'b0}};
      rtx_free_v_f2   <= 1'b0;
      rtx_free_ses_f2 <= {BK_SESSION_W{1'b0}};
    end else begin
      rtx_dirty_q     <= (rtx_dirty_q & ~rtx_dirty_take) | rtx_dirty_set;
      rtx_free_v_f2   <= rtx_pick_v_f1;
      rtx_free_ses_f2 <= rtx_pick_f1;
    end
  end

  // Compare open reads of the session, and a request waiting at the port, with una
  wire [3*BK_SEQ_W-1:0] rtx_free_start_f2 = {tx_rtx_seg_seq, rtx_rd_slot_seq};
  wire [2:0] rtx_free_open_f2 = {
    tx_rtx_seg_valid && tx_rtx_seg_session == rtx_free_ses_f2,
    rtx_rd_slot_valid[1] && rtx_rd_slot_session[2*BK_SESSION_W-1:BK_SESSION_W] == rtx_free_ses_f2,
    rtx_rd_slot_valid[0] && rtx_rd_slot_session[BK_SESSION_W-1:0] == rtx_free_ses_f2
  };
  // Take the sign of each difference in 16-bit halves: the lower half's borrow, and the upper
  // half's sign for either borrow. Of two starts below una the one with the lower gap is the
  // one the other lies ahead of, so their order needs no una.
  // Each sign is the top bits' difference and a compare of the bits below, because the
  // subtracts became ripple chains after the port's arrival.
  function automatic [2:0] rtx_free_sign;
    input [BK_SEQ_W-1:0] left;
    input [BK_SEQ_W-1:0] right;
    reg top;
    begin
      top = left[BK_SEQ_W-1] ^ right[BK_SEQ_W-1];
      rtx_free_sign = {
        left[HalfW-1:0] < right[HalfW-1:0],
        top ^ (left[BK_SEQ_W-2:HalfW] < right[BK_SEQ_W-2:HalfW]),
        top ^ (left[BK_SEQ_W-2:HalfW] <= right[BK_SEQ_W-2:HalfW])
      };
    end
  endfunction

  wire [BK_SEQ_W-1:0] rtx_free_start0_f2 = rtx_free_start_f2[BK_SEQ_W-1:0];
  wire [BK_SEQ_W-1:0] rtx_free_start1_f2 = rtx_free_start_f2[2*BK_SEQ_W-1:BK_SEQ_W];
  wire [BK_SEQ_W-1:0] rtx_free_start2_f2 = rtx_free_start_f2[3*BK_SEQ_W-1:2*BK_SEQ_W];
  wire [2:0] rtx_free_gap0_f2 = rtx_free_sign(rtx_free_start0_f2, rtx_free_una_f2);
  wire [2:0] rtx_free_gap1_f2 = rtx_free_sign(rtx_free_start1_f2, rtx_free_una_f2);
  wire [2:0] rtx_free_gap2_f2 = rtx_free_sign(rtx_free_start2_f2, rtx_free_una_f2);
  wire [2:0] rtx_free_order01_f2 = rtx_free_sign(rtx_free_start1_f2, rtx_free_start0_f2);
  wire [2:0] rtx_free_order02_f2 = rtx_free_sign(rtx_free_start2_f2, rtx_free_start0_f2);
  wire [2:0] rtx_free_order12_f2 = rtx_free_sign(rtx_free_start2_f2, rtx_free_start1_f2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_free_v_f3 <= 1'b0;
    end else begin
      rtx_free_v_f3 <= rtx_free_v_f2 && rtx_active_q[rtx_free_ses_f2] &&
          !(con_clear_valid && con_clear_session == rtx_free_ses_f2) &&
          !(con_init_valid && con_init_session == rtx_free_ses_f2);
    end
  end

  always @(posedge clk) begin
    rtx_free_ses_f3   <= rtx_free_ses_f2;
    rtx_free_una_f3   <= rtx_free_una_f2;
    rtx_free_iss1_f3  <= rtx_iss1_low_q[rtx_free_ses_f2];
    rtx_free_open_f3 <= rtx_free_open_f2;
    rtx_free_borrow_f3 <= {rtx_free_gap2_f2[2], rtx_free_gap1_f2[2], rtx_free_gap0_f2[2]};
    rtx_free_neg0_f3 <= {rtx_free_gap2_f2[1], rtx_free_gap1_f2[1], rtx_free_gap0_f2[1]};
    rtx_free_neg1_f3 <= {rtx_free_gap2_f2[0], rtx_free_gap1_f2[0], rtx_free_gap0_f2[0]};
    rtx_free_order_borrow_f3 <= {
      rtx_free_order12_f2[2], rtx_free_order02_f2[2], rtx_free_order01_f2[2]
    };
    rtx_free_order_neg0_f3 <= {
      rtx_free_order12_f2[1], rtx_free_order02_f2[1], rtx_free_order01_f2[1]
    };
    rtx_free_order_neg1_f3 <= {
      rtx_free_order12_f2[0], rtx_free_order02_f2[0], rtx_free_order01_f2[0]
    };
    rtx_free_start_f3 <= rtx_free_start_f2;
  end

  // Take the lowest start below una. Gaps below una are all negative, so of two such starts the
  // lower one has the other at or ahead of it.
  wire [2:0] rtx_free_below_f3 = rtx_free_open_f3 &
      ((rtx_free_borrow_f3 & rtx_free_neg1_f3) | (~rtx_free_borrow_f3 & rtx_free_neg0_f3));
  wire [2:0] rtx_free_ahead_f3 = (rtx_free_order_borrow_f3 & ~rtx_free_order_neg1_f3) |
      (~rtx_free_order_borrow_f3 & ~rtx_free_order_neg0_f3);
  wire rtx_free_take0_f3 = rtx_free_below_f3[0] && (!rtx_free_below_f3[1] || rtx_free_ahead_f3[0]) &&
      (!rtx_free_below_f3[2] || rtx_free_ahead_f3[1]);
  wire rtx_free_take1_f3 = rtx_free_below_f3[1] && (!rtx_free_below_f3[2] || rtx_free_ahead_f3[2]);
  wire [BK_SEQ_W-1:0] rtx_free_low_f3 =
      rtx_free_take0_f3 ? rtx_free_start_f3[BK_SEQ_W-1:0] :
      rtx_free_take1_f3 ? rtx_free_start_f3[2*BK_SEQ_W-1:BK_SEQ_W] :
      rtx_free_below_f3[2] ? rtx_free_start_f3[3*BK_SEQ_W-1:2*BK_SEQ_W] : rtx_free_una_f3;

  // Drop an event whose session is cleared or opened again on its way out
  wire rtx_free_kill_f3 = (con_clear_valid && con_clear_session == rtx_free_ses_f3) ||
      (con_init_valid && con_init_session == rtx_free_ses_f3);
  wire rtx_free_kill_f4 = (con_clear_valid && con_clear_session == rtx_free_ses_f4) ||
      (con_init_valid && con_init_session == rtx_free_ses_f4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_free_v_f4 <= 1'b0;
    end else begin
      rtx_free_v_f4 <= rtx_free_v_f3 && !rtx_free_kill_f3;
    end
  end

  always @(posedge clk) begin
    rtx_free_ses_f4  <= rtx_free_ses_f3;
    rtx_free_pos_f4  <= rtx_free_low_f3;
    rtx_free_iss1_f4 <= rtx_free_iss1_f3;
  end

  // Round down to the row, counted in stream offset
  wire [4:0] rtx_free_into_row_f4 = rtx_free_pos_f4[4:0] - rtx_free_iss1_f4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_ing_free_valid   <= 1'b0;
      rtx_ing_free_session <= {BK_SESSION_W{1'b0}};
      rtx_ing_free_seq     <= {BK_SEQ_W{1'b0}};
    end else begin
      rtx_ing_free_valid   <= rtx_free_v_f4 && !rtx_free_kill_f4;
      rtx_ing_free_session <= rtx_free_ses_f4;
      rtx_ing_free_seq     <= rtx_free_pos_f4 - {{(BK_SEQ_W - 5) {1'b0}}, rtx_free_into_row_f4};
    end
  end

  // Timers
  bk_rtx_tmr u_tmr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .time_clock_ns         (time_clock_ns),
      .cfg_ses_min_rto_ns    (rtx_min_rto_fq),
      .cfg_ses_max_rto_ns    (rtx_max_rto_fq),
      .cfg_data_retries      (cfg_data_retries),
      .trx_snd_wnd           (rtx_snd_wnd_fq),
      .rtx_ses_active        (rtx_active_q),
      .rtx_ses_una           (rtx_ses_una),
      .rtx_ses_snd_max       (rtx_ses_snd_max),
      .rtx_ses_wr            (rtx_ses_wr),
      .con_init_valid        (con_init_valid),
      .con_init_session      (con_init_session),
      .con_clear_valid       (con_clear_valid),
      .con_clear_session     (con_clear_session),
      .trx_rtx_ack_valid     (trx_rtx_ack_valid),
      .trx_rtx_ack_session   (trx_rtx_ack_session),
      .trx_rtx_zero_valid    (trx_rtx_zero_valid),
      .rtx_ack_session_k1    (rtx_ack_ses_k1),
      .rtx_ack_valid_e       (rtx_ack_valid_e),
      .rtx_ack_session_e     (rtx_ack_session_e),
      .rtx_ack_una_e         (rtx_ack_una_e),
      .rtx_ack_all_e         (rtx_ack_all_e),
      .rtx_cmt_valid_e       (rtx_cmt_valid_e),
      .rtx_cmt_session_e     (rtx_cmt_session_e),
      .rtx_cmt_end_e         (rtx_cmt_end_e),
      .rtx_cmt_ext_e         (rtx_cmt_ext_e),
      .rtx_cmt_retx_e        (rtx_cmt_retx_e),
      .rtx_cmt_fin_e         (rtx_cmt_fin_e),
      .rtx_cmt_live_e        (rtx_cmt_live_e),
      .rtx_sch_rewind_valid  (rtx_sch_rewind_valid),
      .rtx_sch_rewind_session(rtx_sch_rewind_session),
      .rtx_sch_probe         (rtx_sch_probe),
      .rtx_con_giveup_valid  (rtx_con_giveup_valid),
      .rtx_con_giveup_session(rtx_con_giveup_session),
      .rtx_cnt_valid         (rtx_cnt_valid),
      .rtx_cnt_session       (rtx_cnt_session),
      .rtx_cnt_id            (rtx_cnt_id),
      .rtx_cnt_amount        (rtx_cnt_amount)
  );

endmodule
