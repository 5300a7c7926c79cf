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

  `include "bk_regs.vh"

  // The increment is registered where it enters, so that the wires from
  // bk_csr end at a flop and not in the adds. A new increment applies one
  // cycle after it is written.
  reg [31:0] tb_inc_frac_q;
  reg [31:0] tb_inc_int_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_inc_frac_q <= BK_TIME_INC_FRAC_RST;
      tb_inc_int_q  <= BK_TIME_INC_INT_RST;
    end else begin
      tb_inc_frac_q <= csr_time_inc_frac;
      tb_inc_int_q  <= csr_time_inc_int;
    end
  end

  // Loadable time base, read by the throttle alone
  bk_timebase_counter u_base (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_frac  (tb_inc_frac_q),
      .inc_int   (tb_inc_int_q),
      .load      (csr_tb_load),
      .load_value(csr_tb_load_value),
      .count_ns  (time_base_ns)
  );

  // Free-running clock for every protocol timer
  bk_timebase_counter u_clock (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_frac  (tb_inc_frac_q),
      .inc_int   (tb_inc_int_q),
      .load      (1'b0),
      .load_value(64'd0),
      .count_ns  (time_clock_ns)
  );

endmodule
