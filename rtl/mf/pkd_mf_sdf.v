// Delay-feedback butterfly, one path

module pkd_mf_sdf #(
    parameter integer DELAY    = 16,
    parameter integer SHIFT    = 1,
    parameter integer EXT_LINE = 0
) (
    input  wire        clk,
    input  wire        mf_half_in,
    input  wire [15:0] mf_re_in,
    input  wire [15:0] mf_im_in,
    output reg  [31:0] mf_line_wr,
    // The outside line is read only when EXT_LINE is set
    // verilator lint_off UNUSEDSIGNAL
    input  wire [31:0] mf_line_rd,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [15:0] mf_re_out,
    output reg  [15:0] mf_im_out
);

  localparam integer WORD_W = 32;

  wire [WORD_W-1:0] mf_line_out;
  wire [      15:0] mf_dl_re;
  wire [      15:0] mf_dl_im;
  reg  [      15:0] mf_sum_re;
  reg  [      15:0] mf_sum_im;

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

  assign mf_dl_re = mf_line_out[15:0];
  assign mf_dl_im = mf_line_out[31:16];

  // Pair the delayed word with the new one in the second half
  always @(*) begin
    if (mf_half_in) begin
      mf_sum_re = fold($signed({mf_dl_re[15], mf_dl_re}) + $signed({mf_re_in[15], mf_re_in}));
      mf_sum_im = fold($signed({mf_dl_im[15], mf_dl_im}) + $signed({mf_im_in[15], mf_im_in}));
      mf_line_wr = {
        fold($signed({mf_dl_im[15], mf_dl_im}) - $signed({mf_im_in[15], mf_im_in})),
        fold($signed({mf_dl_re[15], mf_dl_re}) - $signed({mf_re_in[15], mf_re_in}))
      };
    end else begin
      mf_sum_re  = mf_dl_re;
      mf_sum_im  = mf_dl_im;
      mf_line_wr = {mf_im_in, mf_re_in};
    end
  end

  always @(posedge clk) begin
    mf_re_out <= mf_sum_re;
    mf_im_out <= mf_sum_im;
  end

  // Shift the feedback line, or use the line outside
  generate
    if (EXT_LINE != 0) begin : g_ext
      assign mf_line_out = mf_line_rd;
    end else begin : g_flop
      reg     [WORD_W-1:0] mf_line[0:DELAY-1];
      integer              idx;

      always @(posedge clk) begin
        mf_line[0] <= mf_line_wr;
        for (idx = 1; idx < DELAY; idx = idx + 1) begin
          mf_line[idx] <= mf_line[idx-1];
        end
      end

      assign mf_line_out = mf_line[DELAY-1];
    end
  endgenerate

endmodule
