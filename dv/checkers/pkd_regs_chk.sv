// Register block checkers

module pkd_regs_chk #(
    parameter integer IRQ_N = 11,
    parameter integer FRONT_W = 32,
    parameter integer FRAME_W = 32,
    parameter integer SEQ_W = 32,
    parameter integer FRAME_ACT_W = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [           31:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic [            2:0] wr_outstanding,
    input logic [            2:0] rd_outstanding,
    input logic                   rd_issue,
    input logic                   irq,
    input logic [      IRQ_N-1:0] irq_status,
    input logic [      IRQ_N-1:0] irq_enable,
    input logic [            2:0] cmt_hold,
    input logic [            2:0] cmt_apply,
    input logic                   reg_cmt_front,
    input logic                   reg_cmt_frame,
    input logic                   reg_cmt_seq,
    input logic [    FRONT_W-1:0] shadow_front,
    input logic [    FRAME_W-1:0] shadow_frame,
    input logic [      SEQ_W-1:0] shadow_seq,
    input logic [    FRONT_W-1:0] active_front,
    input logic [FRAME_ACT_W-1:0] active_frame,
    input logic [      SEQ_W-1:0] active_seq
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Responses hold until taken
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Response slots bound the issued transfers
  a_wr_room :
  assert property (wr_outstanding <= 3'd4);
  a_rd_room :
  assert property (rd_outstanding <= 3'd5);

  // A read issued with no read response outstanding is answered four clocks later, whatever the writes
  a_read_latency :
  assert property (rd_issue && rd_outstanding == 3'd0 |=> !s_axil_rvalid ##1 !s_axil_rvalid
      ##1 !s_axil_rvalid ##1 s_axil_rvalid);

  // Interrupt output is the registered OR of enabled status bits
  a_irq :
  assert property (##1 irq == $past(|(irq_status & irq_enable)));

  // A commit applies only when held, and the pulse follows it
  a_apply_held :
  assert property ((cmt_apply & ~cmt_hold) == 3'b000);
  a_pulse_front :
  assert property (##1 reg_cmt_front == $past(cmt_apply[0]));
  a_pulse_frame :
  assert property (##1 reg_cmt_frame == $past(cmt_apply[1]));
  a_pulse_seq :
  assert property (##1 reg_cmt_seq == $past(cmt_apply[2]));

  // Shadows are frozen while their group is checked or pending
  a_frozen_front :
  assert property (cmt_hold[0] |=> $stable(shadow_front));
  a_frozen_frame :
  assert property (cmt_hold[1] |=> $stable(shadow_frame));
  a_frozen_seq :
  assert property (cmt_hold[2] |=> $stable(shadow_seq));

  // Active copies change only at a commit
  a_active_front :
  assert property (!cmt_apply[0] |=> $stable(active_front));
  a_active_frame :
  assert property (!cmt_apply[1] |=> $stable(active_frame));
  a_active_seq :
  assert property (!cmt_apply[2] |=> $stable(active_seq));

endmodule

module pkd_regs_commit_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] cmt_pending,
    input logic [2:0] cmt_checking,
    input logic [2:0] cmt_req,
    input logic [2:0] cmt_hold,
    input logic [4:0] page_cnt0,
    input logic [4:0] page_cnt1,
    input logic       fsc_frame_start,
    input logic       fsc_frame_page,
    input logic       dmap_frame_done,
    input logic       dmap_frame_page,
    input logic       fsc_frame_untaken,
    input logic       fsc_untaken_page,
    input logic       reg_frame_page,
    input logic [2:0] cmt_apply
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A group is checked or pending, never both
  a_exclusive :
  assert property ((cmt_pending & cmt_checking) == 3'b000);

  // A request while held is absorbed, a request while free starts a check
  a_start_front :
  assert property (cmt_req[0] && !cmt_hold[0] |=> cmt_checking[0]);
  a_start_frame :
  assert property (cmt_req[1] && !cmt_hold[1] |=> cmt_checking[1]);
  a_start_seq :
  assert property (cmt_req[2] && !cmt_hold[2] |=> cmt_checking[2]);

  // Frame counts per page never wrap
  logic [1:0] page_up[2];
  logic [1:0] page_down[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      page_up[p] = {1'b0, fsc_frame_start && (fsc_frame_page == p[0])};
      page_down[p] = {1'b0, dmap_frame_done && (dmap_frame_page == p[0])}
          + {1'b0, fsc_frame_untaken && (fsc_untaken_page == p[0])};
    end
  end

  a_page0_low :
  assert property ({5'd0, page_down[0]} <= {2'd0, page_cnt0} + {5'd0, page_up[0]});
  a_page1_low :
  assert property ({5'd0, page_down[1]} <= {2'd0, page_cnt1} + {5'd0, page_up[1]});
  a_page0_high :
  assert property (page_cnt0 <= 5'd16);
  a_page1_high :
  assert property (page_cnt1 <= 5'd16);

  // A FRAME commit never overwrites a page with frames in flight
  a_page_free :
  assert property (cmt_apply[1] |-> (reg_frame_page ? page_cnt0 : page_cnt1) == 5'd0);

endmodule

module pkd_regs_cnt_chk #(
    parameter integer CNT_N = 20,
    parameter integer CNT_W = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             cnt_clr_en,
    input logic [      6:0] cnt_clr_word,
    input logic [CNT_W-1:0] cnt_value   [0:CNT_N-1]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Counters only grow, stick at full scale and fall only when cleared
  // The previous value is kept in a local register, because $past inside this generate loop sampled
  // the wrong instance in Verilator.
  genvar index;
  generate
    for (index = 0; index < CNT_N; index++) begin : g_cnt
      wire clear = cnt_clr_en && (cnt_clr_word == index);
      wire [CNT_W-1:0] value = cnt_value[index];
      logic [CNT_W-1:0] value_q;
      logic clear_q;
      logic live_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
          clear_q <= 1'b0;
          live_q  <= 1'b0;
        end else begin
          value_q <= value;
          clear_q <= clear;
          live_q  <= 1'b1;
        end
      end
      a_grow :
      assert property (live_q && !clear_q |-> value >= value_q);
      a_stick :
      assert property (live_q && !clear_q && &value_q |-> &value);
      a_clear :
      assert property (live_q && clear_q |-> 32'(value) <= 32'd7);
    end
  endgenerate

endmodule

module pkd_regs_evt_chk #(
    parameter integer EVT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [EVT_W-1:0] fsc_evt_frame_drop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The frame unit drops at most one frame per clock, which the FRAME_DROP sum relies on
  a_frame_drop_one :
  assert property (fsc_evt_frame_drop <= EVT_W'(1));

endmodule

module pkd_regs_fifo_chk #(
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             fifo_push,
    input logic             fifo_pop,
    input logic [CNT_W-1:0] fifo_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Never push into a full FIFO
  a_no_overflow :
  assert property (fifo_push |-> 32'(fifo_count) < DEPTH || fifo_pop);
  a_count :
  assert property (32'(fifo_count) <= DEPTH);

endmodule

bind pkd_regs pkd_regs_chk #(
    .IRQ_N(PKD_IRQ_N),
    .FRONT_W(32 * (PKD_FE_CFG_WORDS + PKD_DEC_CFG_WORDS + PKD_MF_CFG_WORDS + PKD_STR_CFG_WORDS)),
    .FRAME_W(32 * (PKD_FSC_CFG_WORDS + PKD_DMAP_CFG_WORDS)),
    .SEQ_W(32 * (PKD_SEQ_CFG_WORDS + PKD_SPAD_CFG_WORDS)),
    .FRAME_ACT_W(32 * (PKD_FSC_CFG_WORDS + 2 * PKD_DMAP_CFG_WORDS))
) u_pkd_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .wr_outstanding(u_axi.reg_wr_outstanding),
    .rd_outstanding(u_axi.reg_rd_outstanding),
    .rd_issue      (u_axi.reg_rd_issue),
    .irq           (irq),
    .irq_status    (u_global.u_irq.irq_status),
    .irq_enable    (u_global.u_irq.irq_enable),
    .cmt_hold      (cmt_hold),
    .cmt_apply     (cmt_apply),
    .reg_cmt_front (reg_cmt_front),
    .reg_cmt_frame (reg_cmt_frame),
    .reg_cmt_seq   (reg_cmt_seq),
    .shadow_front  ({u_units.reg_fe_shadow, reg_dec_shadow, u_units.reg_mf_shadow,
                     u_units.reg_str_shadow}),
    .shadow_frame  ({reg_fsc_shadow, u_units.reg_dmap_shadow}),
    .shadow_seq    ({reg_seq_shadow, reg_spad_shadow}),
    .active_front  ({reg_fe_cfg, reg_dec_cfg, reg_mf_cfg, reg_str_cfg}),
    .active_frame  ({reg_fsc_cfg, reg_dmap_cfg_p0, reg_dmap_cfg_p1}),
    .active_seq    ({reg_seq_cfg, reg_spad_cfg})
);

bind pkd_regs_commit pkd_regs_commit_chk u_pkd_regs_commit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmt_pending    (cmt_pending),
    .cmt_checking   (cmt_checking),
    .cmt_req        (cmt_req),
    .cmt_hold       (cmt_hold),
    .page_cnt0      (cmt_page_cnt[0]),
    .page_cnt1      (cmt_page_cnt[1]),
    .fsc_frame_start(fsc_frame_start),
    .fsc_frame_page (fsc_frame_page),
    .dmap_frame_done(dmap_frame_done),
    .dmap_frame_page(dmap_frame_page),
    .fsc_frame_untaken(fsc_frame_untaken),
    .fsc_untaken_page(fsc_untaken_page),
    .reg_frame_page (reg_frame_page),
    .cmt_apply      (cmt_apply)
);

bind pkd_regs_cnt pkd_regs_cnt_chk #(
    .CNT_N(CNT_N),
    .CNT_W(CNT_W)
) u_pkd_regs_cnt_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cnt_clr_en  (cnt_clr_en),
    .cnt_clr_word(cnt_clr_word),
    .cnt_value   (cnt_value)
);

bind pkd_regs_evt pkd_regs_evt_chk #(
    .EVT_W(PKD_EVT_W)
) u_pkd_regs_evt_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .fsc_evt_frame_drop(fsc_evt_frame_drop)
);

bind pkd_regs_fifo pkd_regs_fifo_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_pkd_regs_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_push (fifo_push),
    .fifo_pop  (fifo_pop && fifo_valid),
    .fifo_count(fifo_count)
);
