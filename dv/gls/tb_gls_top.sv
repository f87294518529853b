// Gate-level top-level test

`timescale 1ns / 1ps

module tb_gls_top;

  localparam integer LANES = 1;
  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"

  localparam integer TDATA_W = 8 * ((PKD_SLOT_W * LANES + 7) / 8);
  localparam integer TUSER_W = 2 * LANES + 1 + PKD_MODE_W;
  localparam integer FRAMES = 3;

  // Register addresses
  localparam logic [15:0] A_STATUS = 16'h001C;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_CST = 16'h0010;
  localparam logic [15:0] A_STR_STEP = 16'h0800;
  localparam logic [15:0] A_STR_WORD1 = 16'h0804;
  localparam logic [15:0] A_MF_COEF_ADDR = 16'h0700;
  localparam logic [15:0] A_MF_COEF_DATA = 16'h0704;
  localparam logic [15:0] A_FSC_LAYOUT = 16'h0A14;
  localparam logic [15:0] A_FSC_SPACING = 16'h0A18;
  localparam logic [15:0] A_FSC_CARRIER = 16'h0A24;
  localparam logic [15:0] A_SEQ_WORD0 = 16'h0C00;
  localparam logic [15:0] A_SEQ_WORD1 = 16'h0C04;
  localparam logic [15:0] A_SEQ_CTL = 16'h0D00;
  localparam logic [15:0] A_LOAD_ADDR = 16'h0F00;
  localparam logic [15:0] A_LOAD_START = 16'h0F04;
  localparam logic [15:0] A_SPAD_STATUS = 16'h0F80;
  localparam logic [15:0] A_FRAME_LOST = 16'h1200 + 16'(4 * PKD_CNT_FRAME_LOST);
  localparam int FRAME_LEN = 512;
  localparam int PILOT_LEN = 16;
  localparam int PILOT_SPACING = 128;
  localparam int QSHIFT = 7;
  localparam int KI_SHIFT = 21;
  localparam int LOAD_OK = 1;

  // Clock at 320 MHz
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = ~clk;

  // ADC bus
  wire adc_valid;
  wire [PKD_ADC_W*LANES-1:0] adc_i;
  wire [PKD_ADC_W*LANES-1:0] adc_q;

  // AXI4-Lite, driven by the tasks
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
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
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b0;

  // AXI4 manager
  wire [PKD_MAXI_ID_W-1:0] m_axi_awid;
  wire [PKD_MAXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [PKD_MAXI_DATA_W-1:0] m_axi_wdata;
  wire [PKD_MAXI_DATA_W/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_wready;
  wire [PKD_MAXI_ID_W-1:0] m_axi_bid;
  wire [1:0] m_axi_bresp;
  wire m_axi_bvalid;
  wire m_axi_bready;
  wire [PKD_MAXI_ID_W-1:0] m_axi_arid;
  wire [PKD_MAXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_arready;
  wire [PKD_MAXI_ID_W-1:0] m_axi_rid;
  wire [PKD_MAXI_DATA_W-1:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;
  wire m_axi_rvalid;
  wire m_axi_rready;

  // LLR stream and interrupt
  wire m_axis_llr_tvalid;
  wire m_axis_llr_tready;
  wire [TDATA_W-1:0] m_axis_llr_tdata;
  wire [TUSER_W-1:0] m_axis_llr_tuser;
  wire m_axis_llr_tlast;
  wire irq;

  // The netlist has its parameters applied, the RTL takes those of the netlist
  pkd_top
`ifdef PKD_GLS_RTL
  #(
      .LANES(1),
      .ROWS (8),
      .COLS (2)
  )
`endif
  u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_valid        (adc_valid),
      .adc_i            (adc_i),
      .adc_q            (adc_q),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .irq              (irq)
  );

  pkd_tb_adc #(
      .LANES(LANES)
  ) u_adc (
      .clk      (clk),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q)
  );

  pkd_tb_axi_mem #(
      .ADDR_W(PKD_MAXI_ADDR_W),
      .DATA_W(PKD_MAXI_DATA_W),
      .ID_W  (PKD_MAXI_ID_W)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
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
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  pkd_tb_fec_sink #(
      .LANES (LANES),
      .DATA_W(TDATA_W),
      .USER_W(TUSER_W)
  ) u_fec (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast)
  );

  pkd_tb_watchdog u_watchdog (.clk(clk));

  `include "pkd_axil_tasks.svh"

  // Generated settings
  logic [31:0] image_base;
  logic [31:0] str_step;
  logic [31:0] str_recip;
  logic [31:0] k1;
  logic [31:0] lead;
  logic [31:0] step;
  logic [31:0] coef[256];
  logic [31:0] value;
  int clocks;

  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Read the generator's settings
  task automatic read_settings();
    int file;
    file = $fopen("config.txt", "r");
    if (file == 0 || $fscanf(file, "%h %h %h\n", image_base, str_step, str_recip) != 3 ||
        $fscanf(file, "%h %h %h\n", k1, lead, step) != 3) begin
      $display("TEST FAILED: cannot read config.txt");
      $fatal(1, "config");
    end
    for (int m = 0; m < 256; m++) begin
      if ($fscanf(file, "%h\n", coef[m]) != 1) begin
        $display("TEST FAILED: config.txt holds only %0d coefficients", m);
        $fatal(1, "config");
      end
    end
    $fclose(file);
  endtask

  // Request a commit and wait until the group's bit clears
  task automatic commit_groups(input logic [2:0] groups);
    axil_write_ok(A_COMMIT, {29'd0, groups});
    clocks = 0;
    forever begin
      axil_read_ok(A_COMMIT, value);
      if ((value[2:0] & groups) == 3'b000) break;
      wait_clocks(8);
      clocks += 8;
      if (clocks > 4000) begin
        $display("TEST FAILED: commit of groups %b still pending", groups);
        $fatal(1, "commit");
      end
    end
  endtask

  // Load a bank and wait for its result
  task automatic load_bank(input int bank);
    int waited;
    axil_write_ok(A_LOAD_ADDR, image_base);
    axil_write_ok(A_LOAD_START, 32'h0000_0100 | 32'(bank));
    waited = 0;
    forever begin
      wait_clocks(16);
      waited += 16;
      axil_read_ok(A_SPAD_STATUS, value);
      if (!value[4] && value[11:8] != 4'd0) break;
      if (waited > 40000) begin
        $display("TEST FAILED: load of bank %0d without result after %0d clocks", bank, waited);
        $fatal(1, "load");
      end
    end
    $display("gls: bank %0d load result %0d after %0d clocks", bank, value[11:8], waited);
    if (int'(value[11:8]) != LOAD_OK) begin
      $display("TEST FAILED: bank %0d LOAD_RESULT %0d", bank, value[11:8]);
      $fatal(1, "load result");
    end
  endtask

  // Configure every group and load both banks with the one-layer network
  task automatic configure();
    logic [31:0] word;
    $display("gls: FRONT group, timing step and gain, filter coefficients");
    axil_write_ok(A_STR_STEP, str_step);
    axil_read_ok(A_STR_WORD1, word);
    axil_write_ok(A_STR_WORD1, {word[31:26], 5'(KI_SHIFT), word[20:16], str_recip[15:0]});
    axil_write_ok(A_MF_COEF_ADDR, 32'h0);
    for (int m = 0; m < 256; m++) axil_write_ok(A_MF_COEF_DATA, coef[m]);
    commit_groups(3'b001);

    $display("gls: FRAME group, frame layout and pilot power shift");
    axil_write_ok(A_FSC_LAYOUT, 32'(FRAME_LEN) | (32'(PILOT_LEN) << 16));
    axil_write_ok(A_FSC_SPACING, 32'(PILOT_SPACING));
    axil_read_ok(A_FSC_CARRIER, word);
    axil_write_ok(A_FSC_CARRIER, {word[31:28], 4'(QSHIFT), word[23:0]});
    commit_groups(3'b010);

    $display("gls: SEQ group, quantization shift, K1 %0d, LEAD %0d, STEP %0d", k1, lead, step);
    axil_write_ok(A_SEQ_WORD0, 32'h30FF_0020 | 32'(QSHIFT));
    axil_read_ok(A_SEQ_WORD1, word);
    axil_write_ok(A_SEQ_WORD1, {word[31:22], step[5:0], 2'b00, lead[5:0], 1'b0, k1[6:0]});
    commit_groups(3'b100);
    axil_expect(A_CST, 32'h0, 32'h000F_FF00, "no commit refused");

    // Bank 1 first, because a load of the primary bank is refused
    $display("gls: bank loads through the AXI4 manager");
    load_bank(1);
    axil_write_ok(A_SEQ_CTL, 32'h3);
    load_bank(0);
  endtask

  initial begin
    read_settings();
    u_mem.load("mem.hex");
    u_mem.set_timing(4, 60, 60, 75);
    u_fec.set_backpressure(100, 64);

    // Reset with every bus idle
    u_watchdog.arm("reset", 2000);
    $display("gls: reset");
    axil_idle();
    rst_n <= 1'b0;
    wait_clocks(16);
    rst_n <= 1'b1;
    wait_clocks(4);
    u_watchdog.arm("configure", 200000);
    configure();

    // Clean QPSK frames until enough have been checked
    u_watchdog.arm("frames", 100000);
    $display("gls: playing the clean channel");
    u_fec.load("expected.txt");
    u_fec.resync();
    u_adc.play("adc.hex", 1'b0, 0);
    clocks = 0;
    while (u_fec.checked_frames < FRAMES) begin
      wait_clocks(1024);
      clocks += 1024;
      $display("gls: %0d clocks, %0d LLR beats, %0d frames checked", clocks, u_fec.beats,
               u_fec.checked_frames);
      if (!u_adc.running && clocks > 30000) begin
        $display("TEST FAILED: %0d frames checked when the input ended, expected %0d",
                 u_fec.checked_frames, FRAMES);
        $fatal(1, "frames");
      end
    end

    // Lock, hard decisions and erasures of the checked frames
    axil_read_ok(A_STATUS, value);
    $display("gls: %0d frames, %0d bits checked, %0d wrong, %0d erased after the first frame, STATUS 0x%08h",
             u_fec.checked_frames, u_fec.all_bits(), u_fec.all_errors(), u_fec.late_erasures(),
             value);
    if (value[1:0] != 2'b11) begin
      $display("TEST FAILED: timing and frame lock expected");
      $fatal(1, "lock");
    end
    if (u_fec.all_bits() == 0 || u_fec.all_errors() != 0 || u_fec.late_erasures() != 0) begin
      $display("TEST FAILED: wrong or erased symbols on the clean channel");
      $fatal(1, "symbols");
    end
    axil_expect(A_FRAME_LOST, 32'h0, 32'hFFFF_FFFF, "FRAME_LOST");
    $display("TEST PASSED");
    $finish;
  end

endmodule
