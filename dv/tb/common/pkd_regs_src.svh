// Event sources of the register block
//
// Include inside a register block testbench after pkd_defs.vh and pkd_regs_map.vh. Source i is
// src_evt[PKD_EVT_W*i +: PKD_EVT_W], and a one-bit port takes its lowest bit. The order is that of
// SOURCES in the register model. The routing functions follow the counter and interrupt tables of
// the interface specification.

// Source indices
localparam int SRC_FE_CLIP = 0;
localparam int SRC_FE_IMPULSE = 1;
localparam int SRC_FE_DROPOUT = 2;
localparam int SRC_FE_RELEARN = 3;
localparam int SRC_FE_IDLE = 4;
localparam int SRC_STR_SKIP = 5;
localparam int SRC_STR_INSERT = 6;
localparam int SRC_FSC_LOCK = 7;
localparam int SRC_FSC_UNLOCK = 8;
localparam int SRC_FSC_CYCLE_SLIP = 9;
localparam int SRC_FSC_UNCONFIRMED = 10;
localparam int SRC_FSC_FRAME_DROP = 11;
localparam int SRC_FSC_SEG_ERASE = 12;
localparam int SRC_SEQ_FB_WINDOW = 13;
localparam int SRC_SEQ_FB_ENTRY = 14;
localparam int SRC_SEQ_MIXED_FB = 15;
localparam int SRC_SEQ_FB_REDIRECT = 16;
localparam int SRC_SEQ_NO_BANK = 17;
localparam int SRC_SEQ_SWAP_REFUSED = 18;
localparam int SRC_SEQ_OVERFLOW = 19;
localparam int SRC_SEQ_SRC_ERR = 20;
localparam int SRC_SEQ_FRAME_DROP = 21;
localparam int SRC_SPAD_LOAD_DONE = 22;
localparam int SRC_SPAD_LOAD_ERR = 23;
localparam int SRC_SPAD_LOAD_REFUSED = 24;
localparam int SRC_SPAD_CAP_WRITTEN = 25;
localparam int SRC_SPAD_CAP_DROP = 26;
localparam int SRC_SPAD_CAP_ERR = 27;
localparam int SRC_SPAD_IRQ_LOAD_DONE = 28;
localparam int SRC_SPAD_IRQ_LOAD_ERR = 29;
localparam int SRC_SPAD_IRQ_LOAD_REFUSED = 30;
localparam int SRC_SPAD_IRQ_CAP_DROP = 31;
localparam int SRC_SPAD_IRQ_CAP_ERR = 32;
localparam int SRC_SPAD_IRQ_SRC_DONE = 33;
localparam int SRC_SPAD_IRQ_SRC_ERR = 34;
localparam int SRC_DMAP_ERASED = 35;
localparam int SRC_DMAP_FRAMES = 36;
localparam int SRC_N = 37;

logic [PKD_EVT_W*SRC_N-1:0] src_evt = '0;

// Value of one source in a source vector
function automatic logic [PKD_EVT_W-1:0] src_value(input logic [PKD_EVT_W*SRC_N-1:0] values,
                                                   input int index);
  return values[PKD_EVT_W*index+:PKD_EVT_W];
endfunction

// Lowest bit of one source, the value of a one-bit port
function automatic logic src_bit(input logic [PKD_EVT_W*SRC_N-1:0] values, input int index);
  return values[PKD_EVT_W*index];
endfunction

// Most events one source reports in a clock
// One-bit ports and the input-idle level give one, and each unit drops at most one frame per clock.
function automatic int src_limit(input int index);
  case (index)
    SRC_FE_IDLE, SRC_FSC_FRAME_DROP, SRC_SEQ_FB_ENTRY, SRC_SEQ_MIXED_FB, SRC_SEQ_FB_REDIRECT,
        SRC_SEQ_NO_BANK, SRC_SEQ_SWAP_REFUSED, SRC_SEQ_FRAME_DROP, SRC_SPAD_IRQ_LOAD_DONE,
        SRC_SPAD_IRQ_LOAD_ERR, SRC_SPAD_IRQ_LOAD_REFUSED, SRC_SPAD_IRQ_CAP_DROP,
        SRC_SPAD_IRQ_CAP_ERR, SRC_SPAD_IRQ_SRC_DONE, SRC_SPAD_IRQ_SRC_ERR:
    return 1;
    default: return (1 << PKD_EVT_W) - 1;
  endcase
endfunction

// Events one counter adds in a clock, with the input-idle level of the clock before
function automatic int src_counter_events(input logic [PKD_EVT_W*SRC_N-1:0] values,
                                          input logic idle_before, input int counter);
  case (counter)
    PKD_CNT_FRAME_LOCK: return int'(src_value(values, SRC_FSC_LOCK));
    PKD_CNT_FRAME_LOST: return int'(src_value(values, SRC_FSC_UNLOCK));
    PKD_CNT_TIMING_SKIP: return int'(src_value(values, SRC_STR_SKIP));
    PKD_CNT_TIMING_INSERT: return int'(src_value(values, SRC_STR_INSERT));
    PKD_CNT_CYCLE_SLIP: return int'(src_value(values, SRC_FSC_CYCLE_SLIP));
    PKD_CNT_ERASED_SYM: return int'(src_value(values, SRC_DMAP_ERASED));
    PKD_CNT_FB_WINDOW: return int'(src_value(values, SRC_SEQ_FB_WINDOW));
    PKD_CNT_FB_ENTRY: return int'(src_bit(values, SRC_SEQ_FB_ENTRY));
    PKD_CNT_OVERFLOW_SEG: return int'(src_value(values, SRC_SEQ_OVERFLOW));
    PKD_CNT_CAP_DROP: return int'(src_value(values, SRC_SPAD_CAP_DROP));
    PKD_CNT_UW_UNCONFIRMED: return int'(src_value(values, SRC_FSC_UNCONFIRMED));
    PKD_CNT_CLIP: return int'(src_value(values, SRC_FE_CLIP));
    PKD_CNT_IMPULSE: return int'(src_value(values, SRC_FE_IMPULSE));
    PKD_CNT_DROPOUT: return int'(src_value(values, SRC_FE_DROPOUT));
    PKD_CNT_FRAME_OUT: return int'(src_value(values, SRC_DMAP_FRAMES));
    PKD_CNT_MIXED_FB: return int'(src_bit(values, SRC_SEQ_MIXED_FB));
    PKD_CNT_FB_REDIRECT: return int'(src_bit(values, SRC_SEQ_FB_REDIRECT));
    PKD_CNT_LOAD_DONE: return int'(src_value(values, SRC_SPAD_LOAD_DONE));
    PKD_CNT_LOAD_ERR: return int'(src_value(values, SRC_SPAD_LOAD_ERR));
    PKD_CNT_LOAD_REFUSED: return int'(src_value(values, SRC_SPAD_LOAD_REFUSED));
    PKD_CNT_NO_BANK: return int'(src_bit(values, SRC_SEQ_NO_BANK));
    PKD_CNT_CAP_WRITTEN: return int'(src_value(values, SRC_SPAD_CAP_WRITTEN));
    PKD_CNT_CAP_ERR: return int'(src_value(values, SRC_SPAD_CAP_ERR));
    PKD_CNT_SRC_ERR: return int'(src_value(values, SRC_SEQ_SRC_ERR));
    PKD_CNT_SWAP_REFUSED: return int'(src_bit(values, SRC_SEQ_SWAP_REFUSED));
    PKD_CNT_FRAME_DROP:
    return int'(src_value(values, SRC_FSC_FRAME_DROP)) +
        int'(src_bit(values, SRC_SEQ_FRAME_DROP));
    PKD_CNT_AGC_RELEARN: return int'(src_value(values, SRC_FE_RELEARN));
    PKD_CNT_INPUT_IDLE: return int'(src_bit(values, SRC_FE_IDLE) && !idle_before);
    PKD_CNT_SEG_ERASE: return int'(src_value(values, SRC_FSC_SEG_ERASE));
    default: return 0;
  endcase
endfunction

// Interrupt status bits the unit sources set in a clock, with the levels of the clock before
// CMT_ERR and BUSY_CLEAR come from the commit machinery inside the block.
function automatic logic [PKD_IRQ_N-1:0] src_irq_set(input logic [PKD_EVT_W*SRC_N-1:0] values,
                                                     input logic idle_before,
                                                     input logic lock_before, input logic lock);
  logic [PKD_IRQ_N-1:0] set;
  set = '0;
  set[PKD_IRQ_FRAME_LOCK] = |src_value(values, SRC_FSC_LOCK);
  set[PKD_IRQ_FRAME_LOST] = |src_value(values, SRC_FSC_UNLOCK);
  set[PKD_IRQ_TIMING_LOST] = lock_before && !lock;
  set[PKD_IRQ_CYCLE_SLIP] = |src_value(values, SRC_FSC_CYCLE_SLIP);
  set[PKD_IRQ_OVERFLOW] = |src_value(values, SRC_SEQ_OVERFLOW) ||
      |src_value(values, SRC_FSC_FRAME_DROP) || src_bit(values, SRC_SEQ_FRAME_DROP);
  set[PKD_IRQ_LOAD_DONE] = src_bit(values, SRC_SPAD_IRQ_LOAD_DONE);
  set[PKD_IRQ_LOAD_ERR] = src_bit(values, SRC_SPAD_IRQ_LOAD_ERR);
  set[PKD_IRQ_LOAD_REFUSED] = src_bit(values, SRC_SPAD_IRQ_LOAD_REFUSED);
  set[PKD_IRQ_CAP_DROP] = src_bit(values, SRC_SPAD_IRQ_CAP_DROP);
  set[PKD_IRQ_FALLBACK] = src_bit(values, SRC_SEQ_FB_ENTRY);
  set[PKD_IRQ_CAP_ERR] = src_bit(values, SRC_SPAD_IRQ_CAP_ERR);
  set[PKD_IRQ_SRC_DONE] = src_bit(values, SRC_SPAD_IRQ_SRC_DONE);
  set[PKD_IRQ_SRC_ERR] = src_bit(values, SRC_SPAD_IRQ_SRC_ERR) ||
      |src_value(values, SRC_SEQ_SRC_ERR);
  set[PKD_IRQ_SWAP_REFUSED] = src_bit(values, SRC_SEQ_SWAP_REFUSED);
  set[PKD_IRQ_AGC_RELEARN] = |src_value(values, SRC_FE_RELEARN);
  set[PKD_IRQ_INPUT_IDLE] = src_bit(values, SRC_FE_IDLE) && !idle_before;
  return set;
endfunction
