// Input capture forced on in the schedule bench

module tb_cap_on;

  // Turn input capture on from the start, so its store reads run beside every tile fetch
  initial begin
    force tb_seq_sched.u_harness.dut.spad_cap_in_on = 1'b1;
    $display("[cap] input capture forced on in the sequencer");
  end

  // Count the store words that capture read
  int words = 0;
  always @(posedge tb_seq_sched.u_harness.dut.clk) begin
    if (tb_seq_sched.u_harness.dut.seq_cap_valid) words <= words + 1;
  end

  // A bench in which capture never read the store proves nothing about the schedule
  final begin
    $display("[cap] %0d window-store words read by capture", words);
    if (words == 0) $display("TEST FAILED: capture read no window-store word");
  end

endmodule

bind tb_seq_sched tb_cap_on u_cap_on ();
