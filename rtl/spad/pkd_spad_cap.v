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
  localparam integer HDR_W = 64;
  localparam integer DATA_AW = $clog2(PKD_SPAD_CAP_BEATS);
  localparam integer REC_AW = $clog2(PKD_SPAD_CAP_RECS);
  localparam integer DBEAT_W = 4;
  localparam integer LINES_W = 2;
  localparam integer REC_W = 2 + LINES_W + DBEAT_W + HDR_W;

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

  // Room for the next window in a memory-sourced run
  output wire spad_cap_ready;

  // Status and events
  output reg [LINE_W-1:0] spad_cap_ptr;
  output wire [31:0] spad_cap_seq;
  output reg spad_cap_stopped;
  output wire spad_cap_busy;
  output reg [PKD_EVT_W-1:0] spad_cap_evt_written;
  output reg [PKD_EVT_W-1:0] spad_cap_evt_drop;
  output reg [PKD_EVT_W-1:0] spad_cap_evt_err;

  reg spad_cap_epoch;

  // Assemble records
  wire spad_cap_accept;
  wire spad_cap_refuse;
  wire [DBEAT_W-1:0] spad_cap_data_beats;
  wire spad_cap_data_push;
  wire spad_cap_rec_push;
  wire [PKD_MAXI_DATA_W-1:0] spad_cap_merge;
  wire [REC_W-1:0] spad_cap_rec;
  wire spad_cap_hold;

  reg [DATA_AW:0] spad_cap_data_reserved;
  reg [REC_AW:0] spad_cap_rec_reserved;
  reg [DATA_AW-1:0] spad_cap_data_wr_ptr;
  reg [DATA_AW-1:0] spad_cap_data_rd_ptr;
  reg [REC_AW-1:0] spad_cap_rec_wr_ptr;
  reg [REC_AW-1:0] spad_cap_rec_rd_ptr;
  reg [REC_AW:0] spad_cap_rec_count;

  pkd_spad_cap_pack #(
      .LANES(LANES)
  ) u_pack (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .spad_cap_mode         (spad_cap_mode),
      .spad_cap_step         (spad_cap_step),
      .spad_cap_k1           (spad_cap_k1),
      .spad_cap_commit       (spad_cap_commit),
      .spad_cap_src          (spad_cap_src),
      .spad_cap_src_go       (spad_cap_src_go),
      .spad_cap_take         (spad_cap_take),
      .spad_cap_cnt          (spad_cap_cnt),
      .spad_cap_i            (spad_cap_i),
      .spad_cap_q            (spad_cap_q),
      .spad_cap_erase        (spad_cap_erase),
      .spad_cap_bank         (spad_cap_bank),
      .spad_cap_desc         (spad_cap_desc),
      .spad_cap_fstart       (spad_cap_fstart),
      .spad_cap_wlast        (spad_cap_wlast),
      .seq_cap_valid         (seq_cap_valid),
      .seq_cap_data          (seq_cap_data),
      .seq_cap_last          (seq_cap_last),
      .seq_cap_void          (seq_cap_void),
      .seq_cap_zero          (seq_cap_zero),
      .seq_cap_erased        (seq_cap_erased),
      .seq_cap_bank          (seq_cap_bank),
      .seq_cap_desc          (seq_cap_desc),
      .seq_cap_fstart        (seq_cap_fstart),
      .fsc_desc_tab          (fsc_desc_tab),
      .spad_cap_epoch        (spad_cap_epoch),
      .spad_cap_stopped      (spad_cap_stopped),
      .spad_cap_data_reserved(spad_cap_data_reserved),
      .spad_cap_rec_reserved (spad_cap_rec_reserved),
      .spad_cap_ready        (spad_cap_ready),
      .spad_cap_accept       (spad_cap_accept),
      .spad_cap_refuse       (spad_cap_refuse),
      .spad_cap_data_beats   (spad_cap_data_beats),
      .spad_cap_data_push    (spad_cap_data_push),
      .spad_cap_rec_push     (spad_cap_rec_push),
      .spad_cap_merge        (spad_cap_merge),
      .spad_cap_rec          (spad_cap_rec),
      .spad_cap_seq          (spad_cap_seq),
      .spad_cap_hold         (spad_cap_hold)
  );

  // Buffer data beats and headers
  wire spad_cap_gen_rd;
  wire spad_cap_skip;
  wire [DBEAT_W-1:0] spad_cap_skip_n;
  wire spad_cap_rec_pop;
  wire spad_cap_head_fetch;
  wire spad_cap_head_drop;
  wire spad_cap_publish;
  wire spad_cap_err_now;
  wire spad_cap_late_drop;
  wire [LINE_W-1:0] spad_cap_flight_head_next;
  wire spad_cap_wr_busy;
  wire [PKD_MAXI_DATA_W-1:0] spad_cap_data_rd_data;
  wire [REC_W-1:0] spad_cap_rec_rd_data;

  pkd_ram_1r1w #(
      .WIDTH (PKD_MAXI_DATA_W),
      .DEPTH (PKD_SPAD_CAP_BEATS),
      .ADDR_W(DATA_AW)
  ) u_data (
      .clk        (clk),
      .ram_wr_en  (spad_cap_data_push),
      .ram_wr_addr(spad_cap_data_wr_ptr),
      .ram_wr_data(spad_cap_merge),
      .ram_rd_en  (spad_cap_gen_rd),
      .ram_rd_addr(spad_cap_data_rd_ptr),
      .ram_rd_data(spad_cap_data_rd_data)
  );

  pkd_ram_1r1w #(
      .WIDTH (REC_W),
      .DEPTH (PKD_SPAD_CAP_RECS),
      .ADDR_W(REC_AW)
  ) u_rec (
      .clk        (clk),
      .ram_wr_en  (spad_cap_rec_push),
      .ram_wr_addr(spad_cap_rec_wr_ptr),
      .ram_wr_data(spad_cap_rec),
      .ram_rd_en  (spad_cap_head_fetch),
      .ram_rd_addr(spad_cap_rec_rd_ptr),
      .ram_rd_data(spad_cap_rec_rd_data)
  );

  // Count reservations and move the pointers
  wire [DATA_AW:0] spad_cap_data_reserved_add = spad_cap_accept
      ? {{(DATA_AW - DBEAT_W + 1) {1'b0}}, spad_cap_data_beats} : {(DATA_AW + 1) {1'b0}};
  wire [DATA_AW:0] spad_cap_data_reserved_sub = spad_cap_skip
      ? {{(DATA_AW - DBEAT_W + 1) {1'b0}}, spad_cap_skip_n}
      : {{DATA_AW{1'b0}}, spad_cap_gen_rd};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cap_data_reserved    <= {(DATA_AW + 1) {1'b0}};
      spad_cap_rec_reserved    <= {(REC_AW + 1) {1'b0}};
      spad_cap_data_wr_ptr <= {DATA_AW{1'b0}};
      spad_cap_data_rd_ptr <= {DATA_AW{1'b0}};
      spad_cap_rec_wr_ptr <= {REC_AW{1'b0}};
      spad_cap_rec_rd_ptr <= {REC_AW{1'b0}};
      spad_cap_rec_count    <= {(REC_AW + 1) {1'b0}};
    end else begin
      spad_cap_data_reserved <= spad_cap_data_reserved + spad_cap_data_reserved_add - spad_cap_data_reserved_sub;
      spad_cap_rec_reserved <= spad_cap_rec_reserved + {{REC_AW{1'b0}}, spad_cap_accept}
                     - {{REC_AW{1'b0}}, spad_cap_rec_pop};
      spad_cap_rec_count <= spad_cap_rec_count + {{REC_AW{1'b0}}, spad_cap_rec_push}
                     - {{REC_AW{1'b0}}, spad_cap_head_fetch};
      if (spad_cap_data_push) begin
        spad_cap_data_wr_ptr <= spad_cap_data_wr_ptr + 1'b1;
      end
      if (spad_cap_skip) begin
        spad_cap_data_rd_ptr <= spad_cap_data_rd_ptr + {{(DATA_AW - DBEAT_W) {1'b0}}, spad_cap_skip_n};
      end else if (spad_cap_gen_rd) begin
        spad_cap_data_rd_ptr <= spad_cap_data_rd_ptr + 1'b1;
      end
      if (spad_cap_rec_push) begin
        spad_cap_rec_wr_ptr <= spad_cap_rec_wr_ptr + 1'b1;
      end
      if (spad_cap_head_fetch) begin
        spad_cap_rec_rd_ptr <= spad_cap_rec_rd_ptr + 1'b1;
      end
    end
  end

  // Place records in the ring and write them
  pkd_spad_cap_write u_write (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .spad_cap_base            (spad_cap_base),
      .spad_cap_size            (spad_cap_size),
      .spad_cap_rd              (spad_cap_rd),
      .spad_cap_commit          (spad_cap_commit),
      .spad_cap_src             (spad_cap_src),
      .spad_cap_epoch           (spad_cap_epoch),
      .spad_cap_stopped         (spad_cap_stopped),
      .spad_cap_rec_count       (spad_cap_rec_count),
      .spad_cap_rec_rd_data     (spad_cap_rec_rd_data),
      .spad_cap_data_rd_data    (spad_cap_data_rd_data),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .spad_cap_head_fetch      (spad_cap_head_fetch),
      .spad_cap_gen_rd          (spad_cap_gen_rd),
      .spad_cap_skip            (spad_cap_skip),
      .spad_cap_skip_n          (spad_cap_skip_n),
      .spad_cap_rec_pop         (spad_cap_rec_pop),
      .spad_cap_head_drop       (spad_cap_head_drop),
      .spad_cap_publish         (spad_cap_publish),
      .spad_cap_err_now         (spad_cap_err_now),
      .spad_cap_late_drop       (spad_cap_late_drop),
      .spad_cap_flight_head_next(spad_cap_flight_head_next),
      .spad_cap_wr_busy         (spad_cap_wr_busy)
  );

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
        spad_cap_ptr <= spad_cap_flight_head_next;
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

  assign spad_cap_busy = spad_cap_hold || (spad_cap_rec_count != {(REC_AW + 1) {1'b0}}) || spad_cap_wr_busy;

endmodule
