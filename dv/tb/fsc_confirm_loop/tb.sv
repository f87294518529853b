// Carrier loop in the confirm state

module tb_fsc_confirm_loop;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

  // Log every frequency pull-in step
  int fll_fd;

  initial begin
    fll_fd = $fopen("fll.txt", "w");
    if (fll_fd == 0) begin
      $display("TEST FAILED: cannot open fll.txt");
      $fatal(1, "no fll.txt");
    end
  end

  always @(posedge u_harness.clk) begin
    if (u_harness.rst_n && u_harness.u_dut.u_car.fsc_car_fll_v_u1) begin
      $fwrite(fll_fd, "%0d %0d\n", u_harness.cycle,
              $signed(u_harness.u_dut.u_car.fsc_car_dfll_u1));
      $fflush(fll_fd);
    end
  end

endmodule
