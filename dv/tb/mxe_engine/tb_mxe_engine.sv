// Matrix engine testbench

module tb_mxe_engine;

  parameter integer LANES = 4;
  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;

  `include "pkd_job.vh"

  localparam integer MAX_JOBS = 256;
  localparam integer MAX_ROWS = 4096;
  localparam integer WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic seq_job_valid;
  logic [PKD_JOB_W-1:0] seq_job;
  logic mxe_job_ready;
  logic mxe_wt_rd_en;
  logic mxe_wt_rd_bank;
  logic [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  logic [16*ROWS-1:0] spad_wt_rd_data;
  logic mxe_act_rd_en;
  logic mxe_act_rd_hid;
  logic mxe_act_rd_slot;
  logic mxe_act_rd_buf;
  logic [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  logic [16*COLS-1:0] seq_act_rd_data;
  logic [16*COLS-1:0] pp_act_rd_data;
  logic mxe_drn_valid;
  logic [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  logic [PKD_JOB_W-1:0] mxe_drn_job;
  logic [32*COLS-1:0] mxe_drn_acc_i;
  logic [32*COLS-1:0] mxe_drn_acc_q;
  logic mxe_idle;

  // Vector memories
  logic [16*ROWS-1:0] wt_mem[512];
  logic [16*COLS-1:0] act_mem[512];
  logic [79:0] job_mem[MAX_JOBS];
  logic [64*COLS-1:0] exp_mem[MAX_ROWS];
  int job_count;
  int row_count;

  // Per-job schedule record
  int first_req[MAX_JOBS];
  int last_req[MAX_JOBS];
  int accept_cyc[MAX_JOBS];
  int cyc = 0;
  int errors = 0;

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

  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // Count accepted jobs
  int accepted = 0;

  always @(posedge clk) begin
    if (rst_n && seq_job_valid && mxe_job_ready) begin
      accept_cyc[accepted] = cyc;
      accepted <= accepted + 1;
    end
  end

  function automatic int fld(logic [PKD_JOB_W-1:0] job, int lsb, int width);
    return int'((job >> lsb) & ((1 << width) - 1));
  endfunction

  function automatic logic [16*ROWS-1:0] junk_wt();
    logic [16*ROWS-1:0] value;
    for (int i = 0; i < ROWS / 2; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [16*COLS-1:0] junk_act();
    logic [16*COLS-1:0] value;
    for (int i = 0; i < (COLS + 1) / 2; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cyc);
    $fatal(1, "%s", reason);
  endtask

  // Weight bank and activation source, two clocks of read latency
  logic [16*ROWS-1:0] wt_d1, wt_d2;
  logic [16*COLS-1:0] act_d1, act_d2;
  logic hid_d1, hid_d2;

  always @(posedge clk) begin
    wt_d1 <= mxe_wt_rd_en ? wt_mem[{mxe_wt_rd_bank, mxe_wt_rd_addr}] : junk_wt();
    act_d1 <= mxe_act_rd_en ? act_mem[{mxe_act_rd_hid, mxe_act_rd_slot,
                                       mxe_act_rd_hid & mxe_act_rd_buf, mxe_act_rd_row}] : junk_act();
    hid_d1 <= mxe_act_rd_hid;
    wt_d2 <= wt_d1;
    act_d2 <= act_d1;
    hid_d2 <= hid_d1;
  end

  assign spad_wt_rd_data = wt_d2;
  assign seq_act_rd_data = hid_d2 ? ~act_d2 : act_d2;
  assign pp_act_rd_data  = hid_d2 ? act_d2 : ~act_d2;

  // Check the step requests against the job list
  int req_job = -1;
  int req_step = 0;

  always @(posedge clk) begin
    if (rst_n && mxe_wt_rd_en) begin
      logic [PKD_JOB_W-1:0] job;
      if (!mxe_act_rd_en) fail("weight and activation requests differ");
      if (req_job < 0 || req_step == fld(
              job_mem[req_job][PKD_JOB_W-1:0], PKD_JOB_K_LSB, PKD_JOB_K_W
          )) begin
        req_job++;
        req_step = 0;
        first_req[req_job] = cyc;
        if (req_job >= job_count) fail("request beyond the job list");
      end
      job = job_mem[req_job][PKD_JOB_W-1:0];
      if (mxe_act_rd_row != req_step)
        fail($sformatf("job %0d step %0d requested row %0d", req_job, req_step, mxe_act_rd_row));
      if (mxe_wt_rd_addr != 8'(fld(job, PKD_JOB_WBASE_LSB, PKD_JOB_WBASE_W) + req_step))
        fail("weight address");
      if (mxe_wt_rd_bank != job[PKD_JOB_BANK_LSB]) fail("weight bank");
      if (mxe_act_rd_hid != job[PKD_JOB_SRC_HID_LSB] || mxe_act_rd_slot != job[PKD_JOB_SLOT_LSB] ||
          (mxe_act_rd_hid && mxe_act_rd_buf != job[PKD_JOB_SRC_BUF_LSB]))
        fail("activation source");
      if (req_step > 0 && last_req[req_job] != cyc - 1)
        fail($sformatf("job %0d stalled inside", req_job));
      last_req[req_job] = cyc;
      req_step++;
    end else if (rst_n && req_job >= 0 && req_step != 0 && req_step < fld(
            job_mem[req_job][PKD_JOB_W-1:0], PKD_JOB_K_LSB, PKD_JOB_K_W
        )) begin
      fail($sformatf("job %0d stalled after step %0d", req_job, req_step));
    end
  end

  // Check the drain against the expected dot products
  int drn_job = 0;
  int drn_row = 0;
  int exp_index = 0;
  int data_index[$];
  int data_due[$];
  int checked = 0;

  always @(posedge clk) begin
    if (rst_n && mxe_drn_valid) begin
      logic [PKD_JOB_W-1:0] job;
      if (drn_job >= job_count) fail("drain beyond the job list");
      job = job_mem[drn_job][PKD_JOB_W-1:0];
      if (mxe_drn_job != job)
        fail($sformatf("drain header of job %0d carries another job", drn_job));
      if (mxe_drn_row != drn_row)
        fail($sformatf("job %0d drained row %0d, expected %0d", drn_job, mxe_drn_row, drn_row));
      if (drn_row == 0 && cyc != last_req[drn_job] + PKD_MXE_HDR_OFS)
        fail($sformatf(
             "job %0d drain started at %0d, last step at %0d", drn_job, cyc, last_req[drn_job]));
      data_index.push_back(exp_index);
      data_due.push_back(cyc + PKD_MXE_DRN_LEAD);
      exp_index++;
      drn_row++;
      if (drn_row == fld(job, PKD_JOB_N_LSB, PKD_JOB_N_W)) begin
        drn_row = 0;
        drn_job++;
      end
    end else if (rst_n && drn_row != 0) begin
      fail($sformatf("drain of job %0d broke off at row %0d", drn_job, drn_row));
    end
    if (data_due.size() > 0 && data_due[0] == cyc) begin
      int index;
      index = data_index.pop_front();
      void'(data_due.pop_front());
      for (int c = 0; c < COLS; c++) begin
        int got_i, got_q, exp_i, exp_q;
        got_i = mxe_drn_acc_i[32*c+:32];
        got_q = mxe_drn_acc_q[32*c+:32];
        exp_i = exp_mem[index][32*c+:32];
        exp_q = exp_mem[index][32*COLS+32*c+:32];
        if (got_i != exp_i || got_q != exp_q) begin
          $display("row %0d column %0d: got (%0d, %0d) expected (%0d, %0d)", index, c, got_i,
                   got_q, exp_i, exp_q);
          errors++;
        end
      end
      if (errors) fail("accumulator mismatch");
      checked++;
    end
  end

  // Check the schedule of back-to-back jobs
  task automatic check_schedule();
    if (first_req[0] != accept_cyc[0] + 2)
      fail("first job did not start two clocks after it was taken");
    for (int j = 1; j < job_count; j++) begin
      int k, n_prev, earliest;
      k = fld(job_mem[j][PKD_JOB_W-1:0], PKD_JOB_K_LSB, PKD_JOB_K_W);
      n_prev = fld(job_mem[j-1][PKD_JOB_W-1:0], PKD_JOB_N_LSB, PKD_JOB_N_W);
      earliest = accept_cyc[j] + 2;
      if (last_req[j-1] + 1 > earliest) earliest = last_req[j-1] + 1;
      if (last_req[j-1] + n_prev - k + 1 > earliest) earliest = last_req[j-1] + n_prev - k + 1;
      if (first_req[j] != earliest)
        fail($sformatf("job %0d started at %0d, schedule gives %0d", j, first_req[j], earliest));
    end
  endtask

  // Drive the jobs
  initial begin
    int fd;
    string out;
    seq_job_valid = 1'b0;
    seq_job = '0;
    fd = $fopen("counts.txt", "r");
    if (fd == 0) fail("counts.txt missing");
    if ($fscanf(fd, "%d %d", job_count, row_count) != 2) fail("counts.txt unreadable");
    $fclose(fd);
    $readmemh("wt.hex", wt_mem);
    $readmemh("act.hex", act_mem);
    $readmemh("jobs.hex", job_mem, 0, job_count - 1);
    $readmemh("exp.hex", exp_mem, 0, row_count - 1);
    $display("tb: LANES=%0d ROWS=%0d COLS=%0d, %0d jobs, %0d rows", LANES, ROWS, COLS, job_count,
             row_count);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!mxe_idle) fail("not idle after reset");

    $display("tb: issuing jobs");
    @(posedge clk);
    #1;
    for (int j = 0; j < job_count; j++) begin
      repeat (int'(job_mem[j][79:64])) begin
        seq_job_valid = 1'b0;
        @(posedge clk);
        #1;
      end
      seq_job_valid = 1'b1;
      seq_job = job_mem[j][PKD_JOB_W-1:0];
      do begin
        @(posedge clk);
        #1;
      end while (accepted <= j);
      if (j % 8 == 0) $display("tb: job %0d accepted at cycle %0d", j, accept_cyc[j]);
    end
    seq_job_valid = 1'b0;

    $display("tb: waiting for the drain");
    while (checked < row_count) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!mxe_idle) fail("not idle at the end");
    check_schedule();
    $display("tb: %0d jobs, %0d rows checked bit-exact, schedule as specified", job_count, checked);
    $display("TEST PASSED");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fail("watchdog");
  end

endmodule
