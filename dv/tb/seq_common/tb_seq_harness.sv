// Sequencer harness with the engine, post-processing and a bank model

// With FSC set, the frame sync unit sits in front of the sequencer, the stimulus holds its T/2
// input items, and the harness stands in for the demapper's frame ends.
module tb_seq_harness #(
    parameter integer LANES = 4,
    parameter integer IDX_W = 16,
    parameter integer REC_DEPTH = (LANES > 1) ? 1024 : 256,
    parameter integer FSC = 0
);

  localparam integer ROWS = 32;
  localparam integer COLS = 4 * LANES;
  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer MAX_CLK = 400000;

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_seq_regs.vh"
  `include "pkd_fsc_regs.vh"
  `include "pkd_dmap_regs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   scen_start = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // Stimulus stream
  logic [CNT_W-1:0] fsc_t2_cnt;
  logic [PKD_SMP_W*LANES-1:0] fsc_t2_i;
  logic [PKD_SMP_W*LANES-1:0] fsc_t2_q;
  logic [LANES-1:0] fsc_t2_tag;
  logic [LANES-1:0] fsc_t2_mid;
  logic [PKD_SLIP_W*LANES-1:0] fsc_t2_slip;
  logic [PKD_TYPE_W*LANES-1:0] fsc_t2_type;
  logic [PKD_POS_W*LANES-1:0] fsc_t2_pos;
  logic [PKD_DESC_IDX_W*LANES-1:0] fsc_t2_desc;
  logic fsc_lock;
  logic fsc_tentative;

  // Stream into the sequencer, from the stimulus or from the frame unit
  logic [CNT_W-1:0] in_t2_cnt;
  logic [PKD_SMP_W*LANES-1:0] in_t2_i;
  logic [PKD_SMP_W*LANES-1:0] in_t2_q;
  logic [LANES-1:0] in_t2_tag;
  logic [LANES-1:0] in_t2_mid;
  logic [PKD_SLIP_W*LANES-1:0] in_t2_slip;
  logic [PKD_TYPE_W*LANES-1:0] in_t2_type;
  logic [PKD_POS_W*LANES-1:0] in_t2_pos;
  logic [PKD_DESC_IDX_W*LANES-1:0] in_t2_desc;
  logic in_lock;
  logic in_tentative;
  logic [PKD_DESC_N*PKD_DESC_W-1:0] in_desc_tab;

  // Registers
  logic [32*PKD_FSC_CFG_WORDS-1:0] reg_fsc_cfg;
  logic [32*PKD_SEQ_CFG_WORDS-1:0] reg_seq_cfg;
  logic [32*PKD_SEQ_CTL_WORDS-1:0] reg_seq_ctl;
  logic [32*PKD_SEQ_STAT_WORDS-1:0] seq_stat;
  logic seq_idle;
  logic seq_frame_untaken;
  logic [3:0] seq_untaken_desc;
  logic seq_evt_frame_drop;

  // SEQ commit strobe, which the register block raises the clock after it finds the sequencer idle
  logic reg_cmt_seq = 1'b0;
  logic cmt_wait = 1'b0;

  // Engine and post-processing
  logic seq_job_valid;
  logic [PKD_JOB_W-1:0] seq_job;
  logic mxe_job_ready;
  logic mxe_wt_rd_en;
  logic mxe_wt_rd_bank;
  logic [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  logic [16*ROWS-1:0] spad_wt_rd_data;
  logic mxe_act_rd_en;
  logic mxe_act_rd_hid;
  logic mxe_act_rd_slot;
  logic mxe_act_rd_buf;
  logic [PKD_MXE_STEP_W-1:0] mxe_act_rd_row;
  logic [16*COLS-1:0] seq_act_rd_data;
  logic [16*COLS-1:0] pp_act_rd_data;
  logic mxe_drn_valid;
  logic [PKD_MXE_ROW_W-1:0] mxe_drn_row;
  logic [PKD_JOB_W-1:0] mxe_drn_job;
  logic [32*COLS-1:0] mxe_drn_acc_i;
  logic [32*COLS-1:0] mxe_drn_acc_q;
  logic mxe_idle;
  logic pp_par_rd_en;
  logic pp_par_rd_bank;
  logic [PKD_MXE_LAYER_W-1:0] pp_par_rd_layer;
  logic [PKD_MXE_ROW_W-1:0] pp_par_rd_row;
  logic [31:0] spad_par_bias_i;
  logic [31:0] spad_par_bias_q;
  logic [15:0] spad_par_scale;
  logic [4:0] spad_par_shift;
  logic [1:0] spad_par_act;
  logic pp_tab_rd_en;
  logic pp_tab_rd_bank;
  logic [PKD_PP_TAB_W-1:0] spad_tab_rd_data;
  logic pp_done_valid;
  logic [PKD_JOB_W-1:0] pp_done_job;
  logic [1:0] pp_obuf_busy;
  logic pp_idle;
  logic [CNT_W-1:0] seq_tag_cnt;
  logic [LANES-1:0] seq_tag_erase;
  logic [PKD_TYPE_W*LANES-1:0] seq_tag_type;
  logic [PKD_DESC_IDX_W*LANES-1:0] seq_tag_desc;
  logic [LANES-1:0] seq_tag_bank;
  logic [LANES-1:0] seq_tag_fstart;
  logic [LANES-1:0] seq_tag_flast;
  logic [CNT_W-1:0] pp_tag_pop;
  logic pp_eq_valid;
  logic dmap_eq_ready;
  logic [CNT_W-1:0] pp_eq_cnt;
  logic [PKD_EQ_W*LANES-1:0] pp_eq_i;
  logic [PKD_EQ_W*LANES-1:0] pp_eq_q;
  logic [LANES-1:0] pp_eq_erase;
  logic [PKD_TYPE_W*LANES-1:0] pp_eq_type;
  logic [PKD_DESC_IDX_W*LANES-1:0] pp_eq_desc;
  logic [LANES-1:0] pp_eq_bank;
  logic [LANES-1:0] pp_eq_fstart;
  logic [LANES-1:0] pp_eq_flast;
  logic [LANES-1:0] pp_eq_wlast;
  logic [1:0] seq_bank_free;
  logic [PKD_EVT_W-1:0] seq_evt_overflow;
  logic [PKD_EVT_W-1:0] seq_evt_erased;
  logic [5:0] spad_net_layers;
  logic [2*4*40-1:0] spad_net_desc;

  // Report every finished window to the sequencer, with no distance or with one symbol at 1000 on
  // bank 0 and 0 on bank 1
  logic seq_byp_valid;
  logic [PKD_JOB_W-1:0] seq_byp_job;
  logic pp_byp_ready;
  logic dist_valid;
  logic dist_bank;
  logic [23:0] dist_sum;
  logic [5:0] dist_cnt;
  logic [PKD_SEQ_CTL_WORDS-1:0] reg_seq_ctl_wr;
  logic [PKD_EVT_W-1:0] evt_fb_window;
  logic evt_fb_entry;
  logic evt_mixed_fb;
  logic evt_fb_redirect;
  logic evt_no_bank;
  logic evt_swap_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_valid <= 1'b0;
      dist_bank  <= 1'b0;
    end else begin
      dist_valid <= pp_eq_valid && dmap_eq_ready && (pp_eq_wlast != '0);
      dist_bank  <= pp_eq_bank[0];
      dist_sum   <= (p_dist_mode != 0 && !pp_eq_bank[0]) ? 24'd1000 : 24'd0;
      dist_cnt   <= (p_dist_mode != 0) ? 6'd1 : 6'd0;
    end
  end

  pkd_seq #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS),
      .IDX_W(IDX_W),
      .REC_DEPTH(REC_DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsc_t2_cnt        (in_t2_cnt),
      .fsc_t2_i          (in_t2_i),
      .fsc_t2_q          (in_t2_q),
      .fsc_t2_tag        (in_t2_tag),
      .fsc_t2_mid        (in_t2_mid),
      .fsc_t2_slip       (in_t2_slip),
      .fsc_t2_type       (in_t2_type),
      .fsc_t2_pos        (in_t2_pos),
      .fsc_t2_desc       (in_t2_desc),
      .fsc_lock          (in_lock),
      .fsc_tentative     (in_tentative),
      .fsc_desc_tab      (in_desc_tab),
      .reg_fsc_cfg       (reg_fsc_cfg),
      .reg_seq_cfg       (reg_seq_cfg),
      .reg_seq_ctl       (reg_seq_ctl),
      .reg_seq_ctl_wr    (reg_seq_ctl_wr),
      .reg_cmt_seq       (reg_cmt_seq),
      .seq_stat          (seq_stat),
      .seq_idle          (seq_idle),
      .seq_job_valid     (seq_job_valid),
      .seq_job           (seq_job),
      .mxe_job_ready     (mxe_job_ready),
      .mxe_act_rd_en     (mxe_act_rd_en),
      .mxe_act_rd_hid    (mxe_act_rd_hid),
      .mxe_act_rd_slot   (mxe_act_rd_slot),
      .mxe_act_rd_buf    (mxe_act_rd_buf),
      .mxe_act_rd_row    (mxe_act_rd_row),
      .seq_act_rd_data   (seq_act_rd_data),
      .pp_done_valid     (pp_done_valid),
      .pp_done_job       (pp_done_job),
      .pp_obuf_busy      (pp_obuf_busy),
      .seq_tag_cnt       (seq_tag_cnt),
      .seq_tag_erase     (seq_tag_erase),
      .seq_tag_type      (seq_tag_type),
      .seq_tag_desc      (seq_tag_desc),
      .seq_tag_bank      (seq_tag_bank),
      .seq_tag_fstart    (seq_tag_fstart),
      .seq_tag_flast     (seq_tag_flast),
      .pp_tag_pop        (pp_tag_pop),
      .seq_byp_valid     (seq_byp_valid),
      .seq_byp_job       (seq_byp_job),
      .pp_byp_ready      (pp_byp_ready),
      .pp_eq_valid       (pp_eq_valid),
      .spad_eq_valid     (1'b0),
      .dmap_dist_valid   (dist_valid),
      .dmap_dist_bank    (dist_bank),
      .dmap_dist_sum     (dist_sum),
      .dmap_dist_cnt     (dist_cnt),
      .spad_bank_valid   (p_bank_valid[1:0]),
      .spad_load_req_bank(load_req_bank),
      .spad_net_layers   (spad_net_layers),
      .spad_net_desc     (spad_net_desc),
      .seq_bank_free     (seq_bank_free),
      .seq_primary_now   (),
      .seq_evt_overflow  (seq_evt_overflow),
      .seq_evt_erased    (seq_evt_erased),
      .seq_evt_fb_window (evt_fb_window),
      .seq_evt_fb_entry  (evt_fb_entry),
      .seq_evt_mixed_fb  (evt_mixed_fb),
      .seq_evt_fb_redirect(evt_fb_redirect),
      .seq_evt_no_bank   (evt_no_bank),
      .seq_evt_swap_refused(evt_swap_refused),
      .spad_cap_in_on    (1'b0),
      .seq_cap_valid     (),
      .seq_cap_data      (),
      .seq_cap_last      (),
      .seq_cap_void      (),
      .seq_cap_zero      (),
      .seq_cap_erased    (),
      .seq_cap_bank      (),
      .seq_cap_desc      (),
      .seq_cap_fstart    (),
      .spad_src_hold     (1'b0),
      .spad_src_run      (1'b0),
      .spad_src_valid    (1'b0),
      .spad_src_data     (64'd0),
      .spad_src_tag      (1'b0),
      .spad_src_tail     (1'b0),
      .spad_src_last     (1'b0),
      .seq_src_ready     (),
      .seq_src_free      (),
      .seq_evt_src_err   (),
      .seq_frame_untaken (seq_frame_untaken),
      .seq_untaken_desc  (seq_untaken_desc),
      .seq_evt_frame_drop(seq_evt_frame_drop)
  );

  pkd_mxe #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_mxe (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_job_valid  (seq_job_valid),
      .seq_job        (seq_job),
      .mxe_job_ready  (mxe_job_ready),
      .mxe_wt_rd_en   (mxe_wt_rd_en),
      .mxe_wt_rd_bank (mxe_wt_rd_bank),
      .mxe_wt_rd_addr (mxe_wt_rd_addr),
      .spad_wt_rd_data(spad_wt_rd_data),
      .mxe_act_rd_en  (mxe_act_rd_en),
      .mxe_act_rd_hid (mxe_act_rd_hid),
      .mxe_act_rd_slot(mxe_act_rd_slot),
      .mxe_act_rd_buf (mxe_act_rd_buf),
      .mxe_act_rd_row (mxe_act_rd_row),
      .seq_act_rd_data(seq_act_rd_data),
      .pp_act_rd_data (pp_act_rd_data),
      .mxe_drn_valid  (mxe_drn_valid),
      .mxe_drn_row    (mxe_drn_row),
      .mxe_drn_job    (mxe_drn_job),
      .mxe_drn_acc_i  (mxe_drn_acc_i),
      .mxe_drn_acc_q  (mxe_drn_acc_q),
      .mxe_idle       (mxe_idle)
  );

  pkd_pp #(
      .LANES(LANES),
      .ROWS (ROWS),
      .COLS (COLS)
  ) u_pp (
      .clk             (clk),
      .rst_n           (rst_n),
      .mxe_drn_valid   (mxe_drn_valid),
      .mxe_drn_row     (mxe_drn_row),
      .mxe_drn_job     (mxe_drn_job),
      .mxe_drn_acc_i   (mxe_drn_acc_i),
      .mxe_drn_acc_q   (mxe_drn_acc_q),
      .pp_par_rd_en    (pp_par_rd_en),
      .pp_par_rd_bank  (pp_par_rd_bank),
      .pp_par_rd_layer (pp_par_rd_layer),
      .pp_par_rd_row   (pp_par_rd_row),
      .spad_par_bias_i (spad_par_bias_i),
      .spad_par_bias_q (spad_par_bias_q),
      .spad_par_scale  (spad_par_scale),
      .spad_par_shift  (spad_par_shift),
      .spad_par_act    (spad_par_act),
      .pp_tab_rd_en    (pp_tab_rd_en),
      .pp_tab_rd_bank  (pp_tab_rd_bank),
      .spad_tab_rd_data(spad_tab_rd_data),
      .mxe_act_rd_en   (mxe_act_rd_en),
      .mxe_act_rd_hid  (mxe_act_rd_hid),
      .mxe_act_rd_slot (mxe_act_rd_slot),
      .mxe_act_rd_buf  (mxe_act_rd_buf),
      .mxe_act_rd_row  (mxe_act_rd_row),
      .pp_act_rd_data  (pp_act_rd_data),
      .pp_done_valid   (pp_done_valid),
      .pp_done_job     (pp_done_job),
      .pp_obuf_busy    (pp_obuf_busy),
      .pp_idle         (pp_idle),
      .seq_byp_valid   (seq_byp_valid),
      .seq_byp_job     (seq_byp_job),
      .pp_byp_ready    (pp_byp_ready),
      .seq_tag_cnt     (seq_tag_cnt),
      .seq_tag_erase   (seq_tag_erase),
      .seq_tag_type    (seq_tag_type),
      .seq_tag_desc    (seq_tag_desc),
      .seq_tag_bank    (seq_tag_bank),
      .seq_tag_fstart  (seq_tag_fstart),
      .seq_tag_flast   (seq_tag_flast),
      .pp_tag_pop      (pp_tag_pop),
      .pp_eq_valid     (pp_eq_valid),
      .dmap_eq_ready   (dmap_eq_ready),
      .pp_eq_cnt       (pp_eq_cnt),
      .pp_eq_i         (pp_eq_i),
      .pp_eq_q         (pp_eq_q),
      .pp_eq_erase     (pp_eq_erase),
      .pp_eq_type      (pp_eq_type),
      .pp_eq_desc      (pp_eq_desc),
      .pp_eq_bank      (pp_eq_bank),
      .pp_eq_fstart    (pp_eq_fstart),
      .pp_eq_flast     (pp_eq_flast),
      .pp_eq_wlast     (pp_eq_wlast)
  );

  // Frame sync unit in front of the sequencer, driven with T/2 input items
  logic [CNT_W-1:0] str_t2_cnt;
  logic [16*LANES-1:0] str_t2_i;
  logic [16*LANES-1:0] str_t2_q;
  logic [LANES-1:0] str_t2_tag;
  logic [LANES-1:0] str_t2_mid;
  logic [2*LANES-1:0] str_t2_slip;
  logic str_input_idle;
  logic dmap_frame_done;
  logic [3:0] dmap_frame_desc;
  // The test top logs the frame unit's own state into fsc_fd while busy_req is set
  int fsc_fd;
  bit busy_req;

  generate
    if (FSC != 0) begin : g_fsc
      wire [32*PKD_FSC_STAT_WORDS-1:0] unit_stat;
      wire [PKD_DESC_N*PKD_SEG_W-1:0] unit_seg_tab;
      wire unit_frame_start;
      wire unit_frame_page;
      wire unit_frame_untaken;
      wire unit_untaken_page;
      wire [2:0] unit_evt_lock;
      wire [2:0] unit_evt_unlock;
      wire [2:0] unit_evt_unconfirmed;
      wire [2:0] unit_evt_frame_drop;
      logic unit_tent_q;

      pkd_fsc #(
          .LANES(LANES)
      ) u_fsc (
          .clk                (clk),
          .rst_n              (rst_n),
          .str_t2_cnt         (str_t2_cnt),
          .str_t2_i           (str_t2_i),
          .str_t2_q           (str_t2_q),
          .str_t2_tag         (str_t2_tag),
          .str_t2_mid         (str_t2_mid),
          .str_t2_slip        (str_t2_slip),
          .str_lock           (1'b1),
          .str_t2_at          (24'd0),
          .dec_map_from       (16'd0),
          .dec_map_base       (16'd0),
          .dec_map_stages     (3'd0),
          .fe_ref_grp         (16'd0),
          .str_input_idle     (str_input_idle),
          .fsc_t2_cnt         (in_t2_cnt),
          .fsc_t2_i           (in_t2_i),
          .fsc_t2_q           (in_t2_q),
          .fsc_t2_tag         (in_t2_tag),
          .fsc_t2_mid         (in_t2_mid),
          .fsc_t2_slip        (in_t2_slip),
          .fsc_t2_type        (in_t2_type),
          .fsc_t2_pos         (in_t2_pos),
          .fsc_t2_desc        (in_t2_desc),
          .fsc_lock           (in_lock),
          .fsc_tentative      (in_tentative),
          .fsc_desc_tab       (in_desc_tab),
          .fsc_seg_tab        (unit_seg_tab),
          .reg_fsc_cfg        (reg_fsc_cfg),
          .reg_fsc_ctl        (32'd0),
          .reg_fsc_ctl_wr     (1'b0),
          .fsc_stat           (unit_stat),
          .reg_dmap_cfg_p0    (PKD_DMAP_CFG_RESET),
          .reg_dmap_cfg_p1    (PKD_DMAP_CFG_RESET),
          .reg_frame_page     (1'b0),
          .reg_cmt_frame      (1'b0),
          .fsc_frame_safe     (),
          .fsc_ref_hold       (),
          .fsc_ref_grp        (),
          .fsc_frame_start    (unit_frame_start),
          .fsc_frame_page     (unit_frame_page),
          .dmap_frame_done    (dmap_frame_done),
          .dmap_frame_desc    (dmap_frame_desc),
          .seq_frame_untaken  (seq_frame_untaken),
          .seq_untaken_desc   (seq_untaken_desc),
          .fsc_frame_untaken  (unit_frame_untaken),
          .fsc_untaken_page   (unit_untaken_page),
          .fsc_nvar           (),
          .fsc_nvar_valid     (),
          .fsc_evt_lock       (unit_evt_lock),
          .fsc_evt_unlock     (unit_evt_unlock),
          .fsc_evt_cycle_slip (),
          .fsc_evt_unconfirmed(unit_evt_unconfirmed),
          .fsc_evt_frame_drop (unit_evt_frame_drop),
          .fsc_evt_seg_erase  ()
      );

      // Stand in for the demapper, which ends a frame with its last beat
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dmap_frame_done <= 1'b0;
          dmap_frame_desc <= 4'd0;
        end else begin
          dmap_frame_done <= 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (pp_eq_valid && dmap_eq_ready && (lane < pp_eq_cnt) && pp_eq_flast[lane]) begin
              dmap_frame_done <= 1'b1;
              dmap_frame_desc <= pp_eq_desc[4*lane+:4];
            end
          end
        end
      end

      // Log the lock events, the descriptors and the frames each output frame ends with
      always @(posedge clk) begin
        if (rst_n && (fsc_fd != 0)) begin
          if (unit_evt_lock != 0) begin
            $fdisplay(fsc_fd, "lock %0d %0d", cyc - scen_start,
                      unit_stat[PKD_FSC_FRAME_NUM_LSB+:16]);
          end
          if (unit_evt_unlock != 0) $fdisplay(fsc_fd, "unlock %0d 0", cyc - scen_start);
          if (unit_evt_unconfirmed != 0) $fdisplay(fsc_fd, "unconfirmed %0d 0", cyc - scen_start);
          if (unit_evt_frame_drop != 0) $fdisplay(fsc_fd, "drop %0d 0", cyc - scen_start);
          if (unit_frame_start) $fdisplay(fsc_fd, "start %0d %0d", cyc - scen_start,
                                          unit_frame_page);
          if (unit_frame_untaken) $fdisplay(fsc_fd, "untaken %0d %0d", cyc - scen_start,
                                            unit_untaken_page);
          if (in_tentative != unit_tent_q) begin
            $fdisplay(fsc_fd, "tentative %0d %0d", cyc - scen_start, in_tentative);
          end
          if (seq_frame_untaken) begin
            $fdisplay(fsc_fd, "report %0d %0d", cyc - scen_start, seq_untaken_desc);
          end
          for (int lane = 0; lane < LANES; lane++) begin
            if (pp_eq_valid && dmap_eq_ready && (lane < pp_eq_cnt) && pp_eq_flast[lane]) begin
              $fdisplay(fsc_fd, "flast %0d %0d %0d", cyc - scen_start, pp_eq_desc[4*lane+:4],
                        in_desc_tab[PKD_DESC_W*pp_eq_desc[4*lane+:4]+:PKD_DESC_W]);
            end
          end
        end
        unit_tent_q <= rst_n && in_tentative;
      end

    end else begin : g_stim
      assign in_t2_cnt = fsc_t2_cnt;
      assign in_t2_i = fsc_t2_i;
      assign in_t2_q = fsc_t2_q;
      assign in_t2_tag = fsc_t2_tag;
      assign in_t2_mid = fsc_t2_mid;
      assign in_t2_slip = fsc_t2_slip;
      assign in_t2_type = fsc_t2_type;
      assign in_t2_pos = fsc_t2_pos;
      assign in_t2_desc = fsc_t2_desc;
      assign in_lock = fsc_lock;
      assign in_tentative = fsc_tentative;
      assign in_desc_tab = '0;
      assign dmap_frame_done = 1'b0;
      assign dmap_frame_desc = 4'd0;
    end
  endgenerate

  // Test parameters
  int p_qshift = 8;
  int p_slip_erase = 2;
  int p_batch = 0;
  int p_reach = 255;
  int p_k1 = 48;
  int p_lead = 8;
  int p_step = 16;
  int p_frame_len = 512;
  int p_uw_len = 32;
  int p_hdr_rep = 3;
  int p_pilot_len = 8;
  int p_pilot_spacing = 64;
  int p_uw_pat[4] = '{32'hF3C2A64B, 32'h1EE69D58, 0, 0};
  int p_layers = 1;
  int p_layer_k[4];
  int p_layer_n[4];
  int p_layer_act[4];
  int p_layer_shift[4];
  int p_layer_first[4];
  int p_fb_layers = 0;
  int p_fb_k = 48;
  int p_fb_n = 16;
  int p_fb_act = 0;
  int p_fb_shift = 0;
  int p_fb_first = 0;
  int p_pwr_lo = 256;
  int p_pwr_hi = 16384;
  int p_hyst_enter = 4;
  int p_hyst_exit = 4;
  int p_fill_mark = 768;
  int p_dist_mode = 0;
  int p_dist_lag = 48;
  int p_dist_hi0 = 65535;
  int p_bank_valid = 3;
  int p_load_req = 0;
  int p_load_at = -1;
  int p_load_bank = 0;
  int p_swap_at = -1;
  int p_ready_pct = 100;
  int p_stall_at = -1;
  int p_stall_len = 0;
  int p_expect = 0;
  int p_drop_ok = 0;
  int p_commit_line = -1;
  int idle_clocks;
  int p_clocks = 0;

  task automatic read_params(string dir);
    int fd;
    int code;
    string key;
    int value;
    fd = $fopen({dir, "/params.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: %s/params.txt missing", dir);
      $fatal(1);
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s %d\n", key, value);
      if (code != 2) begin
        break;
      end
      case (key)
        "qshift": p_qshift = value;
        "slip_erase": p_slip_erase = value;
        "batch": p_batch = value;
        "reach": p_reach = value;
        "k1": p_k1 = value;
        "lead": p_lead = value;
        "step": p_step = value;
        "frame_len": p_frame_len = value;
        "uw_len": p_uw_len = value;
        "hdr_rep": p_hdr_rep = value;
        "pilot_len": p_pilot_len = value;
        "pilot_spacing": p_pilot_spacing = value;
        "uw_pat0": p_uw_pat[0] = value;
        "uw_pat1": p_uw_pat[1] = value;
        "uw_pat2": p_uw_pat[2] = value;
        "uw_pat3": p_uw_pat[3] = value;
        "layers": p_layers = value;
        "k0": p_layer_k[0] = value;
        "k1l": p_layer_k[1] = value;
        "k2": p_layer_k[2] = value;
        "k3": p_layer_k[3] = value;
        "n0": p_layer_n[0] = value;
        "n1": p_layer_n[1] = value;
        "n2": p_layer_n[2] = value;
        "n3": p_layer_n[3] = value;
        "act0": p_layer_act[0] = value;
        "act1": p_layer_act[1] = value;
        "act2": p_layer_act[2] = value;
        "act3": p_layer_act[3] = value;
        "sh0": p_layer_shift[0] = value;
        "sh1": p_layer_shift[1] = value;
        "sh2": p_layer_shift[2] = value;
        "sh3": p_layer_shift[3] = value;
        "first0": p_layer_first[0] = value;
        "first1": p_layer_first[1] = value;
        "first2": p_layer_first[2] = value;
        "first3": p_layer_first[3] = value;
        "fb_layers": p_fb_layers = value;
        "fb_k": p_fb_k = value;
        "fb_n": p_fb_n = value;
        "fb_act": p_fb_act = value;
        "fb_shift": p_fb_shift = value;
        "fb_first": p_fb_first = value;
        "pwr_lo": p_pwr_lo = value;
        "pwr_hi": p_pwr_hi = value;
        "hyst_enter": p_hyst_enter = value;
        "hyst_exit": p_hyst_exit = value;
        "fill_mark": p_fill_mark = value;
        "dist_mode": p_dist_mode = value;
        "dist_lag": p_dist_lag = value;
        "dist_hi0": p_dist_hi0 = value;
        "bank_valid": p_bank_valid = value;
        "load_req": p_load_req = value;
        "load_at": p_load_at = value;
        "load_bank": p_load_bank = value;
        "swap_at": p_swap_at = value;
        "ready_pct": p_ready_pct = value;
        "stall_at": p_stall_at = value;
        "stall_len": p_stall_len = value;
        "expect": p_expect = value;
        "drop_ok": p_drop_ok = value;
        "commit_line": p_commit_line = value;
        "clocks": p_clocks = value;
        default: begin
          $display("TEST FAILED: unknown parameter %s", key);
          $fatal(1);
        end
      endcase
    end
    $fclose(fd);
  endtask

  // Register vectors from the parameters
  task automatic build_regs();
    reg_seq_cfg = PKD_SEQ_CFG_RESET;
    reg_seq_cfg[PKD_SEQ_QSHIFT_LSB+:PKD_SEQ_QSHIFT_W] = p_qshift[PKD_SEQ_QSHIFT_W-1:0];
    reg_seq_cfg[PKD_SEQ_SLIP_ERASE_LSB+:PKD_SEQ_SLIP_ERASE_W] = p_slip_erase[PKD_SEQ_SLIP_ERASE_W-1:0];
    reg_seq_cfg[PKD_SEQ_BATCH_LSB+:PKD_SEQ_BATCH_W] = p_batch[PKD_SEQ_BATCH_W-1:0];
    reg_seq_cfg[PKD_SEQ_ERASE_REACH_LSB+:PKD_SEQ_ERASE_REACH_W] = p_reach[PKD_SEQ_ERASE_REACH_W-1:0];
    reg_seq_cfg[PKD_SEQ_K1_LSB+:PKD_SEQ_K1_W] = p_k1[PKD_SEQ_K1_W-1:0];
    reg_seq_cfg[PKD_SEQ_LEAD_LSB+:PKD_SEQ_LEAD_W] = p_lead[PKD_SEQ_LEAD_W-1:0];
    reg_seq_cfg[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W] = p_step[PKD_SEQ_STEP_W-1:0];
    reg_seq_cfg[PKD_SEQ_PWR_LO_LSB+:PKD_SEQ_PWR_LO_W] = p_pwr_lo[PKD_SEQ_PWR_LO_W-1:0];
    reg_seq_cfg[PKD_SEQ_PWR_HI_LSB+:PKD_SEQ_PWR_HI_W] = p_pwr_hi[PKD_SEQ_PWR_HI_W-1:0];
    reg_seq_cfg[PKD_SEQ_HYST_ENTER_LSB+:PKD_SEQ_HYST_ENTER_W] = p_hyst_enter[7:0];
    reg_seq_cfg[PKD_SEQ_HYST_EXIT_LSB+:PKD_SEQ_HYST_EXIT_W] = p_hyst_exit[7:0];
    reg_seq_cfg[PKD_SEQ_FILL_MARK_LSB+:PKD_SEQ_FILL_MARK_W] = p_fill_mark[15:0];
    reg_seq_cfg[PKD_SEQ_DIST_LAG_LSB+:PKD_SEQ_DIST_LAG_W] = p_dist_lag[7:0];
    reg_seq_cfg[PKD_SEQ_DIST_HI0_LSB+:PKD_SEQ_DIST_HI0_W] = p_dist_hi0[15:0];
    reg_seq_ctl = PKD_SEQ_CTL_RESET;
    // The frame unit takes the reset settings beside the layout
    reg_fsc_cfg = (FSC != 0) ? PKD_FSC_CFG_RESET : '0;
    if (FSC != 0) begin
      for (int word = 0; word < 4; word++) begin
        reg_fsc_cfg[PKD_FSC_UW_PAT0_LSB+32*word+:32] = p_uw_pat[word];
      end
    end
    reg_fsc_cfg[PKD_FSC_FRAME_LEN_LSB+:PKD_FSC_FRAME_LEN_W] = p_frame_len[PKD_FSC_FRAME_LEN_W-1:0];
    reg_fsc_cfg[PKD_FSC_UW_LEN_LSB+:PKD_FSC_UW_LEN_W] = p_uw_len[PKD_FSC_UW_LEN_W-1:0];
    reg_fsc_cfg[PKD_FSC_HDR_REP_LSB+:PKD_FSC_HDR_REP_W] = p_hdr_rep[PKD_FSC_HDR_REP_W-1:0];
    reg_fsc_cfg[PKD_FSC_PILOT_LEN_LSB+:PKD_FSC_PILOT_LEN_W] = p_pilot_len[PKD_FSC_PILOT_LEN_W-1:0];
    reg_fsc_cfg[PKD_FSC_PILOT_SPACING_LSB+:PKD_FSC_PILOT_SPACING_W] =
        p_pilot_spacing[PKD_FSC_PILOT_SPACING_W-1:0];
    spad_net_layers = {(p_fb_layers != 0) ? p_fb_layers[2:0] : p_layers[2:0], p_layers[2:0]};
    spad_net_desc = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int layer = 0; layer < 4; layer++) begin
        spad_net_desc[160*bank+40*layer+:7] = p_layer_k[layer][6:0];
        spad_net_desc[160*bank+40*layer+8+:6] = p_layer_n[layer][5:0];
        spad_net_desc[160*bank+40*layer+16+:2] = p_layer_act[layer][1:0];
        spad_net_desc[160*bank+40*layer+24+:5] = p_layer_shift[layer][4:0];
        spad_net_desc[160*bank+40*layer+32+:8] = p_layer_first[layer][7:0];
      end
    end
    if (p_fb_layers != 0) begin
      spad_net_desc[160+:160] = '0;
      spad_net_desc[160+:7] = p_fb_k[6:0];
      spad_net_desc[160+8+:6] = p_fb_n[5:0];
      spad_net_desc[160+16+:2] = p_fb_act[1:0];
      spad_net_desc[160+24+:5] = p_fb_shift[4:0];
      spad_net_desc[160+32+:8] = p_fb_first[7:0];
    end
  endtask

  // Bank model, two clocks of read latency, bank 1 in the upper half
  logic [16*ROWS-1:0] wt_mem[512];
  logic [79:0] par_mem[256];
  logic [16*ROWS-1:0] wt_d1;
  logic [79:0] par_d1;
  logic [79:0] par_d2;
  logic [1:0] par_layer_d1;
  logic [1:0] par_layer_d2;
  logic par_bank_d1;
  logic par_bank_d2;

  always @(posedge clk) begin
    wt_d1 <= mxe_wt_rd_en ? wt_mem[{mxe_wt_rd_bank, mxe_wt_rd_addr}] : {ROWS{16'hDEAD}};
    spad_wt_rd_data <= wt_d1;
    par_d1 <= par_mem[{pp_par_rd_bank, pp_par_rd_layer, pp_par_rd_row}];
    par_d2 <= par_d1;
    par_layer_d1 <= pp_par_rd_layer;
    par_layer_d2 <= par_layer_d1;
    par_bank_d1 <= pp_par_rd_bank;
    par_bank_d2 <= par_bank_d1;
  end

  assign spad_par_bias_i = par_d2[31:0];
  assign spad_par_bias_q = par_d2[63:32];
  assign spad_par_scale = par_d2[79:64];
  assign spad_par_shift = (par_bank_d2 && (p_fb_layers != 0)) ? p_fb_shift[4:0] :
      p_layer_shift[par_layer_d2][4:0];
  assign spad_par_act = (par_bank_d2 && (p_fb_layers != 0)) ? p_fb_act[1:0] :
      p_layer_act[par_layer_d2][1:0];
  assign spad_tab_rd_data = '0;

  // Output beats to a file
  int out_fd;
  int out_count = 0;
  int overflow_count = 0;
  int fold_count = 0;
  int l0_fd;
  logic signed [7:0] out_i;
  logic signed [7:0] out_q;

  always @(posedge clk) begin
    if (rst_n && pp_eq_valid && dmap_eq_ready) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < pp_eq_cnt) begin
          out_i = pp_eq_i[8*lane+:8];
          out_q = pp_eq_q[8*lane+:8];
          $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", out_i, out_q, pp_eq_erase[lane],
                    pp_eq_type[2*lane+:2], pp_eq_desc[4*lane+:4], pp_eq_bank[lane],
                    pp_eq_fstart[lane], pp_eq_flast[lane], pp_eq_wlast[lane]);
          out_count++;
        end
      end
    end
    if (rst_n) begin
      overflow_count += seq_evt_overflow;
      // Count the windows that the record queues fold into void runs
      fold_count += int'(dut.u_front.u_room.seq_rec_fold);
    end
  end

  // Longest run of windows assigned in consecutive clocks
  int assign_run = 0;
  int assign_run_max = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_sched.u_fb.seq_as_take) begin
      assign_run <= assign_run + 1;
      if (assign_run + 1 > assign_run_max) assign_run_max <= assign_run + 1;
    end else begin
      assign_run <= 0;
    end
  end

  // Fallback events, and a swap to bank 1 at a set clock
  int cnt_fb_window = 0;
  int cnt_fb_entry = 0;
  int cnt_mixed_fb = 0;
  int cnt_fb_redirect = 0;
  int cnt_no_bank = 0;
  int cnt_swap_refused = 0;
  int swap_win = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      cnt_fb_window += evt_fb_window;
      cnt_fb_entry += evt_fb_entry;
      cnt_mixed_fb += evt_mixed_fb;
      cnt_fb_redirect += evt_fb_redirect;
      cnt_no_bank += evt_no_bank;
      cnt_swap_refused += evt_swap_refused;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_seq_ctl_wr <= '0;
    end else begin
      reg_seq_ctl_wr <= '0;
      if ((p_swap_at >= 0) && (cyc - scen_start == p_swap_at)) begin
        reg_seq_ctl[PKD_SEQ_PRIMARY_LSB] <= 1'b1;
        reg_seq_ctl_wr <= '1;
        swap_win <= int'(dut.u_sched.u_batq.seq_next_win) + int'(dut.u_sched.u_fb.seq_as_valid);
      end
    end
  end

  // First steps of window-tile jobs, for the schedule
  always @(posedge clk) begin
    if (rst_n && mxe_act_rd_en && !mxe_act_rd_hid && (mxe_act_rd_row == 0)) begin
      $fdisplay(l0_fd, "%0d %0d", cyc - scen_start, mxe_act_rd_slot);
    end
  end

  // Output readiness with a stall window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_eq_ready <= 1'b0;
    end else if ((p_stall_at >= 0) && (cyc - scen_start >= p_stall_at) &&
                 (cyc - scen_start < p_stall_at + p_stall_len)) begin
      dmap_eq_ready <= 1'b0;
    end else begin
      dmap_eq_ready <= ($urandom_range(99) < p_ready_pct);
    end
  end

  // Drive the stimulus, one line per clock
  int stim_fd;
  int stim_done = 0;
  int stim_line = 0;

  // Drive the frame unit's input items, with bit 6 of the operation word for the input-idle flag
  task automatic drive_fsc_line();
    int code;
    logic [15:0] op;
    logic [15:0] cnt;
    logic [15:0] vi;
    logic [15:0] vq;
    logic [15:0] fl;
    code = $fscanf(stim_fd, "%h %h", op, cnt);
    if (code != 2) begin
      stim_done = 1;
      str_t2_cnt <= '0;
      return;
    end
    str_t2_cnt <= cnt[CNT_W-1:0];
    str_input_idle <= op[6];
    for (int lane = 0; lane < LANES; lane++) begin
      code = $fscanf(stim_fd, "%h %h %h", vi, vq, fl);
      if (code != 3) begin
        $display("TEST FAILED: unparsed stimulus line");
        $fatal(1);
      end
      str_t2_i[16*lane+:16] <= vi;
      str_t2_q[16*lane+:16] <= vq;
      str_t2_tag[lane] <= fl[0];
      str_t2_mid[lane] <= fl[1];
      str_t2_slip[2*lane+:2] <= fl[3:2];
    end
  endtask

  task automatic drive_line();
    int code;
    int cnt;
    int lock;
    int vi, vq, tag, mid, slip, typ, pos, desc;
    code = $fscanf(stim_fd, "%d %d", cnt, lock);
    if (code != 2) begin
      stim_done = 1;
      fsc_t2_cnt <= '0;
      reg_cmt_seq <= 1'b0;
      return;
    end

    // Request a commit at the set line and apply it once the sequencer is idle
    if (stim_line == p_commit_line) cmt_wait = 1'b1;
    reg_cmt_seq <= cmt_wait && seq_idle;
    if (cmt_wait && seq_idle) begin
      cmt_wait = 1'b0;
      $fdisplay(untaken_fd, "commit %0d 0", stim_line);
    end
    stim_line++;

    fsc_t2_cnt <= cnt[CNT_W-1:0];
    fsc_lock   <= lock[0];
    fsc_tentative <= lock[1];
    for (int lane = 0; lane < LANES; lane++) begin
      code = $fscanf(stim_fd, "%d %d %d %d %d %d %d %d", vi, vq, tag, mid, slip, typ, pos, desc);
      if (code != 8) begin
        $display("TEST FAILED: unparsed stimulus line");
        $fatal(1);
      end
      fsc_t2_i[16*lane+:16] <= vi[15:0];
      fsc_t2_q[16*lane+:16] <= vq[15:0];
      fsc_t2_tag[lane] <= tag[0];
      fsc_t2_mid[lane] <= mid[0];
      fsc_t2_slip[2*lane+:2] <= slip[1:0];
      fsc_t2_type[2*lane+:2] <= typ[1:0];
      fsc_t2_pos[16*lane+:16] <= pos[15:0];
      fsc_t2_desc[4*lane+:4] <= desc[3:0];
    end
  endtask

  // Loader model, a request at a set clock that waits for the free flag and then runs 64 clocks
  logic [1:0] loader_req;
  logic [1:0] load_req_bank;
  int load_run;
  int load_start_at;
  int load_free_at;
  assign load_req_bank = p_load_req[1:0] | loader_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loader_req <= 2'b00;
      load_run <= 0;
      load_start_at <= -1;
      load_free_at <= -1;
    end else if ((p_load_at >= 0) && (cyc - scen_start == p_load_at)) begin
      loader_req[p_load_bank] <= 1'b1;
      load_start_at <= cyc - scen_start;
    end else if (loader_req != 2'b00) begin
      if ((load_free_at < 0) && seq_bank_free[p_load_bank]) begin
        load_free_at <= cyc - scen_start;
      end
      if (load_free_at >= 0) begin
        load_run <= load_run + 1;
        if (load_run == 63) loader_req <= 2'b00;
      end
    end
  end

  // Falls of frame lock and frames reported as not taken, with their clocks
  int untaken_fd;
  logic lock_q;
  logic idle_q;

  always @(posedge clk) begin
    lock_q <= in_lock;
    idle_q <= seq_idle;
    if (rst_n && (untaken_fd != 0)) begin
      if (lock_q && !in_lock) $fdisplay(untaken_fd, "fall %0d 0", cyc - scen_start);
      if (seq_idle && !idle_q) $fdisplay(untaken_fd, "idle %0d 1", cyc - scen_start);
      if (seq_frame_untaken) $fdisplay(untaken_fd, "report %0d %0d", cyc - scen_start, seq_untaken_desc);
      if (seq_evt_frame_drop) $fdisplay(untaken_fd, "drop %0d %0d", cyc - scen_start, seq_untaken_desc);
    end
  end

  // Run every scenario listed in scenarios.txt, each from reset
  string scen_dir[$];

  task automatic run_scenario(string dir);
    int fd;
    read_params(dir);
    build_regs();
    $readmemh({dir, "/wt.hex"}, wt_mem);
    $readmemh({dir, "/par.hex"}, par_mem);
    stim_fd = $fopen({dir, "/stim.txt"}, "r");
    out_fd  = $fopen({dir, "/out.txt"}, "w");
    l0_fd   = $fopen({dir, "/l0.txt"}, "w");
    untaken_fd = $fopen({dir, "/untaken.txt"}, "w");
    fsc_fd = (FSC != 0) ? $fopen({dir, "/fsc.txt"}, "w") : 0;
    if (stim_fd == 0) begin
      $display("TEST FAILED: %s/stim.txt missing", dir);
      $fatal(1);
    end
    stim_done = 0;
    stim_line = 0;
    cmt_wait = 1'b0;
    reg_cmt_seq <= 1'b0;
    out_count = 0;
    overflow_count = 0;
    fold_count = 0;
    assign_run_max = 0;
    cnt_fb_window = 0;
    cnt_fb_entry = 0;
    cnt_mixed_fb = 0;
    cnt_fb_redirect = 0;
    cnt_no_bank = 0;
    cnt_swap_refused = 0;
    swap_win = -1;
    fsc_t2_cnt <= '0;
    fsc_lock <= 1'b0;
    fsc_tentative <= 1'b0;
    str_t2_cnt <= '0;
    str_input_idle <= 1'b0;
    rst_n <= 1'b0;
    $display("seq harness: scenario %s, LANES=%0d K1=%0d LEAD=%0d STEP=%0d layers=%0d expect=%0d",
             dir, LANES, p_k1, p_lead, p_step, p_layers, p_expect);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    scen_start = cyc;
    repeat (8) @(posedge clk);
    $display("seq harness: reset released, driving the stream");
    while (!stim_done) begin
      @(posedge clk);
      if (FSC != 0) drive_fsc_line();
      else drive_line();
    end
    $display("seq harness: stream done at clock %0d, %0d symbols out", cyc - scen_start, out_count);
    if (p_drop_ok != 0) begin
      // Frames dropped whole leave fewer symbols, so wait for the sequencer to empty instead
      idle_clocks = 0;
      while ((idle_clocks < 200) && (cyc - scen_start < MAX_CLK)) begin
        @(posedge clk);
        idle_clocks = seq_idle ? idle_clocks + 1 : 0;
      end
    end else begin
      while ((out_count < p_expect) && (cyc - scen_start < MAX_CLK)) begin
        @(posedge clk);
      end
    end
    repeat (200) @(posedge clk);
    $fclose(out_fd);
    $fclose(l0_fd);
    $fclose(untaken_fd);
    untaken_fd = 0;
    if (FSC != 0) begin
      busy_req = 1'b1;
      @(posedge clk);
      busy_req = 1'b0;
      @(posedge clk);
      $fclose(fsc_fd);
      fsc_fd = 0;
    end
    $fclose(stim_fd);
    fd = $fopen({dir, "/stats.txt"}, "w");
    $fdisplay(fd, "overflow %0d", overflow_count);
    $fdisplay(fd, "folds %0d", fold_count);
    $fdisplay(fd, "symbols %0d", out_count);
    $fdisplay(fd, "idle %0d", seq_idle);
    $fdisplay(fd, "fb_window %0d", cnt_fb_window);
    $fdisplay(fd, "fb_entry %0d", cnt_fb_entry);
    $fdisplay(fd, "mixed_fb %0d", cnt_mixed_fb);
    $fdisplay(fd, "fb_redirect %0d", cnt_fb_redirect);
    $fdisplay(fd, "no_bank %0d", cnt_no_bank);
    $fdisplay(fd, "swap_refused %0d", cnt_swap_refused);
    $fdisplay(fd, "swap_win %0d", swap_win);
    $fdisplay(fd, "assign_run %0d", assign_run_max);
    $fdisplay(fd, "load_start %0d", load_start_at);
    $fdisplay(fd, "load_free %0d", load_free_at);
    $fclose(fd);
    $display("seq harness: %0d symbols out, %0d segments dropped, idle %0d", out_count,
             overflow_count, seq_idle);
    if (cyc - scen_start >= MAX_CLK) begin
      $display("TEST FAILED: watchdog in %s, %0d of %0d symbols", dir, out_count, p_expect);
      $fatal(1);
    end
    if ((p_drop_ok == 0) ? (out_count != p_expect) : (out_count > p_expect)) begin
      $display("TEST FAILED: %s gave %0d symbols, %0d expected", dir, out_count, p_expect);
      $fatal(1);
    end
  endtask

  initial begin
    int fd;
    int code;
    string name;
    fsc_t2_cnt = '0;
    fsc_lock = 1'b0;
    fsc_tentative = 1'b0;
    str_t2_cnt = '0;
    str_t2_i = '0;
    str_t2_q = '0;
    str_t2_tag = '0;
    str_t2_mid = '0;
    str_t2_slip = '0;
    str_input_idle = 1'b0;
    fsc_fd = 0;
    busy_req = 1'b0;
    fsc_t2_i = '0;
    fsc_t2_q = '0;
    fsc_t2_tag = '0;
    fsc_t2_mid = '0;
    fsc_t2_slip = '0;
    fsc_t2_type = '0;
    fsc_t2_pos = '0;
    fsc_t2_desc = '0;
    fd = $fopen("scenarios.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: scenarios.txt missing");
      $fatal(1);
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s\n", name);
      if (code == 1) begin
        scen_dir.push_back(name);
      end
    end
    $fclose(fd);
    foreach (scen_dir[n]) begin
      run_scenario(scen_dir[n]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
