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
  // after its own. The count wraps. As in the sequencer, where the window records bound the windows
  // that wait for assignment, the writer stays less than REC_N segments ahead of the next window.
  reg [IDX_W-1:0] seg_done;
  reg input_done;
  reg seg_any;
  wire [IDX_W-1:0] seg_real = seg_any ? seg_done - 1'b1 : {IDX_W{1'b0}};
  wire [IDX_W-1:0] seg_ahead = seg_done - u_bat.seq_next_win;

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
  wire [IDX_W-1:0] seq_fetched;
  wire seq_tb_push;
  wire [4:0] seq_tb_wcnt;
  wire [WV_W-1:0] seq_tb_bank;
  wire [WV_W-1:0] seq_tb_ok;
  wire seq_kill_en;
  wire [IDX_W-1:0] seq_kill_from;
  wire [31:0] seq_win_issued;
  wire [2:0] seq_evt_fb_window;
  wire seq_evt_mixed_fb;
  wire seq_bat_busy;
  reg [PKD_JOB_W-1:0] done_job;

  always @(*) begin
    done_job = {PKD_JOB_W{1'b0}};
    done_job[PKD_JOB_SLOT_LSB] = done_slot;
    done_job[PKD_JOB_CLOSE_LSB] = 1'b1;
  end

  pkd_seq_bat #(
      .COLS      (COLS),
      .BANK_WORDS(BANK_WORDS),
      .IDX_W     (IDX_W)
  ) u_bat (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_clr          (1'b0),
      .geo_tail_seg     (5'd1),
      .geo_nseg         ({1'b0, 6'd16}),
      .geo_step         (6'd16),
      .cfg_batch        (5'd0),
      .cfg_fill_above   (fill_above),
      .spad_net_layers  (layers),
      .spad_net_desc    ({2 * 4 * 40{1'b0}} | {8{40'h00_0000_1008}}),
      .seq_seg_done     (seg_done),
      .seq_seg_real     (seg_real),
      .seq_wr_done      (input_done),
      .seq_in_lost      (1'b0),
      .seq_win_avail    (seq_win_avail),
      .seq_as_ready     (seq_as_ready),
      .seq_as_valid     (as_valid),
      .seq_as_bank      (as_bank_q),
      .seq_as_ok        (as_ok_q),
      .seq_as_prim      (as_prim_q),
      .seq_head_use     (2'b00),
      .seq_tb_ready     (1'b1),
      .seq_tb_push      (seq_tb_push),
      .seq_tb_wcnt      (seq_tb_wcnt),
      .seq_tb_bank      (seq_tb_bank),
      .seq_tb_ok        (seq_tb_ok),
      .seq_ps_valid     (seq_ps_valid),
      .seq_ps_slot      (seq_ps_slot),
      .seq_ps_wcnt      (seq_ps_wcnt),
      .seq_ps_idx       (seq_ps_idx),
      .seq_ps_take      (seq_ps_take),
      .seq_pass_done    (pass_done),
      .seq_pass_done_idx(pass_done_idx),
      .seq_fetched      (seq_fetched),
      .seq_tile_armed   (pass_done),
      .seq_job_valid    (seq_job_valid),
      .seq_job          (seq_job),
      .mxe_job_ready    (job_ready),
      .mxe_act_rd_en    (act_rd_en),
      .pp_done_valid    (done_valid),
      .pp_done_job      (done_job),
      .pp_obuf_busy     (obuf_busy),
      .seq_byp_valid    (seq_byp_valid),
      .seq_byp_job      (seq_byp_job),
      .pp_byp_ready     (byp_ready),
      .seq_kill_en      (seq_kill_en),
      .seq_kill_from    (seq_kill_from),
      .seq_bank_used    (seq_bank_used),
      .seq_win_issued   (seq_win_issued),
      .seq_evt_fb_window(seq_evt_fb_window),
      .seq_evt_mixed_fb (seq_evt_mixed_fb),
      .seq_bat_busy     (seq_bat_busy)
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
    // A slot closes only after its last job was taken or its bypass was accepted
    assume (!done_valid || u_bat.seq_act[done_slot] &&
            (u_bat.seq_snull[done_slot] ? (u_bat.seq_sbyp[done_slot] && !seq_byp_valid) :
             ((u_bat.seq_snext[done_slot] == u_bat.seq_stotal[done_slot]) &&
              !(seq_job_valid && (seq_job[PKD_JOB_SLOT_LSB] == done_slot)))));
  end

  reg [5:0] layers_q;
  always @(posedge clk) begin
    layers_q <= layers;
    if (init_done) begin
      assume (layers == layers_q);
    end
  end

  // A batch record is consistent when its network flags match the banks of its windows
  function automatic record_ok(input [WV_W-1:0] bank, input [WV_W-1:0] ok, input net, input mixed,
                               input null_batch);
    reg [WV_W-1:0] on_net;
    reg [WV_W-1:0] on_other;
    begin
      on_net = ok & (net ? bank : ~bank);
      on_other = ok & (net ? ~bank : bank);
      record_ok = (null_batch == (ok == {WV_W{1'b0}})) &&
          (null_batch || (on_net != {WV_W{1'b0}})) &&
          (mixed ? (on_other != {WV_W{1'b0}}) : (on_other == {WV_W{1'b0}})) &&
          !(mixed && null_batch);
    end
  endfunction

  // Every queued batch record is consistent
  reg queue_ok;
  reg [2:0] lemma_idx;
  integer lemma_entry;

  always @(*) begin
    queue_ok = 1'b1;
    for (lemma_entry = 0; lemma_entry < 4; lemma_entry = lemma_entry + 1) begin
      lemma_idx = u_bat.seq_bq_srd + lemma_entry[2:0];
      if ((lemma_entry[2:0] < u_bat.seq_bq_slag) && !record_ok(
              u_bat.seq_bq_bank[lemma_idx[1:0]],
              u_bat.seq_bq_ok[lemma_idx[1:0]],
              u_bat.seq_bq_net[lemma_idx[1:0]],
              u_bat.seq_bq_mixed[lemma_idx[1:0]],
              u_bat.seq_bq_null[lemma_idx[1:0]]
          )) begin
        queue_ok = 1'b0;
      end
    end
  end

  // Last window whose segments were complete in the clock before, -1 before the first one,
  // against the window after the assignment register
  reg  [IDX_W-1:0] avail_q;
  wire [IDX_W-1:0] offer = u_bat.seq_next_win + {{(IDX_W - 1) {1'b0}}, as_valid};
  wire [IDX_W-1:0] real_gap = avail_q - offer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= {IDX_W{1'b0}};
    end else begin
      avail_q <= seg_any ? seg_real : {IDX_W{1'b1}};
    end
  end

  // Bank of every window, as assigned, kept beside the design
  reg [WV_W-1:0] fv_bank[0:1];
  reg [WV_W-1:0] fv_ok[0:1];
  wire job_take = seq_job_valid && job_ready;
  wire job_slot = seq_job[PKD_JOB_SLOT_LSB];
  wire job_bank = seq_job[PKD_JOB_BANK_LSB];
  wire [WV_W-1:0] job_mask = seq_job[PKD_JOB_WMASK_LSB+:WV_W];
  wire [WV_W-1:0] slot_on_bank = u_bat.seq_sok[job_slot] &
      (job_bank ? u_bat.seq_sbank[job_slot] : ~u_bat.seq_sbank[job_slot]);

  always @(posedge clk) begin
    if (init_done && rst_n && $past(rst_n)) begin
      // A slot keeps the banks of its windows while it is active
      if (u_bat.seq_act[0] && $past(
              u_bat.seq_act[0]
          ) && !$past(
              u_bat.seq_assign && !u_bat.seq_assign_to
          )) begin
        fv_slot0_stable :
        assert ((u_bat.seq_sbank[0] == $past(
            u_bat.seq_sbank[0]
        )) && (u_bat.seq_sok[0] == $past(
            u_bat.seq_sok[0]
        )));
      end
      if (u_bat.seq_act[1] && $past(
              u_bat.seq_act[1]
          ) && !$past(
              u_bat.seq_assign && u_bat.seq_assign_to
          )) begin
        fv_slot1_stable :
        assert ((u_bat.seq_sbank[1] == $past(
            u_bat.seq_sbank[1]
        )) && (u_bat.seq_sok[1] == $past(
            u_bat.seq_sok[1]
        )));
      end

      // A job is for an active slot with windows on its bank, which the bank flags show in use
      if (job_take) begin
        fv_job_slot : assert (u_bat.seq_act[job_slot] && !u_bat.seq_snull[job_slot]);
        fv_job_used : assert (seq_bank_used[job_bank]);
        fv_job_owned : assert (slot_on_bank != {WV_W{1'b0}});
        if (seq_job[PKD_JOB_LAST_LSB]) begin
          fv_job_mask : assert ((job_mask & ~slot_on_bank) == {WV_W{1'b0}});
        end
      end

      // Reach a mixed batch's second network and a bypass close
      fv_cover_mixed :
      cover (job_take && u_bat.seq_smixed[job_slot] && seq_job[PKD_JOB_LAST_LSB] &&
                              (job_bank != u_bat.seq_snet[job_slot]));
      fv_cover_byp : cover (seq_byp_valid && byp_ready);

      // A batch without a bank closes only by a bypass with no window written
      if (seq_byp_valid) begin
        fv_byp_null :
        assert (u_bat.seq_snull[seq_byp_job[PKD_JOB_SLOT_LSB]] &&
                              (seq_byp_job[PKD_JOB_WMASK_LSB+:WV_W] == {WV_W{1'b0}}));
      end

      // A window's bank only changes at the close of its batch by the fill-mark rule
      if ($past(as_valid && seq_as_ready) && !$past(u_bat.seq_form)) begin
        fv_open_bank : assert (u_bat.seq_ob_bank[$past(u_bat.seq_ob_cnt[3:0])] == $past(as_bank_q));
      end
      if ($past(as_valid && seq_as_ready) && $past(u_bat.seq_form)) begin
        fv_next_bank :
        assert ((u_bat.seq_ob_bank[0] == $past(
            as_bank_q
        )) && (u_bat.seq_ob_ok[0] == $past(
            as_ok_q
        )) && (u_bat.seq_ob_cnt == 5'd1));
      end

      // A window is offered exactly when its last real segment was complete one clock earlier, also
      // after the numbers wrap
      fv_avail_count : assert (u_bat.seq_avail_r == avail_q);
      fv_win_offered : assert (seq_win_avail == (real_gap != {IDX_W{1'b0}} && !real_gap[IDX_W-1]));

      // The open batch never holds more than its size
      fv_open_size : assert (u_bat.seq_ob_cnt <= COLS);

      // Relate the held job and the batch records to the windows they carry
      if (seq_job_valid) begin
        fv_held_slot : assert (u_bat.seq_act[job_slot] && !u_bat.seq_snull[job_slot]);
        fv_held_net : assert (job_bank == u_bat.seq_snet[job_slot] || u_bat.seq_smixed[job_slot]);
        fv_held_owned : assert (slot_on_bank != {WV_W{1'b0}});
        if (seq_job[PKD_JOB_LAST_LSB]) begin
          fv_held_mask : assert ((job_mask & ~slot_on_bank) == {WV_W{1'b0}});
        end
      end
      if (u_bat.seq_act[0]) begin
        fv_slot0_record :
        assert (record_ok(
            u_bat.seq_sbank[0],
            u_bat.seq_sok[0],
            u_bat.seq_snet[0],
            u_bat.seq_smixed[0],
            u_bat.seq_snull[0]
        ));
      end
      if (u_bat.seq_act[1]) begin
        fv_slot1_record :
        assert (record_ok(
            u_bat.seq_sbank[1],
            u_bat.seq_sok[1],
            u_bat.seq_snet[1],
            u_bat.seq_smixed[1],
            u_bat.seq_snull[1]
        ));
      end
      fv_queue_records : assert (queue_ok);
      if (seq_byp_valid) begin
        fv_byp_held :
        assert (u_bat.seq_act[seq_byp_job[PKD_JOB_SLOT_LSB]] &&
                              u_bat.seq_sbyp[seq_byp_job[PKD_JOB_SLOT_LSB]]);
      end
      if (u_bat.seq_act[0] && !u_bat.seq_snull[0]) begin
        fv_slot0_count :
        assert (u_bat.seq_smixed[0] ?
            (u_bat.seq_stotal[0] > {1'b0, u_bat.seq_sla[0]}) :
            (u_bat.seq_stotal[0] == {1'b0, u_bat.seq_sla[0]}));
      end
      if (u_bat.seq_act[1] && !u_bat.seq_snull[1]) begin
        fv_slot1_count :
        assert (u_bat.seq_smixed[1] ?
            (u_bat.seq_stotal[1] > {1'b0, u_bat.seq_sla[1]}) :
            (u_bat.seq_stotal[1] == {1'b0, u_bat.seq_sla[1]}));
      end
      fv_queue_size : assert (u_bat.seq_bq_slag <= 3'd4);
    end
  end

endmodule
