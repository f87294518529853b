// Frame sync unit checker

module pkd_fsc_chk #(
    parameter integer LANES = 4,
    parameter integer CNT_W = $clog2(LANES + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   CNT_W-1:0] fsc_t2_cnt,
    input logic [LANES*16-1:0] fsc_t2_i,
    input logic [LANES*16-1:0] fsc_t2_q,
    input logic [ 2*LANES-1:0] fsc_t2_type,
    input logic [16*LANES-1:0] fsc_t2_pos,
    input logic [   LANES-1:0] fsc_t2_mid,
    input logic                fsc_lock,
    input logic                fsc_frame_safe,
    input logic                fsc_frame_start,
    input logic [         1:0] fsc_state,
    input logic [        15:0] fsc_pos_reg,
    input logic [        15:0] fsc_frame_len_r,
    input logic                fsc_acq_v,
    input logic                fsc_desc_pend,
    input logic                fsc_unlock,
    input logic [         2:0] fsc_evt_lock,
    input logic [         2:0] fsc_evt_unlock,
    input logic [         2:0] fsc_evt_cycle_slip,
    input logic [         2:0] fsc_evt_unconfirmed,
    input logic                fsc_car_uw_snap_v,
    input logic [         1:0] fsc_car_uw_seq,
    input logic                fsc_car_pil_snap_v,
    input logic                fsc_car_pil_pend
);

  // Lanes at and above the count carry zeros
  logic idle_lanes_zero;

  always_comb begin
    idle_lanes_zero = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= fsc_t2_cnt) begin
        if (fsc_t2_i[16*lane+:16] != 0 || fsc_t2_q[16*lane+:16] != 0 || fsc_t2_type[2*lane+:2] != 0
            || fsc_t2_pos[16*lane+:16] != 0 || fsc_t2_mid[lane]) begin
          idle_lanes_zero = 1'b0;
        end
      end
    end
  end

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_t2_cnt <= LANES);

  a_idle_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) idle_lanes_zero);

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_state != 2'd3);

  // Commits may land at once whenever frame sync is not locked
  a_safe_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_state != 2'd2) |-> fsc_frame_safe);

  // The flywheel position stays inside the frame while it is in use
  a_flywheel_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_state != 2'd0 && !fsc_acq_v) |-> fsc_pos_reg < fsc_frame_len_r);

  // A frame started in lock gets its descriptor before lock is given up
  a_desc_before_unlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_unlock && fsc_desc_pend) |=> fsc_frame_start);

  a_events_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_evt_lock <= 1 && fsc_evt_unlock <= 1 && fsc_evt_cycle_slip <= 1 && fsc_evt_unconfirmed <= 1);

  a_lock_unlock_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(fsc_evt_lock != 0 && fsc_evt_unlock != 0));

  // The angle CORDIC takes a unique word in three clocks, so blocks must be further apart
  a_uw_sequence_free :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_car_uw_snap_v |-> fsc_car_uw_seq == 2'd0);

  a_pilot_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_car_pil_snap_v |-> !fsc_car_pil_pend);

endmodule

bind pkd_fsc pkd_fsc_chk #(
    .LANES(LANES)
) u_pkd_fsc_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .fsc_t2_cnt         (fsc_t2_cnt),
    .fsc_t2_i           (fsc_t2_i),
    .fsc_t2_q           (fsc_t2_q),
    .fsc_t2_type        (fsc_t2_type),
    .fsc_t2_pos         (fsc_t2_pos),
    .fsc_t2_mid         (fsc_t2_mid),
    .fsc_lock           (fsc_lock),
    .fsc_frame_safe     (fsc_frame_safe),
    .fsc_frame_start    (fsc_frame_start),
    .fsc_state          (fsc_state),
    .fsc_pos_reg        (fsc_pos_reg),
    .fsc_frame_len_r    (fsc_frame_len_r),
    .fsc_acq_v          (fsc_acq_v),
    .fsc_desc_pend      (fsc_desc_pend),
    .fsc_unlock         (fsc_unlock),
    .fsc_evt_lock       (fsc_evt_lock),
    .fsc_evt_unlock     (fsc_evt_unlock),
    .fsc_evt_cycle_slip (fsc_evt_cycle_slip),
    .fsc_evt_unconfirmed(fsc_evt_unconfirmed),
    .fsc_car_uw_snap_v  (u_car.fsc_car_uw_snap_v),
    .fsc_car_uw_seq     (u_car.fsc_car_uw_seq),
    .fsc_car_pil_snap_v (u_car.fsc_car_pil_snap_v),
    .fsc_car_pil_pend   (u_car.fsc_car_pil_pend)
);
