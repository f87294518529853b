// Timing unit checker

module pkd_str_chk #(
    parameter integer LANES = 4,
    parameter integer CNT_W = $clog2(LANES + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic        [   CNT_W-1:0] str_t2_cnt,
    input logic        [LANES*16-1:0] str_t2_i,
    input logic        [LANES*16-1:0] str_t2_q,
    input logic        [   LANES-1:0] str_t2_tag,
    input logic        [   LANES-1:0] str_t2_in_tag,
    input logic        [   LANES-1:0] str_t2_mid,
    input logic        [ 2*LANES-1:0] str_t2_slip,
    input logic        [         2:0] str_evt_skip,
    input logic        [         2:0] str_evt_insert,
    input logic        [   CNT_W-1:0] str_cnt_s5,
    input logic        [        30:0] str_step_used,
    input logic signed [        28:0] str_kick,
    input logic                       str_restart_r,
    input logic                       str_idle_r,
    input logic                       str_mon_skip,
    input logic                       str_mon_insert,
    input logic                       str_mon_erase,
    input logic                       str_mon_back_up,
    input logic                       str_mon_back_down,
    input logic        [         2:0] str_mon_skip_pend,
    input logic        [         2:0] str_mon_ins_pend,
    input logic                       str_lock,
    input logic        [         7:0] str_spans,
    input logic        [   CNT_W-1:0] str_lock_used,
    input logic                       str_lock_update,
    input logic        [        31:0] str_spread_on,
    input logic        [        31:0] str_spread_mid,
    input logic                       str_swap
);

  localparam logic [30:0] STEP_MIN = 31'h0C00_0000;
  localparam logic [30:0] STEP_MAX = 31'h6FFF_FFFF;
  localparam int RESTART_CLOCKS = 14;

  // Lanes at and above the count carry zeros
  logic idle_lanes_zero;
  logic slips_on_time;
  logic order_ok;
  logic expect_mid;
  int   restart_count;

  always_comb begin
    idle_lanes_zero = 1'b1;
    slips_on_time   = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= str_t2_cnt) begin
        if (str_t2_i[16*lane+:16] != 0 || str_t2_q[16*lane+:16] != 0 || str_t2_tag[lane] ||
            str_t2_mid[lane] || str_t2_slip[2*lane+:2] != 0) begin
          idle_lanes_zero = 1'b0;
        end
      end else if (str_t2_mid[lane] && str_t2_slip[2*lane+:2] != 0) begin
        slips_on_time = 1'b0;
      end else if (str_t2_slip[2*lane+:2] == 2'd3) begin
        slips_on_time = 1'b0;
      end
    end
  end

  // Track the on-time and midpoint alternation, a new run starts 15 clocks after restart
  always_ff @(posedge clk or negedge rst_n) begin
    logic want;
    logic ok;
    if (!rst_n) begin
      expect_mid <= 1'b0;
      order_ok <= 1'b1;
      restart_count <= 0;
    end else begin
      want = (restart_count == 1) ? 1'b0 : expect_mid;
      ok   = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < str_t2_cnt) begin
          if (str_t2_mid[lane] != want) begin
            ok = 1'b0;
          end
          want = !str_t2_mid[lane];
        end
      end
      expect_mid <= want;
      order_ok <= ok;
      restart_count <= str_restart_r ? RESTART_CLOCKS : (restart_count > 0 ? restart_count - 1 : 0);
    end
  end

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) str_t2_cnt <= LANES && str_cnt_s5 <= LANES);

  a_idle_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) idle_lanes_zero);

  a_slip_on_time_only :
  assert property (@(posedge clk) disable iff (!rst_n) slips_on_time);

  a_pairs_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_events_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_evt_skip + str_evt_insert <= (LANES + 1) / 2 + 1);

  a_step_clamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_step_used >= STEP_MIN && str_step_used <= STEP_MAX);

  a_kick_clamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_kick <= 29'sd33554431 && str_kick >= -29'sd33554432);

  // The timing erasure only adds tags, and only while the monitor runs
  a_erase_adds_tags :
  assert property (@(posedge clk) disable iff (!rst_n) (str_t2_in_tag & ~str_t2_tag) == '0);

  a_erase_locked :
  assert property (@(posedge clk) disable iff (!rst_n) str_mon_erase |-> $past(str_lock));

  a_monitor_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !(str_mon_skip && str_mon_insert));

  // Only the edge of the last slip is moved out, and monitor marks find an item before they pile up
  a_monitor_one_edge :
  assert property (@(posedge clk) disable iff (!rst_n) !(str_mon_back_up && str_mon_back_down));

  a_marks_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_mon_skip_pend != 3'd7 && str_mon_ins_pend != 3'd7);

  // Lock moves only with a span decision or a restart, and a clock completes at most half its items
  a_lock_at_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(str_lock) |-> $changed(str_spans) || $past(str_restart_r) || $changed(str_idle_r));

  // An idle input forces the lock low without touching the detector
  a_lock_idle :
  assert property (@(posedge clk) disable iff (!rst_n) str_idle_r |-> !str_lock);

  a_lock_symbols :
  assert property (@(posedge clk) disable iff (!rst_n) str_lock_used <= (LANES + 1) / 2);

  // The averages move only at a span update, a label swap or a restart
  a_average_at_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(str_spread_on) || $changed(str_spread_mid) |-> $past(str_lock_update) ||
      $past(str_swap) || $past(str_restart_r));

endmodule

bind pkd_str pkd_str_chk #(
    .LANES(LANES)
) u_pkd_str_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .str_t2_cnt       (str_t2_cnt),
    .str_t2_i         (str_t2_i),
    .str_t2_q         (str_t2_q),
    .str_t2_tag       (str_t2_tag),
    .str_t2_in_tag    (str_t2_in_tag),
    .str_t2_mid       (str_t2_mid),
    .str_t2_slip      (str_t2_slip),
    .str_evt_skip     (str_evt_skip),
    .str_evt_insert   (str_evt_insert),
    .str_cnt_s5       (str_cnt_s5),
    .str_step_used    (u_loop.str_step_used),
    .str_kick         (str_kick),
    .str_restart_r    (str_restart_r),
    .str_idle_r       (str_idle_r),
    .str_mon_skip     (str_mon_skip),
    .str_mon_insert   (str_mon_insert),
    .str_mon_erase    (str_mon_erase),
    .str_mon_back_up  (u_loop.str_mon_back_up),
    .str_mon_back_down(u_loop.str_mon_back_down),
    .str_mon_skip_pend(str_mon_skip_pend),
    .str_mon_ins_pend (str_mon_ins_pend),
    .str_lock         (str_lock),
    .str_spans        (u_lock.str_spans),
    .str_lock_used    (u_lock.str_n_l4),
    .str_lock_update  (u_lock.str_close_l7),
    .str_spread_on    (u_lock.str_spread_on),
    .str_spread_mid   (u_lock.str_spread_mid),
    .str_swap         (str_swap)
);

// Lock detector averages across label swaps
module pkd_str_lock_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        str_restart,
    input logic [ 2:0] str_lock_avg,
    input logic [31:0] str_span_on,
    input logic [31:0] str_span_mid,
    input logic        str_update,
    input logic        str_swap,
    input logic [31:0] str_spread_on,
    input logic [31:0] str_spread_mid
);

  logic [31:0] base_on;
  logic [31:0] base_mid;
  logic [31:0] expect_on;
  logic [31:0] expect_mid;
  logic [ 2:0] avg_last;
  logic [ 2:0] avg_before;

  // Apply the swap first, then the span of the same clock
  always_comb begin
    base_on    = str_swap ? str_spread_mid : str_spread_on;
    base_mid   = str_swap ? str_spread_on : str_spread_mid;
    expect_on  = base_on - (base_on >> str_lock_avg) + (str_span_on >> str_lock_avg);
    expect_mid = base_mid - (base_mid >> str_lock_avg) + (str_span_mid >> str_lock_avg);
  end

  // Keep the shift of the two clocks before, because the unit scales the averages there
  always_ff @(posedge clk) begin
    avg_last   <= str_lock_avg;
    avg_before <= avg_last;
  end

  // A swap is never lost, whether or not a span lands with it
  a_swap_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_swap && !str_update && !str_restart |=>
      str_spread_on == $past(str_spread_mid) && str_spread_mid == $past(str_spread_on));

  a_update_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      str_update && !str_restart && str_lock_avg == avg_last && str_lock_avg == avg_before |=>
      str_spread_on == $past(expect_on) && str_spread_mid == $past(expect_mid));

endmodule

bind pkd_str_lock pkd_str_lock_chk u_pkd_str_lock_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .str_restart   (str_restart),
    .str_lock_avg  (str_lock_avg),
    .str_span_on   (str_span_on_l5),
    .str_span_mid  (str_span_mid_l5),
    .str_update    (str_close_l7),
    .str_swap      (str_swap),
    .str_spread_on (str_spread_on),
    .str_spread_mid(str_spread_mid)
);
