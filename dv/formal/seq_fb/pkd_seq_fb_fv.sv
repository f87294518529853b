// Sequencer bank choice formal harness

module pkd_seq_fb_fv (
    clk,
    rst_n,
    seq_clr,
    reg_cmt_seq,
    cfg_fb_en,
    cfg_ctl_primary,
    cfg_ctl_wr,
    cfg_hyst_enter,
    cfg_hyst_exit,
    cfg_dist_lag,
    cfg_dist_lo0,
    cfg_dist_hi0,
    cfg_dist_lo1,
    cfg_dist_hi1,
    spad_bank_valid,
    spad_load_req_bank,
    seq_rec_valid,
    seq_rec_held,
    seq_rec_void,
    seq_rec_pwr_in,
    dmap_dist_valid,
    dmap_dist_bank,
    dmap_dist_sum,
    dmap_dist_cnt,
    seq_win_avail,
    seq_as_ready
);

  // Every input is free, reset may be asserted in any clock, and the metric queue is kept short

  localparam integer REC_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;
  input wire reg_cmt_seq;
  input wire cfg_fb_en;
  input wire cfg_ctl_primary;
  input wire cfg_ctl_wr;
  input wire [7:0] cfg_hyst_enter;
  input wire [7:0] cfg_hyst_exit;
  input wire [7:0] cfg_dist_lag;
  input wire [15:0] cfg_dist_lo0;
  input wire [15:0] cfg_dist_hi0;
  input wire [15:0] cfg_dist_lo1;
  input wire [15:0] cfg_dist_hi1;
  input wire [1:0] spad_bank_valid;
  input wire [1:0] spad_load_req_bank;
  input wire seq_rec_valid;
  input wire seq_rec_held;
  input wire seq_rec_void;
  input wire seq_rec_pwr_in;
  input wire dmap_dist_valid;
  input wire dmap_dist_bank;
  input wire [23:0] dmap_dist_sum;
  input wire [5:0] dmap_dist_cnt;
  input wire seq_win_avail;
  input wire seq_as_ready;

  wire seq_as_valid;
  wire seq_as_bank;
  wire seq_as_ok;
  wire seq_as_prim;
  wire seq_as_take;
  wire [1:0] seq_head_use;
  wire seq_fb_state;
  wire seq_primary_now;
  wire seq_fb_ovf;
  wire seq_evt_fb_entry;
  wire seq_evt_fb_redirect;
  wire seq_evt_no_bank;
  wire seq_evt_swap_refused;

  pkd_seq_fb #(
      .REC_DEPTH(REC_DEPTH)
  ) u_fb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_clr             (seq_clr),
      .reg_cmt_seq         (reg_cmt_seq),
      .cfg_fb_en           (cfg_fb_en),
      .cfg_ctl_primary     (cfg_ctl_primary),
      .cfg_ctl_wr          (cfg_ctl_wr),
      .cfg_hyst_enter      (cfg_hyst_enter),
      .cfg_hyst_exit       (cfg_hyst_exit),
      .cfg_dist_lag        (cfg_dist_lag),
      .cfg_dist_lo0        (cfg_dist_lo0),
      .cfg_dist_hi0        (cfg_dist_hi0),
      .cfg_dist_lo1        (cfg_dist_lo1),
      .cfg_dist_hi1        (cfg_dist_hi1),
      .spad_bank_valid     (spad_bank_valid),
      .spad_load_req_bank  (spad_load_req_bank),
      .seq_rec_valid       (seq_rec_valid),
      .seq_rec_held        (seq_rec_held),
      .seq_rec_void        (seq_rec_void),
      .seq_rec_pwr_in      (seq_rec_pwr_in),
      .dmap_dist_valid     (dmap_dist_valid),
      .dmap_dist_bank      (dmap_dist_bank),
      .dmap_dist_sum       (dmap_dist_sum),
      .dmap_dist_cnt       (dmap_dist_cnt),
      .seq_win_avail       (seq_win_avail),
      .seq_as_ready        (seq_as_ready),
      .seq_as_valid        (seq_as_valid),
      .seq_as_bank         (seq_as_bank),
      .seq_as_ok           (seq_as_ok),
      .seq_as_prim         (seq_as_prim),
      .seq_as_take         (seq_as_take),
      .seq_head_use        (seq_head_use),
      .seq_fb_state        (seq_fb_state),
      .seq_primary_now     (seq_primary_now),
      .seq_fb_ovf          (seq_fb_ovf),
      .seq_evt_fb_entry    (seq_evt_fb_entry),
      .seq_evt_fb_redirect (seq_evt_fb_redirect),
      .seq_evt_no_bank     (seq_evt_no_bank),
      .seq_evt_swap_refused(seq_evt_swap_refused)
  );

  // Start in reset
  reg fv_init = 1'b1;
  always @(posedge clk) fv_init <= 1'b0;

  // Usable banks of the previous clock
  wire [1:0] usable = spad_bank_valid & ~spad_load_req_bank;
  reg [1:0] usable_q;
  reg rst_q;

  always @(posedge clk) begin
    usable_q <= usable;
    rst_q <= rst_n;
  end

  always @(*) begin
    if (fv_init) assume (!rst_n);
    assume (!(seq_rec_valid && (u_fb.seq_metric_cnt == REC_DEPTH)));
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && rst_q && !fv_init) begin
      // A window takes only a bank that was valid and not under load request when it was assigned
      if (seq_as_take && seq_as_ok) fv_as_usable : assert (usable_q[seq_as_bank]);

      // A waiting head window holds only usable banks
      fv_head_usable : assert ((seq_head_use & ~usable) == 2'b00);

      // The primary bank changes only to a bank that was usable
      if (seq_primary_now != $past(seq_primary_now)) begin
        fv_swap_usable : assert (usable_q[seq_primary_now]);
      end
    end
  end

endmodule
