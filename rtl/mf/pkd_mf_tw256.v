// W256 twiddle stage across all paths

module pkd_mf_tw256 #(
    parameter integer PATHS = 8,
    parameter integer POS_W = 5
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [   POS_W-1:0] mf_pos_in,
    input  wire [PATHS*16-1:0] mf_re_in,
    input  wire [PATHS*16-1:0] mf_im_in,
    output reg  [   POS_W-1:0] mf_pos_out,
    output wire [PATHS*16-1:0] mf_re_out,
    output wire [PATHS*16-1:0] mf_im_out
);

  localparam integer PATH_W = $clog2(PATHS);
  localparam integer INDEX_W = 8;
  localparam integer LATENCY = 4;

  // Track the position of the output word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_pos_out <= {POS_W{1'b0}};
    end else begin
      mf_pos_out <= mf_pos_in - (LATENCY[POS_W-1:0] - 1'b1);
    end
  end

  genvar path;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      localparam [PATH_W-1:0] PATH_ID = path;
      wire [INDEX_W-1:0] mf_n = {mf_pos_in, PATH_ID};
      wire [        2:0] mf_row = {mf_n[5], mf_n[6], mf_n[7]};
      wire [INDEX_W-1:0] mf_exp = mf_row * mf_n[4:0];
      wire [        1:0] mf_quad = mf_exp[7:6];
      wire [        5:0] mf_ang = mf_exp[5:0];
      wire               mf_upper = mf_ang > 6'd32;
      wire [        5:0] mf_fold = mf_upper ? 6'd0 - mf_ang : mf_ang;
      wire [       31:0] mf_cs;
      wire [       15:0] mf_cos = mf_upper ? mf_cs[15:0] : mf_cs[31:16];
      wire [       15:0] mf_sin = mf_upper ? mf_cs[31:16] : mf_cs[15:0];
      reg  [       31:0] mf_cd;
      reg  [       31:0] mf_cd_s1;
      reg  [       15:0] mf_re_s1;
      reg  [       15:0] mf_im_s1;

      // Look up the angle inside its quarter turn, folded onto the first eighth
      pkd_mf_twid u_twid (
          .mf_twid_idx(mf_fold),
          .mf_twid_cs (mf_cs)
      );

      // Turn the pair into {cos, -sin} of the whole exponent
      always @(*) begin
        case (mf_quad)
          2'd0: mf_cd = {mf_cos, 16'd0 - mf_sin};
          2'd1: mf_cd = {16'd0 - mf_sin, 16'd0 - mf_cos};
          2'd2: mf_cd = {16'd0 - mf_cos, mf_sin};
          default: mf_cd = {mf_sin, mf_cos};
        endcase
      end

      // Register the table word beside the data
      always @(posedge clk) begin
        mf_cd_s1 <= mf_cd;
        mf_re_s1 <= mf_re_in[16*path+:16];
        mf_im_s1 <= mf_im_in[16*path+:16];
      end

      pkd_mf_cmul3 #(
          .SHIFT(14)
      ) u_cmul (
          .clk      (clk),
          .mf_a_in  (mf_re_s1),
          .mf_b_in  (mf_im_s1),
          .mf_c_in  (mf_cd_s1[31:16]),
          .mf_d_in  (mf_cd_s1[15:0]),
          .mf_re_out(mf_re_out[16*path+:16]),
          .mf_im_out(mf_im_out[16*path+:16])
      );
    end
  endgenerate

endmodule
