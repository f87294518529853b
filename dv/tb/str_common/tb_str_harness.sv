// Vector-driven harness for the timing unit

module tb_str_harness #(
    parameter integer LANES = 4,
    parameter integer MAX_CLOCKS = 2000000
);

  `include "pkd_defs.vh"
  `include "pkd_str_regs.vh"

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer CFG_W = 32 * PKD_STR_CFG_WORDS;
  localparam integer CTL_W = 32 * PKD_STR_CTL_WORDS;
  localparam integer STAT_W = 32 * PKD_STR_STAT_WORDS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CNT_W-1:0] mf_smp_cnt = '0;
  logic [LANES*16-1:0] mf_smp_i = '0;
  logic [LANES*16-1:0] mf_smp_q = '0;
  logic [LANES-1:0] mf_smp_tag = '0;
  logic [CNT_W-1:0] str_t2_cnt;
  logic [LANES*16-1:0] str_t2_i;
  logic [LANES*16-1:0] str_t2_q;
  logic [LANES-1:0] str_t2_tag;
  logic [LANES-1:0] str_t2_mid;
  logic [2*LANES-1:0] str_t2_slip;
  logic str_lock;
  logic [CFG_W-1:0] reg_str_cfg = PKD_STR_CFG_RESET;
  logic [CTL_W-1:0] reg_str_ctl = '0;
  logic [PKD_STR_CTL_WORDS-1:0] reg_str_ctl_wr = '0;
  logic [STAT_W-1:0] str_stat;
  logic [2:0] str_evt_skip;
  logic [2:0] str_evt_insert;

  pkd_str #(
      .LANES(LANES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .mf_smp_cnt    (mf_smp_cnt),
      .mf_smp_i      (mf_smp_i),
      .mf_smp_q      (mf_smp_q),
      .mf_smp_tag    (mf_smp_tag),
      .mf_input_idle (1'b0),
      .str_input_idle(),
      .str_t2_cnt    (str_t2_cnt),
      .str_t2_i      (str_t2_i),
      .str_t2_q      (str_t2_q),
      .str_t2_tag    (str_t2_tag),
      .str_t2_mid    (str_t2_mid),
      .str_t2_slip   (str_t2_slip),
      .str_lock      (str_lock),
      .reg_str_cfg   (reg_str_cfg),
      .reg_str_ctl   (reg_str_ctl),
      .reg_str_ctl_wr(reg_str_ctl_wr),
      .str_stat      (str_stat),
      .str_evt_skip  (str_evt_skip),
      .str_evt_insert(str_evt_insert)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int out_fd;
  int errors = 0;
  int items = 0;
  int skips = 0;
  int inserts = 0;
  logic last_lock = 1'b0;
  logic [7:0] last_spans = '0;
  logic expect_mid = 1'b0;
  int restart_count = 0;
  logic done = 1'b0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  task automatic log_stat(input string why);
    logic signed [31:0] freq;
    logic signed [15:0] monitor;
    logic signed [31:0] error;
    freq = str_stat[PKD_STR_FREQ_LSB+:32];
    monitor = str_stat[PKD_STR_MONITOR_LSB+:16];
    error = str_stat[PKD_STR_ERROR_LSB+:32];
    $fwrite(out_fd, "T %0d %s %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, why,
            str_stat[PKD_STR_SPANS_LSB+:PKD_STR_SPANS_W], str_stat[PKD_STR_LOCK_LSB],
            str_stat[PKD_STR_SPREAD_ON_LSB+:32], str_stat[PKD_STR_SPREAD_MID_LSB+:32], freq,
            str_stat[PKD_STR_STEP_NOW_LSB+:32], monitor, error);
  endtask

  // Record the T/2 stream and check its framing
  always @(negedge clk) begin
    int n_skip;
    int n_ins;
    logic signed [15:0] item_i;
    logic signed [15:0] item_q;
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS) begin
      fail("watchdog expired");
    end
    // Items of a new run start 15 clocks after the internal restart strobe
    if (u_dut.str_restart_r) begin
      restart_count = 14;
    end else if (restart_count > 0) begin
      restart_count--;
      if (restart_count == 0) begin
        expect_mid = 1'b0;
      end
    end
    if (rst_n && !done) begin
      n_skip = 0;
      n_ins  = 0;
      if (str_t2_cnt > LANES) begin
        fail("item count above LANES");
      end
      if (str_t2_cnt != 0) begin
        $fwrite(out_fd, "O %0d %0d", cycle, str_t2_cnt);
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane < str_t2_cnt) begin
            item_i = str_t2_i[16*lane+:16];
            item_q = str_t2_q[16*lane+:16];
            $fwrite(out_fd, " %0d %0d %0d %0d %0d", item_i, item_q, str_t2_tag[lane],
                    str_t2_mid[lane], str_t2_slip[2*lane+:2]);
            if ($isunknown(
                    {
                      str_t2_i[16*lane+:16],
                      str_t2_q[16*lane+:16],
                      str_t2_tag[lane],
                      str_t2_mid[lane],
                      str_t2_slip[2*lane+:2]
                    }
                )) begin
              fail("unknown value on a valid lane");
            end
            if (str_t2_mid[lane] != expect_mid) begin
              fail("on-time and midpoint items out of order");
            end
            if (str_t2_mid[lane] && str_t2_slip[2*lane+:2] != PKD_SLIP_NONE) begin
              fail("slip code on a midpoint item");
            end
            if (str_t2_slip[2*lane+:2] == PKD_SLIP_SKIP) begin
              n_skip++;
            end
            if (str_t2_slip[2*lane+:2] == PKD_SLIP_INSERT) begin
              n_ins++;
            end
            if (str_t2_slip[2*lane+:2] == 2'd3) begin
              fail("undefined slip code");
            end
            expect_mid = !expect_mid;
            items++;
          end
        end
        $fwrite(out_fd, "\n");
      end
      if (str_evt_skip != n_skip || str_evt_insert != n_ins) begin
        fail("event counts differ from the slip codes");
      end
      skips += n_skip;
      inserts += n_ins;
      if (str_lock != last_lock) begin
        $fwrite(out_fd, "L %0d %0d\n", cycle, str_lock);
        last_lock = str_lock;
      end
      if (str_stat[PKD_STR_SPANS_LSB+:PKD_STR_SPANS_W] != last_spans) begin
        log_stat("span");
        last_spans = str_stat[PKD_STR_SPANS_LSB+:PKD_STR_SPANS_W];
      end
    end else begin
      expect_mid = 1'b0;
      last_lock  = 1'b0;
      last_spans = '0;
    end
  end

  // Play the stimulus file
  initial begin
    int fd;
    int code;
    string cmd;
    string text;
    int count;
    int value;
    logic [31:0] word;
    logic [15:0] smp_i;
    logic [15:0] smp_q;
    int smp_t;
    logic [CTL_W-1:0] ctl_pending;
    logic ctl_valid;
    int reset_left;

    ctl_valid = 1'b0;
    reset_left = 0;
    ctl_pending = '0;
    fd = $fopen("stim.txt", "r");
    if (fd == 0) begin
      fail("cannot open stim.txt");
    end
    out_fd = $fopen("out.txt", "w");
    if (out_fd == 0) begin
      fail("cannot open out.txt");
    end
    $display("harness: LANES=%0d, playing stim.txt", LANES);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      code = $fscanf(fd, " %s", cmd);
      if (code != 1) begin
        fail("stimulus ended without E");
      end
      if (cmd == "E") begin
        break;
      end else if (cmd == "C") begin
        for (int w = 0; w < PKD_STR_CFG_WORDS; w++) begin
          code = $fscanf(fd, " %h", word);
          if (code != 1) fail("bad C line");
          reg_str_cfg[32*w+:32] = word;
        end
      end else if (cmd == "K") begin
        code = $fscanf(fd, " %h", word);
        if (code != 1) fail("bad K line");
        ctl_pending = word;
        ctl_valid   = 1'b1;
      end else if (cmd == "M") begin
        code = $fscanf(fd, " %s", text);
        if (code != 1) fail("bad M line");
        $fwrite(out_fd, "M %0d %s\n", cycle, text);
        $display("harness: clock %0d, %s", cycle, text);
        log_stat("mark");
      end else if (cmd == "R") begin
        code = $fscanf(fd, " %d", count);
        if (code != 1) fail("bad R line");
        $fwrite(out_fd, "R %0d\n", cycle);
        reset_left = count;
      end else if (cmd == "I" || cmd == "S") begin
        if (cmd == "I") begin
          code = $fscanf(fd, " %d", count);
          if (code != 1) fail("bad I line");
          mf_smp_cnt = '0;
        end else begin
          code = $fscanf(fd, " %d", value);
          if (code != 1) fail("bad S line");
          mf_smp_cnt = value[CNT_W-1:0];
          for (int lane = 0; lane < LANES; lane++) begin
            code = $fscanf(fd, " %h %h %d", smp_i, smp_q, smp_t);
            if (code != 3) fail("bad S lane");
            mf_smp_i[16*lane+:16] = smp_i;
            mf_smp_q[16*lane+:16] = smp_q;
            mf_smp_tag[lane] = smp_t[0];
          end
          count = 1;
        end
        for (int c = 0; c < count; c++) begin
          rst_n = (reset_left == 0);
          if (reset_left > 0) begin
            reset_left--;
          end
          if (ctl_valid) begin
            reg_str_ctl = ctl_pending;
            reg_str_ctl_wr = 1'b1;
            ctl_valid = 1'b0;
          end else begin
            reg_str_ctl_wr = 1'b0;
          end
          @(negedge clk);
          if (cmd == "I") mf_smp_cnt = '0;
        end
        reg_str_ctl_wr = 1'b0;
        mf_smp_cnt = '0;
      end else begin
        fail({"unknown stimulus command ", cmd});
      end
    end
    mf_smp_cnt = '0;
    repeat (64) @(negedge clk);
    done = 1'b1;
    $fclose(out_fd);
    $display("harness: %0d clocks, %0d items, %0d skips, %0d inserts", cycle, items, skips,
             inserts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
