// Demapper smoke test

module tb_dmap_smoke;

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer CFG_W = 32 * PKD_DMAP_CFG_WORDS;
  localparam integer TDATA_W = 8 * ((36 * LANES + 7) / 8);
  localparam integer TUSER_W = 2 * LANES + 5;
  localparam integer UW_LEN = 32;
  localparam integer HDR_LEN = 8;
  localparam integer PILOT_LEN = 4;
  localparam integer PILOT_SPACING = 20;
  localparam integer WINDOW = 16;
  localparam integer WATCHDOG = 200000;
  localparam integer SLOTS = 60;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Input beat
  typedef struct {
    int cnt;
    logic [8*LANES-1:0] i;
    logic [8*LANES-1:0] q;
    logic [LANES-1:0] erase;
    logic [2*LANES-1:0] kind;
    logic [4*LANES-1:0] desc;
    logic [LANES-1:0] bank;
    logic [LANES-1:0] fstart;
    logic [LANES-1:0] flast;
    logic [LANES-1:0] wlast;
    bit kept_window;
  } beat_t;

  // Expected output symbol
  typedef struct {
    int frame;
    int label;
    bit erased;
    int bits;
    bit scaled;
    int yi;
    int yq;
    int modulation;
    int page;
  } sym_t;

  beat_t beat_q[$];
  sym_t expect_q[$];
  int frame_mode[int];
  int frame_page[int];
  int frame_data[int];
  bit dist_bank_q[$];

  // DUT ports
  logic pp_eq_valid = 1'b0;
  wire dmap_eq_ready;
  logic [CNT_W-1:0] pp_eq_cnt = '0;
  logic [8*LANES-1:0] pp_eq_i = '0;
  logic [8*LANES-1:0] pp_eq_q = '0;
  logic [LANES-1:0] pp_eq_erase = '0;
  logic [2*LANES-1:0] pp_eq_type = '0;
  logic [4*LANES-1:0] pp_eq_desc = '0;
  logic [LANES-1:0] pp_eq_bank = '0;
  logic [LANES-1:0] pp_eq_fstart = '0;
  logic [LANES-1:0] pp_eq_flast = '0;
  logic [LANES-1:0] pp_eq_wlast = '0;
  logic [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  logic [CFG_W-1:0] cfg_p0 = PKD_DMAP_CFG_RESET;
  logic [CFG_W-1:0] cfg_p1 = PKD_DMAP_CFG_RESET;
  logic reg_cmt_frame = 1'b0;
  logic reg_frame_page = 1'b0;
  logic [31:0] reg_dmap_ctl = '0;
  logic [0:0] reg_dmap_ctl_wr = '0;
  wire [63:0] dmap_stat;
  logic [15:0] fsc_nvar = 16'd40;
  logic fsc_nvar_valid = 1'b0;
  wire m_axis_llr_tvalid;
  logic m_axis_llr_tready = 1'b0;
  wire [TDATA_W-1:0] m_axis_llr_tdata;
  wire [TUSER_W-1:0] m_axis_llr_tuser;
  wire m_axis_llr_tlast;
  wire dmap_dist_valid;
  wire dmap_dist_bank;
  wire [23:0] dmap_dist_sum;
  wire [5:0] dmap_dist_cnt;
  wire dmap_frame_done;
  wire dmap_frame_page;
  wire [2:0] dmap_evt_erased;
  wire [2:0] dmap_evt_frames;

  pkd_dmap #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pp_eq_valid      (pp_eq_valid),
      .dmap_eq_ready    (dmap_eq_ready),
      .pp_eq_cnt        (pp_eq_cnt),
      .pp_eq_i          (pp_eq_i),
      .pp_eq_q          (pp_eq_q),
      .pp_eq_erase      (pp_eq_erase),
      .pp_eq_type       (pp_eq_type),
      .pp_eq_desc       (pp_eq_desc),
      .pp_eq_bank       (pp_eq_bank),
      .pp_eq_fstart     (pp_eq_fstart),
      .pp_eq_flast      (pp_eq_flast),
      .pp_eq_wlast      (pp_eq_wlast),
      .fsc_desc_tab     (fsc_desc_tab),
      .reg_dmap_cfg_p0  (cfg_p0),
      .reg_dmap_cfg_p1  (cfg_p1),
      .reg_cmt_frame    (reg_cmt_frame),
      .reg_frame_page   (reg_frame_page),
      .reg_dmap_ctl     (reg_dmap_ctl),
      .reg_dmap_ctl_wr  (reg_dmap_ctl_wr),
      .dmap_stat        (dmap_stat),
      .fsc_nvar         (fsc_nvar),
      .fsc_nvar_valid   (fsc_nvar_valid),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .dmap_dist_valid  (dmap_dist_valid),
      .dmap_dist_bank   (dmap_dist_bank),
      .dmap_dist_sum    (dmap_dist_sum),
      .dmap_dist_cnt    (dmap_dist_cnt),
      .dmap_frame_done  (dmap_frame_done),
      .dmap_frame_page  (dmap_frame_page),
      .dmap_evt_erased  (dmap_evt_erased),
      .dmap_evt_frames  (dmap_evt_frames)
  );

  // Failure and watchdog
  int cycle = 0;
  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Descriptor d: even entries QPSK mode 2, odd entries 32APSK mode 13, page (d / 2) mod 2
  initial begin
    for (int d = 0; d < PKD_DESC_N; d++) begin
      logic [PKD_DESC_W-1:0] entry;
      entry = '0;
      entry[PKD_DESC_FRAME_LSB+:16] = 16'(d);
      entry[PKD_DESC_MODE_LSB+:4] = (d % 2 == 0) ? 4'd2 : 4'd13;
      entry[PKD_DESC_MOD_LSB+:2] = (d % 2 == 0) ? PKD_MOD_QPSK : PKD_MOD_32APSK;
      entry[PKD_DESC_PAGE_LSB] = (d / 2) % 2;
      fsc_desc_tab[d*PKD_DESC_W+:PKD_DESC_W] = entry;
    end
  end

  // Reference points from the ring registers, following the design document
  function automatic int sine_entry(input int k);
    return int'($floor(16384.0 * $sin(k * 3.14159265358979323846 / 96.0) + 0.5));
  endfunction

  function automatic int field(input logic [CFG_W-1:0] cfg, input int lsb, input int width);
    return int'((cfg >> lsb) & ((1 << width) - 1));
  endfunction

  function automatic void ref_point(input logic [CFG_W-1:0] cfg, input int slot, output int x,
                                    output int y);
    int ring_rad  [7];
    int ring_phase[7];
    int ring_size [7];
    int ring, first, angle, quadrant, residual, cos_mag, sin_mag, xm, ym;
    ring_rad = '{
        field(cfg, PKD_DMAP_QPSK_RAD_LSB, 8),
        field(cfg, PKD_DMAP_8PSK_RAD_LSB, 8),
        field(cfg, PKD_DMAP_16APSK_RAD1_LSB, 8),
        field(cfg, PKD_DMAP_16APSK_RAD2_LSB, 8),
        field(cfg, PKD_DMAP_32APSK_RAD1_LSB, 8),
        field(cfg, PKD_DMAP_32APSK_RAD2_LSB, 8),
        field(cfg, PKD_DMAP_32APSK_RAD3_LSB, 8)
    };
    ring_phase = '{
        field(cfg, PKD_DMAP_QPSK_PHASE_LSB, 8),
        field(cfg, PKD_DMAP_8PSK_PHASE_LSB, 8),
        field(cfg, PKD_DMAP_16APSK_PHASE1_LSB, 8),
        field(cfg, PKD_DMAP_16APSK_PHASE2_LSB, 8),
        field(cfg, PKD_DMAP_32APSK_PHASE1_LSB, 8),
        field(cfg, PKD_DMAP_32APSK_PHASE2_LSB, 8),
        field(cfg, PKD_DMAP_32APSK_PHASE3_LSB, 8)
    };
    ring_size = '{4, 8, 4, 12, 4, 12, 16};
    first = 0;
    ring = 0;
    while (slot >= first + ring_size[ring]) begin
      first += ring_size[ring];
      ring++;
    end
    angle = (ring_phase[ring] % 192 + (slot - first) * (192 / ring_size[ring])) % 192;
    quadrant = angle / 48;
    residual = angle % 48;
    cos_mag = sine_entry((quadrant % 2 == 1) ? residual : 48 - residual);
    sin_mag = sine_entry((quadrant % 2 == 1) ? 48 - residual : residual);
    xm = (ring_rad[ring] * cos_mag + 8192) >>> 14;
    ym = (ring_rad[ring] * sin_mag + 8192) >>> 14;
    x = (quadrant == 1 || quadrant == 2) ? -xm : xm;
    y = (quadrant >= 2) ? -ym : ym;
  endfunction

  function automatic int ref_label(input logic [CFG_W-1:0] cfg, input int modulation, input int p);
    case (modulation)
      0: return field(cfg, PKD_DMAP_LABEL_QPSK_LSB + 2 * p, 2);
      1: return field(cfg, PKD_DMAP_LABEL_8PSK_LSB + 3 * p, 3);
      2: return field(cfg, PKD_DMAP_LABEL_16APSK_0_LSB + 32 * (p / 8) + 4 * (p % 8), 4);
      default: return field(cfg, PKD_DMAP_LABEL_32APSK_0_LSB + 32 * (p / 6) + 5 * (p % 6), 5);
    endcase
  endfunction

  // Compare the built points of both pages with the reference
  task automatic check_points();
    int x, y, errors;
    logic [17:0] stored;
    errors = 0;
    for (int page = 0; page < 2; page++) begin
      for (int s = 0; s < SLOTS; s++) begin
        ref_point(page ? cfg_p1 : cfg_p0, s, x, y);
        stored = dut.u_build.dmap_store[page*SLOTS+s];
        if (int'($signed(stored[8:0])) != x || int'($signed(stored[17:9])) != y) begin
          $display("point page %0d slot %0d: built (%0d, %0d), expected (%0d, %0d)", page, s,
                   $signed(stored[8:0]), $signed(stored[17:9]), x, y);
          errors++;
        end
      end
    end
    if (errors != 0) fail("built constellation differs from the ring registers");
    $display("points of both pages match the ring registers");
  endtask

  task automatic wait_build();
    int guard;
    guard = 0;
    repeat (2) @(posedge clk);
    while (dmap_stat[PKD_DMAP_BUILD_BUSY_LSB] !== 1'b0) begin
      @(posedge clk);
      guard++;
      if (guard > 2000) fail("constellation build did not finish");
    end
  endtask

  // Build the items of one frame and cut them into windows and beats
  int frame_count = 0;
  int erase_pct = 5;
  int noise = 0;
  bit scaled_check = 1'b0;
  int windows_kept = 0;

  task automatic add_frame(input int data_len);
    int f, desc, modulation, page, points, bits, p, x, y, label, pos, in_window, chunk;
    int n_items;
    logic [7:0] item_i[$];
    logic [7:0] item_q[$];
    bit item_erase[$];
    int item_kind[$];
    bit window_bank;
    bit window_kept;
    logic [CFG_W-1:0] cfg;
    beat_t beat;

    f = frame_count++;
    desc = f % PKD_DESC_N;
    modulation = (desc % 2 == 0) ? 0 : 3;
    page = (desc / 2) % 2;
    points = (modulation == 0) ? 4 : 32;
    bits = (modulation == 0) ? 2 : 5;
    cfg = page ? cfg_p1 : cfg_p0;
    frame_mode[f] = (desc % 2 == 0) ? 2 : 13;
    frame_page[f] = page;
    frame_data[f] = data_len;

    // Unique word and header
    for (int k = 0; k < UW_LEN + HDR_LEN; k++) begin
      item_i.push_back(($urandom % 2) ? 8'sd64 : -8'sd64);
      item_q.push_back(8'd0);
      item_erase.push_back(($urandom % 100) < erase_pct);
      item_kind.push_back((k < UW_LEN) ? PKD_TYPE_UW : PKD_TYPE_HDR);
    end

    // Payload with pilot blocks, ending on a pilot block when the length is a multiple of the spacing
    for (int k = 0; k < data_len; k++) begin
      sym_t sym;
      p = $urandom % points;
      ref_point(cfg, (modulation == 0) ? p : 28 + p, x, y);
      label = ref_label(cfg, modulation, p);
      sym.yi = x / 2 + ((noise > 0) ? int'($urandom % (2 * noise + 1)) - noise : 0);
      sym.yq = y / 2 + ((noise > 0) ? int'($urandom % (2 * noise + 1)) - noise : 0);
      sym.yi = (sym.yi > 127) ? 127 : (sym.yi < -128) ? -128 : sym.yi;
      sym.yq = (sym.yq > 127) ? 127 : (sym.yq < -128) ? -128 : sym.yq;
      sym.scaled = scaled_check;
      sym.modulation = modulation;
      sym.page = page;
      item_i.push_back(8'(sym.yi));
      item_q.push_back(8'(sym.yq));
      sym.frame  = f;
      sym.label  = label;
      sym.erased = ($urandom % 100) < erase_pct;
      sym.bits   = bits;
      item_erase.push_back(sym.erased);
      item_kind.push_back(PKD_TYPE_DATA);
      expect_q.push_back(sym);
      if ((k + 1) % PILOT_SPACING == 0) begin
        for (int m = 0; m < PILOT_LEN; m++) begin
          item_i.push_back(8'(64 + int'($urandom % 5) - 2));
          item_q.push_back(8'(int'($urandom % 5) - 2));
          item_erase.push_back(1'b0);
          item_kind.push_back(PKD_TYPE_PILOT);
        end
      end
    end

    // Windows of WINDOW items, beats of one to LANES items inside a window
    n_items = item_i.size();
    pos = 0;
    while (pos < n_items) begin
      int window_end;
      window_end  = (pos + WINDOW < n_items) ? pos + WINDOW : n_items;
      window_bank = $urandom % 2;
      window_kept = 1'b0;
      for (int k = pos; k < window_end; k++) begin
        if (item_kind[k] == PKD_TYPE_DATA && !item_erase[k]) window_kept = 1'b1;
      end
      if (window_kept) windows_kept++;
      dist_bank_q.push_back(window_bank);
      while (pos < window_end) begin
        chunk = 1 + ($urandom % LANES);
        if (pos + chunk > window_end) chunk = window_end - pos;
        beat.cnt = chunk;
        beat.i = '0;
        beat.q = '0;
        beat.erase = '0;
        beat.kind = '0;
        beat.desc = '0;
        beat.bank = '0;
        beat.fstart = '0;
        beat.flast = '0;
        beat.wlast = '0;
        beat.kept_window = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          beat.desc[4*l+:4] = 4'(desc);
          beat.bank[l] = window_bank;
        end
        for (int l = 0; l < chunk; l++) begin
          beat.i[8*l+:8] = item_i[pos+l];
          beat.q[8*l+:8] = item_q[pos+l];
          beat.erase[l] = item_erase[pos+l];
          beat.kind[2*l+:2] = 2'(item_kind[pos+l]);
          beat.fstart[l] = (pos + l == 0);
          beat.flast[l] = (pos + l == n_items - 1);
          beat.wlast[l] = (pos + l == window_end - 1);
          if (pos + l == window_end - 1) beat.kept_window = 1'b1;
        end
        beat_q.push_back(beat);
        pos += chunk;
      end
    end
  endtask

  // Drive beats with random gaps, noting when each window with a report is accepted
  int gap_pct = 20;
  bit kept_pending = 1'b0;
  int window_clock_q[$];
  int window_take_q[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_eq_valid  <= 1'b0;
      kept_pending <= 1'b0;
    end else if (!pp_eq_valid || dmap_eq_ready) begin
      if (pp_eq_valid && kept_pending) window_clock_q.push_back(cycle);
      if (beat_q.size() != 0 && int'($urandom % 100) >= gap_pct) begin
        beat_t beat;
        beat = beat_q.pop_front();
        pp_eq_valid  <= 1'b1;
        pp_eq_cnt    <= CNT_W'(beat.cnt);
        pp_eq_i      <= beat.i;
        pp_eq_q      <= beat.q;
        pp_eq_erase  <= beat.erase;
        pp_eq_type   <= beat.kind;
        pp_eq_desc   <= beat.desc;
        pp_eq_bank   <= beat.bank;
        pp_eq_fstart <= beat.fstart;
        pp_eq_flast  <= beat.flast;
        pp_eq_wlast  <= beat.wlast;
        kept_pending <= beat.kept_window;
      end else begin
        pp_eq_valid  <= 1'b0;
        kept_pending <= 1'b0;
      end
    end
  end

  // Random backpressure, with occasional long stalls
  int stall_pct = 30;
  int stall_run = 0;
  bit full_rate = 1'b0;
  always @(posedge clk) begin
    if (full_rate) begin
      m_axis_llr_tready <= 1'b1;
      if (rst_n && pp_eq_valid && !dmap_eq_ready)
        fail("ready low at full rate with the port ready");
    end else if (stall_run > 0) begin
      stall_run <= stall_run - 1;
      m_axis_llr_tready <= 1'b0;
    end else if (($urandom % 1000) < 3) begin
      stall_run <= 20 + ($urandom % 60);
      m_axis_llr_tready <= 1'b0;
    end else begin
      m_axis_llr_tready <= int'($urandom % 100) >= stall_pct;
    end
  end

  // Max-log LLR in real arithmetic for a known variance
  int nvar_fixed = 1200;
  int scaled_seen = 0;
  int unsaturated_seen = 0;
  function automatic int scaled_llr(input sym_t sym, input int k);
    logic [CFG_W-1:0] cfg;
    int points, x, y, lbl;
    real d, best0, best1, value, scale;
    cfg = sym.page ? cfg_p1 : cfg_p0;
    points = (sym.modulation == 0) ? 4 : 32;
    best0 = 1.0e12;
    best1 = 1.0e12;
    for (int p = 0; p < points; p++) begin
      ref_point(cfg, (sym.modulation == 0) ? p : 28 + p, x, y);
      lbl = ref_label(cfg, sym.modulation, p);
      d   = ((2.0 * sym.yi - x) ** 2 + (2.0 * sym.yq - y) ** 2) / 4.0;
      if (lbl[k]) begin
        if (d < best1) best1 = d;
      end else begin
        if (d < best0) best0 = d;
      end
    end
    scale = field(cfg, PKD_DMAP_LLR_SCALE_LSB, 8) / 16.0;
    value = (best1 - best0) * scale / nvar_fixed;
    if (value > 31.0) value = 31.0;
    if (value < -31.0) value = -31.0;
    return int'((value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5));
  endfunction

  // Check every accepted LLR beat against the expected symbols
  int beats_seen = 0;
  int symbols_seen = 0;
  int erased_seen = 0;
  int frames_seen = 0;
  int frames_done = 0;
  int dist_seen = 0;
  int last_frame = -1;
  int frames_base = 0;
  bit checking = 1'b1;

  always @(posedge clk) begin
    if (rst_n && checking && m_axis_llr_tvalid && m_axis_llr_tready) begin
      int f, n, s, k;
      logic [5:0] llr;
      bit want_last;
      if (expect_q.size() == 0) fail("LLR beat with no symbol expected");
      f = expect_q[0].frame;
      n = 0;
      while (n < LANES && n < expect_q.size() && expect_q[n].frame == f) n++;
      want_last = (n == expect_q.size()) || (expect_q[n].frame != f);
      if (m_axis_llr_tuser[LANES-1:0] != LANES'((1 << n) - 1))
        fail($sformatf(
             "frame %0d: slot valid bits %b, expected %0d slots", f, m_axis_llr_tuser[LANES-1:0], n
             ));
      if (m_axis_llr_tlast != want_last)
        fail($sformatf("frame %0d: tlast %0b, expected %0b", f, m_axis_llr_tlast, want_last));
      if (m_axis_llr_tuser[2*LANES] != (f != last_frame))
        fail($sformatf("frame %0d: first-beat flag wrong", f));
      if (m_axis_llr_tuser[2*LANES+1+:4] != 4'(frame_mode[f]))
        fail($sformatf("frame %0d: mode wrong", f));
      for (s = 0; s < n; s++) begin
        sym_t sym;
        sym = expect_q.pop_front();
        if (m_axis_llr_tuser[LANES+s] != sym.erased)
          fail($sformatf("frame %0d: erasure flag of slot %0d wrong", f, s));
        for (k = 0; k < 6; k++) begin
          llr = m_axis_llr_tdata[36*s+6*k+:6];
          if (sym.erased || k >= sym.bits) begin
            if (llr != 6'd0)
              fail($sformatf("frame %0d slot %0d: LLR %0d is %0d, expected 0", f, s, k, $signed(llr)
                   ));
          end else if (sym.scaled) begin
            int want;
            want = scaled_llr(sym, k);
            if (int'($signed(llr)) > want + 1 || int'($signed(llr)) < want - 1)
              fail($sformatf(
                   "frame %0d slot %0d: LLR %0d is %0d, about %0d expected",
                   f,
                   s,
                   k,
                   $signed(
                       llr
                   ),
                   want
                   ));
            scaled_seen++;
            if (want > -31 && want < 31) unsaturated_seen++;
          end else begin
            if (llr == 6'd0 || llr[5] != sym.label[k])
              fail($sformatf(
                   "frame %0d slot %0d: LLR %0d is %0d for label %b",
                   f,
                   s,
                   k,
                   $signed(
                       llr
                   ),
                   sym.label[4:0]
                   ));
          end
        end
        symbols_seen++;
        if (sym.erased) erased_seen++;
      end
      if (f != last_frame) frames_seen++;
      last_frame = f;
      beats_seen++;
    end
  end

  // Note when each window's last beat leaves the input slice
  // The slice can hold a beat after its handshake, so that clock is read inside the unit.
  always @(posedge clk) begin
    if (rst_n && dut.dmap_accept && |(dut.dmap_in_wlast & dut.dmap_lanes_in))
      window_take_q.push_back(cycle);
  end

  // Count frame ends and window distances
  always @(posedge clk) begin
    if (rst_n && checking && dmap_frame_done) begin
      if (dmap_frame_page != frame_page[frames_done+frames_base])
        fail("frame done with the wrong page");
      frames_done++;
    end
    if (rst_n && checking && dmap_dist_valid) begin
      if (dist_bank_q.size() == 0) fail("distance report with no window expected");
      if (dmap_dist_bank != dist_bank_q.pop_front()) fail("distance report with the wrong bank");
      if (window_clock_q.size() == 0 || window_take_q.size() == 0 ||
          cycle != window_take_q.pop_front() + 11 || cycle < window_clock_q.pop_front() + 12)
        fail("distance report not 11 clocks after its window left the input slice");
      if (noise == 0 && dmap_dist_sum > {18'd0, dmap_dist_cnt} * 24'd4)
        fail($sformatf("window distance %0d over %0d symbols on the points", dmap_dist_sum,
                       dmap_dist_cnt));
      dist_seen++;
    end
  end

  // Wait until every expected symbol has left
  task automatic drain(input string phase);
    int guard;
    guard = 0;
    while (expect_q.size() != 0 || beat_q.size() != 0 || dist_bank_q.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) fail({phase, ": output did not drain"});
    end
    repeat (40) @(posedge clk);
    if (frames_done != frame_count - frames_base) fail({phase, ": frame done count wrong"});
    $display("%s: %0d beats, %0d symbols, %0d erased, %0d frames, %0d window distances", phase,
             beats_seen, symbols_seen, erased_seen, frames_done, dist_seen);
  endtask

  task automatic seed_nvar();
    @(posedge clk);
    fsc_nvar_valid <= 1'b1;
    @(posedge clk);
    fsc_nvar_valid <= 1'b0;
  endtask

  // Test sequence
  initial begin
    int lengths[8] = '{40, 37, 64, 61, 100, 83, 20, 21};

    $display("reset");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_build();
    check_points();

    $display("commit a new outer ring into page 1");
    cfg_p1[PKD_DMAP_32APSK_PHASE3_LSB+:8] = 8'd6;
    cfg_p1[PKD_DMAP_32APSK_RAD3_LSB+:8]   = 8'd170;
    @(posedge clk);
    reg_frame_page <= 1'b1;
    reg_cmt_frame  <= 1'b1;
    @(posedge clk);
    reg_cmt_frame <= 1'b0;
    wait_build();
    check_points();
    seed_nvar();

    $display("QPSK and 32APSK frames, random backpressure");
    for (int r = 0; r < 2; r++) begin
      foreach (lengths[k]) add_frame(lengths[k]);
    end
    drain("frames");
    if (dmap_stat[33:32] != 2'b11) fail("a bank has no pilot estimate");
    if (dmap_stat[15:0] < 16'd2 || dmap_stat[15:0] > 16'd7 || dmap_stat[31:16] < 16'd2 || dmap_stat[31:16] > 16'd7)
      fail($sformatf(
           "pilot estimates %0d and %0d, about 4 expected", dmap_stat[15:0], dmap_stat[31:16]));
    $display("pilot estimates %0d and %0d", dmap_stat[15:0], dmap_stat[31:16]);

    $display("no gaps, no backpressure stalls");
    gap_pct   = 0;
    stall_pct = 0;
    wait (!m_axis_llr_tvalid && stall_run == 0);
    full_rate = 1'b1;
    for (int r = 0; r < 4; r++) add_frame(lengths[r]);
    drain("full rate");
    full_rate = 1'b0;

    $display("reset under traffic");
    gap_pct   = 10;
    stall_pct = 30;
    for (int r = 0; r < 4; r++) add_frame(lengths[r]);
    repeat (150) @(posedge clk);
    checking = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    beat_q.delete();
    expect_q.delete();
    dist_bank_q.delete();
    window_clock_q.delete();
    window_take_q.delete();
    repeat (3) @(posedge clk);
    last_frame = -1;
    frames_done = 0;
    frames_base = frame_count;
    checking = 1'b1;
    rst_n <= 1'b1;
    wait_build();
    check_points();
    seed_nvar();
    for (int r = 0; r < 8; r++) add_frame(lengths[r]);
    drain("after reset");

    $display("noisy symbols with a held variance of %0d", nvar_fixed);
    reg_dmap_ctl <= 32'h3;
    reg_dmap_ctl_wr <= 1'b1;
    fsc_nvar <= 16'(nvar_fixed);
    @(posedge clk);
    reg_dmap_ctl_wr <= 1'b0;
    seed_nvar();
    repeat (8) @(posedge clk);
    if (dmap_stat[15:0] != 16'(nvar_fixed) || dmap_stat[31:16] != 16'(nvar_fixed))
      fail("seeded estimates not taken");
    noise = 12;
    scaled_check = 1'b1;
    for (int r = 0; r < 8; r++) add_frame(lengths[r]);
    drain("noisy");
    $display("%0d LLRs within one step of the real-valued max-log LLR, %0d of them unsaturated",
             scaled_seen, unsaturated_seen);
    if (unsaturated_seen < scaled_seen / 4) fail("too few unsaturated LLRs to check the scale");

    $display("TEST PASSED");
    $finish;
  end

endmodule
