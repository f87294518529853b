// Output buffer

module pkd_mf_out #(
    parameter integer LANES = 4,
    parameter integer CNT_W = 3,
    parameter integer PATHS = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                mf_wr_en,
    input  wire [PATHS*16-1:0] mf_wr_re,
    input  wire [PATHS*16-1:0] mf_wr_im,
    input  wire [   PATHS-1:0] mf_wr_tag,
    input  wire                mf_clear,
    output reg  [   CNT_W-1:0] mf_smp_cnt,
    output reg  [LANES*16-1:0] mf_smp_i,
    output reg  [LANES*16-1:0] mf_smp_q,
    output reg  [   LANES-1:0] mf_smp_tag,
    output reg  [         8:0] mf_peak,
    output reg                 mf_ovf,
    output wire                mf_ovf_evt,
    input  wire                mf_stop_enter,
    output wire                mf_stop_busy,
    input  wire                fe_input_idle,
    output reg                 mf_input_idle
);

  localparam integer WORDS = 128 / LANES;
  localparam integer WORD_W = $clog2(WORDS);
  localparam integer ROW_W = WORD_W - 1;
  localparam integer ENTRY_W = 33 * LANES;
  localparam [CNT_W-1:0] FULL_CNT = LANES[CNT_W-1:0];
  localparam [8:0] WORDS_MAX = WORDS[8:0];
  localparam [WORD_W-1:0] TWO_WORDS = 2;
  localparam integer LANE_SHIFT = $clog2(LANES);
  localparam integer QUIET_W = 8;
  localparam [QUIET_W-1:0] QUIET = 8'd128;

  reg  [ WORD_W-1:0] mf_wr_word;
  reg  [ WORD_W-1:0] mf_rd_word;
  reg  [        8:0] mf_words;
  reg                mf_rd_en_s1;
  reg                mf_rd_odd_s1;
  wire               mf_rd_en;
  wire [        8:0] mf_occ;
  wire [        8:0] mf_words_next;
  wire [ENTRY_W-1:0] mf_even_rd;
  wire [ENTRY_W-1:0] mf_odd_rd;
  wire [ENTRY_W-1:0] mf_even_wr;
  wire [ENTRY_W-1:0] mf_odd_wr;
  wire [ENTRY_W-1:0] mf_pick;

  // Pack each half of the burst word as {tags, q, i}
  assign mf_even_wr = {mf_wr_tag[LANES-1:0], mf_wr_im[16*LANES-1:0], mf_wr_re[16*LANES-1:0]};
  assign mf_odd_wr = {
    mf_wr_tag[PATHS-1:LANES], mf_wr_im[16*PATHS-1:16*LANES], mf_wr_re[16*PATHS-1:16*LANES]
  };

  // Drain one word per clock while any is held
  assign mf_rd_en = mf_words != 9'd0;
  assign mf_words_next = mf_words + (mf_wr_en ? 9'd2 : 9'd0) - (mf_rd_en ? 9'd1 : 9'd0);
  assign mf_occ = mf_words << LANE_SHIFT;
  assign mf_ovf_evt = mf_wr_en & (mf_words + 9'd2 > WORDS_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_wr_word   <= {WORD_W{1'b0}};
      mf_rd_word   <= {WORD_W{1'b0}};
      mf_words     <= 9'd0;
      mf_rd_en_s1  <= 1'b0;
      mf_rd_odd_s1 <= 1'b0;
      mf_peak      <= 9'd0;
      mf_ovf       <= 1'b0;
    end else begin
      mf_words     <= mf_words_next;
      mf_rd_en_s1  <= mf_rd_en;
      mf_rd_odd_s1 <= mf_rd_word[0];
      if (mf_wr_en) begin
        mf_wr_word <= mf_wr_word + TWO_WORDS;
      end
      if (mf_rd_en) begin
        mf_rd_word <= mf_rd_word + 1'b1;
      end
      if (mf_clear) begin
        mf_peak <= 9'd0;
        mf_ovf  <= 1'b0;
      end else begin
        if (mf_occ > mf_peak) begin
          mf_peak <= mf_occ;
        end
        if (mf_ovf_evt) begin
          mf_ovf <= 1'b1;
        end
      end
    end
  end

  // Keep both halves of a burst word in one row, so the buffer is one array of over 4,096 bits and
  // maps to a macro, and read the whole row for either half
  pkd_ram_1r1w #(
      .WIDTH (2 * ENTRY_W),
      .DEPTH (1 << ROW_W),
      .ADDR_W(ROW_W)
  ) u_pair (
      .clk        (clk),
      .ram_wr_en  (mf_wr_en),
      .ram_wr_addr(mf_wr_word[WORD_W-1:1]),
      .ram_wr_data({mf_odd_wr, mf_even_wr}),
      .ram_rd_en  (mf_rd_en),
      .ram_rd_addr(mf_rd_word[WORD_W-1:1]),
      .ram_rd_data({mf_odd_rd, mf_even_rd})
  );

  assign mf_pick = mf_rd_odd_s1 ? mf_odd_rd : mf_even_rd;

  // Pass the input-idle flag behind the last word written before it
  // The flag waits until every earlier word has been read and then for QUIET clocks without a read, so
  // that the sequencer can assign the windows of the last symbols before lock falls. A word written
  // after the flag ends the wait at once.
  reg                mf_stop_buf;
  reg  [ WORD_W-1:0] mf_stop_word;
  reg  [QUIET_W-1:0] mf_quiet;
  reg                mf_stop_s1;
  wire               mf_stop_head = mf_stop_buf && (mf_rd_word == mf_stop_word);
  wire               mf_stop_go = mf_stop_head && (mf_rd_en || (mf_quiet == QUIET));

  assign mf_stop_busy = mf_stop_buf || mf_stop_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_stop_buf   <= 1'b0;
      mf_stop_word  <= {WORD_W{1'b0}};
      mf_quiet      <= QUIET;
      mf_stop_s1    <= 1'b0;
      mf_input_idle <= 1'b0;
    end else begin
      if (mf_stop_enter) begin
        mf_stop_buf  <= 1'b1;
        mf_stop_word <= mf_wr_word;
      end else if (mf_stop_go) begin
        mf_stop_buf <= 1'b0;
      end
      if (mf_rd_en) begin
        mf_quiet <= {QUIET_W{1'b0}};
      end else if (mf_quiet != QUIET) begin
        mf_quiet <= mf_quiet + 1'b1;
      end
      mf_stop_s1    <= mf_stop_go;
      mf_input_idle <= mf_stop_s1 || (mf_input_idle && fe_input_idle);
    end
  end

  // Register the outgoing beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_smp_cnt <= {CNT_W{1'b0}};
      mf_smp_tag <= {LANES{1'b0}};
    end else begin
      mf_smp_cnt <= mf_rd_en_s1 ? FULL_CNT : {CNT_W{1'b0}};
      mf_smp_tag <= mf_rd_en_s1 ? mf_pick[32*LANES+:LANES] : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    mf_smp_i <= mf_pick[0+:16*LANES];
    mf_smp_q <= mf_pick[16*LANES+:16*LANES];
  end

endmodule
