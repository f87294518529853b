// Carrier events between pilot blocks under lock

module tb_fsc_seg_check;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(600000)
  ) u_harness ();

endmodule
