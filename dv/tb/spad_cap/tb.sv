// Capture writer test

module tb_spad_cap;

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam int ROWS = 32;
  localparam int CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam int MAX_RECORDS = 4096;
  localparam int MAX_SYMS = 32;
  localparam int MEM_LINES = 65536;
  localparam int WATCHDOG = 3000000;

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
  logic m_axi_rready;

  // Registers and streams
  logic [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg = '0;
  logic [32*PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl = '0;
  logic [PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl_wr = '0;
  logic [32*PKD_SPAD_STAT_WORDS-1:0] spad_stat;
  logic [PKD_SEQ_STEP_W-1:0] reg_seq_step = 6'd16;
  logic reg_cmt_seq = 1'b0;
  logic [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab = '0;
  logic pp_eq_valid = 1'b0;
  logic dmap_eq_ready = 1'b0;
  logic spad_eq_ready;
  logic [CNT_W-1:0] pp_eq_cnt = '0;
  logic [8*LANES-1:0] pp_eq_i = '0;
  logic [8*LANES-1:0] pp_eq_q = '0;
  logic [LANES-1:0] pp_eq_erase = '0;
  logic [4*LANES-1:0] pp_eq_desc = '0;
  logic [LANES-1:0] pp_eq_bank = '0;
  logic [LANES-1:0] pp_eq_fstart = '0;
  logic [LANES-1:0] pp_eq_wlast = '0;
  logic [2:0] spad_evt_cap_written;
  logic [2:0] spad_evt_cap_drop;
  logic [2:0] spad_evt_cap_err;
  logic spad_irq_cap_drop;
  logic spad_irq_cap_err;
  logic spad_irq_src_err;
  logic [1:0] spad_load_req_bank;
  logic [1:0] spad_bank_valid;
  logic spad_load_busy;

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
      .m_axi_arready        (1'b0),
      .m_axi_rid            (4'd0),
      .m_axi_rdata          (128'd0),
      .m_axi_rresp          (2'b00),
      .m_axi_rlast          (1'b0),
      .m_axi_rvalid         (1'b0),
      .m_axi_rready         (m_axi_rready),
      .reg_spad_cfg         (reg_spad_cfg),
      .reg_spad_ctl         (reg_spad_ctl),
      .reg_spad_ctl_wr      (reg_spad_ctl_wr),
      .spad_stat            (spad_stat),
      .reg_seq_k1           (7'd48),
      .reg_seq_step         (reg_seq_step),
      .reg_seq_primary      (1'b0),
      .reg_cmt_seq          (reg_cmt_seq),
      .fsc_desc_tab         (fsc_desc_tab),
      .pp_eq_valid          (pp_eq_valid),
      .dmap_eq_ready        (dmap_eq_ready),
      .pp_eq_cnt            (pp_eq_cnt),
      .pp_eq_i              (pp_eq_i),
      .pp_eq_q              (pp_eq_q),
      .pp_eq_erase          (pp_eq_erase),
      .pp_eq_type           ('0),
      .pp_eq_desc           (pp_eq_desc),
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
      .seq_idle             (1'b0),
      .seq_src_free         (1'b0),
      .seq_src_ready        (1'b0),
      .spad_src_hold        (),
      .spad_src_run         (),
      .spad_src_valid       (),
      .spad_src_data        (),
      .spad_src_tag         (),
      .spad_src_tail        (),
      .spad_src_last        (),
      .spad_eq_valid        (),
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
      .spad_irq_src_done    (),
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
      .m_axi_arready(1'b0),
      .m_axi_rid    (4'd0),
      .m_axi_rdata  (128'd0),
      .m_axi_rresp  (2'b00),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready)
  );

  // ---------------------------------------------------------------------
  // Ring settings as software sees them, in 64-byte lines
  // ---------------------------------------------------------------------

  int ring_base = 0;
  int ring_size = 0;
  int sw_rd = 0;
  int step = 16;

  function automatic int record_lines(int symbols);
    return (16 + 2 * symbols + 63) / 64;
  endfunction

  function automatic int cap_ptr_lines();
    return int'(spad_stat[32*1+6+:26]);
  endfunction

  function automatic int cap_seq();
    return int'(spad_stat[32*2+:32]);
  endfunction

  function automatic bit cap_stopped();
    return spad_stat[PKD_SPAD_CAP_STOPPED_LSB];
  endfunction

  function automatic bit cap_busy();
    return spad_stat[PKD_SPAD_CAP_BUSY_LSB];
  endfunction

  // Write CAP_RD through its control word
  task automatic write_rd(int lines);
    @(posedge clk);
    reg_spad_ctl[PKD_SPAD_CAP_RD_LSB+:PKD_SPAD_CAP_RD_W] <= lines[25:0];
    reg_spad_ctl_wr <= 4'b0100;
    sw_rd = lines;
    @(posedge clk);
    reg_spad_ctl_wr <= 4'b0000;
  endtask

  // Commit new capture settings, as the register block does at a SEQ commit
  int offered = 0;
  int read_count = 0;
  int last_seq = -1;
  int written_events = 0;
  int drop_events = 0;
  int err_events = 0;
  int src_refused = 0;

  task automatic commit(int mode, int base, int size, int new_step);
    @(posedge clk);
    reg_spad_cfg[PKD_SPAD_CAP_BASE_LSB+:PKD_SPAD_CAP_BASE_W] <= base[25:0];
    reg_spad_cfg[PKD_SPAD_CAP_SIZE_LSB+:PKD_SPAD_CAP_SIZE_W] <= size[25:0];
    reg_spad_cfg[PKD_SPAD_CAP_MODE_LSB+:PKD_SPAD_CAP_MODE_W] <= mode[1:0];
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
    window_in_frame = 0;
    written_events = 0;
    drop_events = 0;
    err_events = 0;
    write_rd(0);
    @(posedge clk);
    if (cap_ptr_lines() != 0 || cap_seq() != 0 || cap_stopped()) fail("commit left capture state");
  endtask

  // ---------------------------------------------------------------------
  // Memory model of the write channels
  // ---------------------------------------------------------------------

  logic [127:0] mem[int];
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_lat_max = 4;
  int err_burst = -1;
  logic [1:0] err_resp = 2'b10;
  int bursts = 0;
  int split_records = 0;
  int wraps = 0;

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

  // With +data_first the memory takes write data ahead of its address and holds up to W_AHEAD_MAX
  // beats until the address comes
  localparam int W_AHEAD_MAX = 64;
  bit data_first = $test$plusargs("data_first");
  logic [127:0] w_data_q[$];
  bit w_last_q[$];
  int early_bursts = 0;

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
      w_data_q.delete();
      w_last_q.delete();
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      // Address channel
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        if (m_axi_awid != 4'd1) fail("capture burst without ID 1");
        if ((m_axi_awaddr % 4096) + (m_axi_awlen + 1) * 16 > 4096)
          fail("capture burst crosses 4 KB");
        burst.addr = int'(m_axi_awaddr);
        burst.len  = int'(m_axi_awlen) + 1;
        burst.beat = 0;
        aw_q.push_back(burst);
      end
      m_axi_awready <= $urandom_range(99) < aw_ready_pct;

      // Data channel, beats queued in order and written once their burst's address is in
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != 16'hFFFF) fail("write beat with strobes cleared");
        if (m_axi_wlast && aw_q.size() == 0) early_bursts++;
        w_data_q.push_back(m_axi_wdata);
        w_last_q.push_back(m_axi_wlast);
      end
      while (aw_q.size() != 0 && w_data_q.size() != 0) begin
        int beat_addr;
        int line;
        beat_addr = aw_q[0].addr + 16 * aw_q[0].beat;
        line = beat_addr / 64 - ring_base;
        if (line < 0 || line >= ring_size)
          fail($sformatf("write at 0x%08h outside the ring", beat_addr));
        if (unread(line)) fail($sformatf("write into unread line %0d of the ring", line));
        mem[beat_addr/16] = w_data_q.pop_front();
        aw_q[0].beat++;
        if (w_last_q[0] != (aw_q[0].beat == aw_q[0].len)) fail("wlast does not end the burst");
        if (w_last_q.pop_front()) begin
          resp_t resp;
          resp.due  = cycle + longint'($urandom_range(1, b_lat_max));
          resp.resp = (bursts == err_burst) ? err_resp : 2'b00;
          b_q.push_back(resp);
          bursts++;
          void'(aw_q.pop_front());
        end
      end
      m_axi_wready <= (data_first ? w_data_q.size() < W_AHEAD_MAX :
                       aw_q.size() != 0 || (m_axi_awvalid && m_axi_awready)) && ($urandom_range(
          99
      ) < w_ready_pct);

      // Responses in order
      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
      if ((!m_axi_bvalid || m_axi_bready) && b_q.size() != 0 && b_q[0].due <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_q[0].resp;
        void'(b_q.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------
  // Events and interrupts
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      if (spad_irq_cap_drop != (spad_evt_cap_drop != 3'd0))
        fail("CAP_DROP interrupt differs from its event");
      if (spad_irq_cap_err != (spad_evt_cap_err != 3'd0))
        fail("CAP_ERR interrupt differs from its event");
      written_events += int'(spad_evt_cap_written);
      drop_events += int'(spad_evt_cap_drop);
      err_events += int'(spad_evt_cap_err);
      src_refused += int'(spad_irq_src_err);
      if (m_axi_arvalid) fail("read channel active during capture");
    end
  end

  // ---------------------------------------------------------------------
  // Output-buffer stream and the records it should give
  // ---------------------------------------------------------------------

  logic [63:0] exp_hdr[MAX_RECORDS];
  logic [15:0] exp_sym[MAX_RECORDS][MAX_SYMS];
  int frame_windows = 5;
  int valid_pct = 100;
  int ready_pct = 100;
  int erase_pct = 3;
  int window_in_frame = 0;
  int frame_desc = 0;
  bit stream_on = 1'b0;

  // Beats wait in a queue and leave one per clock while the scratchpad is ready
  typedef struct {
    int count;
    logic [LANES-1:0] erase;
    logic [8*LANES-1:0] i;
    logic [8*LANES-1:0] q;
    bit bank;
    bit fstart;
    bit wlast;
    int desc;
  } beat_t;
  beat_t beat_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_q.delete();
      pp_eq_valid   <= 1'b0;
      dmap_eq_ready <= 1'b0;
    end else begin
      if (!pp_eq_valid || spad_eq_ready) begin
        if (beat_q.size() != 0 && $urandom_range(99) < valid_pct) begin
          beat_t beat;
          beat = beat_q.pop_front();
          pp_eq_valid <= 1'b1;
          pp_eq_cnt   <= beat.count[CNT_W-1:0];
          pp_eq_i     <= beat.i;
          pp_eq_q     <= beat.q;
          pp_eq_erase <= beat.erase;
          for (int lane = 0; lane < LANES; lane++) begin
            pp_eq_desc[4*lane+:4] <= 4'(beat.desc);
            pp_eq_bank[lane] <= beat.bank;
            pp_eq_fstart[lane] <= beat.fstart && lane == 0;
            pp_eq_wlast[lane] <= beat.wlast && lane == beat.count - 1;
          end
        end else begin
          pp_eq_valid <= 1'b0;
        end
      end
      dmap_eq_ready <= $urandom_range(99) < ready_pct;
    end
  end

  task automatic send_beat(int count, logic [LANES-1:0] erase, logic [15:0] syms[LANES], bit bank,
                           bit fstart, bit wlast);
    beat_t beat;
    beat.count = count;
    beat.erase = erase;
    for (int lane = 0; lane < LANES; lane++) begin
      beat.i[8*lane+:8] = syms[lane][7:0];
      beat.q[8*lane+:8] = syms[lane][15:8];
    end
    beat.bank   = bank;
    beat.fstart = fstart;
    beat.wlast  = wlast;
    beat.desc   = frame_desc;
    while (beat_q.size() > 8) @(posedge clk);
    beat_q.push_back(beat);
  endtask

  task automatic send_window();
    logic [15:0] syms[LANES];
    logic [LANES-1:0] erase;
    bit bank = 1'($urandom_range(1));
    bit placeholder = $urandom_range(99) < 5;
    bit erased = 1'b0;
    bit fstart = window_in_frame == 0;
    int seq = offered;
    logic [15:0] frame;
    if (fstart) frame_desc = (frame_desc + 1) % PKD_DESC_N;
    frame = fsc_desc_tab[PKD_DESC_W*frame_desc+PKD_DESC_FRAME_LSB+:16];
    for (int sym = 0; sym < step; sym += LANES) begin
      int count = (step - sym < LANES) ? step - sym : LANES;
      erase = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        syms[lane]  = 16'($urandom);
        erase[lane] = lane < count && (placeholder || $urandom_range(99) < erase_pct);
        if (lane < count) begin
          if (seq < MAX_RECORDS) exp_sym[seq][sym+lane] = erase[lane] ? 16'd0 : syms[lane];
          erased |= erase[lane];
        end
      end
      send_beat(count, erase, syms, bank, fstart && sym == 0, sym + count == step);
    end
    if (seq < MAX_RECORDS) begin
      exp_hdr[seq] = {4'd0, erased, bank, 2'd2, 8'(window_in_frame), frame, 32'(seq)};
    end
    offered++;
    window_in_frame = (window_in_frame + 1) % frame_windows;
  endtask

  task automatic send_windows(int count);
    for (int window = 0; window < count; window++) send_window();
  endtask

  // ---------------------------------------------------------------------
  // Software reader
  // ---------------------------------------------------------------------

  int read_delay_max = 0;
  bit reader_on = 1'b0;
  int records_checked = 0;

  // Read and check the records between CAP_RD and CAP_PTR
  task automatic read_ring();
    int lines = record_lines(step);
    while (sw_rd != cap_ptr_lines()) begin
      int at = (sw_rd + lines > ring_size) ? 0 : sw_rd;
      int beat = (ring_base + at) * 4;
      logic [127:0] head;
      int seq;
      if (at == 0 && sw_rd != 0) wraps++;
      if ((ring_base + at) % 64 + lines > 64) split_records++;
      if (!mem.exists(beat)) fail($sformatf("record at line %0d never written", at));
      head = mem[beat];
      seq  = int'(head[31:0]);
      if (seq <= last_seq) fail($sformatf("record %0d after record %0d", seq, last_seq));
      if (seq >= offered) fail($sformatf("record %0d of a window not yet offered", seq));
      if (seq < MAX_RECORDS) begin
        if (head[63:0] !== exp_hdr[seq])
          fail($sformatf("record %0d header %h, expected %h", seq, head[63:0], exp_hdr[seq]));
        if (head[127:64] !== 64'd0) fail("record header bytes 8 to 15 not zero");
        for (int sym = 0; sym < 4 * 8 * lines - 8; sym++) begin
          logic [127:0] data = mem[beat+1+sym/8];
          logic [ 15:0] want = (sym < step) ? exp_sym[seq][sym] : 16'd0;
          if (data[16*(sym%8)+:16] !== want)
            fail($sformatf(
                 "record %0d symbol %0d is %h, expected %h", seq, sym, data[16*(sym%8)+:16], want));
        end
      end
      last_seq = seq;
      read_count++;
      records_checked++;
      write_rd((at + lines == ring_size) ? 0 : at + lines);
    end
  endtask

  task automatic reader();
    while (reader_on) begin
      repeat ($urandom_range(1, read_delay_max + 1)) @(posedge clk);
      read_ring();
    end
  endtask

  // Wait for capture to settle, read everything and check the counts
  task automatic settle(string name, bit expect_clean);
    int guard = 0;
    while (beat_q.size() != 0 || pp_eq_valid) @(posedge clk);
    while (cap_busy() || u_dut.u_stream.u_cap.u_pack.spad_cap_open) begin
      @(posedge clk);
      guard++;
      if (guard > 200000) fail("capture never went idle");
    end
    clocks(4);
    read_ring();
    clocks(4);
    if (cap_seq() != offered)
      fail($sformatf("CAP_SEQ %0d, %0d windows offered", cap_seq(), offered));
    if (written_events != read_count)
      fail($sformatf("CAP_WRITTEN counted %0d, %0d records read", written_events, read_count));
    if (written_events + drop_events + err_events != offered)
      fail($sformatf(
           "%0d written, %0d dropped and %0d failed of %0d offered",
           written_events,
           drop_events,
           err_events,
           offered
           ));
    if (expect_clean && drop_events != 0) fail($sformatf("%0d records dropped", drop_events));
    $display("  %s: %0d offered, %0d written, %0d dropped, %0d failed, %0d bursts", name, offered,
             written_events, drop_events, err_events, bursts);
  endtask

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic memory(int aw_pct, int w_pct, int lat);
    aw_ready_pct = aw_pct;
    w_ready_pct = w_pct;
    b_lat_max = lat;
  endtask

  task automatic run_reader(int windows, int delay);
    read_delay_max = delay;
    reader_on = 1'b1;
    fork
      reader();
    join_none
    send_windows(windows);
    reader_on = 1'b0;
    clocks(delay + 4);
  endtask

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------

  // Records of 64 and then 128 bytes, one burst each, against a memory whose wready waits for no
  // address and whose awready is high on 40% of clocks
  task automatic data_first_phases();
    $display("phase 1: write data ahead of the address, records of 64 bytes");
    commit(2, 1024, 512, 16);
    memory(40, 100, 60);
    valid_pct = 100;
    ready_pct = 100;
    run_reader(300, 10);
    settle("STEP 16", 1'b0);
    $display("phase 2: write data ahead of the address, records of 128 bytes");
    commit(2, 2048, 512, 32);
    run_reader(200, 10);
    settle("STEP 32", 1'b0);
    $display("  %0d of %0d bursts complete before their address", early_bursts, bursts);
    if (early_bursts == 0) fail("no burst completed before its address");
  endtask

  task automatic capture_phases();
    $display("phase 1: capture off, no writes and no sequence numbers");
    commit(0, 1024, 256, 16);
    send_windows(6);
    while (beat_q.size() != 0 || pp_eq_valid) @(posedge clk);
    clocks(50);
    if (bursts != 0 || cap_seq() != 0 || drop_events != 0) fail("capture active while off");
    offered = 0;

    $display("phase 2: output records at a moderate rate, every record written");
    commit(2, 1024, 512, 16);
    memory(100, 100, 4);
    valid_pct = 60;
    ready_pct = 70;
    run_reader(300, 20);
    settle("clean", 1'b1);

    $display("phase 3: write backpressure and slow responses at the full stream rate");
    commit(2, 2048, 1024, 16);
    memory(30, 40, 80);
    valid_pct = 100;
    ready_pct = 100;
    run_reader(400, 10);
    settle("backpressure", 1'b0);
    if (drop_events == 0) fail("no record dropped under write backpressure");
    if (written_events == 0) fail("no record written under write backpressure");

    $display("phase 4: records of two lines across 4 KB boundaries");
    commit(2, 64 - 3, 96, 32);
    memory(80, 80, 10);
    valid_pct = 50;
    ready_pct = 80;
    split_records = 0;
    run_reader(200, 10);
    settle("4 KB", 1'b1);
    if (split_records == 0) fail("no record was split at a 4 KB boundary");
    $display("  %0d records split at a 4 KB boundary", split_records);

    $display("phase 5: ring of seven lines, wrap with a skipped tail and a slow reader");
    commit(2, 8192, 7, 32);
    memory(100, 100, 4);
    valid_pct = 100;
    ready_pct = 100;
    wraps = 0;
    run_reader(300, 200);
    settle("wrap and full", 1'b0);
    if (wraps == 0) fail("the ring never wrapped");
    if (drop_events == 0) fail("no record dropped on a full ring");
    $display("  %0d wraps", wraps);

    $display("phase 6: ring of one record length holds nothing");
    commit(2, 8192, 1, 16);
    send_windows(5);
    settle("no room", 1'b0);
    if (written_events != 0 || drop_events != 5) fail("a ring of one record accepted a record");

    $display("phase 7: SLVERR stops capture until the next commit");
    commit(2, 16384, 256, 16);
    memory(100, 100, 30);
    valid_pct = 70;
    ready_pct = 100;
    err_burst = bursts + 20;
    err_resp  = 2'b10;
    run_reader(80, 5);
    settle("slave error", 1'b0);
    if (err_events != 1 || !cap_stopped()) fail("write error did not stop capture");
    if (written_events != 20)
      fail($sformatf("%0d records written before the error, expected 20", written_events));
    err_burst = -1;
    commit(2, 16384, 256, 16);
    if (cap_stopped()) fail("CAP_STOPPED still set after the commit");
    memory(100, 100, 4);
    run_reader(40, 5);
    settle("after commit", 1'b1);

    $display("phase 8: DECERR on the first record");
    commit(2, 20480, 64, 16);
    err_burst = bursts;
    err_resp  = 2'b11;
    run_reader(30, 5);
    settle("decode error", 1'b0);
    if (err_events != 1 || written_events != 0 || cap_ptr_lines() != 0)
      fail("DECERR record published");
    err_burst = -1;

    $display("phase 9: SRC_START is refused");
    @(posedge clk);
    reg_spad_ctl[PKD_SPAD_SRC_START_LSB] <= 1'b1;
    reg_spad_ctl_wr <= 4'b1000;
    @(posedge clk);
    reg_spad_ctl_wr <= 4'b0000;
    clocks(3);
    if (src_refused != 1 || spad_stat[PKD_SPAD_SRC_RESULT_LSB+:2] != PKD_SPAD_SRC_REFUSED)
      fail("SRC_START not refused");

    $display("phase 10: reset under capture traffic");
    commit(2, 1024, 512, 16);
    memory(50, 50, 40);
    fork
      send_windows(40);
    join_none
    clocks(150);
    rst_n <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (m_axi_awvalid || m_axi_wvalid || m_axi_bready || spad_stat !== '0)
        fail("capture active in reset");
    end
    disable fork;
    rst_n <= 1'b1;
    clocks(10);
    memory(100, 100, 4);
    offered = 0;
    commit(2, 1024, 512, 16);
    run_reader(20, 5);
    settle("after reset", 1'b1);

    $display("phase 11: a commit while records are buffered and in flight");
    commit(2, 40960, 512, 16);
    memory(20, 20, 200);
    send_windows(30);
    while (beat_q.size() != 0 || pp_eq_valid) @(posedge clk);
    if (!cap_busy()) fail("capture idle before the commit, the phase tests nothing");
    commit(2, 40960, 512, 16);
    while (cap_busy()) @(posedge clk);
    clocks(4);
    if (written_events != 0 || drop_events != 0 || err_events != 0 || cap_ptr_lines() != 0)
      fail("records from before the commit were published or counted");
    memory(100, 100, 4);
    run_reader(30, 5);
    settle("after a busy commit", 1'b1);
  endtask

  initial begin
    for (int desc = 0; desc < PKD_DESC_N; desc++) begin
      fsc_desc_tab[PKD_DESC_W*desc+PKD_DESC_FRAME_LSB+:16] = 16'($urandom);
    end
    $display("capture writer test, LANES=%0d", LANES);
    clocks(5);
    rst_n <= 1'b1;
    clocks(5);

    if (data_first) data_first_phases();
    else capture_phases();

    $display("%0d records checked, %0d bursts", records_checked, bursts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
