// Vectoring CORDIC for the angle of a complex value

module pkd_fsc_vec (
    clk,
    rst_n,
    fsc_vec_valid,
    fsc_vec_x,
    fsc_vec_y,
    fsc_vec_tag,
    fsc_vec_out_valid,
    fsc_vec_angle,
    fsc_vec_out_tag
);

  parameter integer W_IN = 24;
  parameter integer TAG_W = 4;

  localparam integer W = W_IN + 3;
  localparam integer Z_W = 21;
  localparam integer ITER = 16;
  localparam integer STAGES = ITER / 2;

  input wire clk;
  input wire rst_n;
  input wire fsc_vec_valid;
  input wire [W_IN-1:0] fsc_vec_x;
  input wire [W_IN-1:0] fsc_vec_y;
  input wire [TAG_W-1:0] fsc_vec_tag;
  output wire fsc_vec_out_valid;
  output wire [15:0] fsc_vec_angle;
  output wire [TAG_W-1:0] fsc_vec_out_tag;

  // Arctangent of 2^-i in 2^-20 turn
  function [Z_W-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 21'd131072;
        1: atan_step = 21'd77376;
        2: atan_step = 21'd40884;
        3: atan_step = 21'd20753;
        4: atan_step = 21'd10417;
        5: atan_step = 21'd5213;
        6: atan_step = 21'd2607;
        7: atan_step = 21'd1304;
        8: atan_step = 21'd652;
        9: atan_step = 21'd326;
        10: atan_step = 21'd163;
        11: atan_step = 21'd81;
        12: atan_step = 21'd41;
        13: atan_step = 21'd20;
        14: atan_step = 21'd10;
        default: atan_step = 21'd5;
      endcase
    end
  endfunction

  // Fold the left half plane onto the right
  reg signed [W-1:0] fsc_vec_x_s0;
  reg signed [W-1:0] fsc_vec_y_s0;
  reg [Z_W-1:0] fsc_vec_z_s0;
  reg fsc_vec_valid_s0;
  reg [TAG_W-1:0] fsc_vec_tag_s0;
  wire signed [W-1:0] fsc_vec_x_in = {{(W - W_IN) {fsc_vec_x[W_IN-1]}}, fsc_vec_x};
  wire signed [W-1:0] fsc_vec_y_in = {{(W - W_IN) {fsc_vec_y[W_IN-1]}}, fsc_vec_y};

  always @(posedge clk) begin
    fsc_vec_x_s0   <= fsc_vec_x_in[W-1] ? -fsc_vec_x_in : fsc_vec_x_in;
    fsc_vec_y_s0   <= fsc_vec_x_in[W-1] ? -fsc_vec_y_in : fsc_vec_y_in;
    fsc_vec_z_s0   <= fsc_vec_x_in[W-1] ? 21'h08_0000 : 21'd0;
    fsc_vec_tag_s0 <= fsc_vec_tag;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_vec_valid_s0 <= 1'b0;
    end else begin
      fsc_vec_valid_s0 <= fsc_vec_valid;
    end
  end

  // Drive y to zero, two iterations per stage
  genvar st;
  generate
    for (st = 0; st <= STAGES; st = st + 1) begin : g_st
      // The last stage's vector and the angle bits below the rounding point are dropped
      // verilator lint_off UNUSEDSIGNAL
      reg signed [W-1:0] x;
      reg signed [W-1:0] y;
      reg [Z_W-1:0] z;
      // verilator lint_on UNUSEDSIGNAL
      reg valid;
      reg [TAG_W-1:0] tag;
      if (st == 0) begin : g_in
        always @(*) begin
          x = fsc_vec_x_s0;
          y = fsc_vec_y_s0;
          z = fsc_vec_z_s0;
          valid = fsc_vec_valid_s0;
          tag = fsc_vec_tag_s0;
        end
      end else begin : g_iter
        reg signed [W-1:0] x_mid;
        reg signed [W-1:0] y_mid;
        reg [Z_W-1:0] z_mid;
        always @(*) begin
          if (!g_st[st-1].y[W-1]) begin
            x_mid = g_st[st-1].x + (g_st[st-1].y >>> (2 * st - 2));
            y_mid = g_st[st-1].y - (g_st[st-1].x >>> (2 * st - 2));
            z_mid = g_st[st-1].z + atan_step(2 * st - 2);
          end else begin
            x_mid = g_st[st-1].x - (g_st[st-1].y >>> (2 * st - 2));
            y_mid = g_st[st-1].y + (g_st[st-1].x >>> (2 * st - 2));
            z_mid = g_st[st-1].z - atan_step(2 * st - 2);
          end
        end
        always @(posedge clk) begin
          if (!y_mid[W-1]) begin
            x <= x_mid + (y_mid >>> (2 * st - 1));
            y <= y_mid - (x_mid >>> (2 * st - 1));
            z <= z_mid + atan_step(2 * st - 1);
          end else begin
            x <= x_mid - (y_mid >>> (2 * st - 1));
            y <= y_mid + (x_mid >>> (2 * st - 1));
            z <= z_mid - atan_step(2 * st - 1);
          end
          tag <= g_st[st-1].tag;
        end
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid <= 1'b0;
          end else begin
            valid <= g_st[st-1].valid;
          end
        end
      end
    end
  endgenerate

  // Round the angle to 2^-16 turn
  assign fsc_vec_out_valid = g_st[STAGES].valid;
  assign fsc_vec_angle = g_st[STAGES].z[19:4] + {15'd0, g_st[STAGES].z[3]};
  assign fsc_vec_out_tag = g_st[STAGES].tag;

endmodule
