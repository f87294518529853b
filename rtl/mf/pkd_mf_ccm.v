// Shift-and-add constant twiddle multiplier, one path

module pkd_mf_ccm #(
    parameter integer W8_ONLY = 0
) (
    input  wire        clk,
    input  wire [ 4:0] mf_exp_in,
    input  wire [15:0] mf_re_in,
    input  wire [15:0] mf_im_in,
    output reg  [15:0] mf_re_out,
    output reg  [15:0] mf_im_out
);

  localparam integer IN_W = 17;
  localparam integer PRE_W = 18;
  localparam integer PROD_W = 33;
  localparam integer SUM_W = 35;
  localparam integer FRAC_W = 14;
  localparam signed [SUM_W-1:0] ROUND = 35'sd8192;
  localparam integer SCALED_W = SUM_W - FRAC_W;
  localparam signed [SCALED_W-1:0] WORD_MAX = 32767;
  localparam signed [SCALED_W-1:0] WORD_MIN = -32768;

  localparam integer MAGS = 9;

  reg signed  [ IN_W-1:0] mf_a_turn;
  reg signed  [ IN_W-1:0] mf_b_turn;
  reg signed  [SUM_W-1:0] mf_x_s3;
  reg signed  [SUM_W-1:0] mf_y_s3;
  // The fraction bits below the rounding point are dropped by design
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] mf_x_round;
  wire signed [SUM_W-1:0] mf_y_round;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ IN_W-1:0] mf_re_wide;
  wire signed [ IN_W-1:0] mf_im_wide;

  // Saturate a rounded product to a stage word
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

  // Sign-extend a partial product to the sum width
  function automatic signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  assign mf_re_wide = {mf_re_in[15], mf_re_in};
  assign mf_im_wide = {mf_im_in[15], mf_im_in};

  // Apply the quadrant exactly on widened words
  always @(*) begin
    case (mf_exp_in[4:3])
      2'd0: begin
        mf_a_turn = mf_re_wide;
        mf_b_turn = mf_im_wide;
      end
      2'd1: begin
        mf_a_turn = mf_im_wide;
        mf_b_turn = -mf_re_wide;
      end
      2'd2: begin
        mf_a_turn = -mf_re_wide;
        mf_b_turn = -mf_im_wide;
      end
      default: begin
        mf_a_turn = -mf_im_wide;
        mf_b_turn = mf_re_wide;
      end
    endcase
  end

  generate
    if (W8_ONLY != 0) begin : g_w8
      // A W8 twiddle leaves only the octants 0 and 4, so X = a 16384 and Y = b 16384, or
      // X = (a + b) 11585 and Y = (b - a) 11585. Pre-adding once gives the same exact sums as the
      // general form with a single constant product per part.
      reg signed  [ PRE_W-1:0] mf_u_s1;
      reg signed  [ PRE_W-1:0] mf_v_s1;
      reg                      mf_diag_s1;
      reg signed  [PROD_W-1:0] mf_u_hi_s2;
      reg signed  [PROD_W-1:0] mf_u_lo_s2;
      reg signed  [PROD_W-1:0] mf_v_hi_s2;
      reg signed  [PROD_W-1:0] mf_v_lo_s2;
      wire signed [PROD_W-1:0] mf_u_wide;
      wire signed [PROD_W-1:0] mf_v_wide;
      wire signed [ PRE_W-1:0] mf_a_pre;
      wire signed [ PRE_W-1:0] mf_b_pre;
      // A W8 exponent is a multiple of four, so its low bits are always zero
      // verilator lint_off UNUSEDSIGNAL
      wire        [       1:0] mf_exp_zero = mf_exp_in[1:0];
      // verilator lint_on UNUSEDSIGNAL

      assign mf_a_pre = {mf_a_turn[IN_W-1], mf_a_turn};
      assign mf_b_pre = {mf_b_turn[IN_W-1], mf_b_turn};

      // Pre-add on the diagonal octant
      always @(posedge clk) begin
        mf_diag_s1 <= mf_exp_in[2];
        mf_u_s1    <= mf_exp_in[2] ? mf_a_pre + mf_b_pre : mf_a_pre;
        mf_v_s1    <= mf_exp_in[2] ? mf_b_pre - mf_a_pre : mf_b_pre;
      end

      assign mf_u_wide = {{(PROD_W - PRE_W) {mf_u_s1[PRE_W-1]}}, mf_u_s1};
      assign mf_v_wide = {{(PROD_W - PRE_W) {mf_v_s1[PRE_W-1]}}, mf_v_s1};

      // Split the product by 11585 or 16384 into two partial sums
      always @(posedge clk) begin
        if (mf_diag_s1) begin
          mf_u_hi_s2 <= (mf_u_wide <<< 14) - (mf_u_wide <<< 12) - (mf_u_wide <<< 10) +
              (mf_u_wide <<< 8);
          mf_u_lo_s2 <= (mf_u_wide <<< 6) + mf_u_wide;
          mf_v_hi_s2 <= (mf_v_wide <<< 14) - (mf_v_wide <<< 12) - (mf_v_wide <<< 10) +
              (mf_v_wide <<< 8);
          mf_v_lo_s2 <= (mf_v_wide <<< 6) + mf_v_wide;
        end else begin
          mf_u_hi_s2 <= mf_u_wide <<< 14;
          mf_u_lo_s2 <= {PROD_W{1'b0}};
          mf_v_hi_s2 <= mf_v_wide <<< 14;
          mf_v_lo_s2 <= {PROD_W{1'b0}};
        end
      end

      // Sum the partials
      always @(posedge clk) begin
        mf_x_s3 <= widen(mf_u_hi_s2) + widen(mf_u_lo_s2);
        mf_y_s3 <= widen(mf_v_hi_s2) + widen(mf_v_lo_s2);
      end
    end else begin : g_w32
      wire       [PROD_W*MAGS-1:0] mf_a_hi;
      wire       [PROD_W*MAGS-1:0] mf_a_lo;
      wire       [PROD_W*MAGS-1:0] mf_b_hi;
      wire       [PROD_W*MAGS-1:0] mf_b_lo;
      wire       [            3:0] mf_cos;
      wire       [            3:0] mf_sin;
      reg signed [       IN_W-1:0] mf_a_s1;
      reg signed [       IN_W-1:0] mf_b_s1;
      reg        [            2:0] mf_oct_s1;
      reg signed [     PROD_W-1:0] mf_xa_hi_s2;
      reg signed [     PROD_W-1:0] mf_xa_lo_s2;
      reg signed [     PROD_W-1:0] mf_xb_hi_s2;
      reg signed [     PROD_W-1:0] mf_xb_lo_s2;
      reg signed [     PROD_W-1:0] mf_yb_hi_s2;
      reg signed [     PROD_W-1:0] mf_yb_lo_s2;
      reg signed [     PROD_W-1:0] mf_ya_hi_s2;
      reg signed [     PROD_W-1:0] mf_ya_lo_s2;
      genvar mag;

      // Register the turned words
      always @(posedge clk) begin
        mf_oct_s1 <= mf_exp_in[2:0];
        mf_a_s1   <= mf_a_turn;
        mf_b_s1   <= mf_b_turn;
      end

      // Form the partial products of every constant once per input
      for (mag = 0; mag < MAGS; mag = mag + 1) begin : g_mag
        pkd_mf_csd #(
            .MAG(mag)
        ) u_csd_a (
            .mf_x_in  (mf_a_s1),
            .mf_hi_out(mf_a_hi[PROD_W*mag+:PROD_W]),
            .mf_lo_out(mf_a_lo[PROD_W*mag+:PROD_W])
        );

        pkd_mf_csd #(
            .MAG(mag)
        ) u_csd_b (
            .mf_x_in  (mf_b_s1),
            .mf_hi_out(mf_b_hi[PROD_W*mag+:PROD_W]),
            .mf_lo_out(mf_b_lo[PROD_W*mag+:PROD_W])
        );
      end

      assign mf_cos = {1'b0, mf_oct_s1};
      assign mf_sin = 4'd8 - {1'b0, mf_oct_s1};

      // Pick the cosine and sine partials of the octant
      always @(posedge clk) begin
        mf_xa_hi_s2 <= mf_a_hi[PROD_W*mf_cos+:PROD_W];
        mf_xa_lo_s2 <= mf_a_lo[PROD_W*mf_cos+:PROD_W];
        mf_xb_hi_s2 <= mf_b_hi[PROD_W*mf_sin+:PROD_W];
        mf_xb_lo_s2 <= mf_b_lo[PROD_W*mf_sin+:PROD_W];
        mf_yb_hi_s2 <= mf_b_hi[PROD_W*mf_cos+:PROD_W];
        mf_yb_lo_s2 <= mf_b_lo[PROD_W*mf_cos+:PROD_W];
        mf_ya_hi_s2 <= mf_a_hi[PROD_W*mf_sin+:PROD_W];
        mf_ya_lo_s2 <= mf_a_lo[PROD_W*mf_sin+:PROD_W];
      end

      // Sum the partials
      always @(posedge clk) begin
        mf_x_s3 <= (widen(
            mf_xa_hi_s2
        ) + widen(
            mf_xa_lo_s2
        )) + (widen(
            mf_xb_hi_s2
        ) + widen(
            mf_xb_lo_s2
        ));
        mf_y_s3 <= (widen(
            mf_yb_hi_s2
        ) + widen(
            mf_yb_lo_s2
        )) - (widen(
            mf_ya_hi_s2
        ) + widen(
            mf_ya_lo_s2
        ));
      end
    end
  endgenerate

  assign mf_x_round = mf_x_s3 + ROUND;
  assign mf_y_round = mf_y_s3 + ROUND;

  // Round and saturate
  always @(posedge clk) begin
    mf_re_out <= clip(mf_x_round[SUM_W-1:FRAC_W]);
    mf_im_out <= clip(mf_y_round[SUM_W-1:FRAC_W]);
  end

endmodule
