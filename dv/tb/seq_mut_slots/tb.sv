// Batch slot test top

module tb_seq_mut_slots;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
