// Front-end loop hold from the symbol positions

module pkd_fsc_ref (
    clk,
    rst_n,
    fsc_state,
    fsc_str_lock,
    fsc_cnt_s1,
    fsc_mid_s1,
    fsc_slip_s1,
    fsc_pos_s1,
    str_t2_at,
    dec_map_from,
    dec_map_base,
    dec_map_stages,
    fe_ref_grp,
    fsc_frame_len_r,
    fsc_hdr_end_r,
    fsc_first_pilot_r,
    fsc_period_r,
    fsc_pilot_len_r,
    reg_ref_hold,
    reg_ref_guard,
    fsc_ref_hold,
    fsc_ref_grp
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fsc_regs.vh"
  `include "pkd_dec_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer POS_W = PKD_POS_W;
  localparam integer GUARD_W = PKD_FSC_REF_GUARD_W;
  localparam integer IDX_W = PKD_REF_IDX_W;
  localparam integer FRAC_W = PKD_REF_FRAC_W;
  localparam integer AT_W = PKD_REF_AT_W;
  localparam integer GRP_W = PKD_REF_GRP_W;
  localparam integer STG_W = PKD_DEC_STAGES_W;
  localparam integer EXT_W = POS_W + 1;
  localparam integer NEXT_W = POS_W + 2;
  localparam integer LANE_SHIFT = $clog2(LANES);

  // Groups ahead of the front end's count, more than the round trip of the count and the decision
  localparam [IDX_W-1:0] AHEAD = 16'd16;

  // Rate, symbols per front-end sample with 20 fraction bits, measured between index crossings of
  // 2^12 samples
  localparam integer RATE_W = 20;
  localparam integer CROSS_LOG = 12;
  localparam integer LOW_W = CROSS_LOG + FRAC_W;
  localparam integer PC_W = CROSS_LOG + RATE_W;
  localparam integer UNW_W = CROSS_LOG;
  localparam [UNW_W-1:0] ONE_STEP = 1;
  localparam [UNW_W-1:0] TWO_STEPS = 2;
  localparam [2:0] CROSS_READY = 3'd5;

  // Led distance, front-end samples with 4 fraction bits, and the symbols it spans
  localparam integer DIST_W = 19;
  localparam integer PROD_W = DIST_W + RATE_W;
  localparam integer OFF_W = PROD_W - 4 - RATE_W;

  // A group covers up to LANES - 1 samples past its first, at most half a symbol each
  localparam [GUARD_W:0] START_WIDEN = LANES[GUARD_W+1:1];

  input wire clk;
  input wire rst_n;
  input wire [1:0] fsc_state;
  input wire fsc_str_lock;
  input wire [CNT_W-1:0] fsc_cnt_s1;
  input wire [LANES-1:0] fsc_mid_s1;
  input wire [2*LANES-1:0] fsc_slip_s1;
  input wire [LANES*POS_W-1:0] fsc_pos_s1;
  input wire [AT_W-1:0] str_t2_at;
  input wire [IDX_W-1:0] dec_map_from;
  input wire [IDX_W-1:0] dec_map_base;
  input wire [STG_W-1:0] dec_map_stages;
  input wire [IDX_W-1:0] fe_ref_grp;
  input wire [POS_W-1:0] fsc_frame_len_r;
  input wire [POS_W-1:0] fsc_hdr_end_r;
  input wire [POS_W-1:0] fsc_first_pilot_r;
  input wire [POS_W-1:0] fsc_period_r;
  input wire [7:0] fsc_pilot_len_r;
  input wire reg_ref_hold;
  input wire [GUARD_W-1:0] reg_ref_guard;
  output reg fsc_ref_hold;
  output reg [GRP_W-1:0] fsc_ref_grp;

  integer l;

  // Register the fields and the held bounds of the head and the first pilot block
  reg fsc_ref_en_r;
  reg [GUARD_W-1:0] fsc_ref_guard_r;
  reg fsc_ref_pilot_on_r;
  reg [EXT_W-1:0] fsc_ref_head_hi_r;
  reg [NEXT_W-1:0] fsc_ref_pilot_hi_r;
  reg [POS_W-1:0] fsc_ref_budget_r;
  reg [EXT_W:0] fsc_ref_len2_r;
  reg [EXT_W+1:0] fsc_ref_len3_r;
  reg [EXT_W+1:0] fsc_ref_len4_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_en_r <= 1'b0;
      fsc_ref_guard_r <= {GUARD_W{1'b0}};
      fsc_ref_pilot_on_r <= 1'b0;
      fsc_ref_head_hi_r <= {EXT_W{1'b0}};
      fsc_ref_pilot_hi_r <= {NEXT_W{1'b0}};
      fsc_ref_budget_r <= {POS_W{1'b0}};
      fsc_ref_len2_r <= {(EXT_W + 1) {1'b0}};
      fsc_ref_len3_r <= {(EXT_W + 2) {1'b0}};
      fsc_ref_len4_r <= {(EXT_W + 2) {1'b0}};
    end else begin
      fsc_ref_en_r <= reg_ref_hold;
      fsc_ref_guard_r <= reg_ref_guard;
      fsc_ref_pilot_on_r <= (fsc_pilot_len_r != 8'd0);
      fsc_ref_head_hi_r <= {1'b0, fsc_hdr_end_r} + {{(EXT_W - GUARD_W) {1'b0}}, fsc_ref_guard_r};
      fsc_ref_pilot_hi_r <= {2'b00, fsc_first_pilot_r} + {{(NEXT_W - 8) {1'b0}}, fsc_pilot_len_r} +
          {{(NEXT_W - GUARD_W) {1'b0}}, fsc_ref_guard_r};
      fsc_ref_budget_r <= {1'b0, fsc_frame_len_r[POS_W-1:1]};
      fsc_ref_len2_r <= {1'b0, fsc_frame_len_r, 1'b0};
      fsc_ref_len3_r <= {2'b00, fsc_frame_len_r, 1'b0} + {3'b000, fsc_frame_len_r};
      fsc_ref_len4_r <= {1'b0, fsc_frame_len_r, 2'b00};
    end
  end

  wire fsc_ref_lock = (fsc_state == PKD_FSC_STATE_LOCK) && fsc_str_lock && fsc_ref_en_r;

  // Align the timing position with the tagged items, and register the far inputs
  reg [AT_W-1:0] fsc_ref_at_s0;
  reg [AT_W-1:0] fsc_ref_at_s1;
  reg [IDX_W-1:0] fsc_ref_fe_grp;
  reg [IDX_W-1:0] fsc_ref_map_from;
  reg [IDX_W-1:0] fsc_ref_map_base;
  reg [STG_W-1:0] fsc_ref_map_stages;
  reg [IDX_W-1:0] fsc_ref_cur_from;
  reg [IDX_W-1:0] fsc_ref_cur_base;
  reg [STG_W-1:0] fsc_ref_cur_stages;
  reg [IDX_W-1:0] fsc_ref_old_from;
  reg [IDX_W-1:0] fsc_ref_old_base;
  reg [STG_W-1:0] fsc_ref_old_stages;
  reg fsc_ref_map_new;
  reg fsc_ref_cur_live;

  wire fsc_ref_map_change = (fsc_ref_map_from != fsc_ref_cur_from) ||
      (fsc_ref_map_base != fsc_ref_cur_base) || (fsc_ref_map_stages != fsc_ref_cur_stages);

  always @(posedge clk) begin
    fsc_ref_at_s0 <= str_t2_at;
    fsc_ref_at_s1 <= fsc_ref_at_s0;
  end

  // Find the first on-time item of the clock, which the timing position belongs to, and count the
  // symbol steps of the clock as the flywheel takes them
  reg fsc_ref_found;
  reg [1:0] fsc_ref_first_slip;
  reg [POS_W-1:0] fsc_ref_first_pos;
  reg [UNW_W-1:0] fsc_ref_steps;

  always @(*) begin
    fsc_ref_found = 1'b0;
    fsc_ref_first_slip = PKD_SLIP_NONE;
    fsc_ref_first_pos = {POS_W{1'b0}};
    fsc_ref_steps = {UNW_W{1'b0}};
    for (l = LANES - 1; l >= 0; l = l - 1) begin
      if ((l < fsc_cnt_s1) && !fsc_mid_s1[l]) begin
        fsc_ref_found = 1'b1;
        fsc_ref_first_slip = fsc_slip_s1[2*l+:2];
        fsc_ref_first_pos = fsc_pos_s1[POS_W*l+:POS_W];
        if (fsc_slip_s1[2*l+:2] == PKD_SLIP_SKIP) begin
          fsc_ref_steps = fsc_ref_steps + TWO_STEPS;
        end else if (fsc_slip_s1[2*l+:2] != PKD_SLIP_INSERT) begin
          fsc_ref_steps = fsc_ref_steps + ONE_STEP;
        end
      end
    end
  end

  // Keep a running symbol count, so that the rate measurement never depends on the frame length
  reg [UNW_W-1:0] fsc_ref_unw_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_unw_run <= {UNW_W{1'b0}};
    end else begin
      fsc_ref_unw_run <= fsc_ref_unw_run + fsc_ref_steps;
    end
  end

  // Anchor stage 1, the filter input sample of the symbol centre and the map it was decimated by
  // The previous map serves only until the first centre at or after the switch has been seen,
  // because the index difference wraps after 2^15 samples.
  wire [IDX_W-1:0] fsc_ref_centre = fsc_ref_at_s1[AT_W-1:FRAC_W] - PKD_REF_MF_CENTRE[IDX_W-1:0];
  wire [IDX_W-1:0] fsc_ref_since_cur = fsc_ref_centre - fsc_ref_cur_from;
  wire fsc_ref_use_old = !fsc_ref_cur_live && fsc_ref_since_cur[IDX_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_fe_grp <= {IDX_W{1'b0}};
      fsc_ref_map_from <= {IDX_W{1'b0}};
      fsc_ref_map_base <= {IDX_W{1'b0}};
      fsc_ref_map_stages <= {STG_W{1'b0}};
      fsc_ref_cur_from <= {IDX_W{1'b0}};
      fsc_ref_cur_base <= {IDX_W{1'b0}};
      fsc_ref_cur_stages <= {STG_W{1'b0}};
      fsc_ref_old_from <= {IDX_W{1'b0}};
      fsc_ref_old_base <= {IDX_W{1'b0}};
      fsc_ref_old_stages <= {STG_W{1'b0}};
      fsc_ref_map_new <= 1'b0;
      fsc_ref_cur_live <= 1'b0;
    end else begin
      fsc_ref_fe_grp <= fe_ref_grp;
      fsc_ref_map_from <= dec_map_from;
      fsc_ref_map_base <= dec_map_base;
      fsc_ref_map_stages <= dec_map_stages;
      fsc_ref_map_new <= fsc_ref_map_change;
      if (fsc_ref_map_change) begin
        fsc_ref_cur_live <= 1'b0;
      end else if (fsc_ref_found && !fsc_ref_since_cur[IDX_W-1]) begin
        fsc_ref_cur_live <= 1'b1;
      end
      if (fsc_ref_map_change) begin
        fsc_ref_old_from   <= fsc_ref_cur_from;
        fsc_ref_old_base   <= fsc_ref_cur_base;
        fsc_ref_old_stages <= fsc_ref_cur_stages;
        fsc_ref_cur_from   <= fsc_ref_map_from;
        fsc_ref_cur_base   <= fsc_ref_map_base;
        fsc_ref_cur_stages <= fsc_ref_map_stages;
      end
    end
  end

  reg fsc_ref_valid_a1;
  reg [UNW_W-1:0] fsc_ref_unw_a1;
  reg [POS_W-1:0] fsc_ref_pos_a1;
  reg [AT_W-1:0] fsc_ref_rel_a1;
  reg [IDX_W-1:0] fsc_ref_base_a1;
  reg [STG_W-1:0] fsc_ref_stages_a1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_valid_a1 <= 1'b0;
      fsc_ref_unw_a1 <= {UNW_W{1'b0}};
      fsc_ref_pos_a1 <= {POS_W{1'b0}};
      fsc_ref_rel_a1 <= {AT_W{1'b0}};
      fsc_ref_base_a1 <= {IDX_W{1'b0}};
      fsc_ref_stages_a1 <= {STG_W{1'b0}};
    end else begin
      fsc_ref_valid_a1 <= fsc_ref_found && (fsc_ref_first_slip == PKD_SLIP_NONE);
      fsc_ref_unw_a1 <= fsc_ref_unw_run + 1'b1;
      fsc_ref_pos_a1 <= fsc_ref_first_pos;
      fsc_ref_rel_a1 <= {
        fsc_ref_centre - (fsc_ref_use_old ? fsc_ref_old_from : fsc_ref_cur_from),
        fsc_ref_at_s1[FRAC_W-1:0]
      };
      fsc_ref_base_a1 <= fsc_ref_use_old ? fsc_ref_old_base : fsc_ref_cur_base;
      fsc_ref_stages_a1 <= fsc_ref_use_old ? fsc_ref_old_stages : fsc_ref_cur_stages;
    end
  end

  // Anchor stage 2, front-end index of the symbol centre
  wire [AT_W-1:0] fsc_ref_x_a1 = {fsc_ref_base_a1, {FRAC_W{1'b0}}} +
      (fsc_ref_rel_a1 << fsc_ref_stages_a1);
  reg fsc_ref_anc_valid;
  reg [AT_W-1:0] fsc_ref_anc_x;
  reg [POS_W-1:0] fsc_ref_anc_pos;

  wire fsc_ref_cross_a1 = fsc_ref_anc_valid &&
      (fsc_ref_x_a1[AT_W-1:LOW_W] != fsc_ref_anc_x[AT_W-1:LOW_W]);
  wire fsc_ref_rate_clear = !fsc_ref_lock || fsc_ref_map_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_anc_valid <= 1'b0;
      fsc_ref_anc_x <= {AT_W{1'b0}};
      fsc_ref_anc_pos <= {POS_W{1'b0}};
    end else if (fsc_ref_rate_clear) begin
      fsc_ref_anc_valid <= 1'b0;
    end else if (fsc_ref_valid_a1) begin
      fsc_ref_anc_valid <= 1'b1;
      fsc_ref_anc_x <= fsc_ref_x_a1;
      fsc_ref_anc_pos <= fsc_ref_pos_a1;
    end
  end

  // Rate from the symbol count at successive crossings
  // The count at a crossing is the anchor's count less the symbols between the crossing and the
  // anchor at the current rate, so the first measurements are rough and later ones refine them.
  reg fsc_ref_cross_c1;
  reg [LOW_W-1:0] fsc_ref_low_c1;
  reg [UNW_W-1:0] fsc_ref_unw_c1;
  reg fsc_ref_cross_c2;
  // The products and the span keep their bits above the fraction they are cut to
  // verilator lint_off UNUSEDSIGNAL
  reg [LOW_W+RATE_W-1:0] fsc_ref_back_c2;
  reg [UNW_W-1:0] fsc_ref_unw_c2;
  reg [PC_W-1:0] fsc_ref_count_last;
  reg [RATE_W-1:0] fsc_ref_rate;
  reg [2:0] fsc_ref_crossings;

  wire [PC_W-1:0] fsc_ref_count_c2 = {fsc_ref_unw_c2, {RATE_W{1'b0}}} -
      fsc_ref_back_c2[LOW_W+RATE_W-1:FRAC_W];
  wire [PC_W-1:0] fsc_ref_span_c2 = fsc_ref_count_c2 - fsc_ref_count_last;
  // verilator lint_on UNUSEDSIGNAL
  wire fsc_ref_rate_ok = fsc_ref_crossings >= CROSS_READY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_cross_c1 <= 1'b0;
      fsc_ref_low_c1 <= {LOW_W{1'b0}};
      fsc_ref_unw_c1 <= {UNW_W{1'b0}};
      fsc_ref_cross_c2 <= 1'b0;
      fsc_ref_back_c2 <= {(LOW_W + RATE_W) {1'b0}};
      fsc_ref_unw_c2 <= {UNW_W{1'b0}};
      fsc_ref_count_last <= {PC_W{1'b0}};
      fsc_ref_rate <= {RATE_W{1'b0}};
      fsc_ref_crossings <= 3'd0;
    end else begin
      fsc_ref_cross_c1 <= !fsc_ref_rate_clear && fsc_ref_valid_a1 && fsc_ref_cross_a1;
      fsc_ref_low_c1   <= fsc_ref_x_a1[LOW_W-1:0];
      fsc_ref_unw_c1   <= fsc_ref_unw_a1;
      fsc_ref_cross_c2 <= !fsc_ref_rate_clear && fsc_ref_cross_c1;
      fsc_ref_back_c2  <= fsc_ref_low_c1 * fsc_ref_rate;
      fsc_ref_unw_c2   <= fsc_ref_unw_c1;
      if (fsc_ref_rate_clear) begin
        fsc_ref_rate <= {RATE_W{1'b0}};
        fsc_ref_crossings <= 3'd0;
      end else if (fsc_ref_cross_c2) begin
        fsc_ref_count_last <= fsc_ref_count_c2;
        if (fsc_ref_crossings != 3'd0) begin
          fsc_ref_rate <= fsc_ref_span_c2[PC_W-1:CROSS_LOG];
        end
        if (fsc_ref_crossings != 3'd7) begin
          fsc_ref_crossings <= fsc_ref_crossings + 3'd1;
        end
      end
    end
  end

  // Stage 1, distance from the symbol centre to the group the decision is for
  wire [IDX_W-1:0] fsc_ref_target = fsc_ref_fe_grp + AHEAD;
  wire [IDX_W-1:0] fsc_ref_target_x = fsc_ref_target << LANE_SHIFT;
  wire [AT_W-1:0] fsc_ref_dist = {fsc_ref_target_x, {FRAC_W{1'b0}}} - fsc_ref_anc_x;
  reg fsc_ref_ok_s1;
  reg [DIST_W-1:0] fsc_ref_dist_s1;
  reg [POS_W-1:0] fsc_ref_pos_s1;
  reg [GRP_W-1:0] fsc_ref_grp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_ok_s1   <= 1'b0;
      fsc_ref_dist_s1 <= {DIST_W{1'b0}};
      fsc_ref_pos_s1  <= {POS_W{1'b0}};
      fsc_ref_grp_s1  <= {GRP_W{1'b0}};
    end else begin
      fsc_ref_ok_s1 <= fsc_ref_lock && fsc_ref_anc_valid && fsc_ref_rate_ok && !fsc_ref_dist[AT_W-1];
      fsc_ref_dist_s1 <= fsc_ref_dist[AT_W-2:FRAC_W-4];
      fsc_ref_pos_s1 <= fsc_ref_anc_pos;
      fsc_ref_grp_s1 <= fsc_ref_target[GRP_W-1:0];
    end
  end

  // Stage 2, symbols over the distance
  reg fsc_ref_ok_s2;
  reg [PROD_W-1:0] fsc_ref_prod_s2;
  reg [POS_W-1:0] fsc_ref_pos_s2;
  reg [GRP_W-1:0] fsc_ref_grp_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_ok_s2   <= 1'b0;
      fsc_ref_prod_s2 <= {PROD_W{1'b0}};
      fsc_ref_pos_s2  <= {POS_W{1'b0}};
      fsc_ref_grp_s2  <= {GRP_W{1'b0}};
    end else begin
      fsc_ref_ok_s2   <= fsc_ref_ok_s1 && fsc_ref_lock;
      fsc_ref_prod_s2 <= fsc_ref_dist_s1 * fsc_ref_rate;
      fsc_ref_pos_s2  <= fsc_ref_pos_s1;
      fsc_ref_grp_s2  <= fsc_ref_grp_s1;
    end
  end

  // Stage 3, led position rounded to the nearest symbol
  localparam [PROD_W-1:0] HALF = {{(OFF_W) {1'b0}}, 1'b1, {(PROD_W - OFF_W - 1) {1'b0}}};
  // verilator lint_off UNUSEDSIGNAL
  wire [PROD_W-1:0] fsc_ref_round = fsc_ref_prod_s2 + HALF;
  // verilator lint_on UNUSEDSIGNAL
  reg fsc_ref_ok_s3;
  reg [EXT_W+1:0] fsc_ref_sum_s3;
  reg [GRP_W-1:0] fsc_ref_grp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_ok_s3  <= 1'b0;
      fsc_ref_sum_s3 <= {(EXT_W + 2) {1'b0}};
      fsc_ref_grp_s3 <= {GRP_W{1'b0}};
    end else begin
      fsc_ref_ok_s3 <= fsc_ref_ok_s2 && fsc_ref_lock;
      fsc_ref_sum_s3 <= {2'b00, fsc_ref_pos_s2} +
          {{(EXT_W + 2 - OFF_W) {1'b0}}, fsc_ref_round[PROD_W-1:PROD_W-OFF_W]};
      fsc_ref_grp_s3 <= fsc_ref_grp_s2;
    end
  end

  // Stage 4, reduce into the frame, up to three frames ahead
  wire [EXT_W+1:0] fsc_ref_less1 = fsc_ref_sum_s3 - {2'b00, fsc_frame_len_r};
  wire [EXT_W+1:0] fsc_ref_less2 = fsc_ref_sum_s3 - {1'b0, fsc_ref_len2_r};
  wire [EXT_W+1:0] fsc_ref_less3 = fsc_ref_sum_s3 - fsc_ref_len3_r;
  reg fsc_ref_ok_s4;
  reg [POS_W-1:0] fsc_ref_pos_s4;
  reg [GRP_W-1:0] fsc_ref_grp_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_ok_s4  <= 1'b0;
      fsc_ref_pos_s4 <= {POS_W{1'b0}};
      fsc_ref_grp_s4 <= {GRP_W{1'b0}};
    end else begin
      fsc_ref_ok_s4 <= fsc_ref_ok_s3 && fsc_ref_lock && (fsc_ref_sum_s3 < fsc_ref_len4_r);
      if (!fsc_ref_less3[EXT_W+1]) begin
        fsc_ref_pos_s4 <= fsc_ref_less3[POS_W-1:0];
      end else if (!fsc_ref_less2[EXT_W+1]) begin
        fsc_ref_pos_s4 <= fsc_ref_less2[POS_W-1:0];
      end else if (!fsc_ref_less1[EXT_W+1]) begin
        fsc_ref_pos_s4 <= fsc_ref_less1[POS_W-1:0];
      end else begin
        fsc_ref_pos_s4 <= fsc_ref_sum_s3[POS_W-1:0];
      end
      fsc_ref_grp_s4 <= fsc_ref_grp_s3;
    end
  end

  // Configuration change, which places the pilot block tracker again
  localparam integer CFG_W = POS_W + EXT_W + NEXT_W + POS_W + POS_W + GUARD_W + 1;
  wire [CFG_W-1:0] fsc_ref_cfg = {
    fsc_frame_len_r,
    fsc_ref_head_hi_r,
    fsc_ref_pilot_hi_r,
    fsc_first_pilot_r,
    fsc_period_r,
    fsc_ref_guard_r,
    fsc_ref_pilot_on_r
  };
  reg [CFG_W-1:0] fsc_ref_cfg_prev;
  reg fsc_ref_cfg_change;

  // Repeat the last decision while the pipeline still holds positions of the old layout, because an
  // anchor of the old frame reduced by the new frame length would give a wrong position. The
  // anchors of the first 2 clocks after a change may still belong to the old frame, so the unit
  // waits for one after them and then for the decision stages to take it.
  localparam [1:0] SETTLE_PRE = 2'd2;
  localparam [2:0] SETTLE_FLUSH = 3'd6;
  reg [1:0] fsc_ref_settle_pre;
  reg fsc_ref_settle_wait;
  reg [2:0] fsc_ref_settle_flush;
  wire fsc_ref_cfg_new = fsc_ref_cfg != fsc_ref_cfg_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_cfg_prev     <= {CFG_W{1'b0}};
      fsc_ref_cfg_change   <= 1'b0;
      fsc_ref_settle_pre   <= 2'd0;
      fsc_ref_settle_wait  <= 1'b0;
      fsc_ref_settle_flush <= 3'd0;
    end else begin
      fsc_ref_cfg_prev   <= fsc_ref_cfg;
      fsc_ref_cfg_change <= fsc_ref_cfg_new || (fsc_ref_settle_flush == 3'd1);
      if (fsc_ref_cfg_new) begin
        fsc_ref_settle_pre   <= SETTLE_PRE;
        fsc_ref_settle_wait  <= 1'b1;
        fsc_ref_settle_flush <= 3'd0;
      end else if (fsc_ref_settle_pre != 2'd0) begin
        fsc_ref_settle_pre <= fsc_ref_settle_pre - 2'd1;
      end else if (fsc_ref_settle_wait && (fsc_ref_valid_a1 || !fsc_ref_lock)) begin
        fsc_ref_settle_wait  <= 1'b0;
        fsc_ref_settle_flush <= SETTLE_FLUSH;
      end else if (fsc_ref_settle_flush != 3'd0) begin
        fsc_ref_settle_flush <= fsc_ref_settle_flush - 3'd1;
      end
    end
  end

  wire fsc_ref_settling = (fsc_ref_settle_pre != 2'd0) || fsc_ref_settle_wait ||
      (fsc_ref_settle_flush != 3'd0);

  // Stage 5, held regions and the pilot block tracker
  // The tracker restarts at every frame wrap of the led position and then steps one block per clock
  // until it reaches it, so it needs no divide. A wrap is a fall of more than half a frame.
  localparam integer CLK_W = PKD_FSC_REF_CLK_W;
  localparam [CLK_W-1:0] CLK_MAX = {CLK_W{1'b1}};
  reg [POS_W-1:0] fsc_ref_pos_s5;
  reg [NEXT_W-1:0] fsc_ref_next;
  reg [NEXT_W-1:0] fsc_ref_next_hi;
  reg [CLK_W-1:0] fsc_ref_clocks;
  reg [CLK_W-2:0] fsc_ref_allow;
  reg [CLK_W-1:0] fsc_ref_held;
  reg [1:0] fsc_ref_wraps;

  wire [POS_W-1:0] fsc_ref_fall = fsc_ref_pos_s5 - fsc_ref_pos_s4;
  wire fsc_ref_wrap = !fsc_ref_settling && (fsc_ref_pos_s4 < fsc_ref_pos_s5) &&
      (fsc_ref_fall > fsc_ref_budget_r);
  wire [NEXT_W-1:0] fsc_ref_end_pos = {2'b00, fsc_ref_pos_s4};
  wire [NEXT_W-1:0] fsc_ref_start_pos = {2'b00, fsc_ref_pos_s4} +
      {{(NEXT_W - GUARD_W) {1'b0}}, fsc_ref_guard_r} +
      {{(NEXT_W - GUARD_W - 1) {1'b0}}, START_WIDEN};
  wire fsc_ref_in_head = {1'b0, fsc_ref_pos_s4} < fsc_ref_head_hi_r;
  wire fsc_ref_in_tail = fsc_ref_start_pos >= {2'b00, fsc_frame_len_r};
  wire fsc_ref_in_pilot = fsc_ref_pilot_on_r && (fsc_ref_start_pos >= fsc_ref_next) &&
      (fsc_ref_end_pos < fsc_ref_next_hi);
  wire fsc_ref_past = fsc_ref_end_pos >= fsc_ref_next_hi;
  wire fsc_ref_in_range = fsc_ref_in_head || fsc_ref_in_tail || fsc_ref_in_pilot;
  wire fsc_ref_room = (fsc_ref_wraps == 2'd2) && (fsc_ref_held < {1'b0, fsc_ref_allow});
  wire fsc_ref_hold_c = fsc_ref_settling ? (fsc_ref_hold && fsc_ref_lock) :
      (fsc_ref_ok_s4 && fsc_ref_room && fsc_ref_in_range);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_pos_s5 <= {POS_W{1'b0}};
      fsc_ref_next <= {NEXT_W{1'b0}};
      fsc_ref_next_hi <= {NEXT_W{1'b0}};
      fsc_ref_clocks <= {CLK_W{1'b0}};
      fsc_ref_allow <= {(CLK_W - 1) {1'b0}};
      fsc_ref_held <= {CLK_W{1'b0}};
      fsc_ref_wraps <= 2'd0;
      fsc_ref_hold <= 1'b0;
      fsc_ref_grp <= {GRP_W{1'b0}};
    end else begin
      fsc_ref_pos_s5 <= fsc_ref_pos_s4;
      fsc_ref_hold <= fsc_ref_hold_c;
      fsc_ref_grp <= fsc_ref_grp_s4;

      // Step the pilot block tracker
      if (fsc_ref_wrap || !fsc_ref_ok_s4 || fsc_ref_cfg_change || fsc_ref_settling) begin
        fsc_ref_next <= {2'b00, fsc_first_pilot_r};
        fsc_ref_next_hi <= fsc_ref_pilot_hi_r;
      end else if (fsc_ref_past && (fsc_ref_next < {2'b00, fsc_frame_len_r})) begin
        fsc_ref_next <= fsc_ref_next + {2'b00, fsc_period_r};
        fsc_ref_next_hi <= fsc_ref_next_hi + {2'b00, fsc_period_r};
      end

      // Count the clocks of each frame and the held clocks against half of the last frame
      if (!fsc_ref_ok_s4 && !fsc_ref_settling) begin
        fsc_ref_clocks <= {CLK_W{1'b0}};
        fsc_ref_allow  <= {(CLK_W - 1) {1'b0}};
        fsc_ref_held   <= {CLK_W{1'b0}};
        fsc_ref_wraps  <= 2'd0;
      end else if (fsc_ref_wrap) begin
        fsc_ref_clocks <= {{(CLK_W - 1) {1'b0}}, 1'b1};
        fsc_ref_allow  <= fsc_ref_clocks[CLK_W-1:1];
        fsc_ref_held   <= {CLK_W{1'b0}};
        if (fsc_ref_wraps != 2'd2) begin
          fsc_ref_wraps <= fsc_ref_wraps + 2'd1;
        end
      end else begin
        if (fsc_ref_clocks != CLK_MAX) begin
          fsc_ref_clocks <= fsc_ref_clocks + 1'b1;
        end
        if (fsc_ref_hold_c) begin
          fsc_ref_held <= fsc_ref_held + 1'b1;
        end
      end
    end
  end

endmodule
