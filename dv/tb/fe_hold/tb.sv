// Front-end reference hold testbench

`timescale 1ns / 1ps

module tb_fe_hold #(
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
  logic                            fsc_ref_hold;
  logic [7:0]                      fsc_ref_grp;
  logic [15:0]                     fe_ref_grp;
  logic [15:0]                     target;
  bit                              held[$];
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
      .fsc_ref_hold  (fsc_ref_hold),
      .fsc_ref_grp   (fsc_ref_grp),
      .fe_ref_grp    (fe_ref_grp),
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
    int tag_groups;
    int out_groups;
    logic [3:0] s_rst;
    logic [3:0] s_valid;
    int held_fd;
    int held_bit;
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
    fsc_ref_hold = 1'b0;
    fsc_ref_grp = '0;
    held_fd = $fopen("held.txt", "r");
    while ($fscanf(held_fd, "%d\n", held_bit) == 1) held.push_back(held_bit[0]);
    $fclose(held_fd);
    reg_fe_cfg = cfg_tab[0];
    reg_fe_ctl = '0;
    reg_fe_ctl_wr = '0;
    clock = 0;
    tag_groups = 0;
    out_groups = 0;
    $display("loops free with the reference hold driven, config 0x%0h", cfg_tab[0]);
    @(posedge clk);

    // Drive the stream and the hold, and dump the loop states every clock
    while (1) begin
      code = $fscanf(stim_fd, "%h %h %h %h\n", s_rst, s_valid, s_i, s_q);
      if (code != 4) break;
      rst_n <= s_rst[0];
      adc_valid <= s_valid[0];
      // Decide a few groups ahead of the loop stage, as the frame sync unit does
      target = fe_ref_grp + 16'd4;
      fsc_ref_grp <= target[7:0];
      fsc_ref_hold <= (target < held.size()) ? held[target] : 1'b0;
      adc_i <= s_i;
      adc_q <= s_q;
      @(posedge clk);
      $fwrite(dump_fd, "%0d", clock);
      for (int word = 0; word < 6; word++) $fwrite(dump_fd, " %h", fe_stat[32*word+:32]);
      $fwrite(dump_fd, "\n");
      // Skip the fill groups of the guard delay after reset
      if (rst_n && fe_smp_cnt != 0) begin
        if (out_groups >= 64 && fe_smp_tag != 0) tag_groups++;
        out_groups++;
      end
      if (clock % 8000 == 0) $display("clock %0d", clock);
      clock++;
    end
    $fclose(dump_fd);

    // The hold must not tag or blank
    if (tag_groups != 0) begin
      $display("TEST FAILED: %0d output groups tagged", tag_groups);
      $fatal(1, "tags");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
