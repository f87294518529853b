// Sequencer test top

module tb_seq_stall_long;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
