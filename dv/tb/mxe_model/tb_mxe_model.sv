// Matrix engine against the model

module tb_mxe_model;

  parameter integer LANES = 4;
  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;
  localparam integer JOB_W = 51;
  localparam integer MAX_JOBS = 256;
  localparam integer MAX_ACT = 8192;
  localparam integer MAX_EXP = 8192;
  localparam integer WATCHDOG = 200000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Unit ports
  logic               seq_job_valid;
  logic [  JOB_W-1:0] seq_job;
  logic               mxe_job_ready;
  logic               mxe_wt_rd_en;
  logic               mxe_wt_rd_bank;
  logic [        7:0] mxe_wt_rd_addr;
  logic [16*ROWS-1:0] spad_wt_rd_data;
  logic               mxe_act_rd_en;
  logic               mxe_act_rd_hid;
  logic               mxe_act_rd_slot;
  logic               mxe_act_rd_buf;
  logic [        5:0] mxe_act_rd_row;
  logic [16*COLS-1:0] seq_act_rd_data;
  logic [16*COLS-1:0] pp_act_rd_data;
  logic               mxe_drn_valid;
  logic [        4:0] mxe_drn_row;
  logic [  JOB_W-1:0] mxe_drn_job;
  logic [32*COLS-1:0] mxe_drn_acc_i;
  logic [32*COLS-1:0] mxe_drn_acc_q;
  logic               mxe_idle;

  pkd_mxe #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_job_valid  (seq_job_valid),
      .seq_job        (seq_job),
      .mxe_job_ready  (mxe_job_ready),
      .mxe_wt_rd_en   (mxe_wt_rd_en),
      .mxe_wt_rd_bank (mxe_wt_rd_bank),
      .mxe_wt_rd_addr (mxe_wt_rd_addr),
      .spad_wt_rd_data(spad_wt_rd_data),
      .mxe_act_rd_en  (mxe_act_rd_en),
      .mxe_act_rd_hid (mxe_act_rd_hid),
      .mxe_act_rd_slot(mxe_act_rd_slot),
      .mxe_act_rd_buf (mxe_act_rd_buf),
      .mxe_act_rd_row (mxe_act_rd_row),
      .seq_act_rd_data(seq_act_rd_data),
      .pp_act_rd_data (pp_act_rd_data),
      .mxe_drn_valid  (mxe_drn_valid),
      .mxe_drn_row    (mxe_drn_row),
      .mxe_drn_job    (mxe_drn_job),
      .mxe_drn_acc_i  (mxe_drn_acc_i),
      .mxe_drn_acc_q  (mxe_drn_acc_q),
      .mxe_idle       (mxe_idle)
  );

  // Vectors
  logic [511:0] weights[512];
  logic [79:0] jobs[MAX_JOBS];
  logic [255:0] acts[MAX_ACT];
  logic [1023:0] expected[MAX_EXP];
  int n_jobs;
  int n_act;
  int n_exp;
  int act_base[MAX_JOBS];
  int exp_base[MAX_JOBS];

  // Scoreboard state
  int cycle = 0;
  int taken_job[$];
  int taken_clock[$];
  int step = 0;
  int first_clock = 0;
  int prev_last = -1;
  int prev_rows = 0;
  int hdr_clock[$];
  int hdr_job[$];
  int hdr_row[$];
  int data_clock[$];
  int data_index[$];
  int rows_checked = 0;
  int jobs_done = 0;
  bit in_reset = 1'b1;

  // Read pipelines, two clocks
  logic [16*ROWS-1:0] wt_s1;
  logic [16*ROWS-1:0] wt_s2;
  logic [16*COLS-1:0] act_s1;
  logic [16*COLS-1:0] act_s2;
  logic valid_s1;
  logic valid_s2;
  logic hid_s1;
  logic hid_s2;

  task automatic fail(input string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, "%s", why);
  endtask

  function automatic logic [JOB_W-1:0] job_word(input int j);
    return jobs[j][JOB_W-1:0];
  endfunction

  function automatic logic [255:0] noise();
    logic [255:0] value;
    for (int w = 0; w < 8; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  // Count clocks and guard against hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Answer reads two clocks later, noise in every other clock
  always @(posedge clk) begin
    logic [255:0] junk;
    junk = noise();
    valid_s2 <= valid_s1;
    wt_s2 <= wt_s1;
    act_s2 <= act_s1;
    hid_s2 <= hid_s1;
    valid_s1 <= 1'b0;
    wt_s1 <= {junk, junk};
    act_s1 <= junk[16*COLS-1:0];
    hid_s1 <= 1'b0;
    if (rst_n && !in_reset && mxe_wt_rd_en) begin
      int j;
      logic [JOB_W-1:0] w;
      int k_steps;
      int n_rows;
      int first_due;
      if (!mxe_act_rd_en) fail("weight request without activation request");
      if (taken_job.size() == 0) fail("step request with no job taken");
      j = taken_job[0];
      w = job_word(j);
      k_steps = int'(w[10:4]);
      n_rows = int'(w[16:11]);
      if (step == 0) begin
        first_due = taken_clock[0] + 2;
        if (prev_last >= 0) begin
          if (prev_last + 1 > first_due) first_due = prev_last + 1;
          if (prev_last + prev_rows - k_steps + 1 > first_due)
            first_due = prev_last + prev_rows - k_steps + 1;
        end
        if (cycle != first_due) begin
          $display("job %0d first step at %0d, expected %0d", j, cycle, first_due);
          fail("first step clock differs from the schedule formula");
        end
      end
      if (mxe_wt_rd_bank !== w[3] || int'(mxe_wt_rd_addr) != int'(w[50:43]) + step)
        fail("weight request bank or address wrong");
      if (int'(mxe_act_rd_row) != step || mxe_act_rd_hid !== w[17] || mxe_act_rd_slot !== w[0]
          || (w[17] && mxe_act_rd_buf !== w[18]))
        fail("activation request fields wrong");
      valid_s1 <= 1'b1;
      hid_s1 <= w[17];
      wt_s1 <= weights[{w[3], mxe_wt_rd_addr}];
      act_s1 <= acts[act_base[j]+step][16*COLS-1:0];
      if (step == k_steps - 1) begin
        for (int r = 0; r < n_rows; r++) begin
          hdr_clock.push_back(cycle + 3 + r);
          hdr_job.push_back(j);
          hdr_row.push_back(r);
        end
        prev_last = cycle;
        prev_rows = n_rows;
        step = 0;
        void'(taken_job.pop_front());
        void'(taken_clock.pop_front());
      end else begin
        step = step + 1;
      end
    end else if (rst_n && !in_reset && mxe_act_rd_en) begin
      fail("activation request without weight request");
    end
  end

  assign spad_wt_rd_data = wt_s2;
  assign seq_act_rd_data = (valid_s2 && !hid_s2) ? act_s2 : ~act_s2;
  assign pp_act_rd_data  = (valid_s2 && hid_s2) ? act_s2 : {act_s2[7:0], act_s2[16*COLS-1:8]};

  // Drain headers and accumulators
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (hdr_clock.size() > 0 && hdr_clock[0] < cycle) fail("drain header missing");
      if (mxe_drn_valid) begin
        int j;
        if (hdr_clock.size() == 0) fail("drain header not expected");
        j = hdr_job[0];
        if (hdr_clock[0] != cycle) fail("drain header early");
        if (int'(mxe_drn_row) != hdr_row[0]) fail("drain row out of order");
        if (mxe_drn_job !== job_word(j)) fail("drain descriptor differs from the job");
        data_clock.push_back(cycle + 3);
        data_index.push_back(exp_base[j] + hdr_row[0]);
        if (hdr_row[0] == int'(jobs[j][16:11]) - 1) jobs_done <= jobs_done + 1;
        void'(hdr_clock.pop_front());
        void'(hdr_job.pop_front());
        void'(hdr_row.pop_front());
      end
      if (data_clock.size() > 0 && data_clock[0] == cycle) begin
        logic [1023:0] want;
        want = expected[data_index[0]];
        if (mxe_drn_acc_i !== want[32*COLS-1:0] || mxe_drn_acc_q !== want[32*COLS+:32*COLS]) begin
          $display("row %0d: got  %h %h", data_index[0], mxe_drn_acc_i, mxe_drn_acc_q);
          $display("row %0d: want %h %h", data_index[0], want[32*COLS-1:0], want[32*COLS+:32*COLS]);
          fail("accumulators differ from the model");
        end
        rows_checked <= rows_checked + 1;
        void'(data_clock.pop_front());
        void'(data_index.pop_front());
      end
    end
  end

  // Reset the unit and the scoreboard
  task automatic apply_reset();
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    taken_job.delete();
    taken_clock.delete();
    hdr_clock.delete();
    hdr_job.delete();
    hdr_row.delete();
    data_clock.delete();
    data_index.delete();
    step = 0;
    prev_last = -1;
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
  endtask

  // Drive the jobs
  initial begin
    int fd;
    int clocks;
    fd = $fopen("sizes.txt", "r");
    if (fd == 0) fail("sizes.txt missing, run gen.py");
    if ($fscanf(fd, "%d %d %d", n_jobs, n_act, n_exp) != 3) fail("sizes.txt unreadable");
    $fclose(fd);
    $readmemh("wt.hex", weights);
    $readmemh("jobs.hex", jobs, 0, n_jobs - 1);
    $readmemh("act.hex", acts, 0, n_act - 1);
    $readmemh("exp.hex", expected, 0, n_exp - 1);
    act_base[0] = 0;
    exp_base[0] = 0;
    for (int j = 1; j < n_jobs; j++) begin
      act_base[j] = act_base[j-1] + int'(jobs[j-1][72:66]);
      exp_base[j] = exp_base[j-1] + int'(jobs[j-1][79:74]);
    end
    $display("mxe_model: LANES=%0d COLS=%0d, %0d jobs, %0d rows to check", LANES, COLS, n_jobs,
             n_exp);

    seq_job_valid = 1'b0;
    seq_job = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;

    for (int j = 0; j < n_jobs; j++) begin
      if (jobs[j][64]) begin
        repeat ($urandom_range(60, 10)) @(posedge clk);
        $display("reset under traffic at cycle %0d, %0d rows checked", cycle, rows_checked);
        apply_reset();
      end
      if (jobs[j][63:56] != 0) begin
        repeat (int'(jobs[j][63:56])) @(posedge clk);
      end
      seq_job_valid <= 1'b1;
      seq_job <= job_word(j);
      clocks = 0;
      do begin
        @(posedge clk);
        clocks++;
        if (clocks > 1000) fail("job not taken");
      end while (!mxe_job_ready);
      taken_job.push_back(j);
      taken_clock.push_back(cycle);

      // Keep valid high only into a job that follows at once
      if (j + 1 == n_jobs || jobs[j+1][64] || jobs[j+1][63:56] != 0) seq_job_valid <= 1'b0;
      if (j == 12) $display("reference schedule and full-scale jobs taken at cycle %0d", cycle);
    end

    clocks = 0;
    while (!(mxe_idle && hdr_clock.size() == 0 && data_clock.size() == 0 && taken_job.size() == 0)) begin
      @(posedge clk);
      clocks++;
      if (clocks > 2000) fail("engine did not return to idle");
    end
    repeat (4) @(posedge clk);
    if (!mxe_idle) fail("idle dropped with no job");
    $display("checked %0d drained rows of %0d jobs after the reset", rows_checked, jobs_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
