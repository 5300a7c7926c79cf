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

  reg  [31:0] tb_frac_q;
  reg         tb_frac_carry_q;
  reg  [31:0] tb_low_q;
  reg         tb_low_carry_q;
  reg  [31:0] tb_low_out_q;
  reg  [31:0] tb_high_q;

  wire [32:0] tb_frac_sum;
  wire [32:0] tb_low_sum;

  assign tb_frac_sum = {1'b0, tb_frac_q} + {1'b0, inc_frac};
  assign tb_low_sum  = {1'b0, tb_low_q} + {1'b0, inc_int} + {32'd0, tb_frac_carry_q};

  // Carry the low word into the high word one cycle later; the low word is
  // delayed by the same cycle so that the two halves always match.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_frac_q       <= 32'd0;
      tb_frac_carry_q <= 1'b0;
      tb_low_q        <= 32'd0;
      tb_low_carry_q  <= 1'b0;
      tb_low_out_q    <= 32'd0;
      tb_high_q       <= 32'd0;
    end else if (load) begin
      tb_frac_q       <= 32'd0;
      tb_frac_carry_q <= 1'b0;
      tb_low_q        <= load_value[31:0];
      tb_low_carry_q  <= 1'b0;
      tb_low_out_q    <= load_value[31:0];
      tb_high_q       <= load_value[63:32];
    end else begin
      tb_frac_q       <= tb_frac_sum[31:0];
      tb_frac_carry_q <= tb_frac_sum[32];
      tb_low_q        <= tb_low_sum[31:0];
      tb_low_carry_q  <= tb_low_sum[32];
      tb_low_out_q    <= tb_low_q;
      tb_high_q       <= tb_high_q + {31'd0, tb_low_carry_q};
    end
  end

  assign count_ns = {tb_high_q, tb_low_out_q};

endmodule
