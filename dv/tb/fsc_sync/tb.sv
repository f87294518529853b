// Acquisition, lock rules, header and descriptors, slips, erasures and reset

module tb_fsc_sync;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
