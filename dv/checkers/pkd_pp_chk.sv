// Post-processing checker

module pkd_pp_chk #(
    parameter integer JOB_W = 51,
    parameter integer LANES = 4,
    parameter integer ROWS  = 32
) (
    input logic clk,
    input logic rst_n,
    input logic mxe_drn_valid,
    input logic [4:0] mxe_drn_row,
    input logic [JOB_W-1:0] mxe_drn_job,
    input logic pp_par_rd_en,
    input logic pp_done_valid,
    input logic [JOB_W-1:0] pp_done_job,
    input logic [1:0] pp_obuf_busy,
    input logic pp_idle,
    input logic mxe_act_rd_en,
    input logic mxe_act_rd_hid,
    input logic mxe_act_rd_slot,
    input logic mxe_act_rd_buf,
    input logic [5:0] mxe_act_rd_row,
    input logic pp_hb_wr_en,
    input logic pp_hb_wr_slot,
    input logic pp_hb_wr_buf,
    input logic [4:0] pp_hb_wr_row,
    input logic byp_take,
    input logic [JOB_W-1:0] byp_job
);

  `include "pkd_job.vh"

  function automatic int unsigned field(logic [PKD_JOB_W-1:0] job, int lsb, int width);
    return int'((job >> lsb) & ((1 << width) - 1));
  endfunction

  logic last_row;

  assign last_row = mxe_drn_valid && (mxe_drn_row == field(
      mxe_drn_job, PKD_JOB_N_LSB, PKD_JOB_N_W
  ) - 1);

  // Drain rows arrive in order, one job at a time
  drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_drn_valid && !last_row |=> mxe_drn_valid && mxe_drn_row == $past(
      mxe_drn_row
  ) + 1 && $stable(
      mxe_drn_job
  ))
  else $error("drain rows out of order");

  drain_first :
  assert property (@(posedge clk) disable iff (!rst_n) mxe_drn_valid && !$past(
      mxe_drn_valid && !last_row
  ) |-> mxe_drn_row == 0)
  else $error("drain did not start at row 0");

  drain_rows :
  assert property (@(posedge clk) disable iff (!rst_n) mxe_drn_valid |-> field(
      mxe_drn_job, PKD_JOB_N_LSB, PKD_JOB_N_W
  ) inside {[1 : ROWS]})
  else $error("drained job has an illegal row count");

  // Every drained row asks for its parameters
  param_read :
  assert property (@(posedge clk) disable iff (!rst_n) pp_par_rd_en == mxe_drn_valid)
  else $error("parameter read does not follow the drain");

  // A job is done a fixed time after its last row arrives
  done_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    last_row |-> ##PKD_PP_WR_OFS pp_done_valid && pp_done_job == $past(
      mxe_drn_job, PKD_PP_WR_OFS
  ))
  else $error("job completion not reported on time");

  done_cause :
  assert property (@(posedge clk) disable iff (!rst_n) pp_done_valid |-> $past(
      last_row || byp_take, PKD_PP_WR_OFS
  ))
  else $error("completion reported for no job");

  // A bypass close takes a clock without a drain row and a slot that holds no unread batch
  byp_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    byp_take |-> !mxe_drn_valid && !pp_obuf_busy[byp_job[PKD_JOB_SLOT_LSB]] &&
      byp_job[PKD_JOB_CLOSE_LSB] && byp_job[PKD_JOB_WMASK_LSB+:PKD_JOB_WMASK_W] == '0)
  else $error("bypass close taken into a busy slot or beside a drain row");

  byp_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    byp_take |-> ##PKD_PP_WR_OFS pp_done_valid && pp_done_job == $past(byp_job, PKD_PP_WR_OFS))
  else $error("bypass close not reported on time");

  // A last-layer job may only target a slot that holds no unread batch
  obuf_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_drn_valid && mxe_drn_job[PKD_JOB_LAST_LSB] |-> !pp_obuf_busy[mxe_drn_job[PKD_JOB_SLOT_LSB]])
  else $error("last-layer rows drained into a busy output slot");

  // The engine never reads a hidden row in the clock it is written
  hidden_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pp_hb_wr_en && mxe_act_rd_en && mxe_act_rd_hid && mxe_act_rd_slot == pp_hb_wr_slot &&
      mxe_act_rd_buf == pp_hb_wr_buf && mxe_act_rd_row[4:0] == pp_hb_wr_row))
  else $error("hidden row read in the clock it is written");

  // A hidden read takes a row that the latest writer of its buffer has already written, so it never
  // sees a row of an earlier batch or a row that the next layer has begun to overwrite
  logic [5:0] hidden_rows[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 4; b++) hidden_rows[b] <= 6'd0;
    end else if (pp_hb_wr_en) begin
      hidden_rows[{pp_hb_wr_slot, pp_hb_wr_buf}] <= 6'(pp_hb_wr_row) + 6'd1;
    end
  end

  hidden_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_act_rd_en && mxe_act_rd_hid |->
        mxe_act_rd_row < hidden_rows[{mxe_act_rd_slot, mxe_act_rd_buf}])
  else $error("hidden row %0d read before its write", mxe_act_rd_row);

  hidden_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    mxe_act_rd_en && mxe_act_rd_hid |-> mxe_act_rd_row < ROWS)
  else $error("hidden read beyond the buffer");

  // Idle is registered, so it falls in the clock after a drained row arrives
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pp_idle |-> !pp_done_valid)
  else $error("idle while rows are in flight");

  idle_late :
  assert property (@(posedge clk) disable iff (!rst_n) mxe_drn_valid |=> !pp_idle)
  else $error("idle in the clock after a drained row");

endmodule

bind pkd_pp pkd_pp_chk #(
    .JOB_W(PKD_JOB_W),
    .LANES(LANES),
    .ROWS (ROWS)
) u_pkd_pp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mxe_drn_valid  (mxe_drn_valid),
    .mxe_drn_row    (mxe_drn_row),
    .mxe_drn_job    (mxe_drn_job),
    .pp_par_rd_en   (pp_par_rd_en),
    .pp_done_valid  (pp_done_valid),
    .pp_done_job    (pp_done_job),
    .pp_obuf_busy   (pp_obuf_busy),
    .pp_idle        (pp_idle),
    .mxe_act_rd_en  (mxe_act_rd_en),
    .mxe_act_rd_hid (mxe_act_rd_hid),
    .mxe_act_rd_slot(mxe_act_rd_slot),
    .mxe_act_rd_buf (mxe_act_rd_buf),
    .mxe_act_rd_row (mxe_act_rd_row),
    .pp_hb_wr_en    (pp_hdr_vld_s10 && !pp_job_s10[PKD_JOB_LAST_LSB]),
    .pp_hb_wr_slot  (pp_job_s10[PKD_JOB_SLOT_LSB]),
    .pp_hb_wr_buf   (pp_job_s10[PKD_JOB_DST_BUF_LSB]),
    .pp_hb_wr_row   (pp_hdr_row_s10),
    .byp_take       (pp_byp_take),
    .byp_job        (seq_byp_job)
);
