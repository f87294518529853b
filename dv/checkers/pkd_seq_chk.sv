// Sequencer checker

module pkd_seq_chk #(
    parameter integer LANES = 4,
    parameter integer JOB_W = 51,
    parameter integer IDX_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic in_ovf,
    input logic rec_ovf,
    input logic [15:0] frame_len,
    input logic seq_job_valid,
    input logic [JOB_W-1:0] seq_job,
    input logic mxe_job_ready,
    input logic [1:0] pp_obuf_busy,
    input logic step_last,
    input logic step_slot,
    input logic step_job_last,
    input logic [2:0] armed_cnt,
    input logic [2:0] l0_cnt,
    input logic wr_word,
    input logic wr_first,
    input logic wr_full,
    input logic [IDX_W-1:0] wr_occ,
    input logic [10:0] nseg,
    input logic [IDX_W-1:0] fetched,
    input logic [IDX_W-1:0] seg_done,
    input logic form,
    input logic [IDX_W-1:0] form_w0,
    input logic [4:0] form_wcnt,
    input logic clr,
    input logic [$clog2(LANES+1)-1:0] tag_cnt,
    input logic [$clog2(LANES+1)-1:0] tag_pop,
    input logic [LANES-1:0] tag_fstart,
    input logic [LANES-1:0] tag_flast,
    input logic [4:0] oq_cnt
);

  `include "pkd_job.vh"

  // Nothing is lost in the input and record queues
  a_in_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ovf)
  else $error("pkd_seq_chk: symbol queue overflow");

  a_rec_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_ovf)
  else $error("pkd_seq_chk: window record queue overflow");

  // Job handshake holds its descriptor
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_job_valid && !mxe_job_ready |=> seq_job_valid && $stable(
      seq_job
  ))
  else $error("pkd_seq_chk: job changed before it was taken");

  // A last-layer job never targets an output-buffer slot still in use
  wire job_take = seq_job_valid && mxe_job_ready;
  wire job_slot = seq_job[PKD_JOB_SLOT_LSB];
  a_obuf_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_take && seq_job[PKD_JOB_LAST_LSB] |-> !pp_obuf_busy[job_slot])
  else $error("pkd_seq_chk: last-layer job into a busy output slot");

  // A hidden-reading job is taken at least 12 clocks after the last step that fills it
  int cyc;
  int hid_last[2];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc <= 0;
      hid_last[0] <= -100;
      hid_last[1] <= -100;
    end else begin
      cyc <= cyc + 1;
      if (step_last && !step_job_last) begin
        hid_last[step_slot] <= cyc;
      end
    end
  end

  a_hid_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_take && seq_job[PKD_JOB_SRC_HID_LSB] |->
                   (cyc - hid_last[job_slot] >= PKD_MXE_HID_TURN - 2))
  else $error("pkd_seq_chk: hidden job taken before its input rows are written");

  // First-layer jobs only behind an armed tile
  a_armed :
  assert property (@(posedge clk) disable iff (!rst_n) (armed_cnt - l0_cnt) <= 3'd1)
  else $error("pkd_seq_chk: tile arming out of step with first-layer jobs");

  // Ring occupancy stays inside the ring
  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_word && wr_first && !wr_full |-> (wr_occ < {5'd0, nseg}))
  else $error("pkd_seq_chk: segment written into a slot still in use");

  a_fetch :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
                   !fetched[IDX_W-1] && ((seg_done - fetched) < 16'h8000))
  else $error("pkd_seq_chk: a window was fetched before its segments were written");

  // Batches are consecutive windows
  logic [IDX_W-1:0] next_w0;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_w0 <= '0;
    end else if (clr) begin
      next_w0 <= '0;
    end else if (form) begin
      next_w0 <= form_w0 + form_wcnt;
    end
  end

  a_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || clr) form |-> (form_w0 == next_w0))
  else $error("pkd_seq_chk: batch does not continue the window sequence");

  // Tag queue handshake and capacity
  a_tag_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pop <= tag_cnt)
  else $error("pkd_seq_chk: more tags popped than offered");

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) oq_cnt <= 5'd16)
  else $error("pkd_seq_chk: tag queue overflow");

  // Every frame leaves with exactly its length in symbols
  int frame_count;
  int frame_next;
  logic in_frame;
  logic [15:0] frame_len_seen;
  logic count_ok;

  always_comb begin
    frame_next = frame_count;
    count_ok   = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < tag_pop) begin
        if (tag_fstart[lane]) begin
          frame_next = 0;
        end
        frame_next = frame_next + 1;
        if (tag_flast[lane] && (frame_next != frame_len_seen) && in_frame) begin
          count_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count <= 0;
      in_frame <= 1'b0;
      frame_len_seen <= '0;
    end else begin
      frame_count <= frame_next;
      if ((tag_pop != 0) && (tag_fstart & ((1 << tag_pop) - 1)) != 0) begin
        in_frame <= 1'b1;
        frame_len_seen <= frame_len;
      end
    end
  end

  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("pkd_seq_chk: frame left with the wrong symbol count");

endmodule

bind pkd_seq pkd_seq_chk #(
    .LANES(LANES)
) u_pkd_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_ovf       (seq_in_ovf),
    .rec_ovf      (seq_rec_ovf),
    .frame_len    (cfg_frame_len),
    .seq_job_valid(seq_job_valid),
    .seq_job      (seq_job),
    .mxe_job_ready(mxe_job_ready),
    .pp_obuf_busy (pp_obuf_busy),
    .step_last    (u_bat.seq_step_last),
    .step_slot    (u_bat.seq_tq_slot[u_bat.seq_tq_head]),
    .step_job_last(u_bat.seq_tq_last[u_bat.seq_tq_head]),
    .armed_cnt    (u_bat.seq_armed_cnt),
    .l0_cnt       (u_bat.seq_l0_cnt),
    .wr_word      (u_wr.seq_word),
    .wr_first     (u_wr.seq_seg_first),
    .wr_full      (u_wr.seq_full),
    .wr_occ       (u_wr.seq_occ),
    .nseg         ({{(11 - $bits(geo_nseg)) {1'b0}}, geo_nseg}),
    .fetched      (seq_fetched),
    .seg_done     (seq_seg_done),
    .form         (u_bat.seq_form),
    .form_w0      (u_bat.seq_next_win),
    .form_wcnt    (u_bat.seq_form_w),
    .clr          (seq_clr),
    .tag_cnt      (seq_tag_cnt),
    .tag_pop      (pp_tag_pop),
    .tag_fstart   (seq_tag_fstart),
    .tag_flast    (seq_tag_flast),
    .oq_cnt       (u_tag.seq_oq_cnt)
);
