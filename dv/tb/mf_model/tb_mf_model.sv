// Matched filter against the fixed-point model

module tb_mf_model;

  parameter integer LANES = 4;

  `include "pkd_mf_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer MAX_IN = 16384;
  localparam integer MAX_EXP = 32768;
  localparam integer WATCHDOG = 200000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Unit ports
  logic [   CNT_W-1:0] dec_smp_cnt;
  logic [16*LANES-1:0] dec_smp_i;
  logic [16*LANES-1:0] dec_smp_q;
  logic [   LANES-1:0] dec_smp_tag;
  logic [   CNT_W-1:0] mf_smp_cnt;
  logic [16*LANES-1:0] mf_smp_i;
  logic [16*LANES-1:0] mf_smp_q;
  logic [   LANES-1:0] mf_smp_tag;
  logic [        31:0] reg_mf_cfg;
  logic [        95:0] reg_mf_ctl;
  logic [         2:0] reg_mf_ctl_wr;
  logic [        95:0] mf_stat;
  logic [         2:0] mf_evt_ovf;
  logic                mf_blk;
  logic                reg_cmt_front;

  pkd_mf #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_smp_cnt  (dec_smp_cnt),
      .dec_smp_i    (dec_smp_i),
      .dec_smp_q    (dec_smp_q),
      .dec_smp_tag  (dec_smp_tag),
      .mf_smp_cnt   (mf_smp_cnt),
      .mf_smp_i     (mf_smp_i),
      .mf_smp_q     (mf_smp_q),
      .mf_smp_tag   (mf_smp_tag),
      .reg_mf_cfg   (reg_mf_cfg),
      .reg_mf_ctl   (reg_mf_ctl),
      .reg_mf_ctl_wr(reg_mf_ctl_wr),
      .mf_stat      (mf_stat),
      .mf_evt_ovf   (mf_evt_ovf),
      .mf_blk       (mf_blk),
      .reg_cmt_front(reg_cmt_front),
      .fe_input_idle(1'b0),
      .mf_input_idle()
  );

  // Vectors
  logic [191:0] lines[MAX_IN];
  logic [35:0] expected[MAX_EXP];
  logic [15:0] switches[64];
  int n_in;
  int n_exp;
  int n_switch;

  // Scoreboard state
  int cycle = 0;
  int exp_ptr = 0;
  int samples_in = 0;
  int accepted = 0;
  int samples_out = 0;
  int switch_ptr = 0;
  bit commit_pending = 1'b0;
  logic signed [15:0] got_i;
  logic signed [15:0] got_q;
  logic signed [15:0] want_i;
  logic signed [15:0] want_q;
  bit in_reset = 1'b1;

  task automatic fail(input string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, "%s", why);
  endtask

  // Count clocks and guard against hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Compare the output stream, and commit at the boundary the filter reports
  always @(posedge clk) begin
    bit pulse;
    pulse = 1'b0;
    if (!rst_n || in_reset) accepted <= 0;
    else accepted <= accepted + int'(dec_smp_cnt);
    if (rst_n && !in_reset) begin
      if (mf_evt_ovf != 0) fail("output buffer overflow event");
      if (mf_smp_cnt != 0 && int'(mf_smp_cnt) != LANES) fail("partial output group");
      for (int l = 0; l < int'(mf_smp_cnt); l++) begin
        logic [35:0] want;
        if (exp_ptr + l >= n_exp || expected[exp_ptr+l][35]) fail("output beyond the model");
        want = expected[exp_ptr+l];
        if (mf_smp_i[16*l+:16] !== want[15:0] || mf_smp_q[16*l+:16] !== want[31:16]
            || mf_smp_tag[l] !== want[32]) begin
          got_i  = mf_smp_i[16*l+:16];
          got_q  = mf_smp_q[16*l+:16];
          want_i = want[15:0];
          want_q = want[31:16];
          $display("output %0d: %0d %0d tag %b, expected %0d %0d tag %b", samples_out + l, got_i,
                   got_q, mf_smp_tag[l], want_i, want_q, want[32]);
          fail("filter output differs from the model");
        end
      end
      exp_ptr <= exp_ptr + int'(mf_smp_cnt);
      samples_out <= samples_out + int'(mf_smp_cnt);
      if (commit_pending && mf_blk) begin
        if (accepted / 128 != int'(switches[switch_ptr])) begin
          $display("commit at %0d samples, expected the switch before block %0d", accepted,
                   switches[switch_ptr]);
          fail("block boundary of the commit differs from the model");
        end
        pulse = 1'b1;
        commit_pending <= 1'b0;
        switch_ptr <= switch_ptr + 1;
      end
    end
    reg_cmt_front <= pulse;
  end

  // Drive the clock lines
  initial begin
    int fd;
    int clocks;
    logic [191:0] w;
    fd = $fopen("sizes.txt", "r");
    if (fd == 0) fail("sizes.txt missing, run gen.py");
    if ($fscanf(fd, "%d %d %d", n_in, n_exp, n_switch) != 3) fail("sizes.txt unreadable");
    $fclose(fd);
    $readmemh("in.hex", lines, 0, n_in - 1);
    $readmemh("exp.hex", expected, 0, n_exp - 1);
    $readmemh("switch.hex", switches, 0, n_switch - 1);
    $display("mf_model: LANES=%0d, %0d clock lines, %0d expected samples", LANES, n_in, n_exp);

    dec_smp_cnt = '0;
    dec_smp_i = '0;
    dec_smp_q = '0;
    dec_smp_tag = '0;
    reg_mf_cfg = PKD_MF_CFG_RESET;
    reg_mf_ctl = '0;
    reg_mf_ctl_wr = '0;
    reg_cmt_front = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;

    for (int k = 0; k < n_in; k++) begin
      w = lines[k];
      if (w[191]) begin
        $display("reset under traffic at cycle %0d, %0d samples out", cycle, samples_out);
        in_reset = 1'b1;
        dec_smp_cnt <= '0;
        reg_mf_ctl_wr <= '0;
        rst_n <= 1'b0;
        reg_mf_cfg <= w[146+:32];
        repeat (3) @(posedge clk);
        while (exp_ptr < n_exp && !expected[exp_ptr][35]) exp_ptr++;
        exp_ptr++;
        samples_in  = 0;
        samples_out = 0;
        commit_pending <= 1'b0;
        rst_n <= 1'b1;
        @(posedge clk);
        in_reset = 1'b0;
        continue;
      end

      // Wait out BUSY before the first write of a page
      if (w[137:136] == 2'd1) begin
        clocks = 0;
        dec_smp_cnt   <= '0;
        reg_mf_ctl_wr <= '0;
        while (mf_stat[PKD_MF_BUSY_LSB] || commit_pending) begin
          @(posedge clk);
          if (++clocks > 5000) fail("BUSY never cleared");
        end
      end

      // Samples and one control write in this clock
      dec_smp_cnt <= w[CNT_W-1:0];
      dec_smp_i <= w[4+:16*LANES];
      dec_smp_q <= w[68+:16*LANES];
      dec_smp_tag <= w[132+:LANES];
      reg_mf_ctl_wr <= {1'b0, w[137:136] == 2'd2, w[137:136] == 2'd1};
      reg_mf_ctl[7:0] <= w[145:138];
      reg_mf_ctl[63:32] <= w[177:146];
      if (w[178]) begin
        if (commit_pending) fail("commit requested while one is pending");

        // Raise the request with the line's own samples, as a register block would
        commit_pending <= 1'b1;
      end
      samples_in = samples_in + int'(w[3:0]);
      @(posedge clk);
      if (w[178] && samples_in == 0) begin
        // Hold the input until the first page is active
        dec_smp_cnt   <= '0;
        reg_mf_ctl_wr <= '0;
        clocks = 0;
        @(posedge clk);
        while (commit_pending) begin
          @(posedge clk);
          if (++clocks > 1000) fail("initial commit not taken");
        end
        repeat (2) @(posedge clk);
      end
    end
    dec_smp_cnt   <= '0;
    reg_mf_ctl_wr <= '0;
    clocks = 0;
    while (exp_ptr < n_exp) begin
      @(posedge clk);
      if (++clocks > 2000) fail("outputs missing at the end");
    end
    repeat (200) @(posedge clk);
    if (mf_stat[PKD_MF_OVF_LSB]) fail("overflow flag set");
    $display("checked %0d output samples of the last segment, %0d commits", samples_out,
             switch_ptr);
    $display("TEST PASSED");
    $finish;
  end

endmodule
