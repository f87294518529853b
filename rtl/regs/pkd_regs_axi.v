// AXI4-Lite subordinate port of the register block

module pkd_regs_axi #(
    parameter integer ADDR_W  = 16,
    parameter integer DATA_W  = 32,
    parameter integer B_DEPTH = 4,
    parameter integer R_DEPTH = 5
) (
    input wire clk,
    input wire rst_n,

    // Write address and data
    input  wire [  ADDR_W-1:0] s_axil_awaddr,
    input  wire                s_axil_awvalid,
    output wire                s_axil_awready,
    input  wire [  DATA_W-1:0] s_axil_wdata,
    input  wire [DATA_W/8-1:0] s_axil_wstrb,
    input  wire                s_axil_wvalid,
    output wire                s_axil_wready,
    output wire [         1:0] s_axil_bresp,
    output wire                s_axil_bvalid,
    input  wire                s_axil_bready,

    // Read address and data
    input  wire [ADDR_W-1:0] s_axil_araddr,
    input  wire              s_axil_arvalid,
    output wire              s_axil_arready,
    output wire [DATA_W-1:0] s_axil_rdata,
    output wire [       1:0] s_axil_rresp,
    output wire              s_axil_rvalid,
    input  wire              s_axil_rready,

    // Issued transfers
    output wire                reg_wr_issue,
    output wire [  ADDR_W-1:0] reg_wr_addr,
    output wire [  DATA_W-1:0] reg_wr_data,
    output wire [DATA_W/8-1:0] reg_wr_strb,
    output wire                reg_rd_issue,
    output wire [  ADDR_W-1:0] reg_rd_addr,

    // Responses from the pipeline
    input wire              reg_wr_done,
    input wire [       1:0] reg_wr_resp,
    input wire              reg_rd_done,
    input wire [DATA_W-1:0] reg_rd_data,
    input wire [       1:0] reg_rd_resp
);

  localparam integer STRB_W = DATA_W / 8;
  localparam integer OUT_W = 3;
  localparam [OUT_W-1:0] OUT_ONE = 1;
  localparam [OUT_W-1:0] B_LIMIT = B_DEPTH[OUT_W-1:0];
  localparam [OUT_W-1:0] R_LIMIT = R_DEPTH[OUT_W-1:0];

  // Waiting address and data
  reg               reg_aw_hold_valid;
  reg  [ADDR_W-1:0] reg_aw_hold_addr;
  reg               reg_w_hold_valid;
  reg  [DATA_W-1:0] reg_w_hold_data;
  reg  [STRB_W-1:0] reg_w_hold_strb;
  reg               reg_ar_hold_valid;
  reg  [ADDR_W-1:0] reg_ar_hold_addr;

  // Responses issued and not yet taken
  reg  [ OUT_W-1:0] reg_wr_outstanding;
  reg  [ OUT_W-1:0] reg_rd_outstanding;

  wire              reg_aw_take = s_axil_awvalid && s_axil_awready;
  wire              reg_w_take = s_axil_wvalid && s_axil_wready;
  wire              reg_ar_take = s_axil_arvalid && s_axil_arready;
  wire              reg_aw_have = reg_aw_hold_valid || reg_aw_take;
  wire              reg_w_have = reg_w_hold_valid || reg_w_take;
  wire              reg_ar_have = reg_ar_hold_valid || reg_ar_take;
  wire              reg_wr_room = (reg_wr_outstanding < B_LIMIT);
  wire              reg_rd_room = (reg_rd_outstanding < R_LIMIT);
  wire              reg_b_pop = s_axil_bvalid && s_axil_bready;
  wire              reg_r_pop = s_axil_rvalid && s_axil_rready;

  // Issue when both halves are present and a response slot is free
  assign reg_wr_issue = reg_aw_have && reg_w_have && reg_wr_room;
  assign reg_rd_issue = reg_ar_have && reg_rd_room;
  assign reg_wr_addr  = reg_aw_hold_valid ? reg_aw_hold_addr : s_axil_awaddr;
  assign reg_wr_data  = reg_w_hold_valid ? reg_w_hold_data : s_axil_wdata;
  assign reg_wr_strb  = reg_w_hold_valid ? reg_w_hold_strb : s_axil_wstrb;
  assign reg_rd_addr  = reg_ar_hold_valid ? reg_ar_hold_addr : s_axil_araddr;

  // Keep the ready outputs low in reset and in the clock after it
  reg reg_live;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_live <= 1'b0;
    end else begin
      reg_live <= 1'b1;
    end
  end

  assign s_axil_awready = reg_live && !reg_aw_hold_valid;
  assign s_axil_wready  = reg_live && !reg_w_hold_valid;
  assign s_axil_arready = reg_live && !reg_ar_hold_valid;

  // Hold a half that cannot issue yet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_aw_hold_valid <= 1'b0;
      reg_w_hold_valid  <= 1'b0;
      reg_ar_hold_valid <= 1'b0;
    end else begin
      if (reg_wr_issue) begin
        reg_aw_hold_valid <= 1'b0;
        reg_w_hold_valid  <= 1'b0;
      end else begin
        if (reg_aw_take) begin
          reg_aw_hold_valid <= 1'b1;
        end
        if (reg_w_take) begin
          reg_w_hold_valid <= 1'b1;
        end
      end
      if (reg_rd_issue) begin
        reg_ar_hold_valid <= 1'b0;
      end else if (reg_ar_take) begin
        reg_ar_hold_valid <= 1'b1;
      end
    end
  end

  // Capture held address and data
  always @(posedge clk) begin
    if (reg_aw_take) begin
      reg_aw_hold_addr <= s_axil_awaddr;
    end
    if (reg_w_take) begin
      reg_w_hold_data <= s_axil_wdata;
      reg_w_hold_strb <= s_axil_wstrb;
    end
    if (reg_ar_take) begin
      reg_ar_hold_addr <= s_axil_araddr;
    end
  end

  // Count outstanding responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_outstanding <= {OUT_W{1'b0}};
      reg_rd_outstanding <= {OUT_W{1'b0}};
    end else begin
      if (reg_wr_issue && !reg_b_pop) begin
        reg_wr_outstanding <= reg_wr_outstanding + OUT_ONE;
      end else if (!reg_wr_issue && reg_b_pop) begin
        reg_wr_outstanding <= reg_wr_outstanding - OUT_ONE;
      end
      if (reg_rd_issue && !reg_r_pop) begin
        reg_rd_outstanding <= reg_rd_outstanding + OUT_ONE;
      end else if (!reg_rd_issue && reg_r_pop) begin
        reg_rd_outstanding <= reg_rd_outstanding - OUT_ONE;
      end
    end
  end

  // Write responses
  pkd_regs_fifo #(
      .WIDTH(2),
      .DEPTH(B_DEPTH),
      .PTR_W(2),
      .CNT_W(3)
  ) u_b_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (reg_wr_done),
      .fifo_push_data(reg_wr_resp),
      .fifo_pop      (s_axil_bready),
      .fifo_valid    (s_axil_bvalid),
      .fifo_head     (s_axil_bresp)
  );

  // Read responses
  pkd_regs_fifo #(
      .WIDTH(DATA_W + 2),
      .DEPTH(R_DEPTH),
      .PTR_W(3),
      .CNT_W(3)
  ) u_r_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (reg_rd_done),
      .fifo_push_data({reg_rd_resp, reg_rd_data}),
      .fifo_pop      (s_axil_rready),
      .fifo_valid    (s_axil_rvalid),
      .fifo_head     ({s_axil_rresp, s_axil_rdata})
  );

endmodule
