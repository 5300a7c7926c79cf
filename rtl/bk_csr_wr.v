// Register write decode

module bk_csr_wr (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite write channels
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output reg  [ 1:0] s_axil_bresp,
    output reg         s_axil_bvalid,
    input  wire        s_axil_bready,

    input wire         wr_open,
    input wire         wr_hold,
    input wire         wr_ut_busy,
    input wire         wr_bkt_busy,
    input wire [255:0] con_state,

    // Accepted write
    output wire        wr_do,
    output wire [15:0] wr_addr,
    output wire [31:0] wr_data,
    output wire        wr_in_global,
    output wire        wr_in_tables,
    output wire        wr_in_profile,
    output wire        wr_in_session,
    output wire        wr_session_closed
);

  `include "bk_defs.vh"
  `include "bk_regs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer S = BK_SESSIONS;

  // Closed flags of the sessions, registered where con_state enters, for the lock check of
  // the session registers
  reg [S-1:0] csr_closed_q;
  integer closed_ses;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_closed_q <= {S{1'b1}};
    end else begin
      for (closed_ses = 0; closed_ses < S; closed_ses = closed_ses + 1) begin
        csr_closed_q[closed_ses] <= (con_state[closed_ses*BK_STATE_W+:BK_STATE_W] == BK_ST_CLOSED);
      end
    end
  end

  // Write channel capture
  reg        csr_aw_held_q;
  reg [15:0] csr_aw_addr_q;
  reg        csr_w_held_q;
  reg [31:0] csr_w_data_q;
  reg [ 3:0] csr_w_strb_q;

  assign s_axil_awready = wr_open && !csr_aw_held_q;
  assign s_axil_wready  = wr_open && !csr_w_held_q;

  // Hold writes while an open sends its session's row
  wire csr_wr_fire = csr_aw_held_q && csr_w_held_q && !s_axil_bvalid && !wr_hold;

  // Decode the write address
  wire [5:0] csr_wr_session = wr_addr[11:6];
  wire [5:0] csr_wr_ses_reg = wr_addr[5:0];
  assign wr_in_global = (wr_addr[15:8] == 8'h00);
  assign wr_in_tables = (wr_addr[15:8] == 8'h01);
  assign wr_in_profile = (wr_addr[15:9] == 7'b0000_001);
  assign wr_in_session = (wr_addr[15:12] == 4'h1);
  assign wr_session_closed = csr_closed_q[csr_wr_session];
  wire csr_wr_ses_locked = (csr_wr_ses_reg == BK_SES_REMOTE_IP) || (csr_wr_ses_reg == BK_SES_PORTS) ||
                       (csr_wr_ses_reg == BK_SES_NEXTHOP_LO) || (csr_wr_ses_reg == BK_SES_NEXTHOP_HI) ||
                       (csr_wr_ses_reg == BK_SES_TCP) || (csr_wr_ses_reg == BK_SES_RCV_WND) ||
                       (csr_wr_ses_reg == BK_SES_PARTITION);
  wire csr_wr_ses_known = (csr_wr_ses_reg[1:0] == 2'b00);
  wire csr_wr_strb_ok = (csr_w_strb_q == 4'hF);

  reg csr_wr_ok;

  always @(*) begin
    csr_wr_ok = 1'b0;
    if (wr_in_global) begin
      case (wr_addr)
        BK_REG_IP_CONFIG, BK_REG_MAC_LO, BK_REG_MAC_HI, BK_REG_IP_ADDR,
        BK_REG_TIME_INC_FRAC, BK_REG_TIME_INC_INT, BK_REG_TIMEBASE_LO, BK_REG_TIMEBASE_HI,
        BK_REG_IRQ_STATUS, BK_REG_IRQ_ENABLE, BK_REG_SESSION_EVT_LO, BK_REG_SESSION_EVT_HI,
        BK_REG_ISS_KEY0, BK_REG_ISS_KEY1, BK_REG_ISS_KEY2, BK_REG_ISS_KEY3,
        BK_REG_SYN_RTO, BK_REG_RETRIES, BK_REG_TIME_WAIT, BK_REG_ARP_TIMEOUT:
        csr_wr_ok = 1'b1;
        default: csr_wr_ok = 1'b0;
      endcase
    end else if (wr_in_tables) begin
      case (wr_addr)
        BK_REG_USER_INDEX, BK_REG_USER_DATA, BK_REG_BKT_INDEX, BK_REG_BKT_RATE_LO,
        BK_REG_BKT_RATE_HI, BK_REG_BKT_BURST:
        csr_wr_ok = 1'b1;
        BK_REG_USER_CMD: csr_wr_ok = !wr_ut_busy;
        BK_REG_BKT_CMD: csr_wr_ok = !wr_bkt_busy;
        default: csr_wr_ok = 1'b0;
      endcase
    end else if (wr_in_profile) begin
      csr_wr_ok = (wr_addr[1:0] == 2'b00);
    end else if (wr_in_session) begin
      csr_wr_ok = csr_wr_ses_known && !(csr_wr_ses_locked && !wr_session_closed);
    end
    csr_wr_ok = csr_wr_ok && csr_wr_strb_ok;
  end

  assign wr_do   = csr_wr_fire && csr_wr_ok;

  assign wr_addr = csr_aw_addr_q;
  assign wr_data = csr_w_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_aw_held_q <= 1'b0;
      csr_aw_addr_q <= 16'd0;
      csr_w_held_q  <= 1'b0;
      csr_w_data_q  <= 32'd0;
      csr_w_strb_q  <= 4'd0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      // Capture address and data independently
      if (s_axil_awvalid && s_axil_awready) begin
        csr_aw_held_q <= 1'b1;
        csr_aw_addr_q <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        csr_w_held_q <= 1'b1;
        csr_w_data_q <= s_axil_wdata;
        csr_w_strb_q <= s_axil_wstrb;
      end

      // Respond
      if (csr_wr_fire) begin
        csr_aw_held_q <= 1'b0;
        csr_w_held_q  <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= csr_wr_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end

    end
  end

endmodule
