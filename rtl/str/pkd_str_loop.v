// Timing error detector, loop filter and phase monitor

module pkd_str_loop #(
    parameter integer LANES = 4,
    parameter integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1,
    parameter integer STEP_MUL_W = 33,
    parameter integer KICK_W = 29,
    parameter integer INJ_W = 8
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               str_restart,
    input  wire        [                31:0] str_step_nom,
    input  wire        [                 4:0] str_kp_shift,
    input  wire        [                 4:0] str_ki_shift,
    input  wire        [                 3:0] str_acq_kp,
    input  wire        [                 3:0] str_acq_ki,
    input  wire        [                 3:0] str_track_kp,
    input  wire        [                 3:0] str_track_ki,
    input  wire                               str_open_loop,
    input  wire        [                 3:0] str_mon_shift,
    input  wire        [                 7:0] str_slip_thr,
    input  wire        [                 7:0] str_erase_thr,
    input  wire                               str_hold,
    input  wire        [           CNT_W-1:0] str_out_cnt,
    input  wire        [        LANES*16-1:0] str_out_i,
    input  wire        [        LANES*16-1:0] str_out_q,
    input  wire        [           LANES-1:0] str_out_tag,
    input  wire        [           LANES-1:0] str_out_mid,
    input  wire        [         2*LANES-1:0] str_out_slip,
    input  wire        [           CNT_W-1:0] str_nco_cnt_s1,
    input  wire signed [          KICK_W+2:0] str_nco_kick_s1,
    input  wire        [           INJ_W-1:0] str_inj_next,
    input  wire                               str_inj_dir_next,
    input  wire        [                 1:0] str_inj_rate_next,
    output reg         [LANES*STEP_MUL_W-1:0] str_nco_mult,
    output reg signed  [          KICK_W-1:0] str_kick,
    output reg                                str_mon_skip,
    output reg                                str_mon_insert,
    output reg                                str_mon_erase,
    input  wire                               str_lock,
    output wire        [                31:0] str_freq,
    output wire        [                31:0] str_step_now,
    output wire        [                15:0] str_monitor,
    output wire        [                31:0] str_error
);

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "pkd_str_regs.vh"

  localparam integer DIFF_W = 17;
  localparam integer PROD_W = 33;
  localparam integer ERR_W = 36;
  localparam integer INT_W = 40;
  localparam integer STEP_W = 31;
  localparam integer MON_W = 36;
  localparam integer FRQ_W = STEP_MUL_W + 17;
  localparam integer PAIRS = (LANES + 1) / 2;
  localparam integer SHIFT_W = 6;
  localparam signed [INT_W-1:0] INT_MAX = 40'sh07_FFFF_FFFF;
  localparam signed [INT_W-1:0] INT_MIN = -40'sh08_0000_0000;
  localparam signed [KICK_W-1:0] KICK_MAX = 29'sd33554431;
  localparam signed [KICK_W-1:0] KICK_MIN = -29'sd33554432;
  localparam [STEP_W-1:0] STEP_MIN = 31'h0C00_0000;
  localparam [STEP_W-1:0] STEP_MAX = 31'h6FFF_FFFF;
  localparam signed [MON_W-1:0] MON_SYMBOL = 36'sh0_8000_0000;
  localparam signed [MON_W-1:0] MON_HALF = 36'sh0_4000_0000;
  localparam signed [MON_W-1:0] MON_SETTLED = 36'sh0_2000_0000;
  localparam [7:0] MON_THR_MIN = 8'd64;
  localparam [4:0] INJ_LOG = 5'd28;
  localparam signed [ERR_W+7:0] KICK_FULL_MAX = 44'sd33554431;
  localparam signed [ERR_W+7:0] KICK_FULL_MIN = -44'sd33554432;
  localparam signed [ERR_W+15:0] INC_FULL_MAX = 52'sh07_FFFF_FFFF;
  localparam signed [ERR_W+15:0] INC_FULL_MIN = -52'sh08_0000_0000;
  localparam signed [INT_W:0] SUM_MAX = 41'sh07_FFFF_FFFF;
  localparam signed [INT_W:0] SUM_MIN = -41'sh08_0000_0000;

  integer k;

  localparam [CNT_W-1:0] CNT_ONE = 1;
  wire [31:0] str_out_cnt_wide = {{(32 - CNT_W) {1'b0}}, str_out_cnt};
  wire str_out_two = str_out_cnt_wide > 32'd1;

  // Find the two items before each on-time item
  reg [15:0] str_last_i;
  reg [15:0] str_last_q;
  reg str_last_tag;
  reg str_last_mid;
  reg str_last_ok;
  reg [15:0] str_prev_i;
  reg [15:0] str_prev_q;
  reg str_prev_tag;
  reg str_prev_mid;
  reg str_prev_ok;
  reg [15:0] str_p1_i_v[0:LANES-1];
  reg [15:0] str_p1_q_v[0:LANES-1];
  reg [15:0] str_p2_i_v[0:LANES-1];
  reg [15:0] str_p2_q_v[0:LANES-1];
  reg [LANES-1:0] str_err_ok_v;
  reg str_p1_bad;
  reg str_p2_bad;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      if (k >= 1) begin
        str_p1_i_v[k] = str_out_i[16*(k-1)+:16];
        str_p1_q_v[k] = str_out_q[16*(k-1)+:16];
        str_p1_bad    = str_out_tag[k-1] || !str_out_mid[k-1];
      end else begin
        str_p1_i_v[k] = str_last_i;
        str_p1_q_v[k] = str_last_q;
        str_p1_bad    = str_last_tag || !str_last_mid || !str_last_ok;
      end
      if (k >= 2) begin
        str_p2_i_v[k] = str_out_i[16*(k-2)+:16];
        str_p2_q_v[k] = str_out_q[16*(k-2)+:16];
        str_p2_bad    = str_out_tag[k-2] || str_out_mid[k-2];
      end else if (k == 1) begin
        str_p2_i_v[k] = str_last_i;
        str_p2_q_v[k] = str_last_q;
        str_p2_bad    = str_last_tag || str_last_mid || !str_last_ok;
      end else begin
        str_p2_i_v[k] = str_prev_i;
        str_p2_q_v[k] = str_prev_q;
        str_p2_bad    = str_prev_tag || str_prev_mid || !str_prev_ok;
      end
      str_err_ok_v[k] = (k < str_out_cnt) && !str_out_mid[k] && !str_out_tag[k] && !str_p1_bad &&
          !str_p2_bad && (str_out_slip[2*k+:2] != PKD_SLIP_SKIP);
    end
  end

  // Carry the last two items into the next clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_last_ok <= 1'b0;
      str_prev_ok <= 1'b0;
    end else if (str_restart) begin
      str_last_ok <= 1'b0;
      str_prev_ok <= 1'b0;
    end else if (str_out_two) begin
      str_last_ok <= 1'b1;
      str_prev_ok <= 1'b1;
    end else if (str_out_cnt == CNT_ONE) begin
      str_last_ok <= 1'b1;
      str_prev_ok <= str_last_ok;
    end
  end

  always @(posedge clk) begin
    if (str_out_two) begin
      str_last_i   <= str_out_i[16*(str_out_cnt_wide-1)+:16];
      str_last_q   <= str_out_q[16*(str_out_cnt_wide-1)+:16];
      str_last_tag <= str_out_tag[str_out_cnt_wide-1];
      str_last_mid <= str_out_mid[str_out_cnt_wide-1];
      str_prev_i   <= str_out_i[16*(str_out_cnt_wide-2)+:16];
      str_prev_q   <= str_out_q[16*(str_out_cnt_wide-2)+:16];
      str_prev_tag <= str_out_tag[str_out_cnt_wide-2];
      str_prev_mid <= str_out_mid[str_out_cnt_wide-2];
    end else if (str_out_cnt == CNT_ONE) begin
      str_last_i   <= str_out_i[15:0];
      str_last_q   <= str_out_q[15:0];
      str_last_tag <= str_out_tag[0];
      str_last_mid <= str_out_mid[0];
      str_prev_i   <= str_last_i;
      str_prev_q   <= str_last_q;
      str_prev_tag <= str_last_tag;
      str_prev_mid <= str_last_mid;
    end
  end

  // Register the midpoint and the symbol difference
  reg signed [15:0] str_mid_i_g1[0:LANES-1];
  reg signed [15:0] str_mid_q_g1[0:LANES-1];
  reg signed [DIFF_W-1:0] str_dif_i_g1[0:LANES-1];
  reg signed [DIFF_W-1:0] str_dif_q_g1[0:LANES-1];
  reg [LANES-1:0] str_err_ok_g1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_err_ok_g1 <= {LANES{1'b0}};
    end else begin
      str_err_ok_g1 <= str_err_ok_v;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_mid_i_g1[k] <= str_p1_i_v[k];
      str_mid_q_g1[k] <= str_p1_q_v[k];
      str_dif_i_g1[k] <= $signed(str_out_i[16*k+:16]) - $signed(str_p2_i_v[k]);
      str_dif_q_g1[k] <= $signed(str_out_q[16*k+:16]) - $signed(str_p2_q_v[k]);
    end
  end

  // Multiply midpoint by difference
  reg signed [PROD_W-1:0] str_prod_i_g2[0:LANES-1];
  reg signed [PROD_W-1:0] str_prod_q_g2[0:LANES-1];
  reg [LANES-1:0] str_err_ok_g2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_err_ok_g2 <= {LANES{1'b0}};
    end else begin
      str_err_ok_g2 <= str_err_ok_g1;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_prod_i_g2[k] <= str_mid_i_g1[k] * str_dif_i_g1[k];
      str_prod_q_g2[k] <= str_mid_q_g1[k] * str_dif_q_g1[k];
    end
  end

  // Add I and Q, mask unusable symbols, sum lane pairs
  reg signed [PROD_W:0] str_err_lane_v[0:LANES-1];
  reg signed [PROD_W+1:0] str_err_g3[0:PAIRS-1];
  reg str_err_any_g3;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      if (str_err_ok_g2[k]) begin
        str_err_lane_v[k] = {str_prod_i_g2[k][PROD_W-1], str_prod_i_g2[k]} +
            {str_prod_q_g2[k][PROD_W-1], str_prod_q_g2[k]};
      end else begin
        str_err_lane_v[k] = {(PROD_W + 1) {1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_err_any_g3 <= 1'b0;
    end else begin
      str_err_any_g3 <= |str_err_ok_g2;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < PAIRS; k = k + 1) begin
      if (2 * k + 1 < LANES) begin
        str_err_g3[k] <= {str_err_lane_v[2*k][PROD_W], str_err_lane_v[2*k]} +
            {str_err_lane_v[(2*k+1<LANES)?2*k+1:0][PROD_W], str_err_lane_v[(2*k+1<LANES)?2*k+1:0]};
      end else begin
        str_err_g3[k] <= {str_err_lane_v[2*k][PROD_W], str_err_lane_v[2*k]};
      end
    end
  end

  // Sum the errors of one clock
  reg signed [ERR_W-1:0] str_err_sum_v;
  reg signed [ERR_W-1:0] str_err_g4;
  reg str_err_any_g4;

  always @(*) begin
    str_err_sum_v = {ERR_W{1'b0}};
    for (k = 0; k < PAIRS; k = k + 1) begin
      str_err_sum_v = str_err_sum_v + {{(ERR_W - PROD_W - 2) {str_err_g3[k][PROD_W+1]}}, str_err_g3[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_err_any_g4 <= 1'b0;
      str_err_g4     <= {ERR_W{1'b0}};
    end else if (str_restart) begin
      str_err_any_g4 <= 1'b0;
      str_err_g4     <= {ERR_W{1'b0}};
    end else begin
      str_err_any_g4 <= str_err_any_g3;
      if (str_err_any_g3) begin
        str_err_g4 <= str_err_sum_v;
      end
    end
  end

  assign str_error = str_err_g4[ERR_W-1:ERR_W-32];

  // Select the acquisition or tracking gain offsets
  wire [3:0] str_kp_off = str_lock ? str_track_kp : str_acq_kp;
  wire [3:0] str_ki_off = str_lock ? str_track_ki : str_acq_ki;
  wire signed [6:0] str_kp_add = $signed({{3{str_kp_off[3]}}, str_kp_off});
  wire signed [6:0] str_ki_add = $signed({{3{str_ki_off[3]}}, str_ki_off});
  wire signed [6:0] str_kp_sum = $signed({2'b00, str_kp_shift}) + str_kp_add;
  wire signed [6:0] str_ki_sum = $signed({2'b00, str_ki_shift}) + str_ki_add;
  reg [SHIFT_W-1:0] str_kp_use;
  reg [SHIFT_W-1:0] str_ki_use;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_kp_use <= {SHIFT_W{1'b0}};
      str_ki_use <= {SHIFT_W{1'b0}};
    end else begin
      str_kp_use <= str_kp_sum[6] ? {SHIFT_W{1'b0}} : str_kp_sum[SHIFT_W-1:0];
      str_ki_use <= str_ki_sum[6] ? {SHIFT_W{1'b0}} : str_ki_sum[SHIFT_W-1:0];
    end
  end

  // Scale by the loop gains
  wire str_loop_run = str_err_any_g4 && !str_open_loop && !str_hold;
  wire signed [ERR_W+7:0] str_kick_full = $signed({str_err_g4, 8'd0}) >>> str_kp_use;
  wire signed [ERR_W+15:0] str_inc_full = $signed({str_err_g4, 16'd0}) >>> str_ki_use;
  reg signed [INT_W-1:0] str_inc_g5;
  reg signed [INT_W-1:0] str_freq_int;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_kick   <= {KICK_W{1'b0}};
      str_inc_g5 <= {INT_W{1'b0}};
    end else if (str_restart || !str_loop_run) begin
      str_kick   <= {KICK_W{1'b0}};
      str_inc_g5 <= {INT_W{1'b0}};
    end else begin
      if (str_kick_full > KICK_FULL_MAX) begin
        str_kick <= KICK_MAX;
      end else if (str_kick_full < KICK_FULL_MIN) begin
        str_kick <= KICK_MIN;
      end else begin
        str_kick <= str_kick_full[KICK_W-1:0];
      end
      if (str_inc_full > INC_FULL_MAX) begin
        str_inc_g5 <= INT_MAX;
      end else if (str_inc_full < INC_FULL_MIN) begin
        str_inc_g5 <= INT_MIN;
      end else begin
        str_inc_g5 <= str_inc_full[INT_W-1:0];
      end
    end
  end

  // Integrate the frequency
  wire signed [INT_W:0] str_freq_sum = {str_freq_int[INT_W-1], str_freq_int} +
      {str_inc_g5[INT_W-1], str_inc_g5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_freq_int <= {INT_W{1'b0}};
    end else if (str_restart || str_open_loop) begin
      str_freq_int <= {INT_W{1'b0}};
    end else if (str_freq_sum > SUM_MAX) begin
      str_freq_int <= INT_MAX;
    end else if (str_freq_sum < SUM_MIN) begin
      str_freq_int <= INT_MIN;
    end else begin
      str_freq_int <= str_freq_sum[INT_W-1:0];
    end
  end

  assign str_freq = str_freq_int[INT_W-1:INT_W-32];

  // Add the nominal step and clamp
  wire signed [33:0] str_step_sum = $signed(
      {2'b00, str_step_nom}
  ) + {{2{str_freq_int[INT_W-1]}}, str_freq_int[INT_W-1:INT_W-32]};
  reg [STEP_W-1:0] str_step_g7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_step_g7 <= STEP_MIN;
    end else if (str_step_sum < $signed({3'b000, STEP_MIN})) begin
      str_step_g7 <= STEP_MIN;
    end else if (str_step_sum > $signed({3'b000, STEP_MAX})) begin
      str_step_g7 <= STEP_MAX;
    end else begin
      str_step_g7 <= str_step_sum[STEP_W-1:0];
    end
  end

  // Form the step multiples for the lanes, and add the injected ramp for the NCO
  reg [STEP_W-1:0] str_step_used;
  reg [LANES*STEP_MUL_W-1:0] str_step_mult_v;
  reg [LANES*STEP_MUL_W-1:0] str_step_mult_min_v;
  reg [LANES*STEP_MUL_W-1:0] str_nco_mult_v;
  reg [INJ_W-1:0] str_inj_lanes_v;
  reg [STEP_MUL_W-1:0] str_inj_add_v;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_step_mult_v[STEP_MUL_W*k+:STEP_MUL_W] = str_step_g7 * (k + 1);
      str_step_mult_min_v[STEP_MUL_W*k+:STEP_MUL_W] = STEP_MIN * (k + 1);
      if (str_inj_next > k[INJ_W-1:0]) begin
        str_inj_lanes_v = k[INJ_W-1:0] + 1'b1;
      end else begin
        str_inj_lanes_v = str_inj_next;
      end
      str_inj_add_v = {{(STEP_MUL_W - INJ_W) {1'b0}}, str_inj_lanes_v} <<
          (INJ_LOG - {3'd0, str_inj_rate_next});
      if (str_inj_dir_next) begin
        str_nco_mult_v[STEP_MUL_W*k+:STEP_MUL_W] = str_step_mult_v[STEP_MUL_W*k+:STEP_MUL_W] +
            str_inj_add_v;
      end else begin
        str_nco_mult_v[STEP_MUL_W*k+:STEP_MUL_W] = str_step_mult_v[STEP_MUL_W*k+:STEP_MUL_W] -
            str_inj_add_v;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_step_used <= STEP_MIN;
      str_nco_mult  <= str_step_mult_min_v;
    end else begin
      str_step_used <= str_step_g7;
      str_nco_mult  <= str_nco_mult_v;
    end
  end

  assign str_step_now = {1'b0, str_step_used};

  // Phase monitor against a slow second-order reference
  reg signed [STEP_MUL_W:0] str_mon_dev_m1;
  reg [CNT_W-1:0] str_mon_cnt_m1;
  reg signed [KICK_W+2:0] str_mon_kick_m1;
  reg signed [MON_W-1:0] str_mon_adv_m2;
  reg signed [KICK_W+2:0] str_mon_kick_m2;
  reg signed [MON_W-1:0] str_mon_x_m3;
  reg signed [MON_W-1:0] str_mon_leak;
  reg signed [MON_W-1:0] str_mon_y_m4;
  reg signed [MON_W-1:0] str_mon_phase;
  reg signed [FRQ_W-1:0] str_mon_freq;
  wire signed [STEP_MUL_W:0] str_mon_used = $signed(
      {2'b00, str_step_used}
  ) - $signed(
      {2'b00, str_step_nom}
  );
  wire [5:0] str_mon_fshift = {1'b0, str_mon_shift, 1'b0} + 6'd2;

  // Count a slip where the phase leaves the sector of half a symbol around the reference. Crossing
  // back over the edge of the last slip takes SLIP_THR, so that a phase hovering on the edge gives
  // matched pairs rather than a pair every clock.
  reg str_mon_back_up;
  reg str_mon_back_down;
  wire [7:0] str_mon_thr_back = (str_slip_thr < MON_THR_MIN) ? MON_THR_MIN : str_slip_thr;
  wire signed [MON_W-1:0] str_mon_thr_up = str_mon_back_up ? $signed(
      {4'd0, str_mon_thr_back, 24'd0}
  ) : MON_HALF;
  wire signed [MON_W-1:0] str_mon_thr_down = str_mon_back_down ? $signed(
      {4'd0, str_mon_thr_back, 24'd0}
  ) : MON_HALF;
  wire str_mon_up = str_mon_phase >= str_mon_thr_up;
  wire str_mon_down = str_mon_phase <= -str_mon_thr_down;
  wire str_mon_settled = (str_mon_phase < MON_SETTLED) && (str_mon_phase > -MON_SETTLED);

  // Erase items while the phase lies at or beyond ERASE_THR / 256 strobe from the reference
  wire signed [MON_W-1:0] str_mon_erase_lim = $signed({6'd0, str_erase_thr, 22'd0});
  wire str_mon_far = (str_erase_thr != 8'd0) &&
      ((str_mon_phase >= str_mon_erase_lim) || (str_mon_phase <= -str_mon_erase_lim));
  wire signed [MON_W-1:0] str_mon_wrap = str_mon_up ? -MON_SYMBOL :
      str_mon_down ? MON_SYMBOL : {MON_W{1'b0}};
  // The increment is the phase shifted down by at least two, so its top bits are sign copies
  // verilator lint_off UNUSEDSIGNAL
  wire signed [MON_W+15:0] str_mon_finc = $signed({str_mon_phase, 16'd0}) >>> str_mon_fshift;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    str_mon_dev_m1 <= str_mon_used - str_mon_freq[FRQ_W-1:16];
    str_mon_cnt_m1 <= str_nco_cnt_s1;
    str_mon_kick_m1 <= str_nco_kick_s1;
    str_mon_adv_m2 <= str_mon_dev_m1 * $signed({1'b0, str_mon_cnt_m1});
    str_mon_kick_m2 <= str_mon_kick_m1;
    str_mon_x_m3    <= str_mon_adv_m2 +
        {{(MON_W - KICK_W - 3) {str_mon_kick_m2[KICK_W+2]}}, str_mon_kick_m2};
    str_mon_leak <= str_mon_phase >>> str_mon_shift;
    str_mon_y_m4 <= str_mon_x_m3 - str_mon_leak;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_mon_phase     <= {MON_W{1'b0}};
      str_mon_freq      <= {FRQ_W{1'b0}};
      str_mon_skip      <= 1'b0;
      str_mon_insert    <= 1'b0;
      str_mon_erase     <= 1'b0;
      str_mon_back_up   <= 1'b0;
      str_mon_back_down <= 1'b0;
    end else if (str_restart || !str_lock) begin
      str_mon_phase     <= {MON_W{1'b0}};
      str_mon_freq      <= {str_mon_used, 16'd0};
      str_mon_skip      <= 1'b0;
      str_mon_insert    <= 1'b0;
      str_mon_erase     <= 1'b0;
      str_mon_back_up   <= 1'b0;
      str_mon_back_down <= 1'b0;
    end else begin
      str_mon_phase     <= str_mon_phase + str_mon_y_m4 + str_mon_wrap;
      str_mon_freq      <= str_mon_freq + str_mon_finc[FRQ_W-1:0];
      str_mon_skip      <= str_mon_down;
      str_mon_insert    <= str_mon_up;
      str_mon_erase     <= str_mon_far;
      str_mon_back_up   <= str_mon_down || (str_mon_back_up && !str_mon_up && !str_mon_settled);
      str_mon_back_down <= str_mon_up || (str_mon_back_down && !str_mon_down && !str_mon_settled);
    end
  end

  assign str_monitor = str_mon_phase[MON_W-3-:16];

endmodule
