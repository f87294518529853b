// Demapper lane

module pkd_dmap_lane (
    clk,
    dmap_i_s2,
    dmap_q_s2,
    dmap_points_s2,
    dmap_mask_s4,
    dmap_labels_s5,
    dmap_shift_s10,
    dmap_mult_s10,
    dmap_round_s10,
    dmap_bits_s13,
    dmap_zero_s13,
    dmap_dmin_s8,
    dmap_llr_s14
);

  `include "pkd_defs.vh"

  localparam integer POINTS = 32;
  localparam integer PAIRS = POINTS / 2;
  localparam integer BITS = 5;
  localparam integer LABEL_W = 5;
  localparam integer COORD_W = 9;
  localparam integer POINT_W = 2 * COORD_W;
  localparam integer DIFF_W = COORD_W + 1;
  localparam integer MAG_W = COORD_W;
  localparam integer SQUARE_W = 18;
  localparam integer DIST_W = 19;
  localparam integer SCALED_W = 12;
  localparam integer MULT_W = 10;
  localparam integer PRODUCT_W = SCALED_W + MULT_W;
  localparam integer SHIFT_W = 4;
  localparam integer ROUND_W = 5;
  localparam integer LLR_MAX = 31;
  localparam [DIST_W-1:0] DIST_MAX = {DIST_W{1'b1}};
  localparam [SCALED_W-1:0] SCALED_MAX = {SCALED_W{1'b1}};

  input wire clk;
  input wire [PKD_EQ_W-1:0] dmap_i_s2;
  input wire [PKD_EQ_W-1:0] dmap_q_s2;
  input wire [POINTS*POINT_W-1:0] dmap_points_s2;
  input wire [POINTS-1:0] dmap_mask_s4;
  input wire [POINTS*LABEL_W-1:0] dmap_labels_s5;
  input wire [SHIFT_W-1:0] dmap_shift_s10;
  input wire [MULT_W-1:0] dmap_mult_s10;
  input wire [ROUND_W-1:0] dmap_round_s10;
  input wire [2:0] dmap_bits_s13;
  input wire dmap_zero_s13;
  output wire [DIST_W-1:0] dmap_dmin_s8;
  output wire [PKD_SLOT_W-1:0] dmap_llr_s14;

  function [DIST_W-1:0] dist_min;
    input [DIST_W-1:0] a;
    input [DIST_W-1:0] b;
    begin
      dist_min = (b < a) ? b : a;
    end
  endfunction

  // Square an offset from its folded magnitude
  // An offset never reaches -512, so u = |d| - s fits in MAG_W bits for the sign s, and
  // |d|^2 = u^2 + s (2 u + 1). The partial products of u^2 are formed once per pair of bits,
  // which halves the array of a general multiply.
  function [SQUARE_W-1:0] square;
    input [DIFF_W-1:0] offset;
    reg negative;
    reg [MAG_W-1:0] folded;
    reg [SQUARE_W-1:0] total;
    reg [SQUARE_W-1:0] row;
    integer bit_idx;
    begin
      negative = offset[DIFF_W-1];
      folded = offset[MAG_W-1:0] ^ {MAG_W{negative}};
      total = negative ? {{(SQUARE_W - MAG_W - 1) {1'b0}}, folded, 1'b1} : {SQUARE_W{1'b0}};
      for (bit_idx = 0; bit_idx < MAG_W; bit_idx = bit_idx + 1) begin
        row = (({{(SQUARE_W - MAG_W) {1'b0}}, folded} >> (bit_idx + 1)) << (2 * bit_idx + 2)) |
            ({{(SQUARE_W - 1) {1'b0}}, 1'b1} << (2 * bit_idx));
        total = total + ({SQUARE_W{folded[bit_idx]}} & row);
      end
      square = total;
    end
  endfunction

  genvar p;
  genvar k;
  genvar v;
  genvar n;

  // Offsets from the symbol to every point, symbol doubled to half steps
  wire signed [DIFF_W-1:0] dmap_i2_s2 = {dmap_i_s2[PKD_EQ_W-1], dmap_i_s2, 1'b0};
  wire signed [DIFF_W-1:0] dmap_q2_s2 = {dmap_q_s2[PKD_EQ_W-1], dmap_q_s2, 1'b0};
  reg signed [DIFF_W-1:0] dmap_dx_s3[0:POINTS-1];
  reg signed [DIFF_W-1:0] dmap_dy_s3[0:POINTS-1];
  generate
    for (p = 0; p < POINTS; p = p + 1) begin : g_diff
      wire [COORD_W-1:0] px = dmap_points_s2[p*POINT_W+:COORD_W];
      wire [COORD_W-1:0] py = dmap_points_s2[p*POINT_W+COORD_W+:COORD_W];
      always @(posedge clk) begin
        dmap_dx_s3[p] <= dmap_i2_s2 - $signed({px[COORD_W-1], px});
        dmap_dy_s3[p] <= dmap_q2_s2 - $signed({py[COORD_W-1], py});
      end
    end
  endgenerate

  // Square the offsets and sum them to squared distances
  reg [DIST_W-1:0] dmap_sum_s4[0:POINTS-1];
  wire [DIST_W-1:0] dmap_dist_next[0:POINTS-1];
  generate
    for (p = 0; p < POINTS; p = p + 1) begin : g_dist
      always @(posedge clk) begin
        dmap_sum_s4[p] <= {1'b0, square(dmap_dx_s3[p])} + {1'b0, square(dmap_dy_s3[p])};
      end
      assign dmap_dist_next[p] = dmap_mask_s4[p] ? dmap_sum_s4[p] : DIST_MAX;
    end
  endgenerate

  // Compare neighbours once for every bit
  reg [DIST_W-1:0] dmap_dist_s5[0:POINTS-1];
  reg [PAIRS-1:0] dmap_pair_lo_s5;
  generate
    for (p = 0; p < POINTS; p = p + 1) begin : g_dist_reg
      always @(posedge clk) begin
        dmap_dist_s5[p] <= dmap_dist_next[p];
      end
    end
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      always @(posedge clk) begin
        dmap_pair_lo_s5[p] <= !(dmap_dist_next[2*p+1] < dmap_dist_next[2*p]);
      end
    end
  endgenerate

  // Per-bit minima over the points whose label bit is 0 (v = 0) or 1 (v = 1)
  reg [DIST_W-1:0] dmap_quad_s6[0:2*BITS*4-1];
  reg [DIST_W-1:0] dmap_set_s7 [  0:2*BITS-1];
  generate
    for (k = 0; k < BITS; k = k + 1) begin : g_bit
      for (v = 0; v < 2; v = v + 1) begin : g_set
        wire [DIST_W-1:0] level1[  0:PAIRS-1];
        wire [DIST_W-1:0] level2[0:PAIRS/2-1];
        wire [DIST_W-1:0] level3[0:PAIRS/4-1];

        // Take each pair through the shared comparison
        for (n = 0; n < PAIRS; n = n + 1) begin : g_level1
          wire label_lo = dmap_labels_s5[(2*n)*LABEL_W+k];
          wire label_hi = dmap_labels_s5[(2*n+1)*LABEL_W+k];
          wire in_lo = (v == 1) ? label_lo : !label_lo;
          wire in_hi = (v == 1) ? label_hi : !label_hi;
          assign level1[n] = (in_lo && in_hi) ?
              (dmap_pair_lo_s5[n] ? dmap_dist_s5[2*n] : dmap_dist_s5[2*n+1]) :
              in_lo ? dmap_dist_s5[2*n] : in_hi ? dmap_dist_s5[2*n+1] : DIST_MAX;
        end
        for (n = 0; n < PAIRS / 2; n = n + 1) begin : g_level2
          assign level2[n] = dist_min(level1[2*n], level1[2*n+1]);
        end
        for (n = 0; n < PAIRS / 4; n = n + 1) begin : g_level3
          assign level3[n] = dist_min(level2[2*n], level2[2*n+1]);
          always @(posedge clk) begin
            dmap_quad_s6[(2*k+v)*4+n] <= level3[n];
          end
        end

        // Finish the tree
        wire [DIST_W-1:0] level4_lo = dist_min(dmap_quad_s6[(2*k+v)*4], dmap_quad_s6[(2*k+v)*4+1]);
        wire [DIST_W-1:0] level4_hi = dist_min(
            dmap_quad_s6[(2*k+v)*4+2], dmap_quad_s6[(2*k+v)*4+3]
        );
        always @(posedge clk) begin
          dmap_set_s7[2*k+v] <= dist_min(level4_lo, level4_hi);
        end
      end
    end
  endgenerate

  // Subtract the minima and keep the nearest distance
  reg signed [DIST_W:0] dmap_delta_s8[0:BITS-1];
  reg [DIST_W-1:0] dmap_dmin_r_s8;
  reg [DIST_W-1:0] dmap_mag_s9[0:BITS-1];
  reg [BITS-1:0] dmap_neg_s9;
  reg [DIST_W-1:0] dmap_mag_s10[0:BITS-1];
  reg [BITS-1:0] dmap_neg_s10;
  reg [DIST_W-1:0] dmap_mag_s11[0:BITS-1];
  reg [BITS-1:0] dmap_neg_s11;
  reg [SCALED_W-1:0] dmap_scaled_s12[0:BITS-1];
  reg [BITS-1:0] dmap_neg_s12;
  reg [PRODUCT_W-1:0] dmap_prod_s13[0:BITS-1];
  reg [BITS-1:0] dmap_neg_s13;
  always @(posedge clk) begin
    dmap_dmin_r_s8 <= dist_min(dmap_set_s7[0], dmap_set_s7[1]);
  end
  assign dmap_dmin_s8 = dmap_dmin_r_s8;

  // Register the scale of the beat in this lane to keep the fan-out local
  reg [SHIFT_W-1:0] dmap_shift_s11;
  reg [ MULT_W-1:0] dmap_mult_s11;
  reg [ MULT_W-1:0] dmap_mult_s12;
  reg [ROUND_W-1:0] dmap_round_s11;
  reg [ROUND_W-1:0] dmap_round_s12;
  reg [ROUND_W-1:0] dmap_round_s13;
  always @(posedge clk) begin
    dmap_shift_s11 <= dmap_shift_s10;
    dmap_mult_s11  <= dmap_mult_s10;
    dmap_mult_s12  <= dmap_mult_s11;
    dmap_round_s11 <= dmap_round_s10;
    dmap_round_s12 <= dmap_round_s11;
    dmap_round_s13 <= dmap_round_s12;
  end

  wire [ROUND_W-1:0] dmap_pre_shift_s13 = dmap_round_s13 - 5'd1;

  generate
    for (k = 0; k < BITS; k = k + 1) begin : g_llr
      // Take the magnitude, which fits in DIST_W bits because both minima do
      // verilator lint_off UNUSEDSIGNAL
      wire [DIST_W:0] magnitude = dmap_delta_s8[k][DIST_W] ? -dmap_delta_s8[k] : dmap_delta_s8[k];
      // verilator lint_on UNUSEDSIGNAL

      // Normalize and clamp
      wire [DIST_W-1:0] shifted = dmap_mag_s11[k] >> dmap_shift_s11;
      wire [SCALED_W-1:0] clamped = (shifted > {{(DIST_W - SCALED_W) {1'b0}}, SCALED_MAX}) ?
          SCALED_MAX : shifted[SCALED_W-1:0];

      // Round to the LLR step and saturate
      wire [PRODUCT_W-1:0] halves = dmap_prod_s13[k] >> dmap_pre_shift_s13;
      wire [PRODUCT_W-1:0] rounded = (halves + 1'b1) >> 1;
      wire [PKD_LLR_W-2:0] level = (rounded > LLR_MAX[PRODUCT_W-1:0]) ? LLR_MAX[PKD_LLR_W-2:0] :
          rounded[PKD_LLR_W-2:0];
      wire [PKD_LLR_W-1:0] signed_level = dmap_neg_s13[k] ? -{1'b0, level} : {1'b0, level};
      reg [PKD_LLR_W-1:0] llr_s14;

      always @(posedge clk) begin
        dmap_delta_s8[k] <= $signed({1'b0, dmap_set_s7[2*k+1]}) - $signed({1'b0, dmap_set_s7[2*k]});
        dmap_mag_s9[k] <= magnitude[DIST_W-1:0];
        dmap_neg_s9[k] <= dmap_delta_s8[k][DIST_W];
        dmap_mag_s10[k] <= dmap_mag_s9[k];
        dmap_neg_s10[k] <= dmap_neg_s9[k];
        dmap_mag_s11[k] <= dmap_mag_s10[k];
        dmap_neg_s11[k] <= dmap_neg_s10[k];
        dmap_scaled_s12[k] <= clamped;
        dmap_neg_s12[k] <= dmap_neg_s11[k];
        dmap_prod_s13[k] <= {{MULT_W{1'b0}}, dmap_scaled_s12[k]} * {{SCALED_W{1'b0}}, dmap_mult_s12};
        dmap_neg_s13[k] <= dmap_neg_s12[k];
        llr_s14 <= (dmap_zero_s13 || (k >= dmap_bits_s13)) ? {PKD_LLR_W{1'b0}} : signed_level;
      end

      assign dmap_llr_s14[k*PKD_LLR_W+:PKD_LLR_W] = llr_s14;
    end
  endgenerate

  // Slot 5 has no label bit
  assign dmap_llr_s14[PKD_SLOT_W-1:BITS*PKD_LLR_W] = {(PKD_SLOT_W - BITS * PKD_LLR_W) {1'b0}};

endmodule
