// Cubic Farrow interpolator, one component

module pkd_str_farrow (
    input  wire               clk,
    input  wire signed [15:0] str_tap_m1_s0,
    input  wire signed [15:0] str_tap_0_s0,
    input  wire signed [15:0] str_tap_1_s0,
    input  wire signed [15:0] str_tap_2_s0,
    input  wire        [14:0] str_mu_s0,
    output reg signed  [15:0] str_y_s8
);

  `include "pkd_str_regs.vh"

  localparam integer DIFF_W = 17;
  localparam integer C3_W = 19;
  localparam integer C2_W = 20;
  localparam integer ACC_W = 21;
  localparam integer MU_W = PKD_STR_MU_W;
  localparam integer MU_S_W = MU_W + 1;
  localparam integer LO_W = MU_W;
  localparam integer LO_S_W = LO_W + 1;
  localparam integer LO_P_W = LO_S_W + MU_S_W;
  localparam integer C3_HI_W = C3_W - LO_W;
  localparam integer HI_W = ACC_W - LO_W;
  localparam integer HI_P_W = HI_W + MU_S_W;
  localparam integer SUM_W = ACC_W + MU_W + 2;
  localparam integer Y_W = ACC_W;
  localparam signed [15:0] SMP_MAX = 16'sh7FFF;
  localparam signed [15:0] SMP_MIN = -16'sh8000;
  localparam signed [Y_W-1:0] Y_MAX = 21'sd32767;
  localparam signed [Y_W-1:0] Y_MIN = -21'sd32768;
  localparam signed [SUM_W-1:0] RND3 = 38'sd16384;
  localparam signed [SUM_W-1:0] RND2 = 38'sd16384;
  localparam signed [SUM_W-1:0] RND1 = 38'sd32768;

  // Differences of the taps
  reg signed [DIFF_W-1:0] str_d_s1;
  reg signed [DIFF_W-1:0] str_e_s1;
  reg signed [DIFF_W-1:0] str_h_s1;
  reg signed [DIFF_W-1:0] str_c1_s1;
  reg signed [      15:0] str_x0_s1;
  reg        [  MU_W-1:0] str_mu_s1;

  always @(posedge clk) begin
    str_d_s1  <= {str_tap_0_s0[15], str_tap_0_s0} - {str_tap_1_s0[15], str_tap_1_s0};
    str_e_s1  <= {str_tap_2_s0[15], str_tap_2_s0} - {str_tap_m1_s0[15], str_tap_m1_s0};
    str_h_s1  <= {str_tap_m1_s0[15], str_tap_m1_s0} - {str_tap_0_s0[15], str_tap_0_s0};
    str_c1_s1 <= {str_tap_1_s0[15], str_tap_1_s0} - {str_tap_m1_s0[15], str_tap_m1_s0};
    str_x0_s1 <= str_tap_0_s0;
    str_mu_s1 <= str_mu_s0;
  end

  // Form the doubled coefficients
  reg signed [  C3_W-1:0] str_c3_s2;
  reg signed [  C2_W-1:0] str_c2_s2;
  reg signed [DIFF_W-1:0] str_c1_s2;
  reg signed [      15:0] str_x0_s2;
  reg        [  MU_W-1:0] str_mu_s2;

  always @(posedge clk) begin
    str_c3_s2 <= {{2{str_e_s1[DIFF_W-1]}}, str_e_s1} + {{2{str_d_s1[DIFF_W-1]}}, str_d_s1} +
        {str_d_s1[DIFF_W-1], str_d_s1, 1'b0};
    str_c2_s2 <= {{3{str_h_s1[DIFF_W-1]}}, str_h_s1} - {{3{str_e_s1[DIFF_W-1]}}, str_e_s1} -
        {str_d_s1[DIFF_W-1], str_d_s1, 2'b0};
    str_c1_s2 <= str_c1_s1;
    str_x0_s2 <= str_x0_s1;
    str_mu_s2 <= str_mu_s1;
  end

  // Multiply by mu, cubic term, low 15 bits and high part in parallel
  reg signed  [ LO_P_W-1:0] str_p3_lo_s3;
  reg signed  [ HI_P_W-1:0] str_p3_hi_s3;
  reg signed  [   C2_W-1:0] str_c2_s3;
  reg signed  [ DIFF_W-1:0] str_c1_s3;
  reg signed  [       15:0] str_x0_s3;
  reg         [   MU_W-1:0] str_mu_s3;
  wire signed [C3_HI_W-1:0] str_c3_hi_s2 = str_c3_s2[C3_W-1:LO_W];

  always @(posedge clk) begin
    str_p3_lo_s3 <= $signed({1'b0, str_c3_s2[LO_W-1:0]}) * $signed({1'b0, str_mu_s2});
    str_p3_hi_s3 <= str_c3_hi_s2 * $signed({1'b0, str_mu_s2});
    str_c2_s3 <= str_c2_s2;
    str_c1_s3 <= str_c1_s2;
    str_x0_s3 <= str_x0_s2;
    str_mu_s3 <= str_mu_s2;
  end

  // Join the halves, round and add the square coefficient in one sum
  reg signed [ACC_W-1:0] str_a2_s4;
  reg signed [DIFF_W-1:0] str_c1_s4;
  reg signed [15:0] str_x0_s4;
  reg [MU_W-1:0] str_mu_s4;
  // The sum is bounded by the coefficient range, so its upper bits are sign copies
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] str_a2_sum_s3 = $signed(
      {{(SUM_W - HI_P_W - LO_W) {str_p3_hi_s3[HI_P_W-1]}}, str_p3_hi_s3, {LO_W{1'b0}}}
  ) + $signed(
      {{(SUM_W - LO_P_W) {str_p3_lo_s3[LO_P_W-1]}}, str_p3_lo_s3}
  ) + $signed(
      {{(SUM_W - C2_W - LO_W) {str_c2_s3[C2_W-1]}}, str_c2_s3, {LO_W{1'b0}}}
  ) + RND3;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    str_a2_s4 <= str_a2_sum_s3[LO_W+:ACC_W];
    str_c1_s4 <= str_c1_s3;
    str_x0_s4 <= str_x0_s3;
    str_mu_s4 <= str_mu_s3;
  end

  // Multiply by mu, square term
  reg signed  [LO_P_W-1:0] str_p2_lo_s5;
  reg signed  [HI_P_W-1:0] str_p2_hi_s5;
  reg signed  [DIFF_W-1:0] str_c1_s5;
  reg signed  [      15:0] str_x0_s5;
  reg         [  MU_W-1:0] str_mu_s5;
  wire signed [  HI_W-1:0] str_a2_hi_s4 = str_a2_s4[ACC_W-1:LO_W];

  always @(posedge clk) begin
    str_p2_lo_s5 <= $signed({1'b0, str_a2_s4[LO_W-1:0]}) * $signed({1'b0, str_mu_s4});
    str_p2_hi_s5 <= str_a2_hi_s4 * $signed({1'b0, str_mu_s4});
    str_c1_s5 <= str_c1_s4;
    str_x0_s5 <= str_x0_s4;
    str_mu_s5 <= str_mu_s4;
  end

  // Join the halves, round and add the linear coefficient
  reg signed [ACC_W-1:0] str_a1_s6;
  reg signed [15:0] str_x0_s6;
  reg [MU_W-1:0] str_mu_s6;
  // The sum is bounded by the coefficient range, so its upper bits are sign copies
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] str_a1_sum_s5 = $signed(
      {{(SUM_W - HI_P_W - LO_W) {str_p2_hi_s5[HI_P_W-1]}}, str_p2_hi_s5, {LO_W{1'b0}}}
  ) + $signed(
      {{(SUM_W - LO_P_W) {str_p2_lo_s5[LO_P_W-1]}}, str_p2_lo_s5}
  ) + $signed(
      {{(SUM_W - DIFF_W - LO_W) {str_c1_s5[DIFF_W-1]}}, str_c1_s5, {LO_W{1'b0}}}
  ) + RND2;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    str_a1_s6 <= str_a1_sum_s5[LO_W+:ACC_W];
    str_x0_s6 <= str_x0_s5;
    str_mu_s6 <= str_mu_s5;
  end

  // Multiply by mu, linear term
  reg signed  [LO_P_W-1:0] str_p1_lo_s7;
  reg signed  [HI_P_W-1:0] str_p1_hi_s7;
  reg signed  [      15:0] str_x0_s7;
  wire signed [  HI_W-1:0] str_a1_hi_s6 = str_a1_s6[ACC_W-1:LO_W];

  always @(posedge clk) begin
    str_p1_lo_s7 <= $signed({1'b0, str_a1_s6[LO_W-1:0]}) * $signed({1'b0, str_mu_s6});
    str_p1_hi_s7 <= str_a1_hi_s6 * $signed({1'b0, str_mu_s6});
    str_x0_s7 <= str_x0_s6;
  end

  // Join the halves with the base sample, halve, round and saturate
  // The sum is bounded by the coefficient range, so its upper bits are sign copies
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] str_y_sum_s7 = $signed(
      {{(SUM_W - HI_P_W - LO_W) {str_p1_hi_s7[HI_P_W-1]}}, str_p1_hi_s7, {LO_W{1'b0}}}
  ) + $signed(
      {{(SUM_W - LO_P_W) {str_p1_lo_s7[LO_P_W-1]}}, str_p1_lo_s7}
  ) + $signed(
      {{(SUM_W - 16 - MU_W - 1) {str_x0_s7[15]}}, str_x0_s7, {(MU_W + 1) {1'b0}}}
  ) + RND1;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [Y_W-1:0] str_sum_s7 = str_y_sum_s7[MU_W+1+:Y_W];

  always @(posedge clk) begin
    if (str_sum_s7 > Y_MAX) begin
      str_y_s8 <= SMP_MAX;
    end else if (str_sum_s7 < Y_MIN) begin
      str_y_s8 <= SMP_MIN;
    end else begin
      str_y_s8 <= str_sum_s7[15:0];
    end
  end

endmodule
