// Front-end loop scaling testbench

`timescale 1ns / 1ps

module tb_fe_rates #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_fe_regs.vh"
  `include "pkd_dec_regs.vh"

  localparam integer CNT_W = (LANES < 2) ? 1 : $clog2(LANES + 1);
  localparam integer MAX_CLOCKS = 1200000;
  localparam integer PHASES = 16;
  localparam integer STATE_EVERY = 8;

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
  logic [    PKD_DEC_STAGES_W-1:0] reg_dec_stages;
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
      .reg_dec_stages(reg_dec_stages),
      .fsc_ref_hold  (1'b0),
      .fsc_ref_grp   ('0),
      .fe_stat       (fe_stat),
      .fe_evt_clip   (fe_evt_clip),
      .fe_evt_impulse(fe_evt_impulse),
      .fe_evt_dropout(fe_evt_dropout),
      .fe_evt_relearn(fe_evt_relearn)
  );

  // Settings of each phase
  logic [32*PKD_FE_CFG_WORDS-1:0] cfg_tab[PHASES];
  logic [32*PKD_FE_CTL_WORDS-1:0] ctl_tab[PHASES];
  logic [7:0] stages_tab[PHASES];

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
    int phase_seen;
    int relearn_events;
    logic [3:0] s_rst;
    logic [3:0] s_valid;
    logic [3:0] s_ctl_wr;
    logic [7:0] s_phase;
    logic [PKD_ADC_W*LANES-1:0] s_i;
    logic [PKD_ADC_W*LANES-1:0] s_q;

    $readmemh("cfg.hex", cfg_tab);
    $readmemh("ctl.hex", ctl_tab);
    $readmemh("stages.hex", stages_tab);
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
    reg_dec_stages = '0;
    clock = 0;
    phase_seen = -1;
    relearn_events = 0;
    @(posedge clk);

    // Drive the stream, dump counts and events every clock and the loop states every few
    while (1) begin
      code = $fscanf(stim_fd, "%h %h %h %h %h %h\n", s_rst, s_valid, s_ctl_wr, s_phase, s_i, s_q);
      if (code != 6) break;
      if (int'(s_phase) != phase_seen) begin
        phase_seen = int'(s_phase);
        $display("phase %0d from clock %0d, %0d halfband stages, config 0x%0h", phase_seen, clock,
                 stages_tab[s_phase], cfg_tab[s_phase]);
      end
      rst_n <= s_rst[0];
      adc_valid <= s_valid[0];
      adc_i <= s_i;
      adc_q <= s_q;
      reg_fe_cfg <= cfg_tab[s_phase];
      reg_fe_ctl <= ctl_tab[s_phase];
      reg_fe_ctl_wr <= s_ctl_wr[PKD_FE_CTL_WORDS-1:0];
      reg_dec_stages <= stages_tab[s_phase][PKD_DEC_STAGES_W-1:0];
      @(posedge clk);
      $fwrite(dump_fd, "%0d %0d %0d %0d", clock, rst_n, fe_smp_cnt, fe_evt_relearn);
      if (clock % STATE_EVERY == 0) begin
        for (int word = 0; word < 6; word++) $fwrite(dump_fd, " %h", fe_stat[32*word+:32]);
      end
      $fwrite(dump_fd, "\n");
      if (rst_n) relearn_events += int'(fe_evt_relearn);
      if (clock % 50000 == 0) $display("clock %0d", clock);
      if (!rst_n && fe_smp_cnt != 0) begin
        $display("TEST FAILED: output count %0d during reset", fe_smp_cnt);
        $fatal(1, "reset");
      end
      clock++;
    end
    $fclose(dump_fd);
    $display("%0d clocks, %0d relearn events", clock, relearn_events);
    if (clock == 0) begin
      $display("TEST FAILED: empty stimulus");
      $fatal(1, "no clocks");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
