// Front-end dropout testbench

`timescale 1ns / 1ps

module tb_fe_dropout #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_fe_regs.vh"

  localparam integer CNT_W = (LANES < 2) ? 1 : $clog2(LANES + 1);
  localparam integer MAX_CLOCKS = 900000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = ~clk;

  // Unit ports
  logic                            adc_valid;
  logic [     PKD_ADC_W*LANES-1:0] adc_i;
  logic [     PKD_ADC_W*LANES-1:0] adc_q;
  wire  [               CNT_W-1:0] fe_smp_cnt;
  wire  [     PKD_SMP_W*LANES-1:0] fe_smp_i;
  wire  [     PKD_SMP_W*LANES-1:0] fe_smp_q;
  wire  [               LANES-1:0] fe_smp_tag;
  logic [ 32*PKD_FE_CFG_WORDS-1:0] reg_fe_cfg;
  logic [ 32*PKD_FE_CTL_WORDS-1:0] reg_fe_ctl;
  logic [    PKD_FE_CTL_WORDS-1:0] reg_fe_ctl_wr;
  wire  [32*PKD_FE_STAT_WORDS-1:0] fe_stat;
  wire  [           PKD_EVT_W-1:0] fe_evt_clip;
  wire  [           PKD_EVT_W-1:0] fe_evt_impulse;
  wire  [           PKD_EVT_W-1:0] fe_evt_dropout;
  wire  [           PKD_EVT_W-1:0] fe_evt_relearn;

  pkd_fe #(
      .LANES(LANES)
  ) u_fe (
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
      .fe_stat       (fe_stat),
      .fe_evt_clip   (fe_evt_clip),
      .fe_evt_impulse(fe_evt_impulse),
      .fe_evt_dropout(fe_evt_dropout),
      .fe_evt_relearn(fe_evt_relearn)
  );

  logic [32*PKD_FE_CFG_WORDS-1:0] cfg_tab[1];

  // Watchdog
  initial begin
    repeat (MAX_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1, "watchdog");
  end

  initial begin
    int stim_fd;
    int dump_fd;
    int code;
    int clock;
    int dropouts;
    logic [3:0] s_rst;
    logic [3:0] s_valid;
    logic [PKD_ADC_W*LANES-1:0] s_i;
    logic [PKD_ADC_W*LANES-1:0] s_q;

    // Run at the reset configuration, which must be the one the test expects
    $readmemh("cfg.hex", cfg_tab);
    if (cfg_tab[0] !== PKD_FE_CFG_RESET) begin
      $display("TEST FAILED: reset configuration 0x%0h, expected 0x%0h", PKD_FE_CFG_RESET,
               cfg_tab[0]);
      $fatal(1, "reset configuration");
    end
    stim_fd = $fopen("stimulus.txt", "r");
    dump_fd = $fopen("dump.txt", "w");
    if (stim_fd == 0 || dump_fd == 0) begin
      $display("TEST FAILED: vector files missing");
      $fatal(1, "no vectors");
    end
    adc_valid = 1'b0;
    adc_i = '0;
    adc_q = '0;
    reg_fe_cfg = PKD_FE_CFG_RESET;
    reg_fe_ctl = '0;
    reg_fe_ctl_wr = '0;
    clock = 0;
    dropouts = 0;
    $display("dropouts at the reset configuration 0x%0h", PKD_FE_CFG_RESET);
    @(posedge clk);

    // Drive the stream and dump output tags, dropout events and the dropout status
    while (1) begin
      code = $fscanf(stim_fd, "%h %h %h %h\n", s_rst, s_valid, s_i, s_q);
      if (code != 4) break;
      rst_n <= s_rst[0];
      adc_valid <= s_valid[0];
      adc_i <= s_i;
      adc_q <= s_q;
      @(posedge clk);
      if (!rst_n || fe_smp_cnt != 0 || fe_evt_dropout != 0) begin
        $fwrite(dump_fd, "%0d %0d %0d %h %0d %h %h\n", clock, rst_n, fe_smp_cnt, fe_smp_tag,
                fe_evt_dropout, fe_stat[32*6+:32], fe_stat[32*7+:3]);
      end
      if (rst_n) dropouts += int'(fe_evt_dropout);
      if (clock % 50000 == 0) $display("clock %0d, dropout events %0d", clock, dropouts);
      clock++;
    end
    $fclose(dump_fd);
    $display("stimulus done after %0d clocks, dropout events %0d", clock, dropouts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
