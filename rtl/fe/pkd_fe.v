// Front end

module pkd_fe (
    clk,
    rst_n,
    adc_valid,
    adc_i,
    adc_q,
    fe_smp_cnt,
    fe_smp_i,
    fe_smp_q,
    fe_smp_tag,
    reg_fe_cfg,
    reg_fe_ctl,
    reg_fe_ctl_wr,
    reg_dec_stages,
    fsc_ref_hold,
    fsc_ref_grp,
    fe_ref_grp,
    fe_input_idle,
    fe_stat,
    fe_evt_clip,
    fe_evt_impulse,
    fe_evt_dropout,
    fe_evt_relearn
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
  localparam integer ADC_W = PKD_ADC_W;
  localparam integer SMP_W = PKD_SMP_W;
  localparam integer PROD_W = 2 * SMP_W;
  localparam integer PWR_W = 32;
  localparam integer THR_W = 36;
  localparam integer IQ_FRAC = 14;

  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire [ADC_W*LANES-1:0] adc_i;
  input wire [ADC_W*LANES-1:0] adc_q;
  output wire [CNT_W-1:0] fe_smp_cnt;
  output wire [SMP_W*LANES-1:0] fe_smp_i;
  output wire [SMP_W*LANES-1:0] fe_smp_q;
  output wire [LANES-1:0] fe_smp_tag;
  input wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_cfg;
  input wire [32*PKD_FE_CTL_WORDS-1:0] reg_fe_ctl;
  // Only control word 0 carries strobed actions
  // verilator lint_off UNUSEDSIGNAL
  input wire [PKD_FE_CTL_WORDS-1:0] reg_fe_ctl_wr;
  // verilator lint_on UNUSEDSIGNAL
  input wire [PKD_DEC_STAGES_W-1:0] reg_dec_stages;
  input wire fsc_ref_hold;
  input wire [PKD_REF_GRP_W-1:0] fsc_ref_grp;
  output wire [PKD_REF_IDX_W-1:0] fe_ref_grp;
  output reg fe_input_idle;
  output wire [32*PKD_FE_STAT_WORDS-1:0] fe_stat;
  output wire [PKD_EVT_W-1:0] fe_evt_clip;
  output wire [PKD_EVT_W-1:0] fe_evt_impulse;
  output wire [PKD_EVT_W-1:0] fe_evt_dropout;
  output wire [PKD_EVT_W-1:0] fe_evt_relearn;

  // Configuration fields
  wire cfg_clip_en = reg_fe_cfg[PKD_FE_CLIP_EN_LSB];
  wire cfg_imp_en = reg_fe_cfg[PKD_FE_IMP_EN_LSB];
  wire cfg_drop_en = reg_fe_cfg[PKD_FE_DROP_EN_LSB];
  wire [PKD_FE_CLIP_LEVEL_W-1:0] cfg_clip_level =
      reg_fe_cfg[PKD_FE_CLIP_LEVEL_LSB+:PKD_FE_CLIP_LEVEL_W];
  wire [PKD_FE_DROP_LEVEL_W-1:0] cfg_drop_level =
      reg_fe_cfg[PKD_FE_DROP_LEVEL_LSB+:PKD_FE_DROP_LEVEL_W];
  wire [PKD_FE_DROP_SHIFT_W-1:0] cfg_drop_shift =
      reg_fe_cfg[PKD_FE_DROP_SHIFT_LSB+:PKD_FE_DROP_SHIFT_W];

  // Loop state applied to the samples
  wire signed [SMP_W-1:0] fe_dc_i;
  wire signed [SMP_W-1:0] fe_dc_q;
  wire signed [SMP_W-1:0] fe_iq_gain;
  wire signed [SMP_W-1:0] fe_iq_phase;
  wire [THR_W-1:0] fe_imp_thr;
  wire [PKD_FE_GUARD_PRE_W-1:0] cfg_guard_pre =
      reg_fe_cfg[PKD_FE_GUARD_PRE_LSB+:PKD_FE_GUARD_PRE_W];
  wire [PKD_FE_GUARD_POST_W-1:0] cfg_guard_post =
      reg_fe_cfg[PKD_FE_GUARD_POST_LSB+:PKD_FE_GUARD_POST_W];

  // Saturate to a 16-bit sample
  function automatic [SMP_W-1:0] sat16;
    input signed [PROD_W:0] value;
    begin
      if (value > 33'sd32767) begin
        sat16 = 16'h7FFF;
      end else if (value < -33'sd32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[SMP_W-1:0];
      end
    end
  endfunction

  integer lane;

  // Loop scale, the halfband stages in use
  localparam [PKD_DEC_STAGES_W-1:0] SCALE_MAX = PKD_DEC_STAGE_N[PKD_DEC_STAGES_W-1:0];
  reg [PKD_DEC_STAGES_W-1:0] fe_scale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_scale <= {PKD_DEC_STAGES_W{1'b0}};
    end else begin
      fe_scale <= (reg_dec_stages > SCALE_MAX) ? SCALE_MAX : reg_dec_stages;
    end
  end

  // Input-idle timeout
  localparam integer IDLE_W = PKD_FE_IDLE_RUN_W;
  wire [PKD_FE_IDLE_TIMEOUT_W-1:0] cfg_idle_timeout =
      reg_fe_cfg[PKD_FE_IDLE_TIMEOUT_LSB+:PKD_FE_IDLE_TIMEOUT_W];
  wire [IDLE_W-1:0] fe_idle_limit = {cfg_idle_timeout, {PKD_FE_IDLE_UNIT_LOG2{1'b0}}};
  reg [IDLE_W-1:0] fe_idle_run;
  wire [IDLE_W-1:0] fe_idle_run_next = (&fe_idle_run) ? fe_idle_run : fe_idle_run + 1'b1;

  // Arm the timeout at the first group after reset, so that an ADC not yet started is not idle
  reg fe_idle_armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_idle_armed <= 1'b0;
    end else if (adc_valid) begin
      fe_idle_armed <= 1'b1;
    end
  end

  // Count the clocks without a valid group, saturating
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_idle_run   <= {IDLE_W{1'b0}};
      fe_input_idle <= 1'b0;
    end else if (adc_valid) begin
      fe_idle_run   <= {IDLE_W{1'b0}};
      fe_input_idle <= 1'b0;
    end else begin
      fe_idle_run   <= fe_idle_run_next;
      fe_input_idle <= fe_idle_armed && (cfg_idle_timeout != {PKD_FE_IDLE_TIMEOUT_W{1'b0}}) &&
          (fe_idle_run_next >= fe_idle_limit);
    end
  end

  // Stage 0, ADC register
  reg fe_valid_s0;
  reg [ADC_W*LANES-1:0] fe_adc_i_s0;
  reg [ADC_W*LANES-1:0] fe_adc_q_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s0 <= 1'b0;
    end else begin
      fe_valid_s0 <= adc_valid;
    end
  end

  always @(posedge clk) begin
    fe_adc_i_s0 <= adc_i;
    fe_adc_q_s0 <= adc_q;
  end

  // Valid pipeline of stages 1 to 7
  reg fe_valid_s1;
  reg fe_valid_s2;
  reg fe_valid_s3;
  reg fe_valid_s4;
  reg fe_valid_s5;
  reg fe_valid_s6;
  reg fe_valid_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s1 <= 1'b0;
      fe_valid_s2 <= 1'b0;
      fe_valid_s3 <= 1'b0;
      fe_valid_s4 <= 1'b0;
      fe_valid_s5 <= 1'b0;
      fe_valid_s6 <= 1'b0;
      fe_valid_s7 <= 1'b0;
    end else begin
      fe_valid_s1 <= fe_valid_s0;
      fe_valid_s2 <= fe_valid_s1;
      fe_valid_s3 <= fe_valid_s2;
      fe_valid_s4 <= fe_valid_s3;
      fe_valid_s5 <= fe_valid_s4;
      fe_valid_s6 <= fe_valid_s5;
      fe_valid_s7 <= fe_valid_s6;
    end
  end

  // Per-lane datapath of stages 1 to 7
  wire [SMP_W*LANES-1:0] fe_y_i_s6;
  wire [SMP_W*LANES-1:0] fe_y_q_s6;
  wire [LANES-1:0] fe_clip_s6;
  wire [LANES-1:0] fe_imp_s6;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      wire signed [ADC_W:0] code_i = {fe_adc_i_s0[ADC_W*gl+ADC_W-1], fe_adc_i_s0[ADC_W*gl+:ADC_W]};
      wire signed [ADC_W:0] code_q = {fe_adc_q_s0[ADC_W*gl+ADC_W-1], fe_adc_q_s0[ADC_W*gl+:ADC_W]};
      wire signed [ADC_W:0] level = $signed({1'b0, cfg_clip_level});
      wire clip_hit = (code_i >= level) || (-code_i >= level) || (code_q >= level) ||
          (-code_q >= level);
      wire signed [PROD_W:0] code_i_x = {{(PROD_W - ADC_W - 4) {code_i[ADC_W]}}, code_i, 4'b0000};
      wire signed [PROD_W:0] code_q_x = {{(PROD_W - ADC_W - 4) {code_q[ADC_W]}}, code_q, 4'b0000};
      wire signed [PROD_W:0] dc_i_x = {{(PROD_W + 1 - SMP_W) {fe_dc_i[SMP_W-1]}}, fe_dc_i};
      wire signed [PROD_W:0] dc_q_x = {{(PROD_W + 1 - SMP_W) {fe_dc_q[SMP_W-1]}}, fe_dc_q};
      wire signed [PROD_W:0] dc_i_diff = code_i_x - dc_i_x;
      wire signed [PROD_W:0] dc_q_diff = code_q_x - dc_q_x;

      // Stage 1, DC removal and clip compare
      reg signed [SMP_W-1:0] e_i_s1;
      reg signed [SMP_W-1:0] e_q_s1;
      reg clip_s1;

      always @(posedge clk) begin
        e_i_s1  <= sat16(dc_i_diff);
        e_q_s1  <= sat16(dc_q_diff);
        clip_s1 <= cfg_clip_en && clip_hit;
      end

      // Stage 2, IQ products
      reg signed [SMP_W-1:0] e_i_s2;
      reg signed [PROD_W-1:0] mul_gain_s2;
      reg signed [PROD_W-1:0] mul_phase_s2;
      reg clip_s2;

      always @(posedge clk) begin
        e_i_s2 <= e_i_s1;
        mul_gain_s2 <= fe_iq_gain * e_q_s1;
        mul_phase_s2 <= fe_iq_phase * e_i_s1;
        clip_s2 <= clip_s1;
      end

      // Stage 3, IQ sum and saturation
      wire signed [PROD_W:0] iq_sum = mul_gain_s2 + mul_phase_s2;
      reg signed [SMP_W-1:0] y_i_s3;
      reg signed [SMP_W-1:0] y_q_s3;
      reg clip_s3;

      always @(posedge clk) begin
        y_i_s3  <= e_i_s2;
        y_q_s3  <= sat16(iq_sum >>> IQ_FRAC);
        clip_s3 <= clip_s2;
      end

      // Stage 4, squares
      reg signed [SMP_W-1:0] y_i_s4;
      reg signed [SMP_W-1:0] y_q_s4;
      reg [PROD_W-1:0] sq_i_s4;
      reg [PROD_W-1:0] sq_q_s4;
      reg clip_s4;

      always @(posedge clk) begin
        y_i_s4  <= y_i_s3;
        y_q_s4  <= y_q_s3;
        sq_i_s4 <= y_i_s3 * y_i_s3;
        sq_q_s4 <= y_q_s3 * y_q_s3;
        clip_s4 <= clip_s3;
      end

      // Stage 5, sample power
      reg signed [SMP_W-1:0] y_i_s5;
      reg signed [SMP_W-1:0] y_q_s5;
      reg [PWR_W-1:0] pwr_s5;
      reg clip_s5;

      always @(posedge clk) begin
        y_i_s5  <= y_i_s4;
        y_q_s5  <= y_q_s4;
        pwr_s5  <= sq_i_s4 + sq_q_s4;
        clip_s5 <= clip_s4;
      end

      // Stage 6, impulse compare
      reg signed [SMP_W-1:0] y_i_s6;
      reg signed [SMP_W-1:0] y_q_s6;
      reg clip_s6;
      reg imp_s6;

      always @(posedge clk) begin
        y_i_s6  <= y_i_s5;
        y_q_s6  <= y_q_s5;
        clip_s6 <= clip_s5;
        imp_s6  <= cfg_imp_en && ({{(THR_W - PWR_W) {1'b0}}, pwr_s5} > fe_imp_thr);
      end

      assign fe_y_i_s6[SMP_W*gl+:SMP_W] = y_i_s6;
      assign fe_y_q_s6[SMP_W*gl+:SMP_W] = y_q_s6;
      assign fe_clip_s6[gl] = clip_s6;
      assign fe_imp_s6[gl] = imp_s6;
    end
  endgenerate

  // Dropout detector
  // The power is taken on the ADC codes around a slow copy of the DC estimate, because the DC loop
  // itself jitters by more than the level on a zero input and a block variance would also fire on
  // pilot blocks.
  localparam integer STATE_W = PKD_FE_STATE_W;
  localparam integer RES_W = ADC_W + 1;
  localparam integer SQ_W = 2 * RES_W;
  localparam integer DPWR_W = 2 * ADC_W + 1;
  localparam integer GSUM_W = DPWR_W + LANE_SHIFT;
  localparam integer BLOCK_MIN = PKD_FE_DROP_BLOCK_MIN;
  localparam integer BLOCK_MAX = PKD_FE_DROP_BLOCK_MAX;
  localparam integer POS_W = BLOCK_MAX;
  localparam [PKD_FE_DROP_SHIFT_W-1:0] SHIFT_LO = BLOCK_MIN[PKD_FE_DROP_SHIFT_W-1:0];
  localparam [PKD_FE_DROP_SHIFT_W-1:0] SHIFT_HI = BLOCK_MAX[PKD_FE_DROP_SHIFT_W-1:0];
  localparam [PKD_FE_DROP_SHIFT_W-1:0] SHIFT_RESET =
      PKD_FE_CFG_RESET[PKD_FE_DROP_SHIFT_LSB+:PKD_FE_DROP_SHIFT_W];

  // Block length in samples and groups
  wire [PKD_FE_DROP_SHIFT_W-1:0] fe_drop_log2 = (cfg_drop_shift < SHIFT_LO) ? SHIFT_LO :
      ((cfg_drop_shift > SHIFT_HI) ? SHIFT_HI : cfg_drop_shift);
  wire [PKD_FE_DROP_SHIFT_W-1:0] fe_drop_glog2 = fe_drop_log2 - LANE_SHIFT[PKD_FE_DROP_SHIFT_W-1:0];
  wire [POS_W-1:0] fe_drop_mask = ~({POS_W{1'b1}} << fe_drop_glog2);

  // Reference, loaded with the DC state and held while a dropout is detected
  // It follows the DC state four times slower than the DC loop follows the input, which keeps its
  // jitter about 7 dB below that of the DC state.
  localparam [PKD_FE_DC_SHIFT_W:0] REF_SHIFT_RESET =
      {1'b0, PKD_FE_CFG_RESET[PKD_FE_DC_SHIFT_LSB+:PKD_FE_DC_SHIFT_W]} +
      PKD_FE_DROP_REF_LAG[PKD_FE_DC_SHIFT_W:0] - LANE_SHIFT[PKD_FE_DC_SHIFT_W:0];

  wire [PKD_FE_DC_SHIFT_W-1:0] cfg_dc_shift = reg_fe_cfg[PKD_FE_DC_SHIFT_LSB+:PKD_FE_DC_SHIFT_W];
  reg [PKD_FE_DC_SHIFT_W:0] fe_drop_ref_shift;

  // Register the reference shift, which keeps the configuration out of the update path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_drop_ref_shift <= REF_SHIFT_RESET;
    end else begin
      fe_drop_ref_shift <= {1'b0, cfg_dc_shift} +
          {{(PKD_FE_DC_SHIFT_W + 1 - PKD_DEC_STAGES_W) {1'b0}}, fe_scale} +
          PKD_FE_DROP_REF_LAG[PKD_FE_DC_SHIFT_W:0] - LANE_SHIFT[PKD_FE_DC_SHIFT_W:0];
    end
  end
  reg signed [STATE_W-1:0] fe_drop_ref_i;
  reg signed [STATE_W-1:0] fe_drop_ref_q;
  wire fe_drop_now;
  wire fe_drop_ref_load = reg_fe_ctl_wr[0] && reg_fe_ctl[PKD_FE_DC_LOAD_LSB];
  wire signed [STATE_W:0] fe_drop_ref_diff_i = $signed(
      {fe_dc_i[SMP_W-1], fe_dc_i, 16'h0000}
  ) - $signed(
      {fe_drop_ref_i[STATE_W-1], fe_drop_ref_i}
  );
  wire signed [STATE_W:0] fe_drop_ref_diff_q = $signed(
      {fe_dc_q[SMP_W-1], fe_dc_q, 16'h0000}
  ) - $signed(
      {fe_drop_ref_q[STATE_W-1], fe_drop_ref_q}
  );
  // The reference stays between its old value and the DC state, so the step needs no sign bit
  // verilator lint_off UNUSEDSIGNAL
  wire signed [STATE_W:0] fe_drop_ref_step_i = fe_drop_ref_diff_i >>> fe_drop_ref_shift;
  wire signed [STATE_W:0] fe_drop_ref_step_q = fe_drop_ref_diff_q >>> fe_drop_ref_shift;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_drop_ref_i <= {STATE_W{1'b0}};
      fe_drop_ref_q <= {STATE_W{1'b0}};
    end else if (fe_drop_ref_load) begin
      fe_drop_ref_i <= {reg_fe_ctl[PKD_FE_DC_I_VAL_LSB+16+:16], 16'h0000};
      fe_drop_ref_q <= {reg_fe_ctl[PKD_FE_DC_Q_VAL_LSB+16+:16], 16'h0000};
    end else if (fe_valid_s6 && !fe_drop_now) begin
      fe_drop_ref_i <= fe_drop_ref_i + fe_drop_ref_step_i[STATE_W-1:0];
      fe_drop_ref_q <= fe_drop_ref_q + fe_drop_ref_step_q[STATE_W-1:0];
    end
  end

  // Stages 1 to 3, residual, squares and group power
  wire [DPWR_W*LANES-1:0] fe_drop_sq_s3;

  genvar gd;
  generate
    for (gd = 0; gd < LANES; gd = gd + 1) begin : g_drop_lane
      wire signed [RES_W-1:0] code_i = {
        fe_adc_i_s0[ADC_W*gd+ADC_W-1], fe_adc_i_s0[ADC_W*gd+:ADC_W]
      };
      wire signed [RES_W-1:0] code_q = {
        fe_adc_q_s0[ADC_W*gd+ADC_W-1], fe_adc_q_s0[ADC_W*gd+:ADC_W]
      };
      wire signed [RES_W-1:0] ref_i = {fe_drop_ref_i[STATE_W-1], fe_drop_ref_i[STATE_W-1:20]};
      wire signed [RES_W-1:0] ref_q = {fe_drop_ref_q[STATE_W-1], fe_drop_ref_q[STATE_W-1:20]};
      reg signed [RES_W-1:0] res_i_s1;
      reg signed [RES_W-1:0] res_q_s1;

      always @(posedge clk) begin
        res_i_s1 <= code_i - ref_i;
        res_q_s1 <= code_q - ref_q;
      end

      // A residual is at most 4095 in size, so its square fits two bits below the product width
      // verilator lint_off UNUSEDSIGNAL
      wire signed [SQ_W-1:0] prod_i = res_i_s1 * res_i_s1;
      wire signed [SQ_W-1:0] prod_q = res_q_s1 * res_q_s1;
      // verilator lint_on UNUSEDSIGNAL
      reg [DPWR_W-2:0] sq_i_s2;
      reg [DPWR_W-2:0] sq_q_s2;
      reg [DPWR_W-1:0] pwr_s3;

      always @(posedge clk) begin
        sq_i_s2 <= prod_i[DPWR_W-2:0];
        sq_q_s2 <= prod_q[DPWR_W-2:0];
        pwr_s3  <= {1'b0, sq_i_s2} + {1'b0, sq_q_s2};
      end

      assign fe_drop_sq_s3[DPWR_W*gd+:DPWR_W] = pwr_s3;
    end
  endgenerate

  // Stage 4, block sum
  reg [GSUM_W-1:0] fe_drop_group;
  reg [PWR_W-1:0] fe_drop_acc;
  reg [POS_W-1:0] fe_drop_pos;
  reg [PKD_FE_DROP_SHIFT_W-1:0] fe_drop_log2_prev;
  wire fe_drop_restart = fe_drop_log2 != fe_drop_log2_prev;
  wire [POS_W-1:0] fe_drop_pos_now = fe_drop_restart ? {POS_W{1'b0}} : fe_drop_pos;
  wire fe_drop_first = fe_drop_pos_now == {POS_W{1'b0}};
  wire fe_drop_last = fe_drop_pos_now == fe_drop_mask;

  always @* begin
    fe_drop_group = {GSUM_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      fe_drop_group = fe_drop_group +
          {{(GSUM_W - DPWR_W) {1'b0}}, fe_drop_sq_s3[DPWR_W*lane+:DPWR_W]};
    end
  end

  always @(posedge clk) begin
    if (fe_valid_s3) begin
      fe_drop_acc <= (fe_drop_first ? {PWR_W{1'b0}} : fe_drop_acc) +
          {{(PWR_W - GSUM_W) {1'b0}}, fe_drop_group};
    end
  end

  // Stages 5 and 6, block mean and compare
  reg [PWR_W-1:0] fe_drop_mean_s5;
  reg [PWR_W-1:0] fe_drop_mean_s6;
  reg fe_drop_low_s5;
  reg fe_drop_low_s6;
  wire [PWR_W-1:0] fe_drop_mean = fe_drop_acc >> fe_drop_log2;

  always @(posedge clk) begin
    fe_drop_mean_s5 <= fe_drop_mean;
    fe_drop_low_s5  <= fe_drop_mean < {{(PWR_W - PKD_FE_DROP_LEVEL_W) {1'b0}}, cfg_drop_level};
    fe_drop_mean_s6 <= fe_drop_mean_s5;
    fe_drop_low_s6  <= fe_drop_low_s5;
  end

  // Block position and decision, which takes effect from the group after the block
  reg fe_drop_last_s4;
  reg fe_drop_last_s5;
  reg fe_drop_last_s6;
  reg fe_drop_low;
  reg [PWR_W-1:0] fe_drop_pwr;

  assign fe_drop_now = cfg_drop_en && fe_drop_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_drop_pos <= {POS_W{1'b0}};
      fe_drop_log2_prev <= SHIFT_RESET;
      fe_drop_last_s4 <= 1'b0;
      fe_drop_last_s5 <= 1'b0;
      fe_drop_last_s6 <= 1'b0;
      fe_drop_low <= 1'b0;
      fe_drop_pwr <= {PWR_W{1'b0}};
    end else begin
      fe_drop_log2_prev <= fe_drop_log2;
      if (fe_valid_s3) begin
        fe_drop_pos <= fe_drop_last ? {POS_W{1'b0}} : fe_drop_pos_now + 1'b1;
      end else begin
        fe_drop_pos <= fe_drop_pos_now;
      end
      fe_drop_last_s4 <= fe_valid_s3 && fe_drop_last;
      fe_drop_last_s5 <= fe_drop_last_s4;
      fe_drop_last_s6 <= fe_drop_last_s5;
      if (fe_drop_last_s6) begin
        fe_drop_low <= fe_drop_low_s6;
        fe_drop_pwr <= fe_drop_mean_s6;
      end
    end
  end

  // Stage 7, detections
  reg [SMP_W*LANES-1:0] fe_y_i_s7;
  reg [SMP_W*LANES-1:0] fe_y_q_s7;
  reg [LANES-1:0] fe_clip_s7;
  reg [LANES-1:0] fe_imp_s7;
  reg fe_drop_s7;

  always @(posedge clk) begin
    fe_y_i_s7  <= fe_y_i_s6;
    fe_y_q_s7  <= fe_y_q_s6;
    fe_clip_s7 <= fe_clip_s6;
    fe_imp_s7  <= fe_imp_s6;
    fe_drop_s7 <= fe_drop_now;
  end

  // Guards, tags and delay line
  wire fe_valid_s8;
  wire [SMP_W*LANES-1:0] fe_y_i_s8;
  wire [SMP_W*LANES-1:0] fe_y_q_s8;
  wire [LANES-1:0] fe_tag_s8;
  wire [LANES-1:0] fe_burst_s8;
  wire fe_drop_act;

  pkd_fe_guard #(
      .LANES(LANES)
  ) u_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_guard_pre (cfg_guard_pre),
      .cfg_guard_post(cfg_guard_post),
      .fe_valid_s7   (fe_valid_s7),
      .fe_y_i_s7     (fe_y_i_s7),
      .fe_y_q_s7     (fe_y_q_s7),
      .fe_clip_s7    (fe_clip_s7),
      .fe_imp_s7     (fe_imp_s7),
      .fe_drop_s7    (fe_drop_s7),
      .fe_valid_s8   (fe_valid_s8),
      .fe_y_i_s8     (fe_y_i_s8),
      .fe_y_q_s8     (fe_y_q_s8),
      .fe_tag_s8     (fe_tag_s8),
      .fe_burst_s8   (fe_burst_s8),
      .fe_drop_act   (fe_drop_act),
      .fe_evt_clip   (fe_evt_clip),
      .fe_evt_impulse(fe_evt_impulse),
      .fe_evt_dropout(fe_evt_dropout)
  );

  // Loop hold by group index
  wire fe_ref_valid;
  wire fe_ref_hold;

  pkd_fe_ref u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_ref_valid(fe_ref_valid),
      .fsc_ref_hold(fsc_ref_hold),
      .fsc_ref_grp (fsc_ref_grp),
      .fe_ref_grp  (fe_ref_grp),
      .fe_ref_hold (fe_ref_hold)
  );

  // AGC, blanking and loops
  pkd_fe_loop #(
      .LANES(LANES)
  ) u_loop (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_fe_cfg    (reg_fe_cfg),
      .reg_fe_ctl    (reg_fe_ctl),
      .ctl_word0_wr  (reg_fe_ctl_wr[0]),
      .fe_scale      (fe_scale),
      .fe_ref_hold   (fe_ref_hold),
      .fe_valid_s8   (fe_valid_s8),
      .fe_y_i_s8     (fe_y_i_s8),
      .fe_y_q_s8     (fe_y_q_s8),
      .fe_tag_s8     (fe_tag_s8),
      .fe_burst_s8   (fe_burst_s8),
      .fe_drop_pwr   (fe_drop_pwr),
      .fe_drop_act   (fe_drop_act),
      .fe_dc_i       (fe_dc_i),
      .fe_dc_q       (fe_dc_q),
      .fe_iq_gain    (fe_iq_gain),
      .fe_iq_phase   (fe_iq_phase),
      .fe_imp_thr    (fe_imp_thr),
      .fe_smp_cnt    (fe_smp_cnt),
      .fe_smp_i      (fe_smp_i),
      .fe_smp_q      (fe_smp_q),
      .fe_smp_tag    (fe_smp_tag),
      .fe_stat       (fe_stat),
      .fe_evt_relearn(fe_evt_relearn),
      .fe_ref_valid  (fe_ref_valid)
  );

endmodule
