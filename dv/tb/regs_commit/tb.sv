// Register commit testbench, the script runner of the register-map test

`timescale 1ns / 1ps

module tb_regs_commit #(
    parameter integer LANES = 4
);

  tb_regs_basic #(.LANES(LANES)) u_bench ();

endmodule
