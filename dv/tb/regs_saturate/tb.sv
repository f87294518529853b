// Counter saturation test

`timescale 1ns / 1ps

module tb_regs_saturate #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"
  `include "pkd_fe_regs.vh"
  `include "pkd_dec_regs.vh"
  `include "pkd_mf_regs.vh"
  `include "pkd_str_regs.vh"
  `include "pkd_fsc_regs.vh"
  `include "pkd_seq_regs.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_dmap_regs.vh"
  `include "../common/pkd_regs_src.svh"

  // The product counters are 32 bits wide and would need 2^32 events to saturate, so the block is
  // built with narrow counters. Every other part of the register block is the product's.
  localparam integer COUNTER_W = 10;
  localparam logic [31:0] COUNTER_FULL = (32'd1 << COUNTER_W) - 32'd1;
  localparam logic [15:0] COUNTER_BASE = 16'(PKD_BLK_CNT) << 9;
  localparam integer MAX_CLOCKS = 200000;

  function automatic integer at_least_one(input integer words);
    return (words > 0) ? words : 1;
  endfunction

  localparam integer FE_CTL_N = at_least_one(PKD_FE_CTL_WORDS);
  localparam integer FE_STAT_N = at_least_one(PKD_FE_STAT_WORDS);
  localparam integer DEC_CTL_N = at_least_one(PKD_DEC_CTL_WORDS);
  localparam integer DEC_STAT_N = at_least_one(PKD_DEC_STAT_WORDS);
  localparam integer MF_CTL_N = at_least_one(PKD_MF_CTL_WORDS);
  localparam integer MF_STAT_N = at_least_one(PKD_MF_STAT_WORDS);
  localparam integer STR_CTL_N = at_least_one(PKD_STR_CTL_WORDS);
  localparam integer STR_STAT_N = at_least_one(PKD_STR_STAT_WORDS);
  localparam integer FSC_CTL_N = at_least_one(PKD_FSC_CTL_WORDS);
  localparam integer FSC_STAT_N = at_least_one(PKD_FSC_STAT_WORDS);
  localparam integer SEQ_CTL_N = at_least_one(PKD_SEQ_CTL_WORDS);
  localparam integer SEQ_STAT_N = at_least_one(PKD_SEQ_STAT_WORDS);
  localparam integer SPAD_CTL_N = at_least_one(PKD_SPAD_CTL_WORDS);
  localparam integer SPAD_STAT_N = at_least_one(PKD_SPAD_STAT_WORDS);
  localparam integer DMAP_CTL_N = at_least_one(PKD_DMAP_CTL_WORDS);
  localparam integer DMAP_STAT_N = at_least_one(PKD_DMAP_STAT_WORDS);

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = ~clk;

  // AXI4-Lite
  logic [PKD_REG_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [PKD_REG_DATA_W-1:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [PKD_REG_ADDR_W-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [PKD_REG_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  wire irq;

  // Unit side
  wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_cfg;
  wire [32*FE_CTL_N-1:0] reg_fe_ctl;
  wire [FE_CTL_N-1:0] reg_fe_ctl_wr;
  wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_cfg;
  wire [32*DEC_CTL_N-1:0] reg_dec_ctl;
  wire [DEC_CTL_N-1:0] reg_dec_ctl_wr;
  wire [32*PKD_MF_CFG_WORDS-1:0] reg_mf_cfg;
  wire [32*MF_CTL_N-1:0] reg_mf_ctl;
  wire [MF_CTL_N-1:0] reg_mf_ctl_wr;
  wire [32*PKD_STR_CFG_WORDS-1:0] reg_str_cfg;
  wire [32*STR_CTL_N-1:0] reg_str_ctl;
  wire [STR_CTL_N-1:0] reg_str_ctl_wr;
  wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_cfg;
  wire [32*FSC_CTL_N-1:0] reg_fsc_ctl;
  wire [FSC_CTL_N-1:0] reg_fsc_ctl_wr;
  wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_cfg;
  wire [32*SEQ_CTL_N-1:0] reg_seq_ctl;
  wire [SEQ_CTL_N-1:0] reg_seq_ctl_wr;
  wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg;
  wire [32*SPAD_CTL_N-1:0] reg_spad_ctl;
  wire [SPAD_CTL_N-1:0] reg_spad_ctl_wr;
  wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p0;
  wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p1;
  wire reg_frame_page;
  wire [32*DMAP_CTL_N-1:0] reg_dmap_ctl;
  wire [DMAP_CTL_N-1:0] reg_dmap_ctl_wr;
  wire reg_cmt_front;
  wire reg_cmt_frame;
  wire reg_cmt_seq;

  pkd_regs #(
      .LANES(LANES),
      .CNT_W(COUNTER_W)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .irq                  (irq),
      .reg_fe_cfg           (reg_fe_cfg),
      .reg_fe_ctl           (reg_fe_ctl),
      .reg_fe_ctl_wr        (reg_fe_ctl_wr),
      .fe_stat              ({(32 * FE_STAT_N) {1'b0}}),
      .reg_dec_cfg          (reg_dec_cfg),
      .reg_dec_ctl          (reg_dec_ctl),
      .reg_dec_ctl_wr       (reg_dec_ctl_wr),
      .dec_stat             ({(32 * DEC_STAT_N) {1'b0}}),
      .reg_mf_cfg           (reg_mf_cfg),
      .reg_mf_ctl           (reg_mf_ctl),
      .reg_mf_ctl_wr        (reg_mf_ctl_wr),
      .mf_stat              ({(32 * MF_STAT_N) {1'b0}}),
      .reg_str_cfg          (reg_str_cfg),
      .reg_str_ctl          (reg_str_ctl),
      .reg_str_ctl_wr       (reg_str_ctl_wr),
      .str_stat             ({(32 * STR_STAT_N) {1'b0}}),
      .reg_fsc_cfg          (reg_fsc_cfg),
      .reg_fsc_ctl          (reg_fsc_ctl),
      .reg_fsc_ctl_wr       (reg_fsc_ctl_wr),
      .fsc_stat             ({(32 * FSC_STAT_N) {1'b0}}),
      .reg_seq_cfg          (reg_seq_cfg),
      .reg_seq_ctl          (reg_seq_ctl),
      .reg_seq_ctl_wr       (reg_seq_ctl_wr),
      .seq_stat             ({(32 * SEQ_STAT_N) {1'b0}}),
      .reg_spad_cfg         (reg_spad_cfg),
      .reg_spad_ctl         (reg_spad_ctl),
      .reg_spad_ctl_wr      (reg_spad_ctl_wr),
      .spad_stat            ({(32 * SPAD_STAT_N) {1'b0}}),
      .reg_dmap_cfg_p0      (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1      (reg_dmap_cfg_p1),
      .reg_frame_page       (reg_frame_page),
      .reg_dmap_ctl         (reg_dmap_ctl),
      .reg_dmap_ctl_wr      (reg_dmap_ctl_wr),
      .dmap_stat            ({(32 * DMAP_STAT_N) {1'b0}}),
      .reg_cmt_front        (reg_cmt_front),
      .reg_cmt_frame        (reg_cmt_frame),
      .reg_cmt_seq          (reg_cmt_seq),
      .mf_blk               (1'b0),
      .fsc_frame_safe       (1'b0),
      .seq_idle             (1'b1),
      .fsc_frame_start      (1'b0),
      .fsc_frame_page       (1'b0),
      .dmap_frame_done      (1'b0),
      .dmap_frame_page      (1'b0),
      .fsc_frame_untaken    (1'b0),
      .fsc_untaken_page     (1'b0),
      `include "../common/pkd_regs_evt_conn.svh"
      .str_lock             (1'b0),
      .fsc_lock             (1'b0),
      .spad_bank_valid      (2'b00),
      .spad_load_busy       (1'b0)
  );

  `include "../common/pkd_axil_tasks.svh"

  // Watchdog
  initial begin
    repeat (MAX_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1, "watchdog");
  end

  task automatic fail(input string what);
    $display("TEST FAILED: %s", what);
    $fatal(1, "regs_saturate");
  endtask

  // Events of one source in one clock, by rate class, within what the source can report
  // Class 0 adds the most every clock, so a 3-bit source passes the top with a carry out, and class
  // 2 adds at most 1, so it lands on the top value exactly before it holds there. The input-idle
  // level toggles at random, because only its rises count.
  function automatic logic [PKD_EVT_W-1:0] draw_events(input integer source);
    int limit = src_limit(source);
    if (source == SRC_FE_IDLE) return PKD_EVT_W'($urandom_range(0, 1));
    case (source % 4)
      0: return PKD_EVT_W'(limit);
      1: return PKD_EVT_W'($urandom_range(0, limit));
      2: return PKD_EVT_W'($urandom_range(0, 1));
      default: return PKD_EVT_W'($urandom_range(0, (limit + 1) / 2));
    endcase
  endfunction

  function automatic logic [15:0] counter_addr(input integer counter);
    return COUNTER_BASE + 16'(4 * counter);
  endfunction

  // Saturating count of the events the block samples
  // A write with a strobe that issues in clock t clears its counter, which then starts from the
  // events of clock t + 2, so a clear that meets events loses none of them.
  logic [31:0] expected[PKD_CNT_N];
  int clear_at[PKD_CNT_N];
  longint total_events[PKD_CNT_N];
  bit events_on = 1'b0;
  int clock_count = 0;
  logic idle_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int counter = 0; counter < PKD_CNT_N; counter++) begin
        int added;
        logic [31:0] base;
        added = src_counter_events(src_evt, idle_before, counter);
        total_events[counter] += added;
        base = (clear_at[counter] == clock_count) ? 32'd0 : expected[counter];
        expected[counter] = (base + 32'(added) > COUNTER_FULL) ? COUNTER_FULL : base + 32'(added);
      end
      if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready &&
          s_axil_awaddr >= COUNTER_BASE && s_axil_awaddr < counter_addr(PKD_CNT_N) &&
          s_axil_wstrb != 4'b0000)
        clear_at[(s_axil_awaddr-COUNTER_BASE)/4] = clock_count + 2;
    end
    idle_before = rst_n && src_bit(src_evt, SRC_FE_IDLE);
    for (int source = 0; source < SRC_N; source++) begin
      src_evt[PKD_EVT_W*source+:PKD_EVT_W] <= events_on ? draw_events(source) : '0;
    end
    clock_count++;
  end

  // Stop the events and let the last ones reach the counters
  task automatic stop_events();
    events_on = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // Compare every counter with the model
  task automatic check_all(input string what);
    logic [31:0] value;
    for (int counter = 0; counter < PKD_CNT_N; counter++) begin
      axil_read_ok(counter_addr(counter), value);
      if (value !== expected[counter])
        fail($sformatf("%s: counter %0d reads 0x%08h, expected 0x%08h", what, counter, value,
                       expected[counter]));
    end
  endtask

  function automatic bit all_full();
    for (int counter = 0; counter < PKD_CNT_N; counter++)
      if (expected[counter] != COUNTER_FULL) return 1'b0;
    return 1'b1;
  endfunction

  logic [31:0] value;
  logic [1:0] resp;
  int clocks;
  int full_count;

  initial begin
    $display("regs_saturate: LANES=%0d, %0d counters of %0d bits", LANES, PKD_CNT_N, COUNTER_W);
    foreach (expected[counter]) begin
      expected[counter] = '0;
      clear_at[counter] = -1;
      total_events[counter] = 0;
    end
    axil_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    $display("phase: counters read zero after reset");
    check_all("after reset");

    $display("phase: partial counts");
    events_on = 1'b1;
    repeat (60) @(posedge clk);
    stop_events();
    check_all("partial count");
    full_count = 0;
    foreach (expected[counter]) if (expected[counter] == COUNTER_FULL) full_count++;
    $display("  every counter matches the model, %0d of %0d at the top", full_count, PKD_CNT_N);

    $display("phase: drive every counter past its top");
    events_on = 1'b1;
    clocks = 0;
    while (!all_full()) begin
      @(posedge clk);
      clocks++;
    end
    repeat (200) @(posedge clk);
    stop_events();
    check_all("saturated");
    foreach (total_events[counter])
      if (total_events[counter] <= longint'(COUNTER_FULL))
        fail($sformatf("counter %0d saw only %0d events", counter, total_events[counter]));
    $display("  all counters read 0x%08h, the last after %0d clocks of events", COUNTER_FULL,
             clocks);

    $display("phase: saturated counters hold under events and reads");
    events_on = 1'b1;
    repeat (2) check_all("held at the top");
    stop_events();
    check_all("held at the top");
    $display("  every counter stays at the top while events go on");

    $display("phase: writes without strobes leave the counters alone");
    for (int counter = 0; counter < PKD_CNT_N; counter++) begin
      axil_write(counter_addr(counter), 32'h0000_0000, 4'b0000, resp);
      if (resp !== PKD_RESP_OKAY) fail($sformatf("counter %0d write answered %0d", counter, resp));
    end
    check_all("after writes without strobes");
    $display("  every counter still at the top");

    $display("phase: clear each counter with one byte strobe");
    for (int counter = 0; counter < PKD_CNT_N; counter++) begin
      axil_write(counter_addr(counter), $urandom, 4'b0001 << (counter % 4), resp);
      if (resp !== PKD_RESP_OKAY) fail($sformatf("counter %0d clear answered %0d", counter, resp));
      axil_read_ok(counter_addr(counter), value);
      if (value !== 32'd0)
        fail($sformatf("counter %0d reads 0x%08h after its clear", counter, value));
      if (counter + 1 < PKD_CNT_N) begin
        axil_read_ok(counter_addr(counter + 1), value);
        if (value !== COUNTER_FULL)
          fail($sformatf("clear of counter %0d changed counter %0d to 0x%08h", counter,
                         counter + 1, value));
      end
    end
    check_all("after the clears");
    $display("  each clear zeroes its own counter and no other");

    $display("phase: count again after the clear");
    events_on = 1'b1;
    repeat (40) @(posedge clk);
    stop_events();
    check_all("count after the clear");
    $display("  every counter matches the model");

    $display("phase: saturate again and clear with events running");
    events_on = 1'b1;
    while (!all_full()) @(posedge clk);
    stop_events();
    check_all("saturated again");
    events_on = 1'b1;
    for (int counter = 0; counter < PKD_CNT_N; counter++) begin
      axil_write_ok(counter_addr(counter), 32'hFFFF_FFFF);
    end
    repeat (20) @(posedge clk);
    stop_events();
    check_all("clear under events");
    full_count = 0;
    foreach (expected[counter]) if (expected[counter] == COUNTER_FULL) full_count++;
    $display("  every counter matches the model, %0d of %0d back at the top", full_count,
             PKD_CNT_N);

    $display("  %0d writes and %0d reads", axil_writes, axil_reads);
    $display("TEST PASSED");
    $finish;
  end

endmodule
