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
    fsc_fine_start,
    fsc_fine_ang_valid,
    fsc_fine_ang,
    fsc_fine_kind,
    fsc_fine_ok,
    fsc_fine_use,
    fsc_fine_par,
    fsc_fine_uw_good,
    fsc_fine_ferr,
    fsc_fine_active,
    fsc_fine_word,
    fsc_fine_anchor,
    fsc_fine_dw,
    fsc_fine_dw_valid
);

  localparam [2:0] KIND_UW = 3'd0;
  localparam [2:0] KIND_HALF2 = 3'd2;
  localparam [2:0] KIND_PILOT = 3'd3;
  localparam [2:0] KIND_HDR = 3'd4;
  localparam [1:0] ST_TRACK = 2'd0;
  localparam [1:0] ST_WORD = 2'd1;
  localparam [1:0] ST_PILOT = 2'd2;
  localparam [1:0] ST_APPLY = 2'd3;
  localparam integer SUM_W = 28;
  localparam integer RECIP_W = 16;
  localparam integer PROD_W = SUM_W + RECIP_W + 1;
  // Results of pilot blocks that closed before a frequency step can still leave the CORDIC
  // this long after it, so they are not paired
  localparam [4:0] BLANK = 5'd24;
  // A layout with too few complete pilot blocks ends the stage without its second step
  localparam [2:0] PAIR_FRAMES = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire fsc_fine_en;
  input wire [1:0] fsc_fine_uw_log2;
  input wire [1:0] fsc_fine_pilot_log2;
  input wire fsc_fine_pilot_en;
  input wire [2:0] fsc_fine_log2h;
  input wire [7:0] fsc_fine_hdr_lag;
  input wire [16:0] fsc_fine_period;
  input wire fsc_fine_start;
  input wire fsc_fine_ang_valid;
  input wire [15:0] fsc_fine_ang;
  input wire [2:0] fsc_fine_kind;
  input wire fsc_fine_ok;
  input wire fsc_fine_use;
  input wire fsc_fine_par;
  input wire fsc_fine_uw_good;
  input wire [15:0] fsc_fine_ferr;
  output wire fsc_fine_active;
  output wire fsc_fine_word;
  output wire fsc_fine_anchor;
  output reg [31:0] fsc_fine_dw;
  output reg fsc_fine_dw_valid;

  // Normalize both lags and look up their reciprocals
  wire [2:0] fsc_fine_hdr_lead;
  wire [4:0] fsc_fine_per_exp;
  wire [RECIP_W-1:0] fsc_fine_hdr_recip;
  wire [RECIP_W-1:0] fsc_fine_per_recip;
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

  // Unwrap the header lag with the half-word slope of the same frame. A unique word counts only
  // when every symbol of it saw the frequency loaded at the start (TAG_USE of its angle) and its
  // angle left the CORDIC after the start.
  reg [4:0] fsc_fine_blank;
  wire signed [15:0] fsc_fine_ferr_s = fsc_fine_ferr;
  wire signed [8:0] fsc_fine_lag_s = {1'b0, fsc_fine_hdr_lag};
  wire signed [24:0] fsc_fine_pred_full = fsc_fine_ferr_s * fsc_fine_lag_s;
  reg signed [SUM_W-1:0] fsc_fine_pred;
  reg signed [15:0] fsc_fine_uw_ang;
  reg fsc_fine_uw_v;
  reg fsc_fine_pred_v;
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
    end else if (fsc_fine_ang_valid) begin
      if (fsc_fine_kind == KIND_UW) begin
        fsc_fine_uw_ang <= fsc_fine_ang;
        fsc_fine_uw_v   <= fsc_fine_ok && fsc_fine_uw_good && fsc_fine_use
            && (fsc_fine_blank == 5'd0);
        fsc_fine_pred_v <= 1'b0;
      end else if (fsc_fine_kind == KIND_HALF2) begin
        fsc_fine_pred <= $signed(
            {{(SUM_W - 25) {fsc_fine_pred_full[24]}}, fsc_fine_pred_full}
        ) >>> fsc_fine_log2h;
        fsc_fine_pred_v <= fsc_fine_ok && fsc_fine_uw_good && fsc_fine_uw_v;
      end else if (fsc_fine_kind == KIND_HDR) begin
        fsc_fine_pred_v <= 1'b0;
      end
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
  reg [2:0] fsc_fine_frames;
  wire [3:0] fsc_fine_word_n = 4'd1 << fsc_fine_uw_log2;
  wire [3:0] fsc_fine_pair_n = 4'd1 << fsc_fine_pilot_log2;
  wire fsc_fine_hdr_in = fsc_fine_ang_valid && (fsc_fine_kind == KIND_HDR) && fsc_fine_ok
      && fsc_fine_pred_v;
  wire fsc_fine_pil_in = fsc_fine_ang_valid && (fsc_fine_kind == KIND_PILOT)
      && (fsc_fine_blank == 5'd0);
  wire [15:0] fsc_fine_pair = fsc_fine_ang - fsc_fine_prev;
  wire fsc_fine_pair_in = fsc_fine_pil_in && fsc_fine_ok && fsc_fine_use && fsc_fine_have
      && (fsc_fine_par == fsc_fine_prev_par);
  wire fsc_fine_word_done = (fsc_fine_state == ST_WORD) && fsc_fine_hdr_in
      && (fsc_fine_count + 4'd1 == fsc_fine_word_n);
  wire fsc_fine_pair_done = (fsc_fine_state == ST_PILOT) && fsc_fine_pair_in
      && (fsc_fine_count + 4'd1 == fsc_fine_pair_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_fine_state <= ST_TRACK;
      fsc_fine_sum <= {SUM_W{1'b0}};
      fsc_fine_count <= 4'd0;
      fsc_fine_prev <= 16'd0;
      fsc_fine_prev_par <= 1'b0;
      fsc_fine_have <= 1'b0;
      fsc_fine_last_word <= 1'b0;
      fsc_fine_blank <= 5'd0;
      fsc_fine_frames <= 3'd0;
    end else if (fsc_fine_start) begin
      fsc_fine_state <= fsc_fine_en ? ST_WORD : ST_TRACK;
      fsc_fine_sum <= {SUM_W{1'b0}};
      fsc_fine_count <= 4'd0;
      fsc_fine_prev <= 16'd0;
      fsc_fine_prev_par <= 1'b0;
      fsc_fine_have <= 1'b0;
      fsc_fine_last_word <= 1'b0;
      fsc_fine_blank <= BLANK;
      fsc_fine_frames <= 3'd0;
    end else begin
      if (fsc_fine_blank != 5'd0) begin
        fsc_fine_blank <= fsc_fine_blank - 5'd1;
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
          if (fsc_fine_ang_valid && (fsc_fine_kind == KIND_UW)) begin
            fsc_fine_have   <= 1'b0;
            fsc_fine_frames <= fsc_fine_frames + 3'd1;
          end else if (fsc_fine_pil_in) begin
            fsc_fine_have <= fsc_fine_ok && fsc_fine_use;
            fsc_fine_prev <= fsc_fine_ang;
            fsc_fine_prev_par <= fsc_fine_par;
          end
          if (fsc_fine_pair_in) begin
            fsc_fine_sum   <= fsc_fine_sum + {{(SUM_W - 16) {fsc_fine_pair[15]}}, fsc_fine_pair};
            fsc_fine_count <= fsc_fine_count + 4'd1;
          end
          if (fsc_fine_pair_done) begin
            fsc_fine_state <= ST_APPLY;
            fsc_fine_last_word <= 1'b0;
          end else if (fsc_fine_frames == PAIR_FRAMES) begin
            fsc_fine_state <= ST_TRACK;
          end
        end
        ST_APPLY: begin
          if (fsc_fine_dw_valid) begin
            fsc_fine_state <= (fsc_fine_last_word && fsc_fine_pilot_en) ? ST_PILOT : ST_TRACK;
            fsc_fine_sum <= {SUM_W{1'b0}};
            fsc_fine_count <= 4'd0;
            fsc_fine_have <= 1'b0;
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

  // Scale the summed angle by the reciprocal of lag times count
  reg [2:0] fsc_fine_pipe;
  reg signed [SUM_W-1:0] fsc_fine_sum_m0;
  reg [RECIP_W-1:0] fsc_fine_recip_m0;
  reg [5:0] fsc_fine_shift_m0;
  reg signed [PROD_W-1:0] fsc_fine_prod_m1;
  reg [5:0] fsc_fine_shift_m1;
  wire fsc_fine_go = (fsc_fine_state == ST_APPLY) && (fsc_fine_pipe == 3'd0) && !fsc_fine_dw_valid;
  // The step is well inside 32 bits, because the lags and sums are bounded by the frame format
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PROD_W-1:0] fsc_fine_scaled = fsc_fine_prod_m1 >>> fsc_fine_shift_m1;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    fsc_fine_sum_m0 <= fsc_fine_sum;
    fsc_fine_recip_m0 <= fsc_fine_last_word ? fsc_fine_hdr_recip : fsc_fine_per_recip;
    fsc_fine_shift_m0 <= fsc_fine_last_word ? ({1'b0, fsc_fine_hdr_exp} + {4'd0, fsc_fine_uw_log2})
        : ({1'b0, fsc_fine_per_exp} + {4'd0, fsc_fine_pilot_log2});
    fsc_fine_prod_m1 <= fsc_fine_sum_m0 * $signed({1'b0, fsc_fine_recip_m0});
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

  assign fsc_fine_active = (fsc_fine_state != ST_TRACK);
  assign fsc_fine_word   = (fsc_fine_state == ST_WORD);
  assign fsc_fine_anchor = fsc_fine_pair_done;

endmodule
