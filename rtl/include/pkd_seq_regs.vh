// Inference sequencer register fields
// Included inside each module body, so it has no include guard.

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// Configuration words (SEQ group)
localparam integer PKD_SEQ_CFG_WORDS = 6;

// Slip repair, quantization and batching
localparam integer PKD_SEQ_QSHIFT_LSB = 32 * 0 + 0;
localparam integer PKD_SEQ_QSHIFT_W = 4;
localparam integer PKD_SEQ_SLIP_ERASE_LSB = 32 * 0 + 4;
localparam integer PKD_SEQ_SLIP_ERASE_W = 4;
localparam integer PKD_SEQ_BATCH_LSB = 32 * 0 + 8;
localparam integer PKD_SEQ_BATCH_W = 5;
localparam integer PKD_SEQ_ERASE_REACH_LSB = 32 * 0 + 16;
localparam integer PKD_SEQ_ERASE_REACH_W = 8;
localparam integer PKD_SEQ_DIST_LAG_LSB = 32 * 0 + 24;
localparam integer PKD_SEQ_DIST_LAG_W = 8;

// Window geometry
localparam integer PKD_SEQ_K1_LSB = 32 * 1 + 0;
localparam integer PKD_SEQ_K1_W = 7;
localparam integer PKD_SEQ_LEAD_LSB = 32 * 1 + 8;
localparam integer PKD_SEQ_LEAD_W = 6;
localparam integer PKD_SEQ_STEP_LSB = 32 * 1 + 16;
localparam integer PKD_SEQ_STEP_W = 6;

// Fallback on input power
localparam integer PKD_SEQ_PWR_LO_LSB = 32 * 2 + 0;
localparam integer PKD_SEQ_PWR_LO_W = 16;
localparam integer PKD_SEQ_PWR_HI_LSB = 32 * 2 + 16;
localparam integer PKD_SEQ_PWR_HI_W = 16;

// Hysteresis and fill mark
localparam integer PKD_SEQ_HYST_ENTER_LSB = 32 * 3 + 0;
localparam integer PKD_SEQ_HYST_ENTER_W = 8;
localparam integer PKD_SEQ_HYST_EXIT_LSB = 32 * 3 + 8;
localparam integer PKD_SEQ_HYST_EXIT_W = 8;
localparam integer PKD_SEQ_FILL_MARK_LSB = 32 * 3 + 16;
localparam integer PKD_SEQ_FILL_MARK_W = 16;

// Decision-distance range per bank
localparam integer PKD_SEQ_DIST_LO0_LSB = 32 * 4 + 0;
localparam integer PKD_SEQ_DIST_LO0_W = 16;
localparam integer PKD_SEQ_DIST_HI0_LSB = 32 * 4 + 16;
localparam integer PKD_SEQ_DIST_HI0_W = 16;
localparam integer PKD_SEQ_DIST_LO1_LSB = 32 * 5 + 0;
localparam integer PKD_SEQ_DIST_LO1_W = 16;
localparam integer PKD_SEQ_DIST_HI1_LSB = 32 * 5 + 16;
localparam integer PKD_SEQ_DIST_HI1_W = 16;

// Configuration reset values and defined bits, word 0 in the low bits
localparam [32*PKD_SEQ_CFG_WORDS-1:0] PKD_SEQ_CFG_RESET = {
  32'hFFFF_0000,
  32'hFFFF_0000,
  32'h0300_0404,
  32'h4000_0100,
  32'h0010_0830,
  32'h30FF_0028
};
localparam [32*PKD_SEQ_CFG_WORDS-1:0] PKD_SEQ_CFG_MASK = {
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h003F_3F7F,
  32'hFFFF_1FFF
};

// Control words
localparam integer PKD_SEQ_CTL_WORDS = 1;
localparam integer PKD_SEQ_PRIMARY_LSB = 0;
localparam integer PKD_SEQ_PRIMARY_W = 1;
localparam integer PKD_SEQ_FB_EN_LSB = 1;
localparam integer PKD_SEQ_FB_EN_W = 1;
localparam [32*PKD_SEQ_CTL_WORDS-1:0] PKD_SEQ_CTL_RESET = 32'h0000_0002;
localparam [32*PKD_SEQ_CTL_WORDS-1:0] PKD_SEQ_CTL_MASK = 32'h0000_0003;

// Status words
localparam integer PKD_SEQ_STAT_WORDS = 2;
localparam integer PKD_SEQ_IDLE_LSB = 32 * 0 + 0;
localparam integer PKD_SEQ_IDLE_W = 1;
localparam integer PKD_SEQ_FALLBACK_LSB = 32 * 0 + 1;
localparam integer PKD_SEQ_FALLBACK_W = 1;
localparam integer PKD_SEQ_LOAD_HOLD_LSB = 32 * 0 + 2;
localparam integer PKD_SEQ_LOAD_HOLD_W = 2;
localparam integer PKD_SEQ_PRIMARY_NOW_LSB = 32 * 0 + 4;
localparam integer PKD_SEQ_PRIMARY_NOW_W = 1;
localparam integer PKD_SEQ_FILL_LSB = 32 * 0 + 16;
localparam integer PKD_SEQ_FILL_W = 16;
localparam integer PKD_SEQ_WINDOWS_LSB = 32 * 1 + 0;
localparam integer PKD_SEQ_WINDOWS_W = 32;

// verilator lint_on UNUSEDPARAM
