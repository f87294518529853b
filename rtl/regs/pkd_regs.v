// Register block and statistics

module pkd_regs #(
    parameter integer LANES = 4,
    parameter integer ROWS  = 32,
    parameter integer COLS  = 4 * LANES,
    parameter integer CNT_W = 32
) (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    reg_fe_cfg,
    reg_fe_ctl,
    reg_fe_ctl_wr,
    fe_stat,
    reg_dec_cfg,
    reg_dec_ctl,
    reg_dec_ctl_wr,
    dec_stat,
    reg_mf_cfg,
    reg_mf_ctl,
    reg_mf_ctl_wr,
    mf_stat,
    reg_str_cfg,
    reg_str_ctl,
    reg_str_ctl_wr,
    str_stat,
    reg_fsc_cfg,
    reg_fsc_ctl,
    reg_fsc_ctl_wr,
    fsc_stat,
    reg_seq_cfg,
    reg_seq_ctl,
    reg_seq_ctl_wr,
    seq_stat,
    reg_spad_cfg,
    reg_spad_ctl,
    reg_spad_ctl_wr,
    spad_stat,
    reg_dmap_cfg_p0,
    reg_dmap_cfg_p1,
    reg_frame_page,
    reg_dmap_ctl,
    reg_dmap_ctl_wr,
    dmap_stat,
    reg_cmt_front,
    reg_cmt_frame,
    reg_cmt_seq,
    mf_blk,
    fsc_frame_safe,
    seq_idle,
    fsc_frame_start,
    fsc_frame_page,
    dmap_frame_done,
    dmap_frame_page,
    fsc_frame_untaken,
    fsc_untaken_page,
    fe_evt_clip,
    fe_evt_impulse,
    fe_evt_dropout,
    fe_evt_relearn,
    fe_input_idle,
    str_evt_skip,
    str_evt_insert,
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
    str_lock,
    fsc_lock,
    spad_bank_valid,
    spad_load_busy
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"
  `include "pkd_fe_regs.vh"
  `include "pkd_dec_regs.vh"
  `include "pkd_mf_regs.vh"
  `include "pkd_str_regs.vh"
  `include "pkd_fsc_regs.vh"
  `include "pkd_seq_regs.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_dmap_regs.vh"
  // verilator lint_on UNUSEDPARAM

  // Port sizes, a unit without control or status words keeps one word
  localparam integer FE_CTL_N = (PKD_FE_CTL_WORDS > 0) ? PKD_FE_CTL_WORDS : 1;
  localparam integer FE_STAT_N = (PKD_FE_STAT_WORDS > 0) ? PKD_FE_STAT_WORDS : 1;
  localparam integer DEC_CTL_N = (PKD_DEC_CTL_WORDS > 0) ? PKD_DEC_CTL_WORDS : 1;
  localparam integer DEC_STAT_N = (PKD_DEC_STAT_WORDS > 0) ? PKD_DEC_STAT_WORDS : 1;
  localparam integer MF_CTL_N = (PKD_MF_CTL_WORDS > 0) ? PKD_MF_CTL_WORDS : 1;
  localparam integer MF_STAT_N = (PKD_MF_STAT_WORDS > 0) ? PKD_MF_STAT_WORDS : 1;
  localparam integer STR_CTL_N = (PKD_STR_CTL_WORDS > 0) ? PKD_STR_CTL_WORDS : 1;
  localparam integer STR_STAT_N = (PKD_STR_STAT_WORDS > 0) ? PKD_STR_STAT_WORDS : 1;
  localparam integer FSC_CTL_N = (PKD_FSC_CTL_WORDS > 0) ? PKD_FSC_CTL_WORDS : 1;
  localparam integer FSC_STAT_N = (PKD_FSC_STAT_WORDS > 0) ? PKD_FSC_STAT_WORDS : 1;
  localparam integer SEQ_CTL_N = (PKD_SEQ_CTL_WORDS > 0) ? PKD_SEQ_CTL_WORDS : 1;
  localparam integer SEQ_STAT_N = (PKD_SEQ_STAT_WORDS > 0) ? PKD_SEQ_STAT_WORDS : 1;
  localparam integer SPAD_CTL_N = (PKD_SPAD_CTL_WORDS > 0) ? PKD_SPAD_CTL_WORDS : 1;
  localparam integer SPAD_STAT_N = (PKD_SPAD_STAT_WORDS > 0) ? PKD_SPAD_STAT_WORDS : 1;
  localparam integer DMAP_CTL_N = (PKD_DMAP_CTL_WORDS > 0) ? PKD_DMAP_CTL_WORDS : 1;
  localparam integer DMAP_STAT_N = (PKD_DMAP_STAT_WORDS > 0) ? PKD_DMAP_STAT_WORDS : 1;

  // Clock and reset
  input wire clk;
  input wire rst_n;

  // AXI4-Lite subordinate
  input wire [PKD_REG_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [PKD_REG_DATA_W-1:0] s_axil_wdata;
  input wire [PKD_REG_DATA_W/8-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [PKD_REG_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [PKD_REG_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  // fe block
  output wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_cfg;
  output wire [32*FE_CTL_N-1:0] reg_fe_ctl;
  output wire [FE_CTL_N-1:0] reg_fe_ctl_wr;
  input wire [32*FE_STAT_N-1:0] fe_stat;

  // dec block
  output wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_cfg;
  output wire [32*DEC_CTL_N-1:0] reg_dec_ctl;
  output wire [DEC_CTL_N-1:0] reg_dec_ctl_wr;
  input wire [32*DEC_STAT_N-1:0] dec_stat;

  // mf block
  output wire [32*PKD_MF_CFG_WORDS-1:0] reg_mf_cfg;
  output wire [32*MF_CTL_N-1:0] reg_mf_ctl;
  output wire [MF_CTL_N-1:0] reg_mf_ctl_wr;
  input wire [32*MF_STAT_N-1:0] mf_stat;

  // str block
  output wire [32*PKD_STR_CFG_WORDS-1:0] reg_str_cfg;
  output wire [32*STR_CTL_N-1:0] reg_str_ctl;
  output wire [STR_CTL_N-1:0] reg_str_ctl_wr;
  input wire [32*STR_STAT_N-1:0] str_stat;

  // fsc block
  output wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_cfg;
  output wire [32*FSC_CTL_N-1:0] reg_fsc_ctl;
  output wire [FSC_CTL_N-1:0] reg_fsc_ctl_wr;
  input wire [32*FSC_STAT_N-1:0] fsc_stat;

  // seq block
  output wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_cfg;
  output wire [32*SEQ_CTL_N-1:0] reg_seq_ctl;
  output wire [SEQ_CTL_N-1:0] reg_seq_ctl_wr;
  input wire [32*SEQ_STAT_N-1:0] seq_stat;

  // spad block
  output wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg;
  output wire [32*SPAD_CTL_N-1:0] reg_spad_ctl;
  output wire [SPAD_CTL_N-1:0] reg_spad_ctl_wr;
  input wire [32*SPAD_STAT_N-1:0] spad_stat;

  // dmap block
  output wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p0;
  output wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p1;
  output wire reg_frame_page;
  output wire [32*DMAP_CTL_N-1:0] reg_dmap_ctl;
  output wire [DMAP_CTL_N-1:0] reg_dmap_ctl_wr;
  input wire [32*DMAP_STAT_N-1:0] dmap_stat;

  // Commit pulses and safe points
  output wire reg_cmt_front;
  output wire reg_cmt_frame;
  output wire reg_cmt_seq;
  input wire mf_blk;
  input wire fsc_frame_safe;
  input wire seq_idle;
  input wire fsc_frame_start;
  input wire fsc_frame_page;
  input wire dmap_frame_done;
  input wire dmap_frame_page;
  input wire fsc_frame_untaken;
  input wire fsc_untaken_page;

  // Front-end events and input idle
  input wire [PKD_EVT_W-1:0] fe_evt_clip;
  input wire [PKD_EVT_W-1:0] fe_evt_impulse;
  input wire [PKD_EVT_W-1:0] fe_evt_dropout;
  input wire [PKD_EVT_W-1:0] fe_evt_relearn;
  input wire fe_input_idle;

  // Timing recovery events
  input wire [PKD_EVT_W-1:0] str_evt_skip;
  input wire [PKD_EVT_W-1:0] str_evt_insert;

  // Frame sync events
  input wire [PKD_EVT_W-1:0] fsc_evt_lock;
  input wire [PKD_EVT_W-1:0] fsc_evt_unlock;
  input wire [PKD_EVT_W-1:0] fsc_evt_cycle_slip;
  input wire [PKD_EVT_W-1:0] fsc_evt_unconfirmed;
  input wire [PKD_EVT_W-1:0] fsc_evt_frame_drop;
  input wire [PKD_EVT_W-1:0] fsc_evt_seg_erase;

  // Sequencer events
  input wire [PKD_EVT_W-1:0] seq_evt_fb_window;
  input wire seq_evt_fb_entry;
  input wire seq_evt_mixed_fb;
  input wire seq_evt_fb_redirect;
  input wire seq_evt_no_bank;
  input wire seq_evt_swap_refused;
  input wire [PKD_EVT_W-1:0] seq_evt_overflow;
  input wire [PKD_EVT_W-1:0] seq_evt_src_err;
  input wire seq_evt_frame_drop;

  // Scratchpad events and interrupts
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

  // Demapper events
  input wire [PKD_EVT_W-1:0] dmap_evt_erased;
  input wire [PKD_EVT_W-1:0] dmap_evt_frames;

  // Levels
  input wire str_lock;
  input wire fsc_lock;
  input wire [1:0] spad_bank_valid;
  input wire spad_load_busy;

  localparam integer BLOCKS = 10;
  localparam integer RULES = PKD_ERR_RULES;
  localparam integer GLOBAL = {25'd0, PKD_BLK_GLOBAL};
  localparam integer UNIT_FIRST = {25'd0, PKD_BLK_FE};
  localparam integer UNIT_LAST = {25'd0, PKD_BLK_DMAP};
  localparam integer COUNTERS = {25'd0, PKD_BLK_CNT};

  // Issued transfers
  wire        reg_wr_issue;
  wire [15:0] reg_wr_addr;
  wire [31:0] reg_wr_data;
  wire [ 3:0] reg_wr_strb;
  wire        reg_rd_issue;
  wire [15:0] reg_rd_addr;
  wire        reg_wr_done;
  wire [ 1:0] reg_wr_resp;
  wire        reg_rd_done;
  wire [31:0] reg_rd_data;
  wire [ 1:0] reg_rd_resp;

  pkd_regs_axi u_axi (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .reg_wr_issue  (reg_wr_issue),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_rd_issue  (reg_rd_issue),
      .reg_rd_addr   (reg_rd_addr),
      .reg_wr_done   (reg_wr_done),
      .reg_wr_resp   (reg_wr_resp),
      .reg_rd_done   (reg_rd_done),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_resp   (reg_rd_resp)
  );
  // Decode, per-block copies and read join
  wire [BLOCKS-1:0] reg_wr_en_s2;
  wire [7*BLOCKS-1:0] reg_wr_word_s2;
  wire [32*BLOCKS-1:0] reg_wr_data_s2;
  wire [4*BLOCKS-1:0] reg_wr_strb_s2;
  wire [BLOCKS-1:0] reg_rd_en_s2;
  wire [7*BLOCKS-1:0] reg_rd_word_s2;
  wire [32*BLOCKS-1:0] reg_block_rd_data;
  wire [2:0] cmt_hold;
  wire [2:0] cmt_req;
  wire [2:0] cmt_err_clr;

  pkd_regs_decode #(
      .BLOCKS(BLOCKS)
  ) u_decode (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_wr_issue     (reg_wr_issue),
      .reg_wr_addr      (reg_wr_addr),
      .reg_wr_data      (reg_wr_data),
      .reg_wr_strb      (reg_wr_strb),
      .reg_rd_issue     (reg_rd_issue),
      .reg_rd_addr      (reg_rd_addr),
      .reg_locked       (cmt_hold | cmt_req),
      .reg_wr_en_s2     (reg_wr_en_s2),
      .reg_wr_word_s2   (reg_wr_word_s2),
      .reg_wr_data_s2   (reg_wr_data_s2),
      .reg_wr_strb_s2   (reg_wr_strb_s2),
      .reg_rd_en_s2     (reg_rd_en_s2),
      .reg_rd_word_s2   (reg_rd_word_s2),
      .reg_block_rd_data(reg_block_rd_data),
      .reg_wr_done      (reg_wr_done),
      .reg_wr_resp      (reg_wr_resp),
      .reg_rd_done      (reg_rd_done),
      .reg_rd_data      (reg_rd_data),
      .reg_rd_resp      (reg_rd_resp)
  );

  // Unit banks
  wire [2:0] cmt_apply;
  wire reg_page;
  wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_shadow;
  wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_shadow;
  wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_shadow;
  wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_shadow;

  pkd_regs_units u_units (
      .clk            (clk),
      .rst_n          (rst_n),
      .unit_wr_en     (reg_wr_en_s2[UNIT_LAST:UNIT_FIRST]),
      .unit_wr_word   (reg_wr_word_s2[7*UNIT_LAST+6:7*UNIT_FIRST]),
      .unit_wr_data   (reg_wr_data_s2[32*UNIT_LAST+31:32*UNIT_FIRST]),
      .unit_wr_strb   (reg_wr_strb_s2[4*UNIT_LAST+3:4*UNIT_FIRST]),
      .unit_rd_en     (reg_rd_en_s2[UNIT_LAST:UNIT_FIRST]),
      .unit_rd_word   (reg_rd_word_s2[7*UNIT_LAST+6:7*UNIT_FIRST]),
      .unit_rd_data   (reg_block_rd_data[32*UNIT_LAST+31:32*UNIT_FIRST]),
      .cmt_apply      (cmt_apply),
      .reg_page       (reg_page),
      .reg_fe_cfg     (reg_fe_cfg),
      .reg_fe_ctl     (reg_fe_ctl),
      .reg_fe_ctl_wr  (reg_fe_ctl_wr),
      .fe_stat        (fe_stat),
      .reg_dec_cfg    (reg_dec_cfg),
      .reg_dec_ctl    (reg_dec_ctl),
      .reg_dec_ctl_wr (reg_dec_ctl_wr),
      .dec_stat       (dec_stat),
      .reg_mf_cfg     (reg_mf_cfg),
      .reg_mf_ctl     (reg_mf_ctl),
      .reg_mf_ctl_wr  (reg_mf_ctl_wr),
      .mf_stat        (mf_stat),
      .reg_str_cfg    (reg_str_cfg),
      .reg_str_ctl    (reg_str_ctl),
      .reg_str_ctl_wr (reg_str_ctl_wr),
      .str_stat       (str_stat),
      .reg_fsc_cfg    (reg_fsc_cfg),
      .reg_fsc_ctl    (reg_fsc_ctl),
      .reg_fsc_ctl_wr (reg_fsc_ctl_wr),
      .fsc_stat       (fsc_stat),
      .reg_seq_cfg    (reg_seq_cfg),
      .reg_seq_ctl    (reg_seq_ctl),
      .reg_seq_ctl_wr (reg_seq_ctl_wr),
      .seq_stat       (seq_stat),
      .reg_spad_cfg   (reg_spad_cfg),
      .reg_spad_ctl   (reg_spad_ctl),
      .reg_spad_ctl_wr(reg_spad_ctl_wr),
      .spad_stat      (spad_stat),
      .reg_dmap_cfg_p0(reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1(reg_dmap_cfg_p1),
      .reg_dmap_ctl   (reg_dmap_ctl),
      .reg_dmap_ctl_wr(reg_dmap_ctl_wr),
      .dmap_stat      (dmap_stat),
      .reg_dec_shadow (reg_dec_shadow),
      .reg_fsc_shadow (reg_fsc_shadow),
      .reg_seq_shadow (reg_seq_shadow),
      .reg_spad_shadow(reg_spad_shadow)
  );

  // Commit rules on the shadows
  wire [RULES-1:0] reg_rule_front;
  wire [RULES-1:0] reg_rule_frame;
  wire [RULES-1:0] reg_rule_seq;

  pkd_regs_rules #(
      .COLS (COLS),
      .RULES(RULES)
  ) u_rules (
      .rule_dec_stages   (reg_dec_shadow[PKD_DEC_STAGES_LSB+:PKD_DEC_STAGES_W]),
      .rule_uw_len       (reg_fsc_shadow[PKD_FSC_UW_LEN_LSB+:PKD_FSC_UW_LEN_W]),
      .rule_hdr_rep      (reg_fsc_shadow[PKD_FSC_HDR_REP_LSB+:PKD_FSC_HDR_REP_W]),
      .rule_confirm_n    (reg_fsc_shadow[PKD_FSC_CONFIRM_N_LSB+:PKD_FSC_CONFIRM_N_W]),
      .rule_miss_n       (reg_fsc_shadow[PKD_FSC_MISS_N_LSB+:PKD_FSC_MISS_N_W]),
      .rule_frame_len    (reg_fsc_shadow[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W]),
      .rule_pilot_len    (reg_fsc_shadow[PKD_FSC_PILOT_LEN_LSB+:PKD_FSC_PILOT_LEN_W]),
      .rule_pilot_spacing(reg_fsc_shadow[PKD_FSC_PILOT_SPACING_LSB+:PKD_FSC_PILOT_SPACING_W]),
      .rule_k1           (reg_seq_shadow[PKD_SEQ_K1_LSB+:PKD_SEQ_K1_W]),
      .rule_lead_low     (reg_seq_shadow[PKD_SEQ_LEAD_LSB+:2]),
      .rule_step         (reg_seq_shadow[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W]),
      .rule_batch        (reg_seq_shadow[PKD_SEQ_BATCH_LSB+:PKD_SEQ_BATCH_W]),
      .rule_hyst_enter   (reg_seq_shadow[PKD_SEQ_HYST_ENTER_LSB+:PKD_SEQ_HYST_ENTER_W]),
      .rule_hyst_exit    (reg_seq_shadow[PKD_SEQ_HYST_EXIT_LSB+:PKD_SEQ_HYST_EXIT_W]),
      .rule_dist_lag     (reg_seq_shadow[PKD_SEQ_DIST_LAG_LSB+:PKD_SEQ_DIST_LAG_W]),
      .rule_cap_mode     (reg_spad_shadow[PKD_SPAD_CAP_MODE_LSB+:PKD_SPAD_CAP_MODE_W]),
      .rule_cap_size     (reg_spad_shadow[PKD_SPAD_CAP_SIZE_LSB+:PKD_SPAD_CAP_SIZE_W]),
      .rule_front        (reg_rule_front),
      .rule_frame        (reg_rule_frame),
      .rule_seq          (reg_rule_seq)
  );

  // Commit machinery
  wire       cmt_busy;
  wire [3:0] cmt_err_front;
  wire [3:0] cmt_err_frame;
  wire [3:0] cmt_err_seq;
  wire       cmt_refused;
  wire       cmt_busy_clear;

  pkd_regs_commit #(
      .RULES(RULES)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmt_req             (cmt_req),
      .cmt_rule_front      (reg_rule_front),
      .cmt_rule_frame      (reg_rule_frame),
      .cmt_rule_seq        (reg_rule_seq),
      .cmt_frame_len_shadow(reg_fsc_shadow[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W]),
      .cmt_frame_len_active(reg_fsc_cfg[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W]),
      .cmt_step_shadow     (reg_seq_shadow[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W]),
      .cmt_step_active     (reg_seq_cfg[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W]),
      .cmt_err_clr         (cmt_err_clr),
      .mf_blk              (mf_blk),
      .fsc_frame_safe      (fsc_frame_safe),
      .seq_idle            (seq_idle),
      .fsc_frame_start     (fsc_frame_start),
      .fsc_frame_page      (fsc_frame_page),
      .dmap_frame_done     (dmap_frame_done),
      .dmap_frame_page     (dmap_frame_page),
      .fsc_frame_untaken   (fsc_frame_untaken),
      .fsc_untaken_page    (fsc_untaken_page),
      .cmt_hold            (cmt_hold),
      .cmt_busy            (cmt_busy),
      .cmt_err_front       (cmt_err_front),
      .cmt_err_frame       (cmt_err_frame),
      .cmt_err_seq         (cmt_err_seq),
      .cmt_refused         (cmt_refused),
      .cmt_busy_clear      (cmt_busy_clear),
      .cmt_apply           (cmt_apply),
      .reg_frame_page      (reg_page),
      .reg_cmt_front       (reg_cmt_front),
      .reg_cmt_frame       (reg_cmt_frame),
      .reg_cmt_seq         (reg_cmt_seq)
  );

  assign reg_frame_page = reg_page;

  // Event routing
  wire [PKD_EVT_W*PKD_CNT_N-1:0] cnt_evt;
  wire [PKD_IRQ_N-1:0] irq_src;

  pkd_regs_evt u_evt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_evt_clip          (fe_evt_clip),
      .fe_evt_impulse       (fe_evt_impulse),
      .fe_evt_dropout       (fe_evt_dropout),
      .fe_evt_relearn       (fe_evt_relearn),
      .fe_input_idle        (fe_input_idle),
      .str_evt_skip         (str_evt_skip),
      .str_evt_insert       (str_evt_insert),
      .str_lock             (str_lock),
      .fsc_evt_lock         (fsc_evt_lock),
      .fsc_evt_unlock       (fsc_evt_unlock),
      .fsc_evt_cycle_slip   (fsc_evt_cycle_slip),
      .fsc_evt_unconfirmed  (fsc_evt_unconfirmed),
      .fsc_evt_frame_drop   (fsc_evt_frame_drop),
      .fsc_evt_seg_erase    (fsc_evt_seg_erase),
      .seq_evt_fb_window    (seq_evt_fb_window),
      .seq_evt_fb_entry     (seq_evt_fb_entry),
      .seq_evt_mixed_fb     (seq_evt_mixed_fb),
      .seq_evt_fb_redirect  (seq_evt_fb_redirect),
      .seq_evt_no_bank      (seq_evt_no_bank),
      .seq_evt_swap_refused (seq_evt_swap_refused),
      .seq_evt_overflow     (seq_evt_overflow),
      .seq_evt_src_err      (seq_evt_src_err),
      .seq_evt_frame_drop   (seq_evt_frame_drop),
      .spad_evt_load_done   (spad_evt_load_done),
      .spad_evt_load_err    (spad_evt_load_err),
      .spad_evt_load_refused(spad_evt_load_refused),
      .spad_evt_cap_written (spad_evt_cap_written),
      .spad_evt_cap_drop    (spad_evt_cap_drop),
      .spad_evt_cap_err     (spad_evt_cap_err),
      .spad_irq_load_done   (spad_irq_load_done),
      .spad_irq_load_err    (spad_irq_load_err),
      .spad_irq_load_refused(spad_irq_load_refused),
      .spad_irq_cap_drop    (spad_irq_cap_drop),
      .spad_irq_cap_err     (spad_irq_cap_err),
      .spad_irq_src_done    (spad_irq_src_done),
      .spad_irq_src_err     (spad_irq_src_err),
      .dmap_evt_erased      (dmap_evt_erased),
      .dmap_evt_frames      (dmap_evt_frames),
      .cnt_evt              (cnt_evt),
      .irq_src              (irq_src)
  );

  // Global block and interrupts
  pkd_regs_global #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS),
      .IRQ_N(PKD_IRQ_N)
  ) u_global (
      .clk            (clk),
      .rst_n          (rst_n),
      .global_wr_en   (reg_wr_en_s2[GLOBAL]),
      .global_wr_word (reg_wr_word_s2[7*GLOBAL+:7]),
      .global_wr_data (reg_wr_data_s2[32*GLOBAL+:32]),
      .global_wr_strb (reg_wr_strb_s2[4*GLOBAL+:4]),
      .global_rd_en   (reg_rd_en_s2[GLOBAL]),
      .global_rd_word (reg_rd_word_s2[7*GLOBAL+:7]),
      .global_rd_data (reg_block_rd_data[32*GLOBAL+:32]),
      .cmt_req        (cmt_req),
      .cmt_err_clr    (cmt_err_clr),
      .cmt_hold       (cmt_hold),
      .cmt_busy       (cmt_busy),
      .cmt_err_front  (cmt_err_front),
      .cmt_err_frame  (cmt_err_frame),
      .cmt_err_seq    (cmt_err_seq),
      .cmt_refused    (cmt_refused),
      .cmt_busy_clear (cmt_busy_clear),
      .irq_src        (irq_src),
      .irq            (irq),
      .str_lock       (str_lock),
      .fsc_lock       (fsc_lock),
      .seq_idle       (seq_idle),
      .spad_bank_valid(spad_bank_valid),
      .spad_load_busy (spad_load_busy),
      .reg_frame_page (reg_page)
  );

  // Statistics counters
  pkd_regs_cnt #(
      .CNT_N(PKD_CNT_N),
      .EVT_W(PKD_EVT_W),
      .CNT_W(CNT_W)
  ) u_cnt (
      .clk         (clk),
      .rst_n       (rst_n),
      .cnt_evt     (cnt_evt),
      .cnt_clr_en  (reg_wr_en_s2[COUNTERS]),
      .cnt_clr_word(reg_wr_word_s2[7*COUNTERS+:7]),
      .cnt_rd_en   (reg_rd_en_s2[COUNTERS]),
      .cnt_rd_word (reg_rd_word_s2[7*COUNTERS+:7]),
      .cnt_rd_data (reg_block_rd_data[32*COUNTERS+:32])
  );

  // Collect the bits that no logic reads
  wire reg_unused = ^{s_axil_awprot, s_axil_arprot, reg_wr_data_s2[32*COUNTERS+:32],
                      reg_wr_strb_s2[4*COUNTERS+:4], reg_dec_shadow, reg_fsc_shadow,
                      reg_seq_shadow, reg_spad_shadow};

endmodule
