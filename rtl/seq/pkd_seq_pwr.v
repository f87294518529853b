// Window input power range

module pkd_seq_pwr (
    clk,
    rst_n,
    seq_clr,
    geo_k4,
    geo_pwr_lo,
    geo_pwr_hi,
    seq_pw_valid,
    seq_pw_data,
    seq_pw_in
);

  localparam integer SQ_W = 15;
  localparam integer PAIR_W = SQ_W + 1;
  localparam integer WORD_W = SQ_W + 3;
  localparam integer SUM_W = WORD_W + 4;
  localparam integer HIST_N = 16;
  localparam integer RANGE_W = 23;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;
  // A count of 16 words wraps to index 15 as it should
  // verilator lint_off UNUSEDSIGNAL
  input wire [4:0] geo_k4;
  // verilator lint_on UNUSEDSIGNAL
  input wire [RANGE_W-1:0] geo_pwr_lo;
  input wire [RANGE_W-1:0] geo_pwr_hi;
  input wire seq_pw_valid;
  input wire [63:0] seq_pw_data;
  output reg seq_pw_in;

  // Square every part of the word
  reg [2:0] seq_pw_vld;
  reg [SQ_W-1:0] seq_sq_p1[0:7];
  reg [PAIR_W-1:0] seq_pair_p2[0:3];
  reg [WORD_W-1:0] seq_word_p3;
  reg signed [15:0] part;
  // The square of an INT8 part is below 2^15
  // verilator lint_off UNUSEDSIGNAL
  reg signed [15:0] part_sq;
  // verilator lint_on UNUSEDSIGNAL
  reg [SQ_W-1:0] sq_next[0:7];
  integer idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pw_vld <= 3'd0;
    end else if (seq_clr) begin
      seq_pw_vld <= 3'd0;
    end else begin
      seq_pw_vld <= {seq_pw_vld[1:0], seq_pw_valid};
    end
  end

  always @(*) begin
    for (idx = 0; idx < 8; idx = idx + 1) begin
      part = {{8{seq_pw_data[8*idx+7]}}, seq_pw_data[8*idx+:8]};
      part_sq = part * part;
      sq_next[idx] = part_sq[SQ_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (idx = 0; idx < 8; idx = idx + 1) begin
      seq_sq_p1[idx] <= sq_next[idx];
    end
  end

  // Add the squares of each word
  always @(posedge clk) begin
    for (idx = 0; idx < 4; idx = idx + 1) begin
      seq_pair_p2[idx] <= {1'b0, seq_sq_p1[2*idx]} + {1'b0, seq_sq_p1[2*idx+1]};
    end
    seq_word_p3 <= ({2'b00, seq_pair_p2[0]} + {2'b00, seq_pair_p2[1]}) +
        ({2'b00, seq_pair_p2[2]} + {2'b00, seq_pair_p2[3]});
  end

  // Keep the sum of the last K1 / 4 words
  reg [WORD_W-1:0] seq_hist[0:HIST_N-1];
  reg [SUM_W-1:0] seq_sum;
  wire [3:0] seq_old_idx = geo_k4[3:0] - 4'd1;
  wire [WORD_W-1:0] seq_old = seq_hist[seq_old_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sum <= {SUM_W{1'b0}};
      for (idx = 0; idx < HIST_N; idx = idx + 1) begin
        seq_hist[idx] <= {WORD_W{1'b0}};
      end
    end else if (seq_clr) begin
      seq_sum <= {SUM_W{1'b0}};
      for (idx = 0; idx < HIST_N; idx = idx + 1) begin
        seq_hist[idx] <= {WORD_W{1'b0}};
      end
    end else if (seq_pw_vld[2]) begin
      seq_sum <= seq_sum + {4'd0, seq_word_p3} - {4'd0, seq_old};
      seq_hist[0] <= seq_word_p3;
      for (idx = 1; idx < HIST_N; idx = idx + 1) begin
        seq_hist[idx] <= seq_hist[idx-1];
      end
    end
  end

  // Compare with the range scaled by K1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pw_in <= 1'b0;
    end else begin
      seq_pw_in <= ({1'b0, seq_sum} >= geo_pwr_lo) && ({1'b0, seq_sum} <= geo_pwr_hi);
    end
  end

endmodule
