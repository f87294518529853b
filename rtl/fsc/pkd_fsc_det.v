// Correlation peak test

module pkd_fsc_det (
    clk,
    rst_n,
    fsc_det_valid_n0,
    fsc_det_ci_n0,
    fsc_det_cq_n0,
    fsc_det_e_n0,
    fsc_det_tag_n0,
    fsc_det_frac,
    fsc_det_res_valid,
    fsc_det_res_accept,
    fsc_det_res_tag,
    fsc_det_res_i,
    fsc_det_res_q,
    fsc_det_pick_valid,
    fsc_det_pick_i,
    fsc_det_pick_q,
    fsc_det_pick_tag
);

  parameter integer SYM = 2;
  parameter integer TAG_W = 35;
  parameter integer ANG_TAG_W = 16;
  parameter integer SUM_W = 19;

  input wire clk;
  input wire rst_n;
  input wire [SYM-1:0] fsc_det_valid_n0;
  input wire [SYM*SUM_W-1:0] fsc_det_ci_n0;
  input wire [SYM*SUM_W-1:0] fsc_det_cq_n0;
  input wire [SYM*SUM_W-1:0] fsc_det_e_n0;
  input wire [SYM*TAG_W-1:0] fsc_det_tag_n0;
  input wire [15:0] fsc_det_frac;
  output wire [SYM-1:0] fsc_det_res_valid;
  output wire [SYM-1:0] fsc_det_res_accept;
  output wire [SYM*TAG_W-1:0] fsc_det_res_tag;
  output wire [SYM*16-1:0] fsc_det_res_i;
  output wire [SYM*16-1:0] fsc_det_res_q;
  output wire fsc_det_pick_valid;
  output wire [15:0] fsc_det_pick_i;
  output wire [15:0] fsc_det_pick_q;
  output wire [ANG_TAG_W-1:0] fsc_det_pick_tag;

  integer j;
  integer k;

  // Normalize the energy to [2^14, 2^15) and shift the sum alike
  reg [4:0] fsc_det_msb;
  reg [SYM*5-1:0] fsc_det_msb_n1;
  reg [SYM*SUM_W-1:0] fsc_det_ci_n1;
  reg [SYM*SUM_W-1:0] fsc_det_cq_n1;
  reg [SYM*SUM_W-1:0] fsc_det_e_n1;
  reg [SYM-1:0] fsc_det_valid_n1;
  reg [SYM-1:0] fsc_det_zero_n1;
  reg [SYM*TAG_W-1:0] fsc_det_tag_n1;

  reg [SYM*5-1:0] fsc_det_msb_c;

  always @(*) begin
    fsc_det_msb_c = {SYM * 5{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_det_msb = 5'd0;
      for (j = 0; j < SUM_W - 1; j = j + 1) begin
        if (fsc_det_e_n0[SUM_W*k+j]) begin
          fsc_det_msb = j[4:0];
        end
      end
      fsc_det_msb_c[5*k+:5] = fsc_det_msb;
    end
  end

  always @(posedge clk) begin
    fsc_det_msb_n1 <= fsc_det_msb_c;
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_det_zero_n1[k] <= (fsc_det_e_n0[SUM_W*k+:SUM_W] == {SUM_W{1'b0}});
    end
    fsc_det_ci_n1  <= fsc_det_ci_n0;
    fsc_det_cq_n1  <= fsc_det_cq_n0;
    fsc_det_e_n1   <= fsc_det_e_n0;
    fsc_det_tag_n1 <= fsc_det_tag_n0;
  end

  function [15:0] sat16;
    input signed [SUM_W+13:0] v;
    begin
      if (v > 33'sd32767) begin
        sat16 = 16'h7FFF;
      end else if (v < -33'sd32767) begin
        sat16 = 16'h8001;
      end else begin
        sat16 = v[15:0];
      end
    end
  endfunction

  reg signed [SUM_W+13:0] fsc_det_wide_i;
  reg signed [SUM_W+13:0] fsc_det_wide_q;
  reg [SUM_W+13:0] fsc_det_wide_e;
  reg [SYM*16-1:0] fsc_det_cni_n2;
  reg [SYM*16-1:0] fsc_det_cnq_n2;
  reg [SYM*15-1:0] fsc_det_en_n2;
  reg [SYM-1:0] fsc_det_valid_n2;
  reg [SYM-1:0] fsc_det_zero_n2;
  reg [SYM*TAG_W-1:0] fsc_det_tag_n2;

  reg [SYM*16-1:0] fsc_det_cni_c;
  reg [SYM*16-1:0] fsc_det_cnq_c;
  reg [SYM*15-1:0] fsc_det_en_c;

  always @(*) begin
    fsc_det_cni_c = {SYM * 16{1'b0}};
    fsc_det_cnq_c = {SYM * 16{1'b0}};
    fsc_det_en_c  = {SYM * 15{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_det_wide_i = {fsc_det_ci_n1[SUM_W*k+:SUM_W], 14'd0};
      fsc_det_wide_q = {fsc_det_cq_n1[SUM_W*k+:SUM_W], 14'd0};
      fsc_det_wide_e = {fsc_det_e_n1[SUM_W*k+:SUM_W], 14'd0};
      fsc_det_wide_i = fsc_det_wide_i >>> fsc_det_msb_n1[5*k+:5];
      fsc_det_wide_q = fsc_det_wide_q >>> fsc_det_msb_n1[5*k+:5];
      fsc_det_wide_e = fsc_det_wide_e >> fsc_det_msb_n1[5*k+:5];
      fsc_det_cni_c[16*k+:16] = sat16(fsc_det_wide_i);
      fsc_det_cnq_c[16*k+:16] = sat16(fsc_det_wide_q);
      fsc_det_en_c[15*k+:15] = fsc_det_wide_e[14:0];
    end
  end

  always @(posedge clk) begin
    fsc_det_cni_n2  <= fsc_det_cni_c;
    fsc_det_cnq_n2  <= fsc_det_cnq_c;
    fsc_det_en_n2   <= fsc_det_en_c;
    fsc_det_zero_n2 <= fsc_det_zero_n1;
    fsc_det_tag_n2  <= fsc_det_tag_n1;
  end

  // Square the sum and the energy
  reg [SYM*31-1:0] fsc_det_pi_m1;
  reg [SYM*31-1:0] fsc_det_pq_m1;
  reg [SYM*30-1:0] fsc_det_q_m1;
  reg [SYM*16-1:0] fsc_det_cni_m1;
  reg [SYM*16-1:0] fsc_det_cnq_m1;
  reg [SYM-1:0] fsc_det_valid_m1;
  reg [SYM-1:0] fsc_det_zero_m1;
  reg [SYM*TAG_W-1:0] fsc_det_tag_m1;
  // A square is never negative, so its sign bit is dropped
  // verilator lint_off UNUSEDSIGNAL
  reg signed [31:0] fsc_det_sq_i;
  reg signed [31:0] fsc_det_sq_q;
  // verilator lint_on UNUSEDSIGNAL
  reg [29:0] fsc_det_sq_e;

  reg [SYM*31-1:0] fsc_det_pi_c;
  reg [SYM*31-1:0] fsc_det_pq_c;
  reg [SYM*30-1:0] fsc_det_q_c;

  always @(*) begin
    fsc_det_pi_c = {SYM * 31{1'b0}};
    fsc_det_pq_c = {SYM * 31{1'b0}};
    fsc_det_q_c  = {SYM * 30{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_det_sq_i = $signed(fsc_det_cni_n2[16*k+:16]) * $signed(fsc_det_cni_n2[16*k+:16]);
      fsc_det_sq_q = $signed(fsc_det_cnq_n2[16*k+:16]) * $signed(fsc_det_cnq_n2[16*k+:16]);
      fsc_det_sq_e = fsc_det_en_n2[15*k+:15] * fsc_det_en_n2[15*k+:15];
      fsc_det_pi_c[31*k+:31] = fsc_det_sq_i[30:0];
      fsc_det_pq_c[31*k+:31] = fsc_det_sq_q[30:0];
      fsc_det_q_c[30*k+:30] = fsc_det_sq_e;
    end
  end

  always @(posedge clk) begin
    fsc_det_pi_m1   <= fsc_det_pi_c;
    fsc_det_pq_m1   <= fsc_det_pq_c;
    fsc_det_q_m1    <= fsc_det_q_c;
    fsc_det_cni_m1  <= fsc_det_cni_n2;
    fsc_det_cnq_m1  <= fsc_det_cnq_n2;
    fsc_det_zero_m1 <= fsc_det_zero_n2;
    fsc_det_tag_m1  <= fsc_det_tag_n2;
  end

  // Scale the squared energy by the fraction
  reg [SYM*32-1:0] fsc_det_p_m2;
  reg [SYM*16-1:0] fsc_det_qh_m2;
  reg [SYM*16-1:0] fsc_det_cni_m2;
  reg [SYM*16-1:0] fsc_det_cnq_m2;
  reg [SYM-1:0] fsc_det_valid_m2;
  reg [SYM-1:0] fsc_det_zero_m2;
  reg [SYM*TAG_W-1:0] fsc_det_tag_m2;
  reg [15:0] fsc_det_frac_r;

  always @(posedge clk) begin
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_det_p_m2[32*k+:32]  <= {1'b0, fsc_det_pi_m1[31*k+:31]} + {1'b0, fsc_det_pq_m1[31*k+:31]};
      fsc_det_qh_m2[16*k+:16] <= fsc_det_q_m1[30*k+14+:16];
    end
    fsc_det_cni_m2  <= fsc_det_cni_m1;
    fsc_det_cnq_m2  <= fsc_det_cnq_m1;
    fsc_det_zero_m2 <= fsc_det_zero_m1;
    fsc_det_tag_m2  <= fsc_det_tag_m1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_det_frac_r <= 16'd0;
    end else begin
      fsc_det_frac_r <= fsc_det_frac;
    end
  end

  reg [SYM*34-1:0] fsc_det_lhs_m3;
  reg [SYM*32-1:0] fsc_det_rhs_m3;
  reg [SYM*16-1:0] fsc_det_cni_m3;
  reg [SYM*16-1:0] fsc_det_cnq_m3;
  reg [SYM-1:0] fsc_det_valid_m3;
  reg [SYM-1:0] fsc_det_zero_m3;
  reg [SYM*TAG_W-1:0] fsc_det_tag_m3;

  always @(posedge clk) begin
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_det_lhs_m3[34*k+:34] <= {fsc_det_p_m2[32*k+:32], 2'b00};
      fsc_det_rhs_m3[32*k+:32] <= fsc_det_qh_m2[16*k+:16] * fsc_det_frac_r;
    end
    fsc_det_cni_m3  <= fsc_det_cni_m2;
    fsc_det_cnq_m3  <= fsc_det_cnq_m2;
    fsc_det_zero_m3 <= fsc_det_zero_m2;
    fsc_det_tag_m3  <= fsc_det_tag_m2;
  end

  // Compare and register the results
  reg [SYM-1:0] fsc_det_valid_m4;
  reg [SYM-1:0] fsc_det_accept_m4;
  reg [SYM*TAG_W-1:0] fsc_det_tag_m4;
  reg [SYM*16-1:0] fsc_det_cni_m4;
  reg [SYM*16-1:0] fsc_det_cnq_m4;
  reg [15:0] fsc_det_pick_x;
  reg [15:0] fsc_det_pick_y;
  reg [ANG_TAG_W-1:0] fsc_det_pick_t;
  reg fsc_det_pick;

  reg [SYM-1:0] fsc_det_accept_c;

  always @(*) begin
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_det_accept_c[k] = fsc_det_valid_m3[k] && !fsc_det_zero_m3[k]
            && (fsc_det_lhs_m3[34*k+:34] > {2'b00, fsc_det_rhs_m3[32*k+:32]});
    end
  end

  always @(posedge clk) begin
    fsc_det_tag_m4 <= fsc_det_tag_m3;
    fsc_det_cni_m4 <= fsc_det_cni_m3;
    fsc_det_cnq_m4 <= fsc_det_cnq_m3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_det_valid_n1  <= {SYM{1'b0}};
      fsc_det_valid_n2  <= {SYM{1'b0}};
      fsc_det_valid_m1  <= {SYM{1'b0}};
      fsc_det_valid_m2  <= {SYM{1'b0}};
      fsc_det_valid_m3  <= {SYM{1'b0}};
      fsc_det_valid_m4  <= {SYM{1'b0}};
      fsc_det_accept_m4 <= {SYM{1'b0}};
    end else begin
      fsc_det_valid_n1  <= fsc_det_valid_n0;
      fsc_det_valid_n2  <= fsc_det_valid_n1;
      fsc_det_valid_m1  <= fsc_det_valid_n2;
      fsc_det_valid_m2  <= fsc_det_valid_m1;
      fsc_det_valid_m3  <= fsc_det_valid_m2;
      fsc_det_valid_m4  <= fsc_det_valid_m3;
      fsc_det_accept_m4 <= fsc_det_accept_c;
    end
  end

  // Pick the first accepted window of a clock for the angle CORDIC
  always @(*) begin
    fsc_det_pick   = 1'b0;
    fsc_det_pick_x = 16'd0;
    fsc_det_pick_y = 16'd0;
    fsc_det_pick_t = {ANG_TAG_W{1'b0}};
    for (k = SYM - 1; k >= 0; k = k - 1) begin
      if (fsc_det_valid_m3[k] && !fsc_det_zero_m3[k]
          && (fsc_det_lhs_m3[34*k+:34] > {2'b00, fsc_det_rhs_m3[32*k+:32]})) begin
        fsc_det_pick   = 1'b1;
        fsc_det_pick_x = fsc_det_cni_m3[16*k+:16];
        fsc_det_pick_y = fsc_det_cnq_m3[16*k+:16];
        fsc_det_pick_t = fsc_det_tag_m3[TAG_W*k+:ANG_TAG_W];
      end
    end
  end

  assign fsc_det_pick_valid = fsc_det_pick;
  assign fsc_det_pick_i = fsc_det_pick_x;
  assign fsc_det_pick_q = fsc_det_pick_y;
  assign fsc_det_pick_tag = fsc_det_pick_t;
  assign fsc_det_res_valid = fsc_det_valid_m4;
  assign fsc_det_res_accept = fsc_det_accept_m4;
  assign fsc_det_res_tag = fsc_det_tag_m4;
  assign fsc_det_res_i = fsc_det_cni_m4;
  assign fsc_det_res_q = fsc_det_cnq_m4;

endmodule
