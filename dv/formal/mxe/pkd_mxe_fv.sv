// Matrix engine formal harness

module pkd_mxe_fv (
    clk,
    rst_n,
    seq_job_valid,
    seq_job,
    spad_wt_rd_data,
    seq_act_rd_data,
    pp_act_rd_data
);

  parameter integer ROWS = 32;
  parameter integer COLS = 2;
  parameter integer K_MAX = 64;

  `include "pkd_job.vh"

  localparam integer SINCE_MAX = 63;
  localparam integer AGE_MAX = 255;

  input wire clk;
  input wire rst_n;
  input wire seq_job_valid;
  input wire [PKD_JOB_W-1:0] seq_job;
  input wire [16*ROWS-1:0] spad_wt_rd_data;
  input wire [16*COLS-1:0] seq_act_rd_data;
  input wire [16*COLS-1:0] pp_act_rd_data;

  wire mxe_job_ready;
  wire mxe_wt_rd_en;
  wire mxe_wt_rd_bank;
  wire [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  wire mxe_act_rd_en;
  wire mxe_act_rd_hid;
  wire mxe_act_rd_slot;
  wire mxe_act_rd_buf;
  wire [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  wire mxe_drn_valid;
  wire [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  wire [PKD_JOB_W-1:0] mxe_drn_job;
  wire [PKD_MXE_ACC_W*COLS-1:0] mxe_drn_acc_i;
  wire [PKD_MXE_ACC_W*COLS-1:0] mxe_drn_acc_q;
  wire mxe_idle;

  pkd_mxe #(
      .LANES(1),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_mxe (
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

  function automatic [PKD_JOB_K_W-1:0] job_k(input [PKD_JOB_W-1:0] job);
    job_k = job[PKD_JOB_K_LSB+:PKD_JOB_K_W];
  endfunction

  function automatic [PKD_JOB_N_W-1:0] job_n(input [PKD_JOB_W-1:0] job);
    job_n = job[PKD_JOB_N_LSB+:PKD_JOB_N_W];
  endfunction

  function automatic [7:0] job_cost(input [PKD_JOB_W-1:0] job);
    job_cost = {1'b0, job_k(job)} + {2'b00, job_n(job)};
  endfunction

  // Start in reset
  reg fv_init = 1'b1;
  always @(posedge clk) fv_init <= 1'b0;

  wire take = seq_job_valid && mxe_job_ready;

  // Remember an offer that was not taken
  reg offer_wait;
  reg [PKD_JOB_W-1:0] offer_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait <= 1'b0;
    end else begin
      offer_wait <= seq_job_valid && !mxe_job_ready;
    end
  end

  always @(posedge clk) offer_job <= seq_job;

  // Constrain the sequencer to legal jobs that hold until taken
  always @(*) begin
    if (fv_init) assume (!rst_n);
    if (rst_n && offer_wait) assume (seq_job_valid && seq_job == offer_job);
    if (seq_job_valid) begin
      assume (job_k(seq_job) >= 1 && job_k(seq_job) <= K_MAX);
      assume (job_n(seq_job) >= 1 && job_n(seq_job) <= ROWS);
      assume (seq_job[PKD_JOB_WCNT_LSB+:PKD_JOB_WCNT_W] >= 1);
      assume (seq_job[PKD_JOB_WCNT_LSB+:PKD_JOB_WCNT_W] <= COLS);
      assume (!seq_job[PKD_JOB_SRC_HID_LSB] || job_k(seq_job) <= ROWS);
    end
  end

  // Reference schedule, first step at max(A + 2, L + 1, L + N_prev - K + 1)
  reg model_pend;
  reg [PKD_JOB_W-1:0] model_pend_job;
  reg model_en;
  reg [PKD_MXE_STEP_W-1:0] model_row;
  reg [PKD_JOB_W-1:0] model_job;
  reg [5:0] model_since;
  reg [PKD_JOB_N_W-1:0] model_prev_n;

  wire model_last = model_en && ({1'b0, model_row} == job_k(model_job) - 1'b1);
  wire [6:0] model_since_eff = model_last ? 7'd0 : {1'b0, model_since};
  wire [6:0] model_prev_eff = model_last ? {1'b0, job_n(model_job)} : {1'b0, model_prev_n};
  wire model_start = model_pend && (!model_en || model_last) && (model_since_eff + job_k(
      model_pend_job
  ) >= model_prev_eff);
  wire model_ready = !model_pend || model_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pend <= 1'b0;
      model_pend_job <= {PKD_JOB_W{1'b0}};
      model_en <= 1'b0;
      model_row <= {PKD_MXE_STEP_W{1'b0}};
      model_job <= {PKD_JOB_W{1'b0}};
      model_since <= SINCE_MAX[5:0];
      model_prev_n <= {PKD_JOB_N_W{1'b0}};
    end else begin
      if (take) begin
        model_pend <= 1'b1;
        model_pend_job <= seq_job;
      end else if (model_start) begin
        model_pend <= 1'b0;
      end

      if (model_start) begin
        model_en  <= 1'b1;
        model_row <= {PKD_MXE_STEP_W{1'b0}};
        model_job <= model_pend_job;
      end else if (model_en && !model_last) begin
        model_row <= model_row + 1'b1;
      end else begin
        model_en <= 1'b0;
      end

      if (model_last) begin
        model_since  <= 6'd1;
        model_prev_n <= job_n(model_job);
      end else if (model_since != SINCE_MAX[5:0]) begin
        model_since <= model_since + 1'b1;
      end
    end
  end

  // Reference drain, header of row r in clock L + 3 + r
  reg [1:0] model_fin;
  reg [PKD_JOB_W-1:0] model_fin_job0;
  reg [PKD_JOB_W-1:0] model_fin_job1;
  reg model_drn_valid;
  reg [PKD_MXE_ROW_W-1:0] model_drn_row;
  reg [PKD_JOB_W-1:0] model_drn_job;
  reg [1:0] model_step_dly;
  reg [2:0] model_tail;

  wire model_drn_end = model_drn_valid && ({1'b0, model_drn_row} == job_n(model_drn_job) - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_fin <= 2'b00;
      model_fin_job0 <= {PKD_JOB_W{1'b0}};
      model_fin_job1 <= {PKD_JOB_W{1'b0}};
      model_drn_valid <= 1'b0;
      model_drn_row <= {PKD_MXE_ROW_W{1'b0}};
      model_drn_job <= {PKD_JOB_W{1'b0}};
      model_step_dly <= 2'b00;
      model_tail <= 3'b000;
    end else begin
      model_fin <= {model_fin[0], model_last};
      model_fin_job0 <= model_job;
      model_fin_job1 <= model_fin_job0;
      if (model_fin[1]) begin
        model_drn_valid <= 1'b1;
        model_drn_row   <= {PKD_MXE_ROW_W{1'b0}};
        model_drn_job   <= model_fin_job1;
      end else if (model_drn_end) begin
        model_drn_valid <= 1'b0;
      end else if (model_drn_valid) begin
        model_drn_row <= model_drn_row + 1'b1;
      end
      model_step_dly <= {model_step_dly[0], model_en};
      model_tail <= {model_tail[1:0], model_drn_valid};
    end
  end

  // Track accepted jobs until their last drain header
  wire drain_end = mxe_drn_valid && ({1'b0, mxe_drn_row} == job_n(mxe_drn_job) - 1'b1);
  reg [2:0] outstanding;
  reg [7:0] prev_cost;
  reg [7:0] pend_limit;
  reg [7:0] pend_age;
  reg [PKD_JOB_K_W-1:0] model_prev_k;

  // A job taken in clock A has its first step by A + max(2, Kp + Np), Kp and Np of the job before it
  wire [7:0] take_cost = job_cost(seq_job);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 3'd0;
      prev_cost <= 8'd0;
      pend_limit <= 8'd0;
      pend_age <= 8'd0;
      model_prev_k <= {PKD_JOB_K_W{1'b0}};
    end else begin
      outstanding <= outstanding + {2'b00, take} - {2'b00, drain_end};
      if (take) begin
        prev_cost  <= take_cost;
        pend_limit <= (prev_cost > 8'd2) ? prev_cost : 8'd2;
        pend_age   <= 8'd1;
      end else if (model_pend && pend_age != AGE_MAX[7:0]) begin
        pend_age <= pend_age + 1'b1;
      end
      if (model_last) model_prev_k <= job_k(model_job);
    end
  end

  wire [PKD_JOB_K_W-1:0] pend_k = job_k(model_pend_job);
  wire [3:0] model_in_flight = {3'b000, model_pend} + {3'b000, model_en} + {3'b000, model_fin[0]}
      + {3'b000, model_fin[1]} + {3'b000, model_drn_valid};
  wire [5:0] model_gap = ({1'b0, model_prev_n} > {1'b0, model_since} + 7'd1)
      ? model_prev_n - model_since - 1'b1 : 6'd0;

  // Properties
  always @(posedge clk) begin
    if (rst_n && !fv_init) begin
      // Issue follows the reference schedule
      assert (mxe_job_ready == model_ready);
      assert (mxe_wt_rd_en == model_en);
      assert (mxe_act_rd_en == model_en);
      if (model_en) begin
        assert (mxe_act_rd_row == model_row);
        assert (mxe_wt_rd_addr == model_job[PKD_JOB_WBASE_LSB+:PKD_JOB_WBASE_W] + {2'b00, model_row});
        assert (mxe_wt_rd_bank == model_job[PKD_JOB_BANK_LSB]);
        assert (mxe_act_rd_hid == model_job[PKD_JOB_SRC_HID_LSB]);
        assert (mxe_act_rd_slot == model_job[PKD_JOB_SLOT_LSB]);
        assert (mxe_act_rd_buf == model_job[PKD_JOB_SRC_BUF_LSB]);
      end

      // Drain follows the reference timing
      assert (mxe_drn_valid == model_drn_valid);
      if (model_drn_valid) begin
        assert (mxe_drn_row == model_drn_row);
        assert (mxe_drn_job == model_drn_job);
      end
      assert (!(model_fin[1] && model_drn_valid && !model_drn_end));
      assert (mxe_idle == !(model_pend || model_en || (|model_step_dly) || model_drn_valid
          || (|model_tail)));

      // Every accepted job drains once, in order and within its bound
      assert (!(drain_end && outstanding == 3'd0));
      assert ({1'b0, outstanding} == model_in_flight);
      if (model_pend) assert (pend_age < pend_limit);

      // Relate the controller state to the reference
      assert (u_mxe.u_ctl.mxe_pend_vld == model_pend);
      if (model_pend) assert (u_mxe.u_ctl.mxe_pend_job == model_pend_job);
      assert (u_mxe.u_ctl.mxe_job_s0 == model_job);
      assert (u_mxe.u_ctl.mxe_step_s0 == model_row);
      if (model_en) begin
        assert (u_mxe.u_ctl.mxe_addr_s0 == model_job[PKD_JOB_WBASE_LSB+:PKD_JOB_WBASE_W]
            + {2'b00, model_row});
        assert ({1'b0, model_row} < job_k(model_job));
      end
      assert (u_mxe.u_ctl.mxe_gap == model_gap);
      assert (u_mxe.u_ctl.mxe_vld_s1 == model_step_dly[0]);
      assert (u_mxe.u_ctl.mxe_vld_s2 == model_step_dly[1]);
      assert (u_mxe.u_ctl.mxe_last_s1 == model_fin[0]);
      assert (u_mxe.u_ctl.mxe_last_s2 == model_fin[1]);
      if (model_fin[0]) assert (u_mxe.u_ctl.mxe_fin_job_s1 == model_fin_job0);
      if (model_fin[1]) assert (u_mxe.u_ctl.mxe_fin_job_s2 == model_fin_job1);
      assert (u_mxe.u_ctl.mxe_drn_row == model_drn_row);
      assert (u_mxe.u_ctl.mxe_drn_job == model_drn_job);
      assert (u_mxe.u_ctl.mxe_tail == model_tail);
      if (model_drn_valid) begin
        assert ({1'b0, model_drn_row} < job_n(model_drn_job));
        assert (job_n(model_drn_job) >= 1 && job_n(model_drn_job) <= ROWS);
      end
      if (model_en || model_last) begin
        assert (job_k(model_job) >= 1 && job_k(model_job) <= K_MAX);
        assert (job_n(model_job) >= 1 && job_n(model_job) <= ROWS);
      end
      if (model_fin[0]) assert (job_n(model_fin_job0) >= 1 && job_n(model_fin_job0) <= ROWS);
      if (model_fin[1]) assert (job_n(model_fin_job1) >= 1 && job_n(model_fin_job1) <= ROWS);
      if (model_pend) begin
        assert (pend_k >= 1 && pend_k <= K_MAX);
        assert (job_n(model_pend_job) >= 1 && job_n(model_pend_job) <= ROWS);
      end
      assert (model_prev_n <= ROWS && model_prev_k <= K_MAX);

      // Bound the wait of the pending job by the progress of the one ahead
      if (model_pend && model_en) assert (pend_age <= {2'b00, model_row} + 8'd1);
      if (model_pend && !model_en && pend_age >= 8'd2) begin
        assert ({1'b0, model_since} + pend_k <= {1'b0, model_prev_n});
        assert (pend_age <= {2'b00, model_since} + {1'b0, model_prev_k});
      end
      if (!model_en) begin
        assert (model_prev_k == job_k(model_job) && model_prev_n == job_n(model_job));
      end
      if (model_pend && (model_en || pend_age >= 8'd2)) begin
        assert (pend_limit == ((job_cost(model_job) > 8'd2) ? job_cost(model_job) : 8'd2));
      end
      if (model_pend) assert (pend_limit >= 8'd2 && pend_age >= 8'd1);
      assert (prev_cost == job_cost(model_pend ? model_pend_job : model_job));

      // Relate the drain in progress to the last step that started it
      if (model_fin[0]) assert (model_since == 6'd1);
      if (model_fin[1] && !model_fin[0]) assert (model_since == 6'd2);
      if (model_drn_valid && !(|model_fin)) begin
        assert (model_since == {1'b0, model_drn_row} + 6'd3);
        assert (model_prev_n == job_n(model_drn_job));
      end
      if (model_drn_valid && model_fin[0]) begin
        assert ({1'b0, model_drn_row} + 6'd2 >= job_n(model_drn_job));
      end
      if (model_en) begin
        assert ({1'b0, model_since} + job_k(model_job) - 7'd1 - {1'b0, model_row} >=
                {1'b0, model_prev_n});
      end
    end
  end

endmodule
