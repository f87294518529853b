// Read request channel share between loads and the memory source

module pkd_spad_arb #(
    parameter integer            ID_W      = 4,
    parameter integer            ADDR_W    = 32,
    parameter         [ID_W-1:0] SOURCE_ID = 1
) (
    input wire clk,
    input wire rst_n,

    // Loader requests
    input  wire [  ID_W-1:0] load_arid,
    input  wire [ADDR_W-1:0] load_araddr,
    input  wire [       7:0] load_arlen,
    input  wire              load_arvalid,
    output wire              load_arready,
    input  wire              load_rready,

    // Memory-source requests
    input  wire [ADDR_W-1:0] source_araddr,
    input  wire [       7:0] source_arlen,
    input  wire              source_arvalid,
    output wire              source_arready,
    input  wire              source_rready,

    // Manager read channels
    output wire [  ID_W-1:0] m_axi_arid,
    output wire [ADDR_W-1:0] m_axi_araddr,
    output wire [       7:0] m_axi_arlen,
    output wire              m_axi_arvalid,
    input  wire              m_axi_arready,
    output wire              m_axi_rready
);

  reg  arb_lock;
  reg  arb_lock_source;

  // A request that waits keeps the channel, otherwise loads go first
  wire arb_source = arb_lock ? arb_lock_source : !load_arvalid;

  assign m_axi_arid     = arb_source ? SOURCE_ID : load_arid;
  assign m_axi_araddr   = arb_source ? source_araddr : load_araddr;
  assign m_axi_arlen    = arb_source ? source_arlen : load_arlen;
  assign m_axi_arvalid  = arb_source ? source_arvalid : load_arvalid;
  assign load_arready   = m_axi_arready && !arb_source;
  assign source_arready = m_axi_arready && arb_source;
  assign m_axi_rready   = load_rready || source_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_lock        <= 1'b0;
      arb_lock_source <= 1'b0;
    end else begin
      arb_lock        <= m_axi_arvalid && !m_axi_arready;
      arb_lock_source <= arb_source;
    end
  end

endmodule
