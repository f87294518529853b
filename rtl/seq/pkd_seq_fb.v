// Window bank choice and fallback hysteresis

module pkd_seq_fb (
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
    seq_as_ready,
    seq_as_valid,
    seq_as_bank,
    seq_as_ok,
    seq_as_prim,
    seq_as_take,
    seq_head_use,
    seq_fb_state,
    seq_primary_now,
    seq_fb_ovf,
    seq_evt_fb_entry,
    seq_evt_fb_redirect,
    seq_evt_no_bank,
    seq_evt_swap_refused
);

  parameter integer REC_DEPTH = 1024;
  parameter integer IDX_W = 16;

  localparam integer REC_AW = $clog2(REC_DEPTH);
  localparam integer HIST_N = 256;
  localparam [1:0] DIST_NONE = 2'd0;
  localparam [1:0] DIST_IN = 2'd1;
  localparam [1:0] DIST_OUT = 2'd2;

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
  output reg seq_as_valid;
  output reg seq_as_bank;
  output reg seq_as_ok;
  output reg seq_as_prim;
  output reg seq_as_take;
  output wire [1:0] seq_head_use;

  output reg seq_fb_state;
  output reg seq_primary_now;
  output wire seq_fb_ovf;
  output reg seq_evt_fb_entry;
  output reg seq_evt_fb_redirect;
  output reg seq_evt_no_bank;
  output reg seq_evt_swap_refused;

  wire [1:0] bank_usable = spad_bank_valid & ~spad_load_req_bank;

  // Window metrics in window order, void bit, held bit and power range bit
  // Runs of equal metrics share one queue entry. The power bit of a held window is never read, so it
  // is cleared, and every window of a dropped segment gives the same entry.
  localparam integer RUN_W = 10;

  wire seq_metric_head_valid;
  wire [2:0] seq_metric_rdata;
  wire seq_take;
  // The entry count is read by the proof harness and the busy flag is not needed here
  // verilator lint_off UNUSEDSIGNAL
  wire [REC_AW:0] seq_metric_cnt;
  wire seq_metric_busy;
  // verilator lint_on UNUSEDSIGNAL
  wire rec_held = seq_rec_held || seq_rec_void;

  pkd_seq_rlq #(
      .WIDTH(3),
      .DEPTH(REC_DEPTH),
      .RUN_W(RUN_W)
  ) u_metric (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_clr       (seq_clr),
      .rlq_push      (seq_rec_valid),
      .rlq_push_data ({seq_rec_void, rec_held, seq_rec_pwr_in && !rec_held}),
      .rlq_head_valid(seq_metric_head_valid),
      .rlq_head_data (seq_metric_rdata),
      .rlq_take      (seq_take),
      .rlq_entries   (seq_metric_cnt),
      .rlq_ovf       (seq_fb_ovf),
      .rlq_busy      (seq_metric_busy)
  );

  // Classify each distance report against the range of its bank
  reg rep_valid_r1;
  reg rep_bank_r1;
  reg [23:0] rep_sum_r1;
  reg rep_none_r1;
  reg [21:0] rep_lo_r1;
  reg [21:0] rep_hi_r1;
  reg rep_valid_r2;
  reg [1:0] rep_class_r2;
  wire [15:0] rep_lo = dmap_dist_bank ? cfg_dist_lo1 : cfg_dist_lo0;
  wire [15:0] rep_hi = dmap_dist_bank ? cfg_dist_hi1 : cfg_dist_hi0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_valid_r1 <= 1'b0;
      rep_valid_r2 <= 1'b0;
    end else begin
      rep_valid_r1 <= dmap_dist_valid;
      rep_valid_r2 <= rep_valid_r1;
    end
  end

  always @(posedge clk) begin
    rep_bank_r1 <= dmap_dist_bank;
    rep_sum_r1  <= dmap_dist_sum;
    rep_none_r1 <= (dmap_dist_cnt == 6'd0);
    rep_lo_r1   <= {6'd0, rep_lo} * {16'd0, dmap_dist_cnt};
    rep_hi_r1   <= {6'd0, rep_hi} * {16'd0, dmap_dist_cnt};
    if (rep_none_r1) begin
      rep_class_r2 <= DIST_NONE;
    end else if (({2'b00, rep_lo_r1} <= rep_sum_r1) && (rep_sum_r1 <= {2'b00, rep_hi_r1})) begin
      rep_class_r2 <= DIST_IN;
    end else begin
      rep_class_r2 <= DIST_OUT;
    end
  end

  // The bank tag is not needed once the report is classified
  // verilator lint_off UNUSEDSIGNAL
  wire rep_bank_unused = rep_bank_r1;
  // verilator lint_on UNUSEDSIGNAL

  // Distance history, indexed by the report count since reset
  reg [1:0] seq_hist[0:HIST_N-1];
  reg [IDX_W-1:0] seq_rep_cnt;
  reg [IDX_W-1:0] seq_asg_cnt;
  reg [7:0] seq_win_early;
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < HIST_N; entry = entry + 1) begin
        seq_hist[entry] <= DIST_NONE;
      end
      seq_rep_cnt <= {IDX_W{1'b0}};
    end else if (rep_valid_r2) begin
      seq_hist[seq_rep_cnt[7:0]] <= rep_class_r2;
      seq_rep_cnt <= seq_rep_cnt + 1'b1;
    end
  end

  // Report used by the head window and the one after it, and whether each has arrived
  // The counts since reset wrap and are compared by the sign of their difference. The window number
  // since the flush is only compared with DIST_LAG, so it stops at 255 instead of wrapping.
  wire [IDX_W-1:0] seq_lag_idx0 = seq_asg_cnt - {{(IDX_W - 8) {1'b0}}, cfg_dist_lag};
  wire [IDX_W-1:0] seq_lag_idx1 = seq_lag_idx0 + 1'b1;
  wire [IDX_W-1:0] seq_lag_ahead0 = seq_rep_cnt - seq_lag_idx0;
  wire [IDX_W-1:0] seq_lag_ahead1 = seq_rep_cnt - seq_lag_idx1;
  wire [8:0] seq_win_early1 = {1'b0, seq_win_early} + 9'd1;
  wire seq_no_lag0 = (seq_win_early < cfg_dist_lag);
  wire seq_no_lag1 = (seq_win_early1 < {1'b0, cfg_dist_lag});
  wire seq_no_lag_clr = (cfg_dist_lag != 8'd0);
  wire seq_here0 = seq_lag_ahead0 != {IDX_W{1'b0}} && !seq_lag_ahead0[IDX_W-1];
  wire seq_here1 = seq_lag_ahead1 != {IDX_W{1'b0}} && !seq_lag_ahead1[IDX_W-1];
  wire [1:0] seq_hist0 = seq_hist[seq_lag_idx0[7:0]];
  wire [1:0] seq_hist1 = seq_hist[seq_lag_idx1[7:0]];

  // Register the decision inputs of the next head window, which keeps the history read and the
  // window count arithmetic out of the assignment clock. A report written in this clock counts
  // from the next one, so the registered class never misses a late entry.
  reg seq_lag_here;
  reg [1:0] seq_lag_class;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lag_here  <= 1'b0;
      seq_lag_class <= DIST_NONE;
    end else if (seq_clr) begin
      seq_lag_here  <= seq_no_lag_clr || seq_here0;
      seq_lag_class <= seq_no_lag_clr ? DIST_NONE : seq_hist0;
    end else if (seq_take) begin
      seq_lag_here  <= seq_no_lag1 || seq_here1;
      seq_lag_class <= seq_no_lag1 ? DIST_NONE : seq_hist1;
    end else begin
      seq_lag_here  <= seq_no_lag0 || seq_here0;
      seq_lag_class <= seq_no_lag0 ? DIST_NONE : seq_hist0;
    end
  end

  // Class of the head window
  // A void window is held, so its decision never reads the distance and it does not wait for it
  wire seq_void = seq_metric_rdata[2];
  wire seq_held = seq_metric_rdata[1];
  wire seq_out = !seq_held && (!seq_metric_rdata[0] || (seq_lag_class == DIST_OUT));
  wire seq_in = !seq_held && !seq_out;
  assign seq_take = seq_metric_head_valid && seq_win_avail && seq_as_ready &&
      (seq_lag_here || seq_void);

  // Hysteresis step of the head window
  reg [7:0] seq_run;
  reg step_state;
  reg [7:0] step_run;
  reg step_entry;
  wire [7:0] run_next = seq_run + 8'd1;
  wire [7:0] enter_n = (cfg_hyst_enter == 8'd0) ? 8'd1 : cfg_hyst_enter;
  wire [7:0] exit_n = (cfg_hyst_exit == 8'd0) ? 8'd1 : cfg_hyst_exit;

  always @(*) begin
    step_state = seq_fb_state;
    step_run   = seq_run;
    step_entry = 1'b0;
    if (!cfg_fb_en) begin
      step_state = 1'b0;
      step_run   = 8'd0;
    end else if (!seq_fb_state) begin
      if (seq_out && (run_next >= enter_n)) begin
        step_state = 1'b1;
        step_run   = 8'd0;
        step_entry = 1'b1;
      end else if (seq_out) begin
        step_run = run_next;
      end else if (seq_in) begin
        step_run = 8'd0;
      end
    end else begin
      if (seq_in && (run_next >= exit_n)) begin
        step_state = 1'b0;
        step_run   = 8'd0;
      end else if (seq_in) begin
        step_run = run_next;
      end else if (seq_out) begin
        step_run = 8'd0;
      end
    end
  end

  // Bank of the head window
  wire want_bank = step_state ? ~seq_primary_now : seq_primary_now;
  wire want_ok = bank_usable[want_bank];
  wire other_ok = bank_usable[~want_bank];
  wire pick_bank = (!want_ok && other_ok) ? ~want_bank : want_bank;

  // A void window takes no bank and runs no job
  wire seq_take_now = seq_take && !seq_void && (want_ok || other_ok);
  wire seq_take_bank = pick_bank;

  // A head window may take any usable bank in this clock, so the batch former counts both as used
  assign seq_head_use = {2{seq_metric_head_valid && !seq_void}} & bank_usable;

  // Assign windows and keep the state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_as_valid <= 1'b0;
      seq_as_take <= 1'b0;
      seq_as_bank <= 1'b0;
      seq_as_ok <= 1'b0;
      seq_as_prim <= 1'b0;
      seq_fb_state <= 1'b0;
      seq_run <= 8'd0;
      seq_asg_cnt <= {IDX_W{1'b0}};
      seq_win_early <= 8'd0;
      seq_evt_fb_entry <= 1'b0;
      seq_evt_fb_redirect <= 1'b0;
      seq_evt_no_bank <= 1'b0;
    end else begin
      // The assigned window waits here until the batch former takes it
      seq_as_valid <= !seq_clr && (seq_take || (seq_as_valid && !seq_as_ready));
      seq_as_take <= seq_take && !seq_clr;
      seq_evt_fb_entry <= 1'b0;
      seq_evt_fb_redirect <= 1'b0;
      seq_evt_no_bank <= 1'b0;
      if (reg_cmt_seq) begin
        seq_fb_state <= 1'b0;
        seq_run <= 8'd0;
      end else if (seq_take && !seq_clr) begin
        seq_fb_state <= step_state;
        seq_run <= step_run;
        seq_evt_fb_entry <= step_entry;
        seq_evt_fb_redirect <= !seq_void && !want_ok && other_ok;
        seq_evt_no_bank <= !seq_void && !want_ok && !other_ok;
      end
      if (seq_take && !seq_clr) begin
        seq_as_bank <= seq_take_bank;
        seq_as_ok   <= seq_take_now;
        seq_as_prim <= seq_primary_now;
        seq_asg_cnt <= seq_asg_cnt + 1'b1;
        if (seq_win_early != 8'hFF) begin
          seq_win_early <= seq_win_early + 8'd1;
        end
      end
      if (seq_clr) begin
        seq_win_early <= 8'd0;
      end
    end
  end

  // Swap the primary bank only to a usable bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_primary_now <= 1'b0;
      seq_evt_swap_refused <= 1'b0;
    end else begin
      seq_evt_swap_refused <= 1'b0;
      if (cfg_ctl_wr && (cfg_ctl_primary != seq_primary_now)) begin
        if (bank_usable[cfg_ctl_primary]) begin
          seq_primary_now <= cfg_ctl_primary;
        end else begin
          seq_evt_swap_refused <= 1'b1;
        end
      end
    end
  end

endmodule
