// Post-processing output buffer

module pkd_pp_obuf #(
    parameter integer LANES = 4,
    parameter integer ROWS  = 32,
    parameter integer COLS  = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       pp_ob_wr_en,
    input  wire                       pp_ob_wr_slot,
    input  wire [                4:0] pp_ob_wr_row,
    input  wire [           COLS-1:0] pp_ob_wr_mask,
    input  wire [        16*COLS-1:0] pp_ob_wr_data,
    input  wire                       pp_ob_close,
    input  wire                       pp_ob_close_slot,
    input  wire [                4:0] pp_ob_close_wcnt,
    input  wire [                5:0] pp_ob_close_n,
    output reg  [                1:0] pp_obuf_busy,
    input  wire [$clog2(LANES+1)-1:0] seq_tag_cnt,
    input  wire [          LANES-1:0] seq_tag_erase,
    input  wire [        2*LANES-1:0] seq_tag_type,
    input  wire [        4*LANES-1:0] seq_tag_desc,
    input  wire [          LANES-1:0] seq_tag_bank,
    input  wire [          LANES-1:0] seq_tag_fstart,
    input  wire [          LANES-1:0] seq_tag_flast,
    output wire [$clog2(LANES+1)-1:0] pp_tag_pop,
    output reg                        pp_eq_valid,
    input  wire                       dmap_eq_ready,
    output wire [$clog2(LANES+1)-1:0] pp_eq_cnt,
    output wire [        8*LANES-1:0] pp_eq_i,
    output wire [        8*LANES-1:0] pp_eq_q,
    output wire [          LANES-1:0] pp_eq_erase,
    output wire [        2*LANES-1:0] pp_eq_type,
    output wire [        4*LANES-1:0] pp_eq_desc,
    output wire [          LANES-1:0] pp_eq_bank,
    output wire [          LANES-1:0] pp_eq_fstart,
    output wire [          LANES-1:0] pp_eq_flast,
    output wire [          LANES-1:0] pp_eq_wlast
);

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer LOG2L = $clog2(LANES);
  localparam integer DEPTH_SLOT = ROWS / LANES;
  localparam integer SUB_W = (DEPTH_SLOT > 1) ? $clog2(DEPTH_SLOT) : 1;
  localparam integer ADDR_W = SUB_W + 1;
  localparam integer QUEUE_W = 1 + 5 + 6;
  localparam integer FIFO_N = 3;

  // Output queue entry fields
  localparam integer E_CNT = 0;
  localparam integer E_I = E_CNT + CNT_W;
  localparam integer E_Q = E_I + 8 * LANES;
  localparam integer E_ERASE = E_Q + 8 * LANES;
  localparam integer E_TYPE = E_ERASE + LANES;
  localparam integer E_DESC = E_TYPE + 2 * LANES;
  localparam integer E_BANK = E_DESC + 4 * LANES;
  localparam integer E_FSTART = E_BANK + LANES;
  localparam integer E_FLAST = E_FSTART + LANES;
  localparam integer E_WLAST = E_FLAST + LANES;
  localparam integer E_W = E_WLAST + LANES;

  // Closed batches per slot, read in slot turn because batches alternate slots
  reg [QUEUE_W-2:0] pp_ob_slot_info[0:1];
  reg pp_ob_rd_slot;

  // Read position
  reg [4:0] pp_ob_rd_win;
  reg [5:0] pp_ob_rd_sym;

  // Read in flight
  reg pp_ob_vld_s1;
  reg [CNT_W-1:0] pp_ob_cnt_s1;
  reg [4:0] pp_ob_win_s1;
  reg pp_ob_wlast_s1;
  reg [LANES-1:0] pp_ob_erase_s1;
  reg [2*LANES-1:0] pp_ob_type_s1;
  reg [4*LANES-1:0] pp_ob_desc_s1;
  reg [LANES-1:0] pp_ob_bank_s1;
  reg [LANES-1:0] pp_ob_fstart_s1;
  reg [LANES-1:0] pp_ob_flast_s1;

  // Output queue, entry 0 at the port
  reg [E_W-1:0] pp_ob_ent[0:FIFO_N-1];
  reg [1:0] pp_ob_fill;

  wire pp_ob_head_slot;
  wire [4:0] pp_ob_head_wcnt;
  wire [5:0] pp_ob_head_n;
  wire [5:0] pp_ob_left;
  wire [CNT_W-1:0] pp_ob_beat_cnt;
  wire pp_ob_beat_wlast;
  wire pp_ob_slot_done;
  wire pp_ob_room;
  wire pp_ob_issue;
  wire [ADDR_W-1:0] pp_ob_rd_addr;
  wire [ADDR_W-1:0] pp_ob_wr_addr;
  wire [16*COLS*LANES-1:0] pp_ob_rd_data;
  wire [E_W-1:0] pp_ob_new;
  wire pp_ob_pop;
  wire [1:0] pp_ob_fill_pop;
  wire [1:0] pp_ob_fill_nx;

  genvar b;
  genvar c;
  genvar l;

  // Bank rows by symbol so a window reads LANES symbols per clock
  // Symbol n of window c lives in bank n mod LANES, RAM c, so a row write touches one bank and a beat
  // read touches one RAM per bank. Per-window RAMs give the write mask without a masked macro.
  assign pp_ob_wr_addr = {pp_ob_wr_slot, pp_ob_wr_row[LOG2L+:SUB_W]};
  assign pp_ob_rd_addr = {pp_ob_head_slot, pp_ob_rd_sym[LOG2L+:SUB_W]};

  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_bank
      for (c = 0; c < COLS; c = c + 1) begin : g_win
        wire pp_ob_bank_hit;

        if (LANES > 1) begin : g_sel
          assign pp_ob_bank_hit = (pp_ob_wr_row[LANE_W-1:0] == b);
        end else begin : g_one
          assign pp_ob_bank_hit = 1'b1;
        end

        pkd_ram_1r1w #(
            .WIDTH (16),
            .DEPTH (2 * DEPTH_SLOT),
            .ADDR_W(ADDR_W)
        ) u_ram (
            .clk        (clk),
            .ram_wr_en  (pp_ob_wr_en && pp_ob_bank_hit && pp_ob_wr_mask[c]),
            .ram_wr_addr(pp_ob_wr_addr),
            .ram_wr_data(pp_ob_wr_data[16*c+:16]),
            .ram_rd_en  (pp_ob_issue && (pp_ob_rd_win == c)),
            .ram_rd_addr(pp_ob_rd_addr),
            .ram_rd_data(pp_ob_rd_data[16*(b*COLS+c)+:16])
        );
      end
    end
  endgenerate

  // Track closed batches
  wire [QUEUE_W-2:0] pp_ob_head_info = pp_ob_slot_info[pp_ob_rd_slot];
  wire pp_ob_head_valid = pp_obuf_busy[pp_ob_rd_slot];
  assign pp_ob_head_slot = pp_ob_rd_slot;
  assign pp_ob_head_wcnt = pp_ob_head_info[4:0];
  assign pp_ob_head_n = pp_ob_head_info[10:5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_ob_rd_slot <= 1'b0;
      pp_obuf_busy  <= 2'b00;
    end else begin
      if (pp_ob_issue && pp_ob_slot_done) begin
        pp_obuf_busy[pp_ob_head_slot] <= 1'b0;
        pp_ob_rd_slot <= ~pp_ob_rd_slot;
      end
      if (pp_ob_close) begin
        pp_obuf_busy[pp_ob_close_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pp_ob_close) begin
      pp_ob_slot_info[pp_ob_close_slot] <= {pp_ob_close_n, pp_ob_close_wcnt};
    end
  end

  // Form the next beat of the head window
  assign pp_ob_left = pp_ob_head_n - pp_ob_rd_sym;
  assign pp_ob_beat_wlast = (pp_ob_left <= LANES[5:0]);
  assign pp_ob_beat_cnt = pp_ob_beat_wlast ? pp_ob_left[CNT_W-1:0] : LANES[CNT_W-1:0];
  assign pp_ob_slot_done = pp_ob_beat_wlast && (pp_ob_rd_win == pp_ob_head_wcnt - 1'b1);

  // Fetch only when the queue has room for every read in flight and the tags are there
  assign pp_ob_room = ({1'b0, pp_ob_fill} + {2'b00, pp_ob_vld_s1}) < FIFO_N[2:0];
  assign pp_ob_issue = pp_ob_head_valid && pp_ob_room && (seq_tag_cnt >= pp_ob_beat_cnt);
  assign pp_tag_pop = pp_ob_issue ? pp_ob_beat_cnt : {CNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_ob_rd_win <= 5'd0;
      pp_ob_rd_sym <= 6'd0;
      pp_ob_vld_s1 <= 1'b0;
    end else begin
      pp_ob_vld_s1 <= pp_ob_issue;
      if (pp_ob_issue) begin
        if (pp_ob_beat_wlast) begin
          pp_ob_rd_sym <= 6'd0;
          pp_ob_rd_win <= pp_ob_slot_done ? 5'd0 : pp_ob_rd_win + 1'b1;
        end else begin
          pp_ob_rd_sym <= pp_ob_rd_sym + LANES[5:0];
        end
      end
    end
  end

  // Carry the tags beside the RAM read
  always @(posedge clk) begin
    if (pp_ob_issue) begin
      pp_ob_cnt_s1 <= pp_ob_beat_cnt;
      pp_ob_win_s1 <= pp_ob_rd_win;
      pp_ob_wlast_s1 <= pp_ob_beat_wlast;
      pp_ob_erase_s1 <= seq_tag_erase;
      pp_ob_type_s1 <= seq_tag_type;
      pp_ob_desc_s1 <= seq_tag_desc;
      pp_ob_bank_s1 <= seq_tag_bank;
      pp_ob_fstart_s1 <= seq_tag_fstart;
      pp_ob_flast_s1 <= seq_tag_flast;
    end
  end

  // Assemble the beat from the head window of every bank
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [15:0] pp_ob_sym;

      assign pp_ob_sym = pp_ob_rd_data[16*(l*COLS)+16*pp_ob_win_s1+:16];
      assign pp_ob_new[E_I+8*l+:8] = pp_ob_sym[7:0];
      assign pp_ob_new[E_Q+8*l+:8] = pp_ob_sym[15:8];
      assign pp_ob_new[E_WLAST+l] = pp_ob_wlast_s1 && (pp_ob_cnt_s1 == l + 1);
    end
  endgenerate

  assign pp_ob_new[E_CNT+:CNT_W] = pp_ob_cnt_s1;
  assign pp_ob_new[E_ERASE+:LANES] = pp_ob_erase_s1;
  assign pp_ob_new[E_TYPE+:2*LANES] = pp_ob_type_s1;
  assign pp_ob_new[E_DESC+:4*LANES] = pp_ob_desc_s1;
  assign pp_ob_new[E_BANK+:LANES] = pp_ob_bank_s1;
  assign pp_ob_new[E_FSTART+:LANES] = pp_ob_fstart_s1;
  assign pp_ob_new[E_FLAST+:LANES] = pp_ob_flast_s1;

  // Queue beats for the demapper
  assign pp_ob_pop = pp_eq_valid && dmap_eq_ready;
  assign pp_ob_fill_pop = pp_ob_fill - {1'b0, pp_ob_pop};
  assign pp_ob_fill_nx = pp_ob_fill_pop + {1'b0, pp_ob_vld_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_ob_fill  <= 2'd0;
      pp_eq_valid <= 1'b0;
    end else begin
      pp_ob_fill  <= pp_ob_fill_nx;
      pp_eq_valid <= (pp_ob_fill_nx != 2'd0);
    end
  end

  always @(posedge clk) begin
    if (pp_ob_vld_s1 && pp_ob_fill_pop == 2'd0) begin
      pp_ob_ent[0] <= pp_ob_new;
    end else if (pp_ob_pop) begin
      pp_ob_ent[0] <= pp_ob_ent[1];
    end
    if (pp_ob_vld_s1 && pp_ob_fill_pop == 2'd1) begin
      pp_ob_ent[1] <= pp_ob_new;
    end else if (pp_ob_pop) begin
      pp_ob_ent[1] <= pp_ob_ent[2];
    end
    if (pp_ob_vld_s1 && pp_ob_fill_pop == 2'd2) begin
      pp_ob_ent[2] <= pp_ob_new;
    end
  end

  // Drive the equalized symbol stream
  assign pp_eq_cnt = pp_ob_ent[0][E_CNT+:CNT_W];
  assign pp_eq_i = pp_ob_ent[0][E_I+:8*LANES];
  assign pp_eq_q = pp_ob_ent[0][E_Q+:8*LANES];
  assign pp_eq_erase = pp_ob_ent[0][E_ERASE+:LANES];
  assign pp_eq_type = pp_ob_ent[0][E_TYPE+:2*LANES];
  assign pp_eq_desc = pp_ob_ent[0][E_DESC+:4*LANES];
  assign pp_eq_bank = pp_ob_ent[0][E_BANK+:LANES];
  assign pp_eq_fstart = pp_ob_ent[0][E_FSTART+:LANES];
  assign pp_eq_flast = pp_ob_ent[0][E_FLAST+:LANES];
  assign pp_eq_wlast = pp_ob_ent[0][E_WLAST+:LANES];

endmodule
