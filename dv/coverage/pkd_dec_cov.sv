// Decimation cover points

module pkd_dec_cov #(
    parameter int CNT_W = 3,
    parameter int CFG_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [CNT_W-1:0] fe_smp_cnt,
    input logic [CFG_W-1:0] reg_dec_cfg
);

  `include "pkd_dec_regs.vh"

  // Stage count seen with samples flowing
  covergroup cg_dec_stages with function sample (int stage_count);
    stages: coverpoint stage_count {bins stages[] = {[0 : PKD_DEC_STAGE_N]};}
  endgroup
  cg_dec_stages stages_cg = new;

  always_ff @(posedge clk) begin
    if (rst_n && fe_smp_cnt != 0) stages_cg.sample(reg_dec_cfg[PKD_DEC_STAGES_LSB+:PKD_DEC_STAGES_W]);
  end

endmodule

bind pkd_dec pkd_dec_cov #(
    .CNT_W(CNT_W),
    .CFG_W(32 * PKD_DEC_CFG_WORDS)
) u_pkd_dec_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .fe_smp_cnt (fe_smp_cnt),
    .reg_dec_cfg(reg_dec_cfg)
);
