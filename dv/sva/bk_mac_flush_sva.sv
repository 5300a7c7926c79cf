// bk_mac_flush bound checker

module bk_mac_flush_sva (
    input logic       clk,
    input logic       mac_clk,
    input logic       core_link_rst_n,
    input logic       mac_link_rst_n,
    input logic       core_run,
    input logic       mac_run,
    input logic       core_req_q,
    input logic [1:0] mac_link_q,
    input logic [1:0] core_state_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_mac_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Change one bit of each crossing state per step
  a_link_step :
  assert property (@(posedge mac_clk) disable iff (!mac_link_rst_n) $onehot0(
      mac_link_q ^ $past(mac_link_q)
  ));

  // Run the core side only from a request the MAC side answered
  a_core_run_req :
  assert property (@(posedge clk) disable iff (!core_link_rst_n) core_run |-> core_req_q);

  a_mac_run_state :
  assert property (@(posedge mac_clk) disable iff (!mac_link_rst_n)
                   mac_run |-> mac_link_q == BK_MAC_LINK_RUN);

  c_core_run :
  cover property (@(posedge clk) disable iff (!core_link_rst_n) core_run);

  c_core_drop :
  cover property (@(posedge clk) disable iff (!core_link_rst_n)
                  core_state_q == BK_MAC_CORE_RUN && !core_run);

endmodule

bind bk_mac_flush bk_mac_flush_sva u_bk_mac_flush_sva (.*);
