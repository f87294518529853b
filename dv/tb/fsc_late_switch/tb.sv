// Late switch to a backup candidate

module tb_fsc_late_switch;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

  // Log the coarse loads, the answers of the backup measurement and the answers taken
  int fd;

  initial fd = $fopen("late.txt", "w");

  always @(posedge u_harness.clk) begin
    if (u_harness.rst_n) begin
      if (u_harness.u_dut.fsc_car_coarse_valid) begin
        $fwrite(fd, "%0d load %0d %0d\n", u_harness.cycle, u_harness.u_dut.fsc_car_coarse_switch,
                $signed(u_harness.u_dut.fsc_corr_ang));
      end
      if (u_harness.u_dut.fsc_shd_valid) begin
        $fwrite(fd, "%0d answer %0d\n", u_harness.cycle, u_harness.u_dut.fsc_shd_ok);
      end
      if (u_harness.u_dut.u_car.fsc_car_shd_take) begin
        $fwrite(fd, "%0d take %0d\n", u_harness.cycle, u_harness.u_dut.u_car.fsc_car_tap_desc);
      end
    end
  end

  final $fclose(fd);

endmodule
