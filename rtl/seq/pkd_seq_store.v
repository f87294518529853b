// Window store, tile fetch and capture reader

module pkd_seq_store (
    clk,
    rst_n,
    seq_clr,
    geo_segw,
    geo_nseg,
    geo_k4,
    geo_lead_seg,
    geo_lead_off,
    seq_wr_en,
    seq_wr_bank,
    seq_wr_addr,
    seq_wr_data,
    seq_ps_valid,
    seq_ps_slot,
    seq_ps_wcnt,
    seq_ps_idx,
    seq_ps_take,
    seq_tile_armed,
    seq_pass_done,
    seq_pass_done_idx,
    mxe_act_rd_en,
    mxe_act_rd_hid,
    mxe_act_rd_row,
    seq_act_rd_data,
    seq_tile_busy,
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
    seq_cap_valid,
    seq_cap_data,
    seq_cap_last,
    seq_cap_void,
    seq_cap_zero,
    seq_cap_erased,
    seq_cap_bank,
    seq_cap_desc,
    seq_cap_fstart
);

  parameter integer COLS = 16;
  parameter integer BANK_WORDS = 256;
  parameter integer REC_DEPTH = 1024;
  parameter integer IDX_W = 16;

  `include "pkd_job.vh"

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  // Window geometry
  input wire [4:0] geo_segw;
  input wire [SLOT_W:0] geo_nseg;
  input wire [4:0] geo_k4;
  input wire [4:0] geo_lead_seg;
  input wire [4:0] geo_lead_off;

  // Store writer
  input wire seq_wr_en;
  input wire [1:0] seq_wr_bank;
  input wire [BANK_AW-1:0] seq_wr_addr;
  input wire [63:0] seq_wr_data;

  // Tile passes
  input wire seq_ps_valid;
  input wire [SLOT_W-1:0] seq_ps_slot;
  input wire [4:0] seq_ps_wcnt;
  input wire [1:0] seq_ps_idx;
  output wire seq_ps_take;
  output wire seq_tile_armed;
  output wire seq_pass_done;
  output wire [1:0] seq_pass_done_idx;

  // Engine row port
  input wire mxe_act_rd_en;
  input wire mxe_act_rd_hid;
  input wire [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  output wire [16*COLS-1:0] seq_act_rd_data;
  output wire seq_tile_busy;

  // Input-window capture
  input wire spad_cap_in_on;
  input wire seq_rec_valid;
  input wire seq_rec_fs;
  input wire [3:0] seq_rec_desc;
  input wire seq_rec_bad;
  input wire seq_rec_held;
  input wire seq_tb_push;
  input wire [4:0] seq_tb_wcnt;
  input wire [15:0] seq_tb_bank;
  input wire [15:0] seq_tb_ok;
  input wire [IDX_W-1:0] seq_seg_done;
  output wire seq_cap_valid;
  output wire [63:0] seq_cap_data;
  output wire seq_cap_last;
  output wire seq_cap_void;
  output wire seq_cap_zero;
  output wire seq_cap_erased;
  output wire seq_cap_bank;
  output wire [3:0] seq_cap_desc;
  output wire seq_cap_fstart;

  // With one window group per tile the fetch needs one clock of every four, so in that build
  // banks 2k and 2k + 1 share a RAM and the tile fetch reads a group in two halves. That keeps
  // every store RAM above the flip-flop limit of the RAM wrapper.
  localparam integer GROUPS = (COLS + 3) / 4;
  localparam integer PAIRED = (GROUPS == 1) ? 1 : 0;

  // Window store banks, capture reads only in clocks the tile fetch leaves free
  wire [3:0] seq_rd_en;
  wire [3:0] seq_cap_rd_en;
  wire [BANK_AW-1:0] seq_cap_rd_addr;
  wire [4*BANK_AW-1:0] seq_rd_addr;
  wire [4*64-1:0] seq_rd_data;
  wire seq_tile_rd = |seq_rd_en;

  genvar bank;
  generate
    if (PAIRED != 0) begin : g_paired
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_pair
        wire [1:0] tile_rd = seq_rd_en[2*bank+:2];
        wire [1:0] cap_rd = seq_cap_rd_en[2*bank+:2];
        wire [BANK_AW:0] tile_addr = tile_rd[1] ? {1'b1, seq_rd_addr[BANK_AW*(2*bank+1)+:BANK_AW]}
            : {1'b0, seq_rd_addr[BANK_AW*(2*bank)+:BANK_AW]};
        wire [63:0] pair_data;

        pkd_ram_1r1w #(
            .WIDTH (64),
            .DEPTH (2 * BANK_WORDS),
            .ADDR_W(BANK_AW + 1)
        ) u_store (
            .clk        (clk),
            .ram_wr_en  (seq_wr_en && (seq_wr_bank[1] == bank[0])),
            .ram_wr_addr({seq_wr_bank[0], seq_wr_addr}),
            .ram_wr_data(seq_wr_data),
            .ram_rd_en  ((|tile_rd) || (|cap_rd)),
            .ram_rd_addr((|tile_rd) ? tile_addr : {cap_rd[1], seq_cap_rd_addr}),
            .ram_rd_data(pair_data)
        );

        assign seq_rd_data[64*(2*bank)+:64]   = pair_data;
        assign seq_rd_data[64*(2*bank+1)+:64] = pair_data;
      end
    end else begin : g_banks
      for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
        pkd_ram_1r1w #(
            .WIDTH (64),
            .DEPTH (BANK_WORDS),
            .ADDR_W(BANK_AW)
        ) u_store (
            .clk        (clk),
            .ram_wr_en  (seq_wr_en && (seq_wr_bank == bank)),
            .ram_wr_addr(seq_wr_addr),
            .ram_wr_data(seq_wr_data),
            .ram_rd_en  (seq_rd_en[bank] || seq_cap_rd_en[bank]),
            .ram_rd_addr(seq_rd_en[bank] ? seq_rd_addr[BANK_AW*bank+:BANK_AW] : seq_cap_rd_addr),
            .ram_rd_data(seq_rd_data[64*bank+:64])
        );
      end
    end
  endgenerate

  // Tile fetch and row port
  pkd_seq_tile #(
      .COLS      (COLS),
      .BANK_WORDS(BANK_WORDS),
      .PAIRED    (PAIRED)
  ) u_tile (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_clr          (seq_clr),
      .geo_segw         (geo_segw),
      .geo_nseg         (geo_nseg),
      .geo_k4           (geo_k4),
      .geo_lead_seg     (geo_lead_seg),
      .geo_lead_off     (geo_lead_off),
      .seq_ps_valid     (seq_ps_valid),
      .seq_ps_slot      (seq_ps_slot),
      .seq_ps_wcnt      (seq_ps_wcnt),
      .seq_ps_idx       (seq_ps_idx),
      .seq_ps_take      (seq_ps_take),
      .seq_tile_armed   (seq_tile_armed),
      .seq_pass_done    (seq_pass_done),
      .seq_pass_done_idx(seq_pass_done_idx),
      .seq_rd_en        (seq_rd_en),
      .seq_rd_addr      (seq_rd_addr),
      .seq_rd_data      (seq_rd_data),
      .mxe_act_rd_en    (mxe_act_rd_en),
      .mxe_act_rd_hid   (mxe_act_rd_hid),
      .mxe_act_rd_row   (mxe_act_rd_row),
      .seq_act_rd_data  (seq_act_rd_data),
      .seq_tile_busy    (seq_tile_busy)
  );

  // Input-window capture reader
  // The reader's busy flag is watched by the checker only, so the sequencer never waits for capture
  // verilator lint_off UNUSEDSIGNAL
  wire seq_cap_busy;
  // verilator lint_on UNUSEDSIGNAL

  pkd_seq_cap #(
      .BANK_WORDS(BANK_WORDS),
      .REC_DEPTH (REC_DEPTH),
      .IDX_W     (IDX_W)
  ) u_cap (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_clr        (seq_clr),
      .geo_segw       (geo_segw),
      .geo_nseg       (geo_nseg),
      .geo_k4         (geo_k4),
      .geo_lead_seg   (geo_lead_seg),
      .geo_lead_off   (geo_lead_off),
      .spad_cap_in_on (spad_cap_in_on),
      .seq_rec_valid  (seq_rec_valid),
      .seq_rec_fs     (seq_rec_fs),
      .seq_rec_desc   (seq_rec_desc),
      .seq_rec_bad    (seq_rec_bad),
      .seq_rec_held   (seq_rec_held),
      .seq_tb_push    (seq_tb_push),
      .seq_tb_wcnt    (seq_tb_wcnt),
      .seq_tb_bank    (seq_tb_bank),
      .seq_tb_ok      (seq_tb_ok),
      .seq_seg_done   (seq_seg_done),
      .seq_tile_rd    (seq_tile_rd),
      .seq_rd_data    (seq_rd_data),
      .seq_cap_rd_en  (seq_cap_rd_en),
      .seq_cap_rd_addr(seq_cap_rd_addr),
      .seq_cap_valid  (seq_cap_valid),
      .seq_cap_data   (seq_cap_data),
      .seq_cap_last   (seq_cap_last),
      .seq_cap_void   (seq_cap_void),
      .seq_cap_zero   (seq_cap_zero),
      .seq_cap_erased (seq_cap_erased),
      .seq_cap_bank   (seq_cap_bank),
      .seq_cap_desc   (seq_cap_desc),
      .seq_cap_fstart (seq_cap_fstart),
      .seq_cap_busy   (seq_cap_busy)
  );

endmodule
