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
  localparam integer P3_W = C3_W + MU_S_W;
  localparam integer P2_W = ACC_W + MU_S_W;
  localparam integer Y_W = ACC_W;
  localparam signed [15:0] SMP_MAX = 16'sh7FFF;
  localparam signed [15:0] SMP_MIN = -16'sh8000;
  localparam signed [Y_W-1:0] Y_MAX = 21'sd32767;
  localparam signed [Y_W-1:0] Y_MIN = -21'sd32768;
  localparam signed [P3_W-1:0] RND3 = 35'sd16384;
  localparam signed [P2_W-1:0] RND2 = 37'sd16384;
  localparam signed [P2_W-1:0] RND1 = 37'sd32768;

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

  // Multiply by mu, cubic term
  reg signed [  P3_W-1:0] str_p3_s3;
  reg signed [  C2_W-1:0] str_c2_s3;
  reg signed [DIFF_W-1:0] str_c1_s3;
  reg signed [      15:0] str_x0_s3;
  reg        [  MU_W-1:0] str_mu_s3;

  always @(posedge clk) begin
    str_p3_s3 <= str_c3_s2 * $signed({1'b0, str_mu_s2});
    str_c2_s3 <= str_c2_s2;
    str_c1_s3 <= str_c1_s2;
    str_x0_s3 <= str_x0_s2;
    str_mu_s3 <= str_mu_s2;
  end

  // Round and add the square coefficient
  reg signed  [ ACC_W-1:0] str_a2_s4;
  reg signed  [DIFF_W-1:0] str_c1_s4;
  reg signed  [      15:0] str_x0_s4;
  reg         [  MU_W-1:0] str_mu_s4;
  // The rounded product is bounded by the coefficient range, so its upper bits are sign copies
  // verilator lint_off UNUSEDSIGNAL
  wire signed [  P3_W-1:0] str_p3_rnd_s3 = (str_p3_s3 + RND3) >>> MU_W;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    str_a2_s4 <= str_p3_rnd_s3[ACC_W-1:0] + {str_c2_s3[C2_W-1], str_c2_s3};
    str_c1_s4 <= str_c1_s3;
    str_x0_s4 <= str_x0_s3;
    str_mu_s4 <= str_mu_s3;
  end

  // Multiply by mu, square term
  reg signed [  P2_W-1:0] str_p2_s5;
  reg signed [DIFF_W-1:0] str_c1_s5;
  reg signed [      15:0] str_x0_s5;
  reg        [  MU_W-1:0] str_mu_s5;

  always @(posedge clk) begin
    str_p2_s5 <= str_a2_s4 * $signed({1'b0, str_mu_s4});
    str_c1_s5 <= str_c1_s4;
    str_x0_s5 <= str_x0_s4;
    str_mu_s5 <= str_mu_s4;
  end

  // Round and add the linear coefficient
  reg signed  [ACC_W-1:0] str_a1_s6;
  reg signed  [     15:0] str_x0_s6;
  reg         [ MU_W-1:0] str_mu_s6;
  // The rounded product is bounded by the coefficient range, so its upper bits are sign copies
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ P2_W-1:0] str_p2_rnd_s5 = (str_p2_s5 + RND2) >>> MU_W;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    str_a1_s6 <= str_p2_rnd_s5[ACC_W-1:0] + {{(ACC_W - DIFF_W) {str_c1_s5[DIFF_W-1]}}, str_c1_s5};
    str_x0_s6 <= str_x0_s5;
    str_mu_s6 <= str_mu_s5;
  end

  // Multiply by mu, linear term
  reg signed [P2_W-1:0] str_p1_s7;
  reg signed [    15:0] str_x0_s7;

  always @(posedge clk) begin
    str_p1_s7 <= str_a1_s6 * $signed({1'b0, str_mu_s6});
    str_x0_s7 <= str_x0_s6;
  end

  // Halve, round, add the base sample and saturate
  // The rounded product is bounded by the coefficient range, so its upper bits are sign copies
  // verilator lint_off UNUSEDSIGNAL
  wire signed [P2_W-1:0] str_p1_rnd_s7 = (str_p1_s7 + RND1) >>> (MU_W + 1);
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ Y_W-1:0] str_sum_s7 = str_p1_rnd_s7[Y_W-1:0] + {{(Y_W - 16) {str_x0_s7[15]}}, str_x0_s7};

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
