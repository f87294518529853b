// Correlator energy checker

module pkd_fsc_corr_chk #(
    parameter integer SYM   = 2,
    parameter integer HIST  = 128,
    parameter integer E_W   = 12,
    parameter integer SUM_W = 19
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          7:0] fsc_corr_len_r,
    input logic [ HIST*E_W-1:0] fsc_corr_eh,
    input logic [SYM*SUM_W-1:0] fsc_corr_es,
    input logic [      SYM-1:0] fsc_corr_warm
);

  // Sum a window of the history entry by entry
  function automatic logic [SUM_W-1:0] window_energy(input int w);
    logic [SUM_W-1:0] acc;
    acc = '0;
    for (int t = 0; t < HIST; t++) begin
      if (t >= w && t < w + int'(fsc_corr_len_r)) acc = acc + SUM_W'(fsc_corr_eh[E_W*t+:E_W]);
    end
    return acc;
  endfunction

  // A window marked whole must hold the sum of its entries. The older window of a clock is
  // checked only while it fits in the history.
  for (genvar w = 0; w < SYM; w++) begin : g_win
    logic [SUM_W-1:0] expect_energy;
    logic checked;

    always_comb begin
      expect_energy = window_energy(w);
      checked = fsc_corr_warm[w] && (int'(fsc_corr_len_r) + w <= HIST);
    end

    a_running_energy :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> fsc_corr_es[SUM_W*w+:SUM_W] == expect_energy);
  end

endmodule

bind pkd_fsc_corr pkd_fsc_corr_chk #(
    .SYM  (SYM),
    .HIST (HIST),
    .E_W  (E_W),
    .SUM_W(SUM_W)
) u_pkd_fsc_corr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fsc_corr_len_r(fsc_corr_len_r),
    .fsc_corr_eh   (fsc_corr_eh),
    .fsc_corr_es   (fsc_corr_es),
    .fsc_corr_warm (fsc_corr_warm)
);
