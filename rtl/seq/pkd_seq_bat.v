// Batch former and layer job scheduler

module pkd_seq_bat (
    clk,
    rst_n,
    seq_clr,
    geo_tail_seg,
    geo_nseg,
    geo_step,
    cfg_batch,
    cfg_fill_above,
    spad_net_layers,
    spad_net_desc,
    seq_seg_done,
    seq_seg_real,
    seq_wr_done,
    seq_in_lost,
    seq_win_avail,
    seq_as_ready,
    seq_as_valid,
    seq_as_bank,
    seq_as_ok,
    seq_as_prim,
    seq_head_use,
    seq_tb_ready,
    seq_tb_push,
    seq_tb_wcnt,
    seq_tb_bank,
    seq_tb_ok,
    seq_ps_valid,
    seq_ps_slot,
    seq_ps_wcnt,
    seq_ps_idx,
    seq_ps_take,
    seq_pass_done,
    seq_pass_done_idx,
    seq_fetched,
    seq_tile_armed,
    seq_job_valid,
    seq_job,
    mxe_job_ready,
    mxe_act_rd_en,
    pp_done_valid,
    pp_done_job,
    pp_obuf_busy,
    seq_byp_valid,
    seq_byp_job,
    pp_byp_ready,
    seq_kill_en,
    seq_kill_from,
    seq_bank_used,
    seq_win_issued,
    seq_evt_fb_window,
    seq_evt_mixed_fb,
    seq_bat_busy
);

  parameter integer COLS = 16;
  parameter integer BANK_WORDS = 256;
  parameter integer IDX_W = 16;

  `include "pkd_job.vh"

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer BQ_N = 4;
  localparam integer TQ_N = 4;
  localparam integer PQ_N = 4;
  localparam integer WV_W = PKD_MXE_COLS_MAX;
  localparam integer HID_WAIT = PKD_MXE_HID_TURN - 2;
  localparam integer DESC_W = 40;
  localparam [4:0] COLS_W = COLS[4:0];
  localparam [2:0] BQ_FULL = BQ_N[2:0];

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire [4:0] geo_tail_seg;
  input wire [SLOT_W:0] geo_nseg;
  input wire [5:0] geo_step;
  input wire [4:0] cfg_batch;
  input wire cfg_fill_above;

  input wire [5:0] spad_net_layers;
  input wire [2*4*DESC_W-1:0] spad_net_desc;

  input wire [IDX_W-1:0] seq_seg_done;
  input wire [IDX_W-1:0] seq_seg_real;
  input wire seq_wr_done;
  input wire seq_in_lost;

  // Window assignment
  output wire seq_win_avail;
  output wire seq_as_ready;
  input wire seq_as_valid;
  input wire seq_as_bank;
  input wire seq_as_ok;
  input wire seq_as_prim;
  input wire [1:0] seq_head_use;

  // Tag queue, one entry per batch
  input wire seq_tb_ready;
  output reg seq_tb_push;
  output reg [4:0] seq_tb_wcnt;
  output reg [WV_W-1:0] seq_tb_bank;
  output reg [WV_W-1:0] seq_tb_ok;

  // Tile passes and window release
  output wire seq_ps_valid;
  output wire [SLOT_W-1:0] seq_ps_slot;
  output wire [4:0] seq_ps_wcnt;
  output wire [1:0] seq_ps_idx;
  input wire seq_ps_take;
  input wire seq_pass_done;
  input wire [1:0] seq_pass_done_idx;
  output reg [IDX_W-1:0] seq_fetched;
  input wire seq_tile_armed;

  // Engine jobs and completion
  output reg seq_job_valid;
  output reg [PKD_JOB_W-1:0] seq_job;
  input wire mxe_job_ready;
  input wire mxe_act_rd_en;
  input wire pp_done_valid;
  input wire [PKD_JOB_W-1:0] pp_done_job;
  input wire [1:0] pp_obuf_busy;
  output reg seq_byp_valid;
  output reg [PKD_JOB_W-1:0] seq_byp_job;
  input wire pp_byp_ready;

  output reg seq_kill_en;
  output reg [IDX_W-1:0] seq_kill_from;
  output wire [1:0] seq_bank_used;
  output reg [31:0] seq_win_issued;
  output reg [2:0] seq_evt_fb_window;
  output reg seq_evt_mixed_fb;
  output wire seq_bat_busy;

  // Windows ready for assignment
  // Window and segment numbers wrap, so they are only compared by the sign of their difference. Before
  // the first ready window the ready number is negative, which keeps every window back.
  reg [IDX_W-1:0] seq_next_win;
  reg [SLOT_W-1:0] seq_next_slot;
  wire [IDX_W-1:0] seq_ready = seq_seg_done - {{(IDX_W - 5) {1'b0}}, geo_tail_seg};
  wire [IDX_W-1:0] seq_ready_ahead = seq_ready - seq_seg_real;
  wire [IDX_W-1:0] seq_avail = seq_ready_ahead[IDX_W-1] ? seq_ready : seq_seg_real;
  wire [4:0] seq_target = ((cfg_batch == 5'd0) || (cfg_batch > COLS_W)) ? COLS_W : cfg_batch;
  reg [IDX_W-1:0] seq_avail_r;

  // The available count only grows within an episode, so a one-clock-old copy is safe to use
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_avail_r <= {IDX_W{1'b0}};
    end else if (seq_clr) begin
      seq_avail_r <= {IDX_W{1'b0}};
    end else begin
      seq_avail_r <= seq_avail;
    end
  end

  // The window in the assignment register is the next to join, so the one offered now follows it
  wire [IDX_W-1:0] seq_offer = seq_next_win + {{(IDX_W - 1) {1'b0}}, seq_as_valid};
  wire [IDX_W-1:0] seq_offer_ahead = seq_offer - seq_avail_r;
  assign seq_win_avail = seq_offer_ahead[IDX_W-1];

  // Open batch, filled one window at a time
  reg [4:0] seq_ob_cnt;
  reg [IDX_W-1:0] seq_ob_w0;
  reg [SLOT_W-1:0] seq_ob_slot;
  reg [WV_W-1:0] seq_ob_bank;
  reg [WV_W-1:0] seq_ob_ok;
  reg [WV_W-1:0] seq_ob_prim;
  reg seq_ob_last_prim;
  wire seq_ob_room = (seq_ob_cnt < seq_target);

  // Batch queue, read by passes, slot assignment and window release
  reg [IDX_W-1:0] seq_bq_w0[0:BQ_N-1];
  reg [SLOT_W-1:0] seq_bq_slot[0:BQ_N-1];
  reg [4:0] seq_bq_wcnt[0:BQ_N-1];
  reg [WV_W-1:0] seq_bq_bank[0:BQ_N-1];
  reg [WV_W-1:0] seq_bq_ok[0:BQ_N-1];
  reg [BQ_N-1:0] seq_bq_net;
  reg [BQ_N-1:0] seq_bq_mixed;
  reg [BQ_N-1:0] seq_bq_null;
  reg [BQ_N-1:0] seq_bq_par;
  reg [1:0] seq_bq_left[0:BQ_N-1];
  reg [2:0] seq_bq_wr;
  reg [2:0] seq_bq_prd;
  reg [2:0] seq_bq_srd;
  reg [2:0] seq_bq_rrd;
  wire [2:0] seq_bq_slag = seq_bq_wr - seq_bq_srd;
  wire [2:0] seq_bq_rlag = seq_bq_wr - seq_bq_rrd;
  wire [2:0] seq_bq_plag = seq_bq_wr - seq_bq_prd;
  wire [2:0] seq_bq_occ = (seq_bq_rlag > seq_bq_slag) ? seq_bq_rlag : seq_bq_slag;
  reg seq_form_par;

  // Close the open batch when full or at the end of the episode
  wire seq_ob_full = (seq_ob_cnt == seq_target) && (seq_ob_cnt != 5'd0);
  wire seq_ob_end = seq_wr_done && (seq_ob_cnt != 5'd0) && (seq_next_win == seq_seg_real) &&
      !seq_as_valid;
  wire seq_form = (seq_ob_full || seq_ob_end) && (seq_bq_occ < BQ_FULL) && seq_tb_ready;

  // The assigned window joins the open batch, or starts the next one in the clock the batch closes
  wire seq_join = seq_as_valid && (seq_form || seq_ob_room);
  assign seq_as_ready = !seq_as_valid || seq_join;

  // Banks of the closing batch, with the fill-mark rule
  wire [WV_W-1:0] ob_on1 = seq_ob_ok & seq_ob_bank;
  wire [WV_W-1:0] ob_on0 = seq_ob_ok & ~seq_ob_bank;
  wire ob_mixed_raw = (|ob_on1) && (|ob_on0);
  wire ob_force = ob_mixed_raw && cfg_fill_above;
  wire ob_fb_bank = ~seq_ob_last_prim;
  wire [WV_W-1:0] ob_bank = ob_force ? ((seq_ob_ok & {WV_W{ob_fb_bank}}) | (~seq_ob_ok & seq_ob_bank)) :
      seq_ob_bank;
  wire ob_mixed = ob_mixed_raw && !ob_force;
  wire ob_null = (seq_ob_ok == {WV_W{1'b0}});
  wire ob_net = ob_force ? ob_fb_bank : (ob_mixed ? seq_ob_last_prim : (|ob_on1));
  wire [WV_W-1:0] ob_fb_win = seq_ob_ok & (ob_bank ^ seq_ob_prim);

  // Count the ones of a window vector
  function [4:0] ones;
    input [WV_W-1:0] vec;
    integer bit_idx;
    begin
      ones = 5'd0;
      for (bit_idx = 0; bit_idx < WV_W; bit_idx = bit_idx + 1) begin
        ones = ones + {4'd0, vec[bit_idx]};
      end
    end
  endfunction

  // Assign windows to the open batch and close it
  wire [SLOT_W-1:0] seq_slot_inc = ({1'b0, seq_next_slot} == geo_nseg - 1'b1) ? {SLOT_W{1'b0}} :
      seq_next_slot + 1'b1;
  wire [3:0] seq_join_idx = seq_form ? 4'd0 : seq_ob_cnt[3:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_win <= {IDX_W{1'b0}};
      seq_next_slot <= {SLOT_W{1'b0}};
      seq_ob_cnt <= 5'd0;
      seq_ob_w0 <= {IDX_W{1'b0}};
      seq_ob_slot <= {SLOT_W{1'b0}};
      seq_ob_bank <= {WV_W{1'b0}};
      seq_ob_ok <= {WV_W{1'b0}};
      seq_ob_prim <= {WV_W{1'b0}};
      seq_ob_last_prim <= 1'b0;
      seq_bq_wr <= 3'd0;
      seq_tb_push <= 1'b0;
      seq_bq_net <= {BQ_N{1'b0}};
      seq_bq_mixed <= {BQ_N{1'b0}};
      seq_bq_null <= {BQ_N{1'b0}};
      seq_bq_par <= {BQ_N{1'b0}};
      seq_form_par <= 1'b0;
      seq_evt_mixed_fb <= 1'b0;
    end else if (seq_clr) begin
      seq_next_win <= {IDX_W{1'b0}};
      seq_next_slot <= {SLOT_W{1'b0}};
      seq_ob_cnt <= 5'd0;
      seq_ob_w0 <= {IDX_W{1'b0}};
      seq_ob_slot <= {SLOT_W{1'b0}};
      seq_ob_ok <= {WV_W{1'b0}};
      seq_bq_wr <= 3'd0;
      seq_tb_push <= 1'b0;
      seq_evt_mixed_fb <= 1'b0;
    end else begin
      seq_tb_push <= seq_form;
      seq_evt_mixed_fb <= seq_form && ob_force;
      if (seq_form) begin
        seq_bq_net[seq_bq_wr[1:0]] <= ob_net;
        seq_bq_mixed[seq_bq_wr[1:0]] <= ob_mixed;
        seq_bq_null[seq_bq_wr[1:0]] <= ob_null;
        seq_bq_par[seq_bq_wr[1:0]] <= seq_form_par;
        seq_form_par <= ~seq_form_par;
        seq_bq_wr <= seq_bq_wr + 3'd1;
        seq_ob_w0 <= seq_next_win;
        seq_ob_slot <= seq_next_slot;
        seq_ob_ok <= {{(WV_W - 1) {1'b0}}, seq_join && seq_as_ok};
      end
      if (seq_join) begin
        seq_ob_bank[seq_join_idx] <= seq_as_bank;
        seq_ob_prim[seq_join_idx] <= seq_as_prim;
        seq_ob_last_prim <= seq_as_prim;
        seq_next_win <= seq_next_win + 1'b1;
        seq_next_slot <= seq_slot_inc;
      end
      if (seq_join && !seq_form) begin
        seq_ob_ok[seq_ob_cnt[3:0]] <= seq_as_ok;
      end
      if (seq_form) begin
        seq_ob_cnt <= {4'd0, seq_join};
      end else if (seq_join) begin
        seq_ob_cnt <= seq_ob_cnt + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_form) begin
      seq_bq_w0[seq_bq_wr[1:0]]   <= seq_ob_w0;
      seq_bq_slot[seq_bq_wr[1:0]] <= seq_ob_slot;
      seq_bq_wcnt[seq_bq_wr[1:0]] <= seq_ob_cnt;
      seq_bq_bank[seq_bq_wr[1:0]] <= ob_bank;
      seq_bq_ok[seq_bq_wr[1:0]]   <= seq_ob_ok;
    end
    seq_tb_wcnt <= seq_ob_cnt;
    seq_tb_bank <= ob_bank;
    seq_tb_ok   <= seq_ob_ok;
  end

  // Report windows on the non-primary bank a few per clock
  reg  [5:0] seq_fbw_pend;
  wire [5:0] seq_fbw_add = seq_form ? {1'b0, ones(ob_fb_win)} : 6'd0;
  wire [5:0] seq_fbw_out = (seq_fbw_pend > 6'd7) ? 6'd7 : seq_fbw_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fbw_pend <= 6'd0;
      seq_evt_fb_window <= 3'd0;
    end else begin
      seq_fbw_pend <= seq_fbw_pend - seq_fbw_out + seq_fbw_add;
      seq_evt_fb_window <= seq_fbw_out[2:0];
    end
  end

  // Pending second passes of mixed batches, one per slot
  reg [1:0] seq_pend;
  reg seq_pend_old;
  reg [SLOT_W-1:0] seq_pend_slot[0:1];
  reg [4:0] seq_pend_wcnt[0:1];
  reg [1:0] seq_pend_idx[0:1];

  // Next pass, the first pass of the next batch when its slot allows it, else a pending second pass
  wire [1:0] seq_ph = seq_bq_prd[1:0];
  wire seq_ph_valid = (seq_bq_plag != 3'd0);
  wire seq_ph_null = seq_ph_valid && seq_bq_null[seq_ph];
  wire seq_ph_par = seq_bq_par[seq_ph];
  wire seq_ph_ok = seq_ph_valid && !seq_bq_null[seq_ph] &&
      (seq_ph_par ? !seq_pend[1] : (seq_pend == 2'b00));
  wire seq_pb_sel = (seq_pend == 2'b11) ? seq_pend_old : seq_pend[1];
  wire seq_use_first = seq_ph_ok;
  assign seq_ps_valid = seq_ph_ok || (seq_pend != 2'b00);
  assign seq_ps_slot  = seq_use_first ? seq_bq_slot[seq_ph] : seq_pend_slot[seq_pb_sel];
  assign seq_ps_wcnt  = seq_use_first ? seq_bq_wcnt[seq_ph] : seq_pend_wcnt[seq_pb_sel];
  assign seq_ps_idx   = seq_use_first ? seq_ph : seq_pend_idx[seq_pb_sel];
  wire seq_ps_par = seq_use_first ? seq_ph_par : seq_pb_sel;

  // Passes taken by the tile fetch, in the order the engine must read them
  reg [PQ_N-1:0] seq_pq_par;
  reg [PQ_N-1:0] seq_pq_second;
  reg [2:0] seq_pq_wr;
  reg [2:0] seq_pq_rd;
  wire [1:0] seq_pq_head = seq_pq_rd[1:0];
  wire seq_pq_any = (seq_pq_wr != seq_pq_rd);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bq_prd <= 3'd0;
      seq_pend <= 2'b00;
      seq_pend_old <= 1'b0;
      seq_pq_wr <= 3'd0;
      seq_pq_par <= {PQ_N{1'b0}};
      seq_pq_second <= {PQ_N{1'b0}};
    end else if (seq_clr) begin
      seq_bq_prd <= 3'd0;
      seq_pend   <= 2'b00;
      seq_pq_wr  <= 3'd0;
    end else begin
      if (seq_ps_take) begin
        seq_pq_par[seq_pq_wr[1:0]] <= seq_ps_par;
        seq_pq_second[seq_pq_wr[1:0]] <= !seq_use_first;
        seq_pq_wr <= seq_pq_wr + 3'd1;
      end
      if (seq_ps_take && seq_use_first) begin
        seq_bq_prd <= seq_bq_prd + 3'd1;
        if (seq_bq_mixed[seq_ph]) begin
          seq_pend[seq_ph_par] <= 1'b1;
          seq_pend_old <= seq_pend[~seq_ph_par] ? ~seq_ph_par : seq_ph_par;
        end
      end else if (seq_ps_take) begin
        seq_pend[seq_pb_sel] <= 1'b0;
        seq_pend_old <= ~seq_pb_sel;
      end else if (seq_ph_null) begin
        seq_bq_prd <= seq_bq_prd + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_ps_take && seq_use_first) begin
      seq_pend_slot[seq_ph_par] <= seq_bq_slot[seq_ph];
      seq_pend_wcnt[seq_ph_par] <= seq_bq_wcnt[seq_ph];
      seq_pend_idx[seq_ph_par]  <= seq_ph;
    end
  end

  // Release windows in batch order once every pass of their batch has been fetched
  wire [1:0] seq_rh = seq_bq_rrd[1:0];
  wire seq_release = (seq_bq_rlag != 3'd0) && (seq_bq_left[seq_rh] == 2'd0) &&
      !(seq_pass_done && (seq_pass_done_idx == seq_rh));
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bq_rrd  <= 3'd0;
      seq_fetched <= {IDX_W{1'b0}};
      for (entry = 0; entry < BQ_N; entry = entry + 1) begin
        seq_bq_left[entry] <= 2'd0;
      end
    end else if (seq_clr) begin
      seq_bq_rrd  <= 3'd0;
      seq_fetched <= {IDX_W{1'b0}};
    end else begin
      if (seq_form) begin
        seq_bq_left[seq_bq_wr[1:0]] <= ob_null ? 2'd0 : (ob_mixed ? 2'd2 : 2'd1);
      end
      if (seq_pass_done) begin
        seq_bq_left[seq_pass_done_idx] <= seq_bq_left[seq_pass_done_idx] - 2'd1;
      end
      if (seq_release) begin
        seq_bq_rrd  <= seq_bq_rrd + 3'd1;
        seq_fetched <= seq_fetched + {{(IDX_W - 5) {1'b0}}, seq_bq_wcnt[seq_rh]};
      end
    end
  end

  // Batch slots
  reg [1:0] seq_act;
  reg [1:0] seq_snet;
  reg [1:0] seq_smixed;
  reg [1:0] seq_snull;
  reg [1:0] seq_sbyp;
  reg [WV_W-1:0] seq_sbank[0:1];
  reg [WV_W-1:0] seq_sok[0:1];
  reg [IDX_W-1:0] seq_sw0[0:1];
  reg [4:0] seq_swcnt[0:1];
  reg [2:0] seq_sla[0:1];
  reg [3:0] seq_stotal[0:1];
  reg [3:0] seq_snext[0:1];
  reg seq_assign_to;
  wire seq_assign = (seq_bq_slag != 3'd0) && !seq_act[seq_assign_to];
  wire [1:0] seq_head = seq_bq_srd[1:0];
  wire seq_head_net = seq_bq_net[seq_head];
  wire [2:0] seq_head_la_raw = spad_net_layers[3*seq_head_net+:3];
  wire seq_head_alt = ~seq_head_net;
  wire [2:0] seq_head_lb_raw = spad_net_layers[3*seq_head_alt+:3];
  wire [2:0] seq_head_la = (seq_head_la_raw == 3'd0) ? 3'd1 : seq_head_la_raw;
  wire [2:0] seq_head_lb = (seq_head_lb_raw == 3'd0) ? 3'd1 : seq_head_lb_raw;
  wire [3:0] seq_head_total = seq_bq_null[seq_head] ? 4'd0 :
      ({1'b0, seq_head_la} + (seq_bq_mixed[seq_head] ? {1'b0, seq_head_lb} : 4'd0));
  wire [1:0] seq_close = {
    pp_done_valid && pp_done_job[PKD_JOB_CLOSE_LSB] && pp_done_job[PKD_JOB_SLOT_LSB],
    pp_done_valid && pp_done_job[PKD_JOB_CLOSE_LSB] && !pp_done_job[PKD_JOB_SLOT_LSB]
  };

  // Hidden turn-around per slot
  reg [1:0] seq_hid_pend;
  reg [3:0] seq_hid_cnt[0:1];
  wire [1:0] seq_hid_ok = {
    seq_hid_pend[1] && (seq_hid_cnt[1] == 4'd0), seq_hid_pend[0] && (seq_hid_cnt[0] == 4'd0)
  };

  // Tile readiness for first-layer jobs, in pass order
  reg [2:0] seq_armed_cnt;
  reg [2:0] seq_l0_cnt;
  wire seq_armed = (seq_armed_cnt != seq_l0_cnt) || seq_tile_armed;

  reg [IDX_W-1:0] seq_kill_issued;

  // Network, layer and role of each slot's next job
  reg [1:0] cand;
  reg [1:0] job_second;
  reg [1:0] job_bank;
  reg [1:0] job_first;
  reg [1:0] job_last;
  reg [1:0] job_close;
  reg [3:0] job_layer[0:1];
  reg [3:0] job_net_n[0:1];
  reg [2:0] slot_lb;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      slot_lb = seq_stotal[slot][2:0] - seq_sla[slot];
      if (seq_stotal[slot] == 4'd8) begin
        slot_lb = 3'd4;
      end
      job_second[slot] = (seq_snext[slot] >= {1'b0, seq_sla[slot]});
      job_bank[slot] = job_second[slot] ? ~seq_snet[slot] : seq_snet[slot];
      job_layer[slot] = job_second[slot] ? seq_snext[slot] - {1'b0, seq_sla[slot]} : seq_snext[slot];
      job_net_n[slot] = job_second[slot] ? {1'b0, slot_lb} : {1'b0, seq_sla[slot]};
      job_first[slot] = (job_layer[slot] == 4'd0);
      job_last[slot] = (job_layer[slot] == job_net_n[slot] - 4'd1);
      job_close[slot] = (seq_snext[slot] == seq_stotal[slot] - 4'd1);
      cand[slot] = seq_act[slot] && !seq_snull[slot] && (seq_snext[slot] < seq_stotal[slot]);
      if (job_first[slot]) begin
        cand[slot] = cand[slot] && seq_pq_any && (seq_pq_par[seq_pq_head] == slot[0]) &&
            (seq_pq_second[seq_pq_head] == job_second[slot]) && seq_armed;
      end else begin
        cand[slot] = cand[slot] && seq_hid_ok[slot];
      end
      if (job_last[slot]) begin
        cand[slot] = cand[slot] && !pp_obuf_busy[slot];
      end
    end
  end

  reg seq_last_slot;
  wire seq_free_out = !seq_job_valid || mxe_job_ready;
  wire seq_pref = ~seq_last_slot;
  wire seq_pick = seq_free_out && (|cand);
  wire seq_pick_slot = cand[seq_pref] ? seq_pref : ~seq_pref;
  // A network has at most four layers
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] seq_pick_layer = job_layer[seq_pick_slot];
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] seq_pick_l = seq_pick_layer[1:0];
  wire seq_pick_bank = job_bank[seq_pick_slot];
  wire seq_pick_first = job_first[seq_pick_slot];
  wire seq_pick_start = (seq_snext[seq_pick_slot] == 4'd0);
  // Activation and shift fields are read by post-processing
  // verilator lint_off UNUSEDSIGNAL
  wire [DESC_W-1:0] seq_pick_desc = spad_net_desc[4*DESC_W*seq_pick_bank+DESC_W*seq_pick_l+:DESC_W];
  // verilator lint_on UNUSEDSIGNAL
  wire [WV_W-1:0] seq_pick_mask = seq_sok[seq_pick_slot] &
      (seq_pick_bank ? seq_sbank[seq_pick_slot] : ~seq_sbank[seq_pick_slot]);

  // Build the job descriptor
  reg [PKD_JOB_W-1:0] job_next;

  always @(*) begin
    job_next = {PKD_JOB_W{1'b0}};
    job_next[PKD_JOB_SLOT_LSB] = seq_pick_slot;
    job_next[PKD_JOB_LAYER_LSB+:PKD_JOB_LAYER_W] = seq_pick_l;
    job_next[PKD_JOB_BANK_LSB] = seq_pick_bank;
    job_next[PKD_JOB_K_LSB+:PKD_JOB_K_W] = seq_pick_desc[6:0];
    job_next[PKD_JOB_N_LSB+:PKD_JOB_N_W] = seq_pick_desc[13:8];
    job_next[PKD_JOB_WBASE_LSB+:PKD_JOB_WBASE_W] = seq_pick_desc[39:32];
    job_next[PKD_JOB_SRC_HID_LSB] = !seq_pick_first;
    job_next[PKD_JOB_SRC_BUF_LSB] = ~seq_pick_l[0];
    job_next[PKD_JOB_DST_BUF_LSB] = seq_pick_l[0];
    job_next[PKD_JOB_LAST_LSB] = job_last[seq_pick_slot];
    job_next[PKD_JOB_CLOSE_LSB] = job_close[seq_pick_slot];
    job_next[PKD_JOB_WCNT_LSB+:PKD_JOB_WCNT_W] = seq_swcnt[seq_pick_slot];
    job_next[PKD_JOB_WMASK_LSB+:PKD_JOB_WMASK_W] = job_last[seq_pick_slot] ? seq_pick_mask :
        {PKD_JOB_WMASK_W{1'b1}};
  end

  // Jobs taken by the engine, counted down by its step requests
  reg [TQ_N-1:0] seq_tq_slot;
  reg [TQ_N-1:0] seq_tq_last;
  reg [6:0] seq_tq_k[0:TQ_N-1];
  reg [2:0] seq_tq_wr;
  reg [2:0] seq_tq_rd;
  reg [6:0] seq_step;
  wire seq_take = seq_job_valid && mxe_job_ready;
  wire [1:0] seq_tq_head = seq_tq_rd[1:0];
  wire seq_tq_any = (seq_tq_wr != seq_tq_rd);
  wire seq_step_last = mxe_act_rd_en && seq_tq_any && (seq_step == seq_tq_k[seq_tq_head] - 7'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tq_wr <= 3'd0;
      seq_tq_rd <= 3'd0;
      seq_step <= 7'd0;
      seq_tq_slot <= {TQ_N{1'b0}};
      seq_tq_last <= {TQ_N{1'b0}};
    end else if (seq_clr) begin
      seq_tq_wr <= 3'd0;
      seq_tq_rd <= 3'd0;
      seq_step  <= 7'd0;
    end else begin
      if (seq_take) begin
        seq_tq_slot[seq_tq_wr[1:0]] <= seq_job[PKD_JOB_SLOT_LSB];
        seq_tq_last[seq_tq_wr[1:0]] <= seq_job[PKD_JOB_LAST_LSB];
        seq_tq_wr <= seq_tq_wr + 3'd1;
      end
      if (seq_step_last) begin
        seq_step  <= 7'd0;
        seq_tq_rd <= seq_tq_rd + 3'd1;
      end else if (mxe_act_rd_en) begin
        seq_step <= seq_step + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_take) begin
      seq_tq_k[seq_tq_wr[1:0]] <= seq_job[PKD_JOB_K_LSB+:PKD_JOB_K_W];
    end
  end

  // Close a batch without jobs once its output slot is free
  wire [1:0] byp_cand = {
    seq_act[1] && seq_snull[1] && !seq_sbyp[1] && !pp_obuf_busy[1],
    seq_act[0] && seq_snull[0] && !seq_sbyp[0] && !pp_obuf_busy[0]
  };
  wire byp_slot = byp_cand[0] ? 1'b0 : 1'b1;
  wire byp_go = !seq_byp_valid && (|byp_cand);
  reg [PKD_JOB_W-1:0] byp_next;

  always @(*) begin
    byp_next = {PKD_JOB_W{1'b0}};
    byp_next[PKD_JOB_SLOT_LSB] = byp_slot;
    byp_next[PKD_JOB_N_LSB+:PKD_JOB_N_W] = geo_step;
    byp_next[PKD_JOB_LAST_LSB] = 1'b1;
    byp_next[PKD_JOB_CLOSE_LSB] = 1'b1;
    byp_next[PKD_JOB_WCNT_LSB+:PKD_JOB_WCNT_W] = seq_swcnt[byp_slot];
  end

  // Slot state, job issue and completion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bq_srd <= 3'd0;
      seq_act <= 2'b00;
      seq_assign_to <= 1'b0;
      seq_snet <= 2'b00;
      seq_smixed <= 2'b00;
      seq_snull <= 2'b00;
      seq_sbyp <= 2'b00;
      seq_snext[0] <= 4'd0;
      seq_snext[1] <= 4'd0;
      seq_stotal[0] <= 4'd0;
      seq_stotal[1] <= 4'd0;
      seq_sla[0] <= 3'd1;
      seq_sla[1] <= 3'd1;
      seq_hid_pend <= 2'b00;
      seq_hid_cnt[0] <= 4'd0;
      seq_hid_cnt[1] <= 4'd0;
      seq_armed_cnt <= 3'd0;
      seq_l0_cnt <= 3'd0;
      seq_pq_rd <= 3'd0;
      seq_last_slot <= 1'b1;
      seq_job_valid <= 1'b0;
      seq_byp_valid <= 1'b0;
      seq_kill_en <= 1'b0;
      seq_kill_from <= {IDX_W{1'b0}};
      seq_win_issued <= 32'd0;
    end else if (seq_clr) begin
      // The slot order continues across episodes, because the output buffer reads slots in turn
      seq_bq_srd <= 3'd0;
      seq_act <= 2'b00;
      seq_sbyp <= 2'b00;
      seq_snext[0] <= 4'd0;
      seq_snext[1] <= 4'd0;
      seq_hid_pend <= 2'b00;
      seq_armed_cnt <= 3'd0;
      seq_l0_cnt <= 3'd0;
      seq_pq_rd <= 3'd0;
      seq_last_slot <= 1'b1;
      seq_job_valid <= 1'b0;
      seq_byp_valid <= 1'b0;
      seq_kill_en <= 1'b0;
    end else begin
      // Assign the queue head to its slot
      if (seq_assign) begin
        seq_act[seq_assign_to] <= 1'b1;
        seq_snet[seq_assign_to] <= seq_head_net;
        seq_smixed[seq_assign_to] <= seq_bq_mixed[seq_head];
        seq_snull[seq_assign_to] <= seq_bq_null[seq_head];
        seq_sbyp[seq_assign_to] <= 1'b0;
        seq_sla[seq_assign_to] <= seq_head_la;
        seq_stotal[seq_assign_to] <= seq_head_total;
        seq_snext[seq_assign_to] <= 4'd0;
        seq_bq_srd <= seq_bq_srd + 3'd1;
        seq_assign_to <= ~seq_assign_to;
      end

      // Count armed tiles
      if (seq_tile_armed) begin
        seq_armed_cnt <= seq_armed_cnt + 3'd1;
      end

      // Present the picked job
      if (seq_take) begin
        seq_job_valid <= 1'b0;
      end
      if (seq_pick) begin
        seq_job_valid <= 1'b1;
        seq_snext[seq_pick_slot] <= seq_snext[seq_pick_slot] + 4'd1;
        seq_last_slot <= seq_pick_slot;
        seq_hid_pend[seq_pick_slot] <= 1'b0;
        if (seq_pick_first) begin
          seq_l0_cnt <= seq_l0_cnt + 3'd1;
          seq_pq_rd  <= seq_pq_rd + 3'd1;
        end
        if (seq_pick_start) begin
          seq_win_issued <= seq_win_issued + {27'd0, seq_swcnt[seq_pick_slot]};
        end
      end

      // Offer the bypass close
      if (seq_byp_valid && pp_byp_ready) begin
        seq_byp_valid <= 1'b0;
      end
      if (byp_go) begin
        seq_byp_valid <= 1'b1;
        seq_sbyp[byp_slot] <= 1'b1;
      end

      // Start the hidden turn-around at the last step of a hidden-writing job
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (seq_hid_cnt[slot] != 4'd0) begin
          seq_hid_cnt[slot] <= seq_hid_cnt[slot] - 4'd1;
        end
      end
      if (seq_step_last && !seq_tq_last[seq_tq_head]) begin
        seq_hid_pend[seq_tq_slot[seq_tq_head]] <= 1'b1;
        seq_hid_cnt[seq_tq_slot[seq_tq_head]]  <= HID_WAIT[3:0];
      end

      // Free a slot when its closing job is written
      if (seq_close[0]) begin
        seq_act[0] <= 1'b0;
      end
      if (seq_close[1]) begin
        seq_act[1] <= 1'b0;
      end

      // Discard windows not yet issued on loss of lock
      if (seq_in_lost && !seq_kill_en) begin
        seq_kill_en <= 1'b1;
        seq_kill_from <= seq_pick && seq_pick_start ?
            seq_sw0[seq_pick_slot] + {{(IDX_W - 5) {1'b0}}, seq_swcnt[seq_pick_slot]} :
            seq_kill_issued;
      end
    end
  end

  // First window not yet in an issued first-layer job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_kill_issued <= {IDX_W{1'b0}};
    end else if (seq_clr) begin
      seq_kill_issued <= {IDX_W{1'b0}};
    end else if (seq_pick && seq_pick_start) begin
      seq_kill_issued <= seq_sw0[seq_pick_slot] + {{(IDX_W - 5) {1'b0}}, seq_swcnt[seq_pick_slot]};
    end
  end

  always @(posedge clk) begin
    if (seq_assign) begin
      seq_sw0[seq_assign_to]   <= seq_bq_w0[seq_head];
      seq_swcnt[seq_assign_to] <= seq_bq_wcnt[seq_head];
      seq_sbank[seq_assign_to] <= seq_bq_bank[seq_head];
      seq_sok[seq_assign_to]   <= seq_bq_ok[seq_head];
    end
    if (seq_pick) begin
      seq_job <= job_next;
    end
    if (byp_go) begin
      seq_byp_job <= byp_next;
    end
  end

  // Banks that windows in flight still use
  reg [1:0] bank_use;
  // The queue index wraps at four entries
  // verilator lint_off UNUSEDSIGNAL
  reg [2:0] bq_idx;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    bank_use = {|(seq_ob_ok & seq_ob_bank), |(seq_ob_ok & ~seq_ob_bank)} | seq_head_use;
    if (seq_as_valid && seq_as_ok) begin
      bank_use[seq_as_bank] = 1'b1;
    end
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (seq_act[slot] && !seq_snull[slot]) begin
        bank_use[seq_snet[slot]] = 1'b1;
        if (seq_smixed[slot]) begin
          bank_use[~seq_snet[slot]] = 1'b1;
        end
      end
    end
    for (entry = 0; entry < BQ_N; entry = entry + 1) begin
      bq_idx = seq_bq_srd + entry[2:0];
      if ((entry[2:0] < seq_bq_slag) && !seq_bq_null[bq_idx[1:0]]) begin
        bank_use[seq_bq_net[bq_idx[1:0]]] = 1'b1;
        if (seq_bq_mixed[bq_idx[1:0]]) begin
          bank_use[~seq_bq_net[bq_idx[1:0]]] = 1'b1;
        end
      end
    end
  end

  assign seq_bank_used = bank_use;
  assign seq_bat_busy = (|seq_act) || (seq_bq_occ != 3'd0) || seq_job_valid || seq_tq_any ||
      (seq_ob_cnt != 5'd0) || seq_as_valid || seq_byp_valid || (seq_pend != 2'b00) ||
      (|seq_fbw_pend);

endmodule
