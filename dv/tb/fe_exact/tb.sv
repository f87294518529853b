// Front-end bit-exact testbench

`timescale 1ns / 1ps

module tb_fe_exact #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_fe_regs.vh"

  localparam integer CNT_W = (LANES < 2) ? 1 : $clog2(LANES + 1);
  localparam integer MAX_CLOCKS = 400000;
  localparam integer MAX_REPORTS = 10;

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

  // Phase tables from the generator
  logic [ 32*PKD_FE_CFG_WORDS-1:0] cfg_tab [16];
  logic [ 32*PKD_FE_CTL_WORDS-1:0] ctl_tab [16];
  logic [32*PKD_FE_STAT_WORDS-1:0] stat_tab[16];

  // Watchdog
  initial begin
    repeat (MAX_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1, "watchdog");
  end

  int errors = 0;

  task automatic mismatch(input int clock, input string what, input logic [255:0] seen,
                          input logic [255:0] expected);
    errors++;
    if (errors <= MAX_REPORTS)
      $display("clock %0d: %s seen 0x%0h expected 0x%0h", clock, what, seen, expected);
  endtask

  initial begin
    int stim_fd;
    int exp_fd;
    int code;
    int clock;
    int phase_seen;
    int groups_checked;
    logic [3:0] s_rst;
    logic [3:0] s_valid;
    logic [7:0] s_ctl_wr;
    logic [7:0] s_phase;
    logic [PKD_ADC_W*LANES-1:0] s_i;
    logic [PKD_ADC_W*LANES-1:0] s_q;
    logic [3:0] e_check;
    logic [7:0] e_cnt;
    logic [LANES-1:0] e_tag;
    logic [PKD_SMP_W*LANES-1:0] e_i;
    logic [PKD_SMP_W*LANES-1:0] e_q;
    logic [7:0] e_clip;
    logic [7:0] e_impulse;
    logic [7:0] e_dropout;
    logic [3:0] e_stat;

    // Load the vectors
    $readmemh("cfg.hex", cfg_tab);
    $readmemh("ctl.hex", ctl_tab);
    $readmemh("stat.hex", stat_tab);
    stim_fd = $fopen("stimulus.txt", "r");
    exp_fd  = $fopen("expected.txt", "r");
    if (stim_fd == 0 || exp_fd == 0) begin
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
    phase_seen = -1;
    groups_checked = 0;
    @(posedge clk);

    // Drive one clock and check its outputs
    while (1) begin
      code = $fscanf(stim_fd, "%h %h %h %h %h %h\n", s_rst, s_valid, s_ctl_wr, s_phase, s_i, s_q);
      if (code != 6) break;
      code = $fscanf(
          exp_fd,
          "%h %h %h %h %h %h %h %h %h\n",
          e_check,
          e_cnt,
          e_tag,
          e_i,
          e_q,
          e_clip,
          e_impulse,
          e_dropout,
          e_stat
      );
      if (code != 9) begin
        $display("TEST FAILED: expected file short at clock %0d", clock);
        $fatal(1, "bad vectors");
      end
      if (int'(s_phase) != phase_seen) begin
        phase_seen = int'(s_phase);
        $display("phase %0d from clock %0d, config 0x%0h", phase_seen, clock, cfg_tab[s_phase]);
      end
      rst_n <= s_rst[0];
      adc_valid <= s_valid[0];
      adc_i <= s_i;
      adc_q <= s_q;
      reg_fe_cfg <= cfg_tab[s_phase];
      reg_fe_ctl <= ctl_tab[s_phase];
      reg_fe_ctl_wr <= s_ctl_wr[PKD_FE_CTL_WORDS-1:0];
      @(posedge clk);

      if (e_check[0]) begin
        if (fe_smp_cnt !== e_cnt[CNT_W-1:0]) mismatch(clock, "fe_smp_cnt", fe_smp_cnt, e_cnt);
        else if (e_cnt != 0) begin
          groups_checked++;
          if (fe_smp_tag !== e_tag) mismatch(clock, "fe_smp_tag", fe_smp_tag, e_tag);
          if (fe_smp_i !== e_i) mismatch(clock, "fe_smp_i", fe_smp_i, e_i);
          if (fe_smp_q !== e_q) mismatch(clock, "fe_smp_q", fe_smp_q, e_q);
        end
        if (fe_evt_clip !== e_clip[PKD_EVT_W-1:0])
          mismatch(clock, "fe_evt_clip", fe_evt_clip, e_clip);
        if (fe_evt_impulse !== e_impulse[PKD_EVT_W-1:0])
          mismatch(clock, "fe_evt_impulse", fe_evt_impulse, e_impulse);
        if (fe_evt_dropout !== e_dropout[PKD_EVT_W-1:0])
          mismatch(clock, "fe_evt_dropout", fe_evt_dropout, e_dropout);
      end
      if (e_stat[0]) begin
        for (int word = 0; word < 7; word++)
        if (fe_stat[32*word+:32] !== stat_tab[s_phase][32*word+:32])
          mismatch(clock, $sformatf("fe_stat word %0d", word), fe_stat[32*word+:32],
                   stat_tab[s_phase][32*word+:32]);
        if (fe_stat[224+:3] !== stat_tab[s_phase][224+:3])
          mismatch(clock, "fe_stat flags", fe_stat[224+:3], stat_tab[s_phase][224+:3]);
        $display("phase %0d status checked at clock %0d", phase_seen, clock);
      end
      clock++;
    end

    $display("%0d clocks, %0d output groups compared, %0d mismatches", clock, groups_checked,
             errors);
    if (errors != 0 || groups_checked == 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatch");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
