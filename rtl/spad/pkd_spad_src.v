// Memory-sourced stream reader

module pkd_spad_src (
    clk,
    rst_n,
    spad_src_go,
    spad_src_base,
    spad_src_count,
    spad_src_k1,
    spad_src_step,
    spad_src_arvalid,
    spad_src_araddr,
    spad_src_arlen,
    spad_src_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    spad_src_rready,
    spad_src_valid,
    spad_src_data,
    spad_src_tag,
    spad_src_tail,
    spad_src_last,
    seq_src_ready,
    spad_src_active,
    spad_src_rd_err
);

  `include "pkd_defs.vh"
  `include "pkd_bank.vh"

  localparam integer LINE_W = 26;
  localparam integer WORD_W = 22;
  localparam integer FIFO_N = 32;
  localparam integer FIFO_AW = 5;
  localparam integer BQ_N = 4;
  localparam integer BQ_AW = 2;
  localparam integer LEN_W = 5;

  input wire clk;
  input wire rst_n;

  // Run settings, taken at the start
  input wire spad_src_go;
  input wire [LINE_W-1:0] spad_src_base;
  input wire [15:0] spad_src_count;
  // K1 and STEP are multiples of 4 and 2, so their low bits are not needed
  // verilator lint_off UNUSEDSIGNAL
  input wire [6:0] spad_src_k1;
  input wire [5:0] spad_src_step;
  // verilator lint_on UNUSEDSIGNAL

  // Read requests through the scratchpad's arbiter
  output reg spad_src_arvalid;
  output reg [PKD_MAXI_ADDR_W-1:0] spad_src_araddr;
  output reg [7:0] spad_src_arlen;
  input wire spad_src_arready;

  // Read data of ID 1
  input wire [PKD_MAXI_ID_W-1:0] m_axi_rid;
  input wire [PKD_MAXI_DATA_W-1:0] m_axi_rdata;
  // Only bit 1 of the response marks an error (SLVERR or DECERR)
  // verilator lint_off UNUSEDSIGNAL
  input wire [1:0] m_axi_rresp;
  // verilator lint_on UNUSEDSIGNAL
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire spad_src_rready;

  // Store words to the sequencer
  output wire spad_src_valid;
  output wire [63:0] spad_src_data;
  output wire spad_src_tag;
  output wire spad_src_tail;
  output wire spad_src_last;
  input wire seq_src_ready;
  output reg spad_src_active;
  output reg spad_src_rd_err;

  // Size the run: own-segment words, stream words, words to send and beats to read
  reg [2:0] src_setup;
  reg [15:0] src_count;
  reg [4:0] src_segw;
  reg [4:0] src_k4;
  reg [LINE_W-1:0] src_base;
  reg [WORD_W-1:0] src_own;
  reg [WORD_W-1:0] src_stream;
  reg [WORD_W-1:0] src_total;
  reg [WORD_W-1:0] src_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_setup <= 3'd0;
    end else begin
      src_setup <= {src_setup[1:0], spad_src_go};
    end
  end

  always @(posedge clk) begin
    if (spad_src_go) begin
      src_count <= spad_src_count;
      src_segw  <= spad_src_step[5:1];
      src_k4    <= spad_src_k1[6:2];
      src_base  <= spad_src_base;
    end
    if (src_setup[0]) begin
      src_own <= {{(WORD_W - 16) {1'b0}}, src_count} * {{(WORD_W - 5) {1'b0}}, src_segw};
    end
    if (src_setup[1]) begin
      src_stream <= src_own - {{(WORD_W - 5) {1'b0}}, src_segw} + {{(WORD_W - 5) {1'b0}}, src_k4};
    end
    if (src_setup[2]) begin
      src_total <= (src_own > src_stream) ? src_own : src_stream;
      src_beats <= (src_stream + 1'b1) >> 1;
    end
  end

  // The run is sized in the clock after the last setup stage
  reg src_sized;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_sized <= 1'b0;
    end else if (spad_src_go) begin
      src_sized <= 1'b0;
    end else if (src_setup[2]) begin
      src_sized <= 1'b1;
    end
  end

  // Issue bursts that end at the next 256-byte boundary, only into reserved room
  reg [WORD_W-1:0] src_next_beat;
  reg [5:0] src_rsv;
  reg [BQ_AW:0] src_bq_cnt;
  wire [PKD_MAXI_ADDR_W-1:0] src_next_addr = {src_base, 6'd0}
      + {{(PKD_MAXI_ADDR_W - WORD_W - 4) {1'b0}}, src_next_beat, 4'd0};
  wire [WORD_W-1:0] src_beats_left = src_beats - src_next_beat;
  wire [LEN_W-1:0] src_to_edge = PKD_SPAD_BURST_MAX[LEN_W-1:0] - {1'b0, src_next_addr[7:4]};
  wire src_short = src_beats_left < {{(WORD_W - LEN_W) {1'b0}}, src_to_edge};
  wire [LEN_W-1:0] src_len = src_short ? src_beats_left[LEN_W-1:0] : src_to_edge;
  wire src_issue = spad_src_active && src_sized && !spad_src_arvalid
                 && (src_beats_left != {WORD_W{1'b0}}) && (src_bq_cnt < BQ_N[BQ_AW:0])
                 && ({1'b0, src_rsv} + {2'b00, src_len} <= FIFO_N[6:0]);
  wire src_ar_hs = spad_src_arvalid && spad_src_arready;

  // Beats of this stream
  assign spad_src_rready = spad_src_active;
  wire src_r_hs = spad_src_active && m_axi_rvalid && (m_axi_rid == PKD_MAXI_ID_CAPTURE);
  wire src_r_end = src_r_hs && m_axi_rlast;

  // Bursts in flight, in order, with their error flags
  reg [LEN_W-1:0] src_bq_len[0:BQ_N-1];
  reg [BQ_N-1:0] src_bq_err;
  reg [BQ_N-1:0] src_bq_done;
  reg [BQ_AW-1:0] src_bq_wr;
  reg [BQ_AW-1:0] src_bq_rx;
  reg [BQ_AW-1:0] src_bq_rd;

  // Beat buffer
  reg [FIFO_AW-1:0] src_fwr;
  reg [FIFO_AW-1:0] src_frd;
  wire src_fetch;
  wire [PKD_MAXI_DATA_W-1:0] src_frd_data;

  pkd_ram_1r1w #(
      .WIDTH (PKD_MAXI_DATA_W),
      .DEPTH (FIFO_N),
      .ADDR_W(FIFO_AW)
  ) u_beats (
      .clk        (clk),
      .ram_wr_en  (src_r_hs),
      .ram_wr_addr(src_fwr),
      .ram_wr_data(m_axi_rdata),
      .ram_rd_en  (src_fetch),
      .ram_rd_addr(src_frd),
      .ram_rd_data(src_frd_data)
  );

  // Hand out words, two per beat, then zero words up to the end of the last own segment
  reg [WORD_W-1:0] src_word;
  reg [WORD_W-1:0] src_read;
  reg [LEN_W-1:0] src_rb_used;
  reg src_hb_valid;
  reg src_hb_pend;
  reg src_hb_half;
  reg src_hb_err;
  reg src_pend_err;
  reg [PKD_MAXI_DATA_W-1:0] src_frd_hold;

  always @(posedge clk) begin
    if (src_hb_pend) begin
      src_frd_hold <= src_frd_data;
    end
    if (src_issue) begin
      src_bq_len[src_bq_wr] <= src_len;
    end
  end
  wire src_from_beat = src_word < src_stream;
  wire src_more = spad_src_active && src_sized && (src_word < src_total);
  assign spad_src_valid = src_more && (!src_from_beat || src_hb_valid);
  wire src_take = spad_src_valid && seq_src_ready;
  wire src_beat_end = src_take && src_from_beat && (src_hb_half || (src_word == src_stream - 1'b1));
  wire src_head_done = src_bq_done[src_bq_rd] && (src_bq_cnt != {(BQ_AW + 1) {1'b0}});
  assign src_fetch = spad_src_active && (src_read < src_beats) && src_head_done
                   && ((!src_hb_valid && !src_hb_pend) || src_beat_end) && !src_hb_pend;
  wire src_burst_used = src_fetch && (src_rb_used == src_bq_len[src_bq_rd] - 1'b1);

  assign spad_src_data = src_from_beat ? (src_hb_half ? src_frd_hold[127:64] : src_frd_hold[63:0]) : 64'd0;
  assign spad_src_tag  = src_from_beat && src_hb_err;
  assign spad_src_tail = src_word >= src_own;
  assign spad_src_last = src_word == src_total - 1'b1;


  wire src_finish = spad_src_active && src_sized && (src_word == src_total)
                  && (src_bq_cnt == {(BQ_AW + 1) {1'b0}}) && !spad_src_arvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_src_active  <= 1'b0;
      spad_src_rd_err  <= 1'b0;
      spad_src_arvalid <= 1'b0;
      spad_src_araddr  <= {PKD_MAXI_ADDR_W{1'b0}};
      spad_src_arlen   <= 8'd0;
      src_next_beat    <= {WORD_W{1'b0}};
      src_rsv          <= 6'd0;
      src_bq_cnt       <= {(BQ_AW + 1) {1'b0}};
      src_bq_err       <= {BQ_N{1'b0}};
      src_bq_done      <= {BQ_N{1'b0}};
      src_bq_wr        <= {BQ_AW{1'b0}};
      src_bq_rx        <= {BQ_AW{1'b0}};
      src_bq_rd        <= {BQ_AW{1'b0}};
      src_fwr          <= {FIFO_AW{1'b0}};
      src_frd          <= {FIFO_AW{1'b0}};
      src_word         <= {WORD_W{1'b0}};
      src_read         <= {WORD_W{1'b0}};
      src_rb_used      <= {LEN_W{1'b0}};
      src_hb_valid     <= 1'b0;
      src_hb_pend      <= 1'b0;
      src_hb_half      <= 1'b0;
      src_hb_err       <= 1'b0;
      src_pend_err     <= 1'b0;
    end else if (spad_src_go) begin
      spad_src_active <= 1'b1;
      spad_src_rd_err <= 1'b0;
      src_next_beat   <= {WORD_W{1'b0}};
      src_rsv         <= 6'd0;
      src_bq_err      <= {BQ_N{1'b0}};
      src_bq_done     <= {BQ_N{1'b0}};
      src_word        <= {WORD_W{1'b0}};
      src_read        <= {WORD_W{1'b0}};
      src_rb_used     <= {LEN_W{1'b0}};
      src_hb_valid    <= 1'b0;
      src_hb_pend     <= 1'b0;
      src_hb_half     <= 1'b0;
    end else begin
      if (src_finish) begin
        spad_src_active <= 1'b0;
      end

      // Request channel
      if (src_issue) begin
        spad_src_arvalid <= 1'b1;
        spad_src_araddr  <= src_next_addr;
        spad_src_arlen   <= {{(8 - LEN_W) {1'b0}}, src_len - 1'b1};
        src_next_beat    <= src_next_beat + {{(WORD_W - LEN_W) {1'b0}}, src_len};
        src_bq_err[src_bq_wr] <= 1'b0;
        src_bq_done[src_bq_wr] <= 1'b0;
        src_bq_wr <= src_bq_wr + 1'b1;
      end else if (src_ar_hs) begin
        spad_src_arvalid <= 1'b0;
      end
      src_rsv <= src_rsv + (src_issue ? {1'b0, src_len} : 6'd0) - {5'd0, src_fetch};
      src_bq_cnt <= src_bq_cnt + {{BQ_AW{1'b0}}, src_issue} - {{BQ_AW{1'b0}}, src_burst_used};

      // Data channel
      if (src_r_hs) begin
        src_fwr <= src_fwr + 1'b1;
        if (m_axi_rresp[1]) begin
          src_bq_err[src_bq_rx] <= 1'b1;
          spad_src_rd_err <= 1'b1;
        end
      end
      if (src_r_end) begin
        src_bq_done[src_bq_rx] <= 1'b1;
        src_bq_rx <= src_bq_rx + 1'b1;
      end

      // Beat fetch from the buffer, a burst's beats only once all have arrived
      src_hb_pend <= src_fetch;
      if (src_fetch) begin
        src_frd <= src_frd + 1'b1;
        src_read <= src_read + 1'b1;
        src_pend_err <= src_bq_err[src_bq_rd];
        if (src_burst_used) begin
          src_rb_used <= {LEN_W{1'b0}};
          src_bq_rd   <= src_bq_rd + 1'b1;
        end else begin
          src_rb_used <= src_rb_used + 1'b1;
        end
      end
      if (src_hb_pend) begin
        src_hb_valid <= 1'b1;
        src_hb_half  <= 1'b0;
        src_hb_err   <= src_pend_err;
      end else if (src_beat_end) begin
        src_hb_valid <= 1'b0;
      end else if (src_take && src_from_beat) begin
        src_hb_half <= 1'b1;
      end

      // Words
      if (src_take) begin
        src_word <= src_word + 1'b1;
      end
    end
  end

endmodule
