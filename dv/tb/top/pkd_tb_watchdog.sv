// Cycle watchdog

module pkd_tb_watchdog (
    input logic clk
);

  longint limit = 1000000;
  longint cycles = 0;
  string  phase = "start";

  // Give a phase a name and a budget of clocks
  task automatic arm(input string name, input longint budget);
    phase  = name;
    cycles = 0;
    limit  = budget;
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= limit) begin
      $display("TEST FAILED: watchdog, phase '%s' ran past %0d clocks", phase, limit);
      $fatal(1, "watchdog");
    end
  end

endmodule
