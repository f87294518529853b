// Frames the sequencer does not take

module tb_fsc_untaken;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(400000)
  ) u_harness ();

endmodule
