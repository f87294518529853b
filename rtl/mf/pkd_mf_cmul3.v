// Three-multiply complex multiplier

module pkd_mf_cmul3 #(
    parameter integer SHIFT = 14
) (
    input  wire        clk,
    input  wire [15:0] mf_a_in,
    input  wire [15:0] mf_b_in,
    input  wire [15:0] mf_c_in,
    input  wire [15:0] mf_d_in,
    output reg  [15:0] mf_re_out,
    output reg  [15:0] mf_im_out
);

  localparam integer WIDE_W = 17;
  localparam integer PROD_W = 34;
  localparam integer SUM_W = 36;
  localparam signed [SUM_W-1:0] ROUND = 36'sd1 <<< (SHIFT - 1);
  localparam integer SCALED_W = SUM_W - SHIFT;
  localparam signed [SCALED_W-1:0] WORD_MAX = 32767;
  localparam signed [SCALED_W-1:0] WORD_MIN = -32768;

  reg signed  [WIDE_W-1:0] mf_ab_s1;
  reg signed  [WIDE_W-1:0] mf_dmc_s1;
  reg signed  [WIDE_W-1:0] mf_cpd_s1;
  reg signed  [WIDE_W-1:0] mf_a_s1;
  reg signed  [WIDE_W-1:0] mf_b_s1;
  reg signed  [WIDE_W-1:0] mf_c_s1;
  reg signed  [PROD_W-1:0] mf_k1_s2;
  reg signed  [PROD_W-1:0] mf_k2_s2;
  reg signed  [PROD_W-1:0] mf_k3_s2;
  wire signed [ SUM_W-1:0] mf_k1_wide;
  wire signed [ SUM_W-1:0] mf_k2_wide;
  wire signed [ SUM_W-1:0] mf_k3_wide;
  // The fraction bits below the rounding point are dropped by design
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ SUM_W-1:0] mf_re_sum;
  wire signed [ SUM_W-1:0] mf_im_sum;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [WIDE_W-1:0] mf_a_wide;
  wire signed [WIDE_W-1:0] mf_b_wide;
  wire signed [WIDE_W-1:0] mf_c_wide;
  wire signed [WIDE_W-1:0] mf_d_wide;

  // Saturate a rounded sum to a stage word
  function automatic [15:0] clip;
    input signed [SCALED_W-1:0] scaled;
    begin
      if (scaled > WORD_MAX) begin
        clip = 16'h7fff;
      end else if (scaled < WORD_MIN) begin
        clip = 16'h8000;
      end else begin
        clip = scaled[15:0];
      end
    end
  endfunction

  assign mf_a_wide = {mf_a_in[15], mf_a_in};
  assign mf_b_wide = {mf_b_in[15], mf_b_in};
  assign mf_c_wide = {mf_c_in[15], mf_c_in};
  assign mf_d_wide = {mf_d_in[15], mf_d_in};

  // Pre-add
  always @(posedge clk) begin
    mf_ab_s1  <= mf_a_wide + mf_b_wide;
    mf_dmc_s1 <= mf_d_wide - mf_c_wide;
    mf_cpd_s1 <= mf_c_wide + mf_d_wide;
    mf_a_s1   <= mf_a_wide;
    mf_b_s1   <= mf_b_wide;
    mf_c_s1   <= mf_c_wide;
  end

  // Multiply
  always @(posedge clk) begin
    mf_k1_s2 <= mf_c_s1 * mf_ab_s1;
    mf_k2_s2 <= mf_a_s1 * mf_dmc_s1;
    mf_k3_s2 <= mf_b_s1 * mf_cpd_s1;
  end

  // Post-add, round and saturate
  assign mf_k1_wide = {{(SUM_W - PROD_W) {mf_k1_s2[PROD_W-1]}}, mf_k1_s2};
  assign mf_k2_wide = {{(SUM_W - PROD_W) {mf_k2_s2[PROD_W-1]}}, mf_k2_s2};
  assign mf_k3_wide = {{(SUM_W - PROD_W) {mf_k3_s2[PROD_W-1]}}, mf_k3_s2};
  assign mf_re_sum  = mf_k1_wide - mf_k3_wide + ROUND;
  assign mf_im_sum  = mf_k1_wide + mf_k2_wide + ROUND;

  always @(posedge clk) begin
    mf_re_out <= clip(mf_re_sum[SUM_W-1:SHIFT]);
    mf_im_out <= clip(mf_im_sum[SUM_W-1:SHIFT]);
  end

endmodule
