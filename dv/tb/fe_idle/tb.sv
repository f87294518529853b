// Front-end input-idle timeout

module tb_fe_idle #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_fe_regs.vh"

  localparam int CNT_W = $clog2(LANES + 1);
  localparam int CFG_WORDS = PKD_FE_CFG_WORDS;
  localparam int CTL_WORDS = PKD_FE_CTL_WORDS;
  localparam int STAT_WORDS = PKD_FE_STAT_WORDS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic adc_valid = 1'b0;
  logic [12*LANES-1:0] adc_i = '0;
  logic [12*LANES-1:0] adc_q = '0;
  logic [CNT_W-1:0] fe_smp_cnt;
  logic [16*LANES-1:0] fe_smp_i;
  logic [16*LANES-1:0] fe_smp_q;
  logic [LANES-1:0] fe_smp_tag;
  logic [32*CFG_WORDS-1:0] reg_fe_cfg = PKD_FE_CFG_RESET;
  logic [32*CTL_WORDS-1:0] reg_fe_ctl = '0;
  logic [CTL_WORDS-1:0] reg_fe_ctl_wr = '0;
  logic fe_input_idle;
  logic [32*STAT_WORDS-1:0] fe_stat;
  logic [2:0] fe_evt_clip;
  logic [2:0] fe_evt_impulse;
  logic [2:0] fe_evt_dropout;
  logic [2:0] fe_evt_relearn;

  pkd_fe #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_valid     (adc_valid),
      .adc_i         (adc_i),
      .adc_q         (adc_q),
      .fe_smp_cnt    (fe_smp_cnt),
      .fe_smp_i      (fe_smp_i),
      .fe_smp_q      (fe_smp_q),
      .fe_smp_tag    (fe_smp_tag),
      .reg_fe_cfg    (reg_fe_cfg),
      .reg_fe_ctl    (reg_fe_ctl),
      .reg_fe_ctl_wr (reg_fe_ctl_wr),
      .reg_dec_stages('0),
      .fsc_ref_hold  (1'b0),
      .fsc_ref_grp   ('0),
      .fe_input_idle (fe_input_idle),
      .fe_stat       (fe_stat),
      .fe_evt_clip   (fe_evt_clip),
      .fe_evt_impulse(fe_evt_impulse),
      .fe_evt_dropout(fe_evt_dropout),
      .fe_evt_relearn(fe_evt_relearn)
  );

  always #5 clk = !clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  initial begin
    int fd;
    int out_fd;
    int valid;
    int timeout;
    int reset;
    int clocks;
    int rises;
    logic last;
    fd = $fopen("stim.txt", "r");
    if (fd == 0) fail("cannot open stim.txt");
    out_fd = $fopen("idle.txt", "w");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (fe_input_idle !== 1'b0) fail("fe_input_idle not low after reset");
    clocks = 0;
    rises = 0;
    last = 1'b0;

    // Drive one clock per line and record the flag after its edge
    while ($fscanf(fd, "%d %d %d", valid, timeout, reset) == 3) begin
      adc_valid = valid[0];
      adc_i = {LANES{12'($urandom)}};
      adc_q = {LANES{12'($urandom)}};
      reg_fe_cfg[PKD_FE_IDLE_TIMEOUT_LSB+:PKD_FE_IDLE_TIMEOUT_W] = timeout[7:0];
      rst_n = !reset[0];
      @(negedge clk);
      $fwrite(out_fd, "%0d\n", fe_input_idle);
      if (fe_input_idle && !last) rises++;
      last = fe_input_idle;
      clocks++;
      if (clocks % 20000 == 0) $display("%0d clocks driven, %0d idle rises", clocks, rises);
    end
    $fclose(out_fd);
    $display("%0d clocks driven, %0d idle rises", clocks, rises);
    $display("TEST PASSED");
    $finish;
  end

endmodule
