// Front-end guard and delay line

module pkd_fe_guard (
    clk,
    rst_n,
    cfg_guard_pre,
    cfg_guard_post,
    fe_valid_s7,
    fe_y_i_s7,
    fe_y_q_s7,
    fe_clip_s7,
    fe_imp_s7,
    fe_drop_s7,
    fe_valid_s8,
    fe_y_i_s8,
    fe_y_q_s8,
    fe_tag_s8,
    fe_burst_s8,
    fe_drop_act,
    fe_evt_clip,
    fe_evt_impulse,
    fe_evt_dropout
);

  parameter integer LANES = 4;

  // Shared tables are included whole, so most of their names go unused here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fe_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SMP_W = PKD_SMP_W;
  localparam integer GUARD_MAX = PKD_FE_GUARD_PRE_MAX;
  localparam integer DEPTH = GUARD_MAX / LANES;
  localparam integer TAPS = GUARD_MAX + LANES;
  localparam integer RUN_W = 9;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};
  localparam integer FILL_W = 7;
  localparam [FILL_W-1:0] FILL_MAX = GUARD_MAX[FILL_W-1:0];
  localparam [PKD_FE_GUARD_PRE_W-1:0] LEAD_MAX = GUARD_MAX[PKD_FE_GUARD_PRE_W-1:0];
  localparam [PKD_FE_GUARD_PRE_W-1:0] GUARD_PRE_RESET =
      PKD_FE_CFG_RESET[PKD_FE_GUARD_PRE_LSB+:PKD_FE_GUARD_PRE_W];

  input wire clk;
  input wire rst_n;
  input wire [PKD_FE_GUARD_PRE_W-1:0] cfg_guard_pre;
  input wire [PKD_FE_GUARD_POST_W-1:0] cfg_guard_post;
  input wire fe_valid_s7;
  input wire [SMP_W*LANES-1:0] fe_y_i_s7;
  input wire [SMP_W*LANES-1:0] fe_y_q_s7;
  input wire [LANES-1:0] fe_clip_s7;
  input wire [LANES-1:0] fe_imp_s7;
  input wire fe_drop_s7;
  output reg fe_valid_s8;
  output reg [SMP_W*LANES-1:0] fe_y_i_s8;
  output reg [SMP_W*LANES-1:0] fe_y_q_s8;
  output reg [LANES-1:0] fe_tag_s8;
  output reg [LANES-1:0] fe_burst_s8;
  output reg fe_drop_act;
  output reg [PKD_EVT_W-1:0] fe_evt_clip;
  output reg [PKD_EVT_W-1:0] fe_evt_impulse;
  output reg [PKD_EVT_W-1:0] fe_evt_dropout;

  integer lane_run;
  integer lane_fill;
  integer lane_flat;
  integer lane_tap;
  integer lane_evt;

  // Guard lengths, the lead clamped to the delay line
  wire [PKD_FE_GUARD_PRE_W-1:0] fe_lead = (cfg_guard_pre > LEAD_MAX) ? LEAD_MAX : cfg_guard_pre;
  wire [31:0] fe_lead_w = {{(32 - PKD_FE_GUARD_PRE_W) {1'b0}}, fe_lead};
  wire [RUN_W-1:0] fe_span = {2'b00, fe_lead} + {1'b0, cfg_guard_post};

  // Run lengths since the latest detection and the latest clip or impulse, serial over the lanes
  reg [RUN_W-1:0] fe_run;
  reg [RUN_W-1:0] fe_run_lane[0:LANES];
  reg [LANES-1:0] fe_det;
  reg [LANES-1:0] fe_tag_run;
  reg [RUN_W-1:0] fe_burst_run;
  reg [RUN_W-1:0] fe_burst_lane[0:LANES];
  reg [LANES-1:0] fe_burst_det;
  reg [LANES-1:0] fe_burst_tag;

  always @* begin
    fe_run_lane[0]   = fe_run;
    fe_burst_lane[0] = fe_burst_run;
    for (lane_run = 0; lane_run < LANES; lane_run = lane_run + 1) begin
      fe_burst_det[lane_run] = fe_clip_s7[lane_run] || fe_imp_s7[lane_run];
      fe_det[lane_run] = fe_burst_det[lane_run] || fe_drop_s7;
      if (fe_det[lane_run]) begin
        fe_run_lane[lane_run+1] = {RUN_W{1'b0}};
      end else if (fe_run_lane[lane_run] == RUN_MAX) begin
        fe_run_lane[lane_run+1] = RUN_MAX;
      end else begin
        fe_run_lane[lane_run+1] = fe_run_lane[lane_run] + 1'b1;
      end
      if (fe_burst_det[lane_run]) begin
        fe_burst_lane[lane_run+1] = {RUN_W{1'b0}};
      end else if (fe_burst_lane[lane_run] == RUN_MAX) begin
        fe_burst_lane[lane_run+1] = RUN_MAX;
      end else begin
        fe_burst_lane[lane_run+1] = fe_burst_lane[lane_run] + 1'b1;
      end
      fe_tag_run[lane_run]   = fe_run_lane[lane_run+1] <= fe_span;
      fe_burst_tag[lane_run] = fe_burst_lane[lane_run+1] <= fe_span;
    end
  end

  // Fill after reset and after a change of the lead
  reg [FILL_W-1:0] fe_fill;
  reg [PKD_FE_GUARD_PRE_W-1:0] fe_lead_prev;
  wire fe_lead_change = fe_lead != fe_lead_prev;
  wire [FILL_W-1:0] fe_fill_next = fe_fill + LANES[FILL_W-1:0];
  reg [LANES-1:0] fe_tag_fill;

  always @* begin
    for (lane_fill = 0; lane_fill < LANES; lane_fill = lane_fill + 1) begin
      fe_tag_fill[lane_fill] = fe_lead_change || ((fe_fill + lane_fill[FILL_W-1:0]) < fe_lead);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_run <= RUN_MAX;
      fe_burst_run <= RUN_MAX;
      fe_fill <= {FILL_W{1'b0}};
      fe_lead_prev <= GUARD_PRE_RESET;
    end else begin
      fe_lead_prev <= fe_lead;
      if (fe_valid_s7) begin
        fe_run <= fe_run_lane[LANES];
        fe_burst_run <= fe_burst_lane[LANES];
      end
      if (fe_lead_change) begin
        fe_fill <= {FILL_W{1'b0}};
      end else if (fe_valid_s7 && (fe_fill < FILL_MAX)) begin
        fe_fill <= fe_fill_next;
      end
    end
  end

  // Delay line, newest group first
  // The line has no reset, to keep its flip-flops small, so taps not yet written since reset read
  // as zero through the fill count instead.
  reg [SMP_W*LANES-1:0] fe_line_i[0:DEPTH-1];
  reg [SMP_W*LANES-1:0] fe_line_q[0:DEPTH-1];
  reg [FILL_W-1:0] fe_line_fill;
  integer slot_shift;
  integer slot_flat;

  always @(posedge clk) begin
    if (fe_valid_s7) begin
      fe_line_i[0] <= fe_y_i_s7;
      fe_line_q[0] <= fe_y_q_s7;
      for (slot_shift = 1; slot_shift < DEPTH; slot_shift = slot_shift + 1) begin
        fe_line_i[slot_shift] <= fe_line_i[slot_shift-1];
        fe_line_q[slot_shift] <= fe_line_q[slot_shift-1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_line_fill <= {FILL_W{1'b0}};
    end else if (fe_valid_s7 && (fe_line_fill < FILL_MAX)) begin
      fe_line_fill <= fe_line_fill + LANES[FILL_W-1:0];
    end
  end

  // Flatten with tap 0 the newest sample
  reg [SMP_W*TAPS-1:0] fe_taps_i;
  reg [SMP_W*TAPS-1:0] fe_taps_q;

  always @* begin
    for (lane_flat = 0; lane_flat < LANES; lane_flat = lane_flat + 1) begin
      fe_taps_i[SMP_W*(LANES-1-lane_flat)+:SMP_W] = fe_y_i_s7[SMP_W*lane_flat+:SMP_W];
      fe_taps_q[SMP_W*(LANES-1-lane_flat)+:SMP_W] = fe_y_q_s7[SMP_W*lane_flat+:SMP_W];
      for (slot_flat = 0; slot_flat < DEPTH; slot_flat = slot_flat + 1) begin
        fe_taps_i[SMP_W*(LANES*(slot_flat+1)+LANES-1-lane_flat)+:SMP_W] = fe_line_i[slot_flat][SMP_W*lane_flat+:SMP_W];
        fe_taps_q[SMP_W*(LANES*(slot_flat+1)+LANES-1-lane_flat)+:SMP_W] = fe_line_q[slot_flat][SMP_W*lane_flat+:SMP_W];
      end
    end
  end

  // Tap each lane the lead behind its input position, zero before the tap was written
  reg [SMP_W*LANES-1:0] fe_tap_i;
  reg [SMP_W*LANES-1:0] fe_tap_q;
  reg [LANES-1:0] fe_tap_known;
  reg [FILL_W:0] fe_tap_pos;
  wire [FILL_W:0] fe_known_end = {1'b0, fe_line_fill} + LANES[FILL_W:0];

  always @* begin
    for (lane_tap = 0; lane_tap < LANES; lane_tap = lane_tap + 1) begin
      fe_tap_pos = {1'b0, fe_lead} + LANES[FILL_W:0] - 1'b1 - lane_tap[FILL_W:0];
      fe_tap_known[lane_tap] = fe_tap_pos < fe_known_end;
      fe_tap_i[SMP_W*lane_tap+:SMP_W] = fe_tap_known[lane_tap] ?
          fe_taps_i[SMP_W*(LANES-1-lane_tap+fe_lead_w)+:SMP_W] : {SMP_W{1'b0}};
      fe_tap_q[SMP_W*lane_tap+:SMP_W] = fe_tap_known[lane_tap] ?
          fe_taps_q[SMP_W*(LANES-1-lane_tap+fe_lead_w)+:SMP_W] : {SMP_W{1'b0}};
    end
  end

  // Stage 8 output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s8 <= 1'b0;
      fe_tag_s8   <= {LANES{1'b0}};
      fe_burst_s8 <= {LANES{1'b0}};
    end else begin
      fe_valid_s8 <= fe_valid_s7;
      fe_tag_s8   <= fe_tag_run | fe_tag_fill;
      fe_burst_s8 <= fe_burst_tag;
    end
  end

  always @(posedge clk) begin
    fe_y_i_s8 <= fe_tap_i;
    fe_y_q_s8 <= fe_tap_q;
  end

  // Run starts of each detection kind
  reg fe_clip_last;
  reg fe_imp_last;
  reg [PKD_EVT_W-1:0] fe_clip_starts;
  reg [PKD_EVT_W-1:0] fe_imp_starts;

  always @* begin
    fe_clip_starts = {PKD_EVT_W{1'b0}};
    fe_imp_starts  = {PKD_EVT_W{1'b0}};
    for (lane_evt = 0; lane_evt < LANES; lane_evt = lane_evt + 1) begin
      if (fe_clip_s7[lane_evt] && !((lane_evt == 0) ? fe_clip_last : fe_clip_s7[(lane_evt+LANES-1)%LANES])) begin
        fe_clip_starts = fe_clip_starts + 1'b1;
      end
      if (fe_imp_s7[lane_evt] && !((lane_evt == 0) ? fe_imp_last : fe_imp_s7[(lane_evt+LANES-1)%LANES])) begin
        fe_imp_starts = fe_imp_starts + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_clip_last <= 1'b0;
      fe_imp_last <= 1'b0;
      fe_drop_act <= 1'b0;
      fe_evt_clip <= {PKD_EVT_W{1'b0}};
      fe_evt_impulse <= {PKD_EVT_W{1'b0}};
      fe_evt_dropout <= {PKD_EVT_W{1'b0}};
    end else begin
      if (fe_valid_s7) begin
        fe_clip_last <= fe_clip_s7[LANES-1];
        fe_imp_last  <= fe_imp_s7[LANES-1];
        fe_drop_act  <= fe_drop_s7;
      end
      fe_evt_clip <= fe_valid_s7 ? fe_clip_starts : {PKD_EVT_W{1'b0}};
      fe_evt_impulse <= fe_valid_s7 ? fe_imp_starts : {PKD_EVT_W{1'b0}};
      fe_evt_dropout <= {{(PKD_EVT_W - 1) {1'b0}}, fe_valid_s7 && fe_drop_s7 && !fe_drop_act};
    end
  end

endmodule
