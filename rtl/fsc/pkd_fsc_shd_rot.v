// Narrow rotation CORDIC of the backup measurement

module pkd_fsc_shd_rot (
    clk,
    fsc_shd_rot_i,
    fsc_shd_rot_q,
    fsc_shd_rot_phase,
    fsc_shd_rot_out_i,
    fsc_shd_rot_out_q
);

  localparam integer IN_W = 12;
  localparam integer GUARD = 3;
  localparam integer W = IN_W + 2 + GUARD;
  localparam integer Z_W = 17;
  localparam integer ITER = 12;
  localparam integer STAGES = ITER / 2;
  localparam integer GAIN_SHIFT = 14;
  localparam integer PROD_W = W + GAIN_SHIFT;
  // The output keeps the 16-bit scale of the input
  localparam integer OUT_SHIFT = GAIN_SHIFT + GUARD - (16 - IN_W);

  input wire clk;
  input wire [15:0] fsc_shd_rot_i;
  input wire [15:0] fsc_shd_rot_q;
  input wire [15:0] fsc_shd_rot_phase;
  output reg [15:0] fsc_shd_rot_out_i;
  output reg [15:0] fsc_shd_rot_out_q;

  // Arctangent of 2^-i in 2^-18 turn
  function [Z_W-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 17'd32768;
        1: atan_step = 17'd19344;
        2: atan_step = 17'd10221;
        3: atan_step = 17'd5188;
        4: atan_step = 17'd2604;
        5: atan_step = 17'd1303;
        6: atan_step = 17'd652;
        7: atan_step = 17'd326;
        8: atan_step = 17'd163;
        9: atan_step = 17'd81;
        10: atan_step = 17'd41;
        default: atan_step = 17'd20;
      endcase
    end
  endfunction

  // Round the input to 12 bits
  function signed [IN_W:0] round_in;
    input [15:0] v;
    reg signed [IN_W:0] sum;
    begin
      sum = $signed({v[15], v[15:16-IN_W]}) + $signed({{IN_W{1'b0}}, v[15-IN_W]});
      round_in = (sum > $signed({2'b00, {(IN_W - 1) {1'b1}}})) ?
          $signed({2'b00, {(IN_W - 1) {1'b1}}}) : sum;
    end
  endfunction

  // Negate the phase and split off the nearest quarter turn
  reg signed [IN_W:0] fsc_shd_rot_i_s0;
  reg signed [IN_W:0] fsc_shd_rot_q_s0;
  reg [1:0] fsc_shd_rot_quad_s0;
  reg signed [13:0] fsc_shd_rot_rest_s0;
  wire [15:0] fsc_shd_rot_angle = 16'd0 - fsc_shd_rot_phase;

  always @(posedge clk) begin
    fsc_shd_rot_i_s0 <= round_in(fsc_shd_rot_i);
    fsc_shd_rot_q_s0 <= round_in(fsc_shd_rot_q);
    fsc_shd_rot_quad_s0 <= fsc_shd_rot_angle[15:14] + {1'b0, fsc_shd_rot_angle[13]};
    fsc_shd_rot_rest_s0 <= fsc_shd_rot_angle[13:0];
  end

  // Rotate by the quarter turns exactly
  reg signed [W-1:0] fsc_shd_rot_x_s1;
  reg signed [W-1:0] fsc_shd_rot_y_s1;
  reg signed [Z_W-1:0] fsc_shd_rot_z_s1;
  wire signed [W-1:0] fsc_shd_rot_wide_i = {
    fsc_shd_rot_i_s0[IN_W], fsc_shd_rot_i_s0, {GUARD{1'b0}}
  };
  wire signed [W-1:0] fsc_shd_rot_wide_q = {
    fsc_shd_rot_q_s0[IN_W], fsc_shd_rot_q_s0, {GUARD{1'b0}}
  };

  always @(posedge clk) begin
    case (fsc_shd_rot_quad_s0)
      2'd0: begin
        fsc_shd_rot_x_s1 <= fsc_shd_rot_wide_i;
        fsc_shd_rot_y_s1 <= fsc_shd_rot_wide_q;
      end
      2'd1: begin
        fsc_shd_rot_x_s1 <= -fsc_shd_rot_wide_q;
        fsc_shd_rot_y_s1 <= fsc_shd_rot_wide_i;
      end
      2'd2: begin
        fsc_shd_rot_x_s1 <= -fsc_shd_rot_wide_i;
        fsc_shd_rot_y_s1 <= -fsc_shd_rot_wide_q;
      end
      default: begin
        fsc_shd_rot_x_s1 <= fsc_shd_rot_wide_q;
        fsc_shd_rot_y_s1 <= -fsc_shd_rot_wide_i;
      end
    endcase
    fsc_shd_rot_z_s1 <= {{(Z_W - 16) {fsc_shd_rot_rest_s0[13]}}, fsc_shd_rot_rest_s0, 2'd0};
  end

  // Drive the residual angle to zero, two iterations per stage
  genvar st;
  generate
    for (st = 0; st <= STAGES; st = st + 1) begin : g_st
      reg signed [  W-1:0] x;
      reg signed [  W-1:0] y;
      // The last stage's residual angle is not needed
      // verilator lint_off UNUSEDSIGNAL
      reg signed [Z_W-1:0] z;
      // verilator lint_on UNUSEDSIGNAL
      if (st == 0) begin : g_in
        always @(*) begin
          x = fsc_shd_rot_x_s1;
          y = fsc_shd_rot_y_s1;
          z = fsc_shd_rot_z_s1;
        end
      end else begin : g_iter
        reg signed [  W-1:0] x_mid;
        reg signed [  W-1:0] y_mid;
        reg signed [Z_W-1:0] z_mid;
        always @(*) begin
          if (!g_st[st-1].z[Z_W-1]) begin
            x_mid = g_st[st-1].x - (g_st[st-1].y >>> (2 * st - 2));
            y_mid = g_st[st-1].y + (g_st[st-1].x >>> (2 * st - 2));
            z_mid = g_st[st-1].z - atan_step(2 * st - 2);
          end else begin
            x_mid = g_st[st-1].x + (g_st[st-1].y >>> (2 * st - 2));
            y_mid = g_st[st-1].y - (g_st[st-1].x >>> (2 * st - 2));
            z_mid = g_st[st-1].z + atan_step(2 * st - 2);
          end
        end
        always @(posedge clk) begin
          if (!z_mid[Z_W-1]) begin
            x <= x_mid - (y_mid >>> (2 * st - 1));
            y <= y_mid + (x_mid >>> (2 * st - 1));
            z <= z_mid - atan_step(2 * st - 1);
          end else begin
            x <= x_mid + (y_mid >>> (2 * st - 1));
            y <= y_mid - (x_mid >>> (2 * st - 1));
            z <= z_mid + atan_step(2 * st - 1);
          end
        end
      end
    end
  endgenerate

  // Remove the CORDIC gain with shifts and adds
  // 9949 / 2^14 is the inverse gain within 2e-5, which scales both parts alike and so leaves
  // every angle exact.
  reg signed [PROD_W-1:0] fsc_shd_rot_px_s8;
  reg signed [PROD_W-1:0] fsc_shd_rot_py_s8;

  function signed [PROD_W-1:0] inv_gain;
    input signed [W-1:0] v;
    reg signed [PROD_W-1:0] wide;
    begin
      wide = {{GAIN_SHIFT{v[W-1]}}, v};
      inv_gain = ((wide <<< 13) + (wide <<< 11)) - ((wide <<< 8) + (wide <<< 5) + (wide <<< 2))
          + wide;
    end
  endfunction

  always @(posedge clk) begin
    fsc_shd_rot_px_s8 <= inv_gain(g_st[STAGES].x);
    fsc_shd_rot_py_s8 <= inv_gain(g_st[STAGES].y);
  end

  // Round and saturate to 16 bits
  wire signed [PROD_W-1:0] fsc_shd_rot_half = {
    {(PROD_W - OUT_SHIFT) {1'b0}}, 1'b1, {(OUT_SHIFT - 1) {1'b0}}
  };
  wire signed [PROD_W-1:0] fsc_shd_rot_rx = (fsc_shd_rot_px_s8 + fsc_shd_rot_half) >>> OUT_SHIFT;
  wire signed [PROD_W-1:0] fsc_shd_rot_ry = (fsc_shd_rot_py_s8 + fsc_shd_rot_half) >>> OUT_SHIFT;

  function [15:0] sat16;
    input signed [PROD_W-1:0] v;
    begin
      if (v > $signed({{(PROD_W - 15) {1'b0}}, 15'h7FFF})) begin
        sat16 = 16'h7FFF;
      end else if (v < $signed({{(PROD_W - 15) {1'b1}}, 15'h0000})) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = v[15:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    fsc_shd_rot_out_i <= sat16(fsc_shd_rot_rx);
    fsc_shd_rot_out_q <= sat16(fsc_shd_rot_ry);
  end

endmodule
