// Event routing to counters and interrupts

module pkd_regs_evt (
    clk,
    rst_n,
    fe_evt_clip,
    fe_evt_impulse,
    fe_evt_dropout,
    fe_evt_relearn,
    fe_input_idle,
    str_evt_skip,
    str_evt_insert,
    str_lock,
    fsc_evt_lock,
    fsc_evt_unlock,
    fsc_evt_cycle_slip,
    fsc_evt_unconfirmed,
    fsc_evt_frame_drop,
    fsc_evt_seg_erase,
    seq_evt_fb_window,
    seq_evt_fb_entry,
    seq_evt_mixed_fb,
    seq_evt_fb_redirect,
    seq_evt_no_bank,
    seq_evt_swap_refused,
    seq_evt_overflow,
    seq_evt_src_err,
    seq_evt_frame_drop,
    spad_evt_load_done,
    spad_evt_load_err,
    spad_evt_load_refused,
    spad_evt_cap_written,
    spad_evt_cap_drop,
    spad_evt_cap_err,
    spad_irq_load_done,
    spad_irq_load_err,
    spad_irq_load_refused,
    spad_irq_cap_drop,
    spad_irq_cap_err,
    spad_irq_src_done,
    spad_irq_src_err,
    dmap_evt_erased,
    dmap_evt_frames,
    cnt_evt,
    irq_src
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // Front end
  input wire [PKD_EVT_W-1:0] fe_evt_clip;
  input wire [PKD_EVT_W-1:0] fe_evt_impulse;
  input wire [PKD_EVT_W-1:0] fe_evt_dropout;
  input wire [PKD_EVT_W-1:0] fe_evt_relearn;
  input wire fe_input_idle;

  // Timing recovery
  input wire [PKD_EVT_W-1:0] str_evt_skip;
  input wire [PKD_EVT_W-1:0] str_evt_insert;
  input wire str_lock;

  // Frame sync and carrier
  input wire [PKD_EVT_W-1:0] fsc_evt_lock;
  input wire [PKD_EVT_W-1:0] fsc_evt_unlock;
  input wire [PKD_EVT_W-1:0] fsc_evt_cycle_slip;
  input wire [PKD_EVT_W-1:0] fsc_evt_unconfirmed;
  input wire [PKD_EVT_W-1:0] fsc_evt_frame_drop;
  input wire [PKD_EVT_W-1:0] fsc_evt_seg_erase;

  // Sequencer
  input wire [PKD_EVT_W-1:0] seq_evt_fb_window;
  input wire seq_evt_fb_entry;
  input wire seq_evt_mixed_fb;
  input wire seq_evt_fb_redirect;
  input wire seq_evt_no_bank;
  input wire seq_evt_swap_refused;
  input wire [PKD_EVT_W-1:0] seq_evt_overflow;
  input wire [PKD_EVT_W-1:0] seq_evt_src_err;
  input wire seq_evt_frame_drop;

  // Scratchpad and loader
  input wire [PKD_EVT_W-1:0] spad_evt_load_done;
  input wire [PKD_EVT_W-1:0] spad_evt_load_err;
  input wire [PKD_EVT_W-1:0] spad_evt_load_refused;
  input wire [PKD_EVT_W-1:0] spad_evt_cap_written;
  input wire [PKD_EVT_W-1:0] spad_evt_cap_drop;
  input wire [PKD_EVT_W-1:0] spad_evt_cap_err;
  input wire spad_irq_load_done;
  input wire spad_irq_load_err;
  input wire spad_irq_load_refused;
  input wire spad_irq_cap_drop;
  input wire spad_irq_cap_err;
  input wire spad_irq_src_done;
  input wire spad_irq_src_err;

  // Demapper
  input wire [PKD_EVT_W-1:0] dmap_evt_erased;
  input wire [PKD_EVT_W-1:0] dmap_evt_frames;

  // Counter events and interrupt sources
  output wire [PKD_EVT_W*PKD_CNT_N-1:0] cnt_evt;
  output wire [PKD_IRQ_N-1:0] irq_src;

  // Keep the levels of the edge events
  reg str_lock_s1;
  reg fe_input_idle_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_lock_s1 <= 1'b0;
      fe_input_idle_s1 <= 1'b0;
    end else begin
      str_lock_s1 <= str_lock;
      fe_input_idle_s1 <= fe_input_idle;
    end
  end

  // Detect the fall of timing lock and the rise of input idle
  wire evt_timing_lost = str_lock_s1 && !str_lock;
  wire evt_input_idle = fe_input_idle && !fe_input_idle_s1;

  // Each unit drops at most one frame per clock, so the sum fits the event width
  wire [PKD_EVT_W-1:0] evt_frame_drop;

  assign evt_frame_drop = fsc_evt_frame_drop + {{(PKD_EVT_W - 1) {1'b0}}, seq_evt_frame_drop};

  // Route event counts to the counters
  assign cnt_evt[PKD_EVT_W*PKD_CNT_FRAME_LOCK+:PKD_EVT_W] = fsc_evt_lock;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_FRAME_LOST+:PKD_EVT_W] = fsc_evt_unlock;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_TIMING_SKIP+:PKD_EVT_W] = str_evt_skip;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_TIMING_INSERT+:PKD_EVT_W] = str_evt_insert;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_CYCLE_SLIP+:PKD_EVT_W] = fsc_evt_cycle_slip;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_ERASED_SYM+:PKD_EVT_W] = dmap_evt_erased;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_FB_WINDOW+:PKD_EVT_W] = seq_evt_fb_window;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_FB_ENTRY+:PKD_EVT_W] = {
    {(PKD_EVT_W - 1) {1'b0}}, seq_evt_fb_entry
  };
  assign cnt_evt[PKD_EVT_W*PKD_CNT_OVERFLOW_SEG+:PKD_EVT_W] = seq_evt_overflow;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_CAP_DROP+:PKD_EVT_W] = spad_evt_cap_drop;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_UW_UNCONFIRMED+:PKD_EVT_W] = fsc_evt_unconfirmed;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_CLIP+:PKD_EVT_W] = fe_evt_clip;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_IMPULSE+:PKD_EVT_W] = fe_evt_impulse;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_DROPOUT+:PKD_EVT_W] = fe_evt_dropout;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_FRAME_OUT+:PKD_EVT_W] = dmap_evt_frames;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_MIXED_FB+:PKD_EVT_W] = {
    {(PKD_EVT_W - 1) {1'b0}}, seq_evt_mixed_fb
  };
  assign cnt_evt[PKD_EVT_W*PKD_CNT_FB_REDIRECT+:PKD_EVT_W] = {
    {(PKD_EVT_W - 1) {1'b0}}, seq_evt_fb_redirect
  };
  assign cnt_evt[PKD_EVT_W*PKD_CNT_LOAD_DONE+:PKD_EVT_W] = spad_evt_load_done;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_LOAD_ERR+:PKD_EVT_W] = spad_evt_load_err;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_LOAD_REFUSED+:PKD_EVT_W] = spad_evt_load_refused;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_NO_BANK+:PKD_EVT_W] = {
    {(PKD_EVT_W - 1) {1'b0}}, seq_evt_no_bank
  };
  assign cnt_evt[PKD_EVT_W*PKD_CNT_CAP_WRITTEN+:PKD_EVT_W] = spad_evt_cap_written;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_CAP_ERR+:PKD_EVT_W] = spad_evt_cap_err;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_SRC_ERR+:PKD_EVT_W] = seq_evt_src_err;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_SWAP_REFUSED+:PKD_EVT_W] = {
    {(PKD_EVT_W - 1) {1'b0}}, seq_evt_swap_refused
  };
  assign cnt_evt[PKD_EVT_W*PKD_CNT_FRAME_DROP+:PKD_EVT_W] = evt_frame_drop;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_AGC_RELEARN+:PKD_EVT_W] = fe_evt_relearn;
  assign cnt_evt[PKD_EVT_W*PKD_CNT_INPUT_IDLE+:PKD_EVT_W] = {
    {(PKD_EVT_W - 1) {1'b0}}, evt_input_idle
  };
  assign cnt_evt[PKD_EVT_W*PKD_CNT_SEG_ERASE+:PKD_EVT_W] = fsc_evt_seg_erase;

  // Route the interrupt sources, the commit events join them in the global block
  assign irq_src[PKD_IRQ_CMT_ERR] = 1'b0;
  assign irq_src[PKD_IRQ_FRAME_LOCK] = |fsc_evt_lock;
  assign irq_src[PKD_IRQ_FRAME_LOST] = |fsc_evt_unlock;
  assign irq_src[PKD_IRQ_TIMING_LOST] = evt_timing_lost;
  assign irq_src[PKD_IRQ_CYCLE_SLIP] = |fsc_evt_cycle_slip;
  assign irq_src[PKD_IRQ_OVERFLOW] = |seq_evt_overflow || |fsc_evt_frame_drop || seq_evt_frame_drop;
  assign irq_src[PKD_IRQ_LOAD_DONE] = spad_irq_load_done;
  assign irq_src[PKD_IRQ_LOAD_ERR] = spad_irq_load_err;
  assign irq_src[PKD_IRQ_LOAD_REFUSED] = spad_irq_load_refused;
  assign irq_src[PKD_IRQ_CAP_DROP] = spad_irq_cap_drop;
  assign irq_src[PKD_IRQ_BUSY_CLEAR] = 1'b0;
  assign irq_src[PKD_IRQ_FALLBACK] = seq_evt_fb_entry;
  assign irq_src[PKD_IRQ_CAP_ERR] = spad_irq_cap_err;
  assign irq_src[PKD_IRQ_SRC_DONE] = spad_irq_src_done;
  assign irq_src[PKD_IRQ_SRC_ERR] = spad_irq_src_err || |seq_evt_src_err;
  assign irq_src[PKD_IRQ_SWAP_REFUSED] = seq_evt_swap_refused;
  assign irq_src[PKD_IRQ_AGC_RELEARN] = |fe_evt_relearn;
  assign irq_src[PKD_IRQ_INPUT_IDLE] = evt_input_idle;

endmodule
