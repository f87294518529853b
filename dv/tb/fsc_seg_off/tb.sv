// Segment check turned off by the pilot layout

module tb_fsc_seg_off;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(600000)
  ) u_harness ();

endmodule
