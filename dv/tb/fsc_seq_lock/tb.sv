// Frame sync and sequencer test top

module tb_fsc_seq_lock;

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"

  localparam integer RULES = PKD_ERR_RULES;
  localparam integer QUIET = 50;
  localparam integer APPLY_WAIT = 40;

  tb_seq_harness #(
      .LANES(LANES),
      .FSC  (1)
  ) u_harness ();

  // Report the descriptor entries still held at the end of each scenario
  always @(posedge u_harness.clk) begin
    if (u_harness.busy_req && (u_harness.fsc_fd != 0)) begin
      $fdisplay(u_harness.fsc_fd, "busy %0d %0d", u_harness.cyc - u_harness.scen_start,
                u_harness.g_fsc.u_fsc.u_desc.fsc_desc_busy);
    end
  end

  // Count the frames in flight per page as the register block does
  logic [2:0] cmt_req;
  wire [2:0] cmt_apply;
  wire cmt_frame_page;
  wire dmap_frame_page = u_harness.in_desc_tab[PKD_DESC_W*u_harness.dmap_frame_desc+PKD_DESC_PAGE_LSB];

  pkd_regs_commit #(
      .RULES(RULES)
  ) u_commit (
      .clk                 (u_harness.clk),
      .rst_n               (u_harness.rst_n),
      .cmt_req             (cmt_req),
      .cmt_rule_front      ({RULES{1'b0}}),
      .cmt_rule_frame      ({RULES{1'b0}}),
      .cmt_rule_seq        ({RULES{1'b0}}),
      .cmt_frame_len_shadow(16'd512),
      .cmt_frame_len_active(16'd512),
      .cmt_step_shadow     (6'd16),
      .cmt_step_active     (6'd16),
      .cmt_err_clr         (3'b000),
      .mf_blk              (1'b1),
      .fsc_frame_safe      (u_harness.g_fsc.u_fsc.fsc_frame_safe),
      .seq_idle            (u_harness.seq_idle),
      .fsc_frame_start     (u_harness.g_fsc.unit_frame_start),
      .fsc_frame_page      (u_harness.g_fsc.unit_frame_page),
      .dmap_frame_done     (u_harness.dmap_frame_done),
      .dmap_frame_page     (dmap_frame_page),
      .fsc_frame_untaken   (u_harness.g_fsc.unit_frame_untaken),
      .fsc_untaken_page    (u_harness.g_fsc.unit_untaken_page),
      .cmt_hold            (),
      .cmt_busy            (),
      .cmt_err_front       (),
      .cmt_err_frame       (),
      .cmt_err_seq         (),
      .cmt_refused         (),
      .cmt_busy_clear      (),
      .cmt_apply           (cmt_apply),
      .reg_frame_page      (cmt_frame_page),
      .reg_cmt_front       (),
      .reg_cmt_frame       (),
      .reg_cmt_seq         ()
  );

  // Request two FRAME commits once the input has ended and the sequencer has gone idle
  // The first flips the page, so the second waits for every frame of the page it overwrites.
  int quiet;
  int commits;
  int waited;

  always @(posedge u_harness.clk or negedge u_harness.rst_n) begin
    if (!u_harness.rst_n) begin
      cmt_req <= 3'b000;
      quiet <= 0;
      commits <= 0;
      waited <= 0;
    end else begin
      cmt_req <= 3'b000;
      quiet <= (u_harness.stim_done != 0 && u_harness.seq_idle) ? quiet + 1 : 0;
      if (commits < 2 && quiet >= QUIET && waited == 0) begin
        cmt_req[PKD_GRP_FRAME] <= 1'b1;
        waited <= 1;
      end else if (waited != 0) begin
        waited <= waited + 1;
        if (cmt_apply[PKD_GRP_FRAME]) begin
          commits <= commits + 1;
          waited <= 0;
          if (u_harness.fsc_fd != 0) begin
            $fdisplay(u_harness.fsc_fd, "commit %0d %0d", u_harness.cyc - u_harness.scen_start,
                      commits + 1);
          end
        end else if (waited == APPLY_WAIT) begin
          // Give up on this commit, so the check sees it missing
          commits <= 2;
          waited <= 0;
        end
      end
    end
  end

  always @(posedge u_harness.clk) begin
    if (u_harness.busy_req && (u_harness.fsc_fd != 0)) begin
      $fdisplay(u_harness.fsc_fd, "pages %0d %0d %0d", u_harness.cyc - u_harness.scen_start,
                u_commit.g_page[0].cmt_page_cnt_q, u_commit.g_page[1].cmt_page_cnt_q);
    end
  end

endmodule
