// Decimation register fields


// Configuration words (FRONT group)
localparam integer PKD_DEC_CFG_WORDS = 1;
localparam [32*PKD_DEC_CFG_WORDS-1:0] PKD_DEC_CFG_RESET = 32'h0000_0000;

// Word 0, stage count
localparam integer PKD_DEC_STAGES_LSB = 0;
localparam integer PKD_DEC_STAGES_W = 3;

// No control or status words
localparam integer PKD_DEC_CTL_WORDS = 0;
localparam integer PKD_DEC_STAT_WORDS = 0;

// Halfband stages
localparam integer PKD_DEC_STAGE_N = 4;
localparam integer PKD_DEC_HB_TAPS = 15;
localparam integer PKD_DEC_HB_SHIFT = 12;
localparam integer PKD_DEC_HB_LATENCY = 5;
