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

  // The operands are registered once for every 17 x 8 partial product, so that
  // each operand flop drives the gates of one product only. A shared operand
  // register drove some forty gates and was buffered too weakly. Each product
  // is kept as a sum and a carry, because synthesis built the carry chain of a
  // whole product too slow for the cycle.
  localparam integer RP = BK_THR_RATE_PART_W;
  localparam integer DP = 8;
  localparam integer DT_PARTS = (BK_DT_W + DP - 1) / DP;
  localparam integer PP = RP + DP;
  localparam integer TERMS = 2 * DT_PARTS;
  localparam integer W = BK_THR_SUM_W;

  wire [DT_PARTS*DP-1:0] thr_dt_x;
  // Synthesis would join the equal copies again without the keep
  (* keep *) reg [RP-1:0] thr_rate_m0[0:TERMS-1];
  (* keep *) reg [DP-1:0] thr_dt_m0[0:TERMS-1];

  // One product, eight rows to two
  reg [PP-1:0] thr_row[0:DP-1];
  reg [PP-1:0] thr_ps1[0:1];
  reg [PP-1:0] thr_pc1[0:1];
  reg [PP-1:0] thr_ps2[0:1];
  reg [PP-1:0] thr_pc2[0:1];
  reg [PP-1:0] thr_ps3;
  reg [PP-1:0] thr_pc3;
  reg [PP-1:0] thr_ps4[0:TERMS-1];
  reg [PP-1:0] thr_pc4[0:TERMS-1];
  reg [PP-1:0] thr_pps_m1[0:TERMS-1];
  reg [PP-1:0] thr_ppc_m1[0:TERMS-1];

  // Both halves of the rate, twelve terms each to two, then four to two
  reg [W-1:0] thr_term[0:2*TERMS-1];
  reg [W-1:0] thr_s1[0:1][0:3];
  reg [W-1:0] thr_c1[0:1][0:3];
  reg [W-1:0] thr_s2[0:1][0:1];
  reg [W-1:0] thr_c2[0:1][0:1];
  reg [W-1:0] thr_s3[0:1][0:1];
  reg [W-1:0] thr_c3[0:1][0:1];
  reg [W-1:0] thr_s4[0:1];
  reg [W-1:0] thr_c4[0:1];
  reg [W-1:0] thr_s5[0:1];
  reg [W-1:0] thr_c5[0:1];
  reg [W-1:0] thr_s6;
  reg [W-1:0] thr_c6;
  reg [W-1:0] thr_s7;
  reg [W-1:0] thr_c7;

  integer r;
  integer d;
  integer n;
  integer b;
  integer k;

  // Add three rows into a sum and a carry. The top carry is dropped, because
  // in carry-save form neither row exceeds the total, which fits.
  function [PP-1:0] psum;
    input [PP-1:0] x;
    input [PP-1:0] y;
    input [PP-1:0] z;
    psum = x ^ y ^ z;
  endfunction

  function [PP-1:0] pcarry;
    input [PP-2:0] x;
    input [PP-2:0] y;
    input [PP-2:0] z;
    pcarry = {(x & y) | (x & z) | (y & z), 1'b0};
  endfunction

  function [W-1:0] csa_sum;
    input [W-1:0] x;
    input [W-1:0] y;
    input [W-1:0] z;
    csa_sum = x ^ y ^ z;
  endfunction

  function [W-1:0] csa_carry;
    input [W-2:0] x;
    input [W-2:0] y;
    input [W-2:0] z;
    csa_carry = {(x & y) | (x & z) | (y & z), 1'b0};
  endfunction

  assign thr_dt_x = {{(DT_PARTS * DP - BK_DT_W) {1'b0}}, mul_dt};

  // Register the operands of each partial product, rate half r and dt part d
  always @(posedge clk) begin
    for (r = 0; r < 2; r = r + 1) begin
      for (d = 0; d < DT_PARTS; d = d + 1) begin
        thr_rate_m0[r*DT_PARTS+d] <= mul_rate[r*RP+:RP];
        thr_dt_m0[r*DT_PARTS+d]   <= thr_dt_x[d*DP+:DP];
      end
    end
  end

  // Form the rows of each product and reduce them in four levels
  always @(*) begin
    for (n = 0; n < TERMS; n = n + 1) begin
      for (b = 0; b < DP; b = b + 1) begin
        thr_row[b] = thr_dt_m0[n][b] ? ({{DP{1'b0}}, thr_rate_m0[n]} << b) : {PP{1'b0}};
      end
      for (k = 0; k < 2; k = k + 1) begin
        thr_ps1[k] = psum(thr_row[3*k], thr_row[3*k+1], thr_row[3*k+2]);
        thr_pc1[k] = pcarry(thr_row[3*k][PP-2:0], thr_row[3*k+1][PP-2:0], thr_row[3*k+2][PP-2:0]);
      end
      thr_ps2[0] = psum(thr_ps1[0], thr_pc1[0], thr_ps1[1]);
      thr_pc2[0] = pcarry(thr_ps1[0][PP-2:0], thr_pc1[0][PP-2:0], thr_ps1[1][PP-2:0]);
      thr_ps2[1] = psum(thr_pc1[1], thr_row[6], thr_row[7]);
      thr_pc2[1] = pcarry(thr_pc1[1][PP-2:0], thr_row[6][PP-2:0], thr_row[7][PP-2:0]);
      thr_ps3 = psum(thr_ps2[0], thr_pc2[0], thr_ps2[1]);
      thr_pc3 = pcarry(thr_ps2[0][PP-2:0], thr_pc2[0][PP-2:0], thr_ps2[1][PP-2:0]);
      thr_ps4[n] = psum(thr_ps3, thr_pc3, thr_pc2[1]);
      thr_pc4[n] = pcarry(thr_ps3[PP-2:0], thr_pc3[PP-2:0], thr_pc2[1][PP-2:0]);
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < TERMS; n = n + 1) begin
      thr_pps_m1[n] <= thr_ps4[n];
      thr_ppc_m1[n] <= thr_pc4[n];
    end
  end

  // Align the products and reduce them in seven levels
  always @(*) begin
    for (r = 0; r < 2; r = r + 1) begin
      for (d = 0; d < DT_PARTS; d = d + 1) begin
        n = r * DT_PARTS + d;
        thr_term[2*n] = {{(W - PP) {1'b0}}, thr_pps_m1[n]} << (r * RP + d * DP);
        thr_term[2*n+1] = {{(W - PP) {1'b0}}, thr_ppc_m1[n]} << (r * RP + d * DP);
      end
    end
    for (r = 0; r < 2; r = r + 1) begin
      n = r * 2 * DT_PARTS;
      for (k = 0; k < 4; k = k + 1) begin
        thr_s1[r][k] = csa_sum(thr_term[n+3*k], thr_term[n+3*k+1], thr_term[n+3*k+2]);
        thr_c1[r][k] =
            csa_carry(thr_term[n+3*k][W-2:0], thr_term[n+3*k+1][W-2:0], thr_term[n+3*k+2][W-2:0]);
      end
      thr_s2[r][0] = csa_sum(thr_s1[r][0], thr_c1[r][0], thr_s1[r][1]);
      thr_c2[r][0] = csa_carry(thr_s1[r][0][W-2:0], thr_c1[r][0][W-2:0], thr_s1[r][1][W-2:0]);
      thr_s2[r][1] = csa_sum(thr_c1[r][1], thr_s1[r][2], thr_c1[r][2]);
      thr_c2[r][1] = csa_carry(thr_c1[r][1][W-2:0], thr_s1[r][2][W-2:0], thr_c1[r][2][W-2:0]);
      thr_s3[r][0] = csa_sum(thr_s2[r][0], thr_c2[r][0], thr_s2[r][1]);
      thr_c3[r][0] = csa_carry(thr_s2[r][0][W-2:0], thr_c2[r][0][W-2:0], thr_s2[r][1][W-2:0]);
      thr_s3[r][1] = csa_sum(thr_c2[r][1], thr_s1[r][3], thr_c1[r][3]);
      thr_c3[r][1] = csa_carry(thr_c2[r][1][W-2:0], thr_s1[r][3][W-2:0], thr_c1[r][3][W-2:0]);
      thr_s4[r] = csa_sum(thr_s3[r][0], thr_c3[r][0], thr_s3[r][1]);
      thr_c4[r] = csa_carry(thr_s3[r][0][W-2:0], thr_c3[r][0][W-2:0], thr_s3[r][1][W-2:0]);
      thr_s5[r] = csa_sum(thr_s4[r], thr_c4[r], thr_c3[r][1]);
      thr_c5[r] = csa_carry(thr_s4[r][W-2:0], thr_c4[r][W-2:0], thr_c3[r][1][W-2:0]);
    end
    thr_s6 = csa_sum(thr_s5[0], thr_c5[0], thr_s5[1]);
    thr_c6 = csa_carry(thr_s5[0][W-2:0], thr_c5[0][W-2:0], thr_s5[1][W-2:0]);
    thr_s7 = csa_sum(thr_s6, thr_c6, thr_c5[1]);
    thr_c7 = csa_carry(thr_s6[W-2:0], thr_c6[W-2:0], thr_c5[1][W-2:0]);
  end

  always @(posedge clk) begin
    mul_sum   <= thr_s7;
    mul_carry <= thr_c7;
  end

endmodule
