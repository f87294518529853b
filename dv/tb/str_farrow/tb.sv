// Bit-exact interpolator test

module tb_str_farrow;

  parameter integer LANES = 4;

  tb_str_harness #(.LANES(LANES)) u_harness ();

endmodule
