// Memory-sourced run end test

module tb_spad_src;

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam int ROWS = 32;
  localparam int CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam int K1 = 48;
  localparam int MAX_RECORDS = 64;
  localparam int MAX_SYMS = 32;
  localparam int WATCHDOG = 2000000;
  localparam int END_GUARD = 20000;
  localparam int LAST_GAP = 40;
  localparam int SRC = 0;
  localparam int LIVE = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // AXI4 manager
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = 4'd1;
  logic [1:0] m_axi_bresp = 2'b00;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [3:0] m_axi_rid = 4'd1;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = 2'b00;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;

  // Registers, streams and the sequencer side of a run
  logic [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg = '0;
  logic [32*PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl = '0;
  logic [PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl_wr = '0;
  logic [32*PKD_SPAD_STAT_WORDS-1:0] spad_stat;
  logic [PKD_SEQ_STEP_W-1:0] reg_seq_step = 6'd16;
  logic reg_cmt_seq = 1'b0;
  logic pp_eq_valid = 1'b0;
  logic dmap_eq_ready = 1'b0;
  logic spad_eq_ready;
  logic spad_eq_valid;
  logic [CNT_W-1:0] pp_eq_cnt = '0;
  logic [8*LANES-1:0] pp_eq_i = '0;
  logic [8*LANES-1:0] pp_eq_q = '0;
  logic [LANES-1:0] pp_eq_erase = '0;
  logic [LANES-1:0] pp_eq_bank = '0;
  logic [LANES-1:0] pp_eq_fstart = '0;
  logic [LANES-1:0] pp_eq_wlast = '0;
  logic [2:0] spad_evt_cap_written;
  logic [2:0] spad_evt_cap_drop;
  logic [2:0] spad_evt_cap_err;
  logic spad_irq_cap_drop;
  logic spad_irq_cap_err;
  logic spad_irq_src_done;
  logic spad_irq_src_err;
  logic spad_src_hold;
  logic spad_src_run;
  logic spad_src_valid;
  logic [63:0] spad_src_data;
  logic spad_src_tag;
  logic spad_src_tail;
  logic spad_src_last;
  logic seq_src_ready = 1'b0;
  logic [1:0] spad_load_req_bank;
  logic [1:0] spad_bank_valid;
  logic spad_load_busy;

  // The sequencer is idle, and its input stage free, whenever no run is active
  wire seq_idle = !spad_src_run;

  pkd_spad #(
      .LANES(LANES),
      .ROWS (ROWS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .reg_spad_cfg         (reg_spad_cfg),
      .reg_spad_ctl         (reg_spad_ctl),
      .reg_spad_ctl_wr      (reg_spad_ctl_wr),
      .spad_stat            (spad_stat),
      .reg_seq_k1           (7'(K1)),
      .reg_seq_step         (reg_seq_step),
      .reg_seq_primary      (1'b0),
      .reg_cmt_seq          (reg_cmt_seq),
      .fsc_desc_tab         ('0),
      .pp_eq_valid          (pp_eq_valid),
      .dmap_eq_ready        (dmap_eq_ready),
      .pp_eq_cnt            (pp_eq_cnt),
      .pp_eq_i              (pp_eq_i),
      .pp_eq_q              (pp_eq_q),
      .pp_eq_erase          (pp_eq_erase),
      .pp_eq_type           ('0),
      .pp_eq_desc           ('0),
      .pp_eq_bank           (pp_eq_bank),
      .pp_eq_fstart         (pp_eq_fstart),
      .pp_eq_flast          ('0),
      .pp_eq_wlast          (pp_eq_wlast),
      .mxe_wt_rd_en         (1'b0),
      .mxe_wt_rd_bank       (1'b0),
      .mxe_wt_rd_addr       (8'd0),
      .spad_wt_rd_data      (),
      .pp_par_rd_en         (1'b0),
      .pp_par_rd_bank       (1'b0),
      .pp_par_rd_layer      (2'd0),
      .pp_par_rd_row        (5'd0),
      .spad_par_bias_i      (),
      .spad_par_bias_q      (),
      .spad_par_scale       (),
      .spad_par_shift       (),
      .spad_par_act         (),
      .pp_tab_rd_en         (1'b0),
      .pp_tab_rd_bank       (1'b0),
      .spad_tab_rd_data     (),
      .spad_load_req_bank   (spad_load_req_bank),
      .seq_bank_free        (2'b11),
      .spad_bank_valid      (spad_bank_valid),
      .spad_load_busy       (spad_load_busy),
      .spad_net_layers      (),
      .spad_net_desc        (),
      .spad_evt_load_done   (),
      .spad_evt_load_err    (),
      .spad_evt_load_refused(),
      .spad_irq_load_done   (),
      .spad_irq_load_err    (),
      .spad_irq_load_refused(),
      .spad_evt_cap_written (spad_evt_cap_written),
      .spad_evt_cap_drop    (spad_evt_cap_drop),
      .spad_evt_cap_err     (spad_evt_cap_err),
      .spad_irq_cap_drop    (spad_irq_cap_drop),
      .spad_irq_cap_err     (spad_irq_cap_err),
      .seq_cap_valid        (1'b0),
      .seq_cap_data         (64'd0),
      .seq_cap_last         (1'b0),
      .seq_cap_void         (1'b0),
      .seq_cap_zero         (1'b0),
      .seq_cap_erased       (1'b0),
      .seq_cap_bank         (1'b0),
      .seq_cap_desc         (4'd0),
      .seq_cap_fstart       (1'b0),
      .spad_cap_in_on       (),
      .seq_idle             (seq_idle),
      .seq_src_free         (seq_idle),
      .seq_src_ready        (seq_src_ready),
      .spad_src_hold        (spad_src_hold),
      .spad_src_run         (spad_src_run),
      .spad_src_valid       (spad_src_valid),
      .spad_src_data        (spad_src_data),
      .spad_src_tag         (spad_src_tag),
      .spad_src_tail        (spad_src_tail),
      .spad_src_last        (spad_src_last),
      .spad_eq_valid        (spad_eq_valid),
      .spad_eq_ready        (spad_eq_ready),
      .spad_eq_cnt          (),
      .spad_eq_i            (),
      .spad_eq_q            (),
      .spad_eq_erase        (),
      .spad_eq_type         (),
      .spad_eq_desc         (),
      .spad_eq_bank         (),
      .spad_eq_fstart       (),
      .spad_eq_flast        (),
      .spad_eq_wlast        (),
      .spad_irq_src_done    (spad_irq_src_done),
      .spad_irq_src_err     (spad_irq_src_err)
  );

  // Protocol checker on all five channels
  pkd_axi4_chk #(
      .ADDR_W(32),
      .DATA_W(128),
      .ID_W  (4)
  ) u_axi4_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Status fields as software reads them
  function automatic int cap_ptr_lines();
    return int'(spad_stat[PKD_SPAD_CAP_PTR_LSB+6+:26]);
  endfunction

  function automatic int cap_seq();
    return int'(spad_stat[PKD_SPAD_CAP_SEQ_LSB+:32]);
  endfunction

  function automatic bit cap_stopped();
    return spad_stat[PKD_SPAD_CAP_STOPPED_LSB];
  endfunction

  function automatic bit cap_busy();
    return spad_stat[PKD_SPAD_CAP_BUSY_LSB];
  endfunction

  function automatic bit src_busy();
    return spad_stat[PKD_SPAD_SRC_BUSY_LSB];
  endfunction

  function automatic int src_result();
    return int'(spad_stat[PKD_SPAD_SRC_RESULT_LSB+:PKD_SPAD_SRC_RESULT_W]);
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Settings of the current phase
  int ring_base = 0;
  int ring_size = 1;
  int lines = 1;
  int step = 16;
  int sw_rd = 0;
  int werr_record = -1;
  logic [1:0] werr_resp = 2'b00;
  int rerr_burst = -1;
  logic [1:0] rerr_resp = 2'b00;

  // Write CAP_RD through its control word
  task automatic write_rd(int value);
    @(posedge clk);
    reg_spad_ctl[PKD_SPAD_CAP_RD_LSB+:PKD_SPAD_CAP_RD_W] <= value[25:0];
    reg_spad_ctl_wr <= 4'b0100;
    sw_rd = value;
    @(posedge clk);
    reg_spad_ctl_wr <= 4'b0000;
  endtask

  // Commit the capture and run settings, as the register block does at a SEQ commit
  int offered = 0;
  int read_count = 0;
  int last_seq = -1;
  int written_events = 0;
  int drop_events = 0;
  int err_events = 0;
  int done_irqs = 0;
  int src_err_irqs = 0;
  int w_bursts = 0;
  int r_bursts = 0;
  int words_taken = 0;
  int words_tagged = 0;
  bit last_word_taken = 1'b0;

  task automatic commit(int base, int size, int new_step, int src_base, int count);
    @(posedge clk);
    reg_spad_cfg[PKD_SPAD_CAP_BASE_LSB+:PKD_SPAD_CAP_BASE_W] <= base[25:0];
    reg_spad_cfg[PKD_SPAD_CAP_SIZE_LSB+:PKD_SPAD_CAP_SIZE_W] <= size[25:0];
    reg_spad_cfg[PKD_SPAD_CAP_MODE_LSB+:PKD_SPAD_CAP_MODE_W] <= PKD_SPAD_CAP_OUTPUT;
    reg_spad_cfg[PKD_SPAD_SRC_BASE_LSB+:PKD_SPAD_SRC_BASE_W] <= src_base[25:0];
    reg_spad_cfg[PKD_SPAD_SRC_COUNT_LSB+:PKD_SPAD_SRC_COUNT_W] <= count[15:0];
    reg_seq_step <= new_step[5:0];
    reg_cmt_seq <= 1'b1;
    @(posedge clk);
    reg_cmt_seq <= 1'b0;
    ring_base = base;
    ring_size = size;
    step = new_step;
    offered = 0;
    read_count = 0;
    last_seq = -1;
    written_events = 0;
    drop_events = 0;
    err_events = 0;
    done_irqs = 0;
    src_err_irqs = 0;
    w_bursts = 0;
    r_bursts = 0;
    words_taken = 0;
    words_tagged = 0;
    last_word_taken = 1'b0;
    write_rd(0);
    @(posedge clk);
    if (cap_ptr_lines() != 0 || cap_seq() != 0 || cap_stopped()) fail("commit left capture state");
  endtask

  // Write channels: data only after its address, responses in order with random latency
  logic [127:0] mem[int];

  typedef struct {
    int addr;
    int len;
    int beat;
  } burst_t;
  burst_t aw_q[$];
  typedef struct {
    longint due;
    logic [1:0] resp;
  } resp_t;
  resp_t b_q[$];

  // A write into a published record that software has not read breaks the ring rule
  function automatic bit unread(int line);
    int ptr = cap_ptr_lines();
    if (sw_rd == ptr) return 1'b0;
    if (sw_rd < ptr) return line >= sw_rd && line < ptr;
    return line >= sw_rd || line < ptr;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        if ((m_axi_awaddr % 4096) + (m_axi_awlen + 1) * 16 > 4096) fail("capture burst crosses 4 KB");
        burst.addr = int'(m_axi_awaddr);
        burst.len  = int'(m_axi_awlen) + 1;
        burst.beat = 0;
        aw_q.push_back(burst);
      end
      m_axi_awready <= $urandom_range(99) < 70;

      if (m_axi_wvalid && m_axi_wready) begin
        int beat_addr;
        int line;
        if (aw_q.size() == 0) fail("write data before its address");
        beat_addr = aw_q[0].addr + 16 * aw_q[0].beat;
        line = beat_addr / 64 - ring_base;
        if (line < 0 || line >= ring_size) fail($sformatf("write at 0x%08h outside the ring", beat_addr));
        if (unread(line)) fail($sformatf("write into unread line %0d of the ring", line));
        mem[beat_addr/16] = m_axi_wdata;
        aw_q[0].beat++;
        if (m_axi_wlast != (aw_q[0].beat == aw_q[0].len)) fail("wlast does not end the burst");
        if (m_axi_wlast) begin
          resp_t resp;
          resp.due  = cycle + longint'($urandom_range(1, 30));
          resp.resp = (w_bursts == werr_record) ? werr_resp : 2'b00;
          b_q.push_back(resp);
          w_bursts++;
          void'(aw_q.pop_front());
        end
      end
      m_axi_wready <= (aw_q.size() != 0 || (m_axi_awvalid && m_axi_awready)) && ($urandom_range(99) < 70);

      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
      if ((!m_axi_bvalid || m_axi_bready) && b_q.size() != 0 && b_q[0].due <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_q[0].resp;
        void'(b_q.pop_front());
      end
    end
  end

  // Read channels of the stream: ID 1, beats in order, a chosen burst answered with an error
  typedef struct {
    int addr;
    int left;
    longint due;
    logic [1:0] resp;
  } read_t;
  read_t ar_q[$];
  int rerr_words = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_q.delete();
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        read_t burst;
        if (m_axi_arid != 4'd1) fail("stream read without ID 1");
        burst.addr = int'(m_axi_araddr);
        burst.left = int'(m_axi_arlen) + 1;
        burst.due  = cycle + longint'($urandom_range(2, 20));
        burst.resp = (r_bursts == rerr_burst) ? rerr_resp : 2'b00;
        if (r_bursts == rerr_burst) rerr_words = 2 * burst.left;
        ar_q.push_back(burst);
        r_bursts++;
      end
      m_axi_arready <= $urandom_range(99) < 60;

      if (!m_axi_rvalid || m_axi_rready) begin
        if (ar_q.size() != 0 && ar_q[0].due <= cycle && $urandom_range(99) < 80) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= 4'd1;
          m_axi_rdata  <= {4{ar_q[0].addr}};
          m_axi_rresp  <= ar_q[0].resp;
          m_axi_rlast  <= ar_q[0].left == 1;
          ar_q[0].addr += 16;
          ar_q[0].left--;
          if (ar_q[0].left == 0) void'(ar_q.pop_front());
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // Take the stream words as the sequencer does
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_src_ready <= 1'b0;
    end else begin
      if (spad_src_valid && seq_src_ready) begin
        words_taken++;
        words_tagged += int'(spad_src_tag);
        last_word_taken |= spad_src_last;
      end
      seq_src_ready <= $urandom_range(99) < 80;
    end
  end

  // Count events and interrupts, and watch the demapper side of the slice
  bit live = 1'b0;
  int beats_to_dmap = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (spad_irq_cap_drop != (spad_evt_cap_drop != 3'd0)) fail("CAP_DROP interrupt differs from its event");
      if (spad_irq_cap_err != (spad_evt_cap_err != 3'd0)) fail("CAP_ERR interrupt differs from its event");
      written_events += int'(spad_evt_cap_written);
      drop_events += int'(spad_evt_cap_drop);
      err_events += int'(spad_evt_cap_err);
      done_irqs += int'(spad_irq_src_done);
      src_err_irqs += int'(spad_irq_src_err);
      if (spad_eq_valid && !live) fail("a beat of a memory-sourced run is offered to the demapper");
      if (spad_eq_valid && dmap_eq_ready) beats_to_dmap++;
    end
  end

  // Output-buffer beats wait in a queue and leave one per clock while the scratchpad is ready
  logic [63:0] exp_hdr[MAX_RECORDS];
  logic [15:0] exp_sym[MAX_RECORDS] [MAX_SYMS];

  typedef struct {
    int count;
    logic [LANES-1:0] erase;
    logic [8*LANES-1:0] i;
    logic [8*LANES-1:0] q;
    bit bank;
    bit fstart;
    bit wlast;
    int gap;
  } beat_t;
  beat_t beat_q[$];
  int beats_sent = 0;
  int gap_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_q.delete();
      pp_eq_valid   <= 1'b0;
      dmap_eq_ready <= 1'b0;
    end else begin
      if (!pp_eq_valid || spad_eq_ready) begin
        if (gap_left > 0) begin
          pp_eq_valid <= 1'b0;
          gap_left--;
        end else if (beat_q.size() != 0 && $urandom_range(99) < 60) begin
          beat_t beat;
          beat = beat_q.pop_front();
          pp_eq_valid <= 1'b1;
          pp_eq_cnt   <= beat.count[CNT_W-1:0];
          pp_eq_i     <= beat.i;
          pp_eq_q     <= beat.q;
          pp_eq_erase <= beat.erase;
          for (int lane = 0; lane < LANES; lane++) begin
            pp_eq_bank[lane]   <= beat.bank;
            pp_eq_fstart[lane] <= beat.fstart && lane == 0;
            pp_eq_wlast[lane]  <= beat.wlast && lane == beat.count - 1;
          end
          gap_left = beat.gap;
          beats_sent++;
        end else begin
          pp_eq_valid <= 1'b0;
        end
      end
      dmap_eq_ready <= $urandom_range(99) < 80;
    end
  end

  // Queue one window of STEP symbols, with a pause after its first beat when asked
  task automatic send_window(int pause);
    logic [LANES-1:0] erase;
    bit bank = 1'($urandom_range(1));
    bit erased = 1'b0;
    int seq = offered;
    for (int sym = 0; sym < step; sym += LANES) begin
      beat_t beat;
      int count = (step - sym < LANES) ? step - sym : LANES;
      erase = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [15:0] value = 16'($urandom);
        beat.i[8*lane+:8] = value[7:0];
        beat.q[8*lane+:8] = value[15:8];
        erase[lane] = lane < count && $urandom_range(99) < 3;
        if (lane < count) begin
          if (seq < MAX_RECORDS) exp_sym[seq][sym+lane] = erase[lane] ? 16'd0 : value;
          erased |= erase[lane];
        end
      end
      beat.count  = count;
      beat.erase  = erase;
      beat.bank   = bank;
      beat.fstart = live && sym == 0 && seq == 0;
      beat.wlast  = sym + count == step;
      beat.gap    = (sym == 0) ? pause : 0;
      while (beat_q.size() > 8) @(posedge clk);
      beat_q.push_back(beat);
    end
    if (seq < MAX_RECORDS) exp_hdr[seq] = {4'd0, erased, bank, 2'd2, 8'(seq), 16'd0, 32'(seq)};
    offered++;
  endtask

  // Software reader: check every record between CAP_RD and CAP_PTR in ring order
  bit reader_on = 1'b0;
  bit reader_running = 1'b0;

  task automatic read_ring();
    while (sw_rd != cap_ptr_lines()) begin
      int at = (sw_rd + lines > ring_size) ? 0 : sw_rd;
      int beat = (ring_base + at) * 4;
      logic [127:0] head;
      int seq;
      if (!mem.exists(beat)) fail($sformatf("record at line %0d never written", at));
      head = mem[beat];
      seq  = int'(head[31:0]);
      if (seq <= last_seq) fail($sformatf("record %0d after record %0d", seq, last_seq));
      if (seq >= offered || seq >= MAX_RECORDS) fail($sformatf("record %0d of no window sent", seq));
      if (head[63:0] !== exp_hdr[seq])
        fail($sformatf("record %0d header %h, expected %h", seq, head[63:0], exp_hdr[seq]));
      if (head[127:64] !== 64'd0) fail("record header bytes 8 to 15 not zero");
      for (int sym = 0; sym < 32 * lines - 8; sym++) begin
        logic [127:0] data = mem[beat+1+sym/8];
        logic [ 15:0] want = (sym < step) ? exp_sym[seq][sym] : 16'd0;
        if (data[16*(sym%8)+:16] !== want)
          fail($sformatf("record %0d symbol %0d is %h, expected %h", seq, sym, data[16*(sym%8)+:16], want));
      end
      last_seq = seq;
      read_count++;
      write_rd((at + lines == ring_size) ? 0 : at + lines);
    end
  endtask

  task automatic reader();
    reader_running = 1'b1;
    while (reader_on) begin
      repeat ($urandom_range(1, 12)) @(posedge clk);
      read_ring();
    end
    reader_running = 1'b0;
  endtask

  // Request a run and check that it is accepted
  task automatic start_run();
    @(posedge clk);
    reg_spad_ctl[PKD_SPAD_SRC_START_LSB] <= 1'b1;
    reg_spad_ctl_wr <= 4'b1000;
    @(posedge clk);
    reg_spad_ctl_wr <= 4'b0000;
    clocks(3);
    if (!src_busy() || src_result() != 0 || src_err_irqs != 0) fail("SRC_START not accepted");
  endtask

  // Wait for the run to end and check that nothing of it is left in the output buffer
  task automatic wait_end();
    int guard = 0;
    while (src_busy()) begin
      @(posedge clk);
      guard++;
      if (guard > END_GUARD)
        fail($sformatf(
             "run never ended: SPAD_STAT 0x%08h, %0d written, %0d dropped, %0d failed",
             spad_stat[31:0],
             written_events,
             drop_events,
             err_events
             ));
    end
    if (beat_q.size() != 0 || pp_eq_valid || gap_left != 0)
      fail($sformatf(
           "run ended with %0d beats of its windows still in the output buffer", beat_q.size() + int'(pp_eq_valid)));
    if (written_events + drop_events + err_events != offered)
      fail($sformatf(
           "run ended with %0d written, %0d dropped and %0d failed of %0d windows",
           written_events,
           drop_events,
           err_events,
           offered
           ));
    clocks(2);
    if (done_irqs != 1) fail($sformatf("%0d SRC_DONE interrupts at the run end", done_irqs));
  endtask

  // Run one phase of the stimulus file and check it against the model's counts
  int phase_file;

  task automatic run_phase(int index);
    int kind;
    int new_step;
    int base;
    int size;
    int count;
    int werr;
    int wresp;
    int src_base;
    int rerr;
    int rresp;
    int want_lines;
    int want_written;
    int want_dropped;
    int want_errors;
    int want_result;
    int want_ptr;
    if ($fscanf(
            phase_file,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            kind,
            new_step,
            base,
            size,
            count,
            werr,
            wresp,
            src_base,
            rerr,
            rresp,
            want_lines,
            want_written,
            want_dropped,
            want_errors,
            want_result,
            want_ptr
        ) != 16)
      fail("phase line unreadable");
    $display("phase %0d: %s, STEP %0d, ring of %0d lines, %0d windows, write error %0d, read error %0d", index,
             kind == SRC ? "memory-sourced run" : "live capture", new_step, size, count, werr, rerr);
    commit(base, size, new_step, src_base, count);
    lines = (16 + 2 * new_step + 63) / 64;
    if (lines != want_lines) fail($sformatf("record of %0d lines, the model has %0d", lines, want_lines));
    werr_record = werr;
    werr_resp = 2'(wresp);
    rerr_burst = rerr;
    rerr_resp = 2'(rresp);
    rerr_words = 0;
    live = kind == LIVE;
    beats_sent = 0;
    beats_to_dmap = 0;
    reader_on = 1'b1;
    fork
      reader();
    join_none

    if (kind == SRC) begin
      start_run();
      for (int window = 0; window < count; window++) begin
        // The last window needs the last stream word, as it does in the sequencer
        if (window == count - 1) begin
          int guard = 0;
          while (!last_word_taken) begin
            @(posedge clk);
            guard++;
            if (guard > END_GUARD) fail("the last stream word never came");
          end
        end

        // Hold the last window until capture has stopped and gone idle, so its record is refused
        // at its first beat and nothing else keeps the run going
        if (window == count - 1 && werr >= 0) begin
          int guard = 0;
          while (!cap_stopped() || cap_busy()) begin
            @(posedge clk);
            guard++;
            if (guard > END_GUARD) fail("capture did not stop on the write error");
          end
        end
        send_window(window == count - 1 ? LAST_GAP : 0);
      end
      wait_end();
      $display("  run ended at cycle %0d: %0d written, %0d dropped, %0d failed, SRC_RESULT %0d", cycle, written_events,
               drop_events, err_events, src_result());
      if (src_result() != want_result) fail($sformatf("SRC_RESULT %0d, expected %0d", src_result(), want_result));
      if (rerr >= 0 && (rerr_words == 0 || words_tagged != rerr_words))
        fail($sformatf("%0d words tagged, the failed burst held %0d", words_tagged, rerr_words));
      if (rerr < 0 && words_tagged != 0) fail("stream words tagged with every read OKAY");
    end else begin
      for (int window = 0; window < count; window++) send_window(0);
      while (beat_q.size() != 0 || pp_eq_valid || spad_eq_valid || cap_busy()) @(posedge clk);
      if (beats_to_dmap != beats_sent)
        fail($sformatf("%0d of %0d live beats reached the demapper", beats_to_dmap, beats_sent));
    end

    // Settle, read what is left and compare with the model
    clocks(100);
    reader_on = 1'b0;
    while (reader_running) @(posedge clk);
    read_ring();
    clocks(4);
    if (cap_busy() || src_busy()) fail("capture or run busy after the phase");
    if (cap_seq() != offered) fail($sformatf("CAP_SEQ %0d, %0d windows offered", cap_seq(), offered));
    if (written_events != read_count)
      fail($sformatf("CAP_WRITTEN counted %0d, %0d records read", written_events, read_count));
    if (written_events != want_written || drop_events != want_dropped || err_events != want_errors)
      fail($sformatf(
           "%0d written, %0d dropped, %0d failed, the model has %0d, %0d and %0d",
           written_events,
           drop_events,
           err_events,
           want_written,
           want_dropped,
           want_errors
           ));
    if (cap_ptr_lines() != want_ptr)
      fail($sformatf("CAP_PTR at line %0d, the model has %0d", cap_ptr_lines(), want_ptr));
    if (cap_stopped() != (werr >= 0)) fail("CAP_STOPPED differs from the write responses");
    if (done_irqs != (kind == SRC ? 1 : 0) || src_err_irqs != 0) fail("SRC interrupts after the phase");
    $display("  %0d offered, %0d written, %0d dropped, %0d failed, %0d stream words (%0d tagged)", offered,
             written_events, drop_events, err_events, words_taken, words_tagged);
  endtask

  initial begin
    int phases;
    phase_file = $fopen("phases.txt", "r");
    if (phase_file == 0) fail("phases.txt cannot be opened");
    if ($fscanf(phase_file, "%d", phases) != 1) fail("phase count unreadable");
    $display("memory-sourced run end test, LANES=%0d, %0d phases", LANES, phases);
    clocks(5);
    rst_n <= 1'b1;
    clocks(5);
    for (int index = 0; index < phases; index++) run_phase(index);
    $display("TEST PASSED");
    $finish;
  end

endmodule
