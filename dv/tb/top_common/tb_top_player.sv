// Top-level script player

module tb_top_player #(
    parameter integer LANES = 1
);

  `include "../top/pkd_tb_top_env.svh"

  localparam logic [15:0] A_SPAD_LOAD_ADDR = BASE_SPAD + SEC_CTL + 16'h000;
  localparam logic [15:0] A_SPAD_LOAD_START = BASE_SPAD + SEC_CTL + 16'h004;
  localparam logic [15:0] A_SPAD_STATUS = BASE_SPAD + SEC_STAT + 16'h000;

  int trace;
  int poll_period = 0;
  logic [15:0] poll_extra[$];
  longint poll_next = 0;
  longint clock = 0;
  longint beats_logged = 0;

  always @(posedge clk) clock <= clock + 1;

  // Log every LLR beat with the clock and the ADC clocks played so far
  always @(posedge clk) begin
    if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready) begin
      $fdisplay(trace, "B %0d %0d %h %h %0d", clock, u_adc.clocks_sent, m_axis_llr_tuser,
                m_axis_llr_tdata, m_axis_llr_tlast);
      beats_logged++;
    end
  end

  // Read STATUS and OVERFLOW_SEG into the trace when a poll is due
  task automatic poll_status();
    logic [31:0] value;
    logic [31:0] overflow;
    string line;
    if (poll_period == 0 || clock < poll_next) return;
    poll_next = clock + poll_period;
    reg_read(A_STATUS, value);
    read_counter(PKD_CNT_OVERFLOW_SEG, overflow);
    line = $sformatf("S %0d %0d %h %0d", clock, u_adc.clocks_sent, value, overflow);
    foreach (poll_extra[k]) begin
      reg_read(poll_extra[k], value);
      line = {line, $sformatf(" %h", value)};
    end
    $fdisplay(trace, "%s", line);
  endtask

  // Wait some clocks, polling meanwhile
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
        $display("TEST FAILED: load of bank %0d without result after %0d clocks", bank, waited);
        $fatal(1, "load");
      end
    end
    $display("[player] bank %0d load result %0d after %0d clocks", bank, status[11:8], waited);
    if (int'(status[11:8]) != expected) begin
      $display("TEST FAILED: load of bank %0d gave LOAD_RESULT %0d, expected %0d", bank,
               status[11:8], expected);
      $fatal(1, "load result");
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
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1, "script");
    end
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
          // Read, replace the bits under a mask and write back
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          reg_read(a[15:0], value);
          reg_write(a[15:0], (value & ~b) | (c & b));
        end
        "expect": begin
          if ($sscanf(line, "%s %h %h %h %s", command, a, b, c, name) < 5) name = "script";
          axil_expect(a[15:0], b, c, name);
        end
        "read": begin
          void'($sscanf(line, "%s %h", command, a));
          reg_read(a[15:0], value);
          $fdisplay(trace, "R %0d %0d %h %h", clock, u_adc.clocks_sent, a[15:0], value);
        end
        "commit": begin
          void'($sscanf(line, "%s %h", command, a));
          commit_groups(a[2:0], 20000, clocks);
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
        end
        "backpressure": begin
          void'($sscanf(line, "%s %d %d", command, a, b));
          u_fec.set_backpressure(int'(a), int'(b));
        end
        "poll": begin
          void'($sscanf(line, "%s %d", command, a));
          poll_period = int'(a);
          poll_next = clock;
        end
        "watch": begin
          // Add a register to every poll
          void'($sscanf(line, "%s %h", command, a));
          poll_extra.push_back(a[15:0]);
        end
        "play": begin
          void'($sscanf(line, "%s %s", command, name));
          $display("[player] playing %s from clock %0d", name, clock);
          u_adc.play(name, 1'b0, 0);
          $fdisplay(trace, "P %0d", clock);
        end
        "at": begin
          // Wait until the ADC has played a number of clocks
          void'($sscanf(line, "%s %d %s", command, count, name));
          u_watchdog.arm(name, 4 * count + 100000);
          while (u_adc.running && u_adc.clocks_sent < count) begin
            poll_status();
            @(posedge clk);
          end
          if (u_adc.clocks_sent < count) begin
            $display("TEST FAILED: the ADC file ended at clock %0d before %0d (%s)",
                     u_adc.clocks_sent, count, name);
            $fatal(1, "script");
          end
          $display("[player] %s at ADC clock %0d, %0d LLR beats", name, u_adc.clocks_sent,
                   beats_logged);
        end
        "wait": begin
          void'($sscanf(line, "%s %d", command, count));
          u_watchdog.arm("wait", count + 100000);
          wait_polled(count);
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
          for (int index = 0; index < PKD_CNT_N; index++) begin
            read_counter(index, value);
            $fdisplay(trace, "K %0d %0d", index, value);
          end
        end
        "say": begin
          $display("[player] %s", line.substr(4, line.len() - 2));
        end
        "done": begin
          break;
        end
        default: begin
          $display("TEST FAILED: %s line %0d: unknown command '%s'", path, line_number, command);
          $fatal(1, "script");
        end
      endcase
    end
    $fclose(file);
  endtask

  initial begin
    trace = $fopen("trace.txt", "w");
    u_mem.set_timing(4, 60, 60, 75);
    u_fec.verbose = 1'b0;
    u_fec.fatal_on_count = 1'b0;
    u_fec.scoreboard = 1'b0;
    u_watchdog.arm("reset", 2000);
    $display("[player] LANES=%0d: reset", LANES);
    axil_idle();
    rst_n <= 1'b0;
    wait_clocks(8);
    rst_n <= 1'b1;
    wait_clocks(4);
    u_watchdog.arm("script", 400000);
    run_script("script.txt");
    $fdisplay(trace, "E %0d %0d %0d", clock, u_adc.clocks_sent, beats_logged);
    $fclose(trace);
    $display("[player] script done at clock %0d, %0d LLR beats, longest tready-low run %0d",
             clock, beats_logged, u_fec.longest_run);
    $display("TEST PASSED");
    $finish;
  end

endmodule
