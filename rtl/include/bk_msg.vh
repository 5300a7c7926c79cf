// Message header layout and types

// Each unit includes the whole set and uses only part of it
/* verilator lint_off UNUSEDPARAM */

// Header fields, byte offsets (little-endian)
localparam integer BK_MSG_HDR_BYTES = 16;
localparam integer BK_MSG_LEN_OFF   = 0;     // 16 bits, whole message in bytes
localparam integer BK_MSG_TYPE_OFF  = 2;     // 8 bits, low five used
localparam integer BK_MSG_FLAGS_OFF = 3;     // 8 bits
localparam integer BK_MSG_AUX_OFF   = 4;     // 32 bits
localparam integer BK_MSG_COID_OFF  = 8;     // 64 bits, client order ID
localparam integer BK_MSG_MIN_LEN   = 32;
localparam integer BK_MSG_MAX_LEN   = 256;

// Header fields as bit positions in beat 0
localparam integer BK_MSG_LEN_LSB   = 0;
localparam integer BK_MSG_TYPE_LSB  = 16;
localparam integer BK_MSG_FLAGS_LSB = 24;
localparam integer BK_MSG_AUX_LSB   = 32;
localparam integer BK_MSG_COID_LSB  = 64;
localparam integer BK_MSG_USER_LSB  = 64;    // user tag is bits 13:0 of the client order ID

// Message types: 0 to 15 host to venue, 16 to 31 venue to host
localparam [4:0] BK_MT_VENUE_FIRST  = 5'd16;
localparam [4:0] BK_MT_VENUE_SESSION_FIRST = 5'd24;  // 24 to 31 are session-level

// Engine-made messages on the response stream
localparam [7:0] BK_MT_LOCAL_REJECT = 8'h20;
localparam [7:0] BK_MT_SESSION_EVENT = 8'h21;
localparam integer BK_MSG_ENGINE_LEN = 32;
localparam integer BK_MSG_REJ_SESSION_LSB = 128;  // byte 16
localparam integer BK_MSG_REJ_TYPE_LSB    = 136;  // byte 17, type of the rejected message
localparam integer BK_MSG_EVT_SESSION_LSB = 128;  // byte 16
localparam integer BK_MSG_EVT_STATE_LSB   = 136;  // byte 17
localparam integer BK_MSG_EVT_CAUSE_LSB   = 144;  // byte 18
/* verilator lint_on UNUSEDPARAM */
