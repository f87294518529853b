// Sequencer cover points

module pkd_seq_cov #(
    parameter int LANES = 4,
    parameter int CNT_W = 3,
    parameter int CFG_W = 192,
    parameter int JOB_W = 51
) (
    input logic clk,
    input logic rst_n,
    input logic [CNT_W-1:0] fsc_t2_cnt,
    input logic [LANES-1:0] fsc_t2_mid,
    input logic [2*LANES-1:0] fsc_t2_slip,
    input logic [16*LANES-1:0] fsc_t2_pos,
    input logic [CFG_W-1:0] reg_seq_cfg,
    input logic [31:0] reg_seq_ctl,
    input logic reg_seq_ctl_wr,
    input logic seq_job_valid,
    input logic [JOB_W-1:0] seq_job,
    input logic mxe_job_ready,
    input logic [1:0] pp_obuf_busy,
    input logic [1:0] spad_load_req_bank,
    input logic seq_evt_fb_entry,
    input logic seq_evt_swap_refused
);

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_seq_regs.vh"

  logic [PKD_SEQ_STEP_W-1:0] step;
  assign step = reg_seq_cfg[PKD_SEQ_STEP_LSB+:PKD_SEQ_STEP_W];

  // Slip codes on on-time items at a window boundary
  covergroup cg_seq_slip with function sample (logic [1:0] slip_code);
    code: coverpoint slip_code {
      bins skip = {PKD_SLIP_SKIP}; bins insert = {PKD_SLIP_INSERT}; bins drop = {PKD_SLIP_DROP};
    }
  endgroup
  cg_seq_slip slip_cg = new;

  always_ff @(posedge clk) begin
    if (rst_n && step != 0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < fsc_t2_cnt && !fsc_t2_mid[lane] && fsc_t2_slip[2*lane+:2] != PKD_SLIP_NONE &&
            fsc_t2_pos[16*lane+:16] % step == 0) begin
          slip_cg.sample(fsc_t2_slip[2*lane+:2]);
        end
      end
    end
  end

  // Bank-0 window count of every mixed batch, per build
  covergroup cg_seq_mixed with function sample (int bank0_windows);
    small_split: coverpoint bank0_windows iff (LANES == 1) {bins windows[] = {[1 : 3]};}
    large_split: coverpoint bank0_windows iff (LANES > 1) {bins windows[] = {[1 : 15]};}
  endgroup
  cg_seq_mixed mixed_cg = new;

  logic [1:0] first_seen;
  logic [1:0] first_bank;
  logic [15:0] first_mask[2];
  logic job_take;
  logic job_slot;
  logic job_bank;
  logic [15:0] job_mask;
  assign job_take = seq_job_valid && mxe_job_ready;
  assign job_slot = seq_job[PKD_JOB_SLOT_LSB];
  assign job_bank = seq_job[PKD_JOB_BANK_LSB];
  assign job_mask = seq_job[PKD_JOB_WMASK_LSB+:PKD_JOB_WMASK_W];

  // Pair the two last-layer jobs of a batch slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen <= '0;
      first_bank <= '0;
    end else if (job_take && seq_job[PKD_JOB_LAST_LSB]) begin
      if (!seq_job[PKD_JOB_CLOSE_LSB]) begin
        first_seen[job_slot] <= 1'b1;
        first_bank[job_slot] <= job_bank;
        first_mask[job_slot] <= job_mask;
      end else begin
        if (first_seen[job_slot] && first_bank[job_slot] != job_bank) begin
          mixed_cg.sample(first_bank[job_slot] ? $countones(job_mask) :
                                                 $countones(first_mask[job_slot]));
        end
        first_seen[job_slot] <= 1'b0;
      end
    end
  end

  // Swap refusals by cause and named bank
  covergroup cg_seq_swap with function sample (logic load_pending, logic named);
    cause: coverpoint {load_pending, named} {
      bins invalid_bank0 = {2'b00}; bins invalid_bank1 = {2'b01};
      bins loading_bank0 = {2'b10}; bins loading_bank1 = {2'b11};
    }
  endgroup
  cg_seq_swap swap_cg = new;

  logic named_bank;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) named_bank <= 1'b0;
    else if (reg_seq_ctl_wr) named_bank <= reg_seq_ctl[PKD_SEQ_PRIMARY_LSB];
  end

  always_ff @(posedge clk) begin
    if (rst_n && seq_evt_swap_refused) begin
      swap_cg.sample(spad_load_req_bank[named_bank], named_bank);
    end
  end

  // Count the clocks in which LLR backpressure holds both output-buffer slots
  localparam int STALL_CLOCKS = 256;
  int obuf_full;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) obuf_full <= 0;
    else if (pp_obuf_busy != 2'b11) obuf_full <= 0;
    else if (obuf_full < STALL_CLOCKS) obuf_full <= obuf_full + 1;
  end

  // Swap request while the batches are stalled, longer than a full batch takes to drain
  c_seq_swap_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_seq_ctl_wr && obuf_full == STALL_CLOCKS);

  c_seq_fb_entry :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_fb_entry);

endmodule

bind pkd_seq pkd_seq_cov #(
    .LANES(LANES),
    .CNT_W(CNT_W),
    .CFG_W(32 * PKD_SEQ_CFG_WORDS),
    .JOB_W(PKD_JOB_W)
) u_pkd_seq_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fsc_t2_cnt          (fsc_t2_cnt),
    .fsc_t2_mid          (fsc_t2_mid),
    .fsc_t2_slip         (fsc_t2_slip),
    .fsc_t2_pos          (fsc_t2_pos),
    .reg_seq_cfg         (reg_seq_cfg),
    .reg_seq_ctl         (reg_seq_ctl),
    .reg_seq_ctl_wr      (reg_seq_ctl_wr),
    .seq_job_valid       (seq_job_valid),
    .seq_job             (seq_job),
    .mxe_job_ready       (mxe_job_ready),
    .pp_obuf_busy        (pp_obuf_busy),
    .spad_load_req_bank  (spad_load_req_bank),
    .seq_evt_fb_entry    (seq_evt_fb_entry),
    .seq_evt_swap_refused(seq_evt_swap_refused)
);
