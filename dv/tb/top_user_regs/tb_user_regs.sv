// Register script player for the user-guide checks

module tb_user_regs #(
    parameter integer LANES = 1
);

  `include "../top/pkd_tb_top_env.svh"

  localparam logic [15:0] A_SPAD_LOAD_ADDR = BASE_SPAD + SEC_CTL + 16'h000;
  localparam logic [15:0] A_SPAD_LOAD_START = BASE_SPAD + SEC_CTL + 16'h004;
  localparam logic [15:0] A_SPAD_CAP_RD = BASE_SPAD + SEC_CTL + 16'h008;
  localparam logic [15:0] A_SPAD_STATUS = BASE_SPAD + SEC_STAT + 16'h000;
  localparam logic [15:0] A_SPAD_CAP_PTR = BASE_SPAD + SEC_STAT + 16'h004;
  localparam int BEAT_BYTES = PKD_MAXI_DATA_W / 8;
  localparam int RESET_CLOCKS = 16;
  localparam int SERVE_PERIOD = 256;

  int trace;
  longint clock = 0;
  longint release_clock = 0;
  int failures = 0;
  int checks = 0;
  int line_number = 0;
  string label = "start";

  always @(posedge clk) clock <= clock + 1;

  // Record a failed check and go on, so one run lists every difference
  task automatic check(input bit good, input string what);
    checks++;
    if (!good) begin
      failures++;
      $display("[regs] CHECK FAILED: line %0d (%s): %s", line_number, label, what);
      $fdisplay(trace, "F %0d %s %s", clock, label, what);
    end
  endtask

  // Sample the interrupt at every edge
  longint irq_rise = -1;
  longint irq_fall = -1;
  logic irq_before = 1'b0;
  longint beats_seen = 0;
  longint starts_seen = 0;

  always @(posedge clk) begin
    if (irq === 1'b1 && irq_before !== 1'b1) irq_rise = clock;
    if (irq === 1'b0 && irq_before === 1'b1) irq_fall = clock;
    irq_before = irq;
  end

  // Log every LLR beat
  always @(posedge clk) begin
    if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready) begin
      if (trace != 0)
        $fdisplay(trace, "B %0d %h %h %0d", clock, m_axis_llr_tuser, m_axis_llr_tdata,
                  m_axis_llr_tlast);
      beats_seen++;
      if (m_axis_llr_tuser[2*LANES]) starts_seen++;
    end
  end

  // Plain accesses with a response check
  task automatic write_resp(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [1:0] want);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    check(resp === want,
          $sformatf("write of 0x%08h (strobes %b) to 0x%04h answered %0d, expected %0d", data,
                    strb, addr, resp, want));
  endtask

  task automatic read_resp(input logic [15:0] addr, output logic [31:0] data,
                           input logic [1:0] want);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp === want, $sformatf("read of 0x%04h answered %0d, expected %0d", addr, resp, want));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] value,
                             input logic [31:0] mask, input logic [1:0] want);
    logic [31:0] data;
    read_resp(addr, data, want);
    check((data & mask) === (value & mask),
          $sformatf("0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, value,
                    mask));
  endtask

  // Write with both channels in one clock, returning its issue clock and its bvalid clock
  task automatic timed_write(input logic [15:0] addr, input logic [31:0] data,
                             output logic [1:0] resp, output longint issued,
                             output longint answered);
    longint aw_at;
    longint w_at;
    aw_at = -1;
    w_at = -1;
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hf;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    forever begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        s_axil_awvalid <= 1'b0;
        aw_at = clock;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        s_axil_wvalid <= 1'b0;
        w_at = clock;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        answered = clock;
        s_axil_bready <= 1'b0;
        break;
      end
    end
    check(aw_at >= 0 && w_at >= 0, "write response before its address and data were taken");
    issued = (aw_at > w_at) ? aw_at : w_at;
  endtask

  // Write, and read a register so that the read issues a given number of clocks after the write
  task automatic probe(input logic [15:0] waddr, input logic [31:0] wdata,
                       input logic [15:0] raddr, input int delay, output logic [31:0] rdata,
                       output logic [1:0] rresp, output longint issued, output longint read_at);
    longint aw_at;
    longint w_at;
    bit sent;
    bit got_b;
    bit got_r;
    int waited;
    aw_at = -1;
    w_at = -1;
    issued = -1;
    read_at = -1;
    sent = (delay == 0);
    got_b = 1'b0;
    got_r = 1'b0;
    waited = 0;
    s_axil_bready  <= 1'b1;
    s_axil_rready  <= 1'b1;
    s_axil_awaddr  <= waddr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= wdata;
    s_axil_wstrb   <= 4'hf;
    s_axil_wvalid  <= 1'b1;
    s_axil_araddr  <= raddr;
    s_axil_arvalid <= (delay == 0);
    forever begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        s_axil_awvalid <= 1'b0;
        aw_at = clock;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        s_axil_wvalid <= 1'b0;
        w_at = clock;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_arvalid <= 1'b0;
        read_at = clock;
      end
      if (issued < 0 && aw_at >= 0 && w_at >= 0) issued = (aw_at > w_at) ? aw_at : w_at;
      if (!sent && issued >= 0 && clock == issued + delay - 1) begin
        s_axil_arvalid <= 1'b1;
        sent = 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        got_b = 1'b1;
        s_axil_bready <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        got_r = 1'b1;
        rdata = s_axil_rdata;
        rresp = s_axil_rresp;
        s_axil_rready <= 1'b0;
      end
      if (got_b && got_r) break;
      if (++waited > 200) begin
        check(1'b0, "probe did not complete");
        axil_idle();
        break;
      end
    end
    check(read_at - issued == longint'(delay),
          $sformatf("read issued %0d clocks after the write, expected %0d", read_at - issued,
                    delay));
  endtask

  // Two writes whose transfers issue in consecutive clocks
  task automatic pair_write(input logic [15:0] addr_a, input logic [31:0] data_a,
                            input logic [3:0] strb_a, input logic [15:0] addr_b,
                            input logic [31:0] data_b, input logic [3:0] strb_b,
                            output logic [1:0] resp_a, output logic [1:0] resp_b,
                            output longint issued_a, output longint issued_b);
    int responses;
    int waited;
    responses = 0;
    waited = 0;
    issued_a = -1;
    issued_b = -1;
    s_axil_bready  <= 1'b1;
    s_axil_awaddr  <= addr_a;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data_a;
    s_axil_wstrb   <= strb_a;
    s_axil_wvalid  <= 1'b1;

    // Present the second write in the clock after the first issues
    forever begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
        if (issued_a < 0) begin
          issued_a = clock;
          s_axil_awaddr <= addr_b;
          s_axil_wdata  <= data_b;
          s_axil_wstrb  <= strb_b;
        end else begin
          issued_b = clock;
          s_axil_awvalid <= 1'b0;
          s_axil_wvalid  <= 1'b0;
        end
      end
      if (s_axil_bvalid && s_axil_bready) begin
        if (responses == 0) resp_a = s_axil_bresp;
        else resp_b = s_axil_bresp;
        responses++;
        if (responses == 2) break;
      end
      if (++waited > 200) begin
        check(1'b0, "write pair did not complete");
        axil_idle();
        break;
      end
    end
    s_axil_bready <= 1'b0;
    check(issued_b == issued_a + 1,
          $sformatf("writes issued in clocks %0d and %0d, not consecutive", issued_a, issued_b));
  endtask

  // Capture ring reader, which logs each record header and frees it at once
  bit cap_on = 1'b0;
  longint cap_base = 0;
  longint cap_size = 0;
  longint cap_len = 0;
  longint cap_rd = 0;
  longint cap_next = 0;

  task automatic cap_service();
    logic [31:0] ptr;
    logic [127:0] word;
    longint at;
    longint index;
    if (!cap_on || clock < cap_next) return;
    cap_next = clock + SERVE_PERIOD;
    read_resp(A_SPAD_CAP_PTR, ptr, 2'b00);
    while (cap_rd != longint'(ptr)) begin
      at   = (cap_rd + cap_len > cap_size) ? 0 : cap_rd;
      index = (cap_base + at) / BEAT_BYTES;
      word  = u_mem.mem.exists(index) ? u_mem.mem[index] : '0;
      $fdisplay(trace, "C %0d %0d %h", clock, at, word[63:0]);
      cap_rd = (at + cap_len) % cap_size;
      if (cap_rd == at) break;
    end
    write_resp(A_SPAD_CAP_RD, 32'(cap_rd), 4'hf, 2'b00);
  endtask

  task automatic wait_served(input longint count);
    longint finish;
    finish = clock + count;
    while (clock < finish) begin
      cap_service();
      @(posedge clk);
    end
  endtask

  // Poll a bit until it reads a level
  task automatic wait_bit(input logic [15:0] addr, input int index, input logic level,
                          input longint budget);
    logic [31:0] value;
    longint start;
    start = clock;
    forever begin
      read_resp(addr, value, 2'b00);
      if (value[index] === level) break;
      if (clock - start > budget) begin
        check(1'b0, $sformatf("bit %0d of 0x%04h not %0d after %0d clocks (0x%08h)", index, addr,
                              level, clock - start, value));
        break;
      end
      wait_served(16);
    end
    $display("[regs] %s: bit %0d of 0x%04h reads %0d after %0d clocks", label, index, addr, level,
             clock - start);
    $fdisplay(trace, "M %0d %s", clock, label);
  endtask

  // Write a COMMIT request and wait until its bits clear
  task automatic commit_wait(input logic [2:0] groups, input longint budget);
    logic [31:0] value;
    longint start;
    write_resp(A_COMMIT, {29'd0, groups}, 4'hf, 2'b00);
    start = clock;
    forever begin
      read_resp(A_COMMIT, value, 2'b00);
      if ((value[2:0] & groups) == 3'b000) break;
      if (clock - start > budget) begin
        check(1'b0, $sformatf("commit of groups %b pending after %0d clocks", groups, budget));
        break;
      end
      wait_served(8);
    end
  endtask

  // Request a bank load and wait for its result
  task automatic load_wait(input logic [31:0] base, input int bank, input int expected);
    logic [31:0] status;
    longint start;
    write_resp(A_SPAD_LOAD_ADDR, base, 4'hf, 2'b00);
    write_resp(A_SPAD_LOAD_START, 32'h0000_0100 | 32'(bank), 4'hf, 2'b00);
    start = clock;
    forever begin
      wait_served(16);
      read_resp(A_SPAD_STATUS, status, 2'b00);
      if (!status[4] && status[11:8] != 4'd0) break;
      if (clock - start > 60000) begin
        check(1'b0, $sformatf("load of bank %0d without result", bank));
        break;
      end
    end
    $display("[regs] bank %0d load result %0d after %0d clocks", bank, status[11:8], clock - start);
    check(int'(status[11:8]) == expected,
          $sformatf("load of bank %0d gave LOAD_RESULT %0d, expected %0d", bank, status[11:8],
                    expected));
  endtask

  // Run the script line by line
  task automatic run_script(input string path);
    int file;
    string line;
    string command;
    string name;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] d;
    logic [31:0] e;
    logic [31:0] f;
    logic [31:0] g;
    logic [31:0] h;
    logic [31:0] value;
    logic [1:0] resp_a;
    logic [1:0] resp_b;
    longint issued_a;
    longint issued_b;
    longint start;
    longint target;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1, "script");
    end
    while ($fgets(
        line, file
    ) > 0) begin
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", command));
      case (command)
        "say": begin
          label = line.substr(4, line.len() - 2);
          $display("[regs] %s", label);
          $fdisplay(trace, "M %0d %s", clock, label);
        end
        "label": void'($sscanf(line, "%s %s", command, label));
        "write": begin
          void'($sscanf(line, "%s %h %h", command, a, b));
          write_resp(a[15:0], b, 4'hf, 2'b00);
        end
        "modify": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          read_resp(a[15:0], value, 2'b00);
          write_resp(a[15:0], (value & ~b) | (c & b), 4'hf, 2'b00);
        end
        "expect": begin
          void'($sscanf(line, "%s %h %h %h %s", command, a, b, c, label));
          read_expect(a[15:0], b, c, 2'b00);
        end
        "wr": begin
          void'($sscanf(line, "%s %h %h %h %d %s", command, a, b, c, d, label));
          write_resp(a[15:0], b, c[3:0], d[1:0]);
        end
        "rd": begin
          void'($sscanf(line, "%s %h %h %h %d %s", command, a, b, c, d, label));
          read_expect(a[15:0], b, c, d[1:0]);
        end
        "log": begin
          void'($sscanf(line, "%s %h %s", command, a, name));
          read_resp(a[15:0], value, 2'b00);
          $fdisplay(trace, "R %0d %h %h %s", clock, a[15:0], value, name);
        end
        "commit": begin
          if ($sscanf(line, "%s %h %d", command, a, b) < 3) b = 20000;
          commit_wait(a[2:0], longint'(b));
        end
        "pair": begin
          void'($sscanf(line, "%s %h %h %h %h %h %h %d %d %s", command, a, b, c, d, e, f, g, h,
                        label));
          pair_write(a[15:0], b, c[3:0], d[15:0], e, f[3:0], resp_a, resp_b, issued_a, issued_b);
          check(resp_a === g[1:0], $sformatf("first write answered %0d, expected %0d", resp_a, g));
          check(resp_b === h[1:0], $sformatf("second write answered %0d, expected %0d", resp_b, h));
          $fdisplay(trace, "W %0d %0d %0d %0d %s", issued_a, issued_b, resp_a, resp_b, label);
        end
        "timed": begin
          // Write, then wait for irq to reach a level and compare the delay from the issue clock
          void'($sscanf(line, "%s %h %h %d %d %s", command, a, b, c, d, label));
          irq_rise = -1;
          irq_fall = -1;
          timed_write(a[15:0], b, resp_a, issued_a, issued_b);
          check(resp_a === 2'b00, $sformatf("write answered %0d", resp_a));
          check(issued_b - issued_a == 3,
                $sformatf("bvalid rose %0d clocks after the issue clock", issued_b - issued_a));
          start = clock;
          while ((c[0] ? irq_rise : irq_fall) < 0 && clock - start < 64) @(posedge clk);
          target = c[0] ? irq_rise : irq_fall;
          check(target >= 0 && target - issued_a == longint'(d),
                $sformatf("irq reached %0d %0d clocks after the issue clock, expected %0d",
                          c[0], (target < 0) ? -1 : target - issued_a, d));
          $fdisplay(trace, "T %0d %0d %s", issued_a, (target < 0) ? -1 : target - issued_a, label);
        end
        "probe": begin
          // Write, then read a register in a given clock after the write, and compare
          void'($sscanf(line, "%s %h %h %h %d %h %h %s", command, a, b, c, d, e, f, label));
          probe(a[15:0], b, c[15:0], int'(d), value, resp_a, issued_a, issued_b);
          check(resp_a === 2'b00, $sformatf("probe read answered %0d", resp_a));
          check((value & f) === (e & f),
                $sformatf("0x%04h read %0d clocks after the write is 0x%08h, expected 0x%08h",
                          c[15:0], d, value & f, e & f));
          $fdisplay(trace, "R %0d %h %h %s", clock, c[15:0], value, label);
        end
        "irq": begin
          void'($sscanf(line, "%s %d %s", command, a, label));
          check(irq === a[0], $sformatf("irq is %b, expected %0d", irq, a[0]));
        end
        "wait": begin
          void'($sscanf(line, "%s %d", command, a));
          wait_served(longint'(a));
        end
        "waitbit": begin
          void'($sscanf(line, "%s %h %d %d %d %s", command, a, b, c, d, label));
          wait_bit(a[15:0], int'(b), c[0], longint'(d));
        end
        "fallby": begin
          // Read back to back until a bit is 0, each read sampled two clocks after its issue
          void'($sscanf(line, "%s %h %d %d %s", command, a, b, d, label));
          forever begin
            start = clock;
            read_resp(a[15:0], value, 2'b00);
            if (!value[b]) break;
            if (start + 2 - release_clock >= longint'(d)) begin
              check(1'b0, $sformatf("bit %0d of 0x%04h still 1 at clock %0d after the release",
                                    b, a[15:0], start + 2 - release_clock));
              break;
            end
          end
          $display("[regs] %s: bit %0d of 0x%04h reads 0 at clock %0d after the release", label, b,
                   a[15:0], start + 2 - release_clock);
          $fdisplay(trace, "M %0d %s", clock, label);
        end
        "midframe": begin
          // Wait until a frame's first beat and some beats after it have passed the port
          void'($sscanf(line, "%s %d", command, a));
          start = starts_seen;
          while (starts_seen == start) @(posedge clk);
          target = beats_seen + longint'(a);
          while (beats_seen < target) @(posedge clk);
          $fdisplay(trace, "M %0d midframe", clock);
        end
        "load": begin
          void'($sscanf(line, "%s %h %d %d", command, a, b, c));
          load_wait(a, int'(b), int'(c));
        end
        "loadreq": begin
          void'($sscanf(line, "%s %h %d", command, a, b));
          write_resp(A_SPAD_LOAD_ADDR, a, 4'hf, 2'b00);
          write_resp(A_SPAD_LOAD_START, 32'h0000_0100 | b, 4'hf, 2'b00);
        end
        "memory": begin
          void'($sscanf(line, "%s %s", command, name));
          u_mem.load(name);
        end
        "capture": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          cap_base = longint'(a);
          cap_size = longint'(b);
          cap_len  = longint'(c);
          cap_rd   = 0;
          cap_on   = (b != 0);
        end
        "play": begin
          void'($sscanf(line, "%s %s", command, name));
          u_adc.play(name, 1'b0, 0);
          $fdisplay(trace, "M %0d play", clock);
        end
        "backpressure": begin
          void'($sscanf(line, "%s %d %d", command, a, b));
          u_fec.set_backpressure(int'(a), int'(b));
        end
        "hold": begin
          void'($sscanf(line, "%s %d", command, a));
          u_fec.hold(int'(a));
          $fdisplay(trace, "M %0d hold", clock);
        end
        "drain": begin
          void'($sscanf(line, "%s %d", command, a));
          u_watchdog.arm("drain", 4000000);
          while (u_adc.running) wait_served(64);
          wait_served(longint'(a));
        end
        "budget": begin
          void'($sscanf(line, "%s %d", command, a));
          u_watchdog.arm(label, int'(a));
        end
        "done": break;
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
    u_fec.set_backpressure(0, 1);
    u_watchdog.arm("reset", 2000);
    $display("[regs] LANES=%0d: reset for %0d clocks", LANES, RESET_CLOCKS);
    axil_idle();
    rst_n <= 1'b0;
    wait_clocks(RESET_CLOCKS - 8);
    expect_reset_idle(8, "at power-up");
    rst_n <= 1'b1;
    release_clock = clock;
    wait_clocks(2);
    u_watchdog.arm("script", 4000000);
    run_script("script.txt");
    $fdisplay(trace, "E %0d %0d", clock, beats_seen);
    $fclose(trace);
    $display("[regs] script done at clock %0d, %0d LLR beats, %0d checks, %0d failed", clock,
             beats_seen, checks, failures);
    if (failures != 0) $display("TEST FAILED: %0d of %0d register checks failed", failures, checks);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
