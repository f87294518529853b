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
      wire [WIDTH-1:0] ram_macro_rd_data;

      pkd_ram_1r1w_macro #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk        (clk),
          .ram_wr_en  (ram_wr_en),
          .ram_wr_addr(ram_wr_addr),
          .ram_wr_data(ram_wr_data),
          .ram_rd_en  (ram_rd_en),
          .ram_rd_addr(ram_rd_addr),
          .ram_rd_data(ram_macro_rd_data)
      );

      always @(*) begin
        ram_rd_data = ram_macro_rd_data;
      end
    end else begin : g_array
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
    end
  endgenerate

endmodule
