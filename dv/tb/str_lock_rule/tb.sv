// Timing lock thresholds

module tb_str_lock_rule;

  parameter integer LANES = 4;

  tb_str_harness #(.LANES(LANES)) u_harness ();

  // Hold the input-idle flag low, because the shared harness leaves that port open and a random
  // initial value would force the lock low for the whole run
  initial begin
    force u_harness.u_dut.mf_input_idle = 1'b0;
  end

endmodule
