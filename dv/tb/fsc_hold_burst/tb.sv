// Front-end loop hold on a burst stream, past the budget and across a FRAME commit

module tb_fsc_hold_burst;

  parameter integer LANES = 4;

  tb_fsc_harness #(
      .LANES(LANES),
      .MAX_CLOCKS(600000)
  ) u_harness ();

endmodule

// Front-end count, the decision, its group and the lock of every clock
module pkd_fsc_hold_dump (
    input logic clk,
    input logic rst_n,
    input logic [15:0] fe_ref_grp,
    input logic [7:0] fsc_ref_grp,
    input logic fsc_ref_hold,
    input logic [1:0] fsc_state,
    input logic fsc_str_lock_r,
    input logic [15:0] fsc_frame_len_r,
    input logic [15:0] fsc_period_r
);
  integer fd;
  initial fd = $fopen("hold.txt", "w");
  always @(posedge clk) begin
    if (rst_n) begin
      $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d\n", fe_ref_grp, fsc_ref_grp, fsc_ref_hold, fsc_state,
              fsc_str_lock_r, fsc_frame_len_r, fsc_period_r);
    end
  end
endmodule

bind pkd_fsc pkd_fsc_hold_dump u_hold_dump (
    .clk            (clk),
    .rst_n          (rst_n),
    .fe_ref_grp     (fe_ref_grp),
    .fsc_ref_grp    (fsc_ref_grp),
    .fsc_ref_hold   (fsc_ref_hold),
    .fsc_state      (fsc_state),
    .fsc_str_lock_r (fsc_str_lock_r),
    .fsc_frame_len_r(fsc_frame_len_r),
    .fsc_period_r   (fsc_period_r)
);
