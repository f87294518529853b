// Slip, hold, lock and reset test

module tb_str_events;

  parameter integer LANES = 4;

  tb_str_harness #(.LANES(LANES)) u_harness ();

endmodule
