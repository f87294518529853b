// Commit rules on the shadow values

module pkd_regs_rules #(
    parameter integer COLS  = 16,
    parameter integer RULES = 15
) (
    input wire [ 2:0] rule_dec_stages,
    input wire [ 7:0] rule_uw_len,
    input wire [ 3:0] rule_hdr_rep,
    input wire [ 3:0] rule_confirm_n,
    input wire [ 3:0] rule_miss_n,
    input wire [15:0] rule_frame_len,
    input wire [ 7:0] rule_pilot_len,
    input wire [15:0] rule_pilot_spacing,
    input wire [ 6:0] rule_k1,
    input wire [ 1:0] rule_lead_low,
    input wire [ 5:0] rule_step,
    input wire [ 4:0] rule_batch,
    input wire [ 7:0] rule_hyst_enter,
    input wire [ 7:0] rule_hyst_exit,
    input wire [ 7:0] rule_dist_lag,
    input wire [ 1:0] rule_cap_mode,
    input wire [25:0] rule_cap_size,

    output wire [RULES-1:0] rule_front,
    output wire [RULES-1:0] rule_frame,
    output wire [RULES-1:0] rule_seq
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [2:0] DEC_STAGES_MAX = 3'd4;
  localparam [7:0] UW_MIN = PKD_UW_MIN[7:0];
  localparam [7:0] UW_MAX = PKD_UW_MAX[7:0];
  localparam [15:0] FRAME_MIN = PKD_FRAME_MIN[15:0];
  localparam [6:0] K1_MAX = 7'd64;
  localparam [5:0] STEP_MIN = 6'd2;
  localparam [5:0] STEP_MAX = 6'd32;
  localparam [4:0] BATCH_MAX = COLS[4:0];
  localparam [1:0] CAP_MODE_BAD = 2'd3;
  localparam integer PILOT_BLOCKS_N = PKD_PILOT_BLOCKS_PER_COL * COLS;
  localparam [6:0] PILOT_BLOCKS_MAX = PILOT_BLOCKS_N[6:0];

  // Batch size as the sequencer forms it
  wire [4:0] rule_batch_size = ((rule_batch == 5'd0) || (rule_batch > BATCH_MAX)) ? BATCH_MAX : rule_batch;

  // Unique word and header must fit inside the frame
  wire [16:0] rule_hdr_len = {11'd0, rule_hdr_rep, 2'b00};
  wire [16:0] rule_uw_hdr_len = {9'd0, rule_uw_len} + rule_hdr_len;

  // FRONT group
  reg [RULES-1:0] rule_front_bits;
  always @(*) begin
    rule_front_bits = {RULES{1'b0}};
    rule_front_bits[PKD_ERR_FRONT_DEC_STAGES-1] = (rule_dec_stages > DEC_STAGES_MAX);
  end

  // Pilot period times the most pilot blocks, so a frame no longer than it holds no more blocks
  wire [16:0] rule_pilot_period = {1'b0, rule_pilot_spacing} + {9'd0, rule_pilot_len};
  wire [23:0] rule_pilot_reach = rule_pilot_period * PILOT_BLOCKS_MAX;

  // FRAME group, the step rule is added by the commit check
  reg [RULES-1:0] rule_frame_bits;
  always @(*) begin
    rule_frame_bits = {RULES{1'b0}};
    rule_frame_bits[PKD_ERR_FRAME_UW_LEN-1] = (rule_uw_len < UW_MIN) || (rule_uw_len > UW_MAX);
    rule_frame_bits[PKD_ERR_FRAME_HDR_REP-1] = !rule_hdr_rep[0];
    rule_frame_bits[PKD_ERR_FRAME_LEN_MIN-1] = (rule_frame_len < FRAME_MIN);
    rule_frame_bits[PKD_ERR_FRAME_LEN_HDR-1] = ({1'b0, rule_frame_len} <= rule_uw_hdr_len);
    rule_frame_bits[PKD_ERR_FRAME_PILOT-1] = (rule_pilot_len != 8'd0) && (rule_pilot_spacing < 16'd8);
    rule_frame_bits[PKD_ERR_FRAME_CONFIRM-1] = (rule_confirm_n == 4'd0) || (rule_miss_n == 4'd0);
    rule_frame_bits[PKD_ERR_FRAME_PILOT_BLOCKS-1] = (rule_pilot_len != 8'd0) &&
        ({8'd0, rule_frame_len} > rule_pilot_reach);
  end

  // SEQ group, the frame-length rule is added by the commit check
  reg [RULES-1:0] rule_seq_bits;
  always @(*) begin
    rule_seq_bits = {RULES{1'b0}};
    rule_seq_bits[PKD_ERR_SEQ_LEAD-1] = (rule_lead_low != 2'b00);
    rule_seq_bits[PKD_ERR_SEQ_K1-1] = (rule_k1[1:0] != 2'b00) || (rule_k1 == 7'd0) || (rule_k1 > K1_MAX);
    rule_seq_bits[PKD_ERR_SEQ_STEP-1] = rule_step[0] || (rule_step < STEP_MIN) || (rule_step > STEP_MAX);
    rule_seq_bits[PKD_ERR_SEQ_BATCH-1] = (rule_batch > BATCH_MAX);
    rule_seq_bits[PKD_ERR_SEQ_CAP_SIZE-1] = (rule_cap_mode == CAP_MODE_BAD)
        || ((rule_cap_mode != 2'd0) && (rule_cap_size == 26'd0));
    rule_seq_bits[PKD_ERR_SEQ_HYST-1] = (rule_hyst_enter == 8'd0) || (rule_hyst_exit == 8'd0);
    rule_seq_bits[PKD_ERR_SEQ_DIST_LAG-1] = (rule_dist_lag <= {3'd0, rule_batch_size});
  end

  assign rule_front = rule_front_bits;
  assign rule_frame = rule_frame_bits;
  assign rule_seq   = rule_seq_bits;

endmodule
