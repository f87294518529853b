// Pilot-aided carrier loop and header vote

module pkd_fsc_car (
    clk,
    rst_n,
    fsc_car_cnt,
    fsc_car_i,
    fsc_car_q,
    fsc_car_tag,
    fsc_car_mid,
    fsc_car_type,
    fsc_car_info,
    fsc_car_desc,
    fsc_car_lock,
    fsc_car_uw_good,
    fsc_car_kp,
    fsc_car_ki,
    fsc_car_fll_shift,
    fsc_car_fll_log2h,
    fsc_car_slip_thresh,
    fsc_car_seg_thresh,
    fsc_car_hold,
    fsc_car_freq_en,
    fsc_car_coarse_valid,
    fsc_car_coarse_switch,
    fsc_car_coarse,
    fsc_car_pilot_len,
    fsc_car_fine_en,
    fsc_car_fine_uw_log2,
    fsc_car_fine_pilot_log2,
    fsc_car_fine_pilot_en,
    fsc_car_hdr_lag,
    fsc_car_period,
    fsc_car_pair_lag,
    fsc_car_first,
    fsc_car_final,
    fsc_car_uw_phase,
    fsc_car_uw_phase_v,
    fsc_car_pil_phase,
    fsc_car_pil_phase_v,
    fsc_car_first_pilot,
    fsc_car_frame_len,
    fsc_car_nco_pos,
    fsc_car_uw_landed,
    fsc_car_shd_valid,
    fsc_car_shd_ok,
    fsc_car_shd_uw_i,
    fsc_car_shd_uw_q,
    fsc_car_shd_plus_i,
    fsc_car_shd_plus_q,
    fsc_car_shd_h1_i,
    fsc_car_shd_h1_q,
    fsc_car_shd_h2_i,
    fsc_car_shd_h2_q,
    fsc_car_shd_hdr_i,
    fsc_car_shd_hdr_q,
    fsc_car_shd_phase,
    fsc_car_fine_active,
    fsc_car_omega,
    fsc_car_dtheta,
    fsc_car_dtheta_valid,
    fsc_car_land_step,
    fsc_car_land_valid,
    fsc_car_hdr_valid,
    fsc_car_hdr_mode,
    fsc_car_hdr_erased,
    fsc_car_phase_err,
    fsc_car_evt_slip,
    fsc_car_seg_valid,
    fsc_car_seg_uw,
    fsc_car_seg_desc,
    fsc_car_seg_bad,
    fsc_car_aux_valid,
    fsc_car_aux_x,
    fsc_car_aux_y,
    fsc_car_aux_tag,
    fsc_car_aux_ang_valid,
    fsc_car_aux_ang,
    fsc_car_aux_ang_tag
);

  parameter integer LANES = 4;
  parameter integer AUX_TAG_W = 16;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer INFO_W = 9;
  localparam integer ACC_W = 24;
  localparam [2:0] KIND_UW = 3'd0;
  localparam [2:0] KIND_HALF1 = 3'd1;
  localparam [2:0] KIND_HALF2 = 3'd2;
  localparam [2:0] KIND_PILOT = 3'd3;
  localparam [2:0] KIND_HDR = 3'd4;
  localparam [2:0] KIND_PLUS = 3'd5;
  localparam integer RUN_W = 2;
  localparam integer VEC_TAG_W = 10 + RUN_W + PKD_DESC_IDX_W;
  localparam integer TAG_LOCK = 3;
  localparam integer TAG_OK = 4;
  localparam integer TAG_USE = 5;
  // The half words carry the coarse-load flag in the position of the use flag
  localparam integer TAG_LOADED = TAG_USE;
  localparam integer TAG_PAR = 6;
  localparam integer TAG_FIRST = 7;
  localparam integer TAG_FINAL = 8;
  localparam integer TAG_SHD = 9;
  localparam integer TAG_RUN = 10;
  localparam integer TAG_DESC = TAG_RUN + RUN_W;
  localparam integer PAIR_LAG_W = 18;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_car_cnt;
  input wire [LANES*16-1:0] fsc_car_i;
  input wire [LANES*16-1:0] fsc_car_q;
  input wire [LANES-1:0] fsc_car_tag;
  input wire [LANES-1:0] fsc_car_mid;
  input wire [2*LANES-1:0] fsc_car_type;
  input wire [LANES*INFO_W-1:0] fsc_car_info;
  input wire [LANES*PKD_DESC_IDX_W-1:0] fsc_car_desc;
  input wire fsc_car_lock;
  input wire fsc_car_uw_good;
  input wire [15:0] fsc_car_kp;
  input wire [15:0] fsc_car_ki;
  input wire [3:0] fsc_car_fll_shift;
  input wire [2:0] fsc_car_fll_log2h;
  input wire [15:0] fsc_car_slip_thresh;
  input wire [15:0] fsc_car_seg_thresh;
  input wire fsc_car_hold;
  input wire fsc_car_freq_en;
  input wire fsc_car_coarse_valid;
  input wire fsc_car_coarse_switch;
  input wire [15:0] fsc_car_coarse;
  input wire [7:0] fsc_car_pilot_len;
  input wire fsc_car_fine_en;
  input wire [1:0] fsc_car_fine_uw_log2;
  input wire [1:0] fsc_car_fine_pilot_log2;
  input wire fsc_car_fine_pilot_en;
  input wire [7:0] fsc_car_hdr_lag;
  input wire [16:0] fsc_car_period;
  input wire [PAIR_LAG_W-1:0] fsc_car_pair_lag;
  input wire fsc_car_first;
  input wire fsc_car_final;
  input wire [15:0] fsc_car_uw_phase;
  input wire fsc_car_uw_phase_v;
  input wire [15:0] fsc_car_pil_phase;
  input wire fsc_car_pil_phase_v;
  input wire [15:0] fsc_car_first_pilot;
  input wire [15:0] fsc_car_frame_len;
  input wire [15:0] fsc_car_nco_pos;
  input wire fsc_car_uw_landed;
  input wire fsc_car_shd_valid;
  input wire fsc_car_shd_ok;
  input wire [ACC_W-1:0] fsc_car_shd_uw_i;
  input wire [ACC_W-1:0] fsc_car_shd_uw_q;
  input wire [ACC_W-1:0] fsc_car_shd_plus_i;
  input wire [ACC_W-1:0] fsc_car_shd_plus_q;
  input wire [ACC_W-1:0] fsc_car_shd_h1_i;
  input wire [ACC_W-1:0] fsc_car_shd_h1_q;
  input wire [ACC_W-1:0] fsc_car_shd_h2_i;
  input wire [ACC_W-1:0] fsc_car_shd_h2_q;
  input wire [ACC_W-1:0] fsc_car_shd_hdr_i;
  input wire [ACC_W-1:0] fsc_car_shd_hdr_q;
  input wire [15:0] fsc_car_shd_phase;
  output wire fsc_car_fine_active;
  output reg [31:0] fsc_car_omega;
  output reg [31:0] fsc_car_dtheta;
  output reg fsc_car_dtheta_valid;
  output wire [31:0] fsc_car_land_step;
  output wire fsc_car_land_valid;
  output reg fsc_car_hdr_valid;
  output reg [3:0] fsc_car_hdr_mode;
  output reg fsc_car_hdr_erased;
  output reg [15:0] fsc_car_phase_err;
  output reg fsc_car_evt_slip;
  output reg fsc_car_seg_valid;
  output reg fsc_car_seg_uw;
  output reg [PKD_DESC_IDX_W-1:0] fsc_car_seg_desc;
  output reg fsc_car_seg_bad;
  input wire fsc_car_aux_valid;
  input wire [15:0] fsc_car_aux_x;
  input wire [15:0] fsc_car_aux_y;
  input wire [AUX_TAG_W-1:0] fsc_car_aux_tag;
  output wire fsc_car_aux_ang_valid;
  output wire [15:0] fsc_car_aux_ang;
  output wire [AUX_TAG_W-1:0] fsc_car_aux_ang_tag;

  integer b;

  // Sum the blocks of the clock and snapshot the closed ones
  wire signed [ACC_W-1:0] fsc_car_su_i;
  wire signed [ACC_W-1:0] fsc_car_su_q;
  // Only the top bits of the magnitude sum are compared
  // verilator lint_off UNUSEDSIGNAL
  wire [ACC_W-1:0] fsc_car_su_a;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ACC_W-1:0] fsc_car_plus_i;
  wire signed [ACC_W-1:0] fsc_car_plus_q;
  wire fsc_car_plus_ok;
  wire signed [ACC_W-1:0] fsc_car_s1_i;
  wire signed [ACC_W-1:0] fsc_car_s1_q;
  wire signed [ACC_W-1:0] fsc_car_s2_i;
  wire signed [ACC_W-1:0] fsc_car_s2_q;
  wire signed [ACC_W-1:0] fsc_car_sp_i;
  wire signed [ACC_W-1:0] fsc_car_sp_q;
  wire [4*ACC_W-1:0] fsc_car_sh_i;
  wire [4*ACC_W-1:0] fsc_car_sh_q;
  wire fsc_car_su_ok;
  wire fsc_car_sf_ok;
  wire fsc_car_sp_ok;
  wire fsc_car_sp_use;
  wire fsc_car_sp_par;
  wire fsc_car_sp_first;
  wire fsc_car_sp_final;
  wire fsc_car_snap_lock;
  wire fsc_car_uw_snap_v;
  wire fsc_car_pil_snap_v;
  wire fsc_car_hdr_snap_v;
  wire fsc_car_su_fresh;
  wire fsc_car_sf_loaded;
  wire [3:0] fsc_car_sh_seen;
  wire [3:0] fsc_car_sh_tag;
  reg [3:0] fsc_car_quiet;
  wire [31:0] fsc_car_omega_next;
  wire fsc_car_start = fsc_car_coarse_valid && !fsc_car_hold;

  pkd_fsc_acc #(
      .LANES(LANES)
  ) u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_acc_cnt(fsc_car_cnt),
      .fsc_acc_i(fsc_car_i),
      .fsc_acc_q(fsc_car_q),
      .fsc_acc_tag(fsc_car_tag),
      .fsc_acc_mid(fsc_car_mid),
      .fsc_acc_type(fsc_car_type),
      .fsc_acc_info(fsc_car_info),
      .fsc_acc_lock(fsc_car_lock),
      .fsc_acc_pilot_len(fsc_car_pilot_len),
      .fsc_acc_quiet(fsc_car_quiet),
      .fsc_acc_freq_step(fsc_car_omega_next != fsc_car_omega),
      .fsc_acc_load(fsc_car_start),
      .fsc_acc_first(fsc_car_first),
      .fsc_acc_final(fsc_car_final),
      .fsc_acc_su_i(fsc_car_su_i),
      .fsc_acc_su_q(fsc_car_su_q),
      .fsc_acc_su_a(fsc_car_su_a),
      .fsc_acc_plus_i(fsc_car_plus_i),
      .fsc_acc_plus_q(fsc_car_plus_q),
      .fsc_acc_s1_i(fsc_car_s1_i),
      .fsc_acc_s1_q(fsc_car_s1_q),
      .fsc_acc_s2_i(fsc_car_s2_i),
      .fsc_acc_s2_q(fsc_car_s2_q),
      .fsc_acc_sp_i(fsc_car_sp_i),
      .fsc_acc_sp_q(fsc_car_sp_q),
      .fsc_acc_sh_i(fsc_car_sh_i),
      .fsc_acc_sh_q(fsc_car_sh_q),
      .fsc_acc_su_ok(fsc_car_su_ok),
      .fsc_acc_plus_ok(fsc_car_plus_ok),
      .fsc_acc_sf_ok(fsc_car_sf_ok),
      .fsc_acc_sp_ok(fsc_car_sp_ok),
      .fsc_acc_sp_use(fsc_car_sp_use),
      .fsc_acc_sp_par(fsc_car_sp_par),
      .fsc_acc_sp_first(fsc_car_sp_first),
      .fsc_acc_sp_final(fsc_car_sp_final),
      .fsc_acc_snap_lock(fsc_car_snap_lock),
      .fsc_acc_uw_snap_v(fsc_car_uw_snap_v),
      .fsc_acc_pil_snap_v(fsc_car_pil_snap_v),
      .fsc_acc_hdr_snap_v(fsc_car_hdr_snap_v),
      .fsc_acc_su_fresh(fsc_car_su_fresh),
      .fsc_acc_sf_loaded(fsc_car_sf_loaded),
      .fsc_acc_sh_seen(fsc_car_sh_seen),
      .fsc_acc_sh_tag(fsc_car_sh_tag)
  );

  // Note the frame of the unique word and of the pilot block passing the tap
  // The next frame's first pilot block comes at least 22 clocks after the last one of a frame,
  // so the noted index still names the frame of every pilot block waiting for the CORDIC.
  reg [PKD_DESC_IDX_W-1:0] fsc_car_uw_desc;
  reg [PKD_DESC_IDX_W-1:0] fsc_car_pil_desc;
  reg [PKD_DESC_IDX_W-1:0] fsc_car_tap_desc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_uw_desc  <= {PKD_DESC_IDX_W{1'b0}};
      fsc_car_pil_desc <= {PKD_DESC_IDX_W{1'b0}};
      fsc_car_tap_desc <= {PKD_DESC_IDX_W{1'b0}};
    end else begin
      for (b = 0; b < LANES; b = b + 1) begin
        if ((b < fsc_car_cnt) && !fsc_car_mid[b]) begin
          fsc_car_tap_desc <= fsc_car_desc[PKD_DESC_IDX_W*b+:PKD_DESC_IDX_W];
        end
        if ((b < fsc_car_cnt) && !fsc_car_mid[b] && (fsc_car_type[2*b+:2] == PKD_TYPE_UW)) begin
          fsc_car_uw_desc <= fsc_car_desc[PKD_DESC_IDX_W*b+:PKD_DESC_IDX_W];
        end
        if ((b < fsc_car_cnt) && !fsc_car_mid[b] && (fsc_car_type[2*b+:2] == PKD_TYPE_PILOT)) begin
          fsc_car_pil_desc <= fsc_car_desc[PKD_DESC_IDX_W*b+:PKD_DESC_IDX_W];
        end
      end
    end
  end

  // Feed the angle CORDIC, whole unique word first, then its two halves and its +1 symbols, then
  // the header
  reg [2:0] fsc_car_uw_seq;
  reg fsc_car_pil_pend;
  reg fsc_car_hdr_pend;
  reg signed [ACC_W-1:0] fsc_car_sy_i;
  reg signed [ACC_W-1:0] fsc_car_sy_q;
  reg fsc_car_vec_v;
  reg signed [ACC_W-1:0] fsc_car_vec_x;
  reg signed [ACC_W-1:0] fsc_car_vec_y;
  reg [VEC_TAG_W-1:0] fsc_car_vec_tag;
  wire fsc_car_fine_word;
  reg [2:0] fsc_car_shd_seq;
  reg [RUN_W-1:0] fsc_car_run;
  reg [PKD_DESC_IDX_W-1:0] fsc_car_shd_desc;
  reg [5*ACC_W-1:0] fsc_car_shd_x;
  reg [5*ACC_W-1:0] fsc_car_shd_y;
  reg fsc_car_shd_plus_ok;
  wire [2:0] fsc_car_shd_at = fsc_car_shd_seq - 3'd1;
  wire [2:0] fsc_car_shd_kind = (fsc_car_shd_seq == 3'd5) ? KIND_HDR
      : (fsc_car_shd_seq == 3'd4) ? KIND_PLUS : fsc_car_shd_at;

  always @(*) begin
    fsc_car_vec_v = 1'b0;
    fsc_car_vec_x = fsc_car_su_i;
    fsc_car_vec_y = fsc_car_su_q;
    fsc_car_vec_tag = {
      fsc_car_uw_desc,
      {RUN_W{1'b0}},
      4'b0000,
      fsc_car_su_fresh,
      fsc_car_su_ok,
      fsc_car_snap_lock,
      KIND_UW
    };
    case (fsc_car_uw_seq)
      // Feed a word without a usable item as well, so that the segment check sees every word
      3'd1: begin
        fsc_car_vec_v = 1'b1;
      end
      3'd2: begin
        fsc_car_vec_v = fsc_car_sf_ok;
        fsc_car_vec_x = fsc_car_s1_i;
        fsc_car_vec_y = fsc_car_s1_q;
        fsc_car_vec_tag = {
          fsc_car_uw_desc, {RUN_W{1'b0}}, 5'b00000, fsc_car_sf_ok, fsc_car_snap_lock, KIND_HALF1
        };
      end
      3'd3: begin
        fsc_car_vec_v = fsc_car_sf_ok;
        fsc_car_vec_x = fsc_car_s2_i;
        fsc_car_vec_y = fsc_car_s2_q;
        fsc_car_vec_tag = {
          fsc_car_uw_desc,
          fsc_car_run,
          4'b0000,
          fsc_car_sf_loaded,
          fsc_car_sf_ok,
          fsc_car_snap_lock,
          KIND_HALF2
        };
      end
      // Send the +1 symbols only for a word that reaches the fine stage
      3'd4: begin
        fsc_car_vec_v = fsc_car_su_ok;
        fsc_car_vec_x = fsc_car_plus_i;
        fsc_car_vec_y = fsc_car_plus_q;
        fsc_car_vec_tag = {
          fsc_car_uw_desc, {RUN_W{1'b0}}, 5'b00000, fsc_car_plus_ok, fsc_car_snap_lock, KIND_PLUS
        };
      end
      default: begin
        if (fsc_car_hdr_pend) begin
          fsc_car_vec_v = 1'b1;
          fsc_car_vec_x = fsc_car_sy_i;
          fsc_car_vec_y = fsc_car_sy_q;
          fsc_car_vec_tag = {
            fsc_car_uw_desc, {RUN_W{1'b0}}, 5'b00000, 1'b1, fsc_car_snap_lock, KIND_HDR
          };
        end else if (fsc_car_pil_pend || (fsc_car_shd_seq == 3'd0)) begin
          fsc_car_vec_v = fsc_car_pil_pend;
          fsc_car_vec_x = fsc_car_sp_i;
          fsc_car_vec_y = fsc_car_sp_q;
          fsc_car_vec_tag = {
            fsc_car_pil_desc,
            {RUN_W{1'b0}},
            1'b0,
            fsc_car_sp_final,
            fsc_car_sp_first,
            fsc_car_sp_par,
            fsc_car_sp_use,
            fsc_car_sp_ok,
            fsc_car_snap_lock,
            KIND_PILOT
          };
        end else begin
          fsc_car_vec_v = 1'b1;
          fsc_car_vec_x = fsc_car_shd_x[ACC_W*fsc_car_shd_at+:ACC_W];
          fsc_car_vec_y = fsc_car_shd_y[ACC_W*fsc_car_shd_at+:ACC_W];
          fsc_car_vec_tag = {
            fsc_car_shd_desc,
            fsc_car_run,
            4'b1000,
            1'b1,
            (fsc_car_shd_kind != KIND_PLUS) || fsc_car_shd_plus_ok,
            1'b0,
            fsc_car_shd_kind
          };
        end
      end
    endcase
  end

  // Hold the answer of a backup's own measurement for the CORDIC
  // Its five sums go after every pending block, so the blocks keep their timing, and their tag
  // keeps them out of the loop, the segment check and the header vote.
  wire fsc_car_shd_take;
  wire fsc_car_shd_issue = (fsc_car_shd_seq != 3'd0) && (fsc_car_uw_seq == 3'd0)
      && !fsc_car_hdr_pend && !fsc_car_pil_pend && !fsc_car_aux_valid;
  reg [15:0] fsc_car_shd_ph;

  // Count the coarse loads and tag the answer's requests with the count
  // A coarse load cancels the requests still queued, and the results of those already in the
  // CORDIC come back with an older count and are dropped, so an answer never reaches the stage
  // of a later load. An answer in the clock of a load belongs to that load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_run <= {RUN_W{1'b0}};
    end else if (fsc_car_start) begin
      fsc_car_run <= fsc_car_run + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_shd_seq  <= 3'd0;
      fsc_car_shd_desc <= {PKD_DESC_IDX_W{1'b0}};
      fsc_car_shd_ph   <= 16'd0;
    end else if (fsc_car_shd_take) begin
      fsc_car_shd_seq  <= 3'd1;
      fsc_car_shd_desc <= fsc_car_tap_desc;
      fsc_car_shd_ph   <= fsc_car_shd_phase;
    end else if (fsc_car_start) begin
      fsc_car_shd_seq <= 3'd0;
    end else if (fsc_car_shd_issue) begin
      fsc_car_shd_seq <= (fsc_car_shd_seq == 3'd5) ? 3'd0 : (fsc_car_shd_seq + 3'd1);
    end
  end

  always @(posedge clk) begin
    if (fsc_car_shd_take) begin
      fsc_car_shd_x <= {
        fsc_car_shd_hdr_i, fsc_car_shd_plus_i, fsc_car_shd_h2_i, fsc_car_shd_h1_i, fsc_car_shd_uw_i
      };
      fsc_car_shd_y <= {
        fsc_car_shd_hdr_q, fsc_car_shd_plus_q, fsc_car_shd_h2_q, fsc_car_shd_h1_q, fsc_car_shd_uw_q
      };
      fsc_car_shd_plus_ok <= (fsc_car_shd_plus_i != {ACC_W{1'b0}})
          || (fsc_car_shd_plus_q != {ACC_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_uw_seq   <= 3'd0;
      fsc_car_pil_pend <= 1'b0;
    end else begin
      if (fsc_car_uw_snap_v) begin
        fsc_car_uw_seq <= 3'd1;
      end else if ((fsc_car_uw_seq != 3'd0) && !fsc_car_aux_valid) begin
        fsc_car_uw_seq <= (fsc_car_uw_seq == 3'd4) ? 3'd0 : (fsc_car_uw_seq + 3'd1);
      end
      if (fsc_car_pil_snap_v) begin
        fsc_car_pil_pend <= 1'b1;
      end else if ((fsc_car_uw_seq == 3'd0) && !fsc_car_hdr_pend && !fsc_car_aux_valid) begin
        fsc_car_pil_pend <= 1'b0;
      end
    end
  end

  // Share the CORDIC with the correlator
  // The correlator asks while the unit searches, when the blocks are idle except for the few clocks
  // after a loss of lock, and once when a backup candidate replaces a rejected one. Its request goes
  // first and the block sequence waits a clock, so that no coarse angle is lost. A 16-bit input
  // sign-extended to the wider datapath keeps exactly the angle of a narrow CORDIC, because the
  // iterations cannot overflow either.
  localparam integer SHARE_TAG_W = AUX_TAG_W + 1;
  wire fsc_car_share_v = fsc_car_vec_v || fsc_car_aux_valid;
  wire signed [ACC_W-1:0] fsc_car_share_x = fsc_car_aux_valid
      ? {{(ACC_W - 16) {fsc_car_aux_x[15]}}, fsc_car_aux_x} : fsc_car_vec_x;
  wire signed [ACC_W-1:0] fsc_car_share_y = fsc_car_aux_valid
      ? {{(ACC_W - 16) {fsc_car_aux_y[15]}}, fsc_car_aux_y} : fsc_car_vec_y;
  wire [SHARE_TAG_W-1:0] fsc_car_share_tag = fsc_car_aux_valid ? {1'b1, fsc_car_aux_tag}
      : {1'b0, {(AUX_TAG_W - VEC_TAG_W) {1'b0}}, fsc_car_vec_tag};
  wire fsc_car_share_out_v;
  wire [15:0] fsc_car_ang;
  wire [SHARE_TAG_W-1:0] fsc_car_share_out_tag;

  pkd_fsc_vec #(
      .W_IN (ACC_W),
      .TAG_W(SHARE_TAG_W)
  ) u_vec (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_vec_valid(fsc_car_share_v),
      .fsc_vec_x(fsc_car_share_x),
      .fsc_vec_y(fsc_car_share_y),
      .fsc_vec_tag(fsc_car_share_tag),
      .fsc_vec_out_valid(fsc_car_share_out_v),
      .fsc_vec_angle(fsc_car_ang),
      .fsc_vec_out_tag(fsc_car_share_out_tag)
  );

  wire fsc_car_ang_v = fsc_car_share_out_v && !fsc_car_share_out_tag[AUX_TAG_W];
  wire [VEC_TAG_W-1:0] fsc_car_ang_tag = fsc_car_share_out_tag[VEC_TAG_W-1:0];
  wire fsc_car_ang_shd = fsc_car_ang_tag[TAG_SHD];
  wire fsc_car_ang_m = fsc_car_ang_v && !fsc_car_ang_shd;
  wire fsc_car_ang_stale = fsc_car_ang_shd && (fsc_car_ang_tag[TAG_RUN+:RUN_W] != fsc_car_run);

  assign fsc_car_aux_ang_valid = fsc_car_share_out_v && fsc_car_share_out_tag[AUX_TAG_W];
  assign fsc_car_aux_ang = fsc_car_ang;
  assign fsc_car_aux_ang_tag = fsc_car_share_out_tag[AUX_TAG_W-1:0];

  // Fine frequency stage between acquisition and tracking
  // A unique word without a usable item reaches only the segment check
  wire fsc_car_uw_empty = (fsc_car_ang_tag[2:0] == KIND_UW) && !fsc_car_ang_tag[TAG_OK];
  reg [15:0] fsc_car_half1;
  reg [15:0] fsc_car_shd_half1;
  wire [15:0] fsc_car_ferr = fsc_car_ang - (fsc_car_ang_shd ? fsc_car_shd_half1 : fsc_car_half1);
  wire fsc_car_fine_on;
  wire [31:0] fsc_car_fine_dw;
  wire fsc_car_fine_dw_v;
  wire fsc_car_fine_anchor;
  // Centre of the first pilot block of a frame, in half symbols
  wire [16:0] fsc_car_pil_centre = {fsc_car_first_pilot, 1'b0} + {9'd0, fsc_car_pilot_len} - 17'd1;

  pkd_fsc_fine u_fine (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fsc_fine_en         (fsc_car_fine_en),
      .fsc_fine_uw_log2    (fsc_car_fine_uw_log2),
      .fsc_fine_pilot_log2 (fsc_car_fine_pilot_log2),
      .fsc_fine_pilot_en   (fsc_car_fine_pilot_en),
      .fsc_fine_log2h      (fsc_car_fll_log2h),
      .fsc_fine_hdr_lag    (fsc_car_hdr_lag),
      .fsc_fine_period     (fsc_car_period),
      .fsc_fine_pair_lag   (fsc_car_pair_lag),
      .fsc_fine_start      (fsc_car_start),
      .fsc_fine_switch     (fsc_car_coarse_switch),
      .fsc_fine_shd_valid  (fsc_car_shd_valid),
      .fsc_fine_shd_ok     (fsc_car_shd_ok),
      .fsc_fine_shd_phase  (fsc_car_shd_ph),
      .fsc_fine_shd_desc   (fsc_car_shd_desc),
      .fsc_fine_ang_valid  (fsc_car_ang_v && !fsc_car_uw_empty && !fsc_car_ang_stale),
      .fsc_fine_ang        (fsc_car_ang),
      .fsc_fine_kind       (fsc_car_ang_tag[2:0]),
      .fsc_fine_ok         (fsc_car_ang_tag[TAG_OK]),
      .fsc_fine_use        (fsc_car_ang_tag[TAG_USE]),
      .fsc_fine_par        (fsc_car_ang_tag[TAG_PAR]),
      .fsc_fine_first      (fsc_car_ang_tag[TAG_FIRST]),
      .fsc_fine_final      (fsc_car_ang_tag[TAG_FINAL]),
      .fsc_fine_shd        (fsc_car_ang_shd),
      .fsc_fine_desc       (fsc_car_ang_tag[TAG_DESC+:PKD_DESC_IDX_W]),
      .fsc_fine_uw_good    (fsc_car_uw_good),
      .fsc_fine_ferr       (fsc_car_ferr),
      .fsc_fine_uw_phase   (fsc_car_uw_phase),
      .fsc_fine_uw_phase_v (fsc_car_uw_phase_v),
      .fsc_fine_pil_phase  (fsc_car_pil_phase),
      .fsc_fine_pil_phase_v(fsc_car_pil_phase_v),
      .fsc_fine_omega      (fsc_car_omega),
      .fsc_fine_car_hold   (fsc_car_hold),
      .fsc_fine_pil_centre (fsc_car_pil_centre),
      .fsc_fine_frame_len  (fsc_car_frame_len),
      .fsc_fine_nco_pos    (fsc_car_nco_pos),
      .fsc_fine_active     (fsc_car_fine_on),
      .fsc_fine_word       (fsc_car_fine_word),
      .fsc_fine_anchor     (fsc_car_fine_anchor),
      .fsc_fine_shd_take   (fsc_car_shd_take),
      .fsc_fine_dw         (fsc_car_fine_dw),
      .fsc_fine_dw_valid   (fsc_car_fine_dw_v),
      .fsc_fine_land_step  (fsc_car_land_step),
      .fsc_fine_land_valid (fsc_car_land_valid)
  );

  assign fsc_car_fine_active = fsc_car_fine_on;

  // Re-anchor the phase at the first block after a fine stage that ended without its second
  // step, because the phase has then run free while the stage measured
  reg fsc_car_fine_was;
  reg fsc_car_fine_set;
  reg fsc_car_anchor;
  reg fsc_car_skip_uw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_fine_was <= 1'b0;
    end else begin
      fsc_car_fine_was <= fsc_car_fine_on;
    end
  end

  // Form the loop corrections
  // A unique word counts only when the correlator found it where the flywheel expected it.
  // While the fine stage runs, only the unique word moves the phase and nothing moves the
  // frequency, so that its differential angles see one frequency and no phase step.
  wire fsc_car_is_uw = fsc_car_ang_m && fsc_car_ang_tag[TAG_OK] && (fsc_car_ang_tag[2:0] == KIND_UW)
      && fsc_car_uw_good;
  // The block that completes the fine stage sets the phase, so that the phase has not drifted
  // at the residual of the first step by the next unique word, whose own step lands only
  // after the header and the first data symbols have been derotated.
  wire fsc_car_is_pil = fsc_car_ang_m && fsc_car_ang_tag[TAG_OK] && (fsc_car_ang_tag[2:0] == KIND_PILOT)
      && (!fsc_car_fine_on || fsc_car_fine_anchor);
  wire fsc_car_is_phase = fsc_car_is_uw || fsc_car_is_pil;
  // The steps of the block that completes the stage can still wait over the next unique word and
  // header, and a word derotated without them would count them twice. Such a word leaves the loop
  // alone, and the segment check does not judge its phase. A word that started after both steps
  // were applied (fsc_car_uw_landed) is judged and updates the loop as in tracking, except that it
  // sets the phase to its own. Its error holds the noise of the completing block, which a KP
  // update would carry on to the next pilot block.
  wire fsc_car_uw_late = fsc_car_skip_uw && !fsc_car_uw_landed;
  wire fsc_car_uw_set = fsc_car_skip_uw && fsc_car_uw_landed && fsc_car_is_uw;
  wire fsc_car_uw_skip = fsc_car_uw_late && fsc_car_is_uw;
  wire fsc_car_uw_unjudged = fsc_car_uw_late && fsc_car_ang_m && (fsc_car_ang_tag[2:0] == KIND_UW);
  // The slope of the half words pulls in frequency before lock when the fine stage is off
  // Leave out a word with a symbol derotated before the last coarse load, and a slope that reaches
  // the loop in or after the clock of a later load, because either adds a slope of the old frequency
  // to the loaded one.
  wire fsc_car_is_half2 = fsc_car_ang_m && fsc_car_ang_tag[TAG_OK] && (fsc_car_ang_tag[2:0] == KIND_HALF2)
      && fsc_car_ang_tag[TAG_LOADED] && (fsc_car_ang_tag[TAG_RUN+:RUN_W] == fsc_car_run) && !fsc_car_start
      && fsc_car_uw_good && !fsc_car_ang_tag[TAG_LOCK] && !fsc_car_fine_en;
  wire signed [15:0] fsc_car_err = fsc_car_ang;
  wire signed [16:0] fsc_car_kp_s = {1'b0, fsc_car_kp};
  wire signed [16:0] fsc_car_ki_s = {1'b0, fsc_car_ki};
  reg fsc_car_pll_v_u1;
  reg fsc_car_fll_v_u1;
  reg fsc_car_lock_u1;
  reg fsc_car_anchor_u1;
  reg fsc_car_set_u1;
  reg signed [31:0] fsc_car_kp_e_u1;
  reg signed [31:0] fsc_car_ki_e_u1;
  reg signed [15:0] fsc_car_err_u1;
  reg signed [31:0] fsc_car_dfll_u1;
  wire signed [31:0] fsc_car_ferr_w = {{16{fsc_car_ferr[15]}}, fsc_car_ferr};
  wire [4:0] fsc_car_fll_up = 5'd16 - {2'b00, fsc_car_fll_log2h};

  always @(posedge clk) begin
    if (fsc_car_ang_m && (fsc_car_ang_tag[2:0] == KIND_HALF1)) begin
      fsc_car_half1 <= fsc_car_ang;
    end
    if (fsc_car_ang_v && fsc_car_ang_shd && !fsc_car_ang_stale
        && (fsc_car_ang_tag[2:0] == KIND_HALF1)) begin
      fsc_car_shd_half1 <= fsc_car_ang;
    end
    fsc_car_kp_e_u1 <= fsc_car_kp_s * fsc_car_err;
    fsc_car_ki_e_u1 <= fsc_car_ki_s * fsc_car_err;
    fsc_car_err_u1 <= fsc_car_err;
    fsc_car_lock_u1 <= fsc_car_ang_tag[TAG_LOCK];
    fsc_car_anchor_u1 <= fsc_car_fine_on || fsc_car_anchor;
    fsc_car_set_u1 <= fsc_car_uw_set;
    fsc_car_dfll_u1 <= (fsc_car_ferr_w <<< fsc_car_fll_up) >>> fsc_car_fll_shift;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_pll_v_u1 <= 1'b0;
      fsc_car_fll_v_u1 <= 1'b0;
      fsc_car_fine_set <= 1'b0;
      fsc_car_anchor   <= 1'b0;
      fsc_car_skip_uw  <= 1'b0;
    end else begin
      fsc_car_pll_v_u1 <= fsc_car_is_phase && !fsc_car_hold && !fsc_car_uw_skip;
      fsc_car_fll_v_u1 <= fsc_car_is_half2 && !fsc_car_hold;
      if (fsc_car_coarse_valid && !fsc_car_hold) begin
        fsc_car_fine_set <= 1'b0;
      end else if (fsc_car_is_pil && fsc_car_fine_on && fsc_car_fine_anchor && !fsc_car_hold) begin
        fsc_car_fine_set <= 1'b1;
      end
      if (fsc_car_fine_was && !fsc_car_fine_on) begin
        fsc_car_anchor  <= !fsc_car_fine_set;
        fsc_car_skip_uw <= fsc_car_fine_set;
      end else if (fsc_car_fine_on || (fsc_car_is_phase && !fsc_car_hold)) begin
        fsc_car_anchor  <= 1'b0;
        fsc_car_skip_uw <= 1'b0;
      end
    end
  end

  // Update frequency and phase once per block. A cycle slip in lock re-anchors the phase at
  // once and leaves the frequency alone, so that the jump does not wind up the integrator.
  wire [16:0] fsc_car_err_abs = fsc_car_err_u1[15] ? (17'd0 - {fsc_car_err_u1[15], fsc_car_err_u1}) : {1'b0, fsc_car_err_u1};
  wire fsc_car_slip_u1 = fsc_car_pll_v_u1 && fsc_car_lock_u1 && !fsc_car_anchor_u1
      && (fsc_car_err_abs > {1'b0, fsc_car_slip_thresh});
  wire signed [31:0] fsc_car_dpll = (fsc_car_pll_v_u1 && !fsc_car_slip_u1 && !fsc_car_anchor_u1)
      ? (fsc_car_ki_e_u1 >>> 8) : 32'sd0;
  wire signed [31:0] fsc_car_dfll = fsc_car_fll_v_u1 ? fsc_car_dfll_u1 : 32'sd0;
  wire signed [31:0] fsc_car_dfine = (fsc_car_fine_dw_v && !fsc_car_hold) ? fsc_car_fine_dw : 32'sd0;
  assign fsc_car_omega_next = (fsc_car_coarse_valid && !fsc_car_hold)
      ? (fsc_car_freq_en ? {fsc_car_coarse, 16'd0} : 32'd0)
      : (fsc_car_omega + fsc_car_dpll + fsc_car_dfll + fsc_car_dfine);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_omega <= 32'd0;
      fsc_car_dtheta <= 32'd0;
      fsc_car_dtheta_valid <= 1'b0;
      fsc_car_phase_err <= 16'd0;
      fsc_car_evt_slip <= 1'b0;
      fsc_car_quiet <= 4'd15;
    end else begin
      fsc_car_omega <= fsc_car_omega_next;
      if (fsc_car_omega_next != fsc_car_omega) begin
        fsc_car_quiet <= 4'd0;
      end else if (fsc_car_quiet != 4'd15) begin
        fsc_car_quiet <= fsc_car_quiet + 4'd1;
      end
      fsc_car_dtheta <= (fsc_car_slip_u1 || fsc_car_anchor_u1 || fsc_car_set_u1)
          ? {fsc_car_err_u1, 16'd0} : fsc_car_kp_e_u1;
      fsc_car_dtheta_valid <= fsc_car_pll_v_u1;
      if (fsc_car_pll_v_u1) begin
        fsc_car_phase_err <= fsc_car_err_u1;
      end
      fsc_car_evt_slip <= fsc_car_slip_u1;
    end
  end

  // Judge the carrier at every unique word and pilot block
  // A block without a usable item, or a word the correlator did not find, gives no phase and is
  // not trusted.
  wire fsc_car_seg_kind = (fsc_car_ang_tag[2:0] == KIND_UW) || (fsc_car_ang_tag[2:0] == KIND_PILOT);
  wire [15:0] fsc_car_ang_abs = fsc_car_ang[15] ? (16'd0 - fsc_car_ang) : fsc_car_ang;
  wire fsc_car_seg_miss = !fsc_car_ang_tag[TAG_OK]
      || ((fsc_car_ang_tag[2:0] == KIND_UW) && !fsc_car_uw_good);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_seg_valid <= 1'b0;
      fsc_car_seg_uw <= 1'b0;
      fsc_car_seg_desc <= {PKD_DESC_IDX_W{1'b0}};
      fsc_car_seg_bad <= 1'b0;
    end else begin
      fsc_car_seg_valid <= fsc_car_ang_m && fsc_car_seg_kind;
      fsc_car_seg_uw <= (fsc_car_ang_tag[2:0] == KIND_UW);
      fsc_car_seg_desc <= fsc_car_ang_tag[TAG_DESC+:PKD_DESC_IDX_W];
      fsc_car_seg_bad <= fsc_car_seg_miss
          || ((fsc_car_ang_abs > fsc_car_seg_thresh) && !fsc_car_uw_unjudged);
    end
  end

  // Check the carrier over the unique word
  // The frame is trusted only when the half-word sums agree within an eighth of a turn and the
  // whole word sums coherently to at least a quarter of its magnitude sum. The second test
  // catches a frequency error of a whole turn per half word, which the first one aliases away.
  localparam integer CHK_W = 16;
  localparam integer PROD_W = 2 * CHK_W;
  wire signed [CHK_W-1:0] fsc_car_a1_i = fsc_car_s1_i[ACC_W-1-:CHK_W];
  wire signed [CHK_W-1:0] fsc_car_a1_q = fsc_car_s1_q[ACC_W-1-:CHK_W];
  wire signed [CHK_W-1:0] fsc_car_a2_i = fsc_car_s2_i[ACC_W-1-:CHK_W];
  wire signed [CHK_W-1:0] fsc_car_a2_q = fsc_car_s2_q[ACC_W-1-:CHK_W];
  wire signed [CHK_W-1:0] fsc_car_yu_i = fsc_car_su_i[ACC_W-1-:CHK_W];
  wire signed [CHK_W-1:0] fsc_car_yu_q = fsc_car_su_q[ACC_W-1-:CHK_W];
  wire [CHK_W-1:0] fsc_car_yu_m = fsc_car_su_a[ACC_W-1-:CHK_W];
  reg fsc_car_chk_v_c1;
  reg fsc_car_chk_v_c2;
  reg fsc_car_chk_ok_c1;
  reg fsc_car_chk_ok_c2;
  reg fsc_car_chk_half_c1;
  reg fsc_car_chk_half_c2;
  reg fsc_car_uw_trust;
  reg signed [PROD_W-1:0] fsc_car_re1_c1;
  reg signed [PROD_W-1:0] fsc_car_re2_c1;
  reg signed [PROD_W-1:0] fsc_car_im1_c1;
  reg signed [PROD_W-1:0] fsc_car_im2_c1;
  reg signed [PROD_W-1:0] fsc_car_yi2_c1;
  reg signed [PROD_W-1:0] fsc_car_yq2_c1;
  reg [PROD_W-1:0] fsc_car_m2_c1;
  reg signed [PROD_W:0] fsc_car_re_c2;
  reg signed [PROD_W:0] fsc_car_im_c2;
  reg [PROD_W:0] fsc_car_y2_c2;
  reg [PROD_W-1:0] fsc_car_m2_c2;

  // Multiply the half words across and square the whole word
  always @(posedge clk) begin
    fsc_car_re1_c1 <= fsc_car_a2_i * fsc_car_a1_i;
    fsc_car_re2_c1 <= fsc_car_a2_q * fsc_car_a1_q;
    fsc_car_im1_c1 <= fsc_car_a2_q * fsc_car_a1_i;
    fsc_car_im2_c1 <= fsc_car_a2_i * fsc_car_a1_q;
    fsc_car_yi2_c1 <= fsc_car_yu_i * fsc_car_yu_i;
    fsc_car_yq2_c1 <= fsc_car_yu_q * fsc_car_yu_q;
    fsc_car_m2_c1 <= fsc_car_yu_m * fsc_car_yu_m;
    fsc_car_chk_ok_c1 <= fsc_car_su_ok;
    fsc_car_chk_half_c1 <= fsc_car_sf_ok;
  end

  // Sum the products
  always @(posedge clk) begin
    fsc_car_re_c2 <= {fsc_car_re1_c1[PROD_W-1], fsc_car_re1_c1} + {fsc_car_re2_c1[PROD_W-1], fsc_car_re2_c1};
    fsc_car_im_c2 <= {fsc_car_im1_c1[PROD_W-1], fsc_car_im1_c1} - {fsc_car_im2_c1[PROD_W-1], fsc_car_im2_c1};
    fsc_car_y2_c2 <= {1'b0, fsc_car_yi2_c1} + {1'b0, fsc_car_yq2_c1};
    fsc_car_m2_c2 <= fsc_car_m2_c1;
    fsc_car_chk_ok_c2 <= fsc_car_chk_ok_c1;
    fsc_car_chk_half_c2 <= fsc_car_chk_half_c1;
  end

  // Compare against the bounds
  wire [PROD_W:0] fsc_car_im_abs = fsc_car_im_c2[PROD_W] ? ({(PROD_W + 1) {1'b0}} - fsc_car_im_c2)
      : fsc_car_im_c2;
  wire fsc_car_half_good = !fsc_car_chk_half_c2
      || (!fsc_car_re_c2[PROD_W] && (fsc_car_re_c2 != {(PROD_W + 1) {1'b0}})
          && (fsc_car_im_abs <= fsc_car_re_c2));
  wire fsc_car_coh_good = {fsc_car_y2_c2, 4'd0} >= {5'd0, fsc_car_m2_c2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_chk_v_c1 <= 1'b0;
      fsc_car_chk_v_c2 <= 1'b0;
      fsc_car_uw_trust <= 1'b1;
    end else begin
      fsc_car_chk_v_c1 <= fsc_car_uw_snap_v;
      fsc_car_chk_v_c2 <= fsc_car_chk_v_c1;
      if (fsc_car_chk_v_c2) begin
        fsc_car_uw_trust <= !fsc_car_chk_ok_c2 || (fsc_car_half_good && fsc_car_coh_good);
      end
    end
  end

  // Vote the header bits against the unique-word phase
  reg signed [15:0] fsc_car_ref_i;
  reg signed [15:0] fsc_car_ref_q;
  reg [8*32-1:0] fsc_car_hp_h1;
  reg fsc_car_hdr_v_h1;
  reg signed [15:0] fsc_car_use_i;
  reg signed [15:0] fsc_car_use_q;
  reg [3:0] fsc_car_mode_c;
  reg signed [32:0] fsc_car_vote;

  // Decide a header only after a unique word of the flywheel was measured for it. The frame in which
  // the search acquires has none, because its word passed before the flywheel was placed.
  reg fsc_car_ref_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_ref_i  <= 16'sd16384;
      fsc_car_ref_q  <= 16'sd0;
      fsc_car_ref_ok <= 1'b0;
    end else begin
      if (fsc_car_uw_snap_v) begin
        fsc_car_ref_i <= fsc_car_su_ok ? fsc_car_su_i[23:8] : 16'sd16384;
        fsc_car_ref_q <= fsc_car_su_ok ? fsc_car_su_q[23:8] : 16'sd0;
      end
      if (fsc_car_uw_snap_v) begin
        fsc_car_ref_ok <= 1'b1;
      end else if (fsc_car_hdr_snap_v || fsc_car_coarse_valid) begin
        fsc_car_ref_ok <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < 4; b = b + 1) begin
      fsc_car_hp_h1[64*b+:32] <= $signed(fsc_car_sh_i[ACC_W*b+4+:16]) * fsc_car_use_i;
      fsc_car_hp_h1[64*b+32+:32] <= $signed(fsc_car_sh_q[ACC_W*b+4+:16]) * fsc_car_use_q;
    end
  end

  // Fall back to the loop phase when the unique word was missed
  always @(*) begin
    fsc_car_use_i = fsc_car_uw_good ? fsc_car_ref_i : 16'sd16384;
    fsc_car_use_q = fsc_car_uw_good ? fsc_car_ref_q : 16'sd0;
  end

  always @(*) begin
    for (b = 0; b < 4; b = b + 1) begin
      fsc_car_vote = $signed({fsc_car_hp_h1[64*b+31], fsc_car_hp_h1[64*b+:32]}) +
          $signed({fsc_car_hp_h1[64*b+63], fsc_car_hp_h1[64*b+32+:32]});
      fsc_car_mode_c[b] = (fsc_car_vote < 33'sd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_hdr_v_h1   <= 1'b0;
      fsc_car_hdr_valid  <= 1'b0;
      fsc_car_hdr_mode   <= 4'd0;
      fsc_car_hdr_erased <= 1'b0;
    end else begin
      fsc_car_hdr_v_h1  <= fsc_car_hdr_snap_v && fsc_car_ref_ok;
      fsc_car_hdr_valid <= fsc_car_hdr_v_h1;
      if (fsc_car_hdr_v_h1) begin
        fsc_car_hdr_mode <= fsc_car_mode_c;
        fsc_car_hdr_erased <= |(fsc_car_sh_tag & ~fsc_car_sh_seen) || !fsc_car_uw_trust
            || fsc_car_fine_on;
      end
    end
  end

  // Sum the header with the decided signs, for the lag from the unique word in the fine stage
  reg signed [ACC_W-1:0] fsc_car_hy_i;
  reg signed [ACC_W-1:0] fsc_car_hy_q;

  always @(*) begin
    fsc_car_hy_i = {ACC_W{1'b0}};
    fsc_car_hy_q = {ACC_W{1'b0}};
    for (b = 0; b < 4; b = b + 1) begin
      if (fsc_car_mode_c[b]) begin
        fsc_car_hy_i = fsc_car_hy_i - fsc_car_sh_i[ACC_W*b+:ACC_W];
        fsc_car_hy_q = fsc_car_hy_q - fsc_car_sh_q[ACC_W*b+:ACC_W];
      end else begin
        fsc_car_hy_i = fsc_car_hy_i + fsc_car_sh_i[ACC_W*b+:ACC_W];
        fsc_car_hy_q = fsc_car_hy_q + fsc_car_sh_q[ACC_W*b+:ACC_W];
      end
    end
  end

  always @(posedge clk) begin
    if (fsc_car_hdr_v_h1) begin
      fsc_car_sy_i <= fsc_car_hy_i;
      fsc_car_sy_q <= fsc_car_hy_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_hdr_pend <= 1'b0;
    end else if (fsc_car_hdr_v_h1 && fsc_car_fine_word) begin
      fsc_car_hdr_pend <= 1'b1;
    end else if ((fsc_car_uw_seq == 3'd0) && !fsc_car_aux_valid) begin
      fsc_car_hdr_pend <= 1'b0;
    end
  end

endmodule
