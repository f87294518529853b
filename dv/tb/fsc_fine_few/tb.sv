// Fine frequency with few pilot blocks a frame

module tb_fsc_fine_few;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(800000)
  ) u_harness ();

endmodule
