// Frame sync cover points

module pkd_fsc_cov (
    input logic clk,
    input logic rst_n,
    input logic [2:0] fsc_evt_lock,
    input logic [2:0] fsc_evt_unlock,
    input logic [2:0] fsc_evt_unconfirmed
);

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

endmodule

bind pkd_fsc pkd_fsc_cov u_pkd_fsc_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .fsc_evt_lock       (fsc_evt_lock),
    .fsc_evt_unlock     (fsc_evt_unlock),
    .fsc_evt_unconfirmed(fsc_evt_unconfirmed)
);
