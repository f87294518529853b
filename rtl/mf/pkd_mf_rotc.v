// Constant twiddle stage across all paths

module pkd_mf_rotc #(
    parameter integer PATHS = 8,
    parameter integer POS_W = 5,
    parameter integer KIND  = 2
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
  localparam integer KIND_W8_HI = 2;
  localparam integer KIND_W8_LO = 5;
  localparam integer W8_ONLY = ((KIND == KIND_W8_HI) || (KIND == KIND_W8_LO)) ? 1 : 0;

  // Collect the folded W32 octants that the positions of one path reach
  // A path sees only some exponents, so the multiplier keeps only the rows of their constants.
  function automatic [4:0] octants;
    input [PATH_W-1:0] path_id;
    integer       pos;
    reg     [4:0] index;
    reg     [2:0] exponent;
    reg     [2:0] octant;
    begin
      octants = 5'b00000;
      for (pos = 0; pos < (1 << POS_W); pos = pos + 1) begin
        index = {pos[4-PATH_W:0], path_id};
        exponent = {index[2], index[3], index[4]} * {1'b0, index[1], index[0]};
        octant = (exponent > 3'd4) ? 3'd0 - exponent : exponent;
        octants[octant] = 1'b1;
      end
    end
  endfunction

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
      reg  [        4:0] mf_exp;

      // Select the exponent of W32 from the index bits
      always @(*) begin
        if (KIND == KIND_W8_HI) begin
          mf_exp = mf_n[5] ? {1'b0, mf_n[6], mf_n[7], 2'b00} : 5'd0;
        end else if (KIND == KIND_W8_LO) begin
          mf_exp = mf_n[2] ? {1'b0, mf_n[3], mf_n[4], 2'b00} : 5'd0;
        end else begin
          mf_exp = {2'b00, mf_n[2], mf_n[3], mf_n[4]} * {3'b000, mf_n[1], mf_n[0]};
        end
      end

      pkd_mf_ccm #(
          .W8_ONLY(W8_ONLY),
          .OCTANTS(octants(PATH_ID))
      ) u_ccm (
          .clk      (clk),
          .mf_exp_in(mf_exp),
          .mf_re_in (mf_re_in[16*path+:16]),
          .mf_im_in (mf_im_in[16*path+:16]),
          .mf_re_out(mf_re_out[16*path+:16]),
          .mf_im_out(mf_im_out[16*path+:16])
      );
    end
  endgenerate

endmodule
