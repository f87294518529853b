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
    dmap_dist_sum,
    dmap_dist_cnt
);

  parameter integer LANES = 4;

  localparam integer DIST_W = 19;
  localparam integer BEAT_W = DIST_W + 2;
  localparam integer SUM_W = 24;
  localparam integer CNT_W = 6;

  input wire clk;
  input wire rst_n;
  input wire dmap_valid_s8;
  input wire [LANES-1:0] dmap_keep_s8;
  input wire [DIST_W*LANES-1:0] dmap_dmin_s8;
  input wire dmap_wlast_s8;
  input wire dmap_bank_s8;
  output reg dmap_dist_valid;
  output reg dmap_dist_bank;
  output reg [SUM_W-1:0] dmap_dist_sum;
  output reg [CNT_W-1:0] dmap_dist_cnt;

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

  // Accumulate the window and report it at its last item
  reg [SUM_W-1:0] dmap_win_sum;
  reg [CNT_W-1:0] dmap_win_cnt;
  wire [CNT_W-1:0] dmap_next_cnt = dmap_win_cnt + {{(CNT_W - 3) {1'b0}}, dmap_beat_cnt_s9};
  wire [SUM_W-1:0] dmap_next_sum = dmap_win_sum + {{(SUM_W - BEAT_W) {1'b0}}, dmap_beat_sum_s9};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_win_sum    <= {SUM_W{1'b0}};
      dmap_win_cnt    <= {CNT_W{1'b0}};
      dmap_dist_valid <= 1'b0;
      dmap_dist_bank  <= 1'b0;
      dmap_dist_sum   <= {SUM_W{1'b0}};
      dmap_dist_cnt   <= {CNT_W{1'b0}};
    end else begin
      dmap_dist_valid <= 1'b0;
      if (dmap_valid_s9 && dmap_wlast_s9) begin
        dmap_dist_valid <= 1'b1;
        dmap_dist_bank  <= dmap_bank_s9;
        dmap_dist_sum   <= dmap_next_sum;
        dmap_dist_cnt   <= dmap_next_cnt;
        dmap_win_sum    <= {SUM_W{1'b0}};
        dmap_win_cnt    <= {CNT_W{1'b0}};
      end else if (dmap_valid_s9) begin
        dmap_win_sum <= dmap_next_sum;
        dmap_win_cnt <= dmap_next_cnt;
      end
    end
  end

endmodule
