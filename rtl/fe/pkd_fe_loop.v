// Front-end AGC, blanking and loops

module pkd_fe_loop (
    clk,
    rst_n,
    reg_fe_cfg,
    reg_fe_ctl,
    ctl_word0_wr,
    fe_scale,
    fe_ref_hold,
    fe_valid_s8,
    fe_y_i_s8,
    fe_y_q_s8,
    fe_tag_s8,
    fe_burst_s8,
    fe_drop_pwr,
    fe_drop_act,
    fe_dc_i,
    fe_dc_q,
    fe_iq_gain,
    fe_iq_phase,
    fe_imp_thr,
    fe_smp_cnt,
    fe_smp_i,
    fe_smp_q,
    fe_smp_tag,
    fe_stat,
    fe_evt_relearn,
    fe_ref_valid
);

  parameter integer LANES = 4;

  // Shared tables are included whole, so most of their names go unused here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fe_regs.vh"
  `include "pkd_dec_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam integer SMP_W = PKD_SMP_W;
  localparam integer PROD_W = 2 * SMP_W;
  localparam integer PWR_W = 32;
  localparam integer STATE_W = PKD_FE_STATE_W;
  localparam integer THR_W = 36;
  localparam integer AGC_FRAC = 8;
  localparam integer SUM_W = SMP_W + 2;
  localparam integer ERR_W = PROD_W + 2;
  localparam integer AERR_W = SMP_W + 2;
  localparam integer APROD_W = AERR_W + SMP_W + 1;
  localparam integer RELEARN_UNIT = 2;
  localparam integer SCALE_W = PKD_DEC_STAGES_W;
  localparam integer LEN_W = PKD_FE_RELEARN_W + RELEARN_UNIT + PKD_DEC_STAGE_N;
  localparam integer RUN_W = LEN_W + 1;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};
  localparam [RUN_W-1:0] RUN_LANES = LANES[RUN_W-1:0];
  localparam integer TRAIL_W = $clog2(LANES + 1);

  input wire clk;
  input wire rst_n;
  input wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_cfg;
  input wire [32*PKD_FE_CTL_WORDS-1:0] reg_fe_ctl;
  input wire ctl_word0_wr;
  input wire [SCALE_W-1:0] fe_scale;
  input wire fe_ref_hold;
  input wire fe_valid_s8;
  input wire [SMP_W*LANES-1:0] fe_y_i_s8;
  input wire [SMP_W*LANES-1:0] fe_y_q_s8;
  input wire [LANES-1:0] fe_tag_s8;
  input wire [LANES-1:0] fe_burst_s8;
  input wire [PWR_W-1:0] fe_drop_pwr;
  input wire fe_drop_act;
  output wire [SMP_W-1:0] fe_dc_i;
  output wire [SMP_W-1:0] fe_dc_q;
  output wire [SMP_W-1:0] fe_iq_gain;
  output wire [SMP_W-1:0] fe_iq_phase;
  output reg [THR_W-1:0] fe_imp_thr;
  output reg [CNT_W-1:0] fe_smp_cnt;
  output reg [SMP_W*LANES-1:0] fe_smp_i;
  output reg [SMP_W*LANES-1:0] fe_smp_q;
  output reg [LANES-1:0] fe_smp_tag;
  output wire [32*PKD_FE_STAT_WORDS-1:0] fe_stat;
  output reg [PKD_EVT_W-1:0] fe_evt_relearn;
  output wire fe_ref_valid;

  // Configuration fields
  wire cfg_blank_en = reg_fe_cfg[PKD_FE_BLANK_EN_LSB];
  wire [PKD_FE_IMP_MULT_W-1:0] cfg_imp_mult = reg_fe_cfg[PKD_FE_IMP_MULT_LSB+:PKD_FE_IMP_MULT_W];
  wire [PKD_FE_AGC_TARGET_W-1:0] cfg_agc_target =
      reg_fe_cfg[PKD_FE_AGC_TARGET_LSB+:PKD_FE_AGC_TARGET_W];
  wire [PKD_FE_AGC_SHIFT_W-1:0] cfg_agc_shift = reg_fe_cfg[PKD_FE_AGC_SHIFT_LSB+:PKD_FE_AGC_SHIFT_W];
  wire [PKD_FE_PWR_SHIFT_W-1:0] cfg_pwr_shift = reg_fe_cfg[PKD_FE_PWR_SHIFT_LSB+:PKD_FE_PWR_SHIFT_W];
  wire [PKD_FE_DC_SHIFT_W-1:0] cfg_dc_shift = reg_fe_cfg[PKD_FE_DC_SHIFT_LSB+:PKD_FE_DC_SHIFT_W];
  wire [PKD_FE_IQ_SHIFT_W-1:0] cfg_iq_shift = reg_fe_cfg[PKD_FE_IQ_SHIFT_LSB+:PKD_FE_IQ_SHIFT_W];
  wire [PKD_FE_RELEARN_W-1:0] cfg_relearn = reg_fe_cfg[PKD_FE_RELEARN_LSB+:PKD_FE_RELEARN_W];

  // Loop shifts and relearn length in samples of the decimated stream
  // Each halfband stage in use adds one to every shift and doubles the relearn length, so the
  // register values keep their meaning in symbols at every rate.
  localparam [PKD_FE_DC_SHIFT_W-1:0] DC_SHIFT_RESET =
      PKD_FE_CFG_RESET[PKD_FE_DC_SHIFT_LSB+:PKD_FE_DC_SHIFT_W];
  localparam [PKD_FE_IQ_SHIFT_W-1:0] IQ_SHIFT_RESET =
      PKD_FE_CFG_RESET[PKD_FE_IQ_SHIFT_LSB+:PKD_FE_IQ_SHIFT_W];
  localparam [PKD_FE_AGC_SHIFT_W-1:0] AGC_SHIFT_RESET =
      PKD_FE_CFG_RESET[PKD_FE_AGC_SHIFT_LSB+:PKD_FE_AGC_SHIFT_W];
  localparam [PKD_FE_PWR_SHIFT_W-1:0] PWR_SHIFT_RESET =
      PKD_FE_CFG_RESET[PKD_FE_PWR_SHIFT_LSB+:PKD_FE_PWR_SHIFT_W];
  localparam [PKD_FE_RELEARN_W-1:0] RELEARN_RESET =
      PKD_FE_CFG_RESET[PKD_FE_RELEARN_LSB+:PKD_FE_RELEARN_W];
  reg [PKD_FE_DC_SHIFT_W:0] fe_dc_shift;
  reg [PKD_FE_IQ_SHIFT_W:0] fe_iq_shift;
  reg [PKD_FE_AGC_SHIFT_W:0] fe_agc_shift;
  reg [PKD_FE_PWR_SHIFT_W:0] fe_pwr_shift;
  reg [LEN_W-1:0] fe_relearn_len;
  wire [LEN_W-1:0] fe_relearn_base = {{PKD_DEC_STAGE_N{1'b0}}, cfg_relearn, {RELEARN_UNIT{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_shift <= {1'b0, DC_SHIFT_RESET};
      fe_iq_shift <= {1'b0, IQ_SHIFT_RESET};
      fe_agc_shift <= {1'b0, AGC_SHIFT_RESET};
      fe_pwr_shift <= {1'b0, PWR_SHIFT_RESET};
      fe_relearn_len <= {{PKD_DEC_STAGE_N{1'b0}}, RELEARN_RESET, {RELEARN_UNIT{1'b0}}};
    end else begin
      fe_dc_shift <= {1'b0, cfg_dc_shift} + {{(PKD_FE_DC_SHIFT_W + 1 - SCALE_W) {1'b0}}, fe_scale};
      fe_iq_shift <= {1'b0, cfg_iq_shift} + {{(PKD_FE_IQ_SHIFT_W + 1 - SCALE_W) {1'b0}}, fe_scale};
      fe_agc_shift <= {1'b0, cfg_agc_shift} +
          {{(PKD_FE_AGC_SHIFT_W + 1 - SCALE_W) {1'b0}}, fe_scale};
      fe_pwr_shift <= {1'b0, cfg_pwr_shift} +
          {{(PKD_FE_PWR_SHIFT_W + 1 - SCALE_W) {1'b0}}, fe_scale};
      fe_relearn_len <= fe_relearn_base << fe_scale;
    end
  end

  // Control fields
  wire ctl_dc_freeze = reg_fe_ctl[PKD_FE_DC_FREEZE_LSB];
  wire ctl_iq_freeze = reg_fe_ctl[PKD_FE_IQ_FREEZE_LSB];
  wire ctl_agc_freeze = reg_fe_ctl[PKD_FE_AGC_FREEZE_LSB];
  wire ctl_dc_load = ctl_word0_wr && reg_fe_ctl[PKD_FE_DC_LOAD_LSB];
  wire ctl_iq_load = ctl_word0_wr && reg_fe_ctl[PKD_FE_IQ_LOAD_LSB];
  wire ctl_agc_load = ctl_word0_wr && reg_fe_ctl[PKD_FE_AGC_LOAD_LSB];

  // Saturate to a 16-bit sample
  function automatic [SMP_W-1:0] sat16;
    input signed [APROD_W-1:0] value;
    begin
      if (value > $signed(35'sd32767)) begin
        sat16 = 16'h7FFF;
      end else if (value < $signed(-35'sd32768)) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[SMP_W-1:0];
      end
    end
  endfunction

  // Saturate a signed state update
  function automatic [STATE_W-1:0] sat_signed;
    input signed [ERR_W+1:0] value;
    begin
      if (value > $signed({{(ERR_W - STATE_W + 3) {1'b0}}, {(STATE_W - 1) {1'b1}}})) begin
        sat_signed = {1'b0, {(STATE_W - 1) {1'b1}}};
      end else if (value < $signed({{(ERR_W - STATE_W + 3) {1'b1}}, {(STATE_W - 1) {1'b0}}})) begin
        sat_signed = {1'b1, {(STATE_W - 1) {1'b0}}};
      end else begin
        sat_signed = value[STATE_W-1:0];
      end
    end
  endfunction

  integer lane_out;
  integer lane_sum;
  integer lane_err;

  reg [STATE_W-1:0] fe_dc_i_state;
  reg [STATE_W-1:0] fe_dc_q_state;
  reg [STATE_W-1:0] fe_iq_gain_state;
  reg [STATE_W-1:0] fe_iq_phase_state;
  reg [STATE_W-1:0] fe_agc_gain_state;
  reg [STATE_W-1:0] fe_agc_pwr_state;
  wire [SMP_W-1:0] fe_agc_gain = fe_agc_gain_state[31:16];

  assign fe_dc_i = fe_dc_i_state[31:16];
  assign fe_dc_q = fe_dc_q_state[31:16];
  assign fe_iq_gain = fe_iq_gain_state[31:16];
  assign fe_iq_phase = fe_iq_phase_state[31:16];

  // Stage 9 to 11 control
  reg fe_valid_s9;
  reg fe_valid_s10;
  reg [LANES-1:0] fe_tag_s9;

  assign fe_ref_valid = fe_valid_s10;
  reg [LANES-1:0] fe_tag_s10;
  reg [LANES-1:0] fe_burst_s9;
  reg [LANES-1:0] fe_burst_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s9 <= 1'b0;
      fe_valid_s10 <= 1'b0;
      fe_tag_s9 <= {LANES{1'b0}};
      fe_tag_s10 <= {LANES{1'b0}};
      fe_burst_s9 <= {LANES{1'b0}};
      fe_burst_s10 <= {LANES{1'b0}};
    end else begin
      fe_valid_s9 <= fe_valid_s8;
      fe_valid_s10 <= fe_valid_s9;
      fe_tag_s9 <= fe_tag_s8;
      fe_tag_s10 <= fe_tag_s9;
      fe_burst_s9 <= fe_burst_s8;
      fe_burst_s10 <= fe_burst_s9;
    end
  end

  // Per-lane AGC, blanking and loop terms
  wire [ SMP_W*LANES-1:0] fe_z_i_s10;
  wire [ SMP_W*LANES-1:0] fe_z_q_s10;
  wire [ SMP_W*LANES-1:0] fe_y_i_s10;
  wire [ SMP_W*LANES-1:0] fe_y_q_s10;
  wire [ PWR_W*LANES-1:0] fe_pwr_s10;
  wire [ ERR_W*LANES-1:0] fe_gain_err_s12;
  wire [ ERR_W*LANES-1:0] fe_phase_err_s12;
  wire [AERR_W*LANES-1:0] fe_agc_err_s12;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      wire signed [SMP_W-1:0] y_i_s8 = fe_y_i_s8[SMP_W*gl+:SMP_W];
      wire signed [SMP_W-1:0] y_q_s8 = fe_y_q_s8[SMP_W*gl+:SMP_W];
      wire signed [SMP_W:0] gain = {1'b0, fe_agc_gain};

      // Stage 9, AGC products and input squares
      reg signed [SMP_W-1:0] y_i_s9;
      reg signed [SMP_W-1:0] y_q_s9;
      reg signed [APROD_W-1:0] agc_i_s9;
      reg signed [APROD_W-1:0] agc_q_s9;
      reg [PROD_W-1:0] sq_i_s9;
      reg [PROD_W-1:0] sq_q_s9;

      always @(posedge clk) begin
        y_i_s9   <= y_i_s8;
        y_q_s9   <= y_q_s8;
        agc_i_s9 <= y_i_s8 * gain;
        agc_q_s9 <= y_q_s8 * gain;
        sq_i_s9  <= y_i_s8 * y_i_s8;
        sq_q_s9  <= y_q_s8 * y_q_s8;
      end

      // Stage 10, AGC shift and saturation, input power
      reg signed [SMP_W-1:0] y_i_s10;
      reg signed [SMP_W-1:0] y_q_s10;
      reg signed [SMP_W-1:0] z_i_s10;
      reg signed [SMP_W-1:0] z_q_s10;
      reg [PWR_W-1:0] pwr_s10;

      always @(posedge clk) begin
        y_i_s10 <= y_i_s9;
        y_q_s10 <= y_q_s9;
        z_i_s10 <= sat16(agc_i_s9 >>> AGC_FRAC);
        z_q_s10 <= sat16(agc_q_s9 >>> AGC_FRAC);
        pwr_s10 <= sq_i_s9 + sq_q_s9;
      end

      // Stage 11, output power and IQ products
      reg [PROD_W-1:0] zz_i_s11;
      reg [PROD_W-1:0] zz_q_s11;
      reg signed [PROD_W-1:0] zz_iq_s11;

      always @(posedge clk) begin
        zz_i_s11  <= z_i_s10 * z_i_s10;
        zz_q_s11  <= z_q_s10 * z_q_s10;
        zz_iq_s11 <= z_i_s10 * z_q_s10;
      end

      // Stage 12, per-lane loop errors
      // Output power keeps its upper half only
      // verilator lint_off UNUSEDSIGNAL
      wire [PWR_W-1:0] out_pwr = zz_i_s11 + zz_q_s11;
      // verilator lint_on UNUSEDSIGNAL
      reg signed [ERR_W-1:0] gain_err_s12;
      reg signed [ERR_W-1:0] phase_err_s12;
      reg signed [AERR_W-1:0] agc_err_s12;

      always @(posedge clk) begin
        gain_err_s12  <= $signed({2'b00, zz_q_s11}) - $signed({2'b00, zz_i_s11});
        phase_err_s12 <= {{(ERR_W - PROD_W) {zz_iq_s11[PROD_W-1]}}, zz_iq_s11};
        agc_err_s12   <= $signed({3'b000, cfg_agc_target}) - $signed({2'b00, out_pwr[PWR_W-1:16]});
      end

      assign fe_z_i_s10[SMP_W*gl+:SMP_W] = z_i_s10;
      assign fe_z_q_s10[SMP_W*gl+:SMP_W] = z_q_s10;
      assign fe_y_i_s10[SMP_W*gl+:SMP_W] = y_i_s10;
      assign fe_y_q_s10[SMP_W*gl+:SMP_W] = y_q_s10;
      assign fe_pwr_s10[PWR_W*gl+:PWR_W] = pwr_s10;
      assign fe_gain_err_s12[ERR_W*gl+:ERR_W] = gain_err_s12;
      assign fe_phase_err_s12[ERR_W*gl+:ERR_W] = phase_err_s12;
      assign fe_agc_err_s12[AERR_W*gl+:AERR_W] = agc_err_s12;
    end
  endgenerate

  // Stage 11, blanking and output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_smp_cnt <= {CNT_W{1'b0}};
      fe_smp_tag <= {LANES{1'b0}};
    end else begin
      fe_smp_cnt <= fe_valid_s10 ? LANES[CNT_W-1:0] : {CNT_W{1'b0}};
      fe_smp_tag <= fe_valid_s10 ? fe_tag_s10 : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (lane_out = 0; lane_out < LANES; lane_out = lane_out + 1) begin
      if (cfg_blank_en && fe_tag_s10[lane_out]) begin
        fe_smp_i[SMP_W*lane_out+:SMP_W] <= {SMP_W{1'b0}};
        fe_smp_q[SMP_W*lane_out+:SMP_W] <= {SMP_W{1'b0}};
      end else begin
        fe_smp_i[SMP_W*lane_out+:SMP_W] <= fe_z_i_s10[SMP_W*lane_out+:SMP_W];
        fe_smp_q[SMP_W*lane_out+:SMP_W] <= fe_z_q_s10[SMP_W*lane_out+:SMP_W];
      end
    end
  end

  // Stage 11, lane sums of the DC error and input power
  reg signed [SUM_W-1:0] fe_dc_sum_i;
  reg signed [SUM_W-1:0] fe_dc_sum_q;
  reg [PWR_W+1:0] fe_pwr_sum;
  reg signed [SUM_W-1:0] fe_dc_sum_i_s11;
  reg signed [SUM_W-1:0] fe_dc_sum_q_s11;
  reg [PWR_W-1:0] fe_pwr_mean_s11;

  always @* begin
    fe_dc_sum_i = {SUM_W{1'b0}};
    fe_dc_sum_q = {SUM_W{1'b0}};
    fe_pwr_sum  = {(PWR_W + 2) {1'b0}};
    for (lane_sum = 0; lane_sum < LANES; lane_sum = lane_sum + 1) begin
      fe_dc_sum_i = fe_dc_sum_i + {{(SUM_W - SMP_W) {fe_y_i_s10[SMP_W*lane_sum+SMP_W-1]}}, fe_y_i_s10[SMP_W*lane_sum+:SMP_W]};
      fe_dc_sum_q = fe_dc_sum_q + {{(SUM_W - SMP_W) {fe_y_q_s10[SMP_W*lane_sum+SMP_W-1]}}, fe_y_q_s10[SMP_W*lane_sum+:SMP_W]};
      fe_pwr_sum = fe_pwr_sum + {2'b00, fe_pwr_s10[PWR_W*lane_sum+:PWR_W]};
    end
  end

  always @(posedge clk) begin
    fe_dc_sum_i_s11 <= fe_dc_sum_i;
    fe_dc_sum_q_s11 <= fe_dc_sum_q;
    fe_pwr_mean_s11 <= fe_pwr_sum[LANE_SHIFT+:PWR_W];
  end

  // Burst run in samples up to the newest lane, counting the trailing lanes when the run restarts
  reg [TRAIL_W-1:0] fe_burst_trail;
  integer lane_trail;

  always @* begin
    fe_burst_trail = {TRAIL_W{1'b0}};
    for (lane_trail = 0; lane_trail < LANES; lane_trail = lane_trail + 1) begin
      if (fe_burst_s10[lane_trail]) begin
        fe_burst_trail = fe_burst_trail + 1'b1;
      end else begin
        fe_burst_trail = {TRAIL_W{1'b0}};
      end
    end
  end

  reg [RUN_W-1:0] fe_burst_run;
  wire [RUN_W:0] fe_burst_sum = {1'b0, fe_burst_run} + {1'b0, RUN_LANES};
  wire [RUN_W-1:0] fe_burst_next = !(&fe_burst_s10) ?
      {{(RUN_W - TRAIL_W) {1'b0}}, fe_burst_trail} :
      (fe_burst_sum[RUN_W] ? RUN_MAX : fe_burst_sum[RUN_W-1:0]);

  // Update qualifiers, valid and untagged, or valid while relearning
  // The DC and IQ loops also hold while the frame unit marks reference symbols at this stage, because
  // their real-valued symbols would pull both loops off a proper signal. The AGC keeps running.
  reg fe_ref_hold_r;
  reg fe_upd_s11;
  reg fe_upd_s12;
  reg fe_upd_s13;
  reg fe_upd_s14;
  reg fe_corr_upd_s11;
  reg fe_corr_upd_s12;
  reg fe_corr_upd_s13;
  reg fe_tagged_s11;
  reg fe_valid_s11;
  reg fe_relearn_act;
  wire fe_relearn = (cfg_relearn != {PKD_FE_RELEARN_W{1'b0}}) &&
      (fe_burst_run > {1'b0, fe_relearn_len});
  wire fe_pwr_upd = fe_valid_s11 && (!fe_tagged_s11 || fe_relearn);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ref_hold_r <= 1'b0;
      fe_upd_s11 <= 1'b0;
      fe_upd_s12 <= 1'b0;
      fe_upd_s13 <= 1'b0;
      fe_upd_s14 <= 1'b0;
      fe_corr_upd_s11 <= 1'b0;
      fe_corr_upd_s12 <= 1'b0;
      fe_corr_upd_s13 <= 1'b0;
      fe_tagged_s11 <= 1'b0;
      fe_valid_s11 <= 1'b0;
      fe_burst_run <= {RUN_W{1'b0}};
      fe_relearn_act <= 1'b0;
      fe_evt_relearn <= {PKD_EVT_W{1'b0}};
    end else begin
      fe_ref_hold_r <= fe_ref_hold;
      fe_upd_s11 <= fe_valid_s10 && !(|fe_tag_s10);
      fe_upd_s12 <= fe_upd_s11;
      fe_upd_s13 <= fe_upd_s12;
      fe_upd_s14 <= fe_upd_s13;
      fe_corr_upd_s11 <= fe_valid_s10 && !(|fe_tag_s10) && !fe_ref_hold_r;
      fe_corr_upd_s12 <= fe_corr_upd_s11;
      fe_corr_upd_s13 <= fe_corr_upd_s12;
      fe_tagged_s11 <= |fe_tag_s10;
      fe_valid_s11 <= fe_valid_s10;
      if (fe_valid_s10) begin
        fe_burst_run <= fe_burst_next;
      end
      if (fe_valid_s11) begin
        fe_relearn_act <= fe_relearn;
      end
      fe_evt_relearn <= {{(PKD_EVT_W - 1) {1'b0}}, fe_valid_s11 && fe_relearn && !fe_relearn_act};
    end
  end

  // Stage 13, lane sums of the IQ and AGC errors
  reg signed [ ERR_W+1:0] fe_gain_sum;
  reg signed [ ERR_W+1:0] fe_phase_sum;
  reg signed [AERR_W-1:0] fe_agc_sum;
  reg signed [ ERR_W+1:0] fe_gain_sum_s13;
  reg signed [ ERR_W+1:0] fe_phase_sum_s13;
  reg signed [AERR_W-1:0] fe_agc_sum_s13;

  always @* begin
    fe_gain_sum  = {(ERR_W + 2) {1'b0}};
    fe_phase_sum = {(ERR_W + 2) {1'b0}};
    fe_agc_sum   = {AERR_W{1'b0}};
    for (lane_err = 0; lane_err < LANES; lane_err = lane_err + 1) begin
      fe_gain_sum  = fe_gain_sum + {{2{fe_gain_err_s12[ERR_W*lane_err+ERR_W-1]}}, fe_gain_err_s12[ERR_W*lane_err+:ERR_W]};
      fe_phase_sum = fe_phase_sum + {{2{fe_phase_err_s12[ERR_W*lane_err+ERR_W-1]}}, fe_phase_err_s12[ERR_W*lane_err+:ERR_W]};
      fe_agc_sum = fe_agc_sum + $signed(fe_agc_err_s12[AERR_W*lane_err+:AERR_W]);
    end
  end

  always @(posedge clk) begin
    fe_gain_sum_s13  <= fe_gain_sum;
    fe_phase_sum_s13 <= fe_phase_sum;
    fe_agc_sum_s13   <= fe_agc_sum;
  end

  // Stage 14, AGC step product
  reg signed [APROD_W+1:0] fe_agc_prod_s14;

  always @(posedge clk) begin
    fe_agc_prod_s14 <= fe_agc_sum_s13 * $signed({1'b0, fe_agc_gain});
  end

  // Loop steps
  wire signed [SUM_W+15:0] fe_dc_step_i = ($signed({fe_dc_sum_i_s11, 16'h0000})) >>> fe_dc_shift;
  wire signed [SUM_W+15:0] fe_dc_step_q = ($signed({fe_dc_sum_q_s11, 16'h0000})) >>> fe_dc_shift;
  wire signed [ERR_W+1:0] fe_dc_next_i = $signed(
      {{(ERR_W + 2 - STATE_W) {fe_dc_i_state[STATE_W-1]}}, fe_dc_i_state}
  ) + $signed(
      {{(ERR_W - SUM_W - 14) {fe_dc_step_i[SUM_W+15]}}, fe_dc_step_i}
  );
  wire signed [ERR_W+1:0] fe_dc_next_q = $signed(
      {{(ERR_W + 2 - STATE_W) {fe_dc_q_state[STATE_W-1]}}, fe_dc_q_state}
  ) + $signed(
      {{(ERR_W - SUM_W - 14) {fe_dc_step_q[SUM_W+15]}}, fe_dc_step_q}
  );
  wire signed [ERR_W+1:0] fe_gain_step = fe_gain_sum_s13 >>> fe_iq_shift;
  wire signed [ERR_W+1:0] fe_phase_step = fe_phase_sum_s13 >>> fe_iq_shift;
  wire signed [ERR_W+1:0] fe_iq_gain_next = $signed(
      {{(ERR_W + 2 - STATE_W) {fe_iq_gain_state[STATE_W-1]}}, fe_iq_gain_state}
  ) - fe_gain_step;
  wire signed [ERR_W+1:0] fe_iq_phase_next = $signed(
      {{(ERR_W + 2 - STATE_W) {fe_iq_phase_state[STATE_W-1]}}, fe_iq_phase_state}
  ) - fe_phase_step;
  wire signed [APROD_W+1:0] fe_agc_step = fe_agc_prod_s14 >>> fe_agc_shift;
  wire signed [APROD_W+2:0] fe_agc_next = $signed(
      {{(APROD_W + 3 - STATE_W) {1'b0}}, fe_agc_gain_state}
  ) + fe_agc_step;
  wire signed [PWR_W:0] fe_pwr_diff = $signed(
      {1'b0, fe_pwr_mean_s11}
  ) - $signed(
      {1'b0, fe_agc_pwr_state}
  );
  // The step never exceeds the difference, so its sign bit is not needed after the add
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PWR_W:0] fe_pwr_step = fe_pwr_diff >>> fe_pwr_shift;
  // verilator lint_on UNUSEDSIGNAL

  // DC state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_i_state <= {STATE_W{1'b0}};
      fe_dc_q_state <= {STATE_W{1'b0}};
    end else if (ctl_dc_load) begin
      fe_dc_i_state <= reg_fe_ctl[PKD_FE_DC_I_VAL_LSB+:STATE_W];
      fe_dc_q_state <= reg_fe_ctl[PKD_FE_DC_Q_VAL_LSB+:STATE_W];
    end else if (fe_corr_upd_s11 && !ctl_dc_freeze) begin
      fe_dc_i_state <= sat_signed(fe_dc_next_i);
      fe_dc_q_state <= sat_signed(fe_dc_next_q);
    end
  end

  // IQ state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_iq_gain_state  <= PKD_FE_IQ_GAIN_RESET;
      fe_iq_phase_state <= {STATE_W{1'b0}};
    end else if (ctl_iq_load) begin
      fe_iq_gain_state  <= reg_fe_ctl[PKD_FE_IQ_GAIN_VAL_LSB+:STATE_W];
      fe_iq_phase_state <= reg_fe_ctl[PKD_FE_IQ_PHASE_VAL_LSB+:STATE_W];
    end else if (fe_corr_upd_s13 && !ctl_iq_freeze) begin
      fe_iq_gain_state  <= sat_signed(fe_iq_gain_next);
      fe_iq_phase_state <= sat_signed(fe_iq_phase_next);
    end
  end

  // AGC gain and input power
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_agc_gain_state <= PKD_FE_AGC_GAIN_RESET;
      fe_agc_pwr_state  <= PKD_FE_AGC_PWR_RESET;
    end else if (ctl_agc_load) begin
      fe_agc_gain_state <= reg_fe_ctl[PKD_FE_AGC_GAIN_VAL_LSB+:STATE_W];
      fe_agc_pwr_state  <= reg_fe_ctl[PKD_FE_AGC_PWR_VAL_LSB+:STATE_W];
    end else if (!ctl_agc_freeze) begin
      if (fe_upd_s14) begin
        if (fe_agc_next < 0) begin
          fe_agc_gain_state <= {STATE_W{1'b0}};
        end else if (fe_agc_next > $signed(
                {{(APROD_W + 3 - STATE_W) {1'b0}}, {STATE_W{1'b1}}}
            )) begin
          fe_agc_gain_state <= {STATE_W{1'b1}};
        end else begin
          fe_agc_gain_state <= fe_agc_next[STATE_W-1:0];
        end
      end
      if (fe_pwr_upd) begin
        fe_agc_pwr_state <= fe_agc_pwr_state + fe_pwr_step[PWR_W-1:0];
      end
    end
  end

  // Impulse threshold from the held power
  // Register both factors first, so the product starts from flops on both sides.
  reg [PWR_W-1:0] fe_thr_pwr;
  reg [PKD_FE_IMP_MULT_W-1:0] fe_thr_mult;
  reg fe_thr_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_thr_pwr   <= {PWR_W{1'b0}};
      fe_thr_mult  <= {PKD_FE_IMP_MULT_W{1'b0}};
      fe_thr_valid <= 1'b0;
    end else begin
      fe_thr_pwr   <= fe_agc_pwr_state;
      fe_thr_mult  <= cfg_imp_mult;
      fe_thr_valid <= 1'b1;
    end
  end

  // The four fraction bits of the multiple are dropped
  // verilator lint_off UNUSEDSIGNAL
  wire [THR_W+3:0] fe_thr_prod = {8'h00, fe_thr_pwr} * {32'd0, fe_thr_mult};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_imp_thr <= {THR_W{1'b1}};
    end else if (fe_thr_valid) begin
      fe_imp_thr <= fe_thr_prod[THR_W+3:4];
    end
  end

  // Status words
  reg fe_tag_act;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_tag_act <= 1'b0;
    end else if (fe_valid_s10) begin
      fe_tag_act <= |fe_tag_s10;
    end
  end

  assign fe_stat = {
    29'd0,
    fe_relearn_act,
    fe_tag_act,
    fe_drop_act,
    fe_drop_pwr,
    fe_agc_pwr_state,
    fe_agc_gain_state,
    fe_iq_phase_state,
    fe_iq_gain_state,
    fe_dc_q_state,
    fe_dc_i_state
  };

endmodule
