// Loss of frame lock at a fall of timing lock

module tb_fsc_str_fall;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
