// Top-level script player with a capture-ring reader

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

  task automatic fail(input string what);
    $display("TEST FAILED: %s: %s (clock %0d)", phase, what, clock);
    $fatal(1, "player");
  endtask

  // Log every LLR beat
  always @(posedge clk) begin
    if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready) begin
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
      $fdisplay(trace, "A %0d %0d %h %0d", clock, m_axi_awid, m_axi_awaddr, m_axi_awlen);
      if (m_axi_awid != PKD_MAXI_ID_W'(1)) fail($sformatf("write burst on ID %0d", m_axi_awid));
      if (m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01)
        fail($sformatf("write burst size %0d type %0d", m_axi_awsize, m_axi_awburst));
      if (m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000)
        fail($sformatf("write burst cache %b prot %b", m_axi_awcache, m_axi_awprot));
      if ((first >> 12) != (last >> 12))
        fail($sformatf("write burst at 0x%08h of %0d beats crosses 4 KB", m_axi_awaddr,
                       m_axi_awlen + 1));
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
    string text;
    if (!cap_on || cap_hold) return;
    reg_read(A_SPAD_CAP_PTR, value);
    if (longint'(value) >= cap_size) fail($sformatf("CAP_PTR 0x%08h outside the ring", value));
    while (cap_rd != longint'(value)) begin
      at = (cap_rd + cap_len > cap_size) ? 0 : cap_rd;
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
      if (waited > 40000) fail($sformatf("load of bank %0d without result", bank));
    end
    $display("[player] bank %0d load result %0d after %0d clocks", bank, status[11:8], waited);
    if (int'(status[11:8]) != expected)
      fail($sformatf("load of bank %0d gave LOAD_RESULT %0d, expected %0d", bank, status[11:8],
                     expected));
  endtask

  // Wait until a status bit reads a value, polling meanwhile
  task automatic wait_bit(input logic [15:0] addr, input int bit_index, input logic level,
                          input longint budget, input string what);
    logic [31:0] value;
    longint start;
    start = clock;
    forever begin
      reg_read(addr, value);
      if (value[bit_index] === level) break;
      if (clock - start > budget) fail($sformatf("%s: bit %0d of 0x%04h not %0d", what, bit_index,
                                                 addr, level));
      wait_polled(64);
    end
    $display("[player] %s after %0d clocks", what, clock - start);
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
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    line_number = 0;
    while ($fgets(line, file) > 0) begin
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", command));
      case (command)
        "write": begin
          void'($sscanf(line, "%s %h %h", command, a, b));
          reg_write(a[15:0], b);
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
        "error": begin
          void'($sscanf(line, "%s %h %h %d", command, a, b, c));
          u_mem.add_error(a, b, c[1:0]);
        end
        "clear_errors": u_mem.clear_errors();
        "poll": begin
          void'($sscanf(line, "%s %d", command, a));
          poll_period = int'(a);
          poll_next = clock;
        end
        "watch": begin
          void'($sscanf(line, "%s %h", command, a));
          poll_extra.push_back(a[15:0]);
        end
        "capture": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          cap_base = longint'(a);
          cap_size = longint'(b);
          cap_len = longint'(c);
          cap_rd = 0;
          cap_on = (b != 0);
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
        end
        "stop": u_adc.stop();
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
        "drain": begin
          void'($sscanf(line, "%s %d", command, count));
          u_watchdog.arm("drain", 8000000);
          while (u_adc.running) begin
            poll_status();
            @(posedge clk);
          end
          $display("[player] ADC file played, %0d clocks, draining %0d clocks", u_adc.clocks_sent,
                   count);
          wait_polled(count);
        end
        "counters": begin
          name = "";
          void'($sscanf(line, "%s %s", command, name));
          for (int index = 0; index < PKD_CNT_N; index++) begin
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

  initial begin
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
  end

endmodule
