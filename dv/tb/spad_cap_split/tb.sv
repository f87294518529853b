// Input capture split-record test

module tb_spad_cap_split;

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"

  localparam int ROWS = 32;
  localparam int WATCHDOG = 4000000;
  localparam int VOID_FIRST = 3;
  localparam int VOID_LATE = 4;
  localparam int ZERO = 1;
  localparam int TAGGED = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  int trace;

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
  logic [PKD_SEQ_K1_W-1:0] reg_seq_k1 = 7'd48;
  logic [PKD_SEQ_STEP_W-1:0] reg_seq_step = 6'd16;
  logic reg_cmt_seq = 1'b0;
  logic [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab = '0;
  logic seq_cap_valid = 1'b0;
  logic [63:0] seq_cap_data = '0;
  logic seq_cap_last = 1'b0;
  logic seq_cap_void = 1'b0;
  logic seq_cap_zero = 1'b0;
  logic seq_cap_erased = 1'b0;
  logic seq_cap_bank = 1'b0;
  logic [3:0] seq_cap_desc = '0;
  logic seq_cap_fstart = 1'b0;
  logic spad_cap_in_on;
  logic [2:0] spad_evt_cap_written;
  logic [2:0] spad_evt_cap_drop;
  logic [2:0] spad_evt_cap_err;
  logic spad_irq_cap_drop;
  logic spad_irq_cap_err;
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
      .reg_seq_k1           (reg_seq_k1),
      .reg_seq_step         (reg_seq_step),
      .reg_seq_primary      (1'b0),
      .reg_cmt_seq          (reg_cmt_seq),
      .fsc_desc_tab         (fsc_desc_tab),
      .pp_eq_valid          (1'b0),
      .dmap_eq_ready        (1'b1),
      .pp_eq_cnt            ('0),
      .pp_eq_i              ('0),
      .pp_eq_q              ('0),
      .pp_eq_erase          ('0),
      .pp_eq_type           ('0),
      .pp_eq_desc           ('0),
      .pp_eq_bank           ('0),
      .pp_eq_fstart         ('0),
      .pp_eq_flast          ('0),
      .pp_eq_wlast          ('0),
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
      .seq_cap_valid        (seq_cap_valid),
      .seq_cap_data         (seq_cap_data),
      .seq_cap_last         (seq_cap_last),
      .seq_cap_void         (seq_cap_void),
      .seq_cap_zero         (seq_cap_zero),
      .seq_cap_erased       (seq_cap_erased),
      .seq_cap_bank         (seq_cap_bank),
      .seq_cap_desc         (seq_cap_desc),
      .seq_cap_fstart       (seq_cap_fstart),
      .spad_cap_in_on       (spad_cap_in_on),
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
      .spad_eq_ready        (),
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
      .spad_irq_src_err     ()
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

  // Ring settings in 64-byte lines
  int ring_base = 0;
  int ring_size = 0;
  int lines = 1;
  int sw_rd = 0;
  bit committing = 1'b0;

  function automatic int cap_ptr_lines();
    return int'(spad_stat[PKD_SPAD_CAP_PTR_LSB+6+:26]);
  endfunction

  function automatic int cap_seq();
    return int'(spad_stat[32*2+:32]);
  endfunction

  function automatic bit cap_busy();
    return spad_stat[PKD_SPAD_CAP_BUSY_LSB];
  endfunction

  function automatic int rd_lines();
    return int'(reg_spad_ctl[PKD_SPAD_CAP_RD_LSB+:PKD_SPAD_CAP_RD_W]);
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Write CAP_RD through its control word
  task automatic write_rd(int value);
    @(posedge clk);
    reg_spad_ctl[PKD_SPAD_CAP_RD_LSB+:PKD_SPAD_CAP_RD_W] <= value[25:0];
    reg_spad_ctl_wr <= 4'b0100;
    sw_rd = value;
    @(posedge clk);
    reg_spad_ctl_wr <= 4'b0000;
  endtask

  // Commit input capture with a new K1 and ring
  int offered = 0;
  int voids = 0;
  int read_count = 0;
  int written_events = 0;
  int drop_events = 0;
  int err_events = 0;

  task automatic commit(int k1, int base, int size);
    committing = 1'b1;
    @(posedge clk);
    reg_spad_cfg[PKD_SPAD_CAP_BASE_LSB+:PKD_SPAD_CAP_BASE_W] <= base[25:0];
    reg_spad_cfg[PKD_SPAD_CAP_SIZE_LSB+:PKD_SPAD_CAP_SIZE_W] <= size[25:0];
    reg_spad_cfg[PKD_SPAD_CAP_MODE_LSB+:PKD_SPAD_CAP_MODE_W] <= PKD_SPAD_CAP_INPUT;
    reg_seq_k1 <= k1[6:0];
    reg_cmt_seq <= 1'b1;
    @(posedge clk);
    reg_cmt_seq <= 1'b0;
    ring_base = base;
    ring_size = size;
    lines = (16 + 2 * k1 + 63) / 64;
    offered = 0;
    voids = 0;
    read_count = 0;
    written_events = 0;
    drop_events = 0;
    err_events = 0;
    write_rd(0);
    @(posedge clk);
    committing = 1'b0;
    if (cap_ptr_lines() != 0 || cap_seq() != 0) fail("commit left capture state");
    if (!spad_cap_in_on) fail("input capture not offered to the sequencer");
  endtask

  // Memory model of the write channels
  logic [127:0] mem[int];
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_lat_max = 4;
  int bursts = 0;

  typedef struct {
    int addr;
    int len;
    int beat;
  } burst_t;
  burst_t aw_q[$];
  longint b_due[$];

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
      b_due.delete();
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      // Take an address
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        if (m_axi_awid != 4'd1) fail("capture burst without ID 1");
        if (m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01) fail("capture burst not INCR of 16 bytes");
        if (m_axi_awaddr[5:0] != 6'd0) fail("capture burst not on a line");
        if ((m_axi_awaddr % 4096) + (m_axi_awlen + 1) * 16 > 4096)
          fail("capture burst crosses 4 KB");
        burst.addr = int'(m_axi_awaddr);
        burst.len  = int'(m_axi_awlen) + 1;
        burst.beat = 0;
        aw_q.push_back(burst);
        $fdisplay(trace, "a %0d %0d %0d", burst.addr, burst.len, rd_lines());
      end
      m_axi_awready <= $urandom_range(99) < aw_ready_pct;

      // Take data only once its address is in
      if (m_axi_wvalid && m_axi_wready) begin
        int beat_addr;
        int line;
        if (aw_q.size() == 0) fail("write data before its address");
        if (m_axi_wstrb != 16'hFFFF) fail("write beat with strobes cleared");
        beat_addr = aw_q[0].addr + 16 * aw_q[0].beat;
        line = beat_addr / 64 - ring_base;
        if (line < 0 || line >= ring_size)
          fail($sformatf("write at 0x%08h outside the ring", beat_addr));
        if (unread(line)) fail($sformatf("write into unread line %0d of the ring", line));
        mem[beat_addr/16] = m_axi_wdata;
        $fdisplay(trace, "w %032h", m_axi_wdata);
        aw_q[0].beat++;
        if (m_axi_wlast != (aw_q[0].beat == aw_q[0].len))
          fail($sformatf("wlast %s at beat %0d of a %0d-beat burst", m_axi_wlast ? "set" : "clear",
                         aw_q[0].beat, aw_q[0].len));
        if (m_axi_wlast) begin
          b_due.push_back(cycle + longint'($urandom_range(1, b_lat_max)));
          bursts++;
          void'(aw_q.pop_front());
        end
      end
      m_axi_wready <= (aw_q.size() != 0 || (m_axi_awvalid && m_axi_awready))
          && ($urandom_range(99) < w_ready_pct);

      // Answer OKAY in order
      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
      if ((!m_axi_bvalid || m_axi_bready) && b_due.size() != 0 && b_due[0] <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= 2'b00;
        void'(b_due.pop_front());
      end
    end
  end

  // Count events and watch CAP_PTR
  int last_ptr = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (spad_irq_cap_drop != (spad_evt_cap_drop != 3'd0))
        fail("CAP_DROP interrupt differs from its event");
      if (spad_irq_cap_err != (spad_evt_cap_err != 3'd0))
        fail("CAP_ERR interrupt differs from its event");
      written_events += int'(spad_evt_cap_written);
      drop_events += int'(spad_evt_cap_drop);
      err_events += int'(spad_evt_cap_err);
      if (m_axi_arvalid) fail("read channel active during capture");

      // A publish never brings CAP_PTR onto CAP_RD, which would make a full ring look empty
      if (!committing && cap_ptr_lines() != last_ptr && cap_ptr_lines() == rd_lines())
        fail($sformatf("CAP_PTR caught up with CAP_RD at line %0d", rd_lines()));
      last_ptr = cap_ptr_lines();
    end
  end

  // Software reader
  int read_delay_max = 0;
  bit reader_on = 1'b0;
  int records_read = 0;

  // Read the records between CAP_RD and CAP_PTR and log them
  task automatic read_ring();
    while (sw_rd != cap_ptr_lines()) begin
      int at = (sw_rd + lines > ring_size) ? 0 : sw_rd;
      string text = "";
      for (int beat = 0; beat < 4 * lines; beat++) begin
        int index = (ring_base + at) * 4 + beat;
        if (!mem.exists(index)) fail($sformatf("record at line %0d never written", at));
        text = {text, $sformatf("%032h", mem[index])};
      end
      $fdisplay(trace, "r %0d %s", at, text);
      read_count++;
      records_read++;
      write_rd((at + lines == ring_size) ? 0 : at + lines);
    end
  endtask

  task automatic reader();
    while (reader_on) begin
      repeat ($urandom_range(1, read_delay_max + 1)) @(posedge clk);
      read_ring();
    end
  endtask

  // Window-store words as the capture reader sends them
  int stim;

  task automatic send_window();
    int kind;
    int bank;
    int desc;
    int fstart;
    int words;
    if ($fscanf(stim, "%d %d %d %d %d", kind, bank, desc, fstart, words) != 5)
      fail("window line of the stimulus unreadable");
    for (int word = 0; word < words; word++) begin
      int gap;
      logic [63:0] data;
      if ($fscanf(stim, "%d %h", gap, data) != 2) fail("word line of the stimulus unreadable");
      if (gap != 0) begin
        seq_cap_valid <= 1'b0;
        clocks(gap);
      end
      seq_cap_valid  <= 1'b1;
      seq_cap_data   <= data;
      seq_cap_last   <= word == words - 1;
      seq_cap_void   <= kind == VOID_FIRST || (kind == VOID_LATE && word == words - 1);
      seq_cap_zero   <= kind == ZERO;
      seq_cap_erased <= kind == TAGGED;
      seq_cap_bank   <= 1'(bank);
      seq_cap_desc   <= 4'(desc);
      seq_cap_fstart <= 1'(fstart);
      @(posedge clk);
    end
    if (kind == VOID_FIRST || kind == VOID_LATE) voids++;
    offered++;
  endtask

  // Run one phase of the stimulus file
  task automatic run_phase(int index);
    int k1;
    int base;
    int size;
    int count;
    int aw_pct;
    int w_pct;
    int b_lat;
    int read_delay;
    int clean;
    int guard = 0;
    string pace;
    if ($fscanf(stim, "%d %d %d %d %d %d %d %d %d", k1, base, size, count, aw_pct, w_pct, b_lat,
                read_delay, clean) != 9)
      fail("phase line of the stimulus unreadable");
    pace = clean ? "paced input" : "full rate with a slow reader";
    $display("phase %0d: K1 %0d, ring of %0d lines at line %0d, %0d windows, %s", index, k1, size,
             base, count, pace);
    while (cap_busy()) @(posedge clk);
    commit(k1, base, size);
    $fdisplay(trace, "p %0d", index);
    aw_ready_pct = aw_pct;
    w_ready_pct = w_pct;
    b_lat_max = b_lat;
    read_delay_max = read_delay;

    // Send the windows with the reader running
    reader_on = 1'b1;
    fork
      reader();
    join_none
    for (int window = 0; window < count; window++) send_window();
    seq_cap_valid <= 1'b0;
    reader_on = 1'b0;
    clocks(read_delay + 4);

    // Drain capture and read what is left
    while (cap_busy()) begin
      @(posedge clk);
      guard++;
      if (guard > 200000) fail("capture never went idle");
    end
    clocks(4);
    read_ring();
    clocks(4);
    $fdisplay(trace, "e %0d %0d %0d %0d %0d %0d", offered, written_events, drop_events, err_events,
              cap_seq(), cap_ptr_lines());

    // Check the counts against the windows offered
    if (cap_seq() != offered) fail($sformatf("CAP_SEQ %0d, %0d windows offered", cap_seq(), offered));
    if (err_events != 0) fail("write error counted with every response OKAY");
    if (written_events != read_count)
      fail($sformatf("CAP_WRITTEN counted %0d, %0d records read", written_events, read_count));
    if (written_events + drop_events != offered)
      fail($sformatf("%0d written and %0d dropped of %0d offered", written_events, drop_events,
                     offered));
    if (drop_events < voids) fail($sformatf("%0d dropped, but %0d windows void", drop_events, voids));
    if (clean && drop_events != voids)
      fail($sformatf("%0d dropped with paced input, %0d windows void", drop_events, voids));
    if (!clean && drop_events == voids) fail("no record dropped at full rate with a slow reader");
    $display("  %0d offered, %0d written, %0d dropped (%0d void), %0d bursts so far", offered,
             written_events, drop_events, voids, bursts);
  endtask

  // Scenario
  initial begin
    int phases;
    logic [15:0] frame;
    trace = $fopen("trace.txt", "w");
    stim  = $fopen("windows.txt", "r");
    if (trace == 0 || stim == 0) fail("stimulus or trace file cannot be opened");
    for (int desc = 0; desc < PKD_DESC_N; desc++) begin
      if ($fscanf(stim, "%h", frame) != 1) fail("frame numbers of the stimulus unreadable");
      fsc_desc_tab[PKD_DESC_W*desc+PKD_DESC_FRAME_LSB+:16] = frame;
    end
    if ($fscanf(stim, "%d", phases) != 1) fail("phase count of the stimulus unreadable");
    $display("input capture split-record test, LANES=%0d, %0d phases", LANES, phases);
    clocks(5);
    rst_n <= 1'b1;
    clocks(5);
    for (int index = 0; index < phases; index++) run_phase(index);
    $fclose(trace);
    $display("%0d records read, %0d bursts", records_read, bursts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
