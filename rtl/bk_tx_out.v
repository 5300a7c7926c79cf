// Segment output register

module bk_tx_out (
    input  wire        clk,
    input  wire        rst_n,
    // beat from the payload slot
    input  wire        tx_emit_pay,
    input  wire [63:0] tx_pay_data,
    input  wire        tx_pay_end,
    input  wire        tx_pay_poison,
    input  wire [ 3:0] tx_pay_last_bytes,
    input  wire [ 5:0] tx_pay_session,
    input  wire [ 2:0] tx_pay_kind,
    input  wire [ 2:0] tx_pay_ctrl,
    input  wire [31:0] tx_pay_seq,
    input  wire [13:0] tx_pay_len,
    input  wire [31:0] tx_pay_ack,
    input  wire [31:0] tx_pay_stamp,
    // beat 0 of a staging or early frame, from its grant
    input  wire        tx_beat0_now,
    input  wire [63:0] tx_beat0_data,
    // beat from the header slot
    input  wire        tx_emit_head,
    input  wire [63:0] tx_hdr_beat_data,
    input  wire        tx_head_end,
    input  wire        tx_head_poison,
    input  wire [ 3:0] tx_hdr_last_bytes,
    input  wire [ 5:0] tx_hdr_session,
    input  wire [ 2:0] tx_hdr_kind,
    input  wire [ 2:0] tx_hdr_ctrl,
    input  wire [31:0] tx_hdr_seq,
    input  wire [13:0] tx_hdr_len,
    input  wire [31:0] tx_hdr_ack,
    input  wire [31:0] tx_hdr_stamp,
    // frames to bk_mac
    output reg         tx_mac_valid,
    input  wire        mac_tx_ready,
    output reg  [63:0] tx_mac_data,
    output reg         tx_mac_last,
    output reg  [ 3:0] tx_mac_bytes,
    output reg         tx_mac_abort,
    // frame of the held beat
    output reg         tx_out_commit,
    output reg  [ 5:0] tx_out_session,
    output reg  [ 2:0] tx_out_kind,
    output reg  [ 2:0] tx_out_ctrl,
    output reg  [31:0] tx_out_seq,
    output reg  [13:0] tx_out_len,
    output reg  [31:0] tx_out_ack,
    output reg  [31:0] tx_out_stamp
);

  `include "bk_defs.vh"

  // Output register toward the MAC
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_mac_valid <= 1'b0;
      tx_mac_data <= 64'd0;
      tx_mac_last <= 1'b0;
      tx_mac_bytes <= 4'd8;
      tx_mac_abort <= 1'b0;
      tx_out_commit <= 1'b0;
      tx_out_session <= {BK_SESSION_W{1'b0}};
      tx_out_kind <= BK_FR_DATA;
      tx_out_ctrl <= BK_CTRL_SYN;
      tx_out_seq <= 32'd0;
      tx_out_len <= {BK_LEN_W{1'b0}};
      tx_out_ack <= 32'd0;
      tx_out_stamp <= 32'd0;
    end else if (tx_emit_pay) begin
      tx_mac_valid <= 1'b1;
      tx_mac_data <= tx_pay_data;
      tx_mac_last <= tx_pay_end;
      tx_mac_bytes <= (tx_pay_end && !tx_pay_poison) ? tx_pay_last_bytes : 4'd8;
      tx_mac_abort <= tx_pay_poison;
      tx_out_commit <= !tx_pay_poison;
      tx_out_session <= tx_pay_session;
      tx_out_kind <= tx_pay_kind;
      tx_out_ctrl <= tx_pay_ctrl;
      tx_out_seq <= tx_pay_seq;
      tx_out_len <= tx_pay_len;
      tx_out_ack <= tx_pay_ack;
      tx_out_stamp <= tx_pay_stamp;
    end else if (tx_beat0_now) begin
      tx_mac_valid <= 1'b1;
      tx_mac_data  <= tx_beat0_data;
      tx_mac_last  <= 1'b0;
      tx_mac_bytes <= 4'd8;
      tx_mac_abort <= 1'b0;
    end else if (tx_emit_head) begin
      tx_mac_valid <= 1'b1;
      tx_mac_data <= tx_head_poison ? 64'd0 : tx_hdr_beat_data;
      tx_mac_last <= tx_head_end;
      tx_mac_bytes <= (tx_head_end && !tx_head_poison) ? tx_hdr_last_bytes : 4'd8;
      tx_mac_abort <= tx_head_poison;
      tx_out_commit <= !tx_head_poison;
      tx_out_session <= tx_hdr_session;
      tx_out_kind <= tx_hdr_kind;
      tx_out_ctrl <= tx_hdr_ctrl;
      tx_out_seq <= tx_hdr_seq;
      tx_out_len <= tx_hdr_len;
      tx_out_ack <= tx_hdr_ack;
      tx_out_stamp <= tx_hdr_stamp;
    end else if (mac_tx_ready) begin
      tx_mac_valid <= 1'b0;
    end
  end

endmodule
