// Backup measurement around switches to backup candidates

module tb_fsc_shadow;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

  // Log the switches, coarse loads, measurement targets and answers
  int fd;

  initial fd = $fopen("shadow.txt", "w");

  always @(posedge u_harness.clk) begin
    if (u_harness.rst_n) begin
      if (u_harness.u_dut.fsc_acq_v) begin
        $fwrite(fd, "%0d rebase %0d %0d\n", u_harness.cycle, u_harness.u_dut.fsc_swap_req,
                u_harness.u_dut.fsc_acq_abs);
      end
      if (u_harness.u_dut.fsc_head_req) begin
        $fwrite(fd, "%0d head_req %0d\n", u_harness.cycle, u_harness.u_dut.fsc_head_req_abs);
      end
      if (u_harness.u_dut.fsc_car_coarse_valid) begin
        $fwrite(fd, "%0d load %0d %0d\n", u_harness.cycle, u_harness.u_dut.fsc_car_coarse_switch,
                $signed(u_harness.u_dut.fsc_corr_ang));
      end
      if (u_harness.u_dut.u_shd.fsc_shd_arm) begin
        $fwrite(fd, "%0d arm %0d %0d %0d\n", u_harness.cycle, u_harness.u_dut.fsc_head_abs,
                $signed(u_harness.u_dut.u_shd.fsc_shd_trk_ang), u_harness.u_dut.fsc_freq_en_r);
      end
      if (u_harness.u_dut.u_shd.fsc_shd_drop) begin
        $fwrite(fd, "%0d drop %0d %0d\n", u_harness.cycle, u_harness.u_dut.u_shd.fsc_shd_abs_t,
                u_harness.u_dut.u_shd.fsc_shd_st);
      end
      if (u_harness.u_dut.fsc_shd_valid) begin
        $fwrite(fd, "%0d answer %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                u_harness.cycle, u_harness.u_dut.fsc_shd_ok, $signed(u_harness.u_dut.fsc_shd_uw_i),
                $signed(u_harness.u_dut.fsc_shd_uw_q), $signed(u_harness.u_dut.fsc_shd_h1_i),
                $signed(u_harness.u_dut.fsc_shd_h1_q), $signed(u_harness.u_dut.fsc_shd_h2_i),
                $signed(u_harness.u_dut.fsc_shd_h2_q), $signed(u_harness.u_dut.fsc_shd_hdr_i),
                $signed(u_harness.u_dut.fsc_shd_hdr_q), u_harness.u_dut.fsc_shd_phase,
                $signed(u_harness.u_dut.fsc_shd_plus_i), $signed(u_harness.u_dut.fsc_shd_plus_q));
      end
    end
  end

  final $fclose(fd);

endmodule
