// Gardner detector on a scripted item stream

module tb_str_gardner;

  parameter integer LANES = 4;

  `include "pkd_defs.vh"

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer STEP_MUL_W = 33;
  localparam integer KICK_W = 29;
  localparam integer INJ_W = 8;
  localparam integer MAX_CLOCKS = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CNT_W-1:0] str_out_cnt = '0;
  logic [LANES*16-1:0] str_out_i = '0;
  logic [LANES*16-1:0] str_out_q = '0;
  logic [LANES-1:0] str_out_tag = '0;
  logic [LANES-1:0] str_out_mid = '0;
  logic [2*LANES-1:0] str_out_slip = '0;
  logic [LANES*STEP_MUL_W-1:0] str_nco_mult;
  logic signed [KICK_W-1:0] str_kick;
  logic str_mon_skip;
  logic str_mon_insert;
  logic str_mon_erase;
  logic [31:0] str_freq;
  logic [31:0] str_step_now;
  logic [15:0] str_monitor;
  logic [31:0] str_error;

  pkd_str_loop #(
      .LANES(LANES),
      .CNT_W(CNT_W),
      .STEP_MUL_W(STEP_MUL_W),
      .KICK_W(KICK_W),
      .INJ_W(INJ_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .str_restart      (1'b0),
      .str_step_nom     (32'h4000_0000),
      .str_kp_shift     (5'd10),
      .str_ki_shift     (5'd20),
      .str_acq_kp       (4'd0),
      .str_acq_ki       (4'd0),
      .str_track_kp     (4'd0),
      .str_track_ki     (4'd0),
      .str_open_loop    (1'b0),
      .str_mon_shift    (4'd8),
      .str_slip_thr     (8'd80),
      .str_erase_thr    (8'd0),
      .str_hold         (1'b0),
      .str_out_cnt      (str_out_cnt),
      .str_out_i        (str_out_i),
      .str_out_q        (str_out_q),
      .str_out_tag      (str_out_tag),
      .str_out_mid      (str_out_mid),
      .str_out_slip     (str_out_slip),
      .str_nco_cnt_s1   ({CNT_W{1'b0}}),
      .str_nco_kick_s1  ({(KICK_W + 3) {1'b0}}),
      .str_inj_next     ({INJ_W{1'b0}}),
      .str_inj_dir_next (1'b0),
      .str_inj_rate_next(2'd0),
      .str_nco_mult     (str_nco_mult),
      .str_kick         (str_kick),
      .str_mon_skip     (str_mon_skip),
      .str_mon_insert   (str_mon_insert),
      .str_mon_erase    (str_mon_erase),
      .str_lock         (1'b0),
      .str_freq         (str_freq),
      .str_step_now     (str_step_now),
      .str_monitor      (str_monitor),
      .str_error        (str_error)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int out_fd;
  int sums = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // Record every error sum the detector forms
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS) begin
      fail("watchdog expired");
    end
    if (rst_n && u_dut.str_err_any_g4) begin
      if ($isunknown(u_dut.str_err_g4)) begin
        fail("unknown error sum");
      end
      $fwrite(out_fd, "E %0d %0d\n", cycle, $signed(u_dut.str_err_g4));
      sums++;
    end
  end

  // Play the item stream, one line per clock
  initial begin
    int fd;
    int code;
    int count;
    int value;
    logic [15:0] item_i;
    logic [15:0] item_q;
    int item_tag;
    int item_mid;
    int item_slip;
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
      end else if (cmd != "S") begin
        fail({"unknown stimulus command ", cmd});
      end
      code = $fscanf(fd, " %d", value);
      if (code != 1) fail("bad S line");
      count = value;
      str_out_cnt = value[CNT_W-1:0];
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
    end
    str_out_cnt = '0;
    repeat (16) @(negedge clk);
    $fclose(out_fd);
    $display("bench: %0d clocks, %0d error sums", cycle, sums);
    $display("TEST PASSED");
    $finish;
  end

endmodule
