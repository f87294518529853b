// Lock detector test over roll-offs with frame symbol runs and on noise alone

module tb_str_lock;

  parameter integer LANES = 4;

  tb_str_harness #(.LANES(LANES)) u_harness ();

endmodule
