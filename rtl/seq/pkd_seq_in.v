// Sequencer slip repair and symbol queue

module pkd_seq_in (
    clk,
    rst_n,
    fsc_t2_cnt,
    fsc_t2_i,
    fsc_t2_q,
    fsc_t2_tag,
    fsc_t2_mid,
    fsc_t2_slip,
    fsc_t2_type,
    fsc_t2_pos,
    fsc_t2_desc,
    fsc_lock,
    fsc_tentative,
    cfg_qshift,
    cfg_frame_len,
    cfg_uw_len,
    cfg_hdr_len,
    cfg_pilot_len,
    cfg_pilot_spacing,
    seq_start_ok,
    seq_restart,
    reg_cmt_seq,
    seq_room_ok,
    seq_in_wd_valid,
    seq_in_wd_data,
    seq_in_wd_tag,
    seq_in_wd_type,
    seq_in_wd_desc,
    seq_in_wd_fs,
    seq_in_wd_fl,
    seq_in_wd_mark,
    seq_in_end,
    seq_in_busy,
    seq_in_lost,
    seq_in_ovf,
    seq_in_untaken,
    seq_in_untaken_desc,
    seq_in_admit,
    seq_in_drop,
    seq_in_hold,
    seq_in_abort
);

  parameter integer LANES = 4;

  `include "pkd_defs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer SYM_IN = (LANES > 1) ? LANES / 2 : 1;
  localparam integer PUSH_N = 2 * SYM_IN;
  localparam integer FIFO_N = 16;
  localparam integer FIFO_AW = 4;
  localparam integer PUSH_W = $clog2(PUSH_N + 1);
  localparam [FIFO_AW:0] PUSH_ROOM = PUSH_N[FIFO_AW:0];

  // Symbol entry fields
  localparam integer E_DATA = 0;
  localparam integer E_TAG = 32;
  localparam integer E_SKIP = 34;
  localparam integer E_INS = 35;
  localparam integer E_TYPE = 36;
  localparam integer E_DESC = 38;
  localparam integer E_FS = 42;
  localparam integer E_FL = 43;
  localparam integer E_W = 44;

  // Input states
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
  input wire [PKD_TYPE_W*LANES-1:0] fsc_t2_type;
  input wire [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  input wire [PKD_DESC_IDX_W*LANES-1:0] fsc_t2_desc;
  input wire fsc_lock;
  input wire fsc_tentative;

  input wire [3:0] cfg_qshift;
  input wire [15:0] cfg_frame_len;
  input wire [7:0] cfg_uw_len;
  input wire [7:0] cfg_hdr_len;
  input wire [7:0] cfg_pilot_len;
  input wire [15:0] cfg_pilot_spacing;

  input wire seq_start_ok;
  input wire seq_restart;
  input wire reg_cmt_seq;
  input wire seq_room_ok;

  output reg seq_in_wd_valid;
  output reg [63:0] seq_in_wd_data;
  output reg [3:0] seq_in_wd_tag;
  output reg [3:0] seq_in_wd_type;
  output reg [3:0] seq_in_wd_desc;
  output reg seq_in_wd_fs;
  output reg seq_in_wd_fl;
  output reg [3:0] seq_in_wd_mark;
  output wire seq_in_end;
  output wire seq_in_busy;
  output reg seq_in_lost;
  output reg seq_in_ovf;
  output reg seq_in_untaken;
  output reg [3:0] seq_in_untaken_desc;
  output reg seq_in_admit;
  output reg seq_in_drop;
  output wire seq_in_hold;
  output reg seq_in_abort;

  // Input registers, quantizer and pairing
  // The pairing stage sees a tentative frame as locked, so that the frame can start an episode and
  // a first item held at its end is reported like one held at a loss of lock.
  wire seq_sync_in = fsc_lock || fsc_tentative;
  wire [SYM_IN-1:0] seq_sym_vld_s2;
  wire [32*SYM_IN-1:0] seq_sym_smp_s2;
  wire [2*SYM_IN-1:0] seq_sym_tag_s2;
  wire [2*SYM_IN-1:0] seq_sym_slip_s2;
  wire [2*SYM_IN-1:0] seq_sym_type_s2;
  wire [SYM_IN-1:0] seq_sym_first_s2;
  wire [SYM_IN-1:0] seq_sym_pos0_s2;
  wire [4*SYM_IN-1:0] seq_sym_desc_s2;
  wire seq_lock_s2;
  wire seq_lone_untaken;
  wire [3:0] seq_lone_desc;

  pkd_seq_pair #(
      .LANES(LANES)
  ) u_pair (
      .clk             (clk),
      .rst_n           (rst_n),
      .fsc_t2_cnt      (fsc_t2_cnt),
      .fsc_t2_i        (fsc_t2_i),
      .fsc_t2_q        (fsc_t2_q),
      .fsc_t2_tag      (fsc_t2_tag),
      .fsc_t2_mid      (fsc_t2_mid),
      .fsc_t2_slip     (fsc_t2_slip),
      .fsc_t2_type     (fsc_t2_type),
      .fsc_t2_pos      (fsc_t2_pos),
      .fsc_t2_desc     (fsc_t2_desc),
      .fsc_lock        (seq_sync_in),
      .cfg_qshift      (cfg_qshift),
      .seq_sym_vld_s2  (seq_sym_vld_s2),
      .seq_sym_smp_s2  (seq_sym_smp_s2),
      .seq_sym_tag_s2  (seq_sym_tag_s2),
      .seq_sym_slip_s2 (seq_sym_slip_s2),
      .seq_sym_type_s2 (seq_sym_type_s2),
      .seq_sym_first_s2(seq_sym_first_s2),
      .seq_sym_pos0_s2 (seq_sym_pos0_s2),
      .seq_sym_desc_s2 (seq_sym_desc_s2),
      .seq_lock_s2     (seq_lock_s2),
      .seq_lone_untaken(seq_lone_untaken),
      .seq_lone_desc   (seq_lone_desc)
  );

  // Delay the tentative flag beside the lock flag of the pairing stage
  reg seq_tent_s0;
  reg seq_tent_s1;
  reg seq_tent_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tent_s0 <= 1'b0;
      seq_tent_s1 <= 1'b0;
      seq_tent_s2 <= 1'b0;
    end else begin
      seq_tent_s0 <= fsc_tentative;
      seq_tent_s1 <= seq_tent_s0;
      seq_tent_s2 <= seq_tent_s1;
    end
  end

  // Repair state and frame tracker
  reg [1:0] seq_state;
  reg [15:0] seq_next_pos;
  reg [15:0] seq_frame_last;
  reg [15:0] seq_data_run;
  reg [7:0] seq_pilot_run;
  reg [3:0] seq_last_desc;
  reg seq_ins_pend;
  reg seq_skip;
  reg seq_trial;
  reg [3:0] seq_trial_desc;

  reg [FIFO_AW:0] seq_fifo_cnt;
  wire [FIFO_AW:0] seq_fifo_space = FIFO_N[FIFO_AW:0] - seq_fifo_cnt;

  reg [1:0] rep_state;
  reg [15:0] rep_pos;
  reg [15:0] rep_last;
  reg [15:0] rep_data_run;
  reg [7:0] rep_pilot_run;
  reg [3:0] rep_desc;
  reg rep_ins;
  reg rep_lost;
  reg rep_untaken;
  reg [3:0] rep_untaken_desc;
  reg rep_skip;
  reg rep_admit;
  reg rep_drop;
  reg rep_trial;
  reg [3:0] rep_trial_desc;
  reg rep_abort;
  reg [PUSH_W-1:0] rep_n;
  reg [E_W*PUSH_N-1:0] rep_push;
  reg [E_W-1:0] rep_entry;
  reg [1:0] rep_pred;
  integer sym;
  integer fill;

  // Register the frame layout ahead of the repair
  // The repair chains up to four positions in one clock, so the configuration ports and the header
  // sum stay off it. A FRAME commit reaches these registers one clock after the active copy
  // (two for HDR_REP), well before the first symbol of the next frame arrives here.
  reg [7:0] seq_lay_uw_len;
  reg [15:0] seq_lay_hdr_end;
  reg seq_lay_pilot_on;
  reg [7:0] seq_lay_pilot_len;
  reg [15:0] seq_lay_pilot_spacing;
  reg [15:0] seq_lay_frame_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lay_uw_len <= 8'd0;
      seq_lay_hdr_end <= 16'd0;
      seq_lay_pilot_on <= 1'b0;
      seq_lay_pilot_len <= 8'd0;
      seq_lay_pilot_spacing <= 16'd0;
      seq_lay_frame_last <= 16'd0;
    end else begin
      seq_lay_uw_len <= cfg_uw_len;
      seq_lay_hdr_end <= {8'd0, cfg_uw_len} + {8'd0, cfg_hdr_len};
      seq_lay_pilot_on <= (cfg_pilot_len != 8'd0);
      seq_lay_pilot_len <= cfg_pilot_len;
      seq_lay_pilot_spacing <= cfg_pilot_spacing;
      seq_lay_frame_last <= cfg_frame_len - 16'd1;
    end
  end

  // Predict the type of the next position from the frame layout
  function [1:0] predict;
    input [15:0] pos;
    input [15:0] data_run;
    input [7:0] pilot_run;
    begin
      if (pos < {8'd0, seq_lay_uw_len}) begin
        predict = PKD_TYPE_UW;
      end else if (pos < seq_lay_hdr_end) begin
        predict = PKD_TYPE_HDR;
      end else if (seq_lay_pilot_on &&
                   (((pilot_run == 8'd0) && (data_run == seq_lay_pilot_spacing)) ||
                    ((pilot_run != 8'd0) && (pilot_run < seq_lay_pilot_len)))) begin
        predict = PKD_TYPE_PILOT;
      end else begin
        predict = PKD_TYPE_DATA;
      end
    end
  endfunction

  // Report the frames of a waiting clock without a start
  reg wait_untaken;
  reg [3:0] wait_untaken_desc;
  reg wait_drop;
  integer wait_sym;

  always @(*) begin
    wait_untaken = 1'b0;
    wait_untaken_desc = 4'd0;
    wait_drop = 1'b0;
    for (wait_sym = 0; wait_sym < SYM_IN; wait_sym = wait_sym + 1) begin
      if (seq_sym_vld_s2[wait_sym] && seq_sym_first_s2[wait_sym]) begin
        wait_untaken = 1'b1;
        wait_untaken_desc = seq_sym_desc_s2[4*wait_sym+:4];
        wait_drop = seq_skip;
      end
    end
    if (seq_lone_untaken && !wait_untaken) begin
      wait_untaken = 1'b1;
      wait_untaken_desc = seq_lone_desc;
    end
  end

  // Build the pushes of this clock
  always @(*) begin
    rep_state = seq_state;
    rep_pos = seq_next_pos;
    rep_last = seq_frame_last;
    rep_data_run = seq_data_run;
    rep_pilot_run = seq_pilot_run;
    rep_desc = seq_last_desc;
    rep_ins = seq_ins_pend;
    rep_lost = 1'b0;
    rep_untaken = 1'b0;
    rep_untaken_desc = 4'd0;
    rep_skip = seq_skip;
    rep_admit = 1'b0;
    rep_drop = 1'b0;
    rep_trial = seq_trial;
    rep_trial_desc = seq_trial_desc;
    rep_abort = 1'b0;
    rep_n = {PUSH_W{1'b0}};
    rep_push = {E_W * PUSH_N{1'b0}};
    rep_entry = {E_W{1'b0}};
    rep_pred = PKD_TYPE_DATA;

    // Keep a tentative episode at lock
    if ((rep_state == ST_RUN) && rep_trial && seq_lock_s2 && !seq_tent_s2) begin
      rep_trial = 1'b0;
    end

    // Abandon a tentative episode that ends without lock
    // No window is assigned while the episode is tentative, so the clear that follows removes
    // everything it took, and the frame is reported as not taken.
    if ((rep_state == ST_RUN) && rep_trial && !seq_lock_s2) begin
      rep_state = ST_WAIT;
      rep_trial = 1'b0;
      rep_abort = 1'b1;
      rep_skip = 1'b0;
      rep_untaken = 1'b1;
      rep_untaken_desc = seq_trial_desc;
    end

    // Stop taking symbols once lock is lost
    if ((rep_state == ST_RUN) && !seq_lock_s2) begin
      rep_state = ST_FILL;
      rep_lost  = 1'b1;
      rep_skip  = 1'b0;
    end

    for (sym = 0; sym < SYM_IN; sym = sym + 1) begin
      if (seq_sym_vld_s2[sym]) begin
        // Resume after a dropped frame at the next frame start of the stream
        if ((rep_state == ST_RUN) && rep_skip && !rep_admit && seq_room_ok &&
            seq_sym_first_s2[sym]) begin
          rep_skip  = 1'b0;
          rep_admit = 1'b1;
        end

        // Start an episode at a frame start, with a placeholder first when its position 0 was
        // skipped. The start permission is applied after the loop.
        if ((rep_state == ST_WAIT) && !seq_in_abort && seq_room_ok && seq_lock_s2 &&
            seq_sym_first_s2[sym]) begin
          rep_state = ST_RUN;
          rep_trial = seq_tent_s2;
          rep_trial_desc = seq_sym_desc_s2[4*sym+:4];
          rep_admit = 1'b1;
          rep_pos = 16'd0;
          rep_data_run = 16'd0;
          rep_pilot_run = 8'd0;
          rep_ins = 1'b0;
        end else if (rep_skip) begin
          // Items of a dropped frame are discarded
        end else if ((rep_state == ST_RUN) && (seq_sym_slip_s2[2*sym+:2] == PKD_SLIP_INSERT)) begin
          rep_ins = 1'b1;
        end else if ((rep_state == ST_RUN) &&
                     (((seq_sym_slip_s2[2*sym+:2] == PKD_SLIP_SKIP) &&
                       !(seq_sym_pos0_s2[sym] && (rep_pos == 16'd0))) ||
                      ((seq_sym_slip_s2[2*sym+:2] == PKD_SLIP_DROP) && (rep_pos != 16'd0)))) begin
          // Skip placeholder at the expected position. A skip whose missing symbol ended a
          // dropped frame needs none, and a dropped item that finds the frame before it short
          // stands for its skipped last symbol.
          if ((rep_pos == 16'd0) && seq_room_ok) begin
            rep_admit = 1'b1;
          end else if (rep_pos == 16'd0) begin
            rep_skip = 1'b1;
            rep_drop = 1'b1;
            rep_untaken = 1'b1;
            rep_untaken_desc = seq_sym_desc_s2[4*sym+:4];
          end
        end
        if ((rep_state == ST_RUN) && !rep_skip &&
            (((seq_sym_slip_s2[2*sym+:2] == PKD_SLIP_SKIP) &&
              !(seq_sym_pos0_s2[sym] && (rep_pos == 16'd0))) ||
             ((seq_sym_slip_s2[2*sym+:2] == PKD_SLIP_DROP) && (rep_pos != 16'd0)))) begin
          rep_pred = predict(rep_pos, rep_data_run, rep_pilot_run);
          rep_entry = {E_W{1'b0}};
          rep_entry[E_TAG+:2] = 2'b11;
          rep_entry[E_SKIP] = 1'b1;
          rep_entry[E_INS] = rep_ins;
          rep_entry[E_TYPE+:2] = rep_pred;
          rep_entry[E_DESC+:4] = (rep_pos == 16'd0) ? seq_sym_desc_s2[4*sym+:4] : rep_desc;
          rep_entry[E_FS] = (rep_pos == 16'd0);
          if (rep_pos == 16'd0) begin
            rep_last = seq_lay_frame_last;
          end
          rep_entry[E_FL] = (rep_pos == rep_last);
          rep_push[E_W*rep_n+:E_W] = rep_entry;
          rep_n = rep_n + 1'b1;
          rep_ins = 1'b0;
          rep_desc = rep_entry[E_DESC+:4];
          if (rep_pred == PKD_TYPE_DATA) begin
            rep_data_run  = (rep_pilot_run != 8'd0) ? 16'd1 : rep_data_run + 16'd1;
            rep_pilot_run = 8'd0;
          end else if (rep_pred == PKD_TYPE_PILOT) begin
            rep_pilot_run = rep_pilot_run + 8'd1;
          end else begin
            rep_data_run  = 16'd0;
            rep_pilot_run = 8'd0;
          end
          rep_pos = (rep_entry[E_FL]) ? 16'd0 : rep_pos + 16'd1;
        end
        // Report a frame that is not taken at its first on-time item, so that the frame unit
        // frees its descriptor entry. Items of a dropped frame hold no entry of their own.
        if (seq_sym_first_s2[sym] && ((rep_state != ST_RUN) || rep_skip)) begin
          rep_untaken = 1'b1;
          rep_untaken_desc = seq_sym_desc_s2[4*sym+:4];
          rep_drop = rep_drop || rep_skip;
        end

        // Take a frame at its first entry only when the record queues have room for it, and
        // drop it whole otherwise. A dropped frame ends at the next frame start of the stream,
        // and the position stays at 0 meanwhile.
        if ((rep_state == ST_RUN) && !rep_skip && !rep_admit && (rep_pos == 16'd0) &&
            (seq_sym_slip_s2[2*sym+:2] != PKD_SLIP_INSERT) &&
            (seq_sym_slip_s2[2*sym+:2] != PKD_SLIP_DROP) && seq_room_ok) begin
          rep_admit = 1'b1;
        end else if ((rep_state == ST_RUN) && !rep_skip && !rep_admit && (rep_pos == 16'd0) &&
                     (seq_sym_slip_s2[2*sym+:2] != PKD_SLIP_INSERT) &&
                     (seq_sym_slip_s2[2*sym+:2] != PKD_SLIP_DROP)) begin
          rep_skip = 1'b1;
          rep_drop = 1'b1;
          rep_untaken = 1'b1;
          rep_untaken_desc = seq_sym_desc_s2[4*sym+:4];
        end

        // Push the symbol itself
        if ((rep_state == ST_RUN) && !rep_skip && (seq_sym_slip_s2[2*sym+:2] != PKD_SLIP_INSERT) &&
            (seq_sym_slip_s2[2*sym+:2] != PKD_SLIP_DROP)) begin
          rep_entry = {E_W{1'b0}};
          rep_entry[E_DATA+:32] = seq_sym_smp_s2[32*sym+:32];
          rep_entry[E_TAG+:2] = seq_sym_tag_s2[2*sym+:2];
          rep_entry[E_INS] = rep_ins;
          rep_entry[E_TYPE+:2] = seq_sym_type_s2[2*sym+:2];
          rep_entry[E_DESC+:4] = seq_sym_desc_s2[4*sym+:4];
          rep_entry[E_FS] = (rep_pos == 16'd0);
          if (rep_pos == 16'd0) begin
            rep_last = seq_lay_frame_last;
          end
          rep_entry[E_FL] = (rep_pos == rep_last);
          rep_push[E_W*rep_n+:E_W] = rep_entry;
          rep_n = rep_n + 1'b1;
          rep_ins = 1'b0;
          rep_desc = rep_entry[E_DESC+:4];
          if (rep_entry[E_TYPE+:2] == PKD_TYPE_DATA) begin
            rep_data_run  = (rep_pilot_run != 8'd0) ? 16'd1 : rep_data_run + 16'd1;
            rep_pilot_run = 8'd0;
          end else if (rep_entry[E_TYPE+:2] == PKD_TYPE_PILOT) begin
            rep_pilot_run = rep_pilot_run + 8'd1;
          end else begin
            rep_data_run  = 16'd0;
            rep_pilot_run = 8'd0;
          end
          rep_pos = (rep_entry[E_FL]) ? 16'd0 : rep_pos + 16'd1;
        end
      end
    end

    // A lone first item and a formed frame start never fall in one clock, and neither does the end
    // of a tentative episode, which began at a formed frame start at least one unique word before
    if (seq_lone_untaken && !rep_untaken) begin
      rep_untaken = 1'b1;
      rep_untaken_desc = seq_lone_desc;
    end

    // Complete the frame with erased placeholders after loss of lock
    if ((seq_state == ST_FILL) && (seq_fifo_space >= PUSH_ROOM)) begin
      for (fill = 0; fill < 2; fill = fill + 1) begin
        if ((rep_state == ST_FILL) && (rep_pos == 16'd0)) begin
          rep_state = ST_END;
        end else if (rep_state == ST_FILL) begin
          rep_pred = predict(rep_pos, rep_data_run, rep_pilot_run);
          rep_entry = {E_W{1'b0}};
          rep_entry[E_TAG+:2] = 2'b11;
          rep_entry[E_TYPE+:2] = rep_pred;
          rep_entry[E_DESC+:4] = rep_desc;
          rep_entry[E_FL] = (rep_pos == rep_last);
          rep_push[E_W*rep_n+:E_W] = rep_entry;
          rep_n = rep_n + 1'b1;
          if (rep_pred == PKD_TYPE_DATA) begin
            rep_data_run  = (rep_pilot_run != 8'd0) ? 16'd1 : rep_data_run + 16'd1;
            rep_pilot_run = 8'd0;
          end else if (rep_pred == PKD_TYPE_PILOT) begin
            rep_pilot_run = rep_pilot_run + 8'd1;
          end
          rep_pos = (rep_entry[E_FL]) ? 16'd0 : rep_pos + 16'd1;
        end
      end
    end

    // Hold the wait state when no episode may start
    // seq_start_ok comes from the busy flags of the whole sequencer and settles late in the clock, so
    // the chain above is formed as if a start were allowed and only this select waits for it. The
    // values are those that the chain gives in the wait state without a start.
    if ((seq_state == ST_WAIT) && !seq_start_ok) begin
      rep_state = ST_WAIT;
      rep_pos = seq_next_pos;
      rep_last = seq_frame_last;
      rep_data_run = seq_data_run;
      rep_pilot_run = seq_pilot_run;
      rep_desc = seq_last_desc;
      rep_ins = seq_ins_pend;
      rep_skip = seq_skip;
      rep_trial = seq_trial;
      rep_trial_desc = seq_trial_desc;
      rep_admit = 1'b0;
      rep_n = {PUSH_W{1'b0}};
      rep_untaken = wait_untaken;
      rep_untaken_desc = wait_untaken_desc;
      rep_drop = wait_drop;
    end

    // Abandon an episode that a SEQ commit meets
    // A commit arrives only after a clock with seq_idle set, so the episode began in one of the two
    // clocks before and no window of it has a bank. It is left as an undecided tentative episode
    // is, so that the settle clear of the commit finds nothing in flight.
    if (reg_cmt_seq && (seq_state != ST_WAIT)) begin
      rep_state = ST_WAIT;
      rep_trial = 1'b0;
      rep_abort = 1'b1;
      rep_skip = 1'b0;
      rep_lost = 1'b0;
      rep_admit = 1'b0;
      rep_drop = 1'b0;
      rep_n = {PUSH_W{1'b0}};
      rep_untaken = 1'b1;
      rep_untaken_desc = seq_trial_desc;
    end
  end

  // Advance the repair state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_WAIT;
      seq_next_pos <= 16'd0;
      seq_frame_last <= 16'd0;
      seq_data_run <= 16'd0;
      seq_pilot_run <= 8'd0;
      seq_last_desc <= 4'd0;
      seq_ins_pend <= 1'b0;
      seq_skip <= 1'b0;
      seq_trial <= 1'b0;
      seq_trial_desc <= 4'd0;
      seq_in_abort <= 1'b0;
      seq_in_lost <= 1'b0;
      seq_in_untaken <= 1'b0;
      seq_in_untaken_desc <= 4'd0;
      seq_in_admit <= 1'b0;
      seq_in_drop <= 1'b0;
    end else begin
      seq_state <= ((seq_state == ST_END) && seq_restart) ? ST_WAIT : rep_state;
      seq_next_pos <= rep_pos;
      seq_frame_last <= rep_last;
      seq_data_run <= rep_data_run;
      seq_pilot_run <= rep_pilot_run;
      seq_last_desc <= rep_desc;
      seq_ins_pend <= rep_ins;
      seq_skip <= rep_skip;
      seq_trial <= rep_trial;
      seq_trial_desc <= rep_trial_desc;
      seq_in_abort <= rep_abort;
      seq_in_lost <= rep_lost;
      seq_in_untaken <= rep_untaken;
      seq_in_untaken_desc <= rep_untaken_desc;
      seq_in_admit <= rep_admit;
      seq_in_drop <= rep_drop;
    end
  end

  // Symbol FIFO
  reg [E_W-1:0] seq_fifo[0:FIFO_N-1];
  reg [FIFO_AW-1:0] seq_fifo_wr;
  reg [FIFO_AW-1:0] seq_fifo_rd;
  wire seq_fifo_pop = (seq_fifo_cnt >= 2);
  wire [FIFO_AW-1:0] seq_fifo_rd1 = seq_fifo_rd + 1'b1;
  wire [E_W-1:0] seq_pop0 = seq_fifo[seq_fifo_rd];
  wire [E_W-1:0] seq_pop1 = seq_fifo[seq_fifo_rd1];
  wire [FIFO_AW:0] seq_push_n = {{(FIFO_AW + 1 - PUSH_W) {1'b0}}, rep_n};
  wire seq_push_ovf = (seq_push_n > seq_fifo_space);
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < PUSH_N; slot = slot + 1) begin
      if (slot < rep_n) begin
        seq_fifo[seq_fifo_wr+slot[FIFO_AW-1:0]] <= rep_push[E_W*slot+:E_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fifo_wr  <= {FIFO_AW{1'b0}};
      seq_fifo_rd  <= {FIFO_AW{1'b0}};
      seq_fifo_cnt <= {(FIFO_AW + 1) {1'b0}};
      seq_in_ovf   <= 1'b0;
    end else if (rep_abort) begin
      // Empty the queue of an abandoned episode
      seq_fifo_rd  <= seq_fifo_wr;
      seq_fifo_cnt <= {(FIFO_AW + 1) {1'b0}};
      seq_in_ovf   <= 1'b0;
    end else begin
      seq_fifo_wr  <= seq_fifo_wr + seq_push_n[FIFO_AW-1:0];
      seq_fifo_rd  <= seq_fifo_rd + {{(FIFO_AW - 2) {1'b0}}, seq_fifo_pop, 1'b0};
      seq_fifo_cnt <= seq_fifo_cnt + seq_push_n - {{(FIFO_AW - 1) {1'b0}}, seq_fifo_pop, 1'b0};
      seq_in_ovf   <= seq_push_ovf;
    end
  end

  // Pack two symbols into one store word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_in_wd_valid <= 1'b0;
    end else begin
      seq_in_wd_valid <= seq_fifo_pop && !rep_abort;
    end
  end

  always @(posedge clk) begin
    seq_in_wd_data <= {seq_pop1[E_DATA+:32], seq_pop0[E_DATA+:32]};
    seq_in_wd_tag  <= {seq_pop1[E_TAG+:2], seq_pop0[E_TAG+:2]};
    seq_in_wd_type <= {seq_pop1[E_TYPE+:2], seq_pop0[E_TYPE+:2]};
    seq_in_wd_desc <= seq_pop0[E_DESC+:4];
    seq_in_wd_fs   <= seq_pop0[E_FS];
    seq_in_wd_fl   <= seq_pop1[E_FL];
    seq_in_wd_mark <= {seq_pop1[E_INS], seq_pop1[E_SKIP], seq_pop0[E_INS], seq_pop0[E_SKIP]};
  end

  // Assign no window while the episode is tentative or its clear is pending
  assign seq_in_hold = seq_trial || seq_in_abort;

  assign seq_in_end = (seq_state == ST_END) && (seq_fifo_cnt == {(FIFO_AW + 1) {1'b0}}) &&
      !seq_in_wd_valid;
  assign seq_in_busy = (seq_state != ST_WAIT) || (seq_fifo_cnt != {(FIFO_AW + 1) {1'b0}}) ||
      seq_in_wd_valid;

endmodule
