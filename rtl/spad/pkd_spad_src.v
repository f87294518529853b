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
  localparam integer QUEUE_N = 4;
  localparam integer QUEUE_AW = 2;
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
  reg [4:0] src_segment_words;
  reg [4:0] src_k1_words;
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
      src_segment_words  <= spad_src_step[5:1];
      src_k1_words    <= spad_src_k1[6:2];
      src_base  <= spad_src_base;
    end
    if (src_setup[0]) begin
      src_own <= {{(WORD_W - 16) {1'b0}}, src_count} * {{(WORD_W - 5) {1'b0}}, src_segment_words};
    end
    if (src_setup[1]) begin
      src_stream <= src_own - {{(WORD_W - 5) {1'b0}}, src_segment_words} + {{(WORD_W - 5) {1'b0}}, src_k1_words};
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
  reg [5:0] src_reserved;
  reg [QUEUE_AW:0] src_queue_count;
  wire [PKD_MAXI_ADDR_W-1:0] src_next_addr = {src_base, 6'd0}
      + {{(PKD_MAXI_ADDR_W - WORD_W - 4) {1'b0}}, src_next_beat, 4'd0};
  wire [WORD_W-1:0] src_beats_left = src_beats - src_next_beat;
  wire [LEN_W-1:0] src_to_edge = PKD_SPAD_BURST_MAX[LEN_W-1:0] - {1'b0, src_next_addr[7:4]};
  wire src_short = src_beats_left < {{(WORD_W - LEN_W) {1'b0}}, src_to_edge};
  wire [LEN_W-1:0] src_len = src_short ? src_beats_left[LEN_W-1:0] : src_to_edge;
  wire src_issue = spad_src_active && src_sized && !spad_src_arvalid
                 && (src_beats_left != {WORD_W{1'b0}}) && (src_queue_count < QUEUE_N[QUEUE_AW:0])
                 && ({1'b0, src_reserved} + {2'b00, src_len} <= FIFO_N[6:0]);
  wire src_ar_take = spad_src_arvalid && spad_src_arready;

  // Beats of this stream
  assign spad_src_rready = spad_src_active;
  wire src_r_take = spad_src_active && m_axi_rvalid && (m_axi_rid == PKD_MAXI_ID_CAPTURE);
  wire src_r_last = src_r_take && m_axi_rlast;

  // Bursts in flight, in order, with their error flags
  reg [LEN_W-1:0] src_queue_len[0:QUEUE_N-1];
  reg [QUEUE_N-1:0] src_queue_err;
  reg [QUEUE_N-1:0] src_queue_done;
  reg [QUEUE_AW-1:0] src_queue_wr;
  reg [QUEUE_AW-1:0] src_queue_receive;
  reg [QUEUE_AW-1:0] src_queue_rd;

  // Beat buffer
  reg [FIFO_AW-1:0] src_buffer_wr;
  reg [FIFO_AW-1:0] src_buffer_rd;
  wire src_fetch;
  wire [PKD_MAXI_DATA_W-1:0] src_buffer_data;

  pkd_ram_1r1w #(
      .WIDTH (PKD_MAXI_DATA_W),
      .DEPTH (FIFO_N),
      .ADDR_W(FIFO_AW)
  ) u_beats (
      .clk        (clk),
      .ram_wr_en  (src_r_take),
      .ram_wr_addr(src_buffer_wr),
      .ram_wr_data(m_axi_rdata),
      .ram_rd_en  (src_fetch),
      .ram_rd_addr(src_buffer_rd),
      .ram_rd_data(src_buffer_data)
  );

  // Hand out words, two per beat, then zero words up to the end of the last own segment
  reg [WORD_W-1:0] src_word;
  reg [WORD_W-1:0] src_read;
  reg [LEN_W-1:0] src_burst_fetched;
  reg src_hold_valid;
  reg src_hold_pending;
  reg src_hold_half;
  reg src_hold_err;
  reg src_pend_err;
  reg [PKD_MAXI_DATA_W-1:0] src_beat_hold;

  always @(posedge clk) begin
    if (src_hold_pending) begin
      src_beat_hold <= src_buffer_data;
    end
    if (src_issue) begin
      src_queue_len[src_queue_wr] <= src_len;
    end
  end
  wire src_from_beat = src_word < src_stream;
  wire src_more = spad_src_active && src_sized && (src_word < src_total);
  assign spad_src_valid = src_more && (!src_from_beat || src_hold_valid);
  wire src_take = spad_src_valid && seq_src_ready;
  wire src_beat_end = src_take && src_from_beat && (src_hold_half || (src_word == src_stream - 1'b1));
  wire src_head_done = src_queue_done[src_queue_rd] && (src_queue_count != {(QUEUE_AW + 1) {1'b0}});
  assign src_fetch = spad_src_active && (src_read < src_beats) && src_head_done
                   && ((!src_hold_valid && !src_hold_pending) || src_beat_end) && !src_hold_pending;
  wire src_burst_used = src_fetch && (src_burst_fetched == src_queue_len[src_queue_rd] - 1'b1);

  assign spad_src_data = src_from_beat ? (src_hold_half ? src_beat_hold[127:64] : src_beat_hold[63:0]) : 64'd0;
  assign spad_src_tag = src_from_beat && src_hold_err;
  assign spad_src_tail = src_word >= src_own;
  assign spad_src_last = src_word == src_total - 1'b1;


  wire src_finish = spad_src_active && src_sized && (src_word == src_total)
                  && (src_queue_count == {(QUEUE_AW + 1) {1'b0}}) && !spad_src_arvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_src_active   <= 1'b0;
      spad_src_rd_err   <= 1'b0;
      spad_src_arvalid  <= 1'b0;
      spad_src_araddr   <= {PKD_MAXI_ADDR_W{1'b0}};
      spad_src_arlen    <= 8'd0;
      src_next_beat     <= {WORD_W{1'b0}};
      src_reserved      <= 6'd0;
      src_queue_count   <= {(QUEUE_AW + 1) {1'b0}};
      src_queue_err     <= {QUEUE_N{1'b0}};
      src_queue_done    <= {QUEUE_N{1'b0}};
      src_queue_wr      <= {QUEUE_AW{1'b0}};
      src_queue_receive <= {QUEUE_AW{1'b0}};
      src_queue_rd      <= {QUEUE_AW{1'b0}};
      src_buffer_wr     <= {FIFO_AW{1'b0}};
      src_buffer_rd     <= {FIFO_AW{1'b0}};
      src_word          <= {WORD_W{1'b0}};
      src_read          <= {WORD_W{1'b0}};
      src_burst_fetched <= {LEN_W{1'b0}};
      src_hold_valid    <= 1'b0;
      src_hold_pending  <= 1'b0;
      src_hold_half     <= 1'b0;
      src_hold_err      <= 1'b0;
      src_pend_err      <= 1'b0;
    end else if (spad_src_go) begin
      spad_src_active   <= 1'b1;
      spad_src_rd_err   <= 1'b0;
      src_next_beat     <= {WORD_W{1'b0}};
      src_reserved      <= 6'd0;
      src_queue_err     <= {QUEUE_N{1'b0}};
      src_queue_done    <= {QUEUE_N{1'b0}};
      src_word          <= {WORD_W{1'b0}};
      src_read          <= {WORD_W{1'b0}};
      src_burst_fetched <= {LEN_W{1'b0}};
      src_hold_valid    <= 1'b0;
      src_hold_pending  <= 1'b0;
      src_hold_half     <= 1'b0;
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
        src_queue_err[src_queue_wr] <= 1'b0;
        src_queue_done[src_queue_wr] <= 1'b0;
        src_queue_wr <= src_queue_wr + 1'b1;
      end else if (src_ar_take) begin
        spad_src_arvalid <= 1'b0;
      end
      src_reserved <= src_reserved + (src_issue ? {1'b0, src_len} : 6'd0) - {5'd0, src_fetch};
      src_queue_count <= src_queue_count + {{QUEUE_AW{1'b0}}, src_issue} - {{QUEUE_AW{1'b0}}, src_burst_used};

      // Data channel
      if (src_r_take) begin
        src_buffer_wr <= src_buffer_wr + 1'b1;
        if (m_axi_rresp[1]) begin
          src_queue_err[src_queue_receive] <= 1'b1;
          spad_src_rd_err <= 1'b1;
        end
      end
      if (src_r_last) begin
        src_queue_done[src_queue_receive] <= 1'b1;
        src_queue_receive <= src_queue_receive + 1'b1;
      end

      // Beat fetch from the buffer, a burst's beats only once all have arrived
      src_hold_pending <= src_fetch;
      if (src_fetch) begin
        src_buffer_rd <= src_buffer_rd + 1'b1;
        src_read <= src_read + 1'b1;
        src_pend_err <= src_queue_err[src_queue_rd];
        if (src_burst_used) begin
          src_burst_fetched <= {LEN_W{1'b0}};
          src_queue_rd <= src_queue_rd + 1'b1;
        end else begin
          src_burst_fetched <= src_burst_fetched + 1'b1;
        end
      end
      if (src_hold_pending) begin
        src_hold_valid <= 1'b1;
        src_hold_half  <= 1'b0;
        src_hold_err   <= src_pend_err;
      end else if (src_beat_end) begin
        src_hold_valid <= 1'b0;
      end else if (src_take && src_from_beat) begin
        src_hold_half <= 1'b1;
      end

      // Words
      if (src_take) begin
        src_word <= src_word + 1'b1;
      end
    end
  end

endmodule
