// Interrupts and error counters

module bk_csr_irq (
    input wire clk,
    input wire rst_n,

    input wire [15:0] err_pulse,
    input wire        con_irq_valid,
    input wire [ 5:0] con_irq_session,
    input wire        con_arp_drop,

    // Clears written over the register port
    input wire        irq_status_clear,
    input wire        session_evt_lo_clear,
    input wire        session_evt_hi_clear,
    input wire [31:0] irq_clear_data,
    input wire [ 3:0] irq_enable,

    input  wire [ 3:0] err_rd_index,
    output wire [31:0] err_rd_data,
    output wire [ 3:0] irq_status_view,
    output wire [63:0] session_evt,
    output wire [31:0] arp_drops,
    output wire        irq
);

  `include "bk_defs.vh"
  `include "bk_regs.vh"

  reg     [BK_IRQ_BITS-1:1] csr_irq_status_q;
  reg     [           63:0] csr_session_evt_q;
  reg                       csr_arp_drop_q;
  reg     [           31:0] csr_arp_drops_q;
  reg     [           31:0] csr_err_count_q   [0:BK_ERR_COUNT-1];
  integer                   idx;

  // Register the error pulses where they enter, as the counter events are.
  reg     [           15:0] csr_err_pulse_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_pulse_q <= 16'd0;
    end else begin
      csr_err_pulse_q <= err_pulse;
    end
  end

  wire csr_rx_error_pulse = |{csr_err_pulse_q[BK_ERR_RX_RING_FULL:BK_ERR_RX_IP_CHECKSUM],
                          csr_err_pulse_q[BK_ERR_MAC_RX_OVERFLOW:BK_ERR_MAC_RX_FCS]};
  wire csr_tx_error_pulse = csr_err_pulse_q[BK_ERR_MAC_TX_UNDERRUN];
  wire csr_in_error_pulse = |csr_err_pulse_q[BK_ERR_RSP_BAD_LENGTH:BK_ERR_IN_MALFORMED];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_irq_status_q  <= {(BK_IRQ_BITS - 1) {1'b0}};
      csr_session_evt_q <= 64'd0;
      for (idx = 0; idx < BK_ERR_COUNT; idx = idx + 1) begin
        csr_err_count_q[idx] <= 32'd0;
      end
    end else begin
      for (idx = 0; idx < BK_ERR_COUNT; idx = idx + 1) begin
        if (csr_err_pulse_q[idx]) begin
          csr_err_count_q[idx] <= csr_err_count_q[idx] + 32'd1;
        end
      end

      // Clear by software first, so a new event in the same cycle survives
      if (irq_status_clear) begin
        csr_irq_status_q <= csr_irq_status_q & ~irq_clear_data[BK_IRQ_BITS-1:1];
      end
      if (csr_rx_error_pulse) csr_irq_status_q[BK_IRQ_RX_ERROR] <= 1'b1;
      if (csr_tx_error_pulse) csr_irq_status_q[BK_IRQ_TX_UNDERRUN] <= 1'b1;
      if (csr_in_error_pulse) csr_irq_status_q[BK_IRQ_IN_ERROR] <= 1'b1;

      if (session_evt_lo_clear) begin
        csr_session_evt_q[31:0] <= csr_session_evt_q[31:0] & ~irq_clear_data;
      end
      if (session_evt_hi_clear) begin
        csr_session_evt_q[63:32] <= csr_session_evt_q[63:32] & ~irq_clear_data;
      end
      if (con_irq_valid) begin
        csr_session_evt_q[con_irq_session] <= 1'b1;
      end
    end
  end

  // Count ARP requests dropped by bk_con
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_arp_drop_q  <= 1'b0;
      csr_arp_drops_q <= 32'd0;
    end else begin
      csr_arp_drop_q <= con_arp_drop;
      if (csr_arp_drop_q) begin
        csr_arp_drops_q <= csr_arp_drops_q + 32'd1;
      end
    end
  end

  assign irq_status_view = {csr_irq_status_q, |csr_session_evt_q};
  assign irq = |(irq_status_view & irq_enable);


  assign err_rd_data = csr_err_count_q[err_rd_index];
  assign session_evt = csr_session_evt_q;
  assign arp_drops = csr_arp_drops_q;

endmodule
