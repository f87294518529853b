// One-read one-write RAM wrapper

module pkd_ram_1r1w #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output reg  [ WIDTH-1:0] ram_rd_data
);

  // Behavioural array, mapped to a macro by the synthesis flow when over 4,096 bits
  reg [WIDTH-1:0] ram_array[0:DEPTH-1];

  // Write port
  always @(posedge clk) begin
    if (ram_wr_en) begin
      ram_array[ram_wr_addr] <= ram_wr_data;
    end
  end

  // Read port, old data on a same-address collision
  always @(posedge clk) begin
    if (ram_rd_en) begin
      ram_rd_data <= ram_array[ram_rd_addr];
    end
  end

endmodule
