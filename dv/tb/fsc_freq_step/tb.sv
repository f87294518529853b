// Carrier frequency step under lock

module tb_fsc_freq_step;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(400000)
  ) u_harness ();

endmodule
