// Frame sync status from random initial state

module tb_fsc_reset_state;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
