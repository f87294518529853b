// Reset synchronizer

module pkd_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output reg  rst_sync_n
);

  reg rst_meta;

  // Assert at once, release on a clock edge after two flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta   <= 1'b0;
      rst_sync_n <= 1'b0;
    end else begin
      rst_meta   <= 1'b1;
      rst_sync_n <= rst_meta;
    end
  end

endmodule
