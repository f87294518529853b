// Commit checks, safe points and frame pages

module pkd_regs_commit #(
    parameter integer RULES = 15
) (
    input wire clk,
    input wire rst_n,

    // Requests, broken-rule masks and clears
    input wire [      2:0] cmt_req,
    input wire [RULES-1:0] cmt_rule_front,
    input wire [RULES-1:0] cmt_rule_frame,
    input wire [RULES-1:0] cmt_rule_seq,
    input wire [     15:0] cmt_frame_len_shadow,
    input wire [     15:0] cmt_frame_len_active,
    input wire [      5:0] cmt_step_shadow,
    input wire [      5:0] cmt_step_active,
    input wire [      2:0] cmt_err_clr,

    // Safe points and frames in flight
    input wire mf_blk,
    input wire fsc_frame_safe,
    input wire seq_idle,
    input wire fsc_frame_start,
    input wire fsc_frame_page,
    input wire dmap_frame_done,
    input wire dmap_frame_page,
    input wire fsc_frame_untaken,
    input wire fsc_untaken_page,

    // State seen by software
    output wire [2:0] cmt_hold,
    output wire       cmt_busy,
    output reg  [3:0] cmt_err_front,
    output reg  [3:0] cmt_err_frame,
    output reg  [3:0] cmt_err_seq,
    output wire       cmt_refused,
    output wire       cmt_busy_clear,

    // Apply strobes and unit pulses
    output wire [2:0] cmt_apply,
    output reg        reg_frame_page,
    output reg        reg_cmt_front,
    output reg        reg_cmt_frame,
    output reg        reg_cmt_seq
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer GRP_FRONT = PKD_GRP_FRONT;
  localparam integer GRP_FRAME = PKD_GRP_FRAME;
  localparam integer GRP_SEQ = PKD_GRP_SEQ;
  localparam integer CHK_W = 3;
  localparam [CHK_W-1:0] CHK_START = PKD_CMT_CHECK_LAT[CHK_W-1:0];
  localparam [CHK_W-1:0] CHK_ONE = 1;
  localparam integer STEP_RULE = {28'd0, PKD_ERR_FRAME_LEN_STEP} - 1;
  localparam integer SEQ_STEP_RULE = {28'd0, PKD_ERR_SEQ_FRAME_STEP} - 1;
  localparam [PKD_PAGE_CNT_W-1:0] PAGE_ONE = 1;

  // Lowest broken rule as an error code
  function [3:0] cmt_code;
    input [RULES-1:0] cmt_mask;
    integer rule;
    begin
      cmt_code = 4'd0;
      for (rule = RULES - 1; rule >= 0; rule = rule - 1) begin
        if (cmt_mask[rule]) begin
          cmt_code = rule[3:0] + 4'd1;
        end
      end
    end
  endfunction

  // Remainders of the frame length by the window step
  wire cmt_len_s_step_a;
  wire cmt_len_s_step_s;
  wire cmt_len_a_step_s;

  pkd_regs_rem u_rem_frame_active (
      .clk         (clk),
      .rst_n       (rst_n),
      .rem_dividend(cmt_frame_len_shadow),
      .rem_divisor (cmt_step_active),
      .rem_multiple(cmt_len_s_step_a)
  );

  pkd_regs_rem u_rem_both_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .rem_dividend(cmt_frame_len_shadow),
      .rem_divisor (cmt_step_shadow),
      .rem_multiple(cmt_len_s_step_s)
  );

  pkd_regs_rem u_rem_seq_active (
      .clk         (clk),
      .rst_n       (rst_n),
      .rem_dividend(cmt_frame_len_active),
      .rem_divisor (cmt_step_shadow),
      .rem_multiple(cmt_len_a_step_s)
  );

  // Frame length within the reach of the window numbering, FRAME_LEN at most 1,900 windows
  localparam [10:0] NUMBER_WINDOWS = 11'd1900;
  reg cmt_reach_s_step_a;
  reg cmt_reach_s_step_s;
  reg cmt_reach_a_step_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_reach_s_step_a <= 1'b1;
      cmt_reach_s_step_s <= 1'b1;
      cmt_reach_a_step_s <= 1'b1;
    end else begin
      cmt_reach_s_step_a <= ({1'b0, cmt_frame_len_shadow} <= cmt_step_active * NUMBER_WINDOWS);
      cmt_reach_s_step_s <= ({1'b0, cmt_frame_len_shadow} <= cmt_step_shadow * NUMBER_WINDOWS);
      cmt_reach_a_step_s <= ({1'b0, cmt_frame_len_active} <= cmt_step_shadow * NUMBER_WINDOWS);
    end
  end

  // Check and pending state per group
  reg     [CHK_W-1:0] cmt_chk_cnt     [0:2];
  reg     [RULES-1:0] cmt_chk_rule    [0:2];
  reg     [      2:0] cmt_pending;
  reg                 cmt_frame_other;
  reg                 cmt_seq_other;
  wire    [      2:0] cmt_checking;

  wire    [      2:0] cmt_start;
  wire    [      2:0] cmt_decide;
  wire    [RULES-1:0] cmt_final_rule  [0:2];
  wire    [      2:0] cmt_broken;
  wire    [      2:0] cmt_safe;

  integer             group;

  assign cmt_hold  = cmt_checking | cmt_pending;
  assign cmt_start = cmt_req & ~cmt_hold;

  // Decide in the last clock of the check
  genvar grp;
  generate
    for (grp = 0; grp < 3; grp = grp + 1) begin : g_decide
      assign cmt_checking[grp] = (cmt_chk_cnt[grp] != {CHK_W{1'b0}});
      assign cmt_decide[grp]   = (cmt_chk_cnt[grp] == CHK_ONE);
      assign cmt_broken[grp]   = cmt_decide[grp] && (cmt_final_rule[grp] != {RULES{1'b0}});
    end
  endgenerate

  // Join the remainder results to the captured rules
  wire cmt_fit_s_step_a = cmt_len_s_step_a && cmt_reach_s_step_a;
  wire cmt_fit_s_step_s = cmt_len_s_step_s && cmt_reach_s_step_s;
  wire cmt_fit_a_step_s = cmt_len_a_step_s && cmt_reach_a_step_s;
  wire cmt_frame_step_bad = !cmt_fit_s_step_a || (cmt_frame_other && !cmt_fit_s_step_s);
  wire cmt_seq_step_bad = !cmt_fit_a_step_s || (cmt_seq_other && !cmt_fit_s_step_s);
  assign cmt_final_rule[GRP_FRONT] = cmt_chk_rule[GRP_FRONT];
  assign cmt_final_rule[GRP_FRAME] = cmt_chk_rule[GRP_FRAME]
                                   | ({{(RULES-1){1'b0}}, cmt_frame_step_bad} << STEP_RULE);
  assign cmt_final_rule[GRP_SEQ] = cmt_chk_rule[GRP_SEQ]
                                 | ({{(RULES-1){1'b0}}, cmt_seq_step_bad} << SEQ_STEP_RULE);

  // Run the check, then wait for the safe point
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (group = 0; group < 3; group = group + 1) begin
        cmt_chk_cnt[group]  <= {CHK_W{1'b0}};
        cmt_chk_rule[group] <= {RULES{1'b0}};
      end
      cmt_pending     <= 3'b000;
      cmt_frame_other <= 1'b0;
      cmt_seq_other   <= 1'b0;
    end else begin
      for (group = 0; group < 3; group = group + 1) begin
        if (cmt_start[group]) begin
          cmt_chk_cnt[group] <= CHK_START;
        end else if (cmt_checking[group]) begin
          cmt_chk_cnt[group] <= cmt_chk_cnt[group] - CHK_ONE;
        end
        if (cmt_decide[group] && !cmt_broken[group]) begin
          cmt_pending[group] <= 1'b1;
        end else if (cmt_apply[group]) begin
          cmt_pending[group] <= 1'b0;
        end
      end
      cmt_chk_rule[GRP_FRONT] <= cmt_start[GRP_FRONT] ? cmt_rule_front : cmt_chk_rule[GRP_FRONT];
      cmt_chk_rule[GRP_FRAME] <= cmt_start[GRP_FRAME] ? cmt_rule_frame : cmt_chk_rule[GRP_FRAME];
      cmt_chk_rule[GRP_SEQ]   <= cmt_start[GRP_SEQ] ? cmt_rule_seq : cmt_chk_rule[GRP_SEQ];
      if (cmt_start[GRP_FRAME]) begin
        cmt_frame_other <= cmt_hold[GRP_SEQ] || cmt_req[GRP_SEQ];
      end
      if (cmt_start[GRP_SEQ]) begin
        cmt_seq_other <= cmt_hold[GRP_FRAME] || cmt_req[GRP_FRAME];
      end
    end
  end

  // Frames in flight per page
  wire [PKD_PAGE_CNT_W-1:0] cmt_page_cnt[0:1];
  genvar page;
  generate
    for (page = 0; page < 2; page = page + 1) begin : g_page
      localparam PAGE = page;
      wire cmt_page_start = fsc_frame_start && (fsc_frame_page == PAGE);
      wire cmt_page_done = dmap_frame_done && (dmap_frame_page == PAGE);
      wire cmt_page_untaken = fsc_frame_untaken && (fsc_untaken_page == PAGE);
      wire [PKD_PAGE_CNT_W-1:0] cmt_page_up = cmt_page_start ? PAGE_ONE : {PKD_PAGE_CNT_W{1'b0}};
      wire [PKD_PAGE_CNT_W-1:0] cmt_page_down = (cmt_page_done ? PAGE_ONE : {PKD_PAGE_CNT_W{1'b0}})
          + (cmt_page_untaken ? PAGE_ONE : {PKD_PAGE_CNT_W{1'b0}});
      reg [PKD_PAGE_CNT_W-1:0] cmt_page_cnt_q;

      // Count a frame that the sequencer does not take as done
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmt_page_cnt_q <= {PKD_PAGE_CNT_W{1'b0}};
        end else begin
          cmt_page_cnt_q <= cmt_page_cnt_q + cmt_page_up - cmt_page_down;
        end
      end
      assign cmt_page_cnt[page] = cmt_page_cnt_q;
    end
  endgenerate

  // The page to be overwritten is the one new frames do not take
  wire cmt_other_page_used = (cmt_page_cnt[!reg_frame_page] != {PKD_PAGE_CNT_W{1'b0}});
  assign cmt_busy = cmt_pending[GRP_FRAME] && cmt_other_page_used;

  // Apply at the safe point
  assign cmt_safe[GRP_FRONT] = mf_blk;
  assign cmt_safe[GRP_FRAME] = fsc_frame_safe && !cmt_other_page_used;
  assign cmt_safe[GRP_SEQ] = seq_idle;
  assign cmt_apply = cmt_pending & cmt_safe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_frame_page <= 1'b0;
      reg_cmt_front  <= 1'b0;
      reg_cmt_frame  <= 1'b0;
      reg_cmt_seq    <= 1'b0;
    end else begin
      if (cmt_apply[GRP_FRAME]) begin
        reg_frame_page <= !reg_frame_page;
      end
      reg_cmt_front <= cmt_apply[GRP_FRONT];
      reg_cmt_frame <= cmt_apply[GRP_FRAME];
      reg_cmt_seq   <= cmt_apply[GRP_SEQ];
    end
  end

  // Sticky error codes, a refusal wins over a clear
  wire [3:0] cmt_code_front = cmt_code(cmt_final_rule[GRP_FRONT]);
  wire [3:0] cmt_code_frame = cmt_code(cmt_final_rule[GRP_FRAME]);
  wire [3:0] cmt_code_seq = cmt_code(cmt_final_rule[GRP_SEQ]);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_err_front <= 4'd0;
      cmt_err_frame <= 4'd0;
      cmt_err_seq   <= 4'd0;
    end else begin
      if (cmt_broken[GRP_FRONT]) begin
        cmt_err_front <= cmt_code_front;
      end else if (cmt_err_clr[GRP_FRONT]) begin
        cmt_err_front <= 4'd0;
      end
      if (cmt_broken[GRP_FRAME]) begin
        cmt_err_frame <= cmt_code_frame;
      end else if (cmt_err_clr[GRP_FRAME]) begin
        cmt_err_frame <= 4'd0;
      end
      if (cmt_broken[GRP_SEQ]) begin
        cmt_err_seq <= cmt_code_seq;
      end else if (cmt_err_clr[GRP_SEQ]) begin
        cmt_err_seq <= 4'd0;
      end
    end
  end

  // Interrupt events
  reg cmt_busy_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_busy_q <= 1'b0;
    end else begin
      cmt_busy_q <= cmt_busy;
    end
  end

  assign cmt_refused    = |cmt_broken;
  assign cmt_busy_clear = cmt_busy_q && !cmt_busy;

endmodule
