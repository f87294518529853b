// Unit register banks

module pkd_regs_units (
    clk,
    rst_n,
    unit_wr_en,
    unit_wr_word,
    unit_wr_data,
    unit_wr_strb,
    unit_rd_en,
    unit_rd_word,
    unit_rd_data,
    cmt_apply,
    reg_page,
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
    reg_dmap_ctl,
    reg_dmap_ctl_wr,
    dmap_stat,
    reg_dec_shadow,
    reg_fsc_shadow,
    reg_seq_shadow,
    reg_spad_shadow
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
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

  localparam integer UNITS = 8;

  input wire clk;
  input wire rst_n;

  // Block copies of the write and read, fe in slot 0 to dmap in slot 7
  input wire [UNITS-1:0] unit_wr_en;
  input wire [7*UNITS-1:0] unit_wr_word;
  input wire [32*UNITS-1:0] unit_wr_data;
  input wire [4*UNITS-1:0] unit_wr_strb;
  input wire [UNITS-1:0] unit_rd_en;
  input wire [7*UNITS-1:0] unit_rd_word;
  output wire [32*UNITS-1:0] unit_rd_data;

  // Commit strobes and the page that new frames take
  input wire [2:0] cmt_apply;
  input wire reg_page;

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
  output wire [32*DMAP_CTL_N-1:0] reg_dmap_ctl;
  output wire [DMAP_CTL_N-1:0] reg_dmap_ctl_wr;
  input wire [32*DMAP_STAT_N-1:0] dmap_stat;

  // Shadows that the commit rules read
  output wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_shadow;
  output wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_shadow;
  output wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_shadow;
  output wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_shadow;

  // Defined bits of the units whose include gives no mask, built from their field lists
  function [2047:0] reg_field_mask;
    input integer lsb;
    input integer width;
    begin
      reg_field_mask = ((2048'd1 << width) - 2048'd1) << lsb;
    end
  endfunction

  localparam [2047:0] FE_CFG_MASK_ALL = reg_field_mask(
      PKD_FE_CLIP_EN_LSB, PKD_FE_CLIP_EN_W
  ) | reg_field_mask(
      PKD_FE_IMP_EN_LSB, PKD_FE_IMP_EN_W
  ) | reg_field_mask(
      PKD_FE_DROP_EN_LSB, PKD_FE_DROP_EN_W
  ) | reg_field_mask(
      PKD_FE_BLANK_EN_LSB, PKD_FE_BLANK_EN_W
  ) | reg_field_mask(
      PKD_FE_GUARD_PRE_LSB, PKD_FE_GUARD_PRE_W
  ) | reg_field_mask(
      PKD_FE_GUARD_POST_LSB, PKD_FE_GUARD_POST_W
  ) | reg_field_mask(
      PKD_FE_CLIP_LEVEL_LSB, PKD_FE_CLIP_LEVEL_W
  ) | reg_field_mask(
      PKD_FE_IMP_MULT_LSB, PKD_FE_IMP_MULT_W
  ) | reg_field_mask(
      PKD_FE_IDLE_TIMEOUT_LSB, PKD_FE_IDLE_TIMEOUT_W
  ) | reg_field_mask(
      PKD_FE_DROP_LEVEL_LSB, PKD_FE_DROP_LEVEL_W
  ) | reg_field_mask(
      PKD_FE_DROP_SHIFT_LSB, PKD_FE_DROP_SHIFT_W
  ) | reg_field_mask(
      PKD_FE_AGC_TARGET_LSB, PKD_FE_AGC_TARGET_W
  ) | reg_field_mask(
      PKD_FE_AGC_SHIFT_LSB, PKD_FE_AGC_SHIFT_W
  ) | reg_field_mask(
      PKD_FE_PWR_SHIFT_LSB, PKD_FE_PWR_SHIFT_W
  ) | reg_field_mask(
      PKD_FE_DC_SHIFT_LSB, PKD_FE_DC_SHIFT_W
  ) | reg_field_mask(
      PKD_FE_IQ_SHIFT_LSB, PKD_FE_IQ_SHIFT_W
  ) | reg_field_mask(
      PKD_FE_RELEARN_LSB, PKD_FE_RELEARN_W
  );
  localparam [2047:0] FE_CTL_MASK_ALL = reg_field_mask(
      PKD_FE_DC_FREEZE_LSB, 1
  ) | reg_field_mask(
      PKD_FE_IQ_FREEZE_LSB, 1
  ) | reg_field_mask(
      PKD_FE_AGC_FREEZE_LSB, 1
  ) | reg_field_mask(
      PKD_FE_DC_LOAD_LSB, 1
  ) | reg_field_mask(
      PKD_FE_IQ_LOAD_LSB, 1
  ) | reg_field_mask(
      PKD_FE_AGC_LOAD_LSB, 1
  ) | reg_field_mask(
      PKD_FE_DC_I_VAL_LSB, PKD_FE_STATE_W
  ) | reg_field_mask(
      PKD_FE_DC_Q_VAL_LSB, PKD_FE_STATE_W
  ) | reg_field_mask(
      PKD_FE_IQ_GAIN_VAL_LSB, PKD_FE_STATE_W
  ) | reg_field_mask(
      PKD_FE_IQ_PHASE_VAL_LSB, PKD_FE_STATE_W
  ) | reg_field_mask(
      PKD_FE_AGC_GAIN_VAL_LSB, PKD_FE_STATE_W
  ) | reg_field_mask(
      PKD_FE_AGC_PWR_VAL_LSB, PKD_FE_STATE_W
  );
  localparam [2047:0] DEC_CFG_MASK_ALL = reg_field_mask(PKD_DEC_STAGES_LSB, PKD_DEC_STAGES_W);
  localparam [32*PKD_FE_CFG_WORDS-1:0] FE_CFG_MASK = FE_CFG_MASK_ALL[32*PKD_FE_CFG_WORDS-1:0];
  localparam [32*FE_CTL_N-1:0] FE_CTL_MASK = FE_CTL_MASK_ALL[32*FE_CTL_N-1:0];
  localparam [32*PKD_DEC_CFG_WORDS-1:0] DEC_CFG_MASK = DEC_CFG_MASK_ALL[32*PKD_DEC_CFG_WORDS-1:0];

  // Slots of the unit blocks
  localparam integer SLOT_FE = {25'd0, PKD_BLK_FE} - {25'd0, PKD_BLK_FE};
  localparam integer SLOT_DEC = {25'd0, PKD_BLK_DEC} - {25'd0, PKD_BLK_FE};
  localparam integer SLOT_MF = {25'd0, PKD_BLK_MF} - {25'd0, PKD_BLK_FE};
  localparam integer SLOT_STR = {25'd0, PKD_BLK_STR} - {25'd0, PKD_BLK_FE};
  localparam integer SLOT_FSC = {25'd0, PKD_BLK_FSC} - {25'd0, PKD_BLK_FE};
  localparam integer SLOT_SEQ = {25'd0, PKD_BLK_SEQ} - {25'd0, PKD_BLK_FE};
  localparam integer SLOT_SPAD = {25'd0, PKD_BLK_SPAD} - {25'd0, PKD_BLK_FE};
  localparam integer SLOT_DMAP = {25'd0, PKD_BLK_DMAP} - {25'd0, PKD_BLK_FE};


  wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_shadow;
  wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_active_p1;

  pkd_regs_bank #(
      .CFG_WORDS(PKD_FE_CFG_WORDS),
      .CTL_WORDS(PKD_FE_CTL_WORDS),
      .STAT_WORDS(PKD_FE_STAT_WORDS),
      .PAGED(0),
      .CFG_RESET(PKD_FE_CFG_RESET),
      .CFG_MASK(FE_CFG_MASK),
      .CTL_MASK(FE_CTL_MASK)
  ) u_bank_fe (
      .clk(clk),
      .rst_n(rst_n),
      .bank_wr_en(unit_wr_en[SLOT_FE]),
      .bank_wr_word(unit_wr_word[7*SLOT_FE+:7]),
      .bank_wr_data(unit_wr_data[32*SLOT_FE+:32]),
      .bank_wr_strb(unit_wr_strb[4*SLOT_FE+:4]),
      .bank_rd_en(unit_rd_en[SLOT_FE]),
      .bank_rd_word(unit_rd_word[7*SLOT_FE+:7]),
      .bank_rd_data(unit_rd_data[32*SLOT_FE+:32]),
      .bank_commit(cmt_apply[PKD_GRP_FRONT]),
      .bank_page(reg_page),
      .bank_shadow(reg_fe_shadow),
      .bank_active(reg_fe_cfg),
      .bank_active_p1(reg_fe_active_p1),
      .bank_ctl(reg_fe_ctl),
      .bank_ctl_wr(reg_fe_ctl_wr),
      .bank_stat(fe_stat)
  );

  wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_active_p1;

  pkd_regs_bank #(
      .CFG_WORDS(PKD_DEC_CFG_WORDS),
      .CTL_WORDS(PKD_DEC_CTL_WORDS),
      .STAT_WORDS(PKD_DEC_STAT_WORDS),
      .PAGED(0),
      .CFG_RESET(PKD_DEC_CFG_RESET),
      .CFG_MASK(DEC_CFG_MASK)
  ) u_bank_dec (
      .clk(clk),
      .rst_n(rst_n),
      .bank_wr_en(unit_wr_en[SLOT_DEC]),
      .bank_wr_word(unit_wr_word[7*SLOT_DEC+:7]),
      .bank_wr_data(unit_wr_data[32*SLOT_DEC+:32]),
      .bank_wr_strb(unit_wr_strb[4*SLOT_DEC+:4]),
      .bank_rd_en(unit_rd_en[SLOT_DEC]),
      .bank_rd_word(unit_rd_word[7*SLOT_DEC+:7]),
      .bank_rd_data(unit_rd_data[32*SLOT_DEC+:32]),
      .bank_commit(cmt_apply[PKD_GRP_FRONT]),
      .bank_page(reg_page),
      .bank_shadow(reg_dec_shadow),
      .bank_active(reg_dec_cfg),
      .bank_active_p1(reg_dec_active_p1),
      .bank_ctl(reg_dec_ctl),
      .bank_ctl_wr(reg_dec_ctl_wr),
      .bank_stat(dec_stat)
  );

  wire [32*PKD_MF_CFG_WORDS-1:0] reg_mf_shadow;
  wire [32*PKD_MF_CFG_WORDS-1:0] reg_mf_active_p1;

  pkd_regs_bank #(
      .CFG_WORDS(PKD_MF_CFG_WORDS),
      .CTL_WORDS(PKD_MF_CTL_WORDS),
      .STAT_WORDS(PKD_MF_STAT_WORDS),
      .PAGED(0),
      .CFG_RESET(PKD_MF_CFG_RESET),
      .CFG_MASK(PKD_MF_CFG_MASK),
      .CTL_MASK(PKD_MF_CTL_MASK)
  ) u_bank_mf (
      .clk(clk),
      .rst_n(rst_n),
      .bank_wr_en(unit_wr_en[SLOT_MF]),
      .bank_wr_word(unit_wr_word[7*SLOT_MF+:7]),
      .bank_wr_data(unit_wr_data[32*SLOT_MF+:32]),
      .bank_wr_strb(unit_wr_strb[4*SLOT_MF+:4]),
      .bank_rd_en(unit_rd_en[SLOT_MF]),
      .bank_rd_word(unit_rd_word[7*SLOT_MF+:7]),
      .bank_rd_data(unit_rd_data[32*SLOT_MF+:32]),
      .bank_commit(cmt_apply[PKD_GRP_FRONT]),
      .bank_page(reg_page),
      .bank_shadow(reg_mf_shadow),
      .bank_active(reg_mf_cfg),
      .bank_active_p1(reg_mf_active_p1),
      .bank_ctl(reg_mf_ctl),
      .bank_ctl_wr(reg_mf_ctl_wr),
      .bank_stat(mf_stat)
  );

  wire [32*PKD_STR_CFG_WORDS-1:0] reg_str_shadow;
  wire [32*PKD_STR_CFG_WORDS-1:0] reg_str_active_p1;

  pkd_regs_bank #(
      .CFG_WORDS(PKD_STR_CFG_WORDS),
      .CTL_WORDS(PKD_STR_CTL_WORDS),
      .STAT_WORDS(PKD_STR_STAT_WORDS),
      .PAGED(0),
      .CFG_RESET(PKD_STR_CFG_RESET),
      .CFG_MASK(PKD_STR_CFG_MASK),
      .CTL_RESET(PKD_STR_CTL_RESET),
      .CTL_MASK(PKD_STR_CTL_MASK)
  ) u_bank_str (
      .clk(clk),
      .rst_n(rst_n),
      .bank_wr_en(unit_wr_en[SLOT_STR]),
      .bank_wr_word(unit_wr_word[7*SLOT_STR+:7]),
      .bank_wr_data(unit_wr_data[32*SLOT_STR+:32]),
      .bank_wr_strb(unit_wr_strb[4*SLOT_STR+:4]),
      .bank_rd_en(unit_rd_en[SLOT_STR]),
      .bank_rd_word(unit_rd_word[7*SLOT_STR+:7]),
      .bank_rd_data(unit_rd_data[32*SLOT_STR+:32]),
      .bank_commit(cmt_apply[PKD_GRP_FRONT]),
      .bank_page(reg_page),
      .bank_shadow(reg_str_shadow),
      .bank_active(reg_str_cfg),
      .bank_active_p1(reg_str_active_p1),
      .bank_ctl(reg_str_ctl),
      .bank_ctl_wr(reg_str_ctl_wr),
      .bank_stat(str_stat)
  );

  wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_active_p1;

  pkd_regs_bank #(
      .CFG_WORDS(PKD_FSC_CFG_WORDS),
      .CTL_WORDS(PKD_FSC_CTL_WORDS),
      .STAT_WORDS(PKD_FSC_STAT_WORDS),
      .PAGED(0),
      .CFG_RESET(PKD_FSC_CFG_RESET),
      .CFG_MASK(PKD_FSC_CFG_MASK),
      .CTL_RESET(PKD_FSC_CTL_RESET),
      .CTL_MASK(PKD_FSC_CTL_MASK)
  ) u_bank_fsc (
      .clk(clk),
      .rst_n(rst_n),
      .bank_wr_en(unit_wr_en[SLOT_FSC]),
      .bank_wr_word(unit_wr_word[7*SLOT_FSC+:7]),
      .bank_wr_data(unit_wr_data[32*SLOT_FSC+:32]),
      .bank_wr_strb(unit_wr_strb[4*SLOT_FSC+:4]),
      .bank_rd_en(unit_rd_en[SLOT_FSC]),
      .bank_rd_word(unit_rd_word[7*SLOT_FSC+:7]),
      .bank_rd_data(unit_rd_data[32*SLOT_FSC+:32]),
      .bank_commit(cmt_apply[PKD_GRP_FRAME]),
      .bank_page(reg_page),
      .bank_shadow(reg_fsc_shadow),
      .bank_active(reg_fsc_cfg),
      .bank_active_p1(reg_fsc_active_p1),
      .bank_ctl(reg_fsc_ctl),
      .bank_ctl_wr(reg_fsc_ctl_wr),
      .bank_stat(fsc_stat)
  );

  wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_active_p1;

  pkd_regs_bank #(
      .CFG_WORDS(PKD_SEQ_CFG_WORDS),
      .CTL_WORDS(PKD_SEQ_CTL_WORDS),
      .STAT_WORDS(PKD_SEQ_STAT_WORDS),
      .PAGED(0),
      .CFG_RESET(PKD_SEQ_CFG_RESET),
      .CFG_MASK(PKD_SEQ_CFG_MASK),
      .CTL_RESET(PKD_SEQ_CTL_RESET),
      .CTL_MASK(PKD_SEQ_CTL_MASK)
  ) u_bank_seq (
      .clk(clk),
      .rst_n(rst_n),
      .bank_wr_en(unit_wr_en[SLOT_SEQ]),
      .bank_wr_word(unit_wr_word[7*SLOT_SEQ+:7]),
      .bank_wr_data(unit_wr_data[32*SLOT_SEQ+:32]),
      .bank_wr_strb(unit_wr_strb[4*SLOT_SEQ+:4]),
      .bank_rd_en(unit_rd_en[SLOT_SEQ]),
      .bank_rd_word(unit_rd_word[7*SLOT_SEQ+:7]),
      .bank_rd_data(unit_rd_data[32*SLOT_SEQ+:32]),
      .bank_commit(cmt_apply[PKD_GRP_SEQ]),
      .bank_page(reg_page),
      .bank_shadow(reg_seq_shadow),
      .bank_active(reg_seq_cfg),
      .bank_active_p1(reg_seq_active_p1),
      .bank_ctl(reg_seq_ctl),
      .bank_ctl_wr(reg_seq_ctl_wr),
      .bank_stat(seq_stat)
  );

  wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_active_p1;

  pkd_regs_bank #(
      .CFG_WORDS(PKD_SPAD_CFG_WORDS),
      .CTL_WORDS(PKD_SPAD_CTL_WORDS),
      .STAT_WORDS(PKD_SPAD_STAT_WORDS),
      .PAGED(0),
      .CFG_RESET(PKD_SPAD_CFG_RESET),
      .CFG_MASK(PKD_SPAD_CFG_MASK),
      .CTL_RESET(PKD_SPAD_CTL_RESET),
      .CTL_MASK(PKD_SPAD_CTL_MASK)
  ) u_bank_spad (
      .clk(clk),
      .rst_n(rst_n),
      .bank_wr_en(unit_wr_en[SLOT_SPAD]),
      .bank_wr_word(unit_wr_word[7*SLOT_SPAD+:7]),
      .bank_wr_data(unit_wr_data[32*SLOT_SPAD+:32]),
      .bank_wr_strb(unit_wr_strb[4*SLOT_SPAD+:4]),
      .bank_rd_en(unit_rd_en[SLOT_SPAD]),
      .bank_rd_word(unit_rd_word[7*SLOT_SPAD+:7]),
      .bank_rd_data(unit_rd_data[32*SLOT_SPAD+:32]),
      .bank_commit(cmt_apply[PKD_GRP_SEQ]),
      .bank_page(reg_page),
      .bank_shadow(reg_spad_shadow),
      .bank_active(reg_spad_cfg),
      .bank_active_p1(reg_spad_active_p1),
      .bank_ctl(reg_spad_ctl),
      .bank_ctl_wr(reg_spad_ctl_wr),
      .bank_stat(spad_stat)
  );

  wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_shadow;

  pkd_regs_bank #(
      .CFG_WORDS(PKD_DMAP_CFG_WORDS),
      .CTL_WORDS(PKD_DMAP_CTL_WORDS),
      .STAT_WORDS(PKD_DMAP_STAT_WORDS),
      .PAGED(1),
      .CFG_RESET(PKD_DMAP_CFG_RESET),
      .CFG_MASK(PKD_DMAP_CFG_MASK),
      .CTL_MASK(PKD_DMAP_CTL_MASK)
  ) u_bank_dmap (
      .clk(clk),
      .rst_n(rst_n),
      .bank_wr_en(unit_wr_en[SLOT_DMAP]),
      .bank_wr_word(unit_wr_word[7*SLOT_DMAP+:7]),
      .bank_wr_data(unit_wr_data[32*SLOT_DMAP+:32]),
      .bank_wr_strb(unit_wr_strb[4*SLOT_DMAP+:4]),
      .bank_rd_en(unit_rd_en[SLOT_DMAP]),
      .bank_rd_word(unit_rd_word[7*SLOT_DMAP+:7]),
      .bank_rd_data(unit_rd_data[32*SLOT_DMAP+:32]),
      .bank_commit(cmt_apply[PKD_GRP_FRAME]),
      .bank_page(reg_page),
      .bank_shadow(reg_dmap_shadow),
      .bank_active(reg_dmap_cfg_p0),
      .bank_active_p1(reg_dmap_cfg_p1),
      .bank_ctl(reg_dmap_ctl),
      .bank_ctl_wr(reg_dmap_ctl_wr),
      .bank_stat(dmap_stat)
  );

  // Copies that only the checkers read
  wire units_unused = ^{reg_fe_active_p1, reg_dec_active_p1, reg_mf_active_p1, reg_str_active_p1,
                       reg_fsc_active_p1, reg_seq_active_p1, reg_spad_active_p1, reg_fe_shadow,
                       reg_mf_shadow, reg_str_shadow, reg_dmap_shadow};

endmodule
