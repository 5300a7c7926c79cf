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

  localparam integer VIEW_BYTES = 44;
  localparam integer POS_W = 9;

  reg rxp_opt_busy;
  reg [2:0] rxp_opt_step_q;
  reg [POS_W-1:0] rxp_opt_next_q;
  reg rxp_opt_shift6_q;
  reg [5:0] rxp_opt_len_q;

  // Realign the captured beats so option byte 0 is byte 0 of the view
  wire [VIEW_BYTES*8-1:0] rxp_opt_view = rxp_opt_shift6_q ? rxp_opt_raw[80+:VIEW_BYTES*8] :
                                                    rxp_opt_raw[48+:VIEW_BYTES*8];

  // Pad the view to 64 bytes so every index lands inside it
  wire [511:0] rxp_opt_window = {{(512 - VIEW_BYTES * 8) {1'b0}}, rxp_opt_view};

  function [7:0] view_byte;
    input [511:0] window;
    input [5:0] index;
    begin
      view_byte = window[{index, 3'b000}+:8];
    end
  endfunction

  reg [7:0] rxp_opt_start_pos;
  reg [7:0] rxp_opt_cont;
  reg [8*POS_W-1:0] rxp_opt_after;
  reg [POS_W-1:0] rxp_opt_next_d;
  reg rxp_opt_stop_d;
  reg rxp_opt_mss_hit_d;
  reg [15:0] rxp_opt_mss_d;
  reg rxp_opt_ws_hit_d;
  reg [7:0] rxp_opt_ws_d;

  integer i;
  integer j;
  reg [POS_W-1:0] rxp_opt_pos;
  reg [7:0] rxp_opt_kind;
  reg [7:0] rxp_opt_size;
  reg rxp_opt_reach;
  reg rxp_opt_fits;

  // Walk eight positions per cycle; a position is an option start when the
  // carried pointer or an earlier start of this window lands on it
  always @* begin
    rxp_opt_start_pos = 8'd0;
    rxp_opt_cont = 8'd0;
    rxp_opt_after = {8 * POS_W{1'b0}};
    rxp_opt_next_d = rxp_opt_next_q;
    rxp_opt_stop_d = 1'b0;
    rxp_opt_mss_hit_d = 1'b0;
    rxp_opt_mss_d = 16'd0;
    rxp_opt_ws_hit_d = 1'b0;
    rxp_opt_ws_d = 8'd0;
    for (i = 0; i < 8; i = i + 1) begin
      rxp_opt_pos   = {3'd0, rxp_opt_step_q, 3'd0} + i[POS_W-1:0];
      rxp_opt_kind  = view_byte(rxp_opt_window, rxp_opt_pos[5:0]);
      rxp_opt_size  = view_byte(rxp_opt_window, rxp_opt_pos[5:0] + 6'd1);
      rxp_opt_reach = (rxp_opt_next_q == rxp_opt_pos);
      for (j = 0; j < i; j = j + 1) begin
        if (rxp_opt_start_pos[j] && rxp_opt_cont[j] && rxp_opt_after[j*POS_W+:POS_W] == rxp_opt_pos) begin
          rxp_opt_reach = 1'b1;
        end
      end
      rxp_opt_fits = (rxp_opt_kind == BK_OPT_NOP) || (rxp_opt_size >= 8'd2 && rxp_opt_pos + {1'b0, rxp_opt_size} <= {3'd0, rxp_opt_len_q});
      if (rxp_opt_reach && rxp_opt_pos < {3'd0, rxp_opt_len_q}) begin
        rxp_opt_start_pos[i] = 1'b1;
        rxp_opt_cont[i] = (rxp_opt_kind != BK_OPT_EOL) && rxp_opt_fits;
        rxp_opt_after[i*POS_W+:POS_W] = (rxp_opt_kind == BK_OPT_NOP) ? rxp_opt_pos + 1'b1 : rxp_opt_pos + {1'b0, rxp_opt_size};
        if (!rxp_opt_cont[i]) begin
          rxp_opt_stop_d = 1'b1;
        end else if (rxp_opt_after[i*POS_W+:POS_W] >= {3'd0, rxp_opt_step_q, 3'd0} + 9'd8) begin
          rxp_opt_next_d = rxp_opt_after[i*POS_W+:POS_W];
        end
        if (rxp_opt_kind == BK_OPT_MSS && rxp_opt_size == 8'd4 && rxp_opt_fits) begin
          rxp_opt_mss_hit_d = 1'b1;
          rxp_opt_mss_d = {
            view_byte(rxp_opt_window, rxp_opt_pos[5:0] + 6'd2),
            view_byte(rxp_opt_window, rxp_opt_pos[5:0] + 6'd3)
          };
        end
        if (rxp_opt_kind == BK_OPT_WSCALE && rxp_opt_size == 8'd3 && rxp_opt_fits) begin
          rxp_opt_ws_hit_d = 1'b1;
          rxp_opt_ws_d = view_byte(rxp_opt_window, rxp_opt_pos[5:0] + 6'd2);
        end
      end
    end
    if (rxp_opt_next_d >= {3'd0, rxp_opt_len_q}) begin
      rxp_opt_stop_d = 1'b1;
    end
  end

  // Step the walk, at most five windows for 40 option bytes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_opt_busy <= 1'b0;
      rxp_opt_step_q <= 3'd0;
      rxp_opt_next_q <= {POS_W{1'b0}};
      rxp_opt_shift6_q <= 1'b0;
      rxp_opt_len_q <= 6'd0;
      rxp_opt_mss <= 16'd0;
      rxp_opt_mss_ok <= 1'b0;
      rxp_opt_wscale <= 4'd0;
      rxp_opt_wscale_ok <= 1'b0;
    end else if (rxp_opt_start) begin
      rxp_opt_busy <= 1'b1;
      rxp_opt_step_q <= 3'd0;
      rxp_opt_next_q <= {POS_W{1'b0}};
      rxp_opt_shift6_q <= rxp_opt_shift6;
      rxp_opt_len_q <= rxp_opt_len;
      rxp_opt_mss_ok <= 1'b0;
      rxp_opt_wscale_ok <= 1'b0;
    end else if (rxp_opt_clear) begin
      rxp_opt_busy <= 1'b0;
      rxp_opt_mss_ok <= 1'b0;
      rxp_opt_wscale_ok <= 1'b0;
    end else if (rxp_opt_busy) begin
      rxp_opt_step_q <= rxp_opt_step_q + 3'd1;
      rxp_opt_next_q <= rxp_opt_next_d;
      if (rxp_opt_stop_d || rxp_opt_step_q == 3'd4) begin
        rxp_opt_busy <= 1'b0;
      end
      if (rxp_opt_mss_hit_d) begin
        rxp_opt_mss <= rxp_opt_mss_d;
        rxp_opt_mss_ok <= 1'b1;
      end
      // Clamp a shift above 14 as the window-scale option requires
      if (rxp_opt_ws_hit_d) begin
        rxp_opt_wscale <= (rxp_opt_ws_d > 8'd14) ? 4'd14 : rxp_opt_ws_d[3:0];
        rxp_opt_wscale_ok <= 1'b1;
      end
    end
  end

endmodule
