// Register block testbench driven by a generated access script

`timescale 1ns / 1ps

module tb_regs_basic #(
    parameter integer LANES = 4
);

  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"
  `include "pkd_fe_regs.vh"
  `include "pkd_dec_regs.vh"
  `include "pkd_mf_regs.vh"
  `include "pkd_str_regs.vh"
  `include "pkd_fsc_regs.vh"
  `include "pkd_seq_regs.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_dmap_regs.vh"
  `include "../common/pkd_regs_src.svh"

  localparam integer MAX_CLOCKS = 200000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = ~clk;

  // AXI4-Lite
  logic [        PKD_REG_ADDR_W-1:0] s_axil_awaddr;
  logic [                       2:0] s_axil_awprot;
  logic                              s_axil_awvalid;
  wire                               s_axil_awready;
  logic [        PKD_REG_DATA_W-1:0] s_axil_wdata;
  logic [                       3:0] s_axil_wstrb;
  logic                              s_axil_wvalid;
  wire                               s_axil_wready;
  wire  [                       1:0] s_axil_bresp;
  wire                               s_axil_bvalid;
  logic                              s_axil_bready;
  logic [        PKD_REG_ADDR_W-1:0] s_axil_araddr;
  logic [                       2:0] s_axil_arprot;
  logic                              s_axil_arvalid;
  wire                               s_axil_arready;
  wire  [        PKD_REG_DATA_W-1:0] s_axil_rdata;
  wire  [                       1:0] s_axil_rresp;
  wire                               s_axil_rvalid;
  logic                              s_axil_rready;
  wire                               irq;

  // Unit vectors
  wire  [   32*PKD_FE_CFG_WORDS-1:0] reg_fe_cfg;
  wire  [   32*PKD_FE_CTL_WORDS-1:0] reg_fe_ctl;
  wire  [      PKD_FE_CTL_WORDS-1:0] reg_fe_ctl_wr;
  logic [  32*PKD_FE_STAT_WORDS-1:0] fe_stat;
  wire  [  32*PKD_DEC_CFG_WORDS-1:0] reg_dec_cfg;
  wire  [  32*PKD_DEC_CTL_WORDS-1:0] reg_dec_ctl;
  wire  [     PKD_DEC_CTL_WORDS-1:0] reg_dec_ctl_wr;
  logic [ 32*PKD_DEC_STAT_WORDS-1:0] dec_stat;
  wire  [   32*PKD_MF_CFG_WORDS-1:0] reg_mf_cfg;
  wire  [   32*PKD_MF_CTL_WORDS-1:0] reg_mf_ctl;
  wire  [      PKD_MF_CTL_WORDS-1:0] reg_mf_ctl_wr;
  logic [  32*PKD_MF_STAT_WORDS-1:0] mf_stat;
  wire  [  32*PKD_STR_CFG_WORDS-1:0] reg_str_cfg;
  wire  [  32*PKD_STR_CTL_WORDS-1:0] reg_str_ctl;
  wire  [     PKD_STR_CTL_WORDS-1:0] reg_str_ctl_wr;
  logic [ 32*PKD_STR_STAT_WORDS-1:0] str_stat;
  wire  [  32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_cfg;
  wire  [  32*PKD_FSC_CTL_WORDS-1:0] reg_fsc_ctl;
  wire  [     PKD_FSC_CTL_WORDS-1:0] reg_fsc_ctl_wr;
  logic [ 32*PKD_FSC_STAT_WORDS-1:0] fsc_stat;
  wire  [  32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_cfg;
  wire  [  32*PKD_SEQ_CTL_WORDS-1:0] reg_seq_ctl;
  wire  [     PKD_SEQ_CTL_WORDS-1:0] reg_seq_ctl_wr;
  logic [ 32*PKD_SEQ_STAT_WORDS-1:0] seq_stat;
  wire  [ 32*PKD_SPAD_CFG_WORDS-1:0] reg_spad_cfg;
  wire  [ 32*PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl;
  wire  [    PKD_SPAD_CTL_WORDS-1:0] reg_spad_ctl_wr;
  logic [32*PKD_SPAD_STAT_WORDS-1:0] spad_stat;
  wire  [ 32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p0;
  wire  [ 32*PKD_DMAP_CFG_WORDS-1:0] reg_dmap_cfg_p1;
  wire                               reg_frame_page;
  wire  [ 32*PKD_DMAP_CTL_WORDS-1:0] reg_dmap_ctl;
  wire  [    PKD_DMAP_CTL_WORDS-1:0] reg_dmap_ctl_wr;
  logic [32*PKD_DMAP_STAT_WORDS-1:0] dmap_stat;
  wire                               reg_cmt_front;
  wire                               reg_cmt_frame;
  wire                               reg_cmt_seq;
  logic                              mf_blk;
  logic                              fsc_frame_safe;
  logic                              seq_idle;
  logic                              fsc_frame_start;
  logic                              fsc_frame_page;
  logic                              dmap_frame_done;
  logic                              dmap_frame_page;
  logic                              fsc_frame_untaken;
  logic                              fsc_untaken_page;
  logic                              str_lock;
  logic                              fsc_lock;
  logic [                       1:0] spad_bank_valid;
  logic                              spad_load_busy;

  pkd_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .irq                  (irq),
      .reg_fe_cfg           (reg_fe_cfg),
      .reg_fe_ctl           (reg_fe_ctl),
      .reg_fe_ctl_wr        (reg_fe_ctl_wr),
      .fe_stat              (fe_stat),
      .reg_dec_cfg          (reg_dec_cfg),
      .reg_dec_ctl          (reg_dec_ctl),
      .reg_dec_ctl_wr       (reg_dec_ctl_wr),
      .dec_stat             (dec_stat),
      .reg_mf_cfg           (reg_mf_cfg),
      .reg_mf_ctl           (reg_mf_ctl),
      .reg_mf_ctl_wr        (reg_mf_ctl_wr),
      .mf_stat              (mf_stat),
      .reg_str_cfg          (reg_str_cfg),
      .reg_str_ctl          (reg_str_ctl),
      .reg_str_ctl_wr       (reg_str_ctl_wr),
      .str_stat             (str_stat),
      .reg_fsc_cfg          (reg_fsc_cfg),
      .reg_fsc_ctl          (reg_fsc_ctl),
      .reg_fsc_ctl_wr       (reg_fsc_ctl_wr),
      .fsc_stat             (fsc_stat),
      .reg_seq_cfg          (reg_seq_cfg),
      .reg_seq_ctl          (reg_seq_ctl),
      .reg_seq_ctl_wr       (reg_seq_ctl_wr),
      .seq_stat             (seq_stat),
      .reg_spad_cfg         (reg_spad_cfg),
      .reg_spad_ctl         (reg_spad_ctl),
      .reg_spad_ctl_wr      (reg_spad_ctl_wr),
      .spad_stat            (spad_stat),
      .reg_dmap_cfg_p0      (reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1      (reg_dmap_cfg_p1),
      .reg_frame_page       (reg_frame_page),
      .reg_dmap_ctl         (reg_dmap_ctl),
      .reg_dmap_ctl_wr      (reg_dmap_ctl_wr),
      .dmap_stat            (dmap_stat),
      .reg_cmt_front        (reg_cmt_front),
      .reg_cmt_frame        (reg_cmt_frame),
      .reg_cmt_seq          (reg_cmt_seq),
      .mf_blk               (mf_blk),
      .fsc_frame_safe       (fsc_frame_safe),
      .seq_idle             (seq_idle),
      .fsc_frame_start      (fsc_frame_start),
      .fsc_frame_page       (fsc_frame_page),
      .dmap_frame_done      (dmap_frame_done),
      .dmap_frame_page      (dmap_frame_page),
      .fsc_frame_untaken    (fsc_frame_untaken),
      .fsc_untaken_page     (fsc_untaken_page),
      `include "../common/pkd_regs_evt_conn.svh"
      .str_lock             (str_lock),
      .fsc_lock             (fsc_lock),
      .spad_bank_valid      (spad_bank_valid),
      .spad_load_busy       (spad_load_busy)
  );

  `include "../common/pkd_axil_tasks.svh"

  // Watchdog
  initial begin
    repeat (MAX_CLOCKS) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", MAX_CLOCKS);
    $fatal(1, "watchdog");
  end

  // Count strobes and commit pulses
  int fe_ctl_pulses[PKD_FE_CTL_WORDS];
  int cmt_pulses[3];
  int clock_count = 0;
  logic [32*PKD_FE_CFG_WORDS-1:0] fe_cfg_last;
  logic [32*PKD_DEC_CFG_WORDS-1:0] dec_cfg_last;
  logic [32*PKD_SEQ_CFG_WORDS-1:0] seq_cfg_last;
  logic [32*PKD_FSC_CFG_WORDS-1:0] fsc_cfg_last;
  logic front_changed;
  logic frame_changed;
  logic seq_changed;
  logic [2:0] cmt_last;
  int errors = 0;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    fe_cfg_last <= reg_fe_cfg;
    dec_cfg_last <= reg_dec_cfg;
    seq_cfg_last <= reg_seq_cfg;
    fsc_cfg_last <= reg_fsc_cfg;
    front_changed <= rst_n && (reg_fe_cfg !== fe_cfg_last || reg_dec_cfg !== dec_cfg_last);
    frame_changed <= rst_n && reg_fsc_cfg !== fsc_cfg_last;
    seq_changed <= rst_n && reg_seq_cfg !== seq_cfg_last;
    cmt_last <= {reg_cmt_seq, reg_cmt_frame, reg_cmt_front};
    if (rst_n) begin
      for (int word = 0; word < PKD_FE_CTL_WORDS; word++)
      if (reg_fe_ctl_wr[word]) fe_ctl_pulses[word]++;
      if (reg_cmt_front) cmt_pulses[0]++;
      if (reg_cmt_frame) cmt_pulses[1]++;
      if (reg_cmt_seq) cmt_pulses[2]++;

      // A change of the active copy comes with its group's pulse in the same or the next clock
      if (front_changed && !reg_cmt_front && !cmt_last[0])
        fail("FRONT active copy changed without reg_cmt_front");
      if (frame_changed && !reg_cmt_frame && !cmt_last[1])
        fail("FRAME active copy changed without reg_cmt_frame");
      if (seq_changed && !reg_cmt_seq && !cmt_last[2])
        fail("SEQ active copy changed without reg_cmt_seq");
    end
  end

  // Stop at the first failure unless +keep_going asks for the whole list
  task automatic fail(input string what);
    errors++;
    if (!$test$plusargs("keep_going")) begin
      $display("TEST FAILED: %s", what);
      $fatal(1, "regs");
    end
    $display("FAILURE: %s", what);
  endtask

  function automatic logic [31:0] active_word(input int unit, input int word);
    case (unit)
      0: return reg_fe_cfg[32*word+:32];
      1: return reg_dec_cfg[32*word+:32];
      2: return reg_seq_cfg[32*word+:32];
      3: return reg_fsc_cfg[32*word+:32];
      4: return reg_mf_cfg[32*word+:32];
      5: return reg_str_cfg[32*word+:32];
      6: return reg_spad_cfg[32*word+:32];
      7: return reg_dmap_cfg_p0[32*word+:32];
      8: return reg_dmap_cfg_p1[32*word+:32];
      default: return 32'hdeadbeef;
    endcase
  endfunction

  // Ready outputs stay low in reset and in the first clock after it
  task automatic release_reset();
    rst_n <= 1'b1;
    @(negedge clk);
    if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0)
      fail($sformatf(
           "ready outputs %b%b%b in the first clock after reset, expected low",
           s_axil_awready,
           s_axil_wready,
           s_axil_arready
           ));
    @(negedge clk);
    if (s_axil_awready !== 1'b1 || s_axil_wready !== 1'b1 || s_axil_arready !== 1'b1)
      fail($sformatf(
           "ready outputs %b%b%b in the second clock after reset, expected high",
           s_axil_awready,
           s_axil_wready,
           s_axil_arready
           ));
    @(posedge clk);
  endtask

  // Timed program, one entry per clock of the run
  typedef struct {
    int sel;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
  } prog_check_t;

  logic [15:0] pw_addr[int];
  logic [31:0] pw_data[int];
  logic [3:0] pw_strb[int];
  logic [1:0] pw_resp[int];
  int aw_at[int];
  int w_at[int];
  logic [15:0] pr_addr[int];
  logic [31:0] pr_data[int];
  logic [31:0] pr_mask[int];
  logic [1:0] pr_resp[int];
  logic [PKD_EVT_W*SRC_N-1:0] pi_src[int];
  logic pi_lock[int];
  logic [31:0] pi_stat[int];
  logic [2:0] pi_safe[int];
  logic pi_start[int];
  logic pi_done[int];
  logic pi_untaken[int];
  prog_check_t pc[int][$];
  string check_names[4] = '{"irq", "commit pulses", "reg_frame_page", "reg_fe_ctl_wr"};

  // Add one write, issued in clock k with its early half offset clocks before
  task automatic prog_write(input int k, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [1:0] resp, input int split);
    int offset = split >> 1;
    pw_addr[k] = addr;
    pw_data[k] = data;
    pw_strb[k] = strb;
    pw_resp[k] = resp;
    aw_at[(split&1)==0?k-offset : k] = k;
    w_at[(split&1)==1?k-offset : k] = k;
  endtask

  // Run the program with bready and rready high and check every clock
  task automatic prog_run(input int length, input string label);
    int write_issue[$];
    int read_issue[$];
    int issue;
    logic [2:0] held_safe;
    logic [31:0] held_stat;
    logic held_lock;
    logic [31:0] word;
    held_safe = {seq_idle, fsc_frame_safe, mf_blk};
    held_lock = str_lock;
    held_stat = fe_stat[31:0];
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    for (int k = 0; k < length; k++) begin
      // Drive clock k
      if (aw_at.exists(k)) begin
        s_axil_awaddr  <= pw_addr[aw_at[k]];
        s_axil_awvalid <= 1'b1;
      end else s_axil_awvalid <= 1'b0;
      if (w_at.exists(k)) begin
        s_axil_wdata  <= pw_data[w_at[k]];
        s_axil_wstrb  <= pw_strb[w_at[k]];
        s_axil_wvalid <= 1'b1;
      end else s_axil_wvalid <= 1'b0;
      if (pr_addr.exists(k)) begin
        s_axil_araddr  <= pr_addr[k];
        s_axil_arvalid <= 1'b1;
      end else s_axil_arvalid <= 1'b0;
      src_evt <= pi_src.exists(k) ? pi_src[k] : '0;
      str_lock <= pi_lock.exists(k) || held_lock;
      fe_stat[31:0] <= pi_stat.exists(k) ? pi_stat[k] : held_stat;
      {seq_idle, fsc_frame_safe, mf_blk} <= held_safe | (pi_safe.exists(k) ? pi_safe[k] : 3'b000);
      fsc_frame_start <= pi_start.exists(k);
      fsc_frame_page <= pi_start.exists(k) ? pi_start[k] : 1'b0;
      dmap_frame_done <= pi_done.exists(k);
      dmap_frame_page <= pi_done.exists(k) ? pi_done[k] : 1'b0;
      fsc_frame_untaken <= pi_untaken.exists(k);
      fsc_untaken_page <= pi_untaken.exists(k) ? pi_untaken[k] : 1'b0;
      @(negedge clk);

      // Every transfer is taken in its own clock
      if (aw_at.exists(k) && s_axil_awready !== 1'b1)
        fail($sformatf("%s clock %0d: awready low for the write of clock %0d", label, k, aw_at[k]));
      if (w_at.exists(k) && s_axil_wready !== 1'b1)
        fail($sformatf("%s clock %0d: wready low for the write of clock %0d", label, k, w_at[k]));
      if (pr_addr.exists(k) && s_axil_arready !== 1'b1)
        fail($sformatf("%s clock %0d: arready low for a read", label, k));
      if (pw_addr.exists(k)) write_issue.push_back(k);
      if (pr_addr.exists(k)) read_issue.push_back(k);

      // Responses at the table latencies
      if (s_axil_bvalid === 1'b1) begin
        if (write_issue.size() == 0) fail($sformatf("%s clock %0d: unexpected bvalid", label, k));
        issue = write_issue.pop_front();
        if (k != issue + 3)
          fail($sformatf(
               "%s: write of clock %0d to 0x%04h answered in clock %0d, expected %0d",
               label,
               issue,
               pw_addr[issue],
               k,
               issue + 3
               ));
        if (s_axil_bresp !== pw_resp[issue])
          fail($sformatf(
               "%s: write of clock %0d to 0x%04h answered %0d, expected %0d",
               label,
               issue,
               pw_addr[issue],
               s_axil_bresp,
               pw_resp[issue]
               ));
      end
      if (write_issue.size() != 0 && k > write_issue[0] + 3)
        fail($sformatf(
             "%s: no response by clock %0d for the write of clock %0d", label, k, write_issue[0]));
      if (s_axil_rvalid === 1'b1) begin
        if (read_issue.size() == 0) fail($sformatf("%s clock %0d: unexpected rvalid", label, k));
        issue = read_issue.pop_front();
        if (k != issue + 4)
          fail($sformatf(
               "%s: read of clock %0d at 0x%04h answered in clock %0d, expected %0d",
               label,
               issue,
               pr_addr[issue],
               k,
               issue + 4
               ));
        if (s_axil_rresp !== pr_resp[issue] ||
            (s_axil_rdata & pr_mask[issue]) !== (pr_data[issue] & pr_mask[issue]))
          fail($sformatf(
               "%s: read of clock %0d at 0x%04h gave 0x%08h resp %0d, expected 0x%08h mask 0x%08h resp %0d",
               label,
               issue,
               pr_addr[issue],
               s_axil_rdata,
               s_axil_rresp,
               pr_data[issue],
               pr_mask[issue],
               pr_resp[issue]
               ));
      end
      if (read_issue.size() != 0 && k > read_issue[0] + 4)
        fail($sformatf(
             "%s: no response by clock %0d for the read of clock %0d", label, k, read_issue[0]));

      // Port checks of this clock
      if (pc.exists(k))
        foreach (pc[k][index]) begin
          prog_check_t check = pc[k][index];
          case (check.sel)
            0: word = 32'(irq);
            1: word = 32'({reg_cmt_seq, reg_cmt_frame, reg_cmt_front});
            2: word = 32'(reg_frame_page);
            3: word = 32'(reg_fe_ctl_wr);
            4: word = reg_fe_ctl[32*check.a+:32];
            default: word = active_word(int'(check.a), int'(check.b));
          endcase
          if (check.sel == 4 && word !== check.b)
            fail($sformatf(
                 "%s clock %0d: fe control word %0d is 0x%08h, expected 0x%08h",
                 label,
                 k,
                 check.a,
                 word,
                 check.b
                 ));
          else if (check.sel == 5 && word !== check.c)
            fail($sformatf(
                 "%s clock %0d: active word %0d of unit %0d is 0x%08h, expected 0x%08h",
                 label,
                 k,
                 check.b,
                 check.a,
                 word,
                 check.c
                 ));
          else if (check.sel < 4 && word !== check.a)
            fail($sformatf(
                 "%s clock %0d: %s is 0x%0h, expected 0x%0h",
                 label,
                 k,
                 check_names[check.sel],
                 word,
                 check.a
                 ));
        end
      @(posedge clk);
    end

    // Idle and drop the program
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    src_evt <= '0;
    str_lock <= held_lock;
    fe_stat[31:0] <= held_stat;
    {seq_idle, fsc_frame_safe, mf_blk} <= held_safe;
    fsc_frame_start <= 1'b0;
    dmap_frame_done <= 1'b0;
    fsc_frame_untaken <= 1'b0;
    if (write_issue.size() != 0 || read_issue.size() != 0)
      fail($sformatf(
           "%s: %0d write and %0d read responses missing at the end",
           label,
           write_issue.size(),
           read_issue.size()
           ));
    axil_writes += pw_addr.num();
    axil_reads += pr_addr.num();
    pw_addr.delete();
    pw_data.delete();
    pw_strb.delete();
    pw_resp.delete();
    aw_at.delete();
    w_at.delete();
    pr_addr.delete();
    pr_data.delete();
    pr_mask.delete();
    pr_resp.delete();
    pi_src.delete();
    pi_lock.delete();
    pi_stat.delete();
    pi_safe.delete();
    pi_start.delete();
    pi_done.delete();
    pi_untaken.delete();
    pc.delete();
    @(posedge clk);
  endtask

  // Fill the response buffers with bready and rready low, then drain them
  task automatic depth_run(input logic [15:0] waddr, input logic [31:0] wbase,
                           input logic [15:0] raddr, input logic [31:0] rexpect);
    int aw_count = 0;
    int w_count = 0;
    int ar_count = 0;
    int b_count = 0;
    int r_count = 0;
    s_axil_bready  <= 1'b0;
    s_axil_rready  <= 1'b0;
    s_axil_awaddr  <= waddr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= wbase;
    s_axil_wstrb   <= 4'hf;
    s_axil_wvalid  <= 1'b1;
    s_axil_araddr  <= raddr;
    s_axil_arvalid <= 1'b1;
    for (int k = 0; k < 40; k++) begin
      if (k == 24) begin
        if (aw_count != 5 || w_count != 5 || ar_count != 6)
          fail($sformatf(
               "with responses held the block took %0d addresses, %0d data and %0d reads, expected 5, 5 and 6",
               aw_count,
               w_count,
               ar_count
               ));
        if (s_axil_bvalid !== 1'b1 || s_axil_rvalid !== 1'b1) fail("responses not waiting");
        s_axil_bready <= 1'b1;
        s_axil_rready <= 1'b1;
      end
      @(negedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_count++;
      if (s_axil_wvalid && s_axil_wready) w_count++;
      if (s_axil_arvalid && s_axil_arready) ar_count++;
      if (s_axil_bvalid && s_axil_bready) begin
        b_count++;
        if (s_axil_bresp !== 2'b00) fail("buffered write answered with an error");
      end
      if (s_axil_rvalid && s_axil_rready) begin
        r_count++;
        if (s_axil_rresp !== 2'b00 || s_axil_rdata !== rexpect)
          fail($sformatf("buffered read gave 0x%08h, expected 0x%08h", s_axil_rdata, rexpect));
      end
      @(posedge clk);
      if (aw_count == 6) s_axil_awvalid <= 1'b0;
      if (w_count == 6) s_axil_wvalid <= 1'b0;
      else s_axil_wdata <= wbase + w_count;
      if (ar_count == 7) s_axil_arvalid <= 1'b0;
    end
    $display("response buffers took %0d writes and %0d reads", b_count, r_count);
    if (b_count != 6 || r_count != 7)
      fail($sformatf("%0d write and %0d read responses, expected 6 and 7", b_count, r_count));
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    axil_writes += b_count;
    axil_reads += r_count;
    @(posedge clk);
  endtask

  initial begin
    int fd;
    int code;
    int line;
    int op;
    logic [31:0] f1;
    logic [31:0] f2;
    logic [31:0] f3;
    logic [31:0] f4;
    logic [31:0] f5;
    logic [31:0] f6;
    logic [1:0] resp;
    logic [1:0] resp2;
    logic [31:0] data;
    string label;

    axil_idle();
    fe_stat = '0;
    dec_stat = '0;
    mf_stat = '0;
    str_stat = '0;
    fsc_stat = '0;
    seq_stat = '0;
    spad_stat = '0;
    dmap_stat = '0;
    mf_blk = 1'b0;
    fsc_frame_safe = 1'b0;
    seq_idle = 1'b0;
    fsc_frame_start = 1'b0;
    fsc_frame_page = 1'b0;
    dmap_frame_done = 1'b0;
    dmap_frame_page = 1'b0;
    fsc_frame_untaken = 1'b0;
    fsc_untaken_page = 1'b0;
    src_evt = '0;
    str_lock = 1'b0;
    fsc_lock = 1'b0;
    spad_bank_valid = 2'b00;
    spad_load_busy = 1'b0;
    repeat (6) @(posedge clk);
    release_reset();
    @(posedge clk);

    fd = $fopen("script.txt", "r");
    if (fd == 0) fail("script.txt missing");
    line  = 0;
    label = "start";

    // Run the script
    while (1) begin
      code = $fscanf(fd, "%d %h %h %h %h %h %h\n", op, f1, f2, f3, f4, f5, f6);
      if (code != 7) break;
      line++;
      case (op)
        0: begin
          label = $sformatf("step %0d", f1);
          $display("clock %0d: %s", clock_count, label);
        end
        1: begin
          axil_write_ordered(f1[15:0], f2, f3[3:0], int'(f5), int'(f6), resp);
          if (resp !== f4[1:0])
            fail($sformatf(
                 "line %0d (%s): write 0x%04h answered %0d, expected %0d",
                 line,
                 label,
                 f1[15:0],
                 resp,
                 f4[1:0]
                 ));
        end
        2: begin
          axil_read(f1[15:0], data, resp);
          if (resp !== f4[1:0] || (data & f3) !== (f2 & f3))
            fail($sformatf(
                 "line %0d (%s): read 0x%04h gave 0x%08h resp %0d, expected 0x%08h mask 0x%08h resp %0d",
                 line,
                 label,
                 f1[15:0],
                 data,
                 resp,
                 f2,
                 f3,
                 f4[1:0]
                 ));
        end
        3: begin
          axil_write_read(f1[15:0], f2, 4'hf, f3[15:0], resp, data, resp2);
          if (resp !== 2'b00 || resp2 !== 2'b00 || (data & f5) !== (f4 & f5))
            fail($sformatf(
                 "line %0d (%s): write and read in one clock gave 0x%08h, expected 0x%08h",
                 line,
                 label,
                 data,
                 f4
                 ));
        end
        4: begin
          case (f1)
            0: mf_blk <= f2[0];
            1: fsc_frame_safe <= f2[0];
            2: seq_idle <= f2[0];
            3: begin
              str_lock <= f2[0];
              fsc_lock <= f2[1];
              spad_bank_valid <= f2[3:2];
              spad_load_busy <= f2[4];
            end
            default: fail("bad level select");
          endcase
          @(posedge clk);
        end
        5: begin
          case (f1)
            0: mf_blk <= 1'b1;
            1: fsc_frame_safe <= 1'b1;
            default: fail("bad pulse select");
          endcase
          @(posedge clk);
          mf_blk <= 1'b0;
          fsc_frame_safe <= 1'b0;
          @(posedge clk);
        end
        6: begin
          // Fire one source for one clock and follow irq, source SRC_N is a fall of str_lock
          if (f1 == SRC_N) begin
            str_lock <= 1'b1;
            @(posedge clk);
            str_lock <= 1'b0;
          end else begin
            src_evt[PKD_EVT_W*f1+:PKD_EVT_W] <= f2[PKD_EVT_W-1:0];
          end
          @(posedge clk);
          src_evt <= '0;
          @(posedge clk);
          @(posedge clk);
          if (irq !== f3[0])
            fail($sformatf(
                 "line %0d (%s): irq %b two clocks after the event, expected %b",
                 line,
                 label,
                 irq,
                 f3[0]
                 ));
        end
        7: begin
          src_evt <= '0;
          src_evt[PKD_EVT_W*f1+:PKD_EVT_W] <= f2[PKD_EVT_W-1:0];
          repeat (f3) @(posedge clk);
          src_evt <= '0;
          @(posedge clk);
        end
        8: repeat (f1) @(posedge clk);
        9: begin
          if (active_word(int'(f1), int'(f2)) !== f3)
            fail($sformatf(
                 "line %0d (%s): active word %0d of unit %0d is 0x%08h, expected 0x%08h",
                 line,
                 label,
                 f2,
                 f1,
                 active_word(
                     int'(f1), int'(f2)
                 ),
                 f3
                 ));
        end
        10: begin
          if (fe_ctl_pulses[f1] != int'(f2) || reg_fe_ctl[32*f1+:32] !== f3)
            fail($sformatf(
                 "line %0d (%s): fe control word %0d pulsed %0d times value 0x%08h, expected %0d and 0x%08h",
                 line,
                 label,
                 f1,
                 fe_ctl_pulses[f1],
                 reg_fe_ctl[32*f1+:32],
                 f2,
                 f3
                 ));
        end
        11: begin
          if (irq !== f1[0]) fail($sformatf("line %0d (%s): irq is %b", line, label, irq));
        end
        12: begin
          axil_bready_wait = int'(f1);
          axil_rready_wait = int'(f2);
        end
        14: begin
          fe_stat[32*f1+:32] <= f2;
          @(posedge clk);
        end
        15: begin
          if (cmt_pulses[0] != int'(f1) || cmt_pulses[1] != int'(f2) || cmt_pulses[2] != int'(f3))
            fail($sformatf(
                 "line %0d (%s): commit pulses %0d %0d %0d, expected %0d %0d %0d",
                 line,
                 label,
                 cmt_pulses[0],
                 cmt_pulses[1],
                 cmt_pulses[2],
                 f1,
                 f2,
                 f3
                 ));
        end
        16: begin
          // Reset in the middle of a write
          fork
            axil_write(f1[15:0], f2, 4'hf, resp);
          join_none
          repeat (f3) @(posedge clk);
          disable fork;
          rst_n <= 1'b0;
          axil_idle();
          repeat (4) @(posedge clk);
          release_reset();
          @(posedge clk);
          for (int word = 0; word < PKD_FE_CTL_WORDS; word++) fe_ctl_pulses[word] = 0;
          for (int group = 0; group < 3; group++) cmt_pulses[group] = 0;
        end
        20: prog_write(int'(f1), f2[15:0], f3, f4[3:0], f5[1:0], int'(f6));
        21: begin
          pr_addr[int'(f1)] = f2[15:0];
          pr_data[int'(f1)] = f3;
          pr_mask[int'(f1)] = f4;
          pr_resp[int'(f1)] = f5[1:0];
        end
        22: begin
          case (f2)
            0: begin
              if (!pi_src.exists(int'(f1))) pi_src[int'(f1)] = '0;
              pi_src[int'(f1)][PKD_EVT_W*f3+:PKD_EVT_W] = f4[PKD_EVT_W-1:0];
            end
            1: pi_lock[int'(f1)] = 1'b1;
            2: pi_stat[int'(f1)] = f3;
            3: pi_safe[int'(f1)] = f3[2:0];
            4: pi_start[int'(f1)] = f3[0];
            5: pi_done[int'(f1)] = f3[0];
            6: pi_untaken[int'(f1)] = f3[0];
            default: fail("bad program input");
          endcase
        end
        23: begin
          prog_check_t check;
          check.sel = int'(f2);
          check.a   = f3;
          check.b   = f4;
          check.c   = f5;
          pc[int'(f1)].push_back(check);
        end
        24: begin
          prog_run(int'(f1), label);
        end
        25: depth_run(f1[15:0], f2, f3[15:0], f4);
        default: fail($sformatf("unknown op %0d on line %0d", op, line));
      endcase
    end
    if (line == 0) fail("empty script");
    if (errors != 0) begin
      $display("TEST FAILED: %0d failures", errors);
      $fatal(1, "regs");
    end
    $display("%0d script lines, %0d writes, %0d reads", line, axil_writes, axil_reads);
    $display("TEST PASSED");
    $finish;
  end

endmodule
