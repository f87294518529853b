// Sequencer slip repair formal harness

module pkd_seq_in_fv (
    clk,
    rst_n,
    fsc_t2_cnt,
    fsc_t2_i,
    fsc_t2_q,
    fsc_t2_tag,
    fsc_t2_mid,
    fsc_t2_slip,
    fsc_t2_pos,
    watch
);

  parameter integer LANES = 1;

  `include "pkd_defs.vh"

  // Types, descriptors and frame layout only steer the tags of placeholders, which are not checked
  // here, so they are tied to a small frame. Its 16 symbols let a 4-bit count follow the frame
  // position, which decides the pushes of skips and dropped items.

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer SYM_IN = (LANES > 1) ? LANES / 2 : 1;
  localparam integer PUSH_N = 2 * SYM_IN;
  localparam integer IDX_W = 6;
  localparam integer ENTRY_W = 36;
  localparam integer FIFO_N = 16;
  localparam integer EXCESS_MAX = (LANES > 1) ? 8 : 0;
  localparam integer FILL_MAX = EXCESS_MAX + 3;
  localparam integer FLIGHT_MAX = FILL_MAX + 2;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_t2_cnt;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_i;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_q;
  input wire [LANES-1:0] fsc_t2_tag;
  input wire [LANES-1:0] fsc_t2_mid;
  input wire [PKD_SLIP_W*LANES-1:0] fsc_t2_slip;
  input wire [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  input wire [IDX_W-1:0] watch;

  wire seq_in_wd_valid;
  wire [63:0] seq_in_wd_data;
  wire [3:0] seq_in_wd_tag;
  wire [3:0] seq_in_wd_type;
  wire [3:0] seq_in_wd_desc;
  wire seq_in_wd_fs;
  wire seq_in_wd_fl;
  wire [3:0] seq_in_wd_mark;
  wire seq_in_end;
  wire seq_in_busy;
  wire seq_in_lost;
  wire seq_in_ovf;
  wire seq_in_hold;
  wire seq_in_abort;

  pkd_seq_in #(
      .LANES(LANES)
  ) u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsc_t2_cnt       (fsc_t2_cnt),
      .fsc_t2_i         (fsc_t2_i),
      .fsc_t2_q         (fsc_t2_q),
      .fsc_t2_tag       (fsc_t2_tag),
      .fsc_t2_mid       (fsc_t2_mid),
      .fsc_t2_slip      (fsc_t2_slip),
      .fsc_t2_type      ({LANES{PKD_TYPE_DATA}}),
      .fsc_t2_pos       (fsc_t2_pos),
      .fsc_t2_desc      ({(4 * LANES) {1'b0}}),
      .fsc_lock         (1'b1),
      .fsc_tentative    (1'b0),
      .cfg_qshift       (4'd0),
      .cfg_frame_len    (16'd16),
      .cfg_uw_len       (8'd4),
      .cfg_hdr_len      (8'd2),
      .cfg_pilot_len    (8'd2),
      .cfg_pilot_spacing(16'd4),
      .seq_start_ok     (1'b1),
      .seq_restart      (1'b0),
      .seq_room_ok      (1'b1),
      .seq_in_wd_valid  (seq_in_wd_valid),
      .seq_in_wd_data   (seq_in_wd_data),
      .seq_in_wd_tag    (seq_in_wd_tag),
      .seq_in_wd_type   (seq_in_wd_type),
      .seq_in_wd_desc   (seq_in_wd_desc),
      .seq_in_wd_fs     (seq_in_wd_fs),
      .seq_in_wd_fl     (seq_in_wd_fl),
      .seq_in_wd_mark   (seq_in_wd_mark),
      .seq_in_end       (seq_in_end),
      .seq_in_busy      (seq_in_busy),
      .seq_in_lost      (seq_in_lost),
      .seq_in_ovf       (seq_in_ovf),
      .seq_in_hold      (seq_in_hold),
      .seq_in_abort     (seq_in_abort)
  );

  // Start in reset
  reg fv_init = 1'b1;
  always @(posedge clk) fv_init <= 1'b0;

  reg [2:0] age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= 3'd0;
    end else if (age != 3'd3) begin
      age <= age + 3'd1;
    end
  end

  // Items follow the timing unit's order, samples stay inside INT8 at a shift of 0
  // In the large build an on-time item follows another one only as the first item of a clock after
  // a clock without items, as a new run does after RESTART. The small build takes any order.
  reg last_on;
  reg gap;
  reg prev_on;
  integer lane;

  always @(*) begin
    assume (rst_n == !fv_init);
    assume (fsc_t2_cnt <= LANES);
    prev_on = last_on;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < fsc_t2_cnt) begin
        if (LANES > 1 && prev_on && !fsc_t2_mid[lane]) assume (lane == 0 && gap);
        prev_on = !fsc_t2_mid[lane];
        assume (fsc_t2_i[16*lane+7+:9] == {9{fsc_t2_i[16*lane+7]}});
        assume (fsc_t2_q[16*lane+7+:9] == {9{fsc_t2_q[16*lane+7]}});
        if (fsc_t2_mid[lane]) assume (fsc_t2_slip[2*lane+:2] == PKD_SLIP_NONE);
      end
    end
  end

  // Delay the items by the input registers of the unit, so the reference below sees each
  // symbol in the clock the repair stage does
  reg [CNT_W-1:0] d1_cnt;
  reg [CNT_W-1:0] d2_cnt;
  reg [CNT_W-1:0] d3_cnt;
  reg [16*LANES-1:0] d1_smp;
  reg [16*LANES-1:0] d2_smp;
  reg [16*LANES-1:0] d3_smp;
  reg [LANES-1:0] d1_tag;
  reg [LANES-1:0] d2_tag;
  reg [LANES-1:0] d3_tag;
  reg [LANES-1:0] d1_mid;
  reg [LANES-1:0] d2_mid;
  reg [LANES-1:0] d3_mid;
  reg [2*LANES-1:0] d1_slip;
  reg [2*LANES-1:0] d2_slip;
  reg [2*LANES-1:0] d3_slip;
  reg [LANES-1:0] d1_pos0;
  reg [LANES-1:0] d2_pos0;
  reg [LANES-1:0] d3_pos0;
  reg [16*LANES-1:0] item_smp;
  reg [LANES-1:0] item_pos0;
  reg [1:0] d1_ctx;
  reg [1:0] d2_ctx;
  reg [1:0] d3_ctx;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      item_smp[16*lane+:16] = {fsc_t2_q[16*lane+:8], fsc_t2_i[16*lane+:8]};
      item_pos0[lane] = (fsc_t2_pos[16*lane+:16] == 16'd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_cnt <= {CNT_W{1'b0}};
      d2_cnt <= {CNT_W{1'b0}};
      d3_cnt <= {CNT_W{1'b0}};
      d1_ctx <= 2'b01;
      d2_ctx <= 2'b01;
      d3_ctx <= 2'b01;
    end else begin
      d1_cnt <= fsc_t2_cnt;
      d2_cnt <= d1_cnt;
      d3_cnt <= d2_cnt;
      d1_ctx <= {last_on, gap};
      d2_ctx <= d1_ctx;
      d3_ctx <= d2_ctx;
    end
  end

  always @(posedge clk) begin
    d1_smp  <= item_smp;
    d2_smp  <= d1_smp;
    d3_smp  <= d2_smp;
    d1_tag  <= fsc_t2_tag;
    d2_tag  <= d1_tag;
    d3_tag  <= d2_tag;
    d1_mid  <= fsc_t2_mid;
    d2_mid  <= d1_mid;
    d3_mid  <= d2_mid;
    d1_slip <= fsc_t2_slip;
    d2_slip <= d1_slip;
    d3_slip <= d2_slip;
    d1_pos0 <= item_pos0;
    d2_pos0 <= d1_pos0;
    d3_pos0 <= d2_pos0;
  end

  // Expected entries, numbered in stream order, with one of them chosen at random to follow
  // An entry is {insert mark, skip mark, tags, midpoint sample, on-time sample}.
  reg [IDX_W-1:0] watch_hold;

  always @(posedge clk) watch_hold <= watch;
  always @(*) if (!fv_init) assume (watch == watch_hold);

  reg running;
  reg ins_pend;
  reg [3:0] frame_pos;
  reg on_wait;
  reg [15:0] on_smp;
  reg on_tag;
  reg [1:0] on_slip;
  reg on_pos0;
  reg [IDX_W-1:0] in_idx;
  reg [IDX_W-1:0] out_idx;
  reg rec_vld;
  reg [ENTRY_W-1:0] rec;
  reg [4:0] excess;

  // Pair the delayed items and repair the symbols as the slip table gives
  reg [2:0] push_n;
  reg [ENTRY_W*PUSH_N-1:0] push;
  reg [SYM_IN-1:0] sym_vld;
  reg [32*SYM_IN-1:0] sym_smp;
  reg [2*SYM_IN-1:0] sym_tag;
  reg [2*SYM_IN-1:0] sym_slip;
  reg [SYM_IN-1:0] sym_pos0;
  reg next_running;
  reg next_ins;
  reg [3:0] next_pos;
  reg next_wait;
  reg [15:0] next_smp;
  reg next_tag;
  reg [1:0] next_slip;
  reg next_pos0;
  reg [ENTRY_W-1:0] real_entry;
  reg [ENTRY_W-1:0] hold_entry;
  integer sym_n;
  integer sym;
  integer closes;

  always @(*) begin
    push_n = 3'd0;
    push = {(ENTRY_W * PUSH_N) {1'b0}};
    sym_vld = {SYM_IN{1'b0}};
    sym_smp = {(32 * SYM_IN) {1'b0}};
    sym_tag = {(2 * SYM_IN) {1'b0}};
    sym_slip = {(2 * SYM_IN) {1'b0}};
    sym_pos0 = {SYM_IN{1'b0}};
    next_running = running;
    next_ins = ins_pend;
    next_pos = frame_pos;
    next_wait = on_wait;
    next_smp = on_smp;
    next_tag = on_tag;
    next_slip = on_slip;
    next_pos0 = on_pos0;
    sym_n = 0;
    real_entry = {ENTRY_W{1'b0}};
    hold_entry = {ENTRY_W{1'b0}};

    // Every on-time item forms one symbol. The next item closes it, a midpoint as its pair and an
    // on-time item alone with a zero midpoint and both tags. An on-time item that opens the next
    // clock closes it alone at the end of this clock when a symbol slot is free.
    closes = 0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < d3_cnt) begin
        if (next_wait) closes = closes + 1;
        if (next_wait && sym_n < SYM_IN) begin
          sym_vld[sym_n] = 1'b1;
          sym_smp[32*sym_n+:32] = {d3_mid[lane] ? d3_smp[16*lane+:16] : 16'd0, next_smp};
          sym_tag[2*sym_n+:2] = d3_mid[lane] ? {d3_tag[lane], next_tag} : 2'b11;
          sym_slip[2*sym_n+:2] = next_slip;
          sym_pos0[sym_n] = next_pos0;
          sym_n = sym_n + 1;
        end
        next_wait = 1'b0;
        if (!d3_mid[lane]) begin
          next_wait = 1'b1;
          next_smp  = d3_smp[16*lane+:16];
          next_tag  = d3_tag[lane];
          next_slip = d3_slip[2*lane+:2];
          next_pos0 = d3_pos0[lane];
        end
      end
    end
    if (next_wait && d2_cnt != {CNT_W{1'b0}} && !d2_mid[0] && sym_n < SYM_IN) begin
      sym_vld[sym_n] = 1'b1;
      sym_smp[32*sym_n+:32] = {16'd0, next_smp};
      sym_tag[2*sym_n+:2] = 2'b11;
      sym_slip[2*sym_n+:2] = next_slip;
      sym_pos0[sym_n] = next_pos0;
      next_wait = 1'b0;
    end

    for (sym = 0; sym < SYM_IN; sym = sym + 1) begin
      if (sym_vld[sym]) begin
        real_entry = {1'b0, 1'b0, sym_tag[2*sym+:2], sym_smp[32*sym+:32]};
        hold_entry = {1'b0, 1'b1, 2'b11, 32'd0};
        if (!next_running) begin
          if (sym_pos0[sym] && sym_slip[2*sym+:2] != PKD_SLIP_INSERT &&
              sym_slip[2*sym+:2] != PKD_SLIP_DROP) begin
            next_running = 1'b1;
            next_ins = 1'b0;
            next_pos = 4'd1;
            push[ENTRY_W*push_n+:ENTRY_W] = real_entry;
            push_n = push_n + 3'd1;
          end
        end else if (sym_slip[2*sym+:2] == PKD_SLIP_INSERT) begin
          next_ins = 1'b1;
        end else if (sym_slip[2*sym+:2] == PKD_SLIP_SKIP && sym_pos0[sym] && next_pos == 4'd0) begin
          // The missing symbol ended a dropped frame
          push[ENTRY_W*push_n+:ENTRY_W] = real_entry | {next_ins, {(ENTRY_W - 1) {1'b0}}};
          push_n = push_n + 3'd1;
          next_ins = 1'b0;
          next_pos = next_pos + 4'd1;
        end else if (sym_slip[2*sym+:2] == PKD_SLIP_SKIP) begin
          push[ENTRY_W*push_n+:ENTRY_W] = hold_entry | {next_ins, {(ENTRY_W - 1) {1'b0}}};
          push[ENTRY_W*(push_n+1)+:ENTRY_W] = real_entry;
          push_n = push_n + 3'd2;
          next_ins = 1'b0;
          next_pos = next_pos + 4'd2;
        end else if (sym_slip[2*sym+:2] == PKD_SLIP_DROP) begin
          // A dropped frame completes a short frame before it with one placeholder
          if (next_pos != 4'd0) begin
            push[ENTRY_W*push_n+:ENTRY_W] = hold_entry | {next_ins, {(ENTRY_W - 1) {1'b0}}};
            push_n = push_n + 3'd1;
            next_ins = 1'b0;
            next_pos = next_pos + 4'd1;
          end
        end else begin
          push[ENTRY_W*push_n+:ENTRY_W] = real_entry | {next_ins, {(ENTRY_W - 1) {1'b0}}};
          push_n = push_n + 3'd1;
          next_ins = 1'b0;
          next_pos = next_pos + 4'd1;
        end
      end
    end
  end

  // Bound the entries beyond the two a clock that the queue gives back
  wire [5:0] excess_sum = {1'b0, excess} + {3'd0, push_n};
  wire [4:0] excess_next = (excess_sum > 6'd2) ? excess_sum[4:0] - 5'd2 : 5'd0;

  always @(*) if (!fv_init) assume (excess_next <= EXCESS_MAX);

  // Output entries of the current word
  wire [ENTRY_W-1:0] out_0 = {
    seq_in_wd_mark[1], seq_in_wd_mark[0], seq_in_wd_tag[1:0], seq_in_wd_data[31:0]
  };
  wire [ENTRY_W-1:0] out_1 = {
    seq_in_wd_mark[3], seq_in_wd_mark[2], seq_in_wd_tag[3:2], seq_in_wd_data[63:32]
  };
  wire out_hit_0 = seq_in_wd_valid && (out_idx == watch);
  wire out_hit_1 = seq_in_wd_valid && (out_idx + 1'b1 == watch);
  wire [IDX_W-1:0] watch_ofs = watch - in_idx;
  wire in_hit = ({3'd0, watch_ofs} < push_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_on <= 1'b0;
      gap <= 1'b1;
      running <= 1'b0;
      ins_pend <= 1'b0;
      frame_pos <= 4'd0;
      on_wait <= 1'b0;
      on_smp <= 16'd0;
      on_tag <= 1'b0;
      on_slip <= 2'd0;
      on_pos0 <= 1'b0;
      in_idx <= {IDX_W{1'b0}};
      out_idx <= {IDX_W{1'b0}};
      rec_vld <= 1'b0;
      rec <= {ENTRY_W{1'b0}};
      excess <= 5'd0;
    end else begin
      last_on <= prev_on;
      gap <= (fsc_t2_cnt == {CNT_W{1'b0}});
      running <= next_running;
      ins_pend <= next_ins;
      frame_pos <= next_pos;
      on_wait <= next_wait;
      on_smp <= next_smp;
      on_tag <= next_tag;
      on_slip <= next_slip;
      on_pos0 <= next_pos0;
      excess <= excess_next;
      in_idx <= in_idx + {{(IDX_W - 3) {1'b0}}, push_n};
      if (seq_in_wd_valid) out_idx <= out_idx + 2'd2;
      if (in_hit) begin
        rec_vld <= 1'b1;
        rec <= push[ENTRY_W*watch_ofs[1:0]+:ENTRY_W];
      end else if (out_hit_0 || out_hit_1) begin
        rec_vld <= 1'b0;
      end
    end
  end

  // Where the followed entry sits, counted from the oldest entry not yet out
  wire [IDX_W-1:0] in_flight = in_idx - out_idx;
  wire [IDX_W-1:0] rec_ofs = watch - out_idx;
  wire [IDX_W-1:0] queue_ofs = rec_ofs - (seq_in_wd_valid ? 2'd2 : 2'd0);
  wire in_word = seq_in_wd_valid && (rec_ofs < 2);
  wire [3:0] rec_slot = u_in.seq_fifo_rd + queue_ofs[3:0];

  // Samples of each pipeline stage, as the unit holds them
  reg stage_ok;
  reg [15:0] s0_i;
  reg [15:0] s0_q;

  always @(*) begin
    stage_ok = 1'b1;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      s0_i = u_in.u_pair.seq_i_s0[16*lane+:16];
      s0_q = u_in.u_pair.seq_q_s0[16*lane+:16];
      if (lane < d1_cnt) begin
        stage_ok = stage_ok && (s0_i == {{8{d1_smp[16*lane+7]}}, d1_smp[16*lane+:8]})
            && (s0_q == {{8{d1_smp[16*lane+15]}}, d1_smp[16*lane+8+:8]})
            && (u_in.u_pair.seq_tag_s0[lane] == d1_tag[lane]) && (u_in.u_pair.seq_mid_s0[lane] == d1_mid[lane])
            && (u_in.u_pair.seq_slip_s0[2*lane+:2] == d1_slip[2*lane+:2])
            && (u_in.u_pair.seq_pos0_s0[lane] == d1_pos0[lane]);
      end
      if (lane < d2_cnt) begin
        stage_ok = stage_ok && (u_in.u_pair.seq_smp_s1[16*lane+:16] == d2_smp[16*lane+:16])
            && (u_in.u_pair.seq_tag_s1[lane] == d2_tag[lane]) && (u_in.u_pair.seq_mid_s1[lane] == d2_mid[lane])
            && (u_in.u_pair.seq_slip_s1[2*lane+:2] == d2_slip[2*lane+:2])
            && (u_in.u_pair.seq_pos0_s1[lane] == d2_pos0[lane]);
      end
    end
  end

  // Order of the items held in the delay stages, each stage against the state before its clock
  reg ctx_ok;
  reg walk_on;

  always @(*) begin
    ctx_ok  = 1'b1;
    walk_on = d3_ctx[1];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < d3_cnt) begin
        if (LANES > 1 && walk_on && !d3_mid[lane]) ctx_ok = ctx_ok && (lane == 0) && d3_ctx[0];
        walk_on = !d3_mid[lane];
        if (d3_mid[lane]) ctx_ok = ctx_ok && (d3_slip[2*lane+:2] == PKD_SLIP_NONE);
      end
    end
    ctx_ok = ctx_ok && (d2_ctx == {walk_on, d3_cnt == {CNT_W{1'b0}}});
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < d2_cnt) begin
        if (LANES > 1 && walk_on && !d2_mid[lane]) ctx_ok = ctx_ok && (lane == 0) && d2_ctx[0];
        walk_on = !d2_mid[lane];
        if (d2_mid[lane]) ctx_ok = ctx_ok && (d2_slip[2*lane+:2] == PKD_SLIP_NONE);
      end
    end
    ctx_ok = ctx_ok && (d1_ctx == {walk_on, d2_cnt == {CNT_W{1'b0}}});
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < d1_cnt) begin
        if (LANES > 1 && walk_on && !d1_mid[lane]) ctx_ok = ctx_ok && (lane == 0) && d1_ctx[0];
        walk_on = !d1_mid[lane];
        if (d1_mid[lane]) ctx_ok = ctx_ok && (d1_slip[2*lane+:2] == PKD_SLIP_NONE);
      end
    end
    ctx_ok = ctx_ok && ({last_on, gap} == {walk_on, d1_cnt == {CNT_W{1'b0}}});

    // A held item is the last item, and in the large build it never waits for an on-time item
    ctx_ok = ctx_ok && (!on_wait || d3_ctx[1]);
    if (LANES > 1) ctx_ok = ctx_ok && !(on_wait && (d3_cnt != {CNT_W{1'b0}}) && !d3_mid[0]);
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && !fv_init) begin
      // Every entry leaves once, in order, with its samples, tags and marks
      if (out_hit_0) assert (rec_vld && out_0 == rec);
      if (out_hit_1) assert (rec_vld && out_1 == rec);
      assert (in_flight <= FLIGHT_MAX);
      assert (!seq_in_ovf);

      // Relate the delay stages to the input registers of the unit
      assert (d1_cnt <= LANES && d2_cnt <= LANES && d3_cnt <= LANES);
      assert (u_in.u_pair.seq_cnt_s0 == d1_cnt && u_in.u_pair.seq_cnt_s1 == d2_cnt);
      assert (stage_ok && ctx_ok);
      assert (age <= 3'd3);
      if (age >= 3'd1) assert (u_in.u_pair.seq_lock_s0);
      if (age >= 3'd2) assert (u_in.u_pair.seq_lock_s1);
      if (age >= 3'd3) assert (u_in.seq_lock_s2);
      if (age < 3'd1) assert (d1_cnt == 0 && d2_cnt == 0 && d3_cnt == 0);
      if (age < 3'd2) assert (d2_cnt == 0 && d3_cnt == 0);
      if (age < 3'd3) assert (d3_cnt == 0 && !on_wait && !running && excess == 5'd0);
      if (age >= 3'd1) assert (u_in.seq_lay_frame_last == 16'd15);

      // Relate the pairing stage and the paired symbols to the reference
      assert (u_in.u_pair.seq_pend_vld == next_wait);

      // Keep the held item unreported. Lock stays high here, so its fall never marks the held
      // item as an untaken frame start.
      assert (!u_in.u_pair.seq_pend_reported && !u_in.seq_lone_untaken);

      // The record queues always have room here, so no frame is dropped
      assert (!u_in.seq_skip);

      // Lock stays high and no frame is tentative, so no episode is held or abandoned
      assert (!u_in.seq_tent_s0 && !u_in.seq_tent_s1 && !u_in.seq_tent_s2);
      assert (!u_in.seq_trial && !seq_in_abort && !seq_in_hold);
      if (next_wait) begin
        assert (u_in.u_pair.seq_pend_smp == next_smp && u_in.u_pair.seq_pend_tag == next_tag);
        assert (u_in.u_pair.seq_pend_slip == next_slip && u_in.u_pair.seq_pend_pos0 == next_pos0);
      end
      assert (closes <= SYM_IN);
      assert (u_in.seq_sym_vld_s2 == sym_vld);
      for (sym = 0; sym < SYM_IN; sym = sym + 1) begin
        if (sym_vld[sym]) begin
          assert (u_in.seq_sym_smp_s2[32*sym+:32] == sym_smp[32*sym+:32]);
          assert (u_in.seq_sym_tag_s2[2*sym+:2] == sym_tag[2*sym+:2]);
          assert (u_in.seq_sym_slip_s2[2*sym+:2] == sym_slip[2*sym+:2]);
          assert (u_in.seq_sym_pos0_s2[sym] == sym_pos0[sym]);
        end
      end

      // Relate the repair state to the reference
      assert (u_in.seq_state == (running ? 2'd1 : 2'd0));
      assert (u_in.seq_ins_pend == ins_pend);
      if (running) begin
        assert (u_in.seq_next_pos == {12'd0, frame_pos} && u_in.seq_frame_last == 16'd15);
      end
      assert (u_in.rep_n == push_n);

      // Relate the queue to the entries in flight
      assert (u_in.seq_fifo_cnt <= FILL_MAX && u_in.seq_fifo_cnt <= {1'b0, excess} + 5'd3);
      assert (u_in.seq_fifo_wr - u_in.seq_fifo_rd == u_in.seq_fifo_cnt[3:0]);
      assert (in_flight == {1'b0, u_in.seq_fifo_cnt} + (seq_in_wd_valid ? 6'd2 : 6'd0));
      assert (rec_vld == (rec_ofs < in_flight));
      if (rec_vld && !in_word) begin
        assert (u_in.seq_fifo[rec_slot][ENTRY_W-1:0] == rec);
      end
    end
  end

  // Reachable cases, for a cover run of this harness
  always @(posedge clk) begin
    if (rst_n && !fv_init) begin
      fv_cover_skip : cover (out_hit_0 && rec[34] && !rec[35]);
      fv_cover_insert : cover (out_hit_1 && rec[35] && !rec[34]);
      fv_cover_drop : cover (running && sym_vld[0] && sym_slip[1:0] == PKD_SLIP_DROP && push_n != 0);
      fv_cover_wrap : cover (running && next_running && next_pos < frame_pos);
      fv_cover_full : cover (push_n == PUSH_N && sym_vld[SYM_IN-1]);
      fv_cover_alone : cover (running && sym_vld[0] && d3_cnt == 0);
    end
  end

endmodule
