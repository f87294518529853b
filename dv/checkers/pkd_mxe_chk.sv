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
