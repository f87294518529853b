// Demapper window decision distance

module pkd_dmap_dist (
    clk,
    rst_n,
    dmap_valid_s8,
    dmap_keep_s8,
    dmap_dmin_s8,
    dmap_wlast_s8,
    dmap_bank_s8,
    dmap_dist_valid,
    dmap_dist_bank,
    dmap_dist
);

  parameter integer LANES = 4;

  localparam integer DIST_W = 19;
  localparam integer BEAT_W = DIST_W + 2;
  localparam integer SUM_W = 25;
  localparam integer CNT_W = 6;
  localparam integer RECIP_W = 13;
  localparam integer SPLIT = 13;
  localparam integer LO_W = SPLIT + RECIP_W;
  localparam integer HI_W = SUM_W - SPLIT + RECIP_W;
  localparam integer FULL_W = HI_W + SPLIT;
  localparam integer OUT_W = 16;
  localparam integer OUT_SHIFT = 14;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire dmap_valid_s8;
  input wire [LANES-1:0] dmap_keep_s8;
  input wire [DIST_W*LANES-1:0] dmap_dmin_s8;
  input wire dmap_wlast_s8;
  input wire dmap_bank_s8;
  output wire dmap_dist_valid;
  output wire dmap_dist_bank;
  output wire [OUT_W-1:0] dmap_dist;

  // Sum the kept symbols of the beat in a two-level tree
  reg [DIST_W-1:0] dmap_term[0:3];
  reg [2:0] dmap_keep_cnt;
  integer l;
  always @(*) begin
    dmap_keep_cnt = 3'd0;
    for (l = 0; l < 4; l = l + 1) begin
      dmap_term[l] = {DIST_W{1'b0}};
    end
    for (l = 0; l < LANES; l = l + 1) begin
      if (dmap_keep_s8[l]) begin
        dmap_term[l]  = dmap_dmin_s8[l*DIST_W+:DIST_W];
        dmap_keep_cnt = dmap_keep_cnt + 3'd1;
      end
    end
  end

  wire [BEAT_W-1:0] dmap_pair_lo = {2'b00, dmap_term[0]} + {2'b00, dmap_term[1]};
  wire [BEAT_W-1:0] dmap_pair_hi = {2'b00, dmap_term[2]} + {2'b00, dmap_term[3]};

  reg dmap_valid_s9;
  reg dmap_wlast_s9;
  reg dmap_bank_s9;
  reg [BEAT_W-1:0] dmap_beat_sum_s9;
  reg [2:0] dmap_beat_cnt_s9;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_valid_s9 <= 1'b0;
    end else begin
      dmap_valid_s9 <= dmap_valid_s8;
    end
  end

  always @(posedge clk) begin
    dmap_wlast_s9    <= dmap_wlast_s8;
    dmap_bank_s9     <= dmap_bank_s8;
    dmap_beat_sum_s9 <= dmap_pair_lo + dmap_pair_hi;
    dmap_beat_cnt_s9 <= dmap_keep_cnt;
  end

  // Accumulate the window and close it at its last item
  reg [SUM_W-1:0] dmap_win_sum;
  reg [CNT_W-1:0] dmap_win_cnt;
  reg dmap_fin_valid;
  reg dmap_fin_bank;
  reg [SUM_W-1:0] dmap_fin_sum;
  reg [CNT_W-1:0] dmap_fin_cnt;

  wire [CNT_W:0] dmap_cnt_sum = {1'b0, dmap_win_cnt} + {{(CNT_W - 2) {1'b0}}, dmap_beat_cnt_s9};
  wire dmap_full = dmap_cnt_sum > {1'b0, CNT_MAX};
  wire [CNT_W-1:0] dmap_next_cnt = dmap_full ? dmap_win_cnt : dmap_cnt_sum[CNT_W-1:0];
  wire [SUM_W-1:0] dmap_next_sum = dmap_full ? dmap_win_sum :
      dmap_win_sum + {{(SUM_W - BEAT_W) {1'b0}}, dmap_beat_sum_s9};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_win_sum   <= {SUM_W{1'b0}};
      dmap_win_cnt   <= {CNT_W{1'b0}};
      dmap_fin_valid <= 1'b0;
      dmap_fin_bank  <= 1'b0;
      dmap_fin_sum   <= {SUM_W{1'b0}};
      dmap_fin_cnt   <= {CNT_W{1'b0}};
    end else begin
      dmap_fin_valid <= 1'b0;
      if (dmap_valid_s9 && dmap_wlast_s9) begin
        dmap_fin_valid <= (dmap_next_cnt != {CNT_W{1'b0}});
        dmap_fin_bank  <= dmap_bank_s9;
        dmap_fin_sum   <= dmap_next_sum;
        dmap_fin_cnt   <= dmap_next_cnt;
        dmap_win_sum   <= {SUM_W{1'b0}};
        dmap_win_cnt   <= {CNT_W{1'b0}};
      end else if (dmap_valid_s9) begin
        dmap_win_sum <= dmap_next_sum;
        dmap_win_cnt <= dmap_next_cnt;
      end
    end
  end

  // Count reciprocal table, round(4096 / c)
  function [RECIP_W-1:0] count_recip;
    input [CNT_W-1:0] count;
    begin
      case (count)
        6'd0: count_recip = 13'd0;
        6'd1: count_recip = 13'd4096;
        6'd2: count_recip = 13'd2048;
        6'd3: count_recip = 13'd1365;
        6'd4: count_recip = 13'd1024;
        6'd5: count_recip = 13'd819;
        6'd6: count_recip = 13'd683;
        6'd7: count_recip = 13'd585;
        6'd8: count_recip = 13'd512;
        6'd9: count_recip = 13'd455;
        6'd10: count_recip = 13'd410;
        6'd11: count_recip = 13'd372;
        6'd12: count_recip = 13'd341;
        6'd13: count_recip = 13'd315;
        6'd14: count_recip = 13'd293;
        6'd15: count_recip = 13'd273;
        6'd16: count_recip = 13'd256;
        6'd17: count_recip = 13'd241;
        6'd18: count_recip = 13'd228;
        6'd19: count_recip = 13'd216;
        6'd20: count_recip = 13'd205;
        6'd21: count_recip = 13'd195;
        6'd22: count_recip = 13'd186;
        6'd23: count_recip = 13'd178;
        6'd24: count_recip = 13'd171;
        6'd25: count_recip = 13'd164;
        6'd26: count_recip = 13'd158;
        6'd27: count_recip = 13'd152;
        6'd28: count_recip = 13'd146;
        6'd29: count_recip = 13'd141;
        6'd30: count_recip = 13'd137;
        6'd31: count_recip = 13'd132;
        6'd32: count_recip = 13'd128;
        6'd33: count_recip = 13'd124;
        6'd34: count_recip = 13'd120;
        6'd35: count_recip = 13'd117;
        6'd36: count_recip = 13'd114;
        6'd37: count_recip = 13'd111;
        6'd38: count_recip = 13'd108;
        6'd39: count_recip = 13'd105;
        6'd40: count_recip = 13'd102;
        6'd41: count_recip = 13'd100;
        6'd42: count_recip = 13'd98;
        6'd43: count_recip = 13'd95;
        6'd44: count_recip = 13'd93;
        6'd45: count_recip = 13'd91;
        6'd46: count_recip = 13'd89;
        6'd47: count_recip = 13'd87;
        6'd48: count_recip = 13'd85;
        6'd49: count_recip = 13'd84;
        6'd50: count_recip = 13'd82;
        6'd51: count_recip = 13'd80;
        6'd52: count_recip = 13'd79;
        6'd53: count_recip = 13'd77;
        6'd54: count_recip = 13'd76;
        6'd55: count_recip = 13'd74;
        6'd56: count_recip = 13'd73;
        6'd57: count_recip = 13'd72;
        6'd58: count_recip = 13'd71;
        6'd59: count_recip = 13'd69;
        6'd60: count_recip = 13'd68;
        6'd61: count_recip = 13'd67;
        6'd62: count_recip = 13'd66;
        default: count_recip = 13'd65;
      endcase
    end
  endfunction

  // Multiply by the reciprocal of the count in two halves
  reg [3:0] dmap_mean_valid;
  reg [3:0] dmap_mean_bank;
  reg [SUM_W-1:0] dmap_sum_m1;
  reg [RECIP_W-1:0] dmap_recip_m1;
  reg [LO_W-1:0] dmap_lo_m2;
  reg [HI_W-1:0] dmap_hi_m2;
  reg [LO_W:0] dmap_lo_m3;
  reg [HI_W-1:0] dmap_hi_m3;
  reg [OUT_W-1:0] dmap_mean_m4;

  // The rounded low bits fall away in the final shift
  // verilator lint_off UNUSEDSIGNAL
  wire [FULL_W:0] dmap_full_m3 = {1'b0, dmap_hi_m3, {SPLIT{1'b0}}} +
      {{(FULL_W - LO_W) {1'b0}}, dmap_lo_m3};
  // verilator lint_on UNUSEDSIGNAL
  wire [FULL_W-OUT_SHIFT:0] dmap_scaled_m3 = dmap_full_m3[FULL_W:OUT_SHIFT];
  wire dmap_over_m3 = (dmap_scaled_m3[FULL_W-OUT_SHIFT:OUT_W] != {(FULL_W - OUT_SHIFT - OUT_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_mean_valid <= 4'b0000;
    end else begin
      dmap_mean_valid <= {dmap_mean_valid[2:0], dmap_fin_valid};
    end
  end

  always @(posedge clk) begin
    dmap_mean_bank <= {dmap_mean_bank[2:0], dmap_fin_bank};
    dmap_sum_m1 <= dmap_fin_sum;
    dmap_recip_m1 <= count_recip(dmap_fin_cnt);
    dmap_lo_m2 <= {{RECIP_W{1'b0}}, dmap_sum_m1[SPLIT-1:0]} * {{SPLIT{1'b0}}, dmap_recip_m1};
    dmap_hi_m2 <= {{RECIP_W{1'b0}}, dmap_sum_m1[SUM_W-1:SPLIT]} *
        {{(SUM_W - SPLIT) {1'b0}}, dmap_recip_m1};
    dmap_lo_m3 <= {1'b0, dmap_lo_m2} + (1 << (OUT_SHIFT - 1));
    dmap_hi_m3 <= dmap_hi_m2;
    dmap_mean_m4 <= dmap_over_m3 ? {OUT_W{1'b1}} : dmap_scaled_m3[OUT_W-1:0];
  end

  assign dmap_dist_valid = dmap_mean_valid[3];
  assign dmap_dist_bank  = dmap_mean_bank[3];
  assign dmap_dist       = dmap_mean_m4;

endmodule
