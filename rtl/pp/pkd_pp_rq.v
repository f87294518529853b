// Post-processing requantizer for one part

module pkd_pp_rq (
    input  wire          clk,
    input  wire [  31:0] pp_acc_s3,
    input  wire [  31:0] pp_bias_s3,
    input  wire [  15:0] pp_scale_s4,
    input  wire [   4:0] pp_shift_s6,
    input  wire [   1:0] pp_act_s9,
    input  wire [1023:0] pp_tab_s8,
    output reg  [   7:0] pp_z_s10
);

  localparam [1:0] ACT_RELU = 2'd1;
  localparam [1:0] ACT_TABLE = 2'd2;
  localparam integer PROD_W = 49;
  localparam integer WIDE_W = PROD_W + 1;
  localparam integer CLAMP_W = 10;
  localparam signed [CLAMP_W-1:0] CLAMP_HI = 10'sd128;
  localparam signed [CLAMP_W-1:0] CLAMP_LO = -10'sd129;

  reg signed [32:0] pp_sum_s4;
  reg signed [32:0] pp_hi_s5;
  reg [31:0] pp_lo_s5;
  reg signed [PROD_W-1:0] pp_prod_s6;
  reg signed [CLAMP_W-1:0] pp_q_s7;
  reg pp_lsb_s7;
  reg pp_half_s7;
  reg pp_sticky_s7;
  reg signed [7:0] pp_y_s8;
  reg signed [7:0] pp_y_s9;
  reg signed [7:0] pp_base_s9;
  reg signed [7:0] pp_slope_s9;
  reg [1:0] pp_frac_s9;

  wire signed [WIDE_W-1:0] pp_wide_s6;
  wire signed [WIDE_W-1:0] pp_half_q_s6;
  wire signed [WIDE_W-1:0] pp_q_full_s6;
  wire [WIDE_W-1:0] pp_low_mask_s6;
  wire signed [CLAMP_W-1:0] pp_r_s7;
  wire [5:0] pp_idx_s8;
  wire [15:0] pp_entry_s8;
  wire signed [9:0] pp_ramp_s9;
  wire signed [9:0] pp_interp_s9;

  // Add the bias
  always @(posedge clk) begin
    pp_sum_s4 <= $signed(pp_acc_s3) + $signed(pp_bias_s3);
  end

  // Scale in two halves to keep each multiply near 16 x 16
  always @(posedge clk) begin
    pp_hi_s5 <= $signed(pp_sum_s4[32:16]) * $signed({1'b0, pp_scale_s4});
    pp_lo_s5 <= pp_sum_s4[15:0] * pp_scale_s4;
  end

  always @(posedge clk) begin
    pp_prod_s6 <= $signed({pp_hi_s5, 16'h0000}) + $signed({17'h00000, pp_lo_s5});
  end

  // Shift with one extra bit for the half
  // The shifted value is clamped to 10 bits here, which cannot change the saturated result because a
  // rounding step adds at most one.
  assign pp_wide_s6 = {pp_prod_s6, 1'b0};
  assign pp_half_q_s6 = pp_wide_s6 >>> pp_shift_s6;
  assign pp_q_full_s6 = pp_half_q_s6 >>> 1;
  assign pp_low_mask_s6 = ~({WIDE_W{1'b1}} << pp_shift_s6);

  always @(posedge clk) begin
    if (pp_q_full_s6 > $signed({{(WIDE_W - CLAMP_W) {1'b0}}, CLAMP_HI})) begin
      pp_q_s7 <= CLAMP_HI;
    end else if (pp_q_full_s6 < $signed({{(WIDE_W - CLAMP_W) {1'b1}}, CLAMP_LO})) begin
      pp_q_s7 <= CLAMP_LO;
    end else begin
      pp_q_s7 <= pp_q_full_s6[CLAMP_W-1:0];
    end
    pp_lsb_s7 <= pp_q_full_s6[0];
    pp_half_s7 <= pp_half_q_s6[0];
    pp_sticky_s7 <= |(pp_wide_s6 & pp_low_mask_s6);
  end

  // Round half to even and saturate
  assign pp_r_s7 = pp_q_s7 + {{(CLAMP_W - 1) {1'b0}}, pp_half_s7 & (pp_sticky_s7 | pp_lsb_s7)};

  always @(posedge clk) begin
    if (pp_r_s7 > 10'sd127) begin
      pp_y_s8 <= 8'sd127;
    end else if (pp_r_s7 < -10'sd128) begin
      pp_y_s8 <= -8'sd128;
    end else begin
      pp_y_s8 <= pp_r_s7[7:0];
    end
  end

  // Look up the table segment
  assign pp_idx_s8   = {~pp_y_s8[7], pp_y_s8[6:2]};
  assign pp_entry_s8 = pp_tab_s8[16*pp_idx_s8+:16];

  always @(posedge clk) begin
    pp_y_s9 <= pp_y_s8;
    pp_base_s9 <= pp_entry_s8[7:0];
    pp_slope_s9 <= pp_entry_s8[15:8];
    pp_frac_s9 <= pp_y_s8[1:0];
  end

  // Apply the activation
  assign pp_ramp_s9   = pp_slope_s9 * $signed({1'b0, pp_frac_s9});
  assign pp_interp_s9 = $signed({{2{pp_base_s9[7]}}, pp_base_s9}) + (pp_ramp_s9 >>> 2);

  always @(posedge clk) begin
    if (pp_act_s9 == ACT_TABLE) begin
      if (pp_interp_s9 > 10'sd127) begin
        pp_z_s10 <= 8'sd127;
      end else if (pp_interp_s9 < -10'sd128) begin
        pp_z_s10 <= -8'sd128;
      end else begin
        pp_z_s10 <= pp_interp_s9[7:0];
      end
    end else if (pp_act_s9 == ACT_RELU && pp_y_s9[7]) begin
      pp_z_s10 <= 8'h00;
    end else begin
      pp_z_s10 <= pp_y_s9;
    end
  end

endmodule
