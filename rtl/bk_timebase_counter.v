// 64-bit nanosecond counter with a 32.32 increment

module bk_timebase_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] inc_frac,
    input  wire [31:0] inc_int,
    input  wire        load,
    input  wire [63:0] load_value,
    output wire [63:0] count_ns
);

  reg  [31:0] frac_q;
  reg         frac_carry_q;
  reg  [31:0] low_q;
  reg         low_carry_q;
  reg  [31:0] low_out_q;
  reg  [31:0] high_q;

  wire [32:0] frac_sum;
  wire [32:0] low_sum;

  assign frac_sum = {1'b0, frac_q} + {1'b0, inc_frac};
  assign low_sum  = {1'b0, low_q} + {1'b0, inc_int} + {32'd0, frac_carry_q};

  // Carry the low word into the high word one cycle later; the low word is
  // delayed by the same cycle so that the two halves always match.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_q       <= 32'd0;
      frac_carry_q <= 1'b0;
      low_q        <= 32'd0;
      low_carry_q  <= 1'b0;
      low_out_q    <= 32'd0;
      high_q       <= 32'd0;
    end else if (load) begin
      frac_q       <= 32'd0;
      frac_carry_q <= 1'b0;
      low_q        <= load_value[31:0];
      low_carry_q  <= 1'b0;
      low_out_q    <= load_value[31:0];
      high_q       <= load_value[63:32];
    end else begin
      frac_q       <= frac_sum[31:0];
      frac_carry_q <= frac_sum[32];
      low_q        <= low_sum[31:0];
      low_carry_q  <= low_sum[32];
      low_out_q    <= low_q;
      high_q       <= high_q + {31'd0, low_carry_q};
    end
  end

  assign count_ns = {high_q, low_out_q};

endmodule
