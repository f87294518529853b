// Bank load wait formal harness

module pkd_seq_load_fv (
    clk,
    rst_n,
    as_take,
    as_want,
    as_prim,
    head_wait,
    fill_above,
    layers,
    ps_take_req,
    job_ready,
    act_rd_en,
    done_valid,
    done_slot,
    obuf_busy,
    load_go,
    load_bank,
    load_end,
    load_ok,
    valid_init
);

  `include "pkd_job.vh"

  // Two windows per batch and networks of one or two layers. The batch former is the RTL. The bank
  // choice and the loader are models that follow their design rules, and the tile fetch, the engine and
  // post-processing are free inputs, so job and close timing are arbitrary. A bank is in use by at most
  // eight batches at a request (the assigned window, the open batch, four queued batches and the two
  // slots), four of them bound for each slot, so the bank is free once each slot has closed four.

  localparam integer COLS = 2;
  localparam integer BANK_WORDS = 64;
  localparam integer SLOT_W = $clog2(BANK_WORDS) + 2;
  localparam integer IDX_W = 16;
  localparam integer WV_W = PKD_MXE_COLS_MAX;
  localparam [SLOT_W:0] NSEG = 16;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire as_take;
  input wire as_want;
  input wire as_prim;
  input wire head_wait;
  input wire fill_above;
  input wire [5:0] layers;
  input wire ps_take_req;
  input wire job_ready;
  input wire act_rd_en;
  input wire done_valid;
  input wire done_slot;
  input wire [1:0] obuf_busy;
  input wire load_go;
  input wire load_bank;
  input wire load_end;
  input wire load_ok;
  input wire [1:0] valid_init;

  // Start in reset
  reg fv_init = 1'b1;
  always @(posedge clk) fv_init <= 1'b0;

  // Loader model, IDLE, WAIT and RUN as the scratchpad design gives them
  reg [1:0] load_state;
  reg load_target;
  reg load_armed;
  reg [1:0] bank_valid;
  reg [2:0] close_cnt_0;
  reg [2:0] close_cnt_1;
  reg closes_done;
  reg [1:0] seq_bank_free;
  wire [1:0] target_bit = load_target ? 2'b10 : 2'b01;
  wire [1:0] load_req = (load_state != ST_IDLE) ? target_bit : 2'b00;
  wire [1:0] usable = bank_valid & ~load_req;
  wire load_start = (load_state == ST_WAIT) && load_armed && ((seq_bank_free & target_bit) != 2'b00);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state  <= ST_IDLE;
      load_target <= 1'b0;
      load_armed  <= 1'b0;
      bank_valid  <= valid_init;
    end else begin
      case (load_state)
        ST_IDLE: begin
          if (load_go) begin
            load_state  <= ST_WAIT;
            load_target <= load_bank;
            load_armed  <= 1'b0;
          end
        end
        ST_WAIT: begin
          load_armed <= 1'b1;
          if (load_start) begin
            load_state <= ST_RUN;
            bank_valid[load_target] <= 1'b0;
          end
        end
        default: begin
          if (load_end) begin
            load_state <= ST_IDLE;
            bank_valid[load_target] <= load_ok;
          end
        end
      endcase
    end
  end

  // Window assignment, the bank choice rule, held until the batch former takes it
  reg  as_valid;
  reg  as_bank_q;
  reg  as_ok_q;
  reg  as_prim_q;
  wire seq_as_ready;
  wire seq_win_avail;
  // A window is taken only from the head, whose usable banks the batch former already counts as used
  wire as_new = as_take && head_wait && seq_as_ready && seq_win_avail;
  wire pick_bank = (!usable[as_want] && usable[~as_want]) ? ~as_want : as_want;
  wire pick_ok = usable[as_want] || usable[~as_want];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_valid  <= 1'b0;
      as_bank_q <= 1'b0;
      as_ok_q   <= 1'b0;
      as_prim_q <= 1'b0;
    end else begin
      as_valid <= as_new || (as_valid && !seq_as_ready);
      if (as_new) begin
        as_bank_q <= pick_bank;
        as_ok_q   <= pick_ok;
        as_prim_q <= as_prim;
      end
    end
  end

  // Every segment of the episode is written, so a window waits only for the batch former
  localparam [IDX_W-1:0] SEG_REAL = 16'h7FF0;

  // Design under proof
  wire seq_ps_valid;
  wire [SLOT_W-1:0] seq_ps_slot;
  wire [4:0] seq_ps_wcnt;
  wire [1:0] seq_ps_idx;
  wire seq_ps_take = seq_ps_valid && ps_take_req;
  wire seq_job_valid;
  wire [PKD_JOB_W-1:0] seq_job;
  wire seq_byp_valid;
  wire [PKD_JOB_W-1:0] seq_byp_job;
  wire [1:0] seq_bank_used;
  reg [PKD_JOB_W-1:0] pp_done_job;

  // Tile fetch model, a pass is armed and done in the clock after it is taken
  reg pass_done;
  reg [1:0] pass_done_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_done <= 1'b0;
      pass_done_idx <= 2'd0;
    end else begin
      pass_done <= seq_ps_take;
      pass_done_idx <= seq_ps_idx;
    end
  end

  always @(*) begin
    pp_done_job = {PKD_JOB_W{1'b0}};
    pp_done_job[PKD_JOB_SLOT_LSB] = done_slot;
    pp_done_job[PKD_JOB_CLOSE_LSB] = 1'b1;
  end

  // Descriptors of both banks, layer 0 of K 4 and N 2, layer 1 of K 2 and N 2
  localparam [39:0] DESC_L0 = 40'h00_0000_0204;
  localparam [39:0] DESC_L1 = 40'h00_0000_0202;
  localparam [159:0] DESC_BANK = {40'd0, 40'd0, DESC_L1, DESC_L0};

  wire seq_queue_valid;
  wire [IDX_W-1:0] seq_queue_first_win;
  wire [4:0] seq_queue_win_count;
  wire [WV_W-1:0] seq_queue_bank;
  wire [WV_W-1:0] seq_queue_ok;
  wire seq_queue_net;
  wire seq_queue_mixed;
  wire seq_queue_nobank;
  wire seq_queue_pop;
  wire [1:0] seq_queue_use;
  wire seq_order_valid;
  wire seq_order_slot;
  wire seq_order_second;
  wire seq_order_pop;

  pkd_seq_batq #(
      .COLS      (COLS),
      .BANK_WORDS(BANK_WORDS)
  ) u_batq (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_clr            (1'b0),
      .geo_tail_seg       (5'd1),
      .geo_nseg           (NSEG),
      .cfg_batch          (5'd0),
      .cfg_fill_above     (fill_above),
      .seq_seg_done       (SEG_REAL + 16'd1),
      .seq_seg_real       (SEG_REAL),
      .seq_wr_done        (1'b1),
      .seq_win_avail      (seq_win_avail),
      .seq_as_ready       (seq_as_ready),
      .seq_as_valid       (as_valid),
      .seq_as_bank        (as_bank_q),
      .seq_as_ok          (as_ok_q),
      .seq_as_prim        (as_prim_q),
      .seq_head_use       ({2{head_wait}} & usable),
      .seq_tb_ready       (1'b1),
      .seq_tb_push        (),
      .seq_tb_wcnt        (),
      .seq_tb_bank        (),
      .seq_tb_ok          (),
      .seq_ps_valid       (seq_ps_valid),
      .seq_ps_slot        (seq_ps_slot),
      .seq_ps_wcnt        (seq_ps_wcnt),
      .seq_ps_idx         (seq_ps_idx),
      .seq_ps_take        (seq_ps_take),
      .seq_pass_done      (pass_done),
      .seq_pass_done_idx  (pass_done_idx),
      .seq_fetched        (),
      .seq_queue_valid    (seq_queue_valid),
      .seq_queue_first_win(seq_queue_first_win),
      .seq_queue_win_count(seq_queue_win_count),
      .seq_queue_bank     (seq_queue_bank),
      .seq_queue_ok       (seq_queue_ok),
      .seq_queue_net      (seq_queue_net),
      .seq_queue_mixed    (seq_queue_mixed),
      .seq_queue_nobank   (seq_queue_nobank),
      .seq_queue_pop      (seq_queue_pop),
      .seq_queue_use      (seq_queue_use),
      .seq_order_valid    (seq_order_valid),
      .seq_order_slot     (seq_order_slot),
      .seq_order_second   (seq_order_second),
      .seq_order_pop      (seq_order_pop),
      .seq_evt_fb_window  (),
      .seq_evt_mixed_fb   (),
      .seq_batq_busy      ()
  );

  pkd_seq_issue #(
      .IDX_W(IDX_W)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_clr            (1'b0),
      .geo_step           (6'd2),
      .spad_net_layers    (layers),
      .spad_net_desc      ({DESC_BANK, DESC_BANK}),
      .seq_in_lost        (1'b0),
      .seq_queue_valid    (seq_queue_valid),
      .seq_queue_first_win(seq_queue_first_win),
      .seq_queue_win_count(seq_queue_win_count),
      .seq_queue_bank     (seq_queue_bank),
      .seq_queue_ok       (seq_queue_ok),
      .seq_queue_net      (seq_queue_net),
      .seq_queue_mixed    (seq_queue_mixed),
      .seq_queue_nobank   (seq_queue_nobank),
      .seq_queue_pop      (seq_queue_pop),
      .seq_queue_use      (seq_queue_use),
      .seq_order_valid    (seq_order_valid),
      .seq_order_slot     (seq_order_slot),
      .seq_order_second   (seq_order_second),
      .seq_order_pop      (seq_order_pop),
      .seq_tile_armed     (pass_done),
      .seq_job_valid      (seq_job_valid),
      .seq_job            (seq_job),
      .mxe_job_ready      (job_ready),
      .mxe_act_rd_en      (act_rd_en),
      .pp_done_valid      (done_valid),
      .pp_done_job        (pp_done_job),
      .pp_obuf_busy       (obuf_busy),
      .seq_byp_valid      (seq_byp_valid),
      .seq_byp_job        (seq_byp_job),
      .pp_byp_ready       (1'b1),
      .seq_kill_en        (),
      .seq_kill_from      (),
      .seq_bank_used      (seq_bank_used),
      .seq_win_issued     (),
      .seq_issue_busy     ()
  );

  // Free flag as the sequencer registers it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bank_free <= 2'b00;
    end else begin
      seq_bank_free <= ~seq_bank_used;
    end
  end

  // Batch closes of each slot from the first clock of the request
  wire [1:0] close_slot = {done_valid && done_slot, done_valid && !done_slot};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_cnt_0 <= 3'd0;
      close_cnt_1 <= 3'd0;
      closes_done <= 1'b0;
    end else if (load_state != ST_WAIT) begin
      close_cnt_0 <= 3'd0;
      close_cnt_1 <= 3'd0;
      closes_done <= 1'b0;
    end else begin
      if (close_slot[0] && close_cnt_0 != 3'd7) close_cnt_0 <= close_cnt_0 + 3'd1;
      if (close_slot[1] && close_cnt_1 != 3'd7) close_cnt_1 <= close_cnt_1 + 3'd1;
      closes_done <= (close_cnt_0 >= 3'd4) && (close_cnt_1 >= 3'd4);
    end
  end

  // Batches that use the requested bank, in the order each slot will run them
  // Position 1 of a slot is its active batch, then come the queued batches in turn from the slot
  // of the queue head, the open batch and a batch that the assigned window will start. This lemma
  // ties the harness's load target and close counts to the state of both modules, so it reads that
  // state by path. Every property and every connection of the design uses ports.
  wire [2:0] bq_slag = u_batq.seq_queue_assign_count;
  wire [4:0] ob_cnt = u_batq.seq_open_count;
  wire [WV_W-1:0] ob_ok = u_batq.seq_open_ok;
  wire [WV_W-1:0] ob_bank = u_batq.seq_open_bank;
  wire as_on_target = as_valid && as_ok_q && (as_bank_q == load_target);
  wire ob_on_target = (ob_ok & (load_target ? ob_bank : ~ob_bank)) != {WV_W{1'b0}};
  wire as_starts = as_valid && (ob_cnt == COLS[4:0]);
  wire ob_exists = (ob_cnt != 5'd0) || as_valid;
  wire ob_slot = u_issue.seq_assign_to ^ bq_slag[0];
  reg [2:0] last_pos[0:1];
  reg [2:0] pos_cnt[0:1];
  reg [2:0] entry_idx;
  integer slot_idx;
  integer queue_idx;

  always @(*) begin
    for (slot_idx = 0; slot_idx < 2; slot_idx = slot_idx + 1) begin
      pos_cnt[slot_idx]  = 3'd0;
      last_pos[slot_idx] = 3'd0;
      if (u_issue.seq_slot_active[slot_idx]) begin
        pos_cnt[slot_idx] = 3'd1;
        if (!u_issue.seq_slot_nobank[slot_idx] &&
            (u_issue.seq_slot_net[slot_idx] == load_target || u_issue.seq_slot_mixed[slot_idx])) begin
          last_pos[slot_idx] = 3'd1;
        end
      end
      for (queue_idx = 0; queue_idx < 4; queue_idx = queue_idx + 1) begin
        entry_idx = u_batq.seq_queue_assign_ptr + queue_idx[2:0];
        if ((queue_idx[2:0] < bq_slag) && ((u_issue.seq_assign_to ^ queue_idx[0]) == slot_idx[0])) begin
          pos_cnt[slot_idx] = pos_cnt[slot_idx] + 3'd1;
          if (!u_batq.seq_queue_nobank_mem[entry_idx[1:0]] &&
              (u_batq.seq_queue_net_mem[entry_idx[1:0]] == load_target ||
               u_batq.seq_queue_mixed_mem[entry_idx[1:0]])) begin
            last_pos[slot_idx] = pos_cnt[slot_idx];
          end
        end
      end
      if (ob_exists && (ob_slot == slot_idx[0])) begin
        pos_cnt[slot_idx] = pos_cnt[slot_idx] + 3'd1;
        if (ob_on_target || (as_on_target && !as_starts)) last_pos[slot_idx] = pos_cnt[slot_idx];
      end
      if (as_starts && (ob_slot != slot_idx[0])) begin
        pos_cnt[slot_idx] = pos_cnt[slot_idx] + 3'd1;
        if (as_on_target) last_pos[slot_idx] = pos_cnt[slot_idx];
      end
    end
  end

  // Environment
  reg [5:0] layers_q;
  always @(posedge clk) layers_q <= layers;

  always @(*) begin
    assume (rst_n == !fv_init);
    assume (layers[2:0] == 3'd1 || layers[2:0] == 3'd2);
    assume (layers[5:3] == 3'd1 || layers[5:3] == 3'd2);
    if (!fv_init) assume (layers == layers_q);
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && !fv_init) begin
      // The bank is free once each slot has closed four batches since the request
      if (load_state == ST_WAIT && closes_done) begin
        fv_free_by_closes : assert ((seq_bank_free & target_bit) != 2'b00);
      end

      // Reach four closes per slot while a load waits
      fv_cover_four : cover (load_state == ST_WAIT && closes_done);

      // Each close of a slot retires one of its batches that may use the bank
      if (load_state == ST_WAIT) begin
        fv_order_0 :
        assert ((close_cnt_0 >= 3'd4) ? (last_pos[0] == 3'd0) :
                             ({1'b0, last_pos[0]} + {1'b0, close_cnt_0} <= 4'd4));
        fv_order_1 :
        assert ((close_cnt_1 >= 3'd4) ? (last_pos[1] == 3'd0) :
                             ({1'b0, last_pos[1]} + {1'b0, close_cnt_1} <= 4'd4));
        fv_done_count : assert (!closes_done || (close_cnt_0 >= 3'd4 && close_cnt_1 >= 3'd4));
        if (closes_done) fv_free_bit : assert (!seq_bank_used[load_target]);
      end

      // Relate the batch former state to the positions
      fv_queue_size : assert (bq_slag <= 3'd4 && ob_cnt <= COLS[4:0]);
      fv_open_ok : assert ((ob_ok >> ob_cnt) == {WV_W{1'b0}});
      fv_positions : assert (pos_cnt[0] <= 3'd4 && pos_cnt[1] <= 3'd4);

      // A bank under load request that is seen free stays free until the load ends
      if ($past(load_req[0] && seq_bank_free[0]) && load_req[0]) begin
        fv_free_holds_0 : assert (seq_bank_free[0]);
      end
      if ($past(load_req[1] && seq_bank_free[1]) && load_req[1]) begin
        fv_free_holds_1 : assert (seq_bank_free[1]);
      end

      // A bank under load request that no window uses is never taken again before the load ends
      if ($past(load_req[0] && !seq_bank_used[0]) && load_req[0]) begin
        fv_unused_0 : assert (!seq_bank_used[0]);
      end
      if ($past(load_req[1] && !seq_bank_used[1]) && load_req[1]) begin
        fv_unused_1 : assert (!seq_bank_used[1]);
      end
    end
  end

endmodule

// A slot closes only after its last job was taken or its bypass was accepted
module pkd_seq_issue_load_env #(
    parameter integer JOB_W = 51
) (
    input logic clk,
    input logic seq_job_valid,
    input logic [JOB_W-1:0] seq_job,
    input logic seq_byp_valid,
    input logic pp_done_valid,
    input logic [JOB_W-1:0] pp_done_job,
    input logic [1:0] slot_active,
    input logic [1:0] slot_nobank,
    input logic [1:0] slot_bypassed,
    input logic [3:0] slot_job_total[2],
    input logic [3:0] slot_job_next[2]
);

  `include "pkd_job.vh"

  wire done_slot = pp_done_job[PKD_JOB_SLOT_LSB];

  always @(*) begin
    assume (!pp_done_valid || slot_active[done_slot] &&
            (slot_nobank[done_slot] ? (slot_bypassed[done_slot] && !seq_byp_valid) :
             ((slot_job_next[done_slot] == slot_job_total[done_slot]) &&
              !(seq_job_valid && (seq_job[PKD_JOB_SLOT_LSB] == done_slot)))));
  end

endmodule

bind pkd_seq_issue pkd_seq_issue_load_env u_pkd_seq_issue_load_env (
    .clk           (clk),
    .seq_job_valid (seq_job_valid),
    .seq_job       (seq_job),
    .seq_byp_valid (seq_byp_valid),
    .pp_done_valid (pp_done_valid),
    .pp_done_job   (pp_done_job),
    .slot_active   (seq_slot_active),
    .slot_nobank   (seq_slot_nobank),
    .slot_bypassed (seq_slot_bypassed),
    .slot_job_total(seq_slot_job_total),
    .slot_job_next (seq_slot_job_next)
);
