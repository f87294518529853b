// One-port wrapper against its macro tiling

module ram_macro_pair_1p #(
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

  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;
  logic [ WIDTH-1:0] array_rdata;
  logic [ WIDTH-1:0] macro_rdata;

  pkd_ram_1p #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_array (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(array_rdata)
  );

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
      .ram_rdata(macro_rdata)
  );

  // Draw a random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Draw an address, often from a few hot words to meet reads with writes
  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(3) * (DEPTH / 4));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  bit written[DEPTH];
  bit known;
  int cycle;

  initial begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    done = 1'b0;
    errors = 0;
    compared = 0;
    known = 1'b0;
    wait (start);
    $display("ram_macro: 1P %0dx%0d on %0d x %0d macros of kind %0d", WIDTH, DEPTH, u_macro.ROWS_N,
             u_macro.COLS_N, u_macro.KIND);
    for (cycle = 0; cycle < CYCLES + DEPTH; cycle++) begin
      @(negedge clk);

      // Check the read of the last clock, or the held word
      if (known) begin
        compared++;
        if (array_rdata !== macro_rdata) begin
          errors++;
          if (errors < 5) begin
            $display("ram_macro: 1P %0dx%0d mismatch at cycle %0d, array %h macro %h", WIDTH,
                     DEPTH, cycle, array_rdata, macro_rdata);
          end
        end
      end

      // Fill in order for DEPTH clocks after a sparse start, then run random traffic
      if (cycle >= CYCLES / 4 && cycle < CYCLES / 4 + DEPTH) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = ADDR_W'(cycle - CYCLES / 4);
      end else begin
        ram_en   = ($urandom_range(9) < 7);
        ram_we   = ($urandom_range(1) == 0);
        ram_addr = random_addr();
      end
      ram_wdata = random_word();

      // Track which reads return a written word
      if (ram_en && !ram_we) begin
        known = written[ram_addr];
      end
      if (ram_en && ram_we) begin
        written[ram_addr] = 1'b1;
      end
    end
    @(negedge clk);
    ram_en = 1'b0;
    done   = 1'b1;
  end

endmodule
