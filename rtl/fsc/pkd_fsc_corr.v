// Differential unique-word correlator

module pkd_fsc_corr (
    clk,
    rst_n,
    fsc_corr_cnt,
    fsc_corr_i,
    fsc_corr_q,
    fsc_corr_erase,
    fsc_corr_tag,
    fsc_corr_pilot,
    fsc_corr_shift,
    fsc_corr_uw_pat,
    fsc_corr_uw_len,
    fsc_corr_frac,
    fsc_corr_res_valid,
    fsc_corr_res_accept,
    fsc_corr_res_tag,
    fsc_corr_res_i,
    fsc_corr_res_q,
    fsc_corr_pick_valid,
    fsc_corr_pick_i,
    fsc_corr_pick_q,
    fsc_corr_pick_tag,
    fsc_corr_pil_valid,
    fsc_corr_pil_pass,
    fsc_corr_pil_epoch,
    fsc_corr_pil_abs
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
  input wire [2*SYM-1:0] fsc_corr_pilot;
  input wire [3:0] fsc_corr_shift;
  input wire [127:0] fsc_corr_uw_pat;
  input wire [7:0] fsc_corr_uw_len;
  input wire [15:0] fsc_corr_frac;
  output wire [SYM-1:0] fsc_corr_res_valid;
  output wire [SYM-1:0] fsc_corr_res_accept;
  output wire [SYM*TAG_W-1:0] fsc_corr_res_tag;
  output wire [SYM*16-1:0] fsc_corr_res_i;
  output wire [SYM*16-1:0] fsc_corr_res_q;
  output wire fsc_corr_pick_valid;
  output wire [15:0] fsc_corr_pick_i;
  output wire [15:0] fsc_corr_pick_q;
  output wire [ANG_TAG_W-1:0] fsc_corr_pick_tag;
  output wire fsc_corr_pil_valid;
  output wire fsc_corr_pil_pass;
  output wire [1:0] fsc_corr_pil_epoch;
  output wire [15:0] fsc_corr_pil_abs;

  integer j;
  integer k;
  genvar w;

  // Build the tap coefficients from the pattern
  reg [127:0] fsc_corr_rev;
  reg [  7:0] fsc_corr_len_c;
  reg [127:0] fsc_corr_neg_r;
  reg [127:0] fsc_corr_den_r;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_neg_r <= 128'd0;
      fsc_corr_den_r <= 128'd0;
    end else begin
      for (j = 0; j < 128; j = j + 1) begin
        fsc_corr_neg_r[j] <= fsc_corr_revs[j] ^ fsc_corr_revs[j+1];
        fsc_corr_den_r[j] <= (j + 2 <= fsc_corr_len_c);
      end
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
  reg [2*SYM-1:0] fsc_corr_pilot_s0;

  always @(posedge clk) begin
    fsc_corr_pilot_s0 <= fsc_corr_pilot;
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
  reg [2*SYM-1:0] fsc_corr_pilot_s1;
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
    fsc_corr_di_s1 <= fsc_corr_di_c;
    fsc_corr_dq_s1 <= fsc_corr_dq_c;
    fsc_corr_e_s1 <= fsc_corr_e_c;
    fsc_corr_tag_s1 <= fsc_corr_tag_s0;
    fsc_corr_pilot_s1 <= fsc_corr_pilot_s0;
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

  // Test the pilot pairs of a candidate
  pkd_fsc_pil #(
      .SYM  (SYM),
      .TAG_W(TAG_W),
      .D_W  (D_W),
      .E_W  (E_W)
  ) u_pil (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_pil_cnt(fsc_corr_cnt_s1),
      .fsc_pil_di(fsc_corr_di_s1),
      .fsc_pil_dq(fsc_corr_dq_s1),
      .fsc_pil_e(fsc_corr_e_s1),
      .fsc_pil_mark(fsc_corr_pilot_s1),
      .fsc_pil_tag(fsc_corr_tag_s1),
      .fsc_pil_valid(fsc_corr_pil_valid),
      .fsc_pil_pass(fsc_corr_pil_pass),
      .fsc_pil_epoch(fsc_corr_pil_epoch),
      .fsc_pil_abs(fsc_corr_pil_abs)
  );

  // Shift the histories, newest at index 0
  reg [HIST*D_W-1:0] fsc_corr_dh_i;
  reg [HIST*D_W-1:0] fsc_corr_dh_q;
  reg [HIST*E_W-1:0] fsc_corr_eh;
  reg [CNT_W-1:0] fsc_corr_cnt_s2;
  reg [SYM*TAG_W-1:0] fsc_corr_tag_s2;

  wire [HIST*D_W-1:0] fsc_corr_dh_i_two;
  wire [HIST*D_W-1:0] fsc_corr_dh_q_two;
  wire [HIST*E_W-1:0] fsc_corr_eh_two;

  generate
    if (SYM > 1) begin : g_two
      assign fsc_corr_dh_i_two = {
        fsc_corr_dh_i[(HIST-2)*D_W-1:0], fsc_corr_di_s1[D_W-1:0], fsc_corr_di_s1[2*D_W-1:D_W]
      };
      assign fsc_corr_dh_q_two = {
        fsc_corr_dh_q[(HIST-2)*D_W-1:0], fsc_corr_dq_s1[D_W-1:0], fsc_corr_dq_s1[2*D_W-1:D_W]
      };
      assign fsc_corr_eh_two = {
        fsc_corr_eh[(HIST-2)*E_W-1:0], fsc_corr_e_s1[E_W-1:0], fsc_corr_e_s1[2*E_W-1:E_W]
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
      fsc_corr_eh <= {HIST * E_W{1'b0}};
      fsc_corr_cnt_s2 <= {CNT_W{1'b0}};
    end else begin
      fsc_corr_cnt_s2 <= fsc_corr_cnt_s1;
      if (fsc_corr_cnt_s1 == 1) begin
        fsc_corr_dh_i <= {fsc_corr_dh_i[(HIST-1)*D_W-1:0], fsc_corr_di_s1[D_W-1:0]};
        fsc_corr_dh_q <= {fsc_corr_dh_q[(HIST-1)*D_W-1:0], fsc_corr_dq_s1[D_W-1:0]};
        fsc_corr_eh   <= {fsc_corr_eh[(HIST-1)*E_W-1:0], fsc_corr_e_s1[E_W-1:0]};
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

  // Keep the window energies as running sums beside the history
  // A change of the word length restarts the sums at the symbols of that clock, because the
  // entries that would leave the window later were never added under the new length. A window
  // that still reaches back past the restart reads zero energy, so it is never accepted.
  localparam integer FILL_W = 8;
  localparam integer DIFF_W = E_W + 2;
  localparam [FILL_W-1:0] FILL_MAX = {FILL_W{1'b1}};
  reg [7:0] fsc_corr_len_r;
  reg [FILL_W-1:0] fsc_corr_fill;
  reg [SYM*SUM_W-1:0] fsc_corr_es;
  reg [SYM-1:0] fsc_corr_warm;
  reg fsc_corr_restart;
  reg [FILL_W:0] fsc_corr_fill_run;
  reg [FILL_W-1:0] fsc_corr_fill_c;
  reg [SYM*SUM_W-1:0] fsc_corr_es_base;
  reg [SYM*SUM_W-1:0] fsc_corr_es_c;
  reg [SYM-1:0] fsc_corr_warm_c;
  reg [SYM*DIFF_W-1:0] fsc_corr_part;
  reg signed [DIFF_W-1:0] fsc_corr_step;
  reg [6:0] fsc_corr_leave_idx;
  reg [E_W-1:0] fsc_corr_leave;
  reg [SUM_W-1:0] fsc_corr_added;
  wire [31:0] fsc_corr_cnt_s1_32 = {{(32 - CNT_W) {1'b0}}, fsc_corr_cnt_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_len_r <= 8'd0;
    end else begin
      fsc_corr_len_r <= fsc_corr_len_c;
    end
  end

  always @(*) begin
    fsc_corr_restart = (fsc_corr_len_c != fsc_corr_len_r);
    fsc_corr_es_base = fsc_corr_restart ? {SYM * SUM_W{1'b0}} : fsc_corr_es;
    fsc_corr_fill_run = {1'b0, fsc_corr_restart ? {FILL_W{1'b0}} : fsc_corr_fill};

    // Subtract the entry that leaves the window, once the window is full since the restart
    fsc_corr_part = {SYM * DIFF_W{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_leave_idx = fsc_corr_len_c[6:0] - 7'd1 - k[6:0];
      if (fsc_corr_fill_run + k[FILL_W:0] >= {1'b0, fsc_corr_len_c}) begin
        fsc_corr_leave = fsc_corr_eh[E_W*fsc_corr_leave_idx+:E_W];
      end else begin
        fsc_corr_leave = {E_W{1'b0}};
      end
      fsc_corr_step = $signed({2'b00, fsc_corr_e_s1[E_W*k+:E_W]}) -
          $signed({2'b00, fsc_corr_leave});
      if (k == 0) begin
        fsc_corr_part[DIFF_W*k+:DIFF_W] = fsc_corr_step;
      end else begin
        fsc_corr_part[DIFF_W*k+:DIFF_W] = fsc_corr_part[DIFF_W*(k-1)+:DIFF_W] + fsc_corr_step;
      end
    end

    // Window w takes the newest sum that ends w symbols back
    fsc_corr_added = {SUM_W{1'b0}};
    fsc_corr_es_c  = fsc_corr_es_base;
    for (k = 0; k < SYM; k = k + 1) begin
      if (k < fsc_corr_cnt_s1) begin
        fsc_corr_added = {
          {(SUM_W - DIFF_W) {fsc_corr_part[DIFF_W*(fsc_corr_cnt_s1_32-1-k)+DIFF_W-1]}},
          fsc_corr_part[DIFF_W*(fsc_corr_cnt_s1_32-1-k)+:DIFF_W]
        };
        fsc_corr_es_c[SUM_W*k+:SUM_W] = fsc_corr_es_base[SUM_W-1:0] + fsc_corr_added;
      end else begin
        fsc_corr_es_c[SUM_W*k+:SUM_W] = fsc_corr_es_base[SUM_W*(k-fsc_corr_cnt_s1_32)+:SUM_W];
      end
    end

    fsc_corr_fill_run = fsc_corr_fill_run + {{(FILL_W + 1 - CNT_W) {1'b0}}, fsc_corr_cnt_s1};
    fsc_corr_fill_c   = fsc_corr_fill_run[FILL_W] ? FILL_MAX : fsc_corr_fill_run[FILL_W-1:0];
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_corr_warm_c[k] = ({1'b0, fsc_corr_fill_c} >= ({1'b0, fsc_corr_len_c} + k[FILL_W:0]));
    end
  end

  // The history starts at zero, so the sums are whole from reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_es   <= {SYM * SUM_W{1'b0}};
      fsc_corr_fill <= FILL_MAX;
      fsc_corr_warm <= {SYM{1'b1}};
    end else begin
      fsc_corr_es   <= fsc_corr_es_c;
      fsc_corr_fill <= fsc_corr_fill_c;
      fsc_corr_warm <= fsc_corr_warm_c;
    end
  end

  // Delay the window tags and energies by the tree latency
  reg [SYM*TAG_W-1:0] fsc_corr_tag_pipe[0:TREE_LAT-1];
  reg [CNT_W-1:0] fsc_corr_cnt_pipe[0:TREE_LAT-1];

  reg [SYM*SUM_W-1:0] fsc_corr_es_pipe[0:TREE_LAT-1];
  reg [SYM-1:0] fsc_corr_warm_pipe[0:TREE_LAT-1];

  always @(posedge clk) begin
    fsc_corr_tag_pipe[0] <= fsc_corr_tag_s2;
    fsc_corr_es_pipe[0]  <= fsc_corr_es;
    for (j = 1; j < TREE_LAT; j = j + 1) begin
      fsc_corr_tag_pipe[j] <= fsc_corr_tag_pipe[j-1];
      fsc_corr_es_pipe[j]  <= fsc_corr_es_pipe[j-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < TREE_LAT; j = j + 1) begin
        fsc_corr_cnt_pipe[j]  <= {CNT_W{1'b0}};
        fsc_corr_warm_pipe[j] <= {SYM{1'b0}};
      end
    end else begin
      fsc_corr_cnt_pipe[0]  <= fsc_corr_cnt_s2;
      fsc_corr_warm_pipe[0] <= fsc_corr_warm;
      for (j = 1; j < TREE_LAT; j = j + 1) begin
        fsc_corr_cnt_pipe[j]  <= fsc_corr_cnt_pipe[j-1];
        fsc_corr_warm_pipe[j] <= fsc_corr_warm_pipe[j-1];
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_corr_nneg_r <= {SUM_W{1'b0}};
    end else begin
      fsc_corr_nneg_r <= {{(SUM_W - 8) {1'b0}}, fsc_corr_nneg_c};
    end
  end

  // Window w ends w symbols before the newest
  wire [SYM*SUM_W-1:0] fsc_corr_sum_i;
  wire [SYM*SUM_W-1:0] fsc_corr_sum_q;

  generate
    for (w = 0; w < SYM; w = w + 1) begin : g_win
      reg [128*D_W-1:0] term_i;
      reg [128*D_W-1:0] term_q;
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
    end
  endgenerate

  // Order the windows oldest first and mark the valid ones
  wire [CNT_W-1:0] fsc_corr_cnt_t = fsc_corr_cnt_pipe[TREE_LAT-1];
  wire [31:0] fsc_corr_cnt_t32 = {{(32 - CNT_W) {1'b0}}, fsc_corr_cnt_t};
  wire [SYM*TAG_W-1:0] fsc_corr_tag_t = fsc_corr_tag_pipe[TREE_LAT-1];
  wire [SYM*SUM_W-1:0] fsc_corr_es_t = fsc_corr_es_pipe[TREE_LAT-1];
  wire [SYM-1:0] fsc_corr_warm_t = fsc_corr_warm_pipe[TREE_LAT-1];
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
        if (fsc_corr_warm_t[fsc_corr_cnt_t32-1-k]) begin
          fsc_corr_e_n0[SUM_W*k+:SUM_W] <= fsc_corr_es_t[SUM_W*(fsc_corr_cnt_t32-1-k)+:SUM_W];
        end else begin
          fsc_corr_e_n0[SUM_W*k+:SUM_W] <= {SUM_W{1'b0}};
        end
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

  // Test the windows and pick an accepted one for its angle
  pkd_fsc_det #(
      .SYM(SYM),
      .TAG_W(TAG_W),
      .ANG_TAG_W(ANG_TAG_W),
      .SUM_W(SUM_W)
  ) u_det (
      .clk(clk),
      .rst_n(rst_n),
      .fsc_det_valid_n0(fsc_corr_valid_n0),
      .fsc_det_ci_n0(fsc_corr_ci_n0),
      .fsc_det_cq_n0(fsc_corr_cq_n0),
      .fsc_det_e_n0(fsc_corr_e_n0),
      .fsc_det_tag_n0(fsc_corr_tag_n0),
      .fsc_det_frac(fsc_corr_frac),
      .fsc_det_res_valid(fsc_corr_res_valid),
      .fsc_det_res_accept(fsc_corr_res_accept),
      .fsc_det_res_tag(fsc_corr_res_tag),
      .fsc_det_res_i(fsc_corr_res_i),
      .fsc_det_res_q(fsc_corr_res_q),
      .fsc_det_pick_valid(fsc_corr_pick_valid),
      .fsc_det_pick_i(fsc_corr_pick_i),
      .fsc_det_pick_q(fsc_corr_pick_q),
      .fsc_det_pick_tag(fsc_corr_pick_tag)
  );

endmodule
