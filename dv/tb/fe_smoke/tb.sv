// Front-end smoke testbench

module tb_fe_smoke #(
    parameter integer LANES = 4
);

  localparam int CNT_W = $clog2(LANES + 1);
  localparam int CFG_WORDS = 5;
  localparam int CTL_WORDS = 7;
  localparam int STAT_WORDS = 8;
  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic adc_valid = 1'b0;
  logic [12*LANES-1:0] adc_i = '0;
  logic [12*LANES-1:0] adc_q = '0;
  logic [CNT_W-1:0] fe_smp_cnt;
  logic [16*LANES-1:0] fe_smp_i;
  logic [16*LANES-1:0] fe_smp_q;
  logic [LANES-1:0] fe_smp_tag;
  logic [32*CFG_WORDS-1:0] reg_fe_cfg;
  logic [32*CTL_WORDS-1:0] reg_fe_ctl = '0;
  logic [CTL_WORDS-1:0] reg_fe_ctl_wr = '0;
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
      .fe_stat       (fe_stat),
      .fe_evt_clip   (fe_evt_clip),
      .fe_evt_impulse(fe_evt_impulse),
      .fe_evt_dropout(fe_evt_dropout),
      .fe_evt_relearn(fe_evt_relearn)
  );

  always #5 clk = !clk;

  // Fail on a hang
  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    adc_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Expected streams of the frozen phase
  int exp_i[$];
  int exp_q[$];
  int exp_tag[$];
  int exp_clip[$];
  int exp_imp[$];
  int exp_drop[$];
  logic valid_pipe[$];
  int out_seen;
  int evt_seen;

  // Compare outputs and event counts of one clock
  task automatic check_frozen_clock();
    int want[3];
    logic was_valid;
    for (int l = 0; l < fe_smp_cnt; l++) begin
      int got_i, got_q;
      got_i = $signed(fe_smp_i[16*l+:16]);
      got_q = $signed(fe_smp_q[16*l+:16]);
      if (exp_i.size() == 0) fail("more output samples than expected");
      if (got_i != exp_i[0] || got_q != exp_q[0] || fe_smp_tag[l] != exp_tag[0]) begin
        fail($sformatf(
             "sample %0d: got %0d %0d tag %0d, want %0d %0d tag %0d",
             out_seen,
             got_i,
             got_q,
             fe_smp_tag[l],
             exp_i[0],
             exp_q[0],
             exp_tag[0]
             ));
      end
      void'(exp_i.pop_front());
      void'(exp_q.pop_front());
      void'(exp_tag.pop_front());
      out_seen++;
    end
    valid_pipe.push_back(adc_valid);
    if (valid_pipe.size() > 8) begin
      was_valid = valid_pipe.pop_front();
      if (was_valid) begin
        want[0] = exp_clip.pop_front();
        want[1] = exp_imp.pop_front();
        want[2] = exp_drop.pop_front();
        if (fe_evt_clip != want[0] || fe_evt_impulse != want[1] || fe_evt_dropout != want[2]) begin
          fail($sformatf(
               "events of group %0d: got %0d %0d %0d, want %0d %0d %0d",
               evt_seen,
               fe_evt_clip,
               fe_evt_impulse,
               fe_evt_dropout,
               want[0],
               want[1],
               want[2]
               ));
        end
        evt_seen++;
      end else if (fe_evt_clip != 0 || fe_evt_impulse != 0 || fe_evt_dropout != 0) begin
        fail("events in a clock without a group");
      end
    end
  endtask

  // Drive one clock of a vector line
  task automatic drive_line(input int fd, output logic done);
    int valid_in, code_i, code_q;
    done = 1'b0;
    if ($fscanf(fd, "%d", valid_in) != 1) begin
      done = 1'b1;
      adc_valid = 1'b0;
      return;
    end
    adc_valid = valid_in[0];
    for (int l = 0; l < LANES; l++) begin
      void'($fscanf(fd, "%d %d", code_i, code_q));
      adc_i[12*l+:12] = code_i[11:0];
      adc_q[12*l+:12] = code_q[11:0];
    end
  endtask

  // Frozen loops against the reference
  task automatic run_frozen();
    int fd, code, a, b, c;
    logic done;
    logic [31:0] word;
    $display("phase frozen: load vectors");
    fd = $fopen("frozen_cfg.txt", "r");
    if (fd == 0) fail("cannot open frozen_cfg.txt");
    for (int w = 0; w < CFG_WORDS; w++) begin
      code = $fscanf(fd, "%h", word);
      reg_fe_cfg[32*w+:32] = word;
    end
    $fclose(fd);
    fd = $fopen("frozen_out.txt", "r");
    if (fd == 0) fail("cannot open frozen_out.txt");
    while ($fscanf(
        fd, "%d %d %d", a, b, c
    ) == 3) begin
      exp_i.push_back(a);
      exp_q.push_back(b);
      exp_tag.push_back(c);
    end
    $fclose(fd);
    fd = $fopen("frozen_evt.txt", "r");
    if (fd == 0) fail("cannot open frozen_evt.txt");
    while ($fscanf(
        fd, "%d %d %d", a, b, c
    ) == 3) begin
      exp_clip.push_back(a);
      exp_imp.push_back(b);
      exp_drop.push_back(c);
    end
    $fclose(fd);
    $display("phase frozen: %0d samples and %0d groups expected", exp_i.size(), exp_clip.size());

    reg_fe_ctl[2:0] = 3'b111;
    do_reset();
    out_seen = 0;
    evt_seen = 0;
    valid_pipe.delete();
    fd = $fopen("frozen_in.txt", "r");
    if (fd == 0) fail("cannot open frozen_in.txt");
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      check_frozen_clock();
      drive_line(fd, done);
    end
    $fclose(fd);
    repeat (20) begin
      @(negedge clk);
      check_frozen_clock();
      adc_valid = 1'b0;
    end
    if (exp_i.size() != 0) fail($sformatf("%0d output samples missing", exp_i.size()));
    if (exp_clip.size() != 0) fail($sformatf("%0d event groups missing", exp_clip.size()));
    $display("phase frozen: %0d samples and %0d event groups match", out_seen, evt_seen);
  endtask

  // Running loops on DC, IQ imbalance and a low level
  task automatic run_loops();
    int fd, code;
    logic done;
    longint dc_i_exp, dc_q_exp;
    real sum_ii, sum_qq, sum_iq, power, ratio, corr;
    int measured, clocks_run;
    $display("phase loops: DC, IQ and AGC convergence");
    reg_fe_cfg[128+8+:5] = 5'd7;
    reg_fe_ctl = '0;
    do_reset();
    fd = $fopen("loop_exp.txt", "r");
    if (fd == 0) fail("cannot open loop_exp.txt");
    code = $fscanf(fd, "%d %d", dc_i_exp, dc_q_exp);
    $fclose(fd);
    fd = $fopen("loop_in.txt", "r");
    if (fd == 0) fail("cannot open loop_in.txt");
    sum_ii = 0;
    sum_qq = 0;
    sum_iq = 0;
    measured = 0;
    clocks_run = 0;
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (clocks_run > (49152 / LANES)) begin
        for (int l = 0; l < fe_smp_cnt; l++) begin
          real zi, zq;
          zi = $signed(fe_smp_i[16*l+:16]);
          zq = $signed(fe_smp_q[16*l+:16]);
          sum_ii += zi * zi;
          sum_qq += zq * zq;
          sum_iq += zi * zq;
          measured++;
        end
      end
      drive_line(fd, done);
      clocks_run++;
    end
    $fclose(fd);
    power = (sum_ii + sum_qq) / measured / 65536.0;
    ratio = sum_qq / sum_ii;
    corr  = sum_iq / (sum_ii + sum_qq);
    $display("phase loops: DC %0d %0d (want %0d %0d)", $signed(fe_stat[31:0]),
             $signed(fe_stat[63:32]), dc_i_exp, dc_q_exp);
    $display("phase loops: power %f (want 1024), Q/I ratio %f, correlation %f over %0d samples",
             power, ratio, corr, measured);
    if (measured < 8000) fail("too few samples measured");
    // Allow 8%, because the DC estimate of this input has about 2% RMS noise
    if ($signed(fe_stat[31:0]) < 0.92 * dc_i_exp || $signed(fe_stat[31:0]) > 1.08 * dc_i_exp)
      fail("DC I did not converge");
    if ($signed(fe_stat[63:32]) > 0.92 * dc_q_exp || $signed(fe_stat[63:32]) < 1.08 * dc_q_exp)
      fail("DC Q did not converge");
    if (power < 0.95 * 1024 || power > 1.05 * 1024) fail("AGC power off target");
    if (ratio < 0.95 || ratio > 1.05) fail("IQ gain did not converge");
    if (corr > 0.02 || corr < -0.02) fail("IQ phase did not converge");
  endtask

  // Load, freeze and read back the loop state
  task automatic run_load();
    logic [31:0] held_dc;
    $display("phase load: overwrite and freeze the loops");
    reg_fe_ctl[32+:32] = 32'h0012_3456;
    reg_fe_ctl[64+:32] = 32'hFFED_CBA9;
    reg_fe_ctl[96+:32] = 32'h3C00_0000;
    reg_fe_ctl[128+:32] = 32'h0100_0000;
    reg_fe_ctl[160+:32] = 32'h0280_0000;
    reg_fe_ctl[192+:32] = 32'h0123_4567;
    reg_fe_ctl[31:0] = 32'h0000_0707;
    reg_fe_ctl_wr[0] = 1'b1;
    @(negedge clk);
    reg_fe_ctl_wr[0] = 1'b0;
    @(negedge clk);
    if (fe_stat[31:0] != 32'h0012_3456 || fe_stat[63:32] != 32'hFFED_CBA9 ||
        fe_stat[95:64] != 32'h3C00_0000 || fe_stat[127:96] != 32'h0100_0000 ||
        fe_stat[159:128] != 32'h0280_0000 || fe_stat[191:160] != 32'h0123_4567)
      fail("loaded state does not read back");
    held_dc   = fe_stat[31:0];
    adc_valid = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      adc_i[12*l+:12] = 12'd300;
      adc_q[12*l+:12] = -12'sd200;
    end
    repeat (200) @(negedge clk);
    adc_valid = 1'b0;
    repeat (20) @(negedge clk);
    if (fe_stat[31:0] != held_dc || fe_stat[159:128] != 32'h0280_0000) fail("frozen state moved");
    $display("phase load: state loaded, read back and held");
  endtask

  initial begin
    reg_fe_cfg = {32'h0400_0B0C, 32'h0A07_0400, 32'h0400_0010, 32'h00A0_07FF, 32'h0008_080F};
    $display("tb_fe_smoke: LANES=%0d", LANES);
    run_frozen();
    run_loops();
    run_load();
    $display("TEST PASSED");
    $finish;
  end

endmodule
