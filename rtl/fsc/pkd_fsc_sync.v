// Unique-word confirmation, flywheel checks and lock state

module pkd_fsc_sync (
    clk,
    rst_n,
    fsc_corr_res_valid,
    fsc_corr_res_accept,
    fsc_corr_res_tag,
    fsc_corr_res_i,
    fsc_corr_res_q,
    fsc_corr_ang_valid,
    fsc_corr_ang_tag,
    fsc_pil_valid,
    fsc_pil_pass,
    fsc_pil_epoch,
    fsc_pil_abs,
    fsc_uw_last_r,
    fsc_frame_len_r,
    fsc_confirm_n_r,
    fsc_miss_n_r,
    fsc_relock_r,
    fsc_idle_r,
    fsc_relayout,
    fsc_str_lock_r,
    fsc_frame_start_s1,
    fsc_next_busy,
    fsc_state,
    fsc_epoch,
    fsc_acq_v,
    fsc_acq_abs,
    fsc_acq_ref,
    fsc_uw_good,
    fsc_unlock,
    fsc_try,
    fsc_try_start,
    fsc_try_fail,
    fsc_swap_req,
    fsc_swap_x,
    fsc_swap_y,
    fsc_head_v,
    fsc_head_abs,
    fsc_head_req,
    fsc_head_req_x,
    fsc_head_req_y,
    fsc_head_req_abs,
    fsc_car_coarse_valid,
    fsc_car_coarse_switch,
    fsc_evt_lock,
    fsc_evt_unlock,
    fsc_evt_unconfirmed
);

  parameter integer SYM = 2;
  parameter integer TAG_W = 36;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fsc_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer POS_W = PKD_POS_W;
  localparam integer BACKUP_N = PKD_FSC_BACKUP_N;
  localparam integer VEC_W = 16;
  localparam integer ENTRY_W = POS_W + 2 * VEC_W;
  localparam [POS_W-1:0] BACKUP_GAP = 16'd4;

  input wire clk;
  input wire rst_n;
  input wire [SYM-1:0] fsc_corr_res_valid;
  input wire [SYM-1:0] fsc_corr_res_accept;
  input wire [SYM*TAG_W-1:0] fsc_corr_res_tag;
  input wire [SYM*VEC_W-1:0] fsc_corr_res_i;
  input wire [SYM*VEC_W-1:0] fsc_corr_res_q;
  input wire fsc_corr_ang_valid;
  input wire [POS_W-1:0] fsc_corr_ang_tag;
  input wire fsc_pil_valid;
  input wire fsc_pil_pass;
  input wire [1:0] fsc_pil_epoch;
  input wire [POS_W-1:0] fsc_pil_abs;
  input wire [15:0] fsc_uw_last_r;
  input wire [15:0] fsc_frame_len_r;
  input wire [3:0] fsc_confirm_n_r;
  input wire [3:0] fsc_miss_n_r;
  input wire fsc_relock_r;
  input wire fsc_idle_r;
  input wire fsc_relayout;
  input wire fsc_str_lock_r;
  input wire fsc_frame_start_s1;
  input wire fsc_next_busy;
  output reg [1:0] fsc_state;
  output reg [1:0] fsc_epoch;
  output reg fsc_acq_v;
  output reg [POS_W-1:0] fsc_acq_abs;
  output reg [POS_W-1:0] fsc_acq_ref;
  output reg fsc_uw_good;
  output wire fsc_unlock;
  output reg fsc_try;
  output wire fsc_try_start;
  output wire fsc_try_fail;
  output reg fsc_swap_req;
  output reg [VEC_W-1:0] fsc_swap_x;
  output reg [VEC_W-1:0] fsc_swap_y;
  output wire fsc_head_v;
  output wire [POS_W-1:0] fsc_head_abs;
  output reg fsc_head_req;
  output reg [VEC_W-1:0] fsc_head_req_x;
  output reg [VEC_W-1:0] fsc_head_req_y;
  output reg [POS_W-1:0] fsc_head_req_abs;
  output wire fsc_car_coarse_valid;
  output wire fsc_car_coarse_switch;
  output reg [PKD_EVT_W-1:0] fsc_evt_lock;
  output reg [PKD_EVT_W-1:0] fsc_evt_unlock;
  output reg [PKD_EVT_W-1:0] fsc_evt_unconfirmed;

  integer k;

  // Backup candidates, oldest first, valid entries packed from entry 0
  reg [BACKUP_N-1:0] fsc_bk_v;
  reg [BACKUP_N*ENTRY_W-1:0] fsc_bk_entry;
  reg [POS_W-1:0] fsc_bk_ref;

  // Symbol number of the first check after an acquisition in confirm, and the one after it for a skip
  reg fsc_due_v;
  reg [POS_W-1:0] fsc_due_abs;
  reg [POS_W-1:0] fsc_due_abs1;

  // Judge the correlator results in symbol order
  // In confirm every other accepted window that lies at least BACKUP_GAP symbols past the last
  // accepted one is offered as a backup, so that the shoulders of one peak take no entry. The
  // results of one clock lie at most 2 symbols apart, so a window after an accepted one of the
  // same clock never passes the gap, and every distance is taken from registered values.
  reg fsc_checked;
  reg [3:0] fsc_conf_cnt;
  reg [3:0] fsc_miss_cnt;
  reg fsc_coarse_pend;
  reg fsc_coarse_sw;
  reg [POS_W-1:0] fsc_coarse_abs;
  reg fsc_acq_c;
  reg [POS_W-1:0] fsc_acq_abs_c;
  reg fsc_check_c;
  reg fsc_hit_c;
  reg [POS_W-1:0] fsc_check_abs_c;
  reg fsc_checked_run;
  reg fsc_due_run;
  reg fsc_is_check;
  reg fsc_push_c;
  reg fsc_push_early_c;
  reg [ENTRY_W-1:0] fsc_push_entry_c;
  reg [POS_W-1:0] fsc_push_due_c;
  reg [POS_W-1:0] fsc_push_due1_c;
  reg [POS_W-1:0] fsc_acq_due_c;
  reg [POS_W-1:0] fsc_acq_due1_c;
  reg fsc_seen_run;
  reg [POS_W-1:0] fsc_seen_abs;
  reg fsc_r_clean;
  reg fsc_r_sync;
  reg [1:0] fsc_r_epoch;
  reg [POS_W-1:0] fsc_r_pos;
  reg [POS_W-1:0] fsc_r_abs;
  reg [POS_W-1:0] fsc_r_ref_dist;
  reg [POS_W-1:0] fsc_r_due;
  reg [POS_W-1:0] fsc_r_due1;
  wire fsc_confirm = (fsc_state == PKD_FSC_STATE_CONFIRM);

  always @(*) begin
    fsc_acq_c = 1'b0;
    fsc_acq_abs_c = {POS_W{1'b0}};
    fsc_acq_due_c = {POS_W{1'b0}};
    fsc_acq_due1_c = {POS_W{1'b0}};
    fsc_check_c = 1'b0;
    fsc_hit_c = 1'b0;
    fsc_check_abs_c = {POS_W{1'b0}};
    fsc_checked_run = fsc_checked;
    fsc_due_run = fsc_due_v;
    fsc_push_c = 1'b0;
    fsc_push_early_c = 1'b0;
    fsc_push_entry_c = {ENTRY_W{1'b0}};
    fsc_push_due_c = {POS_W{1'b0}};
    fsc_push_due1_c = {POS_W{1'b0}};
    fsc_seen_run = 1'b0;
    fsc_seen_abs = fsc_bk_ref;
    for (k = 0; k < SYM; k = k + 1) begin
      {fsc_r_clean, fsc_r_sync, fsc_r_epoch, fsc_r_pos} = fsc_corr_res_tag[TAG_W*k+POS_W+:POS_W+4];
      fsc_r_abs = fsc_corr_res_tag[TAG_W*k+:POS_W];
      fsc_r_ref_dist = fsc_r_abs - fsc_bk_ref;
      fsc_r_due = fsc_r_abs + fsc_frame_len_r;
      fsc_r_due1 = fsc_r_abs + fsc_frame_len_r + 16'd1;
      fsc_is_check = 1'b0;
      if (fsc_corr_res_valid[k]) begin
        if (fsc_state == PKD_FSC_STATE_SEARCH) begin
          if (fsc_corr_res_accept[k] && fsc_r_clean && !fsc_acq_c) begin
            fsc_acq_c = 1'b1;
            fsc_acq_abs_c = fsc_r_abs;
            fsc_acq_due_c = fsc_r_due;
            fsc_acq_due1_c = fsc_r_due1;
          end
        end else if (fsc_due_run) begin
          // Take the first window at or past the due symbol, whatever its tag, because the
          // flywheel placed for a backup can start after that window was tagged
          if ((fsc_r_abs == fsc_due_abs) || (fsc_r_abs == fsc_due_abs1)) begin
            fsc_due_run = 1'b0;
            fsc_checked_run = 1'b1;
            fsc_is_check = !fsc_check_c;
          end
        end else if (fsc_r_sync && (fsc_r_epoch == fsc_epoch)) begin
          if (fsc_r_pos < fsc_uw_last_r) begin
            fsc_checked_run = 1'b0;
          end else if (!fsc_checked_run && !fsc_check_c) begin
            fsc_is_check = 1'b1;
            fsc_checked_run = 1'b1;
          end
        end
        if (fsc_is_check) begin
          fsc_check_c = 1'b1;
          fsc_hit_c = fsc_corr_res_accept[k] && fsc_r_clean;
          fsc_check_abs_c = fsc_r_abs;
          if (fsc_hit_c) begin
            fsc_seen_run = 1'b1;
            fsc_seen_abs = fsc_r_abs;
          end
        end else if (fsc_confirm && fsc_corr_res_accept[k] && fsc_r_clean) begin
          if ((fsc_r_ref_dist >= BACKUP_GAP) && !fsc_seen_run) begin
            fsc_push_c = 1'b1;
            fsc_push_early_c = !fsc_check_c;
            fsc_push_entry_c = {
              fsc_corr_res_q[VEC_W*k+:VEC_W], fsc_corr_res_i[VEC_W*k+:VEC_W], fsc_r_abs
            };
            fsc_push_due_c = fsc_r_due;
            fsc_push_due1_c = fsc_r_due1;
          end
          fsc_seen_run = 1'b1;
          fsc_seen_abs = fsc_r_abs;
        end
      end
    end
  end

  // Detect a fall of timing lock
  // Timing recovery marks no slip while it is unlocked, and a RESTART starts its new run at any
  // symbol offset, so the flywheel cannot follow the symbols across such a fall and lock is left.
  reg  fsc_str_lock_d;
  wire fsc_str_fall = fsc_str_lock_d && !fsc_str_lock_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_str_lock_d <= 1'b0;
    end else begin
      fsc_str_lock_d <= fsc_str_lock_r;
    end
  end

  // Reject a candidate whose pilot pairs fail the coherence test
  // Only a verdict on pairs of the current epoch counts, so a verdict still in flight at a switch
  // never judges the new candidate. It rejects as a failed check does, at once.
  wire fsc_pil_fail_c = fsc_confirm && fsc_pil_valid && !fsc_pil_pass && (fsc_pil_epoch == fsc_epoch);
  wire fsc_pass_c = fsc_check_c && fsc_hit_c && !fsc_pil_fail_c;
  wire fsc_reject_c = (fsc_check_c && !fsc_hit_c) || fsc_pil_fail_c;
  wire [POS_W-1:0] fsc_reject_abs = fsc_check_c ? fsc_check_abs_c : fsc_pil_abs;

  // Pick the backup that replaces a rejected candidate
  // The oldest entry goes first. A window accepted in the same clock as the check stands in for an
  // empty queue.
  wire fsc_bk_have = fsc_bk_v[0] || fsc_push_c;
  wire [ENTRY_W-1:0] fsc_bk_take = fsc_bk_v[0] ? fsc_bk_entry[ENTRY_W-1:0] : fsc_push_entry_c;
  wire [POS_W-1:0] fsc_bk_head_due = fsc_bk_entry[POS_W-1:0] + fsc_frame_len_r;
  wire [POS_W-1:0] fsc_bk_head_due1 = fsc_bk_entry[POS_W-1:0] + fsc_frame_len_r + 16'd1;
  wire [POS_W-1:0] fsc_bk_take_due = fsc_bk_v[0] ? fsc_bk_head_due : fsc_push_due_c;
  wire [POS_W-1:0] fsc_bk_take_due1 = fsc_bk_v[0] ? fsc_bk_head_due1 : fsc_push_due1_c;

  // Advance the lock state
  reg [1:0] fsc_state_c;
  reg fsc_evt_lock_c;
  reg fsc_evt_unlock_c;
  reg fsc_evt_unconf_c;
  reg fsc_swap_c;
  reg [3:0] fsc_conf_c;
  reg [3:0] fsc_miss_c;

  always @(*) begin
    fsc_state_c = fsc_state;
    fsc_evt_lock_c = 1'b0;
    fsc_evt_unlock_c = 1'b0;
    fsc_evt_unconf_c = 1'b0;
    fsc_swap_c = 1'b0;
    fsc_conf_c = fsc_conf_cnt;
    fsc_miss_c = fsc_miss_cnt;
    if (fsc_relock_r || fsc_idle_r || fsc_str_fall) begin
      fsc_state_c = PKD_FSC_STATE_SEARCH;
      fsc_evt_unlock_c = (fsc_state == PKD_FSC_STATE_LOCK);
    end else if (fsc_relayout && (fsc_state != PKD_FSC_STATE_LOCK)) begin
      fsc_state_c = PKD_FSC_STATE_SEARCH;
    end else begin
      case (fsc_state)
        PKD_FSC_STATE_SEARCH: begin
          if (fsc_acq_c && fsc_str_lock_r) begin
            fsc_conf_c = 4'd0;
            fsc_miss_c = 4'd0;
            if (fsc_confirm_n_r == 4'd0) begin
              fsc_state_c = PKD_FSC_STATE_LOCK;
              fsc_evt_lock_c = 1'b1;
            end else begin
              fsc_state_c = PKD_FSC_STATE_CONFIRM;
            end
          end
        end
        PKD_FSC_STATE_CONFIRM: begin
          if (fsc_pass_c) begin
            fsc_conf_c = fsc_conf_cnt + 4'd1;
            if (fsc_conf_c >= fsc_confirm_n_r) begin
              fsc_state_c = PKD_FSC_STATE_LOCK;
              fsc_evt_lock_c = 1'b1;
            end
          end else if (fsc_reject_c) begin
            fsc_evt_unconf_c = 1'b1;
            if (fsc_bk_have && fsc_str_lock_r) begin
              fsc_swap_c = 1'b1;
              fsc_conf_c = 4'd0;
            end else begin
              fsc_state_c = PKD_FSC_STATE_SEARCH;
            end
          end
        end
        default: begin
          if (fsc_check_c) begin
            if (fsc_hit_c) begin
              fsc_miss_c = 4'd0;
            end else begin
              fsc_miss_c = fsc_miss_cnt + 4'd1;
              if (fsc_miss_c >= fsc_miss_n_r) begin
                fsc_state_c = PKD_FSC_STATE_SEARCH;
                fsc_evt_unlock_c = 1'b1;
              end
            end
          end
        end
      endcase
    end
  end

  wire fsc_acquire = (fsc_state == PKD_FSC_STATE_SEARCH) && fsc_acq_c && !fsc_relock_r
      && !fsc_idle_r && !fsc_relayout && fsc_str_lock_r;
  wire fsc_rebase = fsc_acquire || fsc_swap_c;
  wire [POS_W-1:0] fsc_rebase_abs = fsc_swap_c ? fsc_bk_take[POS_W-1:0] : fsc_acq_abs_c;
  wire [POS_W-1:0] fsc_rebase_due = fsc_swap_c ? fsc_bk_take_due : fsc_acq_due_c;
  wire [POS_W-1:0] fsc_rebase_due1 = fsc_swap_c ? fsc_bk_take_due1 : fsc_acq_due1_c;
  assign fsc_unlock = (fsc_state == PKD_FSC_STATE_LOCK) && (fsc_state_c != PKD_FSC_STATE_LOCK);

  // Update the backup queue
  // The queue belongs to the candidate in confirm. A passed check empties it, and a rejected
  // candidate hands the rest to the backup that replaces it. Windows after the check of a clock
  // are kept for the candidate that follows it.
  reg [BACKUP_N-1:0] fsc_bk_v_c;
  reg [BACKUP_N*ENTRY_W-1:0] fsc_bk_entry_c;
  reg fsc_bk_append;
  reg fsc_bk_placed;

  always @(*) begin
    fsc_bk_v_c = fsc_bk_v;
    fsc_bk_entry_c = fsc_bk_entry;
    fsc_bk_append = fsc_push_c;
    fsc_bk_placed = 1'b0;
    if (fsc_check_c && fsc_hit_c && !fsc_pil_fail_c) begin
      fsc_bk_v_c = {BACKUP_N{1'b0}};
      fsc_bk_append = fsc_push_c && !fsc_push_early_c;
    end else if (fsc_swap_c) begin
      if (fsc_bk_v[0]) begin
        fsc_bk_v_c = {1'b0, fsc_bk_v[BACKUP_N-1:1]};
        fsc_bk_entry_c = {{ENTRY_W{1'b0}}, fsc_bk_entry[BACKUP_N*ENTRY_W-1:ENTRY_W]};
      end else begin
        fsc_bk_append = 1'b0;
      end
    end
    for (k = 0; k < BACKUP_N; k = k + 1) begin
      if (fsc_bk_append && !fsc_bk_placed && !fsc_bk_v_c[k]) begin
        fsc_bk_v_c[k] = 1'b1;
        fsc_bk_entry_c[ENTRY_W*k+:ENTRY_W] = fsc_push_entry_c;
        fsc_bk_placed = 1'b1;
      end
    end
    if (fsc_state_c != PKD_FSC_STATE_CONFIRM) begin
      fsc_bk_v_c = {BACKUP_N{1'b0}};
    end
  end

  // Open and end the tentative frame
  // The frame whose unique word can declare lock is taken from its start and keeps its mark until
  // that word is judged. A hit that declares lock carries it on as a frame started in lock, and
  // any other end gives it up, so that the sequencer abandons it.
  wire [4:0] fsc_conf_next = {1'b0, fsc_conf_cnt} + 5'd1;
  wire fsc_try_frame = (fsc_state == PKD_FSC_STATE_CONFIRM)
      && (fsc_conf_next >= {1'b0, fsc_confirm_n_r});
  assign fsc_try_start = fsc_try_frame && fsc_frame_start_s1 && !fsc_next_busy;
  wire fsc_try_on = fsc_try || fsc_try_start;
  wire fsc_try_keep = fsc_try_on && (fsc_state_c == PKD_FSC_STATE_CONFIRM) && !fsc_check_c
      && !fsc_pil_fail_c;
  assign fsc_try_fail = fsc_try_on && !fsc_try_keep && (fsc_state_c != PKD_FSC_STATE_LOCK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_state <= PKD_FSC_STATE_SEARCH;
      fsc_try <= 1'b0;
      fsc_conf_cnt <= 4'd0;
      fsc_miss_cnt <= 4'd0;
      fsc_checked <= 1'b1;
      fsc_due_v <= 1'b0;
      fsc_due_abs <= {POS_W{1'b0}};
      fsc_due_abs1 <= {POS_W{1'b0}};
      fsc_bk_v <= {BACKUP_N{1'b0}};
      fsc_bk_ref <= {POS_W{1'b0}};
      fsc_epoch <= 2'd0;
      fsc_acq_v <= 1'b0;
      fsc_acq_abs <= {POS_W{1'b0}};
      fsc_acq_ref <= {POS_W{1'b0}};
      fsc_swap_req <= 1'b0;
      fsc_coarse_pend <= 1'b0;
      fsc_coarse_sw <= 1'b0;
      fsc_coarse_abs <= {POS_W{1'b0}};
      fsc_uw_good <= 1'b0;
      fsc_evt_lock <= {PKD_EVT_W{1'b0}};
      fsc_evt_unlock <= {PKD_EVT_W{1'b0}};
      fsc_evt_unconfirmed <= {PKD_EVT_W{1'b0}};
    end else begin
      fsc_state <= fsc_state_c;
      fsc_try <= fsc_try_keep;
      fsc_conf_cnt <= fsc_conf_c;
      fsc_miss_cnt <= fsc_miss_c;
      fsc_checked <= fsc_rebase ? 1'b1 : fsc_checked_run;
      fsc_bk_v <= fsc_bk_v_c;
      fsc_bk_ref <= fsc_acquire ? fsc_acq_abs_c : fsc_seen_abs;
      if (fsc_rebase && (fsc_state_c == PKD_FSC_STATE_CONFIRM)) begin
        fsc_due_v <= 1'b1;
        fsc_due_abs <= fsc_rebase_due;
        fsc_due_abs1 <= fsc_rebase_due1;
      end else begin
        fsc_due_v <= fsc_due_run && (fsc_state_c == PKD_FSC_STATE_CONFIRM);
      end
      fsc_acq_v <= fsc_rebase;
      fsc_swap_req <= fsc_swap_c;
      if (fsc_acquire) begin
        fsc_uw_good <= 1'b1;
      end else if (fsc_check_c || fsc_pil_fail_c) begin
        fsc_uw_good <= fsc_hit_c && !fsc_pil_fail_c;
      end
      if (fsc_rebase) begin
        fsc_epoch <= fsc_epoch + 2'd1;
        fsc_acq_abs <= fsc_rebase_abs;
        fsc_acq_ref <= fsc_swap_c ? fsc_reject_abs : fsc_acq_abs_c;
        fsc_coarse_pend <= 1'b1;
        fsc_coarse_sw <= fsc_swap_c;
        fsc_coarse_abs <= fsc_rebase_abs;
      end else if (fsc_corr_ang_valid && (fsc_corr_ang_tag == fsc_coarse_abs)) begin
        fsc_coarse_pend <= 1'b0;
      end
      fsc_evt_lock <= {{(PKD_EVT_W - 1) {1'b0}}, fsc_evt_lock_c};
      fsc_evt_unlock <= {{(PKD_EVT_W - 1) {1'b0}}, fsc_evt_unlock_c};
      fsc_evt_unconfirmed <= {{(PKD_EVT_W - 1) {1'b0}}, fsc_evt_unconf_c};
    end
  end

  // The sums of a backup ride with its symbol number and are qualified by the valid bits
  always @(posedge clk) begin
    fsc_bk_entry <= fsc_bk_entry_c;
    if (fsc_swap_c) begin
      fsc_swap_x <= fsc_bk_take[POS_W+:VEC_W];
      fsc_swap_y <= fsc_bk_take[POS_W+VEC_W+:VEC_W];
    end
  end

  assign fsc_car_coarse_valid = fsc_coarse_pend && fsc_corr_ang_valid && (fsc_corr_ang_tag == fsc_coarse_abs);
  assign fsc_car_coarse_switch = fsc_coarse_sw;

  // Ask for the coarse angle of every new oldest backup
  // The backup measurement needs the frequency before the backup's next unique word arrives. The
  // switch sends the taken backup's sums in the clock after it, so a new head found in that clock
  // asks one clock later and the two requests never meet at the CORDIC.
  reg fsc_head_pend;
  wire fsc_head_new = fsc_bk_v_c[0]
      && !(fsc_bk_v[0] && (fsc_bk_entry[POS_W-1:0] == fsc_bk_entry_c[POS_W-1:0]));
  wire fsc_head_ask = fsc_bk_v_c[0] && (fsc_head_new || fsc_head_pend);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_head_pend <= 1'b0;
      fsc_head_req  <= 1'b0;
    end else begin
      fsc_head_pend <= fsc_head_ask && fsc_swap_c;
      fsc_head_req  <= fsc_head_ask && !fsc_swap_c;
    end
  end

  always @(posedge clk) begin
    if (fsc_head_ask && !fsc_swap_c) begin
      fsc_head_req_abs <= fsc_bk_entry_c[POS_W-1:0];
      fsc_head_req_x   <= fsc_bk_entry_c[POS_W+:VEC_W];
      fsc_head_req_y   <= fsc_bk_entry_c[POS_W+VEC_W+:VEC_W];
    end
  end

  assign fsc_head_v   = fsc_bk_v[0];
  assign fsc_head_abs = fsc_bk_entry[POS_W-1:0];

endmodule
