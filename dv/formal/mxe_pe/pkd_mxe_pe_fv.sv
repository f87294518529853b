// Processing element formal harness

module pkd_mxe_pe_fv (
    input wire       clk,
    input wire [7:0] weight_re,
    input wire [7:0] weight_im,
    input wire [7:0] act_re,
    input wire [7:0] act_im,
    input wire       step_valid,
    input wire       step_first,
    input wire       step_last,
    input wire       shadow_shift
);

  localparam integer ACC_W = 32;
  localparam integer REF_W = 26;
  localparam integer K_MAX = 64;
  localparam integer PROD_MAX = 127 * 256;
  localparam integer BOUND_W = 23;

  // Pre-additions as the array forms them
  wire [8:0] weight_sum = $signed(weight_re) + $signed(weight_im);
  wire [8:0] weight_dif = $signed(weight_im) - $signed(weight_re);
  wire [8:0] act_sum = $signed(act_re) + $signed(act_im);

  wire [ACC_W-1:0] shadow_re;
  wire [ACC_W-1:0] shadow_im;

  pkd_mxe_pe #(
      .ACC_W(ACC_W)
  ) u_pe (
      .clk          (clk),
      .mxe_w_re_s4  (weight_re),
      .mxe_w_sum_s4 (weight_sum),
      .mxe_w_dif_s4 (weight_dif),
      .mxe_x_re_s4  (act_re),
      .mxe_x_im_s4  (act_im),
      .mxe_x_sum_s4 (act_sum),
      .mxe_vld_s5   (step_valid),
      .mxe_first_s5 (step_first),
      .mxe_last_s5  (step_last),
      .mxe_shift_s5 (shadow_shift),
      .mxe_shd_in_re({ACC_W{1'b0}}),
      .mxe_shd_in_im({ACC_W{1'b0}}),
      .mxe_shd_re   (shadow_re),
      .mxe_shd_im   (shadow_im)
  );

  // Products and terms inside the element
  wire signed [16:0] prod_1 = u_pe.mxe_pe_p1_s5;
  wire signed [16:0] prod_2 = u_pe.mxe_pe_p2_s5;
  wire signed [16:0] prod_3 = u_pe.mxe_pe_p3_s5;
  wire signed [17:0] term_re = u_pe.mxe_pe_term_re;
  wire signed [17:0] term_im = u_pe.mxe_pe_term_im;

  // Largest sum after a number of steps, two products of 32,512 per step
  function automatic signed [REF_W-1:0] step_limit(input [6:0] count);
    step_limit = $signed({{(REF_W - 23) {1'b0}}, count, 16'd0}) -
        $signed({{(REF_W - 16) {1'b0}}, count, 9'd0});
  endfunction

  // Reference sums of the terms in a wider register
  reg primed = 1'b0;
  reg job_open = 1'b0;
  reg [6:0] steps = 7'd0;
  reg signed [REF_W-1:0] ref_re;
  reg signed [REF_W-1:0] ref_im;
  reg shadow_check = 1'b0;
  reg signed [REF_W-1:0] shadow_ref_re;
  reg signed [REF_W-1:0] shadow_ref_im;

  wire signed [REF_W-1:0] base_re = step_first ? {REF_W{1'b0}} : ref_re;
  wire signed [REF_W-1:0] base_im = step_first ? {REF_W{1'b0}} : ref_im;
  wire signed [REF_W-1:0] sum_re = base_re + term_re;
  wire signed [REF_W-1:0] sum_im = base_im + term_im;
  wire [6:0] steps_next = step_first ? 7'd1 : steps + 7'd1;
  wire signed [REF_W-1:0] sum_limit = step_limit(steps_next);
  wire signed [REF_W-1:0] ref_limit = step_limit(steps);

  always @(posedge clk) begin
    primed <= 1'b1;
    shadow_check <= step_valid && step_last;
    if (step_valid) begin
      job_open <= !step_last;
      steps <= steps_next;
      ref_re <= sum_re;
      ref_im <= sum_im;
    end
    shadow_ref_re <= sum_re;
    shadow_ref_im <= sum_im;
  end

  // Weights are symmetric INT8 and a job has 1 to 64 steps
  always @(*) begin
    assume (weight_re != 8'h80 && weight_im != 8'h80);
    assume (step_valid || !(step_first || step_last));
    if (step_valid) begin
      assume (primed);
      assume (job_open != step_first);
      assume (step_first || steps < K_MAX);
    end
    assume (!(step_valid && step_last && shadow_shift));
  end

  function automatic fits(input signed [REF_W-1:0] value);
    fits = (value < (26'sd1 <<< (BOUND_W - 1))) && (value >= -(26'sd1 <<< (BOUND_W - 1)));
  endfunction

  // Properties
  always @(posedge clk) begin
    // Each product of an 8-bit and a 9-bit operand is at most 127 x 256 in magnitude
    if (primed) begin
      assert (prod_1 <= PROD_MAX && prod_1 >= -PROD_MAX);
      assert (prod_2 <= PROD_MAX && prod_2 >= -PROD_MAX);
      assert (prod_3 <= PROD_MAX && prod_3 >= -PROD_MAX);
    end

    // Every partial sum is exact in 32 bits and below 2^22 in magnitude
    if (step_valid) begin
      assert ($signed(u_pe.mxe_pe_sum_re) == sum_re && $signed(u_pe.mxe_pe_sum_im) == sum_im);
      assert (sum_re <= sum_limit && sum_re >= -sum_limit);
      assert (sum_im <= sum_limit && sum_im >= -sum_limit);
      assert (fits(sum_re) && fits(sum_im));
    end

    // The accumulator holds the reference between steps
    if (job_open) begin
      assert (steps >= 7'd1 && steps <= K_MAX);
      assert ($signed(u_pe.mxe_pe_acc_re) == ref_re && $signed(u_pe.mxe_pe_acc_im) == ref_im);
      assert (ref_re <= ref_limit && ref_re >= -ref_limit);
      assert (ref_im <= ref_limit && ref_im >= -ref_limit);
    end

    // The shadow takes the finished sum
    if (shadow_check) begin
      assert ($signed(shadow_re) == shadow_ref_re && $signed(shadow_im) == shadow_ref_im);
    end
  end

endmodule
