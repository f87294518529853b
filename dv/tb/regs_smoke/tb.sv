// Register block smoke test

module tb_regs_smoke #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"
  `include "pkd_fe_regs.vh"
  `include "pkd_dec_regs.vh"
  `include "pkd_mf_regs.vh"
  `include "pkd_str_regs.vh"
  `include "pkd_fsc_regs.vh"
  `include "pkd_seq_regs.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_dmap_regs.vh"
  `include "../common/pkd_regs_src.svh"

  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;

  function automatic integer at_least_one(input integer words);
    return (words > 0) ? words : 1;
  endfunction

  localparam integer FE_CTL_N = at_least_one(PKD_FE_CTL_WORDS);
  localparam integer FE_STAT_N = at_least_one(PKD_FE_STAT_WORDS);
  localparam integer DEC_CTL_N = at_least_one(PKD_DEC_CTL_WORDS);
  localparam integer DEC_STAT_N = at_least_one(PKD_DEC_STAT_WORDS);
  localparam integer MF_CTL_N = at_least_one(PKD_MF_CTL_WORDS);
  localparam integer MF_STAT_N = at_least_one(PKD_MF_STAT_WORDS);
  localparam integer STR_CTL_N = at_least_one(PKD_STR_CTL_WORDS);
  localparam integer STR_STAT_N = at_least_one(PKD_STR_STAT_WORDS);
  localparam integer FSC_CTL_N = at_least_one(PKD_FSC_CTL_WORDS);
  localparam integer FSC_STAT_N = at_least_one(PKD_FSC_STAT_WORDS);
  localparam integer SEQ_CTL_N = at_least_one(PKD_SEQ_CTL_WORDS);
  localparam integer SEQ_STAT_N = at_least_one(PKD_SEQ_STAT_WORDS);
  localparam integer SPAD_CTL_N = at_least_one(PKD_SPAD_CTL_WORDS);
  localparam integer SPAD_STAT_N = at_least_one(PKD_SPAD_STAT_WORDS);
  localparam integer DMAP_CTL_N = at_least_one(PKD_DMAP_CTL_WORDS);
  localparam integer DMAP_STAT_N = at_least_one(PKD_DMAP_STAT_WORDS);

  // Block bases
  localparam logic [15:0] BASE_GLB = 16'h0000;
  localparam logic [15:0] BASE_DEC = 16'h0400;
  localparam logic [15:0] BASE_FSC = 16'h0A00;
  localparam logic [15:0] BASE_SEQ = 16'h0C00;
  localparam logic [15:0] BASE_SPAD = 16'h0E00;
  localparam logic [15:0] BASE_DMAP = 16'h1000;
  localparam logic [15:0] BASE_CNT = 16'h1200;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_CST = 16'h0010;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0014;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0018;
  localparam logic [15:0] A_STATUS = 16'h001C;


  // Word of a reset vector and a word with one field replaced
  function automatic logic [31:0] fsc_reset(input integer word);
    return PKD_FSC_CFG_RESET[32*word+:32];
  endfunction

  function automatic logic [31:0] fsc_mask(input integer word);
    return PKD_FSC_CFG_MASK[32*word+:32];
  endfunction

  function automatic logic [31:0] set_field(input logic [31:0] word, input integer lsb,
                                            input integer width, input logic [31:0] value);
    logic [31:0] mask;
    mask = ((32'h1 << width) - 1) << (lsb % 32);
    return (word & ~mask) | ((value << (lsb % 32)) & mask);
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // Bus
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  wire irq;

  // Unit side
  wire [32*PKD_FE_CFG_WORDS-1:0] reg_fe_cfg;
  wire [32*FE_CTL_N-1:0] reg_fe_ctl;
  wire [FE_CTL_N-1:0] reg_fe_ctl_wr;
  wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_cfg;
  wire [32*DEC_CTL_N-1:0] reg_dec_ctl;
  wire [DEC_CTL_N-1:0] reg_dec_ctl_wr;
  wire [32*PKD_MF_CFG_WORDS-1:0] reg_mf_cfg;
  wire [32*MF_CTL_N-1:0] reg_mf_ctl;
  wire [MF_CTL_N-1:0] reg_mf_ctl_wr;
  wire [32*PKD_STR_CFG_WORDS-1:0] reg_str_cfg;
  wire [32*STR_CTL_N-1:0] reg_str_ctl;
  wire [STR_CTL_N-1:0] reg_str_ctl_wr;
  wire [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_cfg;
  wire [32*FSC_CTL_N-1:0] reg_fsc_ctl;
  wire [FSC_CTL_N-1:0] reg_fsc_ctl_wr;
  wire [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_cfg;
  wire [32*SEQ_CTL_N-1:0] reg_seq_ctl;
  wire [SEQ_CTL_N-1:0] reg_seq_ctl_wr;
  wire [32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg;
  wire [32*SPAD_CTL_N-1:0] reg_spad_ctl;
  wire [SPAD_CTL_N-1:0] reg_spad_ctl_wr;
  wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p0;
  wire [32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p1;
  wire reg_frame_page;
  wire [32*DMAP_CTL_N-1:0] reg_dmap_ctl;
  wire [DMAP_CTL_N-1:0] reg_dmap_ctl_wr;
  wire reg_cmt_front;
  wire reg_cmt_frame;
  wire reg_cmt_seq;

  logic [32*FE_STAT_N-1:0] fe_stat = '0;
  logic [32*DEC_STAT_N-1:0] dec_stat = '0;
  logic [32*MF_STAT_N-1:0] mf_stat = '0;
  logic [32*STR_STAT_N-1:0] str_stat = '0;
  logic [32*FSC_STAT_N-1:0] fsc_stat = '0;
  logic [32*SEQ_STAT_N-1:0] seq_stat = '0;
  logic [32*SPAD_STAT_N-1:0] spad_stat = '0;
  logic [32*DMAP_STAT_N-1:0] dmap_stat = '0;
  logic mf_blk = 1'b0;
  logic fsc_frame_safe = 1'b0;
  logic seq_idle = 1'b0;
  logic fsc_frame_start = 1'b0;
  logic fsc_frame_page = 1'b0;
  logic dmap_frame_done = 1'b0;
  logic dmap_frame_page = 1'b0;
  logic fsc_frame_untaken = 1'b0;
  logic fsc_untaken_page = 1'b0;
  logic str_lock = 1'b0;
  logic fsc_lock = 1'b0;
  logic [1:0] spad_bank_valid = 2'b00;
  logic spad_load_busy = 1'b0;

  pkd_regs #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (3'b000),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (3'b000),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .irq                  (irq),
      .reg_fe_cfg           (reg_fe_cfg),
      .reg_fe_ctl           (reg_fe_ctl),
      .reg_fe_ctl_wr        (reg_fe_ctl_wr),
      .fe_stat              (fe_stat),
      .reg_dec_cfg          (reg_dec_cfg),
      .reg_dec_ctl          (reg_dec_ctl),
      .reg_dec_ctl_wr       (reg_dec_ctl_wr),
      .dec_stat             (dec_stat),
      .reg_mf_cfg           (reg_mf_cfg),
      .reg_mf_ctl           (reg_mf_ctl),
      .reg_mf_ctl_wr        (reg_mf_ctl_wr),
      .mf_stat              (mf_stat),
      .reg_str_cfg          (reg_str_cfg),
      .reg_str_ctl          (reg_str_ctl),
      .reg_str_ctl_wr       (reg_str_ctl_wr),
      .str_stat             (str_stat),
      .reg_fsc_cfg          (reg_fsc_cfg),
      .reg_fsc_ctl          (reg_fsc_ctl),
      .reg_fsc_ctl_wr       (reg_fsc_ctl_wr),
      .fsc_stat             (fsc_stat),
      .reg_seq_cfg          (reg_seq_cfg),
      .reg_seq_ctl          (reg_seq_ctl),
      .reg_seq_ctl_wr       (reg_seq_ctl_wr),
      .seq_stat             (seq_stat),
      .reg_spad_cfg         (reg_spad_cfg),
      .reg_spad_ctl         (reg_spad_ctl),
      .reg_spad_ctl_wr      (reg_spad_ctl_wr),
      .spad_stat            (spad_stat),
      .reg_dmap_cfg_p0      (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1      (reg_dmap_cfg_p1),
      .reg_frame_page       (reg_frame_page),
      .reg_dmap_ctl         (reg_dmap_ctl),
      .reg_dmap_ctl_wr      (reg_dmap_ctl_wr),
      .dmap_stat            (dmap_stat),
      .reg_cmt_front        (reg_cmt_front),
      .reg_cmt_frame        (reg_cmt_frame),
      .reg_cmt_seq          (reg_cmt_seq),
      .mf_blk               (mf_blk),
      .fsc_frame_safe       (fsc_frame_safe),
      .seq_idle             (seq_idle),
      .fsc_frame_start      (fsc_frame_start),
      .fsc_frame_page       (fsc_frame_page),
      .dmap_frame_done      (dmap_frame_done),
      .dmap_frame_page      (dmap_frame_page),
      .fsc_frame_untaken    (fsc_frame_untaken),
      .fsc_untaken_page     (fsc_untaken_page),
      `include "../common/pkd_regs_evt_conn.svh"
      .str_lock             (str_lock),
      .fsc_lock             (fsc_lock),
      .spad_bank_valid      (spad_bank_valid),
      .spad_load_busy       (spad_load_busy)
  );

  // Watchdog
  initial begin
    #2000000;
    $display("TEST FAILED: watchdog at cycle %0d", cyc);
    $fatal(1);
  end

  integer errors = 0;
  task automatic fail(input string what);
    $display("TEST FAILED: %s (cycle %0d)", what, cyc);
    $fatal(1);
  endtask

  // Single write, returns the response and the issue clock
  integer last_issue;
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    bit aw_done, w_done;
    aw_done = 0;
    w_done  = 0;
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;
      last_issue = cyc;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
    end
    forever begin
      @(posedge clk);
      if (s_axil_bvalid) break;
    end
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    forever begin
      @(posedge clk);
      if (s_axil_arready) break;
    end
    last_issue = cyc;
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    forever begin
      @(posedge clk);
      if (s_axil_rvalid) break;
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [1:0] exp_resp = 2'b00);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    if (resp !== exp_resp)
      fail($sformatf("write %04h resp %0d, expected %0d", addr, resp, exp_resp));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] exp_data,
                          input logic [1:0] exp_resp = 2'b00);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== exp_resp)
      fail($sformatf("read %04h resp %0d, expected %0d", addr, resp, exp_resp));
    if (data !== exp_data)
      fail($sformatf("read %04h data %08h, expected %08h", addr, data, exp_data));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== 2'b00) fail($sformatf("read %04h resp %0d", addr, resp));
  endtask

  task automatic wait_commit_idle(input integer group);
    logic [31:0] data;
    integer tries;
    tries = 0;
    do begin
      rd(A_COMMIT, data);
      tries++;
      if (tries > 50) fail("commit bit did not clear");
    end while (data[group]);
  endtask

  task automatic pulse(ref logic sig);
    @(negedge clk);
    sig = 1'b1;
    @(negedge clk);
    sig = 1'b0;
  endtask

  // Count unit-side pulses
  integer seq_ctl_pulses = 0;
  integer seq_ctl_pulse_cyc = 0;
  integer cmt_front_pulses = 0;
  integer cmt_frame_pulses = 0;
  integer cmt_seq_pulses = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
    end else if (reg_seq_ctl_wr[0]) begin
      seq_ctl_pulses <= seq_ctl_pulses + 1;
      seq_ctl_pulse_cyc <= cyc;
    end
    if (rst_n && reg_cmt_front) cmt_front_pulses <= cmt_front_pulses + 1;
    if (rst_n && reg_cmt_frame) cmt_frame_pulses <= cmt_frame_pulses + 1;
    if (rst_n && reg_cmt_seq) cmt_seq_pulses <= cmt_seq_pulses + 1;
  end

  // Back-to-back bursts on both channels
  localparam integer BURST = 12;
  task automatic burst_write_read();
    integer sent, accepted_aw, accepted_w, responses, first, last;
    logic [31:0] data;
    sent = 0;
    responses = 0;
    @(negedge clk);
    s_axil_bready = 1'b1;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_awaddr = BASE_DMAP;
    s_axil_wdata = 32'hC0DE_0000;
    s_axil_wstrb = 4'hF;
    first = -1;
    while (sent < BURST) begin
      @(posedge clk);
      if (s_axil_bvalid) begin
        if (s_axil_bresp !== 2'b00) fail("burst write response");
        responses++;
      end
      if (s_axil_awready && s_axil_wready) begin
        if (first < 0) first = cyc;
        last = cyc;
        sent++;
      end else begin
        fail("burst write stalled");
      end
      @(negedge clk);
      if (sent == BURST) begin
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
      end else begin
        s_axil_awaddr = BASE_DMAP + 16'(4 * sent);
        s_axil_wdata  = 32'hC0DE_0000 + sent;
      end
    end
    while (responses < BURST) begin
      @(posedge clk);
      if (s_axil_bvalid) responses++;
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
    if (last - first != BURST - 1) fail("burst writes not one per clock");
    $display("  %0d writes issued in %0d clocks", BURST, last - first + 1);

    // Reads, one per clock
    sent = 0;
    responses = 0;
    s_axil_rready = 1'b1;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = BASE_DMAP;
    first = -1;
    while (responses < BURST) begin
      @(posedge clk);
      if (s_axil_rvalid) begin
        if (s_axil_rresp !== 2'b00 ||
            s_axil_rdata !== ((32'hC0DE_0000 + responses) & PKD_DMAP_CFG_MASK[32*responses+:32]))
          fail($sformatf("burst read %0d returned %08h", responses, s_axil_rdata));
        responses++;
      end
      if (s_axil_arvalid) begin
        if (!s_axil_arready) fail("burst read stalled");
        if (first < 0) first = cyc;
        last = cyc;
        sent++;
      end
      @(negedge clk);
      if (sent == BURST) s_axil_arvalid = 1'b0;
      else s_axil_araddr = BASE_DMAP + 16'(4 * sent);
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
    if (last - first != BURST - 1) fail("burst reads not one per clock");
    $display("  %0d reads issued in %0d clocks", BURST, last - first + 1);
  endtask

  // Write and read of one address issued in one clock
  task automatic same_clock_read_write(input logic [15:0] addr, input logic [31:0] old_value,
                                       input logic [31:0] new_value);
    integer got;
    logic [31:0] data;
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = new_value;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    @(posedge clk);
    if (!(s_axil_awready && s_axil_wready && s_axil_arready))
      fail("same-clock transfer not accepted");
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    got = 0;
    while (got != 3) begin
      @(posedge clk);
      if (s_axil_bvalid) got |= 1;
      if (s_axil_rvalid) begin
        data = s_axil_rdata;
        got |= 2;
      end
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    if (data !== old_value)
      fail($sformatf("same-clock read gave %08h, expected old %08h", data, old_value));
    rd_check(addr, new_value);
  endtask


  // Writes then reads with random gaps, skew and response backpressure
  localparam integer RANDOM_N = 200;
  localparam integer DMAP_WORDS = PKD_DMAP_CFG_WORDS;
  task automatic random_traffic();
    logic [31:0] model[0:DMAP_WORDS-1];
    logic [31:0] wdata[0:RANDOM_N-1];
    logic [15:0] waddr[0:RANDOM_N-1];
    integer responses;
    for (int i = 0; i < DMAP_WORDS; i++) begin
      rd(BASE_DMAP + 16'(4 * i), model[i]);
    end
    for (int i = 0; i < RANDOM_N; i++) begin
      waddr[i] = BASE_DMAP + 16'(4 * ($urandom % DMAP_WORDS));
      wdata[i] = $urandom;
    end
    responses = 0;
    fork
      begin
        for (int i = 0; i < RANDOM_N; i++) begin
          @(negedge clk);
          repeat ($urandom % 3) @(negedge clk);
          s_axil_awaddr  = waddr[i];
          s_axil_awvalid = 1'b1;
          do @(posedge clk); while (!s_axil_awready);
          @(negedge clk);
          s_axil_awvalid = 1'b0;
        end
      end
      begin
        for (int i = 0; i < RANDOM_N; i++) begin
          @(negedge clk);
          repeat ($urandom % 3) @(negedge clk);
          s_axil_wdata  = wdata[i];
          s_axil_wstrb  = 4'hF;
          s_axil_wvalid = 1'b1;
          do @(posedge clk); while (!s_axil_wready);
          @(negedge clk);
          s_axil_wvalid = 1'b0;
        end
      end
      begin
        while (responses < RANDOM_N) begin
          @(negedge clk);
          s_axil_bready = ($urandom % 4) != 0;
          @(posedge clk);
          if (s_axil_bvalid && s_axil_bready) begin
            if (s_axil_bresp !== 2'b00) fail("random write response");
            responses++;
          end
        end
        @(negedge clk);
        s_axil_bready = 1'b0;
      end
    join
    for (int i = 0; i < RANDOM_N; i++) begin
      model[(waddr[i]-BASE_DMAP)/4] = wdata[i] & PKD_DMAP_CFG_MASK[32*((waddr[i]-BASE_DMAP)/4)+:32];
    end
    $display("  %0d writes with random gaps done", RANDOM_N);

    responses = 0;
    fork
      begin
        for (int i = 0; i < RANDOM_N; i++) begin
          @(negedge clk);
          repeat ($urandom % 2) @(negedge clk);
          s_axil_araddr  = BASE_DMAP + 16'(4 * (i % DMAP_WORDS));
          s_axil_arvalid = 1'b1;
          do @(posedge clk); while (!s_axil_arready);
          @(negedge clk);
          s_axil_arvalid = 1'b0;
        end
      end
      begin
        while (responses < RANDOM_N) begin
          @(negedge clk);
          s_axil_rready = ($urandom % 3) != 0;
          @(posedge clk);
          if (s_axil_rvalid && s_axil_rready) begin
            if (s_axil_rresp !== 2'b00 || s_axil_rdata !== model[responses%DMAP_WORDS])
              fail($sformatf(
                   "random read %0d returned %08h, expected %08h",
                   responses,
                   s_axil_rdata,
                   model[responses%DMAP_WORDS]
                   ));
            responses++;
          end
        end
        @(negedge clk);
        s_axil_rready = 1'b0;
      end
    join
    $display("  %0d reads with random backpressure done", RANDOM_N);
  endtask

  logic [31:0] value;
  logic [1:0] resp;
  integer issue_cyc;

  initial begin
    $display("regs_smoke: LANES=%0d", LANES);
    repeat (5) @(posedge clk);
    @(negedge clk);
    if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid || irq)
      fail("outputs active in reset");
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    $display("phase: identity");
    rd_check(BASE_GLB + 16'h0000, 32'h504B_4430);
    rd_check(BASE_GLB + 16'h0004, PKD_REG_VERSION_VALUE);
    rd_check(BASE_GLB + 16'h0008, {8'd0, 8'(COLS), 8'(ROWS), 8'(LANES)});

    $display("phase: reset values, masks and strobes");
    rd_check(BASE_FSC + 16'h0010, fsc_reset(4));
    rd_check(BASE_FSC + 16'h0014, fsc_reset(5));
    wr(BASE_FSC + 16'h0024, 32'hFFFF_FFFF);
    rd_check(BASE_FSC + 16'h0024, fsc_mask(9));
    axi_write(BASE_FSC + 16'h001C, 32'hAAAA_AAAA, 4'b0001, resp);
    if (resp !== 2'b00) fail("strobe write response");
    rd_check(BASE_FSC + 16'h001C, ((fsc_reset(7) & 32'hFFFF_FF00) | 32'hAA) & fsc_mask(7));
    axi_write(BASE_FSC + 16'h001C, 32'h5555_5555, 4'b0000, resp);
    rd_check(BASE_FSC + 16'h001C, ((fsc_reset(7) & 32'hFFFF_FF00) | 32'hAA) & fsc_mask(7));
    if (reg_fsc_cfg[32*7+:32] !== fsc_reset(7)) fail("active copy changed without commit");

    $display("phase: undefined words and unmapped blocks");
    rd_check(BASE_FSC + 16'(4 * PKD_FSC_CFG_WORDS), 32'h0);
    wr(BASE_FSC + 16'(4 * PKD_FSC_CFG_WORDS), 32'h1234_5678);
    rd_check(BASE_FSC + 16'(4 * PKD_FSC_CFG_WORDS), 32'h0);
    rd_check(BASE_GLB + 16'h0020, 32'h0);
    rd_check(16'h1400, 32'h0, PKD_RESP_DECERR);
    rd_check(16'hFFFC, 32'h0, PKD_RESP_DECERR);
    wr(16'h8000, 32'hFFFF_FFFF, PKD_RESP_DECERR);
    rd_check(BASE_CNT + 16'h0050, 32'h0);

    $display("phase: status and control sections");
    fsc_stat[31:0] = 32'hDEAD_BEEF;
    str_lock = 1'b1;
    spad_bank_valid = 2'b10;
    rd_check(BASE_FSC + 16'h0180, 32'hDEAD_BEEF);
    wr(BASE_FSC + 16'h0180, 32'h0);
    rd_check(BASE_FSC + 16'h0180, 32'hDEAD_BEEF);
    rd_check(A_STATUS, 32'h0000_0011);
    rd_check(BASE_SEQ + 16'h0100, PKD_SEQ_CTL_RESET[31:0]);
    wr(BASE_SEQ + 16'h0100, 32'hFFFF_FFFF);
    issue_cyc = last_issue;
    @(negedge clk);
    if (seq_ctl_pulses != 1) fail($sformatf("control strobe count %0d", seq_ctl_pulses));
    if (seq_ctl_pulse_cyc != issue_cyc + 3)
      fail($sformatf("control strobe at +%0d", seq_ctl_pulse_cyc - issue_cyc));
    if (reg_seq_ctl[31:0] !== PKD_SEQ_CTL_MASK[31:0]) fail("control value");
    rd_check(BASE_SEQ + 16'h0100, PKD_SEQ_CTL_MASK[31:0]);

    $display("phase: same-clock read and write");
    same_clock_read_write(BASE_SPAD + 16'h0010, PKD_SPAD_CFG_RESET[32*4+:32],
                          32'h0000_BEEF & PKD_SPAD_CFG_MASK[32*4+:32]);

    $display("phase: back-to-back transfers");
    burst_write_read();

    $display("phase: counters");
    @(negedge clk);
    src_evt[PKD_EVT_W*SRC_DMAP_ERASED+:PKD_EVT_W] = 3'd3;
    repeat (4) @(negedge clk);
    src_evt[PKD_EVT_W*SRC_DMAP_ERASED+:PKD_EVT_W] = 3'd0;
    rd_check(BASE_CNT + 16'(4 * PKD_CNT_ERASED_SYM), 32'd12);
    wr(BASE_CNT + 16'(4 * PKD_CNT_ERASED_SYM), 32'h0);
    rd_check(BASE_CNT + 16'(4 * PKD_CNT_ERASED_SYM), 32'd0);
    // Clear in a clock that counts, the count keeps that clock's event
    @(negedge clk);
    src_evt[PKD_EVT_W*SRC_DMAP_FRAMES+:PKD_EVT_W] = 3'd1;
    repeat (3) @(negedge clk);
    wr(BASE_CNT + 16'(4 * PKD_CNT_FRAME_OUT), 32'h0);
    issue_cyc = last_issue;
    axi_read(BASE_CNT + 16'(4 * PKD_CNT_FRAME_OUT), value, resp);
    if (value !== 32'(last_issue - issue_cyc))
      fail($sformatf("counter after clear %0d, expected %0d", value, last_issue - issue_cyc));
    @(negedge clk);
    src_evt = '0;

    $display("phase: refused FRAME commit and interrupt");
    wr(A_IRQ_ENABLE, 32'h0000_07FF);
    wr(BASE_FSC + 16'h0010, set_field(fsc_reset(4), PKD_FSC_UW_LEN_LSB, PKD_FSC_UW_LEN_W, 20));
    wr(A_COMMIT, 32'h2);
    issue_cyc = last_issue;
    rd(A_COMMIT, value);
    if (value !== 32'h2) fail("FRAME bit not set during check");
    wait_commit_idle(PKD_GRP_FRAME);
    rd(A_CST, value);
    if (value[PKD_GLB_CST_ERR_FRAME_LSB+:4] !== PKD_ERR_FRAME_UW_LEN)
      fail($sformatf("FRAME error code %08h", value));
    rd_check(A_IRQ_STATUS, 32'h1);
    @(negedge clk);
    if (!irq) fail("irq not raised");
    wr(A_IRQ_STATUS, 32'h1);
    repeat (2) @(negedge clk);
    if (irq) fail("irq not cleared");
    wr(A_CST, 32'h0000_F000);
    rd_check(A_CST, 32'h0);

    $display("phase: FRONT commit at the block boundary");
    wr(BASE_DEC + 16'h0000, 32'h3);
    wr(A_COMMIT, 32'h1);
    rd_check(A_COMMIT, 32'h1);
    repeat (8) @(negedge clk);
    rd_check(A_COMMIT, 32'h1);
    wr(BASE_DEC + 16'h0000, 32'h2, PKD_RESP_SLVERR);
    rd_check(BASE_DEC + 16'h0000, 32'h3);
    if (reg_dec_cfg[2:0] !== PKD_DEC_CFG_RESET[2:0]) fail("FRONT applied before its safe point");
    pulse(mf_blk);
    if (reg_dec_cfg[2:0] !== 3'd3) fail("FRONT not applied");
    if (!reg_cmt_front) fail("FRONT pulse not in the first clock of the new values");
    @(negedge clk);
    if (cmt_front_pulses != 1) fail("FRONT commit pulse");
    rd_check(A_COMMIT, 32'h0);
    wr(BASE_DEC + 16'h0000, 32'h5);
    wr(A_COMMIT, 32'h1);
    wait_commit_idle(PKD_GRP_FRONT);
    rd(A_CST, value);
    if (value[PKD_GLB_CST_ERR_FRONT_LSB+:4] !== PKD_ERR_FRONT_DEC_STAGES) fail("FRONT error code");
    wr(A_CST, 32'h0000_0F00);
    wr(BASE_DEC + 16'h0000, 32'h3);

    $display("phase: SEQ rules and commit while idle");
    wr(BASE_SEQ + 16'h0004, set_field(PKD_SEQ_CFG_RESET[63:32], PKD_SEQ_STEP_LSB, PKD_SEQ_STEP_W, 6
       ));
    wr(A_COMMIT, 32'h4);
    wait_commit_idle(PKD_GRP_SEQ);
    rd(A_CST, value);
    if (value[PKD_GLB_CST_ERR_SEQ_LSB+:4] !== PKD_ERR_SEQ_FRAME_STEP)
      fail($sformatf("SEQ step code %08h", value));
    wr(BASE_SEQ + 16'h0004, set_field(PKD_SEQ_CFG_RESET[63:32], PKD_SEQ_STEP_LSB, PKD_SEQ_STEP_W, 7
       ));
    wr(A_COMMIT, 32'h4);
    wait_commit_idle(PKD_GRP_SEQ);
    rd(A_CST, value);
    if (value[PKD_GLB_CST_ERR_SEQ_LSB+:4] !== PKD_ERR_SEQ_STEP) fail("SEQ odd step code");
    wr(A_CST, 32'h000F_0000);
    wr(BASE_SEQ + 16'h0004, set_field(PKD_SEQ_CFG_RESET[63:32], PKD_SEQ_STEP_LSB, PKD_SEQ_STEP_W, 32
       ));
    wr(A_COMMIT, 32'h4);
    repeat (10) @(negedge clk);
    if (reg_seq_cfg[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W] !== PKD_SEQ_CFG_RESET[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W])
      fail("SEQ applied while busy");
    seq_idle = 1'b1;
    wait_commit_idle(PKD_GRP_SEQ);
    seq_idle = 1'b0;
    if (reg_seq_cfg[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W] !== 6'd32) fail("SEQ not applied");
    if (cmt_seq_pulses != 1) fail("SEQ commit pulse");
    rd_check(A_CST, 32'h0);
    wr(A_IRQ_STATUS, 32'h7FF);

    $display("phase: FRAME pages and busy");
    wr(BASE_FSC + 16'h0010, fsc_reset(4));
    wr(BASE_DMAP + 16'h0000, 32'h1111_1111);
    fsc_lock = 1'b1;
    pulse(fsc_frame_start);
    pulse(fsc_frame_start);
    wr(A_COMMIT, 32'h2);
    repeat (10) @(negedge clk);
    rd_check(A_CST, 32'h2);
    pulse(fsc_frame_safe);
    if (reg_frame_page !== 1'b1) fail("page did not flip");
    if (reg_dmap_cfg_p1[31:0] !== 32'h1111_1111) fail("page 1 not written");
    if (reg_dmap_cfg_p0[31:0] !== PKD_DMAP_CFG_RESET[31:0]) fail("page 0 changed");
    if (!reg_cmt_frame) fail("FRAME pulse not in the first clock of the new values");
    @(negedge clk);
    if (cmt_frame_pulses != 1) fail("FRAME commit pulse");
    wr(BASE_DMAP + 16'h0000, 32'h2222_2222);
    wr(A_COMMIT, 32'h2);
    repeat (10) @(negedge clk);
    rd_check(A_CST, 32'hA);
    pulse(fsc_frame_safe);
    rd_check(A_CST, 32'hA);
    dmap_frame_page = 1'b0;
    pulse(dmap_frame_done);
    rd_check(A_CST, 32'hA);
    pulse(dmap_frame_done);
    rd_check(A_CST, 32'h2);
    rd(A_IRQ_STATUS, value);
    if (!value[PKD_IRQ_BUSY_CLEAR]) fail("busy-clear interrupt");
    pulse(fsc_frame_safe);
    rd_check(A_CST, 32'h0);
    if (reg_frame_page !== 1'b0 || reg_dmap_cfg_p0[31:0] !== 32'h2222_2222)
      fail("second page commit");

    $display("phase: frame length against the window step across groups");
    value = set_field(fsc_reset(5), PKD_FSC_FRAME_LEN_LSB, PKD_FSC_FRAME_LEN_W, 2400);
    wr(BASE_FSC + 16'h0014, value);
    wr(A_COMMIT, 32'h2);
    repeat (10) @(negedge clk);
    pulse(fsc_frame_safe);
    wait_commit_idle(PKD_GRP_FRAME);
    wr(BASE_SEQ + 16'h0004, set_field(PKD_SEQ_CFG_RESET[63:32], PKD_SEQ_STEP_LSB, PKD_SEQ_STEP_W, 24
       ));
    seq_idle = 1'b1;
    wr(A_COMMIT, 32'h4);
    wait_commit_idle(PKD_GRP_SEQ);
    seq_idle = 1'b0;
    rd_check(A_CST, 32'h0);
    if (reg_seq_cfg[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W] !== 6'd24) fail("step 24 not applied");
    // Each new value fits the other group's active value, but not the other new value
    wr(BASE_FSC + 16'h0014, set_field(value, PKD_FSC_FRAME_LEN_LSB, PKD_FSC_FRAME_LEN_W, 2424));
    wr(BASE_SEQ + 16'h0004, set_field(PKD_SEQ_CFG_RESET[63:32], PKD_SEQ_STEP_LSB, PKD_SEQ_STEP_W, 20
       ));
    wr(A_COMMIT, 32'h6);
    wait_commit_idle(PKD_GRP_FRAME);
    wait_commit_idle(PKD_GRP_SEQ);
    rd(A_CST, value);
    if (value[PKD_GLB_CST_ERR_FRAME_LSB+:4] !== PKD_ERR_FRAME_LEN_STEP ||
        value[PKD_GLB_CST_ERR_SEQ_LSB+:4] !== PKD_ERR_SEQ_FRAME_STEP)
      fail($sformatf("joint requests not refused, status %08h", value));
    wr(A_CST, 32'h000F_F000);
    // A pending FRAME commit constrains a later SEQ request
    wr(A_COMMIT, 32'h2);
    repeat (10) @(negedge clk);
    rd_check(A_COMMIT, 32'h2);
    wr(A_COMMIT, 32'h4);
    wait_commit_idle(PKD_GRP_SEQ);
    rd(A_CST, value);
    if (value[PKD_GLB_CST_ERR_SEQ_LSB+:4] !== PKD_ERR_SEQ_FRAME_STEP)
      fail($sformatf("SEQ request against a pending FRAME shadow, status %08h", value));
    pulse(fsc_frame_safe);
    wait_commit_idle(PKD_GRP_FRAME);
    if (reg_fsc_cfg[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W] !== 16'd2424)
      fail("frame length 2424");
    wr(A_CST, 32'h000F_F000);
    wr(A_IRQ_STATUS, 32'h7FF);

    $display("phase: random handshakes");
    random_traffic();

    $display("phase: interrupt source against clear");
    wr(A_IRQ_STATUS, 32'h7FF);
    @(negedge clk);
    src_evt[PKD_EVT_W*SRC_SEQ_OVERFLOW+:PKD_EVT_W] = 3'd1;
    @(negedge clk);
    src_evt = '0;
    rd(A_IRQ_STATUS, value);
    if (value !== (32'h1 << PKD_IRQ_OVERFLOW)) fail("interrupt status after source");
    wr(A_IRQ_ENABLE, 32'h0);
    repeat (2) @(negedge clk);
    if (irq) fail("irq with no enable");

    $display("TEST PASSED");
    $finish;
  end

endmodule
