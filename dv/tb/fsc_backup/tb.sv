// Backup candidates while a false unique-word candidate is confirmed

module tb_fsc_backup;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
