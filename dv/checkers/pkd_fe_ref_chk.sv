// Front-end loop hold checker and monitor

module pkd_fe_ref_chk #(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic fe_ref_valid,
    input logic [15:0] fe_ref_grp,
    input logic fe_ref_hold_r,
    input logic fe_ref_in_valid,
    input logic [7:0] fe_ref_in_grp,
    input logic [7:0] fe_ref_next
);

  // Warm-up after reset, while the decision path fills
  int unsigned clocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clocks <= 0;
    end else if (clocks != 32'hFFFF_FFFF) begin
      clocks <= clocks + 1;
    end
  end

  // Every decision arrives ahead of its group and within the slots
  logic [7:0] ahead;
  assign ahead = fe_ref_in_grp - fe_ref_next;

  a_decision_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clocks > 32) && fe_ref_in_valid |-> (ahead >= 8'd1) && (ahead <= 8'd16));

  // Held groups of the loop stage, written as runs when a log is asked for
  int fd;
  logic in_run;
  logic [31:0] run_first;
  logic [31:0] group;

  initial begin
    string path;
    fd = 0;
    if ($value$plusargs("holdlog=%s", path)) begin
      fd = $fopen(path, "w");
      $fwrite(fd, "lanes %0d\n", LANES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (fd != 0 && (in_run || group != 0)) begin
        if (in_run) $fwrite(fd, "held %0d %0d\n", run_first, group - 1);
        $fwrite(fd, "reset %0d\n", group);
      end
      in_run <= 1'b0;
      run_first <= '0;
      group <= '0;
    end else if (fe_ref_valid) begin
      group <= group + 1;
      if (fe_ref_hold_r && !in_run) begin
        in_run <= 1'b1;
        run_first <= group;
      end else if (!fe_ref_hold_r && in_run) begin
        in_run <= 1'b0;
        if (fd != 0) $fwrite(fd, "held %0d %0d\n", run_first, group - 1);
      end
    end
  end

  // The loop stage count follows the groups
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) fe_ref_grp == 16'($past(
      fe_ref_grp
  ) + 16'($past(
      fe_ref_valid
  ))) || !$past(
      rst_n
  ));

  final begin
    if (fd != 0) begin
      if (in_run) $fwrite(fd, "held %0d %0d\n", run_first, group - 1);
      $fwrite(fd, "end %0d\n", group);
      $fclose(fd);
    end
  end

endmodule

bind pkd_fe pkd_fe_ref_chk #(
    .LANES(LANES)
) u_pkd_fe_ref_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fe_ref_valid   (fe_ref_valid),
    .fe_ref_grp     (fe_ref_grp),
    .fe_ref_hold_r  (u_loop.fe_ref_hold_r),
    .fe_ref_in_valid(u_ref.fe_ref_in_valid),
    .fe_ref_in_grp  (u_ref.fe_ref_in_grp),
    .fe_ref_next    (u_ref.fe_ref_next)
);
