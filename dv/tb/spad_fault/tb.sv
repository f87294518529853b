// Loader fault test

module tb_spad_fault;

  parameter integer LANES = 4;

  spad_harness #(
      .LANES(LANES),
      .MODE (1)
  ) u_harness ();

endmodule
