// Pilot signal and noise power

module pkd_fsc_snr (
    clk,
    rst_n,
    fsc_snr_cnt,
    fsc_snr_i,
    fsc_snr_q,
    fsc_snr_tag,
    fsc_snr_mid,
    fsc_snr_type,
    fsc_snr_sync,
    fsc_snr_rep,
    fsc_snr_avg,
    fsc_snr_nvar_shift,
    fsc_snr_sig_pow,
    fsc_snr_noise_pow,
    fsc_snr_nvar_valid
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer SYM = (LANES + 1) / 2;
  localparam integer SLOT_W = $clog2(LANES + 1);

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_snr_cnt;
  input wire [LANES*16-1:0] fsc_snr_i;
  input wire [LANES*16-1:0] fsc_snr_q;
  input wire [LANES-1:0] fsc_snr_tag;
  input wire [LANES-1:0] fsc_snr_mid;
  input wire [2*LANES-1:0] fsc_snr_type;
  input wire [LANES-1:0] fsc_snr_sync;
  input wire [LANES-1:0] fsc_snr_rep;
  input wire [3:0] fsc_snr_avg;
  input wire [3:0] fsc_snr_nvar_shift;
  output reg [15:0] fsc_snr_sig_pow;
  output reg [15:0] fsc_snr_noise_pow;
  output reg fsc_snr_nvar_valid;

  integer l;

  // Find usable pilots and the items that break a pilot run
  // An inserted item is neither, so that the pilots on either side of it still make a pair.
  reg [LANES-1:0] fsc_snr_on;
  reg [LANES-1:0] fsc_snr_pil_c;
  reg [LANES-1:0] fsc_snr_brk_c;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_snr_on[l] = (l < fsc_snr_cnt) && !fsc_snr_mid[l] && fsc_snr_sync[l];
      fsc_snr_pil_c[l] = fsc_snr_on[l] && !fsc_snr_tag[l] && !fsc_snr_rep[l]
          && (fsc_snr_type[2*l+:2] == PKD_TYPE_PILOT);
      fsc_snr_brk_c[l] = (l < fsc_snr_cnt) && !fsc_snr_mid[l] && !fsc_snr_rep[l] && !fsc_snr_pil_c[l];
    end
  end

  // Quantize pilots as the sequencer will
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

  reg [LANES*8-1:0] fsc_snr_pi_p0;
  reg [LANES*8-1:0] fsc_snr_pq_p0;
  reg [  LANES-1:0] fsc_snr_pil_p0;
  reg [  LANES-1:0] fsc_snr_brk_p0;

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_snr_pi_p0[8*l+:8] <= quant8(fsc_snr_i[16*l+:16], fsc_snr_nvar_shift);
      fsc_snr_pq_p0[8*l+:8] <= quant8(fsc_snr_q[16*l+:16], fsc_snr_nvar_shift);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_snr_pil_p0 <= {LANES{1'b0}};
      fsc_snr_brk_p0 <= {LANES{1'b0}};
    end else begin
      fsc_snr_pil_p0 <= fsc_snr_pil_c;
      fsc_snr_brk_p0 <= fsc_snr_brk_c;
    end
  end

  // Difference each pilot with the previous one of its block
  reg signed [7:0] fsc_snr_prev_i;
  reg signed [7:0] fsc_snr_prev_q;
  reg fsc_snr_prev_ok;
  reg signed [7:0] fsc_snr_run_i;
  reg signed [7:0] fsc_snr_run_q;
  reg fsc_snr_run_ok;
  reg [LANES-1:0] fsc_snr_pair_c;
  reg [LANES*17-1:0] fsc_snr_d_c;
  reg signed [8:0] fsc_snr_di;
  reg signed [8:0] fsc_snr_dq;
  reg [LANES-1:0] fsc_snr_pair_p1;
  reg [LANES-1:0] fsc_snr_pil_p1;
  reg [LANES*17-1:0] fsc_snr_d_p1;
  reg [LANES*8-1:0] fsc_snr_re_p1;

  always @(*) begin
    fsc_snr_run_i = fsc_snr_prev_i;
    fsc_snr_run_q = fsc_snr_prev_q;
    fsc_snr_run_ok = fsc_snr_prev_ok;
    fsc_snr_pair_c = {LANES{1'b0}};
    fsc_snr_d_c = {LANES * 17{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_snr_di = $signed({fsc_snr_pi_p0[8*l+7], fsc_snr_pi_p0[8*l+:8]}) -
          {fsc_snr_run_i[7], fsc_snr_run_i};
      fsc_snr_dq = $signed({fsc_snr_pq_p0[8*l+7], fsc_snr_pq_p0[8*l+:8]}) -
          {fsc_snr_run_q[7], fsc_snr_run_q};
      if (fsc_snr_pil_p0[l]) begin
        fsc_snr_pair_c[l] = fsc_snr_run_ok;
        fsc_snr_d_c[17*l+:17] = fsc_snr_di * fsc_snr_di + fsc_snr_dq * fsc_snr_dq;
        fsc_snr_run_i = fsc_snr_pi_p0[8*l+:8];
        fsc_snr_run_q = fsc_snr_pq_p0[8*l+:8];
        fsc_snr_run_ok = 1'b1;
      end else if (fsc_snr_brk_p0[l]) begin
        fsc_snr_run_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    fsc_snr_d_p1  <= fsc_snr_d_c;
    fsc_snr_re_p1 <= fsc_snr_pi_p0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_snr_prev_i  <= 8'sd0;
      fsc_snr_prev_q  <= 8'sd0;
      fsc_snr_prev_ok <= 1'b0;
      fsc_snr_pair_p1 <= {LANES{1'b0}};
      fsc_snr_pil_p1  <= {LANES{1'b0}};
    end else begin
      fsc_snr_prev_i  <= fsc_snr_run_i;
      fsc_snr_prev_q  <= fsc_snr_run_q;
      fsc_snr_prev_ok <= fsc_snr_run_ok;
      fsc_snr_pair_p1 <= fsc_snr_pair_c;
      fsc_snr_pil_p1  <= fsc_snr_pil_p0;
    end
  end

  // Pack the pilots and pairs of a clock into symbol slots, at most two per clock
  reg [SYM-1:0] fsc_snr_sv_c;
  reg [SYM*8-1:0] fsc_snr_sre_c;
  reg [SYM-1:0] fsc_snr_nv_c;
  reg [SYM*17-1:0] fsc_snr_nd_c;
  reg [SLOT_W-1:0] fsc_snr_ns;
  reg [SLOT_W-1:0] fsc_snr_np;
  integer m;

  always @(*) begin
    fsc_snr_sv_c = {SYM{1'b0}};
    fsc_snr_sre_c = {SYM * 8{1'b0}};
    fsc_snr_nv_c = {SYM{1'b0}};
    fsc_snr_nd_c = {SYM * 17{1'b0}};
    fsc_snr_ns = {SLOT_W{1'b0}};
    fsc_snr_np = {SLOT_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      for (m = 0; m < SYM; m = m + 1) begin
        if (fsc_snr_pil_p1[l] && (fsc_snr_ns == m[SLOT_W-1:0])) begin
          fsc_snr_sv_c[m] = 1'b1;
          fsc_snr_sre_c[8*m+:8] = fsc_snr_re_p1[8*l+:8];
        end
        if (fsc_snr_pair_p1[l] && (fsc_snr_np == m[SLOT_W-1:0])) begin
          fsc_snr_nv_c[m] = 1'b1;
          fsc_snr_nd_c[17*m+:17] = fsc_snr_d_p1[17*l+:17];
        end
      end
      fsc_snr_ns = fsc_snr_ns + {{(SLOT_W - 1) {1'b0}}, fsc_snr_pil_p1[l]};
      fsc_snr_np = fsc_snr_np + {{(SLOT_W - 1) {1'b0}}, fsc_snr_pair_p1[l]};
    end
  end

  reg [SYM-1:0] fsc_snr_sv_p2;
  reg [SYM*8-1:0] fsc_snr_sre_p2;
  reg [SYM-1:0] fsc_snr_nv_p2;
  reg [SYM*17-1:0] fsc_snr_nd_p2;

  always @(posedge clk) begin
    fsc_snr_sre_p2 <= fsc_snr_sre_c;
    fsc_snr_nd_p2  <= fsc_snr_nd_c;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_snr_sv_p2 <= {SYM{1'b0}};
      fsc_snr_nv_p2 <= {SYM{1'b0}};
    end else begin
      fsc_snr_sv_p2 <= fsc_snr_sv_c;
      fsc_snr_nv_p2 <= fsc_snr_nv_c;
    end
  end

  // Average signal and noise over 2^SNR_AVG pilots and pairs
  reg [3:0] fsc_snr_avg_b;
  reg [12:0] fsc_snr_avg_n;
  reg signed [20:0] fsc_snr_sig_sum;
  reg [12:0] fsc_snr_sig_cnt;
  reg [29:0] fsc_snr_nse_sum;
  reg [12:0] fsc_snr_nse_cnt;
  reg signed [20:0] fsc_snr_sig_run;
  reg [12:0] fsc_snr_sig_rcnt;
  reg [29:0] fsc_snr_nse_run;
  reg [12:0] fsc_snr_nse_rcnt;
  reg fsc_snr_sig_close;
  reg fsc_snr_nse_close;
  reg signed [20:0] fsc_snr_sig_done;
  reg [29:0] fsc_snr_nse_done;

  always @(*) begin
    if (fsc_snr_avg < 4'd2) begin
      fsc_snr_avg_b = 4'd2;
    end else if (fsc_snr_avg > 4'd12) begin
      fsc_snr_avg_b = 4'd12;
    end else begin
      fsc_snr_avg_b = fsc_snr_avg;
    end
    fsc_snr_avg_n = 13'd1 << fsc_snr_avg_b;
  end

  always @(*) begin
    fsc_snr_sig_run   = fsc_snr_sig_sum;
    fsc_snr_sig_rcnt  = fsc_snr_sig_cnt;
    fsc_snr_nse_run   = fsc_snr_nse_sum;
    fsc_snr_nse_rcnt  = fsc_snr_nse_cnt;
    fsc_snr_sig_close = 1'b0;
    fsc_snr_nse_close = 1'b0;
    fsc_snr_sig_done  = fsc_snr_sig_sum;
    fsc_snr_nse_done  = fsc_snr_nse_sum;
    for (l = 0; l < SYM; l = l + 1) begin
      if (fsc_snr_sv_p2[l]) begin
        fsc_snr_sig_run  = fsc_snr_sig_run + {{13{fsc_snr_sre_p2[8*l+7]}}, fsc_snr_sre_p2[8*l+:8]};
        fsc_snr_sig_rcnt = fsc_snr_sig_rcnt + 13'd1;
        if (fsc_snr_sig_rcnt >= fsc_snr_avg_n) begin
          fsc_snr_sig_close = 1'b1;
          fsc_snr_sig_done  = fsc_snr_sig_run;
          fsc_snr_sig_run   = 21'sd0;
          fsc_snr_sig_rcnt  = 13'd0;
        end
      end
      if (fsc_snr_nv_p2[l]) begin
        fsc_snr_nse_run  = fsc_snr_nse_run + {13'd0, fsc_snr_nd_p2[17*l+:17]};
        fsc_snr_nse_rcnt = fsc_snr_nse_rcnt + 13'd1;
        if (fsc_snr_nse_rcnt >= fsc_snr_avg_n) begin
          fsc_snr_nse_close = 1'b1;
          fsc_snr_nse_done  = fsc_snr_nse_run;
          fsc_snr_nse_run   = 30'd0;
          fsc_snr_nse_rcnt  = 13'd0;
        end
      end
    end
  end

  reg fsc_snr_sig_v_q1;
  reg fsc_snr_nse_v_q1;
  reg signed [20:0] fsc_snr_sig_q1;
  reg [29:0] fsc_snr_nse_q1;
  reg [3:0] fsc_snr_avg_q1;

  always @(posedge clk) begin
    fsc_snr_sig_q1 <= fsc_snr_sig_done;
    fsc_snr_nse_q1 <= fsc_snr_nse_done;
    fsc_snr_avg_q1 <= fsc_snr_avg_b;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_snr_sig_sum  <= 21'sd0;
      fsc_snr_sig_cnt  <= 13'd0;
      fsc_snr_nse_sum  <= 30'd0;
      fsc_snr_nse_cnt  <= 13'd0;
      fsc_snr_sig_v_q1 <= 1'b0;
      fsc_snr_nse_v_q1 <= 1'b0;
    end else begin
      fsc_snr_sig_sum  <= fsc_snr_sig_run;
      fsc_snr_sig_cnt  <= fsc_snr_sig_rcnt;
      fsc_snr_nse_sum  <= fsc_snr_nse_run;
      fsc_snr_nse_cnt  <= fsc_snr_nse_rcnt;
      fsc_snr_sig_v_q1 <= fsc_snr_sig_close;
      fsc_snr_nse_v_q1 <= fsc_snr_nse_close;
    end
  end

  // Scale the averages
  wire signed [20:0] fsc_snr_amp_w = (fsc_snr_sig_q1 + (21'sd1 <<< (fsc_snr_avg_q1 - 4'd1))) >>> fsc_snr_avg_q1;
  wire signed [7:0] fsc_snr_amp = (fsc_snr_amp_w > 21'sd127) ? 8'sd127
      : ((fsc_snr_amp_w < -21'sd127) ? -8'sd127 : fsc_snr_amp_w[7:0]);
  wire [29:0] fsc_snr_nse_w = (fsc_snr_nse_q1 + (30'd1 << fsc_snr_avg_q1)) >> (fsc_snr_avg_q1 + 4'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_snr_sig_pow <= 16'd0;
      fsc_snr_noise_pow <= 16'd0;
      fsc_snr_nvar_valid <= 1'b0;
    end else begin
      if (fsc_snr_sig_v_q1) begin
        fsc_snr_sig_pow <= fsc_snr_amp * fsc_snr_amp;
      end
      if (fsc_snr_nse_v_q1) begin
        fsc_snr_noise_pow <= (fsc_snr_nse_w > 30'd65535) ? 16'hFFFF : fsc_snr_nse_w[15:0];
      end
      fsc_snr_nvar_valid <= fsc_snr_nse_v_q1;
    end
  end


endmodule
