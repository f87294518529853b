// Batch slots and layer job issue

module pkd_seq_issue (
    clk,
    rst_n,
    seq_clr,
    geo_step,
    spad_net_layers,
    spad_net_desc,
    seq_in_lost,
    seq_queue_valid,
    seq_queue_first_win,
    seq_queue_win_count,
    seq_queue_bank,
    seq_queue_ok,
    seq_queue_net,
    seq_queue_mixed,
    seq_queue_nobank,
    seq_queue_pop,
    seq_queue_use,
    seq_order_valid,
    seq_order_slot,
    seq_order_second,
    seq_order_pop,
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
    seq_issue_busy
);

  parameter integer IDX_W = 16;

  `include "pkd_job.vh"

  localparam integer TAKEN_N = 4;
  localparam integer WV_W = PKD_MXE_COLS_MAX;
  // The count is loaded in the clock after the last step and ends in the clock of the pick. The job
  // is taken one clock later and steps two clocks after the take, so with an idle engine its first
  // hidden read comes PKD_MXE_HID_TURN clocks after the last step that fills the buffer.
  localparam integer HID_WAIT = PKD_MXE_HID_TURN - 4;
  localparam integer DESC_W = 40;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire [5:0] geo_step;
  input wire [5:0] spad_net_layers;
  input wire [2*4*DESC_W-1:0] spad_net_desc;
  input wire seq_in_lost;

  // Batch queue head
  input wire seq_queue_valid;
  input wire [IDX_W-1:0] seq_queue_first_win;
  input wire [4:0] seq_queue_win_count;
  input wire [WV_W-1:0] seq_queue_bank;
  input wire [WV_W-1:0] seq_queue_ok;
  input wire seq_queue_net;
  input wire seq_queue_mixed;
  input wire seq_queue_nobank;
  output wire seq_queue_pop;
  input wire [1:0] seq_queue_use;

  // Pass order and tile readiness
  input wire seq_order_valid;
  input wire seq_order_slot;
  input wire seq_order_second;
  output wire seq_order_pop;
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
  output reg [1:0] seq_bank_used;
  output reg [31:0] seq_win_issued;
  output wire seq_issue_busy;

  // Batch slots
  reg [1:0] seq_slot_active;
  reg [1:0] seq_slot_net;
  reg [1:0] seq_slot_mixed;
  reg [1:0] seq_slot_nobank;
  reg [1:0] seq_slot_bypassed;
  reg [WV_W-1:0] seq_slot_bank[0:1];
  reg [WV_W-1:0] seq_slot_ok[0:1];
  reg [IDX_W-1:0] seq_slot_first_win[0:1];
  reg [4:0] seq_slot_win_count[0:1];
  reg [2:0] seq_slot_first_layers[0:1];
  reg [3:0] seq_slot_job_total[0:1];
  reg [3:0] seq_slot_job_next[0:1];
  reg seq_assign_to;
  wire seq_assign = seq_queue_valid && !seq_slot_active[seq_assign_to];
  assign seq_queue_pop = seq_assign;
  wire seq_head_alt = ~seq_queue_net;
  wire [2:0] seq_head_layers_raw = spad_net_layers[3*seq_queue_net+:3];
  wire [2:0] seq_head_alt_layers_raw = spad_net_layers[3*seq_head_alt+:3];
  wire [2:0] seq_head_layers = (seq_head_layers_raw == 3'd0) ? 3'd1 : seq_head_layers_raw;
  wire [2:0] seq_head_alt_layers = (seq_head_alt_layers_raw == 3'd0) ? 3'd1 :
      seq_head_alt_layers_raw;
  wire [3:0] seq_head_total = seq_queue_nobank ? 4'd0 :
      ({1'b0, seq_head_layers} + (seq_queue_mixed ? {1'b0, seq_head_alt_layers} : 4'd0));
  wire [1:0] seq_close = {
    pp_done_valid && pp_done_job[PKD_JOB_CLOSE_LSB] && pp_done_job[PKD_JOB_SLOT_LSB],
    pp_done_valid && pp_done_job[PKD_JOB_CLOSE_LSB] && !pp_done_job[PKD_JOB_SLOT_LSB]
  };

  // Hidden turn-around per slot
  reg [1:0] seq_hid_pend;
  reg [3:0] seq_hid_count[0:1];
  wire [1:0] seq_hid_ok = {
    seq_hid_pend[1] && (seq_hid_count[1] == 4'd0), seq_hid_pend[0] && (seq_hid_count[0] == 4'd0)
  };

  // Tile readiness for first-layer jobs, in pass order
  reg [2:0] seq_armed_count;
  reg [2:0] seq_first_job_count;
  wire seq_armed = (seq_armed_count != seq_first_job_count) || seq_tile_armed;

  reg [IDX_W-1:0] seq_kill_issued;

  // Network, layer and role of each slot's next job
  reg [1:0] cand;
  reg [1:0] job_second;
  reg [1:0] job_bank;
  reg [1:0] job_first;
  reg [1:0] job_last;
  reg [1:0] job_close;
  reg [3:0] job_layer[0:1];
  reg [3:0] job_net_layers[0:1];
  reg [2:0] slot_second_layers;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      slot_second_layers = seq_slot_job_total[slot][2:0] - seq_slot_first_layers[slot];
      if (seq_slot_job_total[slot] == 4'd8) begin
        slot_second_layers = 3'd4;
      end
      job_second[slot] = (seq_slot_job_next[slot] >= {1'b0, seq_slot_first_layers[slot]});
      job_bank[slot] = job_second[slot] ? ~seq_slot_net[slot] : seq_slot_net[slot];
      job_layer[slot] = job_second[slot] ?
          seq_slot_job_next[slot] - {1'b0, seq_slot_first_layers[slot]} : seq_slot_job_next[slot];
      job_net_layers[slot] = job_second[slot] ? {1'b0, slot_second_layers} :
          {1'b0, seq_slot_first_layers[slot]};
      job_first[slot] = (job_layer[slot] == 4'd0);
      job_last[slot] = (job_layer[slot] == job_net_layers[slot] - 4'd1);
      job_close[slot] = (seq_slot_job_next[slot] == seq_slot_job_total[slot] - 4'd1);
      cand[slot] = seq_slot_active[slot] && !seq_slot_nobank[slot] &&
          (seq_slot_job_next[slot] < seq_slot_job_total[slot]);
      if (job_first[slot]) begin
        cand[slot] = cand[slot] && seq_order_valid && (seq_order_slot == slot[0]) &&
            (seq_order_second == job_second[slot]) && seq_armed;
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
  wire [3:0] seq_pick_layer_full = job_layer[seq_pick_slot];
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] seq_pick_layer = seq_pick_layer_full[1:0];
  wire seq_pick_bank = job_bank[seq_pick_slot];
  wire seq_pick_first = job_first[seq_pick_slot];
  wire seq_pick_start = (seq_slot_job_next[seq_pick_slot] == 4'd0);
  assign seq_order_pop = seq_pick && seq_pick_first;
  // Activation and shift fields are read by post-processing
  // verilator lint_off UNUSEDSIGNAL
  wire [DESC_W-1:0] seq_pick_desc =
      spad_net_desc[4*DESC_W*seq_pick_bank+DESC_W*seq_pick_layer+:DESC_W];
  // verilator lint_on UNUSEDSIGNAL
  wire [WV_W-1:0] seq_pick_mask = seq_slot_ok[seq_pick_slot] &
      (seq_pick_bank ? seq_slot_bank[seq_pick_slot] : ~seq_slot_bank[seq_pick_slot]);

  // Build the job descriptor
  reg [PKD_JOB_W-1:0] job_next;

  always @(*) begin
    job_next = {PKD_JOB_W{1'b0}};
    job_next[PKD_JOB_SLOT_LSB] = seq_pick_slot;
    job_next[PKD_JOB_LAYER_LSB+:PKD_JOB_LAYER_W] = seq_pick_layer;
    job_next[PKD_JOB_BANK_LSB] = seq_pick_bank;
    job_next[PKD_JOB_K_LSB+:PKD_JOB_K_W] = seq_pick_desc[6:0];
    job_next[PKD_JOB_N_LSB+:PKD_JOB_N_W] = seq_pick_desc[13:8];
    job_next[PKD_JOB_WBASE_LSB+:PKD_JOB_WBASE_W] = seq_pick_desc[39:32];
    job_next[PKD_JOB_SRC_HID_LSB] = !seq_pick_first;
    job_next[PKD_JOB_SRC_BUF_LSB] = ~seq_pick_layer[0];
    job_next[PKD_JOB_DST_BUF_LSB] = seq_pick_layer[0];
    job_next[PKD_JOB_LAST_LSB] = job_last[seq_pick_slot];
    job_next[PKD_JOB_CLOSE_LSB] = job_close[seq_pick_slot];
    job_next[PKD_JOB_WCNT_LSB+:PKD_JOB_WCNT_W] = seq_slot_win_count[seq_pick_slot];
    job_next[PKD_JOB_WMASK_LSB+:PKD_JOB_WMASK_W] = job_last[seq_pick_slot] ? seq_pick_mask :
        {PKD_JOB_WMASK_W{1'b1}};
  end

  // Jobs taken by the engine, counted down by its step requests
  reg [TAKEN_N-1:0] seq_taken_slot;
  reg [TAKEN_N-1:0] seq_taken_last;
  reg [6:0] seq_taken_k[0:TAKEN_N-1];
  reg [2:0] seq_taken_wr_ptr;
  reg [2:0] seq_taken_rd_ptr;
  reg [6:0] seq_step;
  wire seq_take = seq_job_valid && mxe_job_ready;
  wire [1:0] seq_taken_head = seq_taken_rd_ptr[1:0];
  wire seq_taken_any = (seq_taken_wr_ptr != seq_taken_rd_ptr);
  wire seq_step_last = mxe_act_rd_en && seq_taken_any &&
      (seq_step == seq_taken_k[seq_taken_head] - 7'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_taken_wr_ptr <= 3'd0;
      seq_taken_rd_ptr <= 3'd0;
      seq_step <= 7'd0;
      seq_taken_slot <= {TAKEN_N{1'b0}};
      seq_taken_last <= {TAKEN_N{1'b0}};
    end else if (seq_clr) begin
      seq_taken_wr_ptr <= 3'd0;
      seq_taken_rd_ptr <= 3'd0;
      seq_step <= 7'd0;
    end else begin
      if (seq_take) begin
        seq_taken_slot[seq_taken_wr_ptr[1:0]] <= seq_job[PKD_JOB_SLOT_LSB];
        seq_taken_last[seq_taken_wr_ptr[1:0]] <= seq_job[PKD_JOB_LAST_LSB];
        seq_taken_wr_ptr <= seq_taken_wr_ptr + 3'd1;
      end
      if (seq_step_last) begin
        seq_step <= 7'd0;
        seq_taken_rd_ptr <= seq_taken_rd_ptr + 3'd1;
      end else if (mxe_act_rd_en) begin
        seq_step <= seq_step + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_take) begin
      seq_taken_k[seq_taken_wr_ptr[1:0]] <= seq_job[PKD_JOB_K_LSB+:PKD_JOB_K_W];
    end
  end

  // Close a batch without jobs once its output slot is free
  wire [1:0] byp_cand = {
    seq_slot_active[1] && seq_slot_nobank[1] && !seq_slot_bypassed[1] && !pp_obuf_busy[1],
    seq_slot_active[0] && seq_slot_nobank[0] && !seq_slot_bypassed[0] && !pp_obuf_busy[0]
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
    byp_next[PKD_JOB_WCNT_LSB+:PKD_JOB_WCNT_W] = seq_slot_win_count[byp_slot];
  end

  // Slot state, job issue and completion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_slot_active <= 2'b00;
      seq_assign_to <= 1'b0;
      seq_slot_net <= 2'b00;
      seq_slot_mixed <= 2'b00;
      seq_slot_nobank <= 2'b00;
      seq_slot_bypassed <= 2'b00;
      seq_slot_job_next[0] <= 4'd0;
      seq_slot_job_next[1] <= 4'd0;
      seq_slot_job_total[0] <= 4'd0;
      seq_slot_job_total[1] <= 4'd0;
      seq_slot_first_layers[0] <= 3'd1;
      seq_slot_first_layers[1] <= 3'd1;
      seq_hid_pend <= 2'b00;
      seq_hid_count[0] <= 4'd0;
      seq_hid_count[1] <= 4'd0;
      seq_armed_count <= 3'd0;
      seq_first_job_count <= 3'd0;
      seq_last_slot <= 1'b1;
      seq_job_valid <= 1'b0;
      seq_byp_valid <= 1'b0;
      seq_kill_en <= 1'b0;
      seq_kill_from <= {IDX_W{1'b0}};
      seq_win_issued <= 32'd0;
    end else if (seq_clr) begin
      // The slot order continues across episodes, because the output buffer reads slots in turn
      seq_slot_active <= 2'b00;
      seq_slot_bypassed <= 2'b00;
      seq_slot_job_next[0] <= 4'd0;
      seq_slot_job_next[1] <= 4'd0;
      seq_hid_pend <= 2'b00;
      seq_armed_count <= 3'd0;
      seq_first_job_count <= 3'd0;
      seq_last_slot <= 1'b1;
      seq_job_valid <= 1'b0;
      seq_byp_valid <= 1'b0;
      seq_kill_en <= 1'b0;
    end else begin
      // Assign the queue head to its slot
      if (seq_assign) begin
        seq_slot_active[seq_assign_to] <= 1'b1;
        seq_slot_net[seq_assign_to] <= seq_queue_net;
        seq_slot_mixed[seq_assign_to] <= seq_queue_mixed;
        seq_slot_nobank[seq_assign_to] <= seq_queue_nobank;
        seq_slot_bypassed[seq_assign_to] <= 1'b0;
        seq_slot_first_layers[seq_assign_to] <= seq_head_layers;
        seq_slot_job_total[seq_assign_to] <= seq_head_total;
        seq_slot_job_next[seq_assign_to] <= 4'd0;
        seq_assign_to <= ~seq_assign_to;
      end

      // Count armed tiles
      if (seq_tile_armed) begin
        seq_armed_count <= seq_armed_count + 3'd1;
      end

      // Present the picked job
      if (seq_take) begin
        seq_job_valid <= 1'b0;
      end
      if (seq_pick) begin
        seq_job_valid <= 1'b1;
        seq_slot_job_next[seq_pick_slot] <= seq_slot_job_next[seq_pick_slot] + 4'd1;
        seq_last_slot <= seq_pick_slot;
        seq_hid_pend[seq_pick_slot] <= 1'b0;
        if (seq_pick_first) begin
          seq_first_job_count <= seq_first_job_count + 3'd1;
        end
        if (seq_pick_start) begin
          seq_win_issued <= seq_win_issued + {27'd0, seq_slot_win_count[seq_pick_slot]};
        end
      end

      // Offer the bypass close
      if (seq_byp_valid && pp_byp_ready) begin
        seq_byp_valid <= 1'b0;
      end
      if (byp_go) begin
        seq_byp_valid <= 1'b1;
        seq_slot_bypassed[byp_slot] <= 1'b1;
      end

      // Start the hidden turn-around at the last step of a hidden-writing job
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (seq_hid_count[slot] != 4'd0) begin
          seq_hid_count[slot] <= seq_hid_count[slot] - 4'd1;
        end
      end
      if (seq_step_last && !seq_taken_last[seq_taken_head]) begin
        seq_hid_pend[seq_taken_slot[seq_taken_head]]  <= 1'b1;
        seq_hid_count[seq_taken_slot[seq_taken_head]] <= HID_WAIT[3:0];
      end

      // Free a slot when its closing job is written
      if (seq_close[0]) begin
        seq_slot_active[0] <= 1'b0;
      end
      if (seq_close[1]) begin
        seq_slot_active[1] <= 1'b0;
      end

      // Discard windows not yet issued on loss of lock
      if (seq_in_lost && !seq_kill_en) begin
        seq_kill_en <= 1'b1;
        seq_kill_from <= seq_pick && seq_pick_start ?
            seq_slot_first_win[seq_pick_slot] +
            {{(IDX_W - 5) {1'b0}}, seq_slot_win_count[seq_pick_slot]} :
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
      seq_kill_issued <= seq_slot_first_win[seq_pick_slot] +
          {{(IDX_W - 5) {1'b0}}, seq_slot_win_count[seq_pick_slot]};
    end
  end

  always @(posedge clk) begin
    if (seq_assign) begin
      seq_slot_first_win[seq_assign_to] <= seq_queue_first_win;
      seq_slot_win_count[seq_assign_to] <= seq_queue_win_count;
      seq_slot_bank[seq_assign_to] <= seq_queue_bank;
      seq_slot_ok[seq_assign_to] <= seq_queue_ok;
    end
    if (seq_pick) begin
      seq_job <= job_next;
    end
    if (byp_go) begin
      seq_byp_job <= byp_next;
    end
  end

  // Banks that windows in flight still use
  always @(*) begin
    seq_bank_used = seq_queue_use;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (seq_slot_active[slot] && !seq_slot_nobank[slot]) begin
        seq_bank_used[seq_slot_net[slot]] = 1'b1;
        if (seq_slot_mixed[slot]) begin
          seq_bank_used[~seq_slot_net[slot]] = 1'b1;
        end
      end
    end
  end

  // Slots held by a busy output-buffer slot, for the bound checker's load-wait clock count
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] seq_out_wait;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar wait_slot = 0; wait_slot < 2; wait_slot = wait_slot + 1) begin : g_out_wait
    assign seq_out_wait[wait_slot] = seq_slot_active[wait_slot] && pp_obuf_busy[wait_slot] &&
        (seq_slot_nobank[wait_slot] ? !seq_slot_bypassed[wait_slot] :
         (job_last[wait_slot] &&
          (seq_slot_job_next[wait_slot] < seq_slot_job_total[wait_slot])));
  end

  assign seq_issue_busy = (|seq_slot_active) || seq_job_valid || seq_taken_any || seq_byp_valid;

endmodule
