// One-port RAM wrapper

module pkd_ram_1p #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output reg  [ WIDTH-1:0] ram_rdata
);

  // Behavioural array, mapped to a macro by the synthesis flow when over 4,096 bits
  reg [WIDTH-1:0] ram_array[0:DEPTH-1];

  // Read or write one word per clock
  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        ram_array[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= ram_array[ram_addr];
      end
    end
  end

endmodule
