// Matched filter register fields
// Included inside each module body, so it has no include guard.


// Configuration words (FRONT commit group)
localparam integer PKD_MF_CFG_WORDS = 1;
localparam [31:0] PKD_MF_CFG_RESET = 32'h0000_4040;
localparam [31:0] PKD_MF_CFG_MASK = 32'h0000_7FFF;
localparam integer PKD_MF_TAG_DELAY_LSB = 0;
localparam integer PKD_MF_TAG_DELAY_W = 8;
localparam integer PKD_MF_TAG_SPAN_LSB = 8;
localparam integer PKD_MF_TAG_SPAN_W = 7;

// Direct control words
localparam integer PKD_MF_CTL_WORDS = 3;
localparam [95:0] PKD_MF_CTL_MASK = {32'h0000_0001, 32'hFFFF_FFFF, 32'h0000_00FF};
localparam integer PKD_MF_COEF_ADDR_WORD = 0;
localparam integer PKD_MF_COEF_DATA_WORD = 1;
localparam integer PKD_MF_CLEAR_WORD = 2;
localparam integer PKD_MF_COEF_ADDR_LSB = 0;
localparam integer PKD_MF_COEF_ADDR_W = 8;
localparam integer PKD_MF_COEF_I_LSB = 32;
localparam integer PKD_MF_COEF_I_W = 16;
localparam integer PKD_MF_COEF_Q_LSB = 48;
localparam integer PKD_MF_COEF_Q_W = 16;
localparam integer PKD_MF_CLEAR_LSB = 64;
localparam integer PKD_MF_CLEAR_W = 1;

// Status words
localparam integer PKD_MF_STAT_WORDS = 3;
localparam integer PKD_MF_PAGE_LSB = 0;
localparam integer PKD_MF_PAGE_W = 1;
localparam integer PKD_MF_BUSY_LSB = 1;
localparam integer PKD_MF_BUSY_W = 1;
localparam integer PKD_MF_PEND_LSB = 2;
localparam integer PKD_MF_PEND_W = 1;
localparam integer PKD_MF_OVF_LSB = 3;
localparam integer PKD_MF_OVF_W = 1;
localparam integer PKD_MF_ADDR_LSB = 8;
localparam integer PKD_MF_ADDR_W = 8;
localparam integer PKD_MF_PEAK_LSB = 32;
localparam integer PKD_MF_PEAK_W = 9;
localparam integer PKD_MF_BLOCKS_LSB = 64;
localparam integer PKD_MF_BLOCKS_W = 32;

// Filter geometry
localparam integer PKD_MF_N = 256;
localparam integer PKD_MF_HOP = 128;
localparam integer PKD_MF_TAPS_MAX = 129;
localparam integer PKD_MF_COEF_FRAC = 14;
localparam integer PKD_MF_OUT_DEPTH = 128;
