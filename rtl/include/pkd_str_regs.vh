// Timing recovery register fields
// Included inside each module body, so it has no include guard.

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// Number formats
localparam integer PKD_STR_PHASE_F = 30;
localparam integer PKD_STR_STEP_W = 32;
localparam integer PKD_STR_RECIP_W = 16;
localparam integer PKD_STR_RECIP_F = 13;
localparam integer PKD_STR_MU_W = 15;

// Configuration words (FRONT group)
localparam integer PKD_STR_CFG_WORDS = 5;

// NCO step and reciprocal
localparam integer PKD_STR_STEP_LSB = 32 * 0 + 0;
localparam integer PKD_STR_RECIP_LSB = 32 * 1 + 0;
localparam integer PKD_STR_KP_SHIFT_LSB = 32 * 1 + 16;
localparam integer PKD_STR_KP_SHIFT_W = 5;
localparam integer PKD_STR_KI_SHIFT_LSB = 32 * 1 + 21;
localparam integer PKD_STR_KI_SHIFT_W = 5;
localparam integer PKD_STR_OPEN_LOOP_LSB = 32 * 1 + 26;
localparam integer PKD_STR_OPEN_LOOP_W = 1;
localparam integer PKD_STR_MU_FORCE_LSB = 32 * 1 + 27;
localparam integer PKD_STR_MU_FORCE_W = 1;
localparam integer PKD_STR_MON_SHIFT_LSB = 32 * 1 + 28;
localparam integer PKD_STR_MON_SHIFT_W = 4;

// Forced interval, lock span, slip threshold and lock averaging
localparam integer PKD_STR_MU_VALUE_LSB = 32 * 2 + 0;
localparam integer PKD_STR_MU_VALUE_W = 15;
localparam integer PKD_STR_LOCK_SPAN_LSB = 32 * 2 + 16;
localparam integer PKD_STR_LOCK_SPAN_W = 4;
localparam integer PKD_STR_SLIP_THR_LSB = 32 * 2 + 20;
localparam integer PKD_STR_SLIP_THR_W = 8;
localparam integer PKD_STR_LOCK_AVG_LSB = 32 * 2 + 28;
localparam integer PKD_STR_LOCK_AVG_W = 3;

// Lock thresholds and initial phase
localparam integer PKD_STR_LOCK_ON_LSB = 32 * 3 + 0;
localparam integer PKD_STR_LOCK_ON_W = 8;
localparam integer PKD_STR_LOCK_OFF_LSB = 32 * 3 + 8;
localparam integer PKD_STR_LOCK_OFF_W = 8;
localparam integer PKD_STR_PHASE_INIT_LSB = 32 * 3 + 16;
localparam integer PKD_STR_PHASE_INIT_W = 16;

// Loop gain offsets for acquisition and tracking, signed
localparam integer PKD_STR_ACQ_KP_LSB = 32 * 4 + 0;
localparam integer PKD_STR_ACQ_KP_W = 4;
localparam integer PKD_STR_ACQ_KI_LSB = 32 * 4 + 4;
localparam integer PKD_STR_ACQ_KI_W = 4;
localparam integer PKD_STR_TRACK_KP_LSB = 32 * 4 + 8;
localparam integer PKD_STR_TRACK_KP_W = 4;
localparam integer PKD_STR_TRACK_KI_LSB = 32 * 4 + 12;
localparam integer PKD_STR_TRACK_KI_W = 4;

// Timing erasure threshold on the phase monitor, in 1/256 strobe
localparam integer PKD_STR_ERASE_THR_LSB = 32 * 4 + 16;
localparam integer PKD_STR_ERASE_THR_W = 8;

// Configuration reset values and defined bits, word 0 in the low bits
localparam [32*PKD_STR_CFG_WORDS-1:0] PKD_STR_CFG_RESET = {
  32'h0030_201F,
  32'h0000_0817,
  32'h4508_0000,
  32'h828A_2000,
  32'h4000_0000
};
localparam [32*PKD_STR_CFG_WORDS-1:0] PKD_STR_CFG_MASK = {
  32'h00FF_FFFF,
  32'hFFFF_FFFF,
  32'h7FFF_7FFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF
};

// Control words
localparam integer PKD_STR_CTL_WORDS = 1;
localparam integer PKD_STR_RESTART_LSB = 0;
localparam integer PKD_STR_RESTART_W = 1;
localparam integer PKD_STR_STEP_SKIP_LSB = 1;
localparam integer PKD_STR_STEP_SKIP_W = 1;
localparam integer PKD_STR_STEP_INSERT_LSB = 2;
localparam integer PKD_STR_STEP_INSERT_W = 1;
localparam [32*PKD_STR_CTL_WORDS-1:0] PKD_STR_CTL_RESET = 32'h0000_0000;
localparam [32*PKD_STR_CTL_WORDS-1:0] PKD_STR_CTL_MASK = 32'h0000_0007;

// Status words
localparam integer PKD_STR_STAT_WORDS = 6;
localparam integer PKD_STR_FREQ_LSB = 32 * 0 + 0;
localparam integer PKD_STR_FREQ_W = 32;
localparam integer PKD_STR_STEP_NOW_LSB = 32 * 1 + 0;
localparam integer PKD_STR_STEP_NOW_W = 32;
localparam integer PKD_STR_SPREAD_ON_LSB = 32 * 2 + 0;
localparam integer PKD_STR_SPREAD_ON_W = 32;
localparam integer PKD_STR_SPREAD_MID_LSB = 32 * 3 + 0;
localparam integer PKD_STR_SPREAD_MID_W = 32;
localparam integer PKD_STR_LOCK_LSB = 32 * 4 + 0;
localparam integer PKD_STR_LOCK_W = 1;
localparam integer PKD_STR_SPANS_LSB = 32 * 4 + 8;
localparam integer PKD_STR_SPANS_W = 8;
localparam integer PKD_STR_MONITOR_LSB = 32 * 4 + 16;
localparam integer PKD_STR_MONITOR_W = 16;
localparam integer PKD_STR_ERROR_LSB = 32 * 5 + 0;
localparam integer PKD_STR_ERROR_W = 32;

// verilator lint_on UNUSEDPARAM
