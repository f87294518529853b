// Halfband decimator stage

module pkd_dec_hb (
    clk,
    rst_n,
    dec_hb_in_valid,
    dec_hb_in_i,
    dec_hb_in_q,
    dec_hb_in_tag,
    dec_hb_out_valid,
    dec_hb_out_i,
    dec_hb_out_q,
    dec_hb_out_tag
);

  parameter integer IN_N = 4;

  // Shared tables are included whole, so most of their names go unused here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_dec_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer OUT_N = (IN_N > 1) ? IN_N / 2 : 1;
  localparam integer SMP_W = PKD_SMP_W;
  localparam integer HIST = PKD_DEC_HB_TAPS - 1;
  localparam integer WIN = HIST + IN_N;
  localparam integer PRE_W = SMP_W + 1;
  localparam integer ACC_W = 30;
  localparam integer SHIFT = PKD_DEC_HB_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire dec_hb_in_valid;
  input wire [SMP_W*IN_N-1:0] dec_hb_in_i;
  input wire [SMP_W*IN_N-1:0] dec_hb_in_q;
  input wire [IN_N-1:0] dec_hb_in_tag;
  output wire dec_hb_out_valid;
  output wire [SMP_W*OUT_N-1:0] dec_hb_out_i;
  output wire [SMP_W*OUT_N-1:0] dec_hb_out_q;
  output wire [OUT_N-1:0] dec_hb_out_tag;

  // History of the previous samples, oldest at index 0
  reg [SMP_W*HIST-1:0] dec_hist_i;
  reg [SMP_W*HIST-1:0] dec_hist_q;
  reg [HIST-1:0] dec_hist_tag;
  wire [SMP_W*WIN-1:0] dec_win_i = {dec_hb_in_i, dec_hist_i};
  wire [SMP_W*WIN-1:0] dec_win_q = {dec_hb_in_q, dec_hist_q};
  // With whole groups the first output starts one sample into the history
  // verilator lint_off UNUSEDSIGNAL
  wire [WIN-1:0] dec_win_tag = {dec_hb_in_tag, dec_hist_tag};
  // verilator lint_on UNUSEDSIGNAL

  // Samples before reset are zero and tagged
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_hist_i   <= {SMP_W * HIST{1'b0}};
      dec_hist_q   <= {SMP_W * HIST{1'b0}};
      dec_hist_tag <= {HIST{1'b1}};
    end else if (dec_hb_in_valid) begin
      dec_hist_i   <= dec_win_i[SMP_W*WIN-1-:SMP_W*HIST];
      dec_hist_q   <= dec_win_q[SMP_W*WIN-1-:SMP_W*HIST];
      dec_hist_tag <= dec_win_tag[WIN-1-:HIST];
    end
  end

  // Output phase, one output for every second input
  wire dec_emit;

  generate
    if (IN_N == 1) begin : g_phase
      reg dec_phase;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dec_phase <= 1'b0;
        end else if (dec_hb_in_valid) begin
          dec_phase <= !dec_phase;
        end
      end

      assign dec_emit = dec_hb_in_valid && dec_phase;
    end else begin : g_group
      assign dec_emit = dec_hb_in_valid;
    end
  endgenerate

  // Valid pipeline
  reg dec_valid_s1;
  reg dec_valid_s2;
  reg dec_valid_s3;
  reg dec_valid_s4;
  reg dec_valid_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s1 <= 1'b0;
      dec_valid_s2 <= 1'b0;
      dec_valid_s3 <= 1'b0;
      dec_valid_s4 <= 1'b0;
      dec_valid_s5 <= 1'b0;
    end else begin
      dec_valid_s1 <= dec_emit;
      dec_valid_s2 <= dec_valid_s1;
      dec_valid_s3 <= dec_valid_s2;
      dec_valid_s4 <= dec_valid_s3;
      dec_valid_s5 <= dec_valid_s4;
    end
  end

  assign dec_hb_out_valid = dec_valid_s5;

  // One filter per output, each ending at an odd input position
  genvar go;
  genvar gp;
  generate
    for (go = 0; go < OUT_N; go = go + 1) begin : g_out
      localparam integer NEWEST = (IN_N > 1) ? HIST + 2 * go + 1 : HIST;
      localparam integer OLDEST = NEWEST - HIST;

      // Filter both components
      for (gp = 0; gp < 2; gp = gp + 1) begin : g_part
        // The zero taps and, for whole groups, the oldest sample are not read
        // verilator lint_off UNUSEDSIGNAL
        wire [SMP_W*WIN-1:0] win = (gp == 0) ? dec_win_i : dec_win_q;
        // verilator lint_on UNUSEDSIGNAL
        wire signed [SMP_W-1:0] x_new_0 = win[SMP_W*NEWEST+:SMP_W];
        wire signed [SMP_W-1:0] x_old_0 = win[SMP_W*(NEWEST-14)+:SMP_W];
        wire signed [SMP_W-1:0] x_new_2 = win[SMP_W*(NEWEST-2)+:SMP_W];
        wire signed [SMP_W-1:0] x_old_2 = win[SMP_W*(NEWEST-12)+:SMP_W];
        wire signed [SMP_W-1:0] x_new_4 = win[SMP_W*(NEWEST-4)+:SMP_W];
        wire signed [SMP_W-1:0] x_old_4 = win[SMP_W*(NEWEST-10)+:SMP_W];
        wire signed [SMP_W-1:0] x_new_6 = win[SMP_W*(NEWEST-6)+:SMP_W];
        wire signed [SMP_W-1:0] x_old_6 = win[SMP_W*(NEWEST-8)+:SMP_W];
        wire signed [SMP_W-1:0] x_mid = win[SMP_W*(NEWEST-7)+:SMP_W];

        // Stage 1, symmetric pre-additions
        reg signed [PRE_W-1:0] pair0_s1;
        reg signed [PRE_W-1:0] pair2_s1;
        reg signed [PRE_W-1:0] pair4_s1;
        reg signed [PRE_W-1:0] pair6_s1;
        reg signed [SMP_W-1:0] mid_s1;

        always @(posedge clk) begin
          pair0_s1 <= {x_new_0[SMP_W-1], x_new_0} + {x_old_0[SMP_W-1], x_old_0};
          pair2_s1 <= {x_new_2[SMP_W-1], x_new_2} + {x_old_2[SMP_W-1], x_old_2};
          pair4_s1 <= {x_new_4[SMP_W-1], x_new_4} + {x_old_4[SMP_W-1], x_old_4};
          pair6_s1 <= {x_new_6[SMP_W-1], x_new_6} + {x_old_6[SMP_W-1], x_old_6};
          mid_s1   <= x_mid;
        end

        wire signed [ACC_W-1:0] p0 = {{(ACC_W - PRE_W) {pair0_s1[PRE_W-1]}}, pair0_s1};
        wire signed [ACC_W-1:0] p2 = {{(ACC_W - PRE_W) {pair2_s1[PRE_W-1]}}, pair2_s1};
        wire signed [ACC_W-1:0] p4 = {{(ACC_W - PRE_W) {pair4_s1[PRE_W-1]}}, pair4_s1};
        wire signed [ACC_W-1:0] p6 = {{(ACC_W - PRE_W) {pair6_s1[PRE_W-1]}}, pair6_s1};
        wire signed [ACC_W-1:0] pm = {{(ACC_W - SMP_W) {mid_s1[SMP_W-1]}}, mid_s1};

        // Stage 2, shift-and-add products (10, 69, 277, 1242 in two parts, 2048)
        reg signed  [ACC_W-1:0] t10_s2;
        reg signed  [ACC_W-1:0] t69_s2;
        reg signed  [ACC_W-1:0] t277_s2;
        reg signed  [ACC_W-1:0] t1242_pos_s2;
        reg signed  [ACC_W-1:0] t1242_neg_s2;
        reg signed  [ACC_W-1:0] t2048_s2;

        always @(posedge clk) begin
          t10_s2 <= (p0 <<< 3) + (p0 <<< 1);
          t69_s2 <= (p2 <<< 6) + (p2 <<< 2) + p2;
          t277_s2 <= ((p4 <<< 8) + (p4 <<< 4)) + ((p4 <<< 2) + p4);
          t1242_pos_s2 <= (p6 <<< 10) + (p6 <<< 8) + (p6 <<< 1);
          t1242_neg_s2 <= (p6 <<< 5) + (p6 <<< 3);
          t2048_s2 <= pm <<< 11;
        end

        // Stage 3, first level of the sum
        reg signed [ACC_W-1:0] sum_a_s3;
        reg signed [ACC_W-1:0] sum_b_s3;
        reg signed [ACC_W-1:0] sum_c_s3;

        always @(posedge clk) begin
          sum_a_s3 <= t1242_pos_s2 - t1242_neg_s2;
          sum_b_s3 <= t69_s2 - t10_s2;
          sum_c_s3 <= t2048_s2 - t277_s2;
        end

        // Stage 4, accumulator
        reg signed [ACC_W-1:0] acc_s4;

        always @(posedge clk) begin
          acc_s4 <= sum_a_s3 + sum_b_s3 + sum_c_s3;
        end

        // Stage 5, round half up and saturate
        wire signed [ACC_W-1:0] rounded = (acc_s4 + (1 <<< (SHIFT - 1))) >>> SHIFT;
        reg [SMP_W-1:0] out_s5;

        always @(posedge clk) begin
          if (rounded > 32767) begin
            out_s5 <= 16'h7FFF;
          end else if (rounded < -32768) begin
            out_s5 <= 16'h8000;
          end else begin
            out_s5 <= rounded[SMP_W-1:0];
          end
        end

        if (gp == 0) begin : g_i
          assign dec_hb_out_i[SMP_W*go+:SMP_W] = out_s5;
        end else begin : g_q
          assign dec_hb_out_q[SMP_W*go+:SMP_W] = out_s5;
        end
      end

      // Tag over the whole span of 15 inputs
      reg tag_s1;
      reg tag_s2;
      reg tag_s3;
      reg tag_s4;
      reg tag_s5;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_s1 <= 1'b1;
          tag_s2 <= 1'b1;
          tag_s3 <= 1'b1;
          tag_s4 <= 1'b1;
          tag_s5 <= 1'b1;
        end else begin
          tag_s1 <= |dec_win_tag[NEWEST:OLDEST];
          tag_s2 <= tag_s1;
          tag_s3 <= tag_s2;
          tag_s4 <= tag_s3;
          tag_s5 <= tag_s4;
        end
      end

      assign dec_hb_out_tag[go] = tag_s5;
    end
  endgenerate

endmodule
