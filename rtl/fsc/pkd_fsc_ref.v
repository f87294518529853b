// Front-end loop hold ahead of the reference symbols

module pkd_fsc_ref (
    clk,
    rst_n,
    fsc_state,
    fsc_str_lock,
    fsc_pos_reg,
    fsc_frame_len_r,
    fsc_hdr_end_r,
    fsc_first_pilot_r,
    fsc_period_r,
    fsc_pilot_len_r,
    reg_ref_hold,
    reg_ref_lead,
    reg_ref_guard,
    fsc_ref_hold
);

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fsc_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer POS_W = PKD_POS_W;
  localparam integer LEAD_W = PKD_FSC_REF_LEAD_W;
  localparam integer GUARD_W = PKD_FSC_REF_GUARD_W;
  localparam integer EXT_W = POS_W + 1;
  localparam integer NEXT_W = POS_W + 2;

  input wire clk;
  input wire rst_n;
  input wire [1:0] fsc_state;
  input wire fsc_str_lock;
  input wire [POS_W-1:0] fsc_pos_reg;
  input wire [POS_W-1:0] fsc_frame_len_r;
  input wire [POS_W-1:0] fsc_hdr_end_r;
  input wire [POS_W-1:0] fsc_first_pilot_r;
  input wire [POS_W-1:0] fsc_period_r;
  input wire [7:0] fsc_pilot_len_r;
  input wire reg_ref_hold;
  input wire [LEAD_W-1:0] reg_ref_lead;
  input wire [GUARD_W-1:0] reg_ref_guard;
  output reg fsc_ref_hold;

  // Register the fields and the held bounds of the head and the first pilot block
  reg fsc_ref_en_r;
  reg [LEAD_W-1:0] fsc_ref_lead_r;
  reg [GUARD_W-1:0] fsc_ref_guard_r;
  reg fsc_ref_lead_ok_r;
  reg fsc_ref_pilot_on_r;
  reg [EXT_W-1:0] fsc_ref_head_hi_r;
  reg [NEXT_W-1:0] fsc_ref_pilot_hi_r;
  reg [POS_W-1:0] fsc_ref_budget_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_en_r <= 1'b0;
      fsc_ref_lead_r <= {LEAD_W{1'b0}};
      fsc_ref_guard_r <= {GUARD_W{1'b0}};
      fsc_ref_lead_ok_r <= 1'b0;
      fsc_ref_pilot_on_r <= 1'b0;
      fsc_ref_head_hi_r <= {EXT_W{1'b0}};
      fsc_ref_pilot_hi_r <= {NEXT_W{1'b0}};
      fsc_ref_budget_r <= {POS_W{1'b0}};
    end else begin
      fsc_ref_en_r <= reg_ref_hold;
      fsc_ref_lead_r <= reg_ref_lead;
      fsc_ref_guard_r <= reg_ref_guard;
      fsc_ref_lead_ok_r <= {{(POS_W - LEAD_W) {1'b0}}, fsc_ref_lead_r} < fsc_frame_len_r;
      fsc_ref_pilot_on_r <= (fsc_pilot_len_r != 8'd0);
      fsc_ref_head_hi_r <= {1'b0, fsc_hdr_end_r} + {{(EXT_W - GUARD_W) {1'b0}}, fsc_ref_guard_r};
      fsc_ref_pilot_hi_r <= {2'b00, fsc_first_pilot_r} + {{(NEXT_W - 8) {1'b0}}, fsc_pilot_len_r} +
          {{(NEXT_W - GUARD_W) {1'b0}}, fsc_ref_guard_r};
      fsc_ref_budget_r <= {1'b0, fsc_frame_len_r[POS_W-1:1]};
    end
  end

  // Stage 1, flywheel position plus the lead
  reg [EXT_W-1:0] fsc_ref_sum_s1;
  reg fsc_ref_lock_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_sum_s1  <= {EXT_W{1'b0}};
      fsc_ref_lock_s1 <= 1'b0;
    end else begin
      fsc_ref_sum_s1  <= {1'b0, fsc_pos_reg} + {{(EXT_W - LEAD_W) {1'b0}}, fsc_ref_lead_r};
      fsc_ref_lock_s1 <= (fsc_state == PKD_FSC_STATE_LOCK) && fsc_str_lock && fsc_ref_en_r &&
          fsc_ref_lead_ok_r;
    end
  end

  // Stage 2, reduce into the frame
  wire [EXT_W-1:0] fsc_ref_wrap_s1 = fsc_ref_sum_s1 - {1'b0, fsc_frame_len_r};
  reg [POS_W-1:0] fsc_ref_pos_s2;
  reg fsc_ref_lock_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_pos_s2  <= {POS_W{1'b0}};
      fsc_ref_lock_s2 <= 1'b0;
    end else begin
      fsc_ref_pos_s2  <= fsc_ref_wrap_s1[EXT_W-1] ? fsc_ref_sum_s1[POS_W-1:0] :
          fsc_ref_wrap_s1[POS_W-1:0];
      fsc_ref_lock_s2 <= fsc_ref_lock_s1;
    end
  end

  // Burst period of the item stream
  // At decimated rates the filter sends each block as a burst, so the led position runs ahead of the
  // loop stage by up to a block and stands still between bursts. The longest interval between burst
  // starts, in this frame or the last, is kept as the hold extension.
  localparam integer GAP_W = 5;
  localparam integer GAP_MIN = 16;
  localparam integer SPAN_W = PKD_FSC_REF_SPAN_W;
  localparam integer CLK_W = PKD_FSC_REF_CLK_W;
  localparam [SPAN_W-1:0] SPAN_MAX = {SPAN_W{1'b1}};
  localparam [CLK_W-1:0] CLK_MAX = {CLK_W{1'b1}};
  reg [POS_W-1:0] fsc_ref_pos_prev;
  reg [GAP_W-1:0] fsc_ref_gap;
  reg [SPAN_W-1:0] fsc_ref_since;
  reg [SPAN_W-1:0] fsc_ref_span_cur;
  reg [SPAN_W-1:0] fsc_ref_span_last;
  reg [SPAN_W-1:0] fsc_ref_span;
  reg fsc_ref_burst_seen;
  reg fsc_ref_wrap_s3;

  wire fsc_ref_advance = fsc_pos_reg != fsc_ref_pos_prev;
  wire fsc_ref_burst = fsc_ref_advance && (fsc_ref_gap >= GAP_MIN[GAP_W-1:0]);
  wire fsc_ref_span_new = fsc_ref_burst && fsc_ref_burst_seen && (fsc_ref_since != SPAN_MAX) &&
      (fsc_ref_since > fsc_ref_span_cur);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_pos_prev <= {POS_W{1'b0}};
      fsc_ref_gap <= {GAP_W{1'b0}};
      fsc_ref_since <= {SPAN_W{1'b0}};
      fsc_ref_span_cur <= {SPAN_W{1'b0}};
      fsc_ref_span_last <= {SPAN_W{1'b0}};
      fsc_ref_span <= {SPAN_W{1'b0}};
      fsc_ref_burst_seen <= 1'b0;
    end else begin
      fsc_ref_pos_prev <= fsc_pos_reg;

      // Count the clocks since the last advance and since the last burst start
      if (fsc_ref_advance) begin
        fsc_ref_gap <= {GAP_W{1'b0}};
      end else if (fsc_ref_gap != {GAP_W{1'b1}}) begin
        fsc_ref_gap <= fsc_ref_gap + 1'b1;
      end
      if (fsc_ref_burst) begin
        fsc_ref_since <= {{(SPAN_W - 1) {1'b0}}, 1'b1};
      end else if (fsc_ref_since != SPAN_MAX) begin
        fsc_ref_since <= fsc_ref_since + 1'b1;
      end

      // Keep the longest interval of the frame and of the frame before
      if (!fsc_ref_lock_s2) begin
        fsc_ref_span_cur <= {SPAN_W{1'b0}};
        fsc_ref_span_last <= {SPAN_W{1'b0}};
        fsc_ref_burst_seen <= 1'b0;
      end else begin
        if (fsc_ref_burst) begin
          fsc_ref_burst_seen <= 1'b1;
        end
        if (fsc_ref_wrap_s3) begin
          fsc_ref_span_last <= fsc_ref_span_cur;
          fsc_ref_span_cur  <= fsc_ref_span_new ? fsc_ref_since : {SPAN_W{1'b0}};
        end else if (fsc_ref_span_new) begin
          fsc_ref_span_cur <= fsc_ref_since;
        end
      end
      fsc_ref_span <= (fsc_ref_span_cur > fsc_ref_span_last) ? fsc_ref_span_cur :
          fsc_ref_span_last;
    end
  end

  // Configuration change, which places the pilot block tracker again
  localparam integer CFG_W = POS_W + EXT_W + NEXT_W + POS_W + POS_W + LEAD_W + GUARD_W + 1;
  wire [CFG_W-1:0] fsc_ref_cfg = {
    fsc_frame_len_r,
    fsc_ref_head_hi_r,
    fsc_ref_pilot_hi_r,
    fsc_first_pilot_r,
    fsc_period_r,
    fsc_ref_lead_r,
    fsc_ref_guard_r,
    fsc_ref_pilot_on_r
  };
  reg [CFG_W-1:0] fsc_ref_cfg_prev;
  reg fsc_ref_cfg_change;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_cfg_prev   <= {CFG_W{1'b0}};
      fsc_ref_cfg_change <= 1'b0;
    end else begin
      fsc_ref_cfg_prev   <= fsc_ref_cfg;
      fsc_ref_cfg_change <= fsc_ref_cfg != fsc_ref_cfg_prev;
    end
  end

  // Stage 3, held regions and the pilot block tracker
  // The tracker restarts at every frame wrap of the led position and then steps one block per clock
  // until it reaches it, so it needs no divide after the flywheel is placed. A wrap is a fall of more
  // than half a frame, so a lowered lead is not one.
  reg [POS_W-1:0] fsc_ref_pos_s3;
  reg [NEXT_W-1:0] fsc_ref_next;
  reg [NEXT_W-1:0] fsc_ref_next_hi;
  reg [SPAN_W-1:0] fsc_ref_ext;
  reg [CLK_W-1:0] fsc_ref_clocks;
  reg [CLK_W-2:0] fsc_ref_allow;
  reg [CLK_W-1:0] fsc_ref_held;
  reg [1:0] fsc_ref_wraps;

  wire [POS_W-1:0] fsc_ref_fall = fsc_ref_pos_s3 - fsc_ref_pos_s2;
  wire fsc_ref_wrap = (fsc_ref_pos_s2 < fsc_ref_pos_s3) && (fsc_ref_fall > fsc_ref_budget_r);
  wire [NEXT_W-1:0] fsc_ref_ext_pos = {2'b00, fsc_ref_pos_s2} +
      {{(NEXT_W - GUARD_W) {1'b0}}, fsc_ref_guard_r};
  wire fsc_ref_in_head = {1'b0, fsc_ref_pos_s2} < fsc_ref_head_hi_r;
  wire fsc_ref_in_tail = fsc_ref_ext_pos >= {2'b00, fsc_frame_len_r};
  wire fsc_ref_in_pilot = fsc_ref_pilot_on_r && (fsc_ref_ext_pos >= fsc_ref_next) &&
      ({2'b00, fsc_ref_pos_s2} < fsc_ref_next_hi);
  wire fsc_ref_past = {2'b00, fsc_ref_pos_s2} >= fsc_ref_next_hi;
  wire fsc_ref_in_range = fsc_ref_in_head || fsc_ref_in_tail || fsc_ref_in_pilot;
  wire fsc_ref_room = (fsc_ref_wraps == 2'd2) && (fsc_ref_held < {1'b0, fsc_ref_allow});
  wire fsc_ref_hold_c = fsc_ref_lock_s2 && fsc_ref_room &&
      (fsc_ref_in_range || (fsc_ref_ext != {SPAN_W{1'b0}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_ref_pos_s3 <= {POS_W{1'b0}};
      fsc_ref_wrap_s3 <= 1'b0;
      fsc_ref_next <= {NEXT_W{1'b0}};
      fsc_ref_next_hi <= {NEXT_W{1'b0}};
      fsc_ref_ext <= {SPAN_W{1'b0}};
      fsc_ref_clocks <= {CLK_W{1'b0}};
      fsc_ref_allow <= {(CLK_W - 1) {1'b0}};
      fsc_ref_held <= {CLK_W{1'b0}};
      fsc_ref_wraps <= 2'd0;
      fsc_ref_hold <= 1'b0;
    end else begin
      fsc_ref_pos_s3  <= fsc_ref_pos_s2;
      fsc_ref_wrap_s3 <= fsc_ref_lock_s2 && fsc_ref_wrap;
      fsc_ref_hold    <= fsc_ref_hold_c;

      // Step the pilot block tracker
      if (fsc_ref_wrap || !fsc_ref_lock_s2 || fsc_ref_cfg_change) begin
        fsc_ref_next <= {2'b00, fsc_first_pilot_r};
        fsc_ref_next_hi <= fsc_ref_pilot_hi_r;
      end else if (fsc_ref_past && (fsc_ref_next < {2'b00, fsc_frame_len_r})) begin
        fsc_ref_next <= fsc_ref_next + {2'b00, fsc_period_r};
        fsc_ref_next_hi <= fsc_ref_next_hi + {2'b00, fsc_period_r};
      end

      // Extend the hold past each range by the burst period
      if (!fsc_ref_lock_s2) begin
        fsc_ref_ext <= {SPAN_W{1'b0}};
      end else if (fsc_ref_in_range) begin
        fsc_ref_ext <= fsc_ref_span;
      end else if (fsc_ref_ext != {SPAN_W{1'b0}}) begin
        fsc_ref_ext <= fsc_ref_ext - 1'b1;
      end

      // Count the clocks of each frame and the held clocks against half of the last frame
      if (!fsc_ref_lock_s2) begin
        fsc_ref_clocks <= {CLK_W{1'b0}};
        fsc_ref_allow <= {(CLK_W - 1) {1'b0}};
        fsc_ref_held <= {CLK_W{1'b0}};
        fsc_ref_wraps <= 2'd0;
      end else if (fsc_ref_wrap) begin
        fsc_ref_clocks <= {{(CLK_W - 1) {1'b0}}, 1'b1};
        fsc_ref_allow <= fsc_ref_clocks[CLK_W-1:1];
        fsc_ref_held <= {CLK_W{1'b0}};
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
