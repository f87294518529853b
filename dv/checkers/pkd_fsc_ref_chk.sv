// Frame unit loop hold checker

module pkd_fsc_ref_chk (
    input logic clk,
    input logic rst_n,
    input logic fsc_ref_lock,
    input logic fsc_ref_hold,
    input logic [7:0] fsc_ref_grp,
    input logic fsc_ref_ok_s1,
    input logic fsc_ref_rate_ok,
    input logic fsc_ref_settling,
    input logic [2:0] fsc_ref_crossings,
    input logic [15:0] fsc_ref_fe_grp
);

  // Clocks since reset, while the decision pipeline fills
  int unsigned clocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clocks <= 0;
    end else if (clocks != 32'hFFFF_FFFF) begin
      clocks <= clocks + 1;
    end
  end

  // A decision is held only in lock, at most two clocks after the lock was seen
  a_hold_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clocks > 2) && fsc_ref_hold |-> $past(fsc_ref_lock) || $past(fsc_ref_lock, 2));

  // Decisions use a measured rate only
  a_rate_before_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_ref_ok_s1 |-> $past(fsc_ref_rate_ok) && ($past(fsc_ref_crossings) >= 3'd5));

  // The decided group moves by at most one group a clock, and sits 16 ahead of the count
  a_group_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clocks > 8) |-> (8'(fsc_ref_grp - $past(fsc_ref_grp)) <= 8'd1));

  a_group_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clocks > 8) |-> fsc_ref_grp == 8'($past(fsc_ref_fe_grp, 5) + 16'd16));

  // While the layout settles, the decision repeats, or ends with the lock
  a_settle_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clocks > 1) && $past(fsc_ref_settling) |-> (fsc_ref_hold == $past(fsc_ref_hold)) ||
      !fsc_ref_hold);

  c_settle_hold :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_ref_settling && fsc_ref_hold);

endmodule

bind pkd_fsc_ref pkd_fsc_ref_chk u_pkd_fsc_ref_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fsc_ref_lock     (fsc_ref_lock),
    .fsc_ref_hold     (fsc_ref_hold),
    .fsc_ref_grp      (fsc_ref_grp),
    .fsc_ref_ok_s1    (fsc_ref_ok_s1),
    .fsc_ref_rate_ok  (fsc_ref_rate_ok),
    .fsc_ref_settling (fsc_ref_settling),
    .fsc_ref_crossings(fsc_ref_crossings),
    .fsc_ref_fe_grp   (fsc_ref_fe_grp)
);
