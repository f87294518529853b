// Carrier loop block sums

module pkd_fsc_acc (
    clk,
    rst_n,
    fsc_acc_cnt,
    fsc_acc_i,
    fsc_acc_q,
    fsc_acc_tag,
    fsc_acc_mid,
    fsc_acc_type,
    fsc_acc_info,
    fsc_acc_lock,
    fsc_acc_pilot_len,
    fsc_acc_quiet,
    fsc_acc_freq_step,
    fsc_acc_load,
    fsc_acc_first,
    fsc_acc_final,
    fsc_acc_su_i,
    fsc_acc_su_q,
    fsc_acc_su_a,
    fsc_acc_s1_i,
    fsc_acc_s1_q,
    fsc_acc_s2_i,
    fsc_acc_s2_q,
    fsc_acc_plus_i,
    fsc_acc_plus_q,
    fsc_acc_sp_i,
    fsc_acc_sp_q,
    fsc_acc_sh_i,
    fsc_acc_sh_q,
    fsc_acc_su_ok,
    fsc_acc_plus_ok,
    fsc_acc_sf_ok,
    fsc_acc_sp_ok,
    fsc_acc_sp_use,
    fsc_acc_sp_par,
    fsc_acc_sp_first,
    fsc_acc_sp_final,
    fsc_acc_snap_lock,
    fsc_acc_uw_snap_v,
    fsc_acc_pil_snap_v,
    fsc_acc_hdr_snap_v,
    fsc_acc_su_fresh,
    fsc_acc_sf_loaded,
    fsc_acc_sh_seen,
    fsc_acc_sh_tag
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer INFO_W = 9;
  localparam integer ACC_W = 24;
  localparam integer INFO_SYNC = 0;
  localparam integer INFO_LAST = 1;
  localparam integer INFO_H1 = 2;
  localparam integer INFO_H2 = 3;
  localparam integer INFO_SIGN = 4;
  localparam integer INFO_HBIT = 5;
  localparam integer INFO_STEP = 7;
  localparam integer INFO_REP = 8;
  localparam [3:0] QUIET_MIN = 4'd14;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_acc_cnt;
  input wire [LANES*16-1:0] fsc_acc_i;
  input wire [LANES*16-1:0] fsc_acc_q;
  input wire [LANES-1:0] fsc_acc_tag;
  input wire [LANES-1:0] fsc_acc_mid;
  input wire [2*LANES-1:0] fsc_acc_type;
  input wire [LANES*INFO_W-1:0] fsc_acc_info;
  input wire fsc_acc_lock;
  input wire [7:0] fsc_acc_pilot_len;
  input wire [3:0] fsc_acc_quiet;
  input wire fsc_acc_freq_step;
  input wire fsc_acc_load;
  input wire fsc_acc_first;
  input wire fsc_acc_final;
  output reg signed [ACC_W-1:0] fsc_acc_su_i;
  output reg signed [ACC_W-1:0] fsc_acc_su_q;
  output reg [ACC_W-1:0] fsc_acc_su_a;
  output reg signed [ACC_W-1:0] fsc_acc_s1_i;
  output reg signed [ACC_W-1:0] fsc_acc_s1_q;
  output reg signed [ACC_W-1:0] fsc_acc_s2_i;
  output reg signed [ACC_W-1:0] fsc_acc_s2_q;
  output reg signed [ACC_W-1:0] fsc_acc_plus_i;
  output reg signed [ACC_W-1:0] fsc_acc_plus_q;
  output reg signed [ACC_W-1:0] fsc_acc_sp_i;
  output reg signed [ACC_W-1:0] fsc_acc_sp_q;
  output reg [4*ACC_W-1:0] fsc_acc_sh_i;
  output reg [4*ACC_W-1:0] fsc_acc_sh_q;
  output reg fsc_acc_su_ok;
  output reg fsc_acc_plus_ok;
  output reg fsc_acc_sf_ok;
  output reg fsc_acc_sp_ok;
  output reg fsc_acc_sp_use;
  output reg fsc_acc_sp_par;
  output reg fsc_acc_sp_first;
  output reg fsc_acc_sp_final;
  output reg fsc_acc_snap_lock;
  output reg fsc_acc_uw_snap_v;
  output reg fsc_acc_pil_snap_v;
  output reg fsc_acc_hdr_snap_v;
  output reg fsc_acc_su_fresh;
  output reg fsc_acc_sf_loaded;
  output reg [3:0] fsc_acc_sh_seen;
  output reg [3:0] fsc_acc_sh_tag;

  integer l;
  integer b;

  // Classify the on-time items of the clock
  // An inserted item takes part in no block, so that it can neither reopen a closed block nor
  // add to the sums of the block whose position it repeats.
  reg [LANES-1:0] fsc_acc_on;
  reg fsc_acc_unsync;

  always @(*) begin
    fsc_acc_unsync = 1'b0;
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_acc_on[l] = (l < fsc_acc_cnt) && !fsc_acc_mid[l] && fsc_acc_info[INFO_W*l+INFO_SYNC]
          && !fsc_acc_info[INFO_W*l+INFO_REP];
      if ((l < fsc_acc_cnt) && !fsc_acc_mid[l] && !fsc_acc_info[INFO_W*l+INFO_SYNC]) begin
        fsc_acc_unsync = 1'b1;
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

  // Take the one's complement for the magnitude, because the coherence test needs no exact value
  function [ACC_W-1:0] fsc_acc_mag;
    input [ACC_W-1:0] v;
    begin
      fsc_acc_mag = v[ACC_W-1] ? ~v : v;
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
  reg [LANES*ACC_W-1:0] fsc_acc_m_uw_i;
  reg [LANES*ACC_W-1:0] fsc_acc_m_uw_q;
  reg [LANES*ACC_W-1:0] fsc_acc_m_uw_ai;
  reg [LANES*ACC_W-1:0] fsc_acc_m_uw_aq;
  reg [LANES*ACC_W-1:0] fsc_acc_m_plus_i;
  reg [LANES*ACC_W-1:0] fsc_acc_m_plus_q;
  reg [LANES*ACC_W-1:0] fsc_acc_m_h1_i;
  reg [LANES*ACC_W-1:0] fsc_acc_m_h1_q;
  reg [LANES*ACC_W-1:0] fsc_acc_m_h2_i;
  reg [LANES*ACC_W-1:0] fsc_acc_m_h2_q;
  reg [LANES*ACC_W-1:0] fsc_acc_m_pil_i;
  reg [LANES*ACC_W-1:0] fsc_acc_m_pil_q;
  reg [4*LANES*ACC_W-1:0] fsc_acc_m_hdr_i;
  reg [4*LANES*ACC_W-1:0] fsc_acc_m_hdr_q;
  reg [LANES-1:0] fsc_acc_b_uw;
  reg [LANES-1:0] fsc_acc_b_plus;
  reg [LANES-1:0] fsc_acc_b_h1;
  reg [LANES-1:0] fsc_acc_b_h2;
  reg [LANES-1:0] fsc_acc_b_pil;
  reg [3:0] fsc_acc_b_hdr;
  reg [3:0] fsc_acc_b_hdr_tag;
  reg signed [ACC_W-1:0] fsc_acc_yi;
  reg signed [ACC_W-1:0] fsc_acc_yq;
  reg [1:0] fsc_acc_hb;
  reg fsc_acc_use;

  always @(*) begin
    fsc_acc_m_hdr_i = {4 * LANES * ACC_W{1'b0}};
    fsc_acc_m_hdr_q = {4 * LANES * ACC_W{1'b0}};
    fsc_acc_b_hdr = 4'b0000;
    fsc_acc_b_hdr_tag = 4'b0000;
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_acc_yi = {{(ACC_W - 16) {fsc_acc_i[16*l+15]}}, fsc_acc_i[16*l+:16]};
      fsc_acc_yq = {{(ACC_W - 16) {fsc_acc_q[16*l+15]}}, fsc_acc_q[16*l+:16]};
      fsc_acc_hb = fsc_acc_info[INFO_W*l+INFO_HBIT+:2];
      fsc_acc_use = fsc_acc_on[l] && !fsc_acc_tag[l];
      fsc_acc_b_uw[l] = fsc_acc_use && (fsc_acc_type[2*l+:2] == PKD_TYPE_UW);
      fsc_acc_b_plus[l] = fsc_acc_b_uw[l] && !fsc_acc_info[INFO_W*l+INFO_SIGN];
      fsc_acc_b_h1[l] = fsc_acc_b_uw[l] && fsc_acc_info[INFO_W*l+INFO_H1];
      fsc_acc_b_h2[l] = fsc_acc_b_uw[l] && fsc_acc_info[INFO_W*l+INFO_H2];
      fsc_acc_b_pil[l] = fsc_acc_use && (fsc_acc_type[2*l+:2] == PKD_TYPE_PILOT);
      fsc_acc_m_pil_i[ACC_W*l+:ACC_W] = fsc_acc_b_pil[l] ? fsc_acc_yi : {ACC_W{1'b0}};
      fsc_acc_m_pil_q[ACC_W*l+:ACC_W] = fsc_acc_b_pil[l] ? fsc_acc_yq : {ACC_W{1'b0}};
      // Sum the word's +1 symbols unsigned as well, because a DC offset then enters the angle of
      // that sum as it enters a pilot block's, while the pattern-weighted sum cancels it
      fsc_acc_m_plus_i[ACC_W*l+:ACC_W] = fsc_acc_b_plus[l] ? fsc_acc_yi : {ACC_W{1'b0}};
      fsc_acc_m_plus_q[ACC_W*l+:ACC_W] = fsc_acc_b_plus[l] ? fsc_acc_yq : {ACC_W{1'b0}};
      if (fsc_acc_use && (fsc_acc_type[2*l+:2] == PKD_TYPE_HDR)) begin
        fsc_acc_m_hdr_i[ACC_W*(LANES*fsc_acc_hb+l)+:ACC_W] = fsc_acc_yi;
        fsc_acc_m_hdr_q[ACC_W*(LANES*fsc_acc_hb+l)+:ACC_W] = fsc_acc_yq;
        fsc_acc_b_hdr[fsc_acc_hb] = 1'b1;
      end
      if (fsc_acc_on[l] && fsc_acc_tag[l] && (fsc_acc_type[2*l+:2] == PKD_TYPE_HDR)) begin
        fsc_acc_b_hdr_tag[fsc_acc_hb] = 1'b1;
      end
      if (fsc_acc_info[INFO_W*l+INFO_SIGN]) begin
        fsc_acc_yi = -fsc_acc_yi;
        fsc_acc_yq = -fsc_acc_yq;
      end
      fsc_acc_m_uw_i[ACC_W*l+:ACC_W]  = fsc_acc_b_uw[l] ? fsc_acc_yi : {ACC_W{1'b0}};
      fsc_acc_m_uw_q[ACC_W*l+:ACC_W]  = fsc_acc_b_uw[l] ? fsc_acc_yq : {ACC_W{1'b0}};
      fsc_acc_m_uw_ai[ACC_W*l+:ACC_W] = fsc_acc_b_uw[l] ? fsc_acc_mag(fsc_acc_yi) : {ACC_W{1'b0}};
      fsc_acc_m_uw_aq[ACC_W*l+:ACC_W] = fsc_acc_b_uw[l] ? fsc_acc_mag(fsc_acc_yq) : {ACC_W{1'b0}};
      fsc_acc_m_h1_i[ACC_W*l+:ACC_W]  = fsc_acc_b_h1[l] ? fsc_acc_yi : {ACC_W{1'b0}};
      fsc_acc_m_h1_q[ACC_W*l+:ACC_W]  = fsc_acc_b_h1[l] ? fsc_acc_yq : {ACC_W{1'b0}};
      fsc_acc_m_h2_i[ACC_W*l+:ACC_W]  = fsc_acc_b_h2[l] ? fsc_acc_yi : {ACC_W{1'b0}};
      fsc_acc_m_h2_q[ACC_W*l+:ACC_W]  = fsc_acc_b_h2[l] ? fsc_acc_yq : {ACC_W{1'b0}};
    end
  end

  // Register the sums of the clock per block
  reg signed [ACC_W-1:0] fsc_acc_c_uw_i;
  reg signed [ACC_W-1:0] fsc_acc_c_uw_q;
  reg [ACC_W-1:0] fsc_acc_c_uw_ai;
  reg [ACC_W-1:0] fsc_acc_c_uw_aq;
  reg signed [ACC_W-1:0] fsc_acc_c_h1_i;
  reg signed [ACC_W-1:0] fsc_acc_c_h1_q;
  reg signed [ACC_W-1:0] fsc_acc_c_h2_i;
  reg signed [ACC_W-1:0] fsc_acc_c_h2_q;
  reg signed [ACC_W-1:0] fsc_acc_c_pil_i;
  reg signed [ACC_W-1:0] fsc_acc_c_pil_q;
  reg [4*ACC_W-1:0] fsc_acc_c_hdr_i;
  reg [4*ACC_W-1:0] fsc_acc_c_hdr_q;
  reg [2:0] fsc_acc_n_uw;
  reg [2:0] fsc_acc_n_h1;
  reg [2:0] fsc_acc_n_h2;
  reg [2:0] fsc_acc_n_pil;
  reg [3:0] fsc_acc_c_hdr_seen;
  reg [3:0] fsc_acc_c_hdr_tag;

  always @(posedge clk) begin
    fsc_acc_c_hdr_seen <= fsc_acc_b_hdr;
    fsc_acc_c_hdr_tag <= fsc_acc_b_hdr_tag;
    fsc_acc_c_uw_i <= lane_sum(fsc_acc_m_uw_i);
    fsc_acc_c_uw_q <= lane_sum(fsc_acc_m_uw_q);
    fsc_acc_c_uw_ai <= lane_sum(fsc_acc_m_uw_ai);
    fsc_acc_c_uw_aq <= lane_sum(fsc_acc_m_uw_aq);
    fsc_acc_c_h1_i <= lane_sum(fsc_acc_m_h1_i);
    fsc_acc_c_h1_q <= lane_sum(fsc_acc_m_h1_q);
    fsc_acc_c_h2_i <= lane_sum(fsc_acc_m_h2_i);
    fsc_acc_c_h2_q <= lane_sum(fsc_acc_m_h2_q);
    fsc_acc_c_pil_i <= lane_sum(fsc_acc_m_pil_i);
    fsc_acc_c_pil_q <= lane_sum(fsc_acc_m_pil_q);
    for (b = 0; b < 4; b = b + 1) begin
      fsc_acc_c_hdr_i[ACC_W*b+:ACC_W] <= lane_sum(fsc_acc_m_hdr_i[LANES*ACC_W*b+:LANES*ACC_W]);
      fsc_acc_c_hdr_q[ACC_W*b+:ACC_W] <= lane_sum(fsc_acc_m_hdr_q[LANES*ACC_W*b+:LANES*ACC_W]);
    end
    fsc_acc_n_uw  <= lane_count(fsc_acc_b_uw);
    fsc_acc_n_h1  <= lane_count(fsc_acc_b_h1);
    fsc_acc_n_h2  <= lane_count(fsc_acc_b_h2);
    fsc_acc_n_pil <= lane_count(fsc_acc_b_pil);
  end

  // Note a phase step inside the unique word, which would bias the half-word slope
  reg fsc_acc_uw_par;
  reg fsc_acc_uw_have;
  reg fsc_acc_uw_mixed;
  reg fsc_acc_par_run;
  reg fsc_acc_have_run;
  reg fsc_acc_mixed_run;

  always @(*) begin
    fsc_acc_par_run   = fsc_acc_uw_par;
    fsc_acc_have_run  = fsc_acc_uw_have;
    fsc_acc_mixed_run = fsc_acc_uw_mixed;
    for (l = 0; l < LANES; l = l + 1) begin
      if (fsc_acc_on[l] && (fsc_acc_type[2*l+:2] == PKD_TYPE_UW)) begin
        if (fsc_acc_have_run && (fsc_acc_par_run != fsc_acc_info[INFO_W*l+INFO_STEP])) begin
          fsc_acc_mixed_run = 1'b1;
        end
        fsc_acc_par_run  = fsc_acc_info[INFO_W*l+INFO_STEP];
        fsc_acc_have_run = 1'b1;
      end
    end
  end

  // Note the step parity of each pilot block, whether the loop frequency changed under it and
  // the layout flags of its clocks
  reg fsc_acc_pil_par;
  reg fsc_acc_pil_have;
  reg fsc_acc_pil_bad;
  reg fsc_acc_pil_par_run;
  reg fsc_acc_pil_have_run;
  reg fsc_acc_pil_bad_run;
  reg fsc_acc_pil_first;
  reg fsc_acc_pil_final;
  reg fsc_acc_pil_first_run;
  reg fsc_acc_pil_final_run;

  always @(*) begin
    fsc_acc_pil_par_run   = fsc_acc_pil_par;
    fsc_acc_pil_have_run  = fsc_acc_pil_have;
    fsc_acc_pil_bad_run   = fsc_acc_pil_bad;
    fsc_acc_pil_first_run = fsc_acc_pil_first;
    fsc_acc_pil_final_run = fsc_acc_pil_final;
    for (l = 0; l < LANES; l = l + 1) begin
      if (fsc_acc_on[l] && (fsc_acc_type[2*l+:2] == PKD_TYPE_PILOT)) begin
        fsc_acc_pil_first_run = fsc_acc_first;
        fsc_acc_pil_final_run = fsc_acc_final;
        if ((fsc_acc_pil_have_run && (fsc_acc_pil_par_run != fsc_acc_info[INFO_W*l+INFO_STEP]))
            || (fsc_acc_quiet < QUIET_MIN)) begin
          fsc_acc_pil_bad_run = 1'b1;
        end
        fsc_acc_pil_par_run  = fsc_acc_info[INFO_W*l+INFO_STEP];
        fsc_acc_pil_have_run = 1'b1;
      end
    end
  end

  // Close a block on its last symbol or on a symbol of another kind
  reg [2:0] fsc_acc_open;
  reg [2:0] fsc_acc_open_run;
  reg [2:0] fsc_acc_close;
  reg [1:0] fsc_acc_ty;

  always @(*) begin
    fsc_acc_open_run = fsc_acc_open;
    fsc_acc_close = 3'b000;
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_acc_ty = fsc_acc_type[2*l+:2];
      if (fsc_acc_on[l]) begin
        for (b = 0; b < 3; b = b + 1) begin
          if (fsc_acc_ty == b[1:0]) begin
            fsc_acc_open_run[b] = 1'b1;
            if (fsc_acc_info[INFO_W*l+INFO_LAST]) begin
              fsc_acc_close[b] = 1'b1;
            end
          end else if (fsc_acc_open_run[b]) begin
            fsc_acc_close[b] = 1'b1;
          end
        end
      end
    end
  end

  // Register the block decisions beside the sums
  reg [2:0] fsc_acc_close_b;
  reg fsc_acc_unsync_b;
  reg fsc_acc_mixed_b;
  reg fsc_acc_lock_b;
  reg fsc_acc_pil_par_b;
  reg fsc_acc_pil_bad_b;
  reg fsc_acc_pil_first_b;
  reg fsc_acc_pil_final_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_acc_close_b <= 3'b000;
      fsc_acc_unsync_b <= 1'b0;
      fsc_acc_mixed_b <= 1'b0;
      fsc_acc_lock_b <= 1'b0;
      fsc_acc_pil_par_b <= 1'b0;
      fsc_acc_pil_bad_b <= 1'b0;
      fsc_acc_pil_first_b <= 1'b0;
      fsc_acc_pil_final_b <= 1'b0;
    end else begin
      fsc_acc_close_b <= fsc_acc_close;
      fsc_acc_unsync_b <= fsc_acc_unsync;
      fsc_acc_mixed_b <= fsc_acc_mixed_run;
      fsc_acc_lock_b <= fsc_acc_lock;
      fsc_acc_pil_par_b <= fsc_acc_pil_par_run;
      fsc_acc_pil_bad_b <= fsc_acc_pil_bad_run;
      fsc_acc_pil_first_b <= fsc_acc_pil_first_run;
      fsc_acc_pil_final_b <= fsc_acc_pil_final_run;
    end
  end

  // Hold the running sums
  reg signed [ACC_W-1:0] fsc_acc_a_uw_i;
  reg signed [ACC_W-1:0] fsc_acc_a_uw_q;
  reg [ACC_W-1:0] fsc_acc_a_uw_a;
  reg signed [ACC_W-1:0] fsc_acc_a_h1_i;
  reg signed [ACC_W-1:0] fsc_acc_a_h1_q;
  reg signed [ACC_W-1:0] fsc_acc_a_h2_i;
  reg signed [ACC_W-1:0] fsc_acc_a_h2_q;
  reg signed [ACC_W-1:0] fsc_acc_a_pil_i;
  reg signed [ACC_W-1:0] fsc_acc_a_pil_q;
  reg [4*ACC_W-1:0] fsc_acc_a_hdr_i;
  reg [4*ACC_W-1:0] fsc_acc_a_hdr_q;
  reg [7:0] fsc_acc_k_uw;
  reg [7:0] fsc_acc_k_h1;
  reg [7:0] fsc_acc_k_h2;
  reg [7:0] fsc_acc_k_pil;
  reg [4*ACC_W-1:0] fsc_acc_s_hdr_i;
  reg [4*ACC_W-1:0] fsc_acc_s_hdr_q;

  always @(*) begin
    for (b = 0; b < 4; b = b + 1) begin
      fsc_acc_s_hdr_i[ACC_W*b+:ACC_W] = fsc_acc_a_hdr_i[ACC_W*b+:ACC_W] + fsc_acc_c_hdr_i[ACC_W*b+:ACC_W];
      fsc_acc_s_hdr_q[ACC_W*b+:ACC_W] = fsc_acc_a_hdr_q[ACC_W*b+:ACC_W] + fsc_acc_c_hdr_q[ACC_W*b+:ACC_W];
    end
  end

  // Snapshots of closed blocks

  always @(posedge clk) begin
    if (fsc_acc_close_b[0]) begin
      fsc_acc_su_i <= fsc_acc_a_uw_i + fsc_acc_c_uw_i;
      fsc_acc_su_q <= fsc_acc_a_uw_q + fsc_acc_c_uw_q;
      fsc_acc_su_a <= fsc_acc_a_uw_a + fsc_acc_c_uw_ai + fsc_acc_c_uw_aq;
      fsc_acc_s1_i <= fsc_acc_a_h1_i + fsc_acc_c_h1_i;
      fsc_acc_s1_q <= fsc_acc_a_h1_q + fsc_acc_c_h1_q;
      fsc_acc_s2_i <= fsc_acc_a_h2_i + fsc_acc_c_h2_i;
      fsc_acc_s2_q <= fsc_acc_a_h2_q + fsc_acc_c_h2_q;
    end
    if (fsc_acc_close_b[2]) begin
      fsc_acc_sp_i <= fsc_acc_a_pil_i + fsc_acc_c_pil_i;
      fsc_acc_sp_q <= fsc_acc_a_pil_q + fsc_acc_c_pil_q;
    end
    if (fsc_acc_close_b[1]) begin
      fsc_acc_sh_i <= fsc_acc_s_hdr_i;
      fsc_acc_sh_q <= fsc_acc_s_hdr_q;
    end
  end

  // Snapshot flags, reset so that a header closed before any unique word has no reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_acc_su_ok <= 1'b0;
      fsc_acc_sf_ok <= 1'b0;
      fsc_acc_sp_ok <= 1'b0;
      fsc_acc_sp_use <= 1'b0;
      fsc_acc_sp_par <= 1'b0;
      fsc_acc_sp_first <= 1'b0;
      fsc_acc_sp_final <= 1'b0;
      fsc_acc_snap_lock <= 1'b0;
    end else begin
      if (fsc_acc_close_b[0]) begin
        fsc_acc_su_ok <= (fsc_acc_k_uw != 8'd0) || (fsc_acc_n_uw != 3'd0);
        fsc_acc_sf_ok <= ((fsc_acc_k_h1 != 8'd0) || (fsc_acc_n_h1 != 3'd0))
            && ((fsc_acc_k_h2 != 8'd0) || (fsc_acc_n_h2 != 3'd0)) && !fsc_acc_mixed_b;
      end
      if (fsc_acc_close_b[2]) begin
        fsc_acc_sp_ok <= (fsc_acc_k_pil != 8'd0) || (fsc_acc_n_pil != 3'd0);
        fsc_acc_sp_use <= (({1'b0, fsc_acc_k_pil} + {6'd0, fsc_acc_n_pil}) == {1'b0, fsc_acc_pilot_len})
            && !fsc_acc_pil_bad_b;
        fsc_acc_sp_par <= fsc_acc_pil_par_b;
        fsc_acc_sp_first <= fsc_acc_pil_first_b;
        fsc_acc_sp_final <= fsc_acc_pil_final_b;
      end
      if (fsc_acc_close_b[0] || fsc_acc_close_b[2]) begin
        fsc_acc_snap_lock <= fsc_acc_lock_b;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_acc_open <= 3'b000;
      fsc_acc_a_uw_i <= {ACC_W{1'b0}};
      fsc_acc_a_uw_q <= {ACC_W{1'b0}};
      fsc_acc_a_uw_a <= {ACC_W{1'b0}};
      fsc_acc_a_h1_i <= {ACC_W{1'b0}};
      fsc_acc_a_h1_q <= {ACC_W{1'b0}};
      fsc_acc_a_h2_i <= {ACC_W{1'b0}};
      fsc_acc_a_h2_q <= {ACC_W{1'b0}};
      fsc_acc_a_pil_i <= {ACC_W{1'b0}};
      fsc_acc_a_pil_q <= {ACC_W{1'b0}};
      fsc_acc_a_hdr_i <= {4 * ACC_W{1'b0}};
      fsc_acc_a_hdr_q <= {4 * ACC_W{1'b0}};
      fsc_acc_k_uw <= 8'd0;
      fsc_acc_k_h1 <= 8'd0;
      fsc_acc_k_h2 <= 8'd0;
      fsc_acc_k_pil <= 8'd0;
      fsc_acc_uw_snap_v <= 1'b0;
      fsc_acc_pil_snap_v <= 1'b0;
      fsc_acc_hdr_snap_v <= 1'b0;
      fsc_acc_uw_par <= 1'b0;
      fsc_acc_uw_have <= 1'b0;
      fsc_acc_uw_mixed <= 1'b0;
      fsc_acc_pil_par <= 1'b0;
      fsc_acc_pil_have <= 1'b0;
      fsc_acc_pil_bad <= 1'b0;
      fsc_acc_pil_first <= 1'b0;
      fsc_acc_pil_final <= 1'b0;
    end else begin
      if (fsc_acc_unsync || fsc_acc_close[2]) begin
        fsc_acc_pil_par   <= 1'b0;
        fsc_acc_pil_have  <= 1'b0;
        fsc_acc_pil_bad   <= 1'b0;
        fsc_acc_pil_first <= 1'b0;
        fsc_acc_pil_final <= 1'b0;
      end else begin
        fsc_acc_pil_par   <= fsc_acc_pil_par_run;
        fsc_acc_pil_have  <= fsc_acc_pil_have_run;
        fsc_acc_pil_bad   <= fsc_acc_pil_bad_run;
        fsc_acc_pil_first <= fsc_acc_pil_first_run;
        fsc_acc_pil_final <= fsc_acc_pil_final_run;
      end
      fsc_acc_uw_snap_v <= fsc_acc_close_b[0] && !fsc_acc_unsync_b;
      if (fsc_acc_unsync || fsc_acc_close[0]) begin
        fsc_acc_uw_par   <= 1'b0;
        fsc_acc_uw_have  <= 1'b0;
        fsc_acc_uw_mixed <= 1'b0;
      end else begin
        fsc_acc_uw_par   <= fsc_acc_par_run;
        fsc_acc_uw_have  <= fsc_acc_have_run;
        fsc_acc_uw_mixed <= fsc_acc_mixed_run;
      end
      fsc_acc_hdr_snap_v <= fsc_acc_close_b[1] && !fsc_acc_unsync_b;
      fsc_acc_pil_snap_v <= fsc_acc_close_b[2] && !fsc_acc_unsync_b;
      if (fsc_acc_unsync) begin
        fsc_acc_open <= 3'b000;
      end else begin
        fsc_acc_open <= fsc_acc_open_run & ~fsc_acc_close;
      end
      if (fsc_acc_unsync_b || fsc_acc_close_b[0]) begin
        fsc_acc_a_uw_i <= {ACC_W{1'b0}};
        fsc_acc_a_uw_q <= {ACC_W{1'b0}};
        fsc_acc_a_uw_a <= {ACC_W{1'b0}};
        fsc_acc_a_h1_i <= {ACC_W{1'b0}};
        fsc_acc_a_h1_q <= {ACC_W{1'b0}};
        fsc_acc_a_h2_i <= {ACC_W{1'b0}};
        fsc_acc_a_h2_q <= {ACC_W{1'b0}};
        fsc_acc_k_uw   <= 8'd0;
        fsc_acc_k_h1   <= 8'd0;
        fsc_acc_k_h2   <= 8'd0;
      end else begin
        fsc_acc_a_uw_i <= fsc_acc_a_uw_i + fsc_acc_c_uw_i;
        fsc_acc_a_uw_q <= fsc_acc_a_uw_q + fsc_acc_c_uw_q;
        fsc_acc_a_uw_a <= fsc_acc_a_uw_a + fsc_acc_c_uw_ai + fsc_acc_c_uw_aq;
        fsc_acc_a_h1_i <= fsc_acc_a_h1_i + fsc_acc_c_h1_i;
        fsc_acc_a_h1_q <= fsc_acc_a_h1_q + fsc_acc_c_h1_q;
        fsc_acc_a_h2_i <= fsc_acc_a_h2_i + fsc_acc_c_h2_i;
        fsc_acc_a_h2_q <= fsc_acc_a_h2_q + fsc_acc_c_h2_q;
        fsc_acc_k_uw   <= fsc_acc_k_uw + {5'd0, fsc_acc_n_uw};
        fsc_acc_k_h1   <= fsc_acc_k_h1 + {5'd0, fsc_acc_n_h1};
        fsc_acc_k_h2   <= fsc_acc_k_h2 + {5'd0, fsc_acc_n_h2};
      end
      if (fsc_acc_unsync_b || fsc_acc_close_b[1]) begin
        fsc_acc_a_hdr_i <= {4 * ACC_W{1'b0}};
        fsc_acc_a_hdr_q <= {4 * ACC_W{1'b0}};
      end else begin
        fsc_acc_a_hdr_i <= fsc_acc_s_hdr_i;
        fsc_acc_a_hdr_q <= fsc_acc_s_hdr_q;
      end
      if (fsc_acc_unsync_b || fsc_acc_close_b[2]) begin
        fsc_acc_a_pil_i <= {ACC_W{1'b0}};
        fsc_acc_a_pil_q <= {ACC_W{1'b0}};
        fsc_acc_k_pil   <= 8'd0;
      end else begin
        fsc_acc_a_pil_i <= fsc_acc_a_pil_i + fsc_acc_c_pil_i;
        fsc_acc_a_pil_q <= fsc_acc_a_pil_q + fsc_acc_c_pil_q;
        fsc_acc_k_pil   <= fsc_acc_k_pil + {5'd0, fsc_acc_n_pil};
      end
    end
  end

  // Sum the word's +1 symbols beside the word sums
  reg signed [ACC_W-1:0] fsc_acc_c_plus_i;
  reg signed [ACC_W-1:0] fsc_acc_c_plus_q;
  reg fsc_acc_c_plus_seen;
  reg signed [ACC_W-1:0] fsc_acc_a_plus_i;
  reg signed [ACC_W-1:0] fsc_acc_a_plus_q;
  reg fsc_acc_a_plus_seen;

  always @(posedge clk) begin
    fsc_acc_c_plus_i <= lane_sum(fsc_acc_m_plus_i);
    fsc_acc_c_plus_q <= lane_sum(fsc_acc_m_plus_q);
    if (fsc_acc_close_b[0]) begin
      fsc_acc_plus_i <= fsc_acc_a_plus_i + fsc_acc_c_plus_i;
      fsc_acc_plus_q <= fsc_acc_a_plus_q + fsc_acc_c_plus_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_acc_c_plus_seen <= 1'b0;
      fsc_acc_a_plus_i <= {ACC_W{1'b0}};
      fsc_acc_a_plus_q <= {ACC_W{1'b0}};
      fsc_acc_a_plus_seen <= 1'b0;
      fsc_acc_plus_ok <= 1'b0;
    end else begin
      fsc_acc_c_plus_seen <= |fsc_acc_b_plus;
      if (fsc_acc_unsync_b || fsc_acc_close_b[0]) begin
        fsc_acc_a_plus_i <= {ACC_W{1'b0}};
        fsc_acc_a_plus_q <= {ACC_W{1'b0}};
        fsc_acc_a_plus_seen <= 1'b0;
      end else begin
        fsc_acc_a_plus_i <= fsc_acc_a_plus_i + fsc_acc_c_plus_i;
        fsc_acc_a_plus_q <= fsc_acc_a_plus_q + fsc_acc_c_plus_q;
        fsc_acc_a_plus_seen <= fsc_acc_a_plus_seen || fsc_acc_c_plus_seen;
      end
      if (fsc_acc_close_b[0]) begin
        fsc_acc_plus_ok <= fsc_acc_a_plus_seen || fsc_acc_c_plus_seen;
      end
    end
  end

  // Note whether every symbol of the unique word saw the current loop frequency
  reg fsc_acc_uw_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_acc_uw_fresh <= 1'b0;
      fsc_acc_su_fresh <= 1'b0;
    end else begin
      if (fsc_acc_freq_step) begin
        fsc_acc_uw_fresh <= 1'b0;
      end else if (fsc_acc_open_run[0] && !fsc_acc_open[0]) begin
        fsc_acc_uw_fresh <= (fsc_acc_quiet >= QUIET_MIN);
      end
      if (fsc_acc_close_b[0]) begin
        fsc_acc_su_fresh <= fsc_acc_uw_fresh;
      end
    end
  end

  // Note whether every symbol of the unique word came after the last coarse load
  // Only a load clears the flag, so the pilot loop's own updates before lock keep the pull-in. The
  // snapshot is cleared as well, because a load can still come before the half-word slope is used.
  reg [3:0] fsc_acc_load_quiet;
  reg fsc_acc_uw_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_acc_load_quiet <= 4'd15;
      fsc_acc_uw_loaded  <= 1'b0;
      fsc_acc_sf_loaded  <= 1'b0;
    end else begin
      if (fsc_acc_load) begin
        fsc_acc_load_quiet <= 4'd0;
      end else if (fsc_acc_load_quiet != 4'd15) begin
        fsc_acc_load_quiet <= fsc_acc_load_quiet + 4'd1;
      end
      if (fsc_acc_load) begin
        fsc_acc_uw_loaded <= 1'b0;
      end else if (fsc_acc_open_run[0] && !fsc_acc_open[0]) begin
        fsc_acc_uw_loaded <= (fsc_acc_load_quiet >= QUIET_MIN);
      end
      if (fsc_acc_load) begin
        fsc_acc_sf_loaded <= 1'b0;
      end else if (fsc_acc_close_b[0]) begin
        fsc_acc_sf_loaded <= fsc_acc_uw_loaded;
      end
    end
  end

  // Note the header bits whose symbols all carried an erasure tag. A bit without any symbol (the
  // header of the frame that acquires, cut by the acquisition) is not counted as erased.
  reg [3:0] fsc_acc_a_hdr_seen;
  reg [3:0] fsc_acc_a_hdr_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_acc_a_hdr_seen <= 4'b0000;
      fsc_acc_sh_seen <= 4'b0000;
      fsc_acc_a_hdr_tag <= 4'b0000;
      fsc_acc_sh_tag <= 4'b0000;
    end else begin
      if (fsc_acc_unsync_b || fsc_acc_close_b[1]) begin
        fsc_acc_a_hdr_seen <= 4'b0000;
        fsc_acc_a_hdr_tag  <= 4'b0000;
      end else begin
        fsc_acc_a_hdr_seen <= fsc_acc_a_hdr_seen | fsc_acc_c_hdr_seen;
        fsc_acc_a_hdr_tag  <= fsc_acc_a_hdr_tag | fsc_acc_c_hdr_tag;
      end
      if (fsc_acc_close_b[1]) begin
        fsc_acc_sh_seen <= fsc_acc_a_hdr_seen | fsc_acc_c_hdr_seen;
        fsc_acc_sh_tag  <= fsc_acc_a_hdr_tag | fsc_acc_c_hdr_tag;
      end
    end
  end

endmodule
