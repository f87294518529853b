// Record queue room and frame admission

module pkd_seq_room (
    clk,
    rst_n,
    seq_clr,
    cfg_frame_len,
    cfg_pilot_len,
    cfg_pilot_spacing,
    geo_segw,
    seq_in_admit,
    seq_frame_out,
    seq_tag_entries,
    seq_metric_entries,
    seq_era_valid,
    seq_era_data,
    seq_era_held,
    seq_era_void,
    seq_era_pwr_in,
    seq_room_ok,
    seq_rec_valid,
    seq_rec_data,
    seq_rec_held,
    seq_rec_void,
    seq_rec_pwr_in,
    seq_rec_fold
);

  parameter integer COLS = 16;
  parameter integer REC_DEPTH = 1024;

  `include "pkd_regs_map.vh"

  localparam integer REC_W = 103;
  localparam integer REC_AW = $clog2(REC_DEPTH);
  localparam integer ROOM_W = REC_AW + 2;
  localparam integer PILOT_MAX = PKD_PILOT_BLOCKS_PER_COL * COLS;
  localparam integer SLACK = 8;
  localparam integer FRAMES_MAX = 16;
  localparam integer BQ_N = 4;
  localparam integer BQ_AW = 2;
  localparam integer R_BAD = 96;
  localparam integer R_ERASE = 64;
  localparam integer R_DESC = 97;
  localparam integer ROOM_N = REC_DEPTH - SLACK;
  localparam [ROOM_W-1:0] ROOM_LIMIT = ROOM_N[ROOM_W-1:0];
  localparam [ROOM_W-1:0] PILOT_FREE_BUDGET = 7;
  localparam [16:0] PILOT_MAX_N = PILOT_MAX[16:0];

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire [15:0] cfg_frame_len;
  input wire [7:0] cfg_pilot_len;
  input wire [15:0] cfg_pilot_spacing;
  input wire [4:0] geo_segw;

  input wire seq_in_admit;
  input wire seq_frame_out;

  input wire [REC_AW:0] seq_tag_entries;
  input wire [REC_AW:0] seq_metric_entries;

  input wire seq_era_valid;
  input wire [REC_W-1:0] seq_era_data;
  input wire seq_era_held;
  input wire seq_era_void;
  input wire seq_era_pwr_in;

  output reg seq_room_ok;
  output wire seq_rec_valid;
  output wire [REC_W-1:0] seq_rec_data;
  output wire seq_rec_held;
  output wire seq_rec_void;
  output wire seq_rec_pwr_in;
  output wire seq_rec_fold;

  // Leading one of a nonzero value
  function [4:0] top_bit;
    input [16:0] value;
    integer bit_idx;
    begin
      top_bit = 5'd0;
      for (bit_idx = 0; bit_idx < 17; bit_idx = bit_idx + 1) begin
        if (value[bit_idx]) begin
          top_bit = bit_idx[4:0];
        end
      end
    end
  endfunction

  // Bound the pilot blocks and windows of a frame by shifts
  // A frame of P pilot blocks takes at most 4P + 7 entries and never more than one entry per window.
  // Both counts are bounded above by shifting by the leading one of the divisor, so no divider is
  // used, and the commit rules keep P at or below PILOT_MAX.
  reg [16:0] seq_bud_pilot_sum;
  reg [4:0] seq_bud_pilot_shift;
  reg seq_bud_pilot_on;
  reg [15:0] seq_bud_len;
  reg [4:0] seq_bud_step_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bud_pilot_sum <= 17'd0;
      seq_bud_pilot_shift <= 5'd0;
      seq_bud_pilot_on <= 1'b0;
      seq_bud_len <= 16'd0;
      seq_bud_step_shift <= 5'd0;
    end else begin
      seq_bud_pilot_sum <= {1'b0, cfg_frame_len} + {9'd0, cfg_pilot_len};
      seq_bud_pilot_shift <= top_bit({1'b0, cfg_pilot_spacing} + {9'd0, cfg_pilot_len});
      seq_bud_pilot_on <= (cfg_pilot_len != 8'd0);
      seq_bud_len <= cfg_frame_len;
      seq_bud_step_shift <= top_bit({12'd0, geo_segw}) + 5'd1;
    end
  end

  wire [16:0] bud_pilots = seq_bud_pilot_sum >> seq_bud_pilot_shift;
  wire [16:0] bud_pilots_max = (bud_pilots > PILOT_MAX_N) ? PILOT_MAX_N : bud_pilots;
  wire [18:0] bud_by_pilots = seq_bud_pilot_on ? {bud_pilots_max, 2'b00} + 19'd7 : 19'd7;
  wire [15:0] bud_by_windows = seq_bud_len >> seq_bud_step_shift;
  reg [ROOM_W-1:0] seq_budget;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_budget <= PILOT_FREE_BUDGET;
    end else if ({3'd0, bud_by_windows} < bud_by_pilots) begin
      seq_budget <= bud_by_windows[ROOM_W-1:0];
    end else begin
      seq_budget <= bud_by_pilots[ROOM_W-1:0];
    end
  end

  // Budgets of the admitted frames whose last window is not yet recorded
  reg [ROOM_W-1:0] seq_bq[0:BQ_N-1];
  reg [BQ_AW:0] seq_bq_wr;
  reg [BQ_AW:0] seq_bq_rd;
  wire [BQ_AW:0] seq_bq_cnt = seq_bq_wr - seq_bq_rd;
  wire [ROOM_W-1:0] bq_head = seq_bq[seq_bq_rd[BQ_AW-1:0]];

  // Pattern entries, the types, descriptor and frame markers that no fold can merge
  reg seq_last_any;
  reg [69:0] seq_last_pattern;
  wire [69:0] era_pattern = {seq_era_data[REC_W-1:R_DESC], seq_era_data[R_ERASE-1:0]};
  wire era_new_pattern = seq_era_valid && (!seq_last_any || (era_pattern != seq_last_pattern));

  // Charge only windows of admitted frames, because memory-sourced windows have no frame
  wire seq_bq_any = (seq_bq_cnt != {(BQ_AW + 1) {1'b0}});
  wire era_charged = era_new_pattern && seq_bq_any;
  wire era_frame_end = seq_era_valid && seq_era_data[REC_W-1] && seq_bq_any;

  // Reserved entries and pattern entries taken by the frame being recorded
  reg [ROOM_W-1:0] seq_reserved;
  reg [ROOM_W-1:0] seq_frame_used;
  reg [4:0] seq_frames;
  wire [ROOM_W-1:0] used_next = seq_frame_used + {{(ROOM_W - 1) {1'b0}}, era_charged};
  wire [ROOM_W-1:0] release_n = era_frame_end ? bq_head - seq_frame_used :
      {{(ROOM_W - 1) {1'b0}}, era_charged};
  wire [ROOM_W-1:0] admit_n = seq_in_admit ? seq_budget : {ROOM_W{1'b0}};

  always @(posedge clk) begin
    if (seq_in_admit) begin
      seq_bq[seq_bq_wr[BQ_AW-1:0]] <= seq_budget;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bq_wr <= {(BQ_AW + 1) {1'b0}};
      seq_bq_rd <= {(BQ_AW + 1) {1'b0}};
      seq_last_any <= 1'b0;
      seq_last_pattern <= 70'd0;
      seq_reserved <= {ROOM_W{1'b0}};
      seq_frame_used <= {ROOM_W{1'b0}};
      seq_frames <= 5'd0;
    end else if (seq_clr) begin
      seq_bq_wr <= {(BQ_AW + 1) {1'b0}};
      seq_bq_rd <= {(BQ_AW + 1) {1'b0}};
      seq_last_any <= 1'b0;
      seq_reserved <= {ROOM_W{1'b0}};
      seq_frame_used <= {ROOM_W{1'b0}};
      seq_frames <= 5'd0;
    end else begin
      if (seq_in_admit) begin
        seq_bq_wr <= seq_bq_wr + 1'b1;
      end
      if (era_frame_end) begin
        seq_bq_rd <= seq_bq_rd + 1'b1;
      end
      if (seq_era_valid) begin
        seq_last_any <= 1'b1;
        seq_last_pattern <= era_pattern;
        seq_frame_used <= era_frame_end ? {ROOM_W{1'b0}} : used_next;
      end
      seq_reserved <= seq_reserved + admit_n - release_n;
      seq_frames   <= seq_frames + {4'd0, seq_in_admit} - {4'd0, seq_frame_out};
    end
  end

  // Fold every window into a void run while the queues are short of room, and admit a frame only
  // when its budget fits beside the reserved entries
  wire [ROOM_W-1:0] tag_taken = {1'b0, seq_tag_entries} + seq_reserved;
  wire [ROOM_W-1:0] metric_taken = {1'b0, seq_metric_entries};
  reg seq_fold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fold <= 1'b0;
      seq_room_ok <= 1'b0;
    end else begin
      seq_fold <= (tag_taken >= ROOM_LIMIT) || (metric_taken >= ROOM_LIMIT);
      seq_room_ok <= ({1'b0, tag_taken} + {1'b0, seq_budget} <= {1'b0, ROOM_LIMIT}) &&
          (seq_bq_cnt < BQ_N[BQ_AW:0]) && (seq_frames < FRAMES_MAX[4:0]);
    end
  end

  // A folded window is void, so it runs no job, takes no bank and leaves erased
  wire era_fold = seq_era_valid && seq_fold && !seq_era_void;

  assign seq_rec_valid = seq_era_valid;
  assign seq_rec_data = era_fold ?
      {seq_era_data[REC_W-1:R_BAD+1], 1'b1, 32'd0, seq_era_data[R_ERASE-1:0]} : seq_era_data;
  assign seq_rec_held = seq_era_held || era_fold;
  assign seq_rec_void = seq_era_void || era_fold;
  assign seq_rec_pwr_in = seq_era_pwr_in;
  assign seq_rec_fold = era_fold;

endmodule
