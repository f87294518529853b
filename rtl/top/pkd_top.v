// Puku-DEMOD top level

module pkd_top #(
    parameter integer LANES = 4,
    parameter integer ROWS  = 32,
    parameter integer COLS  = 4 * LANES
) (
    clk,
    rst_n,
    adc_valid,
    adc_i,
    adc_q,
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
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_axis_llr_tvalid,
    m_axis_llr_tready,
    m_axis_llr_tdata,
    m_axis_llr_tuser,
    m_axis_llr_tlast,
    irq
);

  // Shared include files define more names than the top uses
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
  `include "pkd_job.vh"
  `include "pkd_bank.vh"
  // verilator lint_on UNUSEDPARAM

  // Stream and port widths
  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer TDATA_W = 8 * ((PKD_SLOT_W * LANES + 7) / 8);
  localparam integer TUSER_W = 2 * LANES + 1 + PKD_MODE_W;
  localparam integer MAXI_STRB_W = PKD_MAXI_DATA_W / 8;
  localparam integer ACC_W = PKD_MXE_ACC_W;

  // Register section sizes, a unit without control or status words keeps one word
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

  // Clock, reset and ADC bus
  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire [PKD_ADC_W*LANES-1:0] adc_i;
  input wire [PKD_ADC_W*LANES-1:0] adc_q;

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

  // AXI4 manager
  output wire [PKD_MAXI_ID_W-1:0] m_axi_awid;
  output wire [PKD_MAXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [PKD_MAXI_DATA_W-1:0] m_axi_wdata;
  output wire [MAXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [PKD_MAXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [PKD_MAXI_ID_W-1:0] m_axi_arid;
  output wire [PKD_MAXI_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [PKD_MAXI_ID_W-1:0] m_axi_rid;
  input wire [PKD_MAXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // LLR stream and interrupt
  output wire m_axis_llr_tvalid;
  input wire m_axis_llr_tready;
  output wire [TDATA_W-1:0] m_axis_llr_tdata;
  output wire [TUSER_W-1:0] m_axis_llr_tuser;
  output wire m_axis_llr_tlast;
  output wire irq;

  // Synchronized reset
  wire rst_sync_n;

  // Register vectors
  wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_cfg;
  wire [32*FE_CTL_N-1:0] reg_fe_ctl;
  wire [FE_CTL_N-1:0] reg_fe_ctl_wr;
  wire [32*FE_STAT_N-1:0] fe_stat;
  wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_cfg;
  wire [32*PKD_MF_CFG_WORDS-1:0] reg_mf_cfg;
  wire [32*MF_CTL_N-1:0] reg_mf_ctl;
  wire [MF_CTL_N-1:0] reg_mf_ctl_wr;
  wire [32*MF_STAT_N-1:0] mf_stat;
  wire [32*PKD_STR_CFG_WORDS-1:0] reg_str_cfg;
  wire [32*STR_CTL_N-1:0] reg_str_ctl;
  wire [STR_CTL_N-1:0] reg_str_ctl_wr;
  wire [32*STR_STAT_N-1:0] str_stat;
  wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p0;
  wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p1;
  wire reg_frame_page;
  wire [32*DMAP_CTL_N-1:0] reg_dmap_ctl;
  wire [DMAP_CTL_N-1:0] reg_dmap_ctl_wr;
  wire [32*DMAP_STAT_N-1:0] dmap_stat;
  wire reg_cmt_front;
  wire reg_cmt_frame;

  // Sample streams
  wire [CNT_W-1:0] fe_smp_cnt;
  wire [PKD_SMP_W*LANES-1:0] fe_smp_i;
  wire [PKD_SMP_W*LANES-1:0] fe_smp_q;
  wire [LANES-1:0] fe_smp_tag;
  wire [PKD_EVT_W-1:0] fe_evt_clip;
  wire [PKD_EVT_W-1:0] fe_evt_impulse;
  wire [PKD_EVT_W-1:0] fe_evt_dropout;
  wire [PKD_EVT_W-1:0] fe_evt_relearn;
  wire fe_input_idle;
  wire mf_input_idle;
  wire str_input_idle;
  wire [CNT_W-1:0] dec_smp_cnt;
  wire [PKD_SMP_W*LANES-1:0] dec_smp_i;
  wire [PKD_SMP_W*LANES-1:0] dec_smp_q;
  wire [LANES-1:0] dec_smp_tag;
  wire [CNT_W-1:0] mf_smp_cnt;
  wire [PKD_SMP_W*LANES-1:0] mf_smp_i;
  wire [PKD_SMP_W*LANES-1:0] mf_smp_q;
  wire [LANES-1:0] mf_smp_tag;
  wire mf_blk;

  // Timing recovery
  wire str_lock;
  wire [PKD_EVT_W-1:0] str_evt_skip;
  wire [PKD_EVT_W-1:0] str_evt_insert;
  wire [CNT_W-1:0] str_t2_cnt;
  wire [PKD_SMP_W*LANES-1:0] str_t2_i;
  wire [PKD_SMP_W*LANES-1:0] str_t2_q;
  wire [LANES-1:0] str_t2_tag;
  wire [LANES-1:0] str_t2_mid;
  wire [PKD_SLIP_W*LANES-1:0] str_t2_slip;


  // Frame sync and carrier
  wire [CNT_W-1:0] fsc_t2_cnt;
  wire [PKD_SMP_W*LANES-1:0] fsc_t2_i;
  wire [PKD_SMP_W*LANES-1:0] fsc_t2_q;
  wire [LANES-1:0] fsc_t2_tag;
  wire [LANES-1:0] fsc_t2_mid;
  wire [PKD_SLIP_W*LANES-1:0] fsc_t2_slip;
  wire [PKD_TYPE_W*LANES-1:0] fsc_t2_type;
  wire [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  wire [PKD_DESC_IDX_W*LANES-1:0] fsc_t2_desc;
  wire fsc_lock;
  wire fsc_tentative;
  wire [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  wire [PKD_DESC_N*PKD_SEG_W-1:0] fsc_seg_tab;
  wire [32*FSC_STAT_N-1:0] fsc_stat;
  wire fsc_frame_safe;
  wire fsc_ref_hold;
  wire [PKD_REF_GRP_W-1:0] fsc_ref_grp;
  wire [PKD_REF_IDX_W-1:0] fe_ref_grp;
  wire [PKD_REF_IDX_W-1:0] dec_map_from;
  wire [PKD_REF_IDX_W-1:0] dec_map_base;
  wire [2:0] dec_map_stages;
  wire [PKD_REF_AT_W-1:0] str_t2_at;
  wire fsc_frame_start;
  wire fsc_frame_page;
  wire fsc_frame_untaken;
  wire fsc_untaken_page;
  wire [15:0] fsc_nvar;
  wire fsc_nvar_valid;
  wire [PKD_EVT_W-1:0] fsc_evt_lock;
  wire [PKD_EVT_W-1:0] fsc_evt_unlock;
  wire [PKD_EVT_W-1:0] fsc_evt_cycle_slip;
  wire [PKD_EVT_W-1:0] fsc_evt_unconfirmed;
  wire [PKD_EVT_W-1:0] fsc_evt_frame_drop;
  wire [PKD_EVT_W-1:0] fsc_evt_seg_erase;

  // Sequencer
  wire seq_idle;
  wire seq_job_valid;
  wire [PKD_JOB_W-1:0] seq_job;
  wire [16*COLS-1:0] seq_act_rd_data;
  wire [CNT_W-1:0] seq_tag_cnt;
  wire [LANES-1:0] seq_tag_erase;
  wire [PKD_TYPE_W*LANES-1:0] seq_tag_type;
  wire [PKD_DESC_IDX_W*LANES-1:0] seq_tag_desc;
  wire [LANES-1:0] seq_tag_bank;
  wire [LANES-1:0] seq_tag_fstart;
  wire [LANES-1:0] seq_tag_flast;
  wire [1:0] seq_bank_free;
  wire seq_primary_now;
  wire seq_byp_valid;
  wire [PKD_JOB_W-1:0] seq_byp_job;
  wire pp_byp_ready;
  wire [PKD_EVT_W-1:0] seq_evt_fb_window;
  wire seq_evt_fb_entry;
  wire seq_evt_mixed_fb;
  wire seq_evt_fb_redirect;
  wire seq_evt_no_bank;
  wire seq_evt_swap_refused;
  wire seq_frame_untaken;
  wire [PKD_DESC_IDX_W-1:0] seq_untaken_desc;
  wire seq_evt_frame_drop;
  wire [PKD_EVT_W-1:0] seq_evt_overflow;
  wire [32*SEQ_STAT_N-1:0] seq_stat;

  // Scratchpad and loader
  wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg;
  wire [32*SPAD_CTL_N-1:0] reg_spad_ctl;
  wire [SPAD_CTL_N-1:0] reg_spad_ctl_wr;
  wire [32*SPAD_STAT_N-1:0] spad_stat;
  wire [16*ROWS-1:0] spad_wt_rd_data;
  wire [PKD_PP_BIAS_W-1:0] spad_par_bias_i;
  wire [PKD_PP_BIAS_W-1:0] spad_par_bias_q;
  wire [PKD_PP_SCALE_W-1:0] spad_par_scale;
  wire [PKD_PP_SHIFT_W-1:0] spad_par_shift;
  wire [PKD_PP_ACT_W-1:0] spad_par_act;
  wire [PKD_PP_TAB_W-1:0] spad_tab_rd_data;
  wire [1:0] spad_bank_valid;
  wire spad_load_busy;
  wire [PKD_EVT_W-1:0] spad_evt_load_done;
  wire [PKD_EVT_W-1:0] spad_evt_load_err;
  wire [PKD_EVT_W-1:0] spad_evt_load_refused;
  wire spad_irq_load_done;
  wire spad_irq_load_err;
  wire spad_irq_load_refused;
  wire [PKD_EVT_W-1:0] spad_evt_cap_written;
  wire [PKD_EVT_W-1:0] spad_evt_cap_drop;
  wire [PKD_EVT_W-1:0] spad_evt_cap_err;
  wire spad_irq_cap_drop;
  wire spad_irq_cap_err;
  wire spad_irq_src_err;

  // Memory-sourced runs between the scratchpad and the sequencer
  wire spad_src_hold;
  wire spad_src_run;
  wire spad_src_valid;
  wire [63:0] spad_src_data;
  wire spad_src_tag;
  wire spad_src_tail;
  wire spad_src_last;
  wire seq_src_ready;
  wire seq_src_free;
  wire [PKD_EVT_W-1:0] seq_evt_src_err;
  wire spad_eq_valid;
  wire spad_eq_ready;
  wire [CNT_W-1:0] spad_eq_cnt;
  wire [PKD_EQ_W*LANES-1:0] spad_eq_i;
  wire [PKD_EQ_W*LANES-1:0] spad_eq_q;
  wire [LANES-1:0] spad_eq_erase;
  wire [PKD_TYPE_W*LANES-1:0] spad_eq_type;
  wire [PKD_DESC_IDX_W*LANES-1:0] spad_eq_desc;
  wire [LANES-1:0] spad_eq_bank;
  wire [LANES-1:0] spad_eq_fstart;
  wire [LANES-1:0] spad_eq_flast;
  wire [LANES-1:0] spad_eq_wlast;
  wire spad_irq_src_done;

  // Matrix engine and post-processing
  wire mxe_wt_rd_en;
  wire mxe_wt_rd_bank;
  wire [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  wire mxe_act_rd_en;
  wire mxe_act_rd_hid;
  wire mxe_act_rd_slot;
  wire mxe_act_rd_buf;
  wire [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  wire mxe_drn_valid;
  wire [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  wire [PKD_JOB_W-1:0] mxe_drn_job;
  wire [ACC_W*COLS-1:0] mxe_drn_acc_i;
  wire [ACC_W*COLS-1:0] mxe_drn_acc_q;
  wire pp_par_rd_en;
  wire pp_par_rd_bank;
  wire [PKD_MXE_LAYER_W-1:0] pp_par_rd_layer;
  wire [PKD_MXE_ROW_W-1:0] pp_par_rd_row;
  wire pp_tab_rd_en;
  wire pp_tab_rd_bank;
  wire [16*COLS-1:0] pp_act_rd_data;
  wire pp_eq_valid;
  wire dmap_eq_ready;
  wire [CNT_W-1:0] pp_eq_cnt;
  wire [PKD_EQ_W*LANES-1:0] pp_eq_i;
  wire [PKD_EQ_W*LANES-1:0] pp_eq_q;
  wire [LANES-1:0] pp_eq_erase;
  wire [PKD_TYPE_W*LANES-1:0] pp_eq_type;
  wire [PKD_DESC_IDX_W*LANES-1:0] pp_eq_desc;
  wire [LANES-1:0] pp_eq_bank;
  wire [LANES-1:0] pp_eq_fstart;
  wire [LANES-1:0] pp_eq_flast;
  wire [LANES-1:0] pp_eq_wlast;

  // Inference path registers and handshakes
  wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_cfg;
  wire [32*FSC_CTL_N-1:0] reg_fsc_ctl;
  wire [FSC_CTL_N-1:0] reg_fsc_ctl_wr;
  wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_cfg;
  wire [32*SEQ_CTL_N-1:0] reg_seq_ctl;
  wire [SEQ_CTL_N-1:0] reg_seq_ctl_wr;
  wire reg_cmt_seq;
  wire dmap_dist_valid;
  wire dmap_dist_bank;
  wire [23:0] dmap_dist_sum;
  wire [5:0] dmap_dist_cnt;
  wire [1:0] spad_load_req_bank;
  wire [2*PKD_BANK_LAYERS_W-1:0] spad_net_layers;
  wire [2*PKD_BANK_DESCS_W-1:0] spad_net_desc;
  wire mxe_job_ready;
  wire pp_done_valid;
  wire [PKD_JOB_W-1:0] pp_done_job;
  wire [1:0] pp_obuf_busy;
  wire [CNT_W-1:0] pp_tag_pop;

  // Outputs with no consumer in this release: the decimation chain has no control words, the
  // filter's overflow events and the idle flags are for checkers and later statistics
  // verilator lint_off UNUSEDSIGNAL
  wire [32*DEC_CTL_N-1:0] reg_dec_ctl;
  wire [DEC_CTL_N-1:0] reg_dec_ctl_wr;
  wire [PKD_EVT_W-1:0] seq_evt_erased;
  wire [PKD_EVT_W-1:0] mf_evt_ovf;
  wire mxe_idle;
  wire pp_idle;
  // verilator lint_on UNUSEDSIGNAL

  // Demapper events
  wire dmap_frame_done;
  wire dmap_frame_page;
  wire [PKD_DESC_IDX_W-1:0] dmap_frame_desc;
  wire [PKD_EVT_W-1:0] dmap_evt_erased;
  wire [PKD_EVT_W-1:0] dmap_evt_frames;

  // Status of the decimation chain, which has none
  wire [32*DEC_STAT_N-1:0] dec_stat;

  assign dec_stat = {32 * DEC_STAT_N{1'b0}};

  // Reset synchronizer
  pkd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Registers and statistics
  pkd_regs #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .irq                  (irq),
      .reg_fe_cfg           (reg_fe_cfg),
      .reg_fe_ctl           (reg_fe_ctl),
      .reg_fe_ctl_wr        (reg_fe_ctl_wr),
      .fe_stat              (fe_stat),
      .reg_dec_cfg          (reg_dec_cfg),
      .reg_dec_ctl          (reg_dec_ctl),
      .reg_dec_ctl_wr       (reg_dec_ctl_wr),
      .dec_stat             (dec_stat),
      .reg_mf_cfg           (reg_mf_cfg),
      .reg_mf_ctl           (reg_mf_ctl),
      .reg_mf_ctl_wr        (reg_mf_ctl_wr),
      .mf_stat              (mf_stat),
      .reg_str_cfg          (reg_str_cfg),
      .reg_str_ctl          (reg_str_ctl),
      .reg_str_ctl_wr       (reg_str_ctl_wr),
      .str_stat             (str_stat),
      .reg_fsc_cfg          (reg_fsc_cfg),
      .reg_fsc_ctl          (reg_fsc_ctl),
      .reg_fsc_ctl_wr       (reg_fsc_ctl_wr),
      .fsc_stat             (fsc_stat),
      .reg_seq_cfg          (reg_seq_cfg),
      .reg_seq_ctl          (reg_seq_ctl),
      .reg_seq_ctl_wr       (reg_seq_ctl_wr),
      .seq_stat             (seq_stat),
      .reg_spad_cfg         (reg_spad_cfg),
      .reg_spad_ctl         (reg_spad_ctl),
      .reg_spad_ctl_wr      (reg_spad_ctl_wr),
      .spad_stat            (spad_stat),
      .reg_dmap_cfg_p0      (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1      (reg_dmap_cfg_p1),
      .reg_frame_page       (reg_frame_page),
      .reg_dmap_ctl         (reg_dmap_ctl),
      .reg_dmap_ctl_wr      (reg_dmap_ctl_wr),
      .dmap_stat            (dmap_stat),
      .reg_cmt_front        (reg_cmt_front),
      .reg_cmt_frame        (reg_cmt_frame),
      .reg_cmt_seq          (reg_cmt_seq),
      .mf_blk               (mf_blk),
      .fsc_frame_safe       (fsc_frame_safe),
      .seq_idle             (seq_idle),
      .fsc_frame_start      (fsc_frame_start),
      .fsc_frame_page       (fsc_frame_page),
      .dmap_frame_done      (dmap_frame_done),
      .dmap_frame_page      (dmap_frame_page),
      .fsc_frame_untaken    (fsc_frame_untaken),
      .fsc_untaken_page     (fsc_untaken_page),
      .fe_evt_clip          (fe_evt_clip),
      .fe_evt_impulse       (fe_evt_impulse),
      .fe_evt_dropout       (fe_evt_dropout),
      .fe_evt_relearn       (fe_evt_relearn),
      .fe_input_idle        (fe_input_idle),
      .str_evt_skip         (str_evt_skip),
      .str_evt_insert       (str_evt_insert),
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
      .str_lock             (str_lock),
      .fsc_lock             (fsc_lock),
      .spad_bank_valid      (spad_bank_valid),
      .spad_load_busy       (spad_load_busy)
  );

  // Front end
  pkd_fe #(
      .LANES(LANES)
  ) u_fe (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .adc_valid     (adc_valid),
      .adc_i         (adc_i),
      .adc_q         (adc_q),
      .fe_smp_cnt    (fe_smp_cnt),
      .fe_smp_i      (fe_smp_i),
      .fe_smp_q      (fe_smp_q),
      .fe_smp_tag    (fe_smp_tag),
      .reg_fe_cfg    (reg_fe_cfg),
      .reg_fe_ctl    (reg_fe_ctl),
      .reg_fe_ctl_wr (reg_fe_ctl_wr),
      .reg_dec_stages(reg_dec_cfg[PKD_DEC_STAGES_LSB+:PKD_DEC_STAGES_W]),
      .fsc_ref_hold  (fsc_ref_hold),
      .fsc_ref_grp   (fsc_ref_grp),
      .fe_ref_grp    (fe_ref_grp),
      .fe_input_idle (fe_input_idle),
      .fe_stat       (fe_stat),
      .fe_evt_clip   (fe_evt_clip),
      .fe_evt_impulse(fe_evt_impulse),
      .fe_evt_dropout(fe_evt_dropout),
      .fe_evt_relearn(fe_evt_relearn)
  );

  // Decimation
  pkd_dec #(
      .LANES(LANES)
  ) u_dec (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .fe_smp_cnt    (fe_smp_cnt),
      .fe_smp_i      (fe_smp_i),
      .fe_smp_q      (fe_smp_q),
      .fe_smp_tag    (fe_smp_tag),
      .reg_dec_cfg   (reg_dec_cfg),
      .dec_smp_cnt   (dec_smp_cnt),
      .dec_smp_i     (dec_smp_i),
      .dec_smp_q     (dec_smp_q),
      .dec_smp_tag   (dec_smp_tag),
      .dec_map_from  (dec_map_from),
      .dec_map_base  (dec_map_base),
      .dec_map_stages(dec_map_stages)
  );

  // Matched filter
  pkd_mf #(
      .LANES(LANES)
  ) u_mf (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .dec_smp_cnt  (dec_smp_cnt),
      .dec_smp_i    (dec_smp_i),
      .dec_smp_q    (dec_smp_q),
      .dec_smp_tag  (dec_smp_tag),
      .mf_smp_cnt   (mf_smp_cnt),
      .mf_smp_i     (mf_smp_i),
      .mf_smp_q     (mf_smp_q),
      .mf_smp_tag   (mf_smp_tag),
      .reg_mf_cfg   (reg_mf_cfg),
      .reg_mf_ctl   (reg_mf_ctl),
      .reg_mf_ctl_wr(reg_mf_ctl_wr),
      .mf_stat      (mf_stat),
      .mf_evt_ovf   (mf_evt_ovf),
      .mf_blk       (mf_blk),
      .reg_cmt_front(reg_cmt_front),
      .fe_input_idle(fe_input_idle),
      .mf_input_idle(mf_input_idle)
  );

  // Timing recovery
  pkd_str #(
      .LANES(LANES)
  ) u_str (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .mf_smp_cnt    (mf_smp_cnt),
      .mf_smp_i      (mf_smp_i),
      .mf_smp_q      (mf_smp_q),
      .mf_smp_tag    (mf_smp_tag),
      .mf_input_idle (mf_input_idle),
      .str_input_idle(str_input_idle),
      .str_t2_cnt    (str_t2_cnt),
      .str_t2_i      (str_t2_i),
      .str_t2_q      (str_t2_q),
      .str_t2_tag    (str_t2_tag),
      .str_t2_mid    (str_t2_mid),
      .str_t2_slip   (str_t2_slip),
      .str_t2_at     (str_t2_at),
      .str_lock      (str_lock),
      .reg_str_cfg   (reg_str_cfg),
      .reg_str_ctl   (reg_str_ctl),
      .reg_str_ctl_wr(reg_str_ctl_wr),
      .str_stat      (str_stat),
      .str_evt_skip  (str_evt_skip),
      .str_evt_insert(str_evt_insert)
  );

  // Frame sync and carrier recovery
  pkd_fsc #(
      .LANES(LANES)
  ) u_fsc (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .str_t2_cnt         (str_t2_cnt),
      .str_t2_i           (str_t2_i),
      .str_t2_q           (str_t2_q),
      .str_t2_tag         (str_t2_tag),
      .str_t2_mid         (str_t2_mid),
      .str_t2_slip        (str_t2_slip),
      .str_lock           (str_lock),
      .str_t2_at          (str_t2_at),
      .dec_map_from       (dec_map_from),
      .dec_map_base       (dec_map_base),
      .dec_map_stages     (dec_map_stages),
      .fe_ref_grp         (fe_ref_grp),
      .str_input_idle     (str_input_idle),
      .fsc_t2_cnt         (fsc_t2_cnt),
      .fsc_t2_i           (fsc_t2_i),
      .fsc_t2_q           (fsc_t2_q),
      .fsc_t2_tag         (fsc_t2_tag),
      .fsc_t2_mid         (fsc_t2_mid),
      .fsc_t2_slip        (fsc_t2_slip),
      .fsc_t2_type        (fsc_t2_type),
      .fsc_t2_pos         (fsc_t2_pos),
      .fsc_t2_desc        (fsc_t2_desc),
      .fsc_lock           (fsc_lock),
      .fsc_tentative      (fsc_tentative),
      .fsc_desc_tab       (fsc_desc_tab),
      .fsc_seg_tab        (fsc_seg_tab),
      .reg_fsc_cfg        (reg_fsc_cfg),
      .reg_fsc_ctl        (reg_fsc_ctl),
      .reg_fsc_ctl_wr     (reg_fsc_ctl_wr),
      .fsc_stat           (fsc_stat),
      .reg_dmap_cfg_p0    (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1    (reg_dmap_cfg_p1),
      .reg_frame_page     (reg_frame_page),
      .reg_cmt_frame      (reg_cmt_frame),
      .fsc_frame_safe     (fsc_frame_safe),
      .fsc_ref_hold       (fsc_ref_hold),
      .fsc_ref_grp        (fsc_ref_grp),
      .fsc_frame_start    (fsc_frame_start),
      .fsc_frame_page     (fsc_frame_page),
      .fsc_nvar           (fsc_nvar),
      .fsc_nvar_valid     (fsc_nvar_valid),
      .fsc_evt_lock       (fsc_evt_lock),
      .fsc_evt_unlock     (fsc_evt_unlock),
      .fsc_evt_cycle_slip (fsc_evt_cycle_slip),
      .fsc_evt_unconfirmed(fsc_evt_unconfirmed),
      .fsc_evt_frame_drop (fsc_evt_frame_drop),
      .fsc_evt_seg_erase  (fsc_evt_seg_erase),
      .dmap_frame_done    (dmap_frame_done),
      .dmap_frame_desc    (dmap_frame_desc),
      .seq_frame_untaken  (seq_frame_untaken),
      .seq_untaken_desc   (seq_untaken_desc),
      .fsc_frame_untaken  (fsc_frame_untaken),
      .fsc_untaken_page   (fsc_untaken_page)
  );

  // Input-window capture between the sequencer and the scratchpad
  wire spad_cap_in_on;
  wire seq_cap_valid;
  wire [63:0] seq_cap_data;
  wire seq_cap_last;
  wire seq_cap_void;
  wire seq_cap_zero;
  wire seq_cap_erased;
  wire seq_cap_bank;
  wire [PKD_DESC_IDX_W-1:0] seq_cap_desc;
  wire seq_cap_fstart;

  // Inference sequencer
  pkd_seq #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_seq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .fsc_t2_cnt          (fsc_t2_cnt),
      .fsc_t2_i            (fsc_t2_i),
      .fsc_t2_q            (fsc_t2_q),
      .fsc_t2_tag          (fsc_t2_tag),
      .fsc_t2_mid          (fsc_t2_mid),
      .fsc_t2_slip         (fsc_t2_slip),
      .fsc_t2_type         (fsc_t2_type),
      .fsc_t2_pos          (fsc_t2_pos),
      .fsc_t2_desc         (fsc_t2_desc),
      .fsc_lock            (fsc_lock),
      .fsc_tentative       (fsc_tentative),
      .fsc_desc_tab        (fsc_desc_tab),
      .reg_fsc_cfg         (reg_fsc_cfg),
      .reg_seq_cfg         (reg_seq_cfg),
      .reg_seq_ctl         (reg_seq_ctl),
      .reg_seq_ctl_wr      (reg_seq_ctl_wr),
      .reg_cmt_seq         (reg_cmt_seq),
      .seq_stat            (seq_stat),
      .seq_idle            (seq_idle),
      .seq_job_valid       (seq_job_valid),
      .seq_job             (seq_job),
      .mxe_job_ready       (mxe_job_ready),
      .mxe_act_rd_en       (mxe_act_rd_en),
      .mxe_act_rd_hid      (mxe_act_rd_hid),
      .mxe_act_rd_slot     (mxe_act_rd_slot),
      .mxe_act_rd_buf      (mxe_act_rd_buf),
      .mxe_act_rd_row      (mxe_act_rd_row),
      .seq_act_rd_data     (seq_act_rd_data),
      .pp_done_valid       (pp_done_valid),
      .pp_done_job         (pp_done_job),
      .pp_obuf_busy        (pp_obuf_busy),
      .seq_tag_cnt         (seq_tag_cnt),
      .seq_tag_erase       (seq_tag_erase),
      .seq_tag_type        (seq_tag_type),
      .seq_tag_desc        (seq_tag_desc),
      .seq_tag_bank        (seq_tag_bank),
      .seq_tag_fstart      (seq_tag_fstart),
      .seq_tag_flast       (seq_tag_flast),
      .pp_tag_pop          (pp_tag_pop),
      .seq_byp_valid       (seq_byp_valid),
      .seq_byp_job         (seq_byp_job),
      .pp_byp_ready        (pp_byp_ready),
      .pp_eq_valid         (pp_eq_valid),
      .spad_eq_valid       (spad_eq_valid),
      .dmap_dist_valid     (dmap_dist_valid),
      .dmap_dist_bank      (dmap_dist_bank),
      .dmap_dist_sum       (dmap_dist_sum),
      .dmap_dist_cnt       (dmap_dist_cnt),
      .spad_bank_valid     (spad_bank_valid),
      .spad_load_req_bank  (spad_load_req_bank),
      .spad_net_layers     (spad_net_layers),
      .spad_net_desc       (spad_net_desc),
      .seq_bank_free       (seq_bank_free),
      .seq_primary_now     (seq_primary_now),
      .seq_evt_overflow    (seq_evt_overflow),
      .seq_evt_erased      (seq_evt_erased),
      .seq_evt_fb_window   (seq_evt_fb_window),
      .seq_evt_fb_entry    (seq_evt_fb_entry),
      .seq_evt_mixed_fb    (seq_evt_mixed_fb),
      .seq_evt_fb_redirect (seq_evt_fb_redirect),
      .seq_evt_no_bank     (seq_evt_no_bank),
      .seq_evt_swap_refused(seq_evt_swap_refused),
      .spad_cap_in_on      (spad_cap_in_on),
      .seq_cap_valid       (seq_cap_valid),
      .seq_cap_data        (seq_cap_data),
      .seq_cap_last        (seq_cap_last),
      .seq_cap_void        (seq_cap_void),
      .seq_cap_zero        (seq_cap_zero),
      .seq_cap_erased      (seq_cap_erased),
      .seq_cap_bank        (seq_cap_bank),
      .seq_cap_desc        (seq_cap_desc),
      .seq_cap_fstart      (seq_cap_fstart),
      .spad_src_hold       (spad_src_hold),
      .spad_src_run        (spad_src_run),
      .spad_src_valid      (spad_src_valid),
      .spad_src_data       (spad_src_data),
      .spad_src_tag        (spad_src_tag),
      .spad_src_tail       (spad_src_tail),
      .spad_src_last       (spad_src_last),
      .seq_src_ready       (seq_src_ready),
      .seq_src_free        (seq_src_free),
      .seq_evt_src_err     (seq_evt_src_err),
      .seq_frame_untaken   (seq_frame_untaken),
      .seq_untaken_desc    (seq_untaken_desc),
      .seq_evt_frame_drop  (seq_evt_frame_drop)
  );

  // Scratchpad and loader
  pkd_spad #(
      .LANES(LANES),
      .ROWS (ROWS)
  ) u_spad (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .reg_spad_cfg         (reg_spad_cfg),
      .reg_spad_ctl         (reg_spad_ctl),
      .reg_spad_ctl_wr      (reg_spad_ctl_wr),
      .spad_stat            (spad_stat),
      .reg_seq_k1           (reg_seq_cfg[PKD_SEQ_K1_LSB+:PKD_SEQ_K1_W]),
      .reg_seq_step         (reg_seq_cfg[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W]),
      .reg_seq_primary      (seq_primary_now),
      .reg_cmt_seq          (reg_cmt_seq),
      .fsc_desc_tab         (fsc_desc_tab),
      .pp_eq_valid          (pp_eq_valid),
      .dmap_eq_ready        (dmap_eq_ready),
      .pp_eq_cnt            (pp_eq_cnt),
      .pp_eq_i              (pp_eq_i),
      .pp_eq_q              (pp_eq_q),
      .pp_eq_erase          (pp_eq_erase),
      .pp_eq_type           (pp_eq_type),
      .pp_eq_desc           (pp_eq_desc),
      .pp_eq_bank           (pp_eq_bank),
      .pp_eq_fstart         (pp_eq_fstart),
      .pp_eq_flast          (pp_eq_flast),
      .pp_eq_wlast          (pp_eq_wlast),
      .seq_cap_valid        (seq_cap_valid),
      .seq_cap_data         (seq_cap_data),
      .seq_cap_last         (seq_cap_last),
      .seq_cap_void         (seq_cap_void),
      .seq_cap_zero         (seq_cap_zero),
      .seq_cap_erased       (seq_cap_erased),
      .seq_cap_bank         (seq_cap_bank),
      .seq_cap_desc         (seq_cap_desc),
      .seq_cap_fstart       (seq_cap_fstart),
      .spad_cap_in_on       (spad_cap_in_on),
      .seq_idle             (seq_idle),
      .seq_src_free         (seq_src_free),
      .seq_src_ready        (seq_src_ready),
      .spad_src_hold        (spad_src_hold),
      .spad_src_run         (spad_src_run),
      .spad_src_valid       (spad_src_valid),
      .spad_src_data        (spad_src_data),
      .spad_src_tag         (spad_src_tag),
      .spad_src_tail        (spad_src_tail),
      .spad_src_last        (spad_src_last),
      .spad_eq_valid        (spad_eq_valid),
      .spad_eq_ready        (spad_eq_ready),
      .spad_eq_cnt          (spad_eq_cnt),
      .spad_eq_i            (spad_eq_i),
      .spad_eq_q            (spad_eq_q),
      .spad_eq_erase        (spad_eq_erase),
      .spad_eq_type         (spad_eq_type),
      .spad_eq_desc         (spad_eq_desc),
      .spad_eq_bank         (spad_eq_bank),
      .spad_eq_fstart       (spad_eq_fstart),
      .spad_eq_flast        (spad_eq_flast),
      .spad_eq_wlast        (spad_eq_wlast),
      .spad_irq_src_done    (spad_irq_src_done),
      .mxe_wt_rd_en         (mxe_wt_rd_en),
      .mxe_wt_rd_bank       (mxe_wt_rd_bank),
      .mxe_wt_rd_addr       (mxe_wt_rd_addr),
      .spad_wt_rd_data      (spad_wt_rd_data),
      .pp_par_rd_en         (pp_par_rd_en),
      .pp_par_rd_bank       (pp_par_rd_bank),
      .pp_par_rd_layer      (pp_par_rd_layer),
      .pp_par_rd_row        (pp_par_rd_row),
      .spad_par_bias_i      (spad_par_bias_i),
      .spad_par_bias_q      (spad_par_bias_q),
      .spad_par_scale       (spad_par_scale),
      .spad_par_shift       (spad_par_shift),
      .spad_par_act         (spad_par_act),
      .pp_tab_rd_en         (pp_tab_rd_en),
      .pp_tab_rd_bank       (pp_tab_rd_bank),
      .spad_tab_rd_data     (spad_tab_rd_data),
      .spad_load_req_bank   (spad_load_req_bank),
      .seq_bank_free        (seq_bank_free),
      .spad_bank_valid      (spad_bank_valid),
      .spad_load_busy       (spad_load_busy),
      .spad_net_layers      (spad_net_layers),
      .spad_net_desc        (spad_net_desc),
      .spad_evt_load_done   (spad_evt_load_done),
      .spad_evt_load_err    (spad_evt_load_err),
      .spad_evt_load_refused(spad_evt_load_refused),
      .spad_irq_load_done   (spad_irq_load_done),
      .spad_irq_load_err    (spad_irq_load_err),
      .spad_irq_load_refused(spad_irq_load_refused),
      .spad_evt_cap_written (spad_evt_cap_written),
      .spad_evt_cap_drop    (spad_evt_cap_drop),
      .spad_evt_cap_err     (spad_evt_cap_err),
      .spad_irq_cap_drop    (spad_irq_cap_drop),
      .spad_irq_cap_err     (spad_irq_cap_err),
      .spad_irq_src_err     (spad_irq_src_err)
  );

  // Matrix engine
  pkd_mxe #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_mxe (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .seq_job_valid  (seq_job_valid),
      .seq_job        (seq_job),
      .mxe_job_ready  (mxe_job_ready),
      .mxe_wt_rd_en   (mxe_wt_rd_en),
      .mxe_wt_rd_bank (mxe_wt_rd_bank),
      .mxe_wt_rd_addr (mxe_wt_rd_addr),
      .spad_wt_rd_data(spad_wt_rd_data),
      .mxe_act_rd_en  (mxe_act_rd_en),
      .mxe_act_rd_hid (mxe_act_rd_hid),
      .mxe_act_rd_slot(mxe_act_rd_slot),
      .mxe_act_rd_buf (mxe_act_rd_buf),
      .mxe_act_rd_row (mxe_act_rd_row),
      .seq_act_rd_data(seq_act_rd_data),
      .pp_act_rd_data (pp_act_rd_data),
      .mxe_drn_valid  (mxe_drn_valid),
      .mxe_drn_row    (mxe_drn_row),
      .mxe_drn_job    (mxe_drn_job),
      .mxe_drn_acc_i  (mxe_drn_acc_i),
      .mxe_drn_acc_q  (mxe_drn_acc_q),
      .mxe_idle       (mxe_idle)
  );

  // Post-processing and output buffer
  pkd_pp #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_pp (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .mxe_drn_valid   (mxe_drn_valid),
      .mxe_drn_row     (mxe_drn_row),
      .mxe_drn_job     (mxe_drn_job),
      .mxe_drn_acc_i   (mxe_drn_acc_i),
      .mxe_drn_acc_q   (mxe_drn_acc_q),
      .pp_par_rd_en    (pp_par_rd_en),
      .pp_par_rd_bank  (pp_par_rd_bank),
      .pp_par_rd_layer (pp_par_rd_layer),
      .pp_par_rd_row   (pp_par_rd_row),
      .spad_par_bias_i (spad_par_bias_i),
      .spad_par_bias_q (spad_par_bias_q),
      .spad_par_scale  (spad_par_scale),
      .spad_par_shift  (spad_par_shift),
      .spad_par_act    (spad_par_act),
      .pp_tab_rd_en    (pp_tab_rd_en),
      .pp_tab_rd_bank  (pp_tab_rd_bank),
      .spad_tab_rd_data(spad_tab_rd_data),
      .mxe_act_rd_en   (mxe_act_rd_en),
      .mxe_act_rd_hid  (mxe_act_rd_hid),
      .mxe_act_rd_slot (mxe_act_rd_slot),
      .mxe_act_rd_buf  (mxe_act_rd_buf),
      .mxe_act_rd_row  (mxe_act_rd_row),
      .pp_act_rd_data  (pp_act_rd_data),
      .pp_done_valid   (pp_done_valid),
      .pp_done_job     (pp_done_job),
      .pp_obuf_busy    (pp_obuf_busy),
      .pp_idle         (pp_idle),
      .seq_byp_valid   (seq_byp_valid),
      .seq_byp_job     (seq_byp_job),
      .pp_byp_ready    (pp_byp_ready),
      .seq_tag_cnt     (seq_tag_cnt),
      .seq_tag_erase   (seq_tag_erase),
      .seq_tag_type    (seq_tag_type),
      .seq_tag_desc    (seq_tag_desc),
      .seq_tag_bank    (seq_tag_bank),
      .seq_tag_fstart  (seq_tag_fstart),
      .seq_tag_flast   (seq_tag_flast),
      .pp_tag_pop      (pp_tag_pop),
      .pp_eq_valid     (pp_eq_valid),
      .dmap_eq_ready   (spad_eq_ready),
      .pp_eq_cnt       (pp_eq_cnt),
      .pp_eq_i         (pp_eq_i),
      .pp_eq_q         (pp_eq_q),
      .pp_eq_erase     (pp_eq_erase),
      .pp_eq_type      (pp_eq_type),
      .pp_eq_desc      (pp_eq_desc),
      .pp_eq_bank      (pp_eq_bank),
      .pp_eq_fstart    (pp_eq_fstart),
      .pp_eq_flast     (pp_eq_flast),
      .pp_eq_wlast     (pp_eq_wlast)
  );

  // Soft demapper
  pkd_dmap #(
      .LANES(LANES)
  ) u_dmap (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .pp_eq_valid      (spad_eq_valid),
      .dmap_eq_ready    (dmap_eq_ready),
      .pp_eq_cnt        (spad_eq_cnt),
      .pp_eq_i          (spad_eq_i),
      .pp_eq_q          (spad_eq_q),
      .pp_eq_erase      (spad_eq_erase),
      .pp_eq_type       (spad_eq_type),
      .pp_eq_desc       (spad_eq_desc),
      .pp_eq_bank       (spad_eq_bank),
      .pp_eq_fstart     (spad_eq_fstart),
      .pp_eq_flast      (spad_eq_flast),
      .pp_eq_wlast      (spad_eq_wlast),
      .fsc_desc_tab     (fsc_desc_tab),
      .fsc_seg_tab      (fsc_seg_tab),
      .reg_dmap_cfg_p0  (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1  (reg_dmap_cfg_p1),
      .reg_cmt_frame    (reg_cmt_frame),
      .reg_frame_page   (reg_frame_page),
      .reg_dmap_ctl     (reg_dmap_ctl),
      .reg_dmap_ctl_wr  (reg_dmap_ctl_wr),
      .dmap_stat        (dmap_stat),
      .fsc_nvar         (fsc_nvar),
      .fsc_nvar_valid   (fsc_nvar_valid),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .dmap_dist_valid  (dmap_dist_valid),
      .dmap_dist_bank   (dmap_dist_bank),
      .dmap_dist_sum    (dmap_dist_sum),
      .dmap_dist_cnt    (dmap_dist_cnt),
      .dmap_frame_done  (dmap_frame_done),
      .dmap_frame_page  (dmap_frame_page),
      .dmap_frame_desc  (dmap_frame_desc),
      .dmap_evt_erased  (dmap_evt_erased),
      .dmap_evt_frames  (dmap_evt_frames)
  );

endmodule
