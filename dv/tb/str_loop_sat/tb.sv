// Timing loop filter driven to its clamps by a scripted item stream

module tb_str_loop_sat;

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
  logic [31:0] str_step_nom = 32'h4000_0000;
  logic [4:0] str_kp_shift = 5'd10;
  logic [4:0] str_ki_shift = 5'd20;
  logic [3:0] str_acq_kp = 4'd0;
  logic [3:0] str_acq_ki = 4'd0;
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
      .str_step_nom     (str_step_nom),
      .str_kp_shift     (str_kp_shift),
      .str_ki_shift     (str_ki_shift),
      .str_acq_kp       (str_acq_kp),
      .str_acq_ki       (str_acq_ki),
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

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS) begin
      fail("watchdog expired");
    end
  end

  // Play the stream, one S line per clock, and record the loop outputs before each line
  initial begin
    int fd;
    int out_fd;
    int code;
    int count;
    int value;
    int line = 0;
    int kp;
    int ki;
    int acq_kp;
    int acq_ki;
    logic [31:0] step;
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
      end else if (cmd == "G") begin
        code = $fscanf(fd, " %d %d %d %d %h", kp, ki, acq_kp, acq_ki, step);
        if (code != 5) fail("bad G line");
        str_kp_shift = kp[4:0];
        str_ki_shift = ki[4:0];
        str_acq_kp   = acq_kp[3:0];
        str_acq_ki   = acq_ki[3:0];
        str_step_nom = step;
        $display("bench: line %0d, shifts %0d and %0d, offsets %0d and %0d, STEP %h", line, kp, ki,
                 acq_kp, acq_ki, step);
        continue;
      end else if (cmd != "S") begin
        fail({"unknown stimulus command ", cmd});
      end
      if ($isunknown({str_kick, str_freq, str_step_now, str_error})) begin
        fail("unknown loop output");
      end
      $fwrite(out_fd, "O %0d %0d %0d %0d %0d\n", line, $signed(str_kick), $signed(str_freq),
              str_step_now, $signed(str_error));
      line++;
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
    $fclose(out_fd);
    $display("bench: %0d clocks played", line);
    $display("TEST PASSED");
    $finish;
  end

endmodule
