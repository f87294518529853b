// Front-end checker

module pkd_fe_chk #(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic [$clog2(LANES+1)-1:0] fe_smp_cnt,
    input logic [16*LANES-1:0] fe_smp_i,
    input logic [16*LANES-1:0] fe_smp_q,
    input logic [LANES-1:0] fe_smp_tag,
    input logic [32*5-1:0] reg_fe_cfg,
    input logic [2:0] fe_evt_clip,
    input logic [2:0] fe_evt_impulse,
    input logic [2:0] fe_evt_dropout,
    input logic [2:0] fe_evt_relearn,
    input logic [LANES-1:0] fe_tag_s8,
    input logic [LANES-1:0] fe_burst_s8,
    input logic fe_relearn_act,
    input logic [6:0] fe_lead,
    input logic [7:0] cfg_guard_post,
    input logic fe_lead_change,
    input logic fe_upd_s11,
    input logic fe_upd_s13,
    input logic fe_upd_s14,
    input logic fe_pwr_upd,
    input logic ctl_dc_load,
    input logic ctl_iq_load,
    input logic ctl_agc_load,
    input logic ctl_agc_freeze,
    input logic [31:0] fe_dc_i_state,
    input logic [31:0] fe_iq_phase_state,
    input logic [31:0] fe_agc_gain_state,
    input logic [31:0] fe_agc_pwr_state,
    input logic fe_drop_last_s6,
    input logic fe_drop_low,
    input logic fe_drop_now,
    input logic fe_drop_ref_load,
    input logic fe_drop_restart,
    input logic [5:0] fe_drop_pos,
    input logic [5:0] fe_drop_mask,
    input logic [31:0] fe_drop_ref_i,
    input logic [31:0] fe_drop_ref_q,
    input logic [2:0] fe_scale,
    input logic [5:0] fe_dc_shift,
    input logic fe_input_idle
);

  localparam int LATENCY = 12;
  localparam int EVT_LATENCY = 9;

  // Track input valid history and time since reset
  logic [LATENCY:0] valid_hist;
  int unsigned clocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_hist <= '0;
      clocks <= 0;
    end else begin
      valid_hist <= {valid_hist[LATENCY-1:0], adc_valid};
      if (clocks < 1000) clocks <= clocks + 1;
    end
  end

  // Count is all or nothing
  a_cnt_whole :
  assert property (@(posedge clk) disable iff (!rst_n) fe_smp_cnt == 0 || fe_smp_cnt == LANES);

  // Every valid group leaves after the fixed latency
  a_cnt_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      clocks > LATENCY |-> ((fe_smp_cnt != 0) == valid_hist[LATENCY-1]));

  // Event counts are bounded and follow valid groups
  a_evt_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_evt_clip <= LANES && fe_evt_impulse <= LANES && fe_evt_dropout <= 1);

  a_evt_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      clocks > EVT_LATENCY && !valid_hist[EVT_LATENCY-1] |->
      fe_evt_clip == 0 && fe_evt_impulse == 0 && fe_evt_dropout == 0);

  // Burst tags are a subset of the tags, and a relearn episode starts once
  a_burst_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) (fe_burst_s8 & ~fe_tag_s8) == '0);

  a_relearn_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fe_evt_relearn <= 1);

  a_relearn_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_evt_relearn != 0 |-> fe_relearn_act && !$past(
      fe_relearn_act
  ));

  // Tagged samples are blanked when blanking is on
  logic blank_bad;

  always_comb begin
    blank_bad = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (l < fe_smp_cnt && fe_smp_tag[l] && reg_fe_cfg[3] &&
          (fe_smp_i[16*l+:16] != 0 || fe_smp_q[16*l+:16] != 0)) begin
        blank_bad = 1'b1;
      end
    end
  end

  a_blank :
  assert property (@(posedge clk) disable iff (!rst_n) !blank_bad);

  // A detection tags at least both guards and itself, apart from fill runs
  int unsigned run_len;
  logic run_fill;
  int unsigned out_count;
  logic short_run;
  int unsigned run_len_next;
  logic run_fill_next;
  int unsigned out_count_next;
  logic fill_seen;

  always_comb begin
    run_len_next = run_len;
    run_fill_next = run_fill;
    out_count_next = out_count;
    short_run = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (l < fe_smp_cnt) begin
        if (fe_smp_tag[l]) begin
          if (run_len_next == 0) run_fill_next = out_count_next < 64 + LANES || fill_seen;
          run_len_next++;
        end else begin
          if (run_len_next != 0 && !run_fill_next && run_len_next < fe_lead + cfg_guard_post + 1) begin
            short_run = 1'b1;
          end
          run_len_next = 0;
        end
        out_count_next++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_len   <= 0;
      run_fill  <= 1'b1;
      out_count <= 0;
      fill_seen <= 1'b0;
    end else begin
      run_len <= run_len_next;
      run_fill <= run_fill_next;
      out_count <= (out_count_next > 100000) ? 100000 : out_count_next;
      fill_seen <= fe_lead_change || (fill_seen && run_len_next != 0) || $changed(
          cfg_guard_post
      ) || $changed(
          fe_lead
      );
    end
  end

  a_guard_run :
  assert property (@(posedge clk) disable iff (!rst_n) !short_run);

  // Loop states move only on qualified updates or loads
  a_dc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fe_dc_i_state
  ) |-> $past(
      fe_upd_s11 || ctl_dc_load
  ));

  a_iq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fe_iq_phase_state
  ) |-> $past(
      fe_upd_s13 || ctl_iq_load
  ));

  a_agc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fe_agc_gain_state
  ) |-> $past(
      fe_upd_s14 || ctl_agc_load
  ));

  // An update never leaves the AGC gain below its minimum
  a_agc_min :
  assert property (@(posedge clk) disable iff (!rst_n) fe_upd_s14 && !ctl_agc_freeze && !ctl_agc_load
      |=> fe_agc_gain_state >= 32'h0004_0000);

  a_pwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fe_agc_pwr_state
  ) |-> $past(
      fe_pwr_upd || ctl_agc_load
  ));

  // Dropout decisions change only at block ends, and the reference holds through a dropout
  a_drop_block_end :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fe_drop_low
  ) |-> $past(
      fe_drop_last_s6
  ));

  a_drop_ref_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fe_drop_now && !fe_drop_ref_load |=> $stable(
      fe_drop_ref_i
  ) && $stable(
      fe_drop_ref_q
  ));

  // Loop scale is the clamped stage count, and the DC shift in use follows field plus scale
  a_scale_max :
  assert property (@(posedge clk) disable iff (!rst_n) fe_scale <= 3'd4);

  a_dc_shift_scaled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> fe_dc_shift == 6'($past(
      reg_fe_cfg[132:128]
  )) + 6'($past(
      fe_scale
  )));

  a_drop_pos_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fe_drop_restart || fe_drop_pos <= fe_drop_mask);

  // Input idle falls after a valid clock and rises only after an idle clock with a timeout set
  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) adc_valid |=> !fe_input_idle);
  a_idle_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(fe_input_idle) |-> ($past(!adc_valid) && ($past(reg_fe_cfg[56+:8]) != 8'd0)));

  // Input idle stays low until a valid clock has been seen since reset
  logic chk_adc_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_adc_seen <= 1'b0;
    end else if (adc_valid) begin
      chk_adc_seen <= 1'b1;
    end
  end

  a_idle_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_adc_seen |-> !fe_input_idle);

endmodule

bind pkd_fe pkd_fe_chk #(
    .LANES(LANES)
) u_pkd_fe_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .adc_valid        (adc_valid),
    .fe_smp_cnt       (fe_smp_cnt),
    .fe_smp_i         (fe_smp_i),
    .fe_smp_q         (fe_smp_q),
    .fe_smp_tag       (fe_smp_tag),
    .reg_fe_cfg       (reg_fe_cfg),
    .fe_evt_clip      (fe_evt_clip),
    .fe_evt_impulse   (fe_evt_impulse),
    .fe_evt_dropout   (fe_evt_dropout),
    .fe_evt_relearn   (fe_evt_relearn),
    .fe_tag_s8        (u_guard.fe_tag_s8),
    .fe_burst_s8      (u_guard.fe_burst_s8),
    .fe_relearn_act   (u_loop.u_agc.fe_relearn_act),
    .fe_lead          (u_guard.fe_lead),
    .cfg_guard_post   (u_guard.cfg_guard_post),
    .fe_lead_change   (u_guard.fe_lead_change),
    .fe_upd_s11       (u_loop.fe_corr_upd_s11),
    .fe_upd_s13       (u_loop.fe_corr_upd_s13),
    .fe_upd_s14       (u_loop.u_agc.fe_upd_s14),
    .fe_pwr_upd       (u_loop.u_agc.fe_pwr_upd),
    .ctl_dc_load      (u_loop.ctl_dc_load),
    .ctl_iq_load      (u_loop.ctl_iq_load),
    .ctl_agc_load     (u_loop.ctl_agc_load),
    .ctl_agc_freeze   (u_loop.ctl_agc_freeze),
    .fe_dc_i_state    (u_loop.fe_dc_i_state),
    .fe_iq_phase_state(u_loop.fe_iq_phase_state),
    .fe_agc_gain_state(u_loop.u_agc.fe_agc_gain_state),
    .fe_drop_last_s6  (fe_drop_last_s6),
    .fe_drop_low      (fe_drop_low),
    .fe_drop_now      (fe_drop_now),
    .fe_drop_ref_load (fe_drop_ref_load),
    .fe_drop_restart  (fe_drop_restart),
    .fe_drop_pos      (fe_drop_pos),
    .fe_drop_mask     (fe_drop_mask),
    .fe_drop_ref_i    (fe_drop_ref_i),
    .fe_drop_ref_q    (fe_drop_ref_q),
    .fe_agc_pwr_state (u_loop.u_agc.fe_agc_pwr_state),
    .fe_scale         (fe_scale),
    .fe_dc_shift      (u_loop.fe_dc_shift),
    .fe_input_idle    (fe_input_idle)
);
