// Sequencer test top

module tb_seq_tent_idle;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
