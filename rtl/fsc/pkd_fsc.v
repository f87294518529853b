// Frame sync and carrier recovery

module pkd_fsc (
    clk,
    rst_n,
    str_t2_cnt,
    str_t2_i,
    str_t2_q,
    str_t2_tag,
    str_t2_mid,
    str_t2_slip,
    str_lock,
    fsc_t2_cnt,
    fsc_t2_i,
    fsc_t2_q,
    fsc_t2_tag,
    fsc_t2_mid,
    fsc_t2_slip,
    fsc_t2_type,
    fsc_t2_pos,
    fsc_t2_desc,
    fsc_lock,
    fsc_desc_tab,
    reg_fsc_cfg,
    reg_fsc_ctl,
    reg_fsc_ctl_wr,
    fsc_stat,
    reg_dmap_cfg_p0,
    reg_dmap_cfg_p1,
    reg_frame_page,
    reg_cmt_frame,
    fsc_frame_safe,
    fsc_frame_start,
    fsc_frame_page,
    dmap_frame_done,
    dmap_frame_desc,
    seq_frame_untaken,
    seq_untaken_desc,
    fsc_frame_untaken,
    fsc_untaken_page,
    fsc_nvar,
    fsc_nvar_valid,
    fsc_evt_lock,
    fsc_evt_unlock,
    fsc_evt_cycle_slip,
    fsc_evt_unconfirmed,
    fsc_evt_frame_drop
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "pkd_fsc_regs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer SYM = (LANES + 1) / 2;
  localparam integer SYM_CNT_W = $clog2(SYM + 1);
  localparam integer CFG_WORDS = PKD_FSC_CFG_WORDS;
  localparam integer CTL_WORDS = PKD_FSC_CTL_WORDS;
  localparam integer STAT_WORDS = PKD_FSC_STAT_WORDS;
  localparam integer INFO_W = 8;
  localparam integer TAG_W = 36;
  localparam integer ROT_LAT = 11;
  localparam integer CUM_W = 4;
  localparam integer POS_W = PKD_POS_W;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] str_t2_cnt;
  input wire [LANES*16-1:0] str_t2_i;
  input wire [LANES*16-1:0] str_t2_q;
  input wire [LANES-1:0] str_t2_tag;
  input wire [LANES-1:0] str_t2_mid;
  input wire [2*LANES-1:0] str_t2_slip;
  input wire str_lock;
  output wire [CNT_W-1:0] fsc_t2_cnt;
  output wire [LANES*16-1:0] fsc_t2_i;
  output wire [LANES*16-1:0] fsc_t2_q;
  output wire [LANES-1:0] fsc_t2_tag;
  output wire [LANES-1:0] fsc_t2_mid;
  output wire [2*LANES-1:0] fsc_t2_slip;
  output wire [2*LANES-1:0] fsc_t2_type;
  output wire [16*LANES-1:0] fsc_t2_pos;
  output wire [4*LANES-1:0] fsc_t2_desc;
  output wire fsc_lock;
  output reg [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  input wire [32*CFG_WORDS-1:0] reg_fsc_cfg;
  input wire [32*CTL_WORDS-1:0] reg_fsc_ctl;
  input wire [CTL_WORDS-1:0] reg_fsc_ctl_wr;
  output wire [32*STAT_WORDS-1:0] fsc_stat;
  // Only the mode table word of each page is read here
  // verilator lint_off UNUSEDSIGNAL
  input wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p0;
  input wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p1;
  // verilator lint_on UNUSEDSIGNAL
  input wire reg_frame_page;
  input wire reg_cmt_frame;
  output wire fsc_frame_safe;
  output reg fsc_frame_start;
  output reg fsc_frame_page;
  input wire dmap_frame_done;
  input wire [PKD_DESC_IDX_W-1:0] dmap_frame_desc;
  input wire seq_frame_untaken;
  input wire [PKD_DESC_IDX_W-1:0] seq_untaken_desc;
  output reg fsc_frame_untaken;
  output reg fsc_untaken_page;
  output wire [15:0] fsc_nvar;
  output wire fsc_nvar_valid;
  output wire [PKD_EVT_W-1:0] fsc_evt_lock;
  output wire [PKD_EVT_W-1:0] fsc_evt_unlock;
  output reg [PKD_EVT_W-1:0] fsc_evt_cycle_slip;
  output wire [PKD_EVT_W-1:0] fsc_evt_unconfirmed;
  output reg [PKD_EVT_W-1:0] fsc_evt_frame_drop;

  integer l;
  integer k;
  genvar lane;

  // Register the configuration fields
  reg [127:0] fsc_uw_pat_r;
  reg [7:0] fsc_uw_len_r;
  reg [3:0] fsc_hdr_rep_r;
  reg [3:0] fsc_confirm_n_r;
  reg [3:0] fsc_miss_n_r;
  reg fsc_freq_en_r;
  reg fsc_fine_en_r;
  reg [1:0] fsc_fine_uw_r;
  reg [1:0] fsc_fine_pilot_r;
  reg [15:0] fsc_frame_len_r;
  reg [7:0] fsc_pilot_len_r;
  reg [15:0] fsc_pilot_spacing_r;
  reg [15:0] fsc_accept_frac_r;
  reg [3:0] fsc_corr_shift_r;
  reg [15:0] fsc_kp_r;
  reg [15:0] fsc_ki_r;
  reg [15:0] fsc_slip_thresh_r;
  reg [3:0] fsc_snr_avg_r;
  reg [3:0] fsc_fll_shift_r;
  reg [3:0] fsc_nvar_shift_r;

  always @(posedge clk) begin
    fsc_uw_pat_r <= {
      reg_fsc_cfg[PKD_FSC_UW_PAT3_LSB+:32],
      reg_fsc_cfg[PKD_FSC_UW_PAT2_LSB+:32],
      reg_fsc_cfg[PKD_FSC_UW_PAT1_LSB+:32],
      reg_fsc_cfg[PKD_FSC_UW_PAT0_LSB+:32]
    };
    fsc_uw_len_r <= reg_fsc_cfg[PKD_FSC_UW_LEN_LSB+:PKD_FSC_UW_LEN_W];
    fsc_hdr_rep_r <= reg_fsc_cfg[PKD_FSC_HDR_REP_LSB+:PKD_FSC_HDR_REP_W];
    fsc_confirm_n_r <= reg_fsc_cfg[PKD_FSC_CONFIRM_N_LSB+:PKD_FSC_CONFIRM_N_W];
    fsc_miss_n_r <= reg_fsc_cfg[PKD_FSC_MISS_N_LSB+:PKD_FSC_MISS_N_W];
    fsc_freq_en_r <= reg_fsc_cfg[PKD_FSC_FREQ_EN_LSB];
    fsc_fine_en_r <= reg_fsc_cfg[PKD_FSC_FINE_EN_LSB];
    fsc_fine_uw_r <= reg_fsc_cfg[PKD_FSC_FINE_UW_LSB+:PKD_FSC_FINE_UW_W];
    fsc_fine_pilot_r <= reg_fsc_cfg[PKD_FSC_FINE_PILOT_LSB+:PKD_FSC_FINE_PILOT_W];
    fsc_frame_len_r <= reg_fsc_cfg[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W];
    fsc_pilot_len_r <= reg_fsc_cfg[PKD_FSC_PILOT_LEN_LSB+:PKD_FSC_PILOT_LEN_W];
    fsc_pilot_spacing_r <= reg_fsc_cfg[PKD_FSC_PILOT_SPACING_LSB+:PKD_FSC_PILOT_SPACING_W];
    fsc_accept_frac_r <= reg_fsc_cfg[PKD_FSC_ACCEPT_FRAC_LSB+:PKD_FSC_ACCEPT_FRAC_W];
    fsc_corr_shift_r <= reg_fsc_cfg[PKD_FSC_CORR_SHIFT_LSB+:PKD_FSC_CORR_SHIFT_W];
    fsc_kp_r <= reg_fsc_cfg[PKD_FSC_CAR_KP_LSB+:PKD_FSC_CAR_KP_W];
    fsc_ki_r <= reg_fsc_cfg[PKD_FSC_CAR_KI_LSB+:PKD_FSC_CAR_KI_W];
    fsc_slip_thresh_r <= reg_fsc_cfg[PKD_FSC_SLIP_THRESH_LSB+:PKD_FSC_SLIP_THRESH_W];
    fsc_snr_avg_r <= reg_fsc_cfg[PKD_FSC_SNR_AVG_LSB+:PKD_FSC_SNR_AVG_W];
    fsc_fll_shift_r <= reg_fsc_cfg[PKD_FSC_FLL_SHIFT_LSB+:PKD_FSC_FLL_SHIFT_W];
    fsc_nvar_shift_r <= reg_fsc_cfg[PKD_FSC_NVAR_SHIFT_LSB+:PKD_FSC_NVAR_SHIFT_W];
  end

  // Derive the frame layout boundaries
  reg [15:0] fsc_hdr_end_r;
  reg [15:0] fsc_hb1_r;
  reg [15:0] fsc_hb2_r;
  reg [15:0] fsc_hb3_r;
  reg [15:0] fsc_period_r;
  reg [15:0] fsc_first_pilot_r;
  reg [15:0] fsc_uw_last_r;
  reg [15:0] fsc_hdr_last_r;
  reg [15:0] fsc_frame_last_r;
  reg [ 2:0] fsc_log2h_r;
  reg [15:0] fsc_half_r;
  reg [ 7:0] fsc_hdr_lag_r;
  reg [16:0] fsc_period_w_r;

  always @(posedge clk) begin
    fsc_hb1_r <= {8'd0, fsc_uw_len_r} + {12'd0, fsc_hdr_rep_r};
    fsc_hb2_r <= {8'd0, fsc_uw_len_r} + {11'd0, fsc_hdr_rep_r, 1'b0};
    fsc_hb3_r <= {8'd0, fsc_uw_len_r} + {11'd0, fsc_hdr_rep_r, 1'b0} + {12'd0, fsc_hdr_rep_r};
    fsc_hdr_end_r <= {8'd0, fsc_uw_len_r} + {10'd0, fsc_hdr_rep_r, 2'b00};
    fsc_period_r <= fsc_pilot_spacing_r + {8'd0, fsc_pilot_len_r};
    fsc_first_pilot_r <= fsc_hdr_end_r + fsc_pilot_spacing_r;
    fsc_uw_last_r <= {8'd0, fsc_uw_len_r} - 16'd1;
    fsc_hdr_last_r <= fsc_hdr_end_r - 16'd1;
    fsc_frame_last_r <= fsc_frame_len_r - 16'd1;
    if (fsc_uw_len_r >= 8'd128) begin
      fsc_log2h_r <= 3'd6;
    end else if (fsc_uw_len_r >= 8'd64) begin
      fsc_log2h_r <= 3'd5;
    end else begin
      fsc_log2h_r <= 3'd4;
    end
    fsc_half_r <= 16'd1 << fsc_log2h_r;
    fsc_hdr_lag_r <= {1'b0, fsc_uw_len_r[7:1]} + {3'd0, fsc_hdr_rep_r, 1'b0};
    fsc_period_w_r <= {1'b0, fsc_pilot_spacing_r} + {9'd0, fsc_pilot_len_r};
  end

  // Register the control strobes and the timing lock
  reg fsc_relock_r;
  reg fsc_car_hold_r;
  reg fsc_str_lock_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_relock_r   <= 1'b0;
      fsc_car_hold_r <= 1'b0;
      fsc_str_lock_r <= 1'b0;
    end else begin
      fsc_str_lock_r <= str_lock;
      fsc_relock_r   <= reg_fsc_ctl_wr[0] && reg_fsc_ctl[PKD_FSC_RELOCK_LSB];
      fsc_car_hold_r <= reg_fsc_ctl[PKD_FSC_CAR_HOLD_LSB];
    end
  end

  // Register the T/2 input
  reg [CNT_W-1:0] fsc_cnt_s0;
  reg [LANES*16-1:0] fsc_i_s0;
  reg [LANES*16-1:0] fsc_q_s0;
  reg [LANES-1:0] fsc_tag_s0;
  reg [LANES-1:0] fsc_mid_s0;
  reg [2*LANES-1:0] fsc_slip_s0;

  always @(posedge clk) begin
    fsc_i_s0 <= str_t2_i;
    fsc_q_s0 <= str_t2_q;
    fsc_tag_s0 <= str_t2_tag;
    fsc_mid_s0 <= str_t2_mid;
    fsc_slip_s0 <= str_t2_slip;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_cnt_s0 <= {CNT_W{1'b0}};
    end else begin
      fsc_cnt_s0 <= str_t2_cnt;
    end
  end

  // Frame sync state
  wire [1:0] fsc_state;
  reg [POS_W-1:0] fsc_pos_reg;
  reg [POS_W-1:0] fsc_abs_reg;
  reg [15:0] fsc_frame_num;
  reg [POS_W-1:0] fsc_pst;
  reg [POS_W-1:0] fsc_pen;
  reg [POS_W-1:0] fsc_pen_last;
  reg [POS_W-1:0] fsc_last_pos;
  reg [3:0] fsc_last_desc;
  reg [1:0] fsc_last_type;
  reg [INFO_W-1:0] fsc_last_info;
  reg fsc_last_drop;
  reg fsc_drop_cur;
  reg fsc_drop_prev;
  reg [PKD_DESC_N-1:0] fsc_desc_busy;
  wire [1:0] fsc_epoch;
  wire fsc_acq_v;
  wire [POS_W-1:0] fsc_acq_abs;
  reg [31:0] fsc_phase_reg;
  reg fsc_step_par;
  reg [10*32-1:0] fsc_mult_r;

  wire [31:0] fsc_car_omega;
  wire [31:0] fsc_car_dtheta;
  wire fsc_car_dtheta_valid;

  // Count the symbol steps of each item
  reg [LANES*CUM_W-1:0] fsc_cum;
  reg [CUM_W-1:0] fsc_cum_total;
  reg [LANES-1:0] fsc_on;
  reg [1:0] fsc_inc;

  always @(*) begin
    fsc_cum_total = {CUM_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_on[l] = (l < fsc_cnt_s0) && !fsc_mid_s0[l];
      if (!fsc_on[l]) begin
        fsc_inc = 2'd0;
      end else if (fsc_slip_s0[2*l+:2] == PKD_SLIP_SKIP) begin
        fsc_inc = 2'd2;
      end else if (fsc_slip_s0[2*l+:2] == PKD_SLIP_INSERT) begin
        fsc_inc = 2'd0;
      end else begin
        fsc_inc = 2'd1;
      end
      fsc_cum_total = fsc_cum_total + {{(CUM_W - 2) {1'b0}}, fsc_inc};
      fsc_cum[CUM_W*l+:CUM_W] = fsc_cum_total;
    end
  end

  // Candidate positions pos_reg + k - 1 with frame wrap
  localparam integer CAND = 2 * LANES + 2;
  reg [CAND*POS_W-1:0] fsc_cand;
  reg [CAND*2-1:0] fsc_cand_dframe;
  reg signed [POS_W+1:0] fsc_raw;

  always @(*) begin
    for (k = 0; k < CAND; k = k + 1) begin
      fsc_raw = {2'b00, fsc_pos_reg} + k[POS_W+1:0] - {{(POS_W + 1) {1'b0}}, 1'b1};
      if (fsc_raw < 0) begin
        fsc_raw = fsc_raw + $signed({2'b00, fsc_frame_len_r});
        fsc_cand_dframe[2*k+:2] = 2'b11;
      end else if (fsc_raw >= $signed({2'b00, fsc_frame_len_r})) begin
        fsc_raw = fsc_raw - $signed({2'b00, fsc_frame_len_r});
        fsc_cand_dframe[2*k+:2] = 2'b01;
      end else begin
        fsc_cand_dframe[2*k+:2] = 2'b00;
      end
      fsc_cand[POS_W*k+:POS_W] = fsc_raw[POS_W-1:0];
    end
  end

  // Position, type and block flags of every item
  reg [LANES*POS_W-1:0] fsc_pos_c;
  reg [LANES*4-1:0] fsc_desc_c;
  reg [2*LANES-1:0] fsc_type_c;
  reg [LANES*INFO_W-1:0] fsc_info_c;
  reg [LANES*4-1:0] fsc_half_c;
  reg [LANES-1:0] fsc_drop_c;
  reg fsc_run_drop;
  reg [POS_W-1:0] fsc_run_pos;
  reg [3:0] fsc_run_desc;
  reg [1:0] fsc_run_type;
  reg [INFO_W-1:0] fsc_run_info;
  reg [3:0] fsc_run_half;
  reg [POS_W-1:0] fsc_p;
  reg [1:0] fsc_ty;
  reg [1:0] fsc_df;
  reg fsc_last;
  reg [1:0] fsc_hbit;
  wire fsc_sync = (fsc_state != PKD_FSC_STATE_SEARCH);
  wire fsc_pilot_en = (fsc_pilot_len_r != 8'd0);
  wire [3:0] fsc_next_desc = fsc_frame_num[3:0] + 4'd1;
  wire fsc_drop_next = (fsc_state == PKD_FSC_STATE_LOCK) && fsc_desc_busy[fsc_next_desc];

  always @(*) begin
    fsc_run_pos = fsc_last_pos;
    fsc_run_desc = fsc_last_desc;
    fsc_run_type = fsc_last_type;
    fsc_run_info = fsc_last_info;
    fsc_run_drop = fsc_last_drop;
    fsc_run_half = 4'd0;
    fsc_p = {POS_W{1'b0}};
    fsc_df = 2'b00;
    fsc_ty = PKD_TYPE_DATA;
    fsc_last = 1'b0;
    fsc_hbit = 2'd0;
    for (l = 0; l < LANES; l = l + 1) begin
      if (fsc_on[l]) begin
        fsc_p  = fsc_cand[POS_W*fsc_cum[CUM_W*l+:CUM_W]+:POS_W];
        fsc_df = fsc_cand_dframe[2*fsc_cum[CUM_W*l+:CUM_W]+:2];
        if (fsc_p < {8'd0, fsc_uw_len_r}) begin
          fsc_ty   = PKD_TYPE_UW;
          fsc_last = (fsc_p == fsc_uw_last_r);
        end else if (fsc_p < fsc_hdr_end_r) begin
          fsc_ty   = PKD_TYPE_HDR;
          fsc_last = (fsc_p == fsc_hdr_last_r);
        end else if (fsc_pilot_en && (fsc_p >= fsc_pst) && (fsc_p < fsc_pen)) begin
          fsc_ty   = PKD_TYPE_PILOT;
          fsc_last = (fsc_p == fsc_pen_last) || (fsc_p == fsc_frame_last_r);
        end else begin
          fsc_ty   = PKD_TYPE_DATA;
          fsc_last = 1'b0;
        end
        fsc_hbit = {1'b0, fsc_p >= fsc_hb1_r} + {1'b0, fsc_p >= fsc_hb2_r} + {1'b0, fsc_p >= fsc_hb3_r};
        fsc_run_pos = fsc_p;
        fsc_run_desc = fsc_frame_num[3:0] + {{2{fsc_df[1]}}, fsc_df};
        if (fsc_df == 2'b01) begin
          fsc_run_drop = fsc_drop_next;
        end else if (fsc_df == 2'b11) begin
          fsc_run_drop = fsc_drop_prev;
        end else begin
          fsc_run_drop = fsc_drop_cur;
        end
        fsc_run_type = fsc_ty;
        fsc_run_info = {
          fsc_step_par,
          fsc_hbit,
          fsc_uw_pat_r[fsc_p[6:0]],
          (fsc_p >= fsc_half_r) && (fsc_p < {fsc_half_r[14:0], 1'b0}),
          (fsc_p < fsc_half_r),
          fsc_last,
          fsc_sync
        };
        fsc_run_half = {fsc_cum[CUM_W*l+:CUM_W-1], 1'b0};
      end
      fsc_pos_c[POS_W*l+:POS_W] = fsc_run_pos;
      fsc_desc_c[4*l+:4] = fsc_run_desc;
      fsc_drop_c[l] = fsc_run_drop;
      fsc_type_c[2*l+:2] = fsc_run_type;
      fsc_info_c[INFO_W*l+:INFO_W] = fsc_run_info;
      fsc_half_c[4*l+:4] = fsc_on[l] ? fsc_run_half : fsc_run_half + 4'd1;
    end
  end

  // Pack the on-time symbols for the correlator
  reg [7:0] fsc_clean_cnt;
  reg [7:0] fsc_clean_run;
  reg [SYM_CNT_W-1:0] fsc_sym_cnt;
  reg [SYM*16-1:0] fsc_sym_i;
  reg [SYM*16-1:0] fsc_sym_q;
  reg [SYM-1:0] fsc_sym_erase;
  reg [SYM*TAG_W-1:0] fsc_sym_tag;
  reg [POS_W-1:0] fsc_sym_abs;

  always @(*) begin
    fsc_sym_cnt = {SYM_CNT_W{1'b0}};
    fsc_sym_i = {SYM * 16{1'b0}};
    fsc_sym_q = {SYM * 16{1'b0}};
    fsc_sym_erase = {SYM{1'b0}};
    fsc_sym_tag = {SYM * TAG_W{1'b0}};
    fsc_clean_run = fsc_clean_cnt;
    for (l = 0; l < LANES; l = l + 1) begin
      if (fsc_on[l]) begin
        if (fsc_tag_s0[l]) begin
          fsc_clean_run = 8'd0;
        end else if (fsc_clean_run != 8'hFF) begin
          fsc_clean_run = fsc_clean_run + 8'd1;
        end
      end
      fsc_sym_abs = fsc_abs_reg + {{(POS_W - CUM_W) {1'b0}}, fsc_cum[CUM_W*l+:CUM_W]} - 16'd1;
      if (fsc_on[l]) begin
        for (k = 0; k < SYM; k = k + 1) begin
          if (fsc_sym_cnt == k[SYM_CNT_W-1:0]) begin
            fsc_sym_i[16*k+:16] = fsc_i_s0[16*l+:16];
            fsc_sym_q[16*k+:16] = fsc_q_s0[16*l+:16];
            fsc_sym_erase[k] = fsc_tag_s0[l];
            fsc_sym_tag[TAG_W*k+:TAG_W] = {
              fsc_clean_run >= fsc_uw_len_r,
              fsc_sync,
              fsc_epoch,
              fsc_pos_c[POS_W*l+:POS_W],
              fsc_sym_abs
            };
          end
        end
        fsc_sym_cnt = fsc_sym_cnt + 1'b1;
      end
    end
  end

  wire [SYM-1:0] fsc_corr_res_valid;
  wire [SYM-1:0] fsc_corr_res_accept;
  wire [SYM*TAG_W-1:0] fsc_corr_res_tag;
  wire fsc_corr_ang_valid;
  wire [15:0] fsc_corr_ang;
  wire [POS_W-1:0] fsc_corr_ang_tag;

  pkd_fsc_corr #(
      .SYM(SYM),
      .TAG_W(TAG_W),
      .ANG_TAG_W(POS_W)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_corr_cnt(fsc_sym_cnt),
      .fsc_corr_i(fsc_sym_i),
      .fsc_corr_q(fsc_sym_q),
      .fsc_corr_erase(fsc_sym_erase),
      .fsc_corr_tag(fsc_sym_tag),
      .fsc_corr_shift(fsc_corr_shift_r),
      .fsc_corr_uw_pat(fsc_uw_pat_r),
      .fsc_corr_uw_len(fsc_uw_len_r),
      .fsc_corr_frac(fsc_accept_frac_r),
      .fsc_corr_res_valid(fsc_corr_res_valid),
      .fsc_corr_res_accept(fsc_corr_res_accept),
      .fsc_corr_res_tag(fsc_corr_res_tag),
      .fsc_corr_ang_valid(fsc_corr_ang_valid),
      .fsc_corr_ang(fsc_corr_ang),
      .fsc_corr_ang_tag(fsc_corr_ang_tag)
  );

  // Restart the search only for a commit that changes the frame layout, because a candidate
  // found under the old layout means nothing under the new one
  wire fsc_relayout = reg_cmt_frame && ({
    reg_fsc_cfg[PKD_FSC_UW_PAT0_LSB+:4*PKD_FSC_UW_PAT_W],
    reg_fsc_cfg[PKD_FSC_UW_LEN_LSB+:PKD_FSC_UW_LEN_W],
    reg_fsc_cfg[PKD_FSC_HDR_REP_LSB+:PKD_FSC_HDR_REP_W],
    reg_fsc_cfg[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W],
    reg_fsc_cfg[PKD_FSC_PILOT_LEN_LSB+:PKD_FSC_PILOT_LEN_W],
    reg_fsc_cfg[PKD_FSC_PILOT_SPACING_LSB+:PKD_FSC_PILOT_SPACING_W]
  } != {
    fsc_uw_pat_r, fsc_uw_len_r, fsc_hdr_rep_r, fsc_frame_len_r, fsc_pilot_len_r, fsc_pilot_spacing_r
  });

  // Frame sync decisions
  wire fsc_uw_good;
  wire fsc_unlock;
  wire fsc_car_coarse_valid;

  pkd_fsc_sync #(
      .SYM  (SYM),
      .TAG_W(TAG_W)
  ) u_sync (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fsc_corr_res_valid  (fsc_corr_res_valid),
      .fsc_corr_res_accept (fsc_corr_res_accept),
      .fsc_corr_res_tag    (fsc_corr_res_tag),
      .fsc_corr_ang_valid  (fsc_corr_ang_valid),
      .fsc_corr_ang_tag    (fsc_corr_ang_tag),
      .fsc_uw_last_r       (fsc_uw_last_r),
      .fsc_confirm_n_r     (fsc_confirm_n_r),
      .fsc_miss_n_r        (fsc_miss_n_r),
      .fsc_relock_r        (fsc_relock_r),
      .fsc_relayout        (fsc_relayout),
      .fsc_str_lock_r      (fsc_str_lock_r),
      .fsc_state           (fsc_state),
      .fsc_epoch           (fsc_epoch),
      .fsc_acq_v           (fsc_acq_v),
      .fsc_acq_abs         (fsc_acq_abs),
      .fsc_uw_good         (fsc_uw_good),
      .fsc_unlock          (fsc_unlock),
      .fsc_car_coarse_valid(fsc_car_coarse_valid),
      .fsc_evt_lock        (fsc_evt_lock),
      .fsc_evt_unlock      (fsc_evt_unlock),
      .fsc_evt_unconfirmed (fsc_evt_unconfirmed)
  );

  // Count clean symbols since the last erasure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_clean_cnt <= 8'd0;
    end else begin
      fsc_clean_cnt <= fsc_clean_run;
    end
  end

  // Advance the flywheel
  wire [POS_W-1:0] fsc_abs_next = fsc_abs_reg + {{(POS_W - CUM_W) {1'b0}}, fsc_cum_total};
  wire [CUM_W:0] fsc_cum_next = {1'b0, fsc_cum_total} + 1'b1;
  wire [POS_W-1:0] fsc_pos_step = fsc_cand[POS_W*fsc_cum_next+:POS_W];
  wire fsc_wrap = fsc_cand_dframe[2*fsc_cum_next];
  wire [CNT_W-1:0] fsc_cnt_m1 = fsc_cnt_s0 - 1'b1;
  wire [POS_W-1:0] fsc_pos_next = fsc_acq_v
      ? (fsc_abs_next - fsc_acq_abs + {8'd0, fsc_uw_len_r} - 16'd1) : fsc_pos_step;
  wire fsc_frame_start_s1 = fsc_wrap && !fsc_acq_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_pos_reg <= {POS_W{1'b0}};
      fsc_abs_reg <= {POS_W{1'b0}};
      fsc_frame_num <= 16'd0;
      fsc_pst <= {POS_W{1'b0}};
      fsc_pen <= {POS_W{1'b0}};
      fsc_pen_last <= {POS_W{1'b0}};
      fsc_last_pos <= {POS_W{1'b0}};
      fsc_last_desc <= 4'd0;
      fsc_last_type <= PKD_TYPE_UW;
      fsc_last_info <= {INFO_W{1'b0}};
      fsc_last_drop <= 1'b0;
      fsc_drop_cur <= 1'b0;
      fsc_drop_prev <= 1'b0;
    end else begin
      fsc_pos_reg <= fsc_pos_next;
      fsc_abs_reg <= fsc_abs_next;
      if (fsc_acq_v || fsc_wrap) begin
        fsc_frame_num <= fsc_frame_num + 16'd1;
      end
      if (fsc_acq_v) begin
        fsc_drop_cur  <= 1'b0;
        fsc_drop_prev <= 1'b0;
      end else if (fsc_wrap) begin
        fsc_drop_cur  <= fsc_drop_next;
        fsc_drop_prev <= fsc_drop_cur;
      end
      if (fsc_acq_v || fsc_wrap || (fsc_pos_next < fsc_hdr_end_r)) begin
        fsc_pst <= fsc_first_pilot_r;
        fsc_pen <= fsc_first_pilot_r + {8'd0, fsc_pilot_len_r};
        fsc_pen_last <= fsc_first_pilot_r + {8'd0, fsc_pilot_len_r} - 16'd1;
      end else if (fsc_pos_next >= fsc_pen) begin
        fsc_pst <= fsc_pen + fsc_pilot_spacing_r;
        fsc_pen <= fsc_pen + fsc_period_r;
        fsc_pen_last <= fsc_pen_last + fsc_period_r;
      end
      if (fsc_cnt_s0 != {CNT_W{1'b0}}) begin
        fsc_last_pos  <= fsc_pos_c[POS_W*fsc_cnt_m1+:POS_W];
        fsc_last_desc <= fsc_desc_c[4*fsc_cnt_m1+:4];
        fsc_last_type <= fsc_type_c[2*fsc_cnt_m1+:2];
        fsc_last_info <= fsc_info_c[INFO_W*fsc_cnt_m1+:INFO_W];
        fsc_last_drop <= fsc_drop_c[1*fsc_cnt_m1+:1];
      end
    end
  end

  // Advance the carrier phase, in half-symbol multiples of the frequency
  always @(posedge clk) begin
    for (k = 0; k < 10; k = k + 1) begin
      fsc_mult_r[32*k+:32] <= {fsc_car_omega[31], fsc_car_omega[31:1]} * k;
    end
  end

  // Hold phase steps back while a unique word and header pass, so that their sums see one
  // phase. Every step waits one clock in the pending register, which keeps the phase update to
  // two adds.
  wire fsc_defer = fsc_sync && ((fsc_pos_next < fsc_hdr_end_r)
      || ({1'b0, fsc_pos_next} + 17'd4 >= {1'b0, fsc_frame_len_r}));
  reg [31:0] fsc_step_pend;
  reg fsc_step_have;
  wire fsc_step_apply = !fsc_defer && fsc_step_have;
  wire [31:0] fsc_step_in = fsc_car_dtheta_valid ? fsc_car_dtheta : 32'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_phase_reg <= 32'd0;
      fsc_step_par  <= 1'b0;
      fsc_step_pend <= 32'd0;
      fsc_step_have <= 1'b0;
    end else begin
      fsc_step_par <= fsc_step_par ^ fsc_step_apply;
      fsc_phase_reg <= fsc_phase_reg + fsc_mult_r[32*{fsc_cum_total[3:0], 1'b0}+:32]
          + (fsc_step_apply ? fsc_step_pend : 32'd0);
      fsc_step_pend <= (fsc_step_apply ? 32'd0 : fsc_step_pend) + fsc_step_in;
      fsc_step_have <= (fsc_step_have && !fsc_step_apply) || fsc_car_dtheta_valid;
    end
  end

  // Carry out of the low half of the phase sum
  function fsc_carry;
    input [15:0] a;
    input [15:0] b;
    begin
      fsc_carry = (a > ~b);
    end
  endfunction

  // Register the tagged items
  reg [CNT_W-1:0] fsc_cnt_s1;
  reg [LANES*16-1:0] fsc_i_s1;
  reg [LANES*16-1:0] fsc_q_s1;
  reg [LANES*16-1:0] fsc_phase_s1;
  reg [LANES-1:0] fsc_tag_s1;
  reg [LANES-1:0] fsc_mid_s1;
  reg [2*LANES-1:0] fsc_slip_s1;
  reg [2*LANES-1:0] fsc_type_s1;
  reg [LANES*POS_W-1:0] fsc_pos_s1;
  reg [4*LANES-1:0] fsc_desc_s1;
  reg [LANES*INFO_W-1:0] fsc_info_s1;
  reg fsc_lock_s1;
  reg [15:0] fsc_fnum_s1;
  reg [LANES*16-1:0] fsc_item_phase;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_item_phase[16*l+:16] = fsc_phase_reg[31:16] + fsc_mult_r[32*fsc_half_c[4*l+:4]+16+:16]
          + {15'd0, fsc_carry(fsc_phase_reg[15:0], fsc_mult_r[32*fsc_half_c[4*l+:4]+:16])};
    end
  end

  always @(posedge clk) begin
    fsc_phase_s1 <= fsc_item_phase;
    fsc_i_s1 <= fsc_i_s0;
    fsc_q_s1 <= fsc_q_s0;
    fsc_tag_s1 <= fsc_tag_s0;
    fsc_mid_s1 <= fsc_mid_s0;
    for (k = 0; k < LANES; k = k + 1) begin
      fsc_slip_s1[2*k+:2] <= (fsc_drop_c[k] && (k < fsc_cnt_s0) && (fsc_state == PKD_FSC_STATE_LOCK))
          ? PKD_SLIP_DROP
          : fsc_slip_s0[2*k+:2];
    end
    fsc_type_s1 <= fsc_type_c;
    fsc_pos_s1  <= fsc_pos_c;
    fsc_desc_s1 <= fsc_desc_c;
    fsc_info_s1 <= fsc_info_c;
    fsc_fnum_s1 <= fsc_frame_num;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_cnt_s1  <= {CNT_W{1'b0}};
      fsc_lock_s1 <= 1'b0;
    end else begin
      fsc_cnt_s1  <= fsc_cnt_s0;
      fsc_lock_s1 <= (fsc_state == PKD_FSC_STATE_LOCK);
    end
  end

  // Derotate every T/2 sample
  wire [LANES*16-1:0] fsc_rot_i;
  wire [LANES*16-1:0] fsc_rot_q;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rot
      pkd_fsc_rot u_rot (
          .clk(clk),
          .fsc_rot_i(fsc_i_s1[16*lane+:16]),
          .fsc_rot_q(fsc_q_s1[16*lane+:16]),
          .fsc_rot_phase(fsc_phase_s1[16*lane+:16]),
          .fsc_rot_out_i(fsc_rot_i[16*lane+:16]),
          .fsc_rot_out_q(fsc_rot_q[16*lane+:16])
      );
    end
  endgenerate

  // Delay the item tags beside the rotators
  localparam integer SIDE_W = LANES * (1 + 1 + 2 + 2 + POS_W + 4 + INFO_W) + 16;
  reg [ SIDE_W-1:0] fsc_side_pipe [0:ROT_LAT-1];
  reg [  CNT_W-1:0] fsc_cnt_pipe  [0:ROT_LAT-1];
  reg [ROT_LAT-1:0] fsc_lock_pipe;

  always @(posedge clk) begin
    fsc_side_pipe[0] <= {
      fsc_fnum_s1,
      fsc_info_s1,
      fsc_desc_s1,
      fsc_pos_s1,
      fsc_type_s1,
      fsc_slip_s1,
      fsc_mid_s1,
      fsc_tag_s1
    };
    for (k = 1; k < ROT_LAT; k = k + 1) begin
      fsc_side_pipe[k] <= fsc_side_pipe[k-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < ROT_LAT; k = k + 1) begin
        fsc_cnt_pipe[k] <= {CNT_W{1'b0}};
      end
      fsc_lock_pipe <= {ROT_LAT{1'b0}};
    end else begin
      fsc_cnt_pipe[0] <= fsc_cnt_s1;
      for (k = 1; k < ROT_LAT; k = k + 1) begin
        fsc_cnt_pipe[k] <= fsc_cnt_pipe[k-1];
      end
      fsc_lock_pipe <= {fsc_lock_pipe[ROT_LAT-2:0], fsc_lock_s1};
    end
  end

  // Unpack the items at the carrier tap
  wire [CNT_W-1:0] fsc_cnt_t = fsc_cnt_pipe[ROT_LAT-1];
  wire fsc_lock_t = fsc_lock_pipe[ROT_LAT-1];
  wire [LANES-1:0] fsc_tag_t;
  wire [LANES-1:0] fsc_mid_t;
  wire [2*LANES-1:0] fsc_slip_t;
  wire [2*LANES-1:0] fsc_type_t;
  wire [LANES*POS_W-1:0] fsc_pos_t;
  wire [4*LANES-1:0] fsc_desc_t;
  wire [LANES*INFO_W-1:0] fsc_info_t;
  wire [15:0] fsc_fnum_t;

  assign {fsc_fnum_t, fsc_info_t, fsc_desc_t, fsc_pos_t, fsc_type_t, fsc_slip_t, fsc_mid_t, fsc_tag_t}
      = fsc_side_pipe[ROT_LAT-1];

  // Carrier loop, header vote and pilot SNR
  wire fsc_car_hdr_valid;
  wire [3:0] fsc_car_hdr_mode;
  wire fsc_car_hdr_erased;
  wire [15:0] fsc_car_phase_err;
  wire fsc_car_evt_slip;
  wire fsc_car_fine_active;

  pkd_fsc_car #(
      .LANES(LANES)
  ) u_car (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_car_cnt(fsc_cnt_t),
      .fsc_car_i(fsc_rot_i),
      .fsc_car_q(fsc_rot_q),
      .fsc_car_tag(fsc_tag_t),
      .fsc_car_mid(fsc_mid_t),
      .fsc_car_type(fsc_type_t),
      .fsc_car_info(fsc_info_t),
      .fsc_car_lock(fsc_lock_t),
      .fsc_car_uw_good(fsc_uw_good),
      .fsc_car_kp(fsc_kp_r),
      .fsc_car_ki(fsc_ki_r),
      .fsc_car_fll_shift(fsc_fll_shift_r),
      .fsc_car_fll_log2h(fsc_log2h_r),
      .fsc_car_slip_thresh(fsc_slip_thresh_r),
      .fsc_car_hold(fsc_car_hold_r),
      .fsc_car_freq_en(fsc_freq_en_r),
      .fsc_car_coarse_valid(fsc_car_coarse_valid),
      .fsc_car_coarse(fsc_corr_ang),
      .fsc_car_pilot_len(fsc_pilot_len_r),
      .fsc_car_fine_en(fsc_fine_en_r),
      .fsc_car_fine_uw_log2(fsc_fine_uw_r),
      .fsc_car_fine_pilot_log2(fsc_fine_pilot_r),
      .fsc_car_hdr_lag(fsc_hdr_lag_r),
      .fsc_car_period(fsc_period_w_r),
      .fsc_car_fine_active(fsc_car_fine_active),
      .fsc_car_omega(fsc_car_omega),
      .fsc_car_dtheta(fsc_car_dtheta),
      .fsc_car_dtheta_valid(fsc_car_dtheta_valid),
      .fsc_car_hdr_valid(fsc_car_hdr_valid),
      .fsc_car_hdr_mode(fsc_car_hdr_mode),
      .fsc_car_hdr_erased(fsc_car_hdr_erased),
      .fsc_car_phase_err(fsc_car_phase_err),
      .fsc_car_evt_slip(fsc_car_evt_slip)
  );

  // Pilot signal and noise power
  wire [LANES-1:0] fsc_sync_t;
  wire [15:0] fsc_sig_pow;
  wire [15:0] fsc_noise_pow;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sync_t
      assign fsc_sync_t[lane] = fsc_info_t[INFO_W*lane];
    end
  endgenerate

  pkd_fsc_snr #(
      .LANES(LANES)
  ) u_snr (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsc_snr_cnt       (fsc_cnt_t),
      .fsc_snr_i         (fsc_rot_i),
      .fsc_snr_q         (fsc_rot_q),
      .fsc_snr_tag       (fsc_tag_t),
      .fsc_snr_mid       (fsc_mid_t),
      .fsc_snr_type      (fsc_type_t),
      .fsc_snr_sync      (fsc_sync_t),
      .fsc_snr_avg       (fsc_snr_avg_r),
      .fsc_snr_nvar_shift(fsc_nvar_shift_r),
      .fsc_snr_sig_pow   (fsc_sig_pow),
      .fsc_snr_noise_pow (fsc_noise_pow),
      .fsc_snr_nvar_valid(fsc_nvar_valid)
  );

  assign fsc_nvar = fsc_noise_pow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_evt_cycle_slip <= {PKD_EVT_W{1'b0}};
    end else begin
      fsc_evt_cycle_slip <= {{(PKD_EVT_W - 1) {1'b0}}, fsc_car_evt_slip};
    end
  end

  // Note the frame of the header passing the tap
  reg [15:0] fsc_hdr_frame;
  reg fsc_hdr_seen;

  always @(*) begin
    fsc_hdr_seen = 1'b0;
    for (l = 0; l < LANES; l = l + 1) begin
      if ((l < fsc_cnt_t) && !fsc_mid_t[l] && fsc_info_t[INFO_W*l]
          && (fsc_type_t[2*l+:2] == PKD_TYPE_HDR)) begin
        fsc_hdr_seen = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_hdr_frame <= 16'd0;
    end else if (fsc_hdr_seen) begin
      fsc_hdr_frame <= fsc_fnum_t;
    end
  end

  // Allocate an entry at each frame start in lock, or drop the frame when its entry is busy
  wire fsc_frame_lock_start = (fsc_state == PKD_FSC_STATE_LOCK) && fsc_frame_start_s1;
  wire fsc_alloc = fsc_frame_lock_start && !fsc_drop_next;
  wire fsc_drop = fsc_frame_lock_start && fsc_drop_next;

  // Write a descriptor at the header decision, or at loss of lock before it. A frame that did
  // not start in lock writes only an entry that no frame in flight holds.
  reg fsc_desc_pend;
  reg [15:0] fsc_pend_frame;
  reg [3:0] fsc_last_mode;
  reg fsc_erase_valid;
  reg [3:0] fsc_erase_desc;
  wire [31:0] fsc_mode_tab = reg_frame_page ? reg_dmap_cfg_p1[PKD_DMAP_MODE_MOD_LSB+:32]
      : reg_dmap_cfg_p0[PKD_DMAP_MODE_MOD_LSB+:32];
  wire fsc_hdr_write = fsc_car_hdr_valid && (fsc_state != PKD_FSC_STATE_SEARCH);
  wire fsc_hdr_pulse = fsc_hdr_write && fsc_desc_pend && (fsc_pend_frame == fsc_hdr_frame);
  wire fsc_force_write = fsc_unlock && fsc_desc_pend && !fsc_hdr_pulse;
  wire fsc_free_write = fsc_hdr_write && !fsc_hdr_pulse && !fsc_desc_busy[fsc_hdr_frame[3:0]];
  wire fsc_desc_we = fsc_hdr_pulse || fsc_force_write || fsc_free_write;
  // A header voted on erased symbols keeps the previous mode, and its frame's data is erased
  wire fsc_wr_erased = fsc_car_hdr_erased && !fsc_force_write;
  wire [3:0] fsc_wr_mode = (fsc_force_write || fsc_car_hdr_erased) ? fsc_last_mode
      : fsc_car_hdr_mode;
  wire [15:0] fsc_wr_frame = fsc_force_write ? fsc_pend_frame : fsc_hdr_frame;
  wire [1:0] fsc_wr_mod = fsc_mode_tab[2*fsc_wr_mode+:2];
  wire [PKD_DESC_W-1:0] fsc_wr_desc = {1'b0, reg_frame_page, fsc_wr_mod, fsc_wr_mode, fsc_wr_frame};
  wire [15:0] fsc_new_frame = fsc_frame_num + 16'd1;
  wire [PKD_DESC_W-1:0] fsc_new_desc = {
    1'b1, {(PKD_DESC_W - 1 - PKD_DESC_FRAME_W) {1'b0}}, fsc_new_frame
  };

  // Free the finished frame's entry and every older one. Frames leave the demapper in order, so
  // an older entry still held belongs to a frame that never reached it.
  reg fsc_done_r;
  reg fsc_untaken_r;
  reg [3:0] fsc_untaken_desc_r;
  reg [3:0] fsc_done_desc_r;
  reg [PKD_DESC_N-1:0] fsc_free;
  // Only the sign of the frame distance is used
  // verilator lint_off UNUSEDSIGNAL
  reg [15:0] fsc_age;
  // verilator lint_on UNUSEDSIGNAL
  wire [15:0] fsc_done_frame = fsc_desc_tab[PKD_DESC_W*fsc_done_desc_r+PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W];

  // Free the entry of a frame that the sequencer does not take. The entry must still hold that
  // frame, which a frame number less than 16 frames old shows, because a frame started out of
  // lock or dropped shares its index with an older frame in flight.
  wire [PKD_DESC_W-1:0] fsc_untaken_entry = fsc_desc_tab[PKD_DESC_W*fsc_untaken_desc_r+:PKD_DESC_W];
  // Only an age of 16 frames or more is tested
  // verilator lint_off UNUSEDSIGNAL
  wire [15:0] fsc_untaken_age = fsc_frame_num
      - fsc_untaken_entry[PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W];
  // verilator lint_on UNUSEDSIGNAL
  wire fsc_untaken_hit = fsc_untaken_r && fsc_desc_busy[fsc_untaken_desc_r]
      && (fsc_untaken_age[15:4] == 12'd0);
  wire fsc_untaken_now = (fsc_hdr_pulse || fsc_force_write)
      && (fsc_wr_frame[3:0] == fsc_untaken_desc_r);

  // Count the frame as done when its descriptor pulse has gone out, else cancel the pulse
  wire fsc_untaken_started = !fsc_untaken_entry[PKD_DESC_PEND_LSB] || fsc_untaken_now;
  wire fsc_untaken_cancel = fsc_untaken_hit && !fsc_untaken_started && fsc_desc_pend
      && (fsc_pend_frame[3:0] == fsc_untaken_desc_r);

  reg [PKD_DESC_N-1:0] fsc_busy_next;
  integer e;

  always @(*) begin
    for (e = 0; e < PKD_DESC_N; e = e + 1) begin
      fsc_age = fsc_done_frame - fsc_desc_tab[PKD_DESC_W*e+PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W];
      fsc_free[e] = fsc_done_r && !fsc_age[15];
      fsc_busy_next[e] = (fsc_alloc && (fsc_new_frame[3:0] == e[3:0]))
          || (fsc_desc_busy[e] && !fsc_free[e]
              && !(fsc_untaken_hit && (fsc_untaken_desc_r == e[3:0])));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_done_r <= 1'b0;
      fsc_done_desc_r <= 4'd0;
      fsc_untaken_r <= 1'b0;
      fsc_untaken_desc_r <= 4'd0;
      fsc_desc_busy <= {PKD_DESC_N{1'b0}};
      fsc_evt_frame_drop <= {PKD_EVT_W{1'b0}};
    end else begin
      fsc_done_r <= dmap_frame_done;
      fsc_done_desc_r <= dmap_frame_desc;
      fsc_untaken_r <= seq_frame_untaken;
      fsc_untaken_desc_r <= seq_untaken_desc;
      fsc_desc_busy <= fsc_busy_next;
      fsc_evt_frame_drop <= {{(PKD_EVT_W - 1) {1'b0}}, fsc_drop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_desc_tab <= {PKD_DESC_N * PKD_DESC_W{1'b0}};
      fsc_desc_pend <= 1'b0;
      fsc_pend_frame <= 16'd0;
      fsc_last_mode <= 4'd0;
      fsc_erase_valid <= 1'b0;
      fsc_erase_desc <= 4'd0;
      fsc_frame_start <= 1'b0;
      fsc_frame_page <= 1'b0;
      fsc_frame_untaken <= 1'b0;
      fsc_untaken_page <= 1'b0;
    end else begin
      if (fsc_desc_we) begin
        fsc_desc_tab[PKD_DESC_W*fsc_wr_frame[3:0]+:PKD_DESC_W] <= fsc_wr_desc;
      end
      if (fsc_alloc) begin
        fsc_desc_tab[PKD_DESC_W*fsc_new_frame[3:0]+:PKD_DESC_W] <= fsc_new_desc;
      end
      if (fsc_hdr_write || fsc_force_write) begin
        fsc_last_mode <= fsc_wr_mode;
      end
      if (fsc_desc_we) begin
        fsc_erase_valid <= fsc_wr_erased;
        fsc_erase_desc  <= fsc_wr_frame[3:0];
      end else if (fsc_unlock) begin
        fsc_erase_valid <= 1'b0;
      end
      fsc_frame_start <= fsc_hdr_pulse || fsc_force_write;
      fsc_frame_untaken <= fsc_untaken_hit && fsc_untaken_started;
      fsc_untaken_page <= fsc_untaken_now ? reg_frame_page
          : fsc_untaken_entry[PKD_DESC_PAGE_LSB];      if (fsc_hdr_pulse || fsc_force_write) begin
        fsc_frame_page <= reg_frame_page;
      end
      if (fsc_alloc) begin
        fsc_desc_pend  <= 1'b1;
        fsc_pend_frame <= fsc_new_frame;
      end else if (fsc_hdr_pulse || fsc_force_write || fsc_untaken_cancel) begin
        fsc_desc_pend <= 1'b0;
      end
    end
  end

  assign fsc_frame_safe = (fsc_state != PKD_FSC_STATE_LOCK) || fsc_frame_start_s1;

  // Delay the output so that the descriptor leads the first data symbol
  pkd_fsc_out #(
      .LANES(LANES)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .fsc_cnt_t      (fsc_cnt_t),
      .fsc_rot_i      (fsc_rot_i),
      .fsc_rot_q      (fsc_rot_q),
      .fsc_tag_t      (fsc_tag_t),
      .fsc_mid_t      (fsc_mid_t),
      .fsc_slip_t     (fsc_slip_t),
      .fsc_type_t     (fsc_type_t),
      .fsc_pos_t      (fsc_pos_t),
      .fsc_desc_t     (fsc_desc_t),
      .fsc_lock_t     (fsc_lock_t),
      .fsc_erase_valid(fsc_erase_valid),
      .fsc_erase_desc (fsc_erase_desc),
      .fsc_t2_cnt     (fsc_t2_cnt),
      .fsc_t2_i       (fsc_t2_i),
      .fsc_t2_q       (fsc_t2_q),
      .fsc_t2_tag     (fsc_t2_tag),
      .fsc_t2_mid     (fsc_t2_mid),
      .fsc_t2_slip    (fsc_t2_slip),
      .fsc_t2_type    (fsc_t2_type),
      .fsc_t2_pos     (fsc_t2_pos),
      .fsc_t2_desc    (fsc_t2_desc),
      .fsc_lock       (fsc_lock)
  );

  // Status words
  assign fsc_stat = {
    fsc_noise_pow,
    fsc_sig_pow,
    16'd0,
    fsc_car_phase_err,
    fsc_car_omega,
    fsc_frame_num,
    8'd0,
    fsc_last_mode,
    1'b0,
    fsc_car_fine_active,
    fsc_state
  };

endmodule
