// Loader test harness

module spad_harness #(
    parameter integer LANES = 4,
    parameter integer MODE  = 0
);

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam int ROWS = 32;
  localparam int WORD_W = 16 * ROWS;
  localparam int MODE_LOAD = 0;
  localparam int MODE_FAULT = 1;
  localparam int MAX_IMAGES = 16;
  localparam int WATCHDOG = 400000;

  // Memory model timing and the load bound that follows from it
  localparam int LAT_MAX = 40;
  localparam int AR_WAIT_MAX = 8;
  localparam int GAP_MAX = 3;
  localparam int BURSTS_MAX = PKD_BANK_BEATS / PKD_SPAD_BURST_MAX + 2;
  localparam int LOAD_BOUND = BURSTS_MAX * (AR_WAIT_MAX + LAT_MAX + PKD_SPAD_BURST_MAX * (GAP_MAX + 1) + 4);
  localparam int FREE_DELAY_MAX = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // AXI4 manager
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // Registers and ports
  logic [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg = '0;
  logic [32*PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl = '0;
  logic [PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl_wr = '0;
  logic [32*PKD_SPAD_STAT_WORDS-1:0] spad_stat;
  logic [PKD_SEQ_K1_W-1:0] reg_seq_k1 = 7'd48;
  logic [PKD_SEQ_STEP_W-1:0] reg_seq_step = 6'd16;
  logic reg_seq_primary = 1'b0;
  logic mxe_wt_rd_en = 1'b0;
  logic mxe_wt_rd_bank = 1'b0;
  logic [7:0] mxe_wt_rd_addr = '0;
  logic [WORD_W-1:0] spad_wt_rd_data;
  logic pp_par_rd_en = 1'b0;
  logic pp_par_rd_bank = 1'b0;
  logic [1:0] pp_par_rd_layer = '0;
  logic [4:0] pp_par_rd_row = '0;
  logic [31:0] spad_par_bias_i;
  logic [31:0] spad_par_bias_q;
  logic [15:0] spad_par_scale;
  logic [4:0] spad_par_shift;
  logic [1:0] spad_par_act;
  logic pp_tab_rd_en = 1'b0;
  logic pp_tab_rd_bank = 1'b0;
  logic [1023:0] spad_tab_rd_data;
  logic [1:0] spad_load_req_bank;
  logic [1:0] seq_bank_free = 2'b11;
  logic [1:0] spad_bank_valid;
  logic spad_load_busy;
  logic [2*PKD_BANK_LAYERS_W-1:0] spad_net_layers;
  logic [2*PKD_BANK_DESCS_W-1:0] spad_net_desc;
  logic [2:0] spad_evt_load_done;
  logic [2:0] spad_evt_load_err;
  logic [2:0] spad_evt_load_refused;
  logic spad_irq_load_done;
  logic spad_irq_load_err;
  logic spad_irq_load_refused;
  logic [2:0] spad_evt_cap_written;
  logic [2:0] spad_evt_cap_drop;
  logic [2:0] spad_evt_cap_err;
  logic spad_irq_cap_drop;
  logic spad_irq_cap_err;
  logic spad_irq_src_err;

  spad_axi_mem #(
      .LAT_MAX(LAT_MAX),
      .AR_WAIT_MAX(AR_WAIT_MAX),
      .GAP_MAX(GAP_MAX)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  pkd_spad #(
      .LANES(LANES),
      .ROWS (ROWS)
  ) u_dut (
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
      .m_axi_awready        (1'b1),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (1'b1),
      .m_axi_bid            (4'd0),
      .m_axi_bresp          (2'b00),
      .m_axi_bvalid         (1'b0),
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
      .fsc_desc_tab         ('0),
      .pp_eq_valid          (1'b0),
      .dmap_eq_ready        (1'b0),
      .pp_eq_cnt            ('0),
      .pp_eq_i              ('0),
      .pp_eq_q              ('0),
      .pp_eq_erase          ('0),
      .pp_eq_type           ('0),
      .pp_eq_desc           ('0),
      .pp_eq_bank           ('0),
      .pp_eq_fstart         ('0),
      .pp_eq_flast          ('0),
      .pp_eq_wlast          ('0),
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
      .seq_cap_valid        (1'b0),
      .seq_cap_data         (64'd0),
      .seq_cap_last         (1'b0),
      .seq_cap_void         (1'b0),
      .seq_cap_zero         (1'b0),
      .seq_cap_erased       (1'b0),
      .seq_cap_bank         (1'b0),
      .seq_cap_desc         (4'd0),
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
      .spad_irq_src_err     (spad_irq_src_err)
  );

  // Images and the bank contents they should leave
  int image_count;
  logic [31:0] image_base[MAX_IMAGES];
  int image_k1[MAX_IMAGES];
  int image_step[MAX_IMAGES];
  int image_expect[MAX_IMAGES];
  int bank_image[2] = '{-1, -1};

  longint cycle = 0;
  int done_count = 0;
  int err_count = 0;
  int refused_count = 0;
  int reads_checked = 0;
  longint err_cycle = -1;
  logic arvalid_before = 1'b0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  function automatic logic [127:0] image_beat(int image, int beat);
    return u_mem.mem[image_base[image]/16+beat];
  endfunction

  function automatic logic [WORD_W-1:0] expect_word(int bank, int word);
    logic [511:0] value;
    for (int part = 0; part < 4; part++) begin
      value[128*part+:128] = image_beat(bank_image[bank], 256 + 4 * word + part);
    end
    return value[WORD_W-1:0];
  endfunction

  function automatic logic [1023:0] expect_table(int bank);
    logic [1023:0] value;
    for (int part = 0; part < 8; part++) begin
      value[128*part+:128] = image_beat(bank_image[bank], 8 + part);
    end
    return value;
  endfunction

  function automatic logic [PKD_BANK_LAYERS_W+PKD_BANK_DESCS_W-1:0] expect_net(int bank);
    logic [PKD_BANK_LAYERS_W+PKD_BANK_DESCS_W-1:0] value = '0;
    value[2:0] = image_beat(bank_image[bank], 0) >> 32;
    for (int layer = 0; layer < 4; layer++) begin
      value[3+40*layer+:40] = image_beat(bank_image[bank], 1 + layer) & 40'hFF_1F03_3F7F;
    end
    return value;
  endfunction

  // Check every read port two clocks after its request
  logic wt_p1, wt_p2, par_p1, par_p2, tab_p1, tab_p2;
  logic [WORD_W-1:0] wt_e1, wt_e2;
  logic [86:0] par_e1, par_e2;
  logic [1023:0] tab_e1, tab_e2;
  logic [127:0] row_beat;
  logic [127:0] desc_beat;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
    if (!rst_n) begin
      wt_p1  <= 1'b0;
      wt_p2  <= 1'b0;
      par_p1 <= 1'b0;
      par_p2 <= 1'b0;
      tab_p1 <= 1'b0;
      tab_p2 <= 1'b0;
    end else begin
      if (wt_p2 && spad_wt_rd_data !== wt_e2) fail("weight word differs from the image");
      if (par_p2 && {spad_par_act, spad_par_shift, spad_par_scale, spad_par_bias_q, spad_par_bias_i}
          !== par_e2) begin
        fail("row parameters differ from the image");
      end
      if (tab_p2 && spad_tab_rd_data !== tab_e2) fail("activation table differs from the image");
      reads_checked <= reads_checked + int'(wt_p2) + int'(par_p2) + int'(tab_p2);
      wt_p2 <= wt_p1;
      wt_e2 <= wt_e1;
      par_p2 <= par_p1;
      par_e2 <= par_e1;
      tab_p2 <= tab_p1;
      tab_e2 <= tab_e1;
      wt_p1 <= mxe_wt_rd_en;
      par_p1 <= pp_par_rd_en;
      tab_p1 <= pp_tab_rd_en;
      if (mxe_wt_rd_en) wt_e1 <= expect_word(mxe_wt_rd_bank, mxe_wt_rd_addr);
      if (pp_par_rd_en) begin
        row_beat =
            image_beat(bank_image[pp_par_rd_bank], 16 + 32 * pp_par_rd_layer + pp_par_rd_row);
        desc_beat = image_beat(bank_image[pp_par_rd_bank], 1 + pp_par_rd_layer);
        par_e1 <= {desc_beat[17:16], desc_beat[28:24], row_beat[79:0]};
      end
      if (pp_tab_rd_en) tab_e1 <= expect_table(pp_tab_rd_bank);
    end
  end

  // Count outcomes, events must match interrupts
  always @(posedge clk) begin
    if (rst_n) begin
      if (spad_evt_load_done != {2'b00, spad_irq_load_done}
          || spad_evt_load_err != {2'b00, spad_irq_load_err}
          || spad_evt_load_refused != {2'b00, spad_irq_load_refused}) begin
        fail("event outputs differ from interrupt pulses");
      end
      done_count <= done_count + int'(spad_irq_load_done);
      err_count <= err_count + int'(spad_irq_load_err);
      refused_count <= refused_count + int'(spad_irq_load_refused);
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1] && err_cycle < 0) err_cycle <= cycle;
      if (err_cycle >= 0 && cycle > err_cycle + 1 && m_axi_arvalid && !arvalid_before) begin
        fail("burst issued after a read error");
      end
      arvalid_before <= m_axi_arvalid;
    end
  end

  // Status fields
  function automatic int result();
    return int'(spad_stat[PKD_SPAD_LOAD_RESULT_LSB+:PKD_SPAD_LOAD_RESULT_W]);
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Request a load through the control words
  task automatic request(int bank, int image, bit geometry = 1'b1);
    err_cycle = -1;
    @(posedge clk);
    if (geometry) begin
      reg_seq_k1   <= image_k1[image];
      reg_seq_step <= image_step[image];
    end
    @(posedge clk);
    reg_spad_ctl[63:0] <= {23'd0, 1'b1, 7'd0, bank[0], image_base[image][31:6], 6'd0};
    reg_spad_ctl_wr <= 4'b0010;
    @(posedge clk);
    reg_spad_ctl_wr <= 4'b0000;
  endtask

  // Wait for the running load to end and check its outcome
  task automatic finish(int bank, int image, int code);
    longint start = -1;
    longint begin_cycle = cycle;
    int done_before = done_count;
    int err_before = err_count;
    while (spad_load_busy) begin
      @(posedge clk);
      if (start < 0 && u_dut.spad_own[bank]) start = cycle;
      if (start >= 0 && cycle - start > LOAD_BOUND) fail("load ran past its bound");
    end
    clocks(2);
    if (result() != code) fail($sformatf("load result %0d, expected %0d", result(), code));
    if (spad_bank_valid[bank] != (code == PKD_SPAD_LOAD_OK))
      fail("bank valid bit wrong after the load");
    if (code == PKD_SPAD_LOAD_OK && done_count != done_before + 1) fail("no load-done interrupt");
    if (code != PKD_SPAD_LOAD_OK && err_count != err_before + 1) fail("no load-error interrupt");
    if (u_mem.outstanding != 0 || m_axi_arvalid) fail("bursts outstanding after the load ended");
    bank_image[bank] = (code == PKD_SPAD_LOAD_OK) ? image : -1;
    $display("  bank %0d from image %0d: result %0d after %0d clocks", bank, image, code,
             cycle - begin_cycle);
  endtask

  task automatic load(int bank, int image, int code);
    request(bank, image);
    @(posedge clk);
    if (!spad_load_busy) fail("load request not accepted");
    finish(bank, image, code);
  endtask

  // Request a load that must be refused
  task automatic refuse(int bank, int image, int code);
    int refused_before = refused_count;
    int bursts_before = u_mem.bursts;
    logic [1:0] valid_before = spad_bank_valid;
    logic busy_before = spad_load_busy;
    request(bank, image, !busy_before);
    clocks(2);
    if (result() != code) fail($sformatf("refusal result %0d, expected %0d", result(), code));
    if (refused_count != refused_before + 1) fail("no load-refused interrupt");
    if (!busy_before && (spad_load_busy || u_mem.bursts != bursts_before))
      fail("refused load started");
    if (spad_bank_valid != valid_before && !busy_before) fail("refused load changed a bank");
    $display("  load of bank %0d refused with result %0d", bank, code);
  endtask

  // Read back a whole bank through the three read ports
  task automatic read_back(int bank);
    if ({spad_net_desc[PKD_BANK_DESCS_W*bank+:PKD_BANK_DESCS_W],
         spad_net_layers[PKD_BANK_LAYERS_W*bank+:PKD_BANK_LAYERS_W]} !== expect_net(
            bank
        )) begin
      fail("network descriptors differ from the image");
    end
    for (int word = 0; word < 256; word++) begin
      @(posedge clk);
      mxe_wt_rd_en <= 1'b1;
      mxe_wt_rd_bank <= bank[0];
      mxe_wt_rd_addr <= word[7:0];
      pp_par_rd_en <= word < 128;
      pp_par_rd_bank <= bank[0];
      pp_par_rd_layer <= word[6:5];
      pp_par_rd_row <= word[4:0];
      pp_tab_rd_en <= word < 2;
      pp_tab_rd_bank <= bank[0];
    end
    @(posedge clk);
    mxe_wt_rd_en <= 1'b0;
    pp_par_rd_en <= 1'b0;
    pp_tab_rd_en <= 1'b0;
    clocks(4);
    $display("  bank %0d read back, %0d reads checked so far", bank, reads_checked);
  endtask

  // Random reads of the banks in a mask until told to stop
  logic [1:0] reader_mask = 2'b00;
  bit reader_on = 1'b0;

  task automatic reader();
    while (reader_on) begin
      @(posedge clk);
      if (reader_mask != 2'b00) begin
        int bank = reader_mask[1] && (!reader_mask[0] || $urandom_range(1)) ? 1 : 0;
        mxe_wt_rd_en   <= $urandom_range(99) < 80;
        mxe_wt_rd_bank <= bank[0];
        mxe_wt_rd_addr <= 8'($urandom);
        bank = reader_mask[1] && (!reader_mask[0] || $urandom_range(1)) ? 1 : 0;
        pp_par_rd_en <= $urandom_range(99) < 60;
        pp_par_rd_bank <= bank[0];
        pp_par_rd_layer <= 2'($urandom);
        pp_par_rd_row <= 5'($urandom);
        bank = reader_mask[1] && (!reader_mask[0] || $urandom_range(1)) ? 1 : 0;
        pp_tab_rd_en   <= $urandom_range(99) < 20;
        pp_tab_rd_bank <= bank[0];
      end else begin
        mxe_wt_rd_en <= 1'b0;
        pp_par_rd_en <= 1'b0;
        pp_tab_rd_en <= 1'b0;
      end
    end
    mxe_wt_rd_en <= 1'b0;
    pp_par_rd_en <= 1'b0;
    pp_tab_rd_en <= 1'b0;
  endtask

  task automatic start_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    bank_image = '{-1, -1};
  endtask

  // Check that every output is inactive during reset
  task automatic check_reset(int count);
    repeat (count) begin
      @(posedge clk);
      if (m_axi_arvalid || m_axi_rready || m_axi_awvalid || m_axi_wvalid || m_axi_bready
          || spad_bank_valid != 2'b00 || spad_load_busy || spad_load_req_bank != 2'b00
          || spad_irq_load_done || spad_irq_load_err || spad_irq_load_refused
          || spad_stat != '0) begin
        fail("output active during reset");
      end
    end
    rst_n <= 1'b1;
    clocks(2);
    if (spad_bank_valid != 2'b00 || spad_load_busy) fail("bank valid or busy after reset");
  endtask

  // Load test
  task automatic run_load();
    longint t_request, t_free, t_start;

    $display("phase 1: load bank 1 from a base next to a 4 KB boundary");
    reg_seq_primary <= 1'b0;
    load(1, 0, image_expect[0]);
    if (u_mem.max_outstanding < 3) fail("fewer than three bursts were ever outstanding");
    $display("  up to %0d bursts outstanding", u_mem.max_outstanding);
    read_back(1);

    $display("phase 2: a load of the primary bank is refused while that bank is valid");
    reg_seq_primary <= 1'b1;
    refuse(1, 1, PKD_SPAD_LOAD_REF_PRIMARY);

    $display("phase 3: load bank 0, and a request during the load is refused");
    reg_seq_primary <= 1'b1;
    request(0, 1);
    clocks(20);
    refuse(1, 2, PKD_SPAD_LOAD_REF_BUSY);
    refuse(0, 2, PKD_SPAD_LOAD_REF_BUSY);
    finish(0, 1, image_expect[1]);
    read_back(0);
    read_back(1);

    $display("phase 4: every faulty image leaves the bank invalid");
    for (int image = 3; image < image_count; image++) begin
      load(0, image, image_expect[image]);
    end
    load(0, 2, image_expect[2]);
    read_back(0);

    $display("phase 5: a load requested while the engine reads the bank waits for it");
    reg_seq_primary <= 1'b0;
    seq_bank_free   <= 2'b01;
    reader_mask = 2'b11;
    reader_on   = 1'b1;
    fork
      reader();
    join_none
    clocks(50);
    request(1, 1);
    t_request = cycle;
    clocks($urandom_range(200, FREE_DELAY_MAX - 10));
    if (!spad_load_busy || !spad_bank_valid[1] || u_dut.spad_own != 2'b00)
      fail("load did not wait");

    // Stop reading bank 1, let the last reads finish, then free it
    reader_mask = 2'b01;
    clocks(4);
    seq_bank_free <= 2'b11;
    @(posedge clk);
    t_free = cycle;
    while (!u_dut.spad_own[1]) @(posedge clk);
    t_start = cycle;
    if (t_start - t_free > 2) fail("load started late after the bank was freed");
    if (t_start - t_request > FREE_DELAY_MAX + 8) fail("load started past its bound");
    $display("  waited %0d clocks, started %0d clocks after the bank was freed",
             t_start - t_request, t_start - t_free);
    finish(1, 1, image_expect[1]);
    reader_on = 1'b0;
    clocks(4);
    read_back(1);
    read_back(0);
  endtask

  // Fault test
  task automatic run_fault();
    int beats[4];
    logic [1:0] resps[4];
    beats = '{$urandom_range(1, 1278), 0, 1279, $urandom_range(256, 1100)};
    resps = '{2'b10, 2'b11, 2'b10, 2'b11};

    $display("phase 1: read errors abort the load and leave the bank invalid");
    reg_seq_primary <= 1'b1;
    for (int index = 0; index < 4; index++) begin
      u_mem.err_beat = image_base[0] / 16 + beats[index];
      u_mem.err_resp = resps[index];
      $display("  response %0d at beat %0d", resps[index], beats[index]);
      load(0, 0, PKD_SPAD_LOAD_ERR_READ);
    end
    u_mem.err_beat = -1;
    load(0, 0, image_expect[0]);
    read_back(0);

    $display("phase 2: reset in the middle of a load");
    reg_seq_primary <= 1'b0;
    request(1, 1);
    clocks($urandom_range(100, 900));
    if (!u_dut.spad_own[1]) fail("load not running when reset was applied");
    start_reset();
    check_reset(5);

    $display("phase 3: reset while a load waits for its bank");
    seq_bank_free   <= 2'b01;
    reg_seq_primary <= 1'b1;
    load(0, 0, image_expect[0]);
    reg_seq_primary <= 1'b0;
    request(1, 1);
    clocks(20);
    start_reset();
    check_reset(3);
    seq_bank_free <= 2'b11;

    $display("phase 4: both banks load after reset, the invalid primary bank first");
    reg_seq_primary <= 1'b0;
    load(0, 0, image_expect[0]);
    refuse(0, 0, PKD_SPAD_LOAD_REF_PRIMARY);
    reg_seq_primary <= 1'b0;
    load(1, 1, image_expect[1]);
    read_back(0);
    read_back(1);
  endtask

  initial begin
    int file;
    int base;
    file = $fopen("images.txt", "r");
    if (file == 0) fail("images.txt missing");
    if ($fscanf(file, "%d", image_count) != 1 || image_count > MAX_IMAGES) fail("bad image list");
    for (int image = 0; image < image_count; image++) begin
      if ($fscanf(
              file, "%h %d %d %d", base, image_k1[image], image_step[image], image_expect[image]
          ) != 4)
        fail("bad image line");
      image_base[image] = base;
    end
    $fclose(file);
    $readmemh("mem.hex", u_mem.mem);
    $display("read %0d images, LANES=%0d, load bound %0d clocks", image_count, LANES, LOAD_BOUND);

    clocks(5);
    rst_n <= 1'b1;
    clocks(5);
    if (spad_bank_valid != 2'b00 || spad_load_busy) fail("bank valid or busy after reset");

    if (MODE == MODE_LOAD) run_load();
    else run_fault();

    $display("%0d loads done, %0d failed, %0d refused, %0d reads checked, %0d bursts", done_count,
             err_count, refused_count, reads_checked, u_mem.bursts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
