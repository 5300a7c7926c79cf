// Balchik-TOE widths, codes and state encodings

// Each unit includes the whole set and uses only part of it
/* verilator lint_off UNUSEDPARAM */

// Sizes
localparam integer BK_SESSIONS      = 64;
localparam integer BK_SESSION_W     = 6;
localparam integer BK_USERS         = 16384;
localparam integer BK_USER_W        = 14;
localparam integer BK_PROFILES      = 16;
localparam integer BK_PROFILE_W     = 4;
localparam integer BK_MSG_TYPES     = 32;
localparam integer BK_MSG_TYPE_W    = 5;
localparam integer BK_SEQ_W         = 32;
localparam integer BK_TIME_W        = 64;
localparam integer BK_LEN_W         = 14;    // segment and frame lengths up to 16,383 bytes
localparam integer BK_MSGLEN_W      = 9;     // message lengths up to 256 bytes
localparam integer BK_STREAM_W      = 256;
localparam integer BK_STREAM_KEEP_W = 32;
localparam integer BK_XGMII_W       = 64;
localparam integer BK_XGMII_C_W     = 8;
localparam integer BK_AXIL_ADDR_W   = 16;
localparam integer BK_AXIL_DATA_W   = 32;

// Retransmission buffer: 256 KiB, four 64-bit lanes of 8,192 words, 32-byte rows
localparam integer BK_RTX_BYTES     = 262144;
localparam integer BK_RTX_OFF_W     = 18;
localparam integer BK_RTX_ROWS      = 8192;
localparam integer BK_RTX_ROW_W     = 13;
localparam integer BK_RTX_LANES     = 4;
localparam integer BK_PART_UNIT_W   = 12;    // partitions in 4 KiB units
localparam integer BK_PART_BASE_W   = 6;     // base, 0 to 63 units
localparam integer BK_PART_SIZE_W   = 7;     // size, 1 to 64 units

// Receive ring: 32 KiB as 4,096 words of 64 bits, room for two 9,000-byte segments
localparam integer BK_RING_WORDS    = 4096;
localparam integer BK_RING_PTR_W    = 15;    // byte pointer

// Settings widths
localparam integer BK_MSS_W         = 14;
localparam integer BK_WSCALE_W      = 4;
localparam integer BK_WND_W         = 32;    // scaled window in bytes
localparam integer BK_CUTOFF_W      = 20;    // 0 to 1,000,000 ns
localparam integer BK_BAT_EARLY_NS  = 6;     // early-start request distance before a deadline
localparam integer BK_QLIMIT_W      = 19;    // 0 to 262,144 bytes
localparam integer BK_OLIMIT_W      = 16;
localparam integer BK_RTO_W         = 32;    // ns
localparam integer BK_DELACK_W      = 24;    // ns
localparam integer BK_KA_IDLE_W     = 32;    // ns
localparam integer BK_KA_COUNT_W    = 4;

// Throttle fixed point
localparam integer BK_RATE_W        = 34;    // tokens per ns, units of 2^-40
localparam integer BK_BURST_W       = 16;
localparam integer BK_TOKEN_W       = 56;    // 16.40
localparam integer BK_TOKEN_FRAC_W  = 40;
localparam integer BK_DT_W          = 46;

// Ingress stream kinds (tuser)
localparam integer BK_IN_KIND_W     = 2;
localparam [1:0] BK_IN_ORDER        = 2'd0;
localparam [1:0] BK_IN_SESSION_MSG  = 2'd1;
localparam [1:0] BK_IN_FLUSH        = 2'd2;
localparam [1:0] BK_IN_RESERVED     = 2'd3;

// Response stream kinds (tuser)
localparam integer BK_OUT_KIND_W    = 2;
localparam [1:0] BK_OUT_VENUE       = 2'd0;  // tdest = user tag
localparam [1:0] BK_OUT_REJECT      = 2'd1;  // tdest = user tag
localparam [1:0] BK_OUT_SESSION_MSG = 2'd2;  // tdest = session
localparam [1:0] BK_OUT_EVENT       = 2'd3;  // tdest = session
localparam integer BK_OUT_DEST_W    = 14;

// Local reject reasons
localparam integer BK_REASON_W      = 4;
localparam [3:0] BK_RSN_NONE          = 4'd0;
localparam [3:0] BK_RSN_MALFORMED     = 4'd1;
localparam [3:0] BK_RSN_USER_DISABLED = 4'd2;
localparam [3:0] BK_RSN_SESSION_DOWN  = 4'd3;
localparam [3:0] BK_RSN_QUEUE_FULL    = 4'd4;
localparam [3:0] BK_RSN_USER_RATE     = 4'd5;
localparam [3:0] BK_RSN_VENUE_RATE    = 4'd6;
localparam [3:0] BK_RSN_SESSION_CLOSED = 4'd7;

// Connection states
localparam integer BK_STATE_W       = 4;
localparam [3:0] BK_ST_CLOSED       = 4'd0;
localparam [3:0] BK_ST_ARP_WAIT     = 4'd1;
localparam [3:0] BK_ST_SYN_SENT     = 4'd2;
localparam [3:0] BK_ST_ESTABLISHED  = 4'd3;
localparam [3:0] BK_ST_FIN_WAIT_1   = 4'd4;
localparam [3:0] BK_ST_FIN_WAIT_2   = 4'd5;
localparam [3:0] BK_ST_CLOSING      = 4'd6;
localparam [3:0] BK_ST_TIME_WAIT    = 4'd7;
localparam [3:0] BK_ST_CLOSE_WAIT   = 4'd8;
localparam [3:0] BK_ST_LAST_ACK     = 4'd9;
localparam [3:0] BK_ST_DRAINING     = 4'd10; // close requested, data still queued
localparam [3:0] BK_ST_CLEARING     = 4'd11; // abort or reset, waiting for the order path to empty

// Session event causes
localparam integer BK_CAUSE_W       = 4;
localparam [3:0] BK_CAUSE_COMMAND     = 4'd0;
localparam [3:0] BK_CAUSE_PEER        = 4'd1;
localparam [3:0] BK_CAUSE_PEER_RESET  = 4'd2;
localparam [3:0] BK_CAUSE_SYN_RETRIES = 4'd3;
localparam [3:0] BK_CAUSE_RTO_RETRIES = 4'd4;
localparam [3:0] BK_CAUSE_KEEPALIVE   = 4'd5;
localparam [3:0] BK_CAUSE_BAD_LENGTH  = 4'd6;
localparam [3:0] BK_CAUSE_ARP_RETRIES = 4'd7;
localparam [3:0] BK_CAUSE_TIMEOUT     = 4'd8;

// Session commands
localparam integer BK_CMD_W         = 3;
localparam [2:0] BK_CMD_NONE        = 3'd0;
localparam [2:0] BK_CMD_OPEN        = 3'd1;
localparam [2:0] BK_CMD_CLOSE       = 3'd2;
localparam [2:0] BK_CMD_ABORT       = 3'd3;
localparam [2:0] BK_CMD_FLUSH       = 3'd4;

// Frame kinds from bk_sch to bk_tx
localparam integer BK_FRAME_W       = 3;
localparam [2:0] BK_FR_DATA         = 3'd0;
localparam [2:0] BK_FR_RETX         = 3'd1;
localparam [2:0] BK_FR_ACK          = 3'd2;
localparam [2:0] BK_FR_PROBE        = 3'd3;
localparam [2:0] BK_FR_CTRL         = 3'd4;
localparam [2:0] BK_FR_SPEC         = 3'd5;
localparam [2:0] BK_FR_REPLY        = 3'd6;  // RST for a segment of no session
localparam [2:0] BK_FR_EARLY        = 3'd7;

// Control frames from bk_con
localparam integer BK_CTRL_W        = 3;
localparam [2:0] BK_CTRL_SYN        = 3'd0;
localparam [2:0] BK_CTRL_FIN        = 3'd1;
localparam [2:0] BK_CTRL_RST        = 3'd2;
localparam [2:0] BK_CTRL_ACK        = 3'd3;
localparam [2:0] BK_CTRL_KEEPALIVE  = 3'd4;
localparam [2:0] BK_CTRL_ARP_REQ    = 3'd5;
localparam [2:0] BK_CTRL_ARP_REPLY  = 3'd6;
localparam [2:0] BK_CTRL_RST_ACK    = 3'd7;

// TCP flags
localparam [7:0] BK_TCP_FIN         = 8'h01;
localparam [7:0] BK_TCP_SYN         = 8'h02;
localparam [7:0] BK_TCP_RST         = 8'h04;
localparam [7:0] BK_TCP_PSH         = 8'h08;
localparam [7:0] BK_TCP_ACK         = 8'h10;

// Per-session counters
localparam integer BK_CNT_W         = 4;
localparam integer BK_CNT_AMOUNT_W  = 14;
localparam [3:0] BK_CNT_TX_SEGMENTS   = 4'd0;
localparam [3:0] BK_CNT_TX_BYTES      = 4'd1;
localparam [3:0] BK_CNT_RETRANSMITS   = 4'd2;
localparam [3:0] BK_CNT_RTO_EXPIRIES  = 4'd3;
localparam [3:0] BK_CNT_FAST_RETX     = 4'd4;
localparam [3:0] BK_CNT_DUP_ACKS      = 4'd5;
localparam [3:0] BK_CNT_ADMITTED      = 4'd6;
localparam [3:0] BK_CNT_REJ_QUEUE     = 4'd7;
localparam [3:0] BK_CNT_REJ_USER_RATE = 4'd8;
localparam [3:0] BK_CNT_REJ_VENUE_RATE = 4'd9;
localparam [3:0] BK_CNT_REJ_CLOSED    = 4'd10;
localparam [3:0] BK_CNT_SPEC_ABORTS   = 4'd11;
localparam [3:0] BK_CNT_RX_SEGMENTS   = 4'd12;
localparam [3:0] BK_CNT_RX_BYTES      = 4'd13;
localparam [3:0] BK_CNT_RX_DROPPED    = 4'd14;
localparam [3:0] BK_CNT_RX_MESSAGES   = 4'd15;

// Global error counters
localparam integer BK_ERR_COUNT     = 16;
localparam integer BK_ERR_MAC_RX_FCS      = 0;
localparam integer BK_ERR_MAC_RX_LENGTH   = 1;
localparam integer BK_ERR_MAC_RX_CHAR     = 2;
localparam integer BK_ERR_MAC_RX_OVERFLOW = 3;
localparam integer BK_ERR_MAC_TX_UNDERRUN = 4;
localparam integer BK_ERR_RX_IP_CHECKSUM  = 5;
localparam integer BK_ERR_RX_TCP_CHECKSUM = 6;
localparam integer BK_ERR_RX_UNMATCHED    = 7;
localparam integer BK_ERR_RX_FRAGMENT     = 8;
localparam integer BK_ERR_RX_MALFORMED    = 9;
localparam integer BK_ERR_RX_RING_FULL    = 10;
localparam integer BK_ERR_IN_MALFORMED    = 11;
localparam integer BK_ERR_IN_USER_DISABLED = 12;
localparam integer BK_ERR_IN_SESSION_DOWN = 13;
localparam integer BK_ERR_RSP_BAD_LENGTH  = 14;
localparam integer BK_ERR_RX_ARP          = 15;

// 25GMII control characters
localparam [7:0] BK_XG_IDLE         = 8'h07;
localparam [7:0] BK_XG_START        = 8'hFB;
localparam [7:0] BK_XG_TERM         = 8'hFD;
localparam [7:0] BK_XG_ERROR        = 8'hFE;
localparam [7:0] BK_XG_PREAMBLE     = 8'h55;
localparam [7:0] BK_XG_SFD          = 8'hD5;

// MAC receive status, on the last beat
localparam integer BK_RXST_W        = 4;
localparam integer BK_RXST_FCS      = 0;
localparam integer BK_RXST_LENGTH   = 1;
localparam integer BK_RXST_CHAR     = 2;
localparam integer BK_RXST_OVERFLOW = 3;
localparam integer BK_MIN_FRAME     = 64;    // with FCS
localparam integer BK_MAX_FRAME     = 9058;  // MSS 9,000 plus 58

// Fixed latencies between units, in core cycles
localparam integer BK_THR_CHK_DELAY = 4;     // bk_ing check result after the decision start
localparam integer BK_THR_LATENCY   = 10;    // verdict after the decision start
localparam integer BK_RTX_SUM_LATENCY = 8;   // payload sum after a segment read is accepted
localparam integer BK_RING_RD_LATENCY = 2;   // receive ring read data after the address
/* verilator lint_on UNUSEDPARAM */
