// Capture ring writer

module pkd_spad_cap_write (
    clk,
    rst_n,
    spad_cap_base,
    spad_cap_size,
    spad_cap_rd,
    spad_cap_commit,
    spad_cap_src,
    spad_cap_epoch,
    spad_cap_stopped,
    spad_cap_rec_count,
    spad_cap_rec_rd_data,
    spad_cap_data_rd_data,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    spad_cap_head_fetch,
    spad_cap_gen_rd,
    spad_cap_skip,
    spad_cap_skip_n,
    spad_cap_rec_pop,
    spad_cap_head_drop,
    spad_cap_publish,
    spad_cap_err_now,
    spad_cap_late_drop,
    spad_cap_flight_head_next,
    spad_cap_wr_busy
);

  `include "pkd_defs.vh"
  `include "pkd_spad_regs.vh"

  localparam integer LINE_W = PKD_SPAD_CAP_BASE_W;
  localparam integer HDR_W = 64;
  localparam integer REC_AW = $clog2(PKD_SPAD_CAP_RECS);
  localparam integer FLIGHT_AW = $clog2(PKD_SPAD_CAP_OUT);
  localparam integer DBEAT_W = 4;
  localparam integer LINES_W = 2;
  localparam integer BEAT_W = 4;
  localparam integer REC_W = 2 + LINES_W + DBEAT_W + HDR_W;
  localparam integer FLIGHT_W = 1 + 1 + LINE_W;
  localparam integer PAGE_LINES = 64;

  // Beat kinds of the write generator
  localparam [1:0] KIND_HDR = 2'd0;
  localparam [1:0] KIND_DATA = 2'd1;
  localparam [1:0] KIND_PAD = 2'd2;

  input wire clk;
  input wire rst_n;

  // Ring in 64-byte lines
  input wire [LINE_W-1:0] spad_cap_base;
  input wire [LINE_W-1:0] spad_cap_size;
  input wire [LINE_W-1:0] spad_cap_rd;
  input wire spad_cap_commit;
  input wire spad_cap_src;
  input wire spad_cap_epoch;
  input wire spad_cap_stopped;

  // Buffered records and data beats
  input wire [REC_AW:0] spad_cap_rec_count;
  input wire [REC_W-1:0] spad_cap_rec_rd_data;
  input wire [PKD_MAXI_DATA_W-1:0] spad_cap_data_rd_data;

  // AXI4 write channels
  output wire [PKD_MAXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [PKD_MAXI_DATA_W-1:0] m_axi_wdata;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  // Only bit 1 of the response marks an error (SLVERR or DECERR)
  // verilator lint_off UNUSEDSIGNAL
  input wire [1:0] m_axi_bresp;
  // verilator lint_on UNUSEDSIGNAL
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // Buffer reads, record outcomes and activity
  output wire spad_cap_head_fetch;
  output wire spad_cap_gen_rd;
  output wire spad_cap_skip;
  output wire [DBEAT_W-1:0] spad_cap_skip_n;
  output wire spad_cap_rec_pop;
  output wire spad_cap_head_drop;
  output wire spad_cap_publish;
  output wire spad_cap_err_now;
  output wire spad_cap_late_drop;
  output wire [LINE_W-1:0] spad_cap_flight_head_next;
  output wire spad_cap_wr_busy;

  // Fetch the head record, valid one clock after its read
  reg spad_cap_head_pend;
  reg spad_cap_head_valid;

  assign spad_cap_head_fetch = (spad_cap_rec_count != {(REC_AW + 1) {1'b0}})
                             && !spad_cap_head_valid && !spad_cap_head_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_head_pend  <= 1'b0;
      spad_cap_head_valid <= 1'b0;
    end else begin
      spad_cap_head_pend <= spad_cap_head_fetch;
      if (spad_cap_head_pend) begin
        spad_cap_head_valid <= 1'b1;
      end else if (spad_cap_rec_pop) begin
        spad_cap_head_valid <= 1'b0;
      end
    end
  end

  wire spad_cap_head_epoch = spad_cap_rec_rd_data[REC_W-1];
  wire spad_cap_head_void = spad_cap_rec_rd_data[REC_W-2];
  wire [LINES_W-1:0] spad_cap_head_lines = spad_cap_rec_rd_data[HDR_W+DBEAT_W+:LINES_W];
  wire [DBEAT_W-1:0] spad_cap_head_dbeats = spad_cap_rec_rd_data[HDR_W+:DBEAT_W];
  wire [HDR_W-1:0] spad_cap_head_hdr = spad_cap_rec_rd_data[HDR_W-1:0];

  // Place records in the ring

  reg [LINE_W-1:0] spad_cap_wpos;
  reg [FLIGHT_AW:0] spad_cap_flight_count;
  reg spad_cap_gen;
  reg spad_cap_aw_busy;

  // Plan the head record one clock ahead, so the ring arithmetic has a clock of its own
  wire [LINE_W-1:0] spad_cap_len = {{(LINE_W - LINES_W) {1'b0}}, spad_cap_head_lines};
  wire [LINE_W:0] spad_cap_end = {1'b0, spad_cap_wpos} + {1'b0, spad_cap_len};
  wire [LINE_W:0] spad_cap_gap = (spad_cap_rd > spad_cap_wpos)
      ? {1'b0, spad_cap_rd - spad_cap_wpos}
      : {1'b0, spad_cap_rd} + {1'b0, spad_cap_size} - {1'b0, spad_cap_wpos};
  wire [LINE_W:0] spad_cap_wrap_use = {1'b0, spad_cap_size} - {1'b0, spad_cap_wpos} + {1'b0, spad_cap_len};
  wire spad_cap_nowrap = spad_cap_end <= {1'b0, spad_cap_size};

  // Drop every record of a ring shorter than two records. The second one could only be placed by a
  // wrap from P = R, which needs more room than the ring has.
  wire spad_cap_short_p = {1'b0, spad_cap_size} < {spad_cap_len, 1'b0};
  wire spad_cap_room_p = spad_cap_nowrap ? ({1'b0, spad_cap_len} < spad_cap_gap)
                                         : (spad_cap_wrap_use < spad_cap_gap);
  wire spad_cap_fits_p = !spad_cap_short_p && spad_cap_room_p;
  wire [LINE_W-1:0] spad_cap_next_p = (spad_cap_nowrap && (spad_cap_end != {1'b0, spad_cap_size}))
                                    ? spad_cap_end[LINE_W-1:0] : spad_cap_nowrap ? {LINE_W{1'b0}}
                                    : spad_cap_len;
  wire [LINE_W-1:0] spad_cap_at_wpos = spad_cap_base + spad_cap_wpos;
  wire [LINE_W-1:0] spad_cap_line_p = spad_cap_nowrap ? spad_cap_at_wpos : spad_cap_base;
  wire [6:0] spad_cap_page_left = PAGE_LINES[6:0] - {1'b0, spad_cap_line_p[5:0]};
  wire spad_cap_split_p = {5'd0, spad_cap_head_lines} > spad_cap_page_left;
  wire [LINES_W-1:0] spad_cap_lines0_p = spad_cap_split_p ? spad_cap_page_left[LINES_W-1:0]
                                                          : spad_cap_head_lines;

  reg spad_cap_planned;
  reg spad_cap_short;
  reg spad_cap_fits;
  reg [LINE_W-1:0] spad_cap_next;
  reg [LINE_W-1:0] spad_cap_line_addr;
  reg spad_cap_split;
  reg [LINES_W-1:0] spad_cap_lines0;

  always @(posedge clk) begin
    spad_cap_short     <= spad_cap_short_p;
    spad_cap_fits      <= spad_cap_fits_p;
    spad_cap_next      <= spad_cap_next_p;
    spad_cap_line_addr <= spad_cap_line_p;
    spad_cap_split     <= spad_cap_split_p;
    spad_cap_lines0    <= spad_cap_lines0_p;
  end

  // Decide the head record
  wire spad_cap_decide = spad_cap_head_valid && spad_cap_planned && !spad_cap_gen;
  wire spad_cap_stale = spad_cap_head_epoch != spad_cap_epoch;
  wire spad_cap_can_go = !spad_cap_aw_busy && (spad_cap_flight_count < PKD_SPAD_CAP_OUT[FLIGHT_AW:0]);
  wire spad_cap_go = spad_cap_decide && !spad_cap_stale && !spad_cap_stopped && !spad_cap_head_void
                   && spad_cap_can_go && spad_cap_fits;
  // A memory-sourced run waits for room instead of dropping, except in a ring that never has room
  wire spad_cap_full_drop = spad_cap_can_go && !spad_cap_fits && (!spad_cap_src || spad_cap_short);
  assign spad_cap_head_drop = spad_cap_decide && !spad_cap_stale
                          && (spad_cap_stopped || spad_cap_head_void || spad_cap_full_drop);
  assign spad_cap_skip = spad_cap_decide && (spad_cap_stale || spad_cap_head_drop);
  assign spad_cap_skip_n = spad_cap_head_dbeats;
  assign spad_cap_rec_pop = spad_cap_go || spad_cap_skip;

  // The plan is valid from the second clock of a head, and a commit or a placement renews it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_planned <= 1'b0;
    end else begin
      spad_cap_planned <= spad_cap_head_valid && !spad_cap_rec_pop && !spad_cap_commit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_wpos <= {LINE_W{1'b0}};
    end else if (spad_cap_commit) begin
      spad_cap_wpos <= {LINE_W{1'b0}};
    end else if (spad_cap_go) begin
      spad_cap_wpos <= spad_cap_next;
    end
  end

  // Issue the addresses

  reg spad_cap_awvalid;
  reg [LINE_W-1:0] spad_cap_awline;
  reg [LINES_W-1:0] spad_cap_awlines;
  reg spad_cap_aw2_valid;
  reg [LINE_W-1:0] spad_cap_aw2_line;
  reg [LINES_W-1:0] spad_cap_aw2_lines;

  wire spad_cap_aw_fire = spad_cap_awvalid && m_axi_awready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_awvalid   <= 1'b0;
      spad_cap_aw2_valid <= 1'b0;
    end else begin
      if (spad_cap_go) begin
        spad_cap_awvalid   <= 1'b1;
        spad_cap_aw2_valid <= spad_cap_split;
      end else if (spad_cap_aw_fire) begin
        spad_cap_awvalid   <= spad_cap_aw2_valid;
        spad_cap_aw2_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (spad_cap_go) begin
      spad_cap_awline    <= spad_cap_line_addr;
      spad_cap_awlines   <= spad_cap_lines0;
      spad_cap_aw2_line  <= {spad_cap_line_addr[LINE_W-1:6] + 1'b1, 6'd0};
      spad_cap_aw2_lines <= spad_cap_head_lines - spad_cap_lines0;
    end else if (spad_cap_aw_fire) begin
      spad_cap_awline  <= spad_cap_aw2_line;
      spad_cap_awlines <= spad_cap_aw2_lines;
    end
  end

  always @(*) begin
    spad_cap_aw_busy = spad_cap_awvalid || spad_cap_aw2_valid;
  end

  wire [BEAT_W-1:0] spad_cap_awbeats = {spad_cap_awlines, 2'b00} - 1'b1;
  assign m_axi_awvalid = spad_cap_awvalid;
  assign m_axi_awaddr  = {spad_cap_awline, 6'd0};
  assign m_axi_awlen   = {{(8 - BEAT_W) {1'b0}}, spad_cap_awbeats};

  // Generate the beats of the record

  reg [BEAT_W-1:0] spad_cap_gen_beat;
  reg [BEAT_W-1:0] spad_cap_gen_last;
  reg [BEAT_W-1:0] spad_cap_gen_split;
  reg [DBEAT_W-1:0] spad_cap_gen_data;
  reg [HDR_W-1:0] spad_cap_gen_header;
  reg spad_cap_s1_valid;
  reg [1:0] spad_cap_s1_kind;
  reg spad_cap_s1_last;
  reg [1:0] spad_cap_w_queue_count;

  wire [1:0] spad_cap_gen_kind = (spad_cap_gen_beat == {BEAT_W{1'b0}}) ? KIND_HDR
      : (spad_cap_gen_beat <= spad_cap_gen_data) ? KIND_DATA : KIND_PAD;
  wire [2:0] spad_cap_w_queue_room = 3'd3 - {1'b0, spad_cap_w_queue_count} - {2'b00, spad_cap_s1_valid};
  wire spad_cap_gen_issue = spad_cap_gen && (spad_cap_w_queue_room != 3'd0);
  wire spad_cap_gen_end = spad_cap_gen_issue && (spad_cap_gen_beat == spad_cap_gen_last);
  assign spad_cap_gen_rd = spad_cap_gen_issue && (spad_cap_gen_kind == KIND_DATA);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_gen      <= 1'b0;
      spad_cap_s1_valid <= 1'b0;
    end else begin
      if (spad_cap_go) begin
        spad_cap_gen <= 1'b1;
      end else if (spad_cap_gen_end) begin
        spad_cap_gen <= 1'b0;
      end
      spad_cap_s1_valid <= spad_cap_gen_issue;
    end
  end

  always @(posedge clk) begin
    if (spad_cap_go) begin
      spad_cap_gen_beat   <= {BEAT_W{1'b0}};
      spad_cap_gen_last   <= {spad_cap_head_lines, 2'b00} - 1'b1;
      spad_cap_gen_split  <= {spad_cap_lines0, 2'b00} - 1'b1;
      spad_cap_gen_data   <= spad_cap_head_dbeats;
      spad_cap_gen_header <= spad_cap_head_hdr;
    end else if (spad_cap_gen_issue) begin
      spad_cap_gen_beat <= spad_cap_gen_beat + 1'b1;
    end
    spad_cap_s1_kind <= spad_cap_gen_kind;
    spad_cap_s1_last <= (spad_cap_gen_beat == spad_cap_gen_last) || (spad_cap_gen_beat == spad_cap_gen_split);
  end

  wire [PKD_MAXI_DATA_W-1:0] spad_cap_s1_data = (spad_cap_s1_kind == KIND_DATA) ? spad_cap_data_rd_data
      : (spad_cap_s1_kind == KIND_HDR) ? {{(PKD_MAXI_DATA_W - HDR_W) {1'b0}}, spad_cap_gen_header}
      : {PKD_MAXI_DATA_W{1'b0}};

  // Queue three beats in front of the channel
  reg [PKD_MAXI_DATA_W:0] spad_cap_w_queue[0:2];
  wire spad_cap_w_fire = m_axi_wvalid && m_axi_wready;
  wire [1:0] spad_cap_w_queue_slot = spad_cap_w_queue_count - {1'b0, spad_cap_w_fire};
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_w_queue_count <= 2'd0;
    end else begin
      spad_cap_w_queue_count <= spad_cap_w_queue_count + {1'b0, spad_cap_s1_valid} - {1'b0, spad_cap_w_fire};
    end
  end

  // Reset the queue, because its head drives wlast
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < 3; entry = entry + 1) begin
        spad_cap_w_queue[entry] <= {(PKD_MAXI_DATA_W + 1) {1'b0}};
      end
    end else begin
      for (entry = 0; entry < 3; entry = entry + 1) begin
        if (spad_cap_s1_valid && (spad_cap_w_queue_slot == entry[1:0])) begin
          spad_cap_w_queue[entry] <= {spad_cap_s1_last, spad_cap_s1_data};
        end else if (spad_cap_w_fire && (entry < 2)) begin
          spad_cap_w_queue[entry] <= spad_cap_w_queue[entry+1];
        end
      end
    end
  end

  assign m_axi_wvalid = spad_cap_w_queue_count != 2'd0;
  assign m_axi_wdata  = spad_cap_w_queue[0][PKD_MAXI_DATA_W-1:0];
  assign m_axi_wlast  = spad_cap_w_queue[0][PKD_MAXI_DATA_W];

  // Match responses and publish records

  reg [FLIGHT_W-1:0] spad_cap_flight[0:PKD_SPAD_CAP_OUT-1];
  reg [FLIGHT_AW-1:0] spad_cap_flight_wr_ptr;
  reg [FLIGHT_AW-1:0] spad_cap_flight_rd_ptr;
  reg spad_cap_flight_seen;
  reg spad_cap_flight_err;

  wire [FLIGHT_W-1:0] spad_cap_flight_head = spad_cap_flight[spad_cap_flight_rd_ptr];
  wire spad_cap_flight_head_epoch = spad_cap_flight_head[FLIGHT_W-1];
  wire spad_cap_flight_head_two = spad_cap_flight_head[LINE_W];
  assign spad_cap_flight_head_next = spad_cap_flight_head[LINE_W-1:0];

  assign m_axi_bready = spad_cap_flight_count != {(FLIGHT_AW + 1) {1'b0}};
  wire spad_cap_b_fire = m_axi_bvalid && m_axi_bready;
  wire spad_cap_b_err = m_axi_bresp[1];
  wire spad_cap_b_last = spad_cap_b_fire && (!spad_cap_flight_head_two || spad_cap_flight_seen);
  wire spad_cap_b_live = spad_cap_flight_head_epoch == spad_cap_epoch;
  assign spad_cap_err_now = spad_cap_b_fire && spad_cap_b_live && spad_cap_b_err && !spad_cap_commit;
  wire spad_cap_rec_bad = spad_cap_flight_err || spad_cap_b_err;
  assign spad_cap_publish = spad_cap_b_last && spad_cap_b_live && !spad_cap_rec_bad
                        && !spad_cap_stopped && !spad_cap_commit;
  assign spad_cap_late_drop = spad_cap_b_last && spad_cap_b_live && !spad_cap_rec_bad
                          && spad_cap_stopped && !spad_cap_commit;

  always @(posedge clk) begin
    if (spad_cap_go) begin
      spad_cap_flight[spad_cap_flight_wr_ptr] <= {spad_cap_epoch, spad_cap_split, spad_cap_next};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_flight_wr_ptr <= {FLIGHT_AW{1'b0}};
      spad_cap_flight_rd_ptr <= {FLIGHT_AW{1'b0}};
      spad_cap_flight_count    <= {(FLIGHT_AW + 1) {1'b0}};
      spad_cap_flight_seen   <= 1'b0;
      spad_cap_flight_err    <= 1'b0;
    end else begin
      spad_cap_flight_count <= spad_cap_flight_count + {{FLIGHT_AW{1'b0}}, spad_cap_go}
                     - {{FLIGHT_AW{1'b0}}, spad_cap_b_last};
      if (spad_cap_go) begin
        spad_cap_flight_wr_ptr <= spad_cap_flight_wr_ptr + 1'b1;
      end
      if (spad_cap_b_last) begin
        spad_cap_flight_rd_ptr <= spad_cap_flight_rd_ptr + 1'b1;
        spad_cap_flight_seen   <= 1'b0;
        spad_cap_flight_err    <= 1'b0;
      end else if (spad_cap_b_fire) begin
        spad_cap_flight_seen <= 1'b1;
        spad_cap_flight_err  <= spad_cap_b_err;
      end
    end
  end

  assign spad_cap_wr_busy = spad_cap_head_pend || spad_cap_head_valid || spad_cap_gen
                          || spad_cap_s1_valid || (spad_cap_w_queue_count != 2'd0) || spad_cap_aw_busy
                          || (spad_cap_flight_count != {(FLIGHT_AW + 1) {1'b0}});

endmodule
