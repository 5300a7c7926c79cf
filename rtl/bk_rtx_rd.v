// Retransmission segment reader

module bk_rtx_rd (
    input  wire          clk,
    input  wire          rst_n,
    // segment requests
    input  wire          tx_rtx_seg_valid,
    output reg           rtx_tx_seg_ready,
    input  wire [   5:0] tx_rtx_seg_session,
    input  wire [  31:0] tx_rtx_seg_seq,
    input  wire [  13:0] tx_rtx_seg_len,
    input  wire          tx_rtx_seg_cancel,
    // payload sum
    output reg           rtx_tx_sum_valid,
    output reg  [  15:0] rtx_tx_sum,
    // rows
    output wire          rtx_tx_row_valid,
    input  wire          tx_rtx_row_ready,
    output wire [ 255:0] rtx_tx_row_data,
    output wire [   4:0] rtx_tx_row_skip,
    output wire          rtx_tx_row_last,
    // partitions and lap starts
    input  wire [ 383:0] cfg_ses_part_base,
    input  wire [ 447:0] cfg_ses_part_size,
    input  wire [2047:0] rtx_ses_lap,
    // data lanes
    output wire          rtx_rd_lane_en,
    output wire [  12:0] rtx_rd_lane_row,
    input  wire [ 255:0] rtx_rd_lane_data,
    // prefix sums
    output wire          rtx_rd_side_en,
    output wire [  12:0] rtx_rd_side_row,
    input  wire [  15:0] rtx_rd_side_data,
    // writes allowed, and open reads
    output reg           rtx_rd_wr_ready,
    output wire [   1:0] rtx_rd_slot_valid,
    output wire [  11:0] rtx_rd_slot_session,
    output wire [  63:0] rtx_rd_slot_seq,
    output reg           rtx_rd_retire_valid,
    output reg  [   5:0] rtx_rd_retire_session
);

  // Shared constants, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_rtx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RowHiW = BK_RTX_ROW_W + 1;
  localparam integer QueueW = 3;
  localparam integer WideW = 23;
  localparam [QueueW:0] RowqDepth = BK_RTX_ROWQ_DEPTH[QueueW:0];

  // Read slots
  reg  [     BK_RTX_SLOTS-1:0] rtx_slot_v_q;
  reg  [     BK_RTX_SLOTS-1:0] rtx_slot_ready_q;
  reg  [     BK_RTX_SLOTS-1:0] rtx_slot_cancel_q;
  reg  [     BK_RTX_SLOTS-1:0] rtx_slot_first_q;
  reg  [     BK_SESSION_W-1:0] rtx_slot_session_q[     0:BK_RTX_SLOTS-1];
  reg  [         BK_SEQ_W-1:0] rtx_slot_seq_q    [     0:BK_RTX_SLOTS-1];
  reg  [     BK_RTX_ROW_W-1:0] rtx_slot_row_q    [     0:BK_RTX_SLOTS-1];
  reg  [   BK_RTX_NROWS_W-1:0] rtx_slot_left_q   [     0:BK_RTX_SLOTS-1];
  reg  [                  4:0] rtx_slot_skip_q   [     0:BK_RTX_SLOTS-1];
  reg  [     BK_RTX_ROW_W-1:0] rtx_slot_lo_row_q [     0:BK_RTX_SLOTS-1];
  reg  [           RowHiW-1:0] rtx_slot_hi_row_q [     0:BK_RTX_SLOTS-1];
  reg                          rtx_alloc_q;
  reg                          rtx_head_q;

  // Sum pipeline
  reg                          rtx_sum_v_s1;
  reg                          rtx_sum_v_s2;
  reg                          rtx_sum_v_s3;
  reg                          rtx_sum_v_s4;
  reg                          rtx_sum_v_s5;
  reg                          rtx_sum_v_s6;
  reg                          rtx_sum_v_s7;
  reg                          rtx_slot_s1;
  reg                          rtx_slot_s2;
  reg                          rtx_slot_s3;
  reg                          rtx_slot_s4;
  reg                          rtx_slot_s5;
  reg                          rtx_slot_s6;
  reg                          rtx_slot_s7;
  reg  [     BK_RTX_MAP_W-1:0] rtx_seq_s1;
  reg  [         BK_LEN_W-1:0] rtx_len_s1;
  reg  [     BK_RTX_MAP_W-1:0] rtx_lap_s1;
  reg  [     BK_SESSION_W-1:0] rtx_ses_s1;
  reg  [     BK_RTX_MAP_W-1:0] rtx_dist_a_s2;
  reg  [     BK_RTX_MAP_W-1:0] rtx_dist_e_s2;
  reg  [   BK_RTX_NROWS_W-1:0] rtx_nrows_s2;
  reg  [     BK_RTX_OFF_W-1:0] rtx_lo_s2;
  reg  [    BK_RTX_SIZE_W-1:0] rtx_size_s2;
  reg  [     BK_RTX_ROW_W-1:0] rtx_lo_row_s2;
  reg  [     BK_RTX_ROW_W-1:0] rtx_row_a_s3;
  reg  [     BK_RTX_ROW_W-1:0] rtx_row_e_s3;
  reg  [                  4:0] rtx_skip_s3;
  reg  [                  4:0] rtx_last_s3;
  reg  [   BK_RTX_NROWS_W-1:0] rtx_nrows_s3;
  reg  [     BK_RTX_ROW_W-1:0] rtx_lo_row_s3;
  reg  [           RowHiW-1:0] rtx_hi_row_s3;
  reg  [     BK_RTX_ROW_W-1:0] rtx_row_a_s4;
  reg  [     BK_RTX_ROW_W-1:0] rtx_row_e_s4;
  reg  [                  4:0] rtx_skip_s4;
  reg  [                  4:0] rtx_last_s4;
  reg  [     BK_RTX_ROW_W-1:0] rtx_row_e_s5;
  reg  [                  4:0] rtx_last_s5;
  reg                          rtx_odd_s5;
  reg  [     BK_RTX_RAW_W-1:0] rtx_part_a_s5;
  reg                          rtx_odd_s6;
  reg  [     BK_RTX_RAW_W-1:0] rtx_part_e_s6;
  reg  [       BK_RTX_RAW_W:0] rtx_pref_a_s6;
  reg                          rtx_odd_s7;
  reg  [            WideW-1:0] rtx_wide_s7;

  // Row streaming
  reg                          rtx_issue_q;
  reg  [     BK_RTX_ROW_W-1:0] rtx_issue_row_q;
  reg                          rtx_issue_first_q;
  reg                          rtx_issue_last_q;
  reg  [                  4:0] rtx_issue_skip_q;
  reg                          rtx_ret_q;
  reg                          rtx_ret_first_q;
  reg                          rtx_ret_last_q;
  reg  [                  4:0] rtx_ret_skip_q;

  // Row queue
  reg  [      BK_STREAM_W-1:0] rtx_rowq_data_q   [0:BK_RTX_ROWQ_DEPTH-1];
  reg  [                  4:0] rtx_rowq_skip_q   [0:BK_RTX_ROWQ_DEPTH-1];
  reg  [BK_RTX_ROWQ_DEPTH-1:0] rtx_rowq_last_q;
  reg  [                  1:0] rtx_rowq_wr_q;
  reg  [                  1:0] rtx_rowq_rd_q;
  reg  [           QueueW-1:0] rtx_rowq_count_q;
  reg                          rtx_row_valid_q;
  reg  [      BK_STREAM_W-1:0] rtx_head_data_q;
  reg  [                  4:0] rtx_head_skip_q;
  reg                          rtx_head_last_q;

  wire                         rtx_seg_accept;
  wire                         rtx_cancel_slot;
  wire                         rtx_cancel_hit;
  wire                         rtx_pop;
  wire                         rtx_pop_last;
  wire                         rtx_retire;
  wire                         rtx_issue_next;
  wire                         rtx_push;
  wire                         rtx_head_v;
  wire [           QueueW-1:0] rtx_rowq_count_next;

  // Accept one request every other cycle while a slot is free. The ready is a flop, set from
  // the slot state of the next cycle below.
  assign rtx_seg_accept = tx_rtx_seg_valid && rtx_tx_seg_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_sum_v_s1 <= 1'b0;
    end else begin
      rtx_sum_v_s1 <= rtx_seg_accept;
    end
  end

  // Take the request every cycle, because s1 is read only behind rtx_sum_v_s1 and the valid
  // would otherwise gate these flops at the end of the input budget
  always @(posedge clk) begin
    rtx_slot_s1 <= rtx_alloc_q;
    rtx_ses_s1  <= tx_rtx_seg_session;
    rtx_seq_s1  <= tx_rtx_seg_seq[BK_RTX_MAP_W-1:0];
    rtx_len_s1  <= tx_rtx_seg_len;
    rtx_lap_s1  <= rtx_ses_lap[BK_SEQ_W*tx_rtx_seg_session+:BK_RTX_MAP_W];
  end

  // Select the session's partition from the registered session
  wire [BK_PART_BASE_W-1:0] rtx_base_s1 = cfg_ses_part_base[BK_PART_BASE_W*rtx_ses_s1+:BK_PART_BASE_W];
  wire [BK_PART_SIZE_W-1:0] rtx_units_s1 = cfg_ses_part_size[BK_PART_SIZE_W*rtx_ses_s1+:BK_PART_SIZE_W];
  wire [BK_RTX_OFF_W-1:0] rtx_lo_s1 = {rtx_base_s1, {BK_PART_UNIT_W{1'b0}}};
  wire [BK_RTX_SIZE_W-1:0] rtx_size_s1 = {rtx_units_s1, {BK_PART_UNIT_W{1'b0}}};
  wire [BK_RTX_ROW_W-1:0] rtx_lo_row_s1 = {rtx_base_s1, 7'd0};

  // Measure both ends from the lap start
  wire [BK_RTX_MAP_W-1:0] rtx_dist_a_s1 = rtx_seq_s1 - rtx_lap_s1;
  wire [BK_RTX_MAP_W-1:0] rtx_dist_e_s1 = rtx_seq_s1 +
      {{(BK_RTX_MAP_W - BK_LEN_W) {1'b0}}, rtx_len_s1} + ~rtx_lap_s1;
  // Low five bits of the span are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BK_LEN_W:0] rtx_span_s1 = {1'b0, rtx_len_s1} + {{(BK_LEN_W - 4) {1'b0}}, rtx_dist_a_s1[4:0]} + 15'd31;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_sum_v_s2 <= 1'b0;
    end else begin
      rtx_sum_v_s2 <= rtx_sum_v_s1;
    end
  end

  always @(posedge clk) begin
    rtx_slot_s2   <= rtx_slot_s1;
    rtx_dist_a_s2 <= rtx_dist_a_s1;
    rtx_dist_e_s2 <= rtx_dist_e_s1;
    rtx_nrows_s2  <= rtx_span_s1[BK_LEN_W:5];
    rtx_lo_s2     <= rtx_lo_s1;
    rtx_size_s2   <= rtx_size_s1;
    rtx_lo_row_s2 <= rtx_lo_row_s1;
  end

  // Add the partition's end in s2, where the base and size arrive from flops, because the
  // settings are sampled at the falling edge and s1 has half a period behind them
  wire [BK_PART_SIZE_W-1:0] rtx_end_units_s2 = {1'b0, rtx_lo_row_s2[BK_RTX_ROW_W-1:7]} +
      rtx_size_s2[BK_RTX_SIZE_W-1:BK_PART_UNIT_W];
  wire [RowHiW-1:0] rtx_hi_row_s2 = {rtx_end_units_s2, 7'd0};

  // Wrap into the partition by compare and subtract. The lap start trails una by at most one
  // partition, and only for the cycles after an ACK, while no write has used the space it frees.
  function automatic [BK_RTX_OFF_W-1:0] rtx_wrap;
    input [BK_RTX_MAP_W-1:0] distance;
    input [BK_RTX_SIZE_W-1:0] bytes;
    input [BK_RTX_OFF_W-1:0] lo;
    reg [BK_RTX_MAP_W-1:0] bytes_w;
    reg [BK_RTX_MAP_W-1:0] lo_w;
    reg [BK_RTX_MAP_W-1:0] below_one;
    // Only the offset bits of the pick are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [BK_RTX_MAP_W-1:0] pick;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      bytes_w = {{(BK_RTX_MAP_W - BK_RTX_SIZE_W) {1'b0}}, bytes};
      lo_w = {{(BK_RTX_MAP_W - BK_RTX_OFF_W) {1'b0}}, lo};
      below_one = distance - bytes_w;
      if (distance[BK_RTX_MAP_W-1]) begin
        pick = distance + bytes_w + lo_w;
      end else if (below_one[BK_RTX_MAP_W-1]) begin
        pick = distance + lo_w;
      end else begin
        pick = below_one + lo_w;
      end
      rtx_wrap = pick[BK_RTX_OFF_W-1:0];
    end
  endfunction

  wire [BK_RTX_OFF_W-1:0] rtx_abs_a_s2 = rtx_wrap(rtx_dist_a_s2, rtx_size_s2, rtx_lo_s2);
  wire [BK_RTX_OFF_W-1:0] rtx_abs_e_s2 = rtx_wrap(rtx_dist_e_s2, rtx_size_s2, rtx_lo_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_sum_v_s3 <= 1'b0;
      rtx_sum_v_s4 <= 1'b0;
      rtx_sum_v_s5 <= 1'b0;
      rtx_sum_v_s6 <= 1'b0;
      rtx_sum_v_s7 <= 1'b0;
    end else begin
      rtx_sum_v_s3 <= rtx_sum_v_s2;
      rtx_sum_v_s4 <= rtx_sum_v_s3;
      rtx_sum_v_s5 <= rtx_sum_v_s4;
      rtx_sum_v_s6 <= rtx_sum_v_s5;
      rtx_sum_v_s7 <= rtx_sum_v_s6;
    end
  end

  always @(posedge clk) begin
    rtx_slot_s3   <= rtx_slot_s2;
    rtx_row_a_s3  <= rtx_abs_a_s2[BK_RTX_OFF_W-1:5];
    rtx_row_e_s3  <= rtx_abs_e_s2[BK_RTX_OFF_W-1:5];
    rtx_skip_s3   <= rtx_abs_a_s2[4:0];
    rtx_last_s3   <= rtx_abs_e_s2[4:0];
    rtx_nrows_s3  <= rtx_nrows_s2;
    rtx_lo_row_s3 <= rtx_lo_row_s2;
    rtx_hi_row_s3 <= rtx_hi_row_s2;
  end

  always @(posedge clk) begin
    rtx_slot_s4  <= rtx_slot_s3;
    rtx_row_a_s4 <= rtx_row_a_s3;
    rtx_row_e_s4 <= rtx_row_e_s3;
    rtx_skip_s4  <= rtx_skip_s3;
    rtx_last_s4  <= rtx_last_s3;
  end

  // Sum the bytes of a row below a byte limit
  function automatic [BK_RTX_RAW_W-1:0] rtx_row_part;
    input [BK_STREAM_W-1:0] row;
    input [5:0] limit;
    integer i;
    reg [15:0] word;
    begin
      rtx_row_part = {BK_RTX_RAW_W{1'b0}};
      for (i = 0; i < 16; i = i + 1) begin
        word = {row[16*i+:8], row[16*i+8+:8]};
        if (limit <= {i[4:0], 1'b0}) begin
          word = 16'd0;
        end else if (limit == {i[4:0], 1'b1}) begin
          word[7:0] = 8'd0;
        end
        rtx_row_part = rtx_row_part + {{(BK_RTX_RAW_W - 16) {1'b0}}, word};
      end
    end
  endfunction

  // Take the partial row sums as the rows return
  always @(posedge clk) begin
    rtx_slot_s5   <= rtx_slot_s4;
    rtx_row_e_s5  <= rtx_row_e_s4;
    rtx_last_s5   <= rtx_last_s4;
    rtx_odd_s5    <= rtx_skip_s4[0];
    rtx_part_a_s5 <= rtx_row_part(rtx_rd_lane_data, {1'b0, rtx_skip_s4});
  end

  always @(posedge clk) begin
    rtx_slot_s6   <= rtx_slot_s5;
    rtx_odd_s6    <= rtx_odd_s5;
    rtx_part_e_s6 <= rtx_row_part(rtx_rd_lane_data, {1'b0, rtx_last_s5} + 6'd1);
    rtx_pref_a_s6 <= {1'b0, rtx_part_a_s5} + {{(BK_RTX_RAW_W - 15) {1'b0}}, rtx_rd_side_data};
  end

  // Subtract P(a) from P(b) with a multiple of 0xFFFF kept as bias so the result stays positive
  localparam [WideW-1:0] NegBias = 23'd4194240;
  wire [WideW-1:0] rtx_wide_s6 = {{(WideW - BK_RTX_RAW_W) {1'b0}}, rtx_part_e_s6} +
      {{(WideW - 16) {1'b0}}, rtx_rd_side_data} + NegBias +
      ~{{(WideW - BK_RTX_RAW_W - 1) {1'b0}}, rtx_pref_a_s6} + {{(WideW - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    rtx_slot_s7 <= rtx_slot_s6;
    rtx_odd_s7  <= rtx_odd_s6;
    rtx_wide_s7 <= rtx_wide_s6;
  end

  // Fold with an end-around carry, then swap for an odd start
  wire [16:0] rtx_fold_s7 = {1'b0, rtx_wide_s7[15:0]} + {10'd0, rtx_wide_s7[WideW-1:16]};
  wire [15:0] rtx_fold_inc_s7 = rtx_wide_s7[15:0] + {9'd0, rtx_wide_s7[WideW-1:16]} + 16'd1;
  wire [15:0] rtx_sum_s7 = rtx_fold_s7[16] ? rtx_fold_inc_s7 : rtx_fold_s7[15:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_tx_sum_valid <= 1'b0;
      rtx_tx_sum       <= 16'd0;
    end else begin
      rtx_tx_sum_valid <= rtx_sum_v_s7;
      if (rtx_sum_v_s7) begin
        rtx_tx_sum <= rtx_odd_s7 ? {rtx_sum_s7[7:0], rtx_sum_s7[15:8]} : rtx_sum_s7;
      end
    end
  end

  // Head slot control
  assign rtx_head_v = rtx_slot_v_q[rtx_head_q];
  assign rtx_pop = rtx_tx_row_valid && tx_rtx_row_ready;
  assign rtx_pop_last = rtx_pop && rtx_head_last_q;

  // Cancel the oldest read not already cancelled. A cancelled read still returns its sum and
  // retires once it reaches the head with its sum out.
  assign rtx_cancel_slot = rtx_slot_cancel_q[rtx_head_q] ? !rtx_head_q : rtx_head_q;
  assign rtx_cancel_hit = tx_rtx_seg_cancel && rtx_slot_v_q[rtx_cancel_slot] &&
      !rtx_slot_cancel_q[rtx_cancel_slot];
  assign rtx_retire = rtx_pop_last ||
      (rtx_head_v && rtx_slot_ready_q[rtx_head_q] && rtx_slot_cancel_q[rtx_head_q]) ||
      (rtx_cancel_hit && rtx_cancel_slot == rtx_head_q && rtx_slot_ready_q[rtx_head_q]);

  // Issue a row read for the head when the queue has room
  wire [QueueW:0] rtx_rowq_claim = {1'b0, rtx_rowq_count_q} + {3'd0, rtx_issue_q} + {3'd0, rtx_ret_q};
  assign rtx_issue_next = rtx_head_v && rtx_slot_ready_q[rtx_head_q] &&
      !rtx_slot_cancel_q[rtx_head_q] && (rtx_slot_left_q[rtx_head_q] != {BK_RTX_NROWS_W{1'b0}}) &&
      (rtx_rowq_claim < RowqDepth) && !rtx_sum_v_s2 && !rtx_sum_v_s3;

  wire [RowHiW-1:0] rtx_head_row_inc = {1'b0, rtx_slot_row_q[rtx_head_q]} + {{BK_RTX_ROW_W{1'b0}}, 1'b1};
  wire [BK_RTX_ROW_W-1:0] rtx_head_row_next = (rtx_head_row_inc == rtx_slot_hi_row_q[rtx_head_q]) ?
      rtx_slot_lo_row_q[rtx_head_q] : rtx_head_row_inc[BK_RTX_ROW_W-1:0];

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_slot_v_q      <= {BK_RTX_SLOTS{1'b0}};
      rtx_slot_ready_q  <= {BK_RTX_SLOTS{1'b0}};
      rtx_slot_cancel_q <= {BK_RTX_SLOTS{1'b0}};
      rtx_slot_first_q  <= {BK_RTX_SLOTS{1'b0}};
      rtx_alloc_q       <= 1'b0;
      rtx_head_q        <= 1'b0;
      for (slot = 0; slot < BK_RTX_SLOTS; slot = slot + 1) begin
        rtx_slot_session_q[slot] <= {BK_SESSION_W{1'b0}};
        rtx_slot_seq_q[slot]     <= {BK_SEQ_W{1'b0}};
        rtx_slot_row_q[slot]     <= {BK_RTX_ROW_W{1'b0}};
        rtx_slot_left_q[slot]    <= {BK_RTX_NROWS_W{1'b0}};
        rtx_slot_skip_q[slot]    <= 5'd0;
        rtx_slot_lo_row_q[slot]  <= {BK_RTX_ROW_W{1'b0}};
        rtx_slot_hi_row_q[slot]  <= {RowHiW{1'b0}};
      end
    end else begin
      // Open a slot on acceptance
      if (rtx_seg_accept) begin
        rtx_slot_v_q[rtx_alloc_q]       <= 1'b1;
        rtx_slot_ready_q[rtx_alloc_q]   <= 1'b0;
        rtx_slot_cancel_q[rtx_alloc_q]  <= 1'b0;
        rtx_slot_session_q[rtx_alloc_q] <= tx_rtx_seg_session;
        rtx_slot_seq_q[rtx_alloc_q]     <= tx_rtx_seg_seq;
        rtx_alloc_q                     <= !rtx_alloc_q;
      end

      // Fill in the rows once the mapping is known
      if (rtx_sum_v_s3) begin
        rtx_slot_row_q[rtx_slot_s3]    <= rtx_row_a_s3;
        rtx_slot_left_q[rtx_slot_s3]   <= rtx_nrows_s3;
        rtx_slot_skip_q[rtx_slot_s3]   <= rtx_skip_s3;
        rtx_slot_first_q[rtx_slot_s3]  <= 1'b1;
        rtx_slot_lo_row_q[rtx_slot_s3] <= rtx_lo_row_s3;
        rtx_slot_hi_row_q[rtx_slot_s3] <= rtx_hi_row_s3;
      end

      // Release the rows after the sum
      if (rtx_sum_v_s7) begin
        rtx_slot_ready_q[rtx_slot_s7] <= 1'b1;
      end

      // Step the head on every issued row
      if (rtx_issue_next) begin
        rtx_slot_row_q[rtx_head_q] <= rtx_head_row_next;
        rtx_slot_left_q[rtx_head_q]  <= rtx_slot_left_q[rtx_head_q] - {{(BK_RTX_NROWS_W - 1) {1'b0}}, 1'b1};
        rtx_slot_first_q[rtx_head_q] <= 1'b0;
      end

      // Mark a read cancelled before its sum is out
      if (rtx_cancel_hit && !rtx_slot_ready_q[rtx_cancel_slot]) begin
        rtx_slot_cancel_q[rtx_cancel_slot] <= 1'b1;
      end

      if (rtx_retire) begin
        rtx_slot_v_q[rtx_head_q]      <= 1'b0;
        rtx_slot_ready_q[rtx_head_q]  <= 1'b0;
        rtx_slot_cancel_q[rtx_head_q] <= 1'b0;
        rtx_head_q                    <= !rtx_head_q;
      end
    end
  end

  // Decide the head's row issue of the next cycle from the slot state as it is written, so
  // that both readies leave from flops. Only the fields the issue reads are followed, with the
  // writes of the block above in the same order.
  reg [BK_RTX_SLOTS-1:0] rtx_slot_v_next;
  reg [BK_RTX_SLOTS-1:0] rtx_slot_ready_next;
  reg [BK_RTX_SLOTS-1:0] rtx_slot_cancel_next;
  reg [BK_RTX_SLOTS-1:0] rtx_slot_rows_next;
  reg rtx_head_next;
  reg rtx_alloc_next;
  integer next_slot;
  always @(*) begin
    rtx_slot_v_next = rtx_slot_v_q;
    rtx_slot_ready_next = rtx_slot_ready_q;
    rtx_slot_cancel_next = rtx_slot_cancel_q;
    for (next_slot = 0; next_slot < BK_RTX_SLOTS; next_slot = next_slot + 1) begin
      rtx_slot_rows_next[next_slot] = rtx_slot_left_q[next_slot] != {BK_RTX_NROWS_W{1'b0}};
    end
    rtx_head_next = rtx_head_q;
    rtx_alloc_next = rtx_alloc_q;

    if (rtx_seg_accept) begin
      rtx_slot_v_next[rtx_alloc_q] = 1'b1;
      rtx_slot_ready_next[rtx_alloc_q] = 1'b0;
      rtx_slot_cancel_next[rtx_alloc_q] = 1'b0;
      rtx_alloc_next = !rtx_alloc_q;
    end
    if (rtx_sum_v_s3) begin
      rtx_slot_rows_next[rtx_slot_s3] = rtx_nrows_s3 != {BK_RTX_NROWS_W{1'b0}};
    end
    if (rtx_sum_v_s7) begin
      rtx_slot_ready_next[rtx_slot_s7] = 1'b1;
    end
    if (rtx_issue_next) begin
      rtx_slot_rows_next[rtx_head_q] = rtx_slot_left_q[rtx_head_q] !=
          {{(BK_RTX_NROWS_W - 1) {1'b0}}, 1'b1};
    end
    if (rtx_cancel_hit && !rtx_slot_ready_q[rtx_cancel_slot]) begin
      rtx_slot_cancel_next[rtx_cancel_slot] = 1'b1;
    end
    if (rtx_retire) begin
      rtx_slot_v_next[rtx_head_q] = 1'b0;
      rtx_slot_ready_next[rtx_head_q] = 1'b0;
      rtx_slot_cancel_next[rtx_head_q] = 1'b0;
      rtx_head_next = !rtx_head_q;
    end
  end

  // Stages s2 and s3 of the next cycle are s1 and s2 of this one
  wire [QueueW:0] rtx_rowq_claim_next = tx_rtx_seg_cancel ? {(QueueW + 1) {1'b0}} :
      {1'b0, rtx_rowq_count_next} + {3'd0, rtx_issue_next} + {3'd0, rtx_issue_q};
  wire rtx_issue_want_next = rtx_slot_v_next[rtx_head_next] && rtx_slot_ready_next[rtx_head_next] &&
      !rtx_slot_cancel_next[rtx_head_next] && rtx_slot_rows_next[rtx_head_next] &&
      (rtx_rowq_claim_next < RowqDepth);

  // Writes wait while a read needs the lanes next cycle or the prefix RAM three cycles on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_tx_seg_ready <= 1'b1;
      rtx_rd_wr_ready  <= 1'b1;
    end else begin
      rtx_tx_seg_ready <= !rtx_slot_v_next[rtx_alloc_next] && !rtx_seg_accept;
      rtx_rd_wr_ready  <= !(rtx_seg_accept || rtx_sum_v_s1 || rtx_sum_v_s2 || rtx_issue_want_next);
    end
  end

  // Report retired reads for the free base
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_rd_retire_valid   <= 1'b0;
      rtx_rd_retire_session <= {BK_SESSION_W{1'b0}};
    end else begin
      rtx_rd_retire_valid   <= rtx_retire;
      rtx_rd_retire_session <= rtx_slot_session_q[rtx_head_q];
    end
  end

  // Row reads in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_issue_q       <= 1'b0;
      rtx_issue_row_q   <= {BK_RTX_ROW_W{1'b0}};
      rtx_issue_first_q <= 1'b0;
      rtx_issue_last_q  <= 1'b0;
      rtx_issue_skip_q  <= 5'd0;
      rtx_ret_q         <= 1'b0;
      rtx_ret_first_q   <= 1'b0;
      rtx_ret_last_q    <= 1'b0;
      rtx_ret_skip_q    <= 5'd0;
    end else begin
      rtx_issue_q       <= rtx_issue_next && !tx_rtx_seg_cancel;
      rtx_issue_row_q   <= rtx_slot_row_q[rtx_head_q];
      rtx_issue_first_q <= rtx_slot_first_q[rtx_head_q];
      rtx_issue_last_q  <= rtx_slot_left_q[rtx_head_q] == {{(BK_RTX_NROWS_W - 1) {1'b0}}, 1'b1};
      rtx_issue_skip_q  <= rtx_slot_skip_q[rtx_head_q];
      rtx_ret_q         <= rtx_issue_q && !tx_rtx_seg_cancel;
      rtx_ret_first_q   <= rtx_issue_first_q;
      rtx_ret_last_q    <= rtx_issue_last_q;
      rtx_ret_skip_q    <= rtx_issue_skip_q;
    end
  end

  // Row queue, flushed on cancel
  assign rtx_push = rtx_ret_q && !tx_rtx_seg_cancel;
  assign rtx_rowq_count_next = rtx_rowq_count_q + {2'd0, rtx_push} - {2'd0, rtx_pop};
  wire [1:0] rtx_rowq_rd_next = rtx_rowq_rd_q + 2'd1;
  wire rtx_head_fill = rtx_push && (rtx_rowq_count_q == {{(QueueW - 1) {1'b0}}, rtx_pop});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_rowq_wr_q    <= 2'd0;
      rtx_rowq_rd_q    <= 2'd0;
      rtx_rowq_count_q <= {QueueW{1'b0}};
      rtx_rowq_last_q  <= {BK_RTX_ROWQ_DEPTH{1'b0}};
    end else if (tx_rtx_seg_cancel) begin
      rtx_rowq_wr_q    <= 2'd0;
      rtx_rowq_rd_q    <= 2'd0;
      rtx_rowq_count_q <= {QueueW{1'b0}};
    end else begin
      if (rtx_push) begin
        rtx_rowq_last_q[rtx_rowq_wr_q] <= rtx_ret_last_q;
        rtx_rowq_wr_q                  <= rtx_rowq_wr_q + 2'd1;
      end
      if (rtx_pop) begin
        rtx_rowq_rd_q <= rtx_rowq_rd_next;
      end
      rtx_rowq_count_q <= rtx_rowq_count_next;
    end
  end

  wire [4:0] rtx_push_skip = rtx_ret_first_q ? rtx_ret_skip_q : 5'd0;

  always @(posedge clk) begin
    if (rtx_push) begin
      rtx_rowq_data_q[rtx_rowq_wr_q] <= rtx_rd_lane_data;
      rtx_rowq_skip_q[rtx_rowq_wr_q] <= rtx_push_skip;
    end
  end

  // Keep a copy of the queue head in flops, so the row outputs leave from registers and not
  // through the read pointer's 4:1 select. A push into a queue that is empty after this cycle's
  // pop goes straight to the copy, and a pop takes the entry behind the head.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_row_valid_q <= 1'b0;
      rtx_head_last_q <= 1'b0;
    end else begin
      rtx_row_valid_q <= !tx_rtx_seg_cancel && (rtx_rowq_count_next != {QueueW{1'b0}});
      if (rtx_head_fill) begin
        rtx_head_last_q <= rtx_ret_last_q;
      end else if (rtx_pop) begin
        rtx_head_last_q <= rtx_rowq_last_q[rtx_rowq_rd_next];
      end
    end
  end

  always @(posedge clk) begin
    if (rtx_head_fill) begin
      rtx_head_data_q <= rtx_rd_lane_data;
      rtx_head_skip_q <= rtx_push_skip;
    end else if (rtx_pop) begin
      rtx_head_data_q <= rtx_rowq_data_q[rtx_rowq_rd_next];
      rtx_head_skip_q <= rtx_rowq_skip_q[rtx_rowq_rd_next];
    end
  end

  assign rtx_tx_row_valid = rtx_row_valid_q;
  assign rtx_tx_row_data = rtx_head_data_q;
  assign rtx_tx_row_skip = rtx_head_skip_q;
  assign rtx_tx_row_last = rtx_head_last_q;

  // Lane and prefix-sum reads. The sum pipeline and the streamer never read in the same cycle.
  assign rtx_rd_lane_en = rtx_sum_v_s3 || rtx_sum_v_s4 || rtx_issue_q;
  assign rtx_rd_lane_row = rtx_sum_v_s3 ? rtx_row_a_s3 : rtx_sum_v_s4 ? rtx_row_e_s4 : rtx_issue_row_q;
  assign rtx_rd_side_en = rtx_sum_v_s4 || rtx_sum_v_s5;
  assign rtx_rd_side_row = rtx_sum_v_s4 ? rtx_row_a_s4 : rtx_row_e_s5;


  assign rtx_rd_slot_valid = rtx_slot_v_q;
  assign rtx_rd_slot_session = {rtx_slot_session_q[1], rtx_slot_session_q[0]};
  assign rtx_rd_slot_seq = {rtx_slot_seq_q[1], rtx_slot_seq_q[0]};

endmodule
