// Timing NCO, strobe selection and lane packing

module pkd_str_nco #(
    parameter integer LANES = 4,
    parameter integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1,
    parameter integer STEP_MUL_W = 33,
    parameter integer KICK_W = 29,
    parameter integer INJ_W = 8,
    parameter integer AT_W = 24
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire        [             CNT_W-1:0] mf_smp_cnt,
    input  wire        [          LANES*16-1:0] mf_smp_i,
    input  wire        [          LANES*16-1:0] mf_smp_q,
    input  wire        [             LANES-1:0] mf_smp_tag,
    input  wire                                 str_restart,
    input  wire                                 str_inject_skip,
    input  wire                                 str_inject_insert,
    input  wire                                 str_swap,
    input  wire        [                  15:0] str_phase_init,
    input  wire        [                  15:0] str_recip,
    input  wire                                 str_mu_force,
    input  wire        [                  14:0] str_mu_value,
    input  wire        [                   1:0] str_inj_rate_skip,
    input  wire        [                   1:0] str_inj_rate_insert,
    input  wire        [LANES*(STEP_MUL_W)-1:0] str_nco_mult,
    input  wire signed [            KICK_W-1:0] str_kick,
    output reg         [             CNT_W-1:0] str_nco_cnt_s1,
    output reg signed  [            KICK_W+2:0] str_nco_kick_s1,
    output reg         [             INJ_W-1:0] str_inj_next,
    output reg                                  str_inj_dir_next,
    output reg         [                   1:0] str_inj_rate_next,
    output wire                                 str_hold,
    output reg         [             CNT_W-1:0] str_cnt_s5,
    output reg         [          LANES*64-1:0] str_tap_i_s5,
    output reg         [          LANES*64-1:0] str_tap_q_s5,
    output reg         [          LANES*15-1:0] str_mu_s5,
    output reg         [             LANES-1:0] str_tag_s5,
    output reg         [             LANES-1:0] str_mid_s5,
    output reg         [           2*LANES-1:0] str_slip_s5,
    output wire        [              AT_W-1:0] str_at_s5
);

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "pkd_str_regs.vh"

  localparam integer PH_F = PKD_STR_PHASE_F;
  localparam integer E_W = PH_F + 5;
  localparam integer FL_W = 5;
  localparam integer WIN = LANES + 3;
  localparam integer PEND_W = 3;
  localparam integer HOLD_W = 7;
  localparam [4:0] INJ_LOG = 5'd28;
  localparam [INJ_W-1:0] INJ_SAMPLES = 8;
  localparam [HOLD_W-1:0] HOLD_CLOCKS = 7'd64;
  localparam signed [KICK_W-1:0] KICK_ZERO = 29'sd0;
  localparam signed [KICK_W-1:0] KICK_MAX = 29'sd33554431;
  localparam signed [KICK_W-1:0] KICK_MIN = -29'sd33554432;
  localparam [PEND_W-1:0] PEND_MAX = 3'd7;
  localparam signed [KICK_W+1:0] SUM_MAX = 31'sd33554431;
  localparam signed [KICK_W+1:0] SUM_MIN = -31'sd33554432;

  integer j;
  integer k;

  // Register the input stream
  reg [CNT_W-1:0] str_cnt_s0;
  reg [LANES*16-1:0] str_i_s0;
  reg [LANES*16-1:0] str_q_s0;
  reg [LANES-1:0] str_tag_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_cnt_s0 <= {CNT_W{1'b0}};
    end else begin
      str_cnt_s0 <= mf_smp_cnt;
    end
  end

  always @(posedge clk) begin
    str_i_s0   <= mf_smp_i;
    str_q_s0   <= mf_smp_q;
    str_tag_s0 <= mf_smp_tag;
  end

  // Count the input samples ahead of the registered group
  localparam integer IDX_W = PKD_REF_IDX_W;
  reg [IDX_W-1:0] str_n_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_n_s0 <= {IDX_W{1'b0}};
    end else begin
      str_n_s0 <= str_n_s0 + {{(IDX_W - CNT_W) {1'b0}}, str_cnt_s0};
    end
  end

  // Sample window, three samples of history then the new lanes
  reg [15:0] str_hist_i[0:2];
  reg [15:0] str_hist_q[0:2];
  reg [2:0] str_hist_tag;
  reg [WIN*16-1:0] str_win_i_s0;
  reg [WIN*16-1:0] str_win_q_s0;
  reg [WIN-1:0] str_win_tag_s0;

  always @(*) begin
    for (j = 0; j < 3; j = j + 1) begin
      str_win_i_s0[16*j+:16] = str_hist_i[j];
      str_win_q_s0[16*j+:16] = str_hist_q[j];
      str_win_tag_s0[j]      = str_hist_tag[j];
    end
    str_win_i_s0[16*3+:16*LANES] = str_i_s0;
    str_win_q_s0[16*3+:16*LANES] = str_q_s0;
    str_win_tag_s0[3+:LANES]     = str_tag_s0;
  end

  // Shift the history by the sample count
  wire [31:0] str_cnt_wide_s0 = {{(32 - CNT_W) {1'b0}}, str_cnt_s0};

  always @(posedge clk) begin
    for (j = 0; j < 3; j = j + 1) begin
      str_hist_i[j] <= str_win_i_s0[16*(j+str_cnt_wide_s0)+:16];
      str_hist_q[j] <= str_win_q_s0[16*(j+str_cnt_wide_s0)+:16];
    end
  end

  // History after reset holds no samples, so it is tagged as erased
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_hist_tag <= 3'b111;
    end else begin
      str_hist_tag <= str_win_tag_s0[str_cnt_wide_s0+:3];
    end
  end

  // Injected timing step and loop hold. The ramp moves the phase of every sample by
  // 2^(INJ_LOG - rate) until one symbol has been added, and the loop places it in the step
  // multiples, so the strobes of a clock stay evenly spread across its lanes.
  reg [INJ_W-1:0] str_inj_left;
  reg str_inj_dir;
  reg [1:0] str_inj_rate_r;
  reg [HOLD_W-1:0] str_hold_left;
  wire [INJ_W-1:0] str_cnt_inj_s0 = {{(INJ_W - CNT_W) {1'b0}}, str_cnt_s0};
  wire [INJ_W-1:0] str_inj_take = (str_cnt_inj_s0 < str_inj_left) ? str_cnt_inj_s0 : str_inj_left;
  wire str_inj_start = (str_inject_skip || str_inject_insert) && (str_inj_left == {INJ_W{1'b0}});

  always @(*) begin
    str_inj_next      = str_inj_left - str_inj_take;
    str_inj_dir_next  = str_inj_dir;
    str_inj_rate_next = str_inj_rate_r;
    if (str_restart) begin
      str_inj_next      = {INJ_W{1'b0}};
      str_inj_dir_next  = 1'b0;
      str_inj_rate_next = 2'd0;
    end else if (str_inj_start) begin
      str_inj_dir_next  = str_inject_insert;
      str_inj_rate_next = str_inject_insert ? str_inj_rate_insert : str_inj_rate_skip;
      str_inj_next      = INJ_SAMPLES << str_inj_rate_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_inj_left   <= {INJ_W{1'b0}};
      str_inj_dir    <= 1'b0;
      str_inj_rate_r <= 2'd0;
      str_hold_left  <= {HOLD_W{1'b0}};
    end else begin
      str_inj_left   <= str_inj_next;
      str_inj_dir    <= str_inj_dir_next;
      str_inj_rate_r <= str_inj_rate_next;
      if (str_restart) begin
        str_hold_left <= {HOLD_W{1'b0}};
      end else if (str_inj_start) begin
        str_hold_left <= HOLD_CLOCKS;
      end else if ((str_inj_left == {INJ_W{1'b0}}) && (str_hold_left != {HOLD_W{1'b0}})) begin
        str_hold_left <= str_hold_left - 1'b1;
      end
    end
  end

  assign str_hold = (str_inj_left != {INJ_W{1'b0}}) || (str_hold_left != {HOLD_W{1'b0}});

  // Register the loop kick
  reg signed [KICK_W:0] str_kick_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_kick_in <= {(KICK_W + 1) {1'b0}};
    end else if (str_restart) begin
      str_kick_in <= {(KICK_W + 1) {1'b0}};
    end else begin
      str_kick_in <= {str_kick[KICK_W-1], str_kick};
    end
  end

  // Step the NCO once per input sample
  reg [PH_F-1:0] str_eta;
  reg signed [KICK_W-1:0] str_kick_pend;
  reg signed [E_W-1:0] str_e_s0[0:LANES];
  reg signed [E_W-1:0] str_base_s0;
  reg signed [KICK_W-1:0] str_kick_base_s0;
  reg signed [KICK_W+1:0] str_kick_sum_s0;
  reg signed [KICK_W-1:0] str_kick_next_s0;

  // The kick joins the step of lane 0, so a strobe that it crosses is still counted there
  always @(*) begin
    str_base_s0 = $signed({{(E_W - PH_F) {1'b0}}, str_eta}) -
        {{(E_W - KICK_W) {str_kick_pend[KICK_W-1]}}, str_kick_pend};
    str_e_s0[0] = $signed({{(E_W - PH_F) {1'b0}}, str_eta});
    for (j = 1; j <= LANES; j = j + 1) begin
      str_e_s0[j] = str_base_s0 -
          $signed({{(E_W - STEP_MUL_W) {1'b0}}, str_nco_mult[STEP_MUL_W*(j-1)+:STEP_MUL_W]});
    end
    str_kick_base_s0 = (str_cnt_s0 != {CNT_W{1'b0}}) ? KICK_ZERO : str_kick_pend;
    str_kick_sum_s0 = {{2{str_kick_base_s0[KICK_W-1]}}, str_kick_base_s0} +
        {str_kick_in[KICK_W], str_kick_in};
    if (str_kick_sum_s0 > SUM_MAX) begin
      str_kick_next_s0 = KICK_MAX;
    end else if (str_kick_sum_s0 < SUM_MIN) begin
      str_kick_next_s0 = KICK_MIN;
    end else begin
      str_kick_next_s0 = str_kick_sum_s0[KICK_W-1:0];
    end
  end

  // Phase the kick and the ramp add in this clock, for the phase monitor
  wire [KICK_W+1:0] str_inj_amount = {{(KICK_W + 2 - INJ_W) {1'b0}}, str_inj_take} <<
      (INJ_LOG - {3'd0, str_inj_rate_r});
  wire signed [KICK_W+2:0] str_kick_used_s0 = (str_cnt_s0 != {CNT_W{1'b0}}) ?
      {{3{str_kick_pend[KICK_W-1]}}, str_kick_pend} : {(KICK_W + 3) {1'b0}};
  wire signed [KICK_W+2:0] str_nco_kick_s0 = str_inj_dir ? str_kick_used_s0 + $signed(
      {1'b0, str_inj_amount}
  ) : str_kick_used_s0 - $signed(
      {1'b0, str_inj_amount}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_eta         <= {PH_F{1'b0}};
      str_kick_pend   <= {KICK_W{1'b0}};
      str_nco_cnt_s1  <= {CNT_W{1'b0}};
      str_nco_kick_s1 <= {(KICK_W + 3) {1'b0}};
    end else if (str_restart) begin
      str_eta         <= {str_phase_init, {(PH_F - 16) {1'b0}}};
      str_kick_pend   <= {KICK_W{1'b0}};
      str_nco_cnt_s1  <= {CNT_W{1'b0}};
      str_nco_kick_s1 <= {(KICK_W + 3) {1'b0}};
    end else begin
      str_eta <= str_e_s0[str_cnt_s0][PH_F-1:0];
      str_kick_pend <= str_kick_next_s0;
      str_nco_cnt_s1 <= str_cnt_s0;
      str_nco_kick_s1 <= str_nco_kick_s0;
    end
  end

  // Register phase integer parts and fractions per lane
  reg [CNT_W-1:0] str_cnt_s1;
  reg [FL_W*(LANES+1)-1:0] str_floor_s1;
  reg [LANES*16-1:0] str_frac_s1;
  reg [WIN*16-1:0] str_win_i_s1;
  reg [WIN*16-1:0] str_win_q_s1;
  reg [WIN-1:0] str_win_tag_s1;
  reg [IDX_W-1:0] str_n_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_cnt_s1 <= {CNT_W{1'b0}};
    end else if (str_restart) begin
      str_cnt_s1 <= {CNT_W{1'b0}};
    end else begin
      str_cnt_s1 <= str_cnt_s0;
    end
  end

  always @(posedge clk) begin
    for (j = 0; j <= LANES; j = j + 1) begin
      str_floor_s1[FL_W*j+:FL_W] <= str_e_s0[j][E_W-1:PH_F];
    end
    for (j = 0; j < LANES; j = j + 1) begin
      str_frac_s1[16*j+:16] <= str_e_s0[j][PH_F-1:PH_F-16];
    end
    str_win_i_s1   <= str_win_i_s0;
    str_win_q_s1   <= str_win_q_s0;
    str_win_tag_s1 <= str_win_tag_s0;
    str_n_s1       <= str_n_s0;
  end

  // Select strobes by parity and drop whole symbols on overrun
  reg str_par;
  reg str_sup;
  reg str_swap_pend;
  reg str_swap_v;
  reg [PEND_W-1:0] str_skip_pend;
  reg str_par_v;
  reg str_sup_v;
  reg [PEND_W-1:0] str_skip_v;
  reg [1:0] str_strobes;
  reg [LANES-1:0] str_emit_v;
  reg [LANES-1:0] str_mid_v;
  reg [2*LANES-1:0] str_slip_v;

  always @(*) begin
    str_par_v  = str_par;
    str_sup_v  = str_sup;
    str_swap_v = str_swap_pend || str_swap;
    str_skip_v = str_skip_pend;
    str_emit_v = {LANES{1'b0}};
    str_mid_v  = {LANES{1'b0}};
    str_slip_v = {2 * LANES{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      if (j < str_cnt_s1) begin
        str_strobes = str_floor_s1[FL_W*j+:2] - str_floor_s1[FL_W*(j+1)+:2];
      end else begin
        str_strobes = 2'd0;
      end
      case (str_strobes)
        2'd1: begin
          if (!str_par_v && str_swap_v) begin
            // Drop this on-time strobe and keep the parity, so the next strobe becomes on-time
            str_swap_v = 1'b0;
          end else begin
            if (!str_par_v) begin
              str_emit_v[j] = 1'b1;
              if (str_skip_v != {PEND_W{1'b0}}) begin
                str_slip_v[2*j+:2] = PKD_SLIP_SKIP;
                str_skip_v = str_skip_v - 1'b1;
              end
            end else if (!str_sup_v) begin
              str_emit_v[j] = 1'b1;
              str_mid_v[j]  = 1'b1;
            end
            str_sup_v = 1'b0;
            str_par_v = !str_par_v;
          end
        end
        2'd2: begin
          if (str_par_v && !str_sup_v) begin
            str_emit_v[j] = 1'b1;
            str_mid_v[j]  = 1'b1;
          end
          str_sup_v = str_par_v;
          if (str_skip_v != PEND_MAX) begin
            str_skip_v = str_skip_v + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_par       <= 1'b0;
      str_sup       <= 1'b0;
      str_skip_pend <= {PEND_W{1'b0}};
      str_swap_pend <= 1'b0;
    end else if (str_restart) begin
      str_par       <= 1'b0;
      str_sup       <= 1'b0;
      str_skip_pend <= {PEND_W{1'b0}};
      str_swap_pend <= 1'b0;
    end else begin
      str_par       <= str_par_v;
      str_sup       <= str_sup_v;
      str_skip_pend <= str_skip_v;
      str_swap_pend <= str_swap_v;
    end
  end

  reg [LANES-1:0] str_emit_s2;
  reg [LANES-1:0] str_mid_s2;
  reg [2*LANES-1:0] str_slip_s2;
  reg [LANES*16-1:0] str_frac_s2;
  reg [WIN*16-1:0] str_win_i_s2;
  reg [WIN*16-1:0] str_win_q_s2;
  reg [WIN-1:0] str_win_tag_s2;
  reg [IDX_W-1:0] str_n_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_emit_s2 <= {LANES{1'b0}};
    end else begin
      str_emit_s2 <= str_emit_v;
    end
  end

  always @(posedge clk) begin
    str_mid_s2     <= str_mid_v;
    str_slip_s2    <= str_slip_v;
    str_frac_s2    <= str_frac_s1;
    str_win_i_s2   <= str_win_i_s1;
    str_win_q_s2   <= str_win_q_s1;
    str_win_tag_s2 <= str_win_tag_s1;
    str_n_s2       <= str_n_s1;
  end

  // Pack the emitted strobes from lane 0
  reg [CNT_W-1:0] str_pos_v;
  reg [LANES*64-1:0] str_tap_i_v;
  reg [LANES*64-1:0] str_tap_q_v;
  reg [LANES*16-1:0] str_frac_v;
  reg [LANES-1:0] str_tag_v;
  reg [LANES-1:0] str_pmid_v;
  reg [2*LANES-1:0] str_pslip_v;
  reg [IDX_W-1:0] str_at_v;
  reg [CNT_W-1:0] str_at_lane_v;
  reg str_at_found;

  always @(*) begin
    str_pos_v   = {CNT_W{1'b0}};
    str_tap_i_v = {LANES * 64{1'b0}};
    str_tap_q_v = {LANES * 64{1'b0}};
    str_frac_v  = {LANES * 16{1'b0}};
    str_tag_v   = {LANES{1'b0}};
    str_pmid_v  = {LANES{1'b0}};
    str_pslip_v = {2 * LANES{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      if (str_emit_s2[j]) begin
        for (k = 0; k < LANES; k = k + 1) begin
          if (str_pos_v == k[CNT_W-1:0]) begin
            str_tap_i_v[64*k+:64] = str_win_i_s2[16*j+:64];
            str_tap_q_v[64*k+:64] = str_win_q_s2[16*j+:64];
            str_frac_v[16*k+:16]  = str_frac_s2[16*j+:16];
            str_tag_v[k]          = |str_win_tag_s2[j+:4];
            str_pmid_v[k]         = str_mid_s2[j];
            str_pslip_v[2*k+:2]   = str_slip_s2[2*j+:2];
          end
        end
        str_pos_v = str_pos_v + 1'b1;
      end
    end
  end

  // Find the first on-time item of the clock and its lane after packing
  // The strobe of lane j interpolates between window samples j + 1 and j + 2, so the item sits at
  // input sample n + j - 2 plus its fractional interval.
  reg [CNT_W-1:0] str_at_count;

  always @(*) begin
    str_at_v = {IDX_W{1'b0}};
    str_at_lane_v = {CNT_W{1'b0}};
    str_at_found = 1'b0;
    str_at_count = {CNT_W{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      if (str_emit_s2[j]) begin
        if (!str_mid_s2[j] && !str_at_found) begin
          str_at_found = 1'b1;
          str_at_v = str_n_s2 + j[IDX_W-1:0] - 16'd2;
          str_at_lane_v = str_at_count;
        end
        str_at_count = str_at_count + 1'b1;
      end
    end
  end

  reg [CNT_W-1:0] str_cnt_s3;
  reg [LANES*64-1:0] str_tap_i_s3;
  reg [LANES*64-1:0] str_tap_q_s3;
  reg [LANES*16-1:0] str_frac_s3;
  reg [LANES-1:0] str_tag_s3;
  reg [LANES-1:0] str_mid_s3;
  reg [2*LANES-1:0] str_slip_s3;
  reg [IDX_W-1:0] str_at_s3;
  reg [CNT_W-1:0] str_at_lane_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_cnt_s3 <= {CNT_W{1'b0}};
    end else begin
      str_cnt_s3 <= str_pos_v;
    end
  end

  always @(posedge clk) begin
    str_tap_i_s3 <= str_tap_i_v;
    str_tap_q_s3 <= str_tap_q_v;
    str_frac_s3  <= str_frac_v;
    str_tag_s3   <= str_tag_v;
    str_mid_s3   <= str_pmid_v;
    str_slip_s3  <= str_pslip_v;
  end

  // Multiply the phase by the reciprocal step
  reg [CNT_W-1:0] str_cnt_s4;
  reg [LANES*64-1:0] str_tap_i_s4;
  reg [LANES*64-1:0] str_tap_q_s4;
  reg [LANES*32-1:0] str_prod_s4;
  reg [LANES-1:0] str_tag_s4;
  reg [LANES-1:0] str_mid_s4;
  reg [2*LANES-1:0] str_slip_s4;
  reg [IDX_W-1:0] str_at_s4;
  reg [CNT_W-1:0] str_at_lane_s4;
  reg [IDX_W-1:0] str_at_int_s5;
  reg [CNT_W-1:0] str_at_lane_s5;
  reg [15:0] str_recip_r;
  reg str_mu_force_r;
  reg [14:0] str_mu_value_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_cnt_s4 <= {CNT_W{1'b0}};
    end else begin
      str_cnt_s4 <= str_cnt_s3;
    end
  end

  always @(posedge clk) begin
    str_recip_r    <= str_recip;
    str_mu_force_r <= str_mu_force;
    str_mu_value_r <= str_mu_value;
    for (j = 0; j < LANES; j = j + 1) begin
      str_prod_s4[32*j+:32] <= str_frac_s3[16*j+:16] * str_recip_r;
    end
    str_tap_i_s4 <= str_tap_i_s3;
    str_tap_q_s4 <= str_tap_q_s3;
    str_tag_s4   <= str_tag_s3;
    str_mid_s4   <= str_mid_s3;
    str_slip_s4  <= str_slip_s3;
  end

  // Saturate the fractional interval or force it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_cnt_s5 <= {CNT_W{1'b0}};
    end else begin
      str_cnt_s5 <= str_cnt_s4;
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < LANES; j = j + 1) begin
      if (str_mu_force_r) begin
        str_mu_s5[15*j+:15] <= str_mu_value_r;
      end else if (str_prod_s4[32*j+29+:3] != 3'd0) begin
        str_mu_s5[15*j+:15] <= 15'h7FFF;
      end else begin
        str_mu_s5[15*j+:15] <= str_prod_s4[32*j+14+:15];
      end
    end
    str_tap_i_s5 <= str_tap_i_s4;
    str_tap_q_s5 <= str_tap_q_s4;
    str_tag_s5   <= str_tag_s4;
    str_mid_s5   <= str_mid_s4;
    str_slip_s5  <= str_slip_s4;
  end

  // Carry the position of the first on-time item beside the items
  always @(posedge clk) begin
    str_at_s3 <= str_at_v;
    str_at_lane_s3 <= str_at_lane_v;
    str_at_s4 <= str_at_s3;
    str_at_lane_s4 <= str_at_lane_s3;
    str_at_int_s5 <= str_at_s4;
    str_at_lane_s5 <= str_at_lane_s4;
  end

  // Cut the interval of that item to the fraction bits
  wire [PKD_REF_FRAC_W-1:0] str_at_frac = str_mu_s5[15*str_at_lane_s5+15-PKD_REF_FRAC_W+:PKD_REF_FRAC_W];

  assign str_at_s5 = {str_at_int_s5, str_at_frac};

endmodule
