// One-read one-write RAM macro tiling

module pkd_ram_1r1w_macro #(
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
    output wire [ WIDTH-1:0] ram_rd_data
);

  // Macro table
  localparam integer MACRO_128X64 = 0;
  localparam integer MACRO_64X64 = 1;
  localparam integer MACRO_32X46 = 2;
  localparam integer MACRO_KINDS = MACRO_32X46 + 1;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        MACRO_128X64: macro_depth = 128;
        MACRO_64X64:  macro_depth = 64;
        default:      macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        MACRO_128X64: macro_width = 64;
        MACRO_64X64:  macro_width = 64;
        default:      macro_width = 46;
      endcase
    end
  endfunction

  // Liberty area in 0.01 um2
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        MACRO_128X64: macro_area = 27519;
        MACRO_64X64:  macro_area = 22932;
        default:      macro_area = 8241;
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

  // Split both addresses into a macro row and a word
  wire [FULL_AW-1:0] ram_wr_addr_full = {{MACRO_AW{1'b0}}, ram_wr_addr};
  wire [FULL_AW-1:0] ram_rd_addr_full = {{MACRO_AW{1'b0}}, ram_rd_addr};
  wire [MACRO_AW-1:0] ram_wr_word = ram_wr_addr_full[MACRO_AW-1:0];
  wire [MACRO_AW-1:0] ram_rd_word = ram_rd_addr_full[MACRO_AW-1:0];
  wire [ROW_W-1:0] ram_wr_row = ram_wr_addr_full[FULL_AW-1:MACRO_AW];
  wire [ROW_W-1:0] ram_rd_row = ram_rd_addr_full[FULL_AW-1:MACRO_AW];
  wire [PAD_W-1:0] ram_wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wr_data};
  wire [MACRO_W-1:0] ram_wr_mask = {MACRO_W{1'b1}};

  // Track the read in flight
  reg ram_read_q;
  reg [ROW_W-1:0] ram_read_row_q;
  always @(posedge clk) begin
    ram_read_q <= ram_rd_en;
    if (ram_rd_en) begin
      ram_read_row_q <= ram_rd_row;
    end
  end

  // Macro array
  wire [PAD_W-1:0] ram_tile_rdata[0:ROWS_N-1];

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS_N; row = row + 1) begin : g_row
      wire ram_tile_wen = ram_wr_en & (ram_wr_row == row);
      wire ram_tile_ren = ram_rd_en & (ram_rd_row == row);
      for (col = 0; col < COLS_N; col = col + 1) begin : g_col
        if (KIND == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .raddr_in (ram_rd_word),
              .ren_in   (ram_tile_ren),
              .wdata_in (ram_wr_data_pad[MACRO_W*col+:MACRO_W]),
              .waddr_in (ram_wr_word),
              .wen_in   (ram_tile_wen),
              .wmask_in (ram_wr_mask),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else if (KIND == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .raddr_in (ram_rd_word),
              .ren_in   (ram_tile_ren),
              .wdata_in (ram_wr_data_pad[MACRO_W*col+:MACRO_W]),
              .waddr_in (ram_wr_word),
              .wen_in   (ram_tile_wen),
              .wmask_in (ram_wr_mask),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(ram_tile_rdata[row][MACRO_W*col+:MACRO_W]),
              .raddr_in (ram_rd_word),
              .ren_in   (ram_tile_ren),
              .wdata_in (ram_wr_data_pad[MACRO_W*col+:MACRO_W]),
              .waddr_in (ram_wr_word),
              .wen_in   (ram_tile_wen),
              .wmask_in (ram_wr_mask),
              .rclk     (clk),
              .wclk     (clk)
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

  // Hold the last read word, because the macro output is undefined after an idle cycle
  reg [WIDTH-1:0] ram_hold_q;
  always @(posedge clk) begin
    if (ram_read_q) begin
      ram_hold_q <= ram_read_word[WIDTH-1:0];
    end
  end

  assign ram_rd_data = ram_read_q ? ram_read_word[WIDTH-1:0] : ram_hold_q;

endmodule
