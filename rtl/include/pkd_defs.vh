// Puku-DEMOD shared definitions
// Included inside each module body, so it has no include guard.

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM


// ADC and sample streams
localparam integer PKD_ADC_W = 12;
localparam integer PKD_SMP_W = 16;

// T/2 item phase and slip codes
localparam integer PKD_SLIP_W = 2;
localparam [1:0] PKD_SLIP_NONE = 2'd0;
localparam [1:0] PKD_SLIP_SKIP = 2'd1;
localparam [1:0] PKD_SLIP_INSERT = 2'd2;
localparam [1:0] PKD_SLIP_DROP = 2'd3;

// Symbol types
localparam integer PKD_TYPE_W = 2;
localparam [1:0] PKD_TYPE_UW = 2'd0;
localparam [1:0] PKD_TYPE_HDR = 2'd1;
localparam [1:0] PKD_TYPE_PILOT = 2'd2;
localparam [1:0] PKD_TYPE_DATA = 2'd3;

// Front-end sample index of the loop hold
// Indices count front-end samples from reset modulo 2^16. A symbol position carries 8 fraction bits.
// The filter centres are the halfband centre tap, 6 inputs behind the newest pair, and the centre
// the matched filter coefficients are designed around.
localparam integer PKD_REF_IDX_W = 16;
localparam integer PKD_REF_FRAC_W = 8;
localparam integer PKD_REF_AT_W = PKD_REF_IDX_W + PKD_REF_FRAC_W;
localparam integer PKD_REF_GRP_W = 8;
localparam integer PKD_REF_HB_CENTRE = 6;
localparam integer PKD_REF_MF_CENTRE = 64;

// Frame format limits
localparam integer PKD_POS_W = 16;
localparam integer PKD_UW_MIN = 32;
localparam integer PKD_UW_MAX = 128;
localparam integer PKD_MODE_W = 4;
localparam integer PKD_MODES = 16;
localparam integer PKD_FRAME_MIN = 256;

// Modulations
localparam integer PKD_MOD_W = 2;
localparam [1:0] PKD_MOD_QPSK = 2'd0;
localparam [1:0] PKD_MOD_8PSK = 2'd1;
localparam [1:0] PKD_MOD_16APSK = 2'd2;
localparam [1:0] PKD_MOD_32APSK = 2'd3;

// Backup unique-word candidates that frame sync holds while it confirms one
localparam integer PKD_FSC_BACKUP_N = 4;

// Frame descriptor table
localparam integer PKD_DESC_N = 16;
localparam integer PKD_DESC_IDX_W = 4;
localparam integer PKD_DESC_FRAME_W = 16;
localparam integer PKD_DESC_FRAME_LSB = 0;
localparam integer PKD_DESC_MODE_LSB = 16;
localparam integer PKD_DESC_MOD_LSB = 20;
localparam integer PKD_DESC_PAGE_LSB = 22;
localparam integer PKD_DESC_PEND_LSB = 23;
localparam integer PKD_DESC_W = 24;

// Carrier check of the data segments between pilot blocks, one entry per descriptor
localparam integer PKD_SEG_CNT_W = 13;
localparam integer PKD_SEG_CNT_LSB = 0;
localparam integer PKD_SEG_LO_LSB = 13;
localparam integer PKD_SEG_HI_LSB = 26;
localparam integer PKD_SEG_BAD_LSB = 39;
localparam integer PKD_SEG_WAIT_LSB = 40;
localparam integer PKD_SEG_W = 41;

// Segment delay buffer of the demapper in beats, and the room kept beyond a pilot period for the
// next unique word, the judging delay and part-filled beats
localparam integer PKD_SEG_BUF_SMALL = 1024;
localparam integer PKD_SEG_BUF_LARGE = 512;
localparam integer PKD_SEG_MARGIN = 256;

// Equalized symbols and LLRs
localparam integer PKD_EQ_W = 8;
localparam integer PKD_LLR_W = 6;
localparam integer PKD_LLR_PER_SLOT = 6;
localparam integer PKD_SLOT_W = PKD_LLR_W * PKD_LLR_PER_SLOT;

// Register bus
localparam integer PKD_REG_ADDR_W = 16;
localparam integer PKD_REG_DATA_W = 32;
localparam integer PKD_EVT_W = 3;

// Register blocks (byte address bits 15:9 select the block)
localparam integer PKD_BLK_W = 7;
localparam [6:0] PKD_BLK_GLOBAL = 7'd0;
localparam [6:0] PKD_BLK_FE = 7'd1;
localparam [6:0] PKD_BLK_DEC = 7'd2;
localparam [6:0] PKD_BLK_MF = 7'd3;
localparam [6:0] PKD_BLK_STR = 7'd4;
localparam [6:0] PKD_BLK_FSC = 7'd5;
localparam [6:0] PKD_BLK_SEQ = 7'd6;
localparam [6:0] PKD_BLK_SPAD = 7'd7;
localparam [6:0] PKD_BLK_DMAP = 7'd8;
localparam [6:0] PKD_BLK_CNT = 7'd9;

// Sections within a block (byte address bits 8:7)
localparam [1:0] PKD_SEC_CFG_LO = 2'd0;
localparam [1:0] PKD_SEC_CFG_HI = 2'd1;
localparam [1:0] PKD_SEC_CTL = 2'd2;
localparam [1:0] PKD_SEC_STAT = 2'd3;
localparam integer PKD_CFG_WORDS_MAX = 64;
localparam integer PKD_CTL_WORDS_MAX = 32;
localparam integer PKD_STAT_WORDS_MAX = 32;

// Commit groups
localparam integer PKD_GRP_N = 3;
localparam integer PKD_GRP_FRONT = 0;
localparam integer PKD_GRP_FRAME = 1;
localparam integer PKD_GRP_SEQ = 2;

// AXI responses
localparam [1:0] PKD_RESP_OKAY = 2'b00;
localparam [1:0] PKD_RESP_SLVERR = 2'b10;
localparam [1:0] PKD_RESP_DECERR = 2'b11;

// AXI4 manager
localparam integer PKD_MAXI_ADDR_W = 32;
localparam integer PKD_MAXI_DATA_W = 128;
localparam integer PKD_MAXI_ID_W = 4;
localparam [3:0] PKD_MAXI_ID_LOAD = 4'd0;
localparam [3:0] PKD_MAXI_ID_CAPTURE = 4'd1;

// verilator lint_on UNUSEDPARAM
