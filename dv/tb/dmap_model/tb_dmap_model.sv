// Demapper against the model

module tb_dmap_model;

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer TDATA_W = (LANES == 1) ? 40 : 36 * LANES;
  localparam integer TUSER_W = 2 * LANES + 5;
  localparam integer CFG_W = 32 * PKD_DMAP_CFG_WORDS;
  localparam integer MAX_CMDS = 65536;
  localparam integer MAX_EXP = 32768;
  localparam integer MAX_DIST = 4096;
  localparam integer WATCHDOG = 400000;

  localparam logic [7:0] OP_BEAT = 8'h01;
  localparam logic [7:0] OP_PAGE = 8'h02;
  localparam logic [7:0] OP_DESC = 8'h03;
  localparam logic [7:0] OP_SEED = 8'h04;
  localparam logic [7:0] OP_CTL = 8'h05;
  localparam logic [7:0] OP_QUIET = 8'h06;
  localparam logic [7:0] OP_STAT = 8'h07;
  localparam logic [7:0] OP_RESET = 8'h08;
  localparam logic [7:0] OP_READY = 8'h09;
  localparam logic [7:0] OP_FULLRATE = 8'h0A;
  localparam logic [7:0] OP_WAIT_OUT = 8'h0B;
  localparam logic [7:0] OP_END = 8'hFF;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Unit ports
  logic                             pp_eq_valid;
  logic                             dmap_eq_ready;
  logic [                CNT_W-1:0] pp_eq_cnt;
  logic [              8*LANES-1:0] pp_eq_i;
  logic [              8*LANES-1:0] pp_eq_q;
  logic [                LANES-1:0] pp_eq_erase;
  logic [              2*LANES-1:0] pp_eq_type;
  logic [              4*LANES-1:0] pp_eq_desc;
  logic [                LANES-1:0] pp_eq_bank;
  logic [                LANES-1:0] pp_eq_fstart;
  logic [                LANES-1:0] pp_eq_flast;
  logic [                LANES-1:0] pp_eq_wlast;
  logic [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  logic [                CFG_W-1:0] reg_dmap_cfg_p0;
  logic [                CFG_W-1:0] reg_dmap_cfg_p1;
  logic                             reg_cmt_frame;
  logic                             reg_frame_page;
  logic [                     31:0] reg_dmap_ctl;
  logic                             reg_dmap_ctl_wr;
  logic [                     63:0] dmap_stat;
  logic [                     15:0] fsc_nvar;
  logic                             fsc_nvar_valid;
  logic                             m_axis_llr_tvalid;
  logic                             m_axis_llr_tready;
  logic [              TDATA_W-1:0] m_axis_llr_tdata;
  logic [              TUSER_W-1:0] m_axis_llr_tuser;
  logic                             m_axis_llr_tlast;
  logic                             dmap_dist_valid;
  logic                             dmap_dist_bank;
  logic [                     23:0] dmap_dist_sum;
  logic [                      5:0] dmap_dist_cnt;
  logic                             dmap_frame_done;
  logic                             dmap_frame_page;
  logic [                      2:0] dmap_evt_erased;
  logic [                      2:0] dmap_evt_frames;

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
      .reg_dmap_cfg_p0  (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1  (reg_dmap_cfg_p1),
      .reg_cmt_frame    (reg_cmt_frame),
      .reg_frame_page   (reg_frame_page),
      .reg_dmap_ctl     (reg_dmap_ctl),
      .reg_dmap_ctl_wr  (reg_dmap_ctl_wr),
      .dmap_stat        (dmap_stat),
      .fsc_nvar         (fsc_nvar),
      .fsc_nvar_valid   (fsc_nvar_valid),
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
      .dmap_evt_erased  (dmap_evt_erased),
      .dmap_evt_frames  (dmap_evt_frames)
  );

  // Vectors
  logic [519:0] cmds[MAX_CMDS];
  logic [167:0] expected[MAX_EXP];
  logic [31:0] dists[MAX_DIST];
  int n_cmds;
  int n_exp;
  int n_dist;

  // Scoreboard state
  int cycle = 0;
  int exp_ptr = 0;
  int dist_ptr = 0;
  int seg_beats = 0;
  int seg_frames = 0;
  int seg_evt_frames = 0;
  int total_beats = 0;
  int total_reports = 0;
  int dist_due[$];
  int dist_take[$];
  bit done_next = 1'b0;
  bit done_page_next = 1'b0;
  int erased_next = 0;
  int ready_mode = 0;
  int stall_left = 0;
  int low_run = 0;
  bit fullrate = 1'b0;
  int fullrate_stalls = 0;
  int fullrate_beats = 0;
  bit in_reset = 1'b1;
  bit finished = 1'b0;

  task automatic fail(input string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, "%s", why);
  endtask

  // Count clocks and guard against hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Time the reports from the clock in which the window's last beat leaves the input slice
  // The slice can hold a beat after its handshake, so that clock is read inside the unit.
  always @(posedge clk) begin
    if (rst_n && !in_reset && dut.dmap_accept && |(dut.dmap_in_wlast & dut.dmap_lanes_in))
      dist_take.push_back(cycle + 11);
  end

  // Port backpressure
  always @(posedge clk) begin
    if (stall_left > 0) begin
      m_axis_llr_tready <= 1'b0;
      stall_left <= stall_left - 1;
    end else if (low_run > 0) begin
      m_axis_llr_tready <= 1'b0;
      low_run <= low_run - 1;
    end else begin
      case (ready_mode)
        1: m_axis_llr_tready <= 1'b1;
        2: begin
          m_axis_llr_tready <= ($urandom_range(99) >= 40);
          if ($urandom_range(999) < 4) low_run <= $urandom_range(120, 20);
        end
        default: begin
          m_axis_llr_tready <= ($urandom_range(99) >= 5);
          if ($urandom_range(999) < 2) low_run <= $urandom_range(64, 8);
        end
      endcase
    end
  end

  // Output beats, frame-done pulses and event counts
  always @(posedge clk) begin
    bit done_now;
    bit page_now;
    int erased_now;
    done_now   = 1'b0;
    page_now   = 1'b0;
    erased_now = 0;
    if (rst_n && !in_reset) begin
      if (dmap_frame_done !== done_next) fail("frame-done pulse missing or extra");
      if (done_next && dmap_frame_page !== done_page_next) fail("frame-done page wrong");
      if (int'(dmap_evt_erased) != erased_next) begin
        $display("evt_erased %0d expected %0d", dmap_evt_erased, erased_next);
        fail("erased-slot event count wrong");
      end
      seg_evt_frames <= seg_evt_frames + int'(dmap_evt_frames);
      if (m_axis_llr_tvalid && m_axis_llr_tready) begin
        logic [167:0] want;
        if (exp_ptr >= n_exp || expected[exp_ptr][167]) fail("LLR beat beyond the expected stream");
        want = expected[exp_ptr];
        if (m_axis_llr_tdata !== want[TDATA_W-1:0] || m_axis_llr_tuser !== want[144+:TUSER_W]
            || m_axis_llr_tlast !== want[157]) begin
          $display("beat %0d: tdata %h tuser %h tlast %b", exp_ptr, m_axis_llr_tdata,
                   m_axis_llr_tuser, m_axis_llr_tlast);
          $display("expected: tdata %h tuser %h tlast %b", want[TDATA_W-1:0], want[144+:TUSER_W],
                   want[157]);
          fail("LLR beat differs from the model");
        end
        done_now   = want[157];
        page_now   = want[158];
        erased_now = int'(want[160+:3]);
        if (want[157]) seg_frames <= seg_frames + 1;
        exp_ptr <= exp_ptr + 1;
        seg_beats <= seg_beats + 1;
        total_beats <= total_beats + 1;
      end
      if (dmap_dist_valid) begin
        if (dist_ptr >= n_dist || dists[dist_ptr][31]) fail("distance report beyond the model");
        if (dist_due.size() == 0 || dist_take.size() == 0)
          fail("distance report without a window end");
        if (dist_take[0] != cycle || cycle < dist_due[0]) begin
          $display("report at %0d expected at %0d, and not before %0d", cycle, dist_take[0],
                   dist_due[0]);
          fail("distance report latency wrong");
        end
        void'(dist_take.pop_front());
        if (dmap_dist_sum !== dists[dist_ptr][23:0] || dmap_dist_cnt !== dists[dist_ptr][29:24] ||
            dmap_dist_bank !== dists[dist_ptr][30]) begin
          $display("report %0d: sum %0d count %0d bank %0d, expected sum %0d count %0d bank %0d",
                   dist_ptr, dmap_dist_sum, dmap_dist_cnt, dmap_dist_bank, dists[dist_ptr][23:0],
                   dists[dist_ptr][29:24], dists[dist_ptr][30]);
          fail("distance report differs from the model");
        end
        void'(dist_due.pop_front());
        dist_ptr <= dist_ptr + 1;
        total_reports <= total_reports + 1;
      end
      if (fullrate && pp_eq_valid) begin
        fullrate_beats <= fullrate_beats + 1;
        if (!dmap_eq_ready) fullrate_stalls <= fullrate_stalls + 1;
      end
    end
    done_next <= done_now;
    done_page_next <= page_now;
    erased_next <= erased_now;
  end

  // Input idle
  task automatic idle_input();
    pp_eq_valid  <= 1'b0;
    pp_eq_cnt    <= '0;
    pp_eq_i      <= '0;
    pp_eq_q      <= '0;
    pp_eq_erase  <= '0;
    pp_eq_type   <= '0;
    pp_eq_desc   <= '0;
    pp_eq_bank   <= '0;
    pp_eq_fstart <= '0;
    pp_eq_flast  <= '0;
    pp_eq_wlast  <= '0;
  endtask

  // Wait for the builder after reset or a commit
  task automatic wait_build();
    int clocks;
    repeat (2) @(posedge clk);
    clocks = 0;
    while (dmap_stat[PKD_DMAP_BUILD_BUSY_LSB]) begin
      @(posedge clk);
      clocks++;
      if (clocks > 1000) fail("constellation build did not finish");
    end
  endtask

  // Apply reset and wait for the build
  task automatic apply_reset();
    in_reset = 1'b1;
    idle_input();
    reg_cmt_frame   <= 1'b0;
    reg_dmap_ctl_wr <= 1'b0;
    fsc_nvar_valid  <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    dist_due.delete();
    dist_take.delete();
    seg_beats = 0;
    seg_frames = 0;
    seg_evt_frames = 0;
    in_reset = 1'b0;
    wait_build();
  endtask

  // Present one beat and wait for its handshake
  task automatic send_beat(input logic [511:0] p);
    int gap;
    gap = int'(p[127:120]);
    if (gap > 0) begin
      pp_eq_valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
    pp_eq_valid  <= 1'b1;
    pp_eq_cnt    <= p[CNT_W-1:0];
    pp_eq_i      <= p[8+:8*LANES];
    pp_eq_q      <= p[40+:8*LANES];
    pp_eq_erase  <= p[72+:LANES];
    pp_eq_type   <= p[76+:2*LANES];
    pp_eq_desc   <= p[84+:4*LANES];
    pp_eq_bank   <= p[100+:LANES];
    pp_eq_fstart <= p[104+:LANES];
    pp_eq_flast  <= p[108+:LANES];
    pp_eq_wlast  <= p[112+:LANES];
    do @(posedge clk); while (!dmap_eq_ready);
    if (p[128]) dist_due.push_back(cycle + 12);
  endtask

  // Run the command stream
  initial begin
    int fd;
    int clocks;
    logic [7:0] op;
    logic [511:0] p;
    fd = $fopen("sizes.txt", "r");
    if (fd == 0) fail("sizes.txt missing, run gen.py");
    if ($fscanf(fd, "%d %d %d", n_cmds, n_exp, n_dist) != 3) fail("sizes.txt unreadable");
    $fclose(fd);
    $readmemh("cmd.hex", cmds, 0, n_cmds - 1);
    $readmemh("exp.hex", expected, 0, n_exp - 1);
    if (n_dist > 0) $readmemh("dist.hex", dists, 0, n_dist - 1);
    $display("dmap_model: LANES=%0d, %0d commands, %0d LLR beats, %0d reports", LANES, n_cmds,
             n_exp, n_dist);

    idle_input();
    fsc_desc_tab = '0;
    reg_dmap_cfg_p0 = PKD_DMAP_CFG_RESET;
    reg_dmap_cfg_p1 = PKD_DMAP_CFG_RESET;
    reg_cmt_frame = 1'b0;
    reg_frame_page = 1'b0;
    reg_dmap_ctl = '0;
    reg_dmap_ctl_wr = 1'b0;
    fsc_nvar = '0;
    fsc_nvar_valid = 1'b0;
    m_axis_llr_tready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
    wait_build();
    $display("reset released, build done at cycle %0d", cycle);

    for (int c = 0; c < n_cmds && !finished; c++) begin
      op = cmds[c][519:512];
      p  = cmds[c][511:0];

      // Drop valid only where time passes, so no signal takes two updates in one step
      if (op != OP_BEAT && op != OP_DESC && op != OP_READY && op != OP_FULLRATE) begin
        pp_eq_valid <= 1'b0;
      end
      case (op)
        OP_BEAT:  send_beat(p);
        OP_PAGE: begin
          if (p[0]) reg_dmap_cfg_p1 <= p[8+:CFG_W];
          else reg_dmap_cfg_p0 <= p[8+:CFG_W];
          reg_frame_page <= p[0];
          @(posedge clk);
          reg_cmt_frame <= 1'b1;
          @(posedge clk);
          reg_cmt_frame <= 1'b0;
          wait_build();
          $display(
              "page %0d rewritten at cycle %0d with %0d LLR beats of earlier frames still in the unit",
              p[0], cycle, int'(p[511:488]) - seg_beats);
        end
        OP_DESC:  fsc_desc_tab[PKD_DESC_W*p[3:0]+:PKD_DESC_W] <= p[8+:PKD_DESC_W];
        OP_SEED: begin
          fsc_nvar <= p[15:0];
          fsc_nvar_valid <= 1'b1;
          @(posedge clk);
          fsc_nvar_valid <= 1'b0;
          repeat (2) @(posedge clk);
        end
        OP_CTL: begin
          reg_dmap_ctl <= p[31:0];
          reg_dmap_ctl_wr <= 1'b1;
          @(posedge clk);
          reg_dmap_ctl_wr <= 1'b0;
          repeat (2) @(posedge clk);
        end
        OP_QUIET: repeat (int'(p[15:0])) @(posedge clk);
        OP_STAT: begin
          if (dmap_stat[33:0] !== p[33:0]) begin
            $display("status %h expected %h", dmap_stat[33:0], p[33:0]);
            fail("noise-variance status differs from the model");
          end
          $display("status %h matches at cycle %0d", p[33:0], cycle);
        end
        OP_RESET: begin
          $display("reset under traffic at cycle %0d after %0d beats", cycle, seg_beats);
          apply_reset();
          while (exp_ptr < n_exp && !expected[exp_ptr][167]) exp_ptr++;
          exp_ptr++;
          while (dist_ptr < n_dist && !dists[dist_ptr][31]) dist_ptr++;
          dist_ptr++;
        end
        OP_READY: begin
          ready_mode = int'(p[1:0]);
          stall_left = int'(p[23:8]);
        end
        OP_FULLRATE: begin
          fullrate = p[0];
          if (!p[0]) begin
            if (fullrate_stalls != 0) fail("input throttled with the port always ready");
            $display("full rate: %0d beats, no stall", fullrate_beats);
          end
        end
        OP_WAIT_OUT: begin
          clocks = 0;
          while (seg_beats < int'(p[23:0])) begin
            @(posedge clk);
            clocks++;
            if (clocks > 20000) fail("LLR beats stopped coming");
          end
        end
        OP_END: begin
          repeat (40) @(posedge clk);
          if (exp_ptr != n_exp) fail("LLR beats missing at the end");
          if (dist_ptr != n_dist) fail("distance reports missing at the end");
          if (seg_evt_frames != seg_frames) fail("frame event count differs from frames sent");
          $display("checked %0d LLR beats and %0d reports", total_beats, total_reports);
          $display("TEST PASSED");
          finished = 1'b1;
        end
        default:  fail("bad command");
      endcase
    end
    if (!finished) fail("command stream ended without END");
    $finish;
  end

endmodule
