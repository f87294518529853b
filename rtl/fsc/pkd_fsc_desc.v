// Frame descriptor table

module pkd_fsc_desc (
    clk,
    rst_n,
    fsc_cnt_t,
    fsc_mid_t,
    fsc_type_t,
    fsc_info_t,
    fsc_fnum_t,
    fsc_state,
    fsc_frame_start_s1,
    fsc_frame_num,
    fsc_unlock,
    fsc_try_start,
    fsc_try_fail,
    fsc_car_hdr_valid,
    fsc_car_hdr_mode,
    fsc_car_hdr_erased,
    fsc_car_seg_valid,
    fsc_car_seg_uw,
    fsc_car_seg_desc,
    fsc_car_seg_bad,
    fsc_seg_on,
    reg_frame_page,
    fsc_mode_tab,
    dmap_frame_done,
    dmap_frame_desc,
    seq_frame_untaken,
    seq_untaken_desc,
    fsc_out_fall,
    fsc_desc_tab,
    fsc_seg_tab,
    fsc_evt_seg_erase,
    fsc_drop_next,
    fsc_next_busy,
    fsc_erase_tab,
    fsc_frame_start,
    fsc_frame_page,
    fsc_frame_untaken,
    fsc_untaken_page,
    fsc_evt_frame_drop,
    fsc_last_mode
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fsc_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer INFO_W = 9;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_cnt_t;
  input wire [LANES-1:0] fsc_mid_t;
  input wire [2*LANES-1:0] fsc_type_t;
  input wire [LANES*INFO_W-1:0] fsc_info_t;
  input wire [15:0] fsc_fnum_t;
  input wire [1:0] fsc_state;
  input wire fsc_frame_start_s1;
  input wire [15:0] fsc_frame_num;
  input wire fsc_unlock;
  input wire fsc_try_start;
  input wire fsc_try_fail;
  input wire fsc_car_hdr_valid;
  input wire [3:0] fsc_car_hdr_mode;
  input wire fsc_car_hdr_erased;
  input wire fsc_car_seg_valid;
  input wire fsc_car_seg_uw;
  input wire [PKD_DESC_IDX_W-1:0] fsc_car_seg_desc;
  input wire fsc_car_seg_bad;
  input wire fsc_seg_on;
  input wire reg_frame_page;
  input wire [31:0] fsc_mode_tab;
  input wire dmap_frame_done;
  input wire [PKD_DESC_IDX_W-1:0] dmap_frame_desc;
  input wire seq_frame_untaken;
  input wire [PKD_DESC_IDX_W-1:0] seq_untaken_desc;
  input wire fsc_out_fall;
  output reg [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  output reg [PKD_DESC_N*PKD_SEG_W-1:0] fsc_seg_tab;
  output reg [PKD_EVT_W-1:0] fsc_evt_seg_erase;
  output wire fsc_drop_next;
  output wire fsc_next_busy;
  output reg [PKD_DESC_N-1:0] fsc_erase_tab;
  output reg fsc_frame_start;
  output reg fsc_frame_page;
  output reg fsc_frame_untaken;
  output reg fsc_untaken_page;
  output reg [PKD_EVT_W-1:0] fsc_evt_frame_drop;
  output reg [3:0] fsc_last_mode;

  integer l;

  // Entries that frames in flight still hold
  reg [PKD_DESC_N-1:0] fsc_desc_busy;
  wire [3:0] fsc_next_desc = fsc_frame_num[3:0] + 4'd1;
  assign fsc_next_busy = fsc_desc_busy[fsc_next_desc];
  assign fsc_drop_next = (fsc_state == PKD_FSC_STATE_LOCK) && fsc_next_busy;

  // Note the frame of the header passing the tap
  reg [15:0] fsc_hdr_frame;
  reg fsc_hdr_seen;

  always @(*) begin
    fsc_hdr_seen = 1'b0;
    for (l = 0; l < LANES; l = l + 1) begin
      if ((l < fsc_cnt_t) && !fsc_mid_t[l] && fsc_info_t[INFO_W*l]
          && (fsc_type_t[2*l+:2] == PKD_TYPE_HDR)) begin
        fsc_hdr_seen = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_hdr_frame <= 16'd0;
    end else if (fsc_hdr_seen) begin
      fsc_hdr_frame <= fsc_fnum_t;
    end
  end

  // Allocate an entry at each frame start in lock and at the start of a tentative frame, or drop
  // a frame in lock when its entry is busy. A tentative frame starts only on a free entry.
  wire fsc_frame_lock_start = (fsc_state == PKD_FSC_STATE_LOCK) && fsc_frame_start_s1;
  wire fsc_lock_alloc = fsc_frame_lock_start && !fsc_drop_next;
  wire fsc_alloc = fsc_lock_alloc || fsc_try_start;
  wire fsc_drop = fsc_frame_lock_start && fsc_drop_next;

  // Write a descriptor at the header decision, or at loss of lock before it. A frame that took no
  // entry at its start writes only an entry that no frame in flight holds.
  reg fsc_desc_pend;
  reg [15:0] fsc_pend_frame;
  reg fsc_unlock_late;
  wire fsc_hdr_write = fsc_car_hdr_valid && (fsc_state != PKD_FSC_STATE_SEARCH);
  wire fsc_hdr_pulse = fsc_hdr_write && fsc_desc_pend && (fsc_pend_frame == fsc_hdr_frame);
  wire fsc_force_write = (fsc_unlock || fsc_unlock_late) && fsc_desc_pend && !fsc_hdr_pulse;
  wire fsc_free_write = fsc_hdr_write && !fsc_hdr_pulse && !fsc_desc_busy[fsc_hdr_frame[3:0]];
  wire fsc_desc_we = fsc_hdr_pulse || fsc_force_write || fsc_free_write;
  // A header voted on erased symbols or under an untrusted carrier keeps the previous mode, and
  // its frame's data is erased. So is the data of a frame whose header was not decided before
  // loss of lock.
  wire fsc_wr_erased = fsc_car_hdr_erased || fsc_force_write;
  wire [3:0] fsc_wr_mode = (fsc_force_write || fsc_car_hdr_erased) ? fsc_last_mode
      : fsc_car_hdr_mode;
  wire [15:0] fsc_wr_frame = fsc_force_write ? fsc_pend_frame : fsc_hdr_frame;
  wire [1:0] fsc_wr_mod = fsc_mode_tab[2*fsc_wr_mode+:2];
  wire [PKD_DESC_W-1:0] fsc_wr_desc = {1'b0, reg_frame_page, fsc_wr_mod, fsc_wr_mode, fsc_wr_frame};
  wire [15:0] fsc_new_frame = fsc_frame_num + 16'd1;
  wire [PKD_DESC_W-1:0] fsc_new_desc = {
    1'b1, {(PKD_DESC_W - 1 - PKD_DESC_FRAME_W) {1'b0}}, fsc_new_frame
  };

  // Free the finished frame's entry and every older one. Frames leave the demapper in order, so
  // an older entry still held belongs to a frame that never reached it.
  reg fsc_done_r;
  reg fsc_untaken_r;
  reg [3:0] fsc_untaken_desc_r;
  reg [3:0] fsc_done_desc_r;
  reg [PKD_DESC_N-1:0] fsc_free;
  // Only the sign of the frame distance is used
  // verilator lint_off UNUSEDSIGNAL
  reg [15:0] fsc_age;
  // verilator lint_on UNUSEDSIGNAL
  wire [15:0] fsc_done_frame = fsc_desc_tab[PKD_DESC_W*fsc_done_desc_r+PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W];

  // Free the entry of a frame that the sequencer does not take. The entry must still hold that
  // frame, which a frame number less than 16 frames old shows, because a frame started out of
  // lock or dropped shares its index with an older frame in flight.
  wire [PKD_DESC_W-1:0] fsc_untaken_entry = fsc_desc_tab[PKD_DESC_W*fsc_untaken_desc_r+:PKD_DESC_W];
  // Only an age of 16 frames or more is tested
  // verilator lint_off UNUSEDSIGNAL
  wire [15:0] fsc_untaken_age = fsc_frame_num
      - fsc_untaken_entry[PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W];
  // verilator lint_on UNUSEDSIGNAL
  wire fsc_untaken_hit = fsc_untaken_r && fsc_desc_busy[fsc_untaken_desc_r]
      && (fsc_untaken_age[15:4] == 12'd0);
  wire fsc_untaken_now = (fsc_hdr_pulse || fsc_force_write)
      && (fsc_wr_frame[3:0] == fsc_untaken_desc_r);

  // Count the frame as done when its descriptor pulse has gone out, else cancel the pulse
  wire fsc_untaken_started = !fsc_untaken_entry[PKD_DESC_PEND_LSB] || fsc_untaken_now;
  wire fsc_untaken_cancel = fsc_untaken_hit && !fsc_untaken_started && fsc_desc_pend
      && (fsc_pend_frame[3:0] == fsc_untaken_desc_r);

  reg [PKD_DESC_N-1:0] fsc_busy_next;
  integer e;

  always @(*) begin
    for (e = 0; e < PKD_DESC_N; e = e + 1) begin
      fsc_age = fsc_done_frame - fsc_desc_tab[PKD_DESC_W*e+PKD_DESC_FRAME_LSB+:PKD_DESC_FRAME_W];
      fsc_free[e] = fsc_done_r && !fsc_age[15];
      fsc_busy_next[e] = (fsc_alloc && (fsc_new_frame[3:0] == e[3:0]))
          || (fsc_desc_busy[e] && !fsc_free[e]
              && !(fsc_untaken_hit && (fsc_untaken_desc_r == e[3:0])));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_done_r <= 1'b0;
      fsc_done_desc_r <= 4'd0;
      fsc_untaken_r <= 1'b0;
      fsc_untaken_desc_r <= 4'd0;
      fsc_desc_busy <= {PKD_DESC_N{1'b0}};
      fsc_evt_frame_drop <= {PKD_EVT_W{1'b0}};
    end else begin
      fsc_done_r <= dmap_frame_done;
      fsc_done_desc_r <= dmap_frame_desc;
      fsc_untaken_r <= seq_frame_untaken;
      fsc_untaken_desc_r <= seq_untaken_desc;
      fsc_desc_busy <= fsc_busy_next;
      fsc_evt_frame_drop <= {{(PKD_EVT_W - 1) {1'b0}}, fsc_drop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_desc_tab <= {PKD_DESC_N * PKD_DESC_W{1'b0}};
      fsc_desc_pend <= 1'b0;
      fsc_pend_frame <= 16'd0;
      fsc_last_mode <= 4'd0;
      fsc_unlock_late <= 1'b0;
      fsc_erase_tab <= {PKD_DESC_N{1'b0}};
      fsc_frame_start <= 1'b0;
      fsc_frame_page <= 1'b0;
      fsc_frame_untaken <= 1'b0;
      fsc_untaken_page <= 1'b0;
    end else begin
      if (fsc_desc_we) begin
        fsc_desc_tab[PKD_DESC_W*fsc_wr_frame[3:0]+:PKD_DESC_W] <= fsc_wr_desc;
      end
      if (fsc_alloc) begin
        fsc_desc_tab[PKD_DESC_W*fsc_new_frame[3:0]+:PKD_DESC_W] <= fsc_new_desc;
      end
      if (fsc_hdr_write || fsc_force_write) begin
        fsc_last_mode <= fsc_wr_mode;
      end
      // Write the frame that starts in the clock of a loss of lock in the next clock, after any
      // pending one. Its first items can still carry lock, so the sequencer may take it.
      fsc_unlock_late <= fsc_unlock && fsc_lock_alloc;

      // Keep the erased mark of every entry until the items tagged after a loss of lock reach the
      // output. Clearing it at the state change would leave the erased frame's items still in the
      // rotator and output delays without their mark.
      for (e = 0; e < PKD_DESC_N; e = e + 1) begin
        if (fsc_desc_we && (fsc_wr_frame[3:0] == e[3:0])) begin
          fsc_erase_tab[e] <= fsc_wr_erased;
        end else if (fsc_alloc && (fsc_new_frame[3:0] == e[3:0])) begin
          fsc_erase_tab[e] <= 1'b0;
        end else if (fsc_out_fall) begin
          fsc_erase_tab[e] <= 1'b0;
        end
      end
      fsc_frame_start   <= fsc_hdr_pulse || fsc_force_write;
      fsc_frame_untaken <= fsc_untaken_hit && fsc_untaken_started;
      fsc_untaken_page  <= fsc_untaken_now ? reg_frame_page : fsc_untaken_entry[PKD_DESC_PAGE_LSB];
      if (fsc_hdr_pulse || fsc_force_write) begin
        fsc_frame_page <= reg_frame_page;
      end
      if (fsc_alloc) begin
        fsc_desc_pend  <= 1'b1;
        fsc_pend_frame <= fsc_new_frame;
      end else if (fsc_hdr_pulse || fsc_force_write || fsc_untaken_cancel) begin
        fsc_desc_pend <= 1'b0;
      end
    end
  end

  // Judge the data segments of every frame started in lock
  // Bound 0 of a frame is its unique word, bound k + 1 its pilot block k and the last bound the
  // next frame's unique word. A segment lies between two bounds and is erased when either is
  // untrusted, so the entry keeps the count of bounds judged and the first and last bad ones.
  localparam [PKD_SEG_CNT_W-1:0] SEG_ALL = {PKD_SEG_CNT_W{1'b1}};
  reg fsc_seg_cur_v;
  reg [PKD_DESC_IDX_W-1:0] fsc_seg_cur;
  wire [PKD_SEG_W-1:0] fsc_seg_cur_entry = fsc_seg_tab[PKD_SEG_W*fsc_seg_cur+:PKD_SEG_W];
  wire [PKD_SEG_W-1:0] fsc_seg_new_entry = fsc_seg_tab[PKD_SEG_W*fsc_car_seg_desc+:PKD_SEG_W];
  wire [PKD_SEG_CNT_W-1:0] fsc_seg_cur_cnt = fsc_seg_cur_entry[PKD_SEG_CNT_LSB+:PKD_SEG_CNT_W];
  wire fsc_seg_cur_wait = fsc_seg_cur_v && fsc_seg_cur_entry[PKD_SEG_WAIT_LSB];

  // A unique word opens the entry of its frame only when that frame took it and has no bound yet
  wire fsc_seg_open = fsc_car_seg_valid && fsc_car_seg_uw && fsc_seg_new_entry[PKD_SEG_WAIT_LSB]
      && (fsc_seg_new_entry[PKD_SEG_CNT_LSB+:PKD_SEG_CNT_W] == {PKD_SEG_CNT_W{1'b0}});
  wire fsc_seg_close = fsc_car_seg_valid && fsc_car_seg_uw && fsc_seg_cur_wait;
  wire fsc_seg_step = fsc_car_seg_valid && !fsc_car_seg_uw && fsc_seg_cur_wait
      && (fsc_car_seg_desc == fsc_seg_cur);

  // Close a judged bound into an entry
  function automatic [PKD_SEG_W-1:0] seg_mark;
    input [PKD_SEG_W-1:0] entry;
    input bad;
    input [PKD_SEG_CNT_W-1:0] hi;
    input wait_on;
    reg [PKD_SEG_CNT_W-1:0] cnt;
    begin
      seg_mark = entry;
      cnt = entry[PKD_SEG_CNT_LSB+:PKD_SEG_CNT_W];
      seg_mark[PKD_SEG_WAIT_LSB] = wait_on;
      if (cnt != SEG_ALL) begin
        seg_mark[PKD_SEG_CNT_LSB+:PKD_SEG_CNT_W] = cnt + 1'b1;
      end
      if (bad) begin
        seg_mark[PKD_SEG_BAD_LSB] = 1'b1;
        seg_mark[PKD_SEG_HI_LSB+:PKD_SEG_CNT_W] = hi;
        if (!entry[PKD_SEG_BAD_LSB]) begin
          seg_mark[PKD_SEG_LO_LSB+:PKD_SEG_CNT_W] = cnt;
        end
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_seg_tab <= {PKD_DESC_N * PKD_SEG_W{1'b0}};
      fsc_seg_cur_v <= 1'b0;
      fsc_seg_cur <= {PKD_DESC_IDX_W{1'b0}};
      fsc_evt_seg_erase <= {PKD_EVT_W{1'b0}};
    end else begin
      // Count each failed bound once, also a unique word that both closes and opens an entry
      fsc_evt_seg_erase <= {
        {(PKD_EVT_W - 1) {1'b0}},
        fsc_car_seg_bad && !fsc_unlock && !fsc_try_fail
            && (fsc_seg_open || fsc_seg_close || fsc_seg_step)
      };
      if (fsc_unlock || fsc_try_fail) begin
        // Give up the bounds not yet judged at loss of lock, which erases their segments. A
        // tentative frame that is given up never reaches the demapper, and its entry closes too.
        for (e = 0; e < PKD_DESC_N; e = e + 1) begin
          if (fsc_seg_tab[PKD_SEG_W*e+PKD_SEG_WAIT_LSB]) begin
            fsc_seg_tab[PKD_SEG_W*e+:PKD_SEG_W] <=
                seg_mark(fsc_seg_tab[PKD_SEG_W*e+:PKD_SEG_W], 1'b1, SEG_ALL, 1'b0);
          end
        end
        // A frame that takes its entry in this clock closes it at once
        if (fsc_alloc) begin
          fsc_seg_tab[PKD_SEG_W*fsc_new_frame[3:0]+:PKD_SEG_W] <= fsc_seg_on ?
              seg_mark({1'b1, {(PKD_SEG_W - 1) {1'b0}}}, 1'b1, SEG_ALL, 1'b0) : {PKD_SEG_W{1'b0}};
        end
        fsc_seg_cur_v <= 1'b0;
      end else begin
        if (fsc_seg_step) begin
          fsc_seg_tab[PKD_SEG_W*fsc_seg_cur+:PKD_SEG_W] <=
              seg_mark(fsc_seg_cur_entry, fsc_car_seg_bad, fsc_seg_cur_cnt, 1'b1);
        end
        if (fsc_seg_close) begin
          fsc_seg_tab[PKD_SEG_W*fsc_seg_cur+:PKD_SEG_W] <=
              seg_mark(fsc_seg_cur_entry, fsc_car_seg_bad, SEG_ALL, 1'b0);
        end
        if (fsc_seg_open) begin
          fsc_seg_tab[PKD_SEG_W*fsc_car_seg_desc+:PKD_SEG_W] <=
              seg_mark(fsc_seg_new_entry, fsc_car_seg_bad, {PKD_SEG_CNT_W{1'b0}}, 1'b1);
        end
        if (fsc_car_seg_valid && fsc_car_seg_uw) begin
          fsc_seg_cur_v <= fsc_seg_open;
          fsc_seg_cur   <= fsc_car_seg_desc;
        end
        // Take the entry at the frame start, which comes before the frame's unique word is judged
        // An entry left at zero while the check is off holds and erases nothing.
        if (fsc_alloc) begin
          fsc_seg_tab[PKD_SEG_W*fsc_new_frame[3:0]+:PKD_SEG_W] <= {
            fsc_seg_on, {(PKD_SEG_W - 1) {1'b0}}
          };
        end
      end
    end
  end

endmodule
