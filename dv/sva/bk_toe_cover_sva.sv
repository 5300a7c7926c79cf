// Range-end cover points

module bk_toe_cover_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          sch_tx_valid,
    input logic          tx_sch_ready,
    input logic [   2:0] sch_tx_kind,
    input logic [   5:0] sch_tx_session,
    input logic [  13:0] sch_tx_len,
    input logic [ 895:0] con_mss,
    input logic          ing_bat_valid,
    input logic          ing_bat_flush,
    input logic [   5:0] ing_bat_session,
    input logic [   8:0] ing_bat_len,
    input logic [1279:0] cfg_ses_cutoff_ns,
    input logic          con_init_valid,
    input logic [   5:0] con_init_session,
    input logic [ 255:0] cfg_ses_rcv_wscale,
    input logic [2047:0] cfg_ses_min_rto_ns,
    input logic [ 447:0] cfg_ses_part_size
);

  // Look up the granted, written and opened session
  logic        data_sent;
  logic [13:0] sent_mss;
  logic        order_written;
  logic [19:0] order_cutoff;
  logic [ 3:0] open_wscale;
  logic [31:0] open_min_rto;
  logic [ 6:0] open_part_size;

  assign data_sent = sch_tx_valid && tx_sch_ready && (sch_tx_kind == 3'd0);
  assign sent_mss = con_mss[sch_tx_session*14+:14];
  assign order_written = ing_bat_valid && !ing_bat_flush;
  assign order_cutoff = cfg_ses_cutoff_ns[ing_bat_session*20+:20];
  assign open_wscale = cfg_ses_rcv_wscale[con_init_session*4+:4];
  assign open_min_rto = cfg_ses_min_rto_ns[con_init_session*32+:32];
  assign open_part_size = cfg_ses_part_size[con_init_session*7+:7];

  // Full segments at the smallest and largest MSS
  c_mss_88 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_sent && (sent_mss == 14'd88) && (sch_tx_len == 14'd88));
  c_mss_9000 :
  cover property (@(posedge clk) disable iff (!rst_n)
      data_sent && (sent_mss == 14'd9000) && (sch_tx_len == 14'd9000));

  // Orders batched under the shortest and longest cutoff
  c_cutoff_0 :
  cover property (@(posedge clk) disable iff (!rst_n) order_written && (order_cutoff == 20'd0));
  c_cutoff_1ms :
  cover property (@(posedge clk) disable iff (!rst_n) order_written && (order_cutoff == 20'd1000000));

  // Sessions opened at each end of the window scale, RTO floor and partition size
  c_wscale_0 :
  cover property (@(posedge clk) disable iff (!rst_n) con_init_valid && (open_wscale == 4'd0));
  c_wscale_14 :
  cover property (@(posedge clk) disable iff (!rst_n) con_init_valid && (open_wscale == 4'd14));
  c_min_rto_10us :
  cover property (@(posedge clk) disable iff (!rst_n) con_init_valid && (open_min_rto == 32'd10000));
  c_min_rto_1s :
  cover property (@(posedge clk) disable iff (!rst_n) con_init_valid && (open_min_rto == 32'd1000000000));
  c_part_4k :
  cover property (@(posedge clk) disable iff (!rst_n) con_init_valid && (open_part_size == 7'd1));
  c_part_256k :
  cover property (@(posedge clk) disable iff (!rst_n) con_init_valid && (open_part_size == 7'd64));

  // Shortest and longest order messages
  c_msg_32 :
  cover property (@(posedge clk) disable iff (!rst_n) order_written && (ing_bat_len == 9'd32));
  c_msg_256 :
  cover property (@(posedge clk) disable iff (!rst_n) order_written && (ing_bat_len == 9'd256));

endmodule

bind bk_toe bk_toe_cover_sva u_bk_toe_cover_sva (.*);
