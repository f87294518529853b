// Loss of frame lock at an input-idle rise

module tb_fsc_idle;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
