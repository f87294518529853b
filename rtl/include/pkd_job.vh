// Matrix engine and post-processing definitions
// Included inside each module body, so it has no include guard.

// Every includer uses only some of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// Array data
localparam integer PKD_MXE_PART_W = 8;
localparam integer PKD_MXE_CPLX_W = 16;
localparam integer PKD_MXE_ACC_W = 32;
localparam integer PKD_MXE_ACC_BOUND_W = 22;
localparam integer PKD_MXE_K_MAX = 64;
localparam integer PKD_MXE_N_MAX = 32;
localparam integer PKD_MXE_COLS_MAX = 16;
localparam integer PKD_MXE_FANOUT = 16;
localparam integer PKD_MXE_STEP_W = 6;
localparam integer PKD_MXE_ROW_W = 5;
localparam integer PKD_MXE_LAYER_W = 2;
localparam integer PKD_MXE_WADDR_W = 8;

// Engine read latency, and timing in clocks from the request of a job's last step
localparam integer PKD_MXE_RD_LAT = 2;
localparam integer PKD_MXE_LOAD_OFS = 5;
localparam integer PKD_MXE_HDR_OFS = 3;
localparam integer PKD_MXE_DRN_LEAD = 3;
localparam integer PKD_MXE_HID_TURN = 14;

// Job descriptor fields
localparam integer PKD_JOB_SLOT_LSB = 0;
localparam integer PKD_JOB_SLOT_W = 1;
localparam integer PKD_JOB_LAYER_LSB = 1;
localparam integer PKD_JOB_LAYER_W = 2;
localparam integer PKD_JOB_BANK_LSB = 3;
localparam integer PKD_JOB_BANK_W = 1;
localparam integer PKD_JOB_K_LSB = 4;
localparam integer PKD_JOB_K_W = 7;
localparam integer PKD_JOB_N_LSB = 11;
localparam integer PKD_JOB_N_W = 6;
localparam integer PKD_JOB_SRC_HID_LSB = 17;
localparam integer PKD_JOB_SRC_BUF_LSB = 18;
localparam integer PKD_JOB_DST_BUF_LSB = 19;
localparam integer PKD_JOB_LAST_LSB = 20;
localparam integer PKD_JOB_CLOSE_LSB = 21;
localparam integer PKD_JOB_WCNT_LSB = 22;
localparam integer PKD_JOB_WCNT_W = 5;
localparam integer PKD_JOB_WMASK_LSB = 27;
localparam integer PKD_JOB_WMASK_W = 16;
localparam integer PKD_JOB_WBASE_LSB = 43;
localparam integer PKD_JOB_WBASE_W = 8;
localparam integer PKD_JOB_W = 51;

// Bank parameters
localparam integer PKD_PP_BIAS_W = 32;
localparam integer PKD_PP_SCALE_W = 16;
localparam integer PKD_PP_SHIFT_W = 5;
localparam integer PKD_PP_ACT_W = 2;
localparam [1:0] PKD_PP_ACT_NONE = 2'd0;
localparam [1:0] PKD_PP_ACT_RELU = 2'd1;
localparam [1:0] PKD_PP_ACT_TABLE = 2'd2;
localparam integer PKD_PP_PAR_LAT = 2;

// Activation table
localparam integer PKD_PP_TAB_N = 64;
localparam integer PKD_PP_TAB_IDX_W = 6;
localparam integer PKD_PP_TAB_ENTRY_W = 16;
localparam integer PKD_PP_TAB_W = 1024;
localparam integer PKD_PP_TAB_LAT = 2;

// Post-processing timing in clocks, counted from a drain header
localparam integer PKD_PP_WR_OFS = 10;

// verilator lint_on UNUSEDPARAM
