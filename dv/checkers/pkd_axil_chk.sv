// AXI4-Lite protocol checker

module pkd_axil_chk #(
    parameter integer ADDR_W = 16,
    parameter integer DATA_W = 32,
    parameter integer MAX_WRITES = 5,
    parameter integer MAX_READS = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  ADDR_W-1:0] s_axil_awaddr,
    input logic [         2:0] s_axil_awprot,
    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic [  DATA_W-1:0] s_axil_wdata,
    input logic [DATA_W/8-1:0] s_axil_wstrb,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [  ADDR_W-1:0] s_axil_araddr,
    input logic [         2:0] s_axil_arprot,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [  DATA_W-1:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready
);

  localparam integer CNT_W = 4;

  // Handshakes
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // Count accepted requests not yet answered
  logic [CNT_W-1:0] aw_pending;
  logic [CNT_W-1:0] w_pending;
  logic [CNT_W-1:0] ar_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending <= '0;
      w_pending  <= '0;
      ar_pending <= '0;
    end else begin
      aw_pending <= aw_pending + CNT_W'(aw_fire) - CNT_W'(b_fire);
      w_pending  <= w_pending + CNT_W'(w_fire) - CNT_W'(b_fire);
      ar_pending <= ar_pending + CNT_W'(ar_fire) - CNT_W'(r_fire);
    end
  end

  // Count clocks spent in reset, from a known start because the count itself cannot be reset
  logic [1:0] reset_clocks = 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_clocks != 2'd3) reset_clocks <= reset_clocks + 2'd1;
    end else begin
      reset_clocks <= 2'd0;
    end
  end

  // Outputs inactive in reset
  a_reset_idle :
  assert property (@(posedge clk) !rst_n && reset_clocks == 2'd3 |->
      !s_axil_bvalid && !s_axil_rvalid && !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else
    $error(
        "axil: valid or ready high during reset (bvalid %b rvalid %b awready %b wready %b arready %b)",
        s_axil_bvalid,
        s_axil_rvalid,
        s_axil_awready,
        s_axil_wready,
        s_axil_arready
    );

  // Known control signals
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awvalid, s_axil_wvalid, s_axil_bready, s_axil_arvalid, s_axil_rready}
  ))
  else $error("axil: manager valid or ready unknown");

  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}
  ))
  else $error("axil: subordinate valid or ready unknown");

  a_known_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("axil: read data unknown while valid");

  a_known_bresp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !$isunknown(s_axil_bresp))
  else $error("axil: write response unknown while valid");

  // Manager holds valid and payload until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ) && $stable(
      s_axil_awprot
  ))
  else $error("axil: write address dropped or changed while waiting");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("axil: write data dropped or changed while waiting");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ) && $stable(
      s_axil_arprot
  ))
  else $error("axil: read address dropped or changed while waiting");

  // Subordinate holds responses until ready
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("axil: write response dropped or changed while waiting");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("axil: read response dropped or changed while waiting");

  // No response without a request
  a_b_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_pending != 0 && w_pending != 0)
  else $error("axil: write response without an accepted address and data");

  a_r_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_pending != 0)
  else $error("axil: read response without an accepted address");

  // Outstanding requests stay within the subordinate's limit
  a_aw_limit :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pending <= CNT_W'(MAX_WRITES))
  else $error("axil: more write addresses accepted than responses given");

  a_w_limit :
  assert property (@(posedge clk) disable iff (!rst_n) w_pending <= CNT_W'(MAX_WRITES))
  else $error("axil: more write data accepted than responses given");

  a_ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ar_pending <= CNT_W'(MAX_READS))
  else $error("axil: more read addresses accepted than responses given");

  // Responses legal for a register block
  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp != 2'b01)
  else $error("axil: EXOKAY write response");

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp != 2'b01)
  else $error("axil: EXOKAY read response");

  // Coverage of the orderings the testbench must reach
  c_aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && !w_fire && w_pending == 0);
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !aw_fire && aw_pending == 0);
  c_read_write_same_clock :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && w_fire && ar_fire);
  c_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  c_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

endmodule

// Four write and five read responses buffered, plus one waiting request per channel
bind pkd_regs pkd_axil_chk #(
    .MAX_WRITES(5),
    .MAX_READS (6)
) u_pkd_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready)
);
