// Venue framing widths and encodings

// Segment control states
localparam integer VRX_CTL_W = 3;
localparam [2:0] VRX_CTL_IDLE = 3'd0;
localparam [2:0] VRX_CTL_WRITEBACK = 3'd1;
localparam [2:0] VRX_CTL_SWITCH = 3'd2;
localparam [2:0] VRX_CTL_RELOAD = 3'd3;
localparam [2:0] VRX_CTL_RELOAD_END = 3'd4;
localparam [2:0] VRX_CTL_RUN = 3'd5;

// Partial message buffer: eight 32-byte rows per session
localparam integer VRX_ROWS = 8;
localparam [3:0] VRX_CLEAN = 4'd8;

// Profile lengths in 8-byte units, 4 to 32
localparam integer VRX_PLEN_W = 6;
localparam integer VRX_PROF_ROW_W = 192;
localparam [5:0] VRX_MIN_UNITS = 6'd4;
localparam [5:0] VRX_MAX_UNITS = 6'd32;
localparam [15:0] VRX_ENGINE_LEN = 16'd32;

// Skid FIFO of ring words: {last, bytes, first byte, data}
localparam integer VRX_SKID_DEPTH = 8;
localparam integer VRX_SKID_PTR_W = 3;
localparam integer VRX_SKID_ENTRY_W = 72;
localparam [VRX_SKID_PTR_W+1:0] VRX_SKID_CREDIT = 5'd7;

// Beat FIFO: {user, dest, last, keep, data}
localparam integer VRX_BEAT_DEPTH = 16;
localparam integer VRX_BEAT_PTR_W = 4;
localparam integer VRX_BEAT_ENTRY_W = 305;
localparam integer VRX_BEAT_DATA_LSB = 0;
localparam integer VRX_BEAT_KEEP_LSB = 256;
localparam integer VRX_BEAT_LAST_BIT = 288;
localparam integer VRX_BEAT_DEST_LSB = 289;
localparam integer VRX_BEAT_USER_LSB = 303;
localparam [VRX_BEAT_PTR_W+1:0] VRX_BEAT_ROOM = 6'd8;

// Output sources
localparam [1:0] VRX_SRC_VENUE = 2'd0;
localparam [1:0] VRX_SRC_REJECT = 2'd1;
localparam [1:0] VRX_SRC_EVENT = 2'd2;
