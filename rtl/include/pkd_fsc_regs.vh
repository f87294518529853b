// Frame sync and carrier register fields
// Included inside each module body, so it has no include guard.

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// Configuration words (FRAME group)
localparam integer PKD_FSC_CFG_WORDS = 11;

// Unique-word pattern, bit k of the 128-bit pattern is symbol k
localparam integer PKD_FSC_UW_PAT0_LSB = 32 * 0;
localparam integer PKD_FSC_UW_PAT1_LSB = 32 * 1;
localparam integer PKD_FSC_UW_PAT2_LSB = 32 * 2;
localparam integer PKD_FSC_UW_PAT3_LSB = 32 * 3;
localparam integer PKD_FSC_UW_PAT_W = 32;
localparam integer PKD_FSC_UW_PAT0_W = PKD_FSC_UW_PAT_W;
localparam integer PKD_FSC_UW_PAT1_W = PKD_FSC_UW_PAT_W;
localparam integer PKD_FSC_UW_PAT2_W = PKD_FSC_UW_PAT_W;
localparam integer PKD_FSC_UW_PAT3_W = PKD_FSC_UW_PAT_W;

// Frame layout and lock rules
localparam integer PKD_FSC_UW_LEN_LSB = 32 * 4 + 0;
localparam integer PKD_FSC_UW_LEN_W = 8;
localparam integer PKD_FSC_HDR_REP_LSB = 32 * 4 + 8;
localparam integer PKD_FSC_HDR_REP_W = 4;
localparam integer PKD_FSC_CONFIRM_N_LSB = 32 * 4 + 12;
localparam integer PKD_FSC_CONFIRM_N_W = 4;
localparam integer PKD_FSC_MISS_N_LSB = 32 * 4 + 16;
localparam integer PKD_FSC_MISS_N_W = 4;
localparam integer PKD_FSC_FREQ_EN_LSB = 32 * 4 + 24;
localparam integer PKD_FSC_FREQ_EN_W = 1;
localparam integer PKD_FSC_FINE_EN_LSB = 32 * 4 + 25;
localparam integer PKD_FSC_FINE_EN_W = 1;
localparam integer PKD_FSC_FINE_UW_LSB = 32 * 4 + 26;
localparam integer PKD_FSC_FINE_UW_W = 2;
localparam integer PKD_FSC_FINE_PILOT_LSB = 32 * 4 + 28;
localparam integer PKD_FSC_FINE_PILOT_W = 2;
localparam integer PKD_FSC_REF_HOLD_LSB = 32 * 4 + 30;
localparam integer PKD_FSC_REF_HOLD_W = 1;
localparam integer PKD_FSC_FRAME_LEN_LSB = 32 * 5 + 0;
localparam integer PKD_FSC_FRAME_LEN_W = 16;
localparam integer PKD_FSC_PILOT_LEN_LSB = 32 * 5 + 16;
localparam integer PKD_FSC_PILOT_LEN_W = 8;
localparam integer PKD_FSC_REF_GUARD_LSB = 32 * 5 + 24;
localparam integer PKD_FSC_REF_GUARD_W = 8;
localparam integer PKD_FSC_PILOT_SPACING_LSB = 32 * 6 + 0;
localparam integer PKD_FSC_PILOT_SPACING_W = 16;
localparam integer PKD_FSC_ACCEPT_FRAC_LSB = 32 * 7 + 0;
localparam integer PKD_FSC_ACCEPT_FRAC_W = 16;
localparam integer PKD_FSC_CORR_SHIFT_LSB = 32 * 7 + 16;
localparam integer PKD_FSC_CORR_SHIFT_W = 4;

// Front-end loop hold over the reference symbols
localparam integer PKD_FSC_REF_LEAD_LSB = 32 * 7 + 20;
localparam integer PKD_FSC_REF_LEAD_W = 12;
localparam integer PKD_FSC_REF_SPAN_W = 12;
localparam integer PKD_FSC_REF_CLK_W = 22;

// Carrier loop
localparam integer PKD_FSC_CAR_KP_LSB = 32 * 8 + 0;
localparam integer PKD_FSC_CAR_KP_W = 16;
localparam integer PKD_FSC_CAR_KI_LSB = 32 * 8 + 16;
localparam integer PKD_FSC_CAR_KI_W = 16;
localparam integer PKD_FSC_SLIP_THRESH_LSB = 32 * 9 + 0;
localparam integer PKD_FSC_SLIP_THRESH_W = 16;
localparam integer PKD_FSC_SNR_AVG_LSB = 32 * 9 + 16;
localparam integer PKD_FSC_SNR_AVG_W = 4;
localparam integer PKD_FSC_FLL_SHIFT_LSB = 32 * 9 + 20;
localparam integer PKD_FSC_FLL_SHIFT_W = 4;
localparam integer PKD_FSC_NVAR_SHIFT_LSB = 32 * 9 + 24;
localparam integer PKD_FSC_NVAR_SHIFT_W = 4;
localparam integer PKD_FSC_SEG_THRESH_LSB = 32 * 10 + 0;
localparam integer PKD_FSC_SEG_THRESH_W = 16;

// Configuration reset values and defined bits, word 0 in the low bits
localparam [32*PKD_FSC_CFG_WORDS-1:0] PKD_FSC_CFG_RESET = {
  32'h0000_0C00,
  32'h0816_2000,
  32'h1000_6000,
  32'h0007_4000,
  32'h0000_0200,
  32'h0810_0800,
  32'h1303_2340,
  32'h0000_0000,
  32'h0000_0000,
  32'h1EE6_9D58,
  32'hF3C2_A64B
};
localparam [32*PKD_FSC_CFG_WORDS-1:0] PKD_FSC_CFG_MASK = {
  32'h0000_FFFF,
  32'h0FFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h0000_FFFF,
  32'hFFFF_FFFF,
  32'h7F0F_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF
};

// Control words
localparam integer PKD_FSC_CTL_WORDS = 1;
localparam integer PKD_FSC_RELOCK_LSB = 0;
localparam integer PKD_FSC_RELOCK_W = 1;
localparam integer PKD_FSC_CAR_HOLD_LSB = 1;
localparam integer PKD_FSC_CAR_HOLD_W = 1;
localparam [32*PKD_FSC_CTL_WORDS-1:0] PKD_FSC_CTL_RESET = 32'h0000_0000;
localparam [32*PKD_FSC_CTL_WORDS-1:0] PKD_FSC_CTL_MASK = 32'h0000_0003;

// Status words
localparam integer PKD_FSC_STAT_WORDS = 4;
localparam integer PKD_FSC_STATE_LSB = 32 * 0 + 0;
localparam integer PKD_FSC_STATE_W = 2;
localparam integer PKD_FSC_FINE_LSB = 32 * 0 + 2;
localparam integer PKD_FSC_FINE_W = 1;
localparam integer PKD_FSC_SEG_OFF_LSB = 32 * 0 + 3;
localparam integer PKD_FSC_SEG_OFF_W = 1;
localparam integer PKD_FSC_MODE_LSB = 32 * 0 + 4;
localparam integer PKD_FSC_MODE_W = 4;
localparam integer PKD_FSC_FRAME_NUM_LSB = 32 * 0 + 16;
localparam integer PKD_FSC_FRAME_NUM_W = 16;
localparam integer PKD_FSC_FREQ_LSB = 32 * 1 + 0;
localparam integer PKD_FSC_FREQ_W = 32;
localparam integer PKD_FSC_PHASE_ERR_LSB = 32 * 2 + 0;
localparam integer PKD_FSC_PHASE_ERR_W = 16;
localparam integer PKD_FSC_SIG_POW_LSB = 32 * 3 + 0;
localparam integer PKD_FSC_SIG_POW_W = 16;
localparam integer PKD_FSC_NOISE_POW_LSB = 32 * 3 + 16;
localparam integer PKD_FSC_NOISE_POW_W = 16;

// Frame sync states in STATE
localparam [1:0] PKD_FSC_STATE_SEARCH = 2'd0;
localparam [1:0] PKD_FSC_STATE_CONFIRM = 2'd1;
localparam [1:0] PKD_FSC_STATE_LOCK = 2'd2;

// verilator lint_on UNUSEDPARAM
