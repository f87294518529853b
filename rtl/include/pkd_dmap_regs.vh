// Demapper register fields

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// Configuration words of one frame-level page (FRAME group, two pages)
localparam integer PKD_DMAP_CFG_WORDS = 15;
localparam [32*PKD_DMAP_CFG_WORDS-1:0] PKD_DMAP_CFG_RESET = {
  32'h0000_03FE,
  32'h3BCD_EB38,
  32'h2F6A_D272,
  32'h2307_B9AC,
  32'h16A4_A0E6,
  32'h0A41_8820,
  32'hFEDC_BA98,
  32'h7654_3210,
  32'h0097_E4C8,
  32'h0000_B420,
  32'h0540_00A3,
  32'h0858_181F,
  32'h0890_1838,
  32'h0080_1880,
  32'hFFAA_5500
};

// Defined bits of each word
localparam [32*PKD_DMAP_CFG_WORDS-1:0] PKD_DMAP_CFG_MASK = {
  32'h0000_03FF,
  32'h3FFF_FFFF,
  32'h3FFF_FFFF,
  32'h3FFF_FFFF,
  32'h3FFF_FFFF,
  32'h3FFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'h00FF_FFFF,
  32'h0000_FFFF,
  32'h077F_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF,
  32'hFFFF_FFFF
};

// Word 0, mode table (mode m at bits 2m+1:2m, PKD_MOD_*)
localparam integer PKD_DMAP_MODE_MOD_LSB = 0;
localparam integer PKD_DMAP_MODE_MOD_W = 32;

// Ring radius (half INT8 steps) and ring phase (2*pi/192 steps) fields
localparam integer PKD_DMAP_RAD_W = 8;
localparam integer PKD_DMAP_PHASE_W = 8;

// Word 1, QPSK and 8PSK rings
localparam integer PKD_DMAP_QPSK_RAD_LSB = 32 + 0;
localparam integer PKD_DMAP_QPSK_RAD_W = PKD_DMAP_RAD_W;
localparam integer PKD_DMAP_QPSK_PHASE_LSB = 32 + 8;
localparam integer PKD_DMAP_QPSK_PHASE_W = PKD_DMAP_PHASE_W;
localparam integer PKD_DMAP_8PSK_RAD_LSB = 32 + 16;
localparam integer PKD_DMAP_8PSK_RAD_W = PKD_DMAP_RAD_W;
localparam integer PKD_DMAP_8PSK_PHASE_LSB = 32 + 24;
localparam integer PKD_DMAP_8PSK_PHASE_W = PKD_DMAP_PHASE_W;

// Word 2, 16APSK rings
localparam integer PKD_DMAP_16APSK_RAD1_LSB = 64 + 0;
localparam integer PKD_DMAP_16APSK_RAD1_W = PKD_DMAP_RAD_W;
localparam integer PKD_DMAP_16APSK_PHASE1_LSB = 64 + 8;
localparam integer PKD_DMAP_16APSK_PHASE1_W = PKD_DMAP_PHASE_W;
localparam integer PKD_DMAP_16APSK_RAD2_LSB = 64 + 16;
localparam integer PKD_DMAP_16APSK_RAD2_W = PKD_DMAP_RAD_W;
localparam integer PKD_DMAP_16APSK_PHASE2_LSB = 64 + 24;
localparam integer PKD_DMAP_16APSK_PHASE2_W = PKD_DMAP_PHASE_W;

// Word 3, 32APSK inner and middle rings
localparam integer PKD_DMAP_32APSK_RAD1_LSB = 96 + 0;
localparam integer PKD_DMAP_32APSK_RAD1_W = PKD_DMAP_RAD_W;
localparam integer PKD_DMAP_32APSK_PHASE1_LSB = 96 + 8;
localparam integer PKD_DMAP_32APSK_PHASE1_W = PKD_DMAP_PHASE_W;
localparam integer PKD_DMAP_32APSK_RAD2_LSB = 96 + 16;
localparam integer PKD_DMAP_32APSK_RAD2_W = PKD_DMAP_RAD_W;
localparam integer PKD_DMAP_32APSK_PHASE2_LSB = 96 + 24;
localparam integer PKD_DMAP_32APSK_PHASE2_W = PKD_DMAP_PHASE_W;

// Word 4, 32APSK outer ring, pilot and estimator
localparam integer PKD_DMAP_32APSK_RAD3_LSB = 128 + 0;
localparam integer PKD_DMAP_32APSK_RAD3_W = PKD_DMAP_RAD_W;
localparam integer PKD_DMAP_32APSK_PHASE3_LSB = 128 + 8;
localparam integer PKD_DMAP_32APSK_PHASE3_W = PKD_DMAP_PHASE_W;
localparam integer PKD_DMAP_PILOT_AMP_LSB = 128 + 16;
localparam integer PKD_DMAP_PILOT_AMP_W = 7;
localparam integer PKD_DMAP_NVAR_LOG2_LSB = 128 + 24;
localparam integer PKD_DMAP_NVAR_LOG2_W = 3;

// Word 5, LLR scale and QPSK labels
localparam integer PKD_DMAP_LLR_SCALE_LSB = 160 + 0;
localparam integer PKD_DMAP_LLR_SCALE_W = 8;
localparam integer PKD_DMAP_LABEL_QPSK_LSB = 160 + 8;
localparam integer PKD_DMAP_LABEL_QPSK_W = 8;

// Word 6, 8PSK labels
localparam integer PKD_DMAP_LABEL_8PSK_LSB = 192 + 0;
localparam integer PKD_DMAP_LABEL_8PSK_W = 24;

// Words 7 and 8, 16APSK labels (eight per word)
localparam integer PKD_DMAP_LABEL_16APSK_W = 32;
localparam integer PKD_DMAP_LABEL_16APSK_0_LSB = 224 + 0;
localparam integer PKD_DMAP_LABEL_16APSK_0_W = PKD_DMAP_LABEL_16APSK_W;
localparam integer PKD_DMAP_LABEL_16APSK_1_LSB = 256 + 0;
localparam integer PKD_DMAP_LABEL_16APSK_1_W = PKD_DMAP_LABEL_16APSK_W;

// Words 9 to 14, 32APSK labels (six per word)
localparam integer PKD_DMAP_LABEL_32APSK_W = 30;
localparam integer PKD_DMAP_LABEL_32APSK_0_LSB = 288 + 0;
localparam integer PKD_DMAP_LABEL_32APSK_0_W = PKD_DMAP_LABEL_32APSK_W;
localparam integer PKD_DMAP_LABEL_32APSK_1_LSB = 320 + 0;
localparam integer PKD_DMAP_LABEL_32APSK_1_W = PKD_DMAP_LABEL_32APSK_W;
localparam integer PKD_DMAP_LABEL_32APSK_2_LSB = 352 + 0;
localparam integer PKD_DMAP_LABEL_32APSK_2_W = PKD_DMAP_LABEL_32APSK_W;
localparam integer PKD_DMAP_LABEL_32APSK_3_LSB = 384 + 0;
localparam integer PKD_DMAP_LABEL_32APSK_3_W = PKD_DMAP_LABEL_32APSK_W;
localparam integer PKD_DMAP_LABEL_32APSK_4_LSB = 416 + 0;
localparam integer PKD_DMAP_LABEL_32APSK_4_W = PKD_DMAP_LABEL_32APSK_W;
localparam integer PKD_DMAP_LABEL_32APSK_5_LSB = 448 + 0;
localparam integer PKD_DMAP_LABEL_32APSK_5_W = 10;

// Control word 0
localparam integer PKD_DMAP_CTL_WORDS = 1;
localparam [31:0] PKD_DMAP_CTL_MASK = 32'h0000_0003;
localparam integer PKD_DMAP_NVAR_CLEAR_LSB = 0;
localparam integer PKD_DMAP_NVAR_CLEAR_W = 1;
localparam integer PKD_DMAP_NVAR_HOLD_LSB = 1;
localparam integer PKD_DMAP_NVAR_HOLD_W = 1;

// Status words 0 and 1
localparam integer PKD_DMAP_STAT_WORDS = 2;
localparam integer PKD_DMAP_NVAR_W = 16;
localparam integer PKD_DMAP_NVAR0_LSB = 0;
localparam integer PKD_DMAP_NVAR0_W = PKD_DMAP_NVAR_W;
localparam integer PKD_DMAP_NVAR1_LSB = 16;
localparam integer PKD_DMAP_NVAR1_W = PKD_DMAP_NVAR_W;
localparam integer PKD_DMAP_NVAR_VALID_LSB = 32 + 0;
localparam integer PKD_DMAP_NVAR_VALID_W = 2;
localparam integer PKD_DMAP_BUILD_BUSY_LSB = 32 + 2;
localparam integer PKD_DMAP_BUILD_BUSY_W = 1;

// Estimate of a bank after reset, before any seed or pilot block
localparam [15:0] PKD_DMAP_NVAR_RESET = 16'd256;

// verilator lint_on UNUSEDPARAM
