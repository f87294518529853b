// Decimation smoke testbench

module tb_dec_smoke #(
    parameter integer LANES = 4
);

  localparam int CNT_W = $clog2(LANES + 1);
  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CNT_W-1:0] fe_smp_cnt = '0;
  logic [16*LANES-1:0] fe_smp_i = '0;
  logic [16*LANES-1:0] fe_smp_q = '0;
  logic [LANES-1:0] fe_smp_tag = '0;
  logic [31:0] reg_dec_cfg = '0;
  logic [CNT_W-1:0] dec_smp_cnt;
  logic [16*LANES-1:0] dec_smp_i;
  logic [16*LANES-1:0] dec_smp_q;
  logic [LANES-1:0] dec_smp_tag;

  pkd_dec #(
      .LANES(LANES)
  ) dut (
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

  always #5 clk = !clk;

  // Fail on a hang
  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  int exp_i[$];
  int exp_q[$];
  int exp_tag[$];
  int seen;
  int last_in_clock;
  int last_out_clock;
  int clock_now;

  // Compare the outputs of one clock in stream order
  task automatic check_clock(input int stages);
    int max_cnt;
    max_cnt = (stages == 0) ? LANES : (((LANES >> stages) > 0) ? (LANES >> stages) : 1);
    if (dec_smp_cnt > max_cnt) fail($sformatf("count %0d above %0d", dec_smp_cnt, max_cnt));
    if (dec_smp_cnt != 0) last_out_clock = clock_now;
    for (int l = 0; l < dec_smp_cnt; l++) begin
      int got_i, got_q;
      got_i = $signed(dec_smp_i[16*l+:16]);
      got_q = $signed(dec_smp_q[16*l+:16]);
      if (exp_i.size() == 0) fail("more outputs than expected");
      if (got_i != exp_i[0] || got_q != exp_q[0] || dec_smp_tag[l] != exp_tag[0]) begin
        fail($sformatf(
             "stages %0d output %0d: got %0d %0d tag %0d, want %0d %0d tag %0d",
             stages,
             seen,
             got_i,
             got_q,
             dec_smp_tag[l],
             exp_i[0],
             exp_q[0],
             exp_tag[0]
             ));
      end
      void'(exp_i.pop_front());
      void'(exp_q.pop_front());
      void'(exp_tag.pop_front());
      seen++;
    end
  endtask

  // Run the whole input through one stage count
  task automatic run_stages(input int stages);
    int fd, valid_in, a, b, c, code;
    string name;
    $display("phase %0d stages: load vectors", stages);
    name = $sformatf("dec_out_%0d.txt", stages);
    fd   = $fopen(name, "r");
    if (fd == 0) fail({"cannot open ", name});
    while ($fscanf(
        fd, "%d %d %d", a, b, c
    ) == 3) begin
      exp_i.push_back(a);
      exp_q.push_back(b);
      exp_tag.push_back(c);
    end
    $fclose(fd);

    rst_n = 1'b0;
    fe_smp_cnt = '0;
    reg_dec_cfg = stages;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seen = 0;
    fd = $fopen("dec_in.txt", "r");
    if (fd == 0) fail("cannot open dec_in.txt");
    clock_now = 0;
    while ($fscanf(
        fd, "%d", valid_in
    ) == 1) begin
      @(negedge clk);
      clock_now++;
      check_clock(stages);
      fe_smp_cnt = valid_in[0] ? LANES[CNT_W-1:0] : '0;
      if (valid_in[0]) last_in_clock = clock_now;
      for (int l = 0; l < LANES; l++) begin
        code = $fscanf(fd, "%d %d %d", a, b, c);
        fe_smp_i[16*l+:16] = a[15:0];
        fe_smp_q[16*l+:16] = b[15:0];
        fe_smp_tag[l] = c[0];
      end
    end
    $fclose(fd);

    // Drain, allowing for the documented latency
    for (int k = 0; k < 5 * stages + 2; k++) begin
      @(negedge clk);
      clock_now++;
      check_clock(stages);
      fe_smp_cnt = '0;
    end
    repeat (10) begin
      @(negedge clk);
      if (dec_smp_cnt != 0) fail("output after the documented latency");
    end
    if (exp_i.size() != 0) fail($sformatf("%0d outputs missing", exp_i.size()));
    if (last_out_clock - last_in_clock != 5 * stages + 1) begin
      fail($sformatf("latency %0d clocks, want %0d", last_out_clock - last_in_clock, 5 * stages + 1
           ));
    end
    $display("phase %0d stages: %0d outputs match", stages, seen);
  endtask

  initial begin
    $display("tb_dec_smoke: LANES=%0d", LANES);
    for (int s = 0; s <= 4; s++) run_stages(s);
    $display("TEST PASSED");
    $finish;
  end

endmodule
