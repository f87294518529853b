// Batch queue test top

module tb_seq_mut_batq;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
