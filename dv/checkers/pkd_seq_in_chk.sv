// Slip repair reference checker

module pkd_seq_in_ref_chk #(
    parameter integer LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [((LANES > 1) ? $clog2(LANES + 1) : 1)-1:0] fsc_t2_cnt,
    input logic [16*LANES-1:0] fsc_t2_i,
    input logic [16*LANES-1:0] fsc_t2_q,
    input logic [LANES-1:0] fsc_t2_tag,
    input logic [LANES-1:0] fsc_t2_mid,
    input logic [2*LANES-1:0] fsc_t2_slip,
    input logic [16*LANES-1:0] fsc_t2_pos,
    input logic fsc_lock,
    input logic fsc_tentative,
    input logic [3:0] cfg_qshift,
    input logic [15:0] cfg_frame_len,
    input logic seq_start_ok,
    input logic seq_room_ok,
    input logic seq_restart,
    input logic reg_cmt_seq,
    input logic seq_in_wd_valid,
    input logic [63:0] seq_in_wd_data,
    input logic [3:0] seq_in_wd_tag,
    input logic [3:0] seq_in_wd_mark,
    input logic seq_in_wd_fs,
    input logic seq_in_wd_fl,
    input logic seq_in_hold,
    input logic seq_in_end
);

  `include "pkd_defs.vh"

  localparam integer DELAY = 3;
  localparam integer SYM_IN = (LANES > 1) ? LANES / 2 : 1;

  typedef enum logic [1:0] {
    REF_WAIT,
    REF_RUN,
    REF_SKIP,
    REF_DONE
  } ref_state_t;

  typedef struct packed {
    logic [3:0] cnt;
    logic [16*LANES-1:0] i;
    logic [16*LANES-1:0] q;
    logic [LANES-1:0] tag;
    logic [LANES-1:0] mid;
    logic [2*LANES-1:0] slip;
    logic [LANES-1:0] first;
    logic [LANES-1:0] pos0;
    logic lock;
    logic tent;
  } items_t;

  // Round half to even and saturate to INT8
  function automatic logic [7:0] quant(input logic [15:0] value, input logic [3:0] shift);
    int wide;
    int floor_val;
    int rest;
    int half;
    wide = int'($signed(value));
    floor_val = wide >>> shift;
    rest = wide - (floor_val <<< shift);
    half = (shift == 0) ? 0 : (1 << (shift - 1));
    if (shift != 0 && (rest > half || (rest == half && floor_val[0]))) floor_val++;
    if (floor_val > 127) return 8'h7F;
    if (floor_val < -128) return 8'h80;
    return floor_val[7:0];
  endfunction

  // Follow each item to the clock in which the repair takes its symbol
  items_t items_d[DELAY];
  items_t items_now;
  logic [3:0] qshift_d[DELAY-1];
  logic [15:0] frame_len_d;

  always_comb begin
    items_now.cnt  = 4'(fsc_t2_cnt);
    items_now.i    = fsc_t2_i;
    items_now.q    = fsc_t2_q;
    items_now.tag  = fsc_t2_tag;
    items_now.mid  = fsc_t2_mid;
    items_now.slip = fsc_t2_slip;
    items_now.lock = fsc_lock;
    items_now.tent = fsc_tentative;
    // An on-time item opens a frame when the flywheel step it took carried the position past the
    // frame end, which puts it below the step
    for (int lane = 0; lane < LANES; lane++) begin
      items_now.pos0[lane] = (fsc_t2_pos[16*lane+:16] == 16'd0);
      case (fsc_t2_slip[2*lane+:2])
        PKD_SLIP_NONE: items_now.first[lane] = (fsc_t2_pos[16*lane+:16] < 16'd1);
        PKD_SLIP_SKIP: items_now.first[lane] = (fsc_t2_pos[16*lane+:16] < 16'd2);
        default: items_now.first[lane] = 1'b0;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < DELAY; k++) items_d[k] <= '0;
    end else begin
      items_d[0] <= items_now;
      for (int k = 1; k < DELAY; k++) items_d[k] <= items_d[k-1];
    end
  end

  always @(posedge clk) begin
    qshift_d[0] <= cfg_qshift;
    for (int k = 1; k < DELAY - 1; k++) qshift_d[k] <= qshift_d[k-1];
    frame_len_d <= cfg_frame_len;
  end

  // Mark an entry as the first or last of its frame
  function automatic logic [37:0] stamp(input logic [35:0] entry, input int at, input int length);
    return {at == length - 1, at == 0, entry};
  endfunction

  // Reference pairing, repair and symbol queue
  // An entry is {last, first, insert mark, skip mark, tags, midpoint sample, on-time sample}.
  logic [37:0] expect_q[$];
  ref_state_t state;
  int pos;
  int len;
  logic ins;
  logic on_vld;
  logic [15:0] on_smp;
  logic on_tag;
  logic [1:0] on_slip;
  logic on_first;
  logic on_pos0;
  logic on_reported;
  logic lock_seen;
  logic lost_track;
  logic trial;
  logic aborted;

  always @(posedge clk or negedge rst_n) begin
    items_t it;
    logic [15:0] smp;
    logic [35:0] real_entry;
    logic [35:0] hold;
    logic start_first;
    logic start_pos0;
    logic start_formed;
    logic start_now;
    logic resumed;
    items_t nx;
    logic close_now;
    logic [35:0] close_entry;
    logic [35:0] f_entry[LANES+1];
    logic [1:0] f_slip[LANES+1];
    logic f_first[LANES+1];
    logic f_pos0[LANES+1];
    logic [1:0] sl;
    int formed;
    if (!rst_n) begin
      expect_q.delete();
      state <= REF_WAIT;
      pos <= 0;
      len <= 0;
      ins <= 1'b0;
      on_vld <= 1'b0;
      on_reported <= 1'b0;
      lock_seen <= 1'b0;
      lost_track <= 1'b0;
      trial <= 1'b0;
      aborted <= 1'b0;
    end else begin
      automatic ref_state_t st = state;
      automatic int p = pos;
      automatic int n = len;
      automatic logic in_mark = ins;
      automatic logic ov = on_vld;
      automatic logic [15:0] os = on_smp;
      automatic logic ot = on_tag;
      automatic logic [1:0] osl = on_slip;
      automatic logic of = on_first;
      automatic logic op = on_pos0;
      automatic logic orp = on_reported;
      automatic logic tr = trial;
      automatic logic abandon = 1'b0;
      automatic logic sync;
      it = items_d[DELAY-1];
      sync = it.lock || it.tent;
      nx = items_d[DELAY-2];
      start_formed = 1'b0;

      // An episode begun on a tentative frame is kept once lock is declared, and abandoned with
      // every entry still queued when the frame ends without lock
      if ((st == REF_RUN || st == REF_SKIP) && tr && it.lock) tr = 1'b0;
      if ((st == REF_RUN || st == REF_SKIP) && tr && !sync) begin
        expect_q.delete();
        p  = 0;
        tr = 1'b0;
        abandon = 1'b1;
        st = REF_WAIT;
      end

      // A SEQ commit abandons the episode that it meets, whatever its state
      if (reg_cmt_seq && st != REF_WAIT) begin
        expect_q.delete();
        p  = 0;
        tr = 1'b0;
        abandon = 1'b1;
        st = REF_WAIT;
      end

      // Loss of lock completes the open frame with erased entries
      if ((st == REF_RUN || st == REF_SKIP) && !sync) begin
        if (p != 0) begin
          for (int k = p; k < n; k++) expect_q.push_back(stamp({2'b00, 2'b11, 32'd0}, k, n));
        end
        p  = 0;
        st = REF_DONE;
      end

      // Pair the items. An on-time item whose next item is on-time too closes alone, erased with a
      // zero midpoint, at the end of the clock before that item when the clock has room.
      formed = 0;
      for (int lane = 0; lane <= LANES; lane++) begin
        close_now = 1'b0;
        if (lane < int'(it.cnt)) begin
          smp = {quant(it.q[16*lane+:16], qshift_d[DELAY-2]), quant(it.i[16*lane+:16],
                                                                     qshift_d[DELAY-2])};
          close_now = ov;
          close_entry = it.mid[lane] ? {2'b00, it.tag[lane], ot, smp, os}
                                     : {2'b00, 2'b11, 16'd0, os};
        end else if (lane == LANES) begin
          close_now   = ov && nx.cnt != 0 && !nx.mid[0] && formed < SYM_IN;
          close_entry = {2'b00, 2'b11, 16'd0, os};
        end
        if (close_now) begin
          f_entry[formed] = close_entry;
          f_slip[formed]  = osl;
          f_first[formed] = of && !orp;
          f_pos0[formed]  = op;
          formed++;
          ov = 1'b0;
        end
        if (lane < int'(it.cnt) && !it.mid[lane]) begin
          orp = 1'b0;
          ov  = 1'b1;
          os  = smp;
          ot  = it.tag[lane];
          osl = it.slip[2*lane+:2];
          of  = it.first[lane];
          op  = it.pos0[lane];
        end
      end

      // Repair the symbols as the slip table gives
      for (int k = 0; k < formed; k++) begin
        start_first = f_first[k];
        start_pos0 = f_pos0[k];
        sl = f_slip[k];
        start_formed = start_formed || start_first;
        real_entry = f_entry[k];
        hold = {in_mark, 1'b1, 2'b11, 32'd0};
        start_now = 1'b0;
        resumed = 1'b0;
        if (st == REF_WAIT) begin
          // An episode starts at a frame start, behind a placeholder when its first symbol was
          // skipped
          if (seq_start_ok && !aborted && seq_room_ok && sync && start_first) begin
            st = REF_RUN;
            tr = it.tent;
            start_now = 1'b1;
            in_mark = 1'b0;
            n = int'(frame_len_d);
            p = 0;
            if (sl == PKD_SLIP_SKIP && !start_pos0) begin
              expect_q.push_back(stamp({2'b01, 2'b11, 32'd0}, p, n));
              p++;
            end
            expect_q.push_back(stamp(real_entry, p, n));
            p = (p == n - 1) ? 0 : p + 1;
          end
        end else begin
          // A frame that finds no room is dropped whole up to the next frame start
          if (st == REF_SKIP && seq_room_ok && start_first) begin
            st = REF_RUN;
            resumed = 1'b1;
          end
        end
        if (st == REF_RUN && !start_now) begin
          case (sl)
            PKD_SLIP_INSERT: in_mark = 1'b1;
            PKD_SLIP_SKIP, PKD_SLIP_DROP: begin
              if (sl == PKD_SLIP_SKIP && !(start_pos0 && p == 0) && p == 0 && !seq_room_ok) begin
                st = REF_SKIP;
              end else if ((sl == PKD_SLIP_SKIP && !(start_pos0 && p == 0)) ||
                           (sl == PKD_SLIP_DROP && p != 0)) begin
                if (p == 0) n = int'(frame_len_d);
                expect_q.push_back(stamp(hold, p, n));
                in_mark = 1'b0;
                p = (p == n - 1) ? 0 : p + 1;
              end
              if (sl == PKD_SLIP_SKIP && st == REF_RUN && p == 0 && !seq_room_ok &&
                  !start_now) begin
                st = REF_SKIP;
              end else if (sl == PKD_SLIP_SKIP && st == REF_RUN) begin
                if (p == 0) n = int'(frame_len_d);
                expect_q.push_back(stamp(real_entry | {in_mark, 35'd0}, p, n));
                in_mark = 1'b0;
                p = (p == n - 1) ? 0 : p + 1;
              end
            end
            default: begin
              if (p == 0 && !seq_room_ok && !resumed) begin
                st = REF_SKIP;
              end else begin
                if (p == 0) n = int'(frame_len_d);
                expect_q.push_back(stamp(real_entry | {in_mark, 35'd0}, p, n));
                in_mark = 1'b0;
                p = (p == n - 1) ? 0 : p + 1;
              end
            end
          endcase
        end
      end

      // Mark a held frame start as untaken when lock falls
      // The mark is set in any state and holds until the next on-time item, so the item's symbol
      // starts no frame and counts as no frame start even when its midpoint arrives in lock.
      if (lock_seen && !sync && ov && of && !orp && !start_formed) begin
        orp = 1'b1;
      end
      lock_seen <= sync;
      aborted <= abandon;

      // A restart is placed only once the unit reports its end
      if (seq_restart) begin
        if (st == REF_DONE && seq_in_end) st = REF_WAIT;
        else if (st == REF_DONE || seq_in_end) lost_track <= 1'b1;
      end

      state <= st;
      trial <= tr;
      pos <= p;
      len <= n;
      ins <= in_mark;
      on_vld <= ov;
      on_smp <= os;
      on_tag <= ot;
      on_slip <= osl;
      on_first <= of;
      on_pos0 <= op;
      on_reported <= orp;

      if (seq_in_wd_valid && expect_q.size() >= 2) begin
        void'(expect_q.pop_front());
        void'(expect_q.pop_front());
      end
    end
  end

  // A word shows the frame start of its first entry and the frame end of its second, so a frame
  // never starts in the second entry or ends in the first
  logic [37:0] out_0;
  logic [37:0] out_1;
  logic ref_match;

  always_comb begin
    out_0 = {1'b0, seq_in_wd_fs, seq_in_wd_mark[1], seq_in_wd_mark[0], seq_in_wd_tag[1:0],
             seq_in_wd_data[31:0]};
    out_1 = {seq_in_wd_fl, 1'b0, seq_in_wd_mark[3], seq_in_wd_mark[2], seq_in_wd_tag[3:2],
             seq_in_wd_data[63:32]};
    ref_match = expect_q.size() >= 2 && expect_q[0] == out_0 && expect_q[1] == out_1;
  end

  fv_ref_entries :
  assert property (@(posedge clk) disable iff (!rst_n || lost_track) seq_in_wd_valid |-> ref_match)
  else $error("symbol word %h marks %b tags %b first %b last %b differs from the repaired input stream",
              seq_in_wd_data, seq_in_wd_mark, seq_in_wd_tag, seq_in_wd_fs, seq_in_wd_fl);

  // Words of an undecided tentative episode leave only while the window assignment is held
  fv_tent_hold :
  assert property (@(posedge clk) disable iff (!rst_n || lost_track)
      seq_in_wd_valid && trial |-> seq_in_hold)
  else $error("a word of an undecided tentative episode left without the window hold");

endmodule

bind pkd_seq_in pkd_seq_in_ref_chk #(
    .LANES(LANES)
) u_pkd_seq_in_ref_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fsc_t2_cnt     (fsc_t2_cnt),
    .fsc_t2_i       (fsc_t2_i),
    .fsc_t2_q       (fsc_t2_q),
    .fsc_t2_tag     (fsc_t2_tag),
    .fsc_t2_mid     (fsc_t2_mid),
    .fsc_t2_slip    (fsc_t2_slip),
    .fsc_t2_pos     (fsc_t2_pos),
    .fsc_lock       (fsc_lock),
    .fsc_tentative  (fsc_tentative),
    .cfg_qshift     (cfg_qshift),
    .cfg_frame_len  (cfg_frame_len),
    .seq_start_ok   (seq_start_ok),
    .seq_room_ok    (seq_room_ok),
    .seq_restart    (seq_restart),
    .reg_cmt_seq    (reg_cmt_seq),
    .seq_in_wd_valid(seq_in_wd_valid),
    .seq_in_wd_data (seq_in_wd_data),
    .seq_in_wd_tag  (seq_in_wd_tag),
    .seq_in_wd_mark (seq_in_wd_mark),
    .seq_in_wd_fs   (seq_in_wd_fs),
    .seq_in_wd_fl   (seq_in_wd_fl),
    .seq_in_hold    (seq_in_hold),
    .seq_in_end     (seq_in_end)
);
