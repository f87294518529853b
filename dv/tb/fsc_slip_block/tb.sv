// Timing slips at block ends

module tb_fsc_slip_block;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

  // Log every block snapshot of the carrier loop, and the pilot flags of the SNR estimate for
  // every on-time item at the tap
  int blk_fd;
  int tap_fd;

  initial begin
    blk_fd = $fopen("blocks.txt", "w");
    tap_fd = $fopen("tap.txt", "w");
  end

  always @(posedge u_harness.clk) begin
    if (u_harness.rst_n) begin
      if (u_harness.u_dut.u_car.fsc_car_uw_snap_v) begin
        $fwrite(blk_fd, "%0d uw %0d %0d %0d %0d %0d %0d %0d\n", u_harness.cycle,
                u_harness.u_dut.u_car.fsc_car_uw_desc, u_harness.u_dut.u_car.fsc_car_su_i,
                u_harness.u_dut.u_car.fsc_car_su_q, u_harness.u_dut.u_car.fsc_car_s1_i,
                u_harness.u_dut.u_car.fsc_car_s1_q, u_harness.u_dut.u_car.fsc_car_s2_i,
                u_harness.u_dut.u_car.fsc_car_s2_q);
      end
      if (u_harness.u_dut.u_car.fsc_car_hdr_snap_v) begin
        $fwrite(blk_fd, "%0d header %0d", u_harness.cycle,
                u_harness.u_dut.u_desc.fsc_hdr_frame[3:0]);
        for (int b = 0; b < 4; b++) begin
          logic signed [23:0] hi;
          logic signed [23:0] hq;
          hi = u_harness.u_dut.u_car.fsc_car_sh_i[24*b+:24];
          hq = u_harness.u_dut.u_car.fsc_car_sh_q[24*b+:24];
          $fwrite(blk_fd, " %0d %0d", hi, hq);
        end
        $fwrite(blk_fd, "\n");
      end
      if (u_harness.u_dut.u_car.fsc_car_pil_snap_v) begin
        $fwrite(blk_fd, "%0d pilot %0d %0d %0d\n", u_harness.cycle,
                u_harness.u_dut.u_car.fsc_car_pil_desc, u_harness.u_dut.u_car.fsc_car_sp_i,
                u_harness.u_dut.u_car.fsc_car_sp_q);
      end
      for (int l = 0; l < LANES; l++) begin
        if (l < u_harness.u_dut.fsc_cnt_t && !u_harness.u_dut.fsc_mid_t[l]) begin
          $fwrite(tap_fd, "%0d %0d %0d\n", u_harness.cycle, u_harness.u_dut.u_snr.fsc_snr_pil_c[l],
                  u_harness.u_dut.u_snr.fsc_snr_brk_c[l]);
        end
      end
    end
  end

  final begin
    $fclose(blk_fd);
    $fclose(tap_fd);
  end

endmodule
