// Sequencer input registers, quantizer and symbol pairing

module pkd_seq_pair (
    clk,
    rst_n,
    fsc_t2_cnt,
    fsc_t2_i,
    fsc_t2_q,
    fsc_t2_tag,
    fsc_t2_mid,
    fsc_t2_slip,
    fsc_t2_type,
    fsc_t2_pos,
    fsc_t2_desc,
    fsc_lock,
    cfg_qshift,
    seq_sym_vld_s2,
    seq_sym_smp_s2,
    seq_sym_tag_s2,
    seq_sym_slip_s2,
    seq_sym_type_s2,
    seq_sym_first_s2,
    seq_sym_pos0_s2,
    seq_sym_desc_s2,
    seq_lock_s2,
    seq_lone_untaken,
    seq_lone_desc
);

  parameter integer LANES = 4;

  `include "pkd_defs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer SYM_IN = (LANES > 1) ? LANES / 2 : 1;

  input wire clk;
  input wire rst_n;

  input wire [CNT_W-1:0] fsc_t2_cnt;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_i;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_q;
  input wire [LANES-1:0] fsc_t2_tag;
  input wire [LANES-1:0] fsc_t2_mid;
  input wire [PKD_SLIP_W*LANES-1:0] fsc_t2_slip;
  input wire [PKD_TYPE_W*LANES-1:0] fsc_t2_type;
  input wire [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  input wire [PKD_DESC_IDX_W*LANES-1:0] fsc_t2_desc;
  input wire fsc_lock;
  input wire [3:0] cfg_qshift;

  output reg [SYM_IN-1:0] seq_sym_vld_s2;
  output reg [32*SYM_IN-1:0] seq_sym_smp_s2;
  output reg [2*SYM_IN-1:0] seq_sym_tag_s2;
  output reg [2*SYM_IN-1:0] seq_sym_slip_s2;
  output reg [2*SYM_IN-1:0] seq_sym_type_s2;
  output reg [SYM_IN-1:0] seq_sym_first_s2;
  output reg [SYM_IN-1:0] seq_sym_pos0_s2;
  output reg [4*SYM_IN-1:0] seq_sym_desc_s2;
  output reg seq_lock_s2;
  output reg seq_lone_untaken;
  output reg [3:0] seq_lone_desc;

  // Round half to even and saturate to INT8
  function [7:0] quant;
    input [15:0] value;
    input [3:0] shift;
    reg signed [16:0] wide;
    reg signed [16:0] floor_val;
    reg [15:0] rest;
    reg [15:0] half;
    reg up;
    reg signed [16:0] rounded;
    begin
      wide = {value[15], value};
      floor_val = wide >>> shift;
      rest = value & ((16'd1 << shift) - 16'd1);
      half = (shift == 4'd0) ? 16'd0 : (16'd1 << (shift - 4'd1));
      up = (shift != 4'd0) && ((rest > half) || ((rest == half) && floor_val[0]));
      rounded = floor_val + {16'd0, up};
      if (rounded > 17'sd127) begin
        quant = 8'h7F;
      end else if (rounded < -17'sd128) begin
        quant = 8'h80;
      end else begin
        quant = rounded[7:0];
      end
    end
  endfunction

  // Find the first on-time item of a frame
  // The flywheel steps by 1, by 2 for a skip and by 0 for an insert, so an item opens a frame exactly
  // when its position lies below its step. A skipped position 0 leaves the frame's first item at
  // position 1. A dropped item has lost its step and opens nothing.
  function opens;
    input [PKD_POS_W-1:0] pos;
    input [PKD_SLIP_W-1:0] slip;
    begin
      case (slip)
        PKD_SLIP_NONE: opens = (pos == {PKD_POS_W{1'b0}});
        PKD_SLIP_SKIP: opens = (pos[PKD_POS_W-1:1] == {(PKD_POS_W - 1) {1'b0}});
        default: opens = 1'b0;
      endcase
    end
  endfunction

  // Register the stream
  reg [CNT_W-1:0] seq_cnt_s0;
  reg [PKD_SMP_W*LANES-1:0] seq_i_s0;
  reg [PKD_SMP_W*LANES-1:0] seq_q_s0;
  reg [LANES-1:0] seq_tag_s0;
  reg [LANES-1:0] seq_mid_s0;
  reg [PKD_SLIP_W*LANES-1:0] seq_slip_s0;
  reg [PKD_TYPE_W*LANES-1:0] seq_type_s0;
  reg [LANES-1:0] seq_first_s0;
  reg [LANES-1:0] seq_pos0_s0;
  reg [PKD_DESC_IDX_W*LANES-1:0] seq_desc_s0;
  reg seq_lock_s0;
  integer lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cnt_s0  <= {CNT_W{1'b0}};
      seq_lock_s0 <= 1'b0;
    end else begin
      seq_cnt_s0  <= fsc_t2_cnt;
      seq_lock_s0 <= fsc_lock;
    end
  end

  always @(posedge clk) begin
    seq_i_s0 <= fsc_t2_i;
    seq_q_s0 <= fsc_t2_q;
    seq_tag_s0 <= fsc_t2_tag;
    seq_mid_s0 <= fsc_t2_mid;
    seq_slip_s0 <= fsc_t2_slip;
    seq_type_s0 <= fsc_t2_type;
    seq_desc_s0 <= fsc_t2_desc;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      seq_first_s0[lane] <= opens(
          fsc_t2_pos[PKD_POS_W*lane+:PKD_POS_W], fsc_t2_slip[PKD_SLIP_W*lane+:PKD_SLIP_W]
      );
      seq_pos0_s0[lane] <= (fsc_t2_pos[PKD_POS_W*lane+:PKD_POS_W] == {PKD_POS_W{1'b0}});
    end
  end

  // Quantize every lane
  reg [CNT_W-1:0] seq_cnt_s1;
  reg [16*LANES-1:0] seq_smp_s1;
  reg [LANES-1:0] seq_tag_s1;
  reg [LANES-1:0] seq_mid_s1;
  reg [PKD_SLIP_W*LANES-1:0] seq_slip_s1;
  reg [PKD_TYPE_W*LANES-1:0] seq_type_s1;
  reg [LANES-1:0] seq_first_s1;
  reg [LANES-1:0] seq_pos0_s1;
  reg [PKD_DESC_IDX_W*LANES-1:0] seq_desc_s1;
  reg seq_lock_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cnt_s1  <= {CNT_W{1'b0}};
      seq_lock_s1 <= 1'b0;
    end else begin
      seq_cnt_s1  <= seq_cnt_s0;
      seq_lock_s1 <= seq_lock_s0;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      seq_smp_s1[16*lane+:8]   <= quant(seq_i_s0[PKD_SMP_W*lane+:PKD_SMP_W], cfg_qshift);
      seq_smp_s1[16*lane+8+:8] <= quant(seq_q_s0[PKD_SMP_W*lane+:PKD_SMP_W], cfg_qshift);
    end
    seq_tag_s1   <= seq_tag_s0;
    seq_mid_s1   <= seq_mid_s0;
    seq_slip_s1  <= seq_slip_s0;
    seq_type_s1  <= seq_type_s0;
    seq_first_s1 <= seq_first_s0;
    seq_pos0_s1  <= seq_pos0_s0;
    seq_desc_s1  <= seq_desc_s0;
  end

  // Pair on-time and midpoint items into symbols
  // Every on-time item forms one symbol, because the frame unit counts each one as a frame position.
  // One followed by another on-time item forms it alone, erased with a zero midpoint.
  reg seq_pend_vld;
  reg [15:0] seq_pend_smp;
  reg seq_pend_tag;
  reg [1:0] seq_pend_slip;
  reg [1:0] seq_pend_type;
  reg seq_pend_first;
  reg seq_pend_pos0;
  reg [3:0] seq_pend_desc;
  reg seq_pend_reported;

  wire pair_next_on = (seq_cnt_s0 != {CNT_W{1'b0}}) && !seq_mid_s0[0];

  reg pair_vld;
  reg [15:0] pair_smp;
  reg pair_tag;
  reg [1:0] pair_slip;
  reg [1:0] pair_type;
  reg pair_first;
  reg pair_pos0;
  reg [3:0] pair_desc;
  reg pair_reported;
  integer pair_n;
  reg [SYM_IN-1:0] pair_sym_vld;
  reg [32*SYM_IN-1:0] pair_sym_smp;
  reg [2*SYM_IN-1:0] pair_sym_tag;
  reg [2*SYM_IN-1:0] pair_sym_slip;
  reg [2*SYM_IN-1:0] pair_sym_type;
  reg [SYM_IN-1:0] pair_sym_first;
  reg [SYM_IN-1:0] pair_sym_pos0;
  reg [4*SYM_IN-1:0] pair_sym_desc;

  always @(*) begin
    pair_vld = seq_pend_vld;
    pair_smp = seq_pend_smp;
    pair_tag = seq_pend_tag;
    pair_slip = seq_pend_slip;
    pair_type = seq_pend_type;
    pair_first = seq_pend_first;
    pair_pos0 = seq_pend_pos0;
    pair_desc = seq_pend_desc;
    pair_reported = seq_pend_reported;
    pair_n = 0;
    pair_sym_vld = {SYM_IN{1'b0}};
    pair_sym_smp = {32 * SYM_IN{1'b0}};
    pair_sym_tag = {2 * SYM_IN{1'b0}};
    pair_sym_slip = {2 * SYM_IN{1'b0}};
    pair_sym_type = {2 * SYM_IN{1'b0}};
    pair_sym_first = {SYM_IN{1'b0}};
    pair_sym_pos0 = {SYM_IN{1'b0}};
    pair_sym_desc = {4 * SYM_IN{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < seq_cnt_s1) begin
        // Close the held item, with this midpoint or alone
        if (pair_vld && (pair_n < SYM_IN)) begin
          pair_sym_vld[pair_n] = 1'b1;
          pair_sym_smp[32*pair_n+:32] = {
            seq_mid_s1[lane] ? seq_smp_s1[16*lane+:16] : 16'd0, pair_smp
          };
          pair_sym_tag[2*pair_n+:2] = seq_mid_s1[lane] ? {seq_tag_s1[lane], pair_tag} : 2'b11;
          pair_sym_slip[2*pair_n+:2] = pair_slip;
          pair_sym_type[2*pair_n+:2] = pair_type;
          pair_sym_first[pair_n] = pair_first && !pair_reported;
          pair_sym_pos0[pair_n] = pair_pos0;
          pair_sym_desc[4*pair_n+:4] = pair_desc;
          pair_n = pair_n + 1;
        end
        pair_vld = 1'b0;

        // Hold an on-time item for its midpoint
        if (!seq_mid_s1[lane]) begin
          pair_reported = 1'b0;
          pair_vld = 1'b1;
          pair_smp = seq_smp_s1[16*lane+:16];
          pair_tag = seq_tag_s1[lane];
          pair_slip = seq_slip_s1[2*lane+:2];
          pair_type = seq_type_s1[2*lane+:2];
          pair_first = seq_first_s1[lane];
          pair_pos0 = seq_pos0_s1[lane];
          pair_desc = seq_desc_s1[4*lane+:4];
        end
      end
    end

    // Close the held item alone when the next clock opens with an on-time item
    if (pair_vld && pair_next_on && (pair_n < SYM_IN)) begin
      pair_sym_vld[pair_n] = 1'b1;
      pair_sym_smp[32*pair_n+:32] = {16'd0, pair_smp};
      pair_sym_tag[2*pair_n+:2] = 2'b11;
      pair_sym_slip[2*pair_n+:2] = pair_slip;
      pair_sym_type[2*pair_n+:2] = pair_type;
      pair_sym_first[pair_n] = pair_first && !pair_reported;
      pair_sym_pos0[pair_n] = pair_pos0;
      pair_sym_desc[4*pair_n+:4] = pair_desc;
      pair_vld = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pend_vld <= 1'b0;
    end else begin
      seq_pend_vld <= pair_vld;
    end
  end

  always @(posedge clk) begin
    seq_pend_smp   <= pair_smp;
    seq_pend_tag   <= pair_tag;
    seq_pend_slip  <= pair_slip;
    seq_pend_type  <= pair_type;
    seq_pend_first <= pair_first;
    seq_pend_pos0  <= pair_pos0;
    seq_pend_desc  <= pair_desc;
  end

  // Register the paired symbols

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sym_vld_s2 <= {SYM_IN{1'b0}};
      seq_lock_s2 <= 1'b0;
    end else begin
      seq_sym_vld_s2 <= pair_sym_vld;
      seq_lock_s2 <= seq_lock_s1;
    end
  end

  always @(posedge clk) begin
    seq_sym_smp_s2   <= pair_sym_smp;
    seq_sym_tag_s2   <= pair_sym_tag;
    seq_sym_slip_s2  <= pair_sym_slip;
    seq_sym_type_s2  <= pair_sym_type;
    seq_sym_first_s2 <= pair_sym_first;
    seq_sym_pos0_s2  <= pair_sym_pos0;
    seq_sym_desc_s2  <= pair_sym_desc;
  end

  // Report a frame whose first on-time item still waits for its midpoint when lock falls
  // The frame ends with the lock, and its symbol never forms when the input has stopped. The item
  // is then no longer a frame start, so neither a late midpoint nor lock reports or starts it again.
  wire seq_lock_fall_s1 = seq_lock_s2 && !seq_lock_s1;
  wire pair_lone = seq_lock_fall_s1 && pair_vld && pair_first && !pair_reported &&
      ((pair_sym_vld & pair_sym_first) == {SYM_IN{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pend_reported <= 1'b0;
      seq_lone_untaken <= 1'b0;
      seq_lone_desc <= 4'd0;
    end else begin
      seq_pend_reported <= pair_reported || pair_lone;
      seq_lone_untaken <= pair_lone;
      seq_lone_desc <= pair_desc;
    end
  end

endmodule
