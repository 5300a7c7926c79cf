// Segment done events

module bk_tx_done (
    input  wire        clk,
    input  wire        rst_n,
    // last beat taken by bk_mac
    input  wire        tx_mac_valid,
    input  wire        mac_tx_ready,
    input  wire        tx_mac_last,
    input  wire        tx_out_commit,
    input  wire [ 5:0] tx_out_session,
    input  wire [ 2:0] tx_out_kind,
    input  wire [ 2:0] tx_out_ctrl,
    input  wire [31:0] tx_out_seq,
    input  wire [13:0] tx_out_len,
    input  wire [31:0] tx_out_ack,
    input  wire [31:0] tx_out_stamp,
    // aborted frame that sent no beat
    input  wire        tx_head_drop,
    input  wire [ 5:0] tx_hdr_session,
    input  wire [ 2:0] tx_hdr_kind,
    input  wire [ 2:0] tx_hdr_ctrl,
    input  wire [31:0] tx_hdr_seq,
    input  wire [13:0] tx_hdr_len,
    input  wire [31:0] tx_hdr_ack,
    input  wire [31:0] tx_hdr_stamp,
    // verdict of a staging frame
    input  wire        ing_tx_vrd_valid,
    input  wire        ing_tx_vrd_admit,
    input  wire [ 5:0] tx_stg_session_q,
    // events to bk_sch
    output reg         tx_sch_done_valid,
    output reg         tx_sch_done_commit,
    output reg  [ 5:0] tx_sch_done_session,
    output reg  [ 2:0] tx_sch_done_kind,
    output reg  [ 2:0] tx_sch_done_ctrl,
    output reg  [31:0] tx_sch_done_seq,
    output reg  [13:0] tx_sch_done_len,
    output reg  [31:0] tx_sch_done_ack,
    output reg  [31:0] tx_sch_done_stamp,
    output reg         tx_sch_rej_valid,
    output reg  [ 5:0] tx_sch_rej_session
);

  `include "bk_defs.vh"

  // Report each frame once its last beat is taken
  wire tx_out_done = tx_mac_valid && mac_tx_ready && tx_mac_last;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_sch_done_valid <= 1'b0;
      tx_sch_done_commit <= 1'b0;
      tx_sch_done_session <= {BK_SESSION_W{1'b0}};
      tx_sch_done_kind <= BK_FR_DATA;
      tx_sch_done_ctrl <= BK_CTRL_SYN;
      tx_sch_done_seq <= 32'd0;
      tx_sch_done_len <= {BK_LEN_W{1'b0}};
      tx_sch_done_ack <= 32'd0;
      tx_sch_done_stamp <= 32'd0;
    end else begin
      tx_sch_done_valid <= tx_out_done || tx_head_drop;
      if (tx_out_done) begin
        tx_sch_done_commit <= tx_out_commit;
        tx_sch_done_session <= tx_out_session;
        tx_sch_done_kind <= tx_out_kind;
        tx_sch_done_ctrl <= tx_out_ctrl;
        tx_sch_done_seq <= tx_out_seq;
        tx_sch_done_len <= tx_out_len;
        tx_sch_done_ack <= tx_out_ack;
        tx_sch_done_stamp <= tx_out_stamp;
      end else if (tx_head_drop) begin
        tx_sch_done_commit <= 1'b0;
        tx_sch_done_session <= tx_hdr_session;
        tx_sch_done_kind <= tx_hdr_kind;
        tx_sch_done_ctrl <= tx_hdr_ctrl;
        tx_sch_done_seq <= tx_hdr_seq;
        tx_sch_done_len <= tx_hdr_len;
        tx_sch_done_ack <= tx_hdr_ack;
        tx_sch_done_stamp <= tx_hdr_stamp;
      end
    end
  end

  // Tell bk_sch of a rejected staging frame, which it counts once whatever ended the frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_sch_rej_valid   <= 1'b0;
      tx_sch_rej_session <= {BK_SESSION_W{1'b0}};
    end else begin
      tx_sch_rej_valid <= ing_tx_vrd_valid && !ing_tx_vrd_admit;
      if (ing_tx_vrd_valid) begin
        tx_sch_rej_session <= tx_stg_session_q;
      end
    end
  end

endmodule
