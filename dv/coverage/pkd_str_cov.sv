// Timing recovery cover points

module pkd_str_cov (
    input logic clk,
    input logic rst_n,
    input logic str_lock
);

  logic lock_d;
  logic lost;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_d <= 1'b0;
      lost   <= 1'b0;
    end else begin
      lock_d <= str_lock;
      if (lock_d && !str_lock) lost <= 1'b1;
    end
  end

  c_str_lock :
  cover property (@(posedge clk) disable iff (!rst_n) str_lock && !lock_d);

  c_str_loss :
  cover property (@(posedge clk) disable iff (!rst_n) !str_lock && lock_d);

  c_str_relock :
  cover property (@(posedge clk) disable iff (!rst_n) lost && str_lock && !lock_d);

endmodule

bind pkd_str pkd_str_cov u_pkd_str_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .str_lock(str_lock)
);
