// Differential unique-word correlator

module pkd_fsc_corr (
    clk,
    rst_n,
    fsc_corr_cnt,
    fsc_corr_i,
    fsc_corr_q,
    fsc_corr_erase,
    fsc_corr_tag,
    fsc_corr_shift,
    fsc_corr_uw_pat,
    fsc_corr_uw_len,
    fsc_corr_frac,
    fsc_corr_res_valid,
    fsc_corr_res_accept,
    fsc_corr_res_tag,
    fsc_corr_ang_valid,
    fsc_corr_ang,
    fsc_corr_ang_tag
);

  parameter integer SYM = 2;
  parameter integer TAG_W = 35;
  parameter integer ANG_TAG_W = 16;

  localparam integer CNT_W = $clog2(SYM + 1);
  localparam integer HIST = 128;
  localparam integer D_W = 12;
  localparam integer E_W = 12;
  localparam integer SUM_W = 19;
  localparam integer TREE_LAT = 4;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_corr_cnt;
  input wire [SYM*16-1:0] fsc_corr_i;
  input wire [SYM*16-1:0] fsc_corr_q;
  input wire [SYM-1:0] fsc_corr_erase;
  input wire [SYM*TAG_W-1:0] fsc_corr_tag;
  input wire [3:0] fsc_corr_shift;
  input wire [127:0] fsc_corr_uw_pat;
  input wire [7:0] fsc_corr_uw_len;
  input wire [15:0] fsc_corr_frac;
  output wire [SYM-1:0] fsc_corr_res_valid;
  output wire [SYM-1:0] fsc_corr_res_accept;
  output wire [SYM*TAG_W-1:0] fsc_corr_res_tag;
  output wire fsc_corr_ang_valid;
  output wire [15:0] fsc_corr_ang;
  output wire [ANG_TAG_W-1:0] fsc_corr_ang_tag;

  integer j;
  integer k;
  genvar w;

  // Build the tap coefficients from the pattern
  reg [127:0] fsc_corr_rev;
  reg [  7:0] fsc_corr_len_c;
  reg [127:0] fsc_corr_neg_r;
  reg [127:0] fsc_corr_den_r;
  reg [127:0] fsc_corr_een_r;
  reg [128:0] fsc_corr_revs;

  always @(*) begin
    for (j = 0; j < 128; j = j + 1) begin
      fsc_corr_rev[j] = fsc_corr_uw_pat[127-j];
    end
    if (fsc_corr_uw_len > 8'd128) begin
      fsc_corr_len_c = 8'd128;
    end else if (fsc_corr_uw_len < 8'd2) begin
      fsc_corr_len_c = 8'd2;
    end else begin
      fsc_corr_len_c = fsc_corr_uw_len;
    end
    fsc_corr_revs = {1'b0, fsc_corr_rev} >> (8'd128 - fsc_corr_len_c);
  end

  always @(posedge clk) begin
    for (j = 0; j < 128; j = j + 1) begin
      fsc_corr_neg_r[j] <= fsc_corr_revs[j] ^ fsc_corr_revs[j+1];
      fsc_corr_den_r[j] <= (j + 2 <= fsc_corr_len_c);
      fsc_corr_een_r[j] <= (j + 1 <= fsc_corr_len_c);
    end
  end

  // Quantize the symbols to 8 bits
  function [7:0] quant8;
    input [15:0] v;
    input [3:0] sh;
    reg signed [17:0] wide;
    reg signed [17:0] shifted;
    begin
      wide = {{2{v[15]}}, v};
      if (sh != 4'd0) begin
        wide = wide + (18'sd1 <<< (sh - 4'd1));
      end
      shifted = wide >>> sh;
      if (shifted > 18'sd127) begin
        quant8 = 8'd127;
      end else if (shifted < -18'sd127) begin
        quant8 = 8'h81;
      end else begin
        quant8 = shifted[7:0];
      end
    end
  endfunction

  reg [CNT_W-1:0] fsc_corr_cnt_s0;
  reg [SYM*8-1:0] fsc_corr_i_s0;
  reg [SYM*8-1:0] fsc_corr_q_s0;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_s0;

  always @(posedge clk) begin
    for (j = 0; j < SYM; j = j + 1) begin
      fsc_corr_i_s0[8*j+:8] <= fsc_corr_erase[j] ? 8'd0 : quant8(
          fsc_corr_i[16*j+:16], fsc_corr_shift
      );
      fsc_corr_q_s0[8*j+:8] <= fsc_corr_erase[j] ? 8'd0 : quant8(
          fsc_corr_q[16*j+:16], fsc_corr_shift
      );
    end
    fsc_corr_tag_s0 <= fsc_corr_tag;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_cnt_s0 <= {CNT_W{1'b0}};
    end else begin
      fsc_corr_cnt_s0 <= fsc_corr_cnt;
    end
  end

  // Form differential products and energies
  reg signed [7:0] fsc_corr_prev_i;
  reg signed [7:0] fsc_corr_prev_q;
  reg [CNT_W-1:0] fsc_corr_cnt_s1;
  reg [SYM*D_W-1:0] fsc_corr_di_s1;
  reg [SYM*D_W-1:0] fsc_corr_dq_s1;
  reg [SYM*E_W-1:0] fsc_corr_e_s1;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_s1;
  reg [SYM*D_W-1:0] fsc_corr_di_c;
  reg [SYM*D_W-1:0] fsc_corr_dq_c;
  reg [SYM*E_W-1:0] fsc_corr_e_c;
  reg signed [7:0] fsc_corr_ai;
  reg signed [7:0] fsc_corr_aq;
  reg signed [7:0] fsc_corr_bi;
  reg signed [7:0] fsc_corr_bq;
  // Products stay inside 16 bits because the quantizer stops at -127, and only the bits
  // above the dropped four are kept
  // verilator lint_off UNUSEDSIGNAL
  reg signed [16:0] fsc_corr_dre;
  reg signed [16:0] fsc_corr_dim;
  reg [16:0] fsc_corr_pow;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    fsc_corr_di_c = {SYM * D_W{1'b0}};
    fsc_corr_dq_c = {SYM * D_W{1'b0}};
    fsc_corr_e_c  = {SYM * E_W{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_ai = fsc_corr_i_s0[8*k+:8];
      fsc_corr_aq = fsc_corr_q_s0[8*k+:8];
      if (k == 0) begin
        fsc_corr_bi = fsc_corr_prev_i;
        fsc_corr_bq = fsc_corr_prev_q;
      end else begin
        fsc_corr_bi = fsc_corr_i_s0[8*(k-1)+:8];
        fsc_corr_bq = fsc_corr_q_s0[8*(k-1)+:8];
      end
      fsc_corr_dre = fsc_corr_ai * fsc_corr_bi + fsc_corr_aq * fsc_corr_bq;
      fsc_corr_dim = fsc_corr_aq * fsc_corr_bi - fsc_corr_ai * fsc_corr_bq;
      fsc_corr_pow = fsc_corr_ai * fsc_corr_ai + fsc_corr_aq * fsc_corr_aq;
      fsc_corr_di_c[D_W*k+:D_W] = fsc_corr_dre[15:4];
      fsc_corr_dq_c[D_W*k+:D_W] = fsc_corr_dim[15:4];
      fsc_corr_e_c[E_W*k+:E_W] = {1'b0, fsc_corr_pow[14:4]};
    end
  end

  wire [CNT_W-1:0] fsc_corr_last_k = fsc_corr_cnt_s0 - 1'b1;

  always @(posedge clk) begin
    fsc_corr_di_s1  <= fsc_corr_di_c;
    fsc_corr_dq_s1  <= fsc_corr_dq_c;
    fsc_corr_e_s1   <= fsc_corr_e_c;
    fsc_corr_tag_s1 <= fsc_corr_tag_s0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_cnt_s1 <= {CNT_W{1'b0}};
      fsc_corr_prev_i <= 8'sd0;
      fsc_corr_prev_q <= 8'sd0;
    end else begin
      fsc_corr_cnt_s1 <= fsc_corr_cnt_s0;
      if (fsc_corr_cnt_s0 != {CNT_W{1'b0}}) begin
        fsc_corr_prev_i <= fsc_corr_i_s0[8*fsc_corr_last_k+:8];
        fsc_corr_prev_q <= fsc_corr_q_s0[8*fsc_corr_last_k+:8];
      end
    end
  end

  // Shift the histories, newest at index 0
  localparam integer EH = HIST + SYM - 1;
  reg [HIST*D_W-1:0] fsc_corr_dh_i;
  reg [HIST*D_W-1:0] fsc_corr_dh_q;
  reg [EH*E_W-1:0] fsc_corr_eh;
  reg [CNT_W-1:0] fsc_corr_cnt_s2;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_s2;

  wire [HIST*D_W-1:0] fsc_corr_dh_i_two;
  wire [HIST*D_W-1:0] fsc_corr_dh_q_two;
  wire [EH*E_W-1:0] fsc_corr_eh_two;

  generate
    if (SYM > 1) begin : g_two
      assign fsc_corr_dh_i_two = {
        fsc_corr_dh_i[(HIST-2)*D_W-1:0], fsc_corr_di_s1[D_W-1:0], fsc_corr_di_s1[2*D_W-1:D_W]
      };
      assign fsc_corr_dh_q_two = {
        fsc_corr_dh_q[(HIST-2)*D_W-1:0], fsc_corr_dq_s1[D_W-1:0], fsc_corr_dq_s1[2*D_W-1:D_W]
      };
      assign fsc_corr_eh_two = {
        fsc_corr_eh[(EH-2)*E_W-1:0], fsc_corr_e_s1[E_W-1:0], fsc_corr_e_s1[2*E_W-1:E_W]
      };
    end else begin : g_one
      assign fsc_corr_dh_i_two = fsc_corr_dh_i;
      assign fsc_corr_dh_q_two = fsc_corr_dh_q;
      assign fsc_corr_eh_two   = fsc_corr_eh;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_dh_i <= {HIST * D_W{1'b0}};
      fsc_corr_dh_q <= {HIST * D_W{1'b0}};
      fsc_corr_eh <= {EH * E_W{1'b0}};
      fsc_corr_cnt_s2 <= {CNT_W{1'b0}};
    end else begin
      fsc_corr_cnt_s2 <= fsc_corr_cnt_s1;
      if (fsc_corr_cnt_s1 == 1) begin
        fsc_corr_dh_i <= {fsc_corr_dh_i[(HIST-1)*D_W-1:0], fsc_corr_di_s1[D_W-1:0]};
        fsc_corr_dh_q <= {fsc_corr_dh_q[(HIST-1)*D_W-1:0], fsc_corr_dq_s1[D_W-1:0]};
        fsc_corr_eh   <= {fsc_corr_eh[(EH-1)*E_W-1:0], fsc_corr_e_s1[E_W-1:0]};
      end else if (fsc_corr_cnt_s1 != 0) begin
        fsc_corr_dh_i <= fsc_corr_dh_i_two;
        fsc_corr_dh_q <= fsc_corr_dh_q_two;
        fsc_corr_eh   <= fsc_corr_eh_two;
      end
    end
  end

  always @(posedge clk) begin
    fsc_corr_tag_s2 <= fsc_corr_tag_s1;
  end

  // Delay the window tags by the tree latency
  reg [SYM*TAG_W-1:0] fsc_corr_tag_pipe[0:TREE_LAT-1];
  reg [CNT_W-1:0] fsc_corr_cnt_pipe[0:TREE_LAT-1];

  always @(posedge clk) begin
    fsc_corr_tag_pipe[0] <= fsc_corr_tag_s2;
    for (j = 1; j < TREE_LAT; j = j + 1) begin
      fsc_corr_tag_pipe[j] <= fsc_corr_tag_pipe[j-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < TREE_LAT; j = j + 1) begin
        fsc_corr_cnt_pipe[j] <= {CNT_W{1'b0}};
      end
    end else begin
      fsc_corr_cnt_pipe[0] <= fsc_corr_cnt_s2;
      for (j = 1; j < TREE_LAT; j = j + 1) begin
        fsc_corr_cnt_pipe[j] <= fsc_corr_cnt_pipe[j-1];
      end
    end
  end

  // Negate taps by inverting them and adding the count of negated taps after the tree
  reg [7:0] fsc_corr_nneg_c;
  reg [SUM_W-1:0] fsc_corr_nneg_r;

  always @(*) begin
    fsc_corr_nneg_c = 8'd0;
    for (j = 0; j < 128; j = j + 1) begin
      fsc_corr_nneg_c = fsc_corr_nneg_c + {7'd0, fsc_corr_neg_r[j] && fsc_corr_den_r[j]};
    end
  end

  always @(posedge clk) begin
    fsc_corr_nneg_r <= {{(SUM_W - 8) {1'b0}}, fsc_corr_nneg_c};
  end

  // Window w ends w symbols before the newest
  wire [SYM*SUM_W-1:0] fsc_corr_sum_i;
  wire [SYM*SUM_W-1:0] fsc_corr_sum_q;
  wire [SYM*SUM_W-1:0] fsc_corr_sum_e;

  generate
    for (w = 0; w < SYM; w = w + 1) begin : g_win
      reg [128*D_W-1:0] term_i;
      reg [128*D_W-1:0] term_q;
      reg [128*E_W-1:0] term_e;
      integer t;
      always @(*) begin
        for (t = 0; t < 128; t = t + 1) begin
          if (t + w < HIST && fsc_corr_den_r[t]) begin
            term_i[D_W*t+:D_W] = fsc_corr_dh_i[D_W*(t+w)+:D_W] ^ {D_W{fsc_corr_neg_r[t]}};
            term_q[D_W*t+:D_W] = fsc_corr_dh_q[D_W*(t+w)+:D_W] ^ {D_W{fsc_corr_neg_r[t]}};
          end else begin
            term_i[D_W*t+:D_W] = {D_W{1'b0}};
            term_q[D_W*t+:D_W] = {D_W{1'b0}};
          end
          term_e[E_W*t+:E_W] = fsc_corr_een_r[t] ? fsc_corr_eh[E_W*(t+w)+:E_W] : {E_W{1'b0}};
        end
      end
      pkd_fsc_tree #(
          .N(128),
          .W_IN(D_W),
          .W_OUT(SUM_W)
      ) u_tree_i (
          .clk(clk),
          .fsc_tree_in(term_i),
          .fsc_tree_sum(fsc_corr_sum_i[SUM_W*w+:SUM_W])
      );
      pkd_fsc_tree #(
          .N(128),
          .W_IN(D_W),
          .W_OUT(SUM_W)
      ) u_tree_q (
          .clk(clk),
          .fsc_tree_in(term_q),
          .fsc_tree_sum(fsc_corr_sum_q[SUM_W*w+:SUM_W])
      );
      pkd_fsc_tree #(
          .N(128),
          .W_IN(E_W),
          .W_OUT(SUM_W)
      ) u_tree_e (
          .clk(clk),
          .fsc_tree_in(term_e),
          .fsc_tree_sum(fsc_corr_sum_e[SUM_W*w+:SUM_W])
      );
    end
  endgenerate

  // Order the windows oldest first and mark the valid ones
  wire [CNT_W-1:0] fsc_corr_cnt_t = fsc_corr_cnt_pipe[TREE_LAT-1];
  wire [31:0] fsc_corr_cnt_t32 = {{(32 - CNT_W) {1'b0}}, fsc_corr_cnt_t};
  wire [SYM*TAG_W-1:0] fsc_corr_tag_t = fsc_corr_tag_pipe[TREE_LAT-1];
  reg [SYM-1:0] fsc_corr_valid_n0;
  reg [SYM*SUM_W-1:0] fsc_corr_ci_n0;
  reg [SYM*SUM_W-1:0] fsc_corr_cq_n0;
  reg [SYM*SUM_W-1:0] fsc_corr_e_n0;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_n0;

  always @(posedge clk) begin
    for (k = 0; k < SYM; k = k + 1) begin
      if (k < fsc_corr_cnt_t) begin
        fsc_corr_ci_n0[SUM_W*k+:SUM_W] <= fsc_corr_sum_i[SUM_W*(fsc_corr_cnt_t32-1-k)+:SUM_W]
            + fsc_corr_nneg_r;
        fsc_corr_cq_n0[SUM_W*k+:SUM_W] <= fsc_corr_sum_q[SUM_W*(fsc_corr_cnt_t32-1-k)+:SUM_W]
            + fsc_corr_nneg_r;
        fsc_corr_e_n0[SUM_W*k+:SUM_W] <= fsc_corr_sum_e[SUM_W*(fsc_corr_cnt_t32-1-k)+:SUM_W];
      end else begin
        fsc_corr_ci_n0[SUM_W*k+:SUM_W] <= {SUM_W{1'b0}};
        fsc_corr_cq_n0[SUM_W*k+:SUM_W] <= {SUM_W{1'b0}};
        fsc_corr_e_n0[SUM_W*k+:SUM_W]  <= {SUM_W{1'b0}};
      end
    end
    fsc_corr_tag_n0 <= fsc_corr_tag_t;
  end

  reg [SYM-1:0] fsc_corr_valid_c;

  always @(*) begin
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_valid_c[k] = (k < fsc_corr_cnt_t);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_valid_n0 <= {SYM{1'b0}};
    end else begin
      fsc_corr_valid_n0 <= fsc_corr_valid_c;
    end
  end

  // Normalize the energy to [2^14, 2^15) and shift the sum alike
  reg [4:0] fsc_corr_msb;
  reg [SYM*5-1:0] fsc_corr_msb_n1;
  reg [SYM*SUM_W-1:0] fsc_corr_ci_n1;
  reg [SYM*SUM_W-1:0] fsc_corr_cq_n1;
  reg [SYM*SUM_W-1:0] fsc_corr_e_n1;
  reg [SYM-1:0] fsc_corr_valid_n1;
  reg [SYM-1:0] fsc_corr_zero_n1;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_n1;

  reg [SYM*5-1:0] fsc_corr_msb_c;

  always @(*) begin
    fsc_corr_msb_c = {SYM * 5{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_msb = 5'd0;
      for (j = 0; j < SUM_W - 1; j = j + 1) begin
        if (fsc_corr_e_n0[SUM_W*k+j]) begin
          fsc_corr_msb = j[4:0];
        end
      end
      fsc_corr_msb_c[5*k+:5] = fsc_corr_msb;
    end
  end

  always @(posedge clk) begin
    fsc_corr_msb_n1 <= fsc_corr_msb_c;
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_zero_n1[k] <= (fsc_corr_e_n0[SUM_W*k+:SUM_W] == {SUM_W{1'b0}});
    end
    fsc_corr_ci_n1  <= fsc_corr_ci_n0;
    fsc_corr_cq_n1  <= fsc_corr_cq_n0;
    fsc_corr_e_n1   <= fsc_corr_e_n0;
    fsc_corr_tag_n1 <= fsc_corr_tag_n0;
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

  reg signed [SUM_W+13:0] fsc_corr_wide_i;
  reg signed [SUM_W+13:0] fsc_corr_wide_q;
  reg [SUM_W+13:0] fsc_corr_wide_e;
  reg [SYM*16-1:0] fsc_corr_cni_n2;
  reg [SYM*16-1:0] fsc_corr_cnq_n2;
  reg [SYM*15-1:0] fsc_corr_en_n2;
  reg [SYM-1:0] fsc_corr_valid_n2;
  reg [SYM-1:0] fsc_corr_zero_n2;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_n2;

  reg [SYM*16-1:0] fsc_corr_cni_c;
  reg [SYM*16-1:0] fsc_corr_cnq_c;
  reg [SYM*15-1:0] fsc_corr_en_c;

  always @(*) begin
    fsc_corr_cni_c = {SYM * 16{1'b0}};
    fsc_corr_cnq_c = {SYM * 16{1'b0}};
    fsc_corr_en_c  = {SYM * 15{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_wide_i = {fsc_corr_ci_n1[SUM_W*k+:SUM_W], 14'd0};
      fsc_corr_wide_q = {fsc_corr_cq_n1[SUM_W*k+:SUM_W], 14'd0};
      fsc_corr_wide_e = {fsc_corr_e_n1[SUM_W*k+:SUM_W], 14'd0};
      fsc_corr_wide_i = fsc_corr_wide_i >>> fsc_corr_msb_n1[5*k+:5];
      fsc_corr_wide_q = fsc_corr_wide_q >>> fsc_corr_msb_n1[5*k+:5];
      fsc_corr_wide_e = fsc_corr_wide_e >> fsc_corr_msb_n1[5*k+:5];
      fsc_corr_cni_c[16*k+:16] = sat16(fsc_corr_wide_i);
      fsc_corr_cnq_c[16*k+:16] = sat16(fsc_corr_wide_q);
      fsc_corr_en_c[15*k+:15] = fsc_corr_wide_e[14:0];
    end
  end

  always @(posedge clk) begin
    fsc_corr_cni_n2  <= fsc_corr_cni_c;
    fsc_corr_cnq_n2  <= fsc_corr_cnq_c;
    fsc_corr_en_n2   <= fsc_corr_en_c;
    fsc_corr_zero_n2 <= fsc_corr_zero_n1;
    fsc_corr_tag_n2  <= fsc_corr_tag_n1;
  end

  // Square the sum and the energy
  reg [SYM*31-1:0] fsc_corr_pi_m1;
  reg [SYM*31-1:0] fsc_corr_pq_m1;
  reg [SYM*30-1:0] fsc_corr_q_m1;
  reg [SYM*16-1:0] fsc_corr_cni_m1;
  reg [SYM*16-1:0] fsc_corr_cnq_m1;
  reg [SYM-1:0] fsc_corr_valid_m1;
  reg [SYM-1:0] fsc_corr_zero_m1;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_m1;
  // A square is never negative, so its sign bit is dropped
  // verilator lint_off UNUSEDSIGNAL
  reg signed [31:0] fsc_corr_sq_i;
  reg signed [31:0] fsc_corr_sq_q;
  // verilator lint_on UNUSEDSIGNAL
  reg [29:0] fsc_corr_sq_e;

  reg [SYM*31-1:0] fsc_corr_pi_c;
  reg [SYM*31-1:0] fsc_corr_pq_c;
  reg [SYM*30-1:0] fsc_corr_q_c;

  always @(*) begin
    fsc_corr_pi_c = {SYM * 31{1'b0}};
    fsc_corr_pq_c = {SYM * 31{1'b0}};
    fsc_corr_q_c  = {SYM * 30{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_sq_i = $signed(fsc_corr_cni_n2[16*k+:16]) * $signed(fsc_corr_cni_n2[16*k+:16]);
      fsc_corr_sq_q = $signed(fsc_corr_cnq_n2[16*k+:16]) * $signed(fsc_corr_cnq_n2[16*k+:16]);
      fsc_corr_sq_e = fsc_corr_en_n2[15*k+:15] * fsc_corr_en_n2[15*k+:15];
      fsc_corr_pi_c[31*k+:31] = fsc_corr_sq_i[30:0];
      fsc_corr_pq_c[31*k+:31] = fsc_corr_sq_q[30:0];
      fsc_corr_q_c[30*k+:30] = fsc_corr_sq_e;
    end
  end

  always @(posedge clk) begin
    fsc_corr_pi_m1   <= fsc_corr_pi_c;
    fsc_corr_pq_m1   <= fsc_corr_pq_c;
    fsc_corr_q_m1    <= fsc_corr_q_c;
    fsc_corr_cni_m1  <= fsc_corr_cni_n2;
    fsc_corr_cnq_m1  <= fsc_corr_cnq_n2;
    fsc_corr_zero_m1 <= fsc_corr_zero_n2;
    fsc_corr_tag_m1  <= fsc_corr_tag_n2;
  end

  // Scale the squared energy by the fraction
  reg [SYM*32-1:0] fsc_corr_p_m2;
  reg [SYM*16-1:0] fsc_corr_qh_m2;
  reg [SYM*16-1:0] fsc_corr_cni_m2;
  reg [SYM*16-1:0] fsc_corr_cnq_m2;
  reg [SYM-1:0] fsc_corr_valid_m2;
  reg [SYM-1:0] fsc_corr_zero_m2;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_m2;
  reg [15:0] fsc_corr_frac_r;

  always @(posedge clk) begin
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_p_m2[32*k+:32]  <= {1'b0, fsc_corr_pi_m1[31*k+:31]} + {1'b0, fsc_corr_pq_m1[31*k+:31]};
      fsc_corr_qh_m2[16*k+:16] <= fsc_corr_q_m1[30*k+14+:16];
    end
    fsc_corr_cni_m2  <= fsc_corr_cni_m1;
    fsc_corr_cnq_m2  <= fsc_corr_cnq_m1;
    fsc_corr_zero_m2 <= fsc_corr_zero_m1;
    fsc_corr_tag_m2  <= fsc_corr_tag_m1;
    fsc_corr_frac_r  <= fsc_corr_frac;
  end

  reg [SYM*34-1:0] fsc_corr_lhs_m3;
  reg [SYM*32-1:0] fsc_corr_rhs_m3;
  reg [SYM*16-1:0] fsc_corr_cni_m3;
  reg [SYM*16-1:0] fsc_corr_cnq_m3;
  reg [SYM-1:0] fsc_corr_valid_m3;
  reg [SYM-1:0] fsc_corr_zero_m3;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_m3;

  always @(posedge clk) begin
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_lhs_m3[34*k+:34] <= {fsc_corr_p_m2[32*k+:32], 2'b00};
      fsc_corr_rhs_m3[32*k+:32] <= fsc_corr_qh_m2[16*k+:16] * fsc_corr_frac_r;
    end
    fsc_corr_cni_m3  <= fsc_corr_cni_m2;
    fsc_corr_cnq_m3  <= fsc_corr_cnq_m2;
    fsc_corr_zero_m3 <= fsc_corr_zero_m2;
    fsc_corr_tag_m3  <= fsc_corr_tag_m2;
  end

  // Compare and register the results
  reg [SYM-1:0] fsc_corr_valid_m4;
  reg [SYM-1:0] fsc_corr_accept_m4;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_m4;
  reg [15:0] fsc_corr_pick_i;
  reg [15:0] fsc_corr_pick_q;
  reg [ANG_TAG_W-1:0] fsc_corr_pick_tag;
  reg fsc_corr_pick;

  reg [SYM-1:0] fsc_corr_accept_c;

  always @(*) begin
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_accept_c[k] = fsc_corr_valid_m3[k] && !fsc_corr_zero_m3[k]
            && (fsc_corr_lhs_m3[34*k+:34] > {2'b00, fsc_corr_rhs_m3[32*k+:32]});
    end
  end

  always @(posedge clk) begin
    fsc_corr_tag_m4 <= fsc_corr_tag_m3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_valid_n1  <= {SYM{1'b0}};
      fsc_corr_valid_n2  <= {SYM{1'b0}};
      fsc_corr_valid_m1  <= {SYM{1'b0}};
      fsc_corr_valid_m2  <= {SYM{1'b0}};
      fsc_corr_valid_m3  <= {SYM{1'b0}};
      fsc_corr_valid_m4  <= {SYM{1'b0}};
      fsc_corr_accept_m4 <= {SYM{1'b0}};
    end else begin
      fsc_corr_valid_n1  <= fsc_corr_valid_n0;
      fsc_corr_valid_n2  <= fsc_corr_valid_n1;
      fsc_corr_valid_m1  <= fsc_corr_valid_n2;
      fsc_corr_valid_m2  <= fsc_corr_valid_m1;
      fsc_corr_valid_m3  <= fsc_corr_valid_m2;
      fsc_corr_valid_m4  <= fsc_corr_valid_m3;
      fsc_corr_accept_m4 <= fsc_corr_accept_c;
    end
  end

  // Send the first accepted window of a clock to the angle CORDIC
  always @(*) begin
    fsc_corr_pick = 1'b0;
    fsc_corr_pick_i = 16'd0;
    fsc_corr_pick_q = 16'd0;
    fsc_corr_pick_tag = {ANG_TAG_W{1'b0}};
    for (k = SYM - 1; k >= 0; k = k - 1) begin
      if (fsc_corr_valid_m3[k] && !fsc_corr_zero_m3[k]
          && (fsc_corr_lhs_m3[34*k+:34] > {2'b00, fsc_corr_rhs_m3[32*k+:32]})) begin
        fsc_corr_pick = 1'b1;
        fsc_corr_pick_i = fsc_corr_cni_m3[16*k+:16];
        fsc_corr_pick_q = fsc_corr_cnq_m3[16*k+:16];
        fsc_corr_pick_tag = fsc_corr_tag_m3[TAG_W*k+:ANG_TAG_W];
      end
    end
  end

  // The CORDIC grows a 16-bit input by less than two bits, so its 19-bit datapath gives the
  // same angle as a wider one
  pkd_fsc_vec #(
      .W_IN (16),
      .TAG_W(ANG_TAG_W)
  ) u_vec (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_vec_valid(fsc_corr_pick),
      .fsc_vec_x(fsc_corr_pick_i),
      .fsc_vec_y(fsc_corr_pick_q),
      .fsc_vec_tag(fsc_corr_pick_tag),
      .fsc_vec_out_valid(fsc_corr_ang_valid),
      .fsc_vec_angle(fsc_corr_ang),
      .fsc_vec_out_tag(fsc_corr_ang_tag)
  );

  assign fsc_corr_res_valid = fsc_corr_valid_m4;
  assign fsc_corr_res_accept = fsc_corr_accept_m4;
  assign fsc_corr_res_tag = fsc_corr_tag_m4;

endmodule
