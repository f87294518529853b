// Decimation bit-exact testbench

`timescale 1ns / 1ps

module tb_dec_exact #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_dec_regs.vh"

  localparam integer CNT_W = (LANES < 2) ? 1 : $clog2(LANES + 1);
  localparam integer MAX_CLOCKS = 200000;
  localparam integer MAX_REPORTS = 10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = ~clk;

  // Unit ports
  logic [               CNT_W-1:0] fe_smp_cnt;
  logic [     PKD_SMP_W*LANES-1:0] fe_smp_i;
  logic [     PKD_SMP_W*LANES-1:0] fe_smp_q;
  logic [               LANES-1:0] fe_smp_tag;
  logic [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_cfg;
  wire  [               CNT_W-1:0] dec_smp_cnt;
  wire  [     PKD_SMP_W*LANES-1:0] dec_smp_i;
  wire  [     PKD_SMP_W*LANES-1:0] dec_smp_q;
  wire  [               LANES-1:0] dec_smp_tag;

  pkd_dec #(
      .LANES(LANES)
  ) u_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .fe_smp_cnt (fe_smp_cnt),
      .fe_smp_i   (fe_smp_i),
      .fe_smp_q   (fe_smp_q),
      .fe_smp_tag (fe_smp_tag),
      .reg_dec_cfg(reg_dec_cfg),
      .dec_smp_cnt(dec_smp_cnt),
      .dec_smp_i  (dec_smp_i),
      .dec_smp_q  (dec_smp_q),
      .dec_smp_tag(dec_smp_tag)
  );

  // Watchdog
  initial begin
    repeat (MAX_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1, "watchdog");
  end

  int errors = 0;

  task automatic mismatch(input int clock, input string what, input logic [63:0] seen,
                          input logic [63:0] expected);
    errors++;
    if (errors <= MAX_REPORTS)
      $display("clock %0d: %s seen 0x%0h expected 0x%0h", clock, what, seen, expected);
  endtask

  initial begin
    int stim_fd;
    int exp_fd;
    int code;
    int clock;
    int items;
    logic [3:0] s_rst;
    logic [7:0] s_cnt;
    logic [7:0] s_stages;
    logic [LANES-1:0] s_tag;
    logic [PKD_SMP_W*LANES-1:0] s_i;
    logic [PKD_SMP_W*LANES-1:0] s_q;
    logic [3:0] e_check;
    logic [7:0] e_cnt;
    logic [LANES-1:0] e_tag;
    logic [PKD_SMP_W*LANES-1:0] e_i;
    logic [PKD_SMP_W*LANES-1:0] e_q;
    logic [7:0] last_stages;

    stim_fd = $fopen("stimulus.txt", "r");
    exp_fd  = $fopen("expected.txt", "r");
    if (stim_fd == 0 || exp_fd == 0) begin
      $display("TEST FAILED: vector files missing");
      $fatal(1, "no vectors");
    end
    fe_smp_cnt = '0;
    fe_smp_i = '0;
    fe_smp_q = '0;
    fe_smp_tag = '0;
    reg_dec_cfg = '0;
    clock = 0;
    items = 0;
    last_stages = 8'hff;
    @(posedge clk);

    // Drive one clock and check its outputs
    while (1) begin
      code = $fscanf(stim_fd, "%h %h %h %h %h %h\n", s_rst, s_cnt, s_stages, s_tag, s_i, s_q);
      if (code != 6) break;
      code = $fscanf(exp_fd, "%h %h %h %h %h\n", e_check, e_cnt, e_tag, e_i, e_q);
      if (code != 5) begin
        $display("TEST FAILED: expected file short at clock %0d", clock);
        $fatal(1, "bad vectors");
      end
      if (s_stages != last_stages) begin
        $display("clock %0d: DEC_STAGES %0d, reset %0d", clock, s_stages, !s_rst[0]);
        last_stages = s_stages;
      end
      rst_n <= s_rst[0];
      fe_smp_cnt <= s_cnt[CNT_W-1:0];
      fe_smp_i <= s_i;
      fe_smp_q <= s_q;
      fe_smp_tag <= s_tag;
      reg_dec_cfg <= '0;
      reg_dec_cfg[PKD_DEC_STAGES_LSB+:PKD_DEC_STAGES_W] <= s_stages[PKD_DEC_STAGES_W-1:0];
      @(posedge clk);

      // Compare the lanes below the count
      if (e_check[0]) begin
        if (dec_smp_cnt !== e_cnt[CNT_W-1:0]) mismatch(clock, "dec_smp_cnt", dec_smp_cnt, e_cnt);
        else begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (lane < int'(e_cnt)) begin
              items++;
              if (dec_smp_tag[lane] !== e_tag[lane])
                mismatch(clock, $sformatf("lane %0d tag", lane), dec_smp_tag[lane], e_tag[lane]);
              if (dec_smp_i[16*lane+:16] !== e_i[16*lane+:16])
                mismatch(clock, $sformatf("lane %0d I", lane), dec_smp_i[16*lane+:16],
                         e_i[16*lane+:16]);
              if (dec_smp_q[16*lane+:16] !== e_q[16*lane+:16])
                mismatch(clock, $sformatf("lane %0d Q", lane), dec_smp_q[16*lane+:16],
                         e_q[16*lane+:16]);
            end
          end
        end
      end
      clock++;
    end

    $display("%0d clocks, %0d output items compared, %0d mismatches", clock, items, errors);
    if (errors != 0 || items == 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatch");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
