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
    input logic        bat_v_e1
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

  wire [31:0] step = bat_sch_closed_seq - last_seq[bat_sch_session];

  a_monotonic :
  assert property (bat_sch_valid |-> step != 32'd0 && !step[31]);

endmodule

bind bk_bat bk_bat_sva u_bk_bat_sva (.*);
