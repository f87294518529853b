// Matrix engine

module pkd_mxe (
    clk,
    rst_n,
    seq_job_valid,
    seq_job,
    mxe_job_ready,
    mxe_wt_rd_en,
    mxe_wt_rd_bank,
    mxe_wt_rd_addr,
    spad_wt_rd_data,
    mxe_act_rd_en,
    mxe_act_rd_hid,
    mxe_act_rd_slot,
    mxe_act_rd_buf,
    mxe_act_rd_row,
    seq_act_rd_data,
    pp_act_rd_data,
    mxe_drn_valid,
    mxe_drn_row,
    mxe_drn_job,
    mxe_drn_acc_i,
    mxe_drn_acc_q,
    mxe_idle
);

  parameter integer LANES = 4;
  parameter integer ROWS = 32;
  parameter integer COLS = 4 * LANES;

  `include "pkd_job.vh"

  localparam integer GROUPS = (ROWS + PKD_MXE_FANOUT - 1) / PKD_MXE_FANOUT;
  localparam integer ACC_W = PKD_MXE_ACC_W;
  localparam integer CTL_VLD = 0;
  localparam integer CTL_FIRST = 1;
  localparam integer CTL_LAST = 2;
  localparam integer CTL_SHIFT = 3;
  localparam integer CTL_W = 4;

  input wire clk;
  input wire rst_n;

  // Job handshake
  input wire seq_job_valid;
  input wire [PKD_JOB_W-1:0] seq_job;
  output wire mxe_job_ready;

  // Weight read
  output wire mxe_wt_rd_en;
  output wire mxe_wt_rd_bank;
  output wire [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  input wire [16*ROWS-1:0] spad_wt_rd_data;

  // Activation read
  output wire mxe_act_rd_en;
  output wire mxe_act_rd_hid;
  output wire mxe_act_rd_slot;
  output wire mxe_act_rd_buf;
  output wire [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  input wire [16*COLS-1:0] seq_act_rd_data;
  input wire [16*COLS-1:0] pp_act_rd_data;

  // Drain
  output wire mxe_drn_valid;
  output wire [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  output wire [PKD_JOB_W-1:0] mxe_drn_job;
  output wire [ACC_W*COLS-1:0] mxe_drn_acc_i;
  output wire [ACC_W*COLS-1:0] mxe_drn_acc_q;
  output wire mxe_idle;

  wire mxe_vld_s2;
  wire mxe_first_s2;
  wire mxe_last_s2;
  wire mxe_shift_s2;
  wire [COLS-1:0] mxe_hid_s2;

  // Weight rows
  reg [8*ROWS-1:0] mxe_w_re_s3;
  reg [8*ROWS-1:0] mxe_w_im_s3;
  reg [8*ROWS-1:0] mxe_w_re_s4;
  reg [9*ROWS-1:0] mxe_w_sum_s4;
  reg [9*ROWS-1:0] mxe_w_dif_s4;

  // Activation columns
  reg [8*COLS-1:0] mxe_x_re_s3;
  reg [8*COLS-1:0] mxe_x_im_s3;
  reg [9*COLS-1:0] mxe_x_sum_s3;
  reg [CTL_W*COLS-1:0] mxe_ctl_s3;

  // Column groups of up to 16 PEs
  reg [8*COLS*GROUPS-1:0] mxe_x_re_s4;
  reg [8*COLS*GROUPS-1:0] mxe_x_im_s4;
  reg [9*COLS*GROUPS-1:0] mxe_x_sum_s4;
  reg [CTL_W*COLS*GROUPS-1:0] mxe_ctl_s4;
  reg [CTL_W*COLS*GROUPS-1:0] mxe_ctl_s5;

  // Shadow chain
  wire [ACC_W*ROWS*COLS-1:0] mxe_shd_re;
  wire [ACC_W*ROWS*COLS-1:0] mxe_shd_im;

  genvar r;
  genvar c;
  genvar g;

  // Job controller
  pkd_mxe_ctl #(
      .COLS(COLS)
  ) u_ctl (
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
      .mxe_vld_s2     (mxe_vld_s2),
      .mxe_first_s2   (mxe_first_s2),
      .mxe_last_s2    (mxe_last_s2),
      .mxe_shift_s2   (mxe_shift_s2),
      .mxe_hid_s2     (mxe_hid_s2),
      .mxe_drn_valid  (mxe_drn_valid),
      .mxe_drn_row    (mxe_drn_row),
      .mxe_drn_job    (mxe_drn_job),
      .mxe_idle       (mxe_idle)
  );

  // Weight pre-additions once per row
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      always @(posedge clk) begin
        mxe_w_re_s3[8*r+:8]  <= spad_wt_rd_data[16*r+:8];
        mxe_w_im_s3[8*r+:8]  <= spad_wt_rd_data[16*r+8+:8];
        mxe_w_re_s4[8*r+:8]  <= mxe_w_re_s3[8*r+:8];
        mxe_w_sum_s4[9*r+:9] <= $signed(mxe_w_re_s3[8*r+:8]) + $signed(mxe_w_im_s3[8*r+:8]);
        mxe_w_dif_s4[9*r+:9] <= $signed(mxe_w_im_s3[8*r+:8]) - $signed(mxe_w_re_s3[8*r+:8]);
      end
    end
  endgenerate

  // Activation sum once per column
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_col
      wire [15:0] mxe_x_s2;

      assign mxe_x_s2 = mxe_hid_s2[c] ? pp_act_rd_data[16*c+:16] : seq_act_rd_data[16*c+:16];

      always @(posedge clk) begin
        mxe_x_re_s3[8*c+:8]  <= mxe_x_s2[7:0];
        mxe_x_im_s3[8*c+:8]  <= mxe_x_s2[15:8];
        mxe_x_sum_s3[9*c+:9] <= $signed(mxe_x_s2[7:0]) + $signed(mxe_x_s2[15:8]);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mxe_ctl_s3[CTL_W*c+:CTL_W] <= {CTL_W{1'b0}};
        end else begin
          mxe_ctl_s3[CTL_W*c+CTL_VLD]   <= mxe_vld_s2;
          mxe_ctl_s3[CTL_W*c+CTL_FIRST] <= mxe_first_s2;
          mxe_ctl_s3[CTL_W*c+CTL_LAST]  <= mxe_last_s2;
          mxe_ctl_s3[CTL_W*c+CTL_SHIFT] <= mxe_shift_s2;
        end
      end

      // Fan each column out to groups of up to 16 PEs
      for (g = 0; g < GROUPS; g = g + 1) begin : g_grp
        localparam integer CG = c * GROUPS + g;

        always @(posedge clk) begin
          mxe_x_re_s4[8*CG+:8]  <= mxe_x_re_s3[8*c+:8];
          mxe_x_im_s4[8*CG+:8]  <= mxe_x_im_s3[8*c+:8];
          mxe_x_sum_s4[9*CG+:9] <= mxe_x_sum_s3[9*c+:9];
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            mxe_ctl_s4[CTL_W*CG+:CTL_W] <= {CTL_W{1'b0}};
            mxe_ctl_s5[CTL_W*CG+:CTL_W] <= {CTL_W{1'b0}};
          end else begin
            mxe_ctl_s4[CTL_W*CG+:CTL_W] <= mxe_ctl_s3[CTL_W*c+:CTL_W];
            mxe_ctl_s5[CTL_W*CG+:CTL_W] <= mxe_ctl_s4[CTL_W*CG+:CTL_W];
          end
        end
      end
    end
  endgenerate

  // Processing elements, PE (r, c) holds output row r of window c
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_pe_row
      for (c = 0; c < COLS; c = c + 1) begin : g_pe_col
        localparam integer CG = c * GROUPS + r / PKD_MXE_FANOUT;
        localparam integer PE = r * COLS + c;
        wire [ACC_W-1:0] mxe_shd_in_re;
        wire [ACC_W-1:0] mxe_shd_in_im;

        if (r == ROWS - 1) begin : g_bottom
          assign mxe_shd_in_re = {ACC_W{1'b0}};
          assign mxe_shd_in_im = {ACC_W{1'b0}};
        end else begin : g_chain
          assign mxe_shd_in_re = mxe_shd_re[ACC_W*(PE+COLS)+:ACC_W];
          assign mxe_shd_in_im = mxe_shd_im[ACC_W*(PE+COLS)+:ACC_W];
        end

        pkd_mxe_pe #(
            .ACC_W(ACC_W)
        ) u_pe (
            .clk          (clk),
            .mxe_w_re_s4  (mxe_w_re_s4[8*r+:8]),
            .mxe_w_sum_s4 (mxe_w_sum_s4[9*r+:9]),
            .mxe_w_dif_s4 (mxe_w_dif_s4[9*r+:9]),
            .mxe_x_re_s4  (mxe_x_re_s4[8*CG+:8]),
            .mxe_x_im_s4  (mxe_x_im_s4[8*CG+:8]),
            .mxe_x_sum_s4 (mxe_x_sum_s4[9*CG+:9]),
            .mxe_vld_s5   (mxe_ctl_s5[CTL_W*CG+CTL_VLD]),
            .mxe_first_s5 (mxe_ctl_s5[CTL_W*CG+CTL_FIRST]),
            .mxe_last_s5  (mxe_ctl_s5[CTL_W*CG+CTL_LAST]),
            .mxe_shift_s5 (mxe_ctl_s5[CTL_W*CG+CTL_SHIFT]),
            .mxe_shd_in_re(mxe_shd_in_re),
            .mxe_shd_in_im(mxe_shd_in_im),
            .mxe_shd_re   (mxe_shd_re[ACC_W*PE+:ACC_W]),
            .mxe_shd_im   (mxe_shd_im[ACC_W*PE+:ACC_W])
        );
      end
    end
  endgenerate

  // Drain from row 0
  assign mxe_drn_acc_i = mxe_shd_re[ACC_W*COLS-1:0];
  assign mxe_drn_acc_q = mxe_shd_im[ACC_W*COLS-1:0];

endmodule
