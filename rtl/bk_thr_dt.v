// Bucket time difference

module bk_thr_dt #(
    parameter integer SPLIT = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */  // unused when the stage is not split
    input  wire        clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [63:0] dt_now,
    input  wire [63:0] dt_last,
    output wire [45:0] dt_value
);

  // Shared constants, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_thr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TOP_W = BK_TIME_W - BK_THR_HALF_W;
  localparam integer KEEP_W = BK_DT_W - BK_THR_HALF_W;

  wire [  BK_THR_HALF_W:0] thr_lo_diff;
  wire [          TOP_W:0] thr_hi_diff0;
  wire [          TOP_W:0] thr_hi_diff1;

  reg  [BK_THR_HALF_W-1:0] thr_lo_a;
  reg                      thr_borrow_a;
  reg  [       KEEP_W-1:0] thr_keep0_a;
  reg  [       KEEP_W-1:0] thr_keep1_a;
  reg                      thr_neg0_a;
  reg                      thr_neg1_a;
  reg                      thr_big0_a;
  reg                      thr_big1_a;

  reg  [BK_THR_HALF_W-1:0] thr_lo_b;
  reg                      thr_borrow_b;
  reg  [       KEEP_W-1:0] thr_keep0_b;
  reg  [       KEEP_W-1:0] thr_keep1_b;
  reg                      thr_neg0_b;
  reg                      thr_neg1_b;
  reg                      thr_big0_b;
  reg                      thr_big1_b;

  reg                      thr_neg_b;
  reg                      thr_big_b;

  // Subtract both halves, upper half for either borrow
  assign thr_lo_diff = {1'b0, dt_now[BK_THR_HALF_W-1:0]} - {1'b0, dt_last[BK_THR_HALF_W-1:0]};
  assign thr_hi_diff0 = {1'b0, dt_now[BK_TIME_W-1:BK_THR_HALF_W]}
                      - {1'b0, dt_last[BK_TIME_W-1:BK_THR_HALF_W]};
  assign thr_hi_diff1 = {1'b0, dt_now[BK_TIME_W-1:BK_THR_HALF_W]}
                      + {1'b1, ~dt_last[BK_TIME_W-1:BK_THR_HALF_W]};

  always @(*) begin
    thr_lo_a     = thr_lo_diff[BK_THR_HALF_W-1:0];
    thr_borrow_a = thr_lo_diff[BK_THR_HALF_W];
    thr_keep0_a  = thr_hi_diff0[KEEP_W-1:0];
    thr_keep1_a  = thr_hi_diff1[KEEP_W-1:0];
    thr_neg0_a   = thr_hi_diff0[TOP_W];
    thr_neg1_a   = thr_hi_diff1[TOP_W];
    thr_big0_a   = |thr_hi_diff0[TOP_W-1:KEEP_W];
    thr_big1_a   = |thr_hi_diff1[TOP_W-1:KEEP_W];
  end

  // Register between the halves when the stage is split
  generate
    if (SPLIT != 0) begin : g_split
      always @(posedge clk) begin
        thr_lo_b     <= thr_lo_a;
        thr_borrow_b <= thr_borrow_a;
        thr_keep0_b  <= thr_keep0_a;
        thr_keep1_b  <= thr_keep1_a;
        thr_neg0_b   <= thr_neg0_a;
        thr_neg1_b   <= thr_neg1_a;
        thr_big0_b   <= thr_big0_a;
        thr_big1_b   <= thr_big1_a;
      end
    end else begin : g_flat
      always @(*) begin
        thr_lo_b     = thr_lo_a;
        thr_borrow_b = thr_borrow_a;
        thr_keep0_b  = thr_keep0_a;
        thr_keep1_b  = thr_keep1_a;
        thr_neg0_b   = thr_neg0_a;
        thr_neg1_b   = thr_neg1_a;
        thr_big0_b   = thr_big0_a;
        thr_big1_b   = thr_big1_a;
      end
    end
  endgenerate

  // Clamp to zero below and to the largest difference above
  always @(*) begin
    thr_neg_b = thr_borrow_b ? thr_neg1_b : thr_neg0_b;
    thr_big_b = thr_borrow_b ? thr_big1_b : thr_big0_b;
  end

  assign dt_value = thr_neg_b ? {BK_DT_W{1'b0}} :
                    thr_big_b ? BK_THR_DT_MAX :
                    {(thr_borrow_b ? thr_keep1_b : thr_keep0_b), thr_lo_b};

endmodule
