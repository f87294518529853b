// Output buffer checker

module pkd_pp_obuf_chk #(
    parameter integer LANES = 4,
    parameter integer CNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic pp_ob_wr_en,
    input logic pp_ob_wr_slot,
    input logic pp_ob_close,
    input logic pp_ob_close_slot,
    input logic [1:0] pp_obuf_busy,
    input logic pp_ob_rd_slot,
    input logic pp_ob_issue,
    input logic pp_ob_slot_done,
    input logic [1:0] pp_ob_fill,
    input logic [CNT_W-1:0] seq_tag_cnt,
    input logic [CNT_W-1:0] pp_tag_pop,
    input logic pp_eq_valid,
    input logic dmap_eq_ready,
    input logic [CNT_W-1:0] pp_eq_cnt,
    input logic [8*LANES-1:0] pp_eq_i,
    input logic [8*LANES-1:0] pp_eq_q,
    input logic [LANES-1:0] pp_eq_erase,
    input logic [2*LANES-1:0] pp_eq_type,
    input logic [4*LANES-1:0] pp_eq_desc,
    input logic [LANES-1:0] pp_eq_bank,
    input logic [LANES-1:0] pp_eq_fstart,
    input logic [LANES-1:0] pp_eq_flast,
    input logic [LANES-1:0] pp_eq_wlast
);

  // Equalized stream handshake
  eq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pp_eq_valid && !dmap_eq_ready |=> pp_eq_valid && $stable(
      pp_eq_cnt
  ) && $stable(
      pp_eq_i
  ) && $stable(
      pp_eq_q
  ) && $stable(
      pp_eq_erase
  ) && $stable(
      pp_eq_type
  ) && $stable(
      pp_eq_desc
  ) && $stable(
      pp_eq_bank
  ) && $stable(
      pp_eq_fstart
  ) && $stable(
      pp_eq_flast
  ) && $stable(
      pp_eq_wlast
  ))
  else $error("equalized beat dropped or changed before it was taken");

  eq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    pp_eq_valid |-> pp_eq_cnt >= 1 && pp_eq_cnt <= LANES)
  else $error("equalized beat with no symbol");

  // A window end is the last item of its beat
  eq_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    pp_eq_valid |-> (pp_eq_wlast & ~(1 << (pp_eq_cnt - 1))) == '0)
  else $error("window end marked inside a beat");

  // Tags are popped only from what the FIFO offers
  tag_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pp_tag_pop <= seq_tag_cnt)
  else $error("tag pop beyond the FIFO head");

  // Batches are read in slot turn
  rd_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    pp_ob_issue && pp_ob_slot_done |=> pp_ob_rd_slot != $past(pp_ob_rd_slot))
  else $error("read slot did not change after a batch");

  write_free :
  assert property (@(posedge clk) disable iff (!rst_n) pp_ob_wr_en |-> !pp_obuf_busy[pp_ob_wr_slot])
  else $error("row written into a slot that holds an unread batch");

  close_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    pp_ob_close |-> !pp_obuf_busy[pp_ob_close_slot])
  else $error("batch closed into a slot that holds an unread batch");

  read_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pp_ob_issue |-> pp_obuf_busy[pp_ob_rd_slot])
  else $error("read with no closed batch");

  fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pp_ob_fill <= 3)
  else $error("output queue overflow");

endmodule

bind pkd_pp_obuf pkd_pp_obuf_chk #(
    .LANES(LANES),
    .CNT_W(CNT_W)
) u_pkd_pp_obuf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pp_ob_wr_en     (pp_ob_wr_en),
    .pp_ob_wr_slot   (pp_ob_wr_slot),
    .pp_ob_close     (pp_ob_close),
    .pp_ob_close_slot(pp_ob_close_slot),
    .pp_obuf_busy    (pp_obuf_busy),
    .pp_ob_rd_slot   (pp_ob_rd_slot),
    .pp_ob_issue     (pp_ob_issue),
    .pp_ob_slot_done (pp_ob_slot_done),
    .pp_ob_fill      (pp_ob_fill),
    .seq_tag_cnt     (seq_tag_cnt),
    .pp_tag_pop      (pp_tag_pop),
    .pp_eq_valid     (pp_eq_valid),
    .dmap_eq_ready   (dmap_eq_ready),
    .pp_eq_cnt       (pp_eq_cnt),
    .pp_eq_i         (pp_eq_i),
    .pp_eq_q         (pp_eq_q),
    .pp_eq_erase     (pp_eq_erase),
    .pp_eq_type      (pp_eq_type),
    .pp_eq_desc      (pp_eq_desc),
    .pp_eq_bank      (pp_eq_bank),
    .pp_eq_fstart    (pp_eq_fstart),
    .pp_eq_flast     (pp_eq_flast),
    .pp_eq_wlast     (pp_eq_wlast)
);
