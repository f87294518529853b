// Reset synchronizer

module pkd_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    output reg  rst_sync_n
);

  // The last stage is its own register, because a vector that is both flop data and an
  // asynchronous reset is flagged by lint and hides which bit is the reset
  reg [STAGES-2:0] rst_pipe;
  integer stage;

  // Assert at once, release on a clock edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_pipe   <= {(STAGES - 1) {1'b0}};
      rst_sync_n <= 1'b0;
    end else begin
      rst_pipe[0] <= 1'b1;
      for (stage = 1; stage < STAGES - 1; stage = stage + 1) begin
        rst_pipe[stage] <= rst_pipe[stage-1];
      end
      rst_sync_n <= rst_pipe[STAGES-2];
    end
  end

endmodule
