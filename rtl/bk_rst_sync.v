// Reset synchronizer wrapper

module bk_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // Assert at once, release after two edges of clk. The last stage drives the
  // domain's asynchronous resets, which is what this wrapper is for.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage_q <= 2'b00;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_out_n = stage_q[1];

endmodule
