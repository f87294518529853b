// UW_LEN changed by a FRAME commit in lock

module tb_fsc_uwlen;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
