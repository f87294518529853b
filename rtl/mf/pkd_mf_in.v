// Overlap buffer and block read

module pkd_mf_in #(
    parameter integer LANES = 4,
    parameter integer CNT_W = 3,
    parameter integer PATHS = 8,
    parameter integer POS_W = 5
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [   CNT_W-1:0] dec_smp_cnt,
    input  wire [LANES*16-1:0] dec_smp_i,
    input  wire [LANES*16-1:0] dec_smp_q,
    input  wire [   LANES-1:0] dec_smp_tag,
    input  wire [         6:0] mf_tag_span,
    input  wire [         7:0] mf_tag_shift,
    input  wire                mf_page_next,
    input  wire                mf_idle,
    output wire                mf_blk,
    output wire                mf_close,
    output reg                 mf_pend,
    output reg                 mf_pend_page,
    output wire                mf_read_busy,
    output reg  [   POS_W-1:0] mf_fft_pos,
    output reg  [PATHS*16-1:0] mf_fft_re,
    output reg  [PATHS*16-1:0] mf_fft_im,
    output reg                 mf_fft_valid,
    output reg                 mf_fft_page,
    output wire [       127:0] mf_fft_tags
);

  localparam integer PATH_W = $clog2(PATHS);
  localparam integer RING_W = 9;
  localparam integer ROW_W = RING_W - PATH_W;
  localparam integer ENTRY_W = 33;
  localparam integer DIST_W = 8;
  localparam [RING_W-1:0] RING_START = 9'd128;
  localparam [DIST_W-1:0] DIST_MAX = 8'hff;
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer LANE_LAST = LANES - 1;
  localparam [LANE_W-1:0] LANE_MASK = LANE_LAST[LANE_W-1:0];
  localparam integer CMP_W = 4;

  // Registered input beat
  reg     [       CNT_W-1:0] mf_cnt_s0;
  reg     [    LANES*16-1:0] mf_i_s0;
  reg     [    LANES*16-1:0] mf_q_s0;
  reg     [       LANES-1:0] mf_tag_s0;

  // Write side state
  reg     [      RING_W-1:0] mf_wr_ptr;
  reg     [      DIST_W-1:0] mf_dist;
  reg                        mf_blk_d;
  reg                        mf_blk_page;
  reg                        mf_first;
  reg     [             1:0] mf_pend_base;
  reg                        mf_pend_first;
  wire    [      RING_W-1:0] mf_wr_next;

  // Read side state
  reg     [       POS_W-1:0] mf_rd_cnt;
  reg                        mf_slot_valid;
  reg                        mf_slot_page;
  reg                        mf_slot_first;
  reg     [             1:0] mf_slot_base;
  reg                        mf_rd_valid_s1;
  reg                        mf_rd_page_s1;
  reg                        mf_rd_zero_s1;
  reg     [       POS_W-1:0] mf_rd_pos_s1;
  wire                       mf_start;
  wire    [       POS_W-1:0] mf_rd_pos;
  wire                       mf_rd_valid;
  wire                       mf_rd_page;
  wire                       mf_rd_first;
  wire    [             1:0] mf_rd_base;
  wire    [       ROW_W-1:0] mf_rd_row;

  // Per-lane tag distance and window flag
  reg     [DIST_W*LANES-1:0] mf_lane_dist;
  reg     [       LANES-1:0] mf_lane_wide;
  reg     [      DIST_W-1:0] mf_dist_last;

  // Ring banks
  reg     [           255:0] mf_wide_vec;
  reg     [       PATHS-1:0] mf_fft_wide;

  integer                    lane;

  // Register the input beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_cnt_s0 <= {CNT_W{1'b0}};
      mf_tag_s0 <= {LANES{1'b0}};
    end else begin
      mf_cnt_s0 <= dec_smp_cnt;
      mf_tag_s0 <= dec_smp_tag;
    end
  end

  always @(posedge clk) begin
    mf_i_s0 <= dec_smp_i;
    mf_q_s0 <= dec_smp_q;
  end

  // Find block boundaries
  assign mf_wr_next = mf_wr_ptr + {{(RING_W - CNT_W) {1'b0}}, mf_cnt_s0};
  assign mf_close   = mf_wr_ptr[8:7] != mf_wr_next[8:7];
  assign mf_blk     = (mf_cnt_s0 == {CNT_W{1'b0}}) ? (mf_wr_ptr[6:0] == 7'd0) : mf_close;

  // Widen tags forward by twice the span
  always @(*) begin
    mf_lane_dist = {DIST_W * LANES{1'b0}};
    mf_lane_wide = {LANES{1'b0}};
    mf_dist_last = mf_dist;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (mf_tag_s0[lane]) begin
        mf_lane_dist[DIST_W*lane+:DIST_W] = {DIST_W{1'b0}};
      end else if (lane == 0) begin
        mf_lane_dist[DIST_W*lane+:DIST_W] = (mf_dist == DIST_MAX) ? DIST_MAX : mf_dist + 8'd1;
      end else if (mf_lane_dist[DIST_W*(lane-1)+:DIST_W] == DIST_MAX) begin
        mf_lane_dist[DIST_W*lane+:DIST_W] = DIST_MAX;
      end else begin
        mf_lane_dist[DIST_W*lane+:DIST_W] = mf_lane_dist[DIST_W*(lane-1)+:DIST_W] + 8'd1;
      end
      mf_lane_wide[lane] = mf_lane_dist[DIST_W*lane+:DIST_W] <= {mf_tag_span, 1'b0};
      if ({{(CMP_W - CNT_W) {1'b0}}, mf_cnt_s0} > lane[CMP_W-1:0]) begin
        mf_dist_last = mf_lane_dist[DIST_W*lane+:DIST_W];
      end
    end
  end

  // Advance the write side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_wr_ptr     <= RING_START;
      mf_dist       <= DIST_MAX;
      mf_blk_d      <= 1'b1;
      mf_blk_page   <= 1'b0;
      mf_first      <= 1'b1;
      mf_pend       <= 1'b0;
      mf_pend_page  <= 1'b0;
      mf_pend_base  <= 2'd0;
      mf_pend_first <= 1'b0;
    end else begin
      mf_wr_ptr <= mf_wr_next;
      mf_blk_d  <= mf_blk;
      mf_dist   <= mf_dist_last;
      if (mf_blk_d) begin
        mf_blk_page <= mf_page_next;
      end
      if (mf_close) begin
        mf_first      <= 1'b0;
        mf_pend       <= 1'b1;
        mf_pend_page  <= mf_blk_page;
        mf_pend_base  <= {~mf_wr_next[8], mf_wr_next[7]};
        mf_pend_first <= mf_first;
      end else if (mf_start) begin
        mf_pend <= 1'b0;
      end
    end
  end

  // Start a slot on the period, or at once when the transform is empty
  assign mf_start    = (mf_rd_cnt == {POS_W{1'b0}}) |
                       (mf_pend & mf_idle & ~mf_slot_valid & ~mf_rd_valid_s1 & ~mf_fft_valid);
  assign mf_rd_pos = mf_start ? {POS_W{1'b0}} : mf_rd_cnt;
  assign mf_rd_valid = mf_start ? mf_pend : mf_slot_valid;
  assign mf_rd_page = mf_start ? mf_pend_page : mf_slot_page;
  assign mf_rd_first = mf_start ? mf_pend_first : mf_slot_first;
  assign mf_rd_base = mf_start ? mf_pend_base : mf_slot_base;
  assign mf_rd_row = {mf_rd_base, {(ROW_W - 2) {1'b0}}} + {{(ROW_W - POS_W) {1'b0}}, mf_rd_pos};
  assign mf_read_busy = mf_slot_valid | mf_rd_valid_s1 | mf_fft_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_rd_cnt     <= {POS_W{1'b0}};
      mf_slot_valid <= 1'b0;
      mf_slot_page  <= 1'b0;
      mf_slot_first <= 1'b0;
      mf_slot_base  <= 2'd0;
    end else begin
      mf_rd_cnt <= mf_rd_pos + 1'b1;
      if (mf_start) begin
        mf_slot_valid <= mf_pend;
        mf_slot_page  <= mf_pend_page;
        mf_slot_first <= mf_pend_first;
        mf_slot_base  <= mf_pend_base;
      end
    end
  end

  // Follow the read through the ring latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_rd_valid_s1 <= 1'b0;
      mf_rd_page_s1  <= 1'b0;
      mf_rd_zero_s1  <= 1'b1;
      mf_rd_pos_s1   <= {POS_W{1'b0}};
      mf_fft_valid   <= 1'b0;
      mf_fft_page    <= 1'b0;
      mf_fft_pos     <= {POS_W{1'b0}};
    end else begin
      mf_rd_valid_s1 <= mf_rd_valid;
      mf_rd_page_s1  <= mf_rd_page;
      mf_rd_zero_s1  <= ~mf_rd_valid | (mf_rd_first & ~mf_rd_pos[POS_W-1]);
      mf_rd_pos_s1   <= mf_rd_pos;
      mf_fft_valid   <= mf_rd_valid_s1;
      mf_fft_page    <= mf_rd_page_s1;
      mf_fft_pos     <= mf_rd_pos_s1;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < PATHS; bank = bank + 1) begin : g_bank
      localparam [PATH_W-1:0] BANK_ID = bank;
      wire [PATH_W-1:0] mf_lane = BANK_ID - mf_wr_ptr[PATH_W-1:0];
      wire [ROW_W-1:0] mf_wr_row = mf_wr_ptr[RING_W-1:PATH_W] +
                                   {{(ROW_W - 1) {1'b0}}, (mf_lane > ~mf_wr_ptr[PATH_W-1:0])};
      wire mf_wr_en = {{(CMP_W - PATH_W) {1'b0}}, mf_lane} < {{(CMP_W - CNT_W) {1'b0}}, mf_cnt_s0};
      wire [LANE_W-1:0] mf_src = mf_lane[LANE_W-1:0] & LANE_MASK;
      wire [ENTRY_W-1:0] mf_entry = {
        mf_lane_wide[mf_src], mf_q_s0[16*mf_src+:16], mf_i_s0[16*mf_src+:16]
      };
      wire [ENTRY_W-1:0] mf_word;

      pkd_ram_1r1w #(
          .WIDTH (ENTRY_W),
          .DEPTH (1 << ROW_W),
          .ADDR_W(ROW_W)
      ) u_ring (
          .clk        (clk),
          .ram_wr_en  (mf_wr_en),
          .ram_wr_addr(mf_wr_row),
          .ram_wr_data(mf_entry),
          .ram_rd_en  (1'b1),
          .ram_rd_addr(mf_rd_row),
          .ram_rd_data(mf_word)
      );

      // Blank empty slots and the history before the first block
      always @(posedge clk) begin
        mf_fft_re[16*bank+:16] <= mf_rd_zero_s1 ? 16'd0 : mf_word[15:0];
        mf_fft_im[16*bank+:16] <= mf_rd_zero_s1 ? 16'd0 : mf_word[31:16];
      end

      always @(posedge clk) begin
        mf_fft_wide[bank] <= ~mf_rd_zero_s1 & mf_word[32];
      end
    end
  endgenerate

  // Collect the widened tags of the block at the transform input
  always @(posedge clk) begin
    mf_wide_vec[PATHS*mf_fft_pos+:PATHS] <= mf_fft_wide;
  end

  // Delay the widened tags onto the kept half
  assign mf_fft_tags = mf_wide_vec[(8'd128-mf_tag_shift)+:128];

endmodule
