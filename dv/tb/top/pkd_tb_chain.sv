// Top-level chain bench run from a command file

module tb_top_chain #(
    parameter integer LANES = 1
);

  `include "../top/pkd_tb_top_env.svh"

  localparam logic [15:0] A_FSC_STATE = BASE_FSC + SEC_STAT + 16'h000;
  localparam logic [15:0] A_SEQ_STATUS = BASE_SEQ + SEC_STAT + 16'h000;
  localparam logic [15:0] A_SEQ_WINDOWS = BASE_SEQ + SEC_STAT + 16'h004;
  localparam logic [15:0] A_LOAD_ADDR = BASE_SPAD + SEC_CTL + 16'h000;
  localparam logic [15:0] A_LOAD_START = BASE_SPAD + SEC_CTL + 16'h004;
  localparam logic [15:0] A_SPAD_STATUS = BASE_SPAD + SEC_STAT + 16'h000;
  localparam int POLL_CLOCKS = 128;
  localparam int DRAIN_QUIET = 20000;
  // Reference schedule, 224 engine cycles for two batches of COLS windows
  localparam real CYCLES_PER_WINDOW = 224.0 / (2.0 * COLS);

  longint clock = 0;
  always @(posedge clk) clock <= clock + 1;

  // Measurement window and window-store fill
  longint mark_clock = 0;
  longint mark_symbols = 0;
  longint mark_frames = 0;
  logic [31:0] mark_windows = 0;
  int fill_peak = 0;
  int fill_size = 0;
  longint fill_polls = 0;

  // ADC clock that timed injections count from
  longint adc_base = 0;

  // Results of the last poll
  logic [31:0] last_status = 0;

  // Name a phase for the failure messages
  string phase = "start";
  int line_number = 0;

  // Result checks record a failure and go on, and any other failure inside a section skips the
  // rest of it, so one run reports every section
  bit lenient = 1'b0;
  bit in_section = 1'b0;
  bit skipping = 1'b0;
  int failures = 0;

  task automatic fail(input string what);
    if (lenient || in_section) begin
      $display("[chain] CHECK FAILED: line %0d (%s): %s", line_number, phase, what);
      failures++;
      if (!lenient) begin
        $display("[chain] rest of the section skipped");
        skipping = 1'b1;
      end
      return;
    end
    $display("TEST FAILED: line %0d (%s): %s", line_number, phase, what);
    $fatal(1, "chain");
  endtask

  // Poll the window-store fill and the lock levels
  task automatic poll();
    logic [31:0] value;
    reg_read(A_SEQ_STATUS, value);
    fill_polls++;
    if (int'(value[31:16]) > fill_peak) fill_peak = int'(value[31:16]);
    reg_read(A_STATUS, last_status);
  endtask

  // Wait some clocks, polling meanwhile
  task automatic wait_polled(input longint count);
    longint deadline;
    deadline = clock + count;
    while (clock < deadline) begin
      poll();
      if (clock < deadline) wait_clocks((deadline - clock < POLL_CLOCKS) ? int'(deadline - clock) : POLL_CLOCKS);
    end
  endtask

  // Load a bank and compare its result
  task automatic load_bank(input logic [31:0] base, input int bank, input int expected);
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
        fail($sformatf("load of bank %0d without result", bank));
        return;
      end
    end
    $display("[chain] bank %0d load result %0d after %0d clocks", bank, status[11:8], waited);
    if (int'(status[11:8]) != expected)
      fail($sformatf("LOAD_RESULT %0d, expected %0d", status[11:8], expected));
  endtask

  // Wait for timing and frame lock
  task automatic wait_lock(input int budget);
    longint start;
    start = clock;
    forever begin
      poll();
      if (last_status[1:0] == 2'b11) break;
      if (clock - start > budget) begin
        fail($sformatf("no lock after %0d clocks, STATUS 0x%08h", clock - start, last_status));
        return;
      end
      wait_clocks(POLL_CLOCKS);
    end
    $display("[chain] timing and frame lock after %0d clocks", clock - start);
  endtask

  // Wait for a number of checked frames, giving up once the ended stimulus has drained
  task automatic wait_frames(input int count, input int budget);
    longint start;
    longint quiet;
    start = clock;
    quiet = 0;
    while (u_fec.checked_frames < count) begin
      wait_polled(POLL_CLOCKS);
      if (!u_adc.running) quiet += POLL_CLOCKS;
      if (clock - start > budget || quiet > DRAIN_QUIET) begin
        fail($sformatf("%0d frames checked after %0d clocks, expected %0d", u_fec.checked_frames,
                       clock - start, count));
        return;
      end
    end
    $display("[chain] %0d frames checked after %0d clocks, %0d data symbols", u_fec.checked_frames,
             clock - start, u_fec.symbols);
  endtask

  // Poll a register deadline the masked value is zero or not
  task automatic wait_reg(input logic [15:0] addr, input logic [31:0] mask, input bit set,
                          input int budget);
    logic [31:0] value;
    longint start;
    start = clock;
    forever begin
      reg_read(addr, value);
      if (((value & mask) != 0) == set) break;
      if (clock - start > budget) begin
        fail($sformatf("0x%04h reads 0x%08h after %0d clocks, mask 0x%08h %s", addr, value,
                       clock - start, mask, set ? "set" : "clear"));
        return;
      end
      wait_clocks(8);
    end
    $display("[chain] 0x%04h & 0x%08h %s after %0d clocks (0x%08h)", addr, mask,
             set ? "set" : "clear", clock - start, value);
  endtask

  // Poll the frame unit deadline its last descriptor has a mode
  task automatic wait_mode(input int mode, input int budget);
    logic [31:0] value;
    longint start;
    start = clock;
    forever begin
      reg_read(A_FSC_STATE, value);
      if (int'(value[7:4]) == mode) break;
      if (clock - start > budget) begin
        fail($sformatf("frame unit never reported mode %0d", mode));
        return;
      end
      wait_clocks(8);
    end
    $display("[chain] frame unit decided mode %0d (frame %0d)", mode, value[31:16]);
  endtask

  // Compare a counter with a value or a sink figure
  task automatic check_counter(input int index, input string op, input longint value);
    logic [31:0] count;
    longint wanted;
    bit good;
    read_counter(index, count);
    wanted = value;
    case (op)
      "erased": wanted = u_fec.erased;
      "frames": wanted = u_fec.frames;
      "skipped": wanted = u_fec.frames_skipped;
      default: ;
    endcase
    case (op)
      "ge": good = longint'(count) >= wanted;
      "le": good = longint'(count) <= wanted;
      default: good = longint'(count) == wanted;
    endcase
    $display("[chain] counter %0d reads %0d (%s %0d)", index, count, op, wanted);
    if (!good) fail($sformatf("counter %0d reads %0d, expected %s %0d", index, count, op, wanted));
  endtask

  // Hard decisions, counts and erasures since the last expected file
  task automatic check_frames(input int limit_ppm, input longint erased_max);
    longint ppm;
    ppm = (u_fec.bits_checked == 0) ? 1000000 : (1000000 * u_fec.bit_errors) / u_fec.bits_checked;
    $display("[chain] %0d frames checked, %0d skipped, %0d bits, %0d wrong (%0d ppm, limit %0d)",
             u_fec.checked_frames, u_fec.frames_skipped, u_fec.bits_checked, u_fec.bit_errors, ppm,
             limit_ppm);
    $display("[chain] %0d symbols erased after the first frame, at most %0d allowed",
             u_fec.erased_late, erased_max);
    if (u_fec.bits_checked == 0) fail("no bits checked");
    if (ppm > limit_ppm) fail($sformatf("%0d ppm of hard decisions wrong", ppm));
    if (u_fec.erased_late > erased_max)
      fail($sformatf("%0d symbols erased after the first frame", u_fec.erased_late));
    if (u_fec.count_errors != 0 || u_fec.mode_errors != 0) fail("count or mode errors");
  endtask

  // Start a measurement window
  task automatic mark();
    reg_read(A_SEQ_WINDOWS, mark_windows);
    mark_clock = clock;
    mark_symbols = u_fec.symbols;
    mark_frames = u_fec.frames;
    fill_peak = 0;
    fill_polls = 0;
    u_fec.longest_run = 0;
    u_fec.low_clocks = 0;
    u_fec.clocks = 0;
    u_fec.first_run = u_fec.tracked;
  endtask

  // Print the figures measured since the mark
  task automatic report(input int frame_len);
    logic [31:0] windows;
    longint span;
    real rate;
    real busy;
    reg_read(A_SEQ_WINDOWS, windows);
    span = clock - mark_clock;
    rate = real'(u_fec.symbols - mark_symbols) / real'(span);
    busy = real'(windows - mark_windows) * CYCLES_PER_WINDOW / real'(span);
    $display("[chain] measured over %0d clocks: %0d frames, %0d channel symbols", span,
             u_fec.frames - mark_frames, (u_fec.frames - mark_frames) * frame_len);
    $display("[chain] data symbols per clock at the LLR port %.4f", rate);
    $display("[chain] peak window-store fill %0d of %0d T/2 samples (%0d polls)", fill_peak,
             fill_size, fill_polls);
    $display("[chain] windows issued %0d, %.4f per clock; engine busy from the reference schedule %.3f",
             windows - mark_windows, real'(windows - mark_windows) / real'(span), busy);
    $display("[chain] tready low %0d of %0d clocks (%.2f%%), longest run %0d clocks",
             u_fec.low_clocks, u_fec.clocks,
             100.0 * real'(u_fec.low_clocks) / real'((u_fec.clocks == 0) ? 1 : u_fec.clocks),
             u_fec.longest_run);
  endtask

  // Run one command line
  task automatic run_line(input string text);
    string word;
    string name;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] value;
    int n;
    int m;
    int got;
    got = $sscanf(text, "%s", word);
    if (got != 1 || word.substr(0, 0) == "#") return;
    if (skipping && word != "section") return;
    case (word)
      "section": begin
        void'($sscanf(text, "%s %s", word, name));
        in_section = 1'b1;
        skipping = 1'b0;
        $display("[chain] section %s", name);
      end
      "say": $display("[chain] %s", text.substr(4, text.len() - 1));
      "phase": begin
        void'($sscanf(text, "%s %s", word, name));
        phase = name;
      end
      "budget": begin
        void'($sscanf(text, "%s %d", word, n));
        u_watchdog.arm(phase, n);
      end
      "reset": begin
        rst_n <= 1'b0;
        axil_idle();
        wait_clocks(2);
        expect_reset_idle(16, phase);
        u_adc.stop();
        rst_n <= 1'b1;
        wait_clocks(4);
      end
      "wr": begin
        if ($sscanf(text, "%s %h %h", word, a, b) != 3) fail("bad wr line");
        reg_write(a[15:0], b);
      end
      "rmw": begin
        if ($sscanf(text, "%s %h %h %h", word, a, b, c) != 4) fail("bad rmw line");
        reg_read(a[15:0], value);
        reg_write(a[15:0], (value & ~b) | (c & b));
      end
      "expect": begin
        if ($sscanf(text, "%s %h %h %h", word, a, b, c) != 4) fail("bad expect line");
        axil_expect(a[15:0], b, c, phase);
      end
      "commit": begin
        if ($sscanf(text, "%s %h %d", word, a, n) != 3) fail("bad commit line");
        commit_groups(a[2:0], n, m);
        $display("[chain] commit of groups %b took %0d clocks", a[2:0], m);
      end
      "waitclr", "waitset": begin
        if ($sscanf(text, "%s %h %h %d", word, a, b, n) != 4) fail("bad wait line");
        wait_reg(a[15:0], b, word == "waitset", n);
      end
      "mem": begin
        void'($sscanf(text, "%s %s", word, name));
        u_mem.load(name);
        u_mem.set_timing(4, 60, 60, 75);
      end
      "load": begin
        if ($sscanf(text, "%s %h %d %d", word, a, n, m) != 4) fail("bad load line");
        load_bank(a, n, m);
      end
      "bp": begin
        got = $sscanf(text, "%s %d %d %d", word, n, m, a);
        if (got == 4 && a != 0) u_fec.set_backpressure_tracked(n, m);
        else u_fec.set_backpressure(n, m);
      end
      "hold": begin
        void'($sscanf(text, "%s %d", word, n));
        u_fec.hold(n);
        $display("[chain] tready held low for %0d clocks", n);
      end
      "fec": begin
        void'($sscanf(text, "%s %s %d", word, name, n));
        u_fec.load(name);
        u_fec.resync();
        u_fec.clear_results();
        u_fec.max_skip = n;
      end
      "dump": begin
        void'($sscanf(text, "%s %s", word, name));
        if (u_fec.dump_file != 0) $fclose(u_fec.dump_file);
        u_fec.dump_file = $fopen(name, "w");
        if (u_fec.dump_file == 0) fail("cannot open the frame dump");
      end
      "play": begin
        void'($sscanf(text, "%s %s", word, name));
        u_adc.play(name, 1'b0, 0);
      end
      "lock": begin
        void'($sscanf(text, "%s %d", word, n));
        wait_lock(n);
      end
      "frames": begin
        void'($sscanf(text, "%s %d %d", word, n, m));
        wait_frames(n, m);
      end
      "wait": begin
        void'($sscanf(text, "%s %d", word, n));
        wait_polled(n);
      end
      "drain": begin
        void'($sscanf(text, "%s %d", word, n));
        while (u_adc.running) wait_polled(POLL_CLOCKS);
        wait_polled(n);
      end
      "mode": begin
        void'($sscanf(text, "%s %d %d", word, n, m));
        wait_mode(n, m);
      end
      "fillsize": void'($sscanf(text, "%s %d", word, fill_size));
      "adcbase": adc_base = u_adc.clocks_sent;
      "adcat": begin
        void'($sscanf(text, "%s %d", word, n));
        while (u_adc.clocks_sent < adc_base + n) begin
          if (!u_adc.running) begin
            fail("ADC vectors ended before the requested clock");
            break;
          end
          @(posedge clk);
        end
      end
      "clear": begin
        void'($sscanf(text, "%s %d", word, n));
        reg_write(BASE_CNT + 16'(4 * n), 32'd0);
      end
      "mark": mark();
      "report": begin
        void'($sscanf(text, "%s %d", word, n));
        report(n);
      end
      "counter": begin
        if ($sscanf(text, "%s %d %s %d", word, n, name, m) != 4) fail("bad counter line");
        lenient = 1'b1;
        check_counter(n, name, m);
        lenient = 1'b0;
      end
      "check": begin
        void'($sscanf(text, "%s %d %d", word, n, m));
        lenient = 1'b1;
        check_frames(n, m);
        lenient = 1'b0;
      end
      "cleantail": begin
        void'($sscanf(text, "%s %d", word, n));
        $display("[chain] last %0d checked frames clean, %0d needed", u_fec.clean_run, n);
        lenient = 1'b1;
        if (u_fec.clean_run < n) fail("erasures in the last frames");
        lenient = 1'b0;
      end
      "locked": begin
        poll();
        if (last_status[1:0] != 2'b11) fail($sformatf("lock lost, STATUS 0x%08h", last_status));
      end
      default: fail($sformatf("unknown command '%s'", word));
    endcase
  endtask

  initial begin
    int file;
    string text;
    file = $fopen("script.txt", "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open script.txt");
      $fatal(1, "script");
    end
    axil_idle();
    u_watchdog.arm("reset", 100000);
    while (!$feof(file)) begin
      text = "";
      if ($fgets(text, file) == 0) break;
      line_number++;
      while (text.len() > 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == "\r"))
        text = text.substr(0, text.len() - 2);
      if (text.len() == 0) continue;
      run_line(text);
    end
    $fclose(file);
    if (u_fec.dump_file != 0) $fclose(u_fec.dump_file);
    $display("[chain] %0d LLR beats, longest tready-low run %0d clocks", u_fec.beats,
             u_fec.longest_run);
    if (failures != 0) begin
      $display("TEST FAILED: %0d checks failed", failures);
      $fatal(1, "chain");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
