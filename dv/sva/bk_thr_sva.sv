// Throttle bound checker

module bk_thr_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        thr_ing_slot,
    input wire        ing_thr_start,
    input wire [13:0] ing_thr_user,
    input wire        ing_thr_chk_valid,
    input wire        ing_thr_chk_ok,
    input wire [ 5:0] ing_thr_chk_session,
    input wire        thr_vrd_valid,
    input wire        thr_vrd_admit,
    input wire        thr_vrd_user_ok,
    input wire        thr_vrd_venue_ok,
    input wire [ 5:0] thr_vrd_session,
    input wire [13:0] thr_vrd_user,
    input wire        csr_bkt_req,
    input wire        csr_bkt_we,
    input wire        csr_bkt_venue,
    input wire [13:0] csr_bkt_index,
    input wire [33:0] csr_bkt_rate,
    input wire [15:0] csr_bkt_burst,
    input wire        thr_bkt_ack,
    input wire [15:0] thr_bkt_burst,
    input wire [15:0] thr_bkt_tokens,
    // Internal
    input wire        thr_ram_read_s0,
    input wire        thr_wb_valid_s11,
    input wire [55:0] thr_wb_tokens_s11,
    input wire [33:0] thr_wb_rate_s11,
    input wire [15:0] thr_wb_burst_s11,
    input wire        thr_vwr_valid_s10,
    input wire [55:0] thr_res_vtok_s10,
    input wire [33:0] thr_vwr_rate_s10,
    input wire [15:0] thr_vwr_burst_s10
);

  `include "bk_defs.vh"

  // Longest wait from a register request to its acknowledge: one decision pair, then the latency
  localparam [4:0] ACK_BOUND = 5'(2 + BK_THR_LATENCY);

  wire        thr_accept = ing_thr_start && thr_ing_slot;
  wire [57:0] thr_user_cap = {2'b00, thr_wb_burst_s11, 40'd0} + {22'd0, thr_wb_rate_s11, 2'b00};
  wire [57:0] thr_venue_cap = {2'b00, thr_vwr_burst_s10, 40'd0} + {22'd0, thr_vwr_rate_s10, 2'b00};
  reg  [ 4:0] thr_wait_q;

  // Disable from a copy of the reset. Lint flags the asynchronous reset net itself when
  // the assertions sample it.
  wire        thr_off = !rst_n;

  // Count cycles a request waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_wait_q <= 5'd0;
    end else if (!csr_bkt_req || thr_bkt_ack) begin
      thr_wait_q <= 5'd0;
    end else begin
      thr_wait_q <= thr_wait_q + 5'd1;
    end
  end

  // Slots
  a_start_held :
  assert property (@(posedge clk) disable iff (thr_off)
      ing_thr_start && !thr_ing_slot |=> ing_thr_start && $stable(ing_thr_user));
  a_slot_pair :
  assert property (@(posedge clk) disable iff (thr_off) thr_ing_slot |=> !thr_ing_slot);

  // Fixed latencies
  a_chk_after_start :
  assert property (@(posedge clk) disable iff (thr_off)
      thr_accept |-> ##BK_THR_CHK_DELAY ing_thr_chk_valid);
  a_chk_has_start :
  assert property (@(posedge clk) disable iff (thr_off) ing_thr_chk_valid |-> $past(
      thr_accept, BK_THR_CHK_DELAY
  ));
  a_verdict_after_start :
  assert property (@(posedge clk) disable iff (thr_off)
      thr_accept |-> ##BK_THR_LATENCY thr_vrd_valid);
  a_verdict_has_start :
  assert property (@(posedge clk) disable iff (thr_off) thr_vrd_valid |-> $past(
      thr_accept, BK_THR_LATENCY
  ));
  a_verdict_user :
  assert property (@(posedge clk) disable iff (thr_off) thr_vrd_valid |-> thr_vrd_user == $past(
      ing_thr_user, BK_THR_LATENCY
  ));
  a_verdict_session :
  assert property (@(posedge clk) disable iff (thr_off) thr_vrd_valid |-> thr_vrd_session == $past(
      ing_thr_chk_session, BK_THR_LATENCY - BK_THR_CHK_DELAY
  ));

  // Admission needs both buckets and the checks
  a_admit_both :
  assert property (@(posedge clk) disable iff (thr_off)
      thr_vrd_valid && thr_vrd_admit |-> thr_vrd_user_ok && thr_vrd_venue_ok);
  a_admit_checked :
  assert property (@(posedge clk) disable iff (thr_off) thr_vrd_valid && thr_vrd_admit |-> $past(
      ing_thr_chk_valid && ing_thr_chk_ok, BK_THR_LATENCY - BK_THR_CHK_DELAY
  ));

  // Register access handshake
  a_req_held :
  assert property (@(posedge clk) disable iff (thr_off)
      csr_bkt_req && !thr_bkt_ack |=> csr_bkt_req && $stable(
      {csr_bkt_we, csr_bkt_venue, csr_bkt_index, csr_bkt_rate, csr_bkt_burst}
  ));
  a_ack_has_req :
  assert property (@(posedge clk) disable iff (thr_off) thr_bkt_ack |-> csr_bkt_req);
  a_ack_single :
  assert property (@(posedge clk) disable iff (thr_off) thr_bkt_ack |=> !thr_bkt_ack);
  a_ack_bound :
  assert property (@(posedge clk) disable iff (thr_off)
      csr_bkt_req && !thr_bkt_ack |-> thr_wait_q < ACK_BOUND);
  a_read_under_burst :
  assert property (@(posedge clk) disable iff (thr_off)
      thr_bkt_ack |-> thr_bkt_tokens <= thr_bkt_burst);

  // Tokens never above the burst plus four nanoseconds of refill
  a_user_cap :
  assert property (@(posedge clk) disable iff (thr_off)
      thr_wb_valid_s11 |-> {2'b00, thr_wb_tokens_s11} <= thr_user_cap);
  a_venue_cap :
  assert property (@(posedge clk) disable iff (thr_off)
      thr_vwr_valid_s10 |-> {2'b00, thr_res_vtok_s10} <= thr_venue_cap);

  // One-port RAM, reads and writes in opposite cycles
  a_ram_one_port :
  assert property (@(posedge clk) disable iff (thr_off) !(thr_ram_read_s0 && thr_wb_valid_s11));

  // Cover the interesting verdicts
  c_admit :
  cover property (@(posedge clk) disable iff (thr_off) thr_vrd_valid && thr_vrd_admit);
  c_user_only :
  cover property (@(posedge clk) disable iff (thr_off)
      thr_vrd_valid && thr_vrd_user_ok && !thr_vrd_venue_ok);
  c_venue_only :
  cover property (@(posedge clk) disable iff (thr_off)
      thr_vrd_valid && !thr_vrd_user_ok && thr_vrd_venue_ok);
  c_access_in_traffic :
  cover property (@(posedge clk) disable iff (thr_off) thr_bkt_ack && $past(thr_vrd_valid, 2));

endmodule

bind bk_thr bk_thr_sva u_bk_thr_sva (.*);
