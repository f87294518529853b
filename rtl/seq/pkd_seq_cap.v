// Input-window capture reader

module pkd_seq_cap #(
    parameter integer BANK_WORDS = 256,
    parameter integer REC_DEPTH  = 1024,
    parameter integer IDX_W      = 16
) (
    clk,
    rst_n,
    seq_clr,
    geo_segw,
    geo_nseg,
    geo_k4,
    geo_lead_seg,
    geo_lead_off,
    spad_cap_in_on,
    seq_rec_valid,
    seq_rec_fs,
    seq_rec_desc,
    seq_rec_bad,
    seq_rec_held,
    seq_tb_push,
    seq_tb_wcnt,
    seq_tb_bank,
    seq_tb_ok,
    seq_seg_done,
    seq_tile_rd,
    seq_rd_data,
    seq_cap_rd_en,
    seq_cap_rd_addr,
    seq_cap_valid,
    seq_cap_data,
    seq_cap_last,
    seq_cap_void,
    seq_cap_zero,
    seq_cap_erased,
    seq_cap_bank,
    seq_cap_desc,
    seq_cap_fstart,
    seq_cap_busy
);

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer REC_AW = $clog2(REC_DEPTH);
  localparam integer REC_ENTRY_W = 7;
  localparam integer BATCH_N = 8;
  localparam integer BATCH_AW = 3;
  localparam integer BATCH_ENTRY_W = 5 + 16 + 16;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  // Window geometry
  input wire [4:0] geo_segw;
  input wire [SLOT_W:0] geo_nseg;
  input wire [4:0] geo_k4;
  input wire [4:0] geo_lead_seg;
  input wire [4:0] geo_lead_off;
  input wire spad_cap_in_on;

  // Window records and batches, both in window order
  input wire seq_rec_valid;
  input wire seq_rec_fs;
  input wire [3:0] seq_rec_desc;
  input wire seq_rec_bad;
  input wire seq_rec_held;
  input wire seq_tb_push;
  input wire [4:0] seq_tb_wcnt;
  input wire [15:0] seq_tb_bank;
  input wire [15:0] seq_tb_ok;

  // Store writer progress and the shared read port
  input wire [IDX_W-1:0] seq_seg_done;
  input wire seq_tile_rd;
  input wire [4*64-1:0] seq_rd_data;
  output reg [3:0] seq_cap_rd_en;
  output reg [BANK_AW-1:0] seq_cap_rd_addr;

  // Sample words to the capture writer
  output reg seq_cap_valid;
  output reg [63:0] seq_cap_data;
  output reg seq_cap_last;
  output reg seq_cap_void;
  output reg seq_cap_zero;
  output reg seq_cap_erased;
  output reg seq_cap_bank;
  output reg [3:0] seq_cap_desc;
  output reg seq_cap_fstart;
  output wire seq_cap_busy;

  // Queue the records, counting those that find the queue full
  reg [REC_AW-1:0] rec_wr;
  reg [REC_AW-1:0] rec_rd;
  reg [REC_AW:0] rec_cnt;
  reg [IDX_W-1:0] rec_lost;
  reg rec_fetch_pend;
  reg rec_head_valid;
  wire [REC_ENTRY_W-1:0] rec_rdata;
  wire rec_room = (rec_cnt < REC_DEPTH[REC_AW:0]) && (rec_lost == {IDX_W{1'b0}});
  wire rec_push = seq_rec_valid && spad_cap_in_on && rec_room;
  wire rec_miss = seq_rec_valid && spad_cap_in_on && !rec_room;
  wire rec_fetch = (rec_cnt != {(REC_AW + 1) {1'b0}}) && !rec_head_valid && !rec_fetch_pend;

  pkd_ram_1r1w #(
      .WIDTH (REC_ENTRY_W),
      .DEPTH (REC_DEPTH),
      .ADDR_W(REC_AW)
  ) u_rec_queue (
      .clk        (clk),
      .ram_wr_en  (rec_push),
      .ram_wr_addr(rec_wr),
      .ram_wr_data({seq_rec_desc, seq_rec_fs, seq_rec_held, seq_rec_bad}),
      .ram_rd_en  (rec_fetch),
      .ram_rd_addr(rec_rd),
      .ram_rd_data(rec_rdata)
  );

  // Queue the batches, counting windows of batches that find the queue full
  reg [BATCH_ENTRY_W-1:0] batch_queue[0:BATCH_N-1];
  reg [BATCH_AW-1:0] batch_wr;
  reg [BATCH_AW-1:0] batch_rd;
  reg [BATCH_AW:0] batch_cnt;
  reg [IDX_W-1:0] batch_lost;
  reg [4:0] batch_idx;
  wire batch_room = (batch_cnt < BATCH_N[BATCH_AW:0]) && (batch_lost == {IDX_W{1'b0}});
  wire batch_push = seq_tb_push && spad_cap_in_on && (seq_tb_wcnt != 5'd0) && batch_room;
  wire batch_miss = seq_tb_push && spad_cap_in_on && !batch_room;
  wire [BATCH_ENTRY_W-1:0] batch_head = batch_queue[batch_rd];
  wire [4:0] batch_head_wcnt = batch_head[BATCH_ENTRY_W-1-:5];
  wire [15:0] batch_head_bank = batch_head[31:16];
  wire [15:0] batch_head_ok = batch_head[15:0];

  always @(posedge clk) begin
    if (batch_push) begin
      batch_queue[batch_wr] <= {seq_tb_wcnt, seq_tb_bank, seq_tb_ok};
    end
  end

  // Take the next window when both its record and its batch are known
  // A window with no record or no batch leaves as a void record in the clock after its take, so the
  // reader keeps up with one lost window per clock and its backlog stays bounded.
  reg cap_act;
  wire rec_avail = rec_head_valid || ((rec_cnt == {(REC_AW + 1) {1'b0}}) && !rec_fetch_pend && (rec_lost != {IDX_W{1'b0}}));
  wire batch_avail = (batch_cnt != {(BATCH_AW + 1) {1'b0}}) || (batch_lost != {IDX_W{1'b0}});
  wire cap_take = !cap_act && rec_avail && batch_avail && !seq_clr;
  wire take_rec_lost = !rec_head_valid;
  wire take_bat_lost = (batch_cnt == {(BATCH_AW + 1) {1'b0}});
  wire take_bat_end = !take_bat_lost && (batch_idx == batch_head_wcnt - 5'd1);
  wire take_ok = !take_bat_lost && batch_head_ok[batch_idx[3:0]];
  wire take_bank = !take_bat_lost && batch_head_bank[batch_idx[3:0]];
  wire take_void = take_rec_lost || take_bat_lost;
  wire take_walk = cap_take && !take_void;
  wire take_skip = cap_take && take_void;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wr <= {REC_AW{1'b0}};
      rec_rd <= {REC_AW{1'b0}};
      rec_cnt <= {(REC_AW + 1) {1'b0}};
      rec_lost <= {IDX_W{1'b0}};
      rec_fetch_pend <= 1'b0;
      rec_head_valid <= 1'b0;
      batch_wr <= {BATCH_AW{1'b0}};
      batch_rd <= {BATCH_AW{1'b0}};
      batch_cnt <= {(BATCH_AW + 1) {1'b0}};
      batch_lost <= {IDX_W{1'b0}};
      batch_idx <= 5'd0;
    end else if (seq_clr) begin
      rec_wr <= {REC_AW{1'b0}};
      rec_rd <= {REC_AW{1'b0}};
      rec_cnt <= {(REC_AW + 1) {1'b0}};
      rec_lost <= {IDX_W{1'b0}};
      rec_fetch_pend <= 1'b0;
      rec_head_valid <= 1'b0;
      batch_wr <= {BATCH_AW{1'b0}};
      batch_rd <= {BATCH_AW{1'b0}};
      batch_cnt <= {(BATCH_AW + 1) {1'b0}};
      batch_lost <= {IDX_W{1'b0}};
      batch_idx <= 5'd0;
    end else begin
      if (rec_push) begin
        rec_wr <= rec_wr + 1'b1;
      end
      if (rec_fetch) begin
        rec_rd <= rec_rd + 1'b1;
      end
      rec_cnt <= rec_cnt + {{REC_AW{1'b0}}, rec_push} - {{REC_AW{1'b0}}, rec_fetch};
      rec_fetch_pend <= rec_fetch;
      if (rec_fetch_pend) begin
        rec_head_valid <= 1'b1;
      end else if (cap_take && !take_rec_lost) begin
        rec_head_valid <= 1'b0;
      end
      rec_lost <= rec_lost + {{(IDX_W - 1) {1'b0}}, rec_miss}
               - {{(IDX_W - 1) {1'b0}}, cap_take && take_rec_lost};

      if (batch_push) begin
        batch_wr <= batch_wr + 1'b1;
      end
      if (cap_take && take_bat_end) begin
        batch_rd  <= batch_rd + 1'b1;
        batch_idx <= 5'd0;
      end else if (cap_take && !take_bat_lost) begin
        batch_idx <= batch_idx + 5'd1;
      end
      batch_cnt <= batch_cnt + {{BATCH_AW{1'b0}}, batch_push} - {{BATCH_AW{1'b0}}, cap_take && take_bat_end};
      batch_lost <= batch_lost + (batch_miss ? {{(IDX_W - 5) {1'b0}}, seq_tb_wcnt} : {IDX_W{1'b0}})
               - {{(IDX_W - 1) {1'b0}}, cap_take && take_bat_lost};
    end
  end

  // Hold the head record
  reg [REC_ENTRY_W-1:0] rec_head;

  always @(posedge clk) begin
    if (rec_fetch_pend) begin
      rec_head <= rec_rdata;
    end
  end

  wire [3:0] head_desc = rec_head[6:3];
  wire head_fs = rec_head[2];
  wire head_held = rec_head[1];
  wire head_bad = rec_head[0];

  // Window number and ring slot of the window's own segment
  reg [IDX_W-1:0] cap_win;
  reg [SLOT_W-1:0] cap_own;
  wire [SLOT_W-1:0] own_inc = ({1'b0, cap_own} == geo_nseg - 1'b1) ? {SLOT_W{1'b0}} : cap_own + 1'b1;
  wire [SLOT_W:0] first_raw = {1'b0, cap_own} - {{(SLOT_W - 4) {1'b0}}, geo_lead_seg};
  // The wrapped slot is below the ring size
  // verilator lint_off UNUSEDSIGNAL
  wire [SLOT_W:0] first_wrap = first_raw[SLOT_W] ? first_raw + geo_nseg : first_raw;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_win <= {IDX_W{1'b0}};
      cap_own <= {SLOT_W{1'b0}};
    end else if (seq_clr) begin
      cap_win <= {IDX_W{1'b0}};
      cap_own <= {SLOT_W{1'b0}};
    end else if (cap_take) begin
      cap_win <= cap_win + 1'b1;
      cap_own <= own_inc;
    end
  end

  // Set up the window, then walk its words one read at a time
  reg cap_setup;
  reg cap_void;
  reg cap_zero;
  reg cap_erased;
  reg cap_bank;
  reg [3:0] cap_desc;
  reg cap_fs;
  reg [IDX_W-1:0] cap_limit;
  reg [SLOT_W-1:0] cap_slot;
  reg [1:0] cap_rbank;
  reg [BANK_AW-1:0] cap_base;
  reg [4:0] cap_word;
  reg [4:0] cap_left;
  // The segment base lies inside its bank
  // verilator lint_off UNUSEDSIGNAL
  reg [BANK_AW+4:0] setup_base;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    setup_base = cap_slot[SLOT_W-1:2] * geo_segw;
  end

  // The oldest slot of the window is rewritten only once the writer reaches segment cap_limit
  // The margin never exceeds the ring size while the window is still readable, so a larger value is
  // a window that the writer has passed, also when the distance is beyond half the number range.
  wire [IDX_W-1:0] cap_margin = cap_limit - seq_seg_done;
  wire cap_safe = (cap_margin != {IDX_W{1'b0}}) && !cap_margin[IDX_W-1] &&
      (cap_margin <= {{(IDX_W - SLOT_W - 1) {1'b0}}, geo_nseg});
  wire cap_walk = cap_act && !cap_setup;
  wire cap_last_now = cap_void || (cap_left == 5'd1);
  wire cap_go = cap_walk && (cap_void || cap_zero || !seq_tile_rd);
  wire cap_read = cap_go && !cap_void && !cap_zero;
  wire seg_end = (cap_word == geo_segw - 5'd1);
  wire slot_end = ({1'b0, cap_slot} == geo_nseg - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_act   <= 1'b0;
      cap_setup <= 1'b0;
    end else begin
      if (take_walk) begin
        cap_act   <= 1'b1;
        cap_setup <= 1'b1;
      end else if (cap_setup) begin
        cap_setup <= 1'b0;
      end else if (cap_go && cap_last_now) begin
        cap_act <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cap_take) begin
      cap_void <= take_rec_lost || take_bat_lost;
      cap_zero <= head_bad || !take_ok;
      cap_erased <= head_held || !take_ok;
      cap_bank <= take_bank;
      cap_desc <= head_desc;
      cap_fs <= head_fs;
      cap_limit <= cap_win - {{(IDX_W - 5) {1'b0}}, geo_lead_seg} + {{(IDX_W - SLOT_W - 1) {1'b0}}, geo_nseg};
      cap_slot <= first_wrap[SLOT_W-1:0];
    end else if (cap_setup) begin
      cap_void  <= cap_void || (!cap_zero && !cap_safe);
      cap_rbank <= cap_slot[1:0];
      cap_base  <= setup_base[BANK_AW-1:0];
      cap_word  <= geo_lead_off;
      cap_left  <= geo_k4;
    end else if (cap_go) begin
      cap_left <= cap_left - 5'd1;
      if (seg_end) begin
        cap_word <= 5'd0;
        if (slot_end) begin
          cap_slot  <= {SLOT_W{1'b0}};
          cap_rbank <= 2'd0;
          cap_base  <= {BANK_AW{1'b0}};
        end else begin
          cap_slot  <= cap_slot + 1'b1;
          cap_rbank <= cap_rbank + 2'd1;
          if (cap_rbank == 2'd3) begin
            cap_base <= cap_base + {{(BANK_AW - 5) {1'b0}}, geo_segw};
          end
        end
      end else begin
        cap_word <= cap_word + 5'd1;
      end
    end
  end

  // Drive the store read in clocks the tile fetch leaves free
  integer bank;

  always @(*) begin
    for (bank = 0; bank < 4; bank = bank + 1) begin
      seq_cap_rd_en[bank] = cap_read && (cap_rbank == bank[1:0]);
    end
    seq_cap_rd_addr = cap_base + {{(BANK_AW - 5) {1'b0}}, cap_word};
  end

  // Send a window that a restart meets to its last word and drop it there, because the capture
  // writer has already opened its record
  reg cap_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_cut <= 1'b0;
    end else if (take_walk) begin
      cap_cut <= 1'b0;
    end else if (seq_clr) begin
      cap_cut <= 1'b1;
    end
  end

  // Stage of the read, the late check drops the window whole at its last word
  reg p_valid;
  reg p_last;
  reg p_void;
  reg [1:0] p_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
    end else begin
      p_valid <= cap_go || take_skip;
    end
  end

  always @(posedge clk) begin
    p_last <= take_skip || cap_last_now;
    p_void <= take_skip || cap_void
        || (cap_last_now && ((cap_read && !cap_safe) || cap_cut || seq_clr));
    p_bank <= cap_rbank;
  end

  // Register the word and its window fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cap_valid <= 1'b0;
    end else begin
      seq_cap_valid <= p_valid;
    end
  end

  always @(posedge clk) begin
    seq_cap_data   <= seq_rd_data[64*p_bank+:64];
    seq_cap_last   <= p_last;
    seq_cap_void   <= p_void;
    seq_cap_zero   <= cap_zero;
    seq_cap_erased <= cap_erased;
    seq_cap_bank   <= cap_bank;
    seq_cap_desc   <= cap_desc;
    seq_cap_fstart <= cap_fs;
  end

  assign seq_cap_busy = cap_act || p_valid || seq_cap_valid || rec_avail || rec_fetch_pend
                      || (rec_cnt != {(REC_AW + 1) {1'b0}}) || batch_avail;

endmodule
