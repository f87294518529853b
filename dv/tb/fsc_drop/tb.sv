// Frame drops when the descriptor table is full

module tb_fsc_drop;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(400000)
  ) u_harness ();

endmodule
