// Demapper noise variance and LLR scale

module pkd_dmap_nvar (
    clk,
    rst_n,
    dmap_valid_s1,
    dmap_pilot_s1,
    dmap_i_s1,
    dmap_q_s1,
    dmap_bank_s1,
    dmap_amp_s1,
    dmap_log2_s1,
    dmap_llr_scale_p0,
    dmap_llr_scale_p1,
    fsc_nvar,
    fsc_nvar_valid,
    dmap_nvar_clear,
    dmap_nvar_hold,
    dmap_sc_shift,
    dmap_sc_mult,
    dmap_sc_round,
    dmap_nvar0,
    dmap_nvar1,
    dmap_nvar_valid
);

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer DIFF_W = PKD_EQ_W + 1;
  localparam integer ERR_W = 17;
  localparam integer ACC_W = 24;
  localparam integer CNT_W = 8;
  localparam integer PCNT_W = 3;
  localparam integer RECIP_W = 16;
  localparam integer QUOT_W = PKD_DMAP_LLR_SCALE_W + RECIP_W;
  localparam integer MULT_W = 10;
  localparam integer SHIFT_W = 4;
  localparam integer ROUND_W = 5;
  localparam integer COMBOS = 4;

  input wire clk;
  input wire rst_n;
  input wire dmap_valid_s1;
  input wire [LANES-1:0] dmap_pilot_s1;
  input wire [PKD_EQ_W*LANES-1:0] dmap_i_s1;
  input wire [PKD_EQ_W*LANES-1:0] dmap_q_s1;
  input wire dmap_bank_s1;
  input wire [PKD_DMAP_PILOT_AMP_W-1:0] dmap_amp_s1;
  input wire [PKD_DMAP_NVAR_LOG2_W-1:0] dmap_log2_s1;
  input wire [PKD_DMAP_LLR_SCALE_W-1:0] dmap_llr_scale_p0;
  input wire [PKD_DMAP_LLR_SCALE_W-1:0] dmap_llr_scale_p1;
  input wire [PKD_DMAP_NVAR_W-1:0] fsc_nvar;
  input wire fsc_nvar_valid;
  input wire dmap_nvar_clear;
  input wire dmap_nvar_hold;
  output wire [COMBOS*SHIFT_W-1:0] dmap_sc_shift;
  output wire [COMBOS*MULT_W-1:0] dmap_sc_mult;
  output wire [COMBOS*ROUND_W-1:0] dmap_sc_round;
  output wire [PKD_DMAP_NVAR_W-1:0] dmap_nvar0;
  output wire [PKD_DMAP_NVAR_W-1:0] dmap_nvar1;
  output wire [1:0] dmap_nvar_valid;

  genvar l;
  genvar c;

  // Beat controls through the error stages
  reg dmap_valid_s2;
  reg dmap_valid_s3;
  reg dmap_valid_s4;
  reg dmap_valid_s5;
  reg [LANES-1:0] dmap_pilot_s2;
  reg [LANES-1:0] dmap_pilot_s3;
  reg [LANES-1:0] dmap_pilot_s4;
  reg [LANES-1:0] dmap_pilot_s5;
  reg dmap_bank_s2;
  reg dmap_bank_s3;
  reg dmap_bank_s4;
  reg dmap_bank_s5;
  reg [PKD_DMAP_NVAR_LOG2_W-1:0] dmap_log2_s2;
  reg [PKD_DMAP_NVAR_LOG2_W-1:0] dmap_log2_s3;
  reg [PKD_DMAP_NVAR_LOG2_W-1:0] dmap_log2_s4;
  reg [PKD_DMAP_NVAR_LOG2_W-1:0] dmap_log2_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_valid_s2 <= 1'b0;
      dmap_valid_s3 <= 1'b0;
      dmap_valid_s4 <= 1'b0;
      dmap_valid_s5 <= 1'b0;
      dmap_pilot_s2 <= {LANES{1'b0}};
      dmap_pilot_s3 <= {LANES{1'b0}};
      dmap_pilot_s4 <= {LANES{1'b0}};
      dmap_pilot_s5 <= {LANES{1'b0}};
      dmap_bank_s2  <= 1'b0;
      dmap_bank_s3  <= 1'b0;
      dmap_bank_s4  <= 1'b0;
      dmap_bank_s5  <= 1'b0;
      dmap_log2_s2  <= {PKD_DMAP_NVAR_LOG2_W{1'b0}};
      dmap_log2_s3  <= {PKD_DMAP_NVAR_LOG2_W{1'b0}};
      dmap_log2_s4  <= {PKD_DMAP_NVAR_LOG2_W{1'b0}};
      dmap_log2_s5  <= {PKD_DMAP_NVAR_LOG2_W{1'b0}};
    end else begin
      dmap_valid_s2 <= dmap_valid_s1;
      dmap_valid_s3 <= dmap_valid_s2;
      dmap_valid_s4 <= dmap_valid_s3;
      dmap_valid_s5 <= dmap_valid_s4;
      dmap_pilot_s2 <= dmap_valid_s1 ? dmap_pilot_s1 : {LANES{1'b0}};
      dmap_pilot_s3 <= dmap_pilot_s2;
      dmap_pilot_s4 <= dmap_pilot_s3;
      dmap_pilot_s5 <= dmap_pilot_s4;
      dmap_bank_s2  <= dmap_bank_s1;
      dmap_bank_s3  <= dmap_bank_s2;
      dmap_bank_s4  <= dmap_bank_s3;
      dmap_bank_s5  <= dmap_bank_s4;
      dmap_log2_s2  <= dmap_log2_s1;
      dmap_log2_s3  <= dmap_log2_s2;
      dmap_log2_s4  <= dmap_log2_s3;
      dmap_log2_s5  <= dmap_log2_s4;
    end
  end

  // Error of each pilot against the point (PILOT_AMP, 0), summed as an inclusive prefix
  reg signed [DIFF_W-1:0] dmap_di_s2[0:LANES-1];
  reg signed [PKD_EQ_W-1:0] dmap_dq_s2[0:LANES-1];
  reg [ERR_W-1:0] dmap_si_s3[0:LANES-1];
  reg [ERR_W-1:0] dmap_sq_s3[0:LANES-1];
  wire [ERR_W-1:0] dmap_err_s3[0:LANES-1];
  reg [ERR_W+1:0] dmap_pre1_s4[0:LANES-1];
  reg [ERR_W+1:0] dmap_pre2_s5[0:LANES-1];
  reg [PCNT_W-1:0] dmap_pcnt1_s4[0:LANES-1];
  reg [PCNT_W-1:0] dmap_pcnt2_s5[0:LANES-1];

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_err
      wire [PKD_EQ_W-1:0] yi = dmap_i_s1[l*PKD_EQ_W+:PKD_EQ_W];
      wire [PKD_EQ_W-1:0] yq = dmap_q_s1[l*PKD_EQ_W+:PKD_EQ_W];
      // Squares of offsets below 256 fit in 16 bits
      // verilator lint_off UNUSEDSIGNAL
      wire signed [2*DIFF_W-1:0] si = dmap_di_s2[l] * dmap_di_s2[l];
      wire signed [2*PKD_EQ_W-1:0] sq = dmap_dq_s2[l] * dmap_dq_s2[l];
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        dmap_di_s2[l] <= $signed({yi[PKD_EQ_W-1], yi}) - $signed({2'b00, dmap_amp_s1});
        dmap_dq_s2[l] <= yq;
        dmap_si_s3[l] <= {1'b0, si[15:0]};
        dmap_sq_s3[l] <= {1'b0, sq[15:0]};
      end

      assign dmap_err_s3[l] = dmap_pilot_s3[l] ? dmap_si_s3[l] + dmap_sq_s3[l] : {ERR_W{1'b0}};
    end

    // Two prefix levels cover up to four lanes
    for (l = 0; l < LANES; l = l + 1) begin : g_prefix
      always @(posedge clk) begin
        if (l >= 1) begin
          dmap_pre1_s4[l]  <= {2'b00, dmap_err_s3[l]} + {2'b00, dmap_err_s3[(l>=1)?l-1 : 0]};
          dmap_pcnt1_s4[l] <= {2'b00, dmap_pilot_s3[l]} + {2'b00, dmap_pilot_s3[(l>=1)?l-1 : 0]};
        end else begin
          dmap_pre1_s4[l]  <= {2'b00, dmap_err_s3[l]};
          dmap_pcnt1_s4[l] <= {2'b00, dmap_pilot_s3[l]};
        end
        if (l >= 2) begin
          dmap_pre2_s5[l]  <= dmap_pre1_s4[l] + dmap_pre1_s4[(l>=2)?l-2 : 0];
          dmap_pcnt2_s5[l] <= dmap_pcnt1_s4[l] + dmap_pcnt1_s4[(l>=2)?l-2 : 0];
        end else begin
          dmap_pre2_s5[l]  <= dmap_pre1_s4[l];
          dmap_pcnt2_s5[l] <= dmap_pcnt1_s4[l];
        end
      end
    end
  endgenerate

  // Block accumulators, one per bank
  reg [ACC_W-1:0] dmap_acc[0:1];
  reg [CNT_W-1:0] dmap_cnt[0:1];
  reg dmap_blk_done;
  reg dmap_blk_bank;
  reg [PKD_DMAP_NVAR_LOG2_W-1:0] dmap_blk_log2;
  reg [ACC_W-1:0] dmap_blk_sum;
  reg [PKD_DMAP_NVAR_W-1:0] dmap_nvar[0:1];
  reg [1:0] dmap_have;

  wire [PCNT_W-1:0] dmap_np = dmap_pcnt2_s5[LANES-1];
  wire [ACC_W-1:0] dmap_total = {{(ACC_W - ERR_W - 2) {1'b0}}, dmap_pre2_s5[LANES-1]};
  wire [CNT_W-1:0] dmap_block = {{(CNT_W - 1) {1'b0}}, 1'b1} << dmap_log2_s5;
  wire [ACC_W-1:0] dmap_acc_bank = dmap_acc[dmap_bank_s5];
  wire [CNT_W-1:0] dmap_cnt_bank = dmap_cnt[dmap_bank_s5];
  wire [CNT_W-1:0] dmap_cnt_sum = dmap_cnt_bank + {{(CNT_W - PCNT_W) {1'b0}}, dmap_np};
  // The remainder is needed only when the block closes, and then it is at most LANES
  wire [PCNT_W-1:0] dmap_rem_low = dmap_block[PCNT_W-1:0] - dmap_cnt_bank[PCNT_W-1:0];
  wire [PCNT_W-1:0] dmap_rem = (dmap_cnt_bank >= dmap_block) ? {PCNT_W{1'b0}} : dmap_rem_low;
  wire dmap_update = dmap_valid_s5 && !dmap_nvar_hold && (dmap_np != {PCNT_W{1'b0}});
  wire dmap_cross = dmap_update && (dmap_cnt_sum >= dmap_block);

  // Sum of the pilots that complete the block, taken at the lane of pilot number dmap_rem
  reg [ACC_W-1:0] dmap_head;
  integer j;
  always @(*) begin
    dmap_head = {ACC_W{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      if (dmap_pilot_s5[j] && (dmap_pcnt2_s5[j] == dmap_rem)) begin
        dmap_head = {{(ACC_W - ERR_W - 2) {1'b0}}, dmap_pre2_s5[j]};
      end
    end
  end

  wire [ACC_W-1:0] dmap_blk_half = {{(ACC_W - 1) {1'b0}}, 1'b1} << (dmap_blk_log2 - 3'd1);
  wire [ACC_W-1:0] dmap_blk_mean = (dmap_blk_sum + dmap_blk_half) >> dmap_blk_log2;
  wire [PKD_DMAP_NVAR_W-1:0] dmap_blk_sat = (dmap_blk_mean > {{(ACC_W - PKD_DMAP_NVAR_W) {1'b0}},
      {PKD_DMAP_NVAR_W{1'b1}}}) ? {PKD_DMAP_NVAR_W{1'b1}} : dmap_blk_mean[PKD_DMAP_NVAR_W-1:0];

  // Accumulate pilot errors and close blocks
  integer b;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_acc[0]   <= {ACC_W{1'b0}};
      dmap_acc[1]   <= {ACC_W{1'b0}};
      dmap_cnt[0]   <= {CNT_W{1'b0}};
      dmap_cnt[1]   <= {CNT_W{1'b0}};
      dmap_blk_done <= 1'b0;
      dmap_blk_bank <= 1'b0;
      dmap_blk_log2 <= {PKD_DMAP_NVAR_LOG2_W{1'b0}};
      dmap_blk_sum  <= {ACC_W{1'b0}};
    end else if (dmap_nvar_clear) begin
      dmap_acc[0]   <= {ACC_W{1'b0}};
      dmap_acc[1]   <= {ACC_W{1'b0}};
      dmap_cnt[0]   <= {CNT_W{1'b0}};
      dmap_cnt[1]   <= {CNT_W{1'b0}};
      dmap_blk_done <= 1'b0;
    end else begin
      dmap_blk_done <= dmap_cross;
      if (dmap_cross) begin
        dmap_acc[dmap_bank_s5] <= dmap_total - dmap_head;
        dmap_cnt[dmap_bank_s5] <= {{(CNT_W - PCNT_W) {1'b0}}, dmap_np - dmap_rem};
        dmap_blk_bank <= dmap_bank_s5;
        dmap_blk_log2 <= dmap_log2_s5;
        dmap_blk_sum <= dmap_acc_bank + dmap_head;
      end else if (dmap_update) begin
        dmap_acc[dmap_bank_s5] <= dmap_acc_bank + dmap_total;
        dmap_cnt[dmap_bank_s5] <= dmap_cnt_sum;
      end
    end
  end

  // Update the estimates from closed blocks, or seed them from the carrier unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_nvar[0] <= PKD_DMAP_NVAR_RESET;
      dmap_nvar[1] <= PKD_DMAP_NVAR_RESET;
      dmap_have    <= 2'b00;
    end else if (dmap_nvar_clear) begin
      dmap_have <= 2'b00;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (dmap_blk_done && (dmap_blk_bank == b[0])) begin
          dmap_nvar[b] <= dmap_blk_sat;
          dmap_have[b] <= 1'b1;
        end else if (!dmap_have[b] && fsc_nvar_valid) begin
          dmap_nvar[b] <= fsc_nvar;
        end
      end
    end
  end

  // Normalize each estimate and look up its reciprocal
  wire [RECIP_W-1:0] dmap_recip_d1[0:1];
  wire [3:0] dmap_exp_d1[0:1];
  genvar r;

  generate
    for (r = 0; r < 2; r = r + 1) begin : g_recip
      pkd_recip #(
          .IN_W    (PKD_DMAP_NVAR_W),
          .NORM_REG(0)
      ) u_recip (
          .clk      (clk),
          .recip_in (dmap_nvar[r]),
          .recip_out(dmap_recip_d1[r]),
          .recip_exp(dmap_exp_d1[r])
      );
    end
  endgenerate

  // Scale each reciprocal by the LLR scale of each page, c = 2*page + bank
  reg [QUOT_W-1:0] dmap_quot_d2[0:COMBOS-1];
  reg [3:0] dmap_exp_d2[0:COMBOS-1];
  reg [SHIFT_W-1:0] dmap_shift_d3[0:COMBOS-1];
  reg [MULT_W-1:0] dmap_mult_d3[0:COMBOS-1];
  reg [ROUND_W-1:0] dmap_round_d3[0:COMBOS-1];

  generate
    for (c = 0; c < COMBOS; c = c + 1) begin : g_combo
      wire [PKD_DMAP_LLR_SCALE_W-1:0] scale = (c >= 2) ? dmap_llr_scale_p1 : dmap_llr_scale_p0;
      reg [4:0] lead;
      integer t;

      // Find the leading one of the scaled reciprocal, at bit 15 to 23
      always @(*) begin
        lead = 5'd15;
        for (t = 16; t < QUOT_W; t = t + 1) begin
          if (dmap_quot_d2[c][t]) begin
            lead = t[4:0];
          end
        end
      end

      // The shift leaves the ten bits below and at the leading one
      // verilator lint_off UNUSEDSIGNAL
      wire [QUOT_W-1:0] normalized = dmap_quot_d2[c] >> (lead - 5'd9);
      // verilator lint_on UNUSEDSIGNAL
      wire [5:0] exponent = 6'd31 + {2'b00, dmap_exp_d2[c]} - {1'b0, lead};
      wire zero = (dmap_quot_d2[c][QUOT_W-1:15] == {(QUOT_W - 15) {1'b0}});

      always @(posedge clk) begin
        dmap_quot_d2[c] <= {{RECIP_W{1'b0}}, scale} * {{PKD_DMAP_LLR_SCALE_W{1'b0}}, dmap_recip_d1[c%2]};
        dmap_exp_d2[c] <= dmap_exp_d1[c%2];
        dmap_mult_d3[c] <= zero ? {MULT_W{1'b0}} : normalized[MULT_W-1:0];
        dmap_shift_d3[c] <= (exponent > 6'd16) ? exponent[SHIFT_W-1:0] : {SHIFT_W{1'b0}};
        dmap_round_d3[c] <= (exponent > 6'd16) ? 5'd16 : exponent[ROUND_W-1:0];
      end

      assign dmap_sc_shift[c*SHIFT_W+:SHIFT_W] = dmap_shift_d3[c];
      assign dmap_sc_mult[c*MULT_W+:MULT_W] = dmap_mult_d3[c];
      assign dmap_sc_round[c*ROUND_W+:ROUND_W] = dmap_round_d3[c];
    end
  endgenerate

  assign dmap_nvar0 = dmap_nvar[0];
  assign dmap_nvar1 = dmap_nvar[1];
  assign dmap_nvar_valid = dmap_have;

endmodule
