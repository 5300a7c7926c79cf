// bk_mac checker for the stated clocks

module bk_mac_rate_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       mac_clk,
    input logic       mac_rst_n,
    input logic       mac_run,
    input logic [4:0] rx_fifo_free,
    input logic       mac_err_tx_underrun
);

  // Keep room in the receive FIFO while the MAC side runs. The core reads a
  // beat in every cycle one is waiting, faster than the line can fill it.
  a_rx_fifo_room :
  assert property (@(posedge mac_clk) disable iff (!mac_rst_n) mac_run |-> rx_fifo_free > 5'd1);

  // Never underrun the transmit FIFO. bk_tx writes a frame's beats back to
  // back, faster than the line empties it.
  a_tx_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) !mac_err_tx_underrun);

endmodule

// Bound in the top-level harness only, because the MAC unit testbench slows
// the core clock and stalls frames to cause both events on purpose
bind bk_mac bk_mac_rate_sva u_bk_mac_rate_sva (.*);
