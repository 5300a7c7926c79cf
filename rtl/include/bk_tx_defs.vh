// Segment builder and scheduler private constants

// Each unit uses only some of these
/* verilator lint_off UNUSEDPARAM */

// Frame layout in bytes
localparam integer BK_TX_IP_BYTES = 20;
localparam integer BK_TX_TCP_BYTES = 20;
localparam integer BK_TX_SYN_OPT_BYTES = 8;
localparam integer BK_TX_HDR_BYTES = 54;
localparam integer BK_TX_PAY_BEAT = 6;  // first beat holding payload
localparam integer BK_TX_BEAT_IDX_W = 11;  // beats of a 9,054-byte frame

// Ethernet and IP constants
localparam [15:0] BK_TX_ETYPE_IP = 16'h0800;
localparam [15:0] BK_TX_ETYPE_ARP = 16'h0806;
localparam [7:0] BK_TX_IP_VER_IHL = 8'h45;
localparam [15:0] BK_TX_IP_FLAGS_DF = 16'h4000;
localparam [7:0] BK_TX_IP_PROTO_TCP = 8'h06;
localparam [15:0] BK_TX_TCP_MAX_WND = 16'hFFFF;

// SYN options: MSS (kind 2, length 4), NOP, window scale (kind 3, length 3)
localparam [15:0] BK_TX_OPT_MSS_HDR = 16'h0204;
localparam [15:0] BK_TX_OPT_NOP_WS = 16'h0103;
localparam [7:0] BK_TX_OPT_WS_LEN = 8'h03;

// Control kind outside the shared list: reset that also carries an ACK

// Frame identifiers for payload ownership
localparam integer BK_TX_ID_W = 2;

// Scheduler window arithmetic, wide enough for a 256 KiB partition
localparam integer BK_SCH_SPAN_W = 21;
localparam integer BK_SCH_STALE = 4;  // cycles a session is masked after a change
localparam integer BK_SCH_HOLD = 6;  // cycles a level request is ignored after a commit
localparam integer BK_SCH_SWS_TICK_W = 13;  // silly-window override tick, 2^13 cycles (14.2 us)

// Scheduler classes of the decided frame
localparam integer BK_SCH_CL_W = 4;
localparam [3:0] BK_SCH_CL_CTRL = 4'd0;
localparam [3:0] BK_SCH_CL_RESEND = 4'd1;
localparam [3:0] BK_SCH_CL_GOBACK = 4'd2;
localparam [3:0] BK_SCH_CL_ACK = 4'd3;
localparam [3:0] BK_SCH_CL_DATA = 4'd4;
localparam [3:0] BK_SCH_CL_PROBE = 4'd5;
localparam [3:0] BK_SCH_CL_FIN = 4'd6;
localparam [3:0] BK_SCH_CL_STAGE = 4'd7;
localparam [3:0] BK_SCH_CL_EARLY = 4'd8;
localparam [3:0] BK_SCH_CL_REPLY = 4'd9;
/* verilator lint_on UNUSEDPARAM */
