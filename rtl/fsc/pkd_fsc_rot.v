// Rotation CORDIC for one lane

module pkd_fsc_rot (
    clk,
    fsc_rot_i,
    fsc_rot_q,
    fsc_rot_phase,
    fsc_rot_out_i,
    fsc_rot_out_q
);

  localparam integer W = 20;
  localparam integer Z_W = 19;
  localparam integer ITER = 14;
  localparam integer STAGES = ITER / 2;
  localparam [14:0] KINV = 15'd19898;

  input wire clk;
  input wire [15:0] fsc_rot_i;
  input wire [15:0] fsc_rot_q;
  input wire [15:0] fsc_rot_phase;
  output reg [15:0] fsc_rot_out_i;
  output reg [15:0] fsc_rot_out_q;

  // Arctangent of 2^-i in 2^-20 turn
  function [Z_W-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 19'd131072;
        1: atan_step = 19'd77376;
        2: atan_step = 19'd40884;
        3: atan_step = 19'd20753;
        4: atan_step = 19'd10417;
        5: atan_step = 19'd5213;
        6: atan_step = 19'd2607;
        7: atan_step = 19'd1304;
        8: atan_step = 19'd652;
        9: atan_step = 19'd326;
        10: atan_step = 19'd163;
        11: atan_step = 19'd81;
        12: atan_step = 19'd41;
        default: atan_step = 19'd20;
      endcase
    end
  endfunction

  // Negate the phase and split off the nearest quarter turn
  reg signed [16:0] fsc_rot_i_s0;
  reg signed [16:0] fsc_rot_q_s0;
  reg [1:0] fsc_rot_quad_s0;
  reg signed [13:0] fsc_rot_rest_s0;
  wire [15:0] fsc_rot_angle = 16'd0 - fsc_rot_phase;

  always @(posedge clk) begin
    fsc_rot_i_s0 <= {fsc_rot_i[15], fsc_rot_i};
    fsc_rot_q_s0 <= {fsc_rot_q[15], fsc_rot_q};
    fsc_rot_quad_s0 <= fsc_rot_angle[15:14] + {1'b0, fsc_rot_angle[13]};
    fsc_rot_rest_s0 <= fsc_rot_angle[13:0];
  end

  // Rotate by the quarter turns exactly
  reg signed [  W-1:0] fsc_rot_x_s1;
  reg signed [  W-1:0] fsc_rot_y_s1;
  reg signed [Z_W-1:0] fsc_rot_z_s1;

  always @(posedge clk) begin
    case (fsc_rot_quad_s0)
      2'd0: begin
        fsc_rot_x_s1 <= {{(W - 19) {fsc_rot_i_s0[16]}}, fsc_rot_i_s0, 2'b00};
        fsc_rot_y_s1 <= {{(W - 19) {fsc_rot_q_s0[16]}}, fsc_rot_q_s0, 2'b00};
      end
      2'd1: begin
        fsc_rot_x_s1 <= -{{(W - 19) {fsc_rot_q_s0[16]}}, fsc_rot_q_s0, 2'b00};
        fsc_rot_y_s1 <= {{(W - 19) {fsc_rot_i_s0[16]}}, fsc_rot_i_s0, 2'b00};
      end
      2'd2: begin
        fsc_rot_x_s1 <= -{{(W - 19) {fsc_rot_i_s0[16]}}, fsc_rot_i_s0, 2'b00};
        fsc_rot_y_s1 <= -{{(W - 19) {fsc_rot_q_s0[16]}}, fsc_rot_q_s0, 2'b00};
      end
      default: begin
        fsc_rot_x_s1 <= {{(W - 19) {fsc_rot_q_s0[16]}}, fsc_rot_q_s0, 2'b00};
        fsc_rot_y_s1 <= -{{(W - 19) {fsc_rot_i_s0[16]}}, fsc_rot_i_s0, 2'b00};
      end
    endcase
    fsc_rot_z_s1 <= {fsc_rot_rest_s0[13], fsc_rot_rest_s0, 4'd0};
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
          x = fsc_rot_x_s1;
          y = fsc_rot_y_s1;
          z = fsc_rot_z_s1;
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

  // Remove the CORDIC gain
  reg signed  [W+15:0] fsc_rot_px_s9;
  reg signed  [W+15:0] fsc_rot_py_s9;
  wire signed [  15:0] fsc_rot_kinv = {1'b0, KINV};

  always @(posedge clk) begin
    fsc_rot_px_s9 <= g_st[STAGES].x * fsc_rot_kinv;
    fsc_rot_py_s9 <= g_st[STAGES].y * fsc_rot_kinv;
  end

  // Round and saturate to 16 bits
  wire signed [W+15:0] fsc_rot_rx = (fsc_rot_px_s9 + 36'sd65536) >>> 17;
  wire signed [W+15:0] fsc_rot_ry = (fsc_rot_py_s9 + 36'sd65536) >>> 17;

  function [15:0] sat16;
    input signed [W+15:0] v;
    begin
      if (v > 36'sd32767) begin
        sat16 = 16'h7FFF;
      end else if (v < -36'sd32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = v[15:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    fsc_rot_out_i <= sat16(fsc_rot_rx);
    fsc_rot_out_q <= sat16(fsc_rot_ry);
  end

endmodule
