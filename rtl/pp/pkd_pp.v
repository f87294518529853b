// Post-processing

module pkd_pp (
    clk,
    rst_n,
    mxe_drn_valid,
    mxe_drn_row,
    mxe_drn_job,
    mxe_drn_acc_i,
    mxe_drn_acc_q,
    pp_par_rd_en,
    pp_par_rd_bank,
    pp_par_rd_layer,
    pp_par_rd_row,
    spad_par_bias_i,
    spad_par_bias_q,
    spad_par_scale,
    spad_par_shift,
    spad_par_act,
    pp_tab_rd_en,
    pp_tab_rd_bank,
    spad_tab_rd_data,
    mxe_act_rd_en,
    mxe_act_rd_hid,
    mxe_act_rd_slot,
    mxe_act_rd_buf,
    mxe_act_rd_row,
    pp_act_rd_data,
    pp_done_valid,
    pp_done_job,
    pp_obuf_busy,
    pp_idle,
    seq_byp_valid,
    seq_byp_job,
    pp_byp_ready,
    seq_tag_cnt,
    seq_tag_erase,
    seq_tag_type,
    seq_tag_desc,
    seq_tag_bank,
    seq_tag_fstart,
    seq_tag_flast,
    pp_tag_pop,
    pp_eq_valid,
    dmap_eq_ready,
    pp_eq_cnt,
    pp_eq_i,
    pp_eq_q,
    pp_eq_erase,
    pp_eq_type,
    pp_eq_desc,
    pp_eq_bank,
    pp_eq_fstart,
    pp_eq_flast,
    pp_eq_wlast
);

  parameter integer LANES = 4;
  parameter integer ROWS = 32;
  parameter integer COLS = 4 * LANES;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer ACC_W = PKD_MXE_ACC_W;
  localparam integer HDR_W = 1 + PKD_MXE_ROW_W + PKD_JOB_W;
  localparam integer STAGES = PKD_PP_WR_OFS;
  localparam integer PART_I = 0;
  localparam integer PART_Q = 1;
  localparam integer TAB_COPIES = (2 * COLS > 16) ? 2 : 1;
  localparam integer TAB_Q = TAB_COPIES - 1;

  input wire clk;
  input wire rst_n;

  // Drain from the engine
  input wire mxe_drn_valid;
  input wire [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  input wire [PKD_JOB_W-1:0] mxe_drn_job;
  input wire [ACC_W*COLS-1:0] mxe_drn_acc_i;
  input wire [ACC_W*COLS-1:0] mxe_drn_acc_q;

  // Bank parameter read
  output wire pp_par_rd_en;
  output wire pp_par_rd_bank;
  output wire [PKD_MXE_LAYER_W-1:0] pp_par_rd_layer;
  output wire [PKD_MXE_ROW_W-1:0] pp_par_rd_row;
  input wire [PKD_PP_BIAS_W-1:0] spad_par_bias_i;
  input wire [PKD_PP_BIAS_W-1:0] spad_par_bias_q;
  input wire [PKD_PP_SCALE_W-1:0] spad_par_scale;
  input wire [PKD_PP_SHIFT_W-1:0] spad_par_shift;
  input wire [PKD_PP_ACT_W-1:0] spad_par_act;

  // Activation table read
  output wire pp_tab_rd_en;
  output wire pp_tab_rd_bank;
  input wire [PKD_PP_TAB_W-1:0] spad_tab_rd_data;

  // Hidden buffer read by the engine, which never reads past row 31 of a buffer
  input wire mxe_act_rd_en;
  input wire mxe_act_rd_hid;
  input wire mxe_act_rd_slot;
  input wire mxe_act_rd_buf;
  // verilator lint_off UNUSEDSIGNAL
  input wire [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  // verilator lint_on UNUSEDSIGNAL
  output wire [16*COLS-1:0] pp_act_rd_data;

  // Job completion and buffer state
  output reg pp_done_valid;
  output wire [PKD_JOB_W-1:0] pp_done_job;
  output wire [1:0] pp_obuf_busy;
  output reg pp_idle;

  // Close of a batch that runs no job
  input wire seq_byp_valid;
  input wire [PKD_JOB_W-1:0] seq_byp_job;
  output wire pp_byp_ready;

  // Symbol tag FIFO head
  input wire [CNT_W-1:0] seq_tag_cnt;
  input wire [LANES-1:0] seq_tag_erase;
  input wire [PKD_TYPE_W*LANES-1:0] seq_tag_type;
  input wire [PKD_DESC_IDX_W*LANES-1:0] seq_tag_desc;
  input wire [LANES-1:0] seq_tag_bank;
  input wire [LANES-1:0] seq_tag_fstart;
  input wire [LANES-1:0] seq_tag_flast;
  output wire [CNT_W-1:0] pp_tag_pop;

  // Equalized symbol stream
  output wire pp_eq_valid;
  input wire dmap_eq_ready;
  output wire [CNT_W-1:0] pp_eq_cnt;
  output wire [PKD_EQ_W*LANES-1:0] pp_eq_i;
  output wire [PKD_EQ_W*LANES-1:0] pp_eq_q;
  output wire [LANES-1:0] pp_eq_erase;
  output wire [PKD_TYPE_W*LANES-1:0] pp_eq_type;
  output wire [PKD_DESC_IDX_W*LANES-1:0] pp_eq_desc;
  output wire [LANES-1:0] pp_eq_bank;
  output wire [LANES-1:0] pp_eq_fstart;
  output wire [LANES-1:0] pp_eq_flast;
  output wire [LANES-1:0] pp_eq_wlast;

  // Header pipeline, stage s is hdr[s]
  reg [HDR_W-1:0] pp_hdr[1:STAGES];
  reg [STAGES:1] pp_byp;

  // Row parameters, one copy per part so no register drives more than COLS loads
  reg [PKD_PP_BIAS_W-1:0] pp_bias_s3[0:1];
  reg [PKD_PP_SCALE_W-1:0] pp_scale_s3[0:1];
  reg [PKD_PP_SCALE_W-1:0] pp_scale_s4[0:1];
  reg [PKD_PP_SHIFT_W-1:0] pp_shift_s3[0:1];
  reg [PKD_PP_SHIFT_W-1:0] pp_shift_s4[0:1];
  reg [PKD_PP_SHIFT_W-1:0] pp_shift_s5[0:1];
  reg [PKD_PP_SHIFT_W-1:0] pp_shift_s6[0:1];
  reg [PKD_PP_ACT_W*7-1:0] pp_act_pipe[0:1];
  reg [PKD_PP_TAB_W-1:0] pp_tab_s8[0:TAB_COPIES-1];

  reg pp_done_s9;
  reg pp_close_s10;

  wire [16*COLS-1:0] pp_z_s10;
  wire pp_hdr_vld_s10;
  wire [PKD_MXE_ROW_W-1:0] pp_hdr_row_s10;
  wire [PKD_JOB_W-1:0] pp_job_s10;
  wire [PKD_JOB_W-1:0] pp_job_s9;
  wire [PKD_JOB_W-1:0] pp_job_s5;
  wire [COLS-1:0] pp_win_en_s10;
  wire [4:0] pp_wcnt_s10;
  wire [STAGES:1] pp_busy;

  genvar s;
  genvar c;
  genvar p;

  // Request the row parameters with the header
  assign pp_par_rd_en = mxe_drn_valid;
  assign pp_par_rd_bank = mxe_drn_job[PKD_JOB_BANK_LSB];
  assign pp_par_rd_layer = mxe_drn_job[PKD_JOB_LAYER_LSB+:PKD_JOB_LAYER_W];
  assign pp_par_rd_row = mxe_drn_row;

  // Take a bypass close into a free header slot as the last row of its batch
  wire pp_byp_take = seq_byp_valid && !mxe_drn_valid;
  wire [PKD_MXE_ROW_W-1:0] pp_byp_row = seq_byp_job[PKD_JOB_N_LSB+:PKD_MXE_ROW_W] - 1'b1;
  assign pp_byp_ready = !mxe_drn_valid;

  // Delay the header to the write stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_hdr[1] <= {HDR_W{1'b0}};
      pp_byp <= {STAGES{1'b0}};
    end else begin
      pp_byp <= {pp_byp[STAGES-1:1], pp_byp_take};
      if (mxe_drn_valid) begin
        pp_hdr[1] <= {1'b1, mxe_drn_row, mxe_drn_job};
      end else begin
        pp_hdr[1] <= {pp_byp_take, pp_byp_row, seq_byp_job};
      end
    end
  end

  generate
    for (s = 2; s <= STAGES; s = s + 1) begin : g_hdr
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pp_hdr[s] <= {HDR_W{1'b0}};
        end else begin
          pp_hdr[s] <= pp_hdr[s-1];
        end
      end
    end
    for (s = 1; s <= STAGES; s = s + 1) begin : g_busy
      assign pp_busy[s] = pp_hdr[s][HDR_W-1];
    end
  endgenerate

  assign pp_job_s5 = pp_hdr[5][PKD_JOB_W-1:0];
  assign pp_job_s9 = pp_hdr[9][PKD_JOB_W-1:0];
  assign pp_hdr_vld_s10 = pp_hdr[10][HDR_W-1];
  assign pp_hdr_row_s10 = pp_hdr[10][PKD_JOB_W+:PKD_MXE_ROW_W];
  assign pp_job_s10 = pp_hdr[10][PKD_JOB_W-1:0];

  // Copy the row parameters per part
  always @(posedge clk) begin
    pp_bias_s3[PART_I] <= spad_par_bias_i;
    pp_bias_s3[PART_Q] <= spad_par_bias_q;
  end

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_par
      always @(posedge clk) begin
        pp_scale_s3[p] <= spad_par_scale;
        pp_scale_s4[p] <= pp_scale_s3[p];
        pp_shift_s3[p] <= spad_par_shift;
        pp_shift_s4[p] <= pp_shift_s3[p];
        pp_shift_s5[p] <= pp_shift_s4[p];
        pp_shift_s6[p] <= pp_shift_s5[p];
        pp_act_pipe[p] <= {pp_act_pipe[p][PKD_PP_ACT_W*6-1:0], spad_par_act};
      end
    end

    // Copy the activation table once for every 16 lookups
    for (p = 0; p < TAB_COPIES; p = p + 1) begin : g_tab
      always @(posedge clk) begin
        pp_tab_s8[p] <= spad_tab_rd_data;
      end
    end
  endgenerate

  // Request the table five clocks after the header, so it lands at the lookup stage
  assign pp_tab_rd_en = pp_busy[5] && !pp_byp[5] && (pp_act_pipe[PART_I][PKD_PP_ACT_W*2+:PKD_PP_ACT_W] ==
      PKD_PP_ACT_TABLE);
  assign pp_tab_rd_bank = pp_job_s5[PKD_JOB_BANK_LSB];

  // Requantize every part of the row
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_lane
      pkd_pp_rq u_rq_i (
          .clk        (clk),
          .pp_acc_s3  (mxe_drn_acc_i[ACC_W*c+:ACC_W]),
          .pp_bias_s3 (pp_bias_s3[PART_I]),
          .pp_scale_s4(pp_scale_s4[PART_I]),
          .pp_shift_s6(pp_shift_s6[PART_I]),
          .pp_act_s9  (pp_act_pipe[PART_I][PKD_PP_ACT_W*6+:PKD_PP_ACT_W]),
          .pp_tab_s8  (pp_tab_s8[PART_I]),
          .pp_z_s10   (pp_z_s10[16*c+:8])
      );

      pkd_pp_rq u_rq_q (
          .clk        (clk),
          .pp_acc_s3  (mxe_drn_acc_q[ACC_W*c+:ACC_W]),
          .pp_bias_s3 (pp_bias_s3[PART_Q]),
          .pp_scale_s4(pp_scale_s4[PART_Q]),
          .pp_shift_s6(pp_shift_s6[PART_Q]),
          .pp_act_s9  (pp_act_pipe[PART_Q][PKD_PP_ACT_W*6+:PKD_PP_ACT_W]),
          .pp_tab_s8  (pp_tab_s8[TAB_Q]),
          .pp_z_s10   (pp_z_s10[16*c+8+:8])
      );

      assign pp_win_en_s10[c] = pp_job_s10[PKD_JOB_WMASK_LSB+c] && (c < pp_wcnt_s10);
    end
  endgenerate

  assign pp_wcnt_s10 = pp_job_s10[PKD_JOB_WCNT_LSB+:PKD_JOB_WCNT_W];

  // Mark the last row of a job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_done_s9 <= 1'b0;
      pp_done_valid <= 1'b0;
      pp_close_s10 <= 1'b0;
    end else begin
      pp_done_s9 <= pp_busy[8] && ({1'b0, pp_hdr[8][PKD_JOB_W+:PKD_MXE_ROW_W]} ==
          pp_hdr[8][PKD_JOB_N_LSB+:PKD_JOB_N_W] - 1'b1);
      pp_done_valid <= pp_done_s9;
      pp_close_s10 <= pp_done_s9 && pp_job_s9[PKD_JOB_LAST_LSB] && pp_job_s9[PKD_JOB_CLOSE_LSB];
    end
  end

  assign pp_done_job = pp_job_s10;

  // Write hidden rows
  pkd_pp_hbuf #(
      .ROWS (ROWS),
      .WIDTH(16 * COLS)
  ) u_hbuf (
      .clk            (clk),
      .pp_hb_wr_en    (pp_hdr_vld_s10 && !pp_job_s10[PKD_JOB_LAST_LSB]),
      .pp_hb_wr_slot  (pp_job_s10[PKD_JOB_SLOT_LSB]),
      .pp_hb_wr_buf   (pp_job_s10[PKD_JOB_DST_BUF_LSB]),
      .pp_hb_wr_row   (pp_hdr_row_s10[ROW_W-1:0]),
      .pp_hb_wr_data  (pp_z_s10),
      .mxe_act_rd_en  (mxe_act_rd_en),
      .mxe_act_rd_hid (mxe_act_rd_hid),
      .mxe_act_rd_slot(mxe_act_rd_slot),
      .mxe_act_rd_buf (mxe_act_rd_buf),
      .mxe_act_rd_row (mxe_act_rd_row[ROW_W-1:0]),
      .pp_act_rd_data (pp_act_rd_data)
  );

  // Write last-layer rows and stream them out by window
  pkd_pp_obuf #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_obuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .pp_ob_wr_en     (pp_hdr_vld_s10 && pp_job_s10[PKD_JOB_LAST_LSB] && !pp_byp[10]),
      .pp_ob_wr_slot   (pp_job_s10[PKD_JOB_SLOT_LSB]),
      .pp_ob_wr_row    (pp_hdr_row_s10),
      .pp_ob_wr_mask   (pp_win_en_s10),
      .pp_ob_wr_data   (pp_z_s10),
      .pp_ob_close     (pp_close_s10),
      .pp_ob_close_slot(pp_job_s10[PKD_JOB_SLOT_LSB]),
      .pp_ob_close_wcnt(pp_wcnt_s10),
      .pp_ob_close_n   (pp_job_s10[PKD_JOB_N_LSB+:PKD_JOB_N_W]),
      .pp_obuf_busy    (pp_obuf_busy),
      .seq_tag_cnt     (seq_tag_cnt),
      .seq_tag_erase   (seq_tag_erase),
      .seq_tag_type    (seq_tag_type),
      .seq_tag_desc    (seq_tag_desc),
      .seq_tag_bank    (seq_tag_bank),
      .seq_tag_fstart  (seq_tag_fstart),
      .seq_tag_flast   (seq_tag_flast),
      .pp_tag_pop      (pp_tag_pop),
      .pp_eq_valid     (pp_eq_valid),
      .dmap_eq_ready   (dmap_eq_ready),
      .pp_eq_cnt       (pp_eq_cnt),
      .pp_eq_i         (pp_eq_i),
      .pp_eq_q         (pp_eq_q),
      .pp_eq_erase     (pp_eq_erase),
      .pp_eq_type      (pp_eq_type),
      .pp_eq_desc      (pp_eq_desc),
      .pp_eq_bank      (pp_eq_bank),
      .pp_eq_fstart    (pp_eq_fstart),
      .pp_eq_flast     (pp_eq_flast),
      .pp_eq_wlast     (pp_eq_wlast)
  );

  // Report idle one clock after no row is in the pipeline or arriving
  // The flag is registered so that no input reaches the port, which makes it one clock late.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_idle <= 1'b1;
    end else begin
      pp_idle <= !(|pp_busy) && !mxe_drn_valid && !seq_byp_valid;
    end
  end

endmodule
