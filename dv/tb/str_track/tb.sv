// Acquisition and tracking test

module tb_str_track;

  parameter integer LANES = 4;

  tb_str_harness #(.LANES(LANES)) u_harness ();

endmodule
