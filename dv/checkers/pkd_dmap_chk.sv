// Demapper checker

module pkd_dmap_chk #(
    parameter integer LANES   = 4,
    parameter integer TDATA_W = 8 * ((36 * LANES + 7) / 8),
    parameter integer TUSER_W = 2 * LANES + 5,
    parameter integer CNT_W   = (LANES > 1) ? $clog2(LANES + 1) : 1,
    parameter integer DEPTH   = 24,
    parameter integer LEVEL_W = $clog2(DEPTH + 1) + 1,
    parameter integer NUM_W   = $clog2(2 * LANES + 1),
    parameter integer SEG_BEATS = (LANES > 1) ? 512 : 1024
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pp_eq_valid,
    input logic               dmap_eq_ready,
    input logic [  CNT_W-1:0] pp_eq_cnt,
    input logic [8*LANES-1:0] pp_eq_i,
    input logic [8*LANES-1:0] pp_eq_q,
    input logic [  LANES-1:0] pp_eq_erase,
    input logic [2*LANES-1:0] pp_eq_type,
    input logic [4*LANES-1:0] pp_eq_desc,
    input logic [  LANES-1:0] pp_eq_bank,
    input logic [  LANES-1:0] pp_eq_fstart,
    input logic [  LANES-1:0] pp_eq_flast,
    input logic [  LANES-1:0] pp_eq_wlast,
    input logic               m_axis_llr_tvalid,
    input logic               m_axis_llr_tready,
    input logic [TDATA_W-1:0] m_axis_llr_tdata,
    input logic [TUSER_W-1:0] m_axis_llr_tuser,
    input logic               m_axis_llr_tlast,
    input logic               dmap_dist_valid,
    input logic               dmap_frame_done,
    input logic [LEVEL_W-1:0] queue_level,
    input logic [LEVEL_W-1:0] queue_flight,
    input logic [LEVEL_W-1:0] queue_flight_last,
    input logic [  NUM_W-1:0] pack_held,
    input logic               pack_valid,
    input logic               build_busy,
    input logic               build_running,
    input logic               build_page,
    input logic               beat_valid_s2,
    input logic               beat_page_s2,
    input logic               needs_mode,
    input logic               desc_pend,
    input logic               head_valid,
    input logic [  CNT_W-1:0] head_cnt,
    input logic [  LANES-1:0] head_wlast,
    input logic               take,
    input logic               done_push
);

  // Output stream rules
  pkd_axis_chk #(
      .LANES (LANES),
      .DATA_W(TDATA_W),
      .USER_W(TUSER_W)
  ) u_axis_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast)
  );

  // Items that a beat holds
  logic [LANES-1:0] lane_used;
  logic same_window;
  always_comb begin
    same_window = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      lane_used[l] = (l < pp_eq_cnt);
      if (lane_used[l] && (pp_eq_desc[4*l+:4] != pp_eq_desc[3:0] || pp_eq_bank[l] != pp_eq_bank[0])) begin
        same_window = 1'b0;
      end
    end
  end

  // The prefix network of the estimator covers four lanes
  initial begin
    a_lanes :
    assert (LANES >= 1 && LANES <= 4)
    else $error("dmap: LANES out of range");
  end

  // Input handshake
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pp_eq_valid && !dmap_eq_ready |=> pp_eq_valid && $stable(
      pp_eq_cnt
  ) && $stable(
      pp_eq_i
  ) && $stable(
      pp_eq_q
  ) && $stable(
      pp_eq_erase
  ) && $stable(
      pp_eq_type
  ) && $stable(
      pp_eq_desc
  ) && $stable(
      pp_eq_bank
  ) && $stable(
      pp_eq_fstart
  ) && $stable(
      pp_eq_flast
  ) && $stable(
      pp_eq_wlast
  ))
  else $error("dmap: input beat dropped or changed while waiting");

  a_in_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pp_eq_valid |-> pp_eq_cnt != '0 && pp_eq_cnt <= LANES)
  else $error("dmap: input beat count out of range");

  a_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) pp_eq_valid |-> same_window)
  else $error("dmap: input beat mixes descriptors or banks");

  a_in_fstart :
  assert property (@(posedge clk) disable iff (!rst_n)
      pp_eq_valid |-> (pp_eq_fstart & lane_used & ~LANES'(1)) == '0)
  else $error("dmap: frame start after lane 0");

  // A beat with data or pilot symbols waits while its frame's header is pending
  a_wait_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (take && needs_mode) |-> !desc_pend)
  else $error("dmap: beat taken while its descriptor is pending");

  // Segment delay buffer keeps its beats in order, is full exactly when ready is low, and keeps
  // its head until the pipeline takes it
  int slice_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slice_level <= 0;
    else slice_level <= slice_level + int'(pp_eq_valid && dmap_eq_ready) - int'(take);
  end

  a_slice_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_level >= 0 && slice_level <= SEG_BEATS && (slice_level == 0) == !head_valid &&
      (slice_level == SEG_BEATS) == !dmap_eq_ready)
  else $error("dmap: segment buffer level out of range (%0d, head %0d, ready %0d)", slice_level, head_valid, dmap_eq_ready);

  a_slice_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !take |=> head_valid && $stable(head_cnt) && $stable(head_wlast))
  else $error("dmap: segment buffer head changed while waiting");

  // Compare every beat leaving the buffer with a reference queue of the beats that entered it
  typedef logic [CNT_W+LANES-1:0] beat_key_t;
  beat_key_t seg_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_queue.delete();
    end else begin
      if (take) begin
        if (seg_queue.size() == 0) $error("dmap: beat taken that never entered the buffer");
        else if (seg_queue[0] != {head_cnt, head_wlast}) $error("dmap: segment buffer out of order");
        if (seg_queue.size() != 0) void'(seg_queue.pop_front());
      end
      if (pp_eq_valid && dmap_eq_ready) seg_queue.push_back({pp_eq_cnt, pp_eq_wlast});
    end
  end

  a_take_head :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> head_valid)
  else $error("dmap: beat taken from an empty slice");

  // Frames whose last beat is inside fit the descriptor queue of the frame-done port
  int done_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_level <= 0;
    else done_level <= done_level + int'(done_push) - int'(dmap_frame_done);
  end

  a_done_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_level <= 4 && !(dmap_frame_done && done_level == 0))
  else $error("dmap: frame-done descriptor queue overflow or underflow");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dmap_eq_ready))
  else $error("dmap: ready unknown");

  // Output queue never overflows and keeps room for every beat in flight
  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= DEPTH)
  else $error("dmap: output queue overflow");

  a_queue_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_level + queue_flight + queue_flight_last <= DEPTH)
  else $error("dmap: output queue claim exceeds its depth");

  a_pack_held :
  assert property (@(posedge clk) disable iff (!rst_n) pack_held <= LANES)
  else $error("dmap: packer holds more than a beat");

  // A page is rebuilt only while no beat uses it
  a_build_idle_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_s2 && build_running |-> beat_page_s2 != build_page)
  else $error("dmap: beat uses a page that is being built");

  a_build_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(build_busy))
  else $error("dmap: builder busy unknown");

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dmap_dist_valid, dmap_frame_done}
  ))
  else $error("dmap: event outputs unknown");

  // Cover the packer cases
  c_two_beats :
  cover property (@(posedge clk) disable iff (!rst_n) pack_valid && pack_held == NUM_W'(LANES));
  c_input_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pp_eq_valid && !dmap_eq_ready);
  c_head_wait :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && !take);

endmodule

bind pkd_dmap pkd_dmap_chk #(
    .LANES(LANES)
) u_pkd_dmap_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pp_eq_valid      (pp_eq_valid),
    .dmap_eq_ready    (dmap_eq_ready),
    .pp_eq_cnt        (pp_eq_cnt),
    .pp_eq_i          (pp_eq_i),
    .pp_eq_q          (pp_eq_q),
    .pp_eq_erase      (pp_eq_erase),
    .pp_eq_type       (pp_eq_type),
    .pp_eq_desc       (pp_eq_desc),
    .pp_eq_bank       (pp_eq_bank),
    .pp_eq_fstart     (pp_eq_fstart),
    .pp_eq_flast      (pp_eq_flast),
    .pp_eq_wlast      (pp_eq_wlast),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tdata (m_axis_llr_tdata),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .m_axis_llr_tlast (m_axis_llr_tlast),
    .dmap_dist_valid  (dmap_dist_valid),
    .dmap_frame_done  (dmap_frame_done),
    .queue_level      (u_pack.dmap_level),
    .queue_flight     (u_pack.dmap_flight),
    .queue_flight_last(u_pack.dmap_flight_last),
    .pack_held        (u_pack.dmap_held),
    .pack_valid       (u_pack.dmap_valid_s14),
    .build_busy       (dmap_build_busy),
    .build_running    (u_build.dmap_state != 2'd0),
    .build_page       (u_build.dmap_page),
    .beat_valid_s2    (dmap_flags_s2[0]),
    .beat_page_s2     (dmap_flags_s2[5]),
    .needs_mode       (dmap_needs_mode),
    .desc_pend        (dmap_desc_pend),
    .head_valid       (dmap_in_valid),
    .head_cnt         (dmap_in_cnt),
    .head_wlast       (dmap_in_wlast),
    .take             (dmap_accept),
    .done_push        (dmap_done_push)
);
