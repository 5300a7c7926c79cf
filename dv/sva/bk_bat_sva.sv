// bk_bat bound checker

module bk_bat_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ing_bat_valid,
    input logic        ing_bat_flush,
    input logic [ 8:0] ing_bat_len,
    input logic        con_init_valid,
    input logic [ 5:0] con_init_session,
    input logic [31:0] con_init_iss1,
    input logic        bat_sch_valid,
    input logic [ 5:0] bat_sch_session,
    input logic [31:0] bat_sch_closed_seq,
    input logic        bat_close_e2,
    input logic        bat_open_e2,
    input logic        bat_flush_e1,
    input logic        bat_v_e1,
    input logic [ 895:0] con_mss,
    input logic [  63:0] bat_tmr,
    input logic          bat_open_q        [0:63],
    input logic [  31:0] bat_closed_q      [0:63],
    input logic [  31:0] bat_end_q         [0:63],
    input logic          bat_sch_erl_valid,
    input logic [   5:0] bat_sch_erl_session,
    input logic          bat_erl_live,
    input logic          bat_erl_close,
    input logic          bat_erl_gone,
    input logic          bat_sch_lat_valid,
    input logic [   5:0] bat_sch_lat_session,
    input logic [  13:0] bat_sch_lat_len,
    input logic [  63:0] time_clock_ns,
    input logic [  23:0] bat_dl_q          [0:63],
    input logic [  23:0] bat_since_q       [0:63],
    input logic [   5:0] bat_ses_e1,
    input logic [  63:0] bat_sel_e1
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Carry bytes in every event but a flush
  a_len :
  assert property (ing_bat_valid && !ing_bat_flush |-> ing_bat_len != 9'd0);

  // Close only an open batch on a flush
  a_flush_close :
  assert property (bat_v_e1 && bat_flush_e1 && bat_close_e2 |-> bat_open_e2);

  // Raise the closed boundary strictly, so no batch is announced twice
  logic [31:0] last_seq[64];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 64; s++) last_seq[s] <= '0;
    end else begin
      if (bat_sch_valid) last_seq[bat_sch_session] <= bat_sch_closed_seq;
      if (con_init_valid) last_seq[con_init_session] <= con_init_iss1;
    end
  end

  function automatic logic step_neg(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return d[31];
  endfunction

  wire [31:0] step = bat_sch_closed_seq - last_seq[bat_sch_session];

  a_monotonic :
  assert property (bat_sch_valid |-> step != 32'd0 && !step[31]);

  // Early start: the batch starts at the announced boundary and is latched at its first close
  logic [31:0] erl_start;
  always @(posedge clk) begin
    if (bat_sch_erl_valid) erl_start <= bat_closed_q[bat_sch_erl_session];
  end

  a_erl_request_open :
  assert property (bat_sch_erl_valid |-> bat_open_q[bat_sch_erl_session]);
  a_erl_latch_at_deadline :
  assert property (bat_erl_live && bat_tmr[bat_sch_erl_session] && !bat_erl_gone |=> bat_sch_lat_valid);
  a_erl_latch_at_close :
  assert property (bat_sch_lat_valid |-> $past(bat_erl_live && bat_erl_close));
  a_erl_latch_len :
  assert property (bat_sch_lat_valid |-> (bat_sch_lat_len != 14'd0) &&
      (bat_sch_lat_len <= con_mss[14*bat_sch_lat_session+:14]));
  a_erl_latch_written :
  assert property (bat_sch_lat_valid |-> !step_neg(bat_end_q[bat_sch_lat_session],
      erl_start + {18'd0, bat_sch_lat_len}));
  c_erl_latch :
  cover property (bat_sch_lat_valid);

  // Track every open deadline's distance from the clock of the cycle before
  logic [23:0] prev_now;
  logic prev_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_now <= '0;
      prev_ok  <= 1'b0;
    end else begin
      prev_now <= time_clock_ns[23:0];
      prev_ok  <= 1'b1;
    end
  end

  a_clock_step :
  assert property (prev_ok |-> (time_clock_ns[23:0] - prev_now) < 24'd65536);

  // Decode the event's session exactly when the event is taken
  a_event_select :
  assert property (bat_sel_e1 == (bat_v_e1 ? (64'd1 << bat_ses_e1) : 64'd0));

  for (genvar s = 0; s < 64; s++) begin : g_since
    a_since_track :
    assert property (prev_ok && bat_open_q[s] |-> bat_since_q[s] == prev_now - bat_dl_q[s]);
  end

endmodule

bind bk_bat bk_bat_sva u_bk_bat_sva (.*);
