// Timing lock detector on a scripted item stream

module tb_str_lock_exact;

  parameter integer LANES = 4;

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer MAX_CLOCKS = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic str_restart = 1'b0;
  logic str_open_loop = 1'b0;
  logic [3:0] str_lock_span = 4'd8;
  logic [2:0] str_lock_avg = 3'd4;
  logic [7:0] str_lock_on = 8'd23;
  logic [7:0] str_lock_off = 8'd8;
  logic [CNT_W-1:0] str_out_cnt = '0;
  logic [LANES*16-1:0] str_out_i = '0;
  logic [LANES*16-1:0] str_out_q = '0;
  logic [LANES-1:0] str_out_tag = '0;
  logic [LANES-1:0] str_out_mid = '0;
  logic [2*LANES-1:0] str_out_slip = '0;
  logic str_lock;
  logic [31:0] str_spread_on;
  logic [31:0] str_spread_mid;
  logic [7:0] str_spans;
  logic str_swap;

  pkd_str_lock #(
      .LANES(LANES),
      .CNT_W(CNT_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .str_restart   (str_restart),
      .str_open_loop (str_open_loop),
      .str_lock_span (str_lock_span),
      .str_lock_avg  (str_lock_avg),
      .str_lock_on   (str_lock_on),
      .str_lock_off  (str_lock_off),
      .str_out_cnt   (str_out_cnt),
      .str_out_i     (str_out_i),
      .str_out_q     (str_out_q),
      .str_out_tag   (str_out_tag),
      .str_out_mid   (str_out_mid),
      .str_out_slip  (str_out_slip),
      .str_lock      (str_lock),
      .str_spread_on (str_spread_on),
      .str_spread_mid(str_spread_mid),
      .str_spans     (str_spans),
      .str_swap      (str_swap)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int out_fd;
  bit restarted = 1'b0;
  logic [31:0] last_on = '0;
  logic [31:0] last_mid = '0;
  logic [7:0] last_spans = '0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // Record every change of the averages and every decision
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS) begin
      fail("watchdog expired");
    end
    if (rst_n) begin
      if ($isunknown({str_spread_on, str_spread_mid, str_spans, str_lock, str_swap})) begin
        fail("unknown detector output");
      end
      if (!restarted && {str_spread_on, str_spread_mid} != {last_on, last_mid}) begin
        $fwrite(out_fd, "V %0d %0d\n", str_spread_on, str_spread_mid);
      end
      if (!restarted && str_spans != last_spans) begin
        $fwrite(out_fd, "D %0d %0d %0d\n", str_spans, str_lock, str_swap);
      end
      last_on <= str_spread_on;
      last_mid <= str_spread_mid;
      last_spans <= str_spans;
      restarted <= str_restart;
    end
  end

  // Play the script, one S line per clock
  initial begin
    int fd;
    int code;
    int count;
    int value[5];
    logic [15:0] item_i;
    logic [15:0] item_q;
    int item_tag;
    int item_mid;
    int item_slip;
    int segments;
    string cmd;

    fd = $fopen("stim.txt", "r");
    if (fd == 0) begin
      fail("cannot open stim.txt");
    end
    out_fd = $fopen("out.txt", "w");
    if (out_fd == 0) begin
      fail("cannot open out.txt");
    end
    $display("bench: LANES=%0d, playing stim.txt", LANES);
    segments = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    forever begin
      code = $fscanf(fd, " %s", cmd);
      if (code != 1) begin
        fail("stimulus ended without E");
      end
      if (cmd == "E") begin
        break;
      end else if (cmd == "C") begin
        code = $fscanf(fd, " %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4]);
        if (code != 5) fail("bad C line");
        str_lock_span = value[0][3:0];
        str_lock_avg = value[1][2:0];
        str_lock_on = value[2][7:0];
        str_lock_off = value[3][7:0];
        str_open_loop = value[4][0];
      end else if (cmd == "R") begin
        // Mark the segment and pulse RESTART with no items
        $fwrite(out_fd, "R\n");
        segments++;
        $display("bench: segment %0d from clock %0d", segments, cycle);
        str_out_cnt = '0;
        str_restart = 1'b1;
        @(negedge clk);
        str_restart = 1'b0;
        @(negedge clk);
      end else if (cmd == "S") begin
        code = $fscanf(fd, " %d", count);
        if (code != 1) fail("bad S line");
        str_out_cnt = count[CNT_W-1:0];
        str_out_i = '0;
        str_out_q = '0;
        str_out_tag = '0;
        str_out_mid = '0;
        str_out_slip = '0;
        for (int lane = 0; lane < count; lane++) begin
          code = $fscanf(fd, " %h %h %d %d %d", item_i, item_q, item_tag, item_mid, item_slip);
          if (code != 5) fail("bad S lane");
          str_out_i[16*lane+:16] = item_i;
          str_out_q[16*lane+:16] = item_q;
          str_out_tag[lane] = item_tag[0];
          str_out_mid[lane] = item_mid[0];
          str_out_slip[2*lane+:2] = item_slip[1:0];
        end
        @(negedge clk);
      end else begin
        fail({"unknown stimulus command ", cmd});
      end
    end
    str_out_cnt = '0;
    repeat (4) @(negedge clk);
    $fclose(out_fd);
    $display("bench: %0d clocks, %0d segments", cycle, segments);
    $display("TEST PASSED");
    $finish;
  end

endmodule
