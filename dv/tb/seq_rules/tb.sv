// Commit rules that bound the sequencer's record queues and window numbers

module tb_seq_rules #(
    parameter int LANES = 1
);

  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"

  localparam int COLS = 4 * LANES;
  localparam int RULES = PKD_ERR_RULES;
  localparam int CASES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Shadow and active values under test
  logic [15:0] frame_len;
  logic [7:0] pilot_len;
  logic [15:0] pilot_spacing;
  logic [5:0] step;
  logic [15:0] frame_len_active;
  logic [2:0] req;
  logic [2:0] err_clr;
  logic [RULES-1:0] rule_front;
  logic [RULES-1:0] rule_frame;
  logic [RULES-1:0] rule_seq;
  logic [2:0] hold;
  logic busy;
  logic [3:0] err_front;
  logic [3:0] err_frame;
  logic [3:0] err_seq;
  logic refused;
  logic busy_clear;
  logic [2:0] apply;
  logic frame_page;
  logic cmt_front;
  logic cmt_frame;
  logic cmt_seq;

  pkd_regs_rules #(
      .COLS (COLS),
      .RULES(RULES)
  ) u_rules (
      .rule_dec_stages   (3'd0),
      .rule_uw_len       (8'd64),
      .rule_hdr_rep      (4'd3),
      .rule_confirm_n    (4'd1),
      .rule_miss_n       (4'd1),
      .rule_frame_len    (frame_len),
      .rule_pilot_len    (pilot_len),
      .rule_pilot_spacing(pilot_spacing),
      .rule_k1           (7'd48),
      .rule_lead_low     (2'd0),
      .rule_step         (step),
      .rule_batch        (5'd0),
      .rule_hyst_enter   (8'd1),
      .rule_hyst_exit    (8'd1),
      .rule_dist_lag     (8'd48),
      .rule_cap_mode     (2'd0),
      .rule_cap_size     (26'd0),
      .rule_front        (rule_front),
      .rule_frame        (rule_frame),
      .rule_seq          (rule_seq)
  );

  pkd_regs_commit #(
      .RULES(RULES)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmt_req             (req),
      .cmt_rule_front      (rule_front),
      .cmt_rule_frame      (rule_frame),
      .cmt_rule_seq        (rule_seq),
      .cmt_frame_len_shadow(frame_len),
      .cmt_frame_len_active(frame_len_active),
      .cmt_step_shadow     (step),
      .cmt_step_active     (step),
      .cmt_err_clr         (err_clr),
      .mf_blk              (1'b1),
      .fsc_frame_safe      (1'b1),
      .seq_idle            (1'b1),
      .fsc_frame_start     (1'b0),
      .fsc_frame_page      (1'b0),
      .dmap_frame_done     (1'b0),
      .dmap_frame_page     (1'b0),
      .fsc_frame_untaken   (1'b0),
      .fsc_untaken_page    (1'b0),
      .cmt_hold            (hold),
      .cmt_busy            (busy),
      .cmt_err_front       (err_front),
      .cmt_err_frame       (err_frame),
      .cmt_err_seq         (err_seq),
      .cmt_refused         (refused),
      .cmt_busy_clear      (busy_clear),
      .cmt_apply           (apply),
      .reg_frame_page      (frame_page),
      .reg_cmt_front       (cmt_front),
      .reg_cmt_frame       (cmt_frame),
      .reg_cmt_seq         (cmt_seq)
  );

  // Lowest code the rules give for the FRAME group, from the specification's table
  function automatic int frame_code(int len, int plen, int spacing, int stp);
    int period;
    period = spacing + plen;
    if (len < PKD_FRAME_MIN) return 3;
    if ((len % stp) != 0 || len > 1900 * stp) return 5;
    if (plen != 0 && spacing < 8) return 6;
    if (plen != 0 && len > 6 * COLS * period) return 8;
    return 0;
  endfunction

  // SEQ code 5 for the active frame length against the step
  function automatic int seq_code(int len, int stp);
    if ((len % stp) != 0 || len > 1900 * stp) return 5;
    return 0;
  endfunction

  int errors = 0;
  int refusals[16];
  int got;
  int want;
  int seed = 1;

  task automatic commit_group(input int group, output int code);
    err_clr <= 3'b111;
    @(posedge clk);
    err_clr <= 3'b000;
    req <= 3'b000;
    req[group] <= 1'b1;
    @(posedge clk);
    req <= 3'b000;
    repeat (PKD_CMT_CHECK_LAT + 4) @(posedge clk);
    code = (group == PKD_GRP_FRAME) ? int'(err_frame) : int'(err_seq);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    req = 3'b000;
    err_clr = 3'b000;
    frame_len = 16'd2048;
    frame_len_active = 16'd2048;
    pilot_len = 8'd16;
    pilot_spacing = 16'd512;
    step = 6'd16;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    $display("seq_rules: LANES=%0d, %0d pilot blocks at most, %0d random and corner commits",
             LANES, 6 * COLS, CASES);
    for (int n = 0; n < CASES; n++) begin
      int stp;
      int plen;
      int spacing;
      int len;
      stp = 2 * (1 + $urandom_range(0, 15));
      plen = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 40);
      spacing = $urandom_range(6, 600);
      case (n % 4)
        // A frame length at the pilot bound, one step either side
        0: len = 6 * COLS * (spacing + plen) / stp * stp + stp * ($urandom_range(0, 2) - 1);
        // A frame length at the numbering bound, one step either side
        1: len = 1900 * stp + stp * ($urandom_range(0, 2) - 1);
        default: len = $urandom_range(200, 65535);
      endcase
      if (len < 0 || len > 65535) len = 65535;
      frame_len = len[15:0];
      pilot_len = plen[7:0];
      pilot_spacing = spacing[15:0];
      step = stp[5:0];
      frame_len_active = len[15:0];
      commit_group(PKD_GRP_FRAME, got);
      want = frame_code(len, plen, spacing, stp);
      refusals[want]++;
      if (got != want) begin
        errors++;
        if (errors < 10)
          $display("seq_rules: FRAME_LEN %0d PILOT_LEN %0d PILOT_SPACING %0d STEP %0d gives code %0d, expected %0d",
                   len, plen, spacing, stp, got, want);
      end
      commit_group(PKD_GRP_SEQ, got);
      want = seq_code(len, stp);
      if (got != want) begin
        errors++;
        if (errors < 10)
          $display("seq_rules: SEQ commit, active FRAME_LEN %0d STEP %0d gives code %0d, expected %0d",
                   len, stp, got, want);
      end
    end
    $display("seq_rules: FRAME codes 0 %0d, 3 %0d, 5 %0d, 6 %0d, 8 %0d", refusals[0], refusals[3],
             refusals[5], refusals[6], refusals[8]);
    if (refusals[5] == 0 || refusals[8] == 0 || refusals[0] == 0) begin
      errors++;
      $display("seq_rules: a code was never reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
