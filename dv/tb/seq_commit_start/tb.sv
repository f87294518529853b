// Sequencer commit test top

module tb_seq_commit_start;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
