// Sequencer fallback test

module tb_seq_fallback;

  parameter integer LANES = 4;

  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;
  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer CTL_W = 28;
  localparam integer STIM_W = 64 * LANES + 4 + CTL_W;
  localparam integer STIM_MAX = 400000;
  localparam integer DRAIN_MAX = 40000;
  localparam integer BEATS = 1280;
  localparam integer PHASE_MAX = 24;
  localparam integer WINDOW_MAX = 40000;
  localparam integer REPORT_DELAY = 6;
  localparam integer DIST_SUM_W = 24;
  localparam integer DIST_CNT_W = 6;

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
  logic [31:0] params[16*PHASE_MAX];
  logic [127:0] bank_img[2*BEATS*PHASE_MAX];
  logic [31:0] dist_mean[WINDOW_MAX];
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
  logic ready_on;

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

  // Bank state from the loader model
  logic [1:0] spad_bank_valid;
  logic [1:0] spad_load_req_bank;

  // Distance reports from the demapper model
  logic dmap_dist_valid;
  logic dmap_dist_bank;
  logic [DIST_SUM_W-1:0] dmap_dist_sum;
  logic [DIST_CNT_W-1:0] dmap_dist_cnt;

  // Fallback events and the bypass of windows with no bank
  logic [PKD_EVT_W-1:0] seq_evt_fb_window;
  logic seq_evt_fb_entry;
  logic seq_evt_mixed_fb;
  logic seq_evt_fb_redirect;
  logic seq_evt_no_bank;
  logic seq_evt_swap_refused;
  logic seq_primary_now;
  logic seq_byp_valid;
  logic [PKD_JOB_W-1:0] seq_byp_job;
  logic pp_byp_ready;

  pkd_seq #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .fsc_tentative       (1'b0),
      .fsc_desc_tab        ('0),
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
      .spad_eq_valid       (1'b0),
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
      .spad_cap_in_on      (1'b0),
      .seq_cap_valid       (),
      .seq_cap_data        (),
      .seq_cap_last        (),
      .seq_cap_void        (),
      .seq_cap_zero        (),
      .seq_cap_erased      (),
      .seq_cap_bank        (),
      .seq_cap_desc        (),
      .seq_cap_fstart      (),
      .spad_src_hold       (1'b0),
      .spad_src_run        (1'b0),
      .spad_src_valid      (1'b0),
      .spad_src_data       (64'd0),
      .spad_src_tag        (1'b0),
      .spad_src_tail       (1'b0),
      .spad_src_last       (1'b0),
      .seq_src_ready       (),
      .seq_src_free        (),
      .seq_evt_src_err     ()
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
      .seq_tag_cnt     (seq_tag_cnt),
      .seq_tag_erase   (seq_tag_erase),
      .seq_tag_type    (seq_tag_type),
      .seq_tag_desc    (seq_tag_desc),
      .seq_tag_bank    (seq_tag_bank),
      .seq_tag_fstart  (seq_tag_fstart),
      .seq_tag_flast   (seq_tag_flast),
      .pp_tag_pop      (pp_tag_pop),
      .seq_byp_valid   (seq_byp_valid),
      .seq_byp_job     (seq_byp_job),
      .pp_byp_ready    (pp_byp_ready),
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

  // Read the bank images of the phase the way the scratchpad lays them out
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
  logic [CTL_W-1:0] ctl_bits;
  logic [CTL_W-1:0] ctl_q;
  int fout;
  int overflow_total = 0;
  int items_out = 0;
  int windows_out = 0;

  always @(posedge clk) begin
    logic [STIM_W-1:0] word;
    cyc <= cyc + 1;
    if (row < stim_len) word = stim[row];
    else begin
      word = '0;
      word[64*LANES+4+:CTL_W] = ctl_q & ~(CTL_W'(1) << 0) & ~(CTL_W'(1) << 5) & ~(CTL_W'(1) << 6);
    end
    ctl_bits = word[64*LANES+4+:CTL_W];
    ctl_q <= ctl_bits;
    row <= row + 1;
    rst_n <= !ctl_bits[2];
    fsc_lock <= ctl_bits[0];
    ready_on <= ctl_bits[1];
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

    // Control word writes and commits, each one clock
    reg_seq_ctl_wr <= '0;
    reg_cmt_seq <= 1'b0;
    if (!rst_n) begin
      reg_seq_ctl <= PKD_SEQ_CTL_RESET;
    end else if (ctl_bits[5]) begin
      reg_seq_ctl <= PKD_SEQ_CTL_RESET;
      reg_seq_ctl[PKD_SEQ_PRIMARY_LSB] <= ctl_bits[3];
      reg_seq_ctl[PKD_SEQ_FB_EN_LSB] <= ctl_bits[4];
      reg_seq_ctl_wr <= '1;
      $fdisplay(fout, "W %0d %0d %0d", cyc, ctl_bits[3], ctl_bits[4]);
    end
    if (rst_n && ctl_bits[6]) begin
      $fdisplay(fout, "S %0d %0d %0h %0d %0d %0d %0d %0d %0d %0d", cyc, phase,
                seq_stat[31:0], total_fb_window, total_fb_entry, total_mixed_fb,
                total_fb_redirect, total_no_bank, total_swap_refused, overflow_total);
      phase <= int'(ctl_bits[8+:6]);
      reg_cmt_seq <= 1'b1;
      $fdisplay(fout, "C %0d %0d", cyc, ctl_bits[8+:6]);
    end
  end

  // Output readiness with random gaps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dmap_eq_ready <= 1'b0;
    else dmap_eq_ready <= ready_on && ($urandom_range(99) < 90);
  end

  // Loader model: a request waits for the bank to be free, then the bank is invalid until done
  localparam int LD_IDLE = 0;
  localparam int LD_WAIT = 1;
  localparam int LD_RUN = 2;
  int load_state[2];
  logic [1:0] force_invalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state[0] <= LD_IDLE;
      load_state[1] <= LD_IDLE;
      force_invalid <= 2'b00;
    end else begin
      for (int b = 0; b < 2; b++) begin
        logic request;
        request = ctl_bits[16+b];
        force_invalid[b] <= ctl_bits[18+b];
        case (load_state[b])
          LD_IDLE:
          if (request) begin
            load_state[b] <= LD_WAIT;
            $fdisplay(fout, "L %0d %0d request", cyc, b);
          end
          LD_WAIT:
          if (!request) fail($sformatf("load of bank %0d never started", b));
          else if (seq_bank_free[b]) begin
            load_state[b] <= LD_RUN;
            $fdisplay(fout, "L %0d %0d start", cyc, b);
          end
          default:
          if (!request) begin
            load_state[b] <= LD_IDLE;
            $fdisplay(fout, "L %0d %0d done", cyc, b);
          end
        endcase
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      spad_load_req_bank[b] = (load_state[b] != LD_IDLE);
      spad_bank_valid[b] = (load_state[b] != LD_RUN) && !force_invalid[b];
    end
  end

  // No read of an invalid or loading bank
  always @(posedge clk) begin
    if (rst_n && mxe_wt_rd_en && !spad_bank_valid[mxe_wt_rd_bank])
      fail($sformatf("weight read of invalid bank %0d", mxe_wt_rd_bank));
    if (rst_n && pp_par_rd_en && !spad_bank_valid[pp_par_rd_bank])
      fail($sformatf("parameter read of invalid bank %0d", pp_par_rd_bank));
    if (rst_n && pp_tab_rd_en && !spad_bank_valid[pp_tab_rd_bank])
      fail($sformatf("table read of invalid bank %0d", pp_tab_rd_bank));
  end

  // Demapper model: one report per finished window, sum and count of its clean data symbols
  typedef struct {
    int  due;
    int  bank;
    longint sum;
    int  count;
    int  window;
  } report_t;
  report_t reports[$];
  int window_data = 0;
  int window_bank = 0;

  always @(posedge clk) begin
    dmap_dist_valid <= 1'b0;
    if (!rst_n) begin
      reports.delete();
      window_data = 0;
    end else begin
      if (pp_eq_valid && dmap_eq_ready) begin
        for (int l = 0; l < LANES; l++) begin
          if (l < pp_eq_cnt) begin
            if (pp_eq_type[2*l+:2] == PKD_TYPE_DATA && !pp_eq_erase[l]) window_data++;
            window_bank = pp_eq_bank[l];
            if (pp_eq_wlast[l]) begin
              report_t r;
              logic [31:0] mean;
              mean = dist_mean[windows_out];
              r.due = cyc + REPORT_DELAY;
              r.bank = window_bank;
              r.count = window_data;
              r.sum = longint'(window_data) * longint'(window_bank ? mean[31:16] : mean[15:0]);
              r.window = windows_out;
              reports.push_back(r);
              windows_out++;
              window_data = 0;
            end
          end
        end
      end
      if (reports.size() != 0 && reports[0].due <= cyc) begin
        report_t r;
        r = reports.pop_front();
        dmap_dist_valid <= 1'b1;
        dmap_dist_bank <= 1'(r.bank);
        dmap_dist_sum <= DIST_SUM_W'(r.sum);
        dmap_dist_cnt <= DIST_CNT_W'(r.count);
        $fdisplay(fout, "X %0d %0d %0d %0d %0d", cyc, r.window, r.bank, r.sum, r.count);
      end
    end
  end

  // Count the fallback events
  longint total_fb_window = 0;
  longint total_fb_entry = 0;
  longint total_mixed_fb = 0;
  longint total_fb_redirect = 0;
  longint total_no_bank = 0;
  longint total_swap_refused = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      total_fb_window <= total_fb_window + seq_evt_fb_window;
      total_fb_entry <= total_fb_entry + longint'(seq_evt_fb_entry);
      total_mixed_fb <= total_mixed_fb + longint'(seq_evt_mixed_fb);
      total_fb_redirect <= total_fb_redirect + longint'(seq_evt_fb_redirect);
      total_no_bank <= total_no_bank + longint'(seq_evt_no_bank);
      total_swap_refused <= total_swap_refused + longint'(seq_evt_swap_refused);
    end
  end

  // Log every equalized symbol and the overflow events
  always @(posedge clk) begin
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

  // Progress
  always @(posedge clk) begin
    if (cyc % 50000 == 0 && cyc > 0)
      $display("tb: clock %0d, phase %0d, %0d windows out", cyc, phase, windows_out);
  end

  initial begin
    int fd;
    int quiet;
    int phases;
    int windows;
    $readmemh("banks.hex", bank_img);
    $readmemh("params.hex", params);
    $readmemh("stim.hex", stim);
    $readmemh("dist.hex", dist_mean);
    fd = $fopen("stim_len.txt", "r");
    if (fd == 0) fail("no stim_len.txt");
    void'($fscanf(fd, "%d", stim_len));
    $fclose(fd);
    fd = $fopen("phases.txt", "r");
    if (fd == 0) fail("no phases.txt");
    void'($fscanf(fd, "%d %d", phases, windows));
    $fclose(fd);
    if (stim_len > STIM_MAX) fail("stimulus longer than the array");
    if (phases > PHASE_MAX) fail("more phases than the arrays hold");
    if (windows > WINDOW_MAX) fail("more windows than the distance table holds");
    fout = $fopen("eq_out.txt", "w");
    $display("tb: %0d stimulus clocks, %0d phases, %0d windows expected", stim_len, phases,
             windows);
    wait (row >= stim_len);
    $display("tb: stimulus done at clock %0d, %0d symbols out, %0d segments dropped", cyc,
             items_out, overflow_total);
    quiet = 0;
    for (int n = 0; n < DRAIN_MAX && quiet < 200; n++) begin
      @(posedge clk);
      if (seq_idle && mxe_idle && pp_idle && !pp_eq_valid && reports.size() == 0) quiet++;
      else quiet = 0;
    end
    if (quiet < 200) fail("sequencer not idle after the stimulus");
    $fdisplay(fout, "S %0d %0d %0h %0d %0d %0d %0d %0d %0d %0d", cyc, phase, seq_stat[31:0],
              total_fb_window, total_fb_entry, total_mixed_fb, total_fb_redirect, total_no_bank,
              total_swap_refused, overflow_total);
    $fdisplay(fout, "D %0d %0d", cyc, windows_out);
    $fclose(fout);
    $display("tb: idle at clock %0d, %0d windows and %0d symbols out", cyc, windows_out,
             items_out);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (STIM_MAX + DRAIN_MAX + 1000));
    fail("watchdog");
  end

endmodule
