// Sequencer discard of dropped frames

module tb_fsc_seqdrop;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
