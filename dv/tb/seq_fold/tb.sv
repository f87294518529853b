// Sequencer record queue fold test top

module tb_seq_fold;

  parameter integer LANES = 4;

  // Short record queues, so stored windows that differ by their tags fill them
  localparam integer REC_DEPTH = 64;

  tb_seq_harness #(
      .LANES    (LANES),
      .REC_DEPTH(REC_DEPTH)
  ) u_harness ();

endmodule
