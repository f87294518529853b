// Timing recovery with the loop open against the model

module tb_str_model;

  parameter integer LANES = 4;
  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer MAX_IN = 16384;
  localparam integer MAX_EXP = 65536;
  localparam integer LATENCY = 15;
  localparam integer WATCHDOG = 100000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Unit ports
  logic [   CNT_W-1:0] mf_smp_cnt;
  logic [16*LANES-1:0] mf_smp_i;
  logic [16*LANES-1:0] mf_smp_q;
  logic [   LANES-1:0] mf_smp_tag;
  logic [   CNT_W-1:0] str_t2_cnt;
  logic [16*LANES-1:0] str_t2_i;
  logic [16*LANES-1:0] str_t2_q;
  logic [   LANES-1:0] str_t2_tag;
  logic [   LANES-1:0] str_t2_mid;
  logic [ 2*LANES-1:0] str_t2_slip;
  logic                str_lock;
  logic [       159:0] reg_str_cfg;
  logic [        31:0] reg_str_ctl;
  logic [         0:0] reg_str_ctl_wr;
  logic [       191:0] str_stat;
  logic [         2:0] str_evt_skip;
  logic [         2:0] str_evt_insert;

  pkd_str #(
      .LANES(LANES)
  ) dut (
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

  // Vectors
  logic [143:0] inputs[MAX_IN];
  logic [63:0] expected[MAX_EXP];
  int n_in;
  int n_exp;

  // Scoreboard state
  int cycle = 0;
  int exp_ptr = 0;
  int presented[MAX_IN];
  int seg_clocks = 0;
  int items_checked = 0;
  int values_checked = 0;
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

  // Compare every item with the model and its latency
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (exp_ptr < n_exp && !expected[exp_ptr][63]
          && presented[expected[exp_ptr][59:40]] + LATENCY < cycle)
        fail("item missing");
      for (int l = 0; l < int'(str_t2_cnt); l++) begin
        logic [63:0] want;
        if (exp_ptr + l >= n_exp || expected[exp_ptr+l][63]) fail("item beyond the model");
        want = expected[exp_ptr+l];
        if (presented[want[59:40]] + LATENCY != cycle) begin
          $display("item %0d at %0d, newest sample presented at %0d", exp_ptr + l, cycle,
                   presented[want[59:40]]);
          fail("item latency differs from 15 clocks");
        end
        if (str_t2_tag[l] !== want[32] || str_t2_mid[l] !== want[33]
            || str_t2_slip[2*l+:2] !== want[35:34]) begin
          $display("item %0d: tag %b mid %b slip %0d, expected %b %b %0d", exp_ptr + l,
                   str_t2_tag[l], str_t2_mid[l], str_t2_slip[2*l+:2], want[32], want[33],
                   want[35:34]);
          fail("item flags differ from the model");
        end
        if (want[36] && (str_t2_i[16*l+:16] !== want[15:0] || str_t2_q[16*l+:16] !== want[31:16])) begin
          $display("item %0d: %0d %0d, expected %0d %0d", exp_ptr + l, $signed(str_t2_i[16*l+:16]),
                   $signed(str_t2_q[16*l+:16]), $signed(want[15:0]), $signed(want[31:16]));
          fail("interpolated item differs from the model");
        end
      end
      exp_ptr <= exp_ptr + int'(str_t2_cnt);
      items_checked <= items_checked + int'(str_t2_cnt);
    end
  end

  // Drive the sample stream segment by segment
  initial begin
    int fd;
    fd = $fopen("sizes.txt", "r");
    if (fd == 0) fail("sizes.txt missing, run gen.py");
    if ($fscanf(fd, "%d %d", n_in, n_exp) != 2) fail("sizes.txt unreadable");
    $fclose(fd);
    $readmemh("in.hex", inputs, 0, n_in - 1);
    $readmemh("exp.hex", expected, 0, n_exp - 1);
    $display("str_model: LANES=%0d, %0d input clocks, %0d expected items", LANES, n_in, n_exp);

    mf_smp_cnt = '0;
    mf_smp_i = '0;
    mf_smp_q = '0;
    mf_smp_tag = '0;
    reg_str_cfg = '0;
    reg_str_ctl = '0;
    reg_str_ctl_wr = '0;

    for (int k = 0; k < n_in; k++) begin
      if (inputs[k][143]) begin
        // New segment: reset with items still in flight, then the segment's settings
        in_reset = 1'b1;
        mf_smp_cnt <= '0;
        rst_n <= 1'b0;
        // The loop is open, so the gain offsets in word 4 stay zero
        reg_str_cfg <= {32'd0, inputs[k][131:4]};
        repeat (3) @(posedge clk);
        while (exp_ptr < n_exp && !expected[exp_ptr][63]) exp_ptr++;
        exp_ptr++;
        seg_clocks = 0;
        for (int c = 0; c < MAX_IN; c++) presented[c] = WATCHDOG;
        rst_n <= 1'b1;
        @(posedge clk);
        in_reset = 1'b0;
        $display("segment at input %0d, cycle %0d, step %h recip %h force %b mu %0d", k, cycle,
                 inputs[k][35:4], inputs[k][51:36], inputs[k][63], inputs[k][82:68]);
      end else begin
        mf_smp_cnt <= inputs[k][CNT_W-1:0];
        mf_smp_i   <= inputs[k][4+:16*LANES];
        mf_smp_q   <= inputs[k][68+:16*LANES];
        mf_smp_tag <= inputs[k][132+:LANES];
        presented[seg_clocks] = cycle + 1;
        seg_clocks++;
        @(posedge clk);
      end
    end
    mf_smp_cnt <= '0;
    repeat (LATENCY + 8) @(posedge clk);
    if (exp_ptr != n_exp) fail("items missing at the end");
    $display("checked %0d items against the model", items_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
