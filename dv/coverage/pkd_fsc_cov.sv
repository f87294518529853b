// Frame sync cover points

module pkd_fsc_cov #(
    parameter integer SEG_N = 16,
    parameter integer SEG_W = 41,
    parameter integer SEG_BAD = 39,
    parameter integer SEG_WAIT = 40
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] fsc_evt_lock,
    input logic [2:0] fsc_evt_unlock,
    input logic [2:0] fsc_evt_unconfirmed,
    input logic [SEG_N*SEG_W-1:0] fsc_seg_tab
);

  // Segments of a frame in lock marked for erasure while later bounds are still to come
  logic seg_bad_waiting;
  always_comb begin
    seg_bad_waiting = 1'b0;
    for (int e = 0; e < SEG_N; e++) begin
      if (fsc_seg_tab[SEG_W*e+SEG_WAIT] && fsc_seg_tab[SEG_W*e+SEG_BAD]) seg_bad_waiting = 1'b1;
    end
  end

  logic lost;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost <= 1'b0;
    else if (fsc_evt_unlock != 0) lost <= 1'b1;
  end

  c_fsc_lock :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_evt_lock != 0);

  c_fsc_loss :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_evt_unlock != 0);

  c_fsc_relock :
  cover property (@(posedge clk) disable iff (!rst_n) lost && fsc_evt_lock != 0);

  // Unique word found in noise and never confirmed
  c_fsc_unconfirmed :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_evt_unconfirmed != 0);

  c_fsc_seg_bad :
  cover property (@(posedge clk) disable iff (!rst_n) seg_bad_waiting);

endmodule

bind pkd_fsc pkd_fsc_cov #(
    .SEG_N   (PKD_DESC_N),
    .SEG_W   (PKD_SEG_W),
    .SEG_BAD (PKD_SEG_BAD_LSB),
    .SEG_WAIT(PKD_SEG_WAIT_LSB)
) u_pkd_fsc_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .fsc_evt_lock       (fsc_evt_lock),
    .fsc_evt_unlock     (fsc_evt_unlock),
    .fsc_evt_unconfirmed(fsc_evt_unconfirmed),
    .fsc_seg_tab        (fsc_seg_tab)
);
