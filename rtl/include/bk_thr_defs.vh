// Throttle widths, fields and codes

// Fixed point
localparam integer BK_THR_INT_W = BK_TOKEN_W - BK_TOKEN_FRAC_W;  // whole tokens
localparam integer BK_THR_PROD_W = BK_RATE_W + BK_DT_W;
localparam integer BK_THR_SUM_W = BK_THR_PROD_W + 1;  // tokens plus refill, never wraps
localparam [BK_DT_W-1:0] BK_THR_DT_MAX = {BK_DT_W{1'b1}};

// Cap at the burst plus four nanoseconds of refill, the longest gap between decision slots
localparam integer BK_THR_CAP_SHIFT = 2;
localparam integer BK_THR_CAP_PAD_W = BK_TOKEN_FRAC_W - BK_RATE_W - BK_THR_CAP_SHIFT;
localparam integer BK_THR_DIFF_W = BK_TOKEN_W + 1;  // tokens less the cap, with its sign

// Refill multiply, 17 x 16 partial products
localparam integer BK_THR_RATE_PART_W = 17;
localparam integer BK_THR_DT_PART_W = 16;
localparam integer BK_THR_PP_W = BK_THR_RATE_PART_W + BK_THR_DT_PART_W;
localparam integer BK_THR_DT_TOP_W = BK_DT_W - 2 * BK_THR_DT_PART_W;

// Carry-select splits
localparam integer BK_THR_HALF_W = 32;  // time difference
localparam integer BK_THR_LO_W = 32;  // tokens plus refill
localparam integer BK_THR_MID_W = BK_TOKEN_W - BK_THR_LO_W;
localparam integer BK_THR_HI_W = BK_THR_SUM_W - BK_TOKEN_W;
localparam integer BK_THR_DIFF_HI_W = BK_THR_DIFF_W - BK_THR_LO_W;

// Bucket entry {last, tokens, burst, rate}
localparam integer BK_THR_ENTRY_W = BK_TIME_W + BK_TOKEN_W + BK_BURST_W + BK_RATE_W;
localparam integer BK_THR_RATE_LSB = 0;
localparam integer BK_THR_BURST_LSB = BK_THR_RATE_LSB + BK_RATE_W;
localparam integer BK_THR_TOKENS_LSB = BK_THR_BURST_LSB + BK_BURST_W;
localparam integer BK_THR_LAST_LSB = BK_THR_TOKENS_LSB + BK_TOKEN_W;

// Operation held by a slot
localparam integer BK_THR_OP_W = 3;
localparam [2:0] BK_THR_OP_NONE = 3'd0;
localparam [2:0] BK_THR_OP_DECIDE = 3'd1;
localparam [2:0] BK_THR_OP_USER_WR = 3'd2;
localparam [2:0] BK_THR_OP_USER_RD = 3'd3;
localparam [2:0] BK_THR_OP_VENUE_WR = 3'd4;
localparam [2:0] BK_THR_OP_VENUE_RD = 3'd5;

// Pipeline depth, through the user bucket write
localparam integer BK_THR_STAGES = BK_THR_LATENCY + 1;
