// Interrupt status clear test

`timescale 1ns / 1ps

module tb_regs_irq_clear #(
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

  localparam logic [15:0] A_IRQ_STATUS = 16'(4 * PKD_GLB_IRQ_STATUS);
  localparam logic [15:0] A_IRQ_ENABLE = 16'(4 * PKD_GLB_IRQ_ENABLE);
  localparam logic [15:0] A_COMMIT = 16'(4 * PKD_GLB_COMMIT);
  localparam logic [15:0] A_DEC_CFG = 16'(PKD_BLK_DEC) << 9;
  localparam logic [31:0] IRQ_ALL = (32'd1 << PKD_IRQ_N) - 32'd1;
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

  // Unit levels and frame pulses
  // Timing lock is held high, so a one-clock low is a TIMING_LOST event. The FRAME safe point is
  // always present, so a FRAME commit waits only while frames of the other page are in flight.
  logic str_lock = 1'b1;
  logic fsc_frame_start = 1'b0;
  logic fsc_frame_page = 1'b0;
  logic dmap_frame_done = 1'b0;
  logic dmap_frame_page = 1'b0;

  pkd_regs #(
      .LANES(LANES)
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
      .fsc_frame_safe       (1'b1),
      .seq_idle             (1'b1),
      .fsc_frame_start      (fsc_frame_start),
      .fsc_frame_page       (fsc_frame_page),
      .dmap_frame_done      (dmap_frame_done),
      .dmap_frame_page      (dmap_frame_page),
      .fsc_frame_untaken    (1'b0),
      .fsc_untaken_page     (1'b0),
      `include "../common/pkd_regs_evt_conn.svh"
      .str_lock             (str_lock),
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
    $fatal(1, "regs_irq_clear");
  endtask

  string irq_names[PKD_IRQ_N] = '{
      "CMT_ERR",
      "FRAME_LOCK",
      "FRAME_LOST",
      "TIMING_LOST",
      "CYCLE_SLIP",
      "OVERFLOW",
      "LOAD_DONE",
      "LOAD_ERR",
      "LOAD_REFUSED",
      "CAP_DROP",
      "BUSY_CLEAR",
      "FALLBACK",
      "CAP_ERR",
      "SRC_DONE",
      "SRC_ERR",
      "SWAP_REFUSED",
      "AGC_RELEARN",
      "INPUT_IDLE"
  };

  // Note the clocks of status writes, source events and irq edges
  int clock_count = 0;
  int issue_clock = -1;
  int event_clock = -1;
  int event_count = 0;
  int rise_clock = -1;
  int fall_clock = -1;
  logic irq_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready &&
          s_axil_awaddr == A_IRQ_STATUS)
        issue_clock = clock_count;
      if (irq && !irq_q) rise_clock = clock_count;
      if (!irq && irq_q) fall_clock = clock_count;
      irq_q = irq;
    end
    clock_count++;
  end

  // Find the events of the clock ahead from the unit sources and the commit machinery
  // The commit events have no port, so they are read inside the block. The sample is taken at the
  // falling edge, when the values that the next rising edge takes are settled.
  logic idle_q = 1'b0;
  logic lock_q = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      idle_q = 1'b0;
      lock_q = 1'b0;
    end else begin
      if (src_irq_set(src_evt, idle_q, lock_q, str_lock) != '0 || u_regs.u_commit.cmt_refused ||
          u_regs.u_commit.cmt_busy_clear) begin
        event_clock = clock_count;
        event_count++;
      end
      idle_q = src_bit(src_evt, SRC_FE_IDLE);
      lock_q = str_lock;
    end
  end

  // Set one source to a drawn event count
  task automatic set_source(inout logic [PKD_EVT_W*SRC_N-1:0] values, input int source);
    values[PKD_EVT_W*source+:PKD_EVT_W] = PKD_EVT_W'($urandom_range(1, src_limit(source)));
  endtask

  // Fire the unit sources of the bits in mask for one clock
  // A bit with several sources takes the one that variant selects, so a sweep reaches all of them.
  task automatic pulse(input logic [PKD_IRQ_N-1:0] mask, input int variant);
    logic [PKD_EVT_W*SRC_N-1:0] values;
    logic lock;
    values = '0;
    lock   = 1'b1;
    for (int index = 0; index < PKD_IRQ_N; index++) begin
      if (!mask[index]) continue;
      case (index)
        PKD_IRQ_FRAME_LOCK: set_source(values, SRC_FSC_LOCK);
        PKD_IRQ_FRAME_LOST: set_source(values, SRC_FSC_UNLOCK);
        PKD_IRQ_TIMING_LOST: lock = 1'b0;
        PKD_IRQ_CYCLE_SLIP: set_source(values, SRC_FSC_CYCLE_SLIP);
        PKD_IRQ_OVERFLOW:
        case (variant % 3)
          0: set_source(values, SRC_SEQ_OVERFLOW);
          1: set_source(values, SRC_FSC_FRAME_DROP);
          default: set_source(values, SRC_SEQ_FRAME_DROP);
        endcase
        PKD_IRQ_LOAD_DONE: set_source(values, SRC_SPAD_IRQ_LOAD_DONE);
        PKD_IRQ_LOAD_ERR: set_source(values, SRC_SPAD_IRQ_LOAD_ERR);
        PKD_IRQ_LOAD_REFUSED: set_source(values, SRC_SPAD_IRQ_LOAD_REFUSED);
        PKD_IRQ_CAP_DROP: set_source(values, SRC_SPAD_IRQ_CAP_DROP);
        PKD_IRQ_FALLBACK: set_source(values, SRC_SEQ_FB_ENTRY);
        PKD_IRQ_CAP_ERR: set_source(values, SRC_SPAD_IRQ_CAP_ERR);
        PKD_IRQ_SRC_DONE: set_source(values, SRC_SPAD_IRQ_SRC_DONE);
        PKD_IRQ_SRC_ERR:
        if (variant % 2 == 0) set_source(values, SRC_SPAD_IRQ_SRC_ERR);
        else set_source(values, SRC_SEQ_SRC_ERR);
        PKD_IRQ_SWAP_REFUSED: set_source(values, SRC_SEQ_SWAP_REFUSED);
        PKD_IRQ_AGC_RELEARN: set_source(values, SRC_FE_RELEARN);
        PKD_IRQ_INPUT_IDLE: set_source(values, SRC_FE_IDLE);
        default: fail($sformatf("%s has no unit source", irq_names[index]));
      endcase
    end
    src_evt  <= values;
    str_lock <= lock;
    @(posedge clk);
    src_evt  <= '0;
    str_lock <= 1'b1;
  endtask

  // Wait for the next event and return after the edge that takes it
  task automatic wait_event(input int seen, input string what);
    for (int clock = 0; event_count == seen; clock++) begin
      if (clock > 40) fail($sformatf("no event after %s", what));
      @(posedge clk);
    end
  endtask

  // Refuse a FRONT commit, whose shadow holds five decimation stages
  task automatic commit_refused();
    int seen = event_count;
    axil_write_ok(A_COMMIT, 32'd1 << PKD_GRP_FRONT);
    wait_event(seen, "a refused commit");
  endtask

  // Hold a FRAME commit busy on one frame of the page it would overwrite
  task automatic hold_busy();
    logic [31:0] value;
    fsc_frame_page  <= !reg_frame_page;
    fsc_frame_start <= 1'b1;
    @(posedge clk);
    fsc_frame_start <= 1'b0;
    axil_write_ok(A_COMMIT, 32'd1 << PKD_GRP_FRAME);
    repeat (6) @(posedge clk);
    axil_read_ok(16'(4 * PKD_GLB_COMMIT_STATUS), value);
    if (!value[PKD_GLB_CST_BUSY_LSB] || value[PKD_GLB_CST_ERR_FRAME_LSB+:PKD_GLB_CST_ERR_W] != 0)
      fail($sformatf("FRAME commit not held busy, COMMIT_STATUS 0x%08h", value));
  endtask

  // Finish the frame that holds the commit, which clears BUSY
  task automatic finish_frame();
    dmap_frame_page <= !reg_frame_page;
    dmap_frame_done <= 1'b1;
    @(posedge clk);
    dmap_frame_done <= 1'b0;
  endtask

  // Raise one bit from its source
  task automatic raise(input int index, input int variant);
    int seen = event_count;
    case (index)
      PKD_IRQ_CMT_ERR: commit_refused();
      PKD_IRQ_BUSY_CLEAR: begin
        hold_busy();
        seen = event_count;
        finish_frame();
        wait_event(seen, "a finished frame");
      end
      default: pulse(PKD_IRQ_N'(1) << index, variant);
    endcase
  endtask

  // Raise two bits in one clock, or one after the other when one has no unit source
  task automatic raise_pair(input int index, input int other);
    if (index == PKD_IRQ_CMT_ERR || index == PKD_IRQ_BUSY_CLEAR ||
        other == PKD_IRQ_CMT_ERR || other == PKD_IRQ_BUSY_CLEAR) begin
      raise(other, 0);
      raise(index, 0);
    end else begin
      pulse((PKD_IRQ_N'(1) << index) | (PKD_IRQ_N'(1) << other), 0);
    end
  endtask

  // Read the status word and compare it whole
  task automatic expect_status(input logic [31:0] expected, input string what);
    logic [31:0] value;
    axil_read_ok(A_IRQ_STATUS, value);
    if (value !== expected)
      fail($sformatf("%s: IRQ_STATUS reads 0x%05h, expected 0x%05h", what, value, expected));
  endtask

  // Clear a bit with a write that issues near a new event of its source
  int fewest_gap = 1000;
  int most_gap = -1000;
  bit met_before = 1'b0;
  bit met_landing = 1'b0;
  int bit_fewest;
  int bit_most;

  task automatic clear_near_event(input int index, input int offset);
    logic [1:0] resp;
    int gap;
    bit kept;
    case (index)
      // The refusal is decided seven clocks after the COMMIT write issues
      PKD_IRQ_CMT_ERR: begin
        axil_write_ok(A_COMMIT, 32'd1 << PKD_GRP_FRONT);
        repeat (offset + 3) @(posedge clk);
        axil_write(A_IRQ_STATUS, 32'd1 << index, 4'hF, resp);
      end
      PKD_IRQ_BUSY_CLEAR: begin
        hold_busy();
        fork
          begin
            if (offset < 0) repeat (-offset) @(posedge clk);
            axil_write(A_IRQ_STATUS, 32'd1 << index, 4'hF, resp);
          end
          begin
            if (offset > 0) repeat (offset) @(posedge clk);
            finish_frame();
          end
        join
      end
      default: begin
        fork
          begin
            if (offset < 0) repeat (-offset) @(posedge clk);
            axil_write(A_IRQ_STATUS, 32'd1 << index, 4'hF, resp);
          end
          begin
            if (offset > 0) repeat (offset) @(posedge clk);
            pulse(PKD_IRQ_N'(1) << index, offset + 3);
          end
        join
      end
    endcase
    repeat (4) @(posedge clk);
    if (resp !== PKD_RESP_OKAY) fail("IRQ_STATUS write refused");

    // A clear issued in clock t lands in clock t + 3, and an event in clock t + 2 sets its bit in
    // that same clock, so the bit stays set for an event two or more clocks after the issue.
    gap = event_clock - issue_clock;
    if (gap < fewest_gap) fewest_gap = gap;
    if (gap > most_gap) most_gap = gap;
    if (gap < bit_fewest) bit_fewest = gap;
    if (gap > bit_most) bit_most = gap;
    if (gap == 1) met_before = 1'b1;
    if (gap == 2) met_landing = 1'b1;
    kept = (gap >= 2);
    expect_status(kept ? 32'd1 << index : 32'd0,
                  $sformatf("%s, event %0d clocks after the clear issued", irq_names[index], gap));
    if (kept) begin
      axil_write_ok(A_IRQ_STATUS, 32'd1 << index);
      expect_status(32'd0, "second clear");
    end
  endtask

  int neighbour;

  initial begin
    $display("regs_irq_clear: LANES=%0d, %0d interrupt sources", LANES, PKD_IRQ_N);
    axil_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    expect_status(32'd0, "after reset");

    // Give the FRONT shadow five decimation stages, so every FRONT commit is refused
    axil_write_ok(A_DEC_CFG, 32'(5) << PKD_DEC_STAGES_LSB);

    for (int index = 0; index < PKD_IRQ_N; index++) begin
      $display("phase: bit %0d (%s)", index, irq_names[index]);
      neighbour = (index + 1) % PKD_IRQ_N;

      // Raise the bit and a neighbour with only the bit enabled
      axil_write_ok(A_IRQ_ENABLE, 32'd1 << index);
      raise_pair(index, neighbour);
      repeat (4) @(posedge clk);
      if (rise_clock != event_clock + 2)
        fail($sformatf("%s: irq rose %0d clocks after the event", irq_names[index],
                       rise_clock - event_clock));
      expect_status((32'd1 << index) | (32'd1 << neighbour), "raised");
      $display("  set by its source, irq rises two clocks after the event");

      // Write zeros to the bit and ones to every other bit
      axil_write_ok(A_IRQ_STATUS, IRQ_ALL & ~(32'd1 << index) & ~(32'd1 << neighbour));
      expect_status((32'd1 << index) | (32'd1 << neighbour), "after a write of zeros");
      if (!irq) fail($sformatf("%s: irq fell on a write of zero", irq_names[index]));

      // Clear the bit alone
      axil_write_ok(A_IRQ_STATUS, 32'd1 << index);
      repeat (2) @(posedge clk);
      if (irq) fail($sformatf("%s: irq still high after the clear", irq_names[index]));
      if (fall_clock != issue_clock + 4)
        fail($sformatf("%s: irq fell %0d clocks after the clear issued", irq_names[index],
                       fall_clock - issue_clock));
      expect_status(32'd1 << neighbour, "after the clear");
      axil_write_ok(A_IRQ_STATUS, 32'd1 << neighbour);
      expect_status(32'd0, "after the neighbour's clear");
      axil_write_ok(A_IRQ_ENABLE, 32'd0);
      $display("  cleared by a write of 1, other bits kept, irq falls four clocks after the issue");

      // Clear the set bit while its source fires again
      met_before  = 1'b0;
      met_landing = 1'b0;
      bit_fewest  = 1000;
      bit_most    = -1000;
      for (int offset = -3; offset <= 5; offset++) begin
        raise(index, offset + 3);
        repeat (2) @(posedge clk);
        clear_near_event(index, offset);
      end
      if (!met_before || !met_landing)
        fail($sformatf("%s: no clear met an event in the clock before or of its landing",
                       irq_names[index]));
      $display("  a new event wins over a clear that lands in its clock (events %0d to %0d later)",
               bit_fewest, bit_most);
    end

    $display("  events from %0d to %0d clocks after the clear issued", fewest_gap, most_gap);
    $display("  %0d writes and %0d reads", axil_writes, axil_reads);
    $display("TEST PASSED");
    $finish;
  end

endmodule
