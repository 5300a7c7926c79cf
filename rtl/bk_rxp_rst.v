// RST reply for a segment of no session

module bk_rxp_rst (
    input wire clk,
    input wire rst_n,

    // Fields from the parser
    input wire        rxp_tcp_hdr0_s1,
    input wire [47:0] rxp_src_mac_q,
    input wire [31:0] rxp_src_ip_q,
    input wire [15:0] rxp_sport_q,
    input wire [15:0] rxp_dport_q,
    input wire [31:0] rxp_seq_q,
    input wire [31:0] rxp_ack_q,
    input wire [ 7:0] rxp_flags_q,
    input wire [13:0] rxp_pay_len_q,

    // Verdict
    input wire rxp_bad_unmatched_v,

    // Reply queue state for the checker
    output reg        rxp_reply_cand_v,
    output wire       rxp_reply_take_v,
    output reg  [1:0] rxp_reply_count_q,
    output reg        rxp_reply_granted_q,

    // RST to bk_sch and bk_tx
    output wire        rxp_sch_rst_valid,
    input  wire        sch_rxp_rst_ready,
    input  wire        sch_rxp_rst_done,
    input  wire        sch_rxp_rst_commit,
    output wire [31:0] rxp_sch_rst_seq,
    output wire        rxp_sch_rst_ack_en,
    output wire [31:0] rxp_sch_rst_ack,
    output wire [47:0] rxp_tx_rst_mac,
    output wire [31:0] rxp_tx_rst_ip,
    output wire [15:0] rxp_tx_rst_local_port,
    output wire [15:0] rxp_tx_rst_remote_port
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REPLY_W = 177;

  // Hold the source addresses for a reply. The next frame's Ethernet and IP
  // fields can land before this frame's verdict, its TCP fields cannot.
  reg [47:0] rxp_reply_mac_q;
  reg [31:0] rxp_reply_ip_q;
  reg        rxp_reply_src_ok_q;

  always @(posedge clk) begin
    if (rxp_tcp_hdr0_s1) begin
      rxp_reply_mac_q <= rxp_src_mac_q;
      rxp_reply_ip_q <= rxp_src_ip_q;
      rxp_reply_src_ok_q <= !rxp_src_mac_q[0] && rxp_src_ip_q != 32'd0 &&
          rxp_src_ip_q != 32'hFFFF_FFFF && rxp_src_ip_q[31:28] != 4'hE;
    end
  end

  // Offer the segment two cycles after its verdict, once SEG.SEQ + SEG.LEN
  // is summed from fields that can land with the last beat
  reg        rxp_reply_due_q;
  reg [14:0] rxp_seg_len_q;
  reg [31:0] rxp_seg_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_reply_due_q  <= 1'b0;
      rxp_reply_cand_v <= 1'b0;
    end else begin
      rxp_reply_due_q  <= rxp_bad_unmatched_v && (rxp_flags_q & BK_TCP_RST) == 8'd0;
      rxp_reply_cand_v <= rxp_reply_due_q && rxp_reply_src_ok_q;
    end
  end

  always @(posedge clk) begin
    rxp_seg_len_q <= {1'b0, rxp_pay_len_q} + {14'd0, (rxp_flags_q & BK_TCP_SYN) != 8'd0} +
        {14'd0, (rxp_flags_q & BK_TCP_FIN) != 8'd0};
    rxp_seg_end_q <= rxp_seq_q + {17'd0, rxp_seg_len_q};
  end

  // Reply to an unmatched segment that carries no RST
  wire rxp_seg_ack = (rxp_flags_q & BK_TCP_ACK) != 8'd0;
  wire [REPLY_W-1:0] rxp_reply_new = {
    rxp_reply_mac_q,
    rxp_reply_ip_q,
    rxp_dport_q,
    rxp_sport_q,
    rxp_seg_ack ? rxp_ack_q : 32'd0,
    !rxp_seg_ack,
    rxp_seg_ack ? 32'd0 : rxp_seg_end_q
  };

  // Keep two replies, the head until bk_tx has sent it whole. An aborted head is offered again.
  // The queue has three entries and the new reply goes to the one at the write pointer,
  // which is always free, so that the done event reaches only the pointers and the count.
  // Both pointers are one-hot.
  reg [REPLY_W-1:0] rxp_reply_q[0:2];
  reg [2:0] rxp_reply_rd_q;
  reg [2:0] rxp_reply_wr_q;

  wire rxp_reply_pop = sch_rxp_rst_done && sch_rxp_rst_commit;

  assign rxp_reply_take_v = rxp_reply_cand_v && (rxp_reply_count_q != 2'd2 || rxp_reply_pop);

  integer entry;
  reg [REPLY_W-1:0] rxp_reply_head_d;
  reg [REPLY_W-1:0] rxp_reply_head_q;
  reg [2:0] rxp_reply_rd_d;
  reg rxp_reply_valid_q;

  wire [1:0] rxp_reply_count_d = rxp_reply_count_q + {1'b0, rxp_reply_take_v} -
      {1'b0, rxp_reply_pop};
  wire rxp_reply_granted_d = sch_rxp_rst_ready || (rxp_reply_granted_q && !sch_rxp_rst_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_reply_rd_q <= 3'b001;
      rxp_reply_wr_q <= 3'b001;
      rxp_reply_count_q <= 2'd0;
      rxp_reply_granted_q <= 1'b0;
    end else begin
      rxp_reply_rd_q <= rxp_reply_rd_d;
      if (rxp_reply_take_v) begin
        rxp_reply_wr_q <= {rxp_reply_wr_q[1:0], rxp_reply_wr_q[2]};
      end
      rxp_reply_count_q   <= rxp_reply_count_d;
      rxp_reply_granted_q <= rxp_reply_granted_d;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < 3; entry = entry + 1) begin
      if (rxp_reply_cand_v && rxp_reply_wr_q[entry]) begin
        rxp_reply_q[entry] <= rxp_reply_new;
      end
    end
  end

  // Register the head and its valid from the state after this edge, so that
  // both leave the unit from flops and drop in the cycle after a grant. The
  // head is prepared for both outcomes of the done input, which arrives late.
  reg [REPLY_W-1:0] rxp_reply_stay;
  reg [REPLY_W-1:0] rxp_reply_next;
  wire [2:0] rxp_reply_rd_rot = {rxp_reply_rd_q[1:0], rxp_reply_rd_q[2]};

  always @* begin
    rxp_reply_rd_d = rxp_reply_pop ? rxp_reply_rd_rot : rxp_reply_rd_q;
    rxp_reply_stay = {REPLY_W{1'b0}};
    rxp_reply_next = {REPLY_W{1'b0}};
    for (entry = 0; entry < 3; entry = entry + 1) begin
      if (rxp_reply_rd_q[entry]) begin
        rxp_reply_stay = (rxp_reply_cand_v && rxp_reply_wr_q[entry]) ? rxp_reply_new :
            rxp_reply_q[entry];
      end
      if (rxp_reply_rd_rot[entry]) begin
        rxp_reply_next = (rxp_reply_cand_v && rxp_reply_wr_q[entry]) ? rxp_reply_new :
            rxp_reply_q[entry];
      end
    end
    rxp_reply_head_d = rxp_reply_pop ? rxp_reply_next : rxp_reply_stay;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_reply_valid_q <= 1'b0;
    end else begin
      rxp_reply_valid_q <= rxp_reply_count_d != 2'd0 && !rxp_reply_granted_d;
    end
  end

  always @(posedge clk) begin
    rxp_reply_head_q <= rxp_reply_head_d;
  end

  assign rxp_sch_rst_valid = rxp_reply_valid_q;
  assign {rxp_tx_rst_mac, rxp_tx_rst_ip, rxp_tx_rst_local_port, rxp_tx_rst_remote_port,
          rxp_sch_rst_seq, rxp_sch_rst_ack_en, rxp_sch_rst_ack} = rxp_reply_head_q;

endmodule
