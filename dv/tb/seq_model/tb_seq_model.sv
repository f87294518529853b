// Sequencer model test

module tb_seq_model;

  parameter integer LANES = 4;

  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;
  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer STIM_W = 64 * LANES + 16;
  localparam integer STIM_MAX = 60000;
  localparam integer DRAIN_MAX = 20000;
  localparam integer BEATS = 1280;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_seq_regs.vh"
  `include "pkd_fsc_regs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #5 clk = ~clk;

  // Stimulus and settings
  logic [STIM_W-1:0] stim[STIM_MAX];
  logic [31:0] params[32];
  logic [127:0] bank_img[4*BEATS];
  int stim_len;
  int row = 0;
  int phase = 0;

  logic [CNT_W-1:0] fsc_t2_cnt;
  logic [PKD_SMP_W*LANES-1:0] fsc_t2_i;
  logic [PKD_SMP_W*LANES-1:0] fsc_t2_q;
  logic [LANES-1:0] fsc_t2_tag;
  logic [LANES-1:0] fsc_t2_mid;
  logic [PKD_SLIP_W*LANES-1:0] fsc_t2_slip;
  logic [PKD_TYPE_W*LANES-1:0] fsc_t2_type;
  logic [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  logic [PKD_DESC_IDX_W*LANES-1:0] fsc_t2_desc;
  logic fsc_lock;
  logic dmap_eq_ready;
  logic primary;
  logic primary_q;

  logic [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_cfg;
  logic [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_cfg;
  logic [32*PKD_SEQ_CTL_WORDS-1:0] reg_seq_ctl;
  logic [PKD_SEQ_CTL_WORDS-1:0] reg_seq_ctl_wr;
  logic reg_cmt_seq;
  logic [32*PKD_SEQ_STAT_WORDS-1:0] seq_stat;
  logic seq_idle;

  // Engine, post-processing and bank model nets
  logic seq_job_valid;
  logic [PKD_JOB_W-1:0] seq_job;
  logic mxe_job_ready;
  logic mxe_wt_rd_en;
  logic mxe_wt_rd_bank;
  logic [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  logic [16*ROWS-1:0] spad_wt_rd_data;
  logic mxe_act_rd_en;
  logic mxe_act_rd_hid;
  logic mxe_act_rd_slot;
  logic mxe_act_rd_buf;
  logic [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  logic [16*COLS-1:0] seq_act_rd_data;
  logic [16*COLS-1:0] pp_act_rd_data;
  logic mxe_drn_valid;
  logic [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  logic [PKD_JOB_W-1:0] mxe_drn_job;
  logic [32*COLS-1:0] mxe_drn_acc_i;
  logic [32*COLS-1:0] mxe_drn_acc_q;
  logic mxe_idle;
  logic pp_par_rd_en;
  logic pp_par_rd_bank;
  logic [PKD_MXE_LAYER_W-1:0] pp_par_rd_layer;
  logic [PKD_MXE_ROW_W-1:0] pp_par_rd_row;
  logic [31:0] spad_par_bias_i;
  logic [31:0] spad_par_bias_q;
  logic [15:0] spad_par_scale;
  logic [4:0] spad_par_shift;
  logic [1:0] spad_par_act;
  logic pp_tab_rd_en;
  logic pp_tab_rd_bank;
  logic [PKD_PP_TAB_W-1:0] spad_tab_rd_data;
  logic pp_done_valid;
  logic [PKD_JOB_W-1:0] pp_done_job;
  logic [1:0] pp_obuf_busy;
  logic pp_idle;
  logic [CNT_W-1:0] seq_tag_cnt;
  logic [LANES-1:0] seq_tag_erase;
  logic [PKD_TYPE_W*LANES-1:0] seq_tag_type;
  logic [PKD_DESC_IDX_W*LANES-1:0] seq_tag_desc;
  logic [LANES-1:0] seq_tag_bank;
  logic [LANES-1:0] seq_tag_fstart;
  logic [LANES-1:0] seq_tag_flast;
  logic [CNT_W-1:0] pp_tag_pop;
  logic pp_eq_valid;
  logic [CNT_W-1:0] pp_eq_cnt;
  logic [PKD_EQ_W*LANES-1:0] pp_eq_i;
  logic [PKD_EQ_W*LANES-1:0] pp_eq_q;
  logic [LANES-1:0] pp_eq_erase;
  logic [PKD_TYPE_W*LANES-1:0] pp_eq_type;
  logic [PKD_DESC_IDX_W*LANES-1:0] pp_eq_desc;
  logic [LANES-1:0] pp_eq_bank;
  logic [LANES-1:0] pp_eq_fstart;
  logic [LANES-1:0] pp_eq_flast;
  logic [LANES-1:0] pp_eq_wlast;
  logic [1:0] seq_bank_free;
  logic [PKD_EVT_W-1:0] seq_evt_overflow;
  logic [PKD_EVT_W-1:0] seq_evt_erased;
  logic [5:0] spad_net_layers;
  logic [2*4*40-1:0] spad_net_desc;

  // Report every finished window to the sequencer with no distance
  logic seq_byp_valid;
  logic [PKD_JOB_W-1:0] seq_byp_job;
  logic pp_byp_ready;
  logic dist_valid;
  logic dist_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_valid <= 1'b0;
      dist_bank  <= 1'b0;
    end else begin
      dist_valid <= pp_eq_valid && dmap_eq_ready && (pp_eq_wlast != '0);
      dist_bank  <= pp_eq_bank[0];
    end
  end

  pkd_seq #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .fsc_tentative     (1'b0),
      .fsc_desc_tab      ('0),
      .reg_fsc_cfg       (reg_fsc_cfg),
      .reg_seq_cfg       (reg_seq_cfg),
      .reg_seq_ctl       (reg_seq_ctl),
      .reg_seq_ctl_wr    (reg_seq_ctl_wr),
      .reg_cmt_seq       (reg_cmt_seq),
      .seq_stat          (seq_stat),
      .seq_idle          (seq_idle),
      .seq_job_valid     (seq_job_valid),
      .seq_job           (seq_job),
      .mxe_job_ready     (mxe_job_ready),
      .mxe_act_rd_en     (mxe_act_rd_en),
      .mxe_act_rd_hid    (mxe_act_rd_hid),
      .mxe_act_rd_slot   (mxe_act_rd_slot),
      .mxe_act_rd_buf    (mxe_act_rd_buf),
      .mxe_act_rd_row    (mxe_act_rd_row),
      .seq_act_rd_data   (seq_act_rd_data),
      .pp_done_valid     (pp_done_valid),
      .pp_done_job       (pp_done_job),
      .pp_obuf_busy      (pp_obuf_busy),
      .seq_tag_cnt       (seq_tag_cnt),
      .seq_tag_erase     (seq_tag_erase),
      .seq_tag_type      (seq_tag_type),
      .seq_tag_desc      (seq_tag_desc),
      .seq_tag_bank      (seq_tag_bank),
      .seq_tag_fstart    (seq_tag_fstart),
      .seq_tag_flast     (seq_tag_flast),
      .pp_tag_pop        (pp_tag_pop),
      .seq_byp_valid     (seq_byp_valid),
      .seq_byp_job       (seq_byp_job),
      .pp_byp_ready      (pp_byp_ready),
      .pp_eq_valid       (pp_eq_valid),
      .spad_eq_valid     (1'b0),
      .dmap_dist_valid   (dist_valid),
      .dmap_dist_bank    (dist_bank),
      .dmap_dist_sum     (24'd0),
      .dmap_dist_cnt     (6'd0),
      .spad_bank_valid   (2'b11),
      .spad_load_req_bank(2'b00),
      .spad_net_layers   (spad_net_layers),
      .spad_net_desc     (spad_net_desc),
      .seq_bank_free     (seq_bank_free),
      .seq_primary_now   (),
      .seq_evt_overflow  (seq_evt_overflow),
      .seq_evt_erased    (seq_evt_erased),
      .seq_evt_fb_window (),
      .seq_evt_fb_entry  (),
      .seq_evt_mixed_fb  (),
      .seq_evt_fb_redirect(),
      .seq_evt_no_bank   (),
      .seq_evt_swap_refused(),
      .spad_cap_in_on    (1'b0),
      .seq_cap_valid     (),
      .seq_cap_data      (),
      .seq_cap_last      (),
      .seq_cap_void      (),
      .seq_cap_zero      (),
      .seq_cap_erased    (),
      .seq_cap_bank      (),
      .seq_cap_desc      (),
      .seq_cap_fstart    (),
      .spad_src_hold     (1'b0),
      .spad_src_run      (1'b0),
      .spad_src_valid    (1'b0),
      .spad_src_data     (64'd0),
      .spad_src_tag      (1'b0),
      .spad_src_tail     (1'b0),
      .spad_src_last     (1'b0),
      .seq_src_ready     (),
      .seq_src_free      (),
      .seq_evt_src_err   ()
  );

  pkd_mxe #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_mxe (
      .clk            (clk),
      .rst_n          (rst_n),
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

  pkd_pp #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_pp (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .dmap_eq_ready   (dmap_eq_ready),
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

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cyc);
    $fatal(1, "%s", reason);
  endtask

  // Read the bank image the way the scratchpad lays it out
  function automatic logic [127:0] beat(input int bank, input int index);
    return bank_img[BEATS*(2*phase+bank)+index];
  endfunction

  function automatic logic [511:0] weight_word(input int bank, input int address);
    return {
      beat(bank, 259 + 4 * address),
      beat(bank, 258 + 4 * address),
      beat(bank, 257 + 4 * address),
      beat(bank, 256 + 4 * address)
    };
  endfunction

  // Derive the register vectors of the phase
  always_comb begin
    reg_fsc_cfg = PKD_FSC_CFG_RESET;
    reg_fsc_cfg[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W] = params[16*phase+0][15:0];
    reg_fsc_cfg[PKD_FSC_UW_LEN_LSB+:PKD_FSC_UW_LEN_W] = params[16*phase+1][7:0];
    reg_fsc_cfg[PKD_FSC_HDR_REP_LSB+:PKD_FSC_HDR_REP_W] = params[16*phase+2][3:0];
    reg_fsc_cfg[PKD_FSC_PILOT_LEN_LSB+:PKD_FSC_PILOT_LEN_W] = params[16*phase+3][7:0];
    reg_fsc_cfg[PKD_FSC_PILOT_SPACING_LSB+:PKD_FSC_PILOT_SPACING_W] = params[16*phase+4][15:0];
    for (int w = 0; w < PKD_SEQ_CFG_WORDS; w++) reg_seq_cfg[32*w+:32] = params[16*phase+5+w];
    // Keep the reset distance lag when the stimulus leaves the field at 0, which commit refuses
    if (reg_seq_cfg[PKD_SEQ_DIST_LAG_LSB+:PKD_SEQ_DIST_LAG_W] == '0)
      reg_seq_cfg[PKD_SEQ_DIST_LAG_LSB+:PKD_SEQ_DIST_LAG_W] =
          PKD_SEQ_CFG_RESET[PKD_SEQ_DIST_LAG_LSB+:PKD_SEQ_DIST_LAG_W];
    reg_seq_ctl = {31'd0, primary_q};
  end

  // Network descriptors of both banks
  always_comb begin
    spad_net_layers = '0;
    spad_net_desc   = '0;
    for (int b = 0; b < 2; b++) begin
      spad_net_layers[3*b+:3] = beat(b, 0) [34:32];
      for (int l = 0; l < 4; l++) spad_net_desc[160*b+40*l+:40] = beat(b, 1 + l) [39:0];
    end
  end

  // Answer weight, parameter and table reads two clocks after the request
  logic wt_en_s1;
  logic wt_bank_s1;
  logic [7:0] wt_addr_s1;
  logic par_en_s1;
  logic par_bank_s1;
  logic [1:0] par_layer_s1;
  logic [4:0] par_row_s1;
  logic tab_en_s1;
  logic tab_bank_s1;

  always @(posedge clk) begin
    wt_en_s1 <= mxe_wt_rd_en;
    wt_bank_s1 <= mxe_wt_rd_bank;
    wt_addr_s1 <= mxe_wt_rd_addr;
    par_en_s1 <= pp_par_rd_en;
    par_bank_s1 <= pp_par_rd_bank;
    par_layer_s1 <= pp_par_rd_layer;
    par_row_s1 <= pp_par_rd_row;
    tab_en_s1 <= pp_tab_rd_en;
    tab_bank_s1 <= pp_tab_rd_bank;
    if (wt_en_s1) spad_wt_rd_data <= weight_word(wt_bank_s1, wt_addr_s1);
    if (par_en_s1) begin
      logic [127:0] param;
      logic [127:0] desc;
      param = beat(par_bank_s1, 16 + 32 * par_layer_s1 + par_row_s1);
      desc  = beat(par_bank_s1, 1 + par_layer_s1);
      spad_par_bias_i <= param[31:0];
      spad_par_bias_q <= param[63:32];
      spad_par_scale <= param[79:64];
      spad_par_shift <= desc[28:24];
      spad_par_act <= desc[17:16];
    end
    if (tab_en_s1) begin
      for (int b = 0; b < 8; b++) spad_tab_rd_data[128*b+:128] <= beat(tab_bank_s1, 8 + b);
    end
  end

  // Drive the stimulus, one row per clock
  logic [7:0] ctl_bits;
  logic in_reset_q;
  int cmt_delay = -1;
  int fout;
  int overflow_total = 0;
  int items_out = 0;
  int resets = 0;

  always @(posedge clk) begin
    logic [STIM_W-1:0] word;
    cyc <= cyc + 1;
    if (row < stim_len) word = stim[row];
    else begin
      word = '0;
      word[64*LANES+4+:8] = (phase != 0) ? 8'h12 : 8'h02;
    end
    ctl_bits = word[64*LANES+4+:8];
    row <= row + 1;
    rst_n <= !ctl_bits[2];
    phase <= ctl_bits[4];
    fsc_lock <= ctl_bits[0];
    dmap_eq_ready <= ctl_bits[1];
    primary <= ctl_bits[3];
    fsc_t2_cnt <= word[64*LANES+:CNT_W];
    for (int l = 0; l < LANES; l++) begin
      fsc_t2_i[16*l+:16] <= word[64*l+:16];
      fsc_t2_q[16*l+:16] <= word[64*l+16+:16];
      fsc_t2_pos[16*l+:16] <= word[64*l+32+:16];
      fsc_t2_tag[l] <= word[64*l+48];
      fsc_t2_mid[l] <= word[64*l+49];
      fsc_t2_slip[2*l+:2] <= word[64*l+50+:2];
      fsc_t2_type[2*l+:2] <= word[64*l+52+:2];
      fsc_t2_desc[4*l+:4] <= word[64*l+54+:4];
    end
  end

  // Write PRIMARY as a control word and commit the geometry after each reset
  always @(posedge clk) begin
    in_reset_q <= !rst_n;
    primary_q <= primary;
    reg_seq_ctl_wr <= (primary != primary_q);
    reg_cmt_seq <= (cmt_delay == 0);
    if (!rst_n) cmt_delay <= 3;
    else if (cmt_delay >= 0) cmt_delay <= cmt_delay - 1;
    if (primary != primary_q) $fdisplay(fout, "P %0d %0d", cyc, primary);
    if (!rst_n && !in_reset_q && cyc > 2) begin
      resets <= resets + 1;
      $fdisplay(fout, "R %0d", cyc);
      $display("tb: reset under traffic at clock %0d", cyc);
    end
  end

  // Check outputs in reset and log every equalized symbol
  always @(posedge clk) begin
    if (!rst_n && in_reset_q && cyc > 2) begin
      if (pp_eq_valid !== 1'b0) fail("pp_eq_valid high in reset");
      if (seq_job_valid !== 1'b0) fail("seq_job_valid high in reset");
      if (seq_tag_cnt !== '0) fail("seq_tag_cnt not zero in reset");
    end
    if (rst_n && seq_evt_overflow != 0) begin
      overflow_total <= overflow_total + seq_evt_overflow;
      $fdisplay(fout, "O %0d %0d", cyc, seq_evt_overflow);
    end
    if (rst_n && pp_eq_valid && dmap_eq_ready) begin
      if (pp_eq_cnt == 0 || pp_eq_cnt > LANES) fail($sformatf("beat count %0d", pp_eq_cnt));
      for (int l = 0; l < LANES; l++) begin
        logic signed [7:0] value_i;
        logic signed [7:0] value_q;
        value_i = pp_eq_i[8*l+:8];
        value_q = pp_eq_q[8*l+:8];
        if (l < pp_eq_cnt) begin
          if (pp_eq_wlast[l] && l != pp_eq_cnt - 1) fail("window ends inside a beat");
          $fdisplay(fout, "E %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cyc, int'(value_i),
                    int'(value_q), pp_eq_erase[l], pp_eq_type[2*l+:2], pp_eq_desc[4*l+:4],
                    pp_eq_bank[l], pp_eq_fstart[l], pp_eq_flast[l], pp_eq_wlast[l]);
        end
      end
      items_out <= items_out + int'(pp_eq_cnt);
    end
  end

  initial begin
    int fd;
    int quiet;
    $readmemh("banks.hex", bank_img);
    $readmemh("params.hex", params);
    $readmemh("stim.hex", stim);
    fd = $fopen("stim_len.txt", "r");
    if (fd == 0) fail("no stim_len.txt");
    void'($fscanf(fd, "%d", stim_len));
    $fclose(fd);
    if (stim_len > STIM_MAX) fail("stimulus longer than the array");
    fout = $fopen("eq_out.txt", "w");
    $display("tb: %0d stimulus clocks", stim_len);
    wait (row >= stim_len);
    $display("tb: stimulus done at clock %0d, %0d symbols out, %0d segments dropped", cyc,
             items_out, overflow_total);
    quiet = 0;
    for (int n = 0; n < DRAIN_MAX && quiet < 200; n++) begin
      @(posedge clk);
      if (seq_idle && mxe_idle && pp_idle && !pp_eq_valid) quiet++;
      else quiet = 0;
    end
    if (quiet < 200) fail("sequencer not idle after the stimulus");
    if (resets != 1) fail($sformatf("%0d resets under traffic", resets));
    if (seq_bank_free !== 2'b11) fail("bank still marked in use when idle");
    $fdisplay(fout, "D %0d %0d", cyc, overflow_total);
    $fclose(fout);
    $display("tb: idle at clock %0d, %0d symbols out, %0d segments dropped", cyc, items_out,
             overflow_total);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (STIM_MAX + DRAIN_MAX + 1000));
    fail("watchdog");
  end

endmodule
