// Demapper waits for a descriptor decided late

module tb_fsc_desc;

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer CFG_W = 32 * PKD_DMAP_CFG_WORDS;
  localparam integer TDATA_W = 8 * ((36 * LANES + 7) / 8);
  localparam integer TUSER_W = 2 * LANES + 5;
  localparam integer UW_LEN = 64;
  localparam integer HDR_LEN = 20;
  localparam integer DATA_LEN = 96;
  localparam integer HOLD = 400;
  localparam integer WATCHDOG = 20000;
  localparam integer OLD_MODE = 0;
  localparam integer NEW_MODE = 13;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic pp_eq_valid = 1'b0;
  wire dmap_eq_ready;
  logic [CNT_W-1:0] pp_eq_cnt = '0;
  logic [8*LANES-1:0] pp_eq_i = '0;
  logic [8*LANES-1:0] pp_eq_q = '0;
  logic [LANES-1:0] pp_eq_erase = '0;
  logic [2*LANES-1:0] pp_eq_type = '0;
  logic [4*LANES-1:0] pp_eq_desc = '0;
  logic [LANES-1:0] pp_eq_bank = '0;
  logic [LANES-1:0] pp_eq_fstart = '0;
  logic [LANES-1:0] pp_eq_flast = '0;
  logic [LANES-1:0] pp_eq_wlast = '0;
  logic [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab = '0;
  logic [CFG_W-1:0] cfg_p0 = PKD_DMAP_CFG_RESET;
  logic [CFG_W-1:0] cfg_p1 = PKD_DMAP_CFG_RESET;
  logic [31:0] reg_dmap_ctl = '0;
  logic [0:0] reg_dmap_ctl_wr = '0;
  wire [63:0] dmap_stat;
  wire m_axis_llr_tvalid;
  logic m_axis_llr_tready = 1'b1;
  wire [TDATA_W-1:0] m_axis_llr_tdata;
  wire [TUSER_W-1:0] m_axis_llr_tuser;
  wire m_axis_llr_tlast;
  wire dmap_dist_valid;
  wire dmap_dist_bank;
  wire [23:0] dmap_dist_sum;
  wire [5:0] dmap_dist_cnt;
  wire dmap_frame_done;
  wire dmap_frame_page;
  wire [3:0] dmap_frame_desc;
  wire [2:0] dmap_evt_erased;
  wire [2:0] dmap_evt_frames;

  pkd_dmap #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pp_eq_valid      (pp_eq_valid),
      .dmap_eq_ready    (dmap_eq_ready),
      .pp_eq_cnt        (pp_eq_cnt),
      .pp_eq_i          (pp_eq_i),
      .pp_eq_q          (pp_eq_q),
      .pp_eq_erase      (pp_eq_erase),
      .pp_eq_type       (pp_eq_type),
      .pp_eq_desc       (pp_eq_desc),
      .pp_eq_bank       (pp_eq_bank),
      .pp_eq_fstart     (pp_eq_fstart),
      .pp_eq_flast      (pp_eq_flast),
      .pp_eq_wlast      (pp_eq_wlast),
      .fsc_desc_tab     (fsc_desc_tab),
      .reg_dmap_cfg_p0  (cfg_p0),
      .reg_dmap_cfg_p1  (cfg_p1),
      .reg_cmt_frame    (1'b0),
      .reg_frame_page   (1'b0),
      .reg_dmap_ctl     (reg_dmap_ctl),
      .reg_dmap_ctl_wr  (reg_dmap_ctl_wr),
      .dmap_stat        (dmap_stat),
      .fsc_nvar         (16'd40),
      .fsc_nvar_valid   (1'b0),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .dmap_dist_valid  (dmap_dist_valid),
      .dmap_dist_bank   (dmap_dist_bank),
      .dmap_dist_sum    (dmap_dist_sum),
      .dmap_dist_cnt    (dmap_dist_cnt),
      .dmap_frame_done  (dmap_frame_done),
      .dmap_frame_page  (dmap_frame_page),
      .dmap_frame_desc  (dmap_frame_desc),
      .dmap_evt_erased  (dmap_evt_erased),
      .dmap_evt_frames  (dmap_evt_frames)
  );

  int cycle = 0;
  int errors = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Entry of a frame, with the header still pending or decided
  function automatic logic [PKD_DESC_W-1:0] entry(input int frame, input int mode,
                                                  input int modulation, input bit pending);
    logic [PKD_DESC_W-1:0] e;
    e = '0;
    e[PKD_DESC_FRAME_LSB+:16] = 16'(frame);
    e[PKD_DESC_MODE_LSB+:4] = 4'(mode);
    e[PKD_DESC_MOD_LSB+:2] = 2'(modulation);
    e[PKD_DESC_PEND_LSB] = pending;
    return e;
  endfunction

  // Clock of the latest LLR beat that starts a frame, and the clocks from a beat's offer to its LLRs
  localparam int PIPE_CLOCKS = 17;
  int first_out_clock = -1;

  always @(posedge clk) begin
    if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tuser[2*LANES]) begin
      first_out_clock <= cycle;
    end
  end

  // Send one frame as beats of up to LANES symbols, one window of the same descriptor
  task automatic send_frame(input int desc, input int first_data_hold);
    int total;
    int pos;
    int n;
    int stalled;
    int data_offered;
    total = UW_LEN + HDR_LEN + DATA_LEN;
    pos = 0;
    stalled = 0;
    data_offered = -1;
    while (pos < total) begin
      n = (total - pos < LANES) ? total - pos : LANES;
      @(negedge clk);
      pp_eq_valid = 1'b1;
      pp_eq_cnt = CNT_W'(n);
      pp_eq_fstart = '0;
      pp_eq_flast = '0;
      pp_eq_wlast = '0;
      for (int l = 0; l < LANES; l++) begin
        int p;
        p = pos + l;
        pp_eq_desc[4*l+:4] = 4'(desc);
        pp_eq_type[2*l+:2] = (p < UW_LEN) ? PKD_TYPE_UW : (p < UW_LEN + HDR_LEN) ? PKD_TYPE_HDR
            : PKD_TYPE_DATA;
        // Symbol on the outer 32APSK ring, far from every QPSK decision boundary
        pp_eq_i[8*l+:8] = 8'sd60;
        pp_eq_q[8*l+:8] = 8'sd20;
        if (p == 0) pp_eq_fstart[l] = 1'b1;
        if (p == total - 1) pp_eq_flast[l] = 1'b1;
        if (l == n - 1) pp_eq_wlast[l] = 1'b1;
      end
      if (data_offered < 0 && pos + n > UW_LEN + HDR_LEN) data_offered = cycle;
      @(posedge clk);
      while (!dmap_eq_ready) begin
        if (pos < UW_LEN + HDR_LEN - LANES) fail("a unique-word or header beat was held");
        @(posedge clk);
      end
      pos += n;
    end
    @(negedge clk);
    pp_eq_valid = 1'b0;

    // Take the hold from the first LLR beat of the frame, because held beats wait in the buffer
    while (first_out_clock < data_offered) begin
      if (cycle > data_offered + 4000) fail("no LLR beat of the frame");
      @(negedge clk);
    end
    stalled = first_out_clock - data_offered - PIPE_CLOCKS;
    $display("clock %0d: frame with descriptor %0d sent, %0d clocks held", cycle, desc, stalled);
    if (first_data_hold >= 0 && stalled < first_data_hold - 8)
      fail($sformatf("held %0d clocks, expected about %0d", stalled, first_data_hold));
    // A frame with a decided header may only queue behind the drain of the frame before it
    if (first_data_hold < 0 && stalled > (UW_LEN + HDR_LEN + DATA_LEN) / LANES + 8)
      fail("a frame with a decided header was held");
  endtask

  // Write the decided descriptor HOLD clocks after the first data beat is offered
  bit release_armed = 1'b0;
  int release_at = 0;

  always @(posedge clk) begin
    if (release_armed && cycle >= release_at) begin
      fsc_desc_tab[2*PKD_DESC_W+:PKD_DESC_W] <= entry(18, NEW_MODE, PKD_MOD_32APSK, 1'b0);
      release_armed <= 1'b0;
      $display("clock %0d: header of descriptor 2 decided, mode %0d", cycle, NEW_MODE);
    end
  end

  // Check every output beat against the mode its frame must read
  int beats_out = 0;
  int frames_out = 0;
  int expect_mode[$];
  int done_expect[$];
  int wide_llrs = 0;

  always @(posedge clk) begin
    if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready) begin
      int mode;
      mode = int'(m_axis_llr_tuser[2*LANES+1+:4]);
      if (expect_mode.size() == 0) fail("beat with no frame expected");
      if (mode != expect_mode[0]) begin
        $display("beat %0d: mode %0d, expected %0d", beats_out, mode, expect_mode[0]);
        errors++;
      end
      for (int s = 0; s < LANES; s++) begin
        if (m_axis_llr_tuser[s]) begin
          if (m_axis_llr_tdata[36*s+30+:6] != 0) errors++;
          if (expect_mode[0] == NEW_MODE && m_axis_llr_tdata[36*s+12+:18] != 0) wide_llrs++;
        end
      end
      beats_out++;
      if (m_axis_llr_tlast) begin
        void'(expect_mode.pop_front());
        frames_out++;
      end
    end
    if (rst_n && dmap_frame_done) begin
      if (done_expect.size() == 0) fail("frame done with none expected");
      if (int'(dmap_frame_desc) != done_expect[0]) begin
        $display("frame done names descriptor %0d, expected %0d", dmap_frame_desc, done_expect[0]);
        errors++;
      end
      void'(done_expect.pop_front());
    end
  end

  initial begin
    // Entry 1 is a decided QPSK frame, entry 2 still holds a QPSK frame of 16 frames ago and is
    // pending for the new frame
    fsc_desc_tab[1*PKD_DESC_W+:PKD_DESC_W] = entry(17, OLD_MODE, PKD_MOD_QPSK, 1'b0);
    fsc_desc_tab[2*PKD_DESC_W+:PKD_DESC_W] = entry(2, OLD_MODE, PKD_MOD_QPSK, 1'b1);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (300) @(posedge clk);
    if (dmap_stat[PKD_DMAP_BUILD_BUSY_LSB]) fail("constellation builder still busy");
    $display("clock %0d: QPSK frame on a decided descriptor", cycle);
    expect_mode.push_back(OLD_MODE);
    done_expect.push_back(1);
    send_frame(1, -1);
    $display("clock %0d: 32APSK frame whose header is decided %0d clocks late", cycle, HOLD);
    expect_mode.push_back(NEW_MODE);
    done_expect.push_back(2);
    release_at = cycle + HOLD + (UW_LEN + HDR_LEN) / LANES;
    release_armed = 1'b1;
    send_frame(2, HOLD);
    expect_mode.push_back(NEW_MODE);
    done_expect.push_back(2);
    send_frame(2, -1);
    repeat (200) @(posedge clk);
    if (frames_out != 3) fail($sformatf("%0d frames out, expected 3", frames_out));
    if (done_expect.size() != 0) fail("a frame done pulse is missing");
    if (wide_llrs == 0) fail("no 32APSK LLR beyond the QPSK bits");
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display(
        "%0d beats in 3 frames, every beat with its frame's own mode, %0d symbols with 32APSK bits",
        beats_out, wide_llrs);
    $display("TEST PASSED");
    $finish;
  end

endmodule
