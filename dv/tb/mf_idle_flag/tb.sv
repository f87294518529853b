// Filter input-idle flag

module tb_mf_idle_flag #(
    parameter integer LANES = 4
);

  `include "pkd_mf_regs.vh"

  localparam int CNT_W = $clog2(LANES + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CNT_W-1:0] dec_smp_cnt = '0;
  logic [16*LANES-1:0] dec_smp_i = '0;
  logic [16*LANES-1:0] dec_smp_q = '0;
  logic [LANES-1:0] dec_smp_tag = '0;
  logic [CNT_W-1:0] mf_smp_cnt;
  logic [16*LANES-1:0] mf_smp_i;
  logic [16*LANES-1:0] mf_smp_q;
  logic [LANES-1:0] mf_smp_tag;
  logic [95:0] mf_stat;
  logic [2:0] mf_evt_ovf;
  logic mf_blk;
  logic fe_input_idle = 1'b0;
  logic mf_input_idle;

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
      .reg_mf_cfg   (PKD_MF_CFG_RESET),
      .reg_mf_ctl   (96'd0),
      .reg_mf_ctl_wr(3'd0),
      .mf_stat      (mf_stat),
      .mf_evt_ovf   (mf_evt_ovf),
      .mf_blk       (mf_blk),
      .reg_cmt_front(1'b0),
      .fe_input_idle(fe_input_idle),
      .mf_input_idle(mf_input_idle)
  );

  always #5 clk = !clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  // Play one line of the stimulus per clock and log what the filter gives in that clock
  initial begin
    int fd;
    int out_fd;
    int count;
    int idle;
    int clocks;
    fd = $fopen("stim.txt", "r");
    if (fd == 0) fail("cannot open stim.txt");
    out_fd = $fopen("flag.txt", "w");
    if (out_fd == 0) fail("cannot open flag.txt");
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    clocks = 0;
    while ($fscanf(
        fd, "%d %d\n", count, idle
    ) == 2) begin
      @(negedge clk);
      $fdisplay(out_fd, "%0d %0d", mf_smp_cnt, mf_input_idle);
      dec_smp_cnt   = CNT_W'(count);
      dec_smp_i     = {LANES{16'(clocks)}};
      dec_smp_q     = {LANES{16'(~clocks)}};
      fe_input_idle = idle[0];
      clocks++;
      if (clocks % 50000 == 0) $display("tb: %0d clocks played", clocks);
    end
    $fclose(fd);
    $fclose(out_fd);
    $display("tb: %0d clocks played in all", clocks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
