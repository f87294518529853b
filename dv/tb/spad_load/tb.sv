// Loader load test

module tb_spad_load;

  parameter integer LANES = 4;

  spad_harness #(
      .LANES(LANES),
      .MODE (0)
  ) u_harness ();

endmodule
