// Post-processing against the model

module tb_pp_model;

  parameter integer LANES = 4;
  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;
  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer JOB_W = 51;
  localparam integer MAX_JOBS = 512;
  localparam integer MAX_ROWS = 8192;
  localparam integer MAX_BEATS = 8192;
  localparam integer WATCHDOG = 200000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Unit ports
  logic               mxe_drn_valid;
  logic [        4:0] mxe_drn_row;
  logic [  JOB_W-1:0] mxe_drn_job;
  logic [32*COLS-1:0] mxe_drn_acc_i;
  logic [32*COLS-1:0] mxe_drn_acc_q;
  logic               pp_par_rd_en;
  logic               pp_par_rd_bank;
  logic [        1:0] pp_par_rd_layer;
  logic [        4:0] pp_par_rd_row;
  logic [       31:0] spad_par_bias_i;
  logic [       31:0] spad_par_bias_q;
  logic [       15:0] spad_par_scale;
  logic [        4:0] spad_par_shift;
  logic [        1:0] spad_par_act;
  logic               pp_tab_rd_en;
  logic               pp_tab_rd_bank;
  logic [     1023:0] spad_tab_rd_data;
  logic               mxe_act_rd_en;
  logic               mxe_act_rd_hid;
  logic               mxe_act_rd_slot;
  logic               mxe_act_rd_buf;
  logic [        5:0] mxe_act_rd_row;
  logic [16*COLS-1:0] pp_act_rd_data;
  logic               pp_done_valid;
  logic [  JOB_W-1:0] pp_done_job;
  logic [        1:0] pp_obuf_busy;
  logic               pp_idle;
  logic [  CNT_W-1:0] seq_tag_cnt;
  logic [  LANES-1:0] seq_tag_erase;
  logic [2*LANES-1:0] seq_tag_type;
  logic [4*LANES-1:0] seq_tag_desc;
  logic [  LANES-1:0] seq_tag_bank;
  logic [  LANES-1:0] seq_tag_fstart;
  logic [  LANES-1:0] seq_tag_flast;
  logic [  CNT_W-1:0] pp_tag_pop;
  logic               pp_eq_valid;
  logic               dmap_eq_ready;
  logic [  CNT_W-1:0] pp_eq_cnt;
  logic [8*LANES-1:0] pp_eq_i;
  logic [8*LANES-1:0] pp_eq_q;
  logic [  LANES-1:0] pp_eq_erase;
  logic [2*LANES-1:0] pp_eq_type;
  logic [4*LANES-1:0] pp_eq_desc;
  logic [  LANES-1:0] pp_eq_bank;
  logic [  LANES-1:0] pp_eq_fstart;
  logic [  LANES-1:0] pp_eq_flast;
  logic [  LANES-1:0] pp_eq_wlast;

  pkd_pp #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .mxe_drn_valid   (mxe_drn_valid),
      .mxe_drn_row     (mxe_drn_row),
      .mxe_drn_job     (mxe_drn_job),
      .mxe_drn_acc_i   (mxe_drn_acc_i),
      .mxe_drn_acc_q   (mxe_drn_acc_q),
      .pp_par_rd_en    (pp_par_rd_en),
      .pp_par_rd_bank  (pp_par_rd_bank),
      .pp_par_rd_layer (pp_par_rd_layer),
      .pp_par_rd_row   (pp_par_rd_row),
      .spad_par_bias_i (spad_par_bias_i),
      .spad_par_bias_q (spad_par_bias_q),
      .spad_par_scale  (spad_par_scale),
      .spad_par_shift  (spad_par_shift),
      .spad_par_act    (spad_par_act),
      .pp_tab_rd_en    (pp_tab_rd_en),
      .pp_tab_rd_bank  (pp_tab_rd_bank),
      .spad_tab_rd_data(spad_tab_rd_data),
      .mxe_act_rd_en   (mxe_act_rd_en),
      .mxe_act_rd_hid  (mxe_act_rd_hid),
      .mxe_act_rd_slot (mxe_act_rd_slot),
      .mxe_act_rd_buf  (mxe_act_rd_buf),
      .mxe_act_rd_row  (mxe_act_rd_row),
      .pp_act_rd_data  (pp_act_rd_data),
      .pp_done_valid   (pp_done_valid),
      .pp_done_job     (pp_done_job),
      .pp_obuf_busy    (pp_obuf_busy),
      .pp_idle         (pp_idle),
      .seq_byp_valid   (1'b0),
      .seq_byp_job     ('0),
      .pp_byp_ready    (),
      .seq_tag_cnt     (seq_tag_cnt),
      .seq_tag_erase   (seq_tag_erase),
      .seq_tag_type    (seq_tag_type),
      .seq_tag_desc    (seq_tag_desc),
      .seq_tag_bank    (seq_tag_bank),
      .seq_tag_fstart  (seq_tag_fstart),
      .seq_tag_flast   (seq_tag_flast),
      .pp_tag_pop      (pp_tag_pop),
      .pp_eq_valid     (pp_eq_valid),
      .dmap_eq_ready   (dmap_eq_ready),
      .pp_eq_cnt       (pp_eq_cnt),
      .pp_eq_i         (pp_eq_i),
      .pp_eq_q         (pp_eq_q),
      .pp_eq_erase     (pp_eq_erase),
      .pp_eq_type      (pp_eq_type),
      .pp_eq_desc      (pp_eq_desc),
      .pp_eq_bank      (pp_eq_bank),
      .pp_eq_fstart    (pp_eq_fstart),
      .pp_eq_flast     (pp_eq_flast),
      .pp_eq_wlast     (pp_eq_wlast)
  );

  // Vectors
  logic [95:0] params[256];
  logic [1023:0] tables[2];
  logic [79:0] jobs[MAX_JOBS];
  logic [1023:0] accs[MAX_ROWS];
  logic [255:0] rows[MAX_ROWS];
  logic [79:0] beats[MAX_BEATS];
  int n_jobs;
  int n_rows;
  int n_beats;
  int row_base[MAX_JOBS];

  // Scoreboard state
  int cycle = 0;
  int beat_ptr = 0;
  int tag_head = 0;
  int symbols_out = 0;
  int done_clock[$];
  logic [JOB_W-1:0] done_word[$];
  int jobs_done = 0;
  int hidden_checked = 0;
  int read_clock[$];
  int read_row[$];
  bit in_reset = 1'b1;
  bit stalled = 1'b0;
  int close_pending[2] = '{0, 0};
  logic [8*LANES-1:0] held_i;
  logic [CNT_W-1:0] held_cnt;

  // Drain source, accumulators follow their header by three clocks
  logic drive_valid;
  logic [1023:0] drive_acc;
  logic [1023:0] acc_s1;
  logic [1023:0] acc_s2;
  logic [1023:0] acc_s3;

  task automatic fail(input string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, "%s", why);
  endtask

  function automatic logic [1023:0] noise();
    logic [1023:0] value;
    for (int w = 0; w < 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  // Tag entry of symbol k of the stream
  function automatic logic [10:0] tag(input int k);
    logic [31:0] h;
    h = k * 32'h9E3779B1;
    return {h[20], h[19], h[18], h[17:14], h[13:12], h[11]};
  endfunction

  // Count clocks and guard against hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Accumulator delay
  always @(posedge clk) begin
    acc_s1 <= drive_valid ? drive_acc : noise();
    acc_s2 <= acc_s1;
    acc_s3 <= acc_s2;
  end
  assign mxe_drn_acc_i = acc_s3[32*COLS-1:0];
  assign mxe_drn_acc_q = acc_s3[512+:32*COLS];

  // Row parameters and table, two clocks, held one clock
  logic [  95:0] par_s1;
  logic [  95:0] par_s2;
  logic [1023:0] tab_s1;
  logic [1023:0] tab_s2;

  always @(posedge clk) begin
    logic [1023:0] junk;
    junk = noise();
    par_s1 <= pp_par_rd_en ? params[{pp_par_rd_bank, pp_par_rd_layer, pp_par_rd_row}] : junk[95:0];
    par_s2 <= par_s1;
    tab_s1 <= pp_tab_rd_en ? tables[pp_tab_rd_bank] : junk;
    tab_s2 <= tab_s1;
    if (rst_n && !in_reset && mxe_drn_valid) begin
      if (!pp_par_rd_en || pp_par_rd_bank !== mxe_drn_job[3] || pp_par_rd_layer !== mxe_drn_job[2:1]
          || pp_par_rd_row !== mxe_drn_row)
        fail("parameter request does not follow the drain header");
    end
  end
  assign spad_par_bias_i = par_s2[31:0];
  assign spad_par_bias_q = par_s2[63:32];
  assign spad_par_scale = par_s2[79:64];
  assign spad_par_shift = par_s2[84:80];
  assign spad_par_act = par_s2[89:88];
  assign spad_tab_rd_data = tab_s2;

  // Tag FIFO head with random availability
  always @(posedge clk) begin
    int avail;
    if (!rst_n || in_reset) begin
      seq_tag_cnt <= '0;
    end else begin
      if (int'(pp_tag_pop) > int'(seq_tag_cnt)) fail("more tags popped than offered");
      tag_head = tag_head + int'(pp_tag_pop);
      avail = ($urandom_range(99) < 70) ? LANES : $urandom_range(LANES);
      seq_tag_cnt <= CNT_W'(avail);
      for (int l = 0; l < LANES; l++) begin
        logic [10:0] t;
        t = (l < avail) ? tag(tag_head + l) : 11'(~tag(tag_head + l + 1000));
        seq_tag_erase[l] <= t[0];
        seq_tag_type[2*l+:2] <= t[2:1];
        seq_tag_desc[4*l+:4] <= t[6:3];
        seq_tag_bank[l] <= t[7];
        seq_tag_fstart[l] <= t[8];
        seq_tag_flast[l] <= t[9];
      end
    end
  end

  // Equalized stream and completions
  always @(posedge clk) begin
    dmap_eq_ready <= ($urandom_range(99) >= 25);
    if (rst_n && !in_reset) begin
      if (stalled && (!pp_eq_valid || pp_eq_i !== held_i || pp_eq_cnt !== held_cnt))
        fail("stream beat changed or dropped while waiting");
      stalled  <= pp_eq_valid && !dmap_eq_ready;
      held_i   <= pp_eq_i;
      held_cnt <= pp_eq_cnt;
      if (pp_eq_valid && dmap_eq_ready) begin
        logic [79:0] want;
        int count;
        if (beat_ptr >= n_beats || beats[beat_ptr][79]) fail("output beat beyond the model");
        want  = beats[beat_ptr];
        count = int'(want[3:0]);
        if (int'(pp_eq_cnt) != count) fail("output beat count differs from the model");
        for (int l = 0; l < count; l++) begin
          logic [10:0] t;
          t = tag(symbols_out + l);
          if (pp_eq_i[8*l+:8] !== want[8+16*l+:8] || pp_eq_q[8*l+:8] !== want[16+16*l+:8]) begin
            $display("beat %0d lane %0d: %0d %0d, expected %0d %0d", beat_ptr, l,
                     $signed(pp_eq_i[8*l+:8]), $signed(pp_eq_q[8*l+:8]), $signed(want[8+16*l+:8]),
                     $signed(want[16+16*l+:8]));
            fail("output symbol differs from the model");
          end
          if (pp_eq_erase[l] !== t[0] || pp_eq_type[2*l+:2] !== t[2:1] || pp_eq_desc[4*l+:4] !== t[6:3]
              || pp_eq_bank[l] !== t[7] || pp_eq_fstart[l] !== t[8] || pp_eq_flast[l] !== t[9])
            fail("symbol tags differ from the tag FIFO order");
          if (pp_eq_wlast[l] !== (want[4] && l == count - 1)) fail("window-last marker misplaced");
        end
        symbols_out <= symbols_out + count;
        beat_ptr <= beat_ptr + 1;
      end
      if (done_clock.size() > 0 && done_clock[0] < cycle) fail("job completion missing");
      if (pp_done_valid) begin
        if (done_clock.size() == 0) fail("completion without a job");
        if (done_clock[0] != cycle) fail("completion early");
        if (pp_done_job !== done_word[0]) fail("completion names another job");
        if (done_word[0][21]) close_pending[done_word[0][0]] = close_pending[done_word[0][0]] - 1;
        void'(done_clock.pop_front());
        void'(done_word.pop_front());
        jobs_done <= jobs_done + 1;
      end
      if (read_clock.size() > 0 && read_clock[0] == cycle) begin
        if (pp_act_rd_data !== rows[read_row[0]][16*COLS-1:0]) begin
          $display("hidden row %0d: %h expected %h", read_row[0], pp_act_rd_data,
                   rows[read_row[0]][16*COLS-1:0]);
          fail("hidden row differs from the model");
        end
        hidden_checked <= hidden_checked + 1;
        void'(read_clock.pop_front());
        void'(read_row.pop_front());
      end
    end
  end

  // Stop the drain source; only called where time passes next
  task automatic drain_idle();
    mxe_drn_valid <= 1'b0;
    drive_valid   <= 1'b0;
  endtask

  // Reset the unit and the scoreboard
  task automatic apply_reset();
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    done_clock.delete();
    done_word.delete();
    close_pending = '{0, 0};
    read_clock.delete();
    read_row.delete();
    while (beat_ptr < n_beats && !beats[beat_ptr][79]) beat_ptr++;
    beat_ptr++;
    tag_head = 0;
    symbols_out = 0;
    stalled = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
  endtask

  // Drive drains job by job
  initial begin
    int fd;
    int clocks;
    logic [JOB_W-1:0] w;
    int n;
    fd = $fopen("sizes.txt", "r");
    if (fd == 0) fail("sizes.txt missing, run gen.py");
    if ($fscanf(fd, "%d %d %d", n_jobs, n_rows, n_beats) != 3) fail("sizes.txt unreadable");
    $fclose(fd);
    $readmemh("params.hex", params);
    $readmemh("table.hex", tables);
    $readmemh("jobs.hex", jobs, 0, n_jobs - 1);
    $readmemh("acc.hex", accs, 0, n_rows - 1);
    $readmemh("rows.hex", rows, 0, n_rows - 1);
    $readmemh("beats.hex", beats, 0, n_beats - 1);
    row_base[0] = 0;
    for (int j = 1; j < n_jobs; j++) row_base[j] = row_base[j-1] + int'(jobs[j-1][16:11]);
    $display("pp_model: LANES=%0d COLS=%0d, %0d jobs, %0d rows, %0d beats", LANES, COLS, n_jobs,
             n_rows, n_beats);

    mxe_drn_valid = 1'b0;
    mxe_drn_row = '0;
    mxe_drn_job = '0;
    drive_valid = 1'b0;
    drive_acc = '0;
    mxe_act_rd_en = 1'b0;
    mxe_act_rd_hid = 1'b0;
    mxe_act_rd_slot = 1'b0;
    mxe_act_rd_buf = 1'b0;
    mxe_act_rd_row = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;

    for (int j = 0; j < n_jobs; j++) begin
      w = jobs[j][JOB_W-1:0];
      n = int'(w[16:11]);
      if (jobs[j][64]) begin
        drain_idle();
        repeat ($urandom_range(30, 5)) @(posedge clk);
        $display("reset under traffic at cycle %0d after %0d beats", cycle, beat_ptr);
        apply_reset();
      end
      if (jobs[j][63:56] != 0) begin
        drain_idle();
        repeat (int'(jobs[j][63:56])) @(posedge clk);
      end

      // Last-layer rows only into a free output slot
      clocks = 0;
      while (w[20] && (close_pending[w[0]] > 0 || pp_obuf_busy[w[0]])) begin
        drain_idle();
        @(posedge clk);
        if (++clocks > 20000) fail("output slot never freed");
      end

      for (int r = 0; r < n; r++) begin
        mxe_drn_valid <= 1'b1;
        mxe_drn_row <= 5'(r);
        mxe_drn_job <= w;
        drive_valid <= 1'b1;
        drive_acc <= accs[row_base[j]+r];
        @(posedge clk);
        if (r == n - 1) begin
          if (w[21]) close_pending[w[0]] = close_pending[w[0]] + 1;
          done_clock.push_back(cycle + 10);
          done_word.push_back(w);
        end
      end

      // Read the hidden rows back through the engine port
      if (jobs[j][65]) begin
        drain_idle();
        repeat (11) @(posedge clk);
        for (int r = 0; r < n; r++) begin
          mxe_act_rd_en   <= 1'b1;
          mxe_act_rd_hid  <= 1'b1;
          mxe_act_rd_slot <= w[0];
          mxe_act_rd_buf  <= w[19];
          mxe_act_rd_row  <= 6'(r);
          @(posedge clk);
          read_clock.push_back(cycle + 2);
          read_row.push_back(row_base[j] + r);
        end
        mxe_act_rd_en <= 1'b0;
      end
      if (j == 23)
        $display("hidden phase drained at cycle %0d, %0d rows read back", cycle, hidden_checked);
    end

    drain_idle();
    clocks = 0;
    while (beat_ptr < n_beats || done_clock.size() > 0 || read_clock.size() > 0 || !pp_idle) begin
      @(posedge clk);
      if (++clocks > 20000) fail("output stream stopped");
    end
    repeat (8) @(posedge clk);
    if (pp_eq_valid) fail("output beat beyond the model at the end");
    $display("checked %0d output beats, %0d completions, %0d hidden rows", beat_ptr, jobs_done,
             hidden_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
