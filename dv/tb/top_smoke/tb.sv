// Top-level smoke test

module tb_top_smoke #(
    parameter integer LANES = 4
);

  `include "../top/pkd_tb_top_env.svh"

  string out_dir = ".";
  logic [31:0] value;
  logic [31:0] agc_first;
  logic [1:0] resp;
  int clocks;

  // Blocks the filter completes in a span of clocks
  task automatic count_blocks(input int span, output int blocks);
    logic [31:0] first;
    logic [31:0] last;
    reg_read(BASE_MF + SEC_STAT + 16'h008, first);
    wait_clocks(span);
    reg_read(BASE_MF + SEC_STAT + 16'h008, last);
    blocks = int'(last - first);
  endtask

  // Expected blocks of 128 samples for a decimation setting
  function automatic int blocks_for(input int span, input int stages);
    return (span * LANES) / (128 << stages);
  endfunction

  task automatic expect_blocks(input int stages, input string what);
    int blocks;
    int expected;
    count_blocks(8192, blocks);
    expected = blocks_for(8192, stages);
    $display("[smoke] %s: %0d filter blocks in 8192 clocks, expected about %0d", what, blocks,
             expected);
    if (blocks < expected - 2 || blocks > expected + 3) begin
      $display("TEST FAILED: %s gave %0d filter blocks, expected %0d", what, blocks, expected);
      $fatal(1, "blocks");
    end
  endtask

  // Identity and build words
  task automatic check_identity();
    axil_expect(A_ID, PKD_REG_ID_VALUE, 32'hFFFF_FFFF, "ID");
    axil_expect(A_VERSION, PKD_REG_VERSION_VALUE, 32'hFFFF_FFFF, "VERSION");
    axil_expect(A_BUILD, {8'd0, 8'(COLS), 8'(ROWS), 8'(LANES)}, 32'hFFFF_FFFF, "BUILD");
  endtask

  // Registers and counters at their reset values
  task automatic check_reset_values(input string when);
    $display("[smoke] reset values %s", when);
    axil_expect(A_COMMIT, 32'h0, 32'hFFFF_FFFF, "COMMIT");
    axil_expect(A_CST, 32'h0, 32'hFFFF_FFFF, "COMMIT_STATUS");
    axil_expect(A_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS");
    axil_expect(A_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE");
    axil_expect(A_STATUS, 32'h0, 32'h0000_007A, "STATUS lock, bank and page bits");
    axil_expect(BASE_DEC, 32'h0, 32'hFFFF_FFFF, "dec DEC_STAGES shadow");
    axil_expect(BASE_FE, 32'h0008_200F, 32'hFFFF_FFFF, "fe word 0 shadow");
    for (int c = 0; c < PKD_CNT_N; c++) begin
      if (c == PKD_CNT_CLIP || c == PKD_CNT_IMPULSE || c == PKD_CNT_DROPOUT) continue;
      axil_expect(BASE_CNT + 16'(4 * c), 32'h0, 32'hFFFF_FFFF, $sformatf("counter %0d", c));
    end
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    u_fec.set_backpressure(100, 512);
    u_watchdog.arm("reset", 2000);

    // Hold reset and check that every output is idle
    $display("[smoke] LANES=%0d: reset", LANES);
    axil_idle();
    rst_n <= 1'b0;
    wait_clocks(2);
    expect_reset_idle(16, "at power-up");
    rst_n <= 1'b1;
    wait_clocks(4);

    // Identity through the top
    u_watchdog.arm("identity", 5000);
    $display("[smoke] identity words");
    check_identity();
    check_reset_values("after power-up");

    // Start the ADC and let the front end settle
    u_watchdog.arm("stream", 40000);
    $display("[smoke] streaming ADC samples");
    u_adc.play("adc.hex", 1'b1, 0);
    wait_clocks(2000);
    reg_read(BASE_FE + SEC_STAT + 16'h014, agc_first);
    wait_clocks(2000);
    reg_read(BASE_FE + SEC_STAT + 16'h014, value);
    $display("[smoke] AGC_PWR 0x%08h then 0x%08h", agc_first, value);
    if (value == 32'h0400_0000 && agc_first == 32'h0400_0000) begin
      $display("TEST FAILED: AGC_PWR kept its reset value while samples streamed");
      $fatal(1, "agc");
    end
    expect_blocks(0, "no decimation");

    // Write FRONT shadows while samples stream, read them back, then commit
    u_watchdog.arm("front commit", 60000);
    $display("[smoke] FRONT group write and commit");
    reg_write(BASE_DEC, 32'h0000_0001);
    reg_write(BASE_FE + 16'h004, 32'h00A0_07F0);
    axil_expect(BASE_DEC, 32'h0000_0001, 32'hFFFF_FFFF, "dec shadow after write");
    axil_expect(BASE_FE + 16'h004, 32'h00A0_07F0, 32'hFFFF_FFFF, "fe word 1 shadow after write");
    commit_groups(3'b001, 20000, clocks);
    $display("[smoke] FRONT commit applied within %0d clocks", clocks);
    axil_expect(A_CST, 32'h0, 32'h000F_FF0F, "COMMIT_STATUS after FRONT commit");
    expect_blocks(1, "one halfband stage");

    // A refused FRONT commit raises the commit-error interrupt
    $display("[smoke] refused FRONT commit and interrupt");
    reg_write(A_IRQ_ENABLE, 32'h0000_0001);
    reg_write(BASE_DEC, 32'h0000_0005);
    commit_groups(3'b001, 2000, clocks);
    axil_expect(A_CST, 32'h0000_0100, 32'h000F_FF0F, "ERR_FRONT after DEC_STAGES of 5");
    axil_expect(A_IRQ_STATUS, 32'h1, 32'h1, "CMT_ERR status");
    wait_clocks(2);
    if (irq !== 1'b1) begin
      $display("TEST FAILED: irq low with CMT_ERR set and enabled");
      $fatal(1, "irq");
    end
    reg_write(A_IRQ_STATUS, 32'h0000_0001);
    reg_write(A_CST, 32'h0000_0F00);
    wait_clocks(2);
    if (irq !== 1'b0) begin
      $display("TEST FAILED: irq high after CMT_ERR was cleared");
      $fatal(1, "irq");
    end
    reg_write(BASE_DEC, 32'h0000_0000);
    commit_groups(3'b001, 20000, clocks);
    expect_blocks(0, "decimation off again");

    // Counters readable, the clip burst of 24 samples counted at least once per pass of the file
    u_watchdog.arm("counters", 40000);
    $display("[smoke] statistics counters");
    for (int c = 0; c < PKD_CNT_N; c++) begin
      read_counter(c, value);
      $display("[smoke] counter %0d = %0d", c, value);
    end
    read_counter(PKD_CNT_CLIP, value);
    if (value < 32'(u_adc.passes) || value > 32'(12 * (u_adc.passes + 1))) begin
      $display("TEST FAILED: CLIP counter %0d after %0d passes of one clip burst", value,
               u_adc.passes);
      $fatal(1, "clip counter");
    end
    reg_write(BASE_CNT + 16'(4 * PKD_CNT_CLIP), 32'h0);
    read_counter(PKD_CNT_CLIP, value);
    if (value > 1) begin
      $display("TEST FAILED: CLIP counter %0d right after its clear", value);
      $fatal(1, "clip clear");
    end

    // Reset under traffic, with a register read in flight
    u_watchdog.arm("reset under traffic", 20000);
    $display("[smoke] reset under traffic");
    reg_write(BASE_DEC, 32'h0000_0002);
    reg_write(A_IRQ_ENABLE, 32'h0000_07FF);
    s_axil_araddr  <= BASE_MF + SEC_STAT + 16'h008;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    axil_idle();
    wait_clocks(2);
    expect_reset_idle(16, "under traffic");
    rst_n <= 1'b1;
    wait_clocks(4);
    check_identity();
    check_reset_values("after reset under traffic");
    wait_clocks(1000);
    expect_blocks(0, "after reset under traffic");

    $display("[smoke] ADC clocks sent %0d, LLR beats %0d, AXI4 read bursts %0d", u_adc.clocks_sent,
             u_fec.beats, u_mem.read_bursts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
