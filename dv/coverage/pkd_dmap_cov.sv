// Demapper and LLR port cover points

module pkd_dmap_cov #(
    parameter int LANES   = 4,
    parameter int CNT_W   = 3,
    parameter int CFG_W   = 480,
    parameter int TUSER_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic pp_eq_valid,
    input logic dmap_eq_ready,
    input logic [CNT_W-1:0] pp_eq_cnt,
    input logic [LANES-1:0] pp_eq_bank,
    input logic [LANES-1:0] pp_eq_wlast,
    input logic [CFG_W-1:0] reg_dmap_cfg_p0,
    input logic [CFG_W-1:0] reg_dmap_cfg_p1,
    input logic m_axis_llr_tvalid,
    input logic m_axis_llr_tready,
    input logic [TUSER_W-1:0] m_axis_llr_tuser,
    input logic dmap_frame_done,
    input logic dmap_frame_page
);

  `include "pkd_defs.vh"
  `include "pkd_dmap_regs.vh"

  // Longest tready-low run that the LLR port must tolerate
  localparam int STALL_RUN = 512;

  // Mode and modulation of every frame that leaves the port
  covergroup cg_dmap_frame with function sample (logic [3:0] mode_index, logic [1:0] mod_code);
    mode: coverpoint mode_index {bins entry[] = {[0 : 15]};}
    modulation: coverpoint mod_code {
      bins qpsk = {PKD_MOD_QPSK}; bins psk8 = {PKD_MOD_8PSK};
      bins apsk16 = {PKD_MOD_16APSK}; bins apsk32 = {PKD_MOD_32APSK};
    }
  endgroup
  cg_dmap_frame frame_cg = new;

  logic [3:0] frame_mode;
  logic [31:0] mode_table;
  assign mode_table = dmap_frame_page ? reg_dmap_cfg_p1[PKD_DMAP_MODE_MOD_LSB+:32] :
                                        reg_dmap_cfg_p0[PKD_DMAP_MODE_MOD_LSB+:32];

  // Take the mode at the first beat and the page when the frame is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_mode <= 4'd0;
    else if (m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tuser[2*LANES])
      frame_mode <= m_axis_llr_tuser[2*LANES+1+:4];
  end

  always_ff @(posedge clk) begin
    if (rst_n && dmap_frame_done) begin
      frame_cg.sample(frame_mode, mode_table[2*frame_mode+:2]);
    end
  end

  // Count the clocks of a stall with a beat waiting
  int stall;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall <= 0;
    else if (m_axis_llr_tvalid && !m_axis_llr_tready) stall <= stall + 1;
    else stall <= 0;
  end

  c_dmap_stall_longest :
  cover property (@(posedge clk) disable iff (!rst_n) stall == STALL_RUN);

  // Track the banks of the last three windows into the demapper
  logic [2:0] window_bank;
  logic [1:0] window_seen;
  logic window_end;
  logic window_end_bank;
  always_comb begin
    window_end = 1'b0;
    window_end_bank = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < pp_eq_cnt && pp_eq_wlast[lane]) begin
        window_end = 1'b1;
        window_end_bank = pp_eq_bank[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_bank <= 3'b000;
      window_seen <= 2'b00;
    end else if (pp_eq_valid && dmap_eq_ready && window_end) begin
      window_bank <= {window_bank[1:0], window_end_bank};
      window_seen <= {window_seen[0], 1'b1};
    end
  end

  // One window on the other bank between two on the same bank
  c_dmap_bank_return :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_seen == 2'b11 && pp_eq_valid && dmap_eq_ready && window_end &&
      window_bank[0] != window_end_bank && window_bank[1] == window_end_bank);

endmodule

bind pkd_dmap pkd_dmap_cov #(
    .LANES  (LANES),
    .CNT_W  (CNT_W),
    .CFG_W  (CFG_W),
    .TUSER_W(TUSER_W)
) u_pkd_dmap_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .pp_eq_valid      (pp_eq_valid),
    .dmap_eq_ready    (dmap_eq_ready),
    .pp_eq_cnt        (pp_eq_cnt),
    .pp_eq_bank       (pp_eq_bank),
    .pp_eq_wlast      (pp_eq_wlast),
    .reg_dmap_cfg_p0  (reg_dmap_cfg_p0),
    .reg_dmap_cfg_p1  (reg_dmap_cfg_p1),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .dmap_frame_done  (dmap_frame_done),
    .dmap_frame_page  (dmap_frame_page)
);
