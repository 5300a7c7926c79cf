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

  // The count is kept in 16-bit pieces, each carrying into the next through a
  // register, so that no add is longer than 16 bits: the fraction in two
  // pieces, the low word in two, and the high word, which only counts the
  // carries of the low word, as two 16-bit increments side by side.
  reg  [15:0] tb_frac_lo_q;
  reg         tb_frac_lo_carry_q;
  reg  [15:0] tb_frac_hi_q;
  reg         tb_frac_carry_q;
  reg  [15:0] tb_low_lo_q;
  reg         tb_low_lo_carry_q;
  reg  [15:0] tb_low_hi_q;
  reg         tb_low_carry_q;
  reg  [31:0] tb_high_q;

  // The upper half of the integer increment reaches the upper half of the
  // low word one cycle late, beside the carry of the lower half that belongs
  // to the same step. It is zero for the first step after a load.
  reg  [15:0] tb_inc_hi_q;

  // Each piece of the low word is delayed until the carries of its own step
  // have reached the high word, so that the three parts of the output always
  // belong to the same step.
  reg  [15:0] tb_low_lo_d1_q;
  reg  [15:0] tb_low_lo_out_q;
  reg  [15:0] tb_low_hi_out_q;

  wire [16:0] tb_frac_lo_sum = {1'b0, tb_frac_lo_q} + {1'b0, inc_frac[15:0]};
  wire [16:0] tb_frac_hi_sum = {1'b0, tb_frac_hi_q} + {1'b0, inc_frac[31:16]} + {16'd0, tb_frac_lo_carry_q};
  wire [16:0] tb_low_lo_sum = {1'b0, tb_low_lo_q} + {1'b0, inc_int[15:0]} + {16'd0, tb_frac_carry_q};
  wire [16:0] tb_low_hi_sum = {1'b0, tb_low_hi_q} + {1'b0, tb_inc_hi_q} + {16'd0, tb_low_lo_carry_q};
  wire        tb_high_half = tb_low_carry_q && (&tb_high_q[15:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_frac_lo_q       <= 16'd0;
      tb_frac_lo_carry_q <= 1'b0;
      tb_frac_hi_q       <= 16'd0;
      tb_frac_carry_q    <= 1'b0;
      tb_low_lo_q        <= 16'd0;
      tb_low_lo_carry_q  <= 1'b0;
      tb_low_hi_q        <= 16'd0;
      tb_low_carry_q     <= 1'b0;
      tb_high_q          <= 32'd0;
      tb_inc_hi_q        <= 16'd0;
      tb_low_lo_d1_q     <= 16'd0;
      tb_low_lo_out_q    <= 16'd0;
      tb_low_hi_out_q    <= 16'd0;
    end else if (load) begin
      tb_frac_lo_q       <= 16'd0;
      tb_frac_lo_carry_q <= 1'b0;
      tb_frac_hi_q       <= 16'd0;
      tb_frac_carry_q    <= 1'b0;
      tb_low_lo_q        <= load_value[15:0];
      tb_low_lo_carry_q  <= 1'b0;
      tb_low_hi_q        <= load_value[31:16];
      tb_low_carry_q     <= 1'b0;
      tb_high_q          <= load_value[63:32];
      tb_inc_hi_q        <= 16'd0;
      tb_low_lo_d1_q     <= load_value[15:0];
      tb_low_lo_out_q    <= load_value[15:0];
      tb_low_hi_out_q    <= load_value[31:16];
    end else begin
      tb_frac_lo_q       <= tb_frac_lo_sum[15:0];
      tb_frac_lo_carry_q <= tb_frac_lo_sum[16];
      tb_frac_hi_q       <= tb_frac_hi_sum[15:0];
      tb_frac_carry_q    <= tb_frac_hi_sum[16];
      tb_low_lo_q        <= tb_low_lo_sum[15:0];
      tb_low_lo_carry_q  <= tb_low_lo_sum[16];
      tb_low_hi_q        <= tb_low_hi_sum[15:0];
      tb_low_carry_q     <= tb_low_hi_sum[16];
      tb_high_q[15:0]    <= tb_high_q[15:0] + {15'd0, tb_low_carry_q};
      tb_high_q[31:16]   <= tb_high_q[31:16] + {15'd0, tb_high_half};
      tb_inc_hi_q        <= inc_int[31:16];
      tb_low_lo_d1_q     <= tb_low_lo_q;
      tb_low_lo_out_q    <= tb_low_lo_d1_q;
      tb_low_hi_out_q    <= tb_low_hi_q;
    end
  end

  assign count_ns = {tb_high_q, tb_low_hi_out_q, tb_low_lo_out_q};

endmodule
