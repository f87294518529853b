// Latency probe of the top-level latency test

module pkd_tb_latency_probe #(
    parameter integer LANES = 4,
    parameter integer CNT_W = 3,
    parameter integer USER_W = 13
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  adc_valid,
    input wire                  fe_input_idle,
    input wire [     CNT_W-1:0] str_t2_cnt,
    input wire [     LANES-1:0] str_t2_mid,
    input wire [   2*LANES-1:0] str_t2_slip,
    input wire [     CNT_W-1:0] fsc_t2_cnt,
    input wire [     LANES-1:0] fsc_t2_mid,
    input wire [   2*LANES-1:0] fsc_t2_slip,
    input wire [  16*LANES-1:0] fsc_t2_pos,
    input wire                  fsc_lock,
    input wire                  fsc_tentative,
    input wire                  fsc_frame_start,
    input wire                  fsc_flywheel_start,
    input wire                  str_ctl_wr,
    input wire [          31:0] str_ctl,
    input wire                  seq_ctl_wr,
    input wire                  seq_take,
    input wire [           2:0] seq_overflow,
    input wire                  seq_primary,
    input wire                  llr_valid,
    input wire                  llr_ready,
    input wire                  llr_last,
    input wire [    USER_W-1:0] llr_user
);

  integer file;
  longint clock = 0;
  longint adc_groups = 0;
  longint str_items = 0;
  longint fsc_items = 0;
  longint windows = 0;
  bit lock_d = 1'b0;
  bit idle_d = 1'b0;
  longint low_from = 0;

  initial file = $fopen("probe.txt", "w");

  // Log the events of every clock, each with its clock and ADC group count
  always @(posedge clk) begin
    if (rst_n) begin
      clock++;
      if (adc_valid) adc_groups++;
      if (idle_d != fe_input_idle) $fdisplay(file, "I %0d %0d %0d", clock, adc_groups, fe_input_idle);
      if (lock_d != fsc_lock) $fdisplay(file, "L %0d %0d %0d", clock, adc_groups, fsc_lock);
      idle_d = fe_input_idle;
      lock_d = fsc_lock;

      // Count items at the timing output and the frame unit output
      for (int l = 0; l < LANES; l++) begin
        if (l < int'(str_t2_cnt)) begin
          if (str_t2_slip[2*l+:2] != 2'd0)
            $fdisplay(file, "K %0d %0d %0d %0d", clock, str_items, str_t2_slip[2*l+:2], str_t2_mid[l]);
          str_items++;
        end
        if (l < int'(fsc_t2_cnt)) begin
          // A frame start carries 1 in lock and 2 in a tentative frame
          if (!fsc_t2_mid[l] && fsc_t2_pos[16*l+:16] == 16'd0)
            $fdisplay(file, "P %0d %0d %0d %0d", clock, fsc_items, {fsc_tentative, fsc_lock},
                      adc_groups);
          if (fsc_t2_slip[2*l+:2] != 2'd0)
            $fdisplay(file, "Q %0d %0d %0d %0d %0d", clock, fsc_items, fsc_t2_slip[2*l+:2],
                      fsc_t2_mid[l], fsc_t2_pos[16*l+:16]);
          fsc_items++;
        end
      end
      if (str_t2_cnt != 0) $fdisplay(file, "s %0d %0d", clock, str_items);
      if (fsc_t2_cnt != 0)
        $fdisplay(file, "f %0d %0d %0d %0d", clock, fsc_items, fsc_t2_pos[16*(int'(fsc_t2_cnt)-1)+:16],
                  fsc_t2_mid[int'(fsc_t2_cnt)-1]);
      if (fsc_frame_start) $fdisplay(file, "S %0d %0d", clock, adc_groups);
      if (fsc_flywheel_start) $fdisplay(file, "G %0d %0d", clock, adc_groups);
      if (str_ctl_wr) $fdisplay(file, "C %0d %0d %h", clock, adc_groups, str_ctl);
      if (seq_ctl_wr) $fdisplay(file, "D %0d %0d", clock, adc_groups);
      if (seq_take) begin
        $fdisplay(file, "W %0d %0d %0d %0d", clock, adc_groups, windows, seq_primary);
        windows++;
      end
      if (seq_overflow != 0) $fdisplay(file, "O %0d %0d %0d", clock, adc_groups, seq_overflow);

      // Log every tready-low run of more than 256 clocks
      if (!llr_ready && low_from == 0) low_from = clock;
      if (llr_ready && low_from != 0) begin
        if (clock - low_from > 256) $fdisplay(file, "H %0d %0d", low_from, clock);
        low_from = 0;
      end
      if (llr_valid && llr_ready)
        $fdisplay(file, "B %0d %0d %h %0d", clock, adc_groups, llr_user, llr_last);
      if (adc_valid && adc_groups == 1) $fdisplay(file, "A %0d", clock);
    end
  end

  final $fclose(file);

endmodule

bind pkd_top pkd_tb_latency_probe #(
    .LANES (LANES),
    .CNT_W (CNT_W),
    .USER_W(TUSER_W)
) u_pkd_tb_latency_probe (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .adc_valid      (adc_valid),
    .fe_input_idle  (fe_input_idle),
    .str_t2_cnt     (str_t2_cnt),
    .str_t2_mid     (str_t2_mid),
    .str_t2_slip    (str_t2_slip),
    .fsc_t2_cnt     (fsc_t2_cnt),
    .fsc_t2_mid     (fsc_t2_mid),
    .fsc_t2_slip    (fsc_t2_slip),
    .fsc_t2_pos     (fsc_t2_pos),
    .fsc_lock       (fsc_lock),
    .fsc_tentative  (fsc_tentative),
    .fsc_frame_start(fsc_frame_start),
    .fsc_flywheel_start(u_fsc.fsc_frame_start_s1),
    .str_ctl_wr     (reg_str_ctl_wr[0]),
    .str_ctl        (reg_str_ctl[31:0]),
    .seq_ctl_wr     (reg_seq_ctl_wr[0]),
    .seq_take       (u_seq.u_sched.u_fb.seq_take),
    .seq_overflow   (3'(seq_evt_overflow)),
    .seq_primary    (u_seq.u_sched.u_fb.seq_primary_now),
    .llr_valid      (m_axis_llr_tvalid),
    .llr_ready      (m_axis_llr_tready),
    .llr_last       (m_axis_llr_tlast),
    .llr_user       (m_axis_llr_tuser)
);
