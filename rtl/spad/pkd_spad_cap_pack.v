// Capture record assembly

module pkd_spad_cap_pack #(
    parameter integer LANES = 4
) (
    clk,
    rst_n,
    spad_cap_mode,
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
    spad_cap_epoch,
    spad_cap_stopped,
    spad_cap_data_reserved,
    spad_cap_rec_reserved,
    spad_cap_ready,
    spad_cap_accept,
    spad_cap_refuse,
    spad_cap_data_beats,
    spad_cap_data_push,
    spad_cap_rec_push,
    spad_cap_merge,
    spad_cap_rec,
    spad_cap_seq,
    spad_cap_hold
);

  `include "pkd_defs.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer SYM_W = 2 * PKD_EQ_W;
  localparam integer BEAT_SYMS = PKD_MAXI_DATA_W / SYM_W;
  localparam integer HDR_W = 64;
  localparam integer DATA_AW = $clog2(PKD_SPAD_CAP_BEATS);
  localparam integer REC_AW = $clog2(PKD_SPAD_CAP_RECS);
  localparam integer IN_N = 4;
  localparam integer IN_CNT_W = 3;
  localparam integer DBEAT_W = 4;
  localparam integer LINES_W = 2;
  localparam integer REC_W = 2 + LINES_W + DBEAT_W + HDR_W;

  input wire clk;
  input wire rst_n;

  // Active settings
  input wire [1:0] spad_cap_mode;
  input wire [PKD_SEQ_STEP_W-1:0] spad_cap_step;
  input wire [PKD_SEQ_K1_W-1:0] spad_cap_k1;
  input wire spad_cap_commit;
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

  // Ring state and buffer reservations
  input wire spad_cap_epoch;
  input wire spad_cap_stopped;
  input wire [DATA_AW:0] spad_cap_data_reserved;
  input wire [REC_AW:0] spad_cap_rec_reserved;

  // Window starts, buffer writes and status
  output wire spad_cap_ready;
  output wire spad_cap_accept;
  output wire spad_cap_refuse;
  output wire [DBEAT_W-1:0] spad_cap_data_beats;
  output wire spad_cap_data_push;
  output wire spad_cap_rec_push;
  output reg [PKD_MAXI_DATA_W-1:0] spad_cap_merge;
  output wire [REC_W-1:0] spad_cap_rec;
  output reg [31:0] spad_cap_seq;
  output wire spad_cap_hold;

  wire spad_cap_in_mode = spad_cap_mode == PKD_SPAD_CAP_INPUT;

  // Derive the record shape from the window step or K1
  wire [7:0] spad_cap_items = spad_cap_in_mode ? {1'b0, spad_cap_k1} : {2'b00, spad_cap_step};
  assign spad_cap_data_beats = spad_cap_items[DBEAT_W+2:3] + {3'b000, |spad_cap_items[2:0]};
  wire [8:0] spad_cap_bytes_rounded = {spad_cap_items, 1'b0} + 9'd79;
  wire [LINES_W-1:0] spad_cap_lines = spad_cap_bytes_rounded[LINES_W+5:6];

  // Item counts above the record shape are zero for every legal geometry
  // verilator lint_off UNUSEDSIGNAL
  wire spad_cap_shape_unused = ^{spad_cap_items, spad_cap_bytes_rounded};
  // verilator lint_on UNUSEDSIGNAL

  // Select the stream of the mode, output beats widened to four items
  wire spad_cap_stream_take = spad_cap_in_mode ? seq_cap_valid : spad_cap_take;
  wire [IN_CNT_W-1:0] spad_cap_cnt_wide;
  wire [IN_N-1:0] spad_cap_erase_wide;
  wire [IN_CNT_W-1:0] spad_cap_stream_cnt = spad_cap_in_mode ? 3'd4 : spad_cap_cnt_wide;
  wire [4*SYM_W-1:0] spad_cap_stream_data;
  wire [IN_N-1:0] spad_cap_stream_erase = spad_cap_in_mode ? {IN_N{seq_cap_zero}}
      : spad_cap_erase_wide;

  generate
    if (CNT_W < IN_CNT_W) begin : g_cnt_wide
      assign spad_cap_cnt_wide = {{(IN_CNT_W - CNT_W) {1'b0}}, spad_cap_cnt};
    end else begin : g_cnt_same
      assign spad_cap_cnt_wide = spad_cap_cnt;
    end
  endgenerate

  wire spad_cap_stream_bank = spad_cap_in_mode ? seq_cap_bank : spad_cap_bank;
  wire [PKD_DESC_IDX_W-1:0] spad_cap_stream_desc = spad_cap_in_mode ? seq_cap_desc : spad_cap_desc;
  wire spad_cap_stream_fstart = spad_cap_in_mode ? seq_cap_fstart : spad_cap_fstart;
  wire spad_cap_stream_wlast = spad_cap_in_mode ? seq_cap_last : spad_cap_wlast;
  wire spad_cap_stream_void = spad_cap_in_mode && seq_cap_void;
  wire spad_cap_stream_flag = spad_cap_in_mode && (seq_cap_erased || seq_cap_zero);

  reg spad_cap_open;
  reg spad_cap_keep;
  reg spad_cap_open_epoch;
  reg [2:0] spad_cap_pos;
  reg [PKD_MAXI_DATA_W-1:0] spad_cap_pack;
  reg spad_cap_open_erased;
  reg [1:0] spad_cap_open_mode;
  reg spad_cap_open_bank;
  reg [PKD_DESC_FRAME_W-1:0] spad_cap_open_frame;
  reg [7:0] spad_cap_window_index;
  reg [31:0] spad_cap_open_seq;
  reg [DBEAT_W-1:0] spad_cap_open_data_beats;
  reg [LINES_W-1:0] spad_cap_open_lines;

  wire spad_cap_on = (spad_cap_mode == PKD_SPAD_CAP_OUTPUT) || spad_cap_in_mode;
  wire spad_cap_start = spad_cap_stream_take && !spad_cap_open && spad_cap_on;
  wire spad_cap_beat = spad_cap_stream_take && (spad_cap_open || spad_cap_on);

  // Check room for a whole record at its first beat
  wire [DATA_AW:0] spad_cap_data_need = spad_cap_data_reserved + {{(DATA_AW - DBEAT_W + 1) {1'b0}}, spad_cap_data_beats};
  wire spad_cap_room = (spad_cap_data_need <= PKD_SPAD_CAP_BEATS[DATA_AW:0])
                     && (spad_cap_rec_reserved < PKD_SPAD_CAP_RECS[REC_AW:0]);
  assign spad_cap_accept = spad_cap_start && !spad_cap_stopped && spad_cap_room
                         && !spad_cap_stream_void;
  assign spad_cap_ready = spad_cap_open || spad_cap_stopped || spad_cap_room;
  assign spad_cap_refuse = spad_cap_start && !spad_cap_accept;
  wire spad_cap_kept = spad_cap_open ? spad_cap_keep : spad_cap_accept;
  assign spad_cap_hold = spad_cap_open && spad_cap_keep;

  // Zero the erased symbols of this beat
  wire [IN_N-1:0] spad_cap_lane_on;
  wire [SYM_W*IN_N-1:0] spad_cap_sym;

  genvar lane;
  generate
    for (lane = 0; lane < IN_N; lane = lane + 1) begin : g_lane
      if (lane < LANES) begin : g_out
        assign spad_cap_erase_wide[lane] = spad_cap_erase[lane];
        assign spad_cap_stream_data[SYM_W*lane+:SYM_W] = spad_cap_in_mode
            ? seq_cap_data[SYM_W*lane+:SYM_W]
            : {spad_cap_q[PKD_EQ_W*lane+:PKD_EQ_W], spad_cap_i[PKD_EQ_W*lane+:PKD_EQ_W]};
      end else begin : g_in
        assign spad_cap_erase_wide[lane] = 1'b0;
        assign spad_cap_stream_data[SYM_W*lane+:SYM_W] = spad_cap_in_mode
            ? seq_cap_data[SYM_W*lane+:SYM_W] : {SYM_W{1'b0}};
      end
      assign spad_cap_lane_on[lane] = lane < spad_cap_stream_cnt;
      assign spad_cap_sym[SYM_W*lane+:SYM_W] = spad_cap_stream_erase[lane] ? {SYM_W{1'b0}}
          : spad_cap_stream_data[SYM_W*lane+:SYM_W];
    end
  endgenerate

  // Place the beat at its position in the data beat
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

  wire [3:0] spad_cap_pos_end = {1'b0, spad_cap_pos} + {1'b0, spad_cap_stream_cnt};
  wire spad_cap_full_beat = spad_cap_pos_end[3] || spad_cap_stream_wlast;
  assign spad_cap_data_push = spad_cap_beat && spad_cap_kept && spad_cap_full_beat;
  assign spad_cap_rec_push  = spad_cap_beat && spad_cap_kept && spad_cap_stream_wlast;

  // Collect the header fields of the current window
  wire [PKD_DESC_W-1:0] spad_cap_desc_entry =
      fsc_desc_tab[PKD_DESC_W*spad_cap_stream_desc+:PKD_DESC_W];
  wire [31:0] spad_cap_hdr_seq = spad_cap_open ? spad_cap_open_seq : spad_cap_seq;
  wire [7:0] spad_cap_hdr_window_index = spad_cap_open ? spad_cap_window_index
      : (spad_cap_stream_fstart && !spad_cap_src) ? 8'd0
      : spad_cap_window_index + 8'd1;
  wire [PKD_DESC_FRAME_W-1:0] spad_cap_hdr_frame = spad_cap_open ? spad_cap_open_frame
      : spad_cap_src ? {PKD_DESC_FRAME_W{1'b0}}
      : spad_cap_desc_entry[PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W];
  wire spad_cap_hdr_bank = spad_cap_open ? spad_cap_open_bank : spad_cap_stream_bank;
  wire spad_cap_hdr_erased = (spad_cap_open && spad_cap_open_erased) || spad_cap_stream_flag
                           || |(spad_cap_stream_erase & spad_cap_lane_on);
  wire [1:0] spad_cap_hdr_mode = spad_cap_open ? spad_cap_open_mode : spad_cap_mode;
  wire [7:0] spad_cap_hdr_flags = {4'd0, spad_cap_hdr_erased, spad_cap_hdr_bank, spad_cap_hdr_mode};
  wire [HDR_W-1:0] spad_cap_hdr = {
    spad_cap_hdr_flags, spad_cap_hdr_window_index, spad_cap_hdr_frame, spad_cap_hdr_seq
  };
  wire [DBEAT_W-1:0] spad_cap_hdr_data_beats = spad_cap_open ? spad_cap_open_data_beats
      : spad_cap_data_beats;
  wire [LINES_W-1:0] spad_cap_hdr_lines = spad_cap_open ? spad_cap_open_lines : spad_cap_lines;
  wire spad_cap_hdr_epoch = spad_cap_open ? spad_cap_open_epoch : spad_cap_epoch;

  assign spad_cap_rec = {
    spad_cap_hdr_epoch,
    spad_cap_stream_void,
    spad_cap_hdr_lines,
    spad_cap_hdr_data_beats,
    spad_cap_hdr
  };

  // Only the frame number of the descriptor is recorded
  // verilator lint_off UNUSEDSIGNAL
  wire spad_cap_desc_unused = ^spad_cap_desc_entry;
  // verilator lint_on UNUSEDSIGNAL

  // Track the open window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_open         <= 1'b0;
      spad_cap_keep         <= 1'b0;
      spad_cap_open_epoch   <= 1'b0;
      spad_cap_pos          <= 3'd0;
      spad_cap_seq          <= 32'd0;
      spad_cap_window_index <= 8'hFF;
    end else begin
      if (spad_cap_beat) begin
        spad_cap_open <= !spad_cap_stream_wlast;
        spad_cap_pos  <= spad_cap_stream_wlast ? 3'd0 : spad_cap_pos_end[2:0];
      end
      if (spad_cap_start) begin
        spad_cap_keep         <= spad_cap_accept;
        spad_cap_open_epoch   <= spad_cap_epoch;
        spad_cap_window_index <= spad_cap_hdr_window_index;
      end
      if (spad_cap_src_go) begin
        spad_cap_window_index <= 8'hFF;
      end
      if (spad_cap_commit) begin
        spad_cap_seq          <= 32'd0;
        spad_cap_window_index <= 8'hFF;
      end else if (spad_cap_start) begin
        spad_cap_seq <= spad_cap_seq + 32'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (spad_cap_beat) begin
      spad_cap_pack        <= spad_cap_full_beat ? {PKD_MAXI_DATA_W{1'b0}} : spad_cap_merge;
      spad_cap_open_erased <= spad_cap_hdr_erased;
    end
    if (spad_cap_start) begin
      spad_cap_open_seq        <= spad_cap_seq;
      spad_cap_open_frame      <= spad_cap_hdr_frame;
      spad_cap_open_bank       <= spad_cap_stream_bank;
      spad_cap_open_mode       <= spad_cap_mode;
      spad_cap_open_data_beats <= spad_cap_data_beats;
      spad_cap_open_lines      <= spad_cap_lines;
    end
  end

endmodule
