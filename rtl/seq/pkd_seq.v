// Inference sequencer

module pkd_seq (
    clk,
    rst_n,
    fsc_t2_cnt,
    fsc_t2_i,
    fsc_t2_q,
    fsc_t2_tag,
    fsc_t2_mid,
    fsc_t2_slip,
    fsc_t2_type,
    fsc_t2_pos,
    fsc_t2_desc,
    fsc_lock,
    fsc_tentative,
    fsc_desc_tab,
    reg_fsc_cfg,
    reg_seq_cfg,
    reg_seq_ctl,
    reg_seq_ctl_wr,
    reg_cmt_seq,
    seq_stat,
    seq_idle,
    seq_job_valid,
    seq_job,
    mxe_job_ready,
    mxe_act_rd_en,
    mxe_act_rd_hid,
    mxe_act_rd_slot,
    mxe_act_rd_buf,
    mxe_act_rd_row,
    seq_act_rd_data,
    pp_done_valid,
    pp_done_job,
    pp_obuf_busy,
    seq_tag_cnt,
    seq_tag_erase,
    seq_tag_type,
    seq_tag_desc,
    seq_tag_bank,
    seq_tag_fstart,
    seq_tag_flast,
    pp_tag_pop,
    seq_byp_valid,
    seq_byp_job,
    pp_byp_ready,
    pp_eq_valid,
    spad_eq_valid,
    dmap_dist_valid,
    dmap_dist_bank,
    dmap_dist_sum,
    dmap_dist_cnt,
    spad_bank_valid,
    spad_load_req_bank,
    spad_net_layers,
    spad_net_desc,
    seq_bank_free,
    seq_primary_now,
    seq_evt_overflow,
    seq_evt_erased,
    seq_evt_fb_window,
    seq_evt_fb_entry,
    seq_evt_mixed_fb,
    seq_evt_fb_redirect,
    seq_evt_no_bank,
    seq_evt_swap_refused,
    spad_cap_in_on,
    seq_cap_valid,
    seq_cap_data,
    seq_cap_last,
    seq_cap_void,
    seq_cap_zero,
    seq_cap_erased,
    seq_cap_bank,
    seq_cap_desc,
    seq_cap_fstart,
    spad_src_hold,
    spad_src_run,
    spad_src_valid,
    spad_src_data,
    spad_src_tag,
    spad_src_tail,
    spad_src_last,
    seq_src_ready,
    seq_src_free,
    seq_evt_src_err,
    seq_frame_untaken,
    seq_untaken_desc,
    seq_evt_frame_drop
);

  parameter integer LANES = 4;
  // The engine row count is carried for the top-level parameter set only
  // verilator lint_off UNUSEDPARAM
  parameter integer ROWS = 32;
  // verilator lint_on UNUSEDPARAM
  parameter integer COLS = 4 * LANES;
  // Window and segment number width, at least the ring slot width plus 2 (12 large, 10 small)
  parameter integer IDX_W = 16;
  // Runs of window records that each record queue holds
  parameter integer REC_DEPTH = (LANES > 1) ? 1024 : 256;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_seq_regs.vh"
  `include "pkd_fsc_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer BANK_WORDS = (LANES > 1) ? 256 : 64;
  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer REC_AW = $clog2(REC_DEPTH);
  localparam integer REC_W = 103;
  localparam integer DESC_W = 40;

  input wire clk;
  input wire rst_n;

  // Symbol-tagged T/2 stream
  input wire [CNT_W-1:0] fsc_t2_cnt;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_i;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_q;
  input wire [LANES-1:0] fsc_t2_tag;
  input wire [LANES-1:0] fsc_t2_mid;
  input wire [PKD_SLIP_W*LANES-1:0] fsc_t2_slip;
  input wire [PKD_TYPE_W*LANES-1:0] fsc_t2_type;
  input wire [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  input wire [PKD_DESC_IDX_W*LANES-1:0] fsc_t2_desc;
  input wire fsc_lock;
  input wire fsc_tentative;
  input wire [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;

  // Registers
  input wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_cfg;
  input wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_cfg;
  input wire [32*PKD_SEQ_CTL_WORDS-1:0] reg_seq_ctl;
  input wire [PKD_SEQ_CTL_WORDS-1:0] reg_seq_ctl_wr;
  input wire reg_cmt_seq;
  output reg [32*PKD_SEQ_STAT_WORDS-1:0] seq_stat;
  output reg seq_idle;

  // Engine jobs and window rows
  output wire seq_job_valid;
  output wire [PKD_JOB_W-1:0] seq_job;
  input wire mxe_job_ready;
  input wire mxe_act_rd_en;
  input wire mxe_act_rd_hid;
  input wire mxe_act_rd_slot;
  input wire mxe_act_rd_buf;
  input wire [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  output wire [16*COLS-1:0] seq_act_rd_data;

  // Post-processing
  input wire pp_done_valid;
  input wire [PKD_JOB_W-1:0] pp_done_job;
  input wire [1:0] pp_obuf_busy;
  output wire [CNT_W-1:0] seq_tag_cnt;
  output wire [LANES-1:0] seq_tag_erase;
  output wire [PKD_TYPE_W*LANES-1:0] seq_tag_type;
  output wire [PKD_DESC_IDX_W*LANES-1:0] seq_tag_desc;
  output wire [LANES-1:0] seq_tag_bank;
  output wire [LANES-1:0] seq_tag_fstart;
  output wire [LANES-1:0] seq_tag_flast;
  input wire [CNT_W-1:0] pp_tag_pop;
  output wire seq_byp_valid;
  output wire [PKD_JOB_W-1:0] seq_byp_job;
  input wire pp_byp_ready;

  // Output stream to the demapper
  input wire pp_eq_valid;
  input wire spad_eq_valid;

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
  output reg [1:0] seq_bank_free;
  output wire seq_primary_now;

  // Statistics events
  output reg [PKD_EVT_W-1:0] seq_evt_overflow;
  output wire [PKD_EVT_W-1:0] seq_evt_erased;
  output wire [PKD_EVT_W-1:0] seq_evt_fb_window;
  output wire seq_evt_fb_entry;
  output wire seq_evt_mixed_fb;
  output wire seq_evt_fb_redirect;
  output wire seq_evt_no_bank;
  output wire seq_evt_swap_refused;

  // Input-window capture
  input wire spad_cap_in_on;
  output wire seq_cap_valid;
  output wire [63:0] seq_cap_data;
  output wire seq_cap_last;
  output wire seq_cap_void;
  output wire seq_cap_zero;
  output wire seq_cap_erased;
  output wire seq_cap_bank;
  output wire [3:0] seq_cap_desc;
  output wire seq_cap_fstart;

  // Memory-sourced windows
  input wire spad_src_hold;
  input wire spad_src_run;
  input wire spad_src_valid;
  input wire [63:0] spad_src_data;
  input wire spad_src_tag;
  input wire spad_src_tail;
  input wire spad_src_last;
  output wire seq_src_ready;
  output wire seq_src_free;
  output wire [PKD_EVT_W-1:0] seq_evt_src_err;

  // Frames not taken, for the descriptor table
  output wire seq_frame_untaken;
  output wire [PKD_DESC_IDX_W-1:0] seq_untaken_desc;
  output wire seq_evt_frame_drop;

  // A memory-sourced run uses a lead of 0 and erases whole windows
  wire seq_src_geo;

  // Register fields
  wire [3:0] cfg_qshift = reg_seq_cfg[PKD_SEQ_QSHIFT_LSB+:PKD_SEQ_QSHIFT_W];
  wire [3:0] cfg_slip_erase = reg_seq_cfg[PKD_SEQ_SLIP_ERASE_LSB+:PKD_SEQ_SLIP_ERASE_W];
  wire [4:0] cfg_batch = reg_seq_cfg[PKD_SEQ_BATCH_LSB+:PKD_SEQ_BATCH_W];
  wire [7:0] cfg_reach = seq_src_geo ? 8'hFF : reg_seq_cfg[PKD_SEQ_ERASE_REACH_LSB+:PKD_SEQ_ERASE_REACH_W];
  wire [6:0] cfg_k1 = reg_seq_cfg[PKD_SEQ_K1_LSB+:PKD_SEQ_K1_W];
  wire [5:0] cfg_lead = seq_src_geo ? 6'd0 : reg_seq_cfg[PKD_SEQ_LEAD_LSB+:PKD_SEQ_LEAD_W];
  wire [5:0] cfg_step = reg_seq_cfg[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W];
  wire cfg_primary = reg_seq_ctl[PKD_SEQ_PRIMARY_LSB];
  wire cfg_fb_en = reg_seq_ctl[PKD_SEQ_FB_EN_LSB];
  wire [7:0] cfg_dist_lag = reg_seq_cfg[PKD_SEQ_DIST_LAG_LSB+:PKD_SEQ_DIST_LAG_W];
  wire [15:0] cfg_pwr_lo = reg_seq_cfg[PKD_SEQ_PWR_LO_LSB+:PKD_SEQ_PWR_LO_W];
  wire [15:0] cfg_pwr_hi = reg_seq_cfg[PKD_SEQ_PWR_HI_LSB+:PKD_SEQ_PWR_HI_W];
  wire [7:0] cfg_hyst_enter = reg_seq_cfg[PKD_SEQ_HYST_ENTER_LSB+:PKD_SEQ_HYST_ENTER_W];
  wire [7:0] cfg_hyst_exit = reg_seq_cfg[PKD_SEQ_HYST_EXIT_LSB+:PKD_SEQ_HYST_EXIT_W];
  wire [15:0] cfg_fill_mark = reg_seq_cfg[PKD_SEQ_FILL_MARK_LSB+:PKD_SEQ_FILL_MARK_W];
  wire [15:0] cfg_dist_lo0 = reg_seq_cfg[PKD_SEQ_DIST_LO0_LSB+:PKD_SEQ_DIST_LO0_W];
  wire [15:0] cfg_dist_hi0 = reg_seq_cfg[PKD_SEQ_DIST_HI0_LSB+:PKD_SEQ_DIST_HI0_W];
  wire [15:0] cfg_dist_lo1 = reg_seq_cfg[PKD_SEQ_DIST_LO1_LSB+:PKD_SEQ_DIST_LO1_W];
  wire [15:0] cfg_dist_hi1 = reg_seq_cfg[PKD_SEQ_DIST_HI1_LSB+:PKD_SEQ_DIST_HI1_W];
  wire [15:0] cfg_frame_len = reg_fsc_cfg[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W];
  wire [7:0] cfg_uw_len = reg_fsc_cfg[PKD_FSC_UW_LEN_LSB+:PKD_FSC_UW_LEN_W];
  wire [3:0] cfg_hdr_rep = reg_fsc_cfg[PKD_FSC_HDR_REP_LSB+:PKD_FSC_HDR_REP_W];
  wire [7:0] cfg_pilot_len = reg_fsc_cfg[PKD_FSC_PILOT_LEN_LSB+:PKD_FSC_PILOT_LEN_W];
  wire [15:0] cfg_pilot_spacing = reg_fsc_cfg[PKD_FSC_PILOT_SPACING_LSB+:PKD_FSC_PILOT_SPACING_W];

  // Window geometry
  wire [4:0] geo_segw_g1;
  wire [4:0] geo_k4_g1;
  wire [6:0] geo_k1_g1;
  wire [5:0] geo_step_g1;
  wire [8:0] geo_sel_g1;
  wire [3:0] geo_reach_log;
  wire [7:0] geo_reach_ofs;
  wire [7:0] geo_hdr_g1;
  wire [22:0] geo_pwr_lo;
  wire [22:0] geo_pwr_hi;
  wire [4:0] geo_lead_seg;
  wire [4:0] geo_tail_seg;
  wire [4:0] geo_lead_off;
  wire [SLOT_W:0] geo_nseg;
  wire [5:0] geo_rec_ofs;
  wire [5:0] geo_span_age;

  pkd_seq_geo #(
      .BANK_WORDS(BANK_WORDS)
  ) u_geo (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_k1       (cfg_k1),
      .cfg_lead     (cfg_lead),
      .cfg_step     (cfg_step),
      .cfg_reach    (cfg_reach[6:0]),
      .cfg_hdr_rep  (cfg_hdr_rep),
      .cfg_pwr_lo   (cfg_pwr_lo),
      .cfg_pwr_hi   (cfg_pwr_hi),
      .geo_segw_g1  (geo_segw_g1),
      .geo_k4_g1    (geo_k4_g1),
      .geo_k1_g1    (geo_k1_g1),
      .geo_step_g1  (geo_step_g1),
      .geo_sel_g1   (geo_sel_g1),
      .geo_reach_log(geo_reach_log),
      .geo_reach_ofs(geo_reach_ofs),
      .geo_hdr_g1   (geo_hdr_g1),
      .geo_pwr_lo   (geo_pwr_lo),
      .geo_pwr_hi   (geo_pwr_hi),
      .geo_lead_seg (geo_lead_seg),
      .geo_tail_seg (geo_tail_seg),
      .geo_lead_off (geo_lead_off),
      .geo_nseg     (geo_nseg),
      .geo_rec_ofs  (geo_rec_ofs),
      .geo_span_age (geo_span_age)
  );


  // Sequencer restart and clear
  // An abandoned tentative episode is cleared as a restart is, without waiting for its end.
  wire seq_in_lost;
  wire seq_in_hold;
  wire seq_in_abort;
  wire seq_wr_busy;
  wire seq_era_busy;
  wire seq_sched_busy;
  wire seq_tile_busy;
  wire seq_wr_done;
  wire seq_mx_end;
  wire seq_mx_busy;
  wire seq_src_clr;
  reg [1:0] seq_settle;
  reg seq_clr;
  reg seq_clr_own;
  wire seq_core_busy = seq_wr_busy || seq_era_busy || seq_sched_busy || seq_tile_busy;
  wire seq_restart = seq_mx_end && seq_wr_done && !seq_core_busy && !seq_clr;
  wire seq_start_ok = !seq_core_busy && (seq_settle == 2'd0) && !seq_clr && !reg_cmt_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_settle <= 2'd3;
      seq_clr <= 1'b0;
      seq_clr_own <= 1'b0;
    end else begin
      if (reg_cmt_seq) begin
        seq_settle <= 2'd3;
      end else if (seq_settle != 2'd0) begin
        seq_settle <= seq_settle - 2'd1;
      end
      seq_clr <= (seq_settle == 2'd1) || seq_restart || seq_src_clr || seq_in_abort;
      seq_clr_own <= seq_restart || seq_src_clr || seq_in_abort;
    end
  end

  // Input path, from the T/2 stream to the store and the window records
  wire [IDX_W-1:0] seq_fetched;
  wire seq_wr_en;
  wire [1:0] seq_wr_bank;
  wire [BANK_AW-1:0] seq_wr_addr;
  wire [63:0] seq_wr_data;
  wire [IDX_W-1:0] seq_seg_done;
  wire [IDX_W-1:0] seq_seg_real;
  wire [IDX_W-1:0] seq_ring_fill;
  wire seq_evt_drop;
  wire seq_rec_valid;
  wire [REC_W-1:0] seq_rec_data;
  wire seq_rec_held;
  wire seq_rec_void;
  wire seq_rec_pwr_in;
  wire [REC_AW:0] seq_tag_entries;
  wire [REC_AW:0] seq_metric_entries;

  // Count a frame out when post-processing takes its last tag entry
  reg seq_frame_out;
  integer out_lane;

  always @(*) begin
    seq_frame_out = 1'b0;
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
      if ((out_lane < pp_tag_pop) && seq_tag_flast[out_lane]) begin
        seq_frame_out = 1'b1;
      end
    end
  end

  pkd_seq_front #(
      .LANES     (LANES),
      .BANK_WORDS(BANK_WORDS),
      .IDX_W     (IDX_W),
      .COLS      (COLS),
      .REC_DEPTH (REC_DEPTH)
  ) u_front (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_clr           (seq_clr),
      .seq_start_ok      (seq_start_ok),
      .seq_restart       (seq_restart),
      .reg_cmt_seq       (reg_cmt_seq),
      .fsc_t2_cnt        (fsc_t2_cnt),
      .fsc_t2_i          (fsc_t2_i),
      .fsc_t2_q          (fsc_t2_q),
      .fsc_t2_tag        (fsc_t2_tag),
      .fsc_t2_mid        (fsc_t2_mid),
      .fsc_t2_slip       (fsc_t2_slip),
      .fsc_t2_type       (fsc_t2_type),
      .fsc_t2_pos        (fsc_t2_pos),
      .fsc_t2_desc       (fsc_t2_desc),
      .fsc_lock          (fsc_lock),
      .fsc_tentative     (fsc_tentative),
      .cfg_qshift        (cfg_qshift),
      .cfg_slip_erase    (cfg_slip_erase),
      .cfg_reach_all     (cfg_reach[7]),
      .cfg_frame_len     (cfg_frame_len),
      .cfg_uw_len        (cfg_uw_len),
      .cfg_pilot_len     (cfg_pilot_len),
      .cfg_pilot_spacing (cfg_pilot_spacing),
      .geo_hdr           (geo_hdr_g1),
      .geo_segw          (geo_segw_g1),
      .geo_nseg          (geo_nseg),
      .geo_lead_seg      (geo_lead_seg),
      .geo_k4            (geo_k4_g1),
      .geo_k1            (geo_k1_g1),
      .geo_pwr_lo        (geo_pwr_lo),
      .geo_pwr_hi        (geo_pwr_hi),
      .geo_rec_ofs       (geo_rec_ofs),
      .geo_span_age      (geo_span_age),
      .geo_sel_shift     (geo_sel_g1),
      .geo_reach_log     (geo_reach_log),
      .geo_reach_ofs     (geo_reach_ofs),
      .seq_fetched       (seq_fetched),
      .spad_src_hold     (spad_src_hold),
      .spad_src_run      (spad_src_run),
      .spad_src_valid    (spad_src_valid),
      .spad_src_data     (spad_src_data),
      .spad_src_tag      (spad_src_tag),
      .spad_src_tail     (spad_src_tail),
      .spad_src_last     (spad_src_last),
      .seq_src_ready     (seq_src_ready),
      .seq_src_free      (seq_src_free),
      .seq_src_geo       (seq_src_geo),
      .seq_src_clr       (seq_src_clr),
      .seq_evt_src_err   (seq_evt_src_err),
      .seq_mx_end        (seq_mx_end),
      .seq_mx_busy       (seq_mx_busy),
      .seq_in_lost       (seq_in_lost),
      .seq_in_hold       (seq_in_hold),
      .seq_in_abort      (seq_in_abort),
      .seq_frame_untaken (seq_frame_untaken),
      .seq_untaken_desc  (seq_untaken_desc),
      .seq_wr_en         (seq_wr_en),
      .seq_wr_bank       (seq_wr_bank),
      .seq_wr_addr       (seq_wr_addr),
      .seq_wr_data       (seq_wr_data),
      .seq_seg_done      (seq_seg_done),
      .seq_seg_real      (seq_seg_real),
      .seq_wr_done       (seq_wr_done),
      .seq_wr_busy       (seq_wr_busy),
      .seq_ring_fill     (seq_ring_fill),
      .seq_evt_drop      (seq_evt_drop),
      .seq_rec_valid     (seq_rec_valid),
      .seq_rec_data      (seq_rec_data),
      .seq_rec_held      (seq_rec_held),
      .seq_rec_void      (seq_rec_void),
      .seq_rec_pwr_in    (seq_rec_pwr_in),
      .seq_era_busy      (seq_era_busy),
      .seq_frame_out     (seq_frame_out),
      .seq_tag_entries   (seq_tag_entries),
      .seq_metric_entries(seq_metric_entries),
      .seq_evt_frame_drop(seq_evt_frame_drop)
  );

  // Bank choice, batches, jobs and tags
  reg seq_fill_above;
  wire seq_tb_push;
  wire [4:0] seq_tb_wcnt;
  wire [15:0] seq_tb_bank;
  wire [15:0] seq_tb_ok;
  wire seq_ps_valid;
  wire [SLOT_W-1:0] seq_ps_slot;
  wire [4:0] seq_ps_wcnt;
  wire [1:0] seq_ps_idx;
  wire seq_ps_take;
  wire seq_pass_done;
  wire [1:0] seq_pass_done_idx;
  wire seq_tile_armed;
  wire [1:0] seq_bank_used;
  wire seq_fb_state;
  wire [31:0] seq_win_issued;

  pkd_seq_sched #(
      .LANES     (LANES),
      .COLS      (COLS),
      .BANK_WORDS(BANK_WORDS),
      .REC_DEPTH (REC_DEPTH),
      .IDX_W     (IDX_W)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_clr             (seq_clr),
      .reg_cmt_seq         (reg_cmt_seq),
      .cfg_fb_en           (cfg_fb_en),
      .cfg_primary         (cfg_primary),
      .cfg_ctl_wr          (reg_seq_ctl_wr[0]),
      .cfg_hyst_enter      (cfg_hyst_enter),
      .cfg_hyst_exit       (cfg_hyst_exit),
      .cfg_dist_lag        (cfg_dist_lag),
      .cfg_dist_lo0        (cfg_dist_lo0),
      .cfg_dist_hi0        (cfg_dist_hi0),
      .cfg_dist_lo1        (cfg_dist_lo1),
      .cfg_dist_hi1        (cfg_dist_hi1),
      .cfg_batch           (cfg_batch),
      .cfg_fill_above      (seq_fill_above),
      .geo_tail_seg        (geo_tail_seg),
      .geo_nseg            (geo_nseg),
      .geo_step            (geo_step_g1),
      .seq_src_geo         (seq_src_geo),
      .seq_seg_done        (seq_seg_done),
      .seq_seg_real        (seq_seg_real),
      .seq_wr_done         (seq_wr_done),
      .seq_in_lost         (seq_in_lost),
      .seq_in_hold         (seq_in_hold),
      .seq_rec_valid       (seq_rec_valid),
      .seq_rec_data        (seq_rec_data),
      .seq_rec_held        (seq_rec_held),
      .seq_rec_void        (seq_rec_void),
      .seq_rec_pwr_in      (seq_rec_pwr_in),
      .dmap_dist_valid     (dmap_dist_valid),
      .dmap_dist_bank      (dmap_dist_bank),
      .dmap_dist_sum       (dmap_dist_sum),
      .dmap_dist_cnt       (dmap_dist_cnt),
      .spad_bank_valid     (spad_bank_valid),
      .spad_load_req_bank  (spad_load_req_bank),
      .spad_net_layers     (spad_net_layers),
      .spad_net_desc       (spad_net_desc),
      .seq_tb_push         (seq_tb_push),
      .seq_tb_wcnt         (seq_tb_wcnt),
      .seq_tb_bank         (seq_tb_bank),
      .seq_tb_ok           (seq_tb_ok),
      .seq_ps_valid        (seq_ps_valid),
      .seq_ps_slot         (seq_ps_slot),
      .seq_ps_wcnt         (seq_ps_wcnt),
      .seq_ps_idx          (seq_ps_idx),
      .seq_ps_take         (seq_ps_take),
      .seq_pass_done       (seq_pass_done),
      .seq_pass_done_idx   (seq_pass_done_idx),
      .seq_fetched         (seq_fetched),
      .seq_tile_armed      (seq_tile_armed),
      .seq_job_valid       (seq_job_valid),
      .seq_job             (seq_job),
      .mxe_job_ready       (mxe_job_ready),
      .mxe_act_rd_en       (mxe_act_rd_en),
      .pp_done_valid       (pp_done_valid),
      .pp_done_job         (pp_done_job),
      .pp_obuf_busy        (pp_obuf_busy),
      .seq_byp_valid       (seq_byp_valid),
      .seq_byp_job         (seq_byp_job),
      .pp_byp_ready        (pp_byp_ready),
      .seq_tag_cnt         (seq_tag_cnt),
      .seq_tag_erase       (seq_tag_erase),
      .seq_tag_type        (seq_tag_type),
      .seq_tag_desc        (seq_tag_desc),
      .seq_tag_bank        (seq_tag_bank),
      .seq_tag_fstart      (seq_tag_fstart),
      .seq_tag_flast       (seq_tag_flast),
      .pp_tag_pop          (pp_tag_pop),
      .seq_bank_used       (seq_bank_used),
      .seq_fb_state        (seq_fb_state),
      .seq_primary_now     (seq_primary_now),
      .seq_win_issued      (seq_win_issued),
      .seq_evt_erased      (seq_evt_erased),
      .seq_evt_fb_window   (seq_evt_fb_window),
      .seq_evt_fb_entry    (seq_evt_fb_entry),
      .seq_evt_mixed_fb    (seq_evt_mixed_fb),
      .seq_evt_fb_redirect (seq_evt_fb_redirect),
      .seq_evt_no_bank     (seq_evt_no_bank),
      .seq_evt_swap_refused(seq_evt_swap_refused),
      .seq_tag_entries     (seq_tag_entries),
      .seq_metric_entries  (seq_metric_entries),
      .seq_sched_busy      (seq_sched_busy)
  );

  // Window store, tile fetch and capture reader
  pkd_seq_store #(
      .COLS      (COLS),
      .BANK_WORDS(BANK_WORDS),
      .REC_DEPTH (REC_DEPTH),
      .IDX_W     (IDX_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .seq_clr(seq_clr),
      .geo_segw(geo_segw_g1),
      .geo_nseg(geo_nseg),
      .geo_k4(geo_k4_g1),
      .geo_lead_seg(geo_lead_seg),
      .geo_lead_off(geo_lead_off),
      .seq_wr_en(seq_wr_en),
      .seq_wr_bank(seq_wr_bank),
      .seq_wr_addr(seq_wr_addr),
      .seq_wr_data(seq_wr_data),
      .seq_ps_valid(seq_ps_valid),
      .seq_ps_slot(seq_ps_slot),
      .seq_ps_wcnt(seq_ps_wcnt),
      .seq_ps_idx(seq_ps_idx),
      .seq_ps_take(seq_ps_take),
      .seq_tile_armed(seq_tile_armed),
      .seq_pass_done(seq_pass_done),
      .seq_pass_done_idx(seq_pass_done_idx),
      .mxe_act_rd_en(mxe_act_rd_en),
      .mxe_act_rd_hid(mxe_act_rd_hid),
      .mxe_act_rd_row(mxe_act_rd_row),
      .seq_act_rd_data(seq_act_rd_data),
      .seq_tile_busy(seq_tile_busy),
      .spad_cap_in_on(spad_cap_in_on),
      .seq_rec_valid(seq_rec_valid),
      .seq_rec_fs(seq_rec_data[101]),
      .seq_rec_desc(seq_rec_data[100:97]),
      .seq_rec_bad(seq_rec_data[96]),
      .seq_rec_held(seq_rec_held),
      .seq_tb_push(seq_tb_push),
      .seq_tb_wcnt(seq_tb_wcnt),
      .seq_tb_bank(seq_tb_bank),
      .seq_tb_ok(seq_tb_ok),
      .seq_seg_done(seq_seg_done),
      .seq_cap_valid(seq_cap_valid),
      .seq_cap_data(seq_cap_data),
      .seq_cap_last(seq_cap_last),
      .seq_cap_void(seq_cap_void),
      .seq_cap_zero(seq_cap_zero),
      .seq_cap_erased(seq_cap_erased),
      .seq_cap_bank(seq_cap_bank),
      .seq_cap_desc(seq_cap_desc),
      .seq_cap_fstart(seq_cap_fstart)
  );

  // Beats still on their way from the output buffer to the demapper
  // A beat fetched in the clock in which its tags leave the tag queue reaches pp_eq_valid only two
  // clocks later, so the fetch is remembered for one clock to cover the output-buffer read.
  reg  seq_out_fetch;
  wire seq_out_busy = seq_out_fetch || pp_eq_valid || spad_eq_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_out_fetch <= 1'b0;
    end else begin
      seq_out_fetch <= (pp_tag_pop != {CNT_W{1'b0}});
    end
  end

  // Status, idle and events
  // Idle waits for the clear that ends an episode or a run, but not for the settle clear of reset or
  // a SEQ commit, which empties nothing, so that the flag stays high through it.
  reg [IDX_W+6:0] seq_fill_smp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_idle <= 1'b0;
      seq_stat <= {32 * PKD_SEQ_STAT_WORDS{1'b0}};
      seq_bank_free <= 2'b00;
      seq_evt_overflow <= {PKD_EVT_W{1'b0}};
      seq_fill_smp <= {(IDX_W + 7) {1'b0}};
      seq_fill_above <= 1'b0;
    end else begin
      seq_fill_above <= (seq_stat[PKD_SEQ_FILL_LSB+:PKD_SEQ_FILL_W] > cfg_fill_mark);
      seq_idle <= !seq_mx_busy && !seq_core_busy && !seq_out_busy && !seq_in_abort &&
          !seq_src_clr && !seq_clr_own;
      seq_bank_free <= ~seq_bank_used;
      seq_evt_overflow <= {{(PKD_EVT_W - 1) {1'b0}}, seq_evt_drop};
      seq_fill_smp <= {{5'd0, seq_ring_fill} * {{IDX_W{1'b0}}, geo_segw_g1}, 2'b00};
      seq_stat[PKD_SEQ_IDLE_LSB] <= seq_idle;
      seq_stat[PKD_SEQ_FALLBACK_LSB] <= seq_fb_state;
      seq_stat[PKD_SEQ_PRIMARY_NOW_LSB] <= seq_primary_now;
      seq_stat[PKD_SEQ_LOAD_HOLD_LSB+:PKD_SEQ_LOAD_HOLD_W] <= spad_load_req_bank;
      seq_stat[PKD_SEQ_FILL_LSB+:PKD_SEQ_FILL_W] <= (|seq_fill_smp[IDX_W+6:16]) ? 16'hFFFF :
          seq_fill_smp[15:0];
      seq_stat[PKD_SEQ_WINDOWS_LSB+:PKD_SEQ_WINDOWS_W] <= seq_win_issued;
    end
  end

  // Capture and memory-sourced windows use these inputs in a later release
  // verilator lint_off UNUSEDSIGNAL
  wire seq_unused = ^{fsc_desc_tab, reg_seq_ctl_wr, mxe_act_rd_slot, mxe_act_rd_buf, reg_seq_cfg,
                      reg_seq_ctl, reg_fsc_cfg};
  // verilator lint_on UNUSEDSIGNAL

endmodule
