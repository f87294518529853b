// Window store writer and segment ring

module pkd_seq_wr (
    clk,
    rst_n,
    seq_clr,
    geo_segw,
    geo_nseg,
    geo_lead_seg,
    geo_k4,
    geo_pwr_lo,
    geo_pwr_hi,
    seq_in_wd_valid,
    seq_in_wd_data,
    seq_in_wd_tag,
    seq_in_wd_type,
    seq_in_wd_desc,
    seq_in_wd_fs,
    seq_in_wd_fl,
    seq_in_wd_mark,
    seq_src_tail,
    seq_in_end,
    seq_fetched,
    seq_wr_en,
    seq_wr_bank,
    seq_wr_addr,
    seq_wr_data,
    seq_wm_valid,
    seq_wm_tag,
    seq_wm_type,
    seq_wm_desc,
    seq_wm_fs,
    seq_wm_fl,
    seq_wm_mark,
    seq_wm_drop,
    seq_wm_pad,
    seq_wm_pwr,
    seq_seg_done,
    seq_seg_real,
    seq_wr_done,
    seq_wr_busy,
    seq_ring_fill,
    seq_evt_drop
);

  parameter integer BANK_WORDS = 256;
  parameter integer IDX_W = 16;

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam [6:0] PAD_LAST = 7'd47;
  localparam integer WM_W = 20;
  localparam integer WM_DLY = 5;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire [4:0] geo_segw;
  input wire [SLOT_W:0] geo_nseg;
  input wire [4:0] geo_lead_seg;
  input wire [4:0] geo_k4;
  input wire [22:0] geo_pwr_lo;
  input wire [22:0] geo_pwr_hi;

  input wire seq_in_wd_valid;
  input wire [63:0] seq_in_wd_data;
  input wire [3:0] seq_in_wd_tag;
  input wire [3:0] seq_in_wd_type;
  input wire [3:0] seq_in_wd_desc;
  input wire seq_in_wd_fs;
  input wire seq_in_wd_fl;
  input wire [3:0] seq_in_wd_mark;
  // Memory-sourced words past the last window's own segment, kept like padding for the window count
  input wire seq_src_tail;
  input wire seq_in_end;

  input wire [IDX_W-1:0] seq_fetched;

  output reg seq_wr_en;
  output reg [1:0] seq_wr_bank;
  output reg [BANK_AW-1:0] seq_wr_addr;
  output reg [63:0] seq_wr_data;

  output wire seq_wm_valid;
  output wire [3:0] seq_wm_tag;
  output wire [3:0] seq_wm_type;
  output wire [3:0] seq_wm_desc;
  output wire seq_wm_fs;
  output wire seq_wm_fl;
  output wire [3:0] seq_wm_mark;
  output wire seq_wm_drop;
  output wire seq_wm_pad;
  output wire seq_wm_pwr;

  output reg [IDX_W-1:0] seq_seg_done;
  output reg [IDX_W-1:0] seq_seg_real;
  output reg seq_wr_done;
  output wire seq_wr_busy;
  output reg [IDX_W-1:0] seq_ring_fill;
  output reg seq_evt_drop;

  // Pad words after the last frame
  reg seq_pad_run;
  reg [6:0] seq_pad_cnt;
  wire seq_pad_word = seq_pad_run && !seq_wr_done;

  // Word and segment counters
  reg [4:0] seq_off;
  reg [IDX_W-1:0] seq_seg;
  reg [SLOT_W-1:0] seq_slot;
  reg seq_drop;
  wire seq_word = seq_in_wd_valid || seq_pad_word;
  wire seq_seg_first = (seq_off == 5'd0);
  wire seq_seg_last = (seq_off == geo_segw - 5'd1);

  // Ring occupancy counted from the oldest segment still needed
  wire [IDX_W-1:0] seq_occ = seq_seg + {{(IDX_W - 5) {1'b0}}, geo_lead_seg} - seq_fetched;
  wire seq_full = !seq_occ[IDX_W-1] && (seq_occ >= {{(IDX_W - SLOT_W - 1) {1'b0}}, geo_nseg});
  wire seq_drop_now = seq_seg_first ? seq_full : seq_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_off <= 5'd0;
      seq_seg <= {IDX_W{1'b0}};
      seq_slot <= {SLOT_W{1'b0}};
      seq_drop <= 1'b0;
      seq_pad_run <= 1'b0;
      seq_pad_cnt <= 7'd0;
      seq_wr_done <= 1'b0;
    end else if (seq_clr) begin
      seq_off <= 5'd0;
      seq_seg <= {IDX_W{1'b0}};
      seq_slot <= {SLOT_W{1'b0}};
      seq_drop <= 1'b0;
      seq_pad_run <= 1'b0;
      seq_pad_cnt <= 7'd0;
      seq_wr_done <= 1'b0;
    end else begin
      if (seq_in_end && !seq_pad_run) begin
        seq_pad_run <= 1'b1;
      end
      if (seq_pad_word) begin
        seq_pad_cnt <= (seq_pad_cnt == 7'd127) ? seq_pad_cnt : seq_pad_cnt + 7'd1;
        if (seq_seg_last && (seq_pad_cnt >= PAD_LAST)) begin
          seq_wr_done <= 1'b1;
        end
      end
      if (seq_word) begin
        seq_drop <= seq_drop_now;
        if (seq_seg_last) begin
          seq_off  <= 5'd0;
          seq_seg  <= seq_seg + 1'b1;
          seq_slot <= (seq_slot == geo_nseg[SLOT_W-1:0] - 1'b1) ? {SLOT_W{1'b0}} : seq_slot + 1'b1;
        end else begin
          seq_off <= seq_off + 5'd1;
        end
      end
    end
  end

  // Address the bank word of the segment slot
  reg seq_word_s1;
  reg seq_drop_s1;
  reg seq_last_s1;
  reg seq_pad_s1;
  reg [1:0] seq_bank_s1;
  // A segment base lies inside its bank
  // verilator lint_off UNUSEDSIGNAL
  reg [BANK_AW+4:0] seq_base_s1;
  // verilator lint_on UNUSEDSIGNAL
  reg [4:0] seq_off_s1;
  reg [63:0] seq_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_word_s1 <= 1'b0;
      seq_last_s1 <= 1'b0;
    end else begin
      seq_word_s1 <= seq_word && !seq_clr;
      seq_last_s1 <= seq_word && seq_seg_last && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_drop_s1 <= seq_drop_now;
    seq_pad_s1  <= seq_pad_word || (seq_in_wd_valid && seq_src_tail);
    seq_bank_s1 <= seq_slot[1:0];
    seq_base_s1 <= seq_slot[SLOT_W-1:2] * geo_segw;
    seq_off_s1  <= seq_off;
    seq_data_s1 <= seq_pad_word ? 64'd0 : seq_in_wd_data;
  end

  // Write the word and count finished segments
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wr_en <= 1'b0;
      seq_seg_done <= {IDX_W{1'b0}};
      seq_seg_real <= {IDX_W{1'b0}};
      seq_evt_drop <= 1'b0;
    end else if (seq_clr) begin
      seq_wr_en <= 1'b0;
      seq_seg_done <= {IDX_W{1'b0}};
      seq_seg_real <= {IDX_W{1'b0}};
      seq_evt_drop <= 1'b0;
    end else begin
      seq_wr_en <= seq_word_s1 && !seq_drop_s1;
      // Padding segments hold no symbol and complete only windows already discarded, so their
      // drops are not counted
      seq_evt_drop <= seq_word && seq_seg_first && seq_full && !seq_pad_word &&
          !(seq_in_wd_valid && seq_src_tail);
      if (seq_last_s1) begin
        seq_seg_done <= seq_seg_done + 1'b1;
        if (!seq_pad_s1) begin
          seq_seg_real <= seq_seg_real + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    seq_wr_bank <= seq_bank_s1;
    seq_wr_addr <= seq_base_s1[BANK_AW-1:0] + {{(BANK_AW - 5) {1'b0}}, seq_off_s1};
    seq_wr_data <= seq_data_s1;
  end

  // Pass the word marks to the erasure tracker
  reg seq_wq_valid;
  reg [WM_W-1:0] seq_wq_mark;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wq_valid <= 1'b0;
    end else begin
      seq_wq_valid <= seq_word && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_wq_mark <= {
      seq_pad_word ? 4'hF : seq_in_wd_tag,
      seq_pad_word ? 4'd0 : seq_in_wd_type,
      seq_in_wd_desc,
      seq_in_wd_fs && !seq_pad_word,
      seq_in_wd_fl && !seq_pad_word,
      seq_pad_word ? 4'd0 : seq_in_wd_mark,
      seq_drop_now,
      seq_pad_word || (seq_in_wd_valid && seq_src_tail)
    };
  end

  // Measure the window power beside the marks
  pkd_seq_pwr u_pwr (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_clr     (seq_clr),
      .geo_k4      (geo_k4),
      .geo_pwr_lo  (geo_pwr_lo),
      .geo_pwr_hi  (geo_pwr_hi),
      .seq_pw_valid(seq_word_s1),
      .seq_pw_data (seq_data_s1),
      .seq_pw_in   (seq_wm_pwr)
  );

  // Delay the marks by the power pipeline
  reg [WM_DLY-1:0] seq_wd_valid;
  reg [WM_W-1:0] seq_wd_mark[0:WM_DLY-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wd_valid <= {WM_DLY{1'b0}};
    end else if (seq_clr) begin
      seq_wd_valid <= {WM_DLY{1'b0}};
    end else begin
      seq_wd_valid <= {seq_wd_valid[WM_DLY-2:0], seq_wq_valid};
    end
  end

  always @(posedge clk) begin
    seq_wd_mark[0] <= seq_wq_mark;
    for (stage = 1; stage < WM_DLY; stage = stage + 1) begin
      seq_wd_mark[stage] <= seq_wd_mark[stage-1];
    end
  end

  assign seq_wm_valid = seq_wd_valid[WM_DLY-1];
  assign {seq_wm_tag, seq_wm_type, seq_wm_desc, seq_wm_fs, seq_wm_fl, seq_wm_mark, seq_wm_drop,
          seq_wm_pad} = seq_wd_mark[WM_DLY-1];

  // Report the ring fill in segments
  // The occupancy reserves the lead segments before the episode's first one, which hold no
  // samples, so the fill counts from segment 0 until the fetched windows have passed them. The
  // fetched count starts at 0 in every episode, so its first compare with the lead is exact.
  reg seq_lead_past;
  wire seq_lead_now = ({{(IDX_W - 5) {1'b0}}, geo_lead_seg} <= seq_fetched);
  wire [IDX_W-1:0] seq_fill_seg = (seq_lead_past || seq_lead_now) ? seq_occ : seq_seg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lead_past <= 1'b0;
      seq_ring_fill <= {IDX_W{1'b0}};
    end else if (seq_clr) begin
      seq_lead_past <= 1'b0;
      seq_ring_fill <= {IDX_W{1'b0}};
    end else begin
      seq_lead_past <= seq_lead_past || seq_lead_now;
      seq_ring_fill <= seq_fill_seg[IDX_W-1] ? {IDX_W{1'b0}} : seq_fill_seg;
    end
  end

  assign seq_wr_busy = seq_word_s1 || seq_wr_en || seq_wq_valid || (|seq_wd_valid);

endmodule
