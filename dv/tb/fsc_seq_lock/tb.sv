// Frame sync and sequencer test top

module tb_fsc_seq_lock;

  parameter integer LANES = 4;

  tb_seq_harness #(
      .LANES(LANES),
      .FSC  (1)
  ) u_harness ();

  // Report the descriptor entries still held at the end of each scenario
  always @(posedge u_harness.clk) begin
    if (u_harness.busy_req && (u_harness.fsc_fd != 0)) begin
      $fdisplay(u_harness.fsc_fd, "busy %0d %0d", u_harness.cyc - u_harness.scen_start,
                u_harness.g_fsc.u_fsc.u_desc.fsc_desc_busy);
    end
  end

endmodule
