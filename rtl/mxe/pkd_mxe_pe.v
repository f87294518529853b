// Matrix engine processing element

module pkd_mxe_pe #(
    parameter integer ACC_W = 32
) (
    input  wire             clk,
    input  wire [      7:0] mxe_w_re_s4,
    input  wire [      8:0] mxe_w_sum_s4,
    input  wire [      8:0] mxe_w_dif_s4,
    input  wire [      7:0] mxe_x_re_s4,
    input  wire [      7:0] mxe_x_im_s4,
    input  wire [      8:0] mxe_x_sum_s4,
    input  wire             mxe_vld_s5,
    input  wire             mxe_first_s5,
    input  wire             mxe_last_s5,
    input  wire             mxe_shift_s5,
    input  wire [ACC_W-1:0] mxe_shd_in_re,
    input  wire [ACC_W-1:0] mxe_shd_in_im,
    output reg  [ACC_W-1:0] mxe_shd_re,
    output reg  [ACC_W-1:0] mxe_shd_im
);

  reg signed [16:0] mxe_pe_p1_s5;
  reg signed [16:0] mxe_pe_p2_s5;
  reg signed [16:0] mxe_pe_p3_s5;
  reg [ACC_W-1:0] mxe_pe_acc_re;
  reg [ACC_W-1:0] mxe_pe_acc_im;

  wire signed [17:0] mxe_pe_term_re;
  wire signed [17:0] mxe_pe_term_im;
  wire [ACC_W-1:0] mxe_pe_base_re;
  wire [ACC_W-1:0] mxe_pe_base_im;
  wire [ACC_W-1:0] mxe_pe_sum_re;
  wire [ACC_W-1:0] mxe_pe_sum_im;

  // Form the three products
  // The weight is a + jb and the activation c + jd. p1 = a(c + d), p2 = d(a + b) and p3 = c(b - a), so
  // the real part is p1 - p2 and the imaginary part p1 + p3.
  always @(posedge clk) begin
    mxe_pe_p1_s5 <= $signed(mxe_w_re_s4) * $signed(mxe_x_sum_s4);
    mxe_pe_p2_s5 <= $signed(mxe_x_im_s4) * $signed(mxe_w_sum_s4);
    mxe_pe_p3_s5 <= $signed(mxe_x_re_s4) * $signed(mxe_w_dif_s4);
  end

  // Combine the products and accumulate
  // The terms are forced to zero outside a step, so the accumulators load every clock and hold by
  // adding zero. That costs 36 AND gates instead of 64 enable multiplexers per element.
  assign mxe_pe_term_re = mxe_vld_s5 ? mxe_pe_p1_s5 - mxe_pe_p2_s5 : 18'sd0;
  assign mxe_pe_term_im = mxe_vld_s5 ? mxe_pe_p1_s5 + mxe_pe_p3_s5 : 18'sd0;
  assign mxe_pe_base_re = (mxe_vld_s5 && mxe_first_s5) ? {ACC_W{1'b0}} : mxe_pe_acc_re;
  assign mxe_pe_base_im = (mxe_vld_s5 && mxe_first_s5) ? {ACC_W{1'b0}} : mxe_pe_acc_im;
  assign mxe_pe_sum_re  = mxe_pe_base_re + {{(ACC_W - 18) {mxe_pe_term_re[17]}}, mxe_pe_term_re};
  assign mxe_pe_sum_im  = mxe_pe_base_im + {{(ACC_W - 18) {mxe_pe_term_im[17]}}, mxe_pe_term_im};

  always @(posedge clk) begin
    mxe_pe_acc_re <= mxe_pe_sum_re;
    mxe_pe_acc_im <= mxe_pe_sum_im;
  end

  // Load the shadows at the last step, otherwise shift up the column
  always @(posedge clk) begin
    if (mxe_vld_s5 && mxe_last_s5) begin
      mxe_shd_re <= mxe_pe_sum_re;
      mxe_shd_im <= mxe_pe_sum_im;
    end else if (mxe_shift_s5) begin
      mxe_shd_re <= mxe_shd_in_re;
      mxe_shd_im <= mxe_shd_in_im;
    end
  end

endmodule
