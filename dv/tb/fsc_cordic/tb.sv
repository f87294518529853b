// Carrier blocks that meet a correlator request at the shared CORDIC

module tb_fsc_cordic;

  parameter integer LANES = 4;

  tb_fsc_harness #(.LANES(LANES)) u_harness ();

  // Put a correlator request on the first clock of every block request, so each block waits a clock.
  // The forced requests carry a tag that no acquisition waits for.
  logic collide;
  logic collide_s1 = 1'b0;
  logic real_valid;
  logic [16:0] request_tag;
  int collisions = 0;

  assign real_valid = u_harness.u_dut.fsc_corr_pick_valid && (u_harness.u_dut.fsc_state == 2'd0);
  assign collide = u_harness.u_dut.u_car.fsc_car_vec_v && !collide_s1 && !real_valid;
  assign request_tag = real_valid ? {1'b0, u_harness.u_dut.fsc_corr_pick_tag}
      : {1'b0, ~u_harness.u_dut.u_sync.fsc_coarse_abs};

  always @(posedge u_harness.clk) begin
    collide_s1 <= collide;
    if (collide && u_harness.rst_n) collisions <= collisions + 1;
  end

  // Force from local nets only. Verilator with line coverage stops following a force expression
  // that reads other hierarchies, which left the tag stale and lost the coarse angle.
  initial begin
    force u_harness.u_dut.u_car.fsc_car_aux_valid = real_valid || collide;
    force u_harness.u_dut.u_car.fsc_car_aux_tag = request_tag;
  end

  final begin
    int fd;
    fd = $fopen("collide.txt", "w");
    $fwrite(fd, "%0d\n", collisions);
    $fclose(fd);
    $display("%0d block requests met a correlator request", collisions);
  end

endmodule
