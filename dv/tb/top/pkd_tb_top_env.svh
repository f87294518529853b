// Top-level test environment, included inside a testbench module that declares LANES

`include "pkd_defs.vh"
`include "pkd_regs_map.vh"

localparam integer ROWS = 32;
localparam integer COLS = 4 * LANES;
localparam integer TDATA_W = 8 * ((PKD_SLOT_W * LANES + 7) / 8);
localparam integer TUSER_W = 2 * LANES + 1 + PKD_MODE_W;

// Block bases and global words
localparam logic [15:0] BASE_GLB = 16'h0000;
localparam logic [15:0] BASE_FE = 16'h0200;
localparam logic [15:0] BASE_DEC = 16'h0400;
localparam logic [15:0] BASE_MF = 16'h0600;
localparam logic [15:0] BASE_STR = 16'h0800;
localparam logic [15:0] BASE_FSC = 16'h0A00;
localparam logic [15:0] BASE_SEQ = 16'h0C00;
localparam logic [15:0] BASE_SPAD = 16'h0E00;
localparam logic [15:0] BASE_DMAP = 16'h1000;
localparam logic [15:0] BASE_CNT = 16'h1200;
localparam logic [15:0] SEC_CTL = 16'h0100;
localparam logic [15:0] SEC_STAT = 16'h0180;
localparam logic [15:0] A_ID = 16'h0000;
localparam logic [15:0] A_VERSION = 16'h0004;
localparam logic [15:0] A_BUILD = 16'h0008;
localparam logic [15:0] A_COMMIT = 16'h000C;
localparam logic [15:0] A_CST = 16'h0010;
localparam logic [15:0] A_IRQ_STATUS = 16'h0014;
localparam logic [15:0] A_IRQ_ENABLE = 16'h0018;
localparam logic [15:0] A_STATUS = 16'h001C;

// Clock at 320 MHz
logic clk = 1'b0;
logic rst_n = 1'b0;
always #1.5625ns clk = ~clk;

// Give rst_n a falling edge before the first clock, so asynchronous resets act at once on the
// random initial state instead of at the first clock edge
initial begin
  rst_n = 1'b1;
  #100ps;
  rst_n = 1'b0;
end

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

// Any output active that reset holds inactive
function automatic bit outputs_active();
  return irq !== 1'b0 || m_axis_llr_tvalid !== 1'b0 || s_axil_bvalid !== 1'b0 ||
      s_axil_rvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
      m_axi_arvalid !== 1'b0 || m_axi_bready !== 1'b0 || m_axi_rready !== 1'b0 ||
      s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0;
endfunction

// Check the outputs at every clock edge from the first one after the fall of rst_n while it stays
// low. Before that edge the synchronizer still holds its random initial value, which the reset
// section allows, so that state is only reported.
initial begin
  #101ps;
  if ($test$plusargs("reset_async")) begin
    if (outputs_active())
      $display("[env] some output active after rst_n fell, before the first clock edge (irq %b ",
               irq, "tvalid %b bvalid %b rvalid %b awvalid %b wvalid %b arvalid %b bready %b ",
               m_axis_llr_tvalid, s_axil_bvalid, s_axil_rvalid, m_axi_awvalid, m_axi_wvalid,
               m_axi_arvalid, m_axi_bready, "rready %b awready %b wready %b arready %b)",
               m_axi_rready, s_axil_awready, s_axil_wready, s_axil_arready);
    else $display("[env] every output inactive after rst_n fell, before the first clock edge");

    // Check every edge of the power-up reset
    for (int edge_count = 1; rst_n === 1'b0; edge_count++) begin
      @(posedge clk);
      #1ps;
      if (rst_n !== 1'b0) break;
      if (outputs_active()) begin
        $display("TEST FAILED: output active at clock edge %0d of the power-up reset (irq %b ",
                 edge_count, irq, "tvalid %b bvalid %b rvalid %b awvalid %b wvalid %b ",
                 m_axis_llr_tvalid, s_axil_bvalid, s_axil_rvalid, m_axi_awvalid, m_axi_wvalid,
                 "arvalid %b bready %b rready %b awready %b wready %b arready %b)",
                 m_axi_arvalid, m_axi_bready, m_axi_rready, s_axil_awready, s_axil_wready,
                 s_axil_arready);
        break;
      end
      if (edge_count == 1)
        $display("[env] every output inactive from the first clock edge of the power-up reset");
    end
  end
end

pkd_top #(
    .LANES(LANES),
    .ROWS (ROWS),
    .COLS (COLS)
) dut (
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

`include "../common/pkd_axil_tasks.svh"

// Clocks
task automatic wait_clocks(input int count);
  repeat (count) @(posedge clk);
endtask

// Assert reset for some clocks, with the bus idle
task automatic apply_reset(input int clocks);
  rst_n <= 1'b0;
  axil_idle();
  wait_clocks(clocks);
  rst_n <= 1'b1;
  wait_clocks(4);
endtask

// Outputs inactive while reset is held, checked every clock of the window
task automatic expect_reset_idle(input int clocks, input string when);
  repeat (clocks) begin
    @(posedge clk);
    #1ps;
    if (irq !== 1'b0 || m_axis_llr_tvalid !== 1'b0 || s_axil_bvalid !== 1'b0 ||
        s_axil_rvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
        m_axi_arvalid !== 1'b0 || m_axi_bready !== 1'b0 || m_axi_rready !== 1'b0 ||
        s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0) begin
      $display(
          "TEST FAILED: output active in reset %s (irq %b tvalid %b bvalid %b rvalid %b ", when,
          irq, m_axis_llr_tvalid, s_axil_bvalid, s_axil_rvalid,
          "awvalid %b wvalid %b arvalid %b bready %b rready %b awready %b wready %b arready %b)",
          m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready, s_axil_awready,
          s_axil_wready, s_axil_arready);
      $fatal(1, "reset idle");
    end
  end
endtask

// Register helpers
task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
  axil_write_ok(addr, data);
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  axil_read_ok(addr, data);
endtask

// Request a commit and wait until the group's bit clears
task automatic commit_groups(input logic [2:0] groups, input int budget, output int clocks);
  logic [31:0] value;
  reg_write(A_COMMIT, {29'd0, groups});
  clocks = 0;
  forever begin
    reg_read(A_COMMIT, value);
    if ((value[2:0] & groups) == 3'b000) break;
    wait_clocks(8);
    clocks += 8;
    if (clocks > budget) begin
      $display("TEST FAILED: commit of groups %b still pending after %0d clocks", groups, clocks);
      $fatal(1, "commit");
    end
  end
endtask

// Read a counter
task automatic read_counter(input int index, output logic [31:0] value);
  reg_read(BASE_CNT + 16'(4 * index), value);
endtask

// Input stop at the end of a vector file
longint env_clock = 0;
longint stop_clock = -1;
longint stop_snapshot_clock = 0;
bit stop_locked = 1'b0;
logic [31:0] stop_lost = 0;
logic [31:0] stop_idle = 0;
// Rises of FRAME_LOST and INPUT_IDLE that input stops gave since reset
int stop_lost_rises = 0;
int stop_idle_rises = 0;
// The idle counter must not have moved yet when the snapshot is taken this soon after the stop
localparam int STOP_SNAPSHOT_LATE = 768;

always @(posedge clk) begin
  env_clock <= env_clock + 1;
  if (u_adc.running) stop_clock <= -1;
  else if (stop_clock < 0 && u_adc.clocks_sent != 0) stop_clock <= env_clock;
  u_fec.input_stopped <= !u_adc.running && u_adc.clocks_sent != 0;
end

always @(negedge rst_n) begin
  stop_lost_rises = 0;
  stop_idle_rises = 0;
end

// INPUT_IDLE and the idle interrupt as a vector file starts to play
logic [31:0] play_idle = 0;
bit play_irq = 1'b0;

task automatic play_snapshot();
  logic [31:0] irq_status;
  read_counter(PKD_CNT_INPUT_IDLE, play_idle);
  reg_read(A_IRQ_STATUS, irq_status);
  play_irq = irq_status[PKD_IRQ_INPUT_IDLE];
  if (int'(play_idle) != stop_idle_rises)
    $display("[env] INPUT_IDLE reads %0d and its interrupt %0d before the first sample of the file",
             play_idle, play_irq);
endtask

// Read FRAME_LOST, INPUT_IDLE, the idle interrupt and frame lock just after the input stop, and
// check that the file played without an idle event unless the script paused the input itself
task automatic stop_snapshot(input bit during_play, output string error);
  logic [31:0] irq_status;
  logic [31:0] status;
  error = "";
  read_counter(PKD_CNT_FRAME_LOST, stop_lost);
  read_counter(PKD_CNT_INPUT_IDLE, stop_idle);
  reg_read(A_IRQ_STATUS, irq_status);
  reg_read(A_STATUS, status);
  stop_locked = status[1];
  stop_snapshot_clock = env_clock;
  $display("[env] input stopped at clock %0d, %0d ADC clocks sent, frame lock %0d, ", stop_clock,
           u_adc.clocks_sent, stop_locked, "FRAME_LOST %0d, INPUT_IDLE %0d", stop_lost, stop_idle);
  if (stop_clock < 0) error = "input stop check while the ADC still runs";
  else if (env_clock - stop_clock > STOP_SNAPSHOT_LATE)
    error = $sformatf("input stop snapshot taken %0d clocks after the stop",
                      env_clock - stop_clock);
  else if (during_play && stop_idle != play_idle)
    error = $sformatf("INPUT_IDLE rose from %0d to %0d while the file played", play_idle,
                      stop_idle);
  else if (during_play && !play_irq && irq_status[PKD_IRQ_INPUT_IDLE])
    error = "INPUT_IDLE interrupt set while the file played";
endtask

// Wait for the idle flush, then check one INPUT_IDLE rise and one FRAME_LOST rise from lock
task automatic stop_check(input longint budget, output string error);
  logic [31:0] lost;
  logic [31:0] idle;
  logic [31:0] irq_status;
  logic [31:0] status;
  longint start;
  error = "";
  start = env_clock;
  forever begin
    read_counter(PKD_CNT_INPUT_IDLE, idle);
    reg_read(A_STATUS, status);
    if (idle != stop_idle && status[2]) break;
    if (env_clock - start > budget) begin
      error = $sformatf("INPUT_IDLE %0d and SEQ_IDLE %0d %0d clocks after the input stop", idle,
                        status[2], env_clock - stop_clock);
      return;
    end
    wait_clocks(16);
  end
  read_counter(PKD_CNT_FRAME_LOST, lost);
  reg_read(A_IRQ_STATUS, irq_status);
  $display("[env] after the input stop: INPUT_IDLE %0d, FRAME_LOST %0d, interrupt %0d, ", idle,
           lost, irq_status[PKD_IRQ_INPUT_IDLE], "%0d clocks on", env_clock - stop_clock);
  if (idle != stop_idle + 1)
    error = $sformatf("INPUT_IDLE rose from %0d to %0d after the input stop", stop_idle, idle);
  else if (lost != stop_lost + 32'(stop_locked))
    error = $sformatf("FRAME_LOST rose from %0d to %0d after the input stop, frame lock %0d",
                      stop_lost, lost, stop_locked);
  else if (!irq_status[PKD_IRQ_INPUT_IDLE]) error = "INPUT_IDLE interrupt not set after the stop";
  stop_lost_rises += int'(lost - stop_lost);
  stop_idle_rises += int'(idle - stop_idle);
endtask

// Counter value without the rises that input stops gave
function automatic longint before_stops(input int index, input logic [31:0] value);
  if (index == PKD_CNT_FRAME_LOST) return longint'(value) - stop_lost_rises;
  if (index == PKD_CNT_INPUT_IDLE) return longint'(value) - stop_idle_rises;
  return longint'(value);
endfunction
