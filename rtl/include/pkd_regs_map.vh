// Global block, counters, interrupts and commit error codes
// Included inside each module body, so it has no include guard.

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// Identity values
localparam [31:0] PKD_REG_ID_VALUE = 32'h504B4430;
localparam [31:0] PKD_REG_VERSION_VALUE = 32'h00010000;

// Global block word offsets (byte offset is four times the word)
localparam integer PKD_GLB_ID = 0;
localparam integer PKD_GLB_VERSION = 1;
localparam integer PKD_GLB_BUILD = 2;
localparam integer PKD_GLB_COMMIT = 3;
localparam integer PKD_GLB_COMMIT_STATUS = 4;
localparam integer PKD_GLB_IRQ_STATUS = 5;
localparam integer PKD_GLB_IRQ_ENABLE = 6;
localparam integer PKD_GLB_STATUS = 7;
localparam integer PKD_GLB_WORDS = 8;

// BUILD fields
localparam integer PKD_GLB_BUILD_LANES_LSB = 0;
localparam integer PKD_GLB_BUILD_LANES_W = 8;
localparam integer PKD_GLB_BUILD_ROWS_LSB = 8;
localparam integer PKD_GLB_BUILD_ROWS_W = 8;
localparam integer PKD_GLB_BUILD_COLS_LSB = 16;
localparam integer PKD_GLB_BUILD_COLS_W = 8;

// COMMIT fields, one request and pending bit per group at bit PKD_GRP_*
localparam integer PKD_GLB_COMMIT_REQ_LSB = 0;
localparam integer PKD_GLB_COMMIT_REQ_W = 3;

// COMMIT_STATUS fields
localparam integer PKD_GLB_CST_PEND_LSB = 0;
localparam integer PKD_GLB_CST_PEND_W = 3;
localparam integer PKD_GLB_CST_BUSY_LSB = 3;
localparam integer PKD_GLB_CST_BUSY_W = 1;
localparam integer PKD_GLB_CST_ERR_FRONT_LSB = 8;
localparam integer PKD_GLB_CST_ERR_FRAME_LSB = 12;
localparam integer PKD_GLB_CST_ERR_SEQ_LSB = 16;
localparam integer PKD_GLB_CST_ERR_W = 4;

// STATUS fields
localparam integer PKD_GLB_STAT_STR_LOCK_LSB = 0;
localparam integer PKD_GLB_STAT_STR_LOCK_W = 1;
localparam integer PKD_GLB_STAT_FSC_LOCK_LSB = 1;
localparam integer PKD_GLB_STAT_FSC_LOCK_W = 1;
localparam integer PKD_GLB_STAT_SEQ_IDLE_LSB = 2;
localparam integer PKD_GLB_STAT_SEQ_IDLE_W = 1;
localparam integer PKD_GLB_STAT_BANK_VALID_LSB = 3;
localparam integer PKD_GLB_STAT_BANK_VALID_W = 2;
localparam integer PKD_GLB_STAT_LOAD_BUSY_LSB = 5;
localparam integer PKD_GLB_STAT_LOAD_BUSY_W = 1;
localparam integer PKD_GLB_STAT_FRAME_PAGE_LSB = 6;
localparam integer PKD_GLB_STAT_FRAME_PAGE_W = 1;

// Commit check latency in clocks from request to accept or refusal
localparam integer PKD_CMT_CHECK_LAT = 5;

// Error code width, zero means no error
localparam integer PKD_ERR_W = 4;
localparam integer PKD_ERR_RULES = 15;

// FRONT group error codes (codes 2 to 15 are left to the front-end units)
localparam [3:0] PKD_ERR_FRONT_DEC_STAGES = 4'd1;

// FRAME group error codes (codes 9 to 15 are left to the demapper)
localparam [3:0] PKD_ERR_FRAME_UW_LEN = 4'd1;
localparam [3:0] PKD_ERR_FRAME_HDR_REP = 4'd2;
localparam [3:0] PKD_ERR_FRAME_LEN_MIN = 4'd3;
localparam [3:0] PKD_ERR_FRAME_LEN_HDR = 4'd4;
localparam [3:0] PKD_ERR_FRAME_LEN_STEP = 4'd5;
localparam [3:0] PKD_ERR_FRAME_PILOT = 4'd6;
localparam [3:0] PKD_ERR_FRAME_CONFIRM = 4'd7;
localparam [3:0] PKD_ERR_FRAME_PILOT_BLOCKS = 4'd8;

// Pilot blocks a frame may hold per batch column (FRAME code 8), 96 large and 24 small
localparam integer PKD_PILOT_BLOCKS_PER_COL = 6;

// SEQ group error codes
localparam [3:0] PKD_ERR_SEQ_LEAD = 4'd1;
localparam [3:0] PKD_ERR_SEQ_K1 = 4'd2;
localparam [3:0] PKD_ERR_SEQ_STEP = 4'd3;
localparam [3:0] PKD_ERR_SEQ_BATCH = 4'd4;
localparam [3:0] PKD_ERR_SEQ_FRAME_STEP = 4'd5;
localparam [3:0] PKD_ERR_SEQ_CAP_SIZE = 4'd6;
localparam [3:0] PKD_ERR_SEQ_HYST = 4'd7;
localparam [3:0] PKD_ERR_SEQ_DIST_LAG = 4'd8;

// Statistics counter indices (word offset in the counter block)
localparam integer PKD_CNT_FRAME_LOCK = 0;
localparam integer PKD_CNT_FRAME_LOST = 1;
localparam integer PKD_CNT_TIMING_SKIP = 2;
localparam integer PKD_CNT_TIMING_INSERT = 3;
localparam integer PKD_CNT_CYCLE_SLIP = 4;
localparam integer PKD_CNT_ERASED_SYM = 5;
localparam integer PKD_CNT_FB_WINDOW = 6;
localparam integer PKD_CNT_FB_ENTRY = 7;
localparam integer PKD_CNT_OVERFLOW_SEG = 8;
localparam integer PKD_CNT_CAP_DROP = 9;
localparam integer PKD_CNT_UW_UNCONFIRMED = 10;
localparam integer PKD_CNT_CLIP = 11;
localparam integer PKD_CNT_IMPULSE = 12;
localparam integer PKD_CNT_DROPOUT = 13;
localparam integer PKD_CNT_FRAME_OUT = 14;
localparam integer PKD_CNT_MIXED_FB = 15;
localparam integer PKD_CNT_FB_REDIRECT = 16;
localparam integer PKD_CNT_LOAD_DONE = 17;
localparam integer PKD_CNT_LOAD_ERR = 18;
localparam integer PKD_CNT_LOAD_REFUSED = 19;
localparam integer PKD_CNT_NO_BANK = 20;
localparam integer PKD_CNT_CAP_WRITTEN = 21;
localparam integer PKD_CNT_CAP_ERR = 22;
localparam integer PKD_CNT_SRC_ERR = 23;
localparam integer PKD_CNT_SWAP_REFUSED = 24;
localparam integer PKD_CNT_FRAME_DROP = 25;
localparam integer PKD_CNT_AGC_RELEARN = 26;
localparam integer PKD_CNT_INPUT_IDLE = 27;
localparam integer PKD_CNT_SEG_ERASE = 28;
localparam integer PKD_CNT_N = 29;
localparam integer PKD_CNT_W = 32;

// Interrupt status bits
localparam integer PKD_IRQ_CMT_ERR = 0;
localparam integer PKD_IRQ_FRAME_LOCK = 1;
localparam integer PKD_IRQ_FRAME_LOST = 2;
localparam integer PKD_IRQ_TIMING_LOST = 3;
localparam integer PKD_IRQ_CYCLE_SLIP = 4;
localparam integer PKD_IRQ_OVERFLOW = 5;
localparam integer PKD_IRQ_LOAD_DONE = 6;
localparam integer PKD_IRQ_LOAD_ERR = 7;
localparam integer PKD_IRQ_LOAD_REFUSED = 8;
localparam integer PKD_IRQ_CAP_DROP = 9;
localparam integer PKD_IRQ_BUSY_CLEAR = 10;
localparam integer PKD_IRQ_FALLBACK = 11;
localparam integer PKD_IRQ_CAP_ERR = 12;
localparam integer PKD_IRQ_SRC_DONE = 13;
localparam integer PKD_IRQ_SRC_ERR = 14;
localparam integer PKD_IRQ_SWAP_REFUSED = 15;
localparam integer PKD_IRQ_AGC_RELEARN = 16;
localparam integer PKD_IRQ_INPUT_IDLE = 17;
localparam integer PKD_IRQ_N = 18;

// Frames in flight per frame-level page
localparam integer PKD_PAGE_CNT_W = 5;

// verilator lint_on UNUSEDPARAM
