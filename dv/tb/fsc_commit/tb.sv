// FRAME commits while frame sync confirms a candidate

module tb_fsc_commit;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
