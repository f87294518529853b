// Decimation checker

module pkd_dec_chk #(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(LANES+1)-1:0] fe_smp_cnt,
    input logic [LANES-1:0] fe_smp_tag,
    input logic [$clog2(LANES+1)-1:0] dec_smp_cnt,
    input logic [LANES-1:0] dec_smp_tag,
    input logic [2:0] dec_use
);

  // Input arrives in whole groups
  a_in_whole :
  assert property (@(posedge clk) disable iff (!rst_n) fe_smp_cnt == 0 || fe_smp_cnt == LANES);

  // Output count never above the lanes nor the stage width
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dec_smp_cnt <= LANES && ($past(
      dec_use
  ) == 0 || dec_smp_cnt <= ((LANES >> $past(
      dec_use
  )) > 0 ? (LANES >> $past(
      dec_use
  )) : 1)));

  // Pass-through keeps count and tags one clock later
  a_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      dec_use
  ) == 0 && $past(
      rst_n
  ) |-> dec_smp_cnt == $past(
      fe_smp_cnt
  ) && (dec_smp_cnt == 0 || dec_smp_tag == $past(
      fe_smp_tag
  )));

  // Decimated rate bound since the stage count last changed
  longint unsigned in_total;
  longint unsigned out_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_total  <= 0;
      out_total <= 0;
    end else if ($changed(dec_use)) begin
      in_total  <= 0;
      out_total <= 0;
    end else begin
      in_total  <= in_total + fe_smp_cnt;
      out_total <= out_total + dec_smp_cnt;
    end
  end

  // Inputs still inside the pipeline at a change leave afterwards, so allow one latency of them
  a_rate :
  assert property (@(posedge clk) disable iff (!rst_n) dec_use == $past(
      dec_use
  ) |-> (out_total << dec_use) <= in_total + (LANES << dec_use) + LANES * (5 * dec_use + 2));

endmodule

bind pkd_dec pkd_dec_chk #(
    .LANES(LANES)
) u_pkd_dec_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fe_smp_cnt (fe_smp_cnt),
    .fe_smp_tag (fe_smp_tag),
    .dec_smp_cnt(dec_smp_cnt),
    .dec_smp_tag(dec_smp_tag),
    .dec_use    (dec_use)
);
