// Sequencer bank rule formal harness

module pkd_seq_bank_fv (
    clk,
    rst_n,
    seg_done_step,
    wr_done,
    as_take,
    as_bank,
    as_ok,
    as_prim,
    fill_above,
    ps_take_req,
    job_ready,
    act_rd_en,
    done_valid,
    done_slot,
    obuf_busy,
    byp_ready,
    layers
);

  `include "pkd_job.vh"

  // Two windows per batch, a ring of 16 segments and 8-bit window numbers keep the state small, and
  // the numbers wrap every 256 windows. The engine, the tile fetch and post-processing are free
  // inputs, so completion and pass timing are arbitrary.

  localparam integer COLS = 2;
  localparam integer BANK_WORDS = 16;
  localparam integer SLOT_W = $clog2(BANK_WORDS) + 2;
  localparam integer IDX_W = 8;
  localparam [IDX_W-1:0] REC_N = 8'd32;
  localparam integer WV_W = PKD_MXE_COLS_MAX;

  input wire clk;
  input wire rst_n;
  input wire seg_done_step;
  input wire wr_done;
  input wire as_take;
  input wire as_bank;
  input wire as_ok;
  input wire as_prim;
  input wire fill_above;
  input wire ps_take_req;
  input wire job_ready;
  input wire act_rd_en;
  input wire done_valid;
  input wire done_slot;
  input wire [1:0] obuf_busy;
  input wire byp_ready;
  input wire [5:0] layers;

  // Registered assignment, as the bank choice gives it, held until the batch former takes it
  reg  as_valid;
  reg  as_bank_q;
  reg  as_ok_q;
  reg  as_prim_q;
  wire seq_as_ready;
  wire seq_win_avail;
  wire as_new = as_take && seq_as_ready && seq_win_avail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_valid  <= 1'b0;
      as_bank_q <= 1'b0;
      as_ok_q   <= 1'b0;
      as_prim_q <= 1'b0;
    end else begin
      as_valid <= as_new || (as_valid && !seq_as_ready);
      if (as_new) begin
        as_bank_q <= as_bank;
        as_ok_q   <= as_ok;
        as_prim_q <= as_prim;
      end
    end
  end

  // Segments arrive one at a time until the writer is done, each one real and complete one segment
  // after its own. The count wraps. As in the sequencer, where the ring bounds the segments kept for
  // windows not yet released, the writer stays less than REC_N segments ahead of the released windows.
  reg [IDX_W-1:0] seg_done;
  reg input_done;
  reg seg_any;
  wire [IDX_W-1:0] seg_real = seg_any ? seg_done - 1'b1 : {IDX_W{1'b0}};
  wire [IDX_W-1:0] seq_fetched;
  wire [IDX_W-1:0] seg_ahead = seg_done - seq_fetched;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_done   <= {IDX_W{1'b0}};
      seg_any    <= 1'b0;
      input_done <= 1'b0;
    end else begin
      if (wr_done) input_done <= 1'b1;
      if (seg_done_step && !input_done && !wr_done && (seg_ahead < REC_N)) begin
        seg_done <= seg_done + 1'b1;
        seg_any  <= 1'b1;
      end
    end
  end

  // Tile fetch model, a pass is armed and done in the clock after it is taken
  wire seq_ps_valid;
  wire [SLOT_W-1:0] seq_ps_slot;
  wire [4:0] seq_ps_wcnt;
  wire [1:0] seq_ps_idx;
  wire seq_ps_take = seq_ps_valid && ps_take_req;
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

  wire seq_job_valid;
  wire [PKD_JOB_W-1:0] seq_job;
  wire seq_byp_valid;
  wire [PKD_JOB_W-1:0] seq_byp_job;
  wire [1:0] seq_bank_used;
  wire seq_tb_push;
  wire [4:0] seq_tb_wcnt;
  wire [WV_W-1:0] seq_tb_bank;
  wire [WV_W-1:0] seq_tb_ok;
  wire seq_kill_en;
  wire [IDX_W-1:0] seq_kill_from;
  wire [31:0] seq_win_issued;
  wire [2:0] seq_evt_fb_window;
  wire seq_evt_mixed_fb;
  wire seq_batq_busy;
  wire seq_issue_busy;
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
  reg [PKD_JOB_W-1:0] done_job;

  always @(*) begin
    done_job = {PKD_JOB_W{1'b0}};
    done_job[PKD_JOB_SLOT_LSB] = done_slot;
    done_job[PKD_JOB_CLOSE_LSB] = 1'b1;
  end

  pkd_seq_batq #(
      .COLS      (COLS),
      .BANK_WORDS(BANK_WORDS),
      .IDX_W     (IDX_W)
  ) u_batq (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_clr            (1'b0),
      .geo_tail_seg       (5'd1),
      .geo_nseg           ({1'b0, 6'd16}),
      .cfg_batch          (5'd0),
      .cfg_fill_above     (fill_above),
      .seq_seg_done       (seg_done),
      .seq_seg_real       (seg_real),
      .seq_wr_done        (input_done),
      .seq_win_avail      (seq_win_avail),
      .seq_as_ready       (seq_as_ready),
      .seq_as_valid       (as_valid),
      .seq_as_bank        (as_bank_q),
      .seq_as_ok          (as_ok_q),
      .seq_as_prim        (as_prim_q),
      .seq_head_use       (2'b00),
      .seq_tb_ready       (1'b1),
      .seq_tb_push        (seq_tb_push),
      .seq_tb_wcnt        (seq_tb_wcnt),
      .seq_tb_bank        (seq_tb_bank),
      .seq_tb_ok          (seq_tb_ok),
      .seq_ps_valid       (seq_ps_valid),
      .seq_ps_slot        (seq_ps_slot),
      .seq_ps_wcnt        (seq_ps_wcnt),
      .seq_ps_idx         (seq_ps_idx),
      .seq_ps_take        (seq_ps_take),
      .seq_pass_done      (pass_done),
      .seq_pass_done_idx  (pass_done_idx),
      .seq_fetched        (seq_fetched),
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
      .seq_evt_fb_window  (seq_evt_fb_window),
      .seq_evt_mixed_fb   (seq_evt_mixed_fb),
      .seq_batq_busy      (seq_batq_busy)
  );

  pkd_seq_issue #(
      .IDX_W(IDX_W)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_clr            (1'b0),
      .geo_step           (6'd16),
      .spad_net_layers    (layers),
      .spad_net_desc      ({2 * 4 * 40{1'b0}} | {8{40'h00_0000_1008}}),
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
      .pp_done_job        (done_job),
      .pp_obuf_busy       (obuf_busy),
      .seq_byp_valid      (seq_byp_valid),
      .seq_byp_job        (seq_byp_job),
      .pp_byp_ready       (byp_ready),
      .seq_kill_en        (seq_kill_en),
      .seq_kill_from      (seq_kill_from),
      .seq_bank_used      (seq_bank_used),
      .seq_win_issued     (seq_win_issued),
      .seq_issue_busy     (seq_issue_busy)
  );

  // Network layer counts of 1 or 2 that hold still
  reg init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Reset in the first clock only
  reg fv_first = 1'b1;
  always @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always @(*) begin
    assume (rst_n == !fv_first);
    assume (layers[2:0] == 3'd1 || layers[2:0] == 3'd2);
    assume (layers[5:3] == 3'd1 || layers[5:3] == 3'd2);
  end

  reg [5:0] layers_q;
  always @(posedge clk) begin
    layers_q <= layers;
    if (init_done) begin
      assume (layers == layers_q);
    end
  end

  wire job_take = seq_job_valid && job_ready;
  wire job_bank = seq_job[PKD_JOB_BANK_LSB];

  always @(posedge clk) begin
    if (init_done && rst_n && $past(rst_n)) begin
      // A job's bank is one that the bank flags show in use
      if (job_take) begin
        fv_job_used : assert (seq_bank_used[job_bank]);
      end

      // Reach a bypass close
      fv_cover_byp : cover (seq_byp_valid && byp_ready);

      // A batch without a bank closes with no window written
      if (seq_byp_valid) begin
        fv_byp_mask : assert (seq_byp_job[PKD_JOB_WMASK_LSB+:WV_W] == {WV_W{1'b0}});
      end
    end
  end

endmodule

// Batch former state, checked where it is kept
module pkd_seq_batq_bank_fv #(
    parameter integer COLS  = 2,
    parameter integer IDX_W = 8,
    parameter integer WV_W  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic as_valid,
    input logic as_ready,
    input logic as_bank,
    input logic as_ok,
    input logic form,
    input logic [4:0] open_count,
    input logic [WV_W-1:0] open_bank,
    input logic [WV_W-1:0] open_ok,
    input logic [IDX_W-1:0] avail_r,
    input logic [IDX_W-1:0] seg_real,
    input logic [IDX_W-1:0] seg_done,
    input logic [IDX_W-1:0] next_win,
    input logic [IDX_W-1:0] fetched,
    input logic win_avail,
    input logic [2:0] queue_release_ptr,
    input logic [2:0] queue_release_count,
    input logic [4:0] queue_win_count[4],
    input logic [2:0] queue_assign_ptr,
    input logic [2:0] queue_assign_count,
    input logic [WV_W-1:0] queue_bank[4],
    input logic [WV_W-1:0] queue_ok[4],
    input logic [3:0] queue_net,
    input logic [3:0] queue_mixed,
    input logic [3:0] queue_nobank
);

  // A batch record is consistent when its network flags match the banks of its windows
  function automatic logic record_ok(input logic [WV_W-1:0] bank, input logic [WV_W-1:0] ok,
                                     input logic net, input logic mixed, input logic nobank);
    logic [WV_W-1:0] on_net;
    logic [WV_W-1:0] on_other;
    begin
      on_net = ok & (net ? bank : ~bank);
      on_other = ok & (net ? ~bank : bank);
      record_ok = (nobank == (ok == '0)) && (nobank || (on_net != '0)) &&
          (mixed ? (on_other != '0) : (on_other == '0)) && !(mixed && nobank);
    end
  endfunction

  logic queue_ok_all;
  logic [2:0] lemma_idx;

  always_comb begin
    queue_ok_all = 1'b1;
    for (int entry = 0; entry < 4; entry++) begin
      lemma_idx = queue_assign_ptr + 3'(entry);
      if ((3'(entry) < queue_assign_count) && !record_ok(
              queue_bank[lemma_idx[1:0]],
              queue_ok[lemma_idx[1:0]],
              queue_net[lemma_idx[1:0]],
              queue_mixed[lemma_idx[1:0]],
              queue_nobank[lemma_idx[1:0]]
          )) begin
        queue_ok_all = 1'b0;
      end
    end
  end

  wire [IDX_W-1:0] offer = next_win + IDX_W'(as_valid);
  logic [IDX_W-1:0] seg_done_q;
  wire [IDX_W-1:0] real_gap = (seg_done_q - 1'b1) - offer;
  wire [IDX_W-1:0] written_gap = seg_done_q - offer;
  wire [IDX_W-1:0] open_gap = next_win - fetched;
  logic [6:0] queued_windows;
  logic [2:0] release_idx;

  always_comb begin
    queued_windows = '0;
    for (int entry = 0; entry < 4; entry++) begin
      release_idx = queue_release_ptr + 3'(entry);
      if (3'(entry) < queue_release_count) begin
        queued_windows = queued_windows + 7'(queue_win_count[release_idx[1:0]]);
      end
    end
  end

  reg init_done;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      seg_done_q <= '0;
    end else begin
      init_done  <= 1'b1;
      seg_done_q <= seg_done;
    end
  end

  always @(posedge clk) begin
    if (init_done && rst_n && $past(rst_n)) begin
      // A window's bank only changes at the close of its batch by the fill-mark rule
      if ($past(as_valid && as_ready) && !$past(form)) begin
        fv_open_bank : assert (open_bank[$past(open_count[3:0])] == $past(as_bank));
      end
      if ($past(as_valid && as_ready) && $past(form)) begin
        fv_next_bank :
        assert ((open_bank[0] == $past(
            as_bank
        )) && (open_ok[0] == $past(
            as_ok
        )) && (open_count == 5'd1));
      end

      // The available count follows the writer one clock late. In this harness every segment is
      // real and complete one segment after its own, so the last ready window is one behind the writer.
      fv_avail_count : assert (avail_r == seg_done_q - 1'b1);

      // A window is offered exactly when its last real segment was complete one clock earlier, also
      // after the numbers wrap
      fv_win_offered : assert (win_avail == (real_gap != '0 && !real_gap[IDX_W-1]));

      // Assignment stays behind the writer and close to the released windows
      fv_next_behind : assert (!written_gap[IDX_W-1]);
      fv_release_size : assert (queue_release_count <= 3'd4);
      fv_next_near : assert (open_gap == IDX_W'(open_count) + IDX_W'(queued_windows));

      // The open batch never holds more than its size, and the queued records are consistent
      fv_open_size : assert (open_count <= COLS);
      fv_queue_records : assert (queue_ok_all);
      fv_queue_size : assert (queue_assign_count <= 3'd4);
    end
  end

endmodule

bind pkd_seq_batq pkd_seq_batq_bank_fv #(
    .COLS (COLS),
    .IDX_W(IDX_W),
    .WV_W (WV_W)
) u_pkd_seq_batq_bank_fv (
    .clk                (clk),
    .rst_n              (rst_n),
    .as_valid           (seq_as_valid),
    .as_ready           (seq_as_ready),
    .as_bank            (seq_as_bank),
    .as_ok              (seq_as_ok),
    .form               (seq_form),
    .open_count         (seq_open_count),
    .open_bank          (seq_open_bank),
    .open_ok            (seq_open_ok),
    .avail_r            (seq_avail_r),
    .seg_real           (seq_seg_real),
    .seg_done           (seq_seg_done),
    .next_win           (seq_next_win),
    .fetched            (seq_fetched),
    .win_avail          (seq_win_avail),
    .queue_release_ptr  (seq_queue_release_ptr),
    .queue_release_count(seq_queue_release_count),
    .queue_win_count    (seq_queue_win_count_mem),
    .queue_assign_ptr   (seq_queue_assign_ptr),
    .queue_assign_count (seq_queue_assign_count),
    .queue_bank         (seq_queue_bank_mem),
    .queue_ok           (seq_queue_ok_mem),
    .queue_net          (seq_queue_net_mem),
    .queue_mixed        (seq_queue_mixed_mem),
    .queue_nobank       (seq_queue_nobank_mem)
);

// Batch slot state, checked where it is kept
module pkd_seq_issue_bank_fv #(
    parameter integer JOB_W = 51,
    parameter integer WV_W  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic seq_job_valid,
    input logic [JOB_W-1:0] seq_job,
    input logic mxe_job_ready,
    input logic seq_byp_valid,
    input logic [JOB_W-1:0] seq_byp_job,
    input logic pp_done_valid,
    input logic [JOB_W-1:0] pp_done_job,
    input logic assign_now,
    input logic assign_to,
    input logic [1:0] slot_active,
    input logic [1:0] slot_net,
    input logic [1:0] slot_mixed,
    input logic [1:0] slot_nobank,
    input logic [1:0] slot_bypassed,
    input logic [WV_W-1:0] slot_bank[2],
    input logic [WV_W-1:0] slot_ok[2],
    input logic [2:0] slot_first_layers[2],
    input logic [3:0] slot_job_total[2],
    input logic [3:0] slot_job_next[2]
);

  `include "pkd_job.vh"

  function automatic logic record_ok(input logic [WV_W-1:0] bank, input logic [WV_W-1:0] ok,
                                     input logic net, input logic mixed, input logic nobank);
    logic [WV_W-1:0] on_net;
    logic [WV_W-1:0] on_other;
    begin
      on_net = ok & (net ? bank : ~bank);
      on_other = ok & (net ? ~bank : bank);
      record_ok = (nobank == (ok == '0)) && (nobank || (on_net != '0)) &&
          (mixed ? (on_other != '0) : (on_other == '0)) && !(mixed && nobank);
    end
  endfunction

  wire job_take = seq_job_valid && mxe_job_ready;
  wire job_slot = seq_job[PKD_JOB_SLOT_LSB];
  wire job_bank = seq_job[PKD_JOB_BANK_LSB];
  wire done_slot = pp_done_job[PKD_JOB_SLOT_LSB];
  wire [WV_W-1:0] job_mask = seq_job[PKD_JOB_WMASK_LSB+:WV_W];
  wire [WV_W-1:0] slot_on_bank = slot_ok[job_slot] &
      (job_bank ? slot_bank[job_slot] : ~slot_bank[job_slot]);

  // A slot closes only after its last job was taken or its bypass was accepted
  always @(*) begin
    assume (!pp_done_valid || slot_active[done_slot] &&
            (slot_nobank[done_slot] ? (slot_bypassed[done_slot] && !seq_byp_valid) :
             ((slot_job_next[done_slot] == slot_job_total[done_slot]) &&
              !(seq_job_valid && (job_slot == done_slot)))));
  end

  reg init_done;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= 1'b1;
  end

  always @(posedge clk) begin
    if (init_done && rst_n && $past(rst_n)) begin
      // A slot keeps the banks of its windows while it is active
      if (slot_active[0] && $past(slot_active[0]) && !$past(assign_now && !assign_to)) begin
        fv_slot0_stable :
        assert ((slot_bank[0] == $past(slot_bank[0])) && (slot_ok[0] == $past(slot_ok[0])));
      end
      if (slot_active[1] && $past(slot_active[1]) && !$past(assign_now && assign_to)) begin
        fv_slot1_stable :
        assert ((slot_bank[1] == $past(slot_bank[1])) && (slot_ok[1] == $past(slot_ok[1])));
      end

      // A job is for an active slot with windows on its bank
      if (job_take) begin
        fv_job_slot : assert (slot_active[job_slot] && !slot_nobank[job_slot]);
        fv_job_owned : assert (slot_on_bank != '0);
        if (seq_job[PKD_JOB_LAST_LSB]) begin
          fv_job_mask : assert ((job_mask & ~slot_on_bank) == '0);
        end
      end

      // Reach a mixed batch's second network
      fv_cover_mixed :
      cover (job_take && slot_mixed[job_slot] && seq_job[PKD_JOB_LAST_LSB] &&
             (job_bank != slot_net[job_slot]));

      // A batch without a bank closes only by a bypass
      if (seq_byp_valid) begin
        fv_byp_null : assert (slot_nobank[seq_byp_job[PKD_JOB_SLOT_LSB]]);
        fv_byp_held :
        assert (slot_active[seq_byp_job[PKD_JOB_SLOT_LSB]] &&
                slot_bypassed[seq_byp_job[PKD_JOB_SLOT_LSB]]);
      end

      // Relate the held job and the slot records to the windows they carry
      if (seq_job_valid) begin
        fv_held_slot : assert (slot_active[job_slot] && !slot_nobank[job_slot]);
        fv_held_net : assert (job_bank == slot_net[job_slot] || slot_mixed[job_slot]);
        fv_held_owned : assert (slot_on_bank != '0);
        if (seq_job[PKD_JOB_LAST_LSB]) begin
          fv_held_mask : assert ((job_mask & ~slot_on_bank) == '0);
        end
      end
      if (slot_active[0]) begin
        fv_slot0_record :
        assert (record_ok(slot_bank[0], slot_ok[0], slot_net[0], slot_mixed[0], slot_nobank[0]));
      end
      if (slot_active[1]) begin
        fv_slot1_record :
        assert (record_ok(slot_bank[1], slot_ok[1], slot_net[1], slot_mixed[1], slot_nobank[1]));
      end
      if (slot_active[0] && !slot_nobank[0]) begin
        fv_slot0_count :
        assert (slot_mixed[0] ? (slot_job_total[0] > {1'b0, slot_first_layers[0]}) :
                                (slot_job_total[0] == {1'b0, slot_first_layers[0]}));
      end
      if (slot_active[1] && !slot_nobank[1]) begin
        fv_slot1_count :
        assert (slot_mixed[1] ? (slot_job_total[1] > {1'b0, slot_first_layers[1]}) :
                                (slot_job_total[1] == {1'b0, slot_first_layers[1]}));
      end
    end
  end

endmodule

bind pkd_seq_issue pkd_seq_issue_bank_fv #(
    .WV_W(WV_W)
) u_pkd_seq_issue_bank_fv (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_job_valid    (seq_job_valid),
    .seq_job          (seq_job),
    .mxe_job_ready    (mxe_job_ready),
    .seq_byp_valid    (seq_byp_valid),
    .seq_byp_job      (seq_byp_job),
    .pp_done_valid    (pp_done_valid),
    .pp_done_job      (pp_done_job),
    .assign_now       (seq_assign),
    .assign_to        (seq_assign_to),
    .slot_active      (seq_slot_active),
    .slot_net         (seq_slot_net),
    .slot_mixed       (seq_slot_mixed),
    .slot_nobank      (seq_slot_nobank),
    .slot_bypassed    (seq_slot_bypassed),
    .slot_bank        (seq_slot_bank),
    .slot_ok          (seq_slot_ok),
    .slot_first_layers(seq_slot_first_layers),
    .slot_job_total   (seq_slot_job_total),
    .slot_job_next    (seq_slot_job_next)
);
