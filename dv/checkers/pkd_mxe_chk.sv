// Matrix engine checker

module pkd_mxe_chk #(
    parameter integer JOB_W = 51,
    parameter integer ROWS  = 32,
    parameter integer COLS  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic seq_job_valid,
    input logic [JOB_W-1:0] seq_job,
    input logic mxe_job_ready,
    input logic mxe_wt_rd_en,
    input logic mxe_wt_rd_bank,
    input logic [7:0] mxe_wt_rd_addr,
    input logic mxe_act_rd_en,
    input logic mxe_act_rd_hid,
    input logic mxe_act_rd_slot,
    input logic mxe_act_rd_buf,
    input logic [5:0] mxe_act_rd_row,
    input logic mxe_drn_valid,
    input logic [4:0] mxe_drn_row,
    input logic [JOB_W-1:0] mxe_drn_job,
    input logic mxe_idle
);

  `include "pkd_job.vh"

  function automatic int unsigned field(logic [PKD_JOB_W-1:0] job, int lsb, int width);
    return int'((job >> lsb) & ((1 << width) - 1));
  endfunction

  // Model the accepted, issuing and finished jobs
  logic [PKD_JOB_W-1:0] queue[2];
  int unsigned queued;
  logic start;
  logic [PKD_JOB_W-1:0] cur_job;
  logic [PKD_JOB_W-1:0] cur_job_now;
  logic [PKD_JOB_W-1:0] fin_job[1:3];
  logic [3:1] fin_vld;
  int unsigned since_last;
  int unsigned prev_n;
  int unsigned drn_n;
  logic take;
  logic step_last;
  int unsigned cur_k;

  assign take = seq_job_valid && mxe_job_ready;
  assign start = mxe_wt_rd_en && mxe_act_rd_row == 0;
  assign cur_job_now = start ? queue[0] : cur_job;
  assign cur_k = field(cur_job_now, PKD_JOB_K_LSB, PKD_JOB_K_W);
  assign step_last = mxe_wt_rd_en && (mxe_act_rd_row == cur_k - 1);
  assign drn_n = field(mxe_drn_job, PKD_JOB_N_LSB, PKD_JOB_N_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= 0;
      fin_vld <= '0;
      since_last <= 1000;
      prev_n <= 0;
    end else begin
      if (start && take) begin
        queue[0] <= (queued == 1) ? seq_job : queue[1];
        queue[1] <= seq_job;
      end else if (start) begin
        queue[0] <= queue[1];
      end else if (take) begin
        queue[queued[0]] <= seq_job;
      end
      queued <= queued + int'(take) - int'(start);
      if (step_last) begin
        since_last <= 1;
        prev_n <= field(cur_job_now, PKD_JOB_N_LSB, PKD_JOB_N_W);
      end else if (since_last < 1000) begin
        since_last <= since_last + 1;
      end
      fin_vld <= {fin_vld[2:1], step_last};
      fin_job[1] <= cur_job_now;
      fin_job[2] <= fin_job[1];
      fin_job[3] <= fin_job[2];
    end
  end

  always_ff @(posedge clk) begin
    if (start) cur_job <= queue[0];
  end


  // Job handshake
  job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_job_valid && !mxe_job_ready |=> seq_job_valid && $stable(
      seq_job
  ))
  else $error("job dropped or changed before it was accepted");

  job_legal :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> field(
      seq_job, PKD_JOB_K_LSB, PKD_JOB_K_W
  ) inside {[1 : PKD_MXE_K_MAX]} && field(
      seq_job, PKD_JOB_N_LSB, PKD_JOB_N_W
  ) inside {[1 : ROWS]} && field(
      seq_job, PKD_JOB_WCNT_LSB, PKD_JOB_WCNT_W
  ) inside {[1 : COLS]} && (!seq_job[PKD_JOB_SRC_HID_LSB] || field(
      seq_job, PKD_JOB_K_LSB, PKD_JOB_K_W
  ) <= ROWS))
  else $error("job descriptor out of range");

  // At most one job waits behind the one being issued
  // A second job is taken only in the clock before the waiting one starts
  job_single_pending :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> queued - int'(start) <= 1)
  else $error("job accepted while two are waiting");

  job_take_start :
  assert property (@(posedge clk) disable iff (!rst_n) take && queued - int'(start) == 1 |=> start)
  else $error("job accepted while the waiting one cannot start");

  step_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> queued != 0)
  else $error("step issued without an accepted job");

  // Steps run in lock step with no stall inside a job
  step_ports :
  assert property (@(posedge clk) disable iff (!rst_n) mxe_wt_rd_en == mxe_act_rd_en)
  else $error("weight and activation requests differ");

  step_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_wt_rd_en |-> mxe_wt_rd_addr == 8'(cur_job_now[PKD_JOB_WBASE_LSB+:PKD_JOB_WBASE_W] + mxe_act_rd_row)
      && mxe_wt_rd_bank == cur_job_now[PKD_JOB_BANK_LSB] &&
      mxe_act_rd_hid == cur_job_now[PKD_JOB_SRC_HID_LSB] &&
      mxe_act_rd_slot == cur_job_now[PKD_JOB_SLOT_LSB] &&
      mxe_act_rd_buf == cur_job_now[PKD_JOB_SRC_BUF_LSB])
  else $error("step request does not match its job");

  step_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_wt_rd_en && mxe_act_rd_row != cur_k - 1 |=>
      mxe_wt_rd_en && mxe_act_rd_row == $past(
      mxe_act_rd_row
  ) + 1)
  else $error("job stalled or skipped a step");

  // Shadows are free at a job's end
  shadow_free :
  assert property (@(posedge clk) disable iff (!rst_n) step_last |-> since_last >= prev_n)
  else $error("job ends while the previous drain still holds the shadows");

  // Drain rows in order, row 0 first, three clocks after the last step
  drain_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_drn_valid && mxe_drn_row == 0 |-> fin_vld[3] && mxe_drn_job == fin_job[3])
  else $error("drain started without a finished job");

  drain_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    fin_vld[3] |-> mxe_drn_valid && mxe_drn_row == 0)
  else $error("finished job not drained on time");

  drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_drn_valid && mxe_drn_row != drn_n - 1 |=>
      mxe_drn_valid && mxe_drn_row == $past(
      mxe_drn_row
  ) + 1 && $stable(
      mxe_drn_job
  ))
  else $error("drain rows out of order");

  drain_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_drn_valid && mxe_drn_row == drn_n - 1 |=> !mxe_drn_valid || mxe_drn_row == 0)
  else $error("drain ran past the last row");

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) mxe_idle |-> !mxe_wt_rd_en && !mxe_drn_valid)
  else $error("idle while busy");

  // Formal proof properties, issue schedule and completion bound
  // A job taken in clock A has its first step at max(A + 2, L + 1, L + Np - K + 1), with L and Np the
  // last step and row count of the job before it, and its last drain header at F + K + N + 1. Its last
  // row therefore leaves by A + K + N + 4 + max(2, Kp + Np).
  int fv_cyc;
  logic [PKD_JOB_W-1:0] fv_job_q[$];
  int fv_taken_q[$];
  int fv_wait_q[$];
  int fv_first_q[$];
  int unsigned fv_started;
  int fv_prev_cost;
  int fv_last_cyc;
  int unsigned fv_last_n;
  logic [PKD_JOB_W-1:0] fv_cur_job;
  logic fv_start;
  logic fv_start_job;
  logic fv_last;
  logic fv_drain_end;
  logic [PKD_JOB_W-1:0] fv_issue_job;
  int unsigned fv_k;
  int unsigned fv_pend_k;
  int fv_due;
  logic fv_start_ok;
  logic fv_end_ok;

  assign fv_start = mxe_wt_rd_en && mxe_act_rd_row == 0;
  assign fv_drain_end = mxe_drn_valid && mxe_drn_row == drn_n - 1;

  always_comb begin
    fv_start_job = fv_start && fv_started < fv_job_q.size();
    fv_issue_job = fv_cur_job;
    if (fv_start && fv_started < fv_job_q.size()) fv_issue_job = fv_job_q[fv_started];
    fv_k = field(fv_issue_job, PKD_JOB_K_LSB, PKD_JOB_K_W);
    fv_last = mxe_wt_rd_en && mxe_act_rd_row == fv_k - 1;

    // First step at the earliest clock of the rule
    fv_start_ok = 1'b0;
    fv_pend_k = 0;
    fv_due = 0;
    if (fv_started < fv_job_q.size()) begin
      fv_pend_k = field(fv_job_q[fv_started], PKD_JOB_K_LSB, PKD_JOB_K_W);
      fv_due = fv_taken_q[fv_started] + 2;
      if (fv_last_cyc + 1 > fv_due) fv_due = fv_last_cyc + 1;
      if (fv_last_cyc + int'(fv_last_n) - int'(fv_pend_k) + 1 > fv_due) begin
        fv_due = fv_last_cyc + int'(fv_last_n) - int'(fv_pend_k) + 1;
      end
      fv_start_ok = fv_cyc == fv_due;
    end

    // Last row in order, at its fixed time and inside its bound
    fv_end_ok = 1'b0;
    if (fv_job_q.size() != 0 && fv_started != 0) begin
      fv_end_ok = mxe_drn_job == fv_job_q[0] && fv_cyc ==
          fv_first_q[0] + int'(field(fv_job_q[0], PKD_JOB_K_LSB, PKD_JOB_K_W)) + int'(drn_n) + 1 &&
          fv_cyc + 3 <= fv_taken_q[0] + int'(field(fv_job_q[0], PKD_JOB_K_LSB, PKD_JOB_K_W)) +
          int'(drn_n) + 4 + fv_wait_q[0];
    end
  end

  // Queues are updated with blocking operations so the pop comes after the write of the same clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_cyc <= 0;
      fv_job_q.delete();
      fv_taken_q.delete();
      fv_wait_q.delete();
      fv_first_q.delete();
      fv_started <= 0;
      fv_prev_cost <= 0;
      fv_last_cyc <= -1000;
      fv_last_n <= 0;
    end else begin
      fv_cyc <= fv_cyc + 1;
      if (fv_start_job) begin
        fv_first_q[fv_started] = fv_cyc;
        fv_cur_job <= fv_job_q[fv_started];
      end
      if (fv_last) begin
        fv_last_cyc <= fv_cyc;
        fv_last_n   <= field(fv_issue_job, PKD_JOB_N_LSB, PKD_JOB_N_W);
      end
      if (fv_drain_end && fv_job_q.size() != 0) begin
        void'(fv_job_q.pop_front());
        void'(fv_taken_q.pop_front());
        void'(fv_wait_q.pop_front());
        void'(fv_first_q.pop_front());
      end
      if (take) begin
        fv_job_q.push_back(seq_job);
        fv_taken_q.push_back(fv_cyc);
        fv_wait_q.push_back(fv_prev_cost > 2 ? fv_prev_cost : 2);
        fv_first_q.push_back(0);
        fv_prev_cost <= int'(field(
            seq_job, PKD_JOB_K_LSB, PKD_JOB_K_W
        )) + int'(field(
            seq_job, PKD_JOB_N_LSB, PKD_JOB_N_W
        ));
      end
      fv_started <= fv_started + int'(fv_start_job) - int'(fv_drain_end && fv_started != 0);
    end
  end

  fv_first_step :
  assert property (@(posedge clk) disable iff (!rst_n) fv_start |-> fv_start_ok)
  else $error("first step at clock %0d, the issue rule gives %0d", fv_cyc, fv_due);

  fv_first_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fv_started < fv_job_q.size() && !mxe_wt_rd_en && fv_cyc >= fv_due))
  else
    $error(
        "job waits past clock %0d that the issue rule gives (taken %0d, last step %0d, Np %0d, K %0d)",
        fv_due,
        fv_taken_q[fv_started],
        fv_last_cyc,
        fv_last_n,
        fv_pend_k
    );

  fv_drain_job :
  assert property (@(posedge clk) disable iff (!rst_n) fv_drain_end |-> fv_end_ok)
  else $error("job drained out of order, off its time or past its bound");


endmodule

bind pkd_mxe pkd_mxe_chk #(
    .JOB_W(PKD_JOB_W),
    .ROWS (ROWS),
    .COLS (COLS)
) u_pkd_mxe_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_job_valid  (seq_job_valid),
    .seq_job        (seq_job),
    .mxe_job_ready  (mxe_job_ready),
    .mxe_wt_rd_en   (mxe_wt_rd_en),
    .mxe_wt_rd_bank (mxe_wt_rd_bank),
    .mxe_wt_rd_addr (mxe_wt_rd_addr),
    .mxe_act_rd_en  (mxe_act_rd_en),
    .mxe_act_rd_hid (mxe_act_rd_hid),
    .mxe_act_rd_slot(mxe_act_rd_slot),
    .mxe_act_rd_buf (mxe_act_rd_buf),
    .mxe_act_rd_row (mxe_act_rd_row),
    .mxe_drn_valid  (mxe_drn_valid),
    .mxe_drn_row    (mxe_drn_row),
    .mxe_drn_job    (mxe_drn_job),
    .mxe_idle       (mxe_idle)
);
