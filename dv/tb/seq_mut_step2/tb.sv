// Step 2 batch test top

module tb_seq_mut_step2;

  parameter integer LANES = 4;

  tb_seq_harness #(.LANES(LANES)) u_harness ();

endmodule
