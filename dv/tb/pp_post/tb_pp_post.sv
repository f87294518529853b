// Post-processing testbench

module tb_pp_post;

  parameter integer LANES = 4;
  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;
  localparam integer CNT_W = $clog2(LANES + 1);

  `include "pkd_job.vh"

  localparam integer MAX_JOBS = 64;
  localparam integer MAX_ROWS = 2048;
  localparam integer MAX_BEATS = 4096;
  localparam integer MAX_SYMS = 8192;
  localparam integer WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic mxe_drn_valid;
  logic [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  logic [PKD_JOB_W-1:0] mxe_drn_job;
  logic [32*COLS-1:0] mxe_drn_acc_i;
  logic [32*COLS-1:0] mxe_drn_acc_q;
  logic pp_par_rd_en;
  logic pp_par_rd_bank;
  logic [1:0] pp_par_rd_layer;
  logic [4:0] pp_par_rd_row;
  logic [31:0] spad_par_bias_i;
  logic [31:0] spad_par_bias_q;
  logic [15:0] spad_par_scale;
  logic [4:0] spad_par_shift;
  logic [1:0] spad_par_act;
  logic pp_tab_rd_en;
  logic pp_tab_rd_bank;
  logic [1023:0] spad_tab_rd_data;
  logic mxe_act_rd_en;
  logic mxe_act_rd_hid;
  logic mxe_act_rd_slot;
  logic mxe_act_rd_buf;
  logic [5:0] mxe_act_rd_row;
  logic [16*COLS-1:0] pp_act_rd_data;
  logic pp_done_valid;
  logic [PKD_JOB_W-1:0] pp_done_job;
  logic [1:0] pp_obuf_busy;
  logic pp_idle;
  logic [CNT_W-1:0] seq_tag_cnt;
  logic [LANES-1:0] seq_tag_erase;
  logic [2*LANES-1:0] seq_tag_type;
  logic [4*LANES-1:0] seq_tag_desc;
  logic [LANES-1:0] seq_tag_bank;
  logic [LANES-1:0] seq_tag_fstart;
  logic [LANES-1:0] seq_tag_flast;
  logic [CNT_W-1:0] pp_tag_pop;
  logic pp_eq_valid;
  logic dmap_eq_ready;
  logic [CNT_W-1:0] pp_eq_cnt;
  logic [8*LANES-1:0] pp_eq_i;
  logic [8*LANES-1:0] pp_eq_q;
  logic [LANES-1:0] pp_eq_erase;
  logic [2*LANES-1:0] pp_eq_type;
  logic [4*LANES-1:0] pp_eq_desc;
  logic [LANES-1:0] pp_eq_bank;
  logic [LANES-1:0] pp_eq_fstart;
  logic [LANES-1:0] pp_eq_flast;
  logic [LANES-1:0] pp_eq_wlast;

  // Vector memories
  logic [87:0] par_mem[256];
  logic [1023:0] tab_mem[2];
  logic [79:0] job_mem[MAX_JOBS];
  logic [64*COLS-1:0] acc_mem[MAX_ROWS];
  logic [16*COLS:0] hid_mem[4*ROWS];
  logic [16*LANES+15:0] eq_mem[MAX_BEATS];
  logic [9:0] tag_mem[MAX_SYMS];
  int job_count, row_count, beat_count, sym_count;
  int cyc = 0;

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

  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  function automatic int fld(logic [PKD_JOB_W-1:0] job, int lsb, int width);
    return int'((job >> lsb) & ((1 << width) - 1));
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cyc);
    $fatal(1, "%s", reason);
  endtask

  // Bank parameter and table ports, two clocks of latency
  logic [87:0] par_d1, par_d2;
  logic [1023:0] tab_d1, tab_d2;

  always @(posedge clk) begin
    par_d1 <= pp_par_rd_en ? par_mem[{pp_par_rd_bank, pp_par_rd_layer, pp_par_rd_row}] : {3{$urandom}};
    par_d2 <= par_d1;
    tab_d1 <= pp_tab_rd_en ? tab_mem[pp_tab_rd_bank] : {32{$urandom}};
    tab_d2 <= tab_d1;
  end

  assign spad_par_bias_i = par_d2[31:0];
  assign spad_par_bias_q = par_d2[63:32];
  assign spad_par_scale = par_d2[79:64];
  assign spad_par_shift = par_d2[84:80];
  assign spad_par_act = par_d2[87:86];
  assign spad_tab_rd_data = tab_d2;

  // Drain data follows its header by three clocks
  int acc_due[$];
  int acc_idx[$];

  always @(posedge clk) begin
    if (mxe_drn_valid) begin
      acc_due.push_back(cyc + PKD_MXE_DRN_LEAD);
    end
  end

  // Tag FIFO, presenting a random number of head entries up to LANES
  int tag_head = 0;
  int tag_limit = LANES;

  always_comb begin
    int avail;
    avail = sym_count - tag_head;
    if (avail > tag_limit) avail = tag_limit;
    seq_tag_cnt = CNT_W'(avail);
    for (int l = 0; l < LANES; l++) begin
      logic [9:0] tag;
      tag = (l < avail) ? tag_mem[tag_head+l] : 10'h3FF;
      seq_tag_erase[l] = tag[0];
      seq_tag_type[2*l+:2] = tag[2:1];
      seq_tag_desc[4*l+:4] = tag[6:3];
      seq_tag_bank[l] = tag[7];
      seq_tag_fstart[l] = tag[8];
      seq_tag_flast[l] = tag[9];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pp_tag_pop > seq_tag_cnt) fail("tag pop beyond the FIFO head");
      tag_head  <= tag_head + int'(pp_tag_pop);
      tag_limit <= ($urandom % 8 == 0) ? int'($urandom % (LANES + 1)) : LANES;
    end
  end

  // Check the equalized stream beat by beat
  int beat = 0;
  int sym = 0;
  int batches_read[2] = '{0, 0};
  int stall_hold = 0;
  logic [16*LANES+15:0] exp;

  always @(posedge clk) begin
    if (rst_n) dmap_eq_ready <= ($urandom % 4 != 0);
    if (rst_n && pp_eq_valid && dmap_eq_ready) begin
      int cnt;
      if (beat >= beat_count) fail("beat beyond the expected stream");
      exp = eq_mem[beat];
      cnt = int'(exp[7:0]);
      if (pp_eq_cnt != cnt)
        fail($sformatf("beat %0d count %0d, expected %0d", beat, pp_eq_cnt, cnt));
      for (int l = 0; l < cnt; l++) begin
        logic [9:0] tag;
        tag = tag_mem[sym+l];
        if (pp_eq_i[8*l+:8] != exp[16+8*l+:8] || pp_eq_q[8*l+:8] != exp[16+8*LANES+8*l+:8])
          fail($sformatf(
               "beat %0d lane %0d symbol %02x %02x, expected %02x %02x",
               beat,
               l,
               pp_eq_i[8*l+:8],
               pp_eq_q[8*l+:8],
               exp[16+8*l+:8],
               exp[16+8*LANES+8*l+:8]
               ));
        if ({pp_eq_flast[l], pp_eq_fstart[l], pp_eq_bank[l], pp_eq_desc[4*l+:4], pp_eq_type[2*l+:2],
             pp_eq_erase[l]} != tag)
          fail($sformatf("beat %0d lane %0d tags", beat, l));
        if (pp_eq_wlast[l] != (exp[8] && l == cnt - 1))
          fail($sformatf("beat %0d lane %0d window end", beat, l));
      end
      sym += cnt;
      if (exp[9]) batches_read[exp[10]]++;
      beat++;
      if (beat % 64 == 0) $display("tb: %0d beats checked", beat);
    end
  end

  // Read the hidden rows of the latest writer of each buffer through the engine port
  task automatic check_hidden();
    int checked;
    checked = 0;
    for (int index = 0; index < 4 * ROWS + 2; index++) begin
      @(posedge clk);
      #1;
      mxe_act_rd_en = (index < 4 * ROWS) && hid_mem[index][16*COLS];
      mxe_act_rd_hid = 1'b1;
      {mxe_act_rd_slot, mxe_act_rd_buf} = 2'((index >> 5) & 3);
      mxe_act_rd_row = 6'(index & 31);
      if (index >= 2) begin
        logic [16*COLS:0] want;
        want = hid_mem[index-2];
        if (want[16*COLS]) begin
          for (int c = 0; c < COLS; c++) begin
            if (pp_act_rd_data[16*c+:16] != want[16*c+:16])
              fail($sformatf(
                   "hidden word %0d column %0d got %04x expected %04x",
                   index - 2,
                   c,
                   pp_act_rd_data[16*c+:16],
                   want[16*c+:16]
                   ));
          end
          checked++;
        end
      end
    end
    mxe_act_rd_en = 1'b0;
    $display("tb: %0d hidden rows checked bit-exact", checked);
  endtask

  // Track job completion
  int done_count = 0;

  always @(posedge clk) begin
    if (rst_n && pp_done_valid) begin
      if (pp_done_job != job_mem[done_count][PKD_JOB_W-1:0])
        fail($sformatf("job %0d done out of order", done_count));
      done_count <= done_count + 1;
    end
  end

  // Drive the drain headers and accumulators
  int row_sent = 0;
  int closes_sent  [2] = '{0, 0};

  always @(posedge clk) begin
    if (acc_due.size() > 0 && acc_due[0] == cyc + 1) begin
      int index;
      void'(acc_due.pop_front());
      index = acc_idx.pop_front();
      mxe_drn_acc_i <= acc_mem[index][32*COLS-1:0];
      mxe_drn_acc_q <= acc_mem[index][64*COLS-1:32*COLS];
    end else begin
      for (int c = 0; c < COLS; c++) begin
        mxe_drn_acc_i[32*c+:32] <= $urandom;
        mxe_drn_acc_q[32*c+:32] <= $urandom;
      end
    end
  end

  initial begin
    int fd;
    mxe_drn_valid = 1'b0;
    mxe_drn_row = '0;
    mxe_drn_job = '0;
    mxe_act_rd_en = 1'b0;
    mxe_act_rd_hid = 1'b0;
    mxe_act_rd_slot = 1'b0;
    mxe_act_rd_buf = 1'b0;
    mxe_act_rd_row = '0;
    dmap_eq_ready = 1'b0;
    fd = $fopen("counts.txt", "r");
    if (fd == 0) fail("counts.txt missing");
    if ($fscanf(fd, "%d %d %d %d", job_count, row_count, beat_count, sym_count) != 4)
      fail("counts.txt unreadable");
    $fclose(fd);
    $readmemh("par.hex", par_mem);
    $readmemh("tab.hex", tab_mem);
    $readmemh("jobs.hex", job_mem, 0, job_count - 1);
    $readmemh("acc.hex", acc_mem, 0, row_count - 1);
    $readmemh("hid.hex", hid_mem);
    $readmemh("eq.hex", eq_mem, 0, beat_count - 1);
    $readmemh("tag.hex", tag_mem, 0, sym_count - 1);
    $display("tb: LANES=%0d COLS=%0d, %0d jobs, %0d rows, %0d beats", LANES, COLS, job_count,
             row_count, beat_count);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    #1;
    if (!pp_idle || pp_eq_valid || pp_obuf_busy != 2'b00) fail("not idle after reset");

    $display("tb: draining jobs");
    for (int j = 0; j < job_count; j++) begin
      logic [PKD_JOB_W-1:0] job;
      int slot;
      job  = job_mem[j][PKD_JOB_W-1:0];
      slot = job[PKD_JOB_SLOT_LSB];
      // Hold a last-layer job until its slot has been read out
      if (job[PKD_JOB_LAST_LSB]) begin
        while (batches_read[slot] < closes_sent[slot]) begin
          mxe_drn_valid = 1'b0;
          @(posedge clk);
          #1;
        end
        if (pp_obuf_busy[slot]) fail("slot busy after its batch was read");
        if (job[PKD_JOB_CLOSE_LSB]) closes_sent[slot]++;
      end
      repeat (int'(job_mem[j][79:64])) begin
        mxe_drn_valid = 1'b0;
        @(posedge clk);
        #1;
      end
      for (int r = 0; r < fld(job, PKD_JOB_N_LSB, PKD_JOB_N_W); r++) begin
        mxe_drn_valid = 1'b1;
        mxe_drn_row   = 5'(r);
        mxe_drn_job   = job;
        acc_idx.push_back(row_sent);
        row_sent++;
        @(posedge clk);
        #1;
      end
      mxe_drn_valid = 1'b0;
      $display("tb: job %0d drained (%0d rows, last %0d)", j, fld(job, PKD_JOB_N_LSB, PKD_JOB_N_W),
               job[PKD_JOB_LAST_LSB]);
    end

    $display("tb: waiting for the output stream");
    while (beat < beat_count || done_count < job_count) begin
      @(posedge clk);
      #1;
    end
    repeat (8) @(posedge clk);
    #1;
    if (pp_eq_valid) fail("extra beat after the expected stream");
    if (pp_obuf_busy != 2'b00) fail("output buffer still busy");
    if (tag_head != sym_count) fail("tags left in the FIFO");
    if (!pp_idle) fail("not idle at the end");
    check_hidden();
    $display("tb: %0d rows through post-processing, %0d beats and %0d symbols checked bit-exact",
             row_count, beat, sym);
    $display("TEST PASSED");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fail("watchdog");
  end

endmodule
