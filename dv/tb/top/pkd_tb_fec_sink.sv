// FEC decoder model with backpressure and an LLR scoreboard

module pkd_tb_fec_sink #(
    parameter integer LANES  = 4,
    parameter integer DATA_W = (LANES == 1) ? 40 : 36 * LANES,
    parameter integer USER_W = 2 * LANES + 5
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              m_axis_llr_tvalid,
    output logic              m_axis_llr_tready,
    input  logic [DATA_W-1:0] m_axis_llr_tdata,
    input  logic [USER_W-1:0] m_axis_llr_tuser,
    input  logic              m_axis_llr_tlast
);

  localparam integer SLOT_W = 36;
  localparam integer LLR_W = 6;
  localparam integer START_BIT = 2 * LANES;
  localparam integer MODE_LSB = 2 * LANES + 1;

  // Backpressure: fraction of clocks low in thousandths, runs of 1 to run_max clocks
  int stall_permille = 0;
  int run_max = 1;
  int run_left = 0;
  longint low_clocks = 0;
  longint clocks = 0;
  int longest_run = 0;
  int run_now = 0;
  bit tracked = 1'b0;
  bit first_run = 1'b0;

  // Expected frames: mode, data symbol count and labels
  int exp_mode[$];
  int exp_count[$];
  int exp_first[$];
  int exp_label[$];
  int exp_bits[$];
  int mod_bits[16];

  // Received frame under assembly
  int rx_label[$];
  bit rx_erase[$];
  int rx_mode;
  int rx_beats;
  bit in_frame;
  bit short_seen;

  // Alignment of received frames to expected ones
  int align = -1;
  bit aligned = 1'b0;

  // Results
  longint beats = 0;
  longint symbols = 0;
  longint frames = 0;
  longint erased = 0;
  longint bits_checked = 0;
  longint bit_errors = 0;
  longint zero_llrs = 0;
  longint erased_late = 0;
  int checked_frames = 0;
  int frame_errors = 0;
  int count_errors = 0;
  int mode_errors = 0;
  bit fatal_on_count = 1'b1;
  bit verbose = 1'b1;
  // Leave frame checks to the test, which then only counts frames here
  bit scoreboard = 1'b1;

  // Frames dropped whole: how many expected frames a received one may skip, and how many it did
  int max_skip = 0;
  longint frames_skipped = 0;

  // Checked frames in a row, up to the last one, with no erased symbol
  int clean_run = 0;

  // Forced stall: clocks of tready low still to come
  int hold_left = 0;

  // Received frames written out for a later check, when the file is open
  int dump_file = 0;

  // Input stop: the frame that closes last after it may be the one the idle flush completed,
  // so its results are held back until another frame closes after it
  bit input_stopped = 1'b0;
  bit tail_held = 1'b0;
  int tail_frame = -1;
  longint tail_errors = 0;
  longint tail_checked = 0;
  int tail_erased = 0;
  int tail_early_erased = 0;
  int tail_symbols = 0;
  bit tail_frame_first = 1'b0;
  int tail_kept = 0;

  // Load the expected file: per frame a line "frame MODE COUNT BITS" and COUNT label lines
  task automatic load(input string path);
    int file;
    int mode;
    int count;
    int bits;
    int label;
    string word;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open expected LLR file %s", path);
      $fatal(1, "expected file");
    end
    exp_mode.delete();
    exp_count.delete();
    exp_first.delete();
    exp_label.delete();
    exp_bits.delete();
    while ($fscanf(
        file, "%s %d %d %d\n", word, mode, count, bits
    ) == 4) begin
      if (word != "frame") begin
        $display("TEST FAILED: expected file %s has '%s' where a frame line belongs", path, word);
        $fatal(1, "expected file");
      end
      exp_mode.push_back(mode);
      exp_count.push_back(count);
      exp_first.push_back(exp_label.size());
      exp_bits.push_back(bits);
      mod_bits[mode] = bits;
      for (int n = 0; n < count; n++) begin
        if ($fscanf(file, "%h\n", label) != 1) begin
          $display("TEST FAILED: expected file %s ends inside frame %0d", path,
                   exp_mode.size() - 1);
          $fatal(1, "expected file");
        end
        exp_label.push_back(label);
      end
    end
    $fclose(file);
    $display("[fec] expecting %0d frames from %s", exp_mode.size(), path);
  endtask

  task automatic set_backpressure(input int permille, input int longest);
    stall_permille = permille;
    run_max = (longest < 1) ? 1 : longest;
    tracked = 1'b0;
  endtask

  // Backpressure whose low fraction follows the target over any long window
  task automatic set_backpressure_tracked(input int permille, input int longest);
    set_backpressure(permille, longest);
    tracked = 1'b1;
    first_run = 1'b1;
  endtask

  // Hold tready low for a number of clocks from the next one
  task automatic hold(input int count);
    hold_left = count;
  endtask

  // Clear the results and frame statistics
  task automatic clear_results();
    beats = 0;
    symbols = 0;
    frames = 0;
    erased = 0;
    bits_checked = 0;
    bit_errors = 0;
    zero_llrs = 0;
    erased_late = 0;
    frame_errors = 0;
    count_errors = 0;
    mode_errors = 0;
    frames_skipped = 0;
    clean_run = 0;
    tail_held = 1'b0;
    longest_run = 0;
    low_clocks = 0;
    clocks = 0;
  endtask

  // Forget the frame under assembly and the alignment, for a restart after reset
  task automatic resync();
    checked_frames = 0;
    rx_label.delete();
    rx_erase.delete();
    in_frame = 1'b0;
    aligned = 1'b0;
    align = -1;
    tail_held = 1'b0;
  endtask

  // Add one closed frame to the results
  task automatic take_results(input longint errors, input longint checked, input int erased_count,
                              input bit first);
    if (!first) erased_late += erased_count;
    clean_run = (erased_count == 0) ? clean_run + 1 : 0;
    bits_checked += checked;
    bit_errors += errors;
    if (errors != 0) frame_errors++;
  endtask

  // Erased slots of the received frame that precede its final run of erased slots
  function automatic int early_erasures();
    int last;
    int count;
    last = rx_erase.size();
    while (last > 0 && rx_erase[last-1]) last--;
    count = 0;
    for (int n = 0; n < last; n++) if (rx_erase[n]) count++;
    return count;
  endfunction

  // Results with the held frame: its erasures before its final erased run, and its unerased bits
  function automatic longint late_erasures();
    return erased_late + (tail_held ? longint'(tail_early_erased) : 0);
  endfunction

  function automatic longint all_bits();
    return bits_checked + (tail_held ? tail_checked : 0);
  endfunction

  function automatic longint all_errors();
    return bit_errors + (tail_held ? tail_errors : 0);
  endfunction

  task automatic report_tail();
    if (!tail_held) return;
    if (dump_file != 0) $fdisplay(dump_file, "tail %0d %0d", tail_frame, tail_kept);
    $display("[fec] frame %0d closed last after the input stop: %0d symbols, %0d erased, ",
             tail_frame, tail_symbols, tail_erased,
             "%0d of them before its final erased run, %0d of %0d bits wrong", tail_early_erased,
             tail_errors, tail_checked);
  endtask

  // A frame held back at the input stop counts as usual once another frame follows it
  task automatic release_tail();
    if (!tail_held) return;
    take_results(tail_errors, tail_checked, tail_erased, tail_frame_first);
    tail_held = 1'b0;
  endtask

  // Bit errors of the received frame against expected frame f, erased symbols skipped
  function automatic longint compare(input int f, output longint checked);
    longint errors;
    int bits;
    errors = 0;
    checked = 0;
    bits = exp_bits[f];
    for (int n = 0; n < rx_label.size() && n < exp_count[f]; n++) begin
      if (rx_erase[n]) continue;
      for (int k = 0; k < bits; k++) begin
        checked++;
        if (rx_label[n][k] != exp_label[exp_first[f]+n][k]) errors++;
      end
    end
    return errors;
  endfunction

  // Close a received frame: count, mode and hard decisions
  task automatic close_frame();
    longint errors;
    longint checked;
    longint best;
    longint best_checked;
    int f;
    frames++;
    if (!scoreboard) return;
    if (!aligned) begin
      best = -1;
      best_checked = 0;
      for (int c = 0; c < exp_mode.size(); c++) begin
        errors = compare(c, checked);
        if (best < 0 || errors < best) begin
          best = errors;
          best_checked = checked;
          align = c;
        end
      end
      if (best_checked == 0) begin
        $display("[fec] first received frame has no unerased symbol, alignment deferred");
        return;
      end
      aligned = 1'b1;
      if (verbose)
        $display(
            "[fec] first received frame matches expected frame %0d with %0d of %0d bits wrong",
            align,
            best,
            best_checked
        );
    end else if (max_skip > 0) begin
      // Take the nearest following expected frame that matches best, since frames can be dropped
      f = align + 1;
      best = -1;
      for (int c = align + 1; c <= align + 1 + max_skip && c < exp_mode.size(); c++) begin
        errors = compare(c, checked);
        if (checked != 0 && (best < 0 || errors < best)) begin
          best = errors;
          f = c;
        end
      end
      if (f > align + 1) begin
        frames_skipped += f - align - 1;
        if (verbose) $display("[fec] %0d expected frames missing before frame %0d", f - align - 1, f);
      end
      align = f;
    end else begin
      align++;
    end
    if (align >= exp_mode.size()) begin
      $display("[fec] frame %0d beyond the expected frames, not checked", align);
      return;
    end
    f = align;
    if (rx_label.size() != exp_count[f]) begin
      count_errors++;
      $display("[fec] frame %0d carried %0d data symbols, expected %0d", f, rx_label.size(),
               exp_count[f]);
      if (fatal_on_count) begin
        $display("TEST FAILED: LLR count of frame %0d is %0d, expected %0d", f, rx_label.size(),
                 exp_count[f]);
        $fatal(1, "llr count");
      end
    end
    if (rx_beats != (exp_count[f] + LANES - 1) / LANES) begin
      count_errors++;
      $display("TEST FAILED: frame %0d took %0d beats, expected %0d", f, rx_beats,
               (exp_count[f] + LANES - 1) / LANES);
      $fatal(1, "beat count");
    end
    if (rx_mode != exp_mode[f]) begin
      mode_errors++;
      $display("TEST FAILED: frame %0d carried mode %0d, expected %0d", f, rx_mode, exp_mode[f]);
      $fatal(1, "frame mode");
    end
    errors = compare(f, checked);
    checked_frames++;
    if (input_stopped) begin
      release_tail();
      tail_held = 1'b1;
      tail_frame = f;
      tail_errors = errors;
      tail_checked = checked;
      tail_erased = rx_erase.sum() with (int'(item));
      tail_early_erased = early_erasures();
      tail_kept = rx_erase.size();
      while (tail_kept > 0 && rx_erase[tail_kept-1]) tail_kept--;
      tail_symbols = rx_label.size();
      tail_frame_first = (checked_frames == 1);
    end else begin
      take_results(errors, checked, rx_erase.sum() with (int'(item)), checked_frames == 1);
    end
    if (dump_file != 0) begin
      $fdisplay(dump_file, "frame %0d %0d %0d %0d", f, rx_mode, rx_label.size(), errors);
      for (int n = 0; n < rx_label.size(); n++)
        $fdisplay(dump_file, "%0d %0d %0d", rx_erase[n],
                  (n < exp_count[f]) ? rx_label[n] : -1,
                  (n < exp_count[f]) ? exp_label[exp_first[f]+n] : -1);
    end
    if (verbose)
      $display(
          "[fec] frame %0d: %0d symbols, %0d erased, %0d of %0d bits wrong",
          f,
          rx_label.size(),
          rx_erase.sum() with (int'(item)),
          errors,
          checked
      );
  endtask

  // Drive tready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_llr_tready <= 1'b0;
      run_left = 0;
    end else begin
      clocks++;
      if (!m_axis_llr_tready) low_clocks++;
      if (run_left == 0 && stall_permille > 0) begin
        // Start a run with the probability that gives the average low fraction
        longint start_ppm;
        start_ppm = (64'd2000000 * stall_permille) / ((1000 - stall_permille) * (run_max + 1));
        if (!tracked) begin
          if (longint'($urandom_range(999999)) < start_ppm) run_left = $urandom_range(run_max, 1);
        end else if (1000 * low_clocks < longint'(stall_permille) * clocks ||
                     (1000 * low_clocks < longint'(stall_permille) * clocks + 500 * run_max &&
                      longint'($urandom_range(999999)) < 2 * start_ppm)) begin
          // A tracked run starts at once when the low clocks fall behind the target, and at
          // random while they are less than half a long run ahead, so the fraction never ends
          // below the target. The first run is the longest allowed.
          run_left = first_run ? run_max : $urandom_range(run_max, 1);
          first_run = 1'b0;
        end
      end
      if (hold_left > 0) begin
        hold_left--;
        run_now++;
        if (run_now > longest_run) longest_run = run_now;
        m_axis_llr_tready <= 1'b0;
      end else if (run_left > 0) begin
        run_left--;
        run_now++;
        if (run_now > longest_run) longest_run = run_now;
        m_axis_llr_tready <= 1'b0;
      end else begin
        run_now = 0;
        m_axis_llr_tready <= 1'b1;
      end
    end
  end

  // Take beats
  always @(posedge clk) begin
    if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready) begin
      beats++;
      if (m_axis_llr_tuser[START_BIT]) begin
        if (in_frame && verbose)
          $display("[fec] frame start inside a frame, partial frame dropped");
        rx_label.delete();
        rx_erase.delete();
        rx_beats = 0;
        rx_mode  = int'(m_axis_llr_tuser[MODE_LSB+:4]);
        in_frame = 1'b1;
      end
      if (in_frame) begin
        rx_beats++;
        for (int s = 0; s < LANES; s++) begin
          if (m_axis_llr_tuser[s]) begin
            int label;
            logic [SLOT_W-1:0] slot;
            slot  = m_axis_llr_tdata[SLOT_W*s+:SLOT_W];
            label = 0;
            for (int k = 0; k < 6; k++) begin
              if (slot[LLR_W*k+LLR_W-1]) label |= 1 << k;
              if (k < mod_bits[rx_mode] && slot[LLR_W*k+:LLR_W] == '0 && !m_axis_llr_tuser[LANES+s])
                zero_llrs++;
            end
            rx_label.push_back(label);
            rx_erase.push_back(m_axis_llr_tuser[LANES+s]);
            symbols++;
            if (m_axis_llr_tuser[LANES+s]) erased++;
          end
        end
        if (m_axis_llr_tlast) begin
          close_frame();
          in_frame = 1'b0;
        end
      end
    end
  end

endmodule
