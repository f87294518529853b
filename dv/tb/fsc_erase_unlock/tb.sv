// Erased marks and descriptors at a loss of lock

module tb_fsc_erase_unlock;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
