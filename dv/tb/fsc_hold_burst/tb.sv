// Front-end loop hold on a burst stream, under a dense layout and across a FRAME commit

module tb_fsc_hold_burst;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(600000)
  ) u_harness ();

endmodule

// Flywheel, lock, hold and the registered layout of every clock
module pkd_fsc_hold_burst_dump (
    input logic clk,
    input logic rst_n,
    input logic [1:0] fsc_state,
    input logic fsc_str_lock_r,
    input logic [15:0] fsc_pos_reg,
    input logic fsc_ref_hold,
    input logic [15:0] fsc_frame_len_r,
    input logic [15:0] fsc_hdr_end_r,
    input logic [15:0] fsc_first_pilot_r,
    input logic [15:0] fsc_period_r,
    input logic [7:0] fsc_pilot_len_r,
    input logic [11:0] fsc_ref_lead_r,
    input logic [7:0] fsc_ref_guard_r
);
  integer fd;
  initial fd = $fopen("hold.txt", "w");
  always @(posedge clk) begin
    if (rst_n) begin
      $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", fsc_state, fsc_pos_reg,
              fsc_ref_hold, fsc_str_lock_r, fsc_frame_len_r, fsc_hdr_end_r, fsc_first_pilot_r,
              fsc_period_r, fsc_pilot_len_r, fsc_ref_lead_r, fsc_ref_guard_r);
    end
  end
endmodule

bind pkd_fsc pkd_fsc_hold_burst_dump u_hold_dump (
    .clk              (clk),
    .rst_n            (rst_n),
    .fsc_state        (fsc_state),
    .fsc_str_lock_r   (fsc_str_lock_r),
    .fsc_pos_reg      (fsc_pos_reg),
    .fsc_ref_hold     (fsc_ref_hold),
    .fsc_frame_len_r  (fsc_frame_len_r),
    .fsc_hdr_end_r    (fsc_hdr_end_r),
    .fsc_first_pilot_r(fsc_first_pilot_r),
    .fsc_period_r     (fsc_period_r),
    .fsc_pilot_len_r  (fsc_pilot_len_r),
    .fsc_ref_lead_r   (u_ref.fsc_ref_lead_r),
    .fsc_ref_guard_r  (u_ref.fsc_ref_guard_r)
);
