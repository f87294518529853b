// Frame sync unit checker

module pkd_fsc_chk #(
    parameter integer LANES = 4,
    parameter integer CNT_W = $clog2(LANES + 1),
    parameter integer SYM = (LANES + 1) / 2,
    parameter integer SYM_CNT_W = $clog2(SYM + 1),
    parameter integer TAG_W = 36,
    parameter integer BACKUP_N = 4,
    parameter integer ENTRY_W = 48
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   CNT_W-1:0] fsc_t2_cnt,
    input logic [LANES*16-1:0] fsc_t2_i,
    input logic [LANES*16-1:0] fsc_t2_q,
    input logic [ 2*LANES-1:0] fsc_t2_type,
    input logic [ 2*LANES-1:0] fsc_t2_slip,
    input logic [16*LANES-1:0] fsc_t2_pos,
    input logic [   LANES-1:0] fsc_t2_mid,
    input logic                fsc_lock,
    input logic                fsc_tentative,
    input logic                fsc_try,
    input logic                fsc_frame_safe,
    input logic                fsc_frame_start,
    input logic [         1:0] fsc_state,
    input logic                fsc_str_lock_r,
    input logic [        15:0] fsc_pos_reg,
    input logic [        15:0] fsc_frame_len_r,
    input logic                fsc_acq_v,
    input logic                fsc_desc_pend,
    input logic                fsc_unlock,
    input logic [         2:0] fsc_evt_lock,
    input logic [         2:0] fsc_evt_unlock,
    input logic [         2:0] fsc_evt_cycle_slip,
    input logic [         2:0] fsc_evt_unconfirmed,
    input logic                fsc_car_uw_snap_v,
    input logic [         2:0] fsc_car_uw_seq,
    input logic                fsc_car_pil_snap_v,
    input logic                fsc_car_pil_pend,
    input logic [        15:0] fsc_desc_busy,
    input logic                fsc_alloc,
    input logic                fsc_drop,
    input logic [         3:0] fsc_new_idx,
    input logic                fsc_desc_we,
    input logic                fsc_own_write,
    input logic [         3:0] fsc_wr_idx,
    input logic                fsc_untaken_hit,
    input logic [         3:0] fsc_untaken_idx,
    input logic [         2:0] fsc_evt_frame_drop,
    input logic                fsc_hdr_erased,
    input logic [         3:0] fsc_wr_mode,
    input logic [         3:0] fsc_last_mode,
    input logic                fsc_fine_start,
    input logic                fsc_fine_uw_v,
    input logic                fsc_fine_pred_v,
    input logic                fsc_fine_coarse,
    input logic                fsc_fine_switch,
    input logic                fsc_fine_shd_valid,
    input logic                fsc_fine_shd_take,
    input logic [         2:0] fsc_car_shd_seq,
    input logic                fsc_fine_wait,
    input logic                fsc_fine_shd_on,
    input logic                fsc_fine_hdr_in,
    input logic                fsc_fine_res_shd,
    input logic                fsc_car_res_shd,
    input logic                fsc_car_shd_req,
    input logic                fsc_fine_shd_used,
    input logic                fsc_car_is_phase,
    input logic                fsc_fine_last_res,
    input logic                fsc_fine_step1_apply,
    input logic                fsc_fine_in_pilot,
    input logic                fsc_fine_settled,
    input logic                fsc_fine_word_pair,
    input logic                fsc_fine_land_take,
    input logic                fsc_fine_land_wide,
    input logic                fsc_fine_land_valid,
    input logic                fsc_pos_wrap_sync,
    input logic                fsc_pos_step_apply,
    input logic                fsc_car_uw_set,
    input logic                fsc_car_uw_skip,
    input logic                fsc_car_load,
    input logic                fsc_car_pull_in,
    input logic                fsc_idle_r,
    input logic                fsc_seg_valid,
    input logic                fsc_seg_uw,
    input logic [         3:0] fsc_seg_desc,
    input logic                fsc_seg_desc_wait,
    input logic                fsc_seg_cur_v,
    input logic [         3:0] fsc_seg_cur,
    input logic [   CNT_W-1:0] fsc_cnt_t,
    input logic [   LANES-1:0] fsc_mid_t,
    input logic [ 2*LANES-1:0] fsc_type_t,
    input logic [   LANES-1:0] fsc_sync_t,
    input logic [         2:0] fsc_acc_close,
    input logic                fsc_acc_unsync,
    input logic                fsc_lock_alloc,
    input logic                fsc_force_write,
    input logic [   CNT_W-1:0] fsc_out_cnt,
    input logic [ 4*LANES-1:0] fsc_out_desc,
    input logic [ 2*LANES-1:0] fsc_out_type,
    input logic [   LANES-1:0] fsc_out_erase,
    input logic                fsc_out_sync,
    input logic [        15:0] fsc_acq_abs,
    input logic [        15:0] fsc_acq_ref,
    input logic [         1:0] fsc_epoch,
    input logic [        15:0] fsc_uw_last_r,
    input logic [SYM_CNT_W-1:0] fsc_sym_cnt,
    input logic [SYM*TAG_W-1:0] fsc_sym_tag,
    input logic                fsc_swap_req,
    input logic [BACKUP_N-1:0] fsc_bk_v,
    input logic [BACKUP_N*ENTRY_W-1:0] fsc_bk_entry,
    input logic                fsc_pil_valid,
    input logic                fsc_pil_pass,
    input logic [         1:0] fsc_pil_epoch,
    input logic                fsc_pil_fail,
    input logic                fsc_sync_abort,
    input logic                fsc_aux_pick,
    input logic                fsc_head_req,
    input logic                fsc_head_v,
    input logic [        15:0] fsc_head_abs,
    input logic [        15:0] fsc_head_req_abs,
    input logic                fsc_coarse_valid,
    input logic                fsc_coarse_switch,
    input logic [        15:0] fsc_coarse,
    input logic                fsc_shd_valid,
    input logic                fsc_shd_mine,
    input logic                fsc_shd_active,
    input logic [        15:0] fsc_shd_ang
);

  // Lanes at and above the count carry zeros
  logic idle_lanes_zero;

  always_comb begin
    idle_lanes_zero = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= fsc_t2_cnt) begin
        if (fsc_t2_i[16*lane+:16] != 0 || fsc_t2_q[16*lane+:16] != 0 || fsc_t2_type[2*lane+:2] != 0
            || fsc_t2_pos[16*lane+:16] != 0 || fsc_t2_mid[lane]) begin
          idle_lanes_zero = 1'b0;
        end
      end
    end
  end

  // Items of dropped frames are marked only in lock
  logic drop_marks;

  always_comb begin
    drop_marks = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < fsc_t2_cnt && fsc_t2_slip[2*lane+:2] == 2'd3) drop_marks = 1'b1;
    end
  end

  a_drop_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) drop_marks |-> fsc_lock);

  // A tentative frame is open only while the unit confirms, and its items never carry lock
  a_try_confirm :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_try |-> fsc_state == 2'd1);

  a_tentative_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) !(fsc_tentative && fsc_lock));

  // A frame takes only a free entry, and a busy entry is written only for its own frame
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_alloc |-> !fsc_desc_busy[fsc_new_idx]);

  a_drop_busy_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_drop |-> fsc_desc_busy[fsc_new_idx]);

  a_busy_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_desc_we && fsc_desc_busy[fsc_wr_idx]) |-> fsc_own_write);

  // A frame that the sequencer does not take gives its entry back at once
  a_untaken_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_untaken_hit |=> !fsc_desc_busy[$past(fsc_untaken_idx)]);

  a_untaken_not_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_untaken_hit |-> !((fsc_alloc || fsc_drop) && (fsc_new_idx == fsc_untaken_idx)));

  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_evt_frame_drop <= 1);

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_t2_cnt <= LANES);

  a_idle_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) idle_lanes_zero);

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_state != 2'd3);

  // Commits may land at once whenever frame sync is not locked
  a_safe_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_state != 2'd2) |-> fsc_frame_safe);

  // The flywheel position stays inside the frame while it is in use
  a_flywheel_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_state != 2'd0 && !fsc_acq_v) |-> fsc_pos_reg < fsc_frame_len_r);

  // The first correlator tags of a new epoch carry the positions that the acquisition places,
  // the acquired window's last symbol at UW_LEN - 1 and every later symbol counted from it. The
  // distance is summed through the result that took the acquisition, so that it stays exact.
  logic epoch_fresh;
  logic epoch_seen;
  logic epoch_placed;

  always_comb begin
    epoch_seen   = 1'b0;
    epoch_placed = 1'b1;
    for (int k = 0; k < SYM; k++) begin
      logic [1:0] tag_epoch;
      logic [15:0] tag_pos;
      logic [15:0] tag_abs;
      logic [17:0] placed;
      tag_epoch = fsc_sym_tag[TAG_W*k+32+:2];
      tag_pos = fsc_sym_tag[TAG_W*k+16+:16];
      tag_abs = fsc_sym_tag[TAG_W*k+:16];
      placed = {2'b00, 16'(fsc_acq_ref - fsc_acq_abs)} + {2'b00, 16'(tag_abs - fsc_acq_ref)}
          + {2'b00, fsc_uw_last_r};
      if (placed >= {2'b00, fsc_frame_len_r}) placed = placed - {2'b00, fsc_frame_len_r};
      if (k < fsc_sym_cnt && tag_epoch == fsc_epoch) begin
        epoch_seen = 1'b1;
        if (tag_pos != placed[15:0]) epoch_placed = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_fresh <= 1'b0;
    end else if (fsc_acq_v) begin
      epoch_fresh <= !epoch_seen;
    end else if (epoch_seen) begin
      epoch_fresh <= 1'b0;
    end
  end

  a_epoch_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fsc_acq_v || epoch_fresh) && epoch_seen) |-> epoch_placed);

  // Backups are held only in confirm, oldest first from entry 0, each at least four symbols past
  // the one before it
  logic backup_packed;
  logic backup_spaced;

  always_comb begin
    backup_packed = 1'b1;
    backup_spaced = 1'b1;
    for (int e = 1; e < BACKUP_N; e++) begin
      logic [15:0] gap;
      gap = fsc_bk_entry[ENTRY_W*e+:16] - fsc_bk_entry[ENTRY_W*(e-1)+:16];
      if (fsc_bk_v[e] && !fsc_bk_v[e-1]) backup_packed = 1'b0;
      if (fsc_bk_v[e] && gap < 16'd4) backup_spaced = 1'b0;
    end
  end

  a_backup_confirm :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_state != 2'd1) |-> fsc_bk_v == '0);

  a_backup_packed :
  assert property (@(posedge clk) disable iff (!rst_n) backup_packed && backup_spaced);

  // A backup replaces only a rejected candidate and keeps the unit in confirm
  a_swap_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_swap_req |-> fsc_acq_v && fsc_state == 2'd1 && fsc_evt_unconfirmed == 3'd1);

  // A pilot verdict rejects only the candidate of its own epoch in confirm, and it rejects as a
  // failed check does: one unconfirmed event, then the switch to a backup or the return to search
  a_pilot_reject_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pil_fail |-> fsc_state == 2'd1 && fsc_pil_valid && !fsc_pil_pass
      && fsc_pil_epoch == fsc_epoch);

  a_pilot_reject_acts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_pil_fail && !fsc_sync_abort) |=> fsc_evt_unconfirmed == 3'd1
      && ((fsc_state == 2'd1 && fsc_acq_v) || fsc_state == 2'd0));

  a_pilot_verdict_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_pil_valid && !fsc_pil_pass && fsc_state == 2'd1 && fsc_pil_epoch == fsc_epoch)
      |-> fsc_pil_fail);

  c_pilot_reject :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_pil_fail && !fsc_sync_abort);

  // The correlator, the switch and the oldest backup never ask for the CORDIC in one clock, and a
  // backup's request carries the sums of the backup that is oldest when it goes out
  a_aux_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({fsc_aux_pick, fsc_swap_req, fsc_head_req}));

  a_head_req_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_head_req |-> fsc_head_v && fsc_head_req_abs == fsc_head_abs);

  // A coarse load never falls in the clock that places the flywheel, so the backup measurement can
  // tell the load of a switch from the switch that follows it
  a_coarse_not_at_rebase :
  assert property (@(posedge clk) disable iff (!rst_n) !(fsc_acq_v && fsc_coarse_valid));

  // Every coarse load of a switch gets exactly one answer of the backup measurement, in its own
  // clock or later and before the next coarse load, and no answer comes without one
  logic shd_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_owed <= 1'b0;
    end else if (fsc_shd_valid) begin
      shd_owed <= 1'b0;
    end else if (fsc_coarse_valid && fsc_coarse_switch) begin
      shd_owed <= 1'b1;
    end
  end

  a_shd_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_shd_valid |-> shd_owed || (fsc_coarse_valid && fsc_coarse_switch));

  a_shd_before_next_load :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_coarse_valid |-> !shd_owed);

  // The switch loads exactly the coarse angle that the measured backup was derotated with
  a_shd_same_angle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_coarse_valid && fsc_coarse_switch && fsc_shd_mine && fsc_shd_active)
      |-> fsc_coarse == fsc_shd_ang);

  c_shd_answer :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_shd_valid && fsc_shd_mine);

  // A frame started in lock gets its descriptor before lock is given up
  a_desc_before_unlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_unlock && fsc_desc_pend) |=> fsc_frame_start);

  // A frame that starts in the clock of a loss of lock gets its descriptor pulse in the clock after
  // that of a pending frame
  a_desc_at_unlock_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_unlock && fsc_lock_alloc) |-> ##2 fsc_frame_start);

  // Data items at the output stage, and their erased marks, per descriptor entry
  logic [15:0] out_data;
  logic [15:0] out_marked;
  logic [15:0] out_unmarked;

  always_comb begin
    out_data = '0;
    out_marked = '0;
    out_unmarked = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < fsc_out_cnt && fsc_out_type[2*lane+:2] == 2'd3) begin
        out_data[fsc_out_desc[4*lane+:4]] = 1'b1;
        if (fsc_out_erase[lane]) out_marked[fsc_out_desc[4*lane+:4]] = 1'b1;
        else out_unmarked[fsc_out_desc[4*lane+:4]] = 1'b1;
      end
    end
  end

  // Note the mark of the last data item of each entry while the items carry lock or the tentative
  // flag, and the entries written for a header not decided (erased or cut by loss of lock)
  logic [15:0] last_seen;
  logic [15:0] last_marked;
  logic [15:0] undecided;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen   <= '0;
      last_marked <= '0;
      undecided   <= '0;
    end else begin
      for (int e = 0; e < 16; e++) begin
        if (!fsc_out_sync || (fsc_alloc && fsc_new_idx == e)) begin
          last_seen[e] <= 1'b0;
        end else if (out_data[e]) begin
          last_seen[e]   <= 1'b1;
          last_marked[e] <= out_marked[e];
        end
        if (fsc_desc_we && fsc_wr_idx == e) begin
          undecided[e] <= fsc_hdr_erased || fsc_force_write;
        end else if (!fsc_out_sync || (fsc_alloc && fsc_new_idx == e)) begin
          undecided[e] <= 1'b0;
        end
      end
    end
  end

  // The data items of one frame that carry lock or the tentative flag all leave with the same
  // erased mark, and with the mark when the frame's header was not decided
  for (genvar e = 0; e < 16; e++) begin : g_erase_entry
    a_erase_uniform :
    assert property (@(posedge clk) disable iff (!rst_n)
        fsc_out_sync |-> !(out_marked[e] && out_unmarked[e]));

    a_erase_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fsc_out_sync && out_data[e] && last_seen[e]) |-> out_marked[e] == last_marked[e]);

    a_undecided_erased :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fsc_out_sync && out_data[e] && undecided[e]) |-> !out_unmarked[e]);
  end

  a_events_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_evt_lock <= 1 && fsc_evt_unlock <= 1 && fsc_evt_cycle_slip <= 1 && fsc_evt_unconfirmed <= 1);

  a_lock_unlock_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(fsc_evt_lock != 0 && fsc_evt_unlock != 0));

  // The angle CORDIC takes a unique word in four clocks, so blocks must be further apart
  a_uw_sequence_free :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_car_uw_snap_v |-> fsc_car_uw_seq == 3'd0);

  a_pilot_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_car_pil_snap_v |-> !fsc_car_pil_pend);
  // A header voted on erased symbols keeps the previous mode
  a_erased_header_keeps_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_desc_we && fsc_hdr_erased) |-> fsc_wr_mode == fsc_last_mode);
  // Nothing measured before an acquisition pairs with a header after it
  a_fine_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_fine_start |=> !fsc_fine_uw_v && !fsc_fine_pred_v);

  // The backup's own measurement answers once per switch, at or after the coarse load of that
  // switch, and never without one
  logic shd_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_open <= 1'b0;
    end else if (fsc_fine_coarse) begin
      shd_open <= fsc_fine_switch && !fsc_fine_shd_valid;
    end else if (fsc_fine_shd_valid) begin
      shd_open <= 1'b0;
    end
  end

  a_shd_once_per_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_fine_shd_valid |-> shd_open || (fsc_fine_coarse && fsc_fine_switch));

  // An answer taken starts its five CORDIC requests from an idle sequence
  a_shd_sequence_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_fine_shd_take |-> fsc_car_shd_seq == 3'd0);

  // While the stage waits for that answer, or takes its results, no main-path header enters the
  // first step, and a result of the measurement moves neither the loop nor a segment entry
  a_fine_wait_no_main :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_fine_hdr_in |-> !fsc_fine_wait && (fsc_fine_res_shd == fsc_fine_shd_on));

  a_shd_out_of_loop :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_car_res_shd |-> !fsc_car_is_phase);

  a_shd_out_of_segments :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_car_res_shd |=> !fsc_seg_valid);

  c_shd_taken :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_fine_shd_take);

  // A result of the answer's requests that were in the CORDIC at a later coarse load or a later
  // answer taken never reaches the first step
  int shd_flight;
  int shd_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_flight <= 0;
      shd_stale  <= 0;
    end else begin
      shd_flight <= shd_flight + int'(fsc_car_shd_req) - int'(fsc_car_res_shd);
      if (fsc_fine_coarse || fsc_fine_shd_take) begin
        shd_stale <= shd_flight + int'(fsc_car_shd_req) - int'(fsc_car_res_shd);
      end else if (fsc_car_res_shd && (shd_stale != 0)) begin
        shd_stale <= shd_stale - 1;
      end
    end
  end

  a_shd_result_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_car_res_shd && (shd_stale != 0)) |-> !fsc_fine_shd_used);

  c_shd_result_stale :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_car_res_shd && (shd_stale != 0));

  // The second step completes with the unique-word pair at the last complete block of a frame
  c_fine_word_pair :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_fine_word_pair);

  // The symbols counted from the centre of the completing block to the landing of the second
  // step fit the count, which the latency from a block to its step bounds
  a_fine_land_count :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_fine_land_take |-> !fsc_fine_land_wide);

  c_fine_land :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_fine_land_valid);

  // No phase step is applied at a frame start in sync, so the flag taken a clock later still
  // tells whether the unique word saw the landing step
  a_pos_wrap_no_step :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_pos_wrap_sync |-> !fsc_pos_step_apply);

  // The first unique word after the stage sets the phase, or is skipped when a step waited over it
  c_uw_set :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_car_uw_set);

  c_uw_skip :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_car_uw_skip);

  // The half-word pull-in takes only a unique word that closed after the last coarse load
  logic pull_word_v;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_word_v <= 1'b0;
    end else if (fsc_car_load) begin
      pull_word_v <= 1'b0;
    end else if (fsc_car_uw_snap_v) begin
      pull_word_v <= 1'b1;
    end
  end

  a_pull_in_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_car_pull_in |-> pull_word_v);

  c_pull_in :
  cover property (@(posedge clk) disable iff (!rst_n) fsc_car_pull_in);

  // The last complete pilot block of a frame leaves the CORDIC only after the first step of the
  // frame was added and its pair reference has settled, which the layout bounds guarantee when
  // the first step ends at a main-path header
  logic shd_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_used <= 1'b0;
    end else if (fsc_fine_coarse || fsc_fine_shd_take) begin
      shd_used <= fsc_fine_shd_take;
    end
  end

  a_fine_last_block_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_fine_last_res && !shd_used)
      |-> !fsc_fine_step1_apply && (!fsc_fine_in_pilot || fsc_fine_settled));

  // No lock and no acquisition in the clock after an idle input was seen
  a_idle_search :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_idle_r |=> fsc_state == 2'd0);
  // Confirm and lock only while timing lock held in the clock before
  a_str_lock_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_state != 2'd0) |-> $past(fsc_str_lock_r));
  a_idle_no_acq :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_idle_r |=> !fsc_acq_v);

  // A pilot block judged for a frame whose segments wait belongs to the frame being judged
  a_seg_pilot_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_seg_valid && !fsc_seg_uw && fsc_seg_desc_wait) |-> (fsc_seg_cur_v && fsc_seg_cur == fsc_seg_desc));

  // A unique-word verdict never judges the frame whose entry the previous verdict opened
  a_seg_uw_next_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fsc_seg_valid && fsc_seg_uw && fsc_seg_cur_v) |-> fsc_seg_desc != fsc_seg_cur);

  // Find the blocks that the on-time items in sync enter at the carrier tap. An item enters a
  // block when the item before it in sync was of another kind, so an item that repeats a
  // position never does.
  logic [2:0] blk_entry;
  logic [2:0] blk_open;
  logic [1:0] blk_prev;
  logic blk_prev_v;
  logic [1:0] blk_prev_run;
  logic blk_prev_v_run;
  logic blk_unsync;

  always_comb begin
    blk_entry = 3'b000;
    blk_unsync = 1'b0;
    blk_prev_run = blk_prev;
    blk_prev_v_run = blk_prev_v;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < fsc_cnt_t && !fsc_mid_t[lane]) begin
        if (!fsc_sync_t[lane]) begin
          blk_unsync = 1'b1;
          blk_prev_v_run = 1'b0;
        end else begin
          if (fsc_type_t[2*lane+:2] != 2'd3 && (!blk_prev_v_run || blk_prev_run != fsc_type_t[2*lane+:2]))
            blk_entry[fsc_type_t[2*lane+:2]] = 1'b1;
          blk_prev_run   = fsc_type_t[2*lane+:2];
          blk_prev_v_run = 1'b1;
        end
      end
    end
  end

  // A close counts when the clock holds no item tagged out of sync, as its snapshot does
  wire [2:0] blk_close = fsc_acc_unsync ? 3'b000 : fsc_acc_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_open   <= 3'b000;
      blk_prev   <= 2'd0;
      blk_prev_v <= 1'b0;
    end else begin
      blk_open   <= blk_unsync ? 3'b000 : (blk_open | blk_entry) & ~blk_close;
      blk_prev   <= blk_prev_run;
      blk_prev_v <= blk_prev_v_run;
    end
  end

  // Every block closes once, after it was entered and before the next block of its kind
  a_uw_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) blk_close[0] |-> blk_open[0] || blk_entry[0]);

  a_header_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) blk_close[1] |-> blk_open[1] || blk_entry[1]);

  a_pilot_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) blk_close[2] |-> blk_open[2] || blk_entry[2]);

  a_block_closed_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) (blk_entry & blk_open) == 3'b000);

endmodule

bind pkd_fsc pkd_fsc_chk #(
    .LANES(LANES),
    .BACKUP_N(PKD_FSC_BACKUP_N)
) u_pkd_fsc_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .fsc_t2_cnt         (fsc_t2_cnt),
    .fsc_t2_i           (fsc_t2_i),
    .fsc_t2_q           (fsc_t2_q),
    .fsc_t2_type        (fsc_t2_type),
    .fsc_t2_slip        (fsc_t2_slip),
    .fsc_t2_pos         (fsc_t2_pos),
    .fsc_t2_mid         (fsc_t2_mid),
    .fsc_lock           (fsc_lock),
    .fsc_tentative      (fsc_tentative),
    .fsc_try            (fsc_try),
    .fsc_frame_safe     (fsc_frame_safe),
    .fsc_frame_start    (fsc_frame_start),
    .fsc_state          (fsc_state),
    .fsc_str_lock_r     (fsc_str_lock_r),
    .fsc_pos_reg        (fsc_pos_reg),
    .fsc_frame_len_r    (fsc_frame_len_r),
    .fsc_acq_v          (fsc_acq_v),
    .fsc_desc_pend      (u_desc.fsc_desc_pend),
    .fsc_unlock         (fsc_unlock),
    .fsc_evt_lock       (fsc_evt_lock),
    .fsc_evt_unlock     (fsc_evt_unlock),
    .fsc_evt_cycle_slip (fsc_evt_cycle_slip),
    .fsc_evt_unconfirmed(fsc_evt_unconfirmed),
    .fsc_car_uw_snap_v  (u_car.fsc_car_uw_snap_v),
    .fsc_car_uw_seq     (u_car.fsc_car_uw_seq),
    .fsc_car_pil_snap_v (u_car.fsc_car_pil_snap_v),
    .fsc_car_pil_pend   (u_car.fsc_car_pil_pend),
    .fsc_desc_busy      (u_desc.fsc_desc_busy),
    .fsc_alloc          (u_desc.fsc_alloc),
    .fsc_drop           (u_desc.fsc_drop),
    .fsc_new_idx        (u_desc.fsc_new_frame[3:0]),
    .fsc_desc_we        (u_desc.fsc_desc_we),
    .fsc_own_write      (u_desc.fsc_hdr_pulse || u_desc.fsc_force_write),
    .fsc_wr_idx         (u_desc.fsc_wr_frame[3:0]),
    .fsc_untaken_hit    (u_desc.fsc_untaken_hit),
    .fsc_untaken_idx    (u_desc.fsc_untaken_desc_r),
    .fsc_evt_frame_drop (fsc_evt_frame_drop),
    .fsc_hdr_erased     (fsc_car_hdr_erased),
    .fsc_wr_mode        (u_desc.fsc_wr_mode),
    .fsc_last_mode      (fsc_last_mode),
    .fsc_fine_start     (u_car.u_fine.fsc_fine_start),
    .fsc_fine_uw_v      (u_car.u_fine.fsc_fine_uw_v),
    .fsc_fine_pred_v    (u_car.u_fine.fsc_fine_pred_v),
    .fsc_fine_coarse    (u_car.u_fine.fsc_fine_start),
    .fsc_fine_switch    (u_car.u_fine.fsc_fine_switch),
    .fsc_fine_shd_valid (u_car.u_fine.fsc_fine_shd_valid),
    .fsc_fine_shd_take  (u_car.u_fine.fsc_fine_shd_take),
    .fsc_car_shd_seq    (u_car.fsc_car_shd_seq),
    .fsc_fine_wait      (u_car.u_fine.fsc_fine_wait),
    .fsc_fine_shd_on    (u_car.u_fine.fsc_fine_shd_on),
    .fsc_fine_hdr_in    (u_car.u_fine.fsc_fine_hdr_in),
    .fsc_fine_res_shd   (u_car.u_fine.fsc_fine_shd),
    .fsc_car_res_shd    (u_car.fsc_car_ang_v && u_car.fsc_car_ang_shd),
    .fsc_car_shd_req    (u_car.fsc_car_shd_issue),
    .fsc_fine_shd_used  (u_car.u_fine.fsc_fine_shd_v),
    .fsc_car_is_phase   (u_car.fsc_car_is_phase),
    .fsc_fine_last_res  (u_car.u_fine.fsc_fine_pil_res && u_car.u_fine.fsc_fine_final),
    .fsc_fine_step1_apply(u_car.u_fine.fsc_fine_state == 2'd3 && u_car.u_fine.fsc_fine_last_word),
    .fsc_fine_in_pilot  (u_car.u_fine.fsc_fine_state == 2'd2),
    .fsc_fine_settled   (u_car.u_fine.fsc_fine_settle == 2'd3),
    .fsc_fine_word_pair (u_car.u_fine.fsc_fine_upair_add),
    .fsc_fine_land_take (u_car.u_fine.fsc_fine_land_d2),
    .fsc_fine_land_wide (|(u_car.u_fine.fsc_fine_land_span >> 10)),
    .fsc_fine_land_valid(u_car.u_fine.fsc_fine_land_valid),
    .fsc_pos_wrap_sync  (u_pos.fsc_frame_start_s1 && u_pos.fsc_sync),
    .fsc_pos_step_apply (u_pos.fsc_step_apply),
    .fsc_car_uw_set     (u_car.fsc_car_uw_set),
    .fsc_car_uw_skip    (u_car.fsc_car_uw_skip),
    .fsc_car_load       (u_car.fsc_car_start),
    .fsc_car_pull_in    (u_car.fsc_car_fll_v_u1),
    .fsc_idle_r         (fsc_idle_r),
    .fsc_seg_valid      (fsc_car_seg_valid),
    .fsc_seg_uw         (fsc_car_seg_uw),
    .fsc_seg_desc       (fsc_car_seg_desc),
    .fsc_seg_desc_wait  (fsc_seg_tab[PKD_SEG_W*fsc_car_seg_desc+PKD_SEG_WAIT_LSB]),
    .fsc_seg_cur_v      (u_desc.fsc_seg_cur_v),
    .fsc_seg_cur        (u_desc.fsc_seg_cur),
    .fsc_cnt_t          (fsc_cnt_t),
    .fsc_mid_t          (fsc_mid_t),
    .fsc_type_t         (fsc_type_t),
    .fsc_sync_t         (fsc_sync_t),
    .fsc_acc_close      (u_car.u_acc.fsc_acc_close),
    .fsc_acc_unsync     (u_car.u_acc.fsc_acc_unsync),
    .fsc_lock_alloc     (u_desc.fsc_lock_alloc),
    .fsc_force_write    (u_desc.fsc_force_write),
    .fsc_out_cnt        (u_out.fsc_cnt_o),
    .fsc_out_desc       (u_out.fsc_desc_o),
    .fsc_out_type       (u_out.fsc_type_o),
    .fsc_out_erase      (u_out.fsc_erase_o),
    .fsc_out_sync       (u_out.fsc_sync_o),
    .fsc_acq_abs        (fsc_acq_abs),
    .fsc_acq_ref        (fsc_acq_ref),
    .fsc_epoch          (fsc_epoch),
    .fsc_uw_last_r      (fsc_uw_last_r),
    .fsc_sym_cnt        (fsc_sym_cnt),
    .fsc_sym_tag        (fsc_sym_tag),
    .fsc_swap_req       (fsc_swap_req),
    .fsc_bk_v           (u_sync.fsc_bk_v),
    .fsc_bk_entry       (u_sync.fsc_bk_entry),
    .fsc_pil_valid      (fsc_corr_pil_valid),
    .fsc_pil_pass       (fsc_corr_pil_pass),
    .fsc_pil_epoch      (fsc_corr_pil_epoch),
    .fsc_pil_fail       (u_sync.fsc_pil_fail_c),
    .fsc_sync_abort     (fsc_relock_r || fsc_idle_r || u_sync.fsc_str_fall || fsc_relayout),
    .fsc_aux_pick       (fsc_aux_pick),
    .fsc_head_req       (fsc_head_req),
    .fsc_head_v         (fsc_head_v),
    .fsc_head_abs       (fsc_head_abs),
    .fsc_head_req_abs   (fsc_head_req_abs),
    .fsc_coarse_valid   (fsc_car_coarse_valid),
    .fsc_coarse_switch  (fsc_car_coarse_switch),
    .fsc_coarse         (fsc_corr_ang),
    .fsc_shd_valid      (fsc_shd_valid),
    .fsc_shd_mine       (u_shd.fsc_shd_hv_mine),
    .fsc_shd_active     (u_shd.fsc_shd_st != 3'd0),
    .fsc_shd_ang        (u_shd.fsc_shd_ang_t)
);
