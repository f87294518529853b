// Matrix engine job controller

module pkd_mxe_ctl (
    clk,
    rst_n,
    seq_job_valid,
    seq_job,
    mxe_job_ready,
    mxe_wt_rd_en,
    mxe_wt_rd_bank,
    mxe_wt_rd_addr,
    mxe_act_rd_en,
    mxe_act_rd_hid,
    mxe_act_rd_slot,
    mxe_act_rd_buf,
    mxe_act_rd_row,
    mxe_vld_s2,
    mxe_first_s2,
    mxe_last_s2,
    mxe_shift_s2,
    mxe_hid_s2,
    mxe_drn_valid,
    mxe_drn_row,
    mxe_drn_job,
    mxe_idle
);

  parameter integer COLS = 16;

  `include "pkd_job.vh"

  input wire clk;
  input wire rst_n;

  // Job handshake
  input wire seq_job_valid;
  input wire [PKD_JOB_W-1:0] seq_job;
  output wire mxe_job_ready;

  // Read requests, one step per clock
  output reg mxe_wt_rd_en;
  output wire mxe_wt_rd_bank;
  output wire [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  output wire mxe_act_rd_en;
  output wire mxe_act_rd_hid;
  output wire mxe_act_rd_slot;
  output wire mxe_act_rd_buf;
  output wire [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;

  // Step controls at data arrival
  output reg mxe_vld_s2;
  output reg mxe_first_s2;
  output reg mxe_last_s2;
  output reg mxe_shift_s2;
  output reg [COLS-1:0] mxe_hid_s2;

  // Drain header
  output reg mxe_drn_valid;
  output reg [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  output reg [PKD_JOB_W-1:0] mxe_drn_job;
  output wire mxe_idle;

  // Pending job
  reg mxe_pend_vld;
  reg [PKD_JOB_W-1:0] mxe_pend_job;

  // Step issue state
  reg [PKD_MXE_STEP_W-1:0] mxe_step_s0;
  reg [PKD_MXE_WADDR_W-1:0] mxe_addr_s0;
  reg [PKD_JOB_W-1:0] mxe_job_s0;
  reg [PKD_JOB_N_W-1:0] mxe_gap;

  // Step control delay
  reg mxe_vld_s1;
  reg mxe_first_s1;
  reg mxe_last_s1;
  reg mxe_hid_s1;
  reg [PKD_JOB_W-1:0] mxe_fin_job_s1;
  reg [PKD_JOB_W-1:0] mxe_fin_job_s2;

  // Drain data tail
  reg [2:0] mxe_tail;

  wire [PKD_JOB_K_W-1:0] mxe_cur_k;
  wire [PKD_JOB_N_W-1:0] mxe_cur_n;
  wire [PKD_JOB_K_W-1:0] mxe_pend_k;
  wire [PKD_JOB_N_W-1:0] mxe_drn_n;
  wire mxe_first_s0;
  wire mxe_last_s0;
  wire [PKD_JOB_N_W-1:0] mxe_gap_eff;
  wire mxe_start;
  wire mxe_take;
  reg mxe_drn_valid_nx;
  reg [PKD_MXE_ROW_W-1:0] mxe_drn_row_nx;
  reg [PKD_JOB_W-1:0] mxe_drn_job_nx;
  wire [PKD_JOB_N_W-1:0] mxe_drn_n_nx;

  // Decode the current and pending jobs
  assign mxe_cur_k = mxe_job_s0[PKD_JOB_K_LSB+:PKD_JOB_K_W];
  assign mxe_cur_n = mxe_job_s0[PKD_JOB_N_LSB+:PKD_JOB_N_W];
  assign mxe_pend_k = mxe_pend_job[PKD_JOB_K_LSB+:PKD_JOB_K_W];
  assign mxe_drn_n = mxe_drn_job[PKD_JOB_N_LSB+:PKD_JOB_N_W];
  assign mxe_first_s0 = (mxe_step_s0 == {PKD_MXE_STEP_W{1'b0}});
  assign mxe_last_s0 = mxe_wt_rd_en && ({1'b0, mxe_step_s0} == mxe_cur_k - 1'b1);

  // Hold the next job until the shadows are free at its end
  // A job's shadows drain for N clocks after its last step, so the next job's last step may come no
  // earlier than N clocks after this one. The gap counts the clocks that are still short.
  assign mxe_gap_eff = mxe_last_s0 ? mxe_cur_n - 1'b1 : mxe_gap;
  assign mxe_start = mxe_pend_vld && (!mxe_wt_rd_en || mxe_last_s0) &&
      (mxe_pend_k > {1'b0, mxe_gap_eff});
  assign mxe_job_ready = !mxe_pend_vld || mxe_start;
  assign mxe_take = seq_job_valid && mxe_job_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mxe_pend_vld <= 1'b0;
      mxe_pend_job <= {PKD_JOB_W{1'b0}};
    end else begin
      if (mxe_take) begin
        mxe_pend_vld <= 1'b1;
        mxe_pend_job <= seq_job;
      end else if (mxe_start) begin
        mxe_pend_vld <= 1'b0;
      end
    end
  end

  // Issue one step per clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mxe_wt_rd_en <= 1'b0;
      mxe_step_s0 <= {PKD_MXE_STEP_W{1'b0}};
      mxe_addr_s0 <= {PKD_MXE_WADDR_W{1'b0}};
      mxe_job_s0 <= {PKD_JOB_W{1'b0}};
      mxe_gap <= {PKD_JOB_N_W{1'b0}};
    end else begin
      if (mxe_start) begin
        mxe_wt_rd_en <= 1'b1;
        mxe_step_s0  <= {PKD_MXE_STEP_W{1'b0}};
        mxe_addr_s0  <= mxe_pend_job[PKD_JOB_WBASE_LSB+:PKD_JOB_WBASE_W];
        mxe_job_s0   <= mxe_pend_job;
      end else if (mxe_wt_rd_en && !mxe_last_s0) begin
        mxe_step_s0 <= mxe_step_s0 + 1'b1;
        mxe_addr_s0 <= mxe_addr_s0 + 1'b1;
      end else begin
        mxe_wt_rd_en <= 1'b0;
      end
      mxe_gap <= (mxe_gap_eff == {PKD_JOB_N_W{1'b0}}) ? {PKD_JOB_N_W{1'b0}} : mxe_gap_eff - 1'b1;
    end
  end

  // Drive the read requests
  assign mxe_wt_rd_bank  = mxe_job_s0[PKD_JOB_BANK_LSB];
  assign mxe_wt_rd_addr  = mxe_addr_s0;
  assign mxe_act_rd_en   = mxe_wt_rd_en;
  assign mxe_act_rd_hid  = mxe_job_s0[PKD_JOB_SRC_HID_LSB];
  assign mxe_act_rd_slot = mxe_job_s0[PKD_JOB_SLOT_LSB];
  assign mxe_act_rd_buf  = mxe_job_s0[PKD_JOB_SRC_BUF_LSB];
  assign mxe_act_rd_row  = mxe_step_s0;

  // Delay the step controls to data arrival
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mxe_vld_s1   <= 1'b0;
      mxe_first_s1 <= 1'b0;
      mxe_last_s1  <= 1'b0;
      mxe_hid_s1   <= 1'b0;
      mxe_vld_s2   <= 1'b0;
      mxe_first_s2 <= 1'b0;
      mxe_last_s2  <= 1'b0;
      mxe_hid_s2   <= {COLS{1'b0}};
    end else begin
      mxe_vld_s1   <= mxe_wt_rd_en;
      mxe_first_s1 <= mxe_wt_rd_en && mxe_first_s0;
      mxe_last_s1  <= mxe_last_s0;
      mxe_hid_s1   <= mxe_act_rd_hid;
      mxe_vld_s2   <= mxe_vld_s1;
      mxe_first_s2 <= mxe_first_s1;
      mxe_last_s2  <= mxe_last_s1;
      mxe_hid_s2   <= {COLS{mxe_hid_s1}};
    end
  end

  // Carry the finishing job to the drain
  always @(posedge clk) begin
    mxe_fin_job_s1 <= mxe_job_s0;
    mxe_fin_job_s2 <= mxe_fin_job_s1;
  end

  // Count drain rows, three clocks ahead of their data
  assign mxe_drn_n_nx = mxe_drn_job_nx[PKD_JOB_N_LSB+:PKD_JOB_N_W];

  always @(*) begin
    mxe_drn_valid_nx = mxe_drn_valid;
    mxe_drn_row_nx   = mxe_drn_row;
    mxe_drn_job_nx   = mxe_drn_job;
    if (mxe_last_s2) begin
      mxe_drn_valid_nx = 1'b1;
      mxe_drn_row_nx   = {PKD_MXE_ROW_W{1'b0}};
      mxe_drn_job_nx   = mxe_fin_job_s2;
    end else if (mxe_drn_valid) begin
      if ({1'b0, mxe_drn_row} == mxe_drn_n - 1'b1) begin
        mxe_drn_valid_nx = 1'b0;
      end else begin
        mxe_drn_row_nx = mxe_drn_row + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mxe_drn_valid <= 1'b0;
      mxe_drn_row <= {PKD_MXE_ROW_W{1'b0}};
      mxe_drn_job <= {PKD_JOB_W{1'b0}};
      mxe_shift_s2 <= 1'b0;
      mxe_tail <= 3'b000;
    end else begin
      mxe_drn_valid <= mxe_drn_valid_nx;
      mxe_drn_row <= mxe_drn_row_nx;
      mxe_drn_job <= mxe_drn_job_nx;
      mxe_shift_s2 <= mxe_drn_valid_nx && ({1'b0, mxe_drn_row_nx} != mxe_drn_n_nx - 1'b1);
      mxe_tail <= {mxe_tail[1:0], mxe_drn_valid};
    end
  end

  // Report idle when nothing is pending, issued or draining
  assign mxe_idle = !(mxe_pend_vld || mxe_wt_rd_en || mxe_vld_s1 || mxe_vld_s2 ||
      mxe_drn_valid || (|mxe_tail));

endmodule
