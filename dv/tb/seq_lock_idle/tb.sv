// Sequencer test top

module tb_seq_lock_idle;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
