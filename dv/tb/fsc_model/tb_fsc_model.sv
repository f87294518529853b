// Frame sync model comparison testbench

module tb_fsc_model #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_fsc_regs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer CFG_W = 32 * PKD_FSC_CFG_WORDS;
  localparam integer STAT_W = 32 * PKD_FSC_STAT_WORDS;
  localparam integer DMAP_W = 32 * PKD_DMAP_CFG_WORDS;
  localparam integer MAX_CLOCKS = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CNT_W-1:0] str_t2_cnt = '0;
  logic [LANES*16-1:0] str_t2_i = '0;
  logic [LANES*16-1:0] str_t2_q = '0;
  logic [LANES-1:0] str_t2_tag = '0;
  logic [LANES-1:0] str_t2_mid = '0;
  logic [2*LANES-1:0] str_t2_slip = '0;
  logic str_lock = 1'b1;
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
  logic [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  logic [CFG_W-1:0] reg_fsc_cfg = PKD_FSC_CFG_RESET;
  logic [31:0] reg_fsc_ctl = '0;
  logic [0:0] reg_fsc_ctl_wr = '0;
  logic [STAT_W-1:0] fsc_stat;
  logic [DMAP_W-1:0] reg_dmap_cfg_p0 = PKD_DMAP_CFG_RESET;
  logic [DMAP_W-1:0] reg_dmap_cfg_p1 = PKD_DMAP_CFG_RESET;
  logic reg_frame_page = 1'b0;
  logic reg_cmt_frame = 1'b0;
  logic fsc_frame_safe;
  logic fsc_frame_start;
  logic fsc_frame_page;
  logic [15:0] fsc_nvar;
  logic fsc_nvar_valid;
  logic [PKD_EVT_W-1:0] fsc_evt_lock;
  logic [PKD_EVT_W-1:0] fsc_evt_unlock;
  logic [PKD_EVT_W-1:0] fsc_evt_cycle_slip;
  logic [PKD_EVT_W-1:0] fsc_evt_unconfirmed;
  logic [PKD_EVT_W-1:0] fsc_evt_frame_drop;
  logic dmap_frame_done = 1'b0;
  logic [3:0] dmap_frame_desc = '0;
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
      .str_input_idle     (1'b0),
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
      .fsc_tentative      (),
      .fsc_desc_tab       (fsc_desc_tab),
      .reg_fsc_cfg        (reg_fsc_cfg),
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
      .seq_frame_untaken  (1'b0),
      .seq_untaken_desc   (4'd0),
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
  int in_fd;
  int ev_fd;
  int items_out = 0;
  logic [1:0] last_state = '0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (clock %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // Send each frame's last beat a while after its descriptor pulse, as the demapper does, so
  // that descriptor entries are freed
  int done_due[$];
  logic [3:0] done_idx[$];

  always @(posedge clk) begin
    dmap_frame_done <= 1'b0;
    if (!rst_n) begin
      done_due.delete();
      done_idx.delete();
    end else begin
      if (fsc_evt_frame_drop != 0) fail("frame dropped with no downstream stall");
      if (fsc_frame_start) begin
        done_due.push_back(cycle + 1000);
        done_idx.push_back(u_dut.u_desc.fsc_pend_frame[3:0]);
      end
      if (done_due.size() != 0 && int'(cycle) >= done_due[0]) begin
        dmap_frame_done <= 1'b1;
        dmap_frame_desc <= done_idx[0];
        void'(done_due.pop_front());
        void'(done_idx.pop_front());
      end
    end
  end

  // Load configuration and both mode tables
  task automatic read_cfg();
    logic [31:0] word;
    int fd;
    int code;
    fd = $fopen("cfg.txt", "r");
    if (fd == 0) fail("cannot open cfg.txt");
    for (int w = 0; w < PKD_FSC_CFG_WORDS + 2; w++) begin
      code = $fscanf(fd, "%h", word);
      if (code != 1) fail("short cfg.txt");
      if (w < PKD_FSC_CFG_WORDS) reg_fsc_cfg[32*w+:32] = word;
      else if (w == PKD_FSC_CFG_WORDS) reg_dmap_cfg_p0[PKD_DMAP_MODE_MOD_LSB+:32] = word;
      else reg_dmap_cfg_p1[PKD_DMAP_MODE_MOD_LSB+:32] = word;
    end
    $fclose(fd);
  endtask

  // Log every output item and the port events
  always @(posedge clk) begin
    if (rst_n) begin
      if (fsc_t2_cnt > LANES) fail("output count above LANES");
      for (int l = 0; l < LANES; l++) begin
        if (l < fsc_t2_cnt) begin
          logic [3:0] d;
          logic signed [15:0] vi;
          logic signed [15:0] vq;
          logic signed [31:0] freq;
          d = fsc_t2_desc[4*l+:4];
          vi = fsc_t2_i[16*l+:16];
          vq = fsc_t2_q[16*l+:16];
          freq = fsc_stat[PKD_FSC_FREQ_LSB+:PKD_FSC_FREQ_W];
          $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, vi, vq,
                  fsc_t2_tag[l], fsc_t2_mid[l], fsc_t2_slip[2*l+:2], fsc_t2_type[2*l+:2],
                  fsc_t2_pos[16*l+:16], d, fsc_lock, fsc_desc_tab[PKD_DESC_W*d+:PKD_DESC_W], freq);
          items_out++;
        end
      end
      if (fsc_frame_start) $fwrite(ev_fd, "%0d frame_start %0d\n", cycle, fsc_frame_page);
      if (fsc_evt_lock != 0) $fwrite(ev_fd, "%0d lock %0d\n", cycle, fsc_evt_lock);
      if (fsc_evt_unlock != 0) $fwrite(ev_fd, "%0d unlock %0d\n", cycle, fsc_evt_unlock);
      if (fsc_evt_unconfirmed != 0)
        $fwrite(ev_fd, "%0d unconfirmed %0d\n", cycle, fsc_evt_unconfirmed);
      if (fsc_evt_cycle_slip != 0) $fwrite(ev_fd, "%0d slip %0d\n", cycle, fsc_evt_cycle_slip);
      if (fsc_stat[PKD_FSC_STATE_LSB+:PKD_FSC_STATE_W] != last_state) begin
        last_state = fsc_stat[PKD_FSC_STATE_LSB+:PKD_FSC_STATE_W];
        $fwrite(ev_fd, "%0d state %0d\n", cycle, last_state);
        $display("clock %0d: frame sync state %0d", cycle, last_state);
      end
    end
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS) fail("watchdog expired");
  end

  // Drive the stimulus clock by clock
  initial begin
    logic [15:0] op;
    logic [15:0] cnt;
    logic [15:0] vi;
    logic [15:0] vq;
    logic [15:0] fl;
    int stim_fd;
    int code;
    int items_in;
    int lines;
    read_cfg();
    out_fd  = $fopen("out.txt", "w");
    in_fd   = $fopen("in.txt", "w");
    ev_fd   = $fopen("events.txt", "w");
    stim_fd = $fopen("stim.txt", "r");
    if (stim_fd == 0) fail("cannot open stim.txt");
    $display("fsc_model: LANES=%0d", LANES);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    items_in = 0;
    lines = 0;
    forever begin
      code = $fscanf(stim_fd, "%h %h", op, cnt);
      if (code != 2) break;
      @(negedge clk);
      str_t2_cnt = '0;
      str_t2_i = '0;
      str_t2_q = '0;
      str_t2_tag = '0;
      str_t2_mid = '0;
      str_t2_slip = '0;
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
      reg_frame_page = op[1];
      if (op[0]) begin
        if (rst_n) begin
          $fwrite(ev_fd, "%0d reset 0\n", cycle);
          $display("clock %0d: reset under traffic", cycle);
        end
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
        str_t2_cnt = cnt[CNT_W-1:0];
        if (cnt != 0) $fwrite(in_fd, "%0d %0d\n", cycle, cnt);
        items_in += cnt;
      end
      lines++;
      if (lines % 10000 == 0) $display("clock %0d: %0d items driven", cycle, items_in);
    end
    @(negedge clk);
    str_t2_cnt = '0;
    repeat (64) @(posedge clk);
    $fclose(out_fd);
    $fclose(in_fd);
    $fclose(ev_fd);
    $display("items in %0d, items out %0d", items_in, items_out);
    $display("TEST PASSED");
    $finish;
  end

endmodule
