// Session byte counters

module bk_csr_bytes (
    input wire clk,
    input wire rst_n,

    // Segment counter events, registered where they entered bk_csr
    input wire        bytes_tx_valid,
    input wire [ 5:0] bytes_tx_session,
    input wire [ 3:0] bytes_tx_id,
    input wire [13:0] bytes_tx_amount,
    input wire        bytes_rx_valid,
    input wire [ 5:0] bytes_rx_session,
    input wire [ 3:0] bytes_rx_id,
    input wire [13:0] bytes_rx_amount,

    // Clear on open
    input wire       bytes_clear_valid,
    input wire [5:0] bytes_clear_session,

    // Register read: {carry, count} of one counter
    input  wire [ 5:0] bytes_rd_session,
    input  wire        bytes_rd_tx,
    output wire [32:0] bytes_rd_split
);

  `include "bk_defs.vh"

  localparam integer S = BK_SESSIONS;

  integer idx;

  // Byte counters travel with the segment counters. Each is kept as two
  // 16-bit halves and a carry of the lower half that the upper half has not
  // taken yet, so that an add is 16 bits long and the upper half takes the
  // carry of the add before it beside it. A read adds the carry in.
  reg [31:0] csr_tx_bytes_q[0:S-1];
  reg [31:0] csr_rx_bytes_q[0:S-1];
  reg [S-1:0] csr_tx_bytes_carry_q;
  reg [S-1:0] csr_rx_bytes_carry_q;

  // Split count: {carry, upper half, lower half}
  function automatic [32:0] csr_bytes_add;
    input [32:0] count;
    input [13:0] amount;
    reg [16:0] low;
    begin
      low = {1'b0, count[15:0]} + {3'd0, amount};
      csr_bytes_add = {low[16], count[31:16] + {15'd0, count[32]}, low[15:0]};
    end
  endfunction

  // Read the old count one cycle ahead of the add, so that the select among
  // the sessions and the add are in different cycles. A count being written
  // for the same session is forwarded, and one cleared by an open reads 0.
  wire        csr_tx_evt = bytes_tx_valid && (bytes_tx_id == BK_CNT_TX_SEGMENTS);
  wire        csr_rx_evt = bytes_rx_valid && (bytes_rx_id == BK_CNT_RX_SEGMENTS);
  reg         csr_tx_add_q;
  reg  [ 5:0] csr_tx_add_session_q;
  reg  [13:0] csr_tx_add_amount_q;
  reg  [32:0] csr_tx_add_old_q;
  reg         csr_rx_add_q;
  reg  [ 5:0] csr_rx_add_session_q;
  reg  [13:0] csr_rx_add_amount_q;
  reg  [32:0] csr_rx_add_old_q;
  wire [32:0] csr_tx_add_sum = csr_bytes_add(csr_tx_add_old_q, csr_tx_add_amount_q);
  wire [32:0] csr_rx_add_sum = csr_bytes_add(csr_rx_add_old_q, csr_rx_add_amount_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tx_add_q         <= 1'b0;
      csr_tx_add_session_q <= 6'd0;
      csr_tx_add_amount_q  <= 14'd0;
      csr_tx_add_old_q     <= 33'd0;
      csr_rx_add_q         <= 1'b0;
      csr_rx_add_session_q <= 6'd0;
      csr_rx_add_amount_q  <= 14'd0;
      csr_rx_add_old_q     <= 33'd0;
    end else begin
      csr_tx_add_q         <= csr_tx_evt;
      csr_tx_add_session_q <= bytes_tx_session;
      csr_tx_add_amount_q  <= bytes_tx_amount;
      if (bytes_clear_valid && (bytes_clear_session == bytes_tx_session)) begin
        csr_tx_add_old_q <= 33'd0;
      end else if (csr_tx_add_q && (csr_tx_add_session_q == bytes_tx_session)) begin
        csr_tx_add_old_q <= csr_tx_add_sum;
      end else begin
        csr_tx_add_old_q <= {
          csr_tx_bytes_carry_q[bytes_tx_session], csr_tx_bytes_q[bytes_tx_session]
        };
      end
      csr_rx_add_q         <= csr_rx_evt;
      csr_rx_add_session_q <= bytes_rx_session;
      csr_rx_add_amount_q  <= bytes_rx_amount;
      if (bytes_clear_valid && (bytes_clear_session == bytes_rx_session)) begin
        csr_rx_add_old_q <= 33'd0;
      end else if (csr_rx_add_q && (csr_rx_add_session_q == bytes_rx_session)) begin
        csr_rx_add_old_q <= csr_rx_add_sum;
      end else begin
        csr_rx_add_old_q <= {
          csr_rx_bytes_carry_q[bytes_rx_session], csr_rx_bytes_q[bytes_rx_session]
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tx_bytes_carry_q <= {S{1'b0}};
      csr_rx_bytes_carry_q <= {S{1'b0}};
      for (idx = 0; idx < S; idx = idx + 1) begin
        csr_tx_bytes_q[idx] <= 32'd0;
        csr_rx_bytes_q[idx] <= 32'd0;
      end
    end else begin
      if (bytes_clear_valid) begin
        csr_tx_bytes_q[bytes_clear_session]       <= 32'd0;
        csr_rx_bytes_q[bytes_clear_session]       <= 32'd0;
        csr_tx_bytes_carry_q[bytes_clear_session] <= 1'b0;
        csr_rx_bytes_carry_q[bytes_clear_session] <= 1'b0;
      end
      if (csr_tx_add_q) begin
        csr_tx_bytes_q[csr_tx_add_session_q]       <= csr_tx_add_sum[31:0];
        csr_tx_bytes_carry_q[csr_tx_add_session_q] <= csr_tx_add_sum[32];
      end
      if (csr_rx_add_q) begin
        csr_rx_bytes_q[csr_rx_add_session_q]       <= csr_rx_add_sum[31:0];
        csr_rx_bytes_carry_q[csr_rx_add_session_q] <= csr_rx_add_sum[32];
      end
    end
  end


  assign bytes_rd_split = bytes_rd_tx ?
      {csr_tx_bytes_carry_q[bytes_rd_session], csr_tx_bytes_q[bytes_rd_session]} :
      {csr_rx_bytes_carry_q[bytes_rd_session], csr_rx_bytes_q[bytes_rd_session]};

endmodule
