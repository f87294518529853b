// Scratchpad and loader

module pkd_spad #(
    parameter integer LANES = 4,
    parameter integer ROWS  = 32
) (
    clk,
    rst_n,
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
    reg_spad_cfg,
    reg_spad_ctl,
    reg_spad_ctl_wr,
    spad_stat,
    reg_seq_k1,
    reg_seq_step,
    reg_seq_primary,
    reg_cmt_seq,
    fsc_desc_tab,
    pp_eq_valid,
    dmap_eq_ready,
    pp_eq_cnt,
    pp_eq_i,
    pp_eq_q,
    pp_eq_erase,
    pp_eq_type,
    pp_eq_desc,
    pp_eq_bank,
    pp_eq_fstart,
    pp_eq_flast,
    pp_eq_wlast,
    seq_cap_valid,
    seq_cap_data,
    seq_cap_last,
    seq_cap_void,
    seq_cap_zero,
    seq_cap_erased,
    seq_cap_bank,
    seq_cap_desc,
    seq_cap_fstart,
    spad_cap_in_on,
    seq_idle,
    seq_src_free,
    seq_src_ready,
    spad_src_hold,
    spad_src_run,
    spad_src_valid,
    spad_src_data,
    spad_src_tag,
    spad_src_tail,
    spad_src_last,
    spad_eq_valid,
    spad_eq_ready,
    spad_eq_cnt,
    spad_eq_i,
    spad_eq_q,
    spad_eq_erase,
    spad_eq_type,
    spad_eq_desc,
    spad_eq_bank,
    spad_eq_fstart,
    spad_eq_flast,
    spad_eq_wlast,
    spad_irq_src_done,
    mxe_wt_rd_en,
    mxe_wt_rd_bank,
    mxe_wt_rd_addr,
    spad_wt_rd_data,
    pp_par_rd_en,
    pp_par_rd_bank,
    pp_par_rd_layer,
    pp_par_rd_row,
    spad_par_bias_i,
    spad_par_bias_q,
    spad_par_scale,
    spad_par_shift,
    spad_par_act,
    pp_tab_rd_en,
    pp_tab_rd_bank,
    spad_tab_rd_data,
    spad_load_req_bank,
    seq_bank_free,
    spad_bank_valid,
    spad_load_busy,
    spad_net_layers,
    spad_net_desc,
    spad_evt_load_done,
    spad_evt_load_err,
    spad_evt_load_refused,
    spad_irq_load_done,
    spad_irq_load_err,
    spad_irq_load_refused,
    spad_evt_cap_written,
    spad_evt_cap_drop,
    spad_evt_cap_err,
    spad_irq_cap_drop,
    spad_irq_cap_err,
    spad_irq_src_err
);

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam integer WORD_W = PKD_MXE_CPLX_W * ROWS;
  localparam integer STRB_W = PKD_MAXI_DATA_W / 8;
  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;

  input wire clk;
  input wire rst_n;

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
  output wire [STRB_W-1:0] m_axi_wstrb;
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

  // Registers
  input wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg;
  input wire [32*PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl;
  input wire [PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl_wr;
  output wire [32*PKD_SPAD_STAT_WORDS-1:0] spad_stat;
  input wire [PKD_SEQ_K1_W-1:0] reg_seq_k1;
  input wire [PKD_SEQ_STEP_W-1:0] reg_seq_step;
  input wire reg_seq_primary;
  input wire reg_cmt_seq;
  input wire [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;

  // Output-buffer stream to the demapper, tapped for capture
  input wire pp_eq_valid;
  input wire dmap_eq_ready;
  input wire [CNT_W-1:0] pp_eq_cnt;
  input wire [PKD_EQ_W*LANES-1:0] pp_eq_i;
  input wire [PKD_EQ_W*LANES-1:0] pp_eq_q;
  input wire [LANES-1:0] pp_eq_erase;
  input wire [PKD_TYPE_W*LANES-1:0] pp_eq_type;
  input wire [PKD_DESC_IDX_W*LANES-1:0] pp_eq_desc;
  input wire [LANES-1:0] pp_eq_bank;
  input wire [LANES-1:0] pp_eq_fstart;
  input wire [LANES-1:0] pp_eq_flast;
  input wire [LANES-1:0] pp_eq_wlast;

  // Window-store words of input capture
  input wire seq_cap_valid;
  input wire [63:0] seq_cap_data;
  input wire seq_cap_last;
  input wire seq_cap_void;
  input wire seq_cap_zero;
  input wire seq_cap_erased;
  input wire seq_cap_bank;
  input wire [PKD_DESC_IDX_W-1:0] seq_cap_desc;
  input wire seq_cap_fstart;
  output wire spad_cap_in_on;

  // Memory-sourced runs
  input wire seq_idle;
  input wire seq_src_free;
  input wire seq_src_ready;
  output wire spad_src_hold;
  output wire spad_src_run;
  output wire spad_src_valid;
  output wire [63:0] spad_src_data;
  output wire spad_src_tag;
  output wire spad_src_tail;
  output wire spad_src_last;
  output wire spad_irq_src_done;

  // Output-buffer stream to the demapper, held from it during a run
  output wire spad_eq_valid;
  output wire spad_eq_ready;
  output wire [CNT_W-1:0] spad_eq_cnt;
  output wire [PKD_EQ_W*LANES-1:0] spad_eq_i;
  output wire [PKD_EQ_W*LANES-1:0] spad_eq_q;
  output wire [LANES-1:0] spad_eq_erase;
  output wire [PKD_TYPE_W*LANES-1:0] spad_eq_type;
  output wire [PKD_DESC_IDX_W*LANES-1:0] spad_eq_desc;
  output wire [LANES-1:0] spad_eq_bank;
  output wire [LANES-1:0] spad_eq_fstart;
  output wire [LANES-1:0] spad_eq_flast;
  output wire [LANES-1:0] spad_eq_wlast;

  // Engine weight port
  input wire mxe_wt_rd_en;
  input wire mxe_wt_rd_bank;
  input wire [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  output wire [WORD_W-1:0] spad_wt_rd_data;

  // Post-processing parameter and table ports
  input wire pp_par_rd_en;
  input wire pp_par_rd_bank;
  input wire [PKD_MXE_LAYER_W-1:0] pp_par_rd_layer;
  input wire [PKD_MXE_ROW_W-1:0] pp_par_rd_row;
  output wire [PKD_PP_BIAS_W-1:0] spad_par_bias_i;
  output wire [PKD_PP_BIAS_W-1:0] spad_par_bias_q;
  output wire [PKD_PP_SCALE_W-1:0] spad_par_scale;
  output wire [PKD_PP_SHIFT_W-1:0] spad_par_shift;
  output wire [PKD_PP_ACT_W-1:0] spad_par_act;
  input wire pp_tab_rd_en;
  input wire pp_tab_rd_bank;
  output wire [PKD_PP_TAB_W-1:0] spad_tab_rd_data;

  // Bank ownership
  output wire [1:0] spad_load_req_bank;
  input wire [1:0] seq_bank_free;
  output wire [1:0] spad_bank_valid;
  output wire spad_load_busy;
  output wire [2*PKD_BANK_LAYERS_W-1:0] spad_net_layers;
  output wire [2*PKD_BANK_DESCS_W-1:0] spad_net_desc;

  // Events and interrupts
  output wire [PKD_EVT_W-1:0] spad_evt_load_done;
  output wire [PKD_EVT_W-1:0] spad_evt_load_err;
  output wire [PKD_EVT_W-1:0] spad_evt_load_refused;
  output wire spad_irq_load_done;
  output wire spad_irq_load_err;
  output wire spad_irq_load_refused;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_written;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_drop;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_err;
  output wire spad_irq_cap_drop;
  output wire spad_irq_cap_err;
  output wire spad_irq_src_err;

  // The loader and source read only their own settings
  // verilator lint_off UNUSEDSIGNAL
  wire spad_cfg_unused = ^{reg_spad_cfg, reg_spad_ctl, m_axi_bid};
  // verilator lint_on UNUSEDSIGNAL

  // Drive the fixed fields of the write channels
  assign m_axi_awid = PKD_MAXI_ID_CAPTURE;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wstrb = {STRB_W{1'b1}};

  // Load requests from the control word
  wire spad_req = reg_spad_ctl_wr[PKD_SPAD_LOAD_START_LSB/32]
                && reg_spad_ctl[PKD_SPAD_LOAD_START_LSB];
  wire spad_req_bank = reg_spad_ctl[PKD_SPAD_LOAD_BANK_LSB];
  wire [PKD_MAXI_ADDR_W-1:0] spad_req_addr = {
    reg_spad_ctl[PKD_SPAD_LOAD_ADDR_LSB+:PKD_SPAD_LOAD_ADDR_W], 6'd0
  };

  // Loader control and bank ownership
  wire spad_rd_start;
  wire [PKD_MAXI_ADDR_W-1:0] spad_base;
  wire [1:0] spad_own;
  wire spad_target;
  wire [3:0] spad_result;
  wire spad_rd_beat_s1;
  wire [PKD_BANK_IDX_W-1:0] spad_rd_idx_s1;
  wire [PKD_BANK_BEAT_W-1:0] spad_rd_data_s1;
  wire [PKD_BANK_BEAT_W-1:0] spad_rd_tab_s1;
  wire spad_rd_err;
  wire spad_rd_done;
  wire [1:0] spad_bank_magic_ok;

  pkd_spad_load #(
      .ROWS(ROWS)
  ) u_load (
      .clk                  (clk),
      .rst_n                (rst_n),
      .spad_req             (spad_req),
      .spad_req_bank        (spad_req_bank),
      .spad_req_addr        (spad_req_addr),
      .reg_seq_primary      (reg_seq_primary),
      .reg_seq_k1           (reg_seq_k1),
      .reg_seq_step         (reg_seq_step),
      .seq_bank_free        (seq_bank_free),
      .spad_net_layers      (spad_net_layers),
      .spad_net_desc        (spad_net_desc),
      .spad_bank_magic_ok   (spad_bank_magic_ok),
      .spad_rd_err          (spad_rd_err),
      .spad_rd_done         (spad_rd_done),
      .spad_rd_start        (spad_rd_start),
      .spad_base            (spad_base),
      .spad_own             (spad_own),
      .spad_target          (spad_target),
      .spad_result          (spad_result),
      .spad_load_req_bank   (spad_load_req_bank),
      .spad_load_busy       (spad_load_busy),
      .spad_bank_valid      (spad_bank_valid),
      .spad_evt_load_done   (spad_evt_load_done),
      .spad_evt_load_err    (spad_evt_load_err),
      .spad_evt_load_refused(spad_evt_load_refused),
      .spad_irq_load_done   (spad_irq_load_done),
      .spad_irq_load_err    (spad_irq_load_err),
      .spad_irq_load_refused(spad_irq_load_refused)
  );

  // Capture, memory-sourced runs and the equalized-stream slice
  wire [PKD_SPAD_CAP_BASE_W-1:0] spad_cap_ptr;
  wire [31:0] spad_cap_seq;
  wire spad_cap_stopped;
  wire spad_cap_busy;
  wire [PKD_SPAD_SRC_RESULT_W-1:0] spad_src_result;
  wire spad_src_arvalid;
  wire [PKD_MAXI_ADDR_W-1:0] spad_src_araddr;
  wire [7:0] spad_src_arlen;
  wire spad_src_arready;
  wire spad_src_rready;
  wire spad_src_req = reg_spad_ctl_wr[PKD_SPAD_SRC_START_LSB/32]
                    && reg_spad_ctl[PKD_SPAD_SRC_START_LSB];

  pkd_spad_stream #(
      .LANES(LANES)
  ) u_stream (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spad_cap_mode       (reg_spad_cfg[PKD_SPAD_CAP_MODE_LSB+:PKD_SPAD_CAP_MODE_W]),
      .spad_cap_base       (reg_spad_cfg[PKD_SPAD_CAP_BASE_LSB+:PKD_SPAD_CAP_BASE_W]),
      .spad_cap_size       (reg_spad_cfg[PKD_SPAD_CAP_SIZE_LSB+:PKD_SPAD_CAP_SIZE_W]),
      .spad_cap_rd         (reg_spad_ctl[PKD_SPAD_CAP_RD_LSB+:PKD_SPAD_CAP_RD_W]),
      .spad_src_base       (reg_spad_cfg[PKD_SPAD_SRC_BASE_LSB+:PKD_SPAD_SRC_BASE_W]),
      .spad_src_count      (reg_spad_cfg[PKD_SPAD_SRC_COUNT_LSB+:PKD_SPAD_SRC_COUNT_W]),
      .spad_src_req        (spad_src_req),
      .reg_seq_k1          (reg_seq_k1),
      .reg_seq_step        (reg_seq_step),
      .reg_cmt_seq         (reg_cmt_seq),
      .fsc_desc_tab        (fsc_desc_tab),
      .pp_eq_valid         (pp_eq_valid),
      .dmap_eq_ready       (dmap_eq_ready),
      .pp_eq_cnt           (pp_eq_cnt),
      .pp_eq_i             (pp_eq_i),
      .pp_eq_q             (pp_eq_q),
      .pp_eq_erase         (pp_eq_erase),
      .pp_eq_type          (pp_eq_type),
      .pp_eq_desc          (pp_eq_desc),
      .pp_eq_bank          (pp_eq_bank),
      .pp_eq_fstart        (pp_eq_fstart),
      .pp_eq_flast         (pp_eq_flast),
      .pp_eq_wlast         (pp_eq_wlast),
      .spad_eq_valid       (spad_eq_valid),
      .spad_eq_ready       (spad_eq_ready),
      .spad_eq_cnt         (spad_eq_cnt),
      .spad_eq_i           (spad_eq_i),
      .spad_eq_q           (spad_eq_q),
      .spad_eq_erase       (spad_eq_erase),
      .spad_eq_type        (spad_eq_type),
      .spad_eq_desc        (spad_eq_desc),
      .spad_eq_bank        (spad_eq_bank),
      .spad_eq_fstart      (spad_eq_fstart),
      .spad_eq_flast       (spad_eq_flast),
      .spad_eq_wlast       (spad_eq_wlast),
      .seq_cap_valid       (seq_cap_valid),
      .seq_cap_data        (seq_cap_data),
      .seq_cap_last        (seq_cap_last),
      .seq_cap_void        (seq_cap_void),
      .seq_cap_zero        (seq_cap_zero),
      .seq_cap_erased      (seq_cap_erased),
      .seq_cap_bank        (seq_cap_bank),
      .seq_cap_desc        (seq_cap_desc),
      .seq_cap_fstart      (seq_cap_fstart),
      .spad_cap_in_on      (spad_cap_in_on),
      .seq_idle            (seq_idle),
      .seq_src_free        (seq_src_free),
      .seq_src_ready       (seq_src_ready),
      .spad_src_hold       (spad_src_hold),
      .spad_src_run        (spad_src_run),
      .spad_src_valid      (spad_src_valid),
      .spad_src_data       (spad_src_data),
      .spad_src_tag        (spad_src_tag),
      .spad_src_tail       (spad_src_tail),
      .spad_src_last       (spad_src_last),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .spad_src_arvalid    (spad_src_arvalid),
      .spad_src_araddr     (spad_src_araddr),
      .spad_src_arlen      (spad_src_arlen),
      .spad_src_arready    (spad_src_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .spad_src_rready     (spad_src_rready),
      .spad_cap_ptr        (spad_cap_ptr),
      .spad_cap_seq        (spad_cap_seq),
      .spad_cap_stopped    (spad_cap_stopped),
      .spad_cap_busy       (spad_cap_busy),
      .spad_src_result     (spad_src_result),
      .spad_evt_cap_written(spad_evt_cap_written),
      .spad_evt_cap_drop   (spad_evt_cap_drop),
      .spad_evt_cap_err    (spad_evt_cap_err),
      .spad_irq_cap_drop   (spad_irq_cap_drop),
      .spad_irq_cap_err    (spad_irq_cap_err),
      .spad_irq_src_done   (spad_irq_src_done),
      .spad_irq_src_err    (spad_irq_src_err)
  );

  // Status words
  wire [31:0] spad_stat_load = {
    14'd0,
    spad_src_result,
    1'b0,
    spad_src_run,
    spad_cap_busy,
    spad_cap_stopped,
    spad_result,
    2'd0,
    spad_target,
    spad_load_busy,
    2'd0,
    spad_bank_valid
  };
  assign spad_stat = {spad_cap_seq, spad_cap_ptr, 6'd0, spad_stat_load};

  // AXI4 read engine, loads and the memory source share the request channel
  wire [PKD_MAXI_ID_W-1:0] spad_load_arid;
  wire [PKD_MAXI_ADDR_W-1:0] spad_load_araddr;
  wire [7:0] spad_load_arlen;
  wire spad_load_arvalid;
  wire spad_load_arready;
  wire spad_load_rready;

  pkd_spad_arb #(
      .ID_W     (PKD_MAXI_ID_W),
      .ADDR_W   (PKD_MAXI_ADDR_W),
      .SOURCE_ID(PKD_MAXI_ID_CAPTURE)
  ) u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_arid     (spad_load_arid),
      .load_araddr   (spad_load_araddr),
      .load_arlen    (spad_load_arlen),
      .load_arvalid  (spad_load_arvalid),
      .load_arready  (spad_load_arready),
      .load_rready   (spad_load_rready),
      .source_araddr (spad_src_araddr),
      .source_arlen  (spad_src_arlen),
      .source_arvalid(spad_src_arvalid),
      .source_arready(spad_src_arready),
      .source_rready (spad_src_rready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rready  (m_axi_rready)
  );

  pkd_spad_rd u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .spad_rd_start  (spad_rd_start),
      .spad_rd_base   (spad_base),
      .m_axi_arid     (spad_load_arid),
      .m_axi_araddr   (spad_load_araddr),
      .m_axi_arlen    (spad_load_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (spad_load_arvalid),
      .m_axi_arready  (spad_load_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (spad_load_rready),
      .spad_rd_beat_s1(spad_rd_beat_s1),
      .spad_rd_idx_s1 (spad_rd_idx_s1),
      .spad_rd_data_s1(spad_rd_data_s1),
      .spad_rd_tab_s1 (spad_rd_tab_s1),
      .spad_rd_err    (spad_rd_err),
      .spad_rd_done   (spad_rd_done)
  );

  // Bank stores and their read ports
  pkd_spad_store #(
      .ROWS(ROWS)
  ) u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .spad_own          (spad_own),
      .spad_rd_beat_s1   (spad_rd_beat_s1),
      .spad_rd_idx_s1    (spad_rd_idx_s1),
      .spad_rd_data_s1   (spad_rd_data_s1),
      .spad_rd_tab_s1    (spad_rd_tab_s1),
      .mxe_wt_rd_en      (mxe_wt_rd_en),
      .mxe_wt_rd_bank    (mxe_wt_rd_bank),
      .mxe_wt_rd_addr    (mxe_wt_rd_addr),
      .spad_wt_rd_data   (spad_wt_rd_data),
      .pp_par_rd_en      (pp_par_rd_en),
      .pp_par_rd_bank    (pp_par_rd_bank),
      .pp_par_rd_layer   (pp_par_rd_layer),
      .pp_par_rd_row     (pp_par_rd_row),
      .spad_par_bias_i   (spad_par_bias_i),
      .spad_par_bias_q   (spad_par_bias_q),
      .spad_par_scale    (spad_par_scale),
      .spad_par_shift    (spad_par_shift),
      .spad_par_act      (spad_par_act),
      .pp_tab_rd_en      (pp_tab_rd_en),
      .pp_tab_rd_bank    (pp_tab_rd_bank),
      .spad_tab_rd_data  (spad_tab_rd_data),
      .spad_net_layers   (spad_net_layers),
      .spad_net_desc     (spad_net_desc),
      .spad_bank_magic_ok(spad_bank_magic_ok)
  );

endmodule
