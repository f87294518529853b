// Matched filter checker

module pkd_mf_chk #(
    parameter integer LANES = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic [8:0] mf_words,
    input logic       mf_out_wr,
    input logic       mf_close,
    input logic       mf_pend,
    input logic       mf_start,
    input logic [7:0] mf_time_pos,
    input logic [7:0] mf_fft_pos,
    input logic [2:0] dec_smp_cnt,
    input logic       fe_input_idle,
    input logic       mf_done,
    input logic [2:0] mf_flight,
    input logic       mf_empty,
    input logic       mf_stop_enter
);

  `include "pkd_mf_regs.vh"

  localparam integer PATHS = 2 * LANES;
  localparam integer SLOT = 256 / PATHS;
  localparam integer WORDS = 128 / LANES;
  localparam integer LAT_OUT = 2 * SLOT + 56;

  // Port widths follow the register field table
  initial begin
    a_words :
    assert (PKD_MF_CFG_WORDS == 1 && PKD_MF_CTL_WORDS == 3 && PKD_MF_STAT_WORDS == 3)
    else $error("pkd_mf_chk: register word counts differ from the pkd_mf ports");
  end

  // Output buffer never holds more than its capacity
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) mf_words <= WORDS)
  else $error("pkd_mf_chk: output buffer holds %0d words, capacity %0d", mf_words, WORDS);

  // A burst is written only when two words are free
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) mf_out_wr |-> (mf_words + 2 <= WORDS))
  else $error("pkd_mf_chk: output burst written into a full buffer");

  // A closed block waits at most one slot, so two never queue
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) (mf_close && mf_pend) |-> mf_start)
  else $error("pkd_mf_chk: block closed while the previous one was still waiting");

  // Kept outputs leave the inverse transform at the stated latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_out_wr |-> (mf_time_pos == ((mf_fft_pos + 8'(SLOT) - 8'(LAT_OUT % SLOT)) % 8'(SLOT))))
  else
    $error(
        "pkd_mf_chk: output position %0d does not follow the input position %0d",
        mf_time_pos,
        mf_fft_pos
    );

  // No sample reaches the filter while the input is reported idle, so the blocks in flight at the
  // rise of the flag are those of the samples before the stop
  a_idle_no_sample :
  assert property (@(posedge clk) disable iff (!rst_n) fe_input_idle |-> (dec_smp_cnt == 3'd0))
  else $error("pkd_mf_chk: a sample reached the filter while the input was reported idle");

  // The count of blocks in flight neither wraps nor outlives its blocks
  a_flight_low :
  assert property (@(posedge clk) disable iff (!rst_n) mf_done |-> (mf_flight != 3'd0 || mf_close))
  else $error("pkd_mf_chk: a block was written out with none counted in flight");

  a_flight_high :
  assert property (@(posedge clk) disable iff (!rst_n) mf_flight != 3'd7)
  else $error("pkd_mf_chk: count of blocks in flight at its limit");

  a_flight_empty :
  assert property (@(posedge clk) disable iff (!rst_n) mf_empty |-> (mf_flight == 3'd0))
  else $error("pkd_mf_chk: empty filter with %0d blocks counted in flight", mf_flight);

  // The idle flag enters a buffer that is not full, so its read position is not ambiguous
  a_stop_room :
  assert property (@(posedge clk) disable iff (!rst_n) mf_stop_enter |-> (mf_words < WORDS))
  else $error("pkd_mf_chk: input-idle flag entered a full output buffer");

endmodule

bind pkd_mf pkd_mf_chk #(
    .LANES(LANES)
) u_pkd_mf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mf_words     (u_out.mf_words),
    .mf_out_wr    (mf_out_wr),
    .mf_close     (u_in.mf_close),
    .mf_pend      (u_in.mf_pend),
    .mf_start     (u_in.mf_start),
    .mf_time_pos  (8'(mf_time_pos)),
    .mf_fft_pos   (8'(mf_fft_pos)),
    .dec_smp_cnt  (3'(dec_smp_cnt)),
    .fe_input_idle(fe_input_idle),
    .mf_done      (mf_done),
    .mf_flight    (mf_flight),
    .mf_empty     (mf_idle && !u_in.mf_pend && !mf_read_busy),
    .mf_stop_enter(mf_stop_enter)
);
