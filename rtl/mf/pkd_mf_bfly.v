// Radix-2 stage across all paths

module pkd_mf_bfly #(
    parameter integer PATHS = 8,
    parameter integer POS_W = 5,
    parameter integer DIST = 128,
    parameter integer SHIFT = 1,
    parameter integer EXT_LINE = 0
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [   POS_W-1:0] mf_pos_in,
    input  wire [PATHS*16-1:0] mf_re_in,
    input  wire [PATHS*16-1:0] mf_im_in,
    output wire [PATHS*32-1:0] mf_line_wr,
    input  wire [PATHS*32-1:0] mf_line_rd,
    output reg  [   POS_W-1:0] mf_pos_out,
    output wire [PATHS*16-1:0] mf_re_out,
    output wire [PATHS*16-1:0] mf_im_out
);

  localparam integer DELAY = (DIST >= PATHS) ? DIST / PATHS : 0;
  localparam integer HALF_BIT = (DELAY > 1) ? $clog2(DELAY) : 0;

  localparam [17:0] ROUND_ONE = (SHIFT != 0) ? 18'd1 : 18'd0;

  // Scale one sum or difference back to a stage word
  // A halved difference of full-scale partners (32767 - -32768 + 1) is the one case that
  // exceeds the word, so it saturates.
  function automatic [15:0] fold;
    input signed [16:0] value;
    reg signed [17:0] rounded;
    begin
      rounded = $signed({value[16], value} + ROUND_ONE);
      if (SHIFT != 0 && rounded > 18'sd65535) begin
        fold = 16'h7fff;
      end else if (SHIFT != 0) begin
        fold = rounded[16:1];
      end else if (rounded > 18'sd32767) begin
        fold = 16'h7fff;
      end else if (rounded < -18'sd32768) begin
        fold = 16'h8000;
      end else begin
        fold = rounded[15:0];
      end
    end
  endfunction

  // Track the position of the output word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_pos_out <= {POS_W{1'b0}};
    end else begin
      mf_pos_out <= mf_pos_in - DELAY[POS_W-1:0];
    end
  end

  genvar path;
  generate
    if (DELAY > 0) begin : g_sdf
      for (path = 0; path < PATHS; path = path + 1) begin : g_path
        pkd_mf_sdf #(
            .DELAY   (DELAY),
            .SHIFT   (SHIFT),
            .EXT_LINE(EXT_LINE)
        ) u_sdf (
            .clk       (clk),
            .mf_half_in(mf_pos_in[HALF_BIT]),
            .mf_re_in  (mf_re_in[16*path+:16]),
            .mf_im_in  (mf_im_in[16*path+:16]),
            .mf_line_wr(mf_line_wr[32*path+:32]),
            .mf_line_rd(mf_line_rd[32*path+:32]),
            .mf_re_out (mf_re_out[16*path+:16]),
            .mf_im_out (mf_im_out[16*path+:16])
        );
      end
    end else begin : g_spatial
      reg  [PATHS*16-1:0] mf_re_s1;
      reg  [PATHS*16-1:0] mf_im_s1;

      // A spatial stage has no line
      // verilator lint_off UNUSEDSIGNAL
      wire [PATHS*32-1:0] mf_line_idle = mf_line_rd;
      // verilator lint_on UNUSEDSIGNAL

      assign mf_line_wr = {PATHS * 32{1'b0}};
      for (path = 0; path < PATHS; path = path + 1) begin : g_path
        if ((path & DIST) == 0) begin : g_pair
          wire signed [15:0] mf_ur = mf_re_in[16*path+:16];
          wire signed [15:0] mf_ui = mf_im_in[16*path+:16];
          wire signed [15:0] mf_vr = mf_re_in[16*(path+DIST)+:16];
          wire signed [15:0] mf_vi = mf_im_in[16*(path+DIST)+:16];

          // Sum to the lower path, difference to the upper
          always @(posedge clk) begin
            mf_re_s1[16*path+:16]        <= fold({mf_ur[15], mf_ur} + {mf_vr[15], mf_vr});
            mf_im_s1[16*path+:16]        <= fold({mf_ui[15], mf_ui} + {mf_vi[15], mf_vi});
            mf_re_s1[16*(path+DIST)+:16] <= fold({mf_ur[15], mf_ur} - {mf_vr[15], mf_vr});
            mf_im_s1[16*(path+DIST)+:16] <= fold({mf_ui[15], mf_ui} - {mf_vi[15], mf_vi});
          end
        end
      end
      assign mf_re_out = mf_re_s1;
      assign mf_im_out = mf_im_s1;
    end
  endgenerate

endmodule
