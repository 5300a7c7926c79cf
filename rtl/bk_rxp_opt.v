// TCP option walker

module bk_rxp_opt (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rxp_opt_clear,
    input  wire         rxp_opt_start,
    input  wire         rxp_opt_shift6,
    input  wire [  5:0] rxp_opt_len,
    /* verilator lint_off UNUSEDSIGNAL */
    // The view never reaches the first six or last two captured bytes
    input  wire [447:0] rxp_opt_raw,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [ 15:0] rxp_opt_mss,
    output reg          rxp_opt_mss_ok,
    output reg  [  3:0] rxp_opt_wscale,
    output reg          rxp_opt_wscale_ok
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_rxp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = 9;
  localparam integer STEP_BYTES = 11;

  reg rxp_opt_busy;
  reg [2:0] rxp_opt_step_q;
  reg [POS_W-1:0] rxp_opt_next_q;
  reg [7:0] rxp_opt_later_sel_q;
  reg [5:0] rxp_opt_len_q;

  // Realign the captured beats so option byte 0 is byte 0 of the view, the
  // first step's bytes apart from those of the later steps
  wire [STEP_BYTES*8-1:0] rxp_opt_view_first = rxp_opt_shift6 ? rxp_opt_raw[80+:STEP_BYTES*8] :
                                                          rxp_opt_raw[48+:STEP_BYTES*8];

  // Fetch the bytes of the next step a cycle ahead. The port carries the
  // captured beats as they will stand after this edge, so the first step can
  // load while its last beat is still arriving. The start comes late, so the
  // first step and the step after the current one are decoded side by side
  // and the start only picks between them. The later step's bytes pass one
  // AND-OR level under a one-hot select of step and shift, registered with the
  // step, to keep a shift flag of high fanout off the walk.
  wire [2:0] rxp_opt_later_step = rxp_opt_step_q + 3'd1;
  reg [STEP_BYTES*8-1:0] rxp_opt_bytes_x[0:1];
  reg [STEP_BYTES*8-1:0] rxp_opt_bytes_q;

  // Option bytes left from the first position of the next step, floored at 0
  wire [6:0] rxp_opt_room_diff = {1'b0, rxp_opt_len_q} - {1'b0, rxp_opt_later_step, 3'd0};
  reg [5:0] rxp_opt_room_x[0:1];
  reg [5:0] rxp_opt_room_q;
  integer sel;

  always @* begin
    rxp_opt_bytes_x[0] = rxp_opt_view_first;
    rxp_opt_room_x[0]  = rxp_opt_len;
    rxp_opt_bytes_x[1] = {STEP_BYTES * 8{1'b0}};
    for (sel = 0; sel < 8; sel = sel + 1) begin
      rxp_opt_bytes_x[1] = rxp_opt_bytes_x[1] |
          ({STEP_BYTES * 8{rxp_opt_later_sel_q[sel]}} & rxp_opt_raw[112+32*(sel%2)+64*(sel/2)+:STEP_BYTES*8]);
    end
    rxp_opt_room_x[1] = rxp_opt_room_diff[6] ? 6'd0 : rxp_opt_room_diff[5:0];
  end

  function [7:0] step_byte;
    input [STEP_BYTES*8-1:0] bytes;
    input integer index;
    begin
      step_byte = bytes[index*8+:8];
    end
  endfunction

  // Decode every position of both candidate steps against the room left:
  // where an option ends, whether it fits, and which later position it lands on
  reg [7:0] rxp_opt_in_len_x[0:1];
  reg [7:0] rxp_opt_cont_x[0:1];
  reg [7:0] rxp_opt_mss_at_x[0:1];
  reg [7:0] rxp_opt_ws_at_x[0:1];
  reg [7:0] rxp_opt_leaves_x[0:1];
  reg [7:0] rxp_opt_past_at_x[0:1];
  reg [8*POS_W-1:0] rxp_opt_end_x[0:1];
  reg [63:0] rxp_opt_lands_x[0:1];

  integer v;
  integer i;
  integer j;
  reg [7:0] rxp_opt_kind;
  reg [7:0] rxp_opt_size;
  reg [POS_W-1:0] rxp_opt_rel_end;
  reg [7:0] rxp_opt_gap;
  reg rxp_opt_fits;

  always @* begin
    for (v = 0; v < 2; v = v + 1) begin
      rxp_opt_in_len_x[v] = 8'd0;
      rxp_opt_cont_x[v] = 8'd0;
      rxp_opt_mss_at_x[v] = 8'd0;
      rxp_opt_ws_at_x[v] = 8'd0;
      rxp_opt_leaves_x[v] = 8'd0;
      rxp_opt_past_at_x[v] = 8'd0;
      rxp_opt_end_x[v] = {8 * POS_W{1'b0}};
      rxp_opt_lands_x[v] = 64'd0;
      for (i = 0; i < 8; i = i + 1) begin
        rxp_opt_kind = step_byte(rxp_opt_bytes_x[v], i);
        rxp_opt_size = step_byte(rxp_opt_bytes_x[v], i + 1);
        rxp_opt_fits = (rxp_opt_kind == BK_OPT_NOP) || (rxp_opt_size >= 8'd2 &&
            {1'b0, rxp_opt_size} + i[POS_W-1:0] <= {3'd0, rxp_opt_room_x[v]});
        rxp_opt_rel_end = (rxp_opt_kind == BK_OPT_NOP) ? i[POS_W-1:0] + 1'b1 :
            {1'b0, rxp_opt_size} + i[POS_W-1:0];
        rxp_opt_in_len_x[v][i] = (i < rxp_opt_room_x[v]);
        rxp_opt_cont_x[v][i] = (rxp_opt_kind != BK_OPT_EOL) && rxp_opt_fits;
        rxp_opt_mss_at_x[v][i] = (rxp_opt_kind == BK_OPT_MSS) && (rxp_opt_size == 8'd4) &&
            rxp_opt_fits;
        rxp_opt_ws_at_x[v][i] = (rxp_opt_kind == BK_OPT_WSCALE) && (rxp_opt_size == 8'd3) &&
            rxp_opt_fits;
        rxp_opt_leaves_x[v][i] = (rxp_opt_rel_end >= 9'd8);
        rxp_opt_past_at_x[v][i] = (rxp_opt_rel_end >= {3'd0, rxp_opt_room_x[v]});
        rxp_opt_end_x[v][i*POS_W+:POS_W] = rxp_opt_rel_end - 9'd8;
        for (j = i + 1; j < 8; j = j + 1) begin
          rxp_opt_gap = j[7:0] - i[7:0];
          rxp_opt_lands_x[v][i*8+j] = (rxp_opt_kind == BK_OPT_NOP) ? (rxp_opt_gap == 8'd1) :
              (rxp_opt_size == rxp_opt_gap);
        end
      end
    end
  end

  // Pick the first step on a start
  wire rxp_opt_pick = !rxp_opt_start;

  reg [7:0] rxp_opt_in_len_q;
  reg [7:0] rxp_opt_cont_q;
  reg [7:0] rxp_opt_mss_at_q;
  reg [7:0] rxp_opt_ws_at_q;
  reg [7:0] rxp_opt_leaves_q;
  reg [7:0] rxp_opt_past_at_q;
  reg [8*POS_W-1:0] rxp_opt_end_q;
  reg [63:0] rxp_opt_lands_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_opt_bytes_q <= {STEP_BYTES * 8{1'b0}};
      rxp_opt_room_q <= 6'd0;
      rxp_opt_in_len_q <= 8'd0;
      rxp_opt_cont_q <= 8'd0;
      rxp_opt_mss_at_q <= 8'd0;
      rxp_opt_ws_at_q <= 8'd0;
      rxp_opt_leaves_q <= 8'd0;
      rxp_opt_past_at_q <= 8'd0;
      rxp_opt_end_q <= {8 * POS_W{1'b0}};
      rxp_opt_lands_q <= 64'd0;
    end else begin
      rxp_opt_bytes_q <= rxp_opt_bytes_x[rxp_opt_pick];
      rxp_opt_room_q <= rxp_opt_room_x[rxp_opt_pick];
      rxp_opt_in_len_q <= rxp_opt_in_len_x[rxp_opt_pick];
      rxp_opt_cont_q <= rxp_opt_cont_x[rxp_opt_pick];
      rxp_opt_mss_at_q <= rxp_opt_mss_at_x[rxp_opt_pick];
      rxp_opt_ws_at_q <= rxp_opt_ws_at_x[rxp_opt_pick];
      rxp_opt_leaves_q <= rxp_opt_leaves_x[rxp_opt_pick];
      rxp_opt_past_at_q <= rxp_opt_past_at_x[rxp_opt_pick];
      rxp_opt_end_q <= rxp_opt_end_x[rxp_opt_pick];
      rxp_opt_lands_q <= rxp_opt_lands_x[rxp_opt_pick];
    end
  end

  reg [7:0] rxp_opt_start_pos;
  reg [POS_W-1:0] rxp_opt_next_d;
  reg rxp_opt_past_d;
  reg rxp_opt_stop_d;
  reg rxp_opt_mss_hit_d;
  reg [15:0] rxp_opt_mss_d;
  reg rxp_opt_ws_hit_d;
  reg [3:0] rxp_opt_ws_d;
  reg [7:0] rxp_opt_hop[0:7];
  reg [7:0] rxp_opt_path1[0:7];
  reg [7:0] rxp_opt_path2[0:7];
  reg [7:0] rxp_opt_path4[0:7];
  reg [7:0] rxp_opt_path8[0:7];
  reg [7:0] rxp_opt_reach;
  reg [3:0] rxp_opt_ws_value[0:7];
  reg [7:0] rxp_opt_ws_byte;
  integer k;

  // Find which positions each position leads to through the options of the
  // window, by squaring the one-hop matrix three times. This is the same
  // chain as following the starts one by one, but it does not wait for the
  // carried pointer, which then picks only a row.
  always @* begin
    for (j = 0; j < 8; j = j + 1) begin
      for (i = 0; i < 8; i = i + 1) begin
        rxp_opt_hop[j][i] = (i > j) && rxp_opt_in_len_q[j] && rxp_opt_cont_q[j] &&
            rxp_opt_lands_q[j*8+i];
      end
      rxp_opt_path1[j] = rxp_opt_hop[j] | (8'd1 << j);
    end
    for (j = 0; j < 8; j = j + 1) begin
      for (i = 0; i < 8; i = i + 1) begin
        rxp_opt_path2[j][i] = 1'b0;
        for (k = 0; k < 8; k = k + 1) begin
          rxp_opt_path2[j][i] = rxp_opt_path2[j][i] | (rxp_opt_path1[j][k] & rxp_opt_path1[k][i]);
        end
      end
    end
    for (j = 0; j < 8; j = j + 1) begin
      for (i = 0; i < 8; i = i + 1) begin
        rxp_opt_path4[j][i] = 1'b0;
        for (k = 0; k < 8; k = k + 1) begin
          rxp_opt_path4[j][i] = rxp_opt_path4[j][i] | (rxp_opt_path2[j][k] & rxp_opt_path2[k][i]);
        end
      end
    end
    for (j = 0; j < 8; j = j + 1) begin
      for (i = 0; i < 8; i = i + 1) begin
        rxp_opt_path8[j][i] = 1'b0;
        for (k = 0; k < 8; k = k + 1) begin
          rxp_opt_path8[j][i] = rxp_opt_path8[j][i] | (rxp_opt_path4[j][k] & rxp_opt_path4[k][i]);
        end
      end
    end
    rxp_opt_reach = 8'd0;
    for (j = 0; j < 8; j = j + 1) begin
      if (rxp_opt_next_q == j[POS_W-1:0]) begin
        rxp_opt_reach = rxp_opt_path8[j];
      end
    end
  end

  // Clamp a shift above 14 at every position, as the window-scale option requires
  always @* begin
    for (i = 0; i < 8; i = i + 1) begin
      rxp_opt_ws_byte = step_byte(rxp_opt_bytes_q, i + 2);
      rxp_opt_ws_value[i] = (rxp_opt_ws_byte > 8'd14) ? 4'd14 : rxp_opt_ws_byte[3:0];
    end
  end

  // Walk eight positions per cycle; a position is an option start when the
  // carried pointer or an earlier start of this window lands on it. The
  // pointer and the positions count from the first byte of the step, and the
  // pointer passed on counts from the next one.
  always @* begin
    rxp_opt_start_pos = rxp_opt_reach & rxp_opt_in_len_q;
    rxp_opt_next_d = rxp_opt_next_q - 9'd8;
    rxp_opt_past_d = (rxp_opt_next_q >= {3'd0, rxp_opt_room_q});
    rxp_opt_stop_d = 1'b0;
    rxp_opt_mss_hit_d = 1'b0;
    rxp_opt_mss_d = 16'd0;
    rxp_opt_ws_hit_d = 1'b0;
    rxp_opt_ws_d = 4'd0;
    for (i = 0; i < 8; i = i + 1) begin
      if (rxp_opt_start_pos[i]) begin
        if (!rxp_opt_cont_q[i]) begin
          rxp_opt_stop_d = 1'b1;
        end else if (rxp_opt_leaves_q[i]) begin
          rxp_opt_next_d = rxp_opt_end_q[i*POS_W+:POS_W];
          rxp_opt_past_d = rxp_opt_past_at_q[i];
        end
        if (rxp_opt_mss_at_q[i]) begin
          rxp_opt_mss_hit_d = 1'b1;
          rxp_opt_mss_d = {step_byte(rxp_opt_bytes_q, i + 2), step_byte(rxp_opt_bytes_q, i + 3)};
        end
        if (rxp_opt_ws_at_q[i]) begin
          rxp_opt_ws_hit_d = 1'b1;
          rxp_opt_ws_d = rxp_opt_ws_value[i];
        end
      end
    end
    if (rxp_opt_past_d) begin
      rxp_opt_stop_d = 1'b1;
    end
  end

  // Step the walk, at most five windows for 40 option bytes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_opt_busy <= 1'b0;
      rxp_opt_step_q <= 3'd0;
      rxp_opt_next_q <= {POS_W{1'b0}};
      rxp_opt_later_sel_q <= 8'b0000_0001;
      rxp_opt_len_q <= 6'd0;
      rxp_opt_mss <= 16'd0;
      rxp_opt_mss_ok <= 1'b0;
      rxp_opt_wscale <= 4'd0;
      rxp_opt_wscale_ok <= 1'b0;
    end else if (rxp_opt_start) begin
      rxp_opt_busy <= 1'b1;
      rxp_opt_step_q <= 3'd0;
      rxp_opt_next_q <= {POS_W{1'b0}};
      rxp_opt_later_sel_q <= rxp_opt_shift6 ? 8'b0000_0010 : 8'b0000_0001;
      rxp_opt_len_q <= rxp_opt_len;
      rxp_opt_mss_ok <= 1'b0;
      rxp_opt_wscale_ok <= 1'b0;
    end else if (rxp_opt_clear) begin
      rxp_opt_busy <= 1'b0;
      rxp_opt_mss_ok <= 1'b0;
      rxp_opt_wscale_ok <= 1'b0;
    end else if (rxp_opt_busy) begin
      rxp_opt_step_q <= rxp_opt_step_q + 3'd1;
      rxp_opt_later_sel_q <= {rxp_opt_later_sel_q[5:0], 2'b00};
      rxp_opt_next_q <= rxp_opt_next_d;
      if (rxp_opt_stop_d || rxp_opt_step_q == 3'd4) begin
        rxp_opt_busy <= 1'b0;
      end
      if (rxp_opt_mss_hit_d) begin
        rxp_opt_mss <= rxp_opt_mss_d;
        rxp_opt_mss_ok <= 1'b1;
      end
      if (rxp_opt_ws_hit_d) begin
        rxp_opt_wscale <= rxp_opt_ws_d;
        rxp_opt_wscale_ok <= 1'b1;
      end
    end
  end

endmodule
