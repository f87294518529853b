// Shift-and-add constant twiddle multiplier, one path

module pkd_mf_ccm #(
    parameter integer       W8_ONLY = 0,
    parameter         [4:0] OCTANTS = 5'b11111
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

  localparam integer OCT_N = 5;
  localparam integer ROWS = 10;
  localparam integer ROW_W = 14;
  localparam integer SHIFT_LSB = 10;
  localparam integer PLUS_LSB = 5;
  localparam integer SET_COS = 0;
  localparam integer SET_SIN = 1;

  reg signed  [SUM_W-1:0] mf_x_s3;
  reg signed  [SUM_W-1:0] mf_y_s3;
  // The fraction bits below the rounding point are dropped by design
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] mf_x_round;
  wire signed [SUM_W-1:0] mf_y_round;
  // verilator lint_on UNUSEDSIGNAL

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

  // Sign-extend a product to the sum width
  function automatic signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // Give the signed digits of one row as {shift, plus octants, minus octants}
  // The cosine set holds K[o] and the sine set K[8 - o] for the folded octants o = 0 to 4. The
  // digits are chosen so that few shifts serve all five constants of a set.
  function automatic [ROW_W-1:0] row_digits;
    input integer set;
    input integer row;
    begin
      row_digits = {ROW_W{1'b0}};
      if (set == SET_COS) begin
        case (row)
          0: row_digits = {4'd0, 5'b10110, 5'b01000};
          1: row_digits = {4'd2, 5'b00010, 5'b00000};
          2: row_digits = {4'd3, 5'b00000, 5'b01000};
          3: row_digits = {4'd5, 5'b00100, 5'b00000};
          4: row_digits = {4'd6, 5'b11000, 5'b00010};
          5: row_digits = {4'd8, 5'b11000, 5'b00110};
          6: row_digits = {4'd10, 5'b01000, 5'b10100};
          7: row_digits = {4'd12, 5'b00000, 5'b11000};
          8: row_digits = {4'd14, 5'b11111, 5'b00000};
          default: row_digits = {ROW_W{1'b0}};
        endcase
      end else begin
        case (row)
          0: row_digits = {4'd0, 5'b10000, 5'b00000};
          1: row_digits = {4'd1, 5'b00000, 5'b01100};
          2: row_digits = {4'd2, 5'b00000, 5'b00010};
          3: row_digits = {4'd4, 5'b01000, 5'b00000};
          4: row_digits = {4'd6, 5'b10000, 5'b00000};
          5: row_digits = {4'd7, 5'b00000, 5'b01110};
          6: row_digits = {4'd8, 5'b10110, 5'b00000};
          7: row_digits = {4'd10, 5'b11010, 5'b00000};
          8: row_digits = {4'd11, 5'b10010, 5'b00100};
          9: row_digits = {4'd13, 5'b11100, 5'b00000};
          default: row_digits = {ROW_W{1'b0}};
        endcase
      end
    end
  endfunction

  // Add three words in carry-save form, as {carry, sum}
  function automatic [2*SUM_W-1:0] csa;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    input [SUM_W-1:0] z;
    begin
      csa = {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
    end
  endfunction

  // Form one row of a product, with its sign bit inverted
  // A minus digit takes the one's complement of the word, and row_ones adds the missing one.
  // Inverting the sign bit stands for the sign extension, and row_base removes the offset that
  // this adds, so every row is only as wide as the word.
  function automatic [SUM_W-1:0] row_word;
    input [IN_W-1:0] word;
    input [OCT_N-1:0] octant;
    input [ROW_W-1:0] digits;
    reg            used;
    reg            minus;
    reg [IN_W-1:0] gated;
    begin
      used = |(octant & (digits[PLUS_LSB+:OCT_N] | digits[0+:OCT_N]));
      minus = |(octant & digits[0+:OCT_N]);
      gated = {IN_W{used}} & (word ^ {IN_W{minus}});
      row_word = {{(SUM_W - IN_W) {1'b0}}, ~gated[IN_W-1], gated[IN_W-2:0]};
      row_word = row_word << digits[SHIFT_LSB+:4];
    end
  endfunction

  // Collect the ones of the minus rows of a set
  function automatic [SUM_W-1:0] row_ones;
    input [OCT_N-1:0] octant;
    input integer set;
    // The plus digits need no one
    // verilator lint_off UNUSEDSIGNAL
    reg     [ROW_W-1:0] digits;
    // verilator lint_on UNUSEDSIGNAL
    integer             row;
    begin
      row_ones = {SUM_W{1'b0}};
      for (row = 0; row < ROWS; row = row + 1) begin
        digits = row_digits(set, row);
        row_ones = row_ones | ({{(SUM_W - 1) {1'b0}}, |(octant & digits[0+:OCT_N])} <<
            digits[SHIFT_LSB+:4]);
      end
    end
  endfunction

  // Sum the offsets of the inverted sign bits of a set
  function automatic [SUM_W-1:0] row_base;
    input integer set;
    // Only the shift of a row sets its offset
    // verilator lint_off UNUSEDSIGNAL
    reg     [ROW_W-1:0] digits;
    // verilator lint_on UNUSEDSIGNAL
    reg     [SUM_W-1:0] offset;
    integer             row;
    begin
      row_base = {SUM_W{1'b0}};
      for (row = 0; row < ROWS; row = row + 1) begin
        digits   = row_digits(set, row);
        offset   = {{(SUM_W - 1) {1'b0}}, 1'b1} << (IN_W - 1);
        row_base = row_base - (offset << digits[SHIFT_LSB+:4]);
      end
    end
  endfunction

  generate
    if (W8_ONLY != 0) begin : g_w8
      wire signed [  IN_W-1:0] mf_re_wide;
      wire signed [  IN_W-1:0] mf_im_wide;
      reg signed  [  IN_W-1:0] mf_a_turn;
      reg signed  [  IN_W-1:0] mf_b_turn;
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

      assign mf_x_round = mf_x_s3 + ROUND;
      assign mf_y_round = mf_y_s3 + ROUND;
    end else begin : g_w32
      wire                    mf_conj;
      wire        [      1:0] mf_quad;
      wire        [      2:0] mf_oct;
      reg         [OCT_N-1:0] mf_oct_hot;
      wire signed [ IN_W-1:0] mf_re_wide;
      wire signed [ IN_W-1:0] mf_im_wide;
      wire signed [ IN_W-1:0] mf_re_neg;
      wire signed [ IN_W-1:0] mf_im_neg;
      reg signed  [ IN_W-1:0] mf_a_turn;
      reg signed  [ IN_W-1:0] mf_b_turn;
      reg signed  [ IN_W-1:0] mf_an_turn;
      reg signed  [ IN_W-1:0] mf_bn_turn;
      reg         [ IN_W-1:0] mf_a_s1;
      reg         [ IN_W-1:0] mf_b_s1;
      reg         [ IN_W-1:0] mf_as_s1;
      reg         [ IN_W-1:0] mf_bs_s1;
      reg         [OCT_N-1:0] mf_oct_s1;
      reg         [SUM_W-1:0] mf_xs;
      reg         [SUM_W-1:0] mf_xc;
      reg         [SUM_W-1:0] mf_ys;
      reg         [SUM_W-1:0] mf_yc;
      reg         [SUM_W-1:0] mf_xs_s2;
      reg         [SUM_W-1:0] mf_xc_s2;
      reg         [SUM_W-1:0] mf_ys_s2;
      reg         [SUM_W-1:0] mf_yc_s2;
      integer                 row;

      // Fold octants 5 to 7 onto 3 to 1 of the next quadrant
      // W32 to the power 8 q + r with r above 4 equals (-j) to the power q + 1 times the
      // conjugate of W32 to the power 8 - r, so X = a K[o] - b K[8 - o] and
      // Y = b K[o] + a K[8 - o] on the pair turned once more, which are the same exact sums.
      assign mf_conj = (mf_exp_in[2:0] > 3'd4);
      assign mf_quad = mf_exp_in[4:3] + {1'b0, mf_conj};
      assign mf_oct  = mf_conj ? 3'd0 - mf_exp_in[2:0] : mf_exp_in[2:0];

      // Decode the folded octant
      always @(*) begin
        case (mf_oct)
          3'd0: mf_oct_hot = 5'b00001;
          3'd1: mf_oct_hot = 5'b00010;
          3'd2: mf_oct_hot = 5'b00100;
          3'd3: mf_oct_hot = 5'b01000;
          default: mf_oct_hot = 5'b10000;
        endcase
      end

      assign mf_re_wide = {mf_re_in[15], mf_re_in};
      assign mf_im_wide = {mf_im_in[15], mf_im_in};
      assign mf_re_neg  = -mf_re_wide;
      assign mf_im_neg  = -mf_im_wide;

      // Apply the quadrant exactly on widened words
      always @(*) begin
        case (mf_quad)
          2'd0: begin
            mf_a_turn  = mf_re_wide;
            mf_b_turn  = mf_im_wide;
            mf_an_turn = mf_re_neg;
            mf_bn_turn = mf_im_neg;
          end
          2'd1: begin
            mf_a_turn  = mf_im_wide;
            mf_b_turn  = mf_re_neg;
            mf_an_turn = mf_im_neg;
            mf_bn_turn = mf_re_wide;
          end
          2'd2: begin
            mf_a_turn  = mf_re_neg;
            mf_b_turn  = mf_im_neg;
            mf_an_turn = mf_re_wide;
            mf_bn_turn = mf_im_wide;
          end
          default: begin
            mf_a_turn  = mf_im_neg;
            mf_b_turn  = mf_re_wide;
            mf_an_turn = mf_im_wide;
            mf_bn_turn = mf_re_neg;
          end
        endcase
      end

      // Register the turned pair, the words that meet the sine and the octant
      always @(posedge clk) begin
        mf_a_s1   <= mf_a_turn;
        mf_b_s1   <= mf_b_turn;
        mf_as_s1  <= mf_conj ? mf_a_turn : mf_an_turn;
        mf_bs_s1  <= mf_conj ? mf_bn_turn : mf_b_turn;
        mf_oct_s1 <= mf_oct_hot & OCTANTS;
      end

      // Reduce the rows of X = a K[o] + bs K[8 - o] and Y = b K[o] + as K[8 - o]
      // Both products and the rounding constant meet in one carry-save sum, so this stage has
      // no carry chain and the next one holds the only add.
      always @(*) begin
        mf_xs = row_base(SET_COS) + row_base(SET_SIN) + ROUND;
        mf_xc = row_ones(mf_oct_s1, SET_COS);
        mf_ys = row_base(SET_COS) + row_base(SET_SIN) + ROUND;
        mf_yc = row_ones(mf_oct_s1, SET_COS);
        {mf_xc, mf_xs} = csa(mf_xs, mf_xc, row_ones(mf_oct_s1, SET_SIN));
        {mf_yc, mf_ys} = csa(mf_ys, mf_yc, row_ones(mf_oct_s1, SET_SIN));
        for (row = 0; row < ROWS; row = row + 1) begin
          {mf_xc, mf_xs} =
              csa(mf_xs, mf_xc, row_word(mf_a_s1, mf_oct_s1, row_digits(SET_COS, row)));
          {mf_xc, mf_xs} =
              csa(mf_xs, mf_xc, row_word(mf_bs_s1, mf_oct_s1, row_digits(SET_SIN, row)));
          {mf_yc, mf_ys} =
              csa(mf_ys, mf_yc, row_word(mf_b_s1, mf_oct_s1, row_digits(SET_COS, row)));
          {mf_yc, mf_ys} =
              csa(mf_ys, mf_yc, row_word(mf_as_s1, mf_oct_s1, row_digits(SET_SIN, row)));
        end
      end

      // Register the carry-save pairs
      always @(posedge clk) begin
        mf_xs_s2 <= mf_xs;
        mf_xc_s2 <= mf_xc;
        mf_ys_s2 <= mf_ys;
        mf_yc_s2 <= mf_yc;
      end

      // Add the carry-save pairs
      always @(posedge clk) begin
        mf_x_s3 <= mf_xs_s2 + mf_xc_s2;
        mf_y_s3 <= mf_ys_s2 + mf_yc_s2;
      end

      assign mf_x_round = mf_x_s3;
      assign mf_y_round = mf_y_s3;
    end
  endgenerate

  // Saturate
  always @(posedge clk) begin
    mf_re_out <= clip(mf_x_round[SUM_W-1:FRAC_W]);
    mf_im_out <= clip(mf_y_round[SUM_W-1:FRAC_W]);
  end

endmodule
