// Register block and statistics

module pkd_regs #(
    parameter integer LANES = 4,
    parameter integer ROWS  = 32,
    parameter integer COLS  = 4 * LANES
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
    cnt_evt,
    irq_src,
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

  // Events and levels
  input wire [PKD_EVT_W*PKD_CNT_N-1:0] cnt_evt;
  input wire [PKD_IRQ_N-1:0] irq_src;
  input wire str_lock;
  input wire fsc_lock;
  input wire [1:0] spad_bank_valid;
  input wire spad_load_busy;

  localparam integer BLK_N = 10;
  localparam [6:0] BLK_LAST = PKD_BLK_CNT;
  localparam integer RULES = PKD_ERR_RULES;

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

  // Block indices of the per-block copies
  localparam [3:0] IDX_GLOBAL = PKD_BLK_GLOBAL[3:0];
  localparam [3:0] IDX_FE = PKD_BLK_FE[3:0];
  localparam [3:0] IDX_DEC = PKD_BLK_DEC[3:0];
  localparam [3:0] IDX_MF = PKD_BLK_MF[3:0];
  localparam [3:0] IDX_STR = PKD_BLK_STR[3:0];
  localparam [3:0] IDX_FSC = PKD_BLK_FSC[3:0];
  localparam [3:0] IDX_SEQ = PKD_BLK_SEQ[3:0];
  localparam [3:0] IDX_SPAD = PKD_BLK_SPAD[3:0];
  localparam [3:0] IDX_DMAP = PKD_BLK_DMAP[3:0];
  localparam [3:0] IDX_CNT = PKD_BLK_CNT[3:0];

  // Global word indices
  localparam [6:0] WORD_ID = PKD_GLB_ID[6:0];
  localparam [6:0] WORD_VERSION = PKD_GLB_VERSION[6:0];
  localparam [6:0] WORD_BUILD = PKD_GLB_BUILD[6:0];
  localparam [6:0] WORD_COMMIT = PKD_GLB_COMMIT[6:0];
  localparam [6:0] WORD_COMMIT_STATUS = PKD_GLB_COMMIT_STATUS[6:0];
  localparam [6:0] WORD_IRQ_STATUS = PKD_GLB_IRQ_STATUS[6:0];
  localparam [6:0] WORD_IRQ_ENABLE = PKD_GLB_IRQ_ENABLE[6:0];
  localparam [6:0] WORD_STATUS = PKD_GLB_STATUS[6:0];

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

  // Register the issued transfers
  reg        reg_wr_valid_s1;
  reg [15:2] reg_wr_addr_s1;
  reg [31:0] reg_wr_data_s1;
  reg [ 3:0] reg_wr_strb_s1;
  reg        reg_rd_valid_s1;
  reg [15:2] reg_rd_addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_valid_s1 <= 1'b0;
      reg_rd_valid_s1 <= 1'b0;
    end else begin
      reg_wr_valid_s1 <= reg_wr_issue;
      reg_rd_valid_s1 <= reg_rd_issue;
    end
  end

  always @(posedge clk) begin
    if (reg_wr_issue) begin
      reg_wr_addr_s1 <= reg_wr_addr[15:2];
      reg_wr_data_s1 <= reg_wr_data;
      reg_wr_strb_s1 <= reg_wr_strb;
    end
    if (reg_rd_issue) begin
      reg_rd_addr_s1 <= reg_rd_addr[15:2];
    end
  end

  // Decode the block and its commit group
  function [2:0] reg_blk_group;
    input [6:0] blk;
    begin
      case (blk)
        PKD_BLK_FE, PKD_BLK_DEC, PKD_BLK_MF, PKD_BLK_STR: reg_blk_group = 3'b001 << PKD_GRP_FRONT;
        PKD_BLK_FSC, PKD_BLK_DMAP: reg_blk_group = 3'b001 << PKD_GRP_FRAME;
        PKD_BLK_SEQ, PKD_BLK_SPAD: reg_blk_group = 3'b001 << PKD_GRP_SEQ;
        default: reg_blk_group = 3'b000;
      endcase
    end
  endfunction

  wire [6:0] reg_wr_blk_s1 = reg_wr_addr_s1[15:9];
  wire [6:0] reg_rd_blk_s1 = reg_rd_addr_s1[15:9];
  wire reg_wr_mapped_s1 = (reg_wr_blk_s1 <= BLK_LAST);
  wire reg_rd_mapped_s1 = (reg_rd_blk_s1 <= BLK_LAST);
  wire reg_wr_cfg_s1 = !reg_wr_addr_s1[8];

  // Refuse a configuration write while its group is checked or pending
  wire [2:0] cmt_hold;
  wire [2:0] cmt_req;
  wire [2:0] reg_locked_s1 = cmt_hold | cmt_req;
  wire reg_wr_refuse_s1 = reg_wr_cfg_s1 && ((reg_blk_group(
      reg_wr_blk_s1
  ) & reg_locked_s1) != 3'b000);
  wire [1:0] reg_wr_resp_s1 = !reg_wr_mapped_s1 ? PKD_RESP_DECERR
                            : (reg_wr_refuse_s1 ? PKD_RESP_SLVERR : PKD_RESP_OKAY);
  wire reg_wr_take_s1 = reg_wr_valid_s1 && reg_wr_mapped_s1 && !reg_wr_refuse_s1
                      && (reg_wr_strb_s1 != 4'b0000);

  // Per-block copies of the write and read
  wire [BLK_N-1:0] reg_wr_en_s2;
  wire [6:0] reg_wr_word_s2[0:BLK_N-1];
  wire [31:0] reg_wr_data_s2[0:BLK_N-1];
  wire [3:0] reg_wr_strb_s2[0:BLK_N-1];
  wire [BLK_N-1:0] reg_rd_en_s2;
  wire [6:0] reg_rd_word_s2[0:BLK_N-1];
  reg reg_wr_done_s2;
  reg [1:0] reg_wr_resp_s2;
  reg reg_rd_valid_s2;
  reg [1:0] reg_rd_resp_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_done_s2  <= 1'b0;
      reg_wr_resp_s2  <= PKD_RESP_OKAY;
      reg_rd_valid_s2 <= 1'b0;
      reg_rd_resp_s2  <= PKD_RESP_OKAY;
    end else begin
      reg_wr_done_s2  <= reg_wr_valid_s1;
      reg_wr_resp_s2  <= reg_wr_resp_s1;
      reg_rd_valid_s2 <= reg_rd_valid_s1;
      reg_rd_resp_s2  <= reg_rd_mapped_s1 ? PKD_RESP_OKAY : PKD_RESP_DECERR;
    end
  end

  genvar blk;
  generate
    for (blk = 0; blk < BLK_N; blk = blk + 1) begin : g_blk
      localparam [6:0] BLK = blk;
      reg        reg_wr_en_q;
      reg        reg_rd_en_q;
      reg [ 6:0] reg_wr_word_q;
      reg [31:0] reg_wr_data_q;
      reg [ 3:0] reg_wr_strb_q;
      reg [ 6:0] reg_rd_word_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_wr_en_q <= 1'b0;
          reg_rd_en_q <= 1'b0;
        end else begin
          reg_wr_en_q <= reg_wr_take_s1 && (reg_wr_blk_s1 == BLK);
          reg_rd_en_q <= reg_rd_valid_s1 && (reg_rd_blk_s1 == BLK);
        end
      end

      always @(posedge clk) begin
        if (reg_wr_valid_s1 && (reg_wr_blk_s1 == BLK)) begin
          reg_wr_word_q <= reg_wr_addr_s1[8:2];
          reg_wr_data_q <= reg_wr_data_s1;
          reg_wr_strb_q <= reg_wr_strb_s1;
        end
        if (reg_rd_valid_s1 && (reg_rd_blk_s1 == BLK)) begin
          reg_rd_word_q <= reg_rd_addr_s1[8:2];
        end
      end

      assign reg_wr_en_s2[blk]   = reg_wr_en_q;
      assign reg_rd_en_s2[blk]   = reg_rd_en_q;
      assign reg_wr_word_s2[blk] = reg_wr_word_q;
      assign reg_wr_data_s2[blk] = reg_wr_data_q;
      assign reg_wr_strb_s2[blk] = reg_wr_strb_q;
      assign reg_rd_word_s2[blk] = reg_rd_word_q;
    end
  endgenerate

  assign reg_wr_done = reg_wr_done_s2;
  assign reg_wr_resp = reg_wr_resp_s2;

  // Global block writes
  wire [6:0] reg_glb_word = reg_wr_word_s2[IDX_GLOBAL];
  wire [31:0] reg_glb_data = reg_wr_data_s2[IDX_GLOBAL];
  wire [3:0] reg_glb_strb = reg_wr_strb_s2[IDX_GLOBAL];
  wire [31:0] reg_glb_bytes = {
    {8{reg_glb_strb[3]}}, {8{reg_glb_strb[2]}}, {8{reg_glb_strb[1]}}, {8{reg_glb_strb[0]}}
  };
  wire reg_glb_wr = reg_wr_en_s2[IDX_GLOBAL];
  wire [31:0] reg_glb_set = reg_glb_data & reg_glb_bytes;

  assign cmt_req = (reg_glb_wr && (reg_glb_word == WORD_COMMIT))
                 ? reg_glb_set[PKD_GLB_COMMIT_REQ_LSB+:PKD_GLB_COMMIT_REQ_W] : 3'b000;

  wire reg_cst_wr = reg_glb_wr && (reg_glb_word == WORD_COMMIT_STATUS);
  wire [2:0] cmt_err_clr;
  assign cmt_err_clr[PKD_GRP_FRONT] = reg_cst_wr
      && (reg_glb_set[PKD_GLB_CST_ERR_FRONT_LSB+:PKD_GLB_CST_ERR_W] != 4'd0);
  assign cmt_err_clr[PKD_GRP_FRAME] = reg_cst_wr
      && (reg_glb_set[PKD_GLB_CST_ERR_FRAME_LSB+:PKD_GLB_CST_ERR_W] != 4'd0);
  assign cmt_err_clr[PKD_GRP_SEQ] = reg_cst_wr
      && (reg_glb_set[PKD_GLB_CST_ERR_SEQ_LSB+:PKD_GLB_CST_ERR_W] != 4'd0);

  wire [PKD_IRQ_N-1:0] reg_irq_clear = (reg_glb_wr && (reg_glb_word == WORD_IRQ_STATUS))
                                     ? reg_glb_set[PKD_IRQ_N-1:0] : {PKD_IRQ_N{1'b0}};
  wire [PKD_IRQ_N-1:0] reg_irq_enable_wr = (reg_glb_wr && (reg_glb_word == WORD_IRQ_ENABLE))
                                         ? reg_glb_bytes[PKD_IRQ_N-1:0] : {PKD_IRQ_N{1'b0}};

  // Unit banks
  wire [2:0] cmt_apply;
  wire reg_page;

  wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_shadow;
  wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_active_p1;
  wire [31:0] reg_fe_rd_data;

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
      .bank_wr_en(reg_wr_en_s2[IDX_FE]),
      .bank_wr_word(reg_wr_word_s2[IDX_FE]),
      .bank_wr_data(reg_wr_data_s2[IDX_FE]),
      .bank_wr_strb(reg_wr_strb_s2[IDX_FE]),
      .bank_rd_en(reg_rd_en_s2[IDX_FE]),
      .bank_rd_word(reg_rd_word_s2[IDX_FE]),
      .bank_rd_data(reg_fe_rd_data),
      .bank_commit(cmt_apply[PKD_GRP_FRONT]),
      .bank_page(reg_page),
      .bank_shadow(reg_fe_shadow),
      .bank_active(reg_fe_cfg),
      .bank_active_p1(reg_fe_active_p1),
      .bank_ctl(reg_fe_ctl),
      .bank_ctl_wr(reg_fe_ctl_wr),
      .bank_stat(fe_stat)
  );

  wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_shadow;
  wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_active_p1;
  wire [31:0] reg_dec_rd_data;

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
      .bank_wr_en(reg_wr_en_s2[IDX_DEC]),
      .bank_wr_word(reg_wr_word_s2[IDX_DEC]),
      .bank_wr_data(reg_wr_data_s2[IDX_DEC]),
      .bank_wr_strb(reg_wr_strb_s2[IDX_DEC]),
      .bank_rd_en(reg_rd_en_s2[IDX_DEC]),
      .bank_rd_word(reg_rd_word_s2[IDX_DEC]),
      .bank_rd_data(reg_dec_rd_data),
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
  wire [31:0] reg_mf_rd_data;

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
      .bank_wr_en(reg_wr_en_s2[IDX_MF]),
      .bank_wr_word(reg_wr_word_s2[IDX_MF]),
      .bank_wr_data(reg_wr_data_s2[IDX_MF]),
      .bank_wr_strb(reg_wr_strb_s2[IDX_MF]),
      .bank_rd_en(reg_rd_en_s2[IDX_MF]),
      .bank_rd_word(reg_rd_word_s2[IDX_MF]),
      .bank_rd_data(reg_mf_rd_data),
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
  wire [31:0] reg_str_rd_data;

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
      .bank_wr_en(reg_wr_en_s2[IDX_STR]),
      .bank_wr_word(reg_wr_word_s2[IDX_STR]),
      .bank_wr_data(reg_wr_data_s2[IDX_STR]),
      .bank_wr_strb(reg_wr_strb_s2[IDX_STR]),
      .bank_rd_en(reg_rd_en_s2[IDX_STR]),
      .bank_rd_word(reg_rd_word_s2[IDX_STR]),
      .bank_rd_data(reg_str_rd_data),
      .bank_commit(cmt_apply[PKD_GRP_FRONT]),
      .bank_page(reg_page),
      .bank_shadow(reg_str_shadow),
      .bank_active(reg_str_cfg),
      .bank_active_p1(reg_str_active_p1),
      .bank_ctl(reg_str_ctl),
      .bank_ctl_wr(reg_str_ctl_wr),
      .bank_stat(str_stat)
  );

  wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_shadow;
  wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_active_p1;
  wire [31:0] reg_fsc_rd_data;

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
      .bank_wr_en(reg_wr_en_s2[IDX_FSC]),
      .bank_wr_word(reg_wr_word_s2[IDX_FSC]),
      .bank_wr_data(reg_wr_data_s2[IDX_FSC]),
      .bank_wr_strb(reg_wr_strb_s2[IDX_FSC]),
      .bank_rd_en(reg_rd_en_s2[IDX_FSC]),
      .bank_rd_word(reg_rd_word_s2[IDX_FSC]),
      .bank_rd_data(reg_fsc_rd_data),
      .bank_commit(cmt_apply[PKD_GRP_FRAME]),
      .bank_page(reg_page),
      .bank_shadow(reg_fsc_shadow),
      .bank_active(reg_fsc_cfg),
      .bank_active_p1(reg_fsc_active_p1),
      .bank_ctl(reg_fsc_ctl),
      .bank_ctl_wr(reg_fsc_ctl_wr),
      .bank_stat(fsc_stat)
  );

  wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_shadow;
  wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_active_p1;
  wire [31:0] reg_seq_rd_data;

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
      .bank_wr_en(reg_wr_en_s2[IDX_SEQ]),
      .bank_wr_word(reg_wr_word_s2[IDX_SEQ]),
      .bank_wr_data(reg_wr_data_s2[IDX_SEQ]),
      .bank_wr_strb(reg_wr_strb_s2[IDX_SEQ]),
      .bank_rd_en(reg_rd_en_s2[IDX_SEQ]),
      .bank_rd_word(reg_rd_word_s2[IDX_SEQ]),
      .bank_rd_data(reg_seq_rd_data),
      .bank_commit(cmt_apply[PKD_GRP_SEQ]),
      .bank_page(reg_page),
      .bank_shadow(reg_seq_shadow),
      .bank_active(reg_seq_cfg),
      .bank_active_p1(reg_seq_active_p1),
      .bank_ctl(reg_seq_ctl),
      .bank_ctl_wr(reg_seq_ctl_wr),
      .bank_stat(seq_stat)
  );

  wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_shadow;
  wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_active_p1;
  wire [31:0] reg_spad_rd_data;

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
      .bank_wr_en(reg_wr_en_s2[IDX_SPAD]),
      .bank_wr_word(reg_wr_word_s2[IDX_SPAD]),
      .bank_wr_data(reg_wr_data_s2[IDX_SPAD]),
      .bank_wr_strb(reg_wr_strb_s2[IDX_SPAD]),
      .bank_rd_en(reg_rd_en_s2[IDX_SPAD]),
      .bank_rd_word(reg_rd_word_s2[IDX_SPAD]),
      .bank_rd_data(reg_spad_rd_data),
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
  wire [31:0] reg_dmap_rd_data;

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
      .bank_wr_en(reg_wr_en_s2[IDX_DMAP]),
      .bank_wr_word(reg_wr_word_s2[IDX_DMAP]),
      .bank_wr_data(reg_wr_data_s2[IDX_DMAP]),
      .bank_wr_strb(reg_wr_strb_s2[IDX_DMAP]),
      .bank_rd_en(reg_rd_en_s2[IDX_DMAP]),
      .bank_rd_word(reg_rd_word_s2[IDX_DMAP]),
      .bank_rd_data(reg_dmap_rd_data),
      .bank_commit(cmt_apply[PKD_GRP_FRAME]),
      .bank_page(reg_page),
      .bank_shadow(reg_dmap_shadow),
      .bank_active(reg_dmap_cfg_p0),
      .bank_active_p1(reg_dmap_cfg_p1),
      .bank_ctl(reg_dmap_ctl),
      .bank_ctl_wr(reg_dmap_ctl_wr),
      .bank_stat(dmap_stat)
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

  // Interrupts, the commit events join the unit sources
  wire [PKD_IRQ_N-1:0] reg_irq_set = irq_src
      | ({{(PKD_IRQ_N-1){1'b0}}, cmt_refused} << PKD_IRQ_CMT_ERR)
      | ({{(PKD_IRQ_N-1){1'b0}}, cmt_busy_clear} << PKD_IRQ_BUSY_CLEAR);
  wire [PKD_IRQ_N-1:0] reg_irq_status;
  wire [PKD_IRQ_N-1:0] reg_irq_enable;

  pkd_regs_irq #(
      .IRQ_N(PKD_IRQ_N)
  ) u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .irq_set        (reg_irq_set),
      .irq_clear      (reg_irq_clear),
      .irq_enable_wr  (reg_irq_enable_wr),
      .irq_enable_data(reg_glb_data[PKD_IRQ_N-1:0]),
      .irq_status     (reg_irq_status),
      .irq_enable     (reg_irq_enable),
      .irq            (irq)
  );

  // Statistics counters
  wire [31:0] reg_cnt_rd_data;

  pkd_regs_cnt #(
      .CNT_N(PKD_CNT_N),
      .EVT_W(PKD_EVT_W)
  ) u_cnt (
      .clk         (clk),
      .rst_n       (rst_n),
      .cnt_evt     (cnt_evt),
      .cnt_clr_en  (reg_wr_en_s2[IDX_CNT]),
      .cnt_clr_word(reg_wr_word_s2[IDX_CNT]),
      .cnt_rd_en   (reg_rd_en_s2[IDX_CNT]),
      .cnt_rd_word (reg_rd_word_s2[IDX_CNT]),
      .cnt_rd_data (reg_cnt_rd_data)
  );

  // Global block read
  localparam [7:0] BUILD_LANES = LANES[7:0];
  localparam [7:0] BUILD_ROWS = ROWS[7:0];
  localparam [7:0] BUILD_COLS = COLS[7:0];
  wire [31:0] reg_glb_build = {8'd0, BUILD_COLS, BUILD_ROWS, BUILD_LANES};
  wire [31:0] reg_glb_commit = {29'd0, cmt_hold};
  wire [31:0] reg_glb_cst = {
    12'd0, cmt_err_seq, cmt_err_frame, cmt_err_front, 4'd0, cmt_busy, cmt_hold
  };
  wire [31:0] reg_glb_status = {
    25'd0, reg_page, spad_load_busy, spad_bank_valid, seq_idle, fsc_lock, str_lock
  };
  wire [6:0] reg_glb_rd_word = reg_rd_word_s2[IDX_GLOBAL];
  reg [31:0] reg_glb_rd_sel;
  always @(*) begin
    case (reg_glb_rd_word)
      WORD_ID: reg_glb_rd_sel = PKD_REG_ID_VALUE;
      WORD_VERSION: reg_glb_rd_sel = PKD_REG_VERSION_VALUE;
      WORD_BUILD: reg_glb_rd_sel = reg_glb_build;
      WORD_COMMIT: reg_glb_rd_sel = reg_glb_commit;
      WORD_COMMIT_STATUS: reg_glb_rd_sel = reg_glb_cst;
      WORD_IRQ_STATUS: reg_glb_rd_sel = {{(32 - PKD_IRQ_N) {1'b0}}, reg_irq_status};
      WORD_IRQ_ENABLE: reg_glb_rd_sel = {{(32 - PKD_IRQ_N) {1'b0}}, reg_irq_enable};
      WORD_STATUS: reg_glb_rd_sel = reg_glb_status;
      default: reg_glb_rd_sel = 32'd0;
    endcase
  end

  reg [31:0] reg_glb_rd_data;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_glb_rd_data <= 32'd0;
    end else begin
      reg_glb_rd_data <= reg_rd_en_s2[IDX_GLOBAL] ? reg_glb_rd_sel : 32'd0;
    end
  end

  // Join the blocks and answer the read
  reg       reg_rd_valid_s3;
  reg [1:0] reg_rd_resp_s3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rd_valid_s3 <= 1'b0;
      reg_rd_resp_s3  <= PKD_RESP_OKAY;
    end else begin
      reg_rd_valid_s3 <= reg_rd_valid_s2;
      reg_rd_resp_s3  <= reg_rd_resp_s2;
    end
  end

  assign reg_rd_done = reg_rd_valid_s3;
  assign reg_rd_resp = reg_rd_resp_s3;
  assign reg_rd_data = reg_glb_rd_data | reg_fe_rd_data | reg_dec_rd_data | reg_mf_rd_data
                     | reg_str_rd_data | reg_fsc_rd_data | reg_seq_rd_data | reg_spad_rd_data
                     | reg_dmap_rd_data | reg_cnt_rd_data;

  // Collect the bits that no logic reads
  wire reg_unused = ^{s_axil_awprot, s_axil_arprot, reg_fe_active_p1, reg_dec_active_p1,
                      reg_mf_active_p1, reg_str_active_p1, reg_fsc_active_p1, reg_seq_active_p1,
                      reg_spad_active_p1, reg_fe_shadow, reg_dec_shadow, reg_mf_shadow,
                      reg_str_shadow, reg_fsc_shadow, reg_seq_shadow, reg_spad_shadow,
                      reg_dmap_shadow, reg_wr_addr[1:0], reg_rd_addr[1:0], reg_glb_set[31:20]};

endmodule
