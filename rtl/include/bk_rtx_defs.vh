// Retransmission buffer private constants

// Segment reads
localparam integer BK_RTX_SLOTS       = 2;     // segment reads outstanding
localparam integer BK_RTX_ROWQ_DEPTH  = 4;     // row output queue entries
localparam integer BK_RTX_NROWS_W     = 10;    // rows of one segment, up to 513
localparam integer BK_RTX_MAP_W       = 21;    // signed distance from the lap start
localparam integer BK_RTX_SIZE_W      = 19;    // partition size in bytes
localparam integer BK_RTX_RAW_W       = 20;    // uncarried sum of one row or one write
localparam integer BK_RTX_WIDE_W      = 32;    // wide sum, a multiple of 16 bits

// Timers
localparam integer BK_RTX_SCAN_GROUPS = 4;     // sessions scanned in four groups of 16
localparam integer BK_RTX_SCAN_WIDTH  = 16;
localparam integer BK_RTX_SAMPLE_W    = 32;    // RTT sample, saturated
localparam integer BK_RTX_RETRY_W     = 8;
localparam [31:0] BK_RTX_INIT_RTO_NS  = 32'd1_000_000_000;
localparam [31:0] BK_RTX_CLOCK_G_NS   = 32'd2; // one core clock period, rounded up

// Timer modes
localparam integer BK_RTX_MODE_W      = 2;
localparam [1:0] BK_RTX_MODE_IDLE     = 2'd0;
localparam [1:0] BK_RTX_MODE_RTO      = 2'd1;
localparam [1:0] BK_RTX_MODE_PERSIST  = 2'd2;

// Scanner actions
localparam integer BK_RTX_ACT_W       = 3;
localparam [2:0] BK_RTX_ACT_NONE      = 3'd0;
localparam [2:0] BK_RTX_ACT_RTO       = 3'd1;
localparam [2:0] BK_RTX_ACT_PERSIST   = 3'd2;
localparam [2:0] BK_RTX_ACT_ARM       = 3'd3;
localparam [2:0] BK_RTX_ACT_DISARM    = 3'd4;
localparam [2:0] BK_RTX_ACT_UNPROBE   = 3'd5;
