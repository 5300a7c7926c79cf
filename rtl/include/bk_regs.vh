// Register map, byte addresses on the AXI4-Lite port

// Each unit includes the whole set and uses only part of it
/* verilator lint_off UNUSEDPARAM */

// Global
localparam [15:0] BK_REG_ID            = 16'h0000;
localparam [15:0] BK_REG_IP_CONFIG     = 16'h0004;
localparam [15:0] BK_REG_MAC_LO        = 16'h0008;
localparam [15:0] BK_REG_MAC_HI        = 16'h000C;
localparam [15:0] BK_REG_IP_ADDR       = 16'h0010;
localparam [15:0] BK_REG_TIME_INC_FRAC = 16'h0014;
localparam [15:0] BK_REG_TIME_INC_INT  = 16'h0018;
localparam [15:0] BK_REG_TIMEBASE_LO   = 16'h0020;
localparam [15:0] BK_REG_TIMEBASE_HI   = 16'h0024;
localparam [15:0] BK_REG_CLOCK_LO      = 16'h0028;
localparam [15:0] BK_REG_CLOCK_HI      = 16'h002C;
localparam [15:0] BK_REG_IRQ_STATUS    = 16'h0030;
localparam [15:0] BK_REG_IRQ_ENABLE    = 16'h0034;
localparam [15:0] BK_REG_SESSION_EVT_LO = 16'h0038;
localparam [15:0] BK_REG_SESSION_EVT_HI = 16'h003C;
localparam [15:0] BK_REG_ISS_KEY0      = 16'h0040;
localparam [15:0] BK_REG_ISS_KEY1      = 16'h0044;
localparam [15:0] BK_REG_ISS_KEY2      = 16'h0048;
localparam [15:0] BK_REG_ISS_KEY3      = 16'h004C;
localparam [15:0] BK_REG_SYN_RTO       = 16'h0050;
localparam [15:0] BK_REG_RETRIES       = 16'h0054;
localparam [15:0] BK_REG_TIME_WAIT     = 16'h0058;
localparam [15:0] BK_REG_ARP_TIMEOUT   = 16'h005C;
localparam [15:0] BK_REG_STATUS        = 16'h0060;
localparam [15:0] BK_REG_ARP_DROPS     = 16'h0064;
localparam [15:0] BK_REG_ERR_BASE      = 16'h0080;  // 16 counters, 4 bytes apart

// Indirect table access
localparam [15:0] BK_REG_USER_INDEX    = 16'h0100;
localparam [15:0] BK_REG_USER_DATA     = 16'h0104;
localparam [15:0] BK_REG_USER_CMD      = 16'h0108;
localparam [15:0] BK_REG_BKT_INDEX     = 16'h0110;
localparam [15:0] BK_REG_BKT_RATE_LO   = 16'h0114;
localparam [15:0] BK_REG_BKT_RATE_HI   = 16'h0118;
localparam [15:0] BK_REG_BKT_BURST     = 16'h011C;
localparam [15:0] BK_REG_BKT_TOKENS    = 16'h0120;
localparam [15:0] BK_REG_BKT_CMD       = 16'h0124;

// Profiles: profile p at BASE + 32 p, types 4 k to 4 k + 3 at + 4 k
localparam [15:0] BK_REG_PROFILE_BASE  = 16'h0200;

// Session settings: session s at BASE + 64 s
localparam [15:0] BK_REG_SES_BASE      = 16'h1000;
localparam [5:0]  BK_SES_CTRL          = 6'h00;
localparam [5:0]  BK_SES_REMOTE_IP     = 6'h04;
localparam [5:0]  BK_SES_PORTS         = 6'h08;
localparam [5:0]  BK_SES_NEXTHOP_LO    = 6'h0C;
localparam [5:0]  BK_SES_NEXTHOP_HI    = 6'h10;
localparam [5:0]  BK_SES_TCP           = 6'h14;
localparam [5:0]  BK_SES_RCV_WND       = 6'h18;
localparam [5:0]  BK_SES_CUTOFF        = 6'h1C;
localparam [5:0]  BK_SES_ORDER_LIMIT   = 6'h20;
localparam [5:0]  BK_SES_QUEUE_LIMIT   = 6'h24;
localparam [5:0]  BK_SES_PARTITION     = 6'h28;
localparam [5:0]  BK_SES_MIN_RTO       = 6'h2C;
localparam [5:0]  BK_SES_MAX_RTO       = 6'h30;
localparam [5:0]  BK_SES_DELACK        = 6'h34;
localparam [5:0]  BK_SES_KEEPALIVE     = 6'h38;
localparam [5:0]  BK_SES_CMD           = 6'h3C;

// Session counters: session s, counter k at BASE + 64 s + 4 k
localparam [15:0] BK_REG_CNT_BASE      = 16'h2000;

// Session status: session s at BASE + 4 s
localparam [15:0] BK_REG_SES_STATUS_BASE = 16'h3000;

// Reset values
localparam [31:0] BK_ID_VALUE          = 32'h424B_0100;
localparam [31:0] BK_TIME_INC_FRAC_RST = 32'hBD37_A6F5;  // 1.739130435 ns at 575 MHz
localparam [31:0] BK_TIME_INC_INT_RST  = 32'd1;
localparam [31:0] BK_SYN_RTO_RST       = 32'd1_000_000;
localparam [31:0] BK_RETRIES_RST       = 32'h0000_0835;  // data 8, ARP 3, SYN 5
localparam [31:0] BK_TIME_WAIT_RST     = 32'd1_000_000;
localparam [31:0] BK_ARP_TIMEOUT_RST   = 32'd100_000;
localparam [31:0] BK_IP_CONFIG_RST     = 32'h0000_0040;  // TOS 0, TTL 64

// Interrupt status bits
localparam integer BK_IRQ_SESSION      = 0;
localparam integer BK_IRQ_RX_ERROR     = 1;
localparam integer BK_IRQ_TX_UNDERRUN  = 2;
localparam integer BK_IRQ_IN_ERROR     = 3;
localparam integer BK_IRQ_BITS         = 4;
/* verilator lint_on UNUSEDPARAM */
