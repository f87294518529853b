// Scratchpad and loader register fields
// Included inside each module body, so it has no include guard.

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// Configuration words (SEQ group)
localparam integer PKD_SPAD_CFG_WORDS = 5;

// Capture ring, byte addresses in 64-byte units
localparam integer PKD_SPAD_CAP_BASE_LSB = 32 * 0 + 6;
localparam integer PKD_SPAD_CAP_BASE_W = 26;
localparam integer PKD_SPAD_CAP_SIZE_LSB = 32 * 1 + 6;
localparam integer PKD_SPAD_CAP_SIZE_W = 26;
localparam integer PKD_SPAD_CAP_MODE_LSB = 32 * 2 + 0;
localparam integer PKD_SPAD_CAP_MODE_W = 2;

// Memory-sourced windows
localparam integer PKD_SPAD_SRC_BASE_LSB = 32 * 3 + 6;
localparam integer PKD_SPAD_SRC_BASE_W = 26;
localparam integer PKD_SPAD_SRC_COUNT_LSB = 32 * 4 + 0;
localparam integer PKD_SPAD_SRC_COUNT_W = 16;

// Capture modes
localparam [1:0] PKD_SPAD_CAP_OFF = 2'd0;
localparam [1:0] PKD_SPAD_CAP_INPUT = 2'd1;
localparam [1:0] PKD_SPAD_CAP_OUTPUT = 2'd2;

// Configuration reset values and defined bits, word 0 in the low bits
localparam [32*PKD_SPAD_CFG_WORDS-1:0] PKD_SPAD_CFG_RESET = {
  32'h0000_0000,
  32'h0000_0000,
  32'h0000_0000,
  32'h0000_0000,
  32'h0000_0000
};
localparam [32*PKD_SPAD_CFG_WORDS-1:0] PKD_SPAD_CFG_MASK = {
  32'h0000_FFFF,
  32'hFFFF_FFC0,
  32'h0000_0003,
  32'hFFFF_FFC0,
  32'hFFFF_FFC0
};

// Control words, a write of word 1 with LOAD_START set requests a load and a write of word 3 with
// SRC_START set requests a memory-sourced run
localparam integer PKD_SPAD_CTL_WORDS = 4;
localparam integer PKD_SPAD_LOAD_ADDR_LSB = 32 * 0 + 6;
localparam integer PKD_SPAD_LOAD_ADDR_W = 26;
localparam integer PKD_SPAD_LOAD_BANK_LSB = 32 * 1 + 0;
localparam integer PKD_SPAD_LOAD_BANK_W = 1;
localparam integer PKD_SPAD_LOAD_START_LSB = 32 * 1 + 8;
localparam integer PKD_SPAD_LOAD_START_W = 1;
localparam integer PKD_SPAD_CAP_RD_LSB = 32 * 2 + 6;
localparam integer PKD_SPAD_CAP_RD_W = 26;
localparam integer PKD_SPAD_SRC_START_LSB = 32 * 3 + 0;
localparam integer PKD_SPAD_SRC_START_W = 1;
localparam [32*PKD_SPAD_CTL_WORDS-1:0] PKD_SPAD_CTL_RESET = {
  32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000
};
localparam [32*PKD_SPAD_CTL_WORDS-1:0] PKD_SPAD_CTL_MASK = {
  32'h0000_0001, 32'hFFFF_FFC0, 32'h0000_0101, 32'hFFFF_FFC0
};

// Status words
localparam integer PKD_SPAD_STAT_WORDS = 3;
localparam integer PKD_SPAD_BANK_VALID_LSB = 32 * 0 + 0;
localparam integer PKD_SPAD_BANK_VALID_W = 2;
localparam integer PKD_SPAD_LOAD_BUSY_LSB = 32 * 0 + 4;
localparam integer PKD_SPAD_LOAD_BUSY_W = 1;
localparam integer PKD_SPAD_LOAD_TARGET_LSB = 32 * 0 + 5;
localparam integer PKD_SPAD_LOAD_TARGET_W = 1;
localparam integer PKD_SPAD_LOAD_RESULT_LSB = 32 * 0 + 8;
localparam integer PKD_SPAD_LOAD_RESULT_W = 4;
localparam integer PKD_SPAD_CAP_STOPPED_LSB = 32 * 0 + 12;
localparam integer PKD_SPAD_CAP_STOPPED_W = 1;
localparam integer PKD_SPAD_CAP_BUSY_LSB = 32 * 0 + 13;
localparam integer PKD_SPAD_CAP_BUSY_W = 1;
localparam integer PKD_SPAD_SRC_BUSY_LSB = 32 * 0 + 14;
localparam integer PKD_SPAD_SRC_BUSY_W = 1;
localparam integer PKD_SPAD_SRC_RESULT_LSB = 32 * 0 + 16;
localparam integer PKD_SPAD_SRC_RESULT_W = 2;
localparam integer PKD_SPAD_CAP_PTR_LSB = 32 * 1 + 0;
localparam integer PKD_SPAD_CAP_PTR_W = 32;
localparam integer PKD_SPAD_CAP_SEQ_LSB = 32 * 2 + 0;
localparam integer PKD_SPAD_CAP_SEQ_W = 32;

// Load results in LOAD_RESULT
localparam [3:0] PKD_SPAD_LOAD_NONE = 4'd0;
localparam [3:0] PKD_SPAD_LOAD_OK = 4'd1;
localparam [3:0] PKD_SPAD_LOAD_ERR_READ = 4'd2;
localparam [3:0] PKD_SPAD_LOAD_ERR_MAGIC = 4'd3;
localparam [3:0] PKD_SPAD_LOAD_ERR_LAYERS = 4'd4;
localparam [3:0] PKD_SPAD_LOAD_REF_PRIMARY = 4'd5;
localparam [3:0] PKD_SPAD_LOAD_REF_BUSY = 4'd6;

// Memory-sourced run results in SRC_RESULT
localparam [1:0] PKD_SPAD_SRC_NONE = 2'd0;
localparam [1:0] PKD_SPAD_SRC_DONE = 2'd1;
localparam [1:0] PKD_SPAD_SRC_DONE_ERR = 2'd2;
localparam [1:0] PKD_SPAD_SRC_REFUSED = 2'd3;

// Capture buffer, data beats and records, and records in flight on the write channels
localparam integer PKD_SPAD_CAP_BEATS = 32;
localparam integer PKD_SPAD_CAP_RECS = 16;
localparam integer PKD_SPAD_CAP_OUT = 4;

// verilator lint_on UNUSEDPARAM
