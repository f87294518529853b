// Top-level script player with a capture-ring reader and a chain dialect

module tb_cap_player #(
    parameter integer LANES = 1
);

  `include "../top/pkd_tb_top_env.svh"

  localparam logic [15:0] A_SPAD_LOAD_ADDR = BASE_SPAD + SEC_CTL + 16'h000;
  localparam logic [15:0] A_SPAD_LOAD_START = BASE_SPAD + SEC_CTL + 16'h004;
  localparam logic [15:0] A_SPAD_CAP_RD = BASE_SPAD + SEC_CTL + 16'h008;
  localparam logic [15:0] A_SPAD_STATUS = BASE_SPAD + SEC_STAT + 16'h000;
  localparam logic [15:0] A_SPAD_CAP_PTR = BASE_SPAD + SEC_STAT + 16'h004;
  localparam logic [15:0] A_SEQ_STATUS = BASE_SEQ + SEC_STAT + 16'h000;
  localparam int SRC_BUSY_BIT = 14;
  localparam int BEAT_BYTES = PKD_MAXI_DATA_W / 8;
  localparam int RESET_CHECKED = 8;
  // The script paused the input, so idle events can come before the end of the file
  bit paused = 1'b0;

  // Counter words the checks name, INPUT_IDLE included, which reads 0 where the block lacks it
  localparam int COUNTER_WORDS = 29;
  // Clocks from the start of the stop check to the idle flush and an idle sequencer
  localparam int STOP_BUDGET = 40000;

  int trace;
  int poll_period = 0;
  logic [15:0] poll_extra[$];
  longint poll_next = 0;
  longint clock = 0;
  longint beats_logged = 0;
  string phase = "start";

  // Run options
  int reset_clocks = 10;
  int commit_budget = 200000;
  longint watchdog_margin = 200000;

  always @(posedge clk) clock <= clock + 1;

  // Scripts in the chain dialect check their results in the bench
  bit chain_mode = 1'b0;

  // Result checks of the chain dialect record a failure and go on, and any other failure inside
  // a section skips the rest of it, so one run reports every section
  bit lenient = 1'b0;
  bit in_section = 1'b0;
  bit skipping = 1'b0;
  int failures = 0;
  int chain_line = 0;

  task automatic fail(input string what);
    if (!chain_mode) begin
      $display("TEST FAILED: %s: %s (clock %0d)", phase, what, clock);
      $fatal(1, "player");
    end else if (lenient || in_section) begin
      $display("[chain] CHECK FAILED: line %0d (%s): %s", chain_line, phase, what);
      failures++;
      if (!lenient) begin
        $display("[chain] rest of the section skipped");
        skipping = 1'b1;
      end
    end else begin
      $display("TEST FAILED: line %0d (%s): %s", chain_line, phase, what);
      $fatal(1, "chain");
    end
  endtask

  // Log every LLR beat
  always @(posedge clk) begin
    if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready && trace != 0) begin
      $fdisplay(trace, "B %0d %0d %h %h %0d", clock, u_adc.clocks_sent, m_axis_llr_tuser,
                m_axis_llr_tdata, m_axis_llr_tlast);
      beats_logged++;
    end
  end

  // Check every capture write burst as it is taken
  longint write_beats_seen = 0;
  int write_left = 0;
  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready) begin
      longint first;
      longint last;
      first = longint'(m_axi_awaddr);
      last  = first + BEAT_BYTES * (longint'(m_axi_awlen) + 1) - 1;
      if (trace != 0)
        $fdisplay(trace, "A %0d %0d %h %0d", clock, m_axi_awid, m_axi_awaddr, m_axi_awlen);
      if (m_axi_awid != PKD_MAXI_ID_W'(1)) fail($sformatf("write burst on ID %0d", m_axi_awid));
      if (m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01)
        fail($sformatf("write burst size %0d type %0d", m_axi_awsize, m_axi_awburst));
      if (m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000)
        fail($sformatf("write burst cache %b prot %b", m_axi_awcache, m_axi_awprot));
      if ((first >> 12) != (last >> 12))
        fail($sformatf(
             "write burst at 0x%08h of %0d beats crosses 4 KB", m_axi_awaddr, m_axi_awlen + 1));
    end
    if (rst_n && m_axi_wvalid && m_axi_wready) begin
      write_beats_seen++;
      if (m_axi_wstrb != '1) fail($sformatf("write beat with strobes %h", m_axi_wstrb));
    end
  end

  // Capture ring reader: consumes published records and advances CAP_RD
  bit cap_on = 1'b0;
  bit cap_hold = 1'b0;
  longint cap_base = 0;
  longint cap_size = 0;
  longint cap_len = 0;
  longint cap_rd = 0;
  longint cap_records = 0;

  task automatic cap_service();
    logic [31:0] value;
    longint at;
    longint steps;
    string text;
    if (!cap_on || cap_hold) return;
    reg_read(A_SPAD_CAP_PTR, value);
    if (longint'(value) >= cap_size) fail($sformatf("CAP_PTR 0x%08h outside the ring", value));
    steps = 0;
    while (cap_rd != longint'(value)) begin
      // Stop reading when the ring rule never reaches CAP_PTR, and leave the verdict to the check
      if (steps > cap_size / cap_len) begin
        $display("[player] ring reader stopped: CAP_PTR %0d is not reached from CAP_RD %0d", value,
                 cap_rd);
        $fdisplay(trace, "M %0d reader stopped at CAP_PTR %0d CAP_RD %0d", clock, value, cap_rd);
        cap_on = 1'b0;
        return;
      end
      steps++;
      at   = (cap_rd + cap_len > cap_size) ? 0 : cap_rd;
      text = "";
      for (longint b = 0; b < cap_len / BEAT_BYTES; b++) begin
        longint index;
        logic [127:0] word;
        index = (cap_base + at) / BEAT_BYTES + b;
        word  = u_mem.mem.exists(index) ? u_mem.mem[index] : '0;
        text  = {text, $sformatf("%032h", word)};
      end
      $fdisplay(trace, "C %0d %0d %s", clock, at, text);
      cap_records++;
      cap_rd = (at + cap_len) % cap_size;
    end
    reg_write(A_SPAD_CAP_RD, 32'(cap_rd));
  endtask

  // Read STATUS and the watched registers, then serve the ring, when a poll is due
  task automatic poll_status();
    logic [31:0] value;
    string line;
    if (poll_period == 0 || clock < poll_next) return;
    poll_next = clock + poll_period;
    reg_read(A_STATUS, value);
    line = $sformatf("S %0d %0d %h", clock, u_adc.clocks_sent, value);
    foreach (poll_extra[k]) begin
      reg_read(poll_extra[k], value);
      line = {line, $sformatf(" %h", value)};
    end
    $fdisplay(trace, "%s", line);
    cap_service();
  endtask

  task automatic wait_polled(input longint clocks);
    longint finish;
    finish = clock + clocks;
    while (clock < finish) begin
      poll_status();
      @(posedge clk);
    end
  endtask

  // Load a bank and compare its result
  task automatic load_bank(input logic [31:0] base, input int bank, input int expected);
    logic [31:0] status;
    int waited;
    reg_write(A_SPAD_LOAD_ADDR, base);
    reg_write(A_SPAD_LOAD_START, 32'h0000_0100 | 32'(bank));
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
    if (chain_mode)
      $display("[chain] bank %0d load result %0d after %0d clocks", bank, status[11:8], waited);
    else $display("[player] bank %0d load result %0d after %0d clocks", bank, status[11:8], waited);
    if (int'(status[11:8]) != expected)
      fail($sformatf(
           "load of bank %0d gave LOAD_RESULT %0d, expected %0d", bank, status[11:8], expected));
  endtask

  // Wait until a status bit reads a value, polling meanwhile, with a gap between the reads
  task automatic wait_bit(input logic [15:0] addr, input int bit_index, input logic level,
                          input longint budget, input string what, input int gap = 64);
    logic [31:0] value;
    longint start;
    start = clock;
    forever begin
      reg_read(addr, value);
      if (value[bit_index] === level) break;
      if (clock - start > budget)
        fail($sformatf("%s: bit %0d of 0x%04h not %0d", what, bit_index, addr, level));
      wait_polled(gap);
    end
    $display("[player] %s after %0d clocks", what, clock - start);
  endtask

  // Wait as above, but note a bit that never reads the value and go on, so the script can read
  // the state it was left in
  task automatic wait_bit_soft(input logic [15:0] addr, input int bit_index, input logic level,
                               input longint budget, input string what);
    logic [31:0] value;
    longint start;
    start = clock;
    forever begin
      reg_read(addr, value);
      if (value[bit_index] === level) begin
        $display("[player] %s after %0d clocks", what, clock - start);
        $fdisplay(trace, "M %0d wait %s done %0d", clock, what, clock - start);
        return;
      end
      if (clock - start > budget) begin
        $display("[player] %s: bit %0d of 0x%04h still not %0d after %0d clocks", what, bit_index,
                 addr, level, clock - start);
        $fdisplay(trace, "M %0d wait %s open %0d", clock, what, clock - start);
        return;
      end
      wait_polled(64);
    end
  endtask

  // Run the script line by line
  task automatic run_script(input string path);
    int file;
    int line_number;
    string line;
    string command;
    string name;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] value;
    longint count;
    int clocks;
    bit ended;
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    line_number = 0;
    ended = 1'b0;
    while (!ended && $fgets(
        line, file
    ) > 0) begin
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", command));
      case (command)
        "write": begin
          void'($sscanf(line, "%s %h %h", command, a, b));
          reg_write(a[15:0], b);
        end
        "access_write": begin
          logic [1:0] resp;
          name = "";
          void'($sscanf(line, "%s %h %h %h %s", command, a, b, c, name));
          axil_write(a[15:0], b, c[3:0], resp);
          $fdisplay(trace, "X %0d w %h %h %h %0d %0d %s", clock, a[15:0], b, c[3:0], resp, irq,
                    name);
        end
        "access_read": begin
          logic [1:0] resp;
          name = "";
          void'($sscanf(line, "%s %h %s", command, a, name));
          axil_read(a[15:0], value, resp);
          $fdisplay(trace, "X %0d r %h %h f %0d %0d %s", clock, a[15:0], value, resp, irq, name);
        end
        "modify": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          reg_read(a[15:0], value);
          reg_write(a[15:0], (value & ~b) | (c & b));
        end
        "expect": begin
          if ($sscanf(line, "%s %h %h %h %s", command, a, b, c, name) < 5) name = "script";
          axil_expect(a[15:0], b, c, name);
        end
        "read": begin
          name = "";
          void'($sscanf(line, "%s %h %s", command, a, name));
          reg_read(a[15:0], value);
          if (name == "")
            $fdisplay(trace, "R %0d %0d %h %h", clock, u_adc.clocks_sent, a[15:0], value);
          else
            $fdisplay(trace, "R %0d %0d %h %h %s", clock, u_adc.clocks_sent, a[15:0], value, name);
        end
        "commit": begin
          void'($sscanf(line, "%s %h", command, a));
          commit_groups(a[2:0], commit_budget, clocks);
        end
        "load": begin
          void'($sscanf(line, "%s %h %d %d", command, a, b, c));
          load_bank(a, int'(b), int'(c));
        end
        "memory": begin
          void'($sscanf(line, "%s %s", command, name));
          u_mem.load(name);
        end
        "expected": begin
          void'($sscanf(line, "%s %s", command, name));
          u_fec.load(name);
          u_fec.resync();
          u_fec.scoreboard = 1'b1;
        end
        "backpressure": begin
          void'($sscanf(line, "%s %d %d", command, a, b));
          u_fec.set_backpressure(int'(a), int'(b));
        end
        "hold": begin
          void'($sscanf(line, "%s %d", command, a));
          u_fec.hold(int'(a));
        end
        "memtiming": begin
          void'($sscanf(line, "%s %d %d %d", command, a, b, c));
          u_mem.set_timing(4, int'(a), int'(b), 75);
          u_mem.write_ready_percent = int'(c);
        end
        "writetiming": begin
          logic [31:0] d;
          logic [31:0] e;
          void'($sscanf(line, "%s %d %d %d %d %d", command, a, b, c, d, e));
          u_mem.aw_ready_percent = int'(a);
          u_mem.write_ready_percent = int'(b);
          u_mem.b_latency_min = int'(c);
          u_mem.b_latency_max = int'(d);
          u_mem.write_early = e[0];
        end
        "memstats": begin
          void'($sscanf(line, "%s %s", command, name));
          $display("[player] %s: %0d write bursts, %0d with data before the address, %0d %s %0d",
                   name, u_mem.write_bursts, u_mem.data_ahead_bursts, u_mem.data_first_bursts,
                   "of them closed before it, write data buffer peak", u_mem.peak_write_buffer);
          $fdisplay(trace, "W %0d %0d %0d %0d %0d %s", clock, u_mem.write_bursts,
                    u_mem.data_ahead_bursts, u_mem.data_first_bursts, u_mem.peak_write_buffer,
                    name);
        end
        "error": begin
          void'($sscanf(line, "%s %h %h %d", command, a, b, c));
          u_mem.add_error(a, b, c[1:0]);
        end
        "clear_errors": u_mem.clear_errors();
        "poll": begin
          void'($sscanf(line, "%s %d", command, a));
          poll_period = int'(a);
          poll_next   = clock;
        end
        "watch": begin
          void'($sscanf(line, "%s %h", command, a));
          poll_extra.push_back(a[15:0]);
        end
        "capture": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          cap_base = longint'(a);
          cap_size = longint'(b);
          cap_len  = longint'(c);
          cap_rd   = 0;
          cap_on   = (b != 0);
          $fdisplay(trace, "P %0d %0d %0d %0d", clock, cap_base, cap_size, cap_len);
        end
        "capture_hold": begin
          void'($sscanf(line, "%s %d", command, a));
          cap_hold = a[0];
          $fdisplay(trace, "H %0d %0d %0d", clock, cap_hold, cap_rd);
        end
        "serve": begin
          cap_service();
        end
        "play": begin
          void'($sscanf(line, "%s %s", command, name));
          $display("[player] playing %s from clock %0d", name, clock);
          u_adc.play(name, 1'b0, 0);
          $fdisplay(trace, "V %0d", clock);
          play_snapshot();
        end
        "stop": u_adc.stop();
        "pause": begin
          void'($sscanf(line, "%s %d", command, a));
          $fdisplay(trace, "M %0d pause %0d %0d", clock, u_adc.clocks_sent, a);
          u_adc.pause(int'(a));
          paused = 1'b1;
        end
        "at": begin
          void'($sscanf(line, "%s %d %s", command, count, name));
          phase = name;
          u_watchdog.arm(name, 4 * count + watchdog_margin);
          while (u_adc.running && u_adc.clocks_sent < count) begin
            poll_status();
            @(posedge clk);
          end
          if (u_adc.clocks_sent < count)
            fail($sformatf("the ADC file ended at clock %0d before %0d", u_adc.clocks_sent, count));
          $display("[player] %s at ADC clock %0d, %0d LLR beats, %0d records", name,
                   u_adc.clocks_sent, beats_logged, cap_records);
        end
        "wait": begin
          void'($sscanf(line, "%s %d", command, count));
          u_watchdog.arm("wait", count + watchdog_margin);
          wait_polled(count);
        end
        "wait_bit": begin
          void'($sscanf(line, "%s %h %d %d %d %s", command, a, b, c, count, name));
          phase = name;
          u_watchdog.arm(name, count + watchdog_margin);
          wait_bit(a[15:0], int'(b), c[0], count, name);
        end
        "wait_bit_fast": begin
          // Read back to back, so the next line runs within a few clocks of the change
          void'($sscanf(line, "%s %h %d %d %d %s", command, a, b, c, count, name));
          phase = name;
          u_watchdog.arm(name, count + watchdog_margin);
          wait_bit(a[15:0], int'(b), c[0], count, name, 0);
        end
        "wait_bit_soft": begin
          void'($sscanf(line, "%s %h %d %d %d %s", command, a, b, c, count, name));
          phase = name;
          u_watchdog.arm(name, count + watchdog_margin);
          wait_bit_soft(a[15:0], int'(b), c[0], count, name);
        end
        "require": begin
          // End the script here when the masked value differs, so a hung block is reported by
          // the post check with the reads taken so far
          void'($sscanf(line, "%s %h %h %h %s", command, a, b, c, name));
          reg_read(a[15:0], value);
          $fdisplay(trace, "R %0d %0d %h %h %s", clock, u_adc.clocks_sent, a[15:0], value, name);
          if ((value & b) != (c & b)) begin
            $display("[player] %s: 0x%04h reads 0x%08h, the script ends here", name, a[15:0],
                     value);
            $fdisplay(trace, "M %0d ended at %s", clock, name);
            ended = 1'b1;
          end
        end
        "drain": begin
          string error;
          void'($sscanf(line, "%s %d", command, count));
          u_watchdog.arm("drain", 8000000);
          while (u_adc.running) begin
            poll_status();
            @(posedge clk);
          end
          // A script that pauses the input checks its own idle events during the file
          stop_snapshot(!paused, error);
          if (error != "") fail(error);
          $display("[player] ADC file played, %0d clocks, draining %0d clocks", u_adc.clocks_sent,
                   count);
          wait_polled(count);
          stop_check(STOP_BUDGET, error);
          if (error != "") fail(error);
          $fdisplay(trace, "I %0d %0d %0d %0d %0d %0d", stop_clock, u_adc.clocks_sent, LANES,
                    stop_lost_rises, stop_idle_rises, clock);
        end
        "counters": begin
          name = "";
          void'($sscanf(line, "%s %s", command, name));
          for (int index = 0; index < COUNTER_WORDS; index++) begin
            read_counter(index, value);
            if (name == "") $fdisplay(trace, "K %0d %0d", index, value);
            else $fdisplay(trace, "K %0d %0d %s", index, value, name);
          end
        end
        "say": begin
          $display("[player] %s", line.substr(4, line.len() - 2));
          $fdisplay(trace, "M %0d %s", clock, line.substr(4, line.len() - 2));
        end
        "done": break;
        default: fail($sformatf("%s line %0d: unknown command '%s'", path, line_number, command));
      endcase
    end
    $fclose(file);
  endtask

  // Chain dialect
  localparam logic [15:0] A_FSC_STATE = BASE_FSC + SEC_STAT + 16'h000;
  localparam logic [15:0] A_SEQ_WINDOWS = BASE_SEQ + SEC_STAT + 16'h004;
  localparam int POLL_CLOCKS = 128;
  localparam int DRAIN_QUIET = 20000;
  // Reference schedule, 224 engine cycles for two batches of COLS windows
  localparam real CYCLES_PER_WINDOW = 224.0 / (2.0 * COLS);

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

  // Poll the window-store fill and the lock levels
  task automatic chain_poll();
    logic [31:0] value;
    reg_read(A_SEQ_STATUS, value);
    fill_polls++;
    if (int'(value[31:16]) > fill_peak) fill_peak = int'(value[31:16]);
    reg_read(A_STATUS, last_status);
  endtask

  // Wait some clocks, polling meanwhile
  task automatic chain_wait(input longint count);
    longint deadline;
    deadline = clock + count;
    while (clock < deadline) begin
      chain_poll();
      if (clock < deadline)
        wait_clocks((deadline - clock < POLL_CLOCKS) ? int'(deadline - clock) : POLL_CLOCKS);
    end
  endtask

  // Wait for timing and frame lock
  task automatic wait_lock(input int budget);
    longint start;
    start = clock;
    forever begin
      chain_poll();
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
      chain_wait(POLL_CLOCKS);
      if (!u_adc.running) quiet += POLL_CLOCKS;
      if (clock - start > budget || quiet > DRAIN_QUIET) begin
        fail($sformatf(
             "%0d frames checked after %0d clocks, expected %0d",
             u_fec.checked_frames,
             clock - start,
             count
             ));
        return;
      end
    end
    $display("[chain] %0d frames checked after %0d clocks, %0d data symbols", u_fec.checked_frames,
             clock - start, u_fec.symbols);
  endtask

  // Poll a register until the masked value is zero or not
  task automatic wait_reg(input logic [15:0] addr, input logic [31:0] mask, input bit set,
                          input int budget);
    logic [31:0] value;
    longint start;
    start = clock;
    forever begin
      reg_read(addr, value);
      if (((value & mask) != 0) == set) break;
      if (clock - start > budget) begin
        fail($sformatf(
             "0x%04h reads 0x%08h after %0d clocks, mask 0x%08h %s",
             addr,
             value,
             clock - start,
             mask,
             set ? "set" : "clear"
             ));
        return;
      end
      wait_clocks(8);
    end
    $display("[chain] 0x%04h & 0x%08h %s after %0d clocks (0x%08h)", addr, mask,
             set ? "set" : "clear", clock - start, value);
  endtask

  // Poll the frame unit until its last descriptor has a mode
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
    longint counted;
    longint wanted;
    bit good;
    read_counter(index, count);
    counted = before_stops(index, count);
    wanted = value;
    case (op)
      "erased":  wanted = u_fec.erased;
      "frames":  wanted = u_fec.frames;
      "skipped": wanted = u_fec.frames_skipped;
      default:   ;
    endcase
    case (op)
      "ge": good = counted >= wanted;
      "le": good = counted <= wanted;
      default: good = counted == wanted;
    endcase
    if (counted != longint'(count))
      $display("[chain] counter %0d reads %0d, %0d before the input stops (%s %0d)", index, count,
               counted, op, wanted);
    else $display("[chain] counter %0d reads %0d (%s %0d)", index, count, op, wanted);
    if (!good)
      fail($sformatf("counter %0d reads %0d, expected %s %0d", index, counted, op, wanted));
  endtask

  // Hard decisions, counts and erasures since the last expected file
  // The last frame after an input stop counts its unerased bits and the erasures before its
  // final erased run, which the idle flush leaves
  task automatic check_frames(input int limit_ppm, input longint erased_max);
    longint ppm;
    longint bits;
    longint errors;
    longint erased;
    bits = u_fec.all_bits();
    errors = u_fec.all_errors();
    erased = u_fec.late_erasures();
    u_fec.report_tail();
    ppm = (bits == 0) ? 1000000 : (1000000 * errors) / bits;
    $display("[chain] %0d frames checked, %0d skipped, %0d bits, %0d wrong (%0d ppm, limit %0d)",
             u_fec.checked_frames, u_fec.frames_skipped, bits, errors, ppm, limit_ppm);
    $display("[chain] %0d symbols erased after the first frame, at most %0d allowed", erased,
             erased_max);
    if (bits == 0) fail("no bits checked");
    if (ppm > limit_ppm) fail($sformatf("%0d ppm of hard decisions wrong", ppm));
    if (erased > erased_max) fail($sformatf("%0d symbols erased after the first frame", erased));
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
    $display(
        "[chain] windows issued %0d, %.4f per clock; engine busy from the reference schedule %.3f",
        windows - mark_windows, real'(windows - mark_windows) / real'(span), busy);
    $display("[chain] tready low %0d of %0d clocks (%.2f%%), longest run %0d clocks",
             u_fec.low_clocks, u_fec.clocks,
             100.0 * real'(u_fec.low_clocks) / real'((u_fec.clocks == 0) ? 1 : u_fec.clocks),
             u_fec.longest_run);
  endtask

  // Run one command line
  task automatic run_chain_line(input string text);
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
        skipping   = 1'b0;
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
        play_snapshot();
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
        chain_wait(n);
      end
      "drain": begin
        string error;
        void'($sscanf(text, "%s %d", word, n));
        while (u_adc.running) chain_wait(POLL_CLOCKS);
        lenient = 1'b1;
        stop_snapshot(1'b1, error);
        if (error != "") fail(error);
        chain_wait(n);
        stop_check(STOP_BUDGET, error);
        if (error != "") fail(error);
        lenient = 1'b0;
      end
      "mode": begin
        void'($sscanf(text, "%s %d %d", word, n, m));
        wait_mode(n, m);
      end
      "fillsize": void'($sscanf(text, "%s %d", word, fill_size));
      "adcbase": adc_base = u_adc.clocks_sent;
      "adcat": begin
        void'($sscanf(text, "%s %d", word, n));
        if (u_adc.clocks_sent > adc_base + n)
          fail($sformatf("ADC clock %0d already passed at %0d", n, u_adc.clocks_sent - adc_base));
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
        if (n == PKD_CNT_FRAME_LOST) stop_lost_rises = 0;
        if (n == PKD_CNT_INPUT_IDLE) stop_idle_rises = 0;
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
        chain_poll();
        if (last_status[1:0] != 2'b11) fail($sformatf("lock lost, STATUS 0x%08h", last_status));
      end
      default: fail($sformatf("unknown command '%s'", word));
    endcase
  endtask

  // Run a chain script and report the failed checks at its end
  task automatic run_chain();
    int file;
    string text;
    file = $fopen("script.txt", "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open script.txt");
      $fatal(1, "script");
    end
    axil_idle();
    u_watchdog.arm("reset", 100000);
    while (!$feof(
        file
    )) begin
      text = "";
      if ($fgets(text, file) == 0) break;
      chain_line++;
      while (text.len() > 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == "\r"))
      text = text.substr(0, text.len() - 2);
      if (text.len() == 0) continue;
      run_chain_line(text);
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
  endtask

  // Reset, then run a player script and close its trace
  task automatic run_player();
    logic [15:0] address;

    // Take the run options
    void'($value$plusargs("reset_clocks=%d", reset_clocks));
    void'($value$plusargs("commit_budget=%d", commit_budget));
    void'($value$plusargs("watchdog_margin=%d", watchdog_margin));
    if ($value$plusargs("watch=%h", address)) poll_extra.push_back(address);
    if (reset_clocks < RESET_CHECKED) fail($sformatf("reset of %0d clocks", reset_clocks));

    trace = $fopen("trace.txt", "w");
    u_mem.set_timing(4, 60, 60, 75);
    u_fec.verbose = 1'b0;
    u_fec.fatal_on_count = 1'b0;
    // Keep the sink scoreboard off until a script loads an expected file, because most scripts
    // leave the frame checks to their post step
    u_fec.scoreboard = 1'b0;
    u_watchdog.arm("reset", 2000);
    $display("[player] LANES=%0d: reset for %0d clocks", LANES, reset_clocks);
    axil_idle();
    rst_n <= 1'b0;
    wait_clocks(reset_clocks - RESET_CHECKED);
    expect_reset_idle(RESET_CHECKED, "at power-up");
    rst_n <= 1'b1;
    wait_clocks(4);
    u_watchdog.arm("script", 400000);
    run_script("script.txt");
    $fdisplay(trace, "E %0d %0d %0d %0d", clock, u_adc.clocks_sent, beats_logged, cap_records);
    $fclose(trace);
    $display("[player] script done at clock %0d, %0d LLR beats, %0d capture records", clock,
             beats_logged, cap_records);
    $display("[player] %0d write beats, longest tready-low run %0d", write_beats_seen,
             u_fec.longest_run);
    $display("TEST PASSED");
    $finish;
  endtask

  // Pick the dialect
  initial begin
    if ($test$plusargs("chain")) begin
      chain_mode = 1'b1;
      run_chain();
    end else begin
      run_player();
    end
  end

endmodule
