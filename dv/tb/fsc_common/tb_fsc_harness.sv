// Vector-driven harness for the frame sync unit

module tb_fsc_harness #(
    parameter integer LANES = 4,
    parameter integer MAX_CLOCKS = 400000
);

  `include "pkd_defs.vh"
  `include "pkd_fsc_regs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer CFG_W = 32 * PKD_FSC_CFG_WORDS;
  localparam integer STAT_W = 32 * PKD_FSC_STAT_WORDS;
  localparam integer DMAP_W = 32 * PKD_DMAP_CFG_WORDS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CNT_W-1:0] str_t2_cnt = '0;
  logic [LANES*16-1:0] str_t2_i = '0;
  logic [LANES*16-1:0] str_t2_q = '0;
  logic [LANES-1:0] str_t2_tag = '0;
  logic [LANES-1:0] str_t2_mid = '0;
  logic [2*LANES-1:0] str_t2_slip = '0;
  logic str_lock = 1'b1;
  logic str_input_idle = 1'b0;
  // Front-end sample positions of the loop hold, from at.txt with +at, otherwise zero
  logic [23:0] str_t2_at = '0;
  logic [15:0] fe_ref_grp = '0;
  logic [CNT_W-1:0] fsc_t2_cnt;
  logic [LANES*16-1:0] fsc_t2_i;
  logic [LANES*16-1:0] fsc_t2_q;
  logic [LANES-1:0] fsc_t2_tag;
  logic [LANES-1:0] fsc_t2_mid;
  logic [2*LANES-1:0] fsc_t2_slip;
  logic [2*LANES-1:0] fsc_t2_type;
  logic [16*LANES-1:0] fsc_t2_pos;
  logic [4*LANES-1:0] fsc_t2_desc;
  logic fsc_lock;
  logic fsc_tentative;
  logic [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  logic [PKD_DESC_N*PKD_SEG_W-1:0] fsc_seg_tab;
  logic [PKD_DESC_N-1:0] seg_wait_prev = '0;
  logic [CFG_W-1:0] reg_fsc_cfg = PKD_FSC_CFG_RESET;
  logic [31:0] reg_fsc_ctl = '0;
  logic [0:0] reg_fsc_ctl_wr = '0;
  logic [STAT_W-1:0] fsc_stat;
  logic [DMAP_W-1:0] reg_dmap_cfg_p0 = PKD_DMAP_CFG_RESET;
  logic [DMAP_W-1:0] reg_dmap_cfg_p1 = PKD_DMAP_CFG_RESET;
  logic reg_frame_page = 1'b0;
  logic reg_cmt_frame = 1'b0;
  // A commit of the stimulus, and whether it also moves PILOT_SPACING by one, or with
  // +uw_len_toggle=N takes UW_LEN down by N and back on alternate commits. A UW_LEN commit
  // made in lock waits for the next safe frame start, as the register block holds it.
  bit cmt_req = 1'b0;
  bit cmt_layout = 1'b0;
  logic [CFG_W-1:0] cfg_bump = '0;
  int uw_len_toggle = 0;
  logic fsc_frame_safe;
  logic fsc_frame_start;
  logic fsc_frame_page;
  logic [15:0] fsc_nvar;
  logic fsc_nvar_valid;
  logic [2:0] fsc_evt_lock;
  logic [2:0] fsc_evt_unlock;
  logic [2:0] fsc_evt_cycle_slip;
  logic [2:0] fsc_evt_unconfirmed;
  logic [2:0] fsc_evt_frame_drop;
  logic dmap_frame_done = 1'b0;
  logic [3:0] dmap_frame_desc = '0;
  logic seq_frame_untaken = 1'b0;
  logic [3:0] seq_untaken_desc = '0;
  logic fsc_frame_untaken;
  logic fsc_untaken_page;

  pkd_fsc #(
      .LANES(LANES)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .str_t2_cnt         (str_t2_cnt),
      .str_t2_i           (str_t2_i),
      .str_t2_q           (str_t2_q),
      .str_t2_tag         (str_t2_tag),
      .str_t2_mid         (str_t2_mid),
      .str_t2_slip        (str_t2_slip),
      .str_lock           (str_lock),
      .str_t2_at          (str_t2_at),
      .dec_map_from       (16'd0),
      .dec_map_base       (16'd0),
      .dec_map_stages     (3'd0),
      .fe_ref_grp         (fe_ref_grp),
      .str_input_idle     (str_input_idle),
      .fsc_t2_cnt         (fsc_t2_cnt),
      .fsc_t2_i           (fsc_t2_i),
      .fsc_t2_q           (fsc_t2_q),
      .fsc_t2_tag         (fsc_t2_tag),
      .fsc_t2_mid         (fsc_t2_mid),
      .fsc_t2_slip        (fsc_t2_slip),
      .fsc_t2_type        (fsc_t2_type),
      .fsc_t2_pos         (fsc_t2_pos),
      .fsc_t2_desc        (fsc_t2_desc),
      .fsc_lock           (fsc_lock),
      .fsc_tentative      (fsc_tentative),
      .fsc_desc_tab       (fsc_desc_tab),
      .fsc_seg_tab        (fsc_seg_tab),
      .reg_fsc_cfg        (reg_fsc_cfg + cfg_bump),
      .reg_fsc_ctl        (reg_fsc_ctl),
      .reg_fsc_ctl_wr     (reg_fsc_ctl_wr),
      .fsc_stat           (fsc_stat),
      .reg_dmap_cfg_p0    (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1    (reg_dmap_cfg_p1),
      .reg_frame_page     (reg_frame_page),
      .reg_cmt_frame      (reg_cmt_frame),
      .fsc_frame_safe     (fsc_frame_safe),
      .fsc_frame_start    (fsc_frame_start),
      .fsc_frame_page     (fsc_frame_page),
      .dmap_frame_done    (dmap_frame_done),
      .dmap_frame_desc    (dmap_frame_desc),
      .seq_frame_untaken  (seq_frame_untaken),
      .seq_untaken_desc   (seq_untaken_desc),
      .fsc_frame_untaken  (fsc_frame_untaken),
      .fsc_untaken_page   (fsc_untaken_page),
      .fsc_nvar           (fsc_nvar),
      .fsc_nvar_valid     (fsc_nvar_valid),
      .fsc_evt_lock       (fsc_evt_lock),
      .fsc_evt_unlock     (fsc_evt_unlock),
      .fsc_evt_cycle_slip (fsc_evt_cycle_slip),
      .fsc_evt_unconfirmed(fsc_evt_unconfirmed),
      .fsc_evt_frame_drop (fsc_evt_frame_drop)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int out_fd;
  int ev_fd;
  int rot_fd;
  int stim_fd;
  int cfg_fd;
  int items_in = 0;
  int items_out = 0;
  int resets = 0;
  bit probe_rot = 1'b0;
  logic [1:0] last_state = '0;
  logic last_idle = 1'b0;
  logic last_lock = 1'b0;
  logic last_tent = 1'b0;
  logic [63:0] last_stat = '0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // Read the configuration words and the mode table. The file stays open, so that a reset with
  // stimulus bit 8 can load the next block of words.
  task automatic read_cfg();
    cfg_fd = $fopen("cfg.txt", "r");
    if (cfg_fd == 0) fail("cannot open cfg.txt");
    read_cfg_block();
  endtask

  task automatic read_cfg_block();
    logic [31:0] word;
    int code;
    for (int w = 0; w < PKD_FSC_CFG_WORDS; w++) begin
      code = $fscanf(cfg_fd, "%h", word);
      if (code != 1) fail("short cfg.txt");
      reg_fsc_cfg[32*w+:32] = word;
    end
    code = $fscanf(cfg_fd, "%h", word);
    if (code != 1) fail("cfg.txt has no mode table");
    reg_dmap_cfg_p0[31:0] = word;
    code = $fscanf(cfg_fd, "%h", word);
    if (code != 1) fail("cfg.txt has no page 1 mode table");
    reg_dmap_cfg_p1[31:0] = word;
  endtask

  // Log the output items with the descriptor they point to
  always @(posedge clk) begin
    if (rst_n) begin
      if (fsc_t2_cnt > LANES) fail("output count above LANES");
      for (int l = 0; l < LANES; l++) begin
        if (l < fsc_t2_cnt) begin
          logic [3:0] d;
          logic signed [15:0] vi;
          logic signed [15:0] vq;
          d  = fsc_t2_desc[4*l+:4];
          vi = fsc_t2_i[16*l+:16];
          vq = fsc_t2_q[16*l+:16];
          $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, vi, vq,
                  fsc_t2_tag[l], fsc_t2_mid[l], fsc_t2_slip[2*l+:2], fsc_t2_type[2*l+:2],
                  fsc_t2_pos[16*l+:16], d, fsc_lock, fsc_desc_tab[PKD_DESC_W*d+:PKD_DESC_W]);
          items_out++;
          if (items_out == 1) $display("clock %0d: first items out", cycle);
        end else if (fsc_t2_i[16*l+:16] != 0 || fsc_t2_q[16*l+:16] != 0 || fsc_t2_type[2*l+:2] != 0
                     || fsc_t2_pos[16*l+:16] != 0) begin
          fail("unused output lane not zero");
        end
      end
      if (fsc_evt_lock != 0) $fwrite(ev_fd, "%0d lock %0d\n", cycle, fsc_evt_lock);
      if (fsc_evt_unlock != 0) $fwrite(ev_fd, "%0d unlock %0d\n", cycle, fsc_evt_unlock);
      if (fsc_evt_cycle_slip != 0) $fwrite(ev_fd, "%0d slip %0d\n", cycle, fsc_evt_cycle_slip);
      if (fsc_evt_unconfirmed != 0)
        $fwrite(ev_fd, "%0d unconfirmed %0d\n", cycle, fsc_evt_unconfirmed);
      if (u_dut.fsc_car_dtheta_valid) begin
        logic signed [15:0] pe;
        pe = u_dut.u_car.fsc_car_phase_err;
        $fwrite(ev_fd, "%0d loop %0d %0d\n", cycle, pe, $signed(u_dut.fsc_car_omega));
      end
      if (fsc_frame_start) $fwrite(ev_fd, "%0d frame_start %0d\n", cycle, fsc_frame_page);
      if (fsc_frame_start) begin
        $fwrite(ev_fd, "%0d seg_off %0d\n", cycle, fsc_stat[PKD_FSC_SEG_OFF_LSB]);
      end
      if (u_dut.fsc_car_seg_valid) begin
        $fwrite(ev_fd, "%0d seg %0d %0d %0d\n", cycle, u_dut.fsc_car_seg_desc, u_dut.fsc_car_seg_uw,
                u_dut.fsc_car_seg_bad);
      end
      for (int e = 0; e < PKD_DESC_N; e++) begin
        logic [PKD_SEG_W-1:0] entry;
        entry = fsc_seg_tab[PKD_SEG_W*e+:PKD_SEG_W];
        if (!seg_wait_prev[e] && entry[PKD_SEG_WAIT_LSB]) begin
          $fwrite(ev_fd, "%0d segopen %0d\n", cycle, e);
        end
        if (seg_wait_prev[e] && !entry[PKD_SEG_WAIT_LSB]) begin
          $fwrite(ev_fd, "%0d segclose %0d %0d %0d %0d %0d %0d\n", cycle, e,
                  fsc_desc_tab[PKD_DESC_W*e+PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W],
                  entry[PKD_SEG_CNT_LSB+:PKD_SEG_CNT_W], entry[PKD_SEG_LO_LSB+:PKD_SEG_CNT_W],
                  entry[PKD_SEG_HI_LSB+:PKD_SEG_CNT_W], entry[PKD_SEG_BAD_LSB]);
        end
        seg_wait_prev[e] <= entry[PKD_SEG_WAIT_LSB];
      end
      if (fsc_evt_frame_drop != 0) $fwrite(ev_fd, "%0d drop %0d\n", cycle, fsc_evt_frame_drop);
      if (dmap_frame_done) $fwrite(ev_fd, "%0d done %0d\n", cycle, dmap_frame_desc);
      if (fsc_nvar_valid) begin
        $fwrite(ev_fd, "%0d nvar %0d %0d %0d\n", cycle, fsc_nvar,
                fsc_stat[PKD_FSC_SIG_POW_LSB+:16], fsc_stat[PKD_FSC_NOISE_POW_LSB+:16]);
      end
      if (str_input_idle != last_idle) begin
        $fwrite(ev_fd, "%0d idle %0d\n", cycle, str_input_idle);
        $display("clock %0d: input idle %0d", cycle, str_input_idle);
        last_idle = str_input_idle;
      end
      if (fsc_stat[63:0] != last_stat) begin
        $fwrite(ev_fd, "%0d stat %0d %0d\n", cycle, fsc_stat[31:0], fsc_stat[63:32]);
        last_stat = fsc_stat[63:0];
      end
      if (fsc_lock != last_lock) begin
        $fwrite(ev_fd, "%0d lock_out %0d\n", cycle, fsc_lock);
        last_lock = fsc_lock;
      end
      if (fsc_tentative != last_tent) begin
        $fwrite(ev_fd, "%0d tentative_out %0d\n", cycle, fsc_tentative);
        last_tent = fsc_tentative;
      end
      if (fsc_stat[1:0] != last_state) begin
        $fwrite(ev_fd, "%0d state %0d\n", cycle, fsc_stat[1:0]);
        $display("clock %0d: frame sync state %0d", cycle, fsc_stat[1:0]);
        last_state = fsc_stat[1:0];
      end
    end
  end

  // Probe the rotators for the bit-exact check
  always @(negedge rst_n) begin
    if (probe_rot && cycle > 0) $fwrite(rot_fd, "R\n");
  end

  always @(posedge clk) begin
    if (rst_n && probe_rot) begin
      for (int l = 0; l < LANES; l++) begin
        logic signed [15:0] pi;
        logic signed [15:0] pq;
        logic [15:0] ph;
        if (l < u_dut.fsc_cnt_s1) begin
          ph = u_dut.fsc_phase_s1[16*l+:16];
          pi = u_dut.fsc_i_s1[16*l+:16];
          pq = u_dut.fsc_q_s1[16*l+:16];
          $fwrite(rot_fd, "P %0d %0d %0d\n", ph, pi, pq);
        end
        if (l < u_dut.fsc_cnt_t) begin
          pi = u_dut.fsc_rot_i[16*l+:16];
          pq = u_dut.fsc_rot_q[16*l+:16];
          $fwrite(rot_fd, "Q %0d %0d\n", pi, pq);
        end
      end
    end
  end

  // Stimulus bit 7 commits the words of cfg2.txt at the next safe frame start, as the register
  // block applies a FRAME commit in lock
  bit cfg2_req = 1'b0;
  bit cfg2_done = 1'b0;
  logic [CFG_W-1:0] cfg2_words;

  task automatic read_cfg2();
    logic [31:0] word;
    int fd;
    fd = $fopen("cfg2.txt", "r");
    if (fd == 0) return;
    for (int w = 0; w < PKD_FSC_CFG_WORDS; w++) begin
      if ($fscanf(fd, "%h", word) != 1) fail("short cfg2.txt");
      cfg2_words[32*w+:32] = word;
    end
    $fclose(fd);
  endtask

  always @(posedge clk) begin
    if (cfg2_req && !cfg2_done && rst_n
        && (fsc_stat[1:0] != PKD_FSC_STATE_LOCK || fsc_frame_safe)) begin
      cfg2_done <= 1'b1;
      reg_fsc_cfg <= cfg2_words;
      $fwrite(ev_fd, "%0d commit 2\n", cycle);
      $display("clock %0d: FRAME commit of cfg2.txt", cycle);
    end
  end

  // Flip the frame page at the next safe frame start in lock, as a FRAME commit does
  int flip_requests = 0;
  int flips_done = 0;
  bit len_pending = 1'b0;
  bit len_now;

  always @(posedge clk) begin
    reg_cmt_frame <= 1'b0;
    len_now = len_pending || (cmt_req && cmt_layout && uw_len_toggle != 0);
    if (len_now && (fsc_stat[1:0] != PKD_FSC_STATE_LOCK || fsc_frame_safe)) begin
      len_pending <= 1'b0;
      reg_cmt_frame <= 1'b1;
      cfg_bump <= (cfg_bump == '0) ? -(CFG_W'(uw_len_toggle) << PKD_FSC_UW_LEN_LSB) : '0;
      $fwrite(ev_fd, "%0d commit 1\n", cycle);
      $display("clock %0d: FRAME commit with a UW_LEN change", cycle);
    end else if (len_now) begin
      len_pending <= 1'b1;
    end else if (cmt_req) begin
      reg_cmt_frame <= 1'b1;
      if (cmt_layout) cfg_bump <= cfg_bump + (CFG_W'(1) << PKD_FSC_PILOT_SPACING_LSB);
      $fwrite(ev_fd, "%0d commit %0d\n", cycle, cmt_layout);
      $display("clock %0d: FRAME commit%s", cycle, cmt_layout ? " with a layout change" : "");
    end
    if (flip_requests != flips_done && rst_n && fsc_frame_safe
        && fsc_stat[1:0] == PKD_FSC_STATE_LOCK) begin
      reg_frame_page <= !reg_frame_page;
      reg_cmt_frame <= 1'b1;
      flips_done <= flips_done + 1;
      $fwrite(ev_fd, "%0d page %0d\n", cycle, !reg_frame_page);
      $display("clock %0d: frame page flipped to %0d", cycle, !reg_frame_page);
    end
  end

  // Stand in for the demapper, which sends each frame's last beat a while after its descriptor
  // pulse, and hold every frame back during an optional stall
  int done_delay = 1000;
  int stall_at = -1;
  int stall_len = 0;
  int stall_from = -1;
  int stall_frames = 0;
  int lock_starts = 0;
  bit stalled;
  int done_due[$];
  logic [3:0] done_idx[$];

  always @(posedge clk) begin
    dmap_frame_done <= 1'b0;
    if (!rst_n) begin
      done_due.delete();
      done_idx.delete();
    end else begin
      if (u_dut.u_desc.fsc_frame_lock_start) lock_starts++;
      if (fsc_frame_start) begin
        done_due.push_back(cycle + done_delay);
        done_idx.push_back(u_dut.u_desc.fsc_pend_frame[3:0]);
      end
      if (fsc_frame_untaken) begin
        $fwrite(ev_fd, "%0d untaken_done %0d\n", cycle, fsc_untaken_page);
        for (int k = done_idx.size() - 1; k >= 0; k--) begin
          if (done_idx[k] == seq_untaken_desc) begin
            done_due.delete(k);
            done_idx.delete(k);
            break;
          end
        end
      end
      stalled = (stall_at >= 0 && int'(cycle) >= stall_at && int'(cycle) < stall_at + stall_len)
          || (stall_from >= 0 && lock_starts >= stall_from && lock_starts < stall_from + stall_frames);
      if (done_due.size() != 0 && int'(cycle) >= done_due[0] && !stalled) begin
        dmap_frame_done <= 1'b1;
        dmap_frame_desc <= done_idx[0];
        void'(done_due.pop_front());
        void'(done_idx.pop_front());
      end
    end
  end

  // Stand in for the sequencer, which reports the frames it does not take at their first
  // on-time item. Frames started in lock or tentatively are counted at the output from 0, and a
  // report can be held back so that it meets a decided descriptor. With +untaken_given_up a
  // tentative frame that is given up is also reported, 4 clocks after fsc_tentative falls.
  int untaken_from = -1;
  int untaken_frames = 0;
  int untaken_delay = 0;
  bit untaken_given_up = 1'b0;
  int out_starts = 0;
  bit out_prev_pos0 = 1'b0;
  bit out_prev_tent = 1'b0;
  logic [3:0] tent_idx = '0;
  int report_due[$];
  logic [3:0] report_idx[$];

  always @(posedge clk) begin
    seq_frame_untaken <= 1'b0;
    if (!rst_n) begin
      out_prev_pos0 = 1'b0;
      out_prev_tent = 1'b0;
      report_due.delete();
      report_idx.delete();
    end else begin
      // Report a given-up tentative frame by the index its items carried
      if (untaken_given_up && out_prev_tent && !fsc_tentative && !fsc_lock) begin
        report_due.push_back(cycle + 4);
        report_idx.push_back(tent_idx);
        $fwrite(ev_fd, "%0d given_up %0d\n", cycle, tent_idx);
      end
      if (fsc_tentative && fsc_t2_cnt != 0) tent_idx = fsc_t2_desc[4*(fsc_t2_cnt-1)+:4];
      out_prev_tent = fsc_tentative;
      if (report_due.size() != 0 && int'(cycle) >= report_due[0]) begin
        seq_frame_untaken <= 1'b1;
        seq_untaken_desc <= report_idx[0];
        $fwrite(ev_fd, "%0d untaken %0d\n", cycle, report_idx[0]);
        void'(report_due.pop_front());
        void'(report_idx.pop_front());
      end
      for (int l = 0; l < LANES; l++) begin
        if (l < fsc_t2_cnt && !fsc_t2_mid[l]) begin
          if (fsc_t2_pos[16*l+:16] == 0 && !out_prev_pos0 && (fsc_lock || fsc_tentative)
              && fsc_t2_slip[2*l+:2] != PKD_SLIP_DROP) begin
            if (untaken_from >= 0 && out_starts >= untaken_from
                && out_starts < untaken_from + untaken_frames) begin
              report_due.push_back(cycle + untaken_delay);
              report_idx.push_back(fsc_t2_desc[4*l+:4]);
            end
            out_starts++;
          end
          out_prev_pos0 = (fsc_t2_pos[16*l+:16] == 0);
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS) fail("watchdog expired");
  end

  initial begin
    logic [15:0] op;
    logic [15:0] cnt;
    logic [15:0] vi;
    logic [15:0] vq;
    logic [15:0] fl;
    int code;
    int clocks;
    int at_fd;
    logic [23:0] at_value;
    logic [15:0] grp_value;
    probe_rot = $test$plusargs("rot");
    at_fd = 0;
    if ($test$plusargs("at")) begin
      at_fd = $fopen("at.txt", "r");
      if (at_fd == 0) fail("cannot open at.txt");
    end
    void'($value$plusargs("done_delay=%d", done_delay));
    void'($value$plusargs("stall_at=%d", stall_at));
    void'($value$plusargs("stall_len=%d", stall_len));
    void'($value$plusargs("stall_from=%d", stall_from));
    void'($value$plusargs("stall_frames=%d", stall_frames));
    void'($value$plusargs("untaken_from=%d", untaken_from));
    void'($value$plusargs("untaken_frames=%d", untaken_frames));
    void'($value$plusargs("untaken_delay=%d", untaken_delay));
    void'($value$plusargs("uw_len_toggle=%d", uw_len_toggle));
    untaken_given_up = $test$plusargs("untaken_given_up");
    read_cfg();
    read_cfg2();
    out_fd = $fopen("out.txt", "w");
    ev_fd  = $fopen("events.txt", "w");
    if (probe_rot) rot_fd = $fopen("rot.txt", "w");
    stim_fd = $fopen("stim.txt", "r");
    if (stim_fd == 0) fail("cannot open stim.txt");
    $display("fsc harness: LANES=%0d", LANES);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    clocks = 0;
    while (!$feof(
        stim_fd
    )) begin
      code = $fscanf(stim_fd, "%h %h", op, cnt);
      if (code != 2) break;
      @(negedge clk);
      str_t2_cnt = '0;
      str_t2_i = '0;
      str_t2_q = '0;
      str_t2_tag = '0;
      str_t2_mid = '0;
      str_t2_slip = '0;
      reg_fsc_ctl_wr = '0;
      reg_fsc_ctl = '0;
      for (int l = 0; l < LANES; l++) begin
        code = $fscanf(stim_fd, "%h %h %h", vi, vq, fl);
        if (code != 3) fail("short stimulus line");
        if (l < cnt) begin
          str_t2_i[16*l+:16] = vi;
          str_t2_q[16*l+:16] = vq;
          str_t2_tag[l] = fl[0];
          str_t2_mid[l] = fl[1];
          str_t2_slip[2*l+:2] = fl[3:2];
        end
      end
      if (at_fd != 0) begin
        code = $fscanf(at_fd, "%h %h", at_value, grp_value);
        if (code != 2) fail("short at.txt");
        str_t2_at = at_value;
        fe_ref_grp = grp_value;
      end
      rst_n = !op[0];
      if (op[8]) begin
        read_cfg_block();
        $display("clock %0d: next configuration block loaded", cycle);
      end
      str_lock = !op[2];
      str_input_idle = op[6];
      if (op[0]) begin
        resets++;
        $fwrite(ev_fd, "%0d reset 0\n", cycle);
        $display("clock %0d: reset under traffic", cycle);
      end else begin
        str_t2_cnt = cnt[CNT_W-1:0];
        if (items_in == 0 && cnt != 0) $display("clock %0d: first items driven", cycle);
        items_in += cnt;
      end
      if (op[3]) flip_requests++;
      cmt_req = op[4];
      cmt_layout = op[5];
      if (op[1]) begin
        reg_fsc_ctl_wr = 1'b1;
        reg_fsc_ctl[PKD_FSC_RELOCK_LSB] = 1'b1;
        $display("clock %0d: relock", cycle);
      end
      if (op[7]) cfg2_req = 1'b1;
      clocks++;
      if (clocks % 20000 == 0) $display("clock %0d: %0d stimulus clocks driven", cycle, clocks);
    end
    @(negedge clk);
    str_t2_cnt = '0;
    repeat (64) @(posedge clk);
    $fclose(cfg_fd);
    $fclose(out_fd);
    $fclose(ev_fd);
    if (probe_rot) $fclose(rot_fd);
    $display("items in %0d, items out %0d, resets %0d", items_in, items_out, resets);
    if (resets == 0 && items_in != items_out) fail("item count changed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
