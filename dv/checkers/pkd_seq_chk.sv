// Sequencer checkers

// Sequencer ports
module pkd_seq_chk #(
    parameter integer LANES = 4,
    parameter integer JOB_W = 51
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] frame_len,
    input logic seq_job_valid,
    input logic [JOB_W-1:0] seq_job,
    input logic mxe_job_ready,
    input logic [1:0] pp_obuf_busy,
    input logic [$clog2(LANES+1)-1:0] tag_cnt,
    input logic [$clog2(LANES+1)-1:0] tag_pop,
    input logic [LANES-1:0] tag_fstart,
    input logic [LANES-1:0] tag_flast,
    input logic [1:0] bank_valid,
    input logic [1:0] bank_free,
    input logic [1:0] load_req,
    input logic [5:0] net_layers,
    input logic [2*4*40-1:0] net_desc,
    input logic act_rd_en,
    input logic queue_valid,
    input logic [1:0] out_wait,
    input logic seq_idle,
    input logic mx_busy,
    input logic cmt,
    input logic clr,
    input logic clr_own,
    input logic in_busy,
    input logic core_busy
);

  `include "pkd_job.vh"

  // The idle flag falls only when a lock episode or a memory-sourced run takes the input
  a_idle_kept :
  assert property (@(posedge clk) disable iff (!rst_n) seq_idle && !mx_busy |=> seq_idle)
  else $error("pkd_seq_chk: idle flag fell with no episode or run started");

  // A SEQ commit arrives only in the clock after the idle flag is set
  a_cmt_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmt |-> $past(seq_idle))
  else $error("pkd_seq_chk: SEQ commit while the sequencer was not idle");

  // The clear that ends the settling after a commit or reset never lands under a live episode, a
  // word of the stream or a window
  a_cmt_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clr && !clr_own |-> !in_busy && !core_busy)
  else $error("pkd_seq_chk: settle clear of a SEQ commit under a running episode");

  // Job handshake holds its descriptor
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_job_valid && !mxe_job_ready |=> seq_job_valid && $stable(
      seq_job
  ))
  else $error("pkd_seq_chk: job changed before it was taken");

  // A last-layer job never targets an output-buffer slot still in use
  wire job_take = seq_job_valid && mxe_job_ready;
  wire job_slot = seq_job[PKD_JOB_SLOT_LSB];
  a_obuf_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_take && seq_job[PKD_JOB_LAST_LSB] |-> !pp_obuf_busy[job_slot])
  else $error("pkd_seq_chk: last-layer job into a busy output slot");

  // A job reads only a valid bank
  a_job_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_take |-> bank_valid[seq_job[PKD_JOB_BANK_LSB]])
  else $error("pkd_seq_chk: job issued on an invalid bank");

  // A job's bank is held from loads while the job runs
  a_job_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_take |-> !bank_free[seq_job[PKD_JOB_BANK_LSB]])
  else $error("pkd_seq_chk: job issued on a bank that is marked free for a load");

  // Tag queue handshake
  a_tag_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pop <= tag_cnt)
  else $error("pkd_seq_chk: more tags popped than offered");

  // Every frame leaves with exactly its length in symbols
  int frame_count;
  int frame_next;
  logic in_frame;
  logic [15:0] frame_len_seen;
  logic count_ok;

  always_comb begin
    frame_next = frame_count;
    count_ok   = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < tag_pop) begin
        if (tag_fstart[lane]) begin
          frame_next = 0;
        end
        frame_next = frame_next + 1;
        if (tag_flast[lane] && (frame_next != frame_len_seen) && in_frame) begin
          count_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count <= 0;
      in_frame <= 1'b0;
      frame_len_seen <= '0;
    end else begin
      frame_count <= frame_next;
      if ((tag_pop != 0) && (tag_fstart & ((1 << tag_pop) - 1)) != 0) begin
        in_frame <= 1'b1;
        frame_len_seen <= frame_len;
      end
    end
  end

  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("pkd_seq_chk: frame left with the wrong symbol count");

  // Steps of one batch on a bank's network, the sum of its layers' K
  function automatic int net_steps(input int bank);
    int layers;
    int steps;
    layers = int'(net_layers[3*bank+:3]);
    if (layers == 0) layers = 1;
    steps = 0;
    for (int layer = 0; layer < 4; layer++) begin
      if (layer < layers) steps += int'(net_desc[160*bank+40*layer+:7]);
    end
    return steps;
  endfunction

  // Rows of the last layer of a bank's network
  function automatic int net_last_rows(input int bank);
    int layers;
    layers = int'(net_layers[3*bank+:3]);
    if (layers == 0) layers = 1;
    return int'(net_desc[160*bank+40*(layers-1)+8+:6]);
  endfunction

  // Clock steps of one batch on a bank's network. A layer counts K plus half of the clocks, rounded
  // up, by which the wait R of its slot after its last step exceeds K, because with a backlog two
  // batches spend K + max(K, R) clocks on it. A hidden reader steps PKD_MXE_HID_TURN clocks after the
  // last step, the engine spaces the last steps of two jobs by the rows of the first, and after a
  // closing job the last row is written N + 12 clocks after the last step and the slot's next batch
  // steps five clocks later.
  localparam int HID_WAIT_CLOCKS = PKD_MXE_HID_TURN - 1;
  localparam int CLOSE_WAIT_CLOCKS = 16;

  function automatic int net_clock_steps(input int bank);
    int layers;
    int steps;
    int k;
    int n;
    int r;
    layers = int'(net_layers[3*bank+:3]);
    if (layers == 0) layers = 1;
    steps = 0;
    for (int layer = 0; layer < 4; layer++) begin
      if (layer < layers) begin
        k = int'(net_desc[160*bank+40*layer+:7]);
        n = int'(net_desc[160*bank+40*layer+8+:6]);
        if (layer == layers - 1) r = n + CLOSE_WAIT_CLOCKS;
        else r = (n > HID_WAIT_CLOCKS) ? n : HID_WAIT_CLOCKS;
        steps += (r > k) ? k + (r - k + 1) / 2 : k;
      end
    end
    return steps;
  endfunction

  // A clock in which the engine takes no step, no job is offered and the sequencer waits for windows
  // or for a free output-buffer slot lengthens the wait by one clock. Every other clock counts
  // against the bound in clocks.
  wire load_excused = !act_rd_en && !seq_job_valid && (!queue_valid || (|out_wait));

  // A bank-load wait has at most nine batches' steps, four closes per slot and the fifth batch of the
  // slot that closes its fourth first. A batch runs both networks when both banks were valid, and
  // the bound in clocks takes the clock steps of each layer in place of its K.
  logic [1:0] load_req_q;
  logic [1:0] load_wait;
  int load_clocks[2];
  int load_steps[2];
  int load_limit[2];
  int load_counted[2];
  int load_clock_limit[2];
  int load_longest;
  int load_longest_steps;
  int load_waits;
  int load_longest_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_req_q <= 2'b00;
      load_wait <= 2'b00;
      for (int bank = 0; bank < 2; bank++) begin
        load_clocks[bank] <= 0;
        load_steps[bank]  <= 0;
        load_limit[bank]  <= 0;
        load_counted[bank] <= 0;
        load_clock_limit[bank] <= 0;
      end
    end else begin
      load_req_q <= load_req;
      for (int bank = 0; bank < 2; bank++) begin
        if (load_req[bank] && !load_req_q[bank] && !bank_free[bank]) begin
          load_wait[bank]   <= 1'b1;
          load_clocks[bank] <= 1;
          load_steps[bank]  <= 0;
          load_limit[bank]  <= 9 * ((bank_valid[0] ? net_steps(0) : 0) +
                                    (bank_valid[1] ? net_steps(1) : 0));
          load_counted[bank] <= 1;
          load_clock_limit[bank] <= 9 * ((bank_valid[0] ? net_clock_steps(0) : 0) +
                                         (bank_valid[1] ? net_clock_steps(1) : 0)) + 14 +
              ((bank_valid[0] && (net_last_rows(0) > net_last_rows(1) || !bank_valid[1])) ?
               net_last_rows(0) : (bank_valid[1] ? net_last_rows(1) : 0));
        end else if (load_wait[bank]) begin
          load_clocks[bank] <= load_clocks[bank] + 1;
          load_steps[bank]  <= load_steps[bank] + int'(act_rd_en);
          load_counted[bank] <= load_counted[bank] + int'(!load_excused);
          if (bank_free[bank] || !load_req[bank]) load_wait[bank] <= 1'b0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_load
    a_load_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
                     load_wait[bank] && bank_free[bank] |-> load_steps[bank] <= load_limit[bank])
    else
      $error(
          "pkd_seq_chk: bank %0d load wait of %0d clocks ran %0d engine steps, bound %0d",
          bank,
          load_clocks[bank],
          load_steps[bank],
          load_limit[bank]
      );

    a_load_wait_clocks :
    assert property (@(posedge clk) disable iff (!rst_n)
                     load_wait[bank] && bank_free[bank] |->
                     load_counted[bank] <= load_clock_limit[bank])
    else
      $error(
          "pkd_seq_chk: bank %0d load wait of %0d clocks counted %0d clocks, bound %0d",
          bank,
          load_clocks[bank],
          load_counted[bank],
          load_clock_limit[bank]
      );
  end

  // Report the longest wait of the run
  initial begin
    load_longest = 0;
    load_longest_steps = 0;
    load_longest_counted = 0;
    load_waits = 0;
  end

  always @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      if (rst_n && load_wait[bank] && bank_free[bank]) begin
        load_waits <= load_waits + 1;
        if (load_clocks[bank] > load_longest) begin
          load_longest <= load_clocks[bank];
          load_longest_steps <= load_steps[bank];
          load_longest_counted <= load_counted[bank];
        end
      end
    end
  end

  final begin
    if (load_waits != 0) begin
      $display("pkd_seq_chk: %0d bank-load waits, longest %0d clocks with %0d engine steps and %0d %s",
               load_waits, load_longest, load_longest_steps, load_longest_counted,
               "clocks counted against the bound");
    end
  end

endmodule

bind pkd_seq pkd_seq_chk #(
    .LANES(LANES)
) u_pkd_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_len    (reg_fsc_cfg[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W]),
    .seq_job_valid(seq_job_valid),
    .seq_job      (seq_job),
    .mxe_job_ready(mxe_job_ready),
    .pp_obuf_busy (pp_obuf_busy),
    .tag_cnt      (seq_tag_cnt),
    .tag_pop      (pp_tag_pop),
    .tag_fstart   (seq_tag_fstart),
    .tag_flast    (seq_tag_flast),
    .bank_valid   (spad_bank_valid),
    .bank_free    (seq_bank_free),
    .load_req     (spad_load_req_bank),
    .net_layers   (spad_net_layers),
    .net_desc     (spad_net_desc),
    .act_rd_en    (mxe_act_rd_en),
    .queue_valid  (u_sched.u_issue.seq_queue_valid),
    .out_wait     (u_sched.u_issue.seq_out_wait),
    .seq_idle     (seq_idle),
    .mx_busy      (seq_mx_busy),
    .cmt          (reg_cmt_seq),
    .clr          (seq_clr),
    .clr_own      (seq_clr_own),
    .in_busy      (u_front.seq_in_busy),
    .core_busy    (seq_core_busy)
);

// Symbol queue of the input stage
module pkd_seq_in_chk (
    input logic clk,
    input logic rst_n,
    input logic in_ovf
);

  a_in_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ovf)
  else $error("pkd_seq_in_chk: symbol queue overflow");

endmodule

bind pkd_seq_in pkd_seq_in_chk u_pkd_seq_in_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .in_ovf(seq_in_ovf)
);

// Store writer, ring occupancy stays inside the ring
module pkd_seq_wr_chk #(
    parameter integer IDX_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic wr_word,
    input logic wr_first,
    input logic wr_full,
    input logic [IDX_W-1:0] wr_occ,
    input logic [10:0] nseg
);

  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_word && wr_first && !wr_full |-> (wr_occ < {5'd0, nseg}))
  else $error("pkd_seq_wr_chk: segment written into a slot still in use");

endmodule

bind pkd_seq_wr pkd_seq_wr_chk #(
    .IDX_W(IDX_W)
) u_pkd_seq_wr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_word (seq_word),
    .wr_first(seq_seg_first),
    .wr_full (seq_full),
    .wr_occ  (seq_occ),
    .nseg    ({{(11 - $bits(geo_nseg)) {1'b0}}, geo_nseg})
);

// Bank choice, window banks and the metric queue
module pkd_seq_fb_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_valid,
    input logic [1:0] load_req,
    input logic take_now,
    input logic take_bank,
    input logic fb_ovf
);

  a_bank_usable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_now |-> bank_valid[take_bank] && !load_req[take_bank])
  else $error("pkd_seq_fb_chk: window assigned to an invalid bank or one under load");

  a_metric_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !fb_ovf)
  else $error("pkd_seq_fb_chk: window metric queue overflow");

endmodule

bind pkd_seq_fb pkd_seq_fb_chk u_pkd_seq_fb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .bank_valid(spad_bank_valid),
    .load_req  (spad_load_req_bank),
    .take_now  (seq_take_now),
    .take_bank (seq_take_bank),
    .fb_ovf    (seq_fb_ovf)
);

// Batch former, batch queue and pass order
module pkd_seq_batq_chk #(
    parameter integer IDX_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic [IDX_W-1:0] fetched,
    input logic [IDX_W-1:0] seg_done,
    input logic form,
    input logic [IDX_W-1:0] form_w0,
    input logic [4:0] form_wcnt,
    input logic form_force,
    input logic form_fb_bank,
    input logic [15:0] form_ok,
    input logic as_valid,
    input logic as_bank,
    input logic as_ok,
    input logic [IDX_W-1:0] as_win,
    input logic tb_push,
    input logic [4:0] tb_wcnt,
    input logic [15:0] tb_bank,
    input logic [15:0] tb_ok,
    input logic [2:0] order_wr,
    input logic [2:0] order_rd
);

  // Window and segment numbers wrap, so only the sign of their difference counts
  logic [IDX_W-1:0] fetch_lead;
  assign fetch_lead = seg_done - fetched;

  a_fetch :
  assert property (@(posedge clk) disable iff (!rst_n || clr) !fetch_lead[IDX_W-1])
  else $error("pkd_seq_batq_chk: a window was fetched before its segments were written");

  // Batches are consecutive windows
  logic [IDX_W-1:0] next_w0;
  logic [IDX_W-1:0] push_w0;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_w0 <= '0;
      push_w0 <= '0;
    end else if (clr) begin
      next_w0 <= '0;
    end else if (form) begin
      next_w0 <= form_w0 + form_wcnt;
      push_w0 <= form_w0;
    end
  end

  a_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || clr) form |-> (form_w0 == next_w0))
  else $error("pkd_seq_batq_chk: batch does not continue the window sequence");

  // A batch leaves with the banks of its windows' assignment, or the fill-mark bank
  localparam int WIN_N = (IDX_W < 12) ? (1 << IDX_W) : 4096;
  logic win_bank_mem[WIN_N];
  logic win_ok_mem  [WIN_N];
  logic push_ok;
  always_ff @(posedge clk) begin
    if (as_valid) begin
      win_bank_mem[as_win%WIN_N] <= as_bank;
      win_ok_mem[as_win%WIN_N]   <= as_ok;
    end
    if (form && form_force) begin
      for (int k = 0; k < 16; k++) begin
        if (k < form_wcnt && form_ok[k]) win_bank_mem[IDX_W'(form_w0+k)%WIN_N] <= form_fb_bank;
      end
    end
  end

  always_comb begin
    push_ok = 1'b1;
    for (int k = 0; k < 16; k++) begin
      if (k < tb_wcnt) begin
        if (tb_ok[k] != win_ok_mem[IDX_W'(push_w0+k)%WIN_N]) push_ok = 1'b0;
        if (tb_ok[k] && (tb_bank[k] != win_bank_mem[IDX_W'(push_w0+k)%WIN_N])) push_ok = 1'b0;
      end
    end
  end

  a_batch_banks :
  assert property (@(posedge clk) disable iff (!rst_n || clr) tb_push |-> push_ok)
  else $error("pkd_seq_batq_chk: batch left with other banks than its windows were assigned");

  a_pass_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) (order_wr - order_rd) <= 3'd4)
  else $error("pkd_seq_batq_chk: pass order queue overflow");

endmodule

bind pkd_seq_batq pkd_seq_batq_chk #(
    .IDX_W(IDX_W)
) u_pkd_seq_batq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clr         (seq_clr),
    .fetched     (seq_fetched),
    .seg_done    (seq_seg_done),
    .form        (seq_form),
    .form_w0     (seq_open_first_win),
    .form_wcnt   (seq_open_count),
    .form_force  (form_force),
    .form_fb_bank(form_fb_bank),
    .form_ok     (seq_open_ok),
    .as_valid    (seq_as_valid),
    .as_bank     (seq_as_bank),
    .as_ok       (seq_as_ok),
    .as_win      (seq_next_win),
    .tb_push     (seq_tb_push),
    .tb_wcnt     (seq_tb_wcnt),
    .tb_bank     (seq_tb_bank),
    .tb_ok       (seq_tb_ok),
    .order_wr    (seq_order_wr_ptr),
    .order_rd    (seq_order_rd_ptr)
);

// Job issue and hidden turn-around
module pkd_seq_issue_chk #(
    parameter integer JOB_W = 51
) (
    input logic clk,
    input logic rst_n,
    input logic seq_job_valid,
    input logic [JOB_W-1:0] seq_job,
    input logic mxe_job_ready,
    input logic step_last,
    input logic step_slot,
    input logic step_job_last
);

  `include "pkd_job.vh"

  // A hidden-reading job is taken at least 12 clocks after the last step that fills it
  wire job_take = seq_job_valid && mxe_job_ready;
  wire job_slot = seq_job[PKD_JOB_SLOT_LSB];
  int  cyc;
  int  hid_last[2];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc <= 0;
      hid_last[0] <= -100;
      hid_last[1] <= -100;
    end else begin
      cyc <= cyc + 1;
      if (step_last && !step_job_last) begin
        hid_last[step_slot] <= cyc;
      end
    end
  end

  a_hid_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_take && seq_job[PKD_JOB_SRC_HID_LSB] |->
                   (cyc - hid_last[job_slot] >= PKD_MXE_HID_TURN - 2))
  else $error("pkd_seq_issue_chk: hidden job taken before its input rows are written");

endmodule

bind pkd_seq_issue pkd_seq_issue_chk u_pkd_seq_issue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_job_valid(seq_job_valid),
    .seq_job      (seq_job),
    .mxe_job_ready(mxe_job_ready),
    .step_last    (seq_step_last),
    .step_slot    (seq_taken_slot[seq_taken_head]),
    .step_job_last(seq_taken_last[seq_taken_head])
);

// Tile arming against the tile fetch
module pkd_seq_arm_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] armed_cnt,
    input logic [2:0] first_cnt,
    input logic [2:0] fetched_tiles,
    input logic [2:0] started_tiles
);

  wire [2:0] waiting_passes = armed_cnt - first_cnt;
  wire [2:0] tiles_ahead = fetched_tiles - started_tiles;

  // Every armed pass whose first-layer job has not issued holds its tile 0 in a buffer entry that
  // the engine has not started. The fetch runs at most two tiles ahead of the engine, which at K1 of
  // 4 (one tile a pass) lets two passes wait armed.
  a_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   waiting_passes <= tiles_ahead && tiles_ahead <= 3'd2)
  else
    $error(
        "pkd_seq_arm_chk: %0d armed passes wait for their jobs, fetch %0d tiles ahead of the engine",
        waiting_passes,
        tiles_ahead
    );

endmodule

bind pkd_seq pkd_seq_arm_chk u_pkd_seq_arm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .armed_cnt    (u_sched.u_issue.seq_armed_count),
    .first_cnt    (u_sched.u_issue.seq_first_job_count),
    .fetched_tiles(u_store.u_tile.seq_ftile),
    .started_tiles(u_store.u_tile.seq_cstart)
);

// Tag queue, record queue and the bank each window leaves with
module pkd_seq_tag_chk #(
    parameter integer IDX_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic rec_ovf,
    input logic [4:0] oq_cnt,
    input logic tb_push,
    input logic [4:0] tb_wcnt,
    input logic [15:0] tb_bank,
    input logic [15:0] tb_ok,
    input logic win_end,
    input logic [IDX_W-1:0] win_idx,
    input logic win_bank,
    input logic win_ok,
    input logic win_killed
);

  a_rec_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_ovf)
  else $error("pkd_seq_tag_chk: window record queue overflow");

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) oq_cnt <= 5'd16)
  else $error("pkd_seq_tag_chk: tag queue overflow");

  // Batches arrive in window order from window 0 after every restart
  localparam int WIN_N = (IDX_W < 12) ? (1 << IDX_W) : 4096;
  logic win_bank_mem[WIN_N];
  logic win_ok_mem  [WIN_N];
  logic [IDX_W-1:0] batch_w0;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_w0 <= '0;
    end else if (clr) begin
      batch_w0 <= '0;
    end else if (tb_push) begin
      batch_w0 <= batch_w0 + IDX_W'(tb_wcnt);
    end
  end

  always_ff @(posedge clk) begin
    if (tb_push && !clr) begin
      for (int k = 0; k < 16; k++) begin
        if (k < tb_wcnt) begin
          win_bank_mem[IDX_W'(batch_w0+k)%WIN_N] <= tb_bank[k];
          win_ok_mem[IDX_W'(batch_w0+k)%WIN_N]   <= tb_ok[k];
        end
      end
    end
  end

  a_win_bank :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
                   win_end && !win_killed && win_ok_mem[win_idx%WIN_N] |->
                   win_ok && (win_bank == win_bank_mem[win_idx%WIN_N]))
  else $error("pkd_seq_tag_chk: window left with another bank than its batch gave it");

  a_win_nobank :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
                   win_end && !win_ok_mem[win_idx%WIN_N] |-> !win_ok)
  else $error("pkd_seq_tag_chk: window without a bank left with one");

endmodule

bind pkd_seq_tag pkd_seq_tag_chk #(
    .IDX_W(IDX_W)
) u_pkd_seq_tag_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clr       (seq_clr),
    .rec_ovf   (seq_rec_ovf),
    .oq_cnt    (seq_oq_cnt),
    .tb_push   (seq_tb_push),
    .tb_wcnt   (seq_tb_wcnt),
    .tb_bank   (seq_tb_bank),
    .tb_ok     (seq_tb_ok),
    .win_end   (seq_win_end),
    .win_idx   (seq_win),
    .win_bank  (win_bank),
    .win_ok    (win_ok),
    .win_killed(seq_killed)
);

// Run-length record queue, windows leave once each and in order
module pkd_seq_rlq_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic head_valid,
    input logic [WIDTH-1:0] head_data,
    input logic take,
    input logic ovf
);

  logic [WIDTH-1:0] model[$];
  logic take_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else if (clr) begin
      model.delete();
    end else begin
      if (take && model.size() != 0) void'(model.pop_front());
      if (push) model.push_back(push_data);
    end
  end

  always_comb begin
    take_ok = model.size() != 0 && head_data == model[0];
  end

  a_rlq_ovf :
  assert property (@(posedge clk) disable iff (!rst_n) !ovf)
  else $error("pkd_seq_rlq_chk: record queue overflow");

  a_rlq_take :
  assert property (@(posedge clk) disable iff (!rst_n || clr) take |-> head_valid && take_ok)
  else $error("pkd_seq_rlq_chk: window taken out of order or from an empty queue");

  a_rlq_head :
  assert property (@(posedge clk) disable iff (!rst_n || clr) head_valid |-> model.size() != 0)
  else $error("pkd_seq_rlq_chk: head window with no window pushed");

endmodule

bind pkd_seq_rlq pkd_seq_rlq_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_pkd_seq_rlq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clr       (seq_clr),
    .push      (rlq_push),
    .push_data (rlq_push_data),
    .head_valid(rlq_head_valid),
    .head_data (rlq_head_data),
    .take      (rlq_take),
    .ovf       (rlq_ovf)
);

// Record queue room, reserved entries and frame budgets
module pkd_seq_room_chk #(
    parameter integer REC_DEPTH = 1024,
    parameter integer ROOM_W = 12,
    parameter integer BQ_AW = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic admit,
    input logic frame_out,
    input logic charged,
    input logic [ROOM_W-1:0] used_next,
    input logic [ROOM_W-1:0] bq_head,
    input logic [BQ_AW:0] bq_cnt,
    input logic [ROOM_W-1:0] reserved,
    input logic [ROOM_W-1:0] admit_n,
    input logic [ROOM_W-1:0] release_n,
    input logic [4:0] frames,
    input logic fold,
    input logic [$clog2(REC_DEPTH):0] tag_entries,
    input logic [$clog2(REC_DEPTH):0] metric_entries
);

  a_room_budget :
  assert property (@(posedge clk) disable iff (!rst_n || clr) charged |-> used_next <= bq_head)
  else $error("pkd_seq_room_chk: a frame took more pattern entries than its budget");

  a_room_bq :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      admit |-> bq_cnt < (1 << BQ_AW))
  else $error("pkd_seq_room_chk: frame admitted into a full budget queue");

  a_room_release :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      ({1'b0, reserved} + {1'b0, admit_n}) >= {1'b0, release_n})
  else $error("pkd_seq_room_chk: more entries released than reserved");

  a_room_frames :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      !(frame_out && frames == 5'd0 && !admit) && !(admit && frames >= 5'd16))
  else $error("pkd_seq_room_chk: frames in flight %0d out of range, admit %0d, out %0d", frames, admit,
              frame_out);

  c_room_fold :
  cover property (@(posedge clk) disable iff (!rst_n || clr) fold);

  // Reserved and held entries together never exceed the tag queue
  a_room_fit :
  assert property (@(posedge clk) disable iff (!rst_n || clr)
      int'(tag_entries) + int'(reserved) <= REC_DEPTH && int'(metric_entries) <= REC_DEPTH)
  else $error("pkd_seq_room_chk: record queue entries and reservations exceed the queue");

endmodule

bind pkd_seq_room pkd_seq_room_chk #(
    .REC_DEPTH(REC_DEPTH),
    .ROOM_W   (ROOM_W),
    .BQ_AW    (BQ_AW)
) u_pkd_seq_room_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clr           (seq_clr),
    .admit         (seq_in_admit),
    .frame_out     (seq_frame_out),
    .charged       (era_charged),
    .used_next     (used_next),
    .bq_head       (bq_head),
    .bq_cnt        (seq_bq_cnt),
    .reserved      (seq_reserved),
    .admit_n       (admit_n),
    .release_n     (release_n),
    .frames        (seq_frames),
    .fold          (seq_rec_fold),
    .tag_entries   (seq_tag_entries),
    .metric_entries(seq_metric_entries)
);

// Formal proof properties, slip repair stage
// Every entry pushed into the symbol queue leaves once and in order. In lock each symbol pushes one
// entry, a skip two and an insert none. A skip at frame position 0 after a complete frame pushes only
// its symbol, because its missing symbol belonged to a dropped frame. An item of a dropped frame
// (slip code 3) pushes nothing, except one placeholder when the frame before it is short.
module pkd_seq_in_fv_chk #(
    parameter integer SYM_IN  = 2,
    parameter integer PUSH_N  = 4,
    parameter integer PUSH_W  = 3,
    parameter integer ENTRY_W = 44
) (
    input logic clk,
    input logic rst_n,
    input logic [PUSH_W-1:0] push_n,
    input logic [ENTRY_W*PUSH_N-1:0] push,
    input logic wd_valid,
    input logic [63:0] wd_data,
    input logic [3:0] wd_tag,
    input logic [3:0] wd_mark,
    input logic [1:0] state,
    input logic lock_s2,
    input logic skip,
    input logic skip_next,
    input logic [SYM_IN-1:0] sym_vld,
    input logic [2*SYM_IN-1:0] sym_slip,
    input logic [SYM_IN-1:0] sym_pos0,
    input logic [15:0] frame_len,
    input logic [15:0] frame_last,
    input logic flush
);

  `include "pkd_defs.vh"

  localparam logic [1:0] ST_WAIT = 2'd0;
  localparam logic [1:0] ST_RUN = 2'd1;
  localparam logic [1:0] ST_END = 2'd3;
  localparam integer E_FS = 42;
  localparam integer E_FL = 43;

  logic [35:0] fv_queue[$];
  logic [35:0] fv_out_0;
  logic [35:0] fv_out_1;
  logic fv_pop_ok;
  int fv_expect_n;
  int fv_pos;
  int fv_len;
  int fv_pos_next;
  int fv_len_next;
  int fv_sym_n;

  assign fv_out_0 = {wd_mark[1], wd_mark[0], wd_tag[1:0], wd_data[31:0]};
  assign fv_out_1 = {wd_mark[3], wd_mark[2], wd_tag[3:2], wd_data[63:32]};

  always_comb begin
    fv_pop_ok   = fv_queue.size() >= 2 && fv_queue[0] == fv_out_0 && fv_queue[1] == fv_out_1;
    fv_expect_n = 0;
    fv_pos_next = fv_pos;
    fv_len_next = fv_len;
    for (int sym = 0; sym < SYM_IN; sym++) begin
      if (sym_vld[sym]) begin
        case (sym_slip[2*sym+:2])
          PKD_SLIP_INSERT: fv_sym_n = 0;
          PKD_SLIP_SKIP: fv_sym_n = (sym_pos0[sym] && fv_pos_next == 0) ? 1 : 2;
          PKD_SLIP_DROP: fv_sym_n = (fv_pos_next != 0) ? 1 : 0;
          default: fv_sym_n = 1;
        endcase
        fv_expect_n += fv_sym_n;

        // Advance the frame position by the entries of this symbol
        for (int k = 0; k < fv_sym_n; k++) begin
          if (fv_pos_next == 0) fv_len_next = int'(frame_len);
          fv_pos_next = (fv_pos_next == fv_len_next - 1) ? 0 : fv_pos_next + 1;
        end
      end
    end
  end

  // Track the frame position, restarted at the first frame of each episode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_pos <= 0;
      fv_len <= 0;
    end else if (state == ST_RUN && lock_s2 && !skip && !skip_next) begin
      fv_pos <= fv_pos_next;
      fv_len <= fv_len_next;
    end else begin
      fv_pos <= int'(push_n);
      fv_len <= int'(frame_len);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_queue.delete();
    end else begin
      if (wd_valid && fv_queue.size() >= 2) begin
        void'(fv_queue.pop_front());
        void'(fv_queue.pop_front());
      end
      for (int slot = 0; slot < PUSH_N; slot++) begin
        if (slot < int'(push_n)) fv_queue.push_back(push[ENTRY_W*slot+:36]);
      end
      // An abandoned episode empties the queue
      if (flush) fv_queue.delete();
    end
  end

  fv_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) wd_valid |-> fv_pop_ok)
  else $error("symbol word differs from the entries pushed in order");

  fv_repair_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_RUN && lock_s2 && !skip && !skip_next && !flush |-> int'(push_n) == fv_expect_n)
  else $error("repair pushed %0d entries where the slips give %0d", push_n, fv_expect_n);

  // Every frame pushed holds its length in entries, the first and the last marked, and the frame
  // open at loss of lock is complete when the repair ends. An abandoned episode starts over.
  int fv_frame_at;
  int fv_frame_at_next;
  int fv_frame_end;
  int fv_frame_end_next;
  logic fv_flags_ok;
  logic [ENTRY_W-1:0] fv_entry;

  always_comb begin
    fv_frame_at_next = fv_frame_at;
    fv_frame_end_next = fv_frame_end;
    fv_flags_ok = 1'b1;
    for (int slot = 0; slot < PUSH_N; slot++) begin
      if (slot < int'(push_n)) begin
        fv_entry = push[ENTRY_W*slot+:ENTRY_W];
        if (fv_frame_at_next == 0) fv_frame_end_next = int'(frame_last);
        fv_flags_ok = fv_flags_ok && (fv_entry[E_FS] == (fv_frame_at_next == 0)) &&
            (fv_entry[E_FL] == (fv_frame_at_next == fv_frame_end_next));
        fv_frame_at_next = (fv_frame_at_next == fv_frame_end_next) ? 0 : fv_frame_at_next + 1;
      end
    end
    if (flush) fv_frame_at_next = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_frame_at  <= 0;
      fv_frame_end <= 0;
    end else begin
      fv_frame_at  <= fv_frame_at_next;
      fv_frame_end <= fv_frame_end_next;
    end
  end

  fv_frame_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    fv_flags_ok && ((state != ST_WAIT && state != ST_END) || fv_frame_at == 0))
  else $error("frame flags out of step, %0d entries of a frame of %0d pushed", fv_frame_at,
              fv_frame_end + 1);

endmodule

bind pkd_seq_in pkd_seq_in_fv_chk #(
    .SYM_IN (SYM_IN),
    .PUSH_N (PUSH_N),
    .PUSH_W (PUSH_W),
    .ENTRY_W(E_W)
) u_pkd_seq_in_fv_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push_n   (rep_n),
    .push     (rep_push),
    .wd_valid (seq_in_wd_valid),
    .wd_data  (seq_in_wd_data),
    .wd_tag   (seq_in_wd_tag),
    .wd_mark  (seq_in_wd_mark),
    .state    (seq_state),
    .lock_s2  (seq_lock_s2),
    .skip     (seq_skip),
    .skip_next(rep_skip),
    .sym_vld  (seq_sym_vld_s2),
    .sym_slip (seq_sym_slip_s2),
    .sym_pos0 (seq_sym_pos0_s2),
    .frame_len(cfg_frame_len),
    .frame_last(seq_lay_frame_last),
    .flush    (rep_abort)
);

// Pairing stage, every on-time item leaves in exactly one symbol, paired or alone
module pkd_seq_pair_chk #(
    parameter integer LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [((LANES > 1) ? $clog2(LANES + 1) : 1)-1:0] cnt,
    input logic [LANES-1:0] mid,
    input logic held,
    input logic held_next,
    input logic [((LANES > 1) ? LANES / 2 : 1)-1:0] formed,
    input logic [16*LANES-1:0] pos,
    input logic [2*LANES-1:0] slip,
    input logic lone,
    input logic [((LANES > 1) ? LANES / 2 : 1)-1:0] formed_first
);

  `include "pkd_defs.vh"

  localparam integer SYM_IN = (LANES > 1) ? LANES / 2 : 1;

  int on_items;

  always_comb begin
    on_items = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < int'(cnt) && !mid[lane]) on_items++;
    end
  end

  a_pair_every_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(formed) + int'(held_next) == on_items + int'(held))
  else $error("pairing stage took %0d on-time items with %0d held and formed %0d symbols with %0d held",
              on_items, held, $countones(formed), held_next);

  // A symbol starts a frame exactly when its on-time item lies below the flywheel step that the item
  // took (1, 2 for a skip, 0 for an insert and unknown for a dropped item), unless the item was
  // reported at a fall of lock while it waited for its midpoint. Symbols form from the on-time
  // items in stream order, and a report names the one item still held.
  logic first_q[$];
  logic first_ok;
  logic [15:0] pos_d1[LANES];
  logic [1:0] slip_d1[LANES];
  logic [15:0] pos_d2[LANES];
  logic [1:0] slip_d2[LANES];

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      pos_d1[lane]  <= pos[16*lane+:16];
      slip_d1[lane] <= slip[2*lane+:2];
      pos_d2[lane]  <= pos_d1[lane];
      slip_d2[lane] <= slip_d1[lane];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    int step;
    logic first;
    if (!rst_n) begin
      first_q.delete();
      first_ok <= 1'b1;
    end else begin
      first_ok <= 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < int'(cnt) && !mid[lane]) begin
          case (slip_d2[lane])
            PKD_SLIP_NONE: step = 1;
            PKD_SLIP_SKIP: step = 2;
            default: step = 0;
          endcase
          first_q.push_back(int'(pos_d2[lane]) < step);
        end
      end
      for (int sym = 0; sym < SYM_IN; sym++) begin
        if (formed[sym] && first_q.size() != 0) begin
          first = first_q.pop_front();
          if (formed_first[sym] != first) first_ok <= 1'b0;
        end
      end
      if (lone) begin
        if (first_q.size() != 1 || !first_q[0]) first_ok <= 1'b0;
        else first_q[0] = 1'b0;
      end
    end
  end

  fv_report_first :
  assert property (@(posedge clk) disable iff (!rst_n) first_ok)
  else $error("pairing stage marked a frame start against the position and step of its item");

endmodule

bind pkd_seq_pair pkd_seq_pair_chk #(
    .LANES(LANES)
) u_pkd_seq_pair_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cnt      (seq_cnt_s1),
    .mid      (seq_mid_s1),
    .held        (seq_pend_vld),
    .held_next   (pair_vld),
    .formed      (pair_sym_vld),
    .pos         (fsc_t2_pos),
    .slip        (fsc_t2_slip),
    .lone        (pair_lone),
    .formed_first(pair_sym_first)
);

// A frame reported as not taken is never taken, and a frame that starts an episode is not reported.
// A frame dropped whole in an episode is reported, and its items push nothing. An episode is
// abandoned only while it is tentative, with nothing pushed and no other report in that clock, and
// no window is assigned until the clear that follows it.
module pkd_seq_in_untaken_chk #(
    parameter integer SYM_IN  = 2,
    parameter integer PUSH_N  = 4,
    parameter integer ENTRY_W = 44
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state,
    input logic [1:0] state_next,
    input logic skip,
    input logic skip_next,
    input logic untaken,
    input logic [3:0] untaken_desc,
    input logic untaken_next,
    input logic drop,
    input logic [3:0] push_n,
    input logic trial,
    input logic [3:0] trial_desc,
    input logic abort,
    input logic abort_q,
    input logic hold,
    input logic lone,
    input logic [ENTRY_W*PUSH_N-1:0] push,
    input logic [SYM_IN-1:0] sym_vld,
    input logic [SYM_IN-1:0] sym_first,
    input logic start_ok,
    input logic cmt
);

  localparam logic [1:0] ST_WAIT = 2'd0;
  localparam logic [1:0] ST_RUN = 2'd1;
  localparam integer E_FS = 42;

  a_untaken_not_run :
  assert property (@(posedge clk) disable iff (!rst_n) untaken |-> state != ST_RUN || skip);

  a_drop_untaken :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> untaken && skip);

  a_skip_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) skip && skip_next |-> push_n == 4'd0);

  a_start_not_untaken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_WAIT && state_next == ST_RUN) |=> !untaken);

  // An episode is abandoned when it is tentative and ends without lock, or when a SEQ commit meets it
  a_abort_trial :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |-> (trial && state == ST_RUN) || (cmt && state != ST_WAIT));

  a_cmt_abandon :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt && state != ST_WAIT |-> abort && state_next == ST_WAIT)
  else $error("pkd_seq_in_untaken_chk: SEQ commit met an episode that went on");

  // A waiting repair without the start permission pushes nothing and keeps its state
  a_wait_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_WAIT && !start_ok |->
      push_n == 4'd0 && state_next == ST_WAIT && skip_next == skip)
  else $error("pkd_seq_in_untaken_chk: repair left the wait or pushed without the permission");

  // Symbols that start a frame of the stream, and entries pushed as a frame's first
  logic [SYM_IN-1:0] sym_start;
  logic opened;

  always_comb begin
    sym_start = sym_vld & sym_first;
    opened = 1'b0;
    for (int slot = 0; slot < PUSH_N; slot++) begin
      if (slot < int'(push_n)) opened = opened || push[ENTRY_W*slot+E_FS];
    end
  end

  // Every frame start of the stream either opens a frame of the repair or is reported as not
  // taken, in the clock in which its symbol forms, and the repair opens a frame only there
  a_start_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sym_start != '0) == (opened || (untaken_next && !lone && !abort)) &&
      !(opened && untaken_next))
  else $error("pkd_seq_in_untaken_chk: frame start %b, frame opened %b, report %b",
              sym_start, opened, untaken_next);

  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |-> push_n == 4'd0 && !lone && sym_start == '0)
  else $error("pkd_seq_in_untaken_chk: abandoned episode meets a push or another frame start");

  // The abandoned frame is reported in the clock after, with the descriptor of the episode's first
  // symbol, and no frame is reported while the episode is undecided
  fv_abort_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |=> untaken && abort_q && untaken_desc == $past(trial_desc))
  else $error("pkd_seq_in_untaken_chk: abandoned episode reported with descriptor %0d, not %0d",
              untaken_desc, $past(trial_desc));

  fv_trial_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) trial && !abort |-> !untaken_next)
  else $error("pkd_seq_in_untaken_chk: frame reported while a tentative episode is undecided");

  a_hold_trial :
  assert property (@(posedge clk) disable iff (!rst_n) (trial || abort_q) |-> hold);

endmodule

bind pkd_seq_in pkd_seq_in_untaken_chk #(
    .SYM_IN (SYM_IN),
    .PUSH_N (PUSH_N),
    .ENTRY_W(E_W)
) u_pkd_seq_in_untaken_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (seq_state),
    .state_next(rep_state),
    .skip      (seq_skip),
    .skip_next (rep_skip),
    .untaken   (seq_in_untaken),
    .untaken_desc(seq_in_untaken_desc),
    .untaken_next(rep_untaken),
    .drop      (seq_in_drop),
    .push_n    (4'(rep_n)),
    .trial     (seq_trial),
    .trial_desc(seq_trial_desc),
    .abort     (rep_abort),
    .abort_q   (seq_in_abort),
    .hold      (seq_in_hold),
    .lone      (seq_lone_untaken),
    .push      (rep_push),
    .sym_vld   (seq_sym_vld_s2),
    .sym_first (seq_sym_first_s2),
    .start_ok  (seq_start_ok),
    .cmt       (reg_cmt_seq)
);

// Formal proof properties, bank load wait
// From the first clock of a load request no window takes the bank, so a free bank stays free, and the
// bank is free once each batch slot has closed four batches, the most that can use it at the request.
module pkd_seq_load_fv_chk #(
    parameter integer JOB_W = 51
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] load_req,
    input logic [1:0] bank_free,
    input logic done_valid,
    input logic [JOB_W-1:0] done_job,
    input logic [1:0] bank_valid,
    input logic primary_now
);

  `include "pkd_job.vh"

  logic [1:0] req_q;
  logic [1:0] free_seen;
  logic [1:0] usable_q;
  logic [2:0] close_cnt[2][2];
  logic [1:0] closes_done;
  wire [1:0] close_slot = {
    done_valid && done_job[PKD_JOB_CLOSE_LSB] && done_job[PKD_JOB_SLOT_LSB],
    done_valid && done_job[PKD_JOB_CLOSE_LSB] && !done_job[PKD_JOB_SLOT_LSB]
  };

  // Count closes per slot while each bank waits for its free flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 2'b00;
      free_seen <= 2'b00;
      usable_q <= 2'b00;
      closes_done <= 2'b00;
      for (int bank = 0; bank < 2; bank++) begin
        close_cnt[bank][0] <= 3'd0;
        close_cnt[bank][1] <= 3'd0;
      end
    end else begin
      req_q <= load_req;
      usable_q <= bank_valid & ~load_req;
      for (int bank = 0; bank < 2; bank++) begin
        if (!load_req[bank]) begin
          free_seen[bank] <= 1'b0;
          closes_done[bank] <= 1'b0;
          close_cnt[bank][0] <= 3'd0;
          close_cnt[bank][1] <= 3'd0;
        end else begin
          if (bank_free[bank]) free_seen[bank] <= 1'b1;
          for (int slot = 0; slot < 2; slot++) begin
            if (close_slot[slot] && close_cnt[bank][slot] != 3'd7) begin
              close_cnt[bank][slot] <= close_cnt[bank][slot] + 3'd1;
            end
          end
          closes_done[bank] <= (close_cnt[bank][0] >= 3'd4) && (close_cnt[bank][1] >= 3'd4);
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    fv_free_by_closes :
    assert property (@(posedge clk) disable iff (!rst_n)
                     load_req[bank] && closes_done[bank] && !free_seen[bank] |-> bank_free[bank])
    else $error("bank %0d still in use after four batch closes per slot since its load request", bank);

    fv_free_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
                     load_req[bank] && req_q[bank] && free_seen[bank] |-> bank_free[bank])
    else $error("bank %0d taken again while its load request is pending", bank);
  end

  fv_swap_usable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   primary_now != $past(primary_now) |-> usable_q[primary_now])
  else $error("primary bank swapped to a bank that is invalid or under load");

endmodule

bind pkd_seq pkd_seq_load_fv_chk u_pkd_seq_load_fv_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .load_req   (spad_load_req_bank),
    .bank_free  (seq_bank_free),
    .done_valid (pp_done_valid),
    .done_job   (pp_done_job),
    .bank_valid (spad_bank_valid),
    .primary_now(seq_primary_now)
);

// Formal proof properties, bank choice
module pkd_seq_fb_fv_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_valid,
    input logic [1:0] load_req,
    input logic as_take,
    input logic as_ok,
    input logic as_bank,
    input logic [1:0] head_use
);

  logic [1:0] usable_q;
  wire  [1:0] usable = bank_valid & ~load_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usable_q <= 2'b00;
    end else begin
      usable_q <= usable;
    end
  end

  fv_as_usable :
  assert property (@(posedge clk) disable iff (!rst_n) as_take && as_ok |-> usable_q[as_bank])
  else $error("window assigned to bank %0d while it was invalid or under load", as_bank);

  fv_head_usable :
  assert property (@(posedge clk) disable iff (!rst_n) (head_use & ~usable) == 2'b00)
  else $error("waiting head window holds a bank that is invalid or under load");

endmodule

bind pkd_seq_fb pkd_seq_fb_fv_chk u_pkd_seq_fb_fv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .bank_valid(spad_bank_valid),
    .load_req  (spad_load_req_bank),
    .as_take   (seq_as_take),
    .as_ok     (seq_as_ok),
    .as_bank   (seq_as_bank),
    .head_use  (seq_head_use)
);

// Store read ports, the tile fetch never reads two banks of one shared RAM, and capture reads one
// bank only in clocks the tile fetch leaves free
module pkd_seq_store_chk #(
    parameter integer PAIRED = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] tile_rd,
    input logic [3:0] cap_rd
);

  a_pair_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      PAIRED != 0 |-> !(tile_rd[0] && tile_rd[1]) && !(tile_rd[2] && tile_rd[3]))
  else $error("tile fetch reads both banks of one store RAM");

  a_cap_free_clock :
  assert property (@(posedge clk) disable iff (!rst_n) |cap_rd |-> tile_rd == 4'd0)
  else $error("capture read in a clock of a tile read");

  a_cap_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cap_rd))
  else $error("capture reads more than one bank");

endmodule

bind pkd_seq_store pkd_seq_store_chk #(
    .PAIRED(PAIRED)
) u_pkd_seq_store_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .tile_rd(seq_rd_en),
    .cap_rd (seq_cap_rd_en)
);
