// Quarter-turn twiddle across all paths

module pkd_mf_rot4 #(
    parameter integer PATHS = 8,
    parameter integer POS_W = 5,
    parameter integer BIT_A = 7,
    parameter integer BIT_B = 6
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [   POS_W-1:0] mf_pos_in,
    input  wire [PATHS*16-1:0] mf_re_in,
    input  wire [PATHS*16-1:0] mf_im_in,
    output reg  [   POS_W-1:0] mf_pos_out,
    output reg  [PATHS*16-1:0] mf_re_out,
    output reg  [PATHS*16-1:0] mf_im_out
);

  localparam integer PATH_W = $clog2(PATHS);
  localparam integer INDEX_W = 8;

  // Negate with saturation of the one unrepresentable value
  function automatic [15:0] negate;
    input [15:0] value;
    begin
      if (value == 16'h8000) begin
        negate = 16'h7fff;
      end else begin
        negate = ~value + 16'd1;
      end
    end
  endfunction

  // Track the position of the output word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_pos_out <= {POS_W{1'b0}};
    end else begin
      mf_pos_out <= mf_pos_in;
    end
  end

  genvar path;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      localparam [PATH_W-1:0] PATH_ID = path;
      wire [INDEX_W-1:0] mf_index = {mf_pos_in, PATH_ID};
      wire               mf_turn = mf_index[BIT_A] & mf_index[BIT_B];

      // Multiply by -j where both index bits are set
      always @(posedge clk) begin
        if (mf_turn) begin
          mf_re_out[16*path+:16] <= mf_im_in[16*path+:16];
          mf_im_out[16*path+:16] <= negate(mf_re_in[16*path+:16]);
        end else begin
          mf_re_out[16*path+:16] <= mf_re_in[16*path+:16];
          mf_im_out[16*path+:16] <= mf_im_in[16*path+:16];
        end
      end
    end
  endgenerate

endmodule
