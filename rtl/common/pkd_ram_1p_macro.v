// One-port RAM macro tiling

module pkd_ram_1p_macro #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // Macro table
  localparam integer MACRO_256X256 = 0;
  localparam integer MACRO_64X256 = 1;
  localparam integer MACRO_256X128 = 2;
  localparam integer MACRO_256X64 = 3;
  localparam integer MACRO_128X64 = 4;
  localparam integer MACRO_2048X39 = 5;
  localparam integer MACRO_512X8 = 6;
  localparam integer MACRO_KINDS = MACRO_512X8 + 1;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        MACRO_256X256: macro_depth = 256;
        MACRO_64X256:  macro_depth = 64;
        MACRO_256X128: macro_depth = 256;
        MACRO_256X64:  macro_depth = 256;
        MACRO_128X64:  macro_depth = 128;
        MACRO_2048X39: macro_depth = 2048;
        default:       macro_depth = 512;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        MACRO_256X256: macro_width = 256;
        MACRO_64X256:  macro_width = 256;
        MACRO_256X128: macro_width = 128;
        MACRO_256X64:  macro_width = 64;
        MACRO_128X64:  macro_width = 64;
        MACRO_2048X39: macro_width = 39;
        default:       macro_width = 8;
      endcase
    end
  endfunction

  // Liberty area in 0.01 um2
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        MACRO_256X256: macro_area = 275188;
        MACRO_64X256:  macro_area = 151741;
        MACRO_256X128: macro_area = 137594;
        MACRO_256X64:  macro_area = 68797;
        MACRO_128X64:  macro_area = 34399;
        MACRO_2048X39: macro_area = 335386;
        default:       macro_area = 17199;
      endcase
    end
  endfunction

  function integer macro_tiles;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      macro_tiles = ((width + macro_width(kind) - 1) / macro_width(kind)) *
          ((depth + macro_depth(kind) - 1) / macro_depth(kind));
    end
  endfunction

  // Pick the smallest total area, then the fewest macros. Each macro is charged
  // 10 um2 more for its halo and pin access, so a wide array is not cut into slivers.
  localparam integer MACRO_OVERHEAD = 1000;

  function integer macro_pick;
    input integer width;
    input integer depth;
    integer kind;
    integer best;
    integer area;
    integer best_area;
    begin
      best = 0;
      best_area = macro_tiles(0, width, depth) * (macro_area(0) + MACRO_OVERHEAD);
      for (kind = 1; kind < MACRO_KINDS; kind = kind + 1) begin
        area = macro_tiles(kind, width, depth) * (macro_area(kind) + MACRO_OVERHEAD);
        if ((area < best_area) || ((area == best_area) && (macro_tiles(
                kind, width, depth
            ) < macro_tiles(
                best, width, depth
            )))) begin
          best = kind;
          best_area = area;
        end
      end
      macro_pick = best;
    end
  endfunction

  function integer log2_ceil;
    input integer value;
    integer shifted;
    begin
      log2_ceil = 0;
      for (shifted = value - 1; shifted > 0; shifted = shifted >> 1) begin
        log2_ceil = log2_ceil + 1;
      end
    end
  endfunction

  // Tiling
  localparam integer KIND = macro_pick(WIDTH, DEPTH);
  localparam integer MACRO_D = macro_depth(KIND);
  localparam integer MACRO_W = macro_width(KIND);
  localparam integer MACRO_AW = log2_ceil(MACRO_D);
  localparam integer COLS_N = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS_N = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer PAD_W = COLS_N * MACRO_W;
  localparam integer FULL_AW = ADDR_W + MACRO_AW;
  localparam integer ROW_W = ADDR_W;

  // Split the address into a macro row and a word
  wire [FULL_AW-1:0] ram_addr_full = {{MACRO_AW{1'b0}}, ram_addr};
  wire [MACRO_AW-1:0] ram_word = ram_addr_full[MACRO_AW-1:0];
  wire [ROW_W-1:0] ram_row = ram_addr_full[FULL_AW-1:MACRO_AW];
  wire [PAD_W-1:0] ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};

  // Track the read in flight
  reg ram_read_q;
  reg [ROW_W-1:0] ram_read_row_q;
  always @(posedge clk) begin
    ram_read_q <= ram_en & ~ram_we;
    if (ram_en & ~ram_we) begin
      ram_read_row_q <= ram_row;
    end
  end

  // Macro array
  wire [PAD_W-1:0] ram_tile_rdata[0:ROWS_N-1];

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS_N; row = row + 1) begin : g_row
      wire ram_tile_ce = ram_en & (ram_row == row);
      for (col = 0; col < COLS_N; col = col + 1) begin : g_col
        if (KIND == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out (ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .addr_in(ram_word),
              .we_in  (ram_we),
              .wd_in  (ram_wdata_pad[MACRO_W*col+:MACRO_W]),
              .clk    (clk),
              .ce_in  (ram_tile_ce)
          );
        end else if (KIND == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .rd_out (ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .addr_in(ram_word),
              .we_in  (ram_we),
              .wd_in  (ram_wdata_pad[MACRO_W*col+:MACRO_W]),
              .clk    (clk),
              .ce_in  (ram_tile_ce)
          );
        end else if (KIND == MACRO_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .rd_out (ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .addr_in(ram_word),
              .we_in  (ram_we),
              .wd_in  (ram_wdata_pad[MACRO_W*col+:MACRO_W]),
              .clk    (clk),
              .ce_in  (ram_tile_ce)
          );
        end else if (KIND == MACRO_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .rd_out (ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .addr_in(ram_word),
              .we_in  (ram_we),
              .wd_in  (ram_wdata_pad[MACRO_W*col+:MACRO_W]),
              .clk    (clk),
              .ce_in  (ram_tile_ce)
          );
        end else if (KIND == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .rd_out (ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .addr_in(ram_word),
              .we_in  (ram_we),
              .wd_in  (ram_wdata_pad[MACRO_W*col+:MACRO_W]),
              .clk    (clk),
              .ce_in  (ram_tile_ce)
          );
        end else if (KIND == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .rd_out (ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .addr_in(ram_word),
              .we_in  (ram_we),
              .wd_in  (ram_wdata_pad[MACRO_W*col+:MACRO_W]),
              .clk    (clk),
              .ce_in  (ram_tile_ce)
          );
        end else begin : g_512x8
          fakeram_512x8 u_macro (
              .rd_out (ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .addr_in(ram_word),
              .we_in  (ram_we),
              .wd_in  (ram_wdata_pad[MACRO_W*col+:MACRO_W]),
              .clk    (clk),
              .ce_in  (ram_tile_ce)
          );
        end
      end
    end
  endgenerate

  // Select the row that was read, the padding bits above WIDTH are dropped
  // verilator lint_off UNUSEDSIGNAL
  reg [PAD_W-1:0] ram_read_word;
  // verilator lint_on UNUSEDSIGNAL
  integer index;
  always @(*) begin
    ram_read_word = ram_tile_rdata[0];
    for (index = 1; index < ROWS_N; index = index + 1) begin
      if (ram_read_row_q == index[ROW_W-1:0]) begin
        ram_read_word = ram_tile_rdata[index];
      end
    end
  end

  // Hold the last read word, because the macro output is undefined after an idle or write cycle
  reg [WIDTH-1:0] ram_hold_q;
  always @(posedge clk) begin
    if (ram_read_q) begin
      ram_hold_q <= ram_read_word[WIDTH-1:0];
    end
  end

  assign ram_rdata = ram_read_q ? ram_read_word[WIDTH-1:0] : ram_hold_q;

endmodule
