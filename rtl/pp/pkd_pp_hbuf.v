// Post-processing hidden buffers

module pkd_pp_hbuf #(
    parameter integer ROWS  = 32,
    parameter integer WIDTH = 256
) (
    input  wire                    clk,
    input  wire                    pp_hb_wr_en,
    input  wire                    pp_hb_wr_slot,
    input  wire                    pp_hb_wr_buf,
    input  wire [$clog2(ROWS)-1:0] pp_hb_wr_row,
    input  wire [       WIDTH-1:0] pp_hb_wr_data,
    input  wire                    mxe_act_rd_en,
    input  wire                    mxe_act_rd_hid,
    input  wire                    mxe_act_rd_slot,
    input  wire                    mxe_act_rd_buf,
    input  wire [$clog2(ROWS)-1:0] mxe_act_rd_row,
    output reg  [       WIDTH-1:0] pp_act_rd_data
);

  localparam integer ROW_W = $clog2(ROWS);
  localparam integer ADDR_W = ROW_W + 2;

  wire [WIDTH-1:0] pp_hb_rd_data;

  // Two batch slots of two buffers, one row per word
  pkd_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (4 * ROWS),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (pp_hb_wr_en),
      .ram_wr_addr({pp_hb_wr_slot, pp_hb_wr_buf, pp_hb_wr_row}),
      .ram_wr_data(pp_hb_wr_data),
      .ram_rd_en  (mxe_act_rd_en && mxe_act_rd_hid),
      .ram_rd_addr({mxe_act_rd_slot, mxe_act_rd_buf, mxe_act_rd_row}),
      .ram_rd_data(pp_hb_rd_data)
  );

  // Register the row for the engine
  always @(posedge clk) begin
    pp_act_rd_data <= pp_hb_rd_data;
  end

endmodule
