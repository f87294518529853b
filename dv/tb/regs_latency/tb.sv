// Register block read latency test

module tb_regs_latency #(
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

  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;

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

  // Block bases
  localparam logic [15:0] BASE_GLB = 16'h0000;
  localparam logic [15:0] BASE_FSC = 16'h0A00;
  localparam logic [15:0] BASE_SEQ = 16'h0C00;
  localparam logic [15:0] BASE_SPAD = 16'h0E00;
  localparam logic [15:0] BASE_DMAP = 16'h1000;
  localparam logic [15:0] BASE_CNT = 16'h1200;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_CST = 16'h0010;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0014;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0018;
  localparam logic [15:0] A_STATUS = 16'h001C;


  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // Bus
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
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

  logic [32*FE_STAT_N-1:0] fe_stat = '0;
  logic [32*DEC_STAT_N-1:0] dec_stat = '0;
  logic [32*MF_STAT_N-1:0] mf_stat = '0;
  logic [32*STR_STAT_N-1:0] str_stat = '0;
  logic [32*FSC_STAT_N-1:0] fsc_stat;
  logic [32*SEQ_STAT_N-1:0] seq_stat = '0;
  logic [32*SPAD_STAT_N-1:0] spad_stat = '0;
  logic [32*DMAP_STAT_N-1:0] dmap_stat = '0;
  logic mf_blk = 1'b0;
  logic fsc_frame_safe = 1'b0;
  logic seq_idle = 1'b0;
  logic fsc_frame_start = 1'b0;
  logic fsc_frame_page = 1'b0;
  logic dmap_frame_done = 1'b0;
  logic dmap_frame_page = 1'b0;
  logic fsc_frame_untaken = 1'b0;
  logic fsc_untaken_page = 1'b0;
  logic str_lock = 1'b0;
  logic fsc_lock = 1'b0;
  logic [1:0] spad_bank_valid = 2'b00;
  logic spad_load_busy = 1'b0;

  pkd_regs #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (3'b000),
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
      .s_axil_arprot        (3'b000),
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
      .fe_stat              (fe_stat),
      .reg_dec_cfg          (reg_dec_cfg),
      .reg_dec_ctl          (reg_dec_ctl),
      .reg_dec_ctl_wr       (reg_dec_ctl_wr),
      .dec_stat             (dec_stat),
      .reg_mf_cfg           (reg_mf_cfg),
      .reg_mf_ctl           (reg_mf_ctl),
      .reg_mf_ctl_wr        (reg_mf_ctl_wr),
      .mf_stat              (mf_stat),
      .reg_str_cfg          (reg_str_cfg),
      .reg_str_ctl          (reg_str_ctl),
      .reg_str_ctl_wr       (reg_str_ctl_wr),
      .str_stat             (str_stat),
      .reg_fsc_cfg          (reg_fsc_cfg),
      .reg_fsc_ctl          (reg_fsc_ctl),
      .reg_fsc_ctl_wr       (reg_fsc_ctl_wr),
      .fsc_stat             (fsc_stat),
      .reg_seq_cfg          (reg_seq_cfg),
      .reg_seq_ctl          (reg_seq_ctl),
      .reg_seq_ctl_wr       (reg_seq_ctl_wr),
      .seq_stat             (seq_stat),
      .reg_spad_cfg         (reg_spad_cfg),
      .reg_spad_ctl         (reg_spad_ctl),
      .reg_spad_ctl_wr      (reg_spad_ctl_wr),
      .spad_stat            (spad_stat),
      .reg_dmap_cfg_p0      (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1      (reg_dmap_cfg_p1),
      .reg_frame_page       (reg_frame_page),
      .reg_dmap_ctl         (reg_dmap_ctl),
      .reg_dmap_ctl_wr      (reg_dmap_ctl_wr),
      .dmap_stat            (dmap_stat),
      .reg_cmt_front        (reg_cmt_front),
      .reg_cmt_frame        (reg_cmt_frame),
      .reg_cmt_seq          (reg_cmt_seq),
      .mf_blk               (mf_blk),
      .fsc_frame_safe       (fsc_frame_safe),
      .seq_idle             (seq_idle),
      .fsc_frame_start      (fsc_frame_start),
      .fsc_frame_page       (fsc_frame_page),
      .dmap_frame_done      (dmap_frame_done),
      .dmap_frame_page      (dmap_frame_page),
      .fsc_frame_untaken    (fsc_frame_untaken),
      .fsc_untaken_page     (fsc_untaken_page),
      `include "../common/pkd_regs_evt_conn.svh"
      .str_lock             (str_lock),
      .fsc_lock             (fsc_lock),
      .spad_bank_valid      (spad_bank_valid),
      .spad_load_busy       (spad_load_busy)
  );

  localparam logic [15:0] A_FSC_STATE = BASE_FSC + 16'h0180;
  localparam logic [15:0] A_SRC_BASE = BASE_SPAD + 16'h000C;
  localparam logic [15:0] A_SRC_COUNT = BASE_SPAD + 16'h0010;
  localparam logic [15:0] A_LOAD_ADDR = BASE_SPAD + 16'h0100;
  localparam logic [15:0] A_UNMAPPED = 16'hFE00;
  localparam integer READ_CLOCKS = 4;
  localparam integer WRITE_CLOCKS = 3;
  localparam integer READ_SLOTS = 5;
  localparam integer SEQ_BIT = 2;

  // The frame unit's state word counts clocks, so a read shows the clock in which it was sampled
  assign fsc_stat = {{(32 * (FSC_STAT_N - 1)) {1'b0}}, 32'(cyc)};

  task automatic fail(input string what);
    $display("TEST FAILED: %s (cycle %0d)", what, cyc);
    $fatal(1);
  endtask

  // Watchdog
  initial begin
    #2000000;
    fail("watchdog");
  end

  // Read monitor with a model of the issue rule and the response order
  int ar_start[$];
  int issue_at[$];
  int latencies[$];
  int read_start[$];
  logic [31:0] read_data[$];
  int head_since = 0;
  int last_pop = -100;
  int outstanding = 0;
  int waiting = 0;
  int fewest = 1000;
  int most = 0;
  bit ar_pending = 1'b0;
  bit rvalid_q = 1'b0;
  bit r_fire_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_start.delete();
      issue_at.delete();
      outstanding = 0;
      waiting = 0;
      ar_pending = 1'b0;
      rvalid_q = 1'b0;
      r_fire_q = 1'b0;
    end else begin
      // Note the first clock of each request and its handshake
      if (s_axil_arvalid && !ar_pending) begin
        ar_start.push_back(cyc);
        ar_pending = 1'b1;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_pending = 1'b0;
        waiting++;
      end

      // Issue while fewer than five responses are outstanding
      if (waiting > 0 && outstanding < READ_SLOTS) begin
        issue_at.push_back(cyc);
        waiting--;
        outstanding++;
      end

      // Note the first clock of the response at the head
      if (s_axil_rvalid && (!rvalid_q || r_fire_q)) head_since = cyc;
      rvalid_q = s_axil_rvalid;
      r_fire_q = s_axil_rvalid && s_axil_rready;

      // Compare a taken response with the rule
      if (s_axil_rvalid && s_axil_rready) begin
        int start;
        int expected;
        int latency;
        start = ar_start.pop_front();
        expected = issue_at.pop_front() + READ_CLOCKS;
        if (last_pop + 1 > expected) expected = last_pop + 1;
        if (head_since != expected)
          fail($sformatf("rvalid in cycle %0d, the issue rule gives %0d", head_since, expected));
        latency = head_since - start;
        latencies.push_back(latency);
        read_start.push_back(start);
        read_data.push_back(s_axil_rdata);
        if (latency < fewest) fewest = latency;
        if (latency > most) most = latency;
        last_pop = cyc;
        outstanding--;
      end
    end
  end

  // Write monitor, response clock of the last write
  int aw_start = 0;
  int last_write_latency = 0;
  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_wvalid && s_axil_awready && s_axil_wready) aw_start = cyc;
    if (s_axil_bvalid && s_axil_bready) last_write_latency = cyc - aw_start;
  end

  // Drive one read and wait for its response, sampling between edges
  task automatic read_word(input logic [15:0] addr, output logic [31:0] data,
                           output int latency);
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    @(negedge clk);
    s_axil_rready = 1'b0;
    data = read_data[$];
    latency = latencies[$];
  endtask

  task automatic expect_read(input logic [15:0] addr, input int clocks, input string what,
                             output logic [31:0] data);
    int latency;
    read_word(addr, data, latency);
    if (latency != clocks)
      fail($sformatf("%s: ARVALID to RVALID %0d clocks, expected %0d", what, latency, clocks));
    $display("  %s at 0x%04h: ARVALID to RVALID %0d clocks", what, addr, latency);
  endtask

  // Back-to-back writes and reads, one of each per clock
  logic [15:0] stream_waddr[$];
  logic [31:0] stream_wdata[$];
  logic [15:0] stream_raddr[$];
  logic [ 1:0] stream_wresp[$];
  logic [31:0] stream_rdata[$];

  task automatic run_stream(input string what);
    int sent;
    int total;
    int first;
    total = stream_raddr.size();
    first = latencies.size();
    stream_wresp.delete();
    stream_rdata.delete();
    sent = 0;
    @(negedge clk);
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    while (stream_wresp.size() < total || stream_rdata.size() < total) begin
      if (s_axil_bvalid) stream_wresp.push_back(s_axil_bresp);
      if (s_axil_rvalid) stream_rdata.push_back(s_axil_rdata);
      if (sent < total) begin
        s_axil_awaddr  = stream_waddr[sent];
        s_axil_wdata   = stream_wdata[sent];
        s_axil_wstrb   = 4'hF;
        s_axil_awvalid = 1'b1;
        s_axil_wvalid  = 1'b1;
        s_axil_araddr  = stream_raddr[sent];
        s_axil_arvalid = 1'b1;
        if (!(s_axil_awready && s_axil_wready && s_axil_arready)) fail("stream stalled");
        sent++;
      end else begin
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
        s_axil_arvalid = 1'b0;
      end
      @(negedge clk);
    end
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    for (int k = first; k < latencies.size(); k++)
      if (latencies[k] != READ_CLOCKS)
        fail($sformatf("%s: read %0d took %0d clocks", what, k - first, latencies[k]));
    $display("  %s: %0d writes and %0d reads one per clock, every read after 4 clocks", what,
             total, total);
  endtask

  logic [31:0] value;
  int latency;
  int polls;

  initial begin
    $display("regs_latency: LANES=%0d", LANES);
    seq_idle = 1'b1;
    repeat (5) @(posedge clk);

    // A read offered in the first clock after reset waits one clock for ARREADY
    $display("phase: read at reset release");
    @(negedge clk);
    rst_n = 1'b1;
    s_axil_araddr = A_FSC_STATE;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    if (s_axil_arready) fail("ARREADY high in the first clock after reset");
    @(negedge clk);
    if (!s_axil_arready) fail("ARREADY low in the second clock after reset");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    @(negedge clk);
    s_axil_rready = 1'b0;
    if (latencies[$] != READ_CLOCKS + 1)
      fail($sformatf("read at reset release took %0d clocks", latencies[$]));
    $display("  ARVALID to RVALID %0d clocks", latencies[$]);

    $display("phase: idle reads of every block kind");
    expect_read(A_FSC_STATE, READ_CLOCKS, "frame unit state", value);
    if (value != 32'(read_start[$] + 2))
      fail($sformatf("status sampled in cycle %0d", value));
    $display("  status sampled two clocks after ARVALID");
    expect_read(A_STATUS, READ_CLOCKS, "global status", value);
    expect_read(BASE_GLB, READ_CLOCKS, "identity", value);
    expect_read(A_SRC_BASE, READ_CLOCKS, "configuration", value);
    expect_read(A_LOAD_ADDR, READ_CLOCKS, "control", value);
    expect_read(BASE_CNT + 16'h0004, READ_CLOCKS, "counter", value);
    expect_read(A_UNMAPPED, READ_CLOCKS, "unmapped block", value);

    $display("phase: write and read of one address in one clock");
    stream_waddr = '{A_SRC_BASE};
    stream_wdata = '{32'h0001_2340};
    stream_raddr = '{A_SRC_BASE};
    run_stream("same address");
    if (stream_wresp[0] !== PKD_RESP_OKAY) fail("same-clock write refused");
    if (stream_rdata[0] !== 32'h0000_0000)
      fail($sformatf("same-clock read returned %08h, not the old value", stream_rdata[0]));
    if (last_write_latency != WRITE_CLOCKS)
      fail($sformatf("write answered after %0d clocks", last_write_latency));
    $display("  the read returns the old value, the write is answered after 3 clocks");
    expect_read(A_SRC_BASE, READ_CLOCKS, "read after the write", value);
    if (value !== 32'h0001_2340) fail("read after the write missed it");

    $display("phase: two writes to a shadow and its commit, one per clock, reads beside them");
    stream_waddr = '{A_SRC_BASE, A_SRC_BASE, A_COMMIT, A_SRC_BASE, A_SRC_COUNT};
    stream_wdata = '{32'h0AAA_AA40, 32'h0BBB_BB80, 32'(1 << SEQ_BIT), 32'h0CCC_CCC0, 32'h0000_0007};
    stream_raddr = '{A_SRC_BASE, A_SRC_BASE, A_SRC_BASE, A_SRC_BASE, A_SRC_BASE};
    run_stream("shadow and commit");
    if (stream_wresp[0] !== PKD_RESP_OKAY || stream_wresp[1] !== PKD_RESP_OKAY ||
        stream_wresp[2] !== PKD_RESP_OKAY)
      fail("shadow writes or commit refused");
    if (stream_wresp[3] !== PKD_RESP_SLVERR || stream_wresp[4] !== PKD_RESP_SLVERR)
      fail("shadow write after the commit request not refused");
    if (stream_rdata[0] !== 32'h0001_2340 || stream_rdata[1] !== 32'h0AAA_AA40 ||
        stream_rdata[2] !== 32'h0BBB_BB80 || stream_rdata[3] !== 32'h0BBB_BB80 ||
        stream_rdata[4] !== 32'h0BBB_BB80)
      fail($sformatf("shadow reads %08h %08h %08h %08h %08h", stream_rdata[0], stream_rdata[1],
                     stream_rdata[2], stream_rdata[3], stream_rdata[4]));
    $display("  each read returns the writes of earlier clocks, writes after COMMIT refused");
    polls = 0;
    do begin
      read_word(A_COMMIT, value, latency);
      polls++;
      if (polls > 20) fail("SEQ commit did not complete");
    end while (value[SEQ_BIT]);
    if (reg_spad_cfg[32*3+:32] !== 32'h0BBB_BB80) fail("active copy did not take the second write");
    $display("  the active copy holds the second write after the commit");

    $display("phase: reads beside writes to the same block");
    stream_waddr.delete();
    stream_wdata.delete();
    stream_raddr.delete();
    for (int k = 0; k < 12; k++) begin
      stream_waddr.push_back(BASE_DMAP + 16'(4 * k));
      stream_wdata.push_back(32'h5A00_0000 + 32'(k));
      stream_raddr.push_back((k % 3 == 0) ? A_FSC_STATE : BASE_DMAP + 16'(4 * k));
    end
    run_stream("one block");

    $display("phase: read responses held back");
    polls = latencies.size();
    @(negedge clk);
    s_axil_rready  = 1'b0;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = A_FSC_STATE;
    latency = 0;
    while (latency < READ_SLOTS + 1) begin
      if (s_axil_arready) latency++;
      @(negedge clk);
    end
    repeat (3) begin
      if (s_axil_arready) fail("ARREADY high with five responses and one read waiting");
      @(negedge clk);
    end
    s_axil_rready = 1'b1;
    while (s_axil_arready !== 1'b1) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    repeat (20) @(negedge clk);
    s_axil_rready = 1'b0;
    if (latencies.size() - polls != READ_SLOTS + 2) fail("held-back reads not all answered");
    $display("  %0d reads answered in the order and clock of the issue rule, the last after %0d clocks",
             latencies.size() - polls, latencies[$]);

    $display("phase: idle read after the traffic");
    expect_read(A_FSC_STATE, READ_CLOCKS, "frame unit state", value);

    $display("  %0d reads, ARVALID to RVALID fewest %0d and most %0d clocks", latencies.size(),
             fewest, most);
    $display("TEST PASSED");
    $finish;
  end

endmodule
