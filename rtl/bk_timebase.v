// Nanosecond time base and clock

module bk_timebase (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] csr_time_inc_frac,
    input  wire [31:0] csr_time_inc_int,
    input  wire        csr_tb_load,
    input  wire [63:0] csr_tb_load_value,
    output wire [63:0] time_base_ns,
    output wire [63:0] time_clock_ns
);

  // Loadable time base, read by the throttle alone
  bk_timebase_counter u_base (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_frac  (csr_time_inc_frac),
      .inc_int   (csr_time_inc_int),
      .load      (csr_tb_load),
      .load_value(csr_tb_load_value),
      .count_ns  (time_base_ns)
  );

  // Free-running clock for every protocol timer
  bk_timebase_counter u_clock (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_frac  (csr_time_inc_frac),
      .inc_int   (csr_time_inc_int),
      .load      (1'b0),
      .load_value(64'd0),
      .count_ns  (time_clock_ns)
  );

endmodule
