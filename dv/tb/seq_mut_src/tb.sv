// Memory-sourced word pacing

module tb_seq_mut_src #(
    parameter int LANES = 1
);

  // Banks of 32 words give rings of 128 segments at STEP 2 down to 8 segments at STEP 32
  localparam int IDX_W = 16;
  localparam int BANK_WORDS = 32;
  localparam int BANK_AW = $clog2(BANK_WORDS);
  localparam int SLOT_W = BANK_AW + 2;
  localparam int BATCH = 4;
  localparam int RUNS = 4;
  localparam int SEGW[RUNS] = '{1, 2, 8, 16};
  localparam int MAX_CLK = 200000;

  `include "pkd_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic seq_clr;
  logic src_run;
  logic src_valid;
  logic [63:0] src_data;
  logic src_last;
  logic src_ready;
  logic [4:0] geo_segw;
  logic [SLOT_W:0] geo_nseg;
  logic [IDX_W-1:0] fetched;
  logic mx_valid;
  logic [63:0] mx_data;
  logic mx_end;
  logic src_clr;
  logic src_geo;

  pkd_seq_src #(
      .BANK_WORDS(BANK_WORDS),
      .IDX_W     (IDX_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_clr        (seq_clr),
      .spad_src_hold  (1'b0),
      .spad_src_run   (src_run),
      .spad_src_valid (src_valid),
      .spad_src_data  (src_data),
      .spad_src_tag   (1'b0),
      .spad_src_tail  (1'b0),
      .spad_src_last  (src_last),
      .seq_src_ready  (src_ready),
      .geo_segw       (geo_segw),
      .geo_nseg       (geo_nseg),
      .seq_fetched    (fetched),
      .seq_in_wd_valid(1'b0),
      .seq_in_wd_data (64'd0),
      .seq_in_wd_tag  (4'd0),
      .seq_in_wd_type (4'd0),
      .seq_in_wd_desc (4'd0),
      .seq_in_wd_fs   (1'b0),
      .seq_in_wd_fl   (1'b0),
      .seq_in_wd_mark (4'd0),
      .seq_in_end     (1'b0),
      .seq_in_busy    (1'b0),
      .seq_rec_valid  (1'b0),
      .seq_rec_held   (1'b0),
      .seq_mx_wd_valid(mx_valid),
      .seq_mx_wd_data (mx_data),
      .seq_mx_wd_tag  (),
      .seq_mx_wd_type (),
      .seq_mx_wd_desc (),
      .seq_mx_wd_fs   (),
      .seq_mx_wd_fl   (),
      .seq_mx_wd_mark (),
      .seq_mx_wd_tail (),
      .seq_mx_end     (mx_end),
      .seq_mx_busy    (),
      .seq_src_geo    (src_geo),
      .seq_src_clr    (src_clr),
      .seq_src_hold   (),
      .seq_src_free   (),
      .seq_evt_src_err()
  );

  // Clear as the sequencer does, two clocks after reset, one clock after the source asks, and at
  // the restart that follows the end of the run
  logic settle_clr;
  logic restart_clr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_clr <= 1'b0;
    else seq_clr <= settle_clr || restart_clr || src_clr;
  end

  // Run state of the bench
  int cyc;
  int run;
  int words;
  int sent;
  int nseg;
  int segw;
  int errors;
  int checked;
  int held;
  int feeding;

  always_ff @(posedge clk) cyc <= cyc + 1;

  // Release windows to the source in batches once their segments are complete, slowly, so the
  // ring fills and the source must wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched <= '0;
    end else if (seq_clr) begin
      fetched <= '0;
    end else if ((int'(fetched) + BATCH <= sent / segw) && ($urandom_range(8 * segw - 1) == 0)) begin
      fetched <= fetched + IDX_W'(BATCH);
    end else if ((sent == words) && (int'(fetched) < sent / segw)) begin
      fetched <= fetched + 1'b1;
    end
  end

  // Check every clock of the run against the writer's rule
  logic starts_segment;
  logic would_drop;
  assign starts_segment = (sent % segw) == 0;
  assign would_drop = starts_segment && ((sent / segw) - int'(fetched) >= nseg);

  always_ff @(posedge clk) begin
    if (rst_n && feeding && src_valid) begin
      checked <= checked + 1;
      if (src_ready && would_drop) begin
        if (errors < 10) begin
          $display("check: run %0d took word %0d into segment %0d with %0d windows fetched, ring of %0d",
                   run, sent, sent / segw, fetched, nseg);
        end
        errors <= errors + 1;
      end
      if (!src_ready && !would_drop) begin
        if (errors < 10) begin
          $display("check: run %0d held word %0d of segment %0d back with %0d windows fetched, ring of %0d",
                   run, sent, sent / segw, fetched, nseg);
        end
        errors <= errors + 1;
      end
      if (!src_ready) held <= held + 1;
    end
    if (rst_n && src_geo && mx_valid && (mx_data != 64'(sent))) begin
      if (errors < 10) begin
        $display("check: run %0d passed word %0d to the writer in place of word %0d", run,
                 mx_data, sent);
      end
      errors <= errors + 1;
    end
  end

  // Offer the words of the run, with gaps
  always_ff @(posedge clk) begin
    if (src_valid && src_ready) begin
      sent <= sent + 1;
      src_data <= 64'(sent + 1);
      src_last <= (sent + 2 == words);
      if (sent + 1 == words) begin
        src_valid <= 1'b0;
        feeding <= 0;
      end else begin
        src_valid <= ($urandom_range(9) != 0);
      end
    end else if (feeding && !src_valid) begin
      src_valid <= 1'b1;
    end
  end

  initial begin
    errors = 0;
    checked = 0;
    cyc = 0;
    settle_clr = 1'b0;
    restart_clr = 1'b0;
    src_run = 1'b0;
    src_valid = 1'b0;
    src_last = 1'b0;
    src_data = '0;
    feeding = 0;
    sent = 0;
    words = 0;
    segw = 1;
    nseg = 4 * BANK_WORDS;
    geo_segw = 5'd1;
    geo_nseg = (SLOT_W + 1)'(nseg);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    settle_clr <= 1'b1;
    @(posedge clk);
    settle_clr <= 1'b0;
    repeat (4) @(posedge clk);

    for (run = 0; run < RUNS; run++) begin
      // Set the geometry of the run and start it
      segw = SEGW[run];
      nseg = 4 * (BANK_WORDS / segw);
      words = 3 * nseg * segw + 5 * segw + 3;
      sent = 0;
      held = 0;
      geo_segw <= 5'(segw);
      geo_nseg <= (SLOT_W + 1)'(nseg);
      $display("tb: run %0d, %0d words of segments of %0d words, ring of %0d segments", run,
               words, segw, nseg);
      @(posedge clk);
      src_run  <= 1'b1;
      src_data <= '0;
      src_last <= (words == 1);

      // Offer the first word only after the clear of the run, as the scratchpad's read latency does
      wait (src_clr);
      repeat (3) @(posedge clk);
      src_valid <= 1'b1;
      feeding   <= 1;

      // Wait for the last word, then restart and end the run as the sequencer and scratchpad do
      fork
        wait (sent == words);
        begin
          repeat (MAX_CLK) @(posedge clk);
          $display("check: run %0d stopped after %0d of %0d words", run, sent, words);
          errors++;
        end
      join_any
      disable fork;
      repeat (20) @(posedge clk);
      if (!mx_end) begin
        $display("check: run %0d does not signal its end", run);
        errors++;
      end
      restart_clr <= 1'b1;
      @(posedge clk);
      restart_clr <= 1'b0;
      @(posedge clk);
      src_run <= 1'b0;
      repeat (12) @(posedge clk);
      if (src_geo) begin
        $display("check: run %0d still holds the source geometry", run);
        errors++;
      end
      $display("tb: run %0d done, %0d words passed, %0d offers held back", run, sent, held);
      if (held == 0) begin
        $display("check: run %0d never filled the ring", run);
        errors++;
      end
    end

    $display("tb: %0d offers checked", checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
