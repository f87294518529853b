// Window erasure and symbol record builder

module pkd_seq_era (
    clk,
    rst_n,
    seq_clr,
    geo_segw,
    geo_k1,
    geo_rec_ofs,
    geo_span_age,
    geo_sel_shift,
    geo_reach_log,
    geo_reach_ofs,
    cfg_slip_erase,
    cfg_reach_all,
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
    seq_rec_valid,
    seq_rec_data,
    seq_rec_held,
    seq_rec_void,
    seq_rec_pwr_in,
    seq_era_busy
);

  localparam integer HIST_W = 40;
  localparam integer REC_W = 103;
  localparam integer VEC_W = 384;
  localparam integer VEC_OFS = 256;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire [4:0] geo_segw;
  input wire [6:0] geo_k1;
  input wire [5:0] geo_rec_ofs;
  input wire [5:0] geo_span_age;
  input wire [8:0] geo_sel_shift;
  input wire [3:0] geo_reach_log;
  input wire [7:0] geo_reach_ofs;
  input wire [3:0] cfg_slip_erase;
  input wire cfg_reach_all;

  input wire seq_wm_valid;
  input wire [3:0] seq_wm_tag;
  input wire [3:0] seq_wm_type;
  input wire [3:0] seq_wm_desc;
  input wire seq_wm_fs;
  input wire seq_wm_fl;
  input wire [3:0] seq_wm_mark;
  input wire seq_wm_drop;
  input wire seq_wm_pad;
  input wire seq_wm_pwr;

  output reg seq_rec_valid;
  output reg [REC_W-1:0] seq_rec_data;
  output reg seq_rec_held;
  output reg seq_rec_void;
  output reg seq_rec_pwr_in;
  output wire seq_era_busy;

  // Forward erasure after a repaired slip
  reg [ 4:0] seq_fwd;
  reg [ 4:0] fwd_next;
  reg [ 3:0] word_tag;
  reg [63:0] retro_mask;

  // Samples of a word are in age order, sample 0 at bit 3
  always @(*) begin
    fwd_next   = seq_fwd;
    word_tag   = {seq_wm_tag[0], seq_wm_tag[1], seq_wm_tag[2], seq_wm_tag[3]};
    retro_mask = 64'd0;

    // Symbol 0 of the word
    if (seq_wm_mark[0] || seq_wm_mark[1]) begin
      retro_mask = retro_mask | ((({32'd0, 32'hFFFF_FFFF} >> (32 - {cfg_slip_erase, 1'b0}))) << 4);
      fwd_next   = {1'b0, cfg_slip_erase} + {4'd0, seq_wm_mark[0]};
    end
    if (fwd_next != 5'd0) begin
      word_tag[3:2] = 2'b11;
      fwd_next = fwd_next - 5'd1;
    end

    // Symbol 1 of the word
    if (seq_wm_mark[2] || seq_wm_mark[3]) begin
      retro_mask = retro_mask | ((({32'd0, 32'hFFFF_FFFF} >> (32 - {cfg_slip_erase, 1'b0}))) << 2);
      fwd_next   = {1'b0, cfg_slip_erase} + {4'd0, seq_wm_mark[2]};
    end
    if (fwd_next != 5'd0) begin
      word_tag[1:0] = 2'b11;
      fwd_next = fwd_next - 5'd1;
    end
  end

  // Word histories, age 0 in the low bits, the oldest word only shifts out
  // verilator lint_off UNUSEDSIGNAL
  reg [4*HIST_W-1:0] seq_h_tag;
  reg [HIST_W-1:0] seq_h_drop;
  reg [HIST_W-1:0] seq_h_ovf;
  reg [HIST_W-1:0] seq_h_pad;
  reg [HIST_W-1:0] seq_h_pwr;
  reg [HIST_W-1:0] seq_h_fs;
  reg [HIST_W-1:0] seq_h_fl;
  reg [4*HIST_W-1:0] seq_h_desc;
  reg [4*HIST_W-1:0] seq_h_type;
  // verilator lint_on UNUSEDSIGNAL

  // Record timing, a window every segment once the lag has passed
  reg [5:0] seq_rec_wait;
  reg [4:0] seq_rec_phase;
  wire seq_rec_now = seq_wm_valid && (seq_rec_wait == 6'd0) && (seq_rec_phase == 5'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fwd <= 5'd0;
      seq_h_tag <= {4 * HIST_W{1'b0}};
      seq_h_drop <= {HIST_W{1'b1}};
      seq_h_ovf <= {HIST_W{1'b0}};
      seq_h_pad <= {HIST_W{1'b0}};
      seq_rec_wait <= 6'd0;
      seq_rec_phase <= 5'd0;
    end else if (seq_clr) begin
      seq_fwd <= 5'd0;
      seq_h_tag <= {4 * HIST_W{1'b0}};
      seq_h_drop <= {HIST_W{1'b1}};
      seq_h_ovf <= {HIST_W{1'b0}};
      seq_h_pad <= {HIST_W{1'b0}};
      seq_rec_wait <= geo_rec_ofs;
      seq_rec_phase <= 5'd0;
    end else if (seq_wm_valid) begin
      seq_fwd <= fwd_next;
      seq_h_tag <= {seq_h_tag[4*HIST_W-5:0], word_tag} | {{(4 * HIST_W - 64) {1'b0}}, retro_mask};
      seq_h_drop <= {seq_h_drop[HIST_W-2:0], seq_wm_drop};
      seq_h_ovf <= {seq_h_ovf[HIST_W-2:0], seq_wm_drop};
      seq_h_pad <= {seq_h_pad[HIST_W-2:0], seq_wm_pad};
      if (seq_rec_wait != 6'd0) begin
        seq_rec_wait <= seq_rec_wait - 6'd1;
      end else begin
        seq_rec_phase <= (seq_rec_phase == geo_segw - 5'd1) ? 5'd0 : seq_rec_phase + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_wm_valid) begin
      seq_h_fs   <= {seq_h_fs[HIST_W-2:0], seq_wm_fs};
      seq_h_fl   <= {seq_h_fl[HIST_W-2:0], seq_wm_fl};
      seq_h_desc <= {seq_h_desc[4*HIST_W-5:0], seq_wm_desc};
      seq_h_pwr  <= {seq_h_pwr[HIST_W-2:0], seq_wm_pwr};
      seq_h_type <= {seq_h_type[4*HIST_W-5:0], seq_wm_type};
    end
  end

  // Mark the record time. The histories in the next clock hold the window with its last word
  // shifted in, because a record is taken only with a word, so they serve as the snapshot.
  reg seq_snap_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_snap_s1 <= 1'b0;
    end else begin
      seq_snap_s1 <= seq_rec_now && !seq_clr;
    end
  end

  // Cut the span, its drops and the output symbols
  reg seq_snap_s2;
  reg [63:0] seq_bits_s2;
  reg seq_bad_s2;
  reg seq_ovf_s2;
  reg seq_pad_s2;
  reg seq_pwr_s2;
  reg [63:0] seq_types_s2;
  reg [3:0] seq_desc_s2;
  reg seq_fs_s2;
  reg seq_fl_s2;
  reg [63:0] span_mask;
  reg [15:0] word_mask;
  // A window spans at most 64 samples and 16 words
  // verilator lint_off UNUSEDSIGNAL
  reg [4*HIST_W-1:0] span_tags;
  // verilator lint_on UNUSEDSIGNAL
  // A window spans at most 64 samples and 16 words
  // verilator lint_off UNUSEDSIGNAL
  reg [HIST_W-1:0] span_drop;
  reg [HIST_W-1:0] span_ovf;
  // verilator lint_on UNUSEDSIGNAL
  // Only the 16 words of the window's output are kept
  // verilator lint_off UNUSEDSIGNAL
  reg [4*HIST_W+63:0] out_words;
  // verilator lint_on UNUSEDSIGNAL
  reg [5:0] out_age;
  integer sym;

  always @(*) begin
    span_mask = ~(64'hFFFF_FFFF_FFFF_FFFF << geo_k1);
    word_mask = ~(16'hFFFF << geo_k1[6:2]);
    span_tags = seq_h_tag >> {geo_span_age, 2'b00};
    span_drop = seq_h_drop >> geo_span_age;
    span_ovf  = seq_h_ovf >> geo_span_age;
    out_age   = geo_rec_ofs - {1'b0, geo_segw} + 6'd1;
    out_words = {seq_h_type, 64'd0} >> {{1'b0, geo_rec_ofs} + 7'd1, 2'b00};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_snap_s2 <= 1'b0;
    end else begin
      seq_snap_s2 <= seq_snap_s1 && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_bits_s2 <= span_tags[63:0] & span_mask;
    seq_bad_s2  <= |(span_drop[15:0] & word_mask);
    seq_ovf_s2  <= |(span_ovf[15:0] & word_mask);
    seq_pad_s2  <= seq_h_pad[geo_rec_ofs];
    seq_pwr_s2  <= seq_h_pwr[geo_span_age];
    seq_desc_s2 <= seq_h_desc[{geo_rec_ofs, 2'b00}+:4];
    seq_fs_s2   <= seq_h_fs[geo_rec_ofs];
    seq_fl_s2   <= seq_h_fl[out_age];
    // Symbol pair j of the output lies in the word of age rec_ofs - j, word 15 - j of out_words
    for (sym = 0; sym < 32; sym = sym + 1) begin
      if (sym < {geo_segw, 1'b0}) begin
        seq_types_s2[2*sym+:2] <= out_words[4*(15-sym/2)+2*(sym%2)+:2];
      end else begin
        seq_types_s2[2*sym+:2] <= 2'd0;
      end
    end
  end

  // Widen the tags to OR windows of 2^m samples by doubling
  reg seq_snap_s3;
  reg [VEC_W-1:0] seq_vec_s3;
  reg seq_bad_s3;
  reg seq_ovf_s3;
  reg seq_any_s3;
  reg seq_pad_s3;
  reg seq_pwr_s3;
  reg [63:0] seq_types_s3;
  reg [3:0] seq_desc_s3;
  reg seq_fs_s3;
  reg seq_fl_s3;
  reg [VEC_W-1:0] dbl_lo;
  reg [VEC_W-1:0] dbl_hi;
  integer stage;

  always @(*) begin
    dbl_lo = {{(VEC_W - VEC_OFS - 64) {1'b0}}, seq_bits_s2, {VEC_OFS{1'b0}}};
    for (stage = 0; stage < 4; stage = stage + 1) begin
      if (stage < geo_reach_log) begin
        dbl_lo = dbl_lo | (dbl_lo >> (1 << stage));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_snap_s3 <= 1'b0;
    end else begin
      seq_snap_s3 <= seq_snap_s2 && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_vec_s3 <= dbl_lo;
    seq_bad_s3 <= seq_bad_s2;
    seq_ovf_s3 <= seq_ovf_s2;
    seq_any_s3 <= |seq_bits_s2;
    seq_pad_s3 <= seq_pad_s2;
    seq_pwr_s3 <= seq_pwr_s2;
    seq_types_s3 <= seq_types_s2;
    seq_desc_s3 <= seq_desc_s2;
    seq_fs_s3 <= seq_fs_s2;
    seq_fl_s3 <= seq_fl_s2;
  end

  always @(*) begin
    dbl_hi = seq_vec_s3;
    for (stage = 4; stage < 8; stage = stage + 1) begin
      if (stage < geo_reach_log) begin
        dbl_hi = dbl_hi | (dbl_hi >> (1 << stage));
      end
    end
  end

  reg seq_snap_s4;
  reg [VEC_W-1:0] seq_vec_s4;
  reg seq_bad_s4;
  reg seq_ovf_s4;
  reg seq_any_s4;
  reg seq_pad_s4;
  reg seq_pwr_s4;
  reg [63:0] seq_types_s4;
  reg [3:0] seq_desc_s4;
  reg seq_fs_s4;
  reg seq_fl_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_snap_s4 <= 1'b0;
    end else begin
      seq_snap_s4 <= seq_snap_s3 && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_vec_s4 <= dbl_hi;
    seq_bad_s4 <= seq_bad_s3;
    seq_ovf_s4 <= seq_ovf_s3;
    seq_any_s4 <= seq_any_s3;
    seq_pad_s4 <= seq_pad_s3;
    seq_pwr_s4 <= seq_pwr_s3;
    seq_types_s4 <= seq_types_s3;
    seq_desc_s4 <= seq_desc_s3;
    seq_fs_s4 <= seq_fs_s3;
    seq_fl_s4 <= seq_fl_s3;
  end

  // Join two overlapping windows into one of 2 x reach + 1 samples
  reg seq_snap_s5;
  reg [VEC_W-1:0] seq_vec_s5;
  reg seq_bad_s5;
  reg seq_ovf_s5;
  reg seq_any_s5;
  reg seq_pad_s5;
  reg seq_pwr_s5;
  reg [63:0] seq_types_s5;
  reg [3:0] seq_desc_s5;
  reg seq_fs_s5;
  reg seq_fl_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_snap_s5 <= 1'b0;
    end else begin
      seq_snap_s5 <= seq_snap_s4 && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_vec_s5 <= seq_vec_s4 | (seq_vec_s4 >> geo_reach_ofs);
    seq_bad_s5 <= seq_bad_s4;
    seq_ovf_s5 <= seq_ovf_s4;
    seq_any_s5 <= seq_any_s4;
    seq_pad_s5 <= seq_pad_s4;
    seq_pwr_s5 <= seq_pwr_s4;
    seq_types_s5 <= seq_types_s4;
    seq_desc_s5 <= seq_desc_s4;
    seq_fs_s5 <= seq_fs_s4;
    seq_fl_s5 <= seq_fl_s4;
  end

  // Pick the window that starts reach samples before each on-time sample
  reg [VEC_W-1:0] sel_vec;
  reg [31:0] sel_erase;

  always @(*) begin
    sel_vec = seq_vec_s5 >> geo_sel_shift;
    for (sym = 0; sym < 32; sym = sym + 1) begin
      sel_erase[sym] = cfg_reach_all ? seq_any_s5 : sel_vec[62-2*sym];
    end
  end

  // Emit the record, field layout as in the tag queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rec_valid <= 1'b0;
    end else begin
      seq_rec_valid <= seq_snap_s5 && !seq_pad_s5 && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_rec_data   <= {seq_fl_s5, seq_fs_s5, seq_desc_s5, seq_bad_s5, sel_erase, seq_types_s5};
    seq_rec_held   <= seq_any_s5 || seq_bad_s5;
    seq_rec_void   <= seq_ovf_s5;
    seq_rec_pwr_in <= seq_pwr_s5;
  end

  assign seq_era_busy = seq_snap_s1 || seq_snap_s2 || seq_snap_s3 || seq_snap_s4 || seq_snap_s5 ||
      seq_rec_valid;

endmodule
