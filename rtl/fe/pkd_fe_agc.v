// Front-end AGC gain, input power and relearning

module pkd_fe_agc (
    clk,
    rst_n,
    cfg_imp_mult,
    cfg_agc_shift,
    cfg_pwr_shift,
    cfg_relearn,
    ctl_agc_freeze,
    ctl_agc_load,
    ctl_agc_gain_val,
    ctl_agc_pwr_val,
    fe_scale,
    fe_valid_s10,
    fe_tag_s10,
    fe_burst_s10,
    fe_pwr_s10,
    fe_agc_err_s12,
    fe_agc_gain_state,
    fe_agc_pwr_state,
    fe_imp_thr,
    fe_relearn_act,
    fe_evt_relearn
);

  parameter integer LANES = 4;

  // Shared tables are included whole, so most of their names go unused here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fe_regs.vh"
  `include "pkd_dec_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam integer SMP_W = PKD_SMP_W;
  localparam integer PWR_W = 32;
  localparam integer STATE_W = PKD_FE_STATE_W;
  localparam integer THR_W = 36;
  localparam integer AERR_W = SMP_W + 2;
  localparam integer APROD_W = AERR_W + SMP_W + 1;
  localparam integer RELEARN_UNIT = 2;
  localparam integer SCALE_W = PKD_DEC_STAGES_W;
  localparam integer LEN_W = PKD_FE_RELEARN_W + RELEARN_UNIT + PKD_DEC_STAGE_N;
  localparam integer RUN_W = LEN_W + 1;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};
  localparam [RUN_W-1:0] RUN_LANES = LANES[RUN_W-1:0];
  localparam integer TRAIL_W = $clog2(LANES + 1);

  // Lowest gain an update can leave, an applied gain of 4 (1/64)
  // The step is proportional to the applied gain, so a gain whose upper half is 0 could never
  // rise again. From this floor a group with no output power still steps the gain up by
  // (4 * LANES * AGC_TARGET) >> shift, which is nonzero at the reset target for every shift up to 12.
  localparam [STATE_W-1:0] AGC_GAIN_MIN = 32'h0004_0000;
  localparam [STATE_W-1:0] AGC_GAIN_MAX = {STATE_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [PKD_FE_IMP_MULT_W-1:0] cfg_imp_mult;
  input wire [PKD_FE_AGC_SHIFT_W-1:0] cfg_agc_shift;
  input wire [PKD_FE_PWR_SHIFT_W-1:0] cfg_pwr_shift;
  input wire [PKD_FE_RELEARN_W-1:0] cfg_relearn;
  input wire ctl_agc_freeze;
  input wire ctl_agc_load;
  input wire [STATE_W-1:0] ctl_agc_gain_val;
  input wire [STATE_W-1:0] ctl_agc_pwr_val;
  input wire [SCALE_W-1:0] fe_scale;
  input wire fe_valid_s10;
  input wire [LANES-1:0] fe_tag_s10;
  input wire [LANES-1:0] fe_burst_s10;
  input wire [PWR_W*LANES-1:0] fe_pwr_s10;
  input wire [AERR_W*LANES-1:0] fe_agc_err_s12;
  output reg [STATE_W-1:0] fe_agc_gain_state;
  output reg [STATE_W-1:0] fe_agc_pwr_state;
  output reg [THR_W-1:0] fe_imp_thr;
  output reg fe_relearn_act;
  output reg [PKD_EVT_W-1:0] fe_evt_relearn;

  // Shifts and relearn length in use, scaled by the stage count
  localparam [PKD_FE_AGC_SHIFT_W-1:0] AGC_SHIFT_RESET =
      PKD_FE_CFG_RESET[PKD_FE_AGC_SHIFT_LSB+:PKD_FE_AGC_SHIFT_W];
  localparam [PKD_FE_PWR_SHIFT_W-1:0] PWR_SHIFT_RESET =
      PKD_FE_CFG_RESET[PKD_FE_PWR_SHIFT_LSB+:PKD_FE_PWR_SHIFT_W];
  localparam [PKD_FE_RELEARN_W-1:0] RELEARN_RESET =
      PKD_FE_CFG_RESET[PKD_FE_RELEARN_LSB+:PKD_FE_RELEARN_W];
  reg [PKD_FE_AGC_SHIFT_W:0] fe_agc_shift;
  reg [PKD_FE_PWR_SHIFT_W:0] fe_pwr_shift;
  reg [LEN_W-1:0] fe_relearn_len;
  wire [LEN_W-1:0] fe_relearn_base = {{PKD_DEC_STAGE_N{1'b0}}, cfg_relearn, {RELEARN_UNIT{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_agc_shift   <= {1'b0, AGC_SHIFT_RESET};
      fe_pwr_shift   <= {1'b0, PWR_SHIFT_RESET};
      fe_relearn_len <= {{PKD_DEC_STAGE_N{1'b0}}, RELEARN_RESET, {RELEARN_UNIT{1'b0}}};
    end else begin
      fe_agc_shift <= {1'b0, cfg_agc_shift} +
          {{(PKD_FE_AGC_SHIFT_W + 1 - SCALE_W) {1'b0}}, fe_scale};
      fe_pwr_shift <= {1'b0, cfg_pwr_shift} +
          {{(PKD_FE_PWR_SHIFT_W + 1 - SCALE_W) {1'b0}}, fe_scale};
      fe_relearn_len <= fe_relearn_base << fe_scale;
    end
  end

  // Stage 11, lane mean of the input power
  reg [PWR_W+1:0] fe_pwr_sum;
  reg [PWR_W-1:0] fe_pwr_mean_s11;
  integer lane_sum;

  always @* begin
    fe_pwr_sum = {(PWR_W + 2) {1'b0}};
    for (lane_sum = 0; lane_sum < LANES; lane_sum = lane_sum + 1) begin
      fe_pwr_sum = fe_pwr_sum + {2'b00, fe_pwr_s10[PWR_W*lane_sum+:PWR_W]};
    end
  end

  always @(posedge clk) begin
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

  // Update qualifiers, valid and untagged, or valid while relearning for the power
  reg fe_upd_s11;
  reg fe_upd_s12;
  reg fe_upd_s13;
  reg fe_upd_s14;
  reg fe_tagged_s11;
  reg fe_valid_s11;
  wire fe_relearn = (cfg_relearn != {PKD_FE_RELEARN_W{1'b0}}) &&
      (fe_burst_run > {1'b0, fe_relearn_len});
  wire fe_pwr_upd = fe_valid_s11 && (!fe_tagged_s11 || fe_relearn);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_upd_s11 <= 1'b0;
      fe_upd_s12 <= 1'b0;
      fe_upd_s13 <= 1'b0;
      fe_upd_s14 <= 1'b0;
      fe_tagged_s11 <= 1'b0;
      fe_valid_s11 <= 1'b0;
      fe_burst_run <= {RUN_W{1'b0}};
      fe_relearn_act <= 1'b0;
      fe_evt_relearn <= {PKD_EVT_W{1'b0}};
    end else begin
      fe_upd_s11 <= fe_valid_s10 && !(|fe_tag_s10);
      fe_upd_s12 <= fe_upd_s11;
      fe_upd_s13 <= fe_upd_s12;
      fe_upd_s14 <= fe_upd_s13;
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

  // Stage 13, lane sum of the AGC errors
  reg signed [AERR_W-1:0] fe_agc_sum;
  reg signed [AERR_W-1:0] fe_agc_sum_s13;
  integer lane_err;

  always @* begin
    fe_agc_sum = {AERR_W{1'b0}};
    for (lane_err = 0; lane_err < LANES; lane_err = lane_err + 1) begin
      fe_agc_sum = fe_agc_sum + $signed(fe_agc_err_s12[AERR_W*lane_err+:AERR_W]);
    end
  end

  always @(posedge clk) begin
    fe_agc_sum_s13 <= fe_agc_sum;
  end

  // Stage 14, AGC step product
  wire [SMP_W-1:0] fe_agc_gain = fe_agc_gain_state[31:16];
  reg signed [APROD_W+1:0] fe_agc_prod_s14;

  always @(posedge clk) begin
    fe_agc_prod_s14 <= fe_agc_sum_s13 * $signed({1'b0, fe_agc_gain});
  end

  // Gain and power steps
  wire signed [APROD_W+1:0] fe_agc_step = fe_agc_prod_s14 >>> fe_agc_shift;
  wire signed [APROD_W+2:0] fe_agc_next = $signed(
      {{(APROD_W + 3 - STATE_W) {1'b0}}, fe_agc_gain_state}
  ) + fe_agc_step;
  wire fe_agc_low = fe_agc_next < $signed({{(APROD_W + 3 - STATE_W) {1'b0}}, AGC_GAIN_MIN});
  wire fe_agc_high = fe_agc_next > $signed({{(APROD_W + 3 - STATE_W) {1'b0}}, AGC_GAIN_MAX});
  wire signed [PWR_W:0] fe_pwr_diff = $signed(
      {1'b0, fe_pwr_mean_s11}
  ) - $signed(
      {1'b0, fe_agc_pwr_state}
  );
  // The step never exceeds the difference, so its sign bit is not needed after the add
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PWR_W:0] fe_pwr_step = fe_pwr_diff >>> fe_pwr_shift;
  // verilator lint_on UNUSEDSIGNAL

  // Gain and input power state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_agc_gain_state <= PKD_FE_AGC_GAIN_RESET;
      fe_agc_pwr_state  <= PKD_FE_AGC_PWR_RESET;
    end else if (ctl_agc_load) begin
      fe_agc_gain_state <= ctl_agc_gain_val;
      fe_agc_pwr_state  <= ctl_agc_pwr_val;
    end else if (!ctl_agc_freeze) begin
      if (fe_upd_s14) begin
        if (fe_agc_low) begin
          fe_agc_gain_state <= AGC_GAIN_MIN;
        end else if (fe_agc_high) begin
          fe_agc_gain_state <= AGC_GAIN_MAX;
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

endmodule
