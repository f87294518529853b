// Processing element checker

module pkd_mxe_pe_chk #(
    parameter integer ACC_W = 32
) (
    input logic clk,
    input logic mxe_vld_s5,
    input logic mxe_first_s5,
    input logic mxe_last_s5,
    input logic mxe_shift_s5,
    input logic [17:0] mxe_pe_term_re,
    input logic [17:0] mxe_pe_term_im,
    input logic [ACC_W-1:0] mxe_pe_sum_re,
    input logic [ACC_W-1:0] mxe_pe_sum_im
);

  localparam integer BOUND_W = 22;
  localparam integer K_MAX = 64;
  localparam integer TERM_MAX = 2 * 128 * 128;

  // Count the steps since the job's first one
  logic armed = 1'b0;
  int unsigned steps = 0;

  always_ff @(posedge clk) begin
    if (mxe_vld_s5) begin
      armed <= 1'b1;
      steps <= mxe_first_s5 ? 1 : steps + 1;
    end
  end

  function automatic logic in_bound(logic [ACC_W-1:0] value);
    return (&value[ACC_W-1:BOUND_W-1]) || !(|value[ACC_W-1:BOUND_W-1]);
  endfunction

  // One INT8 complex product part is at most 2 x 128 x 128 in magnitude
  term_bound :
  assert property (@(posedge clk) disable iff (!armed) mxe_vld_s5 |-> $signed(
      mxe_pe_term_re
  ) <= TERM_MAX && $signed(
      mxe_pe_term_re
  ) >= -TERM_MAX && $signed(
      mxe_pe_term_im
  ) <= TERM_MAX && $signed(
      mxe_pe_term_im
  ) >= -TERM_MAX)
  else $error("product part out of range");

  // A job has at most 64 steps, so every partial sum stays below 2^21 and inside 22 bits
  step_bound :
  assert property (@(posedge clk) disable iff (!armed)
    mxe_vld_s5 && !mxe_first_s5 |-> steps < K_MAX)
  else $error("more than 64 steps accumulated");

  acc_bound :
  assert property (@(posedge clk) disable iff (!armed || steps == 0)
    mxe_vld_s5 && (mxe_first_s5 || steps < K_MAX) |-> in_bound(
      mxe_pe_sum_re
  ) && in_bound(
      mxe_pe_sum_im
  ))
  else $error("accumulator left the 22-bit range");

  // The shadows never load and shift in one clock
  shadow_exclusive :
  assert property (@(posedge clk) disable iff (!armed) !(mxe_vld_s5 && mxe_last_s5 && mxe_shift_s5))
  else $error("shadow load and shift collide");

  // Formal proof properties, accumulator exactness
  // Every partial sum equals the wide sum of the job's terms and stays below 2^22 in magnitude, so the
  // 32-bit accumulator never wraps.
  localparam integer FV_REF_W = 40;
  logic fv_open = 1'b0;
  logic signed [FV_REF_W-1:0] fv_ref_re;
  logic signed [FV_REF_W-1:0] fv_ref_im;
  logic signed [FV_REF_W-1:0] fv_sum_re;
  logic signed [FV_REF_W-1:0] fv_sum_im;

  assign fv_sum_re = (mxe_first_s5 ? 40'sd0 : fv_ref_re) + $signed(mxe_pe_term_re);
  assign fv_sum_im = (mxe_first_s5 ? 40'sd0 : fv_ref_im) + $signed(mxe_pe_term_im);

  always_ff @(posedge clk) begin
    if (mxe_vld_s5) begin
      fv_open   <= fv_open || mxe_first_s5;
      fv_ref_re <= fv_sum_re;
      fv_ref_im <= fv_sum_im;
    end
  end

  fv_acc_exact :
  assert property (@(posedge clk) disable iff (!armed)
    mxe_vld_s5 && (fv_open || mxe_first_s5) |->
      $signed(
      mxe_pe_sum_re
  ) == fv_sum_re && $signed(
      mxe_pe_sum_im
  ) == fv_sum_im && fv_sum_re < (40'sd1 <<< 22) && fv_sum_re > -(40'sd1 <<< 22) &&
      fv_sum_im < (40'sd1 <<< 22) && fv_sum_im > -(40'sd1 <<< 22))
  else
    $error(
        "accumulator %0d %0d, exact sum %0d %0d, limit 2^22",
        $signed(
            mxe_pe_sum_re
        ),
        $signed(
            mxe_pe_sum_im
        ),
        fv_sum_re,
        fv_sum_im
    );

endmodule

bind pkd_mxe_pe pkd_mxe_pe_chk #(
    .ACC_W(ACC_W)
) u_pkd_mxe_pe_chk (
    .clk           (clk),
    .mxe_vld_s5    (mxe_vld_s5),
    .mxe_first_s5  (mxe_first_s5),
    .mxe_last_s5   (mxe_last_s5),
    .mxe_shift_s5  (mxe_shift_s5),
    .mxe_pe_term_re(mxe_pe_term_re),
    .mxe_pe_term_im(mxe_pe_term_im),
    .mxe_pe_sum_re (mxe_pe_sum_re),
    .mxe_pe_sum_im (mxe_pe_sum_im)
);
