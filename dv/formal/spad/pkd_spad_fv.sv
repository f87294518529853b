// Scratchpad ownership formal harness

module pkd_spad_fv (
    clk,
    rst_n,
    m_axi_awready,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    reg_spad_cfg,
    reg_spad_ctl,
    reg_spad_ctl_wr,
    reg_seq_k1,
    reg_seq_step,
    reg_seq_primary,
    mxe_wt_rd_en,
    mxe_wt_rd_bank,
    mxe_wt_rd_addr,
    pp_par_rd_en,
    pp_par_rd_bank,
    pp_par_rd_layer,
    pp_par_rd_row,
    pp_tab_rd_en,
    pp_tab_rd_bank,
    seq_assign,
    seq_release,
    seq_free_hold
);

  parameter integer ROWS = 2;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam integer WORD_W = PKD_MXE_CPLX_W * ROWS;
  localparam integer USERS_W = 3;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_CHECK = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire m_axi_awready;
  input wire m_axi_wready;
  input wire [PKD_MAXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  input wire m_axi_arready;
  input wire [PKD_MAXI_ID_W-1:0] m_axi_rid;
  input wire [PKD_MAXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg;
  input wire [32*PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl;
  input wire [PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl_wr;
  input wire [PKD_SEQ_K1_W-1:0] reg_seq_k1;
  input wire [PKD_SEQ_STEP_W-1:0] reg_seq_step;
  input wire reg_seq_primary;
  input wire mxe_wt_rd_en;
  input wire mxe_wt_rd_bank;
  input wire [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  input wire pp_par_rd_en;
  input wire pp_par_rd_bank;
  input wire [PKD_MXE_LAYER_W-1:0] pp_par_rd_layer;
  input wire [PKD_MXE_ROW_W-1:0] pp_par_rd_row;
  input wire pp_tab_rd_en;
  input wire pp_tab_rd_bank;
  input wire [1:0] seq_assign;
  input wire [1:0] seq_release;
  input wire [1:0] seq_free_hold;

  wire [PKD_MAXI_ID_W-1:0] m_axi_awid;
  wire [PKD_MAXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [PKD_MAXI_DATA_W-1:0] m_axi_wdata;
  wire [PKD_MAXI_DATA_W/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [PKD_MAXI_ID_W-1:0] m_axi_arid;
  wire [PKD_MAXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [32*PKD_SPAD_STAT_WORDS-1:0] spad_stat;
  wire [WORD_W-1:0] spad_wt_rd_data;
  wire [PKD_PP_BIAS_W-1:0] spad_par_bias_i;
  wire [PKD_PP_BIAS_W-1:0] spad_par_bias_q;
  wire [PKD_PP_SCALE_W-1:0] spad_par_scale;
  wire [PKD_PP_SHIFT_W-1:0] spad_par_shift;
  wire [PKD_PP_ACT_W-1:0] spad_par_act;
  wire [PKD_PP_TAB_W-1:0] spad_tab_rd_data;
  wire [1:0] spad_load_req_bank;
  wire [1:0] seq_bank_free;
  wire [1:0] spad_bank_valid;
  wire spad_load_busy;
  wire [2*PKD_BANK_LAYERS_W-1:0] spad_net_layers;
  wire [2*PKD_BANK_DESCS_W-1:0] spad_net_desc;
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

  pkd_spad #(
      .LANES(1),
      .ROWS (ROWS)
  ) u_spad (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .reg_seq_k1           (reg_seq_k1),
      .reg_seq_step         (reg_seq_step),
      .reg_seq_primary      (reg_seq_primary),
      .reg_cmt_seq          (1'b0),
      .fsc_desc_tab         ({(PKD_DESC_N * PKD_DESC_W) {1'b0}}),
      .pp_eq_valid          (1'b0),
      .dmap_eq_ready        (1'b0),
      .pp_eq_cnt            (1'b0),
      .pp_eq_i              ({PKD_EQ_W{1'b0}}),
      .pp_eq_q              ({PKD_EQ_W{1'b0}}),
      .pp_eq_erase          (1'b0),
      .pp_eq_type           ({PKD_TYPE_W{1'b0}}),
      .pp_eq_desc           ({PKD_DESC_IDX_W{1'b0}}),
      .pp_eq_bank           (1'b0),
      .pp_eq_fstart         (1'b0),
      .pp_eq_flast          (1'b0),
      .pp_eq_wlast          (1'b0),
      .seq_cap_valid        (1'b0),
      .seq_cap_data         (64'd0),
      .seq_cap_last         (1'b0),
      .seq_cap_void         (1'b0),
      .seq_cap_zero         (1'b0),
      .seq_cap_erased       (1'b0),
      .seq_cap_bank         (1'b0),
      .seq_cap_desc         ({PKD_DESC_IDX_W{1'b0}}),
      .seq_cap_fstart       (1'b0),
      .spad_cap_in_on       (),
      .seq_idle             (1'b0),
      .seq_src_free         (1'b0),
      .seq_src_ready        (1'b0),
      .spad_src_hold        (),
      .spad_src_run         (),
      .spad_src_valid       (),
      .spad_src_data        (),
      .spad_src_tag         (),
      .spad_src_tail        (),
      .spad_src_last        (),
      .spad_eq_valid        (),
      .spad_eq_ready        (),
      .spad_eq_cnt          (),
      .spad_eq_i            (),
      .spad_eq_q            (),
      .spad_eq_erase        (),
      .spad_eq_type         (),
      .spad_eq_desc         (),
      .spad_eq_bank         (),
      .spad_eq_fstart       (),
      .spad_eq_flast        (),
      .spad_eq_wlast        (),
      .spad_irq_src_done    (),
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

  // Start in reset
  reg fv_init = 1'b1;
  always @(posedge clk) fv_init <= 1'b0;

  // Sequencer side, windows in flight per bank
  // A window holds its bank from assignment until its last job is written, and every engine and
  // post-processing read of a bank belongs to such a window.
  reg [1:0] req_seen;
  reg [USERS_W-1:0] users_0;
  reg [USERS_W-1:0] users_1;

  wire [1:0] in_use = {users_1 != {USERS_W{1'b0}}, users_0 != {USERS_W{1'b0}}};
  assign seq_bank_free = ~in_use & seq_free_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_seen <= 2'b00;
      users_0  <= {USERS_W{1'b0}};
      users_1  <= {USERS_W{1'b0}};
    end else begin
      req_seen <= spad_load_req_bank;
      users_0 <= users_0 + {{(USERS_W - 1) {1'b0}}, seq_assign[0]}
          - {{(USERS_W - 1) {1'b0}}, seq_release[0]};
      users_1 <= users_1 + {{(USERS_W - 1) {1'b0}}, seq_assign[1]}
          - {{(USERS_W - 1) {1'b0}}, seq_release[1]};
    end
  end

  // Read requests of each bank at the ports and one clock later
  reg [1:0] read_now;
  reg [1:0] read_prev;

  always @(*) begin
    read_now = 2'b00;
    if (mxe_wt_rd_en) read_now[mxe_wt_rd_bank] = 1'b1;
    if (pp_par_rd_en) read_now[pp_par_rd_bank] = 1'b1;
    if (pp_tab_rd_en) read_now[pp_tab_rd_bank] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_prev <= 2'b00;
    end else begin
      read_prev <= read_now;
    end
  end

  // Follow the ownership rules of the sequencer
  always @(*) begin
    if (fv_init) assume (!rst_n);
    assume ((seq_assign & (~spad_bank_valid | req_seen)) == 2'b00);
    assume ((seq_release & ~in_use) == 2'b00);
    assume (!(seq_assign[0] && users_0 == {USERS_W{1'b1}}));
    assume (!(seq_assign[1] && users_1 == {USERS_W{1'b1}}));
    assume ((read_now & ~in_use) == 2'b00);
  end

  // Loader state
  wire [1:0] state = u_spad.u_load.spad_state;
  wire target = u_spad.u_load.spad_target;
  wire armed = u_spad.u_load.spad_armed;
  wire [1:0] own = u_spad.spad_own;
  wire [1:0] target_bit = target ? 2'b10 : 2'b01;
  wire loader_write = u_spad.spad_rd_beat_s1;

  reg go_seen;
  reg idle_seen;
  reg primary_live;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_seen <= 1'b0;
      idle_seen <= 1'b0;
      primary_live <= 1'b0;
    end else begin
      go_seen <= (state == ST_WAIT) && armed && ((seq_bank_free & target_bit) != 2'b00);
      idle_seen <= (state == ST_IDLE);
      primary_live <= spad_bank_valid[reg_seq_primary];
    end
  end

  reg primary_q;
  always @(posedge clk) primary_q <= reg_seq_primary;

  // Properties
  always @(posedge clk) begin
    if (rst_n && !fv_init) begin
      // The loader never writes a bank with a read at the port or in its first stage
      assert ((own & read_now) == 2'b00);
      assert ((own & read_prev) == 2'b00);
      if (loader_write) assert ((own & (read_now | read_prev)) == 2'b00 && own != 2'b00);

      // Ownership follows the request and excludes every window in flight
      assert (own != 2'b11 && spad_load_req_bank != 2'b11);
      assert ((own & ~spad_load_req_bank) == 2'b00);
      assert ((own & in_use) == 2'b00);
      assert ((own & spad_bank_valid) == 2'b00);
      assert ((read_now & ~spad_bank_valid) == 2'b00);

      // A load of the valid primary bank is refused
      if (idle_seen && state == ST_WAIT) begin
        fv_primary_refused : assert (!(target == primary_q && primary_live));
      end

      // The load starts in the clock after the bank is seen free from the second clock of WAIT
      if (go_seen) assert (state == ST_RUN);

      // Relate the loader state to the request seen by the sequencer
      assert (spad_load_req_bank == ((state != ST_IDLE) ? target_bit : 2'b00));
      assert (own == (((state == ST_RUN) || (state == ST_CHECK)) ? target_bit : 2'b00));
      if ((state == ST_WAIT && armed) || state == ST_RUN || state == ST_CHECK) begin
        assert ((req_seen & target_bit) != 2'b00);
      end
      if (state == ST_RUN || state == ST_CHECK) assert ((in_use & target_bit) == 2'b00);
      assert ((in_use & ~spad_bank_valid) == 2'b00);

      // Relate the read engine to the loader state
      if (u_spad.u_rd.spad_rd_active || u_spad.spad_rd_start) assert (state == ST_RUN);
      if (loader_write) assert (state == ST_RUN || state == ST_CHECK);
    end
  end

endmodule
