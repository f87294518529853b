// Timing lock detector

module pkd_str_lock #(
    parameter integer LANES = 4,
    parameter integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                str_restart,
    input  wire                str_open_loop,
    input  wire [         3:0] str_lock_span,
    input  wire [         2:0] str_lock_avg,
    input  wire [         7:0] str_lock_on,
    input  wire [         7:0] str_lock_off,
    input  wire [   CNT_W-1:0] str_out_cnt,
    input  wire [LANES*16-1:0] str_out_i,
    input  wire [LANES*16-1:0] str_out_q,
    input  wire [   LANES-1:0] str_out_tag,
    input  wire [   LANES-1:0] str_out_mid,
    input  wire [ 2*LANES-1:0] str_out_slip,
    output reg                 str_lock,
    output reg  [        31:0] str_spread_on,
    output reg  [        31:0] str_spread_mid,
    output reg  [         7:0] str_spans,
    output reg                 str_swap
);

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SMP_W = 16;
  localparam integer DIFF_W = SMP_W + 1;
  localparam integer PROD_W = 2 * SMP_W;
  localparam integer ERR_W = PROD_W + 1;
  localparam integer TERM_W = 16;
  localparam integer TERM_SHIFT = 15;
  localparam integer SUM_W = TERM_W + 2;
  localparam integer ACC_W = 32;
  localparam integer PAIR_W = 17;
  localparam [3:0] SPAN_MIN = 4'd4;
  localparam integer WARM_W = 8;
  localparam [3:0] WARM_LOG = 4'd11;
  localparam integer THR_W = 8;
  localparam integer HALF_W = 16;
  localparam integer MUL_W = HALF_W + THR_W;
  localparam integer CMP_W = ACC_W + THR_W + 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  integer k;

  wire [31:0] str_out_cnt_wide = {{(32 - CNT_W) {1'b0}}, str_out_cnt};
  wire str_out_two = str_out_cnt_wide > 32'd1;

  // Find the two items before every item
  reg [SMP_W-1:0] str_last_i;
  reg [SMP_W-1:0] str_last_q;
  reg str_last_bad;
  reg str_last_mid;
  reg str_last_skip;
  reg [SMP_W-1:0] str_prev_i;
  reg [SMP_W-1:0] str_prev_q;
  reg str_prev_bad;
  reg str_prev_mid;
  reg [SMP_W-1:0] str_c_i_v[0:LANES-1];
  reg [SMP_W-1:0] str_c_q_v[0:LANES-1];
  reg [SMP_W-1:0] str_a_i_v[0:LANES-1];
  reg [SMP_W-1:0] str_a_q_v[0:LANES-1];
  reg [LANES-1:0] str_use_v;
  reg [LANES-1:0] str_skip_v;
  reg str_c_bad;
  reg str_c_mid;
  reg str_c_skip;
  reg str_a_bad;
  reg str_a_mid;

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_skip_v[k] = !str_out_mid[k] && (str_out_slip[2*k+:2] == PKD_SLIP_SKIP);
    end
    for (k = 0; k < LANES; k = k + 1) begin
      if (k >= 1) begin
        str_c_i_v[k] = str_out_i[16*(k-1)+:16];
        str_c_q_v[k] = str_out_q[16*(k-1)+:16];
        str_c_bad    = str_out_tag[k-1];
        str_c_mid    = str_out_mid[k-1];
        str_c_skip   = str_skip_v[k-1];
      end else begin
        str_c_i_v[k] = str_last_i;
        str_c_q_v[k] = str_last_q;
        str_c_bad    = str_last_bad;
        str_c_mid    = str_last_mid;
        str_c_skip   = str_last_skip;
      end
      if (k >= 2) begin
        str_a_i_v[k] = str_out_i[16*(k-2)+:16];
        str_a_q_v[k] = str_out_q[16*(k-2)+:16];
        str_a_bad    = str_out_tag[k-2];
        str_a_mid    = str_out_mid[k-2];
      end else if (k == 1) begin
        str_a_i_v[k] = str_last_i;
        str_a_q_v[k] = str_last_q;
        str_a_bad    = str_last_bad;
        str_a_mid    = str_last_mid;
      end else begin
        str_a_i_v[k] = str_prev_i;
        str_a_q_v[k] = str_prev_q;
        str_a_bad    = str_prev_bad;
        str_a_mid    = str_prev_mid;
      end
      // A skip on the on-time item of the last two means a symbol is missing between them
      str_use_v[k] = (k < str_out_cnt_wide) && !str_out_tag[k] && !str_c_bad && !str_a_bad &&
          (str_out_mid[k] != str_c_mid) && (str_c_mid != str_a_mid) &&
          !(str_out_mid[k] ? str_c_skip : str_skip_v[k]);
    end
  end

  // Carry the last two items into the next clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_last_bad <= 1'b1;
      str_prev_bad <= 1'b1;
    end else if (str_restart) begin
      str_last_bad <= 1'b1;
      str_prev_bad <= 1'b1;
    end else if (str_out_two) begin
      str_last_bad <= str_out_tag[str_out_cnt_wide-1];
      str_prev_bad <= str_out_tag[str_out_cnt_wide-2];
    end else if (str_out_cnt == CNT_ONE) begin
      str_last_bad <= str_out_tag[0];
      str_prev_bad <= str_last_bad;
    end
  end

  always @(posedge clk) begin
    if (str_out_two) begin
      str_last_i    <= str_out_i[16*(str_out_cnt_wide-1)+:16];
      str_last_q    <= str_out_q[16*(str_out_cnt_wide-1)+:16];
      str_last_mid  <= str_out_mid[str_out_cnt_wide-1];
      str_last_skip <= str_skip_v[str_out_cnt_wide-1];
      str_prev_i    <= str_out_i[16*(str_out_cnt_wide-2)+:16];
      str_prev_q    <= str_out_q[16*(str_out_cnt_wide-2)+:16];
      str_prev_mid  <= str_out_mid[str_out_cnt_wide-2];
    end else if (str_out_cnt == CNT_ONE) begin
      str_last_i    <= str_out_i[15:0];
      str_last_q    <= str_out_q[15:0];
      str_last_mid  <= str_out_mid[0];
      str_last_skip <= str_skip_v[0];
      str_prev_i    <= str_last_i;
      str_prev_q    <= str_last_q;
      str_prev_mid  <= str_last_mid;
    end
  end

  // Register the centre item and the halved difference of its neighbours
  reg [LANES-1:0] str_use_l1;
  reg [LANES-1:0] str_mid_l1;
  reg signed [SMP_W-1:0] str_c_i_l1[0:LANES-1];
  reg signed [SMP_W-1:0] str_c_q_l1[0:LANES-1];
  reg signed [SMP_W-1:0] str_d_i_l1[0:LANES-1];
  reg signed [SMP_W-1:0] str_d_q_l1[0:LANES-1];
  // verilator lint_off UNUSEDSIGNAL
  reg signed [DIFF_W-1:0] str_d_i_v[0:LANES-1];
  reg signed [DIFF_W-1:0] str_d_q_v[0:LANES-1];
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_d_i_v[k] = $signed({str_out_i[16*k+15], str_out_i[16*k+:16]}) -
          $signed({str_a_i_v[k][SMP_W-1], str_a_i_v[k]});
      str_d_q_v[k] = $signed({str_out_q[16*k+15], str_out_q[16*k+:16]}) -
          $signed({str_a_q_v[k][SMP_W-1], str_a_q_v[k]});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_use_l1 <= {LANES{1'b0}};
    end else if (str_restart) begin
      str_use_l1 <= {LANES{1'b0}};
    end else begin
      str_use_l1 <= str_use_v;
    end
  end

  always @(posedge clk) begin
    str_mid_l1 <= str_out_mid;
    for (k = 0; k < LANES; k = k + 1) begin
      str_c_i_l1[k] <= str_c_i_v[k];
      str_c_q_l1[k] <= str_c_q_v[k];
      str_d_i_l1[k] <= str_d_i_v[k][DIFF_W-1:1];
      str_d_q_l1[k] <= str_d_q_v[k][DIFF_W-1:1];
    end
  end

  // Multiply the centre by the difference, per component
  reg [LANES-1:0] str_use_l2;
  reg [LANES-1:0] str_mid_l2;
  reg signed [PROD_W-1:0] str_p_i_l2[0:LANES-1];
  reg signed [PROD_W-1:0] str_p_q_l2[0:LANES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_use_l2 <= {LANES{1'b0}};
    end else if (str_restart) begin
      str_use_l2 <= {LANES{1'b0}};
    end else begin
      str_use_l2 <= str_use_l1;
    end
  end

  always @(posedge clk) begin
    str_mid_l2 <= str_mid_l1;
    for (k = 0; k < LANES; k = k + 1) begin
      str_p_i_l2[k] <= str_c_i_l1[k] * str_d_i_l1[k];
      str_p_q_l2[k] <= str_c_q_l1[k] * str_d_q_l1[k];
    end
  end

  // Take the error magnitude, scaled and saturated to 16 bits
  reg [TERM_W-1:0] str_t_on_l3[0:LANES-1];
  reg [TERM_W-1:0] str_t_mid_l3[0:LANES-1];
  reg [CNT_W-1:0] str_n_l3;
  reg [CNT_W-1:0] str_n_v;
  reg [TERM_W-1:0] str_t_v[0:LANES-1];
  // verilator lint_off UNUSEDSIGNAL
  reg signed [ERR_W-1:0] str_e_v[0:LANES-1];
  reg [ERR_W-1:0] str_mag_v[0:LANES-1];
  // verilator lint_on UNUSEDSIGNAL

  // The one's complement stands in for the magnitude, so no negation is needed
  always @(*) begin
    str_n_v = {CNT_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      str_e_v[k] = $signed({str_p_i_l2[k][PROD_W-1], str_p_i_l2[k]}) +
          $signed({str_p_q_l2[k][PROD_W-1], str_p_q_l2[k]});
      str_mag_v[k] = str_e_v[k][ERR_W-1] ? ~str_e_v[k] : str_e_v[k];
      if (str_mag_v[k][ERR_W-2]) begin
        str_t_v[k] = {TERM_W{1'b1}};
      end else begin
        str_t_v[k] = str_mag_v[k][TERM_SHIFT+:TERM_W];
      end
      if (str_use_l2[k] && !str_mid_l2[k]) begin
        str_n_v = str_n_v + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_n_l3 <= {CNT_W{1'b0}};
    end else if (str_restart) begin
      str_n_l3 <= {CNT_W{1'b0}};
    end else begin
      str_n_l3 <= str_n_v;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_t_on_l3[k]  <= (str_use_l2[k] && !str_mid_l2[k]) ? str_t_v[k] : {TERM_W{1'b0}};
      str_t_mid_l3[k] <= (str_use_l2[k] && str_mid_l2[k]) ? str_t_v[k] : {TERM_W{1'b0}};
    end
  end

  // Sum the lanes of one clock
  reg [SUM_W-1:0] str_sum_on_v;
  reg [SUM_W-1:0] str_sum_mid_v;
  reg [SUM_W-1:0] str_sum_on_l4;
  reg [SUM_W-1:0] str_sum_mid_l4;
  reg [CNT_W-1:0] str_n_l4;

  always @(*) begin
    str_sum_on_v  = {SUM_W{1'b0}};
    str_sum_mid_v = {SUM_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      str_sum_on_v  = str_sum_on_v + {{(SUM_W - TERM_W) {1'b0}}, str_t_on_l3[k]};
      str_sum_mid_v = str_sum_mid_v + {{(SUM_W - TERM_W) {1'b0}}, str_t_mid_l3[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_n_l4 <= {CNT_W{1'b0}};
    end else if (str_restart) begin
      str_n_l4 <= {CNT_W{1'b0}};
    end else begin
      str_n_l4 <= str_n_l3;
    end
  end

  always @(posedge clk) begin
    str_sum_on_l4  <= str_sum_on_v;
    str_sum_mid_l4 <= str_sum_mid_v;
  end

  // Accumulate over the lock span
  reg [ACC_W-1:0] str_acc_on;
  reg [ACC_W-1:0] str_acc_mid;
  reg [PAIR_W-1:0] str_acc_pairs;
  reg [ACC_W-1:0] str_span_on_l5;
  reg [ACC_W-1:0] str_span_mid_l5;
  reg str_close_l5;
  wire [ACC_W-1:0] str_acc_on_next = str_acc_on + {{(ACC_W - SUM_W) {1'b0}}, str_sum_on_l4};
  wire [ACC_W-1:0] str_acc_mid_next = str_acc_mid + {{(ACC_W - SUM_W) {1'b0}}, str_sum_mid_l4};
  wire [PAIR_W-1:0] str_acc_pairs_next = str_acc_pairs + {{(PAIR_W - CNT_W) {1'b0}}, str_n_l4};
  wire [3:0] str_span_eff = (str_lock_span < SPAN_MIN) ? SPAN_MIN : str_lock_span;
  wire [PAIR_W-1:0] str_span_pairs = {{(PAIR_W - 1) {1'b0}}, 1'b1} << str_span_eff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_acc_on    <= {ACC_W{1'b0}};
      str_acc_mid   <= {ACC_W{1'b0}};
      str_acc_pairs <= {PAIR_W{1'b0}};
      str_close_l5  <= 1'b0;
    end else if (str_restart) begin
      str_acc_on    <= {ACC_W{1'b0}};
      str_acc_mid   <= {ACC_W{1'b0}};
      str_acc_pairs <= {PAIR_W{1'b0}};
      str_close_l5  <= 1'b0;
    end else if (str_acc_pairs_next >= str_span_pairs) begin
      str_acc_on    <= {ACC_W{1'b0}};
      str_acc_mid   <= {ACC_W{1'b0}};
      str_acc_pairs <= {PAIR_W{1'b0}};
      str_close_l5  <= 1'b1;
    end else begin
      str_acc_on    <= str_acc_on_next;
      str_acc_mid   <= str_acc_mid_next;
      str_acc_pairs <= str_acc_pairs_next;
      str_close_l5  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (str_acc_pairs_next >= str_span_pairs) begin
      str_span_on_l5  <= str_acc_on_next;
      str_span_mid_l5 <= str_acc_mid_next;
    end
  end

  // Find the label swap of the next clock
  localparam integer EVAL_DEPTH = 6;
  reg [EVAL_DEPTH-1:0] str_eval_pipe;
  reg str_swap_l14;
  wire str_swap_next = str_eval_pipe[EVAL_DEPTH-1] && str_swap_l14 && !str_open_loop;

  // Take the averages as they stand after a swap of this clock. A swap applies before a span
  // update that lands in the same clock, so the update starts from the swapped averages.
  wire [ACC_W-1:0] str_base_on = str_swap ? str_spread_mid : str_spread_on;
  wire [ACC_W-1:0] str_base_mid = str_swap ? str_spread_on : str_spread_mid;

  // Scale the span sums and the averages by the averaging shift
  reg str_close_l6;
  reg [ACC_W-1:0] str_in_on_l6;
  reg [ACC_W-1:0] str_in_mid_l6;
  reg [ACC_W-1:0] str_out_on_l6;
  reg [ACC_W-1:0] str_out_mid_l6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_close_l6 <= 1'b0;
    end else if (str_restart) begin
      str_close_l6 <= 1'b0;
    end else begin
      str_close_l6 <= str_close_l5;
    end
  end

  always @(posedge clk) begin
    str_in_on_l6   <= str_span_on_l5 >> str_lock_avg;
    str_in_mid_l6  <= str_span_mid_l5 >> str_lock_avg;
    str_out_on_l6  <= str_base_on >> str_lock_avg;
    str_out_mid_l6 <= str_base_mid >> str_lock_avg;
  end

  // Form the change of each average
  reg str_close_l7;
  reg signed [ACC_W:0] str_step_on_l7;
  reg signed [ACC_W:0] str_step_mid_l7;

  // Exchange the scaled averages when a swap lands after they were taken
  wire str_swap_late = str_swap ^ str_swap_next;
  wire [ACC_W-1:0] str_old_on_l6 = str_swap_late ? str_out_mid_l6 : str_out_on_l6;
  wire [ACC_W-1:0] str_old_mid_l6 = str_swap_late ? str_out_on_l6 : str_out_mid_l6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_close_l7 <= 1'b0;
    end else if (str_restart) begin
      str_close_l7 <= 1'b0;
    end else begin
      str_close_l7 <= str_close_l6;
    end
  end

  always @(posedge clk) begin
    str_step_on_l7  <= $signed({1'b0, str_in_on_l6}) - $signed({1'b0, str_old_on_l6});
    str_step_mid_l7 <= $signed({1'b0, str_in_mid_l6}) - $signed({1'b0, str_old_mid_l6});
  end

  // Update the averages, and count the spans since the run started
  reg [WARM_W-1:0] str_warm;
  reg str_eval_l8;
  // verilator lint_off UNUSEDSIGNAL
  wire [ACC_W:0] str_avg_on_next = $signed({1'b0, str_base_on}) + str_step_on_l7;
  wire [ACC_W:0] str_avg_mid_next = $signed({1'b0, str_base_mid}) + str_step_mid_l7;
  // verilator lint_on UNUSEDSIGNAL
  // Decisions start once 2^WARM_LOG on-time terms have been used, whatever the averaging shift
  wire [WARM_W-1:0] str_warm_need = (str_span_eff >= WARM_LOG) ? {{(WARM_W - 1) {1'b0}}, 1'b1} :
      ({{(WARM_W - 1) {1'b0}}, 1'b1} << (WARM_LOG - str_span_eff));
  wire str_warm_full = &str_warm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_spread_on  <= {ACC_W{1'b0}};
      str_spread_mid <= {ACC_W{1'b0}};
      str_warm       <= {WARM_W{1'b0}};
      str_eval_l8    <= 1'b0;
    end else if (str_restart) begin
      str_spread_on  <= {ACC_W{1'b0}};
      str_spread_mid <= {ACC_W{1'b0}};
      str_warm       <= {WARM_W{1'b0}};
      str_eval_l8    <= 1'b0;
    end else if (str_close_l7) begin
      str_spread_on  <= str_avg_on_next[ACC_W-1:0];
      str_spread_mid <= str_avg_mid_next[ACC_W-1:0];
      str_warm       <= str_warm_full ? str_warm : str_warm + 1'b1;
      str_eval_l8    <= str_warm_full || (str_warm + 1'b1 >= str_warm_need);
    end else if (str_swap) begin
      str_spread_on  <= str_spread_mid;
      str_spread_mid <= str_spread_on;
      str_eval_l8    <= 1'b0;
    end else begin
      str_eval_l8 <= 1'b0;
    end
  end

  // Threshold products, one 16 x 8 multiply per stage
  reg signed [CMP_W-1:0] str_diff_l9;
  reg signed [CMP_W-1:0] str_diff_l10;
  reg signed [CMP_W-1:0] str_diff_l11;
  reg signed [CMP_W-1:0] str_diff_l12;
  reg signed [CMP_W-1:0] str_diff_l13;
  reg [HALF_W-1:0] str_hi_l9;
  reg [HALF_W-1:0] str_lo_l9;
  reg [HALF_W-1:0] str_hi_l10;
  reg [HALF_W-1:0] str_lo_l10;
  reg [HALF_W-1:0] str_hi_l11;
  reg [MUL_W-1:0] str_on_lo_l9;
  reg [MUL_W-1:0] str_on_lo_l10;
  reg [MUL_W-1:0] str_on_hi_l10;
  reg [CMP_W-1:0] str_on_l11;
  reg [MUL_W-1:0] str_off_lo_l11;
  reg [MUL_W-1:0] str_off_lo_l12;
  reg [MUL_W-1:0] str_off_hi_l12;
  reg str_gain_l12;
  reg str_gain_l13;
  reg str_gain_l14;
  reg str_swap_l12;
  reg str_swap_l13;
  reg [CMP_W-1:0] str_off_l13;
  reg str_loss_l14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_eval_pipe <= {EVAL_DEPTH{1'b0}};
    end else if (str_restart) begin
      str_eval_pipe <= {EVAL_DEPTH{1'b0}};
    end else begin
      str_eval_pipe <= {str_eval_pipe[EVAL_DEPTH-2:0], str_eval_l8};
    end
  end

  always @(posedge clk) begin
    str_diff_l9 <= $signed({1'b0, str_spread_mid, 8'd0}) - $signed({1'b0, str_spread_on, 8'd0});
    str_hi_l9 <= str_spread_mid[ACC_W-1:HALF_W];
    str_lo_l9 <= str_spread_mid[HALF_W-1:0];
    str_on_lo_l9 <= str_spread_mid[HALF_W-1:0] * str_lock_on;

    str_diff_l10 <= str_diff_l9;
    str_hi_l10 <= str_hi_l9;
    str_lo_l10 <= str_lo_l9;
    str_on_lo_l10 <= str_on_lo_l9;
    str_on_hi_l10 <= str_hi_l9 * str_lock_on;

    str_diff_l11 <= str_diff_l10;
    str_hi_l11 <= str_hi_l10;
    str_on_l11 <= {1'b0, str_on_hi_l10, 16'd0} + {{(CMP_W - MUL_W) {1'b0}}, str_on_lo_l10};
    str_off_lo_l11 <= str_lo_l10 * str_lock_off;

    str_diff_l12 <= str_diff_l11;
    str_gain_l12 <= str_diff_l11 >= $signed(str_on_l11);
    str_swap_l12 <= str_diff_l11 + $signed(str_on_l11) <= $signed({CMP_W{1'b0}});
    str_off_lo_l12 <= str_off_lo_l11;
    str_off_hi_l12 <= str_hi_l11 * str_lock_off;

    str_diff_l13 <= str_diff_l12;
    str_gain_l13 <= str_gain_l12;
    str_swap_l13 <= str_swap_l12;
    str_off_l13 <= {1'b0, str_off_hi_l12, 16'd0} + {{(CMP_W - MUL_W) {1'b0}}, str_off_lo_l12};

    str_gain_l14 <= str_gain_l13;
    str_swap_l14 <= str_swap_l13;
    str_loss_l14 <= str_diff_l13 < $signed(str_off_l13);
  end

  // Decide lock with hysteresis. A measure at or below -LOCK_ON means the on-time strobes sit more
  // than a quarter symbol off, so the strobe labels swap, which moves the timing by half a symbol,
  // and the averages swap with them. An open loop keeps the strobe sequence of the NCO alone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_lock  <= 1'b0;
      str_spans <= 8'd0;
      str_swap  <= 1'b0;
    end else if (str_restart) begin
      str_lock  <= 1'b0;
      str_spans <= 8'd0;
      str_swap  <= 1'b0;
    end else if (str_eval_pipe[EVAL_DEPTH-1]) begin
      str_spans <= str_spans + 1'b1;
      str_swap  <= str_swap_next;
      if (!str_lock && str_gain_l14) begin
        str_lock <= 1'b1;
      end else if (str_lock && str_loss_l14) begin
        str_lock <= 1'b0;
      end
    end else begin
      str_swap <= 1'b0;
    end
  end

endmodule
