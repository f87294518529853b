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
    str_t2_at,
    dec_map_from,
    dec_map_base,
    dec_map_stages,
    fe_ref_grp,
    str_input_idle,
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
    fsc_tentative,
    fsc_desc_tab,
    fsc_seg_tab,
    reg_fsc_cfg,
    reg_fsc_ctl,
    reg_fsc_ctl_wr,
    fsc_stat,
    reg_dmap_cfg_p0,
    reg_dmap_cfg_p1,
    reg_frame_page,
    reg_cmt_frame,
    fsc_frame_safe,
    fsc_ref_hold,
    fsc_ref_grp,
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
    fsc_evt_frame_drop,
    fsc_evt_seg_erase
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
  localparam integer INFO_W = 9;
  localparam integer INFO_REP = 8;
  localparam integer TAG_W = 36;
  localparam integer ROT_LAT = 11;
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
  input wire [PKD_REF_AT_W-1:0] str_t2_at;
  input wire [PKD_REF_IDX_W-1:0] dec_map_from;
  input wire [PKD_REF_IDX_W-1:0] dec_map_base;
  input wire [2:0] dec_map_stages;
  input wire [PKD_REF_IDX_W-1:0] fe_ref_grp;
  input wire str_input_idle;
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
  output wire fsc_tentative;
  output wire [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  output wire [PKD_DESC_N*PKD_SEG_W-1:0] fsc_seg_tab;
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
  output wire fsc_ref_hold;
  output wire [PKD_REF_GRP_W-1:0] fsc_ref_grp;
  output wire fsc_frame_start;
  output wire fsc_frame_page;
  input wire dmap_frame_done;
  input wire [PKD_DESC_IDX_W-1:0] dmap_frame_desc;
  input wire seq_frame_untaken;
  input wire [PKD_DESC_IDX_W-1:0] seq_untaken_desc;
  output wire fsc_frame_untaken;
  output wire fsc_untaken_page;
  output wire [15:0] fsc_nvar;
  output wire fsc_nvar_valid;
  output wire [PKD_EVT_W-1:0] fsc_evt_lock;
  output wire [PKD_EVT_W-1:0] fsc_evt_unlock;
  output reg [PKD_EVT_W-1:0] fsc_evt_cycle_slip;
  output wire [PKD_EVT_W-1:0] fsc_evt_unconfirmed;
  output wire [PKD_EVT_W-1:0] fsc_evt_frame_drop;
  output wire [PKD_EVT_W-1:0] fsc_evt_seg_erase;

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
  reg [15:0] fsc_seg_thresh_r;
  reg [3:0] fsc_snr_avg_r;
  reg [3:0] fsc_fll_shift_r;
  reg [3:0] fsc_nvar_shift_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_uw_pat_r <= PKD_FSC_CFG_RESET[PKD_FSC_UW_PAT0_LSB+:4*PKD_FSC_UW_PAT_W];
      fsc_uw_len_r <= PKD_FSC_CFG_RESET[PKD_FSC_UW_LEN_LSB+:PKD_FSC_UW_LEN_W];
      fsc_hdr_rep_r <= PKD_FSC_CFG_RESET[PKD_FSC_HDR_REP_LSB+:PKD_FSC_HDR_REP_W];
      fsc_confirm_n_r <= PKD_FSC_CFG_RESET[PKD_FSC_CONFIRM_N_LSB+:PKD_FSC_CONFIRM_N_W];
      fsc_miss_n_r <= PKD_FSC_CFG_RESET[PKD_FSC_MISS_N_LSB+:PKD_FSC_MISS_N_W];
      fsc_freq_en_r <= PKD_FSC_CFG_RESET[PKD_FSC_FREQ_EN_LSB];
      fsc_fine_en_r <= PKD_FSC_CFG_RESET[PKD_FSC_FINE_EN_LSB];
      fsc_fine_uw_r <= PKD_FSC_CFG_RESET[PKD_FSC_FINE_UW_LSB+:PKD_FSC_FINE_UW_W];
      fsc_fine_pilot_r <= PKD_FSC_CFG_RESET[PKD_FSC_FINE_PILOT_LSB+:PKD_FSC_FINE_PILOT_W];
      fsc_frame_len_r <= PKD_FSC_CFG_RESET[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W];
      fsc_pilot_len_r <= PKD_FSC_CFG_RESET[PKD_FSC_PILOT_LEN_LSB+:PKD_FSC_PILOT_LEN_W];
      fsc_pilot_spacing_r <= PKD_FSC_CFG_RESET[PKD_FSC_PILOT_SPACING_LSB+:PKD_FSC_PILOT_SPACING_W];
      fsc_accept_frac_r <= PKD_FSC_CFG_RESET[PKD_FSC_ACCEPT_FRAC_LSB+:PKD_FSC_ACCEPT_FRAC_W];
      fsc_corr_shift_r <= PKD_FSC_CFG_RESET[PKD_FSC_CORR_SHIFT_LSB+:PKD_FSC_CORR_SHIFT_W];
      fsc_kp_r <= PKD_FSC_CFG_RESET[PKD_FSC_CAR_KP_LSB+:PKD_FSC_CAR_KP_W];
      fsc_ki_r <= PKD_FSC_CFG_RESET[PKD_FSC_CAR_KI_LSB+:PKD_FSC_CAR_KI_W];
      fsc_slip_thresh_r <= PKD_FSC_CFG_RESET[PKD_FSC_SLIP_THRESH_LSB+:PKD_FSC_SLIP_THRESH_W];
      fsc_seg_thresh_r <= PKD_FSC_CFG_RESET[PKD_FSC_SEG_THRESH_LSB+:PKD_FSC_SEG_THRESH_W];
      fsc_snr_avg_r <= PKD_FSC_CFG_RESET[PKD_FSC_SNR_AVG_LSB+:PKD_FSC_SNR_AVG_W];
      fsc_fll_shift_r <= PKD_FSC_CFG_RESET[PKD_FSC_FLL_SHIFT_LSB+:PKD_FSC_FLL_SHIFT_W];
      fsc_nvar_shift_r <= PKD_FSC_CFG_RESET[PKD_FSC_NVAR_SHIFT_LSB+:PKD_FSC_NVAR_SHIFT_W];
    end else begin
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
      fsc_seg_thresh_r <= reg_fsc_cfg[PKD_FSC_SEG_THRESH_LSB+:PKD_FSC_SEG_THRESH_W];
      fsc_snr_avg_r <= reg_fsc_cfg[PKD_FSC_SNR_AVG_LSB+:PKD_FSC_SNR_AVG_W];
      fsc_fll_shift_r <= reg_fsc_cfg[PKD_FSC_FLL_SHIFT_LSB+:PKD_FSC_FLL_SHIFT_W];
      fsc_nvar_shift_r <= reg_fsc_cfg[PKD_FSC_NVAR_SHIFT_LSB+:PKD_FSC_NVAR_SHIFT_W];
    end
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
  reg [2:0] fsc_log2h_r;
  reg [15:0] fsc_half_r;
  reg [7:0] fsc_hdr_lag_r;
  reg [16:0] fsc_period_w_r;
  reg [15:0] fsc_uw_mid_r;
  reg [15:0] fsc_pil_mid_r;
  reg [17:0] fsc_pair_lag_r;
  reg fsc_fine_blocks_r;

  // Offset of the centre of a pilot block from its start
  wire [7:0] fsc_pil_half = (fsc_pilot_len_r - 8'd1) >> 1;

  // Layout of the reset configuration
  localparam [7:0] RST_UW_LEN = PKD_FSC_CFG_RESET[PKD_FSC_UW_LEN_LSB+:PKD_FSC_UW_LEN_W];
  localparam [3:0] RST_HDR_REP = PKD_FSC_CFG_RESET[PKD_FSC_HDR_REP_LSB+:PKD_FSC_HDR_REP_W];
  localparam [15:0] RST_FRAME_LEN = PKD_FSC_CFG_RESET[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W];
  localparam [7:0] RST_PILOT_LEN = PKD_FSC_CFG_RESET[PKD_FSC_PILOT_LEN_LSB+:PKD_FSC_PILOT_LEN_W];
  localparam [15:0] RST_SPACING =
      PKD_FSC_CFG_RESET[PKD_FSC_PILOT_SPACING_LSB+:PKD_FSC_PILOT_SPACING_W];
  localparam [15:0] RST_HDR_END = {8'd0, RST_UW_LEN} + {10'd0, RST_HDR_REP, 2'b00};
  localparam [2:0] RST_LOG2H = (RST_UW_LEN >= 8'd128) ? 3'd6 :
      ((RST_UW_LEN >= 8'd64) ? 3'd5 : 3'd4);
  localparam [15:0] RST_FIRST_PILOT = RST_HDR_END + RST_SPACING;
  localparam [7:0] RST_PILOT_HALF = (RST_PILOT_LEN - 8'd1) >> 1;
  localparam [17:0] RST_PAIR_LAG = {1'b0, RST_FIRST_PILOT, 1'b0} + {10'd0, RST_PILOT_LEN}
      - {10'd0, RST_UW_LEN};
  localparam RST_FINE_BLOCKS = (RST_PILOT_LEN != 8'd0)
      && (({1'b0, RST_HDR_END} + {1'b0, RST_SPACING} + {9'd0, RST_PILOT_LEN})
      <= {1'b0, RST_FRAME_LEN});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_hb1_r <= {8'd0, RST_UW_LEN} + {12'd0, RST_HDR_REP};
      fsc_hb2_r <= {8'd0, RST_UW_LEN} + {11'd0, RST_HDR_REP, 1'b0};
      fsc_hb3_r <= {8'd0, RST_UW_LEN} + {11'd0, RST_HDR_REP, 1'b0} + {12'd0, RST_HDR_REP};
      fsc_hdr_end_r <= RST_HDR_END;
      fsc_period_r <= RST_SPACING + {8'd0, RST_PILOT_LEN};
      fsc_first_pilot_r <= RST_HDR_END + RST_SPACING;
      fsc_uw_last_r <= {8'd0, RST_UW_LEN} - 16'd1;
      fsc_hdr_last_r <= RST_HDR_END - 16'd1;
      fsc_frame_last_r <= RST_FRAME_LEN - 16'd1;
      fsc_log2h_r <= RST_LOG2H;
      fsc_half_r <= 16'd1 << RST_LOG2H;
      fsc_hdr_lag_r <= {1'b0, RST_UW_LEN[7:1]} + {3'd0, RST_HDR_REP, 1'b0};
      fsc_period_w_r <= {1'b0, RST_SPACING} + {9'd0, RST_PILOT_LEN};
      fsc_uw_mid_r <= ({8'd0, RST_UW_LEN} - 16'd1) >> 1;
      fsc_pil_mid_r <= RST_FIRST_PILOT + {8'd0, RST_PILOT_HALF};
      fsc_pair_lag_r <= RST_PAIR_LAG;
      fsc_fine_blocks_r <= RST_FINE_BLOCKS;
    end else begin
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
      fsc_uw_mid_r <= ({8'd0, fsc_uw_len_r} - 16'd1) >> 1;
      fsc_pil_mid_r <= fsc_first_pilot_r + {8'd0, fsc_pil_half};
      fsc_pair_lag_r <= {1'b0, fsc_first_pilot_r, 1'b0} + {10'd0, fsc_pilot_len_r}
          - {10'd0, fsc_uw_len_r};
      fsc_fine_blocks_r <= (fsc_pilot_len_r != 8'd0)
          && (({1'b0, fsc_hdr_end_r} + {1'b0, fsc_pilot_spacing_r} + {9'd0, fsc_pilot_len_r})
          <= {1'b0, fsc_frame_len_r});
    end
  end

  // Turn the segment check off for a pilot period longer than the demapper's delay buffer holds
  localparam integer SEG_BUF = (LANES > 1) ? PKD_SEG_BUF_LARGE : PKD_SEG_BUF_SMALL;
  localparam integer SEG_PERIOD_LIMIT = SEG_BUF * LANES - PKD_SEG_MARGIN;
  localparam [16:0] SEG_PERIOD_MAX = SEG_PERIOD_LIMIT[16:0];
  localparam RST_SEG_ON = (RST_PILOT_LEN >= 8'd2)
      && (({1'b0, RST_SPACING} + {9'd0, RST_PILOT_LEN}) <= SEG_PERIOD_MAX);
  reg fsc_seg_on_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_seg_on_r <= RST_SEG_ON;
    end else begin
      fsc_seg_on_r <= (fsc_pilot_len_r >= 8'd2) && (fsc_period_w_r <= SEG_PERIOD_MAX);
    end
  end

  // Register the control strobes, the timing lock and the input-idle flag
  reg fsc_relock_r;
  reg fsc_car_hold_r;
  reg fsc_str_lock_r;
  reg fsc_idle_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_relock_r   <= 1'b0;
      fsc_car_hold_r <= 1'b0;
      fsc_str_lock_r <= 1'b0;
      fsc_idle_r     <= 1'b0;
    end else begin
      fsc_str_lock_r <= str_lock;
      fsc_idle_r     <= str_input_idle;
      fsc_relock_r   <= reg_fsc_ctl_wr[0] && reg_fsc_ctl[PKD_FSC_RELOCK_LSB];
      fsc_car_hold_r <= reg_fsc_ctl[PKD_FSC_CAR_HOLD_LSB];
    end
  end

  // Frame flywheel, item tags and carrier phase
  wire [1:0] fsc_state;
  wire [1:0] fsc_epoch;
  wire fsc_acq_v;
  wire [POS_W-1:0] fsc_acq_abs;
  wire [POS_W-1:0] fsc_acq_ref;
  wire [31:0] fsc_car_omega;
  wire [31:0] fsc_car_dtheta;
  wire fsc_car_dtheta_valid;
  wire [31:0] fsc_car_land_step;
  wire fsc_car_land_valid;
  wire fsc_uw_landed;
  wire fsc_drop_next;
  wire [SYM_CNT_W-1:0] fsc_sym_cnt;
  wire [SYM*16-1:0] fsc_sym_i;
  wire [SYM*16-1:0] fsc_sym_q;
  wire [SYM-1:0] fsc_sym_erase;
  wire [SYM*TAG_W-1:0] fsc_sym_tag;
  wire [2*SYM-1:0] fsc_sym_pilot;
  wire [15:0] fsc_frame_num;
  wire fsc_frame_start_s1;
  wire [CNT_W-1:0] fsc_cnt_s1;
  wire [LANES*16-1:0] fsc_i_s1;
  wire [LANES*16-1:0] fsc_q_s1;
  wire [LANES*16-1:0] fsc_phase_s1;
  wire [LANES-1:0] fsc_tag_s1;
  wire [LANES-1:0] fsc_mid_s1;
  wire [2*LANES-1:0] fsc_slip_s1;
  wire [2*LANES-1:0] fsc_type_s1;
  wire [LANES*POS_W-1:0] fsc_pos_s1;
  wire [4*LANES-1:0] fsc_desc_s1;
  wire [LANES*INFO_W-1:0] fsc_info_s1;
  wire fsc_lock_s1;
  wire [15:0] fsc_fnum_s1;
  wire fsc_first_s1;
  wire fsc_final_s1;
  wire [POS_W-1:0] fsc_pos_reg;

  pkd_fsc_pos #(
      .LANES(LANES)
  ) u_pos (
      .clk(clk),
      .rst_n(rst_n),
      .str_t2_cnt(str_t2_cnt),
      .str_t2_i(str_t2_i),
      .str_t2_q(str_t2_q),
      .str_t2_tag(str_t2_tag),
      .str_t2_mid(str_t2_mid),
      .str_t2_slip(str_t2_slip),
      .fsc_uw_pat_r(fsc_uw_pat_r),
      .fsc_uw_len_r(fsc_uw_len_r),
      .fsc_frame_len_r(fsc_frame_len_r),
      .fsc_pilot_len_r(fsc_pilot_len_r),
      .fsc_pilot_spacing_r(fsc_pilot_spacing_r),
      .fsc_hdr_end_r(fsc_hdr_end_r),
      .fsc_hb1_r(fsc_hb1_r),
      .fsc_hb2_r(fsc_hb2_r),
      .fsc_hb3_r(fsc_hb3_r),
      .fsc_period_r(fsc_period_r),
      .fsc_first_pilot_r(fsc_first_pilot_r),
      .fsc_uw_last_r(fsc_uw_last_r),
      .fsc_hdr_last_r(fsc_hdr_last_r),
      .fsc_frame_last_r(fsc_frame_last_r),
      .fsc_half_r(fsc_half_r),
      .fsc_state(fsc_state),
      .fsc_epoch(fsc_epoch),
      .fsc_acq_v(fsc_acq_v),
      .fsc_acq_abs(fsc_acq_abs),
      .fsc_acq_ref(fsc_acq_ref),
      .fsc_drop_next(fsc_drop_next),
      .fsc_car_omega(fsc_car_omega),
      .fsc_car_dtheta(fsc_car_dtheta),
      .fsc_car_dtheta_valid(fsc_car_dtheta_valid),
      .fsc_car_land_step(fsc_car_land_step),
      .fsc_car_land_valid(fsc_car_land_valid),
      .fsc_uw_landed(fsc_uw_landed),
      .fsc_sym_cnt(fsc_sym_cnt),
      .fsc_sym_i(fsc_sym_i),
      .fsc_sym_q(fsc_sym_q),
      .fsc_sym_erase(fsc_sym_erase),
      .fsc_sym_tag(fsc_sym_tag),
      .fsc_sym_pilot(fsc_sym_pilot),
      .fsc_frame_num(fsc_frame_num),
      .fsc_pos_reg(fsc_pos_reg),
      .fsc_cnt_s1(fsc_cnt_s1),
      .fsc_i_s1(fsc_i_s1),
      .fsc_q_s1(fsc_q_s1),
      .fsc_phase_s1(fsc_phase_s1),
      .fsc_tag_s1(fsc_tag_s1),
      .fsc_mid_s1(fsc_mid_s1),
      .fsc_slip_s1(fsc_slip_s1),
      .fsc_type_s1(fsc_type_s1),
      .fsc_pos_s1(fsc_pos_s1),
      .fsc_desc_s1(fsc_desc_s1),
      .fsc_info_s1(fsc_info_s1),
      .fsc_lock_s1(fsc_lock_s1),
      .fsc_fnum_s1(fsc_fnum_s1),
      .fsc_first_s1(fsc_first_s1),
      .fsc_final_s1(fsc_final_s1),
      .fsc_frame_start_s1(fsc_frame_start_s1)
  );

  // Unique-word correlator
  wire [SYM-1:0] fsc_corr_res_valid;
  wire [SYM-1:0] fsc_corr_res_accept;
  wire [SYM*TAG_W-1:0] fsc_corr_res_tag;
  wire fsc_corr_ang_valid;
  wire [15:0] fsc_corr_ang;
  wire [POS_W:0] fsc_corr_ang_tag;
  wire [SYM*16-1:0] fsc_corr_res_i;
  wire [SYM*16-1:0] fsc_corr_res_q;
  wire fsc_corr_pick_valid;
  wire [15:0] fsc_corr_pick_i;
  wire [15:0] fsc_corr_pick_q;
  wire [POS_W-1:0] fsc_corr_pick_tag;
  wire fsc_corr_pil_valid;
  wire fsc_corr_pil_pass;
  wire [1:0] fsc_corr_pil_epoch;
  wire [POS_W-1:0] fsc_corr_pil_abs;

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
      .fsc_corr_pilot(fsc_sym_pilot),
      .fsc_corr_shift(fsc_corr_shift_r),
      .fsc_corr_uw_pat(fsc_uw_pat_r),
      .fsc_corr_uw_len(fsc_uw_len_r),
      .fsc_corr_frac(fsc_accept_frac_r),
      .fsc_corr_res_valid(fsc_corr_res_valid),
      .fsc_corr_res_accept(fsc_corr_res_accept),
      .fsc_corr_res_tag(fsc_corr_res_tag),
      .fsc_corr_res_i(fsc_corr_res_i),
      .fsc_corr_res_q(fsc_corr_res_q),
      .fsc_corr_pick_valid(fsc_corr_pick_valid),
      .fsc_corr_pick_i(fsc_corr_pick_i),
      .fsc_corr_pick_q(fsc_corr_pick_q),
      .fsc_corr_pick_tag(fsc_corr_pick_tag),
      .fsc_corr_pil_valid(fsc_corr_pil_valid),
      .fsc_corr_pil_pass(fsc_corr_pil_pass),
      .fsc_corr_pil_epoch(fsc_corr_pil_epoch),
      .fsc_corr_pil_abs(fsc_corr_pil_abs)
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
  wire fsc_try;
  wire fsc_try_start;
  wire fsc_try_fail;
  wire fsc_next_busy;
  wire fsc_swap_req;
  wire [15:0] fsc_swap_x;
  wire [15:0] fsc_swap_y;
  wire fsc_head_v;
  wire [POS_W-1:0] fsc_head_abs;
  wire fsc_head_req;
  wire [15:0] fsc_head_req_x;
  wire [15:0] fsc_head_req_y;
  wire [POS_W-1:0] fsc_head_req_abs;
  wire fsc_car_coarse_valid;
  wire fsc_car_coarse_switch;

  // Results of the backup measurement's own requests carry the top tag bit and load nothing
  wire fsc_main_ang_valid = fsc_corr_ang_valid && !fsc_corr_ang_tag[POS_W];
  wire fsc_shd_ang_valid = fsc_corr_ang_valid && fsc_corr_ang_tag[POS_W];

  pkd_fsc_sync #(
      .SYM  (SYM),
      .TAG_W(TAG_W)
  ) u_sync (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fsc_corr_res_valid   (fsc_corr_res_valid),
      .fsc_corr_res_accept  (fsc_corr_res_accept),
      .fsc_corr_res_tag     (fsc_corr_res_tag),
      .fsc_corr_res_i       (fsc_corr_res_i),
      .fsc_corr_res_q       (fsc_corr_res_q),
      .fsc_corr_ang_valid   (fsc_main_ang_valid),
      .fsc_corr_ang_tag     (fsc_corr_ang_tag[POS_W-1:0]),
      .fsc_pil_valid        (fsc_corr_pil_valid),
      .fsc_pil_pass         (fsc_corr_pil_pass),
      .fsc_pil_epoch        (fsc_corr_pil_epoch),
      .fsc_pil_abs          (fsc_corr_pil_abs),
      .fsc_uw_last_r        (fsc_uw_last_r),
      .fsc_frame_len_r      (fsc_frame_len_r),
      .fsc_confirm_n_r      (fsc_confirm_n_r),
      .fsc_miss_n_r         (fsc_miss_n_r),
      .fsc_relock_r         (fsc_relock_r),
      .fsc_idle_r           (fsc_idle_r),
      .fsc_relayout         (fsc_relayout),
      .fsc_str_lock_r       (fsc_str_lock_r),
      .fsc_frame_start_s1   (fsc_frame_start_s1),
      .fsc_next_busy        (fsc_next_busy),
      .fsc_state            (fsc_state),
      .fsc_epoch            (fsc_epoch),
      .fsc_acq_v            (fsc_acq_v),
      .fsc_acq_abs          (fsc_acq_abs),
      .fsc_acq_ref          (fsc_acq_ref),
      .fsc_uw_good          (fsc_uw_good),
      .fsc_unlock           (fsc_unlock),
      .fsc_try              (fsc_try),
      .fsc_try_start        (fsc_try_start),
      .fsc_try_fail         (fsc_try_fail),
      .fsc_swap_req         (fsc_swap_req),
      .fsc_swap_x           (fsc_swap_x),
      .fsc_swap_y           (fsc_swap_y),
      .fsc_head_v           (fsc_head_v),
      .fsc_head_abs         (fsc_head_abs),
      .fsc_head_req         (fsc_head_req),
      .fsc_head_req_x       (fsc_head_req_x),
      .fsc_head_req_y       (fsc_head_req_y),
      .fsc_head_req_abs     (fsc_head_req_abs),
      .fsc_car_coarse_valid (fsc_car_coarse_valid),
      .fsc_car_coarse_switch(fsc_car_coarse_switch),
      .fsc_evt_lock         (fsc_evt_lock),
      .fsc_evt_unlock       (fsc_evt_unlock),
      .fsc_evt_unconfirmed  (fsc_evt_unconfirmed)
  );

  // Measure the oldest backup's next unique word and header at its own coarse frequency
  wire [SYM*POS_W-1:0] fsc_sym_abs;
  wire fsc_shd_valid;
  wire fsc_shd_ok;
  wire [23:0] fsc_shd_uw_i;
  wire [23:0] fsc_shd_uw_q;
  wire [23:0] fsc_shd_plus_i;
  wire [23:0] fsc_shd_plus_q;
  wire [23:0] fsc_shd_h1_i;
  wire [23:0] fsc_shd_h1_q;
  wire [23:0] fsc_shd_h2_i;
  wire [23:0] fsc_shd_h2_q;
  wire [23:0] fsc_shd_hdr_i;
  wire [23:0] fsc_shd_hdr_q;
  wire [15:0] fsc_shd_phase;

  generate
    for (lane = 0; lane < SYM; lane = lane + 1) begin : g_sym_abs
      assign fsc_sym_abs[POS_W*lane+:POS_W] = fsc_sym_tag[TAG_W*lane+:POS_W];
    end
  endgenerate

  pkd_fsc_shd #(
      .SYM(SYM)
  ) u_shd (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsc_shd_cnt      (fsc_sym_cnt),
      .fsc_shd_i        (fsc_sym_i),
      .fsc_shd_q        (fsc_sym_q),
      .fsc_shd_erase    (fsc_sym_erase),
      .fsc_shd_abs      (fsc_sym_abs),
      .fsc_uw_pat_r     (fsc_uw_pat_r),
      .fsc_uw_len_r     (fsc_uw_len_r),
      .fsc_uw_last_r    (fsc_uw_last_r),
      .fsc_frame_len_r  (fsc_frame_len_r),
      .fsc_hdr_end_r    (fsc_hdr_end_r),
      .fsc_hdr_last_r   (fsc_hdr_last_r),
      .fsc_hb1_r        (fsc_hb1_r[7:0]),
      .fsc_hb2_r        (fsc_hb2_r[7:0]),
      .fsc_hb3_r        (fsc_hb3_r[7:0]),
      .fsc_half_r       (fsc_half_r[7:0]),
      .fsc_freq_en_r    (fsc_freq_en_r),
      .fsc_state        (fsc_state),
      .fsc_relayout     (fsc_relayout),
      .fsc_head_v       (fsc_head_v),
      .fsc_head_abs     (fsc_head_abs),
      .fsc_shd_ang_valid(fsc_shd_ang_valid),
      .fsc_shd_ang      (fsc_corr_ang),
      .fsc_shd_ang_tag  (fsc_corr_ang_tag[POS_W-1:0]),
      .fsc_acq_v        (fsc_acq_v),
      .fsc_swap_req     (fsc_swap_req),
      .fsc_acq_abs      (fsc_acq_abs),
      .fsc_coarse_valid (fsc_car_coarse_valid),
      .fsc_coarse_switch(fsc_car_coarse_switch),
      .fsc_coarse       (fsc_corr_ang),
      .fsc_shd_valid    (fsc_shd_valid),
      .fsc_shd_ok       (fsc_shd_ok),
      .fsc_shd_uw_i     (fsc_shd_uw_i),
      .fsc_shd_uw_q     (fsc_shd_uw_q),
      .fsc_shd_plus_i   (fsc_shd_plus_i),
      .fsc_shd_plus_q   (fsc_shd_plus_q),
      .fsc_shd_h1_i     (fsc_shd_h1_i),
      .fsc_shd_h1_q     (fsc_shd_h1_q),
      .fsc_shd_h2_i     (fsc_shd_h2_i),
      .fsc_shd_h2_q     (fsc_shd_h2_q),
      .fsc_shd_hdr_i    (fsc_shd_hdr_i),
      .fsc_shd_hdr_q    (fsc_shd_hdr_q),
      .fsc_shd_phase    (fsc_shd_phase)
  );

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

  // Note the derotation phase at the centre of the unique word and of the first pilot block
  // The centre of a block of even length falls between two on-time symbols, and the midpoint
  // item after the first of them carries exactly its phase. An item before a centre marks its
  // phase as not yet seen in the frame, so a timing skip over a centre leaves no stale phase.
  reg [15:0] fsc_uw_phase_r;
  reg [15:0] fsc_pil_phase_r;
  reg fsc_uw_phase_v;
  reg fsc_pil_phase_v;
  wire fsc_uw_mid_half = !fsc_uw_len_r[0];
  wire fsc_pil_mid_half = !fsc_pilot_len_r[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_uw_phase_r  <= 16'd0;
      fsc_pil_phase_r <= 16'd0;
      fsc_uw_phase_v  <= 1'b0;
      fsc_pil_phase_v <= 1'b0;
    end else begin
      for (k = 0; k < LANES; k = k + 1) begin
        if ((k < fsc_cnt_s1) && (fsc_pos_s1[POS_W*k+:POS_W] < fsc_uw_mid_r)) begin
          fsc_uw_phase_v <= 1'b0;
        end
        if ((k < fsc_cnt_s1) && (fsc_pos_s1[POS_W*k+:POS_W] < fsc_pil_mid_r)) begin
          fsc_pil_phase_v <= 1'b0;
        end
        if ((k < fsc_cnt_s1) && (fsc_pos_s1[POS_W*k+:POS_W] == fsc_uw_mid_r)
            && (fsc_mid_s1[k] == fsc_uw_mid_half)) begin
          fsc_uw_phase_r <= fsc_phase_s1[16*k+:16];
          fsc_uw_phase_v <= 1'b1;
        end
        if ((k < fsc_cnt_s1) && (fsc_pos_s1[POS_W*k+:POS_W] == fsc_pil_mid_r)
            && (fsc_mid_s1[k] == fsc_pil_mid_half)) begin
          fsc_pil_phase_r <= fsc_phase_s1[16*k+:16];
          fsc_pil_phase_v <= 1'b1;
        end
      end
    end
  end

  // Mark the items of a tentative frame in step with the lock flag of the tagging stage
  reg fsc_tent_s1;
  reg fsc_str_lock_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_tent_s1 <= 1'b0;
      fsc_str_lock_s1 <= 1'b0;
    end else begin
      fsc_tent_s1 <= fsc_try || fsc_try_start;
      fsc_str_lock_s1 <= fsc_str_lock_r;
    end
  end

  // Clear both flags from the items that came with a fall of timing lock
  // The state leaves lock one clock after those items have reached the tagging stage.
  wire fsc_lock_kept_s1 = fsc_lock_s1 && fsc_str_lock_s1;
  wire fsc_tent_kept_s1 = fsc_tent_s1 && fsc_str_lock_s1;

  // Delay the item tags beside the rotators
  localparam integer SIDE_W = LANES * (1 + 1 + 2 + 2 + POS_W + 4 + INFO_W) + 16;
  reg [SIDE_W-1:0] fsc_side_pipe[0:ROT_LAT-1];
  reg [CNT_W-1:0] fsc_cnt_pipe[0:ROT_LAT-1];
  reg [ROT_LAT-1:0] fsc_lock_pipe;
  reg [ROT_LAT-1:0] fsc_tent_pipe;
  reg [ROT_LAT-1:0] fsc_first_pipe;
  reg [ROT_LAT-1:0] fsc_final_pipe;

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
      fsc_lock_pipe  <= {ROT_LAT{1'b0}};
      fsc_tent_pipe  <= {ROT_LAT{1'b0}};
      fsc_first_pipe <= {ROT_LAT{1'b0}};
      fsc_final_pipe <= {ROT_LAT{1'b0}};
    end else begin
      fsc_cnt_pipe[0] <= fsc_cnt_s1;
      for (k = 1; k < ROT_LAT; k = k + 1) begin
        fsc_cnt_pipe[k] <= fsc_cnt_pipe[k-1];
      end
      fsc_lock_pipe  <= {fsc_lock_pipe[ROT_LAT-2:0], fsc_lock_kept_s1};
      fsc_tent_pipe  <= {fsc_tent_pipe[ROT_LAT-2:0], fsc_tent_kept_s1};
      fsc_first_pipe <= {fsc_first_pipe[ROT_LAT-2:0], fsc_first_s1};
      fsc_final_pipe <= {fsc_final_pipe[ROT_LAT-2:0], fsc_final_s1};
    end
  end

  // Unpack the items at the carrier tap
  wire [CNT_W-1:0] fsc_cnt_t = fsc_cnt_pipe[ROT_LAT-1];
  wire fsc_lock_t = fsc_lock_pipe[ROT_LAT-1];
  wire fsc_tent_t = fsc_tent_pipe[ROT_LAT-1];
  wire fsc_first_t = fsc_first_pipe[ROT_LAT-1];
  wire fsc_final_t = fsc_final_pipe[ROT_LAT-1];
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
  wire fsc_car_seg_valid;
  wire fsc_car_seg_uw;
  wire [PKD_DESC_IDX_W-1:0] fsc_car_seg_desc;
  wire fsc_car_seg_bad;

  // Share the carrier CORDIC with the correlator
  // The correlator asks for the angle of every accepted window while the unit searches, and the
  // lock state asks once for the stored sums of the backup that replaces a rejected candidate and
  // once for every new oldest backup. The three never ask in one clock.
  wire fsc_aux_pick = fsc_corr_pick_valid && (fsc_state == PKD_FSC_STATE_SEARCH);
  wire fsc_aux_valid = fsc_aux_pick || fsc_swap_req || fsc_head_req;
  wire [15:0] fsc_aux_x = fsc_swap_req ? fsc_swap_x : (fsc_head_req ? fsc_head_req_x : fsc_corr_pick_i);
  wire [15:0] fsc_aux_y = fsc_swap_req ? fsc_swap_y : (fsc_head_req ? fsc_head_req_y : fsc_corr_pick_q);
  wire [POS_W:0] fsc_aux_tag = fsc_swap_req ? {1'b0, fsc_acq_abs}
      : (fsc_head_req ? {1'b1, fsc_head_req_abs} : {1'b0, fsc_corr_pick_tag});

  pkd_fsc_car #(
      .LANES(LANES),
      .AUX_TAG_W(POS_W + 1)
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
      .fsc_car_desc(fsc_desc_t),
      .fsc_car_lock(fsc_lock_t),
      .fsc_car_uw_good(fsc_uw_good),
      .fsc_car_kp(fsc_kp_r),
      .fsc_car_ki(fsc_ki_r),
      .fsc_car_fll_shift(fsc_fll_shift_r),
      .fsc_car_fll_log2h(fsc_log2h_r),
      .fsc_car_slip_thresh(fsc_slip_thresh_r),
      .fsc_car_seg_thresh(fsc_seg_thresh_r),
      .fsc_car_hold(fsc_car_hold_r),
      .fsc_car_freq_en(fsc_freq_en_r),
      .fsc_car_coarse_valid(fsc_car_coarse_valid),
      .fsc_car_coarse_switch(fsc_car_coarse_switch),
      .fsc_car_coarse(fsc_corr_ang),
      .fsc_car_pilot_len(fsc_pilot_len_r),
      .fsc_car_fine_en(fsc_fine_en_r),
      .fsc_car_fine_uw_log2(fsc_fine_uw_r),
      .fsc_car_fine_pilot_log2(fsc_fine_pilot_r),
      .fsc_car_fine_pilot_en(fsc_fine_blocks_r),
      .fsc_car_hdr_lag(fsc_hdr_lag_r),
      .fsc_car_period(fsc_period_w_r),
      .fsc_car_pair_lag(fsc_pair_lag_r),
      .fsc_car_first(fsc_first_t),
      .fsc_car_final(fsc_final_t),
      .fsc_car_first_pilot(fsc_first_pilot_r),
      .fsc_car_frame_len(fsc_frame_len_r),
      .fsc_car_nco_pos(fsc_pos_reg),
      .fsc_car_uw_landed(fsc_uw_landed),
      .fsc_car_uw_phase(fsc_uw_phase_r),
      .fsc_car_uw_phase_v(fsc_uw_phase_v),
      .fsc_car_pil_phase(fsc_pil_phase_r),
      .fsc_car_pil_phase_v(fsc_pil_phase_v),
      .fsc_car_shd_valid(fsc_shd_valid),
      .fsc_car_shd_ok(fsc_shd_ok),
      .fsc_car_shd_uw_i(fsc_shd_uw_i),
      .fsc_car_shd_uw_q(fsc_shd_uw_q),
      .fsc_car_shd_plus_i(fsc_shd_plus_i),
      .fsc_car_shd_plus_q(fsc_shd_plus_q),
      .fsc_car_shd_h1_i(fsc_shd_h1_i),
      .fsc_car_shd_h1_q(fsc_shd_h1_q),
      .fsc_car_shd_h2_i(fsc_shd_h2_i),
      .fsc_car_shd_h2_q(fsc_shd_h2_q),
      .fsc_car_shd_hdr_i(fsc_shd_hdr_i),
      .fsc_car_shd_hdr_q(fsc_shd_hdr_q),
      .fsc_car_shd_phase(fsc_shd_phase),
      .fsc_car_fine_active(fsc_car_fine_active),
      .fsc_car_omega(fsc_car_omega),
      .fsc_car_dtheta(fsc_car_dtheta),
      .fsc_car_dtheta_valid(fsc_car_dtheta_valid),
      .fsc_car_land_step(fsc_car_land_step),
      .fsc_car_land_valid(fsc_car_land_valid),
      .fsc_car_hdr_valid(fsc_car_hdr_valid),
      .fsc_car_hdr_mode(fsc_car_hdr_mode),
      .fsc_car_hdr_erased(fsc_car_hdr_erased),
      .fsc_car_phase_err(fsc_car_phase_err),
      .fsc_car_evt_slip(fsc_car_evt_slip),
      .fsc_car_seg_valid(fsc_car_seg_valid),
      .fsc_car_seg_uw(fsc_car_seg_uw),
      .fsc_car_seg_desc(fsc_car_seg_desc),
      .fsc_car_seg_bad(fsc_car_seg_bad),
      .fsc_car_aux_valid(fsc_aux_valid),
      .fsc_car_aux_x(fsc_aux_x),
      .fsc_car_aux_y(fsc_aux_y),
      .fsc_car_aux_tag(fsc_aux_tag),
      .fsc_car_aux_ang_valid(fsc_corr_ang_valid),
      .fsc_car_aux_ang(fsc_corr_ang),
      .fsc_car_aux_ang_tag(fsc_corr_ang_tag)
  );

  // Pilot signal and noise power
  wire [LANES-1:0] fsc_sync_t;
  wire [LANES-1:0] fsc_rep_t;
  wire [15:0] fsc_sig_pow;
  wire [15:0] fsc_noise_pow;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sync_t
      assign fsc_sync_t[lane] = fsc_info_t[INFO_W*lane];
      assign fsc_rep_t[lane]  = fsc_info_t[INFO_W*lane+INFO_REP];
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
      .fsc_snr_rep       (fsc_rep_t),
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

  // Descriptor table
  wire [PKD_DESC_N-1:0] fsc_erase_tab;
  wire fsc_out_fall;
  wire [3:0] fsc_last_mode;
  wire [31:0] fsc_mode_tab = reg_frame_page ? reg_dmap_cfg_p1[PKD_DMAP_MODE_MOD_LSB+:32]
      : reg_dmap_cfg_p0[PKD_DMAP_MODE_MOD_LSB+:32];

  pkd_fsc_desc #(
      .LANES(LANES)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_cnt_t(fsc_cnt_t),
      .fsc_mid_t(fsc_mid_t),
      .fsc_type_t(fsc_type_t),
      .fsc_info_t(fsc_info_t),
      .fsc_fnum_t(fsc_fnum_t),
      .fsc_state(fsc_state),
      .fsc_frame_start_s1(fsc_frame_start_s1),
      .fsc_frame_num(fsc_frame_num),
      .fsc_unlock(fsc_unlock),
      .fsc_try_start(fsc_try_start),
      .fsc_try_fail(fsc_try_fail),
      .fsc_car_hdr_valid(fsc_car_hdr_valid),
      .fsc_car_hdr_mode(fsc_car_hdr_mode),
      .fsc_car_hdr_erased(fsc_car_hdr_erased),
      .fsc_car_seg_valid(fsc_car_seg_valid),
      .fsc_car_seg_uw(fsc_car_seg_uw),
      .fsc_car_seg_desc(fsc_car_seg_desc),
      .fsc_car_seg_bad(fsc_car_seg_bad),
      .fsc_seg_on(fsc_seg_on_r),
      .reg_frame_page(reg_frame_page),
      .fsc_mode_tab(fsc_mode_tab),
      .dmap_frame_done(dmap_frame_done),
      .dmap_frame_desc(dmap_frame_desc),
      .seq_frame_untaken(seq_frame_untaken),
      .seq_untaken_desc(seq_untaken_desc),
      .fsc_out_fall(fsc_out_fall),
      .fsc_desc_tab(fsc_desc_tab),
      .fsc_seg_tab(fsc_seg_tab),
      .fsc_evt_seg_erase(fsc_evt_seg_erase),
      .fsc_drop_next(fsc_drop_next),
      .fsc_next_busy(fsc_next_busy),
      .fsc_erase_tab(fsc_erase_tab),
      .fsc_frame_start(fsc_frame_start),
      .fsc_frame_page(fsc_frame_page),
      .fsc_frame_untaken(fsc_frame_untaken),
      .fsc_untaken_page(fsc_untaken_page),
      .fsc_evt_frame_drop(fsc_evt_frame_drop),
      .fsc_last_mode(fsc_last_mode)
  );

  assign fsc_frame_safe = (fsc_state != PKD_FSC_STATE_LOCK) || fsc_frame_start_s1;

  // Delay the output so that the descriptor leads the first data symbol
  pkd_fsc_out #(
      .LANES(LANES)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .fsc_cnt_t    (fsc_cnt_t),
      .fsc_rot_i    (fsc_rot_i),
      .fsc_rot_q    (fsc_rot_q),
      .fsc_tag_t    (fsc_tag_t),
      .fsc_mid_t    (fsc_mid_t),
      .fsc_slip_t   (fsc_slip_t),
      .fsc_type_t   (fsc_type_t),
      .fsc_pos_t    (fsc_pos_t),
      .fsc_desc_t   (fsc_desc_t),
      .fsc_lock_t   (fsc_lock_t),
      .fsc_tent_t   (fsc_tent_t),
      .fsc_erase_tab(fsc_erase_tab),
      .fsc_t2_cnt   (fsc_t2_cnt),
      .fsc_t2_i     (fsc_t2_i),
      .fsc_t2_q     (fsc_t2_q),
      .fsc_t2_tag   (fsc_t2_tag),
      .fsc_t2_mid   (fsc_t2_mid),
      .fsc_t2_slip  (fsc_t2_slip),
      .fsc_t2_type  (fsc_t2_type),
      .fsc_t2_pos   (fsc_t2_pos),
      .fsc_t2_desc  (fsc_t2_desc),
      .fsc_lock     (fsc_lock),
      .fsc_tentative(fsc_tentative),
      .fsc_out_fall (fsc_out_fall)
  );

  // Front-end loop hold
  pkd_fsc_ref #(
      .LANES(LANES)
  ) u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsc_state        (fsc_state),
      .fsc_str_lock     (fsc_str_lock_r),
      .fsc_cnt_s1       (fsc_cnt_s1),
      .fsc_mid_s1       (fsc_mid_s1),
      .fsc_slip_s1      (fsc_slip_s1),
      .fsc_pos_s1       (fsc_pos_s1),
      .str_t2_at        (str_t2_at),
      .dec_map_from     (dec_map_from),
      .dec_map_base     (dec_map_base),
      .dec_map_stages   (dec_map_stages),
      .fe_ref_grp       (fe_ref_grp),
      .fsc_frame_len_r  (fsc_frame_len_r),
      .fsc_hdr_end_r    (fsc_hdr_end_r),
      .fsc_first_pilot_r(fsc_first_pilot_r),
      .fsc_period_r     (fsc_period_r),
      .fsc_pilot_len_r  (fsc_pilot_len_r),
      .reg_ref_hold     (reg_fsc_cfg[PKD_FSC_REF_HOLD_LSB]),
      .reg_ref_guard    (reg_fsc_cfg[PKD_FSC_REF_GUARD_LSB+:PKD_FSC_REF_GUARD_W]),
      .fsc_ref_hold     (fsc_ref_hold),
      .fsc_ref_grp      (fsc_ref_grp)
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
    !fsc_seg_on_r,
    fsc_car_fine_active,
    fsc_state
  };

endmodule
