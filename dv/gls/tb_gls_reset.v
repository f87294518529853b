// Gate-level reset from unknown state

`timescale 1ns / 1ps

module tb_gls_reset;

  localparam integer LANES = 1;
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TDATA_W = 8 * ((PKD_SLOT_W * LANES + 7) / 8);
  localparam integer TUSER_W = 2 * LANES + 1 + PKD_MODE_W;
  localparam integer MAXI_STRB_W = PKD_MAXI_DATA_W / 8;
  localparam integer RESET_CLOCKS = 16;
  localparam integer CHECK_CLOCKS = 256;
  localparam integer CONTROL_W = 18;

  reg clk;
  reg rst_n;

  // Idle inputs
  reg adc_valid;
  reg [PKD_ADC_W*LANES-1:0] adc_i;
  reg [PKD_ADC_W*LANES-1:0] adc_q;
  reg [PKD_REG_ADDR_W-1:0] s_axil_awaddr;
  reg [2:0] s_axil_awprot;
  reg s_axil_awvalid;
  reg [PKD_REG_DATA_W-1:0] s_axil_wdata;
  reg [PKD_REG_DATA_W/8-1:0] s_axil_wstrb;
  reg s_axil_wvalid;
  reg s_axil_bready;
  reg [PKD_REG_ADDR_W-1:0] s_axil_araddr;
  reg [2:0] s_axil_arprot;
  reg s_axil_arvalid;
  reg s_axil_rready;
  reg m_axi_awready;
  reg m_axi_wready;
  reg [PKD_MAXI_ID_W-1:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  reg m_axi_arready;
  reg [PKD_MAXI_ID_W-1:0] m_axi_rid;
  reg [PKD_MAXI_DATA_W-1:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;
  reg m_axis_llr_tready;

  // Outputs
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [PKD_REG_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire [PKD_MAXI_ID_W-1:0] m_axi_awid;
  wire [PKD_MAXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [PKD_MAXI_DATA_W-1:0] m_axi_wdata;
  wire [MAXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [PKD_MAXI_ID_W-1:0] m_axi_arid;
  wire [PKD_MAXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire m_axis_llr_tvalid;
  wire [TDATA_W-1:0] m_axis_llr_tdata;
  wire [TUSER_W-1:0] m_axis_llr_tuser;
  wire m_axis_llr_tlast;
  wire irq;

  // Control outputs that must be known after reset, with their names for the log
  wire [CONTROL_W-1:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rresp,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    m_axis_llr_tvalid,
    m_axis_llr_tlast,
    irq
  };
  reg [8*20-1:0] control_name[0:CONTROL_W-1];

  pkd_top u_top (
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

  // Run the 320 MHz clock
  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  integer clock;
  integer bit_index;
  integer unknown;

  initial begin
    control_name[17] = "s_axil_awready";
    control_name[16] = "s_axil_wready";
    control_name[15] = "s_axil_bresp[1]";
    control_name[14] = "s_axil_bresp[0]";
    control_name[13] = "s_axil_bvalid";
    control_name[12] = "s_axil_arready";
    control_name[11] = "s_axil_rresp[1]";
    control_name[10] = "s_axil_rresp[0]";
    control_name[9]  = "s_axil_rvalid";
    control_name[8]  = "m_axi_awvalid";
    control_name[7]  = "m_axi_wvalid";
    control_name[6]  = "m_axi_wlast";
    control_name[5]  = "m_axi_bready";
    control_name[4]  = "m_axi_arvalid";
    control_name[3]  = "m_axi_rready";
    control_name[2]  = "m_axis_llr_tvalid";
    control_name[1]  = "m_axis_llr_tlast";
    control_name[0]  = "irq";
  end

  initial begin
    // Hold every input idle and known, the flip-flops start unknown
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_i = {PKD_ADC_W * LANES{1'b0}};
    adc_q = {PKD_ADC_W * LANES{1'b0}};
    s_axil_awaddr = {PKD_REG_ADDR_W{1'b0}};
    s_axil_awprot = 3'd0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = {PKD_REG_DATA_W{1'b0}};
    s_axil_wstrb = {PKD_REG_DATA_W / 8{1'b0}};
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = {PKD_REG_ADDR_W{1'b0}};
    s_axil_arprot = 3'd0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = {PKD_MAXI_ID_W{1'b0}};
    m_axi_bresp = 2'd0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rid = {PKD_MAXI_ID_W{1'b0}};
    m_axi_rdata = {PKD_MAXI_DATA_W{1'b0}};
    m_axi_rresp = 2'd0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axis_llr_tready = 1'b1;
    $display("gls: reset for %0d clocks from unknown state", RESET_CLOCKS);

    // Release reset between clock edges
    repeat (RESET_CLOCKS) @(posedge clk);
    #0.8 rst_n = 1'b1;
    $display("gls: reset released, checking %0d control outputs for %0d clocks", CONTROL_W, CHECK_CLOCKS);

    // Check every control output on every falling edge after the release
    unknown = 0;
    for (clock = 0; clock < CHECK_CLOCKS; clock = clock + 1) begin
      @(negedge clk);
      for (bit_index = 0; bit_index < CONTROL_W; bit_index = bit_index + 1) begin
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          if (unknown < 20) begin
            $display("gls: clock %0d after release: %0s is %b", clock, control_name[bit_index],
                     control[bit_index]);
          end
          unknown = unknown + 1;
        end
      end
      if (clock % 64 == 63) begin
        $display("gls: %0d clocks checked, %0d unknown values", clock + 1, unknown);
      end
    end

    if (unknown == 0) begin
      $display("gls: PASS, every control output known on %0d clocks after reset", CHECK_CLOCKS);
    end else begin
      $display("gls: FAIL, %0d unknown control values after reset", unknown);
    end
    $finish;
  end

endmodule
