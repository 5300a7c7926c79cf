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

  // Borrows between chunks are taken a stage after the chunks are subtracted
  localparam integer CW = 8;
  localparam integer CHUNKS = BK_TIME_W / CW;

  // Bits of each chunk at or above BK_DT_W, which only count as too large
  function [CW-1:0] upper_mask;
    input integer chunk;
    integer b;
    begin
      for (b = 0; b < CW; b = b + 1) begin
        upper_mask[b] = (chunk * CW + b) >= BK_DT_W;
      end
    end
  endfunction

  wire [CW:0] thr_diff0_x[0:CHUNKS-1];
  wire [CW:0] thr_diff1_x[0:CHUNKS-1];

  reg [CW-1:0] thr_diff0_a[0:CHUNKS-1];
  reg [CW-1:0] thr_diff1_a[0:CHUNKS-1];
  reg [CHUNKS-1:0] thr_borrow0_a;
  reg [CHUNKS-1:0] thr_borrow1_a;
  reg [CHUNKS-1:0] thr_big0_a;
  reg [CHUNKS-1:0] thr_big1_a;

  reg [CW-1:0] thr_diff0_b[0:CHUNKS-1];
  reg [CW-1:0] thr_diff1_b[0:CHUNKS-1];
  reg [CHUNKS-1:0] thr_borrow0_b;
  reg [CHUNKS-1:0] thr_borrow1_b;
  reg [CHUNKS-1:0] thr_big0_b;
  reg [CHUNKS-1:0] thr_big1_b;

  reg [CHUNKS:0] thr_borrow_b;
  reg [CW-1:0] thr_chunk_b;
  reg [BK_DT_W-1:0] thr_diff_b;
  reg thr_big_b;

  integer c;
  integer b;

  // Subtract each chunk for either borrow in
  genvar g;
  generate
    for (g = 0; g < CHUNKS; g = g + 1) begin : g_chunk
      assign thr_diff0_x[g] = {1'b0, dt_now[g*CW+:CW]} - {1'b0, dt_last[g*CW+:CW]};
      assign thr_diff1_x[g] = {1'b0, dt_now[g*CW+:CW]} + {1'b1, ~dt_last[g*CW+:CW]};
    end
  endgenerate

  always @(*) begin
    for (c = 0; c < CHUNKS; c = c + 1) begin
      thr_diff0_a[c]   = thr_diff0_x[c][CW-1:0];
      thr_diff1_a[c]   = thr_diff1_x[c][CW-1:0];
      thr_borrow0_a[c] = thr_diff0_x[c][CW];
      thr_borrow1_a[c] = thr_diff1_x[c][CW];
      thr_big0_a[c]    = |(thr_diff0_x[c][CW-1:0] & upper_mask(c));
      thr_big1_a[c]    = |(thr_diff1_x[c][CW-1:0] & upper_mask(c));
    end
  end

  // Register the chunks when the stage is split
  generate
    if (SPLIT != 0) begin : g_split
      always @(posedge clk) begin
        for (c = 0; c < CHUNKS; c = c + 1) begin
          thr_diff0_b[c] <= thr_diff0_a[c];
          thr_diff1_b[c] <= thr_diff1_a[c];
        end
        thr_borrow0_b <= thr_borrow0_a;
        thr_borrow1_b <= thr_borrow1_a;
        thr_big0_b    <= thr_big0_a;
        thr_big1_b    <= thr_big1_a;
      end
    end else begin : g_flat
      always @(*) begin
        for (c = 0; c < CHUNKS; c = c + 1) begin
          thr_diff0_b[c] = thr_diff0_a[c];
          thr_diff1_b[c] = thr_diff1_a[c];
        end
        thr_borrow0_b = thr_borrow0_a;
        thr_borrow1_b = thr_borrow1_a;
        thr_big0_b    = thr_big0_a;
        thr_big1_b    = thr_big1_a;
      end
    end
  endgenerate

  // Ripple the borrows through the chunks
  always @(*) begin
    thr_borrow_b[0] = 1'b0;
    thr_big_b = 1'b0;
    for (c = 0; c < CHUNKS; c = c + 1) begin
      thr_chunk_b = thr_borrow_b[c] ? thr_diff1_b[c] : thr_diff0_b[c];
      for (b = 0; b < CW; b = b + 1) begin
        if (c * CW + b < BK_DT_W) begin
          thr_diff_b[c*CW+b] = thr_chunk_b[b];
        end
      end
      thr_big_b = thr_big_b | (thr_borrow_b[c] ? thr_big1_b[c] : thr_big0_b[c]);
      thr_borrow_b[c+1] = thr_borrow_b[c] ? thr_borrow1_b[c] : thr_borrow0_b[c];
    end
  end

  // Clamp to zero below and to the largest difference above
  assign dt_value = thr_borrow_b[CHUNKS] ? {BK_DT_W{1'b0}} : thr_big_b ? BK_THR_DT_MAX : thr_diff_b;

endmodule
