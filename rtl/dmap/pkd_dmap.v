// Soft demapper

module pkd_dmap (
    clk,
    rst_n,
    pp_eq_valid,
    dmap_eq_ready,
    pp_eq_cnt,
    pp_eq_i,
    pp_eq_q,
    pp_eq_erase,
    pp_eq_type,
    pp_eq_desc,
    pp_eq_bank,
    pp_eq_fstart,
    pp_eq_flast,
    pp_eq_wlast,
    fsc_desc_tab,
    fsc_seg_tab,
    reg_dmap_cfg_p0,
    reg_dmap_cfg_p1,
    reg_cmt_frame,
    reg_frame_page,
    reg_dmap_ctl,
    reg_dmap_ctl_wr,
    dmap_stat,
    fsc_nvar,
    fsc_nvar_valid,
    m_axis_llr_tvalid,
    m_axis_llr_tready,
    m_axis_llr_tdata,
    m_axis_llr_tuser,
    m_axis_llr_tlast,
    dmap_dist_valid,
    dmap_dist_bank,
    dmap_dist_sum,
    dmap_dist_cnt,
    dmap_frame_done,
    dmap_frame_page,
    dmap_frame_desc,
    dmap_evt_erased,
    dmap_evt_frames
);

  parameter integer LANES = 4;

  `include "pkd_defs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer CFG_W = 32 * PKD_DMAP_CFG_WORDS;
  localparam integer TDATA_W = 8 * ((PKD_SLOT_W * LANES + 7) / 8);
  localparam integer TUSER_W = 2 * LANES + 1 + PKD_MODE_W;
  localparam integer POINTS = 32;
  localparam integer SLOTS = 60;
  localparam integer LABEL_W = 5;
  localparam integer COORD_W = 9;
  localparam integer POINT_W = 2 * COORD_W;
  localparam integer DIST_W = 19;
  localparam integer SHIFT_W = 4;
  localparam integer MULT_W = 10;
  localparam integer ROUND_W = 5;
  localparam integer COMBOS = 4;
  localparam integer BASE_8PSK = 4;
  localparam integer BASE_16APSK = 12;
  localparam integer BASE_32APSK = 28;
  localparam [PKD_DMAP_NVAR_LOG2_W-1:0] LOG2_MIN = 3'd2;

  // Beat flags carried from stage 2 to stage 14
  localparam integer FL_VALID = 0;
  localparam integer FL_FSTART = 1;
  localparam integer FL_FLAST = 2;
  localparam integer FL_WLAST = 3;
  localparam integer FL_BANK = 4;
  localparam integer FL_PAGE = 5;
  localparam integer FL_MODE = 6;
  localparam integer FL_BITS = FL_MODE + PKD_MODE_W;
  localparam integer FL_DATA = FL_BITS + 3;
  localparam integer FL_KEEP = FL_DATA + LANES;
  localparam integer FL_ERASE = FL_KEEP + LANES;
  localparam integer FLAG_W = FL_ERASE + LANES;
  localparam integer FLAG_STAGES = 12;

  input wire clk;
  input wire rst_n;

  // Equalized symbols
  input wire pp_eq_valid;
  output wire dmap_eq_ready;
  input wire [CNT_W-1:0] pp_eq_cnt;
  input wire [PKD_EQ_W*LANES-1:0] pp_eq_i;
  input wire [PKD_EQ_W*LANES-1:0] pp_eq_q;
  input wire [LANES-1:0] pp_eq_erase;
  input wire [PKD_TYPE_W*LANES-1:0] pp_eq_type;
  // Every item of a beat has the descriptor and bank of lane 0, and a frame starts in lane 0
  // verilator lint_off UNUSEDSIGNAL
  input wire [PKD_DESC_IDX_W*LANES-1:0] pp_eq_desc;
  input wire [LANES-1:0] pp_eq_bank;
  input wire [LANES-1:0] pp_eq_fstart;
  // verilator lint_on UNUSEDSIGNAL
  input wire [LANES-1:0] pp_eq_flast;
  input wire [LANES-1:0] pp_eq_wlast;
  input wire [PKD_DESC_N*PKD_DESC_W-1:0] fsc_desc_tab;
  input wire [PKD_DESC_N*PKD_SEG_W-1:0] fsc_seg_tab;

  // Registers
  input wire [CFG_W-1:0] reg_dmap_cfg_p0;
  input wire [CFG_W-1:0] reg_dmap_cfg_p1;
  input wire reg_cmt_frame;
  input wire reg_frame_page;
  input wire [32*PKD_DMAP_CTL_WORDS-1:0] reg_dmap_ctl;
  input wire [PKD_DMAP_CTL_WORDS-1:0] reg_dmap_ctl_wr;
  output wire [32*PKD_DMAP_STAT_WORDS-1:0] dmap_stat;
  input wire [PKD_DMAP_NVAR_W-1:0] fsc_nvar;
  input wire fsc_nvar_valid;

  // LLR stream
  output wire m_axis_llr_tvalid;
  input wire m_axis_llr_tready;
  output wire [TDATA_W-1:0] m_axis_llr_tdata;
  output wire [TUSER_W-1:0] m_axis_llr_tuser;
  output wire m_axis_llr_tlast;

  // Decision distance and events
  output wire dmap_dist_valid;
  output wire dmap_dist_bank;
  output wire [23:0] dmap_dist_sum;
  output wire [5:0] dmap_dist_cnt;
  output wire dmap_frame_done;
  output wire dmap_frame_page;
  output wire [PKD_DESC_IDX_W-1:0] dmap_frame_desc;
  output wire [PKD_EVT_W-1:0] dmap_evt_erased;
  output wire [PKD_EVT_W-1:0] dmap_evt_frames;

  genvar l;
  genvar p;

  // Segment delay buffer, so that the segment hold never stalls the chain upstream
  localparam integer IN_W = CNT_W + LANES * (2 * PKD_EQ_W + PKD_TYPE_W + 3) + PKD_DESC_IDX_W + 2;
  localparam integer SEG_DEPTH = (LANES > 1) ? PKD_SEG_BUF_LARGE : PKD_SEG_BUF_SMALL;
  localparam integer SEG_ADDR_W = $clog2(SEG_DEPTH);

  wire dmap_in_valid;
  wire dmap_buf_full;
  wire dmap_accept;
  wire [CNT_W-1:0] dmap_in_cnt;
  wire [PKD_EQ_W*LANES-1:0] dmap_in_i;
  wire [PKD_EQ_W*LANES-1:0] dmap_in_q;
  wire [LANES-1:0] dmap_in_erase;
  wire [PKD_TYPE_W*LANES-1:0] dmap_in_type;
  wire [PKD_DESC_IDX_W-1:0] dmap_in_desc;
  wire dmap_in_bank;
  wire dmap_in_fstart;
  wire [LANES-1:0] dmap_in_flast;
  wire [LANES-1:0] dmap_in_wlast;

  pkd_dmap_segbuf #(
      .WIDTH (IN_W),
      .DEPTH (SEG_DEPTH),
      .ADDR_W(SEG_ADDR_W)
  ) u_segbuf (
      .clk(clk),
      .rst_n(rst_n),
      .segbuf_in_valid(pp_eq_valid),
      .segbuf_in_ready(dmap_eq_ready),
      .segbuf_in_data({
        pp_eq_wlast,
        pp_eq_flast,
        pp_eq_fstart[0],
        pp_eq_bank[0],
        pp_eq_desc[PKD_DESC_IDX_W-1:0],
        pp_eq_type,
        pp_eq_erase,
        pp_eq_q,
        pp_eq_i,
        pp_eq_cnt
      }),
      .segbuf_out_valid(dmap_in_valid),
      .segbuf_out_ready(dmap_accept),
      .segbuf_full(dmap_buf_full),
      .segbuf_out_data({
        dmap_in_wlast,
        dmap_in_flast,
        dmap_in_fstart,
        dmap_in_bank,
        dmap_in_desc,
        dmap_in_type,
        dmap_in_erase,
        dmap_in_q,
        dmap_in_i,
        dmap_in_cnt
      })
  );

  // Stage 0, take the beat at the head of the buffer
  reg [LANES-1:0] dmap_lanes_in;
  reg dmap_needs_mode;
  integer n;
  always @(*) begin
    dmap_needs_mode = 1'b0;
    for (n = 0; n < LANES; n = n + 1) begin
      dmap_lanes_in[n] = (n < dmap_in_cnt);
      if (dmap_lanes_in[n] && (dmap_in_type[n*PKD_TYPE_W+:PKD_TYPE_W] >= PKD_TYPE_PILOT)) begin
        dmap_needs_mode = 1'b1;
      end
    end
  end

  // Hold a beat with data or pilot symbols while its frame's header is still pending
  wire dmap_room;
  wire dmap_desc_pend = fsc_desc_tab[dmap_in_desc*PKD_DESC_W+PKD_DESC_PEND_LSB];
  wire dmap_seg_hold;
  wire [LANES-1:0] dmap_seg_erase;
  assign dmap_accept = dmap_in_valid && dmap_room && !(dmap_needs_mode && dmap_desc_pend)
      && !dmap_seg_hold;

  // Hold a data symbol until the carrier on both sides of its segment is judged
  pkd_dmap_seg #(
      .LANES(LANES)
  ) u_seg (
      .clk            (clk),
      .rst_n          (rst_n),
      .dmap_seg_cnt   (dmap_in_cnt),
      .dmap_seg_type  (dmap_in_type),
      .dmap_seg_fstart(dmap_in_fstart),
      .dmap_seg_desc  (dmap_in_desc),
      .dmap_seg_accept(dmap_accept),
      .dmap_seg_full  (dmap_buf_full),
      .fsc_seg_tab    (fsc_seg_tab),
      .dmap_seg_hold  (dmap_seg_hold),
      .dmap_seg_erase (dmap_seg_erase)
  );
  wire dmap_accept_last = dmap_accept && ((dmap_in_flast & dmap_lanes_in) != {LANES{1'b0}});

  // Remember the descriptor of every frame whose last beat is inside, to name it when it is sent
  localparam integer DONE_N = 4;
  reg [PKD_DESC_IDX_W-1:0] dmap_done_fifo[0:DONE_N-1];
  reg [1:0] dmap_done_wr;
  reg [1:0] dmap_done_rd;
  wire dmap_done_push = dmap_accept_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_done_wr <= 2'd0;
      dmap_done_rd <= 2'd0;
    end else begin
      if (dmap_done_push) begin
        dmap_done_wr <= dmap_done_wr + 2'd1;
      end
      if (dmap_frame_done) begin
        dmap_done_rd <= dmap_done_rd + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (dmap_done_push) begin
      dmap_done_fifo[dmap_done_wr] <= dmap_in_desc;
    end
  end

  assign dmap_frame_desc = dmap_done_fifo[dmap_done_rd];

  reg dmap_valid_s0;
  reg [LANES-1:0] dmap_lane_s0;
  reg [PKD_EQ_W*LANES-1:0] dmap_i_s0;
  reg [PKD_EQ_W*LANES-1:0] dmap_q_s0;
  reg [LANES-1:0] dmap_erase_s0;
  reg [PKD_TYPE_W*LANES-1:0] dmap_type_s0;
  reg [PKD_DESC_IDX_W-1:0] dmap_desc_s0;
  reg dmap_bank_s0;
  reg dmap_fstart_s0;
  reg dmap_flast_s0;
  reg dmap_wlast_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_valid_s0  <= 1'b0;
      dmap_lane_s0   <= {LANES{1'b0}};
      dmap_fstart_s0 <= 1'b0;
      dmap_flast_s0  <= 1'b0;
      dmap_wlast_s0  <= 1'b0;
    end else begin
      dmap_valid_s0  <= dmap_accept;
      dmap_lane_s0   <= dmap_accept ? dmap_lanes_in : {LANES{1'b0}};
      dmap_fstart_s0 <= dmap_accept && dmap_lanes_in[0] && dmap_in_fstart;
      dmap_flast_s0  <= dmap_accept_last;
      dmap_wlast_s0  <= dmap_accept && ((dmap_in_wlast & dmap_lanes_in) != {LANES{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (dmap_accept) begin
      dmap_i_s0     <= dmap_in_i;
      dmap_q_s0     <= dmap_in_q;
      dmap_erase_s0 <= dmap_in_erase | dmap_seg_erase;
      dmap_type_s0  <= dmap_in_type;
      dmap_desc_s0  <= dmap_in_desc;
      dmap_bank_s0  <= dmap_in_bank;
    end
  end

  // Stage 1, read the frame descriptor
  // verilator lint_off UNUSEDSIGNAL
  wire [PKD_DESC_W-1:0] dmap_desc_entry = fsc_desc_tab[dmap_desc_s0*PKD_DESC_W+:PKD_DESC_W];
  // verilator lint_on UNUSEDSIGNAL

  reg dmap_valid_s1;
  reg [LANES-1:0] dmap_lane_s1;
  reg [PKD_EQ_W*LANES-1:0] dmap_i_s1;
  reg [PKD_EQ_W*LANES-1:0] dmap_q_s1;
  reg [LANES-1:0] dmap_erase_s1;
  reg [PKD_TYPE_W*LANES-1:0] dmap_type_s1;
  reg dmap_bank_s1;
  reg dmap_fstart_s1;
  reg dmap_flast_s1;
  reg dmap_wlast_s1;
  reg [PKD_MODE_W-1:0] dmap_mode_s1;
  reg [PKD_MOD_W-1:0] dmap_mod_s1;
  reg dmap_page_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_valid_s1  <= 1'b0;
      dmap_lane_s1   <= {LANES{1'b0}};
      dmap_fstart_s1 <= 1'b0;
      dmap_flast_s1  <= 1'b0;
      dmap_wlast_s1  <= 1'b0;
    end else begin
      dmap_valid_s1  <= dmap_valid_s0;
      dmap_lane_s1   <= dmap_lane_s0;
      dmap_fstart_s1 <= dmap_fstart_s0;
      dmap_flast_s1  <= dmap_flast_s0;
      dmap_wlast_s1  <= dmap_wlast_s0;
    end
  end

  always @(posedge clk) begin
    dmap_i_s1     <= dmap_i_s0;
    dmap_q_s1     <= dmap_q_s0;
    dmap_erase_s1 <= dmap_erase_s0;
    dmap_type_s1  <= dmap_type_s0;
    dmap_bank_s1  <= dmap_bank_s0;
    dmap_mode_s1  <= dmap_desc_entry[PKD_DESC_MODE_LSB+:PKD_MODE_W];
    dmap_mod_s1   <= dmap_desc_entry[PKD_DESC_MOD_LSB+:PKD_MOD_W];
    dmap_page_s1  <= dmap_desc_entry[PKD_DESC_PAGE_LSB];
  end

  // Classify the items
  reg [LANES-1:0] dmap_pilot_s1;
  reg [LANES-1:0] dmap_data_s1;
  always @(*) begin
    for (n = 0; n < LANES; n = n + 1) begin
      dmap_data_s1[n] = dmap_lane_s1[n] && (dmap_type_s1[n*PKD_TYPE_W+:PKD_TYPE_W] == PKD_TYPE_DATA);
      dmap_pilot_s1[n] = dmap_lane_s1[n] && !dmap_erase_s1[n] &&
          (dmap_type_s1[n*PKD_TYPE_W+:PKD_TYPE_W] == PKD_TYPE_PILOT);
    end
  end

  // Select the page of the frame
  // The mode table in word 0 is read by the frame unit, not here
  // verilator lint_off UNUSEDSIGNAL
  wire [CFG_W-1:0] dmap_cfg_s1 = dmap_page_s1 ? reg_dmap_cfg_p1 : reg_dmap_cfg_p0;
  // verilator lint_on UNUSEDSIGNAL
  wire [PKD_DMAP_PILOT_AMP_W-1:0] dmap_amp_s1 = dmap_cfg_s1[PKD_DMAP_PILOT_AMP_LSB+:PKD_DMAP_PILOT_AMP_W];
  wire [PKD_DMAP_NVAR_LOG2_W-1:0] dmap_log2_cfg_s1 =
      dmap_cfg_s1[PKD_DMAP_NVAR_LOG2_LSB+:PKD_DMAP_NVAR_LOG2_W];
  wire [PKD_DMAP_NVAR_LOG2_W-1:0] dmap_log2_s1 = (dmap_log2_cfg_s1 < LOG2_MIN) ? LOG2_MIN : dmap_log2_cfg_s1;

  // Gather the labels of every modulation
  wire [4*2-1:0] dmap_lbl_qpsk = dmap_cfg_s1[PKD_DMAP_LABEL_QPSK_LSB+:PKD_DMAP_LABEL_QPSK_W];
  wire [8*3-1:0] dmap_lbl_8psk = dmap_cfg_s1[PKD_DMAP_LABEL_8PSK_LSB+:PKD_DMAP_LABEL_8PSK_W];
  wire [16*4-1:0] dmap_lbl_16apsk = {
    dmap_cfg_s1[PKD_DMAP_LABEL_16APSK_1_LSB+:PKD_DMAP_LABEL_16APSK_W],
    dmap_cfg_s1[PKD_DMAP_LABEL_16APSK_0_LSB+:PKD_DMAP_LABEL_16APSK_W]
  };
  wire [32*5-1:0] dmap_lbl_32apsk = {
    dmap_cfg_s1[PKD_DMAP_LABEL_32APSK_5_LSB+:PKD_DMAP_LABEL_32APSK_5_W],
    dmap_cfg_s1[PKD_DMAP_LABEL_32APSK_4_LSB+:PKD_DMAP_LABEL_32APSK_W],
    dmap_cfg_s1[PKD_DMAP_LABEL_32APSK_3_LSB+:PKD_DMAP_LABEL_32APSK_W],
    dmap_cfg_s1[PKD_DMAP_LABEL_32APSK_2_LSB+:PKD_DMAP_LABEL_32APSK_W],
    dmap_cfg_s1[PKD_DMAP_LABEL_32APSK_1_LSB+:PKD_DMAP_LABEL_32APSK_W],
    dmap_cfg_s1[PKD_DMAP_LABEL_32APSK_0_LSB+:PKD_DMAP_LABEL_32APSK_W]
  };

  // Built points of both pages
  wire [2*SLOTS*POINT_W-1:0] dmap_points;
  wire dmap_build_busy;

  pkd_dmap_build u_build (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_dmap_cfg_p0(reg_dmap_cfg_p0),
      .reg_dmap_cfg_p1(reg_dmap_cfg_p1),
      .reg_cmt_frame  (reg_cmt_frame),
      .reg_frame_page (reg_frame_page),
      .dmap_build_busy(dmap_build_busy),
      .dmap_points    (dmap_points)
  );

  // Stage 2, constellation of the beat
  reg [POINTS*POINT_W-1:0] dmap_points_s2;
  reg [POINTS-1:0] dmap_mask_s2;
  reg [POINTS*LABEL_W-1:0] dmap_labels_s2;
  reg [PKD_EQ_W*LANES-1:0] dmap_i_s2;
  reg [PKD_EQ_W*LANES-1:0] dmap_q_s2;
  reg [FLAG_W-1:0] dmap_flags_s2;

  wire [SLOTS*POINT_W-1:0] dmap_page_points_s1 = dmap_page_s1 ?
      dmap_points[SLOTS*POINT_W+:SLOTS*POINT_W] : dmap_points[0+:SLOTS*POINT_W];

  generate
    for (p = 0; p < POINTS; p = p + 1) begin : g_point
      reg [POINT_W-1:0] point;
      reg [LABEL_W-1:0] label;
      reg in_set;
      always @(*) begin
        point  = {POINT_W{1'b0}};
        label  = {LABEL_W{1'b0}};
        in_set = 1'b0;
        case (dmap_mod_s1)
          PKD_MOD_QPSK: begin
            if (p < 4) begin
              point  = dmap_page_points_s1[((p<4)?p : 0)*POINT_W+:POINT_W];
              label  = {3'b000, dmap_lbl_qpsk[((p<4)?p : 0)*2+:2]};
              in_set = 1'b1;
            end
          end
          PKD_MOD_8PSK: begin
            if (p < 8) begin
              point  = dmap_page_points_s1[(BASE_8PSK+((p<8)?p : 0))*POINT_W+:POINT_W];
              label  = {2'b00, dmap_lbl_8psk[((p<8)?p : 0)*3+:3]};
              in_set = 1'b1;
            end
          end
          PKD_MOD_16APSK: begin
            if (p < 16) begin
              point  = dmap_page_points_s1[(BASE_16APSK+((p<16)?p : 0))*POINT_W+:POINT_W];
              label  = {1'b0, dmap_lbl_16apsk[((p<16)?p : 0)*4+:4]};
              in_set = 1'b1;
            end
          end
          default: begin
            point  = dmap_page_points_s1[(BASE_32APSK+p)*POINT_W+:POINT_W];
            label  = dmap_lbl_32apsk[p*5+:5];
            in_set = 1'b1;
          end
        endcase
      end

      always @(posedge clk) begin
        dmap_points_s2[p*POINT_W+:POINT_W] <= point;
        dmap_labels_s2[p*LABEL_W+:LABEL_W] <= label;
        dmap_mask_s2[p] <= in_set;
      end
    end
  endgenerate

  always @(posedge clk) begin
    dmap_i_s2 <= dmap_i_s1;
    dmap_q_s2 <= dmap_q_s1;
  end

  // Carry the beat flags
  wire [FLAG_W-1:0] dmap_flags_s1;
  assign dmap_flags_s1[FL_VALID] = dmap_valid_s1;
  assign dmap_flags_s1[FL_FSTART] = dmap_fstart_s1;
  assign dmap_flags_s1[FL_FLAST] = dmap_flast_s1;
  assign dmap_flags_s1[FL_WLAST] = dmap_wlast_s1;
  assign dmap_flags_s1[FL_BANK] = dmap_bank_s1;
  assign dmap_flags_s1[FL_PAGE] = dmap_page_s1;
  assign dmap_flags_s1[FL_MODE+:PKD_MODE_W] = dmap_mode_s1;
  assign dmap_flags_s1[FL_BITS+:3] = {1'b0, dmap_mod_s1} + 3'd2;
  assign dmap_flags_s1[FL_DATA+:LANES] = dmap_data_s1;
  assign dmap_flags_s1[FL_KEEP+:LANES] = dmap_data_s1 & ~dmap_erase_s1;
  assign dmap_flags_s1[FL_ERASE+:LANES] = dmap_data_s1 & dmap_erase_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_flags_s2 <= {FLAG_W{1'b0}};
    end else begin
      dmap_flags_s2 <= dmap_flags_s1;
    end
  end

  // Flags of stages 3 to 14, of which a few stages are tapped
  // verilator lint_off UNUSEDSIGNAL
  wire [FLAG_W*FLAG_STAGES-1:0] dmap_flag_taps;
  // verilator lint_on UNUSEDSIGNAL

  pkd_dmap_pipe #(
      .WIDTH (FLAG_W),
      .STAGES(FLAG_STAGES)
  ) u_flag_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .dmap_pipe_in  (dmap_flags_s2),
      .dmap_pipe_taps(dmap_flag_taps)
  );

  // Several stages only use part of the flags
  // verilator lint_off UNUSEDSIGNAL
  wire [FLAG_W-1:0] dmap_flags_s8 = dmap_flag_taps[(8-3)*FLAG_W+:FLAG_W];
  wire [FLAG_W-1:0] dmap_flags_s10 = dmap_flag_taps[(10-3)*FLAG_W+:FLAG_W];
  wire [FLAG_W-1:0] dmap_flags_s13 = dmap_flag_taps[(13-3)*FLAG_W+:FLAG_W];
  wire [FLAG_W-1:0] dmap_flags_s14 = dmap_flag_taps[(14-3)*FLAG_W+:FLAG_W];
  // verilator lint_on UNUSEDSIGNAL

  // Delay the point mask and labels to the stages that use them
  // verilator lint_off UNUSEDSIGNAL
  wire [POINTS*2-1:0] dmap_mask_taps;
  wire [POINTS*LABEL_W*3-1:0] dmap_label_taps;
  // verilator lint_on UNUSEDSIGNAL

  pkd_dmap_pipe #(
      .WIDTH (POINTS),
      .STAGES(2)
  ) u_mask_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .dmap_pipe_in  (dmap_mask_s2),
      .dmap_pipe_taps(dmap_mask_taps)
  );

  pkd_dmap_pipe #(
      .WIDTH (POINTS * LABEL_W),
      .STAGES(3)
  ) u_label_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .dmap_pipe_in  (dmap_labels_s2),
      .dmap_pipe_taps(dmap_label_taps)
  );

  wire [POINTS-1:0] dmap_mask_s4 = dmap_mask_taps[POINTS+:POINTS];
  wire [POINTS*LABEL_W-1:0] dmap_labels_s5 = dmap_label_taps[2*POINTS*LABEL_W+:POINTS*LABEL_W];

  // Noise variance and scale
  wire [COMBOS*SHIFT_W-1:0] dmap_sc_shift;
  wire [COMBOS*MULT_W-1:0] dmap_sc_mult;
  wire [COMBOS*ROUND_W-1:0] dmap_sc_round;
  wire [PKD_DMAP_NVAR_W-1:0] dmap_nvar0;
  wire [PKD_DMAP_NVAR_W-1:0] dmap_nvar1;
  wire [1:0] dmap_nvar_valid;
  wire dmap_nvar_clear = reg_dmap_ctl_wr[0] && reg_dmap_ctl[PKD_DMAP_NVAR_CLEAR_LSB];
  wire dmap_nvar_hold = reg_dmap_ctl[PKD_DMAP_NVAR_HOLD_LSB];

  pkd_dmap_nvar #(
      .LANES(LANES)
  ) u_nvar (
      .clk              (clk),
      .rst_n            (rst_n),
      .dmap_valid_s1    (dmap_valid_s1),
      .dmap_pilot_s1    (dmap_pilot_s1),
      .dmap_i_s1        (dmap_i_s1),
      .dmap_q_s1        (dmap_q_s1),
      .dmap_bank_s1     (dmap_bank_s1),
      .dmap_amp_s1      (dmap_amp_s1),
      .dmap_log2_s1     (dmap_log2_s1),
      .dmap_llr_scale_p0(reg_dmap_cfg_p0[PKD_DMAP_LLR_SCALE_LSB+:PKD_DMAP_LLR_SCALE_W]),
      .dmap_llr_scale_p1(reg_dmap_cfg_p1[PKD_DMAP_LLR_SCALE_LSB+:PKD_DMAP_LLR_SCALE_W]),
      .fsc_nvar         (fsc_nvar),
      .fsc_nvar_valid   (fsc_nvar_valid),
      .dmap_nvar_clear  (dmap_nvar_clear),
      .dmap_nvar_hold   (dmap_nvar_hold),
      .dmap_sc_shift    (dmap_sc_shift),
      .dmap_sc_mult     (dmap_sc_mult),
      .dmap_sc_round    (dmap_sc_round),
      .dmap_nvar0       (dmap_nvar0),
      .dmap_nvar1       (dmap_nvar1),
      .dmap_nvar_valid  (dmap_nvar_valid)
  );

  // Stage 10, pick the scale of the bank and page of the beat
  wire [1:0] dmap_combo_s10 = {dmap_flags_s10[FL_PAGE], dmap_flags_s10[FL_BANK]};
  wire [SHIFT_W-1:0] dmap_shift_s10 = dmap_sc_shift[dmap_combo_s10*SHIFT_W+:SHIFT_W];
  wire [MULT_W-1:0] dmap_mult_s10 = dmap_sc_mult[dmap_combo_s10*MULT_W+:MULT_W];
  wire [ROUND_W-1:0] dmap_round_s10 = dmap_sc_round[dmap_combo_s10*ROUND_W+:ROUND_W];

  // Lanes
  wire [DIST_W*LANES-1:0] dmap_dmin_s8;
  wire [PKD_SLOT_W*LANES-1:0] dmap_llr_s14;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      pkd_dmap_lane u_lane (
          .clk           (clk),
          .dmap_i_s2     (dmap_i_s2[l*PKD_EQ_W+:PKD_EQ_W]),
          .dmap_q_s2     (dmap_q_s2[l*PKD_EQ_W+:PKD_EQ_W]),
          .dmap_points_s2(dmap_points_s2),
          .dmap_mask_s4  (dmap_mask_s4),
          .dmap_labels_s5(dmap_labels_s5),
          .dmap_shift_s10(dmap_shift_s10),
          .dmap_mult_s10 (dmap_mult_s10),
          .dmap_round_s10(dmap_round_s10),
          .dmap_bits_s13 (dmap_flags_s13[FL_BITS+:3]),
          .dmap_zero_s13 (!dmap_flags_s13[FL_KEEP+l]),
          .dmap_dmin_s8  (dmap_dmin_s8[l*DIST_W+:DIST_W]),
          .dmap_llr_s14  (dmap_llr_s14[l*PKD_SLOT_W+:PKD_SLOT_W])
      );
    end
  endgenerate

  // Decision distance per window
  pkd_dmap_dist #(
      .LANES(LANES)
  ) u_dist (
      .clk            (clk),
      .rst_n          (rst_n),
      .dmap_valid_s8  (dmap_flags_s8[FL_VALID]),
      .dmap_keep_s8   (dmap_flags_s8[FL_KEEP+:LANES]),
      .dmap_dmin_s8   (dmap_dmin_s8),
      .dmap_wlast_s8  (dmap_flags_s8[FL_WLAST]),
      .dmap_bank_s8   (dmap_flags_s8[FL_BANK]),
      .dmap_dist_valid(dmap_dist_valid),
      .dmap_dist_bank (dmap_dist_bank),
      .dmap_dist_sum  (dmap_dist_sum),
      .dmap_dist_cnt  (dmap_dist_cnt)
  );

  // Packing and output
  pkd_dmap_pack #(
      .LANES(LANES)
  ) u_pack (
      .clk              (clk),
      .rst_n            (rst_n),
      .dmap_valid_s14   (dmap_flags_s14[FL_VALID]),
      .dmap_data_s14    (dmap_flags_s14[FL_DATA+:LANES]),
      .dmap_erase_s14   (dmap_flags_s14[FL_ERASE+:LANES]),
      .dmap_llr_s14     (dmap_llr_s14),
      .dmap_fstart_s14  (dmap_flags_s14[FL_FSTART]),
      .dmap_flast_s14   (dmap_flags_s14[FL_FLAST]),
      .dmap_mode_s14    (dmap_flags_s14[FL_MODE+:PKD_MODE_W]),
      .dmap_page_s14    (dmap_flags_s14[FL_PAGE]),
      .dmap_accept      (dmap_accept),
      .dmap_accept_last (dmap_accept_last),
      .dmap_eq_ready    (dmap_room),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .dmap_frame_done  (dmap_frame_done),
      .dmap_frame_page  (dmap_frame_page),
      .dmap_evt_erased  (dmap_evt_erased),
      .dmap_evt_frames  (dmap_evt_frames)
  );

  // Status words
  assign dmap_stat[PKD_DMAP_NVAR0_LSB+:PKD_DMAP_NVAR_W] = dmap_nvar0;
  assign dmap_stat[PKD_DMAP_NVAR1_LSB+:PKD_DMAP_NVAR_W] = dmap_nvar1;
  assign dmap_stat[PKD_DMAP_NVAR_VALID_LSB+:PKD_DMAP_NVAR_VALID_W] = dmap_nvar_valid;
  assign dmap_stat[PKD_DMAP_BUILD_BUSY_LSB] = dmap_build_busy;
  assign dmap_stat[32*PKD_DMAP_STAT_WORDS-1:PKD_DMAP_BUILD_BUSY_LSB+1] = {
    (32 * PKD_DMAP_STAT_WORDS - PKD_DMAP_BUILD_BUSY_LSB - 1) {1'b0}
  };

endmodule
