// Capture and memory-sourced streams

module pkd_spad_stream #(
    parameter integer LANES = 4
) (
    clk,
    rst_n,
    spad_cap_mode,
    spad_cap_base,
    spad_cap_size,
    spad_cap_rd,
    spad_src_base,
    spad_src_count,
    spad_src_req,
    reg_seq_k1,
    reg_seq_step,
    reg_cmt_seq,
    fsc_desc_tab,
    pp_eq_valid,
    dmap_eq_ready,
    pp_eq_cnt,
    pp_eq_i,
    pp_eq_q,
    pp_eq_erase,
    pp_eq_type,
    pp_eq_desc,
    pp_eq_bank,
    pp_eq_fstart,
    pp_eq_flast,
    pp_eq_wlast,
    spad_eq_valid,
    spad_eq_ready,
    spad_eq_cnt,
    spad_eq_i,
    spad_eq_q,
    spad_eq_erase,
    spad_eq_type,
    spad_eq_desc,
    spad_eq_bank,
    spad_eq_fstart,
    spad_eq_flast,
    spad_eq_wlast,
    seq_cap_valid,
    seq_cap_data,
    seq_cap_last,
    seq_cap_void,
    seq_cap_zero,
    seq_cap_erased,
    seq_cap_bank,
    seq_cap_desc,
    seq_cap_fstart,
    spad_cap_in_on,
    seq_idle,
    seq_src_free,
    seq_src_ready,
    spad_src_hold,
    spad_src_run,
    spad_src_valid,
    spad_src_data,
    spad_src_tag,
    spad_src_tail,
    spad_src_last,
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
    spad_cap_ptr,
    spad_cap_seq,
    spad_cap_stopped,
    spad_cap_busy,
    spad_src_result,
    spad_evt_cap_written,
    spad_evt_cap_drop,
    spad_evt_cap_err,
    spad_irq_cap_drop,
    spad_irq_cap_err,
    spad_irq_src_done,
    spad_irq_src_err
);

  `include "pkd_defs.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;

  input wire clk;
  input wire rst_n;

  // Capture and run settings
  input wire [PKD_SPAD_CAP_MODE_W-1:0] spad_cap_mode;
  input wire [PKD_SPAD_CAP_BASE_W-1:0] spad_cap_base;
  input wire [PKD_SPAD_CAP_SIZE_W-1:0] spad_cap_size;
  input wire [PKD_SPAD_CAP_RD_W-1:0] spad_cap_rd;
  input wire [PKD_SPAD_SRC_BASE_W-1:0] spad_src_base;
  input wire [PKD_SPAD_SRC_COUNT_W-1:0] spad_src_count;
  input wire spad_src_req;
  input wire [PKD_SEQ_K1_W-1:0] reg_seq_k1;
  input wire [PKD_SEQ_STEP_W-1:0] reg_seq_step;
  input wire reg_cmt_seq;
  input wire [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;

  // Output-buffer stream to the demapper, tapped for capture
  input wire pp_eq_valid;
  input wire dmap_eq_ready;
  input wire [CNT_W-1:0] pp_eq_cnt;
  input wire [PKD_EQ_W*LANES-1:0] pp_eq_i;
  input wire [PKD_EQ_W*LANES-1:0] pp_eq_q;
  input wire [LANES-1:0] pp_eq_erase;
  input wire [PKD_TYPE_W*LANES-1:0] pp_eq_type;
  input wire [PKD_DESC_IDX_W*LANES-1:0] pp_eq_desc;
  input wire [LANES-1:0] pp_eq_bank;
  input wire [LANES-1:0] pp_eq_fstart;
  input wire [LANES-1:0] pp_eq_flast;
  input wire [LANES-1:0] pp_eq_wlast;
  output wire spad_eq_valid;
  output wire spad_eq_ready;
  output wire [CNT_W-1:0] spad_eq_cnt;
  output wire [PKD_EQ_W*LANES-1:0] spad_eq_i;
  output wire [PKD_EQ_W*LANES-1:0] spad_eq_q;
  output wire [LANES-1:0] spad_eq_erase;
  output wire [PKD_TYPE_W*LANES-1:0] spad_eq_type;
  output wire [PKD_DESC_IDX_W*LANES-1:0] spad_eq_desc;
  output wire [LANES-1:0] spad_eq_bank;
  output wire [LANES-1:0] spad_eq_fstart;
  output wire [LANES-1:0] spad_eq_flast;
  output wire [LANES-1:0] spad_eq_wlast;

  // Window-store words of input capture
  input wire seq_cap_valid;
  input wire [63:0] seq_cap_data;
  input wire seq_cap_last;
  input wire seq_cap_void;
  input wire seq_cap_zero;
  input wire seq_cap_erased;
  input wire seq_cap_bank;
  input wire [PKD_DESC_IDX_W-1:0] seq_cap_desc;
  input wire seq_cap_fstart;
  output wire spad_cap_in_on;

  // Memory-sourced runs
  input wire seq_idle;
  input wire seq_src_free;
  input wire seq_src_ready;
  output wire spad_src_hold;
  output wire spad_src_run;
  output wire spad_src_valid;
  output wire [63:0] spad_src_data;
  output wire spad_src_tag;
  output wire spad_src_tail;
  output wire spad_src_last;

  // AXI4 write channels, the fixed fields are driven by the scratchpad
  output wire [PKD_MAXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [PKD_MAXI_DATA_W-1:0] m_axi_wdata;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // AXI4 reads of the stream, the request shared with the loader
  output wire spad_src_arvalid;
  output wire [PKD_MAXI_ADDR_W-1:0] spad_src_araddr;
  output wire [7:0] spad_src_arlen;
  input wire spad_src_arready;
  input wire [PKD_MAXI_ID_W-1:0] m_axi_rid;
  input wire [PKD_MAXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire spad_src_rready;

  // Status, events and interrupts
  output wire [PKD_SPAD_CAP_BASE_W-1:0] spad_cap_ptr;
  output wire [31:0] spad_cap_seq;
  output wire spad_cap_stopped;
  output wire spad_cap_busy;
  output wire [PKD_SPAD_SRC_RESULT_W-1:0] spad_src_result;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_written;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_drop;
  output wire [PKD_EVT_W-1:0] spad_evt_cap_err;
  output wire spad_irq_cap_drop;
  output wire spad_irq_cap_err;
  output wire spad_irq_src_done;
  output wire spad_irq_src_err;

  // Register the stream in a slice, so that spad_eq_ready and the outputs come from flip-flops
  localparam integer EQ_SLICE_W = CNT_W + LANES * (2 * PKD_EQ_W + 1 + PKD_TYPE_W + PKD_DESC_IDX_W + 4);
  wire spad_eq_out_valid;
  wire spad_eq_out_ready;
  wire spad_eq_take = spad_eq_out_valid && spad_eq_out_ready;

  pkd_reg_slice #(
      .WIDTH(EQ_SLICE_W)
  ) u_eq_slice (
      .clk(clk),
      .rst_n(rst_n),
      .slice_in_valid(pp_eq_valid),
      .slice_in_ready(spad_eq_ready),
      .slice_in_data({
        pp_eq_wlast,
        pp_eq_flast,
        pp_eq_fstart,
        pp_eq_bank,
        pp_eq_desc,
        pp_eq_type,
        pp_eq_erase,
        pp_eq_q,
        pp_eq_i,
        pp_eq_cnt
      }),
      .slice_out_valid(spad_eq_out_valid),
      .slice_out_ready(spad_eq_out_ready),
      .slice_out_data({
        spad_eq_wlast,
        spad_eq_flast,
        spad_eq_fstart,
        spad_eq_bank,
        spad_eq_desc,
        spad_eq_type,
        spad_eq_erase,
        spad_eq_q,
        spad_eq_i,
        spad_eq_cnt
      })
  );

  // Write capture records
  wire spad_src_go;
  wire spad_cap_ready;

  pkd_spad_cap #(
      .LANES(LANES)
  ) u_cap (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spad_cap_mode       (spad_cap_mode),
      .spad_cap_base       (spad_cap_base),
      .spad_cap_size       (spad_cap_size),
      .spad_cap_rd         (spad_cap_rd),
      .spad_cap_step       (reg_seq_step),
      .spad_cap_k1         (reg_seq_k1),
      .spad_cap_commit     (reg_cmt_seq),
      .spad_cap_src        (spad_src_run),
      .spad_cap_src_go     (spad_src_go),
      .spad_cap_take       (spad_eq_take),
      .spad_cap_cnt        (spad_eq_cnt),
      .spad_cap_i          (spad_eq_i),
      .spad_cap_q          (spad_eq_q),
      .spad_cap_erase      (spad_eq_erase),
      .spad_cap_bank       (spad_eq_bank[0]),
      .spad_cap_desc       (spad_eq_desc[0+:PKD_DESC_IDX_W]),
      .spad_cap_fstart     (spad_eq_fstart[0]),
      .spad_cap_wlast      (|spad_eq_wlast),
      .seq_cap_valid       (seq_cap_valid),
      .seq_cap_data        (seq_cap_data),
      .seq_cap_last        (seq_cap_last),
      .seq_cap_void        (seq_cap_void),
      .seq_cap_zero        (seq_cap_zero),
      .seq_cap_erased      (seq_cap_erased),
      .seq_cap_bank        (seq_cap_bank),
      .seq_cap_desc        (seq_cap_desc),
      .seq_cap_fstart      (seq_cap_fstart),
      .fsc_desc_tab        (fsc_desc_tab),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .spad_cap_ready      (spad_cap_ready),
      .spad_cap_ptr        (spad_cap_ptr),
      .spad_cap_seq        (spad_cap_seq),
      .spad_cap_stopped    (spad_cap_stopped),
      .spad_cap_busy       (spad_cap_busy),
      .spad_cap_evt_written(spad_evt_cap_written),
      .spad_cap_evt_drop   (spad_evt_cap_drop),
      .spad_cap_evt_err    (spad_evt_cap_err)
  );

  // Offer windows to the store reader in input mode
  assign spad_cap_in_on = (spad_cap_mode == PKD_SPAD_CAP_INPUT);

  assign spad_irq_cap_drop = |spad_evt_cap_drop;
  assign spad_irq_cap_err = |spad_evt_cap_err;

  // Decide the start and end of memory-sourced runs
  wire spad_src_active;
  wire spad_src_rd_err;
  wire spad_eq_win_end = spad_eq_take && |spad_eq_wlast;

  pkd_spad_run u_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .spad_src_req     (spad_src_req),
      .spad_src_mode    (spad_cap_mode),
      .spad_src_count   (spad_src_count),
      .seq_idle         (seq_idle),
      .seq_src_free     (seq_src_free),
      .spad_eq_win_end  (spad_eq_win_end),
      .spad_cap_busy    (spad_cap_busy),
      .spad_src_active  (spad_src_active),
      .spad_src_rd_err  (spad_src_rd_err),
      .spad_src_go      (spad_src_go),
      .spad_src_hold    (spad_src_hold),
      .spad_src_run     (spad_src_run),
      .spad_src_result  (spad_src_result),
      .spad_irq_src_done(spad_irq_src_done),
      .spad_irq_src_err (spad_irq_src_err)
  );

  // Hold the stream back from the demapper during a run
  assign spad_eq_valid = spad_eq_out_valid && !spad_src_run;
  assign spad_eq_out_ready = spad_src_run ? spad_cap_ready : dmap_eq_ready;

  // Read the stream of a run
  pkd_spad_src u_src (
      .clk             (clk),
      .rst_n           (rst_n),
      .spad_src_go     (spad_src_go),
      .spad_src_base   (spad_src_base),
      .spad_src_count  (spad_src_count),
      .spad_src_k1     (reg_seq_k1),
      .spad_src_step   (reg_seq_step),
      .spad_src_arvalid(spad_src_arvalid),
      .spad_src_araddr (spad_src_araddr),
      .spad_src_arlen  (spad_src_arlen),
      .spad_src_arready(spad_src_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .spad_src_rready (spad_src_rready),
      .spad_src_valid  (spad_src_valid),
      .spad_src_data   (spad_src_data),
      .spad_src_tag    (spad_src_tag),
      .spad_src_tail   (spad_src_tail),
      .spad_src_last   (spad_src_last),
      .seq_src_ready   (seq_src_ready),
      .spad_src_active (spad_src_active),
      .spad_src_rd_err (spad_src_rd_err)
  );

endmodule
