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
  logic [   PKD_EVT_W*PKD_CNT_N-1:0] cnt_evt;
  logic [             PKD_IRQ_N-1:0] irq_src;
  logic                              str_lock;
  logic                              fsc_lock;
  logic [                       1:0] spad_bank_valid;
  logic                              spad_load_busy;

  pkd_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .irq            (irq),
      .reg_fe_cfg     (reg_fe_cfg),
      .reg_fe_ctl     (reg_fe_ctl),
      .reg_fe_ctl_wr  (reg_fe_ctl_wr),
      .fe_stat        (fe_stat),
      .reg_dec_cfg    (reg_dec_cfg),
      .reg_dec_ctl    (reg_dec_ctl),
      .reg_dec_ctl_wr (reg_dec_ctl_wr),
      .dec_stat       (dec_stat),
      .reg_mf_cfg     (reg_mf_cfg),
      .reg_mf_ctl     (reg_mf_ctl),
      .reg_mf_ctl_wr  (reg_mf_ctl_wr),
      .mf_stat        (mf_stat),
      .reg_str_cfg    (reg_str_cfg),
      .reg_str_ctl    (reg_str_ctl),
      .reg_str_ctl_wr (reg_str_ctl_wr),
      .str_stat       (str_stat),
      .reg_fsc_cfg    (reg_fsc_cfg),
      .reg_fsc_ctl    (reg_fsc_ctl),
      .reg_fsc_ctl_wr (reg_fsc_ctl_wr),
      .fsc_stat       (fsc_stat),
      .reg_seq_cfg    (reg_seq_cfg),
      .reg_seq_ctl    (reg_seq_ctl),
      .reg_seq_ctl_wr (reg_seq_ctl_wr),
      .seq_stat       (seq_stat),
      .reg_spad_cfg   (reg_spad_cfg),
      .reg_spad_ctl   (reg_spad_ctl),
      .reg_spad_ctl_wr(reg_spad_ctl_wr),
      .spad_stat      (spad_stat),
      .reg_dmap_cfg_p0(reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1(reg_dmap_cfg_p1),
      .reg_frame_page (reg_frame_page),
      .reg_dmap_ctl   (reg_dmap_ctl),
      .reg_dmap_ctl_wr(reg_dmap_ctl_wr),
      .dmap_stat      (dmap_stat),
      .reg_cmt_front  (reg_cmt_front),
      .reg_cmt_frame  (reg_cmt_frame),
      .reg_cmt_seq    (reg_cmt_seq),
      .mf_blk         (mf_blk),
      .fsc_frame_safe (fsc_frame_safe),
      .seq_idle       (seq_idle),
      .fsc_frame_start(fsc_frame_start),
      .fsc_frame_page (fsc_frame_page),
      .dmap_frame_done(dmap_frame_done),
      .dmap_frame_page(dmap_frame_page),
      .cnt_evt        (cnt_evt),
      .irq_src        (irq_src),
      .str_lock       (str_lock),
      .fsc_lock       (fsc_lock),
      .spad_bank_valid(spad_bank_valid),
      .spad_load_busy (spad_load_busy)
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
      default: return 32'hdeadbeef;
    endcase
  endfunction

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
    int start;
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
    cnt_evt = '0;
    irq_src = '0;
    str_lock = 1'b0;
    fsc_lock = 1'b0;
    spad_bank_valid = 2'b00;
    spad_load_busy = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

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
          // Fire sources for one clock and follow irq
          irq_src <= f1[PKD_IRQ_N-1:0];
          @(posedge clk);
          irq_src <= '0;
          @(posedge clk);
          @(posedge clk);
          if (irq !== f2[0])
            fail($sformatf(
                 "line %0d (%s): irq %b two clocks after the event, expected %b",
                 line,
                 label,
                 irq,
                 f2[0]
                 ));
        end
        7: begin
          cnt_evt <= '0;
          cnt_evt[PKD_EVT_W*f1+:PKD_EVT_W] <= f2[PKD_EVT_W-1:0];
          repeat (f3) @(posedge clk);
          cnt_evt <= '0;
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
        13: begin
          start = clock_count;
          for (int index = 0; index < int'(f1); index++) axil_write_ok(f2[15:0], index);
          $display("%0d back-to-back writes took %0d clocks", f1, clock_count - start);
          if (clock_count - start > 2 * int'(f1) + 2)
            fail($sformatf(
                 "back-to-back writes took %0d clocks, expected at most %0d",
                 clock_count - start,
                 2 * int'(f1) + 2
                 ));
          start = clock_count;
          for (int index = 0; index < int'(f1); index++) axil_read_ok(f2[15:0], data);
          $display("%0d back-to-back reads took %0d clocks", f1, clock_count - start);
          if (clock_count - start > 2 * int'(f1) + 2)
            fail($sformatf(
                 "back-to-back reads took %0d clocks, expected at most %0d",
                 clock_count - start,
                 2 * int'(f1) + 2
                 ));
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
          rst_n <= 1'b1;
          repeat (2) @(posedge clk);
          for (int word = 0; word < PKD_FE_CTL_WORDS; word++) fe_ctl_pulses[word] = 0;
          for (int group = 0; group < 3; group++) cmt_pulses[group] = 0;
        end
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
