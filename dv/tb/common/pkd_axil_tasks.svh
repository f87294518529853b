// AXI4-Lite manager tasks
//
// Include inside a testbench module that declares clk and logic signals named like the subordinate's
// s_axil_* ports. Every task starts right after a rising edge and returns right after the edge that took
// its response, so consecutive calls run back to back.

// Response backpressure, clocks of ready low after valid
int axil_bready_wait = 0;
int axil_rready_wait = 0;
int axil_timeout = 1000;

// Access log for the report
int axil_writes = 0;
int axil_reads = 0;

// Write address and data orders
localparam int AXIL_ORDER_SAME = 0;
localparam int AXIL_ORDER_ADDR_FIRST = 1;
localparam int AXIL_ORDER_DATA_FIRST = 2;

// Idle every manager output
task automatic axil_idle();
  s_axil_awaddr  <= '0;
  s_axil_awprot  <= '0;
  s_axil_awvalid <= 1'b0;
  s_axil_wdata   <= '0;
  s_axil_wstrb   <= '0;
  s_axil_wvalid  <= 1'b0;
  s_axil_bready  <= 1'b0;
  s_axil_araddr  <= '0;
  s_axil_arprot  <= '0;
  s_axil_arvalid <= 1'b0;
  s_axil_rready  <= 1'b0;
endtask

// Fail the test on a hung channel
task automatic axil_hang(input string what, input logic [15:0] addr);
  $display("TEST FAILED: AXI4-Lite %s at 0x%04h timed out", what, addr);
  $fatal(1, "axil timeout");
endtask

// Write with strobes, address and data in the given order
task automatic axil_write_ordered(input logic [15:0] addr, input logic [31:0] data,
                                  input logic [3:0] strb, input int order, input int gap,
                                  output logic [1:0] resp);
  int clock;
  int aw_at;
  int w_at;
  int b_seen;
  bit aw_up;
  bit w_up;
  bit aw_done;
  bit w_done;
  aw_at = (order == AXIL_ORDER_DATA_FIRST) ? gap : 0;
  w_at = (order == AXIL_ORDER_ADDR_FIRST) ? gap : 0;
  aw_up = 1'b0;
  w_up = 1'b0;
  aw_done = 1'b0;
  w_done = 1'b0;
  b_seen = 0;
  clock = 0;
  s_axil_bready <= (axil_bready_wait == 0);
  forever begin
    if (!aw_up && clock >= aw_at) begin
      s_axil_awaddr  <= addr;
      s_axil_awprot  <= 3'b000;
      s_axil_awvalid <= 1'b1;
      aw_up = 1'b1;
    end
    if (!w_up && clock >= w_at) begin
      s_axil_wdata  <= data;
      s_axil_wstrb  <= strb;
      s_axil_wvalid <= 1'b1;
      w_up = 1'b1;
    end
    @(posedge clk);
    clock++;
    if (s_axil_awvalid && s_axil_awready) begin
      s_axil_awvalid <= 1'b0;
      aw_done = 1'b1;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      s_axil_wvalid <= 1'b0;
      w_done = 1'b1;
    end
    if (s_axil_bvalid && s_axil_bready) begin
      resp = s_axil_bresp;
      s_axil_bready <= 1'b0;
      if (!aw_done || !w_done) begin
        $display("TEST FAILED: write response at 0x%04h before address and data were taken", addr);
        $fatal(1, "axil early response");
      end
      break;
    end
    if (s_axil_bvalid) begin
      b_seen++;
      if (b_seen >= axil_bready_wait) s_axil_bready <= 1'b1;
    end
    if (clock > axil_timeout) axil_hang("write", addr);
  end
  axil_writes++;
endtask

// Write with strobes, both channels in the same clock
task automatic axil_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          output logic [1:0] resp);
  axil_write_ordered(addr, data, strb, AXIL_ORDER_SAME, 0, resp);
endtask

// Read one word
task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                         output logic [1:0] resp);
  int clock;
  int r_seen;
  clock  = 0;
  r_seen = 0;
  s_axil_araddr  <= addr;
  s_axil_arprot  <= 3'b000;
  s_axil_arvalid <= 1'b1;
  s_axil_rready  <= (axil_rready_wait == 0);
  forever begin
    @(posedge clk);
    clock++;
    if (s_axil_arvalid && s_axil_arready) s_axil_arvalid <= 1'b0;
    if (s_axil_rvalid && s_axil_rready) begin
      data = s_axil_rdata;
      resp = s_axil_rresp;
      s_axil_rready <= 1'b0;
      break;
    end
    if (s_axil_rvalid) begin
      r_seen++;
      if (r_seen >= axil_rready_wait) s_axil_rready <= 1'b1;
    end
    if (clock > axil_timeout) axil_hang("read", addr);
  end
  axil_reads++;
endtask

// Write and read issued in the same clock
task automatic axil_write_read(input logic [15:0] waddr, input logic [31:0] wdata,
                               input logic [3:0] wstrb, input logic [15:0] raddr,
                               output logic [1:0] wresp, output logic [31:0] rdata,
                               output logic [1:0] rresp);
  fork
    axil_write(waddr, wdata, wstrb, wresp);
    axil_read(raddr, rdata, rresp);
  join
endtask

// Write a full word and demand OKAY
task automatic axil_write_ok(input logic [15:0] addr, input logic [31:0] data);
  logic [1:0] resp;
  axil_write(addr, data, 4'hf, resp);
  if (resp !== 2'b00) begin
    $display("TEST FAILED: write to 0x%04h answered %0d, expected OKAY", addr, resp);
    $fatal(1, "axil write response");
  end
endtask

// Read a word and demand OKAY
task automatic axil_read_ok(input logic [15:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  axil_read(addr, data, resp);
  if (resp !== 2'b00) begin
    $display("TEST FAILED: read of 0x%04h answered %0d, expected OKAY", addr, resp);
    $fatal(1, "axil read response");
  end
endtask

// Read a word and compare under a mask
task automatic axil_expect(input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask, input string what);
  logic [31:0] data;
  axil_read_ok(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    $display("TEST FAILED: %s at 0x%04h read 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr,
             data, expected, mask);
    $fatal(1, "axil read mismatch");
  end
endtask
