// Fine carrier frequency before tracking

module tb_fsc_fine;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(2000000)
  ) u_harness ();

endmodule
