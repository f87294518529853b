// RAM wrapper macro tiling testbench

module tb_ram_macro #(
    parameter integer LANES = 1
);

  localparam int WATCHDOG = 100_000;
  localparam int PAIRS = 22;
  localparam int MIN_COMPARED = 1000;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic [PAIRS-1:0] done;
  int errors[PAIRS];
  int compared[PAIRS];

  always #5 clk = !clk;

  // Fail on a hang
  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // Weight, bias, row-tiled, odd-depth and narrow one-port shapes
  ram_macro_pair_1p #(
      .WIDTH (256),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_p0 (
      .clk(clk),
      .start(start),
      .done(done[0]),
      .errors(errors[0]),
      .compared(compared[0])
  );
  ram_macro_pair_1p #(
      .WIDTH (128),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_p1 (
      .clk(clk),
      .start(start),
      .done(done[1]),
      .errors(errors[1]),
      .compared(compared[1])
  );
  ram_macro_pair_1p #(
      .WIDTH (256),
      .DEPTH (512),
      .ADDR_W(9)
  ) u_p2 (
      .clk(clk),
      .start(start),
      .done(done[2]),
      .errors(errors[2]),
      .compared(compared[2])
  );
  ram_macro_pair_1p #(
      .WIDTH (20),
      .DEPTH (3000),
      .ADDR_W(12)
  ) u_p3 (
      .clk(clk),
      .start(start),
      .done(done[3]),
      .errors(errors[3]),
      .compared(compared[3])
  );
  ram_macro_pair_1p #(
      .WIDTH (39),
      .DEPTH (2048),
      .ADDR_W(11)
  ) u_p4 (
      .clk(clk),
      .start(start),
      .done(done[4]),
      .errors(errors[4]),
      .compared(compared[4])
  );
  ram_macro_pair_1p #(
      .WIDTH (100),
      .DEPTH (200),
      .ADDR_W(8)
  ) u_p5 (
      .clk(clk),
      .start(start),
      .done(done[5]),
      .errors(errors[5]),
      .compared(compared[5])
  );
  ram_macro_pair_1p #(
      .WIDTH (64),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_p6 (
      .clk(clk),
      .start(start),
      .done(done[13]),
      .errors(errors[13]),
      .compared(compared[13])
  );
  ram_macro_pair_1p #(
      .WIDTH (64),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_p7 (
      .clk(clk),
      .start(start),
      .done(done[14]),
      .errors(errors[14]),
      .compared(compared[14])
  );

  // Filter, record, window and hidden-layer two-port shapes
  ram_macro_pair_1r1w #(
      .WIDTH (33),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_r0 (
      .clk(clk),
      .start(start),
      .done(done[6]),
      .errors(errors[6]),
      .compared(compared[6])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (103),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_r1 (
      .clk(clk),
      .start(start),
      .done(done[7]),
      .errors(errors[7]),
      .compared(compared[7])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (103),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_r2 (
      .clk(clk),
      .start(start),
      .done(done[8]),
      .errors(errors[8]),
      .compared(compared[8])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (256),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_r3 (
      .clk(clk),
      .start(start),
      .done(done[9]),
      .errors(errors[9]),
      .compared(compared[9])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (64),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_r4 (
      .clk(clk),
      .start(start),
      .done(done[10]),
      .errors(errors[10]),
      .compared(compared[10])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (128),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_r5 (
      .clk(clk),
      .start(start),
      .done(done[11]),
      .errors(errors[11]),
      .compared(compared[11])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (46),
      .DEPTH (96),
      .ADDR_W(7)
  ) u_r6 (
      .clk(clk),
      .start(start),
      .done(done[12]),
      .errors(errors[12]),
      .compared(compared[12])
  );

  ram_macro_pair_1r1w #(
      .WIDTH (32),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_r7 (
      .clk(clk),
      .start(start),
      .done(done[15]),
      .errors(errors[15]),
      .compared(compared[15])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (64),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_r8 (
      .clk(clk),
      .start(start),
      .done(done[16]),
      .errors(errors[16]),
      .compared(compared[16])
  );

  // Filter, capture and tag-queue shapes of the two builds
  ram_macro_pair_1r1w #(
      .WIDTH (128),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_r9 (
      .clk(clk),
      .start(start),
      .done(done[17]),
      .errors(errors[17]),
      .compared(compared[17])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (66),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_r10 (
      .clk(clk),
      .start(start),
      .done(done[18]),
      .errors(errors[18]),
      .compared(compared[18])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (264),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_r11 (
      .clk(clk),
      .start(start),
      .done(done[19]),
      .errors(errors[19]),
      .compared(compared[19])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (512),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_r12 (
      .clk(clk),
      .start(start),
      .done(done[20]),
      .errors(errors[20]),
      .compared(compared[20])
  );
  ram_macro_pair_1r1w #(
      .WIDTH (7),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_r13 (
      .clk(clk),
      .start(start),
      .done(done[21]),
      .errors(errors[21]),
      .compared(compared[21])
  );

  initial begin
    $display("ram_macro: start random traffic on %0d wrapper pairs", PAIRS);
    repeat (3) @(posedge clk);
    start = 1'b1;
    wait (&done);
    $display("ram_macro: traffic done after %0d cycles", cycles);
    for (int pair = 0; pair < PAIRS; pair++) begin
      $display("ram_macro: pair %0d compared %0d reads, %0d mismatches", pair, compared[pair],
               errors[pair]);
      if (errors[pair] != 0) begin
        $display("TEST FAILED: pair %0d has %0d mismatches", pair, errors[pair]);
        $fatal(1);
      end
      if (compared[pair] < MIN_COMPARED) begin
        $display("TEST FAILED: pair %0d compared only %0d reads", pair, compared[pair]);
        $fatal(1);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
