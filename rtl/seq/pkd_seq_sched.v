// Sequencer bank choice, batches, jobs and tags

module pkd_seq_sched (
    clk,
    rst_n,
    seq_clr,
    reg_cmt_seq,
    cfg_fb_en,
    cfg_primary,
    cfg_ctl_wr,
    cfg_hyst_enter,
    cfg_hyst_exit,
    cfg_dist_lag,
    cfg_dist_lo0,
    cfg_dist_hi0,
    cfg_dist_lo1,
    cfg_dist_hi1,
    cfg_batch,
    cfg_fill_above,
    geo_tail_seg,
    geo_nseg,
    geo_step,
    seq_src_geo,
    seq_seg_done,
    seq_seg_real,
    seq_wr_done,
    seq_in_lost,
    seq_in_hold,
    seq_rec_valid,
    seq_rec_data,
    seq_rec_held,
    seq_rec_void,
    seq_rec_pwr_in,
    dmap_dist_valid,
    dmap_dist_bank,
    dmap_dist_sum,
    dmap_dist_cnt,
    spad_bank_valid,
    spad_load_req_bank,
    spad_net_layers,
    spad_net_desc,
    seq_tb_push,
    seq_tb_wcnt,
    seq_tb_bank,
    seq_tb_ok,
    seq_ps_valid,
    seq_ps_slot,
    seq_ps_wcnt,
    seq_ps_idx,
    seq_ps_take,
    seq_pass_done,
    seq_pass_done_idx,
    seq_fetched,
    seq_tile_armed,
    seq_job_valid,
    seq_job,
    mxe_job_ready,
    mxe_act_rd_en,
    pp_done_valid,
    pp_done_job,
    pp_obuf_busy,
    seq_byp_valid,
    seq_byp_job,
    pp_byp_ready,
    seq_tag_cnt,
    seq_tag_erase,
    seq_tag_type,
    seq_tag_desc,
    seq_tag_bank,
    seq_tag_fstart,
    seq_tag_flast,
    pp_tag_pop,
    seq_bank_used,
    seq_fb_state,
    seq_primary_now,
    seq_win_issued,
    seq_evt_erased,
    seq_evt_fb_window,
    seq_evt_fb_entry,
    seq_evt_mixed_fb,
    seq_evt_fb_redirect,
    seq_evt_no_bank,
    seq_evt_swap_refused,
    seq_tag_entries,
    seq_metric_entries,
    seq_sched_busy
);

  parameter integer LANES = 4;
  parameter integer COLS = 4 * LANES;
  parameter integer BANK_WORDS = 256;
  parameter integer REC_DEPTH = 1024;
  parameter integer IDX_W = 16;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer REC_W = 103;
  localparam integer REC_AW = $clog2(REC_DEPTH);
  localparam integer DESC_W = 40;
  localparam integer WV_W = PKD_MXE_COLS_MAX;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;
  input wire reg_cmt_seq;

  // Configuration and window geometry
  input wire cfg_fb_en;
  input wire cfg_primary;
  input wire cfg_ctl_wr;
  input wire [7:0] cfg_hyst_enter;
  input wire [7:0] cfg_hyst_exit;
  input wire [7:0] cfg_dist_lag;
  input wire [15:0] cfg_dist_lo0;
  input wire [15:0] cfg_dist_hi0;
  input wire [15:0] cfg_dist_lo1;
  input wire [15:0] cfg_dist_hi1;
  input wire [4:0] cfg_batch;
  input wire cfg_fill_above;
  input wire [4:0] geo_tail_seg;
  input wire [SLOT_W:0] geo_nseg;
  input wire [5:0] geo_step;
  input wire seq_src_geo;

  // Writer progress and window records
  input wire [IDX_W-1:0] seq_seg_done;
  input wire [IDX_W-1:0] seq_seg_real;
  input wire seq_wr_done;
  input wire seq_in_lost;
  input wire seq_in_hold;
  input wire seq_rec_valid;
  input wire [REC_W-1:0] seq_rec_data;
  input wire seq_rec_held;
  input wire seq_rec_void;
  input wire seq_rec_pwr_in;

  // Decision distance per finished window
  input wire dmap_dist_valid;
  input wire dmap_dist_bank;
  input wire [23:0] dmap_dist_sum;
  input wire [5:0] dmap_dist_cnt;

  // Weight banks
  input wire [1:0] spad_bank_valid;
  input wire [1:0] spad_load_req_bank;
  input wire [5:0] spad_net_layers;
  input wire [2*4*DESC_W-1:0] spad_net_desc;

  // Batches to the store and its tile fetch
  output wire seq_tb_push;
  output wire [4:0] seq_tb_wcnt;
  output wire [WV_W-1:0] seq_tb_bank;
  output wire [WV_W-1:0] seq_tb_ok;
  output wire seq_ps_valid;
  output wire [SLOT_W-1:0] seq_ps_slot;
  output wire [4:0] seq_ps_wcnt;
  output wire [1:0] seq_ps_idx;
  input wire seq_ps_take;
  input wire seq_pass_done;
  input wire [1:0] seq_pass_done_idx;
  output wire [IDX_W-1:0] seq_fetched;
  input wire seq_tile_armed;

  // Engine jobs and post-processing
  output wire seq_job_valid;
  output wire [PKD_JOB_W-1:0] seq_job;
  input wire mxe_job_ready;
  input wire mxe_act_rd_en;
  input wire pp_done_valid;
  input wire [PKD_JOB_W-1:0] pp_done_job;
  input wire [1:0] pp_obuf_busy;
  output wire seq_byp_valid;
  output wire [PKD_JOB_W-1:0] seq_byp_job;
  input wire pp_byp_ready;
  output wire [CNT_W-1:0] seq_tag_cnt;
  output wire [LANES-1:0] seq_tag_erase;
  output wire [PKD_TYPE_W*LANES-1:0] seq_tag_type;
  output wire [PKD_DESC_IDX_W*LANES-1:0] seq_tag_desc;
  output wire [LANES-1:0] seq_tag_bank;
  output wire [LANES-1:0] seq_tag_fstart;
  output wire [LANES-1:0] seq_tag_flast;
  input wire [CNT_W-1:0] pp_tag_pop;

  // Status and events
  output wire [1:0] seq_bank_used;
  output wire seq_fb_state;
  output wire seq_primary_now;
  output wire [31:0] seq_win_issued;
  output wire [PKD_EVT_W-1:0] seq_evt_erased;
  output wire [PKD_EVT_W-1:0] seq_evt_fb_window;
  output wire seq_evt_fb_entry;
  output wire seq_evt_mixed_fb;
  output wire seq_evt_fb_redirect;
  output wire seq_evt_no_bank;
  output wire seq_evt_swap_refused;
  output wire [REC_AW:0] seq_tag_entries;
  output wire [REC_AW:0] seq_metric_entries;
  output wire seq_sched_busy;

  // Bank choice and fallback
  // No window is assigned while the episode is tentative, which keeps the hysteresis, the counters
  // and everything after the assignment free of a frame that can still be abandoned.
  wire seq_win_avail;
  wire seq_win_open = seq_win_avail && !seq_in_hold;
  wire seq_as_ready;
  wire seq_as_valid;
  wire seq_as_bank;
  wire seq_as_ok;
  wire seq_as_prim;
  wire seq_as_take;
  wire [1:0] seq_head_use;
  // The metric queue overflow flag is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire seq_fb_ovf;
  // verilator lint_on UNUSEDSIGNAL

  pkd_seq_fb #(
      .REC_DEPTH(REC_DEPTH),
      .IDX_W    (IDX_W)
  ) u_fb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_clr             (seq_clr),
      .reg_cmt_seq         (reg_cmt_seq),
      .cfg_fb_en           (cfg_fb_en),
      .cfg_ctl_primary     (cfg_primary),
      .cfg_ctl_wr          (cfg_ctl_wr),
      .cfg_hyst_enter      (cfg_hyst_enter),
      .cfg_hyst_exit       (cfg_hyst_exit),
      .cfg_dist_lag        (cfg_dist_lag),
      .cfg_dist_lo0        (cfg_dist_lo0),
      .cfg_dist_hi0        (cfg_dist_hi0),
      .cfg_dist_lo1        (cfg_dist_lo1),
      .cfg_dist_hi1        (cfg_dist_hi1),
      .spad_bank_valid     (spad_bank_valid),
      .spad_load_req_bank  (spad_load_req_bank),
      .seq_rec_valid       (seq_rec_valid),
      .seq_rec_held        (seq_rec_held),
      .seq_rec_void        (seq_rec_void),
      .seq_rec_pwr_in      (seq_rec_pwr_in),
      .dmap_dist_valid     (seq_src_geo ? seq_as_take : dmap_dist_valid),
      .dmap_dist_bank      (dmap_dist_bank),
      .dmap_dist_sum       (dmap_dist_sum),
      .dmap_dist_cnt       (seq_src_geo ? 6'd0 : dmap_dist_cnt),
      .seq_win_avail       (seq_win_open),
      .seq_as_ready        (seq_as_ready),
      .seq_as_valid        (seq_as_valid),
      .seq_as_bank         (seq_as_bank),
      .seq_as_ok           (seq_as_ok),
      .seq_as_prim         (seq_as_prim),
      .seq_as_take         (seq_as_take),
      .seq_head_use        (seq_head_use),
      .seq_fb_state        (seq_fb_state),
      .seq_primary_now     (seq_primary_now),
      .seq_fb_ovf          (seq_fb_ovf),
      .seq_metric_entries  (seq_metric_entries),
      .seq_evt_fb_entry    (seq_evt_fb_entry),
      .seq_evt_fb_redirect (seq_evt_fb_redirect),
      .seq_evt_no_bank     (seq_evt_no_bank),
      .seq_evt_swap_refused(seq_evt_swap_refused)
  );

  // Batch former and batch queue
  wire seq_tb_ready;
  wire seq_queue_valid;
  wire [IDX_W-1:0] seq_queue_first_win;
  wire [4:0] seq_queue_win_count;
  wire [WV_W-1:0] seq_queue_bank;
  wire [WV_W-1:0] seq_queue_ok;
  wire seq_queue_net;
  wire seq_queue_mixed;
  wire seq_queue_nobank;
  wire seq_queue_pop;
  wire [1:0] seq_queue_use;
  wire seq_order_valid;
  wire seq_order_slot;
  wire seq_order_second;
  wire seq_order_pop;
  wire seq_batq_busy;

  pkd_seq_batq #(
      .COLS      (COLS),
      .BANK_WORDS(BANK_WORDS),
      .IDX_W     (IDX_W)
  ) u_batq (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_clr            (seq_clr),
      .geo_tail_seg       (geo_tail_seg),
      .geo_nseg           (geo_nseg),
      .cfg_batch          (cfg_batch),
      .cfg_fill_above     (cfg_fill_above),
      .seq_seg_done       (seq_seg_done),
      .seq_seg_real       (seq_seg_real),
      .seq_wr_done        (seq_wr_done),
      .seq_win_avail      (seq_win_avail),
      .seq_as_ready       (seq_as_ready),
      .seq_as_valid       (seq_as_valid),
      .seq_as_bank        (seq_as_bank),
      .seq_as_ok          (seq_as_ok),
      .seq_as_prim        (seq_as_prim),
      .seq_head_use       (seq_head_use),
      .seq_tb_ready       (seq_tb_ready),
      .seq_tb_push        (seq_tb_push),
      .seq_tb_wcnt        (seq_tb_wcnt),
      .seq_tb_bank        (seq_tb_bank),
      .seq_tb_ok          (seq_tb_ok),
      .seq_ps_valid       (seq_ps_valid),
      .seq_ps_slot        (seq_ps_slot),
      .seq_ps_wcnt        (seq_ps_wcnt),
      .seq_ps_idx         (seq_ps_idx),
      .seq_ps_take        (seq_ps_take),
      .seq_pass_done      (seq_pass_done),
      .seq_pass_done_idx  (seq_pass_done_idx),
      .seq_fetched        (seq_fetched),
      .seq_queue_valid    (seq_queue_valid),
      .seq_queue_first_win(seq_queue_first_win),
      .seq_queue_win_count(seq_queue_win_count),
      .seq_queue_bank     (seq_queue_bank),
      .seq_queue_ok       (seq_queue_ok),
      .seq_queue_net      (seq_queue_net),
      .seq_queue_mixed    (seq_queue_mixed),
      .seq_queue_nobank   (seq_queue_nobank),
      .seq_queue_pop      (seq_queue_pop),
      .seq_queue_use      (seq_queue_use),
      .seq_order_valid    (seq_order_valid),
      .seq_order_slot     (seq_order_slot),
      .seq_order_second   (seq_order_second),
      .seq_order_pop      (seq_order_pop),
      .seq_evt_fb_window  (seq_evt_fb_window),
      .seq_evt_mixed_fb   (seq_evt_mixed_fb),
      .seq_batq_busy      (seq_batq_busy)
  );

  // Batch slots and job issue
  wire seq_kill_en;
  wire [IDX_W-1:0] seq_kill_from;
  wire seq_issue_busy;

  pkd_seq_issue #(
      .IDX_W(IDX_W)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_clr            (seq_clr),
      .geo_step           (geo_step),
      .spad_net_layers    (spad_net_layers),
      .spad_net_desc      (spad_net_desc),
      .seq_in_lost        (seq_in_lost),
      .seq_queue_valid    (seq_queue_valid),
      .seq_queue_first_win(seq_queue_first_win),
      .seq_queue_win_count(seq_queue_win_count),
      .seq_queue_bank     (seq_queue_bank),
      .seq_queue_ok       (seq_queue_ok),
      .seq_queue_net      (seq_queue_net),
      .seq_queue_mixed    (seq_queue_mixed),
      .seq_queue_nobank   (seq_queue_nobank),
      .seq_queue_pop      (seq_queue_pop),
      .seq_queue_use      (seq_queue_use),
      .seq_order_valid    (seq_order_valid),
      .seq_order_slot     (seq_order_slot),
      .seq_order_second   (seq_order_second),
      .seq_order_pop      (seq_order_pop),
      .seq_tile_armed     (seq_tile_armed),
      .seq_job_valid      (seq_job_valid),
      .seq_job            (seq_job),
      .mxe_job_ready      (mxe_job_ready),
      .mxe_act_rd_en      (mxe_act_rd_en),
      .pp_done_valid      (pp_done_valid),
      .pp_done_job        (pp_done_job),
      .pp_obuf_busy       (pp_obuf_busy),
      .seq_byp_valid      (seq_byp_valid),
      .seq_byp_job        (seq_byp_job),
      .pp_byp_ready       (pp_byp_ready),
      .seq_kill_en        (seq_kill_en),
      .seq_kill_from      (seq_kill_from),
      .seq_bank_used      (seq_bank_used),
      .seq_win_issued     (seq_win_issued),
      .seq_issue_busy     (seq_issue_busy)
  );

  // Tag queue
  // The record queue overflow flag is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire seq_rec_ovf;
  // verilator lint_on UNUSEDSIGNAL
  wire seq_tag_busy;

  pkd_seq_tag #(
      .LANES    (LANES),
      .REC_DEPTH(REC_DEPTH),
      .IDX_W    (IDX_W)
  ) u_tag (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_clr        (seq_clr),
      .geo_step       (geo_step),
      .seq_rec_valid  (seq_rec_valid),
      .seq_rec_data   (seq_rec_data),
      .seq_tb_push    (seq_tb_push),
      .seq_tb_wcnt    (seq_tb_wcnt),
      .seq_tb_bank    (seq_tb_bank),
      .seq_tb_ok      (seq_tb_ok),
      .seq_tb_ready   (seq_tb_ready),
      .seq_kill_en    (seq_kill_en),
      .seq_kill_from  (seq_kill_from),
      .seq_tag_cnt    (seq_tag_cnt),
      .seq_tag_erase  (seq_tag_erase),
      .seq_tag_type   (seq_tag_type),
      .seq_tag_desc   (seq_tag_desc),
      .seq_tag_bank   (seq_tag_bank),
      .seq_tag_fstart (seq_tag_fstart),
      .seq_tag_flast  (seq_tag_flast),
      .pp_tag_pop     (pp_tag_pop),
      .seq_evt_erased (seq_evt_erased),
      .seq_rec_ovf    (seq_rec_ovf),
      .seq_rec_entries(seq_tag_entries),
      .seq_tag_busy   (seq_tag_busy)
  );

  assign seq_sched_busy = seq_batq_busy || seq_issue_busy || seq_tag_busy;

endmodule
