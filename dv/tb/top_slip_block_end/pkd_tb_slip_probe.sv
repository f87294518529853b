// Item probe at the frame unit output

module pkd_tb_slip_probe #(
    parameter integer LANES = 4,
    parameter integer CNT_W = $clog2(LANES + 1)
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [    CNT_W-1:0] fsc_t2_cnt,
    input wire [    LANES-1:0] fsc_t2_tag,
    input wire [    LANES-1:0] fsc_t2_mid,
    input wire [  2*LANES-1:0] fsc_t2_slip,
    input wire [  2*LANES-1:0] fsc_t2_type,
    input wire [ 16*LANES-1:0] fsc_t2_pos,
    input wire [  4*LANES-1:0] fsc_t2_desc,
    input wire                 fsc_lock,
    input wire                 fsc_tentative
);

  integer file;
  longint clock = 0;
  longint lines = 0;
  bit started = 1'b0;
  bit lock_d = 1'b0;

  initial file = $fopen("probe.txt", "w");

  // Log every item from the first one tagged in sync, with the lock of the clock before
  always @(posedge clk) begin
    clock++;
    if (!rst_n) begin
      started = 1'b0;
      lock_d  = 1'b0;
    end else begin
      if (fsc_t2_cnt != 0 && (fsc_lock || fsc_tentative)) started = 1'b1;
      if (started) begin
        for (int l = 0; l < LANES; l++) begin
          if (l < int'(fsc_t2_cnt)) begin
            $fdisplay(file, "I %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", clock, l,
                      fsc_t2_mid[l], fsc_t2_tag[l], fsc_t2_slip[2*l+:2], fsc_t2_pos[16*l+:16],
                      fsc_t2_type[2*l+:2], fsc_t2_desc[4*l+:4], fsc_lock, fsc_tentative,
                      (l == 0) ? int'(lock_d) : -1);
            lines++;
          end
        end

        // Keep the log readable after a fatal check elsewhere in the bench
        if (lines >= 4096) begin
          $fflush(file);
          lines = 0;
        end
      end
      lock_d = fsc_lock;
    end
  end

  final $fclose(file);

endmodule

bind pkd_fsc pkd_tb_slip_probe #(
    .LANES(LANES)
) u_pkd_tb_slip_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .fsc_t2_cnt   (fsc_t2_cnt),
    .fsc_t2_tag   (fsc_t2_tag),
    .fsc_t2_mid   (fsc_t2_mid),
    .fsc_t2_slip  (fsc_t2_slip),
    .fsc_t2_type  (fsc_t2_type),
    .fsc_t2_pos   (fsc_t2_pos),
    .fsc_t2_desc  (fsc_t2_desc),
    .fsc_lock     (fsc_lock),
    .fsc_tentative(fsc_tentative)
);
