// bk_ing private sizes and record layouts

// Staging buffer, 128 rows of 32 bytes
localparam integer BK_ING_ROWS       = 128;
localparam integer BK_ING_ROW_W      = 7;
localparam integer BK_ING_PTR_W      = 8;
localparam integer BK_ING_MSG_ROWS   = 8;
localparam integer BK_ING_BEAT_W     = 4;

// Per-session queue arithmetic, low bits of sequence numbers
localparam integer BK_ING_RESV_W     = 20;
localparam integer BK_ING_WOFF_W     = 19;
localparam integer BK_ING_BUSY_W     = 8;

// Check pipeline, from the decision start to the verdict
localparam integer BK_ING_CHK_STAGES = BK_THR_LATENCY;

// Local reject queue
localparam integer BK_ING_REJ_DEPTH  = 4;
localparam integer BK_ING_REJ_PTR_W  = 2;

// Message record kept per staging row, written at the verdict
localparam integer BK_ING_META_ADMIT  = 0;
localparam integer BK_ING_META_REASON = 1;   // 4 bits
localparam integer BK_ING_META_KIND   = 5;   // 2 bits
localparam integer BK_ING_META_SES    = 7;   // 6 bits
localparam integer BK_ING_META_HASSES = 13;
localparam integer BK_ING_META_GEN    = 14;
localparam integer BK_ING_META_LEN    = 15;  // 9 bits
localparam integer BK_ING_META_ROWS   = 24;  // 4 bits
localparam integer BK_ING_META_HDR    = 28;
localparam integer BK_ING_META_FINAL  = 29;  // its staging frame has been sent on an admit
localparam integer BK_ING_META_W      = 30;
