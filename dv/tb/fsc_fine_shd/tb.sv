// Answer of a backup candidate's own measurement driven into the fine stage

module tb_fsc_fine_shd;

  parameter integer LANES = 4;
  localparam integer SEGMENTS = 6;
  localparam integer ANSWER_DELAY = 8;
  localparam integer LATE_DELAY = 2;
  localparam integer RELOAD_AFTER = 2;
  localparam integer RELOAD_ANSWER = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(400000)
  ) u_harness ();

  // Read the answer of each segment: forced, ok, the ten sums, the phase, whether it waits for
  // the first pilot block of its frame, and whether a second coarse load follows a first answer
  // with the ten sums given last
  logic [SEGMENTS-1:0] seg_forced;
  logic [SEGMENTS-1:0] seg_ok;
  logic [SEGMENTS-1:0] seg_late;
  logic [SEGMENTS-1:0] seg_reload;
  logic [23:0] seg_sum[SEGMENTS][10];
  logic [23:0] seg_stale[SEGMENTS][10];
  logic [15:0] seg_phase[SEGMENTS];

  initial begin
    int fd;
    logic [31:0] word;
    fd = $fopen("shd.txt", "r");
    if (fd == 0) $fatal(1, "cannot open shd.txt");
    for (int s = 0; s < SEGMENTS; s++) begin
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short shd.txt");
      seg_forced[s] = word[0];
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short shd.txt");
      seg_ok[s] = word[0];
      for (int k = 0; k < 10; k++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short shd.txt");
        seg_sum[s][k] = word[23:0];
      end
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short shd.txt");
      seg_phase[s] = word[15:0];
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short shd.txt");
      seg_late[s] = word[0];
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short shd.txt");
      seg_reload[s] = word[0];
      for (int k = 0; k < 10; k++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short shd.txt");
        seg_stale[s][k] = word[23:0];
      end
    end
    $fclose(fd);
  end

  // Count the segments by the releases of reset
  int segment = -1;
  logic rst_seen = 1'b0;

  always @(posedge u_harness.clk) begin
    rst_seen <= u_harness.rst_n;
    if (u_harness.rst_n && !rst_seen) begin
      segment <= segment + 1;
      $display("clock %0d: segment %0d starts", u_harness.cycle, segment + 1);
    end
  end

  // Qualify the coarse load that follows a switch to a backup, and answer a fixed time after it,
  // or after the result of the next first pilot block of a frame for a late answer
  logic switch_open = 1'b0;
  logic answer_pulse = 1'b0;
  logic late_wait = 1'b0;
  int countdown = -1;
  logic forced;
  logic answer_ok;
  logic answer_late;
  logic first_block;
  logic [23:0] answer_sum[10];
  logic [15:0] answer_phase;
  logic coarse_switch;
  logic answer_reload;
  logic reload_pulse = 1'b0;
  logic reloaded = 1'b0;
  int reload_countdown = -1;
  logic [15:0] held_coarse = 16'd0;
  int log_fd;

  initial log_fd = $fopen("shd_events.txt", "w");

  always_comb begin
    forced = (segment >= 0) && (segment < SEGMENTS) && seg_forced[segment];
    answer_ok = (segment >= 0) && (segment < SEGMENTS) && seg_ok[segment];
    answer_late = (segment >= 0) && (segment < SEGMENTS) && seg_late[segment];
    answer_reload = (segment >= 0) && (segment < SEGMENTS) && seg_reload[segment];
    first_block = u_harness.u_dut.u_car.u_fine.fsc_fine_pil_res
        && u_harness.u_dut.u_car.u_fine.fsc_fine_first;
    for (int k = 0; k < 10; k++) begin
      answer_sum[k] = (segment < 0 || segment >= SEGMENTS) ? 24'd0
          : ((answer_reload && !reloaded) ? seg_stale[segment][k] : seg_sum[segment][k]);
    end
    answer_phase = (segment >= 0 && segment < SEGMENTS) ? seg_phase[segment] : 16'd0;
    coarse_switch = forced && (switch_open || reload_pulse);
  end

  always @(posedge u_harness.clk) begin
    answer_pulse <= 1'b0;
    reload_pulse <= 1'b0;
    if (!u_harness.rst_n) begin
      switch_open <= 1'b0;
      late_wait <= 1'b0;
      countdown <= -1;
      reloaded <= 1'b0;
      reload_countdown <= -1;
    end else begin
      if (u_harness.u_dut.fsc_car_coarse_valid) begin
        held_coarse <= u_harness.u_dut.fsc_corr_ang;
      end
      if (u_harness.u_dut.u_car.fsc_car_shd_issue) begin
        $fwrite(log_fd, "%0d shd_issue 1\n", u_harness.cycle);
      end
      if (u_harness.u_dut.u_car.fsc_car_ang_v && u_harness.u_dut.u_car.fsc_car_ang_shd) begin
        $fwrite(log_fd, "%0d shd_result %0d\n", u_harness.cycle,
                u_harness.u_dut.u_car.u_fine.fsc_fine_shd_v);
      end
      if (reload_countdown > 0) begin
        reload_countdown <= reload_countdown - 1;
      end else if (reload_countdown == 0) begin
        reload_pulse <= 1'b1;
        reloaded <= 1'b1;
        reload_countdown <= -1;
        countdown <= RELOAD_ANSWER;
        $fwrite(log_fd, "%0d reload 1\n", u_harness.cycle + 1);
        $display("clock %0d: coarse load of a switch forced on the carrier loop",
                 u_harness.cycle + 1);
      end
      if (first_block) begin
        $fwrite(log_fd, "%0d first_block %0d\n", u_harness.cycle,
                u_harness.u_dut.u_car.u_fine.fsc_fine_desc);
      end
      if (u_harness.u_dut.fsc_swap_req) begin
        switch_open <= 1'b1;
      end else if (u_harness.u_dut.fsc_car_coarse_valid) begin
        switch_open <= 1'b0;
      end
      if (u_harness.u_dut.fsc_car_coarse_valid) begin
        $fwrite(log_fd, "%0d coarse %0d\n", u_harness.cycle, coarse_switch);
      end
      if (u_harness.u_dut.fsc_car_coarse_valid && coarse_switch && answer_late) begin
        late_wait <= 1'b1;
      end else if (u_harness.u_dut.fsc_car_coarse_valid && coarse_switch) begin
        countdown <= ANSWER_DELAY;
      end else if (late_wait && first_block) begin
        late_wait <= 1'b0;
        countdown <= LATE_DELAY;
      end else if (countdown > 0) begin
        countdown <= countdown - 1;
      end else if (countdown == 0) begin
        answer_pulse <= 1'b1;
        countdown <= -1;
        if (answer_reload && !reloaded) begin
          reload_countdown <= RELOAD_AFTER;
        end
        $fwrite(log_fd, "%0d answer %0d\n", u_harness.cycle + 1, answer_ok);
        $display("clock %0d: answer of the backup's measurement, ok %0d", u_harness.cycle + 1,
                 answer_ok);
      end
    end
  end

  final $fclose(log_fd);

  // Copy the unit's coarse load into local nets
  // Under line coverage the simulator no longer follows a force expression that reads other
  // hierarchies, so the forces below read local nets only.
  logic unit_coarse_valid;
  logic [15:0] unit_coarse;
  logic forced_coarse_valid;
  logic [15:0] forced_coarse;

  assign unit_coarse_valid = u_harness.u_dut.fsc_car_coarse_valid;
  assign unit_coarse = u_harness.u_dut.fsc_corr_ang;
  assign forced_coarse_valid = unit_coarse_valid || reload_pulse;
  assign forced_coarse = reload_pulse ? held_coarse : unit_coarse;

  // Force the ports of the carrier loop over the unit's own backup measurement
  initial begin
    force u_harness.u_dut.u_car.fsc_car_coarse_valid = forced_coarse_valid;
    force u_harness.u_dut.u_car.fsc_car_coarse = forced_coarse;
    force u_harness.u_dut.u_car.fsc_car_coarse_switch = coarse_switch;
    force u_harness.u_dut.u_car.fsc_car_shd_valid = answer_pulse;
    force u_harness.u_dut.u_car.fsc_car_shd_ok = answer_ok;
    force u_harness.u_dut.u_car.fsc_car_shd_uw_i = answer_sum[0];
    force u_harness.u_dut.u_car.fsc_car_shd_uw_q = answer_sum[1];
    force u_harness.u_dut.u_car.fsc_car_shd_h1_i = answer_sum[2];
    force u_harness.u_dut.u_car.fsc_car_shd_h1_q = answer_sum[3];
    force u_harness.u_dut.u_car.fsc_car_shd_h2_i = answer_sum[4];
    force u_harness.u_dut.u_car.fsc_car_shd_h2_q = answer_sum[5];
    force u_harness.u_dut.u_car.fsc_car_shd_hdr_i = answer_sum[6];
    force u_harness.u_dut.u_car.fsc_car_shd_hdr_q = answer_sum[7];
    force u_harness.u_dut.u_car.fsc_car_shd_plus_i = answer_sum[8];
    force u_harness.u_dut.u_car.fsc_car_shd_plus_q = answer_sum[9];
    force u_harness.u_dut.u_car.fsc_car_shd_phase = answer_phase;
  end

endmodule
