// One-read one-write wrapper against its macro tiling

module ram_macro_pair_1r1w #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   compared
);

  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [ WIDTH-1:0] ram_wr_data;
  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  logic [ WIDTH-1:0] array_rd_data;
  logic [ WIDTH-1:0] macro_rd_data;

  pkd_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_array (
      .clk        (clk),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(array_rd_data)
  );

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
      .ram_rd_data(macro_rd_data)
  );

  // Draw a random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Draw an address, often from a few hot words
  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(3) * (DEPTH / 4));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  bit written[DEPTH];
  bit known;
  int cycle;
  int collisions;

  initial begin
    ram_wr_en = 1'b0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    ram_rd_en = 1'b0;
    ram_rd_addr = '0;
    done = 1'b0;
    errors = 0;
    compared = 0;
    collisions = 0;
    known = 1'b0;
    wait (start);
    $display("ram_macro: 1R1W %0dx%0d on %0d x %0d macros of kind %0d", WIDTH, DEPTH,
             u_macro.ROWS_N, u_macro.COLS_N, u_macro.KIND);
    for (cycle = 0; cycle < CYCLES + DEPTH; cycle++) begin
      @(negedge clk);

      // Check the read of the last clock, or the held word
      if (known) begin
        compared++;
        if (array_rd_data !== macro_rd_data) begin
          errors++;
          if (errors < 5) begin
            $display("ram_macro: 1R1W %0dx%0d mismatch at cycle %0d, array %h macro %h", WIDTH,
                     DEPTH, cycle, array_rd_data, macro_rd_data);
          end
        end
      end

      // Fill in order after a sparse start, then run random traffic with collisions
      if (cycle >= CYCLES / 4 && cycle < CYCLES / 4 + DEPTH) begin
        ram_wr_en   = 1'b1;
        ram_wr_addr = ADDR_W'(cycle - CYCLES / 4);
      end else begin
        ram_wr_en   = ($urandom_range(9) < 6);
        ram_wr_addr = random_addr();
      end
      ram_wr_data = random_word();
      ram_rd_en   = ($urandom_range(9) < 6);
      ram_rd_addr = ($urandom_range(3) == 0) ? ram_wr_addr : random_addr();
      if (ram_rd_en && ram_wr_en && ram_rd_addr == ram_wr_addr) begin
        collisions++;
      end

      // A colliding read returns the old word
      if (ram_rd_en) begin
        known = written[ram_rd_addr];
      end
      if (ram_wr_en) begin
        written[ram_wr_addr] = 1'b1;
      end
    end
    @(negedge clk);
    ram_rd_en = 1'b0;
    ram_wr_en = 1'b0;
    $display("ram_macro: 1R1W %0dx%0d saw %0d same-address collisions", WIDTH, DEPTH, collisions);
    done = 1'b1;
  end

endmodule
