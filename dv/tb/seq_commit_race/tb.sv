// Sequencer commit race test top

module tb_seq_commit_race;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
