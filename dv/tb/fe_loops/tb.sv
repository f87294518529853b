// Front-end loop testbench

`timescale 1ns / 1ps

module tb_fe_loops #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_fe_regs.vh"

  localparam integer CNT_W = (LANES < 2) ? 1 : $clog2(LANES + 1);
  localparam integer MAX_CLOCKS = 200000;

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
    int events[3];
    logic [3:0] s_rst;
    logic [3:0] s_valid;
    logic [PKD_ADC_W*LANES-1:0] s_i;
    logic [PKD_ADC_W*LANES-1:0] s_q;

    $readmemh("cfg.hex", cfg_tab);
    stim_fd = $fopen("stimulus.txt", "r");
    dump_fd = $fopen("dump.txt", "w");
    if (stim_fd == 0 || dump_fd == 0) begin
      $display("TEST FAILED: vector files missing");
      $fatal(1, "no vectors");
    end
    adc_valid = 1'b0;
    adc_i = '0;
    adc_q = '0;
    reg_fe_cfg = cfg_tab[0];
    reg_fe_ctl = '0;
    reg_fe_ctl_wr = '0;
    clock = 0;
    events = '{0, 0, 0};
    $display("loops free, config 0x%0h", cfg_tab[0]);
    @(posedge clk);

    // Drive the stream and dump outputs and loop states every clock
    while (1) begin
      code = $fscanf(stim_fd, "%h %h %h %h\n", s_rst, s_valid, s_i, s_q);
      if (code != 4) break;
      rst_n <= s_rst[0];
      adc_valid <= s_valid[0];
      adc_i <= s_i;
      adc_q <= s_q;
      @(posedge clk);
      $fwrite(dump_fd, "%0d %0d %0d %h %h %h", clock, rst_n, fe_smp_cnt, fe_smp_tag, fe_smp_i,
              fe_smp_q);
      for (int word = 0; word < 8; word++) $fwrite(dump_fd, " %h", fe_stat[32*word+:32]);
      $fwrite(dump_fd, "\n");
      if (rst_n) begin
        events[0] += int'(fe_evt_clip);
        events[1] += int'(fe_evt_impulse);
        events[2] += int'(fe_evt_dropout);
      end
      if (clock % 4000 == 0) $display("clock %0d", clock);
      if (!rst_n && fe_smp_cnt != 0) begin
        $display("TEST FAILED: output count %0d during reset", fe_smp_cnt);
        $fatal(1, "reset");
      end
      clock++;
    end
    $fclose(dump_fd);
    $display("events: clip %0d, impulse %0d, dropout %0d", events[0], events[1], events[2]);

    // Check the states after the reset under traffic
    if (fe_stat[0+:32] !== 32'd0 || fe_stat[32+:32] !== 32'd0 ||
        fe_stat[64+:32] !== PKD_FE_IQ_GAIN_RESET || fe_stat[96+:32] !== 32'd0 ||
        fe_stat[128+:32] !== PKD_FE_AGC_GAIN_RESET || fe_stat[160+:32] !== PKD_FE_AGC_PWR_RESET) begin
      $display("TEST FAILED: loop states after reset 0x%0h", fe_stat[191:0]);
      $fatal(1, "reset states");
    end
    if (events[0] == 0 || events[1] == 0 || events[2] == 0) begin
      $display("TEST FAILED: a detector never fired");
      $fatal(1, "events");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
