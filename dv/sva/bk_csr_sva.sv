// Register block checker

module bk_csr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        csr_cmd_valid,
    input logic        con_cmd_ready,
    input logic        csr_ut_req,
    input logic        ing_ut_ack,
    input logic        csr_bkt_req,
    input logic        thr_bkt_ack,
    input logic        csr_cnt_overflow,
    input logic [63:0] time_base_ns,
    input logic [63:0] time_clock_ns,
    input logic        csr_tb_load,
    input logic [63:0] csr_tb_load_value
);

  // Responses hold until taken
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  // No response without a request in flight
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // A session command goes to bk_con only into a queue with room for it
  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_cmd_valid |-> $past(con_cmd_ready && !csr_cmd_valid));

  // Table acknowledges only answer a request
  a_ut_ack_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) ing_ut_ack |-> csr_ut_req);

  // bk_ing blocks only the two cycles after its access, so the request must be
  // low in the cycle after the acknowledge or it would be taken a second time
  a_ut_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n) ing_ut_ack |=> !csr_ut_req);

  a_bkt_ack_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) thr_bkt_ack |-> csr_bkt_req);

  // Counter events are never dropped
  a_no_counter_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_cnt_overflow);

  // The time base reads the loaded value in the cycle after a load, and otherwise, like the
  // clock, moves forward by less than 2^32 ns a cycle: a reader never sees the two halves of
  // the count from different steps, also across a carry out of the low half
  a_tb_load_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_tb_load |=> time_base_ns == $past(csr_tb_load_value));

  a_tb_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$past(csr_tb_load) |-> (time_base_ns - $past(time_base_ns)) < 64'h1_0000_0000);

  a_clock_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (time_clock_ns - $past(time_clock_ns)) < 64'h1_0000_0000);

  c_tb_low_carry :
  cover property (@(posedge clk) disable iff (!rst_n)
    !$past(csr_tb_load) && time_base_ns[63:32] != $past(time_base_ns[63:32]));

endmodule

bind bk_csr bk_csr_sva u_bk_csr_sva (.*);
