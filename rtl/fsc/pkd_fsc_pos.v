// Frame flywheel, item tags and carrier phase

module pkd_fsc_pos (
    clk,
    rst_n,
    str_t2_cnt,
    str_t2_i,
    str_t2_q,
    str_t2_tag,
    str_t2_mid,
    str_t2_slip,
    fsc_uw_pat_r,
    fsc_uw_len_r,
    fsc_frame_len_r,
    fsc_pilot_len_r,
    fsc_pilot_spacing_r,
    fsc_hdr_end_r,
    fsc_hb1_r,
    fsc_hb2_r,
    fsc_hb3_r,
    fsc_period_r,
    fsc_first_pilot_r,
    fsc_uw_last_r,
    fsc_hdr_last_r,
    fsc_frame_last_r,
    fsc_half_r,
    fsc_state,
    fsc_epoch,
    fsc_acq_v,
    fsc_acq_abs,
    fsc_acq_ref,
    fsc_drop_next,
    fsc_car_omega,
    fsc_car_dtheta,
    fsc_car_dtheta_valid,
    fsc_sym_cnt,
    fsc_sym_i,
    fsc_sym_q,
    fsc_sym_erase,
    fsc_sym_tag,
    fsc_sym_pilot,
    fsc_frame_num,
    fsc_pos_reg,
    fsc_cnt_s1,
    fsc_i_s1,
    fsc_q_s1,
    fsc_phase_s1,
    fsc_tag_s1,
    fsc_mid_s1,
    fsc_slip_s1,
    fsc_type_s1,
    fsc_pos_s1,
    fsc_desc_s1,
    fsc_info_s1,
    fsc_lock_s1,
    fsc_fnum_s1,
    fsc_first_s1,
    fsc_final_s1,
    fsc_frame_start_s1
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fsc_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer SYM = (LANES + 1) / 2;
  localparam integer SYM_CNT_W = $clog2(SYM + 1);
  localparam integer INFO_W = 9;
  localparam integer INFO_LAST = 1;
  localparam integer TAG_W = 36;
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
  input wire [127:0] fsc_uw_pat_r;
  input wire [7:0] fsc_uw_len_r;
  input wire [15:0] fsc_frame_len_r;
  input wire [7:0] fsc_pilot_len_r;
  input wire [15:0] fsc_pilot_spacing_r;
  input wire [15:0] fsc_hdr_end_r;
  input wire [15:0] fsc_hb1_r;
  input wire [15:0] fsc_hb2_r;
  input wire [15:0] fsc_hb3_r;
  input wire [15:0] fsc_period_r;
  input wire [15:0] fsc_first_pilot_r;
  input wire [15:0] fsc_uw_last_r;
  input wire [15:0] fsc_hdr_last_r;
  input wire [15:0] fsc_frame_last_r;
  input wire [15:0] fsc_half_r;
  input wire [1:0] fsc_state;
  input wire [1:0] fsc_epoch;
  input wire fsc_acq_v;
  input wire [POS_W-1:0] fsc_acq_abs;
  input wire [POS_W-1:0] fsc_acq_ref;
  input wire fsc_drop_next;
  // The phase advances in half-symbol steps, so bit 0 of the frequency drops out
  // verilator lint_off UNUSEDSIGNAL
  input wire [31:0] fsc_car_omega;
  // verilator lint_on UNUSEDSIGNAL
  input wire [31:0] fsc_car_dtheta;
  input wire fsc_car_dtheta_valid;
  output reg [SYM_CNT_W-1:0] fsc_sym_cnt;
  output reg [SYM*16-1:0] fsc_sym_i;
  output reg [SYM*16-1:0] fsc_sym_q;
  output reg [SYM-1:0] fsc_sym_erase;
  output reg [SYM*TAG_W-1:0] fsc_sym_tag;
  output reg [2*SYM-1:0] fsc_sym_pilot;
  output reg [15:0] fsc_frame_num;
  output reg [POS_W-1:0] fsc_pos_reg;
  output reg [CNT_W-1:0] fsc_cnt_s1;
  output reg [LANES*16-1:0] fsc_i_s1;
  output reg [LANES*16-1:0] fsc_q_s1;
  output reg [LANES*16-1:0] fsc_phase_s1;
  output reg [LANES-1:0] fsc_tag_s1;
  output reg [LANES-1:0] fsc_mid_s1;
  output reg [2*LANES-1:0] fsc_slip_s1;
  output reg [2*LANES-1:0] fsc_type_s1;
  output reg [LANES*POS_W-1:0] fsc_pos_s1;
  output reg [4*LANES-1:0] fsc_desc_s1;
  output reg [LANES*INFO_W-1:0] fsc_info_s1;
  output reg fsc_lock_s1;
  output reg [15:0] fsc_fnum_s1;
  output reg fsc_first_s1;
  output reg fsc_final_s1;
  output wire fsc_frame_start_s1;

  integer l;
  integer k;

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
  reg [POS_W-1:0] fsc_abs_reg;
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
  reg [31:0] fsc_phase_reg;
  reg fsc_step_par;
  reg [10*32-1:0] fsc_mult_r;

  // Tag with the state and epoch of the flywheel in use
  // The flywheel takes an acquisition one clock after the lock state does, so the items of that
  // clock keep the previous state and epoch, which their positions belong to.
  reg [1:0] fsc_state_d;
  reg [1:0] fsc_tag_epoch;
  wire [1:0] fsc_tag_state = fsc_acq_v ? fsc_state_d : fsc_state;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_state_d   <= PKD_FSC_STATE_SEARCH;
      fsc_tag_epoch <= 2'd0;
    end else begin
      fsc_state_d <= fsc_state;
      if (fsc_acq_v) begin
        fsc_tag_epoch <= fsc_epoch;
      end
    end
  end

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
  reg fsc_rep;
  reg [1:0] fsc_hbit;
  wire fsc_sync = (fsc_tag_state != PKD_FSC_STATE_SEARCH);
  wire fsc_pilot_en = (fsc_pilot_len_r != 8'd0);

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
    fsc_rep = 1'b0;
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

        // Mark an inserted item, which repeats the position before it. It belongs to no block,
        // so it can neither close a block again nor add to its sums. It keeps the type of the
        // item it repeats, because the pilot bounds move on once the flywheel passes a block end.
        fsc_rep = (fsc_slip_s0[2*l+:2] == PKD_SLIP_INSERT);
        if (fsc_rep && (fsc_p == fsc_run_pos)) begin
          fsc_ty = fsc_run_type;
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
          fsc_rep,
          fsc_step_par,
          fsc_hbit,
          fsc_uw_pat_r[fsc_p[6:0]],
          (fsc_p >= fsc_half_r) && (fsc_p < {fsc_half_r[14:0], 1'b0}),
          (fsc_p < fsc_half_r),
          fsc_last && !fsc_rep,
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
  // A pilot pair is a clean, unslipped pilot symbol whose on-time predecessor is one too, so that
  // its differential product belongs to one pilot block of the flywheel in use.
  reg [7:0] fsc_clean_cnt;
  reg [7:0] fsc_clean_run;
  reg [POS_W-1:0] fsc_sym_abs;
  reg fsc_pil_prev;
  reg fsc_pil_run;
  reg fsc_pil_ok;
  reg [1:0] fsc_pil_mark;

  always @(*) begin
    fsc_sym_cnt = {SYM_CNT_W{1'b0}};
    fsc_sym_i = {SYM * 16{1'b0}};
    fsc_sym_q = {SYM * 16{1'b0}};
    fsc_sym_erase = {SYM{1'b0}};
    fsc_sym_tag = {SYM * TAG_W{1'b0}};
    fsc_sym_pilot = {2 * SYM{1'b0}};
    fsc_clean_run = fsc_clean_cnt;
    fsc_pil_run = fsc_pil_prev;
    fsc_pil_ok = 1'b0;
    fsc_pil_mark = 2'b00;
    for (l = 0; l < LANES; l = l + 1) begin
      if (fsc_on[l]) begin
        if (fsc_tag_s0[l]) begin
          fsc_clean_run = 8'd0;
        end else if (fsc_clean_run != 8'hFF) begin
          fsc_clean_run = fsc_clean_run + 8'd1;
        end
        fsc_pil_ok = (fsc_type_c[2*l+:2] == PKD_TYPE_PILOT) && !fsc_tag_s0[l]
            && (fsc_slip_s0[2*l+:2] == PKD_SLIP_NONE);
        fsc_pil_mark = {
          (fsc_type_c[2*l+:2] == PKD_TYPE_PILOT) && fsc_info_c[INFO_W*l+INFO_LAST],
          fsc_pil_ok && fsc_pil_run
        };
        fsc_pil_run = fsc_pil_ok;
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
              fsc_tag_epoch,
              fsc_pos_c[POS_W*l+:POS_W],
              fsc_sym_abs
            };
            fsc_sym_pilot[2*k+:2] = fsc_pil_mark;
          end
        end
        fsc_sym_cnt = fsc_sym_cnt + 1'b1;
      end
    end
  end

  // Count clean symbols since the last erasure
  // A placed flywheel starts its pairs afresh, because the item before it was typed by the old one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_clean_cnt <= 8'd0;
      fsc_pil_prev  <= 1'b0;
    end else begin
      fsc_clean_cnt <= fsc_clean_run;
      fsc_pil_prev  <= fsc_pil_run && !fsc_acq_v;
    end
  end

  // Advance the flywheel
  wire [POS_W-1:0] fsc_abs_next = fsc_abs_reg + {{(POS_W - CUM_W) {1'b0}}, fsc_cum_total};
  wire [CUM_W:0] fsc_cum_next = {1'b0, fsc_cum_total} + 1'b1;
  wire [POS_W-1:0] fsc_pos_step = fsc_cand[POS_W*fsc_cum_next+:POS_W];
  wire fsc_wrap = fsc_cand_dframe[2*fsc_cum_next];
  wire [CNT_W-1:0] fsc_cnt_m1 = fsc_cnt_s0 - 1'b1;

  // Place the acquired window's last symbol at UW_LEN - 1
  // A backup taken in confirm lies up to a frame before the result that took it, so its next
  // frame may have begun. The distance is summed from the gap to that result and the few symbols
  // since, each exact in 16 bits, and both candidates of the position are formed from registers
  // before the steps of the clock are added.
  localparam integer DIST_W = POS_W + 2;
  wire [DIST_W-1:0] fsc_acq_base = {2'b00, fsc_acq_ref - fsc_acq_abs}
      + {2'b00, fsc_abs_reg - fsc_acq_ref} + {2'b00, fsc_uw_last_r};
  wire [DIST_W-1:0] fsc_acq_base_m = fsc_acq_base - {2'b00, fsc_frame_len_r};
  wire [POS_W-1:0] fsc_acq_dist = fsc_acq_base[POS_W-1:0] + {{(POS_W - CUM_W) {1'b0}}, fsc_cum_total};
  wire [DIST_W-1:0] fsc_acq_dist_m = fsc_acq_base_m + {{(DIST_W - CUM_W) {1'b0}}, fsc_cum_total};
  wire fsc_acq_wrap = !fsc_acq_dist_m[DIST_W-1];
  wire [POS_W-1:0] fsc_acq_pos = fsc_acq_wrap ? fsc_acq_dist_m[POS_W-1:0] : fsc_acq_dist[POS_W-1:0];
  wire [POS_W-1:0] fsc_pos_next = fsc_acq_v ? fsc_acq_pos : fsc_pos_step;
  assign fsc_frame_start_s1 = fsc_wrap && !fsc_acq_v;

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
      if (fsc_acq_v) begin
        fsc_frame_num <= fsc_frame_num + (fsc_acq_wrap ? 16'd2 : 16'd1);
      end else if (fsc_wrap) begin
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
      fsc_slip_s1[2*k+:2] <= (fsc_drop_c[k] && (k < fsc_cnt_s0)
          && (fsc_tag_state == PKD_FSC_STATE_LOCK))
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
      fsc_lock_s1 <= (fsc_tag_state == PKD_FSC_STATE_LOCK);
    end
  end

  // Mark the pilot block of the clock as the frame's first or last complete one
  // The flags come from the block bounds alone, off the path of the item positions. A clock holds
  // pilot items of one block at most, because PILOT_SPACING is at least 8.
  wire [16:0] fsc_pen_w = {1'b0, fsc_pen};
  wire [16:0] fsc_frame_len_w = {1'b0, fsc_frame_len_r};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_first_s1 <= 1'b0;
      fsc_final_s1 <= 1'b0;
    end else begin
      fsc_first_s1 <= (fsc_pst == fsc_first_pilot_r);
      fsc_final_s1 <= (fsc_pen_w <= fsc_frame_len_w)
          && (fsc_pen_w + {1'b0, fsc_period_r} > fsc_frame_len_w);
    end
  end

endmodule
