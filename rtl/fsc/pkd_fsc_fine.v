// Fine carrier frequency before tracking

module pkd_fsc_fine (
    clk,
    rst_n,
    fsc_fine_en,
    fsc_fine_uw_log2,
    fsc_fine_pilot_log2,
    fsc_fine_pilot_en,
    fsc_fine_log2h,
    fsc_fine_hdr_lag,
    fsc_fine_period,
    fsc_fine_pair_lag,
    fsc_fine_start,
    fsc_fine_switch,
    fsc_fine_shd_valid,
    fsc_fine_shd_ok,
    fsc_fine_shd_phase,
    fsc_fine_shd_desc,
    fsc_fine_ang_valid,
    fsc_fine_ang,
    fsc_fine_kind,
    fsc_fine_ok,
    fsc_fine_use,
    fsc_fine_par,
    fsc_fine_first,
    fsc_fine_final,
    fsc_fine_shd,
    fsc_fine_desc,
    fsc_fine_uw_good,
    fsc_fine_ferr,
    fsc_fine_uw_phase,
    fsc_fine_uw_phase_v,
    fsc_fine_pil_phase,
    fsc_fine_pil_phase_v,
    fsc_fine_omega,
    fsc_fine_car_hold,
    fsc_fine_pil_centre,
    fsc_fine_frame_len,
    fsc_fine_nco_pos,
    fsc_fine_active,
    fsc_fine_word,
    fsc_fine_anchor,
    fsc_fine_shd_take,
    fsc_fine_dw,
    fsc_fine_dw_valid,
    fsc_fine_land_step,
    fsc_fine_land_valid
);

  localparam [2:0] KIND_UW = 3'd0;
  localparam [2:0] KIND_HALF2 = 3'd2;
  localparam [2:0] KIND_PILOT = 3'd3;
  localparam [2:0] KIND_HDR = 3'd4;
  localparam [2:0] KIND_PLUS = 3'd5;
  localparam [1:0] ST_TRACK = 2'd0;
  localparam [1:0] ST_WORD = 2'd1;
  localparam [1:0] ST_PILOT = 2'd2;
  localparam [1:0] ST_APPLY = 2'd3;
  localparam integer SUM_W = 28;
  localparam integer RECIP_W = 16;
  localparam integer PROD_W = SUM_W + RECIP_W + 1;
  localparam integer PAIR_LAG_W = 18;
  localparam integer LAG_W = 22;
  localparam integer LAG_EXP_W = 5;
  localparam integer DESC_W = 4;
  localparam integer CENTRE_W = 18;
  localparam integer LAND_W = 10;
  // Results of pilot blocks that closed before a frequency step can still leave the CORDIC
  // this long after it, so they are not paired
  localparam [4:0] BLANK = 5'd24;
  // A layout with too few complete pilot blocks ends the stage without its second step
  localparam [2:0] PAIR_FRAMES = 3'd4;
  // The loop frequency reaches the pair reference this many clocks after it changes
  localparam [1:0] SETTLE = 2'd3;
  // The lag sum reaches its reciprocal two clocks after it is final
  localparam [1:0] LAG_WAIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire fsc_fine_en;
  input wire [1:0] fsc_fine_uw_log2;
  input wire [1:0] fsc_fine_pilot_log2;
  input wire fsc_fine_pilot_en;
  input wire [2:0] fsc_fine_log2h;
  input wire [7:0] fsc_fine_hdr_lag;
  input wire [16:0] fsc_fine_period;
  input wire [PAIR_LAG_W-1:0] fsc_fine_pair_lag;
  input wire fsc_fine_start;
  input wire fsc_fine_switch;
  input wire fsc_fine_shd_valid;
  input wire fsc_fine_shd_ok;
  input wire [15:0] fsc_fine_shd_phase;
  input wire [DESC_W-1:0] fsc_fine_shd_desc;
  input wire fsc_fine_ang_valid;
  input wire [15:0] fsc_fine_ang;
  input wire [2:0] fsc_fine_kind;
  input wire fsc_fine_ok;
  input wire fsc_fine_use;
  input wire fsc_fine_par;
  input wire fsc_fine_first;
  input wire fsc_fine_final;
  input wire fsc_fine_shd;
  input wire [DESC_W-1:0] fsc_fine_desc;
  input wire fsc_fine_uw_good;
  input wire [15:0] fsc_fine_ferr;
  input wire [15:0] fsc_fine_uw_phase;
  input wire fsc_fine_uw_phase_v;
  input wire [15:0] fsc_fine_pil_phase;
  input wire fsc_fine_pil_phase_v;
  input wire [31:0] fsc_fine_omega;
  input wire fsc_fine_car_hold;
  input wire [16:0] fsc_fine_pil_centre;
  input wire [15:0] fsc_fine_frame_len;
  input wire [15:0] fsc_fine_nco_pos;
  output wire fsc_fine_active;
  output wire fsc_fine_word;
  output wire fsc_fine_anchor;
  output wire fsc_fine_shd_take;
  output reg [31:0] fsc_fine_dw;
  output reg fsc_fine_dw_valid;
  output reg [31:0] fsc_fine_land_step;
  output reg fsc_fine_land_valid;

  // Normalize the lags and look up their reciprocals
  reg [LAG_W-1:0] fsc_fine_lag;
  wire [2:0] fsc_fine_hdr_lead;
  wire [4:0] fsc_fine_per_exp;
  wire [LAG_EXP_W-1:0] fsc_fine_lag_exp;
  wire [RECIP_W-1:0] fsc_fine_hdr_recip;
  wire [RECIP_W-1:0] fsc_fine_per_recip;
  wire [RECIP_W-1:0] fsc_fine_lag_recip;
  wire [4:0] fsc_fine_hdr_exp = {2'd0, fsc_fine_hdr_lead};

  pkd_recip #(
      .IN_W    (8),
      .NORM_REG(1)
  ) u_hdr_recip (
      .clk      (clk),
      .recip_in (fsc_fine_hdr_lag),
      .recip_out(fsc_fine_hdr_recip),
      .recip_exp(fsc_fine_hdr_lead)
  );

  pkd_recip #(
      .IN_W    (17),
      .NORM_REG(1)
  ) u_per_recip (
      .clk      (clk),
      .recip_in (fsc_fine_period),
      .recip_out(fsc_fine_per_recip),
      .recip_exp(fsc_fine_per_exp)
  );

  pkd_recip #(
      .IN_W    (LAG_W),
      .NORM_REG(1)
  ) u_lag_recip (
      .clk      (clk),
      .recip_in (fsc_fine_lag),
      .recip_out(fsc_fine_lag_recip),
      .recip_exp(fsc_fine_lag_exp)
  );

  // Wait for the backup's own measurement after a switch
  // The first step then takes its frame only from that answer. Main-path words are still noted,
  // so that an answer without a measurement leaves the stage as after any acquisition.
  reg  fsc_fine_wait;
  reg  fsc_fine_shd_on;
  wire fsc_fine_start_wait = fsc_fine_start && fsc_fine_en && fsc_fine_switch;
  wire fsc_fine_main_v = fsc_fine_ang_valid && !fsc_fine_shd && !fsc_fine_shd_on;
  wire fsc_fine_shd_v = fsc_fine_ang_valid && fsc_fine_shd && fsc_fine_shd_on;
  wire fsc_fine_step_v = fsc_fine_main_v || fsc_fine_shd_v;

  // An answer in the clock of a coarse load is the answer of that load
  assign fsc_fine_shd_take = fsc_fine_shd_valid && fsc_fine_shd_ok
      && (fsc_fine_start ? fsc_fine_start_wait : fsc_fine_wait);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_wait   <= 1'b0;
      fsc_fine_shd_on <= 1'b0;
    end else if (fsc_fine_start) begin
      fsc_fine_wait   <= fsc_fine_start_wait && !fsc_fine_shd_valid;
      fsc_fine_shd_on <= fsc_fine_shd_take;
    end else begin
      if (fsc_fine_shd_valid) begin
        fsc_fine_wait <= 1'b0;
      end
      if (fsc_fine_shd_take) begin
        fsc_fine_shd_on <= 1'b1;
      end else if (fsc_fine_shd_v && (fsc_fine_kind == KIND_HDR)) begin
        fsc_fine_shd_on <= 1'b0;
      end
    end
  end

  // Unwrap the header lag with the half-word slope of the same frame. A unique word counts only
  // when every symbol of it saw the frequency loaded at the start (TAG_USE of its angle) and its
  // angle left the CORDIC after the start. The backup's measurement was taken at that frequency.
  reg [4:0] fsc_fine_blank;
  wire signed [15:0] fsc_fine_ferr_s = fsc_fine_ferr;
  wire signed [8:0] fsc_fine_lag_s = {1'b0, fsc_fine_hdr_lag};
  wire signed [24:0] fsc_fine_pred_full = fsc_fine_ferr_s * fsc_fine_lag_s;
  reg signed [SUM_W-1:0] fsc_fine_pred;
  reg signed [15:0] fsc_fine_uw_ang;
  reg fsc_fine_uw_v;
  reg fsc_fine_pred_v;
  wire fsc_fine_uw_fit = fsc_fine_ok && fsc_fine_use
      && (fsc_fine_shd || (fsc_fine_uw_good && (fsc_fine_blank == 5'd0)));
  wire [15:0] fsc_fine_hdr_diff = fsc_fine_ang - fsc_fine_uw_ang;
  wire [15:0] fsc_fine_gap = fsc_fine_pred[15:0] - fsc_fine_hdr_diff;
  wire signed [SUM_W-1:0] fsc_fine_unwrapped = fsc_fine_pred
      - {{(SUM_W - 16) {fsc_fine_gap[15]}}, fsc_fine_gap};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_uw_ang <= 16'sd0;
      fsc_fine_uw_v   <= 1'b0;
      fsc_fine_pred   <= {SUM_W{1'b0}};
      fsc_fine_pred_v <= 1'b0;
    end else if (fsc_fine_start) begin
      fsc_fine_uw_v   <= 1'b0;
      fsc_fine_pred_v <= 1'b0;
    end else if (fsc_fine_step_v) begin
      if (fsc_fine_kind == KIND_UW) begin
        fsc_fine_uw_ang <= fsc_fine_ang;
        fsc_fine_uw_v   <= fsc_fine_uw_fit;
        fsc_fine_pred_v <= 1'b0;
      end else if (fsc_fine_kind == KIND_HALF2) begin
        fsc_fine_pred <= $signed(
            {{(SUM_W - 25) {fsc_fine_pred_full[24]}}, fsc_fine_pred_full}
        ) >>> fsc_fine_log2h;
        fsc_fine_pred_v <= fsc_fine_ok && (fsc_fine_shd || fsc_fine_uw_good) && fsc_fine_uw_v;
      end else if (fsc_fine_kind == KIND_HDR) begin
        fsc_fine_pred_v <= 1'b0;
      end
    end
  end

  // Advance the loop frequency over the unique-word pair lag, in 2^-16 turn
  // Only the low 33 bits of the product reach the result, so the multiply is split in two.
  wire [32:0] fsc_fine_w33 = {fsc_fine_omega[31], fsc_fine_omega};
  reg  [32:0] fsc_fine_wlo_m1;
  reg  [23:0] fsc_fine_whi_m1;
  reg  [15:0] fsc_fine_wlag;
  // Only the rounded top of the sum is kept
  // verilator lint_off UNUSEDSIGNAL
  wire [32:0] fsc_fine_wsum = fsc_fine_wlo_m1 + {fsc_fine_whi_m1, 9'd0} + 33'h10000;
  // verilator lint_on UNUSEDSIGNAL
  reg  [ 1:0] fsc_fine_settle;

  always @(posedge clk) begin
    fsc_fine_wlo_m1 <= fsc_fine_w33 * {24'd0, fsc_fine_pair_lag[8:0]};
    fsc_fine_whi_m1 <= fsc_fine_w33[23:0] * {15'd0, fsc_fine_pair_lag[17:9]};
    fsc_fine_wlag   <= fsc_fine_wsum[32:17];
  end

  // Pair the unique word with the first pilot block of its frame
  // The word's derotation phase at its centre is kept with the angle of its +1 symbols, which
  // follows the word's result, and the block's angle and phase are added when the block's result
  // arrives, whatever the stage does then, because both phases are the ones actually applied.
  // Only the loop frequency after the first step is taken later. The +1 symbols carry a DC offset
  // into their angle as the block's +1 symbols do, so it cancels in the pair.
  reg fsc_fine_word_fit;
  reg fsc_fine_word_v;
  reg [15:0] fsc_fine_word_ang;
  reg [15:0] fsc_fine_word_phase;
  reg [DESC_W-1:0] fsc_fine_word_desc;
  reg fsc_fine_upair_v;
  reg [15:0] fsc_fine_upair;
  reg [DESC_W-1:0] fsc_fine_upair_desc;
  reg [15:0] fsc_fine_word_ref;
  reg [15:0] fsc_fine_upair_ref;
  wire fsc_fine_word_in = fsc_fine_step_v && (fsc_fine_kind == KIND_UW);
  wire fsc_fine_plus_in = fsc_fine_step_v && (fsc_fine_kind == KIND_PLUS);
  wire fsc_fine_first_in = fsc_fine_ang_valid && !fsc_fine_shd && (fsc_fine_kind == KIND_PILOT)
      && fsc_fine_first && fsc_fine_word_v && (fsc_fine_desc == fsc_fine_word_desc);
  wire [15:0] fsc_fine_block_ref = fsc_fine_ang + fsc_fine_pil_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_word_fit <= 1'b0;
      fsc_fine_word_v <= 1'b0;
      fsc_fine_word_ang <= 16'd0;
      fsc_fine_word_phase <= 16'd0;
      fsc_fine_word_desc <= {DESC_W{1'b0}};
      fsc_fine_upair_v <= 1'b0;
      fsc_fine_upair <= 16'd0;
      fsc_fine_upair_desc <= {DESC_W{1'b0}};
    end else if (fsc_fine_start) begin
      fsc_fine_word_fit <= 1'b0;
      fsc_fine_word_v   <= 1'b0;
      fsc_fine_upair_v  <= 1'b0;
    end else if (fsc_fine_word_in) begin
      fsc_fine_word_fit <= fsc_fine_uw_fit && (fsc_fine_shd || fsc_fine_uw_phase_v);
      fsc_fine_word_v <= 1'b0;
      fsc_fine_word_phase <= fsc_fine_shd ? fsc_fine_shd_phase : fsc_fine_uw_phase;
      fsc_fine_word_desc <= fsc_fine_shd ? fsc_fine_shd_desc : fsc_fine_desc;
      fsc_fine_upair_v <= 1'b0;
    end else if (fsc_fine_plus_in) begin
      fsc_fine_word_fit <= 1'b0;
      fsc_fine_word_v   <= fsc_fine_word_fit && fsc_fine_ok;
      fsc_fine_word_ang <= fsc_fine_ang;
    end else if (fsc_fine_first_in) begin
      fsc_fine_word_v <= 1'b0;
      fsc_fine_upair_v <= fsc_fine_ok && fsc_fine_use && fsc_fine_pil_phase_v;
      fsc_fine_upair <= fsc_fine_block_ref - fsc_fine_word_ang - fsc_fine_word_phase;
      fsc_fine_upair_desc <= fsc_fine_desc;
    end
  end

  always @(posedge clk) begin
    fsc_fine_word_ref  <= fsc_fine_word_ang + fsc_fine_word_phase + fsc_fine_wlag;
    fsc_fine_upair_ref <= fsc_fine_upair - fsc_fine_wlag;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_settle <= 2'd0;
    end else if (fsc_fine_start || fsc_fine_dw_valid) begin
      fsc_fine_settle <= 2'd0;
    end else if (fsc_fine_settle != SETTLE) begin
      fsc_fine_settle <= fsc_fine_settle + 2'd1;
    end
  end

  // Sum the differential angles of the current step
  reg [1:0] fsc_fine_state;
  reg signed [SUM_W-1:0] fsc_fine_sum;
  reg [3:0] fsc_fine_count;
  reg [15:0] fsc_fine_prev;
  reg fsc_fine_prev_par;
  reg fsc_fine_have;
  reg fsc_fine_last_word;
  reg fsc_fine_mix;
  reg [1:0] fsc_fine_hold;
  reg [2:0] fsc_fine_frames;
  wire [3:0] fsc_fine_word_n = 4'd1 << fsc_fine_uw_log2;
  wire [3:0] fsc_fine_pair_n = 4'd1 << fsc_fine_pilot_log2;
  wire fsc_fine_hdr_in = fsc_fine_step_v && (fsc_fine_kind == KIND_HDR) && fsc_fine_ok
      && fsc_fine_pred_v && !fsc_fine_wait;
  wire fsc_fine_pil_res = fsc_fine_ang_valid && !fsc_fine_shd && (fsc_fine_kind == KIND_PILOT);
  wire fsc_fine_pil_in = fsc_fine_pil_res && (fsc_fine_blank == 5'd0);
  wire [15:0] fsc_fine_pair = fsc_fine_ang - fsc_fine_prev;
  wire fsc_fine_pair_in = fsc_fine_pil_in && fsc_fine_ok && fsc_fine_use && fsc_fine_have
      && (fsc_fine_par == fsc_fine_prev_par);
  wire fsc_fine_word_done = (fsc_fine_state == ST_WORD) && fsc_fine_hdr_in
      && (fsc_fine_count + 4'd1 == fsc_fine_word_n);
  wire fsc_fine_pair_done = (fsc_fine_state == ST_PILOT) && fsc_fine_pair_in
      && (fsc_fine_count + 4'd1 == fsc_fine_pair_n);

  // Complete the second step at the last complete block of a frame with the pairs it has
  // The unique-word pair is taken only there, when the block pairs of the frame are fewer than
  // 2^FINE_PILOT. A frame without any pair leaves the step to the next frame.
  wire fsc_fine_upair_now = fsc_fine_first_in
      ? (fsc_fine_ok && fsc_fine_use && fsc_fine_pil_phase_v)
      : (fsc_fine_upair_v && (fsc_fine_upair_desc == fsc_fine_desc));
  wire [15:0] fsc_fine_upair_res = fsc_fine_first_in ? (fsc_fine_block_ref - fsc_fine_word_ref)
      : fsc_fine_upair_ref;
  wire fsc_fine_final_done = (fsc_fine_state == ST_PILOT) && fsc_fine_pil_res && fsc_fine_final
      && !fsc_fine_pair_done && (fsc_fine_settle == SETTLE)
      && ((fsc_fine_count != 4'd0) || fsc_fine_pair_in || fsc_fine_upair_now);
  wire fsc_fine_upair_add = fsc_fine_final_done && fsc_fine_upair_now;
  wire [SUM_W-1:0] fsc_fine_pair_w = fsc_fine_pair_in
      ? {{(SUM_W - 16) {fsc_fine_pair[15]}}, fsc_fine_pair} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] fsc_fine_upair_w = fsc_fine_upair_add
      ? {{(SUM_W - 16) {fsc_fine_upair_res[15]}}, fsc_fine_upair_res} : {SUM_W{1'b0}};
  wire [LAG_W-1:0] fsc_fine_lag_pair = fsc_fine_pair_in
      ? {{(LAG_W - 18) {1'b0}}, fsc_fine_period, 1'b0} : {LAG_W{1'b0}};
  wire [LAG_W-1:0] fsc_fine_lag_word = fsc_fine_upair_add
      ? {{(LAG_W - PAIR_LAG_W) {1'b0}}, fsc_fine_pair_lag} : {LAG_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_state <= ST_TRACK;
      fsc_fine_sum <= {SUM_W{1'b0}};
      fsc_fine_count <= 4'd0;
      fsc_fine_lag <= {LAG_W{1'b0}};
      fsc_fine_prev <= 16'd0;
      fsc_fine_prev_par <= 1'b0;
      fsc_fine_have <= 1'b0;
      fsc_fine_last_word <= 1'b0;
      fsc_fine_mix <= 1'b0;
      fsc_fine_hold <= 2'd0;
      fsc_fine_blank <= 5'd0;
      fsc_fine_frames <= 3'd0;
    end else if (fsc_fine_start) begin
      fsc_fine_state <= fsc_fine_en ? ST_WORD : ST_TRACK;
      fsc_fine_sum <= {SUM_W{1'b0}};
      fsc_fine_count <= 4'd0;
      fsc_fine_lag <= {LAG_W{1'b0}};
      fsc_fine_prev <= 16'd0;
      fsc_fine_prev_par <= 1'b0;
      fsc_fine_have <= 1'b0;
      fsc_fine_last_word <= 1'b0;
      fsc_fine_mix <= 1'b0;
      fsc_fine_hold <= 2'd0;
      fsc_fine_blank <= BLANK;
      fsc_fine_frames <= 3'd0;
    end else begin
      if (fsc_fine_blank != 5'd0) begin
        fsc_fine_blank <= fsc_fine_blank - 5'd1;
      end
      if (fsc_fine_hold != 2'd0) begin
        fsc_fine_hold <= fsc_fine_hold - 2'd1;
      end
      case (fsc_fine_state)
        ST_WORD: begin
          if (fsc_fine_hdr_in) begin
            fsc_fine_sum   <= fsc_fine_sum + fsc_fine_unwrapped;
            fsc_fine_count <= fsc_fine_count + 4'd1;
          end
          if (fsc_fine_word_done) begin
            fsc_fine_state <= ST_APPLY;
            fsc_fine_last_word <= 1'b1;
          end
        end
        ST_PILOT: begin
          if (fsc_fine_ang_valid && !fsc_fine_shd && (fsc_fine_kind == KIND_UW)) begin
            fsc_fine_have   <= 1'b0;
            fsc_fine_frames <= fsc_fine_frames + 3'd1;
          end else if (fsc_fine_pil_in) begin
            fsc_fine_have <= fsc_fine_ok && fsc_fine_use;
            fsc_fine_prev <= fsc_fine_ang;
            fsc_fine_prev_par <= fsc_fine_par;
          end
          fsc_fine_sum   <= fsc_fine_sum + fsc_fine_pair_w + fsc_fine_upair_w;
          fsc_fine_count <= fsc_fine_count + {3'd0, fsc_fine_pair_in} + {3'd0, fsc_fine_upair_add};
          fsc_fine_lag   <= fsc_fine_lag + fsc_fine_lag_pair + fsc_fine_lag_word;
          if (fsc_fine_pair_done) begin
            fsc_fine_state <= ST_APPLY;
            fsc_fine_last_word <= 1'b0;
          end else if (fsc_fine_final_done) begin
            fsc_fine_state <= ST_APPLY;
            fsc_fine_last_word <= 1'b0;
            fsc_fine_mix <= 1'b1;
            fsc_fine_hold <= LAG_WAIT;
          end else if (fsc_fine_frames == PAIR_FRAMES) begin
            fsc_fine_state <= ST_TRACK;
          end
        end
        ST_APPLY: begin
          if (fsc_fine_dw_valid) begin
            fsc_fine_state <= (fsc_fine_last_word && fsc_fine_pilot_en) ? ST_PILOT : ST_TRACK;
            fsc_fine_sum <= {SUM_W{1'b0}};
            fsc_fine_count <= 4'd0;
            fsc_fine_lag <= {LAG_W{1'b0}};
            fsc_fine_have <= 1'b0;
            fsc_fine_mix <= 1'b0;
            fsc_fine_blank <= BLANK;
            fsc_fine_frames <= 3'd0;
          end
        end
        default: begin
          fsc_fine_count <= 4'd0;
        end
      endcase
    end
  end

  // Scale the summed angle by the reciprocal of its lag
  // A step of whole block pairs uses lag times count, a power of two. A step with the
  // unique-word pair or fewer pairs uses the lag sum in half symbols, so one less shift.
  reg [2:0] fsc_fine_pipe;
  reg signed [SUM_W-1:0] fsc_fine_sum_m0;
  reg [RECIP_W-1:0] fsc_fine_recip_m0;
  reg [5:0] fsc_fine_shift_m0;
  reg signed [PROD_W-1:0] fsc_fine_prod_m1;
  reg [5:0] fsc_fine_shift_m1;
  wire fsc_fine_go = (fsc_fine_state == ST_APPLY) && (fsc_fine_pipe == 3'd0) && !fsc_fine_dw_valid
      && (fsc_fine_hold == 2'd0);
  // The step is well inside 32 bits, because the lags and sums are bounded by the frame format
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PROD_W-1:0] fsc_fine_scaled = fsc_fine_prod_m1 >>> fsc_fine_shift_m1;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    fsc_fine_sum_m0 <= fsc_fine_sum;
    if (fsc_fine_last_word) begin
      fsc_fine_recip_m0 <= fsc_fine_hdr_recip;
      fsc_fine_shift_m0 <= {1'b0, fsc_fine_hdr_exp} + {4'd0, fsc_fine_uw_log2};
    end else if (fsc_fine_mix) begin
      fsc_fine_recip_m0 <= fsc_fine_lag_recip;
      fsc_fine_shift_m0 <= {1'b0, fsc_fine_lag_exp} - 6'd1;
    end else begin
      fsc_fine_recip_m0 <= fsc_fine_per_recip;
      fsc_fine_shift_m0 <= {1'b0, fsc_fine_per_exp} + {4'd0, fsc_fine_pilot_log2};
    end
    fsc_fine_prod_m1  <= fsc_fine_sum_m0 * $signed({1'b0, fsc_fine_recip_m0});
    fsc_fine_shift_m1 <= fsc_fine_shift_m0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_pipe <= 3'd0;
      fsc_fine_dw <= 32'd0;
      fsc_fine_dw_valid <= 1'b0;
    end else begin
      fsc_fine_pipe <= {fsc_fine_pipe[1:0], fsc_fine_go};
      fsc_fine_dw_valid <= fsc_fine_pipe[2] && (fsc_fine_state == ST_APPLY) && !fsc_fine_start;
      fsc_fine_dw <= fsc_fine_scaled[31:0];
    end
  end

  // Track the centre of every pilot block, in half symbols from its frame start
  // Every closed block reaches the CORDIC in order, so the first block of a frame and the period
  // give the centre of each later one.
  reg [CENTRE_W-1:0] fsc_fine_centre;
  wire [CENTRE_W-1:0] fsc_fine_centre_now = fsc_fine_first ? {1'b0, fsc_fine_pil_centre}
      : (fsc_fine_centre + {fsc_fine_period, 1'b0});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_centre <= {CENTRE_W{1'b0}};
    end else if (fsc_fine_pil_res) begin
      fsc_fine_centre <= fsc_fine_centre_now;
    end
  end

  // Land the second step as if its frequency had applied from the centre of the completing block
  // The phase runs on at the old frequency from that centre until the NCO takes the step, so the
  // step times the symbols in between is added as a phase step. The NCO takes a new loop
  // frequency one clock after the loop register, so two clocks after the step is added the
  // position before the flywheel register is the last one stepped at the old frequency.
  reg fsc_fine_land_arm;
  reg [CENTRE_W-1:0] fsc_fine_land_ref;
  reg signed [31:0] fsc_fine_land_dw;
  reg fsc_fine_land_d1;
  reg fsc_fine_land_d2;
  reg fsc_fine_land_cnt_v;
  reg [LAND_W-1:0] fsc_fine_land_cnt;
  wire fsc_fine_anchor_taken = fsc_fine_anchor && fsc_fine_ok && !fsc_fine_car_hold;
  wire [CENTRE_W+1:0] fsc_fine_land_at = {3'd0, fsc_fine_nco_pos, 1'b0};
  wire [CENTRE_W+1:0] fsc_fine_land_gap = fsc_fine_land_at - {{(CENTRE_W - 1) {1'b0}}, 3'd2}
      - {2'b00, fsc_fine_land_ref};
  // Keep the low bits of the span, which the latency from a block to its step bounds, and of the
  // product, because the phase wraps
  // verilator lint_off UNUSEDSIGNAL
  wire [CENTRE_W+1:0] fsc_fine_land_span = fsc_fine_land_gap[CENTRE_W+1]
      ? (fsc_fine_land_gap + {3'd0, fsc_fine_frame_len, 1'b0}) : fsc_fine_land_gap;
  wire signed [32+LAND_W:0] fsc_fine_land_prod = fsc_fine_land_dw * $signed(
      {1'b0, fsc_fine_land_cnt}
  );
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_land_arm <= 1'b0;
      fsc_fine_land_ref <= {CENTRE_W{1'b0}};
      fsc_fine_land_dw <= 32'sd0;
      fsc_fine_land_d1 <= 1'b0;
      fsc_fine_land_d2 <= 1'b0;
      fsc_fine_land_cnt_v <= 1'b0;
      fsc_fine_land_cnt <= {LAND_W{1'b0}};
      fsc_fine_land_step <= 32'd0;
      fsc_fine_land_valid <= 1'b0;
    end else if (fsc_fine_start) begin
      fsc_fine_land_arm <= 1'b0;
      fsc_fine_land_d1 <= 1'b0;
      fsc_fine_land_d2 <= 1'b0;
      fsc_fine_land_cnt_v <= 1'b0;
      fsc_fine_land_valid <= 1'b0;
    end else begin
      if (fsc_fine_anchor_taken) begin
        fsc_fine_land_arm <= 1'b1;
        fsc_fine_land_ref <= fsc_fine_centre_now;
      end else if (fsc_fine_dw_valid) begin
        fsc_fine_land_arm <= 1'b0;
      end
      if (fsc_fine_dw_valid) begin
        fsc_fine_land_dw <= fsc_fine_dw;
      end
      fsc_fine_land_d1 <= fsc_fine_dw_valid && fsc_fine_land_arm && !fsc_fine_car_hold;
      fsc_fine_land_d2 <= fsc_fine_land_d1;
      fsc_fine_land_cnt_v <= fsc_fine_land_d2;
      if (fsc_fine_land_d2) begin
        fsc_fine_land_cnt <= fsc_fine_land_span[LAND_W-1:0];
      end
      fsc_fine_land_valid <= fsc_fine_land_cnt_v && !fsc_fine_car_hold;
      fsc_fine_land_step  <= fsc_fine_land_prod[32:1];
    end
  end

  assign fsc_fine_active = (fsc_fine_state != ST_TRACK);
  assign fsc_fine_word   = (fsc_fine_state == ST_WORD);
  assign fsc_fine_anchor = fsc_fine_pair_done || fsc_fine_final_done;

endmodule
