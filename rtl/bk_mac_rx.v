// MAC receive engine

module bk_mac_rx (
    input  wire        mac_clk,
    input  wire        mac_rst_n,
    input  wire        rx_run,
    input  wire [63:0] xgmii_rxd,
    input  wire [ 7:0] xgmii_rxc,
    input  wire [ 4:0] rx_fifo_free,
    output wire        rx_fifo_push,
    output wire [72:0] rx_fifo_data,
    output wire        rx_frame_open
);

  // Shared constants, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_mac_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [63:0] PREAMBLE_BEAT = {BK_XG_SFD, {6{BK_XG_PREAMBLE}}, BK_XG_START};
  localparam [BK_RXST_W-1:0] RX_JOINED_STATUS = 1 << BK_RXST_OVERFLOW;

  // Register the line
  reg [63:0] rxd_r0_q;
  reg [ 7:0] rxc_r0_q;

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      rxc_r0_q <= 8'hFF;
    end else begin
      rxc_r0_q <= xgmii_rxc;
    end
  end

  always @(posedge mac_clk) begin
    rxd_r0_q <= xgmii_rxd;
  end

  // Find a start character in the newest beat, once it holds a sample of
  // the line rather than the reset value
  reg [1:0] warm_q;

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      warm_q <= 2'b00;
    end else begin
      warm_q <= {warm_q[0], 1'b1};
    end
  end

  wire        start_lane0 = warm_q[0] && rxc_r0_q[0] && (rxd_r0_q[7:0] == BK_XG_START);
  wire        start_lane4 = warm_q[0] && rxc_r0_q[4] && (rxd_r0_q[39:32] == BK_XG_START);

  // Realign a lane-4 frame to lane 0. The aligned beat is registered from the
  // next alignment rather than muxed after lane4_q, to keep that fan-out off
  // the path into the CRC.
  reg         lane4_q;
  reg         lane4_next;
  reg  [63:0] beat_data_q;
  reg  [ 7:0] beat_ctrl_q;
  wire [95:0] window_data_next = {xgmii_rxd[31:0], rxd_r0_q};
  wire [11:0] window_ctrl_next = {xgmii_rxc[3:0], rxc_r0_q};

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      beat_ctrl_q <= 8'hFF;
    end else begin
      beat_ctrl_q <= lane4_next ? window_ctrl_next[11:4] : window_ctrl_next[7:0];
    end
  end

  always @(posedge mac_clk) begin
    beat_data_q <= lane4_next ? window_data_next[95:32] : window_data_next[63:0];
  end

  // Classify the control lanes of the aligned beat
  reg           end_found;
  reg     [3:0] end_lane;
  reg           error_before_end;
  integer       lane;

  always @* begin
    end_found        = 1'b0;
    end_lane         = 4'd8;
    error_before_end = 1'b0;
    for (lane = 7; lane >= 0; lane = lane - 1) begin
      if (beat_ctrl_q[lane] && beat_data_q[8*lane+:8] != BK_XG_ERROR) begin
        end_found = 1'b1;
        end_lane  = lane[3:0];
      end
    end
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (beat_ctrl_q[lane] && lane < end_lane) begin
        error_before_end = 1'b1;
      end
    end
  end

  wire end_not_term = end_found && (beat_data_q[8*end_lane[2:0]+:8] != BK_XG_TERM);
  wire char_now = error_before_end || end_not_term;

  // Track the frame and emit beats one behind the line
  reg [1:0] state_q;
  reg [BK_MAC_BEAT_W-1:0] beats_q;
  reg char_err_q;
  reg hold_valid_q;
  reg [63:0] hold_data_q;
  reg pend_valid_q;
  reg [63:0] pend_data_q;
  reg [3:0] pend_bytes_q;

  reg [1:0] state_next;
  reg [BK_MAC_BEAT_W-1:0] beats_next;
  reg char_err_next;
  reg hold_valid_next;
  reg pend_valid_next;
  reg crc_load;
  reg crc_init;
  reg [3:0] crc_bytes;
  reg emit_valid;
  reg [63:0] emit_data;
  reg [3:0] emit_bytes;
  reg emit_last;
  reg mark_valid;
  reg mark_length;
  reg mark_char;
  reg mark_cut;

  wire next_start = rx_run && (start_lane4 || (start_lane0 && !lane4_q));

  always @* begin
    state_next      = state_q;
    lane4_next      = lane4_q;
    beats_next      = beats_q;
    char_err_next   = char_err_q;
    hold_valid_next = hold_valid_q;
    pend_valid_next = 1'b0;
    crc_load        = 1'b0;
    crc_init        = 1'b0;
    crc_bytes       = 4'd0;
    emit_valid      = pend_valid_q;
    emit_data       = pend_data_q;
    emit_bytes      = pend_bytes_q;
    emit_last       = 1'b1;
    mark_valid      = 1'b0;
    mark_length     = 1'b0;
    mark_char       = 1'b0;
    mark_cut        = 1'b0;

    case (state_q)
      BK_MAC_RX_IDLE: begin
        if (rx_run && (start_lane0 || start_lane4)) begin
          state_next = BK_MAC_RX_PRE;
          lane4_next = !start_lane0;
        end
      end

      BK_MAC_RX_PRE: begin
        crc_load        = 1'b1;
        crc_init        = 1'b1;
        beats_next      = {BK_MAC_BEAT_W{1'b0}};
        hold_valid_next = 1'b0;
        char_err_next   = (beat_data_q != PREAMBLE_BEAT) || (beat_ctrl_q != 8'h01);
        state_next      = BK_MAC_RX_DATA;
      end

      BK_MAC_RX_DATA: begin
        crc_load  = 1'b1;
        crc_bytes = end_lane;
        if (!end_found) begin
          char_err_next   = char_err_q || char_now;
          beats_next      = beats_q + 1'b1;
          hold_valid_next = 1'b1;
          emit_valid      = hold_valid_q;
          emit_data       = hold_data_q;
          emit_bytes      = 4'd8;
          emit_last       = 1'b0;
          if (beats_q == BK_MAC_MAX_BEATS[BK_MAC_BEAT_W-1:0]) begin
            // Cut a frame that is already too long
            emit_last   = 1'b1;
            mark_valid  = 1'b1;
            mark_length = 1'b1;
            mark_cut    = 1'b1;
            state_next  = BK_MAC_RX_DROP;
          end
        end else begin
          // Strip the FCS, which may straddle the held beat
          mark_valid = 1'b1;
          mark_length = (beats_q < BK_MAC_MIN_BEATS[BK_MAC_BEAT_W-1:0]) ||
              (beats_q == BK_MAC_MAX_BEATS[BK_MAC_BEAT_W-1:0] &&
               end_lane > BK_MAC_MAX_LAST_LANE[3:0]);
          mark_char = char_err_q || char_now;
          emit_valid = 1'b1;
          if (!hold_valid_q) begin
            emit_data  = beat_data_q;
            emit_bytes = (end_lane > 4'd4) ? end_lane - 4'd4 : 4'd1;
          end else if (end_lane > 4'd4) begin
            emit_data       = hold_data_q;
            emit_bytes      = 4'd8;
            emit_last       = 1'b0;
            pend_valid_next = 1'b1;
          end else begin
            emit_data  = hold_data_q;
            emit_bytes = end_lane + 4'd4;
          end
          state_next = next_start ? BK_MAC_RX_PRE : BK_MAC_RX_IDLE;
          lane4_next = next_start ? start_lane4 : lane4_q;
        end
      end

      default: begin
        // Skip the rest of a cut frame
        if (end_found) begin
          state_next = next_start ? BK_MAC_RX_PRE : BK_MAC_RX_IDLE;
          lane4_next = next_start ? start_lane4 : lane4_q;
        end
      end
    endcase

    if (!rx_run) begin
      state_next      = BK_MAC_RX_IDLE;
      hold_valid_next = 1'b0;
      pend_valid_next = 1'b0;
      emit_valid      = 1'b0;
      mark_valid      = 1'b0;
    end
  end

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      state_q      <= BK_MAC_RX_IDLE;
      lane4_q      <= 1'b0;
      beats_q      <= {BK_MAC_BEAT_W{1'b0}};
      char_err_q   <= 1'b0;
      hold_valid_q <= 1'b0;
      pend_valid_q <= 1'b0;
      pend_bytes_q <= 4'd0;
    end else begin
      state_q      <= state_next;
      lane4_q      <= lane4_next;
      beats_q      <= beats_next;
      char_err_q   <= char_err_next;
      hold_valid_q <= hold_valid_next;
      pend_valid_q <= pend_valid_next;
      pend_bytes_q <= end_lane - 4'd4;
    end
  end

  always @(posedge mac_clk) begin
    if (state_q == BK_MAC_RX_DATA) begin
      hold_data_q <= beat_data_q;
    end
    pend_data_q <= beat_data_q;
  end

  assign rx_frame_open = (state_q != BK_MAC_RX_IDLE);

  // Run the CRC over the whole frame, FCS included
  wire [31:0] crc_next;

  bk_mac_crc u_crc (
      .mac_clk  (mac_clk),
      .mac_rst_n(mac_rst_n),
      .crc_load (crc_load),
      .crc_init (crc_init),
      .crc_zero (1'b0),
      .crc_bytes(crc_bytes),
      .crc_data (beat_data_q),
      .crc_next (crc_next)
  );

  // Latch the status when the end marker meets the final CRC
  reg                 mark_s1_q;
  reg                 length_s1_q;
  reg                 char_s1_q;
  reg                 cut_s1_q;
  reg [BK_RXST_W-1:0] status_q;
  reg [BK_RXST_W-1:0] frame_status;

  always @* begin
    frame_status                 = {BK_RXST_W{1'b0}};
    frame_status[BK_RXST_FCS]    = !cut_s1_q && (crc_next != BK_MAC_CRC_RESIDUE);
    frame_status[BK_RXST_LENGTH] = length_s1_q;
    frame_status[BK_RXST_CHAR]   = char_s1_q;
  end

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      mark_s1_q   <= 1'b0;
      length_s1_q <= 1'b0;
      char_s1_q   <= 1'b0;
      cut_s1_q    <= 1'b0;
      status_q    <= {BK_RXST_W{1'b0}};
    end else begin
      mark_s1_q   <= mark_valid;
      length_s1_q <= mark_length;
      char_s1_q   <= mark_char;
      cut_s1_q    <= mark_cut;
      if (mark_s1_q) begin
        status_q <= frame_status;
      end
    end
  end

  // Delay beats two stages, so the last one meets its status
  reg        emit_s0_valid_q;
  reg [63:0] emit_s0_data_q;
  reg [ 3:0] emit_s0_bytes_q;
  reg        emit_s0_last_q;
  reg        emit_s1_valid_q;
  reg [63:0] emit_s1_data_q;
  reg [ 3:0] emit_s1_bytes_q;
  reg        emit_s1_last_q;
  reg        overflow_q;

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      emit_s0_valid_q <= 1'b0;
      emit_s0_bytes_q <= 4'd0;
      emit_s0_last_q  <= 1'b0;
      emit_s1_valid_q <= 1'b0;
      emit_s1_bytes_q <= 4'd0;
      emit_s1_last_q  <= 1'b0;
    end else begin
      emit_s0_valid_q <= emit_valid;
      emit_s0_bytes_q <= emit_bytes;
      emit_s0_last_q  <= emit_last;
      emit_s1_valid_q <= emit_s0_valid_q && rx_run;
      emit_s1_bytes_q <= emit_s0_bytes_q;
      emit_s1_last_q  <= emit_s0_last_q;
    end
  end

  always @(posedge mac_clk) begin
    emit_s0_data_q <= emit_data;
    emit_s1_data_q <= emit_s0_data_q;
  end

  // Keep one entry for the last beat, so a frame always closes
  wire room = emit_s1_last_q ? (rx_fifo_free != 5'd0) : (rx_fifo_free > 5'd1);
  wire [BK_RXST_W-1:0] push_status = emit_s1_last_q ?
      (status_q | ({{(BK_RXST_W-1) {1'b0}}, overflow_q} << BK_RXST_OVERFLOW)) :
      {BK_RXST_W{1'b0}};

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      overflow_q <= 1'b0;
    end else if (!rx_run || (emit_s1_valid_q && emit_s1_last_q)) begin
      overflow_q <= 1'b0;
    end else if (emit_s1_valid_q && !room) begin
      overflow_q <= 1'b1;
    end
  end

  // Note a frame that was already on the line when the reset ended. Its
  // start character was lost in reset, so it cannot be received, and one
  // beat with the overflow status is sent instead, so that it is counted.
  reg joined_q;
  wire line_busy = (rxc_r0_q != 8'hFF) && !start_lane0 && !start_lane4;
  wire      engine_idle = (state_q == BK_MAC_RX_IDLE) && !pend_valid_q &&
      !emit_s0_valid_q && !emit_s1_valid_q;
  wire joined_push = joined_q && rx_run && engine_idle && (rx_fifo_free != 5'd0);

  always @(posedge mac_clk or negedge mac_rst_n) begin
    if (!mac_rst_n) begin
      joined_q <= 1'b0;
    end else begin
      if (warm_q == 2'b01) begin
        joined_q <= line_busy;
      end else if (joined_push || !rx_run) begin
        joined_q <= 1'b0;
      end
    end
  end

  assign rx_fifo_push = (emit_s1_valid_q && rx_run && room) || joined_push;
  assign rx_fifo_data = joined_push ? {RX_JOINED_STATUS, 1'b1, 4'd8, 64'd0} :
      {push_status, emit_s1_last_q, emit_s1_bytes_q, emit_s1_data_q};

endmodule
