// Loader read engine

module pkd_spad_rd (
    clk,
    rst_n,
    spad_rd_start,
    spad_rd_base,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    spad_rd_beat_s1,
    spad_rd_idx_s1,
    spad_rd_data_s1,
    spad_rd_tab_s1,
    spad_rd_err,
    spad_rd_done
);

  `include "pkd_defs.vh"
  `include "pkd_bank.vh"

  localparam integer OUT_W = 3;
  localparam integer LEFT_W = PKD_BANK_IDX_W + 1;
  localparam integer LEN_W = 5;

  input wire clk;
  input wire rst_n;
  input wire spad_rd_start;
  input wire [PKD_MAXI_ADDR_W-1:0] spad_rd_base;
  output wire [PKD_MAXI_ID_W-1:0] m_axi_arid;
  output wire [PKD_MAXI_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [PKD_MAXI_ID_W-1:0] m_axi_rid;
  input wire [PKD_MAXI_DATA_W-1:0] m_axi_rdata;
  // Only bit 1 of the response marks an error (SLVERR or DECERR)
  // verilator lint_off UNUSEDSIGNAL
  input wire [1:0] m_axi_rresp;
  // verilator lint_on UNUSEDSIGNAL
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  output reg spad_rd_beat_s1;
  output reg [PKD_BANK_IDX_W-1:0] spad_rd_idx_s1;
  output reg [PKD_MAXI_DATA_W-1:0] spad_rd_data_s1;
  output reg [PKD_MAXI_DATA_W-1:0] spad_rd_tab_s1;
  output reg spad_rd_err;
  output wire spad_rd_done;

  reg [PKD_MAXI_ADDR_W-1:0] spad_rd_next_addr;
  reg [LEFT_W-1:0] spad_rd_left;
  reg [OUT_W-1:0] spad_rd_out;
  reg [PKD_BANK_IDX_W-1:0] spad_rd_idx;
  reg spad_rd_active;
  reg spad_rd_arvalid;
  reg [PKD_MAXI_ADDR_W-1:0] spad_rd_araddr;
  reg [LEN_W-1:0] spad_rd_arlen;

  // Fixed AR fields
  assign m_axi_arid = PKD_MAXI_ID_LOAD;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arvalid = spad_rd_arvalid;
  assign m_axi_araddr = spad_rd_araddr;
  assign m_axi_arlen = {{(8 - LEN_W) {1'b0}}, spad_rd_arlen};
  assign m_axi_rready = spad_rd_active;

  // End each burst at the next 256-byte boundary, so it never crosses 4 KB
  wire [LEN_W-1:0] spad_rd_to_edge = PKD_SPAD_BURST_MAX[LEN_W-1:0] - {1'b0, spad_rd_next_addr[7:4]};
  wire spad_rd_tail = spad_rd_left < {{(LEFT_W - LEN_W) {1'b0}}, spad_rd_to_edge};
  wire [LEN_W-1:0] spad_rd_len = spad_rd_tail ? spad_rd_left[LEN_W-1:0] : spad_rd_to_edge;

  // Issue with one free clock between requests and a cap on outstanding bursts
  wire spad_rd_ar_hs = spad_rd_arvalid && m_axi_arready;
  wire spad_rd_issue = spad_rd_active && !spad_rd_arvalid && !spad_rd_err
                     && (spad_rd_left != {LEFT_W{1'b0}})
                     && (spad_rd_out < PKD_SPAD_RD_OUT[OUT_W-1:0]);

  // Beats of this load
  wire spad_rd_r_hs = spad_rd_active && m_axi_rvalid && (m_axi_rid == PKD_MAXI_ID_LOAD);
  wire spad_rd_r_end = spad_rd_r_hs && m_axi_rlast;
  wire spad_rd_r_bad = spad_rd_r_hs && m_axi_rresp[1];

  // Finish once nothing is left to issue and nothing is outstanding
  wire spad_rd_quiet = !spad_rd_arvalid && (spad_rd_out == {OUT_W{1'b0}})
                     && (spad_rd_err || (spad_rd_left == {LEFT_W{1'b0}}));
  assign spad_rd_done = spad_rd_active && spad_rd_quiet;

  // Request channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_rd_arvalid   <= 1'b0;
      spad_rd_araddr    <= {PKD_MAXI_ADDR_W{1'b0}};
      spad_rd_arlen     <= {LEN_W{1'b0}};
      spad_rd_next_addr <= {PKD_MAXI_ADDR_W{1'b0}};
      spad_rd_left      <= {LEFT_W{1'b0}};
    end else if (spad_rd_start) begin
      spad_rd_arvalid   <= 1'b0;
      spad_rd_next_addr <= spad_rd_base;
      spad_rd_left      <= PKD_BANK_BEATS[LEFT_W-1:0];
    end else if (spad_rd_issue) begin
      spad_rd_arvalid <= 1'b1;
      spad_rd_araddr <= spad_rd_next_addr;
      spad_rd_arlen <= spad_rd_len - 1'b1;
      spad_rd_next_addr <= spad_rd_next_addr + {{(PKD_MAXI_ADDR_W - LEN_W - 4) {1'b0}}, spad_rd_len, 4'd0};
      spad_rd_left <= spad_rd_left - {{(LEFT_W - LEN_W) {1'b0}}, spad_rd_len};
    end else if (spad_rd_ar_hs) begin
      spad_rd_arvalid <= 1'b0;
    end
  end

  // Outstanding bursts, error and load activity
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_rd_out    <= {OUT_W{1'b0}};
      spad_rd_err    <= 1'b0;
      spad_rd_active <= 1'b0;
      spad_rd_idx    <= {PKD_BANK_IDX_W{1'b0}};
    end else begin
      spad_rd_out <= spad_rd_out + {{(OUT_W - 1) {1'b0}}, spad_rd_ar_hs}
                   - {{(OUT_W - 1) {1'b0}}, spad_rd_r_end};
      if (spad_rd_start) begin
        spad_rd_err    <= 1'b0;
        spad_rd_active <= 1'b1;
        spad_rd_idx    <= {PKD_BANK_IDX_W{1'b0}};
      end else begin
        if (spad_rd_r_bad) begin
          spad_rd_err <= 1'b1;
        end
        if (spad_rd_done) begin
          spad_rd_active <= 1'b0;
        end
        if (spad_rd_r_hs) begin
          spad_rd_idx <= spad_rd_idx + 1'b1;
        end
      end
    end
  end

  // Register each good beat with its index, drop every beat from the first error on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_rd_beat_s1 <= 1'b0;
      spad_rd_idx_s1  <= {PKD_BANK_IDX_W{1'b0}};
    end else begin
      spad_rd_beat_s1 <= spad_rd_r_hs && !spad_rd_r_bad && !spad_rd_err;
      spad_rd_idx_s1  <= spad_rd_idx;
    end
  end

  // Keep a second copy of the beat for the table registers, to limit its fan-out
  always @(posedge clk) begin
    spad_rd_data_s1 <= m_axi_rdata;
    spad_rd_tab_s1  <= m_axi_rdata;
  end

endmodule
