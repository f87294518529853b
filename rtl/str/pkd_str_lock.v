// Timing lock detector

module pkd_str_lock #(
    parameter integer LANES = 4,
    parameter integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                str_restart,
    input  wire [         3:0] str_lock_span,
    input  wire [         7:0] str_lock_on,
    input  wire [         7:0] str_lock_off,
    input  wire [   CNT_W-1:0] str_out_cnt,
    input  wire [LANES*16-1:0] str_out_i,
    input  wire [LANES*16-1:0] str_out_q,
    input  wire [   LANES-1:0] str_out_tag,
    input  wire [   LANES-1:0] str_out_mid,
    output reg                 str_lock,
    output reg  [        31:0] str_energy_on,
    output reg  [        31:0] str_energy_mid,
    output reg  [         7:0] str_spans
);

  localparam integer EN_W = 16;
  localparam integer ACC_W = 32;
  localparam integer PAIR_W = 17;
  localparam integer PAIRS = (LANES + 1) / 2;

  integer k;

  // Square every item
  reg [31:0] str_sq_i_l1[0:LANES-1];
  reg [31:0] str_sq_q_l1[0:LANES-1];
  reg [CNT_W-1:0] str_cnt_l1;
  reg [LANES-1:0] str_mid_l1;
  reg [LANES-1:0] str_tag_l1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_cnt_l1 <= {CNT_W{1'b0}};
    end else begin
      str_cnt_l1 <= str_out_cnt;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_sq_i_l1[k] <= $signed(str_out_i[16*k+:16]) * $signed(str_out_i[16*k+:16]);
      str_sq_q_l1[k] <= $signed(str_out_q[16*k+:16]) * $signed(str_out_q[16*k+:16]);
    end
    str_mid_l1 <= str_out_mid;
    str_tag_l1 <= str_out_tag;
  end

  reg [EN_W-1:0] str_en_l2[0:LANES-1];
  reg [CNT_W-1:0] str_cnt_l2;
  reg [LANES-1:0] str_mid_l2;
  reg [LANES-1:0] str_tag_l2;
  reg [31:0] str_sq_sum_v[0:LANES-1];

  // The low half of the energy is dropped by design
  // verilator lint_off UNUSEDSIGNAL
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_sq_sum_v[k] = str_sq_i_l1[k] + str_sq_q_l1[k];
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_cnt_l2 <= {CNT_W{1'b0}};
    end else begin
      str_cnt_l2 <= str_cnt_l1;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      str_en_l2[k] <= str_sq_sum_v[k][31:16];
    end
    str_mid_l2 <= str_mid_l1;
    str_tag_l2 <= str_tag_l1;
  end

  // Pair each midpoint with its on-time item
  reg [EN_W-1:0] str_en_last;
  reg str_en_last_tag;
  reg str_en_last_ok;
  reg [PAIR_W+1:0] str_pair_on_v;
  reg [PAIR_W+1:0] str_pair_mid_v;
  reg [CNT_W-1:0] str_pair_n_v;
  reg [PAIR_W+1:0] str_pair_on_l3;
  reg [PAIR_W+1:0] str_pair_mid_l3;
  reg [CNT_W-1:0] str_pair_n_l3;
  reg str_on_bad;

  reg [EN_W-1:0] str_pair_on_lane_v[0:LANES-1];
  reg [EN_W-1:0] str_pair_mid_lane_v[0:LANES-1];
  reg [EN_W:0] str_half_on_v[0:PAIRS-1];
  reg [EN_W:0] str_half_mid_v[0:PAIRS-1];

  always @(*) begin
    str_pair_n_v = {CNT_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (k >= 1) begin
        str_on_bad = str_tag_l2[k-1];
      end else begin
        str_on_bad = str_en_last_tag || !str_en_last_ok;
      end
      if ((k < str_cnt_l2) && str_mid_l2[k] && !str_tag_l2[k] && !str_on_bad) begin
        str_pair_mid_lane_v[k] = str_en_l2[k];
        str_pair_on_lane_v[k]  = (k >= 1) ? str_en_l2[(k>=1)?k-1 : 0] : str_en_last;
        str_pair_n_v           = str_pair_n_v + 1'b1;
      end else begin
        str_pair_mid_lane_v[k] = {EN_W{1'b0}};
        str_pair_on_lane_v[k]  = {EN_W{1'b0}};
      end
    end
    for (k = 0; k < PAIRS; k = k + 1) begin
      if (2 * k + 1 < LANES) begin
        str_half_on_v[k] = {1'b0, str_pair_on_lane_v[2*k]} +
            {1'b0, str_pair_on_lane_v[(2*k+1<LANES)?2*k+1:0]};
        str_half_mid_v[k] = {1'b0, str_pair_mid_lane_v[2*k]} +
            {1'b0, str_pair_mid_lane_v[(2*k+1<LANES)?2*k+1:0]};
      end else begin
        str_half_on_v[k]  = {1'b0, str_pair_on_lane_v[2*k]};
        str_half_mid_v[k] = {1'b0, str_pair_mid_lane_v[2*k]};
      end
    end
    str_pair_on_v  = {(PAIR_W + 2) {1'b0}};
    str_pair_mid_v = {(PAIR_W + 2) {1'b0}};
    for (k = 0; k < PAIRS; k = k + 1) begin
      str_pair_on_v  = str_pair_on_v + {{(PAIR_W + 1 - EN_W) {1'b0}}, str_half_on_v[k]};
      str_pair_mid_v = str_pair_mid_v + {{(PAIR_W + 1 - EN_W) {1'b0}}, str_half_mid_v[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_en_last_ok <= 1'b0;
      str_pair_n_l3  <= {CNT_W{1'b0}};
    end else if (str_restart) begin
      str_en_last_ok <= 1'b0;
      str_pair_n_l3  <= {CNT_W{1'b0}};
    end else begin
      str_pair_n_l3 <= str_pair_n_v;
      if (str_cnt_l2 != {CNT_W{1'b0}}) begin
        str_en_last_ok <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    str_pair_on_l3  <= str_pair_on_v;
    str_pair_mid_l3 <= str_pair_mid_v;
    if (str_cnt_l2 != {CNT_W{1'b0}}) begin
      str_en_last     <= str_en_l2[str_cnt_l2-1];
      str_en_last_tag <= str_tag_l2[str_cnt_l2-1];
    end
  end

  // Accumulate over the lock span
  reg [ACC_W-1:0] str_acc_on;
  reg [ACC_W-1:0] str_acc_mid;
  reg [PAIR_W-1:0] str_acc_pairs;
  reg str_eval_l4;
  wire [ACC_W-1:0] str_acc_on_next = str_acc_on + {{(ACC_W - PAIR_W - 2) {1'b0}}, str_pair_on_l3};
  wire [ACC_W-1:0] str_acc_mid_next = str_acc_mid + {{(ACC_W - PAIR_W - 2) {1'b0}}, str_pair_mid_l3};
  wire [PAIR_W-1:0] str_acc_pairs_next = str_acc_pairs + {{(PAIR_W - CNT_W) {1'b0}}, str_pair_n_l3};
  wire [PAIR_W-1:0] str_span_pairs = {{(PAIR_W - 1) {1'b0}}, 1'b1} << str_lock_span;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_acc_on     <= {ACC_W{1'b0}};
      str_acc_mid    <= {ACC_W{1'b0}};
      str_acc_pairs  <= {PAIR_W{1'b0}};
      str_eval_l4    <= 1'b0;
      str_energy_on  <= {ACC_W{1'b0}};
      str_energy_mid <= {ACC_W{1'b0}};
    end else if (str_restart) begin
      str_acc_on     <= {ACC_W{1'b0}};
      str_acc_mid    <= {ACC_W{1'b0}};
      str_acc_pairs  <= {PAIR_W{1'b0}};
      str_eval_l4    <= 1'b0;
      str_energy_on  <= {ACC_W{1'b0}};
      str_energy_mid <= {ACC_W{1'b0}};
    end else if (str_acc_pairs_next >= str_span_pairs) begin
      str_acc_on     <= {ACC_W{1'b0}};
      str_acc_mid    <= {ACC_W{1'b0}};
      str_acc_pairs  <= {PAIR_W{1'b0}};
      str_eval_l4    <= 1'b1;
      str_energy_on  <= str_acc_on_next;
      str_energy_mid <= str_acc_mid_next;
    end else begin
      str_acc_on    <= str_acc_on_next;
      str_acc_mid   <= str_acc_mid_next;
      str_acc_pairs <= str_acc_pairs_next;
      str_eval_l4   <= 1'b0;
    end
  end

  // Scale the on-time energy by the thresholds
  reg signed [ACC_W+8:0] str_diff_l5;
  reg [ACC_W+7:0] str_prod_on_l5;
  reg [ACC_W+7:0] str_prod_off_l5;
  reg str_eval_l5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_eval_l5 <= 1'b0;
    end else begin
      str_eval_l5 <= str_eval_l4 && !str_restart;
    end
  end

  always @(posedge clk) begin
    str_diff_l5     <= $signed({1'b0, str_energy_on, 8'd0}) - $signed({1'b0, str_energy_mid, 8'd0});
    str_prod_on_l5  <= str_energy_on * str_lock_on;
    str_prod_off_l5 <= str_energy_on * str_lock_off;
  end

  // Decide lock with hysteresis
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_lock  <= 1'b0;
      str_spans <= 8'd0;
    end else if (str_restart) begin
      str_lock  <= 1'b0;
      str_spans <= 8'd0;
    end else if (str_eval_l5) begin
      str_spans <= str_spans + 1'b1;
      if (!str_lock && (str_diff_l5 >= $signed({1'b0, str_prod_on_l5}))) begin
        str_lock <= 1'b1;
      end else if (str_lock && (str_diff_l5 < $signed({1'b0, str_prod_off_l5}))) begin
        str_lock <= 1'b0;
      end
    end
  end

endmodule
