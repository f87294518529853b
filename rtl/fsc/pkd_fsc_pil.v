// Pilot coherence test of a candidate in confirm

module pkd_fsc_pil (
    clk,
    rst_n,
    fsc_pil_cnt,
    fsc_pil_di,
    fsc_pil_dq,
    fsc_pil_e,
    fsc_pil_mark,
    fsc_pil_tag,
    fsc_pil_valid,
    fsc_pil_pass,
    fsc_pil_epoch,
    fsc_pil_abs
);

  parameter integer SYM = 2;
  parameter integer TAG_W = 36;
  parameter integer D_W = 12;
  parameter integer E_W = 12;

  localparam integer CNT_W = $clog2(SYM + 1);
  localparam integer POS_W = 16;
  localparam integer TAG_EPOCH = 2 * POS_W;
  localparam integer TAG_SYNC = 2 * POS_W + 2;
  localparam integer SUM_W = 20;
  localparam integer PAIR_W = 9;
  localparam [PAIR_W-1:0] PAIR_MIN = 9'd12;
  localparam [PAIR_W-1:0] PAIR_MAX = 9'd256;
  localparam integer NORM_W = 15;
  localparam [4:0] NORM_TOP = 5'd15;
  localparam [4:0] NORM_SHIFT = 5'd14;
  localparam integer SQ_W = 2 * (NORM_W + 2);

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_pil_cnt;
  input wire [SYM*D_W-1:0] fsc_pil_di;
  input wire [SYM*D_W-1:0] fsc_pil_dq;
  input wire [SYM*E_W-1:0] fsc_pil_e;
  input wire [2*SYM-1:0] fsc_pil_mark;
  // Only the symbol number, epoch and sync flag of each tag are read
  // verilator lint_off UNUSEDSIGNAL
  input wire [SYM*TAG_W-1:0] fsc_pil_tag;
  // verilator lint_on UNUSEDSIGNAL
  output reg fsc_pil_valid;
  output reg fsc_pil_pass;
  output reg [1:0] fsc_pil_epoch;
  output reg [POS_W-1:0] fsc_pil_abs;

  integer k;

  // Sum the pilot pairs of the flywheel in use
  // The sums restart at every symbol out of sync or of another epoch, so they hold the pairs of
  // one candidate only. They stop at PAIR_MAX pairs, which keeps them inside SUM_W bits.
  reg signed [SUM_W-1:0] fsc_pil_acc_i;
  reg signed [SUM_W-1:0] fsc_pil_acc_q;
  reg [SUM_W-1:0] fsc_pil_acc_e;
  reg [PAIR_W-1:0] fsc_pil_acc_n;
  reg [1:0] fsc_pil_acc_epoch;
  reg fsc_pil_acc_sync;
  reg signed [SUM_W-1:0] fsc_pil_run_i;
  reg signed [SUM_W-1:0] fsc_pil_run_q;
  reg [SUM_W-1:0] fsc_pil_run_e;
  reg [PAIR_W-1:0] fsc_pil_run_n;
  reg [1:0] fsc_pil_run_epoch;
  reg fsc_pil_run_sync;
  reg fsc_pil_end_c;
  reg [POS_W-1:0] fsc_pil_end_abs_c;
  reg fsc_pil_sym_sync;
  reg [1:0] fsc_pil_sym_epoch;

  always @(*) begin
    fsc_pil_run_i = fsc_pil_acc_i;
    fsc_pil_run_q = fsc_pil_acc_q;
    fsc_pil_run_e = fsc_pil_acc_e;
    fsc_pil_run_n = fsc_pil_acc_n;
    fsc_pil_run_epoch = fsc_pil_acc_epoch;
    fsc_pil_run_sync = fsc_pil_acc_sync;
    fsc_pil_end_c = 1'b0;
    fsc_pil_end_abs_c = {POS_W{1'b0}};
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_pil_sym_sync  = fsc_pil_tag[TAG_W*k+TAG_SYNC];
      fsc_pil_sym_epoch = fsc_pil_tag[TAG_W*k+TAG_EPOCH+:2];
      if (k < fsc_pil_cnt) begin
        if (!fsc_pil_sym_sync || !fsc_pil_run_sync || (fsc_pil_sym_epoch != fsc_pil_run_epoch)) begin
          fsc_pil_run_i = {SUM_W{1'b0}};
          fsc_pil_run_q = {SUM_W{1'b0}};
          fsc_pil_run_e = {SUM_W{1'b0}};
          fsc_pil_run_n = {PAIR_W{1'b0}};
        end
        fsc_pil_run_epoch = fsc_pil_sym_epoch;
        fsc_pil_run_sync  = fsc_pil_sym_sync;
        if (fsc_pil_sym_sync && fsc_pil_mark[2*k] && (fsc_pil_run_n < PAIR_MAX)) begin
          fsc_pil_run_i = fsc_pil_run_i
              + {{(SUM_W - D_W) {fsc_pil_di[D_W*k+D_W-1]}}, fsc_pil_di[D_W*k+:D_W]};
          fsc_pil_run_q = fsc_pil_run_q
              + {{(SUM_W - D_W) {fsc_pil_dq[D_W*k+D_W-1]}}, fsc_pil_dq[D_W*k+:D_W]};
          fsc_pil_run_e = fsc_pil_run_e + {{(SUM_W - E_W) {1'b0}}, fsc_pil_e[E_W*k+:E_W]};
          fsc_pil_run_n = fsc_pil_run_n + 9'd1;
        end
        if (fsc_pil_sym_sync && fsc_pil_mark[2*k+1]) begin
          fsc_pil_end_c = 1'b1;
          fsc_pil_end_abs_c = fsc_pil_tag[TAG_W*k+:POS_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_pil_acc_i <= {SUM_W{1'b0}};
      fsc_pil_acc_q <= {SUM_W{1'b0}};
      fsc_pil_acc_e <= {SUM_W{1'b0}};
      fsc_pil_acc_n <= {PAIR_W{1'b0}};
      fsc_pil_acc_epoch <= 2'd0;
      fsc_pil_acc_sync <= 1'b0;
    end else begin
      fsc_pil_acc_i <= fsc_pil_run_i;
      fsc_pil_acc_q <= fsc_pil_run_q;
      fsc_pil_acc_e <= fsc_pil_run_e;
      fsc_pil_acc_n <= fsc_pil_run_n;
      fsc_pil_acc_epoch <= fsc_pil_run_epoch;
      fsc_pil_acc_sync <= fsc_pil_run_sync;
    end
  end

  // Take the sums at each block end once enough pairs are in
  reg fsc_pil_v_t1;
  reg signed [SUM_W-1:0] fsc_pil_i_t1;
  reg signed [SUM_W-1:0] fsc_pil_q_t1;
  reg [SUM_W-1:0] fsc_pil_e_t1;
  reg [1:0] fsc_pil_epoch_t1;
  reg [POS_W-1:0] fsc_pil_abs_t1;

  always @(posedge clk) begin
    fsc_pil_i_t1 <= fsc_pil_run_i;
    fsc_pil_q_t1 <= fsc_pil_run_q;
    fsc_pil_e_t1 <= fsc_pil_run_e;
    fsc_pil_epoch_t1 <= fsc_pil_run_epoch;
    fsc_pil_abs_t1 <= fsc_pil_end_abs_c;
  end

  // Find the normalizing shift that brings the energy below 2^NORM_W
  reg [4:0] fsc_pil_msb;
  reg [4:0] fsc_pil_sh_c;
  reg fsc_pil_v_t2;
  reg [4:0] fsc_pil_sh_t2;
  reg signed [SUM_W-1:0] fsc_pil_i_t2;
  reg signed [SUM_W-1:0] fsc_pil_q_t2;
  reg [SUM_W-1:0] fsc_pil_e_t2;
  reg [1:0] fsc_pil_epoch_t2;
  reg [POS_W-1:0] fsc_pil_abs_t2;

  always @(*) begin
    fsc_pil_msb = 5'd0;
    for (k = 0; k < SUM_W; k = k + 1) begin
      if (fsc_pil_e_t1[k]) begin
        fsc_pil_msb = k[4:0];
      end
    end
    fsc_pil_sh_c = (fsc_pil_msb >= NORM_TOP) ? (fsc_pil_msb - NORM_SHIFT) : 5'd0;
  end

  always @(posedge clk) begin
    fsc_pil_sh_t2 <= fsc_pil_sh_c;
    fsc_pil_i_t2 <= fsc_pil_i_t1;
    fsc_pil_q_t2 <= fsc_pil_q_t1;
    fsc_pil_e_t2 <= fsc_pil_e_t1;
    fsc_pil_epoch_t2 <= fsc_pil_epoch_t1;
    fsc_pil_abs_t2 <= fsc_pil_abs_t1;
  end

  // Shift the sums alike
  // A pair sum is at most the geometric mean of the energies of its two symbols, so after the
  // shift it stays within twice the energy bound and fits NORM_W + 2 signed bits. The bits above
  // are copies of the sign, or zero for the energy.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] fsc_pil_i_sh = fsc_pil_i_t2 >>> fsc_pil_sh_t2;
  wire signed [SUM_W-1:0] fsc_pil_q_sh = fsc_pil_q_t2 >>> fsc_pil_sh_t2;
  wire [SUM_W-1:0] fsc_pil_e_sh = fsc_pil_e_t2 >> fsc_pil_sh_t2;
  // verilator lint_on UNUSEDSIGNAL
  reg fsc_pil_v_t3;
  reg signed [NORM_W+1:0] fsc_pil_i_t3;
  reg signed [NORM_W+1:0] fsc_pil_q_t3;
  reg [NORM_W-1:0] fsc_pil_e_t3;
  reg [1:0] fsc_pil_epoch_t3;
  reg [POS_W-1:0] fsc_pil_abs_t3;

  always @(posedge clk) begin
    fsc_pil_i_t3 <= fsc_pil_i_sh[NORM_W+1:0];
    fsc_pil_q_t3 <= fsc_pil_q_sh[NORM_W+1:0];
    fsc_pil_e_t3 <= fsc_pil_e_sh[NORM_W-1:0];
    fsc_pil_epoch_t3 <= fsc_pil_epoch_t2;
    fsc_pil_abs_t3 <= fsc_pil_abs_t2;
  end

  // Square the pair sum and the energy
  // Squares are never negative, so their sign bits are dropped
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SQ_W-1:0] fsc_pil_sq_i = fsc_pil_i_t3 * fsc_pil_i_t3;
  wire signed [SQ_W-1:0] fsc_pil_sq_q = fsc_pil_q_t3 * fsc_pil_q_t3;
  // verilator lint_on UNUSEDSIGNAL
  wire [2*NORM_W-1:0] fsc_pil_sq_e = fsc_pil_e_t3 * fsc_pil_e_t3;
  reg fsc_pil_v_t4;
  reg [SQ_W-2:0] fsc_pil_pi_t4;
  reg [SQ_W-2:0] fsc_pil_pq_t4;
  reg [2*NORM_W-1:0] fsc_pil_pe_t4;
  reg [1:0] fsc_pil_epoch_t4;
  reg [POS_W-1:0] fsc_pil_abs_t4;

  always @(posedge clk) begin
    fsc_pil_pi_t4 <= fsc_pil_sq_i[SQ_W-2:0];
    fsc_pil_pq_t4 <= fsc_pil_sq_q[SQ_W-2:0];
    fsc_pil_pe_t4 <= fsc_pil_sq_e;
    fsc_pil_epoch_t4 <= fsc_pil_epoch_t3;
    fsc_pil_abs_t4 <= fsc_pil_abs_t3;
  end

  // Add the squared parts
  reg fsc_pil_v_t5;
  reg [SQ_W-1:0] fsc_pil_pw_t5;
  reg [2*NORM_W-1:0] fsc_pil_pe_t5;
  reg [1:0] fsc_pil_epoch_t5;
  reg [POS_W-1:0] fsc_pil_abs_t5;

  always @(posedge clk) begin
    fsc_pil_pw_t5 <= {1'b0, fsc_pil_pi_t4} + {1'b0, fsc_pil_pq_t4};
    fsc_pil_pe_t5 <= fsc_pil_pe_t4;
    fsc_pil_epoch_t5 <= fsc_pil_epoch_t4;
    fsc_pil_abs_t5 <= fsc_pil_abs_t4;
  end

  // Pass when 5 |D|^2 >= 2 E^2, a pair sum of at least 0.63 times the energy
  wire [SQ_W+2:0] fsc_pil_lhs = {1'b0, fsc_pil_pw_t5, 2'b00} + {3'b000, fsc_pil_pw_t5};
  wire [SQ_W+2:0] fsc_pil_rhs = {{(SQ_W + 2 - 2 * NORM_W) {1'b0}}, fsc_pil_pe_t5, 1'b0};
  wire fsc_pil_pass_c = fsc_pil_lhs >= fsc_pil_rhs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_pil_v_t1  <= 1'b0;
      fsc_pil_v_t2  <= 1'b0;
      fsc_pil_v_t3  <= 1'b0;
      fsc_pil_v_t4  <= 1'b0;
      fsc_pil_v_t5  <= 1'b0;
      fsc_pil_valid <= 1'b0;
      fsc_pil_pass  <= 1'b0;
      fsc_pil_epoch <= 2'd0;
      fsc_pil_abs   <= {POS_W{1'b0}};
    end else begin
      fsc_pil_v_t1  <= fsc_pil_end_c && (fsc_pil_run_n >= PAIR_MIN);
      fsc_pil_v_t2  <= fsc_pil_v_t1;
      fsc_pil_v_t3  <= fsc_pil_v_t2;
      fsc_pil_v_t4  <= fsc_pil_v_t3;
      fsc_pil_v_t5  <= fsc_pil_v_t4;
      fsc_pil_valid <= fsc_pil_v_t5;
      fsc_pil_pass  <= fsc_pil_pass_c;
      fsc_pil_epoch <= fsc_pil_epoch_t5;
      fsc_pil_abs   <= fsc_pil_abs_t5;
    end
  end

endmodule
