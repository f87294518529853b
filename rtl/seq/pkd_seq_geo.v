// Window geometry from the active configuration

module pkd_seq_geo (
    clk,
    rst_n,
    cfg_k1,
    cfg_lead,
    cfg_step,
    cfg_reach,
    cfg_hdr_rep,
    cfg_pwr_lo,
    cfg_pwr_hi,
    geo_segw_g1,
    geo_k4_g1,
    geo_k1_g1,
    geo_step_g1,
    geo_sel_g1,
    geo_reach_log,
    geo_reach_ofs,
    geo_hdr_g1,
    geo_pwr_lo,
    geo_pwr_hi,
    geo_lead_seg,
    geo_tail_seg,
    geo_lead_off,
    geo_nseg,
    geo_rec_ofs,
    geo_span_age
);

  parameter integer BANK_WORDS = 256;

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer REC_LAG = 8;
  localparam integer RESET_NSEG = 4 * BANK_WORDS / 8;

  input wire clk;
  input wire rst_n;
  input wire [6:0] cfg_k1;
  input wire [5:0] cfg_lead;
  input wire [5:0] cfg_step;
  input wire [6:0] cfg_reach;
  input wire [3:0] cfg_hdr_rep;
  input wire [15:0] cfg_pwr_lo;
  input wire [15:0] cfg_pwr_hi;
  output reg [4:0] geo_segw_g1;
  output reg [4:0] geo_k4_g1;
  output reg [6:0] geo_k1_g1;
  output reg [5:0] geo_step_g1;
  output reg [8:0] geo_sel_g1;
  output reg [3:0] geo_reach_log;
  output reg [7:0] geo_reach_ofs;
  output reg [7:0] geo_hdr_g1;
  output reg [22:0] geo_pwr_lo;
  output reg [22:0] geo_pwr_hi;
  output reg [4:0] geo_lead_seg;
  output reg [4:0] geo_tail_seg;
  output reg [4:0] geo_lead_off;
  output reg [SLOT_W:0] geo_nseg;
  output reg [5:0] geo_rec_ofs;
  output reg [5:0] geo_span_age;

  // Slots per bank for a segment of n words
  function integer bank_slots;
    input [4:0] segw;
    begin
      case (segw)
        5'd2: bank_slots = BANK_WORDS / 2;
        5'd3: bank_slots = BANK_WORDS / 3;
        5'd4: bank_slots = BANK_WORDS / 4;
        5'd5: bank_slots = BANK_WORDS / 5;
        5'd6: bank_slots = BANK_WORDS / 6;
        5'd7: bank_slots = BANK_WORDS / 7;
        5'd8: bank_slots = BANK_WORDS / 8;
        5'd9: bank_slots = BANK_WORDS / 9;
        5'd10: bank_slots = BANK_WORDS / 10;
        5'd11: bank_slots = BANK_WORDS / 11;
        5'd12: bank_slots = BANK_WORDS / 12;
        5'd13: bank_slots = BANK_WORDS / 13;
        5'd14: bank_slots = BANK_WORDS / 14;
        5'd15: bank_slots = BANK_WORDS / 15;
        5'd16: bank_slots = BANK_WORDS / 16;
        default: bank_slots = BANK_WORDS;
      endcase
    end
  endfunction

  // Geometry derived from the active configuration, stage one
  reg [3:0] geo_l4_g1;
  reg [7:0] reach_len;
  reg [3:0] reach_log;
  integer bit_idx;

  // Window of 2 x reach + 1 samples as two overlapping windows of 2^m samples
  always @(*) begin
    reach_len = {cfg_reach[6:0], 1'b1};
    reach_log = 4'd0;
    for (bit_idx = 1; bit_idx < 8; bit_idx = bit_idx + 1) begin
      if (reach_len[bit_idx]) begin
        reach_log = bit_idx[3:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_segw_g1 <= 5'd8;
      geo_k4_g1 <= 5'd12;
      geo_l4_g1 <= 4'd2;
      geo_k1_g1 <= 7'd48;
      geo_step_g1 <= 6'd16;
      geo_sel_g1 <= 9'd0;
      geo_reach_log <= 4'd0;
      geo_reach_ofs <= 8'd0;
      geo_hdr_g1 <= 8'd12;
      geo_pwr_lo <= 23'd0;
      geo_pwr_hi <= 23'd0;
    end else begin
      geo_segw_g1 <= (cfg_step[5:1] == 5'd0) ? 5'd1 : cfg_step[5:1];
      geo_k4_g1 <= (cfg_k1[6:2] == 5'd0) ? 5'd1 : cfg_k1[6:2];
      geo_l4_g1 <= cfg_lead[5:2];
      geo_k1_g1 <= cfg_k1;
      geo_step_g1 <= cfg_step;
      geo_sel_g1 <= 9'd193 + {2'd0, cfg_k1} - {3'd0, cfg_lead} - {2'd0, cfg_reach[6:0]};
      geo_reach_log <= reach_log;
      geo_reach_ofs <= reach_len - (8'd1 << reach_log);
      geo_hdr_g1 <= {2'd0, cfg_hdr_rep, 2'b00};
      geo_pwr_lo <= {7'd0, cfg_pwr_lo} * {16'd0, cfg_k1};
      geo_pwr_hi <= {7'd0, cfg_pwr_hi} * {16'd0, cfg_k1};
    end
  end

  // Stage two, segment counts of the lead and the tail
  reg [4:0] lead_cnt;
  reg [4:0] tail_cnt;
  // Only the offset inside one segment is kept
  // verilator lint_off UNUSEDSIGNAL
  reg [8:0] lead_span;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [6:0] after_lead;
  reg [5:0] out_last;
  reg [5:0] rec_ofs;
  integer mult;
  // The slot count never exceeds the bank depth
  // verilator lint_off UNUSEDSIGNAL
  integer geo_slots;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    lead_cnt   = 5'd0;
    tail_cnt   = 5'd0;
    after_lead = $signed({2'b00, geo_k4_g1}) - $signed({3'b000, geo_l4_g1}) - 7'sd1;
    for (mult = 1; mult <= 16; mult = mult + 1) begin
      if ((mult - 1) * geo_segw_g1 < geo_l4_g1) begin
        lead_cnt = lead_cnt + 5'd1;
      end
      if ((after_lead >= 0) && (mult * geo_segw_g1 <= after_lead)) begin
        tail_cnt = tail_cnt + 5'd1;
      end
    end
    geo_slots = bank_slots(geo_segw_g1);
    lead_span = lead_cnt * geo_segw_g1;
    out_last  = {1'b0, geo_segw_g1} - 6'd1;
    if ((after_lead >= 0) && (after_lead[5:0] > out_last)) begin
      rec_ofs = after_lead[5:0] + REC_LAG[5:0];
    end else begin
      rec_ofs = out_last + REC_LAG[5:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_lead_seg <= 5'd1;
      geo_tail_seg <= 5'd0;
      geo_lead_off <= 5'd6;
      geo_nseg <= RESET_NSEG[SLOT_W:0];
      geo_rec_ofs <= 6'd15;
      geo_span_age <= 6'd14;
    end else begin
      geo_lead_seg <= lead_cnt;
      geo_tail_seg <= tail_cnt;
      geo_lead_off <= lead_span[4:0] - {1'b0, geo_l4_g1};
      geo_nseg <= {geo_slots[BANK_AW:0], 2'b00};
      geo_rec_ofs <= rec_ofs;
      geo_span_age <= rec_ofs - after_lead[5:0];
    end
  end

endmodule
