// Front-end register fields


// Configuration words (FRONT group)
localparam integer PKD_FE_CFG_WORDS = 5;
localparam [32*PKD_FE_CFG_WORDS-1:0] PKD_FE_CFG_RESET = {
  32'h1800_0B0C, 32'h0A07_0400, 32'h0400_0200, 32'h10A0_07FF, 32'h0008_200F
};

// Word 0, detection enables and guards
localparam integer PKD_FE_CLIP_EN_LSB = 0;
localparam integer PKD_FE_CLIP_EN_W = 1;
localparam integer PKD_FE_IMP_EN_LSB = 1;
localparam integer PKD_FE_IMP_EN_W = 1;
localparam integer PKD_FE_DROP_EN_LSB = 2;
localparam integer PKD_FE_DROP_EN_W = 1;
localparam integer PKD_FE_BLANK_EN_LSB = 3;
localparam integer PKD_FE_BLANK_EN_W = 1;
localparam integer PKD_FE_GUARD_PRE_LSB = 8;
localparam integer PKD_FE_GUARD_PRE_W = 7;
localparam integer PKD_FE_GUARD_POST_LSB = 16;
localparam integer PKD_FE_GUARD_POST_W = 8;

// Word 1, clip and impulse levels, input-idle timeout
localparam integer PKD_FE_CLIP_LEVEL_LSB = 32 + 0;
localparam integer PKD_FE_CLIP_LEVEL_W = 12;
localparam integer PKD_FE_IMP_MULT_LSB = 32 + 16;
localparam integer PKD_FE_IMP_MULT_W = 8;
localparam integer PKD_FE_IDLE_TIMEOUT_LSB = 32 + 24;
localparam integer PKD_FE_IDLE_TIMEOUT_W = 8;

// Word 2, dropout detector
localparam integer PKD_FE_DROP_LEVEL_LSB = 64 + 0;
localparam integer PKD_FE_DROP_LEVEL_W = 24;
localparam integer PKD_FE_DROP_SHIFT_LSB = 64 + 24;
localparam integer PKD_FE_DROP_SHIFT_W = 4;

// Word 3, AGC
localparam integer PKD_FE_AGC_TARGET_LSB = 96 + 0;
localparam integer PKD_FE_AGC_TARGET_W = 15;
localparam integer PKD_FE_AGC_SHIFT_LSB = 96 + 16;
localparam integer PKD_FE_AGC_SHIFT_W = 5;
localparam integer PKD_FE_PWR_SHIFT_LSB = 96 + 24;
localparam integer PKD_FE_PWR_SHIFT_W = 5;

// Word 4, DC and IQ loops, power relearn
localparam integer PKD_FE_DC_SHIFT_LSB = 128 + 0;
localparam integer PKD_FE_DC_SHIFT_W = 5;
localparam integer PKD_FE_IQ_SHIFT_LSB = 128 + 8;
localparam integer PKD_FE_IQ_SHIFT_W = 5;
localparam integer PKD_FE_RELEARN_LSB = 128 + 16;
localparam integer PKD_FE_RELEARN_W = 16;

// Control words
localparam integer PKD_FE_CTL_WORDS = 7;
localparam integer PKD_FE_DC_FREEZE_LSB = 0;
localparam integer PKD_FE_IQ_FREEZE_LSB = 1;
localparam integer PKD_FE_AGC_FREEZE_LSB = 2;
localparam integer PKD_FE_DC_LOAD_LSB = 8;
localparam integer PKD_FE_IQ_LOAD_LSB = 9;
localparam integer PKD_FE_AGC_LOAD_LSB = 10;
localparam integer PKD_FE_DC_I_VAL_LSB = 32;
localparam integer PKD_FE_DC_Q_VAL_LSB = 64;
localparam integer PKD_FE_IQ_GAIN_VAL_LSB = 96;
localparam integer PKD_FE_IQ_PHASE_VAL_LSB = 128;
localparam integer PKD_FE_AGC_GAIN_VAL_LSB = 160;
localparam integer PKD_FE_AGC_PWR_VAL_LSB = 192;
localparam integer PKD_FE_STATE_W = 32;
localparam integer PKD_FE_DC_FREEZE_W = 1;
localparam integer PKD_FE_IQ_FREEZE_W = 1;
localparam integer PKD_FE_AGC_FREEZE_W = 1;
localparam integer PKD_FE_DC_LOAD_W = 1;
localparam integer PKD_FE_IQ_LOAD_W = 1;
localparam integer PKD_FE_AGC_LOAD_W = 1;
localparam integer PKD_FE_DC_I_VAL_W = PKD_FE_STATE_W;
localparam integer PKD_FE_DC_Q_VAL_W = PKD_FE_STATE_W;
localparam integer PKD_FE_IQ_GAIN_VAL_W = PKD_FE_STATE_W;
localparam integer PKD_FE_IQ_PHASE_VAL_W = PKD_FE_STATE_W;
localparam integer PKD_FE_AGC_GAIN_VAL_W = PKD_FE_STATE_W;
localparam integer PKD_FE_AGC_PWR_VAL_W = PKD_FE_STATE_W;

// Status words
localparam integer PKD_FE_STAT_WORDS = 8;
localparam integer PKD_FE_DC_I_LSB = 0;
localparam integer PKD_FE_DC_Q_LSB = 32;
localparam integer PKD_FE_IQ_GAIN_LSB = 64;
localparam integer PKD_FE_IQ_PHASE_LSB = 96;
localparam integer PKD_FE_AGC_GAIN_LSB = 128;
localparam integer PKD_FE_AGC_PWR_LSB = 160;
localparam integer PKD_FE_DROP_PWR_LSB = 192;
localparam integer PKD_FE_DROP_ACT_LSB = 224;
localparam integer PKD_FE_TAG_ACT_LSB = 225;
localparam integer PKD_FE_RELEARN_ACT_LSB = 226;
localparam integer PKD_FE_DC_I_W = PKD_FE_STATE_W;
localparam integer PKD_FE_DC_Q_W = PKD_FE_STATE_W;
localparam integer PKD_FE_IQ_GAIN_W = PKD_FE_STATE_W;
localparam integer PKD_FE_IQ_PHASE_W = PKD_FE_STATE_W;
localparam integer PKD_FE_AGC_GAIN_W = PKD_FE_STATE_W;
localparam integer PKD_FE_AGC_PWR_W = PKD_FE_STATE_W;
localparam integer PKD_FE_DROP_PWR_W = 32;
localparam integer PKD_FE_DROP_ACT_W = 1;
localparam integer PKD_FE_TAG_ACT_W = 1;
localparam integer PKD_FE_RELEARN_ACT_W = 1;

// Loop state reset values
localparam [31:0] PKD_FE_IQ_GAIN_RESET = 32'h4000_0000;
localparam [31:0] PKD_FE_AGC_GAIN_RESET = 32'h0100_0000;
localparam [31:0] PKD_FE_AGC_PWR_RESET = 32'h0400_0000;

// Fixed sizes
localparam integer PKD_FE_GUARD_PRE_MAX = 64;
localparam integer PKD_FE_DROP_BLOCK_MIN = 2;
localparam integer PKD_FE_DROP_BLOCK_MAX = 6;
localparam integer PKD_FE_DROP_REF_LAG = 2;
localparam integer PKD_FE_LATENCY = 12;
localparam integer PKD_FE_IDLE_UNIT_LOG2 = 6;
localparam integer PKD_FE_IDLE_RUN_W = PKD_FE_IDLE_TIMEOUT_W + PKD_FE_IDLE_UNIT_LOG2;
