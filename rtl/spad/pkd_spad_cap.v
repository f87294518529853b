// Capture record writer

module pkd_spad_cap #(
    parameter integer LANES = 4
) (
    clk,
    rst_n,
    spad_cap_mode,
    spad_cap_base,
    spad_cap_size,
    spad_cap_rd,
    spad_cap_step,
    spad_cap_k1,
    spad_cap_commit,
    spad_cap_src,
    spad_cap_src_go,
    spad_cap_take,
    spad_cap_cnt,
    spad_cap_i,
    spad_cap_q,
    spad_cap_erase,
    spad_cap_bank,
    spad_cap_desc,
    spad_cap_fstart,
    spad_cap_wlast,
    seq_cap_valid,
    seq_cap_data,
    seq_cap_last,
    seq_cap_void,
    seq_cap_zero,
    seq_cap_erased,
    seq_cap_bank,
    seq_cap_desc,
    seq_cap_fstart,
    fsc_desc_tab,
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
    spad_cap_ready,
    spad_cap_offer,
    spad_cap_ptr,
    spad_cap_seq,
    spad_cap_stopped,
    spad_cap_busy,
    spad_cap_evt_written,
    spad_cap_evt_drop,
    spad_cap_evt_err
);

  `include "pkd_defs.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer LINE_W = PKD_SPAD_CAP_BASE_W;
  localparam integer SYM_W = 2 * PKD_EQ_W;
  localparam integer BEAT_SYMS = PKD_MAXI_DATA_W / SYM_W;
  localparam integer HDR_W = 64;
  localparam integer DATA_AW = $clog2(PKD_SPAD_CAP_BEATS);
  localparam integer REC_AW = $clog2(PKD_SPAD_CAP_RECS);
  localparam integer FLIGHT_AW = $clog2(PKD_SPAD_CAP_OUT);
  localparam integer IN_N = 4;
  localparam integer IN_CNT_W = 3;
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

  // Active settings, ring addresses in 64-byte lines
  input wire [1:0] spad_cap_mode;
  input wire [LINE_W-1:0] spad_cap_base;
  input wire [LINE_W-1:0] spad_cap_size;
  input wire [LINE_W-1:0] spad_cap_rd;
  input wire [PKD_SEQ_STEP_W-1:0] spad_cap_step;
  input wire [PKD_SEQ_K1_W-1:0] spad_cap_k1;
  input wire spad_cap_commit;

  // A memory-sourced run numbers its windows from its start and holds the output buffer back
  input wire spad_cap_src;
  input wire spad_cap_src_go;

  // Output-buffer beats as the demapper takes them
  input wire spad_cap_take;
  input wire [CNT_W-1:0] spad_cap_cnt;
  input wire [PKD_EQ_W*LANES-1:0] spad_cap_i;
  input wire [PKD_EQ_W*LANES-1:0] spad_cap_q;
  input wire [LANES-1:0] spad_cap_erase;
  input wire spad_cap_bank;
  input wire [PKD_DESC_IDX_W-1:0] spad_cap_desc;
  input wire spad_cap_fstart;
  input wire spad_cap_wlast;

  // Window-store words of input mode, four samples each
  input wire seq_cap_valid;
  input wire [4*SYM_W-1:0] seq_cap_data;
  input wire seq_cap_last;
  input wire seq_cap_void;
  input wire seq_cap_zero;
  input wire seq_cap_erased;
  input wire seq_cap_bank;
  input wire [PKD_DESC_IDX_W-1:0] seq_cap_desc;
  input wire seq_cap_fstart;
  input wire [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;

  // AXI4 write channels, the fixed fields are driven by the scratchpad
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

  // Room for the next window in a memory-sourced run, and every window offered
  output wire spad_cap_ready;
  output wire spad_cap_offer;

  // Status and events
  output reg [LINE_W-1:0] spad_cap_ptr;
  output reg [31:0] spad_cap_seq;
  output reg spad_cap_stopped;
  output wire spad_cap_busy;
  output reg [PKD_EVT_W-1:0] spad_cap_evt_written;
  output reg [PKD_EVT_W-1:0] spad_cap_evt_drop;
  output reg [PKD_EVT_W-1:0] spad_cap_evt_err;

  reg spad_cap_epoch;

  wire spad_cap_in_mode = spad_cap_mode == PKD_SPAD_CAP_INPUT;

  // Derive the record shape from the window step or K1
  wire [7:0] spad_cap_items = spad_cap_in_mode ? {1'b0, spad_cap_k1} : {2'b00, spad_cap_step};
  wire [DBEAT_W-1:0] spad_cap_dbeats = spad_cap_items[DBEAT_W+2:3] + {3'b000, |spad_cap_items[2:0]};
  wire [8:0] spad_cap_bytes7 = {spad_cap_items, 1'b0} + 9'd79;
  wire [LINES_W-1:0] spad_cap_lines = spad_cap_bytes7[LINES_W+5:6];

  // Item counts above the record shape are zero for every legal geometry
  // verilator lint_off UNUSEDSIGNAL
  wire spad_cap_shape_unused = ^{spad_cap_items, spad_cap_bytes7};
  // verilator lint_on UNUSEDSIGNAL

  // Select the stream of the mode, output beats widened to four items
  wire spad_cap_u_take = spad_cap_in_mode ? seq_cap_valid : spad_cap_take;
  wire [IN_CNT_W-1:0] spad_cap_cnt_x;
  wire [IN_N-1:0] spad_cap_erase_x;
  wire [IN_CNT_W-1:0] spad_cap_u_cnt = spad_cap_in_mode ? 3'd4 : spad_cap_cnt_x;
  wire [4*SYM_W-1:0] spad_cap_u_data;
  wire [IN_N-1:0] spad_cap_u_erase = spad_cap_in_mode ? {IN_N{seq_cap_zero}} : spad_cap_erase_x;

  generate
    if (CNT_W < IN_CNT_W) begin : g_cnt_wide
      assign spad_cap_cnt_x = {{(IN_CNT_W - CNT_W) {1'b0}}, spad_cap_cnt};
    end else begin : g_cnt_same
      assign spad_cap_cnt_x = spad_cap_cnt;
    end
  endgenerate

  wire spad_cap_u_bank = spad_cap_in_mode ? seq_cap_bank : spad_cap_bank;
  wire [PKD_DESC_IDX_W-1:0] spad_cap_u_desc = spad_cap_in_mode ? seq_cap_desc : spad_cap_desc;
  wire spad_cap_u_fstart = spad_cap_in_mode ? seq_cap_fstart : spad_cap_fstart;
  wire spad_cap_u_wlast = spad_cap_in_mode ? seq_cap_last : spad_cap_wlast;
  wire spad_cap_u_void = spad_cap_in_mode && seq_cap_void;
  wire spad_cap_u_flag = spad_cap_in_mode && (seq_cap_erased || seq_cap_zero);

  // Assemble records

  reg spad_cap_open;
  reg spad_cap_keep;
  reg spad_cap_epoch_w;
  reg [2:0] spad_cap_pos;
  reg [PKD_MAXI_DATA_W-1:0] spad_cap_pack;
  reg spad_cap_erased_w;
  reg [1:0] spad_cap_mode_w;
  reg spad_cap_bank_w;
  reg [PKD_DESC_FRAME_W-1:0] spad_cap_frame_w;
  reg [7:0] spad_cap_widx;
  reg [31:0] spad_cap_seq_w;
  reg [DBEAT_W-1:0] spad_cap_dbeats_w;
  reg [LINES_W-1:0] spad_cap_lines_w;

  reg [DATA_AW:0] spad_cap_dres;
  reg [REC_AW:0] spad_cap_rres;
  reg [DATA_AW-1:0] spad_cap_dwr_ptr;
  reg [DATA_AW-1:0] spad_cap_drd_ptr;
  reg [REC_AW-1:0] spad_cap_rwr_ptr;
  reg [REC_AW-1:0] spad_cap_rrd_ptr;
  reg [REC_AW:0] spad_cap_rcnt;

  wire spad_cap_on = (spad_cap_mode == PKD_SPAD_CAP_OUTPUT) || spad_cap_in_mode;
  wire spad_cap_start = spad_cap_u_take && !spad_cap_open && spad_cap_on;
  wire spad_cap_beat = spad_cap_u_take && (spad_cap_open || spad_cap_on);

  // Check room for a whole record at its first beat
  wire [DATA_AW:0] spad_cap_dneed = spad_cap_dres + {{(DATA_AW - DBEAT_W + 1) {1'b0}}, spad_cap_dbeats};
  wire spad_cap_room = (spad_cap_dneed <= PKD_SPAD_CAP_BEATS[DATA_AW:0])
                     && (spad_cap_rres < PKD_SPAD_CAP_RECS[REC_AW:0]);
  wire spad_cap_accept = spad_cap_start && !spad_cap_stopped && spad_cap_room && !spad_cap_u_void;
  assign spad_cap_ready = spad_cap_open || spad_cap_stopped || spad_cap_room;
  assign spad_cap_offer = spad_cap_start;
  wire spad_cap_refuse = spad_cap_start && !spad_cap_accept;
  wire spad_cap_kept = spad_cap_open ? spad_cap_keep : spad_cap_accept;

  // Zero the erased symbols of this beat
  wire [IN_N-1:0] spad_cap_lane_on;
  wire [SYM_W*IN_N-1:0] spad_cap_sym;

  genvar lane;
  generate
    for (lane = 0; lane < IN_N; lane = lane + 1) begin : g_lane
      if (lane < LANES) begin : g_out
        assign spad_cap_erase_x[lane] = spad_cap_erase[lane];
        assign spad_cap_u_data[SYM_W*lane+:SYM_W] = spad_cap_in_mode
            ? seq_cap_data[SYM_W*lane+:SYM_W]
            : {spad_cap_q[PKD_EQ_W*lane+:PKD_EQ_W], spad_cap_i[PKD_EQ_W*lane+:PKD_EQ_W]};
      end else begin : g_in
        assign spad_cap_erase_x[lane] = 1'b0;
        assign spad_cap_u_data[SYM_W*lane+:SYM_W] = spad_cap_in_mode
            ? seq_cap_data[SYM_W*lane+:SYM_W] : {SYM_W{1'b0}};
      end
      assign spad_cap_lane_on[lane] = lane < spad_cap_u_cnt;
      assign spad_cap_sym[SYM_W*lane+:SYM_W] = spad_cap_u_erase[lane] ? {SYM_W{1'b0}}
          : spad_cap_u_data[SYM_W*lane+:SYM_W];
    end
  endgenerate

  // Place the beat at its position in the data beat
  reg [PKD_MAXI_DATA_W-1:0] spad_cap_merge;
  integer slot;
  integer part;
  always @(*) begin
    spad_cap_merge = spad_cap_open ? spad_cap_pack : {PKD_MAXI_DATA_W{1'b0}};
    for (slot = 0; slot < BEAT_SYMS; slot = slot + 1) begin
      for (part = 0; part < IN_N; part = part + 1) begin
        if (spad_cap_lane_on[part] && ({1'b0, spad_cap_pos} + part[3:0] == slot[3:0])) begin
          spad_cap_merge[SYM_W*slot+:SYM_W] = spad_cap_sym[SYM_W*part+:SYM_W];
        end
      end
    end
  end

  wire [3:0] spad_cap_pos_end = {1'b0, spad_cap_pos} + {1'b0, spad_cap_u_cnt};
  wire spad_cap_full_beat = spad_cap_pos_end[3] || spad_cap_u_wlast;
  wire spad_cap_dpush = spad_cap_beat && spad_cap_kept && spad_cap_full_beat;
  wire spad_cap_rpush = spad_cap_beat && spad_cap_kept && spad_cap_u_wlast;

  // Collect the header fields of the current window
  wire [PKD_DESC_W-1:0] spad_cap_desc_ent = fsc_desc_tab[PKD_DESC_W*spad_cap_u_desc+:PKD_DESC_W];
  wire [31:0] spad_cap_hdr_seq = spad_cap_open ? spad_cap_seq_w : spad_cap_seq;
  wire [7:0] spad_cap_hdr_widx = spad_cap_open ? spad_cap_widx
                               : (spad_cap_u_fstart && !spad_cap_src) ? 8'd0 : spad_cap_widx + 8'd1;
  wire [PKD_DESC_FRAME_W-1:0] spad_cap_hdr_frame = spad_cap_open ? spad_cap_frame_w
      : spad_cap_src ? {PKD_DESC_FRAME_W{1'b0}} : spad_cap_desc_ent[PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W];
  wire spad_cap_hdr_bank = spad_cap_open ? spad_cap_bank_w : spad_cap_u_bank;
  wire spad_cap_hdr_erased = (spad_cap_open && spad_cap_erased_w) || spad_cap_u_flag
                           || |(spad_cap_u_erase & spad_cap_lane_on);
  wire [1:0] spad_cap_hdr_mode = spad_cap_open ? spad_cap_mode_w : spad_cap_mode;
  wire [7:0] spad_cap_hdr_flags = {
    4'd0, spad_cap_hdr_erased, spad_cap_hdr_bank, spad_cap_hdr_mode
  };
  wire [HDR_W-1:0] spad_cap_hdr = {
    spad_cap_hdr_flags, spad_cap_hdr_widx, spad_cap_hdr_frame, spad_cap_hdr_seq
  };
  wire [DBEAT_W-1:0] spad_cap_hdr_dbeats = spad_cap_open ? spad_cap_dbeats_w : spad_cap_dbeats;
  wire [LINES_W-1:0] spad_cap_hdr_lines = spad_cap_open ? spad_cap_lines_w : spad_cap_lines;
  wire spad_cap_hdr_epoch = spad_cap_open ? spad_cap_epoch_w : spad_cap_epoch;

  // Only the frame number of the descriptor is recorded
  // verilator lint_off UNUSEDSIGNAL
  wire spad_cap_desc_unused = ^spad_cap_desc_ent;
  // verilator lint_on UNUSEDSIGNAL

  // Track the open window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_open    <= 1'b0;
      spad_cap_keep    <= 1'b0;
      spad_cap_epoch_w <= 1'b0;
      spad_cap_pos     <= 3'd0;
      spad_cap_seq     <= 32'd0;
      spad_cap_widx    <= 8'hFF;
    end else begin
      if (spad_cap_beat) begin
        spad_cap_open <= !spad_cap_u_wlast;
        spad_cap_pos  <= spad_cap_u_wlast ? 3'd0 : spad_cap_pos_end[2:0];
      end
      if (spad_cap_start) begin
        spad_cap_keep    <= spad_cap_accept;
        spad_cap_epoch_w <= spad_cap_epoch;
        spad_cap_widx    <= spad_cap_hdr_widx;
      end
      if (spad_cap_src_go) begin
        spad_cap_widx <= 8'hFF;
      end
      if (spad_cap_commit) begin
        spad_cap_seq  <= 32'd0;
        spad_cap_widx <= 8'hFF;
      end else if (spad_cap_start) begin
        spad_cap_seq <= spad_cap_seq + 32'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (spad_cap_beat) begin
      spad_cap_pack     <= spad_cap_full_beat ? {PKD_MAXI_DATA_W{1'b0}} : spad_cap_merge;
      spad_cap_erased_w <= spad_cap_hdr_erased;
    end
    if (spad_cap_start) begin
      spad_cap_seq_w    <= spad_cap_seq;
      spad_cap_frame_w  <= spad_cap_hdr_frame;
      spad_cap_bank_w   <= spad_cap_u_bank;
      spad_cap_mode_w   <= spad_cap_mode;
      spad_cap_dbeats_w <= spad_cap_dbeats;
      spad_cap_lines_w  <= spad_cap_lines;
    end
  end

  // Buffer data beats and headers

  wire spad_cap_gen_rd;
  wire spad_cap_skip;
  wire [DBEAT_W-1:0] spad_cap_skip_n;
  wire spad_cap_rpop;
  wire spad_cap_head_fetch;
  wire [PKD_MAXI_DATA_W-1:0] spad_cap_drd_data;
  wire [REC_W-1:0] spad_cap_rrd_data;

  pkd_ram_1r1w #(
      .WIDTH (PKD_MAXI_DATA_W),
      .DEPTH (PKD_SPAD_CAP_BEATS),
      .ADDR_W(DATA_AW)
  ) u_data (
      .clk        (clk),
      .ram_wr_en  (spad_cap_dpush),
      .ram_wr_addr(spad_cap_dwr_ptr),
      .ram_wr_data(spad_cap_merge),
      .ram_rd_en  (spad_cap_gen_rd),
      .ram_rd_addr(spad_cap_drd_ptr),
      .ram_rd_data(spad_cap_drd_data)
  );

  pkd_ram_1r1w #(
      .WIDTH (REC_W),
      .DEPTH (PKD_SPAD_CAP_RECS),
      .ADDR_W(REC_AW)
  ) u_rec (
      .clk        (clk),
      .ram_wr_en  (spad_cap_rpush),
      .ram_wr_addr(spad_cap_rwr_ptr),
      .ram_wr_data({
        spad_cap_hdr_epoch, spad_cap_u_void, spad_cap_hdr_lines, spad_cap_hdr_dbeats, spad_cap_hdr
      }),
      .ram_rd_en  (spad_cap_head_fetch),
      .ram_rd_addr(spad_cap_rrd_ptr),
      .ram_rd_data(spad_cap_rrd_data)
  );

  // Count reservations and move the pointers
  wire [DATA_AW:0] spad_cap_dres_add = spad_cap_accept
      ? {{(DATA_AW - DBEAT_W + 1) {1'b0}}, spad_cap_dbeats} : {(DATA_AW + 1) {1'b0}};
  wire [DATA_AW:0] spad_cap_dres_sub = spad_cap_skip
      ? {{(DATA_AW - DBEAT_W + 1) {1'b0}}, spad_cap_skip_n}
      : {{DATA_AW{1'b0}}, spad_cap_gen_rd};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_dres    <= {(DATA_AW + 1) {1'b0}};
      spad_cap_rres    <= {(REC_AW + 1) {1'b0}};
      spad_cap_dwr_ptr <= {DATA_AW{1'b0}};
      spad_cap_drd_ptr <= {DATA_AW{1'b0}};
      spad_cap_rwr_ptr <= {REC_AW{1'b0}};
      spad_cap_rrd_ptr <= {REC_AW{1'b0}};
      spad_cap_rcnt    <= {(REC_AW + 1) {1'b0}};
    end else begin
      spad_cap_dres <= spad_cap_dres + spad_cap_dres_add - spad_cap_dres_sub;
      spad_cap_rres <= spad_cap_rres + {{REC_AW{1'b0}}, spad_cap_accept}
                     - {{REC_AW{1'b0}}, spad_cap_rpop};
      spad_cap_rcnt <= spad_cap_rcnt + {{REC_AW{1'b0}}, spad_cap_rpush}
                     - {{REC_AW{1'b0}}, spad_cap_head_fetch};
      if (spad_cap_dpush) begin
        spad_cap_dwr_ptr <= spad_cap_dwr_ptr + 1'b1;
      end
      if (spad_cap_skip) begin
        spad_cap_drd_ptr <= spad_cap_drd_ptr + {{(DATA_AW - DBEAT_W) {1'b0}}, spad_cap_skip_n};
      end else if (spad_cap_gen_rd) begin
        spad_cap_drd_ptr <= spad_cap_drd_ptr + 1'b1;
      end
      if (spad_cap_rpush) begin
        spad_cap_rwr_ptr <= spad_cap_rwr_ptr + 1'b1;
      end
      if (spad_cap_head_fetch) begin
        spad_cap_rrd_ptr <= spad_cap_rrd_ptr + 1'b1;
      end
    end
  end

  // Fetch the head record, valid one clock after its read
  reg spad_cap_head_pend;
  reg spad_cap_head_valid;

  assign spad_cap_head_fetch = (spad_cap_rcnt != {(REC_AW + 1) {1'b0}})
                             && !spad_cap_head_valid && !spad_cap_head_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_head_pend  <= 1'b0;
      spad_cap_head_valid <= 1'b0;
    end else begin
      spad_cap_head_pend <= spad_cap_head_fetch;
      if (spad_cap_head_pend) begin
        spad_cap_head_valid <= 1'b1;
      end else if (spad_cap_rpop) begin
        spad_cap_head_valid <= 1'b0;
      end
    end
  end

  wire spad_cap_head_epoch = spad_cap_rrd_data[REC_W-1];
  wire spad_cap_head_void = spad_cap_rrd_data[REC_W-2];
  wire [LINES_W-1:0] spad_cap_head_lines = spad_cap_rrd_data[HDR_W+DBEAT_W+:LINES_W];
  wire [DBEAT_W-1:0] spad_cap_head_dbeats = spad_cap_rrd_data[HDR_W+:DBEAT_W];
  wire [HDR_W-1:0] spad_cap_head_hdr = spad_cap_rrd_data[HDR_W-1:0];

  // Place records in the ring

  reg [LINE_W-1:0] spad_cap_wpos;
  reg [FLIGHT_AW:0] spad_cap_fcnt;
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
  wire spad_cap_fits_p = spad_cap_nowrap ? ({1'b0, spad_cap_len} < spad_cap_gap)
                                         : (spad_cap_wrap_use < spad_cap_gap);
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
  reg spad_cap_fits;
  reg [LINE_W-1:0] spad_cap_next;
  reg [LINE_W-1:0] spad_cap_line_addr;
  reg spad_cap_split;
  reg [LINES_W-1:0] spad_cap_lines0;

  always @(posedge clk) begin
    spad_cap_fits      <= spad_cap_fits_p;
    spad_cap_next      <= spad_cap_next_p;
    spad_cap_line_addr <= spad_cap_line_p;
    spad_cap_split     <= spad_cap_split_p;
    spad_cap_lines0    <= spad_cap_lines0_p;
  end

  // Decide the head record
  wire spad_cap_decide = spad_cap_head_valid && spad_cap_planned && !spad_cap_gen;
  wire spad_cap_stale = spad_cap_head_epoch != spad_cap_epoch;
  wire spad_cap_can_go = !spad_cap_aw_busy && (spad_cap_fcnt < PKD_SPAD_CAP_OUT[FLIGHT_AW:0]);
  wire spad_cap_go = spad_cap_decide && !spad_cap_stale && !spad_cap_stopped && !spad_cap_head_void
                   && spad_cap_can_go && spad_cap_fits;
  wire spad_cap_head_drop = spad_cap_decide && !spad_cap_stale
                          && (spad_cap_stopped || spad_cap_head_void
                              || (spad_cap_can_go && !spad_cap_fits && !spad_cap_src));
  assign spad_cap_skip   = spad_cap_decide && (spad_cap_stale || spad_cap_head_drop);
  assign spad_cap_skip_n = spad_cap_head_dbeats;
  assign spad_cap_rpop   = spad_cap_go || spad_cap_skip;

  // The plan is valid from the second clock of a head, and a commit or a placement renews it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_planned <= 1'b0;
    end else begin
      spad_cap_planned <= spad_cap_head_valid && !spad_cap_rpop && !spad_cap_commit;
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

  reg [BEAT_W-1:0] spad_cap_gbeat;
  reg [BEAT_W-1:0] spad_cap_glast;
  reg [BEAT_W-1:0] spad_cap_gsplit;
  reg [DBEAT_W-1:0] spad_cap_gdata;
  reg [HDR_W-1:0] spad_cap_ghdr;
  reg spad_cap_s1_valid;
  reg [1:0] spad_cap_s1_kind;
  reg spad_cap_s1_last;
  reg [1:0] spad_cap_wq_cnt;

  wire [1:0] spad_cap_gkind = (spad_cap_gbeat == {BEAT_W{1'b0}}) ? KIND_HDR
      : (spad_cap_gbeat <= spad_cap_gdata) ? KIND_DATA : KIND_PAD;
  wire [2:0] spad_cap_wq_room = 3'd3 - {1'b0, spad_cap_wq_cnt} - {2'b00, spad_cap_s1_valid};
  wire spad_cap_gen_issue = spad_cap_gen && (spad_cap_wq_room != 3'd0);
  wire spad_cap_gen_end = spad_cap_gen_issue && (spad_cap_gbeat == spad_cap_glast);
  assign spad_cap_gen_rd = spad_cap_gen_issue && (spad_cap_gkind == KIND_DATA);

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
      spad_cap_gbeat  <= {BEAT_W{1'b0}};
      spad_cap_glast  <= {spad_cap_head_lines, 2'b00} - 1'b1;
      spad_cap_gsplit <= {spad_cap_lines0, 2'b00} - 1'b1;
      spad_cap_gdata  <= spad_cap_head_dbeats;
      spad_cap_ghdr   <= spad_cap_head_hdr;
    end else if (spad_cap_gen_issue) begin
      spad_cap_gbeat <= spad_cap_gbeat + 1'b1;
    end
    spad_cap_s1_kind <= spad_cap_gkind;
    spad_cap_s1_last <= (spad_cap_gbeat == spad_cap_glast) || (spad_cap_gbeat == spad_cap_gsplit);
  end

  wire [PKD_MAXI_DATA_W-1:0] spad_cap_s1_data = (spad_cap_s1_kind == KIND_DATA) ? spad_cap_drd_data
      : (spad_cap_s1_kind == KIND_HDR) ? {{(PKD_MAXI_DATA_W - HDR_W) {1'b0}}, spad_cap_ghdr}
      : {PKD_MAXI_DATA_W{1'b0}};

  // Queue three beats in front of the channel
  reg [PKD_MAXI_DATA_W:0] spad_cap_wq[0:2];
  wire spad_cap_w_fire = m_axi_wvalid && m_axi_wready;
  wire [1:0] spad_cap_wq_slot = spad_cap_wq_cnt - {1'b0, spad_cap_w_fire};
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_wq_cnt <= 2'd0;
    end else begin
      spad_cap_wq_cnt <= spad_cap_wq_cnt + {1'b0, spad_cap_s1_valid} - {1'b0, spad_cap_w_fire};
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < 3; entry = entry + 1) begin
      if (spad_cap_s1_valid && (spad_cap_wq_slot == entry[1:0])) begin
        spad_cap_wq[entry] <= {spad_cap_s1_last, spad_cap_s1_data};
      end else if (spad_cap_w_fire && (entry < 2)) begin
        spad_cap_wq[entry] <= spad_cap_wq[entry+1];
      end
    end
  end

  assign m_axi_wvalid = spad_cap_wq_cnt != 2'd0;
  assign m_axi_wdata  = spad_cap_wq[0][PKD_MAXI_DATA_W-1:0];
  assign m_axi_wlast  = spad_cap_wq[0][PKD_MAXI_DATA_W];

  // Match responses and publish records

  reg [FLIGHT_W-1:0] spad_cap_flight[0:PKD_SPAD_CAP_OUT-1];
  reg [FLIGHT_AW-1:0] spad_cap_fwr_ptr;
  reg [FLIGHT_AW-1:0] spad_cap_frd_ptr;
  reg spad_cap_fseen;
  reg spad_cap_ferr;

  wire [FLIGHT_W-1:0] spad_cap_fhead = spad_cap_flight[spad_cap_frd_ptr];
  wire spad_cap_fhead_epoch = spad_cap_fhead[FLIGHT_W-1];
  wire spad_cap_fhead_two = spad_cap_fhead[LINE_W];
  wire [LINE_W-1:0] spad_cap_fhead_next = spad_cap_fhead[LINE_W-1:0];

  assign m_axi_bready = spad_cap_fcnt != {(FLIGHT_AW + 1) {1'b0}};
  wire spad_cap_b_fire = m_axi_bvalid && m_axi_bready;
  wire spad_cap_b_err = m_axi_bresp[1];
  wire spad_cap_b_last = spad_cap_b_fire && (!spad_cap_fhead_two || spad_cap_fseen);
  wire spad_cap_b_live = spad_cap_fhead_epoch == spad_cap_epoch;
  wire spad_cap_err_now = spad_cap_b_fire && spad_cap_b_live && spad_cap_b_err && !spad_cap_commit;
  wire spad_cap_rec_bad = spad_cap_ferr || spad_cap_b_err;
  wire spad_cap_publish = spad_cap_b_last && spad_cap_b_live && !spad_cap_rec_bad
                        && !spad_cap_stopped && !spad_cap_commit;
  wire spad_cap_late_drop = spad_cap_b_last && spad_cap_b_live && !spad_cap_rec_bad
                          && spad_cap_stopped && !spad_cap_commit;

  always @(posedge clk) begin
    if (spad_cap_go) begin
      spad_cap_flight[spad_cap_fwr_ptr] <= {spad_cap_epoch, spad_cap_split, spad_cap_next};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_fwr_ptr <= {FLIGHT_AW{1'b0}};
      spad_cap_frd_ptr <= {FLIGHT_AW{1'b0}};
      spad_cap_fcnt    <= {(FLIGHT_AW + 1) {1'b0}};
      spad_cap_fseen   <= 1'b0;
      spad_cap_ferr    <= 1'b0;
    end else begin
      spad_cap_fcnt <= spad_cap_fcnt + {{FLIGHT_AW{1'b0}}, spad_cap_go}
                     - {{FLIGHT_AW{1'b0}}, spad_cap_b_last};
      if (spad_cap_go) begin
        spad_cap_fwr_ptr <= spad_cap_fwr_ptr + 1'b1;
      end
      if (spad_cap_b_last) begin
        spad_cap_frd_ptr <= spad_cap_frd_ptr + 1'b1;
        spad_cap_fseen   <= 1'b0;
        spad_cap_ferr    <= 1'b0;
      end else if (spad_cap_b_fire) begin
        spad_cap_fseen <= 1'b1;
        spad_cap_ferr  <= spad_cap_b_err;
      end
    end
  end

  // Update the ring state, where a commit wins over every other update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_epoch   <= 1'b0;
      spad_cap_ptr     <= {LINE_W{1'b0}};
      spad_cap_stopped <= 1'b0;
    end else if (spad_cap_commit) begin
      spad_cap_epoch   <= !spad_cap_epoch;
      spad_cap_ptr     <= {LINE_W{1'b0}};
      spad_cap_stopped <= 1'b0;
    end else begin
      if (spad_cap_publish) begin
        spad_cap_ptr <= spad_cap_fhead_next;
      end
      if (spad_cap_err_now) begin
        spad_cap_stopped <= 1'b1;
      end
    end
  end

  // Register the events, up to three drops in one clock
  wire [1:0] spad_cap_drops = {1'b0, spad_cap_refuse} + {1'b0, spad_cap_head_drop}
                            + {1'b0, spad_cap_late_drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_evt_written <= {PKD_EVT_W{1'b0}};
      spad_cap_evt_drop    <= {PKD_EVT_W{1'b0}};
      spad_cap_evt_err     <= {PKD_EVT_W{1'b0}};
    end else begin
      spad_cap_evt_written <= {{(PKD_EVT_W - 1) {1'b0}}, spad_cap_publish};
      spad_cap_evt_drop    <= {{(PKD_EVT_W - 2) {1'b0}}, spad_cap_drops};
      spad_cap_evt_err     <= {{(PKD_EVT_W - 1) {1'b0}}, spad_cap_err_now};
    end
  end

  assign spad_cap_busy = (spad_cap_open && spad_cap_keep) || (spad_cap_rcnt != {(REC_AW + 1) {1'b0}})
                       || spad_cap_head_pend || spad_cap_head_valid || spad_cap_gen
                       || spad_cap_s1_valid || (spad_cap_wq_cnt != 2'd0) || spad_cap_aw_busy
                       || (spad_cap_fcnt != {(FLIGHT_AW + 1) {1'b0}});

endmodule
