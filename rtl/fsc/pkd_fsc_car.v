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
    fsc_car_lock,
    fsc_car_uw_good,
    fsc_car_kp,
    fsc_car_ki,
    fsc_car_fll_shift,
    fsc_car_fll_log2h,
    fsc_car_slip_thresh,
    fsc_car_hold,
    fsc_car_freq_en,
    fsc_car_coarse_valid,
    fsc_car_coarse,
    fsc_car_pilot_len,
    fsc_car_fine_en,
    fsc_car_fine_uw_log2,
    fsc_car_fine_pilot_log2,
    fsc_car_hdr_lag,
    fsc_car_period,
    fsc_car_fine_active,
    fsc_car_omega,
    fsc_car_dtheta,
    fsc_car_dtheta_valid,
    fsc_car_hdr_valid,
    fsc_car_hdr_mode,
    fsc_car_hdr_erased,
    fsc_car_phase_err,
    fsc_car_evt_slip
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer INFO_W = 8;
  localparam integer ACC_W = 24;
  localparam integer INFO_SYNC = 0;
  localparam integer INFO_LAST = 1;
  localparam integer INFO_H1 = 2;
  localparam integer INFO_H2 = 3;
  localparam integer INFO_SIGN = 4;
  localparam integer INFO_HBIT = 5;
  localparam integer INFO_STEP = 7;
  localparam [2:0] KIND_UW = 3'd0;
  localparam [2:0] KIND_HALF1 = 3'd1;
  localparam [2:0] KIND_HALF2 = 3'd2;
  localparam [2:0] KIND_PILOT = 3'd3;
  localparam [2:0] KIND_HDR = 3'd4;
  localparam integer VEC_TAG_W = 7;
  localparam integer TAG_LOCK = 3;
  localparam integer TAG_OK = 4;
  localparam integer TAG_USE = 5;
  localparam integer TAG_PAR = 6;
  localparam [3:0] QUIET_MIN = 4'd14;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_car_cnt;
  input wire [LANES*16-1:0] fsc_car_i;
  input wire [LANES*16-1:0] fsc_car_q;
  input wire [LANES-1:0] fsc_car_tag;
  input wire [LANES-1:0] fsc_car_mid;
  input wire [2*LANES-1:0] fsc_car_type;
  input wire [LANES*INFO_W-1:0] fsc_car_info;
  input wire fsc_car_lock;
  input wire fsc_car_uw_good;
  input wire [15:0] fsc_car_kp;
  input wire [15:0] fsc_car_ki;
  input wire [3:0] fsc_car_fll_shift;
  input wire [2:0] fsc_car_fll_log2h;
  input wire [15:0] fsc_car_slip_thresh;
  input wire fsc_car_hold;
  input wire fsc_car_freq_en;
  input wire fsc_car_coarse_valid;
  input wire [15:0] fsc_car_coarse;
  input wire [7:0] fsc_car_pilot_len;
  input wire fsc_car_fine_en;
  input wire [1:0] fsc_car_fine_uw_log2;
  input wire [1:0] fsc_car_fine_pilot_log2;
  input wire [7:0] fsc_car_hdr_lag;
  input wire [16:0] fsc_car_period;
  output wire fsc_car_fine_active;
  output reg [31:0] fsc_car_omega;
  output reg [31:0] fsc_car_dtheta;
  output reg fsc_car_dtheta_valid;
  output reg fsc_car_hdr_valid;
  output reg [3:0] fsc_car_hdr_mode;
  output reg fsc_car_hdr_erased;
  output reg [15:0] fsc_car_phase_err;
  output reg fsc_car_evt_slip;

  integer l;
  integer b;

  // Classify the on-time items of the clock
  reg [LANES-1:0] fsc_car_on;
  reg fsc_car_unsync;

  always @(*) begin
    fsc_car_unsync = 1'b0;
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_car_on[l] = (l < fsc_car_cnt) && !fsc_car_mid[l] && fsc_car_info[INFO_W*l+INFO_SYNC];
      if ((l < fsc_car_cnt) && !fsc_car_mid[l] && !fsc_car_info[INFO_W*l+INFO_SYNC]) begin
        fsc_car_unsync = 1'b1;
      end
    end
  end

  // Add lanes in a balanced tree
  function [ACC_W-1:0] lane_sum;
    input [LANES*ACC_W-1:0] v;
    reg [LANES*ACC_W-1:0] t;
    integer w;
    integer i;
    begin
      t = v;
      for (w = 1; w < LANES; w = w * 2) begin
        for (i = 0; i + w < LANES; i = i + 2 * w) begin
          t[ACC_W*i+:ACC_W] = t[ACC_W*i+:ACC_W] + t[ACC_W*(i+w)+:ACC_W];
        end
      end
      lane_sum = t[ACC_W-1:0];
    end
  endfunction

  function [2:0] lane_count;
    input [LANES-1:0] v;
    integer i;
    begin
      lane_count = 3'd0;
      for (i = 0; i < LANES; i = i + 1) begin
        lane_count = lane_count + {2'd0, v[i]};
      end
    end
  endfunction

  // Mask each lane's contribution to each block
  reg [LANES*ACC_W-1:0] fsc_car_m_uw_i;
  reg [LANES*ACC_W-1:0] fsc_car_m_uw_q;
  reg [LANES*ACC_W-1:0] fsc_car_m_h1_i;
  reg [LANES*ACC_W-1:0] fsc_car_m_h1_q;
  reg [LANES*ACC_W-1:0] fsc_car_m_h2_i;
  reg [LANES*ACC_W-1:0] fsc_car_m_h2_q;
  reg [LANES*ACC_W-1:0] fsc_car_m_pil_i;
  reg [LANES*ACC_W-1:0] fsc_car_m_pil_q;
  reg [4*LANES*ACC_W-1:0] fsc_car_m_hdr_i;
  reg [4*LANES*ACC_W-1:0] fsc_car_m_hdr_q;
  reg [LANES-1:0] fsc_car_b_uw;
  reg [LANES-1:0] fsc_car_b_h1;
  reg [LANES-1:0] fsc_car_b_h2;
  reg [LANES-1:0] fsc_car_b_pil;
  reg [3:0] fsc_car_b_hdr;
  reg [3:0] fsc_car_b_hdr_tag;
  reg signed [ACC_W-1:0] fsc_car_yi;
  reg signed [ACC_W-1:0] fsc_car_yq;
  reg [1:0] fsc_car_hb;
  reg fsc_car_use;

  always @(*) begin
    fsc_car_m_hdr_i = {4 * LANES * ACC_W{1'b0}};
    fsc_car_m_hdr_q = {4 * LANES * ACC_W{1'b0}};
    fsc_car_b_hdr = 4'b0000;
    fsc_car_b_hdr_tag = 4'b0000;
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_car_yi = {{(ACC_W - 16) {fsc_car_i[16*l+15]}}, fsc_car_i[16*l+:16]};
      fsc_car_yq = {{(ACC_W - 16) {fsc_car_q[16*l+15]}}, fsc_car_q[16*l+:16]};
      fsc_car_hb = fsc_car_info[INFO_W*l+INFO_HBIT+:2];
      fsc_car_use = fsc_car_on[l] && !fsc_car_tag[l];
      fsc_car_b_uw[l] = fsc_car_use && (fsc_car_type[2*l+:2] == PKD_TYPE_UW);
      fsc_car_b_h1[l] = fsc_car_b_uw[l] && fsc_car_info[INFO_W*l+INFO_H1];
      fsc_car_b_h2[l] = fsc_car_b_uw[l] && fsc_car_info[INFO_W*l+INFO_H2];
      fsc_car_b_pil[l] = fsc_car_use && (fsc_car_type[2*l+:2] == PKD_TYPE_PILOT);
      fsc_car_m_pil_i[ACC_W*l+:ACC_W] = fsc_car_b_pil[l] ? fsc_car_yi : {ACC_W{1'b0}};
      fsc_car_m_pil_q[ACC_W*l+:ACC_W] = fsc_car_b_pil[l] ? fsc_car_yq : {ACC_W{1'b0}};
      if (fsc_car_use && (fsc_car_type[2*l+:2] == PKD_TYPE_HDR)) begin
        fsc_car_m_hdr_i[ACC_W*(LANES*fsc_car_hb+l)+:ACC_W] = fsc_car_yi;
        fsc_car_m_hdr_q[ACC_W*(LANES*fsc_car_hb+l)+:ACC_W] = fsc_car_yq;
        fsc_car_b_hdr[fsc_car_hb] = 1'b1;
      end
      if (fsc_car_on[l] && fsc_car_tag[l] && (fsc_car_type[2*l+:2] == PKD_TYPE_HDR)) begin
        fsc_car_b_hdr_tag[fsc_car_hb] = 1'b1;
      end
      if (fsc_car_info[INFO_W*l+INFO_SIGN]) begin
        fsc_car_yi = -fsc_car_yi;
        fsc_car_yq = -fsc_car_yq;
      end
      fsc_car_m_uw_i[ACC_W*l+:ACC_W] = fsc_car_b_uw[l] ? fsc_car_yi : {ACC_W{1'b0}};
      fsc_car_m_uw_q[ACC_W*l+:ACC_W] = fsc_car_b_uw[l] ? fsc_car_yq : {ACC_W{1'b0}};
      fsc_car_m_h1_i[ACC_W*l+:ACC_W] = fsc_car_b_h1[l] ? fsc_car_yi : {ACC_W{1'b0}};
      fsc_car_m_h1_q[ACC_W*l+:ACC_W] = fsc_car_b_h1[l] ? fsc_car_yq : {ACC_W{1'b0}};
      fsc_car_m_h2_i[ACC_W*l+:ACC_W] = fsc_car_b_h2[l] ? fsc_car_yi : {ACC_W{1'b0}};
      fsc_car_m_h2_q[ACC_W*l+:ACC_W] = fsc_car_b_h2[l] ? fsc_car_yq : {ACC_W{1'b0}};
    end
  end

  // Register the sums of the clock per block
  reg signed [ACC_W-1:0] fsc_car_c_uw_i;
  reg signed [ACC_W-1:0] fsc_car_c_uw_q;
  reg signed [ACC_W-1:0] fsc_car_c_h1_i;
  reg signed [ACC_W-1:0] fsc_car_c_h1_q;
  reg signed [ACC_W-1:0] fsc_car_c_h2_i;
  reg signed [ACC_W-1:0] fsc_car_c_h2_q;
  reg signed [ACC_W-1:0] fsc_car_c_pil_i;
  reg signed [ACC_W-1:0] fsc_car_c_pil_q;
  reg [4*ACC_W-1:0] fsc_car_c_hdr_i;
  reg [4*ACC_W-1:0] fsc_car_c_hdr_q;
  reg [2:0] fsc_car_n_uw;
  reg [2:0] fsc_car_n_h1;
  reg [2:0] fsc_car_n_h2;
  reg [2:0] fsc_car_n_pil;
  reg [3:0] fsc_car_c_hdr_seen;
  reg [3:0] fsc_car_c_hdr_tag;

  always @(posedge clk) begin
    fsc_car_c_hdr_seen <= fsc_car_b_hdr;
    fsc_car_c_hdr_tag <= fsc_car_b_hdr_tag;
    fsc_car_c_uw_i <= lane_sum(fsc_car_m_uw_i);
    fsc_car_c_uw_q <= lane_sum(fsc_car_m_uw_q);
    fsc_car_c_h1_i <= lane_sum(fsc_car_m_h1_i);
    fsc_car_c_h1_q <= lane_sum(fsc_car_m_h1_q);
    fsc_car_c_h2_i <= lane_sum(fsc_car_m_h2_i);
    fsc_car_c_h2_q <= lane_sum(fsc_car_m_h2_q);
    fsc_car_c_pil_i <= lane_sum(fsc_car_m_pil_i);
    fsc_car_c_pil_q <= lane_sum(fsc_car_m_pil_q);
    for (b = 0; b < 4; b = b + 1) begin
      fsc_car_c_hdr_i[ACC_W*b+:ACC_W] <= lane_sum(fsc_car_m_hdr_i[LANES*ACC_W*b+:LANES*ACC_W]);
      fsc_car_c_hdr_q[ACC_W*b+:ACC_W] <= lane_sum(fsc_car_m_hdr_q[LANES*ACC_W*b+:LANES*ACC_W]);
    end
    fsc_car_n_uw  <= lane_count(fsc_car_b_uw);
    fsc_car_n_h1  <= lane_count(fsc_car_b_h1);
    fsc_car_n_h2  <= lane_count(fsc_car_b_h2);
    fsc_car_n_pil <= lane_count(fsc_car_b_pil);
  end

  // Note a phase step inside the unique word, which would bias the half-word slope
  reg fsc_car_uw_par;
  reg fsc_car_uw_have;
  reg fsc_car_uw_mixed;
  reg fsc_car_par_run;
  reg fsc_car_have_run;
  reg fsc_car_mixed_run;

  always @(*) begin
    fsc_car_par_run   = fsc_car_uw_par;
    fsc_car_have_run  = fsc_car_uw_have;
    fsc_car_mixed_run = fsc_car_uw_mixed;
    for (l = 0; l < LANES; l = l + 1) begin
      if (fsc_car_on[l] && (fsc_car_type[2*l+:2] == PKD_TYPE_UW)) begin
        if (fsc_car_have_run && (fsc_car_par_run != fsc_car_info[INFO_W*l+INFO_STEP])) begin
          fsc_car_mixed_run = 1'b1;
        end
        fsc_car_par_run  = fsc_car_info[INFO_W*l+INFO_STEP];
        fsc_car_have_run = 1'b1;
      end
    end
  end

  // Note the step parity of each pilot block and whether the loop frequency changed under it
  reg [3:0] fsc_car_quiet;
  reg fsc_car_pil_par;
  reg fsc_car_pil_have;
  reg fsc_car_pil_bad;
  reg fsc_car_pil_par_run;
  reg fsc_car_pil_have_run;
  reg fsc_car_pil_bad_run;

  always @(*) begin
    fsc_car_pil_par_run  = fsc_car_pil_par;
    fsc_car_pil_have_run = fsc_car_pil_have;
    fsc_car_pil_bad_run  = fsc_car_pil_bad;
    for (l = 0; l < LANES; l = l + 1) begin
      if (fsc_car_on[l] && (fsc_car_type[2*l+:2] == PKD_TYPE_PILOT)) begin
        if ((fsc_car_pil_have_run && (fsc_car_pil_par_run != fsc_car_info[INFO_W*l+INFO_STEP]))
            || (fsc_car_quiet < QUIET_MIN)) begin
          fsc_car_pil_bad_run = 1'b1;
        end
        fsc_car_pil_par_run  = fsc_car_info[INFO_W*l+INFO_STEP];
        fsc_car_pil_have_run = 1'b1;
      end
    end
  end

  // Close a block on its last symbol or on a symbol of another kind
  reg [2:0] fsc_car_open;
  reg [2:0] fsc_car_open_run;
  reg [2:0] fsc_car_close;
  reg [1:0] fsc_car_ty;

  always @(*) begin
    fsc_car_open_run = fsc_car_open;
    fsc_car_close = 3'b000;
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_car_ty = fsc_car_type[2*l+:2];
      if (fsc_car_on[l]) begin
        for (b = 0; b < 3; b = b + 1) begin
          if (fsc_car_ty == b[1:0]) begin
            fsc_car_open_run[b] = 1'b1;
            if (fsc_car_info[INFO_W*l+INFO_LAST]) begin
              fsc_car_close[b] = 1'b1;
            end
          end else if (fsc_car_open_run[b]) begin
            fsc_car_close[b] = 1'b1;
          end
        end
      end
    end
  end

  // Register the block decisions beside the sums
  reg [2:0] fsc_car_close_b;
  reg fsc_car_unsync_b;
  reg fsc_car_mixed_b;
  reg fsc_car_lock_b;
  reg fsc_car_pil_par_b;
  reg fsc_car_pil_bad_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_close_b <= 3'b000;
      fsc_car_unsync_b <= 1'b0;
      fsc_car_mixed_b <= 1'b0;
      fsc_car_lock_b <= 1'b0;
      fsc_car_pil_par_b <= 1'b0;
      fsc_car_pil_bad_b <= 1'b0;
    end else begin
      fsc_car_close_b <= fsc_car_close;
      fsc_car_unsync_b <= fsc_car_unsync;
      fsc_car_mixed_b <= fsc_car_mixed_run;
      fsc_car_lock_b <= fsc_car_lock;
      fsc_car_pil_par_b <= fsc_car_pil_par_run;
      fsc_car_pil_bad_b <= fsc_car_pil_bad_run;
    end
  end

  // Hold the running sums
  reg signed [ACC_W-1:0] fsc_car_a_uw_i;
  reg signed [ACC_W-1:0] fsc_car_a_uw_q;
  reg signed [ACC_W-1:0] fsc_car_a_h1_i;
  reg signed [ACC_W-1:0] fsc_car_a_h1_q;
  reg signed [ACC_W-1:0] fsc_car_a_h2_i;
  reg signed [ACC_W-1:0] fsc_car_a_h2_q;
  reg signed [ACC_W-1:0] fsc_car_a_pil_i;
  reg signed [ACC_W-1:0] fsc_car_a_pil_q;
  reg [4*ACC_W-1:0] fsc_car_a_hdr_i;
  reg [4*ACC_W-1:0] fsc_car_a_hdr_q;
  reg [7:0] fsc_car_k_uw;
  reg [7:0] fsc_car_k_h1;
  reg [7:0] fsc_car_k_h2;
  reg [7:0] fsc_car_k_pil;
  reg [4*ACC_W-1:0] fsc_car_s_hdr_i;
  reg [4*ACC_W-1:0] fsc_car_s_hdr_q;

  always @(*) begin
    for (b = 0; b < 4; b = b + 1) begin
      fsc_car_s_hdr_i[ACC_W*b+:ACC_W] = fsc_car_a_hdr_i[ACC_W*b+:ACC_W] + fsc_car_c_hdr_i[ACC_W*b+:ACC_W];
      fsc_car_s_hdr_q[ACC_W*b+:ACC_W] = fsc_car_a_hdr_q[ACC_W*b+:ACC_W] + fsc_car_c_hdr_q[ACC_W*b+:ACC_W];
    end
  end

  // Snapshots of closed blocks
  reg fsc_car_uw_snap_v;
  reg fsc_car_pil_snap_v;
  reg fsc_car_hdr_snap_v;
  reg fsc_car_snap_lock;
  reg signed [ACC_W-1:0] fsc_car_su_i;
  reg signed [ACC_W-1:0] fsc_car_su_q;
  reg signed [ACC_W-1:0] fsc_car_s1_i;
  reg signed [ACC_W-1:0] fsc_car_s1_q;
  reg signed [ACC_W-1:0] fsc_car_s2_i;
  reg signed [ACC_W-1:0] fsc_car_s2_q;
  reg signed [ACC_W-1:0] fsc_car_sp_i;
  reg signed [ACC_W-1:0] fsc_car_sp_q;
  reg fsc_car_su_ok;
  reg fsc_car_sf_ok;
  reg fsc_car_sp_ok;
  reg fsc_car_sp_use;
  reg fsc_car_sp_par;
  reg [4*ACC_W-1:0] fsc_car_sh_i;
  reg [4*ACC_W-1:0] fsc_car_sh_q;

  always @(posedge clk) begin
    if (fsc_car_close_b[0]) begin
      fsc_car_su_i <= fsc_car_a_uw_i + fsc_car_c_uw_i;
      fsc_car_su_q <= fsc_car_a_uw_q + fsc_car_c_uw_q;
      fsc_car_s1_i <= fsc_car_a_h1_i + fsc_car_c_h1_i;
      fsc_car_s1_q <= fsc_car_a_h1_q + fsc_car_c_h1_q;
      fsc_car_s2_i <= fsc_car_a_h2_i + fsc_car_c_h2_i;
      fsc_car_s2_q <= fsc_car_a_h2_q + fsc_car_c_h2_q;
    end
    if (fsc_car_close_b[2]) begin
      fsc_car_sp_i <= fsc_car_a_pil_i + fsc_car_c_pil_i;
      fsc_car_sp_q <= fsc_car_a_pil_q + fsc_car_c_pil_q;
    end
    if (fsc_car_close_b[1]) begin
      fsc_car_sh_i <= fsc_car_s_hdr_i;
      fsc_car_sh_q <= fsc_car_s_hdr_q;
    end
  end

  // Snapshot flags, reset so that a header closed before any unique word has no reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_su_ok <= 1'b0;
      fsc_car_sf_ok <= 1'b0;
      fsc_car_sp_ok <= 1'b0;
      fsc_car_sp_use <= 1'b0;
      fsc_car_sp_par <= 1'b0;
      fsc_car_snap_lock <= 1'b0;
    end else begin
      if (fsc_car_close_b[0]) begin
        fsc_car_su_ok <= (fsc_car_k_uw != 8'd0) || (fsc_car_n_uw != 3'd0);
        fsc_car_sf_ok <= ((fsc_car_k_h1 != 8'd0) || (fsc_car_n_h1 != 3'd0))
            && ((fsc_car_k_h2 != 8'd0) || (fsc_car_n_h2 != 3'd0)) && !fsc_car_mixed_b;
      end
      if (fsc_car_close_b[2]) begin
        fsc_car_sp_ok <= (fsc_car_k_pil != 8'd0) || (fsc_car_n_pil != 3'd0);
        fsc_car_sp_use <= (({1'b0, fsc_car_k_pil} + {6'd0, fsc_car_n_pil}) == {1'b0, fsc_car_pilot_len})
            && !fsc_car_pil_bad_b;
        fsc_car_sp_par <= fsc_car_pil_par_b;
      end
      if (fsc_car_close_b[0] || fsc_car_close_b[2]) begin
        fsc_car_snap_lock <= fsc_car_lock_b;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_open <= 3'b000;
      fsc_car_a_uw_i <= {ACC_W{1'b0}};
      fsc_car_a_uw_q <= {ACC_W{1'b0}};
      fsc_car_a_h1_i <= {ACC_W{1'b0}};
      fsc_car_a_h1_q <= {ACC_W{1'b0}};
      fsc_car_a_h2_i <= {ACC_W{1'b0}};
      fsc_car_a_h2_q <= {ACC_W{1'b0}};
      fsc_car_a_pil_i <= {ACC_W{1'b0}};
      fsc_car_a_pil_q <= {ACC_W{1'b0}};
      fsc_car_a_hdr_i <= {4 * ACC_W{1'b0}};
      fsc_car_a_hdr_q <= {4 * ACC_W{1'b0}};
      fsc_car_k_uw <= 8'd0;
      fsc_car_k_h1 <= 8'd0;
      fsc_car_k_h2 <= 8'd0;
      fsc_car_k_pil <= 8'd0;
      fsc_car_uw_snap_v <= 1'b0;
      fsc_car_pil_snap_v <= 1'b0;
      fsc_car_hdr_snap_v <= 1'b0;
      fsc_car_uw_par <= 1'b0;
      fsc_car_uw_have <= 1'b0;
      fsc_car_uw_mixed <= 1'b0;
      fsc_car_pil_par <= 1'b0;
      fsc_car_pil_have <= 1'b0;
      fsc_car_pil_bad <= 1'b0;
    end else begin
      if (fsc_car_unsync || fsc_car_close[2]) begin
        fsc_car_pil_par  <= 1'b0;
        fsc_car_pil_have <= 1'b0;
        fsc_car_pil_bad  <= 1'b0;
      end else begin
        fsc_car_pil_par  <= fsc_car_pil_par_run;
        fsc_car_pil_have <= fsc_car_pil_have_run;
        fsc_car_pil_bad  <= fsc_car_pil_bad_run;
      end
      fsc_car_uw_snap_v <= fsc_car_close_b[0] && !fsc_car_unsync_b;
      if (fsc_car_unsync || fsc_car_close[0]) begin
        fsc_car_uw_par   <= 1'b0;
        fsc_car_uw_have  <= 1'b0;
        fsc_car_uw_mixed <= 1'b0;
      end else begin
        fsc_car_uw_par   <= fsc_car_par_run;
        fsc_car_uw_have  <= fsc_car_have_run;
        fsc_car_uw_mixed <= fsc_car_mixed_run;
      end
      fsc_car_hdr_snap_v <= fsc_car_close_b[1] && !fsc_car_unsync_b;
      fsc_car_pil_snap_v <= fsc_car_close_b[2] && !fsc_car_unsync_b;
      if (fsc_car_unsync_b) begin
        fsc_car_open <= 3'b000;
      end else begin
        fsc_car_open <= fsc_car_open_run & ~fsc_car_close;
      end
      if (fsc_car_unsync_b || fsc_car_close_b[0]) begin
        fsc_car_a_uw_i <= {ACC_W{1'b0}};
        fsc_car_a_uw_q <= {ACC_W{1'b0}};
        fsc_car_a_h1_i <= {ACC_W{1'b0}};
        fsc_car_a_h1_q <= {ACC_W{1'b0}};
        fsc_car_a_h2_i <= {ACC_W{1'b0}};
        fsc_car_a_h2_q <= {ACC_W{1'b0}};
        fsc_car_k_uw   <= 8'd0;
        fsc_car_k_h1   <= 8'd0;
        fsc_car_k_h2   <= 8'd0;
      end else begin
        fsc_car_a_uw_i <= fsc_car_a_uw_i + fsc_car_c_uw_i;
        fsc_car_a_uw_q <= fsc_car_a_uw_q + fsc_car_c_uw_q;
        fsc_car_a_h1_i <= fsc_car_a_h1_i + fsc_car_c_h1_i;
        fsc_car_a_h1_q <= fsc_car_a_h1_q + fsc_car_c_h1_q;
        fsc_car_a_h2_i <= fsc_car_a_h2_i + fsc_car_c_h2_i;
        fsc_car_a_h2_q <= fsc_car_a_h2_q + fsc_car_c_h2_q;
        fsc_car_k_uw   <= fsc_car_k_uw + {5'd0, fsc_car_n_uw};
        fsc_car_k_h1   <= fsc_car_k_h1 + {5'd0, fsc_car_n_h1};
        fsc_car_k_h2   <= fsc_car_k_h2 + {5'd0, fsc_car_n_h2};
      end
      if (fsc_car_unsync_b || fsc_car_close_b[1]) begin
        fsc_car_a_hdr_i <= {4 * ACC_W{1'b0}};
        fsc_car_a_hdr_q <= {4 * ACC_W{1'b0}};
      end else begin
        fsc_car_a_hdr_i <= fsc_car_s_hdr_i;
        fsc_car_a_hdr_q <= fsc_car_s_hdr_q;
      end
      if (fsc_car_unsync_b || fsc_car_close_b[2]) begin
        fsc_car_a_pil_i <= {ACC_W{1'b0}};
        fsc_car_a_pil_q <= {ACC_W{1'b0}};
        fsc_car_k_pil   <= 8'd0;
      end else begin
        fsc_car_a_pil_i <= fsc_car_a_pil_i + fsc_car_c_pil_i;
        fsc_car_a_pil_q <= fsc_car_a_pil_q + fsc_car_c_pil_q;
        fsc_car_k_pil   <= fsc_car_k_pil + {5'd0, fsc_car_n_pil};
      end
    end
  end

  // Feed the angle CORDIC, whole unique word first, then its two halves, then the header
  reg [1:0] fsc_car_uw_seq;
  reg fsc_car_pil_pend;
  reg fsc_car_hdr_pend;
  reg signed [ACC_W-1:0] fsc_car_sy_i;
  reg signed [ACC_W-1:0] fsc_car_sy_q;
  reg fsc_car_vec_v;
  reg signed [ACC_W-1:0] fsc_car_vec_x;
  reg signed [ACC_W-1:0] fsc_car_vec_y;
  reg [VEC_TAG_W-1:0] fsc_car_vec_tag;
  reg fsc_car_su_fresh;
  wire fsc_car_fine_word;

  always @(*) begin
    fsc_car_vec_v   = 1'b0;
    fsc_car_vec_x   = fsc_car_su_i;
    fsc_car_vec_y   = fsc_car_su_q;
    fsc_car_vec_tag = {1'b0, fsc_car_su_fresh, fsc_car_su_ok, fsc_car_snap_lock, KIND_UW};
    case (fsc_car_uw_seq)
      2'd1: begin
        fsc_car_vec_v = fsc_car_su_ok;
      end
      2'd2: begin
        fsc_car_vec_v   = fsc_car_sf_ok;
        fsc_car_vec_x   = fsc_car_s1_i;
        fsc_car_vec_y   = fsc_car_s1_q;
        fsc_car_vec_tag = {2'b00, fsc_car_sf_ok, fsc_car_snap_lock, KIND_HALF1};
      end
      2'd3: begin
        fsc_car_vec_v   = fsc_car_sf_ok;
        fsc_car_vec_x   = fsc_car_s2_i;
        fsc_car_vec_y   = fsc_car_s2_q;
        fsc_car_vec_tag = {2'b00, fsc_car_sf_ok, fsc_car_snap_lock, KIND_HALF2};
      end
      default: begin
        if (fsc_car_hdr_pend) begin
          fsc_car_vec_v   = 1'b1;
          fsc_car_vec_x   = fsc_car_sy_i;
          fsc_car_vec_y   = fsc_car_sy_q;
          fsc_car_vec_tag = {2'b00, 1'b1, fsc_car_snap_lock, KIND_HDR};
        end else begin
          fsc_car_vec_v = fsc_car_pil_pend;
          fsc_car_vec_x = fsc_car_sp_i;
          fsc_car_vec_y = fsc_car_sp_q;
          fsc_car_vec_tag = {
            fsc_car_sp_par, fsc_car_sp_use, fsc_car_sp_ok, fsc_car_snap_lock, KIND_PILOT
          };
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_uw_seq   <= 2'd0;
      fsc_car_pil_pend <= 1'b0;
    end else begin
      if (fsc_car_uw_snap_v) begin
        fsc_car_uw_seq <= 2'd1;
      end else if (fsc_car_uw_seq != 2'd0) begin
        fsc_car_uw_seq <= fsc_car_uw_seq + 2'd1;
      end
      if (fsc_car_pil_snap_v) begin
        fsc_car_pil_pend <= 1'b1;
      end else if ((fsc_car_uw_seq == 2'd0) && !fsc_car_hdr_pend) begin
        fsc_car_pil_pend <= 1'b0;
      end
    end
  end

  wire fsc_car_ang_v;
  wire [15:0] fsc_car_ang;
  wire [VEC_TAG_W-1:0] fsc_car_ang_tag;

  pkd_fsc_vec #(
      .W_IN (ACC_W),
      .TAG_W(VEC_TAG_W)
  ) u_vec (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_vec_valid(fsc_car_vec_v),
      .fsc_vec_x(fsc_car_vec_x),
      .fsc_vec_y(fsc_car_vec_y),
      .fsc_vec_tag(fsc_car_vec_tag),
      .fsc_vec_out_valid(fsc_car_ang_v),
      .fsc_vec_angle(fsc_car_ang),
      .fsc_vec_out_tag(fsc_car_ang_tag)
  );

  // Fine frequency stage between acquisition and tracking
  reg [15:0] fsc_car_half1;
  wire [15:0] fsc_car_ferr = fsc_car_ang - fsc_car_half1;
  wire fsc_car_fine_on;
  wire [31:0] fsc_car_fine_dw;
  wire fsc_car_fine_dw_v;
  wire fsc_car_fine_anchor;

  pkd_fsc_fine u_fine (
      .clk                (clk),
      .rst_n              (rst_n),
      .fsc_fine_en        (fsc_car_fine_en),
      .fsc_fine_uw_log2   (fsc_car_fine_uw_log2),
      .fsc_fine_pilot_log2(fsc_car_fine_pilot_log2),
      .fsc_fine_pilot_en  (fsc_car_pilot_len != 8'd0),
      .fsc_fine_log2h     (fsc_car_fll_log2h),
      .fsc_fine_hdr_lag   (fsc_car_hdr_lag),
      .fsc_fine_period    (fsc_car_period),
      .fsc_fine_start     (fsc_car_coarse_valid && !fsc_car_hold),
      .fsc_fine_ang_valid (fsc_car_ang_v),
      .fsc_fine_ang       (fsc_car_ang),
      .fsc_fine_kind      (fsc_car_ang_tag[2:0]),
      .fsc_fine_ok        (fsc_car_ang_tag[TAG_OK]),
      .fsc_fine_use       (fsc_car_ang_tag[TAG_USE]),
      .fsc_fine_par       (fsc_car_ang_tag[TAG_PAR]),
      .fsc_fine_uw_good   (fsc_car_uw_good),
      .fsc_fine_ferr      (fsc_car_ferr),
      .fsc_fine_active    (fsc_car_fine_on),
      .fsc_fine_word      (fsc_car_fine_word),
      .fsc_fine_anchor    (fsc_car_fine_anchor),
      .fsc_fine_dw        (fsc_car_fine_dw),
      .fsc_fine_dw_valid  (fsc_car_fine_dw_v)
  );

  assign fsc_car_fine_active = fsc_car_fine_on;

  // Re-anchor the phase at the first block after the fine stage, because the phase has run free
  // while the stage measured
  reg fsc_car_fine_was;
  reg fsc_car_anchor;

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
  wire fsc_car_is_uw = fsc_car_ang_v && fsc_car_ang_tag[TAG_OK] && (fsc_car_ang_tag[2:0] == KIND_UW)
      && fsc_car_uw_good;
  // The block that completes the fine stage sets the phase, so that the phase has not drifted
  // at the residual of the first step by the next unique word, whose own step lands only
  // after the header and the first data symbols have been derotated.
  wire fsc_car_is_pil = fsc_car_ang_v && fsc_car_ang_tag[TAG_OK] && (fsc_car_ang_tag[2:0] == KIND_PILOT)
      && (!fsc_car_fine_on || fsc_car_fine_anchor);
  wire fsc_car_is_phase = fsc_car_is_uw || fsc_car_is_pil;
  // The slope of the half words pulls in frequency before lock when the fine stage is off
  wire fsc_car_is_half2 = fsc_car_ang_v && fsc_car_ang_tag[TAG_OK] && (fsc_car_ang_tag[2:0] == KIND_HALF2)
      && fsc_car_uw_good && !fsc_car_ang_tag[TAG_LOCK] && !fsc_car_fine_en;
  wire signed [15:0] fsc_car_err = fsc_car_ang;
  wire signed [16:0] fsc_car_kp_s = {1'b0, fsc_car_kp};
  wire signed [16:0] fsc_car_ki_s = {1'b0, fsc_car_ki};
  reg fsc_car_pll_v_u1;
  reg fsc_car_fll_v_u1;
  reg fsc_car_lock_u1;
  reg fsc_car_anchor_u1;
  reg signed [31:0] fsc_car_kp_e_u1;
  reg signed [31:0] fsc_car_ki_e_u1;
  reg signed [15:0] fsc_car_err_u1;
  reg signed [31:0] fsc_car_dfll_u1;
  wire signed [31:0] fsc_car_ferr_w = {{16{fsc_car_ferr[15]}}, fsc_car_ferr};
  wire [4:0] fsc_car_fll_up = 5'd16 - {2'b00, fsc_car_fll_log2h};

  always @(posedge clk) begin
    if (fsc_car_ang_v && (fsc_car_ang_tag[2:0] == KIND_HALF1)) begin
      fsc_car_half1 <= fsc_car_ang;
    end
    fsc_car_kp_e_u1 <= {{15{fsc_car_kp_s[16]}}, fsc_car_kp_s} * {{16{fsc_car_err[15]}}, fsc_car_err};
    fsc_car_ki_e_u1 <= {{15{fsc_car_ki_s[16]}}, fsc_car_ki_s} * {{16{fsc_car_err[15]}}, fsc_car_err};
    fsc_car_err_u1 <= fsc_car_err;
    fsc_car_lock_u1 <= fsc_car_ang_tag[TAG_LOCK];
    fsc_car_anchor_u1 <= fsc_car_fine_on || fsc_car_anchor;
    fsc_car_dfll_u1 <= (fsc_car_ferr_w <<< fsc_car_fll_up) >>> fsc_car_fll_shift;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_pll_v_u1 <= 1'b0;
      fsc_car_fll_v_u1 <= 1'b0;
      fsc_car_anchor   <= 1'b0;
    end else begin
      fsc_car_pll_v_u1 <= fsc_car_is_phase && !fsc_car_hold;
      fsc_car_fll_v_u1 <= fsc_car_is_half2 && !fsc_car_hold;
      if (fsc_car_fine_was && !fsc_car_fine_on) begin
        fsc_car_anchor <= 1'b1;
      end else if (fsc_car_fine_on || (fsc_car_is_phase && !fsc_car_hold)) begin
        fsc_car_anchor <= 1'b0;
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
  wire [31:0] fsc_car_omega_next = (fsc_car_coarse_valid && !fsc_car_hold)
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
      fsc_car_dtheta <= (fsc_car_slip_u1 || fsc_car_anchor_u1) ? {fsc_car_err_u1, 16'd0} : fsc_car_kp_e_u1;
      fsc_car_dtheta_valid <= fsc_car_pll_v_u1;
      if (fsc_car_pll_v_u1) begin
        fsc_car_phase_err <= fsc_car_err_u1;
      end
      fsc_car_evt_slip <= fsc_car_slip_u1;
    end
  end

  // Note whether every symbol of the unique word saw the current loop frequency
  reg fsc_car_uw_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_uw_fresh <= 1'b0;
      fsc_car_su_fresh <= 1'b0;
    end else begin
      if (fsc_car_omega_next != fsc_car_omega) begin
        fsc_car_uw_fresh <= 1'b0;
      end else if (fsc_car_open_run[0] && !fsc_car_open[0]) begin
        fsc_car_uw_fresh <= (fsc_car_quiet >= QUIET_MIN);
      end
      if (fsc_car_close_b[0]) begin
        fsc_car_su_fresh <= fsc_car_uw_fresh;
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

  always @(posedge clk) begin
    if (fsc_car_uw_snap_v) begin
      fsc_car_ref_i <= fsc_car_su_ok ? fsc_car_su_i[23:8] : 16'sd16384;
      fsc_car_ref_q <= fsc_car_su_ok ? fsc_car_su_q[23:8] : 16'sd0;
    end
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
      fsc_car_hdr_v_h1  <= 1'b0;
      fsc_car_hdr_valid <= 1'b0;
      fsc_car_hdr_mode  <= 4'd0;
    end else begin
      fsc_car_hdr_v_h1  <= fsc_car_hdr_snap_v;
      fsc_car_hdr_valid <= fsc_car_hdr_v_h1;
      if (fsc_car_hdr_v_h1) begin
        fsc_car_hdr_mode <= fsc_car_mode_c;
      end
    end
  end

  // Note the header bits whose symbols all carried an erasure tag. A bit without any symbol (the
  // header of the frame that acquires, cut by the acquisition) is not counted as erased.
  reg [3:0] fsc_car_a_hdr_seen;
  reg [3:0] fsc_car_sh_seen;
  reg [3:0] fsc_car_a_hdr_tag;
  reg [3:0] fsc_car_sh_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_car_a_hdr_seen <= 4'b0000;
      fsc_car_sh_seen <= 4'b0000;
      fsc_car_a_hdr_tag <= 4'b0000;
      fsc_car_sh_tag <= 4'b0000;
      fsc_car_hdr_erased <= 1'b0;
    end else begin
      if (fsc_car_unsync_b || fsc_car_close_b[1]) begin
        fsc_car_a_hdr_seen <= 4'b0000;
        fsc_car_a_hdr_tag  <= 4'b0000;
      end else begin
        fsc_car_a_hdr_seen <= fsc_car_a_hdr_seen | fsc_car_c_hdr_seen;
        fsc_car_a_hdr_tag  <= fsc_car_a_hdr_tag | fsc_car_c_hdr_tag;
      end
      if (fsc_car_close_b[1]) begin
        fsc_car_sh_seen <= fsc_car_a_hdr_seen | fsc_car_c_hdr_seen;
        fsc_car_sh_tag  <= fsc_car_a_hdr_tag | fsc_car_c_hdr_tag;
      end
      if (fsc_car_hdr_v_h1) begin
        fsc_car_hdr_erased <= |(fsc_car_sh_tag & ~fsc_car_sh_seen);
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
    end else if (fsc_car_uw_seq == 2'd0) begin
      fsc_car_hdr_pend <= 1'b0;
    end
  end

endmodule
