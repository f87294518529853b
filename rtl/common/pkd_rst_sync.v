// Reset synchronizer

module pkd_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg [STAGES-1:0] rst_pipe;

  // Assert at once, release on a clock edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_pipe <= {STAGES{1'b0}};
    end else begin
      rst_pipe <= {rst_pipe[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = rst_pipe[STAGES-1];

endmodule
