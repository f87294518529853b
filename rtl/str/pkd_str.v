// Symbol timing recovery

module pkd_str (
    clk,
    rst_n,
    mf_smp_cnt,
    mf_smp_i,
    mf_smp_q,
    mf_smp_tag,
    mf_input_idle,
    str_input_idle,
    str_t2_cnt,
    str_t2_i,
    str_t2_q,
    str_t2_tag,
    str_t2_mid,
    str_t2_slip,
    str_t2_at,
    str_lock,
    reg_str_cfg,
    reg_str_ctl,
    reg_str_ctl_wr,
    str_stat,
    str_evt_skip,
    str_evt_insert
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "pkd_str_regs.vh"

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer CFG_WORDS = PKD_STR_CFG_WORDS;
  localparam integer CTL_WORDS = PKD_STR_CTL_WORDS;
  localparam integer STAT_WORDS = PKD_STR_STAT_WORDS;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] mf_smp_cnt;
  input wire [LANES*16-1:0] mf_smp_i;
  input wire [LANES*16-1:0] mf_smp_q;
  input wire [LANES-1:0] mf_smp_tag;
  input wire mf_input_idle;
  output wire str_input_idle;
  output reg [CNT_W-1:0] str_t2_cnt;
  output reg [LANES*16-1:0] str_t2_i;
  output reg [LANES*16-1:0] str_t2_q;
  output reg [LANES-1:0] str_t2_tag;
  output reg [LANES-1:0] str_t2_mid;
  output reg [2*LANES-1:0] str_t2_slip;
  output reg [PKD_REF_AT_W-1:0] str_t2_at;
  output wire str_lock;
  input wire [32*CFG_WORDS-1:0] reg_str_cfg;
  input wire [32*CTL_WORDS-1:0] reg_str_ctl;
  input wire [CTL_WORDS-1:0] reg_str_ctl_wr;
  output wire [32*STAT_WORDS-1:0] str_stat;
  output reg [2:0] str_evt_skip;
  output reg [2:0] str_evt_insert;

  localparam integer STEP_MUL_W = 33;
  localparam integer KICK_W = 29;
  localparam integer FARROW_DEPTH = 8;
  localparam integer MARK_STAGE = 1;
  localparam integer INJ_W = 8;
  localparam [31:0] INJ_STEP_QUARTER = 32'h1000_0000;
  localparam [31:0] INJ_STEP_HALF = 32'h2000_0000;
  localparam [31:0] INJ_STEP_3_4 = 32'h3000_0000;
  localparam [31:0] INJ_STEP_7_8 = 32'h3800_0000;
  localparam integer PEND_W = 3;
  localparam [PEND_W-1:0] PEND_MAX = 3'd7;
  localparam integer IDLE_DEPTH = FARROW_DEPTH + 6;

  integer j;
  genvar lane;

  // Register the configuration fields
  reg [31:0] str_step_nom_r;
  reg [15:0] str_recip_r;
  reg [4:0] str_kp_shift_r;
  reg [4:0] str_ki_shift_r;
  reg str_open_loop_r;
  reg str_mu_force_r;
  reg [3:0] str_mon_shift_r;
  reg [14:0] str_mu_value_r;
  reg [3:0] str_lock_span_r;
  reg [2:0] str_lock_avg_r;
  reg [7:0] str_slip_thr_r;
  reg [7:0] str_lock_on_r;
  reg [7:0] str_lock_off_r;
  reg [15:0] str_phase_init_r;
  reg [3:0] str_acq_kp_r;
  reg [3:0] str_acq_ki_r;
  reg [3:0] str_track_kp_r;
  reg [3:0] str_track_ki_r;
  reg [7:0] str_erase_thr_r;

  always @(posedge clk) begin
    str_step_nom_r   <= reg_str_cfg[PKD_STR_STEP_LSB+:PKD_STR_STEP_W];
    str_recip_r      <= reg_str_cfg[PKD_STR_RECIP_LSB+:PKD_STR_RECIP_W];
    str_kp_shift_r   <= reg_str_cfg[PKD_STR_KP_SHIFT_LSB+:PKD_STR_KP_SHIFT_W];
    str_ki_shift_r   <= reg_str_cfg[PKD_STR_KI_SHIFT_LSB+:PKD_STR_KI_SHIFT_W];
    str_open_loop_r  <= reg_str_cfg[PKD_STR_OPEN_LOOP_LSB];
    str_mu_force_r   <= reg_str_cfg[PKD_STR_MU_FORCE_LSB];
    str_mon_shift_r  <= reg_str_cfg[PKD_STR_MON_SHIFT_LSB+:PKD_STR_MON_SHIFT_W];
    str_mu_value_r   <= reg_str_cfg[PKD_STR_MU_VALUE_LSB+:PKD_STR_MU_VALUE_W];
    str_lock_span_r  <= reg_str_cfg[PKD_STR_LOCK_SPAN_LSB+:PKD_STR_LOCK_SPAN_W];
    str_lock_avg_r   <= reg_str_cfg[PKD_STR_LOCK_AVG_LSB+:PKD_STR_LOCK_AVG_W];
    str_slip_thr_r   <= reg_str_cfg[PKD_STR_SLIP_THR_LSB+:PKD_STR_SLIP_THR_W];
    str_lock_on_r    <= reg_str_cfg[PKD_STR_LOCK_ON_LSB+:PKD_STR_LOCK_ON_W];
    str_lock_off_r   <= reg_str_cfg[PKD_STR_LOCK_OFF_LSB+:PKD_STR_LOCK_OFF_W];
    str_phase_init_r <= reg_str_cfg[PKD_STR_PHASE_INIT_LSB+:PKD_STR_PHASE_INIT_W];
    str_acq_kp_r     <= reg_str_cfg[PKD_STR_ACQ_KP_LSB+:PKD_STR_ACQ_KP_W];
    str_acq_ki_r     <= reg_str_cfg[PKD_STR_ACQ_KI_LSB+:PKD_STR_ACQ_KI_W];
    str_track_kp_r   <= reg_str_cfg[PKD_STR_TRACK_KP_LSB+:PKD_STR_TRACK_KP_W];
    str_track_ki_r   <= reg_str_cfg[PKD_STR_TRACK_KI_LSB+:PKD_STR_TRACK_KI_W];
    str_erase_thr_r  <= reg_str_cfg[PKD_STR_ERASE_THR_LSB+:PKD_STR_ERASE_THR_W];
  end

  // Register the control strobes
  reg str_restart_r;
  reg str_inject_skip_r;
  reg str_inject_insert_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_restart_r       <= 1'b0;
      str_inject_skip_r   <= 1'b0;
      str_inject_insert_r <= 1'b0;
    end else begin
      str_restart_r       <= reg_str_ctl_wr[0] && reg_str_ctl[PKD_STR_RESTART_LSB];
      str_inject_skip_r   <= reg_str_ctl_wr[0] && reg_str_ctl[PKD_STR_STEP_SKIP_LSB];
      str_inject_insert_r <= reg_str_ctl_wr[0] && reg_str_ctl[PKD_STR_STEP_INSERT_LSB];
    end
  end

  // Choose the ramp rates of injected steps, the fastest that keep every sample between zero and
  // one strobe, so the NCO cannot overrun on an insert ramp above 2 samples per symbol
  reg [1:0] str_inj_rate_skip_r;
  reg [1:0] str_inj_rate_insert_r;

  always @(posedge clk) begin
    str_inj_rate_skip_r <= (str_step_nom_r < INJ_STEP_QUARTER) ? 2'd1 : 2'd0;
    if (str_step_nom_r <= INJ_STEP_HALF) begin
      str_inj_rate_insert_r <= 2'd0;
    end else if (str_step_nom_r <= INJ_STEP_3_4) begin
      str_inj_rate_insert_r <= 2'd1;
    end else if (str_step_nom_r <= INJ_STEP_7_8) begin
      str_inj_rate_insert_r <= 2'd2;
    end else begin
      str_inj_rate_insert_r <= 2'd3;
    end
  end

  // NCO, strobe selection and packing
  wire str_swap;
  wire [LANES*STEP_MUL_W-1:0] str_nco_mult;
  wire signed [KICK_W-1:0] str_kick;
  wire str_mon_skip;
  wire str_mon_insert;
  wire str_mon_erase;
  wire [CNT_W-1:0] str_nco_cnt_s1;
  wire signed [KICK_W+2:0] str_nco_kick_s1;
  wire [INJ_W-1:0] str_inj_next;
  wire str_inj_dir_next;
  wire [1:0] str_inj_rate_next;
  wire str_hold;
  wire [CNT_W-1:0] str_cnt_s5;
  wire [LANES*64-1:0] str_tap_i_s5;
  wire [LANES*64-1:0] str_tap_q_s5;
  wire [LANES*15-1:0] str_mu_s5;
  wire [LANES-1:0] str_tag_s5;
  wire [LANES-1:0] str_mid_s5;
  wire [2*LANES-1:0] str_slip_s5;
  wire [PKD_REF_AT_W-1:0] str_at_s5;

  pkd_str_nco #(
      .LANES(LANES),
      .CNT_W(CNT_W),
      .STEP_MUL_W(STEP_MUL_W),
      .KICK_W(KICK_W),
      .INJ_W(INJ_W),
      .AT_W(PKD_REF_AT_W)
  ) u_nco (
      .clk                (clk),
      .rst_n              (rst_n),
      .mf_smp_cnt         (mf_smp_cnt),
      .mf_smp_i           (mf_smp_i),
      .mf_smp_q           (mf_smp_q),
      .mf_smp_tag         (mf_smp_tag),
      .str_restart        (str_restart_r),
      .str_inject_skip    (str_inject_skip_r),
      .str_inject_insert  (str_inject_insert_r),
      .str_swap           (str_swap),
      .str_phase_init     (str_phase_init_r),
      .str_recip          (str_recip_r),
      .str_mu_force       (str_mu_force_r),
      .str_mu_value       (str_mu_value_r),
      .str_inj_rate_skip  (str_inj_rate_skip_r),
      .str_inj_rate_insert(str_inj_rate_insert_r),
      .str_nco_mult       (str_nco_mult),
      .str_kick           (str_kick),
      .str_nco_cnt_s1     (str_nco_cnt_s1),
      .str_nco_kick_s1    (str_nco_kick_s1),
      .str_inj_next       (str_inj_next),
      .str_inj_dir_next   (str_inj_dir_next),
      .str_inj_rate_next  (str_inj_rate_next),
      .str_hold           (str_hold),
      .str_cnt_s5         (str_cnt_s5),
      .str_tap_i_s5       (str_tap_i_s5),
      .str_tap_q_s5       (str_tap_q_s5),
      .str_mu_s5          (str_mu_s5),
      .str_tag_s5         (str_tag_s5),
      .str_mid_s5         (str_mid_s5),
      .str_slip_s5        (str_slip_s5),
      .str_at_s5          (str_at_s5)
  );

  // Interpolate I and Q in every lane
  wire [LANES*16-1:0] str_y_i_s13;
  wire [LANES*16-1:0] str_y_q_s13;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      pkd_str_farrow u_farrow_i (
          .clk          (clk),
          .str_tap_m1_s0(str_tap_i_s5[64*lane+:16]),
          .str_tap_0_s0 (str_tap_i_s5[64*lane+16+:16]),
          .str_tap_1_s0 (str_tap_i_s5[64*lane+32+:16]),
          .str_tap_2_s0 (str_tap_i_s5[64*lane+48+:16]),
          .str_mu_s0    (str_mu_s5[15*lane+:15]),
          .str_y_s8     (str_y_i_s13[16*lane+:16])
      );
      pkd_str_farrow u_farrow_q (
          .clk          (clk),
          .str_tap_m1_s0(str_tap_q_s5[64*lane+:16]),
          .str_tap_0_s0 (str_tap_q_s5[64*lane+16+:16]),
          .str_tap_1_s0 (str_tap_q_s5[64*lane+32+:16]),
          .str_tap_2_s0 (str_tap_q_s5[64*lane+48+:16]),
          .str_mu_s0    (str_mu_s5[15*lane+:15]),
          .str_y_s8     (str_y_q_s13[16*lane+:16])
      );
    end
  endgenerate

  // Delay the item labels beside the interpolators
  reg [CNT_W*FARROW_DEPTH-1:0] str_cnt_pipe;
  reg [LANES-1:0] str_tag_dly[0:FARROW_DEPTH-1];
  reg [LANES-1:0] str_mid_dly[0:FARROW_DEPTH-1];
  reg [2*LANES-1:0] str_slip_dly[0:FARROW_DEPTH-1];
  reg [PKD_REF_AT_W-1:0] str_at_dly[0:FARROW_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_cnt_pipe <= {CNT_W * FARROW_DEPTH{1'b0}};
    end else begin
      str_cnt_pipe <= {str_cnt_pipe[CNT_W*(FARROW_DEPTH-1)-1:0], str_cnt_s5};
    end
  end

  // Mark monitor slips on the items of the NCO clock whose phase crossed the sector edge. The
  // monitor decides MARK_STAGE + 6 clocks after that NCO clock, when its items sit in this stage.
  wire [31:0] str_mark_cnt = {{(32 - CNT_W) {1'b0}}, str_cnt_pipe[CNT_W*MARK_STAGE+:CNT_W]};
  reg [PEND_W-1:0] str_mon_skip_pend;
  reg [PEND_W-1:0] str_mon_ins_pend;
  reg [PEND_W-1:0] str_mon_skip_v;
  reg [PEND_W-1:0] str_mon_ins_v;
  reg [2*LANES-1:0] str_mark_slip_v;

  always @(*) begin
    str_mon_skip_v  = str_mon_skip_pend;
    str_mon_ins_v   = str_mon_ins_pend;
    str_mark_slip_v = str_slip_dly[MARK_STAGE];
    if (str_mon_skip && (str_mon_skip_v != PEND_MAX)) begin
      str_mon_skip_v = str_mon_skip_v + 1'b1;
    end
    if (str_mon_insert && (str_mon_ins_v != PEND_MAX)) begin
      str_mon_ins_v = str_mon_ins_v + 1'b1;
    end
    for (j = 0; j < LANES; j = j + 1) begin
      if ((j < str_mark_cnt) && !str_mid_dly[MARK_STAGE][j] &&
          (str_mark_slip_v[2*j+:2] == PKD_SLIP_NONE)) begin
        if (str_mon_skip_v != {PEND_W{1'b0}}) begin
          str_mark_slip_v[2*j+:2] = PKD_SLIP_SKIP;
          str_mon_skip_v = str_mon_skip_v - 1'b1;
        end else if (str_mon_ins_v != {PEND_W{1'b0}}) begin
          str_mark_slip_v[2*j+:2] = PKD_SLIP_INSERT;
          str_mon_ins_v = str_mon_ins_v - 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_mon_skip_pend <= {PEND_W{1'b0}};
      str_mon_ins_pend  <= {PEND_W{1'b0}};
    end else if (str_restart_r) begin
      str_mon_skip_pend <= {PEND_W{1'b0}};
      str_mon_ins_pend  <= {PEND_W{1'b0}};
    end else begin
      str_mon_skip_pend <= str_mon_skip_v;
      str_mon_ins_pend  <= str_mon_ins_v;
    end
  end

  // Carry the monitor's timing erasure of each clock to the output beside the input tags, which
  // alone feed the detector and the lock sums. Erased items must keep driving the loop, or a phase
  // held near the half-symbol point would never be pulled back.
  localparam integer ERASE_DEPTH = FARROW_DEPTH - MARK_STAGE - 1;
  reg [ERASE_DEPTH-1:0] str_erase_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_erase_pipe <= {ERASE_DEPTH{1'b0}};
    end else begin
      str_erase_pipe <= {str_erase_pipe[ERASE_DEPTH-2:0], str_mon_erase};
    end
  end

  always @(posedge clk) begin
    str_tag_dly[0]  <= str_tag_s5;
    str_mid_dly[0]  <= str_mid_s5;
    str_slip_dly[0] <= str_slip_s5;
    str_at_dly[0]   <= str_at_s5;
    for (j = 1; j < FARROW_DEPTH; j = j + 1) begin
      str_at_dly[j]   <= str_at_dly[j-1];
      str_tag_dly[j]  <= str_tag_dly[j-1];
      str_mid_dly[j]  <= str_mid_dly[j-1];
      str_slip_dly[j] <= (j == MARK_STAGE + 1) ? str_mark_slip_v : str_slip_dly[j-1];
    end
  end

  wire [CNT_W-1:0] str_cnt_s13 = str_cnt_pipe[CNT_W*(FARROW_DEPTH-1)+:CNT_W];
  wire [LANES-1:0] str_tag_s13 = str_tag_dly[FARROW_DEPTH-1];
  wire [LANES-1:0] str_mid_s13 = str_mid_dly[FARROW_DEPTH-1];
  wire [2*LANES-1:0] str_slip_s13 = str_slip_dly[FARROW_DEPTH-1];
  wire str_erase_s13 = str_erase_pipe[ERASE_DEPTH-1];

  // Drive the T/2 stream, idle lanes at zero
  reg [2:0] str_skips_v;
  reg [2:0] str_inserts_v;
  reg [LANES*16-1:0] str_i_v;
  reg [LANES*16-1:0] str_q_v;
  reg [LANES-1:0] str_tag_v;
  reg [LANES-1:0] str_erase_v;
  reg [LANES-1:0] str_mid_v;
  reg [2*LANES-1:0] str_slip_v;
  reg [LANES-1:0] str_t2_in_tag;

  always @(*) begin
    str_skips_v   = 3'd0;
    str_inserts_v = 3'd0;
    str_i_v       = {LANES * 16{1'b0}};
    str_q_v       = {LANES * 16{1'b0}};
    str_tag_v     = {LANES{1'b0}};
    str_erase_v   = {LANES{1'b0}};
    str_mid_v     = {LANES{1'b0}};
    str_slip_v    = {2 * LANES{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      if (j < str_cnt_s13) begin
        str_i_v[16*j+:16]  = str_y_i_s13[16*j+:16];
        str_q_v[16*j+:16]  = str_y_q_s13[16*j+:16];
        str_tag_v[j]       = str_tag_s13[j];
        str_erase_v[j]     = str_tag_s13[j] || str_erase_s13;
        str_mid_v[j]       = str_mid_s13[j];
        str_slip_v[2*j+:2] = str_slip_s13[2*j+:2];
        if (str_slip_s13[2*j+:2] == PKD_SLIP_SKIP) begin
          str_skips_v = str_skips_v + 1'b1;
        end
        if (str_slip_s13[2*j+:2] == PKD_SLIP_INSERT) begin
          str_inserts_v = str_inserts_v + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_t2_cnt     <= {CNT_W{1'b0}};
      str_t2_i       <= {LANES * 16{1'b0}};
      str_t2_q       <= {LANES * 16{1'b0}};
      str_t2_tag     <= {LANES{1'b0}};
      str_t2_in_tag  <= {LANES{1'b0}};
      str_t2_mid     <= {LANES{1'b0}};
      str_t2_slip    <= {2 * LANES{1'b0}};
      str_t2_at      <= {PKD_REF_AT_W{1'b0}};
      str_evt_skip   <= 3'd0;
      str_evt_insert <= 3'd0;
    end else begin
      str_t2_cnt     <= str_cnt_s13;
      str_t2_i       <= str_i_v;
      str_t2_q       <= str_q_v;
      str_t2_tag     <= str_erase_v;
      str_t2_in_tag  <= str_tag_v;
      str_t2_mid     <= str_mid_v;
      str_t2_slip    <= str_slip_v;
      str_t2_at      <= str_at_dly[FARROW_DEPTH-1];
      str_evt_skip   <= str_skips_v;
      str_evt_insert <= str_inserts_v;
    end
  end

  // Loop filter, phase monitor and lock detector
  wire [31:0] str_freq;
  wire [31:0] str_step_now;
  wire [31:0] str_spread_on;
  wire [31:0] str_spread_mid;
  wire [ 7:0] str_spans;
  wire [15:0] str_monitor;
  wire [31:0] str_error;

  pkd_str_loop #(
      .LANES(LANES),
      .CNT_W(CNT_W),
      .STEP_MUL_W(STEP_MUL_W),
      .KICK_W(KICK_W),
      .INJ_W(INJ_W)
  ) u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .str_restart      (str_restart_r),
      .str_step_nom     (str_step_nom_r),
      .str_kp_shift     (str_kp_shift_r),
      .str_ki_shift     (str_ki_shift_r),
      .str_acq_kp       (str_acq_kp_r),
      .str_acq_ki       (str_acq_ki_r),
      .str_track_kp     (str_track_kp_r),
      .str_track_ki     (str_track_ki_r),
      .str_open_loop    (str_open_loop_r),
      .str_mon_shift    (str_mon_shift_r),
      .str_slip_thr     (str_slip_thr_r),
      .str_erase_thr    (str_erase_thr_r),
      .str_hold         (str_hold),
      .str_out_cnt      (str_t2_cnt),
      .str_out_i        (str_t2_i),
      .str_out_q        (str_t2_q),
      .str_out_tag      (str_t2_in_tag),
      .str_out_mid      (str_t2_mid),
      .str_out_slip     (str_t2_slip),
      .str_nco_cnt_s1   (str_nco_cnt_s1),
      .str_nco_kick_s1  (str_nco_kick_s1),
      .str_inj_next     (str_inj_next),
      .str_inj_dir_next (str_inj_dir_next),
      .str_inj_rate_next(str_inj_rate_next),
      .str_nco_mult     (str_nco_mult),
      .str_kick         (str_kick),
      .str_mon_skip     (str_mon_skip),
      .str_mon_insert   (str_mon_insert),
      .str_mon_erase    (str_mon_erase),
      .str_lock         (str_lock),
      .str_freq         (str_freq),
      .str_step_now     (str_step_now),
      .str_monitor      (str_monitor),
      .str_error        (str_error)
  );

  // Carry the input-idle flag through the pipeline beside the items
  // The filter passes the flag behind its last sample before the stop, and the six NCO stages and the
  // interpolator keep it behind the items of that sample. Frame sync takes it one clock ahead of the
  // forced lock below.
  reg [IDLE_DEPTH-1:0] str_idle_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_idle_pipe <= {IDLE_DEPTH{1'b0}};
    end else begin
      str_idle_pipe <= {str_idle_pipe[IDLE_DEPTH-2:0], mf_input_idle};
    end
  end

  assign str_input_idle = str_idle_pipe[IDLE_DEPTH-1];

  // Force the lock low while the input is idle. The detector keeps its averages over the stop,
  // because no item reaches it then, so lock returns with the first samples after the resume
  // and frame sync can search at once.
  reg  str_idle_r;
  wire str_lock_det;
  assign str_lock = str_lock_det && !str_idle_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_idle_r <= 1'b0;
    end else begin
      str_idle_r <= str_input_idle;
    end
  end

  // Compare the timing error at the on-time and midpoint phases
  pkd_str_lock #(
      .LANES(LANES),
      .CNT_W(CNT_W)
  ) u_lock (
      .clk           (clk),
      .rst_n         (rst_n),
      .str_restart   (str_restart_r),
      .str_open_loop (str_open_loop_r),
      .str_lock_span (str_lock_span_r),
      .str_lock_avg  (str_lock_avg_r),
      .str_lock_on   (str_lock_on_r),
      .str_lock_off  (str_lock_off_r),
      .str_out_cnt   (str_t2_cnt),
      .str_out_i     (str_t2_i),
      .str_out_q     (str_t2_q),
      .str_out_tag   (str_t2_in_tag),
      .str_out_mid   (str_t2_mid),
      .str_out_slip  (str_t2_slip),
      .str_lock      (str_lock_det),
      .str_spread_on (str_spread_on),
      .str_spread_mid(str_spread_mid),
      .str_spans     (str_spans),
      .str_swap      (str_swap)
  );

  // Pack the status words
  assign str_stat[PKD_STR_FREQ_LSB+:PKD_STR_FREQ_W] = str_freq;
  assign str_stat[PKD_STR_STEP_NOW_LSB+:PKD_STR_STEP_NOW_W] = str_step_now;
  assign str_stat[PKD_STR_SPREAD_ON_LSB+:PKD_STR_SPREAD_ON_W] = str_spread_on;
  assign str_stat[PKD_STR_SPREAD_MID_LSB+:PKD_STR_SPREAD_MID_W] = str_spread_mid;
  assign str_stat[PKD_STR_LOCK_LSB] = str_lock;
  assign str_stat[PKD_STR_LOCK_LSB+1+:7] = 7'd0;
  assign str_stat[PKD_STR_SPANS_LSB+:PKD_STR_SPANS_W] = str_spans;
  assign str_stat[PKD_STR_MONITOR_LSB+:PKD_STR_MONITOR_W] = str_monitor;
  assign str_stat[PKD_STR_ERROR_LSB+:PKD_STR_ERROR_W] = str_error;

endmodule
