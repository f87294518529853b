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
    fsc_t2_desc,
    fsc_lock,
    fsc_tentative,
    seq_start_ok,
    seq_restart,
    reg_cmt_seq,
    watch
);

  parameter integer LANES = 1;

  `include "pkd_defs.vh"

  // Types and frame layout only steer the types of placeholders, which are not checked here, so
  // they are tied to a small frame. Its 16 symbols let a 4-bit count follow the frame position,
  // which decides the pushes of skips, dropped items and the erased entries after loss of lock.

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer SYM_IN = (LANES > 1) ? LANES / 2 : 1;
  localparam integer PUSH_N = 2 * SYM_IN;
  localparam integer IDX_W = 6;
  localparam integer ENTRY_W = 38;
  localparam integer FIFO_N = 16;
  localparam integer EXCESS_MAX = (LANES > 1) ? 8 : 0;
  localparam integer FILL_MAX = EXCESS_MAX + 3;
  localparam integer FLIGHT_MAX = FILL_MAX + 2;

  // Repair states of the unit
  localparam [1:0] ST_WAIT = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_FILL = 2'd2;
  localparam [1:0] ST_END = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_t2_cnt;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_i;
  input wire [PKD_SMP_W*LANES-1:0] fsc_t2_q;
  input wire [LANES-1:0] fsc_t2_tag;
  input wire [LANES-1:0] fsc_t2_mid;
  input wire [PKD_SLIP_W*LANES-1:0] fsc_t2_slip;
  input wire [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  input wire [PKD_DESC_IDX_W*LANES-1:0] fsc_t2_desc;
  input wire fsc_lock;
  input wire fsc_tentative;
  input wire seq_start_ok;
  input wire seq_restart;
  input wire reg_cmt_seq;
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
  wire seq_in_untaken;
  wire [3:0] seq_in_untaken_desc;
  wire seq_in_admit;
  wire seq_in_drop;
  wire seq_in_hold;
  wire seq_in_abort;

  pkd_seq_in #(
      .LANES(LANES)
  ) u_in (
      .clk                (clk),
      .rst_n              (rst_n),
      .fsc_t2_cnt         (fsc_t2_cnt),
      .fsc_t2_i           (fsc_t2_i),
      .fsc_t2_q           (fsc_t2_q),
      .fsc_t2_tag         (fsc_t2_tag),
      .fsc_t2_mid         (fsc_t2_mid),
      .fsc_t2_slip        (fsc_t2_slip),
      .fsc_t2_type        ({LANES{PKD_TYPE_DATA}}),
      .fsc_t2_pos         (fsc_t2_pos),
      .fsc_t2_desc        (fsc_t2_desc),
      .fsc_lock           (fsc_lock),
      .fsc_tentative      (fsc_tentative),
      .cfg_qshift         (4'd0),
      .cfg_frame_len      (16'd16),
      .cfg_uw_len         (8'd4),
      .cfg_hdr_len        (8'd2),
      .cfg_pilot_len      (8'd2),
      .cfg_pilot_spacing  (16'd4),
      .seq_start_ok       (seq_start_ok),
      .seq_restart        (seq_restart),
      .reg_cmt_seq        (reg_cmt_seq),
      .seq_room_ok        (1'b1),
      .seq_in_wd_valid    (seq_in_wd_valid),
      .seq_in_wd_data     (seq_in_wd_data),
      .seq_in_wd_tag      (seq_in_wd_tag),
      .seq_in_wd_type     (seq_in_wd_type),
      .seq_in_wd_desc     (seq_in_wd_desc),
      .seq_in_wd_fs       (seq_in_wd_fs),
      .seq_in_wd_fl       (seq_in_wd_fl),
      .seq_in_wd_mark     (seq_in_wd_mark),
      .seq_in_end         (seq_in_end),
      .seq_in_busy        (seq_in_busy),
      .seq_in_lost        (seq_in_lost),
      .seq_in_ovf         (seq_in_ovf),
      .seq_in_untaken     (seq_in_untaken),
      .seq_in_untaken_desc(seq_in_untaken_desc),
      .seq_in_admit       (seq_in_admit),
      .seq_in_drop        (seq_in_drop),
      .seq_in_hold        (seq_in_hold),
      .seq_in_abort       (seq_in_abort)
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
  // The frame unit never marks a clock both locked and tentative.
  reg last_on;
  reg gap;
  reg prev_on;
  integer lane;

  always @(*) begin
    assume (rst_n == !fv_init);
    assume (fsc_t2_cnt <= LANES);
    assume (!(fsc_lock && fsc_tentative));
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
  reg [LANES-1:0] d1_pos1;
  reg [LANES-1:0] d2_pos1;
  reg [LANES-1:0] d3_pos1;
  wire [LANES-1:0] d1_first;
  wire [LANES-1:0] d2_first;
  wire [LANES-1:0] d3_first;
  reg [4*LANES-1:0] d1_desc;
  reg [4*LANES-1:0] d2_desc;
  reg [4*LANES-1:0] d3_desc;
  reg [16*LANES-1:0] item_smp;
  reg [LANES-1:0] item_pos0;
  reg [LANES-1:0] item_pos1;
  reg [1:0] d1_ctx;
  reg [1:0] d2_ctx;
  reg [1:0] d3_ctx;
  reg d1_sync;
  reg d2_sync;
  reg d3_sync;
  reg d4_sync;
  reg d1_tent;
  reg d2_tent;
  reg d3_tent;
  reg d4_tent;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      item_smp[16*lane+:16] = {fsc_t2_q[16*lane+:8], fsc_t2_i[16*lane+:8]};
      item_pos0[lane] = (fsc_t2_pos[16*lane+:16] == 16'd0);
      item_pos1[lane] = (fsc_t2_pos[16*lane+:16] == 16'd1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_cnt  <= {CNT_W{1'b0}};
      d2_cnt  <= {CNT_W{1'b0}};
      d3_cnt  <= {CNT_W{1'b0}};
      d1_ctx  <= 2'b01;
      d2_ctx  <= 2'b01;
      d3_ctx  <= 2'b01;
      d1_sync <= 1'b0;
      d2_sync <= 1'b0;
      d3_sync <= 1'b0;
      d4_sync <= 1'b0;
      d1_tent <= 1'b0;
      d2_tent <= 1'b0;
      d3_tent <= 1'b0;
      d4_tent <= 1'b0;
    end else begin
      d1_cnt  <= fsc_t2_cnt;
      d2_cnt  <= d1_cnt;
      d3_cnt  <= d2_cnt;
      d1_ctx  <= {last_on, gap};
      d2_ctx  <= d1_ctx;
      d3_ctx  <= d2_ctx;
      d1_sync <= fsc_lock || fsc_tentative;
      d2_sync <= d1_sync;
      d3_sync <= d2_sync;
      d4_sync <= d3_sync;
      d1_tent <= fsc_tentative;
      d2_tent <= d1_tent;
      d3_tent <= d2_tent;
      d4_tent <= d3_tent;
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
    d1_pos1 <= item_pos1;
    d2_pos1 <= d1_pos1;
    d3_pos1 <= d2_pos1;
    d1_desc <= fsc_t2_desc;
    d2_desc <= d1_desc;
    d3_desc <= d2_desc;
  end

  // Frame unit rules on frame starts and the tentative flag
  // They are assumed on the items as the repair stage takes them, three clocks after the ports. A
  // frame start is an on-time item that opens a frame, and one never follows another, because the
  // flywheel moves by a whole frame between them. The tentative flag rises after a clock with
  // neither flag, never right after a frame start, and holds at most one frame start up to the
  // clock of its fall.
  reg last_first;
  reg run_seen;
  reg walk_first;
  reg rules_ok;
  integer starts;

  // An on-time item opens a frame when its position lies below its flywheel step, 1 without a
  // slip, 2 for a skip and 0 for an insert. A dropped item has lost its step.
  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_first
      assign d1_first[gl] = (d1_slip[2*gl+:2] == PKD_SLIP_NONE) ? d1_pos0[gl] :
          (d1_slip[2*gl+:2] == PKD_SLIP_SKIP) && (d1_pos0[gl] || d1_pos1[gl]);
      assign d2_first[gl] = (d2_slip[2*gl+:2] == PKD_SLIP_NONE) ? d2_pos0[gl] :
          (d2_slip[2*gl+:2] == PKD_SLIP_SKIP) && (d2_pos0[gl] || d2_pos1[gl]);
      assign d3_first[gl] = (d3_slip[2*gl+:2] == PKD_SLIP_NONE) ? d3_pos0[gl] :
          (d3_slip[2*gl+:2] == PKD_SLIP_SKIP) && (d3_pos0[gl] || d3_pos1[gl]);
    end
  endgenerate

  always @(*) begin
    walk_first = last_first;
    rules_ok = 1'b1;
    starts = 0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < d3_cnt && !d3_mid[lane]) begin
        if (d3_first[lane]) starts = starts + 1;
        rules_ok = rules_ok && !(d3_first[lane] && walk_first);
        walk_first = d3_first[lane];
      end
    end
  end

  wire tent_rise = d3_tent && !d4_tent;
  wire tent_run = d3_tent || d4_tent;
  wire seen_base = d4_tent && run_seen;

  always @(*) begin
    if (!fv_init) begin
      assume (rules_ok);
      if (tent_rise) assume (!d4_sync && !last_first);
      if (tent_run) assume (starts + (seen_base ? 1 : 0) <= 1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_first <= 1'b0;
      run_seen <= 1'b0;
    end else begin
      last_first <= walk_first;
      run_seen <= d3_tent && (seen_base || starts != 0);
    end
  end

  // Expected entries, numbered in stream order, with one of them chosen at random to follow
  // An entry is {last, first, insert mark, skip mark, tags, midpoint sample, on-time sample}.
  reg [IDX_W-1:0] watch_hold;

  always @(posedge clk) watch_hold <= watch;
  always @(*) if (!fv_init) assume (watch == watch_hold);

  reg [1:0] state;
  reg trial;
  reg [3:0] trial_desc;
  reg trial_first;
  reg abort_q;
  reg lost_q;
  reg untaken_q;
  reg [3:0] untaken_desc_q;
  reg ins_pend;
  reg [3:0] frame_pos;
  reg ever_run;
  reg on_wait;
  reg [15:0] on_smp;
  reg on_tag;
  reg [1:0] on_slip;
  reg on_pos0;
  reg on_pos1;
  reg [3:0] on_desc;
  reg on_reported;
  reg on_first;
  reg [IDX_W-1:0] in_idx;
  reg [IDX_W-1:0] out_idx;
  reg rec_vld;
  reg [ENTRY_W-1:0] rec;
  reg rec_open;
  reg rec_doomed;
  reg [4:0] excess;

  // A SEQ commit follows a clock with seq_idle set, so the repair waited two clocks before it, and
  // the commit withdraws the start permission of its own clock
  reg wait_q1;
  reg wait_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q1 <= 1'b1;
      wait_q2 <= 1'b1;
    end else begin
      wait_q1 <= (state == ST_WAIT);
      wait_q2 <= wait_q1;
    end
  end

  always @(*) if (reg_cmt_seq) assume (wait_q2 && !seq_start_ok);

  // Whether the held item opens a frame, from its own fields
  wire on_opens = (on_slip == PKD_SLIP_NONE) ? on_pos0 :
      (on_slip == PKD_SLIP_SKIP) && (on_pos0 || on_pos1);

  // Mark an entry as the first or last of its frame from its frame position
  function [ENTRY_W-1:0] stamp;
    input [ENTRY_W-3:0] entry;
    input [3:0] pos;
    begin
      stamp = {pos == 4'd15, pos == 4'd0, entry};
    end
  endfunction

  // Pair the delayed items and repair the symbols as the slip table gives
  reg [2:0] push_n;
  reg [ENTRY_W*PUSH_N-1:0] push;
  reg [SYM_IN-1:0] sym_vld;
  reg [32*SYM_IN-1:0] sym_smp;
  reg [2*SYM_IN-1:0] sym_tag;
  reg [2*SYM_IN-1:0] sym_slip;
  reg [SYM_IN-1:0] sym_pos0;
  reg [4*SYM_IN-1:0] sym_desc;
  reg [SYM_IN-1:0] sym_first;
  reg [SYM_IN-1:0] sym_start;
  reg [1:0] next_state;
  reg next_trial;
  reg [3:0] next_trial_desc;
  reg next_trial_first;
  reg next_ins;
  reg [3:0] next_pos;
  reg next_wait;
  reg [15:0] next_smp;
  reg next_tag;
  reg [1:0] next_slip;
  reg next_pos0;
  reg next_pos1;
  reg [3:0] next_desc;
  reg next_reported;
  reg next_first;
  reg lone;
  reg [3:0] lone_desc;
  reg lone_first;
  reg start_formed;
  reg abort;
  reg lost;
  reg untaken;
  reg [3:0] untaken_desc;
  reg untaken_first;
  reg [ENTRY_W-3:0] real_entry;
  reg [ENTRY_W-3:0] hold_entry;
  reg [1:0] slip;
  integer sym_n;
  integer sym;
  integer fill;
  integer closes;

  always @(*) begin
    push_n = 3'd0;
    push = {(ENTRY_W * PUSH_N) {1'b0}};
    sym_vld = {SYM_IN{1'b0}};
    sym_smp = {(32 * SYM_IN) {1'b0}};
    sym_tag = {(2 * SYM_IN) {1'b0}};
    sym_slip = {(2 * SYM_IN) {1'b0}};
    sym_pos0 = {SYM_IN{1'b0}};
    sym_desc = {(4 * SYM_IN) {1'b0}};
    sym_first = {SYM_IN{1'b0}};
    sym_start = {SYM_IN{1'b0}};
    next_state = state;
    next_trial = trial;
    next_trial_desc = trial_desc;
    next_trial_first = trial_first;
    next_ins = ins_pend;
    next_pos = frame_pos;
    next_wait = on_wait;
    next_smp = on_smp;
    next_tag = on_tag;
    next_slip = on_slip;
    next_pos0 = on_pos0;
    next_pos1 = on_pos1;
    next_desc = on_desc;
    next_reported = on_reported;
    next_first = on_first;
    abort = 1'b0;
    lost = 1'b0;
    untaken = 1'b0;
    untaken_desc = 4'd0;
    untaken_first = 1'b0;
    sym_n = 0;
    real_entry = {(ENTRY_W - 2) {1'b0}};
    hold_entry = {(ENTRY_W - 2) {1'b0}};
    slip = PKD_SLIP_NONE;

    // Every on-time item forms one symbol. The next item closes it, a midpoint as its pair and an
    // on-time item alone with a zero midpoint and both tags. An on-time item that opens the next
    // clock closes it alone at the end of this clock when a symbol slot is free. An item reported
    // as an untaken frame start is no frame start when its symbol forms.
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
          sym_desc[4*sym_n+:4] = next_desc;
          sym_first[sym_n] = next_first;
          sym_start[sym_n] = next_first && !next_reported;
          sym_n = sym_n + 1;
        end
        next_wait = 1'b0;
        if (!d3_mid[lane]) begin
          next_reported = 1'b0;
          next_wait = 1'b1;
          next_smp = d3_smp[16*lane+:16];
          next_tag = d3_tag[lane];
          next_slip = d3_slip[2*lane+:2];
          next_pos0 = d3_pos0[lane];
          next_pos1 = d3_pos1[lane];
          next_desc = d3_desc[4*lane+:4];
          next_first = d3_first[lane];
        end
      end
    end
    if (next_wait && d2_cnt != {CNT_W{1'b0}} && !d2_mid[0] && sym_n < SYM_IN) begin
      sym_vld[sym_n] = 1'b1;
      sym_smp[32*sym_n+:32] = {16'd0, next_smp};
      sym_tag[2*sym_n+:2] = 2'b11;
      sym_slip[2*sym_n+:2] = next_slip;
      sym_pos0[sym_n] = next_pos0;
      sym_desc[4*sym_n+:4] = next_desc;
      sym_first[sym_n] = next_first;
      sym_start[sym_n] = next_first && !next_reported;
      next_wait = 1'b0;
    end

    // A held frame start whose clock ends the lock or the tentative frame is reported, unless a
    // frame start formed in that clock
    lone = d4_sync && !d3_sync && next_wait && next_first && !next_reported &&
        ((sym_vld & sym_start) == {SYM_IN{1'b0}});
    lone_desc = next_desc;
    lone_first = next_first;
    if (lone) next_reported = 1'b1;

    // Keep a tentative episode at lock, abandon it without lock, and end an episode in lock with
    // erased entries up to its frame end
    if (next_state == ST_RUN && next_trial && d3_sync && !d3_tent) next_trial = 1'b0;
    if (next_state == ST_RUN && next_trial && !d3_sync) begin
      next_state = ST_WAIT;
      next_trial = 1'b0;
      abort = 1'b1;
      untaken = 1'b1;
      untaken_desc = trial_desc;
      untaken_first = trial_first;
    end
    if (next_state == ST_RUN && !d3_sync) begin
      next_state = ST_FILL;
      lost = 1'b1;
    end

    for (sym = 0; sym < SYM_IN; sym = sym + 1) begin
      if (sym_vld[sym]) begin
        slip = sym_slip[2*sym+:2];
        real_entry = {1'b0, 1'b0, sym_tag[2*sym+:2], sym_smp[32*sym+:32]};
        hold_entry = {next_ins, 1'b1, 2'b11, 32'd0};
        if (next_state == ST_WAIT) begin
          if (seq_start_ok && !abort_q && d3_sync && sym_start[sym]) begin
            next_state = ST_RUN;
            next_trial = d3_tent;
            next_trial_desc = sym_desc[4*sym+:4];
            next_trial_first = sym_first[sym];
            next_ins = 1'b0;
            next_pos = 4'd0;
            // A skipped position 0 is the episode's own, so its placeholder comes first
            if (slip == PKD_SLIP_SKIP && !sym_pos0[sym]) begin
              push[ENTRY_W*push_n+:ENTRY_W] = stamp({1'b0, 1'b1, 2'b11, 32'd0}, next_pos);
              push_n = push_n + 3'd1;
              next_pos = next_pos + 4'd1;
            end
            push[ENTRY_W*push_n+:ENTRY_W] = stamp(real_entry, next_pos);
            push_n = push_n + 3'd1;
            next_pos = next_pos + 4'd1;
          end
        end else if (next_state == ST_RUN) begin
          if (slip == PKD_SLIP_INSERT) begin
            next_ins = 1'b1;
          end else if (slip == PKD_SLIP_SKIP && sym_pos0[sym] && next_pos == 4'd0) begin
            // The missing symbol ended a dropped frame
            push[ENTRY_W*push_n+:ENTRY_W] = stamp(real_entry | {next_ins, 35'd0}, next_pos);
            push_n = push_n + 3'd1;
            next_ins = 1'b0;
            next_pos = next_pos + 4'd1;
          end else if (slip == PKD_SLIP_SKIP) begin
            push[ENTRY_W*push_n+:ENTRY_W] = stamp(hold_entry, next_pos);
            push[ENTRY_W*(push_n+1)+:ENTRY_W] = stamp(real_entry, next_pos + 4'd1);
            push_n = push_n + 3'd2;
            next_ins = 1'b0;
            next_pos = next_pos + 4'd2;
          end else if (slip == PKD_SLIP_DROP) begin
            // A dropped frame completes a short frame before it with one placeholder
            if (next_pos != 4'd0) begin
              push[ENTRY_W*push_n+:ENTRY_W] = stamp(hold_entry, next_pos);
              push_n = push_n + 3'd1;
              next_ins = 1'b0;
              next_pos = next_pos + 4'd1;
            end
          end else begin
            push[ENTRY_W*push_n+:ENTRY_W] = stamp(real_entry | {next_ins, 35'd0}, next_pos);
            push_n = push_n + 3'd1;
            next_ins = 1'b0;
            next_pos = next_pos + 4'd1;
          end
        end

        // Report a frame start outside an episode, whatever the lock state
        if (sym_start[sym] && next_state != ST_RUN) begin
          untaken = 1'b1;
          untaken_desc = sym_desc[4*sym+:4];
          untaken_first = sym_first[sym];
        end
      end
    end

    start_formed = (sym_vld & sym_start) != {SYM_IN{1'b0}};
    if (lone && !untaken) begin
      untaken = 1'b1;
      untaken_desc = lone_desc;
      untaken_first = lone_first;
    end

    // Complete the frame with erased entries, two a clock
    if (state == ST_FILL) begin
      for (fill = 0; fill < 2; fill = fill + 1) begin
        if (next_state == ST_FILL && next_pos == 4'd0) begin
          next_state = ST_END;
        end else if (next_state == ST_FILL) begin
          push[ENTRY_W*push_n+:ENTRY_W] = stamp({2'b00, 2'b11, 32'd0}, next_pos);
          push_n = push_n + 3'd1;
          next_pos = next_pos + 4'd1;
        end
      end
    end

    // A SEQ commit abandons the episode that it meets
    if (reg_cmt_seq && state != ST_WAIT) begin
      next_state = ST_WAIT;
      next_trial = 1'b0;
      abort = 1'b1;
      lost = 1'b0;
      untaken = 1'b1;
      untaken_desc = trial_desc;
      untaken_first = trial_first;
      push_n = 3'd0;
    end
  end

  // No other frame start forms beside the episode start that a commit meets, because frames are at
  // least 256 symbols long (FRAME_LEN) and that start came at most two clocks before. The frame
  // unit rules above keep frame starts only one item apart.
  always @(*) if (reg_cmt_seq && state != ST_WAIT) assume (!start_formed && !lone);

  // Bound the entries beyond the two a clock that the queue gives back
  wire [5:0] excess_sum = {1'b0, excess} + {3'd0, push_n};
  wire [4:0] excess_next = (excess_sum > 6'd2) ? excess_sum[4:0] - 5'd2 : 5'd0;

  always @(*) if (!fv_init) assume (excess_next <= EXCESS_MAX);

  // Output entries of the current word. The first entry of a word shows its frame start and the
  // second its frame end.
  wire [ENTRY_W-3:0] out_0 = {
    seq_in_wd_mark[1], seq_in_wd_mark[0], seq_in_wd_tag[1:0], seq_in_wd_data[31:0]
  };
  wire [ENTRY_W-3:0] out_1 = {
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
      state <= ST_WAIT;
      trial <= 1'b0;
      trial_desc <= 4'd0;
      trial_first <= 1'b0;
      abort_q <= 1'b0;
      lost_q <= 1'b0;
      untaken_q <= 1'b0;
      untaken_desc_q <= 4'd0;
      ins_pend <= 1'b0;
      frame_pos <= 4'd0;
      ever_run <= 1'b0;
      on_wait <= 1'b0;
      on_smp <= 16'd0;
      on_tag <= 1'b0;
      on_slip <= 2'd0;
      on_pos0 <= 1'b0;
      on_pos1 <= 1'b0;
      on_desc <= 4'd0;
      on_reported <= 1'b0;
      on_first <= 1'b0;
      in_idx <= {IDX_W{1'b0}};
      out_idx <= {IDX_W{1'b0}};
      rec_vld <= 1'b0;
      rec <= {ENTRY_W{1'b0}};
      rec_open <= 1'b0;
      rec_doomed <= 1'b0;
      excess <= 5'd0;
    end else begin
      last_on <= prev_on;
      gap <= (fsc_t2_cnt == {CNT_W{1'b0}});
      state <= (state == ST_END && seq_restart) ? ST_WAIT : next_state;
      trial <= next_trial;
      trial_desc <= next_trial_desc;
      trial_first <= next_trial_first;
      abort_q <= abort;
      lost_q <= lost;
      untaken_q <= untaken;
      untaken_desc_q <= untaken_desc;
      ins_pend <= next_ins;
      frame_pos <= next_pos;
      ever_run <= ever_run || (next_state == ST_RUN);
      on_wait <= next_wait;
      on_smp <= next_smp;
      on_tag <= next_tag;
      on_slip <= next_slip;
      on_pos0 <= next_pos0;
      on_pos1 <= next_pos1;
      on_desc <= next_desc;
      on_reported <= next_reported;
      on_first <= next_first;
      excess <= excess_next;
      in_idx <= in_idx + {{(IDX_W - 3) {1'b0}}, push_n};

      // An abandoned episode drops every entry that has not left
      if (abort) begin
        out_idx <= in_idx + {{(IDX_W - 3) {1'b0}}, push_n};
      end else if (seq_in_wd_valid) begin
        out_idx <= out_idx + 2'd2;
      end

      // Follow the chosen entry, and the fate of the tentative frame it belongs to
      if (in_hit) begin
        rec_vld <= 1'b1;
        rec <= push[ENTRY_W*watch_ofs[1:0]+:ENTRY_W];
        rec_open <= d3_tent && (state != ST_FILL);
        rec_doomed <= 1'b0;
      end else begin
        if (out_hit_0 || out_hit_1 || abort) begin
          rec_vld  <= 1'b0;
          rec_open <= 1'b0;
        end else if (rec_open && !d3_tent) begin
          rec_open   <= 1'b0;
          rec_doomed <= !d3_sync;
        end
      end
    end
  end

  // Where the followed entry sits, counted from the oldest entry not yet out
  wire [IDX_W-1:0] in_flight = in_idx - out_idx;
  wire [IDX_W-1:0] rec_ofs = watch - out_idx;
  wire [IDX_W-1:0] queue_ofs = rec_ofs - (seq_in_wd_valid ? 2'd2 : 2'd0);
  wire in_word = seq_in_wd_valid && (rec_ofs < 2);
  wire [3:0] rec_slot = u_in.seq_fifo_rd + queue_ofs[3:0];
  wire [43:0] rec_fifo = u_in.seq_fifo[rec_slot];

  // Count the entries of the open frame as the unit pushes them
  reg [3:0] frame_cnt;
  reg [3:0] frame_cnt_next;
  reg frame_ok;
  reg [43:0] pushed;
  integer slot;

  always @(*) begin
    frame_cnt_next = frame_cnt;
    frame_ok = 1'b1;
    pushed = 44'd0;
    for (slot = 0; slot < PUSH_N; slot = slot + 1) begin
      if (slot < u_in.rep_n) begin
        pushed = u_in.rep_push[44*slot+:44];
        frame_ok = frame_ok && (pushed[42] == (frame_cnt_next == 4'd0)) &&
            (pushed[43] == (frame_cnt_next == 4'd15));
        frame_cnt_next = frame_cnt_next + 4'd1;
      end
    end
    if (u_in.rep_abort) frame_cnt_next = 4'd0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cnt <= 4'd0;
    end else begin
      frame_cnt <= frame_cnt_next;
    end
  end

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
            && (u_in.u_pair.seq_pos0_s0[lane] == d1_pos0[lane])
            && (u_in.u_pair.seq_first_s0[lane] == d1_first[lane])
            && (u_in.u_pair.seq_desc_s0[4*lane+:4] == d1_desc[4*lane+:4]);
      end
      if (lane < d2_cnt) begin
        stage_ok = stage_ok && (u_in.u_pair.seq_smp_s1[16*lane+:16] == d2_smp[16*lane+:16])
            && (u_in.u_pair.seq_tag_s1[lane] == d2_tag[lane]) && (u_in.u_pair.seq_mid_s1[lane] == d2_mid[lane])
            && (u_in.u_pair.seq_slip_s1[2*lane+:2] == d2_slip[2*lane+:2])
            && (u_in.u_pair.seq_pos0_s1[lane] == d2_pos0[lane])
            && (u_in.u_pair.seq_first_s1[lane] == d2_first[lane])
            && (u_in.u_pair.seq_desc_s1[4*lane+:4] == d2_desc[4*lane+:4]);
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
      // Every entry leaves once, in order, with its samples, tags, marks and frame flags, and a
      // word never starts a frame in its second entry or ends one in its first
      if (out_hit_0) assert (rec_vld && out_0 == rec[ENTRY_W-3:0] && seq_in_wd_fs == rec[36] && !rec[37]);
      if (out_hit_1) assert (rec_vld && out_1 == rec[ENTRY_W-3:0] && seq_in_wd_fl == rec[37] && !rec[36]);
      assert (in_flight <= FLIGHT_MAX);
      assert (!seq_in_ovf);

      // An entry of a tentative frame leaves only while the window assignment is held, and never
      // after the frame has ended without lock
      if (out_hit_0 || out_hit_1) assert (!rec_doomed && (!rec_open || seq_in_hold));

      // The hold covers exactly the undecided tentative episode and the clock of its clear
      assert (seq_in_hold == (trial || abort_q));

      // Each frame the unit pushes holds 16 entries, first and last marked, and the frame open at
      // the loss of lock is complete when the unit ends
      assert (frame_ok);
      if (u_in.seq_state == ST_WAIT || u_in.seq_state == ST_END) assert (frame_cnt == 4'd0);
      if (seq_in_end) assert (in_flight == {IDX_W{1'b0}});

      // Frames not taken are reported in the clock the design gives, with their descriptor, and
      // only at a frame start. An abandoned episode is reported in the clock after, with the
      // descriptor of its first symbol, and no other frame is reported while it is undecided.
      assert (seq_in_untaken == untaken_q);
      if (untaken_q) assert (seq_in_untaken_desc == untaken_desc_q);
      if (untaken) assert (untaken_first);
      if (u_in.rep_abort) assert (u_in.rep_untaken && u_in.rep_untaken_desc == trial_desc);
      if (trial && !u_in.rep_abort) assert (!u_in.rep_untaken);
      if (u_in.rep_abort) assert (u_in.rep_n == 0 && !u_in.seq_lone_untaken && !start_formed);
      assert (seq_in_lost == lost_q && seq_in_abort == abort_q);

      // Relate the delay stages to the input registers of the unit
      assert (d1_cnt <= LANES && d2_cnt <= LANES && d3_cnt <= LANES);
      assert (u_in.u_pair.seq_cnt_s0 == d1_cnt && u_in.u_pair.seq_cnt_s1 == d2_cnt);
      assert (stage_ok && ctx_ok);
      assert (age <= 3'd3);
      assert (u_in.u_pair.seq_lock_s0 == d1_sync && u_in.u_pair.seq_lock_s1 == d2_sync);
      assert (u_in.seq_lock_s2 == d3_sync);
      assert (u_in.seq_tent_s0 == d1_tent && u_in.seq_tent_s1 == d2_tent);
      assert (u_in.seq_tent_s2 == d3_tent);
      if (age < 3'd1) assert (d1_cnt == 0 && d2_cnt == 0 && d3_cnt == 0);
      if (age < 3'd2) assert (d2_cnt == 0 && d3_cnt == 0);
      if (age < 3'd3) assert (d3_cnt == 0 && !on_wait && state == ST_WAIT && excess == 5'd0);
      if (age >= 3'd1) assert (u_in.seq_lay_frame_last == 16'd15);

      // Relate the pairing stage and the paired symbols to the reference
      assert (u_in.u_pair.seq_pend_vld == next_wait);
      if (next_wait) begin
        assert (u_in.u_pair.seq_pend_smp == next_smp && u_in.u_pair.seq_pend_tag == next_tag);
        assert (u_in.u_pair.seq_pend_slip == next_slip && u_in.u_pair.seq_pend_pos0 == next_pos0);
        assert (u_in.u_pair.seq_pend_first == next_first);
        assert (u_in.u_pair.seq_pend_desc == next_desc);
      end
      assert (u_in.u_pair.seq_pend_reported == next_reported);
      if (next_reported) assert (u_in.u_pair.seq_pend_first && next_first);
      assert (u_in.seq_lone_untaken == lone);
      if (lone) assert (u_in.seq_lone_desc == lone_desc);
      assert (closes <= SYM_IN);
      assert (u_in.seq_sym_vld_s2 == sym_vld);
      for (sym = 0; sym < SYM_IN; sym = sym + 1) begin
        if (sym_vld[sym]) begin
          assert (u_in.seq_sym_smp_s2[32*sym+:32] == sym_smp[32*sym+:32]);
          assert (u_in.seq_sym_tag_s2[2*sym+:2] == sym_tag[2*sym+:2]);
          assert (u_in.seq_sym_slip_s2[2*sym+:2] == sym_slip[2*sym+:2]);
          assert (u_in.seq_sym_pos0_s2[sym] == sym_pos0[sym]);
          assert (u_in.seq_sym_first_s2[sym] == sym_start[sym]);
          assert (u_in.seq_sym_desc_s2[4*sym+:4] == sym_desc[4*sym+:4]);
        end
      end

      // Relate the repair state to the reference
      assert (u_in.seq_state == state && u_in.seq_trial == trial && u_in.seq_in_abort == abort_q);
      if (trial) assert (state == ST_RUN && u_in.seq_trial_desc == trial_desc);
      assert (u_in.seq_ins_pend == ins_pend);
      assert (u_in.seq_next_pos == {12'd0, frame_pos});
      if (ever_run) assert (u_in.seq_frame_last == 16'd15);
      if (state != ST_WAIT) assert (ever_run && frame_cnt == frame_pos);
      assert (!u_in.seq_skip);
      assert (u_in.rep_n == push_n);
      assert (u_in.rep_untaken == untaken);
      if (untaken) assert (u_in.rep_untaken_desc == untaken_desc);
      assert (u_in.seq_in_untaken == untaken_q && u_in.seq_in_lost == lost_q);

      // Relate the reference to the frame unit rules
      if (trial) assert (d4_tent && run_seen && trial_first);
      assert (last_first == on_first);
      assert (on_first == on_opens);
      if (on_reported) assert (on_first);
      if (trial && on_wait) assert (!on_first);
      if (d4_tent && on_first) assert (run_seen);
      if (state == ST_RUN) assert (d4_sync);
      if (state == ST_RUN && !trial) assert (!d4_tent);

      // Relate the queue to the entries in flight
      assert (u_in.seq_fifo_cnt <= FILL_MAX && u_in.seq_fifo_cnt <= {1'b0, excess} + 5'd3);
      assert (u_in.seq_fifo_wr - u_in.seq_fifo_rd == u_in.seq_fifo_cnt[3:0]);
      assert (in_flight == {1'b0, u_in.seq_fifo_cnt} + (seq_in_wd_valid ? 6'd2 : 6'd0));
      assert (rec_vld == (rec_ofs < in_flight));
      if (rec_vld && !in_word) begin
        assert ({rec_fifo[43:42], rec_fifo[35:0]} == rec);
      end
      if (!rec_vld) assert (!rec_open);
      if (rec_vld) assert (!rec_doomed);

      // Every frame starts on the first entry of a word, because each episode starts with an
      // even count of entries in flight
      if (state == ST_WAIT) assert (!in_flight[0]);
      else assert (in_flight[0] == frame_pos[0]);
      if (rec_vld) assert (!(rec[36] && rec[37]) && (!rec[36] || !rec_ofs[0]) && (!rec[37] || rec_ofs[0]));
      if (rec_open) assert (trial && d4_tent);
    end
  end

  // Reachable cases, for a cover run of this harness
  always @(posedge clk) begin
    if (rst_n && !fv_init) begin
      fv_cover_skip : cover (out_hit_0 && rec[34] && !rec[35]);
      fv_cover_insert : cover (out_hit_1 && rec[35] && !rec[34]);
      fv_cover_drop : cover (state == ST_RUN && sym_vld[0] && sym_slip[1:0] == PKD_SLIP_DROP && push_n != 0);
      fv_cover_wrap : cover (state == ST_RUN && next_state == ST_RUN && next_pos < frame_pos);
      fv_cover_full : cover (push_n == PUSH_N && sym_vld[SYM_IN-1]);
      fv_cover_alone : cover (state == ST_RUN && sym_vld[0] && d3_cnt == 0);
      fv_cover_kept : cover (trial && !next_trial && next_state == ST_RUN && seq_in_wd_valid);
      fv_cover_abandon : cover (u_in.rep_abort && in_flight > 2);
      fv_cover_commit : cover (reg_cmt_seq && u_in.rep_abort && !trial && in_flight > 0);
      fv_cover_fill : cover (out_hit_1 && rec[37] && rec[35:0] == {2'b00, 2'b11, 32'd0});
      fv_cover_lone : cover (lone && next_state == ST_FILL);
      fv_cover_open_skip : cover (state == ST_WAIT && next_state == ST_RUN && push[34]);
    end
  end

endmodule
