// Phase tracking, cycle slips, pilot SNR and the rotator

module tb_fsc_carrier;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

endmodule
