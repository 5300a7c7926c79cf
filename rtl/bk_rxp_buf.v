// Receive ring and descriptor FIFO

module bk_rxp_buf (
    input wire clk,
    input wire rst_n,

    // Payload words from the parser
    input wire        rxp_ring_we,
    input wire [11:0] rxp_ring_addr,
    input wire [63:0] rxp_ring_data,

    // Ring reads from bk_vrx
    input  wire        vrx_rxp_rd_valid,
    input  wire [11:0] vrx_rxp_rd_addr,
    output reg  [63:0] rxp_vrx_rd_data,

    // Validated descriptors in, one at a time out
    input  wire         rxp_desc_we,
    input  wire [176:0] rxp_desc_data,
    output wire         rxp_desc_full,
    output wire         rxp_desc_valid,
    input  wire         rxp_desc_ready,
    output wire [176:0] rxp_desc_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bk_defs.vh"
  `include "bk_rxp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Ring, read data registered once more for the two-cycle latency
  wire [63:0] rxp_ring_rd_data;
  reg         rxp_ring_rd_s2;

  bk_ram_1w1r #(
      .WIDTH (64),
      .DEPTH (BK_RING_WORDS),
      .ADDR_W(BK_RING_WORD_W)
  ) u_ring (
      .clk        (clk),
      .ram_wr_en  (rxp_ring_we),
      .ram_wr_addr(rxp_ring_addr),
      .ram_wr_data(rxp_ring_data),
      .ram_rd_en  (vrx_rxp_rd_valid),
      .ram_rd_addr(vrx_rxp_rd_addr),
      .ram_rd_data(rxp_ring_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_ring_rd_s2 <= 1'b0;
    end else begin
      rxp_ring_rd_s2 <= vrx_rxp_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rxp_ring_rd_s2) begin
      rxp_vrx_rd_data <= rxp_ring_rd_data;
    end
  end

  // Descriptor FIFO; the write pointer is the validated one, since an entry
  // is written only for a frame that passed every check
  reg [BK_RXD_ADDR_W:0] rxp_desc_valwr_q;
  reg [BK_RXD_ADDR_W:0] rxp_desc_rd_q;
  reg rxp_desc_pending_q;
  reg rxp_desc_out_q;
  wire [176:0] rxp_desc_rd_data;
  reg [176:0] rxp_desc_word_q;
  wire rxp_desc_issue = !rxp_desc_out_q && !rxp_desc_pending_q && rxp_desc_rd_q != rxp_desc_valwr_q;

  assign rxp_desc_full = rxp_desc_valwr_q - rxp_desc_rd_q == BK_RXD_DEPTH[BK_RXD_ADDR_W:0];

  bk_ram_1w1r #(
      .WIDTH (BK_RXD_W),
      .DEPTH (BK_RXD_DEPTH),
      .ADDR_W(BK_RXD_ADDR_W)
  ) u_desc (
      .clk        (clk),
      .ram_wr_en  (rxp_desc_we),
      .ram_wr_addr(rxp_desc_valwr_q[BK_RXD_ADDR_W-1:0]),
      .ram_wr_data(rxp_desc_data),
      .ram_rd_en  (rxp_desc_issue),
      .ram_rd_addr(rxp_desc_rd_q[BK_RXD_ADDR_W-1:0]),
      .ram_rd_data(rxp_desc_rd_data)
  );

  // Register the word as the valid rises, so that no read data pin reaches an output. The word
  // shows while the read is pending a cycle later than the RAM gives it, and valid is low then.
  always @(posedge clk) begin
    if (rxp_desc_pending_q) begin
      rxp_desc_word_q <= rxp_desc_rd_data;
    end
  end

  assign rxp_desc_out = rxp_desc_word_q;

  // Hold the read word in the RAM output until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_desc_valwr_q <= {(BK_RXD_ADDR_W + 1) {1'b0}};
      rxp_desc_rd_q <= {(BK_RXD_ADDR_W + 1) {1'b0}};
      rxp_desc_pending_q <= 1'b0;
      rxp_desc_out_q <= 1'b0;
    end else begin
      if (rxp_desc_we) begin
        rxp_desc_valwr_q <= rxp_desc_valwr_q + 1'b1;
      end
      rxp_desc_pending_q <= rxp_desc_issue;
      if (rxp_desc_issue) begin
        rxp_desc_rd_q <= rxp_desc_rd_q + 1'b1;
      end
      if (rxp_desc_pending_q) begin
        rxp_desc_out_q <= 1'b1;
      end else if (rxp_desc_ready) begin
        rxp_desc_out_q <= 1'b0;
      end
    end
  end

  assign rxp_desc_valid = rxp_desc_out_q;

endmodule
