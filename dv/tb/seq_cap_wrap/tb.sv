// Capture reader numbering across wraps

module tb_seq_cap_wrap #(
    parameter int LANES = 1
);

  // Window numbers of 9 bits wrap every 512 windows. STEP 2 with 32-word banks gives a ring of 128
  // segments, K1 8 and LEAD 0 give windows of two words in two segments.
  localparam int IDX_W = 9;
  localparam int BANK_WORDS = 32;
  localparam int REC_DEPTH = 16;
  localparam int BANK_AW = $clog2(BANK_WORDS);
  localparam int SLOT_W = BANK_AW + 2;
  localparam int NSEG = 4 * BANK_WORDS;
  localparam int WINDOWS = 2048;
  localparam int BATCH = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Writer and window sources
  logic seq_clr;
  logic [IDX_W-1:0] seg_done;
  logic rec_valid;
  logic [3:0] rec_desc;
  logic tb_push;
  logic [4:0] tb_wcnt;
  logic tile_rd;
  logic [4*64-1:0] rd_data;
  logic [3:0] cap_rd_en;
  logic [BANK_AW-1:0] cap_rd_addr;
  logic cap_valid;
  logic [63:0] cap_data;
  logic cap_last;
  logic cap_void;
  logic cap_zero;
  logic cap_erased;
  logic cap_bank;
  logic [3:0] cap_desc;
  logic cap_fstart;
  logic cap_busy;

  pkd_seq_cap #(
      .BANK_WORDS(BANK_WORDS),
      .REC_DEPTH (REC_DEPTH),
      .IDX_W     (IDX_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_clr        (seq_clr),
      .geo_segw       (5'd1),
      .geo_nseg       ((SLOT_W + 1)'(NSEG)),
      .geo_k4         (5'd2),
      .geo_lead_seg   (5'd0),
      .geo_lead_off   (5'd0),
      .spad_cap_in_on (1'b1),
      .seq_rec_valid  (rec_valid),
      .seq_rec_fs     (1'b0),
      .seq_rec_desc   (rec_desc),
      .seq_rec_bad    (1'b0),
      .seq_rec_held   (1'b0),
      .seq_tb_push    (tb_push),
      .seq_tb_wcnt    (tb_wcnt),
      .seq_tb_bank    (16'h0000),
      .seq_tb_ok      (16'hFFFF),
      .seq_seg_done   (seg_done),
      .seq_tile_rd    (tile_rd),
      .seq_rd_data    (rd_data),
      .seq_cap_rd_en  (cap_rd_en),
      .seq_cap_rd_addr(cap_rd_addr),
      .seq_cap_valid  (cap_valid),
      .seq_cap_data   (cap_data),
      .seq_cap_last   (cap_last),
      .seq_cap_void   (cap_void),
      .seq_cap_zero   (cap_zero),
      .seq_cap_erased (cap_erased),
      .seq_cap_bank   (cap_bank),
      .seq_cap_desc   (cap_desc),
      .seq_cap_fstart (cap_fstart),
      .seq_cap_busy   (cap_busy)
  );

  // Ring model, each slot holds the full number of the segment last written into it
  int ring[NSEG];
  int segs_written;
  int rd_seg[4];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 4; bank++) begin
      if (cap_rd_en[bank]) rd_seg[bank] <= ring[4*int'(cap_rd_addr)+bank];
    end
  end

  always_comb begin
    for (int bank = 0; bank < 4; bank++) rd_data[64*bank+:64] = 64'(rd_seg[bank]);
  end

  // Stimulus phases, full rate with the tile fetch busy half the time, then pauses
  int   cyc;
  int   recs_sent;
  int   batches_sent;
  int   phase_rate;
  logic writer_on;

  initial begin
    seq_clr = 1'b0;
    seg_done = '0;
    rec_valid = 1'b0;
    rec_desc = '0;
    tb_push = 1'b0;
    tb_wcnt = 5'(BATCH);
    tile_rd = 1'b0;
    segs_written = 0;
    recs_sent = 0;
    batches_sent = 0;
    for (int slot = 0; slot < NSEG; slot++) ring[slot] = -1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    seq_clr <= 1'b1;
    @(posedge clk);
    seq_clr <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst_n) cyc <= cyc + 1;
    else cyc <= 0;
  end

  // Full rate for 900 clocks, 500 clocks at one segment in eight and a pause of 200, in turn
  assign phase_rate = ((cyc % 1600) >= 900) ? 8 : 1;
  assign writer_on  = rst_n && !seq_clr && (cyc > 4) && (segs_written < WINDOWS + 2) &&
      ((cyc % phase_rate) == 0) && ((cyc % 1600) < 1400);

  always_ff @(posedge clk) begin
    tile_rd   <= ($urandom_range(1, 0) == 1);
    rec_valid <= 1'b0;
    tb_push   <= 1'b0;
    if (writer_on) begin
      ring[segs_written%NSEG] <= segs_written;
      segs_written <= segs_written + 1;
      seg_done <= IDX_W'(segs_written + 1);
    end
    // A window's record follows the write of its second segment
    if ((recs_sent < WINDOWS) && (recs_sent + 2 <= segs_written)) begin
      rec_valid <= 1'b1;
      rec_desc  <= 4'(recs_sent);
      recs_sent <= recs_sent + 1;
    end
    // Its batch follows once the batch's last record is out
    if ((batches_sent * BATCH + BATCH <= recs_sent) && !tb_push) begin
      tb_push <= 1'b1;
      batches_sent <= batches_sent + 1;
    end
  end

  // Check every record against the window it stands for
  int records;
  int words;
  int clean;
  int voided;
  int errors;
  int win_words[2];

  always_ff @(posedge clk) begin
    if (rst_n && cap_valid) begin
      if (!cap_void) win_words[words] <= int'(cap_data[31:0]);
      words <= cap_last ? 0 : words + 1;
      if (cap_last) begin
        records <= records + 1;
        if ((records + 1) % (1 << IDX_W) == 0) begin
          $display("tb: window numbers wrapped after %0d records, %0d clean so far", records + 1,
                   clean);
        end
        if (cap_void) begin
          voided <= voided + 1;
        end else begin
          clean <= clean + 1;
          if ((words != 1) || (win_words[0] != records) || (int'(cap_data[31:0]) != records + 1) ||
              (cap_desc != 4'(records))) begin
            if (errors < 10) begin
              $display("check: record %0d holds segments %0d and %0d, descriptor %0d", records,
                       win_words[0], int'(cap_data[31:0]), cap_desc);
            end
            errors <= errors + 1;
          end
        end
      end
    end
  end

  initial begin
    records = 0;
    words   = 0;
    clean   = 0;
    voided  = 0;
    errors  = 0;
    wait (rst_n);
    $display("tb: %0d windows at STEP 2, window numbers of %0d bits", WINDOWS, IDX_W);
    fork
      begin
        wait (batches_sent * BATCH == WINDOWS);
        repeat (20) @(posedge clk);
        wait (!cap_busy);
        repeat (10) @(posedge clk);
      end
      begin
        repeat (200000) @(posedge clk);
        $display("tb: time-out with %0d records", records);
      end
    join_any
    $display("tb: %0d records, %0d clean, %0d void, %0d wraps", records, clean, voided,
             WINDOWS >> IDX_W);
    if (records != WINDOWS) begin
      $display("check: %0d windows offered but %0d records", WINDOWS, records);
      errors++;
    end
    if (clean < WINDOWS / 16) begin
      $display("check: only %0d clean records", clean);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
