// Loader model test

module tb_spad_model;

  parameter integer LANES = 4;

  localparam integer ROWS = 32;
  localparam integer MEM_BEATS = 32768;
  localparam integer MAX_BURSTS = 128;
  localparam integer MAX_CLK = 400000;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"
  `include "pkd_seq_regs.vh"
  `include "pkd_spad_regs.vh"

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // Scratchpad nets
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg;
  logic [32*PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl;
  logic [PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl_wr;
  logic [32*PKD_SPAD_STAT_WORDS-1:0] spad_stat;
  logic [6:0] reg_seq_k1;
  logic [5:0] reg_seq_step;
  logic reg_seq_primary;
  logic mxe_wt_rd_en;
  logic mxe_wt_rd_bank;
  logic [7:0] mxe_wt_rd_addr;
  logic [16*ROWS-1:0] spad_wt_rd_data;
  logic pp_par_rd_en;
  logic pp_par_rd_bank;
  logic [1:0] pp_par_rd_layer;
  logic [4:0] pp_par_rd_row;
  logic [31:0] spad_par_bias_i;
  logic [31:0] spad_par_bias_q;
  logic [15:0] spad_par_scale;
  logic [4:0] spad_par_shift;
  logic [1:0] spad_par_act;
  logic pp_tab_rd_en;
  logic pp_tab_rd_bank;
  logic [1023:0] spad_tab_rd_data;
  logic [1:0] spad_load_req_bank;
  logic [1:0] seq_bank_free;
  logic [1:0] spad_bank_valid;
  logic spad_load_busy;
  logic [5:0] spad_net_layers;
  logic [319:0] spad_net_desc;
  logic [2:0] spad_evt_load_done;
  logic [2:0] spad_evt_load_err;
  logic [2:0] spad_evt_load_refused;
  logic spad_irq_load_done;
  logic spad_irq_load_err;
  logic spad_irq_load_refused;

  pkd_spad #(
      .LANES(LANES),
      .ROWS (ROWS)
  ) dut (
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
      .m_axi_awready        (1'b1),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (1'b1),
      .m_axi_bid            (4'd0),
      .m_axi_bresp          (2'd0),
      .m_axi_bvalid         (1'b0),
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
      .reg_seq_k1           (reg_seq_k1),
      .reg_seq_step         (reg_seq_step),
      .reg_seq_primary      (reg_seq_primary),
      .reg_cmt_seq          (1'b0),
      .fsc_desc_tab         ('0),
      .pp_eq_valid          (1'b0),
      .dmap_eq_ready        (1'b0),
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
      .mxe_wt_rd_en         (mxe_wt_rd_en),
      .mxe_wt_rd_bank       (mxe_wt_rd_bank),
      .mxe_wt_rd_addr       (mxe_wt_rd_addr),
      .spad_wt_rd_data      (spad_wt_rd_data),
      .pp_par_rd_en         (pp_par_rd_en),
      .pp_par_rd_bank       (pp_par_rd_bank),
      .pp_par_rd_layer      (pp_par_rd_layer),
      .pp_par_rd_row        (pp_par_rd_row),
      .spad_par_bias_i      (spad_par_bias_i),
      .spad_par_bias_q      (spad_par_bias_q),
      .spad_par_scale       (spad_par_scale),
      .spad_par_shift       (spad_par_shift),
      .spad_par_act         (spad_par_act),
      .pp_tab_rd_en         (pp_tab_rd_en),
      .pp_tab_rd_bank       (pp_tab_rd_bank),
      .spad_tab_rd_data     (spad_tab_rd_data),
      .spad_load_req_bank   (spad_load_req_bank),
      .seq_bank_free        (seq_bank_free),
      .spad_bank_valid      (spad_bank_valid),
      .spad_load_busy       (spad_load_busy),
      .spad_net_layers      (spad_net_layers),
      .spad_net_desc        (spad_net_desc),
      .spad_evt_load_done   (spad_evt_load_done),
      .spad_evt_load_err    (spad_evt_load_err),
      .spad_evt_load_refused(spad_evt_load_refused),
      .spad_irq_load_done   (spad_irq_load_done),
      .spad_irq_load_err    (spad_irq_load_err),
      .spad_irq_load_refused(spad_irq_load_refused),
      .spad_evt_cap_written (),
      .spad_evt_cap_drop    (),
      .spad_evt_cap_err     (),
      .spad_irq_cap_drop    (),
      .spad_irq_cap_err     (),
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

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cyc);
    $fatal(1, "%s", reason);
  endtask

  // Memory model: in-order bursts, random address wait, latency and beat gaps
  logic [127:0] mem[MEM_BEATS];
  int err_beat = -1;
  logic [1:0] err_resp = 2'b10;
  int load_base = 0;
  int exp_addr[MAX_BURSTS];
  int exp_len[MAX_BURSTS];
  int exp_count = 0;
  int ar_seen = 0;
  int beats_sent = 0;
  int outstanding = 0;
  int queue_addr[$];
  int queue_len[$];
  longint queue_due[$];
  int ar_wait = 0;
  int gap = 0;
  int beat_left = 0;
  int beat_addr = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rlast <= 1'b0;
      m_axi_rresp <= 2'b00;
      m_axi_rid <= 4'd0;
      queue_addr.delete();
      queue_len.delete();
      queue_due.delete();
      beat_left = 0;
      outstanding = 0;
      ar_wait = 0;
      gap = 0;
    end else begin
      // Address channel
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arid != PKD_MAXI_ID_LOAD) fail("load burst with ID other than 0");
        if (m_axi_arsize != 3'd4) fail("arsize is not 4");
        if (m_axi_arburst != 2'b01) fail("burst is not INCR");
        if (m_axi_arcache != 4'b0011) fail("arcache is not 0011");
        if (m_axi_arprot != 3'b000) fail("arprot is not 000");
        if ((m_axi_araddr >> 12) != ((m_axi_araddr + 16 * m_axi_arlen) >> 12))
          fail($sformatf("burst at %h crosses 4 KB", m_axi_araddr));
        if (ar_seen >= exp_count)
          fail($sformatf("burst %0d beyond the %0d expected", ar_seen, exp_count));
        if (m_axi_araddr != exp_addr[ar_seen] || m_axi_arlen + 1 != exp_len[ar_seen])
          fail($sformatf(
               "burst %0d at %h of %0d beats, expected %h of %0d",
               ar_seen,
               m_axi_araddr,
               m_axi_arlen + 1,
               exp_addr[ar_seen],
               exp_len[ar_seen]
               ));
        ar_seen++;
        outstanding++;
        queue_addr.push_back(m_axi_araddr);
        queue_len.push_back(m_axi_arlen + 1);
        queue_due.push_back(cyc + $urandom_range(0, 30));
      end
      if (m_axi_arvalid && !m_axi_arready) begin
        if (ar_wait > 0) ar_wait--;
        m_axi_arready <= (ar_wait == 0);
      end else begin
        m_axi_arready <= 1'b0;
        ar_wait = $urandom_range(0, 6);
      end

      // Data channel
      if (m_axi_rvalid && m_axi_rready) begin
        beats_sent++;
        if (m_axi_rlast) outstanding--;
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        if (beat_left == 0 && queue_addr.size() > 0 && queue_due[0] <= cyc) begin
          beat_addr = queue_addr.pop_front();
          beat_left = queue_len.pop_front();
          void'(queue_due.pop_front());
        end
        if (gap > 0) gap--;
        else if (beat_left > 0) begin
          int index;
          index = (beat_addr - load_base) / 16;
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= mem[beat_addr/16];
          m_axi_rresp <= (index == err_beat) ? err_resp : 2'b00;
          m_axi_rlast <= (beat_left == 1);
          m_axi_rid <= 4'd0;
          beat_addr += 16;
          beat_left--;
          gap = ($urandom_range(0, 99) < 20) ? $urandom_range(1, 3) : 0;
        end
      end
    end
  end

  // Ownership: no burst for a bank before seq_bank_free was seen high after its request
  logic [1:0] free_seen;
  logic [1:0] req_q;
  int hold_bank = -1;
  int hold_left = 0;

  always @(posedge clk) begin
    req_q <= spad_load_req_bank;
    for (int b = 0; b < 2; b++) begin
      if (spad_load_req_bank[b] && !req_q[b]) free_seen[b] <= 1'b0;
      else if (spad_load_req_bank[b] && seq_bank_free[b]) free_seen[b] <= 1'b1;
    end
    if (rst_n && m_axi_arvalid) begin
      int b;
      b = (spad_load_req_bank[1]) ? 1 : 0;
      if (!spad_load_req_bank[b]) fail("burst with no load requested");
      if (!free_seen[b]) fail($sformatf("burst for bank %0d before seq_bank_free", b));
      if (spad_bank_valid[b]) fail("bank still valid while its load reads");
    end
    if (rst_n && spad_load_req_bank == 2'b11) fail("two banks requested at once");
  end

  always_comb begin
    seq_bank_free = 2'b11;
    if (hold_bank >= 0 && hold_left > 0) seq_bank_free[hold_bank] = 1'b0;
  end

  always @(posedge clk) if (hold_left > 0) hold_left <= hold_left - 1;

  // Read-back through the engine and post-processing ports
  task automatic read_weight(input int bank, input int address, output logic [511:0] data);
    @(negedge clk);
    fg_wt_en   = 1'b1;
    fg_wt_bank = bank[0];
    fg_wt_addr = address[7:0];
    @(negedge clk);
    fg_wt_en = 1'b0;
    @(negedge clk);
    data = spad_wt_rd_data;
  endtask

  function automatic logic [511:0] image_word(input int base, input int address);
    return {
      mem[base/16+259+4*address],
      mem[base/16+258+4*address],
      mem[base/16+257+4*address],
      mem[base/16+256+4*address]
    };
  endfunction

  task automatic read_back(input int bank, input int base);
    logic [511:0] word;
    logic [127:0] header;
    header = mem[base/16];
    for (int w = 0; w < 256; w++) begin
      read_weight(bank, w, word);
      if (word !== image_word(base, w))
        fail($sformatf("bank %0d weight word %0d differs from the image", bank, w));
    end
    for (int l = 0; l < 4; l++) begin
      logic [127:0] desc;
      desc = mem[base/16+1+l];
      if (spad_net_desc[160*bank+40*l+:40] !== desc[39:0])
        fail($sformatf(
             "bank %0d descriptor %0d is %h, image %h",
             bank,
             l,
             spad_net_desc[160*bank+40*l+:40],
             desc[39:0]
             ));
      for (int r = 0; r < 32; r++) begin
        logic [127:0] param;
        param = mem[base/16+16+32*l+r];
        @(negedge clk);
        pp_par_rd_en = 1'b1;
        pp_par_rd_bank = bank[0];
        pp_par_rd_layer = l[1:0];
        pp_par_rd_row = r[4:0];
        @(negedge clk);
        pp_par_rd_en = 1'b0;
        @(negedge clk);
        if (spad_par_bias_i !== param[31:0] || spad_par_bias_q !== param[63:32] ||
            spad_par_scale !== param[79:64])
          fail($sformatf("bank %0d layer %0d row %0d parameters differ", bank, l, r));
        if (spad_par_shift !== desc[28:24] || spad_par_act !== desc[17:16])
          fail($sformatf("bank %0d layer %0d shift or activation differs", bank, l));
      end
    end
    if (spad_net_layers[3*bank+:3] !== header[34:32]) fail("layer count differs");
    @(negedge clk);
    pp_tab_rd_en   = 1'b1;
    pp_tab_rd_bank = bank[0];
    @(negedge clk);
    pp_tab_rd_en = 1'b0;
    @(negedge clk);
    for (int b = 0; b < 8; b++)
      if (spad_tab_rd_data[128*b+:128] !== mem[base/16+8+b])
        fail($sformatf("bank %0d table beat %0d differs", bank, b));
  endtask

  // Background reads of the bank that is not loading
  int other_bank = -1;
  int other_base = 0;
  int other_reads = 0;
  logic bg_req = 1'b0;
  logic bg_bank;
  logic [7:0] bg_addr;
  logic bg_s1 = 1'b0;
  logic bg_s2 = 1'b0;
  logic [7:0] bg_addr_s1;
  logic [7:0] bg_addr_s2;
  logic fg_wt_en = 1'b0;
  logic fg_wt_bank = 1'b0;
  logic [7:0] fg_wt_addr = '0;

  always @(posedge clk) begin
    bg_req <= 1'b0;
    if (other_bank >= 0 && rst_n) begin
      bg_req  <= 1'b1;
      bg_bank <= other_bank[0];
      bg_addr <= 8'($urandom_range(0, 255));
    end
    bg_s1 <= bg_req && !fg_wt_en;
    bg_addr_s1 <= bg_addr;
    bg_s2 <= bg_s1;
    bg_addr_s2 <= bg_addr_s1;
    if (bg_s2) begin
      other_reads <= other_reads + 1;
      if (spad_wt_rd_data !== image_word(other_base, int'(bg_addr_s2)))
        fail($sformatf(
             "bank %0d word %0d changed during a load of the other bank", other_bank, bg_addr_s2));
    end
  end

  always_comb begin
    mxe_wt_rd_en   = fg_wt_en | bg_req;
    mxe_wt_rd_bank = fg_wt_en ? fg_wt_bank : bg_bank;
    mxe_wt_rd_addr = fg_wt_en ? fg_wt_addr : bg_addr;
  end

  // Request a load through the control words
  task automatic request(input int bank, input int base);
    @(negedge clk);
    reg_spad_ctl[31:0] = base & 32'hFFFF_FFC0;
    reg_spad_ctl_wr = 4'b0001;
    @(negedge clk);
    reg_spad_ctl[63:32] = 32'h100 | bank;
    reg_spad_ctl_wr = 4'b0010;
    @(negedge clk);
    reg_spad_ctl_wr = 4'b0000;
  endtask

  function automatic int result();
    return int'(spad_stat[PKD_SPAD_LOAD_RESULT_LSB+:PKD_SPAD_LOAD_RESULT_W]);
  endfunction

  // Count events and interrupts
  int done_events = 0;
  int err_events = 0;
  int refused_events = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (spad_evt_load_done > 1 || spad_evt_load_err > 1 || spad_evt_load_refused > 1)
        fail("event count above 1 in one clock");
      if ((spad_evt_load_done != 0) != spad_irq_load_done) fail("done event and interrupt differ");
      if ((spad_evt_load_err != 0) != spad_irq_load_err) fail("error event and interrupt differ");
      if ((spad_evt_load_refused != 0) != spad_irq_load_refused)
        fail("refusal event and interrupt differ");
      done_events <= done_events + int'(spad_evt_load_done);
      err_events <= err_events + int'(spad_evt_load_err);
      refused_events <= refused_events + int'(spad_evt_load_refused);
    end
  end

  initial begin
    int fd;
    int ops;
    int kind, base, bank, primary, k1, step, want, ebeat, eresp, hold, nbursts;
    logic [1:0] valid_model;
    int bank_base[2];
    $readmemh("mem.hex", mem);
    reg_spad_cfg = '0;
    reg_spad_ctl = '0;
    reg_spad_ctl_wr = '0;
    reg_seq_k1 = 7'd48;
    reg_seq_step = 6'd16;
    reg_seq_primary = 1'b0;
    pp_par_rd_en = 1'b0;
    pp_par_rd_bank = 1'b0;
    pp_par_rd_layer = '0;
    pp_par_rd_row = '0;
    pp_tab_rd_en = 1'b0;
    pp_tab_rd_bank = 1'b0;
    valid_model = 2'b00;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    fd = $fopen("ops.txt", "r");
    if (fd == 0) fail("no ops.txt");
    void'($fscanf(fd, "%d", ops));
    for (int op = 0; op < ops; op++) begin
      int done_before;
      int err_before;
      int refused_before;
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          kind,
          base,
          bank,
          primary,
          k1,
          step,
          want,
          ebeat,
          eresp,
          hold
      ));
      void'($fscanf(fd, "%d", nbursts));
      for (int n = 0; n < nbursts; n++) void'($fscanf(fd, "%d %d", exp_addr[n], exp_len[n]));
      $display("tb: request %0d, bank %0d at %h, PRIMARY %0d, K1 %0d, STEP %0d, want %0d", op,
               bank, base, primary, k1, step, want);
      @(negedge clk);
      exp_count = (want >= 5) ? 0 : nbursts;
      ar_seen = 0;
      load_base = base;
      err_beat = ebeat;
      err_resp = eresp[1:0];
      reg_seq_k1 = k1[6:0];
      reg_seq_step = step[5:0];
      reg_seq_primary = primary[0];
      other_bank = (valid_model[1-bank] && kind != 2) ? 1 - bank : -1;
      other_base = bank_base[1-bank];
      hold_bank = bank;
      hold_left = hold;
      done_before = done_events;
      err_before = err_events;
      refused_before = refused_events;
      repeat (3) @(negedge clk);
      request(bank, base);

      // Refused at once
      if (want >= 5) begin
        repeat (4) @(negedge clk);
        if (result() != want) fail($sformatf("LOAD_RESULT %0d, expected %0d", result(), want));
        if (refused_events != refused_before + 1) fail("refusal not counted");
        if (ar_seen != 0) fail("refused load issued a burst");
        if (spad_bank_valid !== valid_model) fail("bank valid bits changed on a refusal");
        other_bank = -1;
        continue;
      end
      repeat (2) @(negedge clk);
      if (!spad_load_busy || !spad_stat[PKD_SPAD_LOAD_BUSY_LSB])
        fail("LOAD_BUSY low after a request");
      if (spad_stat[PKD_SPAD_LOAD_TARGET_LSB] !== bank[0]) fail("LOAD_TARGET differs");
      if (result() != 0) fail("LOAD_RESULT not 0 after an accepted request");
      if (spad_load_req_bank !== (2'b01 << bank)) fail("spad_load_req_bank does not name the bank");

      // Request again while the load waits for its bank
      if (kind == 1) begin
        if (ar_seen != 0) fail("load started while seq_bank_free is low");
        if (spad_bank_valid[bank] !== valid_model[bank]) fail("bank valid changed while waiting");
        request(bank, base);
        repeat (4) @(negedge clk);
        if (result() != 6)
          fail($sformatf("LOAD_RESULT %0d after a request during a load", result()));
      end

      // Reset in the middle of the load
      if (kind == 2) begin
        int beats_start;
        beats_start = beats_sent;
        wait (beats_sent > beats_start + 600);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        if (m_axi_arvalid !== 1'b0) fail("AR channel active in reset");
        if (spad_bank_valid !== 2'b00 || spad_load_busy !== 1'b0 || spad_load_req_bank !== 2'b00)
          fail("loader state not cleared in reset");
        if (spad_stat !== '0) fail("status not cleared in reset");
        if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0) fail("write channel active in reset");
        rst_n = 1'b1;
        valid_model = 2'b00;
        repeat (5) @(negedge clk);
        if (result() != 0) fail("LOAD_RESULT not 0 after reset");
        $display("tb: reset in the middle of a load");
        other_bank = -1;
        continue;
      end

      // Wait for the end of the load
      for (int n = 0; n < 20000 && spad_load_busy; n++) @(negedge clk);
      if (spad_load_busy) fail("load did not end");
      repeat (3) @(negedge clk);
      if (outstanding != 0) fail("bursts still outstanding at the end of a load");
      if (want == 2) begin
        if (ar_seen > nbursts) fail("more bursts than the image has");
        if (err_events != err_before + 1) fail("read error not counted");
      end else if (ar_seen != nbursts) begin
        fail($sformatf("%0d bursts, expected %0d", ar_seen, nbursts));
      end
      if (kind == 1 && result() != want && result() != 6)
        fail($sformatf("LOAD_RESULT %0d, expected %0d or 6", result(), want));
      if (kind != 1 && result() != want)
        fail($sformatf("LOAD_RESULT %0d, expected %0d", result(), want));
      if (want == 1 && done_events != done_before + 1) fail("load not counted as done");
      if (want >= 3 && err_events != err_before + 1) fail("failed check not counted as an error");
      valid_model[bank] = (want == 1);
      if (spad_bank_valid !== valid_model)
        fail($sformatf("BANK_VALID %b, expected %b", spad_bank_valid, valid_model));
      if (spad_stat[1:0] !== valid_model) fail("BANK_VALID status differs");
      if (spad_load_req_bank !== 2'b00) fail("spad_load_req_bank still high after the load");
      if (other_bank >= 0 && other_reads == 0) fail("no background read of the other bank");
      other_bank = -1;
      repeat (3) @(negedge clk);
      if (want == 1) begin
        bank_base[bank] = base;
        read_back(bank, base);
        $display("tb: bank %0d read back, %0d bursts, %0d beats", bank, ar_seen, beats_sent);
      end
    end
    $fclose(fd);
    $display("tb: %0d done, %0d errors, %0d refusals counted", done_events, err_events,
             refused_events);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * MAX_CLK);
    fail("watchdog");
  end

endmodule
