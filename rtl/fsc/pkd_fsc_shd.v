// Backup candidate measurement at its own coarse frequency

module pkd_fsc_shd (
    clk,
    rst_n,
    fsc_shd_cnt,
    fsc_shd_i,
    fsc_shd_q,
    fsc_shd_erase,
    fsc_shd_abs,
    fsc_uw_pat_r,
    fsc_uw_len_r,
    fsc_uw_last_r,
    fsc_frame_len_r,
    fsc_hdr_end_r,
    fsc_hdr_last_r,
    fsc_hb1_r,
    fsc_hb2_r,
    fsc_hb3_r,
    fsc_half_r,
    fsc_freq_en_r,
    fsc_state,
    fsc_relayout,
    fsc_head_v,
    fsc_head_abs,
    fsc_shd_ang_valid,
    fsc_shd_ang,
    fsc_shd_ang_tag,
    fsc_acq_v,
    fsc_swap_req,
    fsc_acq_abs,
    fsc_coarse_valid,
    fsc_coarse_switch,
    fsc_coarse,
    fsc_shd_valid,
    fsc_shd_ok,
    fsc_shd_uw_i,
    fsc_shd_uw_q,
    fsc_shd_plus_i,
    fsc_shd_plus_q,
    fsc_shd_h1_i,
    fsc_shd_h1_q,
    fsc_shd_h2_i,
    fsc_shd_h2_q,
    fsc_shd_hdr_i,
    fsc_shd_hdr_q,
    fsc_shd_phase
);

  parameter integer SYM = 2;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_fsc_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(SYM + 1);
  localparam integer POS_W = PKD_POS_W;
  localparam integer ACC_W = 24;
  localparam integer OFF_W = 8;
  localparam integer ROT_LAT = 10;
  localparam integer SIDE_W = 8;
  localparam integer SIDE_UW = 0;
  localparam integer SIDE_H1 = 1;
  localparam integer SIDE_H2 = 2;
  localparam integer SIDE_HDR = 3;
  localparam integer SIDE_HBIT = 4;
  localparam integer SIDE_SIGN = 6;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ARMED = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;
  localparam [3:0] VOTE_LAST = 4'd9;
  // A switch whose word starts this few symbols after its coarse load or earlier is served here,
  // because the loop cannot take that word at the loaded frequency
  localparam signed [POS_W-1:0] LATE_SYM = 16;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_shd_cnt;
  input wire [SYM*16-1:0] fsc_shd_i;
  input wire [SYM*16-1:0] fsc_shd_q;
  input wire [SYM-1:0] fsc_shd_erase;
  input wire [SYM*POS_W-1:0] fsc_shd_abs;
  input wire [127:0] fsc_uw_pat_r;
  input wire [7:0] fsc_uw_len_r;
  input wire [15:0] fsc_uw_last_r;
  input wire [15:0] fsc_frame_len_r;
  input wire [15:0] fsc_hdr_end_r;
  input wire [15:0] fsc_hdr_last_r;
  input wire [OFF_W-1:0] fsc_hb1_r;
  input wire [OFF_W-1:0] fsc_hb2_r;
  input wire [OFF_W-1:0] fsc_hb3_r;
  input wire [OFF_W-1:0] fsc_half_r;
  input wire fsc_freq_en_r;
  input wire [1:0] fsc_state;
  input wire fsc_relayout;
  input wire fsc_head_v;
  input wire [POS_W-1:0] fsc_head_abs;
  input wire fsc_shd_ang_valid;
  input wire [15:0] fsc_shd_ang;
  input wire [POS_W-1:0] fsc_shd_ang_tag;
  input wire fsc_acq_v;
  input wire fsc_swap_req;
  input wire [POS_W-1:0] fsc_acq_abs;
  input wire fsc_coarse_valid;
  input wire fsc_coarse_switch;
  input wire [15:0] fsc_coarse;
  output reg fsc_shd_valid;
  output reg fsc_shd_ok;
  output wire [ACC_W-1:0] fsc_shd_uw_i;
  output wire [ACC_W-1:0] fsc_shd_uw_q;
  output wire [ACC_W-1:0] fsc_shd_plus_i;
  output wire [ACC_W-1:0] fsc_shd_plus_q;
  output wire [ACC_W-1:0] fsc_shd_h1_i;
  output wire [ACC_W-1:0] fsc_shd_h1_q;
  output wire [ACC_W-1:0] fsc_shd_h2_i;
  output wire [ACC_W-1:0] fsc_shd_h2_q;
  output wire [ACC_W-1:0] fsc_shd_hdr_i;
  output wire [ACC_W-1:0] fsc_shd_hdr_q;
  output wire [15:0] fsc_shd_phase;

  integer k;
  integer b;
  genvar lane;

  // Register the on-time symbols of the tagging stage
  reg [CNT_W-1:0] fsc_shd_cnt_r0;
  reg [SYM*16-1:0] fsc_shd_i_r0;
  reg [SYM*16-1:0] fsc_shd_q_r0;
  reg [SYM-1:0] fsc_shd_erase_r0;
  reg [SYM*POS_W-1:0] fsc_shd_abs_r0;

  always @(posedge clk) begin
    fsc_shd_i_r0 <= fsc_shd_i;
    fsc_shd_q_r0 <= fsc_shd_q;
    fsc_shd_erase_r0 <= fsc_shd_erase;
    fsc_shd_abs_r0 <= fsc_shd_abs;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_cnt_r0 <= {CNT_W{1'b0}};
    end else begin
      fsc_shd_cnt_r0 <= fsc_shd_cnt;
    end
  end

  // Keep the symbol number of the newest symbol
  reg [POS_W-1:0] fsc_shd_abs_last;
  wire [CNT_W-1:0] fsc_shd_last_k = fsc_shd_cnt_r0 - 1'b1;
  wire [POS_W-1:0] fsc_shd_abs_cur = (fsc_shd_cnt_r0 != {CNT_W{1'b0}})
      ? fsc_shd_abs_r0[POS_W*fsc_shd_last_k+:POS_W] : fsc_shd_abs_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_abs_last <= {POS_W{1'b0}};
    end else begin
      fsc_shd_abs_last <= fsc_shd_abs_cur;
    end
  end

  // Note the coarse angle of the oldest backup
  // Results come back in request order, so the newest one belongs to the newest head.
  reg fsc_shd_trk_v;
  reg [POS_W-1:0] fsc_shd_trk_abs;
  reg [15:0] fsc_shd_trk_ang;
  wire fsc_shd_head_known = fsc_head_v && fsc_shd_trk_v && (fsc_shd_trk_abs == fsc_head_abs);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_trk_v   <= 1'b0;
      fsc_shd_trk_abs <= {POS_W{1'b0}};
      fsc_shd_trk_ang <= 16'd0;
    end else if (fsc_shd_ang_valid) begin
      fsc_shd_trk_v   <= 1'b1;
      fsc_shd_trk_abs <= fsc_shd_ang_tag;
      fsc_shd_trk_ang <= fsc_shd_ang;
    end
  end

  // Offset of the next unique word from the backup's last symbol
  reg [POS_W-1:0] fsc_shd_off_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_off_r <= {POS_W{1'b0}};
    end else begin
      fsc_shd_off_r <= fsc_frame_len_r - fsc_uw_last_r;
    end
  end

  // Measurement state
  reg [2:0] fsc_shd_st;
  reg [POS_W-1:0] fsc_shd_abs_t;
  reg [POS_W-1:0] fsc_shd_base;
  // The target's angle is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  reg [15:0] fsc_shd_ang_t;
  // verilator lint_on UNUSEDSIGNAL
  reg [15:0] fsc_shd_freq;
  reg fsc_shd_bad;
  wire fsc_shd_live = (fsc_shd_st == ST_ARMED) || (fsc_shd_st == ST_RUN);
  wire fsc_shd_done = (fsc_shd_st == ST_DONE);

  // Locate the symbols of the clock in the target's word and header
  // Positions count symbol numbers, which step by two over a skip and stand still at an insert, as
  // the flywheel does. A slip in the span still leaves the measurement not usable.
  reg [SYM-1:0] fsc_shd_in_c;
  reg [SYM*OFF_W-1:0] fsc_shd_off_c;
  reg fsc_shd_edge_c;
  reg fsc_shd_slip_c;
  reg [POS_W-1:0] fsc_shd_p;
  reg [POS_W-1:0] fsc_shd_prev;
  reg [POS_W-1:0] fsc_shd_step;
  reg fsc_shd_here;

  always @(*) begin
    fsc_shd_in_c   = {SYM{1'b0}};
    fsc_shd_off_c  = {SYM * OFF_W{1'b0}};
    fsc_shd_edge_c = 1'b0;
    fsc_shd_slip_c = 1'b0;
    fsc_shd_prev   = fsc_shd_abs_last;
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_shd_here = fsc_shd_live && (k < fsc_shd_cnt_r0);
      fsc_shd_p = fsc_shd_abs_r0[POS_W*k+:POS_W] - fsc_shd_base;
      fsc_shd_step = fsc_shd_abs_r0[POS_W*k+:POS_W] - fsc_shd_prev;
      fsc_shd_in_c[k] = fsc_shd_here && (fsc_shd_p < fsc_hdr_end_r);
      fsc_shd_off_c[OFF_W*k+:OFF_W] = fsc_shd_p[OFF_W-1:0];
      if (fsc_shd_here && (fsc_shd_st == ST_RUN)
          && ((fsc_shd_p == fsc_hdr_last_r) || (fsc_shd_p == fsc_hdr_end_r))) begin
        fsc_shd_edge_c = 1'b1;
      end
      if (fsc_shd_here && (fsc_shd_p <= fsc_hdr_end_r) && (fsc_shd_step != 16'd1)) begin
        fsc_shd_slip_c = 1'b1;
      end
      fsc_shd_prev = fsc_shd_abs_r0[POS_W*k+:POS_W];
    end
  end

  // Hand the result over at the switch to the target
  reg fsc_shd_hv_pend;
  reg fsc_shd_hv_loaded;
  reg fsc_shd_hv_mine;
  wire fsc_shd_sw_new = fsc_acq_v && fsc_swap_req;
  wire fsc_shd_load = fsc_coarse_valid && fsc_coarse_switch && fsc_shd_hv_pend && !fsc_acq_v;
  wire [POS_W-1:0] fsc_shd_rem = fsc_shd_base - fsc_shd_abs_cur;
  wire fsc_shd_late = (fsc_shd_st != ST_ARMED) || ($signed(fsc_shd_rem) <= LATE_SYM);
  wire [15:0] fsc_shd_loaded = fsc_freq_en_r ? fsc_coarse : 16'd0;
  wire fsc_shd_serve = fsc_shd_late && (fsc_shd_loaded == fsc_shd_freq);
  wire fsc_shd_abort = fsc_acq_v || (fsc_state == PKD_FSC_STATE_SEARCH) || fsc_relayout;
  wire fsc_shd_mine_c = fsc_shd_hv_mine && !fsc_shd_abort && !(fsc_shd_load && !fsc_shd_serve);
  wire fsc_shd_loaded_c = fsc_shd_hv_loaded || fsc_shd_load;
  wire fsc_shd_usable;
  wire fsc_shd_answer_c = fsc_shd_hv_pend && fsc_shd_loaded_c && (!fsc_shd_mine_c || fsc_shd_done);
  wire fsc_shd_take = (fsc_shd_st != ST_IDLE) && (fsc_shd_abs_t == fsc_acq_abs) && !fsc_relayout;
  wire fsc_shd_held = fsc_shd_sw_new ? fsc_shd_take
      : (fsc_shd_hv_pend && fsc_shd_mine_c && !fsc_shd_answer_c);

  // Follow the oldest backup, unless a switch to the target still waits for the result
  wire fsc_shd_keep = fsc_shd_held
      || (fsc_head_v && (fsc_head_abs == fsc_shd_abs_t) && !fsc_relayout);
  wire fsc_shd_drop = (fsc_shd_st != ST_IDLE) && !fsc_shd_keep;
  wire [POS_W-1:0] fsc_shd_since = fsc_shd_abs_cur - fsc_head_abs;
  wire fsc_shd_arm = (fsc_shd_st == ST_IDLE) && fsc_shd_head_known && !fsc_relayout
      && (fsc_shd_since < fsc_shd_off_r);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_hv_pend <= 1'b0;
      fsc_shd_hv_loaded <= 1'b0;
      fsc_shd_hv_mine <= 1'b0;
      fsc_shd_valid <= 1'b0;
      fsc_shd_ok <= 1'b0;
    end else begin
      fsc_shd_valid <= fsc_shd_answer_c;
      fsc_shd_ok <= fsc_shd_answer_c && fsc_shd_mine_c && fsc_shd_done && fsc_shd_usable;
      if (fsc_shd_sw_new) begin
        fsc_shd_hv_pend   <= 1'b1;
        fsc_shd_hv_loaded <= 1'b0;
        fsc_shd_hv_mine   <= fsc_shd_take;
      end else if (fsc_acq_v) begin
        fsc_shd_hv_pend   <= 1'b0;
        fsc_shd_hv_loaded <= 1'b0;
        fsc_shd_hv_mine   <= 1'b0;
      end else begin
        fsc_shd_hv_pend   <= fsc_shd_hv_pend && !fsc_shd_answer_c;
        fsc_shd_hv_loaded <= fsc_shd_loaded_c;
        fsc_shd_hv_mine   <= fsc_shd_mine_c;
      end
    end
  end

  // Advance the measurement
  wire fsc_shd_vote_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_st <= ST_IDLE;
      fsc_shd_abs_t <= {POS_W{1'b0}};
      fsc_shd_base <= {POS_W{1'b0}};
      fsc_shd_ang_t <= 16'd0;
      fsc_shd_freq <= 16'd0;
      fsc_shd_bad <= 1'b0;
    end else if (fsc_shd_drop) begin
      fsc_shd_st <= ST_IDLE;
    end else if (fsc_shd_arm) begin
      fsc_shd_st <= ST_ARMED;
      fsc_shd_abs_t <= fsc_head_abs;
      fsc_shd_base <= fsc_head_abs + fsc_shd_off_r;
      fsc_shd_ang_t <= fsc_shd_trk_ang;
      fsc_shd_freq <= fsc_freq_en_r ? fsc_shd_trk_ang : 16'd0;
      fsc_shd_bad <= 1'b0;
    end else begin
      case (fsc_shd_st)
        ST_ARMED: begin
          if (fsc_shd_in_c != {SYM{1'b0}}) begin
            fsc_shd_st <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (fsc_shd_edge_c) begin
            fsc_shd_st <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (fsc_shd_vote_end) begin
            fsc_shd_st <= ST_DONE;
          end
        end
        default: begin
          fsc_shd_st <= fsc_shd_st;
        end
      endcase
      if (fsc_shd_slip_c) begin
        fsc_shd_bad <= 1'b1;
      end
    end
  end

  // Register the symbols of the span with their offsets
  reg [SYM-1:0] fsc_shd_in_r1;
  reg fsc_shd_edge_r1;
  reg [SYM*OFF_W-1:0] fsc_shd_off_r1;
  reg [SYM*16-1:0] fsc_shd_i_r1;
  reg [SYM*16-1:0] fsc_shd_q_r1;
  reg [SYM-1:0] fsc_shd_erase_r1;

  always @(posedge clk) begin
    fsc_shd_off_r1 <= fsc_shd_off_c;
    fsc_shd_i_r1 <= fsc_shd_i_r0;
    fsc_shd_q_r1 <= fsc_shd_q_r0;
    fsc_shd_erase_r1 <= fsc_shd_erase_r0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_in_r1   <= {SYM{1'b0}};
      fsc_shd_edge_r1 <= 1'b0;
    end else if (fsc_shd_drop) begin
      fsc_shd_in_r1   <= {SYM{1'b0}};
      fsc_shd_edge_r1 <= 1'b0;
    end else begin
      fsc_shd_in_r1   <= fsc_shd_in_c;
      fsc_shd_edge_r1 <= fsc_shd_edge_c;
    end
  end

  // Give each symbol of the span its phase and its part in the sums
  // The phase starts at zero on the word's first symbol and advances by the coarse angle per
  // symbol, which is exactly the top half of the loop phase after a coarse load.
  reg [15:0] fsc_shd_phi;
  reg [15:0] fsc_shd_phi_c;
  reg [SYM*16-1:0] fsc_shd_ph_c;
  reg [SYM-1:0] fsc_shd_use_c;
  reg [SYM*SIDE_W-1:0] fsc_shd_side_c;
  reg [1:0] fsc_shd_bit;
  reg fsc_shd_mid_v_c;
  reg [15:0] fsc_shd_mid_c;
  reg [OFF_W-1:0] fsc_shd_o;
  reg fsc_shd_is_uw;
  wire [OFF_W-1:0] fsc_shd_uw_len8 = fsc_uw_len_r;
  wire [OFF_W-1:0] fsc_shd_mid_pos = fsc_uw_last_r[OFF_W:1];
  wire [OFF_W-1:0] fsc_shd_half8 = fsc_half_r;
  wire [OFF_W:0] fsc_shd_twice = {fsc_half_r, 1'b0};
  wire [15:0] fsc_shd_half_step = fsc_uw_len_r[0] ? 16'd0 : {fsc_shd_freq[15], fsc_shd_freq[15:1]};

  always @(*) begin
    fsc_shd_phi_c = fsc_shd_phi;
    fsc_shd_ph_c = {SYM * 16{1'b0}};
    fsc_shd_use_c = {SYM{1'b0}};
    fsc_shd_side_c = {SYM * SIDE_W{1'b0}};
    fsc_shd_bit = 2'd0;
    fsc_shd_mid_v_c = 1'b0;
    fsc_shd_mid_c = 16'd0;
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_shd_o = fsc_shd_off_r1[OFF_W*k+:OFF_W];
      fsc_shd_is_uw = (fsc_shd_o < fsc_shd_uw_len8);
      fsc_shd_ph_c[16*k+:16] = fsc_shd_phi_c;
      fsc_shd_bit = {1'b0, fsc_shd_o >= fsc_hb1_r} + {1'b0, fsc_shd_o >= fsc_hb2_r}
          + {1'b0, fsc_shd_o >= fsc_hb3_r};
      fsc_shd_use_c[k] = fsc_shd_in_r1[k] && !fsc_shd_erase_r1[k];
      fsc_shd_side_c[SIDE_W*k+SIDE_UW] = fsc_shd_is_uw;
      fsc_shd_side_c[SIDE_W*k+SIDE_H1] = fsc_shd_is_uw && (fsc_shd_o < fsc_shd_half8);
      fsc_shd_side_c[SIDE_W*k+SIDE_H2] = fsc_shd_is_uw && (fsc_shd_o >= fsc_shd_half8)
          && ({1'b0, fsc_shd_o} < fsc_shd_twice);
      fsc_shd_side_c[SIDE_W*k+SIDE_HDR] = !fsc_shd_is_uw;
      fsc_shd_side_c[SIDE_W*k+SIDE_HBIT+:2] = fsc_shd_bit;
      fsc_shd_side_c[SIDE_W*k+SIDE_SIGN] = fsc_uw_pat_r[fsc_shd_o[6:0]];
      if (fsc_shd_in_r1[k] && (fsc_shd_o == fsc_shd_mid_pos)) begin
        fsc_shd_mid_v_c = 1'b1;
        fsc_shd_mid_c   = fsc_shd_phi_c + fsc_shd_half_step;
      end
      if (fsc_shd_in_r1[k]) begin
        fsc_shd_phi_c = fsc_shd_phi_c + fsc_shd_freq;
      end
    end
  end

  // Phase at the word's centre, half a symbol after the middle symbol for an even length
  reg [15:0] fsc_shd_centre;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_phi <= 16'd0;
      fsc_shd_centre <= 16'd0;
    end else if (fsc_shd_arm) begin
      fsc_shd_phi <= 16'd0;
    end else begin
      fsc_shd_phi <= fsc_shd_phi_c;
      if (fsc_shd_mid_v_c) begin
        fsc_shd_centre <= fsc_shd_mid_c;
      end
    end
  end

  assign fsc_shd_phase = fsc_shd_centre;

  // Register the rotator inputs
  reg [SYM*16-1:0] fsc_shd_i_r2;
  reg [SYM*16-1:0] fsc_shd_q_r2;
  reg [SYM*16-1:0] fsc_shd_ph_r2;
  reg [SYM*SIDE_W-1:0] fsc_shd_side_r2;
  reg [SYM-1:0] fsc_shd_use_r2;
  reg fsc_shd_edge_r2;

  always @(posedge clk) begin
    fsc_shd_i_r2 <= fsc_shd_i_r1;
    fsc_shd_q_r2 <= fsc_shd_q_r1;
    fsc_shd_ph_r2 <= fsc_shd_ph_c;
    fsc_shd_side_r2 <= fsc_shd_side_c;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_use_r2  <= {SYM{1'b0}};
      fsc_shd_edge_r2 <= 1'b0;
    end else if (fsc_shd_drop) begin
      fsc_shd_use_r2  <= {SYM{1'b0}};
      fsc_shd_edge_r2 <= 1'b0;
    end else begin
      fsc_shd_use_r2  <= fsc_shd_use_c;
      fsc_shd_edge_r2 <= fsc_shd_edge_r1;
    end
  end

  // Derotate at the target's frequency
  wire [SYM*16-1:0] fsc_shd_rot_i;
  wire [SYM*16-1:0] fsc_shd_rot_q;

  generate
    for (lane = 0; lane < SYM; lane = lane + 1) begin : g_rot
      pkd_fsc_shd_rot u_rot (
          .clk(clk),
          .fsc_shd_rot_i(fsc_shd_i_r2[16*lane+:16]),
          .fsc_shd_rot_q(fsc_shd_q_r2[16*lane+:16]),
          .fsc_shd_rot_phase(fsc_shd_ph_r2[16*lane+:16]),
          .fsc_shd_rot_out_i(fsc_shd_rot_i[16*lane+:16]),
          .fsc_shd_rot_out_q(fsc_shd_rot_q[16*lane+:16])
      );
    end
  endgenerate

  // Delay the symbol parts beside the rotators
  // Only the use and end marks are cleared when a measurement is dropped, because the classes count
  // for used symbols only.
  reg [SYM*SIDE_W-1:0] fsc_shd_side_pipe[0:ROT_LAT-1];
  reg [SYM*ROT_LAT-1:0] fsc_shd_use_pipe;
  reg [ROT_LAT-1:0] fsc_shd_edge_pipe;

  always @(posedge clk) begin
    fsc_shd_side_pipe[0] <= fsc_shd_side_r2;
    for (k = 1; k < ROT_LAT; k = k + 1) begin
      fsc_shd_side_pipe[k] <= fsc_shd_side_pipe[k-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_use_pipe  <= {SYM * ROT_LAT{1'b0}};
      fsc_shd_edge_pipe <= {ROT_LAT{1'b0}};
    end else if (fsc_shd_drop) begin
      fsc_shd_use_pipe  <= {SYM * ROT_LAT{1'b0}};
      fsc_shd_edge_pipe <= {ROT_LAT{1'b0}};
    end else begin
      fsc_shd_use_pipe  <= {fsc_shd_use_pipe[SYM*(ROT_LAT-1)-1:0], fsc_shd_use_r2};
      fsc_shd_edge_pipe <= {fsc_shd_edge_pipe[ROT_LAT-2:0], fsc_shd_edge_r2};
    end
  end

  wire [SYM*SIDE_W-1:0] fsc_shd_side_t = fsc_shd_side_pipe[ROT_LAT-1];
  wire [SYM-1:0] fsc_shd_use_t = fsc_shd_use_pipe[SYM*(ROT_LAT-1)+:SYM];
  wire fsc_shd_edge_t = fsc_shd_edge_pipe[ROT_LAT-1];

  // Sum the derotated symbols of the clock into the word, half-word and header-bit sums
  reg signed [ACC_W-1:0] fsc_shd_c_uw_i;
  reg signed [ACC_W-1:0] fsc_shd_c_uw_q;
  reg signed [ACC_W-1:0] fsc_shd_c_plus_i;
  reg signed [ACC_W-1:0] fsc_shd_c_plus_q;
  reg signed [ACC_W-1:0] fsc_shd_c_h1_i;
  reg signed [ACC_W-1:0] fsc_shd_c_h1_q;
  reg signed [ACC_W-1:0] fsc_shd_c_h2_i;
  reg signed [ACC_W-1:0] fsc_shd_c_h2_q;
  reg [4*ACC_W-1:0] fsc_shd_c_hb_i;
  reg [4*ACC_W-1:0] fsc_shd_c_hb_q;
  reg [3:0] fsc_shd_c_seen;
  reg signed [ACC_W-1:0] fsc_shd_yi;
  reg signed [ACC_W-1:0] fsc_shd_yq;
  reg signed [ACC_W-1:0] fsc_shd_si;
  reg signed [ACC_W-1:0] fsc_shd_sq;
  reg fsc_shd_u;

  always @(*) begin
    fsc_shd_c_uw_i   = {ACC_W{1'b0}};
    fsc_shd_c_uw_q   = {ACC_W{1'b0}};
    fsc_shd_c_plus_i = {ACC_W{1'b0}};
    fsc_shd_c_plus_q = {ACC_W{1'b0}};
    fsc_shd_c_h1_i   = {ACC_W{1'b0}};
    fsc_shd_c_h1_q   = {ACC_W{1'b0}};
    fsc_shd_c_h2_i   = {ACC_W{1'b0}};
    fsc_shd_c_h2_q   = {ACC_W{1'b0}};
    fsc_shd_c_hb_i   = {4 * ACC_W{1'b0}};
    fsc_shd_c_hb_q   = {4 * ACC_W{1'b0}};
    fsc_shd_c_seen   = 4'b0000;
    for (k = 0; k < SYM; k = k + 1) begin
      fsc_shd_u  = fsc_shd_use_t[k];
      fsc_shd_yi = {{(ACC_W - 16) {fsc_shd_rot_i[16*k+15]}}, fsc_shd_rot_i[16*k+:16]};
      fsc_shd_yq = {{(ACC_W - 16) {fsc_shd_rot_q[16*k+15]}}, fsc_shd_rot_q[16*k+:16]};
      fsc_shd_si = fsc_shd_side_t[SIDE_W*k+SIDE_SIGN] ? -fsc_shd_yi : fsc_shd_yi;
      fsc_shd_sq = fsc_shd_side_t[SIDE_W*k+SIDE_SIGN] ? -fsc_shd_yq : fsc_shd_yq;
      if (fsc_shd_u && fsc_shd_side_t[SIDE_W*k+SIDE_UW]) begin
        fsc_shd_c_uw_i = fsc_shd_c_uw_i + fsc_shd_si;
        fsc_shd_c_uw_q = fsc_shd_c_uw_q + fsc_shd_sq;
      end
      if (fsc_shd_u && fsc_shd_side_t[SIDE_W*k+SIDE_UW] && !fsc_shd_side_t[SIDE_W*k+SIDE_SIGN]) begin
        fsc_shd_c_plus_i = fsc_shd_c_plus_i + fsc_shd_yi;
        fsc_shd_c_plus_q = fsc_shd_c_plus_q + fsc_shd_yq;
      end
      if (fsc_shd_u && fsc_shd_side_t[SIDE_W*k+SIDE_H1]) begin
        fsc_shd_c_h1_i = fsc_shd_c_h1_i + fsc_shd_si;
        fsc_shd_c_h1_q = fsc_shd_c_h1_q + fsc_shd_sq;
        fsc_shd_c_seen[0] = 1'b1;
      end
      if (fsc_shd_u && fsc_shd_side_t[SIDE_W*k+SIDE_H2]) begin
        fsc_shd_c_h2_i = fsc_shd_c_h2_i + fsc_shd_si;
        fsc_shd_c_h2_q = fsc_shd_c_h2_q + fsc_shd_sq;
        fsc_shd_c_seen[1] = 1'b1;
      end
      for (b = 0; b < 4; b = b + 1) begin
        if (fsc_shd_u && fsc_shd_side_t[SIDE_W*k+SIDE_HDR]
            && (fsc_shd_side_t[SIDE_W*k+SIDE_HBIT+:2] == b[1:0])) begin
          fsc_shd_c_hb_i[ACC_W*b+:ACC_W] = fsc_shd_c_hb_i[ACC_W*b+:ACC_W] + fsc_shd_yi;
          fsc_shd_c_hb_q[ACC_W*b+:ACC_W] = fsc_shd_c_hb_q[ACC_W*b+:ACC_W] + fsc_shd_yq;
        end
      end
      if (fsc_shd_u && fsc_shd_side_t[SIDE_W*k+SIDE_HDR]) begin
        fsc_shd_c_seen[2] = 1'b1;
      end
      if (fsc_shd_u && fsc_shd_side_t[SIDE_W*k+SIDE_UW]) begin
        fsc_shd_c_seen[3] = 1'b1;
      end
    end
  end

  // Hold the sums, cleared when a target is armed
  reg signed [ACC_W-1:0] fsc_shd_a_uw_i;
  reg signed [ACC_W-1:0] fsc_shd_a_uw_q;
  reg signed [ACC_W-1:0] fsc_shd_a_plus_i;
  reg signed [ACC_W-1:0] fsc_shd_a_plus_q;
  reg signed [ACC_W-1:0] fsc_shd_a_h1_i;
  reg signed [ACC_W-1:0] fsc_shd_a_h1_q;
  reg signed [ACC_W-1:0] fsc_shd_a_h2_i;
  reg signed [ACC_W-1:0] fsc_shd_a_h2_q;
  reg [4*ACC_W-1:0] fsc_shd_a_hb_i;
  reg [4*ACC_W-1:0] fsc_shd_a_hb_q;
  reg [3:0] fsc_shd_seen;
  reg [3:0] fsc_shd_vote_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_a_uw_i <= {ACC_W{1'b0}};
      fsc_shd_a_uw_q <= {ACC_W{1'b0}};
      fsc_shd_a_plus_i <= {ACC_W{1'b0}};
      fsc_shd_a_plus_q <= {ACC_W{1'b0}};
      fsc_shd_a_h1_i <= {ACC_W{1'b0}};
      fsc_shd_a_h1_q <= {ACC_W{1'b0}};
      fsc_shd_a_h2_i <= {ACC_W{1'b0}};
      fsc_shd_a_h2_q <= {ACC_W{1'b0}};
      fsc_shd_a_hb_i <= {4 * ACC_W{1'b0}};
      fsc_shd_a_hb_q <= {4 * ACC_W{1'b0}};
      fsc_shd_seen <= 4'b0000;
    end else if (fsc_shd_arm) begin
      fsc_shd_a_uw_i <= {ACC_W{1'b0}};
      fsc_shd_a_uw_q <= {ACC_W{1'b0}};
      fsc_shd_a_plus_i <= {ACC_W{1'b0}};
      fsc_shd_a_plus_q <= {ACC_W{1'b0}};
      fsc_shd_a_h1_i <= {ACC_W{1'b0}};
      fsc_shd_a_h1_q <= {ACC_W{1'b0}};
      fsc_shd_a_h2_i <= {ACC_W{1'b0}};
      fsc_shd_a_h2_q <= {ACC_W{1'b0}};
      fsc_shd_a_hb_i <= {4 * ACC_W{1'b0}};
      fsc_shd_a_hb_q <= {4 * ACC_W{1'b0}};
      fsc_shd_seen <= 4'b0000;
    end else begin
      fsc_shd_a_uw_i   <= fsc_shd_a_uw_i + fsc_shd_c_uw_i;
      fsc_shd_a_uw_q   <= fsc_shd_a_uw_q + fsc_shd_c_uw_q;
      fsc_shd_a_plus_i <= fsc_shd_a_plus_i + fsc_shd_c_plus_i;
      fsc_shd_a_plus_q <= fsc_shd_a_plus_q + fsc_shd_c_plus_q;
      fsc_shd_a_h1_i   <= fsc_shd_a_h1_i + fsc_shd_c_h1_i;
      fsc_shd_a_h1_q   <= fsc_shd_a_h1_q + fsc_shd_c_h1_q;
      fsc_shd_a_h2_i   <= fsc_shd_a_h2_i + fsc_shd_c_h2_i;
      fsc_shd_a_h2_q   <= fsc_shd_a_h2_q + fsc_shd_c_h2_q;
      for (k = 0; k < 4; k = k + 1) begin
        fsc_shd_a_hb_i[ACC_W*k+:ACC_W] <= fsc_shd_a_hb_i[ACC_W*k+:ACC_W] + fsc_shd_c_hb_i[ACC_W*k+:ACC_W];
        fsc_shd_a_hb_q[ACC_W*k+:ACC_W] <= fsc_shd_a_hb_q[ACC_W*k+:ACC_W] + fsc_shd_c_hb_q[ACC_W*k+:ACC_W];
      end
      fsc_shd_seen <= fsc_shd_seen | fsc_shd_c_seen;
    end
  end

  // Both half words and the header need a symbol that was not erased
  assign fsc_shd_usable = fsc_shd_seen[0] && fsc_shd_seen[1] && fsc_shd_seen[2] && !fsc_shd_bad;

  assign fsc_shd_uw_i   = fsc_shd_a_uw_i;
  assign fsc_shd_uw_q   = fsc_shd_a_uw_q;
  assign fsc_shd_plus_i = fsc_shd_a_plus_i;
  assign fsc_shd_plus_q = fsc_shd_a_plus_q;
  assign fsc_shd_h1_i   = fsc_shd_a_h1_i;
  assign fsc_shd_h1_q   = fsc_shd_a_h1_q;
  assign fsc_shd_h2_i   = fsc_shd_a_h2_i;
  assign fsc_shd_h2_q   = fsc_shd_a_h2_q;

  // Vote the header bits against the word's phase, one product per clock
  // The bits are decided as the header vote of the carrier loop decides them, from bits 19 to 4 of
  // each bit sum against bits 23 to 8 of the word sum. One multiplier forms the I product of a bit and
  // then its Q product, because the answer can wait the extra clocks.
  wire signed [15:0] fsc_shd_ref_i = fsc_shd_seen[3] ? fsc_shd_a_uw_i[23:8] : 16'sd16384;
  wire signed [15:0] fsc_shd_ref_q = fsc_shd_seen[3] ? fsc_shd_a_uw_q[23:8] : 16'sd0;
  wire [2:0] fsc_shd_vote_at = fsc_shd_vote_step[2:0] - 3'd1;
  wire [1:0] fsc_shd_vote_bit = fsc_shd_vote_at[2:1];
  wire fsc_shd_vote_part = fsc_shd_vote_at[0];
  wire [4*ACC_W-1:0] fsc_shd_vote_hb = fsc_shd_vote_part ? fsc_shd_a_hb_q : fsc_shd_a_hb_i;
  wire signed [15:0] fsc_shd_vote_h = fsc_shd_vote_hb[ACC_W*fsc_shd_vote_bit+4+:16];
  wire signed [15:0] fsc_shd_vote_r = fsc_shd_vote_part ? fsc_shd_ref_q : fsc_shd_ref_i;
  reg signed [31:0] fsc_shd_vote_p;
  reg signed [31:0] fsc_shd_vote_pi;
  reg [1:0] fsc_shd_vote_sel;
  reg fsc_shd_vote_sel_q;
  reg fsc_shd_vote_have;
  reg signed [ACC_W-1:0] fsc_shd_y_hdr_i;
  reg signed [ACC_W-1:0] fsc_shd_y_hdr_q;
  wire signed [32:0] fsc_shd_vote_sum = $signed(
      {fsc_shd_vote_pi[31], fsc_shd_vote_pi}
  ) + $signed(
      {fsc_shd_vote_p[31], fsc_shd_vote_p}
  );
  wire [ACC_W-1:0] fsc_shd_sel_i = fsc_shd_a_hb_i[ACC_W*fsc_shd_vote_sel+:ACC_W];
  wire [ACC_W-1:0] fsc_shd_sel_q = fsc_shd_a_hb_q[ACC_W*fsc_shd_vote_sel+:ACC_W];
  wire fsc_shd_vote_mult = (fsc_shd_vote_step != 4'd0) && (fsc_shd_vote_step != VOTE_LAST);
  assign fsc_shd_vote_end = (fsc_shd_vote_step == VOTE_LAST);

  always @(posedge clk) begin
    fsc_shd_vote_p <= fsc_shd_vote_h * fsc_shd_vote_r;
    fsc_shd_vote_sel <= fsc_shd_vote_bit;
    fsc_shd_vote_sel_q <= fsc_shd_vote_part;
    if (!fsc_shd_vote_sel_q) begin
      fsc_shd_vote_pi <= fsc_shd_vote_p;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_shd_vote_step <= 4'd0;
      fsc_shd_vote_have <= 1'b0;
      fsc_shd_y_hdr_i   <= {ACC_W{1'b0}};
      fsc_shd_y_hdr_q   <= {ACC_W{1'b0}};
    end else if (fsc_shd_drop || fsc_shd_arm) begin
      fsc_shd_vote_step <= 4'd0;
      fsc_shd_vote_have <= 1'b0;
    end else begin
      if (fsc_shd_edge_t) begin
        fsc_shd_vote_step <= 4'd1;
        fsc_shd_y_hdr_i   <= {ACC_W{1'b0}};
        fsc_shd_y_hdr_q   <= {ACC_W{1'b0}};
      end else if (fsc_shd_vote_step == VOTE_LAST) begin
        fsc_shd_vote_step <= 4'd0;
      end else if (fsc_shd_vote_step != 4'd0) begin
        fsc_shd_vote_step <= fsc_shd_vote_step + 4'd1;
      end
      fsc_shd_vote_have <= fsc_shd_vote_mult;

      // Add the bit sum with its decided sign once both products are in
      if (fsc_shd_vote_have && fsc_shd_vote_sel_q) begin
        if (fsc_shd_vote_sum < 33'sd0) begin
          fsc_shd_y_hdr_i <= fsc_shd_y_hdr_i - fsc_shd_sel_i;
          fsc_shd_y_hdr_q <= fsc_shd_y_hdr_q - fsc_shd_sel_q;
        end else begin
          fsc_shd_y_hdr_i <= fsc_shd_y_hdr_i + fsc_shd_sel_i;
          fsc_shd_y_hdr_q <= fsc_shd_y_hdr_q + fsc_shd_sel_q;
        end
      end
    end
  end

  assign fsc_shd_hdr_i = fsc_shd_y_hdr_i;
  assign fsc_shd_hdr_q = fsc_shd_y_hdr_q;

endmodule
