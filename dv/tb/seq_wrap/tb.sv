// Sequencer window number wrap test top

module tb_seq_wrap;

  parameter integer LANES = 4;

  // Narrowest legal window numbering, the ring slot width plus 2
  localparam integer IDX_W = (LANES > 1) ? 12 : 10;

  tb_seq_harness #(
      .LANES(LANES),
      .IDX_W(IDX_W)
  ) u_harness ();

endmodule
