// Frequency-domain matched filter

module pkd_mf #(
    parameter integer LANES = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [$clog2(LANES+1)-1:0] dec_smp_cnt,
    input  wire [       LANES*16-1:0] dec_smp_i,
    input  wire [       LANES*16-1:0] dec_smp_q,
    input  wire [          LANES-1:0] dec_smp_tag,
    output wire [$clog2(LANES+1)-1:0] mf_smp_cnt,
    output wire [       LANES*16-1:0] mf_smp_i,
    output wire [       LANES*16-1:0] mf_smp_q,
    output wire [          LANES-1:0] mf_smp_tag,
    input  wire [               31:0] reg_mf_cfg,
    input  wire [               95:0] reg_mf_ctl,
    input  wire [                2:0] reg_mf_ctl_wr,
    output wire [               95:0] mf_stat,
    output wire [                2:0] mf_evt_ovf,
    output wire                       mf_blk,
    input  wire                       reg_cmt_front,
    input  wire                       fe_input_idle,
    output wire                       mf_input_idle
);

  `include "pkd_defs.vh"
  // Shared field tables define more names than one unit uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_mf_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer PATHS = 2 * LANES;
  localparam integer PATH_W = $clog2(PATHS);
  localparam integer POS_W = 8 - PATH_W;
  localparam integer SLOT = 1 << POS_W;

  // Latencies in clocks from the transform input, one less than the pipeline depth
  localparam integer LAT_FFT_M1 = SLOT + 25;
  localparam integer LAT_CMUL = 4;
  localparam integer LAT_OUT_M1 = 2 * SLOT + 55;
  localparam integer COEF_M = LAT_FFT_M1 / SLOT;
  localparam integer COEF_F = LAT_FFT_M1 % SLOT;
  localparam integer OUT_M = LAT_OUT_M1 / SLOT;
  localparam integer OUT_F = LAT_OUT_M1 % SLOT;
  localparam integer RECS = OUT_M + 2;
  localparam integer COEF_EDGE_I = SLOT - COEF_F;
  localparam integer OUT_EDGE_I = SLOT - OUT_F;
  localparam integer CMUL_BACK_I = LAT_CMUL - 1;
  localparam [POS_W-1:0] COEF_EDGE = COEF_EDGE_I[POS_W-1:0];
  localparam [POS_W-1:0] OUT_EDGE = OUT_EDGE_I[POS_W-1:0];
  localparam [POS_W-1:0] CMUL_BACK = CMUL_BACK_I[POS_W-1:0];
  localparam integer LINE_DEPTH = 128 / PATHS;
  localparam integer LINE_W = $clog2(LINE_DEPTH);
  localparam integer LINE2_DELAY = 64 / PATHS;
  localparam integer LINE2_EXT = (LINE2_DELAY >= 32) ? 1 : 0;
  localparam integer LINE2_DEPTH = LINE2_DELAY;
  localparam integer LINE2_W = $clog2(LINE2_DEPTH);
  localparam [LINE2_W-1:0] LINE2_LEAD = 1;
  localparam integer FLIGHT_W = 3;

  // Configuration, the upper bits of the word are reserved
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] mf_cfg_word = reg_mf_cfg;
  // verilator lint_on UNUSEDSIGNAL
  wire [7:0] mf_cfg_delay = mf_cfg_word[PKD_MF_TAG_DELAY_LSB+:PKD_MF_TAG_DELAY_W];
  wire [6:0] mf_cfg_span = mf_cfg_word[PKD_MF_TAG_SPAN_LSB+:PKD_MF_TAG_SPAN_W];
  wire [6:0] mf_span = (mf_cfg_span > 7'd64) ? 7'd64 : mf_cfg_span;
  wire [8:0] mf_shift_raw = {1'b0, mf_cfg_delay} - {2'b00, mf_span};
  wire [ 7:0] mf_shift = mf_shift_raw[8] ? 8'd0 : (mf_shift_raw[7:0] > 8'd128) ? 8'd128 :
                         mf_shift_raw[7:0];
  reg [6:0] mf_span_s1;
  reg [7:0] mf_shift_s1;

  // Block path
  wire mf_page;
  wire mf_page_next;
  wire mf_coef_pend;
  wire [7:0] mf_coef_addr;
  wire mf_pend;
  wire mf_pend_page;
  wire mf_read_busy;
  wire mf_idle;
  wire mf_close;
  wire [POS_W-1:0] mf_fft_pos;
  wire [PATHS*16-1:0] mf_fft_re;
  wire [PATHS*16-1:0] mf_fft_im;
  wire mf_fft_valid;
  wire mf_fft_page;
  wire [127:0] mf_fft_tags;
  wire [POS_W-1:0] mf_spec_pos;
  wire [PATHS*16-1:0] mf_spec_re;
  wire [PATHS*16-1:0] mf_spec_im;
  wire [PATHS*16-1:0] mf_coef_c;
  wire [PATHS*16-1:0] mf_coef_d;
  reg [PATHS*16-1:0] mf_spec_re_s1;
  reg [PATHS*16-1:0] mf_spec_im_s1;
  reg [POS_W-1:0] mf_prod_pos;
  wire [PATHS*16-1:0] mf_prod_re;
  wire [PATHS*16-1:0] mf_prod_im;
  wire [POS_W-1:0] mf_time_pos;
  wire [PATHS*16-1:0] mf_time_re;
  wire [PATHS*16-1:0] mf_time_im;

  // Stage 1 feedback lines of both transforms
  reg [LINE_W-1:0] mf_line_ptr;
  wire [PATHS*32-1:0] mf_fft_line_wr;
  wire [PATHS*32-1:0] mf_fft_line_rd;
  wire [PATHS*32-1:0] mf_ifft_line_wr;
  wire [PATHS*32-1:0] mf_ifft_line_rd;
  wire [PATHS*32-1:0] mf_fft_line2_wr;
  wire [PATHS*32-1:0] mf_fft_line2_rd;
  wire [PATHS*32-1:0] mf_ifft_line2_wr;
  wire [PATHS*32-1:0] mf_ifft_line2_rd;

  // Block records, index k holds the block that entered the transform k + 1 slots ago
  reg [RECS-1:0] mf_rec_valid;
  reg [RECS-1:0] mf_rec_page;
  reg [128*RECS-1:0] mf_rec_tags;
  wire mf_coef_late = (mf_spec_pos >= COEF_EDGE);
  wire mf_out_late = (mf_time_pos >= OUT_EDGE);
  wire mf_coef_page = mf_coef_late ? mf_rec_page[COEF_M+1] : mf_rec_page[COEF_M];
  wire mf_out_valid = mf_out_late ? mf_rec_valid[OUT_M+1] : mf_rec_valid[OUT_M];
  wire [127:0] mf_out_tags = mf_out_late ? mf_rec_tags[128*(OUT_M+1)+:128] :
                             mf_rec_tags[128*OUT_M+:128];
  wire mf_out_kept = mf_time_pos[POS_W-1];
  wire [POS_W-2:0] mf_out_row = mf_time_pos[POS_W-2:0];
  wire mf_out_wr = mf_out_valid & mf_out_kept;
  wire [PATHS-1:0] mf_out_tag = mf_out_tags[PATHS*mf_out_row+:PATHS];

  // Blocks in flight and the input-idle flag
  reg [FLIGHT_W-1:0] mf_flight;
  reg [FLIGHT_W-1:0] mf_stop_left;
  reg mf_idle_d;
  reg mf_stop_pend;
  wire mf_stop_enter;
  wire mf_stop_busy;

  // Output buffer and status
  wire [8:0] mf_peak;
  wire mf_ovf;
  wire mf_ovf_evt;
  reg [31:0] mf_blocks;
  wire mf_busy;
  reg [32*3-1:0] mf_stat_word;

  integer k;

  // Register the tag controls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_span_s1  <= 7'd64;
      mf_shift_s1 <= 8'd0;
    end else begin
      mf_span_s1  <= mf_span;
      mf_shift_s1 <= mf_shift;
    end
  end

  pkd_mf_in #(
      .LANES(LANES),
      .CNT_W(CNT_W),
      .PATHS(PATHS),
      .POS_W(POS_W)
  ) u_in (
      .clk         (clk),
      .rst_n       (rst_n),
      .dec_smp_cnt (dec_smp_cnt),
      .dec_smp_i   (dec_smp_i),
      .dec_smp_q   (dec_smp_q),
      .dec_smp_tag (dec_smp_tag),
      .mf_tag_span (mf_span_s1),
      .mf_tag_shift(mf_shift_s1),
      .mf_page_next(mf_page_next),
      .mf_idle     (mf_idle),
      .mf_blk      (mf_blk),
      .mf_close    (mf_close),
      .mf_pend     (mf_pend),
      .mf_pend_page(mf_pend_page),
      .mf_read_busy(mf_read_busy),
      .mf_fft_pos  (mf_fft_pos),
      .mf_fft_re   (mf_fft_re),
      .mf_fft_im   (mf_fft_im),
      .mf_fft_valid(mf_fft_valid),
      .mf_fft_page (mf_fft_page),
      .mf_fft_tags (mf_fft_tags)
  );

  // Shift the block records at every slot start of the transform input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_rec_valid <= {RECS{1'b0}};
      mf_rec_page  <= {RECS{1'b0}};
    end else if (mf_fft_pos == {POS_W{1'b0}}) begin
      mf_rec_valid <= {mf_rec_valid[RECS-2:0], mf_fft_valid};
      mf_rec_page  <= {mf_rec_page[RECS-2:0], mf_fft_page};
    end
  end

  always @(posedge clk) begin
    if (mf_fft_pos == {POS_W{1'b0}}) begin
      mf_rec_tags[127:0]   <= 128'd0;
      mf_rec_tags[255:128] <= mf_fft_tags;
      for (k = 2; k < RECS; k = k + 1) begin
        mf_rec_tags[128*k+:128] <= mf_rec_tags[128*(k-1)+:128];
      end
    end
  end

  assign mf_idle = ~|mf_rec_valid;

  // Keep the distance-128 lines of both transforms in one RAM
  // Together they are over 4,096 bits, so they map to a macro instead of 8,192 flip-flops. Both lines
  // advance every clock, so one pointer serves both. The word read at pointer + 1 arrives one clock later,
  // exactly LINE_DEPTH clocks after it was written.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_line_ptr <= {LINE_W{1'b0}};
    end else begin
      mf_line_ptr <= mf_line_ptr + 1'b1;
    end
  end

  pkd_ram_1r1w #(
      .WIDTH (64 * PATHS),
      .DEPTH (LINE_DEPTH),
      .ADDR_W(LINE_W)
  ) u_line (
      .clk        (clk),
      .ram_wr_en  (1'b1),
      .ram_wr_addr(mf_line_ptr),
      .ram_wr_data({mf_ifft_line_wr, mf_fft_line_wr}),
      .ram_rd_en  (1'b1),
      .ram_rd_addr(mf_line_ptr + 1'b1),
      .ram_rd_data({mf_ifft_line_rd, mf_fft_line_rd})
  );

  // Keep the distance-64 lines of both transforms in one RAM where they are long
  // The read runs one word ahead of the write, so with the read register the delay is LINE2_DELAY.
  generate
    if (LINE2_EXT != 0) begin : g_line2
      reg [LINE2_W-1:0] mf_line2_wr_ptr;
      reg [LINE2_W-1:0] mf_line2_rd_ptr;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mf_line2_wr_ptr <= {LINE2_W{1'b0}};
          mf_line2_rd_ptr <= LINE2_LEAD;
        end else begin
          mf_line2_wr_ptr <= mf_line2_wr_ptr + 1'b1;
          mf_line2_rd_ptr <= mf_line2_rd_ptr + 1'b1;
        end
      end

      pkd_ram_1r1w #(
          .WIDTH (64 * PATHS),
          .DEPTH (LINE2_DEPTH),
          .ADDR_W(LINE2_W)
      ) u_line2 (
          .clk        (clk),
          .ram_wr_en  (1'b1),
          .ram_wr_addr(mf_line2_wr_ptr),
          .ram_wr_data({mf_ifft_line2_wr, mf_fft_line2_wr}),
          .ram_rd_en  (1'b1),
          .ram_rd_addr(mf_line2_rd_ptr),
          .ram_rd_data({mf_ifft_line2_rd, mf_fft_line2_rd})
      );
    end else begin : g_line2_flop
      // The transforms keep their own distance-64 lines
      // verilator lint_off UNUSEDSIGNAL
      wire [PATHS*64-1:0] mf_line2_idle = {mf_ifft_line2_wr, mf_fft_line2_wr};
      // verilator lint_on UNUSEDSIGNAL

      assign mf_fft_line2_rd  = {PATHS * 32{1'b0}};
      assign mf_ifft_line2_rd = {PATHS * 32{1'b0}};
    end
  endgenerate

  pkd_mf_fft #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .LINE2_EXT(LINE2_EXT)
  ) u_fft (
      .clk        (clk),
      .rst_n      (rst_n),
      .mf_pos_in  (mf_fft_pos),
      .mf_re_in   (mf_fft_re),
      .mf_im_in   (mf_fft_im),
      .mf_line_wr (mf_fft_line_wr),
      .mf_line_rd (mf_fft_line_rd),
      .mf_line2_wr(mf_fft_line2_wr),
      .mf_line2_rd(mf_fft_line2_rd),
      .mf_pos_out (mf_spec_pos),
      .mf_re_out  (mf_spec_re),
      .mf_im_out  (mf_spec_im)
  );

  pkd_mf_coef #(
      .PATHS(PATHS),
      .POS_W(POS_W)
  ) u_coef (
      .clk          (clk),
      .rst_n        (rst_n),
      .mf_addr_wr   (reg_mf_ctl_wr[PKD_MF_COEF_ADDR_WORD]),
      .mf_addr_value(reg_mf_ctl[PKD_MF_COEF_ADDR_LSB+:PKD_MF_COEF_ADDR_W]),
      .mf_data_wr   (reg_mf_ctl_wr[PKD_MF_COEF_DATA_WORD]),
      .mf_data_value(reg_mf_ctl[PKD_MF_COEF_I_LSB+:32]),
      .reg_cmt_front(reg_cmt_front),
      .mf_rd_page   (mf_coef_page),
      .mf_rd_pos    (mf_spec_pos),
      .mf_page      (mf_page),
      .mf_page_next (mf_page_next),
      .mf_pend      (mf_coef_pend),
      .mf_addr      (mf_coef_addr),
      .mf_coef_c    (mf_coef_c),
      .mf_coef_d    (mf_coef_d)
  );

  // Align the spectrum with the coefficient read
  always @(posedge clk) begin
    mf_spec_re_s1 <= mf_spec_re;
    mf_spec_im_s1 <= mf_spec_im;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_prod_pos <= {POS_W{1'b0}};
    end else begin
      mf_prod_pos <= mf_spec_pos - CMUL_BACK;
    end
  end

  genvar path;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path
      pkd_mf_cmul3 #(
          .SHIFT(PKD_MF_COEF_FRAC)
      ) u_cmul (
          .clk      (clk),
          .mf_a_in  (mf_spec_re_s1[16*path+:16]),
          .mf_b_in  (mf_spec_im_s1[16*path+:16]),
          .mf_c_in  (mf_coef_c[16*path+:16]),
          .mf_d_in  (mf_coef_d[16*path+:16]),
          .mf_re_out(mf_prod_re[16*path+:16]),
          .mf_im_out(mf_prod_im[16*path+:16])
      );
    end
  endgenerate

  pkd_mf_ifft #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .LINE2_EXT(LINE2_EXT)
  ) u_ifft (
      .clk        (clk),
      .rst_n      (rst_n),
      .mf_pos_in  (mf_prod_pos),
      .mf_re_in   (mf_prod_re),
      .mf_im_in   (mf_prod_im),
      .mf_line_wr (mf_ifft_line_wr),
      .mf_line_rd (mf_ifft_line_rd),
      .mf_line2_wr(mf_ifft_line2_wr),
      .mf_line2_rd(mf_ifft_line2_rd),
      .mf_pos_out (mf_time_pos),
      .mf_re_out  (mf_time_re),
      .mf_im_out  (mf_time_im)
  );

  pkd_mf_out #(
      .LANES(LANES),
      .CNT_W(CNT_W),
      .PATHS(PATHS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .mf_wr_en     (mf_out_wr),
      .mf_wr_re     (mf_time_re),
      .mf_wr_im     (mf_time_im),
      .mf_wr_tag    (mf_out_tag),
      .mf_clear     (reg_mf_ctl_wr[PKD_MF_CLEAR_WORD] & reg_mf_ctl[PKD_MF_CLEAR_LSB]),
      .mf_smp_cnt   (mf_smp_cnt),
      .mf_smp_i     (mf_smp_i),
      .mf_smp_q     (mf_smp_q),
      .mf_smp_tag   (mf_smp_tag),
      .mf_peak      (mf_peak),
      .mf_ovf       (mf_ovf),
      .mf_ovf_evt   (mf_ovf_evt),
      .mf_stop_enter(mf_stop_enter),
      .mf_stop_busy (mf_stop_busy),
      .fe_input_idle(fe_input_idle),
      .mf_input_idle(mf_input_idle)
  );

  // Count finished blocks
  wire mf_done = mf_out_wr && (mf_time_pos == {POS_W{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_blocks <= 32'd0;
    end else if (mf_done) begin
      mf_blocks <= mf_blocks + 32'd1;
    end
  end

  // Count the blocks closed and not yet written to the output buffer
  wire [FLIGHT_W-1:0] mf_flight_next = mf_flight + {{(FLIGHT_W - 1) {1'b0}}, mf_close} -
      {{(FLIGHT_W - 1) {1'b0}}, mf_done};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_flight <= {FLIGHT_W{1'b0}};
    end else begin
      mf_flight <= mf_flight_next;
    end
  end

  // Hold the input-idle flag until the blocks closed before the stop are written
  // No sample reaches the filter while the front end reports an idle input, so the blocks in flight
  // at the rise are exactly those of the samples before the stop. A rise while an earlier flag is
  // still on its way joins that flag.
  wire mf_stop_take = fe_input_idle && !mf_idle_d && !mf_stop_pend && !mf_stop_busy;
  assign mf_stop_enter = mf_stop_pend && (mf_stop_left == {FLIGHT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_idle_d    <= 1'b0;
      mf_stop_pend <= 1'b0;
      mf_stop_left <= {FLIGHT_W{1'b0}};
    end else begin
      mf_idle_d <= fe_input_idle;
      if (mf_stop_take) begin
        mf_stop_pend <= 1'b1;
        mf_stop_left <= mf_flight_next;
      end else if (mf_stop_enter) begin
        mf_stop_pend <= 1'b0;
      end else if (mf_stop_pend && mf_done) begin
        mf_stop_left <= mf_stop_left - 1'b1;
      end
    end
  end

  // Flag a shadow page that a block in flight still reads
  assign mf_busy = mf_read_busy | (mf_pend & (mf_pend_page != mf_page)) |
                   (|(mf_rec_valid[COEF_M+1:0] & ~(mf_rec_page[COEF_M+1:0] ^ {(COEF_M+2){~mf_page}})));

  // Assemble the status words
  always @(*) begin
    mf_stat_word = {32 * PKD_MF_STAT_WORDS{1'b0}};
    mf_stat_word[PKD_MF_PAGE_LSB] = mf_page;
    mf_stat_word[PKD_MF_BUSY_LSB] = mf_busy;
    mf_stat_word[PKD_MF_PEND_LSB] = mf_coef_pend;
    mf_stat_word[PKD_MF_OVF_LSB] = mf_ovf;
    mf_stat_word[PKD_MF_ADDR_LSB+:PKD_MF_ADDR_W] = mf_coef_addr;
    mf_stat_word[PKD_MF_PEAK_LSB+:PKD_MF_PEAK_W] = mf_peak;
    mf_stat_word[PKD_MF_BLOCKS_LSB+:PKD_MF_BLOCKS_W] = mf_blocks;
  end

  assign mf_stat    = mf_stat_word;
  assign mf_evt_ovf = {2'b00, mf_ovf_evt};

endmodule
