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

  // Loader states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_CHECK = 2'd3;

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
  output reg spad_src_hold;
  output reg spad_src_run;
  output wire spad_src_valid;
  output wire [63:0] spad_src_data;
  output wire spad_src_tag;
  output wire spad_src_tail;
  output wire spad_src_last;
  output reg spad_irq_src_done;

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
  output reg spad_irq_load_done;
  output reg spad_irq_load_err;
  output reg spad_irq_load_refused;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_written;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_drop;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_err;
  output wire spad_irq_cap_drop;
  output wire spad_irq_cap_err;
  output reg spad_irq_src_err;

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

  reg [1:0] spad_state;
  reg spad_target;
  reg spad_armed;
  reg [PKD_MAXI_ADDR_W-1:0] spad_base;
  reg [1:0] spad_valid;
  reg [3:0] spad_result;
  reg spad_rd_start;
  reg spad_done_pulse;
  reg spad_err_pulse;
  reg spad_refused_pulse;

  wire spad_rd_beat_s1;
  wire [PKD_BANK_IDX_W-1:0] spad_rd_idx_s1;
  wire [PKD_BANK_BEAT_W-1:0] spad_rd_data_s1;
  wire [PKD_BANK_BEAT_W-1:0] spad_rd_tab_s1;
  wire spad_rd_err;
  wire spad_rd_done;
  wire [1:0] spad_bank_magic_ok;

  // Load requests from the control word
  wire spad_req = reg_spad_ctl_wr[PKD_SPAD_LOAD_START_LSB/32]
                && reg_spad_ctl[PKD_SPAD_LOAD_START_LSB];
  wire spad_req_bank = reg_spad_ctl[PKD_SPAD_LOAD_BANK_LSB];
  wire [PKD_MAXI_ADDR_W-1:0] spad_req_addr = {
    reg_spad_ctl[PKD_SPAD_LOAD_ADDR_LSB+:PKD_SPAD_LOAD_ADDR_W], 6'd0
  };
  wire spad_primary = reg_seq_primary;
  wire spad_primary_live = (spad_req_bank == spad_primary) && spad_valid[spad_req_bank];
  wire spad_ref_busy = spad_req && (spad_state != ST_IDLE);
  wire spad_ref_primary = spad_req && (spad_state == ST_IDLE) && spad_primary_live;
  wire spad_accept = spad_req && (spad_state == ST_IDLE) && !spad_primary_live;

  // Ownership
  wire spad_owning = (spad_state == ST_RUN) || (spad_state == ST_CHECK);
  wire [1:0] spad_own = {spad_owning && spad_target, spad_owning && !spad_target};
  wire spad_pending = spad_state != ST_IDLE;
  assign spad_load_req_bank = {spad_pending && spad_target, spad_pending && !spad_target};
  assign spad_load_busy = spad_pending;
  assign spad_bank_valid = spad_valid;
  wire spad_go = (spad_state == ST_WAIT) && spad_armed && seq_bank_free[spad_target];

  // Image checks of the target bank
  wire [PKD_BANK_LAYERS_W-1:0] spad_chk_count =
      spad_net_layers[PKD_BANK_LAYERS_W*spad_target+:PKD_BANK_LAYERS_W];
  wire [PKD_BANK_DESCS_W-1:0] spad_chk_desc =
      spad_net_desc[PKD_BANK_DESCS_W*spad_target+:PKD_BANK_DESCS_W];
  wire spad_chk_magic;
  wire spad_chk_layers;

  pkd_spad_chkimg #(
      .ROWS(ROWS)
  ) u_chkimg (
      .spad_chk_count (spad_chk_count),
      .spad_chk_desc  (spad_chk_desc),
      .spad_chk_k1    (reg_seq_k1),
      .spad_chk_step  (reg_seq_step),
      .spad_chk_layers(spad_chk_layers)
  );

  assign spad_chk_magic = spad_target ? spad_bank_magic_ok[1] : spad_bank_magic_ok[0];

  wire [3:0] spad_end_code = spad_rd_err ? PKD_SPAD_LOAD_ERR_READ
                           : !spad_chk_magic ? PKD_SPAD_LOAD_ERR_MAGIC
                           : !spad_chk_layers ? PKD_SPAD_LOAD_ERR_LAYERS : PKD_SPAD_LOAD_OK;

  // Loader state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_state    <= ST_IDLE;
      spad_target   <= 1'b0;
      spad_armed    <= 1'b0;
      spad_base     <= {PKD_MAXI_ADDR_W{1'b0}};
      spad_valid    <= 2'b00;
      spad_rd_start <= 1'b0;
    end else begin
      spad_rd_start <= 1'b0;
      case (spad_state)
        ST_IDLE: begin
          if (spad_accept) begin
            spad_state  <= ST_WAIT;
            spad_target <= spad_req_bank;
            spad_base   <= spad_req_addr;
            spad_armed  <= 1'b0;
          end
        end
        ST_WAIT: begin
          spad_armed <= 1'b1;
          if (spad_go) begin
            spad_state    <= ST_RUN;
            spad_rd_start <= 1'b1;
            spad_valid[spad_target] <= 1'b0;
          end
        end
        ST_RUN: begin
          if (spad_rd_done) begin
            spad_state <= ST_CHECK;
          end
        end
        default: begin
          spad_state <= ST_IDLE;
          spad_valid[spad_target] <= spad_end_code == PKD_SPAD_LOAD_OK;
        end
      endcase
    end
  end

  // Result, events and interrupts, a refusal in the clock a load ends wins the result field
  wire spad_ending = spad_state == ST_CHECK;
  wire spad_end_ok = spad_ending && (spad_end_code == PKD_SPAD_LOAD_OK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_result           <= PKD_SPAD_LOAD_NONE;
      spad_done_pulse       <= 1'b0;
      spad_err_pulse        <= 1'b0;
      spad_refused_pulse    <= 1'b0;
      spad_irq_load_done    <= 1'b0;
      spad_irq_load_err     <= 1'b0;
      spad_irq_load_refused <= 1'b0;
    end else begin
      if (spad_ref_busy) begin
        spad_result <= PKD_SPAD_LOAD_REF_BUSY;
      end else if (spad_ref_primary) begin
        spad_result <= PKD_SPAD_LOAD_REF_PRIMARY;
      end else if (spad_accept) begin
        spad_result <= PKD_SPAD_LOAD_NONE;
      end else if (spad_ending) begin
        spad_result <= spad_end_code;
      end
      spad_done_pulse       <= spad_end_ok;
      spad_err_pulse        <= spad_ending && !spad_end_ok;
      spad_refused_pulse    <= spad_ref_busy || spad_ref_primary;
      spad_irq_load_done    <= spad_end_ok;
      spad_irq_load_err     <= spad_ending && !spad_end_ok;
      spad_irq_load_refused <= spad_ref_busy || spad_ref_primary;
    end
  end

  assign spad_evt_load_done = {{(PKD_EVT_W - 1) {1'b0}}, spad_done_pulse};
  assign spad_evt_load_err = {{(PKD_EVT_W - 1) {1'b0}}, spad_err_pulse};
  assign spad_evt_load_refused = {{(PKD_EVT_W - 1) {1'b0}}, spad_refused_pulse};

  // Register the stream in a slice, so that spad_eq_ready and the outputs come from flip-flops
  localparam integer EQ_SLICE_W = CNT_W + LANES * (2 * PKD_EQ_W + 1 + PKD_TYPE_W + PKD_DESC_IDX_W + 4);
  wire spad_eq_out_valid;
  wire spad_eq_out_ready;
  wire spad_eq_take = spad_eq_out_valid && spad_eq_out_ready;

  pkd_reg_slice #(
      .WIDTH(EQ_SLICE_W)
  ) u_eq_slice (
      .clk(clk),
      .rst_n(rst_n),
      .slice_in_valid(pp_eq_valid),
      .slice_in_ready(spad_eq_ready),
      .slice_in_data({
        pp_eq_wlast,
        pp_eq_flast,
        pp_eq_fstart,
        pp_eq_bank,
        pp_eq_desc,
        pp_eq_type,
        pp_eq_erase,
        pp_eq_q,
        pp_eq_i,
        pp_eq_cnt
      }),
      .slice_out_valid(spad_eq_out_valid),
      .slice_out_ready(spad_eq_out_ready),
      .slice_out_data({
        spad_eq_wlast,
        spad_eq_flast,
        spad_eq_fstart,
        spad_eq_bank,
        spad_eq_desc,
        spad_eq_type,
        spad_eq_erase,
        spad_eq_q,
        spad_eq_i,
        spad_eq_cnt
      })
  );

  // Write capture records
  wire spad_src_go;
  wire spad_cap_ready;
  wire spad_cap_offer;
  wire [PKD_SPAD_CAP_BASE_W-1:0] spad_cap_ptr;
  wire [31:0] spad_cap_seq;
  wire spad_cap_stopped;
  wire spad_cap_busy;

  pkd_spad_cap #(
      .LANES(LANES)
  ) u_cap (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spad_cap_mode       (reg_spad_cfg[PKD_SPAD_CAP_MODE_LSB+:PKD_SPAD_CAP_MODE_W]),
      .spad_cap_base       (reg_spad_cfg[PKD_SPAD_CAP_BASE_LSB+:PKD_SPAD_CAP_BASE_W]),
      .spad_cap_size       (reg_spad_cfg[PKD_SPAD_CAP_SIZE_LSB+:PKD_SPAD_CAP_SIZE_W]),
      .spad_cap_rd         (reg_spad_ctl[PKD_SPAD_CAP_RD_LSB+:PKD_SPAD_CAP_RD_W]),
      .spad_cap_step       (reg_seq_step),
      .spad_cap_k1         (reg_seq_k1),
      .spad_cap_commit     (reg_cmt_seq),
      .spad_cap_src        (spad_src_run),
      .spad_cap_src_go     (spad_src_go),
      .spad_cap_take       (spad_eq_take),
      .spad_cap_cnt        (spad_eq_cnt),
      .spad_cap_i          (spad_eq_i),
      .spad_cap_q          (spad_eq_q),
      .spad_cap_erase      (spad_eq_erase),
      .spad_cap_bank       (spad_eq_bank[0]),
      .spad_cap_desc       (spad_eq_desc[0+:PKD_DESC_IDX_W]),
      .spad_cap_fstart     (spad_eq_fstart[0]),
      .spad_cap_wlast      (|spad_eq_wlast),
      .seq_cap_valid       (seq_cap_valid),
      .seq_cap_data        (seq_cap_data),
      .seq_cap_last        (seq_cap_last),
      .seq_cap_void        (seq_cap_void),
      .seq_cap_zero        (seq_cap_zero),
      .seq_cap_erased      (seq_cap_erased),
      .seq_cap_bank        (seq_cap_bank),
      .seq_cap_desc        (seq_cap_desc),
      .seq_cap_fstart      (seq_cap_fstart),
      .fsc_desc_tab        (fsc_desc_tab),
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
      .spad_cap_ready      (spad_cap_ready),
      .spad_cap_offer      (spad_cap_offer),
      .spad_cap_ptr        (spad_cap_ptr),
      .spad_cap_seq        (spad_cap_seq),
      .spad_cap_stopped    (spad_cap_stopped),
      .spad_cap_busy       (spad_cap_busy),
      .spad_cap_evt_written(spad_evt_cap_written),
      .spad_cap_evt_drop   (spad_evt_cap_drop),
      .spad_cap_evt_err    (spad_evt_cap_err)
  );

  // Offer windows to the store reader in input mode
  assign spad_cap_in_on = (reg_spad_cfg[PKD_SPAD_CAP_MODE_LSB+:PKD_SPAD_CAP_MODE_W] == PKD_SPAD_CAP_INPUT);

  assign spad_irq_cap_drop = |spad_evt_cap_drop;
  assign spad_irq_cap_err = |spad_evt_cap_err;

  // Accept a start only while the sequencer is idle and output capture is active
  wire [1:0] spad_src_mode = reg_spad_cfg[PKD_SPAD_CAP_MODE_LSB+:PKD_SPAD_CAP_MODE_W];
  wire [15:0] spad_src_count = reg_spad_cfg[PKD_SPAD_SRC_COUNT_LSB+:PKD_SPAD_SRC_COUNT_W];
  wire spad_src_req = reg_spad_ctl_wr[PKD_SPAD_SRC_START_LSB/32]
                    && reg_spad_ctl[PKD_SPAD_SRC_START_LSB];
  wire spad_src_ok = spad_src_hold && !spad_src_run && seq_idle && seq_src_free;
  wire spad_src_active;
  wire spad_src_rd_err;
  reg [1:0] spad_src_result;
  reg [15:0] spad_src_offered;
  reg spad_src_empty;

  // Windows of the run that capture has seen, and the end once every record has left
  wire spad_src_last_win = spad_src_offered == spad_src_count;
  wire spad_src_end = spad_src_run && spad_src_last_win && !spad_cap_busy && !spad_src_active;
  assign spad_src_go = spad_src_ok && (spad_src_count != 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_src_hold     <= 1'b0;
      spad_src_run      <= 1'b0;
      spad_src_result   <= PKD_SPAD_SRC_NONE;
      spad_src_offered  <= 16'd0;
      spad_src_empty    <= 1'b0;
      spad_irq_src_err  <= 1'b0;
      spad_irq_src_done <= 1'b0;
    end else begin
      spad_src_hold <= spad_src_req && !spad_src_run && !spad_src_hold
                     && (spad_src_mode == PKD_SPAD_CAP_OUTPUT);
      spad_irq_src_err <= (spad_src_req && (spad_src_run || spad_src_hold
                                            || (spad_src_mode != PKD_SPAD_CAP_OUTPUT)))
                        || (spad_src_hold && !spad_src_ok);
      spad_src_empty <= spad_src_ok && (spad_src_count == 16'd0);
      spad_irq_src_done <= spad_src_end || spad_src_empty;
      if (spad_src_go) begin
        spad_src_run     <= 1'b1;
        spad_src_offered <= 16'd0;
      end else if (spad_src_end) begin
        spad_src_run <= 1'b0;
      end else if (spad_src_run && spad_cap_offer) begin
        spad_src_offered <= spad_src_offered + 16'd1;
      end
      if (spad_src_end) begin
        spad_src_result <= spad_src_rd_err ? PKD_SPAD_SRC_DONE_ERR : PKD_SPAD_SRC_DONE;
      end else if (spad_src_empty) begin
        spad_src_result <= PKD_SPAD_SRC_DONE;
      end else if (spad_src_ok) begin
        spad_src_result <= PKD_SPAD_SRC_NONE;
      end else if ((spad_src_req && (spad_src_run || spad_src_hold
                                     || (spad_src_mode != PKD_SPAD_CAP_OUTPUT)))
                   || (spad_src_hold && !spad_src_ok)) begin
        spad_src_result <= PKD_SPAD_SRC_REFUSED;
      end
    end
  end

  // Hold the stream back from the demapper during a run
  assign spad_eq_valid = spad_eq_out_valid && !spad_src_run;
  assign spad_eq_out_ready = spad_src_run ? spad_cap_ready : dmap_eq_ready;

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
    spad_valid
  };
  assign spad_stat = {spad_cap_seq, spad_cap_ptr, 6'd0, spad_stat_load};

  // AXI4 read engine
  // Share the read request channel between loads and the memory source
  wire [PKD_MAXI_ID_W-1:0] spad_ld_arid;
  wire [PKD_MAXI_ADDR_W-1:0] spad_ld_araddr;
  wire [7:0] spad_ld_arlen;
  wire spad_ld_arvalid;
  wire spad_ld_arready;
  wire spad_ld_rready;
  wire spad_src_arvalid;
  wire [PKD_MAXI_ADDR_W-1:0] spad_src_araddr;
  wire [7:0] spad_src_arlen;
  wire spad_src_rready;
  reg spad_ar_lock;
  reg spad_ar_lock_src;

  // A request that waits keeps the channel, otherwise loads go first
  wire spad_ar_src = spad_ar_lock ? spad_ar_lock_src : !spad_ld_arvalid;
  assign m_axi_arid = spad_ar_src ? PKD_MAXI_ID_CAPTURE : spad_ld_arid;
  assign m_axi_araddr = spad_ar_src ? spad_src_araddr : spad_ld_araddr;
  assign m_axi_arlen = spad_ar_src ? spad_src_arlen : spad_ld_arlen;
  assign m_axi_arvalid = spad_ar_src ? spad_src_arvalid : spad_ld_arvalid;
  assign spad_ld_arready = m_axi_arready && !spad_ar_src;
  wire spad_src_arready = m_axi_arready && spad_ar_src;
  assign m_axi_rready = spad_ld_rready || spad_src_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_ar_lock     <= 1'b0;
      spad_ar_lock_src <= 1'b0;
    end else begin
      spad_ar_lock     <= m_axi_arvalid && !m_axi_arready;
      spad_ar_lock_src <= spad_ar_src;
    end
  end

  pkd_spad_src u_src (
      .clk             (clk),
      .rst_n           (rst_n),
      .spad_src_go     (spad_src_go),
      .spad_src_base   (reg_spad_cfg[PKD_SPAD_SRC_BASE_LSB+:PKD_SPAD_SRC_BASE_W]),
      .spad_src_count  (spad_src_count),
      .spad_src_k1     (reg_seq_k1),
      .spad_src_step   (reg_seq_step),
      .spad_src_arvalid(spad_src_arvalid),
      .spad_src_araddr (spad_src_araddr),
      .spad_src_arlen  (spad_src_arlen),
      .spad_src_arready(spad_src_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .spad_src_rready (spad_src_rready),
      .spad_src_valid  (spad_src_valid),
      .spad_src_data   (spad_src_data),
      .spad_src_tag    (spad_src_tag),
      .spad_src_tail   (spad_src_tail),
      .spad_src_last   (spad_src_last),
      .seq_src_ready   (seq_src_ready),
      .spad_src_active (spad_src_active),
      .spad_src_rd_err (spad_src_rd_err)
  );

  pkd_spad_rd u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .spad_rd_start  (spad_rd_start),
      .spad_rd_base   (spad_base),
      .m_axi_arid     (spad_ld_arid),
      .m_axi_araddr   (spad_ld_araddr),
      .m_axi_arlen    (spad_ld_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (spad_ld_arvalid),
      .m_axi_arready  (spad_ld_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (spad_ld_rready),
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
