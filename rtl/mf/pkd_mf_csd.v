// Shift-and-add product by one twiddle magnitude

module pkd_mf_csd #(
    parameter integer MAG = 4
) (
    input  wire [16:0] mf_x_in,
    output wire [32:0] mf_hi_out,
    output wire [32:0] mf_lo_out
);

  localparam integer PROD_W = 33;

  // The zero magnitude ignores its input
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PROD_W-1:0] w = {{(PROD_W - 17) {mf_x_in[16]}}, mf_x_in};
  // verilator lint_on UNUSEDSIGNAL

  // Split the signed digits of round(16384 cos(pi MAG / 16)) into two partial sums
  generate
    case (MAG)
      0: begin : g_one
        assign mf_hi_out = w <<< 14;
        assign mf_lo_out = {PROD_W{1'b0}};
      end
      1: begin : g_16069
        assign mf_hi_out = (w <<< 14) - (w <<< 8) - (w <<< 6) + (w <<< 2);
        assign mf_lo_out = w;
      end
      2: begin : g_15137
        assign mf_hi_out = (w <<< 14) - (w <<< 10) - (w <<< 8) + (w <<< 5);
        assign mf_lo_out = w;
      end
      3: begin : g_13623
        assign mf_hi_out = (w <<< 14) - (w <<< 12) + (w <<< 10) + (w <<< 8);
        assign mf_lo_out = (w <<< 6) - (w <<< 3) - w;
      end
      4: begin : g_11585
        assign mf_hi_out = (w <<< 14) - (w <<< 12) - (w <<< 10) + (w <<< 8);
        assign mf_lo_out = (w <<< 6) + w;
      end
      5: begin : g_9102
        assign mf_hi_out = (w <<< 13) + (w <<< 10) - (w <<< 7) + (w <<< 4);
        assign mf_lo_out = -(w <<< 1);
      end
      6: begin : g_6270
        assign mf_hi_out = (w <<< 13) - (w <<< 11) + (w <<< 7) - (w <<< 1);
        assign mf_lo_out = {PROD_W{1'b0}};
      end
      7: begin : g_3196
        assign mf_hi_out = (w <<< 12) - (w <<< 10) + (w <<< 7) - (w <<< 2);
        assign mf_lo_out = {PROD_W{1'b0}};
      end
      default:
      begin : g_zero
        assign mf_hi_out = {PROD_W{1'b0}};
        assign mf_lo_out = {PROD_W{1'b0}};
      end
    endcase
  endgenerate

endmodule
