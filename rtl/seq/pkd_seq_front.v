// Sequencer input path

module pkd_seq_front (
    clk,
    rst_n,
    seq_clr,
    seq_start_ok,
    seq_restart,
    reg_cmt_seq,
    fsc_t2_cnt,
    fsc_t2_i,
    fsc_t2_q,
    fsc_t2_tag,
    fsc_t2_mid,
    fsc_t2_slip,
    fsc_t2_type,
    fsc_t2_pos,
    fsc_t2_desc,
    fsc_lock,
    fsc_tentative,
    cfg_qshift,
    cfg_slip_erase,
    cfg_reach_all,
    cfg_frame_len,
    cfg_uw_len,
    cfg_pilot_len,
    cfg_pilot_spacing,
    geo_hdr,
    geo_segw,
    geo_nseg,
    geo_lead_seg,
    geo_k4,
    geo_k1,
    geo_pwr_lo,
    geo_pwr_hi,
    geo_rec_ofs,
    geo_span_age,
    geo_sel_shift,
    geo_reach_log,
    geo_reach_ofs,
    seq_fetched,
    spad_src_hold,
    spad_src_run,
    spad_src_valid,
    spad_src_data,
    spad_src_tag,
    spad_src_tail,
    spad_src_last,
    seq_src_ready,
    seq_src_free,
    seq_src_geo,
    seq_src_clr,
    seq_evt_src_err,
    seq_mx_end,
    seq_mx_busy,
    seq_in_lost,
    seq_in_hold,
    seq_in_abort,
    seq_frame_untaken,
    seq_untaken_desc,
    seq_wr_en,
    seq_wr_bank,
    seq_wr_addr,
    seq_wr_data,
    seq_seg_done,
    seq_seg_real,
    seq_wr_done,
    seq_wr_busy,
    seq_ring_fill,
    seq_evt_drop,
    seq_rec_valid,
    seq_rec_data,
    seq_rec_held,
    seq_rec_void,
    seq_rec_pwr_in,
    seq_era_busy,
    seq_frame_out,
    seq_tag_entries,
    seq_metric_entries,
    seq_evt_frame_drop
);

  parameter integer LANES = 4;
  parameter integer BANK_WORDS = 256;
  parameter integer IDX_W = 16;
  parameter integer COLS = 16;
  parameter integer REC_DEPTH = 1024;

  `include "pkd_defs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer REC_W = 103;
  localparam integer REC_AW = $clog2(REC_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire seq_clr;
  input wire seq_start_ok;
  input wire seq_restart;
  input wire reg_cmt_seq;

  // Symbol-tagged T/2 stream
  input wire [CNT_W-1:0] fsc_t2_cnt;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_i;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_q;
  input wire [LANES-1:0] fsc_t2_tag;
  input wire [LANES-1:0] fsc_t2_mid;
  input wire [PKD_SLIP_W*LANES-1:0] fsc_t2_slip;
  input wire [PKD_TYPE_W*LANES-1:0] fsc_t2_type;
  input wire [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  input wire [PKD_DESC_IDX_W*LANES-1:0] fsc_t2_desc;
  input wire fsc_lock;
  input wire fsc_tentative;

  // Configuration and window geometry
  input wire [3:0] cfg_qshift;
  input wire [3:0] cfg_slip_erase;
  input wire cfg_reach_all;
  input wire [15:0] cfg_frame_len;
  input wire [7:0] cfg_uw_len;
  input wire [7:0] cfg_pilot_len;
  input wire [15:0] cfg_pilot_spacing;
  input wire [7:0] geo_hdr;
  input wire [4:0] geo_segw;
  input wire [SLOT_W:0] geo_nseg;
  input wire [4:0] geo_lead_seg;
  input wire [4:0] geo_k4;
  input wire [6:0] geo_k1;
  input wire [22:0] geo_pwr_lo;
  input wire [22:0] geo_pwr_hi;
  input wire [5:0] geo_rec_ofs;
  input wire [5:0] geo_span_age;
  input wire [8:0] geo_sel_shift;
  input wire [3:0] geo_reach_log;
  input wire [7:0] geo_reach_ofs;
  input wire [IDX_W-1:0] seq_fetched;

  // Memory-sourced windows
  input wire spad_src_hold;
  input wire spad_src_run;
  input wire spad_src_valid;
  input wire [63:0] spad_src_data;
  input wire spad_src_tag;
  input wire spad_src_tail;
  input wire spad_src_last;
  output wire seq_src_ready;
  output wire seq_src_free;
  output wire seq_src_geo;
  output wire seq_src_clr;
  output wire [PKD_EVT_W-1:0] seq_evt_src_err;
  output wire seq_mx_end;
  output wire seq_mx_busy;

  // Episode state and frames not taken
  output wire seq_in_lost;
  output wire seq_in_hold;
  output wire seq_in_abort;
  output wire seq_frame_untaken;
  output wire [PKD_DESC_IDX_W-1:0] seq_untaken_desc;

  // Store writes and segment progress
  output wire seq_wr_en;
  output wire [1:0] seq_wr_bank;
  output wire [BANK_AW-1:0] seq_wr_addr;
  output wire [63:0] seq_wr_data;
  output wire [IDX_W-1:0] seq_seg_done;
  output wire [IDX_W-1:0] seq_seg_real;
  output wire seq_wr_done;
  output wire seq_wr_busy;
  output wire [IDX_W-1:0] seq_ring_fill;
  output wire seq_evt_drop;

  // Window records
  output wire seq_rec_valid;
  output wire [REC_W-1:0] seq_rec_data;
  output wire seq_rec_held;
  output wire seq_rec_void;
  output wire seq_rec_pwr_in;
  output wire seq_era_busy;

  // Record queue room
  input wire seq_frame_out;
  input wire [REC_AW:0] seq_tag_entries;
  input wire [REC_AW:0] seq_metric_entries;
  output wire seq_evt_frame_drop;

  // Input, repair and quantization
  wire seq_in_wd_valid;
  wire [63:0] seq_in_wd_data;
  wire [3:0] seq_in_wd_tag;
  wire [3:0] seq_in_wd_type;
  wire [3:0] seq_in_wd_desc;
  wire seq_in_wd_fs;
  wire seq_in_wd_fl;
  wire [3:0] seq_in_wd_mark;
  wire seq_in_end;
  wire seq_in_busy;
  // The symbol queue overflow flag is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire seq_in_ovf;
  // verilator lint_on UNUSEDSIGNAL
  wire seq_src_hold;

  // Frames admitted beside the record queues
  wire seq_room_ok;
  wire seq_in_admit;

  pkd_seq_in #(
      .LANES(LANES)
  ) u_in (
      .clk                (clk),
      .rst_n              (rst_n),
      .fsc_t2_cnt         (fsc_t2_cnt),
      .fsc_t2_i           (fsc_t2_i),
      .fsc_t2_q           (fsc_t2_q),
      .fsc_t2_tag         (fsc_t2_tag),
      .fsc_t2_mid         (fsc_t2_mid),
      .fsc_t2_slip        (fsc_t2_slip),
      .fsc_t2_type        (fsc_t2_type),
      .fsc_t2_pos         (fsc_t2_pos),
      .fsc_t2_desc        (fsc_t2_desc),
      .fsc_lock           (fsc_lock),
      .fsc_tentative      (fsc_tentative),
      .cfg_qshift         (cfg_qshift),
      .cfg_frame_len      (cfg_frame_len),
      .cfg_uw_len         (cfg_uw_len),
      .cfg_hdr_len        (geo_hdr),
      .cfg_pilot_len      (cfg_pilot_len),
      .cfg_pilot_spacing  (cfg_pilot_spacing),
      .seq_start_ok       (seq_start_ok && !seq_src_hold),
      .seq_restart        (seq_restart),
      .reg_cmt_seq        (reg_cmt_seq),
      .seq_in_wd_valid    (seq_in_wd_valid),
      .seq_in_wd_data     (seq_in_wd_data),
      .seq_in_wd_tag      (seq_in_wd_tag),
      .seq_in_wd_type     (seq_in_wd_type),
      .seq_in_wd_desc     (seq_in_wd_desc),
      .seq_in_wd_fs       (seq_in_wd_fs),
      .seq_in_wd_fl       (seq_in_wd_fl),
      .seq_in_wd_mark     (seq_in_wd_mark),
      .seq_in_end         (seq_in_end),
      .seq_in_busy        (seq_in_busy),
      .seq_in_lost        (seq_in_lost),
      .seq_in_ovf         (seq_in_ovf),
      .seq_in_untaken     (seq_frame_untaken),
      .seq_in_untaken_desc(seq_untaken_desc),
      .seq_room_ok        (seq_room_ok),
      .seq_in_admit       (seq_in_admit),
      .seq_in_drop        (seq_evt_frame_drop),
      .seq_in_hold        (seq_in_hold),
      .seq_in_abort       (seq_in_abort)
  );

  // Memory-sourced words in place of the live input
  wire seq_mx_wd_valid;
  wire [63:0] seq_mx_wd_data;
  wire [3:0] seq_mx_wd_tag;
  wire [3:0] seq_mx_wd_type;
  wire [3:0] seq_mx_wd_desc;
  wire seq_mx_wd_fs;
  wire seq_mx_wd_fl;
  wire [3:0] seq_mx_wd_mark;
  wire seq_mx_wd_tail;

  pkd_seq_src #(
      .BANK_WORDS(BANK_WORDS),
      .IDX_W     (IDX_W)
  ) u_src (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_clr        (seq_clr),
      .spad_src_hold  (spad_src_hold),
      .spad_src_run   (spad_src_run),
      .spad_src_valid (spad_src_valid),
      .spad_src_data  (spad_src_data),
      .spad_src_tag   (spad_src_tag),
      .spad_src_tail  (spad_src_tail),
      .spad_src_last  (spad_src_last),
      .seq_src_ready  (seq_src_ready),
      .geo_segw       (geo_segw),
      .geo_nseg       (geo_nseg),
      .seq_fetched    (seq_fetched),
      .seq_in_wd_valid(seq_in_wd_valid),
      .seq_in_wd_data (seq_in_wd_data),
      .seq_in_wd_tag  (seq_in_wd_tag),
      .seq_in_wd_type (seq_in_wd_type),
      .seq_in_wd_desc (seq_in_wd_desc),
      .seq_in_wd_fs   (seq_in_wd_fs),
      .seq_in_wd_fl   (seq_in_wd_fl),
      .seq_in_wd_mark (seq_in_wd_mark),
      .seq_in_end     (seq_in_end),
      .seq_in_busy    (seq_in_busy),
      .seq_rec_valid  (seq_rec_valid),
      .seq_rec_held   (seq_rec_held),
      .seq_mx_wd_valid(seq_mx_wd_valid),
      .seq_mx_wd_data (seq_mx_wd_data),
      .seq_mx_wd_tag  (seq_mx_wd_tag),
      .seq_mx_wd_type (seq_mx_wd_type),
      .seq_mx_wd_desc (seq_mx_wd_desc),
      .seq_mx_wd_fs   (seq_mx_wd_fs),
      .seq_mx_wd_fl   (seq_mx_wd_fl),
      .seq_mx_wd_mark (seq_mx_wd_mark),
      .seq_mx_wd_tail (seq_mx_wd_tail),
      .seq_mx_end     (seq_mx_end),
      .seq_mx_busy    (seq_mx_busy),
      .seq_src_geo    (seq_src_geo),
      .seq_src_clr    (seq_src_clr),
      .seq_src_hold   (seq_src_hold),
      .seq_src_free   (seq_src_free),
      .seq_evt_src_err(seq_evt_src_err)
  );

  // Store writer
  wire seq_wm_valid;
  wire [3:0] seq_wm_tag;
  wire [3:0] seq_wm_type;
  wire [3:0] seq_wm_desc;
  wire seq_wm_fs;
  wire seq_wm_fl;
  wire [3:0] seq_wm_mark;
  wire seq_wm_drop;
  wire seq_wm_pad;
  wire seq_wm_pwr;

  pkd_seq_wr #(
      .BANK_WORDS(BANK_WORDS),
      .IDX_W     (IDX_W)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_clr        (seq_clr),
      .geo_segw       (geo_segw),
      .geo_nseg       (geo_nseg),
      .geo_lead_seg   (geo_lead_seg),
      .geo_k4         (geo_k4),
      .geo_pwr_lo     (geo_pwr_lo),
      .geo_pwr_hi     (geo_pwr_hi),
      .seq_in_wd_valid(seq_mx_wd_valid),
      .seq_in_wd_data (seq_mx_wd_data),
      .seq_in_wd_tag  (seq_mx_wd_tag),
      .seq_in_wd_type (seq_mx_wd_type),
      .seq_in_wd_desc (seq_mx_wd_desc),
      .seq_in_wd_fs   (seq_mx_wd_fs),
      .seq_in_wd_fl   (seq_mx_wd_fl),
      .seq_in_wd_mark (seq_mx_wd_mark),
      .seq_src_tail   (seq_mx_wd_tail),
      .seq_in_end     (seq_mx_end),
      .seq_fetched    (seq_fetched),
      .seq_wr_en      (seq_wr_en),
      .seq_wr_bank    (seq_wr_bank),
      .seq_wr_addr    (seq_wr_addr),
      .seq_wr_data    (seq_wr_data),
      .seq_wm_valid   (seq_wm_valid),
      .seq_wm_tag     (seq_wm_tag),
      .seq_wm_type    (seq_wm_type),
      .seq_wm_desc    (seq_wm_desc),
      .seq_wm_fs      (seq_wm_fs),
      .seq_wm_fl      (seq_wm_fl),
      .seq_wm_mark    (seq_wm_mark),
      .seq_wm_drop    (seq_wm_drop),
      .seq_wm_pad     (seq_wm_pad),
      .seq_wm_pwr     (seq_wm_pwr),
      .seq_seg_done   (seq_seg_done),
      .seq_seg_real   (seq_seg_real),
      .seq_wr_done    (seq_wr_done),
      .seq_wr_busy    (seq_wr_busy),
      .seq_ring_fill  (seq_ring_fill),
      .seq_evt_drop   (seq_evt_drop)
  );

  // Erasure records
  wire seq_era_valid;
  wire [REC_W-1:0] seq_era_data;
  wire seq_era_held;
  wire seq_era_void;
  wire seq_era_pwr_in;

  pkd_seq_era u_era (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_clr       (seq_clr),
      .geo_segw      (geo_segw),
      .geo_k1        (geo_k1),
      .geo_rec_ofs   (geo_rec_ofs),
      .geo_span_age  (geo_span_age),
      .geo_sel_shift (geo_sel_shift),
      .geo_reach_log (geo_reach_log),
      .geo_reach_ofs (geo_reach_ofs),
      .cfg_slip_erase(cfg_slip_erase),
      .cfg_reach_all (cfg_reach_all),
      .seq_wm_valid  (seq_wm_valid),
      .seq_wm_tag    (seq_wm_tag),
      .seq_wm_type   (seq_wm_type),
      .seq_wm_desc   (seq_wm_desc),
      .seq_wm_fs     (seq_wm_fs),
      .seq_wm_fl     (seq_wm_fl),
      .seq_wm_mark   (seq_wm_mark),
      .seq_wm_drop   (seq_wm_drop),
      .seq_wm_pad    (seq_wm_pad),
      .seq_wm_pwr    (seq_wm_pwr),
      .seq_rec_valid (seq_era_valid),
      .seq_rec_data  (seq_era_data),
      .seq_rec_held  (seq_era_held),
      .seq_rec_void  (seq_era_void),
      .seq_rec_pwr_in(seq_era_pwr_in),
      .seq_era_busy  (seq_era_busy)
  );

  // Fold windows and admit frames so the record queues never overflow
  // The fold flag is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire seq_rec_fold;
  // verilator lint_on UNUSEDSIGNAL

  pkd_seq_room #(
      .COLS     (COLS),
      .REC_DEPTH(REC_DEPTH)
  ) u_room (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_clr           (seq_clr),
      .cfg_frame_len     (cfg_frame_len),
      .cfg_pilot_len     (cfg_pilot_len),
      .cfg_pilot_spacing (cfg_pilot_spacing),
      .geo_segw          (geo_segw),
      .seq_in_admit      (seq_in_admit),
      .seq_frame_out     (seq_frame_out),
      .seq_tag_entries   (seq_tag_entries),
      .seq_metric_entries(seq_metric_entries),
      .seq_era_valid     (seq_era_valid),
      .seq_era_data      (seq_era_data),
      .seq_era_held      (seq_era_held),
      .seq_era_void      (seq_era_void),
      .seq_era_pwr_in    (seq_era_pwr_in),
      .seq_room_ok       (seq_room_ok),
      .seq_rec_valid     (seq_rec_valid),
      .seq_rec_data      (seq_rec_data),
      .seq_rec_held      (seq_rec_held),
      .seq_rec_void      (seq_rec_void),
      .seq_rec_pwr_in    (seq_rec_pwr_in),
      .seq_rec_fold      (seq_rec_fold)
  );

endmodule
