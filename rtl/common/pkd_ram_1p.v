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

  // Map to macros only in synthesis, simulation keeps the behavioural array.
  // Arrays of FLOP_BITS and more are macros. The flow refuses larger arrays as flip-flops, and an
  // array of exactly FLOP_BITS is still far smaller as a macro.
`ifdef PKD_SYNTH_MACROS
  localparam integer FLOP_BITS = 4096;
  localparam integer USE_MACRO = (WIDTH * DEPTH >= FLOP_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
      wire [WIDTH-1:0] ram_macro_rdata;

      pkd_ram_1p_macro #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk      (clk),
          .ram_en   (ram_en),
          .ram_we   (ram_we),
          .ram_addr (ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(ram_macro_rdata)
      );

      always @(*) begin
        ram_rdata = ram_macro_rdata;
      end
    end else begin : g_array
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
    end
  endgenerate

endmodule
