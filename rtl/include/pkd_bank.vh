// Weight bank image and network descriptor
// Included inside each module body, so it has no include guard.

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// Image layout in 128-bit beats
localparam integer PKD_BANK_BEAT_W = 128;
localparam integer PKD_BANK_BEATS = 1280;
localparam integer PKD_BANK_IDX_W = 11;
localparam integer PKD_BANK_DESC_BEAT = 1;
localparam integer PKD_BANK_TAB_BEAT = 8;
localparam integer PKD_BANK_TAB_BEATS = 8;
localparam integer PKD_BANK_ROW_BEAT = 16;
localparam integer PKD_BANK_ROW_BEATS = 128;
localparam integer PKD_BANK_WT_BEAT = 256;
localparam integer PKD_BANK_WORDS = 256;
localparam integer PKD_BANK_WORD_BEATS = 4;

// Header beat
localparam [31:0] PKD_BANK_MAGIC = 32'h3142_4B50;
localparam integer PKD_BANK_MAGIC_LSB = 0;
localparam integer PKD_BANK_MAGIC_W = 32;
localparam integer PKD_BANK_LAYERS_LSB = 32;
localparam integer PKD_BANK_LAYERS_W = 3;
localparam integer PKD_BANK_LAYERS_MAX = 4;

// Layer descriptor, as in its beat and in the network descriptor
localparam integer PKD_BANK_K_LSB = 0;
localparam integer PKD_BANK_K_W = 7;
localparam integer PKD_BANK_N_LSB = 8;
localparam integer PKD_BANK_N_W = 6;
localparam integer PKD_BANK_ACT_LSB = 16;
localparam integer PKD_BANK_ACT_W = 2;
localparam integer PKD_BANK_SHIFT_LSB = 24;
localparam integer PKD_BANK_SHIFT_W = 5;
localparam integer PKD_BANK_WBASE_LSB = 32;
localparam integer PKD_BANK_WBASE_W = 8;
localparam integer PKD_BANK_DESC_W = 40;
localparam [PKD_BANK_DESC_W-1:0] PKD_BANK_DESC_MASK = 40'hFF_1F03_3F7F;

// Row parameter beat
localparam integer PKD_BANK_BIAS_I_LSB = 0;
localparam integer PKD_BANK_BIAS_Q_LSB = 32;
localparam integer PKD_BANK_BIAS_W = 32;
localparam integer PKD_BANK_SCALE_LSB = 64;
localparam integer PKD_BANK_SCALE_W = 16;

// Descriptors of one bank, layer l at bits [PKD_BANK_DESC_W*l +: PKD_BANK_DESC_W]
localparam integer PKD_BANK_DESCS_W = PKD_BANK_DESC_W * PKD_BANK_LAYERS_MAX;

// Loader bursts
localparam integer PKD_SPAD_BURST_MAX = 16;
localparam integer PKD_SPAD_RD_OUT = 4;

// verilator lint_on UNUSEDPARAM
