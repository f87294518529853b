// RTL parameters of the gate-level top

module tb_gls_rtl_params;

  defparam tb_gls_reset.u_top.LANES = 1;
  defparam tb_gls_reset.u_top.ROWS = 8;
  defparam tb_gls_reset.u_top.COLS = 2;

endmodule
