// Shared refill multiplier

module bk_thr_mul (
    input  wire        clk,
    input  wire [33:0] mul_rate,
    input  wire [45:0] mul_dt,
    output reg  [80:0] mul_sum,
    output reg  [80:0] mul_carry
);

  // Shared constants, only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_thr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RP = BK_THR_RATE_PART_W;
  localparam integer DP = BK_THR_DT_PART_W;
  localparam integer PP = BK_THR_PP_W;
  localparam integer W = BK_THR_SUM_W;
  localparam integer TOP = RP + BK_THR_DT_TOP_W;  // products of the short top part

  wire [RP-1:0] thr_rate_lo;
  wire [RP-1:0] thr_rate_hi;
  wire [DP-1:0] thr_dt_part0;
  wire [DP-1:0] thr_dt_part1;
  wire [BK_THR_DT_TOP_W-1:0] thr_dt_part2;
  wire [PP-1:0] thr_rate_lo_x;
  wire [PP-1:0] thr_rate_hi_x;
  wire [PP-1:0] thr_dt_part0_x;
  wire [PP-1:0] thr_dt_part1_x;
  wire [TOP-1:0] thr_rate_lo_t;
  wire [TOP-1:0] thr_rate_hi_t;
  wire [TOP-1:0] thr_dt_part2_t;

  reg [PP-1:0] thr_pp00_m1;
  reg [PP-1:0] thr_pp01_m1;
  reg [TOP-1:0] thr_pp02_m1;
  reg [PP-1:0] thr_pp10_m1;
  reg [PP-1:0] thr_pp11_m1;
  reg [TOP-1:0] thr_pp12_m1;

  wire [W-1:0] thr_term0;
  wire [W-1:0] thr_term1;
  wire [W-1:0] thr_term2;
  wire [W-1:0] thr_term3;
  wire [W-1:0] thr_term4;
  wire [W-1:0] thr_term5;
  wire [W-2:0] thr_maj_a;
  wire [W-2:0] thr_maj_b;
  wire [W-2:0] thr_maj_c;
  wire [W-2:0] thr_maj_d;
  wire [W-1:0] thr_sum_a;
  wire [W-1:0] thr_carry_a;
  wire [W-1:0] thr_sum_b;
  wire [W-1:0] thr_carry_b;
  wire [W-1:0] thr_sum_c;
  wire [W-1:0] thr_carry_c;
  wire [W-1:0] thr_sum_d;
  wire [W-1:0] thr_carry_d;

  // Split the operands
  assign thr_rate_lo = mul_rate[RP-1:0];
  assign thr_rate_hi = mul_rate[BK_RATE_W-1:RP];
  assign thr_dt_part0 = mul_dt[DP-1:0];
  assign thr_dt_part1 = mul_dt[2*DP-1:DP];
  assign thr_dt_part2 = mul_dt[BK_DT_W-1:2*DP];

  assign thr_rate_lo_x = {{(PP - RP) {1'b0}}, thr_rate_lo};
  assign thr_rate_hi_x = {{(PP - RP) {1'b0}}, thr_rate_hi};
  assign thr_dt_part0_x = {{(PP - DP) {1'b0}}, thr_dt_part0};
  assign thr_dt_part1_x = {{(PP - DP) {1'b0}}, thr_dt_part1};
  assign thr_rate_lo_t = {{(TOP - RP) {1'b0}}, thr_rate_lo};
  assign thr_rate_hi_t = {{(TOP - RP) {1'b0}}, thr_rate_hi};
  assign thr_dt_part2_t = {{(TOP - BK_THR_DT_TOP_W) {1'b0}}, thr_dt_part2};

  // Form the six partial products
  always @(posedge clk) begin
    thr_pp00_m1 <= thr_rate_lo_x * thr_dt_part0_x;
    thr_pp01_m1 <= thr_rate_lo_x * thr_dt_part1_x;
    thr_pp02_m1 <= thr_rate_lo_t * thr_dt_part2_t;
    thr_pp10_m1 <= thr_rate_hi_x * thr_dt_part0_x;
    thr_pp11_m1 <= thr_rate_hi_x * thr_dt_part1_x;
    thr_pp12_m1 <= thr_rate_hi_t * thr_dt_part2_t;
  end

  // Align them
  assign thr_term0 = {{(W - PP) {1'b0}}, thr_pp00_m1};
  assign thr_term1 = {{(W - PP - DP) {1'b0}}, thr_pp01_m1, {DP{1'b0}}};
  assign thr_term2 = {{(W - TOP - 2 * DP) {1'b0}}, thr_pp02_m1, {(2 * DP) {1'b0}}};
  assign thr_term3 = {{(W - PP - RP) {1'b0}}, thr_pp10_m1, {RP{1'b0}}};
  assign thr_term4 = {{(W - PP - RP - DP) {1'b0}}, thr_pp11_m1, {(RP + DP) {1'b0}}};
  assign thr_term5 = {{(W - TOP - RP - 2 * DP) {1'b0}}, thr_pp12_m1, {(RP + 2 * DP) {1'b0}}};

  // Reduce six terms to two in three carry-save levels
  assign thr_sum_a = thr_term0 ^ thr_term1 ^ thr_term2;
  assign thr_maj_a   = ((thr_term0[W-2:0] & thr_term1[W-2:0]) | (thr_term0[W-2:0] & thr_term2[W-2:0])
                     | (thr_term1[W-2:0] & thr_term2[W-2:0]));
  assign thr_carry_a = {thr_maj_a, 1'b0};
  assign thr_sum_b = thr_term3 ^ thr_term4 ^ thr_term5;
  assign thr_maj_b   = ((thr_term3[W-2:0] & thr_term4[W-2:0]) | (thr_term3[W-2:0] & thr_term5[W-2:0])
                     | (thr_term4[W-2:0] & thr_term5[W-2:0]));
  assign thr_carry_b = {thr_maj_b, 1'b0};
  assign thr_sum_c = thr_sum_a ^ thr_carry_a ^ thr_sum_b;
  assign thr_maj_c   = ((thr_sum_a[W-2:0] & thr_carry_a[W-2:0]) | (thr_sum_a[W-2:0] & thr_sum_b[W-2:0])
                     | (thr_carry_a[W-2:0] & thr_sum_b[W-2:0]));
  assign thr_carry_c = {thr_maj_c, 1'b0};
  assign thr_sum_d = thr_sum_c ^ thr_carry_c ^ thr_carry_b;
  assign thr_maj_d   = ((thr_sum_c[W-2:0] & thr_carry_c[W-2:0]) | (thr_sum_c[W-2:0] & thr_carry_b[W-2:0])
                     | (thr_carry_c[W-2:0] & thr_carry_b[W-2:0]));
  assign thr_carry_d = {thr_maj_d, 1'b0};

  always @(posedge clk) begin
    mul_sum   <= thr_sum_d;
    mul_carry <= thr_carry_d;
  end

endmodule
