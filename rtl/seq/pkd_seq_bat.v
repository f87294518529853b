// Batch former and layer job scheduler

module pkd_seq_bat (
    clk,
    rst_n,
    seq_clr,
    geo_tail_seg,
    geo_nseg,
    geo_k1,
    geo_step,
    cfg_batch,
    reg_primary,
    spad_bank_valid,
    spad_load_req_bank,
    spad_net_layers,
    spad_net_desc,
    seq_seg_done,
    seq_seg_real,
    seq_wr_done,
    seq_in_lost,
    seq_tb_ready,
    seq_tb_push,
    seq_tb_wcnt,
    seq_tb_bank,
    seq_tb_ok,
    seq_fq_valid,
    seq_fq_slot,
    seq_fq_wcnt,
    seq_fq_next_valid,
    seq_fq_next_slot,
    seq_fq_next_wcnt,
    seq_fq_pop,
    seq_tile_armed,
    seq_job_valid,
    seq_job,
    mxe_job_ready,
    mxe_act_rd_en,
    pp_done_valid,
    pp_done_job,
    pp_obuf_busy,
    seq_kill_en,
    seq_kill_from,
    seq_bank_used,
    seq_win_issued,
    seq_bat_busy
);

  parameter integer COLS = 16;
  parameter integer BANK_WORDS = 256;

  `include "pkd_job.vh"

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer IDX_W = 16;
  localparam integer BQ_N = 4;
  localparam integer TQ_N = 4;
  localparam integer HID_WAIT = PKD_MXE_HID_TURN - 2;
  localparam integer DESC_W = 40;
  localparam [4:0] COLS_W = COLS[4:0];
  localparam [2:0] BQ_FULL = BQ_N[2:0];

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire [4:0] geo_tail_seg;
  input wire [SLOT_W:0] geo_nseg;
  input wire [6:0] geo_k1;
  input wire [5:0] geo_step;
  input wire [4:0] cfg_batch;

  input wire reg_primary;
  input wire [1:0] spad_bank_valid;
  input wire [1:0] spad_load_req_bank;
  input wire [5:0] spad_net_layers;
  input wire [2*4*DESC_W-1:0] spad_net_desc;

  input wire [IDX_W-1:0] seq_seg_done;
  input wire [IDX_W-1:0] seq_seg_real;
  input wire seq_wr_done;
  input wire seq_in_lost;

  input wire seq_tb_ready;
  output reg seq_tb_push;
  output reg [4:0] seq_tb_wcnt;
  output reg seq_tb_bank;
  output reg seq_tb_ok;

  output wire seq_fq_valid;
  output wire [SLOT_W-1:0] seq_fq_slot;
  output wire [4:0] seq_fq_wcnt;
  output wire seq_fq_next_valid;
  output wire [SLOT_W-1:0] seq_fq_next_slot;
  output wire [4:0] seq_fq_next_wcnt;
  input wire seq_fq_pop;
  input wire seq_tile_armed;

  output reg seq_job_valid;
  output reg [PKD_JOB_W-1:0] seq_job;
  input wire mxe_job_ready;
  input wire mxe_act_rd_en;
  input wire pp_done_valid;
  input wire [PKD_JOB_W-1:0] pp_done_job;
  input wire [1:0] pp_obuf_busy;

  output reg seq_kill_en;
  output reg [IDX_W-1:0] seq_kill_from;
  output wire [1:0] seq_bank_used;
  output reg [31:0] seq_win_issued;
  output wire seq_bat_busy;

  // Batch queue, read by the tile fetch and by slot assignment
  reg [IDX_W-1:0] seq_bq_w0[0:BQ_N-1];
  reg [SLOT_W-1:0] seq_bq_slot[0:BQ_N-1];
  reg [4:0] seq_bq_wcnt[0:BQ_N-1];
  reg [BQ_N-1:0] seq_bq_bank;
  reg [BQ_N-1:0] seq_bq_ok;
  reg [2:0] seq_bq_wr;
  reg [2:0] seq_bq_frd;
  reg [2:0] seq_bq_srd;
  wire [2:0] seq_bq_flag = seq_bq_wr - seq_bq_frd;
  wire [2:0] seq_bq_slag = seq_bq_wr - seq_bq_srd;
  wire [2:0] seq_bq_occ = (seq_bq_flag > seq_bq_slag) ? seq_bq_flag : seq_bq_slag;

  assign seq_fq_valid = (seq_bq_flag != 3'd0);
  assign seq_fq_slot  = seq_bq_slot[seq_bq_frd[1:0]];
  assign seq_fq_wcnt  = seq_bq_wcnt[seq_bq_frd[1:0]];
  wire [1:0] seq_bq_fnext = seq_bq_frd[1:0] + 2'd1;
  assign seq_fq_next_valid = (seq_bq_flag > 3'd1);
  assign seq_fq_next_slot  = seq_bq_slot[seq_bq_fnext];
  assign seq_fq_next_wcnt  = seq_bq_wcnt[seq_bq_fnext];

  // Windows ready for batching
  reg [IDX_W-1:0] seq_next_win;
  reg [SLOT_W-1:0] seq_next_slot;
  wire [IDX_W-1:0] seq_ready_raw = seq_seg_done - {{(IDX_W - 5) {1'b0}}, geo_tail_seg};
  wire [IDX_W-1:0] seq_ready = seq_ready_raw[IDX_W-1] ? {IDX_W{1'b0}} : seq_ready_raw;
  wire [IDX_W-1:0] seq_avail = (seq_ready < seq_seg_real) ? seq_ready : seq_seg_real;
  wire [IDX_W-1:0] seq_cnt_raw = seq_avail - seq_next_win;
  wire [IDX_W-1:0] seq_cnt = seq_cnt_raw[IDX_W-1] ? {IDX_W{1'b0}} : seq_cnt_raw;
  wire [4:0] seq_target = ((cfg_batch == 5'd0) || (cfg_batch > COLS_W)) ? COLS_W : cfg_batch;
  wire seq_form = (seq_bq_occ < BQ_FULL) && seq_tb_ready &&
      ((seq_cnt >= {{(IDX_W - 5) {1'b0}}, seq_target}) || (seq_wr_done && (seq_cnt != {IDX_W{1'b0}})));
  wire [4:0] seq_form_w = (seq_cnt >= {{(IDX_W - 5) {1'b0}}, seq_target}) ? seq_target : seq_cnt[4:0];

  // Choose the bank of the new batch
  wire [1:0] seq_usable = spad_bank_valid & ~spad_load_req_bank;
  wire seq_alt = ~reg_primary;
  wire seq_pick_bank = seq_usable[reg_primary] ? reg_primary :
      (seq_usable[seq_alt] ? seq_alt : (spad_load_req_bank[reg_primary] ? seq_alt : reg_primary));
  wire seq_pick_ok = seq_usable[seq_pick_bank];
  wire [SLOT_W:0] seq_slot_sum = {1'b0, seq_next_slot} + {{(SLOT_W - 4) {1'b0}}, seq_form_w};
  // The wrapped slot is below the ring size
  // verilator lint_off UNUSEDSIGNAL
  wire [SLOT_W:0] seq_slot_wrap = (seq_slot_sum >= geo_nseg) ? seq_slot_sum - geo_nseg : seq_slot_sum;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bq_wr <= 3'd0;
      seq_bq_frd <= 3'd0;
      seq_next_win <= {IDX_W{1'b0}};
      seq_next_slot <= {SLOT_W{1'b0}};
      seq_tb_push <= 1'b0;
      seq_bq_bank <= {BQ_N{1'b0}};
      seq_bq_ok <= {BQ_N{1'b0}};
    end else if (seq_clr) begin
      seq_bq_wr <= 3'd0;
      seq_bq_frd <= 3'd0;
      seq_next_win <= {IDX_W{1'b0}};
      seq_next_slot <= {SLOT_W{1'b0}};
      seq_tb_push <= 1'b0;
    end else begin
      seq_tb_push <= seq_form;
      if (seq_form) begin
        seq_bq_bank[seq_bq_wr[1:0]] <= seq_pick_bank;
        seq_bq_ok[seq_bq_wr[1:0]] <= seq_pick_ok;
        seq_bq_wr <= seq_bq_wr + 3'd1;
        seq_next_win <= seq_next_win + {{(IDX_W - 5) {1'b0}}, seq_form_w};
        seq_next_slot <= seq_slot_wrap[SLOT_W-1:0];
      end
      if (seq_fq_pop) begin
        seq_bq_frd <= seq_bq_frd + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_form) begin
      seq_bq_w0[seq_bq_wr[1:0]]   <= seq_next_win;
      seq_bq_slot[seq_bq_wr[1:0]] <= seq_next_slot;
      seq_bq_wcnt[seq_bq_wr[1:0]] <= seq_form_w;
    end
    seq_tb_wcnt <= seq_form_w;
    seq_tb_bank <= seq_pick_bank;
    seq_tb_ok   <= seq_pick_ok;
  end

  // Batch slots
  reg [1:0] seq_act;
  reg [1:0] seq_sbank;
  reg [1:0] seq_sok;
  reg [IDX_W-1:0] seq_sw0[0:1];
  reg [4:0] seq_swcnt[0:1];
  reg [2:0] seq_slayers[0:1];
  reg [2:0] seq_snext[0:1];
  reg seq_assign_to;
  wire seq_assign = (seq_bq_slag != 3'd0) && !seq_act[seq_assign_to];
  wire [1:0] seq_head = seq_bq_srd[1:0];
  wire [2:0] seq_head_layers = seq_bq_ok[seq_head] ?
      spad_net_layers[3*seq_bq_bank[seq_head]+:3] : 3'd1;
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

  // Tile readiness for first-layer jobs, in batch order
  reg [2:0] seq_armed_cnt;
  reg [2:0] seq_l0_cnt;
  reg seq_l0_turn;
  wire seq_armed = (seq_armed_cnt != seq_l0_cnt) || seq_tile_armed;

  reg [IDX_W-1:0] seq_kill_issued;

  // Candidate jobs of both slots
  reg [1:0] cand;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      cand[slot] = seq_act[slot] && (seq_snext[slot] < seq_slayers[slot]);
      if (seq_snext[slot] == 3'd0) begin
        cand[slot] = cand[slot] && (seq_l0_turn == slot[0]) && seq_armed;
      end else begin
        cand[slot] = cand[slot] && seq_hid_ok[slot];
      end
      if (seq_snext[slot] == seq_slayers[slot] - 3'd1) begin
        cand[slot] = cand[slot] && !pp_obuf_busy[slot];
      end
    end
  end

  reg seq_last_slot;
  wire seq_free_out = !seq_job_valid || mxe_job_ready;
  wire seq_pref = ~seq_last_slot;
  wire seq_pick = seq_free_out && (|cand);
  wire seq_pick_slot = cand[seq_pref] ? seq_pref : ~seq_pref;
  wire [2:0] seq_pick_layer = seq_snext[seq_pick_slot];
  wire [1:0] seq_pick_l = seq_pick_layer[1:0];
  wire seq_pick_bank_s = seq_sbank[seq_pick_slot];
  // Activation and shift fields are read by post-processing
  // verilator lint_off UNUSEDSIGNAL
  wire [DESC_W-1:0] seq_pick_desc = spad_net_desc[4*DESC_W*seq_pick_bank_s+DESC_W*seq_pick_l+:DESC_W];
  // verilator lint_on UNUSEDSIGNAL
  wire seq_pick_last = (seq_pick_layer == seq_slayers[seq_pick_slot] - 3'd1);

  // Build the job descriptor
  reg [PKD_JOB_W-1:0] job_next;

  always @(*) begin
    job_next = {PKD_JOB_W{1'b0}};
    job_next[PKD_JOB_SLOT_LSB] = seq_pick_slot;
    job_next[PKD_JOB_LAYER_LSB+:PKD_JOB_LAYER_W] = seq_pick_l;
    job_next[PKD_JOB_BANK_LSB] = seq_pick_bank_s;
    if (seq_sok[seq_pick_slot]) begin
      job_next[PKD_JOB_K_LSB+:PKD_JOB_K_W] = seq_pick_desc[6:0];
      job_next[PKD_JOB_N_LSB+:PKD_JOB_N_W] = seq_pick_desc[13:8];
      job_next[PKD_JOB_WBASE_LSB+:PKD_JOB_WBASE_W] = seq_pick_desc[39:32];
    end else begin
      job_next[PKD_JOB_K_LSB+:PKD_JOB_K_W] = geo_k1;
      job_next[PKD_JOB_N_LSB+:PKD_JOB_N_W] = geo_step;
    end
    job_next[PKD_JOB_SRC_HID_LSB] = (seq_pick_l != 2'd0);
    job_next[PKD_JOB_SRC_BUF_LSB] = ~seq_pick_l[0];
    job_next[PKD_JOB_DST_BUF_LSB] = seq_pick_l[0];
    job_next[PKD_JOB_LAST_LSB] = seq_pick_last;
    job_next[PKD_JOB_CLOSE_LSB] = seq_pick_last;
    job_next[PKD_JOB_WCNT_LSB+:PKD_JOB_WCNT_W] = seq_swcnt[seq_pick_slot];
    job_next[PKD_JOB_WMASK_LSB+:PKD_JOB_WMASK_W] = {PKD_JOB_WMASK_W{1'b1}};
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

  // Slot state, job issue and completion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bq_srd <= 3'd0;
      seq_act <= 2'b00;
      seq_assign_to <= 1'b0;
      seq_sbank <= 2'b00;
      seq_sok <= 2'b00;
      seq_snext[0] <= 3'd0;
      seq_snext[1] <= 3'd0;
      seq_slayers[0] <= 3'd0;
      seq_slayers[1] <= 3'd0;
      seq_hid_pend <= 2'b00;
      seq_hid_cnt[0] <= 4'd0;
      seq_hid_cnt[1] <= 4'd0;
      seq_armed_cnt <= 3'd0;
      seq_l0_cnt <= 3'd0;
      seq_l0_turn <= 1'b0;
      seq_last_slot <= 1'b1;
      seq_job_valid <= 1'b0;
      seq_kill_en <= 1'b0;
      seq_kill_from <= {IDX_W{1'b0}};
      seq_win_issued <= 32'd0;
    end else if (seq_clr) begin
      seq_bq_srd <= 3'd0;
      seq_act <= 2'b00;
      seq_assign_to <= 1'b0;
      seq_snext[0] <= 3'd0;
      seq_snext[1] <= 3'd0;
      seq_hid_pend <= 2'b00;
      seq_armed_cnt <= 3'd0;
      seq_l0_cnt <= 3'd0;
      seq_l0_turn <= 1'b0;
      seq_last_slot <= 1'b1;
      seq_job_valid <= 1'b0;
      seq_kill_en <= 1'b0;
    end else begin
      // Assign the queue head to its slot
      if (seq_assign) begin
        seq_act[seq_assign_to] <= 1'b1;
        seq_sbank[seq_assign_to] <= seq_bq_bank[seq_head];
        seq_sok[seq_assign_to] <= seq_bq_ok[seq_head];
        seq_slayers[seq_assign_to] <= (seq_head_layers == 3'd0) ? 3'd1 : seq_head_layers;
        seq_snext[seq_assign_to] <= 3'd0;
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
        seq_snext[seq_pick_slot] <= seq_pick_layer + 3'd1;
        seq_last_slot <= seq_pick_slot;
        seq_hid_pend[seq_pick_slot] <= 1'b0;
        if (seq_pick_layer == 3'd0) begin
          seq_l0_cnt <= seq_l0_cnt + 3'd1;
          seq_l0_turn <= ~seq_l0_turn;
          seq_win_issued <= seq_win_issued + {27'd0, seq_swcnt[seq_pick_slot]};
        end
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
        seq_kill_from <= seq_pick && (seq_pick_layer == 3'd0) ?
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
    end else if (seq_pick && (seq_pick_layer == 3'd0)) begin
      seq_kill_issued <= seq_sw0[seq_pick_slot] + {{(IDX_W - 5) {1'b0}}, seq_swcnt[seq_pick_slot]};
    end
  end

  always @(posedge clk) begin
    if (seq_assign) begin
      seq_sw0[seq_assign_to]   <= seq_bq_w0[seq_head];
      seq_swcnt[seq_assign_to] <= seq_bq_wcnt[seq_head];
    end
    if (seq_pick) begin
      seq_job <= job_next;
    end
  end

  // Banks that windows in flight still use
  reg [1:0] bank_use;
  // The queue index wraps at four entries
  // verilator lint_off UNUSEDSIGNAL
  reg [2:0] bq_idx;
  // verilator lint_on UNUSEDSIGNAL
  integer entry;

  always @(*) begin
    bank_use = 2'b00;
    if (seq_form) begin
      bank_use[seq_pick_bank] = 1'b1;
    end
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (seq_act[slot]) begin
        bank_use[seq_sbank[slot]] = 1'b1;
      end
    end
    for (entry = 0; entry < BQ_N; entry = entry + 1) begin
      bq_idx = seq_bq_srd + entry[2:0];
      if (entry[2:0] < seq_bq_slag) begin
        bank_use[seq_bq_bank[bq_idx[1:0]]] = 1'b1;
      end
    end
  end

  assign seq_bank_used = bank_use;
  assign seq_bat_busy  = (|seq_act) || (seq_bq_occ != 3'd0) || seq_job_valid || seq_tq_any;

endmodule
