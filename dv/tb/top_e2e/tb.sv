// Top-level end-to-end test, QPSK through a one-layer network

module tb_top_e2e #(
    parameter integer LANES = 1
);

  `include "../top/pkd_tb_top_env.svh"

  // Unit registers used here
  localparam logic [15:0] A_STR_STEP = BASE_STR + 16'h000;
  localparam logic [15:0] A_STR_WORD1 = BASE_STR + 16'h004;
  localparam logic [15:0] A_MF_COEF_ADDR = BASE_MF + SEC_CTL + 16'h000;
  localparam logic [15:0] A_MF_COEF_DATA = BASE_MF + SEC_CTL + 16'h004;
  localparam logic [15:0] A_MF_STATUS = BASE_MF + SEC_STAT + 16'h000;
  localparam logic [15:0] A_FSC_LAYOUT = BASE_FSC + 16'h014;
  localparam logic [15:0] A_FSC_SPACING = BASE_FSC + 16'h018;
  localparam logic [15:0] A_FSC_CARRIER = BASE_FSC + 16'h024;
  localparam logic [15:0] A_FSC_STATE = BASE_FSC + SEC_STAT + 16'h000;
  localparam logic [15:0] A_SEQ_WORD0 = BASE_SEQ + 16'h000;
  localparam logic [15:0] A_SEQ_CTL = BASE_SEQ + SEC_CTL + 16'h000;
  localparam logic [15:0] A_LOAD_ADDR = BASE_SPAD + SEC_CTL + 16'h000;
  localparam logic [15:0] A_LOAD_START = BASE_SPAD + SEC_CTL + 16'h004;
  localparam logic [15:0] A_SPAD_STATUS = BASE_SPAD + SEC_STAT + 16'h000;
  localparam int FRAME_LEN = 512;
  localparam int PILOT_LEN = 16;
  localparam int PILOT_SPACING = 128;
  localparam int QSHIFT = 7;
  localparam int KI_SHIFT = 21;
  localparam int LOAD_OK = 1;
  localparam int LOAD_READ_ERROR = 2;
  localparam int LOAD_REFUSED_PRIMARY = 5;

  // Generated settings
  logic [31:0] image_base;
  logic [31:0] bad_base;
  logic [31:0] str_step;
  logic [31:0] bad_lo;
  logic [31:0] bad_hi;
  logic [31:0] str_recip;
  logic [31:0] coef[256];
  int limit_ppm[2];

  logic [31:0] value;
  int clocks;
  string error;

  // Read the generator's settings
  task automatic read_settings();
    int file;
    file = $fopen("config.txt", "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open config.txt");
      $fatal(1, "config");
    end
    void'($fscanf(file, "%h %h %h\n", image_base, bad_base, str_step));
    void'($fscanf(file, "%h %h\n", bad_lo, bad_hi));
    void'($fscanf(file, "%h\n", str_recip));
    for (int m = 0; m < 256; m++) begin
      if ($fscanf(file, "%h\n", coef[m]) != 1) begin
        $display("TEST FAILED: config.txt holds only %0d coefficients", m);
        $fatal(1, "config");
      end
    end
    $fclose(file);
    file = $fopen("limits.txt", "r");
    if (file == 0 || $fscanf(file, "%d %d\n", limit_ppm[0], limit_ppm[1]) != 2) begin
      $display("TEST FAILED: cannot read limits.txt");
      $fatal(1, "limits");
    end
    $fclose(file);
  endtask

  // Load a bank and wait for the result
  task automatic load_bank(input logic [31:0] base, input int bank, input int expected,
                           input string what);
    logic [31:0] status;
    int waited;
    reg_write(A_LOAD_ADDR, base);
    reg_write(A_LOAD_START, 32'h0000_0100 | 32'(bank));
    waited = 0;
    forever begin
      wait_clocks(16);
      waited += 16;
      reg_read(A_SPAD_STATUS, status);
      if (!status[4] && status[11:8] != 4'd0) break;
      if (waited > 40000) begin
        $display("TEST FAILED: %s: load of bank %0d still busy or without result after %0d clocks",
                 what, bank, waited);
        $fatal(1, "load");
      end
    end
    $display("[e2e] %s: bank %0d load result %0d after %0d clocks, BANK_VALID %b", what, bank,
             status[11:8], waited, status[1:0]);
    // A refused request is no load, so LOAD_TARGET keeps the bank of the last load
    if (int'(status[11:8]) != expected ||
        (expected != LOAD_REFUSED_PRIMARY && status[5] !== 1'(bank))) begin
      $display("TEST FAILED: %s: LOAD_RESULT %0d target %0d, expected %0d target %0d", what,
               status[11:8], status[5], expected, bank);
      $fatal(1, "load result");
    end
  endtask

  // Configure every group and load both banks
  task automatic configure();
    logic [31:0] word;
    u_watchdog.arm("configure", 200000);
    $display("[e2e] FRONT group: timing step and gain, filter coefficients");
    reg_write(A_STR_STEP, str_step);
    reg_read(A_STR_WORD1, word);
    reg_write(A_STR_WORD1, {word[31:26], 5'(KI_SHIFT), word[20:16], str_recip[15:0]});
    reg_write(A_MF_COEF_ADDR, 32'h0);
    for (int m = 0; m < 256; m++) reg_write(A_MF_COEF_DATA, coef[m]);
    commit_groups(3'b001, 4000, clocks);
    axil_expect(A_MF_STATUS, 32'h1, 32'h5, "filter PAGE after the coefficient swap");

    $display("[e2e] FRAME group: frame layout, pilot power shift");
    reg_write(A_FSC_LAYOUT, 32'(FRAME_LEN) | (32'(PILOT_LEN) << 16));
    reg_write(A_FSC_SPACING, 32'(PILOT_SPACING));
    reg_read(A_FSC_CARRIER, word);
    reg_write(A_FSC_CARRIER, {word[31:28], 4'(QSHIFT), word[23:0]});
    commit_groups(3'b010, 4000, clocks);

    $display("[e2e] SEQ group: quantization shift");
    reg_write(A_SEQ_WORD0, 32'h30FF_0020 | 32'(QSHIFT));
    commit_groups(3'b100, 4000, clocks);
    axil_expect(A_CST, 32'h0, 32'h000F_FF00, "no commit refused");

    // Bank 1 first, because a load of the primary bank is refused
    $display("[e2e] bank loads through the AXI4 manager");
    u_mem.clear_errors();
    u_mem.add_error(bad_lo, bad_hi, 2'b10);
    load_bank(bad_base, 1, LOAD_READ_ERROR, "image under SLVERR");
    axil_expect(A_STATUS, 32'h0, 32'h18, "BANK_VALID after the read error");
    load_bank(image_base, 1, LOAD_OK, "clean image");
    reg_write(A_SEQ_CTL, 32'h3);
    load_bank(image_base, 0, LOAD_OK, "clean image");
    load_bank(image_base, 1, LOAD_REFUSED_PRIMARY, "primary bank");
    axil_expect(A_STATUS, 32'h18, 32'h38, "both banks valid, no load busy");
    axil_expect(BASE_CNT + 16'(4 * PKD_CNT_LOAD_DONE), 32'd2, 32'hFFFF_FFFF, "LOAD_DONE");
    axil_expect(BASE_CNT + 16'(4 * PKD_CNT_LOAD_ERR), 32'd1, 32'hFFFF_FFFF, "LOAD_ERR");
    axil_expect(BASE_CNT + 16'(4 * PKD_CNT_LOAD_REFUSED), 32'd1, 32'hFFFF_FFFF, "LOAD_REFUSED");
    $display("[e2e] memory served %0d read bursts, %0d error beats, peak %0d outstanding",
             u_mem.read_bursts, u_mem.error_beats, u_mem.peak_reads);
  endtask

  // Wait for a number of checked frames, with the chain locked meanwhile
  task automatic wait_frames(input int frames, input int budget, input string what);
    int waited;
    int drained;
    waited  = 0;
    drained = 0;
    while (u_fec.checked_frames < frames) begin
      wait_clocks(256);
      waited += 256;
      if (!u_adc.running) drained += 256;
      // Give up once the chain has had time to drain the ended stimulus
      if (waited > budget || drained > 20000) begin
        $display("TEST FAILED: %s: %0d frames checked after %0d clocks, expected %0d", what,
                 u_fec.checked_frames, waited, frames);
        $fatal(1, "frames");
      end
    end
    reg_read(A_STATUS, value);
    $display("[e2e] %s: %0d frames checked, STATUS 0x%08h", what, u_fec.checked_frames, value);
    if (value[1:0] != 2'b11) begin
      $display("TEST FAILED: %s: STATUS 0x%08h, timing and frame lock expected", what, value);
      $fatal(1, "lock");
    end
    axil_expect(A_FSC_STATE, 32'h2, 32'h3, "frame sync STATE lock");
  endtask

  // Hard decisions, erasures and counters of a channel
  task automatic check_channel(input int index, input string what);
    longint ppm;
    longint bits;
    longint errors;
    bits = u_fec.all_bits();
    errors = u_fec.all_errors();
    u_fec.report_tail();
    ppm = (bits == 0) ? 1000000 : (1000000 * errors) / bits;
    $display("[e2e] %s: %0d frames, %0d bits checked, %0d wrong (%0d ppm, limit %0d), %0d erased",
             what, u_fec.checked_frames, bits, errors, ppm, limit_ppm[index], u_fec.erased);
    if (ppm > limit_ppm[index]) begin
      $display("TEST FAILED: %s: %0d ppm of hard decisions wrong, limit %0d", what, ppm,
               limit_ppm[index]);
      $fatal(1, "ber");
    end
    if (u_fec.late_erasures() != 0) begin
      $display("TEST FAILED: %s: %0d erased symbols after the first frame", what,
               u_fec.late_erasures());
      $fatal(1, "erasures");
    end
    read_counter(PKD_CNT_FRAME_LOST, value);
    if (before_stops(PKD_CNT_FRAME_LOST, value) != 0) begin
      $display("TEST FAILED: %s: FRAME_LOST %0d, %0d of them before the input stop", what, value,
               before_stops(PKD_CNT_FRAME_LOST, value));
      $fatal(1, "lost counter");
    end
    read_counter(PKD_CNT_FRAME_LOCK, value);
    if (value == 0) begin
      $display("TEST FAILED: %s: FRAME_LOCK counter is 0", what);
      $fatal(1, "lock counter");
    end
  endtask

  // Frame and erasure counters against the sink once the stream is quiet
  task automatic check_counters(input string what);
    read_counter(PKD_CNT_FRAME_OUT, value);
    if (longint'(value) != u_fec.frames) begin
      $display("TEST FAILED: %s: FRAME_OUT %0d, the sink took %0d frames", what, value,
               u_fec.frames);
      $fatal(1, "frame counter");
    end
    read_counter(PKD_CNT_ERASED_SYM, value);
    if (longint'(value) != u_fec.erased) begin
      $display("TEST FAILED: %s: ERASED_SYM %0d, the sink saw %0d", what, value, u_fec.erased);
      $fatal(1, "erasure counter");
    end
  endtask

  initial begin
    read_settings();
    u_mem.load("mem.hex");
    u_mem.set_timing(4, 60, 60, 75);
    u_fec.set_backpressure(100, 512);

    // Power-up reset
    u_watchdog.arm("reset", 2000);
    $display("[e2e] LANES=%0d: reset", LANES);
    axil_idle();
    rst_n <= 1'b0;
    wait_clocks(2);
    expect_reset_idle(16, "at power-up");
    rst_n <= 1'b1;
    wait_clocks(4);
    configure();

    // Clean channel, reset asserted while its LLRs stream
    u_watchdog.arm("clean channel", 400000);
    $display("[e2e] clean channel");
    u_fec.load("expected_clean.txt");
    u_fec.resync();
    u_adc.play("adc_clean.hex", 1'b0, 0);
    wait_frames(4, 300000, "clean channel");
    check_channel(0, "clean channel");
    @(posedge clk iff (m_axis_llr_tvalid && !m_axis_llr_tlast));
    $display("[e2e] reset under traffic");
    rst_n <= 1'b0;
    axil_idle();
    wait_clocks(2);
    expect_reset_idle(16, "under traffic");
    u_adc.stop();
    rst_n <= 1'b1;
    wait_clocks(4);
    axil_expect(A_STATUS, 32'h0, 32'h7B, "STATUS after reset under traffic");
    configure();

    // Moderate SNR with frequency and timing offsets
    u_watchdog.arm("noisy channel", 400000);
    $display("[e2e] moderate-SNR channel with frequency and timing offsets");
    u_fec.load("expected_noisy.txt");
    u_fec.resync();
    u_fec.beats = 0;
    u_fec.frames = 0;
    u_fec.erased = 0;
    u_fec.bit_errors = 0;
    u_fec.bits_checked = 0;
    u_fec.erased_late = 0;
    u_adc.play("adc_noisy.hex", 1'b0, 0);
    play_snapshot();
    wait_frames(5, 300000, "noisy channel");
    wait (!u_adc.running);
    stop_snapshot(1'b1, error);
    if (error == "") begin
      wait_clocks(8000);
      stop_check(40000, error);
    end
    if (error != "") begin
      $display("TEST FAILED: noisy channel: %s", error);
      $fatal(1, "input stop");
    end
    check_channel(1, "noisy channel");
    check_counters("noisy channel");

    $display("[e2e] %0d LLR beats, longest tready-low run %0d clocks, %0d of %0d clocks low",
             u_fec.beats, u_fec.longest_run, u_fec.low_clocks, u_fec.clocks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
