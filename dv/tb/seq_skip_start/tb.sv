// Sequencer frame start test top

module tb_seq_skip_start;

  parameter integer LANES = 4;

  // Short record queues, so an output stall drops frames whole after a few frames
  localparam integer REC_DEPTH = 64;

  tb_seq_harness #(
      .LANES    (LANES),
      .REC_DEPTH(REC_DEPTH)
  ) u_harness ();

endmodule
